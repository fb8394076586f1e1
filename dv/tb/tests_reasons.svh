// Receive reason tests of tb_env: long bursts and faults before the SFD

  function string reason_name(int reason);
    case (reason)
      ICN_RSN_FCS:         return "FCS";
      ICN_RSN_RUNT:        return "RUNT";
      ICN_RSN_OVERSIZE:    return "OVERSIZE";
      ICN_RSN_RX_ERROR:    return "RX_ERROR";
      ICN_RSN_JABBER:      return "JABBER";
      ICN_RSN_RX_TIMEOUT:  return "RX_TIMEOUT";
      ICN_RSN_REASSEMBLY:  return "REASSEMBLY";
      ICN_RSN_RX_RESET:    return "RX_RESET";
      ICN_RSN_RX_DISABLED: return "RX_DISABLED";
      default:             return $sformatf("drop reason %0d", reason);
    endcase
  endfunction

  // Counters of one port read before a case
  int unsigned reason_mark[NUM_PORTS][ICN_RSN_COUNT];
  int unsigned frames_mark[NUM_PORTS];
  int unsigned cutoff_mark[NUM_PORTS];
  int unsigned ass_error_mark[NUM_PORTS];

  task mark_reasons(int port);
    logic [31:0] value;
    for (int r = 1; r < ICN_RSN_COUNT; r++) begin
      read_counter(port, ICN_MIB_DROP_BASE + r, value);
      reason_mark[port][r] = value;
    end
    read_counter(port, ICN_MIB_RX_FRAMES, value);
    frames_mark[port] = value;
    read_counter(port, ICN_MIB_RX_CUTOFF, value);
    cutoff_mark[port] = value;
    read_counter(port, ICN_MIB_MM_ASS_ERROR, value);
    ass_error_mark[port] = value;
  endtask

  function string count_text(string name, int delta);
    return delta != 0 ? $sformatf(" %s +%0d", name, delta) : "";
  endfunction

  // Since the mark, exactly one drop, of the given reason, no frame received, and the given
  // numbers of cut-offs and aborted reassemblies
  task expect_reason(int port, int reason, string what, int cutoffs = 0, int ass_errors = 0);
    logic [31:0] value;
    string seen = "";
    string wanted = $sformatf(" %s +1", reason_name(reason));
    bit ok = 1;
    int delta;

    for (int r = 1; r < ICN_RSN_COUNT; r++) begin
      read_counter(port, ICN_MIB_DROP_BASE + r, value);
      delta = int'(value - reason_mark[port][r]);
      seen = {seen, count_text(reason_name(r), delta)};
      if (delta != (r == reason ? 1 : 0)) ok = 0;
    end
    read_counter(port, ICN_MIB_RX_FRAMES, value);
    delta = int'(value - frames_mark[port]);
    seen = {seen, count_text("RX_FRAMES", delta)};
    if (delta != 0) ok = 0;
    read_counter(port, ICN_MIB_RX_CUTOFF, value);
    delta = int'(value - cutoff_mark[port]);
    seen = {seen, count_text("RX_CUTOFF", delta)};
    wanted = {wanted, count_text("RX_CUTOFF", cutoffs)};
    if (delta != cutoffs) ok = 0;
    read_counter(port, ICN_MIB_MM_ASS_ERROR, value);
    delta = int'(value - ass_error_mark[port]);
    seen = {seen, count_text("MM_ASS_ERROR", delta)};
    wanted = {wanted, count_text("MM_ASS_ERROR", ass_errors)};
    if (delta != ass_errors) ok = 0;

    if (seen == "") seen = " nothing";
    if (!ok) fail($sformatf("port %0d, %s: counted%s, expected%s", port, what, seen, wanted));
    else note($sformatf("port %0d, %s: counted%s", port, what, seen));
  endtask

  function real settle_ns(int port);
    return port < NUM_SPUR ? 10000.0 : 5000.0;
  endfunction

  // One burst that must be dropped with the given reason
  task reason_case(int port, line_item item, int reason, string what, int cutoffs = 0, int ass_errors = 0);
    mark_reasons(port);
    send_item(port, item);
    wait_item(item);
    #(settle_ns(port));
    expect_reason(port, reason, what, cutoffs, ass_errors);
  endtask

  task delivered(int port, int dest, line_item item);
    tb_model::expect_frame(dest, item.data);
    send_item(port, item);
    wait_item(item);
  endtask

  task cut_off_restore(int port);
    logic [31:0] value;
    rd(port_reg(port, ICN_REG_PORT_STATUS), value);
    if (value[0] !== 1'b1) fail($sformatf("port %0d: PORT_STATUS %08x after a jabber cut-off", port, value));
    wr(port_reg(port, ICN_REG_PORT_REENABLE), 32'h1);
    wr(ICN_REG_IRQ_STATUS, 32'h01);
  endtask

  // ------------------------------------------------------------------------------------------
  // Bursts past 1,522 bytes: the reason comes from the whole burst

  function line_item long_item(int port, int index, int rx_er_at = -1);
    line_item item = item_of(make_frame(SINK_A, mac_of(port, index), 1600, -1, 0, 0, 16'h88B5, gen));
    item.rx_er_at = rx_er_at;
    return item;
  endfunction

  task long_trunk(int port);
    int er_bytes[6] = '{100, 1521, 1522, 1523, 1530, 1599};
    line_item item;
    delivered(port, 13, item_of(make_frame(SINK_A, mac_of(port, 1), 64, -1, 0, 0, 16'h88B5, gen)));

    foreach (er_bytes[i])
      reason_case(port, long_item(port, 10 + i, er_bytes[i]), ICN_RSN_RX_ERROR,
                  $sformatf("1,600 bytes with rx_er on byte %0d", er_bytes[i]));

    // Reset asserted at byte 1,560, released after the burst
    mark_reasons(port);
    item = long_item(port, 20);
    send_item(port, item);
    wait_rx_start(port);
    #((8 + 1560) * 8.0);
    if (!rx_dv_of(port)) fail("test set-up: the 1,600-byte burst ended before its receive reset");
    line_reset(port, 0, 1);
    wait_item(item);
    #100;
    line_reset(port, 0, 0);
    #(settle_ns(port));
    expect_reason(port, ICN_RSN_RX_RESET, "1,600 bytes with a receive reset from byte 1,560 on");

    // Reset four clocks and a half after rx_dv falls finds the burst ended
    mark_reasons(port);
    item = long_item(port, 21);
    send_item(port, item);
    wait_rx_start(port);
    while (rx_dv_of(port)) #0.5;
    #(4.0 * 8.0 + 4.0);
    line_reset_pulse(port, 0, 40.0);
    wait_item(item);
    #(settle_ns(port));
    expect_reason(port, ICN_RSN_OVERSIZE, "1,600 bytes with a receive reset after the burst");

    // Preemptable: 1,000 bytes in an SMD-S fragment, 600 in its continuation with rx_er
    mm_link(port, 0, 0);
    #5000;
    item = preempt_item(SINK_A, mac_of(port, 22), 1600, '{1000});
    item.rx_er_at = 1560;
    reason_case(port, item, ICN_RSN_RX_ERROR, "1,600 preemptable bytes with rx_er on byte 1,560", 0, 1);
    if (item.fragments != 2) fail($sformatf("test set-up: the frame went out in %0d mPackets", item.fragments));
    delivered(port, 13, preempt_item(SINK_A, mac_of(port, 23), 300, '{150}));
  endtask

  task test_rx_reason_long();
    line_item jabber_item, timeout_item;
    power_on();
    fdb_static(SINK_A, 1, 15'h2000);
    tb_model::strict[13] = 1;

    // The jabber cut falls on byte 1,552 of spur 1's frame. Spur 2's clock stops at byte 1,540,
    // which is within the same limit.
    wr(ICN_REG_JABBER_LIMIT, 32'd1560);
    wr(ICN_REG_IRQ_ENABLE, 32'h01);
    jabber_item = long_item(1, 30);
    timeout_item = long_item(2, 31);
    timeout_item.stop_clk_at = 1540;
    timeout_item.stop_ns = 12000.0;
    timeout_item.flags = tb_model::LF_TIMEOUT;

    fork
      long_trunk(12);
      begin
        reason_case(1, jabber_item, ICN_RSN_JABBER, "1,600 bytes cut off by the jabber guard", 1);
        cut_off_restore(1);
      end
      reason_case(2, timeout_item, ICN_RSN_RX_TIMEOUT, "1,600 bytes with the clock stopped at byte 1,540");
    join
    wr(ICN_REG_JABBER_LIMIT, 32'd2000);
  endtask

  // ------------------------------------------------------------------------------------------
  // rx_er in the preamble or on the delimiter, and guard cut-offs before the SFD

  function line_item trapped_item(int port, int index, int length, int pre_er_at = -1);
    line_item item = item_of(make_frame(TRAP_DA, mac_of(port, index), length, -1, 0, 0, 16'h88B5, gen));
    item.pre_er_at = pre_er_at;
    return item;
  endfunction

  function line_item trapped_preempt(int port, int index, int length, int pre_er_at = -1);
    line_item item = trapped_item(port, index, length, pre_er_at);
    item.mm = MM_PREEMPT;
    return item;
  endfunction

  // rx_er on the first preamble symbol, a middle one, and the delimiter
  task header_errors(int port, bit preemptable);
    int symbols[$];
    string kind = preemptable ? "SMD-S" : "SFD";
    if (port < NUM_SPUR) symbols = '{0, 7, 14, 15};
    else symbols = '{0, 3, 7};

    foreach (symbols[i]) begin
      line_item item = preemptable ? trapped_preempt(port, 40 + i, 64, symbols[i]) : trapped_item(port, i, 64, symbols[i]);
      string where = symbols[i] < (port < NUM_SPUR ? 14 : 7) ? "preamble" : kind;
      reason_case(port, item, ICN_RSN_RX_ERROR, $sformatf("burst with an %s, rx_er on %s symbol %0d", kind, where,
                                                          symbols[i]), 0, preemptable);
    end
    if (preemptable) delivered(port, HOST_PORT, trapped_preempt(port, 48, 64));
    else delivered(port, HOST_PORT, trapped_item(port, 8, 64));
  endtask

  // Clock held for 4,800 core cycles after 3 and after 10 preamble nibbles
  task preamble_timeouts(int port);
    int stops[2] = '{4, 11};
    foreach (stops[i]) begin
      line_item item = trapped_item(port, 20 + i, 64);
      item.pre_stop_at = stops[i];
      item.stop_ns = 12000.0;
      item.flags = tb_model::LF_TIMEOUT;
      reason_case(port, item, ICN_RSN_RX_TIMEOUT,
                  $sformatf("clock stopped after %0d preamble nibbles", stops[i] - 1));
    end
    delivered(port, HOST_PORT, trapped_item(port, 28, 64));
  endtask

  task test_rx_reason_preamble();
    line_item item;
    power_on();
    host_poll = 1;
    tb_model::strict[HOST_PORT] = 1;

    fork
      begin
        header_errors(12, 0);
        mm_link(12, 0, 0);
        #5000;
        header_errors(12, 1);
      end
      begin
        // Jabber limit of 40 byte times against 60 preamble bytes, alone on the spurs
        wr(ICN_REG_JABBER_LIMIT, 32'd40);
        tb_mm::jabber_limit = 40;
        item = trapped_item(2, 30, 64);
        item.preamble = 60;
        reason_case(2, item, ICN_RSN_JABBER, "60 preamble bytes against a jabber limit of 40", 1);
        cut_off_restore(2);
        wr(ICN_REG_JABBER_LIMIT, 32'd2000);
        tb_mm::jabber_limit = 2000;

        mm_link(0, 0, 0);
        #5000;
        fork
          header_errors(1, 0);
          header_errors(0, 1);
          preamble_timeouts(3);
          delivered(2, HOST_PORT, trapped_item(2, 31, 64));
        join
      end
    join
  endtask
