// Random traffic, VLAN, FDB, congestion and host port tests of tb_env

  function logic [2:0] class_of_pcp(int pcp, logic [31:0] map = 32'h00FA_C688);
    return map[3*pcp +: 3];
  endfunction

  // Copy of a frame as it leaves a port: tag removed (and padded) or inserted, new FCS
  function octets_t untag(octets_t data);
    octets_t out;
    for (int i = 0; i < data.size() - 4; i++) if (i < 12 || i > 15) out.push_back(data[i]);
    while (out.size() < 60) out.push_back(8'h00);
    append_fcs(out);
    return out;
  endfunction

  function octets_t add_tag(octets_t data, int vid, int pcp, int dei = 0);
    octets_t out;
    for (int i = 0; i < data.size() - 4; i++) begin
      if (i == 12) begin
        out.push_back(8'h81);
        out.push_back(8'h00);
        out.push_back({pcp[2:0], dei[0], vid[11:8]});
        out.push_back(vid[7:0]);
      end
      out.push_back(data[i]);
    end
    append_fcs(out);
    return out;
  endfunction

  // Frame whose first payload byte carries a marker, so an egress copy can be traced in any form
  function octets_t marked_frame(logic [47:0] da, logic [47:0] sa, int length, int vid, int pcp,
                                           logic [7:0] marker);
    octets_t f = make_frame(da, sa, length, vid, pcp, 0, 16'h88B5, gen);
    repeat (4) void'(f.pop_back());
    f[vid >= 0 ? 18 : 14] = marker;
    append_fcs(f);
    return f;
  endfunction

  function int marker_of(octets_t data);
    if (data.size() < 19) return -1;
    return (data[12] == 8'h81 && data[13] == 8'h00) ? int'(data[18]) : int'(data[14]);
  endfunction

  // FDB bucket of a key, from the hash rule
  function int bucket_of(logic [47:0] mac, int vid);
    logic [62:0] key = {3'b000, vid[11:0], mac};
    logic [8:0] hash = 0;
    for (int i = 0; i < 7; i++) hash ^= key[9*i +: 9];
    return int'(hash);
  endfunction

  function octets_t retag(octets_t data, int vid);
    octets_t out = data;
    void'(out.pop_back());
    void'(out.pop_back());
    void'(out.pop_back());
    void'(out.pop_back());
    out[14][3:0] = vid[11:8];
    out[15] = vid[7:0];
    append_fcs(out);
    return out;
  endfunction

  // VLAN plan shared by the traffic tests
  //   VID 1   ports 0..13 untagged (reset state)
  //   VID 10  spurs 0..2 untagged, trunks tagged, host member, PVID of spurs 0..2
  //   VID 20  spurs 3..5 and trunk 12 untagged, PVID of spurs 3..5
  //   VID 30  spurs 6, 7 and both trunks, all tagged, learning off, PVID of spurs 6 and 7
  typedef struct {
    int          vid;
    logic [14:0] members;
    logic [14:0] untagged;
    bit          learn;
  } vlan_plan_t;

  vlan_plan_t vlans[$];

  task setup_vlans();
    vlans.delete();
    vlans.push_back('{1,  15'h3FFF, 15'h3FFF, 1});
    vlans.push_back('{10, 15'h7007, 15'h0007, 1});
    vlans.push_back('{20, 15'h1038, 15'h1038, 1});
    vlans.push_back('{30, 15'h30C0, 15'h0000, 0});
    foreach (vlans[i]) if (vlans[i].vid != 1) vlan_set(vlans[i].vid, vlans[i].members, vlans[i].untagged, vlans[i].learn);
    for (int p = 0; p < 3; p++) port_vlan(p, 10, 5);
    for (int p = 3; p < 6; p++) port_vlan(p, 20, 1);
    for (int p = 6; p < 8; p++) port_vlan(p, 30, 2);
  endtask

  function int pvid_of(int port);
    if (port < 3) return 10;
    if (port < 6) return 20;
    if (port < 8) return 30;
    return 1;
  endfunction

  function int plan_index(int vid);
    foreach (vlans[i]) if (vlans[i].vid == vid) return i;
    return -1;
  endfunction

  // Random traffic on every line and the host port
  localparam logic [47:0] MCAST_A = 48'h0100_5E00_0001;
  localparam logic [47:0] MCAST_B = 48'h0100_5E00_0002;
  localparam logic [47:0] TRAP_DA = 48'h0180_C200_000E;

  localparam logic [47:0] SINK_A = 48'h0200_5E77_0000;
  localparam logic [47:0] SINK_B = 48'h0200_5E77_0001;

  // spur_share: percent of a trunk's frames aimed at spurs; the rest go to the other trunk
  task random_frames(int port, int count, int spur_share, int gap_max_ns);
    port_agent ag = agent(port);
    rng local_gen = new(seed * 1000 + port);
    for (int n = 0; n < count; n++) begin
      logic [47:0] da, sa;
      int vid, tag_vid, pcp, length, pick, peer;
      bit to_trunk;
      octets_t f;
      line_item item;

      // Trunk to trunk stays in VID 1; the rest picks a VLAN, sometimes one the port is not in
      to_trunk = port >= NUM_SPUR ? !local_gen.chance(spur_share) : local_gen.chance(30);
      vid = pvid_of(port);
      tag_vid = -1;
      if (port >= NUM_SPUR && to_trunk) begin
        if (local_gen.chance(50)) tag_vid = 1;
      end else if (port >= NUM_SPUR && local_gen.chance(60)) begin
        tag_vid = vlans[local_gen.range(0, vlans.size() - 1)].vid;
        vid = tag_vid;
      end else if (local_gen.chance(6)) begin
        tag_vid = local_gen.chance(50) ? 0 : 99;
      end
      pcp = local_gen.range(0, 7);
      sa = mac_of(port, local_gen.range(0, 3));

      pick = local_gen.range(0, 99);
      if (to_trunk) begin
        peer = port >= NUM_SPUR ? 25 - port : local_gen.range(12, 13);
        da = mac_of(peer, local_gen.range(0, 3));
      end else begin
        peer = local_gen.range(0, NUM_SPUR - 1);
        if (pick < 65) da = mac_of(peer, local_gen.range(0, 3));
        else if (pick < 72) da = mac_of(peer, 9);
        else if (pick < 79) da = BROADCAST;
        else if (pick < 86) da = MCAST_A;
        else if (pick < 93) da = TRAP_DA;
        else da = {8'h01, 8'h80, 8'hC2, 8'h00, 8'h00, 8'(local_gen.range(0, 15))};
      end

      // Long frames only between trunks in VID 1, where the trunk stations are known; a spur
      // frame of 1,522 bytes lasts 1.2 ms
      if (to_trunk && port >= NUM_SPUR && vid == 1 && local_gen.chance(50)) length = local_gen.range(64, 1518);
      else length = local_gen.range(64, 130);
      f = make_frame(da, sa, length, tag_vid, pcp, local_gen.chance(10), 16'h88B5, local_gen);
      if (local_gen.chance(3)) f[f.size() - 1] ^= 8'h01;
      item = item_of(f, 12 + (local_gen.chance(30) ? local_gen.range(0, 20) : 0));
      ag.send(item);
      while (ag.queued > 2) #(port < NUM_SPUR ? 5000 : 200);
      if (gap_max_ns > 0) #(real'(local_gen.range(0, gap_max_ns)));
    end
  endtask

  task host_random_injects(int count);
    rng local_gen = new(seed * 1000 + HOST_PORT);
    for (int n = 0; n < count; n++) begin
      octets_t f;
      bit err;
      logic [14:0] mask = 15'(local_gen.next()) & 15'h3000;
      mask[local_gen.range(0, 11)] = 1;
      f = make_frame(mac_of(local_gen.range(0, 13), 0), mac_of(HOST_PORT, 0), local_gen.range(64, 200),
                     -1, 0, 0, 16'h88B5, local_gen);
      repeat (4) void'(f.pop_back());
      host_inject(f, mask, local_gen.range(0, 7), err);
      if (err) fail("host injection returned pslverr");
      #(real'(local_gen.range(20000, 60000)));
    end
  endtask

  task test_traffic();
    power_on();
    setup_vlans();
    fdb_static(MCAST_A, 10, 15'h2006);
    fdb_static(MCAST_B, 1, 15'h1300);
    foreach (vlans[i]) fdb_static(SINK_A, vlans[i].vid, 15'h1000);
    fdb_static(SINK_B, 1, 15'h2000);
    host_poll = 1;

    // Every station speaks once, to a sink on a trunk, so that most unicast is known
    for (int p = 0; p < NUM_PORTS - 1; p++)
      for (int i = 0; i < 4; i++)
        send(p, make_frame(p == 12 ? SINK_B : SINK_A, mac_of(p, i), 64, p == 12 ? 1 : -1, 0, 0, 16'h88B5, gen));
    wait_sent();
    #20000;

    fork
      begin
        for (int p = 0; p < NUM_SPUR; p++) begin
          automatic int port = p;
          fork
            random_frames(port, 3, 0, 40000);
          join_none
        end
        random_frames(12, 50, 15, 3000);
        wait fork;
      end
      random_frames(13, 50, 15, 3000);
      host_random_injects(4);
    join
    drain(15000.0, 150.0);
  endtask

  // VLAN tagging, untagging, padding, priority tags and ingress filtering against hand-built copies
  task test_vlan();
    octets_t f, g;
    power_on();
    wr(fdb_reg(ICN_REG_FDB_AGE_TIME), 32'd0);
    setup_vlans();
    port_vlan(13, 10, 0);
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = 1;

    // Teach the stations of the ports used below
    for (int p = 0; p < 8; p++) begin
      f = make_frame(BROADCAST, mac_of(p), 64, -1, 0, 0, 16'h88B5, gen);
      foreach (vlans[i]) if (vlans[i].vid == pvid_of(p)) begin
        for (int e = 0; e < NUM_PORTS; e++)
          if (vlans[i].members[e] && e != p)
            tb_model::expect_frame(e, vlans[i].untagged[e] || e == HOST_PORT ? f
                                      : add_tag(f, pvid_of(p), p < 3 ? 5 : p < 6 ? 1 : 2));
      end
      send_and_settle(p, f);
    end
    drain(2000.0, 100.0);

    // Tagged 64-byte frame to an untagged member loses its tag and is padded
    f = make_frame(mac_of(1), mac_of(12, 1), 64, 10, 3, 1, 16'h88B5, gen);
    tb_model::expect_frame(1, untag(f));
    send_and_settle(12, f);

    // Untagged frame to a tagged member gets PVID and the port's default PCP
    f = make_frame(mac_of(12, 1), mac_of(2), 70, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(12, add_tag(f, 10, 5));
    send_and_settle(2, f);

    // Priority tag takes the PVID and keeps its PCP and DEI
    f = make_frame(mac_of(12, 1), mac_of(13, 2), 90, 0, 6, 1, 16'h88B5, gen);
    tb_model::expect_frame(12, retag(f, 10));
    send_and_settle(13, f);

    // VID 30 tagged everywhere and without learning: the copies leave as they came, with their FCS
    f = make_frame(mac_of(13, 2), mac_of(12, 1), 128, 30, 4, 0, 16'h88B5, gen);
    tb_model::expect_frame(6, f);
    tb_model::expect_frame(7, f);
    tb_model::expect_frame(13, f);
    send_and_settle(12, f);

    // VID 30 learns nothing, so this unicast floods every other member of VID 30
    f = make_frame(mac_of(6), mac_of(13, 3), 66, 30, 7, 0, 16'h88B5, gen);
    tb_model::expect_frame(6, f);
    tb_model::expect_frame(7, f);
    tb_model::expect_frame(12, f);
    send_and_settle(13, f);

    // Ingress filtering: trunk 13 is not in VID 20, spur 0 not in VID 30
    f = make_frame(mac_of(3), mac_of(13, 4), 64, 20, 0, 0, 16'h88B5, gen);
    send_and_settle(13, f);
    f = make_frame(mac_of(6), mac_of(0), 64, 30, 0, 0, 16'h88B5, gen);
    send_and_settle(0, f);

    // Unknown VID
    f = make_frame(mac_of(3), mac_of(12, 5), 64, 77, 0, 0, 16'h88B5, gen);
    send_and_settle(12, f);

    // Untagged frame from spur 1 in VID 10 reaches the host as it came, the trunks tagged
    f = make_frame(mac_of(12, 7), mac_of(1, 2), 68, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(12, add_tag(f, 10, 5));
    tb_model::expect_frame(13, add_tag(f, 10, 5));
    tb_model::expect_frame(HOST_PORT, f);
    tb_model::expect_frame(0, f);
    tb_model::expect_frame(2, f);
    send_and_settle(1, f);

    // Tagged frame from a trunk in VID 10 reaches the host with its tag and FCS
    f = make_frame(BROADCAST, mac_of(12, 3), 72, 10, 6, 0, 16'h88B5, gen);
    tb_model::expect_frame(HOST_PORT, f);
    for (int e = 0; e < 3; e++) tb_model::expect_frame(e, untag(f));
    tb_model::expect_frame(13, f);
    send_and_settle(12, f);

    // Link-local destination is trapped to the host only, unchanged, even from a tagged VID
    host_poll = 1;
    f = make_frame(TRAP_DA, mac_of(12, 6), 64, 10, 2, 0, 16'h88CC, gen);
    tb_model::expect_frame(HOST_PORT, f);
    send_and_settle(12, f);

    // Host joins VID 1: a broadcast now reaches it, untagged per VID 1
    vlan_set(1, 15'h7FFF, 15'h7FFF, 1);
    f = make_frame(BROADCAST, mac_of(9), 64, -1, 0, 0, 16'h0806, gen);
    for (int e = 0; e < NUM_PORTS; e++) if (e != 9) tb_model::expect_frame(e, f);
    send_and_settle(9, f);

    // Reading an entry back
    begin
      logic [31:0] value;
      wr(vlan_reg(ICN_REG_VLAN_VID), 32'd20);
      wr(vlan_reg(ICN_REG_VLAN_CMD), 32'd1);
      rd(vlan_reg(ICN_REG_VLAN_MEMBERS), value);
      if (value != {1'b1, 16'd0, 15'h1038}) fail($sformatf("VLAN 20 members read back as %08x", value));
      rd(vlan_reg(ICN_REG_VLAN_UNTAGGED), value);
      if (value != 32'h1038) fail($sformatf("VLAN 20 untagged mask read back as %08x", value));
    end
    drain(3000.0, 100.0);
  endtask

  // Learning, aging, static entries, FDB commands and a full bucket
  task test_aging();
    octets_t f;
    bit found;
    logic [31:0] ports, status, value;
    logic [47:0] same_bucket[5];
    line_item item;
    realtime learned;
    power_on();
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = 1;
    wr(fdb_reg(ICN_REG_FDB_AGE_TIME), 32'd40);

    // A learned station stays at least 3 periods and is gone after 4, lookups do not refresh it
    f = make_frame(BROADCAST, mac_of(3), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(all_lines_but(3), f);
    item = item_of(f);
    send_item(3, item);
    wait_item(item);
    learned = item.t_last;
    #5000;
    fdb_lookup(mac_of(3), 1, found, ports);
    if (!found || ports[14:0] != 15'h0008 || ports[31] || !ports[28])
      fail($sformatf("learned entry of port 3 reads found=%0d ports=%08x", found, ports));
    fdb_static(mac_of(5, 1), 1, 15'h0020);
    for (int i = 0; i < 3; i++) begin
      f = make_frame(mac_of(3), mac_of(13, 0), 64, -1, 0, 0, 16'h88B5, gen);
      tb_model::expect_frame(3, f);
      send(13, f);
      #25000;
    end
    #(learned + 110000.0 - $realtime);
    fdb_lookup(mac_of(3), 1, found, ports);
    if (!found) fail("dynamic entry gone less than 3 aging periods after its learn");
    #(learned + 175000.0 - $realtime);
    fdb_lookup(mac_of(3), 1, found, ports);
    if (found) fail("dynamic entry still present 4 aging periods after its learn");
    fdb_lookup(mac_of(5, 1), 1, found, ports);
    if (!found || ports[14:0] != 15'h0020 || !ports[31]) fail($sformatf("static entry reads %08x after aging", ports));
    f = make_frame(mac_of(3), mac_of(12, 0), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(all_lines_but(12), f);
    send_and_settle(12, f);

    // Aging off from here
    wr(fdb_reg(ICN_REG_FDB_AGE_TIME), 32'd0);
    drain(3000.0, 100.0);

    // A station that moves takes its new port, a static entry is left alone by learning
    f = make_frame(mac_of(12, 1), mac_of(9, 5), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(all_lines_but(9), f);
    send_and_settle(9, f);
    f = make_frame(mac_of(12, 1), mac_of(9, 5), 64, -1, 0, 0, 16'h88B5, gen);
    expect_on(all_lines_but(11), f);
    send_and_settle(11, f);
    f = make_frame(mac_of(9, 5), mac_of(12, 1), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(11, f);
    send_and_settle(12, f);
    f = make_frame(mac_of(12, 1), mac_of(5, 1), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(12, f);
    send_and_settle(1, f);
    f = make_frame(mac_of(5, 1), mac_of(12, 1), 64, -1, 0, 0, 16'h88B5, gen);
    tb_model::expect_frame(5, f);
    send_and_settle(12, f);
    #200000;
    fdb_lookup(mac_of(9, 5), 1, found, ports);
    if (!found || ports[14:0] != 15'h0800) fail($sformatf("moved station reads found=%0d ports=%08x with aging off", found, ports));

    // Five stations of one bucket: the fifth learn is dropped and counted
    for (int k = 0; k < 5; k++) same_bucket[k] = 48'h0200_3C00_0000 ^ (48'(k + 1) << 9) ^ 48'(k + 1);
    for (int p = 0; p < NUM_PORTS - 1; p++)
      for (int i = 0; i < 10; i++)
        if (bucket_of(mac_of(p, i), 1) == bucket_of(same_bucket[0], 1)) fail("test set-up: bucket already in use");
    wr(ICN_REG_IRQ_STATUS, 32'h7F);
    for (int k = 0; k < 5; k++) begin
      f = make_frame(mac_of(12, 1), same_bucket[k], 64, -1, 0, 0, 16'h88B5, gen);
      tb_model::expect_frame(12, f);
      send_and_settle(10, f);
    end
    for (int k = 0; k < 5; k++) begin
      fdb_lookup(same_bucket[k], 1, found, ports);
      if (found != (k < 4)) fail($sformatf("station %0d of the full bucket: found=%0d", k, found));
    end
    read_counter(10, ICN_MIB_LEARN_FULL, value);
    if (value != 1) fail($sformatf("LEARN_FULL of port 10 is %0d, expected 1", value));
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[ICN_IRQ_LEARN_FULL]) fail("LEARN_FULL interrupt status not set");

    // Reading by index finds the four ways of that bucket
    for (int w = 0; w < 4; w++) begin
      fdb_command(ICN_FDB_OP_READ, 0, 0, 0, bucket_of(same_bucket[0], 1) * 4 + w, status);
      rd(fdb_reg(ICN_REG_FDB_PORTS), ports);
      rd(fdb_reg(ICN_REG_FDB_MAC_LO), value);
      if (!ports[28] || ports[14:0] != 15'h0400 || value != same_bucket[w][31:0])
        fail($sformatf("FDB way %0d of the full bucket reads ports=%08x mac_lo=%08x", w, ports, value));
    end

    // Delete, flush of port 10, static entries survive the flush
    fdb_command(ICN_FDB_OP_DELETE, same_bucket[0], 1, 0, 0, status);
    if (!status[1]) fail("FDB delete of a learned entry did not report found");
    fdb_command(ICN_FDB_OP_DELETE, same_bucket[0], 1, 0, 0, status);
    if (status[1]) fail("second FDB delete of an entry reported found");
    fdb_command(ICN_FDB_OP_FLUSH, 0, 0, 32'h0000_0400, 0, status);
    for (int k = 1; k < 4; k++) begin
      fdb_lookup(same_bucket[k], 1, found, ports);
      if (found) fail($sformatf("station %0d of port 10 survived a flush of port 10", k));
    end
    fdb_lookup(mac_of(5, 1), 1, found, ports);
    if (!found) fail("static entry removed by a flush");
    fdb_lookup(mac_of(12, 1), 1, found, ports);
    if (!found || ports[14:0] != 15'h1000) fail("flush of port 10 removed an entry of port 12");
    drain(3000.0, 100.0);
  endtask

  // Several spurs and a trunk into one spur: admission limits and strict priority
  task test_congestion();
    octets_t f;
    int order[$];
    int first;
    power_on();
    fdb_static(mac_of(0), 1, 15'h0001);

    // Trunk burst into the idle spur: once all wait, classes leave highest first
    first = agent(0).egress.size();
    for (int i = 0; i < 12; i++) send(12, marked_frame(mac_of(0), mac_of(12, i % 4), 64, 1, (i * 5 + 3) % 8, 8'(i)));
    wait_sent();
    drain(3000.0, 120.0);
    for (int i = first + 1; i < agent(0).egress.size(); i++) begin
      int m = marker_of(agent(0).egress[i].data);
      order.push_back(m < 0 || m > 11 ? -1 : (m * 5 + 3) % 8);
    end
    if (order.size() != 11) fail($sformatf("spur 0 sent %0d frames of the burst after the first, expected 11", order.size()));
    for (int i = 1; i < order.size(); i++)
      if (order[i] > order[i - 1]) fail($sformatf("spur 0 sent PCP %0d after PCP %0d while both waited", order[i], order[i - 1]));

    // A class 7 frame enqueued early in the 12-byte gap after a frame goes before a class 6 frame
    // that was already waiting, since the next frame is chosen at most 2 us before the gap ends
    begin
      int seen = agent(0).egress.size();
      line_item late = item_of(marked_frame(mac_of(0), mac_of(12, 0), 64, 1, 7, 8'hC7));
      line_item waiting = item_of(marked_frame(mac_of(0), mac_of(12, 0), 64, 1, 6, 8'hB6));
      realtime first_end;
      send(12, marked_frame(mac_of(0), mac_of(12, 0), 200, 1, 0, 8'hA0));
      send_item(12, waiting);
      while (!vif.mii_tx_en[0]) #100;
      while (vif.mii_tx_en[0]) #100;
      first_end = $realtime;
      #2000;
      send_item(12, late);
      drain(2000.0, 100.0);
      if (agent(0).egress.size() == seen + 3)
        note($sformatf("gap case: first frame ended at %0.1f us, class 7 frame in by %0.1f us, next start %0.1f us",
                       first_end / 1000.0, late.t_last / 1000.0, agent(0).egress[seen + 1].t_rise / 1000.0));
      if (agent(0).egress.size() != seen + 3) fail($sformatf("spur 0 sent %0d frames of the gap case, expected 3", agent(0).egress.size() - seen));
      else if (marker_of(agent(0).egress[seen + 1].data) != 'hC7)
        fail($sformatf("spur 0 sent marker %02x after the first frame, expected the class 7 frame that waited in the gap",
                       marker_of(agent(0).egress[seen + 1].data)));

      // The class 7 frame started on trunk 12 after the first frame had left spur 0 and had
      // been received before the next frame rose, so it was enqueued in the gap
      if (agent(0).egress.size() == seen + 3) begin
        egress_record first_out = agent(0).egress[seen];
        egress_record next_out = agent(0).egress[seen + 1];
        if (marker_of(next_out.data) == 'hC7 && waiting.t_last < first_out.t_end && late.t_start > first_out.t_end &&
            late.t_last < next_out.t_rise)
          note($sformatf("cover: class 7 frame enqueued in the gap of spur 0, %0.1f us after the last frame and %0.1f us before the next rose",
                         (late.t_last - first_out.t_end) / 1000.0, (next_out.t_rise - late.t_last) / 1000.0));
        else
          note("gap case: the class 7 frame was not seen arriving inside the gap");
      end
    end

    // Six spurs at line rate into spur 0: two frames per queue, one cell for class 1
    wr(bqm_reg(ICN_REG_BQM_FRAME_LIMIT), 32'd2);
    wr(bqm_reg(ICN_REG_BQM_CLASS_LIMIT + 12'h4), 32'd1);
    for (int p = 1; p <= 6; p++)
      for (int n = 0; n < 3; n++)
        send(p, make_frame(mac_of(0), mac_of(p), 64 + 4 * n, n == 0 ? -1 : 1, (p + n) % 4, 0, 16'h88B5, gen));
    wait_sent();
    drain(8000.0, 150.0);
    wr(bqm_reg(ICN_REG_BQM_FRAME_LIMIT), 32'd256);
    wr(bqm_reg(ICN_REG_BQM_CLASS_LIMIT + 12'h4), 32'h100);
  endtask

  // Host injection and extraction
  task test_host();
    octets_t f, g;
    bit err;
    logic [31:0] value;
    power_on();
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = 1;
    wr(ICN_REG_IRQ_ENABLE, 32'h18);

    // Injection to three ports, sent exactly as written plus the FCS
    f = make_frame(mac_of(1), mac_of(HOST_PORT), 64, -1, 0, 0, 16'h88B5, gen);
    g = f;
    repeat (4) void'(g.pop_back());
    expect_on(15'h1006, f);
    host_inject(g, 15'h1006, 3, err);
    if (err) fail("host injection refused");
    #3000;
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[ICN_IRQ_HOST_TX]) fail("HOST_TX interrupt status not set after an injection");
    if (vif.irq !== 1'b1) fail("irq low with HOST_TX enabled and set");
    wr(ICN_REG_IRQ_STATUS, 32'h10);
    rd(ICN_REG_IRQ_STATUS, value);
    if (value[ICN_IRQ_HOST_TX]) fail("HOST_TX interrupt status not cleared by writing 1");

    // Tagged injection of odd length is not edited on an untagged port
    f = make_frame(mac_of(2), mac_of(HOST_PORT), 97, 1, 7, 0, 16'h88B5, gen);
    g = f;
    repeat (4) void'(g.pop_back());
    expect_on(15'h0004, f);
    host_inject(g, 15'h0004, 7, err);
    if (err) fail("host injection refused");

    // CTRL while busy and surplus data words are refused
    f = make_frame(mac_of(3), mac_of(HOST_PORT), 80, -1, 0, 0, 16'h88B5, gen);
    g = f;
    repeat (4) void'(g.pop_back());
    do rd(host_reg(ICN_REG_HOST_TX_STATUS), value); while (value[0]);
    apb.write(host_reg(ICN_REG_HOST_TX_CTRL), {12'd76, 1'b0, 3'd0, 1'b0, 15'h0008}, err);
    if (err) fail("host TX_CTRL refused while idle");
    rd(host_reg(ICN_REG_HOST_TX_STATUS), value);
    if (!value[0]) fail("HOST_TX_STATUS not busy while a frame is being written");
    apb.write(host_reg(ICN_REG_HOST_TX_CTRL), {12'd76, 1'b0, 3'd0, 1'b0, 15'h0010}, err);
    if (!err) fail("host TX_CTRL accepted while busy");
    for (int i = 0; i < 19; i++)
      wr(host_reg(ICN_REG_HOST_TX_DATA), {g[4*i+3], g[4*i+2], g[4*i+1], g[4*i]});
    tb_model::expect_frame(3, f);
    apb.write(host_reg(ICN_REG_HOST_TX_DATA), 32'hDEAD_BEEF, err);
    if (!err) fail("surplus HOST_TX_DATA word accepted");

    // Extraction of a trapped frame, read one word past its end
    host_poll = 0;
    f = make_frame(TRAP_DA, mac_of(4), 64, -1, 0, 0, 16'h88CC, gen);
    tb_model::expect_frame(HOST_PORT, f);
    send_and_settle(4, f);
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[ICN_IRQ_HOST_RX]) fail("HOST_RX interrupt status not set for a ready frame");
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (!value[0] || value[14:4] != 64 || value[19:16] != 4)
      fail($sformatf("HOST_RX_STATUS %08x, expected a 64-byte frame from port 4", value));
    g.delete();
    for (int i = 0; i < 16; i++) begin
      rd(host_reg(ICN_REG_HOST_RX_DATA), value);
      for (int b = 0; b < 4; b++) g.push_back(value[8*b +: 8]);
    end
    rd(host_reg(ICN_REG_HOST_RX_DATA), value);
    if (value != 0) fail($sformatf("HOST_RX_DATA past the end reads %08x", value));
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
    tb_model::host_rx(g, 4);
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS reads %08x with no frame ready", value));
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS reads %08x after a pop with no frame ready", value));

    // Broadcasts once the host is a member of VID 1
    vlan_set(1, 15'h7FFF, 15'h7FFF, 1);
    for (int i = 0; i < 3; i++) begin
      f = make_frame(BROADCAST, mac_of(5 + i), 64 + 30 * i, -1, 0, 0, 16'h0806, gen);
      expect_on(all_lines_but(5 + i) | 15'h4000, f);
      send(5 + i, f);
    end
    wait_sent();
    #10000;
    host_extract();
    host_poll = 1;
    drain(3000.0, 100.0);
  endtask

  // Waits for a frame in the extraction buffer and checks its status word
  task host_wait_ready(int length, int ingress, output bit ready);
    logic [31:0] value;
    ready = 0;
    for (int polls = 0; polls < 1000 && !ready; polls++) begin
      rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
      ready = value[0];
    end
    if (!ready) fail($sformatf("no frame ready for extraction, expected %0d bytes from port %0d", length, ingress));
    else if (value[14:4] != length || value[19:16] != ingress)
      fail($sformatf("HOST_RX_STATUS %08x, expected %0d bytes from port %0d", value, length, ingress));
  endtask

  // Reads words of the current frame and compares them with the frame that was sent
  task host_read_words(octets_t frame, int words);
    logic [31:0] value;
    for (int i = 0; i < words; i++) begin
      logic [31:0] want = 0;
      rd(host_reg(ICN_REG_HOST_RX_DATA), value);
      for (int b = 0; b < 4; b++) if (4 * i + b < frame.size()) want[8*b +: 8] = frame[4*i + b];
      if (value != want) fail($sformatf("HOST_RX_DATA word %0d of a %0d-byte frame reads %08x, expected %08x",
                                        i, frame.size(), value, want));
    end
  endtask

  // HOST_RX_POP in the middle of a frame discards its rest, and the next frame is ready whole
  task test_host_pop();
    octets_t frames[4];
    logic [31:0] value;
    bit ready;
    power_on();
    for (int p = 0; p < NUM_PORTS; p++) tb_model::strict[p] = 1;

    for (int i = 0; i < 3; i++) begin
      frames[i] = make_frame(TRAP_DA, mac_of(i), 64 + 37 * i, -1, 0, 0, 16'h88CC, gen);
      tb_model::expect_frame(HOST_PORT, frames[i]);
      send_and_settle(i, frames[i]);
    end

    // The model has no pop, so a popped frame is reported to it whole once its words matched
    host_wait_ready(64, 0, ready);
    host_read_words(frames[0], 5);
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
    tb_model::host_rx(frames[0], 0);

    host_wait_ready(101, 1, ready);
    if (ready) begin
      host_read_words(frames[1], 26);
      rd(host_reg(ICN_REG_HOST_RX_DATA), value);
      if (value != 0) fail($sformatf("HOST_RX_DATA past the end reads %08x", value));
      tb_model::host_rx(frames[1], 1);
    end
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);

    // Pop after one word, then pops with nothing ready are ignored
    host_wait_ready(138, 2, ready);
    host_read_words(frames[2], 1);
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
    tb_model::host_rx(frames[2], 2);
    #2000;
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS reads %08x with no frame queued", value));
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS reads %08x after pops with no frame", value));

    // The next frame is untouched by the ignored pops
    frames[3] = make_frame(TRAP_DA, mac_of(3), 77, -1, 0, 0, 16'h88CC, gen);
    tb_model::expect_frame(HOST_PORT, frames[3]);
    send_and_settle(3, frames[3]);
    host_wait_ready(77, 3, ready);
    if (ready) begin
      host_read_words(frames[3], 20);
      tb_model::host_rx(frames[3], 3);
    end
    wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
    rd(host_reg(ICN_REG_HOST_RX_STATUS), value);
    if (value != 0) fail($sformatf("HOST_RX_STATUS reads %08x after the last frame", value));
  endtask

  // Every line port at line rate into a partner of its own speed, with host injections on top
  function int partner_of(int port);
    return port < NUM_SPUR ? port ^ 1 : 25 - port;
  endfunction

  function octets_t numbered_frame(int port, int length, int number);
    octets_t f = make_frame(mac_of(partner_of(port)), mac_of(port), length, -1, 0, 0, 16'h88B5, gen);
    repeat (4) void'(f.pop_back());
    f[14] = 8'(number >> 8);
    f[15] = 8'(number);
    append_fcs(f);
    return f;
  endfunction

  int line_frames[NUM_PORTS];
  longint line_octets[NUM_PORTS];

  // Spurs send 64, 64, 1522, 64, 64, 1522, 64, 64, odd spurs with the long frames one place
  // later, and end on short frames so that the drain is short.
  task line_rate_spur(int port, output real busy_ns);
    busy_ns = 0;
    for (int i = 0; i < 8; i++) begin
      int length = i == 2 + port % 2 || i == 5 ? 1522 : 64;
      octets_t f = numbered_frame(port, length, i);
      tb_model::expect_frame(partner_of(port), f);
      send(port, f);
      line_frames[port]++;
      line_octets[port] += length;
      busy_ns += real'(length + 20) * 800.0;
    end
  endtask

  // Trunks send one 1522-byte frame in every eight for as long as the spurs are busy
  task line_rate_trunk(int port, real busy_ns);
    port_agent ag = agent(port);
    real elapsed = 0;
    for (int n = 0; elapsed < busy_ns; n++) begin
      int length = n % 8 == 3 ? 1522 : 64;
      send(port, numbered_frame(port, length, n));
      line_frames[port]++;
      line_octets[port] += length;
      elapsed += real'(length + 20) * 8.0;
      while (ag.queued > 3) #200;
    end
  endtask

  task line_rate_host(output int frames[NUM_PORTS], output longint octets[NUM_PORTS]);
    int targets[4] = '{1, 4, 7, 10};
    int classes[4] = '{7, 3, 0, 5};
    foreach (targets[i]) begin
      octets_t f, g;
      bit err;
      #300000;
      f = make_frame(mac_of(targets[i], 1), mac_of(HOST_PORT), 64 + 19 * i, -1, 0, 0, 16'h88B5, gen);
      g = f;
      repeat (4) void'(g.pop_back());
      tb_model::expect_frame(targets[i], f);
      host_inject(g, 15'(1) << targets[i], classes[i], err);
      if (err) fail($sformatf("host injection to port %0d refused", targets[i]));
      frames[targets[i]]++;
      octets[targets[i]] += f.size();
    end
  endtask

  task test_line_rate();
    int first[NUM_PORTS];
    int host_frames_to[NUM_PORTS];
    longint host_octets_to[NUM_PORTS];
    real busy_ns, spur_ns;
    logic [31:0] value;
    power_on();
    for (int p = 0; p < NUM_PORTS - 1; p++) fdb_static(mac_of(p), 1, 15'(1) << p);
    for (int p = 0; p < NUM_SPUR; p++) tb_model::strict[p] = 1;
    host_poll = 1;
    for (int p = 0; p < NUM_PORTS; p++) first[p] = agent(p).egress.size();

    // All lines start together
    busy_ns = 0;
    for (int p = 0; p < NUM_SPUR; p++) begin
      line_rate_spur(p, spur_ns);
      if (spur_ns > busy_ns) busy_ns = spur_ns;
    end
    fork
      line_rate_trunk(12, busy_ns);
      line_rate_trunk(13, busy_ns);
      line_rate_host(host_frames_to, host_octets_to);
    join
    note($sformatf("line rate: %0d frames per spur, %0d and %0d per trunk, %0.0f us of traffic",
                   line_frames[0], line_frames[12], line_frames[13], busy_ns / 1000.0));
    drain(3000.0, 200.0);

    // Trunk copies arrive whole and in order
    for (int t = 12; t <= 13; t++) begin
      int count = agent(t).egress.size() - first[t];
      if (count != line_frames[partner_of(t)])
        fail($sformatf("trunk %0d sent %0d frames, its partner received %0d", t, count, line_frames[partner_of(t)]));
      for (int i = 0; i < count; i++) begin
        octets_t d = agent(t).egress[first[t] + i].data;
        if (d.size() < 64 || {d[14], d[15]} != 16'(i)) begin
          fail($sformatf("trunk %0d frame %0d out of order or cut, %0d bytes", t, i, d.size()));
          break;
        end
      end
    end

    // Counters: every frame in and out, and no drop of any reason
    for (int p = 0; p < NUM_PORTS - 1; p++) begin
      int q = partner_of(p);
      expect_counter(p, ICN_MIB_RX_FRAMES, line_frames[p]);
      expect_counter(p, ICN_MIB_RX_OCTETS_LO, int'(line_octets[p]));
      expect_counter(p, ICN_MIB_TX_FRAMES, line_frames[q] + host_frames_to[p]);
      expect_counter(p, ICN_MIB_TX_OCTETS_LO, int'(line_octets[q] + host_octets_to[p]));
      if (agent(p).egress.size() - first[p] != line_frames[q] + host_frames_to[p])
        fail($sformatf("port %0d sent %0d frames, expected %0d", p, agent(p).egress.size() - first[p],
                       line_frames[q] + host_frames_to[p]));
    end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int r = 1; r < ICN_RSN_COUNT; r++) begin
        read_counter(p, ICN_MIB_DROP_BASE + r, value);
        if (value != 0) fail($sformatf("port %0d counted %0d drops of reason %0d at line rate", p, value, r));
      end
  endtask
