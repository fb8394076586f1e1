// Smoke test and shared expectation helpers of tb_env

  function logic [14:0] all_lines_but(int port);
    logic [14:0] mask = 15'h3FFF;
    mask[port] = 0;
    return mask;
  endfunction

  // Expect one unchanged copy on every port of the mask
  function void expect_on(logic [14:0] mask, octets_t data);
    for (int p = 0; p < NUM_PORTS; p++) if (mask[p]) tb_model::expect_frame(p, data);
  endfunction

  task send_and_settle(int port, octets_t data);
    line_item item = item_of(data);
    send_item(port, item);
    wait_item(item);
    #5000;
  endtask

  task expect_counter(int port, int counter, int value);
    logic [31:0] seen;
    read_counter(port, counter, seen);
    if (seen != value) fail($sformatf("counter %0d of port %0d is %0d, expected %0d", counter, port, seen, value));
  endtask

  task test_smoke();
    octets_t f;
    bit found;
    logic [31:0] ports;
    power_on();
    #10000;
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = 1;

    // Unknown unicast from a spur floods VID 1 and teaches the FDB
    f = make_frame(mac_of(5), mac_of(0), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(all_lines_but(0), f);
    send_and_settle(0, f);
    fdb_lookup(mac_of(0), 1, found, ports);
    if (!found || ports[14:0] != 15'h0001) fail($sformatf("station of spur 0 not learned: found=%0d ports=%08x", found, ports));

    // Spur to spur after learning
    f = make_frame(mac_of(0), mac_of(5), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(15'h0001, f);
    send_and_settle(5, f);

    // Trunk to spur
    f = make_frame(mac_of(0), mac_of(12), 100, -1, 0, 0, 16'h88B5, gen);
    expect_on(15'h0001, f);
    send_and_settle(12, f);

    // Spur to trunk, both addresses learned
    f = make_frame(mac_of(12), mac_of(0), 80, -1, 0, 0, 16'h88B5, gen);
    expect_on(15'h1000, f);
    send_and_settle(0, f);

    // Trunk to trunk, destination unknown
    f = make_frame(mac_of(13, 7), mac_of(12, 1), 200, -1, 0, 0, 16'h88B5, gen);
    expect_on(all_lines_but(12), f);
    send_and_settle(12, f);

    // Broadcast from a spur and from a trunk
    f = make_frame(BROADCAST, mac_of(3), 64, -1, 0, 0, 16'h0806, gen);
    expect_on(all_lines_but(3), f);
    send_and_settle(3, f);
    f = make_frame(BROADCAST, mac_of(13), 64, -1, 0, 0, 16'h0806, gen);
    expect_on(all_lines_but(13), f);
    send_and_settle(13, f);

    drain(3000.0, 150.0);
    expect_counter(0, ICN_MIB_RX_FRAMES, 2);
    expect_counter(0, ICN_MIB_RX_OCTETS_LO, 64 + 80);
    expect_counter(0, ICN_MIB_RX_OCTETS_HI, 0);
    expect_counter(0, ICN_MIB_TX_FRAMES, 5);
    expect_counter(0, ICN_MIB_TX_OCTETS_LO, 64 + 100 + 200 + 64 + 64);
    expect_counter(12, ICN_MIB_RX_FRAMES, 2);
    expect_counter(12, ICN_MIB_TX_FRAMES, 4);
    expect_counter(13, ICN_MIB_TX_FRAMES, 3);
    expect_counter(7, ICN_MIB_TX_FRAMES, 4);
    expect_counter(7, ICN_MIB_RX_FRAMES, 0);
    expect_counter(HOST_PORT, ICN_MIB_TX_FRAMES, 0);
  endtask
