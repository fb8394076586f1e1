/* Inconnu-TSN transaction-level reference model */

#include "icn_model.h"

#include <limits.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

typedef long long ps_t;

#define NPORT        15
#define HOST         14
#define TRUNK_BASE   12
#define NCLASS       8
#define NVID         4096
#define NBUCKET      512
#define NWAY         4
#define NGHOST       4
#define NOUT         8
#define FRAME_MIN    64
#define FRAME_MAX    1522
#define BUF_CELLS    1536
#define NUM_DESC     2048
#define CELL_BYTES   128
#define MIB_WORDS    64
#define DROP_BASE    32

#define PS_NEVER     LLONG_MIN
#define PS_US        1000000LL
#define SPUR_BYTE_PS 800000LL
#define TRUNK_BYTE_PS 8000LL

/* Drop reasons */
enum {
    RSN_OK = 0, RSN_FCS = 1, RSN_RUNT = 2, RSN_OVERSIZE = 3, RSN_RX_ERROR = 4, RSN_JABBER = 5,
    RSN_RX_TIMEOUT = 6, RSN_REASSEMBLY = 7, RSN_RX_RESET = 8, RSN_VLAN_INGRESS = 9,
    RSN_NO_DEST = 10, RSN_NO_BUFFER = 11, RSN_ADMISSION = 12, RSN_NO_DESC = 13,
    RSN_PORT_DOWN = 20, RSN_RX_DISABLED = 21, RSN_COUNT = 22
};

static const char *const reason_name[RSN_COUNT] = {
    "OK", "FCS", "RUNT", "OVERSIZE", "RX_ERROR", "JABBER", "RX_TIMEOUT", "REASSEMBLY",
    "RX_RESET", "VLAN_INGRESS", "NO_DEST", "NO_BUFFER", "ADMISSION", "NO_DESC", "MAX_SDU",
    "BLOCKED", "GATE_CLOSED", "METER_RED", "FRER_DUP", "FRER_ROGUE", "PORT_DOWN", "RX_DISABLED"
};

/* Counter words */
enum {
    MIB_RX_FRAMES = 0, MIB_RX_OCTETS_LO = 1, MIB_RX_OCTETS_HI = 2, MIB_TX_FRAMES = 3,
    MIB_TX_OCTETS_LO = 4, MIB_TX_OCTETS_HI = 5, MIB_TX_UNDERRUN = 6, MIB_RX_CUTOFF = 7,
    MIB_RX_REENABLE = 8, MIB_TX_CUTOFF = 9, MIB_TX_REENABLE = 10, MIB_LEARN_FULL = 11
};

/* Counter slots of the model; octets are kept whole in the low word's slot */
#define SLOT_RX_OCTETS  MIB_RX_OCTETS_LO

/* ------------------------------------------------------------------------------------------ */
/* Value history                                                                              */
/* ------------------------------------------------------------------------------------------ */

typedef struct {
    ps_t t;
    long long v;
} tl_point;

typedef struct {
    tl_point *p;
    int n, cap;
} timeline;

static void tl_reset(timeline *tl, long long v)
{
    if (tl->cap == 0) {
        tl->cap = 4;
        tl->p = (tl_point *)malloc(sizeof(tl_point) * tl->cap);
    }
    tl->n = 1;
    tl->p[0].t = PS_NEVER;
    tl->p[0].v = v;
}

static void tl_set(timeline *tl, ps_t t, long long v)
{
    if (tl->n && tl->p[tl->n - 1].v == v)
        return;
    if (tl->n == tl->cap) {
        tl->cap *= 2;
        tl->p = (tl_point *)realloc(tl->p, sizeof(tl_point) * tl->cap);
    }
    tl->p[tl->n].t = t;
    tl->p[tl->n].v = v;
    tl->n++;
}

static long long tl_at(const timeline *tl, ps_t t)
{
    int lo = 0, hi = tl->n - 1;

    while (lo < hi) {
        int mid = (lo + hi + 1) / 2;
        if (tl->p[mid].t <= t)
            lo = mid;
        else
            hi = mid - 1;
    }
    return tl->p[lo].v;
}

static long long tl_now(const timeline *tl)
{
    return tl->p[tl->n - 1].v;
}

/* Values taken anywhere in [t1, t2]: the value at t1 and every later point up to t2 */
static int tl_span(const timeline *tl, ps_t t1, ps_t t2, long long *vals, int max)
{
    int n = 0, i;

    vals[n++] = tl_at(tl, t1);
    for (i = 0; i < tl->n; i++) {
        if (tl->p[i].t > t1 && tl->p[i].t <= t2 && n < max) {
            int j, dup = 0;
            for (j = 0; j < n; j++)
                dup |= vals[j] == tl->p[i].v;
            if (!dup)
                vals[n++] = tl->p[i].v;
        }
    }
    return n;
}

/* ------------------------------------------------------------------------------------------ */
/* State                                                                                      */
/* ------------------------------------------------------------------------------------------ */

typedef struct {
    unsigned long long mac;
    int vid;
    int ports;
    int valid;
    int is_static;
    ps_t t_learn;
} fdb_entry;

typedef struct {
    fdb_entry way[NWAY];
    fdb_entry ghost[NGHOST];
    int uncertain;
} fdb_bucket;

typedef struct {
    ps_t t_early, t_late;
    fdb_bucket b;
} fdb_snap;

typedef struct {
    fdb_snap *s;
    int n, cap;
} fdb_history;

typedef struct {
    int reason;
    int mask;
    int untag;
    int vid, pcp, dei, cls;
    int trap;
} outcome;

enum { CP_PENDING, CP_DELIVERED, CP_SKIPPED, CP_ABANDONED };

typedef struct {
    unsigned char *data;
    int len;
    int cls;
} variant;

typedef struct {
    int frame;
    int port;
    int nvar;
    variant var[NOUT];
    int required;
    int state;
    ps_t t_ready;
    int seq;
    int delivered;
    int refused;
} copy_t;

typedef struct {
    int id;
    int port;
    unsigned char *data;
    int len;
    int flags;
    ps_t t_start, t_end, t_hdr;
    int line_reason;
    int resolved;
    int host;
    int host_mask, host_class;
    int maybe_disabled;
    int maybe_nobuf;
    int nout;
    outcome out[NOUT];
    int copies[NPORT];
} frame_t;

typedef struct {
    ps_t t_start, t_end;
    int len;
    int cls;
    int copy;
} tx_rec;

typedef struct {
    long long lo, hi;
} range;

typedef struct {
    int given;
    long long value;
} dut_word;

static struct {
    int num_spur, num_trunk;
    int present;
    ps_t now;

    ps_t hdr_window, learn_window, end_window, cmd_window, age_slack, latency;
    int verbose;

    /* Registers */
    unsigned scratch, irq_enable;
    timeline jabber_limit, rx_timeout, tx_stall, tx_max_bytes;
    timeline port_ctrl[NPORT], port_vlan[NPORT], port_pcp[NPORT];
    timeline rx_cut[NPORT], tx_cut[NPORT], tx_reset[NPORT];
    timeline age_time;
    timeline cell_reserve, desc_reserve, frame_limit, class_limit[NCLASS];
    timeline vlan[NVID];
    int vlan_written[NVID];
    unsigned vlan_vid, vlan_members, vlan_untagged;
    unsigned fdb_mac_lo, fdb_mac_hi, fdb_ports, fdb_status;
    int fdb_regs_known;
    unsigned fdb_status_mask;
    ps_t fdb_busy_until;
    unsigned time_regs[12];

    /* FDB */
    fdb_bucket fdb[NBUCKET];
    fdb_history hist[NBUCKET];

    /* Host injection */
    int htx_open;
    unsigned htx_ctrl;
    int htx_len, htx_words;
    ps_t htx_start;
    unsigned char htx_buf[2048];
    ps_t htx_busy_until;

    /* Frames and copies */
    frame_t *frames;
    int nframes, cap_frames, first_unresolved, first_held;
    copy_t *copies;
    int ncopies, cap_copies;
    int *queue[NPORT];
    int qlen[NPORT], qcap[NPORT], qhead[NPORT];
    tx_rec *txh[NPORT];
    int ntx[NPORT], captx[NPORT];
    ps_t last_delivered_ready[NPORT][NCLASS];

    /* Counters and events */
    range cnt[NPORT][MIB_WORDS];
    dut_word dut[NPORT][MIB_WORDS];
    int certain_drop[NPORT][RSN_COUNT];
    int maybe_drop[NPORT];
    int ever_down[NPORT];
    int clk_stops[NPORT];

    /* Reporting */
    int errors;
    char last_error[1024];
    int expect_nrec;
} m;

static void fail(const char *fmt, ...)
{
    va_list ap;

    va_start(ap, fmt);
    vsnprintf(m.last_error, sizeof(m.last_error), fmt, ap);
    va_end(ap);
    m.errors++;
    printf("icn_model: ERROR: %s\n", m.last_error);
}

static void note(const char *fmt, ...)
{
    va_list ap;

    if (!m.verbose)
        return;
    va_start(ap, fmt);
    printf("icn_model: ");
    vprintf(fmt, ap);
    printf("\n");
    va_end(ap);
}

static int is_present(int p)
{
    return p >= 0 && p < NPORT && ((m.present >> p) & 1);
}

static ps_t byte_ps(int p)
{
    return p < TRUNK_BASE ? SPUR_BYTE_PS : p < HOST ? TRUNK_BYTE_PS : 0;
}

static void cnt_add(int p, int word, long long lo, long long hi)
{
    m.cnt[p][word].lo += lo;
    m.cnt[p][word].hi += hi;
}

static unsigned fcs_of(const unsigned char *d, int n)
{
    return (unsigned)crc32(0L, d, (uInt)n);
}

static int fcs_good(const unsigned char *d, int len)
{
    unsigned c;

    if (len < 5)
        return 0;
    c = fcs_of(d, len - 4);
    return d[len - 4] == (c & 0xff) && d[len - 3] == ((c >> 8) & 0xff) &&
           d[len - 2] == ((c >> 16) & 0xff) && d[len - 1] == (c >> 24);
}

static void put_fcs(unsigned char *d, int n)
{
    unsigned c = fcs_of(d, n);

    d[n] = c & 0xff;
    d[n + 1] = (c >> 8) & 0xff;
    d[n + 2] = (c >> 16) & 0xff;
    d[n + 3] = c >> 24;
}

static unsigned long long mac_at(const unsigned char *d)
{
    unsigned long long v = 0;
    int i;

    for (i = 0; i < 6; i++)
        v = (v << 8) | d[i];
    return v;
}

static int cells_of(int len)
{
    return (len + CELL_BYTES - 1) / CELL_BYTES;
}

/* ------------------------------------------------------------------------------------------ */
/* VLAN and port configuration                                                                */
/* ------------------------------------------------------------------------------------------ */

/* VLAN entry packing: members 14:0, untagged 29:15, learn 30 */
static long long vlan_pack(unsigned members, unsigned untagged, int learn)
{
    return (long long)(members & 0x7fff) | ((long long)(untagged & 0x7fff) << 15) |
           ((long long)(learn & 1) << 30);
}

static long long vlan_at(int vid, ps_t t)
{
    if (!m.vlan_written[vid])
        return vid == 1 ? vlan_pack(0x3fff, 0x3fff, 1) : 0;
    return tl_at(&m.vlan[vid], t);
}

static void vlan_write(int vid, long long v, ps_t t)
{
    if (!m.vlan_written[vid]) {
        tl_reset(&m.vlan[vid], vlan_at(vid, PS_NEVER));
        m.vlan_written[vid] = 1;
    }
    tl_set(&m.vlan[vid], t, v);
}

/* ------------------------------------------------------------------------------------------ */
/* FDB                                                                                        */
/* ------------------------------------------------------------------------------------------ */

static int fdb_hash(unsigned long long mac, int vid)
{
    unsigned long long key = ((unsigned long long)(vid & 0xfff) << 48) | (mac & 0xffffffffffffULL);
    int h = 0, i;

    for (i = 0; i < 7; i++)
        h ^= (int)((key >> (9 * i)) & 0x1ff);
    return h;
}

/* Bounds on aging passes over the interval (a, b) when the pass phase is unknown */
static void age_passes(ps_t a, ps_t b, int *pmin, int *pmax)
{
    const timeline *tl = &m.age_time;
    int i;

    *pmin = 0;
    *pmax = 0;
    if (b <= a)
        return;
    for (i = 0; i < tl->n; i++) {
        ps_t s = tl->p[i].t > a ? tl->p[i].t : a;
        ps_t e = i + 1 < tl->n ? tl->p[i + 1].t : b;
        ps_t period = (ps_t)(tl->p[i].v & 0xffffffffLL) * PS_US;

        if (e > b)
            e = b;
        if (e <= s || period == 0)
            continue;
        *pmin += (int)((e - s) / period);
        *pmax += (int)((e - s) / period) + 1;
        if (*pmax > 100)
            return;
    }
}

enum { AGE_PRESENT, AGE_MAYBE, AGE_GONE };

/* Whether a dynamic entry last learned at t_learn is still there at t */
static int age_state(ps_t t_learn, ps_t t)
{
    int mn, mx, dummy;

    age_passes(t_learn + m.learn_window + m.age_slack, t - m.age_slack, &mn, &dummy);
    age_passes(t_learn, t, &dummy, &mx);
    if (mn >= 4)
        return AGE_GONE;
    if (mx <= 3)
        return AGE_PRESENT;
    return AGE_MAYBE;
}

static int entry_state(const fdb_entry *e, ps_t t)
{
    if (!e->valid)
        return AGE_GONE;
    if (e->is_static)
        return AGE_PRESENT;
    return age_state(e->t_learn, t);
}

static void fdb_history_push(int b, ps_t t_early, ps_t t_late)
{
    fdb_history *h = &m.hist[b];
    int keep = 0, i;

    /* Drop snapshots that no lookup can reach any more, keeping one as the base */
    while (keep + 1 < h->n && h->s[keep + 1].t_late < m.now - 5000 * PS_US)
        keep++;
    if (keep) {
        for (i = keep; i < h->n; i++)
            h->s[i - keep] = h->s[i];
        h->n -= keep;
    }
    if (h->n == h->cap) {
        h->cap = h->cap ? h->cap * 2 : 4;
        h->s = (fdb_snap *)realloc(h->s, sizeof(fdb_snap) * h->cap);
    }
    h->s[h->n].t_early = t_early;
    h->s[h->n].t_late = t_late;
    h->s[h->n].b = m.fdb[b];
    h->n++;
}

/* Drop entries that aging has surely removed by t */
static void fdb_expire(fdb_bucket *bk, ps_t t)
{
    int w;

    for (w = 0; w < NWAY; w++)
        if (bk->way[w].valid && !bk->way[w].is_static && age_state(bk->way[w].t_learn, t) == AGE_GONE)
            bk->way[w].valid = 0;
    for (w = 0; w < NGHOST; w++)
        if (bk->ghost[w].valid && age_state(bk->ghost[w].t_learn, t) == AGE_GONE)
            bk->ghost[w].valid = 0;
}

static void ghost_add(fdb_bucket *bk, unsigned long long mac, int vid, int port, ps_t t)
{
    int g, slot = 0;

    for (g = 0; g < NGHOST; g++) {
        if (bk->ghost[g].valid && bk->ghost[g].mac == mac && bk->ghost[g].vid == vid) {
            slot = g;
            break;
        }
        if (!bk->ghost[g].valid || bk->ghost[g].t_learn < bk->ghost[slot].t_learn)
            slot = g;
    }
    bk->ghost[slot].valid = 1;
    bk->ghost[slot].mac = mac;
    bk->ghost[slot].vid = vid;
    bk->ghost[slot].ports = 1 << port;
    bk->ghost[slot].is_static = 0;
    bk->ghost[slot].t_learn = t;
    bk->uncertain = 1;
}

/*
 * One learn at t. maybe is set when the frame's own header result leaves the learn in doubt.
 * Returns through full_lo/full_hi what it adds to LEARN_FULL.
 */
static void fdb_learn(unsigned long long mac, int vid, int port, ps_t t, int maybe,
                      int *full_lo, int *full_hi)
{
    int b = fdb_hash(mac, vid);
    fdb_bucket *bk = &m.fdb[b];
    int w, free_way = -1, maybe_ways = 0;

    *full_lo = 0;
    *full_hi = 0;
    fdb_expire(bk, t);

    if (maybe) {
        ghost_add(bk, mac, vid, port, t);
        *full_hi = 1;
        fdb_history_push(b, t, t + m.learn_window);
        return;
    }

    for (w = 0; w < NWAY; w++) {
        fdb_entry *e = &bk->way[w];
        if (e->valid && e->mac == mac && e->vid == vid) {
            if (!e->is_static) {
                e->ports = 1 << port;
                e->t_learn = t;
                fdb_history_push(b, t, t + m.learn_window);
            }
            return;
        }
    }

    for (w = 0; w < NWAY; w++) {
        if (!bk->way[w].valid && free_way < 0)
            free_way = w;
        if (bk->way[w].valid && entry_state(&bk->way[w], t) == AGE_MAYBE)
            maybe_ways++;
    }

    if (free_way >= 0) {
        fdb_entry *e = &bk->way[free_way];
        e->valid = 1;
        e->mac = mac;
        e->vid = vid;
        e->ports = 1 << port;
        e->is_static = 0;
        e->t_learn = t;
        if (maybe_ways)
            bk->uncertain = 1;
    } else if (maybe_ways) {
        ghost_add(bk, mac, vid, port, t);
        *full_hi = 1;
    } else {
        *full_lo = 1;
        *full_hi = 1;
    }
    fdb_history_push(b, t, t + m.learn_window);
}

/* Lookup results: -1 for a miss, else the entry's port mask */
static int fdb_lookup_in(const fdb_bucket *bk, unsigned long long mac, int vid, ps_t t,
                         int *res, int n, int max)
{
    int w, hit = 0;

    for (w = 0; w < NWAY; w++) {
        const fdb_entry *e = &bk->way[w];
        if (e->valid && e->mac == mac && e->vid == vid) {
            int st = entry_state(e, t);
            if (st != AGE_GONE && n < max)
                res[n++] = e->ports;
            if (st == AGE_MAYBE && n < max)
                res[n++] = -1;
            hit = st == AGE_PRESENT;
        }
    }
    for (w = 0; w < NGHOST; w++) {
        const fdb_entry *e = &bk->ghost[w];
        if (e->valid && e->mac == mac && e->vid == vid && age_state(e->t_learn, t) != AGE_GONE &&
            n < max)
            res[n++] = e->ports;
    }
    if (!hit && n < max)
        res[n++] = -1;
    return n;
}

/*
 * Lookup with the frame's header window [t1, t2]: the earliest case sees only the mutations
 * certainly done by t1, the latest sees every mutation that may have happened by t2. Both
 * outcomes are accepted when they differ.
 */
static int fdb_lookup(unsigned long long mac, int vid, ps_t t1, ps_t t2, int *res, int max)
{
    int b = fdb_hash(mac, vid);
    const fdb_history *h = &m.hist[b];
    const fdb_bucket *early = NULL, *late = NULL;
    static fdb_bucket empty;
    int n = 0, i, j, uniq = 0;
    int tmp[NOUT * 2];

    for (i = 0; i < h->n; i++) {
        if (h->s[i].t_late <= t1)
            early = &h->s[i].b;
        if (h->s[i].t_early <= t2)
            late = &h->s[i].b;
    }
    if (!early)
        early = h->n ? &h->s[0].b : &empty;
    if (!late)
        late = early;
    if (h->n && h->s[0].t_late > t1 && early == &h->s[0].b)
        early = &empty;

    n = fdb_lookup_in(early, mac, vid, t1, tmp, 0, NOUT);
    n = fdb_lookup_in(late, mac, vid, t2, tmp, n, NOUT * 2);
    for (i = 0; i < n; i++) {
        int dup = 0;
        for (j = 0; j < uniq; j++)
            dup |= res[j] == tmp[i];
        if (!dup && uniq < max)
            res[uniq++] = tmp[i];
    }
    return uniq;
}

/* Software commands */
static void fdb_command(int op, int index, ps_t t)
{
    unsigned long long mac = ((unsigned long long)(m.fdb_mac_hi & 0xffff) << 32) | m.fdb_mac_lo;
    int vid = (m.fdb_mac_hi >> 16) & 0xfff;
    int b = fdb_hash(mac, vid), w;
    fdb_bucket *bk;
    int found = 0, full = 0, changed = 0;

    m.fdb_busy_until = t + m.cmd_window;
    m.fdb_status_mask = op == 1 || op == 3 ? 7 : op == 2 ? 5 : 1;
    m.fdb_regs_known = 1;

    if (op == 4) {
        b = (index >> 2) & (NBUCKET - 1);
        bk = &m.fdb[b];
        fdb_expire(bk, t);
        {
            fdb_entry *e = &bk->way[index & 3];
            int st = entry_state(e, t);
            if (bk->uncertain || st == AGE_MAYBE) {
                m.fdb_regs_known = 0;
            } else if (e->valid) {
                m.fdb_mac_lo = (unsigned)(e->mac & 0xffffffffu);
                m.fdb_mac_hi = (unsigned)((e->mac >> 32) & 0xffff) | ((unsigned)e->vid << 16);
                m.fdb_ports = (unsigned)e->ports | (1u << 28) | (e->is_static ? 1u << 31 : 0);
            } else {
                m.fdb_ports &= ~(1u << 28);
                m.fdb_regs_known = 2;
            }
        }
        m.fdb_status &= ~6u;
        return;
    }

    if (op == 5) {
        unsigned mask = m.fdb_ports & 0x7fff;
        for (b = 0; b < NBUCKET; b++) {
            bk = &m.fdb[b];
            changed = 0;
            for (w = 0; w < NWAY; w++)
                if (bk->way[w].valid && !bk->way[w].is_static && (bk->way[w].ports & mask)) {
                    bk->way[w].valid = 0;
                    changed = 1;
                }
            for (w = 0; w < NGHOST; w++)
                if (bk->ghost[w].valid && (bk->ghost[w].ports & mask)) {
                    bk->ghost[w].valid = 0;
                    changed = 1;
                }
            if (changed)
                fdb_history_push(b, t, t + m.cmd_window);
        }
        m.fdb_status &= ~6u;
        return;
    }

    bk = &m.fdb[b];
    fdb_expire(bk, t);
    for (w = 0; w < NWAY; w++)
        if (bk->way[w].valid && bk->way[w].mac == mac && bk->way[w].vid == vid)
            break;
    found = w < NWAY;

    switch (op) {
    case 1:
        if (found) {
            fdb_entry *e = &bk->way[w];
            if (!e->is_static && entry_state(e, t) != AGE_PRESENT)
                m.fdb_status_mask = 1;
            m.fdb_ports = (unsigned)e->ports | (1u << 28) | (e->is_static ? 1u << 31 : 0);
            if (!e->is_static)
                m.fdb_regs_known = 3;
        } else {
            for (w = 0; w < NGHOST; w++)
                if (bk->ghost[w].valid && bk->ghost[w].mac == mac && bk->ghost[w].vid == vid)
                    m.fdb_status_mask = 1;
        }
        break;

    case 2:
        if (!found) {
            for (w = 0; w < NWAY && bk->way[w].valid; w++)
                ;
            if (w == NWAY) {
                for (w = 0; w < NWAY && bk->way[w].is_static; w++)
                    ;
                if (w < NWAY && entry_state(&bk->way[w], t) == AGE_MAYBE)
                    bk->uncertain = 1;
            }
        }
        if (w == NWAY) {
            full = 1;
        } else {
            fdb_entry *e = &bk->way[w];
            e->valid = 1;
            e->mac = mac;
            e->vid = vid;
            e->ports = m.fdb_ports & 0x7fff;
            e->is_static = 1;
            e->t_learn = t;
            fdb_history_push(b, t, t + m.cmd_window);
        }
        for (w = 0; w < NGHOST; w++)
            if (bk->ghost[w].valid && bk->ghost[w].mac == mac && bk->ghost[w].vid == vid)
                bk->ghost[w].valid = 0;
        found = 0;
        break;

    case 3:
        if (found) {
            if (!bk->way[w].is_static && entry_state(&bk->way[w], t) != AGE_PRESENT)
                m.fdb_status_mask = 1;
            bk->way[w].valid = 0;
        }
        for (w = 0; w < NGHOST; w++)
            if (bk->ghost[w].valid && bk->ghost[w].mac == mac && bk->ghost[w].vid == vid) {
                bk->ghost[w].valid = 0;
                m.fdb_status_mask = 1;
            }
        fdb_history_push(b, t, t + m.cmd_window);
        break;

    default:
        m.fdb_status_mask = 1;
        m.fdb_regs_known = 0;
        return;
    }
    if (op != 1 || !found)
        m.fdb_regs_known = m.fdb_regs_known == 3 ? 3 : 1;
    m.fdb_status = (m.fdb_status & ~6u) | (found ? 2u : 0) | (full ? 4u : 0);
}

/* ------------------------------------------------------------------------------------------ */
/* Frames and copies                                                                          */
/* ------------------------------------------------------------------------------------------ */

static frame_t *frame_new(void)
{
    frame_t *f;

    if (m.nframes == m.cap_frames) {
        m.cap_frames = m.cap_frames ? m.cap_frames * 2 : 256;
        m.frames = (frame_t *)realloc(m.frames, sizeof(frame_t) * m.cap_frames);
    }
    f = &m.frames[m.nframes];
    memset(f, 0, sizeof(*f));
    f->id = m.nframes++;
    memset(f->copies, 0xff, sizeof(f->copies));
    return f;
}

static int copy_new(int frame, int port, ps_t t_ready)
{
    copy_t *c;

    if (m.ncopies == m.cap_copies) {
        m.cap_copies = m.cap_copies ? m.cap_copies * 2 : 256;
        m.copies = (copy_t *)realloc(m.copies, sizeof(copy_t) * m.cap_copies);
    }
    c = &m.copies[m.ncopies];
    memset(c, 0, sizeof(*c));
    c->frame = frame;
    c->port = port;
    c->t_ready = t_ready;
    c->state = CP_PENDING;
    if (m.qlen[port] == m.qcap[port]) {
        m.qcap[port] = m.qcap[port] ? m.qcap[port] * 2 : 64;
        m.queue[port] = (int *)realloc(m.queue[port], sizeof(int) * m.qcap[port]);
    }
    c->seq = m.qlen[port];
    m.queue[port][m.qlen[port]++] = m.ncopies;
    return m.ncopies++;
}

static void variant_add(copy_t *c, unsigned char *data, int len, int cls)
{
    int i;

    for (i = 0; i < c->nvar; i++)
        if (c->var[i].len == len && c->var[i].cls == cls && !memcmp(c->var[i].data, data, len)) {
            free(data);
            return;
        }
    if (c->nvar == NOUT) {
        free(data);
        return;
    }
    c->var[c->nvar].data = data;
    c->var[c->nvar].len = len;
    c->var[c->nvar].cls = cls;
    c->nvar++;
}

/* Egress editing of one copy */
static unsigned char *edit_copy(const frame_t *f, const outcome *o, int e, int *out_len)
{
    const unsigned char *d = f->data;
    int len = f->len;
    int tagged_in = len >= 18 && d[12] == 0x81 && d[13] == 0x00;
    int tag_out = !((o->untag >> e) & 1);
    unsigned char *r = (unsigned char *)malloc(len + 8 + 64);
    int n;

    if (o->trap || f->host || e == HOST) {
        memcpy(r, d, len);
        *out_len = len;
        return r;
    }

    if (tagged_in && tag_out) {
        int vid_in = ((d[14] & 0x0f) << 8) | d[15];
        memcpy(r, d, len);
        *out_len = len;
        if (vid_in == o->vid)
            return r;
        r[14] = (unsigned char)((o->pcp << 5) | (o->dei << 4) | (o->vid >> 8));
        r[15] = (unsigned char)(o->vid & 0xff);
        put_fcs(r, len - 4);
        return r;
    }

    if (!tagged_in && !tag_out) {
        memcpy(r, d, len);
        *out_len = len;
        return r;
    }

    if (!tagged_in && tag_out) {
        memcpy(r, d, 12);
        r[12] = 0x81;
        r[13] = 0x00;
        r[14] = (unsigned char)((o->pcp << 5) | (o->dei << 4) | (o->vid >> 8));
        r[15] = (unsigned char)(o->vid & 0xff);
        memcpy(r + 16, d + 12, len - 4 - 12);
        n = len - 4 + 4;
        put_fcs(r, n);
        *out_len = n + 4;
        return r;
    }

    memcpy(r, d, 12);
    memcpy(r + 12, d + 16, len - 4 - 16);
    n = len - 8;
    while (n < FRAME_MIN - 4)
        r[n++] = 0;
    put_fcs(r, n);
    *out_len = n + 4;
    return r;
}

/* Port down anywhere in [t1, t2]: returns 0 never, 1 surely all the time, 2 partly */
static int port_down_in(int e, ps_t t1, ps_t t2)
{
    int i, up = 0, down = 0;
    const timeline *tls[3] = { &m.port_ctrl[e], &m.tx_cut[e], &m.tx_reset[e] };
    ps_t pts[64];
    int np = 0, k;

    if (!is_present(e))
        return 1;
    pts[np++] = t1;
    for (k = 0; k < 3; k++) {
        for (i = 0; i < tls[k]->n && np < 64; i++)
            if (tls[k]->p[i].t > t1 && tls[k]->p[i].t <= t2)
                pts[np++] = tls[k]->p[i].t;
    }
    for (i = 0; i < np; i++) {
        long long cut = tl_at(&m.tx_cut[e], pts[i]);
        int d = !(tl_at(&m.port_ctrl[e], pts[i]) & 2) || cut == 1 || tl_at(&m.tx_reset[e], pts[i]);

        /* After a clock stop the watchdog fires only if data was waiting, so either holds */
        if (d)
            down = 1;
        else if (cut == 2)
            down = up = 1;
        else
            up = 1;
    }
    return down && up ? 2 : down ? 1 : 0;
}

/*
 * Admission rules that refuse a copy whatever the queue holds. Returns the reason, 0 when the
 * copy may be admitted, or -1 when the rule changed inside the window.
 */
static int admission_certain(int cls, int cells, ps_t t1, ps_t t2)
{
    int i, k, r = -2, np = 0;
    ps_t pts[32];
    const timeline *tls[4] = { &m.class_limit[cls], &m.frame_limit, &m.cell_reserve,
                               &m.desc_reserve };

    pts[np++] = t1;
    for (k = 0; k < 4; k++)
        for (i = 0; i < tls[k]->n && np < 32; i++)
            if (tls[k]->p[i].t > t1 && tls[k]->p[i].t <= t2)
                pts[np++] = tls[k]->p[i].t;

    for (i = 0; i < np; i++) {
        long long cl = tl_at(&m.class_limit[cls], pts[i]);
        long long fl = tl_at(&m.frame_limit, pts[i]);
        long long cr = tl_at(&m.cell_reserve, pts[i]);
        long long dr = tl_at(&m.desc_reserve, pts[i]);
        int res = 0;

        if (cells > cl || fl == 0 || cr > BUF_CELLS - cells)
            res = RSN_ADMISSION;
        else if (!(((dr >> 16) >> cls) & 1) && (dr & 0xfff) >= NUM_DESC)
            res = RSN_NO_DESC;
        if (r == -2)
            r = res;
        else if (r != res)
            r = -1;
    }
    return r;
}

/* Header result of a received frame from PORT_VLAN and PORT_PCP_MAP values */
static void classify(const frame_t *f, long long pv, long long pm, outcome *o)
{
    const unsigned char *d = f->data;
    int tagged = d[12] == 0x81 && d[13] == 0x00;

    memset(o, 0, sizeof(*o));
    if (tagged) {
        o->pcp = d[14] >> 5;
        o->dei = (d[14] >> 4) & 1;
        o->vid = ((d[14] & 0x0f) << 8) | d[15];
        if (o->vid == 0)
            o->vid = (int)(pv & 0xfff);
    } else {
        o->vid = (int)(pv & 0xfff);
        o->pcp = (int)((pv >> 12) & 7);
    }
    o->cls = (int)((pm >> (3 * o->pcp)) & 7);
}

/* Configuration met by a header parsed somewhere in [t1, t2]: classification and VLAN entry */
typedef struct {
    outcome base;
    long long vlan;
} hdr_conf;

static int header_confs(const frame_t *f, ps_t t1, ps_t t2, hdr_conf *hc, int max)
{
    ps_t pts[32];
    int np = 0, i, k, n = 0;
    const timeline *tls[2] = { &m.port_vlan[f->port], &m.port_pcp[f->port] };

    pts[np++] = t1;
    for (k = 0; k < 2; k++)
        for (i = 0; i < tls[k]->n && np < 32; i++)
            if (tls[k]->p[i].t > t1 && tls[k]->p[i].t <= t2)
                pts[np++] = tls[k]->p[i].t;

    for (i = 0; i < np; i++) {
        outcome base;
        long long vl[8];
        int nv, j;

        classify(f, tl_at(tls[0], pts[i]), tl_at(tls[1], pts[i]), &base);
        if (m.vlan_written[base.vid]) {
            nv = tl_span(&m.vlan[base.vid], pts[i], t2, vl, 8);
        } else {
            vl[0] = vlan_at(base.vid, pts[i]);
            nv = 1;
        }
        for (j = 0; j < nv && n < max; j++) {
            int d, dup = 0;
            for (d = 0; d < n; d++)
                dup |= !memcmp(&hc[d].base, &base, sizeof(base)) && hc[d].vlan == vl[j];
            if (dup)
                continue;
            hc[n].base = base;
            hc[n].vlan = vl[j];
            n++;
        }
    }
    return n;
}

static int outcome_add(frame_t *f, const outcome *o)
{
    int i;

    for (i = 0; i < f->nout; i++)
        if (!memcmp(&f->out[i], o, sizeof(*o)))
            return 0;
    if (f->nout == NOUT)
        return 0;
    f->out[f->nout++] = *o;
    return 1;
}

/* Outcomes of a received frame whose line checks passed */
static void resolve_rx(frame_t *f)
{
    const unsigned char *d = f->data;
    unsigned long long da = mac_at(d);
    int trap = (da & ~0xfULL) == 0x0180C2000000ULL;
    int bcast = da == 0xffffffffffffULL;
    ps_t t1 = f->t_hdr, t2 = f->t_hdr + m.hdr_window;
    hdr_conf hc[NOUT];
    int nhc, i;

    nhc = header_confs(f, t1, t2, hc, NOUT);
    for (i = 0; i < nhc; i++) {
        outcome o = hc[i].base;
        int members = (int)(hc[i].vlan & 0x7fff) & m.present;
        int res[NOUT], nres, r;

        o.untag = (int)((hc[i].vlan >> 15) & 0x7fff);
        if (!((members >> f->port) & 1)) {
            o.reason = RSN_VLAN_INGRESS;
            o.untag = 0;
            outcome_add(f, &o);
            continue;
        }
        if (trap) {
            o.trap = 1;
            o.mask = 1 << HOST;
            outcome_add(f, &o);
            continue;
        }
        if (bcast) {
            nres = 1;
            res[0] = -1;
        } else {
            nres = fdb_lookup(da, o.vid, t1, t2, res, NOUT);
        }
        for (r = 0; r < nres; r++) {
            outcome q = o;
            q.mask = res[r] < 0 ? members : (res[r] & members);
            q.mask &= ~(1 << f->port);
            if (!q.mask)
                q.reason = RSN_NO_DEST;
            outcome_add(f, &q);
        }
    }
    if (f->maybe_disabled) {
        outcome o;
        memset(&o, 0, sizeof(o));
        o.reason = RSN_RX_DISABLED;
        outcome_add(f, &o);
    }
}

/* Turn a resolved frame's outcomes into ingress counts and expected copies */
static void make_copies(frame_t *f)
{
    int any_mask = 0, all_mask = 0x7fff, e, i;
    int reason_lo[RSN_COUNT] = { 0 }, reason_hi[RSN_COUNT] = { 0 };
    ps_t t_ready = f->t_end;

    for (i = 0; i < f->nout; i++) {
        outcome *o = &f->out[i];
        int mask = o->reason ? 0 : o->mask;
        any_mask |= mask;
        all_mask &= mask;
        reason_hi[o->reason] = 1;
    }
    for (i = 1; i < RSN_COUNT; i++) {
        int every = !f->maybe_nobuf, j;
        for (j = 0; j < f->nout; j++)
            every &= f->out[j].reason == i;
        reason_lo[i] = every;
        if (reason_hi[i])
            cnt_add(f->port, DROP_BASE + i, reason_lo[i], reason_hi[i]);
    }

    for (e = 0; e < NPORT; e++) {
        int down, adm;
        copy_t *c;
        int ci;

        if (!((any_mask >> e) & 1))
            continue;

        down = port_down_in(e, t_ready, t_ready + m.end_window);
        if (down == 1) {
            if ((all_mask >> e) & 1)
                m.certain_drop[e][RSN_PORT_DOWN]++;
            else
                m.maybe_drop[e]++;
            m.ever_down[e] = 1;
            continue;
        }

        ci = copy_new(f->id, e, t_ready);
        c = &m.copies[ci];
        f->copies[e] = ci;
        for (i = 0; i < f->nout; i++) {
            outcome *o = &f->out[i];
            int len;
            unsigned char *data;
            if (o->reason || !((o->mask >> e) & 1))
                continue;
            data = edit_copy(f, o, e, &len);
            variant_add(c, data, len, o->cls);
        }
        c->required = ((all_mask >> e) & 1) && down == 0;

        /* Certain refusals; the cell count is the stored frame's, before any edit */
        adm = admission_certain(c->var[0].cls, cells_of(f->len), t_ready, t_ready + m.end_window);
        for (i = 1; i < c->nvar; i++)
            if (admission_certain(c->var[i].cls, cells_of(f->len), t_ready,
                                  t_ready + m.end_window) != adm)
                adm = -1;
        if (adm > 0 && c->required) {
            m.certain_drop[e][adm]++;
            c->state = CP_SKIPPED;
            c->refused = 1;
            c->required = 0;
        } else if (adm < 0) {
            c->required = 0;
        }
        note("frame %d port %d -> copy at %d, %d variant(s)%s", f->id, f->port, e, c->nvar,
             c->required ? "" : ", optional");
    }
}

static void resolve(frame_t *f)
{
    if (f->resolved)
        return;
    f->resolved = 1;
    if (f->line_reason || f->host)
        return;
    resolve_rx(f);
    make_copies(f);
}

/* Resolve frames in arrival order whose header window has passed; all of them when forced */
static void resolve_due(int force)
{
    while (m.first_unresolved < m.nframes) {
        frame_t *f = &m.frames[m.first_unresolved];
        if (!force && !f->resolved && f->t_hdr + m.hdr_window > m.now)
            break;
        resolve(f);
        m.first_unresolved++;
    }
}

static void advance(ps_t t)
{
    if (t > m.now)
        m.now = t;
    resolve_due(0);
}

/* ------------------------------------------------------------------------------------------ */
/* Init and options                                                                           */
/* ------------------------------------------------------------------------------------------ */

static void free_all(void)
{
    int i, v, p;

    for (i = 0; i < m.ncopies; i++)
        for (v = 0; v < m.copies[i].nvar; v++)
            free(m.copies[i].var[v].data);
    for (i = 0; i < m.nframes; i++)
        free(m.frames[i].data);
    free(m.copies);
    free(m.frames);
    for (p = 0; p < NPORT; p++) {
        free(m.queue[p]);
        free(m.txh[p]);
        free(m.port_ctrl[p].p);
        free(m.port_vlan[p].p);
        free(m.port_pcp[p].p);
        free(m.rx_cut[p].p);
        free(m.tx_cut[p].p);
        free(m.tx_reset[p].p);
    }
    for (i = 0; i < NVID; i++)
        free(m.vlan[i].p);
    for (i = 0; i < NBUCKET; i++)
        free(m.hist[i].s);
    for (i = 0; i < NCLASS; i++)
        free(m.class_limit[i].p);
    free(m.jabber_limit.p);
    free(m.rx_timeout.p);
    free(m.tx_stall.p);
    free(m.tx_max_bytes.p);
    free(m.age_time.p);
    free(m.cell_reserve.p);
    free(m.desc_reserve.p);
    free(m.frame_limit.p);
}

int icn_model_init(int num_spur, int num_trunk)
{
    int p, c;
    static int initialised;

    if (initialised)
        free_all();
    initialised = 1;
    memset(&m, 0, sizeof(m));

    if (num_spur < 0 || num_spur > 12 || num_trunk < 0 || num_trunk > 2) {
        fail("init: bad port counts %d spurs, %d trunks", num_spur, num_trunk);
        return 1;
    }
    m.num_spur = num_spur;
    m.num_trunk = num_trunk;
    m.present = ((1 << num_spur) - 1) | (((1 << num_trunk) - 1) << TRUNK_BASE) | (1 << HOST);
    m.now = PS_NEVER;

    m.hdr_window = 2 * PS_US;
    m.learn_window = 2 * PS_US;
    m.end_window = 2 * PS_US;
    m.cmd_window = 10 * PS_US;
    m.age_slack = 5 * PS_US;
    m.latency = 2 * PS_US;

    tl_reset(&m.jabber_limit, 0x7d0);
    tl_reset(&m.rx_timeout, 0x640);
    tl_reset(&m.tx_stall, 0x640);
    tl_reset(&m.tx_max_bytes, 0x640);
    tl_reset(&m.age_time, 0x12c);
    tl_reset(&m.cell_reserve, 0x10);
    tl_reset(&m.desc_reserve, 0x00c00040);
    tl_reset(&m.frame_limit, 0x100);
    for (c = 0; c < NCLASS; c++)
        tl_reset(&m.class_limit[c], 0x100);
    for (p = 0; p < NPORT; p++) {
        for (c = 0; c < NCLASS; c++)
            m.last_delivered_ready[p][c] = PS_NEVER;
        tl_reset(&m.port_ctrl[p], 3);
        tl_reset(&m.port_vlan[p], 1);
        tl_reset(&m.port_pcp[p], 0x00fac688);
        tl_reset(&m.rx_cut[p], 0);
        tl_reset(&m.tx_cut[p], 0);
        tl_reset(&m.tx_reset[p], 0);
    }
    m.time_regs[3] = 2;
    m.time_regs[4] = 0x80000000u;
    m.time_regs[7] = 0x05f5e100;
    m.fdb_regs_known = 1;
    m.fdb_status_mask = 7;
    m.fdb_busy_until = PS_NEVER;
    m.htx_busy_until = PS_NEVER;
    m.last_error[0] = 0;
    return 0;
}

void icn_model_set_option(int option, long long value)
{
    switch (option) {
    case ICN_OPT_HDR_WINDOW:   m.hdr_window = value; break;
    case ICN_OPT_LEARN_WINDOW: m.learn_window = value; break;
    case ICN_OPT_END_WINDOW:   m.end_window = value; break;
    case ICN_OPT_CMD_WINDOW:   m.cmd_window = value; break;
    case ICN_OPT_AGE_SLACK:    m.age_slack = value; break;
    case ICN_OPT_LATENCY:      m.latency = value; break;
    case ICN_OPT_VERBOSE:      m.verbose = (int)value; break;
    default: fail("set_option: unknown option %d", option);
    }
}

/* ------------------------------------------------------------------------------------------ */
/* Registers                                                                                  */
/* ------------------------------------------------------------------------------------------ */

enum { REG_NONE, REG_RO, REG_RW, REG_WO, REG_W1C };

/* Access type of a register, REG_NONE when unmapped */
static int reg_kind(int addr)
{
    int region = (addr >> 12) & 0xf, off = addr & 0xffc;

    switch (region) {
    case 0:
        switch (off) {
        case 0x000: case 0x004: case 0x008: return REG_RO;
        case 0x00c: case 0x014: case 0x020: case 0x024: case 0x028: case 0x02c: return REG_RW;
        case 0x010: return REG_W1C;
        }
        return REG_NONE;
    case 1:
        if (off / 0x40 >= NPORT)
            return REG_NONE;
        switch (off & 0x3f) {
        case 0x00: case 0x04: case 0x08: return REG_RW;
        case 0x0c: return REG_RO;
        case 0x10: return REG_WO;
        }
        return REG_NONE;
    case 2:
        if (off / 0x100 >= NPORT)
            return REG_NONE;
        /* counter numbers 12 to 31 and 54 to 63 are not mapped */
        if (((off & 0xff) / 4 >= 12 && (off & 0xff) / 4 < 32) || (off & 0xff) / 4 >= 54)
            return REG_NONE;
        return REG_RO;
    case 3:
        switch (off) {
        case 0x00: case 0x04: case 0x08: case 0x0c: case 0x14: return REG_RW;
        case 0x10: return REG_RO;
        }
        return REG_NONE;
    case 4:
        switch (off) {
        case 0x00: case 0x04: case 0x08: return REG_RW;
        case 0x0c: return REG_WO;
        }
        return REG_NONE;
    case 5:
        if (off == 0x000 || off == 0x004)
            return REG_RO;
        if (off == 0x008 || off == 0x00c || off == 0x010 || (off >= 0x020 && off < 0x040))
            return REG_RW;
        if (off >= 0x400 && off < 0x400 + 4 * NPORT * NCLASS)
            return REG_RO;
        return REG_NONE;
    case 6:
        switch (off) {
        case 0x000: case 0x004: case 0x018: return REG_WO;
        case 0x008: case 0x010: case 0x014: return REG_RO;
        }
        return REG_NONE;
    case 7:
        switch (off) {
        case 0x000: case 0x004: case 0x008: return REG_RO;
        case 0x00c: case 0x010: case 0x014: case 0x01c: case 0x020: case 0x024: case 0x028:
            return REG_RW;
        case 0x018: return REG_WO;
        }
        return REG_NONE;
    }
    return REG_NONE;
}

static int rx_enable_seen(int port, ps_t t_start, ps_t t_hdr);
static int buffer_may_fill(const frame_t *f);

static void host_inject(ps_t t)
{
    frame_t *f = frame_new();
    int mask = m.htx_ctrl & ~(1 << HOST) & 0x7fff, cls = (m.htx_ctrl >> 16) & 7, e, enable;

    f->port = HOST;
    f->host = 1;
    f->len = m.htx_len + 4;
    f->data = (unsigned char *)malloc(f->len);
    memcpy(f->data, m.htx_buf, m.htx_len);
    put_fcs(f->data, m.htx_len);
    f->t_start = m.htx_start;
    f->t_end = f->t_hdr = t;
    f->resolved = 1;
    f->host_mask = mask;
    f->host_class = cls;

    /*
     * Receive enable of port 14. An injected frame has no line start, so any change between
     * the HOST_TX_CTRL write and the last data word allows either outcome.
     */
    enable = rx_enable_seen(HOST, f->t_start, t);
    if (tl_at(&m.port_ctrl[HOST], f->t_start) != tl_at(&m.port_ctrl[HOST], t))
        enable = 2;
    if (enable == 0) {
        cnt_add(HOST, DROP_BASE + RSN_RX_DISABLED, 1, 1);
        f->line_reason = RSN_RX_DISABLED;
        note("host frame %d: RX_DISABLED", f->id);
        return;
    }
    if (enable == 2)
        cnt_add(HOST, DROP_BASE + RSN_RX_DISABLED, 0, 1);
    f->maybe_disabled = enable == 2;
    f->maybe_nobuf = buffer_may_fill(f);
    cnt_add(HOST, MIB_RX_FRAMES, enable == 1, 1);
    cnt_add(HOST, SLOT_RX_OCTETS, enable == 1 ? f->len : 0, f->len);

    for (e = 0; e < NPORT; e++) {
        int down, adm, ci;
        copy_t *c;

        if (!((mask >> e) & 1))
            continue;
        if (!is_present(e)) {
            if (enable == 1)
                m.certain_drop[e][RSN_PORT_DOWN]++;
            continue;
        }
        down = port_down_in(e, t, t + m.end_window);
        if (down == 1) {
            if (enable == 1)
                m.certain_drop[e][RSN_PORT_DOWN]++;
            else
                m.maybe_drop[e]++;
            m.ever_down[e] = 1;
            continue;
        }
        ci = copy_new(f->id, e, t);
        c = &m.copies[ci];
        f->copies[e] = ci;
        {
            unsigned char *data = (unsigned char *)malloc(f->len);
            memcpy(data, f->data, f->len);
            variant_add(c, data, f->len, cls);
        }
        c->required = down == 0 && enable == 1;
        adm = admission_certain(cls, cells_of(f->len), t, t + m.end_window);
        if (adm > 0 && c->required) {
            m.certain_drop[e][adm]++;
            c->state = CP_SKIPPED;
            c->refused = 1;
            c->required = 0;
        } else if (adm < 0) {
            c->required = 0;
        }
    }
    note("host frame %d injected, mask %04x class %d", f->id, mask, cls);
}

int icn_model_reg_write(int addr, int data, int strb, int pslverr, long long t_ps)
{
    unsigned v = (unsigned)data;
    int kind, region, off, p;
    int expect_err = 0, either = 0;

    advance(t_ps);
    addr &= 0xfffc;
    region = addr >> 12;
    off = addr & 0xffc;
    kind = reg_kind(addr);

    if ((strb & 0xf) != 0xf || kind == REG_NONE || kind == REG_RO)
        expect_err = 1;
    else if (region == 6 && off == 0x000 && (((v >> 20) & 0xfff) < 60 || ((v >> 20) & 0xfff) > 1518))
        expect_err = 1;
    else if (region == 3 && off == 0x0c && t_ps < m.fdb_busy_until)
        either = 1;
    else if (region == 6 && off == 0x000 && m.htx_open)
        expect_err = 1;
    else if (region == 6 && off == 0x000 && t_ps < m.htx_busy_until)
        either = 1;
    else if (region == 6 && off == 0x004 && !m.htx_open)
        expect_err = 1;

    if (!either && pslverr != expect_err) {
        fail("APB write %04x = %08x at %lld ps: pslverr %d, expected %d", addr, v, t_ps, pslverr,
             expect_err);
        return ICN_ERR;
    }
    if (pslverr)
        return ICN_OK;

    switch (region) {
    case 0:
        switch (off) {
        case 0x00c: m.scratch = v; break;
        case 0x014: m.irq_enable = v; break;
        case 0x020: tl_set(&m.jabber_limit, t_ps, v & 0xffff); break;
        case 0x024: tl_set(&m.rx_timeout, t_ps, v & 0xffff); break;
        case 0x028: tl_set(&m.tx_stall, t_ps, v & 0xffff); break;
        case 0x02c: tl_set(&m.tx_max_bytes, t_ps, v & 0xffff); break;
        }
        break;

    case 1:
        p = off / 0x40;
        switch (off & 0x3f) {
        case 0x00:
            tl_set(&m.port_ctrl[p], t_ps, v & 3);
            if (!(v & 2))
                m.ever_down[p] = 1;
            break;
        case 0x04: tl_set(&m.port_vlan[p], t_ps, v & 0x7fff); break;
        case 0x08: tl_set(&m.port_pcp[p], t_ps, v & 0xffffff); break;
        case 0x10:
            if (v & 1) {
                cnt_add(p, MIB_RX_REENABLE, tl_now(&m.rx_cut[p]) == 1, tl_now(&m.rx_cut[p]) != 0);
                tl_set(&m.rx_cut[p], t_ps, 0);
            }
            if (v & 2) {
                cnt_add(p, MIB_TX_REENABLE, tl_now(&m.tx_cut[p]) == 1, tl_now(&m.tx_cut[p]) != 0);
                tl_set(&m.tx_cut[p], t_ps, 0);
            }
            break;
        }
        break;

    case 3:
        switch (off) {
        case 0x00: m.fdb_mac_lo = v; break;
        case 0x04: m.fdb_mac_hi = v & 0x0fffffff; break;
        case 0x08: m.fdb_ports = v; break;
        case 0x0c:
            if (t_ps < m.fdb_busy_until)
                note("FDB command at %lld ps accepted while the model saw it maybe busy", t_ps);
            fdb_command(v & 0xf, (v >> 16) & 0x7ff, t_ps);
            break;
        case 0x14: tl_set(&m.age_time, t_ps, v); break;
        }
        break;

    case 4:
        switch (off) {
        case 0x00: m.vlan_vid = v & 0xfff; break;
        case 0x04: m.vlan_members = v & 0x80007fff; break;
        case 0x08: m.vlan_untagged = v & 0x7fff; break;
        case 0x0c:
            if (v == 1) {
                long long e = vlan_at(m.vlan_vid, t_ps);
                m.vlan_members = (unsigned)(e & 0x7fff) | ((unsigned)((e >> 30) & 1) << 31);
                m.vlan_untagged = (unsigned)((e >> 15) & 0x7fff);
            } else if (v == 2) {
                vlan_write(m.vlan_vid,
                           vlan_pack(m.vlan_members, m.vlan_untagged, m.vlan_members >> 31), t_ps);
            }
            break;
        }
        break;

    case 5:
        switch (off) {
        case 0x008: tl_set(&m.cell_reserve, t_ps, v & 0xfff); break;
        case 0x00c: tl_set(&m.desc_reserve, t_ps, v & 0x00ff0fff); break;
        case 0x010: tl_set(&m.frame_limit, t_ps, v & 0xfff); break;
        default:
            if (off >= 0x020 && off < 0x040)
                tl_set(&m.class_limit[(off - 0x020) / 4], t_ps, v & 0xfff);
        }
        break;

    case 6:
        if (off == 0x000) {
            int len = (v >> 20) & 0xfff;
            m.htx_open = 1;
            m.htx_start = t_ps;
            m.htx_ctrl = v;
            m.htx_len = len;
            m.htx_words = 0;
        } else if (off == 0x004) {
            int i;
            for (i = 0; i < 4; i++)
                if (m.htx_words * 4 + i < (int)sizeof(m.htx_buf))
                    m.htx_buf[m.htx_words * 4 + i] = (unsigned char)(v >> (8 * i));
            m.htx_words++;
            if (m.htx_words * 4 >= m.htx_len) {
                m.htx_open = 0;
                m.htx_busy_until = t_ps + m.end_window;
                host_inject(t_ps);
            }
        }
        break;

    case 7:
        m.time_regs[off / 4] = v;
        break;
    }
    return ICN_OK;
}

int icn_model_reg_read(int addr, int data, int pslverr, long long t_ps)
{
    unsigned v = (unsigned)data, want = 0, mask = 0;
    int kind, region, off, p;

    advance(t_ps);
    addr &= 0xfffc;
    region = addr >> 12;
    off = addr & 0xffc;
    kind = reg_kind(addr);

    if (kind == REG_NONE) {
        if (!pslverr) {
            fail("APB read %04x at %lld ps: unmapped, pslverr expected", addr, t_ps);
            return ICN_ERR;
        }
        return ICN_OK;
    }
    if (kind == REG_WO)
        return ICN_OK;
    if (pslverr) {
        fail("APB read %04x at %lld ps: unexpected pslverr", addr, t_ps);
        return ICN_ERR;
    }

    switch (region) {
    case 0:
        switch (off) {
        case 0x000: want = 0x49434e54; mask = ~0u; break;
        case 0x004: want = 0x00010000; mask = ~0u; break;
        case 0x008: want = 1; mask = 1; break;
        case 0x00c: want = m.scratch; mask = ~0u; break;
        case 0x014: want = m.irq_enable; mask = 0x7f; break;
        case 0x020: want = (unsigned)tl_now(&m.jabber_limit); mask = ~0u; break;
        case 0x024: want = (unsigned)tl_now(&m.rx_timeout); mask = ~0u; break;
        case 0x028: want = (unsigned)tl_now(&m.tx_stall); mask = ~0u; break;
        case 0x02c: want = (unsigned)tl_now(&m.tx_max_bytes); mask = ~0u; break;
        }
        break;
    case 1:
        p = off / 0x40;
        switch (off & 0x3f) {
        case 0x00: want = (unsigned)tl_now(&m.port_ctrl[p]); mask = 3; break;
        case 0x04: want = (unsigned)tl_now(&m.port_vlan[p]); mask = 0x7fff; break;
        case 0x08: want = (unsigned)tl_now(&m.port_pcp[p]); mask = 0xffffff; break;
        case 0x0c:
            if (!is_present(p)) {
                want = 3;
                mask = 3;
            }
            break;
        }
        break;
    case 3:
        if (t_ps < m.fdb_busy_until && off != 0x14)
            break;
        switch (off) {
        case 0x00: want = m.fdb_mac_lo; mask = m.fdb_regs_known == 1 ? ~0u : 0; break;
        case 0x04: want = m.fdb_mac_hi; mask = m.fdb_regs_known == 1 ? 0x0fffffff : 0; break;
        case 0x08:
            want = m.fdb_ports;
            mask = m.fdb_regs_known == 1 ? 0x90007fff : m.fdb_regs_known == 3 ? 0x90007fff
                 : m.fdb_regs_known == 2 ? 0x10000000 : 0;
            if (m.fdb_regs_known == 1 && !(want & (1u << 31)) && (want & (1u << 28)))
                mask = 0x90007fff;
            break;
        case 0x10: want = m.fdb_status; mask = m.fdb_status_mask; break;
        case 0x14:
            want = (unsigned)tl_now(&m.age_time);
            mask = m.age_time.n > 1 && want > 0xfffff ? 0 : ~0u;
            break;
        }
        break;
    case 4:
        switch (off) {
        case 0x00: want = m.vlan_vid; mask = 0xfff; break;
        case 0x04: want = m.vlan_members; mask = 0x80007fff; break;
        case 0x08: want = m.vlan_untagged; mask = 0x7fff; break;
        }
        break;
    case 5:
        switch (off) {
        case 0x008: want = (unsigned)tl_now(&m.cell_reserve); mask = ~0u; break;
        case 0x00c: want = (unsigned)tl_now(&m.desc_reserve); mask = 0x00ff0fff; break;
        case 0x010: want = (unsigned)tl_now(&m.frame_limit); mask = ~0u; break;
        default:
            if (off >= 0x020 && off < 0x040) {
                timeline *tl = &m.class_limit[(off - 0x020) / 4];
                want = (unsigned)tl_now(tl);
                mask = ~0u;
            }
        }
        break;
    case 7:
        switch (off) {
        case 0x00c: want = m.time_regs[3]; mask = 0xff; break;
        case 0x010: want = m.time_regs[4]; mask = ~0u; break;
        case 0x01c: want = m.time_regs[7]; mask = ~0u; break;
        case 0x020: want = m.time_regs[8]; mask = 0xffff; break;
        case 0x024: want = m.time_regs[9]; mask = ~0u; break;
        case 0x028: want = m.time_regs[10]; mask = 0x3fffffff; break;
        }
        break;
    }

    if ((v & mask) != (want & mask)) {
        fail("APB read %04x at %lld ps: %08x, expected %08x under mask %08x", addr, t_ps, v,
             want & mask, mask);
        return ICN_ERR;
    }
    return ICN_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Receive                                                                                    */
/* ------------------------------------------------------------------------------------------ */


/*
 * Receive enable as seen by a frame, 1 enabled, 0 disabled, 2 either. Both are decided at the
 * frame start, but a frame that started enabled is still dropped by a disable written before
 * its header is parsed, which is up to the header window after its 64th byte (t_hdr). A
 * cut-off or re-enable keeps the end window either side of the start because the model only
 * estimates the line time of the jabber cut and the re-enable waits for rx_dv low.
 */
static int rx_enable_seen(int port, ps_t t_start, ps_t t_hdr)
{
    ps_t pts[32];
    int np = 0, i, on = 0, off = 0;

    pts[np++] = t_start;
    for (i = 0; i < m.rx_cut[port].n && np < 32; i++)
        if (m.rx_cut[port].p[i].t > t_start - m.end_window &&
            m.rx_cut[port].p[i].t <= t_start + m.end_window)
            pts[np++] = m.rx_cut[port].p[i].t;
    for (i = 0; i < np; i++) {
        if (!tl_at(&m.rx_cut[port], pts[i]) && (tl_at(&m.port_ctrl[port], t_start) & 1))
            on = 1;
        else
            off = 1;
    }

    /* Disable written while the frame was in progress */
    if (on) {
        const timeline *ctrl = &m.port_ctrl[port];
        for (i = 1; i < ctrl->n; i++)
            if (ctrl->p[i].t > t_start && ctrl->p[i].t <= t_hdr + m.hdr_window &&
                !(ctrl->p[i].v & 1))
                off = 1;
    }
    return on && off ? 2 : on;
}

static int frame_holds_cells(const frame_t *f)
{
    int e;

    if (f->line_reason)
        return 0;
    if (!f->resolved)
        return 1;
    for (e = 0; e < NPORT; e++)
        if (f->copies[e] >= 0 && m.copies[f->copies[e]].state == CP_PENDING)
            return 1;
    return 0;
}

/*
 * Whether the ingress writer of frame f may have found no free cell. We bound the cells in use
 * from above: every earlier frame with a copy not yet seen leaving, and a maximum frame being
 * received on every other port. One cell is the free list's tail and never handed out.
 */
static int buffer_may_fill(const frame_t *f)
{
    long long used = 0;
    int i, p;

    while (m.first_held < f->id && !frame_holds_cells(&m.frames[m.first_held]))
        m.first_held++;
    for (i = m.first_held; i < f->id; i++)
        if (frame_holds_cells(&m.frames[i]))
            used += cells_of(m.frames[i].len);
    for (p = 0; p < NPORT; p++)
        if (is_present(p) && p != f->port)
            used += cells_of(FRAME_MAX);
    return used + cells_of(f->len) > BUF_CELLS - 1;
}

int icn_model_rx(int port, const unsigned char *data, int len, int line_flags,
                 long long t_start_ps, long long t_end_ps)
{
    frame_t *f;
    int pre = (line_flags & ICN_LF_PRE_MASK) >> ICN_LF_PRE_SHIFT;
    int spur = port < TRUNK_BASE;
    int enable, jabber, reason = RSN_OK;

    if (port < 0 || port >= HOST || !is_present(port) || len < 0 || (len && !data)) {
        fail("rx: bad call, port %d, len %d", port, len);
        return -1;
    }
    if (!spur && (line_flags & ICN_LF_TIMEOUT)) {
        fail("rx: port %d is a trunk, which has no receive timeout", port);
        return -1;
    }
    advance(t_end_ps);
    if (line_flags & (ICN_LF_NO_SFD | ICN_LF_LOST))
        return -1;

    f = frame_new();
    f->port = port;
    f->len = len;
    f->data = (unsigned char *)malloc(len > 0 ? len : 1);
    if (len)
        memcpy(f->data, data, len);
    f->flags = line_flags;
    f->t_start = t_start_ps;
    f->t_end = t_end_ps;
    f->t_hdr = len >= FRAME_MIN ? t_end_ps - (len - FRAME_MIN) * byte_ps(port) : t_end_ps;
    if (!pre)
        pre = 7;

    enable = rx_enable_seen(port, t_start_ps, f->t_hdr);
    jabber = spur && !(line_flags & ICN_LF_RX_RESET) &&
             pre + 1 + len > tl_at(&m.jabber_limit, t_start_ps);

    /* The guard cuts the port off even when receive is disabled or already cut off */
    if (jabber) {
        ps_t t_cut = t_start_ps + (tl_at(&m.jabber_limit, t_start_ps) + 1) * byte_ps(port);
        int was_cut = (int)tl_at(&m.rx_cut[port], t_start_ps);
        if (m.rx_cut[port].p[m.rx_cut[port].n - 1].t > t_cut)
            t_cut = m.rx_cut[port].p[m.rx_cut[port].n - 1].t;
        tl_set(&m.rx_cut[port], t_cut, 1);
        cnt_add(port, MIB_RX_CUTOFF, !was_cut, 1);
    }

    if (enable == 0) {
        cnt_add(port, DROP_BASE + RSN_RX_DISABLED, 1, 1);
        f->line_reason = RSN_RX_DISABLED;
        f->resolved = 1;
        note("frame %d port %d: RX_DISABLED", f->id, port);
        return f->id;
    }

    /* Line checks in the order of precedence */
    if (line_flags & ICN_LF_RX_RESET)
        reason = RSN_RX_RESET;
    else if (jabber)
        reason = RSN_JABBER;
    else if (line_flags & ICN_LF_TIMEOUT)
        reason = RSN_RX_TIMEOUT;
    else if (line_flags & ICN_LF_RX_ER)
        reason = RSN_RX_ERROR;
    else if (len > FRAME_MAX)
        reason = RSN_OVERSIZE;
    else if (len < FRAME_MIN || (line_flags & ICN_LF_DRIBBLE))
        reason = RSN_RUNT;
    else if (!fcs_good(data, len))
        reason = RSN_FCS;

    if (reason) {
        f->line_reason = reason;
        f->resolved = 1;
        cnt_add(port, DROP_BASE + reason, enable == 1, 1);
        if (enable == 2)
            cnt_add(port, DROP_BASE + RSN_RX_DISABLED, 0, 1);
        note("frame %d port %d: %s", f->id, port, reason_name[reason]);
        return f->id;
    }

    f->maybe_disabled = enable == 2;
    f->maybe_nobuf = buffer_may_fill(f);
    cnt_add(port, MIB_RX_FRAMES, enable == 1, 1);
    cnt_add(port, SLOT_RX_OCTETS, enable == 1 ? len : 0, len);

    /* Learning, with the header configuration known so far */
    if (!(data[6] & 1)) {
        ps_t t2 = f->t_hdr + m.hdr_window < m.now ? f->t_hdr + m.hdr_window : m.now;
        hdr_conf hc[NOUT];
        int nhc = header_confs(f, f->t_hdr, t2, hc, NOUT), i, nok = 0;

        int same_vid = 1;

        for (i = 0; i < nhc; i++) {
            nok += (((hc[i].vlan & m.present) >> port) & 1) && ((hc[i].vlan >> 30) & 1);
            same_vid &= hc[i].base.vid == hc[0].base.vid;
        }
        for (i = 0; i < nhc; i++) {
            int full_lo, full_hi;
            if (!((((hc[i].vlan & m.present) >> port) & 1) && ((hc[i].vlan >> 30) & 1)))
                continue;
            fdb_learn(mac_at(data + 6), hc[i].base.vid, port, t_end_ps,
                      nok < nhc || !same_vid || enable == 2 || f->maybe_nobuf, &full_lo, &full_hi);
            cnt_add(port, MIB_LEARN_FULL, full_lo, full_hi);
            if (same_vid && nok == nhc)
                break;
        }
    }

    note("frame %d port %d len %d accepted, header at %lld ps", f->id, port, len, f->t_hdr);
    return f->id;
}

int icn_model_port_event(int port, int event, long long t_ps)
{
    if (port < 0 || port >= HOST || !is_present(port)) {
        fail("port_event: bad port %d", port);
        return ICN_ERR;
    }
    advance(t_ps);
    switch (event) {
    case ICN_EV_TX_RESET_ON:
        tl_set(&m.tx_reset[port], t_ps, 1);
        m.ever_down[port] = 1;
        break;
    case ICN_EV_TX_RESET_OFF:
        tl_set(&m.tx_reset[port], t_ps, 0);
        break;
    case ICN_EV_TX_CLK_STOP:
        /* The watchdog may or may not fire, so the port counts as maybe down until re-enabled */
        tl_set(&m.tx_cut[port], t_ps, 2);
        m.ever_down[port] = 1;
        m.clk_stops[port]++;
        cnt_add(port, MIB_TX_CUTOFF, 0, 1);
        break;
    case ICN_EV_TX_CLK_START:
        break;
    case ICN_EV_RX_RESET_ON:
    case ICN_EV_RX_RESET_OFF:
        break;
    default:
        fail("port_event: unknown event %d", event);
        return ICN_ERR;
    }
    return ICN_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Transmit                                                                                   */
/* ------------------------------------------------------------------------------------------ */

static int variant_match(const copy_t *c, const unsigned char *data, int len, int prefix)
{
    int v;

    for (v = 0; v < c->nvar; v++) {
        if (prefix) {
            if (len <= c->var[v].len && !memcmp(c->var[v].data, data, len))
                return v;
        } else if (c->var[v].len == len && !memcmp(c->var[v].data, data, len)) {
            return v;
        }
    }
    return -1;
}

static void describe_mismatch(int port, const unsigned char *data, int len, char *buf, int size)
{
    int q, best = -1, best_at = -1;

    for (q = m.qhead[port]; q < m.qlen[port]; q++) {
        const copy_t *c = &m.copies[m.queue[port][q]];
        int v;
        if (c->state != CP_PENDING)
            continue;
        for (v = 0; v < c->nvar; v++) {
            int i, n = len < c->var[v].len ? len : c->var[v].len;
            for (i = 0; i < n && c->var[v].data[i] == data[i]; i++)
                ;
            if (i > best_at) {
                best_at = i;
                best = m.queue[port][q];
            }
        }
    }
    if (best < 0) {
        snprintf(buf, size, "no copy is pending on port %d", port);
        return;
    }
    {
        const copy_t *c = &m.copies[best];
        snprintf(buf, size, "closest pending copy is of frame %d (len %d), first difference at byte "
                 "%d: got %02x, expected %02x", c->frame, c->var[0].len, best_at,
                 best_at < len ? data[best_at] : 0,
                 best_at < c->var[0].len ? c->var[0].data[best_at] : 0);
    }
}

static void tx_record(int port, ps_t t_start, int len, int cls, int copy)
{
    if (m.ntx[port] == m.captx[port]) {
        m.captx[port] = m.captx[port] ? m.captx[port] * 2 : 64;
        m.txh[port] = (tx_rec *)realloc(m.txh[port], sizeof(tx_rec) * m.captx[port]);
    }
    m.txh[port][m.ntx[port]].t_start = t_start;
    m.txh[port][m.ntx[port]].t_end = t_start + (8 + len) * byte_ps(port);
    m.txh[port][m.ntx[port]].len = len;
    m.txh[port][m.ntx[port]].cls = cls;
    m.txh[port][m.ntx[port]].copy = copy;
    m.ntx[port]++;
}

/* Line timing of a delivered copy: store and forward, gap, latency and strict priority */
static int check_timing(int port, const copy_t *c, const frame_t *f, int cls, ps_t t_start)
{
    ps_t bt = byte_ps(port);
    ps_t prev_end = PS_NEVER, t_ok = f->t_end, lead;
    int i;

    for (i = m.ntx[port] - 1; i >= 0; i--)
        if (m.txh[port][i].t_start != PS_NEVER) {
            prev_end = m.txh[port][i].t_end;
            break;
        }

    if (t_start < f->t_end) {
        fail("tx port %d: frame %d starts at %lld ps, before it ended at ingress (%lld ps)",
             port, c->frame, t_start, f->t_end);
        return ICN_ERR;
    }

    /* One bit time and 200 ppm of the previous frame cover clock edges and offsets */
    if (prev_end != PS_NEVER &&
        t_start - prev_end < 12 * bt - bt / 8 - (prev_end - m.txh[port][i].t_start) / 5000) {
        fail("tx port %d: frame %d starts %lld ps after the previous frame ended, under 12 byte "
             "times", port, c->frame, t_start - prev_end);
        return ICN_ERR;
    }

    if (prev_end != PS_NEVER && prev_end + 12 * bt > t_ok)
        t_ok = prev_end + 12 * bt;
    if (m.latency && t_start > t_ok + m.latency) {
        fail("tx port %d: frame %d starts at %lld ps, %lld ps after the port could take it",
             port, c->frame, t_start, t_start - t_ok);
        return ICN_ERR;
    }

    /*
     * A port picks its next frame no earlier than 2 us before that frame's start on the wire,
     * the end of the previous gap. A lower class frame is therefore wrong only if this copy was
     * surely enqueued before the earliest such pick.
     */
    lead = 2000000;
    for (i = m.ntx[port] - 1; i >= 0; i--) {
        const tx_rec *r = &m.txh[port][i];
        if (r->t_start - lead <= c->t_ready + m.end_window)
            break;
        if (r->cls < cls) {
            fail("tx port %d: class %d frame at %lld ps went ahead of waiting class %d frame %d",
                 port, r->cls, r->t_start, cls, c->frame);
            return ICN_ERR;
        }
    }
    return ICN_OK;
}

/*
 * Whether a transmission of len frame bytes from t_start runs past TX_MAX_BYTES, which counts
 * preamble and SFD: 1 under every limit in force meanwhile, 0 under none, 2 under some.
 */
static int over_max_bytes(int port, int len, ps_t t_start)
{
    long long vals[8];
    int n, i, over = 0, under = 0;

    if (port >= TRUNK_BASE)
        return 0;
    n = tl_span(&m.tx_max_bytes, t_start, t_start + (8 + len) * byte_ps(port), vals, 8);
    for (i = 0; i < n; i++) {
        if (8 + len > vals[i])
            over = 1;
        else
            under = 1;
    }
    return over && under ? 2 : over;
}

/* Byte-limit cut-off of the watchdog: counted, and the port stays down until re-enabled */
static void byte_limit_cut(int port, ps_t t_start)
{
    ps_t t_cut = t_start + (tl_at(&m.tx_max_bytes, t_start) + 1) * byte_ps(port);
    const timeline *cut = &m.tx_cut[port];

    if (cut->p[cut->n - 1].t > t_cut)
        t_cut = cut->p[cut->n - 1].t;
    tl_set(&m.tx_cut[port], t_cut, 1);
    cnt_add(port, MIB_TX_CUTOFF, 1, 1);
    m.ever_down[port] = 1;
    note("port %d: TX_MAX_BYTES cut-off at %lld ps", port, t_cut);
}

static int match_tx(int port, const unsigned char *data, int len, int line_flags, ps_t t_start,
                    int timed, int ingress)
{
    int q, best = -1, bv = -1, i, cls, r = ICN_OK;
    copy_t *c;
    frame_t *f;
    char why[256];

    resolve_due(1);

    if (line_flags & ICN_LF_TX_ER) {
        for (q = m.qhead[port]; q < m.qlen[port]; q++) {
            c = &m.copies[m.queue[port][q]];
            if (c->state == CP_PENDING && (i = variant_match(c, data, len, 1)) >= 0) {
                c->state = CP_ABANDONED;
                tx_record(port, timed ? t_start : PS_NEVER, len, c->var[i].cls, -1);
                if (timed && over_max_bytes(port, c->var[i].len, t_start) == 1 &&
                    8 + len + 2 >= tl_at(&m.tx_max_bytes, t_start))
                    byte_limit_cut(port, t_start);
                note("port %d: copy of frame %d abandoned with tx_er", port, c->frame);
                return ICN_OK;
            }
        }
        fail("tx port %d at %lld ps: abandoned frame (%d bytes sent) matches no pending copy",
             port, t_start, len);
        return ICN_ERR;
    }

    if (!fcs_good(data, len)) {
        describe_mismatch(port, data, len, why, sizeof(why));
        fail("tx port %d at %lld ps: bad FCS on a %d-byte frame; %s", port, t_start, len, why);
        return ICN_ERR;
    }

    for (q = m.qhead[port]; q < m.qlen[port] && best < 0; q++) {
        c = &m.copies[m.queue[port][q]];
        if (c->state != CP_PENDING)
            continue;
        bv = variant_match(c, data, len, 0);
        if (bv >= 0)
            best = m.queue[port][q];
    }

    if (best < 0) {
        for (q = 0; q < m.qlen[port]; q++) {
            c = &m.copies[m.queue[port][q]];
            if (variant_match(c, data, len, 0) < 0)
                continue;
            if (c->state == CP_DELIVERED) {
                fail("tx port %d at %lld ps: copy of frame %d sent twice", port, t_start, c->frame);
                return ICN_ERR;
            }
            if (c->refused) {
                fail("tx port %d at %lld ps: copy of frame %d sent, but the admission limits "
                     "refuse it", port, t_start, c->frame);
                return ICN_ERR;
            }
            if (c->state == CP_SKIPPED) {
                fail("tx port %d at %lld ps: copy of frame %d comes after later frames of its "
                     "class were sent", port, t_start, c->frame);
                return ICN_ERR;
            }
        }
        describe_mismatch(port, data, len, why, sizeof(why));
        fail("tx port %d at %lld ps: unexpected %d-byte frame; %s", port, t_start, len, why);
        return ICN_ERR;
    }

    c = &m.copies[best];
    f = &m.frames[c->frame];
    cls = c->var[bv].cls;

    if (timed && over_max_bytes(port, len, t_start) == 1) {
        fail("tx port %d at %lld ps: frame %d of %d bytes sent whole past TX_MAX_BYTES", port,
             t_start, c->frame, len);
        r = ICN_ERR;
    }

    if (ingress >= 0 && f->port != ingress) {
        fail("host rx at %lld ps: frame %d came from port %d, HOST_RX_STATUS says %d", t_start,
             c->frame, f->port, ingress);
        r = ICN_ERR;
    }

    /* Class order; earlier copies of the class that were passed over are taken as dropped */
    if (m.last_delivered_ready[port][cls] != PS_NEVER &&
        c->t_ready + m.end_window < m.last_delivered_ready[port][cls]) {
        fail("tx port %d at %lld ps: frame %d of class %d sent after a later frame of its class",
             port, t_start, c->frame, cls);
        r = ICN_ERR;
    }
    for (q = m.qhead[port]; q < m.qlen[port]; q++) {
        copy_t *o = &m.copies[m.queue[port][q]];
        int same = 0;
        if (o->state != CP_PENDING || o == c)
            continue;
        for (i = 0; i < o->nvar; i++)
            same |= o->var[i].cls == cls;
        if (same && o->nvar == 1 && o->t_ready + m.end_window < c->t_ready) {
            o->state = CP_SKIPPED;
            note("port %d: copy of frame %d passed over, taken as dropped", port, o->frame);
        }
    }
    c->state = CP_DELIVERED;
    c->delivered = bv;
    if (c->t_ready > m.last_delivered_ready[port][cls])
        m.last_delivered_ready[port][cls] = c->t_ready;
    while (m.qhead[port] < m.qlen[port] &&
           m.copies[m.queue[port][m.qhead[port]]].state != CP_PENDING)
        m.qhead[port]++;

    if (timed && check_timing(port, c, f, cls, t_start) != ICN_OK)
        r = ICN_ERR;
    tx_record(port, timed ? t_start : PS_NEVER, len, cls, best);
    note("port %d: frame %d delivered", port, c->frame);
    return r;
}

int icn_model_tx(int port, const unsigned char *data, int len, int line_flags,
                 long long t_start_ps)
{
    if (port < 0 || port >= HOST || !is_present(port) || len <= 0 || !data) {
        fail("tx: bad call, port %d, len %d", port, len);
        return ICN_ERR;
    }
    advance(t_start_ps);
    return match_tx(port, data, len, line_flags, t_start_ps, 1, -1);
}

int icn_model_host_rx(const unsigned char *data, int len, int ingress_port, long long t_ps)
{
    if (len <= 0 || !data) {
        fail("host_rx: bad call, len %d", len);
        return ICN_ERR;
    }
    advance(t_ps);
    return match_tx(HOST, data, len, 0, t_ps, 0, ingress_port);
}

/* ------------------------------------------------------------------------------------------ */
/* Counters and report                                                                        */
/* ------------------------------------------------------------------------------------------ */

static int congestion_word(int counter)
{
    return counter == DROP_BASE + RSN_ADMISSION || counter == DROP_BASE + RSN_NO_DESC ||
           counter == DROP_BASE + RSN_PORT_DOWN || counter == DROP_BASE + RSN_NO_BUFFER ||
           counter == MIB_TX_UNDERRUN;
}

/* Some event that takes transmit down in [t1, t2]: reset, clock stop, cut-off or disable */
static int tx_down_event_in(int port, ps_t t1, ps_t t2)
{
    const timeline *tls[3] = { &m.tx_reset[port], &m.tx_cut[port], &m.port_ctrl[port] };
    int k, i;

    for (k = 0; k < 3; k++)
        for (i = 1; i < tls[k]->n; i++) {
            const tl_point *pt = &tls[k]->p[i];
            int down = k < 2 ? pt->v != 0 : !(pt->v & 2) && (tls[k]->p[i - 1].v & 2);
            if (down && pt->t >= t1 && pt->t <= t2)
                return 1;
        }
    return 0;
}

/*
 * A frame that left whole still counts as PORT_DOWN when transmit goes down in the first gap
 * bytes (3 on a spur, 6 on a trunk), because the core has not yet written the end of its gap.
 * Half a byte time either side covers the sampling edges.
 */
static int gap_hazard(int port, const tx_rec *r)
{
    ps_t bt = byte_ps(port);
    int gap = port < TRUNK_BASE ? 3 : 6;

    if (r->t_start == PS_NEVER)
        return 0;
    return tx_down_event_in(port, r->t_end - bt / 2, r->t_end + gap * bt + bt / 2);
}

/* TX_FRAMES and TX_OCTETS of the frames sent whole on a port; the host port has none */
static void tx_ranges(int port, range *frames, range *octets)
{
    int i;

    frames->lo = frames->hi = octets->lo = octets->hi = 0;
    if (port == HOST)
        return;
    for (i = 0; i < m.ntx[port]; i++) {
        const tx_rec *r = &m.txh[port][i];
        int sure;
        if (r->copy < 0)
            continue;
        sure = !gap_hazard(port, r);
        frames->lo += sure;
        frames->hi += 1;
        octets->lo += sure ? r->len : 0;
        octets->hi += r->len;
    }
}

/* Model range of one counter word */
static range word_range(int port, int counter)
{
    range r = { 0, 0 };

    if (counter == MIB_TX_FRAMES) {
        range oct;
        tx_ranges(port, &r, &oct);
        return r;
    }
    if (counter == MIB_RX_OCTETS_LO || counter == MIB_RX_OCTETS_HI ||
        counter == MIB_TX_OCTETS_LO || counter == MIB_TX_OCTETS_HI) {
        range w = m.cnt[port][SLOT_RX_OCTETS], frames;
        if (counter >= MIB_TX_OCTETS_LO)
            tx_ranges(port, &frames, &w);
        if (counter == MIB_RX_OCTETS_HI || counter == MIB_TX_OCTETS_HI) {
            r.lo = w.lo >> 32;
            r.hi = w.hi >> 32;
        } else if ((w.lo >> 32) == (w.hi >> 32)) {
            r.lo = w.lo & 0xffffffffLL;
            r.hi = w.hi & 0xffffffffLL;
        } else {
            r.lo = 0;
            r.hi = 0xffffffffLL;
        }
        return r;
    }
    return m.cnt[port][counter];
}

int icn_model_counter(int port, int counter, long long dut_value)
{
    range r;
    long long v = dut_value & 0xffffffffLL;

    resolve_due(1);
    if (port < 0 || port >= NPORT || counter < 0 || counter >= MIB_WORDS) {
        fail("counter: bad call, port %d, counter %d", port, counter);
        return ICN_ERR;
    }
    m.dut[port][counter].given = 1;
    m.dut[port][counter].value = v;

    /* An absent port has no queue, so only host copies sent to it count there */
    if (congestion_word(counter) && !is_present(port)) {
        long long want = counter == DROP_BASE + RSN_PORT_DOWN ? m.certain_drop[port][RSN_PORT_DOWN] : 0;
        if (v != want) {
            fail("counter %d of port %d (not present): DUT %lld, model %lld", counter, port, v, want);
            return ICN_ERR;
        }
        return ICN_OK;
    }
    if (congestion_word(counter))
        return ICN_OK;

    r = word_range(port, counter);
    if (v < (r.lo & 0xffffffffLL) || v > r.hi) {
        if (r.lo == r.hi)
            fail("counter %d of port %d: DUT %lld, model %lld", counter, port, v, r.lo);
        else
            fail("counter %d of port %d: DUT %lld, model %lld..%lld", counter, port, v, r.lo, r.hi);
        return ICN_ERR;
    }
    return ICN_OK;
}

int icn_model_pending(int port)
{
    int p, q, n = 0;

    resolve_due(1);
    for (p = 0; p < NPORT; p++) {
        if (port >= 0 && p != port)
            continue;
        if (port_down_in(p, m.now, m.now))
            continue;
        for (q = m.qhead[p]; q < m.qlen[p]; q++) {
            const copy_t *c = &m.copies[m.queue[p][q]];
            n += c->state == CP_PENDING && c->required;
        }
    }
    return n;
}

int icn_model_peek(int port, unsigned char *buf, int maxlen)
{
    int q, best = -1;

    if (port < 0 || port >= NPORT)
        return 0;
    resolve_due(1);
    for (q = m.qhead[port]; q < m.qlen[port]; q++) {
        int ci = m.queue[port][q];
        const copy_t *c = &m.copies[ci];
        if (c->state != CP_PENDING || !c->required)
            continue;
        if (best < 0 || c->var[0].cls > m.copies[best].var[0].cls)
            best = ci;
    }
    if (best < 0)
        return 0;
    if (m.copies[best].var[0].len > maxlen)
        return -maxlen - 1;
    memcpy(buf, m.copies[best].var[0].data, m.copies[best].var[0].len);
    return m.copies[best].var[0].len;
}

/*
 * Joint congestion check. Every required copy that was not delivered must be counted once:
 * at its egress port as ADMISSION, NO_DESC or PORT_DOWN, or with its whole frame as NO_BUFFER
 * at the ingress port. A frame is a NO_BUFFER candidate when none of its copies was delivered.
 */
typedef struct {
    int port;
    int mask;
    int count;
    int chosen;
} nobuf_group;

static int nb_ngroups;
static nobuf_group nb_groups[256];
static long long nb_need_lo[NPORT], nb_need_hi[NPORT], nb_left[NPORT];
static long long nb_steps;

static int nobuf_search(int g, long long *acc)
{
    int k, e;

    if (++nb_steps > 2000000)
        return -1;
    if (g == nb_ngroups) {
        for (e = 0; e < NPORT; e++)
            if (acc[e] < nb_need_lo[e] || acc[e] > nb_need_hi[e] || nb_left[e] != 0)
                return 0;
        return 1;
    }
    {
        nobuf_group *gr = &nb_groups[g];
        int hi = gr->count, lo = 0;
        long long rest = 0;
        int j;

        /* Groups of one ingress port share that port's NO_BUFFER count */
        for (j = g + 1; j < nb_ngroups; j++)
            if (nb_groups[j].port == gr->port)
                rest += nb_groups[j].count;
        if (hi > nb_left[gr->port])
            hi = (int)nb_left[gr->port];
        if (nb_left[gr->port] - rest > lo)
            lo = (int)(nb_left[gr->port] - rest);
        for (k = lo; k <= hi; k++) {
            int r;
            for (e = 0; e < NPORT; e++)
                if ((gr->mask >> e) & 1)
                    acc[e] += k;
            nb_left[gr->port] -= k;
            gr->chosen = k;
            r = nobuf_search(g + 1, acc);
            nb_left[gr->port] += k;
            for (e = 0; e < NPORT; e++)
                if ((gr->mask >> e) & 1)
                    acc[e] -= k;
            if (r)
                return r;
        }
    }
    return 0;
}

static void reconcile(void)
{
    long long missing[NPORT] = { 0 }, optional[NPORT] = { 0 }, abandoned[NPORT] = { 0 };
    long long counted[NPORT] = { 0 };
    int e, q, i, any_nobuf = 0, any_missing = 0, given_all = 1;

    for (e = 0; e < NPORT; e++) {
        for (q = 0; q < m.qlen[e]; q++) {
            const copy_t *c = &m.copies[m.queue[e][q]];
            if (c->state == CP_DELIVERED || c->refused)
                continue;
            if (c->state == CP_ABANDONED)
                abandoned[e]++;
            else if (c->required)
                missing[e]++;
            else
                optional[e]++;
        }
    }

    for (e = 0; e < NPORT; e++)
        any_missing |= missing[e] != 0;

    for (e = 0; e < NPORT; e++) {
        int w[4] = { DROP_BASE + RSN_ADMISSION, DROP_BASE + RSN_NO_DESC,
                     DROP_BASE + RSN_PORT_DOWN, MIB_TX_UNDERRUN };
        int need = missing[e] || abandoned[e] || m.certain_drop[e][RSN_ADMISSION] ||
                   m.certain_drop[e][RSN_NO_DESC] || m.certain_drop[e][RSN_PORT_DOWN];
        if (!is_present(e))
            continue;
        for (i = 0; i < 4; i++) {
            if (m.dut[e][w[i]].given)
                counted[e] += m.dut[e][w[i]].value;
            else if (need) {
                fail("report: counter %d of port %d was never given, and port %d has copies to "
                     "account for", w[i], e, e);
                given_all = 0;
            }
        }
        if (any_missing && !m.dut[e][DROP_BASE + RSN_NO_BUFFER].given) {
            int f;
            for (f = 0; f < m.nframes; f++)
                if (m.frames[f].port == e && !m.frames[f].line_reason && m.frames[f].maybe_nobuf)
                    break;
            if (f < m.nframes) {
                fail("report: NO_BUFFER of port %d was never given, and copies are missing", e);
                given_all = 0;
            }
        }
        if (m.dut[e][DROP_BASE + RSN_NO_BUFFER].given && m.dut[e][DROP_BASE + RSN_NO_BUFFER].value)
            any_nobuf = 1;

        if (m.dut[e][DROP_BASE + RSN_ADMISSION].value < m.certain_drop[e][RSN_ADMISSION])
            fail("report: port %d ADMISSION %lld, below the %d copies the limits refuse", e,
                 m.dut[e][DROP_BASE + RSN_ADMISSION].value, m.certain_drop[e][RSN_ADMISSION]);
        if (m.dut[e][DROP_BASE + RSN_NO_DESC].value < m.certain_drop[e][RSN_NO_DESC])
            fail("report: port %d NO_DESC %lld, below the %d copies the reserve refuses", e,
                 m.dut[e][DROP_BASE + RSN_NO_DESC].value, m.certain_drop[e][RSN_NO_DESC]);
        if (m.dut[e][DROP_BASE + RSN_PORT_DOWN].value < m.certain_drop[e][RSN_PORT_DOWN])
            fail("report: port %d PORT_DOWN %lld, below the %d copies sent to it while down", e,
                 m.dut[e][DROP_BASE + RSN_PORT_DOWN].value, m.certain_drop[e][RSN_PORT_DOWN]);
        if (!m.ever_down[e] && m.dut[e][DROP_BASE + RSN_PORT_DOWN].value)
            fail("report: port %d counts %lld PORT_DOWN, but it was never down", e,
                 m.dut[e][DROP_BASE + RSN_PORT_DOWN].value);
        if (m.dut[e][MIB_TX_UNDERRUN].value > abandoned[e])
            fail("report: port %d counts %lld TX_UNDERRUN, but only %lld frames were cut", e,
                 m.dut[e][MIB_TX_UNDERRUN].value, abandoned[e]);
    }
    if (!given_all)
        return;

    for (e = 0; e < NPORT; e++) {
        long long certain = m.certain_drop[e][RSN_ADMISSION] + m.certain_drop[e][RSN_NO_DESC] +
                            m.certain_drop[e][RSN_PORT_DOWN];
        nb_need_lo[e] = missing[e] + certain - counted[e];
        nb_need_hi[e] = missing[e] + certain + optional[e] + abandoned[e] + m.maybe_drop[e] -
                        counted[e];
        for (i = 0; i < m.ntx[e]; i++)
            if (m.txh[e][i].copy >= 0 && gap_hazard(e, &m.txh[e][i]))
                nb_need_hi[e]++;
    }

    if (!any_nobuf) {
        for (e = 0; e < NPORT; e++)
            if (is_present(e) && (nb_need_lo[e] > 0 || nb_need_hi[e] < 0))
                fail("report: port %d counts %lld copies as ADMISSION, NO_DESC, PORT_DOWN or "
                     "TX_UNDERRUN, model has %lld missing (+%lld optional, +%lld cut)", e,
                     counted[e], missing[e] + m.certain_drop[e][RSN_ADMISSION] +
                     m.certain_drop[e][RSN_NO_DESC] + m.certain_drop[e][RSN_PORT_DOWN],
                     optional[e], abandoned[e]);
        return;
    }

    /* NO_BUFFER candidates grouped by ingress port and set of missing copies */
    nb_ngroups = 0;
    for (i = 0; i < m.nframes; i++) {
        const frame_t *f = &m.frames[i];
        int mask = 0, delivered = 0, dropped = 0, g;
        if (f->line_reason || !f->resolved || !f->maybe_nobuf)
            continue;
        for (g = 0; g < f->nout; g++)
            dropped |= f->out[g].reason != 0;
        for (e = 0; e < NPORT; e++) {
            if (f->copies[e] < 0)
                continue;
            if (m.copies[f->copies[e]].state == CP_DELIVERED)
                delivered = 1;
            else if (m.copies[f->copies[e]].required)
                mask |= 1 << e;
        }
        if (delivered || (!mask && !dropped))
            continue;
        for (g = 0; g < nb_ngroups; g++)
            if (nb_groups[g].port == f->port && nb_groups[g].mask == mask)
                break;
        if (g == nb_ngroups) {
            if (nb_ngroups == 256) {
                fail("report: too many NO_BUFFER candidate groups to reconcile");
                return;
            }
            nb_groups[g].port = f->port;
            nb_groups[g].mask = mask;
            nb_groups[g].count = 0;
            nb_ngroups++;
        }
        nb_groups[g].count++;
    }
    for (e = 0; e < NPORT; e++)
        nb_left[e] = m.dut[e][DROP_BASE + RSN_NO_BUFFER].value;
    {
        long long acc[NPORT] = { 0 };
        int r;
        nb_steps = 0;
        r = nobuf_search(0, acc);
        if (r < 0)
            fail("report: NO_BUFFER reconciliation gave up after %lld steps", nb_steps);
        else if (r == 0)
            fail("report: no choice of NO_BUFFER frames explains the congestion counters");
    }
}

static void write_expect(const char *path)
{
    FILE *fp = fopen(path, "w");
    int e, i;

    if (!fp) {
        fail("report: cannot write %s", path);
        return;
    }
    fprintf(fp, "# port\tindex\tframe_len\teth_dst\teth_src\tvlan_id\tvlan_pcp\teth_type\t"
                "inner_type\tptp_type\tfcs\n");
    for (e = 0; e < NPORT; e++) {
        int idx = 0;
        for (i = 0; i < m.ntx[e]; i++) {
            const copy_t *c;
            const unsigned char *d;
            int len, type, inner = -1, ptp = -1, off = 14;

            if (m.txh[e][i].copy < 0)
                continue;
            c = &m.copies[m.txh[e][i].copy];
            d = c->var[c->delivered].data;
            len = c->var[c->delivered].len;
            type = (d[12] << 8) | d[13];
            fprintf(fp, "%d\t%d\t%d\t%02x:%02x:%02x:%02x:%02x:%02x\t%02x:%02x:%02x:%02x:%02x:%02x\t",
                    e, idx++, len, d[0], d[1], d[2], d[3], d[4], d[5], d[6], d[7], d[8], d[9],
                    d[10], d[11]);
            if (type == 0x8100) {
                inner = (d[16] << 8) | d[17];
                off = 18;
                fprintf(fp, "%d\t%d\t", ((d[14] & 0x0f) << 8) | d[15], d[14] >> 5);
            } else {
                fprintf(fp, "-\t-\t");
            }
            if ((inner < 0 ? type : inner) == 0x88f7 && len > off)
                ptp = d[off] & 0x0f;
            fprintf(fp, "0x%04x\t", type);
            if (inner >= 0)
                fprintf(fp, "0x%04x\t", inner);
            else
                fprintf(fp, "-\t");
            if (ptp >= 0)
                fprintf(fp, "%d\t", ptp);
            else
                fprintf(fp, "-\t");
            fprintf(fp, "%02x%02x%02x%02x\n", d[len - 4], d[len - 3], d[len - 2], d[len - 1]);
        }
    }
    fclose(fp);
}

int icn_model_report(const char *expect_path)
{
    int p, q, pend = 0;

    resolve_due(1);
    reconcile();
    for (p = 0; p < NPORT; p++)
        for (q = m.qhead[p]; q < m.qlen[p]; q++)
            pend += m.copies[m.queue[p][q]].state == CP_PENDING && m.copies[m.queue[p][q]].required;
    if (expect_path && *expect_path)
        write_expect(expect_path);
    printf("icn_model: %d frames, %d expected copies, %d never seen, %d errors\n", m.nframes,
           m.ncopies, pend, m.errors);
    return m.errors;
}

const char *icn_model_last_error(void)
{
    return m.last_error;
}

int icn_model_errors(void)
{
    return m.errors;
}
