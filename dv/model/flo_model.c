#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_PORTS 64
#define MAX_CLASSES 4
#define BEAT_WORDS32 16
#define CELL_WORDS64 16
#define AVAIL_LAG 3
#define PAUSE_LAG 4
#define PAUSE_SLACK 2
#define MAX_PAYLOAD 120
#define HIST_BINS 16
#define HIST_BIN_CYCLES 8
#define HISTORY 16
#define MAX_GENERATORS 512
#define MAX_SPECIAL 64
#define MAX_GROUPS 1024
#define GROUP_VERSIONS 4
#define NONE (-1)

#define HDR_DEST_MASK 0x3FFull
#define HDR_MC_BIT 10
#define HDR_CLASS_LSB 12
#define HDR_LEN_LSB 16
#define HDR_SRC_LSB 24
#define HDR_SRC_MASK (0x3Full << HDR_SRC_LSB)

#define ID_MAGIC0 0xF10ull
#define ID_MAGIC1 0xF11ull

/* cell kinds */
enum {
    KIND_GOOD,
    KIND_HDR_DEST,
    KIND_HDR_CLASS,
    KIND_HDR_LEN0,
    KIND_HDR_LEN_BIG,
    KIND_HDR_MC,
    KIND_FRAME_LONE,
    KIND_FRAME_NOLAST,
    KIND_FRAME_HDR,
    KIND_FORCED,
    KIND_COUNT
};

/* cell states */
enum {
    STATE_QUEUED,
    STATE_SENDING,
    STATE_ACCEPTED,
    STATE_DELIVERED,
    STATE_DISCARDED,
    STATE_LOST,
    STATE_DROPPED,
    STATE_NEVER_SENT,
    STATE_FLUSHED
};

/* ingress framing states */
enum { FRAME_FIRST, FRAME_SECOND, FRAME_DISCARD };

/* generator kinds */
enum { GEN_BERNOULLI, GEN_FLOW, GEN_MULTICAST, GEN_PACED };

/* counters read back by the testbench */
enum {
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
};

typedef struct {
    uint64_t header;
    int32_t generated;
    int32_t start;
    int32_t offer;
    int32_t next;
    int32_t flow_next;
    uint32_t seq;
    uint8_t src;
    uint8_t dst;
    uint8_t cls;
    uint8_t kind;
    uint8_t state;
    uint8_t legal;
    uint8_t multicast;
    uint8_t group_ok;
    uint8_t flushable;
    uint8_t copies;
    uint8_t counted;
    uint16_t group;
    int32_t parent;
    int32_t first_copy;
    uint8_t poisoned;
} cell_t;

typedef struct {
    int32_t head;
    int32_t tail;
    int32_t count;
} list_t;

typedef struct {
    int kind;
    int src;
    double load;
    double imbalance;
    int class_low;
    int class_high;
    int dst;
    double burst;
    int start;
    int stop;
    double credit;
    double keep;
    double kept;
    int hold_from;
    int hold_until;
    int held;
    int remain[MAX_PORTS];
    int burst_dst[MAX_PORTS];
    int burst_cls[MAX_PORTS];
} generator_t;

typedef struct {
    int32_t id;
    int index;
    int last;
} beat_t;

typedef struct {
    /* upstream */
    list_t voq[MAX_PORTS * MAX_CLASSES + MAX_CLASSES];
    int nonempty[MAX_CLASSES];
    int rr[MAX_CLASSES];
    int32_t special[MAX_SPECIAL];
    int special_head;
    int special_count;
    beat_t beats[4];
    int beat_count;
    int gap;
    /* ingress as the specification frames it */
    int frame_state;
    int32_t frame_id;
    int frame_index;
    uint64_t frame_header;
    int frame_legal;
    int frame_start;
    int32_t last_start[MAX_PORTS * MAX_CLASSES + MAX_CLASSES];
    /* output side */
    int out_state;
    int32_t out_id;
    int32_t out_offer;
    uint32_t out_beat0[BEAT_WORDS32];
    /* counts */
    long hdr_err;
    long frame_err;
    long hdr_err_since_reset;
    long frame_err_since_reset;
    uint32_t seq[MAX_PORTS * MAX_CLASSES];
    uint32_t mc_seq[MAX_CLASSES];
    long mc_owed;
} port_t;

typedef struct {
    int32_t *time;
    int head;
    int count;
    int size;
} oq_fifo_t;

static struct {
    int mod_ports, centers, modules, classes, ports;
    int upstream_lag, sched_lag, window_k;
    uint64_t rng;
    int now;
    int epoch;
    int last_reset;
    int in_reset;
    double gap_prob;

    cell_t *cells;
    int32_t ncells, cap_cells;

    port_t port[MAX_PORTS];
    list_t flow[MAX_PORTS * MAX_PORTS * MAX_CLASSES];

    generator_t gen[MAX_GENERATORS];
    int ngen;

    int history_cycle[HISTORY];
    uint32_t *hist_uc[HISTORY];
    uint32_t hist_mc[HISTORY][(MAX_PORTS * MAX_CLASSES + 31) / 32];
    uint32_t hist_pool[HISTORY][(MAX_PORTS * MAX_CLASSES + 31) / 32];

    /* pause bookkeeping per (port, class) */
    int pause_run[MAX_PORTS * MAX_CLASSES];
    int pause_begun[MAX_PORTS * MAX_CLASSES];
    int32_t pause_last[MAX_PORTS * MAX_CLASSES];
    int pause_seen[MAX_PORTS * MAX_CLASSES];
    int pause_flagged[MAX_PORTS * MAX_CLASSES];
    int leak_flagged[MAX_PORTS];

    /* group table hook for multicast */
    uint8_t group_valid[MAX_GROUPS];
    uint64_t group_map[MAX_GROUPS];

    /* commits as the block sees them, the newest last, each from its commit cycle on */
    struct {
        int since;
        uint8_t valid;
        uint64_t map;
    } group_version[MAX_GROUPS][GROUP_VERSIONS];
    uint8_t group_versions[MAX_GROUPS];
    list_t mcflow[MAX_PORTS * MAX_PORTS * MAX_CLASSES];

    /* flush */
    uint8_t flush_on[MAX_PORTS];
    long drop_flush[MAX_PORTS * MAX_CLASSES];
    long flushed, flushable;
    long delivered_mc_pair[MAX_PORTS * MAX_CLASSES];
    long offered_mc_pair[MAX_PORTS * MAX_CLASSES];
    long mc_copies;

    /* measurement window */
    int window_low, window_high;
    long offered, delivered, delivered_total;
    long offered_pair[MAX_PORTS * MAX_CLASSES];
    long delivered_pair[MAX_PORTS * MAX_CLASSES];
    long bytes_pair[MAX_PORTS * MAX_CLASSES];
    long delivered_src[MAX_PORTS];
    long delivered_dst[MAX_PORTS];
    long baseline_pair[MAX_PORTS * MAX_CLASSES];
    long cells_in[MAX_PORTS * MAX_CLASSES];
    long cells_out[MAX_PORTS * MAX_CLASSES];
    long drop_room[MAX_PORTS * MAX_CLASSES];
    int baseline_valid;

    /* latency */
    long lat_max[MAX_CLASSES], lat_min[MAX_CLASSES], lat_cells[MAX_CLASSES];
    /* the histogram registers' bins, of every unicast cell and multicast copy sent, with the
       shortest and longest latency that fell in each */
    long lat_bin[MAX_CLASSES][HIST_BINS];
    long lat_bin_low[MAX_CLASSES][HIST_BINS], lat_bin_high[MAX_CLASSES][HIST_BINS];
    double lat_sum[MAX_CLASSES];
    oq_fifo_t oq[MAX_PORTS * MAX_CLASSES];
    int oq_free[MAX_PORTS];
    int oq_turn[MAX_PORTS];
    long oq_max[MAX_CLASSES], oq_cells[MAX_CLASSES];
    double oq_sum[MAX_CLASSES];

    long blocked_cycles;
    long starved_cycles;
    long room_drops, illegal, pending, backlog, accepted, lost_reset, inversions;
    long errors;
    char first_error[512];
    int verbose;
    int fixed_len[MAX_CLASSES];
} m;

#define FLOW_SAMPLE_CYCLES 250
#define FLOW_SAMPLES_MAX 400

/* cells per (source, destination, class) delivered in the window, and a saved copy; the
   counts per FLOW_SAMPLE_CYCLES of the window as well, when it is short enough */
static struct {
    long delivered[MAX_PORTS * MAX_PORTS * MAX_CLASSES];
    long baseline[MAX_PORTS * MAX_PORTS * MAX_CLASSES];
    int valid;
    int span;
    int bins;
    int *binned;
    int baseline_span;
    int baseline_bins;
    int *baseline_binned;
} flows;

static uint64_t rng_next(void)
{
    uint64_t x = m.rng;
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    m.rng = x;
    return x * 0x2545F4914F6CDD1Dull;
}

static double rng_unit(void) { return (double)(rng_next() >> 11) / 9007199254740992.0; }

static int rng_below(int n) { return (int)(rng_next() % (uint64_t)n); }

static uint64_t mix64(uint64_t x)
{
    x ^= x >> 33;
    x *= 0xFF51AFD7ED558CCDull;
    x ^= x >> 33;
    x *= 0xC4CEB9FE1A85EC53ull;
    x ^= x >> 33;
    return x;
}

static void fail(const char *format, ...)
{
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (m.errors == 0) snprintf(m.first_error, sizeof m.first_error, "%s", text);
    if (m.errors < 20) printf("model error at cycle %d: %s\n", m.now, text);
    m.errors++;
}

static int bit_get(const uint32_t *v, int i) { return (v[i >> 5] >> (i & 31)) & 1; }

static void bit_put(svBitVecVal *v, int i, int value)
{
    if (value)
        v[i >> 5] |= 1u << (i & 31);
    else
        v[i >> 5] &= ~(1u << (i & 31));
}

static int locations(void) { return m.ports * m.classes + m.classes; }

static int uc_location(int dst, int cls) { return dst * m.classes + cls; }

static int flow_index(int src, int dst, int cls) { return (src * m.ports + dst) * m.classes + cls; }

/* expected cell words */

static uint64_t cell_word(int32_t id, int word)
{
    const cell_t *c = &m.cells[id];
    if (word == 0) return c->header;
    if (word == 1) return (ID_MAGIC0 << 52) | ((uint64_t)(c->seq & 0xFFFFF) << 32) | (uint32_t)id;
    /* the second beat names its cell too, with LEN 0 where a header would be, so a stray beat can never pass a header check */
    if (word == 8)
        return (ID_MAGIC1 << 52) | ((uint64_t)(c->seq & 0xFFFFF) << 32) | (((uint64_t)id >> 16 & 0xFF) << 24) |
               ((uint64_t)id & 0xFFFF);
    if (word == 2) return ((uint64_t)c->src << 16) | ((uint64_t)c->dst << 8) | c->cls;
    return mix64(((uint64_t)id << 4) ^ (uint64_t)word ^ 0x5A5A0000ull);
}

static int32_t id_from_word(uint64_t word, uint64_t magic)
{
    if ((word >> 52) != magic) return NONE;
    uint32_t id = (uint32_t)word;
    if ((int32_t)id < 0 || (int32_t)id >= m.ncells) return NONE;
    return (int32_t)id;
}

/* cells */

static int32_t cell_alloc(void)
{
    if (m.ncells == m.cap_cells) {
        m.cap_cells = m.cap_cells ? m.cap_cells * 2 : 65536;
        m.cells = (cell_t *)realloc(m.cells, sizeof(cell_t) * (size_t)m.cap_cells);
        if (!m.cells) {
            fprintf(stderr, "model: out of memory\n");
            exit(2);
        }
    }
    int32_t id = m.ncells++;
    memset(&m.cells[id], 0, sizeof(cell_t));
    m.cells[id].parent = NONE;
    m.cells[id].first_copy = NONE;
    return id;
}

static int32_t cell_new(int src, int dst, int cls, int kind)
{
    int32_t id = cell_alloc();
    cell_t *c = &m.cells[id];
    c->src = (uint8_t)src;
    c->dst = (uint8_t)dst;
    c->cls = (uint8_t)cls;
    c->kind = (uint8_t)kind;
    c->generated = m.now;
    c->start = NONE;
    c->offer = NONE;
    c->next = NONE;
    c->flow_next = NONE;
    c->state = STATE_QUEUED;
    if (kind == KIND_GOOD || kind == KIND_FORCED || kind == KIND_FRAME_LONE || kind == KIND_FRAME_NOLAST)
        c->seq = m.port[src].seq[uc_location(dst, cls)]++;

    /* header with random reserved, user and stale source bits */
    uint64_t h = rng_next();
    h &= ~(HDR_DEST_MASK | (1ull << HDR_MC_BIT) | (3ull << HDR_CLASS_LSB) | (0x7Full << HDR_LEN_LSB));
    uint64_t len = 1 + (uint64_t)rng_below(MAX_PAYLOAD);
    if (cls >= 0 && cls < MAX_CLASSES && m.fixed_len[cls]) len = (uint64_t)m.fixed_len[cls];
    uint64_t dest = (uint64_t)dst;
    uint64_t cls_field = (uint64_t)cls;
    uint64_t mc = 0;
    switch (kind) {
    case KIND_HDR_DEST: dest = (uint64_t)(m.ports + rng_below(1024 - m.ports)); break;
    case KIND_HDR_CLASS: cls_field = (uint64_t)(m.classes + rng_below(4 - m.classes)); break;
    case KIND_HDR_LEN0: len = 0; break;
    case KIND_HDR_LEN_BIG: len = MAX_PAYLOAD + 1 + (uint64_t)rng_below(127 - MAX_PAYLOAD); break;
    case KIND_HDR_MC:
        mc = 1;
        dest = (uint64_t)rng_below(1024);
        break;
    case KIND_FRAME_HDR: dest = (uint64_t)(m.ports + rng_below(1024 - m.ports)); break;
    default: break;
    }
    c->multicast = (uint8_t)mc;
    h |= dest | (mc << HDR_MC_BIT) | (cls_field << HDR_CLASS_LSB) | (len << HDR_LEN_LSB);
    c->header = h;
    return id;
}

/* the draws of cell_new for a good cell, so a cell left out keeps every later cell as it was */
static void cell_skip(void)
{
    rng_next();
    rng_below(MAX_PAYLOAD);
}

static int32_t cell_new_multicast(int src, int group, int cls)
{
    int32_t id = cell_new(src, 0, cls, KIND_GOOD);
    cell_t *c = &m.cells[id];
    m.port[src].seq[uc_location(0, cls)]--;
    c->seq = m.port[src].mc_seq[cls]++;
    c->multicast = 1;
    c->group = (uint16_t)group;
    c->header = (c->header & ~HDR_DEST_MASK) | (uint64_t)(group & HDR_DEST_MASK) | (1ull << HDR_MC_BIT);
    return id;
}

static uint64_t port_mask(void) { return m.ports >= 64 ? ~0ull : (1ull << m.ports) - 1; }

static void group_commit(int index, int valid, uint64_t map, int since)
{
    if (index < 0 || index >= MAX_GROUPS) return;
    map &= port_mask();
    if (map == 0) valid = 0;
    int n = m.group_versions[index];
    if (n == GROUP_VERSIONS) {
        memmove(&m.group_version[index][0], &m.group_version[index][1], sizeof m.group_version[index][0] * (GROUP_VERSIONS - 1));
        n--;
    }
    m.group_version[index][n].since = since;
    m.group_version[index][n].valid = (uint8_t)valid;
    m.group_version[index][n].map = valid ? map : 0;
    m.group_versions[index] = (uint8_t)(n + 1);
    m.group_valid[index] = (uint8_t)valid;
    m.group_map[index] = valid ? map : 0;
}

/* member set of a group for a header accepted in cycle t, 0 when invalid */
static uint64_t group_lookup(int index, int t)
{
    if (index < 0 || index >= MAX_GROUPS) return 0;
    for (int v = m.group_versions[index] - 1; v >= 0; v--)
        if (m.group_version[index][v].since <= t) return m.group_version[index][v].map;
    return 0;
}

static void list_push(list_t *l, int32_t id, int flow_link)
{
    if (flow_link)
        m.cells[id].flow_next = NONE;
    else
        m.cells[id].next = NONE;
    if (l->tail == NONE) {
        l->head = id;
    } else if (flow_link) {
        m.cells[l->tail].flow_next = id;
    } else {
        m.cells[l->tail].next = id;
    }
    l->tail = id;
    l->count++;
}

static int32_t list_pop(list_t *l, int flow_link)
{
    int32_t id = l->head;
    if (id == NONE) return NONE;
    l->head = flow_link ? m.cells[id].flow_next : m.cells[id].next;
    if (l->head == NONE) l->tail = NONE;
    l->count--;
    return id;
}

static void list_clear(list_t *l)
{
    l->head = NONE;
    l->tail = NONE;
    l->count = 0;
}

static int in_window(void) { return m.now >= m.window_low && m.now < m.window_high; }

static void enqueue_good(int src, int dst, int cls)
{
    port_t *p = &m.port[src];
    int32_t id = cell_new(src, dst, cls, KIND_GOOD);
    int loc = uc_location(dst, cls);
    if (p->voq[loc].count == 0) p->nonempty[cls]++;
    list_push(&p->voq[loc], id, 0);
    m.backlog++;
    if (in_window()) {
        m.offered++;
        m.offered_pair[loc]++;
    }
}

static void enqueue_multicast(int src, int group, int cls)
{
    port_t *p = &m.port[src];
    int32_t id = cell_new_multicast(src, group, cls);
    int loc = m.ports * m.classes + cls;
    if (p->voq[loc].count == 0) p->nonempty[cls]++;
    list_push(&p->voq[loc], id, 0);
    m.backlog++;
    if (in_window()) {
        uint64_t map = group_lookup(group, m.now);
        for (int d = 0; d < m.ports; d++)
            if (map >> d & 1) m.offered_mc_pair[d * m.classes + cls]++;
    }
}

static void enqueue_special(int src, int32_t id)
{
    port_t *p = &m.port[src];
    if (p->special_count == MAX_SPECIAL) {
        fail("special queue of port %d overflows", src);
        return;
    }
    p->special[(p->special_head + p->special_count) % MAX_SPECIAL] = id;
    p->special_count++;
    m.backlog++;
}

/* availability history */

static int history_valid(int s) { return s >= 0 && m.history_cycle[s % HISTORY] == s; }

static int avail_location(int s, int port, int loc)
{
    int slot = s % HISTORY;
    if (loc < m.ports * m.classes) return bit_get(m.hist_uc[slot], port * m.ports * m.classes + loc);
    return bit_get(m.hist_mc[slot], port * m.classes + (loc - m.ports * m.classes));
}

static int avail_pool(int s, int port, int cls) { return bit_get(m.hist_pool[s % HISTORY], port * m.classes + cls); }

/* rule a or rule b with the bits of cycle s, for a start in cycle t */
static int allowed_at(int s, int t, int port, int loc, int cls)
{
    (void)t;
    if (!history_valid(s)) return 0;
    if (!avail_location(s, port, loc)) return 0;
    if (avail_pool(s, port, cls)) return 1;
    return m.port[port].last_start[loc] < s - 2;
}

static int contract_obliged(int t, int port, int loc, int cls)
{
    for (int s = t - m.upstream_lag; s <= t; s++)
        if (allowed_at(s, t, port, loc, cls)) return 1;
    return 0;
}

static int header_location(uint64_t h, int *loc, int *cls)
{
    int dest = (int)(h & HDR_DEST_MASK);
    int c = (int)((h >> HDR_CLASS_LSB) & 3);
    int mc = (int)((h >> HDR_MC_BIT) & 1);
    if (c >= m.classes) return 0;
    *cls = c;
    if (mc) {
        *loc = m.ports * m.classes + c;
        return 1;
    }
    if (dest >= m.ports) return 0;
    *loc = uc_location(dest, c);
    return 1;
}

static int header_ok(uint64_t h, uint64_t map)
{
    int dest = (int)(h & HDR_DEST_MASK);
    int c = (int)((h >> HDR_CLASS_LSB) & 3);
    int len = (int)((h >> HDR_LEN_LSB) & 0x7F);
    int mc = (int)((h >> HDR_MC_BIT) & 1);
    if (!mc && dest >= m.ports) return 0;
    if (c >= m.classes) return 0;
    if (len == 0 || len > MAX_PAYLOAD) return 0;
    if (mc && (dest >= MAX_GROUPS || map == 0)) return 0;
    return 1;
}

/* ideal output-queued switch on the same arrivals */

static void oq_push(int dst, int cls, int32_t time)
{
    oq_fifo_t *q = &m.oq[dst * m.classes + cls];
    if (q->count == q->size) {
        int size = q->size ? q->size * 2 : 64;
        int32_t *t = (int32_t *)malloc(sizeof(int32_t) * (size_t)size);
        for (int i = 0; i < q->count; i++) t[i] = q->time[(q->head + i) % q->size];
        free(q->time);
        q->time = t;
        q->head = 0;
        q->size = size;
    }
    q->time[(q->head + q->count) % q->size] = time;
    q->count++;
}

static void oq_depart(int d, int p)
{
    oq_fifo_t *q = &m.oq[d * m.classes + p];
    long wait = m.now - q->time[q->head];
    q->head = (q->head + 1) % q->size;
    q->count--;
    if (wait > m.oq_max[p]) m.oq_max[p] = wait;
    m.oq_sum[p] += (double)wait;
    m.oq_cells[p]++;
    m.oq_free[d] = m.now + 2;
}

static int oq_ready(int d, int p)
{
    oq_fifo_t *q = &m.oq[d * m.classes + p];
    return q->count && q->time[q->head] <= m.now;
}

/* class 0 first, the others in turn */
static void oq_cycle(void)
{
    for (int d = 0; d < m.ports; d++) {
        if (m.oq_free[d] > m.now) continue;
        if (oq_ready(d, 0)) {
            oq_depart(d, 0);
            continue;
        }
        for (int k = 1; k < m.classes; k++) {
            int p = 1 + (m.oq_turn[d] + k - 1) % (m.classes - 1);
            if (!oq_ready(d, p)) continue;
            oq_depart(d, p);
            m.oq_turn[d] = p;
            break;
        }
    }
}

/* latency from the first beat in to the first beat offered, binned as the histogram registers */
static void hist_count(int cls, long latency)
{
    int bin = latency / HIST_BIN_CYCLES < HIST_BINS - 1 ? (int)(latency / HIST_BIN_CYCLES) : HIST_BINS - 1;
    if (bin < 0) bin = 0;
    if (m.lat_bin[cls][bin] == 0 || latency < m.lat_bin_low[cls][bin]) m.lat_bin_low[cls][bin] = latency;
    if (m.lat_bin[cls][bin] == 0 || latency > m.lat_bin_high[cls][bin]) m.lat_bin_high[cls][bin] = latency;
    m.lat_bin[cls][bin]++;
}

/* ingress outcome of one accepted beat, from the framing and header rules */

static void admit(int port, int32_t id, int legal)
{
    cell_t *c = &m.cells[id];
    if (legal) m.cells_in[port * m.classes + c->cls]++;
    c->state = STATE_ACCEPTED;
    c->legal = (uint8_t)legal;
    m.accepted++;
    if (legal)
        m.pending++;
    else
        m.illegal++;
    if (legal && m.flush_on[c->dst]) {
        c->flushable = 1;
        m.pending--;
        m.flushable++;
    }
    list_push(&m.flow[flow_index(port, c->dst, c->cls)], id, 1);
    oq_push(c->dst, c->cls, c->start);
}

/* one copy per member, each queued on its own (source, member, class) list */
static void admit_multicast(int port, int32_t id, int legal, uint64_t map)
{
    int32_t first = m.ncells;
    int copies = 0;
    for (int d = 0; d < m.ports; d++) {
        if (!(map >> d & 1)) continue;
        int32_t copy = cell_alloc();
        m.cells[copy] = m.cells[id];
        cell_t *e = &m.cells[copy];
        e->dst = (uint8_t)d;
        e->parent = id;
        e->first_copy = NONE;
        e->state = STATE_ACCEPTED;
        e->legal = (uint8_t)legal;
        e->flushable = (uint8_t)(legal && m.flush_on[d]);
        if (!legal)
            m.illegal++;
        else if (e->flushable)
            m.flushable++;
        else
            m.pending++;
        list_push(&m.mcflow[flow_index(port, d, e->cls)], copy, 1);
        oq_push(d, e->cls, e->start);
        copies++;
    }
    cell_t *c = &m.cells[id];
    if (legal) m.cells_in[port * m.classes + c->cls]++;
    c->state = STATE_ACCEPTED;
    c->legal = (uint8_t)legal;
    c->first_copy = first;
    c->copies = (uint8_t)copies;
    c->counted = 0;
    m.accepted++;
    m.port[port].mc_owed++;
}

/* a copy has left, was flushed or was found dropped */
static void copy_done(int32_t copy)
{
    int32_t parent = m.cells[copy].parent;
    if (parent == NONE) return;
    cell_t *c = &m.cells[parent];
    if (++c->counted == c->copies) m.port[c->src].mc_owed--;
}

static void uncount(const cell_t *e)
{
    if (e->poisoned) return;
    if (!e->legal)
        m.illegal--;
    else if (e->flushable)
        m.flushable--;
    else
        m.pending--;
}

static void flush_one(int32_t id)
{
    cell_t *e = &m.cells[id];
    uncount(e);
    e->state = STATE_FLUSHED;
    m.drop_flush[e->dst * m.classes + e->cls]++;
    m.flushed++;
    copy_done(id);
}

/* an entry skipped by a later delivery, or left at the end, that was started against the contract */
static void room_dropped(int32_t id)
{
    cell_t *e = &m.cells[id];
    uncount(e);
    e->state = STATE_DROPPED;
    copy_done(id);
    if (e->parent != NONE) {
        if (m.cells[e->parent].group_ok) return;
        m.cells[e->parent].group_ok = 1;
    }
    m.room_drops++;
    m.drop_room[e->src * m.classes + e->cls]++;
}

/* a poisoned entry passed by a later delivery or left at the end: the egress dropped it */
static void poison_settle(int32_t id)
{
    m.cells[id].state = STATE_DROPPED;
    copy_done(id);
}

static void discard(int32_t id)
{
    if (id == NONE) return;
    if (m.cells[id].state == STATE_SENDING) m.cells[id].state = STATE_DISCARDED;
}

static void ingress_beat(int port, const beat_t *b)
{
    port_t *p = &m.port[port];
    cell_t *c = &m.cells[b->id];
    switch (p->frame_state) {
    case FRAME_FIRST: {
        int loc, cls;
        int legal = 0;
        uint64_t header = cell_word(b->id, b->index * 8);
        if (header_location(header, &loc, &cls)) {
            legal = contract_obliged(m.now, port, loc, cls);
            p->last_start[loc] = m.now;
        }
        if (b->index == 0) c->start = m.now;
        p->frame_start = m.now;
        if (b->last) {
            p->frame_err++;
            p->frame_err_since_reset++;
            if (b->index == 0) discard(b->id);
            break;
        }
        p->frame_state = FRAME_SECOND;
        p->frame_id = b->id;
        p->frame_index = b->index;
        p->frame_header = header;
        p->frame_legal = legal;
        break;
    }
    case FRAME_SECOND: {
        if (!b->last) {
            p->frame_err++;
            p->frame_err_since_reset++;
            if (p->frame_index == 0) discard(p->frame_id);
            p->frame_state = FRAME_DISCARD;
            break;
        }
        p->frame_state = FRAME_FIRST;
        uint64_t map = 0;
        if ((p->frame_header >> HDR_MC_BIT) & 1) map = group_lookup((int)(p->frame_header & HDR_DEST_MASK), p->frame_start);
        if (!header_ok(p->frame_header, map)) {
            p->hdr_err++;
            p->hdr_err_since_reset++;
            if (p->frame_index == 0) discard(p->frame_id);
            break;
        }
        if (b->id != p->frame_id || p->frame_index != 0 || b->index != 1) {
            fail("port %d: model cannot predict a cell made of beats of two cells", port);
            break;
        }
        if (c->multicast)
            admit_multicast(port, b->id, p->frame_legal, map);
        else
            admit(port, b->id, p->frame_legal);
        break;
    }
    default:
        if (b->last) p->frame_state = FRAME_FIRST;
        break;
    }
}

int flo_model_midcell_ports(void)
{
    int count = 0;
    for (int g = 0; g < m.ports; g++) count += m.port[g].frame_state == FRAME_SECOND;
    return count;
}

/* upstream scheduler */

static int sched_allowed(int port, int loc, int cls)
{
    int s = m.now - m.sched_lag;
    return allowed_at(s, m.now, port, loc, cls);
}

static void push_beat(port_t *p, int32_t id, int index, int last)
{
    p->beats[p->beat_count].id = id;
    p->beats[p->beat_count].index = index;
    p->beats[p->beat_count].last = last;
    p->beat_count++;
}

static void push_cell_beats(port_t *p, int32_t id)
{
    cell_t *c = &m.cells[id];
    c->state = STATE_SENDING;
    p->beat_count = 0;
    switch (c->kind) {
    case KIND_FRAME_LONE:
        push_beat(p, id, 0, 1);
        break;
    case KIND_FRAME_NOLAST:
    case KIND_FRAME_HDR:
        push_beat(p, id, 0, 0);
        push_beat(p, id, 1, 0);
        push_beat(p, id, 1, 1);
        break;
    default:
        push_beat(p, id, 0, 0);
        push_beat(p, id, 1, 1);
        break;
    }
    m.backlog--;
}

static void schedule_port(int port)
{
    port_t *p = &m.port[port];
    if (p->beat_count) return;

    if (p->special_count) {
        int32_t id = p->special[p->special_head];
        cell_t *c = &m.cells[id];
        int loc, cls;
        int go = 1;
        if (c->kind != KIND_FORCED && header_location(c->header, &loc, &cls)) go = sched_allowed(port, loc, cls);
        if (go) {
            p->special_head = (p->special_head + 1) % MAX_SPECIAL;
            p->special_count--;
            push_cell_beats(p, id);
            return;
        }
    }

    int waiting = 0;
    for (int cls = 0; cls < m.classes; cls++) {
        if (!p->nonempty[cls]) continue;
        waiting = 1;
        for (int k = 0; k <= m.ports; k++) {
            int d = (p->rr[cls] + k) % (m.ports + 1);
            int loc = d == m.ports ? m.ports * m.classes + cls : uc_location(d, cls);
            if (!p->voq[loc].count || !sched_allowed(port, loc, cls)) continue;
            int32_t id = list_pop(&p->voq[loc], 0);
            if (p->voq[loc].count == 0) p->nonempty[cls]--;
            p->rr[cls] = (d + 1) % (m.ports + 1);
            push_cell_beats(p, id);
            return;
        }
    }
    if (waiting && in_window()) m.blocked_cycles++;
}

/* traffic */

static void generate(void)
{
    if ((m.now - m.epoch) & 1) return;
    for (int g = 0; g < m.ngen; g++) {
        generator_t *gen = &m.gen[g];
        if (gen->held && m.now >= gen->hold_until)
            for (; gen->held > 0; gen->held--) enqueue_good(gen->src, gen->dst, gen->class_low);
        if (m.now < gen->start || (gen->stop >= 0 && m.now >= gen->stop)) continue;
        int hold = m.now >= gen->hold_from && m.now < gen->hold_until;
        for (int src = 0; src < m.ports; src++) {
            if (gen->src >= 0 && gen->src != src) continue;
            if (gen->kind == GEN_MULTICAST) {
                if (gen->load >= 1.0 || rng_unit() < gen->load) enqueue_multicast(src, gen->dst, gen->class_low);
                continue;
            }
            if (gen->kind == GEN_PACED) {
                gen->credit += gen->load;
                if (gen->credit >= 1.0) {
                    gen->credit -= 1.0;
                    gen->kept += gen->keep;
                    if (gen->kept < 1.0 || hold)
                        cell_skip();
                    else
                        enqueue_good(src, gen->dst, gen->class_low);
                    if (gen->kept >= 1.0) {
                        gen->kept -= 1.0;
                        gen->held += hold;
                    }
                }
                continue;
            }
            if (gen->kind == GEN_FLOW) {
                double draw = gen->load >= 1.0 ? 0.0 : rng_unit();
                if (draw < gen->load) {
                    if (draw >= gen->load * gen->keep || hold)
                        cell_skip();
                    else
                        enqueue_good(src, gen->dst, gen->class_low);
                    gen->held += hold && draw < gen->load * gen->keep;
                }
                continue;
            }
            int span = gen->class_high - gen->class_low + 1;
            if (gen->remain[src] > 0) {
                gen->remain[src]--;
                enqueue_good(src, gen->burst_dst[src], gen->burst_cls[src]);
                continue;
            }
            double start_prob = gen->load;
            if (gen->burst > 1.0) start_prob = gen->load / (gen->burst * (1.0 - gen->load) + gen->load);
            if (rng_unit() >= start_prob) continue;
            int dst;
            if (rng_unit() < gen->imbalance)
                dst = src;
            else
                dst = rng_below(m.ports);
            int cls = gen->class_low + rng_below(span);
            if (gen->burst > 1.0) {
                int length = 1;
                while (rng_unit() > 1.0 / gen->burst && length < 4096) length++;
                gen->remain[src] = length - 1;
                gen->burst_dst[src] = dst;
                gen->burst_cls[src] = cls;
            }
            enqueue_good(src, dst, cls);
        }
    }
}

/* output side */

static void cell_words_expected(int32_t id, uint64_t *words)
{
    for (int w = 0; w < CELL_WORDS64; w++) words[w] = cell_word(id, w);
    words[0] = (words[0] & ~HDR_SRC_MASK) | ((uint64_t)m.cells[id].src << HDR_SRC_LSB);
}

static uint64_t beat_word(const uint32_t *beat, int w) { return (uint64_t)beat[2 * w] | ((uint64_t)beat[2 * w + 1] << 32); }

static void deliver(int port, const uint32_t *beat0, const uint32_t *beat1)
{
    uint64_t word1 = beat_word(beat0, 1);
    int32_t id = id_from_word(word1, ID_MAGIC0);
    if (id == NONE) {
        fail("port %d: cell with no known identity delivered (word 1 %016llx)", port, (unsigned long long)word1);
        return;
    }
    cell_t *c = &m.cells[id];
    static const char *state_names[] = {"never started", "not accepted", "accepted", "already delivered",
                                        "discarded by the ingress", "lost in a reset", "dropped", "never sent",
                                        "flushed"};
    if (c->state != STATE_ACCEPTED) {
        fail("port %d: cell %d (src %d dst %d class %d seq %u%s) delivered but it was %s", port, id, c->src,
             c->multicast ? c->group : c->dst, c->cls, c->seq, c->multicast ? " multicast" : "",
             state_names[c->state]);
        return;
    }

    /* the entry this delivery settles: the cell, or its copy for this port */
    int32_t entry = id;
    list_t *flow;
    if (c->multicast) {
        entry = NONE;
        for (int k = 0; k < c->copies; k++)
            if (m.cells[c->first_copy + k].dst == port) entry = c->first_copy + k;
        if (entry == NONE) {
            uint64_t map = 0;
            for (int k = 0; k < c->copies; k++) map |= 1ull << m.cells[c->first_copy + k].dst;
            fail("port %d: multicast cell %d (src %d group %d class %d seq %u, accepted cycle %d) delivered outside "
                 "its member set %llx",
                 port, id, c->src, c->group, c->cls, c->seq, c->start, (unsigned long long)map);
            return;
        }
        if (m.cells[entry].state != STATE_ACCEPTED) {
            fail("port %d: copy of multicast cell %d (src %d group %d class %d seq %u) delivered but it was %s", port,
                 id, c->src, c->group, c->cls, c->seq, state_names[m.cells[entry].state]);
            return;
        }
        flow = &m.mcflow[flow_index(c->src, port, c->cls)];
    } else {
        if (c->dst != port)
            fail("port %d: cell %d for port %d delivered here (src %d class %d)", port, id, c->dst, c->src, c->cls);
        flow = &m.flow[flow_index(c->src, c->dst, c->cls)];
    }

    uint64_t expect[CELL_WORDS64];
    cell_words_expected(id, expect);
    for (int w = 0; w < CELL_WORDS64; w++) {
        uint64_t seen = w < 8 ? beat_word(beat0, w) : beat_word(beat1, w - 8);
        if (seen != expect[w]) {
            fail("port %d: cell %d (src %d dst %d class %d seq %u) word %d expected %016llx seen %016llx", port, id,
                 c->src, c->multicast ? c->group : c->dst, c->cls, c->seq, w, (unsigned long long)expect[w],
                 (unsigned long long)seen);
            break;
        }
    }

    if (m.cells[entry].poisoned)
        fail("port %d: cell %d (src %d dst %d class %d seq %u) delivered after an uncorrectable error", port, id,
             c->src, port, c->cls, c->seq);

    /* order within (source, destination, class), multicast copies apart from unicast */
    while (flow->head != NONE && flow->head != entry) {
        int32_t early = list_pop(flow, 1);
        cell_t *e = &m.cells[early];
        if (e->poisoned) {
            poison_settle(early);
        } else if (e->flushable) {
            flush_one(early);
        } else if (e->legal) {
            fail("flow src %d dst %d class %d%s: seq %u delivered while seq %u (accepted cycle %d) is missing", c->src,
                 port, c->cls, c->multicast ? " multicast" : "", c->seq, e->seq, e->start);
            uncount(e);
            e->state = STATE_LOST;
            copy_done(early);
        } else {
            room_dropped(early);
        }
    }
    if (flow->head != entry) {
        fail("flow src %d dst %d class %d: seq %u not in its pending list", c->src, port, c->cls, c->seq);
        return;
    }
    list_pop(flow, 1);
    cell_t *e = &m.cells[entry];
    e->state = STATE_DELIVERED;
    uncount(e);
    copy_done(entry);
    /* a cell started against the contract shows it was admitted only by leaving */
    if (!e->legal) {
        if (e->parent == NONE)
            m.cells_in[c->src * m.classes + c->cls]++;
        else if (!c->group_ok) {
            c->group_ok = 1;
            m.cells_in[c->src * m.classes + c->cls]++;
        }
    }
    m.delivered_total++;
    m.cells_out[port * m.classes + c->cls]++;
    hist_count(c->cls, m.port[port].out_offer - c->start);
    if (c->multicast) {
        m.mc_copies++;
        if (in_window()) m.delivered_mc_pair[port * m.classes + c->cls]++;
        return;
    }

    long latency = c->offer - c->start;
    if (latency > m.lat_max[c->cls]) m.lat_max[c->cls] = latency;
    if (latency < m.lat_min[c->cls]) m.lat_min[c->cls] = latency;
    m.lat_sum[c->cls] += (double)latency;
    m.lat_cells[c->cls]++;
    if (in_window()) {
        m.delivered++;
        m.delivered_pair[c->dst * m.classes + c->cls]++;
        m.bytes_pair[c->dst * m.classes + c->cls] += (long)((c->header >> HDR_LEN_LSB) & 0x7F);
        m.delivered_src[c->src]++;
        m.delivered_dst[c->dst]++;
        flows.delivered[flow_index(c->src, c->dst, c->cls)]++;
        if (flows.binned)
            flows.binned[(long)flow_index(c->src, c->dst, c->cls) * flows.bins +
                         (m.now - m.window_low) / FLOW_SAMPLE_CYCLES]++;
    }
}

static void output_cycle(int port, int valid, int last, int ready, const uint32_t *data)
{
    port_t *p = &m.port[port];
    if (!valid) return;
    if (p->out_state == 0) {
        int32_t id = id_from_word(beat_word(data, 1), ID_MAGIC0);
        int cls = (int)((beat_word(data, 0) >> HDR_CLASS_LSB) & 3);
        int fresh = p->out_id == NONE;
        if (fresh) {
            p->out_id = id;
            p->out_offer = m.now;
            if (id != NONE && m.cells[id].offer == NONE) m.cells[id].offer = m.now;
        }
        if (cls < m.classes) {
            int pair = port * m.classes + cls;
            if (m.pause_run[pair] > PAUSE_LAG && id != m.pause_last[pair]) {
                m.pause_last[pair] = id;
                m.pause_begun[pair]++;
                if (m.pause_begun[pair] > PAUSE_SLACK && !m.pause_flagged[pair]) {
                    m.pause_flagged[pair] = 1;
                    fail("pause of port %d class %d: cell %d is cell %d to begin after %d paused cycles", port, cls, id,
                         m.pause_begun[pair], PAUSE_LAG);
                }
            }
            if (fresh && cls > 0 && m.pause_run[port * m.classes] == 0) {
                for (int s = 0; s < m.ports; s++) {
                    int32_t head = m.flow[flow_index(s, port, 0)].head;
                    if (head != NONE && m.cells[head].start < m.now - 32) {
                        m.inversions++;
                        break;
                    }
                }
            }
        }
    }
    if (!ready) return;
    if (p->out_state == 0) {
        if (last) fail("port %d: first beat of an output cell has tlast high", port);
        memcpy(p->out_beat0, data, sizeof p->out_beat0);
        p->out_state = 1;
    } else {
        if (!last) fail("port %d: second beat of an output cell has tlast low", port);
        deliver(port, p->out_beat0, data);
        p->out_state = 0;
        p->out_id = NONE;
    }
}

/* an output idle while a cell for it, not paused, has been inside for a while */
#define OWED_AGE 64

static int output_owed(int port)
{
    for (int p = 0; p < m.classes; p++) {
        if (m.pause_run[port * m.classes + p]) continue;
        for (int s = 0; s < m.ports; s++) {
            int32_t head = m.flow[flow_index(s, port, p)].head;
            if (head != NONE && m.cells[head].legal && m.cells[head].start < m.now - OWED_AGE) return 1;
        }
    }
    return 0;
}

/* reset: everything inside the block is gone */

static void block_reset(void)
{
    for (int32_t id = 0; id < m.ncells; id++) {
        cell_t *c = &m.cells[id];
        if (c->state == STATE_ACCEPTED) {
            c->state = STATE_LOST;
            m.lost_reset++;
        }
    }
    for (int i = 0; i < m.ports * m.ports * m.classes; i++) {
        list_clear(&m.flow[i]);
        list_clear(&m.mcflow[i]);
    }
    m.pending = 0;
    m.illegal = 0;
    m.flushable = 0;
    memset(m.flush_on, 0, sizeof m.flush_on);
    memset(m.drop_flush, 0, sizeof m.drop_flush);
    memset(m.cells_in, 0, sizeof m.cells_in);
    memset(m.cells_out, 0, sizeof m.cells_out);
    memset(m.drop_room, 0, sizeof m.drop_room);
    for (int g = 0; g < m.ports; g++) {
        port_t *p = &m.port[g];
        p->hdr_err_since_reset = 0;
        p->frame_err_since_reset = 0;
        p->frame_state = FRAME_FIRST;
        p->frame_id = NONE;
        p->out_state = 0;
        p->out_id = NONE;
        p->mc_owed = 0;
    }
    memset(m.group_valid, 0, sizeof m.group_valid);
    memset(m.group_versions, 0, sizeof m.group_versions);
}

/*
 * A location with no cell owed and no start for a while is empty, so its bit must be 1, and a bank with
 * nothing owed must offer its pool. Leaks of location charges show up here long before a loss does.
 */
#define QUIET_CYCLES 24

static void check_empty_locations(int cycle)
{
    for (int g = 0; g < m.ports; g++) {
        int owed = 0;
        int quiet = 1;
        for (int d = 0; d < m.ports; d++) {
            for (int p = 0; p < m.classes; p++) {
                int loc = uc_location(d, p);
                int cells = m.flow[flow_index(g, d, p)].count;
                int recent = m.port[g].last_start[loc] >= cycle - QUIET_CYCLES;
                owed += cells;
                if (recent) quiet = 0;
                if (cells || recent || avail_location(cycle, g, loc)) continue;
                if (!m.leak_flagged[g]) {
                    m.leak_flagged[g] = 1;
                    fail("port %d location (%d, %d) holds no cell since cycle %d but its availability bit is 0", g, d,
                         p, m.port[g].last_start[loc]);
                }
            }
        }
        for (int p = 0; p < m.classes; p++) {
            int loc = m.ports * m.classes + p;
            if (m.port[g].last_start[loc] >= cycle - QUIET_CYCLES) quiet = 0;
        }
        owed += (int)m.port[g].mc_owed;
        if (owed || !quiet || m.leak_flagged[g]) continue;
        for (int p = 0; p < m.classes; p++) {
            if (avail_pool(cycle, g, p)) continue;
            m.leak_flagged[g] = 1;
            fail("port %d holds no cell but its pool bit of class %d is 0", g, p);
            break;
        }
    }
}

/* DPI entry points */

void flo_model_init(int mod_ports, int centers, int modules, int classes, int upstream_lag, int seed)
{
    for (int i = 0; i < m.ports * m.classes; i++) free(m.oq[i].time);
    for (int i = 0; i < HISTORY; i++) free(m.hist_uc[i]);
    free(m.cells);
    memset(&m, 0, sizeof m);
    m.mod_ports = mod_ports;
    m.centers = centers;
    m.modules = modules;
    m.classes = classes;
    m.ports = mod_ports * modules;
    m.upstream_lag = upstream_lag;
    m.sched_lag = upstream_lag;
    m.window_k = (upstream_lag + AVAIL_LAG + 1) / 2;
    m.rng = mix64((uint64_t)seed * 0x9E3779B97F4A7C15ull + 1);
    m.window_low = 0;
    m.window_high = 0x7FFFFFFF;
    for (int i = 0; i < HISTORY; i++) {
        m.history_cycle[i] = NONE;
        m.hist_uc[i] = (uint32_t *)calloc((size_t)(m.ports * m.ports * m.classes + 31) / 32, sizeof(uint32_t));
    }
    for (int g = 0; g < m.ports; g++) {
        port_t *p = &m.port[g];
        for (int l = 0; l < locations(); l++) {
            list_clear(&p->voq[l]);
            p->last_start[l] = -1000;
        }
        p->frame_id = NONE;
        p->out_id = NONE;
    }
    for (int i = 0; i < m.ports * m.ports * m.classes; i++) {
        list_clear(&m.flow[i]);
        list_clear(&m.mcflow[i]);
    }
    for (int p = 0; p < MAX_CLASSES; p++) m.lat_min[p] = 0x7FFFFFFF;
    for (int i = 0; i < MAX_PORTS * MAX_CLASSES; i++) m.pause_last[i] = NONE;
    m.last_reset = NONE;
}

/* start the traffic over with the same seed, for comparisons run against one baseline */
void flo_model_restart(int seed)
{
    m.rng = mix64((uint64_t)seed * 0x9E3779B97F4A7C15ull + 1);
    m.epoch = m.now + 1;
    for (int g = 0; g < m.ports; g++) {
        port_t *p = &m.port[g];
        for (int l = 0; l < locations(); l++) {
            for (int32_t id = p->voq[l].head; id != NONE; id = m.cells[id].next) m.cells[id].state = STATE_NEVER_SENT;
            list_clear(&p->voq[l]);
        }
        memset(p->nonempty, 0, sizeof p->nonempty);
        memset(p->rr, 0, sizeof p->rr);
        p->special_count = 0;
        p->beat_count = 0;
        memset(p->seq, 0, sizeof p->seq);
    }
    for (int g = 0; g < m.ngen; g++) {
        memset(m.gen[g].remain, 0, sizeof m.gen[g].remain);
        m.gen[g].credit = 0.0;
    }
    m.backlog = 0;
}

void flo_model_set_lag(int lag) { m.sched_lag = lag; }

void flo_model_set_gaps(double probability) { m.gap_prob = probability; }

void flo_model_clear_traffic(void) { m.ngen = 0; }

/* every new cell of class cls carries this LEN, or a random one for 0 */
void flo_model_set_len(int cls, int len)
{
    if (cls >= 0 && cls < MAX_CLASSES) m.fixed_len[cls] = len;
}

/* a generator at every source (src < 0) or one; starts and stops are cycles, stop < 0 runs for ever */
void flo_model_add_bernoulli(int src, double load, double imbalance, int class_low, int class_high, double burst,
                             int start, int stop)
{
    if (m.ngen == MAX_GENERATORS) {
        fail("too many generators");
        return;
    }
    generator_t *g = &m.gen[m.ngen++];
    memset(g, 0, sizeof *g);
    g->kind = GEN_BERNOULLI;
    g->src = src;
    g->load = load;
    g->imbalance = imbalance;
    g->class_low = class_low;
    g->class_high = class_high;
    g->burst = burst;
    g->start = start;
    g->stop = stop;
}

void flo_model_add_flow(int src, int dst, int cls, double load, int start, int stop)
{
    if (m.ngen == MAX_GENERATORS) {
        fail("too many generators");
        return;
    }
    generator_t *g = &m.gen[m.ngen++];
    memset(g, 0, sizeof *g);
    g->kind = GEN_FLOW;
    g->keep = 1.0;
    g->src = src;
    g->dst = dst;
    g->class_low = cls;
    g->class_high = cls;
    g->load = load;
    g->start = start;
    g->stop = stop;
}

/* a flow at an exact rate: one cell in every slot where the accumulated load reaches a whole cell */
void flo_model_add_paced(int src, int dst, int cls, double load, int start, int stop)
{
    flo_model_add_flow(src, dst, cls, load, start, stop);
    if (m.gen[m.ngen - 1].kind == GEN_FLOW) m.gen[m.ngen - 1].kind = GEN_PACED;
}

/* the last flow offers only keep of its cells, and those it draws from cycle from_cycle on are
   offered together at cycle to_cycle; other flows draw the same cells as without the mark */
void flo_model_mark_last(double keep, int from_cycle, int to_cycle)
{
    if (m.ngen == 0 || (m.gen[m.ngen - 1].kind != GEN_FLOW && m.gen[m.ngen - 1].kind != GEN_PACED)) {
        fail("mark: the last generator is not a flow");
        return;
    }
    generator_t *gen = &m.gen[m.ngen - 1];
    gen->keep = keep;
    gen->hold_from = from_cycle;
    gen->hold_until = to_cycle;
}

void flo_model_inject(int src, int dst, int cls) { enqueue_good(src, dst, cls); }

/* a cell of an error kind, or a forced cell that ignores the availability bits */
void flo_model_inject_special(int src, int dst, int cls, int kind)
{
    if (dst < 0) dst = 0;
    enqueue_special(src, cell_new(src, dst, cls, kind));
}

/* stop the upstream: cells not yet offered are withdrawn, beats under way finish */
void flo_model_stop(void)
{
    m.ngen = 0;
    for (int g = 0; g < m.ports; g++) {
        port_t *p = &m.port[g];
        for (int l = 0; l < locations(); l++) {
            for (int32_t id = p->voq[l].head; id != NONE; id = m.cells[id].next) m.cells[id].state = STATE_NEVER_SENT;
            list_clear(&p->voq[l]);
        }
        memset(p->nonempty, 0, sizeof p->nonempty);
        for (int i = 0; i < p->special_count; i++)
            m.cells[p->special[(p->special_head + i) % MAX_SPECIAL]].state = STATE_NEVER_SENT;
        p->special_count = 0;
    }
    m.backlog = 0;
}

void flo_model_window(int low, int high)
{
    m.window_low = low;
    m.window_high = high;
    m.offered = 0;
    m.delivered = 0;
    m.blocked_cycles = 0;
    m.starved_cycles = 0;
    memset(m.offered_pair, 0, sizeof m.offered_pair);
    memset(m.delivered_pair, 0, sizeof m.delivered_pair);
    memset(m.bytes_pair, 0, sizeof m.bytes_pair);
    memset(m.delivered_src, 0, sizeof m.delivered_src);
    memset(m.delivered_dst, 0, sizeof m.delivered_dst);
    memset(m.delivered_mc_pair, 0, sizeof m.delivered_mc_pair);
    memset(m.offered_mc_pair, 0, sizeof m.offered_mc_pair);
    memset(flows.delivered, 0, sizeof flows.delivered);

    free(flows.binned);
    flows.binned = NULL;
    flows.span = high - low;
    flows.bins = (flows.span + FLOW_SAMPLE_CYCLES - 1) / FLOW_SAMPLE_CYCLES;
    if (flows.bins <= 0 || flows.bins > FLOW_SAMPLES_MAX) flows.bins = 0;
    if (flows.bins) flows.binned = (int *)calloc((size_t)m.ports * m.ports * m.classes * flows.bins, sizeof(int));
}

void flo_model_clear_latency(void)
{
    for (int p = 0; p < MAX_CLASSES; p++) {
        m.lat_max[p] = 0;
        m.lat_min[p] = 0x7FFFFFFF;
        m.lat_sum[p] = 0;
        m.lat_cells[p] = 0;
        m.oq_max[p] = 0;
        m.oq_sum[p] = 0;
        m.oq_cells[p] = 0;
        for (int b = 0; b < HIST_BINS; b++) m.lat_bin[p][b] = 0;
    }
}

void flo_model_group(int index, int valid, long long map) { group_commit(index, valid, (uint64_t)map, m.now); }

long long flo_model_count(int what, int index)
{
    switch (what) {
    case COUNT_OFFERED: return m.offered;
    case COUNT_DELIVERED: return m.delivered;
    case COUNT_DELIVERED_PAIR: return m.delivered_pair[index];
    case COUNT_DELIVERED_SRC: return m.delivered_src[index];
    case COUNT_DELIVERED_DST: return m.delivered_dst[index];
    case COUNT_OFFERED_PAIR: return m.offered_pair[index];
    case COUNT_LAT_MAX: return m.lat_max[index];
    case COUNT_LAT_MIN: return m.lat_cells[index] ? m.lat_min[index] : 0;
    case COUNT_LAT_CELLS: return m.lat_cells[index];
    case COUNT_HDR_ERR: {
        long total = 0;
        for (int g = 0; g < m.ports; g++)
            if (index < 0 || index == g) total += m.port[g].hdr_err;
        return total;
    }
    case COUNT_FRAME_ERR: {
        long total = 0;
        for (int g = 0; g < m.ports; g++)
            if (index < 0 || index == g) total += m.port[g].frame_err;
        return total;
    }
    case COUNT_ROOM_DROP: return m.room_drops;
    case COUNT_ILLEGAL: return m.illegal;
    case COUNT_PENDING: return m.pending;
    case COUNT_BACKLOG: {
        long beats = 0;
        for (int g = 0; g < m.ports; g++) beats += m.port[g].beat_count;
        return m.backlog + beats;
    }
    case COUNT_ACCEPTED: return m.accepted;
    case COUNT_ERRORS: return m.errors;
    case COUNT_INVERSIONS: return m.inversions;
    case COUNT_LOST_RESET: return m.lost_reset;
    case COUNT_DELIVERED_TOTAL: return m.delivered_total;
    case COUNT_CELLS_IN: return m.cells_in[index];
    case COUNT_HDR_ERR_PORT: return m.port[index].hdr_err_since_reset;
    case COUNT_FRAME_ERR_PORT: return m.port[index].frame_err_since_reset;
    case COUNT_BYTES_PAIR: return m.bytes_pair[index];
    case COUNT_BLOCKED: return m.blocked_cycles;
    case COUNT_STARVED: return m.starved_cycles;
    case COUNT_DROP_ROOM: return m.drop_room[index];
    case COUNT_CELLS_OUT: return m.cells_out[index];
    case COUNT_DROP_FLUSH: return m.drop_flush[index];
    case COUNT_FLUSHED: return m.flushed;
    case COUNT_FLUSHABLE: return m.flushable;
    case COUNT_DELIVERED_MC_PAIR: return m.delivered_mc_pair[index];
    case COUNT_OFFERED_MC_PAIR: return m.offered_mc_pair[index];
    case COUNT_MC_COPIES: return m.mc_copies;
    case COUNT_OWED_PAIR: {
        long total = 0;
        for (int s = 0; s < m.ports; s++)
            total += m.flow[flow_index(s, index / m.classes, index % m.classes)].count +
                     m.mcflow[flow_index(s, index / m.classes, index % m.classes)].count;
        return total;
    }
    case COUNT_FLOW_DELIVERED: return flows.delivered[index];
    case COUNT_FLOW_BASELINE: return flows.valid ? flows.baseline[index] : 0;
    case COUNT_FLOW_UPSTREAM: {
        int src = index / (m.ports * m.classes);
        return m.port[src].voq[index % (m.ports * m.classes)].count;
    }
    case COUNT_FLOW_INSIDE: return m.flow[index].count;
    case COUNT_BASELINE_PAIR: return m.baseline_valid ? m.baseline_pair[index] : 0;
    case COUNT_PAUSE_SEEN: return m.pause_seen[index];
    case COUNT_LAT_BIN: return m.lat_bin[index / HIST_BINS][index % HIST_BINS];
    case COUNT_LAT_BIN_LOW: return m.lat_bin_low[index / HIST_BINS][index % HIST_BINS];
    case COUNT_LAT_BIN_HIGH: return m.lat_bin_high[index / HIST_BINS][index % HIST_BINS];
    default: return 0;
    }
}

/* per-(port, class) throughput change against the baseline, in parts per million, pairs seen paused left out */
void flo_model_save_baseline(void)
{
    memcpy(m.baseline_pair, m.delivered_pair, sizeof m.baseline_pair);
    m.baseline_valid = 1;
    memset(m.pause_seen, 0, sizeof m.pause_seen);
}

int flo_model_baseline_change(void)
{
    double worst = 0.0;
    int worst_pair = NONE;
    int compared = 0;
    if (!m.baseline_valid) return -1;
    for (int i = 0; i < m.ports * m.classes; i++) {
        if (m.pause_seen[i] || m.baseline_pair[i] == 0) continue;
        double change = (double)labs(m.delivered_pair[i] - m.baseline_pair[i]) / (double)m.baseline_pair[i];
        compared++;
        if (worst_pair == NONE || change > worst) {
            worst = change;
            worst_pair = i;
        }
    }
    if (worst_pair == NONE) {
        fail("pause isolation: no unpaused pair delivered cells in the baseline run");
        return -1;
    }
    printf("pause isolation: %d pairs compared, worst port %d class %d, %ld cells against %ld\n", compared,
           worst_pair / m.classes, worst_pair % m.classes, m.delivered_pair[worst_pair], m.baseline_pair[worst_pair]);
    return (int)(worst * 1e6);
}

/* per-flow throughput change against a saved run, for flows that reached a paused pair in neither run */
void flo_model_save_flow_baseline(void)
{
    memcpy(flows.baseline, flows.delivered, sizeof flows.baseline);
    flows.valid = 1;
    free(flows.baseline_binned);
    flows.baseline_binned = flows.binned;
    flows.baseline_bins = flows.bins;
    flows.baseline_span = flows.span;
    flows.binned = NULL;
    flows.bins = 0;
    memset(m.pause_seen, 0, sizeof m.pause_seen);
}

/* a flow reaching no paused pair, with at least min_cells in the saved run */
static int flow_compared(int flow, int destination, int cls, int min_cells)
{
    return !m.pause_seen[destination * m.classes + cls] && flows.baseline[flow] >= min_cells;
}

/* worst change in parts per million over flows with at least min_cells in the saved run, -1 when none */
int flo_model_flow_change(int min_cells)
{
    double worst = 0.0;
    double sum = 0.0;
    int worst_flow = NONE;
    int compared = 0;
    if (!flows.valid) return -1;
    for (int s = 0; s < m.ports; s++) {
        for (int d = 0; d < m.ports; d++) {
            for (int p = 0; p < m.classes; p++) {
                int i = flow_index(s, d, p);
                if (!flow_compared(i, d, p, min_cells)) continue;
                double change = (double)labs(flows.delivered[i] - flows.baseline[i]) / (double)flows.baseline[i];
                compared++;
                sum += change;
                if (worst_flow == NONE || change > worst) {
                    worst = change;
                    worst_flow = i;
                }
            }
        }
    }
    if (worst_flow == NONE) {
        fail("flow comparison: no unpaused flow delivered %d cells in the saved run", min_cells);
        return -1;
    }
    int s = worst_flow / (m.ports * m.classes);
    int d = worst_flow / m.classes % m.ports;
    printf("flow comparison: %d flows compared, mean change %.3f%%, worst flow src %d dst %d class %d, %ld cells "
           "against %ld\n",
           compared, 100.0 * sum / compared, s, d, worst_flow % m.classes, flows.delivered[worst_flow],
           flows.baseline[worst_flow]);
    return (int)(worst * 1e6);
}

/* cumulative delivered count of a flow at sample k, the window start being sample 0 */
static long flow_sample(const int *binned, int bins, int flow, int k)
{
    long total = 0;
    for (int j = 0; j < k && j < bins; j++) total += binned[(long)flow * bins + j];
    return total;
}

static double magnitude(double x) { return x < 0.0 ? -x : x; }

static int sample_cycle(int span, int k) { return k * FLOW_SAMPLE_CYCLES < span ? k * FLOW_SAMPLE_CYCLES : span; }

/* least-squares slope of the cumulative count over the window's samples, in cells per cycle */
static double flow_slope(const int *binned, int bins, int span, int flow)
{
    double t_sum = 0.0, c_sum = 0.0, tt_sum = 0.0, tc_sum = 0.0;
    long count = 0;
    for (int k = 0; k <= bins; k++) {
        double t = sample_cycle(span, k);
        if (k > 0) count += binned[(long)flow * bins + k - 1];
        t_sum += t;
        c_sum += (double)count;
        tt_sum += t * t;
        tc_sum += t * (double)count;
    }
    double n = bins + 1;
    return (n * tc_sum - t_sum * c_sum) / (n * tt_sum - t_sum * t_sum);
}

static void flow_quarters(int flow, double count_change, double rate_change)
{
    int bins = flows.bins;
    printf("flow comparison: src %d dst %d class %d, %ld cells against %ld, count %+.3f%%, rate %+.3f%%, "
           "difference at",
           flow / (m.ports * m.classes), flow / m.classes % m.ports, flow % m.classes, flows.delivered[flow],
           flows.baseline[flow], 100.0 * count_change, 100.0 * rate_change);
    for (int q = 1; q <= 4; q++) {
        int k = (q * bins + 2) / 4;
        printf(" %d:%+ld", sample_cycle(flows.span, k),
               flow_sample(flows.binned, bins, flow, k) - flow_sample(flows.baseline_binned, bins, flow, k));
    }
    printf(" cycles:cells\n");
}

/* worst change of delivery rate in parts per million over the flows that flo_model_flow_change
   compares, with the count of the most changed flows by each measure at every quarter of the window */
int flo_model_flow_rate_change(int min_cells)
{
    enum { SHOWN = 3 };
    static double count_change[MAX_PORTS * MAX_PORTS * MAX_CLASSES];
    static double rate_change[MAX_PORTS * MAX_PORTS * MAX_CLASSES];
    static int compared[MAX_PORTS * MAX_PORTS * MAX_CLASSES];
    int total = 0;
    if (!flows.valid || !flows.binned || !flows.baseline_binned || flows.bins != flows.baseline_bins ||
        flows.span != flows.baseline_span) {
        fail("flow comparison: the two runs were not sampled over windows of one length");
        return -1;
    }
    for (int s = 0; s < m.ports; s++) {
        for (int d = 0; d < m.ports; d++) {
            for (int p = 0; p < m.classes; p++) {
                int i = flow_index(s, d, p);
                if (!flow_compared(i, d, p, min_cells)) continue;
                double base = flow_slope(flows.baseline_binned, flows.bins, flows.span, i);
                double paused = flow_slope(flows.binned, flows.bins, flows.span, i);
                count_change[total] = (double)(flows.delivered[i] - flows.baseline[i]) / (double)flows.baseline[i];
                rate_change[total] = (paused - base) / base;
                compared[total++] = i;
            }
        }
    }
    if (total == 0) {
        fail("flow comparison: no unpaused flow delivered %d cells in the saved run", min_cells);
        return -1;
    }

    /* most changed flows, by count then by rate */
    double worst_rate = 0.0;
    for (int measure = 0; measure < 2; measure++) {
        double *change = measure ? rate_change : count_change;
        int shown[SHOWN];
        printf("flow comparison: most changed flows by %s\n", measure ? "rate" : "count");
        for (int n = 0; n < SHOWN && n < total; n++) {
            int best = -1;
            for (int j = 0; j < total; j++) {
                int taken = 0;
                for (int k = 0; k < n; k++) taken |= shown[k] == j;
                if (!taken && (best < 0 || magnitude(change[j]) > magnitude(change[best]))) best = j;
            }
            shown[n] = best;
            flow_quarters(compared[best], count_change[best], rate_change[best]);
        }
        if (measure) worst_rate = magnitude(change[shown[0]]);
    }
    return (int)(worst_rate * 1e6);
}

/* cells still owed at the end: each is a loss */
void flo_model_finish(void)
{
    int reported = 0;
    for (int i = 0; i < 2 * m.ports * m.ports * m.classes; i++) {
        int multicast = i >= m.ports * m.ports * m.classes;
        list_t *flow = multicast ? &m.mcflow[i - m.ports * m.ports * m.classes] : &m.flow[i];
        for (int32_t id = flow->head; id != NONE; id = m.cells[id].flow_next) {
            cell_t *c = &m.cells[id];
            if (c->poisoned) {
                poison_settle(id);
                continue;
            }
            if (c->flushable) {
                flush_one(id);
                continue;
            }
            if (!c->legal) {
                room_dropped(id);
                continue;
            }
            if (reported++ < 10)
                fail("%s %d (src %d dst %d class %d seq %u) accepted at cycle %d never delivered",
                     multicast ? "copy of multicast cell" : "cell", multicast ? c->parent : id, c->src, c->dst, c->cls,
                     c->seq, c->start);
            else
                m.errors++;
        }
        list_clear(flow);
    }
    m.pending = 0;
    m.illegal = 0;
    m.flushable = 0;
}

/* flush of port d requested (on) or cleared: cells owed to d from now until the clear may be discarded */
void flo_model_flush(int port, int on)
{
    m.flush_on[port] = (uint8_t)(on != 0);
    if (!on) return;
    for (int s = 0; s < m.ports; s++) {
        for (int p = 0; p < m.classes; p++) {
            for (int k = 0; k < 2; k++) {
                list_t *flow = k ? &m.mcflow[flow_index(s, port, p)] : &m.flow[flow_index(s, port, p)];
                for (int32_t id = flow->head; id != NONE; id = m.cells[id].flow_next) {
                    cell_t *c = &m.cells[id];
                    if (!c->legal || c->flushable || c->poisoned) continue;
                    c->flushable = 1;
                    m.pending--;
                    m.flushable++;
                }
            }
        }
    }
}

/* the flushed port has emptied: what it still owes was discarded and must never appear */
void flo_model_flush_seal(int port)
{
    for (int s = 0; s < m.ports; s++) {
        for (int p = 0; p < m.classes; p++) {
            for (int k = 0; k < 2; k++) {
                list_t *flow = k ? &m.mcflow[flow_index(s, port, p)] : &m.flow[flow_index(s, port, p)];
                while (flow->head != NONE) {
                    int32_t id = list_pop(flow, 1);
                    cell_t *c = &m.cells[id];
                    if (c->poisoned)
                        poison_settle(id);
                    else if (c->flushable)
                        flush_one(id);
                    else if (!c->legal)
                        room_dropped(id);
                    else
                        fail("cell %d (src %d dst %d class %d seq %u) accepted at cycle %d owed after the flush", id,
                             c->src, port, c->cls, c->seq, c->start);
                }
            }
        }
    }
}

/* a group commit (valid) or invalidation seen on the register bus in cycle since */
void flo_model_group_commit(int index, int valid, long long map, int since)
{
    group_commit(index, valid, (uint64_t)map, since);
}

void flo_model_add_multicast(int src, int group, int cls, double load, int start, int stop)
{
    if (m.ngen == MAX_GENERATORS) {
        fail("too many generators");
        return;
    }
    generator_t *g = &m.gen[m.ngen++];
    memset(g, 0, sizeof *g);
    g->kind = GEN_MULTICAST;
    g->src = src;
    g->dst = group;
    g->class_low = cls;
    g->class_high = cls;
    g->load = load;
    g->start = start;
    g->stop = stop;
}

void flo_model_inject_multicast(int src, int group, int cls) { enqueue_multicast(src, group, cls); }

/*
 * An uncorrectable error was put into cell id (the parent of a multicast cell) for the copies to the ports in
 * ports, so those entries must never leave. Returns the ports of the entries marked.
 */
long long flo_model_poison(int id, long long ports)
{
    long long marked = 0;
    if (id < 0 || id >= m.ncells) return 0;
    cell_t *c = &m.cells[id];
    int first = c->multicast ? c->first_copy : id;
    int count = c->multicast ? c->copies : 1;
    if (first == NONE) return 0;
    for (int k = 0; k < count; k++) {
        cell_t *e = &m.cells[first + k];
        if (!((unsigned long long)ports >> e->dst & 1)) continue;
        if (e->state != STATE_ACCEPTED || !e->legal || e->flushable || e->poisoned) continue;
        uncount(e);
        e->poisoned = 1;
        marked |= 1ll << e->dst;
    }
    return marked;
}

void flo_model_report(void)
{
    char line[512];
    int used = 0;
    long base = 0x7FFFFFFF;
    for (int p = 0; p < m.classes; p++)
        if (m.lat_cells[p] && m.lat_min[p] < base) base = m.lat_min[p];
    if (base == 0x7FFFFFFF) base = 0;
    line[0] = 0;
    for (int p = 0; p < m.classes; p++) {
        if (!m.lat_cells[p] || !m.oq_cells[p]) continue;
        double mean = m.lat_sum[p] / (double)m.lat_cells[p];
        double ideal = (double)base + m.oq_sum[p] / (double)m.oq_cells[p];
        used += snprintf(line + used, sizeof line - (size_t)used, " class%d=%.1f/%.1f", p, mean, ideal);
    }
    if (used) printf("RESULT latency_vs_output_queued mean%s (not gated)\n", line);
    printf("model: %ld accepted, %ld delivered, %ld header drops, %ld framing drops, %ld room drops, %ld lost in "
           "reset, %ld priority inversions (not gated)\n",
           m.accepted, m.delivered_total, (long)flo_model_count(COUNT_HDR_ERR, -1),
           (long)flo_model_count(COUNT_FRAME_ERR, -1), m.room_drops, m.lost_reset, m.inversions);
}

const char *flo_model_first_error(void) { return m.first_error; }

/* one cycle: outputs of the block seen in this cycle in, inputs for this cycle out */
void flo_model_step(int cycle, svBit rst, const svBitVecVal *s_tready, const svBitVecVal *avail_uc,
                    const svBitVecVal *avail_mc, const svBitVecVal *avail_pool_bits, const svBitVecVal *m_tvalid,
                    const svBitVecVal *m_tlast, const svBitVecVal *m_tready, const svBitVecVal *m_tdata,
                    const svBitVecVal *pause, svBitVecVal *s_tvalid, svBitVecVal *s_tlast, svBitVecVal *s_tdata)
{
    m.now = cycle;
    int words_ports = (m.ports + 31) / 32;
    int words_pairs = (m.ports * m.classes + 31) / 32;
    int words_uc = (m.ports * m.ports * m.classes + 31) / 32;
    memset(s_tvalid, 0, sizeof(svBitVecVal) * (size_t)words_ports);
    memset(s_tlast, 0, sizeof(svBitVecVal) * (size_t)words_ports);
    memset(s_tdata, 0, sizeof(svBitVecVal) * (size_t)(m.ports * BEAT_WORDS32));

    /* availability of this cycle */
    int slot = cycle % HISTORY;
    m.history_cycle[slot] = cycle;
    memcpy(m.hist_uc[slot], avail_uc, sizeof(uint32_t) * (size_t)words_uc);
    memcpy(m.hist_mc[slot], avail_mc, sizeof(uint32_t) * (size_t)words_pairs);
    memcpy(m.hist_pool[slot], avail_pool_bits, sizeof(uint32_t) * (size_t)words_pairs);

    if (rst) {
        if (!m.in_reset) block_reset();
        m.in_reset = 1;
        m.last_reset = cycle;
    } else {
        m.in_reset = 0;
        /* every location is empty two cycles after reset */
        if (m.last_reset != NONE && cycle == m.last_reset + 2) {
            for (int g = 0; g < m.ports; g++) {
                for (int l = 0; l < locations(); l++) {
                    if (!avail_location(cycle, g, l)) {
                        fail("port %d location %d not available in the second cycle after reset", g, l);
                        g = m.ports;
                        break;
                    }
                }
            }
            for (int i = 0; i < m.ports * m.classes; i++)
                if (!bit_get(avail_pool_bits, i)) {
                    fail("pool bit of port %d class %d is 0 in the second cycle after reset", i / m.classes,
                         i % m.classes);
                    break;
                }
        }
        if (m.last_reset == NONE || cycle > m.last_reset + 2) check_empty_locations(cycle);
    }

    /* pause state of this cycle */
    for (int i = 0; i < m.ports * m.classes; i++) {
        if (bit_get(pause, i)) {
            m.pause_run[i]++;
            m.pause_seen[i] = 1;
        } else {
            m.pause_run[i] = 0;
            m.pause_begun[i] = 0;
            m.pause_last[i] = NONE;
            m.pause_flagged[i] = 0;
        }
    }

    /* outputs */
    if (!rst) {
        for (int d = 0; d < m.ports; d++) {
            output_cycle(d, bit_get(m_tvalid, d), bit_get(m_tlast, d), bit_get(m_tready, d), m_tdata + d * BEAT_WORDS32);
            if (!bit_get(m_tvalid, d) && in_window() && output_owed(d)) m.starved_cycles++;
        }
    }
    oq_cycle();

    /* traffic and upstream */
    generate();
    for (int g = 0; g < m.ports; g++) {
        port_t *p = &m.port[g];
        if (!p->beat_count) {
            if (m.gap_prob > 0 && rng_unit() < m.gap_prob) continue;
            schedule_port(g);
        } else if (p->beats[0].index == 1 && !p->gap && m.gap_prob > 0 && rng_unit() < m.gap_prob) {
            p->gap = 1;
            continue;
        }
        p->gap = 0;
        if (!p->beat_count) continue;
        beat_t b = p->beats[0];
        bit_put(s_tvalid, g, 1);
        bit_put(s_tlast, g, b.last);
        for (int w = 0; w < 8; w++) {
            uint64_t word = cell_word(b.id, b.index * 8 + w);
            s_tdata[g * BEAT_WORDS32 + 2 * w] = (uint32_t)word;
            s_tdata[g * BEAT_WORDS32 + 2 * w + 1] = (uint32_t)(word >> 32);
        }
        if (bit_get(s_tready, g) && !rst) {
            ingress_beat(g, &b);
            memmove(&p->beats[0], &p->beats[1], sizeof(beat_t) * (size_t)(p->beat_count - 1));
            p->beat_count--;
        }
    }
}

#ifdef __cplusplus
}
#endif
