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

  byte unsigned buffer[MAX_BYTES];
  int           pcap[NUM_PORTS];
  bit           enabled;           // frames and accesses go to the model
  int           earlier_errors;    // model errors of runs before a re-init
  int           frames_in[NUM_PORTS];
  int           frames_out[NUM_PORTS];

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
    if (icn_model_init(NUM_SPUR, NUM_TRUNK) != 0) fail("model: init refused");
    icn_model_set_option(OPT_LATENCY, STALL_PS);
    if (verbose) icn_model_set_option(OPT_VERBOSE, 1);
    enabled = 1;
  endfunction

  function automatic void open_captures();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pcap[p] = icn_pcap_open($sformatf("tx_p%02d.pcap", p), 1);
      if (pcap[p] < 0) fail($sformatf("cannot open tx_p%02d.pcap", p));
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
    if (enabled) earlier_errors += icn_model_errors();
    enabled = 0;
  endfunction

  // The captures start again with the model, so they match its expectations file
  function automatic void resume();
    close();
    open_captures();
    if (icn_model_init(NUM_SPUR, NUM_TRUNK) != 0) fail("model: init refused");
    icn_model_set_option(OPT_LATENCY, STALL_PS);
    if (verbose) icn_model_set_option(OPT_VERBOSE, 1);
    enabled = 1;
  endfunction

  function automatic void set_option(int option, longint value);
    icn_model_set_option(option, value);
  endfunction

  function automatic void reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, bit err);
    if (!enabled) return;
    check(icn_model_reg_write(int'(addr), int'(data), int'(strb), int'(err), now_ps()),
          $sformatf("write %04x = %08x%s", addr, data, err ? " (pslverr)" : ""));
  endfunction

  function automatic void reg_read(logic [15:0] addr, logic [31:0] data, bit err);
    if (!enabled) return;
    check(icn_model_reg_read(int'(addr), int'(data), int'(err), now_ps()),
          $sformatf("read %04x = %08x%s", addr, data, err ? " (pslverr)" : ""));
  endfunction

  function automatic void rx(int port, line_item item, int flags);
    int n, id, errors_before;
    if (!enabled) return;
    n = load(item.data);
    if (item.sent_bytes < n) n = item.sent_bytes;
    if (item.preamble != 7) flags |= (item.preamble & 'hFF) << LF_PRE_SHIFT;
    // -1 is also the answer for a burst the model ignores (lost or without SFD)
    errors_before = icn_model_errors();
    id = icn_model_rx_sv(port, buffer, n, flags, to_ps(item.t_start), now_ps());
    if (icn_model_errors() != errors_before)
      fail($sformatf("model: rx on port %0d refused: %s", port, icn_model_last_error()));
    item.id = id;
    frames_in[port]++;
  endfunction

  function automatic void port_event(int port, int code);
    if (!enabled) return;
    check(icn_model_port_event(port, code, now_ps()), $sformatf("port %0d event %0d", port, code));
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

    if (!enabled) return;
    check(icn_model_tx_sv(rec.port, buffer, n, cut ? LF_TX_ER : 0, to_ps(rec.t_start)),
          $sformatf("tx on port %0d of %0d bytes %s", rec.port, n, hex(rec.data)));
  endfunction

  function automatic void host_rx(octets_t data, input int ingress_port);
    int n = load(data);
    if (pcap[HOST_PORT] >= 0) void'(icn_pcap_write_sv(pcap[HOST_PORT], buffer, n, now_ps()));
    frames_out[HOST_PORT]++;
    match_expected(HOST_PORT, data);
    if (!enabled) return;
    check(icn_model_host_rx_sv(buffer, n, ingress_port, now_ps()),
          $sformatf("host extraction of %0d bytes from port %0d %s", n, ingress_port, hex(data)));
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
    check(icn_model_counter(port, index, value), $sformatf("counter %0d of port %0d = %0d", index, port, value));
  endfunction

  function automatic int pending(int port = -1);
    return enabled ? icn_model_pending(port) : 0;
  endfunction

  function automatic int report(string expect_path);
    int n = 0;
    if (enabled) n = icn_model_report(expect_path);
    return n + earlier_errors;
  endfunction

endpackage
