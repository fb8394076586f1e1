// Frame preemption tests of tb_env

  localparam int EXPRESS_PCP = 7;
  localparam logic [7:0] PREEMPT_CLASSES = 8'h7F;

  // Destination of frames meant for port p
  function logic [47:0] sink_of(int port);
    return {8'h02, 8'h00, 8'h5E, 8'h30, 8'(port), 8'h00};
  endfunction

  function logic [31:0] mm_ctrl(bit enable, bit disable_verify, int add_frag_size = 0, int verify_ms = 10,
                                int verify_limit = 3);
    return {12'd0, 4'(verify_limit), 1'b0, 7'(verify_ms), 4'd0, 2'(add_frag_size), disable_verify, enable};
  endfunction

  // Both ends of one link: the switch's merge sublayer and the partner's, preemptable classes
  // 0 to 6 and express class 7
  task mm_link(int port, int add_frag_size = 0, bit verify = 1, int verify_ms = 10, int verify_limit = 3,
               int partner_frag_size = 0);
    port_agent ag = agent(port);
    ag.mm_enable = 1;
    ag.mm_active = 1;
    ag.mm_frag_size = partner_frag_size;
    ag.dut_frag_size = add_frag_size;
    tb_mm::port_of(port).dut_enable = 1;
    mm_counters_checked = 1;
    wr(port_reg(port, ICN_REG_PORT_PREEMPT), {24'd0, PREEMPT_CLASSES});
    wr(port_reg(port, ICN_REG_PORT_MM_CTRL), mm_ctrl(1, !verify, add_frag_size, verify_ms, verify_limit));
  endtask

  task mm_status(int port, output logic [31:0] status);
    rd(port_reg(port, ICN_REG_PORT_MM_STATUS), status);
  endtask

  // The status is read only once the partner has seen a verify after verifies_before, because
  // the model learns of the switch's verify when its mPacket has ended
  task mm_wait_active(int port, real max_us = 3000.0, int verifies_before = 0);
    logic [31:0] status;
    realtime deadline = $realtime + max_us * 1000.0;
    while (agent(port).verifies_seen <= verifies_before && $realtime < deadline) #2000;
    forever begin
      mm_status(port, status);
      if (status[3]) break;
      if ($realtime > deadline) begin
        fail($sformatf("port %0d: preemption not active %0.0f us after enable, PORT_MM_STATUS %08x", port, max_us,
                       status));
        break;
      end
      #5000;
    end
  endtask

  function real byte_ns(int port);
    port_agent ag = agent(port);
    return (port < NUM_SPUR ? 800.0 : 8.0) * (1.0 + ag.tx_ppm * 1.0e-6);
  endfunction

  function line_item express_item(logic [47:0] da, logic [47:0] sa, int length);
    line_item item = item_of(make_frame(da, sa, length, 1, EXPRESS_PCP, 0, 16'h88B5, gen));
    item.mm = MM_EXPRESS;
    return item;
  endfunction

  function line_item preempt_item(logic [47:0] da, logic [47:0] sa, int length, int cuts[$] = '{});
    line_item item = item_of(make_frame(da, sa, length, -1, 0, 0, 16'h88B5, gen));
    item.mm = MM_PREEMPT;
    item.cuts = cuts;
    return item;
  endfunction

  // The express copy of a frame on an egress port, found by its source address
  function egress_record egress_by_sa(int port, logic [47:0] sa);
    port_agent ag = agent(port);
    foreach (ag.egress[i]) begin
      octets_t d = ag.egress[i].data;
      if (d.size() >= 12 && {d[6], d[7], d[8], d[9], d[10], d[11]} == sa) return ag.egress[i];
    end
    return null;
  endfunction

  task wait_item_or(line_item item, real max_us);
    realtime deadline = $realtime + max_us * 1000.0;
    while (!item.done && $realtime < deadline) #200;
    if (!item.done) fail($sformatf("stimulus not sent within %0.0f us", max_us));
  endtask

  // Counters of one port as the test expects them, read once
  task expect_mm(int port, int ass_error, int smd_error, int ass_ok, int frag_rx, int reassembly);
    expect_counter(port, ICN_MIB_MM_ASS_ERROR, ass_error);
    expect_counter(port, ICN_MIB_MM_SMD_ERROR, smd_error);
    expect_counter(port, ICN_MIB_MM_ASS_OK, ass_ok);
    expect_counter(port, ICN_MIB_MM_FRAG_RX, frag_rx);
    expect_counter(port, ICN_MIB_DROP_BASE + ICN_RSN_REASSEMBLY, reassembly);
  endtask

  // ------------------------------------------------------------------------------------------
  // Blocking: how long an express frame waits for the wire behind preemptable traffic

  realtime blocking_worst[NUM_PORTS];

  // Delay from an express frame's first preamble symbol on its ingress line to its request at
  // the egress MAC. Each frame cut at a random phase bounds it to one byte time, and the
  // bounds of all such frames are intersected.
  real request_lo = -1.0e9;
  real request_hi = 1.0e9;
  real request_delay_ns;

  // Express frame started on source port src so that its request reaches the egress port in
  // the middle of the byte before boundary, or lead_ns earlier
  task express_at(int src, int dst, int index, realtime boundary, real lead_ns, output line_item item);
    realtime at = boundary - lead_ns - byte_ns(dst) / 2.0 - request_delay_ns;
    item = express_item(sink_of(dst), mac_of(src, 100 + index), 64);
    if (at < $realtime + 200.0) fail($sformatf("test set-up: express %0d aimed %0.0f ns too early", index,
                                               $realtime + 200.0 - at));
    item.start_at = at;
    send_item(src, item);
  endtask

  function void bound_request(int dst, realtime t_cut, line_item item);
    real hi = real'(t_cut - item.t_start);
    real lo = hi - byte_ns(dst);
    if (lo > request_lo) request_lo = lo;
    if (hi < request_hi) request_hi = hi;
    if (request_lo <= request_hi) request_delay_ns = (request_lo + request_hi) / 2.0;
    else begin
      note($sformatf("request delay bounds crossed (%0.0f, %0.0f), restarting from this frame", request_lo, request_hi));
      request_lo = lo;
      request_hi = hi;
      request_delay_ns = (lo + hi) / 2.0;
    end
  endfunction

  // Waits for egress port p to start its next burst; returns the first symbol's time
  task next_burst(int port, output realtime t_first);
    int seen = agent(port).tx_starts;
    while (agent(port).tx_starts == seen) #100;
    t_first = agent(port).tx_first;
  endtask

  // Blocking of one express frame on its egress port, from its last ingress byte to its SMD
  task score_express(int dst, line_item item, string phase, output real blocking_ns);
    egress_record rec;
    // An aimed frame may be sent well after the call, so the wait runs from its own start
    realtime deadline = (item.start_at > $realtime ? item.start_at : $realtime) + 400000.0;
    logic [47:0] sa = {item.data[6], item.data[7], item.data[8], item.data[9], item.data[10], item.data[11]};
    blocking_ns = -1;
    do begin
      rec = egress_by_sa(dst, sa);
      if (rec == null) #1000;
    end while (rec == null && $realtime < deadline);
    if (rec == null) begin
      fail($sformatf("port %0d: express frame of phase %s never sent", dst, phase));
      return;
    end
    blocking_ns = rec.t_smd - item.t_last;
    if (blocking_ns > blocking_worst[dst]) blocking_worst[dst] = blocking_ns;
    note($sformatf("port %0d: express frame, phase %s, blocking %0.0f ns", dst, phase, blocking_ns));
  endtask

  // The last fragment of egress port p that ended before time t, and the byte boundary it was cut at
  function tb_mm::fragment_record fragment_before(int port, realtime t);
    tb_mm::mm_port mp = tb_mm::port_of(port);
    for (int i = mp.log.size() - 1; i >= 0; i--)
      if (mp.log[i].kind != tb_mm::PK_EXPRESS && mp.log[i].t_end <= t) return mp.log[i];
    return null;
  endfunction

  function realtime cut_time(int port, tb_mm::fragment_record f);
    int head = f.kind == tb_mm::PK_CONT ? 2 : 1;
    return f.t_smd + real'(head + f.count) * byte_ns(port);
  endfunction

  // One express frame at a random time while a preemptable fragment is long enough to cut: its
  // cut bounds the request delay
  task random_express(int src, int dst, int index, realtime t_first, int offset, int count);
    line_item item;
    realtime boundary = t_first + real'(8 + offset + gen.range(80, count - 80)) * byte_ns(dst);
    real blocking;
    tb_mm::fragment_record f;
    express_at(src, dst, index, boundary, real'(gen.range(-400, 400)), item);
    score_express(dst, item, "random", blocking);
    f = fragment_before(dst, $realtime);
    if (f != null && !f.final_fragment && f.count > tb_mm::min_fragment(agent(dst).dut_frag_size) + 2) begin
      realtime t_cut = cut_time(dst, f);
      bound_request(dst, t_cut, item);
      note($sformatf("port %0d: cut at byte %0d, %0.0f ns from the aimed boundary; request delay %0.0f to %0.0f ns",
                     dst, f.offset + f.count, real'(t_cut - boundary), request_lo, request_hi));
    end
  endtask

  // First estimate of the request delay from an express frame to the idle port
  task idle_express(int src, int dst);
    line_item item = express_item(sink_of(dst), mac_of(src, 99), 64);
    real blocking;
    send_item(src, item);
    score_express(dst, item, "idle", blocking);
    request_delay_ns = real'(agent(dst).egress[agent(dst).egress.size() - 1].t_smd - item.t_start) -
                       7.5 * byte_ns(dst);
    note($sformatf("port %0d: idle express latency %0.0f ns", dst, blocking));
    blocking_worst[dst] = 0;
  endtask

  // Frame bytes already sent of the preemptable frame open on an egress port
  function int sent_of_open(int port);
    tb_mm::mm_port mp = tb_mm::port_of(port);
    return mp.mon_open ? mp.mon_acc.size() : 0;
  endfunction

  // The request delay bounds of the cuts so far place an express frame's request between two
  // instants. The request hit the last nibble of the frame before it when both fall inside that
  // nibble, that is within half a byte before the frame's end boundary. A final fragment's count
  // includes its CRC, so cut_time gives that boundary.
  function void note_last_nibble(int port, line_item item, tb_mm::fragment_record f);
    realtime boundary = cut_time(port, f);
    realtime earliest = item.t_start + request_lo;
    realtime latest = item.t_start + request_hi;
    if (earliest >= boundary - byte_ns(port) / 2.0 && latest <= boundary)
      note($sformatf("cover: port %0d request %0.0f to %0.0f ns before the end of the frame, on its last nibble",
                     port, real'(boundary - latest), real'(boundary - earliest)));
    else
      note($sformatf("port %0d: request %0.0f to %0.0f ns before the end of the frame, not bounded to its last nibble",
                     port, real'(boundary - latest), real'(boundary - earliest)));
  endfunction

  task test_blocking();
    int spur_lengths[5] = '{1522, 1522, 600, 300, 200};
    line_item item;
    realtime t_first, t_cont;
    real blocking;
    egress_record rec;
    tb_mm::fragment_record f;
    int spur = 0;
    int trunk = 13;
    power_on();
    fdb_static(sink_of(spur), 1, 15'(1 << spur));
    fdb_static(sink_of(trunk), 1, 15'(1 << trunk));
    mm_link(spur);
    mm_link(trunk);
    mm_wait_active(spur);
    mm_wait_active(trunk);

    idle_express(13, spur);

    // Saturating preemptable traffic queued at once from trunk 12: two maximum-length frames,
    // then shorter ones for the phases near a frame's start and end
    foreach (spur_lengths[i]) begin
      item = preempt_item(sink_of(spur), mac_of(12, i), spur_lengths[i]);
      item.mm = MM_PLAIN;
      send_item(12, item);
    end

    // Frame 1: random phases from trunk 13, which bound the request delay, then a cut that
    // leaves 123 bytes and a request as that continuation starts
    next_burst(spur, t_first);
    for (int i = 0; i < 4; i++) random_express(13, spur, i, $realtime + 20000.0 - 8.0 * byte_ns(spur), 0, 240);
    next_burst(spur, t_cont);
    express_at(13, spur, 20, t_cont + real'(8 + 1522 - 123 - sent_of_open(spur)) * byte_ns(spur), 0.0, item);
    score_express(spur, item, "cut for 123 left", blocking);
    next_burst(spur, t_cont);
    express_at(13, spur, 21, t_cont + 12.0 * byte_ns(spur), 0.0, item);
    score_express(spur, item, "continuation of 123 bytes", blocking);
    f = fragment_before(spur, $realtime);
    if (f == null || f.kind != tb_mm::PK_CONT) fail("phase 123 left: no continuation before the express frame");
    else if (f.count != 123) note($sformatf("phase 123 left: the continuation carried %0d bytes of frame", f.count));
    else note("cover: continuation of 123 bytes with an express request at its start");

    // Frame 2: random phases from spur 1
    wait_frame_start(spur, t_first);
    for (int i = 0; i < 2; i++) begin
      line_item from_spur = express_item(sink_of(spur), mac_of(1, 110 + i), 64);
      #(real'(gen.range(30000, 250000)));
      send_item(1, from_spur);
      score_express(spur, from_spur, "random spur", blocking);
    end

    // Frame 3: requests one nibble before the minimum fragment, in the start fragment and in a
    // continuation
    wait_frame_start(spur, t_first);
    express_at(13, spur, 22, t_first + real'(8 + 60) * byte_ns(spur), byte_ns(spur) / 4.0, item);
    score_express(spur, item, "nibble before minimum, start fragment", blocking);
    check_min_cut(spur, 0, 60);
    next_burst(spur, t_cont);
    express_at(13, spur, 23, t_cont + real'(8 + 60) * byte_ns(spur), byte_ns(spur) / 4.0, item);
    score_express(spur, item, "nibble before minimum, continuation", blocking);
    check_min_cut(spur, 1, 60);

    // Frame 4: a request on the last nibble of the frame
    wait_frame_start(spur, t_first);
    express_at(13, spur, 24, t_first + real'(8 + spur_lengths[3]) * byte_ns(spur), -byte_ns(spur) / 4.0, item);
    score_express(spur, item, "last nibble of a frame", blocking);
    f = fragment_before(spur, $realtime);
    if (f == null || !f.final_fragment || f.offset != 0)
      fail("phase last nibble: the frame before the express frame was preempted");
    else note_last_nibble(spur, item, f);

    // Trunk egress: back-to-back preemptable frames from trunk 12, express frames from spurs
    wait_sent(12000.0);
    blocking_worst[trunk] = 0;
    for (int i = 0; i < 30; i++) begin
      item = preempt_item(sink_of(trunk), mac_of(12, 20 + i), 1522);
      item.mm = MM_PLAIN;
      send_item(12, item);
    end
    next_burst(trunk, t_first);
    fork
      for (int i = 0; i < 3; i++) begin
        line_item e = express_item(sink_of(trunk), mac_of(2, 120 + i), 64);
        #(real'(gen.range(20000, 60000)));
        send_item(2, e);
        score_express(trunk, e, "spur to trunk", blocking);
      end
      for (int i = 0; i < 3; i++) begin
        line_item e = express_item(sink_of(trunk), mac_of(3, 130 + i), 64 + 4 * gen.range(0, 20));
        #(real'(gen.range(10000, 70000)));
        send_item(3, e);
        score_express(trunk, e, "spur to trunk", blocking);
      end
    join

    drain(6000.0, 200.0);
    $display("blocking_spur_ns %0.0f", blocking_worst[spur]);
    $display("blocking_trunk_ns %0.0f", blocking_worst[trunk]);
    if (blocking_worst[spur] > 125000.0)
      fail($sformatf("express blocking on a spur %0.0f ns, above 125 us at addFragSize 0", blocking_worst[spur]));
    if (tb_mm::port_of(spur).preempted < 3) fail($sformatf("only %0d frames preempted on spur %0d",
                                                          tb_mm::port_of(spur).preempted, spur));
    if (tb_mm::port_of(trunk).preempted == 0) fail("no frame preempted on the trunk");
    check_overruns();
  endtask

  // Waits for the next preemptable frame's start fragment on a spur
  task wait_frame_start(int port, output realtime t_first);
    tb_mm::mm_port mp = tb_mm::port_of(port);
    while (mp.mon_open) #1000;
    next_burst(port, t_first);
  endtask

  // The fragment'th mPacket of the last frame must have been cut at exactly count data bytes
  task check_min_cut(int port, int fragment, int count);
    tb_mm::mm_port mp = tb_mm::port_of(port);
    tb_mm::fragment_record f = fragment_before(port, $realtime);
    if (f == null || f.kind != (fragment == 0 ? tb_mm::PK_START : tb_mm::PK_CONT))
      fail($sformatf("port %0d: no fragment %0d before the express frame", port, fragment));
    else if (f.count != count)
      fail($sformatf("port %0d: request one nibble before the minimum fragment cut at %0d bytes, expected %0d",
                     port, f.count, count));
    else note($sformatf("cover: port %0d fragment %0d cut at the minimum fragment", port, fragment));
  endtask

  // ------------------------------------------------------------------------------------------
  // Random preemptable and express traffic both ways on every line port

  task random_source(int port, int frames, int max_length);
    for (int i = 0; i < frames; i++) begin
      int dst;
      line_item item;
      // Half of a trunk's frames go to the other trunk, so that trunks see express frames
      // arrive during long preemptable frames on egress
      if (port >= NUM_SPUR && gen.chance(50)) dst = port == NUM_SPUR ? NUM_SPUR + 1 : NUM_SPUR;
      else do dst = gen.range(0, NUM_SPUR + NUM_TRUNK - 1); while (dst == port || !port_present(dst));
      // Spur egress is slow, so long frames go to the trunks
      if (gen.chance(40)) begin
        item = express_item(sink_of(dst), mac_of(port, i), gen.range(64, dst < NUM_SPUR ? 128 : 400));
      end else begin
        item = preempt_item(sink_of(dst), mac_of(port, i), gen.range(64, dst < NUM_SPUR ? max_length : 1522));
        if (gen.chance(60)) tb_mm::plan_cuts(item, agent(port).mm_frag_size, gen);
      end
      send_item(port, item);
      while (agent(port).queued > 2) #2000;
      #(real'(gen.range(0, 40)) * byte_ns(port) * 10.0);
    end
  endtask

  // The random traffic is split over preempt_random_1 to _3, each on its own seed with every
  // port linked and verified. A spur source sends three frames per part and a trunk source 30,
  // because a long frame holds a spur for 1.2 ms and each part must fit the CI time.
  localparam int RANDOM_PARTS = 3;
  localparam int RANDOM_SPUR_FRAMES = 3;
  localparam int RANDOM_TRUNK_FRAMES = 30;

  task test_preempt_random();
    int verifiers[2] = '{3, 12};
    int part = test_name.substr(test_name.len() - 1, test_name.len() - 1).atoi();
    if (part < 1 || part > RANDOM_PARTS) begin
      fail($sformatf("test %s: part must be 1 to %0d", test_name, RANDOM_PARTS));
      return;
    end
    gen = new(seed * 1000 + 600 + part);
    note($sformatf("random part %0d of %0d", part, RANDOM_PARTS));
    power_on();
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
      if (!port_present(p)) continue;
      fdb_static(sink_of(p), 1, 15'(1 << p));
      mm_link(p, gen.range(0, 1), 1, 10, 3, gen.range(0, 3));
    end
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) if (port_present(p)) mm_wait_active(p);
    foreach (verifiers[i]) agent(verifiers[i]).verify_req = 1;

    // The outer fork keeps wait fork away from the host poller, which never ends
    fork
      begin
        for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
          automatic int port = p;
          if (!port_present(p)) continue;
          fork random_source(port, port < NUM_SPUR ? RANDOM_SPUR_FRAMES : RANDOM_TRUNK_FRAMES, 300); join_none
        end
        wait fork;
      end
    join
    drain(12000.0, 300.0);

    foreach (verifiers[i])
      if (agent(verifiers[i]).responds_seen != 1)
        fail($sformatf("port %0d: %0d responds to the partner's verify", verifiers[i], agent(verifiers[i]).responds_seen));
    // The part must have split frames both ways, on spurs and on trunks
    begin
      int egress_cut[2] = '{0, 0};
      int ingress_joined[2] = '{0, 0};
      logic [31:0] value;
      for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
        if (!port_present(p)) continue;
        read_counter(p, ICN_MIB_MM_ASS_OK, value);
        egress_cut[p >= NUM_SPUR] += tb_mm::port_of(p).preempted;
        ingress_joined[p >= NUM_SPUR] += int'(value);
        note($sformatf("port %0d: %0d frames preempted on egress, %0d reassembled by the switch", p,
                       tb_mm::port_of(p).preempted, value));
      end
      foreach (egress_cut[kind])
        if (egress_cut[kind] == 0 || ingress_joined[kind] == 0)
          fail($sformatf("%s: %0d frames preempted on egress and %0d reassembled on ingress, each must be at least 1",
                         kind ? "trunks" : "spurs", egress_cut[kind], ingress_joined[kind]));
    end
    check_overruns();
  endtask

  // ------------------------------------------------------------------------------------------
  // Reassembly errors on a spur and a trunk

  // Three fragments of 60, 70 and 70 bytes
  function line_item three_fragments(int port, int index);
    return preempt_item(sink_of(13), mac_of(port, index), 200, '{60, 130});
  endfunction

  task send_expected(int port, line_item item);
    tb_model::expect_frame(13, item.data);
    send_item(port, item);
    wait_item_or(item, 3000.0);
  endtask

  task send_refused(int port, line_item item);
    send_item(port, item);
    wait_item_or(item, 3000.0);
  endtask

  // A raw mPacket slipped in between two fragments of a frame on the line
  task between_fragments(int port, line_item frame, octets_t raw, int preamble);
    line_item extra = new();
    extra.mm = MM_RAW;
    extra.no_sfd = 1;
    extra.preamble = preamble;
    extra.data = raw;
    tb_model::expect_frame(13, frame.data);
    send_item(port, frame);
    wait_rx_start(port);
    send_item(port, extra);
    wait_item_or(frame, 3000.0);
  endtask

  task error_cases(int port);
    line_item item;
    octets_t raw;
    int base = port * 10;
    real settle_ns = port < NUM_SPUR ? 40000.0 : 10000.0;
    logic [31:0] value;

    // Lost middle fragment: the last one is refused on its count
    item = three_fragments(port, base + 0);
    item.drop_frag = '{1};
    send_refused(port, item);
    send_expected(port, three_fragments(port, base + 1));
    #(settle_ns);
    expect_mm(port, 1, 0, 1, 3, 1);

    // Fragment count repeated, then counts swapped
    item = three_fragments(port, base + 2);
    item.frag_code[2] = 0;
    send_refused(port, item);
    item = three_fragments(port, base + 3);
    item.frag_code[1] = 1;
    item.frag_code[2] = 0;
    send_refused(port, item);
    send_expected(port, three_fragments(port, base + 4));
    #(settle_ns);
    expect_mm(port, 3, 1, 2, 9, 3);

    // Bad mCRC: the start fragment is taken as the whole frame and fails its FCS
    item = three_fragments(port, base + 5);
    item.bad_crc = '{0};
    send_refused(port, item);
    send_expected(port, three_fragments(port, base + 6));
    #(settle_ns);
    expect_mm(port, 3, 3, 3, 13, 3);
    expect_drop(port, ICN_RSN_FCS, 1);

    // Unknown SMD and a bad fragment count byte between two fragments: the frame survives
    raw = '{8'h33};
    for (int i = 0; i < 70; i++) raw.push_back(8'(i));
    between_fragments(port, preempt_item(sink_of(13), mac_of(port, base + 7), 200), raw, 7);
    raw = '{tb_mm::SMD_C[0], 8'h00};
    for (int i = 0; i < 70; i++) raw.push_back(8'(i));
    between_fragments(port, preempt_item(sink_of(13), mac_of(port, base + 8), 200), raw, 6);
    #(settle_ns);
    expect_mm(port, 3, 5, 5, 15, 3);

    // The final fragment lost and nothing preemptable after it: nothing is delivered until
    // the next SMD-S aborts the frame
    item = three_fragments(port, base + 9);
    item.drop_frag = '{2};
    send_refused(port, item);
    #(settle_ns * 3.0);
    expect_mm(port, 3, 5, 5, 16, 3);
    send_expected(port, three_fragments(port, base + 10));
    #(settle_ns);
    expect_mm(port, 4, 5, 6, 18, 4);

    // Final fragment of n and SMD-S of n+1 lost: n+1's continuation is refused on its frame
    // count, and n+2 is delivered
    item = three_fragments(port, base + 11);
    item.drop_frag = '{2};
    send_refused(port, item);
    item = preempt_item(sink_of(13), mac_of(port, base + 12), 140, '{70});
    item.drop_frag = '{0};
    send_refused(port, item);
    send_expected(port, three_fragments(port, base + 13));
    #(settle_ns);
    expect_mm(port, 5, 5, 7, 22, 5);

    // A start fragment while a frame is open aborts the open one
    item = three_fragments(port, base + 14);
    item.drop_frag = '{1, 2};
    send_refused(port, item);
    send_expected(port, three_fragments(port, base + 15));
    #(settle_ns);
    expect_mm(port, 6, 5, 8, 24, 6);
    read_counter(port, ICN_MIB_RX_FRAMES, value);
    if (value != 8) fail($sformatf("port %0d: RX_FRAMES %0d after the error cases, expected 8", port, value));
  endtask

  // Verify started while the other side sends a maximum-length preemptable frame
  task verify_during_frame(int port, int source);
    line_item item;
    logic [31:0] status;
    realtime t_verify;
    int verifies;

    // The switch sends, the partner verifies: the respond follows the frame
    realtime t_first;
    item = preempt_item(sink_of(port), mac_of(source, 90), 1522);
    item.mm = MM_PLAIN;
    send_item(source, item);
    next_burst(port, t_first);
    #(20.0 * byte_ns(port));
    agent(port).verify_req = 1;
    t_verify = $realtime;
    while (agent(port).responds_seen == 0 && $realtime - t_verify < 10.0e6) #2000;
    if (agent(port).responds_seen != 1) fail($sformatf("port %0d: no respond within the default verifyTime", port));
    else note($sformatf("port %0d: respond %0.0f us after the verify", port, ($realtime - t_verify) / 1000.0));

    // The partner sends, the switch starts verifying: the partner responds after its frame. The
    // enable comes just ahead of the frame's SMD-S so that the switch takes the frame in.
    wr(port_reg(port, ICN_REG_PORT_MM_CTRL), 32'd0);
    #20000;
    verifies = agent(port).verifies_seen;
    item = preempt_item(sink_of(13), mac_of(port, 91), 1522, '{});
    tb_model::expect_frame(13, item.data);
    wr(port_reg(port, ICN_REG_PORT_MM_CTRL), mm_ctrl(1, 0));
    if (port >= NUM_SPUR) #200;
    send_item(port, item);
    wait_rx_start(port);
    begin
      int seen = agent(port).verifies_seen;
      while (!item.done && agent(port).verifies_seen == seen) #(byte_ns(port) * 4.0);
      if (item.done) fail($sformatf("port %0d: the switch's verify came after the partner's frame", port));
    end
    mm_wait_active(port, 10000.0, verifies);
    mm_status(port, status);
    if (status[2:0] != 3) fail($sformatf("port %0d: verify status %0d after the respond, expected succeeded", port,
                                         status[2:0]));
  endtask

  task test_preempt_errors();
    power_on();
    fdb_static(sink_of(13), 1, 15'h2000);
    fdb_static(sink_of(3), 1, 15'h0008);
    fdb_static(sink_of(12), 1, 15'h1000);
    tb_model::strict[13] = 1;
    mm_link(2);
    mm_link(12);
    mm_link(3);
    mm_wait_active(2);
    mm_wait_active(12);
    mm_wait_active(3);
    fork
      error_cases(2);
      error_cases(12);
      verify_during_frame(3, 13);
    join
    verify_during_frame(12, 13);
    wait_expected(13, 5000.0);
    check_overruns();
  endtask

  // ------------------------------------------------------------------------------------------
  // Corners: request on the minimum-fragment nibble and on the last nibble, express during
  // verify, jabber in a fragment, verify failure

  task test_preempt_corners();
    power_on();
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) fdb_static(sink_of(p), 1, 15'(1 << p));
    wr(ICN_REG_IRQ_ENABLE, 32'h81);
    fork
      minimum_nibble_corners(0);
      begin
        express_during_verify(1);
        jabber_in_fragment(2);
      end
      verify_failure(3);
    join
    check_overruns();
  endtask

  // addFragSize 1: the minimum fragment is 124 bytes
  task minimum_nibble_corners(int spur);
    int lengths[4] = '{600, 600, 300, 200};
    line_item item;
    realtime t_first;
    real blocking;
    mm_link(spur, 1);
    mm_wait_active(spur);
    idle_express(13, spur);
    foreach (lengths[i]) begin
      item = preempt_item(sink_of(spur), mac_of(12, 40 + i), lengths[i]);
      item.mm = MM_PLAIN;
      send_item(12, item);
    end
    for (int f = 0; f < 2; f++) begin
      wait_frame_start(spur, t_first);
      random_express(13, spur, 40 + f, $realtime + 20000.0 - 8.0 * byte_ns(spur), 0, 300);
    end
    wait_frame_start(spur, t_first);
    express_at(13, spur, 42, t_first + real'(8 + 124) * byte_ns(spur), -byte_ns(spur) / 4.0, item);
    score_express(spur, item, "nibble reaching the minimum fragment", blocking);
    check_min_cut(spur, 0, 124);
    wait_frame_start(spur, t_first);
    express_at(13, spur, 43, t_first + real'(8 + lengths[3]) * byte_ns(spur), -byte_ns(spur) / 4.0, item);
    score_express(spur, item, "last nibble of a frame", blocking);
    begin
      tb_mm::fragment_record f = fragment_before(spur, $realtime);
      if (f == null || !f.final_fragment || f.offset != 0)
        fail("phase last nibble: the frame before the express frame was preempted");
      else note_last_nibble(spur, item, f);
    end
  endtask

  // The partner holds its respond behind a frame of its own, so the switch stays in verify
  task express_during_verify(int port);
    line_item item, express;
    logic [31:0] value;
    real blocking;
    item = preempt_item(sink_of(13), mac_of(port, 50), 600);
    tb_model::expect_frame(13, item.data);
    agent(port).mm_enable = 1;
    agent(port).mm_active = 1;
    tb_mm::port_of(port).dut_enable = 1;
    mm_counters_checked = 1;
    wr(port_reg(port, ICN_REG_PORT_PREEMPT), {24'd0, PREEMPT_CLASSES});
    send_item(port, item);
    wait_rx_start(port);
    wr(port_reg(port, ICN_REG_PORT_MM_CTRL), mm_ctrl(1, 0));
    begin
      line_item short_frame = preempt_item(sink_of(port), mac_of(12, 62), 119);
      short_frame.mm = MM_PLAIN;
      send_item(12, short_frame);
    end
    for (int i = 0; i < 2; i++) begin
      line_item long_frame = preempt_item(sink_of(port), mac_of(12, 60 + i), 300);
      long_frame.mm = MM_PLAIN;
      send_item(12, long_frame);
    end
    while (agent(port).verifies_seen == 0 && !item.done) #2000;
    #20000;
    mm_status(port, value);
    if (value[2:0] != 2 || item.done) fail($sformatf("port %0d: verify status %0d, expected verifying", port, value[2:0]));
    else note("cover: express frame arriving during verify");
    express = express_item(sink_of(port), mac_of(13, 51), 64);
    send_item(13, express);
    score_express(port, express, "during verify", blocking);
    if (blocking > 125000.0) fail($sformatf("express frame during verify blocked %0.0f ns", blocking));
    mm_wait_active(port, 5000.0);
    begin
      realtime deadline = $realtime + 3.0e6;
      while ((tb_mm::port_of(port).mon_open || egress_by_sa(port, mac_of(12, 61)) == null) && $realtime < deadline) #5000;
    end
    begin
      port_agent ag = agent(port);
      foreach (ag.egress[i])
        if (ag.egress[i].data.size() > 123 && ag.egress[i].t_start < ag.t_respond)
          fail($sformatf("port %0d: a preemptable frame of %0d bytes started during verify", port, ag.egress[i].data.size()));
    end
  endtask

  // Jabber cut-off in the middle of a 230-byte continuation
  task jabber_in_fragment(int port);
    line_item item;
    logic [31:0] value;
    wr(ICN_REG_JABBER_LIMIT, 32'd200);
    tb_mm::jabber_limit = 200;
    mm_link(port);
    mm_wait_active(port);
    item = preempt_item(sink_of(13), mac_of(port, 70), 400, '{100, 330});
    send_refused(port, item);
    rd(port_reg(port, ICN_REG_PORT_STATUS), value);
    if (!value[0]) fail($sformatf("port %0d: PORT_STATUS %08x after a jabber cut-off in a fragment", port, value));
    send_refused(port, preempt_item(sink_of(13), mac_of(port, 71), 160, '{80}));
    wr(port_reg(port, ICN_REG_PORT_REENABLE), 32'h1);
    tb_mm::port_of(port).rx_cut = 0;
    wr(ICN_REG_IRQ_STATUS, 32'h01);
    send_expected(port, preempt_item(sink_of(13), mac_of(port, 72), 160, '{80}));
    wr(ICN_REG_JABBER_LIMIT, 32'd2000);
    tb_mm::jabber_limit = 2000;
    #40000;
    expect_mm(port, 1, 0, 1, 2, 0);
    expect_drop(port, ICN_RSN_JABBER, 1);
    expect_counter(port, ICN_MIB_RX_CUTOFF, 1);
  endtask

  // No respond at verifyTime 1 ms and verifyLimit 1
  task verify_failure(int port);
    line_item item, express;
    logic [31:0] value;
    real blocking;
    int mpackets;
    agent(port).mm_enable = 1;
    agent(port).mm_respond = 0;
    tb_mm::port_of(port).verify_fails = 1;
    mm_counters_checked = 1;
    wr(port_reg(port, ICN_REG_PORT_PREEMPT), {24'd0, PREEMPT_CLASSES});
    wr(port_reg(port, ICN_REG_PORT_MM_CTRL), mm_ctrl(1, 0, 0, 1, 1));
    while (agent(port).verifies_seen == 0) #2000;
    #900000;
    mm_status(port, value);
    if (value[2:0] != 2) fail($sformatf("port %0d: verify status %0d 0.9 ms after the verify, expected verifying", port, value[2:0]));
    // the wait is counted on the 1 ms tick, so it may last up to verifyTime + 1 ms
    #1100000;
    mm_status(port, value);
    if (value[2:0] != 4 || value[3]) fail($sformatf("port %0d: PORT_MM_STATUS %08x 2 ms after the verify, expected failed", port, value));
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[ICN_IRQ_VERIFY_FAIL]) fail("VERIFY_FAIL interrupt status not set");
    core_cycles_wait(4);
    if (vif.irq !== 1'b1) fail("irq low with VERIFY_FAIL enabled and set");
    wr(ICN_REG_IRQ_STATUS, 32'h80);
    if (agent(port).verifies_seen != 1) fail($sformatf("port %0d: %0d verifies at verifyLimit 1", port, agent(port).verifies_seen));
    mpackets = tb_mm::port_of(port).mpackets;
    item = preempt_item(sink_of(port), mac_of(12, 80), 200);
    item.mm = MM_PLAIN;
    send_item(12, item);
    express = express_item(sink_of(port), mac_of(13, 81), 64);
    #20000;
    send_item(13, express);
    score_express(port, express, "after a failed verify", blocking);
    #200000;
    if (tb_mm::port_of(port).mpackets != mpackets) fail($sformatf("port %0d: mPackets sent after a failed verify", port));
  endtask

  // ------------------------------------------------------------------------------------------
  // Line resets in the middle of preemptable frames and fragments

  // Where a receive reset falls: in fragment 1, after fragment 0 before its end enters the
  // receive FIFO, or in the gap after fragment 0 once the fragment has left the port
  localparam int RESET_IN_FRAGMENT = 0;
  localparam int RESET_AT_END = 1;
  localparam int RESET_BETWEEN = 2;

  // Exact time rx_dv of a port last fell
  realtime rx_fall[NUM_PORTS];

  task watch_rx_fall(int port);
    while (rx_dv_of(port)) @(vif.mii_rx_dv or vif.gmii_rx_dv);
    rx_fall[port] = $realtime;
  endtask

  // Receive reset on a three-fragment frame, then an access and a frame right after
  task rx_reset_case(int port, int dest, int place, int index);
    line_item item, after;
    logic [31:0] status, resets_before, resets_after;
    realtime t_reset;
    bit spur = port < NUM_SPUR;
    item = preempt_item(sink_of(dest), mac_of(port, index), 200, '{60, 130});

    // The spur's reset between fragments starts 2 us after rx_dv falls and lasts 1 us, so fragment
    // 1 waits 20 byte times to start after the reset's 16 recovery clocks
    if (place != RESET_IN_FRAGMENT) item.ipg = spur ? 20 : 60;
    if (place == RESET_AT_END) read_counter(port, ICN_MIB_DROP_BASE + ICN_RSN_RX_RESET, resets_before);
    send_item(port, item);
    wait_rx_start(port);
    fork
      watch_rx_fall(port);
    join_none
    while (rx_dv_of(port)) #(spur ? 20.0 : 1.0);

    // rx_dv falls on a falling receive clock edge, so RESET_AT_END lands between the edge that
    // samples it low and the next one, where the end is written into the FIFO
    case (place)
      RESET_IN_FRAGMENT: begin
        wait_rx_start(port);
        #(spur ? 20000.0 : 200.0);
      end
      RESET_AT_END: #(spur ? 400.0 : 7.0);
      default: #(spur ? 2000.0 : 40.0);
    endcase
    t_reset = $realtime;
    line_reset_pulse(port, 0, spur ? 1000.0 : 40.0);
    mm_status(port, status);
    if (!status[3]) fail($sformatf("port %0d: PORT_MM_STATUS %08x after a receive reset", port, status));
    wait_item_or(item, 3000.0);
    after = preempt_item(sink_of(dest), mac_of(port, index + 1), 160, '{80});
    tb_model::expect_frame(dest, after.data);
    send_item(port, after);
    wait_expected(dest, 3000.0);

    // The PHY model drives rx_dv on a falling receive clock edge, so the edge that samples it
    // low comes half a period later and the next one a period after that
    if (place == RESET_AT_END) begin
      real period = (spur ? 400.0 : 8.0) * (1.0 + agent(port).rx_ppm * 1.0e-6);
      real after_fall = real'(t_reset - rx_fall[port]);
      read_counter(port, ICN_MIB_DROP_BASE + ICN_RSN_RX_RESET, resets_after);
      if (after_fall > period / 2.0 && after_fall < 1.5 * period && resets_after - resets_before == 1)
        note($sformatf("cover: port %0d receive reset %0.1f ns after rx_dv fell, before the next receive clock edge, counted as RX_RESET",
                       port, after_fall));
      else
        note($sformatf("port %0d: receive reset %0.1f ns after rx_dv fell, %0d RX_RESET drops", port, after_fall,
                       resets_after - resets_before));
    end
  endtask

  // Receive resets of all three places on one port, with the drop reasons of the aborted frames
  task rx_reset_cases(int port, int dest, int index);
    rx_reset_case(port, dest, RESET_IN_FRAGMENT, index);
    rx_reset_case(port, dest, RESET_BETWEEN, index + 10);
    rx_reset_case(port, dest, RESET_AT_END, index + 14);
    expect_drop(port, ICN_RSN_RX_RESET, 2);
    expect_drop(port, ICN_RSN_REASSEMBLY, 1);
  endtask

  // Transmit reset in a fragment, or between fragments while an express frame is on the line,
  // then an access and a frame right after
  task tx_reset_case(int port, int source, int express_source, bit in_fragment, int index);
    line_item item, after;
    bit spur = port < NUM_SPUR;
    int verifies = agent(port).verifies_seen;
    int logged = tb_mm::port_of(port).log.size();
    logic [31:0] status;
    realtime t_first;

    for (int i = 0; i < (spur ? 1 : 8); i++) begin
      item = preempt_item(sink_of(port), mac_of(source, index + i), spur ? 400 : 1522);
      item.mm = MM_PLAIN;
      send_item(source, item);
    end
    next_burst(port, t_first);
    if (in_fragment) #(spur ? 100000.0 : 1500.0);
    else begin
      send_item(express_source, express_item(sink_of(port), mac_of(express_source, index), 64));
      forever begin
        tb_mm::mm_port mp = tb_mm::port_of(port);
        if (mp.log.size() > logged && mp.log[mp.log.size() - 1].kind == tb_mm::PK_START &&
            !mp.log[mp.log.size() - 1].final_fragment) break;
        #(spur ? 1000.0 : 20.0);
      end
      next_burst(port, t_first);
      #(spur ? 20000.0 : 200.0);
    end
    line_reset_pulse(port, 1, spur ? 2000.0 : 100.0);
    rd(port_reg(port, ICN_REG_PORT_STATUS), status);
    after = express_item(sink_of(port), mac_of(source, index + 20), 80);
    after.mm = MM_PLAIN;
    send_item(source, after);
    mm_wait_active(port, 3000.0, verifies);
    if (agent(port).verifies_seen == verifies) fail($sformatf("port %0d: no new verify after a transmit reset", port));
    wait_sent(3000.0);
  endtask

  task test_preempt_resets();
    power_on();
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) fdb_static(sink_of(p), 1, 15'(1 << p));
    mm_link(2);
    mm_link(3);
    mm_link(12);
    mm_link(13);
    mm_wait_active(2);
    mm_wait_active(3);
    mm_wait_active(12);
    mm_wait_active(13);
    fork
      rx_reset_cases(2, 0, 10);
      begin
        rx_reset_cases(12, 1, 30);
        tx_reset_case(13, 12, 1, 1, 50);
        tx_reset_case(13, 12, 1, 0, 60);
      end
      begin
        tx_reset_case(3, 13, 0, 1, 70);
        tx_reset_case(3, 13, 0, 0, 80);
      end
    join
    drain(6000.0, 300.0);
    check_overruns();
  endtask
