/* Classic pcap files for stimulus and egress captures */

#include "icn_model.h"

#include <stdio.h>
#include <string.h>

#define PCAP_MAGIC_US 0xa1b2c3d4u
#define PCAP_MAGIC_NS 0xa1b23c4du
#define PCAP_FILES    64
#define LINKTYPE_ETHERNET 1

typedef struct {
    FILE *fp;
    int write;
    int swap;
    int nanosec;
} pcap_file;

static pcap_file files[PCAP_FILES];

static unsigned swap32(unsigned v, int swap)
{
    if (!swap)
        return v;
    return (v >> 24) | ((v >> 8) & 0xff00) | ((v << 8) & 0xff0000) | (v << 24);
}

static int put32(FILE *fp, unsigned v)
{
    unsigned char b[4];

    b[0] = (unsigned char)(v & 0xff);
    b[1] = (unsigned char)((v >> 8) & 0xff);
    b[2] = (unsigned char)((v >> 16) & 0xff);
    b[3] = (unsigned char)(v >> 24);
    return fwrite(b, 1, 4, fp) == 4 ? 0 : -1;
}

static int get32(FILE *fp, unsigned *v, int swap)
{
    unsigned char b[4];

    if (fread(b, 1, 4, fp) != 4)
        return -1;
    *v = swap32((unsigned)b[0] | ((unsigned)b[1] << 8) | ((unsigned)b[2] << 16) |
                ((unsigned)b[3] << 24), swap);
    return 0;
}

int icn_pcap_open(const char *path, int write)
{
    int h;
    pcap_file *pf;

    for (h = 0; h < PCAP_FILES && files[h].fp; h++)
        ;
    if (h == PCAP_FILES || !path)
        return -1;
    pf = &files[h];
    pf->fp = fopen(path, write ? "wb" : "rb");
    if (!pf->fp)
        return -1;
    pf->write = write;
    pf->swap = 0;
    pf->nanosec = 1;

    if (write) {
        unsigned char rest[4] = { 2, 0, 4, 0 };
        if (put32(pf->fp, PCAP_MAGIC_NS) || fwrite(rest, 1, 4, pf->fp) != 4 ||
            put32(pf->fp, 0) || put32(pf->fp, 0) || put32(pf->fp, 65535) ||
            put32(pf->fp, LINKTYPE_ETHERNET)) {
            fclose(pf->fp);
            pf->fp = NULL;
            return -1;
        }
    } else {
        unsigned magic, link;
        unsigned char hdr[24];

        if (fread(hdr, 1, 24, pf->fp) != 24)
            goto bad;
        magic = (unsigned)hdr[0] | ((unsigned)hdr[1] << 8) | ((unsigned)hdr[2] << 16) |
                ((unsigned)hdr[3] << 24);
        if (magic == PCAP_MAGIC_US || magic == PCAP_MAGIC_NS) {
            pf->swap = 0;
        } else if (swap32(magic, 1) == PCAP_MAGIC_US || swap32(magic, 1) == PCAP_MAGIC_NS) {
            pf->swap = 1;
            magic = swap32(magic, 1);
        } else {
            goto bad;
        }
        pf->nanosec = magic == PCAP_MAGIC_NS;
        link = swap32((unsigned)hdr[20] | ((unsigned)hdr[21] << 8) | ((unsigned)hdr[22] << 16) |
                      ((unsigned)hdr[23] << 24), pf->swap);
        if ((link & 0x0fffffff) != LINKTYPE_ETHERNET)
            goto bad;
    }
    return h;

bad:
    fclose(pf->fp);
    pf->fp = NULL;
    return -1;
}

int icn_pcap_read(int handle, unsigned char *buf, int maxlen, long long *t_ps)
{
    pcap_file *pf;
    unsigned sec, frac, caplen, origlen;
    int c;

    if (handle < 0 || handle >= PCAP_FILES || !files[handle].fp || files[handle].write)
        return -1;
    pf = &files[handle];
    c = fgetc(pf->fp);
    if (c == EOF)
        return 0;
    ungetc(c, pf->fp);
    if (get32(pf->fp, &sec, pf->swap) || get32(pf->fp, &frac, pf->swap) ||
        get32(pf->fp, &caplen, pf->swap) || get32(pf->fp, &origlen, pf->swap))
        return -1;
    if (caplen > 262144)
        return -1;
    if (t_ps)
        *t_ps = (long long)sec * 1000000000000LL +
                (long long)frac * (pf->nanosec ? 1000LL : 1000000LL);
    if ((int)caplen <= maxlen) {
        if (fread(buf, 1, caplen, pf->fp) != caplen)
            return -1;
    } else {
        if (fread(buf, 1, (size_t)maxlen, pf->fp) != (size_t)maxlen ||
            fseek(pf->fp, (long)(caplen - (unsigned)maxlen), SEEK_CUR))
            return -1;
    }
    return (int)caplen;
}

int icn_pcap_write(int handle, const unsigned char *data, int len, long long t_ps)
{
    pcap_file *pf;
    long long ns = t_ps / 1000;

    if (handle < 0 || handle >= PCAP_FILES || !files[handle].fp || !files[handle].write ||
        len < 0 || t_ps < 0)
        return -1;
    pf = &files[handle];
    if (put32(pf->fp, (unsigned)(ns / 1000000000LL)) ||
        put32(pf->fp, (unsigned)(ns % 1000000000LL)) || put32(pf->fp, (unsigned)len) ||
        put32(pf->fp, (unsigned)len) || fwrite(data, 1, (size_t)len, pf->fp) != (size_t)len)
        return -1;
    return 0;
}

int icn_pcap_close(int handle)
{
    int r;

    if (handle < 0 || handle >= PCAP_FILES || !files[handle].fp)
        return -1;
    r = fclose(files[handle].fp);
    files[handle].fp = NULL;
    return r ? -1 : 0;
}
