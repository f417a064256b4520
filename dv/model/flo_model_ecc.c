#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ECC_PAIRS 256
#define ECC_EVENTS 4096

enum { ECC_SINGLE, ECC_DOUBLE, ECC_POISON };

/*
 * Expected ECC_SINGLE, ECC_DOUBLE and DROP_POISON from the rules of the interface specification: a single
 * error counts once per cell copy and stage, a double error once where it is found, and a stage that reads a
 * copy already poisoned upstream counts nothing.
 */

typedef struct {
    int id;
    int stage;
    uint64_t ports;
    int kind;
} ecc_event_t;

static struct {
    int classes;
    long expected[3][ECC_PAIRS];
    ecc_event_t event[ECC_EVENTS];
    int events;
} e;

void flo_ecc_init(int classes)
{
    memset(&e, 0, sizeof e);
    e.classes = classes;
}

static int poisoned_before(int id, int stage, uint64_t ports)
{
    uint64_t covered = 0;
    for (int i = 0; i < e.events; i++)
        if (e.event[i].id == id && e.event[i].kind == ECC_DOUBLE && e.event[i].stage < stage)
            covered |= e.event[i].ports;
    return (ports & ~covered) == 0;
}

static int seen(int id, int stage, uint64_t ports, int kind)
{
    for (int i = 0; i < e.events; i++)
        if (e.event[i].id == id && e.event[i].stage == stage && e.event[i].ports == ports &&
            e.event[i].kind == kind)
            return 1;
    return 0;
}

/* an error put into one copy (ports) of cell id at one stage; returns 1 when the block must count it */
int flo_ecc_event(int id, int src, int cls, int stage, long long ports, int is_double)
{
    int kind = is_double ? ECC_DOUBLE : ECC_SINGLE;
    uint64_t copy = (uint64_t)ports;
    int counted = !poisoned_before(id, stage, copy) && !seen(id, stage, copy, kind);
    if (e.events < ECC_EVENTS) e.event[e.events++] = (ecc_event_t){id, stage, copy, kind};
    if (counted) e.expected[kind][src * e.classes + cls]++;
    return counted;
}

/* copies that the egress must drop, one per port in ports */
void flo_ecc_dropped(long long ports, int cls)
{
    for (int d = 0; d < 64; d++)
        if ((uint64_t)ports >> d & 1) e.expected[ECC_POISON][d * e.classes + cls]++;
}

long long flo_ecc_expected(int kind, int pair)
{
    if (kind < 0 || kind > ECC_POISON || pair < 0 || pair >= ECC_PAIRS) return 0;
    return e.expected[kind][pair];
}

#ifdef __cplusplus
}
#endif
