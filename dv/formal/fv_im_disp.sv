module fv_im_disp #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS = 2,
    parameter int MODULES = 2,
    parameter int CLASSES = 2
) (
    input logic clk,
    input logic [MOD_PORTS-1:0] enq_vld,
    input logic [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] enq_queue,
    input logic [MOD_PORTS*MODULES-1:0] enq_omset,
    input logic [CENTERS*MODULES-1:0] ret_vld,
    input logic [CENTERS*MODULES-1:0] ret_src,
    input logic [CENTERS*MODULES-1:0] ret_port,
    input logic [CENTERS*MODULES-1:0] ret_mc,
    input logic [CENTERS*MODULES-1:0] ret_class,
    input logic [CENTERS-1:0] cm_enable,
    input logic [8:0] loc_cap_choice,
    input logic [CLASSES*9-1:0] class_cap_choice
);

  `include "flo_defs.vh"

  localparam int ENTRIES = CENTERS * MODULES;
  localparam int BANK_LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int COUNT_MAX = IM_CLASS_SHARE + 1;
  localparam int SHADOW_W = 5;
  localparam int CLS_W = $clog2(CM_CLASS_SHARE + 2);

  // two reset cycles, so the dispatcher's registered caps settle before traffic
  logic [1:0] reset_cycles = 2'd0;
  logic rst;
  assign rst = reset_cycles != 2'd2;
  always_ff @(posedge clk) if (rst) reset_cycles <= reset_cycles + 2'd1;

  // caps take any value in the first reset cycle and hold it afterwards
  logic [8:0] cm_loc_cap;
  logic [CLASSES*9-1:0] cm_class_cap;
  always_ff @(posedge clk) begin
    if (reset_cycles == 2'd0) begin
      cm_loc_cap   <= loc_cap_choice;
      cm_class_cap <= class_cap_choice;
    end
  end

  logic [ENTRIES*12-1:0] ret_payload;
  logic [MOD_PORTS-1:0] gnt_vld;
  logic [MOD_PORTS*QUEUE_W-1:0] gnt_queue;
  logic [MOD_PORTS*CM_W-1:0] gnt_link;
  logic [CENTERS-1:0] cm_idle;
  logic fatal;

  flo_im_disp #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_disp (
      .clk         (clk),
      .rst         (rst),
      .module_id   ({MOD_W{1'b0}}),
      .enq_vld     (enq_vld),
      .enq_queue   (enq_queue),
      .enq_omset   (enq_omset),
      .gnt_vld     (gnt_vld),
      .gnt_queue   (gnt_queue),
      .gnt_link    (gnt_link),
      .ret_vld     (ret_vld),
      .ret_payload (ret_payload),
      .cm_loc_cap  (cm_loc_cap),
      .cm_class_cap(cm_class_cap),
      .cm_enable   (cm_enable),
      .resync      ({CENTERS{1'b0}}),
      .repair      ({CENTERS{1'b0}}),
      .cm_idle     (cm_idle),
      .fatal       (fatal)
  );

  // copies of each queue per center and output module, granted and not returned
  logic [MOD_PORTS-1:0][QUEUES-1:0][CENTERS-1:0][MODULES-1:0][SHADOW_W-1:0] copies;
  logic [MOD_PORTS-1:0][QUEUES-1:0][7:0] stored;

  function automatic int queue_of(int port, int cls, bit mc);
    return mc ? UC_QUEUES + cls : port * CLASSES + cls;
  endfunction

  // return words, built from the chosen location
  for (genvar e = 0; e < ENTRIES; e++) begin : g_ret
    localparam int OM = e % MODULES;
    assign ret_payload[e*12+:12] = {
      3'(ret_src[e*IN_W+:IN_W]),
      2'(ret_class[e*CLASS_W+:CLASS_W]),
      ret_mc[e],
      6'(OM * MOD_PORTS + ret_port[e*IN_W+:IN_W])
    };
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int a = 0; a < MOD_PORTS; a++)
      for (int q = 0; q < QUEUES; q++) begin
        stored[a][q] <= '0;
        for (int j = 0; j < CENTERS; j++) for (int o = 0; o < MODULES; o++) copies[a][q][j][o] <= '0;
      end
    end else begin
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int q = 0; q < QUEUES; q++) begin
          automatic logic enq = enq_vld[a] && enq_queue[a*QUEUE_W+:QUEUE_W] == q;
          automatic logic take = u_disp.take_vld[a] && u_disp.take_queue[a*QUEUE_W+:QUEUE_W] == q;
          stored[a][q] <= stored[a][q] + enq - take;
          for (int j = 0; j < CENTERS; j++) begin
            for (int o = 0; o < MODULES; o++) begin
              automatic int e = j * MODULES + o;
              automatic logic sent;
              automatic logic back;
              if (q < UC_QUEUES) sent = take && u_disp.take_link[a*CM_W+:CM_W] == j
                  && (q / CLASSES) / MOD_PORTS == o;
              else sent = take && u_disp.take_link[a*CM_W+:CM_W] == j
                  && u_disp.mc_omset[(a*CLASSES+q-UC_QUEUES)*MODULES+o];
              back = ret_vld[e] && ret_src[e*IN_W+:IN_W] == a && queue_of(
                  o * MOD_PORTS + ret_port[e*IN_W+:IN_W], ret_class[e*CLASS_W+:CLASS_W], ret_mc[e]
              ) == q;
              copies[a][q][j][o] <= copies[a][q][j][o] + sent - back;
            end
          end
        end
      end
    end
  end

  // interface rules of the input-module banks and the return network
  always_comb begin
    for (int a = 0; a < MOD_PORTS; a++) begin
      automatic logic [QUEUE_W-1:0] q = enq_queue[a*QUEUE_W+:QUEUE_W];
      if (enq_vld[a]) begin
        assume (u_disp.phase_reg == PHASE_READ);
        assume (q < QUEUES);
        if (q < QUEUES) assume (stored[a][q] < COUNT_MAX);
        if (q >= UC_QUEUES) assume (enq_omset[a*MODULES+:MODULES] != '0);
        else assume (enq_omset[a*MODULES+:MODULES] == '0);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      automatic int j = e / MODULES;
      automatic int o = e % MODULES;
      automatic int q = queue_of(
          o * MOD_PORTS + ret_port[e*IN_W+:IN_W], ret_class[e*CLASS_W+:CLASS_W], ret_mc[e]
      );
      if (ret_vld[e]) assume (copies[ret_src[e*IN_W+:IN_W]][q][j][o] != '0);
    end
  end

  // the center-module location count, from the shadow
  function automatic logic [7:0] location_cells(int j, int o, int l);
    logic [7:0] total;
    total = '0;
    for (int a = 0; a < MOD_PORTS; a++) begin
      if (l / CLASSES == MOD_PORTS) total += copies[a][UC_QUEUES+l%CLASSES][j][o];
      else total += copies[a][(o*MOD_PORTS+l/CLASSES)*CLASSES+l%CLASSES][j][o];
    end
    return total;
  endfunction

  // credit counters are exact and within capacity
  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      logic [7:0] pool;
      logic [7:0] class_pool[CLASSES];

      always_comb begin
        pool = '0;
        for (int p = 0; p < CLASSES; p++) class_pool[p] = '0;
        for (int l = 0; l < BANK_LOCS; l++) begin
          if (location_cells(j, o, l) > 1) begin
            pool += location_cells(j, o, l) - 1;
            class_pool[l%CLASSES] += location_cells(j, o, l) - 1;
          end
        end
      end

      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
        always_comb begin
          if (!rst) begin
            a_count : assert (u_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg
                == location_cells(j, o, l));
            a_loc_room : assert (location_cells(j, o, l) <= 1 + u_disp.u_credit.loc_cap);
          end
        end
      end

      always_comb begin
        if (!rst) begin
          a_pool : assert (u_disp.u_credit.g_cm[j].g_om[o].pool_reg == pool);
          a_pool_room : assert (pool <= CM_POOL);
          for (int p = 0; p < CLASSES; p++) begin
            assert (u_disp.u_credit.g_cm[j].g_om[o].cls_reg[p*CLS_W+:CLS_W] == class_pool[p]);
            assert (class_pool[p] <= u_disp.u_credit.class_cap[p*CAP_W+:CAP_W]);
          end
        end
      end
    end
  end

  // a queue has copies in at most one center module, the one it is pinned to
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      logic [7:0] in_cm[CENTERS];
      logic [7:0] total;

      always_comb begin
        total = '0;
        for (int j = 0; j < CENTERS; j++) begin
          in_cm[j] = '0;
          for (int o = 0; o < MODULES; o++) in_cm[j] += copies[a][q][j][o];
          total += in_cm[j];
        end
      end

      always_comb begin
        if (!rst) begin
          a_stored : assert (u_disp.u_queue.g_bank[a].g_queue[q].count_reg == stored[a][q]);
          a_inflight : assert (u_disp.u_queue.g_bank[a].g_queue[q].inflight_reg == total);
          for (int j = 0; j < CENTERS; j++) begin
            assert (in_cm[j] == 0 || u_disp.u_queue.g_bank[a].g_queue[q].pin_reg == j);
          end
        end
      end
    end
  end

  always_comb begin
    if (!rst) a_no_fatal : assert (!fatal && !u_disp.queue_fatal && !u_disp.credit_fatal);
  end

  // load per center module and the multicast member FIFOs follow the shadow
  for (genvar j = 0; j < CENTERS; j++) begin : g_load
    logic [7:0] cells;
    always_comb begin
      cells = '0;
      for (int a = 0; a < MOD_PORTS; a++)
      for (int q = 0; q < QUEUES; q++) for (int o = 0; o < MODULES; o++) cells += copies[a][q][j][o];
    end
    always_comb begin
      if (!rst) a_load : assert (u_disp.u_credit.g_cm[j].load_reg == cells);
    end
  end

  // a grant in stage d names the output modules of its own queue
  localparam int SLICE_W = $clog2(PORTS + 1);
  for (genvar b = 0; b < MOD_PORTS; b++) begin : g_grant
    wire [SLICE_W-1:0] idx = u_disp.c_idx[b*SLICE_W+:SLICE_W];
    wire [CLASS_W-1:0] cls = u_disp.c_class[b*CLASS_W+:CLASS_W];
    wire [MODULES-1:0] oms = u_disp.c_oms[b*MODULES+:MODULES];
    always_comb begin
      if (!rst && u_disp.take_vld[b]) begin
        a_grant_cell : assert (stored[b][u_disp.take_queue[b*QUEUE_W+:QUEUE_W]] != 0);
      end
      if (!rst && u_disp.phase_reg == PHASE_READ && u_disp.c_vld[b]) begin
        a_grant_index : assert (idx <= PORTS);
        if (idx == PORTS) begin
          a_grant_members : assert (oms == u_disp.mc_omset[(b*CLASSES+cls)*MODULES+:MODULES]);
        end else begin
          a_grant_module : assert (oms == MODULES'(1) << (idx / MOD_PORTS));
        end
      end
    end
  end

  // member sets kept per multicast queue, and the cell after the head one entry on
  localparam int OMSET_DEPTH = IM_CLASS_SHARE + 1;
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_members
    for (genvar p = 0; p < CLASSES; p++) begin : g_class
      wire [31:0] wr = 32'(u_disp.u_queue.g_bank[a].g_omset[p].wr_ptr_reg);
      wire [31:0] rd = 32'(u_disp.u_queue.g_bank[a].g_omset[p].rd_ptr_reg);
      wire [31:0] after = 32'(u_disp.u_queue.g_bank[a].g_omset[p].after_ptr_reg);
      always_comb begin
        if (!rst) begin
          a_member_count : assert ((wr + OMSET_DEPTH - rd) % OMSET_DEPTH
              == 32'(stored[a][UC_QUEUES+p]) % OMSET_DEPTH);
          a_member_after : assert (after == (rd + 1) % OMSET_DEPTH);
        end
      end
    end
  end

`ifdef REACH
  // witnesses that the bound reaches a location at its cap and a queue that
  // moves to another center module
  logic [MOD_PORTS-1:0][QUEUES-1:0] was_granted;
  logic [MOD_PORTS-1:0][QUEUES-1:0][CM_W-1:0] first_link;
  logic moved;

  always_ff @(posedge clk) begin
    if (rst) begin
      was_granted <= '0;
      moved <= 1'b0;
    end else begin
      for (int a = 0; a < MOD_PORTS; a++) begin
        automatic logic [QUEUE_W-1:0] q = u_disp.take_queue[a*QUEUE_W+:QUEUE_W];
        automatic logic [CM_W-1:0] j = u_disp.take_link[a*CM_W+:CM_W];
        if (u_disp.take_vld[a]) begin
          if (!was_granted[a][q]) first_link[a][q] <= j;
          was_granted[a][q] <= 1'b1;
          if (was_granted[a][q] && first_link[a][q] != j) moved <= 1'b1;
        end
      end
    end
  end

  logic at_cap;
  always_comb begin
    at_cap = 1'b0;
    for (int j = 0; j < CENTERS; j++)
    for (int o = 0; o < MODULES; o++)
    for (int l = 0; l < BANK_LOCS; l++)
    if (location_cells(j, o, l) == 1 + u_disp.u_credit.loc_cap) at_cap = 1'b1;
  end

  always_comb begin
    if (!rst) begin
      c_cap_two : cover (at_cap && u_disp.u_credit.loc_cap >= 1);
      c_cap_three : cover (at_cap && u_disp.u_credit.loc_cap >= 2);
      c_moved : cover (moved);
    end
  end
`endif

endmodule
