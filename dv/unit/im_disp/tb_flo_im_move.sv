module tb_flo_im_move;

  parameter MOD_PORTS = 2;
  parameter CENTERS = 2;
  parameter MODULES = 2;
  parameter CLASSES = 2;
`ifdef TB_MODULE_ID
  parameter MODULE_ID = `TB_MODULE_ID;
`else
  parameter MODULE_ID = 0;
`endif
  parameter MOVE_BASE = 64;
  parameter MOVE_STEP = 72;
  parameter MOVE_BOUND = 64;

  `include "flo_defs.vh"

  localparam int SLICE = PORTS + 1;
  localparam int SLICE_W = $clog2(SLICE);
  localparam int WAIT = MOVE_BASE + MODULE_ID * MOVE_STEP;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  // one load per two-cycle slot
  reg load = 1'b0;
  always @(posedge clk) load <= rst ? 1'b0 : ~load;

  logic [MOD_PORTS*CLASSES-1:0] cand_vld;
  logic [MOD_PORTS*CLASSES*SLICE_W-1:0] cand_idx;
  logic [MOD_PORTS*QUEUES-1:0] q_held;
  logic [MOD_PORTS-1:0] adopt_vld;
  logic [MOD_PORTS*SLICE_W-1:0] adopt_idx;
  logic [MOD_PORTS*CLASS_W-1:0] adopt_class;
  wire [MOD_PORTS-1:0] release_vld;
  wire [MOD_PORTS*QUEUE_W-1:0] release_queue;
  wire [MOD_PORTS-1:0] hold_vld;
  wire [MOD_PORTS*QUEUE_W-1:0] hold_queue;
  wire move;

  flo_im_move #(
      .MOD_PORTS (MOD_PORTS),
      .CENTERS   (CENTERS),
      .MODULES   (MODULES),
      .CLASSES   (CLASSES),
      .MOVE_BASE (MOVE_BASE),
      .MOVE_STEP (MOVE_STEP),
      .MOVE_BOUND(MOVE_BOUND)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .load      (load),
      .module_id (MOD_W'(MODULE_ID)),
      .cand_vld  (cand_vld),
      .cand_idx  (cand_idx),
      .q_held       (q_held),
      .adopt_vld    (adopt_vld),
      .adopt_idx    (adopt_idx),
      .adopt_class  (adopt_class),
      .hold_vld     (hold_vld),
      .hold_queue   (hold_queue),
      .release_vld  (release_vld),
      .release_queue(release_queue),
      .move_reg  (move)
  );

  int passed;
  int failed;
  int slot;
  int holds[$];
  int hold_slot[$];
  int pulses;
  int releases[$];

  // the testbench holds a queue from its hold until it clears it
  always @(posedge clk) begin
    if (!rst && load) begin
      for (int b = 0; b < MOD_PORTS; b++) begin
        if (hold_vld[b]) begin
          holds.push_back(b * QUEUES + int'(hold_queue[b*QUEUE_W+:QUEUE_W]));
          hold_slot.push_back(slot);
          q_held[b*QUEUES+int'(hold_queue[b*QUEUE_W+:QUEUE_W])] <= 1'b1;
        end
      end
      slot <= slot + 1;
    end
    if (!rst && move) pulses++;
    for (int b = 0; b < MOD_PORTS; b++) begin
      if (!rst && release_vld[b]) begin
        releases.push_back(b * QUEUES + int'(release_queue[b*QUEUE_W+:QUEUE_W]));
        q_held[b*QUEUES+int'(release_queue[b*QUEUE_W+:QUEUE_W])] <= 1'b0;
      end
    end
  end

  task automatic expect_true(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $error("slot %0d: %s", slot, what);
    end
  endtask

  task automatic offer(input int bank, input int cls, input int idx);
    cand_vld[bank*CLASSES+cls] = 1'b1;
    cand_idx[(bank*CLASSES+cls)*SLICE_W+:SLICE_W] = SLICE_W'(idx);
  endtask

  task automatic withdraw(input int bank, input int cls);
    cand_vld[bank*CLASSES+cls] = 1'b0;
  endtask

  task automatic slots(input int count);
    repeat (count) begin
      @(posedge clk iff load);
      @(negedge clk);
    end
  endtask

  function automatic int queue_of(input int bank, input int idx, input int cls);
    return bank * QUEUES + idx * CLASSES + cls;
  endfunction

  initial begin
    int start;
    int due;
    passed = 0;
    failed = 0;
    slot = 0;
    pulses = 0;
    cand_vld = '0;
    cand_idx = '0;
    q_held = '0;
    adopt_vld = '0;
    adopt_idx = '0;
    adopt_class = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    // a move starts after WAIT slots of the condition, not before
    start = slot;
    offer(0, 1, 3);
    slots(WAIT - 1);
    expect_true(holds.size() == 0, "move before the wait");
    slots(1);
    expect_true(holds.size() == 1 && holds[0] == queue_of(0, 3, 1), "no move after the wait");
    expect_true(hold_slot.size() == 1 && hold_slot[0] - start == WAIT - 1, "move at the wrong slot");
    withdraw(0, 1);
    slots(1);
    expect_true(pulses == 1, "no move pulse");

    // the pair (OM 1, class 1) is busy: another bank waits until the moved queue is placed
    start = slot;
    offer(1, 1, 2);
    slots(MOVE_BOUND - 4);
    expect_true(holds.size() == 1, "second move of one (OM, class)");
    q_held[queue_of(0, 3, 1)] = 1'b0;
    due = slot;
    for (int n = 0; n < WAIT + 4 && holds.size() < 2; n++) slots(1);
    expect_true(holds.size() == 2 && holds[1] == queue_of(1, 2, 1), "no move once the first ended");
    expect_true(hold_slot.size() == 2 && hold_slot[1] >= due && hold_slot[1] >= start + WAIT - 1
                && hold_slot[1] <= due + 2 + ((start + WAIT > due) ? start + WAIT - due : 0),
                "move at the wrong slot once the first ended");
    withdraw(1, 1);

    // a move whose queue stays held is given up after the bound
    start = slot;
    offer(0, 1, 2);
    due = hold_slot[1] + MOVE_BOUND + 1;
    if (start + WAIT - 1 > due) due = start + WAIT - 1;
    slots(due - start - 2);
    expect_true(holds.size() == 2, "move before the bound");
    slots(4);
    expect_true(holds.size() == 3 && holds[2] == queue_of(0, 2, 1), "no move after the bound");
    expect_true(hold_slot.size() == 3 && hold_slot[2] >= due && hold_slot[2] <= due + 1,
                "move at the wrong slot after the bound");
    expect_true(releases.size() == 1 && releases[0] == queue_of(1, 2, 1),
                "a move given up does not let its queue go");
    withdraw(0, 1);
    q_held = '0;
    slots(MOVE_BOUND + 4);

    // a condition that clears restarts the count
    offer(1, 0, 1);
    slots(WAIT - 5);
    withdraw(1, 0);
    slots(1);
    offer(1, 0, 1);
    slots(WAIT - 2);
    expect_true(holds.size() == 3, "count not restarted");
    slots(3);
    expect_true(holds.size() == 4 && holds[3] == queue_of(1, 1, 0), "no move after the restart");
    withdraw(1, 0);
    q_held = '0;
    slots(4);

    // one move per bank and slot, another class of the bank follows
    offer(0, 0, 0);
    offer(0, 1, 1);
    slots(WAIT + 1);
    expect_true(holds.size() == 6 && hold_slot[5] != hold_slot[4], "two moves of a bank in a slot");
    withdraw(0, 0);
    withdraw(0, 1);

    // a hold of another rule counts as the move of its (OM, class)
    q_held = '0;
    slots(MOVE_BOUND + 4);
    @(posedge clk iff load);
    @(negedge clk);
    adopt_vld[1] = 1'b1;
    adopt_idx[1*SLICE_W+:SLICE_W] = SLICE_W'(3);
    adopt_class[1*CLASS_W+:CLASS_W] = CLASS_W'(0);
    q_held[queue_of(1, 3, 0)] = 1'b1;
    @(negedge clk);
    adopt_vld = '0;
    start = slot;
    offer(0, 0, 2);
    slots((WAIT + 4 < MOVE_BOUND - 4) ? WAIT + 4 : MOVE_BOUND - 4);
    expect_true(holds.size() == 6, "a move beside a held queue of its (OM, class)");
    q_held[queue_of(1, 3, 0)] = 1'b0;
    slots(WAIT + 4);
    expect_true(holds.size() == 7 && holds[6] == queue_of(0, 2, 0), "no move after the hold ended");
    withdraw(0, 0);

    // multicast queues do not move
    q_held = '0;
    slots(MOVE_BOUND + 4);
    offer(1, 1, PORTS);
    slots(2 * WAIT);
    expect_true(holds.size() == 7, "multicast queue moved");
    withdraw(1, 1);
    expect_true(pulses == holds.size(), "pulses differ from moves");

    if (failed == 0) $display("PASS tb_flo_im_move: %0d checks", passed);
    else $display("FAIL tb_flo_im_move: %0d of %0d checks failed", failed, passed + failed);
    $finish;
  end

endmodule
