/* Inconnu-TSN transaction-level reference model, C and DPI-C interface */

#ifndef ICN_MODEL_H
#define ICN_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Times are in picoseconds from the same origin as the simulation (long long, SV longint).
 * Calls must come in nondecreasing time order, each at the simulation time it describes:
 * icn_model_rx when rx_dv is first sampled low after the frame, icn_model_reg_write and
 * icn_model_reg_read when the APB access completes, icn_model_tx when tx_en is first sampled
 * low after the frame. The model resolves a frame's forwarding lazily, once every event that
 * could race with its header lookup is known, so a call may arrive a little after its time.
 *
 * Frame times on a line:
 *   t_start  first receive (transmit) clock edge where rx_dv (tx_en) is sampled high
 *   t_end    first edge after the frame where it is sampled low
 * so that a clean frame lasts (preamble + SFD + len) byte times.
 *
 * Frame bytes always run from the DA to the FCS, as on the line after the SFD.
 */

/* Line flags of icn_model_rx */
#define ICN_LF_RX_ER       0x001  /* rx_er high while rx_dv high, anywhere in the burst */
#define ICN_LF_DRIBBLE     0x002  /* burst ends one nibble after the last whole byte (MII) */
#define ICN_LF_NO_SFD      0x004  /* false carrier or burst without SFD: ignored */
#define ICN_LF_TIMEOUT     0x008  /* line stopped mid-frame past RX_TIMEOUT, data is what was sent */
#define ICN_LF_RX_RESET    0x010  /* receive domain reset asserted while the frame was passed on */
#define ICN_LF_LOST        0x020  /* sent during a core, walk or receive reset: never seen */
#define ICN_LF_PRE_SHIFT   8      /* bits 15:8 preamble bytes before the SFD, 0 means 7 */
#define ICN_LF_PRE_MASK    0xff00

/* Line flags of icn_model_tx and icn_model_tx_mpacket; bits 15:8 preamble bytes as for rx */
#define ICN_LF_TX_ER       0x001  /* tx_er seen: frame abandoned, data is what was sent */

/*
 * Start delimiters of the MAC merge sublayer. SMD-S and SMD-C carry the frame count 0..3, and
 * the fragment count byte of an SMD-C uses the SMD-S codes.
 */
#define ICN_SMD_E          0xd5   /* express frame, the ordinary SFD */
#define ICN_SMD_V          0x07   /* verify */
#define ICN_SMD_R          0x19   /* respond */
#define ICN_SMD_S0         0xe6
#define ICN_SMD_S1         0x4c
#define ICN_SMD_S2         0x7f
#define ICN_SMD_S3         0xb3
#define ICN_SMD_C0         0x61
#define ICN_SMD_C1         0x52
#define ICN_SMD_C2         0x9e
#define ICN_SMD_C3         0x2a

/* Port events of icn_model_port_event */
#define ICN_EV_TX_RESET_ON     1  /* rst_*_tx_n asserted */
#define ICN_EV_TX_RESET_OFF    2  /* rst_*_tx_n released */
#define ICN_EV_TX_CLK_STOP     3  /* PHY transmit clock stopped: a watchdog cut-off may follow */
#define ICN_EV_TX_CLK_START    4  /* PHY transmit clock running again */
#define ICN_EV_RX_RESET_ON     5  /* rst_*_rx_n asserted */
#define ICN_EV_RX_RESET_OFF    6  /* rst_*_rx_n released */

/* Options of icn_model_set_option, times in ps */
#define ICN_OPT_HDR_WINDOW     1  /* header parse may lag the 64th byte by this much (2 us) */
#define ICN_OPT_LEARN_WINDOW   2  /* a learn may take effect this long after t_end (2 us) */
#define ICN_OPT_END_WINDOW     3  /* enqueue may lag t_end by this much (2 us) */
#define ICN_OPT_CMD_WINDOW     4  /* an FDB command may finish this long after its write (10 us) */
#define ICN_OPT_AGE_SLACK      5  /* length of one aging pass over all buckets (5 us) */
#define ICN_OPT_LATENCY        6  /* idle-port start latency limit, 0 turns it off (2 us) */
#define ICN_OPT_VERBOSE        7  /* 1 prints every prediction and match to stdout */
#define ICN_OPT_FIFO_CROSSING  8  /* transmit FIFO crossing in the blocking bound (4 byte times) */
#define ICN_OPT_MM_WINDOW      9  /* merge status may lag its cause by this much (2 us) */

/* Return codes of icn_model_reg_write and icn_model_reg_read */
#define ICN_OK                 0
#define ICN_ERR                1  /* mismatch, text in icn_model_last_error() */

/*
 * Reset the model to the state after the reset walk: VID 1 with members 0..13 (those present),
 * all untagged and learning, every other VID empty, PVID 1 and PCP 0 on every port, empty FDB,
 * zero counters and every register at its reset value. num_spur and num_trunk are the RTL
 * parameters (12 and 2, or 4 and 1 for the layout configuration). Returns 0, or 1 on bad
 * arguments. Must be called before any other call and may be called again to start over.
 */
int icn_model_init(int num_spur, int num_trunk);

/* Change a timing window or check option (ICN_OPT_*), normally right after init */
void icn_model_set_option(int option, long long value);

/*
 * One completed APB write, as the test made it. addr is the byte address (bits 1:0 ignored),
 * strb the pstrb value and pslverr what the DUT answered. The model applies the write only
 * when it expects no error, keeps the configuration with its time, runs FDB and VLAN commands
 * and assembles host injections (the frame enters at the last HOST_TX_DATA word). Returns 0
 * when pslverr is what the specification allows, 1 otherwise. An FDB_CMD written while the
 * model cannot tell whether the previous command is still busy accepts either answer.
 */
int icn_model_reg_write(int addr, int data, int strb, int pslverr, long long t_ps);

/*
 * One completed APB read. Registers whose value the model knows (ID, VERSION, STATUS, SCRATCH,
 * IRQ_ENABLE, the RW configuration registers, FDB registers after a command whose result is
 * not timing dependent, VLAN registers after a VLAN read command) are compared with data.
 * Counters, status bits, queue depths, host data and time are not compared. Returns 0 on a
 * match or when the value is not predicted, 1 on a mismatch or an unexpected pslverr.
 */
int icn_model_reg_read(int addr, int data, int pslverr, long long t_ps);

/*
 * A frame put on the line of spur or trunk port 'port' by the PHY model: len bytes from the DA
 * to the FCS (any FCS, good or bad), line_flags from ICN_LF_*, and its line times. The model
 * decides its fate at once where it can: an ingress drop with its reason, or one expected copy
 * per egress port with exact bytes and class. Returns the model's frame number (0, 1, ...),
 * which later messages use, or -1 for a burst that is never seen (ICN_LF_NO_SFD, ICN_LF_LOST)
 * or a wrong call.
 */
int icn_model_rx(int port, const unsigned char *data, int len, int line_flags,
                 long long t_start_ps, long long t_end_ps);

/*
 * A frame captured on egress port 'port' (0..13), len bytes from the DA to the FCS, with the
 * time its transmission started. Returns 0 when it matches an expected copy: identical bytes,
 * right port, class order kept, not before the ingress frame ended and not after the latency
 * limit on an idle port. An earlier copy of the same class that was skipped is taken as
 * dropped for congestion. Returns 1 otherwise (unexpected frame, wrong bytes, bad FCS, wrong
 * order, too early, too late), with the reason in icn_model_last_error().
 */
int icn_model_tx(int port, const unsigned char *data, int len, int line_flags,
                 long long t_start_ps);

/*
 * A frame extracted from the host port: the bytes read from HOST_RX_DATA (length with FCS from
 * HOST_RX_STATUS) and the ingress port it reports. Checked like icn_model_tx on port 14,
 * without timing, plus the ingress port. When HOST_RX_TS_SEC_HI, _SEC_LO and _NS were read
 * (in that order) since the previous extraction, they are checked as this frame's receive
 * timestamp. Returns 0 on a match, 1 otherwise.
 */
int icn_model_host_rx(const unsigned char *data, int len, int ingress_port, long long t_ps);

/* A reset or clock event on a port's line side that the testbench caused (ICN_EV_*) */
int icn_model_port_event(int port, int event, long long t_ps);

/*
 * One burst put on the receive line of spur or trunk port 'port' that had a preamble and a
 * start delimiter: smd is the delimiter byte and data the bytes after it up to the end of the
 * burst, so an SMD-C mPacket starts with its fragment count byte and every mPacket ends with
 * its mCRC or FCS. line_flags and times are those of icn_model_rx (preamble count in bits
 * 15:8, 0 meaning 7). SMD-E goes to icn_model_rx unchanged. For any other delimiter the model
 * applies the receive rules of the merge sublayer itself: false carrier while the port's merge
 * sublayer is disabled, reassembly, the refusals and their counters, a respond to each verify.
 * Returns the model's frame number when the mPacket completes a frame or is an express frame,
 * and -1 otherwise. Errors show in icn_model_errors() and icn_model_last_error().
 */
int icn_model_rx_mpacket(int port, int smd, const unsigned char *data, int len, int line_flags,
                         long long t_start_ps, long long t_end_ps);

/*
 * One burst seen on egress port 'port' (0..13): smd the byte after the preamble, data the bytes
 * after it up to the last byte before tx_en fell (or before tx_er), line_flags ICN_LF_TX_ER and
 * the preamble count in bits 15:8 (0 meaning 7), t_start as for icn_model_tx. SMD-E goes to
 * icn_model_tx. Fragments are reassembled and the whole frame is matched like an express
 * frame, timed from its first fragment. Checked here: preamble length, delimiter sequence and
 * counts, mCRCs, the fragment size rules, no preemption without a waiting express frame or
 * hold, the class split by PORT_PREEMPT while preemption is active, the short-frame rule
 * during verification, verify spacing and count, a respond to each verify received, and each
 * express frame's latest start under the blocking bound. Returns 0 when legal, 1 otherwise.
 */
int icn_model_tx_mpacket(int port, int smd, const unsigned char *data, int len, int line_flags,
                         long long t_start_ps);

/*
 * The frame that the last icn_model_tx_mpacket call completed, as reassembled from its
 * fragments, with the start of its first fragment: for the egress capture. Returns its length,
 * 0 when that call completed no frame, or -maxlen-1 when buf is too short.
 */
int icn_model_tx_completed(unsigned char *buf, int maxlen, long long *t_start_ps);

/*
 * A sample of the PTP time bus (ptp_time_sec, ptp_time_ns) taken at t_ps. The model runs the
 * gate engines and timestamps on PTP time and extrapolates it from the latest sample at the
 * rate of TIME_INCR_NS and TIME_INCR_FRAC. Give one sample after the reset walk and one after
 * every TIME_CMD set or add offset, at least 100 ns after its write completes. Transmit
 * timestamps of injected frames are predicted from the egress start times, and the
 * HOST_TX_TS registers are compared whenever no copy of a followed frame may be on a wire.
 */
int icn_model_ptp_sample(long long t_ps, long long sec, long long ns);

/*
 * SystemVerilog side. icn_model_pkg imports the calls that pass bytes as open arrays with an
 * _sv suffix (icn_model_rx_mpacket_sv, icn_model_tx_mpacket_sv, same arguments), and the
 * PHY models reach them through tb_model:
 *
 *   tb_model::rx_mpacket(port, item, flags, smd)   item.data holds the bytes after the SMD
 *   tb_model::egress_mpacket(rec, smd, preamble)   rec.data holds the bytes after the SMD
 *   tb_model::ptp_sample(sec, ns)                  the time bus at the current time
 *
 * egress_mpacket writes each frame completed from fragments to the port's capture.
 *
 * tb_model::rx and tb_model::egress stay as they are for bursts with an SFD (D5).
 */

/*
 * End-of-test reconciliation of one counter word read from the DUT (counter numbers as in
 * the counter map: 0 RX_FRAMES, 1 and 2 RX_OCTETS low and high word, ..., 12 to 18 the merge
 * sublayer, 19 TX_OVERRUN, 32 + r DROP r). Deterministic counters are compared at once, within
 * the range that timing ambiguities allow. ADMISSION, NO_DESC, PORT_DOWN, NO_BUFFER and TX_UNDERRUN are kept and checked
 * together by icn_model_report(), so that every expected copy is either delivered or counted
 * exactly once. Call it after traffic has drained. Returns 0 when the value is possible
 * so far, 1 when it is not.
 */
int icn_model_counter(int port, int counter, long long dut_value);

/*
 * The range the model allows for one counter word now, as icn_model_counter would compare it.
 * A test that keeps its traffic clear of timing ambiguities asks for lo == hi. ADMISSION,
 * NO_DESC, PORT_DOWN, NO_BUFFER and TX_UNDERRUN are not predicted one by one and return 1.
 */
int icn_model_counter_range(int port, int counter, long long *lo, long long *hi);

/*
 * Expected copies not yet seen on egress port 'port' (-1: all ports) that are still required,
 * not counting those already taken as dropped. A testbench waits for 0 or for a quiet line.
 */
int icn_model_pending(int port);

/*
 * Bytes of the copy that strict priority would send next on port 'port': the oldest required
 * copy of the highest class (its first variant when several are accepted). For messages and
 * for replaying a case through the model alone. Returns the length, 0 when nothing is
 * pending, or -maxlen-1 when buf is too short.
 */
int icn_model_peek(int port, unsigned char *buf, int maxlen);

/*
 * Final check and summary on stdout: congestion reconciliation, copies still pending, counter
 * words never given. Writes the expectations file for the tshark check when expect_path is
 * neither NULL nor empty (its columns are listed in the egress check script).
 * Returns the number of errors seen since init, 0 for a clean test.
 */
int icn_model_report(const char *expect_path);

/* Text of the last error, "" when there was none */
const char *icn_model_last_error(void);

/* Errors seen since init */
int icn_model_errors(void);

/*
 * Classic pcap files, nanosecond timestamps, link type Ethernet, frames with their FCS.
 * Handles are small integers. icn_pcap_open returns -1 when the file cannot be opened or is
 * not a pcap file. icn_pcap_read returns the frame length, 0 at the end of the file and -1 on a
 * damaged file; frames longer than maxlen are cut to maxlen and the full length is returned.
 */
int icn_pcap_open(const char *path, int write);
int icn_pcap_read(int handle, unsigned char *buf, int maxlen, long long *t_ps);
int icn_pcap_write(int handle, const unsigned char *data, int len, long long t_ps);
int icn_pcap_close(int handle);

/*
 * Stimulus convention of the case generator, one folder per test:
 *
 *   config.tsv      register writes: time_ns addr data, hexadecimal addr and data; time_ns is
 *                   "setup" for writes made in order before traffic starts, otherwise the
 *                   time from traffic start
 *   rx_pNN.pcap     frames for ingress port NN; the record time is the earliest start time
 *                   from traffic start, and the PHY model starts the frame at that time or
 *                   12 byte times after the previous frame, whichever is later
 *   rx_pNN.tsv      one line per record of rx_pNN.pcap: index, line_flags (hex, ICN_LF_*);
 *                   the flags tell the PHY model which line errors to inject
 *   host_tx.pcap    frames for host injection without FCS, record time as above
 *   host_tx.tsv     index, destination mask (hex), class
 *   case.tsv        key value lines: name, seed, run_ns (traffic window), drain_ns
 *
 * The testbench writes each egress port's frames to tx_pNN.pcap in its build folder.
 */

#ifdef __cplusplus
}
#endif

#endif
