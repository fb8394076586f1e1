// Line error and port guard tests of tb_env

  function octets_t bad_fcs(octets_t data);
    octets_t out = data;
    out[out.size() - 1] ^= 8'h5A;
    return out;
  endfunction

  task expect_drop(int port, int reason, int value);
    expect_counter(port, ICN_MIB_DROP_BASE + reason, value);
  endtask

  // Sends a burst and waits until it has left the line
  task send_wait(int port, line_item item);
    send_item(port, item);
    wait_item(item);
    #3000;
  endtask

  task test_errors_rx();
    int victims[2] = '{1, 12};
    power_on();
    fdb_static(SINK_A, 1, 15'h2000);
    tb_model::strict[13] = 1;

    foreach (victims[v]) begin
      int port = victims[v];
      bit spur = port < NUM_SPUR;
      octets_t f;
      line_item item;

      f = make_frame(SINK_A, mac_of(port), 64, -1, 0, 0, 16'h88B5, gen);
      tb_model::expect_frame(13, f);
      send_wait(port, item_of(f));

      // FCS, runts, rx_er
      send_wait(port, item_of(bad_fcs(make_frame(SINK_A, mac_of(port), 80, -1, 0, 0, 16'h88B5, gen))));
      send_wait(port, item_of(make_frame(SINK_A, mac_of(port), 40, -1, 0, 0, 16'h88B5, gen)));
      send_wait(port, item_of(make_frame(SINK_A, mac_of(port), 63, -1, 0, 0, 16'h88B5, gen)));
      send_wait(port, item_of(bad_fcs(make_frame(SINK_A, mac_of(port), 50, -1, 0, 0, 16'h88B5, gen))));
      item = item_of(make_frame(SINK_A, mac_of(port), 70, -1, 0, 0, 16'h88B5, gen));
      item.rx_er_at = 33;
      send_wait(port, item);
      item = item_of(make_frame(SINK_A, mac_of(port), 30, -1, 0, 0, 16'h88B5, gen));
      item.rx_er_at = 3;
      send_wait(port, item);
      item = item_of(make_frame(SINK_A, mac_of(port), 64, -1, 0, 0, 16'h88B5, gen));
      item.rx_er_at = 63;
      send_wait(port, item);
      if (spur) begin
        item = item_of(make_frame(SINK_A, mac_of(port), 64, -1, 0, 0, 16'h88B5, gen));
        item.odd_nibble = 1;
        send_wait(port, item);
      end

      // Oversize on the trunk; 1,522 bytes tagged is legal
      if (!spur) begin
        send_wait(port, item_of(make_frame(SINK_A, mac_of(port), 1523, -1, 0, 0, 16'h88B5, gen)));
        send_wait(port, item_of(bad_fcs(make_frame(SINK_A, mac_of(port), 1600, -1, 0, 0, 16'h88B5, gen))));
        item = item_of(make_frame(SINK_A, mac_of(port), 1530, -1, 0, 0, 16'h88B5, gen));
        item.rx_er_at = 1000;
        send_wait(port, item);
        f = make_frame(SINK_A, mac_of(port), 1522, 1, 0, 0, 16'h88B5, gen);
        tb_model::expect_frame(13, untag(f));
        send_wait(port, item_of(f));
      end

      // False carrier and a burst without SFD are ignored
      item = item_of(make_frame(SINK_A, mac_of(port), 64, -1, 0, 0, 16'h88B5, gen));
      item.garbage = 3;
      send_wait(port, item);
      item = item_of(make_frame(SINK_A, mac_of(port), 64, -1, 0, 0, 16'h88B5, gen));
      item.no_sfd = 1;
      send_wait(port, item);

      // Shortest preamble
      f = make_frame(SINK_A, mac_of(port), 64, -1, 0, 0, 16'h88B5, gen);
      item = item_of(f);
      item.preamble = 1;
      tb_model::expect_frame(13, f);
      send_wait(port, item);
      f = make_frame(SINK_A, mac_of(port), 65, -1, 0, 0, 16'h88B5, gen);
      tb_model::expect_frame(13, f);
      send_wait(port, item_of(f));
    end
    drain(2000.0, 60.0);

    // Hand counts: first matching reason wins
    expect_counter(1, ICN_MIB_RX_FRAMES, 3);
    expect_drop(1, ICN_RSN_FCS, 1);
    expect_drop(1, ICN_RSN_RUNT, 4);
    expect_drop(1, ICN_RSN_RX_ERROR, 3);
    expect_counter(12, ICN_MIB_RX_FRAMES, 4);
    expect_drop(12, ICN_RSN_FCS, 1);
    expect_drop(12, ICN_RSN_RUNT, 3);
    expect_drop(12, ICN_RSN_RX_ERROR, 4);
    expect_drop(12, ICN_RSN_OVERSIZE, 2);
  endtask

  // Jabber guard: cut-off, frames counted as RX_DISABLED, re-enable, re-enable in mid-burst
  task test_jabber();
    octets_t f;
    line_item item;
    logic [31:0] value;
    power_on();
    fdb_static(SINK_A, 1, 15'h2000);
    tb_model::strict[13] = 1;
    wr(ICN_REG_JABBER_LIMIT, 32'd100);
    wr(ICN_REG_IRQ_ENABLE, 32'h01);

    f = make_frame(SINK_A, mac_of(2), 84, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(2, item_of(f));

    send_wait(2, item_of(make_frame(SINK_A, mac_of(2), 150, -1, 0, 0, 16'h88B5, gen)));
    rd(port_reg(2, ICN_REG_PORT_STATUS), value);
    if (value[0] !== 1'b1) fail($sformatf("PORT_STATUS of spur 2 is %08x after a jabber cut-off", value));
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[ICN_IRQ_RX_CUTOFF]) fail("RX_CUTOFF interrupt status not set");
    core_cycles_wait(4);
    if (vif.irq !== 1'b1) fail("irq low with RX_CUTOFF enabled and set");

    send_wait(2, item_of(make_frame(SINK_A, mac_of(2), 64, -1, 0, 0, 16'h88B5, gen)));
    send_wait(2, item_of(make_frame(SINK_A, mac_of(2), 70, -1, 0, 0, 16'h88B5, gen)));
    wr(port_reg(2, ICN_REG_PORT_REENABLE), 32'h1);
    rd(port_reg(2, ICN_REG_PORT_STATUS), value);
    if (value[0] !== 1'b0) fail($sformatf("PORT_STATUS of spur 2 is %08x after re-enable", value));
    wr(ICN_REG_IRQ_STATUS, 32'h01);
    core_cycles_wait(4);
    if (vif.irq !== 1'b0) fail("irq still high after clearing RX_CUTOFF");
    f = make_frame(SINK_A, mac_of(2), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(2, item_of(f));

    // Cut off again, then re-enabled while a burst is on the line: that burst is still refused
    send_wait(2, item_of(make_frame(SINK_A, mac_of(2), 200, -1, 0, 0, 16'h88B5, gen)));
    item = item_of(make_frame(SINK_A, mac_of(2), 90, -1, 0, 0, 16'h88B5, gen));
    send_item(2, item);
    #30000;
    if (!vif.mii_rx_dv[2]) fail("test set-up: the burst is not on the line at the re-enable");
    wr(port_reg(2, ICN_REG_PORT_REENABLE), 32'h1);
    wait_item(item);
    f = make_frame(SINK_A, mac_of(2), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(2, item_of(f));

    // Receive disabled by PORT_CTRL
    wr(port_reg(2, ICN_REG_PORT_CTRL), 32'h2);
    send_wait(2, item_of(make_frame(SINK_A, mac_of(2), 64, -1, 0, 0, 16'h88B5, gen)));
    wr(port_reg(2, ICN_REG_PORT_CTRL), 32'h3);
    f = make_frame(SINK_A, mac_of(2), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(2, item_of(f));
    wr(port_reg(2, ICN_REG_PORT_REENABLE), 32'h1);
    drain(2000.0, 60.0);

    expect_counter(2, ICN_MIB_RX_CUTOFF, 2);
    expect_counter(2, ICN_MIB_RX_REENABLE, 2);
    expect_drop(2, ICN_RSN_JABBER, 2);
    expect_drop(2, ICN_RSN_RX_DISABLED, 4);
    expect_counter(2, ICN_MIB_RX_FRAMES, 4);
  endtask

  // Receive timeout: a stopped receive clock in mid-frame
  task test_rx_timeout();
    octets_t f;
    line_item item;
    power_on();
    fdb_static(SINK_A, 1, 15'h2000);
    tb_model::strict[13] = 1;

    f = make_frame(SINK_A, mac_of(3), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(3, item_of(f));

    // Clock stops for 10 us (4,000 core cycles against RX_TIMEOUT 1,600)
    item = item_of(make_frame(SINK_A, mac_of(3), 100, -1, 0, 0, 16'h88B5, gen));
    item.stop_clk_at = 30;
    item.stop_ns = 10000.0;
    item.flags = tb_model::LF_TIMEOUT;
    send_wait(3, item);

    // Receive stays on
    f = make_frame(SINK_A, mac_of(3), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(3, item_of(f));

    // A 1 us pause is well inside the limit, so the frame is taken
    f = make_frame(SINK_A, mac_of(3), 80, -1, 0, 0, 16'h88B5, gen);
    item = item_of(f);
    item.stop_clk_at = 40;
    item.stop_ns = 1000.0;
    item.end_after_stop = 0;
    tb_model::expect_frame(13, f);
    send_wait(3, item);

    // Shorter limit, same trunk-side check
    wr(ICN_REG_RX_TIMEOUT, 32'd800);
    item = item_of(make_frame(SINK_A, mac_of(3), 100, -1, 0, 0, 16'h88B5, gen));
    item.stop_clk_at = 50;
    item.stop_ns = 3000.0;
    item.flags = tb_model::LF_TIMEOUT;
    send_wait(3, item);
    f = make_frame(SINK_A, mac_of(3), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(3, item_of(f));
    drain(2000.0, 60.0);

    expect_drop(3, ICN_RSN_RX_TIMEOUT, 2);
    expect_counter(3, ICN_MIB_RX_FRAMES, 4);
    expect_counter(3, ICN_MIB_RX_CUTOFF, 0);
  endtask

  // Transmit watchdog: stopped transmit clock, then a transmission longer than TX_MAX_BYTES
  task wait_tx_start(int port, real max_us);
    realtime deadline = $realtime + max_us * 1000.0;
    while (port < NUM_SPUR ? !vif.mii_tx_en[port] : !vif.gmii_tx_en[port - NUM_SPUR]) begin
      #50;
      if ($realtime > deadline) begin
        fail($sformatf("port %0d did not start transmitting", port));
        return;
      end
    end
  endtask

  task test_tx_watchdog();
    octets_t f;
    logic [31:0] value;
    int bursts;
    power_on();
    fdb_static(mac_of(1), 1, 15'h0002);
    tb_model::strict[1] = 1;
    wr(ICN_REG_IRQ_ENABLE, 32'h02);

    f = make_frame(mac_of(1), mac_of(12), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(1, f);
    send(12, f);
    wait_expected(1, 300.0);
    drain(1000.0, 40.0);

    // Clock stops 30 us into a frame
    send(12, make_frame(mac_of(1), mac_of(12), 300, -1, 0, 0, 16'h88B5, gen));
    wait_tx_start(1, 50.0);
    #30000;
    agent(1).tx_hold = 1;
    tb_model::port_event(1, tb_model::EV_TX_CLK_STOP);
    #20000;
    rd(port_reg(1, ICN_REG_PORT_STATUS), value);
    if (value[1] !== 1'b1) fail($sformatf("PORT_STATUS of spur 1 is %08x with its transmit clock stopped", value));
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[ICN_IRQ_TX_CUTOFF]) fail("TX_CUTOFF interrupt status not set");
    core_cycles_wait(4);
    if (vif.irq !== 1'b1) fail("irq low with TX_CUTOFF enabled and set");

    // Frames for the port while it is down are dropped
    send(12, make_frame(mac_of(1), mac_of(12), 64, -1, 0, 0, 16'h88B5, gen));
    send(12, make_frame(mac_of(1), mac_of(12), 64, -1, 1, 0, 16'h88B5, gen));
    wait_sent();
    #5000;
    bursts = agent(1).tx_bursts;
    agent(1).tx_hold = 0;
    tb_model::port_event(1, tb_model::EV_TX_CLK_START);
    #60000;
    if (agent(1).tx_bursts != bursts + 1)
      fail($sformatf("spur 1 sent %0d bursts after its clock came back, expected only the end of the cut one",
                     agent(1).tx_bursts - bursts));
    else if (!agent(1).egress[$].tx_er && !agent(1).egress[$].abandoned)
      fail("the cut frame ended without tx_er");

    wr(port_reg(1, ICN_REG_PORT_REENABLE), 32'h2);
    wr(ICN_REG_IRQ_STATUS, 32'h02);
    rd(port_reg(1, ICN_REG_PORT_STATUS), value);
    if (value[1] !== 1'b0) fail($sformatf("PORT_STATUS of spur 1 is %08x after re-enable", value));
    f = make_frame(mac_of(1), mac_of(12), 100, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(1, f);
    send(12, f);
    wait_expected(1, 300.0);
    drain(1000.0, 40.0);

    wr(port_reg(1, ICN_REG_PORT_REENABLE), 32'h2);

    expect_counter(1, ICN_MIB_TX_CUTOFF, 1);
    expect_counter(1, ICN_MIB_TX_REENABLE, 1);
    expect_counter(1, ICN_MIB_TX_FRAMES, 2);
    expect_counter(1, ICN_MIB_TX_UNDERRUN, 0);
    expect_drop(1, ICN_RSN_PORT_DOWN, 3);
  endtask

  // A transmission past TX_MAX_BYTES is cut with tx_er and takes the port down
  task test_tx_max_bytes();
    octets_t f;
    logic [31:0] value;
    int bursts;
    power_on();
    fdb_static(mac_of(1), 1, 15'h0002);
    tb_model::strict[1] = 1;

    wr(ICN_REG_TX_MAX_BYTES, 32'd92);
    f = make_frame(mac_of(1), mac_of(12), 84, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(1, f);
    send(12, f);
    wait_expected(1, 300.0);

    bursts = agent(1).tx_bursts;
    send(12, make_frame(mac_of(1), mac_of(12), 85, -1, 0, 0, 16'h88B5, gen));
    repeat (300) if (agent(1).tx_bursts == bursts) #1000;
    #20000;
    if (agent(1).tx_bursts != bursts + 1 || !agent(1).egress[$].tx_er) fail("85-byte frame past TX_MAX_BYTES of 92 with preamble and SFD not cut with tx_er");
    rd(port_reg(1, ICN_REG_PORT_STATUS), value);
    if (value[1] !== 1'b1) fail($sformatf("PORT_STATUS of spur 1 is %08x after TX_MAX_BYTES", value));
    send(12, make_frame(mac_of(1), mac_of(12), 64, -1, 0, 0, 16'h88B5, gen));
    #20000;
    wr(ICN_REG_TX_MAX_BYTES, 32'h640);
    wr(port_reg(1, ICN_REG_PORT_REENABLE), 32'h2);
    f = make_frame(mac_of(1), mac_of(12), 300, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(1, f);
    send(12, f);
    wait_expected(1, 400.0);
    drain(1000.0, 60.0);

    expect_counter(1, ICN_MIB_TX_CUTOFF, 1);
    expect_counter(1, ICN_MIB_TX_REENABLE, 1);
    expect_counter(1, ICN_MIB_TX_FRAMES, 2);
    expect_drop(1, ICN_RSN_PORT_DOWN, 2);
  endtask
