// Stream filtering and policing tests of tb_env

  // Region 11
  localparam logic [11:0] QCI_FILTER_SELECT = 12'h000;
  localparam logic [11:0] QCI_GATE_SELECT   = 12'h004;
  localparam logic [11:0] QCI_METER_SELECT  = 12'h008;
  localparam logic [11:0] QCI_FILTER_KEY    = 12'h100;
  localparam logic [11:0] QCI_FILTER_CTRL   = 12'h104;
  localparam logic [11:0] QCI_FILTER_STATUS = 12'h108;
  localparam logic [11:0] QCI_FILTER_COUNT  = 12'h120;
  localparam logic [11:0] QCI_GATE_CTRL     = 12'h200;
  localparam logic [11:0] QCI_GATE_STATUS   = 12'h204;
  localparam logic [11:0] QCI_GATE_CMD      = 12'h208;
  localparam logic [11:0] QCI_BASE_SEC_LO   = 12'h214;
  localparam logic [11:0] QCI_BASE_NS       = 12'h218;
  localparam logic [11:0] QCI_CYCLE_TIME    = 12'h21C;
  localparam logic [11:0] QCI_LIST_LEN      = 12'h220;
  localparam logic [11:0] QCI_ENTRY         = 12'h280;
  localparam logic [11:0] QCI_METER_CIR     = 12'h400;
  localparam logic [11:0] QCI_METER_CBS     = 12'h404;
  localparam logic [11:0] QCI_METER_EIR     = 12'h408;
  localparam logic [11:0] QCI_METER_EBS     = 12'h40C;
  localparam logic [11:0] QCI_METER_CTRL    = 12'h410;
  localparam logic [11:0] QCI_METER_STATUS  = 12'h414;

  localparam int RSN_MAX_SDU = 14, RSN_BLOCKED = 15, RSN_GATE_CLOSED = 16, RSN_METER_RED = 17;
  localparam int QC_MATCHING = 0, QC_PASSING = 1, QC_NOT_PASSING = 2, QC_PASSING_SDU = 3,
                 QC_NOT_PASSING_SDU = 4, QC_RED = 5;

  function logic [15:0] qci_reg(logic [11:0] offset);
    return 16'hB000 + 16'(offset);
  endfunction

  task qci_filter(int index, int handle, bit any_handle, int pcp_value, bit any_priority, int max_sdu, int gate,
                  int meter = -1, bit blocked_enable = 0);
    wr(qci_reg(QCI_FILTER_SELECT), 32'(index));
    wr(qci_reg(QCI_FILTER_KEY), {12'd0, any_priority, 3'(pcp_value), any_handle, 7'(handle), 7'd0, 1'b1});
    wr(qci_reg(QCI_FILTER_CTRL), {blocked_enable, meter >= 0, 6'(meter < 0 ? 0 : meter), 4'd0, 4'(gate), 5'd0,
                                  11'(max_sdu)});
  endtask

  task qci_counts(int index, int want[6], string what);
    logic [31:0] value;
    string names[6] = '{"MATCHING", "PASSING", "NOT_PASSING", "PASSING_SDU", "NOT_PASSING_SDU", "RED"};
    wr(qci_reg(QCI_FILTER_SELECT), 32'(index));
    for (int c = 0; c < 6; c++) begin
      rd(qci_reg(QCI_FILTER_COUNT + 12'(4 * c)), value);
      if (want[c] >= 0 && value != want[c])
        fail($sformatf("%s: filter %0d counts %0d %s, expected %0d", what, index, value, names[c], want[c]));
    end
  endtask

  task expect_drop_count(int port, int reason, int earlier, int added, string what);
    logic [31:0] value;
    read_counter(port, 32 + reason, value);
    if (int'(value) - earlier != added)
      fail($sformatf("%s: drop reason %0d of port %0d rose by %0d, expected %0d", what, reason, port,
                     int'(value) - earlier, added));
  endtask

  realtime ptp_origin;

  task ptp_to_model();
    @(negedge vif.clk_core);
    tb_model::ptp_sample(longint'(vif.ptp_time_sec), longint'(vif.ptp_time_ns));
  endtask

  // PTP time set to sec seconds, then a sample for the model once it shows
  task qci_ptp_set(int sec);
    wr(time_reg(ICN_REG_TIME_SET_SEC_HI), 32'd0);
    wr(time_reg(ICN_REG_TIME_SET_SEC_LO), 32'(sec));
    wr(time_reg(ICN_REG_TIME_SET_NS), 32'd0);
    wr(time_reg(ICN_REG_TIME_CMD), 32'd2);
    #200;
    ptp_to_model();
    ptp_origin = $realtime - real'(vif.ptp_time_ns);
  endtask

  // The four drop reasons at the top, and the blocked and closed latches with their clears
  task qci_case_reasons();
    int counts_before[4];
    int want[6];
    logic [31:0] value;
    octets_t f;

    note("case: every drop reason of stream filtering");
    for (int r = 0; r < 4; r++) begin
      read_counter(12, 32 + RSN_MAX_SDU + r, value);
      counts_before[r] = int'(value);
    end
    fdb_static(listener(20), 1, 15'h0001);
    qci_filter(1, 0, 1, 0, 0, 200, 0, -1, 1);
    qci_filter(2, 0, 1, 1, 0, 0, 1);
    qci_filter(3, 0, 1, 2, 0, 0, 0, 1);
    wr(qci_reg(QCI_GATE_SELECT), 32'd1);
    wr(qci_reg(QCI_GATE_CTRL), 32'h100);
    wr(qci_reg(QCI_METER_SELECT), 32'd1);
    wr(qci_reg(QCI_METER_CBS), 32'd300);
    wr(qci_reg(QCI_METER_CTRL), 32'h8);
    #10000;

    // Priority 0: maximum SDU 200 with the blocked latch
    send_and_settle(12, make_frame(listener(20), mac_of(12, 20), 100, 1, 0, 0, 16'h88B5, gen));
    send_and_settle(12, make_frame(listener(20), mac_of(12, 20), 300, 1, 0, 0, 16'h88B5, gen));
    send_and_settle(12, make_frame(listener(20), mac_of(12, 20), 100, 1, 0, 0, 16'h88B5, gen));
    wr(qci_reg(QCI_FILTER_SELECT), 32'd1);
    rd(qci_reg(QCI_FILTER_STATUS), value);
    if (value[0] !== 1'b1) fail("reasons case: filter 1 not blocked after an oversize frame");
    wr(qci_reg(QCI_FILTER_STATUS), 32'd1);
    rd(qci_reg(QCI_FILTER_STATUS), value);
    if (value[0] !== 1'b0) fail("reasons case: blocked state not cleared by writing 1");
    send_and_settle(12, make_frame(listener(20), mac_of(12, 20), 100, 1, 0, 0, 16'h88B5, gen));
    want = '{4, 2, 0, 2, 2, 0};
    qci_counts(1, want, "reasons case");

    // Priority 1: gate 1 closed, closed-due-to-invalid-rx latched and cleared
    send_and_settle(12, make_frame(listener(20), mac_of(12, 21), 80, 1, 1, 0, 16'h88B5, gen));
    wr(qci_reg(QCI_GATE_SELECT), 32'd1);
    rd(qci_reg(QCI_GATE_STATUS), value);
    if (!value[16]) fail($sformatf("reasons case: GATE_STATUS %08x without closed due to invalid rx", value));
    wr(qci_reg(QCI_GATE_CTRL), 32'h101);
    send_and_settle(12, make_frame(listener(20), mac_of(12, 21), 80, 1, 1, 0, 16'h88B5, gen));
    wr(qci_reg(QCI_GATE_CMD), 32'd2);
    rd(qci_reg(QCI_GATE_STATUS), value);
    if (value[16] || !value[2]) fail($sformatf("reasons case: GATE_STATUS %08x after the clear", value));
    send_and_settle(12, make_frame(listener(20), mac_of(12, 21), 80, 1, 1, 0, 16'h88B5, gen));
    want = '{3, 1, 2, 3, 0, 0};
    qci_counts(2, want, "reasons case");

    // Priority 2: meter 1 holds 300 bytes and never refills; the red frame latches mark-all-red
    for (int i = 0; i < 4; i++)
      send_and_settle(12, make_frame(listener(20), mac_of(12, 22), 100, 1, 2, 0, 16'h88B5, gen));
    wr(qci_reg(QCI_METER_SELECT), 32'd1);
    wr(qci_reg(QCI_METER_CBS), 32'd300);
    send_and_settle(12, make_frame(listener(20), mac_of(12, 22), 100, 1, 2, 0, 16'h88B5, gen));
    rd(qci_reg(QCI_METER_STATUS), value);
    if (!value[0]) fail("reasons case: mark all frames red not latched");
    wr(qci_reg(QCI_METER_STATUS), 32'd1);
    send_and_settle(12, make_frame(listener(20), mac_of(12, 22), 100, 1, 2, 0, 16'h88B5, gen));
    want = '{6, 6, 0, 6, 0, 2};
    qci_counts(3, want, "reasons case");

    drain(2000.0, 200.0);
    expect_drop_count(12, RSN_MAX_SDU, counts_before[0], 1, "reasons case");
    expect_drop_count(12, RSN_BLOCKED, counts_before[1], 1, "reasons case");
    expect_drop_count(12, RSN_GATE_CLOSED, counts_before[2], 2, "reasons case");
    expect_drop_count(12, RSN_METER_RED, counts_before[3], 2, "reasons case");
  endtask

  // A gate list on PTP time: open 200 us with 400 octets, closed 100 us, open with IPV 7 for
  // 100 us, in cycles of 400 us. Each frame's fate follows from its end time in the cycle.
  task qci_case_schedule();
    longint base_ns = 64'd5_000_000_000 + 64'd1_000_000;
    int offsets[$] = '{20, 60, 100, 140, 230, 250, 280, 320, 340, 380, 420, 520, 560, 610, 640, 710, 760};
    int passed = 0, closed = 0, over = 0, ipv = 0, want[6];
    int taken = 0;
    logic [31:0] value;

    note("case: stream gate schedule against the model's timing");
    qci_ptp_set(5);
    fdb_static(listener(21), 1, 15'h0002);
    qci_filter(4, 0, 1, 3, 0, 0, 2);
    wr(bqm_reg(12'h800 + 12'(4 * (8 * 1 + 7))), 32'd100);
    wr(qci_reg(QCI_GATE_SELECT), 32'd2);
    wr(qci_reg(QCI_ENTRY + 12'h00), 32'h1);
    wr(qci_reg(QCI_ENTRY + 12'h04), 32'd200000);
    wr(qci_reg(QCI_ENTRY + 12'h08), 32'd400);
    wr(qci_reg(QCI_ENTRY + 12'h10), 32'h0);
    wr(qci_reg(QCI_ENTRY + 12'h14), 32'd100000);
    wr(qci_reg(QCI_ENTRY + 12'h20), 32'hF1);
    wr(qci_reg(QCI_ENTRY + 12'h24), 32'd100000);
    wr(qci_reg(QCI_BASE_SEC_LO), 32'd5);
    wr(qci_reg(QCI_BASE_NS), 32'd1_000_000);
    wr(qci_reg(QCI_CYCLE_TIME), 32'd400000);
    wr(qci_reg(QCI_LIST_LEN), 32'd3);
    wr(qci_reg(QCI_GATE_CMD), 32'd1);
    rd(qci_reg(QCI_GATE_STATUS), value);
    if (!value[0]) fail($sformatf("schedule case: GATE_STATUS %08x without ConfigPending", value));

    // 150-byte frames from trunk 13, each ending at base + offset us; the PTP clock counts
    // nanoseconds of simulation time from ptp_origin, where it showed 5 s
    foreach (offsets[i]) begin
      line_item item = item_of(make_frame(listener(21), mac_of(13, 23), 150, 1, 3, 0, 16'h88B5, gen));
      item.start_at = ptp_origin + real'(base_ns - 64'd5_000_000_000) + real'(offsets[i]) * 1000.0 - 158.0 * 8.0;
      send_item(13, item);
    end
    wait_sent();
    drain(2000.0, 200.0);

    // Expected fates: entry 0 passes up to 400 octets per cycle, entry 1 drops, entry 2 passes at class 7,
    // whose queue on spur 1 refuses frames over 100 bytes
    foreach (offsets[i]) begin
      int phase = offsets[i] % 400;
      if (phase < 200) begin
        if (i == 0 || offsets[i - 1] / 400 != offsets[i] / 400 || offsets[i - 1] % 400 >= 200) taken = 0;
        if (taken + 150 <= 400) begin
          taken += 150;
          passed++;
        end else over++;
      end else if (phase < 300) closed++;
      else ipv++;
    end
    want = '{offsets.size(), passed + ipv, closed + over, offsets.size(), 0, 0};
    qci_counts(4, want, "schedule case");
    note($sformatf("schedule case: %0d passed in entry 0, %0d over its octets, %0d closed, %0d at IPV 7",
                   passed, over, closed, ipv));
  endtask

  // Meter 3 at 4 Mb/s committed and 2 Mb/s excess under 16 Mb/s of 100-byte frames for 2 ms.
  // This is the 8 ms run of unit-meter at 1 and 0.5 Mb/s, four times faster, so the same count
  // of 10 + 3n/8 frames passes.
  task qci_case_meter_run();
    int frames = 0, want[6];
    logic [31:0] value;
    int reds;

    note("case: meter colors over a longer run");
    fdb_static(listener(22), 1, 15'h0004);
    qci_filter(5, 0, 1, 4, 0, 0, 0, 3);
    wr(qci_reg(QCI_METER_SELECT), 32'd3);
    wr(qci_reg(QCI_METER_CIR), 32'd20972);
    wr(qci_reg(QCI_METER_EIR), 32'd10486);
    wr(qci_reg(QCI_METER_CBS), 32'd500);
    wr(qci_reg(QCI_METER_EBS), 32'd500);
    wr(qci_reg(QCI_METER_CTRL), 32'd0);
    #5000;
    for (realtime t = 0; t < 2.0e6; t += 50000.0) begin
      send(13, make_frame(listener(22), mac_of(13, 24), 100, 1, 4, 0, 16'h88B5, gen));
      frames++;
      #50000;
    end
    drain(2000.0, 200.0);

    // 6 Mb/s of the offered 16 Mb/s pass after the first 1,000 bytes of burst
    want = '{frames, frames, 0, frames, 0, -1};
    qci_counts(5, want, "meter run");
    wr(qci_reg(QCI_FILTER_SELECT), 32'd5);
    rd(qci_reg(QCI_FILTER_COUNT + 12'(4 * QC_RED)), value);
    reds = int'(value);
    note($sformatf("meter run: %0d frames, %0d red", frames, reds));
    if (frames - reds < 10 + (frames * 3) / 8 - 2 || frames - reds > 10 + (frames * 3) / 8 + 2)
      fail($sformatf("meter run: %0d of %0d frames passed, expected about %0d", frames - reds, frames,
                     10 + (frames * 3) / 8));
  endtask

  // The cases run as parts of their own seeds, so that each fits the CI time, and the meter
  // run is a part of its own.
  localparam int QCI_PARTS = 3;

  task test_qci(int part);
    gen = new(seed * 1000 + 700 + part);
    note($sformatf("qci part %0d of %0d", part, QCI_PARTS));
    power_on();
    case (part)
      1: qci_case_reasons();
      2: qci_case_schedule();
      default: qci_case_meter_run();
    endcase
  endtask
