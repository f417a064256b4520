module flo_cm_sched_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    clk,
    rst,
    uc_count_reg,
    mc_count_reg,
    class_used_reg,
    pool_used_reg,
    class_any,
    class_hot,
    do_pick,
    range_reg
);

  `include "flo_defs.vh"

  localparam int OM_LOCS = MOD_PORTS * CLASSES;
  localparam int CAP_LIMIT = OM_CLASS_SHARE;
  localparam int LOC_COUNT_W = $clog2(CAP_LIMIT + 2);
  localparam int CLASS_COUNT_W = $clog2(CAP_LIMIT + 1);
  localparam int POOL_W = $clog2(OM_POOL + 1);

  input logic clk;
  input logic rst;
  input logic [OM_LOCS*LOC_COUNT_W-1:0] uc_count_reg;
  input logic [OM_LOCS*LOC_COUNT_W-1:0] mc_count_reg;
  input logic [OM_LOCS*CLASS_COUNT_W-1:0] class_used_reg;
  input logic [MOD_PORTS*POOL_W-1:0] pool_used_reg;
  input logic [CLASSES-1:0] class_any;
  input logic [CLASSES-1:0] class_hot;
  input logic do_pick;
  input logic range_reg;

  function automatic int pool_cells(int count);
    return (count > 1) ? count - 1 : 0;
  endfunction

  for (genvar port = 0; port < MOD_PORTS; port++) begin : g_port
    int pool_sum;
    always_comb begin
      pool_sum = 0;
      for (int cls = 0; cls < CLASSES; cls++) begin
        pool_sum += pool_cells(int'(uc_count_reg[(port*CLASSES+cls)*LOC_COUNT_W+:LOC_COUNT_W]));
        pool_sum += pool_cells(int'(mc_count_reg[(port*CLASSES+cls)*LOC_COUNT_W+:LOC_COUNT_W]));
      end
    end

    a_pool_matches :
    assert property (@(posedge clk) disable iff (rst)
        int'(pool_used_reg[port*POOL_W+:POOL_W]) == pool_sum);

    a_pool_capacity :
    assert property (@(posedge clk) disable iff (rst)
        int'(pool_used_reg[port*POOL_W+:POOL_W]) <= OM_POOL);

    // one assertion a port over the classes keeps the thread count low at full size
    logic [CLASSES-1:0] class_match;
    logic [CLASSES-1:0] class_room;
    logic [CLASSES-1:0] location_room;
    for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
      localparam int LOC = port * CLASSES + cls;
      wire [  LOC_COUNT_W-1:0] uc_count = uc_count_reg[LOC*LOC_COUNT_W+:LOC_COUNT_W];
      wire [  LOC_COUNT_W-1:0] mc_count = mc_count_reg[LOC*LOC_COUNT_W+:LOC_COUNT_W];
      wire [CLASS_COUNT_W-1:0] class_used = class_used_reg[LOC*CLASS_COUNT_W+:CLASS_COUNT_W];
      assign class_match[cls] = int'(class_used) == pool_cells(int'(uc_count))
          + pool_cells(int'(mc_count));
      assign class_room[cls] = int'(class_used) <= CAP_LIMIT;
      assign location_room[cls] = int'(uc_count) <= CAP_LIMIT + 1 && int'(mc_count) <= CAP_LIMIT + 1;
    end

    a_class_matches :
    assert property (@(posedge clk) disable iff (rst) &class_match)
    else $error("class pool counts of port %0d, mismatch map %h", port, ~$sampled(class_match));

    a_class_capacity :
    assert property (@(posedge clk) disable iff (rst) &class_room)
    else $error("class pool of port %0d over its share, map %h", port, ~$sampled(class_room));

    a_location_capacity :
    assert property (@(posedge clk) disable iff (rst) &location_room)
    else $error("location count of port %0d out of range, map %h", port, ~$sampled(location_room));
  end

  // a return to an empty count raises the range error
  a_no_range_error :
  assert property (@(posedge clk) disable iff (rst) !range_reg);

  a_strict_priority :
  assert property (@(posedge clk) disable iff (rst) do_pick |-> $onehot(
      class_hot
  ) && ((class_any & (class_hot - 1'b1)) == '0));

endmodule

bind flo_cm_sched flo_cm_sched_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_cm_sched_chk (
    .clk           (clk),
    .rst           (rst),
    .uc_count_reg  (uc_count_reg),
    .mc_count_reg  (mc_count_reg),
    .class_used_reg(class_used_reg),
    .pool_used_reg (pool_used_reg),
    .class_any     (class_any),
    .class_hot     (class_hot),
    .do_pick       (do_pick),
    .range_reg     (range_reg)
);
