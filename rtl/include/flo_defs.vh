// Included inside a module body, after the parameters MOD_PORTS, CENTERS,
// MODULES and CLASSES are declared. Every name here is a localparam.

// each module uses only a subset of these names
// verilator lint_off UNUSEDPARAM

// fabric size
localparam PORTS = MOD_PORTS * MODULES;
localparam IN_W = (MOD_PORTS > 1) ? $clog2(MOD_PORTS) : 1;
localparam CM_W = (CENTERS > 1) ? $clog2(CENTERS) : 1;
localparam MOD_W = (MODULES > 1) ? $clog2(MODULES) : 1;
localparam CLASS_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;
localparam PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

// cell and beat geometry
localparam WORD_BITS = 64;
localparam CHECK_BITS = 8;
localparam CODE_BITS = WORD_BITS + CHECK_BITS;
localparam BEAT_WORDS = 8;
localparam BEAT_BITS = BEAT_WORDS * WORD_BITS;
localparam LINK_BITS = BEAT_WORDS * CODE_BITS;
localparam CELL_BITS = 2 * BEAT_BITS;
localparam CELL_CODE_BITS = 2 * LINK_BITS;
localparam MAX_PAYLOAD = 120;

// fabric header, word 0 of beat 0
localparam HDR_DEST_LSB = 0;
localparam HDR_DEST_W = 10;
localparam HDR_MC_BIT = 10;
localparam HDR_CLASS_LSB = 12;
localparam HDR_CLASS_W = 2;
localparam HDR_LEN_LSB = 16;
localparam HDR_LEN_W = 7;
localparam HDR_SRC_LSB = 24;
localparam HDR_SRC_W = 6;

// queue and location index within one module input
localparam UC_QUEUES = PORTS * CLASSES;
localparam QUEUES = UC_QUEUES + CLASSES;
localparam QUEUE_W = $clog2(QUEUES);

// control fields carried beside a cell, two SECDED words
localparam CTL_BITS = 2 * WORD_BITS;
localparam CTL_CODE_BITS = 2 * CODE_BITS;
localparam CTL_DEST_LSB = 0;
localparam CTL_DEST_W = 6;
localparam CTL_MC_BIT = 6;
localparam CTL_CLASS_LSB = 8;
localparam CTL_CLASS_W = 2;
localparam CTL_SRC_IN_LSB = 12;
localparam CTL_SRC_IN_W = 3;
localparam CTL_SRC_IM_LSB = 16;
localparam CTL_SRC_IM_W = 3;
localparam CTL_POISON_BIT = 20;
localparam CTL_LEN_LSB = 24;
localparam CTL_LEN_W = 7;
localparam CTL_STAMP_LSB = 32;
localparam CTL_STAMP_W = 32;
localparam CTL_MAP_LSB = 64;
localparam CTL_MAP_W = 64;

// return from a CM output to the source IM
localparam RET_CI_DEST_LSB = 0;
localparam RET_CI_MC_BIT = 6;
localparam RET_CI_CLASS_LSB = 7;
localparam RET_CI_SRC_IN_LSB = 9;
localparam RET_CI_W = 12;

// return from an OM port to the source CM
localparam RET_OC_MC_BIT = 0;
localparam RET_OC_CLASS_LSB = 1;
localparam RET_OC_W = 3;

// coded lanes of the return networks: bit 0 valid, then the payload, then the
// check bits of the (72,64) code shortened to these data bits
localparam LANE_DATA_CI_W = 1 + RET_CI_W;
localparam LANE_DATA_OC_W = 1 + RET_OC_W;
localparam LANE_DATA_DROP_W = 1;
localparam LANE_CI_W = LANE_DATA_CI_W + CHECK_BITS;
localparam LANE_OC_W = LANE_DATA_OC_W + CHECK_BITS;
localparam LANE_DROP_W = LANE_DATA_DROP_W + CHECK_BITS;

// link backlog level of a CM toward one (OM, class), all OMs and classes of
// one CM in one coded lane, sent every cycle to every IM
localparam LEVEL_W = 2;
localparam LEVEL_IDLE = 2'd0;
localparam LEVEL_LOW = 2'd1;
localparam LEVEL_HIGH = 2'd2;
localparam LEVEL_MAX = 2'd3;
localparam LANE_DATA_LEVEL_W = MODULES * CLASSES * LEVEL_W;
localparam LANE_LEVEL_W = LANE_DATA_LEVEL_W + CHECK_BITS;

// bank sizes per stage
localparam IM_CLASS_SHARE = 64;
localparam CM_CLASS_SHARE = 9;
localparam OM_CLASS_SHARE = 6;
localparam IM_RESERVED = QUEUES;
localparam IM_POOL = IM_CLASS_SHARE * CLASSES;
localparam IM_DEPTH = IM_RESERVED + IM_POOL;
localparam CM_RESERVED = (MOD_PORTS + 1) * CLASSES;
localparam CM_POOL = CM_CLASS_SHARE * CLASSES;
localparam CM_DEPTH = CM_RESERVED + CM_POOL;
localparam OM_RESERVED = 2 * CLASSES;
localparam OM_POOL = OM_CLASS_SHARE * CLASSES;
localparam OM_DEPTH = OM_RESERVED + OM_POOL;
localparam IM_ADDR_W = $clog2(IM_DEPTH);
localparam CM_ADDR_W = $clog2(CM_DEPTH);
localparam OM_ADDR_W = $clog2(OM_DEPTH);

// cap registers, cells above the reserved one
localparam CAP_W = 9;
localparam IM_LOC_CAP_RESET = 16;
localparam CM_LOC_CAP_RESET = CM_CLASS_SHARE;
localparam OM_LOC_CAP_RESET = OM_CLASS_SHARE;

// IM locations that released no cell for a while, and their cap
localparam PAUSE_PAIRS = 8;
localparam IM_PARK_CAP = IM_CLASS_SHARE / (PAUSE_PAIRS + 2);
localparam IM_MOVE_EPOCH = 16;

// availability contract, see AVAIL_MARGIN in flo_im_buf
localparam AVAIL_LAG = 3;

// fixed latencies in cycles
localparam RET_LAT = 2;
localparam LEVEL_LAT = 2;
localparam PAUSE_LAG = 4;
localparam PAUSE_SLACK = 2;

// slot phase
localparam PHASE_WRITE = 1'b0;
localparam PHASE_READ = 1'b1;

// dwrr
localparam QUANTUM_W = 12;
localparam QUANTUM_RESET = 256;
localparam DEFICIT_W = 14;

// timestamp, and the latency that the egress reports, saturated at its
// largest value
localparam STAMP_W = 32;
localparam LATENCY_W = 7;

// verilator lint_on UNUSEDPARAM
