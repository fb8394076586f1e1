/* Replay of a generated case through the model alone, with an ideal switch on egress */

#include "icn_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NPORT      15
#define HOST       14
#define MAX_FRAME  4096
#define MAX_EVENTS 65536
#define US         1000000LL
#define T_TRAFFIC  (200 * US)

enum { EV_WRITE, EV_RX };

typedef struct {
    long long t;
    int kind;
    int port;
    int addr;
    unsigned data;
    int flags;
    long long t_start;
    int len;
    unsigned char *bytes;
} event;

static event events[MAX_EVENTS];
static int nevents;

static long long byte_ps(int port)
{
    return port < 12 ? 800000LL : 8000LL;
}

static event *add_event(void)
{
    if (nevents == MAX_EVENTS) {
        fprintf(stderr, "case_replay: too many events\n");
        exit(2);
    }
    memset(&events[nevents], 0, sizeof(event));
    return &events[nevents++];
}

static int by_time(const void *a, const void *b)
{
    const event *x = (const event *)a, *y = (const event *)b;

    if (x->t != y->t)
        return x->t < y->t ? -1 : 1;
    return x < y ? -1 : 1;
}

static void load_config(const char *dir)
{
    char path[1024], when[64];
    unsigned addr, data;
    long long setup_t = 10 * US;
    FILE *fp;
    char line[256];

    snprintf(path, sizeof(path), "%s/config.tsv", dir);
    fp = fopen(path, "r");
    if (!fp) {
        fprintf(stderr, "case_replay: no %s\n", path);
        exit(2);
    }
    while (fgets(line, sizeof(line), fp)) {
        event *e;
        if (line[0] == '#' || sscanf(line, "%63s %x %x", when, &addr, &data) != 3)
            continue;
        e = add_event();
        e->kind = EV_WRITE;
        e->addr = (int)addr;
        e->data = data;
        if (!strcmp(when, "setup")) {
            e->t = setup_t;
            setup_t += 100000;
        } else {
            e->t = T_TRAFFIC + atoll(when) * 1000;
        }
    }
    fclose(fp);
}

/* PHY model rule: start at the record time, or 12 byte times after the previous frame */
static void load_port(const char *dir, int port)
{
    char path[1024], line[256];
    unsigned char buf[MAX_FRAME];
    long long t_rec, line_free = 0;
    FILE *meta;
    int h, len;

    snprintf(path, sizeof(path), "%s/rx_p%02d.pcap", dir, port);
    h = icn_pcap_open(path, 0);
    if (h < 0)
        return;
    snprintf(path, sizeof(path), "%s/rx_p%02d.tsv", dir, port);
    meta = fopen(path, "r");
    if (!meta) {
        fprintf(stderr, "case_replay: no %s\n", path);
        exit(2);
    }
    while ((len = icn_pcap_read(h, buf, MAX_FRAME, &t_rec)) > 0) {
        int index, flags = 0, pre;
        event *e = add_event();

        do {
            if (!fgets(line, sizeof(line), meta)) {
                fprintf(stderr, "case_replay: %s is short\n", path);
                exit(2);
            }
        } while (line[0] == '#' || sscanf(line, "%d %x", &index, (unsigned *)&flags) != 2);
        pre = (flags >> 8) & 0xff;
        if (!pre)
            pre = 7;
        e->kind = EV_RX;
        e->port = port;
        e->flags = flags;
        e->t_start = T_TRAFFIC + t_rec;
        if (e->t_start < line_free + 12 * byte_ps(port))
            e->t_start = line_free + 12 * byte_ps(port);
        e->t = e->t_start + (pre + 1 + len) * byte_ps(port);
        line_free = e->t;
        e->len = len;
        e->bytes = (unsigned char *)malloc(len);
        memcpy(e->bytes, buf, len);
    }
    if (len < 0) {
        fprintf(stderr, "case_replay: damaged %s\n", path);
        exit(2);
    }
    fclose(meta);
    icn_pcap_close(h);
}

/* Host injections become register writes, 100 ns apart */
static void load_host(const char *dir)
{
    char path[1024], line[256];
    unsigned char buf[MAX_FRAME];
    long long t_rec, t = 0;
    FILE *meta;
    int h, len, i;

    snprintf(path, sizeof(path), "%s/host_tx.pcap", dir);
    h = icn_pcap_open(path, 0);
    if (h < 0)
        return;
    snprintf(path, sizeof(path), "%s/host_tx.tsv", dir);
    meta = fopen(path, "r");
    if (!meta) {
        fprintf(stderr, "case_replay: no %s\n", path);
        exit(2);
    }
    while ((len = icn_pcap_read(h, buf, MAX_FRAME, &t_rec)) > 0) {
        int index, cls;
        unsigned mask;
        event *e;

        do {
            if (!fgets(line, sizeof(line), meta))
                exit(2);
        } while (line[0] == '#' || sscanf(line, "%d %x %d", &index, &mask, &cls) != 3);
        if (T_TRAFFIC + t_rec > t)
            t = T_TRAFFIC + t_rec;
        e = add_event();
        e->kind = EV_WRITE;
        e->t = t;
        e->addr = 0x6000;
        e->data = mask | ((unsigned)cls << 16) | ((unsigned)len << 20);
        for (i = 0; i < len; i += 4) {
            t += 100000;
            e = add_event();
            e->kind = EV_WRITE;
            e->t = t;
            e->addr = 0x6004;
            e->data = buf[i] | (buf[i + 1] << 8) | (buf[i + 2] << 16) | ((unsigned)buf[i + 3] << 24);
        }
        t += 10 * US;
    }
    fclose(meta);
    icn_pcap_close(h);
}

int main(int argc, char **argv)
{
    const char *dir, *out;
    int num_spur = 12, num_trunk = 2, p, i, errors = 0, pcap[NPORT];
    long long line_free[NPORT], avail[NPORT], now = 0;
    unsigned char buf[MAX_FRAME];
    char path[1024];

    if (argc < 3) {
        fprintf(stderr, "usage: case_replay CASE_DIR OUT_DIR [NUM_SPUR NUM_TRUNK]\n");
        return 2;
    }
    dir = argv[1];
    out = argv[2];
    if (argc >= 5) {
        num_spur = atoi(argv[3]);
        num_trunk = atoi(argv[4]);
    }
    icn_model_init(num_spur, num_trunk);

    load_config(dir);
    for (p = 0; p < HOST; p++)
        load_port(dir, p);
    load_host(dir);
    qsort(events, nevents, sizeof(event), by_time);

    for (p = 0; p < NPORT; p++) {
        snprintf(path, sizeof(path), "%s/tx_p%02d.pcap", out, p);
        pcap[p] = icn_pcap_open(path, 1);
        if (pcap[p] < 0) {
            fprintf(stderr, "case_replay: cannot write %s\n", path);
            return 2;
        }
        line_free[p] = 0;
        avail[p] = -1;
    }

    /* Stimulus and egress in one time order */
    i = 0;
    for (;;) {
        long long t_tx = -1;
        int port_tx = -1;

        for (p = 0; p < NPORT; p++) {
            long long t;
            if (avail[p] < 0)
                continue;
            t = avail[p] + 500000;
            if (p != HOST && line_free[p] + 12 * byte_ps(p) > t)
                t = line_free[p] + 12 * byte_ps(p);
            if (t_tx < 0 || t < t_tx) {
                t_tx = t;
                port_tx = p;
            }
        }

        if (i < nevents && (port_tx < 0 || events[i].t <= t_tx)) {
            event *e = &events[i++];
            now = e->t;
            if (e->kind == EV_WRITE)
                errors += icn_model_reg_write(e->addr, (int)e->data, 0xf, 0, e->t) != 0;
            else
                icn_model_rx(e->port, e->bytes, e->len, e->flags, e->t_start, e->t);
        } else if (port_tx >= 0) {
            int len = icn_model_peek(port_tx, buf, MAX_FRAME);
            now = t_tx;
            if (len > 0) {
                if (port_tx == HOST)
                    errors += icn_model_host_rx(buf, len, -1, now) != 0;
                else
                    errors += icn_model_tx(port_tx, buf, len, 0, now) != 0;
                icn_pcap_write(pcap[port_tx], buf, len, now);
                line_free[port_tx] = now + (8 + len) * byte_ps(port_tx);
                avail[port_tx] = now;
            }
        } else {
            break;
        }

        for (p = 0; p < NPORT; p++) {
            int len = icn_model_peek(p, buf, MAX_FRAME);
            if (len <= 0)
                avail[p] = -1;
            else if (avail[p] < 0)
                avail[p] = now;
        }
    }

    for (p = 0; p < NPORT; p++)
        icn_pcap_close(pcap[p]);
    snprintf(path, sizeof(path), "%s/expect.tsv", out);
    errors += icn_model_report(path);
    printf("case_replay: %s, %d errors\n", dir, errors);
    return errors != 0;
}
