// Fit check tests of tb_env: waits of the merge sublayer that must not push a frame past its close

  // ------------------------------------------------------------------------------------------
  // A verify or respond ahead of an express frame

  // Spurs 4 and 5 verify and the partner never answers, so preemption stays inactive there and
  // every class takes the express path. No class is preemptable, because a spur that verifies
  // holds back long frames of such a class.
  localparam int VERIFY_CYCLE = 800000;
  localparam int VERIFY_CLOSE = 366400;

  // Class 1 opens at 20 us and class 7 at 170 us. Class 7 closes at 366.4 us, 20 byte times
  // after the need of a 64-byte frame (93 byte times) counted from the end of the gap after the
  // 300-byte class 1 frame that starts at 20 us.
  function void verify_list(output gate_entry_t list[$]);
    list.delete();
    list.push_back(entry_of(OP_SET_GATES, 8'h7D, 20000));
    list.push_back(entry_of(OP_SET_GATES, 8'h7F, 150000));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, VERIFY_CLOSE - 170000));
    list.push_back(entry_of(OP_SET_GATES, 8'h7D, VERIFY_CYCLE - VERIFY_CLOSE));
  endfunction

  task verify_partner(int port);
    agent(port).mm_enable = 1;
    agent(port).mm_respond = 0;
    wr(port_reg(port, ICN_REG_PORT_PREEMPT), 32'd0);
  endtask

  // verifyTime 127 ms and verifyLimit 1: one verify, then verifying for the rest of the test
  task verify_start(int port);
    tb_mm::port_of(port).dut_enable = 1;
    mm_counters_checked = 1;
    wr(port_reg(port, ICN_REG_PORT_MM_CTRL), mm_ctrl(1, 0, 0, 127, 1));
  endtask

  // Control mPackets the partner has seen from the switch on a port
  function int controls_seen(int port);
    return agent(port).responds_seen + agent(port).verifies_seen;
  endfunction

  // The class 1 frame holds the spur while the verify or respond falls due. With own_verify
  // clear the partner sends a verify, which the switch owes a respond; with it set the switch's
  // merge sublayer is enabled, which starts its own verify.
  task verify_ahead(int port, bit own_verify, line_item blocker, line_item express, longint base);
    realtime t_first, t_control = 0;
    egress_record blocked, rec;
    int controls;
    longint cycle_start, offset;
    realtime deadline;

    next_burst(port, t_first);
    controls = controls_seen(port);
    if (own_verify) begin
      #100000;
      verify_start(port);
    end else begin
      #30000;
      agent(port).verify_req = 1;
    end

    deadline = $realtime + 1500000.0;
    do begin
      #500;
      if (t_control == 0 && controls_seen(port) > controls) t_control = $realtime;
      rec = egress_of(port, express);
    end while ((rec == null || t_control == 0) && $realtime < deadline);
    blocked = egress_of(port, blocker);
    if (blocked == null || rec == null || t_control == 0) begin
      fail($sformatf("port %0d: class 1 frame, express frame or %s not seen", port, own_verify ? "verify" : "respond"));
      return;
    end
    if (t_control < blocked.t_end)
      fail($sformatf("port %0d: %s sent before the class 1 frame ended, so nothing waited", port,
                     own_verify ? "verify" : "respond"));

    // The express frame must leave inside a window of its class and end before its close
    cycle_start = base + (ptp_of_sim(rec.t_start) - base) / VERIFY_CYCLE * VERIFY_CYCLE;
    offset = ptp_of_sim(rec.t_start) - cycle_start;
    note($sformatf("port %0d: express frame from %0.1f to %0.1f us into its cycle, %s seen %0.1f us after the class 1 frame",
                   port, real'(offset) / 1000.0, real'(ptp_of_sim(rec.t_end) - cycle_start) / 1000.0,
                   own_verify ? "verify" : "respond", (t_control - blocked.t_end) / 1000.0));
    if (offset < 170000 || ptp_of_sim(rec.t_end) > cycle_start + VERIFY_CLOSE)
      fail($sformatf("port %0d: express frame on the wire from %0d to %0d ns into its cycle, class 7 is open from 170000 to %0d ns",
                     port, offset, ptp_of_sim(rec.t_end) - cycle_start, VERIFY_CLOSE));
  endtask

  task test_fit_verify();
    int ports[$] = '{4, 5};
    gate_entry_t list[$];
    line_item blocker[2], express[2];
    longint base;

    sched_setup(ports, 64'd5 * NS_PER_SEC + 64'd250_000_000);
    tb_model::set_option(tb_model::OPT_LATENCY, 5000000);
    verify_partner(4);
    verify_partner(5);
    verify_start(4);
    while (agent(4).verifies_seen == 0) #2000;
    counters_all();

    verify_list(list);
    base = ptp_now() + 20000;
    foreach (ports[i]) gate_start(ports[i], list, VERIFY_CYCLE, base);
    wait_ptp(base + 1000);
    foreach (ports[i]) begin
      blocker[i] = class_item(13, ports[i], 1, 300, 10 + i);
      express[i] = class_item(13, ports[i], 7, 64, 20 + i);
      send_item(13, blocker[i]);
    end
    foreach (ports[i]) send_item(13, express[i]);

    fork
      verify_ahead(4, 0, blocker[0], express[0], base);
      verify_ahead(5, 1, blocker[1], express[1], base);
    join

    gates_open_all(ports);
    drain(4000.0);
    foreach (ports[i]) gate_readback(ports[i]);
    check_overruns();
  endtask

  // ------------------------------------------------------------------------------------------
  // Express frames inside a preemptable frame fitted just ahead of a SetGateStates close

  // Trunk 12 with preemption active and class 0 preemptable. Class 0 opens at 30 us for 30 byte
  // times more than a 1,000-byte frame needs whole (1,074 byte times), then a SetGateStates
  // entry closes it.
  localparam int PREEMPT_OPEN = 30000;
  localparam int PREEMPT_WINDOW = (1074 + 30) * 8;
  localparam int PREEMPT_CYCLE = 100000;

  task test_fit_preempt();
    int ports[$] = '{12};
    gate_entry_t list[$];
    line_item frame, express;
    longint base, close_at;
    int log_from, first, last, cuts = 0;
    tb_mm::mm_port mp = tb_mm::port_of(12);

    sched_setup(ports, 64'd9 * NS_PER_SEC + 64'd999_000_000);
    tb_model::set_option(tb_model::OPT_LATENCY, 5000000);
    preempt_on(12, 0);
    counters_all();

    list.push_back(entry_of(OP_SET_GATES, 8'hFE, PREEMPT_OPEN));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, PREEMPT_WINDOW));
    list.push_back(entry_of(OP_SET_GATES, 8'hFE, PREEMPT_CYCLE - PREEMPT_OPEN - PREEMPT_WINDOW));
    base = ptp_now() + 20000;
    gate_start(12, list, PREEMPT_CYCLE, base);
    close_at = base + PREEMPT_OPEN + PREEMPT_WINDOW;

    // The preemptable frame waits for the window; the express frame reaches trunk 12 about
    // 3 us after the window opens, while the frame is on the wire.
    wait_ptp(base + 2000);
    log_from = mp.log.size();
    frame = class_item(13, 12, 0, 1000, 30);
    send_item(13, frame);
    express = class_item(13, 12, 7, 64, 31);
    express.start_at = sim_of_ptp(base + PREEMPT_OPEN + 1000);
    send_item(13, express);

    wait_frame_end(12, log_from, 200.0, first, last);
    if (first < 0 || last < 0) return;
    for (int i = first; i <= last; i++) begin
      if (mp.log[i].kind == tb_mm::PK_EXPRESS) continue;
      if (i < last) cuts++;
      if (mp.log[i].t_start < sim_of_ptp(close_at) && mp.log[i].t_end > sim_of_ptp(close_at))
        fail($sformatf("port 12: fragment %0d of the class 0 frame on the wire at the close, from %0.0f to %0.0f ns after the window opened",
                       i - first, real'(ptp_of_sim(mp.log[i].t_start) - base - PREEMPT_OPEN),
                       real'(ptp_of_sim(mp.log[i].t_end) - base - PREEMPT_OPEN)));
    end
    note($sformatf("port 12: class 0 frame in %0d mPackets, first at %0.0f ns after the window opened, last ending %0.0f ns after the close",
                   last - first + 1, real'(ptp_of_sim(mp.log[first].t_start) - base - PREEMPT_OPEN),
                   real'(ptp_of_sim(mp.log[last].t_end) - close_at)));
    if (ptp_of_sim(mp.log[first].t_start) >= close_at)
      fail("port 12: class 0 frame did not start in its window");
    if (cuts == 0 || egress_of(12, express) == null || egress_of(12, express).t_start > mp.log[last].t_start)
      fail("port 12: the express frame did not preempt the class 0 frame");

    gates_open_all(ports);
    drain(4000.0);
    gate_readback(12);
    check_overruns();
  endtask
