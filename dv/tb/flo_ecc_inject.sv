module flo_ecc_tap #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input wire [WIDTH-1:0] wdata
);

  // The macro choice repeats the one in flo_ram_sp and must change with it. A mismatch names a
  // tile that does not exist, and the tests then fail on flips that reached no macro model.
  localparam int FLOP_MAX_BITS = 4096;
  localparam int AREA_64X256 = ((WIDTH + 255) / 256) * ((DEPTH + 63) / 64) * 1517;
  localparam int AREA_256X256 = ((WIDTH + 255) / 256) * ((DEPTH + 255) / 256) * 2752;
  localparam int AREA_2048X39 = ((WIDTH + 38) / 39) * ((DEPTH + 2047) / 2048) * 3354;
  localparam int KIND = (WIDTH * DEPTH <= FLOP_MAX_BITS) ? 0 :
      ((AREA_64X256 <= AREA_256X256) && (AREA_64X256 <= AREA_2048X39)) ? 1 :
      (AREA_256X256 <= AREA_2048X39) ? 2 : 3;
  localparam int TILE_W = (KIND == 3) ? 39 : 256;
  localparam int TILE_ADDR_W = (KIND == 1) ? 6 : (KIND == 2) ? 8 : 11;

  localparam int CODE = 72;
  localparam logic [11:0] MAGIC = 12'hF10;

  string bank;
  int stage;
  int index[3];
  int watched[$];

  function automatic int find(string text, string key);
    for (int i = 0; i + key.len() <= text.len(); i++)
    if (text.substr(i, i + key.len() - 1) == key) return i;
    return -1;
  endfunction

  function automatic int number_after(string text, string key);
    int value = 0;
    int start = find(text, key);
    if (start < 0) return -1;
    for (int k = start + key.len(); k < text.len() && text[k] >= "0" && text[k] <= "9"; k++)
    value = value * 10 + (text[k] - "0");
    return value;
  endfunction

  initial begin
    string me;
    // %m in Verilator also names the block of this initial, so cut at the tap's own name
    me = $sformatf("%m");
    bank = me.substr(0, find(me, ".ecc_tap") - 1);
    stage = -1;
    if (find(me, ".u_im_buf.") >= 0) begin
      stage = 0;
      index = '{number_after(me, "g_im["), number_after(me, "g_bank["), 0};
    end else if (find(me, ".u_cm.") >= 0) begin
      stage = 1;
      index = '{number_after(me, "g_cm["), number_after(me, "g_out["), number_after(me, "g_bank[")};
    end else if (find(me, ".u_om.") >= 0) begin
      stage = 2;
      index = '{
          number_after(me, "g_om["),
          number_after(me, "g_bank_link["),
          number_after(me, "g_bank[")
      };
    end
  end

  // a write of the armed cell: claim the request, then flip once the write has landed
  always @(posedge clk) begin
    logic [63:0] word1;
    logic [63:0] word2;
    if (en && we && stage >= 0 && flo_tb.ecc_arm_remain[stage] > 0 && WIDTH >= 3 * CODE) begin
      word1 = wdata[CODE+:64];
      word2 = wdata[2*CODE+:64];
      if (word1[63:52] == MAGIC && flo_tb.ecc_arm_match(
              stage,
              int'(word1[31:0]),
              int'(word2[23:16]),
              int'(word2[15:8]),
              int'(word2[7:0]),
              wdata[10]
          )) begin
        if (flo_tb.ecc_arm_ctl[stage]) check_control(wdata);
        flo_tb.ecc_arm_remain[stage]--;
        flo_tb.ecc_tap_hit(stage, index[0], index[1], index[2], int'(word1[31:0]),
                           int'(word2[15:8]));
        watched.push_back(int'(addr));
        fork
          flip(int'(addr));
        join_none
      end
    end
    if (en && !we) begin
      foreach (watched[i]) begin
        if (watched[i] == int'(addr)) begin
          flo_tb.ecc_tap_read(stage);
          watched.delete(i);
          break;
        end
      end
    end
  end

  // flips meant for the control words must find them after the cell's 16 codewords
  function automatic void check_control(logic [WIDTH-1:0] word);
    logic [63:0] control;
    if (WIDTH < 18 * CODE) begin
      flo_tb.ecc_fault($sformatf("%s is %0d bits wide, no control words after the cell", bank, WIDTH));
      return;
    end
    control = word[16*CODE+:64];
    if (int'(control[9:8]) != flo_tb.ecc_arm_cls[stage] ||
        (!flo_tb.ecc_arm_mc[stage] && int'(control[5:0]) != flo_tb.ecc_arm_dst[stage]))
      flo_tb.ecc_fault($sformatf(
                       "%s: word 16 0x%016h is not the control word of the armed cell", bank, control));
  endfunction

  task automatic flip(int address);
    int bits[$] = flo_tb.ecc_arm_bits[stage];
    @(negedge clk);
    if (KIND == 0) begin
      flo_tb.ecc_fault($sformatf("%s holds flops, no macro to flip", bank));
      return;
    end
    foreach (bits[i]) begin
      int row = address >> TILE_ADDR_W;
      int column = bits[i] / TILE_W;
      flo_tb.ecc_flip_request($sformatf(
                              "%s.macros.rows[%0d].cols[%0d].ram.macro.ecc_flip", bank, row, column
                              ), address % (1 << TILE_ADDR_W), bits[i] % TILE_W);
    end
    ->flo_tb.ecc_flip_event;
  endtask

endmodule

// one flipper per macro kind, so that a build without the macro never resolves its name
module flo_ecc_flip_64x256 ();

  string me;

  initial me = $sformatf("%m");

  always @(flo_tb.ecc_flip_event)
    foreach (flo_tb.ecc_flip_path[i])
      if (!flo_tb.ecc_flip_done[i] && flo_tb.ecc_flip_path[i] == me) begin
        fakeram7_64x256.mem[flo_tb.ecc_flip_addr[i]][flo_tb.ecc_flip_bit[i]] ^= 1'b1;
        flo_tb.ecc_flip_done[i] = 1'b1;
        flo_tb.ecc_flips_done++;
      end

endmodule

module flo_ecc_flip_256x256 ();

  string me;

  initial me = $sformatf("%m");

  always @(flo_tb.ecc_flip_event)
    foreach (flo_tb.ecc_flip_path[i])
      if (!flo_tb.ecc_flip_done[i] && flo_tb.ecc_flip_path[i] == me) begin
        fakeram7_256x256.mem[flo_tb.ecc_flip_addr[i]][flo_tb.ecc_flip_bit[i]] ^= 1'b1;
        flo_tb.ecc_flip_done[i] = 1'b1;
        flo_tb.ecc_flips_done++;
      end

endmodule

module flo_ecc_flip_2048x39 ();

  string me;

  initial me = $sformatf("%m");

  always @(flo_tb.ecc_flip_event)
    foreach (flo_tb.ecc_flip_path[i])
      if (!flo_tb.ecc_flip_done[i] && flo_tb.ecc_flip_path[i] == me) begin
        fakeram7_2048x39.mem[flo_tb.ecc_flip_addr[i]][flo_tb.ecc_flip_bit[i]] ^= 1'b1;
        flo_tb.ecc_flip_done[i] = 1'b1;
        flo_tb.ecc_flips_done++;
      end

endmodule

bind flo_ram_sp flo_ecc_tap #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) ecc_tap (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);
bind fakeram7_64x256 flo_ecc_flip_64x256 ecc_flip ();
bind fakeram7_256x256 flo_ecc_flip_256x256 ecc_flip ();
bind fakeram7_2048x39 flo_ecc_flip_2048x39 ecc_flip ();

// two flipped bits in one return lane of a credit network, at the network's input
module flo_ret_tap #(
    parameter int SOURCES   = 8,
    parameter int ENTRIES   = 8,
    parameter int DESTS     = 8,
    parameter int PAYLOAD_W = 12
) (
    input wire clk,
    input wire [SOURCES*ENTRIES-1:0] vld,
    input wire [SOURCES*ENTRIES*((DESTS > 1) ? $clog2(DESTS) : 1)-1:0] dst,
    input wire [SOURCES*ENTRIES*PAYLOAD_W-1:0] payload
);

  localparam int DST_W = (DESTS > 1) ? $clog2(DESTS) : 1;
  localparam int LANES = SOURCES * ENTRIES;

  int index;
  logic [LANES*PAYLOAD_W-1:0] value;
  logic [PAYLOAD_W-1:0] sent;

  initial index = flo_tb.ret_tap_register(PAYLOAD_W);

  // the coverage build keeps the tap without its force, because Verilator reaches no upward name
`ifndef VERILATOR
  always @(negedge clk) begin
    if (flo_tb.ret_arm_tap == index) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int to;
        to = int'(dst[lane*DST_W+:DST_W]);
        if (vld[lane] && (flo_tb.ret_arm_by_dst ? to == flo_tb.ret_arm_center :
                              lane / ENTRIES == flo_tb.ret_arm_center)) begin
          value = payload;
          sent = payload[lane*PAYLOAD_W+:PAYLOAD_W];
          value[lane*PAYLOAD_W+flo_tb.ret_arm_first] = ~value[lane*PAYLOAD_W+flo_tb.ret_arm_first];
          value[lane*PAYLOAD_W+flo_tb.ret_arm_second] = ~value[lane*PAYLOAD_W+flo_tb.ret_arm_second];
          force flo_credit.s_ret_payload = value;
          flo_tb.ret_tap_hit(index, lane / ENTRIES, lane % ENTRIES, to,
                             longint'(sent),
                             longint'(value[lane*PAYLOAD_W+:PAYLOAD_W]));
          @(negedge clk);
          release flo_credit.s_ret_payload;
          break;
        end
      end
    end
  end
`endif

endmodule

bind flo_credit flo_ret_tap #(
    .SOURCES  (SOURCES),
    .ENTRIES  (ENTRIES),
    .DESTS    (DESTS),
    .PAYLOAD_W(PAYLOAD_W)
) ret_tap (
    .clk    (clk),
    .vld    (s_ret_vld),
    .dst    (s_ret_dst),
    .payload(s_ret_payload)
);
