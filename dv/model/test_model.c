/* Self-test of the reference model against hand-worked cases */

#include "icn_model.h"

#include <stdio.h>
#include <string.h>
#include <zlib.h>

#define US 1000000LL
#define SPUR_BYTE 800000LL
#define TRUNK_BYTE 8000LL

static int passed, failed;

#define CHECK(cond, what)                                                                    \
    do {                                                                                     \
        if (cond) {                                                                          \
            passed++;                                                                        \
        } else {                                                                             \
            failed++;                                                                        \
            printf("FAIL %s:%d: %s (%s)\n", __func__, __LINE__, what, icn_model_last_error()); \
        }                                                                                    \
    } while (0)

/* Register addresses */
#define PORT_CTRL(p)     (0x1000 + 0x40 * (p))
#define PORT_VLAN(p)     (0x1004 + 0x40 * (p))
#define FDB_MAC_LO       0x3000
#define FDB_MAC_HI       0x3004
#define FDB_PORTS        0x3008
#define FDB_CMD          0x300c
#define FDB_STATUS       0x3010
#define FDB_AGE_TIME     0x3014
#define VLAN_VID         0x4000
#define VLAN_MEMBERS     0x4004
#define VLAN_UNTAGGED    0x4008
#define VLAN_CMD         0x400c
#define CELL_RESERVE     0x5008
#define FRAME_LIMIT      0x5010
#define CLASS_LIMIT(c)   (0x5020 + 4 * (c))
#define HOST_TX_CTRL     0x6000
#define HOST_TX_DATA     0x6004
#define TX_MAX_BYTES     0x002c
#define PORT_REENABLE(p) (0x1010 + 0x40 * (p))

/* Counter words */
#define RX_FRAMES   0
#define RX_OCTETS   1
#define TX_FRAMES   3
#define TX_OCTETS   4
#define TX_UNDERRUN 6
#define RX_CUTOFF   7
#define RX_REENABLE 8
#define TX_CUTOFF   9
#define TX_REENABLE 10
#define LEARN_FULL  11
#define DROP(r)     (32 + (r))
#define FCS         1
#define RUNT        2
#define OVERSIZE    3
#define RX_ERROR    4
#define VLAN_INGRESS 9
#define NO_DEST     10
#define NO_BUFFER   11
#define ADMISSION   12
#define NO_DESC     13
#define PORT_DOWN   20
#define RX_DISABLED 21

static const unsigned char BCAST[6] = { 0xff, 0xff, 0xff, 0xff, 0xff, 0xff };
static const unsigned char MAC_A[6] = { 0x02, 0x00, 0x00, 0x00, 0x00, 0xa1 };
static const unsigned char MAC_B[6] = { 0x02, 0x00, 0x00, 0x00, 0x00, 0xb2 };
static const unsigned char MAC_C[6] = { 0x02, 0x00, 0x00, 0x00, 0x00, 0xc3 };
static const unsigned char LLDP[6] = { 0x01, 0x80, 0xc2, 0x00, 0x00, 0x0e };

static long long now;

static void fcs(unsigned char *f, int len)
{
    unsigned c = (unsigned)crc32(0L, f, (uInt)(len - 4));

    f[len - 4] = c & 0xff;
    f[len - 3] = (c >> 8) & 0xff;
    f[len - 2] = (c >> 16) & 0xff;
    f[len - 1] = c >> 24;
}

/* Untagged frame of len bytes with a counting payload */
static int frame(unsigned char *f, const unsigned char *da, const unsigned char *sa, int len,
                 int seed)
{
    int i;

    memcpy(f, da, 6);
    memcpy(f + 6, sa, 6);
    f[12] = 0x08;
    f[13] = 0x00;
    for (i = 14; i < len - 4; i++)
        f[i] = (unsigned char)(seed + i);
    fcs(f, len);
    return len;
}

/* Tagged frame of len bytes */
static int tagged(unsigned char *f, const unsigned char *da, const unsigned char *sa, int pcp,
                  int vid, int len, int seed)
{
    int i;

    memcpy(f, da, 6);
    memcpy(f + 6, sa, 6);
    f[12] = 0x81;
    f[13] = 0x00;
    f[14] = (unsigned char)((pcp << 5) | (vid >> 8));
    f[15] = (unsigned char)(vid & 0xff);
    f[16] = 0x08;
    f[17] = 0x00;
    for (i = 18; i < len - 4; i++)
        f[i] = (unsigned char)(seed + i);
    fcs(f, len);
    return len;
}

static long long byte_ps(int port)
{
    return port < 12 ? SPUR_BYTE : TRUNK_BYTE;
}

/* Frame on the line from now; returns its t_end and moves now past the gap */
static long long rx(int port, const unsigned char *f, int len, int flags)
{
    long long t0 = now, t1 = now + (8 + len) * byte_ps(port);

    icn_model_rx(port, f, len, flags, t0, t1);
    now = t1 + 12 * byte_ps(port);
    return t1;
}

static int wr(int addr, unsigned data)
{
    now += 100000;
    return icn_model_reg_write(addr, (int)data, 0xf, 0, now);
}

static void vlan(int vid, unsigned members, unsigned untagged, int learn)
{
    wr(VLAN_VID, vid);
    wr(VLAN_MEMBERS, members | (learn ? 0x80000000u : 0));
    wr(VLAN_UNTAGGED, untagged);
    wr(VLAN_CMD, 2);
}

static long long line_free[15];

static void start(int num_spur, int num_trunk)
{
    icn_model_init(num_spur, num_trunk);
    memset(line_free, 0, sizeof(line_free));
    now = 10 * US;
}

static int tx(int port, const unsigned char *f, int len, long long t_start)
{
    if (t_start > now)
        now = t_start;
    line_free[port] = t_start + (8 + len) * byte_ps(port);
    return icn_model_tx(port, f, len, 0, t_start);
}

/* Copy sent 0.5 us after it is ready, or 12 byte times after the line's last frame */
static int out(int port, const unsigned char *f, int len, long long t_ready)
{
    long long t = t_ready + 500000;

    if (line_free[port] + 12 * byte_ps(port) > t)
        t = line_free[port] + 12 * byte_ps(port);
    return tx(port, f, len, t);
}

/* Flooding on VID 1 after reset, and the layout configuration */
static void test_flood(void)
{
    unsigned char f[64];
    long long t;
    int p, pend;

    start(12, 2);
    frame(f, BCAST, MAC_A, 64, 1);
    t = rx(3, f, 64, 0);
    CHECK(icn_model_pending(-1) == 13, "broadcast from 3 floods to 0..13 less 3");
    CHECK(icn_model_pending(14) == 0, "host is not a member of VID 1");
    for (p = 0; p < 14; p++) {
        if (p == 3)
            continue;
        CHECK(tx(p, f, 64, t + US) == 0, "flooded copy unchanged");
    }
    CHECK(icn_model_counter(3, RX_FRAMES, 1) == 0, "RX_FRAMES 1");
    CHECK(icn_model_counter(3, RX_OCTETS, 64) == 0, "RX_OCTETS 64");
    CHECK(icn_model_counter(0, TX_FRAMES, 1) == 0, "TX_FRAMES 1");
    CHECK(icn_model_counter(3, TX_FRAMES, 1) != 0, "TX_FRAMES of ingress port is 0");
    CHECK(icn_model_report("") == 1, "one error, from the wrong counter");

    start(4, 1);
    frame(f, BCAST, MAC_A, 64, 2);
    rx(1, f, 64, 0);
    pend = icn_model_pending(-1);
    CHECK(pend == 4, "layout configuration floods to 0, 2, 3 and 12");
    CHECK(icn_model_pending(12) == 1 && icn_model_pending(13) == 0 && icn_model_pending(5) == 0,
          "absent ports get nothing");
}

/* Tag insertion, removal, VID rewrite and pad */
static void test_vlan_edit(void)
{
    unsigned char in[128], exp[128];
    long long t;
    int i, n;

    start(12, 2);
    vlan(10, (1 << 0) | (1 << 1) | (1 << 12), 1 << 0, 1);
    wr(PORT_VLAN(0), 10 | (5 << 12));

    /* Untagged in on 0: tagged out on 1 and 12 with PCP 5, VID 10, 68 bytes */
    frame(in, BCAST, MAC_A, 64, 3);
    t = rx(0, in, 64, 0);
    memcpy(exp, in, 12);
    exp[12] = 0x81;
    exp[13] = 0x00;
    exp[14] = 0xa0;
    exp[15] = 0x0a;
    memcpy(exp + 16, in + 12, 48);
    fcs(exp, 68);
    CHECK(tx(1, exp, 68, t + US) == 0, "tag inserted, new FCS");
    CHECK(tx(12, in, 64, t + US) != 0, "untagged copy on a tagged port is wrong");
    CHECK(tx(12, exp, 68, t + US) == 0, "tag inserted on trunk");

    /* Tagged VID 10 PCP 3 in on 1: out on 0 untagged and padded, on 12 as it came */
    tagged(in, BCAST, MAC_B, 3, 10, 64, 4);
    t = rx(1, in, 64, 0);
    memcpy(exp, in, 12);
    memcpy(exp + 12, in + 16, 44);
    for (i = 56; i < 60; i++)
        exp[i] = 0;
    fcs(exp, 64);
    CHECK(tx(0, exp, 64, t + US) == 0, "tag removed, zero pad to 64, new FCS");
    CHECK(tx(12, in, 64, t + US) == 0, "tagged copy keeps the original bytes");

    /* Priority tag PCP 6 in on 0: VID rewritten to PVID 10, class 6 */
    tagged(in, BCAST, MAC_A, 6, 0, 100, 5);
    t = rx(0, in, 100, 0);
    memcpy(exp, in, 100);
    exp[14] = 0xc0;
    exp[15] = 0x0a;
    fcs(exp, 100);
    CHECK(tx(1, exp, 100, t + US) == 0, "priority tag gets the PVID");
    CHECK(tx(12, in, 100, t + US) != 0, "priority tag must not pass unchanged");
    CHECK(tx(12, exp, 100, t + US) == 0, "priority tag gets the PVID on trunk");

    /* Tagged 128 bytes to an untagged port: 124 without pad */
    n = tagged(in, BCAST, MAC_B, 0, 10, 128, 6);
    t = rx(12, in, n, 0);
    memcpy(exp, in, 12);
    memcpy(exp + 12, in + 16, n - 20);
    fcs(exp, n - 4);
    CHECK(out(0, exp, n - 4, t) == 0, "long frame untagged without pad");
    CHECK(out(1, in, n, t) == 0, "same form on port 1");
    CHECK(icn_model_pending(-1) == 0, "all delivered");
    CHECK(icn_model_report("") == 2, "two planted errors");
}

/* Link-local destinations go to the host only, unchanged */
static void test_trap(void)
{
    unsigned char f[80];
    int n;

    start(12, 2);
    vlan(1, 0x3fff, 0x3fff & ~(1 << 13), 1);
    n = tagged(f, LLDP, MAC_A, 7, 1, 80, 7);
    rx(2, f, n, 0);
    CHECK(icn_model_pending(-1) == 1 && icn_model_pending(14) == 1, "trap to host only");
    CHECK(icn_model_host_rx(f, n, 3, now) != 0, "wrong ingress port reported");
    CHECK(icn_model_report("") == 1, "one error");

    start(12, 2);
    n = tagged(f, LLDP, MAC_A, 7, 1, 80, 7);
    rx(2, f, n, 0);
    CHECK(icn_model_host_rx(f, n, 2, now) == 0, "trapped frame unchanged at host");
    CHECK(icn_model_report("") == 0, "clean");
}

/* Learn, then unicast; the race inside the window accepts both */
static void test_learn(void)
{
    unsigned char a[64], b[64];
    long long t;
    int p;

    start(12, 2);
    frame(a, BCAST, MAC_A, 64, 8);
    t = rx(5, a, 64, 0);
    for (p = 0; p < 14; p++)
        if (p != 5)
            tx(p, a, 64, t + US);

    now += 100 * US;
    frame(b, MAC_A, MAC_B, 64, 9);
    t = rx(7, b, 64, 0);
    CHECK(icn_model_pending(-1) == 1 && icn_model_pending(5) == 1, "unicast to the learned port");
    CHECK(tx(5, b, 64, t + US) == 0, "unicast copy");

    /* C's learn ends 1 us after B's lookup, so B may flood or go to port 9 */
    start(12, 2);
    frame(b, MAC_C, MAC_B, 64, 10);
    frame(a, BCAST, MAC_C, 64, 11);
    t = now + 72 * SPUR_BYTE;
    icn_model_rx(7, b, 64, 0, now - US, t - US);
    icn_model_rx(9, a, 64, 0, now, t);
    CHECK(icn_model_pending(9) == 1, "B to 9 is required, whether flooded or unicast");
    CHECK(icn_model_pending(3) == 1, "only the broadcast from 9 is required at 3");
    CHECK(icn_model_pending(-1) == 13 + 1, "B's other flood copies are optional");
    CHECK(tx(9, b, 64, t) == 0, "B at 9");
    for (p = 0; p < 14; p++)
        if (p != 9)
            CHECK(tx(p, a, 64, t + US) == 0, "broadcast from 9");
    CHECK(icn_model_report("") == 0, "no errors, and no counters needed for optional copies");
}

/* Five keys of one bucket: the fifth learn is dropped and counted */
static void test_full_bucket(void)
{
    /*
     * With VID 1, 02:00:00:00:00:29 XORs 0x029 (slice 0), 0x020 (slice 4, MAC bit 41) and 0x008
     * (slice 5, VID bit 0 at key bit 48) into bucket 1. The others move one bit into slices
     * 1 to 4 and drop bit 0 of slice 0, so they land in bucket 1 as well.
     */
    static const unsigned char mac[5][6] = {
        { 0x02, 0x00, 0x00, 0x00, 0x00, 0x29 },
        { 0x02, 0x00, 0x00, 0x00, 0x02, 0x28 },
        { 0x02, 0x00, 0x00, 0x04, 0x00, 0x28 },
        { 0x02, 0x00, 0x08, 0x00, 0x00, 0x28 },
        { 0x02, 0x10, 0x00, 0x00, 0x00, 0x28 },
    };
    unsigned char f[64];
    long long t;
    int i;

    start(12, 2);
    wr(FDB_AGE_TIME, 0);
    for (i = 0; i < 5; i++) {
        frame(f, LLDP, mac[i], 64, 20 + i);
        rx(i, f, 64, 0);
        CHECK(icn_model_host_rx(f, 64, i, now) == 0, "trapped learner frame");
    }
    CHECK(icn_model_counter(4, LEARN_FULL, 1) == 0, "LEARN_FULL on port 4");
    CHECK(icn_model_counter(3, LEARN_FULL, 0) == 0, "no LEARN_FULL on port 3");

    now += 100 * US;
    for (i = 0; i < 4; i++) {
        wr(FDB_CMD, 4 | ((4 * 1 + i) << 16));
        now += 10 * US;
        CHECK(icn_model_reg_read(FDB_MAC_LO, 0x00000000 | (mac[i][2] << 24) | (mac[i][3] << 16) |
                                 (mac[i][4] << 8) | mac[i][5], 0, now) == 0, "way holds key i");
        CHECK(icn_model_reg_read(FDB_PORTS, (1 << i) | (1 << 28), 0, now) == 0,
              "dynamic entry of port i");
    }

    frame(f, mac[4], MAC_A, 64, 30);
    rx(6, f, 64, 0);
    CHECK(icn_model_pending(-1) == 13, "unknown fifth key floods to 0..13 less 6");
    for (i = 0; i < 14; i++)
        if (i != 6)
            CHECK(out(i, f, 64, now - 12 * SPUR_BYTE) == 0, "flood of the fifth key");
    frame(f, mac[2], MAC_A, 64, 31);
    t = rx(7, f, 64, 0);
    CHECK(icn_model_pending(2) == 1, "third key goes to port 2");
    CHECK(out(2, f, 64, t) == 0, "unicast to 2");

    /* A static write over a full bucket of dynamic entries replaces way 0 */
    now += 100 * US;
    wr(FDB_MAC_LO, 0x00000028);
    wr(FDB_MAC_HI, 0x00010210);
    wr(FDB_PORTS, 1 << 11);
    wr(FDB_CMD, 2);
    now += 10 * US;
    CHECK(icn_model_reg_read(FDB_STATUS, 0, 0, now) == 0, "write done, bucket not full");
    wr(FDB_CMD, 4 | ((4 * 1 + 0) << 16));
    now += 10 * US;
    CHECK(icn_model_reg_read(FDB_PORTS, (1 << 11) | (1 << 28) | (1u << 31), 0, now) == 0,
          "way 0 now static to port 11");
}

/* Bad FCS and the order of line reasons */
static void test_line_errors(void)
{
    unsigned char f[1600];
    int n;

    start(12, 2);
    n = frame(f, BCAST, MAC_A, 64, 40);
    f[63] ^= 1;
    rx(0, f, n, 0);
    CHECK(icn_model_pending(-1) == 0, "bad FCS forwards nothing");
    CHECK(tx(1, f, n, now) != 0, "bad FCS frame on egress is an error");
    n = frame(f, BCAST, MAC_A, 60, 41);
    rx(0, f, n, 0);
    n = frame(f, BCAST, MAC_A, 64, 42);
    rx(0, f, n, ICN_LF_DRIBBLE);
    n = frame(f, BCAST, MAC_A, 1523, 43);
    f[1000] ^= 0xff;
    rx(12, f, n, ICN_LF_RX_ER);
    rx(13, f, n, 0);
    n = frame(f, BCAST, MAC_A, 1522, 44);
    rx(13, f, n, 0);
    CHECK(icn_model_counter(0, DROP(FCS), 1) == 0, "one FCS");
    CHECK(icn_model_counter(0, DROP(RUNT), 2) == 0, "short and dribble are RUNT");
    CHECK(icn_model_counter(0, RX_FRAMES, 0) == 0, "no good frame on 0");
    CHECK(icn_model_counter(12, DROP(RX_ERROR), 1) == 0, "rx_er before OVERSIZE and FCS");
    CHECK(icn_model_counter(13, DROP(OVERSIZE), 1) == 0, "OVERSIZE before FCS");
    CHECK(icn_model_counter(13, DROP(FCS), 0) == 0, "no FCS count");
    CHECK(icn_model_counter(13, RX_FRAMES, 1) == 0, "1522 bytes is legal");
    CHECK(icn_model_counter(13, RX_OCTETS, 1522) == 0, "octets of the good frame");
    CHECK(icn_model_pending(-1) == 13, "the 1522-byte frame floods");
}

/* VLAN_INGRESS, NO_DEST, receive disabled */
static void test_ingress_drops(void)
{
    unsigned char f[64];

    start(12, 2);
    vlan(20, 1 << 4, 0, 1);
    wr(PORT_VLAN(4), 20);
    frame(f, BCAST, MAC_A, 64, 50);
    rx(4, f, 64, 0);
    rx(5, f, 64, 0);
    tagged(f, BCAST, MAC_A, 0, 20, 64, 51);
    rx(6, f, 64, 0);
    wr(PORT_CTRL(7), 2);
    rx(7, f, 64, 0);
    CHECK(icn_model_pending(-1) == 13, "only the frame on 5 floods");
    CHECK(icn_model_counter(4, DROP(NO_DEST), 1) == 0, "only member is the ingress port");
    CHECK(icn_model_counter(6, DROP(VLAN_INGRESS), 1) == 0, "6 not in VID 20");
    CHECK(icn_model_counter(6, RX_FRAMES, 1) == 0, "VLAN_INGRESS frame still received");
    CHECK(icn_model_counter(7, DROP(RX_DISABLED), 1) == 0, "receive disabled");
    CHECK(icn_model_counter(7, RX_FRAMES, 0) == 0, "disabled port receives nothing");
}

/*
 * Fills the buffer from trunk 12 with maximum frames for the static entry of MAC_C on 'port'.
 * FILL frames of 12 cells and a maximum frame in flight on every other port leave fewer free
 * cells than a 64-byte frame needs: 115 * 12 + 14 * 12 + 1 = 1549, over 1535.
 */
#define FILL 115

static void fill_buffer(int port, unsigned char big[][1522], long long *t_end)
{
    int i;

    wr(CLASS_LIMIT(0), 0xfff);
    wr(FRAME_LIMIT, 0xfff);
    wr(CELL_RESERVE, 0);
    wr(FDB_MAC_LO, 0x000000c3);
    wr(FDB_MAC_HI, 0x0200 | (1 << 16));
    wr(FDB_PORTS, 1u << port);
    wr(FDB_CMD, 2);
    now += 20 * US;
    for (i = 0; i < FILL; i++) {
        frame(big[i], MAC_C, MAC_B, 1522, i);
        t_end[i] = rx(12, big[i], 1522, 0);
    }
}

/* Every missing copy is counted once, at egress or as NO_BUFFER */
static void test_admission(void)
{
    unsigned char f[3][64];
    static unsigned char big[FILL][1522];
    long long t[3], fill_end[FILL];
    int i, full;

    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1) | (1 << 2), 0x7fff, 1);
    for (i = 0; i < 3; i++) {
        frame(f[i], BCAST, MAC_A, 64, 60 + i);
        t[i] = rx(0, f[i], 64, 0);
    }
    CHECK(tx(1, f[0], 64, t[0] + US) == 0, "first");
    CHECK(tx(1, f[2], 64, t[2] + US) == 0, "third, second taken as dropped");
    CHECK(tx(1, f[1], 64, t[2] + 200 * US) != 0, "second after third is out of order");
    for (i = 0; i < 3; i++)
        tx(2, f[i], 64, t[i] + US);
    CHECK(icn_model_pending(-1) == 0, "nothing pending");
    icn_model_counter(1, DROP(ADMISSION), 1);
    icn_model_counter(1, DROP(NO_DESC), 0);
    icn_model_counter(1, DROP(PORT_DOWN), 0);
    icn_model_counter(1, TX_UNDERRUN, 0);
    icn_model_counter(2, DROP(ADMISSION), 0);
    icn_model_counter(2, DROP(NO_DESC), 0);
    icn_model_counter(2, DROP(PORT_DOWN), 0);
    icn_model_counter(2, TX_UNDERRUN, 0);
    icn_model_counter(0, DROP(NO_BUFFER), 0);
    CHECK(icn_model_report("") == 1, "only the planted order error");

    /* Same traffic, DUT claims nothing dropped */
    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
    for (i = 0; i < 3; i++)
        t[i] = rx(0, f[i], 64, 0);
    tx(1, f[0], 64, t[0] + US);
    tx(1, f[2], 64, t[2] + US);
    icn_model_counter(1, DROP(ADMISSION), 0);
    icn_model_counter(1, DROP(NO_DESC), 0);
    icn_model_counter(1, DROP(PORT_DOWN), 0);
    icn_model_counter(1, TX_UNDERRUN, 0);
    icn_model_counter(0, DROP(NO_BUFFER), 0);
    CHECK(icn_model_report("") == 1, "one copy unaccounted");

    /* A whole frame lost as NO_BUFFER at ingress, only possible with a full buffer */
    for (full = 0; full < 2; full++) {
        start(12, 2);
        vlan(1, (1 << 0) | (1 << 1) | (1 << 2) | (1 << 3) | (1 << 12), 0x7fff, 1);
        if (full)
            fill_buffer(3, big, fill_end);
        for (i = 0; i < 3; i++)
            t[i] = rx(0, f[i], 64, 0);
        tx(1, f[0], 64, t[0] + US);
        tx(2, f[0], 64, t[0] + US);
        tx(12, f[0], 64, t[0] + US);
        tx(1, f[2], 64, t[2] + US);
        tx(2, f[2], 64, t[2] + US);
        tx(12, f[2], 64, t[2] + US);
        if (full)
            for (i = 0; i < FILL; i++)
                out(3, big[i], 1522, fill_end[i]);
        out(3, f[0], 64, t[0]);
        out(3, f[2], 64, t[2]);
        for (i = 1; i <= 12; i++) {
            icn_model_counter(i, DROP(ADMISSION), 0);
            icn_model_counter(i, DROP(NO_DESC), 0);
            icn_model_counter(i, DROP(PORT_DOWN), 0);
            icn_model_counter(i, TX_UNDERRUN, 0);
        }
        icn_model_counter(0, DROP(NO_BUFFER), 1);
        icn_model_counter(12, DROP(NO_BUFFER), 0);
        CHECK(icn_model_report("") == !full, full ? "second frame counted once as NO_BUFFER"
                                                  : "NO_BUFFER with an empty buffer is wrong");
    }

    /* Class limit of 0 cells refuses every copy of class 0 for sure */
    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
    wr(CLASS_LIMIT(0), 0);
    t[0] = rx(0, f[0], 64, 0);
    CHECK(icn_model_pending(-1) == 0, "refused copy is not expected");
    CHECK(tx(1, f[0], 64, t[0] + US) != 0, "refused copy must not be sent");
    icn_model_counter(1, DROP(ADMISSION), 1);
    icn_model_counter(1, DROP(NO_DESC), 0);
    icn_model_counter(1, DROP(PORT_DOWN), 0);
    icn_model_counter(1, TX_UNDERRUN, 0);
    icn_model_counter(0, DROP(NO_BUFFER), 0);
    CHECK(icn_model_report("") == 1, "only the planted error");
}

/* Store and forward, gap, latency and class order on the line */
static void test_timing(void)
{
    unsigned char a[64], b[64];
    long long t;

    start(12, 2);
    vlan(1, (1 << 12) | (1 << 0) | (1 << 13), 0x7fff, 1);
    frame(a, BCAST, MAC_A, 64, 70);
    t = rx(12, a, 64, 0);
    CHECK(tx(0, a, 64, t - 1) != 0, "start before the ingress end");
    CHECK(tx(13, a, 64, t + 3 * US) != 0, "3 us on an idle trunk is too late");
    CHECK(icn_model_report("") == 2, "two timing errors");

    start(12, 2);
    vlan(1, (1 << 12) | (1 << 0), 0x7fff, 1);
    frame(a, BCAST, MAC_A, 64, 71);
    frame(b, BCAST, MAC_B, 64, 72);
    t = rx(12, a, 64, 0);
    CHECK(tx(0, a, 64, t + 1 * US) == 0, "first frame");
    t = rx(12, b, 64, 0);
    CHECK(tx(0, b, 64, t + 1 * US) != 0, "second frame inside the 12-byte gap");
}

/* Static entries, learning never moves them; aging removes dynamic ones */
static void test_static_and_aging(void)
{
    unsigned char f[64];
    long long t;

    start(12, 2);
    wr(FDB_MAC_LO, 0x000000b2);
    wr(FDB_MAC_HI, 0x0200 | (1 << 16));
    wr(FDB_PORTS, (1 << 2) | (1 << 3));
    wr(FDB_CMD, 2);
    now += 10 * US;
    frame(f, BCAST, MAC_B, 64, 80);
    t = rx(4, f, 64, 0);
    now += 100 * US;
    frame(f, MAC_B, MAC_A, 64, 81);
    t = rx(5, f, 64, 0);
    CHECK(icn_model_pending(2) == 2 && icn_model_pending(4) == 0 && icn_model_pending(-1) == 15,
          "static entry kept its mask {2, 3} after a learn from 4");

    /* AGE_TIME 10 us: present up to 3 periods after the learn, gone after 4 */
    start(12, 2);
    wr(FDB_AGE_TIME, 10);
    frame(f, BCAST, MAC_A, 64, 82);
    t = rx(1, f, 64, 0);
    now = t + 20 * US - 64 * SPUR_BYTE - 8 * SPUR_BYTE;
    frame(f, MAC_A, MAC_C, 64, 83);
    rx(2, f, 64, 0);
    CHECK(icn_model_pending(-1) == 13 + 1 && icn_model_pending(1) == 1, "hit 20 us after");

    start(12, 2);
    wr(FDB_AGE_TIME, 10);
    frame(f, BCAST, MAC_A, 64, 84);
    t = rx(1, f, 64, 0);
    now = t + 200 * US;
    frame(f, MAC_A, MAC_C, 64, 85);
    rx(2, f, 64, 0);
    CHECK(icn_model_pending(-1) == 13 + 13, "miss 200 us after, flood");

    start(12, 2);
    wr(FDB_AGE_TIME, 10);
    frame(f, BCAST, MAC_A, 64, 86);
    t = rx(1, f, 64, 0);
    now = t + 35 * US - 72 * SPUR_BYTE;
    frame(f, MAC_A, MAC_C, 64, 87);
    rx(2, f, 64, 0);
    CHECK(icn_model_pending(1) == 1 && icn_model_pending(-1) == 13 + 1,
          "35 us after: port 1 required, flood optional");
}

/* Host injection goes to its mask, never edited */
static void test_host_tx(void)
{
    unsigned char f[64];
    int i;

    start(12, 2);
    frame(f, MAC_A, MAC_B, 64, 90);
    wr(HOST_TX_CTRL, (1 << 3) | (1 << 13) | (2 << 16) | (60u << 20));
    for (i = 0; i < 15; i++)
        wr(HOST_TX_DATA, f[4 * i] | (f[4 * i + 1] << 8) | (f[4 * i + 2] << 16) |
                         ((unsigned)f[4 * i + 3] << 24));
    CHECK(icn_model_pending(-1) == 2, "two copies");
    CHECK(tx(3, f, 64, now + US) == 0, "copy at 3 with FCS appended");
    CHECK(icn_model_reg_write(HOST_TX_DATA, 0, 0xf, 0, now + 2 * US) != 0,
          "a data word past the length must get pslverr");
}

/* A port with transmit disabled counts copies sent to it as PORT_DOWN */
static void test_port_down(void)
{
    unsigned char f[64];
    long long t;
    int p;

    start(12, 2);
    wr(PORT_CTRL(1), 1);
    frame(f, BCAST, MAC_A, 64, 100);
    t = rx(0, f, 64, 0);
    CHECK(icn_model_pending(-1) == 12, "no copy expected on port 1");
    for (p = 2; p < 14; p++)
        out(p, f, 64, t);
    for (p = 0; p < 14; p++) {
        icn_model_counter(p, DROP(ADMISSION), 0);
        icn_model_counter(p, DROP(NO_DESC), 0);
        icn_model_counter(p, DROP(PORT_DOWN), p == 1 || p == 5);
        icn_model_counter(p, TX_UNDERRUN, 0);
        icn_model_counter(p, DROP(NO_BUFFER), 0);
    }
    CHECK(icn_model_report("") == 3,
          "port 5 never down, no copy met it down, and one copy too many there");
}

/* Strict priority: a waiting class 7 frame goes before a waiting class 0 frame */
static void test_priority(void)
{
    unsigned char a[64], b[64], c[64], b_out[64];
    long long ta, tb, tc;
    int wrong;

    for (wrong = 0; wrong < 2; wrong++) {
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 0), 0x7fff, 1);
        frame(a, BCAST, MAC_A, 64, 110);
        frame(c, BCAST, MAC_A, 64, 111);
        tagged(b, BCAST, MAC_B, 7, 1, 64, 112);
        memcpy(b_out, b, 12);
        memcpy(b_out + 12, b + 16, 44);
        memset(b_out + 56, 0, 4);
        fcs(b_out, 64);
        ta = rx(12, a, 64, 0);
        tc = rx(12, c, 64, 0);
        tb = rx(12, b, 64, 0);
        CHECK(out(0, a, 64, ta) == 0, "first frame");
        if (wrong) {
            CHECK(out(0, c, 64, tc) == 0, "class 0 frame");
            CHECK(out(0, b_out, 64, tb) != 0, "class 7 frame waited behind class 0");
        } else {
            CHECK(out(0, b_out, 64, tb) == 0, "class 7 frame first");
            CHECK(out(0, c, 64, tc) == 0, "class 0 frame after");
        }
    }
}

/* Register access rules and VLAN table read-back */
static void test_registers(void)
{
    start(12, 2);
    now += US;
    CHECK(icn_model_reg_read(0x0000, 0x49434e54, 0, now) == 0, "ID");
    CHECK(icn_model_reg_read(0x2000 + 0x100 * 7 + 4 * 20, 0, 1, now) == 0, "counter 20 unmapped");
    CHECK(icn_model_reg_read(0x2000 + 0x100 * 7 + 4 * 19, 0, 1, now) != 0, "counter 19 is mapped");
    CHECK(icn_model_reg_read(0x2000 + 0x100 * 7 + 4 * 12, 0, 0, now) == 0, "counter 12 is mapped");
    CHECK(icn_model_reg_read(0x2000 + 0x100 * 7 + 4 * 31, 0, 0, now) != 0, "counter 31 needs pslverr");
    CHECK(icn_model_reg_read(0x2000 + 0x100 * 7 + 4 * 55, 0, 1, now) == 0, "counter 55 unmapped");
    CHECK(icn_model_reg_read(0x2000 + 0x100 * 7 + 4 * 54, 0, 1, now) != 0, "counter 54 is mapped");
    CHECK(icn_model_reg_read(0x1008 + 0x40 * 9, 0x00fac688, 0, now) == 0, "PCP map reset value");
    CHECK(icn_model_reg_write(0x0000, 0, 0xf, 0, now) != 0, "write to RO needs pslverr");
    CHECK(icn_model_reg_write(0x0000, 0, 0xf, 1, now) == 0, "write to RO with pslverr");
    CHECK(icn_model_reg_write(0x000c, 0x1234, 0x3, 1, now) == 0, "partial strobes get pslverr");
    CHECK(icn_model_reg_read(0x000c, 0, 0, now) == 0, "SCRATCH unchanged by the refused write");
    CHECK(icn_model_reg_read(0xd000, 0, 1, now) == 0, "unmapped region");
    CHECK(icn_model_reg_read(0xd000, 0, 0, now) != 0, "unmapped region without pslverr");
    CHECK(icn_model_reg_read(0x8f00, 0, 1, now) == 0, "gate block 15 unmapped");
    CHECK(icn_model_reg_read(0x805c, 0, 1, now) == 0, "gate offset 0x5c unmapped");
    wr(VLAN_VID, 1);
    wr(VLAN_CMD, 1);
    CHECK(icn_model_reg_read(VLAN_MEMBERS, 0x80003fff, 0, now) == 0, "VID 1 after the walk");
    CHECK(icn_model_reg_read(VLAN_UNTAGGED, 0x3fff, 0, now) == 0, "VID 1 untagged");
    wr(VLAN_VID, 2);
    wr(VLAN_CMD, 1);
    CHECK(icn_model_reg_read(VLAN_MEMBERS, 0, 0, now) == 0, "VID 2 empty");
    CHECK(icn_model_reg_read(VLAN_MEMBERS, 0x3fff, 0, now) != 0, "VID 2 is not VID 1");
}

/* Jabber cut-off, frames while cut off, re-enable */
static void test_jabber(void)
{
    static unsigned char f[2100];

    start(12, 2);
    frame(f, BCAST, MAC_A, 2100, 120);
    rx(3, f, 2100, 0);
    frame(f, BCAST, MAC_A, 64, 121);
    rx(3, f, 64, 0);
    wr(0x1010 + 0x40 * 3, 1);
    rx(3, f, 64, 0);
    CHECK(icn_model_counter(3, DROP(5), 1) == 0, "JABBER");
    CHECK(icn_model_counter(3, 7, 1) == 0, "RX_CUTOFF");
    CHECK(icn_model_counter(3, DROP(RX_DISABLED), 1) == 0, "frame while cut off");
    CHECK(icn_model_counter(3, 8, 1) == 0, "RX_REENABLE");
    CHECK(icn_model_counter(3, RX_FRAMES, 1) == 0, "frame after re-enable");
    CHECK(icn_model_pending(-1) == 13, "only the last frame floods");

    /* The same burst on a trunk is only OVERSIZE */
    frame(f, BCAST, MAC_A, 2100, 122);
    rx(13, f, 2100, 0);
    CHECK(icn_model_counter(13, DROP(OVERSIZE), 1) == 0, "trunks have no jabber guard");
}

/* A VLAN write inside the header window allows the old and the new entry */
static void test_config_race(void)
{
    unsigned char f[64], tag[68];
    long long t;
    int pick;

    for (pick = 0; pick < 2; pick++) {
        start(12, 2);
        frame(f, BCAST, MAC_A, 64, 130);
        memcpy(tag, f, 12);
        tag[12] = 0x81;
        tag[13] = 0x00;
        tag[14] = 0x00;
        tag[15] = 0x01;
        memcpy(tag + 16, f + 12, 48);
        fcs(tag, 68);
        t = rx(0, f, 64, 0);
        now = t + US - 400000;
        vlan(1, 0x3fff, 0x3fff & ~(1 << 1), 1);
        CHECK(pick ? out(1, f, 64, t) == 0 : out(1, tag, 68, t) == 0,
              "old or new untagged mask accepted");
        CHECK(out(2, f, 64, t) == 0, "port 2 untagged either way");
    }
}

/* A frame cut with tx_er is accounted for by TX_UNDERRUN */
static void test_tx_error(void)
{
    unsigned char f[200];
    long long t;

    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
    frame(f, BCAST, MAC_A, 200, 140);
    t = rx(0, f, 200, 0);
    CHECK(icn_model_tx(1, f, 120, ICN_LF_TX_ER, t + US) == 0, "cut frame is a known copy");
    CHECK(icn_model_pending(-1) == 0, "nothing left");
    icn_model_counter(1, DROP(ADMISSION), 0);
    icn_model_counter(1, DROP(NO_DESC), 0);
    icn_model_counter(1, DROP(PORT_DOWN), 0);
    icn_model_counter(1, TX_UNDERRUN, 1);
    icn_model_counter(0, DROP(NO_BUFFER), 0);
    CHECK(icn_model_counter(1, TX_FRAMES, 0) == 0, "cut frame not transmitted whole");
    CHECK(icn_model_report("") == 0, "underrun accounts for the copy");
}


/* Host injection of len bytes with FCS; the host port appends its own */
static void inject(const unsigned char *f, int len, unsigned mask, int cls)
{
    int i;

    wr(HOST_TX_CTRL, mask | ((unsigned)cls << 16) | ((unsigned)(len - 4) << 20));
    for (i = 0; i < (len - 4 + 3) / 4; i++)
        wr(HOST_TX_DATA, f[4 * i] | (f[4 * i + 1] << 8) | (f[4 * i + 2] << 16) |
                         ((unsigned)f[4 * i + 3] << 24));
}

/* The host port gets every frame as it arrived and has no transmit counters */
static void test_host_port(void)
{
    unsigned char f[64];

    start(12, 2);
    vlan(10, 0x7007, 0x0007, 1);
    wr(PORT_VLAN(0), 10 | (5 << 12));
    frame(f, BCAST, MAC_A, 64, 150);
    rx(0, f, 64, 0);
    CHECK(icn_model_pending(14) == 1, "host is a tagged member of VID 10");
    CHECK(icn_model_host_rx(f, 64, 0, now) == 0, "extracted untagged, as it came");
    CHECK(icn_model_counter(14, TX_FRAMES, 0) == 0, "no TX_FRAMES on the host port");
    CHECK(icn_model_counter(14, TX_OCTETS, 0) == 0, "no TX_OCTETS on the host port");
    CHECK(icn_model_counter(14, TX_FRAMES, 1) != 0, "an extraction is not counted");

    /* Layout configuration: bit 14 ignored, absent port 5 counts PORT_DOWN */
    start(4, 1);
    frame(f, MAC_A, MAC_B, 64, 151);
    CHECK(icn_model_reg_write(HOST_TX_CTRL, (1 << 1) | (59u << 20), 0xf, 1, now) == 0,
          "length 59 gets pslverr");
    CHECK(icn_model_reg_write(HOST_TX_CTRL, (1 << 1) | (1519u << 20), 0xf, 0, now) != 0,
          "length 1519 without pslverr is wrong");
    inject(f, 64, (1 << 1) | (1 << 5) | (1 << 14), 0);
    CHECK(icn_model_pending(-1) == 1 && icn_model_pending(1) == 1, "one copy, to port 1");
    CHECK(icn_model_counter(14, RX_FRAMES, 1) == 0, "injected frame received at 14");
    CHECK(icn_model_counter(14, RX_OCTETS, 64) == 0, "with its FCS");
    CHECK(icn_model_counter(5, DROP(PORT_DOWN), 1) == 0, "absent port 5 PORT_DOWN");
    CHECK(icn_model_counter(14, DROP(PORT_DOWN), 0) == 0, "nothing loops back to 14");
}

/* An injected frame for no port but 14 is NO_DEST, and a transmit disable flushes port 14 */
static void test_host_controls(void)
{
    unsigned char f[64], g[64];

    start(12, 2);
    frame(f, MAC_A, MAC_B, 64, 160);
    inject(f, 64, 0, 0);
    inject(f, 64, 1 << 14, 0);
    CHECK(icn_model_pending(-1) == 0, "nothing to send");
    CHECK(icn_model_counter(14, RX_FRAMES, 2) == 0, "both received at 14");
    CHECK(icn_model_counter(14, DROP(NO_DEST), 2) == 0, "both NO_DEST at 14");
    CHECK(icn_model_report("") == 0, "clean");

    start(12, 2);
    frame(f, LLDP, MAC_A, 64, 161);
    frame(g, LLDP, MAC_A, 64, 162);
    rx(12, f, 64, 0);
    rx(12, g, 64, 0);
    now += 5 * US;
    CHECK(icn_model_reg_read(0x6010, 0xc0401, 0, now) == 0, "first frame ready");
    CHECK(icn_model_host_rx(f, 64, 12, now) == 0, "extracted before any disable");
    wr(PORT_CTRL(14), 1);
    wr(PORT_CTRL(14), 3);
    CHECK(icn_model_reg_read(0x6010, 0xc0401, 0, now) == 0, "second frame shown ready");
    CHECK(icn_model_host_rx(g, 64, 12, now) != 0, "queued across a transmit disable");
}

/* Receive disable at the frame start, and inside the header window */
static void test_rx_disable(void)
{
    unsigned char f[200];
    long long t0, t1, t_hdr;
    int late;

    for (late = 0; late < 2; late++) {
        start(12, 2);
        frame(f, BCAST, MAC_A, 200, 160);
        t0 = now;
        t1 = t0 + 208 * SPUR_BYTE;
        t_hdr = t1 - (200 - 64) * SPUR_BYTE;
        icn_model_reg_write(PORT_CTRL(4), 2, 0xf, 0, t_hdr + (late ? 3 : 1) * US);
        icn_model_rx(4, f, 200, 0, t0, t1);
        CHECK(icn_model_counter(4, RX_FRAMES, 1) == 0, "received whole");
        if (late)
            CHECK(icn_model_counter(4, RX_FRAMES, 0) != 0, "disable 3 us past the 64th byte");
        else
            CHECK(icn_model_counter(4, DROP(RX_DISABLED), 1) == 0, "or dropped inside the window");
    }

    start(12, 2);
    wr(PORT_CTRL(4), 2);
    t0 = now;
    icn_model_reg_write(PORT_CTRL(4), 3, 0xf, 0, t0 + 10 * US);
    icn_model_rx(4, f, 200, 0, t0, t0 + 208 * SPUR_BYTE);
    CHECK(icn_model_counter(4, DROP(RX_DISABLED), 1) == 0, "decided at the start");
    CHECK(icn_model_counter(4, RX_FRAMES, 0) == 0, "enable in mid-frame is too late");
}

/* Jabber while disabled still cuts off; re-enables count only after a cut-off */
static void test_reenable(void)
{
    static unsigned char f[2100];

    start(12, 2);
    wr(PORT_REENABLE(5), 3);
    CHECK(icn_model_counter(5, RX_REENABLE, 0) == 0, "receive was not cut off");
    CHECK(icn_model_counter(5, TX_REENABLE, 0) == 0, "transmit was not cut off");
    CHECK(icn_model_counter(5, RX_REENABLE, 1) != 0, "ignored re-enable is not counted");

    wr(PORT_CTRL(3), 2);
    frame(f, BCAST, MAC_A, 2100, 170);
    rx(3, f, 2100, 0);
    wr(PORT_CTRL(3), 3);
    frame(f, BCAST, MAC_A, 64, 171);
    rx(3, f, 64, 0);
    CHECK(icn_model_counter(3, RX_CUTOFF, 1) == 0, "cut off while disabled");
    CHECK(icn_model_counter(3, DROP(RX_DISABLED), 2) == 0, "both frames RX_DISABLED");
    CHECK(icn_model_counter(3, DROP(5), 0) == 0, "no JABBER count");
    wr(PORT_REENABLE(3), 1);
    rx(3, f, 64, 0);
    CHECK(icn_model_counter(3, RX_REENABLE, 1) == 0, "re-enable after the cut-off");
    CHECK(icn_model_counter(3, RX_FRAMES, 1) == 0, "received after it");
}

/* A transmit reset in the first gap bytes may count a whole frame as PORT_DOWN */
static void test_tx_gap(void)
{
    unsigned char f[64];
    long long t, t_line;
    int late;

    for (late = 0; late < 2; late++) {
        start(12, 2);
        vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
        frame(f, BCAST, MAC_A, 64, 180);
        t = rx(0, f, 64, 0);
        tx(1, f, 64, t + US);
        t_line = t + US + 72 * SPUR_BYTE;
        icn_model_port_event(1, ICN_EV_TX_RESET_ON, t_line + (late ? 5 : 2) * SPUR_BYTE);
        icn_model_port_event(1, ICN_EV_TX_RESET_OFF, t_line + 20 * SPUR_BYTE);
        CHECK(icn_model_counter(1, TX_FRAMES, 1) == 0, "counted whole");
        if (late) {
            CHECK(icn_model_counter(1, TX_FRAMES, 0) != 0, "reset after gap byte 3");
        } else {
            CHECK(icn_model_counter(1, TX_FRAMES, 0) == 0, "or not, in gap byte 2");
            icn_model_counter(1, DROP(ADMISSION), 0);
            icn_model_counter(1, DROP(NO_DESC), 0);
            icn_model_counter(1, DROP(PORT_DOWN), 1);
            icn_model_counter(1, TX_UNDERRUN, 0);
            icn_model_counter(0, DROP(NO_BUFFER), 0);
            CHECK(icn_model_report("") == 0, "then as PORT_DOWN");
        }
    }
}

/* TX_MAX_BYTES counts preamble and SFD, and its cut-off takes the port down */
static void test_tx_max_bytes(void)
{
    unsigned char f[200];
    long long t;
    int lost;

    start(12, 2);
    vlan(1, (1 << 5) | (1 << 12), 0x7fff, 1);
    wr(TX_MAX_BYTES, 0x10064);
    CHECK(icn_model_reg_read(TX_MAX_BYTES, 100, 0, now) == 0, "16 bits wide");
    frame(f, BCAST, MAC_A, 92, 190);
    t = rx(12, f, 92, 0);
    CHECK(out(5, f, 92, t) == 0, "92 + 8 bytes is not past 100");
    frame(f, BCAST, MAC_A, 93, 191);
    t = rx(12, f, 93, 0);
    CHECK(out(5, f, 93, t) != 0, "93 + 8 bytes cannot leave whole");

    start(12, 2);
    vlan(1, (1 << 5) | (1 << 12), 0x7fff, 1);
    wr(TX_MAX_BYTES, 100);
    frame(f, BCAST, MAC_A, 200, 192);
    t = rx(12, f, 200, 0);
    CHECK(icn_model_tx(5, f, 92, ICN_LF_TX_ER, t + US) == 0, "cut with tx_er at the limit");
    now = t + US + 200 * SPUR_BYTE;
    frame(f, BCAST, MAC_B, 64, 193);
    rx(12, f, 64, 0);
    CHECK(icn_model_pending(5) == 0, "port down after the cut-off");
    CHECK(icn_model_counter(5, TX_CUTOFF, 1) == 0, "TX_CUTOFF");
    wr(PORT_REENABLE(5), 2);
    CHECK(icn_model_counter(5, TX_REENABLE, 1) == 0, "TX_REENABLE");
    icn_model_counter(5, DROP(ADMISSION), 0);
    icn_model_counter(5, DROP(NO_DESC), 0);
    icn_model_counter(5, DROP(PORT_DOWN), 2);
    icn_model_counter(5, TX_UNDERRUN, 0);
    icn_model_counter(12, DROP(NO_BUFFER), 0);
    CHECK(icn_model_report("") == 0, "cut copy and the copy while down are PORT_DOWN");

    /* A copy ready 4 us after the re-enable must be sent, and may not count as PORT_DOWN */
    for (lost = 0; lost < 2; lost++) {
        start(12, 2);
        vlan(1, (1 << 5) | (1 << 12), 0x7fff, 1);
        wr(TX_MAX_BYTES, 100);
        frame(f, BCAST, MAC_A, 200, 194);
        t = rx(12, f, 200, 0);
        CHECK(icn_model_tx(5, f, 92, ICN_LF_TX_ER, t + US) == 0, "cut with tx_er at the limit");
        now = t + US + 200 * SPUR_BYTE;
        wr(TX_MAX_BYTES, 0x640);
        wr(PORT_REENABLE(5), 2);
        now += 4 * US;
        frame(f, BCAST, MAC_B, 64, 195);
        t = rx(12, f, 64, 0);
        CHECK(icn_model_pending(5) == 1, "a copy after the re-enable");
        if (!lost)
            CHECK(out(5, f, 64, t) == 0, "sent after the re-enable");
        icn_model_counter(5, DROP(ADMISSION), 0);
        icn_model_counter(5, DROP(NO_DESC), 0);
        icn_model_counter(5, DROP(PORT_DOWN), 1 + lost);
        icn_model_counter(5, TX_UNDERRUN, 0);
        icn_model_counter(12, DROP(NO_BUFFER), 0);
        if (lost)
            CHECK(icn_model_report("") != 0, "the copy after the re-enable lost as PORT_DOWN");
        else
            CHECK(icn_model_report("") == 0, "only the cut copy is PORT_DOWN");
    }
}

/* A class 6 frame picked before a class 7 frame was enqueued may go first */
static void test_priority_pick(void)
{
    unsigned char a[200], b[64], c[64], b_out[64], c_out[64];
    long long ta, tc, a_end, tb;

    start(12, 2);
    vlan(1, (1 << 12) | (1 << 0), 0x7fff, 1);
    frame(a, BCAST, MAC_A, 200, 200);
    tagged(c, BCAST, MAC_A, 6, 1, 64, 201);
    tagged(b, BCAST, MAC_B, 7, 1, 64, 202);
    memcpy(b_out, b, 12);
    memcpy(b_out + 12, b + 16, 44);
    memset(b_out + 56, 0, 4);
    fcs(b_out, 64);
    memcpy(c_out, c, 12);
    memcpy(c_out + 12, c + 16, 44);
    memset(c_out + 56, 0, 4);
    fcs(c_out, 64);
    ta = rx(12, a, 200, 0);
    tc = rx(12, c, 64, 0);
    CHECK(tx(0, a, 200, ta + US) == 0, "first frame");
    a_end = ta + US + 208 * SPUR_BYTE;

    /*
     * b ends 8 us into the 9.6 us gap, so it may be enqueued as late as 10 us, after the earliest
     * pick of c at 7.6 us (2 us before c starts on the wire): c may go first
     */
    tb = a_end + 8 * US;
    now = tb - 72 * TRUNK_BYTE;
    icn_model_rx(12, b, 64, 0, now, tb);
    CHECK(tx(0, c_out, 64, a_end + 12 * SPUR_BYTE) == 0, "class 6 picked late in the gap");
    CHECK(out(0, b_out, 64, tb) == 0, "class 7 after it");
    CHECK(tc < tb && icn_model_report("") == 0, "clean");

    /* b ends 2 us into the gap, surely enqueued by 4 us, before any pick of c: b goes first */
    start(12, 2);
    vlan(1, (1 << 12) | (1 << 0), 0x7fff, 1);
    ta = rx(12, a, 200, 0);
    tc = rx(12, c, 64, 0);
    CHECK(tx(0, a, 200, ta + US) == 0, "first frame again");
    a_end = ta + US + 208 * SPUR_BYTE;
    tb = a_end + 2 * US;
    now = tb - 72 * TRUNK_BYTE;
    icn_model_rx(12, b, 64, 0, now, tb);
    CHECK(tx(0, c_out, 64, a_end + 12 * SPUR_BYTE) == 0, "class 6 frame itself matches");
    CHECK(out(0, b_out, 64, a_end + 12 * SPUR_BYTE + 84 * SPUR_BYTE) != 0,
          "class 6 went ahead of an enqueued class 7");
}

/* Merge sublayer, scheduled traffic and shapers */
#define PORT_MM_CTRL(p)     (0x1014 + 0x40 * (p))
#define PORT_MM_STATUS(p)   (0x1018 + 0x40 * (p))
#define PORT_PREEMPT(p)     (0x101c + 0x40 * (p))
#define QUEUE_MAX_SDU(p, c) (0x5800 + 4 * (8 * (p) + (c)))
#define IRQ_STATUS          0x0010
#define IRQ_ENABLE          0x0014
#define TIME_CMD            0x7018
#define TIME_SET_NS         0x7028

#define MM_ASS_ERROR   12
#define MM_SMD_ERROR   13
#define MM_ASS_OK      14
#define MM_FRAG_RX     15
#define MM_FRAG_TX     16
#define MM_HOLD        17
#define MM_VERIFY_FAIL 18
#define TX_OVERRUN     19
#define REASSEMBLY     7
#define RX_RESET       8
#define TX_MAX_SDU     22

static const unsigned char SMD_S[4] = { 0xe6, 0x4c, 0x7f, 0xb3 };
static const unsigned char SMD_C[4] = { 0x61, 0x52, 0x9e, 0x2a };

/* An mPacket body: the fragment count byte if any, the data, and an mCRC unless final */
static int frag(unsigned char *out, int count_code, const unsigned char *d, int n, int final)
{
    int k = 0;
    unsigned c;

    if (count_code >= 0)
        out[k++] = (unsigned char)count_code;
    memcpy(out + k, d, n);
    k += n;
    if (final)
        return k;
    c = (unsigned)crc32(0L, d, (uInt)n);
    out[k++] = c & 0xff;
    out[k++] = (c >> 8) & 0xff;
    out[k++] = ~(c >> 16) & 0xff;
    out[k++] = ~(c >> 24) & 0xff;
    return k;
}

/* Verify or respond body: 60 zero bytes and an mCRC */
static int verify_body(unsigned char *out)
{
    unsigned char z[60];

    memset(z, 0, sizeof(z));
    return frag(out, -1, z, 60, 0);
}

/* mPacket into a port from now; returns its end and moves now past the gap */
static long long rxm(int port, int smd, const unsigned char *d, int len, int flags)
{
    int pre = (smd == 0x61 || smd == 0x52 || smd == 0x9e || smd == 0x2a) ? 6 : 7;
    long long t0 = now, t1 = now + (pre + 1 + len) * byte_ps(port);

    icn_model_rx_mpacket(port, smd, d, len, flags | (pre << 8), t0, t1);
    now = t1 + 12 * byte_ps(port);
    return t1;
}

/* mPacket seen leaving a port at t with pre preamble bytes; returns its end */
static long long txm_end;

static int txm(int port, int smd, const unsigned char *d, int len, int pre, long long t)
{
    if (t > now)
        now = t;
    txm_end = t + (pre + 1 + len) * byte_ps(port);
    line_free[port] = txm_end;
    return icn_model_tx_mpacket(port, smd, d, len, pre << 8, t);
}

/* Express frame with a seven-byte preamble through the mPacket call */
static int txe(int port, const unsigned char *f, int len, long long t)
{
    if (t > now)
        now = t;
    line_free[port] = t + (8 + len) * byte_ps(port);
    return icn_model_tx_mpacket(port, 0xd5, f, len, 7 << 8, t);
}

/* Express frame 0.5 us after it is ready, or 12 byte times after the line's last burst */
static int oute(int port, const unsigned char *f, int len, long long t_ready)
{
    long long t = t_ready + 500000;

    if (line_free[port] + 12 * byte_ps(port) > t)
        t = line_free[port] + 12 * byte_ps(port);
    return txe(port, f, len, t);
}

/* Class 7 frame tagged VID 1: in as tagged, out untagged and padded */
static void express_pair(unsigned char *in, unsigned char *out_frame, const unsigned char *sa,
                         int seed)
{
    tagged(in, BCAST, sa, 7, 1, 64, seed);
    memcpy(out_frame, in, 12);
    memcpy(out_frame + 12, in + 16, 44);
    memset(out_frame + 56, 0, 4);
    fcs(out_frame, 64);
}

/* Spur 1 with preemption active at once (disableVerify) and class 0 preemptable */
static void mm_setup(void)
{
    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1) | (1 << 2), 0x7fff, 1);
    wr(PORT_MM_CTRL(1), 0x00030a03);
    wr(PORT_PREEMPT(1), 0x01);
    now += 1300 * US;
}

/* Merge registers, the new counter map and the drop reason of QUEUE_MAX_SDU */
static void test_mm_registers(void)
{
    start(12, 2);
    now += US;
    CHECK(icn_model_reg_read(PORT_MM_CTRL(3), 0x00030a00, 0, now) == 0, "PORT_MM_CTRL reset");
    CHECK(icn_model_reg_read(PORT_MM_STATUS(3), 0, 0, now) == 0, "PORT_MM_STATUS reset");
    CHECK(icn_model_reg_read(PORT_PREEMPT(3), 0, 0, now) == 0, "PORT_PREEMPT reset");
    CHECK(icn_model_reg_write(PORT_MM_STATUS(3), 0, 0xf, 1, now) == 0, "PORT_MM_STATUS is RO");
    wr(PORT_MM_CTRL(3), 0xfffffff0);
    wr(PORT_PREEMPT(3), 0xffffff0f);
    CHECK(icn_model_reg_read(PORT_MM_CTRL(3), 0x000f7f00, 0, now) == 0, "merge fields only");
    CHECK(icn_model_reg_read(PORT_PREEMPT(3), 0x0f, 0, now) == 0, "eight classes");
    CHECK(icn_model_reg_write(PORT_MM_CTRL(14), 3, 0xf, 0, now) == 0, "host port ignores writes");
    CHECK(icn_model_reg_read(PORT_MM_CTRL(14), 0, 0, now) == 0, "host port reads 0");
    CHECK(icn_model_reg_read(PORT_MM_STATUS(14), 0, 0, now) == 0, "host port status 0");
    CHECK(icn_model_reg_read(PORT_MM_CTRL(14), 0x00030a00, 0, now) != 0, "host has no reset value");
    wr(QUEUE_MAX_SDU(14, 7), 0xffff);
    CHECK(icn_model_reg_read(QUEUE_MAX_SDU(14, 7), 0x7ff, 0, now) == 0, "QUEUE_MAX_SDU 11 bits");
    CHECK(icn_model_reg_read(QUEUE_MAX_SDU(14, 7) + 4, 0, 1, now) == 0, "past the last queue");
    wr(IRQ_ENABLE, 0xffffffff);
    CHECK(icn_model_reg_read(IRQ_ENABLE, 0xfff, 0, now) == 0, "interrupt bits 0 to 11");
    CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) == 0, "no verification failed yet");
    CHECK(icn_model_reg_read(IRQ_STATUS, 0x80, 0, now) != 0, "VERIFY_FAIL without a failure");
    CHECK(icn_model_report("") == 2, "two planted errors");
}

/* One preempted frame on a spur: first fragment, express frame, continuation */
static void test_mm_preempt(void)
{
    unsigned char p[300], x[64], x_out[64], buf[400];
    long long tp, tx_end, s, t;
    int n, variant;

    for (variant = 0; variant < 6; variant++) {
        mm_setup();
        frame(p, BCAST, MAC_A, 300, 30);
        express_pair(x, x_out, MAC_B, 31);
        tp = rx(0, p, 300, 0);
        s = tp + US;

        /* X is received while P's byte 100 is on the wire, so the cut is due at byte 103 */
        tx_end = s + 108 * SPUR_BYTE;
        now = tx_end - 72 * SPUR_BYTE;
        icn_model_rx(2, x, 64, 0, now, tx_end);
        CHECK(out(2, p, 300, tp) == 0, "P whole on a port without preemption");
        CHECK(out(0, x_out, 64, tx_end) == 0, "X on port 0");

        switch (variant) {
        case 0:
            n = frag(buf, -1, p, 103, 0);
            CHECK(txm(1, SMD_S[0], buf, n, 7, s) == 0, "first fragment of 103 bytes");
            CHECK(txe(1, x_out, 64, txm_end + 12 * SPUR_BYTE) == 0, "X between the fragments");
            n = frag(buf, SMD_S[0], p + 103, 197, 1);
            CHECK(txm(1, SMD_C[0], buf, n, 6, line_free[1] + 12 * SPUR_BYTE) == 0,
                  "continuation with the frame FCS");
            CHECK(icn_model_pending(-1) == 0, "all delivered");
            CHECK(icn_model_counter(1, MM_FRAG_TX, 1) == 0, "one continuation sent");
            CHECK(icn_model_counter(1, TX_FRAMES, 2) == 0, "P counts once");
            CHECK(icn_model_counter(1, TX_OCTETS, 364) == 0, "without mCRC or count byte");
            CHECK(icn_model_counter(1, MM_HOLD, 0) == 0, "no hold without a list");
            CHECK(icn_model_report("") == 0, "clean");
            break;
        case 1:
            n = frag(buf, -1, p, 110, 0);
            CHECK(txm(1, SMD_S[0], buf, n, 7, s) == 0, "fragment itself is legal");
            CHECK(txe(1, x_out, 64, txm_end + 12 * SPUR_BYTE) != 0, "cut 7 bytes late");
            break;
        case 2:
            n = frag(buf, -1, p, 50, 0);
            CHECK(txm(1, SMD_S[0], buf, n, 7, s) != 0, "fragment under 60 bytes");
            break;
        case 3:
            n = frag(buf, -1, p, 103, 0);
            CHECK(txm(1, SMD_S[0], buf, n, 7, s) == 0, "first fragment");
            t = txm_end + 12 * SPUR_BYTE;
            n = frag(buf, SMD_S[0], p + 103, 197, 1);
            CHECK(txm(1, SMD_C[0], buf, n, 6, t) != 0, "cut with no express frame after it");
            break;
        case 4:
            CHECK(txm(1, SMD_S[0], p, 300, 7, s) == 0, "P sent whole");
            CHECK(txe(1, x_out, 64, txm_end + 12 * SPUR_BYTE) != 0, "P should have been cut");
            break;
        case 5:
            n = frag(buf, -1, p, 103, 0);
            CHECK(txm(1, SMD_S[0], buf, n, 7, s) == 0, "first fragment");
            CHECK(txe(1, x_out, 64, txm_end + 12 * SPUR_BYTE) == 0, "X");
            n = frag(buf, SMD_S[1], p + 103, 197, 1);
            CHECK(txm(1, SMD_C[0], buf, n, 6, line_free[1] + 12 * SPUR_BYTE) != 0,
                  "fragment count 1 in the first continuation");
            break;
        }
    }
}

/*
 * A frame of the class of a frame open between its fragments waits for its last fragment, also
 * after the class was made express or preemption was disabled. Variants 0 and 1 make class 0
 * express, 2 and 3 clear the enable, and the odd ones send Q ahead of P's continuation.
 */
static void test_mm_open_order(void)
{
    unsigned char p[300], q[100], x[64], x_out[64], buf[400];
    long long tp, tx_end, s;
    int n, variant;

    for (variant = 0; variant < 4; variant++) {
        mm_setup();
        frame(p, BCAST, MAC_A, 300, 50);
        frame(q, MAC_C, MAC_A, 100, 51);
        express_pair(x, x_out, MAC_B, 52);
        tp = rx(0, p, 300, 0);
        s = tp + US;
        tx_end = s + 108 * SPUR_BYTE;
        now = tx_end - 72 * SPUR_BYTE;
        icn_model_rx(2, x, 64, 0, now, tx_end);
        CHECK(out(2, p, 300, tp) == 0, "P on port 2");
        CHECK(out(0, x_out, 64, tx_end) == 0, "X on port 0");
        n = frag(buf, -1, p, 103, 0);
        CHECK(txm(1, SMD_S[0], buf, n, 7, s) == 0, "P cut after 103 bytes");
        CHECK(txe(1, x_out, 64, txm_end + 12 * SPUR_BYTE) == 0, "X between the fragments");

        /* Q of class 0 injected while X is on the wire */
        if (variant < 2)
            wr(PORT_PREEMPT(1), 0x00);
        else
            wr(PORT_MM_CTRL(1), 0x00030a00);
        inject(q, 100, 1 << 1, 0);
        if (variant & 1) {
            CHECK(txe(1, q, 100, line_free[1] + 12 * SPUR_BYTE) != 0,
                  "Q ahead of the rest of P");
            continue;
        }
        n = frag(buf, SMD_S[0], p + 103, 197, 1);
        CHECK(txm(1, SMD_C[0], buf, n, 6, line_free[1] + 12 * SPUR_BYTE) == 0,
              "rest of P as a continuation");
        CHECK(txe(1, q, 100, line_free[1] + 12 * SPUR_BYTE) == 0, "Q after P");
        CHECK(icn_model_pending(-1) == 0, "all delivered");
        CHECK(icn_model_report("") == 0, "clean");
    }
}

/* Delimiters, preamble lengths and the class split while preemption is active */
static void test_mm_class_split(void)
{
    unsigned char p[300], q[300], r[300], x[64], x_out[64];
    long long tp, tq, tr, tx_;

    mm_setup();
    frame(p, BCAST, MAC_A, 300, 40);
    frame(q, BCAST, MAC_A, 300, 41);
    frame(r, BCAST, MAC_A, 300, 43);
    express_pair(x, x_out, MAC_B, 42);
    tp = rx(0, p, 300, 0);
    tq = rx(0, q, 300, 0);
    tr = rx(0, r, 300, 0);
    tx_ = rx(2, x, 64, 0);
    CHECK(out(2, p, 300, tp) == 0 && out(2, q, 300, tq) == 0 && out(2, r, 300, tr) == 0,
          "port 2 copies");
    CHECK(out(0, x_out, 64, tx_) == 0, "port 0 copy");
    CHECK(txe(1, x_out, 64, tx_ + US) == 0, "class 7 goes express");
    CHECK(txe(1, p, 300, line_free[1] + 12 * SPUR_BYTE) != 0, "class 0 may not go express");
    CHECK(txm(1, SMD_S[1], q, 300, 7, line_free[1] + 12 * SPUR_BYTE) == 0, "Q whole, count 1");
    CHECK(txm(1, SMD_S[3], r, 300, 7, line_free[1] + 12 * SPUR_BYTE) != 0,
          "frame count 3 after 1");
    CHECK(icn_model_report("") == 2, "two planted errors");

    mm_setup();
    tp = rx(0, p, 300, 0);
    CHECK(txm(1, SMD_S[0], p, 300, 6, tp + US) != 0, "SMD-S with six preamble bytes");

    /* Without preemption every frame is express */
    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
    wr(PORT_PREEMPT(1), 0x01);
    tp = rx(0, p, 300, 0);
    CHECK(txm(1, SMD_S[0], p, 300, 7, tp + US) != 0, "SMD-S while preemption is off");
    tq = rx(0, q, 300, 0);
    CHECK(oute(1, q, 300, tq) == 0, "class 0 express while preemption is off");
}

/* Verify, respond and status on spur 1, verifyTime 2 ms, verifyLimit 2 */
static void test_mm_verify(void)
{
    unsigned char v[64], p[200], s100[100];
    long long tw, tv1, tv2, tp;
    int n, fail_case;

    n = verify_body(v);
    for (fail_case = 0; fail_case < 2; fail_case++) {
        start(12, 2);
        vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
        wr(PORT_PREEMPT(1), 0x01);
        tw = now + 100000;
        wr(PORT_MM_CTRL(1), 0x00020201);
        now = tw + 5 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(1), 1, 0, now) == 0, "initial");
        tv1 = tw + 10 * US;
        CHECK(txm(1, 0x07, v, n, 7, tv1) == 0, "first verify");
        now = tv1 + 100 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(1), 2, 0, now) == 0, "verifying");
        CHECK(icn_model_reg_read(PORT_MM_STATUS(1), 1, 0, now) != 0, "no longer initial");

        /* Short-frame rule while verifying: 119 bytes of a preemptable class at most */
        frame(p, BCAST, MAC_A, 200, 50);
        frame(s100, BCAST, MAC_A, 100, 51);
        tp = rx(0, p, 200, 0);
        CHECK(oute(1, p, 200, tp) != 0, "200-byte preemptable frame during verify");
        tp = rx(0, s100, 100, 0);
        CHECK(oute(1, s100, 100, tp) == 0, "100-byte preemptable frame during verify");

        if (!fail_case) {
            rxm(1, 0x19, v, n, 0);
            now += 100 * US;
            CHECK(icn_model_reg_read(PORT_MM_STATUS(1), 0x0b, 0, now) == 0, "succeeded, active");
            CHECK(icn_model_counter(1, MM_VERIFY_FAIL, 0) == 0, "no failure");
            CHECK(icn_model_report("") == 2, "two planted errors");
            continue;
        }
        tv2 = tv1 + 2 * 1000 * US;
        CHECK(txm(1, 0x07, v, n, 7, tv1 + 500 * US) != 0, "second verify too early");
        start(12, 2);
        vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
        tw = now + 100000;
        wr(PORT_MM_CTRL(1), 0x00020201);
        tv1 = tw + 10 * US;
        tv2 = tv1 + 2 * 1000 * US;
        CHECK(txm(1, 0x07, v, n, 7, tv1) == 0, "first verify again");
        CHECK(txm(1, 0x07, v, n, 7, tv2) == 0, "second verify after verifyTime");
        now = tv2 + 1900 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(1), 2, 0, now) == 0, "still verifying");
        CHECK(icn_model_reg_read(IRQ_STATUS, 0x80, 0, now) != 0, "VERIFY_FAIL before verifyTime");
        now = tv2 + 2500 * US;
        CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) == 0 &&
              icn_model_reg_read(IRQ_STATUS, 0x80, 0, now) == 0, "failure may be flagged");
        now = tv2 + 3100 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(1), 4, 0, now) == 0, "failed, inactive");
        CHECK(icn_model_reg_read(IRQ_STATUS, 0x80, 0, now) == 0, "VERIFY_FAIL set");
        CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) != 0, "VERIFY_FAIL must be set");
        wr(IRQ_STATUS, 0x80);
        now += US;
        CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) == 0, "cleared by writing 1");
        CHECK(txm(1, 0x07, v, n, 7, now + 10 * US) != 0, "third verify past the limit");
        CHECK(icn_model_counter(1, MM_VERIFY_FAIL, 1) == 0, "one failed verification");

        /* A transmit reset does not restart a failed verification */
        now = txm_end + 100 * US;
        icn_model_port_event(1, ICN_EV_TX_RESET_ON, now);
        icn_model_port_event(1, ICN_EV_TX_RESET_OFF, now + 10 * US);
        now += 200 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(1), 4, 0, now) == 0, "still failed after a transmit reset");
        CHECK(txm(1, 0x07, v, n, 7, now) != 0, "verify after a transmit reset of a failed port");
        CHECK(icn_model_report("") == 4, "four planted errors");
    }

    /* A verify from the link partner gets one respond after the frame in progress */
    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
    wr(PORT_MM_CTRL(1), 0x00030a03);
    now += 10 * US;
    tp = rxm(1, 0x07, v, n, 0);
    CHECK(txm(1, 0x19, v, n, 7, tp + 3 * US) == 0, "respond");
    CHECK(txm(1, 0x19, v, n, 7, txm_end + 20 * US) != 0, "a second respond has no verify");
    rxm(1, 0x07, v, n, 0);
    now += 3 * 1000 * US;
    CHECK(icn_model_reg_read(0x000c, 0, 0, now) == 0, "time passes");
    CHECK(icn_model_report("") == 2, "one stray respond, one verify never answered");

    /* The verify is not sent in time after the enable */
    start(12, 2);
    wr(PORT_MM_CTRL(1), 0x00020201);
    now += 1400 * US;
    CHECK(txm(1, 0x07, v, n, 7, now) != 0, "verify long after the enable");
}

/*
 * A long preemptable frame queued during verify waits for the respond and then goes out as
 * SMD-S. It may start as soon as verification has succeeded, but no later.
 */
static void test_mm_verify_hold(void)
{
    unsigned char v[64], p[300];
    long long tv, tp, tr;
    int n, late;

    n = verify_body(v);
    frame(p, BCAST, MAC_A, 300, 52);
    for (late = 0; late < 2; late++) {
        start(12, 2);
        vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
        wr(PORT_PREEMPT(1), 0x01);
        wr(PORT_MM_CTRL(1), 0x00020201);
        tv = now + 10 * US;
        CHECK(txm(1, 0x07, v, n, 7, tv) == 0, "verify");
        now = txm_end + 20 * US;
        tp = rx(0, p, 300, 0);

        /* The partner answers 200 us after P is stored */
        now = tp + 200 * US;
        tr = rxm(1, 0x19, v, n, 0);
        if (!late) {
            CHECK(txm(1, SMD_S[0], p, 300, 7, tr + 3 * US) == 0, "P held by verify, then SMD-S");
            CHECK(icn_model_report("") == 0, "clean");
        } else {
            CHECK(txm(1, SMD_S[0], p, 300, 7, tr + 50 * US) != 0, "P 50 us after the success");
        }
    }
}

/*
 * On a trunk the respond can come back within a microsecond of the enable. The port's own
 * verify shows that its merge sublayer was enabled by then, so the respond counts.
 */
static void test_mm_trunk_respond(void)
{
    unsigned char v[64];
    long long tw, tr;
    int n;

    n = verify_body(v);
    start(12, 2);
    wr(PORT_PREEMPT(12), 0x01);
    tw = now + 100000;
    wr(PORT_MM_CTRL(12), 0x00030a01);
    CHECK(txm(12, 0x07, v, n, 7, tw + 300000) == 0, "verify 0.3 us after the enable");
    now = txm_end + 12 * TRUNK_BYTE;
    tr = rxm(12, 0x19, v, n, 0);
    CHECK(tr < tw + 2 * US, "respond within 2 us of the enable");
    now = tr + 5 * US;
    CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x0b, 0, now) == 0, "succeeded, active");
    CHECK(icn_model_report("") == 0, "clean");
}

/*
 * addFragSize raised from 0 to 1 shortly before a preemptable frame: its first fragment must
 * reach 124 bytes before the express frame waiting from byte 103 can go.
 */
static void test_mm_frag_size_change(void)
{
    unsigned char p[300], x[64], x_out[64], buf[400];
    long long tp, tx_end, s;
    int n, cut;

    for (cut = 124; cut <= 130; cut += 6) {
        mm_setup();
        wr(PORT_MM_CTRL(1), 0x00030a07);
        now += 25 * US;
        frame(p, BCAST, MAC_A, 300, 53);
        express_pair(x, x_out, MAC_B, 54);
        tp = rx(0, p, 300, 0);
        s = tp + US;
        tx_end = s + 108 * SPUR_BYTE;
        now = tx_end - 72 * SPUR_BYTE;
        icn_model_rx(2, x, 64, 0, now, tx_end);
        CHECK(out(2, p, 300, tp) == 0, "P whole on a port without preemption");
        CHECK(out(0, x_out, 64, tx_end) == 0, "X on port 0");

        n = frag(buf, -1, p, cut, 0);
        CHECK(txm(1, SMD_S[0], buf, n, 7, s) == 0, "first fragment");
        if (cut == 124) {
            CHECK(txe(1, x_out, 64, txm_end + 12 * SPUR_BYTE) == 0, "cut at the 124-byte minimum");
            n = frag(buf, SMD_S[0], p + cut, 300 - cut, 1);
            CHECK(txm(1, SMD_C[0], buf, n, 6, line_free[1] + 12 * SPUR_BYTE) == 0, "continuation");
            CHECK(icn_model_report("") == 0, "clean");
        } else {
            CHECK(txe(1, x_out, 64, txm_end + 12 * SPUR_BYTE) != 0, "cut 6 bytes past the minimum");
        }
    }
}

/* Reassembly of received mPackets at spur 0 and its refusals */
static void test_mm_reassembly(void)
{
    unsigned char p[200], q[200], x[64], buf[300], v[64];
    long long t, lo, hi;
    int n, rule;

    n = verify_body(v);
    for (rule = 0; rule <= 12; rule++) {
        start(12, 2);
        vlan(1, (1 << 0) | (1 << 1), 0x7fff, 1);
        wr(PORT_MM_CTRL(0), 0x00030a03);
        now += 10 * US;
        frame(p, BCAST, MAC_A, 200, 60 + rule);
        frame(q, BCAST, MAC_A, 200, 70 + rule);
        frame(x, BCAST, MAC_B, 64, 80 + rule);

        switch (rule) {
        case 0:
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[0], buf, n, 0);
            t = rx(0, x, 64, 0);
            CHECK(out(1, x, 64, t) == 0, "express frame between fragments forwarded at once");
            n = frag(buf, SMD_S[0], p + 100, 100, 1);
            t = rxm(0, SMD_C[0], buf, n, 0);
            CHECK(out(1, p, 200, t) == 0, "reassembled frame forwarded");
            CHECK(icn_model_counter(0, RX_FRAMES, 2) == 0, "two frames received");
            CHECK(icn_model_counter(0, RX_OCTETS, 264) == 0, "their octets");
            CHECK(icn_model_counter(0, MM_ASS_OK, 1) == 0, "one reassembled");
            CHECK(icn_model_counter(0, MM_FRAG_RX, 1) == 0, "one continuation");
            CHECK(icn_model_counter(0, MM_ASS_ERROR, 0) == 0, "no abort");
            break;
        case 1:
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[1], buf, n, 0);
            t = rxm(0, SMD_S[2], q, 200, 0);
            CHECK(out(1, q, 200, t) == 0, "new frame delivered");
            CHECK(icn_model_counter(0, DROP(REASSEMBLY), 1) == 0, "open frame aborted");
            CHECK(icn_model_counter(0, MM_ASS_ERROR, 1) == 0, "counted once");
            CHECK(icn_model_counter(0, MM_ASS_OK, 0) == 0, "one mPacket is no reassembly");
            break;
        case 2:
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[3], buf, n, 0);
            n = frag(buf, SMD_S[0], p + 100, 100, 1);
            rxm(0, SMD_C[0], buf, n, 0);
            CHECK(icn_model_counter(0, DROP(REASSEMBLY), 1) == 0, "wrong frame count");
            CHECK(icn_model_counter(0, MM_FRAG_RX, 1) == 0, "continuation received");
            CHECK(icn_model_counter(0, RX_FRAMES, 0) == 0, "nothing delivered");
            break;
        case 3:
            n = frag(buf, SMD_S[0], p + 100, 100, 1);
            rxm(0, SMD_C[1], buf, n, 0);
            CHECK(icn_model_counter(0, MM_SMD_ERROR, 1) == 0, "continuation with no frame open");
            CHECK(icn_model_counter(0, MM_SMD_ERROR, 0) != 0, "must be counted");
            CHECK(icn_model_counter_range(0, MM_FRAG_RX, &lo, &hi) == 0 && lo == 1 && hi == 1,
                  "refused continuation counted as received");
            break;
        case 4:
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[0], buf, n, 0);
            rxm(0, 0x33, v, 64, 0);
            n = frag(buf, 0x00, p + 100, 100, 1);
            rxm(0, SMD_C[0], buf, n, 0);
            n = frag(buf, SMD_S[0], p + 100, 100, 1);
            t = rxm(0, SMD_C[0], buf, n, 0);
            CHECK(out(1, p, 200, t) == 0, "open frame survives two bad delimiters");
            CHECK(icn_model_counter(0, MM_SMD_ERROR, 2) == 0, "two refused mPackets");
            CHECK(icn_model_counter(0, MM_ASS_OK, 1) == 0, "then reassembled");
            CHECK(icn_model_counter_range(0, MM_FRAG_RX, &lo, &hi) == 0 && lo == 1 && hi == 1,
                  "bad fragment count byte not counted as received");
            break;
        case 5:
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[0], buf, n, 0);
            n = frag(buf, SMD_S[0], p + 100, 100, 1);
            buf[50] ^= 1;
            rxm(0, SMD_C[0], buf, n, 0);
            CHECK(icn_model_counter(0, DROP(FCS), 1) == 0, "final fragment fails the FCS");
            CHECK(icn_model_counter(0, MM_ASS_ERROR, 0) == 0, "not an abort");
            break;
        case 6:
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[0], buf, n, 0);
            n = frag(buf, SMD_S[0], p + 100, 100, 1);
            rxm(0, SMD_C[0], buf, n, ICN_LF_RX_ER);
            CHECK(icn_model_counter(0, DROP(RX_ERROR), 1) == 0, "rx_er in a continuation");
            CHECK(icn_model_counter(0, MM_ASS_ERROR, 1) == 0, "aborted");
            break;
        case 7:
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[0], buf, n, 0);
            icn_model_port_event(0, ICN_EV_RX_RESET_ON, now);
            icn_model_port_event(0, ICN_EV_RX_RESET_OFF, now + US);
            now += 10 * US;
            CHECK(icn_model_counter(0, DROP(REASSEMBLY), 1) == 0, "receive reset between fragments");
            CHECK(icn_model_counter(0, MM_ASS_ERROR, 1) == 0, "aborted");
            break;
        case 8:
            wr(PORT_MM_CTRL(0), 0x00030a00);
            now += 10 * US;
            rxm(0, SMD_S[0], p, 200, 0);
            CHECK(icn_model_pending(-1) == 0, "false carrier while the merge sublayer is off");
            CHECK(icn_model_counter(0, RX_FRAMES, 0) == 0, "nothing received");
            CHECK(icn_model_counter(0, MM_SMD_ERROR, 0) == 0, "nothing counted");
            break;
        case 9:
            wr(PORT_CTRL(0), 2);
            n = frag(buf, -1, p, 100, 0);
            rxm(0, SMD_S[2], buf, n, 0);
            wr(PORT_CTRL(0), 3);
            n = frag(buf, SMD_S[0], p + 100, 100, 1);
            rxm(0, SMD_C[2], buf, n, 0);
            CHECK(icn_model_counter(0, DROP(RX_DISABLED), 1) == 0, "start fragment while disabled");
            CHECK(icn_model_counter(0, MM_SMD_ERROR, 0) == 0, "its continuation is not counted");
            break;
        case 10:
        case 11:
        case 12:
            /* Receive reset half a clock, 2.5 clocks and 3.5 clocks after the report of the
               fragment's end, which comes on the edge that samples rx_dv low */
            n = frag(buf, -1, p, 100, 0);
            t = rxm(0, SMD_S[0], buf, n, 0);
            t += rule == 10 ? 200000 : rule == 11 ? 1000000 : 1400000;
            icn_model_port_event(0, ICN_EV_RX_RESET_ON, t);
            icn_model_port_event(0, ICN_EV_RX_RESET_OFF, t + US);
            now = t + 10 * US;
            CHECK(icn_model_counter(0, MM_ASS_ERROR, 1) == 0, "aborted");
            if (rule == 10) {
                CHECK(icn_model_counter(0, DROP(REASSEMBLY), 0) == 0, "fragment still in the port");
                CHECK(icn_model_counter(0, DROP(RX_RESET), 1) == 0, "cut by the reset");
            } else if (rule == 11) {
                CHECK(icn_model_counter(0, DROP(RX_RESET), 0) == 0, "either reason, REASSEMBLY");
                CHECK(icn_model_counter(0, DROP(REASSEMBLY), 1) == 0, "either reason, REASSEMBLY");
                CHECK(icn_model_counter(0, DROP(REASSEMBLY), 0) == 0, "either reason, RX_RESET");
                CHECK(icn_model_counter(0, DROP(RX_RESET), 1) == 0, "either reason, RX_RESET");
            } else {
                CHECK(icn_model_counter(0, DROP(RX_RESET), 0) == 0, "fragment has left the port");
                CHECK(icn_model_counter(0, DROP(REASSEMBLY), 1) == 0, "reset between fragments");
            }
            break;
        }
        CHECK(icn_model_report("") == (rule == 3 ? 1 : 0), "reassembly case clean");
    }
}

/* QUEUE_MAX_SDU refuses a copy at admission as TX_MAX_SDU */
static void test_max_sdu(void)
{
    unsigned char a[200], b[100];
    long long ta, tb;

    start(12, 2);
    vlan(1, (1 << 0) | (1 << 1) | (1 << 2), 0x7fff, 1);
    wr(QUEUE_MAX_SDU(1, 0), 100);
    frame(a, BCAST, MAC_A, 200, 90);
    frame(b, BCAST, MAC_A, 100, 91);
    ta = rx(0, a, 200, 0);
    tb = rx(0, b, 100, 0);
    CHECK(icn_model_pending(1) == 1, "only the 100-byte copy waits on port 1");
    CHECK(out(2, a, 200, ta) == 0 && out(2, b, 100, tb) == 0, "port 2 has no limit");
    CHECK(out(1, b, 100, tb) == 0, "a frame of exactly the limit passes");
    CHECK(out(1, a, 200, ta) != 0, "refused copy sent");
    CHECK(icn_model_counter(1, DROP(TX_MAX_SDU), 1) == 0, "TX_MAX_SDU at the egress port");
    CHECK(icn_model_counter(0, DROP(TX_MAX_SDU), 0) == 0, "not at the ingress port");
    icn_model_counter(1, DROP(ADMISSION), 0);
    icn_model_counter(1, DROP(NO_DESC), 0);
    icn_model_counter(1, DROP(PORT_DOWN), 0);
    icn_model_counter(1, TX_UNDERRUN, 0);
    icn_model_counter(0, DROP(NO_BUFFER), 0);
    CHECK(icn_model_report("") == 1, "one planted error");
}

/* Gate engine registers of port p */
#define GATE(p, off)         (0x8000 + 0x100 * (p) + (off))
#define GATE_CMD             0x00
#define GATE_STATUS          0x04
#define ADMIN_BASE_NS        0x10
#define ADMIN_CYCLE_TIME     0x14
#define ADMIN_LIST_LEN       0x1c
#define LIST_INDEX           0x20
#define LIST_GATES           0x24
#define LIST_INTERVAL        0x28
#define LIST_CMD             0x2c
#define GATE_CHANGE_ERRORS   0x30
#define OPER_CYCLE_TIME      0x4c
#define OPER_LIST_LEN        0x54
#define CBS_ENABLE           0x58
#define CBS_CREDIT(c)        (0x60 + 4 * (c))
#define CBS_IDLE_SLOPE(c)    (0x80 + 16 * (c))
#define CBS_SEND_SLOPE(c)    (0x84 + 16 * (c))
#define CBS_HI_CREDIT(c)     (0x88 + 16 * (c))
#define CBS_LO_CREDIT(c)     (0x8c + 16 * (c))

/* PTP nanoseconds equal simulation nanoseconds from here on, the rate after reset */
static void ptp_align(void)
{
    icn_model_ptp_sample(now, now / 1000000000000LL, (now / 1000) % 1000000000LL);
}

/* Admin list of port p from (operation, gates, interval) triples, then ConfigChange */
static void gate_list(int p, const unsigned *entries, int count, unsigned cycle_ns,
                      unsigned base_ns)
{
    int i;

    for (i = 0; i < count; i++) {
        wr(GATE(p, LIST_INDEX), i);
        wr(GATE(p, LIST_GATES), entries[3 * i + 1] | (entries[3 * i] << 16));
        wr(GATE(p, LIST_INTERVAL), entries[3 * i + 2]);
        wr(GATE(p, LIST_CMD), 2);
    }
    wr(GATE(p, ADMIN_BASE_NS), base_ns);
    wr(GATE(p, ADMIN_CYCLE_TIME), cycle_ns);
    wr(GATE(p, ADMIN_LIST_LEN), count);
    wr(GATE(p, GATE_CMD), 1);
}

/* A frame into trunk 13 that ends at t_end */
static void rx_at(int port, const unsigned char *f, int len, long long t_end)
{
    now = t_end - (8 + len) * byte_ps(port);
    rx(port, f, len, 0);
}

/*
 * Trunk 12 runs class 7 alone for 200 us, then classes 0 to 6 for 300 us, in cycles of
 * 500 us from PTP time 1 ms.
 */
static const unsigned two_windows[] = { 0, 0x80, 200000, 0, 0x7f, 300000 };

static void gate_setup(void)
{
    start(12, 2);
    vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
    ptp_align();
    gate_list(12, two_windows, 2, 500000, 1000000);
}

static void test_gate_list(void)
{
    unsigned char a[64], b[1500];
    int variant;

    frame(a, BCAST, MAC_A, 64, 100);
    frame(b, BCAST, MAC_A, 1500, 101);
    for (variant = 0; variant < 5; variant++) {
        gate_setup();
        CHECK(icn_model_reg_read(GATE(12, GATE_STATUS), 0x0000ff01, 0, now) == 0,
              "pending, every gate open");
        CHECK(icn_model_reg_write(GATE(12, ADMIN_CYCLE_TIME), 1000, 0xf, 0, now) != 0,
              "admin registers locked while pending");
        CHECK(icn_model_reg_write(GATE(12, ADMIN_CYCLE_TIME), 1000, 0xf, 1, now) == 0,
              "with pslverr");

        /* Class 0 arrives in the class 7 window and waits for 1.2 ms */
        rx_at(13, a, 64, 1050 * US);
        CHECK(icn_model_reg_read(GATE(12, GATE_STATUS), 0x00008002, 0, now) == 0,
              "list running, entry 0");
        switch (variant) {
        case 0:
            CHECK(tx(12, a, 64, 1200 * US + 100000) == 0, "class 0 at the opening");
            CHECK(icn_model_reg_read(GATE(12, OPER_CYCLE_TIME), 500000, 0, now) == 0,
                  "operational cycle time");
            CHECK(icn_model_reg_read(GATE(12, OPER_LIST_LEN), 2, 0, now) == 0, "operational length");
            wr(GATE(12, LIST_INDEX), 1);
            wr(GATE(12, LIST_CMD), 1);
            CHECK(icn_model_reg_read(GATE(12, LIST_GATES), 0, 0, now) == 0,
                  "admin half holds the old operational list");
            wr(GATE(12, LIST_INDEX), 0x101);
            wr(GATE(12, LIST_CMD), 1);
            CHECK(icn_model_reg_read(GATE(12, LIST_GATES), 0x7f, 0, now) == 0,
                  "operational entry 1");
            CHECK(icn_model_reg_write(GATE(12, LIST_CMD), 2, 0xf, 1, now) == 0,
                  "writing an operational entry");

            /* 1,500 bytes need 12.56 us of the class window: not at 1.495 ms, at 1.7 ms */
            rx_at(13, b, 1500, 1495 * US);
            CHECK(tx(12, b, 1500, 1700 * US + 200000) == 0, "long frame in the next window");
            CHECK(icn_model_counter(12, TX_OVERRUN, 0) == 0, "no overrun");

            /* A base time in the past is refused */
            wr(GATE(12, ADMIN_BASE_NS), 0);
            wr(GATE(12, GATE_CMD), 1);
            CHECK(icn_model_reg_read(GATE(12, GATE_CHANGE_ERRORS), 1, 0, now) == 0, "refused");
            CHECK(icn_model_report("") == 1, "one planted error");
            break;
        case 1:
            CHECK(tx(12, a, 64, 1100 * US) != 0, "class 0 while its gate is closed");
            break;
        case 2:
            CHECK(tx(12, a, 64, 1210 * US) != 0, "class 0 10 us after its gate opened");
            break;
        case 3:
            CHECK(tx(12, a, 64, 1200 * US + 100000) == 0, "class 0 at the opening");
            rx_at(13, b, 1500, 1495 * US);
            CHECK(tx(12, b, 1500, 1495 * US + 200000) != 0, "long frame that does not fit");
            break;
        case 4:
            /* A PTP set stops the list, every gate opens */
            wr(TIME_SET_NS, 5000);
            wr(TIME_CMD, 2);
            icn_model_ptp_sample(now + 200000, 0, 5200);
            CHECK(tx(12, a, 64, now + US) == 0, "gates open after the PTP set");
            CHECK(icn_model_reg_read(GATE(12, GATE_STATUS), 0x0000ff00, 0, now) == 0,
                  "list stopped");
            CHECK(icn_model_report("") == 1, "one planted error before the stop");
            break;
        }
    }

    /* A base time less than 1 us ahead is refused, and changes nothing */
    start(12, 2);
    vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
    ptp_align();
    gate_list(12, two_windows, 2, 500000, (unsigned)(now / 1000) + 1000);
    CHECK(icn_model_reg_read(GATE(12, GATE_CHANGE_ERRORS), 1, 0, now) == 0, "too close, refused");
    CHECK(icn_model_reg_read(GATE(12, GATE_STATUS), 0x0000ff00, 0, now) == 0, "nothing pending");
    wr(GATE(12, ADMIN_LIST_LEN), 65);
    wr(GATE(12, ADMIN_BASE_NS), 900000000);
    wr(GATE(12, GATE_CMD), 1);
    CHECK(icn_model_reg_read(GATE(12, GATE_CHANGE_ERRORS), 2, 0, now) == 0, "65 entries refused");
}

/*
 * Hold on trunk 12 with preemption active and class 0 preemptable: SetAndReleaseMAC with every
 * gate open for 100 us, then SetAndHoldMAC with class 7 alone for 50 us, from 1 ms. Hold rises
 * 193 byte times (1.544 us) before each SetAndHoldMAC entry.
 */
static const unsigned hold_list[] = { 2, 0xff, 100000, 1, 0x80, 50000 };

static void test_gate_hold(void)
{
    unsigned char p[1000], buf[1100];
    long long s;
    int n, variant;

    frame(p, BCAST, MAC_A, 1000, 110);
    for (variant = 0; variant < 3; variant++) {
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
        wr(PORT_MM_CTRL(12), 0x00030a03);
        wr(PORT_PREEMPT(12), 0x01);
        ptp_align();
        gate_list(12, hold_list, 2, 150000, 1000000);
        now = 1050 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x0d, 0, now) == 0, "active, hold clear");
        rx_at(13, p, 1000, 1095 * US);
        s = 1095 * US + 100000;
        switch (variant) {
        case 0:
            /* Cut soon after hold rises at 1.098456 ms, resumed when it is released */
            n = frag(buf, -1, p, 420, 0);
            CHECK(txm(12, SMD_S[0], buf, n, 7, s) == 0, "fragment ended by hold");
            now = 1120 * US;
            CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x1d, 0, now) == 0, "hold asserted");
            n = frag(buf, SMD_S[0], p + 420, 580, 1);
            CHECK(txm(12, SMD_C[0], buf, n, 6, 1150 * US + 100000) == 0, "resumed after release");
            now = 1260 * US;
            CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x1d, 0, now) == 0, "hold again in cycle 2");
            CHECK(icn_model_counter(12, MM_HOLD, 2) == 0, "two rises of hold by 1.26 ms");
            CHECK(icn_model_counter(12, MM_FRAG_TX, 1) == 0, "one continuation");
            CHECK(icn_model_counter(12, TX_OVERRUN, 0) == 0, "no overrun");
            CHECK(icn_model_report("") == 0, "clean");
            break;
        case 1:
            n = frag(buf, -1, p, 420, 0);
            CHECK(txm(12, SMD_S[0], buf, n, 7, s) == 0, "fragment ended by hold");
            n = frag(buf, SMD_S[0], p + 420, 580, 1);
            CHECK(txm(12, SMD_C[0], buf, n, 6, 1120 * US) != 0, "resumed while hold is asserted");
            break;
        case 2:
            CHECK(txm(12, SMD_S[0], p, 1000, 7, s) != 0, "not cut although hold rose");
            break;
        }
    }
}

/* Egress copy of a tagged frame on a port that untags it */
static void untag(const unsigned char *in, int len, unsigned char *out)
{
    memcpy(out, in, 12);
    memcpy(out + 12, in + 16, len - 16);
    fcs(out, len - 4);
}

/*
 * Trunk 12 with preemption active, class 0 preemptable and class 7 closed from 44 to 64 us
 * of every 100 us cycle. Express frame X1 cuts P and is on the wire until 1041.124 us, so the
 * express path can pick X2 only after that. A 300-byte X2 no longer fits before the close by
 * then, so P's continuation may go whole and X2 waits for the opening. A 64-byte X2 still
 * fits and should have cut the continuation.
 */
static const unsigned express_close[] = { 0, 0xff, 44000, 0, 0x7f, 20000, 0, 0xff, 36000 };

static void test_gate_express_busy(void)
{
    unsigned char p[1500], x1[600], x1_out[596], x2[300], x2_out[296], buf[1600];
    long long s, x1_start;
    int n, variant;

    frame(p, BCAST, MAC_A, 1500, 130);
    tagged(x1, BCAST, MAC_B, 7, 1, 600, 131);
    untag(x1, 600, x1_out);
    for (variant = 0; variant < 2; variant++) {
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
        wr(PORT_MM_CTRL(12), 0x00030a03);
        wr(PORT_PREEMPT(12), 0x01);
        ptp_align();
        gate_list(12, express_close, 3, 100000, 1000000);
        rx_at(13, p, 1500, 1030 * US);
        rx_at(13, x1, 600, 1036 * US);
        if (variant == 0) {
            tagged(x2, BCAST, MAC_C, 7, 1, 300, 132);
            untag(x2, 300, x2_out);
            rx_at(13, x2, 300, 1038600000LL);
        } else {
            express_pair(x2, x2_out, MAC_C, 133);
            rx_at(13, x2, 64, 1038600000LL);
        }

        s = 1030 * US + 500000;
        n = frag(buf, -1, p, 700, 0);
        CHECK(txm(12, SMD_S[0], buf, n, 7, s) == 0, "P cut for X1 after 700 bytes");
        x1_start = txm_end + 12 * TRUNK_BYTE;
        CHECK(txe(12, x1_out, 596, x1_start) == 0, "X1 between the fragments");
        n = frag(buf, SMD_S[0], p + 700, 800, 1);
        CHECK(txm(12, SMD_C[0], buf, n, 6, line_free[12] + 12 * TRUNK_BYTE) == 0,
              "continuation sent whole");
        if (variant == 0) {
            CHECK(txe(12, x2_out, 296, 1064 * US + 500000) == 0, "X2 at the opening");
            CHECK(icn_model_report("") == 0, "clean");
        } else {
            CHECK(txe(12, x2_out, 64, line_free[12] + 12 * TRUNK_BYTE) != 0,
                  "continuation should have been cut for X2");
        }
    }
}

/*
 * Trunk 12 with class 7 open only in the first 200 us of each 500 us cycle. A class 0 frame
 * that starts 0.8 us before class 7 closes may have been chosen when the waiting class 7 frame
 * no longer fitted, so it is not surely an inversion; one that starts 3 us before the close is.
 */
static const unsigned seven_first[] = { 0, 0xff, 200000, 0, 0x7f, 300000 };

static void test_gate_inversion(void)
{
    unsigned char a[64], b[64], b_out[64];
    int variant;

    frame(a, BCAST, MAC_A, 64, 140);
    tagged(b, BCAST, MAC_B, 7, 1, 64, 141);
    memcpy(b_out, b, 12);
    memcpy(b_out + 12, b + 16, 44);
    memset(b_out + 56, 0, 4);
    fcs(b_out, 64);
    for (variant = 0; variant < 2; variant++) {
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
        ptp_align();
        gate_list(12, seven_first, 2, 500000, 1000000);
        rx_at(13, b, 64, 1190 * US);
        rx_at(13, a, 64, variant ? 1196 * US : 1198 * US + 200000);
        CHECK(tx(12, a, 64, variant ? 1197 * US : 1199 * US + 200000) == 0, "class 0 frame");
        if (variant) {
            CHECK(tx(12, b_out, 64, 1500 * US + 100000) != 0, "class 7 passed over while it fitted");
        } else {
            CHECK(tx(12, b_out, 64, 1500 * US + 100000) == 0, "class 7 in the next window");
            CHECK(icn_model_report("") == 0, "clean");
        }
    }
}

/*
 * Only the head of a class's queue is offered. A 1,500-byte class 7 frame that no longer fits
 * before 1.2 ms holds back the 64-byte class 7 frame behind it, so a class 0 frame may go at
 * 1.197 ms although the short frame alone would have fitted.
 */
static void test_gate_head_of_line(void)
{
    unsigned char a[64], l[1500], l_out[1496], x[64], x_out[64];

    frame(a, BCAST, MAC_A, 64, 142);
    tagged(l, BCAST, MAC_B, 7, 1, 1500, 143);
    untag(l, 1500, l_out);
    express_pair(x, x_out, MAC_C, 144);
    start(12, 2);
    vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
    ptp_align();
    gate_list(12, seven_first, 2, 500000, 1000000);
    rx_at(13, l, 1500, 1190 * US);
    rx_at(13, x, 64, 1190 * US + 700000);
    rx_at(13, a, 64, 1196 * US);
    CHECK(tx(12, a, 64, 1197 * US) == 0, "class 0 frame");
    CHECK(tx(12, l_out, 1496, 1500 * US + 100000) == 0, "long class 7 frame in the next window");
    CHECK(tx(12, x_out, 64, line_free[12] + 12 * TRUNK_BYTE) == 0, "short class 7 frame behind it");
    CHECK(icn_model_report("") == 0, "clean");
}

/*
 * Hold across swaps on trunk 12: a list of one SetAndHoldMAC entry from 1 ms, then at 1.2 ms a
 * list that starts with SetAndHoldMAC (hold stays, no new rise) or with SetGateStates (hold
 * falls at the swap and rises again ahead of the second entry, and SetGateStates keeps it).
 */
static const unsigned hold_only[] = { 1, 0xff, 100000 };
static const unsigned hold_first[] = { 1, 0xff, 50000, 0, 0xff, 50000 };
static const unsigned hold_second[] = { 0, 0xff, 50000, 1, 0xff, 50000 };

static void test_gate_hold_swap(void)
{
    int variant;

    for (variant = 0; variant < 3; variant++) {
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
        wr(PORT_MM_CTRL(12), 0x00030a03);
        wr(PORT_PREEMPT(12), 0x01);
        ptp_align();
        gate_list(12, hold_only, 1, 100000, 1000000);
        now = 1050 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x1d, 0, now) == 0, "hold asserted");
        gate_list(12, variant == 2 ? hold_second : hold_first, 2, 100000, 1200000);
        now = 1240 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(12), variant == 2 ? 0x0d : 0x1d, 0, now) == 0,
              "hold after the swap");
        now = 1300 * US;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x1d, 0, now) == 0, "hold at 1.3 ms");
        switch (variant) {
        case 0:
            CHECK(icn_model_counter(12, MM_HOLD, 1) == 0, "hold kept by the swap");
            CHECK(icn_model_report("") == 0, "clean");
            break;
        case 1:
            CHECK(icn_model_counter(12, MM_HOLD, 2) != 0, "a rise at a swap that keeps hold");
            break;
        case 2:
            CHECK(icn_model_counter(12, MM_HOLD, 2) == 0, "released by the swap, then a rise");
            CHECK(icn_model_report("") == 0, "clean");
            break;
        }
    }
}

/*
 * Class 6 of trunk 12 shaped to 100 Mb/s banks about 800 bits behind a class 7 frame. Its
 * only frame then leaves the queue at its dequeue, which sets the credit to 0 before the
 * preamble, so the frame's spend of about 7,258 bits is taken from 0.
 */
static void test_cbs_dequeue(void)
{
    unsigned char a[1000], c[1000];
    long long tc, t_end_c, t_start_a, t_end_a;

    tagged(c, BCAST, MAC_A, 7, 1, 1000, 122);
    tagged(a, BCAST, MAC_A, 6, 1, 1000, 123);
    start(12, 2);
    vlan(1, (1 << 12) | (1 << 13), 0, 1);
    wr(GATE(12, CBS_IDLE_SLOPE(6)), 262144);
    wr(GATE(12, CBS_SEND_SLOPE(6)), 2359296);
    wr(GATE(12, CBS_HI_CREDIT(6)), 100000);
    wr(GATE(12, CBS_LO_CREDIT(6)), 100000);
    wr(GATE(12, CBS_ENABLE), 1 << 6);
    now += 10 * US;
    tc = rx(13, c, 1000, 0);
    now = tc - 1000 * TRUNK_BYTE;
    rx(13, a, 1000, 0);
    CHECK(tx(12, c, 1000, tc + 500000) == 0, "class 7 frame first");
    t_end_c = tc + 500000 + 1008 * TRUNK_BYTE;
    t_start_a = t_end_c + 12 * TRUNK_BYTE + 200000;
    CHECK(tx(12, a, 1000, t_start_a) == 0, "class 6 frame after it");
    t_end_a = t_start_a + 1008 * TRUNK_BYTE;

    now = t_end_a + 1000;
    CHECK(icn_model_reg_read(GATE(12, CBS_CREDIT(6)), (unsigned)(-7258 * 4096), 0, now) == 0,
          "spend taken from 0 after the dequeue");
    CHECK(icn_model_reg_read(GATE(12, CBS_CREDIT(6)), (unsigned)(-5000 * 4096), 0, now) != 0,
          "credit kept from before the dequeue");
    CHECK(icn_model_reg_read(GATE(12, CBS_CREDIT(6)), 0, 0, now) != 0, "credit is not 0");
}

/* Class 6 of trunk 12 shaped to 100 Mb/s: the second of two 1,000-byte frames waits for credit */
static void test_cbs(void)
{
    unsigned char a[1000], b[1000], a_out[1000], b_out[1000];
    long long ta, t_end_a;
    int variant;

    tagged(a, BCAST, MAC_A, 6, 1, 1000, 120);
    tagged(b, BCAST, MAC_A, 6, 1, 1000, 121);
    memcpy(a_out, a, 1000);
    memcpy(b_out, b, 1000);
    for (variant = 0; variant < 3; variant++) {
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0, 1);
        wr(GATE(12, CBS_IDLE_SLOPE(6)), 262144);
        wr(GATE(12, CBS_SEND_SLOPE(6)), 2359296);
        wr(GATE(12, CBS_HI_CREDIT(6)), 100000);
        wr(GATE(12, CBS_LO_CREDIT(6)), 100000);
        wr(GATE(12, CBS_ENABLE), 1 << 6);
        now += 10 * US;
        ta = rx(13, a, 1000, 0);
        rx(13, b, 1000, 0);
        CHECK(tx(12, a_out, 1000, ta + 500000) == 0, "first frame at once");
        t_end_a = ta + 500000 + 1008 * TRUNK_BYTE;

        /* About 7,230 bits spent, won back at 0.1 bit/ns in about 72.3 us */
        now = t_end_a + 1000;
        CHECK(icn_model_reg_read(GATE(12, CBS_CREDIT(6)), (unsigned)(-7230 * 4096), 0, now) == 0,
              "credit after the first frame");
        CHECK(icn_model_reg_read(GATE(12, CBS_CREDIT(6)), 0, 0, now) != 0, "credit is not 0");
        switch (variant) {
        case 0:
            /* Read 2 us into the second frame, which the model learns of only at its end */
            now = t_end_a + 75 * US;
            CHECK(icn_model_reg_read(GATE(12, CBS_CREDIT(6)), (unsigned)(-1730 * 4096), 0, now) == 0,
                  "credit while a frame is on the wire");
            CHECK(icn_model_reg_read(GATE(12, CBS_CREDIT(6)), (unsigned)(-20000 * 4096), 0, now) != 0,
                  "credit below any frame's spend");
            CHECK(tx(12, b_out, 1000, t_end_a + 73 * US) == 0, "second frame when credit is back");
            CHECK(icn_model_report("") == 2, "two planted errors");
            break;
        case 1:
            CHECK(tx(12, b_out, 1000, t_end_a + 30 * US) != 0, "second frame on negative credit");
            break;
        case 2:
            CHECK(tx(12, b_out, 1000, t_end_a + 85 * US) != 0, "second frame late");
            break;
        }
    }
}

/* Receive and transmit timestamps against the PTP time */
#define HOST_RX_TS_SEC_HI 0x9000
#define HOST_RX_TS_SEC_LO 0x9004
#define HOST_RX_TS_NS     0x9008
#define HOST_TX_TS_STATUS 0x9010
#define HOST_TX_TS_SEC_HI 0x9014
#define HOST_TX_TS_SEC_LO 0x9018
#define HOST_TX_TS_NS     0x901c
#define HOST_TX_TS_INFO   0x9020
#define HOST_TX_TS_POP    0x9024
#define HOST_TX_TS_NEXT   0x9028
#define RX_PHY_LATENCY(p) (0x9100 + 8 * (p))
#define TX_PHY_LATENCY(p) (0x9104 + 8 * (p))

static void test_timestamps(void)
{
    unsigned char f[64], g[64];
    long long t0, ts, want;
    int i, wrong;

    for (wrong = 0; wrong < 2; wrong++) {
        start(12, 2);
        ptp_align();
        wr(RX_PHY_LATENCY(0), 100 << 16);
        wr(TX_PHY_LATENCY(12), (50 << 16) | 0x8000);
        now += 2 * US;

        /* A trapped frame from spur 0: its SFD's last nibble is sampled 15 nibbles in */
        frame(f, LLDP, MAC_A, 64, 130);
        t0 = now;
        rx(0, f, 64, 0);
        want = (t0 + 15 * 400000) / 1000 - 100 + (wrong ? 10 : 0);
        CHECK(icn_model_reg_read(HOST_RX_TS_SEC_HI, 0, 0, now) == 0, "seconds high");
        CHECK(icn_model_reg_read(HOST_RX_TS_SEC_LO, 0, 0, now) == 0, "seconds low");
        CHECK(icn_model_reg_read(HOST_RX_TS_NS, 0x80000000u | (unsigned)want, 0, now) == 0,
              "nanoseconds");
        CHECK(icn_model_host_rx(f, 64, 0, now) == wrong, wrong ? "timestamp 10 ns off"
                                                                 : "receive timestamp");

        /* An injected frame asking for its transmit timestamp, sent on trunk 12 */
        frame(g, BCAST, MAC_B, 64, 131);
        wr(HOST_TX_CTRL, (1 << 12) | (1u << 19) | (60u << 20));
        for (i = 0; i < 15; i++)
            wr(HOST_TX_DATA, g[4 * i] | g[4 * i + 1] << 8 | g[4 * i + 2] << 16 |
               (unsigned)g[4 * i + 3] << 24);
        CHECK(icn_model_reg_read(HOST_TX_TS_NEXT, 1, 0, now) == 0, "tag 0 taken");
        CHECK(icn_model_reg_read(HOST_TX_TS_STATUS, 0, 0, now) == 0, "nothing sent yet");
        ts = now + US;
        CHECK(tx(12, g, 64, ts) == 0, "injected copy");
        now = ts + 2 * US;
        want = (ts + 7 * TRUNK_BYTE) / 1000 + 50 + (wrong ? 10 : 0);
        CHECK(icn_model_reg_read(HOST_TX_TS_STATUS, 0x101, 0, now) == 0, "one entry");
        CHECK(icn_model_reg_read(HOST_TX_TS_SEC_HI, 0, 0, now) == 0, "seconds high");
        CHECK(icn_model_reg_read(HOST_TX_TS_SEC_LO, 0, 0, now) == 0, "seconds low");
        CHECK(icn_model_reg_read(HOST_TX_TS_NS, (unsigned)want, 0, now) == wrong,
              wrong ? "transmit timestamp 10 ns off" : "transmit timestamp");
        CHECK(icn_model_reg_read(HOST_TX_TS_INFO, 12, 0, now) == 0, "port 12, tag 0");
        wr(HOST_TX_TS_POP, 1);
        CHECK(icn_model_reg_read(HOST_TX_TS_STATUS, 0, 0, now) == 0, "popped");
        CHECK(icn_model_reg_read(HOST_TX_TS_STATUS, 0x101, 0, now) != 0, "not still there");
        CHECK(icn_model_report("") == (wrong ? 3 : 1), "planted errors");
    }
}

/*
 * Transmit timestamp entries of one injected frame sent on both trunks. Delimiters 40 ns apart
 * may be added in either order; 300 ns apart they may not. TX_TS follows every entry.
 */
static int tx_ts_entry(int port, long long point, int tag)
{
    int errors = icn_model_errors();

    icn_model_reg_read(HOST_TX_TS_SEC_HI, 0, 0, now);
    icn_model_reg_read(HOST_TX_TS_SEC_LO, 0, 0, now);
    icn_model_reg_read(HOST_TX_TS_NS, (unsigned)(point / 1000), 0, now);
    icn_model_reg_read(HOST_TX_TS_INFO, (unsigned)(port | tag << 8), 0, now);
    wr(HOST_TX_TS_POP, 1);
    return icn_model_errors() != errors;
}

static void test_timestamp_order(void)
{
    unsigned char g[64];
    long long t12, t13;
    int i, apart;

    for (apart = 0; apart < 2; apart++) {
        start(12, 2);
        ptp_align();
        now += 2 * US;
        frame(g, BCAST, MAC_B, 64, 132);
        wr(HOST_TX_CTRL, (3 << 12) | (1u << 19) | (60u << 20));
        for (i = 0; i < 15; i++)
            wr(HOST_TX_DATA, g[4 * i] | g[4 * i + 1] << 8 | g[4 * i + 2] << 16 |
               (unsigned)g[4 * i + 3] << 24);
        CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) == 0, "no TX_TS before a delimiter");
        t12 = now + US;
        t13 = t12 + (apart ? 300000 : 40000);
        CHECK(tx(12, g, 64, t12) == 0, "copy on trunk 12");
        CHECK(tx(13, g, 64, t13) == 0, "copy on trunk 13");
        now = t13 + 2 * US;
        CHECK(icn_model_reg_read(HOST_TX_TS_STATUS, 0x201, 0, now) == 0, "two entries");
        CHECK(icn_model_reg_read(IRQ_STATUS, 0x400, 0, now) == 0, "TX_TS set");
        CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) != 0, "TX_TS must be set");
        wr(IRQ_STATUS, 0x400);
        CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) == 0, "TX_TS cleared");
        if (apart) {
            CHECK(tx_ts_entry(13, t13 + 7 * TRUNK_BYTE, 0) != 0, "trunk 13 first, 300 ns later");
        } else {
            CHECK(tx_ts_entry(13, t13 + 7 * TRUNK_BYTE, 0) == 0, "trunk 13 first, 40 ns later");
            CHECK(tx_ts_entry(12, t12 + 7 * TRUNK_BYTE, 0) == 0, "then trunk 12");
            CHECK(icn_model_reg_read(HOST_TX_TS_STATUS, 0, 0, now) == 0, "both popped");
            CHECK(icn_model_report("") == 1, "one planted error");
        }
    }
}

/* Stream identification and FRER */
#define SID_MAC_LO(e)       (0xa000 + 0x10 * (e))
#define SID_MAC_HI(e)       (0xa004 + 0x10 * (e))
#define SID_CTRL(e)         (0xa008 + 0x10 * (e))
#define FRER_SELECT         0xc000
#define FRER_PORT_RTAG      0xc004
#define FRER_LATENT_STATUS  0xc010
#define FRER_CTRL           0xc100
#define FRER_RESET_MSEC     0xc104
#define FRER_LATENT_DIFF    0xc108
#define FRER_LATENT_PERIOD  0xc10c
#define FRER_STATE          0xc110
#define FRER_HISTORY        0xc114
#define FRER_GEN_SEQ        0xc118
#define FRER_CMD            0xc11c
#define FRER_COUNT(c)       (0xc120 + 4 * (c))
#define FRER_DUP            18
#define FRER_ROGUE          19
#define MS                  1000000000LL

static const unsigned char MAC_L[6] = { 0x02, 0x00, 0x00, 0x00, 0x00, 0x1e };
static const unsigned char MAC_T[6] = { 0x02, 0x00, 0x00, 0x00, 0x00, 0x7a };

/* Frame with an R-TAG of sequence number seq (seq < 0: none); marker tells the paths apart */
static int rframe(unsigned char *f, const unsigned char *da, const unsigned char *sa, int vid,
                  int seq, int len, int marker)
{
    int n = 12, i;

    memcpy(f, da, 6);
    memcpy(f + 6, sa, 6);
    if (vid >= 0) {
        f[n++] = 0x81;
        f[n++] = 0x00;
        f[n++] = (unsigned char)(vid >> 8);
        f[n++] = (unsigned char)vid;
    }
    if (seq >= 0) {
        f[n++] = 0xf1;
        f[n++] = 0xc1;
        f[n++] = 0;
        f[n++] = 0;
        f[n++] = (unsigned char)(seq >> 8);
        f[n++] = (unsigned char)seq;
    }
    f[n++] = 0x88;
    f[n++] = 0xb5;
    f[n++] = (unsigned char)marker;
    for (i = n; i < len - 4; i++)
        f[i] = (unsigned char)(marker * 7 + i);
    fcs(f, len);
    return len;
}

/* The same frame with an R-TAG put in at byte at, or the one at byte at taken out */
static int rtag_insert(unsigned char *out, const unsigned char *in, int len, int at, int seq)
{
    memcpy(out, in, at);
    out[at] = 0xf1;
    out[at + 1] = 0xc1;
    out[at + 2] = 0;
    out[at + 3] = 0;
    out[at + 4] = (unsigned char)(seq >> 8);
    out[at + 5] = (unsigned char)seq;
    memcpy(out + at + 6, in + at, len - 4 - at);
    fcs(out, len + 6);
    return len + 6;
}

static int rtag_remove(unsigned char *out, const unsigned char *in, int len, int at)
{
    int n = len - 4 - 6;

    memcpy(out, in, at);
    memcpy(out + at, in + at + 6, len - 4 - at - 6);
    while (n < 60)
        out[n++] = 0;
    fcs(out, n + 4);
    return n + 4;
}

static void fdb_static(const unsigned char *mac, int vid, unsigned mask)
{
    wr(FDB_MAC_LO, (unsigned)((mac[2] << 24) | (mac[3] << 16) | (mac[4] << 8) | mac[5]));
    wr(FDB_MAC_HI, (unsigned)((vid << 16) | (mac[0] << 8) | mac[1]));
    wr(FDB_PORTS, 0x90000000u | mask);
    wr(FDB_CMD, 2);
    now += 20 * US;
}

static void stream_entry(int e, const unsigned char *mac, int vid, int by_sa, int handle)
{
    wr(SID_MAC_LO(e), (unsigned)((mac[2] << 24) | (mac[3] << 16) | (mac[4] << 8) | mac[5]));
    wr(SID_MAC_HI(e), (unsigned)((vid << 16) | (mac[0] << 8) | mac[1]));
    wr(SID_CTRL(e), (unsigned)(1 | (by_sa << 1) | (handle << 8)));
}

/* Reads of the function window are checked once their turn in the pipeline is surely over */
static int frer_reads(const int *addr, const unsigned *value, int n)
{
    int before = icn_model_errors(), i;

    for (i = 0; i < n; i++) {
        now += 100000;
        icn_model_reg_read(addr[i], (int)value[i], 0, now);
    }
    now += 5 * US;
    icn_model_reg_read(0x0000, 0x49434e54, 0, now);
    return icn_model_errors() == before;
}

static int frer_counts(const unsigned *value)
{
    int addr[8], i;

    for (i = 0; i < 8; i++)
        addr[i] = FRER_COUNT(i);
    return frer_reads(addr, value, 8);
}

/* Listener MAC_L on spur 3, null stream identification into handle 5, recovery there */
static void recovery_setup(unsigned ctrl, int reset_msec)
{
    start(12, 2);
    fdb_static(MAC_L, 1, 1 << 3);
    stream_entry(0, MAC_L, 1, 0, 5);
    wr(FRER_SELECT, 5);
    wr(FRER_RESET_MSEC, (unsigned)reset_msec);
    wr(FRER_CTRL, ctrl);
    now += 10 * US;
}

/* Vector recovery on hand-worked sequences, with every counter and the drop reasons */
static void test_frer_recovery(void)
{
    unsigned char f[16][80];
    long long t[16];
    static const int port[10] = { 12, 13, 12, 13, 12, 13, 12, 12, 13, 12 };
    static const int seq[10] = { 10, 10, 12, 11, 11, 20, 15, 16, 19, -1 };
    static const int pass[10] = { 1, 0, 1, 1, 0, 0, 1, 1, 1, 0 };
    static const unsigned counts[8] = { 6, 2, 4, 1, 2, 1, 0, 0 };
    int state_addr[2] = { FRER_STATE, FRER_HISTORY }, i, wrong;
    unsigned state[2] = { 19, 0x9 };

    for (wrong = 0; wrong < 2; wrong++) {
        recovery_setup(0x00000402, 0);
        for (i = 0; i < 10; i++) {
            rframe(f[i], MAC_L, MAC_T, -1, seq[i], 70, port[i]);
            t[i] = rx(port[i], f[i], 70, 0);
            now += 5 * US;
        }
        for (i = 0; i < 10; i++)
            if (pass[i])
                CHECK(out(3, f[i], 70, t[i]) == 0, "passed copy");
            else if (wrong && i == 1)
                CHECK(out(3, f[i], 70, t[i]) != 0, "duplicate sent");
        now += 100 * US;
        CHECK(icn_model_pending(-1) == 0, "nothing else expected");
        CHECK(frer_counts(counts), "PASSED 6, DISCARDED 2, OUT_OF_ORDER 4, ROGUE 1, LOST 2, "
                                   "TAGLESS 1");
        CHECK(frer_reads(state_addr, state, 2), "RecovSeqNum 19, history 1001");
        CHECK(icn_model_counter(12, DROP(FRER_DUP), 1) == 0 &&
              icn_model_counter(12, DROP(FRER_ROGUE), 1) == 0 &&
              icn_model_counter(13, DROP(FRER_DUP), 1) == 0 &&
              icn_model_counter(13, DROP(FRER_ROGUE), 1) == 0, "drops at the ingress ports");
        CHECK(icn_model_counter(13, DROP(FRER_DUP), 0) != 0, "a duplicate not counted");
        CHECK(icn_model_report("") == (wrong ? 2 : 1), wrong ? "duplicate delivered"
                                                              : "only the planted counter");
    }

    /* Sequence wrap with duplicates out of order, history of 8 */
    {
        static const int wseq[10] = { 65534, 65535, 0, 65535, 1, 0, 65533, 65533, 3, 2 };
        static const int wport[10] = { 12, 12, 12, 13, 12, 13, 13, 12, 12, 13 };
        static const int wpass[10] = { 1, 1, 1, 0, 1, 0, 1, 0, 1, 1 };
        static const unsigned wcounts[8] = { 7, 3, 3, 0, 0, 0, 0, 0 };
        unsigned wstate[2] = { 3, 0x7f };
        recovery_setup(0x00000802, 0);
        for (i = 0; i < 10; i++) {
            rframe(f[i], MAC_L, MAC_T, -1, wseq[i], 70, wport[i]);
            t[i] = rx(wport[i], f[i], 70, 0);
            now += 5 * US;
        }
        for (i = 0; i < 10; i++)
            if (wpass[i])
                CHECK(out(3, f[i], 70, t[i]) == 0, "passed across the wrap");
        now += 100 * US;
        CHECK(frer_counts(wcounts), "PASSED 7, DISCARDED 3, OUT_OF_ORDER 3 (65533, 3, 2)");
        CHECK(frer_reads(state_addr, wstate, 2), "RecovSeqNum 3, history 1111111");
        CHECK(icn_model_report("") == 0, "wrap case clean");
    }
}

/* Sequence generation, R-TAG insertion after the SA and after a VLAN tag, removal */
static void test_frer_generation(void)
{
    unsigned char f[8][80], e[80], g[80];
    long long t[8];
    int n, i, addr[1] = { FRER_GEN_SEQ };
    unsigned gen[1] = { 2 };

    start(12, 2);
    vlan(1, 0x3fff, 0x3fff & ~(1u << 5), 1);
    fdb_static(MAC_L, 1, (1 << 3) | (1 << 4) | (1 << 5) | (1 << 12));
    stream_entry(4, MAC_T, 1, 1, 7);
    wr(FRER_PORT_RTAG, (1u << 6) | (1u << 10) | (2u << 24) | (3u << 28));
    CHECK(icn_model_reg_read(FRER_PORT_RTAG, (int)((1u << 6) | (1u << 10) | (2u << 24)), 0, now) == 0,
          "port 14 has no R-TAG setting");
    wr(FRER_SELECT, 7);
    wr(FRER_CTRL, 1);

    /* Two frames without an R-TAG take 0 and 1; ports 3 and 5 insert, 4 and 12 keep them bare */
    for (i = 0; i < 2; i++) {
        frame(f[i], MAC_L, MAC_T, 64, 20 + i);
        t[i] = rx(0, f[i], 64, 0);
    }
    for (i = 0; i < 2; i++) {
        n = rtag_insert(e, f[i], 64, 12, i);
        CHECK(n == 70 && out(3, e, n, t[i]) == 0, "R-TAG after the SA with its number");
        CHECK(out(4, f[i], 64, t[i]) == 0 && out(12, f[i], 64, t[i]) == 0, "unchanged elsewhere");
        tagged(g, MAC_L, MAC_T, 0, 1, 64, 0);
        memcpy(g + 16, f[i] + 12, 64 - 16);
        n = rtag_insert(e, g, 68, 16, i);
        CHECK(n == 74 && out(5, e, n, t[i]) == 0, "R-TAG after the VLAN tag");
    }
    CHECK(frer_reads(addr, gen, 1), "GenSeqNum 2");

    /* A frame with its own R-TAG keeps it and takes no number; port 12 removes it */
    rframe(f[2], MAC_L, MAC_T, -1, 0x1234, 64, 1);
    t[2] = rx(0, f[2], 64, 0);
    CHECK(out(3, f[2], 64, t[2]) == 0 && out(4, f[2], 64, t[2]) == 0, "own R-TAG kept");
    n = rtag_remove(e, f[2], 64, 12);
    CHECK(n == 64 && e[58] == 0 && out(12, e, n, t[2]) == 0, "removed and padded to 64");
    tagged(g, MAC_L, MAC_T, 0, 1, 68, 0);
    memcpy(g + 16, f[2] + 12, 64 - 16);
    fcs(g, 68);
    CHECK(out(5, g, 68, t[2]) == 0, "tag added, own R-TAG kept after it");

    /* GenSeqNum set by software wraps */
    wr(FRER_GEN_SEQ, 0x1fffe);
    now += 5 * US;
    for (i = 3; i < 6; i++) {
        frame(f[i], MAC_L, MAC_T, 64, 20 + i);
        t[i] = rx(0, f[i], 64, 0);
    }
    for (i = 3; i < 6; i++) {
        n = rtag_insert(e, f[i], 64, 12, (0xfffe + i - 3) & 0xffff);
        CHECK(out(3, e, n, t[i]) == 0, "65534, 65535, 0");
        out(4, f[i], 64, t[i]);
        out(12, f[i], 64, t[i]);
        tagged(g, MAC_L, MAC_T, 0, 1, 68, 0);
        memcpy(g + 16, f[i] + 12, 64 - 16);
        n = rtag_insert(e, g, 68, 16, (0xfffe + i - 3) & 0xffff);
        out(5, e, n, t[i]);
    }
    gen[0] = 1;
    CHECK(frer_reads(addr, gen, 1), "GenSeqNum 1 after the wrap");

    /* A wrong number on the wire */
    frame(f[6], MAC_L, MAC_T, 64, 40);
    t[6] = rx(0, f[6], 64, 0);
    n = rtag_insert(e, f[6], 64, 12, 7);
    out(3, e, n, t[6]);
    out(4, f[6], 64, t[6]);
    out(12, f[6], 64, t[6]);
    tagged(g, MAC_L, MAC_T, 0, 1, 68, 0);
    memcpy(g + 16, f[6] + 12, 64 - 16);
    n = rtag_insert(e, g, 68, 16, 1);
    out(5, e, n, t[6]);
    now += 100 * US;
    CHECK(icn_model_report("") == 1, "only the wrong number");
}

/* Lowest entry wins; null and source identification; the VID as classified */
static void test_stream_id(void)
{
    static const unsigned char MAC_X[6] = { 0x02, 0x00, 0x00, 0x00, 0x00, 0x99 };
    unsigned char f[8][80], e[80];
    long long t[8];
    int i, n;
    static const int want[6] = { 0x2000, 0x2001, 0x2100, 0x2200, -1, 0x2002 };

    start(12, 2);
    vlan(10, (1 << 0) | (1 << 3) | (1 << 12), (1 << 0) | (1 << 3), 1);
    wr(PORT_VLAN(0), 10);
    fdb_static(MAC_L, 10, 1 << 3);
    fdb_static(MAC_X, 10, 1 << 3);
    fdb_static(MAC_L, 1, 1 << 3);
    stream_entry(2, MAC_L, 10, 0, 20);
    stream_entry(3, MAC_A, 10, 1, 21);
    stream_entry(9, MAC_L, 10, 0, 22);
    stream_entry(10, MAC_L, 1, 1, 23);
    for (i = 20; i < 23; i++) {
        wr(FRER_SELECT, (unsigned)i);
        wr(FRER_CTRL, 1);
        wr(FRER_GEN_SEQ, (unsigned)(0x2000 + 0x100 * (i - 20)));
    }
    wr(FRER_PORT_RTAG, 1u << 6);
    now += 10 * US;

    frame(f[0], MAC_L, MAC_A, 64, 1);
    frame(f[1], MAC_L, MAC_B, 64, 2);
    frame(f[2], MAC_X, MAC_A, 64, 3);
    for (i = 0; i < 3; i++)
        t[i] = rx(0, f[i], 64, 0);
    now += 5 * US;
    wr(SID_CTRL(2), 0);
    now += 5 * US;
    frame(f[3], MAC_L, MAC_B, 64, 4);
    t[3] = rx(0, f[3], 64, 0);
    wr(SID_CTRL(2), 1 | (20 << 8));
    now += 5 * US;
    tagged(f[4], MAC_L, MAC_B, 0, 1, 64, 5);
    t[4] = rx(12, f[4], 64, 0);
    tagged(f[5], MAC_L, MAC_B, 0, 10, 64, 6);
    t[5] = rx(12, f[5], 64, 0);
    for (i = 0; i < 6; i++) {
        unsigned char in[80];
        int len = 64;
        memcpy(in, f[i], 64);
        if (i >= 4) {
            memcpy(in + 12, f[i] + 16, 44);
            memset(in + 56, 0, 4);
            fcs(in, 64);
        }
        n = want[i] < 0 ? len : rtag_insert(e, in, len, 12, want[i]);
        if (want[i] < 0)
            memcpy(e, in, len);
        CHECK(out(3, e, n, t[i]) == 0, "handle told by the number on the wire");
    }
    now += 100 * US;
    CHECK(icn_model_report("") == 0, "stream identification clean");
}

/* The reset timer: a sure reset, and one whose tick may fall either side of the frame */
static void test_frer_reset(void)
{
    unsigned char f[8][80];
    long long t[8];
    int i, addr[1] = { FRER_STATE }, late;
    unsigned state[1];

    for (late = 0; late < 2; late++) {
        recovery_setup(0x00000802, 2);
        rframe(f[0], MAC_L, MAC_T, -1, 100, 70, 12);
        t[0] = rx(12, f[0], 70, 0);
        out(3, f[0], 70, t[0]);

        /* 3.5 ms on, the second tick after the frame has surely come */
        now = t[0] + 3500 * US;
        rframe(f[1], MAC_L, MAC_T, -1, 500, 70, 13);
        t[1] = rx(13, f[1], 70, 0);
        CHECK(out(3, f[1], 70, t[1]) == 0, "after the reset any number is taken");

        /* 1.5 ms on, the reset may or may not have come: the DUT decides */
        now = t[1] + 1500 * US;
        rframe(f[2], MAC_L, MAC_T, -1, 600, 70, 12);
        t[2] = rx(12, f[2], 70, 0);
        if (late)
            out(3, f[2], 70, t[2]);
        now += 100 * US;
        {
            unsigned counts[8] = { 2, 0, 0, 0, 0, 0, 1, 0 };
            if (late) {
                counts[0] = 3;
                counts[6] = 2;
            } else {
                counts[3] = 1;
            }
            CHECK(frer_counts(counts), late ? "third frame after a second reset"
                                            : "third frame rogue, no second reset yet");
        }
        state[0] = late ? 600 : 500;
        CHECK(frer_reads(addr, state, 1), "RecovSeqNum");

        /* With no frame at all, the function is back in TakeAny 2 ms later */
        now += 2100 * US;
        state[0] = 0x1ffff;
        CHECK(frer_reads(addr, state, 1), "TakeAny after the timer ran out");
        CHECK(icn_model_counter(12, DROP(FRER_ROGUE), late ? 0 : 1) == 0, "rogue counted");
        CHECK(icn_model_report("") == 0, "reset cases clean");
    }

    /* Individual recovery: a repeated duplicate keeps loading the timer */
    recovery_setup(0x00000812, 2);
    rframe(f[0], MAC_L, MAC_T, -1, 7, 70, 12);
    t[0] = rx(12, f[0], 70, 0);
    out(3, f[0], 70, t[0]);
    for (i = 1; i < 5; i++) {
        now = t[0] + 800 * US * i;
        rframe(f[i], MAC_L, MAC_T, -1, 7, 70, 13);
        rx(13, f[i], 70, 0);
    }
    now += 100 * US;
    {
        unsigned counts[8] = { 1, 4, 0, 0, 0, 0, 0, 0 };
        CHECK(frer_counts(counts), "every repeat discarded, no reset");
    }
    CHECK(icn_model_report("") == 0, "individual recovery clean");
}

/* One path's copy refused at admission, the other path's copy delivered */
static void test_frer_congestion(void)
{
    unsigned char f[4][80], big[1522];
    long long t[4], tb;
    int refused;
    unsigned counts[8] = { 1, 0, 0, 0, 0, 0, 0, 0 };

    /* Class limit of 0 cells: the refusal is certain */
    recovery_setup(0x00000802, 0);
    wr(CLASS_LIMIT(0), 0);
    rframe(f[0], MAC_L, MAC_T, -1, 40, 70, 12);
    t[0] = rx(12, f[0], 70, 0);
    wr(CLASS_LIMIT(0), 0x100);
    now += 10 * US;
    rframe(f[1], MAC_L, MAC_T, -1, 40, 70, 13);
    t[1] = rx(13, f[1], 70, 0);
    CHECK(out(3, f[1], 70, t[1]) == 0, "the other path's copy passes");
    now += 100 * US;
    CHECK(frer_counts(counts), "one passed, nothing discarded");
    icn_model_counter(3, DROP(ADMISSION), 1);
    icn_model_counter(3, DROP(NO_DESC), 0);
    icn_model_counter(3, DROP(PORT_DOWN), 0);
    icn_model_counter(3, TX_UNDERRUN, 0);
    icn_model_counter(12, DROP(NO_BUFFER), 0);
    icn_model_counter(13, DROP(NO_BUFFER), 0);
    CHECK(icn_model_counter(13, DROP(FRER_DUP), 0) == 0, "no duplicate");
    CHECK(icn_model_report("") == 0, "certain refusal clean");

    /*
     * A frame limit of 1 behind a long frame: whether the first copy finds room is not known,
     * so both outcomes stay open until egress shows one.
     */
    for (refused = 0; refused < 2; refused++) {
        recovery_setup(0x00000802, 0);
        fdb_static(MAC_B, 1, 1 << 3);
        wr(FRAME_LIMIT, 1);
        now += 10 * US;
        frame(big, MAC_B, MAC_C, 1522, 9);
        tb = rx(12, big, 1522, 0);
        rframe(f[0], MAC_L, MAC_T, -1, 40, 70, 12);
        t[0] = rx(12, f[0], 70, 0);
        now += 20 * US;
        rframe(f[1], MAC_L, MAC_T, -1, 40, 70, 13);
        t[1] = rx(13, f[1], 70, 0);
        CHECK(out(3, big, 1522, tb) == 0, "long frame");
        CHECK(out(3, f[refused], 70, t[refused]) == 0, "one copy of number 40");
        now += 100 * US;
        counts[1] = !refused;
        CHECK(frer_counts(counts), refused ? "first copy refused, second passed"
                                           : "first copy passed, second discarded");
        icn_model_counter(3, DROP(ADMISSION), refused);
        icn_model_counter(3, DROP(NO_DESC), 0);
        icn_model_counter(3, DROP(PORT_DOWN), 0);
        icn_model_counter(3, TX_UNDERRUN, 0);
        icn_model_counter(12, DROP(NO_BUFFER), 0);
        icn_model_counter(13, DROP(NO_BUFFER), 0);
        CHECK(icn_model_counter(13, DROP(FRER_DUP), !refused) == 0, "duplicate counted or not");
        CHECK(icn_model_report("") == 0, "uncertain admission clean");
    }
}

/* Latent error detection: a silent path is reported by the test after the difference grows */
static void test_frer_latent(void)
{
    unsigned char f[80];
    long long t0;
    int i, silent, addr[1] = { FRER_LATENT_STATUS };
    unsigned value[1];

    for (silent = 0; silent < 2; silent++) {
        start(12, 2);
        fdb_static(MAC_L, 1, 1 << 3);
        stream_entry(0, MAC_L, 1, 0, 5);
        wr(FRER_SELECT, 5);
        wr(FRER_LATENT_DIFF, 2);
        wr(FRER_LATENT_PERIOD, 10 | (4u << 16));
        wr(IRQ_ENABLE, 0x800);
        wr(FRER_CTRL, 0x00020842);
        t0 = now;

        /* Frames after the reset of tick 8 and before the test of tick 10 */
        now = t0 + 8200 * US;
        for (i = 0; i < 4; i++) {
            long long te;
            rframe(f, MAC_L, MAC_T, -1, i, 70, 12);
            te = rx(12, f, 70, 0);
            out(3, f, 70, te);
            if (!silent) {
                now += 20 * US;
                rframe(f, MAC_L, MAC_T, -1, i, 70, 13);
                rx(13, f, 70, 0);
            }
            now += 100 * US;
        }
        value[0] = 0;
        CHECK(frer_reads(addr, value, 1), "no test yet at 8.7 ms");
        now = t0 + 10200 * US;
        value[0] = silent ? 1u << 5 : 0;
        CHECK(frer_reads(addr, value, 1), silent ? "function 5 flagged" : "both paths deliver");
        CHECK(icn_model_reg_read(IRQ_STATUS, silent ? 0x800 : 0, 0, now) == 0, "FRER_LATENT");
        {
            int a[1] = { FRER_COUNT(7) };
            unsigned v[1] = { 2 };
            CHECK(frer_reads(a, v, 1), "latent resets at ticks 4 and 8");
        }
        if (silent) {
            wr(FRER_LATENT_STATUS, 1u << 5);
            wr(IRQ_STATUS, 0x800);
            CHECK(icn_model_reg_read(IRQ_STATUS, 0, 0, now) == 0, "cleared");
            value[0] = 0;
            CHECK(frer_reads(addr, value, 1), "status cleared by writing 1");
        }
        CHECK(icn_model_report("") == 0, "latent case clean");
    }
}

/* Register fields, clamps and unmapped addresses of regions 10 and 12 */
static void test_frer_registers(void)
{
    int addr[3] = { FRER_STATE, FRER_HISTORY, FRER_GEN_SEQ };
    unsigned value[3] = { 0x1ffff, 0, 0 };

    start(12, 2);
    CHECK(icn_model_reg_read(FRER_CTRL, 0x100, 0, now) == 0, "FRER_CTRL reset");
    CHECK(frer_reads(addr, value, 3), "state after the walk");
    wr(FRER_CTRL, 0xffffffff);
    CHECK(icn_model_reg_read(FRER_CTRL, 0x00072073, 0, now) == 0, "history 63 taken as 32");
    wr(FRER_CTRL, 0x00000003);
    CHECK(icn_model_reg_read(FRER_CTRL, 0x00000103, 0, now) == 0, "history 0 taken as 1, mode 3");
    wr(FRER_SELECT, 0xff);
    CHECK(icn_model_reg_read(FRER_SELECT, 0x7f, 0, now) == 0, "seven select bits");
    wr(SID_CTRL(127), 0xffffffff);
    CHECK(icn_model_reg_read(SID_CTRL(127), 0x7f03, 0, now) == 0, "valid, type, handle");
    wr(SID_MAC_HI(127), 0xffffffff);
    CHECK(icn_model_reg_read(SID_MAC_HI(127), 0x0fffffff, 0, now) == 0, "MAC and VID bits");
    CHECK(icn_model_reg_read(SID_CTRL(3) + 4, 0, 1, now) == 0, "offset 0xC unmapped");
    CHECK(icn_model_reg_read(0xa800, 0, 1, now) == 0, "past the last entry");
    CHECK(icn_model_reg_read(0xd000, 0, 1, now) == 0, "region 13 unmapped");
    CHECK(icn_model_reg_read(FRER_CMD, 0, 0, now) == 0, "write-only reads 0");
    CHECK(icn_model_reg_write(FRER_STATE, 0, 0xf, 1, now) == 0, "FRER_STATE is RO");
    CHECK(icn_model_reg_read(0xc020, 0, 1, now) == 0, "0x020 unmapped");
    CHECK(icn_model_reg_read(0xc140, 0, 1, now) == 0, "0x140 unmapped");
    value[0] = 0x1fffe;
    CHECK(!frer_reads(addr, value, 1), "wrong FRER_STATE caught");
    CHECK(icn_model_report("") == 1, "one planted error");
}


/* Stream filters, gates and meters */
#define FILTER_SELECT     0xb000
#define SGATE_SELECT      0xb004
#define METER_SELECT      0xb008
#define FILTER_KEY        0xb100
#define FILTER_CTRL       0xb104
#define FILTER_STATUS     0xb108
#define FILTER_COUNT(c)   (0xb120 + 4 * (c))
#define SGATE_CTRL        0xb200
#define SGATE_STATUS      0xb204
#define SGATE_CMD         0xb208
#define SGATE_ERRORS      0xb20c
#define SGATE_BASE_NS     0xb218
#define SGATE_CYCLE       0xb21c
#define SGATE_LEN         0xb220
#define SGATE_ENTRY(e, w) (0xb280 + 16 * (e) + 4 * (w))
#define METER_CIR         0xb400
#define METER_CBS         0xb404
#define METER_EIR         0xb408
#define METER_EBS         0xb40c
#define METER_CTRL        0xb410
#define METER_STATUS      0xb414
#define METER_C_TOKENS    0xb418
#define MAX_SDU_R         14
#define BLOCKED_R         15
#define GATE_CLOSED_R     16
#define METER_RED_R       17

static void filter_set(int f, unsigned key, unsigned ctrl)
{
    wr(FILTER_SELECT, (unsigned)f);
    wr(FILTER_KEY, key);
    wr(FILTER_CTRL, ctrl);
}

static int filter_counts(int f, const unsigned *want)
{
    int before = icn_model_errors(), c;

    wr(FILTER_SELECT, (unsigned)f);
    for (c = 0; c < 6; c++) {
        now += 100000;
        icn_model_reg_read(FILTER_COUNT(c), (int)want[c], 0, now);
    }
    return icn_model_errors() == before;
}

/* Filter choice, maximum SDU, the blocked latch and a closed gate */
static void test_qci_filters(void)
{
    unsigned char f[8][256];
    long long t[8];
    int i;
    static const unsigned counts3[6] = { 4, 2, 0, 2, 2, 0 };
    static const unsigned counts1[6] = { 1, 0, 1, 1, 0, 0 };

    start(12, 2);
    vlan(1, (1 << 0) | (1 << 3), 0x7fff, 1);
    stream_entry(0, MAC_L, 1, 0, 9);
    filter_set(3, 1 | (1u << 15), 100 | (1u << 31));
    filter_set(1, 1 | (9u << 8) | (1u << 19), 1u << 16);
    wr(SGATE_SELECT, 1);
    wr(SGATE_CTRL, 1u << 8);
    now += 10 * US;

    frame(f[0], MAC_B, MAC_A, 64, 1);
    frame(f[1], MAC_B, MAC_A, 200, 2);
    frame(f[2], MAC_B, MAC_A, 64, 3);
    for (i = 0; i < 3; i++)
        t[i] = rx(0, f[i], i == 1 ? 200 : 64, 0);
    CHECK(out(3, f[0], 64, t[0]) == 0, "first frame passes");
    wr(FILTER_SELECT, 3);
    CHECK(icn_model_reg_read(FILTER_STATUS, 1, 0, now) == 0, "blocked after the long frame");
    wr(FILTER_STATUS, 1);
    CHECK(icn_model_reg_read(FILTER_STATUS, 0, 0, now) == 0, "cleared by writing 1");
    frame(f[3], MAC_B, MAC_A, 64, 4);
    t[3] = rx(0, f[3], 64, 0);
    CHECK(out(3, f[3], 64, t[3]) == 0, "passes again");

    /* The stream's own filter has the lower number and a closed gate */
    frame(f[4], MAC_L, MAC_A, 64, 5);
    t[4] = rx(0, f[4], 64, 0);
    now += 10 * US;
    CHECK(icn_model_pending(-1) == 0, "nothing else to send");
    CHECK(icn_model_reg_read(SGATE_STATUS, (int)(1u << 16), 0, now) == 0,
          "closed due to invalid rx latched");
    wr(SGATE_CMD, 2);
    CHECK(icn_model_reg_read(SGATE_STATUS, 0, 0, now) == 0, "latch cleared, admin state closed");
    CHECK(filter_counts(3, counts3), "filter 3: 4 matching, 2 passing, 2 refused at the SDU checks");
    CHECK(filter_counts(1, counts1), "filter 1: one frame stopped at the gate");
    CHECK(icn_model_counter(0, DROP(MAX_SDU_R), 1) == 0 && icn_model_counter(0, DROP(BLOCKED_R), 1) == 0 &&
          icn_model_counter(0, DROP(GATE_CLOSED_R), 1) == 0, "one frame of each reason");
    wr(FILTER_SELECT, 3);
    CHECK(icn_model_reg_read(FILTER_COUNT(0), 5, 0, now) != 0, "a fifth matching frame is wrong");
    CHECK(icn_model_report("") == 1, "only the planted count");
}

/* Two-rate meter with no refill: colors, drop-on-yellow, mark-all-red, and the IPV class */
static void test_qci_meter(void)
{
    unsigned char f[8][128];
    long long t[8];
    int i;
    static const unsigned counts[6] = { 8, 8, 0, 8, 0, 4 };

    start(12, 2);
    vlan(1, (1 << 0) | (1 << 3), 0x7fff, 1);
    filter_set(5, 1 | (1u << 15) | (3u << 16), (2u << 24) | (1u << 30) | (2u << 16));
    wr(METER_SELECT, 2);
    wr(METER_CBS, 200);
    wr(METER_EBS, 100);
    wr(METER_CTRL, 1u << 3);
    wr(SGATE_SELECT, 2);
    wr(SGATE_CTRL, 1 | (7u << 4) | (1u << 7));
    wr(QUEUE_MAX_SDU(3, 7), 64);
    now += 10 * US;

    /* 100-byte frames: green, green, yellow, red and latched, red */
    for (i = 0; i < 5; i++) {
        tagged(f[i], MAC_B, MAC_A, 3, 1, 100, 10 + i);
        t[i] = rx(0, f[i], 100, 0);
    }
    now += 10 * US;
    CHECK(icn_model_reg_read(METER_C_TOKENS, 0, 0, now) == 0, "committed bucket empty");
    CHECK(icn_model_reg_read(METER_STATUS, 1, 0, now) == 0, "mark all frames red latched");
    wr(METER_CBS, 200);
    tagged(f[5], MAC_B, MAC_A, 3, 1, 100, 20);
    t[5] = rx(0, f[5], 100, 0);
    wr(METER_STATUS, 1);
    CHECK(icn_model_reg_read(METER_C_TOKENS, 200, 0, now) == 0, "the red frame took nothing");
    wr(METER_CTRL, 1u << 2);
    wr(METER_CBS, 100);
    wr(METER_EBS, 100);
    tagged(f[6], MAC_B, MAC_A, 3, 1, 100, 21);
    t[6] = rx(0, f[6], 100, 0);
    tagged(f[7], MAC_B, MAC_A, 3, 1, 100, 22);
    t[7] = rx(0, f[7], 100, 0);
    now += 10 * US;
    (void)t;

    /* Every passed frame takes class 7 from the gate's IPV, and class 7 of port 3 holds 64 bytes */
    CHECK(icn_model_pending(-1) == 0, "no copy is left to send");
    CHECK(filter_counts(5, counts), "8 matching, 8 through the gate, 4 red");
    CHECK(icn_model_counter(3, DROP(22), 4) == 0, "green, green, yellow and the refilled green");
    CHECK(icn_model_counter(0, DROP(METER_RED_R), 4) == 0, "three red frames and a dropped yellow");
    CHECK(icn_model_reg_read(METER_C_TOKENS, 50, 0, now) != 0, "the bucket is empty");
    CHECK(icn_model_report("") == 1, "only the planted bucket");
}

/* A stream gate list on PTP time: the open and closed windows and the octet limit */
static void test_qci_gate_list(void)
{
    unsigned char f[8][128];
    long long t[8], base;
    int i;
    static const int pass[5] = { 1, 0, 0, 1, 1 };
    static const unsigned counts[6] = { 5, 3, 2, 5, 0, 0 };

    start(12, 2);
    vlan(1, (1 << 12) | (1 << 3), 0x7fff, 1);
    ptp_align();
    filter_set(0, 1 | (1u << 15) | (1u << 19), 4u << 16);
    wr(SGATE_SELECT, 4);
    wr(SGATE_ENTRY(0, 0), 1);
    wr(SGATE_ENTRY(0, 1), 100000);
    wr(SGATE_ENTRY(0, 2), 150);
    wr(SGATE_ENTRY(1, 0), 0);
    wr(SGATE_ENTRY(1, 1), 100000);
    base = (now / 1000 / 1000000 + 2) * 1000000;
    wr(SGATE_BASE_NS, (unsigned)base);
    wr(SGATE_CYCLE, 200000);
    wr(SGATE_LEN, 2);
    wr(SGATE_CMD, 1);
    CHECK(icn_model_reg_write(SGATE_LEN, 2, 0xf, 1, now + 1000) == 0, "admin locked while pending");
    now += 1000;

    /* 40 us into the open window, twice in it, then in the closed one, then the next cycle */
    {
        long long at[5] = { 40, 60, 150, 240, 440 };
        for (i = 0; i < 5; i++) {
            frame(f[i], MAC_B, MAC_A, 100, 30 + i);
            t[i] = (base + at[i] * 1000) * 1000;
            rx_at(12, f[i], 100, t[i]);
        }
    }
    now = (base + 650000) * 1000;
    CHECK(icn_model_reg_read(SGATE_STATUS, 0x06, 0, now) == 0, "list running, entry 0 open");
    for (i = 0; i < 5; i++)
        if (pass[i])
            CHECK(out(3, f[i], 100, t[i]) == 0, "passed");
    CHECK(filter_counts(0, counts), "5 matching, 3 passing, 2 stopped");
    CHECK(out(3, f[2], 100, t[4]) != 0, "a frame of the closed window");
    CHECK(icn_model_report("") == 1, "only the planted frame");
}

/*
 * Receive reset after the end of an ordinary frame on spur 0 and trunk 12, with VID 1 on the
 * port, spur 1 and trunk 13. The end reaches the FIFO one receive clock after the report at
 * t_end (400 ns on a spur, 8 ns on a trunk), and from 3.5 clocks on the frame stands.
 */
static void test_rx_reset_end(void)
{
    unsigned char f[200], g[64];
    int variant, k, ports[2] = { 0, 12 }, lens[2] = { 64, 200 };
    long long t, offset;

    for (k = 0; k < 2; k++)
        for (variant = 0; variant < 8; variant++) {
            int p = ports[k], len = lens[variant & 1], place = variant >> 1;
            long long clock = p < 12 ? 400000 : 8000;

            start(12, 2);
            vlan(1, (1 << p) | (1 << 1) | (1 << 13), 0x7fff, 1);
            frame(f, MAC_B, MAC_A, len, 120 + variant);
            t = rx(p, f, len, 0);
            offset = place == 0 ? clock / 2 : place == 1 ? 5 * clock / 2 : place == 2 ? 7 * clock / 2 : 0;
            if (place == 3) {
                /* Reset inside the next frame's preamble gap, long after the end */
                offset = 20 * clock;
            }
            icn_model_port_event(p, ICN_EV_RX_RESET_ON, t + offset);
            icn_model_port_event(p, ICN_EV_RX_RESET_OFF, t + offset + 20 * clock);
            now = t + offset + 100 * US;
            switch (place) {
            case 0:
                CHECK(icn_model_pending(-1) == 0, "discarded before its end crossed");
                CHECK(icn_model_counter(p, RX_FRAMES, 0) == 0, "not received");
                CHECK(icn_model_counter(p, DROP(RX_RESET), 1) == 0, "counted as RX_RESET");
                CHECK(icn_model_counter(p, RX_OCTETS, 0) == 0, "no octets");

                /* Its SA was never learned, so a frame to it is flooded */
                frame(g, MAC_A, MAC_C, 64, 130);
                t = rx(13, g, 64, 0);
                now += 10 * US;
                CHECK(icn_model_pending(1) == 1, "flooded to spur 1");
                CHECK(out(1, g, 64, t) == 0, "flood on spur 1");
                CHECK(out(p, g, 64, t) == 0, "flood on the reset port");
                CHECK(icn_model_report("") == 0, "clean");
                break;
            case 1:
                CHECK(icn_model_pending(-1) == 0, "either, so the copy is optional");
                CHECK(icn_model_counter(p, RX_FRAMES, 0) == 0, "either, not received");
                CHECK(icn_model_counter(p, RX_FRAMES, 1) == 0, "either, received");
                CHECK(icn_model_counter(p, DROP(RX_RESET), 0) == 0, "either, no RX_RESET");
                CHECK(icn_model_counter(p, DROP(RX_RESET), 1) == 0, "either, RX_RESET");
                CHECK(out(13, f, len, t) == 0, "the copy may leave");
                CHECK(out(1, f, len, t) == 0, "on both ports");
                CHECK(icn_model_report("") == 0, "clean");
                break;
            case 2:
            case 3:
                CHECK(icn_model_pending(-1) == 2, "received, two copies");
                CHECK(icn_model_counter(p, RX_FRAMES, 1) == 0, "received");
                CHECK(icn_model_counter(p, DROP(RX_RESET), 0) == 0, "no RX_RESET");
                frame(g, MAC_A, MAC_C, 64, 130);
                rx(13, g, 64, 0);
                now += 10 * US;
                CHECK(icn_model_pending(1) == 1, "only the frame of before on spur 1");
                CHECK(out(13, f, len, t) == 0, "copy on trunk 13");
                CHECK(out(1, f, len, t) == 0, "copy on spur 1");
                CHECK(icn_model_pending(-1) == 1, "the frame to the learned SA is pending");
                break;
            }
        }

    /* A copy sent although the reset came before the end crossed */
    start(12, 2);
    vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
    frame(f, MAC_B, MAC_A, 64, 140);
    t = rx(12, f, 64, 0);
    icn_model_port_event(12, ICN_EV_RX_RESET_ON, t + 4000);
    CHECK(tx(13, f, 64, t + US) != 0, "discarded frame sent");

    /* A copy on another port resolves the frame early, and a reset before its end crossed still drops it */
    start(12, 2);
    vlan(1, (1 << 0) | (1 << 12) | (1 << 13), 0x7fff, 1);
    frame(f, MAC_B, MAC_A, 200, 142);
    rx_at(0, f, 200, 30 * US);
    frame(g, BCAST, MAC_C, 64, 141);
    rx_at(13, g, 64, 30 * US + 50000);
    CHECK(tx(12, g, 64, 30 * US + 100000) == 0, "copy of the trunk frame");
    icn_model_port_event(0, ICN_EV_RX_RESET_ON, 30 * US + 200000);
    now = 40 * US;
    CHECK(out(0, g, 64, 30 * US) == 0, "other copy of the trunk frame");
    CHECK(icn_model_pending(-1) == 0, "the spur frame has no copy left");
    CHECK(icn_model_counter(0, RX_FRAMES, 0) == 0, "not received");
    CHECK(icn_model_counter(0, DROP(RX_RESET), 1) == 0, "counted as RX_RESET");
    CHECK(tx(13, f, 200, 50 * US) != 0, "its copy may not leave");
}

/*
 * Trunk 13 transmit disabled, a frame for it from trunk 12, and a copy of a trunk 13 frame on
 * trunk 12 that makes the model resolve the first frame 100 ns after its end. The enable
 * 200 ns after the end falls in the frame's end window, so the frame may still be sent. A
 * disable in that window makes a copy for an enabled port optional in the same way.
 */
static void test_down_window(void)
{
    unsigned char f[64], h[64];
    int variant;
    long long t = 30 * US;

    for (variant = 0; variant < 2; variant++) {
        start(12, 2);
        vlan(1, (1 << 0) | (1 << 12) | (1 << 13), 0x7fff, 1);
        if (variant == 0)
            wr(PORT_CTRL(13), 1);
        frame(h, BCAST, MAC_C, 64, 150);
        rx_at(13, h, 64, t - 400000);
        frame(f, MAC_B, MAC_A, 64, 151);
        rx_at(12, f, 64, t);
        CHECK(tx(12, h, 64, t + 100000) == 0, "trunk 13 frame on trunk 12");
        wr(PORT_CTRL(13), variant == 0 ? 3 : 1);
        if (variant == 0)
            CHECK(tx(13, f, 64, t + 500000) == 0, "sent after the enable");
        else
            CHECK(icn_model_pending(13) == 0, "copy optional after the disable");
        now = t + 10 * US;
        CHECK(out(0, h, 64, t - 400000) == 0, "trunk 13 frame on spur 0");
        CHECK(out(0, f, 64, t) == 0, "trunk 12 frame on spur 0");
        CHECK(icn_model_counter(13, DROP(PORT_DOWN), variant) == 0, "dropped by the disable");
        CHECK(icn_model_counter(13, DROP(ADMISSION), 0) == 0, "admission");
        CHECK(icn_model_counter(13, DROP(NO_DESC), 0) == 0, "descriptors");
        CHECK(icn_model_counter(13, TX_UNDERRUN, 0) == 0, "underrun");
        CHECK(icn_model_counter(12, DROP(NO_BUFFER), 0) == 0, "buffer");
        CHECK(icn_model_report("") == 0, "clean");
    }
}

/*
 * Hold on trunk 12 (lead 193 byte times, 1.544 us) with a release between two SetAndHoldMAC
 * entries, in cycles of 100 us from 1 ms. A hold entry 1 us after the release is among the
 * four events after it and within the lead, so hold stays up and MM_HOLD counts one rise. At
 * 3 us it falls and rises again.
 */
static void test_hold_bridge(void)
{
    unsigned list[9] = { 1, 0x80, 50000, 2, 0xff, 0, 1, 0x80, 0 };
    int variant;

    for (variant = 0; variant < 4; variant++) {
        unsigned gap = variant & 1 ? 3000 : 1000;
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
        wr(PORT_MM_CTRL(12), 0x00030a03);
        wr(PORT_PREEMPT(12), 0x01);
        ptp_align();
        list[5] = gap;
        list[8] = 50000 - gap;
        gate_list(12, list, 3, 100000, 1000000);
        now = 1080 * US;
        icn_model_reg_read(0x000c, 0, 0, now);
        if (variant < 2) {
            CHECK(icn_model_counter(12, MM_HOLD, gap == 1000 ? 1 : 2) == 0, "rises of hold");
            CHECK(icn_model_report("") == 0, "clean");
        } else {
            CHECK(icn_model_counter(12, MM_HOLD, gap == 1000 ? 2 : 1) != 0, "wrong count of rises");
        }
    }

    /* A hold entry two events ahead and within the lead raises hold already */
    {
        static const unsigned ahead[] = { 0, 0xff, 97000, 0, 0xff, 1000, 1, 0x80, 2000 };
        for (variant = 0; variant < 2; variant++) {
            start(12, 2);
            vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
            wr(PORT_MM_CTRL(12), 0x00030a03);
            wr(PORT_PREEMPT(12), 0x01);
            ptp_align();
            gate_list(12, ahead, 3, 100000, 1000000);
            now = 1096800 * 1000LL;
            CHECK(icn_model_reg_read(PORT_MM_STATUS(12), variant ? 0x0d : 0x1d, 0, now) == variant,
                  variant ? "hold clear 1.2 us before its entry" : "hold asserted 1.2 us before its entry");
        }
    }
}

/*
 * Trunk 12 with preemption active and class 0 preemptable. A SetGateStates entry closes class 0
 * at 1.1 ms for 50 us of every 150 us cycle from 1 ms. Hold rises 193 byte times (1.544 us)
 * before the close and falls as the close takes effect. A 1,000-byte frame needs only the hold
 * lead and the allowance (1.944 us), so it starts 4.9 us before the close, hold ends its first
 * fragment, and the rest goes after the close while the gate is closed. Sent whole, the frame
 * misses the cut; started under hold it does not fit.
 */
static const unsigned close_list[] = { 0, 0xff, 100000, 0, 0xfe, 50000 };

static void close_setup(const unsigned *list, int count, unsigned cycle, unsigned preempt)
{
    start(12, 2);
    vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
    wr(PORT_MM_CTRL(12), 0x00030a03);
    wr(PORT_PREEMPT(12), preempt);
    ptp_align();
    gate_list(12, list, count, cycle, 1000000);
}

static void test_gate_close_hold(void)
{
    unsigned char p[1000], buf[1100];
    long long s = 1095 * US + 100000;
    int n, variant;

    frame(p, BCAST, MAC_A, 1000, 150);
    for (variant = 0; variant < 3; variant++) {
        close_setup(close_list, 2, 150000, 0x01);
        now = 1050 * US;
        rx_at(13, p, 1000, 1095 * US);
        switch (variant) {
        case 0:
            now = 1098 * US;
            CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x0d, 0, now) == 0,
                  "hold clear 2 us before the close");
            n = frag(buf, -1, p, 420, 0);
            CHECK(txm(12, SMD_S[0], buf, n, 7, s) == 0, "fragment ended by hold");
            now = 1099 * US;
            CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x1d, 0, now) == 0,
                  "hold asserted 1 us before the close");
            n = frag(buf, SMD_S[0], p + 420, 580, 1);
            CHECK(txm(12, SMD_C[0], buf, n, 6, 1100 * US + 100000) == 0,
                  "rest after the close");
            now = 1101 * US;
            CHECK(icn_model_reg_read(PORT_MM_STATUS(12), 0x0d, 0, now) == 0,
                  "hold released at the close");
            now = 1260 * US;
            icn_model_reg_read(0x000c, 0, 0, now);
            CHECK(icn_model_counter(12, MM_HOLD, 2) == 0, "one rise ahead of each close");
            CHECK(icn_model_counter(12, TX_OVERRUN, 0) == 0, "no overrun");
            CHECK(icn_model_report("") == 0, "clean");
            break;
        case 1:
            CHECK(txm(12, SMD_S[0], p, 1000, 7, s) != 0, "sent whole past the close");
            break;
        case 2:
            n = frag(buf, -1, p, 420, 0);
            CHECK(txm(12, SMD_S[0], buf, n, 7, 1099 * US) != 0, "started under hold");
            break;
        }
    }
}

/*
 * Class 0 open in five entries of 2 us, then closed for 10 us, in cycles of 20 us. At 0.5 us
 * into a cycle the four events ahead all keep class 0 open, so the close is E4 at 8 us, no hold
 * rises ahead of it, and a 1,000-byte frame needs 8.592 us whole. At 4 us the close of entry 5
 * is among them, and the frame needs only 1.944 us.
 */
static const unsigned late_close[] = { 0, 0xff, 2000, 0, 0xff, 2000, 0, 0xff, 2000,
                                       0, 0xff, 2000, 0, 0xff, 2000, 0, 0xfe, 10000 };

static void test_gate_fallback_close(void)
{
    unsigned char p[1000], buf[1100];
    int n, variant;

    frame(p, BCAST, MAC_A, 1000, 151);
    for (variant = 0; variant < 2; variant++) {
        close_setup(late_close, 6, 20000, 0x01);
        now = 1000 * US;
        rx_at(13, p, 1000, 1000 * US + 400000);
        if (variant == 0) {
            CHECK(txm(12, SMD_S[0], p, 1000, 7, 1000 * US + 500000) != 0,
                  "whole frame that does not fit before E4");
        } else {
            n = frag(buf, -1, p, 560, 0);
            CHECK(txm(12, SMD_S[0], buf, n, 7, 1004 * US) == 0, "fragment ended by hold");
            n = frag(buf, SMD_S[0], p + 560, 440, 1);
            CHECK(txm(12, SMD_C[0], buf, n, 6, 1010 * US + 100000) == 0, "rest after the close");
            now = 1011 * US;
            icn_model_reg_read(0x000c, 0, 0, now);
            CHECK(icn_model_counter(12, MM_HOLD, 1) == 0, "one rise, none ahead of E4");
            CHECK(icn_model_counter(12, TX_OVERRUN, 0) == 0, "no overrun");
            CHECK(icn_model_report("") == 0, "clean");
        }
    }
}

/*
 * Closes of classes 0 and 1, both preemptable, 1 us apart keep hold up between them, so
 * MM_HOLD counts one rise a cycle. At 3 us apart hold falls at the first and rises again.
 */
static void test_gate_close_bridge(void)
{
    unsigned list[9] = { 0, 0xff, 100000, 0, 0xfe, 0, 0, 0xfc, 0 };
    int variant;

    for (variant = 0; variant < 2; variant++) {
        unsigned gap = variant ? 3000 : 1000;
        list[5] = gap;
        list[8] = 50000 - gap;
        close_setup(list, 3, 150000, 0x03);
        now = 1100 * US + 500000;
        CHECK(icn_model_reg_read(PORT_MM_STATUS(12), variant ? 0x0d : 0x1d, 0, now) == 0,
              variant ? "hold clear between closes 3 us apart" : "hold up between closes 1 us apart");
        now = 1110 * US;
        icn_model_reg_read(0x000c, 0, 0, now);
        CHECK(icn_model_counter(12, MM_HOLD, variant ? 2 : 1) == 0, "rises of hold");
        CHECK(icn_model_report("") == 0, "clean");
    }
}

/*
 * Trunk 12 verifies (no respond comes back) with no class preemptable, so class 7 takes the
 * express path with the start allowance. A 1,000-byte class 1 frame holds the line to
 * 1023.26 us while the partner's verify makes a respond due. Class 7 opens at 1020 us and
 * closes 158 byte times after the line frees, 20 more than a 64-byte frame needs. The respond
 * goes first, after which the class 7 frame no longer fits and waits for the next cycle. Sent
 * right after the respond, it would run past the close.
 */
static const unsigned respond_list[] = { 0, 0x7f, 20000, 0, 0xff, 4524, 0, 0x7f, 75476 };

static void test_gate_respond_ahead(void)
{
    unsigned char v[64], x[1000], x_out[996], e[64], e_out[64];
    long long tx_start = 1015 * US + 100000, free_at;
    int n, variant;

    n = verify_body(v);
    tagged(x, BCAST, MAC_B, 1, 1, 1000, 152);
    untag(x, 1000, x_out);
    express_pair(e, e_out, MAC_C, 153);
    for (variant = 0; variant < 2; variant++) {
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
        wr(PORT_PREEMPT(12), 0);
        wr(PORT_MM_CTRL(12), 0x00030a01);
        CHECK(txm(12, 0x07, v, n, 7, now + 300000) == 0, "own verify");
        ptp_align();
        gate_list(12, respond_list, 3, 100000, 1000000);
        rx_at(13, x, 1000, 1015 * US);
        rx_at(13, e, 64, 1016 * US);
        CHECK(txe(12, x_out, 996, tx_start) == 0, "class 1 frame");
        now = 1017 * US;
        rxm(12, 0x07, v, n, 0);
        free_at = tx_start + (8 + 996 + 12) * TRUNK_BYTE;
        CHECK(txm(12, 0x19, v, n, 7, free_at) == 0, "respond after the class 1 frame");
        if (variant == 0) {
            CHECK(txe(12, e_out, 64, 1120 * US + 100000) == 0, "class 7 in the next cycle");
            CHECK(icn_model_counter(12, TX_OVERRUN, 0) == 0, "no overrun");
            CHECK(icn_model_report("") == 0, "clean");
        } else {
            CHECK(txe(12, e_out, 64, txm_end + 12 * TRUNK_BYTE) != 0,
                  "class 7 after the respond, past its close");
        }
    }
}

/*
 * Trunk 12 runs classes 0 to 7 for 50 us, then 0 to 6, in cycles of 100 us from 1 ms. A new
 * list of class 7 alone has its base 1 ns after the second entry of a cycle starts, so the
 * swap follows that entry's start within one core cycle and may take effect a cycle late.
 * With the base 500 ns later the swap is on time.
 */
static void test_gate_crowded(void)
{
    static const unsigned old_list[] = { 0, 0xff, 50000, 0, 0x7f, 50000 };
    static const unsigned new_list[] = { 0, 0x80, 100000 };
    int variant;

    for (variant = 0; variant < 2; variant++) {
        unsigned cut = variant ? 500 : 1;
        long long t;
        start(12, 2);
        vlan(1, (1 << 12) | (1 << 13), 0x7fff, 1);
        ptp_align();
        gate_list(12, old_list, 2, 100000, 1000000);
        now = 1010 * US;
        gate_list(12, new_list, 1, 100000, 1050000 + cut);
        t = (1050000LL + cut) * 1000 + 4 * 2500 + 5000 + 1250;
        now = t;
        CHECK(icn_model_reg_read(GATE(12, GATE_STATUS), 0x00017f02, 0, t) == variant,
              variant ? "old gates shown after an ordinary swap" : "old gates shown one cycle late");
    }
}

int main(void)
{
    test_flood();
    test_vlan_edit();
    test_trap();
    test_learn();
    test_full_bucket();
    test_line_errors();
    test_ingress_drops();
    test_admission();
    test_timing();
    test_static_and_aging();
    test_host_tx();
    test_port_down();
    test_priority();
    test_registers();
    test_jabber();
    test_config_race();
    test_tx_error();
    test_host_port();
    test_host_controls();
    test_rx_disable();
    test_reenable();
    test_tx_gap();
    test_tx_max_bytes();
    test_priority_pick();
    test_mm_registers();
    test_mm_preempt();
    test_mm_class_split();
    test_mm_open_order();
    test_mm_verify();
    test_mm_verify_hold();
    test_mm_trunk_respond();
    test_mm_frag_size_change();
    test_mm_reassembly();
    test_rx_reset_end();
    test_down_window();
    test_hold_bridge();
    test_gate_crowded();
    test_gate_close_hold();
    test_gate_fallback_close();
    test_gate_close_bridge();
    test_gate_respond_ahead();
    test_max_sdu();
    test_gate_list();
    test_gate_hold();
    test_gate_express_busy();
    test_gate_hold_swap();
    test_gate_inversion();
    test_gate_head_of_line();
    test_cbs();
    test_cbs_dequeue();
    test_timestamps();
    test_timestamp_order();
    test_frer_recovery();
    test_frer_generation();
    test_stream_id();
    test_frer_reset();
    test_frer_congestion();
    test_frer_latent();
    test_frer_registers();
    test_qci_filters();
    test_qci_meter();
    test_qci_gate_list();
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}
