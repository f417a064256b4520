module flo_im_cand #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    input  wire                                                   clk,
    input  wire                                                   rst,
    input  wire                                                   load,
    input  wire [                                    CENTERS-1:0] cm_enable,
    input  wire [          MOD_PORTS*MODULES*CLASSES+CLASSES-1:0] q_nonempty,
    input  wire [          MOD_PORTS*MODULES*CLASSES+CLASSES-1:0] q_two,
    input  wire [          MOD_PORTS*MODULES*CLASSES+CLASSES-1:0] q_free,
    input  wire [          MOD_PORTS*MODULES*CLASSES+CLASSES-1:0] q_held,
    input  wire [          MOD_PORTS*MODULES*CLASSES+CLASSES-1:0] q_avoid,
    input  wire [(MOD_PORTS*MODULES*CLASSES+CLASSES)*CENTERS-1:0] q_pin,
    input  wire [                            CLASSES*MODULES-1:0] mc_omset,
    input  wire [                            CLASSES*MODULES-1:0] mc_after,
    input  wire [                                    CLASSES-1:0] mc_turn,
    input  wire [                            CENTERS*CENTERS-1:0] rank,
    input  wire [                            CENTERS*MODULES-1:0] light,
    input  wire [          CENTERS*CLASSES*MOD_PORTS*MODULES-1:0] cred1_uc,
    input  wire [          CENTERS*CLASSES*MOD_PORTS*MODULES-1:0] cred2_uc,
    input  wire [                    CENTERS*CLASSES*MODULES-1:0] cred1_mc,
    input  wire [                    CENTERS*CLASSES*MODULES-1:0] cred2_mc,
    input  wire [          CENTERS*CLASSES*MOD_PORTS*MODULES-1:0] empty_uc,
    input  wire [                    CENTERS*CLASSES*MODULES-1:0] empty_mc,
    input  wire [                            CENTERS*MODULES-1:0] pool_two,
    input  wire [                    CENTERS*MODULES*CLASSES-1:0] share_two,
    input  wire [                                    CENTERS-1:0] claim_keep,
    input  wire [                  MODULES*(MOD_PORTS+1)*CLASSES-1:0] sum_open,
    input  wire                                                   urgent0,
    input  wire                                                   turn_kept,
    input  wire [                $clog2(MOD_PORTS*MODULES+1)-1:0] turn_ptr,
    input  wire [CLASSES*CENTERS*$clog2(MOD_PORTS*MODULES+1)-1:0] pin_ptr,
    input  wire [        CLASSES*$clog2(MOD_PORTS*MODULES+1)-1:0] free_ptr,
    output reg  [                            CLASSES*CENTERS-1:0] pin_vld_reg,
    output reg  [CLASSES*CENTERS*$clog2(MOD_PORTS*MODULES+1)-1:0] pin_idx_reg,
    output reg  [                            CLASSES*CENTERS-1:0] pin_two_reg,
    output reg  [                            CLASSES*CENTERS-1:0] pin_cred2_reg,
    output reg  [                            CLASSES*CENTERS-1:0] pin_empty_reg,
    output reg  [                            CLASSES*CENTERS-1:0] pin_pool2_reg,
    output reg  [                            CLASSES*CENTERS-1:0] pin_share2_reg,
    output reg  [                    CLASSES*CENTERS*MODULES-1:0] pin_oms_reg,
    output reg  [                                    CLASSES-1:0] free_vld_reg,
    output reg  [        CLASSES*$clog2(MOD_PORTS*MODULES+1)-1:0] free_idx_reg,
    output reg  [                                    CLASSES-1:0] free_two_reg,
    output reg  [                            CLASSES*CENTERS-1:0] free_req_reg,
    output reg  [                            CLASSES*CENTERS-1:0] free_least_reg,
    output reg  [                            CLASSES*CENTERS-1:0] free_cred2_reg,
    output reg  [                            CLASSES*CENTERS-1:0] free_empty_reg,
    output reg  [                            CLASSES*CENTERS-1:0] free_pool2_reg,
    output reg  [                            CLASSES*CENTERS-1:0] free_share2_reg,
    output reg  [                            CLASSES*MODULES-1:0] free_oms_reg,
    output reg  [                                    CLASSES-1:0] stall_vld_reg,
    output reg  [        CLASSES*$clog2(MOD_PORTS*MODULES+1)-1:0] stall_idx_reg,
    output reg                                                    turn_vld_reg,
    output reg  [                $clog2(MOD_PORTS*MODULES+1)-1:0] turn_idx_reg,
    output reg                                                    turn_two_reg,
    output reg  [                            CLASSES*MODULES-1:0] after_oms_reg,
    output reg  [                            CLASSES*CENTERS-1:0] after_room_reg
);

  `include "flo_defs.vh"

  localparam SLICE = PORTS + 1;
  localparam SLICE_W = $clog2(SLICE);
  localparam integer PORTS_INT = PORTS;
  localparam [SLICE_W-1:0] MC_SLOT = PORTS_INT[SLICE_W-1:0];

  // queue order within a class slice: unicast by destination, multicast last
  genvar p;
  genvar j;
  genvar e;
  generate
    for (p = 0; p < CLASSES; p = p + 1) begin : g_class
      wire [MODULES-1:0] omset = mc_omset[p*MODULES+:MODULES];
      wire [SLICE-1:0] base;
      wire [SLICE-1:0] free;
      wire [SLICE-1:0] two;
      wire [SLICE-1:0] avoid;
      wire [SLICE*CENTERS-1:0] pin;
      wire [SLICE*CENTERS-1:0] cred1;
      wire [SLICE*CENTERS-1:0] cred2;
      wire [SLICE*CENTERS-1:0] empty;
      wire [SLICE*CENTERS-1:0] pool2;
      wire [SLICE*CENTERS-1:0] share2;
      wire [SLICE*CENTERS-1:0] spread;
      wire [SLICE*MODULES-1:0] oms;
      wire [SLICE-1:0] any_credit;
      wire [SLICE-1:0] stalled;
      wire [SLICE-1:0] open;
      wire [SLICE-1:0] free_elig;
      /* verilator lint_off UNUSEDSIGNAL */
      // only class 0 has a turn
      wire [SLICE-1:0] pin_elig;
      /* verilator lint_on UNUSEDSIGNAL */

      for (e = 0; e < SLICE; e = e + 1) begin : g_entry
        localparam integer Q = (e < PORTS) ? e * CLASSES + p : UC_QUEUES + p;
        wire [CENTERS-1:0] credit_here;
        wire [CENTERS-1:0] pin_here = q_pin[Q*CENTERS+:CENTERS];

        wire [CENTERS-1:0] room1;
        wire [CENTERS-1:0] room2;

        if (e < PORTS) begin : g_uc
          assign base[e] = q_nonempty[Q] && !q_held[Q];
          assign oms[e*MODULES+:MODULES] = {{(MODULES - 1) {1'b0}}, 1'b1} << (e / MOD_PORTS);
          assign open[e] = sum_open[((e/MOD_PORTS)*(MOD_PORTS+1)+e%MOD_PORTS)*CLASSES+p];
          for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
            assign room1[j] = cred1_uc[(j*CLASSES+p)*PORTS+e];
            assign room2[j] = cred2_uc[(j*CLASSES+p)*PORTS+e];
            assign spread[e*CENTERS+j] = light[j*MODULES+e/MOD_PORTS];
            assign empty[e*CENTERS+j] = empty_uc[(j*CLASSES+p)*PORTS+e];
            assign pool2[e*CENTERS+j] = pool_two[j*MODULES+e/MOD_PORTS];
            assign share2[e*CENTERS+j] = share_two[(j*MODULES+e/MOD_PORTS)*CLASSES+p];
          end
        end else begin : g_mc
          // a multicast cell needs room in every crosspoint bank of its set
          assign base[e] = q_nonempty[Q] && !q_held[Q] && mc_turn[p];
          assign oms[e*MODULES+:MODULES] = omset;
          assign open[e] = 1'b1;
          for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
            assign room1[j] = &(cred1_mc[(j*CLASSES+p)*MODULES+:MODULES] | ~omset);
            assign room2[j] = &(cred2_mc[(j*CLASSES+p)*MODULES+:MODULES] | ~omset);
            assign spread[e*CENTERS+j] = 1'b1;
            // the correction treats a multicast cell as needing pool everywhere
            assign empty[e*CENTERS+j] = &(empty_mc[(j*CLASSES+p)*MODULES+:MODULES] | ~omset);
            assign pool2[e*CENTERS+j] = 1'b0;
            assign share2[e*CENTERS+j] = 1'b0;
          end
        end

        assign cred1[e*CENTERS+:CENTERS] = room1;
        assign cred2[e*CENTERS+:CENTERS] = room2;
        assign credit_here = room1 & cm_enable;
        assign free[e] = q_free[Q];
        assign two[e] = q_two[Q];
        assign avoid[e] = q_avoid[Q];
        assign pin[e*CENTERS+:CENTERS] = pin_here;
        assign any_credit[e] = |credit_here;
        // A queue waiting on a summed cap that cells of its location in other
        // CMs share is not stalled, because a move would give it only the
        // reserved cell of another CM and cost a drain of its own.
        wire [CENTERS-1:0] held_in = ~empty[e*CENTERS+:CENTERS];
        wire shared = |(held_in & (held_in - 1'b1));
        assign stalled[e] = base[e] && !free[e] && any_credit[e] && (open[e] || !shared)
            && !(|(pin_here & credit_here)) && |(pin_here & cm_enable);
        assign free_elig[e] = base[e] && free[e] && any_credit[e];
        assign pin_elig[e] = base[e] && !free[e] && !avoid[e] && |(pin_here & credit_here);
      end

      // The turn of class 0 is the first eligible class-0 queue, pinned or
      // free, from a pointer that passes a queue only when it is granted. An
      // urgent bank offers its turn queue alone.
      wire [SLICE-1:0] turn_gnt;
      wire [SLICE_W-1:0] turn_idx;
      /* verilator lint_off UNUSEDSIGNAL */
      wire turn_any;
      /* verilator lint_on UNUSEDSIGNAL */
      wire urgent = p == 0 && urgent0;
      wire [SLICE-1:0] spin_gnt;
      wire [SLICE_W-1:0] spin_idx;
      /* verilator lint_off UNUSEDSIGNAL */
      // a free pick is found from its one-hot grant
      wire spin_any;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SLICE-1:0] free_gnt = urgent ? turn_gnt & free : spin_gnt;
      wire [SLICE_W-1:0] free_idx = urgent ? turn_idx : spin_idx;
      wire free_any = |free_gnt;

      if (p == 0) begin : g_turn
        // the queue that the first pass just granted as the turn is passed
        wire [SLICE_W-1:0] turn_after = (turn_idx_reg == MC_SLOT) ? {SLICE_W{1'b0}} :
            turn_idx_reg + 1'b1;

        flo_rr_pick #(
            .WIDTH(SLICE)
        ) u_turn (
            .req    (pin_elig | free_elig),
            .start  (turn_kept ? turn_after : turn_ptr),
            .gnt    (turn_gnt),
            .gnt_idx(turn_idx),
            .any    (turn_any)
        );

        always @(posedge clk) begin
          if (rst) begin
            turn_vld_reg <= 1'b0;
          end else if (load) begin
            turn_vld_reg <= turn_any;
          end
        end

        always @(posedge clk) begin
          if (load) begin
            turn_idx_reg <= turn_idx;
            turn_two_reg <= |(turn_gnt & two);
          end
        end
      end else begin : g_no_turn
        assign turn_gnt = {SLICE{1'b0}};
        assign turn_idx = {SLICE_W{1'b0}};
        assign turn_any = 1'b0;
      end

      // Room for the multicast cell after the head on each link, if the head
      // goes there in the slot before. A bank shared by both cells needs two.
      wire [MODULES-1:0] next_omset = mc_after[p*MODULES+:MODULES];
      wire [CENTERS-1:0] next_room;
      for (j = 0; j < CENTERS; j = j + 1) begin : g_next
        wire [MODULES-1:0] cell_one = cred1_mc[(j*CLASSES+p)*MODULES+:MODULES];
        wire [MODULES-1:0] cell_two = cred2_mc[(j*CLASSES+p)*MODULES+:MODULES];
        assign next_room[j] = &((cell_two & omset) | (cell_one & ~omset) | ~next_omset);
      end

      always @(posedge clk) begin
        if (load) begin
          after_oms_reg[p*MODULES+:MODULES]  <= next_omset;
          after_room_reg[p*CENTERS+:CENTERS] <= next_room;
        end
      end

      // pinned queues, one pick per center module
      for (j = 0; j < CENTERS; j = j + 1) begin : g_pinned
        wire [SLICE-1:0] elig;
        wire [SLICE-1:0] round_gnt;
        wire [SLICE_W-1:0] round_idx;
        wire round_any;
        for (e = 0; e < SLICE; e = e + 1) begin : g_elig
          // a queue marked by the hold rule is not offered to its old module again
          assign elig[e] = base[e] && !free[e] && !avoid[e] && pin[e*CENTERS+j]
              && cred1[e*CENTERS+j] && cm_enable[j];
        end
        flo_rr_pick #(
            .WIDTH(SLICE)
        ) u_pick (
            .req    (elig),
            .start  (pin_ptr[(p*CENTERS+j)*SLICE_W+:SLICE_W]),
            .gnt    (round_gnt),
            .gnt_idx(round_idx),
            .any    (round_any)
        );
        wire [SLICE-1:0] turn_here = turn_gnt & ~free & column(pin, j);
        wire [SLICE-1:0] gnt = urgent ? turn_here : round_gnt;
        wire [SLICE_W-1:0] idx = urgent ? turn_idx : round_idx;
        wire any = urgent ? |turn_here : round_any;

        always @(posedge clk) begin
          if (rst) begin
            pin_vld_reg[p*CENTERS+j] <= 1'b0;
          end else if (load) begin
            pin_vld_reg[p*CENTERS+j] <= any;
          end
        end

        always @(posedge clk) begin
          if (load) begin
            pin_idx_reg[(p*CENTERS+j)*SLICE_W+:SLICE_W] <= idx;
            pin_two_reg[p*CENTERS+j] <= |(gnt & two);
            pin_cred2_reg[p*CENTERS+j] <= |(gnt & column(cred2, j));
            pin_empty_reg[p*CENTERS+j] <= |(gnt & column(empty, j));
            pin_pool2_reg[p*CENTERS+j] <= |(gnt & column(pool2, j));
            pin_share2_reg[p*CENTERS+j] <= |(gnt & column(share2, j));
            pin_oms_reg[(p*CENTERS+j)*MODULES+:MODULES] <= select_oms(gnt, oms);
          end
        end
      end

      // free queues, one pick per class, offered to every center module with room
      wire [CENTERS-1:0] free_req;
      wire [CENTERS-1:0] free_cred2;
      wire [CENTERS-1:0] free_empty;
      wire [CENTERS-1:0] free_pool2;
      wire [CENTERS-1:0] free_share2;
      wire [CENTERS-1:0] free_pin;
      wire [CENTERS-1:0] free_other;
      wire [CENTERS-1:0] free_light;
      wire free_avoid = |(free_gnt & avoid);

      flo_rr_pick #(
          .WIDTH(SLICE)
      ) u_free (
          .req    (free_elig),
          .start  (free_ptr[p*SLICE_W+:SLICE_W]),
          .gnt    (spin_gnt),
          .gnt_idx(spin_idx),
          .any    (spin_any)
      );

      for (j = 0; j < CENTERS; j = j + 1) begin : g_free
        assign free_req[j]   = cm_enable[j] && |(free_gnt & column(cred1, j));
        assign free_cred2[j] = |(free_gnt & column(cred2, j));
        assign free_empty[j] = |(free_gnt & column(empty, j));
        assign free_pool2[j] = |(free_gnt & column(pool2, j));
        assign free_share2[j] = |(free_gnt & column(share2, j));
        assign free_pin[j]   = |(free_gnt & column(pin, j));
        assign free_light[j] = |(free_gnt & column(spread, j));
      end

      // a queue released by the hold rule skips its old center module once
      assign free_other = free_req & ~free_pin;
      wire [CENTERS-1:0] free_placed = (free_avoid && |free_other) ? free_other : free_req;

      // Spread over the crosspoint banks of the destination's output module,
      // but only while at least two links are left, because a free candidate
      // held to one link loses more slots in the matching than the spread gains.
      wire [CENTERS-1:0] free_spread = free_placed & free_light;
      wire spread_choice = |(free_spread & (free_spread - 1'b1));
      wire [CENTERS-1:0] free_links = spread_choice ? free_spread : free_placed;

      // least loaded link for the starvation bound, by the previous slot's order
      wire [CENTERS-1:0] by_rank = to_rank(free_links, rank);
      wire [CENTERS-1:0] first_rank = by_rank & ~(by_rank - 1'b1);
      wire [CENTERS-1:0] least_rank = from_rank(first_rank, rank);

      // a class-0 claim dropped by the correction stays on its link, which
      // the slot before left idle for it
      wire [CENTERS-1:0] kept_link = (p == 0) ? claim_keep & free_links : {CENTERS{1'b0}};
      wire [CENTERS-1:0] least = (|kept_link) ? kept_link : least_rank;

      /* verilator lint_off UNUSEDSIGNAL */
      // only the index of the stalled queue is kept
      wire [SLICE-1:0] stall_gnt;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SLICE_W-1:0] stall_idx;
      wire stall_any;
      flo_rr_pick #(
          .WIDTH(SLICE)
      ) u_stall (
          .req    (stalled),
          .start  (free_ptr[p*SLICE_W+:SLICE_W]),
          .gnt    (stall_gnt),
          .gnt_idx(stall_idx),
          .any    (stall_any)
      );

      always @(posedge clk) begin
        if (rst) begin
          free_vld_reg[p]  <= 1'b0;
          stall_vld_reg[p] <= 1'b0;
        end else if (load) begin
          free_vld_reg[p]  <= free_any;
          stall_vld_reg[p] <= stall_any;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          free_idx_reg[p*SLICE_W+:SLICE_W] <= free_idx;
          free_two_reg[p] <= |(free_gnt & two);
          free_req_reg[p*CENTERS+:CENTERS] <= free_links;
          free_least_reg[p*CENTERS+:CENTERS] <= least;
          free_cred2_reg[p*CENTERS+:CENTERS] <= free_cred2;
          free_empty_reg[p*CENTERS+:CENTERS] <= free_empty;
          free_pool2_reg[p*CENTERS+:CENTERS] <= free_pool2;
          free_share2_reg[p*CENTERS+:CENTERS] <= free_share2;
          free_oms_reg[p*MODULES+:MODULES] <= select_oms(free_gnt, oms);
          stall_idx_reg[p*SLICE_W+:SLICE_W] <= stall_idx;
        end
      end
    end
  endgenerate

  function automatic [CENTERS-1:0] to_rank;
    input [CENTERS-1:0] links;
    input [CENTERS*CENTERS-1:0] order;
    integer x;
    integer y;
    begin
      to_rank = {CENTERS{1'b0}};
      for (x = 0; x < CENTERS; x = x + 1) begin
        for (y = 0; y < CENTERS; y = y + 1) begin
          if (links[x] && order[x*CENTERS+y]) to_rank[y] = 1'b1;
        end
      end
    end
  endfunction

  function automatic [CENTERS-1:0] from_rank;
    input [CENTERS-1:0] ranks;
    input [CENTERS*CENTERS-1:0] order;
    integer x;
    integer y;
    begin
      from_rank = {CENTERS{1'b0}};
      for (x = 0; x < CENTERS; x = x + 1) begin
        for (y = 0; y < CENTERS; y = y + 1) begin
          if (ranks[y] && order[x*CENTERS+y]) from_rank[x] = 1'b1;
        end
      end
    end
  endfunction

  function automatic [SLICE-1:0] column;
    input [SLICE*CENTERS-1:0] bits;
    input integer cm;
    integer i;
    begin
      for (i = 0; i < SLICE; i = i + 1) column[i] = bits[i*CENTERS+cm];
    end
  endfunction

  function automatic [MODULES-1:0] select_oms;
    input [SLICE-1:0] onehot;
    input [SLICE*MODULES-1:0] sets;
    integer i;
    begin
      select_oms = {MODULES{1'b0}};
      for (i = 0; i < SLICE; i = i + 1) begin
        if (onehot[i]) select_oms = select_oms | sets[i*MODULES+:MODULES];
      end
    end
  endfunction

endmodule
