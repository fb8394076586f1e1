// Reset tests of tb_env

  task line_reset(int port, bit transmit, bit assert_reset);
    int code = transmit ? (assert_reset ? tb_model::EV_TX_RESET_ON : tb_model::EV_TX_RESET_OFF)
                        : (assert_reset ? tb_model::EV_RX_RESET_ON : tb_model::EV_RX_RESET_OFF);
    if (port < NUM_SPUR) begin
      if (transmit) vif.rst_spur_tx_n[port] = !assert_reset;
      else vif.rst_spur_rx_n[port] = !assert_reset;
    end else begin
      if (transmit) vif.rst_trunk_tx_n[port - NUM_SPUR] = !assert_reset;
      else vif.rst_trunk_rx_n[port - NUM_SPUR] = !assert_reset;
    end
    tb_model::port_event(port, code);
  endtask

  task line_reset_pulse(int port, bit transmit, real ns);
    line_reset(port, transmit, 1);
    #(ns);
    line_reset(port, transmit, 0);
  endtask

  function bit rx_dv_of(int port);
    return port < NUM_SPUR ? vif.mii_rx_dv[port] : vif.gmii_rx_dv[port - NUM_SPUR];
  endfunction

  task wait_rx_start(int port);
    while (!rx_dv_of(port)) #20;
  endtask

  task stream(int port, logic [47:0] da, int count, int length, real gap_ns);
    for (int n = 0; n < count; n++) begin
      send(port, make_frame(da, mac_of(port, 0), length, -1, 0, 0, 16'h88B5, gen));
      while (agent(port).queued > 1) #200;
      #(gap_ns);
    end
  endtask

  // Core reset in mid-traffic, with an APB access in the first cycle after it
  task core_reset(real ns);
    bit poll = host_poll;
    host_poll = 0;
    while (apb.busy) @(negedge vif.clk_core);
    apb.busy = 1;
    tb_model::suspend();
    core_down = 1;
    vif.rst_core_n = 0;
    note("core reset asserted");
    #(ns);
    apb.busy = 0;
    release_core();
    tb_model::resume();
    host_poll = poll;
  endtask

  task test_reset_core();
    logic [31:0] value;
    bit found;
    power_on();
    fdb_static(SINK_A, 1, 15'h2000);
    send(9, make_frame(SINK_A, mac_of(9, 7), 64, -1, 0, 0, 16'h88B5, gen));

    // Trunks learn each other again within a frame or two after the reset
    fork
      stream(0, SINK_A, 12, 64, 15000.0);
      stream(1, SINK_A, 12, 90, 10000.0);
      stream(12, mac_of(13, 0), 120, 300, 1500.0);
      stream(13, mac_of(12, 0), 120, 200, 1000.0);
      begin
        line_item item;
        #150000;
        core_reset(2000.0);

        // A frame that starts right after the walk is received
        item = item_of(make_frame(SINK_A, mac_of(2, 0), 64, -1, 0, 0, 16'h88B5, gen));
        send_item(2, item);
        fdb_static(SINK_A, 1, 15'h2000);
        read_counter(13, ICN_MIB_RX_FRAMES, value);
        if (value > 40) fail($sformatf("RX_FRAMES of port 13 is %0d shortly after the core reset", value));
        fdb_lookup(mac_of(9, 7), 1, found, value);
        if (found) fail("learned entry of spur 9 survived the core reset");
      end
    join
    drain(3000.0, 100.0);
  endtask

  // Each line reset alone while the other ports carry traffic
  task test_reset_lines();
    power_on();
    fdb_static(SINK_A, 1, 15'h2000);
    fdb_static(mac_of(3), 1, 15'h0008);
    fdb_static(mac_of(12, 0), 1, 15'h1000);
    fdb_static(mac_of(13, 0), 1, 15'h2000);

    fork
      stream(0, SINK_A, 10, 64, 20000.0);
      stream(1, SINK_A, 10, 80, 20000.0);
      stream(13, mac_of(12, 0), 150, 400, 2000.0);
      reset_steps();
    join
    drain(3000.0, 100.0);
  endtask

  task reset_steps();
    octets_t f;
    line_item item;

    // Spur receive reset in mid-frame, then a frame right after a reset
    item = item_of(make_frame(SINK_A, mac_of(2), 200, -1, 0, 0, 16'h88B5, gen));
    send_item(2, item);
    wait_rx_start(2);
    #40000;
    line_reset_pulse(2, 0, 3000.0);
    wait_item(item);
    send_wait(2, item_of(make_frame(SINK_A, mac_of(2), 64, -1, 0, 0, 16'h88B5, gen)));
    line_reset_pulse(2, 0, 3000.0);
    send_wait(2, item_of(make_frame(SINK_A, mac_of(2), 66, -1, 0, 0, 16'h88B5, gen)));

    // Spur transmit reset in mid-frame; frames queued after the release go out whole
    send(12, make_frame(mac_of(3), mac_of(12), 200, -1, 0, 0, 16'h88B5, gen));
    wait_tx_start(3, 50.0);
    #30000;
    line_reset(3, 1, 1);
    send(12, make_frame(mac_of(3), mac_of(12), 64, -1, 0, 0, 16'h88B5, gen));
    send(12, make_frame(mac_of(3), mac_of(12), 70, -1, 0, 0, 16'h88B5, gen));
    #20000;
    line_reset(3, 1, 0);
    send(12, make_frame(mac_of(3), mac_of(12), 72, -1, 0, 0, 16'h88B5, gen));
    send(12, make_frame(mac_of(3), mac_of(12), 64, -1, 0, 0, 16'h88B5, gen));
    wait_sent();

    // Trunk receive reset in mid-frame, then a frame right after a reset
    item = item_of(make_frame(mac_of(13, 0), mac_of(12, 1), 1500, -1, 0, 0, 16'h88B5, gen));
    send_item(12, item);
    wait_rx_start(12);
    #4000;
    line_reset_pulse(12, 0, 2000.0);
    wait_item(item);
    send_wait(12, item_of(make_frame(mac_of(13, 0), mac_of(12, 1), 64, -1, 0, 0, 16'h88B5, gen)));
    line_reset_pulse(12, 0, 1000.0);
    send_wait(12, item_of(make_frame(mac_of(13, 0), mac_of(12, 1), 64, -1, 0, 0, 16'h88B5, gen)));

    // Trunk transmit reset in mid-frame
    send(12, make_frame(mac_of(13, 0), mac_of(12, 1), 1500, -1, 0, 0, 16'h88B5, gen));
    wait_tx_start(13, 50.0);
    #3000;
    line_reset(13, 1, 1);
    send(12, make_frame(mac_of(13, 0), mac_of(12, 1), 64, -1, 0, 0, 16'h88B5, gen));
    #5000;
    line_reset(13, 1, 0);
    send(12, make_frame(mac_of(13, 0), mac_of(12, 1), 300, -1, 0, 0, 16'h88B5, gen));
  endtask

  // Port resets and transmit/receive disable under load
  task test_reset_port();
    power_on();
    fdb_static(SINK_A, 1, 15'h1000);
    fdb_static(mac_of(4), 1, 15'h0010);
    fdb_static(mac_of(6), 1, 15'h0040);
    fdb_static(mac_of(13, 0), 1, 15'h2000);
    fdb_static(mac_of(12, 0), 1, 15'h1000);

    // Spur 4 loaded both ways, both its resets together
    fork
      stream(12, mac_of(4), 12, 100, 500.0);
      stream(4, SINK_A, 6, 80, 5000.0);
      begin
        #150000;
        line_reset(4, 0, 1);
        line_reset(4, 1, 1);
        #10000;
        line_reset(4, 0, 0);
        line_reset(4, 1, 0);
      end
    join
    stream(12, mac_of(4), 2, 64, 500.0);

    // Transmit disabled with a full queue, then enabled again
    stream(12, mac_of(6), 8, 100, 300.0);
    #150000;
    wr(port_reg(6, ICN_REG_PORT_CTRL), 32'h1);
    stream(12, mac_of(6), 2, 64, 300.0);
    #40000;
    wr(port_reg(6, ICN_REG_PORT_CTRL), 32'h3);
    stream(12, mac_of(6), 2, 64, 300.0);

    // Trunk 13 loaded both ways, both its resets together
    fork
      stream(12, mac_of(13, 0), 60, 1000, 0.0);
      stream(13, mac_of(12, 0), 60, 900, 0.0);
      begin
        #30000;
        line_reset(13, 0, 1);
        line_reset(13, 1, 1);
        #5000;
        line_reset(13, 0, 0);
        line_reset(13, 1, 0);
      end
    join
    drain(3000.0, 100.0);
  endtask
