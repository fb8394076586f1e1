// PTP clock test of tb_env

  typedef struct {
    longint sec;
    longint ns;
    longint frac;
  } ptp_time_t;

  localparam longint NS_PER_SEC = 64'd1_000_000_000;
  localparam longint NOMINAL_FRAC = 64'h8000_0000;
  localparam longint TRIMMED_FRAC = 64'h8010_0000;
  localparam longint PPS_WIDTH = 1000;

  // Time bus, one sample per core cycle
  longint ptp_sec[$];
  longint ptp_ns[$];
  bit     ptp_pps_seen[$];
  bit     ptp_valid_seen[$];

  task ptp_sampler();
    forever begin
      @(negedge vif.clk_core);
      ptp_sec.push_back(longint'(vif.ptp_time_sec));
      ptp_ns.push_back(longint'(vif.ptp_time_ns));
      ptp_pps_seen.push_back(vif.ptp_pps === 1'b1);
      ptp_valid_seen.push_back(vif.ptp_time_valid === 1'b1);
    end
  endtask

  function ptp_time_t ptp_step(ptp_time_t t, int incr_ns, longint incr_frac, longint offset);
    t.frac += incr_frac;
    t.ns += longint'(incr_ns) + (t.frac >> 32) + offset;
    t.frac &= 64'hFFFF_FFFF;
    if (t.ns >= NS_PER_SEC) begin
      t.ns -= NS_PER_SEC;
      t.sec++;
    end else if (t.ns < 0) begin
      t.ns += NS_PER_SEC;
      t.sec--;
    end
    return t;
  endfunction

  // Index of the first sample in first..last that the model misses, or -1. The step into
  // sample change_at uses the new increment and adds the offset.
  function int ptp_mismatch(ptp_time_t t, int first, int last, int change_at, longint frac_before,
                            longint frac_after, longint offset, output ptp_time_t last_time);
    last_time = t;
    for (int i = first; i <= last; i++) begin
      if (i > first) begin
        if (i < change_at) t = ptp_step(t, 2, frac_before, 0);
        else t = ptp_step(t, 2, frac_after, i == change_at ? offset : 0);
      end
      if (ptp_sec[i] != t.sec || ptp_ns[i] != t.ns) return i;
    end
    last_time = t;
    return -1;
  endfunction

  // Follows the bus from sample first to last. A change that the spec places anywhere in
  // earliest..latest is accepted at whichever cycle matches, and the model moves on from there.
  function bit ptp_follow(string what, ref ptp_time_t t, input int first, int last, int earliest,
                          int latest, longint frac_before, longint frac_after, longint offset);
    ptp_time_t t_end, t_model;
    int worst = -1;
    int bad;
    for (int at = earliest; at <= latest; at++) begin
      bad = ptp_mismatch(t, first, last, at, frac_before, frac_after, offset, t_end);
      if (bad < 0) begin
        debug($sformatf("%s takes effect at sample %0d", what, at));
        t = t_end;
        return 1;
      end
      if (bad > worst) worst = bad;
    end

    // Report the candidate that got furthest
    t_model = t;
    for (int i = first + 1; i <= worst; i++)
      t_model = ptp_step(t_model, 2, i < latest ? frac_before : frac_after, 0);
    fail($sformatf("%s: time bus %0d.%09d at sample %0d, not what the model allows (near %0d.%09d)",
                   what, ptp_sec[worst], ptp_ns[worst], worst, t_model.sec, t_model.ns));
    return 0;
  endfunction

  task expect_pps_irq(bit expected, string when);
    logic [31:0] status;
    rd(ICN_REG_IRQ_STATUS, status);
    if (status[ICN_IRQ_PPS] !== expected)
      fail($sformatf("IRQ_STATUS PPS is %b %s, expected %b", status[ICN_IRQ_PPS], when, expected));
    if (status[ICN_IRQ_PPS]) wr(ICN_REG_IRQ_STATUS, 32'(1) << ICN_IRQ_PPS);
  endtask

  task test_ptp();
    logic [31:0] value, captured_hi, captured_lo, captured_ns;
    ptp_time_t t;
    longint offset, total_before, total_after;
    int set_at = -1;
    int width_from, set_from, set_to, trim_from, trim_to, back_from, back_to;
    int ahead_from, ahead_to, behind_from, behind_to, capture_from, capture_to;
    int rises = 0;
    bit ok;

    power_on();
    fork
      ptp_sampler();
    join_none
    core_cycles_wait(2);

    // Reset state
    rd(time_reg(ICN_REG_TIME_INCR_NS), value);
    if (value !== 32'd2) fail($sformatf("TIME_INCR_NS is %08x after reset", value));
    rd(time_reg(ICN_REG_TIME_INCR_FRAC), value);
    if (value !== 32'h8000_0000) fail($sformatf("TIME_INCR_FRAC is %08x after reset", value));
    core_cycles_wait(1000);

    // Free-running rate before the first set
    total_before = ptp_sec[0] * NS_PER_SEC + ptp_ns[0];
    for (int i = 1; i < ptp_ns.size(); i++) begin
      longint total = ptp_sec[i] * NS_PER_SEC + ptp_ns[i];
      if (total - total_before != 2 && total - total_before != 3) begin
        fail($sformatf("time moved by %0d ns in one cycle before the first set", total - total_before));
        break;
      end
      total_before = total;
    end
    total_after = ptp_sec[$] * NS_PER_SEC + ptp_ns[$];
    total_before = ptp_sec[0] * NS_PER_SEC + ptp_ns[0];
    if ((total_after - total_before) * 2 - 5 * (ptp_ns.size() - 1) > 1 ||
        (total_after - total_before) * 2 - 5 * (ptp_ns.size() - 1) < -1)
      fail($sformatf("time moved by %0d ns in %0d cycles after reset", total_after - total_before,
                     ptp_ns.size() - 1));

    // Set just short of a second boundary
    width_from = ptp_ns.size();
    wr(time_reg(ICN_REG_TIME_PPS_WIDTH), 32'(PPS_WIDTH));
    wr(time_reg(ICN_REG_TIME_SET_SEC_HI), 32'd0);
    wr(time_reg(ICN_REG_TIME_SET_SEC_LO), 32'd5);
    wr(time_reg(ICN_REG_TIME_SET_NS), 32'd999_990_000);
    set_from = ptp_ns.size();
    wr(time_reg(ICN_REG_TIME_CMD), 32'd2);
    set_to = ptp_ns.size();
    core_cycles_wait(4);
    for (int i = set_from; i <= set_to + 1 && set_at < 0; i++) if (ptp_valid_seen[i]) set_at = i;
    if (set_at < 0) begin
      fail("ptp_time_valid did not rise with the first set");
      return;
    end
    if (ptp_sec[set_at] != 5 || ptp_ns[set_at] != 999_990_000)
      fail($sformatf("time bus shows %0d.%09d as ptp_time_valid rises, expected 5.999990000",
                     ptp_sec[set_at], ptp_ns[set_at]));
    t = '{sec: 5, ns: 999_990_000, frac: 0};
    expect_pps_irq(0, "after a set");

    // Count through the boundary and past the pulse
    core_cycles_wait(4600);
    expect_pps_irq(1, "after counting through a second boundary");

    // Trim the rate, then restore it
    trim_from = ptp_ns.size();
    wr(time_reg(ICN_REG_TIME_INCR_FRAC), 32'(TRIMMED_FRAC));
    trim_to = ptp_ns.size();
    core_cycles_wait(4000);
    back_from = ptp_ns.size();
    wr(time_reg(ICN_REG_TIME_INCR_FRAC), 32'(NOMINAL_FRAC));
    back_to = ptp_ns.size();
    core_cycles_wait(200);

    // Forward offset carrying into the next second
    wr(time_reg(ICN_REG_TIME_OFFSET), 32'd999_990_000);
    ahead_from = ptp_ns.size();
    wr(time_reg(ICN_REG_TIME_CMD), 32'd4);
    ahead_to = ptp_ns.size();
    core_cycles_wait(20);
    expect_pps_irq(1, "after an offset carried into the next second");

    // Backward offset borrowing from the seconds, landing 8 us short of the boundary
    offset = -(longint'(vif.ptp_time_ns) + 8000);
    wr(time_reg(ICN_REG_TIME_OFFSET), 32'(offset));
    behind_from = ptp_ns.size();
    wr(time_reg(ICN_REG_TIME_CMD), 32'd4);
    behind_to = ptp_ns.size();
    core_cycles_wait(20);
    expect_pps_irq(0, "after a backward offset");
    core_cycles_wait(3800);
    expect_pps_irq(1, "after counting through the boundary again");

    // Capture
    capture_from = ptp_ns.size();
    wr(time_reg(ICN_REG_TIME_CMD), 32'd1);
    capture_to = ptp_ns.size();
    rd(time_reg(ICN_REG_TIME_SEC_HI), captured_hi);
    rd(time_reg(ICN_REG_TIME_SEC_LO), captured_lo);
    rd(time_reg(ICN_REG_TIME_NS), captured_ns);
    core_cycles_wait(4);

    // Replay the bus through the model
    ok = ptp_follow("count after set", t, set_at, trim_from - 1, trim_from, trim_from, NOMINAL_FRAC,
                    NOMINAL_FRAC, 0);
    if (ok) ok = ptp_follow("rate trim", t, trim_from - 1, back_from - 1, trim_from, trim_to + 2,
                            NOMINAL_FRAC, TRIMMED_FRAC, 0);
    if (ok) ok = ptp_follow("rate restore", t, back_from - 1, ahead_from - 1, back_from, back_to + 2,
                            TRIMMED_FRAC, NOMINAL_FRAC, 0);
    if (ok) ok = ptp_follow("forward offset", t, ahead_from - 1, behind_from - 1, ahead_from,
                            ahead_to + 1, NOMINAL_FRAC, NOMINAL_FRAC, 999_990_000);
    if (ok) ok = ptp_follow("backward offset", t, behind_from - 1, ptp_ns.size() - 1, behind_from,
                            behind_to + 1, NOMINAL_FRAC, NOMINAL_FRAC, offset);

    // Captured time against the bus during the command write
    if (captured_hi[31:16] !== 0 || captured_ns[31:30] !== 0)
      fail($sformatf("capture reads %08x %08x %08x", captured_hi, captured_lo, captured_ns));
    ok = 0;
    for (int i = capture_from; i <= capture_to + 1; i++)
      if (ptp_sec[i] == longint'({captured_hi[15:0], captured_lo}) && ptp_ns[i] == longint'(captured_ns))
        ok = 1;
    if (!ok)
      fail($sformatf("captured %0d.%09d, bus shows %0d.%09d to %0d.%09d during the capture write",
                     longint'({captured_hi[15:0], captured_lo}), captured_ns, ptp_sec[capture_from],
                     ptp_ns[capture_from], ptp_sec[capture_to + 1], ptp_ns[capture_to + 1]));

    // Valid and 1PPS on every sample
    for (int i = 0; i < ptp_ns.size(); i++) begin
      bit pps_expected = ptp_ns[i] < (i < width_from ? 64'd100_000_000 : PPS_WIDTH);
      if (ptp_valid_seen[i] != (i >= set_at)) begin
        fail($sformatf("ptp_time_valid is %b at sample %0d, set took effect at %0d", ptp_valid_seen[i],
                       i, set_at));
        break;
      end
      if ((i < width_from || i >= set_at) && ptp_pps_seen[i] != pps_expected) begin
        fail($sformatf("ptp_pps is %b at %0d.%09d", ptp_pps_seen[i], ptp_sec[i], ptp_ns[i]));
        break;
      end
      if (i > set_at && ptp_pps_seen[i] && !ptp_pps_seen[i - 1]) rises++;
    end
    if (rises < 2) fail($sformatf("ptp_pps rose %0d times after the set, expected at least 2", rises));

    note($sformatf("PTP time %0d.%09d after %0d samples, %0d pulses", t.sec, t.ns, ptp_ns.size(), rises));
  endtask
