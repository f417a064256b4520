module flo_im_disp_wait #(
    parameter int MOD_PORTS    = 8,
    parameter int CENTERS      = 8,
    parameter int MODULES      = 8,
    parameter int CLASSES      = 4,
    parameter int URGENT_SLOTS = 64
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  // The check walks every class-0 queue each slot, so only the lines that ask
  // for it with +disp_bound turn it on.
  localparam int TURN = URGENT_SLOTS + 4;

  bit check;
  initial check = $test$plusargs("disp_bound");

  // Eligible slots in a row of every class-0 unicast queue, counted in stage
  // a up to its take, against one turn for itself and one for each grant of
  // another class-0 queue of its bank while it waits.
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    wire [QUEUE_W-1:0] take_queue = flo_im_disp.take_queue[a*QUEUE_W+:QUEUE_W];
    wire class0_take = flo_im_disp.take_vld[a] && take_queue % CLASSES == 0;

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      localparam int QUEUE = port * CLASSES;
      int waited;
      int turns;
      wire inflight = flo_im_disp.u_queue.g_bank[a].g_queue[QUEUE].inflight_reg != 0;
      wire [CM_W-1:0] pin = flo_im_disp.u_queue.g_bank[a].g_queue[QUEUE].pin_reg;
      wire stored = flo_im_disp.u_queue.g_bank[a].g_queue[QUEUE].count_reg != 0;
      wire taken = class0_take && take_queue == QUEUE_W'(QUEUE);

      // evaluated only when checked, to keep full-size runs cheap
      always_ff @(posedge clk) begin
        if (rst || taken) begin
          waited <= 0;
          turns  <= 0;
        end else if (check) begin
          if (class0_take && waited != 0) turns <= turns + 1;
          if (flo_im_disp.load_a) begin
            automatic logic credit = 1'b0;
            for (int j = 0; j < CENTERS; j++) begin
              if (flo_im_disp.cm_enable[j] && flo_im_disp.cred1_uc[j*CLASSES*PORTS+port]
                  && (!inflight || pin == j))
                credit = 1'b1;
            end
            waited <= stored && credit ? waited + 1 : 0;
            if (!(stored && credit)) turns <= 0;
          end
        end
      end

      a_class0_slots :
      assert property (@(posedge clk) disable iff (rst || !check) waited <= (turns + 1) * TURN + 1)
      else $error("flo_im_disp_wait: queue %0d of bank %0d, %0d slots", QUEUE, a, $sampled(waited));
    end
  end

endmodule

bind flo_im_disp flo_im_disp_wait #(
    .MOD_PORTS   (MOD_PORTS),
    .CENTERS     (CENTERS),
    .MODULES     (MODULES),
    .CLASSES     (CLASSES),
    .URGENT_SLOTS(URGENT_SLOTS)
) u_flo_im_disp_wait (
    .clk(clk),
    .rst(rst)
);
