module flo_ingress_group (
    clk,
    rst,
    phase,
    commit_vld,
    commit_index,
    commit_map,
    commit_invalidate,
    look_vld,
    look_index,
    look_live,
    map_vld,
    map_code
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter GROUPS = 1024;

  `include "flo_defs.vh"

  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam COPIES = (MOD_PORTS + 1) / 2;
  localparam LIVE_SLOTS = 1 << GROUP_W;
  localparam integer GROUPS_INT = GROUPS;
  localparam [HDR_DEST_W:0] GROUP_LIMIT = GROUPS_INT[HDR_DEST_W:0];

  input clk;
  input rst;
  input phase;
  input commit_vld;
  input [GROUP_W-1:0] commit_index;
  input [PORTS-1:0] commit_map;
  input commit_invalidate;
  input [MOD_PORTS-1:0] look_vld;
  input [MOD_PORTS*HDR_DEST_W-1:0] look_index;
  output [MOD_PORTS-1:0] look_live;
  output [MOD_PORTS-1:0] map_vld;
  output [MOD_PORTS*CODE_BITS-1:0] map_code;

  reg  [       LIVE_SLOTS-1:0] live_reg;
  reg  [       LIVE_SLOTS-1:0] live_next;
  reg                          write_reg;
  reg  [          GROUP_W-1:0] write_index_reg;
  reg  [        CODE_BITS-1:0] write_code_reg;
  reg  [        MOD_PORTS-1:0] pend_reg;
  reg  [MOD_PORTS*GROUP_W-1:0] pend_index_reg;
  reg  [        MOD_PORTS-1:0] map_vld_reg;
  reg  [           COPIES-1:0] bypass_reg;
  reg  [ COPIES*CODE_BITS-1:0] bypass_code_reg;

  wire                         commit_in_range;
  wire                         commit_write;
  wire                         commit_live;
  wire [        CODE_BITS-1:0] commit_code;
  wire [        MOD_PORTS-1:0] slot_now;
  wire [        MOD_PORTS-1:0] look_read;
  wire [        MOD_PORTS-1:0] read_req;
  wire [MOD_PORTS*GROUP_W-1:0] read_index;
  wire [           COPIES-1:0] copy_rd_en;
  wire [           COPIES-1:0] copy_use_input;
  wire [ COPIES*CODE_BITS-1:0] copy_rd_data;

  // commit
  assign commit_in_range = {{(HDR_DEST_W + 1 - GROUP_W) {1'b0}}, commit_index} < GROUP_LIMIT;
  assign commit_live = !commit_invalidate && (|commit_map);
  assign commit_write = commit_vld && commit_in_range && !commit_invalidate;

  flo_secded_enc commit_enc (
      .data({{(CTL_MAP_W - PORTS) {1'b0}}, commit_map}),
      .code(commit_code)
  );

  always @* begin
    live_next = live_reg;
    if (commit_vld && commit_in_range) begin
      live_next[commit_index] = commit_live;
    end
  end

  // the copies are written one cycle after the commit, so reads in the
  // commit cycle and the next take the entry from the bypass
  always @(posedge clk) begin
    if (rst) begin
      live_reg  <= {LIVE_SLOTS{1'b0}};
      write_reg <= 1'b0;
    end else begin
      live_reg  <= live_next;
      write_reg <= commit_write;
    end
  end

  always @(posedge clk) begin
    if (commit_write) begin
      write_index_reg <= commit_index;
      write_code_reg  <= commit_code;
    end
  end

  // header check lookups
  genvar port;
  generate
    for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_look
      wire [HDR_DEST_W-1:0] index;
      wire                  in_range;
      wire                  commit_hit;

      assign index = look_index[port*HDR_DEST_W+:HDR_DEST_W];
      assign in_range = {1'b0, index} < GROUP_LIMIT;
      assign commit_hit = commit_vld && commit_in_range
          && (index == {{(HDR_DEST_W - GROUP_W) {1'b0}}, commit_index});
      assign look_live[port] = in_range && (commit_hit ? commit_live : live_reg[index[GROUP_W-1:0]]);

      // even ports read in write cycles, odd ports in read cycles
      assign look_read[port] = look_vld[port] && in_range;
      assign slot_now[port] = phase == ((port % 2 == 0) ? PHASE_WRITE : PHASE_READ);
      assign read_req[port] = pend_reg[port] || (look_read[port] && slot_now[port]);
      assign read_index[port*GROUP_W+:GROUP_W] = pend_reg[port]
          ? pend_index_reg[port*GROUP_W+:GROUP_W] : index[GROUP_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pend_reg    <= {MOD_PORTS{1'b0}};
      map_vld_reg <= {MOD_PORTS{1'b0}};
    end else begin
      pend_reg    <= look_read & ~slot_now;
      map_vld_reg <= read_req;
    end
  end

  always @(posedge clk) begin
    pend_index_reg <= read_index;
  end

  // table copies, one per two ports
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      localparam EVEN = 2 * copy;
      localparam ODD = (2 * copy + 1 < MOD_PORTS) ? 2 * copy + 1 : 2 * copy;

      wire               odd_turn;
      wire [GROUP_W-1:0] addr;
      wire               input_hit;
      wire               write_hit;

      assign odd_turn = (phase == PHASE_READ) && (ODD != EVEN);
      assign copy_rd_en[copy] = odd_turn ? read_req[ODD] : read_req[EVEN];
      assign addr = odd_turn ? read_index[ODD*GROUP_W+:GROUP_W] : read_index[EVEN*GROUP_W+:GROUP_W];
      assign copy_use_input[copy] = odd_turn ? !pend_reg[ODD] : !pend_reg[EVEN];

      // only a read in the header cycle may take the entry from the commit
      // inputs, because a deferred read must not see a later commit
      assign input_hit = copy_use_input[copy] && commit_write && (commit_index == addr);
      assign write_hit = write_reg && (write_index_reg == addr);

      always @(posedge clk) begin
        if (rst) begin
          bypass_reg[copy] <= 1'b0;
        end else if (copy_rd_en[copy]) begin
          bypass_reg[copy] <= input_hit || write_hit;
        end
      end

      always @(posedge clk) begin
        if (copy_rd_en[copy]) begin
          bypass_code_reg[copy*CODE_BITS+:CODE_BITS] <= input_hit ? commit_code : write_code_reg;
        end
      end

      flo_ram_1r1w #(
          .WIDTH(CODE_BITS),
          .DEPTH(GROUPS)
      ) table_ram (
          .clk    (clk),
          .wr_en  (write_reg),
          .wr_addr(write_index_reg),
          .wr_data(write_code_reg),
          .rd_en  (copy_rd_en[copy]),
          .rd_addr(addr),
          .rd_data(copy_rd_data[copy*CODE_BITS+:CODE_BITS])
      );
    end
  endgenerate

  // read data, one cycle after the read
  generate
    for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_map
      localparam COPY = port / 2;

      assign map_code[port*CODE_BITS+:CODE_BITS] = bypass_reg[COPY]
          ? bypass_code_reg[COPY*CODE_BITS+:CODE_BITS]
          : copy_rd_data[COPY*CODE_BITS+:CODE_BITS];
    end
  endgenerate

  assign map_vld = map_vld_reg;

endmodule
