// Scheduled traffic tests of tb_env: gate lists, hold, overrun and credit-based shapers

  // Region 8, one block per port
  localparam int SCHED_GATE_CMD       = 'h00;
  localparam int SCHED_GATE_STATUS    = 'h04;
  localparam int SCHED_BASE_SEC_HI    = 'h08;
  localparam int SCHED_BASE_SEC_LO    = 'h0C;
  localparam int SCHED_BASE_NS        = 'h10;
  localparam int SCHED_CYCLE_TIME     = 'h14;
  localparam int SCHED_CYCLE_EXT      = 'h18;
  localparam int SCHED_LIST_LEN       = 'h1C;
  localparam int SCHED_LIST_INDEX     = 'h20;
  localparam int SCHED_LIST_GATES     = 'h24;
  localparam int SCHED_LIST_INTERVAL  = 'h28;
  localparam int SCHED_LIST_CMD       = 'h2C;
  localparam int SCHED_CHANGE_ERRORS  = 'h30;
  localparam int SCHED_CHANGE_SEC_HI  = 'h34;
  localparam int SCHED_OPER_SEC_HI    = 'h40;
  localparam int SCHED_OPER_LEN       = 'h54;
  localparam int SCHED_CBS_ENABLE     = 'h58;
  localparam int SCHED_CBS_CREDIT     = 'h60;
  localparam int SCHED_CBS_IDLE_SLOPE = 'h80;
  localparam int SCHED_CBS_SEND_SLOPE = 'h84;
  localparam int SCHED_CBS_HI_CREDIT  = 'h88;
  localparam int SCHED_CBS_LO_CREDIT  = 'h8C;

  localparam int OP_SET_GATES = 0;
  localparam int OP_HOLD      = 1;
  localparam int OP_RELEASE   = 2;

  typedef struct {
    int         op;
    logic [7:0] gates;
    longint     interval;
  } gate_entry_t;

  function logic [15:0] sched_reg(int port, int offset);
    return 16'h8000 + 16'(port * 'h100) + 16'(offset);
  endfunction

  function logic [15:0] max_sdu_reg(int port, int traffic_class);
    return bqm_reg(12'h800 + 12'(4 * (8 * port + traffic_class)));
  endfunction

  function gate_entry_t entry_of(int op, logic [7:0] gates, longint interval);
    gate_entry_t e;
    e.op = op;
    e.gates = gates;
    e.interval = interval;
    return e;
  endfunction

  // ------------------------------------------------------------------------------------------
  // PTP time

  // The test converts between bus time and simulation time from its latest sample, at the
  // nominal rate of one nanosecond per nanosecond.
  realtime ptp_anchor_sim;
  longint  ptp_anchor_ns;

  task ptp_sample_now();
    longint sec, ns;
    @(negedge vif.clk_core);
    sec = longint'(vif.ptp_time_sec);
    ns = longint'(vif.ptp_time_ns);
    tb_model::ptp_sample(sec, ns);
    ptp_anchor_sim = $realtime - 1.25;
    ptp_anchor_ns = sec * NS_PER_SEC + ns;
  endtask

  function longint ptp_now();
    return ptp_anchor_ns + longint'($realtime - ptp_anchor_sim);
  endfunction

  function realtime sim_of_ptp(longint x);
    return ptp_anchor_sim + real'(x - ptp_anchor_ns);
  endfunction

  function longint ptp_of_sim(realtime t);
    return ptp_anchor_ns + longint'(t - ptp_anchor_sim);
  endfunction

  task wait_ptp(longint x);
    realtime t = sim_of_ptp(x);
    if (t > $realtime) #(t - $realtime);
  endtask

  task ptp_set(longint total_ns);
    longint sec = total_ns / NS_PER_SEC;
    wr(time_reg(ICN_REG_TIME_SET_SEC_HI), 32'(sec >> 32));
    wr(time_reg(ICN_REG_TIME_SET_SEC_LO), 32'(sec));
    wr(time_reg(ICN_REG_TIME_SET_NS), 32'(total_ns % NS_PER_SEC));
    wr(time_reg(ICN_REG_TIME_CMD), 32'd2);
    #200;
    ptp_sample_now();
  endtask

  task ptp_add(longint offset_ns);
    wr(time_reg(ICN_REG_TIME_OFFSET), 32'(offset_ns));
    wr(time_reg(ICN_REG_TIME_CMD), 32'd4);
    #200;
    ptp_sample_now();
  endtask

  // ------------------------------------------------------------------------------------------
  // Gate lists

  longint run_base[NUM_PORTS];
  longint run_cycle[NUM_PORTS];
  gate_entry_t run_list[NUM_PORTS][$];

  task gate_write_list(int port, gate_entry_t list[$]);
    foreach (list[i]) begin
      wr(sched_reg(port, SCHED_LIST_INDEX), 32'(i));
      wr(sched_reg(port, SCHED_LIST_GATES), {14'd0, 2'(list[i].op), 8'd0, list[i].gates});
      wr(sched_reg(port, SCHED_LIST_INTERVAL), 32'(list[i].interval));
      wr(sched_reg(port, SCHED_LIST_CMD), 32'd2);
    end
  endtask

  task gate_admin(int port, longint cycle, int length, longint extension = 0);
    wr(sched_reg(port, SCHED_CYCLE_TIME), 32'(cycle));
    wr(sched_reg(port, SCHED_CYCLE_EXT), 32'(extension));
    wr(sched_reg(port, SCHED_LIST_LEN), 32'(length));
  endtask

  task gate_base(int port, longint base);
    longint sec = base / NS_PER_SEC;
    wr(sched_reg(port, SCHED_BASE_SEC_HI), 32'(sec >> 32));
    wr(sched_reg(port, SCHED_BASE_SEC_LO), 32'(sec));
    wr(sched_reg(port, SCHED_BASE_NS), 32'(base % NS_PER_SEC));
  endtask

  task gate_command(int port, output bit err);
    apb.write(sched_reg(port, SCHED_GATE_CMD), 32'd1, err);
  endtask

  // Writes a whole list and starts it at base; remembers it as the port's next list
  task gate_start(int port, gate_entry_t list[$], longint cycle, longint base);
    bit err;
    gate_write_list(port, list);
    gate_admin(port, cycle, list.size());
    gate_base(port, base);
    gate_command(port, err);
    if (err) fail($sformatf("port %0d: ConfigChange returned pslverr", port));
    run_base[port] = base;
    run_cycle[port] = cycle;
    run_list[port] = list;
  endtask

  // Gates and entry of a list at PTP time x, by the rules of the list (no lag)
  function logic [7:0] list_gates_at(gate_entry_t list[$], longint base, longint cycle, longint x,
                                     output int entry);
    longint offset = (x - base) % cycle;
    longint start = 0;
    entry = 0;
    for (int i = 0; i < list.size(); i++) begin
      if (start > offset || start >= cycle) break;
      entry = i;
      start += list[i].interval;
    end
    return list[entry].gates;
  endfunction

  task gate_status(int port, output logic [31:0] status);
    rd(sched_reg(port, SCHED_GATE_STATUS), status);
  endtask

  // GATE_STATUS against the test's own expectation. With from_list set, the gates are those of
  // the port's running list just before or just after the read.
  task expect_gate_status(int port, bit pending, bit running, bit hold, logic [7:0] gates, string when,
                          bit from_list = 0);
    logic [31:0] status;
    logic [7:0] gates_before, gates_after;
    int entry;
    gates_before = from_list ? list_gates_at(run_list[port], run_base[port], run_cycle[port], ptp_now() - 10, entry) : gates;
    gate_status(port, status);
    gates_after = from_list ? list_gates_at(run_list[port], run_base[port], run_cycle[port], ptp_now(), entry) : gates;
    if (status[0] !== pending || status[1] !== running || status[2] !== hold ||
        (status[15:8] !== gates_before && status[15:8] !== gates_after))
      fail($sformatf("port %0d: GATE_STATUS %08x %s, expected pending %0d, running %0d, hold %0d, gates %02x",
                     port, status, when, pending, running, hold, gates_before));
  endtask

  task expect_irq_bit(int bit_index, bit expected, string when);
    logic [31:0] status;
    rd(ICN_REG_IRQ_STATUS, status);
    if (status[bit_index] !== expected)
      fail($sformatf("IRQ_STATUS bit %0d is %b %s, expected %b", bit_index, status[bit_index], when, expected));
    if (status[bit_index]) wr(ICN_REG_IRQ_STATUS, 32'(1) << bit_index);
  endtask

  task expect_counter_value(int port, int counter, longint expected, string what);
    logic [31:0] value;
    read_counter(port, counter, value);
    if (longint'(value) != expected)
      fail($sformatf("port %0d: counter %0d (%s) is %0d, expected %0d", port, counter, what, value, expected));
  endtask

  // Every counter the model reconciles, the merge and scheduling counters included
  task counters_all();
    mib_counters.delete();
    for (int c = 0; c <= ICN_MIB_TX_OVERRUN; c++) mib_counters.push_back(c);
    for (int r = 0; r < ICN_RSN_COUNT; r++) mib_counters.push_back(32 + r);
  endtask

  // TX_OVERRUN of every line port once the traffic has drained. Only the port named by
  // overrun_port may count, and then exactly overrun_count, the overruns its test causes on
  // purpose.
  task check_overruns(int overrun_port = -1, int overrun_count = 0);
    logic [31:0] value;
    drain();
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
      read_counter(p, ICN_MIB_TX_OVERRUN, value);
      if (p == overrun_port && value !== 32'(overrun_count))
        fail($sformatf("port %0d: TX_OVERRUN %0d at the end of the test, expected exactly %0d", p, value,
                       overrun_count));
      else if (p != overrun_port && value !== 0)
        fail($sformatf("port %0d: TX_OVERRUN %0d at the end of the test, where no frame may overrun its gate", p,
                       value));
    end
  endtask

  // Read back of registers the model predicts: status, operational registers and the entries
  // of the operational list, the only ones surely written since reset
  task gate_readback(int port);
    logic [31:0] value, length;
    rd(sched_reg(port, SCHED_GATE_STATUS), value);
    for (int off = SCHED_CHANGE_ERRORS; off <= SCHED_OPER_LEN; off += 4) rd(sched_reg(port, off), value);
    rd(sched_reg(port, SCHED_OPER_LEN), length);
    for (int i = 0; i < int'(length) && i < 64; i++) begin
      wr(sched_reg(port, SCHED_LIST_INDEX), 32'h100 | 32'(i));
      wr(sched_reg(port, SCHED_LIST_CMD), 32'd1);
      rd(sched_reg(port, SCHED_LIST_GATES), value);
      rd(sched_reg(port, SCHED_LIST_INTERVAL), value);
    end
  endtask

  // Frames of class c (PCP c on VID 1, untagged on egress) meant for port dst
  function line_item class_item(int src, int dst, int traffic_class, int length, int index);
    return item_of(make_frame(sink_of(dst), mac_of(src, index % 16), length, 1, traffic_class, 0, 16'h88B5, gen));
  endfunction

  function logic [47:0] source_of(octets_t data);
    return {data[6], data[7], data[8], data[9], data[10], data[11]};
  endfunction

  // The egress record of a frame, found by its source address and its payload
  function egress_record egress_of(int port, line_item item, int from = 0);
    port_agent ag = agent(port);
    for (int i = from; i < ag.egress.size(); i++) begin
      octets_t d = ag.egress[i].data;
      if (d.size() >= 24 && source_of(d) == source_of(item.data) && d[20] == item.data[24] &&
          d[21] == item.data[25] && d[22] == item.data[26] && d[23] == item.data[27])
        return ag.egress[i];
    end
    return null;
  endfunction

  task wait_egress(int port, line_item item, real max_us, output egress_record rec);
    realtime deadline = $realtime + max_us * 1000.0;
    do begin
      rec = egress_of(port, item);
      if (rec == null) #500;
    end while (rec == null && $realtime < deadline);
  endtask

  // ------------------------------------------------------------------------------------------
  // Random gate lists

  localparam logic [7:0] ALL_OPEN = 8'hFF;

  // A random list for port: mostly open gates, intervals of 40 ns, windows shorter than a
  // frame and longer ones; the cycle cuts the list, matches it or stretches its last entry.
  function void random_list(int port, bit hold_ops, output gate_entry_t list[$], output longint cycle);
    real byte_time = port < NUM_SPUR ? 800.0 : 8.0;
    int count = gen.range(1, port < NUM_SPUR ? 4 : 6);
    longint total = 0;
    list.delete();
    for (int i = 0; i < count; i++) begin
      gate_entry_t e;
      e.gates = 8'(gen.next()) | 8'(gen.next());
      e.op = hold_ops && gen.chance(35) ? gen.range(OP_HOLD, OP_RELEASE) : OP_SET_GATES;
      case (gen.range(0, 9))
        0:       e.interval = 40;
        1, 2:    e.interval = longint'(byte_time * real'(gen.range(2, 120)));
        default: e.interval = longint'(byte_time * real'(port < NUM_SPUR ? gen.range(150, 450) : gen.range(150, 3000)));
      endcase
      if (e.interval < 40) e.interval = 40;
      total += e.interval;
      list.push_back(e);
    end
    // An entry cut by the end of the cycle must still last 40 ns
    case (gen.range(0, 4))
      0:       cycle = list[count - 1].interval >= 80 ? total - list[count - 1].interval / 2 : total;
      1:       cycle = total + longint'(byte_time * real'(gen.range(20, 400)));
      default: cycle = total;
    endcase
    if (cycle < 40) cycle = 40;
  endfunction

  // A frame that was on the wire when a change was accepted must have left it by the base time,
  // because the swap may close its gate and that overrun is allowed. The time covers the
  // longest frame of gates_traffic cut once by two express frames.
  function longint swap_clearance(int port);
    return port < NUM_SPUR ? 400000 : 40000;
  endfunction

  // One port's lists, changed at random base times until t_end. A new base is either a fixed
  // lead ahead or inside a cycle of the running list.
  task gates_driver(int port, bit hold_ops, realtime t_end);
    gate_entry_t list[$];
    longint cycle, base, lead;
    logic [31:0] status;
    int changes = 0;
    real byte_time = port < NUM_SPUR ? 800.0 : 8.0;

    while ($realtime < t_end) begin
      random_list(port, hold_ops, list, cycle);
      lead = longint'(byte_time * real'(gen.range(port < NUM_SPUR ? 10 : 500, port < NUM_SPUR ? 600 : 6000)));
      if (lead < swap_clearance(port) + 4000) lead = swap_clearance(port) + 4000;
      base = ptp_now() + lead;
      if (run_cycle[port] > 0 && gen.chance(60)) begin
        longint k = (base - run_base[port]) / run_cycle[port] + 1;
        base = run_base[port] + k * run_cycle[port] + longint'(gen.range(0, 999)) * run_cycle[port] / 1000;
      end
      if (sim_of_ptp(base) > t_end) break;
      gate_write_list(port, list);
      gate_admin(port, cycle, list.size(), gen.chance(30) ? longint'(gen.range(0, 5000)) : 0);
      if (ptp_now() + swap_clearance(port) > base) base = ptp_now() + swap_clearance(port);
      gate_base(port, base);
      begin
        bit err;
        gate_command(port, err);
        if (err) fail($sformatf("port %0d: ConfigChange returned pslverr", port));
      end
      run_base[port] = base;
      run_cycle[port] = cycle;
      run_list[port] = list;
      changes++;
      debug($sformatf("port %0d: list of %0d entries, cycle %0d ns, base %0d", port, list.size(), cycle, base));
      foreach (list[i])
        debug($sformatf("port %0d:   entry %0d op %0d gates %02x interval %0d", port, i, list[i].op, list[i].gates,
                        list[i].interval));

      wait_ptp(base + 200);
      gate_status(port, status);
      if (status[0] || !status[1]) fail($sformatf("port %0d: GATE_STATUS %08x after the base time", port, status));
      begin
        real dwell = real'(gen.range(3, 12)) * real'(cycle > 20000 ? cycle : 20000);
        real cap = port < NUM_SPUR ? 1000000.0 : 300000.0;
        #(dwell < cap ? dwell : cap);
      end
    end
    note($sformatf("port %0d: %0d gate lists", port, changes));
  endtask

  // Random frames of every class from src to dst until t_end, at about load percent of the line
  task gates_traffic(int src, int dst, realtime t_end, int load, int long_percent);
    int index = 0;
    port_agent ag = agent(src);
    while ($realtime < t_end) begin
      if (ag.queued < 3) begin
        int length = dst < NUM_SPUR ? gen.range(64, 160) :
                     gen.chance(long_percent) ? gen.range(300, 1522) : gen.range(64, 300);
        line_item item = class_item(src, dst, gen.range(0, 7), length, index++);
        item.ipg = 12 + (length + 20) * (100 - load) / load;
        send_item(src, item);
      end else begin
        #1000;
      end
    end
  endtask

  // Every port of the list gets an open list with hold released, so that everything drains
  task gates_open_all(int ports[$]);
    longint base = ptp_now() + 20000;
    foreach (ports[i]) begin
      gate_entry_t open_list[$];
      logic [31:0] status;
      open_list.push_back(entry_of(OP_RELEASE, ALL_OPEN, 100000));
      do gate_status(ports[i], status); while (status[0]);
      if (ptp_now() + 5000 > base) base = ptp_now() + 5000;
      gate_start(ports[i], open_list, 100000, base);
    end
    wait_ptp(base + 1000);
  endtask

  // Preemption with disableVerify, active at once: the gate tests leave verification to the
  // preemption tests
  task preempt_on(int port, int add_frag_size);
    logic [31:0] status;
    mm_link(port, add_frag_size, 0);
    for (int i = 0; i < 20; i++) begin
      #2000;
      mm_status(port, status);
      if (status[3]) break;
    end
    if (!status[3]) fail($sformatf("port %0d: preemption not active with disableVerify, PORT_MM_STATUS %08x", port, status));
  endtask

  // Every error is printed, so that the test's own checks show among the model's
  task sched_setup(int ports[$], longint time_ns);
    max_errors = 1000;
    power_on();
    counters_all();
    ptp_sample_now();
    ptp_set(time_ns);
    foreach (ports[i]) fdb_static(sink_of(ports[i]), 1, 15'(1 << ports[i]));
  endtask

  task test_gates();
    int ports[$] = '{0, 1, 12, 13};
    int sources[$] = '{2, 3, 13, 12};
    realtime t_end;
    real run_us = 3500.0;

    // Lists cross a second boundary after 1.5 ms
    sched_setup(ports, 64'd7 * NS_PER_SEC + 64'd998_500_000);
    tb_model::set_option(tb_model::OPT_LATENCY, 5000000);

    // Preemption on spur 0 and trunk 12, random preemptable classes
    preempt_on(0, 0);
    preempt_on(12, gen.range(0, 1));
    wr(port_reg(0, ICN_REG_PORT_PREEMPT), 32'(gen.range(1, 127)));
    wr(port_reg(12, ICN_REG_PORT_PREEMPT), 32'(gen.range(1, 127)));
    counters_all();

    // The outer fork keeps wait fork away from the host poller
    t_end = $realtime + run_us * 1000.0;
    fork
      begin
        for (int i = 0; i < ports.size(); i++) begin
          automatic int port = ports[i];
          automatic int src = sources[i];
          automatic bit hold_ops = port == 0 || port == 12 || port == 13;
          fork
            gates_driver(port, hold_ops, t_end);
            gates_traffic(src, port, t_end, port < NUM_SPUR ? 35 : 30, 25);
          join_none
        end
        wait fork;
      end
    join

    gates_open_all(ports);
    drain(4000.0);
    foreach (ports[i]) gate_readback(ports[i]);
    check_overruns();
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed cases

  // After reset every gate is open, hold released, no list and no change
  task gate_reset_state(int port);
    logic [31:0] value;
    expect_gate_status(port, 0, 0, 0, ALL_OPEN, "after reset");
    for (int off = SCHED_CHANGE_ERRORS; off <= SCHED_OPER_LEN; off += 4) begin
      rd(sched_reg(port, off), value);
      if (value !== 0) fail($sformatf("port %0d: region 8 offset %02x reads %08x after reset", port, off, value));
    end
    for (int c = 0; c < 8; c++) begin
      rd(sched_reg(port, SCHED_CBS_CREDIT + 4 * c), value);
      if (value !== 0) fail($sformatf("port %0d: CBS_CREDIT %0d reads %08x after reset", port, c, value));
    end
    if (port < NUM_SPUR + NUM_TRUNK) begin
      mm_status(port, value);
      if (value[4] !== 1'b0) fail($sformatf("port %0d: hold asserted after reset, PORT_MM_STATUS %08x", port, value));
    end
  endtask

  // The ports of the build here, every port in top-registers
  task case_reset_state();
    for (int p = 0; p < NUM_PORTS; p++) if (port_present(p)) gate_reset_state(p);

    // One frame of each class crosses at once
    for (int c = 0; c < 8; c++) send_item(13, class_item(13, 12, c, 64, 200 + c));
    wait_sent();
  endtask

  // The first list after reset: gates stay open until its base time, then it runs
  task case_first_list(output gate_entry_t list[$], output longint base, output longint cycle);
    logic [31:0] value;
    line_item early, late;
    egress_record rec;

    // Classes 7 and 5 closed, then class 5 closed
    list.delete();
    list.push_back(entry_of(OP_SET_GATES, 8'h5F, 20000));
    list.push_back(entry_of(OP_SET_GATES, 8'hDF, 30000));
    cycle = 50000;
    base = ptp_now() + 60000;
    gate_start(12, list, cycle, base);
    expect_gate_status(12, 1, 0, 0, ALL_OPEN, "with the first change pending");
    expect_irq_bit(ICN_IRQ_GATE_CHANGE, 0, "before the first swap");

    // A class 7 frame before the base time leaves at once
    early = class_item(13, 12, 7, 64, 1);
    send_item(13, early);
    wait_egress(12, early, 20.0, rec);
    if (rec == null || ptp_of_sim(rec.t_start) >= base)
      fail("port 12: class 7 frame sent before the first base time did not leave before it");

    wait_ptp(base + 1000);
    if (vif.irq !== 1'b1) fail("irq low after the first gate list became operational");
    expect_irq_bit(ICN_IRQ_GATE_CHANGE, 1, "after the first swap");
    #20;
    if (vif.irq !== 1'b0) fail("irq still high after GATE_CHANGE was cleared");
    expect_gate_status(12, 0, 1, 0, 8'h5F, "in entry 0 of the first list");
    rd(sched_reg(12, SCHED_OPER_LEN), value);
    if (value !== 2) fail($sformatf("port 12: OPER_LIST_LEN %0d after the first swap", value));
    rd(sched_reg(12, SCHED_OPER_SEC_HI + 'h0C), value);
    if (value !== 32'(cycle)) fail($sformatf("port 12: OPER_CYCLE_TIME %0d after the first swap", value));
    rd(sched_reg(12, SCHED_CHANGE_SEC_HI + 8), value);
    if (value !== 32'(base % NS_PER_SEC)) fail($sformatf("port 12: CHANGE_TIME_NS %0d, base %0d", value, base % NS_PER_SEC));

    // A class 7 frame in entry 0 waits for entry 1
    wait_ptp(base + cycle + 2000);
    late = class_item(13, 12, 7, 64, 2);
    send_item(13, late);
    wait_egress(12, late, 100.0, rec);
    if (rec == null) fail("port 12: class 7 frame never left under the first list");
    else begin
      int entry;
      void'(list_gates_at(list, base, cycle, ptp_of_sim(rec.t_start), entry));
      if (entry != 1) fail($sformatf("port 12: class 7 frame started in entry %0d", entry));
    end
  endtask

  // Changes that are refused: counted, interrupt bit 9, the running list untouched
  task case_refused();
    logic [31:0] value;
    longint now;
    bit err;
    int refused = 0;
    gate_entry_t other[$];

    wr(ICN_REG_IRQ_ENABLE, 32'(1) << ICN_IRQ_GATE_ERROR);
    other.push_back(entry_of(OP_SET_GATES, 8'h0F, 5000));
    other.push_back(entry_of(OP_SET_GATES, 8'hF0, 5000));
    gate_write_list(12, other);
    gate_admin(12, 10000, 2);

    // Base time in the past, then less than 1 us ahead
    for (int i = 0; i < 2; i++) begin
      now = ptp_now();
      gate_base(12, i == 0 ? now - 5000 : now + 300);
      gate_command(12, err);
      if (err) fail("port 12: refused ConfigChange returned pslverr");
      refused++;
      #20;
      if (vif.irq !== 1'b1) fail("irq low after a refused gate list change");
      expect_irq_bit(ICN_IRQ_GATE_ERROR, 1, "after a refused change");
      expect_gate_status(12, 0, 1, 0, 0, "after a refused change", 1);
    end

    // Contents: no entries, a short interval, a short cycle, the reserved operation, bad ns
    for (int i = 0; i < 5; i++) begin
      gate_entry_t bad[$] = other;
      longint bad_cycle = 10000;
      int length = 2;
      case (i)
        0: length = 0;
        1: bad[1].interval = 39;
        2: bad_cycle = 39;
        3: bad[0].op = 3;
        default: ;
      endcase
      gate_write_list(12, bad);
      gate_admin(12, bad_cycle, length);
      if (i == 4) begin
        longint sec = ptp_now() / NS_PER_SEC + 1;
        wr(sched_reg(12, SCHED_BASE_SEC_HI), 32'(sec >> 32));
        wr(sched_reg(12, SCHED_BASE_SEC_LO), 32'(sec));
        wr(sched_reg(12, SCHED_BASE_NS), 32'd1_000_000_000);
      end else begin
        gate_base(12, ptp_now() + 40000);
      end
      gate_command(12, err);
      if (err) fail($sformatf("port 12: ConfigChange with bad contents %0d returned pslverr", i));
      refused++;
      expect_irq_bit(ICN_IRQ_GATE_ERROR, 1, $sformatf("after change with bad contents %0d", i));
      expect_gate_status(12, 0, 1, 0, 0, "after a change refused for its contents", 1);
    end
    rd(sched_reg(12, SCHED_CHANGE_ERRORS), value);
    if (value !== 32'(refused)) fail($sformatf("port 12: GATE_CHANGE_ERRORS %0d, expected %0d", value, refused));
    rd(sched_reg(12, SCHED_OPER_LEN), value);
    if (value !== 2) fail($sformatf("port 12: OPER_LIST_LEN %0d after refused changes", value));
    wr(ICN_REG_IRQ_ENABLE, 32'(1) << ICN_IRQ_GATE_CHANGE);
  endtask

  // A new list with its base inside a cycle of the old one: the old list holds the states of
  // the end of its last whole cycle, and the new one starts exactly at its base
  task case_mid_cycle(gate_entry_t old_list[$], longint old_base, longint old_cycle);
    gate_entry_t list[$];
    longint cycle_start, base;
    line_item held, opened;
    egress_record rec;
    logic [31:0] status;
    bit err;

    list.push_back(entry_of(OP_SET_GATES, 8'hBF, 10000));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 15000));
    cycle_start = old_base + ((ptp_now() - old_base) / old_cycle + 3) * old_cycle;
    base = cycle_start + 9000;
    gate_start(12, list, 25000, base);

    // Writes while the change is pending are refused
    apb.write(sched_reg(12, SCHED_CYCLE_TIME), 32'd30000, err);
    if (!err) fail("port 12: ADMIN_CYCLE_TIME written while ConfigPending");
    gate_command(12, err);
    if (!err) fail("port 12: GATE_CMD accepted while ConfigPending");
    apb.write(sched_reg(12, SCHED_LIST_INDEX), 32'd0, err);
    apb.write(sched_reg(12, SCHED_LIST_CMD), 32'd2, err);
    if (!err) fail("port 12: admin entry written while ConfigPending");

    // Class 5 waits for the new list
    opened = class_item(13, 12, 5, 64, 3);
    send_item(13, opened);

    // In the hold window class 7 is open, although entry 0 of the old list closes it
    wait_ptp(cycle_start + 1500);
    held = class_item(13, 12, 7, 64, 4);
    send_item(13, held);
    wait_ptp(cycle_start + 6000);
    gate_status(12, status);
    if (status[15:8] !== old_list[old_list.size() - 1].gates || !status[0])
      fail($sformatf("port 12: GATE_STATUS %08x while the old list holds its last states", status));
    wait_egress(12, held, 50.0, rec);
    if (rec == null || ptp_of_sim(rec.t_start) >= base || ptp_of_sim(rec.t_start) < cycle_start)
      fail("port 12: class 7 frame did not leave in the hold window before the new base time");

    wait_egress(12, opened, 100.0, rec);
    if (rec == null) fail("port 12: class 5 frame never left after the new list started");
    else if (ptp_of_sim(rec.t_start) < base || ptp_of_sim(rec.t_start) > base + 2000)
      fail($sformatf("port 12: class 5 frame started %0d ns from the new base time", ptp_of_sim(rec.t_start) - base));
    expect_irq_bit(ICN_IRQ_GATE_CHANGE, 1, "after a mid-cycle swap");

    // The admin half now holds the old list
    for (int i = 0; i < 2; i++) begin
      logic [31:0] gates, interval;
      wr(sched_reg(12, SCHED_LIST_INDEX), 32'(i));
      wr(sched_reg(12, SCHED_LIST_CMD), 32'd1);
      rd(sched_reg(12, SCHED_LIST_GATES), gates);
      rd(sched_reg(12, SCHED_LIST_INTERVAL), interval);
      if (gates[7:0] !== old_list[i].gates || interval !== 32'(old_list[i].interval))
        fail($sformatf("port 12: admin entry %0d reads %08x %0d after the swap", i, gates, interval));
    end
  endtask

  // PTP steps: every gate opens at once, the list stops, a pending change is dropped, and the
  // next ConfigChange starts the list in the admin half
  task case_ptp_steps();
    gate_entry_t list[$], admin[$];
    longint base;
    line_item waiting;
    egress_record rec;
    realtime t_step;
    logic [31:0] value;

    // Class 3 closed for 400 us of every 500 us
    list.push_back(entry_of(OP_SET_GATES, 8'hF7, 400000));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 100000));
    base = ptp_now() + 10000;
    gate_start(12, list, 500000, base);
    wait_ptp(base + 5000);
    waiting = class_item(13, 12, 3, 64, 5);
    send_item(13, waiting);
    wait_ptp(base + 50000);
    if (egress_of(12, waiting) != null) fail("port 12: class 3 frame left while its gate was closed");

    // Back by almost a second
    t_step = $realtime;
    ptp_add(-64'd999_999_000);
    expect_gate_status(12, 0, 0, 0, ALL_OPEN, "after a backward PTP step");
    wait_egress(12, waiting, 50.0, rec);
    if (rec == null || rec.t_start - t_step > 5000.0) fail("port 12: class 3 frame did not leave after the PTP step");

    // The next change starts the admin half, which holds the list of the mid-cycle case, with
    // the admin cycle time written last
    base = ptp_now() + 10000;
    gate_base(12, base);
    begin
      bit err;
      gate_command(12, err);
      if (err) fail("port 12: ConfigChange after a PTP step returned pslverr");
    end
    wait_ptp(base + 1000);
    expect_gate_status(12, 0, 1, 0, 8'hBF, "after restarting the admin half");
    for (int i = 0; i < 2; i++) begin
      wr(sched_reg(12, SCHED_LIST_INDEX), 32'h100 | 32'(i));
      wr(sched_reg(12, SCHED_LIST_CMD), 32'd1);
      rd(sched_reg(12, SCHED_LIST_GATES), value);
      if (value[7:0] !== (i == 0 ? 8'hBF : 8'hFF)) fail($sformatf("port 12: operational entry %0d gates %02x", i, value[7:0]));
    end
    run_base[12] = base;
    run_cycle[12] = 500000;
    run_list[12] = '{entry_of(OP_SET_GATES, 8'hBF, 10000), entry_of(OP_SET_GATES, ALL_OPEN, 15000)};

    // A forward step drops a pending change
    admin = list;
    begin
      gate_entry_t keep[$] = run_list[12];
      longint keep_base = run_base[12];
      gate_start(12, admin, 500000, ptp_now() + 200000);
      run_list[12] = keep;
      run_base[12] = keep_base;
      run_cycle[12] = 500000;
    end
    expect_gate_status(12, 1, 1, 0, 0, "with a change pending", 1);
    expect_irq_bit(ICN_IRQ_GATE_CHANGE, 1, "from the restart");
    ptp_set(ptp_now() + 2 * NS_PER_SEC);
    expect_gate_status(12, 0, 0, 0, ALL_OPEN, "after a forward PTP step");
    #250000;
    expect_gate_status(12, 0, 0, 0, ALL_OPEN, "after the dropped base time");
    expect_irq_bit(ICN_IRQ_GATE_CHANGE, 0, "after a dropped change");
    run_cycle[12] = 0;
  endtask

  // A frame that fits no window waits; QUEUE_MAX_SDU drops the next such frame at admission
  task case_never_fits();
    gate_entry_t list[$];
    longint base;
    line_item stuck, dropped, short_item;
    logic [31:0] depth;
    egress_record rec;

    list.push_back(entry_of(OP_SET_GATES, 8'hEF, 20000));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 1500));
    base = ptp_now() + 10000;
    gate_start(12, list, 21500, base);
    wait_ptp(base);
    stuck = class_item(13, 12, 4, 200, 6);
    send_item(13, stuck);
    #200000;
    rd(bqm_reg(12'h400 + 12'(4 * (8 * 12 + 4))), depth);
    if (depth[27:16] !== 1 || egress_of(12, stuck) != null)
      fail($sformatf("port 12: QUEUE_DEPTH %08x with a frame that never fits", depth));

    wr(max_sdu_reg(12, 4), 32'd150);
    dropped = class_item(13, 12, 4, 200, 7);
    short_item = class_item(13, 12, 4, 64, 8);
    send_item(13, dropped);
    send_item(13, short_item);
    #20000;
    expect_counter_value(12, ICN_MIB_DROP_BASE + ICN_RSN_TX_MAX_SDU, 1, "TX_MAX_SDU");
    rd(bqm_reg(12'h400 + 12'(4 * (8 * 12 + 4))), depth);
    if (depth[27:16] !== 2) fail($sformatf("port 12: QUEUE_DEPTH %08x after the drop", depth));

    // An open list lets both go, in order
    gates_open_all('{12});
    wait_egress(12, short_item, 50.0, rec);
    if (rec == null || egress_of(12, stuck) == null) fail("port 12: queued class 4 frames did not leave under an open list");
    wr(max_sdu_reg(12, 4), 32'd0);
  endtask

  // A gate closed only by a short entry still closes for the fit check. Trunk 13, no
  // preemption: class 4 is open for 10 us, then for 2 us more when the short entry is E2, and
  // closed by one entry of 40 or 72 ns. A 1,000-byte frame needs 1,074 byte times (8.592 us),
  // so its preamble may start no later than the open time less the need plus the allowance of
  // 400 ns, and it never runs into the short entry.
  task case_short_close();
    logic [31:0] overruns_before, overruns_after;
    longint intervals[3] = '{40, 40, 72};
    longint lead_entry[3] = '{0, 2000, 2000};
    longint need = 1074 * 8;
    read_counter(13, ICN_MIB_TX_OVERRUN, overruns_before);
    foreach (intervals[k]) begin
      gate_entry_t list[$];
      longint open_time = 10000 + lead_entry[k];
      longint cycle = open_time + intervals[k] + 10000;
      longint base = ptp_now() + 10000;
      list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 10000));
      if (lead_entry[k] > 0) list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, lead_entry[k]));
      list.push_back(entry_of(OP_SET_GATES, 8'hEF, intervals[k]));
      list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 10000));
      gate_start(13, list, cycle, base);
      for (int i = 0; i < 3; i++) begin
        line_item frame;
        egress_record rec;
        longint offset, window;
        // Its 8 us on the ingress trunk and the forwarding bring it in 3 to 6 us into entry 0
        wait_ptp(base + (2 * i + 2) * cycle + 3000 + 1500 * i - 9500);
        frame = class_item(12, 13, 4, 1000, 40 + 4 * k + i);
        send_item(12, frame);
        wait_egress(13, frame, 100.0, rec);
        if (rec == null) begin
          fail($sformatf("port 13: class 4 frame never left around a %0d ns closing entry", intervals[k]));
          continue;
        end
        offset = (ptp_of_sim(rec.t_start) - base) % cycle;
        window = offset >= open_time + intervals[k] ? open_time + intervals[k] : 0;
        if (offset - window > open_time - need + 400)
          fail($sformatf("port 13: 1,000-byte class 4 frame started %0d ns into %0d ns of open gate that a %0d ns entry closes",
                         offset - window, open_time, intervals[k]));
      end
    end
    read_counter(13, ICN_MIB_TX_OVERRUN, overruns_after);
    if (overruns_after != overruns_before)
      fail($sformatf("port 13: TX_OVERRUN went from %0d to %0d around short closing entries", overruns_before,
                     overruns_after));
    gates_open_all('{13});
  endtask

  // A change accepted while a frame is on the wire, whose swap closes its gate: TX_OVERRUN.
  // The frame is of express class 7, because hold rises ahead of a swap that closes a
  // preemptable class and would end that frame's fragment before the swap.
  task case_overrun();
    gate_entry_t list[$];
    line_item long_frame;
    longint base;
    int starts = agent(12).tx_starts;
    bit err;
    egress_record rec;

    list.push_back(entry_of(OP_SET_GATES, 8'h7F, 10000));
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 10000));
    gate_write_list(12, list);
    gate_admin(12, 20000, 2);
    long_frame = class_item(13, 12, 7, 1522, 9);
    send_item(13, long_frame);
    while (agent(12).tx_starts == starts) #8;
    base = ptp_now() + 4000;
    gate_base(12, base);
    gate_command(12, err);
    if (err) fail("port 12: ConfigChange during a frame returned pslverr");
    run_base[12] = base;
    run_cycle[12] = 20000;
    run_list[12] = list;
    wait_egress(12, long_frame, 50.0, rec);
    if (rec == null || ptp_of_sim(rec.t_start) > base || ptp_of_sim(rec.t_end) < base)
      fail("port 12: the long class 7 frame was not on the wire at the swap");
    expect_counter_value(12, ICN_MIB_TX_OVERRUN, 1, "TX_OVERRUN");
    gates_open_all('{12});
  endtask

  // Hold across swaps on trunk 12: a new list whose first entry is SetAndHoldMAC keeps it,
  // any other first entry releases it. Preemptable frames wait while it is asserted.
  task case_hold_swaps();
    gate_entry_t hold_list[$], keep_list[$], free_list[$];
    longint base;
    line_item express, preemptable;
    egress_record rec;
    logic [31:0] status, holds_before;

    // Earlier cases close preemptable classes, which raises hold too, so only this case's rise
    // is counted
    read_counter(12, ICN_MIB_MM_HOLD, holds_before);
    hold_list.push_back(entry_of(OP_HOLD, ALL_OPEN, 10000));
    hold_list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 10000));
    base = ptp_now() + 10000;
    gate_start(12, hold_list, 20000, base);
    wait_ptp(base + 30000);
    expect_gate_status(12, 0, 1, 1, ALL_OPEN, "under a SetAndHoldMAC list");
    mm_status(12, status);
    if (!status[4]) fail($sformatf("port 12: PORT_MM_STATUS %08x under hold", status));

    keep_list.push_back(entry_of(OP_HOLD, ALL_OPEN, 30000));
    keep_list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 10000));
    base = run_base[12] + ((ptp_now() - run_base[12]) / 20000 + 2) * 20000 + 5000;
    gate_start(12, keep_list, 40000, base);
    preemptable = class_item(13, 12, 0, 600, 10);
    send_item(13, preemptable);
    express = class_item(13, 12, 7, 64, 11);
    send_item(13, express);
    wait_ptp(base + 20000);
    expect_gate_status(12, 0, 1, 1, ALL_OPEN, "after a swap to a SetAndHoldMAC entry");
    if (egress_of(12, preemptable) != null) fail("port 12: preemptable frame started under hold");
    if (egress_of(12, express) == null) fail("port 12: express frame did not leave under hold");

    free_list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 30000));
    base = run_base[12] + ((ptp_now() - run_base[12]) / 40000 + 1) * 40000 + 15000;
    gate_start(12, free_list, 30000, base);
    wait_ptp(base + 2000);
    expect_gate_status(12, 0, 1, 0, ALL_OPEN, "after a swap to a SetGateStates entry");
    wait_egress(12, preemptable, 50.0, rec);
    if (rec == null || ptp_of_sim(rec.t_start) < base) fail("port 12: preemptable frame did not wait for the swap");
    expect_counter_value(12, ICN_MIB_MM_HOLD, longint'(holds_before) + 1, "MM_HOLD");
  endtask

  // Spur 0, class 1 preemptable. A 1,522-byte frame meets a 70 us window closed by
  // SetGateStates and never starts in it, and a 400-byte frame does the same under
  // SetAndHoldMAC. In a 300 us window closed by SetAndHoldMAC a 400-byte frame starts, hold cuts
  // it, and the wire is free at the close. A swap then releases the held frame, unless the new
  // list starts with SetAndHoldMAC.
  function void spur_window_list(int window_op, longint window, int close_op, output gate_entry_t list[$],
                                 output longint cycle);
    list.delete();
    list.push_back(entry_of(OP_RELEASE, 8'hFD, 200000));
    list.push_back(entry_of(window_op, ALL_OPEN, window));
    list.push_back(entry_of(close_op, 8'hFD, 300000));
    list.push_back(entry_of(OP_RELEASE, ALL_OPEN, 1500000));
    cycle = 200000 + window + 300000 + 1500000;
  endfunction

  // Log index of the first mPacket of the next preemptable frame from 'from' on, and of the
  // fragment that ends it; -1 while not seen
  function void frame_fragments(int port, int from, output int first, output int last);
    tb_mm::mm_port mp = tb_mm::port_of(port);
    first = -1;
    last = -1;
    for (int i = from; i < mp.log.size(); i++) begin
      if (mp.log[i].kind == tb_mm::PK_EXPRESS) continue;
      if (first < 0) first = i;
      if (mp.log[i].final_fragment) begin
        last = i;
        return;
      end
    end
  endfunction

  task wait_frame_end(int port, int from, real max_us, output int first, output int last);
    realtime deadline = $realtime + max_us * 1000.0;
    forever begin
      frame_fragments(port, from, first, last);
      if (last >= 0 || $realtime > deadline) break;
      #2000;
    end
    if (last < 0) fail($sformatf("port %0d: preemptable frame not completed within %0.0f us", port, max_us));
  endtask

  // The frame queued in entry 0 of a window list on spur 0 at base + 100 us. Frames of 400
  // bytes keep the spur cases short: one needs 335 byte times (268 us) whole, and still has
  // more than 64 bytes left when hold rises 118.4 us before a close 300 us after its start.
  task spur_window_frame(longint base, int index, int length, output int log_from);
    log_from = tb_mm::port_of(0).log.size();
    wait_ptp(base + 100000);
    send_item(13, class_item(13, 0, 1, length, index));
  endtask

  // The first fragment ended before the close, and the next one started at release
  task check_held_frame(int first, int last, longint close_at, longint release_at, string what);
    tb_mm::mm_port mp = tb_mm::port_of(0);
    if (first < 0 || last < 0) return;
    if (last == first) begin
      fail($sformatf("port 0: held frame sent whole (%s)", what));
      return;
    end
    if (mp.log[first].t_end > sim_of_ptp(close_at))
      fail($sformatf("port 0: first fragment still on the wire at the SetAndHoldMAC close (%s)", what));
    if (mp.log[first + 1].t_smd < sim_of_ptp(release_at) ||
        mp.log[first + 1].t_smd > sim_of_ptp(release_at) + 20000.0)
      fail($sformatf("port 0: continuation started %0.1f us from the release (%s)",
                     (mp.log[first + 1].t_smd - sim_of_ptp(release_at)) / 1000.0, what));
  endtask

  task case_spur_windows();
    gate_entry_t list[$], after_list[$];
    longint cycle, base, close_at, swap_at;
    int log_from, first, last;
    tb_mm::mm_port mp = tb_mm::port_of(0);
    logic [31:0] status;

    for (int variant = 0; variant < 3; variant++) begin
      case (variant)
        0: spur_window_list(OP_SET_GATES, 70000, OP_SET_GATES, list, cycle);
        1: spur_window_list(OP_SET_GATES, 70000, OP_HOLD, list, cycle);
        default: spur_window_list(OP_SET_GATES, 300000, OP_HOLD, list, cycle);
      endcase
      do gate_status(0, status); while (status[0]);
      base = ptp_now() + 20000;
      gate_start(0, list, cycle, base);
      close_at = base + 200000 + list[1].interval;
      spur_window_frame(base, 20 + variant, variant == 0 ? 1522 : 400, log_from);
      wait_ptp(close_at + 1000);

      if (variant < 2) begin
        frame_fragments(0, log_from, first, last);
        if (first >= 0) fail($sformatf("port 0: class 1 frame started in a 70 us window (variant %0d)", variant));
        after_list = '{entry_of(OP_RELEASE, ALL_OPEN, 100000)};
        swap_at = ptp_now() + 20000;
        gate_start(0, after_list, 100000, swap_at);
        wait_frame_end(0, log_from, 2500.0, first, last);
        if (first >= 0 && mp.log[first].t_start < sim_of_ptp(swap_at))
          fail($sformatf("port 0: class 1 frame did not wait for the open list (variant %0d)", variant));
      end else begin
        wait_frame_end(0, log_from, 2500.0, first, last);
        check_held_frame(first, last, close_at, close_at + 300000, "released by its list");
      end
    end
  endtask

  // A swap while the frame is held, to a list whose first entry is SetAndHoldMAC: hold stays
  // for its 100 us, then its SetAndReleaseMAC entry lets the continuation go
  task case_spur_swaps();
    gate_entry_t list[$], after_list[$];
    longint cycle, base, close_at, swap_at;
    int log_from, first, last;
    logic [31:0] status;

    for (int variant = 0; variant < 2; variant++) begin
      spur_window_list(OP_SET_GATES, 300000, OP_HOLD, list, cycle);
      do gate_status(0, status); while (status[0]);
      base = ptp_now() + 20000;
      gate_start(0, list, cycle, base);
      close_at = base + 500000;
      spur_window_frame(base, 30 + variant, 400, log_from);
      wait_ptp(close_at - 10000);
      swap_at = close_at + 150000;
      if (variant == 0) after_list = '{entry_of(OP_HOLD, ALL_OPEN, 100000), entry_of(OP_RELEASE, ALL_OPEN, 900000)};
      else after_list = '{entry_of(OP_SET_GATES, ALL_OPEN, 1000000)};
      gate_start(0, after_list, 1000000, swap_at);
      wait_frame_end(0, log_from, 2500.0, first, last);
      check_held_frame(first, last, close_at, variant == 0 ? swap_at + 100000 : swap_at,
                       variant == 0 ? "swap to a SetAndHoldMAC entry" : "swap to a SetGateStates entry");
    end
  endtask

  // Spur 0 and trunk 12 preemptable below class 7, with disableVerify
  task gate_cases_setup(int ports[$], longint time_ns);
    sched_setup(ports, time_ns);
    tb_model::set_option(tb_model::OPT_LATENCY, 5000000);
    case_reset_state();
    preempt_on(12, 0);
    preempt_on(0, 0);
    wr(port_reg(12, ICN_REG_PORT_PREEMPT), 32'h0000_007F);
    wr(port_reg(0, ICN_REG_PORT_PREEMPT), 32'h0000_007F);
    counters_all();
    wr(ICN_REG_IRQ_ENABLE, 32'(1) << ICN_IRQ_GATE_CHANGE);
  endtask

  // The directed cases run as two tests of about the same length, the spur windows with their
  // long frames on their own
  task test_gate_cases();
    gate_entry_t first[$];
    longint base, cycle;
    int ports[$] = '{0, 12, 13};

    gate_cases_setup(ports, 64'd3 * NS_PER_SEC + 64'd123_456_789);
    note("case: first list after reset");
    case_first_list(first, base, cycle);
    note("case: refused changes");
    case_refused();
    note("case: base time inside the old cycle");
    case_mid_cycle(first, base, cycle);
    note("case: PTP steps");
    case_ptp_steps();
    note("case: a frame that never fits");
    case_never_fits();
    note("case: overrun at a swap");
    case_overrun();
    note("case: a short entry that closes a gate");
    case_short_close();
    note("case: hold across swaps");
    case_hold_swaps();
    note("case: swaps while a spur frame is held");
    case_spur_swaps();

    gates_open_all(ports);
    drain(4000.0);
    foreach (ports[i]) gate_readback(ports[i]);
    check_overruns(12, 1);
  endtask

  task test_gate_spur();
    int ports[$] = '{0, 12, 13};

    gate_cases_setup(ports, 64'd3 * NS_PER_SEC + 64'd123_456_789);
    note("case: spur windows and held frames");
    case_spur_windows();

    gates_open_all(ports);
    drain(4000.0);
    foreach (ports[i]) gate_readback(ports[i]);
    check_overruns();
  endtask

  // ------------------------------------------------------------------------------------------
  // Credit-based shapers

  // Slopes for a reserved rate on a port rate, in 2^-20 bit per core cycle
  function longint idle_slope(real rate_bps);
    return longint'(rate_bps * 1048576.0 / 400.0e6);
  endfunction

  task cbs_set(int port, int traffic_class, real rate_bps, real port_bps, int hi_bits, int lo_bits);
    wr(sched_reg(port, SCHED_CBS_IDLE_SLOPE + 16 * traffic_class), 32'(idle_slope(rate_bps)));
    wr(sched_reg(port, SCHED_CBS_SEND_SLOPE + 16 * traffic_class), 32'(idle_slope(port_bps - rate_bps)));
    wr(sched_reg(port, SCHED_CBS_HI_CREDIT + 16 * traffic_class), 32'(hi_bits));
    wr(sched_reg(port, SCHED_CBS_LO_CREDIT + 16 * traffic_class), 32'(lo_bits));
  endtask

  // Credit in bits, from its read-back in units of 2^-12 bit
  task cbs_credit(int port, int traffic_class, output real bits);
    logic [31:0] value;
    rd(sched_reg(port, SCHED_CBS_CREDIT + 4 * traffic_class), value);
    bits = real'(signed'(value)) / 4096.0;
  endtask

  // Bits of class frames on the wire (preamble to FCS) per second, from the start of the
  // first to the start of the last of the records taken after index 'from'
  function real measured_rate(int port, int traffic_class, int from, output int frames);
    port_agent ag = agent(port);
    realtime t_first = -1, t_last = -1;
    longint bits = 0, last_bits = 0;
    frames = 0;
    for (int i = from; i < ag.egress.size(); i++) begin
      egress_record rec = ag.egress[i];
      if (rec.data.size() < 20 || rec.data[19] != 8'(traffic_class)) continue;
      if (t_first < 0) t_first = rec.t_start;
      t_last = rec.t_start;
      last_bits = 8 * (8 + rec.data.size());
      bits += last_bits;
      frames++;
    end
    if (frames < 2) return 0.0;
    return real'(bits - last_bits) / ((t_last - t_first) * 1.0e-9);
  endfunction

  // Frames whose payload names their class at byte 19 of the egress copy
  function line_item shaped_item(int src, int dst, int traffic_class, int length, int index);
    octets_t f = make_frame(sink_of(dst), mac_of(src, index % 16), length, 1, traffic_class, 0, 16'h88B5, gen);
    repeat (4) void'(f.pop_back());
    f[23] = 8'(traffic_class);
    append_fcs(f);
    return item_of(f);
  endfunction

  task cbs_send(int src, int dst, int traffic_class, int length, int index, int ipg);
    line_item item = shaped_item(src, dst, traffic_class, length, index);
    item.ipg = ipg;
    while (agent(src).queued >= 4) #200;
    send_item(src, item);
  endtask

  task check_rate(int port, int traffic_class, int from, real reserved);
    int frames;
    real rate = measured_rate(port, traffic_class, from, frames);
    note($sformatf("cbs_class%0d_mbps %0.3f over %0d frames, idleSlope for %0.0f Mb/s", traffic_class, rate / 1.0e6,
                   frames, reserved / 1.0e6));
    if (frames < 40 || rate > reserved * 1.01 || rate < reserved * 0.99)
      fail($sformatf("port %0d: class %0d measured %0.2f Mb/s over %0d frames, reserved %0.2f Mb/s", port,
                     traffic_class, rate / 1.0e6, frames, reserved / 1.0e6));
  endtask

  task test_cbs();
    int ports[$] = '{12};
    int from;
    real credit, peak, floor;
    gate_entry_t list[$];
    longint base;

    sched_setup(ports, 64'd11 * NS_PER_SEC);
    tb_model::set_option(tb_model::OPT_LATENCY, 2000000);
    for (int c = 0; c < 8; c++) wr(bqm_reg(ICN_REG_BQM_CLASS_LIMIT + 12'(4 * c)), 32'd400);

    // Bandwidth: class 5 reserved 100 Mb/s and offered 133, class 4 reserved 250 and offered
    // 300, class 1 unshaped. Each round of four frames takes 36 us on trunk 13.
    note("phase: measured bandwidth");
    cbs_set(12, 5, 100.0e6, 1.0e9, 200000, 200000);
    cbs_set(12, 4, 250.0e6, 1.0e9, 200000, 200000);
    wr(sched_reg(12, SCHED_CBS_ENABLE), 32'h30);
    from = agent(12).egress.size();
    for (int round = 0; round < 60; round++) begin
      cbs_send(13, 12, 5, 600, 4 * round, 12);
      cbs_send(13, 12, 4, 675, 4 * round + 1, 12);
      cbs_send(13, 12, 4, 675, 4 * round + 2, 12);
      cbs_send(13, 12, 1, 200, 4 * round + 3, 12 + 2070);
      if (round % 20 == 0) begin
        cbs_credit(12, 5, credit);
        cbs_credit(12, 4, credit);
      end
    end
    drain(3000.0);
    check_rate(12, 5, from, 100.0e6);
    check_rate(12, 4, from, 250.0e6);

    // Credit limits: a short class 5 frame arrives just after a class 1 frame has started and
    // waits behind it while its credit climbs to the high limit. A 1,522-byte class 5 frame
    // then takes the credit down to its low limit.
    // The credit left by the last phase is still below the new low limit, which only bounds
    // the decrease while sending, so the queue stays empty until it is back at 0.
    note("phase: credit limits");
    cbs_set(12, 5, 100.0e6, 1.0e9, 500, 2000);
    do begin
      #5000;
      cbs_credit(12, 5, credit);
    end while (credit < 0.0);
    peak = -1.0e9;
    floor = 1.0e9;
    fork
      for (int i = 0; i < 3; i++) begin
        cbs_send(13, 12, 1, 1522, 1000 + 4 * i, 12);
        cbs_send(13, 12, 1, 1522, 1001 + 4 * i, 12);
        cbs_send(13, 12, 5, 64, 1002 + 4 * i, 12);
        cbs_send(13, 12, 5, 1522, 1003 + 4 * i, 12);
      end
      repeat (300) begin
        #500;
        cbs_credit(12, 5, credit);
        if (credit > peak) peak = credit;
        if (credit < floor) floor = credit;
      end
    join
    note($sformatf("class 5 credit from %0.1f to %0.1f bits, limits -2000 and 500", floor, peak));
    if (peak > 501.0 || peak < 490.0) fail($sformatf("port 12: class 5 credit peaked at %0.1f bits, hiCredit 500", peak));
    if (floor < -2001.0 || floor > -1990.0) fail($sformatf("port 12: class 5 credit fell to %0.1f bits, loCredit 2000", floor));
    drain(3000.0);

    // A closing gate: class 5 open 30 us of every 60 us, its credit frozen while closed
    note("phase: shaper under a gate list");
    cbs_set(12, 5, 200.0e6, 1.0e9, 20000, 20000);
    list.push_back(entry_of(OP_SET_GATES, ALL_OPEN, 30000));
    list.push_back(entry_of(OP_SET_GATES, 8'hDF, 30000));
    base = ptp_now() + 10000;
    gate_start(12, list, 60000, base);
    wait_ptp(base);
    fork
      for (int i = 0; i < 30; i++) begin
        cbs_send(13, 12, 5, 400, 2000 + 2 * i, 1500);
        cbs_send(13, 12, 1, 300, 2001 + 2 * i, 500);
      end
      repeat (15) begin
        real first, second;
        longint x;
        int entry;
        wait_ptp(base + ((ptp_now() - base) / 60000 + 1) * 60000 + 35000);
        x = ptp_now();
        cbs_credit(12, 5, first);
        #20000;
        cbs_credit(12, 5, second);
        if (list_gates_at(list, base, 60000, x, entry) == 8'hDF && ptp_now() < x + 24000 &&
            (second - first > 1.0 || first - second > 1.0))
          fail($sformatf("port 12: class 5 credit moved from %0.1f to %0.1f while its gate was closed", first, second));
      end
    join
    gates_open_all(ports);
    drain(3000.0);
    gate_readback(12);
    check_overruns();
  endtask
