// Timestamp test of tb_env

  // Region 9
  localparam int TS_RX_SEC_HI  = 'h000;
  localparam int TS_RX_SEC_LO  = 'h004;
  localparam int TS_RX_NS      = 'h008;
  localparam int TS_TX_STATUS  = 'h010;
  localparam int TS_TX_SEC_HI  = 'h014;
  localparam int TS_TX_SEC_LO  = 'h018;
  localparam int TS_TX_NS      = 'h01C;
  localparam int TS_TX_INFO    = 'h020;
  localparam int TS_TX_POP     = 'h024;
  localparam int TS_TX_NEXT    = 'h028;
  localparam int TS_RX_LATENCY = 'h100;
  localparam int TS_TX_LATENCY = 'h104;

  function logic [15:0] ts_reg(int offset);
    return 16'h9000 + 16'(offset);
  endfunction

  // Exact PTP time at a rising core clock edge: the bus value, and the fraction told by the
  // next step of the bus (2 after a whole nanosecond, 3 after a half). At the nominal rate the
  // exact time then runs one nanosecond per nanosecond from that edge.
  longint  ts_ref_ns;
  real     ts_ref_fraction;
  realtime ts_ref_sim;

  task ts_reference();
    longint first, second;
    @(negedge vif.clk_core);
    first = longint'(vif.ptp_time_sec) * NS_PER_SEC + longint'(vif.ptp_time_ns);
    ts_ref_sim = $realtime - 1.25;
    @(negedge vif.clk_core);
    second = longint'(vif.ptp_time_sec) * NS_PER_SEC + longint'(vif.ptp_time_ns);
    ts_ref_ns = first;
    ts_ref_fraction = second - first == 3 ? 0.5 : 0.0;
    if (second - first != 2 && second - first != 3)
      fail($sformatf("PTP time bus stepped by %0d ns in one cycle at the nominal rate", second - first));
  endtask

  // Timestamp less the exact PTP time at an instant on the medium
  function real ts_error(longint stamp, realtime t_medium);
    return real'(stamp - ts_ref_ns) - ts_ref_fraction - real'(t_medium - ts_ref_sim);
  endfunction

  real ts_worst_ns;
  int  ts_checked;
  int  ts_phase_bins[10];

  // The phase of the line clock edge within the core cycle is counted in ten bins
  function void ts_score(string what, longint stamp, realtime t_sfd, realtime t_medium);
    real error = ts_error(stamp, t_medium);
    real size = error < 0 ? -error : error;
    real phase = t_sfd - ts_ref_sim;
    ts_checked++;
    ts_phase_bins[int'((phase - 2.5 * $floor(phase / 2.5)) / 0.25) % 10]++;
    if (size > ts_worst_ns) ts_worst_ns = size;
    debug($sformatf("%s: timestamp %0d.%09d, error %0.3f ns", what, stamp / NS_PER_SEC, stamp % NS_PER_SEC, error));
    if (size > 2.5)
      fail($sformatf("%s: timestamp %0d.%09d is %0.3f ns from the exact time", what, stamp / NS_PER_SEC,
                     stamp % NS_PER_SEC, error));
  endfunction

  // PHY latencies of every line port, random with a fraction, programmed and emulated
  task ts_latencies();
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
      port_agent ag = agent(p);
      int rx_value = gen.range(0, 600 * 65536);
      int tx_value = gen.range(0, 600 * 65536);
      ag.rx_latency = real'(rx_value) / 65536.0;
      ag.tx_latency = real'(tx_value) / 65536.0;
      wr(ts_reg(TS_RX_LATENCY + 8 * p), 32'(rx_value));
      wr(ts_reg(TS_TX_LATENCY + 8 * p), 32'(tx_value));
    end
    #2000;
  endtask

  // Extracts every ready frame with its receive timestamp, read before the data so that the
  // model checks it as well
  task ts_extract(line_item sent[$], ref int received);
    logic [31:0] status, word, sec_hi, sec_lo, ns;
    octets_t data;
    forever begin
      rd(host_reg(ICN_REG_HOST_RX_STATUS), status);
      if (!status[0]) break;
      rd(ts_reg(TS_RX_SEC_HI), sec_hi);
      rd(ts_reg(TS_RX_SEC_LO), sec_lo);
      rd(ts_reg(TS_RX_NS), ns);
      data.delete();
      for (int i = 0; i < (int'(status[14:4]) + 3) / 4; i++) begin
        rd(host_reg(ICN_REG_HOST_RX_DATA), word);
        for (int b = 0; b < 4; b++) if (data.size() < status[14:4]) data.push_back(word[8*b +: 8]);
      end
      wr(host_reg(ICN_REG_HOST_RX_POP), 32'd1);
      host_frames++;
      received++;
      tb_model::host_rx(data, int'(status[19:16]));

      if (!ns[31]) fail($sformatf("HOST_RX_TS_NS %08x without its valid bit", ns));
      if (ns[29:0] >= NS_PER_SEC) fail($sformatf("HOST_RX_TS_NS %08x not normalised", ns));
      begin
        bit found = 0;
        foreach (sent[i])
          if (sent[i].data == data) begin
            longint stamp = longint'({sec_hi[15:0], sec_lo}) * NS_PER_SEC + longint'(ns[29:0]);
            ts_score($sformatf("receive on port %0d", status[19:16]), stamp, sent[i].t_sfd, sent[i].t_medium);
            found = 1;
            break;
          end
        if (!found) fail($sformatf("extracted frame from port %0d was never sent: %s", status[19:16], hex(data)));
      end
    end
  endtask

  // Injection with TS_REQ; data without FCS
  task ts_inject(octets_t data, logic [14:0] mask);
    logic [31:0] word;
    bit err;
    do rd(host_reg(ICN_REG_HOST_TX_STATUS), word); while (word[0]);
    apb.write(host_reg(ICN_REG_HOST_TX_CTRL), {12'(data.size()), 1'b1, 3'd0, 1'b0, mask}, err);
    if (err) fail("HOST_TX_CTRL with TS_REQ returned pslverr");
    for (int i = 0; i < (data.size() + 3) / 4; i++) begin
      word = 0;
      for (int b = 0; b < 4; b++) if (4 * i + b < data.size()) word[8*b +: 8] = data[4*i + b];
      apb.wr(host_reg(ICN_REG_HOST_TX_DATA), word);
    end
  endtask

  function egress_record ts_egress(int port, octets_t data);
    port_agent ag = agent(port);
    for (int i = ag.egress.size() - 1; i >= 0; i--) begin
      octets_t d = ag.egress[i].data;
      if (d.size() == data.size() + 4 && d[0:data.size() - 1] == data) return ag.egress[i];
    end
    return null;
  endfunction

  // PTP event frame of random content with a version 2 header, so the egress check can read
  // its message type. The message type is random as well, so the frame must be at least
  // 82 bytes long to hold the body of every type (Announce is the longest).
  localparam int PTP_MIN_LENGTH = 82;

  function octets_t ptp_frame(logic [47:0] da, logic [47:0] sa, int length);
    octets_t data = make_frame(da, sa, length, -1, 0, 0, 16'h88F7, gen);
    int      message_length = length - 18;
    repeat (4) void'(data.pop_back());
    data[15] = 8'h02;
    data[16] = 8'(message_length >> 8);
    data[17] = 8'(message_length);
    append_fcs(data);
    return data;
  endfunction

  task test_timestamps();
    line_item sent[$];
    int received = 0;
    int per_port = 10;
    int frames_tx = 12;
    realtime deadline;
    logic [31:0] value;

    max_errors = 1000;
    power_on();
    ptp_sample_now();
    ptp_set(64'd5 * NS_PER_SEC + 64'd999_000_000);
    ts_reference();
    ts_latencies();

    // Receive: trapped frames of random length and spacing from every spur and trunk
    note("phase: receive timestamps");
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++)
      for (int i = 0; i < per_port; i++) begin
        line_item item = item_of(ptp_frame(TRAP_DA, mac_of(p, i), gen.range(PTP_MIN_LENGTH, 118)),
                                 12 + gen.range(0, 40));
        sent.push_back(item);
        send_item(p, item);
      end
    deadline = $realtime + 3000000.0;
    while (received < sent.size() && $realtime < deadline) begin
      #5000;
      ts_extract(sent, received);
    end
    if (received != sent.size()) fail($sformatf("%0d of %0d trapped frames extracted", received, sent.size()));
    foreach (sent[i])
      if (sent[i].t_sfd == 0) fail($sformatf("PHY model gave no SFD time for frame %0d", i));
    rd(ts_reg(TS_RX_NS), value);
    if (value !== 0) fail($sformatf("HOST_RX_TS_NS %08x with no frame ready", value));

    // Transmit: each injected frame goes to every spur and trunk and adds 14 entries
    note("phase: transmit timestamps");
    for (int f = 0; f < frames_tx; f++) begin
      octets_t data = ptp_frame(BROADCAST, mac_of(HOST_PORT, f), gen.range(PTP_MIN_LENGTH, 108));
      logic [31:0] next_tag, status, sec_hi, sec_lo, ns, info;
      int seen = 0;
      repeat (4) void'(data.pop_back());
      rd(ts_reg(TS_TX_NEXT), next_tag);
      ts_inject(data, 15'h3FFF);
      deadline = $realtime + 200000.0;
      do begin
        #5000;
        rd(ts_reg(TS_TX_STATUS), status);
      end while (status[12:8] < NUM_SPUR + NUM_TRUNK && $realtime < deadline);
      if (status[12:8] != NUM_SPUR + NUM_TRUNK || status[23:16] != 0)
        fail($sformatf("HOST_TX_TS_STATUS %08x after a frame sent on 14 ports", status));

      // An entry comes at the SFD, the egress record at the end of the frame
      for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++)
        while (ts_egress(p, data) == null && $realtime < deadline) #2000;
      rd(ICN_REG_IRQ_STATUS, value);
      if (!value[ICN_IRQ_TX_TS]) fail("TX_TS interrupt status clear after transmit timestamps were added");
      wr(ICN_REG_IRQ_STATUS, 32'(1) << ICN_IRQ_TX_TS);

      while (status[0]) begin
        egress_record rec;
        rd(ts_reg(TS_TX_SEC_HI), sec_hi);
        rd(ts_reg(TS_TX_SEC_LO), sec_lo);
        rd(ts_reg(TS_TX_NS), ns);
        rd(ts_reg(TS_TX_INFO), info);
        wr(ts_reg(TS_TX_POP), 32'd1);
        seen++;
        if (info[15:8] !== next_tag[7:0])
          fail($sformatf("transmit timestamp tag %0d, expected %0d", info[15:8], next_tag[7:0]));
        rec = ts_egress(int'(info[3:0]), data);
        if (rec == null) fail($sformatf("transmit timestamp for port %0d, where the frame was not seen", info[3:0]));
        else if (rec.t_sfd == 0) fail($sformatf("PHY model of port %0d gave no SFD time", info[3:0]));
        else ts_score($sformatf("transmit on port %0d", info[3:0]),
                      longint'({sec_hi[15:0], sec_lo}) * NS_PER_SEC + longint'(ns[29:0]), rec.t_sfd, rec.t_medium);
        rd(ts_reg(TS_TX_STATUS), status);
      end
      if (seen != NUM_SPUR + NUM_TRUNK) fail($sformatf("%0d transmit timestamps for a frame sent on 14 ports", seen));
    end

    $display("timestamp_worst_cycles %0.3f", ts_worst_ns / 2.5);
    note($sformatf("%0d timestamps checked, worst %0.3f ns", ts_checked, ts_worst_ns));
    begin
      int phases_hit = 0;
      foreach (ts_phase_bins[i]) if (ts_phase_bins[i] > 0) phases_hit++;
      note($sformatf("timestamp points fell in %0d of 10 phase bins of the core clock", phases_hit));
      if (phases_hit < 10) fail("timestamp points did not cover every phase of the core clock");
    end
    if (ts_checked < per_port * (NUM_SPUR + NUM_TRUNK) + frames_tx * (NUM_SPUR + NUM_TRUNK))
      fail($sformatf("only %0d timestamps checked", ts_checked));
  endtask
