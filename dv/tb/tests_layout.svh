// Tests of the layout build, with its fewer ports and smaller tables

  // Port registers after the walk: an absent port reads held in reset and keeps PORT_CTRL as
  // written, a present one reads 0. Then a little traffic between trunk 12 and the spurs, and
  // frames through the last filter and meter.
  task test_absent_ports();
    logic [14:0] lines = 15'h0;
    logic [31:0] value;
    octets_t f;
    int want[6];

    power_on();
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
      rd(port_reg(p, ICN_REG_PORT_CTRL), value);
      if (value !== 32'h3) fail($sformatf("PORT_CTRL of port %0d is %08x after the walk", p, value));
      rd(port_reg(p, ICN_REG_PORT_STATUS), value);
      if (port_present(p) && value !== 32'h0)
        fail($sformatf("PORT_STATUS of port %0d is %08x after the walk", p, value));
      if (!port_present(p) && value !== 32'hC)
        fail($sformatf("PORT_STATUS of absent port %0d is %08x, expected receive and transmit in reset", p,
                       value));
      if (port_present(p)) lines[p] = 1'b1;
    end
    if (lines != 15'h100F) fail($sformatf("ports %04x present, expected the layout's spurs 0 to 3 and trunk 12", lines));

    // spur 2 also gets the filtered frames, whose egress only the model predicts
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = p != 2;

    // Each spur and trunk 12 both ways
    for (int s = 0; s < PRESENT_SPURS; s++) fdb_static(mac_of(s), 1, 15'(1 << s));
    fdb_static(mac_of(12), 1, 15'h1000);
    for (int s = 0; s < PRESENT_SPURS; s++) begin
      f = make_frame(mac_of(s), mac_of(12, s), 64 + 20 * s, -1, 0, 0, 16'h88B5, gen);
      expect_on(15'(1 << s), f);
      send(12, f);
      f = make_frame(mac_of(12), mac_of(s, 1), 80 + 10 * s, -1, 0, 0, 16'h88B5, gen);
      expect_on(15'h1000, f);
      send(s, f);
    end
    wait_sent(2000.0);

    // Filter 31 and meter 7, the last of each: 250 bytes of committed burst that never refills,
    // so of three 100-byte frames at priority 2 the third is red
    qci_filter(31, 0, 1, 2, 0, 0, 0, 7);
    wr(qci_reg(QCI_METER_SELECT), 32'd7);
    wr(qci_reg(QCI_METER_CBS), 32'd250);
    wr(qci_reg(QCI_METER_CTRL), 32'd0);
    #5000;
    for (int i = 0; i < 3; i++) begin
      send_and_settle(12, make_frame(mac_of(2), mac_of(12, 20 + i), 100, 1, 2, 0, 16'h88B5, gen));
    end

    drain(3000.0, 150.0);
    for (int s = 0; s < PRESENT_SPURS; s++) begin
      expect_counter(s, ICN_MIB_RX_FRAMES, 1);
      expect_counter(s, ICN_MIB_TX_FRAMES, s == 2 ? 3 : 1);
    end
    expect_counter(12, ICN_MIB_RX_FRAMES, PRESENT_SPURS + 3);
    expect_counter(12, ICN_MIB_TX_FRAMES, PRESENT_SPURS);
    expect_drop(12, RSN_METER_RED, 1);
    want = '{3, 3, 0, 3, 0, 1};
    qci_counts(31, want, "layout filter");
  endtask

  // A broadcast from the trunk floods the present spurs only. An absent port is never a VLAN
  // member in effect, so it gets no copy and counts no PORT_DOWN.
  task test_absent_flood();
    octets_t f;
    power_on();
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = 1;
    f = make_frame(BROADCAST, mac_of(12, 9), 64, -1, 0, 0, 16'h0806, gen);
    for (int p = 0; p < NUM_SPUR; p++) if (port_present(p)) tb_model::expect_frame(p, f);
    send(12, f);
    drain(1000.0, 100.0);
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
      if (port_present(p)) expect_counter(p, ICN_MIB_TX_FRAMES, p == 12 ? 0 : 1);
      else expect_drop(p, ICN_RSN_PORT_DOWN, 0);
    end
  endtask
