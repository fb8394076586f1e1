// Class order across preemption changes, transmit re-enables and the host port's own controls

  // Frame of length bytes injected by the host to one port with its class; returns it with
  // the FCS the host port appends
  task inject_to(int port, int traffic_class, int length, int index, output octets_t frame);
    octets_t data;
    bit err;
    frame = make_frame(sink_of(port), mac_of(HOST_PORT, index), length, -1, 0, 0, 16'h88B5, gen);
    data = frame;
    repeat (4) void'(data.pop_back());
    host_inject(data, 15'(1) << port, traffic_class, err);
    if (err) fail($sformatf("injection of %0d bytes to port %0d returned pslverr", length, port));
  endtask

  // ------------------------------------------------------------------------------------------
  // Class order when a class leaves the preemptable path under an open frame

  // Where the change falls: the enable cleared or PORT_PREEMPT cleared while frame A is open
  // between its fragments, or PORT_PREEMPT cleared during A's first fragment
  localparam int CHANGE_ENABLE = 0;
  localparam int CHANGE_CLASS  = 1;
  localparam int CHANGE_EARLY  = 2;

  // Index in the partner's log of the mPacket that completed a frame, or -1
  function int completed_at(int port, octets_t frame, int from);
    tb_mm::mm_port mp = tb_mm::port_of(port);
    for (int i = from; i < mp.log.size(); i++)
      if (mp.log[i].final_fragment && mp.log[i].frame == frame) return i;
    return -1;
  endfunction

  task order_preempt_on();
    logic [31:0] status;
    tb_mm::port_of(12).dut_enable = 1;
    wr(port_reg(12, ICN_REG_PORT_PREEMPT), 32'h01);
    wr(port_reg(12, ICN_REG_PORT_MM_CTRL), mm_ctrl(1, 1));
    for (int i = 0; i < 20; i++) begin
      #1000;
      mm_status(12, status);
      if (status[3]) break;
    end
    if (!status[3]) fail($sformatf("test set-up: preemption not active on trunk 12, PORT_MM_STATUS %08x", status));
  endtask

  // Class 0 frame A leaves trunk 12 as a preemptable frame, a change takes class 0 off the
  // preemptable path, and class 0 frame B follows. A's last fragment must come before B.
  task order_case(int change, int index);
    tb_mm::mm_port mp = tb_mm::port_of(12);
    int from = mp.log.size();
    octets_t a, b, express[3];
    int a_at, b_at, start_at = -1;
    realtime t_change, deadline;
    string what = change == CHANGE_ENABLE ? "enable cleared" : change == CHANGE_CLASS ? "class 0 made express" :
                  "class 0 made express during the first fragment";

    inject_to(12, 0, change == CHANGE_EARLY ? 402 : 1500, index, a);
    deadline = $realtime + 20000.0;
    while (!vif.gmii_tx_en[0] && $realtime < deadline) #5;

    // The change comes 0.6 us into A, or once three express frames have cut A and are on the wire
    if (change == CHANGE_EARLY) #600;
    else begin
      foreach (express[i]) inject_to(12, 7, 64, index + 1 + i, express[i]);
      deadline = $realtime + 20000.0;
      while (!(mp.mon_open && vif.gmii_tx_en[0]) && $realtime < deadline) #5;
      if (!mp.mon_open) fail($sformatf("test set-up, %s: frame A was not cut by the express frames", what));
    end
    t_change = $realtime;
    if (change == CHANGE_ENABLE) begin
      wr(port_reg(12, ICN_REG_PORT_MM_CTRL), 32'h0003_0A00);
      tb_mm::port_of(12).dut_enable = 0;
      // The model does not carry the frame count over a disable either
      mp.mon_next_start = -1;
    end else begin
      wr(port_reg(12, ICN_REG_PORT_PREEMPT), 32'h00);
    end
    inject_to(12, 0, 100, index + 4, b);

    deadline = $realtime + 100000.0;
    while ((completed_at(12, a, from) < 0 || completed_at(12, b, from) < 0) && $realtime < deadline) #1000;
    a_at = completed_at(12, a, from);
    b_at = completed_at(12, b, from);
    for (int i = from; i < mp.log.size() && start_at < 0; i++) if (mp.log[i].kind == tb_mm::PK_START) start_at = i;
    if (a_at < 0 || b_at < 0) begin
      fail($sformatf("port 12, %s: frame %s never completed on the wire", what, a_at < 0 ? "A" : "B"));
      return;
    end
    if (start_at < 0 || start_at > a_at || mp.log[start_at].t_start > t_change)
      fail($sformatf("test set-up, %s: frame A did not start as a preemptable frame before the change", what));
    note($sformatf("port 12, %s: A from %0.3f to %0.3f us in %0d mPackets, change at %0.3f us, B from %0.3f us",
                   what, mp.log[start_at].t_start / 1000.0, mp.log[a_at].t_end / 1000.0, mp.log[a_at].fragments,
                   t_change / 1000.0, mp.log[b_at].t_start / 1000.0));
    if (b_at < a_at)
      fail($sformatf("port 12, %s: class 0 frame B left at %0.3f us ahead of the rest of class 0 frame A, enqueued before it, which ended at %0.3f us",
                     what, mp.log[b_at].t_start / 1000.0, mp.log[a_at].t_end / 1000.0));
    #5000;
  endtask

  task test_preempt_order();
    power_on();
    counters_all();
    agent(12).mm_enable = 1;
    mm_counters_checked = 1;
    order_preempt_on();
    order_case(CHANGE_ENABLE, 0);
    order_preempt_on();
    order_case(CHANGE_CLASS, 8);
    wr(port_reg(12, ICN_REG_PORT_PREEMPT), 32'h01);
    order_case(CHANGE_EARLY, 16);
  endtask

  // ------------------------------------------------------------------------------------------
  // Frames forwarded to a spur soon after its transmit came back up

  task wait_tx_cut(int port, real max_us, string what);
    logic [31:0] value;
    realtime deadline = $realtime + max_us * 1000.0;
    do begin
      rd(port_reg(port, ICN_REG_PORT_STATUS), value);
      if (!value[1]) #500;
    end while (!value[1] && $realtime < deadline);
    if (!value[1]) fail($sformatf("test set-up, %s: PORT_STATUS of spur %0d is %08x, not cut off", what, port, value));
  endtask

  // A 64-byte frame from trunk 12 that has arrived whole delay_us after spur 1 came back up
  // must be sent
  task send_after_up(int index, real delay_us, string what);
    octets_t f = make_frame(mac_of(1), mac_of(12, index), 64, -1, 0, 0, 16'h88B5, gen);
    line_item item = item_of(f);
    logic [31:0] status;
    realtime t_up = $realtime;
    item.start_at = t_up + delay_us * 1000.0 - (8 + 64) * 8.0;
    tb_model::expect_frame(1, f);
    send_item(12, item);
    wait_item(item);
    rd(port_reg(1, ICN_REG_PORT_STATUS), status);
    note($sformatf("spur 1, %s: PORT_STATUS %08x as the frame ended on trunk 12, %0.2f us after the spur came up",
                   what, status, ($realtime - t_up) / 1000.0));
    wait_frame_sent(1, f, 200.0, what);
  endtask

  task wait_frame_sent(int port, octets_t f, real max_us, string what);
    realtime deadline = $realtime + max_us * 1000.0;
    forever begin
      bit waiting = 0;
      foreach (tb_model::expected[port][i]) if (tb_model::expected[port][i] == f) waiting = 1;
      if (!waiting) break;
      if ($realtime > deadline) begin
        fail($sformatf("port %0d, %s: frame not sent within %0.0f us", port, what, max_us));
        break;
      end
      #1000;
    end
  endtask

  // The byte-limit case comes last, so that the reference model sees no later down time in
  // which its frame could have been flushed
  task test_tx_reenable();
    power_on();
    fdb_static(mac_of(1), 1, 15'h0002);
    tb_model::strict[1] = 1;

    // Stall: the transmit clock stops in mid-frame and runs again once the port is cut off
    send(12, make_frame(mac_of(1), mac_of(12, 2), 300, -1, 0, 0, 16'h88B5, gen));
    wait_tx_start(1, 50.0);
    #30000;
    agent(1).tx_hold = 1;
    tb_model::port_event(1, tb_model::EV_TX_CLK_STOP);
    wait_tx_cut(1, 50.0, "stall");
    agent(1).tx_hold = 0;
    tb_model::port_event(1, tb_model::EV_TX_CLK_START);
    #8000;
    wr(port_reg(1, ICN_REG_PORT_REENABLE), 32'h2);
    send_after_up(3, 4.0, "stall");

    // Transmit disabled in mid-frame, then enabled
    send(12, make_frame(mac_of(1), mac_of(12, 4), 300, -1, 0, 0, 16'h88B5, gen));
    wait_tx_start(1, 50.0);
    #30000;
    wr(port_reg(1, ICN_REG_PORT_CTRL), 32'h1);
    #8000;
    wr(port_reg(1, ICN_REG_PORT_CTRL), 32'h3);
    send_after_up(5, 4.0, "transmit disable");

    // Byte limit: 64 bytes with preamble and SFD run past a limit of 71
    wr(ICN_REG_TX_MAX_BYTES, 32'd71);
    send(12, make_frame(mac_of(1), mac_of(12, 0), 64, -1, 0, 0, 16'h88B5, gen));
    wait_tx_cut(1, 200.0, "byte limit");
    #8000;
    wr(ICN_REG_TX_MAX_BYTES, 32'h640);
    wr(port_reg(1, ICN_REG_PORT_REENABLE), 32'h2);
    send_after_up(1, 4.0, "byte limit");
    drain(1000.0, 60.0);

    // Each case abandons one frame and sends the one after it
    expect_counter(1, ICN_MIB_TX_FRAMES, 3);
    expect_drop(1, ICN_RSN_PORT_DOWN, 3);
    expect_counter(1, ICN_MIB_TX_REENABLE, 2);
  endtask

  // ------------------------------------------------------------------------------------------
  // The host port's enables, an empty destination mask and its overrun counter

  localparam logic [47:0] TRAP_DA_2 = 48'h0180_C200_0002;

  task host_queue_depth(output logic [31:0] value);
    rd(bqm_reg(12'h400 + 12'(4 * 8 * HOST_PORT)), value);
  endtask

  // Extracts frames until the test's own expectations of port 14 are met
  task host_extract_expected(real max_us);
    realtime deadline = $realtime + max_us * 1000.0;
    while (tb_model::expected[HOST_PORT].size() != 0 && $realtime < deadline) begin
      host_extract();
      #2000;
    end
    if (tb_model::expected[HOST_PORT].size() != 0)
      fail($sformatf("port 14: %0d expected frames not extracted within %0.0f us", tb_model::expected[HOST_PORT].size(),
                     max_us));
  endtask

  task test_host_controls();
    octets_t f, trapped[4];
    logic [31:0] value, received;
    bit err;
    gate_entry_t list[$];
    int ports[$] = '{HOST_PORT};
    longint base;
    line_item item;
    power_on();
    counters_all();
    tb_model::strict[12] = 1;
    tb_model::strict[HOST_PORT] = 1;

    // Receive disabled: injected frames dropped from their HOST_TX_CTRL write
    wr(port_reg(HOST_PORT, ICN_REG_PORT_CTRL), 32'h2);
    rd(port_reg(HOST_PORT, ICN_REG_PORT_CTRL), value);
    if (value != 32'h2) fail($sformatf("PORT_CTRL of port 14 reads %08x after writing 2", value));
    for (int i = 0; i < 2; i++) inject_to(12, 0, 64, i, f);
    #5000;
    expect_drop(HOST_PORT, ICN_RSN_RX_DISABLED, 2);
    expect_counter(HOST_PORT, ICN_MIB_RX_FRAMES, 0);
    wr(port_reg(HOST_PORT, ICN_REG_PORT_CTRL), 32'h3);

    // Masks naming no port but 14: received, then dropped as NO_DEST
    read_counter(HOST_PORT, ICN_MIB_RX_FRAMES, received);
    f = make_frame(sink_of(12), mac_of(HOST_PORT, 2), 64, -1, 0, 0, 16'h88B5, gen);
    repeat (4) void'(f.pop_back());
    host_inject(f, 15'h0000, 0, err);
    host_inject(f, 15'h4000, 0, err);
    #5000;
    expect_drop(HOST_PORT, ICN_RSN_NO_DEST, 2);
    expect_counter(HOST_PORT, ICN_MIB_RX_FRAMES, received + 2);

    // Class 0 of port 14 open 1 us in every 10 us, and a 1,518-byte trapped frame that waits
    // for it. The host port counts no overrun.
    ptp_sample_now();
    ptp_set(64'd5 * NS_PER_SEC);
    list.push_back(entry_of(OP_SET_GATES, 8'hFE, 9000));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 1000));
    base = ptp_now() + 20000;
    gate_start(HOST_PORT, list, 10000, base);
    f = make_frame(TRAP_DA_2, mac_of(12, 20), 1518, -1, 0, 0, 16'h88CC, gen);
    item = item_of(f);
    item.start_at = sim_of_ptp(base + 31000) - (8 + 1518) * 8.0;
    tb_model::expect_frame(HOST_PORT, f);
    send_item(12, item);
    wait_item(item);
    #20000;
    host_extract_expected(100.0);
    expect_counter(HOST_PORT, ICN_MIB_TX_OVERRUN, 0);
    gates_open_all(ports);

    // Transmit disabled with one frame in the extraction buffer and two queued behind it, after
    // one extracted
    foreach (trapped[i]) trapped[i] = make_frame(TRAP_DA, mac_of(12, 10 + i), 64 + 8 * i, -1, 0, 0, 16'h88CC, gen);
    tb_model::expect_frame(HOST_PORT, trapped[0]);
    send_and_settle(12, trapped[0]);
    host_extract_expected(20.0);
    for (int i = 1; i < 4; i++) send(12, trapped[i]);
    wait_sent();
    #5000;
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (!value[0]) fail($sformatf("test set-up: HOST_RX_STATUS %08x, no frame ready before the disable", value));
    wr(port_reg(HOST_PORT, ICN_REG_PORT_CTRL), 32'h1);
    #5000;
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS %08x with port 14's transmit disabled, its frame in progress must be abandoned", value));
    host_queue_depth(value);
    if (value != 0) fail($sformatf("QUEUE_DEPTH of port 14 class 0 is %08x with its transmit disabled, the queue must be flushed", value));
    send_and_settle(12, make_frame(TRAP_DA, mac_of(12, 14), 70, -1, 0, 0, 16'h88CC, gen));
    host_queue_depth(value);
    if (value != 0) fail($sformatf("QUEUE_DEPTH of port 14 class 0 is %08x after a frame was forwarded to it while down", value));
    expect_drop(HOST_PORT, ICN_RSN_PORT_DOWN, 4);
    wr(port_reg(HOST_PORT, ICN_REG_PORT_CTRL), 32'h3);
    #5000;
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS %08x after port 14 came up again, every frame was flushed", value));
  endtask
