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
#define PS_MS        1000000000LL
#define CORE_PS      2500LL
#define MM_CTRL_RESET 0x00030a00
#define MM_CTRL_MASK  0x000f7f0f
#define IRQ_BITS     0xfff

#define PS_NEVER     LLONG_MIN
#define PS_NEVER_END LLONG_MAX
#define PS_US        1000000LL
#define SPUR_BYTE_PS 800000LL
#define TRUNK_BYTE_PS 8000LL

/* Drop reasons */
enum {
    RSN_OK = 0, RSN_FCS = 1, RSN_RUNT = 2, RSN_OVERSIZE = 3, RSN_RX_ERROR = 4, RSN_JABBER = 5,
    RSN_RX_TIMEOUT = 6, RSN_REASSEMBLY = 7, RSN_RX_RESET = 8, RSN_VLAN_INGRESS = 9,
    RSN_NO_DEST = 10, RSN_NO_BUFFER = 11, RSN_ADMISSION = 12, RSN_NO_DESC = 13,
    RSN_MAX_SDU = 14, RSN_BLOCKED = 15, RSN_GATE_CLOSED = 16, RSN_METER_RED = 17,
    RSN_FRER_DUP = 18, RSN_FRER_ROGUE = 19, RSN_PORT_DOWN = 20, RSN_RX_DISABLED = 21,
    RSN_TX_MAX_SDU = 22, RSN_COUNT = 23
};

static const char *const reason_name[RSN_COUNT] = {
    "OK", "FCS", "RUNT", "OVERSIZE", "RX_ERROR", "JABBER", "RX_TIMEOUT", "REASSEMBLY",
    "RX_RESET", "VLAN_INGRESS", "NO_DEST", "NO_BUFFER", "ADMISSION", "NO_DESC", "MAX_SDU",
    "BLOCKED", "GATE_CLOSED", "METER_RED", "FRER_DUP", "FRER_ROGUE", "PORT_DOWN", "RX_DISABLED",
    "TX_MAX_SDU"
};

/* Counter words */
enum {
    MIB_RX_FRAMES = 0, MIB_RX_OCTETS_LO = 1, MIB_RX_OCTETS_HI = 2, MIB_TX_FRAMES = 3,
    MIB_TX_OCTETS_LO = 4, MIB_TX_OCTETS_HI = 5, MIB_TX_UNDERRUN = 6, MIB_RX_CUTOFF = 7,
    MIB_RX_REENABLE = 8, MIB_TX_CUTOFF = 9, MIB_TX_REENABLE = 10, MIB_LEARN_FULL = 11,
    MIB_MM_ASS_ERROR = 12, MIB_MM_SMD_ERROR = 13, MIB_MM_ASS_OK = 14, MIB_MM_FRAG_RX = 15,
    MIB_MM_FRAG_TX = 16, MIB_MM_HOLD = 17, MIB_MM_VERIFY_FAIL = 18, MIB_TX_OVERRUN = 19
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
    int pushes;
} fdb_history;

typedef struct {
    int reason;
    int mask;
    int untag;
    int vid, pcp, dei, cls;
    int trap;
    int handle;
} outcome;

enum { CP_PENDING, CP_DELIVERED, CP_SKIPPED, CP_ABANDONED };

typedef struct {
    unsigned char *data;
    int len;
    int cls;
    int seq_at;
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
    int voided;
    ps_t t_out;
    int frer, req0, sure_up, seen_gen, gen_port, frer_drop;
} copy_t;

/* Stream identification and FRER */
#define NSTREAM      128
#define NFUNC        128
#define FRER_BRANCHES 256
#define FRER_LEAD    (200 * 1000LL)

enum { FV_NONE, FV_PASS, FV_DUP, FV_ROGUE };
enum { FC_PASSED, FC_DISCARDED, FC_OUT_OF_ORDER, FC_ROGUE, FC_LOST, FC_TAGLESS, FC_RESETS,
       FC_LATENT_RESETS };
enum { FE_FRAME, FE_WRITE, FE_READ };

typedef struct {
    signed char admitted;
    signed char verdict;
    int gen;
} frer_dec;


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
    ps_t t_point;
    int ts_req, ts_tag;
    int maybe_disabled;
    int maybe_nobuf;
    int maybe_reset;
    ps_t t_settle;
    int nout;
    outcome out[NOUT];
    int copies[NPORT];
    int frer_h, frer_stage, frer_adm, frer_slot, frer_told;
    frer_dec frer_final;
} frame_t;

typedef struct {
    ps_t t_start, t_end;
    int len;
    int cls;
    int copy;
    int path;
} tx_rec;

/* Merge sublayer */
enum { PATH_EXPRESS, PATH_PREEMPT };

enum { BURST_EXPRESS, BURST_CUT, BURST_PFRAG, BURST_PFINAL, BURST_VERIFY, BURST_RESPOND };

typedef struct {
    ps_t t_start, t_end;
    int kind;
    int cls;
    int in_pframe;
} burst_t;

/* The verify status may take any code of mask somewhere in [lo, hi] */
typedef struct {
    ps_t lo, hi;
    int mask;
} mm_step;

typedef struct {
    mm_step *step;
    int nstep, capstep;
    int run;
    int sent;
    int loose;
    int limit, vtime;
    ps_t first_due;
    ps_t v_start, v_end;
    ps_t fail_lo, fail_hi;
    int late_told;
    int owed;
    int owed_maybe;
    ps_t owed_since;
    int down;
} mm_verify;

typedef struct {
    int open;
    int fcount, next_frag, last_fcount;
    unsigned char buf[4096];
    int len;
    ps_t t_first;
    int frags;
    int cut_off;
    int need_cause;
    ps_t cut_end;
    int cut_bytes;
    ps_t cut_data_start, cut_start;
    int final_valid;
    ps_t final_end, final_data_start;
    int final_off, final_bytes, final_total;
    int final_cls;
    int burst[64];
    int nburst;
} mm_tx;

typedef struct {
    int open;
    int maybe;
    int fcount, next_frag;
    unsigned char buf[4096];
    int len;
    ps_t t_start, t_hdr, t_point;
    int mpackets;
    int enable;
    int dropped_fcount;
    ps_t reset_at;
    ps_t frag_end;
} mm_rx;

/*
 * The last frame a port handed on, kept until a receive reset can no longer reach it: what it
 * added to the counters and the FDB, so that a reset before its end crossed can take it back.
 */
typedef struct {
    int frame;
    int enable;
    int mm, mm_sure, ok_lo, ok_hi;
    int learns, bucket, snaps, pushed, full_lo, full_hi, vid;
    unsigned long long mac;
    fdb_bucket before;
} rx_tail;

typedef struct {
    long long lo, hi;
} range;

typedef struct {
    int given;
    long long value;
} dut_word;

typedef struct {
    ps_t lo, hi;
    int kind;
    int frame;
    int port;
    int off;
    unsigned value;
} frer_event;

/* Latent error contributions, shared between branches as an immutable list */
typedef struct frer_lat {
    ps_t lo, hi;
    int contrib;
    struct frer_lat *prev;
} frer_lat;

typedef struct {
    unsigned ctrl, reset_msec;
    int take_any, recov, span;
    unsigned history;
    int gen;
    long long count[8];
    int timer_on, timer_n;
    ps_t load_lo, load_hi;
    frer_lat *lat;
    int held;
    int ndec, capdec;
    frer_dec *dec;
} frer_branch;

typedef struct {
    int used, active, lost;
    int slot_base;
    frer_event *ev;
    int nev, capev, done;
    frer_branch *br;
    int nbr, capbr;
    int *uf;
    int nuf, capuf;
    unsigned cfg[4];
    ps_t ctrl_t, lat_clear, cnt_clear;
    unsigned lat_ctrl, lat_period;
    int lat_loose;
    range lat_resets_before;
} frer_func;


typedef struct {
    ps_t t;
    long double ns;
    long double rate;
    int epoch;
} ptp_anchor;

typedef struct {
    ps_t t_add;
    int port, tag, known;
    long double lo, hi;
} ts_entry;

/* Stream filters, gates and meters */
#define NFILTER      128
#define NSGATE       16
#define NMETER       64
#define SG_ENTRIES   8
#define SG_LAG_NS    120.0L
#define METER_PS     (256 * CORE_PS)
#define FLUSH_WAIT_PS (10240 * CORE_PS)

typedef struct {
    long double base;
    long long cycle;
    int len;
    unsigned ctrl[SG_ENTRIES], ivl[SG_ENTRIES], oct[SG_ENTRIES];
    long double until;
    int hold;
} sg_run;

typedef struct {
    unsigned ctrl;
    unsigned admin[SG_ENTRIES][3], oper[SG_ENTRIES][3];
    unsigned base_hi, base_lo, base_ns, cycle, len;
    unsigned oper_regs[5];
    long long errors;
    int closed_rx, closed_oct;
    sg_run *run;
    int nrun, caprun;
    int pending, loose, swapped;
    long double pending_base;
    long long inst;
    long long left_lo, left_hi;
} qci_gate;

typedef struct {
    unsigned cir, cbs, eir, ebs, ctrl;
    int red;
    long long c_lo, c_hi, e_lo, e_hi;
    ps_t t_lo, t_hi;
} qci_meter;

typedef struct {
    ps_t t;
    unsigned char lo[6], hi[6];
} qci_log;

typedef struct {
    unsigned key, ctrl;
    int blocked;
    qci_log *log;
    int nlog, caplog;
} qci_filter;

/* Gate lists: one run per accepted change, and an open run after each stop */
#define NENTRY       64

typedef struct {
    int all_open, never, maybe;
    long double base;
    long long cycle;
    int len;
    unsigned char op[NENTRY], gates[NENTRY];
    long long ivl[NENTRY];
    unsigned regs[6];
    int epoch;
    ps_t t_accept, t_start, t_end, t_drop;
    long double freeze;
} gate_run;

typedef struct {
    unsigned reg[0x30 / 4];
    unsigned char admin_op[NENTRY], admin_gates[NENTRY], oper_op[NENTRY], oper_gates[NENTRY];
    unsigned admin_ivl[NENTRY], oper_ivl[NENTRY];
    unsigned oper_regs[6], change_regs[3];
    range errors;
    gate_run *run;
    int nrun, caprun, swapped, loose, list_known;
    timeline cbs_enable, cbs_idle[NCLASS], cbs_send[NCLASS], cbs_hi[NCLASS], cbs_lo[NCLASS];
} sched_port;

static struct {
    int num_spur, num_trunk;
    int present;
    ps_t now;

    ps_t hdr_window, learn_window, end_window, cmd_window, age_slack, latency;
    ps_t fifo_crossing, mm_window;
    int verbose;

    /* Registers */
    unsigned scratch, irq_enable;
    timeline jabber_limit, rx_timeout, tx_stall, tx_max_bytes;
    timeline port_ctrl[NPORT], port_vlan[NPORT], port_pcp[NPORT];
    timeline rx_cut[NPORT], tx_cut[NPORT], tx_reset[NPORT];
    timeline age_time;
    timeline cell_reserve, desc_reserve, frame_limit, class_limit[NCLASS];
    timeline max_sdu[NPORT * NCLASS];
    timeline mm_ctrl[NPORT], mm_preempt[NPORT];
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
    ps_t hrx_ready_t;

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

    /* Merge sublayer */
    burst_t *wire[NPORT];
    int nwire[NPORT], capwire[NPORT];
    mm_verify ver[NPORT];
    mm_tx mtx[NPORT];
    mm_rx mrx[NPORT];
    rx_tail rxt[NPORT];
    ps_t irq_fail_lo[64], irq_fail_hi[64];
    int irq_fail_sure[64], nirq_fail;
    ps_t irq7_clear, irq10_clear;

    /* PTP time and gate engines */
    ptp_anchor *ptp;
    int nptp, capptp, ptp_epoch;
    sched_port sched[NPORT];

    /* Timestamps */
    timeline rx_lat[NPORT], tx_lat[NPORT];
    unsigned hrx_ts[3], hts[3];
    int hrx_ts_read, hts_read;
    long double hts_got;
    ts_entry *ts;
    int nts, capts, ts_popped, ts_lost, ts_loose, ts_next;
    int ts_tracked[4];

    /* Stream identification and FRER */
    timeline sid_lo[NSTREAM], sid_hi[NSTREAM], sid_ctrl[NSTREAM], rtag_ports;
    int sid_written;
    unsigned frer_select;
    frer_func func[NFUNC];
    int frer_list[NFUNC], nfrer_list;
    int frer_final;
    frer_lat **lat_blocks;
    int nlat_blocks, lat_used, lat_cap;
    ps_t irq11_clear;

    /* Stream filters, gates and meters */
    qci_filter qf[NFILTER];
    qci_gate qg[NSGATE];
    qci_meter qm[NMETER];
    unsigned qsel[3];
    int qci_used;

    /* Counters and events */
    range cnt[NPORT][MIB_WORDS];
    dut_word dut[NPORT][MIB_WORDS];
    int certain_drop[NPORT][RSN_COUNT];
    int maybe_drop[NPORT];
    int ever_down[NPORT];
    int clk_stops[NPORT];

    /* Reporting */
    int matched;
    int completed;
    ps_t completed_t;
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

/* Receive clock period: one nibble on a spur, one byte on a trunk */
static ps_t rx_clock(int p)
{
    return p < TRUNK_BASE ? byte_ps(p) / 2 : byte_ps(p);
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
    h->pushes++;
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

static int rtag_offset(const unsigned char *d, int len);
static int stream_handles(const frame_t *f, int vid, ps_t t1, ps_t t2, int *h, int max);
static void frer_register(frame_t *f, int h);
static void qci_outcomes(frame_t *f);
static void frer_lose(int h, const char *why);
static int gen_choices(const frame_t *f, int h, int *g);
static void frer_run(int force);
static void frer_observe(frame_t *f);
static void frer_finish(void);
static range frer_drop_open(int p, int r);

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
    f->t_point = PS_NEVER;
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

static void variant_add_at(copy_t *c, unsigned char *data, int len, int cls, int seq_at)
{
    int i;

    for (i = 0; i < c->nvar; i++)
        if (c->var[i].len == len && c->var[i].cls == cls && c->var[i].seq_at == seq_at &&
            !memcmp(c->var[i].data, data, len)) {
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
    c->var[c->nvar].seq_at = seq_at;
    c->nvar++;
}

static void variant_add(copy_t *c, unsigned char *data, int len, int cls)
{
    variant_add_at(c, data, len, cls, -1);
}

/*
 * Egress editing of one copy. rtag is the port's R-TAG setting (0 keep, 1 insert, 2 remove, 3
 * keep) and gen the number a generation function gave the frame: -1 for none, -2 for one not
 * known yet, whose two bytes are left at 0 with their offset in seq_at.
 */
static unsigned char *edit_copy(const frame_t *f, const outcome *o, int e, int rtag, int gen,
                                int *out_len, int *seq_at)
{
    const unsigned char *d = f->data;
    int len = f->len;
    int tagged_in = len >= 18 && d[12] == 0x81 && d[13] == 0x00;
    int tag_out = !((o->untag >> e) & 1);
    int rt = rtag_offset(d, len), body = tagged_in ? 16 : 12, n = 12, at = -1;
    unsigned char *r = (unsigned char *)malloc(len + 16 + 64);

    *seq_at = -1;
    if (o->trap || f->host || e == HOST) {
        memcpy(r, d, len);
        *out_len = len;
        return r;
    }

    memcpy(r, d, 12);
    if (tag_out) {
        r[n++] = 0x81;
        r[n++] = 0x00;
        if (tagged_in && (((d[14] & 0x0f) << 8) | d[15]) == o->vid) {
            r[n++] = d[14];
            r[n++] = d[15];
        } else {
            r[n++] = (unsigned char)((o->pcp << 5) | (o->dei << 4) | (o->vid >> 8));
            r[n++] = (unsigned char)(o->vid & 0xff);
        }
    }
    if (rt >= 0) {
        if (rtag != 2) {
            memcpy(r + n, d + rt, 6);
            n += 6;
        }
        body = rt + 6;
    } else if (rtag == 1 && gen != -1) {
        at = n;
    }
    memcpy(r + n, d + body, len - 4 - body);
    n += len - 4 - body;
    while (n < FRAME_MIN - 4)
        r[n++] = 0;

    /* The R-TAG stage follows the VLAN editor, so a frame padded there grows by 6 */
    if (at >= 0) {
        memmove(r + at + 6, r + at, n - at);
        r[at] = 0xf1;
        r[at + 1] = 0xc1;
        r[at + 2] = 0;
        r[at + 3] = 0;
        r[at + 4] = gen >= 0 ? (unsigned char)(gen >> 8) : 0;
        r[at + 5] = gen >= 0 ? (unsigned char)(gen & 0xff) : 0;
        if (gen < 0)
            *seq_at = at + 4;
        n += 6;
    }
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

/* The port goes down at t inside the end window of copies resolved before t, so they may drop */
static void down_after_resolve(int e, ps_t t)
{
    int q;

    for (q = m.qhead[e]; q < m.qlen[e]; q++) {
        copy_t *c = &m.copies[m.queue[e][q]];
        if (c->state == CP_PENDING && c->required && c->t_ready + m.end_window > t) {
            c->required = 0;
            c->sure_up = 0;
            note("port %d: down at %lld ps in the end window of frame %d", e, t, c->frame);
        }
    }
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

/* Frame of len bytes over QUEUE_MAX_SDU of queue (e, cls) in [t1, t2]: 0 never, 1 always, 2 partly */
static int sdu_over(int e, int cls, int len, ps_t t1, ps_t t2)
{
    long long vals[8];
    int n = tl_span(&m.max_sdu[e * NCLASS + cls], t1, t2, vals, 8), i, over = 0, under = 0;

    for (i = 0; i < n; i++) {
        if (vals[i] && len > vals[i])
            over = 1;
        else
            under = 1;
    }
    return over && under ? 2 : over;
}

/*
 * Refusals of one copy at admission. TX_MAX_SDU comes first and is counted here, exactly when
 * the copy is certain and its frame surely stored. The congestion refusals are left to the
 * reconciliation at the end.
 */
static void admit_copy(copy_t *c, int e, int rx_len, ps_t t, int stored)
{
    int adm = -2, over = -2, i;

    for (i = 0; i < c->nvar; i++) {
        int a = admission_certain(c->var[i].cls, cells_of(rx_len), t, t + m.end_window);
        int o = sdu_over(e, c->var[i].cls, rx_len, t, t + m.end_window);
        adm = adm == -2 || adm == a ? a : -1;
        over = over == -2 || over == o ? o : 2;
    }
    if (over == 1) {
        cnt_add(e, DROP_BASE + RSN_TX_MAX_SDU, c->required && stored, 1);
        c->state = CP_SKIPPED;
        c->refused = 1;
        c->required = 0;
        return;
    }
    if (over == 2) {
        cnt_add(e, DROP_BASE + RSN_TX_MAX_SDU, 0, 1);
        c->required = 0;
    }
    if (adm > 0 && c->required) {
        m.certain_drop[e][adm]++;
        c->state = CP_SKIPPED;
        c->refused = 1;
        c->required = 0;
    } else if (adm < 0) {
        c->required = 0;
    }
}

/* A copy for a port that is down may meet QUEUE_MAX_SDU first, which the specification leaves open */
static int down_or_sdu(int e, const int *classes, int n, int len, ps_t t)
{
    int i;

    for (i = 0; i < n; i++)
        if (sdu_over(e, classes[i], len, t, t + m.end_window)) {
            cnt_add(e, DROP_BASE + RSN_TX_MAX_SDU, 0, 1);
            return 1;
        }
    return 0;
}

/* Header result of a received frame from PORT_VLAN and PORT_PCP_MAP values */
static void classify(const frame_t *f, long long pv, long long pm, outcome *o)
{
    const unsigned char *d = f->data;
    int tagged = d[12] == 0x81 && d[13] == 0x00;

    memset(o, 0, sizeof(*o));
    o->handle = -1;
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
    int nhc, i, hs[NOUT], nh;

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
        nh = stream_handles(f, o.vid, t1, t2, hs, NOUT);
        for (r = 0; r < nres; r++) {
            int k;
            for (k = 0; k < nh; k++) {
                outcome q = o;
                q.handle = hs[k];
                q.mask = res[r] < 0 ? members : (res[r] & members);
                q.mask &= ~(1 << f->port);
                if (!q.mask) {
                    q.reason = RSN_NO_DEST;
                    q.handle = -1;
                }
                outcome_add(f, &q);
            }
        }
    }
    if (f->maybe_disabled) {
        outcome o;
        memset(&o, 0, sizeof(o));
        o.reason = RSN_RX_DISABLED;
        outcome_add(f, &o);
    }
    if (f->maybe_reset) {
        outcome o;
        memset(&o, 0, sizeof(o));
        o.reason = RSN_RX_RESET;
        outcome_add(f, &o);
    }
}

/* Turn a resolved frame's outcomes into ingress counts and expected copies */
static void make_copies(frame_t *f)
{
    int any_mask = 0, all_mask = 0x7fff, e, i, n_rtag, nh = 0, hs[NOUT];
    long long rtag_vals[4];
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
        int down;
        copy_t *c;
        int ci;

        if (!((any_mask >> e) & 1))
            continue;

        /*
         * A frame resolved early for a copy on another port has an end window that reaches
         * past the last call. A port down so far may still come up in that window.
         */
        down = port_down_in(e, t_ready, t_ready + m.end_window);
        if (down == 1 && is_present(e) && t_ready + m.end_window > m.now)
            down = 2;
        if (down == 1) {
            int classes[NOUT], nc = 0;
            for (i = 0; i < f->nout; i++)
                if (!f->out[i].reason && ((f->out[i].mask >> e) & 1))
                    classes[nc++] = f->out[i].cls;
            if (((all_mask >> e) & 1) && !down_or_sdu(e, classes, nc, f->len, t_ready))
                m.certain_drop[e][RSN_PORT_DOWN]++;
            else
                m.maybe_drop[e]++;
            m.ever_down[e] = 1;
            continue;
        }

        ci = copy_new(f->id, e, t_ready);
        c = &m.copies[ci];
        f->copies[e] = ci;
        c->seen_gen = -1;
        c->sure_up = down == 0;
        n_rtag = tl_span(&m.rtag_ports, t_ready, t_ready + m.end_window, rtag_vals, 4);
        for (i = 0; i < f->nout; i++) {
            outcome *o = &f->out[i];
            int len, r, g, seq_at, gens[2], ngen;
            unsigned char *data;
            if (o->reason || !((o->mask >> e) & 1))
                continue;
            ngen = gen_choices(f, o->handle, gens);
            for (r = 0; r < n_rtag; r++)
                for (g = 0; g < ngen; g++) {
                    int setting = e < HOST ? (int)((rtag_vals[r] >> (2 * e)) & 3) : 0;
                    data = edit_copy(f, o, e, setting, gens[g], &len, &seq_at);
                    variant_add_at(c, data, len, o->cls, seq_at);
                    if (seq_at >= 0)
                        c->gen_port = 1;
                }
        }
        c->required = ((all_mask >> e) & 1) && down == 0;

        /* Certain refusals; lengths and cells are the stored frame's, before any edit */
        admit_copy(c, e, f->len, t_ready, !f->maybe_nobuf);
        note("frame %d port %d -> copy at %d, %d variant(s)%s", f->id, f->port, e, c->nvar,
             c->required ? "" : ", optional");
    }

    /* A frame of a stream whose FRER function is in use waits for the frame-end step */
    for (i = 0; i < f->nout; i++) {
        int k, dup = 0;
        if (f->out[i].reason)
            continue;
        for (k = 0; k < nh; k++)
            dup |= hs[k] == f->out[i].handle;
        if (!dup)
            hs[nh++] = f->out[i].handle;
    }
    if (nh == 1 && hs[0] >= 0 && m.func[hs[0]].active)
        frer_register(f, hs[0]);
    else if (nh > 1)
        for (i = 0; i < nh; i++)
            if (hs[i] >= 0 && m.func[hs[i]].active)
                frer_lose(hs[i], "a frame's stream handle depends on when its header was parsed");
}

static void resolve(frame_t *f)
{
    if (f->resolved)
        return;
    f->resolved = 1;
    if (f->line_reason || f->host)
        return;
    resolve_rx(f);
    qci_outcomes(f);
    make_copies(f);
}

/*
 * Resolve frames in arrival order whose header window has passed. Force 1 resolves every frame
 * that a receive reset can no longer discard, force 2 every frame.
 */
static void resolve_due(int force)
{
    while (m.first_unresolved < m.nframes) {
        frame_t *f = &m.frames[m.first_unresolved];
        if (!f->resolved && force < 2 && f->t_settle > m.now)
            break;
        if (!force && !f->resolved && f->t_hdr + m.hdr_window > m.now)
            break;
        resolve(f);
        m.first_unresolved++;
    }
}

static void mm_eval(int p, ps_t now);

static void advance(ps_t t)
{
    int p;

    if (t > m.now)
        m.now = t;
    resolve_due(0);
    frer_run(0);
    for (p = 0; p < HOST; p++)
        if (is_present(p))
            mm_eval(p, m.now);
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
        free(m.mm_ctrl[p].p);
        free(m.mm_preempt[p].p);
        free(m.wire[p]);
        free(m.ver[p].step);
        free(m.sched[p].run);
        free(m.rx_lat[p].p);
        free(m.tx_lat[p].p);
        free(m.sched[p].cbs_enable.p);
        for (i = 0; i < NCLASS; i++) {
            free(m.sched[p].cbs_idle[i].p);
            free(m.sched[p].cbs_send[i].p);
            free(m.sched[p].cbs_hi[i].p);
            free(m.sched[p].cbs_lo[i].p);
        }
    }
    for (i = 0; i < NPORT * NCLASS; i++)
        free(m.max_sdu[i].p);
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
    free(m.ptp);
    free(m.ts);
    for (i = 0; i < NSTREAM; i++) {
        free(m.sid_lo[i].p);
        free(m.sid_hi[i].p);
        free(m.sid_ctrl[i].p);
    }
    free(m.rtag_ports.p);
    for (i = 0; i < NFUNC; i++) {
        for (v = 0; v < m.func[i].nbr; v++)
            free(m.func[i].br[v].dec);
        free(m.func[i].br);
        free(m.func[i].ev);
        free(m.func[i].uf);
    }
    for (i = 0; i < NFILTER; i++)
        free(m.qf[i].log);
    for (i = 0; i < NSGATE; i++)
        free(m.qg[i].run);
    for (i = 0; i < m.nlat_blocks; i++)
        free(m.lat_blocks[i]);
    free(m.lat_blocks);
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
    m.mm_window = 2 * PS_US;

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
        tl_reset(&m.mm_ctrl[p], MM_CTRL_RESET);
        tl_reset(&m.mm_preempt[p], 0);
        for (c = 0; c < NCLASS; c++)
            tl_reset(&m.max_sdu[p * NCLASS + c], 0);
        m.ver[p].fail_lo = PS_NEVER;
        m.ver[p].v_start = m.ver[p].v_end = PS_NEVER;
        m.mtx[p].last_fcount = -1;
        m.mrx[p].dropped_fcount = -1;
        m.mrx[p].reset_at = PS_NEVER;
        m.mrx[p].frag_end = PS_NEVER;
        m.rxt[p].frame = -1;
        m.sched[p].list_known = 1;
        tl_reset(&m.rx_lat[p], 0);
        tl_reset(&m.tx_lat[p], 0);
        tl_reset(&m.sched[p].cbs_enable, 0);
        for (c = 0; c < NCLASS; c++) {
            tl_reset(&m.sched[p].cbs_idle[c], 0);
            tl_reset(&m.sched[p].cbs_send[c], 0);
            tl_reset(&m.sched[p].cbs_hi[c], 0);
            tl_reset(&m.sched[p].cbs_lo[c], 0);
        }
    }
    m.irq7_clear = PS_NEVER;
    m.irq10_clear = PS_NEVER;
    m.irq11_clear = PS_NEVER;
    for (c = 0; c < NSTREAM; c++) {
        tl_reset(&m.sid_lo[c], 0);
        tl_reset(&m.sid_hi[c], 0);
        tl_reset(&m.sid_ctrl[c], 0);
    }
    tl_reset(&m.rtag_ports, 0);
    for (c = 0; c < NSGATE; c++) {
        m.qg[c].ctrl = 1;
        m.qg[c].inst = -1;
        m.qg[c].left_lo = m.qg[c].left_hi = LLONG_MAX / 4;
    }
    for (c = 0; c < NMETER; c++)
        m.qm[c].t_lo = m.qm[c].t_hi = PS_NEVER;
    for (c = 0; c < NFUNC; c++) {
        m.func[c].cfg[0] = 0x100;
        m.func[c].ctrl_t = m.func[c].lat_clear = m.func[c].cnt_clear = PS_NEVER;
    }
    m.completed = -1;
    for (p = 0; p < 4; p++)
        m.ts_tracked[p] = -1;
    m.time_regs[3] = 2;
    m.time_regs[4] = 0x80000000u;
    m.time_regs[7] = 0x05f5e100;
    m.fdb_regs_known = 1;
    m.fdb_status_mask = 7;
    m.fdb_busy_until = PS_NEVER;
    m.htx_busy_until = PS_NEVER;
    m.hrx_ready_t = PS_NEVER;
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
    case ICN_OPT_FIFO_CROSSING: m.fifo_crossing = value; break;
    case ICN_OPT_MM_WINDOW:    m.mm_window = value; break;
    default: fail("set_option: unknown option %d", option);
    }
}

/* ------------------------------------------------------------------------------------------ */
/* PTP time                                                                                   */
/* ------------------------------------------------------------------------------------------ */

/*
 * The time bus is followed as straight pieces from anchors: samples given by the testbench,
 * and the sets, offsets and rate changes the model sees written. A set or an offset starts a
 * new epoch, which stops every gate engine.
 */
#define NS_PER_SEC   1000000000LL
#define PTP_SLACK    (2 * CORE_PS)

static long double ptp_rate(void)
{
    return ((long double)(m.time_regs[3] & 0xff) + (long double)m.time_regs[4] / 4294967296.0L) /
           (long double)CORE_PS;
}

static void ptp_anchor_add(ps_t t, long double ns, int new_epoch)
{
    ptp_anchor *a;

    if (m.nptp == m.capptp) {
        m.capptp = m.capptp ? m.capptp * 2 : 16;
        m.ptp = (ptp_anchor *)realloc(m.ptp, sizeof(ptp_anchor) * m.capptp);
    }
    a = &m.ptp[m.nptp++];
    a->t = t;
    a->ns = ns;
    a->rate = ptp_rate();
    a->epoch = m.ptp_epoch + (new_epoch != 0);
    m.ptp_epoch = a->epoch;
}

/* PTP nanoseconds on the bus at t, -1 when unknown; the epoch through *epoch */
static long double ptp_at(ps_t t, int *epoch)
{
    int i;

    for (i = m.nptp - 1; i >= 0; i--)
        if (m.ptp[i].t <= t) {
            if (epoch)
                *epoch = m.ptp[i].epoch;
            if (m.ptp[i].ns < 0)
                return -1;
            return m.ptp[i].ns + (long double)(t - m.ptp[i].t) * m.ptp[i].rate;
        }
    if (epoch)
        *epoch = -1;
    return -1;
}

/* Simulation time when the bus first shows ns in the given epoch, PS_NEVER if it never does */
static ps_t ptp_sim_of(long double ns, int epoch)
{
    int i, last = -1;

    for (i = 0; i < m.nptp; i++) {
        const ptp_anchor *a = &m.ptp[i];
        if (a->epoch != epoch || a->ns < 0)
            continue;
        if (a->ns >= ns && last < 0)
            return a->t;
        if (a->ns <= ns)
            last = i;
    }
    if (last < 0)
        return PS_NEVER;
    for (i = last + 1; i < m.nptp && m.ptp[i].epoch == epoch; i++)
        if (m.ptp[i].ns >= ns)
            break;
    {
        const ptp_anchor *a = &m.ptp[last];
        ps_t t = a->t + (ps_t)((ns - a->ns) / a->rate + 0.999L);
        if (i < m.nptp && m.ptp[i].epoch != epoch && t >= m.ptp[i].t)
            return PS_NEVER;
        if (i < m.nptp && m.ptp[i].epoch == epoch && t > m.ptp[i].t)
            t = m.ptp[i].t;
        return t;
    }
}

static void sched_stop_all(ps_t t);
static void qci_stop_all(ps_t t);

/* TIME_CMD, TIME_INCR_NS and TIME_INCR_FRAC as the model sees them written */
static void ptp_write(int off, unsigned v, ps_t t)
{
    long double now;

    if (off == 0x00c || off == 0x010) {
        now = ptp_at(t, NULL);
        m.time_regs[off / 4] = v;
        ptp_anchor_add(t, now, 0);
        return;
    }
    m.time_regs[off / 4] = v;
    if (off != 0x018)
        return;
    if (v & 2) {
        long long sec = ((long long)(m.time_regs[8] & 0xffff) << 32) | m.time_regs[9];
        ptp_anchor_add(t, (long double)sec * NS_PER_SEC + (m.time_regs[10] & 0x3fffffff), 1);
        sched_stop_all(t);
        qci_stop_all(t);
    }
    if (v & 4) {
        now = ptp_at(t, NULL);
        ptp_anchor_add(t, now < 0 ? -1 : now + (int)m.time_regs[5], 1);
        sched_stop_all(t);
        qci_stop_all(t);
    }
}

int icn_model_ptp_sample(long long t_ps, long long sec, long long ns)
{
    int epoch;
    long double was;

    if (sec < 0 || ns < 0 || ns >= NS_PER_SEC) {
        fail("ptp_sample: bad time %lld s %lld ns", sec, ns);
        return ICN_ERR;
    }
    advance(t_ps);
    was = ptp_at(t_ps, &epoch);
    ptp_anchor_add(t_ps, (long double)sec * NS_PER_SEC + ns, 0);
    note("PTP sample at %lld ps: %lld.%09lld, model had %.1Lf ns", t_ps, sec, ns, was);
    return ICN_OK;
}

/* ------------------------------------------------------------------------------------------ */
/* Scheduled traffic                                                                          */
/* ------------------------------------------------------------------------------------------ */

enum { OP_SET = 0, OP_HOLD = 1, OP_RELEASE = 2 };

#define GATE_MIN_NS  40LL
#define GATE_MAX_NS  999999999LL
#define NEVER_NS     1e30L
#define MAX_EVENTS   256

/* Gate changes follow the bus by 1 to 4 core cycles */
#define GATE_LAG_LO  CORE_PS
#define GATE_LAG_HI  (4 * CORE_PS + PTP_SLACK)

/* Floor of a long double within the range of long long, without libm */
static long double lfloor(long double v)
{
    long long i = (long long)v;

    return (long double)i > v ? (long double)(i - 1) : (long double)i;
}

static int mm_active(int p, ps_t t1, ps_t t2);
static ps_t burst_max(int p);

typedef struct {
    long double x;
    ps_t t;
    int gates;
    int op;
    int entry;
    int swap;
} gate_ev;

/* Start allowance of the fit check in byte times */
static int allowance(int p)
{
    return p < TRUNK_BASE ? 5 : 50;
}

static long double byte_ns(int p)
{
    return (long double)byte_ps(p) / 1000.0L;
}

static gate_run *run_new(int p)
{
    sched_port *s = &m.sched[p];
    gate_run *r;

    if (s->nrun == s->caprun) {
        s->caprun = s->caprun ? s->caprun * 2 : 8;
        s->run = (gate_run *)realloc(s->run, sizeof(gate_run) * s->caprun);
    }
    r = &s->run[s->nrun++];
    memset(r, 0, sizeof(*r));
    r->t_end = PS_NEVER_END;
    r->t_drop = PS_NEVER_END;
    r->freeze = -1;
    return r;
}

/* Run in force at t, NULL before the first list */
static const gate_run *run_at(int p, ps_t t)
{
    const sched_port *s = &m.sched[p];
    int i;

    for (i = s->nrun - 1; i >= 0; i--)
        if (!s->run[i].never && s->run[i].t_start <= t)
            return &s->run[i];
    return NULL;
}

/* The change accepted by t that has not started yet, as the engine sees it at t */
static const gate_run *run_pending(int p, ps_t t)
{
    const sched_port *s = &m.sched[p];
    int i;

    for (i = s->nrun - 1; i >= 0; i--) {
        const gate_run *r = &s->run[i];
        if (!r->all_open && !r->never && r->t_accept <= t && r->t_start > t && r->t_drop > t)
            return r;
    }
    return NULL;
}

/* Entry of r running at cycle offset off */
static int entry_at(const gate_run *r, long double off)
{
    long double s = 0;
    int i;

    for (i = 0; i + 1 < r->len; i++) {
        s += r->ivl[i];
        if (off < s || s >= r->cycle)
            return i;
    }
    return r->len - 1;
}

/* Gates (7:0), with the entry and operation, of run r at PTP time x */
static int run_gates(const gate_run *r, long double x, int *entry, int *op)
{
    long double off;
    int e;

    *entry = 0;
    *op = OP_SET;
    if (!r || r->all_open)
        return 0xff;
    if (r->freeze >= 0 && x >= r->freeze)
        off = (long double)r->cycle - 0.5L;
    else {
        off = x - r->base - (long double)r->cycle * lfloor((x - r->base) / r->cycle);
    }
    e = entry_at(r, off);
    *entry = e;
    *op = r->op[e];
    return r->gates[e];
}

/*
 * Events of run r from PTP time x on (after x), stopping before 'until': entry starts in
 * cycles that run, honouring a freeze only when 'frozen' is set. Appends to ev.
 */
static int run_events(const gate_run *r, long double x, long double until, int frozen,
                      gate_ev *ev, int n, int max)
{
    long double k, c0, off;
    int e, guard = 0;

    if (!r || r->all_open || r->len <= 0 || r->cycle <= 0)
        return n;
    if (x < r->base)
        x = r->base - 1;
    k = lfloor((x - r->base) / r->cycle);
    if (k < 0)
        k = 0;
    while (n < max && guard++ < 4 * MAX_EVENTS) {
        c0 = r->base + k * r->cycle;
        if (c0 >= until)
            break;
        for (e = 0, off = 0; e < r->len && off < r->cycle; off += r->ivl[e], e++) {
            long double at = c0 + off;
            if (at <= x)
                continue;
            if (at >= until || (frozen && r->freeze >= 0 && at >= r->freeze))
                return n;
            ev[n].x = at;
            ev[n].gates = r->gates[e];
            ev[n].op = r->op[e];
            ev[n].entry = e;
            ev[n].swap = 0;
            if (++n == max)
                return n;
        }
        k += 1;
    }
    return n;
}

/* Events after the swap to run r: the swap itself, then its entries */
static int swap_events(const gate_run *r, gate_ev *ev, int n, int max)
{
    if (n >= max)
        return n;
    ev[n].x = r->base;
    ev[n].gates = r->gates[0];
    ev[n].op = r->op[0];
    ev[n].entry = 0;
    ev[n].swap = 1;
    n++;
    return run_events(r, r->base, NEVER_NS, 0, ev, n, max);
}

/*
 * The next events as the engine knows them at simulation time t: entry and cycle starts of
 * the list in force, and the start of a pending list. Returns how many, up to max.
 */
static int next_events(int p, ps_t t, gate_ev *ev, int max)
{
    const gate_run *r = run_at(p, t), *pend = run_pending(p, t);
    long double x = ptp_at(t, NULL);
    int n = 0, i;

    if (x < 0)
        return 0;
    if (pend) {
        long double until = pend->base;
        n = run_events(r, x, until, 1, ev, 0, max);
        n = swap_events(pend, ev, n, max);
    } else {
        n = run_events(r, x, NEVER_NS, 0, ev, 0, max);
    }
    for (i = 0; i < n; i++)
        ev[i].t = PS_NEVER;
    return n;
}

/* Events that happen in simulation time (t1, t2], with their simulation times */
static int actual_events(int p, ps_t t1, ps_t t2, gate_ev *ev, int max)
{
    const sched_port *s = &m.sched[p];
    int i, n = 0, j;

    for (i = 0; i < s->nrun && n < max; i++) {
        const gate_run *r = &s->run[i];
        ps_t a, b;
        int from = n;
        long double xa, xb;
        if (r->never || r->t_start > t2 || (r->t_end != PS_NEVER_END && r->t_end <= t1))
            continue;
        a = r->t_start > t1 ? r->t_start : t1;
        b = r->t_end != PS_NEVER_END && r->t_end < t2 ? r->t_end : t2;
        if (r->t_start > t1) {
            ev[n].x = r->all_open ? 0 : r->base;
            ev[n].gates = r->all_open ? 0xff : r->gates[0];
            ev[n].op = r->all_open ? OP_RELEASE : r->op[0];
            ev[n].entry = 0;
            ev[n].swap = 1;
            ev[n].t = r->t_start;
            n++;
        }
        if (r->all_open)
            continue;
        xa = ptp_at(a, NULL);
        xb = ptp_at(b, NULL);
        if (xa < 0 || xb < 0)
            continue;
        from = n;
        n = run_events(r, xa, xb + 0.001L, 1, ev, n, max);
        for (j = from; j < n; j++)
            ev[j].t = ptp_sim_of(ev[j].x, r->epoch);
    }
    return n;
}

/*
 * Latest lag of an event at simulation time te. The engine takes in one event per core cycle,
 * so an event less than a core cycle after the one before it (an entry shorter than a step of
 * the time bus) may take effect one cycle late.
 */
static ps_t ev_lag(int p, ps_t te)
{
    gate_ev ev[4];

    if (te == PS_NEVER || !m.sched[p].nrun)
        return GATE_LAG_HI;
    return actual_events(p, te - CORE_PS, te - 2, ev, 4) ? GATE_LAG_HI + CORE_PS : GATE_LAG_HI;
}

/*
 * Lag at which the oldest state the DUT may still show at t is read. A crowded event that
 * may not have taken effect yet moves the reading to just before that event.
 */
static ps_t state_lag(int p, ps_t t)
{
    gate_ev ev[8];
    int n, i;

    if (!m.sched[p].nrun)
        return GATE_LAG_HI;
    n = actual_events(p, t - GATE_LAG_HI - CORE_PS, t - GATE_LAG_HI, ev, 8);
    for (i = 0; i < n; i++)
        if (ev_lag(p, ev[i].t) > GATE_LAG_HI)
            return t - ev[i].t + 1;
    return GATE_LAG_HI;
}

/* Hold length in byte times: a 123-byte fragment with its overhead, and the allowance */
static int hold_lead(int p, ps_t t)
{
    int afs = (int)((tl_at(&m.mm_ctrl[p], t) >> 2) & 3);

    return 143 + 64 * afs + allowance(p);
}

/* Loose ports: a list change that may have been refused stops gate predictions there */
static int sched_loose(int p)
{
    return p >= HOST || m.sched[p].loose;
}

/* Preemptable classes at t whose gates an event with gates closes after the gates prev */
static int preempt_closes(int p, int prev, int gates, ps_t t)
{
    return prev & ~gates & (int)tl_at(&m.mm_preempt[p], t) & 0xff;
}

/*
 * Hold as the engine drives it at t, without the lag: the last hold or release since the
 * list started, or the early rise ahead of an event among the next four that is a
 * SetAndHoldMAC entry or closes the gate of a preemptable class. A release or a swap before
 * that event does not stop the early rise. Returns 0 released, 1 asserted, 2 either.
 */
static int hold_now(int p, ps_t t)
{
    const gate_run *r = run_at(p, t);
    long double x = ptp_at(t, NULL), lead, xx;
    gate_ev ev[4], back[MAX_EVENTS];
    int n, i, state = 0, prev, e, op;

    if (x < 0 || (!r && !run_pending(p, t)))
        return 0;
    if (r && !r->all_open) {
        xx = r->freeze >= 0 && x >= r->freeze ? r->freeze - 0.001L : x;
        n = run_events(r, xx - (long double)r->cycle - 1, xx + 0.001L, 1, back, 0, MAX_EVENTS);
        if (n == MAX_EVENTS)
            return 2;
        for (i = 0; i < n; i++) {
            if (back[i].op == OP_HOLD)
                state = 1;
            else if (back[i].op == OP_RELEASE)
                state = 0;
        }
    }
    if (state)
        return 1;
    lead = hold_lead(p, t) * byte_ns(p);
    n = next_events(p, t, ev, 4);
    prev = run_gates(r, x, &e, &op);
    for (i = 0; i < n; i++) {
        if ((ev[i].op == OP_HOLD || preempt_closes(p, prev, ev[i].gates, t)) && ev[i].x - lead <= x)
            return 1;
        prev = ev[i].gates;
    }
    return 0;
}

/* Hold of the merge sublayer at t: 0 released, 1 asserted, 2 either */
static int mm_hold_at(int p, ps_t t)
{
    int a, b;

    if (p >= HOST || !m.sched[p].nrun)
        return 0;
    if (sched_loose(p))
        return 2;
    a = hold_now(p, t - GATE_LAG_LO);
    b = hold_now(p, t - state_lag(p, t));
    return a == b ? a : 2;
}

/* Whether hold may be asserted anywhere in [t1, t2] */
static int mm_hold_span(int p, ps_t t1, ps_t t2)
{
    gate_ev ev[MAX_EVENTS];
    int n, i;
    ps_t t;

    if (p >= HOST || !m.sched[p].nrun)
        return 0;
    if (sched_loose(p) || mm_hold_at(p, t1) || mm_hold_at(p, t2))
        return 1;
    /* Early rises start up to a hold lead before the entry */
    n = actual_events(p, t1, t2 + hold_lead(p, t2) * byte_ps(p) + GATE_LAG_HI, ev, MAX_EVENTS);
    for (i = 0; i < n; i++) {
        t = ev[i].t;
        if (ev[i].op == OP_HOLD && t != PS_NEVER)
            return 1;
    }
    return n == MAX_EVENTS;
}

/* Whether hold surely stays released over [t1, t2] */
static int hold_released(int p, ps_t t1, ps_t t2)
{
    return !mm_hold_span(p, t1, t2);
}

/*
 * PTP time at which the open gate of cls closes for the fit check, or NEVER_NS. closing is
 * set when an event of the four closes the gate, and clear when the close is only the last
 * event found.
 */
static long double close_at(int p, int cls, ps_t t, int *closing)
{
    const gate_run *r = run_at(p, t), *pend = run_pending(p, t);
    gate_ev ev[4];
    int n, i, e, all = 1;

    *closing = 0;
    if ((!r || r->all_open) && !pend)
        return NEVER_NS;
    n = next_events(p, t, ev, 4);
    if (!pend && r) {
        for (e = 0; e < r->len; e++)
            all &= (r->gates[e] >> cls) & 1;
        if (all)
            return NEVER_NS;
    }
    if (pend) {
        for (i = 0; i < n && !ev[i].swap; i++)
            all &= (ev[i].gates >> cls) & 1;
        if (i < n) {
            for (e = 0; e < pend->len; e++)
                all &= (pend->gates[e] >> cls) & 1;
            if (all)
                return NEVER_NS;
        }
    }
    for (i = 0; i < n; i++)
        if (!((ev[i].gates >> cls) & 1)) {
            *closing = 1;
            return ev[i].x;
        }
    if (n == 0)
        return NEVER_NS;
    return ev[n - 1].x;
}

/*
 * Need of a frame in byte times for the fit check, with room for the tags egress may insert:
 * 4 bytes for a VLAN tag and 6 more for an R-TAG on a port set to insert them. An express frame
 * on a port where preemption is active may wait for a preemptable mPacket to reach a cut, so it
 * needs the hold lead in place of the start allowance. A preemptable frame whose gate closes at
 * one of the four events needs only the hold lead and the allowance, because hold rises ahead
 * of every such close. With active set to 0 or 1 the need is taken as if preemption were
 * inactive or active.
 */
static int fit_need_as(int p, int len, int path, int closing, int active, ps_t t)
{
    int tags = 4;

    if (closing && path == PATH_PREEMPT && active)
        return hold_lead(p, t) + allowance(p);
    if (p < HOST && ((tl_at(&m.rtag_ports, t) >> (2 * p)) & 3) == 1)
        tags += 6;
    if (path == PATH_EXPRESS && active)
        return 8 + len + tags + 12 + hold_lead(p, t);
    return 8 + len + tags + 12 + allowance(p);
}

static int change_intake(int p, ps_t t1, ps_t t2);

/*
 * Gate of cls open at t as the DUT shows it: 0 closed, 1 open, 2 within the lag. An event that
 * falls due while a change is taken in may wait 8 more cycles.
 */
static int gate_open(int p, int cls, ps_t t)
{
    int a, b, c, e, op;
    ps_t late = t - GATE_LAG_HI - 8 * CORE_PS, lag = state_lag(p, t);
    const gate_run *ra = run_at(p, t - GATE_LAG_LO), *rb = run_at(p, t - lag);
    long double xa = ptp_at(t - GATE_LAG_LO, NULL), xb = ptp_at(t - lag, NULL);

    if (ra && !ra->all_open && xa < 0)
        return 2;
    a = (run_gates(ra, xa, &e, &op) >> cls) & 1;
    b = (run_gates(rb, xb, &e, &op) >> cls) & 1;
    c = b;
    if (change_intake(p, late, t) && ptp_at(late, NULL) >= 0)
        c = (run_gates(run_at(p, late), ptp_at(late, NULL), &e, &op) >> cls) & 1;
    return a == b && b == c ? a : 2;
}

/*
 * Whether a frame of cls and len (as stored) chosen at t fits before its gate closes:
 * 0 no, 1 yes, 2 within the slack of the PTP time and the event lag.
 */
static int fits_at(int p, int cls, int len, int path, ps_t t)
{
    int closing, g, active;
    long double close, x, need_lo, need_hi, room;
    long double slack = (long double)(GATE_LAG_HI + PTP_SLACK) / 1000.0L;

    g = gate_open(p, cls, t);
    if (g == 0)
        return 0;
    close = close_at(p, cls, t, &closing);
    if (close >= NEVER_NS)
        return g;
    x = ptp_at(t, NULL);
    active = mm_active(p, t, t);
    need_lo = fit_need_as(p, len, path, closing, active == 1, t) * byte_ns(p);
    need_hi = need_lo;
    if (active == 2) {
        long double a = fit_need_as(p, len, path, closing, 0, t) * byte_ns(p);
        long double b = fit_need_as(p, len, path, closing, 1, t) * byte_ns(p);

        need_lo = a < b ? a : b;
        need_hi = a < b ? b : a;
    }
    room = close - x;
    if (room >= need_hi + slack)
        return g;
    if (room + slack < need_lo)
        return 0;
    return 2;
}

static int credit_ok(int p, int cls, ps_t t);

/* Whether a frame of class cls and len bytes may start somewhere in [t1, t2] */
static int may_start(int p, int cls, int len, int path, ps_t t1, ps_t t2)
{
    gate_ev ev[MAX_EVENTS];
    int n, i;

    if (sched_loose(p) || p >= HOST)
        return 1;
    if (path == PATH_PREEMPT && mm_hold_at(p, t1) == 1 && mm_hold_at(p, t2) == 1)
        return 0;
    if (!credit_ok(p, cls, t2))
        return 0;
    if (!m.sched[p].nrun)
        return 1;
    if (fits_at(p, cls, len, path, t1))
        return 1;
    n = actual_events(p, t1 - GATE_LAG_HI, t2, ev, MAX_EVENTS);
    if (n == MAX_EVENTS)
        return 1;
    for (i = 0; i < n; i++) {
        ps_t t = ev[i].t + ev_lag(p, ev[i].t);
        if (t > t2)
            t = t2;
        if (t >= t1 && fits_at(p, cls, len, path, t))
            return 1;
    }
    return fits_at(p, cls, len, path, t2) != 0;
}

static ps_t credit_ready(int p, int cls, ps_t t);

/*
 * Earliest moment from t on at which a frame of cls is surely offered: gate open, fitting,
 * hold released on the preemptable path, credit not negative. PS_NEVER when not found within
 * the events looked at, so that no latest start is checked.
 */
static ps_t eligible_from(int p, int cls, int len, int path, ps_t t)
{
    gate_ev ev[MAX_EVENTS];
    int n, i;
    ps_t cand, tc;

    if (p >= HOST)
        return t;
    if (sched_loose(p))
        return PS_NEVER;
    for (i = -1, n = 0; i < n; i++) {
        cand = i < 0 ? t : ev[i].t + ev_lag(p, ev[i].t);
        if (i < 0 && m.sched[p].nrun)
            n = actual_events(p, t, t + 2000 * PS_MS, ev, 64);
        if (cand == PS_NEVER || cand < t)
            continue;
        if (m.sched[p].nrun && fits_at(p, cls, len, path, cand) != 1)
            continue;
        if (path == PATH_PREEMPT && m.sched[p].nrun &&
            !hold_released(p, cand, cand + allowance(p) * byte_ps(p)))
            continue;
        tc = credit_ready(p, cls, cand);
        if (tc == PS_NEVER)
            return PS_NEVER;
        if (tc > cand && m.sched[p].nrun && fits_at(p, cls, len, path, tc) != 1)
            continue;
        return tc;
    }
    return PS_NEVER;
}

static int credit_at(int p, int cls, ps_t t, long double *lo, long double *hi);

/* Cycles after an accepted change in which the engine is still finding the change's events */
#define CHANGE_INTAKE  ((64 + 8) * CORE_PS + GATE_LAG_HI)

/* Whether an accepted change may still be taken in at some point of [t1, t2] */
static int change_intake(int p, ps_t t1, ps_t t2)
{
    const sched_port *s = &m.sched[p];
    int i;

    for (i = 0; i < s->nrun; i++) {
        const gate_run *r = &s->run[i];
        if (r->all_open || (r->never && !r->maybe))
            continue;
        if (r->t_accept <= t2 && r->t_accept + CHANGE_INTAKE > t1)
            return 1;
    }
    return 0;
}

/*
 * Whether a frame of cls is surely offered at every moment of [t1, t2]: gate open and fitting
 * at both ends and around every event between, hold released on the preemptable path, credit
 * not negative, and no change being taken in.
 */
static int surely_offered(int p, int cls, int len, int path, ps_t t1, ps_t t2)
{
    gate_ev ev[MAX_EVENTS];
    long double lo, hi;
    int n, i;

    if (p >= HOST)
        return 1;
    if (sched_loose(p))
        return 0;
    if (credit_at(p, cls, t1, &lo, &hi) && lo < 0)
        return 0;
    if (credit_at(p, cls, t2, &lo, &hi) && lo < 0)
        return 0;
    if (!m.sched[p].nrun)
        return 1;
    if (path == PATH_PREEMPT && !hold_released(p, t1, t2))
        return 0;
    if (change_intake(p, t1, t2))
        return 0;
    if (fits_at(p, cls, len, path, t1) != 1 || fits_at(p, cls, len, path, t2) != 1)
        return 0;
    n = actual_events(p, t1 - GATE_LAG_HI, t2, ev, MAX_EVENTS);
    if (n == MAX_EVENTS)
        return 0;
    for (i = 0; i < n; i++) {
        ps_t a = ev[i].t + GATE_LAG_LO, b = ev[i].t + ev_lag(p, ev[i].t);
        if (a >= t1 && a <= t2 && fits_at(p, cls, len, path, a) != 1)
            return 0;
        if (b >= t1 && b <= t2 && fits_at(p, cls, len, path, b) != 1)
            return 0;
        if (ev[i].t >= t1 && ev[i].t <= t2 && fits_at(p, cls, len, path, ev[i].t) != 1)
            return 0;
    }
    return 1;
}

/* The gate of cls closed while the burst [t1, t2] was on the wire: 0 no, 1 yes, 2 maybe */
static int overrun_in(int p, int cls, ps_t t1, ps_t t2)
{
    gate_ev ev[MAX_EVENTS];
    int n, i, prev, sure = 0, maybe = 0, e, op;
    const gate_run *r;

    if (p >= HOST || !m.sched[p].nrun)
        return 0;
    if (sched_loose(p))
        return 2;
    r = run_at(p, t1 - GATE_LAG_HI);
    prev = (run_gates(r, ptp_at(t1 - GATE_LAG_HI, NULL), &e, &op) >> cls) & 1;
    n = actual_events(p, t1 - GATE_LAG_HI, t2, ev, MAX_EVENTS);
    for (i = 0; i < n; i++) {
        int open = (ev[i].gates >> cls) & 1;
        if (prev && !open) {
            ps_t hi = ev[i].t + ev_lag(p, ev[i].t);
            if (ev[i].t + GATE_LAG_LO > t1 && hi <= t2)
                sure = 1;
            else if (hi > t1 && ev[i].t + GATE_LAG_LO <= t2)
                maybe = 1;
        }
        prev = open;
    }
    return sure ? 1 : maybe || n == MAX_EVENTS ? 2 : 0;
}

/* Credit-based shapers */

/* Slope of (p, cls) in bits per ps from a register value in 2^-20 bit per core cycle */
static long double slope_ps(long long v)
{
    return (long double)v / 1048576.0L / (long double)CORE_PS;
}

typedef struct {
    ps_t t;
} brk_t;

static int brk_cmp(const void *a, const void *b)
{
    ps_t x = *(const ps_t *)a, y = *(const ps_t *)b;

    return x < y ? -1 : x > y;
}

/*
 * Whether a copy of class cls sits in the queue of p at t: 0 surely not, 1 surely, 2 maybe.
 * A copy enters within the end window after its frame ended. It leaves when its reader
 * dequeues it, between its choice and its first preamble byte, so from the start allowance
 * before its first mPacket on it may be gone. A pending copy may have been dequeued for a
 * burst not yet reported, which is any time after the last reported burst. A copy that never
 * left is in the queue unless congestion may have refused it.
 */
static ps_t dequeue_lead(int p)
{
    return (allowance(p) + 1) * byte_ps(p) + GATE_LAG_HI;
}

static int queued_at(int p, int cls, ps_t t)
{
    int q, sure = 0, maybe = 0, k;
    ps_t lead = dequeue_lead(p), line = m.nwire[p] ? m.wire[p][m.nwire[p] - 1].t_end : 0;

    for (q = 0; q < m.qlen[p]; q++) {
        const copy_t *c = &m.copies[m.queue[p][q]];
        ps_t out = PS_NEVER_END;
        int cls_hit = 0;
        if (c->refused || c->t_ready > t)
            continue;
        for (k = 0; k < c->nvar; k++)
            cls_hit |= c->var[k].cls == cls;
        if (!cls_hit)
            continue;
        if (c->state == CP_DELIVERED || c->state == CP_ABANDONED)
            out = c->t_out;
        if (out != PS_NEVER_END && out <= t)
            continue;
        if (c->t_ready + m.end_window <= t && c->required && c->nvar == 1 &&
            c->state != CP_SKIPPED && (out == PS_NEVER_END || t < out - lead) &&
            (c->state != CP_PENDING || t < line - lead))
            sure = 1;
        else
            maybe = 1;
    }
    return sure ? 1 : maybe ? 2 : 0;
}

/* Whether a frame of class cls of port p is on the wire at t */
static int sending_at(int p, int cls, ps_t t)
{
    int i;

    for (i = m.nwire[p] - 1; i >= 0; i--) {
        const burst_t *b = &m.wire[p][i];
        if (b->t_end <= t - burst_max(p))
            break;
        if (b->cls == cls && b->t_start <= t && t < b->t_end)
            return 1;
    }
    return 0;
}

/* Credit bounds of (p, cls) at t in bits, 0 when the shaper is disabled at t */
static int credit_at(int p, int cls, ps_t t, long double *lo, long double *hi)
{
    sched_port *s = &m.sched[p];
    ps_t *pts, t0 = PS_NEVER;
    int npts = 0, cap = 256, i, q, k;
    long double c[2] = { 0, 0 };

    *lo = *hi = 0;
    if (p >= HOST || !((tl_at(&s->cbs_enable, t) >> cls) & 1))
        return 0;
    for (i = s->cbs_enable.n - 1; i >= 0; i--)
        if (s->cbs_enable.p[i].t <= t && !((s->cbs_enable.p[i].v >> cls) & 1))
            break;
    t0 = i + 1 < s->cbs_enable.n ? s->cbs_enable.p[i + 1].t : t;
    if (i < 0)
        t0 = s->cbs_enable.p[0].t;

    pts = (ps_t *)malloc(sizeof(ps_t) * cap);
#define ADD_PT(v)                                                                            \
    do {                                                                                     \
        ps_t v_ = (v);                                                                       \
        if (v_ > t0 && v_ < t) {                                                             \
            if (npts == cap) {                                                               \
                cap *= 2;                                                                    \
                pts = (ps_t *)realloc(pts, sizeof(ps_t) * cap);                              \
            }                                                                                \
            pts[npts++] = v_;                                                                \
        }                                                                                    \
    } while (0)
    ADD_PT(t0);
    for (i = 0; i < m.nwire[p]; i++)
        if (m.wire[p][i].cls == cls) {
            ADD_PT(m.wire[p][i].t_start);
            ADD_PT(m.wire[p][i].t_end);
        }
    for (q = 0; q < m.qlen[p]; q++) {
        const copy_t *cp = &m.copies[m.queue[p][q]];
        ADD_PT(cp->t_ready);
        ADD_PT(cp->t_ready + m.end_window);
        if ((cp->state == CP_DELIVERED || cp->state == CP_ABANDONED) && cp->t_out != PS_NEVER)
            ADD_PT(cp->t_out - dequeue_lead(p));
    }
    if (m.nwire[p])
        ADD_PT(m.wire[p][m.nwire[p] - 1].t_end - dequeue_lead(p));
    for (k = 0; k < m.ntx[p]; k++)
        ADD_PT(m.txh[p][k].t_start);
    if (s->nrun) {
        gate_ev ev[MAX_EVENTS];
        int n = actual_events(p, t0, t, ev, MAX_EVENTS);
        for (i = 0; i < n; i++)
            if (ev[i].t != PS_NEVER) {
                ADD_PT(ev[i].t + GATE_LAG_LO);
                ADD_PT(ev[i].t + GATE_LAG_HI);
                if (ev_lag(p, ev[i].t) > GATE_LAG_HI)
                    ADD_PT(ev[i].t + GATE_LAG_HI + CORE_PS);
            }
    }
#undef ADD_PT
    pts[npts++] = t;
    qsort(pts, npts, sizeof(ps_t), brk_cmp);

    {
        ps_t a = t0;
        for (i = 0; i < npts; i++) {
            ps_t b = pts[i], mid;
            long double dt, idle, send, hic, loc;
            int queued, gate, j;
            if (b <= a)
                continue;
            mid = a + (b - a) / 2;
            dt = (long double)(b - a);
            idle = slope_ps(tl_at(&s->cbs_idle[cls], mid));
            send = slope_ps(tl_at(&s->cbs_send[cls], mid));
            hic = (long double)tl_at(&s->cbs_hi[cls], mid);
            loc = -(long double)tl_at(&s->cbs_lo[cls], mid);
            gate = s->nrun ? gate_open(p, cls, mid) : 1;
            queued = queued_at(p, cls, mid);
            for (j = 0; j < 2; j++) {
                int nonempty = j == 0 ? queued == 1 : queued != 0;
                if (sending_at(p, cls, mid)) {
                    c[j] -= send * dt;
                    if (c[j] < loc)
                        c[j] = loc;
                } else if (gate == 0 || (gate == 2 && j == 0)) {
                    continue;
                } else if (nonempty) {
                    c[j] += idle * dt;
                    if (c[j] > hic)
                        c[j] = hic;
                } else if (c[j] > 0) {
                    c[j] = 0;
                } else {
                    c[j] += idle * dt;
                    if (c[j] > 0)
                        c[j] = 0;
                }
            }
            a = b;
        }
    }
    free(pts);
    *lo = c[0];
    *hi = c[1];
    return 1;
}

/*
 * Bits the credit of (p, cls) may be below its bounds at t because a frame of the class is on
 * the wire and not yet reported: a burst is handed to the model only at its end. From the end
 * of the last reported burst, or the earliest pending copy of the class, the credit may have
 * fallen at the send slope instead of rising at the idle slope.
 */
static long double credit_unseen(int p, int cls, ps_t t)
{
    sched_port *s = &m.sched[p];
    ps_t from = PS_NEVER_END, line = m.nwire[p] ? m.wire[p][m.nwire[p] - 1].t_end : 0;
    int q, k;

    for (q = 0; q < m.qlen[p]; q++) {
        const copy_t *c = &m.copies[m.queue[p][q]];
        int hit = 0;
        if (c->refused || c->state != CP_PENDING || c->t_ready > t)
            continue;
        for (k = 0; k < c->nvar; k++)
            hit |= c->var[k].cls == cls;
        if (hit && c->t_ready < from)
            from = c->t_ready;
    }
    if (from == PS_NEVER_END)
        return 0;
    if (line > from)
        from = line;
    if (from >= t)
        return 0;
    if (t - from > burst_max(p))
        from = t - burst_max(p);
    return (slope_ps(tl_at(&s->cbs_idle[cls], t)) + slope_ps(tl_at(&s->cbs_send[cls], t))) *
           (long double)(t - from);
}

/* Shaper of (p, cls) enabled at any time */
static int cbs_on(int p, int cls)
{
    const timeline *tl = &m.sched[p].cbs_enable;
    int i;

    if (p >= HOST)
        return 0;
    for (i = 0; i < tl->n; i++)
        if ((tl->p[i].v >> cls) & 1)
            return 1;
    return 0;
}

/* Credit may be 0 or more at t */
static int credit_ok(int p, int cls, ps_t t)
{
    long double lo, hi;

    if (!credit_at(p, cls, t, &lo, &hi))
        return 1;
    return hi >= -1.0L;
}

/* Earliest moment from t on when the credit is surely 0 or more, with the gate open */
static ps_t credit_ready(int p, int cls, ps_t t)
{
    long double lo, hi, idle;

    if (!credit_at(p, cls, t, &lo, &hi) || lo >= 0)
        return t;
    idle = slope_ps(tl_at(&m.sched[p].cbs_idle[cls], t));
    if (idle <= 0)
        return PS_NEVER;
    return t + (ps_t)(-lo / idle) + CORE_PS;
}

/* ------------------------------------------------------------------------------------------ */
/* Merge sublayer: wire history, verification and status                                     */
/* ------------------------------------------------------------------------------------------ */

enum { VS_UNKNOWN, VS_INITIAL, VS_VERIFYING, VS_SUCCEEDED, VS_FAILED, VS_DISABLED };

#define ST(s)        (1 << (s))
#define ST_ACTIVE    (ST(VS_SUCCEEDED) | ST(VS_DISABLED))
#define ST_VERIFY    (ST(VS_INITIAL) | ST(VS_VERIFYING))
#define PICK_LEAD    (2 * PS_US)

static char mm_why[256];

/* Longest burst on a port with its gap, a maximum frame sent whole */
static ps_t burst_max(int p)
{
    return (8 + FRAME_MAX + 12) * byte_ps(p);
}

static void wire_add(int p, ps_t t_start, ps_t t_end, int kind, int cls, int in_pframe)
{
    burst_t *b;

    if (m.nwire[p] == m.capwire[p]) {
        m.capwire[p] = m.capwire[p] ? m.capwire[p] * 2 : 64;
        m.wire[p] = (burst_t *)realloc(m.wire[p], sizeof(burst_t) * m.capwire[p]);
    }
    b = &m.wire[p][m.nwire[p]++];
    b->t_start = t_start;
    b->t_end = t_end;
    b->kind = kind;
    b->cls = cls;
    b->in_pframe = in_pframe;
}

static const burst_t *wire_last(int p)
{
    return m.nwire[p] ? &m.wire[p][m.nwire[p] - 1] : NULL;
}

/* One bit time and 200 ppm of the previous burst cover clock edges and offsets */
static int wire_gap_ok(int p, ps_t t_start, const char *what)
{
    const burst_t *b = wire_last(p);
    ps_t bt = byte_ps(p);

    if (b && t_start - b->t_end < 12 * bt - bt / 8 - (b->t_end - b->t_start) / 5000) {
        fail("tx port %d: %s starts %lld ps after the previous burst ended, under 12 byte times",
             p, what, t_start - b->t_end);
        return 0;
    }
    return 1;
}

/*
 * Latest start of a verify or respond that became due at t. It goes after the frame in
 * progress, which for a preempted frame runs to its last fragment, and before any frame picked
 * after t.
 */
static ps_t due_after(int p, ps_t t)
{
    ps_t due = t, bt = byte_ps(p);
    int i = m.nwire[p];

    /* Bursts are kept in order of their starts, so the search can begin near t */
    while (i > 0 && m.wire[p][i - 1].t_start > t - burst_max(p))
        i--;
    for (; i < m.nwire[p]; i++) {
        const burst_t *b = &m.wire[p][i];
        if (b->t_end <= t)
            continue;
        if (b->t_start > t + PICK_LEAD + m.mm_window && !b->in_pframe)
            break;
        if (b->t_end + 12 * bt > due)
            due = b->t_end + 12 * bt;
    }
    return due + m.latency + m.mm_window;
}

static void step_add(int p, ps_t lo, ps_t hi, int mask)
{
    mm_verify *v = &m.ver[p];

    if (v->nstep == v->capstep) {
        v->capstep = v->capstep ? v->capstep * 2 : 16;
        v->step = (mm_step *)realloc(v->step, sizeof(mm_step) * v->capstep);
    }
    /* Steps keep the order of their causes */
    if (v->nstep && lo < v->step[v->nstep - 1].lo)
        lo = v->step[v->nstep - 1].lo;
    if (hi < lo)
        hi = lo;
    v->step[v->nstep].lo = lo;
    v->step[v->nstep].hi = hi;
    v->step[v->nstep].mask = mask;
    v->nstep++;
}

/* Verify status codes the port may show at t, one bit per code */
static int status_at(int p, ps_t t)
{
    const mm_verify *v = &m.ver[p];
    int cur = ST(VS_UNKNOWN), i;

    for (i = 0; i < v->nstep && v->step[i].lo <= t; i++) {
        if (v->step[i].hi <= t)
            cur = v->step[i].mask;
        else
            cur |= v->step[i].mask;
    }
    if (v->run && v->fail_lo != PS_NEVER && t >= v->fail_lo)
        cur |= ST(VS_FAILED);
    return cur;
}

/* Codes taken anywhere in [t1, t2] */
static int status_span(int p, ps_t t1, ps_t t2)
{
    const mm_verify *v = &m.ver[p];
    int cur = status_at(p, t1), i;

    for (i = 0; i < v->nstep; i++)
        if (v->step[i].lo > t1 && v->step[i].lo <= t2)
            cur |= v->step[i].mask;
    if (v->run && v->fail_lo != PS_NEVER && t2 >= v->fail_lo)
        cur |= ST(VS_FAILED);
    return cur;
}

/* Preemption active over [t1, t2]: 0 never, 1 all the time, 2 partly */
static int mm_active(int p, ps_t t1, ps_t t2)
{
    int s;

    if (p >= HOST)
        return 0;
    s = status_span(p, t1, t2);
    return (s & ST_ACTIVE) && (s & ~ST_ACTIVE) ? 2 : (s & ST_ACTIVE) ? 1 : 0;
}

/* Class cls preemptable by PORT_PREEMPT over [t1, t2]: 0 never, 1 always, 2 partly */
static int class_preemptable(int p, int cls, ps_t t1, ps_t t2)
{
    long long vals[8];
    int n, i, yes = 0, no = 0;

    if (p >= HOST)
        return 0;
    n = tl_span(&m.mm_preempt[p], t1, t2, vals, 8);
    for (i = 0; i < n; i++) {
        if ((vals[i] >> cls) & 1)
            yes = 1;
        else
            no = 1;
    }
    return yes && no ? 2 : yes;
}

/* Smallest and largest addFragSize in force over [t1, t2] */
static void add_frag_span(int p, ps_t t1, ps_t t2, int *lo, int *hi)
{
    long long vals[8];
    int n = tl_span(&m.mm_ctrl[p], t1, t2, vals, 8), i;

    *lo = 3;
    *hi = 0;
    for (i = 0; i < n; i++) {
        int a = (int)((vals[i] >> 2) & 3);
        if (a < *lo)
            *lo = a;
        if (a > *hi)
            *hi = a;
    }
}

/*
 * addFragSize a fragment starting at t may have sampled: from the pick of its frame, up to the
 * start allowance and the pick lead before its first byte, to that byte
 */
static void frag_size_at_start(int p, ps_t t, int *lo, int *hi)
{
    add_frag_span(p, t - allowance(p) * byte_ps(p) - PICK_LEAD - m.mm_window, t, lo, hi);
}

/* End of the verification in progress at t at the latest, PS_NEVER when it may never end */
static ps_t verify_end_hi(int p, ps_t t)
{
    const mm_verify *v = &m.ver[p];
    int i;

    if (!(status_at(p, t) & ST_VERIFY))
        return t;
    for (i = 0; i < v->nstep; i++)
        if (v->step[i].lo > t && !(v->step[i].mask & ST_VERIFY))
            return v->step[i].hi;
    return PS_NEVER;
}

static void irq7_event(ps_t lo, ps_t hi, int sure)
{
    if (m.nirq_fail == 64) {
        m.irq_fail_lo[63] = PS_NEVER;
        m.irq_fail_sure[63] = 0;
        return;
    }
    m.irq_fail_lo[m.nirq_fail] = lo;
    m.irq_fail_hi[m.nirq_fail] = hi;
    m.irq_fail_sure[m.nirq_fail] = sure;
    m.nirq_fail++;
}

/* VERIFY_FAIL interrupt status at t; the other status bits are not predicted */
static unsigned irq7_expect(ps_t t, unsigned *mask)
{
    int i, set = 0, maybe = 0;

    for (i = 0; i < m.nirq_fail; i++) {
        ps_t lo = m.irq_fail_lo[i], hi = m.irq_fail_hi[i];
        if (lo == PS_NEVER) {
            maybe = 1;
            continue;
        }
        if ((m.irq7_clear != PS_NEVER && hi < m.irq7_clear - m.mm_window) || lo > t)
            continue;
        if (m.irq_fail_sure[i] && lo > m.irq7_clear + m.mm_window && hi + m.mm_window < t)
            set = 1;
        else
            maybe = 1;
    }
    for (i = 0; i < HOST; i++)
        if (m.ver[i].run && m.ver[i].fail_lo != PS_NEVER && t >= m.ver[i].fail_lo)
            maybe = 1;
    *mask = set || !maybe ? 0x80 : 0;
    return set ? 0x80 : 0;
}

/* A verification run starts: status initial until the first verify goes out */
static void run_start(int p, unsigned ctrl, ps_t due, int loose)
{
    mm_verify *v = &m.ver[p];

    v->run = 1;
    v->sent = 0;
    v->loose = loose;
    v->late_told = 0;
    v->limit = (ctrl >> 16) & 0xf ? (int)((ctrl >> 16) & 0xf) : 1;
    v->vtime = (ctrl >> 8) & 0x7f ? (int)((ctrl >> 8) & 0x7f) : 128;
    v->first_due = due;
    v->fail_lo = PS_NEVER;
}

static void mm_tx_abandon(int p, ps_t t);

/* A write of PORT_MM_CTRL; it takes effect between mPackets */
static void mm_ctrl_write(int p, unsigned ctrl, ps_t t)
{
    mm_verify *v = &m.ver[p];
    unsigned old = (unsigned)tl_now(&m.mm_ctrl[p]);
    ps_t hi = t + m.mm_window + burst_max(p);
    int down = port_down_in(p, t, t);

    tl_set(&m.mm_ctrl[p], t, ctrl);
    if (!(ctrl & 1)) {
        if (old & 1)
            step_add(p, t, hi, ST(VS_UNKNOWN));
        v->run = 0;
        if (v->owed) {
            v->owed_maybe += v->owed;
            v->owed = 0;
        }
        m.mtx[p].last_fcount = -1;
        return;
    }
    if ((old & 1) && (old & 2) == (ctrl & 2)) {
        /* New timing or fragment size while enabled: the run in progress is not checked */
        if (old != ctrl)
            v->loose = 1;
        return;
    }
    if (ctrl & 2) {
        step_add(p, t, hi, ST(VS_DISABLED) | (down ? ST(VS_INITIAL) : 0));
        v->run = 0;
        return;
    }
    step_add(p, t, hi, ST(VS_INITIAL));
    run_start(p, ctrl, down ? PS_NEVER : hi + m.latency, (old & 1) || down == 2);
}

/*
 * Transmit went down or came up (reset, cut-off, disable). Down makes preemption inactive,
 * and up restarts verification unless it had failed.
 */
static void mm_link(int p, ps_t t)
{
    mm_verify *v = &m.ver[p];
    unsigned ctrl = (unsigned)tl_now(&m.mm_ctrl[p]);
    int down = port_down_in(p, t, t), was = v->down;

    v->down = down;
    if (!down == !was && down != 2)
        return;
    if (down) {
        mm_tx_abandon(p, t);
        m.mtx[p].last_fcount = -1;
        if (v->owed) {
            v->owed_maybe += v->owed;
            v->owed = 0;
        }
        if (!(ctrl & 1))
            return;
        if (status_at(p, t) == ST(VS_FAILED) && down != 2) {
            v->run = 0;
            return;
        }
        step_add(p, t, t + m.mm_window, ST(VS_INITIAL) | ((ctrl & 2) ? ST(VS_DISABLED) : 0) |
                 (status_at(p, t) & ST(VS_FAILED)) | (down == 2 ? status_at(p, t) : 0));
        v->run = 0;
        return;
    }
    if (!(ctrl & 1))
        return;
    if (ctrl & 2) {
        step_add(p, t, t + m.mm_window, ST(VS_DISABLED));
        return;
    }
    if (status_at(p, t) == ST(VS_FAILED) && was != 2) {
        step_add(p, t, t + m.mm_window, ST(VS_FAILED));
        v->loose = 0;
        return;
    }
    if (status_at(p, t) & ST(VS_FAILED)) {
        step_add(p, t, t + m.mm_window, ST(VS_FAILED) | ST(VS_INITIAL));
        run_start(p, ctrl, PS_NEVER, 1);
        return;
    }
    run_start(p, ctrl, t + m.mm_window + m.latency, was == 2);
}

/* Failure of a run that got no respond, once its last wait has surely ended */
static void mm_eval(int p, ps_t now)
{
    mm_verify *v = &m.ver[p];
    ps_t due = PS_NEVER;

    if (v->run && v->fail_lo != PS_NEVER && now > v->fail_hi) {
        step_add(p, v->fail_lo, v->fail_hi, ST(VS_FAILED));
        cnt_add(p, MIB_MM_VERIFY_FAIL, !v->loose, 1);
        irq7_event(v->fail_lo, v->fail_hi, !v->loose);
        note("port %d: verification failed", p);
        v->run = 0;
    }
    if (v->run && !v->loose && !v->late_told) {
        if (v->sent == 0)
            due = v->first_due;
        else if (v->sent < v->limit)
            due = v->v_start + (v->vtime + 1) * PS_MS + m.mm_window;
    }
    if (due != PS_NEVER && now > due_after(p, due) + burst_max(p)) {
        fail("port %d: verify %d of the run was due by %lld ps and has not been sent", p,
             v->sent + 1, due_after(p, due));
        v->late_told = 1;
    }
    if (v->owed && now > due_after(p, v->owed_since) + burst_max(p) && !m.mtx[p].open) {
        fail("port %d: no respond to the verify received at %lld ps", p, v->owed_since);
        v->owed_maybe += v->owed;
        v->owed = 0;
    }
}

/* A verify sent by the port */
static int mm_verify_sent(int p, ps_t ts, ps_t te)
{
    mm_verify *v = &m.ver[p];
    unsigned ctrl = (unsigned)tl_at(&m.mm_ctrl[p], ts);
    int r = ICN_OK;

    if (!v->run) {
        if (!(ctrl & 1) || (ctrl & 2) || !v->loose) {
            fail("tx port %d at %lld ps: verify sent outside verification (status %s)", p, ts,
                 status_at(p, ts) & ST(VS_SUCCEEDED) ? "succeeded" :
                 status_at(p, ts) & ST(VS_FAILED) ? "failed" : "not verifying");
            return ICN_ERR;
        }
        run_start(p, ctrl, PS_NEVER, 1);
    }
    v->sent++;
    if (!v->loose) {
        if (v->sent > v->limit) {
            fail("tx port %d at %lld ps: verify %d, the limit is %d", p, ts, v->sent, v->limit);
            r = ICN_ERR;
        } else if (v->sent == 1 && v->first_due != PS_NEVER && ts > due_after(p, v->first_due)) {
            fail("tx port %d at %lld ps: first verify late, due by %lld ps", p, ts,
                 due_after(p, v->first_due));
            r = ICN_ERR;
        } else if (v->sent > 1 && ts < v->v_start + v->vtime * PS_MS - 4 * byte_ps(p) - m.mm_window) {
            fail("tx port %d at %lld ps: verify %d only %lld ns after the previous one, "
                 "verifyTime is %d ms", p, ts, v->sent, (ts - v->v_start) / 1000, v->vtime);
            r = ICN_ERR;
        } else if (v->sent > 1 &&
                   ts > due_after(p, v->v_start + (v->vtime + 1) * PS_MS + m.mm_window)) {
            fail("tx port %d at %lld ps: verify %d %lld ns after the previous one, verifyTime "
                 "is %d ms", p, ts, v->sent, (ts - v->v_start) / 1000, v->vtime);
            r = ICN_ERR;
        }
    }
    step_add(p, ts - m.mm_window, te + m.mm_window, ST(VS_VERIFYING));
    v->v_start = ts;
    v->v_end = te;
    v->late_told = 0;
    /*
     * The wait runs on the free 1 ms tick from the verify's entry to the transmit FIFO, up to 4
     * line clocks ahead of its first byte, and lasts from verifyTime to verifyTime + 1 ms
     */
    if (v->sent >= v->limit) {
        v->fail_lo = ts + v->vtime * PS_MS - 4 * byte_ps(p) - m.mm_window;
        v->fail_hi = ts + (v->vtime + 1) * PS_MS + m.mm_window;
    }
    note("port %d: verify %d sent at %lld ps", p, v->sent, ts);
    return r;
}

/* A respond from the link partner to the port's own verify */
static void mm_respond_received(int p, ps_t te)
{
    mm_verify *v = &m.ver[p];

    if (!v->run || v->sent == 0 || te < v->v_start) {
        note("port %d: respond at %lld ps ignored outside verification", p, te);
        return;
    }
    if (v->fail_lo == PS_NEVER || te < v->fail_lo) {
        step_add(p, te, te + m.mm_window, ST(VS_SUCCEEDED));
        note("port %d: verification succeeded at %lld ps", p, te);
    } else {
        step_add(p, v->fail_lo, te + m.mm_window, ST(VS_SUCCEEDED) | ST(VS_FAILED));
        cnt_add(p, MIB_MM_VERIFY_FAIL, 0, 1);
        irq7_event(v->fail_lo, te, 0);
        note("port %d: respond at %lld ps races the end of verification", p, te);
    }
    v->run = 0;
}

/* PORT_MM_STATUS: verify status, active and hold */
static int mm_status_read_ok(int p, unsigned value, ps_t t)
{
    int set = status_at(p, t), s, hold = mm_hold_at(p, t), down = port_down_in(p, t, t);
    char codes[32];
    int n = 0;

    for (s = 0; s <= VS_DISABLED; s++) {
        unsigned want = (unsigned)s | ((ST(s) & ST_ACTIVE) ? 8u : 0);
        if (!((set >> s) & 1))
            continue;
        n += snprintf(codes + n, sizeof(codes) - n, "%s%d", n ? "," : "", s);
        if ((value & 7) != (unsigned)s || (value & ~0x1fu))
            continue;
        if ((value & 8) != (want & 8) && !down)
            continue;
        if (hold != 2 && ((value >> 4) & 1) != (unsigned)hold)
            continue;
        return 1;
    }
    snprintf(mm_why, sizeof(mm_why), "expected verify status %s with its active bit, hold %s",
             codes, hold == 2 ? "either" : hold ? "set" : "clear");
    return 0;
}

static void mm_rx_settle_reset(int p, int in_burst);
static int rx_frame(int port, const unsigned char *data, int len, int line_flags, ps_t t_start,
                    ps_t t_end, ps_t t_hdr, ps_t t_point, int enable, int jabber);
static int abandon_copy(int port, const unsigned char *data, int len, ps_t t_start, int timed);
static int mm_check_owed(int p, ps_t ts, int new_frame);
static int mm_check_express(int p, const copy_t *c, const frame_t *f, int cls, ps_t ts);
static int mm_check_open_order(int p, const copy_t *c, int cls, ps_t ts);
static int variant_match(const copy_t *c, const unsigned char *data, int len, int prefix);
static void tx_record(int port, ps_t t_start, ps_t t_end, int len, int cls, int copy, int path);

/* ------------------------------------------------------------------------------------------ */
/* Registers                                                                                  */
/* ------------------------------------------------------------------------------------------ */

enum { REG_NONE, REG_RO, REG_RW, REG_WO, REG_W1C };

static int sched_kind(int off);
static int ts_kind(int off);
static int sid_kind(int off);
static int frer_kind(int off);
static int qci_kind(int off);

static int frame_holds_cells(const frame_t *f);
static range latent_resets(int h, ps_t t);
/* ------------------------------------------------------------------------------------------ */
/* Stream filters, gates and meters                                                           */
/* ------------------------------------------------------------------------------------------ */

typedef struct {
    int open, ipv, entry;
    long long inst;
    long long limit;
} sg_state;

/* State of a list run at PTP time x, given where the run stops being in force */
static void sg_run_state(const sg_run *r, long double x, sg_state *s)
{
    long double off, start = 0, end_hold = r->until;
    long long k;
    int i, e = 0;

    /* The old list keeps the state of the end of its last whole cycle until the new base */
    if (r->hold && r->until < 1e30L) {
        long long whole = (long long)((r->until - r->base) / r->cycle);
        long double last_end = r->base + (long double)whole * r->cycle;
        if (last_end > r->base && x >= last_end)
            x = last_end - 0.5L;
        end_hold = last_end;
    }
    (void)end_hold;
    k = (long long)((x - r->base) / r->cycle);
    off = x - r->base - (long double)k * r->cycle;
    for (i = 0; i < r->len; i++) {
        if (start > off || start >= r->cycle)
            break;
        e = i;
        start += r->ivl[i];
    }
    s->open = (int)(r->ctrl[e] & 1);
    s->ipv = (r->ctrl[e] >> 7) & 1 ? (int)((r->ctrl[e] >> 4) & 7) : -1;
    s->entry = e;
    s->inst = k * SG_ENTRIES + e;
    s->limit = r->oct[e] ? (long long)r->oct[e] : LLONG_MAX / 4;
}

static void sg_state_at(const qci_gate *g, long double x, sg_state *s)
{
    int i;

    for (i = g->nrun - 1; i >= 0; i--)
        if (g->run[i].base <= x && x < g->run[i].until) {
            sg_run_state(&g->run[i], x, s);
            s->inst += (long long)i << 40;
            return;
        }
    s->open = (int)(g->ctrl & 1);
    s->ipv = (g->ctrl >> 7) & 1 ? (int)((g->ctrl >> 4) & 7) : -1;
    s->entry = 0;
    s->inst = -1;
    s->limit = LLONG_MAX / 4;
}

/* States a gate may show over [x1, x2] of PTP time */
static int sg_states(const qci_gate *g, long double x1, long double x2, sg_state *out, int max)
{
    int n = 0, j;
    long double x;

    for (x = x1;; x += 40.0L) {
        sg_state s;
        int dup = 0;
        if (x > x2)
            x = x2;
        sg_state_at(g, x, &s);
        for (j = 0; j < n; j++)
            dup |= out[j].open == s.open && out[j].ipv == s.ipv && out[j].inst == s.inst;
        if (!dup && n < max)
            out[n++] = s;
        if (x >= x2)
            break;
    }
    return n;
}

static void meter_refresh(qci_meter *mt, ps_t t1, ps_t t2)
{
    long long nmin = 0, nmax, cbs = (long long)mt->cbs << 16, ebs = (long long)mt->ebs << 16;
    long long over_lo, over_hi, c_lo, c_hi;

    if (mt->t_hi == PS_NEVER) {
        mt->t_lo = t1;
        mt->t_hi = t2;
        return;
    }
    if (t1 > mt->t_hi)
        nmin = (t1 - mt->t_hi) / METER_PS;
    nmax = (t2 - mt->t_lo) / METER_PS + 1;
    if (nmax > 1 << 24)
        nmax = 1 << 24;
    c_lo = mt->c_lo + nmin * (long long)mt->cir;
    c_hi = mt->c_hi + nmax * (long long)mt->cir;
    over_lo = c_lo > cbs ? c_lo - cbs : 0;
    over_hi = c_hi > cbs ? c_hi - cbs : 0;
    mt->c_lo = c_lo < cbs ? c_lo : cbs;
    mt->c_hi = c_hi < cbs ? c_hi : cbs;
    if (!(mt->ctrl & 1))
        over_lo = over_hi = 0;
    mt->e_lo += nmin * (long long)mt->eir + (nmin ? over_lo : 0);
    mt->e_hi += nmax * (long long)mt->eir + over_hi;
    if (mt->e_lo > ebs)
        mt->e_lo = ebs;
    if (mt->e_hi > ebs)
        mt->e_hi = ebs;
    mt->t_lo = t1;
    mt->t_hi = t2;
}

#define PATH_ADD(x)                                                                          \
    do {                                                                                     \
        if (np < 256)                                                                        \
            paths[np++] = (x);                                                               \
    } while (0)

/* One possible course of a frame through its filter */
typedef struct {
    int reason, ipv;
    int cnt[6];
    int blocked, closed_rx, closed_oct, red;
    long long inst, left_lo, left_hi;
    long long c_lo, c_hi, e_lo, e_hi;
} qci_path;

static void tri_merge(int *acc, int v, int first)
{
    if (first)
        *acc = v;
    else if (*acc != v)
        *acc = 2;
}

/*
 * Filters one frame at its frame-end step. Returns the possible courses' reasons and IPVs and
 * leaves the union of their effects in the filter, gate and meter.
 */
static int qci_frame(const frame_t *f, int handle, int pcp, int dei, int *reasons, int *ipvs, int max)
{
    int fi, n = 0, i, j, k, np = 0, nst, b, c, rx, oc, red, col;
    unsigned key;
    qci_filter *F;
    qci_gate *G;
    qci_meter *M = NULL;
    qci_path paths[256];
    sg_state st[8];
    long long len = f->len, L = (long long)f->len << 16;
    ps_t t1 = f->t_end, t2 = f->t_end + m.end_window;
    long double x1 = ptp_at(t1, NULL), x2 = ptp_at(t2, NULL);

    for (fi = 0; fi < NFILTER; fi++) {
        key = m.qf[fi].key;
        if (!(key & 1))
            continue;
        if (!((key >> 15) & 1) && (handle < 0 || (int)((key >> 8) & 0x7f) != handle))
            continue;
        if (!((key >> 19) & 1) && (int)((key >> 16) & 7) != pcp)
            continue;
        break;
    }
    if (fi == NFILTER) {
        reasons[0] = 0;
        ipvs[0] = -1;
        return 1;
    }
    F = &m.qf[fi];
    G = &m.qg[(F->ctrl >> 16) & 0xf];
    if ((F->ctrl >> 30) & 1) {
        M = &m.qm[(F->ctrl >> 24) & 0x3f];
        meter_refresh(M, t1, t2);
    }
    if (!G->nrun) {
        sg_state_at(G, 0, &st[0]);
        nst = 1;
    } else if (x1 < 0 || G->loose) {
        st[0].open = 1;
        st[0].ipv = -1;
        st[0].inst = G->inst;
        st[0].limit = LLONG_MAX / 4;
        st[1] = st[0];
        st[1].open = 0;
        nst = 2;
    } else {
        nst = sg_states(G, x1 - SG_LAG_NS, x2, st, 8);
    }

    for (b = 0; b < 2; b++) {
        if ((F->blocked == 0 && b) || (F->blocked == 1 && !b))
            continue;
        for (k = 0; k < nst; k++)
            for (rx = 0; rx < 2; rx++) {
                if ((G->closed_rx == 0 && rx) || (G->closed_rx == 1 && !rx))
                    continue;
                for (oc = 0; oc < 2; oc++) {
                    if ((G->closed_oct == 0 && oc) || (G->closed_oct == 1 && !oc))
                        continue;
                    for (red = 0; red < 2; red++) {
                        qci_path p;
                        long long left_lo, left_hi;
                        if (M && ((M->red == 0 && red) || (M->red == 1 && !red)))
                            continue;
                        if (!M && red)
                            continue;
                        memset(&p, 0, sizeof(p));
                        p.blocked = b;
                        p.closed_rx = rx;
                        p.closed_oct = oc;
                        p.red = red;
                        p.ipv = -1;
                        p.inst = st[k].inst;
                        if (st[k].inst == G->inst) {
                            left_lo = G->left_lo;
                            left_hi = G->left_hi;
                        } else {
                            left_lo = left_hi = st[k].limit;
                        }
                        p.left_lo = left_lo;
                        p.left_hi = left_hi;
                        if (M) {
                            p.c_lo = M->c_lo;
                            p.c_hi = M->c_hi;
                            p.e_lo = M->e_lo;
                            p.e_hi = M->e_hi;
                        }
                        p.cnt[0] = 1;

                        /* Blocked and maximum SDU */
                        if (b) {
                            p.reason = RSN_BLOCKED;
                            p.cnt[4] = 1;
                            PATH_ADD(p);
                            continue;
                        }
                        if ((F->ctrl & 0x7ff) && len > (long long)(F->ctrl & 0x7ff)) {
                            p.reason = RSN_MAX_SDU;
                            p.cnt[4] = 1;
                            if ((F->ctrl >> 31) & 1)
                                p.blocked = 1;
                            PATH_ADD(p);
                            continue;
                        }
                        p.cnt[3] = 1;

                        /* Gate, and the octets left in its entry */
                        if (rx || oc || !st[k].open) {
                            p.reason = RSN_GATE_CLOSED;
                            p.cnt[2] = 1;
                            if (!st[k].open && ((G->ctrl >> 8) & 1))
                                p.closed_rx = 1;
                            PATH_ADD(p);
                            continue;
                        }
                        for (c = 0; c < 2 && np < 250; c++) {
                            qci_path q = p;
                            if (c == 0 && len > left_hi)
                                continue;
                            if (c == 1 && len <= left_lo)
                                continue;
                            if (c == 1) {
                                q.reason = RSN_GATE_CLOSED;
                                q.cnt[2] = 1;
                                if ((G->ctrl >> 9) & 1)
                                    q.closed_oct = 1;
                                q.left_hi = left_hi < len - 1 ? left_hi : len - 1;
                                PATH_ADD(q);
                                continue;
                            }
                            q.left_lo = (left_lo > len ? left_lo : len) - len;
                            q.left_hi = left_hi - len;
                            q.cnt[1] = 1;
                            q.ipv = st[k].ipv;
                            if (!M) {
                                PATH_ADD(q);
                                continue;
                            }

                            /* Meter colors: green, yellow or red, with the buckets they leave */
                            for (col = 0; col < 3 && np < 250; col++) {
                                qci_path r = q;
                                int aware_yellow = ((M->ctrl >> 1) & 1) && dei;
                                if (red) {
                                    if (col != 2)
                                        continue;
                                } else if (col == 0) {
                                    if (aware_yellow || r.c_hi < L)
                                        continue;
                                    r.c_lo = (r.c_lo > L ? r.c_lo : L) - L;
                                    r.c_hi -= L;
                                } else {
                                    if (!aware_yellow && r.c_lo >= L)
                                        continue;
                                    if (!aware_yellow && r.c_hi >= L)
                                        r.c_hi = L - 1;
                                    if (col == 1) {
                                        if (r.e_hi < L)
                                            continue;
                                        r.e_lo = (r.e_lo > L ? r.e_lo : L) - L;
                                        r.e_hi -= L;
                                    } else {
                                        if (r.e_lo >= L)
                                            continue;
                                        if (r.e_hi >= L)
                                            r.e_hi = L - 1;
                                    }
                                }
                                if (col == 2 || (col == 1 && ((M->ctrl >> 2) & 1))) {
                                    r.reason = RSN_METER_RED;
                                    r.cnt[5] = 1;
                                    r.ipv = -1;
                                    if (col == 2 && ((M->ctrl >> 3) & 1))
                                        r.red = 1;
                                }
                                PATH_ADD(r);
                            }
                        }
                    }
                }
            }
    }

    /* Union of the effects of every course */
    if (F->nlog == F->caplog) {
        F->caplog = F->caplog ? F->caplog * 2 : 64;
        F->log = (qci_log *)realloc(F->log, sizeof(qci_log) * F->caplog);
    }
    F->log[F->nlog].t = f->t_end;
    for (c = 0; c < 6; c++) {
        int lo = 1, hi = 0;
        for (i = 0; i < np; i++) {
            lo = paths[i].cnt[c] < lo ? paths[i].cnt[c] : lo;
            hi = paths[i].cnt[c] > hi ? paths[i].cnt[c] : hi;
        }
        F->log[F->nlog].lo[c] = (unsigned char)(np ? lo : 0);
        F->log[F->nlog].hi[c] = (unsigned char)hi;
    }
    F->nlog++;
    for (i = 0; i < np; i++) {
        tri_merge(&F->blocked, paths[i].blocked, i == 0);
        tri_merge(&G->closed_rx, paths[i].closed_rx, i == 0);
        tri_merge(&G->closed_oct, paths[i].closed_oct, i == 0);
        if (M)
            tri_merge(&M->red, paths[i].red, i == 0);
    }
    {
        sg_state last;
        long long lo = LLONG_MAX, hi = LLONG_MIN;
        if (x2 >= 0 && !G->loose)
            sg_state_at(G, x2, &last);
        else
            last.inst = G->inst, last.limit = LLONG_MAX / 4;
        for (i = 0; i < np; i++) {
            long long plo = paths[i].inst == last.inst ? paths[i].left_lo : last.limit;
            long long phi = paths[i].inst == last.inst ? paths[i].left_hi : last.limit;
            lo = plo < lo ? plo : lo;
            hi = phi > hi ? phi : hi;
        }
        if (np) {
            G->inst = last.inst;
            G->left_lo = lo;
            G->left_hi = hi;
        }
    }
    if (M && np) {
        M->c_lo = M->e_lo = LLONG_MAX;
        M->c_hi = M->e_hi = LLONG_MIN;
        for (i = 0; i < np; i++) {
            M->c_lo = paths[i].c_lo < M->c_lo ? paths[i].c_lo : M->c_lo;
            M->c_hi = paths[i].c_hi > M->c_hi ? paths[i].c_hi : M->c_hi;
            M->e_lo = paths[i].e_lo < M->e_lo ? paths[i].e_lo : M->e_lo;
            M->e_hi = paths[i].e_hi > M->e_hi ? paths[i].e_hi : M->e_hi;
        }
    }

    for (i = 0; i < np; i++) {
        int dup = 0;
        for (j = 0; j < n; j++)
            dup |= reasons[j] == paths[i].reason && ipvs[j] == paths[i].ipv;
        if (!dup && n < max) {
            reasons[n] = paths[i].reason;
            ipvs[n] = paths[i].ipv;
            n++;
        }
    }
    return n;
}

static void qci_outcomes(frame_t *f)
{
    outcome in[NOUT], *base = NULL;
    int nin = f->nout, i, k, n, reasons[16], ipvs[16];

    if (!m.qci_used || f->host)
        return;
    for (i = 0; i < nin; i++)
        if (!f->out[i].reason && !f->out[i].trap) {
            base = &f->out[i];
            break;
        }
    if (!base)
        return;
    n = qci_frame(f, base->handle, base->pcp, base->dei, reasons, ipvs, 16);
    memcpy(in, f->out, sizeof(outcome) * nin);
    f->nout = 0;
    for (i = 0; i < nin; i++) {
        if (in[i].reason || in[i].trap) {
            outcome_add(f, &in[i]);
            continue;
        }
        for (k = 0; k < n; k++) {
            outcome q = in[i];
            if (reasons[k]) {
                q.reason = reasons[k];
                q.handle = -1;
            } else if (ipvs[k] >= 0) {
                q.cls = (int)((tl_at(&m.port_pcp[f->port], f->t_end) >> (3 * ipvs[k])) & 7);
            }
            outcome_add(f, &q);
        }
    }
}

/* Filter counters seen by a read at t: frames whose step surely came before, up to those that may have */
static range qci_count(int fi, int c, ps_t t)
{
    const qci_filter *F = &m.qf[fi];
    range r = { 0, 0 };
    int i;

    for (i = 0; i < F->nlog; i++) {
        if (F->log[i].t + m.end_window <= t)
            r.lo += F->log[i].lo[c];
        if (F->log[i].t <= t)
            r.hi += F->log[i].hi[c];
    }
    return r;
}

static int qci_kind(int off)
{
    if (off <= 0x008)
        return REG_RW;
    if (off == 0x100 || off == 0x104 || off == 0x200 || (off >= 0x210 && off <= 0x220) ||
        (off >= 0x400 && off <= 0x410))
        return REG_RW;
    if (off == 0x108 || off == 0x414)
        return REG_W1C;
    if ((off >= 0x120 && off < 0x138) || off == 0x204 || off == 0x20c ||
        (off >= 0x230 && off <= 0x240) || off == 0x418 || off == 0x41c)
        return REG_RO;
    if (off == 0x208)
        return REG_WO;
    if (off >= 0x280 && off < 0x300 && (off & 0xc) != 0xc)
        return REG_RW;
    if (off >= 0x300 && off < 0x380 && (off & 0xc) != 0xc)
        return REG_RO;
    return REG_NONE;
}

/* ConfigPending of the selected gate at t: 0, 1, or 2 when the swap may be just passing */
static int sg_pending(const qci_gate *g, ps_t t)
{
    long double x = ptp_at(t, NULL);

    if (!g->pending)
        return 0;
    if (g->loose || x < 0)
        return 2;
    if (x >= g->pending_base + SG_LAG_NS + 10.0L)
        return 0;
    if (x < g->pending_base - 10.0L)
        return 1;
    return 2;
}

static void sg_settle(qci_gate *g, ps_t t)
{
    long double x = ptp_at(t, NULL);

    if (g->pending && !g->loose && x >= g->pending_base + SG_LAG_NS + 10.0L) {
        int e;
        g->pending = 0;
        for (e = 0; e < SG_ENTRIES; e++) {
            unsigned tmp[3];
            memcpy(tmp, g->oper[e], sizeof(tmp));
            memcpy(g->oper[e], g->admin[e], sizeof(tmp));
            memcpy(g->admin[e], tmp, sizeof(tmp));
        }
        g->oper_regs[0] = g->base_hi;
        g->oper_regs[1] = g->base_lo;
        g->oper_regs[2] = g->base_ns;
        g->oper_regs[3] = g->cycle;
        g->oper_regs[4] = g->len;
        g->swapped = 1;
    }
}

/* Write errors of region 11: 1 surely pslverr, 2 either */
static int qci_write_err(int off, unsigned v, ps_t t)
{
    qci_gate *g = &m.qg[m.qsel[1]];
    int admin = (off >= 0x210 && off <= 0x220) || (off >= 0x280 && off < 0x300);

    sg_settle(g, t);
    if (!admin && !(off == 0x208 && (v & 1)))
        return 0;
    return sg_pending(g, t);
}

static void sg_change(qci_gate *g, ps_t t)
{
    long double x = ptp_at(t, NULL), base;
    long long cycle = g->cycle & 0x3fffffff;
    int len = (int)(g->len & 0xf), e, bad = 0;
    sg_run *r;

    base = (long double)((((long long)(g->base_hi & 0xffff)) << 32) | g->base_lo) * NS_PER_SEC +
           (g->base_ns & 0x3fffffff);
    if (len < 1 || len > SG_ENTRIES || cycle < 100 || cycle > 999999999LL ||
        (g->base_ns & 0x3fffffff) >= NS_PER_SEC)
        bad = 1;
    for (e = 0; e < len && !bad; e++)
        if ((g->admin[e][1] & 0x3fffffff) < 100 || (g->admin[e][1] & 0x3fffffff) > 999999999u)
            bad = 1;
    if (bad || (x >= 0 && base < x + 1000.0L)) {
        g->errors++;
        return;
    }
    if (x < 0 || base < x + 2000.0L) {
        g->loose = 1;
        note("stream gate: base time within 2 us of the change, its outcome is not predicted");
    }
    if (g->nrun == g->caprun) {
        g->caprun = g->caprun ? g->caprun * 2 : 4;
        g->run = (sg_run *)realloc(g->run, sizeof(sg_run) * g->caprun);
    }
    if (g->nrun) {
        sg_run *old = &g->run[g->nrun - 1];
        long long whole;
        if (old->until > base)
            old->until = base;

        /* A cycle already running at the change is cut at the base rather than held */
        whole = (long long)((base - old->base) / old->cycle);
        old->hold = !(x >= 0 && old->base + (long double)whole * old->cycle <= x);
    }
    r = &g->run[g->nrun++];
    memset(r, 0, sizeof(*r));
    r->base = base;
    r->cycle = cycle;
    r->len = len;
    for (e = 0; e < len; e++) {
        r->ctrl[e] = g->admin[e][0];
        r->ivl[e] = g->admin[e][1] & 0x3fffffff;
        r->oct[e] = g->admin[e][2] & 0x0fffffff;
    }
    r->until = 1e31L;
    g->pending = 1;
    g->pending_base = base;
}

/* Every PTP set or offset stops every stream gate's list */
static void qci_stop_all(ps_t t)
{
    int i;

    (void)t;
    for (i = 0; i < NSGATE; i++) {
        qci_gate *g = &m.qg[i];
        g->nrun = 0;
        g->pending = 0;
        g->inst = -1;
        g->left_lo = g->left_hi = LLONG_MAX / 4;
    }
}

static void qci_write(int off, unsigned v, ps_t t)
{
    qci_filter *F = &m.qf[m.qsel[0]];
    qci_gate *G = &m.qg[m.qsel[1]];
    qci_meter *M = &m.qm[m.qsel[2]];

    m.qci_used = 1;
    switch (off) {
    case 0x000: m.qsel[0] = v & 0x7f; return;
    case 0x004: m.qsel[1] = v & 0xf; return;
    case 0x008: m.qsel[2] = v & 0x3f; return;
    case 0x100: F->key = v & 0x000fff01; return;
    case 0x104: F->ctrl = v & 0xff0f07ff; return;
    case 0x108:
        if (v & 1)
            F->blocked = 0;
        return;
    case 0x200: G->ctrl = v & 0x3f1; return;
    case 0x208:
        if (v & 2)
            G->closed_rx = 0;
        if (v & 4)
            G->closed_oct = 0;
        if (v & 1)
            sg_change(G, t);
        return;
    case 0x210: G->base_hi = v & 0xffff; return;
    case 0x214: G->base_lo = v; return;
    case 0x218: G->base_ns = v & 0x3fffffff; return;
    case 0x21c: G->cycle = v & 0x3fffffff; return;
    case 0x220: G->len = v & 0xf; return;
    }
    if (off >= 0x280 && off < 0x300) {
        int e = (off - 0x280) / 16, w = (off & 0xc) / 4;
        G->admin[e][w] = v & (w == 0 ? 0xf1u : w == 1 ? 0x3fffffffu : 0x0fffffffu);
        return;
    }
    if (off >= 0x400 && off <= 0x414) {
        meter_refresh(M, t, t);
        switch (off) {
        case 0x400: M->cir = v & 0xffffff; break;
        case 0x404:
            M->cbs = v & 0xfffff;
            M->c_lo = M->c_hi = (long long)M->cbs << 16;
            break;
        case 0x408: M->eir = v & 0xffffff; break;
        case 0x40c:
            M->ebs = v & 0xfffff;
            M->e_lo = M->e_hi = (long long)M->ebs << 16;
            break;
        case 0x410: M->ctrl = v & 0xf; break;
        case 0x414:
            if (v & 1)
                M->red = 0;
            break;
        }
    }
}

static unsigned qci_read(int off, unsigned v, ps_t t, unsigned *mask)
{
    qci_filter *F = &m.qf[m.qsel[0]];
    qci_gate *G = &m.qg[m.qsel[1]];
    qci_meter *M = &m.qm[m.qsel[2]];
    unsigned want = 0;

    *mask = ~0u;
    sg_settle(G, t);
    switch (off) {
    case 0x000: return m.qsel[0];
    case 0x004: return m.qsel[1];
    case 0x008: return m.qsel[2];
    case 0x100: return F->key;
    case 0x104: return F->ctrl;
    case 0x108:
        *mask = F->blocked == 2 ? 0 : 1;
        return (unsigned)(F->blocked == 1);
    case 0x200: return G->ctrl;
    case 0x20c: return (unsigned)G->errors;
    case 0x210: return G->base_hi;
    case 0x214: return G->base_lo;
    case 0x218: return G->base_ns;
    case 0x21c: return G->cycle;
    case 0x220: return G->len;
    case 0x400: return M->cir;
    case 0x404: return M->cbs;
    case 0x408: return M->eir;
    case 0x40c: return M->ebs;
    case 0x410: return M->ctrl;
    case 0x414:
        *mask = M->red == 2 ? 0 : 1;
        return (unsigned)(M->red == 1);
    }
    if (off >= 0x120 && off < 0x138) {
        range r = qci_count(m.qsel[0], (off - 0x120) / 4, t);
        *mask = 0;
        if (v < r.lo || v > r.hi)
            fail("filter %u: counter %d reads %u at %lld ps, the model expects %lld..%lld", m.qsel[0],
                 (off - 0x120) / 4, v, t, r.lo, r.hi);
        return 0;
    }
    if (off == 0x418 || off == 0x41c) {
        qci_meter tmp = *M;
        long long lo, hi;
        meter_refresh(&tmp, t, t);
        lo = (off == 0x418 ? tmp.c_lo : tmp.e_lo) >> 16;
        hi = (off == 0x418 ? tmp.c_hi : tmp.e_hi) >> 16;
        *mask = 0;
        if ((long long)v < lo || (long long)v > hi)
            fail("meter %u: %s reads %u at %lld ps, the model expects %lld..%lld", m.qsel[2],
                 off == 0x418 ? "METER_C_TOKENS" : "METER_E_TOKENS", v, t, lo, hi);
        return 0;
    }
    if (off >= 0x230 && off <= 0x240) {
        *mask = G->pending && sg_pending(G, t) == 2 ? 0 : ~0u;
        return G->swapped ? G->oper_regs[(off - 0x230) / 4] : 0;
    }
    if (off >= 0x280 && off < 0x300)
        return G->admin[(off - 0x280) / 16][(off & 0xc) / 4];
    if (off >= 0x300 && off < 0x380) {
        *mask = G->pending && sg_pending(G, t) == 2 ? 0 : ~0u;
        return G->oper[(off - 0x300) / 16][(off & 0xc) / 4];
    }
    if (off == 0x204) {
        long double x = ptp_at(t, NULL);
        sg_state st[8];
        int n, p = sg_pending(G, t), running = 0, i;
        *mask = 0;
        if (p != 2)
            *mask |= 1;
        want |= p == 1;
        if (G->closed_rx != 2)
            *mask |= 1u << 16;
        if (G->closed_oct != 2)
            *mask |= 1u << 17;
        want |= (unsigned)(G->closed_rx == 1) << 16;
        want |= (unsigned)(G->closed_oct == 1) << 17;
        if (x < 0 || G->loose)
            return want;
        for (i = 0; i < G->nrun; i++)
            running |= G->run[i].base <= x - SG_LAG_NS;
        n = sg_states(G, x - SG_LAG_NS, x, st, 8);
        if (n == 1 && (running || !G->nrun || G->run[0].base > x)) {
            *mask |= 0x7f6;
            want |= (unsigned)running << 1;
            want |= (unsigned)st[0].open << 2;
            if (st[0].ipv >= 0)
                want |= 0x80 | ((unsigned)st[0].ipv << 4);
            want |= (unsigned)st[0].entry << 8;
        }
        return want;
    }
    return 0;
}
/* ------------------------------------------------------------------------------------------ */
/* Stream identification and R-TAG                                                            */
/* ------------------------------------------------------------------------------------------ */

static int rtag_offset(const unsigned char *d, int len)
{
    int off = len >= 18 && d[12] == 0x81 && d[13] == 0x00 ? 16 : 12;

    if (len >= off + 6 + 4 && d[off] == 0xf1 && d[off + 1] == 0xc1)
        return off;
    return -1;
}

static int rtag_seq(const frame_t *f)
{
    int off = rtag_offset(f->data, f->len);

    return off < 0 ? -1 : (f->data[off + 4] << 8) | f->data[off + 5];
}

/* Stream handle of a frame classified into vid, under the table at t; -1 for no stream */
static int stream_at(const frame_t *f, int vid, ps_t t)
{
    unsigned long long da = mac_at(f->data), sa = mac_at(f->data + 6), mac;
    long long ctrl, hi;
    int e;

    for (e = 0; e < NSTREAM; e++) {
        ctrl = tl_at(&m.sid_ctrl[e], t);
        if (!(ctrl & 1))
            continue;
        hi = tl_at(&m.sid_hi[e], t);
        if (((hi >> 16) & 0xfff) != vid)
            continue;
        mac = ((unsigned long long)(hi & 0xffff) << 32) |
              (unsigned long long)(tl_at(&m.sid_lo[e], t) & 0xffffffffLL);
        if (mac == ((ctrl & 2) ? sa : da))
            return (int)((ctrl >> 8) & 0x7f);
    }
    return -1;
}

/* Handles that a header parsed anywhere in [t1, t2] may find */
static int stream_handles(const frame_t *f, int vid, ps_t t1, ps_t t2, int *h, int max)
{
    ps_t pts[64];
    int np = 0, n = 0, e, k, i, j;

    if (!m.sid_written) {
        h[0] = -1;
        return 1;
    }
    pts[np++] = t1;
    for (e = 0; e < NSTREAM; e++) {
        const timeline *tls[3] = { &m.sid_lo[e], &m.sid_hi[e], &m.sid_ctrl[e] };
        for (k = 0; k < 3; k++)
            for (i = tls[k]->n - 1; i > 0 && tls[k]->p[i].t > t1; i--)
                if (tls[k]->p[i].t <= t2 && np < 64)
                    pts[np++] = tls[k]->p[i].t;
    }
    for (i = 0; i < np; i++) {
        int v = stream_at(f, vid, pts[i]), dup = 0;
        for (j = 0; j < n; j++)
            dup |= h[j] == v;
        if (!dup && n < max)
            h[n++] = v;
    }
    return n;
}

/* ------------------------------------------------------------------------------------------ */
/* Frame replication and elimination                                                          */
/* ------------------------------------------------------------------------------------------ */

/* Ticks of the shared 1 ms timer come at an unknown phase; this covers the pipeline slots too */
#define TICK_SLACK   PS_US

typedef struct {
    frer_branch *b;
    int n, cap;
} br_vec;

static frer_lat *lat_new(ps_t lo, ps_t hi, int contrib, frer_lat *prev)
{
    frer_lat *x;

    if (m.lat_used == m.lat_cap) {
        m.lat_blocks = (frer_lat **)realloc(m.lat_blocks, sizeof(frer_lat *) * (m.nlat_blocks + 1));
        m.lat_blocks[m.nlat_blocks++] = (frer_lat *)malloc(sizeof(frer_lat) * 4096);
        m.lat_used = 0;
        m.lat_cap = 4096;
    }
    x = &m.lat_blocks[m.nlat_blocks - 1][m.lat_used++];
    x->lo = lo;
    x->hi = hi;
    x->contrib = contrib;
    x->prev = prev;
    return x;
}

static void bv_add(br_vec *v, const frer_branch *b)
{
    frer_branch *n;

    if (v->n == v->cap) {
        v->cap = v->cap ? v->cap * 2 : 8;
        v->b = (frer_branch *)realloc(v->b, sizeof(frer_branch) * v->cap);
    }
    n = &v->b[v->n++];
    *n = *b;
    n->capdec = b->ndec ? b->ndec : 1;
    n->dec = (frer_dec *)malloc(sizeof(frer_dec) * n->capdec);
    memcpy(n->dec, b->dec, sizeof(frer_dec) * b->ndec);
}

static void bv_free(br_vec *v)
{
    int i;

    for (i = 0; i < v->n; i++)
        free(v->b[i].dec);
    free(v->b);
    v->b = NULL;
    v->n = v->cap = 0;
}

static int hist_len(unsigned ctrl)
{
    int hl = (int)((ctrl >> 8) & 0x3f);

    return hl < 1 ? 1 : hl > 32 ? 32 : hl;
}

static unsigned ctrl_clamp(unsigned v)
{
    v &= 0x00073f73;
    return (v & ~0x3f00u) | ((unsigned)hist_len(v) << 8);
}

static void recovery_reset(frer_branch *b)
{
    b->take_any = 1;
    b->history = 0;
    b->recov = 0xffff;
    b->timer_on = 0;
}

static void timer_load(frer_branch *b, const frer_event *e)
{
    b->timer_on = b->reset_msec != 0;
    b->timer_n = (int)b->reset_msec;
    b->load_lo = e->lo;
    b->load_hi = e->hi;
}

/* Whether the reset timer runs out before event e: 0 no, 1 yes, 2 either */
static int timer_expiry(const frer_branch *b, const frer_event *e)
{
    ps_t first, last;

    if (b->take_any || !b->timer_on || !b->reset_msec || (b->ctrl & 3) != 2)
        return 0;
    first = b->load_lo + (b->timer_n - 1) * PS_MS - TICK_SLACK;
    last = b->load_hi + b->timer_n * PS_MS + TICK_SLACK;
    if (last < e->lo)
        return 1;
    if (first >= e->hi)
        return 0;
    return 2;
}

static int dec_pass(const frer_dec *d)
{
    return d->admitted && (d->verdict == FV_NONE || d->verdict == FV_PASS);
}

/* Sequence generation and vector recovery for one admitted frame */
static void frer_frame(frer_branch *b, const frame_t *f, const frer_event *e, frer_dec *d)
{
    int mode = (int)(b->ctrl & 3), seq = rtag_seq(f), hl = hist_len(b->ctrl), delta, i;
    int paths = (int)((b->ctrl >> 16) & 7), contrib = 0;

    d->verdict = FV_NONE;
    d->gen = -1;
    if (mode == 1) {
        if (seq < 0) {
            d->gen = b->gen;
            b->gen = (b->gen + 1) & 0xffff;
        }
        return;
    }
    if (mode != 2)
        return;

    if (seq < 0) {
        b->count[FC_TAGLESS]++;
        d->verdict = (b->ctrl >> 5) & 1 ? FV_PASS : FV_ROGUE;
        return;
    }
    if (b->take_any) {
        b->take_any = 0;
        b->recov = seq;
        b->history = 1;
        b->span = 1;
        b->count[FC_PASSED]++;
        timer_load(b, e);
        d->verdict = FV_PASS;
        contrib = paths - 1;
    } else {
        delta = ((seq - b->recov + 0x8000) & 0xffff) - 0x8000;
        if (delta >= hl || delta <= -hl) {
            b->count[FC_ROGUE]++;
            d->verdict = FV_ROGUE;
            if ((b->ctrl >> 4) & 1)
                timer_load(b, e);
        } else if (delta <= 0 && ((b->history >> -delta) & 1)) {
            b->count[FC_DISCARDED]++;
            d->verdict = FV_DUP;
            contrib = -1;
            if ((b->ctrl >> 4) & 1)
                timer_load(b, e);
        } else if (delta < 0) {
            b->history |= 1u << -delta;
            b->count[FC_PASSED]++;
            b->count[FC_OUT_OF_ORDER]++;
            timer_load(b, e);
            d->verdict = FV_PASS;
            contrib = paths - 1;
        } else {
            unsigned long long h = b->history;
            for (i = hl - delta; i < hl; i++)
                if (!((h >> i) & 1) && i < b->span)
                    b->count[FC_LOST]++;
            h = (h << delta) | 1;
            b->history = (unsigned)(h & (hl == 32 ? 0xffffffffULL : (1ULL << hl) - 1));
            b->recov = seq;
            b->span = b->span + delta > 0x10000 ? 0x10000 : b->span + delta;
            b->count[FC_PASSED]++;
            if (delta != 1)
                b->count[FC_OUT_OF_ORDER]++;
            timer_load(b, e);
            d->verdict = FV_PASS;
            contrib = paths - 1;
        }
    }
    if (contrib && ((b->ctrl >> 6) & 1) && paths >= 2)
        b->lat = lat_new(e->lo, e->hi, contrib, b->lat);
}

/* Value a branch gives for a read of the function window, -1 when reads are not per branch */
static long long frer_read_value(const frer_branch *b, int off)
{
    switch (off) {
    case 0x110: return b->recov | (b->take_any << 16);
    case 0x114: return b->take_any ? 0 : b->history;
    case 0x118: return b->gen;
    }
    if (off >= 0x120 && off < 0x13c)
        return b->count[(off - 0x120) / 4] & 0xffffffffLL;
    return -1;
}

static void frer_write_op(frer_branch *b, const frer_event *e)
{
    int i;

    switch (e->off) {
    case 0x100:
        b->ctrl = ctrl_clamp(e->value);
        recovery_reset(b);
        b->gen = 0;
        b->lat = NULL;
        break;
    case 0x104:
        b->reset_msec = e->value & 0xffff;
        timer_load(b, e);
        break;
    case 0x118:
        b->gen = (int)(e->value & 0xffff);
        break;
    case 0x11c:
        if (e->value & 1)
            recovery_reset(b);
        if (e->value & 2)
            for (i = 0; i < 8; i++)
                b->count[i] = 0;
        break;
    }
}

/* Whether a decision on frame f agrees with what the egress ports showed of it */
static int frer_agrees(const frame_t *f, const frer_dec *d)
{
    int e, delivered = 0, cand = 0, gone = 0;

    if (d->verdict < 0)
        return 1;
    for (e = 0; e < NPORT; e++) {
        const copy_t *c;
        if (f->copies[e] < 0)
            continue;
        c = &m.copies[f->copies[e]];
        if (c->refused)
            continue;
        cand++;
        if (c->state == CP_DELIVERED || c->state == CP_ABANDONED) {
            delivered = 1;
            if (c->gen_port && c->state == CP_DELIVERED && c->seen_gen != d->gen)
                return 0;
        } else if (c->sure_up && (c->state == CP_SKIPPED || m.frer_final)) {
            gone++;
        }
    }
    if (delivered)
        return dec_pass(d);
    if (cand && gone == cand)
        return !dec_pass(d);
    return 1;
}

/* One event on one branch after any timer run-out; results go to out */
static void frer_apply_core(frer_func *fn, const frer_branch *in, const frer_event *e, br_vec *out,
                            long long *seen)
{
    frer_branch b;
    int a;

    if (e->kind == FE_WRITE) {
        bv_add(out, in);
        frer_write_op(&out->b[out->n - 1], e);
        return;
    }
    if (e->kind == FE_READ) {
        long long v = frer_read_value(in, e->off);
        if (v >= 0 && v != (long long)e->value) {
            if (seen)
                *seen = v;
            return;
        }
        bv_add(out, in);
        return;
    }

    for (a = 0; a < 2; a++) {
        const frame_t *f = &m.frames[e->frame];
        int slot = f->frer_slot - fn->slot_base;
        frer_dec d;
        if ((a == 0 && f->frer_adm == 1) || (a == 1 && f->frer_adm == 0))
            continue;
        b = *in;
        d.admitted = (signed char)a;
        d.verdict = FV_NONE;
        d.gen = -1;
        if (a)
            frer_frame(&b, f, e, &d);
        if (!frer_agrees(f, &d))
            continue;
        bv_add(out, &b);
        out->b[out->n - 1].dec[slot] = d;
    }
}

static void frer_apply(frer_func *fn, const frer_branch *in, const frer_event *e, br_vec *out,
                       long long *seen)
{
    int x = timer_expiry(in, e);

    if (x != 1)
        frer_apply_core(fn, in, e, out, seen);
    if (x) {
        frer_branch b = *in;
        recovery_reset(&b);
        b.count[FC_RESETS]++;
        frer_apply_core(fn, &b, e, out, seen);
    }
}

static int branch_same(const frer_branch *a, const frer_branch *b)
{
    int i;

    if (a->ctrl != b->ctrl || a->reset_msec != b->reset_msec || a->take_any != b->take_any ||
        a->recov != b->recov || a->span != b->span || a->history != b->history ||
        a->gen != b->gen || a->timer_on != b->timer_on || a->held != b->held ||
        a->ndec != b->ndec || a->lat != b->lat)
        return 0;
    if (a->timer_on && (a->timer_n != b->timer_n || a->load_lo != b->load_lo ||
                        a->load_hi != b->load_hi))
        return 0;
    for (i = 0; i < 8; i++)
        if (a->count[i] != b->count[i])
            return 0;
    for (i = 0; i < a->ndec; i++)
        if (a->dec[i].admitted != b->dec[i].admitted || a->dec[i].verdict != b->dec[i].verdict ||
            a->dec[i].gen != b->dec[i].gen)
            return 0;
    return 1;
}

static void frer_lose(int h, const char *why)
{
    frer_func *fn = &m.func[h];
    int i, e;

    if (fn->lost)
        return;
    fn->lost = 1;
    fail("FRER function %d: %s; the model stops following it", h, why);
    for (i = 0; i < fn->nuf; i++) {
        frame_t *f = &m.frames[fn->uf[i]];
        for (e = 0; e < NPORT; e++)
            if (f->copies[e] >= 0)
                m.copies[f->copies[e]].required = 0;
    }
}

/* Copies of a frame follow the verdicts still possible for it */
static void frer_copies(frer_func *fn, frame_t *f)
{
    int n = 0, pass = 0, drop = 0, unadm = 0, unset = 0, i, e;
    frer_dec one;
    const frer_dec *d;

    for (i = 0; i < (f->frer_stage == 2 ? 1 : fn->nbr); i++) {
        if (f->frer_stage == 2) {
            d = &f->frer_final;
        } else {
            one = fn->br[i].dec[f->frer_slot - fn->slot_base];
            d = &one;
        }
        n++;
        if (d->verdict < 0)
            unset++;
        else if (!d->admitted)
            unadm++;
        else if (dec_pass(d))
            pass++;
        else
            drop++;
    }
    for (e = 0; e < NPORT; e++) {
        copy_t *c;
        if (f->copies[e] < 0)
            continue;
        c = &m.copies[f->copies[e]];
        if (c->refused)
            continue;
        c->frer_drop = n && drop == n;
        c->required = n && !unset && (pass == n || unadm == n) ? c->req0 : 0;
    }
}

/* Decisions that every branch shares leave the open list, oldest first */
static void frer_settle(int h)
{
    frer_func *fn = &m.func[h];
    int b, i;

    while (fn->nuf && fn->nbr) {
        frer_dec d = fn->br[0].dec[0];
        frame_t *f = &m.frames[fn->uf[0]];
        int same = d.verdict >= 0;
        for (b = 1; b < fn->nbr && same; b++)
            same = fn->br[b].dec[0].admitted == d.admitted &&
                   fn->br[b].dec[0].verdict == d.verdict && fn->br[b].dec[0].gen == d.gen;
        if (!same || fn->br[0].held >= 0)
            break;
        for (b = 1; b < fn->nbr && same; b++)
            same = fn->br[b].held < 0;
        if (!same)
            break;
        f->frer_final = d;
        f->frer_stage = 2;
        if (d.admitted && d.verdict == FV_DUP)
            cnt_add(f->port, DROP_BASE + RSN_FRER_DUP, 1, 1);
        if (d.admitted && d.verdict == FV_ROGUE)
            cnt_add(f->port, DROP_BASE + RSN_FRER_ROGUE, 1, 1);
        frer_copies(fn, f);
        for (b = 0; b < fn->nbr; b++) {
            memmove(fn->br[b].dec, fn->br[b].dec + 1, sizeof(frer_dec) * (fn->br[b].ndec - 1));
            fn->br[b].ndec--;
        }
        memmove(fn->uf, fn->uf + 1, sizeof(int) * (fn->nuf - 1));
        fn->nuf--;
        fn->slot_base++;
    }
    for (i = 0; i < fn->nuf; i++)
        frer_copies(fn, &m.frames[fn->uf[i]]);
}

static void frer_set_branches(frer_func *fn, br_vec *v)
{
    br_vec old;
    int i, j, k = 0;

    for (i = 0; i < v->n; i++) {
        int dup = 0;
        for (j = 0; j < k && !dup; j++)
            dup = branch_same(&v->b[j], &v->b[i]);
        if (dup) {
            free(v->b[i].dec);
            continue;
        }
        v->b[k++] = v->b[i];
    }
    v->n = k;
    old.b = fn->br;
    old.n = fn->nbr;
    old.cap = fn->capbr;
    bv_free(&old);
    fn->br = v->b;
    fn->nbr = v->n;
    fn->capbr = v->cap;
}

static const char *frer_reg_name(int off)
{
    switch (off) {
    case 0x110: return "FRER_STATE";
    case 0x114: return "FRER_HISTORY";
    case 0x118: return "FRER_GEN_SEQ";
    }
    return "FRER_COUNT";
}

/* Event i of function h on every branch */
static void frer_step(int h, int i)
{
    frer_func *fn = &m.func[h];
    frer_event *e = &fn->ev[i], *next = i + 1 < fn->nev ? &fn->ev[i + 1] : NULL;
    br_vec out = { NULL, 0, 0 }, tmp;
    int hold, b, k;
    long long seen = -1;

    if (e->kind == FE_FRAME) {
        frame_t *f = &m.frames[e->frame];
        if (fn->nuf == fn->capuf) {
            fn->capuf = fn->capuf ? fn->capuf * 2 : 64;
            fn->uf = (int *)realloc(fn->uf, sizeof(int) * fn->capuf);
        }
        f->frer_slot = fn->slot_base + fn->nuf;
        fn->uf[fn->nuf++] = f->id;
        for (b = 0; b < fn->nbr; b++) {
            frer_branch *x = &fn->br[b];
            if (x->ndec == x->capdec) {
                x->capdec *= 2;
                x->dec = (frer_dec *)realloc(x->dec, sizeof(frer_dec) * x->capdec);
            }
            x->dec[x->ndec].admitted = 0;
            x->dec[x->ndec].verdict = -1;
            x->dec[x->ndec].gen = -1;
            x->ndec++;
        }
    }

    /* Two operations closer than their windows may meet the pipeline in either order */
    hold = next && next->lo < e->hi &&
           !(e->kind == FE_FRAME && next->kind == FE_FRAME && e->port == next->port);

    for (b = 0; b < fn->nbr; b++) {
        const frer_branch *x = &fn->br[b];
        if (x->held >= 0) {
            tmp.b = NULL;
            tmp.n = tmp.cap = 0;
            frer_apply(fn, x, e, &tmp, &seen);
            for (k = 0; k < tmp.n; k++) {
                tmp.b[k].held = -1;
                frer_apply(fn, &tmp.b[k], &fn->ev[x->held], &out, &seen);
            }
            bv_free(&tmp);
        } else {
            frer_apply(fn, x, e, &out, &seen);
            if (hold) {
                bv_add(&out, x);
                out.b[out.n - 1].held = i;
            }
        }
    }

    if (out.n == 0 && e->kind == FE_READ) {
        fail("FRER function %d: %s %s at %lld ps reads %08x, the model expects %08llx", h,
             frer_reg_name(e->off), e->off >= 0x120 ? "counter" : "", e->hi, e->value,
             seen & 0xffffffffLL);
        bv_free(&out);
        return;
    }
    if (out.n == 0) {
        char why[128];
        bv_free(&out);
        if (e->kind == FE_FRAME)
            snprintf(why, sizeof(why), "what egress shows of frame %d from port %d (its verdict "
                     "or its number) fits no explanation", e->frame, e->port);
        else
            snprintf(why, sizeof(why), "no order of its operations explains what the ports showed");
        frer_lose(h, why);
        return;
    }
    frer_set_branches(fn, &out);
    if (fn->nbr > FRER_BRANCHES) {
        frer_lose(h, "too many explanations of its frames are open");
        return;
    }
    frer_settle(h);
}

/* Drops explanations that disagree with egress, after a copy was seen or passed over */
static void frer_prune(int h)
{
    frer_func *fn = &m.func[h];
    int b, k, n = 0;

    for (b = 0; b < fn->nbr; b++) {
        int ok = 1;
        for (k = 0; k < fn->nuf && ok; k++)
            ok = frer_agrees(&m.frames[fn->uf[k]], &fn->br[b].dec[k]);
        if (ok) {
            fn->br[n++] = fn->br[b];
        } else {
            free(fn->br[b].dec);
        }
    }
    fn->nbr = n;
    if (!n) {
        frer_lose(h, "no explanation agrees with the copies seen on egress");
        return;
    }
    frer_settle(h);
}

static void frer_observe(frame_t *f)
{
    frer_func *fn;

    if (!f->frer_stage)
        return;
    fn = &m.func[f->frer_h];
    if (fn->lost)
        return;
    if (f->frer_stage == 2) {
        if (!f->frer_told && !frer_agrees(f, &f->frer_final) && ++f->frer_told)
            fail("FRER function %d: frame %d from port %d was %s by sequence recovery, but egress "
                 "shows otherwise", f->frer_h, f->id, f->port,
                 dec_pass(&f->frer_final) ? "passed" : f->frer_final.admitted ? "discarded"
                                                                                : "not admitted");
        return;
    }
    if (f->frer_slot - fn->slot_base < fn->nuf)
        frer_prune(f->frer_h);
}

static void frer_insert(int h, const frer_event *ev)
{
    frer_func *fn = &m.func[h];
    int i;

    if (!fn->used) {
        frer_branch b;
        memset(&b, 0, sizeof(b));
        b.ctrl = 0x100;
        b.held = -1;
        b.capdec = 1;
        b.dec = (frer_dec *)malloc(sizeof(frer_dec));
        recovery_reset(&b);
        fn->br = (frer_branch *)malloc(sizeof(frer_branch));
        fn->br[0] = b;
        fn->nbr = fn->capbr = 1;
        fn->used = 1;
        m.frer_list[m.nfrer_list++] = h;
    }
    if (fn->nev == fn->capev) {
        fn->capev = fn->capev ? fn->capev * 2 : 64;
        fn->ev = (frer_event *)realloc(fn->ev, sizeof(frer_event) * fn->capev);
    }
    i = fn->nev;
    while (i > fn->done && fn->ev[i - 1].lo > ev->lo) {
        fn->ev[i] = fn->ev[i - 1];
        i--;
    }
    fn->ev[i] = *ev;
    fn->nev++;
}

/* Runs every function's operations whose turn is surely over, all of them when forced */
static void frer_run(int force)
{
    int k;

    for (k = 0; k < m.nfrer_list; k++) {
        int h = m.frer_list[k];
        frer_func *fn = &m.func[h];
        while (fn->done < fn->nev) {
            const frer_event *e = &fn->ev[fn->done];
            if (!force && !m.frer_final) {
                if (e->hi + FRER_LEAD > m.now)
                    break;
                if (m.first_unresolved < m.nframes &&
                    m.frames[m.first_unresolved].t_end < e->hi + FRER_LEAD)
                    break;
            }
            if (fn->lost) {
                fn->done++;
                continue;
            }
            frer_step(h, fn->done);
            fn->done++;
        }
    }
}

/*
 * Space left for copy c: 1 when every admission rule surely holds, from upper bounds on the
 * queue and the buffer, 0 otherwise.
 */
static int queue_room(const copy_t *c, const frame_t *f)
{
    int cls, v, q, frames = 0, cells = 0, i, p, low;
    long long used = 0, descs = 0, vals[8], n;
    ps_t t1 = c->t_ready, t2 = c->t_ready + m.end_window;

    if (!c->nvar)
        return 0;
    cls = c->var[0].cls;
    for (v = 1; v < c->nvar; v++)
        if (c->var[v].cls != cls)
            return 0;

    low = m.qhead[c->port] - 256;
    for (q = c->seq - 1; q >= 0 && q >= low; q--) {
        const copy_t *o = &m.copies[m.queue[c->port][q]];
        int same = 0;
        if (o->refused || o->frer_drop || o->state == CP_SKIPPED)
            continue;
        for (v = 0; v < o->nvar; v++)
            same |= o->var[v].cls == cls;
        if (!same)
            continue;
        if (o->state != CP_PENDING && o->t_out != PS_NEVER &&
            o->t_out + (8 + o->var[o->delivered].len) * byte_ps(c->port) < t1)
            continue;
        frames++;
        cells += cells_of(m.frames[o->frame].len);
    }
    n = tl_span(&m.class_limit[cls], t1, t2, vals, 8);
    for (i = 0; i < n; i++)
        if (cells + cells_of(f->len) > vals[i])
            return 0;
    n = tl_span(&m.frame_limit, t1, t2, vals, 8);
    for (i = 0; i < n; i++)
        if (frames >= vals[i])
            return 0;

    for (i = m.first_held; i <= f->id; i++)
        if (frame_holds_cells(&m.frames[i])) {
            int e;
            used += cells_of(m.frames[i].len);
            for (e = 0; e < NPORT; e++)
                descs += m.frames[i].copies[e] >= 0;
        }
    for (p = 0; p < NPORT; p++)
        if (is_present(p) && p != f->port)
            used += cells_of(FRAME_MAX) + 2;
    n = tl_span(&m.cell_reserve, t1, t2, vals, 8);
    for (i = 0; i < n; i++)
        if (BUF_CELLS - 1 - used < vals[i])
            return 0;
    n = tl_span(&m.desc_reserve, t1, t2, vals, 8);
    for (i = 0; i < n; i++)
        if (descs + 1 + (vals[i] & 0xfff) > NUM_DESC)
            return 0;
    return 1;
}

/* 1: a copy is surely admitted, 0: none can be, 2: either */
static int frer_admission(const frame_t *f)
{
    int e, i, cand = 0, sure = 0, maybe_lost = f->maybe_nobuf || f->maybe_disabled;

    for (i = 0; i < f->nout; i++)
        maybe_lost |= f->out[i].reason != 0;
    for (e = 0; e < NPORT; e++) {
        const copy_t *c;
        if (f->copies[e] < 0)
            continue;
        c = &m.copies[f->copies[e]];
        if (c->refused)
            continue;
        cand = 1;
        if (c->req0 && c->sure_up && !sure)
            sure = queue_room(c, f);
    }
    if (!cand)
        return 0;
    return sure && !maybe_lost ? 1 : 2;
}

/* A frame of a stream whose function is in use joins the function's operations */
static void frer_register(frame_t *f, int h)
{
    frer_event ev;
    int e;

    for (e = 0; e < NPORT; e++)
        if (f->copies[e] >= 0) {
            copy_t *c = &m.copies[f->copies[e]];
            c->frer = 1;
            c->req0 = c->required;
            c->required = 0;
        }
    f->frer_h = h;
    f->frer_stage = 1;
    f->frer_adm = frer_admission(f);
    memset(&ev, 0, sizeof(ev));
    ev.lo = f->t_end;
    ev.hi = f->t_end + m.end_window;
    ev.kind = FE_FRAME;
    ev.frame = f->id;
    ev.port = f->port;
    frer_insert(h, &ev);
}

/* Numbers a generation function may give a frame made now: -1 none, -2 some number */
static int gen_choices(const frame_t *f, int h, int *g)
{
    frer_func *fn = &m.func[h];
    int n = 0, mode = (int)(fn->cfg[0] & 3);

    if (h < 0 || !fn->used || rtag_seq(f) >= 0) {
        g[0] = -1;
        return 1;
    }
    g[n++] = mode == 1 ? -2 : -1;
    if (fn->ctrl_t != PS_NEVER && fn->ctrl_t > f->t_end - m.end_window - FRER_LEAD)
        g[n++] = mode == 1 ? -1 : -2;
    return n;
}

static void frer_write(int off, unsigned v, ps_t t)
{
    int h = (int)m.frer_select;
    frer_func *fn = &m.func[h];
    frer_event ev;

    if (off == 0x000) {
        m.frer_select = v & 0x7f;
        return;
    }
    if (off == 0x004) {
        tl_set(&m.rtag_ports, t, v & 0x0fffffff);
        return;
    }
    if (off >= 0x010 && off < 0x020) {
        int i;
        for (i = 0; i < 32; i++)
            if ((v >> i) & 1)
                m.func[(off - 0x010) / 4 * 32 + i].lat_clear = t;
        return;
    }

    switch (off) {
    case 0x100:
        fn->cfg[0] = ctrl_clamp(v);
        fn->lat_resets_before = latent_resets(h, t);
        fn->ctrl_t = t;
        fn->lat_ctrl = fn->cfg[0];
        fn->lat_period = fn->cfg[3];
        fn->lat_loose = 0;
        if ((v & 3) == 1 || (v & 3) == 2)
            fn->active = 1;
        break;
    case 0x104: fn->cfg[1] = v & 0xffff; break;
    case 0x108:
        if ((v & 0xffff) != fn->cfg[2])
            fn->lat_loose = 1;
        fn->cfg[2] = v & 0xffff;
        break;
    case 0x10c:
        if (v != fn->cfg[3])
            fn->lat_loose = 1;
        fn->cfg[3] = v;
        break;
    case 0x11c:
        if (v & 2) {
            fn->cnt_clear = t;
            fn->lat_resets_before.lo = fn->lat_resets_before.hi = 0;
        }
        break;
    }
    memset(&ev, 0, sizeof(ev));
    ev.lo = t - FRER_LEAD;
    ev.hi = t;
    ev.kind = FE_WRITE;
    ev.frame = -1;
    ev.port = -1;
    ev.off = off;
    ev.value = v;
    frer_insert(h, &ev);
}

/* Latent error tests and resets run on the ticks counted from the last FRER_CTRL write */
static int latent_on(const frer_func *fn)
{
    return fn->ctrl_t != PS_NEVER && (fn->lat_ctrl & 3) == 2 && ((fn->lat_ctrl >> 6) & 1) &&
           ((fn->lat_ctrl >> 16) & 7) >= 2;
}

/* Latent error resets since the last counter clear, up to t */
static range latent_resets(int h, ps_t t)
{
    const frer_func *fn = &m.func[h];
    range r = fn->lat_resets_before;
    long long period = (fn->lat_period >> 16) & 0xffff, k;

    if (!latent_on(fn) || !period)
        return r;
    for (k = 1;; k++) {
        ps_t first = fn->ctrl_t + (k * period - 1) * PS_MS - TICK_SLACK;
        ps_t last = fn->ctrl_t + k * period * PS_MS + TICK_SLACK;
        if (first >= t)
            break;
        if (last <= fn->cnt_clear)
            continue;
        r.hi++;
        if (last <= t && first > fn->cnt_clear)
            r.lo++;
    }
    return r;
}

/*
 * Whether some latent error test of function h found an error after t_clear and by t: *set when
 * surely, *maybe when possibly. Operations not yet run count as either contribution.
 */
static void latent_found(int h, ps_t t_clear, ps_t t, int *set, int *maybe)
{
    frer_func *fn = &m.func[h];
    long long tp = fn->lat_period & 0xffff, rp = (fn->lat_period >> 16) & 0xffff, j;
    long long limit = (long long)(fn->cfg[2] & 0xffff);
    int paths = (int)((fn->lat_ctrl >> 16) & 7), b, all_set = fn->nbr > 0, any_maybe = 0;

    *set = 0;
    *maybe = 0;
    if (!latent_on(fn) || !tp)
        return;
    if (fn->lost || fn->lat_loose) {
        *maybe = 1;
        return;
    }
    for (b = 0; b < fn->nbr; b++) {
        int bset = 0, bmaybe = 0;
        for (j = 1;; j++) {
            long long n = j * tp, r = rp ? rp * ((n - 1) / rp) : 0;
            ps_t test_first = fn->ctrl_t + (n - 1) * PS_MS - TICK_SLACK;
            ps_t test_last = fn->ctrl_t + n * PS_MS + TICK_SLACK;
            ps_t reset_first = r ? fn->ctrl_t + (r - 1) * PS_MS - TICK_SLACK : fn->ctrl_t;
            ps_t reset_last = r ? fn->ctrl_t + r * PS_MS + TICK_SLACK : fn->ctrl_t;
            long long s = 0, pos = 0, neg = 0, lo, hi, min_abs, max_abs;
            const frer_lat *x;
            int i;
            if (test_first >= t)
                break;
            if (test_last <= t_clear)
                continue;
            for (x = fn->br[b].lat; x; x = x->prev) {
                int after_sure = x->lo > reset_last, after_maybe = x->hi > reset_first;
                int before_sure = x->hi <= test_first, before_maybe = x->lo <= test_last;
                if (x->hi < reset_first - 2 * m.end_window)
                    break;
                if (after_sure && before_sure)
                    s += x->contrib;
                else if (after_maybe && before_maybe)
                    *(x->contrib > 0 ? &pos : &neg) += x->contrib;
            }
            for (i = fn->done; i < fn->nev; i++)
                if (fn->ev[i].kind == FE_FRAME && fn->ev[i].hi > reset_first &&
                    fn->ev[i].lo <= test_last) {
                    pos += paths - 1;
                    neg -= 1;
                }
            lo = s + neg;
            hi = s + pos;
            min_abs = lo > 0 ? lo : hi < 0 ? -hi : 0;
            max_abs = -lo > hi ? -lo : hi;
            if (max_abs > limit)
                bmaybe = 1;
            if (min_abs > limit && test_last <= t && test_first > t_clear)
                bset = 1;
        }
        all_set &= bset;
        any_maybe |= bmaybe || bset;
    }
    *set = all_set;
    *maybe = any_maybe;
}

/* FRER_LATENT_FOUND interrupt status bit 11 since its last clear */
static unsigned irq11_expect(ps_t t, unsigned *mask)
{
    int k, set = 0, maybe = 0;

    for (k = 0; k < m.nfrer_list; k++) {
        int s, mb;
        latent_found(m.frer_list[k], m.irq11_clear, t, &s, &mb);
        set |= s;
        maybe |= mb;
    }
    *mask = set || !maybe ? 0x800 : 0;
    return set ? 0x800 : 0;
}

static int frer_kind(int off)
{
    if (off == 0x000 || off == 0x004 || (off >= 0x100 && off <= 0x10c) || off == 0x118)
        return REG_RW;
    if (off >= 0x010 && off < 0x020)
        return REG_W1C;
    if (off == 0x110 || off == 0x114 || (off >= 0x120 && off < 0x140))
        return REG_RO;
    if (off == 0x11c)
        return REG_WO;
    return REG_NONE;
}

static int sid_kind(int off)
{
    if (off >= 0x800 || (off & 0xc) == 0xc)
        return REG_NONE;
    return REG_RW;
}

static void sid_write(int off, unsigned v, ps_t t)
{
    int e = off / 16;

    m.sid_written = 1;
    switch (off & 0xc) {
    case 0x0: tl_set(&m.sid_lo[e], t, v); break;
    case 0x4: tl_set(&m.sid_hi[e], t, v & 0x0fffffff); break;
    case 0x8: tl_set(&m.sid_ctrl[e], t, v & 0x7f03); break;
    }
}

static unsigned sid_read(int off)
{
    int e = off / 16;

    switch (off & 0xc) {
    case 0x0: return (unsigned)tl_now(&m.sid_lo[e]);
    case 0x4: return (unsigned)tl_now(&m.sid_hi[e]);
    }
    return (unsigned)tl_now(&m.sid_ctrl[e]);
}

/* A read of region 12: compared now where the value is known, else queued in order */
static unsigned frer_read(int off, unsigned v, ps_t t, unsigned *mask)
{
    int h = (int)m.frer_select, i;
    frer_func *fn = &m.func[h];

    *mask = ~0u;
    switch (off) {
    case 0x000: return m.frer_select;
    case 0x004: return (unsigned)tl_now(&m.rtag_ports);
    case 0x100: return fn->cfg[0];
    case 0x104: return fn->cfg[1];
    case 0x108: return fn->cfg[2];
    case 0x10c: return fn->cfg[3];
    }
    if (off >= 0x010 && off < 0x020) {
        unsigned want = 0;
        *mask = 0;
        for (i = 0; i < 32; i++) {
            int g = (off - 0x010) / 4 * 32 + i, set = 0, maybe = 0;
            if (m.func[g].used)
                latent_found(g, m.func[g].lat_clear, t, &set, &maybe);
            if (set || !maybe)
                *mask |= 1u << i;
            if (set)
                want |= 1u << i;
        }
        return want;
    }
    if (off == 0x13c) {
        range r = latent_resets(h, t);
        *mask = 0;
        if (v < (r.lo & 0xffffffffLL) || v > r.hi)
            fail("FRER function %d: LATENT_RESETS reads %u at %lld ps, the model expects %lld..%lld",
                 h, v, t, r.lo, r.hi);
        return 0;
    }

    /* State and counters depend on the order of operations */
    *mask = 0;
    if (!fn->used) {
        *mask = ~0u;
        return off == 0x110 ? 0x1ffff : 0;
    }
    {
        frer_event ev;
        memset(&ev, 0, sizeof(ev));
        ev.lo = t - FRER_LEAD;
        ev.hi = t;
        ev.kind = FE_READ;
        ev.frame = -1;
        ev.port = -1;
        ev.off = off;
        ev.value = v;
        frer_insert(h, &ev);
        frer_run(0);
    }
    return 0;
}

/* Drops of FRER frames from port p with reason r still open between explanations */
static range frer_drop_open(int p, int r)
{
    range out = { 0, 0 };
    int k, b, i;

    for (k = 0; k < m.nfrer_list; k++) {
        const frer_func *fn = &m.func[m.frer_list[k]];
        long long lo = -1, hi = 0;
        if (fn->lost) {
            out.hi = LLONG_MAX / 4;
            continue;
        }
        for (b = 0; b < fn->nbr; b++) {
            long long n = 0;
            for (i = 0; i < fn->nuf; i++) {
                const frer_dec *d = &fn->br[b].dec[i];
                if (m.frames[fn->uf[i]].port == p && d->admitted && d->verdict >= 0 &&
                    ((r == RSN_FRER_DUP && d->verdict == FV_DUP) ||
                     (r == RSN_FRER_ROGUE && d->verdict == FV_ROGUE)))
                    n++;
            }
            if (lo < 0 || n < lo)
                lo = n;
            if (n > hi)
                hi = n;
        }
        out.lo += lo < 0 ? 0 : lo;
        out.hi += hi;
    }
    return out;
}

/* After traffic: every operation runs, and copies not seen by now never left */
static void frer_finish(void)
{
    int k;

    if (m.frer_final)
        return;
    resolve_due(2);
    frer_run(1);
    m.frer_final = 1;
    for (k = 0; k < m.nfrer_list; k++) {
        int h = m.frer_list[k], i;
        frer_func *fn = &m.func[h];
        if (fn->lost)
            continue;
        frer_prune(h);
        for (i = 0; i < m.nframes; i++)
            if (m.frames[i].frer_stage == 2 && m.frames[i].frer_h == h)
                frer_observe(&m.frames[i]);
    }
}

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
        case 0x00: case 0x04: case 0x08: case 0x14: case 0x1c: return REG_RW;
        case 0x0c: case 0x18: return REG_RO;
        case 0x10: return REG_WO;
        }
        return REG_NONE;
    case 2:
        if (off / 0x100 >= NPORT)
            return REG_NONE;
        /* counter numbers 20 to 31 and 55 to 63 are not mapped */
        if (((off & 0xff) / 4 >= 20 && (off & 0xff) / 4 < 32) || (off & 0xff) / 4 >= 55)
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
        if (off >= 0x800 && off < 0x800 + 4 * NPORT * NCLASS)
            return REG_RW;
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
    case 8:
        return sched_kind(off);
    case 9:
        return ts_kind(off);
    case 10:
        return sid_kind(off);
    case 11:
        return qci_kind(off);
    case 12:
        return frer_kind(off);
    }
    return REG_NONE;
}

/* Gate engine registers and list changes */

enum {
    GR_CMD = 0x00, GR_STATUS = 0x04, GR_BASE_HI = 0x08, GR_BASE_LO = 0x0c, GR_BASE_NS = 0x10,
    GR_CYCLE = 0x14, GR_EXT = 0x18, GR_LEN = 0x1c, GR_INDEX = 0x20, GR_GATES = 0x24,
    GR_INTERVAL = 0x28, GR_LIST_CMD = 0x2c, GR_ERRORS = 0x30, GR_CHANGE_HI = 0x34,
    GR_CHANGE_LO = 0x38, GR_CHANGE_NS = 0x3c, GR_OPER_HI = 0x40, GR_OPER_LO = 0x44,
    GR_OPER_NS = 0x48, GR_OPER_CYCLE = 0x4c, GR_OPER_EXT = 0x50, GR_OPER_LEN = 0x54,
    GR_CBS_ENABLE = 0x58
};

static int sched_kind(int off)
{
    if (off >= 0xf00)
        return REG_NONE;
    off &= 0xff;
    if (off == GR_CMD || off == GR_LIST_CMD)
        return REG_WO;
    if (off == GR_STATUS || (off >= GR_ERRORS && off <= GR_OPER_LEN) || (off >= 0x60 && off < 0x80))
        return REG_RO;
    if ((off >= GR_BASE_HI && off <= GR_INTERVAL) || off == GR_CBS_ENABLE || off >= 0x80)
        return REG_RW;
    return REG_NONE;
}

/* A change is pending at t: 0 no, 1 yes, 2 at an edge */
static int sched_pending(int p, ps_t t)
{
    const sched_port *s = &m.sched[p];
    int i, yes = 0, edge = 0;

    for (i = 0; i < s->nrun; i++) {
        const gate_run *r = &s->run[i];
        ps_t end = r->t_start < r->t_drop ? r->t_start : r->t_drop;
        if (r->all_open || (r->never && !r->maybe))
            continue;
        if (r->t_accept <= t && t < end) {
            if (t >= end - GATE_LAG_HI || r->maybe)
                edge = 1;
            else
                yes = 1;
        } else if (t >= end && t < end + GATE_LAG_HI) {
            edge = 1;
        }
    }
    return yes ? 1 : edge ? 2 : 0;
}

/* The register view follows the swaps that have happened by t */
static void sched_sync(int p, ps_t t)
{
    sched_port *s = &m.sched[p];
    int e;

    while (s->swapped < s->nrun) {
        gate_run *r = &s->run[s->swapped];
        if (r->t_start > t)
            break;
        s->swapped++;
        if (r->all_open || r->never)
            continue;
        for (e = 0; e < NENTRY; e++) {
            unsigned char op = s->oper_op[e], g = s->oper_gates[e];
            unsigned iv = s->oper_ivl[e];
            s->oper_op[e] = r->op[e];
            s->oper_gates[e] = r->gates[e];
            s->oper_ivl[e] = (unsigned)r->ivl[e];
            s->admin_op[e] = op;
            s->admin_gates[e] = g;
            s->admin_ivl[e] = iv;
        }
        memcpy(s->oper_regs, r->regs, sizeof(s->oper_regs));
    }
}

/* Every set or offset of the PTP time stops every list */
static void sched_stop_all(ps_t t)
{
    int p, i;

    for (p = 0; p < NPORT; p++) {
        sched_port *s = &m.sched[p];
        gate_run *r;
        if (!s->nrun)
            continue;
        for (i = 0; i < s->nrun; i++)
            if (!s->run[i].never && s->run[i].t_start > t) {
                s->run[i].t_drop = t;
                s->run[i].never = 1;
            }
        for (i = s->nrun - 1; i >= 0; i--)
            if (!s->run[i].never) {
                s->run[i].t_end = t;
                break;
            }
        r = run_new(p);
        r->all_open = 1;
        r->t_accept = r->t_start = t;
        r->epoch = m.ptp_epoch;
        note("port %d: list stopped by a PTP step at %lld ps", p, t);
    }
}

/* ConfigChange: check the admin list and base time, then accept or refuse the change */
static void sched_change(int p, ps_t t)
{
    sched_port *s = &m.sched[p];
    long long len = s->reg[GR_LEN / 4] & 0x7f, cycle = s->reg[GR_CYCLE / 4] & 0x3fffffff;
    long long sec = ((long long)(s->reg[GR_BASE_HI / 4] & 0xffff) << 32) | s->reg[GR_BASE_LO / 4];
    long long ns = s->reg[GR_BASE_NS / 4] & 0x3fffffff;
    long double base = (long double)sec * NS_PER_SEC + ns, x;
    int bad = len < 1 || len > NENTRY || cycle < GATE_MIN_NS || cycle > GATE_MAX_NS ||
              ns >= NS_PER_SEC, e, epoch, verdict;
    gate_run *r;

    for (e = 0; e < len && e < NENTRY && !bad; e++)
        bad = s->admin_op[e] == 3 || s->admin_ivl[e] < GATE_MIN_NS ||
              s->admin_ivl[e] > GATE_MAX_NS;
    if (bad) {
        s->errors.lo++;
        s->errors.hi++;
        note("port %d: list change refused for its contents at %lld ps", p, t);
        return;
    }

    /* Not in the future: accepted from 2 us ahead, refused under 1 us, either between */
    x = ptp_at(t, &epoch);
    if (x < 0) {
        verdict = 2;
    } else if (base - x >= 2000.0L + (long double)PTP_SLACK / 1000) {
        verdict = 1;
    } else if (base - (x - 600.0L) < 1000.0L - (long double)PTP_SLACK / 1000) {
        verdict = 0;
    } else {
        verdict = 2;
    }
    if (verdict == 0) {
        s->errors.lo++;
        s->errors.hi++;
        note("port %d: base time %.0Lf refused at PTP %.0Lf", p, base, x);
        return;
    }
    if (verdict == 2) {
        s->errors.hi++;
        s->loose = 1;
        note("port %d: base time %.0Lf within the refusal window, gates no longer predicted", p,
             base);
    }

    r = run_new(p);
    r->maybe = verdict == 2;
    r->base = base;
    r->cycle = cycle;
    r->len = (int)len;
    for (e = 0; e < NENTRY; e++) {
        r->op[e] = s->admin_op[e];
        r->gates[e] = s->admin_gates[e];
        r->ivl[e] = s->admin_ivl[e];
    }
    r->regs[0] = s->reg[GR_BASE_HI / 4] & 0xffff;
    r->regs[1] = s->reg[GR_BASE_LO / 4];
    r->regs[2] = (unsigned)ns;
    r->regs[3] = (unsigned)cycle;
    r->regs[4] = s->reg[GR_EXT / 4] & 0x3fffffff;
    r->regs[5] = (unsigned)len;
    r->epoch = epoch;
    r->t_accept = t;
    r->t_start = x < 0 ? PS_NEVER_END : ptp_sim_of(base, epoch);
    if (r->t_start == PS_NEVER)
        r->t_start = PS_NEVER_END;
    s->change_regs[0] = r->regs[0];
    s->change_regs[1] = r->regs[1];
    s->change_regs[2] = r->regs[2];

    /* The old list runs its whole cycles up to the base time, then holds */
    if (s->nrun >= 2) {
        int i;
        for (i = s->nrun - 2; i >= 0 && (s->run[i].never || s->run[i].t_start > t); i--)
            ;
        if (i >= 0) {
            gate_run *o = &s->run[i];
            o->t_end = r->t_start;
            if (!o->all_open && x >= 0) {
                long double k = lfloor((base - o->base) / o->cycle);
                long double f = o->base + k * o->cycle;
                o->freeze = f > x && f < base ? f : -1;
            }
        }
    }
    note("port %d: list change accepted at %lld ps, base %.0Lf starts at %lld ps", p, t, base,
         r->t_start);
}

/* Expected pslverr of a write: 0 no, 1 yes, 2 either */
static int sched_write_err(int p, int off, unsigned v, ps_t t)
{
    int pend;

    if (!is_present(p))
        return 0;
    pend = sched_pending(p, t);
    if (off == GR_CMD || (off >= GR_BASE_HI && off <= GR_LEN) ||
        (off == GR_LIST_CMD && (v & 3) == 2)) {
        if (off == GR_LIST_CMD && (m.sched[p].reg[GR_INDEX / 4] & 0x100))
            return 1;
        return pend;
    }
    if (off >= GR_INDEX && off <= GR_LIST_CMD)
        return pend ? 2 : 0;
    return 0;
}

static void sched_write(int p, int off, unsigned v, ps_t t)
{
    sched_port *s = &m.sched[p];
    int idx, c;

    if (!is_present(p))
        return;
    sched_sync(p, t);
    idx = s->reg[GR_INDEX / 4] & 0x3f;
    switch (off) {
    case GR_CMD:
        if (v & 1)
            sched_change(p, t);
        return;
    case GR_BASE_HI: s->reg[off / 4] = v & 0xffff; return;
    case GR_BASE_LO: s->reg[off / 4] = v; return;
    case GR_BASE_NS: case GR_CYCLE: case GR_EXT: case GR_INTERVAL:
        s->reg[off / 4] = v & 0x3fffffff;
        return;
    case GR_LEN: s->reg[off / 4] = v & 0x7f; return;
    case GR_INDEX: s->reg[off / 4] = v & 0x13f; return;
    case GR_GATES: s->reg[off / 4] = v & 0x300ff; return;
    case GR_LIST_CMD:
        if ((v & 3) == 1) {
            int oper = (s->reg[GR_INDEX / 4] >> 8) & 1;
            s->reg[GR_GATES / 4] = (oper ? s->oper_gates[idx] : s->admin_gates[idx]) |
                                   ((unsigned)(oper ? s->oper_op[idx] : s->admin_op[idx]) << 16);
            s->reg[GR_INTERVAL / 4] = oper ? s->oper_ivl[idx] : s->admin_ivl[idx];
            s->list_known = !(oper && sched_pending(p, t) == 2);
        } else if ((v & 3) == 2) {
            s->admin_gates[idx] = s->reg[GR_GATES / 4] & 0xff;
            s->admin_op[idx] = (s->reg[GR_GATES / 4] >> 16) & 3;
            s->admin_ivl[idx] = s->reg[GR_INTERVAL / 4];
        }
        return;
    case GR_CBS_ENABLE:
        tl_set(&s->cbs_enable, t, v & 0xff);
        return;
    }
    if (off >= 0x80) {
        c = (off - 0x80) / 16;
        switch (off & 0xc) {
        case 0x0: tl_set(&s->cbs_idle[c], t, v & 0xfffffff); break;
        case 0x4: tl_set(&s->cbs_send[c], t, v & 0xfffffff); break;
        case 0x8: tl_set(&s->cbs_hi[c], t, v & 0xfffff); break;
        case 0xc: tl_set(&s->cbs_lo[c], t, v & 0xfffff); break;
        }
    }
}

/* Expected read value and the bits the model predicts */
static unsigned sched_read(int p, int off, ps_t t, unsigned value, unsigned *mask)
{
    sched_port *s = &m.sched[p];
    unsigned want = 0;
    int c;

    *mask = ~0u;
    if (!is_present(p))
        return 0;
    sched_sync(p, t);
    switch (off) {
    case GR_STATUS: {
        int pend = sched_pending(p, t), e1, e2, g1, g2, h;
        ps_t lag = state_lag(p, t);
        const gate_run *r1 = run_at(p, t - GATE_LAG_LO), *r2 = run_at(p, t - lag);
        *mask = 0;
        if (sched_loose(p))
            return 0;
        if (pend != 2) {
            *mask |= 1;
            want |= (unsigned)pend;
        }
        if ((r1 && !r1->all_open) == (r2 && !r2->all_open)) {
            *mask |= 2;
            want |= r1 && !r1->all_open ? 2 : 0;
        }
        h = mm_hold_at(p, t);
        if (h != 2) {
            *mask |= 4;
            want |= (unsigned)h << 2;
        }
        {
            int op;
            g1 = run_gates(r1, ptp_at(t - GATE_LAG_LO, NULL), &e1, &op);
            g2 = run_gates(r2, ptp_at(t - lag, NULL), &e2, &op);
        }
        if (g1 == g2) {
            *mask |= 0xff00;
            want |= (unsigned)g1 << 8;
        }
        if (e1 == e2) {
            *mask |= 0x3f0000;
            want |= (unsigned)e1 << 16;
        }
        return want;
    }
    case GR_BASE_HI: case GR_BASE_LO: case GR_BASE_NS: case GR_CYCLE: case GR_EXT: case GR_LEN:
    case GR_INDEX: case GR_GATES: case GR_INTERVAL:
        if ((off == GR_GATES || off == GR_INTERVAL) && !s->list_known)
            *mask = 0;
        return s->reg[off / 4];
    case GR_ERRORS:
        if (s->errors.lo != s->errors.hi || sched_pending(p, t) == 2)
            *mask = 0;
        return (unsigned)s->errors.lo;
    case GR_CHANGE_HI: case GR_CHANGE_LO: case GR_CHANGE_NS:
        if (s->loose)
            *mask = 0;
        return s->change_regs[(off - GR_CHANGE_HI) / 4];
    case GR_OPER_HI: case GR_OPER_LO: case GR_OPER_NS: case GR_OPER_CYCLE: case GR_OPER_EXT:
    case GR_OPER_LEN:
        if (s->loose || sched_pending(p, t) == 2)
            *mask = 0;
        return s->oper_regs[(off - GR_OPER_HI) / 4];
    case GR_CBS_ENABLE:
        return (unsigned)tl_now(&s->cbs_enable);
    }
    if (off >= 0x60 && off < 0x80) {
        long double lo, hi, got;
        c = (off - 0x60) / 4;
        *mask = 0;

        /* A frame within its header window has no copies yet, and its queue would look empty */
        resolve_due(2);
        if (credit_at(p, c, t, &lo, &hi))
            lo -= credit_unseen(p, c, t);
        if (lo < -(long double)tl_at(&s->cbs_lo[c], t) - 1.0L)
            lo = -(long double)tl_at(&s->cbs_lo[c], t) - 1.0L;
        got = (long double)(int)value / 4096.0L;
        if (got < lo - 1.5L || got > hi + 1.5L) {
            printf("icn_model: port %d class %d credit %.1Lf bits at %lld ps, bounds %.1Lf to "
                   "%.1Lf\n", p, c, got, t, lo, hi);
            *mask = ~0u;
            return (unsigned)(int)(lo * 4096.0L);
        }
        return value;
    }
    if (off >= 0x80) {
        c = (off - 0x80) / 16;
        switch (off & 0xc) {
        case 0x0: return (unsigned)tl_now(&s->cbs_idle[c]);
        case 0x4: return (unsigned)tl_now(&s->cbs_send[c]);
        case 0x8: return (unsigned)tl_now(&s->cbs_hi[c]);
        default: return (unsigned)tl_now(&s->cbs_lo[c]);
        }
    }
    return 0;
}

/* ------------------------------------------------------------------------------------------ */
/* Timestamps                                                                                 */
/* ------------------------------------------------------------------------------------------ */

#define TS_FIFO      16
#define TS_TRACK     4

/*
 * Timestamp point of a burst: the receive or transmit clock edge that samples the last nibble
 * of its delimiter on the MII, or its only byte on the GMII. t_start is the edge of the first
 * preamble nibble or byte.
 */
static ps_t ts_point(int p, ps_t t_start, int pre)
{
    return p < TRUNK_BASE ? t_start + (2 * pre + 1) * (SPUR_BYTE_PS / 2)
                          : t_start + pre * TRUNK_BYTE_PS;
}

/* PHY latency in ps from a register value in 2^-16 ns */
static ps_t lat_ps(long long v)
{
    return (ps_t)(((unsigned long long)v & 0xffffffffULL) * 1000ULL / 65536ULL);
}

/*
 * Range of the timestamp, in whole PTP nanoseconds, of a point with the latency in force 1 us
 * before it added (sign 1) or taken away (sign -1). A timestamp is within one core cycle of the
 * exact value, and the model follows a bus without its fraction, so 1 ns more. A PTP step near
 * the point, or a latency write within 1 us before it, allows both values.
 */
static int ts_range(int p, ps_t point, const timeline *lat, int sign, long double *lo,
                    long double *hi)
{
    ps_t win = p < TRUNK_BASE ? 500 * 1000 : 50 * 1000;
    long long lats[8];
    int nl = tl_span(lat, point - PS_US - 2 * CORE_PS, point, lats, 8), i, e1, e2;
    long double x[2];

    x[0] = ptp_at(point, &e1);
    x[1] = ptp_at(point - win, &e2);
    if (x[0] < 0)
        return 0;
    if (e1 == e2 || x[1] < 0)
        x[1] = x[0];
    else
        x[1] += (long double)win / 1000.0L;
    *lo = 1e30L;
    *hi = -1e30L;
    for (i = 0; i < nl; i++) {
        long double l = sign * (long double)lat_ps(lats[i]) / 1000.0L;
        int k;
        for (k = 0; k < 2; k++) {
            if (x[k] + l - 4.0L < *lo)
                *lo = x[k] + l - 4.0L;
            if (x[k] + l + 4.0L > *hi)
                *hi = x[k] + l + 4.0L;
        }
    }
    return 1;
}

/* Timestamp of a received frame as the host port reads it back */
static int ts_rx_check(const frame_t *f, ps_t t)
{
    long double lo, hi, got;
    unsigned ns = m.hrx_ts[2];

    if (!m.hrx_ts_read || f->port >= HOST || f->t_point == PS_NEVER)
        return ICN_OK;
    m.hrx_ts_read = 0;
    if (!(ns & 0x80000000u)) {
        fail("host rx at %lld ps: HOST_RX_TS_NS valid bit clear for frame %d", t, f->id);
        return ICN_ERR;
    }
    if (!ts_range(f->port, f->t_point, &m.rx_lat[f->port], -1, &lo, &hi))
        return ICN_OK;
    got = ((long double)(((long long)(m.hrx_ts[0] & 0xffff) << 32) | m.hrx_ts[1])) * NS_PER_SEC +
          (ns & 0x3fffffff);
    if ((ns & 0x3fffffff) >= NS_PER_SEC || got < lo || got > hi) {
        fail("host rx at %lld ps: frame %d timestamp %.0Lf ns, expected %.0Lf to %.0Lf", t, f->id,
             got, lo, hi);
        return ICN_ERR;
    }
    return ICN_OK;
}

static int ts_following(const frame_t *f);

/* Requesting frames followed at once: a fifth takes the place of the oldest */
static void ts_track(frame_t *f)
{
    int i, oldest = -1;

    f->ts_tag = m.ts_next;
    m.ts_next = (m.ts_next + 1) & 0xff;
    for (i = 0; i < TS_TRACK; i++)
        if (m.ts_tracked[i] < 0 || !ts_following(&m.frames[m.ts_tracked[i]]))
            break;
    if (i == TS_TRACK) {
        for (i = 0; i < TS_TRACK; i++)
            if (oldest < 0 || m.ts_tracked[i] < m.ts_tracked[oldest])
                oldest = i;
        m.frames[m.ts_tracked[oldest]].ts_req = 0;
        i = oldest;
    }
    m.ts_tracked[i] = f->id;
    f->ts_req = 1;
}

/* Whether a requesting frame still has a copy that may be sent */
static int ts_following(const frame_t *f)
{
    int e;

    if (!f->ts_req)
        return 0;
    for (e = 0; e < HOST; e++)
        if (f->copies[e] >= 0 && m.copies[f->copies[e]].state == CP_PENDING)
            return 1;
    return 0;
}

/* An entry for a copy of a requesting frame whose delimiter the PHY sampled at point */
static void ts_tx_entry(const frame_t *f, int port, ps_t point)
{
    ts_entry *e;
    int i;

    if (!f->host || !f->ts_req || port >= HOST)
        return;
    if (m.nts - m.ts_popped >= TS_FIFO) {
        if (m.ts_lost < 255)
            m.ts_lost++;
        return;
    }
    if (m.nts == m.capts) {
        m.capts = m.capts ? m.capts * 2 : 32;
        m.ts = (ts_entry *)realloc(m.ts, sizeof(ts_entry) * m.capts);
    }
    e = &m.ts[m.nts++];
    e->t_add = point;
    e->port = port;
    e->tag = f->ts_tag;
    e->known = ts_range(port, point, &m.tx_lat[port], 1, &e->lo, &e->hi);

    /* Copies end out of order on ports of different speeds, entries follow their points */
    for (i = m.nts - 1; i > m.ts_popped && m.ts[i - 1].t_add > m.ts[i].t_add; i--) {
        ts_entry tmp = m.ts[i];
        m.ts[i] = m.ts[i - 1];
        m.ts[i - 1] = tmp;
    }
}

/* The transmit FIFO is known at t when no copy of a followed frame may be on the wire */
static int ts_fifo_known(ps_t t)
{
    int i;

    if (m.ts_loose)
        return 0;
    for (i = 0; i < TS_TRACK; i++) {
        const frame_t *f = m.ts_tracked[i] >= 0 ? &m.frames[m.ts_tracked[i]] : NULL;
        int e;
        if (!f || !f->ts_req)
            continue;
        for (e = 0; e < HOST; e++) {
            const copy_t *c = f->copies[e] >= 0 ? &m.copies[f->copies[e]] : NULL;
            if (c && c->state == CP_PENDING && c->t_ready <= t)
                return 0;
        }
    }
    for (i = m.ts_popped; i < m.nts; i++)
        if (m.ts[i].t_add + PS_US / 10 > t && m.ts[i].t_add <= t)
            return 0;
    return 1;
}

/*
 * Entries whose points lie within 0.1 us of each other may be added in either order, so any
 * entry up to 0.1 us after the earliest left can be at the head. Returns the last such index.
 */
static int ts_head_last(void)
{
    int k = m.ts_popped;

    while (k + 1 < m.nts && m.ts[k + 1].t_add <= m.ts[m.ts_popped].t_add + PS_US / 10 + CORE_PS)
        k++;
    return k;
}

/*
 * The head as HOST_TX_TS_INFO shows it: the candidate of that port and tag whose range holds
 * the nanoseconds read just before, moved to the front. The head stays when none matches.
 */
static void ts_head_pick(unsigned info)
{
    int k, last = ts_head_last();

    for (k = m.ts_popped; k <= last; k++) {
        ts_entry e = m.ts[k];
        if (e.port != (int)(info & 0xf) || e.tag != (int)((info >> 8) & 0xff))
            continue;
        if (m.hts_read && e.known && (m.hts_got < e.lo || m.hts_got > e.hi))
            continue;
        for (; k > m.ts_popped; k--)
            m.ts[k] = m.ts[k - 1];
        m.ts[m.ts_popped] = e;
        break;
    }
    m.hts_read = 0;
}

/* TX_TS status: set as an entry is added, up to 0.1 us after its point, until cleared */
static unsigned irq10_expect(ps_t t, unsigned *mask)
{
    int k, sure = 0, maybe = 0;

    *mask = 0;
    if (m.ts_loose)
        return 0;
    for (k = m.nts - 1; k >= 0; k--) {
        ps_t a = m.ts[k].t_add, b = a + PS_US / 10 + CORE_PS;
        if (b <= m.irq10_clear)
            continue;
        if (a <= t)
            maybe = 1;
        if (b <= t && (m.irq10_clear == PS_NEVER || a > m.irq10_clear + CORE_PS))
            sure = 1;
    }
    if (sure || !maybe) {
        *mask = 1u << 10;
        return (unsigned)sure << 10;
    }
    return 0;
}

static int ts_kind(int off)
{
    if (off <= 0x008 || (off >= 0x010 && off <= 0x020) || off == 0x028)
        return off == 0x00c ? REG_NONE : REG_RO;
    if (off == 0x024)
        return REG_WO;
    if (off >= 0x100 && off < 0x170)
        return REG_RW;
    return REG_NONE;
}

static void ts_write(int off, unsigned v, ps_t t)
{
    int p;

    if (off == 0x024) {
        m.hts_read = 0;
        if (v & 1) {
            if (!ts_fifo_known(t))
                m.ts_loose = 1;
            else if (m.ts_popped < m.nts)
                m.ts_popped++;
        }
        if (v & 2)
            m.ts_lost = 0;
        return;
    }
    p = (off - 0x100) / 8;
    if (!is_present(p))
        return;
    tl_set(off & 4 ? &m.tx_lat[p] : &m.rx_lat[p], t, v);
}

static unsigned ts_read(int off, unsigned v, ps_t t, unsigned *mask)
{
    const ts_entry *h;
    int p, n;

    *mask = ~0u;
    if (off <= 0x008) {
        /* Checked with the frame it belongs to when the host extracts it */
        m.hrx_ts[off / 4] = v;
        m.hrx_ts_read |= off == 0x008;
        *mask = 0;
        return 0;
    }
    if (off == 0x028)
        return (unsigned)m.ts_next;
    if (off >= 0x100) {
        p = (off - 0x100) / 8;
        if (!is_present(p))
            return 0;
        return (unsigned)tl_now(off & 4 ? &m.tx_lat[p] : &m.rx_lat[p]);
    }
    if (!ts_fifo_known(t)) {
        *mask = 0;
        return 0;
    }
    n = m.nts - m.ts_popped;
    h = n ? &m.ts[m.ts_popped] : NULL;
    switch (off) {
    case 0x010:
        return (n ? 1u : 0) | ((unsigned)n << 8) | ((unsigned)m.ts_lost << 16);
    case 0x014:
    case 0x018:
    case 0x01c:
        if (!h)
            return 0;
        *mask = 0;
        m.hts[(off - 0x014) / 4] = v;
        if (off == 0x01c) {
            long double got = ((long double)(((long long)(m.hts[0] & 0xffff) << 32) | m.hts[1])) *
                              NS_PER_SEC + (v & 0x3fffffff);
            int k, last = ts_head_last(), fits = 0;
            for (k = m.ts_popped; k <= last; k++)
                fits |= !m.ts[k].known || (got >= m.ts[k].lo && got <= m.ts[k].hi);
            m.hts_got = got;
            m.hts_read = 1;
            if (!fits || (v & 0x3fffffff) >= NS_PER_SEC) {
                *mask = ~0u;
                return h->known ? (unsigned)((long long)((h->lo + h->hi) / 2) % NS_PER_SEC) : ~v;
            }
        }
        return v;
    case 0x020:
        if (!h)
            return 0;
        ts_head_pick(v);
        h = &m.ts[m.ts_popped];
        return (unsigned)h->port | ((unsigned)h->tag << 8);
    }
    return 0;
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
    if ((m.htx_ctrl >> 19) & 1)
        ts_track(f);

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

    if (!mask) {
        outcome o;
        memset(&o, 0, sizeof(o));
        o.reason = RSN_NO_DEST;
        outcome_add(f, &o);
        cnt_add(HOST, DROP_BASE + RSN_NO_DEST, enable == 1 && !f->maybe_nobuf, 1);
        note("host frame %d: NO_DEST", f->id);
        return;
    }

    for (e = 0; e < NPORT; e++) {
        int down, ci;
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
            if (enable == 1 && !down_or_sdu(e, &cls, 1, f->len, t))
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
        admit_copy(c, e, f->len, t, !f->maybe_nobuf);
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
    else if (region == 8) {
        int e = sched_write_err(off >> 8, off & 0xff, v, t_ps);
        expect_err = e == 1;
        either = e == 2;
    } else if (region == 11) {
        int e = qci_write_err(off, v, t_ps);
        expect_err = e == 1;
        either = e == 2;
    }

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
        case 0x010:
            if (v & 0x80)
                m.irq7_clear = t_ps;
            if (v & 0x400)
                m.irq10_clear = t_ps;
            if (v & 0x800)
                m.irq11_clear = t_ps;
            break;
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
            if (!(v & 2)) {
                m.ever_down[p] = 1;
                down_after_resolve(p, t_ps);
            }
            if (p < HOST)
                mm_link(p, t_ps);
            break;
        case 0x04: tl_set(&m.port_vlan[p], t_ps, v & 0x7fff); break;
        case 0x08: tl_set(&m.port_pcp[p], t_ps, v & 0xffffff); break;
        case 0x14:
            if (p < HOST)
                mm_ctrl_write(p, v & MM_CTRL_MASK, t_ps);
            break;
        case 0x1c:
            if (p < HOST)
                tl_set(&m.mm_preempt[p], t_ps, v & 0xff);
            break;
        case 0x10:
            if (v & 1) {
                cnt_add(p, MIB_RX_REENABLE, tl_now(&m.rx_cut[p]) == 1, tl_now(&m.rx_cut[p]) != 0);
                tl_set(&m.rx_cut[p], t_ps, 0);
            }
            if (v & 2) {
                cnt_add(p, MIB_TX_REENABLE, tl_now(&m.tx_cut[p]) == 1, tl_now(&m.tx_cut[p]) != 0);
                tl_set(&m.tx_cut[p], t_ps, 0);
                if (p < HOST)
                    mm_link(p, t_ps);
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
            else if (off >= 0x800)
                tl_set(&m.max_sdu[(off - 0x800) / 4], t_ps, v & 0x7ff);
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
        ptp_write(off, v, t_ps);
        break;

    case 8:
        sched_write(off >> 8, off & 0xff, v, t_ps);
        break;

    case 9:
        ts_write(off, v, t_ps);
        break;

    case 10:
        sid_write(off, v, t_ps);
        break;

    case 11:
        qci_write(off, v, t_ps);
        break;

    case 12:
        frer_write(off, v, t_ps);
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
        case 0x010: {
            unsigned mask10, want10 = irq10_expect(t_ps, &mask10);
            unsigned mask11, want11 = irq11_expect(t_ps, &mask11);
            want = irq7_expect(t_ps, &mask) | want10 | want11;
            mask |= mask10 | mask11;
            break;
        }
        case 0x014: want = m.irq_enable; mask = IRQ_BITS; break;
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
        case 0x14:
            want = p < HOST ? (unsigned)tl_now(&m.mm_ctrl[p]) : 0;
            mask = ~0u;
            break;
        case 0x1c:
            want = p < HOST ? (unsigned)tl_now(&m.mm_preempt[p]) : 0;
            mask = ~0u;
            break;
        case 0x18:
            if (p == HOST) {
                mask = ~0u;
                break;
            }
            if (!mm_status_read_ok(p, v, t_ps)) {
                fail("APB read %04x at %lld ps: PORT_MM_STATUS %08x, %s", addr, t_ps, v, mm_why);
                return ICN_ERR;
            }
            break;
        case 0x0c:
            /* an absent port reads receive and transmit in reset */
            if (!is_present(p)) {
                want = 0xc;
                mask = 0xf;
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
            } else if (off >= 0x800) {
                want = (unsigned)tl_now(&m.max_sdu[(off - 0x800) / 4]);
                mask = ~0u;
            }
        }
        break;
    case 6:
        if (off == 0x010 && (v & 1))
            m.hrx_ready_t = t_ps;
        break;
    case 8:
        want = sched_read(off >> 8, off & 0xff, t_ps, v, &mask);
        break;
    case 9:
        want = ts_read(off, v, t_ps, &mask);
        break;
    case 10:
        want = sid_read(off);
        mask = ~0u;
        break;
    case 11:
    case 12: {
        int before = m.errors;
        want = region == 11 ? qci_read(off, v, t_ps, &mask) : frer_read(off, v, t_ps, &mask);
        if (m.errors != before)
            return ICN_ERR;
        break;
    }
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

/* Jabber guard of one receive burst; it cuts the port off even when receive is disabled */
static int rx_jabber(int port, int burst_bytes, ps_t t_start, int line_flags)
{
    ps_t t_cut;
    int was_cut;

    if (port >= TRUNK_BASE || (line_flags & ICN_LF_RX_RESET) ||
        burst_bytes <= tl_at(&m.jabber_limit, t_start))
        return 0;
    t_cut = t_start + (tl_at(&m.jabber_limit, t_start) + 1) * byte_ps(port);
    was_cut = (int)tl_at(&m.rx_cut[port], t_start);
    if (m.rx_cut[port].p[m.rx_cut[port].n - 1].t > t_cut)
        t_cut = m.rx_cut[port].p[m.rx_cut[port].n - 1].t;
    tl_set(&m.rx_cut[port], t_cut, 1);
    cnt_add(port, MIB_RX_CUTOFF, !was_cut, 1);
    return 1;
}

int icn_model_rx(int port, const unsigned char *data, int len, int line_flags,
                 long long t_start_ps, long long t_end_ps)
{
    int pre = (line_flags & ICN_LF_PRE_MASK) >> ICN_LF_PRE_SHIFT;
    ps_t t_hdr;

    if (port < 0 || port >= HOST || !is_present(port) || len < 0 || (len && !data)) {
        fail("rx: bad call, port %d, len %d", port, len);
        return -1;
    }
    if (port >= TRUNK_BASE && (line_flags & ICN_LF_TIMEOUT)) {
        fail("rx: port %d is a trunk, which has no receive timeout", port);
        return -1;
    }
    advance(t_end_ps);
    if (line_flags & (ICN_LF_NO_SFD | ICN_LF_LOST))
        return -1;
    mm_rx_settle_reset(port, 0);
    if (!pre)
        pre = 7;
    t_hdr = len >= FRAME_MIN ? t_end_ps - (len - FRAME_MIN) * byte_ps(port) : t_end_ps;
    return rx_frame(port, data, len, line_flags, t_start_ps, t_end_ps, t_hdr,
                    ts_point(port, t_start_ps, pre), rx_enable_seen(port, t_start_ps, t_hdr),
                    rx_jabber(port, pre + 1 + len, t_start_ps, line_flags));
}

/*
 * A frame as the MAC or the reassembly hands it on: line checks, counts and learning. enable
 * is the receive enable seen at its start (2: either) and jabber whether the guard cut it.
 */
static int rx_frame(int port, const unsigned char *data, int len, int line_flags, ps_t t_start_ps,
                    ps_t t_end_ps, ps_t t_hdr, ps_t t_point, int enable, int jabber)
{
    frame_t *f;
    rx_tail *tail;
    int reason = RSN_OK;

    f = frame_new();
    f->port = port;
    f->len = len;
    f->data = (unsigned char *)malloc(len > 0 ? len : 1);
    if (len)
        memcpy(f->data, data, len);
    f->flags = line_flags;
    f->t_start = t_start_ps;
    f->t_end = t_end_ps;
    f->t_hdr = t_hdr;
    f->t_point = t_point;
    f->t_settle = t_end_ps + 7 * rx_clock(port) / 2;
    tail = &m.rxt[port];
    memset(tail, 0, sizeof(*tail));
    tail->frame = -1;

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

    tail->frame = reason == RSN_RX_RESET ? -1 : f->id;
    tail->enable = enable;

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
            if (!tail->learns++) {
                tail->mac = mac_at(data + 6);
                tail->vid = hc[i].base.vid;
                tail->bucket = fdb_hash(tail->mac, tail->vid);
                tail->before = m.fdb[tail->bucket];
                tail->pushed = m.hist[tail->bucket].pushes;
            }
            fdb_learn(mac_at(data + 6), hc[i].base.vid, port, t_end_ps,
                      nok < nhc || !same_vid || enable == 2 || f->maybe_nobuf, &full_lo, &full_hi);
            cnt_add(port, MIB_LEARN_FULL, full_lo, full_hi);
            if (tail->learns == 1) {
                tail->snaps = m.hist[tail->bucket].pushes;
                tail->pushed = tail->snaps - tail->pushed;
                tail->full_lo = full_lo;
                tail->full_hi = full_hi;
            }
            if (same_vid && nok == nhc)
                break;
        }
    }

    note("frame %d port %d len %d accepted, header at %lld ps", f->id, port, len, f->t_hdr);
    return f->id;
}

/*
 * Take back the learn of a frame that a receive reset discards. This works only while the
 * learn's snapshot is still the last of its bucket, so the learn is otherwise left standing.
 */
static int unlearn(rx_tail *tail)
{
    fdb_history *h = &m.hist[tail->bucket];

    if (!tail->learns)
        return 1;
    if (tail->learns > 1 || h->pushes != tail->snaps)
        return 0;
    if (tail->pushed && h->n > 0)
        h->n--;
    h->pushes -= tail->pushed;
    m.fdb[tail->bucket] = tail->before;
    return 1;
}

/*
 * A receive reset on a port whose last frame ended shortly before it. The end crosses the
 * receive FIFO on the second receive clock edge after rx_dv falls, one clock after t_end, so a
 * reset before that discards the frame as RX_RESET. From four clocks after the fall the frame
 * stands, and in between either may happen.
 */
static void rx_reset_tail(int port, ps_t t)
{
    rx_tail *tail = &m.rxt[port];
    frame_t *f;
    ps_t clock = rx_clock(port), after;
    int sure, e, i, lo, hi, sure_rx;

    if (tail->frame < 0)
        return;
    f = &m.frames[tail->frame];
    tail->frame = -1;
    after = t - f->t_end;
    if (after < 0 || after >= 7 * clock / 2)
        return;
    sure = after < clock;
    sure_rx = tail->enable == 1;
    note("frame %d port %d: receive reset %lld ps after its end, %s", f->id, port, after,
         sure ? "discarded" : "discarded or received");

    if (tail->mm) {
        cnt_add(port, MIB_MM_ASS_OK, -tail->ok_lo, sure ? -tail->ok_hi : 0);
        cnt_add(port, MIB_MM_ASS_ERROR, sure && tail->mm_sure, 1);
    }

    /* Dropped at its end for a line reason: the reset takes precedence */
    if (f->line_reason) {
        cnt_add(port, DROP_BASE + f->line_reason, -sure_rx, sure ? -1 : 0);
        cnt_add(port, DROP_BASE + RSN_RX_RESET, sure && sure_rx, 1);
        if (sure)
            f->line_reason = RSN_RX_RESET;
        return;
    }

    cnt_add(port, MIB_RX_FRAMES, -sure_rx, sure ? -1 : 0);
    cnt_add(port, SLOT_RX_OCTETS, sure_rx ? -f->len : 0, sure ? -f->len : 0);
    cnt_add(port, MIB_LEARN_FULL, -tail->full_lo, sure ? -tail->full_hi : 0);
    if (!unlearn(tail))
        note("frame %d port %d: its learn is left in the FDB, a later learn hides it", f->id, port);
    else if (!sure && tail->learns) {
        fdb_learn(tail->mac, tail->vid, port, f->t_end, 1, &lo, &hi);
        cnt_add(port, MIB_LEARN_FULL, lo, hi);
    }

    if (!f->resolved) {
        if (sure) {
            f->line_reason = RSN_RX_RESET;
            f->resolved = 1;
            cnt_add(port, DROP_BASE + RSN_RX_RESET, sure_rx, 1);
            if (tail->enable == 2)
                cnt_add(port, DROP_BASE + RSN_RX_DISABLED, 0, 1);
        } else {
            f->maybe_reset = 1;
        }
        return;
    }

    /*
     * Resolved early for a copy on another port. Its copies are taken back or made optional and
     * its ingress counts widened; stream filter and FRER state keep the frame.
     */
    for (i = 1; i < RSN_COUNT; i++) {
        int any = 0, every = !f->maybe_nobuf, j;
        for (j = 0; j < f->nout; j++) {
            any |= f->out[j].reason == i;
            every &= f->out[j].reason == i;
        }
        if (any)
            cnt_add(port, DROP_BASE + i, -every, sure ? -1 : 0);
    }
    cnt_add(port, DROP_BASE + RSN_RX_RESET, sure && sure_rx, 1);
    for (e = 0; e < NPORT; e++) {
        copy_t *c;
        if (f->copies[e] < 0)
            continue;
        c = &m.copies[f->copies[e]];
        if (c->state == CP_DELIVERED && sure)
            fail("port %d: frame %d was sent on port %d, but a receive reset %lld ps after its "
                 "end discards it", port, f->id, e, after);
        if (c->state == CP_PENDING) {
            c->required = 0;
            c->voided = sure;
        }
    }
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
        down_after_resolve(port, t_ps);
        mm_link(port, t_ps);
        break;
    case ICN_EV_TX_RESET_OFF:
        tl_set(&m.tx_reset[port], t_ps, 0);
        mm_link(port, t_ps);
        break;
    case ICN_EV_TX_CLK_STOP:
        /* The watchdog may or may not fire, so the port counts as maybe down until re-enabled */
        tl_set(&m.tx_cut[port], t_ps, 2);
        m.ever_down[port] = 1;
        down_after_resolve(port, t_ps);
        m.clk_stops[port]++;
        cnt_add(port, MIB_TX_CUTOFF, 0, 1);
        mm_link(port, t_ps);
        break;
    case ICN_EV_TX_CLK_START:
        break;
    case ICN_EV_RX_RESET_ON:
        rx_reset_tail(port, t_ps);
        mm_rx_settle_reset(port, 0);
        if (m.mrx[port].open)
            m.mrx[port].reset_at = t_ps;
        break;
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

/* A sequence number that is not known yet matches any, and the FCS is checked on its own */
static int wild_match(const variant *v, const unsigned char *data, int len, int prefix)
{
    int n = prefix ? len : len - 4, i;

    if (prefix ? len > v->len : len != v->len)
        return 0;
    if (n > v->len - 4)
        n = v->len - 4;
    for (i = 0; i < n; i++)
        if (data[i] != v->data[i] && i != v->seq_at && i != v->seq_at + 1)
            return 0;
    return 1;
}

static int variant_match(const copy_t *c, const unsigned char *data, int len, int prefix)
{
    int v;

    for (v = 0; v < c->nvar; v++) {
        if (c->var[v].seq_at >= 0) {
            if (wild_match(&c->var[v], data, len, prefix))
                return v;
        } else if (prefix) {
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

static void tx_record(int port, ps_t t_start, ps_t t_end, int len, int cls, int copy, int path)
{
    tx_rec *r;

    if (m.ntx[port] == m.captx[port]) {
        m.captx[port] = m.captx[port] ? m.captx[port] * 2 : 64;
        m.txh[port] = (tx_rec *)realloc(m.txh[port], sizeof(tx_rec) * m.captx[port]);
    }
    r = &m.txh[port][m.ntx[port]++];
    r->t_start = t_start;
    r->t_end = t_end;
    r->len = len;
    r->cls = cls;
    r->copy = copy;
    r->path = path;
}

/*
 * Longest stored frame of a preemptable class that a spur starts during verification: 119
 * bytes, or 113 while it inserts R-TAGs. short_side picks the smaller limit when the R-TAG
 * setting changed over [t1, t2], else the larger.
 */
static int verify_short_limit(int port, ps_t t1, ps_t t2, int short_side)
{
    long long vals[4];
    int n = tl_span(&m.rtag_ports, t1, t2, vals, 4), i, insert = 0, keep = 0;

    for (i = 0; i < n; i++) {
        if (((vals[i] >> (2 * port)) & 3) == 1)
            insert = 1;
        else
            keep = 1;
    }
    if (insert && (short_side || !keep))
        return 113;
    return 119;
}

/* Whether a copy of class cls, stored_len bytes as stored, may have been held back by verify */
static int held_by_verify(int port, int cls, int stored_len, ps_t t1, ps_t t2)
{
    return port < TRUNK_BASE && stored_len > verify_short_limit(port, t1, t2, 1) &&
           class_preemptable(port, cls, t1, t2) && (status_span(port, t1, t2) & ST_VERIFY);
}

/*
 * Latest moment from which the copy could be taken by the line, PS_NEVER when none is known.
 * An express frame waits for a preemptable mPacket, or during verification for a short
 * preemptable class frame, no longer than the blocking bound from its own arrival. Every
 * other frame waits for whatever is on the line.
 */
static ps_t line_ready(int port, const frame_t *f, int cls, int path, ps_t t_start)
{
    ps_t bt = byte_ps(port), t_ok = f->t_end, line_free = PS_NEVER, express_free = PS_NEVER;
    ps_t bound = 0, fifo = m.fifo_crossing ? m.fifo_crossing : 4 * bt;
    int i, act, mode = 0, lo, hi;

    if (path == PATH_EXPRESS && port < HOST) {
        act = mm_active(port, f->t_end - PICK_LEAD, t_start);
        if (act == 1) {
            add_frag_span(port, f->t_end - burst_max(port), t_start, &lo, &hi);
            bound = (143 + 64 * hi) * bt + fifo;
            mode = 1;
        } else if (act == 0 && port < TRUNK_BASE &&
                   class_preemptable(port, cls, f->t_end - PICK_LEAD, t_start) == 0 &&
                   !(status_span(port, f->t_end - burst_max(port), t_start) & ~ST_VERIFY)) {
            bound = 156 * bt + fifo;
            mode = 2;
        }
    }

    for (i = m.nwire[port] - 1; i >= 0; i--) {
        const burst_t *b = &m.wire[port][i];
        int blocking;
        if (b->t_start >= t_start)
            continue;
        if (line_free == PS_NEVER)
            line_free = b->t_end + 12 * bt;
        /* A verify or respond (72 bytes and the gap) goes before the next frame, express ones too */
        if (mode == 1 && (b->kind == BURST_VERIFY || b->kind == BURST_RESPOND) &&
            b->t_end > f->t_end)
            bound += 84 * bt;
        if (mode == 1)
            blocking = b->kind != BURST_EXPRESS && b->kind != BURST_CUT;
        else if (mode == 2)
            blocking = b->kind == BURST_VERIFY || b->kind == BURST_RESPOND ||
                       (b->kind == BURST_EXPRESS && class_preemptable(port, b->cls, b->t_start,
                                                                      b->t_start));
        else
            blocking = 0;
        if (!blocking) {
            express_free = b->t_end + 12 * bt;
            break;
        }
    }

    if (mode) {
        if (express_free > t_ok)
            t_ok = express_free;
        if (line_free != PS_NEVER && line_free > t_ok)
            t_ok = line_free < f->t_end + bound ? line_free : f->t_end + bound;
        if (t_ok < express_free)
            t_ok = express_free;
    } else if (line_free > t_ok) {
        t_ok = line_free;
    }

    /*
     * A frame of the class of a preemptable frame on the wire, or open between its fragments,
     * waits for that frame's last fragment, which may take longer than the blocking bound
     */
    if (path == PATH_EXPRESS && port < HOST)
        for (i = m.nwire[port] - 1; i >= 0; i--) {
            const burst_t *b = &m.wire[port][i];
            if (b->t_start >= t_start)
                continue;
            if (b->t_end + 12 * bt <= t_ok)
                break;
            if (b->kind == BURST_PFINAL && b->cls == cls) {
                t_ok = b->t_end + 12 * bt;
                break;
            }
        }

    /*
     * A transmit re-enable during a watchdog flush brings the port up at once, but frames wait
     * for the flush to end. Its length is not given, only that the port goes down again when it
     * has not ended 10,240 core cycles after the re-enable, so a frame ready in that window may
     * start anywhere in it.
     */
    if (port < TRUNK_BASE && t_ok != PS_NEVER) {
        const timeline *cut = &m.tx_cut[port];
        for (i = cut->n - 1; i >= 1; i--) {
            ps_t t_re = cut->p[i].t;
            if (t_re > t_start || cut->p[i].v != 0 || cut->p[i - 1].v != 1)
                continue;
            if (t_ok >= t_re && t_ok < t_re + FLUSH_WAIT_PS)
                t_ok = t_re + FLUSH_WAIT_PS;
            break;
        }
    }

    /* The hold ends with verification, so a held frame may go on either MAC */
    if (held_by_verify(port, cls, f->len, f->t_end, t_start)) {
        ps_t end = verify_end_hi(port, f->t_end);
        if (end == PS_NEVER)
            return PS_NEVER;
        if (end > t_ok)
            t_ok = end;
    }
    return t_ok;
}

/*
 * Latest first preamble byte of the copies of class cls queued at port ahead of c, after which
 * c is surely the head of its queue. PS_NEVER_END while one of them is unsent.
 */
static ps_t ahead_in_class(int port, const copy_t *c, int cls)
{
    ps_t last = PS_NEVER;
    int q, k;

    for (q = 0; q < m.qlen[port]; q++) {
        const copy_t *o = &m.copies[m.queue[port][q]];
        int hit = 0;
        if (o == c)
            break;
        if (o->refused || o->state == CP_SKIPPED || o->t_ready > c->t_ready)
            continue;
        for (k = 0; k < o->nvar; k++)
            hit |= o->var[k].cls == cls;
        if (!hit)
            continue;
        if (o->state == CP_PENDING || o->t_out == PS_NEVER)
            return PS_NEVER_END;
        if (o->t_out > last)
            last = o->t_out;
    }
    return last;
}

/*
 * Earliest choice of a preemptable frame that starts as hold is released. It may have been
 * chosen before hold rose and kept off the wire by express frames, a verify or a respond, so
 * anywhere after it was ready and the previous preemptable frame had ended.
 */
static ps_t held_choice_from(int port, const frame_t *f, ps_t t_start)
{
    ps_t from = f->t_end;
    int i;

    for (i = m.nwire[port] - 1; i >= 0; i--) {
        const burst_t *b = &m.wire[port][i];
        if (b->t_start < t_start && b->kind == BURST_PFINAL) {
            if (b->t_end > from)
                from = b->t_end;
            break;
        }
    }
    return from;
}

/* Line timing of a delivered copy: store and forward, latency and strict priority */
static int check_timing(int port, const copy_t *c, const frame_t *f, int cls, int path,
                        ps_t t_start)
{
    ps_t t_ok, lead = PICK_LEAD, ahead_out;
    int i, offer;

    if (t_start < f->t_end) {
        fail("tx port %d: frame %d starts at %lld ps, before it ended at ingress (%lld ps)",
             port, c->frame, t_start, f->t_end);
        return ICN_ERR;
    }

    /*
     * The frame was offered at its choice, at most the start allowance before its start, or the
     * hold lead for an express frame that may have waited for a cut
     */
    offer = allowance(port);
    if (path == PATH_EXPRESS && port < HOST &&
        mm_active(port, t_start - (hold_lead(port, t_start) + 1) * byte_ps(port), t_start))
        offer = hold_lead(port, t_start);
    t_ok = t_start - (offer + 1) * byte_ps(port) - GATE_LAG_HI;
    if (!may_start(port, cls, f->len, path, t_ok, t_start) &&
        !(path == PATH_PREEMPT && mm_hold_span(port, t_ok, t_start) &&
          may_start(port, cls, f->len, path, held_choice_from(port, f, t_start), t_start))) {
        long double lo, hi;
        credit_at(port, cls, t_start, &lo, &hi);
        fail("tx port %d: frame %d of class %d starts at %lld ps with its gate closed, not "
             "fitting before the close, or without credit (%.1Lf to %.1Lf bits)", port, c->frame,
             cls, t_start, lo, hi);
        return ICN_ERR;
    }

    t_ok = line_ready(port, f, cls, path, t_start);
    if (t_ok != PS_NEVER && (m.sched[port].nrun || cbs_on(port, cls)))
        t_ok = eligible_from(port, cls, f->len, path, t_ok);
    if (m.latency && t_ok != PS_NEVER && t_start > t_ok + m.latency) {
        fail("tx port %d: frame %d starts at %lld ps, %lld ps after the port could take it",
             port, c->frame, t_start, t_start - t_ok);
        return ICN_ERR;
    }

    /*
     * A port picks its next frame no earlier than 2 us before that frame's start on the wire,
     * the end of the previous gap. A lower class frame is therefore wrong only if this copy was
     * surely enqueued before the earliest such pick, on the same path, and could go. Only the
     * head of the class's queue is offered, so the copy must also have been the head then.
     */
    ahead_out = ahead_in_class(port, c, cls);
    for (i = m.ntx[port] - 1; i >= 0; i--) {
        const tx_rec *r = &m.txh[port][i];
        ps_t t1 = r->t_start - lead - m.mm_window;
        int pre, act, paths;
        if (r->t_start == PS_NEVER || r->t_start - lead <= c->t_ready + m.end_window)
            break;
        if (r->cls >= cls)
            continue;
        pre = class_preemptable(port, cls, t1, r->t_start);
        act = mm_active(port, t1, r->t_start);
        paths = (pre != 1 || act != 1 ? 1 << PATH_EXPRESS : 0) |
                (pre && act ? 1 << PATH_PREEMPT : 0);
        if (paths != 1 << r->path)
            continue;
        if (held_by_verify(port, cls, f->len, t1, r->t_start))
            continue;
        if (ahead_out > t1)
            continue;
        if (!surely_offered(port, cls, f->len, path, t1, r->t_start))
            continue;
        fail("tx port %d: class %d frame at %lld ps went ahead of waiting class %d frame %d",
             port, r->cls, r->t_start, cls, c->frame);
        return ICN_ERR;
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
    down_after_resolve(port, t_cut);
    mm_link(port, t_cut);
    note("port %d: TX_MAX_BYTES cut-off at %lld ps", port, t_cut);
}

/*
 * A frame seen whole on egress port 'port', or cut with tx_er. t_start and t_end are those of
 * its first and last mPacket and path tells the eMAC from the pMAC. The copy it matched is left
 * in m.matched.
 */
static int copy_waiting(int port, const unsigned char *data, int len, int prefix)
{
    int q;

    for (q = m.qhead[port]; q < m.qlen[port]; q++) {
        const copy_t *c = &m.copies[m.queue[port][q]];
        if (c->state == CP_PENDING && variant_match(c, data, len, prefix) >= 0)
            return 1;
    }
    return 0;
}

static int match_tx(int port, const unsigned char *data, int len, int line_flags, ps_t t_start,
                    ps_t t_end, int path, int timed, int ingress)
{
    int q, best = -1, bv = -1, i, cls, r = ICN_OK;
    copy_t *c;
    frame_t *f;
    char why[256];

    /* A copy on the wire means its frame's end has crossed, so a reset can no longer drop it */
    resolve_due(1);
    if (m.first_unresolved < m.nframes && !copy_waiting(port, data, len, line_flags & ICN_LF_TX_ER))
        resolve_due(2);
    m.matched = -1;

    if (line_flags & ICN_LF_TX_ER) {
        int ci = abandon_copy(port, data, len, t_start, timed);
        if (ci >= 0) {
            c = &m.copies[ci];
            i = variant_match(c, data, len, 1);
            if (timed && over_max_bytes(port, c->var[i].len, t_start) == 1 &&
                8 + len + 2 >= tl_at(&m.tx_max_bytes, t_start))
                byte_limit_cut(port, t_start);
            return ICN_OK;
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

    /* A copy that sequence recovery surely discarded is taken only when no other matches */
    for (i = 0; i < 2 && best < 0; i++)
        for (q = m.qhead[port]; q < m.qlen[port] && best < 0; q++) {
            c = &m.copies[m.queue[port][q]];
            if (c->state != CP_PENDING || c->frer_drop != i)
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
            if (c->voided) {
                fail("tx port %d at %lld ps: copy of frame %d sent, but a receive reset before "
                     "its end crossed the receive FIFO discards the frame", port, t_start, c->frame);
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

    if (timed && path == PATH_EXPRESS && over_max_bytes(port, len, t_start) == 1) {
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
            if (o->frer)
                frer_observe(&m.frames[o->frame]);
        }
    }
    c->state = CP_DELIVERED;
    c->delivered = bv;
    c->t_out = t_start;
    if (c->gen_port) {
        int at = c->var[bv].seq_at;
        c->seen_gen = at >= 0 ? (data[at] << 8) | data[at + 1] : -1;
        if (at >= 0)
            memcpy(c->var[bv].data, data, len);
    }
    if (c->frer) {
        int before = m.errors;
        frer_observe(f);
        if (m.errors != before)
            r = ICN_ERR;
    }
    if (timed)
        ts_tx_entry(f, port, ts_point(port, t_start, 7));
    if (c->t_ready > m.last_delivered_ready[port][cls])
        m.last_delivered_ready[port][cls] = c->t_ready;
    while (m.qhead[port] < m.qlen[port] &&
           m.copies[m.queue[port][m.qhead[port]]].state != CP_PENDING)
        m.qhead[port]++;

    if (timed && check_timing(port, c, f, cls, path, t_start) != ICN_OK)
        r = ICN_ERR;
    if (timed && path == PATH_PREEMPT && !class_preemptable(port, cls, t_start - PICK_LEAD -
                                                             m.mm_window, t_start)) {
        fail("tx port %d at %lld ps: frame %d of express class %d sent preemptable", port,
             t_start, c->frame, cls);
        r = ICN_ERR;
    }
    tx_record(port, timed ? t_start : PS_NEVER, timed ? t_end : PS_NEVER, len, cls, best, path);
    m.matched = best;
    note("port %d: frame %d delivered", port, c->frame);
    return r;
}

int icn_model_tx(int port, const unsigned char *data, int len, int line_flags,
                 long long t_start_ps)
{
    mm_tx *x;
    ps_t t_end;
    int r = ICN_OK, cut = line_flags & ICN_LF_TX_ER, in_pframe;

    if (port < 0 || port >= HOST || !is_present(port) || len <= 0 || !data) {
        fail("tx: bad call, port %d, len %d", port, len);
        return ICN_ERR;
    }
    advance(t_start_ps);
    x = &m.mtx[port];
    in_pframe = x->open;
    t_end = t_start_ps + (8 + len) * byte_ps(port);
    if (!cut && !wire_gap_ok(port, t_start_ps, "frame"))
        r = ICN_ERR;
    if (!cut && mm_check_owed(port, t_start_ps, !in_pframe))
        r = ICN_ERR;
    if (match_tx(port, data, len, line_flags, t_start_ps, t_end, PATH_EXPRESS, 1, -1) != ICN_OK)
        r = ICN_ERR;
    if (m.matched >= 0) {
        const copy_t *c = &m.copies[m.matched];
        int ov = overrun_in(port, c->var[c->delivered].cls, t_start_ps, t_end);
        if (mm_check_express(port, c, &m.frames[c->frame], c->var[c->delivered].cls,
                             t_start_ps) != ICN_OK)
            r = ICN_ERR;
        if (in_pframe && mm_check_open_order(port, c, c->var[c->delivered].cls, t_start_ps))
            r = ICN_ERR;
        cnt_add(port, MIB_TX_OVERRUN, ov == 1, ov != 0);
    } else {
        if (cut && m.sched[port].nrun)
            cnt_add(port, MIB_TX_OVERRUN, 0, 1);
        x->need_cause = 0;
        x->final_valid = 0;
    }
    /* An unexpected frame is left out of the line history so that it does not hide the next */
    if (cut || m.matched >= 0)
        wire_add(port, t_start_ps, t_end, cut ? BURST_CUT : BURST_EXPRESS,
                 m.matched >= 0 ? m.copies[m.matched].var[m.copies[m.matched].delivered].cls : -1,
                 in_pframe);
    return r;
}

/*
 * A transmit disable of port 14 flushes its queue and abandons the frame in the extraction
 * buffer. A copy surely enqueued before such a disable, which came before the status read that
 * showed the copy ready, was flushed and must never be extracted.
 */
static int host_flushed(const copy_t *c, ps_t t_ready_read)
{
    const timeline *ctrl = &m.port_ctrl[HOST];
    int i;

    for (i = 0; i < ctrl->n; i++)
        if (ctrl->p[i].t > c->t_ready + m.end_window && ctrl->p[i].t < t_ready_read &&
            !(ctrl->p[i].v & 2))
            return 1;
    return 0;
}

int icn_model_host_rx(const unsigned char *data, int len, int ingress_port, long long t_ps)
{
    if (len <= 0 || !data) {
        fail("host_rx: bad call, len %d", len);
        return ICN_ERR;
    }
    int r;

    advance(t_ps);
    r = match_tx(HOST, data, len, 0, t_ps, PS_NEVER, PATH_EXPRESS, 0, ingress_port);
    if (m.matched >= 0 &&
        host_flushed(&m.copies[m.matched], m.hrx_ready_t != PS_NEVER ? m.hrx_ready_t : t_ps)) {
        fail("host rx at %lld ps: frame %d extracted, but port 14's transmit was disabled while "
             "it waited, which flushes it", t_ps, m.copies[m.matched].frame);
        r = ICN_ERR;
    }
    m.hrx_ready_t = PS_NEVER;
    if (m.matched >= 0 && ts_rx_check(&m.frames[m.copies[m.matched].frame], t_ps) != ICN_OK)
        r = ICN_ERR;
    m.hrx_ts_read = 0;
    return r;
}

/* ------------------------------------------------------------------------------------------ */
/* Merge sublayer: mPackets on the line                                                       */
/* ------------------------------------------------------------------------------------------ */

static const unsigned char smd_s[4] = { ICN_SMD_S0, ICN_SMD_S1, ICN_SMD_S2, ICN_SMD_S3 };
static const unsigned char smd_c[4] = { ICN_SMD_C0, ICN_SMD_C1, ICN_SMD_C2, ICN_SMD_C3 };

static int code_of(const unsigned char *codes, int byte)
{
    int i;

    for (i = 0; i < 4; i++)
        if (codes[i] == byte)
            return i;
    return -1;
}

/* The frame check of the data with its last two bytes on the wire inverted */
static int mcrc_good(const unsigned char *d, int len)
{
    unsigned c;

    if (len < 4)
        return 0;
    c = fcs_of(d, len - 4);
    return d[len - 4] == (c & 0xff) && d[len - 3] == ((c >> 8) & 0xff) &&
           d[len - 2] == ((~c >> 16) & 0xff) && d[len - 1] == ((~c >> 24) & 0xff);
}

/* Verify and respond carry 60 zero bytes and an mCRC */
static int verify_body_good(const unsigned char *d, int len)
{
    int i;

    if (len != 64 || !mcrc_good(d, len))
        return 0;
    for (i = 0; i < 60; i++)
        if (d[i])
            return 0;
    return 1;
}

/* Minimum data bytes of a non-final fragment */
static int min_frag(int add_frag)
{
    return 64 * (1 + add_frag) - 4;
}

/* The copy a cut burst belongs to: the first pending copy that starts with its bytes */
static int abandon_copy(int port, const unsigned char *data, int len, ps_t t_start, int timed)
{
    int q, i;

    for (q = m.qhead[port]; q < m.qlen[port]; q++) {
        copy_t *c = &m.copies[m.queue[port][q]];
        if (c->state == CP_PENDING && (i = variant_match(c, data, len, 1)) >= 0) {
            c->state = CP_ABANDONED;
            c->t_out = t_start;
            if (timed && len > 0)
                ts_tx_entry(&m.frames[c->frame], port, ts_point(port, t_start, 7));
            tx_record(port, timed ? t_start : PS_NEVER, timed ? t_start + (8 + len) * byte_ps(port)
                      : PS_NEVER, len, c->var[i].cls, -1, PATH_EXPRESS);
            note("port %d: copy of frame %d abandoned", port, c->frame);
            if (c->frer)
                frer_observe(&m.frames[c->frame]);
            return m.queue[port][q];
        }
    }
    return -1;
}

/* Transmit went down between fragments: the open frame never finishes */
static void mm_tx_abandon(int p, ps_t t)
{
    mm_tx *x = &m.mtx[p];

    if (!x->open)
        return;
    if (abandon_copy(p, x->buf, x->len, x->t_first, 1) < 0)
        fail("tx port %d at %lld ps: preempted frame left unfinished matches no pending copy", p,
             t);
    x->open = 0;
    x->need_cause = 0;
}

/*
 * Earliest moment an express copy could have asked for preemption, at the latest: stored,
 * enqueued and picked within the idle-port latency.
 */
static ps_t express_ready_late(const frame_t *f)
{
    return f->t_end + (m.latency ? m.latency : 2 * PS_US);
}

/*
 * When the express path could take a frame again after the last express burst that started
 * before t: the last byte of that frame on a trunk, its whole gap on a spur.
 */
static ps_t express_free_before(int p, ps_t t)
{
    int i;

    for (i = m.nwire[p] - 1; i >= 0; i--) {
        const burst_t *b = &m.wire[p][i];
        if (b->t_start >= t || (b->kind != BURST_EXPRESS && b->kind != BURST_CUT))
            continue;
        return b->t_end + (p < TRUNK_BASE ? 12 * byte_ps(p) : 0);
    }
    return 0;
}

/*
 * From when an express frame surely waits for a cut of the preemptable mPacket that started
 * at t_burst: it is ready, its gate is open, it fits before the close and its shaper allows
 * it. An express frame still on the wire keeps the express path closed, so the waiting frame
 * is offered only after that, and its gate and fit are judged from then. PS_NEVER when that is
 * not known.
 */
static ps_t express_waits_from(int p, int cls, const frame_t *f, ps_t t_burst)
{
    ps_t from = express_ready_late(f), free = express_free_before(p, t_burst);

    return eligible_from(p, cls, f->len, PATH_EXPRESS, free > from ? free : from);
}

/*
 * Bytes of the preemptable mPacket whose data started at data_start that may go out before an
 * express frame waiting from waits is ready at the merge sublayer. When the wait starts at
 * an event rather than at the frame's arrival, the reader's choice and start-up come on top,
 * which the start allowance covers.
 */
static long long express_wait_bytes(int p, const frame_t *f, ps_t waits, ps_t data_start)
{
    long long sent = (waits - data_start) / byte_ps(p) + 1;

    return waits > express_ready_late(f) ? sent + allowance(p) : sent;
}

/*
 * Checks of an express frame against the preemptable traffic around it: class split,
 * the short-frame rule of verification, the cause and point of the last cut, a frame that
 * should have been cut for it, and a respond or verify that should have gone first.
 */
static int mm_check_express(int p, const copy_t *c, const frame_t *f, int cls, ps_t ts)
{
    mm_tx *x = &m.mtx[p];
    ps_t t1 = ts - PICK_LEAD - m.mm_window;
    int pre = class_preemptable(p, cls, t1, ts), r = ICN_OK, lo, hi;

    if (pre == 1 && mm_active(p, t1, ts) == 1) {
        fail("tx port %d at %lld ps: frame %d of preemptable class %d sent as an express frame",
             p, ts, c->frame, cls);
        r = ICN_ERR;
    }
    if (pre == 1 && p < TRUNK_BASE && f->len > verify_short_limit(p, t1, ts, 0) &&
        !(status_span(p, t1, ts) & ~ST_VERIFY)) {
        fail("tx port %d at %lld ps: frame %d of preemptable class %d, %d bytes as stored, "
             "started during verification", p, ts, c->frame, cls, f->len);
        r = ICN_ERR;
    }

    if (x->need_cause) {
        ps_t waits = express_waits_from(p, cls, f, x->cut_data_start);
        x->need_cause = 0;
        frag_size_at_start(p, x->cut_start, &lo, &hi);
        if (f->t_end > x->cut_end) {
            fail("tx port %d: fragment cut at %lld ps, before express frame %d was received",
                 p, x->cut_end, c->frame);
            r = ICN_ERR;
        } else if (waits != PS_NEVER) {
            long long sent = express_wait_bytes(p, f, waits, x->cut_data_start);
            long long need = sent > min_frag(hi) ? sent : min_frag(hi);
            if (x->cut_bytes > need + 1) {
                fail("tx port %d: fragment of %d data bytes cut at %lld ps, express frame %d "
                     "was waiting from byte %lld (%lld ps)", p, x->cut_bytes, x->cut_end,
                     c->frame, need, waits);
                r = ICN_ERR;
            }
        }
    } else if (x->final_valid && x->final_cls != cls && express_ready_late(f) < x->final_end &&
               express_waits_from(p, cls, f, x->final_data_start) != PS_NEVER &&
               express_waits_from(p, cls, f, x->final_data_start) < x->final_end) {
        /* The last preemptable mPacket went on whole although this frame was waiting */
        long long sent = express_wait_bytes(p, f, express_waits_from(p, cls, f,
                                                                     x->final_data_start),
                                            x->final_data_start);
        long long first = sent + 1;

        add_frag_span(p, x->final_data_start - burst_max(p), x->final_end, &lo, &hi);
        if (first < min_frag(hi))
            first = min_frag(hi);
        if (first > 0 && x->final_off + first <= x->final_total - 64 && x->final_bytes > first) {
            fail("tx port %d: preemptable mPacket ending at %lld ps had a legal cut at byte %lld "
                 "after express frame %d was waiting", p, x->final_end, first, c->frame);
            r = ICN_ERR;
        }
    }
    x->final_valid = 0;
    return r;
}

/*
 * Frames of one class leave in the order they were enqueued, so a frame of the class of the
 * preemptable frame open between its fragments must wait for that frame's last fragment, even
 * when its class became express or preemption was disabled meanwhile.
 */
static int mm_check_open_order(int p, const copy_t *c, int cls, ps_t ts)
{
    const mm_tx *x = &m.mtx[p];
    int q, i;

    if (!x->open)
        return ICN_OK;

    /* The delivery may have passed the open frame over already, and the head moved past it */
    for (q = 0; q < m.qlen[p]; q++) {
        const copy_t *o = &m.copies[m.queue[p][q]];
        if (o == c || o->refused || (o->state != CP_PENDING && o->state != CP_SKIPPED))
            continue;
        if ((i = variant_match(o, x->buf, x->len, 1)) < 0)
            continue;
        if (o->var[i].cls != cls)
            return ICN_OK;
        fail("tx port %d at %lld ps: frame %d of class %d sent while frame %d of its class is "
             "open between its fragments", p, ts, c->frame, cls, o->frame);
        return ICN_ERR;
    }
    return ICN_OK;
}

/* A respond owed to the link partner must come before any new frame picked after it */
static int mm_check_owed(int p, ps_t ts, int new_frame)
{
    mm_verify *v = &m.ver[p];

    if (!v->owed || !new_frame || m.mtx[p].open)
        return ICN_OK;
    if (ts > due_after(p, v->owed_since)) {
        fail("tx port %d at %lld ps: a frame starts while the respond to the verify received "
             "at %lld ps is still owed", p, ts, v->owed_since);
        v->owed_maybe += v->owed;
        v->owed = 0;
        return ICN_ERR;
    }
    return ICN_OK;
}

static int match_tx(int port, const unsigned char *data, int len, int line_flags, ps_t t_start,
                    ps_t t_end, int path, int timed, int ingress);

/* Fragment data of an SMD-S or SMD-C mPacket sent by the port */
/*
 * While hold is asserted the fragment on the wire ends at the next legal point. A final
 * mPacket that went on past a legal cut after hold was surely asserted is wrong.
 */
static int mm_hold_cut_missed(int p, const mm_tx *x)
{
    ps_t bt = byte_ps(p), t;
    int lo, hi;
    long long first;

    if (!m.sched[p].nrun || sched_loose(p))
        return ICN_OK;
    add_frag_span(p, x->final_data_start - burst_max(p), x->final_end, &lo, &hi);
    for (t = x->final_data_start; t < x->final_end; t += 8 * bt) {
        if (mm_hold_at(p, t) != 1)
            continue;
        first = (t - x->final_data_start) / bt + 2 + allowance(p);
        if (first < min_frag(hi))
            first = min_frag(hi);
        if (x->final_off + first <= x->final_total - 64 && x->final_bytes > first) {
            fail("tx port %d: preemptable mPacket ending at %lld ps went on past a legal cut "
                 "at byte %lld while hold was asserted", p, x->final_end, first);
            return ICN_ERR;
        }
        break;
    }
    return ICN_OK;
}

static int mm_tx_body(int p, const unsigned char *d, int n, ps_t ts, ps_t te, ps_t data_start,
                      int cont)
{
    mm_tx *x = &m.mtx[p];
    int lo, hi, r = ICN_OK;

    if (n >= 4 && mcrc_good(d, n)) {
        add_frag_span(p, ts - burst_max(p) - m.mm_window, ts, &lo, &hi);
        if (n - 4 < min_frag(lo)) {
            fail("tx port %d at %lld ps: fragment of %d data bytes, the minimum is %d", p, ts,
                 n - 4, min_frag(lo));
            r = ICN_ERR;
        }
        if (x->len + n - 4 <= (int)sizeof(x->buf))
            memcpy(x->buf + x->len, d, n - 4);
        x->len += n - 4;
        x->cut_off = x->len;
        x->need_cause = !mm_hold_span(p, ts, te);
        x->cut_end = te;
        x->cut_bytes = n - 4;
        x->cut_data_start = data_start;
        x->cut_start = ts;
        x->frags++;
        if (x->nburst < 64)
            x->burst[x->nburst++] = m.nwire[p];
        wire_add(p, ts, te, BURST_PFRAG, -1, cont);
        return r;
    }

    x->final_off = x->len;
    if (x->len + n <= (int)sizeof(x->buf))
        memcpy(x->buf + x->len, d, n);
    x->len += n;
    x->open = 0;
    if (x->nburst < 64)
        x->burst[x->nburst++] = m.nwire[p];
    wire_add(p, ts, te, BURST_PFINAL, -1, cont);
    x->final_valid = 1;
    x->final_end = te;
    x->final_bytes = n;
    x->final_total = x->len;
    x->final_data_start = data_start;
    if (x->frags && x->len - x->cut_off < 64) {
        fail("tx port %d at %lld ps: only %d bytes followed the last cut", p, ts,
             x->len - x->cut_off);
        r = ICN_ERR;
    }
    if (x->len > (int)sizeof(x->buf)) {
        fail("tx port %d at %lld ps: preempted frame of %d bytes", p, ts, x->len);
        return ICN_ERR;
    }
    if (mm_hold_cut_missed(p, x) != ICN_OK)
        r = ICN_ERR;
    if (match_tx(p, x->buf, x->len, 0, x->t_first, te, PATH_PREEMPT, 1, -1) != ICN_OK)
        r = ICN_ERR;
    x->final_cls = -1;
    if (m.matched >= 0) {
        const copy_t *c = &m.copies[m.matched];
        int cls = c->var[c->delivered].cls, i, ov = 0, o;
        x->final_cls = cls;
        m.completed = m.matched;
        m.completed_t = x->t_first;
        for (i = 0; i < x->nburst; i++) {
            burst_t *b = &m.wire[p][x->burst[i]];
            b->cls = cls;
            o = overrun_in(p, cls, b->t_start, b->t_end);
            ov = o == 1 || ov == 1 ? 1 : o | ov;
        }
        cnt_add(p, MIB_TX_OVERRUN, ov == 1, ov != 0);
    }
    return r;
}

int icn_model_tx_mpacket(int port, int smd, const unsigned char *data, int len, int line_flags,
                         long long t_start_ps)
{
    mm_tx *x;
    mm_verify *v;
    ps_t bt, te;
    int pre = (line_flags & ICN_LF_PRE_MASK) >> ICN_LF_PRE_SHIFT;
    int cut = line_flags & ICN_LF_TX_ER, fc, r = ICN_OK, kind;

    if (port < 0 || port >= HOST || !is_present(port) || len < 0 || (len && !data)) {
        fail("tx_mpacket: bad call, port %d, len %d", port, len);
        return ICN_ERR;
    }
    if (!pre)
        pre = 7;
    smd &= 0xff;
    if (smd == ICN_SMD_E) {
        if (pre != 7 && !cut) {
            fail("tx port %d at %lld ps: %d preamble bytes before an express frame", port,
                 t_start_ps, pre);
            r = ICN_ERR;
        }
        return icn_model_tx(port, data, len, line_flags & ~ICN_LF_PRE_MASK, t_start_ps) | r;
    }

    advance(t_start_ps);
    x = &m.mtx[port];
    v = &m.ver[port];
    m.completed = -1;
    bt = byte_ps(port);
    te = t_start_ps + (pre + 1 + len) * bt;
    kind = smd == ICN_SMD_V ? BURST_VERIFY : smd == ICN_SMD_R ? BURST_RESPOND
         : code_of(smd_s, smd) >= 0 ? BURST_PFINAL : code_of(smd_c, smd) >= 0 ? BURST_PFRAG : -1;

    if (kind < 0) {
        fail("tx port %d at %lld ps: unknown start delimiter %02x", port, t_start_ps, smd);
        wire_add(port, t_start_ps, te, BURST_CUT, -1, x->open);
        return ICN_ERR;
    }
    if (!cut && pre != (code_of(smd_c, smd) >= 0 ? 6 : 7)) {
        fail("tx port %d at %lld ps: %d preamble bytes before SMD %02x", port, t_start_ps, pre,
             smd);
        r = ICN_ERR;
    }
    if (!cut && !wire_gap_ok(port, t_start_ps, "mPacket"))
        r = ICN_ERR;
    if (x->need_cause && !mm_hold_span(port, x->cut_end - burst_max(port), t_start_ps)) {
        fail("tx port %d at %lld ps: fragment cut at %lld ps with no express frame after it",
             port, t_start_ps, x->cut_end);
        r = ICN_ERR;
    }
    x->need_cause = 0;
    x->final_valid = 0;
    if (mm_check_owed(port, t_start_ps, kind == BURST_VERIFY || code_of(smd_s, smd) >= 0))
        r = ICN_ERR;
    if ((kind == BURST_PFRAG || kind == BURST_PFINAL) &&
        mm_hold_at(port, t_start_ps - allowance(port) * bt - GATE_LAG_HI) == 1 &&
        mm_hold_at(port, t_start_ps) == 1) {
        fail("tx port %d at %lld ps: preemptable mPacket started while hold was asserted", port,
             t_start_ps);
        r = ICN_ERR;
    }

    /* Verify and respond */
    if (kind == BURST_VERIFY || kind == BURST_RESPOND) {
        if (x->open) {
            fail("tx port %d at %lld ps: %s inside a preempted frame", port, t_start_ps,
                 kind == BURST_VERIFY ? "verify" : "respond");
            r = ICN_ERR;
        }
        if (cut) {
            wire_add(port, t_start_ps, te, BURST_CUT, -1, 0);
            return r;
        }
        if (!verify_body_good(data, len)) {
            fail("tx port %d at %lld ps: %s of %d bytes is not 60 zero bytes and an mCRC", port,
                 t_start_ps, kind == BURST_VERIFY ? "verify" : "respond", len);
            r = ICN_ERR;
        }
        if (kind == BURST_VERIFY) {
            if (mm_verify_sent(port, t_start_ps, te) != ICN_OK)
                r = ICN_ERR;
        } else if (v->owed) {
            v->owed--;
        } else if (v->owed_maybe) {
            v->owed_maybe--;
        } else {
            fail("tx port %d at %lld ps: respond without a verify received", port, t_start_ps);
            r = ICN_ERR;
        }
        wire_add(port, t_start_ps, te, kind, -1, 0);
        return r;
    }

    /* Start fragment */
    if ((fc = code_of(smd_s, smd)) >= 0) {
        ps_t t1 = t_start_ps - PICK_LEAD - m.mm_window;
        if (mm_active(port, t1, t_start_ps) == 0) {
            fail("tx port %d at %lld ps: SMD-S while preemption is not active", port, t_start_ps);
            r = ICN_ERR;
        }
        if (x->open) {
            fail("tx port %d at %lld ps: SMD-S while frame count %d is unfinished", port,
                 t_start_ps, x->fcount);
            mm_tx_abandon(port, t_start_ps);
            r = ICN_ERR;
        }
        if (x->last_fcount >= 0 && fc != ((x->last_fcount + 1) & 3)) {
            fail("tx port %d at %lld ps: frame count %d after %d", port, t_start_ps, fc,
                 x->last_fcount);
            r = ICN_ERR;
        }
        x->last_fcount = fc;
        x->open = 1;
        x->nburst = 0;
        x->fcount = fc;
        x->next_frag = 0;
        x->len = 0;
        x->cut_off = 0;
        x->frags = 0;
        x->t_first = t_start_ps;
        if (cut) {
            if (x->len + len <= (int)sizeof(x->buf))
                memcpy(x->buf, data, len);
            x->len = len;
            mm_tx_abandon(port, t_start_ps);
            wire_add(port, t_start_ps, te, BURST_CUT, -1, 0);
            return r;
        }
        return mm_tx_body(port, data, len, t_start_ps, te, t_start_ps + (pre + 1) * bt, 0) | r;
    }

    /* Continuation */
    fc = code_of(smd_c, smd);
    if (!x->open) {
        fail("tx port %d at %lld ps: SMD-C with no preempted frame open", port, t_start_ps);
        wire_add(port, t_start_ps, te, BURST_CUT, -1, 0);
        return ICN_ERR;
    }
    cnt_add(port, MIB_MM_FRAG_TX, !cut, 1);
    if (fc != x->fcount) {
        fail("tx port %d at %lld ps: SMD-C of frame count %d continues frame count %d", port,
             t_start_ps, fc, x->fcount);
        r = ICN_ERR;
    }
    if (len < 1 || code_of(smd_s, data[0]) != x->next_frag) {
        fail("tx port %d at %lld ps: fragment count byte %02x, expected %02x", port, t_start_ps,
             len ? data[0] : 0, smd_s[x->next_frag]);
        r = ICN_ERR;
    }
    x->next_frag = (x->next_frag + 1) & 3;
    if (cut) {
        if (len > 1 && x->len + len - 1 <= (int)sizeof(x->buf))
            memcpy(x->buf + x->len, data + 1, len - 1);
        x->len += len > 1 ? len - 1 : 0;
        mm_tx_abandon(port, t_start_ps);
        wire_add(port, t_start_ps, te, BURST_CUT, -1, 1);
        return r;
    }
    if (len < 1)
        return ICN_ERR;
    return mm_tx_body(port, data + 1, len - 1, t_start_ps, te, t_start_ps + (pre + 2) * bt, 1) |
           r;
}

/* Receive side */

/*
 * Abort of the open frame: its drop reason at the ingress port and MM_ASS_ERROR. When other
 * differs from reason, the frame is counted under one of the two.
 */
static void mm_rx_abort_as(int p, int reason, int other, int ass_lo, ps_t t)
{
    mm_rx *x = &m.mrx[p];
    int sure = !x->maybe && x->enable == 1;

    if (!x->open)
        return;
    cnt_add(p, DROP_BASE + reason, sure && other == reason, 1);
    if (other != reason)
        cnt_add(p, DROP_BASE + other, 0, 1);
    if (x->enable == 2)
        cnt_add(p, DROP_BASE + RSN_RX_DISABLED, 0, 1);
    cnt_add(p, MIB_MM_ASS_ERROR, sure && ass_lo, 1);
    x->open = 0;
    note("port %d: reassembly of frame count %d aborted at %lld ps, %s%s%s", p, x->fcount, t,
         reason_name[reason], other != reason ? " or " : "", other != reason ? reason_name[other] : "");
}

static void mm_rx_abort(int p, int reason, int ass_lo, ps_t t)
{
    mm_rx_abort_as(p, reason, reason, ass_lo, t);
}

/*
 * A receive reset met with a frame open: decided by the next burst, or at the report. The last
 * fragment was reported on the edge that sampled rx_dv low. Its end enters the receive FIFO one
 * receive clock later, so a reset before that still cuts the fragment, and from 3.5 clocks on
 * the fragment has surely crossed.
 */
static void mm_rx_settle_reset(int p, int in_burst)
{
    mm_rx *x = &m.mrx[p];
    ps_t clock = p < TRUNK_BASE ? byte_ps(p) / 2 : byte_ps(p);
    ps_t after;

    if (x->reset_at == PS_NEVER)
        return;
    after = x->frag_end == PS_NEVER ? -1 : x->reset_at - x->frag_end;
    if (!in_burst) {
        if (after >= 0 && after < clock)
            mm_rx_abort(p, RSN_RX_RESET, 1, x->reset_at);
        else if (after >= 0 && after < 7 * clock / 2)
            mm_rx_abort_as(p, RSN_RX_RESET, RSN_REASSEMBLY, 1, x->reset_at);
        else
            mm_rx_abort(p, RSN_REASSEMBLY, 1, x->reset_at);
    }
    x->reset_at = PS_NEVER;
}

/*
 * Merge enable at a burst from t on: 1 on, 0 off, 2 either when PORT_MM_CTRL changed it near t.
 * Nothing before from counts, which lets a respond after the port's own verify skip the enable
 * that started the verification.
 */
static int mm_rx_enabled(int p, ps_t t, ps_t from)
{
    long long vals[8];
    ps_t t1 = t - m.mm_window > from ? t - m.mm_window : from;
    int n = tl_span(&m.mm_ctrl[p], t1, t + byte_ps(p), vals, 8), i, on = 0, off = 0;

    for (i = 0; i < n; i++) {
        if (vals[i] & 1)
            on = 1;
        else
            off = 1;
    }
    return on && off ? 2 : on;
}

static int rx_jabber(int port, int burst_bytes, ps_t t_start, int line_flags);

int icn_model_rx_mpacket(int port, int smd, const unsigned char *data, int len, int line_flags,
                         long long t_start_ps, long long t_end_ps)
{
    mm_rx *x;
    ps_t bt;
    int pre = (line_flags & ICN_LF_PRE_MASK) >> ICN_LF_PRE_SHIFT;
    int en, jabber, reason = RSN_OK, fc, frag, enable, maybe, cont, off, n, ok_lo, ok_hi;
    const unsigned char *body;

    smd &= 0xff;
    if (smd == ICN_SMD_E)
        return icn_model_rx(port, data, len, line_flags, t_start_ps, t_end_ps);
    if (port < 0 || port >= HOST || !is_present(port) || len < 0 || (len && !data)) {
        fail("rx_mpacket: bad call, port %d, len %d", port, len);
        return -1;
    }
    if (port >= TRUNK_BASE && (line_flags & ICN_LF_TIMEOUT)) {
        fail("rx_mpacket: port %d is a trunk, which has no receive timeout", port);
        return -1;
    }
    advance(t_end_ps);
    if (line_flags & (ICN_LF_NO_SFD | ICN_LF_LOST))
        return -1;
    x = &m.mrx[port];
    bt = byte_ps(port);
    if (!pre)
        pre = 7;

    /* The port's own verify went out with the merge sublayer enabled */
    if (smd == ICN_SMD_R && m.ver[port].run && m.ver[port].sent && t_start_ps >= m.ver[port].v_end)
        en = mm_rx_enabled(port, t_start_ps, m.ver[port].v_start);
    else
        en = mm_rx_enabled(port, t_start_ps, t_start_ps - m.mm_window);
    if (en == 0) {
        note("port %d: SMD %02x while the merge sublayer is disabled, false carrier", port, smd);
        return -1;
    }
    maybe = en == 2;
    jabber = rx_jabber(port, pre + 1 + len, t_start_ps, line_flags);
    if (line_flags & ICN_LF_RX_RESET)
        reason = RSN_RX_RESET;
    else if (jabber)
        reason = RSN_JABBER;
    else if (line_flags & ICN_LF_TIMEOUT)
        reason = RSN_RX_TIMEOUT;
    else if (line_flags & ICN_LF_RX_ER)
        reason = RSN_RX_ERROR;
    else if (line_flags & ICN_LF_DRIBBLE)
        reason = RSN_RUNT;

    /* Verify and respond */
    if (smd == ICN_SMD_V || smd == ICN_SMD_R) {
        mm_rx_settle_reset(port, 0);
        if (smd == ICN_SMD_R) {
            if (!reason && !maybe && verify_body_good(data, len))
                mm_respond_received(port, t_end_ps);
        } else if (!reason && !maybe && verify_body_good(data, len) && m.ver[port].owed >= 3) {
            note("port %d: verify at %lld ps not answered, three responds owed", port, t_start_ps);
        } else if (!reason && !maybe && verify_body_good(data, len) &&
                   rx_enable_seen(port, t_start_ps, t_end_ps) == 1) {
            if (!m.ver[port].owed)
                m.ver[port].owed_since = t_end_ps;
            m.ver[port].owed++;
        } else {
            m.ver[port].owed_maybe++;
        }
        return -1;
    }

    /* Start fragment */
    if ((fc = code_of(smd_s, smd)) >= 0) {
        mm_rx_settle_reset(port, 0);
        mm_rx_abort(port, RSN_REASSEMBLY, 1, t_start_ps);
        enable = rx_enable_seen(port, t_start_ps, t_end_ps);
        if (enable == 0) {
            cnt_add(port, DROP_BASE + RSN_RX_DISABLED, !maybe, 1);
            x->dropped_fcount = fc;
            return -1;
        }
        x->open = 1;
        x->maybe = maybe;
        x->enable = enable;
        x->fcount = fc;
        x->next_frag = 0;
        x->len = 0;
        x->mpackets = 0;
        x->t_start = t_start_ps;
        x->t_hdr = t_end_ps;
        x->t_point = ts_point(port, t_start_ps, pre);
        x->dropped_fcount = -1;
        x->frag_end = PS_NEVER;
        cont = 0;
        body = data;
        n = len;
    } else if ((fc = code_of(smd_c, smd)) >= 0) {
        frag = len ? code_of(smd_s, data[0]) : -1;
        mm_rx_settle_reset(port, x->open && frag >= 0 && (line_flags & ICN_LF_RX_RESET) &&
                           t_start_ps <= x->reset_at);
        if (frag < 0) {
            cnt_add(port, MIB_MM_SMD_ERROR, !maybe && !reason, 1);
            return -1;
        }
        if (!x->open) {
            int quiet = x->dropped_fcount == fc, off_now = rx_enable_seen(port, t_start_ps,
                                                                           t_end_ps) != 1;
            if (!quiet) {
                cnt_add(port, MIB_MM_SMD_ERROR, !maybe && !off_now && !reason, 1);
                cnt_add(port, MIB_MM_FRAG_RX, !maybe && !off_now && !reason, 1);
            }
            return -1;
        }
        cnt_add(port, MIB_MM_FRAG_RX, !maybe && !reason, 1);
        if (fc != x->fcount || frag != x->next_frag) {
            mm_rx_abort(port, reason ? reason : RSN_REASSEMBLY, 1, t_start_ps);
            return -1;
        }
        x->next_frag = (x->next_frag + 1) & 3;
        x->maybe |= maybe;
        cont = 1;
        body = data + 1;
        n = len - 1;
    } else {
        cnt_add(port, MIB_MM_SMD_ERROR, !maybe && !reason, 1);
        return -1;
    }

    /* Fragment body of the open frame */
    if (reason) {
        mm_rx_abort(port, reason, reason != RSN_RUNT, t_start_ps);
        return -1;
    }
    x->mpackets++;
    off = pre + 1 + cont;
    if (x->len < FRAME_MIN && x->len + n >= FRAME_MIN)
        x->t_hdr = t_start_ps + (off + FRAME_MIN - x->len) * bt;
    if (n >= 4 && mcrc_good(body, n)) {
        if (x->len + n - 4 <= (int)sizeof(x->buf))
            memcpy(x->buf + x->len, body, n - 4);
        x->len += n - 4;
        x->frag_end = t_end_ps;
        return -1;
    }
    if (x->len + n <= (int)sizeof(x->buf))
        memcpy(x->buf + x->len, body, n);
    x->len += n;
    x->open = 0;
    ok_lo = ok_hi = 0;
    if (x->mpackets >= 2 && x->len <= (int)sizeof(x->buf) && fcs_good(x->buf, x->len)) {
        int legal = x->len >= FRAME_MIN && x->len <= FRAME_MAX;
        ok_lo = !x->maybe && x->enable == 1 && legal;
        ok_hi = 1;
        cnt_add(port, MIB_MM_ASS_OK, ok_lo, ok_hi);
    }
    n = rx_frame(port, x->buf, x->len <= (int)sizeof(x->buf) ? x->len : (int)sizeof(x->buf),
                 line_flags & ICN_LF_PRE_MASK, x->t_start, t_end_ps,
                 x->len >= FRAME_MIN ? x->t_hdr : t_end_ps, x->t_point,
                 x->maybe ? 2 : x->enable, 0);
    m.rxt[port].mm = 1;
    m.rxt[port].mm_sure = !x->maybe && x->enable == 1;
    m.rxt[port].ok_lo = ok_lo;
    m.rxt[port].ok_hi = ok_hi;
    return n;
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

/*
 * Rises of hold on port p up to t. A rise comes up to a hold lead ahead of its event, a
 * SetAndHoldMAC entry or a close of a preemptable class, so one whose event is near t may or
 * may not be counted yet. A swap into a list whose first entry is SetAndHoldMAC keeps hold as
 * it was. Hold that is up at a release, a swap or a close stays up when another such event is
 * among the four after it and within the hold lead. Just past the lead, the fall and the
 * early rise may meet in one core cycle, so that rise is counted as either.
 */
static range hold_rises(int p, ps_t t)
{
    range r = { 0, 0 };
    gate_ev *ev;
    unsigned char *early;
    int n, i, k, held = 0, up = 0, was_up, ever = 0, maybe = 0, prev = 0xff;
    ps_t lead;
    long double lead_ns = hold_lead(p, t) * byte_ns(p), step = ptp_rate() * CORE_PS, gap;

    if (p >= HOST || !m.sched[p].nrun)
        return r;
    lead = hold_lead(p, t) * byte_ps(p) + GATE_LAG_HI;
    ev = (gate_ev *)malloc(sizeof(gate_ev) * 65536);
    early = (unsigned char *)malloc(65536);
    n = actual_events(p, PS_NEVER + 1, t + lead, ev, 65536);
    for (i = 0; i < n; i++) {
        early[i] = ev[i].op == OP_HOLD ||
                   preempt_closes(p, prev, ev[i].gates, ev[i].t == PS_NEVER ? t : ev[i].t);
        prev = ev[i].gates;
    }

    for (i = 0; i < n; i++) {
        was_up = up || early[i];
        if (early[i] && !up && ev[i].t != PS_NEVER) {
            r.hi += ev[i].t - lead <= t;
            if (!maybe)
                r.lo += ev[i].t + GATE_LAG_HI <= t;
            maybe = 0;
        }

        if (ev[i].op == OP_HOLD)
            held = 1;
        else if (ev[i].op == OP_RELEASE || ev[i].swap)
            held = 0;
        up = held;
        if (!held && was_up) {
            for (k = i + 1; k < n && k <= i + 4 && !early[k] && ev[k].x > 0; k++)
                ;
            gap = k < n && k <= i + 4 && early[k] && ev[k].x > 0 ? ev[k].x - ev[i].x : NEVER_NS;
            up = gap <= lead_ns;
            maybe = gap > lead_ns && gap < lead_ns + step;
        }
    }
    free(ev);
    free(early);
    for (i = 0; i < m.mm_ctrl[p].n; i++)
        ever |= m.mm_ctrl[p].p[i].v & 1;
    if (sched_loose(p) || n == 65536)
        r.hi = LLONG_MAX / 2;
    if (!ever || sched_loose(p))
        r.lo = 0;
    return r;
}

/* Model range of one counter word */
static range word_range(int port, int counter)
{
    range r = { 0, 0 };

    if (counter == MIB_MM_HOLD)
        return hold_rises(port, m.now);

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
    if (counter == DROP_BASE + RSN_FRER_DUP || counter == DROP_BASE + RSN_FRER_ROGUE) {
        range open = frer_drop_open(port, counter - DROP_BASE);
        r = m.cnt[port][counter];
        r.lo += open.lo;
        r.hi += open.hi;
        return r;
    }
    return m.cnt[port][counter];
}

int icn_model_counter(int port, int counter, long long dut_value)
{
    range r;
    long long v = dut_value & 0xffffffffLL;

    resolve_due(2);
    frer_finish();
    if (port < 0 || port >= NPORT || counter < 0 || counter >= MIB_WORDS) {
        fail("counter: bad call, port %d, counter %d", port, counter);
        return ICN_ERR;
    }
    m.dut[port][counter].given = 1;
    m.dut[port][counter].value = v;
    if (port < HOST && is_present(port))
        mm_rx_settle_reset(port, 0);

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

int icn_model_counter_range(int port, int counter, long long *lo, long long *hi)
{
    range r;

    resolve_due(2);
    frer_finish();
    *lo = *hi = 0;
    if (port < 0 || port >= NPORT || counter < 0 || counter >= MIB_WORDS) {
        fail("counter_range: bad call, port %d, counter %d", port, counter);
        return ICN_ERR;
    }
    if (port < HOST && is_present(port))
        mm_rx_settle_reset(port, 0);
    if (congestion_word(counter))
        return 1;
    r = word_range(port, counter);
    *lo = r.lo;
    *hi = r.hi;
    return ICN_OK;
}

int icn_model_pending(int port)
{
    int p, q, n = 0;

    resolve_due(2);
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
    resolve_due(2);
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

/*
 * Most copies a port can count as PORT_DOWN: those sent to it while down, those cut on the
 * wire, those still undelivered when it went down after they were ready, and whole frames that
 * met a down event in their first gap bytes. A copy that was ready while the port stayed up is
 * sent, however late.
 */
static long long down_bound(int e, long long abandoned)
{
    long long n = m.certain_drop[e][RSN_PORT_DOWN] + m.maybe_drop[e] + abandoned;
    int q, i;

    for (q = 0; q < m.qlen[e]; q++) {
        const copy_t *c = &m.copies[m.queue[e][q]];
        if (c->state == CP_DELIVERED || c->state == CP_ABANDONED || c->refused || c->voided ||
            c->frer_drop)
            continue;
        if (port_down_in(e, c->t_ready, m.now))
            n++;
    }
    for (i = 0; i < m.ntx[e]; i++)
        if (m.txh[e][i].copy >= 0 && gap_hazard(e, &m.txh[e][i]))
            n++;
    return n;
}

static void reconcile(void)
{
    long long missing[NPORT] = { 0 }, optional[NPORT] = { 0 }, abandoned[NPORT] = { 0 };
    long long counted[NPORT] = { 0 };
    int e, q, i, any_nobuf = 0, any_missing = 0, given_all = 1;

    for (e = 0; e < NPORT; e++) {
        for (q = 0; q < m.qlen[e]; q++) {
            const copy_t *c = &m.copies[m.queue[e][q]];
            if (c->state == CP_DELIVERED || c->refused || c->voided || c->frer_drop)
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
        if (m.dut[e][DROP_BASE + RSN_PORT_DOWN].given &&
            m.dut[e][DROP_BASE + RSN_PORT_DOWN].value > down_bound(e, abandoned[e]))
            fail("report: port %d counts %lld PORT_DOWN, but only %lld copies met the port down",
                 e, m.dut[e][DROP_BASE + RSN_PORT_DOWN].value, down_bound(e, abandoned[e]));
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

    resolve_due(2);
    frer_finish();
    for (p = 0; p < HOST; p++) {
        if (!is_present(p))
            continue;
        mm_rx_settle_reset(p, 0);
        if (m.ver[p].owed && !port_down_in(p, m.now, m.now) &&
            m.now > due_after(p, m.ver[p].owed_since))
            fail("report: port %d never answered the verify received at %lld ps", p,
                 m.ver[p].owed_since);
    }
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

int icn_model_tx_completed(unsigned char *buf, int maxlen, long long *t_start_ps)
{
    const copy_t *c;

    if (m.completed < 0)
        return 0;
    c = &m.copies[m.completed];
    if (c->var[c->delivered].len > maxlen)
        return -maxlen - 1;
    memcpy(buf, c->var[c->delivered].data, c->var[c->delivered].len);
    if (t_start_ps)
        *t_start_ps = m.completed_t;
    return c->var[c->delivered].len;
}

const char *icn_model_last_error(void)
{
    return m.last_error;
}

int icn_model_errors(void)
{
    return m.errors;
}
