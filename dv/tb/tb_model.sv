// Link to the C reference model, egress capture and hand-written expectations
`timescale 1ns/1ps

package tb_model;
  import tb_pkg::*;
  import icn_model_pkg::*;

  localparam int MAX_BYTES = 16384;

  localparam int LF_RX_ER     = icn_model_pkg::ICN_LF_RX_ER;
  localparam int LF_DRIBBLE   = icn_model_pkg::ICN_LF_DRIBBLE;
  localparam int LF_NO_SFD    = icn_model_pkg::ICN_LF_NO_SFD;
  localparam int LF_TIMEOUT   = icn_model_pkg::ICN_LF_TIMEOUT;
  localparam int LF_RX_RESET  = icn_model_pkg::ICN_LF_RX_RESET;
  localparam int LF_LOST      = icn_model_pkg::ICN_LF_LOST;
  localparam int LF_PRE_SHIFT = icn_model_pkg::ICN_LF_PRE_SHIFT;
  localparam int LF_TX_ER     = icn_model_pkg::ICN_LF_TX_ER;

  localparam int EV_TX_RESET_ON  = icn_model_pkg::ICN_EV_TX_RESET_ON;
  localparam int EV_TX_RESET_OFF = icn_model_pkg::ICN_EV_TX_RESET_OFF;
  localparam int EV_TX_CLK_STOP  = icn_model_pkg::ICN_EV_TX_CLK_STOP;
  localparam int EV_TX_CLK_START = icn_model_pkg::ICN_EV_TX_CLK_START;
  localparam int EV_RX_RESET_ON  = icn_model_pkg::ICN_EV_RX_RESET_ON;
  localparam int EV_RX_RESET_OFF = icn_model_pkg::ICN_EV_RX_RESET_OFF;

  localparam int OPT_LATENCY = icn_model_pkg::ICN_OPT_LATENCY;
  localparam int OPT_VERBOSE = icn_model_pkg::ICN_OPT_VERBOSE;

  localparam int SMD_E = icn_model_pkg::ICN_SMD_E;
  localparam int SMD_V = icn_model_pkg::ICN_SMD_V;
  localparam int SMD_R = icn_model_pkg::ICN_SMD_R;

  byte unsigned buffer[MAX_BYTES];
  byte unsigned read_buffer[MAX_BYTES];
  int           pcap[NUM_PORTS];
  bit           enabled;           // frames and accesses go to the model
  int           earlier_errors;    // model errors of runs before a re-init
  int           frames_in[NUM_PORTS];
  int           frames_out[NUM_PORTS];

  // Model calls held while a burst that may have been lost is undecided
  typedef enum {CALL_WRITE, CALL_READ, CALL_RX, CALL_EVENT, CALL_TX, CALL_HOST, CALL_RX_MP,
                CALL_TX_MP, CALL_PTP} call_kind_t;

  class model_call;
    call_kind_t kind;
    int         port, flags, code, smd;
    longint     sec, ns;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit         err;
    longint     t_ps, t_start_ps;
    line_item   item;
    octets_t    bytes;
  endclass

  model_call held[$];
  int        undecided;
  int        maybe_received, maybe_lost;

  // Hand-written expectations, checked next to the model
  octets_t      expected[NUM_PORTS][$];
  bit           strict[NUM_PORTS];

  function automatic longint now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  function automatic longint to_ps(realtime t);
    return longint'(t * 1000.0 + 0.5);
  endfunction

  function automatic int load(octets_t data);
    int n = data.size() < MAX_BYTES ? data.size() : MAX_BYTES;
    for (int i = 0; i < n; i++) buffer[i] = data[i];
    return n;
  endfunction

  function automatic void check(int rc, string what);
    if (rc != 0) fail($sformatf("model: %s: %s", what, icn_model_last_error()));
  endfunction

  // The specification sets no start latency, except trunk to spur in the latency test, so the
  // model's idle-port limit only catches stalls here.
  localparam longint STALL_PS = 5000000;

  function automatic void init();
    if (enabled) earlier_errors += icn_model_errors();
    if (icn_model_init(PRESENT_SPURS, PRESENT_TRUNKS) != 0) fail("model: init refused");
    icn_model_set_option(OPT_LATENCY, STALL_PS);
    if (verbose) icn_model_set_option(OPT_VERBOSE, 1);
    enabled = 1;
  endfunction

  function automatic void open_captures(string folder = ".");
    for (int p = 0; p < NUM_PORTS; p++) begin
      pcap[p] = icn_pcap_open($sformatf("%s/tx_p%02d.pcap", folder, p), 1);
      if (pcap[p] < 0) fail($sformatf("cannot open %s/tx_p%02d.pcap", folder, p));
    end
  endfunction

  function automatic void open(string test, int seed);
    open_captures();
    init();
  endfunction

  function automatic void close();
    for (int p = 0; p < NUM_PORTS; p++) if (pcap[p] >= 0) void'(icn_pcap_close(pcap[p]));
  endfunction

  // Stops model calls from the core reset until the model is started again after the walk
  function automatic void suspend();
    settle();
    if (enabled) earlier_errors += icn_model_errors();
    enabled = 0;
  endfunction

  // The captures start again with the model, so they match its expectations file
  function automatic void resume(string folder = ".");
    close();
    open_captures(folder);
    if (icn_model_init(PRESENT_SPURS, PRESENT_TRUNKS) != 0) fail("model: init refused");
    icn_model_set_option(OPT_LATENCY, STALL_PS);
    if (verbose) icn_model_set_option(OPT_VERBOSE, 1);
    enabled = 1;
  endfunction

  function automatic void set_option(int option, longint value);
    icn_model_set_option(option, value);
  endfunction

  // A package function is inlined into every caller, and every PHY instance reaches this one, so
  // it is a class method, which is compiled once.
  class model_calls;
    static function void dispatch(model_call call);
      int n, id, errors_before;
      case (call.kind)
        CALL_WRITE:
          check(icn_model_reg_write(int'(call.addr), int'(call.data), int'(call.strb), int'(call.err), call.t_ps),
                $sformatf("write %04x = %08x%s", call.addr, call.data, call.err ? " (pslverr)" : ""));
        CALL_READ:
          check(icn_model_reg_read(int'(call.addr), int'(call.data), int'(call.err), call.t_ps),
                $sformatf("read %04x = %08x%s", call.addr, call.data, call.err ? " (pslverr)" : ""));
        CALL_RX: begin
          n = load(call.item.data);
          if (call.item.sent_bytes < n) n = call.item.sent_bytes;
          // -1 is also the answer for a burst the model ignores (lost or without SFD)
          errors_before = icn_model_errors();
          id = icn_model_rx_sv(call.port, buffer, n, call.flags, call.t_start_ps, call.t_ps);
          if (icn_model_errors() != errors_before)
            fail($sformatf("model: rx on port %0d refused: %s", call.port, icn_model_last_error()));
          call.item.id = id;
        end
        CALL_EVENT:
          check(icn_model_port_event(call.port, call.code, call.t_ps), $sformatf("port %0d event %0d", call.port, call.code));
        CALL_TX: begin
          n = load(call.bytes);
          check(icn_model_tx_sv(call.port, buffer, n, call.flags, call.t_start_ps),
                $sformatf("tx on port %0d of %0d bytes %s", call.port, n, hex(call.bytes)));
        end
        CALL_HOST: begin
          n = load(call.bytes);
          check(icn_model_host_rx_sv(buffer, n, call.code, call.t_ps),
                $sformatf("host extraction of %0d bytes from port %0d %s", n, call.code, hex(call.bytes)));
        end
        CALL_RX_MP: begin
          n = load(call.item.data);
          if (call.item.sent_bytes < n) n = call.item.sent_bytes;
          errors_before = icn_model_errors();
          id = icn_model_rx_mpacket_sv(call.port, call.smd, buffer, n, call.flags, call.t_start_ps, call.t_ps);
          if (icn_model_errors() != errors_before)
            fail($sformatf("model: mPacket %02x on port %0d refused: %s", call.smd, call.port,
                           icn_model_last_error()));
          call.item.id = id;
        end
        CALL_TX_MP: begin
          longint t_first;
          n = load(call.bytes);
          check(icn_model_tx_mpacket_sv(call.port, call.smd, buffer, n, call.flags, call.t_start_ps),
                $sformatf("mPacket %02x on port %0d of %0d bytes %s", call.smd, call.port, n, hex(call.bytes)));
          // A frame finished from fragments goes to the capture as one frame
          n = icn_model_tx_completed_sv(buffer, t_first);
          if (n > 0 && pcap[call.port] >= 0) void'(icn_pcap_write_sv(pcap[call.port], buffer, n, t_first));
          if (n > 0) frames_out[call.port]++;
        end
        CALL_PTP:
          check(icn_model_ptp_sample(call.t_ps, call.sec, call.ns), "PTP time sample");
      endcase
    endfunction
  endclass

  function automatic void submit(model_call call);
    if (!enabled) return;
    if (undecided > 0) held.push_back(call);
    else model_calls::dispatch(call);
  endfunction

  // A burst that started inside a receive recovery window may be lost without a trace, so the
  // model hears of it, and of everything after it, only once its fate is known. It counts as
  // received when an unchanged copy of it left a port, and as lost otherwise.
  function automatic void settle();
    foreach (held[i]) begin
      model_call call = held[i];
      if (call.kind == CALL_RX && call.item.maybe_lost) begin
        bit seen = 0;
        foreach (held[j])
          if ((held[j].kind == CALL_TX && held[j].flags == 0 || held[j].kind == CALL_HOST) &&
              held[j].bytes == call.item.data)
            seen = 1;
        if (seen) maybe_received++;
        else begin
          call.flags |= LF_LOST;
          maybe_lost++;
        end
        note($sformatf("port %0d: burst started %0.3f us inside its recovery window was %s", call.port,
                       real'(call.t_start_ps) / 1.0e6, seen ? "received" : "lost"));
        call.item.maybe_lost = 0;
      end
      model_calls::dispatch(call);
    end
    held.delete();
    undecided = 0;
  endfunction

  function automatic void reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, bit err);
    model_call call = new();
    call.kind = CALL_WRITE;
    call.addr = addr;
    call.data = data;
    call.strb = strb;
    call.err = err;
    call.t_ps = now_ps();
    submit(call);
  endfunction

  function automatic void reg_read(logic [15:0] addr, logic [31:0] data, bit err);
    model_call call = new();
    call.kind = CALL_READ;
    call.addr = addr;
    call.data = data;
    call.err = err;
    call.t_ps = now_ps();
    submit(call);
  endfunction

  function automatic void rx(int port, line_item item, int flags);
    model_call call = new();
    if (!enabled) return;
    if (item.preamble != 7) flags |= (item.preamble & 'hFF) << LF_PRE_SHIFT;
    call.kind = CALL_RX;
    call.port = port;
    call.item = item;
    call.flags = flags;
    call.t_start_ps = to_ps(item.t_start);
    call.t_ps = now_ps();
    if (item.maybe_lost && !(flags & (LF_LOST | LF_NO_SFD))) undecided++;
    else item.maybe_lost = 0;
    submit(call);
    frames_in[port]++;
  endfunction

  // A burst with a start delimiter other than the SFD; item.data holds the bytes after it
  function automatic void rx_mpacket(int port, line_item item, int flags, int smd);
    model_call call = new();
    if (!enabled) return;
    if (item.preamble != 7) flags |= (item.preamble & 'hFF) << LF_PRE_SHIFT;
    call.kind = CALL_RX_MP;
    call.port = port;
    call.item = item;
    call.flags = flags;
    call.smd = smd;
    call.t_start_ps = to_ps(item.t_start);
    call.t_ps = now_ps();
    if (item.maybe_lost && !(flags & (LF_LOST | LF_NO_SFD))) undecided++;
    else item.maybe_lost = 0;
    submit(call);
    frames_in[port]++;
  endfunction

  // The time bus as sampled now
  function automatic void ptp_sample(longint sec, longint ns);
    model_call call = new();
    call.kind = CALL_PTP;
    call.sec = sec;
    call.ns = ns;
    call.t_ps = now_ps();
    submit(call);
  endfunction

  function automatic void port_event(int port, int code);
    model_call call = new();
    call.kind = CALL_EVENT;
    call.port = port;
    call.code = code;
    call.t_ps = now_ps();
    submit(call);
  endfunction

  // Every burst seen leaving a port
  function automatic void egress(egress_record rec);
    int n;
    bit cut = rec.tx_er || rec.abandoned;
    port_agent ag = agent(rec.port);

    n = load(rec.data);
    if (pcap[rec.port] >= 0 && !cut) void'(icn_pcap_write_sv(pcap[rec.port], buffer, n, to_ps(rec.t_start)));
    if (ag.keep_egress) ag.egress.push_back(rec);
    ag.tx_bursts++;

    if (!cut && !rec.preamble_ok) fail($sformatf("port %0d: bad preamble or SFD before %s", rec.port, hex(rec.data)));
    if (!cut && rec.odd_nibble) fail($sformatf("port %0d: burst ends on an odd nibble", rec.port));
    if (!cut && !fcs_ok(rec.data)) fail($sformatf("port %0d: bad FCS on %s", rec.port, hex(rec.data)));
    if (!cut && (rec.data.size() < 64 || rec.data.size() > 1522))
      fail($sformatf("port %0d: frame of %0d bytes sent", rec.port, rec.data.size()));

    if (!cut) begin
      frames_out[rec.port]++;
      match_expected(rec.port, rec.data);
    end

    begin
      model_call call = new();
      call.kind = CALL_TX;
      call.port = rec.port;
      call.bytes = rec.data;
      call.flags = cut ? LF_TX_ER : 0;
      call.t_start_ps = to_ps(rec.t_start);
      submit(call);
    end
  endfunction

  // Every burst seen leaving a port with its start delimiter and preamble length; rec.data holds
  // the bytes after the delimiter. Bursts with the SFD and seven preamble bytes go to egress().
  function automatic void egress_mpacket(egress_record rec, int smd, int preamble);
    bit cut = rec.tx_er || rec.abandoned;
    port_agent ag = agent(rec.port);
    model_call call;

    if (smd == SMD_E && preamble == 7) begin
      egress(rec);
      return;
    end
    if (ag.keep_egress) ag.egress.push_back(rec);
    ag.tx_bursts++;
    if (!cut && rec.odd_nibble) fail($sformatf("port %0d: burst ends on an odd nibble", rec.port));

    call = new();
    call.kind = CALL_TX_MP;
    call.port = rec.port;
    call.bytes = rec.data;
    call.smd = smd;
    call.flags = (cut ? LF_TX_ER : 0) | ((preamble & 'hFF) << LF_PRE_SHIFT);
    call.t_start_ps = to_ps(rec.t_start);
    submit(call);
  endfunction

  function automatic void host_rx(octets_t data, input int ingress_port);
    int n = load(data);
    if (pcap[HOST_PORT] >= 0) void'(icn_pcap_write_sv(pcap[HOST_PORT], buffer, n, now_ps()));
    frames_out[HOST_PORT]++;
    match_expected(HOST_PORT, data);
    begin
      model_call call = new();
      call.kind = CALL_HOST;
      call.bytes = data;
      call.code = ingress_port;
      call.t_ps = now_ps();
      submit(call);
    end
  endfunction

  function automatic void expect_frame(int port, octets_t data);
    expected[port].push_back(data);
  endfunction

  function automatic void match_expected(int port, octets_t data);
    foreach (expected[port][i]) begin
      if (expected[port][i] == data) begin
        expected[port].delete(i);
        return;
      end
    end
    if (strict[port]) fail($sformatf("port %0d: frame not in the test's own expectations: %s", port, hex(data)));
  endfunction

  function automatic void report_expected();
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (expected[p][i])
        fail($sformatf("port %0d: expected frame never sent: %s", p, hex(expected[p][i])));
  endfunction

  function automatic void counter(int port, int index, longint value);
    if (!enabled) return;
    settle();
    check(icn_model_counter(port, index, value), $sformatf("counter %0d of port %0d = %0d", index, port, value));
  endfunction

  function automatic int pending(int port = -1);
    if (undecided > 0) return 1;
    return enabled ? icn_model_pending(port) : 0;
  endfunction

  // Closes one model run with its expectations file; later reports count its errors only
  function automatic int report_run(string expect_path);
    int n = 0;
    settle();
    if (enabled) begin
      n = icn_model_report(expect_path);
      earlier_errors += n;
    end
    enabled = 0;
    return n;
  endfunction

  function automatic int report(string expect_path);
    int n = 0;
    settle();
    if (enabled) n = icn_model_report(expect_path);
    return n + earlier_errors;
  endfunction

endpackage
