module fv_im_queue #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS   = 2,
    parameter int MODULES   = 2,
    parameter int CLASSES   = 2
) (
    input logic clk,
    input logic [MOD_PORTS-1:0] enq_vld,
    input logic [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] enq_queue,
    input logic [MOD_PORTS*MODULES-1:0] enq_omset,
    input logic [MOD_PORTS-1:0] take_vld,
    input logic [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] take_queue,
    input logic [MOD_PORTS*$clog2(CENTERS)-1:0] take_link,
    input logic [MOD_PORTS-1:0] hold_vld,
    input logic [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] hold_queue,
    input logic [CENTERS*MODULES-1:0] ret_vld,
    input logic [CENTERS*MODULES-1:0] ret_lost,
    input logic [CENTERS*MODULES*$clog2(MOD_PORTS)-1:0] ret_src,
    input logic [CENTERS*MODULES*$clog2(MOD_PORTS)-1:0] ret_port,
    input logic [CENTERS*MODULES-1:0] ret_mc,
    input logic [CENTERS*MODULES*$clog2(CLASSES)-1:0] ret_class,
    input logic [CENTERS-1:0] resync,
    input logic [CENTERS-1:0] repair
);

  `include "flo_defs.vh"

  localparam int ENTRIES = CENTERS * MODULES;
  localparam int COUNT_MAX = IM_CLASS_SHARE + 1;
  localparam int COPIES_MAX = MODULES * (CM_CLASS_SHARE + 1);
  localparam int SHADOW_W = 6;

  logic rst = 1'b1;
  always_ff @(posedge clk) rst <= 1'b0;

  // return words, built from the chosen queue
  logic [ENTRIES*RET_CI_W-1:0] ret_payload;
  for (genvar e = 0; e < ENTRIES; e++) begin : g_ret
    localparam int OM = e % MODULES;
    always_comb begin
      ret_payload[e*RET_CI_W+:RET_CI_W] = '0;
      ret_payload[e*RET_CI_W+RET_CI_SRC_IN_LSB+:IN_W] = ret_src[e*IN_W+:IN_W];
      ret_payload[e*RET_CI_W+RET_CI_MC_BIT] = ret_mc[e];
      ret_payload[e*RET_CI_W+RET_CI_CLASS_LSB+:CLASS_W] = ret_class[e*CLASS_W+:CLASS_W];
      ret_payload[e*RET_CI_W+RET_CI_DEST_LSB+:RET_CI_MC_BIT] =
          RET_CI_MC_BIT'(OM * MOD_PORTS + ret_port[e*IN_W+:IN_W]);
    end
  end

  logic [MOD_PORTS*QUEUES-1:0] q_free;
  logic [MOD_PORTS*QUEUES*CENTERS-1:0] q_pin;
  logic [MOD_PORTS*CLASSES*MODULES-1:0] mc_omset;
  logic fatal;

  flo_im_queue #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .enq_vld    (enq_vld),
      .enq_queue  (enq_queue),
      .enq_omset  (enq_omset),
      .take_vld   (take_vld),
      .take_queue (take_queue),
      .take_link  (take_link),
      .hold_vld   (hold_vld),
      .hold_queue (hold_queue),
      .ret_vld    (ret_vld),
      .ret_payload(ret_payload),
      .resync     (resync),
      .repair     (repair),
      .q_nonempty (),
      .q_two      (),
      .q_free     (q_free),
      .q_held     (),
      .q_avoid    (),
      .q_pin      (q_pin),
      .mc_omset   (mc_omset),
      .fatal      (fatal)
  );

  function automatic int queue_of(int e);
    int port = (e % MODULES) * MOD_PORTS + ret_port[e*IN_W+:IN_W];
    int cls = ret_class[e*CLASS_W+:CLASS_W];
    return ret_mc[e] ? UC_QUEUES + cls : port * CLASSES + cls;
  endfunction

  // queue state of the unit, gathered by bank and queue
  logic [MOD_PORTS-1:0][QUEUES-1:0][7:0] inflight;
  logic [MOD_PORTS-1:0][QUEUES-1:0][CM_W-1:0] pin;
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_view_bank
    for (genvar q = 0; q < QUEUES; q++) begin : g_view_queue
      assign inflight[a][q] = 8'(u_queue.g_bank[a].g_queue[q].inflight_reg);
      assign pin[a][q] = u_queue.g_bank[a].g_queue[q].pin_reg;
    end
  end

  // cells waiting and copies in each center and output module per queue,
  // and whether a return of a module was lost since its last
  // resynchronization
  logic [MOD_PORTS-1:0][QUEUES-1:0][7:0] stored;
  logic [MOD_PORTS-1:0][QUEUES-1:0][CENTERS-1:0][MODULES-1:0][SHADOW_W-1:0] copies;
  logic [CENTERS-1:0] lost;
  logic [CENTERS-1:0] cleared;

  function automatic logic [7:0] queue_copies(int a, int q);
    logic [7:0] total = '0;
    for (int j = 0; j < CENTERS; j++) for (int o = 0; o < MODULES; o++) total += copies[a][q][j][o];
    return total;
  endfunction

  function automatic logic cm_drained(int j);
    logic drained = 1'b1;
    for (int a = 0; a < MOD_PORTS; a++) begin
      for (int q = 0; q < QUEUES; q++) begin
        for (int o = 0; o < MODULES; o++) if (copies[a][q][j][o] != 0) drained = 1'b0;
      end
    end
    return drained;
  endfunction

  function automatic logic [MODULES-1:0] take_oms(int a);
    int q = take_queue[a*QUEUE_W+:QUEUE_W];
    if (q >= UC_QUEUES) return mc_omset[(a*CLASSES+q-UC_QUEUES)*MODULES+:MODULES];
    return MODULES'(1) << ((q / CLASSES) / MOD_PORTS);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      stored <= '0;
      copies <= '0;
      lost <= '0;
      cleared <= '0;
    end else begin
      cleared <= resync;
      for (int j = 0; j < CENTERS; j++) begin
        if (resync[j]) lost[j] <= 1'b0;
        else if (|ret_lost[j*MODULES+:MODULES]) lost[j] <= 1'b1;
      end
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int q = 0; q < QUEUES; q++) begin
          automatic logic enq = enq_vld[a] && enq_queue[a*QUEUE_W+:QUEUE_W] == q;
          automatic logic take = take_vld[a] && take_queue[a*QUEUE_W+:QUEUE_W] == q;
          stored[a][q] <= stored[a][q] + enq - take;
          for (int j = 0; j < CENTERS; j++) begin
            for (int o = 0; o < MODULES; o++) begin
              automatic int e = j * MODULES + o;
              automatic logic sent = take && take_link[a*CM_W+:CM_W] == j && take_oms(a)[o];
              automatic logic back = (ret_vld[e] || ret_lost[e]) && ret_src[e*IN_W+:IN_W] == a
                  && queue_of(e) == q;
              copies[a][q][j][o] <= copies[a][q][j][o] + sent - back;
            end
          end
        end
      end
    end
  end

  // The bank enqueues within its share and the dispatcher takes a queue with
  // a cell, to its pinned module while it is not free, and within the room
  // that the credit counts give. A return, delivered or lost, belongs to a
  // copy in that module. At a resynchronization the module has been drained,
  // and it gets no grant and sends no return.
  always_comb begin
    if (rst) begin
      assume (enq_vld == '0 && take_vld == '0 && ret_vld == '0 && ret_lost == '0);
      assume (resync == '0);
    end
    for (int a = 0; a < MOD_PORTS; a++) begin
      automatic int q = enq_queue[a*QUEUE_W+:QUEUE_W];
      automatic int t = take_queue[a*QUEUE_W+:QUEUE_W];
      automatic int link = take_link[a*CM_W+:CM_W];
      if (enq_vld[a]) begin
        assume (q < QUEUES);
        if (q < QUEUES) assume (stored[a][q] < COUNT_MAX);
        if (q >= UC_QUEUES) assume (enq_omset[a*MODULES+:MODULES] != '0);
        else assume (enq_omset[a*MODULES+:MODULES] == '0);
      end
      if (take_vld[a]) begin
        assume (t < QUEUES && link < CENTERS && !resync[link]);
        if (t < QUEUES) begin
          assume (stored[a][t] != 0);
          if (!q_free[a*QUEUES+t]) assume (q_pin[(a*QUEUES+t)*CENTERS+link]);
          assume (inflight[a][t] + $countones(take_oms(a)) <= COPIES_MAX);
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      automatic int j = e / MODULES;
      automatic int o = e % MODULES;
      assume (!(ret_vld[e] && ret_lost[e]));
      if (ret_vld[e] || ret_lost[e]) begin
        assume (ret_class[e*CLASS_W+:CLASS_W] < CLASSES);
        assume (copies[ret_src[e*IN_W+:IN_W]][queue_of(e)][j][o] != 0);
      end
    end
    for (int j = 0; j < CENTERS; j++) begin
      if (resync[j]) begin
        assume (ret_vld[j*MODULES+:MODULES] == '0 && ret_lost[j*MODULES+:MODULES] == '0);
        assume (cm_drained(j));
      end
    end
  end

  // A queue has copies in its pinned module only. Its in-flight count is
  // exact while no return of that module is lost, at most too high
  // otherwise, and zero right after the module's resynchronization.
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      logic [7:0] elsewhere;
      logic [7:0] other_om;
      always_comb begin
        other_om = '0;
        for (int j = 0; j < CENTERS; j++) begin
          for (int o = 0; o < MODULES; o++) begin
            if (o != (q / CLASSES) / MOD_PORTS) other_om += copies[a][q][j][o];
          end
        end
        elsewhere = '0;
        for (int j = 0; j < CENTERS; j++) begin
          for (int o = 0; o < MODULES; o++) if (pin[a][q] != j) elsewhere += copies[a][q][j][o];
        end
      end

      always_comb begin
        if (!rst) begin
          a_stored : assert (u_queue.g_bank[a].g_queue[q].count_reg == stored[a][q]);
          a_inflight_lost : assert (inflight[a][q] >= queue_copies(a, q));
          a_inflight_room : assert (inflight[a][q] <= COPIES_MAX);
          if (!lost[pin[a][q]]) a_inflight : assert (inflight[a][q] == queue_copies(a, q));
          if (cleared[pin[a][q]]) a_inflight_cleared : assert (inflight[a][q] == 0);
          a_one_cm : assert (elsewhere == 0);
          if (q < UC_QUEUES) a_one_om : assert (other_om == 0);
        end
      end
    end
  end

  always_comb begin
    if (!rst) a_no_fatal : assert (!fatal);
  end

endmodule
