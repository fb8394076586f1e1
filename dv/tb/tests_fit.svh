// Fit check tests of tb_env: waits of the merge sublayer that must not push a frame past its close

  // ------------------------------------------------------------------------------------------
  // A verify or respond ahead of an express frame

  // Trunk 12 verifies and the partner never answers, so preemption stays inactive and every
  // class takes the express path. Class 7 opens 10 us into each 20 us cycle for 20 byte times
  // more than a 64-byte frame needs (138 byte times), and its frame waits there from the cycle
  // start. A verify or respond that falls due while that frame is on its way from its reader,
  // up to 250 ns after the gate opens, must not go ahead of it, so the falls are swept across
  // that time in steps of 25 or 30 ns.
  localparam int VERIFY_CYCLE = 20000;
  localparam int VERIFY_OPEN = 10000;
  localparam int VERIFY_WINDOW = (138 + 20) * 8;
  localparam int VERIFY_STEPS = 16;

  // verifyTime 127 ms and verifyLimit 1: one verify, then verifying for the rest of the test
  task verify_start(int port);
    tb_mm::port_of(port).dut_enable = 1;
    mm_counters_checked = 1;
    wr(port_reg(port, ICN_REG_PORT_MM_CTRL), mm_ctrl(1, 0, 0, 127, 1));
  endtask

  function int controls_seen(int port);
    return agent(port).responds_seen + agent(port).verifies_seen;
  endfunction

  // One attempt: the class 7 frame queued at a cycle start, and the verify or respond made due
  // near its gate's opening at offset_ns. Returns whether the control mPacket and the frame
  // met on the wire, one right behind the other.
  task verify_attempt(bit own_verify, int index, int offset_ns, output bit adjacent);
    longint cycle_start = run_base[12] + ((ptp_now() - run_base[12]) / VERIFY_CYCLE + 1) * VERIFY_CYCLE;
    longint open_at = cycle_start + VERIFY_OPEN;
    line_item express;
    egress_record rec;
    realtime t_control = 0, control_ns = 72.0 * byte_ns(12), deadline;
    int controls;
    longint start, window;

    adjacent = 0;
    wait_ptp(cycle_start + 500);
    if (own_verify) wr(port_reg(12, ICN_REG_PORT_MM_CTRL), 32'd0);
    express = class_item(13, 12, 7, 64, index);
    send_item(13, express);
    controls = controls_seen(12);
    if (own_verify) begin
      wait_ptp(open_at + offset_ns);
      verify_start(12);
    end else begin
      line_item verify = new();
      verify.mm = MM_RAW;
      verify.no_sfd = 1;
      verify.data = tb_mm::control_mpacket(tb_mm::ICN_SMD_V);
      verify.start_at = sim_of_ptp(open_at + offset_ns) - control_ns;
      send_item(12, verify);
    end

    deadline = $realtime + 3.0 * VERIFY_CYCLE;
    do begin
      #20;
      if (t_control == 0 && controls_seen(12) > controls) t_control = $realtime;
      rec = egress_of(12, express);
    end while ((rec == null || t_control == 0) && $realtime < deadline);
    if (rec == null || t_control == 0) begin
      fail($sformatf("port 12: class 7 frame or %s of attempt %0d not seen", own_verify ? "verify" : "respond", index));
      return;
    end

    start = ptp_of_sim(rec.t_start);
    window = run_base[12] + (start - run_base[12]) / VERIFY_CYCLE * VERIFY_CYCLE + VERIFY_OPEN;
    adjacent = (rec.t_start - t_control >= 0.0 && rec.t_start - t_control < 300.0) ||
               (t_control - control_ns - rec.t_end >= 0.0 && t_control - control_ns - rec.t_end < 300.0);
    note($sformatf("port 12: %s due near %0d ns after the opening, class 7 frame %0d ns into %s window, control mPacket ends %0.0f ns after the frame starts",
                   own_verify ? "verify" : "respond", offset_ns, start - window, window == open_at ? "its" : "a later",
                   t_control - rec.t_start));
    if (start < window || ptp_of_sim(rec.t_end) > window + VERIFY_WINDOW)
      fail($sformatf("port 12: class 7 frame on the wire from %0d to %0d ns after its gate opened, which closes at %0d ns",
                     start - window, ptp_of_sim(rec.t_end) - window, VERIFY_WINDOW));
  endtask

  task test_fit_verify();
    int ports[$] = '{12};
    gate_entry_t list[$];
    int met;
    bit adjacent;

    sched_setup(ports, 64'd5 * NS_PER_SEC + 64'd250_000_000);
    tb_model::set_option(tb_model::OPT_LATENCY, 5000000);
    agent(12).mm_enable = 1;
    agent(12).mm_respond = 0;
    wr(port_reg(12, ICN_REG_PORT_PREEMPT), 32'd0);
    verify_start(12);
    while (agent(12).verifies_seen == 0) #200;
    counters_all();

    list.push_back(entry_of(OP_SET_GATES, 8'h7F, VERIFY_OPEN));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, VERIFY_WINDOW));
    list.push_back(entry_of(OP_SET_GATES, 8'h7F, VERIFY_CYCLE - VERIFY_OPEN - VERIFY_WINDOW));
    gate_start(12, list, VERIFY_CYCLE, ptp_now() + 20000);

    // The partner's verify, answered with a respond
    met = 0;
    for (int k = 0; k < VERIFY_STEPS; k++) begin
      verify_attempt(0, 40 + k, -200 + 30 * k, adjacent);
      met += adjacent;
    end
    if (met == 0) fail("port 12: no respond met a class 7 frame on the wire");

    // The switch's own verify, started by the enable
    met = 0;
    for (int k = 0; k < VERIFY_STEPS; k++) begin
      verify_attempt(1, 60 + k, -100 + 25 * k, adjacent);
      met += adjacent;
    end
    if (met == 0) fail("port 12: no verify met a class 7 frame on the wire");

    gates_open_all(ports);
    drain(4000.0);
    gate_readback(12);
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
