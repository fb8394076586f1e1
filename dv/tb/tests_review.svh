// Latency, design review cases and register tests of tb_env

  // Trunk to idle spur: tx_en must rise within 2 us of the last ingress byte
  task test_latency();
    octets_t f;
    line_item item;
    real worst = 0;
    power_on();
    tb_model::set_option(tb_model::OPT_LATENCY, 2000000);
    fdb_static(mac_of(4), 1, 15'h0010);
    tb_model::strict[4] = 1;

    for (int i = 0; i < 6; i++) begin
      int seen = agent(4).egress.size();
      real latency;
      f = make_frame(mac_of(4), mac_of(12, i), 64, i % 2 ? 1 : -1, i, 0, 16'h88B5, gen);
      tb_model::expect_frame(4, i % 2 ? untag(f) : f);
      item = item_of(f);
      send_item(12 + i % 2, item);
      wait_item(item);
      while (agent(4).egress.size() == seen && $realtime < item.t_last + 200000.0) #1000;
      if (agent(4).egress.size() == seen) begin
        fail("latency frame never left spur 4");
        break;
      end
      latency = agent(4).egress[seen].t_rise - item.t_last;
      note($sformatf("frame %0d: tx_en rose %0.1f ns after the last ingress byte", i, latency));
      if (latency > worst) worst = latency;
      #20000;
    end
    $display("latency_trunk_to_spur_ns=%0d", int'(worst));
    if (worst > 2000.0) fail($sformatf("trunk to spur latency %0.1f ns, limit 2000 ns", worst));
  endtask

  // Minimum-frame broadcast flood until descriptors run out: NO_DESC, never a stall
  task flush_spurs();
    for (int p = 0; p < NUM_SPUR; p++) wr(port_reg(p, ICN_REG_PORT_CTRL), 32'h1);
    #20000;
    for (int p = 0; p < NUM_SPUR; p++) wr(port_reg(p, ICN_REG_PORT_CTRL), 32'h3);
  endtask

  task test_desc_flood();
    logic [31:0] cells0, desc0, value;
    octets_t f;
    power_on();
    rd(bqm_reg(ICN_REG_BQM_FREE_CELLS), cells0);
    rd(bqm_reg(ICN_REG_BQM_FREE_DESC), desc0);

    for (int i = 0; i < 260; i++) send(12, make_frame(BROADCAST, mac_of(12, i % 4), 64, -1, 0, 0, 16'h0806, gen));
    wait_sent();
    #5000;
    rd(bqm_reg(ICN_REG_BQM_FREE_DESC), value);
    note($sformatf("FREE_DESC %0d at the end of the flood, %0d at rest", value, desc0));
    read_counter(0, ICN_MIB_DROP_BASE + ICN_RSN_NO_DESC, value);
    if (value == 0) fail("no NO_DESC drop on spur 0 after the flood");

    // Not stalled: a class 7 frame may still use the reserve and goes out
    f = make_frame(mac_of(13, 1), mac_of(12, 1), 64, 1, 7, 0, 16'h88B5, gen);
    fdb_static(mac_of(13, 1), 1, 15'h2000);
    tb_model::expect_frame(13, untag(f));
    send(12, f);
    #5000;
    if (tb_model::expected[13].size() != 0) fail("trunk 13 did not forward a class 7 frame while spur queues were full");

    // Flushed by disabling transmit, the buffer comes back whole
    flush_spurs();
    drain(3000.0, 100.0);
    rd(bqm_reg(ICN_REG_BQM_FREE_CELLS), value);
    if (value != cells0) fail($sformatf("FREE_CELLS %0d after the flood, %0d before", value, cells0));
    rd(bqm_reg(ICN_REG_BQM_FREE_DESC), value);
    if (value != desc0) fail($sformatf("FREE_DESC %0d after the flood, %0d before", value, desc0));
    f = make_frame(mac_of(13, 1), mac_of(3), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(13, f);
    send_wait(3, item_of(f));
  endtask

  // Overload that empties the free cell list, then drains without a leak
  task test_cell_drain();
    logic [31:0] cells0, desc0, value, other;
    power_on();
    rd(bqm_reg(ICN_REG_BQM_FREE_CELLS), cells0);
    rd(bqm_reg(ICN_REG_BQM_FREE_DESC), desc0);
    wr(bqm_reg(ICN_REG_BQM_CELL_RESERVE), 32'd0);
    wr(bqm_reg(ICN_REG_BQM_CLASS_LIMIT), 32'd2047);
    fdb_static(mac_of(0, 0), 1, 15'h0001);
    fdb_static(mac_of(12, 0), 1, 15'h1000);
    fdb_static(mac_of(13, 0), 1, 15'h2000);

    // Both trunks at line rate into spur 0, which sends one such frame per 1.2 ms
    fork
      stream(12, mac_of(0, 0), 75, 1518, 0.0);
      stream(13, mac_of(0, 0), 75, 1518, 0.0);
    join
    #5000;
    rd(bqm_reg(ICN_REG_BQM_FREE_CELLS), value);
    note($sformatf("FREE_CELLS %0d after the overload, %0d at rest", value, cells0));
    if (value >= 12) fail($sformatf("FREE_CELLS %0d: the overload did not empty the buffer", value));
    read_counter(12, ICN_MIB_DROP_BASE + ICN_RSN_NO_BUFFER, value);
    read_counter(13, ICN_MIB_DROP_BASE + ICN_RSN_NO_BUFFER, other);
    if (value + other == 0) fail("no NO_BUFFER drop with the buffer full");

    // Flushed by disabling transmit; every cell and descriptor comes back
    wr(port_reg(0, ICN_REG_PORT_CTRL), 32'h1);
    #20000;
    wr(port_reg(0, ICN_REG_PORT_CTRL), 32'h3);
    drain(3000.0, 60.0);
    rd(bqm_reg(ICN_REG_BQM_FREE_CELLS), value);
    if (value != cells0) fail($sformatf("FREE_CELLS %0d after draining, %0d before", value, cells0));
    rd(bqm_reg(ICN_REG_BQM_FREE_DESC), value);
    if (value != desc0) fail($sformatf("FREE_DESC %0d after draining, %0d before", value, desc0));
    stream(12, mac_of(13, 0), 3, 1518, 0.0);
    stream(13, mac_of(0, 0), 1, 64, 0.0);
  endtask

  // 64-byte frames ending together on every line, so headers finish after the frame ends
  task test_short_frame();
    power_on();
    vlan_set(5, 15'h3001, 15'h0001);
    port_vlan(0, 5);
    for (int vid = 1; vid <= 5; vid += 4) begin
      fdb_static(mac_of(12, 0), vid, 15'h1000);
      fdb_static(mac_of(13, 0), vid, 15'h2000);
      fdb_static(mac_of(0, 0), vid, 15'h0001);
    end

    // Spur frames of one length started on the same edge, trunks back to back underneath
    for (int round = 0; round < 3; round++) begin
      fork
        for (int n = 0; n < 40; n++)
          send(12, make_frame(mac_of(13, 0), mac_of(12, n % 4), 64, n % 2 ? 5 : -1, n % 8, 0, 16'h88B5, gen), 12);
        for (int n = 0; n < 40; n++)
          send(13, make_frame(n % 10 ? mac_of(12, 0) : mac_of(0, 0), mac_of(13, n % 4), 64, n % 2 ? 5 : -1,
                              n % 8, 0, 16'h88B5, gen), 12);
      join_none
      for (int p = 0; p < NUM_SPUR; p++)
        send(p, make_frame(p == 0 ? mac_of(13, 0) : mac_of(12, 0), mac_of(p, round), 64, -1, 0, 0, 16'h88B5, gen));
      wait_sent();
      #10000;
    end
    drain(3000.0, 100.0);
  endtask

  // A frame whose SA was corrupted on the line fails its FCS and must not move the station
  task test_bad_sa();
    octets_t f, g;
    bit found;
    logic [31:0] ports;
    power_on();
    wr(fdb_reg(ICN_REG_FDB_AGE_TIME), 32'd0);
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = 1;

    f = make_frame(mac_of(12, 2), mac_of(3), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(all_lines_but(3), f);
    send_and_settle(3, f);
    f = make_frame(mac_of(3), mac_of(12, 2), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(3, f);
    send_and_settle(12, f);

    // Station of spur 7 sends; its SA is hit on the line and becomes spur 3's
    g = make_frame(mac_of(12, 2), mac_of(7), 64, -1, 0, 0, 16'h88B5, gen);
    for (int i = 0; i < 6; i++) g[6 + i] = mac_of(3)[8*(5-i) +: 8];
    send_and_settle(7, g);
    g = make_frame(mac_of(12, 2), mac_of(13, 5), 200, -1, 0, 0, 16'h88B5, gen);
    for (int i = 0; i < 6; i++) g[6 + i] = mac_of(3)[8*(5-i) +: 8];
    send_and_settle(13, g);

    // Same SA in a runt and in a frame with rx_er
    begin
      line_item item = item_of(make_frame(mac_of(12, 2), mac_of(3), 40, -1, 0, 0, 16'h88B5, gen));
      send_and_settle(13, item.data);
      item = item_of(make_frame(mac_of(12, 2), mac_of(3), 80, -1, 0, 0, 16'h88B5, gen));
      item.rx_er_at = 50;
      send_item(9, item);
      wait_item(item);
      #5000;
    end

    fdb_lookup(mac_of(3), 1, found, ports);
    if (!found || ports[14:0] != 15'h0008) fail($sformatf("station of spur 3 reads found=%0d ports=%08x", found, ports));
    f = make_frame(mac_of(3), mac_of(12, 2), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(3, f);
    send_and_settle(12, f);
    f = make_frame(mac_of(3), mac_of(10), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(15'h0008, f);
    send_and_settle(10, f);
  endtask

  // Reset values, read/write, W1C, pslverr cases and the time registers
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
  } reg_value_t;

  task check_reads(reg_value_t list[$]);
    logic [31:0] value;
    foreach (list[i]) begin
      rd(list[i].addr, value);
      if (value !== list[i].value) fail($sformatf("register %04x reads %08x, expected %08x", list[i].addr, value, list[i].value));
    end
  endtask

  task expect_slverr(logic [15:0] addr, bit write, logic [31:0] data = 32'h0, logic [3:0] strb = 4'hF);
    bit err;
    logic [31:0] value;
    if (write) apb.write(addr, data, err, strb);
    else apb.read(addr, value, err);
    if (!err) fail($sformatf("%s at %04x (pstrb %b) completed without pslverr", write ? "write" : "read", addr, strb));
  endtask

  task write_read(logic [15:0] addr, logic [31:0] data);
    logic [31:0] value;
    wr(addr, data);
    rd(addr, value);
    if (value !== data) fail($sformatf("register %04x reads %08x after writing %08x", addr, value, data));
  endtask

  task test_registers();
    reg_value_t resets[$];
    logic [31:0] value, ns0, ns1;
    power_on();

    // Reset values
    resets = '{'{16'h0000, 32'h4943_4E54}, '{16'h0004, 32'h0001_0000}, '{16'h0008, 32'h1},
               '{16'h000C, 32'h0}, '{16'h0010, 32'h0}, '{16'h0014, 32'h0},
               '{16'h0020, 32'h7D0}, '{16'h0024, 32'h640}, '{16'h0028, 32'h640}, '{16'h002C, 32'h640},
               '{16'h3000, 32'h0}, '{16'h3004, 32'h0}, '{16'h3008, 32'h0}, '{16'h300C, 32'h0},
               '{16'h3010, 32'h0}, '{16'h3014, 32'h12C},
               '{16'h4000, 32'h0}, '{16'h4004, 32'h0}, '{16'h4008, 32'h0},
               '{16'h5008, 32'h10}, '{16'h500C, 32'h00C0_0040}, '{16'h5010, 32'h100},
               '{16'h6008, 32'h0}, '{16'h6010, 32'h0}, '{16'h6014, 32'h0},
               '{16'h7000, 32'h0}, '{16'h7004, 32'h0}, '{16'h7008, 32'h0}, '{16'h700C, 32'h2},
               '{16'h7010, 32'h8000_0000}, '{16'h7014, 32'h0}, '{16'h701C, 32'h05F5_E100},
               '{16'h7020, 32'h0}, '{16'h7024, 32'h0}, '{16'h7028, 32'h0},
               '{16'h400C, 32'h0}, '{16'h6000, 32'h0}, '{16'h6004, 32'h0}, '{16'h6018, 32'h0},
               '{16'h7018, 32'h0}};
    for (int p = 0; p < NUM_PORTS; p++) begin
      resets.push_back('{port_reg(p, ICN_REG_PORT_CTRL), 32'h3});
      resets.push_back('{port_reg(p, ICN_REG_PORT_VLAN), 32'h1});
      resets.push_back('{port_reg(p, ICN_REG_PORT_PCP_MAP), 32'h00FA_C688});
      if (p < HOST_PORT) resets.push_back('{port_reg(p, ICN_REG_PORT_STATUS), 32'h0});
      resets.push_back('{port_reg(p, ICN_REG_PORT_REENABLE), 32'h0});
      resets.push_back('{port_reg(p, ICN_REG_PORT_MM_CTRL), (p < HOST_PORT) ? 32'h0003_0A00 : 32'h0});
      resets.push_back('{port_reg(p, ICN_REG_PORT_MM_STATUS), 32'h0});
      resets.push_back('{port_reg(p, ICN_REG_PORT_PREEMPT), 32'h0});
    end
    for (int c = 0; c < 8; c++) resets.push_back('{bqm_reg(ICN_REG_BQM_CLASS_LIMIT + 12'(4 * c)), 32'h100});
    for (int q = 0; q < 8 * NUM_PORTS; q++) resets.push_back('{bqm_reg(ICN_REG_BQM_QUEUE_DEPTH + 12'(4 * q)), 32'h0});
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < 64; c++)
        if (c < 20 || (c >= 32 && c < 32 + ICN_RSN_COUNT)) resets.push_back('{mib_reg(p, c), 32'h0});
    check_reads(resets);
    if (vif.ptp_time_valid !== 1'b0) fail("ptp_time_valid high seen the time was set");
    for (int p = 0; p < NUM_PORTS; p++) gate_reset_state(p);

    // Read/write
    write_read(ICN_REG_SCRATCH, 32'hA5C3_0F96);
    write_read(ICN_REG_SCRATCH, 32'h5A3C_F069);
    write_read(ICN_REG_IRQ_ENABLE, 32'h7F);
    write_read(ICN_REG_IRQ_ENABLE, 32'h0);
    write_read(ICN_REG_JABBER_LIMIT, 32'h5F2);
    write_read(ICN_REG_RX_TIMEOUT, 32'h3A1);
    write_read(ICN_REG_TX_STALL, 32'h2B7);
    write_read(ICN_REG_TX_MAX_BYTES, 32'h612);
    for (int p = 0; p < NUM_PORTS; p += 7) begin
      write_read(port_reg(p, ICN_REG_PORT_VLAN), 32'h0000_5ABC);
      write_read(port_reg(p, ICN_REG_PORT_PCP_MAP), 32'h0005_39A4);
      write_read(port_reg(p, ICN_REG_PORT_VLAN), 32'h1);
      write_read(port_reg(p, ICN_REG_PORT_PCP_MAP), 32'h00FA_C688);
    end
    write_read(fdb_reg(ICN_REG_FDB_MAC_LO), 32'hDEAD_BEEF);
    write_read(fdb_reg(ICN_REG_FDB_MAC_HI), 32'h0ABC_1234);
    write_read(fdb_reg(ICN_REG_FDB_PORTS), 32'h9000_4321);
    write_read(fdb_reg(ICN_REG_FDB_AGE_TIME), 32'h0000_1234);
    write_read(vlan_reg(ICN_REG_VLAN_VID), 32'h0000_0ABC);
    write_read(vlan_reg(ICN_REG_VLAN_MEMBERS), 32'h8000_1234);
    write_read(vlan_reg(ICN_REG_VLAN_UNTAGGED), 32'h0000_4321);
    write_read(bqm_reg(ICN_REG_BQM_CELL_RESERVE), 32'h20);
    write_read(bqm_reg(ICN_REG_BQM_DESC_RESERVE), 32'h0080_0100);
    write_read(bqm_reg(ICN_REG_BQM_FRAME_LIMIT), 32'h40);
    write_read(bqm_reg(ICN_REG_BQM_CLASS_LIMIT + 12'h1C), 32'h123);
    write_read(time_reg(ICN_REG_TIME_OFFSET), 32'hFFFF_FC18);
    write_read(time_reg(ICN_REG_TIME_PPS_WIDTH), 32'd1000);
    wr(bqm_reg(ICN_REG_BQM_CELL_RESERVE), 32'h10);
    wr(bqm_reg(ICN_REG_BQM_DESC_RESERVE), 32'h00C0_0040);
    wr(bqm_reg(ICN_REG_BQM_FRAME_LIMIT), 32'h100);
    wr(bqm_reg(ICN_REG_BQM_CLASS_LIMIT + 12'h1C), 32'h100);

    // pslverr: partial strobes, unmapped addresses, read-only registers; nothing changes
    wr(ICN_REG_SCRATCH, 32'h1234_5678);
    expect_slverr(ICN_REG_SCRATCH, 1, 32'hFFFF_FFFF, 4'b0011);
    expect_slverr(ICN_REG_SCRATCH, 1, 32'hFFFF_FFFF, 4'b0000);
    expect_slverr(ICN_REG_SCRATCH, 1, 32'hFFFF_FFFF, 4'b1110);
    rd(ICN_REG_SCRATCH, value);
    if (value != 32'h1234_5678) fail($sformatf("SCRATCH changed by a refused write: %08x", value));
    expect_slverr(16'h0018, 0);
    expect_slverr(16'h0018, 1, 32'h1);
    expect_slverr(16'h0030, 0);
    expect_slverr(16'h1020, 0);
    expect_slverr(port_reg(15, 0), 0);
    expect_slverr(16'h301C, 0);
    expect_slverr(16'h4010, 0);
    expect_slverr(16'h5014, 0);
    expect_slverr(16'h601C, 1, 32'h1);
    expect_slverr(16'h702C, 0);
    expect_slverr(16'hD000, 0);
    expect_slverr(16'hF000, 1, 32'h1);
    expect_slverr(ICN_REG_ID, 1, 32'h0);
    expect_slverr(ICN_REG_VERSION, 1, 32'h0);
    expect_slverr(ICN_REG_STATUS, 1, 32'h0);
    expect_slverr(port_reg(3, ICN_REG_PORT_STATUS), 1, 32'hF);
    expect_slverr(mib_reg(3, ICN_MIB_RX_FRAMES), 1, 32'h5);
    expect_slverr(mib_reg(14, ICN_MIB_DROP_BASE + 1), 1, 32'h5);
    expect_slverr(fdb_reg(ICN_REG_FDB_STATUS), 1, 32'h7);
    expect_slverr(bqm_reg(ICN_REG_BQM_FREE_CELLS), 1, 32'h0);
    expect_slverr(bqm_reg(ICN_REG_BQM_FREE_DESC), 1, 32'h0);
    expect_slverr(bqm_reg(ICN_REG_BQM_QUEUE_DEPTH + 12'h10), 1, 32'h1);
    expect_slverr(host_reg(ICN_REG_HOST_TX_STATUS), 1, 32'h1);
    expect_slverr(host_reg(ICN_REG_HOST_RX_STATUS), 1, 32'h1);
    expect_slverr(host_reg(ICN_REG_HOST_RX_DATA), 1, 32'h1);
    expect_slverr(time_reg(ICN_REG_TIME_NS), 1, 32'h1);
    expect_slverr(time_reg(ICN_REG_TIME_SEC_LO), 1, 32'h1);
    for (int p = 0; p < NUM_PORTS; p += 7)
      for (int c = 20; c < 64; c++)
        if (c < 32 || c >= 32 + ICN_RSN_COUNT) expect_slverr(mib_reg(p, c), 0);
    expect_slverr(mib_reg(14, 63), 0);
    rd(ICN_REG_ID, value);
    if (value != 32'h4943_4E54) fail("ID changed by a refused write");

    // Write-only registers read 0 after a write
    wr(vlan_reg(ICN_REG_VLAN_VID), 32'd1);
    wr(vlan_reg(ICN_REG_VLAN_CMD), 32'd1);
    rd(vlan_reg(ICN_REG_VLAN_CMD), value);
    if (value != 0) fail($sformatf("VLAN_CMD reads %08x after a write", value));
    wr(time_reg(ICN_REG_TIME_CMD), 32'h1);
    rd(time_reg(ICN_REG_TIME_CMD), value);
    if (value != 0) fail($sformatf("TIME_CMD reads %08x after a write", value));

    // Re-enables of ports that were never cut off are ignored and not counted
    wr(port_reg(5, ICN_REG_PORT_REENABLE), 32'h3);
    wr(port_reg(13, ICN_REG_PORT_REENABLE), 32'h2);
    rd(port_reg(5, ICN_REG_PORT_REENABLE), value);
    if (value != 0) fail($sformatf("PORT_REENABLE reads %08x after a write", value));
    rd(port_reg(5, ICN_REG_PORT_STATUS), value);
    if (value != 0) fail($sformatf("PORT_STATUS of spur 5 is %08x after a re-enable without cut-off", value));
    expect_counter(5, ICN_MIB_RX_REENABLE, 0);
    expect_counter(5, ICN_MIB_TX_REENABLE, 0);
    expect_counter(13, ICN_MIB_TX_REENABLE, 0);

    // A pop with no frame ready is ignored
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'h1);
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS reads %08x after a pop with no frame", value));
    rd(host_reg(ICN_REG_HOST_RX_POP), value);
    if (value != 0) fail($sformatf("HOST_RX_POP reads %08x after a write", value));
    read_counter(3, ICN_MIB_RX_FRAMES, value);
    if (value != 0) fail("counter changed by a refused write");

    // Interrupt status is write-one-to-clear, irq follows the enables
    begin
      logic [31:0] status;
      fdb_command(ICN_FDB_OP_LOOKUP, 48'h0200_0000_0001, 1, 0, 0, status);
      rd(ICN_REG_IRQ_STATUS, value);
      if (!value[ICN_IRQ_FDB_DONE]) fail("FDB_DONE interrupt status not set after a command");
      core_cycles_wait(4);
      if (vif.irq !== 1'b0) fail("irq high with every interrupt disabled");
      wr(ICN_REG_IRQ_ENABLE, 32'h04);
      core_cycles_wait(4);
      if (vif.irq !== 1'b1) fail("irq low with FDB_DONE enabled and set");
      wr(ICN_REG_IRQ_STATUS, 32'h0);
      rd(ICN_REG_IRQ_STATUS, value);
      if (!value[ICN_IRQ_FDB_DONE]) fail("writing 0 cleared FDB_DONE");
      wr(ICN_REG_IRQ_STATUS, 32'h04);
      rd(ICN_REG_IRQ_STATUS, value);
      if (value[ICN_IRQ_FDB_DONE]) fail("writing 1 did not clear FDB_DONE");
      core_cycles_wait(4);
      if (vif.irq !== 1'b0) fail("irq still high after its status was cleared");
      wr(ICN_REG_IRQ_ENABLE, 32'h0);
    end

    // Time: 2.5 ns per cycle, capture, set with a second boundary, add offset
    wr(time_reg(ICN_REG_TIME_CMD), 32'h1);
    rd(time_reg(ICN_REG_TIME_NS), ns0);
    core_cycles_wait(1000);
    wr(time_reg(ICN_REG_TIME_CMD), 32'h1);
    rd(time_reg(ICN_REG_TIME_NS), ns1);
    begin
      int delta = int'(ns1 - ns0);
      int cycles_between = 1000 + 8;
      if (delta < 2400 || delta > 2700) fail($sformatf("time advanced %0d ns over about %0d core cycles at 2.5 ns", delta, cycles_between));
    end
    wr(ICN_REG_IRQ_STATUS, 32'h7F);
    wr(time_reg(ICN_REG_TIME_SET_SEC_HI), 32'h0000_0001);
    wr(time_reg(ICN_REG_TIME_SET_SEC_LO), 32'h0000_0005);
    wr(time_reg(ICN_REG_TIME_SET_NS), 32'd999_995_000);
    wr(time_reg(ICN_REG_TIME_PPS_WIDTH), 32'd1000);
    wr(time_reg(ICN_REG_TIME_CMD), 32'h2);
    core_cycles_wait(2);
    if (vif.ptp_time_valid !== 1'b1) fail("ptp_time_valid low after the time was set");
    if (vif.ptp_time_sec !== 48'h1_0000_0005) fail($sformatf("ptp_time_sec %012x after set", vif.ptp_time_sec));
    if (vif.ptp_pps !== 1'b0) fail("ptp_pps high late in the second");
    while (vif.ptp_time_sec == 48'h1_0000_0005 && vif.ptp_time_ns > 30'd900_000_000) @(posedge vif.clk_core);
    #10;
    if (vif.ptp_time_sec !== 48'h1_0000_0006) fail($sformatf("seconds did not roll over: %012x", vif.ptp_time_sec));
    if (vif.ptp_pps !== 1'b1) fail("ptp_pps low at the start of a second");
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[ICN_IRQ_PPS]) fail("PPS interrupt status not set at the second boundary");
    #1200;
    if (vif.ptp_pps !== 1'b0) fail("ptp_pps still high past PPS_WIDTH");
    wr(time_reg(ICN_REG_TIME_OFFSET), -32'sd2000);
    wr(time_reg(ICN_REG_TIME_CMD), 32'h5);
    rd(time_reg(ICN_REG_TIME_SEC_LO), value);
    if (value != 32'h6) fail($sformatf("captured seconds %08x, expected 6", value));
    core_cycles_wait(2);
    if (vif.ptp_time_sec !== 48'h1_0000_0005) fail($sformatf("adding -2000 ns at the start of a second left %012x s", vif.ptp_time_sec));
  endtask
