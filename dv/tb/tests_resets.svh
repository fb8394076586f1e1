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
        line_item first, early;
        #150000;
        first = first_after(SINK_A, 2, 64, 1, RX_RECOVERY_CYCLES + 1);
        early = first_after(SINK_A, 3, 64, 1, 9);
        send_item(2, first);
        send_item(3, early);
        core_reset(2000.0);
        fdb_static(SINK_A, 1, 15'h2000);
        read_counter(13, ICN_MIB_RX_FRAMES, value);
        if (value > 40) fail($sformatf("RX_FRAMES of port 13 is %0d shortly after the core reset", value));
        fdb_lookup(mac_of(9, 7), 1, found, value);
        if (found) fail("learned entry of spur 9 survived the core reset");
        expect_first_frame(first, 13);
        wait_item(early);
        if (!early.maybe_lost) fail($sformatf("test set-up: early frame of port 3 started on edge %0d", early.start_index));
        #200000;
        early_counts(3, early, 13, 0, 0);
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
    rx_reset_step(2, SINK_A, 200, 40, 20000.0, 35000.0);
    tx_reset_step(3, mac_of(3), 200, 30000.0, 20000.0);
    rx_reset_step(12, mac_of(13, 0), 1500, 300, 1000.0, 3000.0);
    tx_reset_step(13, mac_of(13, 0), 1500, 3000.0, 5000.0);
  endtask

  function line_item first_after(logic [47:0] da, int port, int length, bit after_walk, int clock_edge);
    line_item item = item_of(make_frame(da, mac_of(port, 5), length, -1, 0, 0, 16'h88B5, gen));
    item.after_walk = after_walk;
    item.start_edge = clock_edge;
    return item;
  endfunction

  // The first frame after the recovery window must be received and forwarded whole
  task expect_first_frame(line_item item, int dest);
    tb_model::expect_frame(dest, item.data);
    wait_item(item);
    if (item.start_index != RX_RECOVERY_CYCLES + 1 || item.maybe_lost)
      fail($sformatf("test set-up: first frame after recovery started on edge %0d", item.start_index));
    wait_expected(dest, 3000.0);
  endtask

  task early_counts(int port, line_item item, int dest, logic [31:0] rx_before, longint drops_before,
                    int seen = 0);
    logic [31:0] rx_after, value;
    longint drops_after = 0;
    int copies = 0;
    read_counter(port, ICN_MIB_RX_FRAMES, rx_after);
    for (int r = 1; r < ICN_RSN_COUNT; r++) begin
      read_counter(port, ICN_MIB_DROP_BASE + r, value);
      drops_after += value;
    end
    for (int i = seen; i < agent(dest).egress.size(); i++)
      if (agent(dest).egress[i].data == item.data) copies++;
    note($sformatf("port %0d: early frame on edge %0d, RX_FRAMES +%0d, drops +%0d, copies %0d", port,
                   item.start_index, rx_after - rx_before, drops_after - drops_before, copies));
    if (drops_after != drops_before) fail($sformatf("port %0d: early frame counted as a drop", port));
    if (rx_after - rx_before != copies || copies > 1)
      fail($sformatf("port %0d: early frame counted %0d times and forwarded %0d times", port,
                     rx_after - rx_before, copies));
  endtask

  // Receive reset with a frame started inside the recovery window: it is either received and
  // forwarded whole or leaves no count
  task check_early_frame(int port, line_item item, int dest);
    logic [31:0] rx_before, value;
    longint drops_before = 0;
    int seen = agent(dest).egress.size();
    read_counter(port, ICN_MIB_RX_FRAMES, rx_before);
    for (int r = 1; r < ICN_RSN_COUNT; r++) begin
      read_counter(port, ICN_MIB_DROP_BASE + r, value);
      drops_before += value;
    end
    line_reset(port, 0, 1);
    send_item(port, item);
    #(port < NUM_SPUR ? 3000.0 : 1000.0);
    line_reset(port, 0, 0);
    wait_item(item);
    if (!item.maybe_lost) fail($sformatf("test set-up: early frame of port %0d started on edge %0d", port, item.start_index));
    #(port < NUM_SPUR ? 200000 : 20000);
    early_counts(port, item, dest, rx_before, drops_before, seen);
  endtask

  // Receive reset in mid-frame, the burst ending inside the reset, then the first frame on the
  // first edge after recovery, then a frame started inside the recovery window
  task rx_reset_step(int port, logic [47:0] da, int length, int cut, real into_ns, real hold_ns);
    line_item item, first;
    int dest = 13;
    item = item_of(make_frame(da, mac_of(port), length, -1, 0, 0, 16'h88B5, gen));
    item.cut_at = cut;
    send_item(port, item);
    wait_rx_start(port);
    #(into_ns);
    line_reset(port, 0, 1);
    first = first_after(da, port, 64, 0, RX_RECOVERY_CYCLES + 1);
    send_item(port, first);
    #(hold_ns);
    if (!item.done) fail($sformatf("test set-up: cut burst of port %0d still on the line at the release", port));
    line_reset(port, 0, 0);
    expect_first_frame(first, dest);

    check_early_frame(port, first_after(da, port, 64, 0, port < NUM_SPUR ? 6 : 9), dest);
    send_wait(port, item_of(make_frame(da, mac_of(port), 66, -1, 0, 0, 16'h88B5, gen)));
  endtask

  // Transmit reset in mid-frame, frames forwarded during the reset, then a frame whose last byte
  // arrives as the reset is released: it is queued after the release and goes out whole
  task tx_reset_step(int port, logic [47:0] da, int length, real into_ns, real hold_ns);
    line_item item;
    send(12, make_frame(da, mac_of(12, 1), length, -1, 0, 0, 16'h88B5, gen));
    wait_tx_start(port, 50.0);
    #(into_ns);
    line_reset(port, 1, 1);
    send(12, make_frame(da, mac_of(12, 1), 64, -1, 0, 0, 16'h88B5, gen));
    send(12, make_frame(da, mac_of(12, 1), 70, -1, 0, 0, 16'h88B5, gen));
    wait_sent();
    #(hold_ns);
    item = item_of(make_frame(da, mac_of(12, 1), 64, -1, 0, 0, 16'h88B5, gen));
    tb_model::expect_frame(port, item.data);
    send_item(12, item);
    while (item.t_last == 0) #1;
    line_reset(port, 1, 0);
    send(12, make_frame(da, mac_of(12, 1), 72, -1, 0, 0, 16'h88B5, gen));
    wait_expected(port, 3000.0);
    wait_sent();
  endtask

  // Port resets and transmit/receive disable under load
  task test_reset_port();
    power_on();
    fdb_static(SINK_A, 1, 15'h1000);
    fdb_static(mac_of(1), 1, 15'h0002);
    fdb_static(mac_of(3), 1, 15'h0008);
    fdb_static(mac_of(13, 0), 1, 15'h2000);
    fdb_static(mac_of(12, 0), 1, 15'h1000);

    // Spur 1 loaded both ways, both its resets together
    fork
      stream(12, mac_of(1), 12, 100, 500.0);
      stream(1, SINK_A, 6, 80, 5000.0);
      begin
        #150000;
        line_reset(1, 0, 1);
        line_reset(1, 1, 1);
        #10000;
        line_reset(1, 0, 0);
        line_reset(1, 1, 0);
      end
    join
    stream(12, mac_of(1), 2, 64, 500.0);

    // Transmit disabled with a full queue, then enabled again
    stream(12, mac_of(3), 8, 100, 300.0);
    #150000;
    wr(port_reg(3, ICN_REG_PORT_CTRL), 32'h1);
    stream(12, mac_of(3), 2, 64, 300.0);
    #40000;
    wr(port_reg(3, ICN_REG_PORT_CTRL), 32'h3);
    begin
      octets_t f = make_frame(mac_of(3), mac_of(12, 2), 64, -1, 0, 0, 16'h88B5, gen);
      tb_model::expect_frame(3, f);
      send(12, f);
      wait_expected(3, 500.0);
    end
    stream(12, mac_of(3), 2, 64, 300.0);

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

    // Transmit enable brings spur 3 back without a re-enable
    expect_counter(3, ICN_MIB_TX_REENABLE, 0);
    expect_counter(3, ICN_MIB_TX_CUTOFF, 0);
  endtask

  // Trunk transmit reset released just before a frame is forwarded to the trunk

  // Three core cycles after the release, plus one for a release inside the setup time
  localparam real TX_RESET_END_NS = 10.0;
  localparam logic [47:0] RELEASE_DA = 48'h0200_5E10_0D07;

  // One frame from trunk 12 to trunk 13 while trunk 13 is down, brought up offset_ns after the
  // last byte of the frame, either by its transmit reset or by PORT_CTRL. The frame is either
  // sent whole or counted once as PORT_DOWN.
  task release_trial(bit by_reset, real offset_ns, output real actual_ns, output bit sent);
    line_item item;
    logic [31:0] down_before, down_after;
    int seen = agent(13).egress.size();
    int whole = 0, cut = 0;

    read_counter(13, ICN_MIB_DROP_BASE + ICN_RSN_PORT_DOWN, down_before);
    if (by_reset) line_reset(13, 1, 1);
    else wr(port_reg(13, ICN_REG_PORT_CTRL), 32'h1);
    #2000;
    item = item_of(make_frame(RELEASE_DA, mac_of(12, 3), 64, -1, 0, 0, 16'h88B5, gen));
    send_item(12, item);
    while (item.t_last == 0) #0.5;

    // A write takes effect on the clock edge that completes it, half a core cycle before it returns
    if (by_reset) begin
      if (item.t_last + offset_ns > $realtime) #(item.t_last + offset_ns - $realtime);
      line_reset(13, 1, 0);
      actual_ns = $realtime - item.t_last;
    end else begin
      if (item.t_last + offset_ns - 4.0 > $realtime) #(item.t_last + offset_ns - 4.0 - $realtime);
      wr(port_reg(13, ICN_REG_PORT_CTRL), 32'h3);
      actual_ns = $realtime - 1.25 - item.t_last;
    end
    #4000;

    read_counter(13, ICN_MIB_DROP_BASE + ICN_RSN_PORT_DOWN, down_after);
    for (int i = seen; i < agent(13).egress.size(); i++) begin
      egress_record rec = agent(13).egress[i];
      if (rec.tx_er || rec.abandoned) cut++;
      else if (rec.data == item.data) whole++;
    end
    sent = whole == 1;
    if (!(whole == 1 && down_after == down_before) && !(whole == 0 && down_after == down_before + 1) || cut != 0)
      fail($sformatf("%s release %0.1f ns after the last byte: %0d whole copies, %0d cut bursts, PORT_DOWN +%0d",
                     by_reset ? "reset" : "enable", actual_ns, whole, cut, down_after - down_before));
  endtask

  // Sweeps the release over the frame and returns the smallest release offset that dropped it
  task release_sweep(bit by_reset, real from_ns, real to_ns, real step_ns, output real dropped_ns,
                     output real sent_ns, output int trials);
    dropped_ns = -1.0;
    sent_ns = -1.0;
    trials = 0;
    for (real offset = from_ns; offset <= to_ns; offset += step_ns) begin
      real actual;
      bit sent;
      release_trial(by_reset, offset, actual, sent);
      trials++;
      if (sent && actual > sent_ns) sent_ns = actual;
      if (!sent && (dropped_ns < 0 || actual < dropped_ns)) dropped_ns = actual;
    end
  endtask

  // Stop flag and stream count of the background traffic. They live in the class because a
  // process forked with join_none works on copies of the task's locals under Verilator.
  bit release_stop;
  int release_streams;

  // A transmit enable through PORT_CTRL gives the reference: it takes effect on one known clock
  // edge, so the last offset at which it still saves the frame marks when the frame is
  // forwarded. A reset release at the same offset must save the frame too, within the time the
  // reset takes to end.
  task test_reset_tx_release();
    real coarse_drop, coarse_sent, enable_drop, enable_sent, reset_drop, reset_sent;
    int trials, total = 0;
    logic [31:0] status;

    power_on();
    fdb_static(RELEASE_DA, 1, 15'h2000);
    fdb_static(mac_of(12, 0), 1, 15'h1000);
    agent(13).keep_egress = 1;
    release_stop = 0;
    release_streams = 0;

    fork
      begin
        while (!release_stop) begin
          send(13, make_frame(mac_of(12, 0), mac_of(13, 1), 500, -1, 0, 0, 16'h88B5, gen));
          while (agent(13).queued > 1) #200;
          #2000;
        end
      end
      for (int p = 0; p < 4; p++)
        fork
          automatic int port = p;
          begin
            release_streams++;
            while (!release_stop) begin
              send(port, make_frame(mac_of(12, 0), mac_of(port, 1), 64, -1, 0, 0, 16'h88B5, gen));
              while (agent(port).queued > 0) #1000;
              #(real'(gen.range(20000, 60000)));
            end
            release_streams--;
          end
        join_none
      begin
        // The trunk goes down in mid-frame first
        send(12, make_frame(RELEASE_DA, mac_of(12, 2), 1500, -1, 0, 0, 16'h88B5, gen));
        wait_tx_start(13, 50.0);
        #3000;
        line_reset(13, 1, 1);
        #100;
        rd(port_reg(13, ICN_REG_PORT_STATUS), status);
        if (!status[3]) fail($sformatf("trunk 13: PORT_STATUS %08x during the transmit reset", status));

        // Access in the first cycle after the reset ends
        @(posedge vif.clk_core);
        #0.3;
        line_reset(13, 1, 0);
        #(TX_RESET_END_NS);
        @(posedge vif.clk_core);
        rd(port_reg(13, ICN_REG_PORT_STATUS), status);
        if (status[3] || status[1])
          fail($sformatf("trunk 13: PORT_STATUS %08x in the first access after the transmit reset ended", status));
        #4000;

        release_sweep(0, 10.0, 1200.0, 20.0, coarse_drop, coarse_sent, trials);
        total += trials;
        if (coarse_drop < 0) begin
          fail("the enable sweep never dropped the frame, so the forwarding point was not found");
        end else begin
          real from = coarse_drop - 160.0;
          if (from < 10.0) from = 10.0;
          release_sweep(0, coarse_drop - 30.0, coarse_drop + 10.0, 2.5, enable_drop, enable_sent, trials);
          total += trials;
          release_sweep(1, from, coarse_drop + 30.0, 2.5, reset_drop, reset_sent, trials);
          total += trials;
          note($sformatf("trunk 13, %0d trials: enable saves the frame up to %0.1f ns after its last byte and drops it from %0.1f ns; reset release saves it up to %0.1f ns and drops it from %0.1f ns",
                         total, enable_sent, enable_drop, reset_sent, reset_drop));
          if (enable_drop < 0) fail("the fine enable sweep never dropped the frame");
          else if (reset_drop < 0) fail("trunk 13: frames forwarded during the transmit reset were sent");
          // The last enable that saves the frame marks the cycle the frame is forwarded in, and a
          // reset released at least TX_RESET_END_NS before it must save the frame as well.
          else if (reset_drop < enable_sent - TX_RESET_END_NS)
            fail($sformatf("trunk 13: frames forwarded up to %0.1f ns after the transmit reset release are dropped as PORT_DOWN",
                           enable_sent - reset_drop));
        end
        release_stop = 1;
      end
    join

    // The host poller is a child of this process too, so the spur streams are counted rather
    // than waited for with wait fork
    while (release_streams > 0) #1000;
    drain(3000.0, 100.0);
  endtask

  // Receive resets just after the end of an ordinary frame

  localparam logic [47:0] RX_END_DA = 48'h0200_5E10_0D0E;

  // Where the reset falls after rx_dv drops, in receive clocks: before the end is written into
  // the FIFO, between that edge and four clocks, and past four clocks
  localparam int RESET_BEFORE_WRITE = 0;
  localparam int RESET_EITHER = 1;
  localparam int RESET_PAST_END = 2;

  function real rx_clock_ns(int port);
    return port < NUM_SPUR ? 400.0 : 8.0;
  endfunction

  // One frame with the reset placed after its end. Returns the frame for later checks.
  task rx_end_case(int port, int length, int place, int index, output line_item item);
    real clock = rx_clock_ns(port);
    real delay;
    item = item_of(make_frame(RX_END_DA, mac_of(port, index), length, -1, 0, 0, 16'h88B5, gen));
    if (place != RESET_BEFORE_WRITE) tb_model::expect_frame(13, item.data);
    send_item(port, item);
    wait_rx_start(port);
    while (rx_dv_of(port)) #(port < NUM_SPUR ? 20.0 : 0.5);

    // rx_dv falls on a falling edge. The first rising edge samples it low half a clock later,
    // and the second writes the end into the FIFO.
    case (place)
      RESET_BEFORE_WRITE: delay = clock;
      RESET_EITHER: delay = 2.5 * clock;
      default: delay = 4.0 * clock + (port < NUM_SPUR ? 200.0 : 4.0);
    endcase
    #(delay);
    line_reset_pulse(port, 0, port < NUM_SPUR ? 1000.0 : 40.0);
    wait_item(item);
    #(port < NUM_SPUR ? 20000.0 : 2000.0);

    // The frame between may be dropped
    if (place == RESET_EITHER) begin
      int at = -1;
      foreach (tb_model::expected[13][i]) if (at < 0 && tb_model::expected[13][i] == item.data) at = i;
      if (at >= 0) tb_model::expected[13].delete(at);
    end
  endtask

  // A frame from trunk 13 to the SA of a discarded frame is flooded, because the discarded
  // frame never taught the FDB its SA
  task flood_to(int port, line_item dropped);
    logic [47:0] sa;
    octets_t f;
    for (int i = 0; i < 6; i++) sa[47 - 8 * i -: 8] = dropped.data[6 + i];
    f = make_frame(sa, mac_of(13, 40 + port), 64, -1, 0, 0, 16'h88B5, gen);
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK - 1; p++) tb_model::expect_frame(p, f);
    send(13, f);
    wait_expected(port, 200.0);
  endtask

  task test_reset_rx_end();
    int ports[2] = '{2, 12};
    logic [31:0] rx_before, reset_before, rx_after, reset_after;
    line_item item;

    power_on();
    fdb_static(RX_END_DA, 1, 15'h2000);
    tb_model::strict[13] = 1;

    foreach (ports[k]) begin
      int port = ports[k];
      int index = 10 * k;
      bit spur = port < NUM_SPUR;

      read_counter(port, ICN_MIB_RX_FRAMES, rx_before);
      read_counter(port, ICN_MIB_DROP_BASE + ICN_RSN_RX_RESET, reset_before);

      rx_end_case(port, 64, RESET_BEFORE_WRITE, index, item);
      flood_to(port, item);
      rx_end_case(port, spur ? 90 : 600, RESET_BEFORE_WRITE, index + 1, item);
      rx_end_case(port, 64, RESET_PAST_END, index + 2, item);
      rx_end_case(port, spur ? 90 : 600, RESET_PAST_END, index + 3, item);
      wait_expected(13, 500.0);
      rx_end_case(port, 64, RESET_EITHER, index + 4, item);

      read_counter(port, ICN_MIB_RX_FRAMES, rx_after);
      read_counter(port, ICN_MIB_DROP_BASE + ICN_RSN_RX_RESET, reset_after);
      note($sformatf("port %0d: RX_FRAMES +%0d, RX_RESET +%0d over two resets before the FIFO write, two past the end and one between",
                     port, rx_after - rx_before, reset_after - reset_before));
      if (rx_after - rx_before < 2 || rx_after - rx_before > 3 || reset_after - reset_before < 2 ||
          reset_after - reset_before > 3 || rx_after - rx_before + reset_after - reset_before != 5)
        fail($sformatf("port %0d: RX_FRAMES +%0d and RX_RESET +%0d, expected 2 and 2 plus the frame between",
                       port, rx_after - rx_before, reset_after - reset_before));
    end
    drain(3000.0, 100.0);
  endtask
