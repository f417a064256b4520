package flo_tb_pkg;

  localparam int MAX_PORTS = 64;
  localparam int MAX_PAIRS = 256;

  // model counters, in the order of the C model
  typedef enum int {
    COUNT_OFFERED,
    COUNT_DELIVERED,
    COUNT_DELIVERED_PAIR,
    COUNT_DELIVERED_SRC,
    COUNT_DELIVERED_DST,
    COUNT_OFFERED_PAIR,
    COUNT_LAT_MAX,
    COUNT_LAT_MIN,
    COUNT_LAT_CELLS,
    COUNT_HDR_ERR,
    COUNT_FRAME_ERR,
    COUNT_ROOM_DROP,
    COUNT_ILLEGAL,
    COUNT_PENDING,
    COUNT_BACKLOG,
    COUNT_ACCEPTED,
    COUNT_ERRORS,
    COUNT_INVERSIONS,
    COUNT_LOST_RESET,
    COUNT_DELIVERED_TOTAL,
    COUNT_CELLS_IN,
    COUNT_CELLS_OUT,
    COUNT_HDR_ERR_PORT,
    COUNT_FRAME_ERR_PORT,
    COUNT_BYTES_PAIR,
    COUNT_BLOCKED,
    COUNT_STARVED,
    COUNT_DROP_ROOM,
    COUNT_DROP_FLUSH,
    COUNT_FLUSHED,
    COUNT_FLUSHABLE,
    COUNT_DELIVERED_MC_PAIR,
    COUNT_OFFERED_MC_PAIR,
    COUNT_MC_COPIES,
    COUNT_OWED_PAIR,
    COUNT_FLOW_DELIVERED,
    COUNT_FLOW_BASELINE,
    COUNT_FLOW_UPSTREAM,
    COUNT_FLOW_INSIDE,
    COUNT_BASELINE_PAIR,
    COUNT_PAUSE_SEEN,
    COUNT_LAT_BIN,
    COUNT_LAT_BIN_LOW,
    COUNT_LAT_BIN_HIGH
  } count_e;

  // cell kinds, in the order of the C model
  typedef enum int {
    KIND_GOOD,
    KIND_HDR_DEST,
    KIND_HDR_CLASS,
    KIND_HDR_LEN0,
    KIND_HDR_LEN_BIG,
    KIND_HDR_MC,
    KIND_FRAME_LONE,
    KIND_FRAME_NOLAST,
    KIND_FRAME_HDR,
    KIND_FORCED
  } kind_e;

  import "DPI-C" function void flo_model_init(
    input int mod_ports,
    input int centers,
    input int modules,
    input int classes,
    input int upstream_lag,
    input int seed
  );
  import "DPI-C" function void flo_model_restart(input int seed);
  import "DPI-C" function void flo_model_set_lag(input int lag);
  import "DPI-C" function void flo_model_set_gaps(input real probability);
  import "DPI-C" function void flo_model_clear_traffic();
  import "DPI-C" function void flo_model_set_len(
    input int cls,
    input int len
  );
  import "DPI-C" function void flo_model_add_bernoulli(
    input int  src,
    input real load,
    input real imbalance,
    input int  class_low,
    input int  class_high,
    input real burst,
    input int  start,
    input int  stop
  );
  import "DPI-C" function void flo_model_add_flow(
    input int  src,
    input int  dst,
    input int  cls,
    input real load,
    input int  start,
    input int  stop
  );
  import "DPI-C" function void flo_model_inject(
    input int src,
    input int dst,
    input int cls
  );
  import "DPI-C" function void flo_model_inject_special(
    input int src,
    input int dst,
    input int cls,
    input int kind
  );
  import "DPI-C" function void flo_model_stop();
  import "DPI-C" function void flo_model_window(
    input int low,
    input int high
  );
  import "DPI-C" function void flo_model_clear_latency();
  import "DPI-C" function void flo_model_group(
    input int index,
    input int valid,
    input longint map
  );
  import "DPI-C" function void flo_model_group_commit(
    input int index,
    input int valid,
    input longint map,
    input int since
  );
  import "DPI-C" function void flo_model_add_multicast(
    input int  src,
    input int  group,
    input int  cls,
    input real load,
    input int  start,
    input int  stop
  );
  import "DPI-C" function void flo_model_inject_multicast(
    input int src,
    input int group,
    input int cls
  );
  import "DPI-C" function void flo_model_flush(
    input int port,
    input int on
  );
  import "DPI-C" function void flo_model_flush_seal(input int port);
  import "DPI-C" function longint flo_model_count(
    input int what,
    input int index
  );
  import "DPI-C" function void flo_model_save_baseline();
  import "DPI-C" function int flo_model_baseline_change();
  import "DPI-C" function int flo_model_midcell_ports();
  import "DPI-C" function void flo_model_finish();
  import "DPI-C" function void flo_model_report();
  import "DPI-C" function string flo_model_first_error();
  import "DPI-C" function void flo_model_add_paced(
    input int  src,
    input int  dst,
    input int  cls,
    input real load,
    input int  start,
    input int  stop
  );
  import "DPI-C" function void flo_model_save_flow_baseline();
  import "DPI-C" function int flo_model_flow_change(input int min_cells);
  import "DPI-C" function int flo_model_flow_rate_change(input int min_cells);
  import "DPI-C" function void flo_model_mark_last(
    input real keep,
    input int  from_cycle,
    input int  to_cycle
  );

  // small generator, so runs repeat in every simulator
  class flo_random;
    longint unsigned state;

    function new(int seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'hBF58_476D_1CE4_E5B9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'(((state * 64'h2545_F491_4F6C_DD1D) >> 32));
    endfunction

    function int below(int n);
      return int'(next() % n);
    endfunction
  endclass

  // egress traffic manager: m_axis_tready patterns and pause windows
  class flo_egress_tm;
    typedef enum int {
      READY_ALWAYS,
      READY_RANDOM,
      READY_STALLS
    } ready_mode_e;

    int ports;
    int classes;
    ready_mode_e mode;
    int ready_percent;
    int run_max;
    int stall_max;
    int remain[MAX_PORTS];
    bit stalled[MAX_PORTS];
    bit hold[MAX_PORTS];
    int pause_port[$];
    int pause_class[$];
    int pause_from[$];
    int pause_to[$];
    flo_random rng;

    function new(int port_count, int class_count, int seed);
      ports = port_count;
      classes = class_count;
      mode = READY_ALWAYS;
      rng = new(seed ^ 32'h0E6E_5500);
    endfunction

    function void ready_always();
      mode = READY_ALWAYS;
    endfunction

    function void ready_random(int percent);
      mode = READY_RANDOM;
      ready_percent = percent;
    endfunction

    function void ready_stalls(int run_cycles, int stall_cycles);
      mode = READY_STALLS;
      run_max = run_cycles;
      stall_max = stall_cycles;
      for (int d = 0; d < MAX_PORTS; d++) begin
        remain[d]  = 0;
        stalled[d] = 0;
      end
    endfunction

    function void add_pause(int port, int cls, int from, int to);
      pause_port.push_back(port);
      pause_class.push_back(cls);
      pause_from.push_back(from);
      pause_to.push_back(to);
    endfunction

    function void clear_pause();
      pause_port.delete();
      pause_class.delete();
      pause_from.delete();
      pause_to.delete();
    endfunction

    function void next(input int cycle, output bit [MAX_PORTS-1:0] ready,
                       output bit [MAX_PAIRS-1:0] pause);
      ready = '0;
      pause = '0;
      for (int d = 0; d < ports; d++) begin
        case (mode)
          READY_ALWAYS: ready[d] = 1'b1;
          READY_RANDOM: ready[d] = rng.below(100) < ready_percent;
          default: begin
            if (remain[d] == 0) begin
              stalled[d] = !stalled[d];
              remain[d]  = 1 + rng.below(stalled[d] ? stall_max : run_max);
            end
            remain[d]--;
            ready[d] = !stalled[d];
          end
        endcase
        if (hold[d]) ready[d] = 1'b0;
      end
      foreach (pause_port[i]) begin
        if (cycle >= pause_from[i] && cycle < pause_to[i])
          pause[pause_port[i]*classes+pause_class[i]] = 1'b1;
      end
    endfunction
  endclass

endpackage
