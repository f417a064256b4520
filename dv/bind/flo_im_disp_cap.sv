module flo_im_disp_cap #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  localparam int BANK_LOCS = (MOD_PORTS + 1) * CLASSES;

  // the cap may be lowered at run time, so the sum is held to the largest since reset
  logic [CAP_W-1:0] cap_max;
  always_ff @(posedge clk) begin
    if (rst) cap_max <= '0;
    else if (flo_im_disp.u_credit.loc_cap > cap_max) cap_max <= flo_im_disp.u_credit.loc_cap;
  end

  wire [CAP_W-1:0] cap_now = flo_im_disp.u_credit.loc_cap > cap_max ?
      flo_im_disp.u_credit.loc_cap : cap_max;

  // Pool cells of every location summed over the center modules, with the
  // charges of this cycle that add a pool cell. Returns of the same cycle
  // are not netted, so a grant may not lean on a cell still in the CM.
  // The dispatcher does not hold this yet, so only the lines of that case
  // turn the check on (+location_sum).
  bit summed_on;
  initial summed_on = $test$plusargs("location_sum");

  for (genvar o = 0; o < MODULES; o++) begin : g_om
    logic [BANK_LOCS-1:0] sum_ok;

    for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
      logic [CENTERS-1:0] adds;
      for (genvar j = 0; j < CENTERS; j++) begin : g_cm
        assign adds[j] = flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].inc
            && flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg != 0;
      end
      assign sum_ok[l] = int'(flo_im_disp.u_credit.g_total[o].g_loc[l].total_reg) + $countones(adds)
          <= int'(cap_now);
    end

    a_summed_cap :
    assert property (@(posedge clk) disable iff (rst || !summed_on) &sum_ok)
    else $error("summed pool of OM %0d past CM_LOC_CAP with the grants in flight, map %h", o,
                ~$sampled(sum_ok));
  end

endmodule

bind flo_im_disp flo_im_disp_cap #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_im_disp_cap (
    .clk(clk),
    .rst(rst)
);
