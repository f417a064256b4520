module flo_im_match #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    input  wire                                                             clk,
    input  wire                                                             rst,
    input  wire                                                             load_b,
    input  wire                                                             load_c,
    input  wire [                                      CENTERS*CENTERS-1:0] rank,
    input  wire [            ((MOD_PORTS > 1) ? $clog2(MOD_PORTS) : 1)-1:0] rot,
    input  wire [                                              CENTERS-1:0] enable,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] pin_vld,
    input  wire [MOD_PORTS*CLASSES*CENTERS*$clog2(MOD_PORTS*MODULES+1)-1:0] pin_idx,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] pin_two,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] pin_cred2,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] pin_empty,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] pin_pool2,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] pin_share2,
    input  wire [                    MOD_PORTS*CLASSES*CENTERS*MODULES-1:0] pin_oms,
    input  wire [                                    MOD_PORTS*CLASSES-1:0] free_vld,
    input  wire [        MOD_PORTS*CLASSES*$clog2(MOD_PORTS*MODULES+1)-1:0] free_idx,
    input  wire [                                    MOD_PORTS*CLASSES-1:0] free_two,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] free_req,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] free_least,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] free_cred2,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] free_empty,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] free_pool2,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] free_share2,
    input  wire [                            MOD_PORTS*CLASSES*MODULES-1:0] free_oms,
    input  wire [                                    MOD_PORTS*CLASSES-1:0] stall_vld,
    input  wire [        MOD_PORTS*CLASSES*$clog2(MOD_PORTS*MODULES+1)-1:0] stall_idx,
    input  wire [                            MOD_PORTS*CLASSES*MODULES-1:0] after_oms,
    input  wire [                            MOD_PORTS*CLASSES*CENTERS-1:0] after_room,
    input  wire [                                    MOD_PORTS*CLASSES-1:0] urgent,
    input  wire [   MODULES*(MOD_PORTS+1)*CLASSES*$clog2(2*MOD_PORTS+1)-1:0] room,
    input  wire [                                            MOD_PORTS-1:0] turn_vld,
    input  wire [                MOD_PORTS*$clog2(MOD_PORTS*MODULES+1)-1:0] turn_idx,
    input  wire [                                            MOD_PORTS-1:0] turn_two,
    input  wire [                                            MOD_PORTS-1:0] prev_vld,
    input  wire [      MOD_PORTS*((CENTERS > 1) ? $clog2(CENTERS) : 1)-1:0] prev_link,
    input  wire [      MOD_PORTS*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] prev_class,
    input  wire [                MOD_PORTS*$clog2(MOD_PORTS*MODULES+1)-1:0] prev_idx,
    input  wire [                                    MOD_PORTS*MODULES-1:0] prev_oms,
    input  wire [                                            MOD_PORTS-1:0] prev_pool,
    output reg  [                                            MOD_PORTS-1:0] gnt_vld_reg,
    output reg  [      MOD_PORTS*((CENTERS > 1) ? $clog2(CENTERS) : 1)-1:0] gnt_link_reg,
    output reg  [      MOD_PORTS*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] gnt_class_reg,
    output reg  [                MOD_PORTS*$clog2(MOD_PORTS*MODULES+1)-1:0] gnt_idx_reg,
    output reg  [                                    MOD_PORTS*MODULES-1:0] gnt_oms_reg,
    output reg  [                                            MOD_PORTS-1:0] gnt_pool_reg,
    output reg  [                                            MOD_PORTS-1:0] gnt_turn_reg,
    output reg  [                                            MOD_PORTS-1:0] turn_kept,
    output reg  [                                    MOD_PORTS*CENTERS-1:0] claim_keep_reg,
    output reg  [                                              CENTERS-1:0] share_reg,
    output reg  [    CENTERS*((MOD_PORTS > 1) ? $clog2(MOD_PORTS) : 1)-1:0] share_bank_reg,
    output reg  [        CENTERS*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] share_class_reg,
    output reg  [                  CENTERS*$clog2(MOD_PORTS*MODULES+1)-1:0] share_idx_reg,
    output reg  [                                            MOD_PORTS-1:0] stall_reg,
    output reg  [      MOD_PORTS*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] stall_class_reg,
    output reg  [                MOD_PORTS*$clog2(MOD_PORTS*MODULES+1)-1:0] stall_idx_reg,
    output reg  [                                    MOD_PORTS*CLASSES-1:0] fwait_reg,
    output reg                                                              idle_reg
);

  `include "flo_defs.vh"

  localparam SLICE_W = $clog2(PORTS + 1);
  localparam integer PORTS_INT = PORTS;
  localparam [SLICE_W-1:0] MC_IDX = PORTS_INT[SLICE_W-1:0];
  localparam CELLS = MOD_PORTS * CENTERS;
  localparam LEVELS = 4;
  localparam LEVEL_PIN0 = 0;
  localparam LEVEL_FREE0 = 1;
  localparam LEVEL_PIN1 = 2;
  localparam LEVEL_FREE1 = 3;

  // stage b: drop what the matching now in stage d has used up
  wire [CENTERS*MODULES-1:0] prev_link_oms;
  wire [CENTERS-1:0] prev_link_mc;
  wire [CENTERS-1:0] prev_link_pool;
  wire [CENTERS*CLASS_W-1:0] prev_link_class;
  wire [CENTERS*SLICE_W-1:0] prev_link_idx;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_ok;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_ok;
  wire [MOD_PORTS*CENTERS-1:0] free0_fix;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] urgent_link;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] urgent_free;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_take;
  wire [MOD_PORTS*CLASSES-1:0] urgent_on;
  wire [MOD_PORTS*CLASSES-1:0] mc_again;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_pool;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_pool;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_need;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_need;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_live;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_live;
  wire [MOD_PORTS-1:0] want0;

  genvar a;
  genvar p;
  genvar j;
  genvar i;
  genvar r;
  genvar o;
  genvar l;

  // Location budget. A location may take as many pool cells in a slot as its
  // room under the summed cap, read in stage a, less the pool cells of the
  // matching in stage d, which are charged after that read. The banks that
  // offer a location are admitted in turn from a pointer per location, and
  // for class 0 an urgent bank goes first.
  localparam ROOM_W = $clog2(2 * MOD_PORTS + 1);
  localparam BANK_LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam LOCS = MODULES * BANK_LOCS;
  localparam SLICE = PORTS + 1;
  wire [MOD_PORTS*CLASSES*SLICE-1:0] offered_dest;
  wire [MOD_PORTS*CLASSES*MODULES-1:0] offered_mc;
  wire [LOCS*MOD_PORTS-1:0] loc_admit;
  wire [MOD_PORTS*CLASSES*SLICE-1:0] admit_dest;
  wire [MOD_PORTS*CLASSES*MODULES-1:0] admit_mc;

  generate
    // what each bank and class may be granted in this slot
    for (a = 0; a < MOD_PORTS * CLASSES; a = a + 1) begin : g_offered
      reg [SLICE-1:0] dests;
      reg [MODULES-1:0] oms;
      integer oj;
      always @* begin
        dests = {SLICE{1'b0}};
        oms = {MODULES{1'b0}};
        if (|(free_live[a*CENTERS+:CENTERS] & free_need[a*CENTERS+:CENTERS])) begin
          dests[free_idx[a*SLICE_W+:SLICE_W]] = 1'b1;
          if (free_idx[a*SLICE_W+:SLICE_W] == MC_IDX) oms = oms | free_oms[a*MODULES+:MODULES];
        end
        for (oj = 0; oj < CENTERS; oj = oj + 1) begin
          if (pin_live[a*CENTERS+oj] && pin_need[a*CENTERS+oj]) begin
            dests[pin_idx[(a*CENTERS+oj)*SLICE_W+:SLICE_W]] = 1'b1;
            if (pin_idx[(a*CENTERS+oj)*SLICE_W+:SLICE_W] == MC_IDX)
              oms = oms | pin_oms[(a*CENTERS+oj)*MODULES+:MODULES];
          end
        end
        if (mc_again[a]) oms = oms | after_oms[a*MODULES+:MODULES];
      end
      assign offered_dest[a*SLICE+:SLICE] = dests;
      assign offered_mc[a*MODULES+:MODULES] = oms;
    end

    for (o = 0; o < MODULES; o = o + 1) begin : g_budget_om
      for (l = 0; l < BANK_LOCS; l = l + 1) begin : g_budget
        localparam integer LOC = o * BANK_LOCS + l;
        localparam integer LOC_CLASS = l % CLASSES;
        localparam integer LOC_PORT = l / CLASSES;
        localparam LOC_MC = (LOC_PORT == MOD_PORTS);
        localparam integer DEST_INT = o * MOD_PORTS + LOC_PORT;
        localparam [SLICE_W-1:0] DEST = LOC_MC ? MC_IDX : DEST_INT[SLICE_W-1:0];
        localparam [CLASS_W-1:0] CLASS_ID = LOC_CLASS[CLASS_W-1:0];
        localparam integer START_INT = (LOC_PORT + LOC_CLASS + o) % MOD_PORTS;
        localparam [IN_W-1:0] START = START_INT[IN_W-1:0];
        reg [IN_W-1:0] first_reg;
        reg [IN_W-1:0] next_first;
        reg [IN_W:0] last_dist;
        reg [ROOM_W:0] spent;
        reg [ROOM_W:0] left;
        reg [ROOM_W:0] ahead;
        reg [MOD_PORTS-1:0] offer;
        reg [MOD_PORTS-1:0] take;
        reg [MOD_PORTS-1:0] prio;
        integer b;
        integer c;
        always @* begin
          spent = {(ROOM_W + 1) {1'b0}};
          for (b = 0; b < MOD_PORTS; b = b + 1) begin
            offer[b] = LOC_MC ? offered_mc[(b*CLASSES+LOC_CLASS)*MODULES+o] :
                offered_dest[(b*CLASSES+LOC_CLASS)*SLICE+DEST_INT];
            prio[b] = LOC_CLASS == 0 && urgent[b*CLASSES];
            if (prev_vld[b] && prev_pool[b] && prev_class[b*CLASS_W+:CLASS_W] == CLASS_ID
                && prev_idx[b*SLICE_W+:SLICE_W] == DEST && (!LOC_MC || prev_oms[b*MODULES+o]))
              spent = spent + 1'b1;
          end
          left = {1'b0, room[LOC*ROOM_W+:ROOM_W]};
          left = (left > spent) ? left - spent : {(ROOM_W + 1) {1'b0}};

          last_dist = {(IN_W + 1) {1'b0}};
          next_first = first_reg;
          for (b = 0; b < MOD_PORTS; b = b + 1) begin
            ahead = {(ROOM_W + 1) {1'b0}};
            for (c = 0; c < MOD_PORTS; c = c + 1) begin
              if (offer[c] && ((prio[c] && !prio[b]) || (prio[c] == prio[b]
                  && distance(c, first_reg) < distance(b, first_reg))))
                ahead = ahead + 1'b1;
            end
            take[b] = offer[b] && ahead < left;
            if (take[b] && distance(b, first_reg) >= last_dist) begin
              last_dist  = distance(b, first_reg);
              next_first = after_bank(b);
            end
          end
        end

        // the turn moves past the last bank admitted, granted or not
        always @(posedge clk) begin
          if (rst) first_reg <= START;
          else if (load_b) first_reg <= next_first;
        end

        assign loc_admit[LOC*MOD_PORTS+:MOD_PORTS] = take;
      end
    end

    // admissions back per bank and class
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_admit
      for (p = 0; p < CLASSES; p = p + 1) begin : g_class
        for (i = 0; i < PORTS; i = i + 1) begin : g_dest
          localparam integer LOC = (i / MOD_PORTS) * BANK_LOCS + (i % MOD_PORTS) * CLASSES + p;
          assign admit_dest[(a*CLASSES+p)*SLICE+i] = loc_admit[LOC*MOD_PORTS+a];
        end
        for (o = 0; o < MODULES; o = o + 1) begin : g_mc
          localparam integer LOC = o * BANK_LOCS + MOD_PORTS * CLASSES + p;
          assign admit_mc[(a*CLASSES+p)*MODULES+o] = loc_admit[LOC*MOD_PORTS+a];
        end
        assign admit_dest[(a*CLASSES+p)*SLICE+PORTS] = 1'b0;
      end
    end
  endgenerate

  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_prev
      reg [MODULES-1:0] oms;
      reg pool;
      reg [CLASS_W-1:0] cls;
      reg [SLICE_W-1:0] idx;
      reg on_link;
      integer b;

      // at most one grant per link, so the fields are ored
      always @* begin
        oms = {MODULES{1'b0}};
        pool = 1'b0;
        cls = {CLASS_W{1'b0}};
        idx = {SLICE_W{1'b0}};
        for (b = 0; b < MOD_PORTS; b = b + 1) begin
          on_link = prev_vld[b] && prev_link[b*CM_W+:CM_W] == j;
          if (on_link) begin
            oms  = oms | prev_oms[b*MODULES+:MODULES];
            pool = pool | prev_pool[b];
            cls  = cls | prev_class[b*CLASS_W+:CLASS_W];
            idx  = idx | prev_idx[b*SLICE_W+:SLICE_W];
          end
        end
      end
      assign prev_link_oms[j*MODULES+:MODULES] = oms;
      assign prev_link_pool[j] = pool;
      assign prev_link_class[j*CLASS_W+:CLASS_W] = cls;
      assign prev_link_idx[j*SLICE_W+:SLICE_W] = idx;
      assign prev_link_mc[j] = idx == MC_IDX;
    end

    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_bank
      wire [CM_W-1:0] plink = prev_link[a*CM_W+:CM_W];
      wire [CLASS_W-1:0] pclass = prev_class[a*CLASS_W+:CLASS_W];
      wire [SLICE_W-1:0] pidx = prev_idx[a*SLICE_W+:SLICE_W];
      for (p = 0; p < CLASSES; p = p + 1) begin : g_class
        localparam integer AP = a * CLASSES + p;
        wire [SLICE_W-1:0] fidx = free_idx[AP*SLICE_W+:SLICE_W];
        wire free_same = prev_vld[a] && pclass == p && pidx == fidx;
        wire [CENTERS-1:0] free_fix;
        wire [SLICE-1:0] admit_row = admit_dest[AP*SLICE+:SLICE];
        assign mc_again[AP] = prev_vld[a] && pclass == p && pidx == MC_IDX;
        for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
          localparam integer APJ = AP * CENTERS + j;
          wire [SLICE_W-1:0] idx = pin_idx[APJ*SLICE_W+:SLICE_W];
          wire pin_same = prev_vld[a] && pclass == p && pidx == idx;
          wire pin_hit = |(prev_link_oms[j*MODULES+:MODULES] & pin_oms[APJ*MODULES+:MODULES]);
          wire free_hit = |(prev_link_oms[j*MODULES+:MODULES] & free_oms[AP*MODULES+:MODULES]);

          // For class 0 the grant on this link takes room from the offer only
          // through its own location or through pool and class share of the
          // same bank. The other classes keep the two-cell rule, which also
          // spreads the cells for one output module over the links.
          wire link_mc = prev_link_mc[j];
          wire link_pool = prev_link_pool[j];
          wire link_class = prev_link_class[j*CLASS_W+:CLASS_W] == p;
          wire [SLICE_W-1:0] link_idx = prev_link_idx[j*SLICE_W+:SLICE_W];
          wire pin_own = !link_mc && link_class && link_idx == idx;
          wire free_own = !link_mc && link_class && link_idx == fidx;
          wire pin_spare = pin_empty[APJ] || !link_pool
              || (pin_pool2[APJ] && (!link_class || pin_share2[APJ]));
          wire free_spare = free_empty[APJ] || !link_pool
              || (free_pool2[APJ] && (!link_class || free_share2[APJ]));
          wire pin_room = (idx == MC_IDX) ?
              (pin_same ? after_room[APJ] : !pin_hit || pin_cred2[APJ]) :
              !pin_hit || ((pin_own || p != 0) ? pin_cred2[APJ] : pin_spare);
          wire free_room = (fidx == MC_IDX) ?
              (free_same ? after_room[APJ] : !free_hit || free_cred2[APJ]) :
              !free_hit || ((free_own || p != 0) ? free_cred2[APJ] : free_spare);

          // the grant takes a pool cell unless its location is empty there
          assign pin_pool[APJ] = idx == MC_IDX || !pin_empty[APJ] || (pin_hit && pin_own);
          assign free_pool[APJ] = fidx == MC_IDX || !free_empty[APJ] || (free_hit && free_own);

          // a multicast cell whose locations are all empty in the CM takes
          // reserved cells, unless the stage-d grant on the link reached one
          wire mc_own = link_mc && link_class;
          assign pin_need[APJ] = (idx == MC_IDX) ? !pin_empty[APJ] || (pin_hit && mc_own) :
              pin_pool[APJ];
          assign free_need[APJ] = (fidx == MC_IDX) ? !free_empty[APJ] || (free_hit && mc_own) :
              free_pool[APJ];

          // a grant that takes a pool cell needs the admission of its location
          wire [MODULES-1:0] pin_set = (pin_same && idx == MC_IDX) ?
              after_oms[AP*MODULES+:MODULES] : pin_oms[APJ*MODULES+:MODULES];
          wire [MODULES-1:0] free_set = (free_same && fidx == MC_IDX) ?
              after_oms[AP*MODULES+:MODULES] : free_oms[AP*MODULES+:MODULES];
          wire pin_admit = (idx == MC_IDX) ? &(admit_mc[AP*MODULES+:MODULES] | ~pin_set) :
              admit_row[idx];
          wire free_admit = (fidx == MC_IDX) ? &(admit_mc[AP*MODULES+:MODULES] | ~free_set) :
              admit_row[fidx];

          // the same queue again needs a second cell on the same link, which
          // for multicast is the cell after the head, with its own member set
          assign pin_live[APJ] = pin_vld[APJ] && (!pin_same || (pin_two[APJ] && plink == j));
          assign free_live[APJ] = free_vld[AP] && free_req[APJ] && (!free_same || (free_two[AP]
              && plink == j));
          assign pin_ok[APJ] = pin_live[APJ] && pin_room && (pin_admit || !pin_need[APJ]);
          assign free_fix[j] = free_live[APJ] && free_room && (free_admit || !free_need[APJ]);
        end

        // a free queue that waited too long takes its least loaded link
        // class 0 claims it before the correction, which then only confirms
        // the grant, to keep the correction off the path into the class-0 pass
        wire [CENTERS-1:0] least = free_least[AP*CENTERS+:CENTERS];
        wire [CENTERS-1:0] claim;
        if (p == 0) begin : g_early
          wire [CENTERS-1:0] pinned = pin_vld[AP*CENTERS+:CENTERS];

          // a slot counts toward the urgent rule when the bank has a turn
          // queue, unless it is the queue granted in stage d without a second cell
          wire [SLICE_W-1:0] tidx = turn_idx[a*SLICE_W+:SLICE_W];
          wire stale = prev_vld[a] && pclass == 0 && pidx == tidx && !turn_two[a];
          assign free0_fix[a*CENTERS+:CENTERS] = free_fix;
          assign want0[a] = turn_vld[a] && !stale;

          // an urgent bank offers its class-0 turn queue alone, which claims
          // its pinned link or the least loaded free link
          assign claim = free_vld[AP] ? least : pinned;
          assign urgent_on[AP] = urgent[AP] && |claim;
        end else begin : g_late
          assign claim = least;
          assign urgent_on[AP] = urgent[AP] && |(least & free_fix);
        end
        assign urgent_link[AP*CENTERS+:CENTERS] = urgent_on[AP] ? claim : {CENTERS{1'b0}};
        // above class 0 the claim can fail on a link the class-0 pass took, so
        // the urgent queue also asks for its other links in the free sub-pass
        assign urgent_free[AP*CENTERS+:CENTERS] = (p != 0 && urgent_on[AP]) ? free_fix :
            {CENTERS{1'b0}};
        assign free_ok[AP*CENTERS+:CENTERS] = urgent_on[AP] ? {CENTERS{1'b0}} : free_fix;
      end
    end
  endgenerate

  // links claimed by urgent queues, per pass
  reg [CENTERS-1:0] claim0;
  reg [CENTERS-1:0] claim1;
  integer cb;
  integer cp;
  always @* begin
    claim0 = {CENTERS{1'b0}};
    claim1 = {CENTERS{1'b0}};
    for (cb = 0; cb < MOD_PORTS; cb = cb + 1) begin
      for (cp = 0; cp < CLASSES; cp = cp + 1) begin
        if (cp == 0) claim0 = claim0 | urgent_link[(cb*CLASSES+cp)*CENTERS+:CENTERS];
        else claim1 = claim1 | urgent_link[(cb*CLASSES+cp)*CENTERS+:CENTERS];
      end
    end
  end

  // requests per level in link space, class 0 before its correction
  wire [LEVELS*CELLS-1:0] req_link;
  wire [2*CELLS-1:0] ok_link;
  wire [2*CELLS-1:0] retry_link;
  generate
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_level
      reg [CENTERS-1:0] pin1;
      reg [CENTERS-1:0] free1;
      reg [CENTERS-1:0] urg1;
      reg [CENTERS-1:0] urg_free1;
      reg urgent_bank1;
      wire [CENTERS-1:0] pin0 = pin_ok[(a*CLASSES)*CENTERS+:CENTERS];
      wire [CENTERS-1:0] urg0 = urgent_link[(a*CLASSES)*CENTERS+:CENTERS];
      wire urgent_bank0 = urgent_on[a*CLASSES];
      integer c;
      always @* begin
        pin1 = {CENTERS{1'b0}};
        free1 = {CENTERS{1'b0}};
        urg1 = {CENTERS{1'b0}};
        urg_free1 = {CENTERS{1'b0}};
        urgent_bank1 = 1'b0;
        for (c = 1; c < CLASSES; c = c + 1) begin
          pin1 = pin1 | pin_ok[(a*CLASSES+c)*CENTERS+:CENTERS];
          free1 = free1 | free_ok[(a*CLASSES+c)*CENTERS+:CENTERS];
          urg1 = urg1 | urgent_link[(a*CLASSES+c)*CENTERS+:CENTERS];
          urg_free1 = urg_free1 | urgent_free[(a*CLASSES+c)*CENTERS+:CENTERS];
          urgent_bank1 = urgent_bank1 | urgent_on[a*CLASSES+c];
        end
      end
      wire [CENTERS-1:0] pin0_raw = pin_vld[(a*CLASSES)*CENTERS+:CENTERS];
      wire [CENTERS-1:0] free0_raw = free_vld[a*CLASSES] ? free_req[(a*CLASSES)*CENTERS+:CENTERS] :
          {CENTERS{1'b0}};
      assign req_link[LEVEL_PIN0*CELLS+a*CENTERS+:CENTERS] = urgent_bank0 ? urg0 :
          pin0_raw & ~claim0;
      assign req_link[LEVEL_FREE0*CELLS+a*CENTERS+:CENTERS] = urgent_bank0 ? {CENTERS{1'b0}} :
          free0_raw & ~claim0;
      assign ok_link[LEVEL_PIN0*CELLS+a*CENTERS+:CENTERS] = urgent_bank0 ?
          free0_fix[a*CENTERS+:CENTERS] | pin0 : pin0;
      assign ok_link[LEVEL_FREE0*CELLS+a*CENTERS+:CENTERS] = free0_fix[a*CENTERS+:CENTERS];
      assign req_link[LEVEL_PIN1*CELLS+a*CENTERS+:CENTERS] = urgent_bank1 ? urg1 : pin1 & ~claim1;
      assign req_link[LEVEL_FREE1*CELLS+a*CENTERS+:CENTERS] = urgent_bank1 ?
          urg_free1 & ~claim1 : free1 & ~claim1;

      // class-0 requests the correction keeps, offered again in the second pass
      assign retry_link[a*CENTERS+:CENTERS] = pin0;
      assign retry_link[CELLS+a*CENTERS+:CENTERS] = free0_fix[a*CENTERS+:CENTERS];

      // free grants of the second pass go to the urgent queue of the bank
      assign free_take[(a*CLASSES)*CENTERS+:CENTERS] = free0_fix[a*CENTERS+:CENTERS];
      for (p = 1; p < CLASSES; p = p + 1) begin : g_take
        localparam integer AP = a * CLASSES + p;
        assign free_take[AP*CENTERS+:CENTERS] = urgent_bank1 ? urgent_free[AP*CENTERS+:CENTERS] :
            free_ok[AP*CENTERS+:CENTERS];
      end
    end
  endgenerate

  // rows rotate every slot, columns are ordered least loaded first
  wire [MOD_PORTS*MOD_PORTS-1:0] row_of;
  generate
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_row
      localparam [IN_W:0] BANK = a;
      localparam integer BANKS_INT = MOD_PORTS;
      localparam [IN_W:0] BANKS = BANKS_INT[IN_W:0];
      wire [IN_W:0] sum = BANK + {1'b0, rot};
      wire [IN_W:0] row = (sum >= BANKS) ? sum - BANKS : sum;
      for (i = 0; i < MOD_PORTS; i = i + 1) begin : g_hot
        localparam [IN_W:0] ROW = i;
        assign row_of[a*MOD_PORTS+i] = row == ROW;
      end
    end
  endgenerate

  localparam VECTORS = LEVELS + 4;
  wire [VECTORS*CELLS-1:0] link_space = {retry_link, ok_link, req_link};
  wire [VECTORS*CELLS-1:0] grid_space;
  wire [LEVELS*CELLS-1:0] req_grid = grid_space[0+:LEVELS*CELLS];
  wire [2*CELLS-1:0] ok_grid = grid_space[LEVELS*CELLS+:2*CELLS];
  wire [2*CELLS-1:0] retry_grid = grid_space[(LEVELS+2)*CELLS+:2*CELLS];
  generate
    genvar lv;
    for (lv = 0; lv < VECTORS; lv = lv + 1) begin : g_grid
      for (i = 0; i < MOD_PORTS; i = i + 1) begin : g_i
        for (r = 0; r < CENTERS; r = r + 1) begin : g_r
          reg bit_value;
          integer ba;
          integer bj;
          always @* begin
            bit_value = 1'b0;
            for (ba = 0; ba < MOD_PORTS; ba = ba + 1) begin
              for (bj = 0; bj < CENTERS; bj = bj + 1) begin
                bit_value = bit_value | (link_space[lv*CELLS+ba*CENTERS+bj]
                    && row_of[ba*MOD_PORTS+i] && rank[bj*CENTERS+r]);
              end
            end
          end
          assign grid_space[lv*CELLS+i*CENTERS+r] = bit_value;
        end
      end
    end
  endgenerate

  // pass one, class 0
  wire [CELLS-1:0] pin0_grant;
  wire [CELLS-1:0] free0_grant;
  wire [MOD_PORTS-1:0] rows_mid;
  wire [CENTERS-1:0] cols_mid;
  wire [MOD_PORTS-1:0] rows_b;
  wire [CENTERS-1:0] cols_b;

  flo_im_wave #(
      .ROWS(MOD_PORTS),
      .COLS(CENTERS)
  ) u_pin0 (
      .req     (req_grid[LEVEL_PIN0*CELLS+:CELLS]),
      .row_free(~{MOD_PORTS{1'b0}}),
      .col_free(~{CENTERS{1'b0}}),
      .gnt     (pin0_grant),
      .row_left(rows_mid),
      .col_left(cols_mid)
  );

  flo_im_wave #(
      .ROWS(MOD_PORTS),
      .COLS(CENTERS),
      .PACK(1)
  ) u_free0 (
      .req     (req_grid[LEVEL_FREE0*CELLS+:CELLS]),
      .row_free(rows_mid),
      .col_free(cols_mid),
      .gnt     (free0_grant),
      .row_left(rows_b),
      .col_left(cols_b)
  );

  // a class-0 grant that the correction does not confirm is dropped, and its
  // bank and link go to the second pass
  wire [CELLS-1:0] pin0_kept = pin0_grant & ok_grid[LEVEL_PIN0*CELLS+:CELLS];
  wire [CELLS-1:0] free0_kept = free0_grant & ok_grid[LEVEL_FREE0*CELLS+:CELLS];
  wire [CELLS-1:0] dropped = (pin0_grant | free0_grant) & ~(pin0_kept | free0_kept);

  // An urgent claim that the correction drops leaves its link idle in the
  // second pass, and a free claim takes the same link in the next slot, so
  // the stage-d grant it meets there can no longer take its room.
  reg [MOD_PORTS-1:0] urgent_rows;
  reg [MOD_PORTS-1:0] rows_back;
  reg [CENTERS-1:0] cols_back;
  reg [MOD_PORTS-1:0] claim_lost;
  integer db;
  integer dj;
  integer di;
  always @* begin
    urgent_rows = {MOD_PORTS{1'b0}};
    for (db = 0; db < MOD_PORTS; db = db + 1) begin
      for (di = 0; di < MOD_PORTS; di = di + 1) begin
        if (row_of[db*MOD_PORTS+di] && urgent_on[db*CLASSES]) urgent_rows[di] = 1'b1;
      end
    end
    rows_back = {MOD_PORTS{1'b0}};
    cols_back = {CENTERS{1'b0}};
    for (db = 0; db < MOD_PORTS; db = db + 1) begin
      for (dj = 0; dj < CENTERS; dj = dj + 1) begin
        if (dropped[db*CENTERS+dj]) begin
          rows_back[db] = 1'b1;
          if (!urgent_rows[db]) cols_back[dj] = 1'b1;
        end
      end
    end

    // banks whose urgent claim was dropped, from rows back to banks
    claim_lost = {MOD_PORTS{1'b0}};
    for (db = 0; db < MOD_PORTS; db = db + 1) begin
      for (di = 0; di < MOD_PORTS; di = di + 1) begin
        if (row_of[db*MOD_PORTS+di])
          claim_lost[db] = claim_lost[db] | |dropped[di*CENTERS+:CENTERS];
      end
    end
  end

  // Rows of urgent banks whose turn queue the first pass granted, mapped back
  // to banks in the next cycle, so that stage a of the next slot already
  // passes that queue. The mapping stays off the path from the pass.
  reg [MOD_PORTS-1:0] kept_rows_reg;
  integer kb;
  always @(posedge clk) begin
    if (rst) begin
      kept_rows_reg <= {MOD_PORTS{1'b0}};
    end else if (load_b) begin
      for (kb = 0; kb < MOD_PORTS; kb = kb + 1) begin
        kept_rows_reg[kb] <= urgent_rows[kb] && |(pin0_kept[kb*CENTERS+:CENTERS]
            | free0_kept[kb*CENTERS+:CENTERS]);
      end
    end else begin
      kept_rows_reg <= {MOD_PORTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      claim_keep_reg <= {MOD_PORTS * CENTERS{1'b0}};
    end else if (load_b) begin
      for (kb = 0; kb < MOD_PORTS; kb = kb + 1) begin
        claim_keep_reg[kb*CENTERS+:CENTERS] <=
            (claim_lost[kb] && urgent_on[kb*CLASSES] && free_vld[kb*CLASSES]) ?
            urgent_link[(kb*CLASSES)*CENTERS+:CENTERS] : {CENTERS{1'b0}};
      end
    end
  end

  // Class-0 requests that the correction keeps join the pinned level of the
  // second pass, and a bank granted there gives class 0 first. A bank whose
  // class-0 grant was dropped then serves its other class-0 queues ahead of
  // its bulk queues, with no logic added after the first pass.
  wire [CELLS-1:0] pin1_next = req_grid[LEVEL_PIN1*CELLS+:CELLS] | retry_grid[0+:CELLS]
      | retry_grid[CELLS+:CELLS];

  reg [CELLS-1:0] pin0_reg;
  reg [CELLS-1:0] free0_reg;
  reg [MOD_PORTS-1:0] rows_reg;
  reg [CENTERS-1:0] cols_reg;
  reg [2*CELLS-1:0] bulk_reg;
  reg [MOD_PORTS*CLASSES*CENTERS-1:0] pin_ok_reg;
  reg [MOD_PORTS*CLASSES*CENTERS-1:0] free_ok_reg;
  reg [MOD_PORTS*CLASSES-1:0] urgent_reg;
  reg [MOD_PORTS*CLASSES*CENTERS-1:0] urgent_link_reg;
  reg [MOD_PORTS*CLASSES*CENTERS-1:0] free_take_reg;
  reg [MOD_PORTS*CLASSES-1:0] mc_again_reg;
  reg [MOD_PORTS*CLASSES*CENTERS-1:0] pin_pool_reg;
  reg [MOD_PORTS*CLASSES*CENTERS-1:0] free_pool_reg;
  reg [MOD_PORTS-1:0] want0_reg;
  reg [MOD_PORTS*SLICE_W-1:0] turn_idx_reg;
  reg [MOD_PORTS-1:0] urgent_pin_reg;

  integer ub;
  always @(posedge clk) begin
    if (load_b) begin
      mc_again_reg <= mc_again;
      pin0_reg <= pin0_kept;
      free0_reg <= free0_kept;
      rows_reg <= rows_b | rows_back;
      cols_reg <= cols_b | cols_back;
      bulk_reg <= {req_grid[LEVEL_FREE1*CELLS+:CELLS], pin1_next};
      pin_ok_reg <= pin_ok;
      free_ok_reg <= free_ok;
      urgent_reg <= urgent_on;
      urgent_link_reg <= urgent_link;
      free_take_reg <= free_take;
      pin_pool_reg <= pin_pool;
      free_pool_reg <= free_pool;
      want0_reg <= want0;
      turn_idx_reg <= turn_idx;
      for (ub = 0; ub < MOD_PORTS; ub = ub + 1) begin
        urgent_pin_reg[ub] <= urgent_on[ub*CLASSES] && !free_vld[ub*CLASSES];
      end
    end
  end

  // stage c: pass two, classes 1 and up
  wire [CELLS-1:0] pin1_grant;
  wire [CELLS-1:0] free1_grant;
  wire [MOD_PORTS-1:0] rows_mid1;
  wire [CENTERS-1:0] cols_mid1;
  /* verilator lint_off UNUSEDSIGNAL */
  // banks left after the last pass are not needed
  wire [MOD_PORTS-1:0] rows_c;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CENTERS-1:0] cols_c;

  flo_im_wave #(
      .ROWS(MOD_PORTS),
      .COLS(CENTERS)
  ) u_pin1 (
      .req     (bulk_reg[0+:CELLS]),
      .row_free(rows_reg),
      .col_free(cols_reg),
      .gnt     (pin1_grant),
      .row_left(rows_mid1),
      .col_left(cols_mid1)
  );

  flo_im_wave #(
      .ROWS(MOD_PORTS),
      .COLS(CENTERS),
      .PACK(1)
  ) u_free1 (
      .req     (bulk_reg[CELLS+:CELLS]),
      .row_free(rows_mid1),
      .col_free(cols_mid1),
      .gnt     (free1_grant),
      .row_left(rows_c),
      .col_left(cols_c)
  );

  // Copies of the bank and link orders for stage C, which keep the rotation's
  // adders and the rank inputs off the path from the pass to the grants.
  reg [MOD_PORTS*MOD_PORTS-1:0] row_of_reg;
  reg [CENTERS*CENTERS-1:0] rank_c_reg;

  always @(posedge clk) begin
    if (rst) begin
      row_of_reg <= {MOD_PORTS * MOD_PORTS{1'b0}};
      rank_c_reg <= {CENTERS * CENTERS{1'b0}};
    end else if (load_b) begin
      row_of_reg <= row_of;
      rank_c_reg <= rank;
    end
  end

  integer tb;
  integer ti;
  always @* begin
    turn_kept = {MOD_PORTS{1'b0}};
    for (tb = 0; tb < MOD_PORTS; tb = tb + 1) begin
      for (ti = 0; ti < MOD_PORTS; ti = ti + 1) begin
        if (row_of_reg[tb*MOD_PORTS+ti] && kept_rows_reg[ti]) turn_kept[tb] = 1'b1;
      end
    end
  end

  // back to banks and links, the bank's row first and then the link's column
  wire [LEVELS*CELLS-1:0] grid_gnt = {free1_grant, pin1_grant, free0_reg, pin0_reg};
  wire [LEVELS*CELLS-1:0] link_gnt;
  generate
    for (lv = 0; lv < LEVELS; lv = lv + 1) begin : g_back
      for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_a
        reg [CENTERS-1:0] row_gnt;
        reg [CENTERS-1:0] bank_gnt;
        integer bi;
        integer br;
        integer bj;
        always @* begin
          row_gnt = {CENTERS{1'b0}};
          for (bi = 0; bi < MOD_PORTS; bi = bi + 1) begin
            if (row_of_reg[a*MOD_PORTS+bi]) row_gnt = row_gnt | grid_gnt[lv*CELLS+bi*CENTERS+:CENTERS];
          end
          for (bj = 0; bj < CENTERS; bj = bj + 1) begin
            bank_gnt[bj] = 1'b0;
            for (br = 0; br < CENTERS; br = br + 1) begin
              bank_gnt[bj] = bank_gnt[bj] | (row_gnt[br] && rank_c_reg[bj*CENTERS+br]);
            end
          end
        end
        assign link_gnt[lv*CELLS+a*CENTERS+:CENTERS] = bank_gnt;
      end
    end
  endgenerate

  // member modules of each candidate, the cell after the head for a
  // multicast queue granted in the slot before
  wire [MOD_PORTS*CLASSES*CENTERS*MODULES-1:0] pin_cell_oms;
  wire [MOD_PORTS*CLASSES*MODULES-1:0] free_cell_oms;
  generate
    for (a = 0; a < MOD_PORTS * CLASSES; a = a + 1) begin : g_cell_oms
      wire [MODULES-1:0] next_oms = after_oms[a*MODULES+:MODULES];
      wire free_next = mc_again_reg[a] && free_idx[a*SLICE_W+:SLICE_W] == MC_IDX;
      assign free_cell_oms[a*MODULES+:MODULES] = free_next ? next_oms :
          free_oms[a*MODULES+:MODULES];
      for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
        localparam integer AJ = a * CENTERS + j;
        wire pin_next = mc_again_reg[a] && pin_idx[AJ*SLICE_W+:SLICE_W] == MC_IDX;
        assign pin_cell_oms[AJ*MODULES+:MODULES] = pin_next ? next_oms :
            pin_oms[AJ*MODULES+:MODULES];
      end
    end
  endgenerate

  // granted queue of each bank
  generate
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_pick
      reg vld;
      reg [CM_W-1:0] link;
      reg [CLASS_W-1:0] cls;
      reg [SLICE_W-1:0] idx;
      reg [MODULES-1:0] oms;
      reg pool;
      reg turn;
      reg is_free;
      reg stall;
      reg [CLASS_W-1:0] stall_class;
      reg [SLICE_W-1:0] stall_idx_sel;
      reg [CLASSES-1:0] fwait;
      reg found;
      reg urgent_pass;
      reg [CLASS_W-1:0] cand_cls;
      reg cand_free;
      reg [LEVELS*CENTERS-1:0] sel;
      reg [LEVELS*CENTERS*CLASS_W-1:0] sel_cls;
      reg [LEVELS*CENTERS-1:0] sel_free;
      reg [LEVELS*CENTERS*SLICE_W-1:0] sel_idx;
      reg [LEVELS*CENTERS*MODULES-1:0] sel_oms;
      reg [LEVELS*CENTERS-1:0] sel_pool;
      reg [LEVELS*CENTERS-1:0] gather;
      integer cls_i;
      integer cand_i;
      integer lv2;
      integer c;
      integer k;
      integer t;
      integer w;

      // The queue of every level and link comes from registers, beside the
      // pass, and the grant only selects it. A bank has at most one grant.
      always @* begin
        sel = {LEVELS * CENTERS{1'b0}};
        sel_cls = {LEVELS * CENTERS * CLASS_W{1'b0}};
        sel_free = {LEVELS * CENTERS{1'b0}};
        sel_idx = {LEVELS * CENTERS * SLICE_W{1'b0}};
        sel_oms = {LEVELS * CENTERS * MODULES{1'b0}};
        sel_pool = {LEVELS * CENTERS{1'b0}};
        for (lv2 = 0; lv2 < LEVELS; lv2 = lv2 + 1) begin
          urgent_pass = 1'b0;
          for (c = 0; c < CLASSES; c = c + 1) begin
            if ((lv2 < LEVEL_PIN1) == (c == 0)) urgent_pass = urgent_pass | urgent_reg[a*CLASSES+c];
          end
          for (k = 0; k < CENTERS; k = k + 1) begin
            found = 1'b0;
            cand_cls = {CLASS_W{1'b0}};
            cand_free = 1'b0;

            // kept class 0 first in the pinned level of the second pass
            if (lv2 == LEVEL_PIN1) begin
              if (pin_ok_reg[(a*CLASSES)*CENTERS+k]) begin
                found = 1'b1;
              end else if (free_take_reg[(a*CLASSES)*CENTERS+k]) begin
                found = 1'b1;
                cand_free = 1'b1;
              end
            end

            for (c = 0; c < CLASSES; c = c + 1) begin
              if (!found && ((lv2 < LEVEL_PIN1) == (c == 0))) begin
                if (lv2 == LEVEL_FREE0 || lv2 == LEVEL_FREE1) begin
                  if (free_take_reg[(a*CLASSES+c)*CENTERS+k]) begin
                    found = 1'b1;
                    cand_cls = c[CLASS_W-1:0];
                    cand_free = 1'b1;
                  end
                end else if (urgent_pass) begin
                  if (urgent_link_reg[(a*CLASSES+c)*CENTERS+k]) begin
                    found = 1'b1;
                    cand_cls = c[CLASS_W-1:0];
                    cand_free = !(c == 0 && urgent_pin_reg[a]);
                  end
                end else if (pin_ok_reg[(a*CLASSES+c)*CENTERS+k]) begin
                  found = 1'b1;
                  cand_cls = c[CLASS_W-1:0];
                end
              end
            end

            cand_i = {{(32 - CLASS_W) {1'b0}}, cand_cls};
            t = lv2 * CENTERS + k;
            sel[t] = link_gnt[lv2*CELLS+a*CENTERS+k];
            sel_cls[t*CLASS_W+:CLASS_W] = cand_cls;
            sel_free[t] = cand_free;
            if (cand_free) begin
              sel_idx[t*SLICE_W+:SLICE_W] = free_idx[(a*CLASSES+cand_i)*SLICE_W+:SLICE_W];
              sel_oms[t*MODULES+:MODULES] = free_cell_oms[(a*CLASSES+cand_i)*MODULES+:MODULES];
              sel_pool[t] = free_pool_reg[(a*CLASSES+cand_i)*CENTERS+k];
            end else begin
              sel_idx[t*SLICE_W+:SLICE_W] = pin_idx[((a*CLASSES+cand_i)*CENTERS+k)*SLICE_W+:SLICE_W];
              sel_oms[t*MODULES+:MODULES] = pin_cell_oms[((a*CLASSES+cand_i)*CENTERS+k)*MODULES+:MODULES];
              sel_pool[t] = pin_pool_reg[(a*CLASSES+cand_i)*CENTERS+k];
            end
          end
        end

        // one-hot select, an or of every level and link for each bit
        vld = |sel;
        is_free = |(sel & sel_free);
        pool = |(sel & sel_pool);
        for (w = 0; w < CM_W; w = w + 1) begin
          for (t = 0; t < LEVELS * CENTERS; t = t + 1) gather[t] = sel[t] && ((t % CENTERS) >> w) % 2 == 1;
          link[w] = |gather;
        end
        for (w = 0; w < CLASS_W; w = w + 1) begin
          for (t = 0; t < LEVELS * CENTERS; t = t + 1) gather[t] = sel[t] && sel_cls[t*CLASS_W+w];
          cls[w] = |gather;
        end
        for (w = 0; w < SLICE_W; w = w + 1) begin
          for (t = 0; t < LEVELS * CENTERS; t = t + 1) gather[t] = sel[t] && sel_idx[t*SLICE_W+w];
          idx[w] = |gather;
        end
        for (w = 0; w < MODULES; w = w + 1) begin
          for (t = 0; t < LEVELS * CENTERS; t = t + 1) gather[t] = sel[t] && sel_oms[t*MODULES+w];
          oms[w] = |gather;
        end
        cls_i = {{(32 - CLASS_W) {1'b0}}, cls};

        // stalled queue, highest class first
        stall = 1'b0;
        stall_class = {CLASS_W{1'b0}};
        stall_idx_sel = {SLICE_W{1'b0}};
        for (c = CLASSES - 1; c >= 0; c = c - 1) begin
          if (stall_vld[a*CLASSES+c]) begin
            stall = !vld;
            stall_class = c[CLASS_W-1:0];
            stall_idx_sel = stall_idx[(a*CLASSES+c)*SLICE_W+:SLICE_W];
          end
        end
        turn = vld && cls_i == 0 && idx == turn_idx_reg[a*SLICE_W+:SLICE_W];
        fwait[0] = want0_reg[a] && !turn;
        for (c = 1; c < CLASSES; c = c + 1) begin
          fwait[c] = (|free_ok_reg[(a*CLASSES+c)*CENTERS+:CENTERS] || urgent_reg[a*CLASSES+c])
              && !(vld && is_free && cls_i == c);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          gnt_vld_reg[a] <= 1'b0;
        end else if (load_c) begin
          gnt_vld_reg[a] <= vld;
        end
      end

      always @(posedge clk) begin
        if (load_c) begin
          gnt_link_reg[a*CM_W+:CM_W] <= link;
          gnt_class_reg[a*CLASS_W+:CLASS_W] <= cls;
          gnt_idx_reg[a*SLICE_W+:SLICE_W] <= idx;
          gnt_oms_reg[a*MODULES+:MODULES] <= oms;
          gnt_pool_reg[a] <= pool;
          gnt_turn_reg[a] <= turn;
          stall_reg[a] <= stall;
          stall_class_reg[a*CLASS_W+:CLASS_W] <= stall_class;
          stall_idx_reg[a*SLICE_W+:SLICE_W] <= stall_idx_sel;
          fwait_reg[a*CLASSES+:CLASSES] <= fwait;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (load_c) idle_reg <= |(cols_c & enable);
  end

  // a link serving pinned queues of two banks, and the queue that lost it
  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_share
      reg [MOD_PORTS-1:0] asking;
      reg [MOD_PORTS-1:0] lost;
      reg [MOD_PORTS-1:0] lost_before;
      reg [MOD_PORTS*CLASS_W-1:0] ask_class;
      reg [MOD_PORTS*SLICE_W-1:0] ask_idx;
      reg loser_found;
      reg [IN_W-1:0] loser;
      reg [CLASS_W-1:0] loser_class;
      reg [SLICE_W-1:0] loser_idx;
      integer sa;
      integer sc;

      // the asking queue of each bank comes from registers, the grants only
      // pick the first bank that lost
      always @* begin
        for (sa = 0; sa < MOD_PORTS; sa = sa + 1) begin
          asking[sa] = 1'b0;
          ask_class[sa*CLASS_W+:CLASS_W] = {CLASS_W{1'b0}};
          ask_idx[sa*SLICE_W+:SLICE_W] = {SLICE_W{1'b0}};
          for (sc = CLASSES - 1; sc >= 0; sc = sc - 1) begin
            if (pin_ok_reg[(sa*CLASSES+sc)*CENTERS+j] && !urgent_reg[sa*CLASSES+sc]) begin
              asking[sa] = 1'b1;
              ask_class[sa*CLASS_W+:CLASS_W] = sc[CLASS_W-1:0];
              ask_idx[sa*SLICE_W+:SLICE_W] = pin_idx[((sa*CLASSES+sc)*CENTERS+j)*SLICE_W+:SLICE_W];
            end
          end
          lost[sa] = asking[sa] && !link_gnt_any(link_gnt, sa, j);
        end

        lost_before = {MOD_PORTS{1'b0}};
        for (sa = 1; sa < MOD_PORTS; sa = sa + 1) lost_before[sa] = lost_before[sa-1] | lost[sa-1];
        loser_found = |lost;
        loser = {IN_W{1'b0}};
        loser_class = {CLASS_W{1'b0}};
        loser_idx = {SLICE_W{1'b0}};
        for (sa = 0; sa < MOD_PORTS; sa = sa + 1) begin
          if (lost[sa] && !lost_before[sa]) begin
            loser = loser | sa[IN_W-1:0];
            loser_class = loser_class | ask_class[sa*CLASS_W+:CLASS_W];
            loser_idx = loser_idx | ask_idx[sa*SLICE_W+:SLICE_W];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          share_reg[j] <= 1'b0;
        end else if (load_c) begin
          share_reg[j] <= loser_found && |(asking & (asking - 1'b1));
        end
      end

      always @(posedge clk) begin
        if (load_c) begin
          share_bank_reg[j*IN_W+:IN_W] <= loser;
          share_class_reg[j*CLASS_W+:CLASS_W] <= loser_class;
          share_idx_reg[j*SLICE_W+:SLICE_W] <= loser_idx;
        end
      end
    end
  endgenerate

  // position of a bank in turn order after the first
  function automatic [IN_W:0] distance;
    input integer bank;
    input [IN_W-1:0] first;
    integer diff;
    begin
      diff = bank - {{(32 - IN_W) {1'b0}}, first};
      if (diff < 0) diff = diff + MOD_PORTS;
      distance = diff[IN_W:0];
    end
  endfunction

  function automatic [IN_W-1:0] after_bank;
    input integer bank;
    // the next bank is below MOD_PORTS, so its high bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    integer next;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      next = (bank + 1) % MOD_PORTS;
      after_bank = next[IN_W-1:0];
    end
  endfunction

  function automatic link_gnt_any;
    input [LEVELS*CELLS-1:0] grants;
    input integer bank;
    input integer cm;
    integer x;
    begin
      link_gnt_any = 1'b0;
      for (x = 0; x < LEVELS; x = x + 1)
      link_gnt_any = link_gnt_any | grants[x*CELLS+bank*CENTERS+cm];
    end
  endfunction

endmodule
