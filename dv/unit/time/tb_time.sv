// Unit testbench for icn_time

`timescale 1ns / 1ps

module tb_time;

  localparam longint NS_PER_SEC = 64'd1_000_000_000;

  // Register offsets
  localparam [11:0] SEC_HI = 12'h000;
  localparam [11:0] SEC_LO = 12'h004;
  localparam [11:0] NS = 12'h008;
  localparam [11:0] INCR_NS = 12'h00C;
  localparam [11:0] INCR_FRAC = 12'h010;
  localparam [11:0] OFFSET = 12'h014;
  localparam [11:0] CMD = 12'h018;
  localparam [11:0] PPS_WIDTH = 12'h01C;
  localparam [11:0] SET_SEC_HI = 12'h020;
  localparam [11:0] SET_SEC_LO = 12'h024;
  localparam [11:0] SET_NS = 12'h028;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  logic ptp_pps;
  logic [47:0] ptp_time_sec;
  logic [29:0] ptp_time_ns;
  logic ptp_time_valid;
  logic time_step;
  logic cfg_req = 1'b0;
  logic cfg_we = 1'b0;
  logic [11:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_ack;
  logic [31:0] cfg_rdata;
  logic cfg_err;
  logic irq_pps;

  icn_time u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ptp_pps       (ptp_pps),
      .ptp_time_sec  (ptp_time_sec),
      .ptp_time_ns   (ptp_time_ns),
      .ptp_time_valid(ptp_time_valid),
      .time_step     (time_step),
      .cfg_req       (cfg_req),
      .cfg_we        (cfg_we),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ack       (cfg_ack),
      .cfg_rdata     (cfg_rdata),
      .cfg_err       (cfg_err),
      .irq_pps       (irq_pps)
  );

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  // Clock model: seconds, nanoseconds and fraction, advanced once per cycle
  longint m_sec = 0;
  longint m_ns = 0;
  longint unsigned m_frac = 0;
  longint m_incr_ns = 2;
  longint unsigned m_incr_frac = 64'h8000_0000;
  longint m_pps_width = 100_000_000;

  function automatic void model_normalize();
    while (m_ns >= NS_PER_SEC) begin
      m_ns -= NS_PER_SEC;
      m_sec++;
    end
    while (m_ns < 0) begin
      m_ns += NS_PER_SEC;
      m_sec--;
    end
  endfunction

  function automatic void model_advance();
    m_frac += m_incr_frac;
    m_ns += m_incr_ns + longint'(m_frac >> 32);
    m_frac &= 64'hFFFF_FFFF;
    model_normalize();
  endfunction

  // Expected steps, in the order the clock must show them
  typedef struct {
    bit is_set;
    longint sec;
    longint ns;
    longint offset;
  } step_t;

  step_t steps[$];
  bit tracking = 0;
  bit resume_on_set = 0;
  bit first_seen = 0;
  int step_count = 0;
  int pps_rises = 0;
  int irq_count = 0;
  int wraps_seen = 0;
  int compared = 0;
  longint prev_sec;
  logic prev_pps = 1'b0;
  longint bus_sec_at[int];
  longint bus_ns_at[int];

  always @(negedge clk) begin
    if (rst_n) begin
      bus_sec_at[cyc] = longint'(ptp_time_sec);
      bus_ns_at[cyc]  = longint'(ptp_time_ns);
      if (bus_sec_at.exists(cyc - 64)) begin
        bus_sec_at.delete(cyc - 64);
        bus_ns_at.delete(cyc - 64);
      end

      // after reset the clock runs from zero, 2.5 ns a cycle
      if (!first_seen && ptp_time_ns != 0) begin
        first_seen = 1;
        tracking = 1;
        m_sec = 0;
        m_ns = 0;
        m_frac = 0;
        model_advance();
        prev_sec = 0;
      end else if (tracking || (resume_on_set && time_step)) begin
        automatic bit stepped = 0;
        automatic bit was_set = 0;
        if (time_step) begin
          if (steps.size() == 0) begin
            fail("time_step without a command");
            model_advance();
          end else begin
            automatic step_t s = steps.pop_front();
            if (s.is_set) begin
              m_sec = s.sec;
              m_ns = s.ns;
              m_frac = 0;
              was_set = 1;
              if (resume_on_set) begin
                resume_on_set = 0;
                tracking = 1;
              end
            end else begin
              model_advance();
              m_ns += s.offset;
              model_normalize();
            end
            stepped = 1;
            step_count++;
          end
        end else begin
          model_advance();
        end
        if (tracking) begin
          compared++;
          if (longint'(ptp_time_sec) != m_sec || longint'(ptp_time_ns) != m_ns)
            fail($sformatf("time %0d.%09d, model %0d.%09d", ptp_time_sec, ptp_time_ns, m_sec, m_ns
                 ));
          if (ptp_pps !== (m_ns < m_pps_width))
            fail($sformatf("pps %b at ns %0d with width %0d", ptp_pps, m_ns, m_pps_width));
          if (irq_pps !== (!was_set && m_sec > prev_sec))
            fail($sformatf("irq_pps %b, seconds %0d after %0d", irq_pps, m_sec, prev_sec));
          if (!stepped && m_sec == prev_sec + 1) wraps_seen++;
          if (ptp_pps && !prev_pps) pps_rises++;
        end
        prev_sec = m_sec;
      end else if (time_step) begin
        fail("time_step while not tracking");
      end
      if (irq_pps) irq_count++;
      prev_pps = ptp_pps;
    end
  end

  // Register access
  task automatic cfg_access(input bit we, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] data, output bit err, output int ack_cycle);
    int guard = 0;
    @(posedge clk);
    #0.3;
    cfg_req = 1'b1;
    cfg_we = we;
    cfg_addr = addr;
    cfg_wdata = wdata;
    @(posedge clk);
    #0.3;
    cfg_req = 1'b0;
    while (1) begin
      @(negedge clk);
      if (cfg_ack) break;
      if (++guard > 50) begin
        fail($sformatf("no ack for %h", addr));
        break;
      end
    end
    data = cfg_rdata;
    err = cfg_err;
    ack_cycle = cyc;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    int ak;
    cfg_access(1, addr, data, unused, err, ak);
    if (err) fail($sformatf("write %h returned an error", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    int ak;
    cfg_access(0, addr, 32'h0, data, err, ak);
    if (err) fail($sformatf("read %h returned an error", addr));
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== exp) fail($sformatf("%s: read %h got %h expected %h", what, addr, data, exp));
  endtask

  task automatic expect_err(input bit we, input logic [11:0] addr, input string what);
    logic [31:0] data;
    bit err;
    int ak;
    cfg_access(we, addr, 32'h1234, data, err, ak);
    if (!err) fail({what, ": no error"});
  endtask

  task automatic wait_steps_done();
    int guard = 0;
    while (steps.size() != 0 && guard < 50) begin
      @(negedge clk);
      guard++;
    end
    if (steps.size() != 0) fail("a commanded step never appeared");
  endtask

  task automatic set_time(longint sec, longint ns);
    wr(SET_SEC_HI, 32'(sec >> 32));
    wr(SET_SEC_LO, 32'(sec));
    wr(SET_NS, 32'(ns));
    steps.push_back('{1, sec, ns, 0});
    wr(CMD, 32'h2);
    wait_steps_done();
  endtask

  task automatic add_offset(longint offset);
    wr(OFFSET, 32'(offset));
    repeat (4) @(negedge clk);
    steps.push_back('{0, 0, 0, offset});
    wr(CMD, 32'h4);
    wait_steps_done();
  endtask

  // A new rate is checked from the next set, because the cycle it takes effect is not visible
  task automatic set_rate(longint incr_ns, longint unsigned incr_frac, longint sec, longint ns);
    tracking = 0;
    resume_on_set = 1;
    wr(INCR_NS, 32'(incr_ns));
    wr(INCR_FRAC, 32'(incr_frac));
    m_incr_ns   = incr_ns;
    m_incr_frac = incr_frac;
    set_time(sec, ns);
  endtask

  task automatic combined_set_add(longint sec, longint ns, longint offset, logic [31:0] cmd);
    wr(SET_SEC_HI, 32'(sec >> 32));
    wr(SET_SEC_LO, 32'(sec));
    wr(SET_NS, 32'(ns));
    wr(OFFSET, 32'(offset));
    repeat (4) @(negedge clk);
    steps.push_back('{1, sec, ns, 0});
    steps.push_back('{0, 0, 0, offset});
    wr(CMD, cmd);
    wait_steps_done();
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Capture returns a time the bus showed during the command
  task automatic capture_check(string what);
    logic [31:0] data;
    logic [31:0] hi;
    logic [31:0] lo;
    logic [31:0] ns;
    bit err;
    int ak;
    int req;
    bit found = 0;
    req = cyc;
    cfg_access(1, CMD, 32'h1, data, err, ak);
    begin
      longint window_sec[$];
      longint window_ns [$];
      for (int t = req; t <= ak + 3; t++) begin
        if (!bus_sec_at.exists(t)) run(1);
        window_sec.push_back(bus_sec_at[t]);
        window_ns.push_back(bus_ns_at[t]);
      end
      rd(SEC_HI, hi);
      rd(SEC_LO, lo);
      rd(NS, ns);
      foreach (window_sec[i])
      if (window_sec[i] == longint'({hi[15:0], lo}) && window_ns[i] == longint'(ns)) found = 1;
      if (!found || hi[31:16] != 0 || ns[31:30] != 0)
        fail($sformatf(
             "%s: captured %0d.%09d, not shown during the command", what, {hi[15:0], lo}, ns));
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Reset values
    expect_rd(INCR_NS, 32'h2, "INCR_NS reset");
    expect_rd(INCR_FRAC, 32'h8000_0000, "INCR_FRAC reset");
    expect_rd(OFFSET, 32'h0, "OFFSET reset");
    expect_rd(PPS_WIDTH, 32'h05F5_E100, "PPS_WIDTH reset");
    expect_rd(SET_SEC_HI, 32'h0, "SET_SEC_HI reset");
    expect_rd(SET_SEC_LO, 32'h0, "SET_SEC_LO reset");
    expect_rd(SET_NS, 32'h0, "SET_NS reset");
    expect_rd(SEC_HI, 32'h0, "SEC_HI reset");
    expect_rd(SEC_LO, 32'h0, "SEC_LO reset");
    expect_rd(NS, 32'h0, "NS reset");
    expect_rd(CMD, 32'h0, "CMD reads 0");
    if (ptp_time_valid) fail("time valid before a set");

    // Run free from reset at 2.5 ns
    run(2000);
    if (!first_seen) fail("clock did not start");

    // Field widths
    wr(PPS_WIDTH, 32'hFFFF_FFFF);
    expect_rd(PPS_WIDTH, 32'h3FFF_FFFF, "PPS_WIDTH width");
    wr(SET_SEC_HI, 32'hFFFF_FFFF);
    expect_rd(SET_SEC_HI, 32'h0000_FFFF, "SET_SEC_HI width");
    wr(SET_NS, 32'hFFFF_FFFF);
    expect_rd(SET_NS, 32'h3FFF_FFFF, "SET_NS width");
    wr(OFFSET, 32'hDEAD_BEEF);
    expect_rd(OFFSET, 32'hDEAD_BEEF, "OFFSET");
    wr(SET_SEC_LO, 32'h1234_5678);
    expect_rd(SET_SEC_LO, 32'h1234_5678, "SET_SEC_LO");
    wr(PPS_WIDTH, 32'd100_000_000);

    // Errors
    expect_err(1, SEC_HI, "write SEC_HI");
    expect_err(1, SEC_LO, "write SEC_LO");
    expect_err(1, NS, "write NS");
    expect_err(0, 12'h02C, "read unmapped 0x02C");
    expect_err(1, 12'h030, "write unmapped 0x030");
    expect_err(0, 12'hFFC, "read unmapped 0xFFC");

    capture_check("free-running capture");

    // First set makes the time valid
    set_time(64'd100, 64'd500);
    run(2);
    if (!ptp_time_valid) fail("time not valid after the first set");
    run(20000);
    capture_check("capture after set");

    // Trimmed rates over many cycles
    set_rate(2, 64'h8000_1234, 64'd7, 64'd999_000_000);
    run(600_000);
    set_rate(7, 64'hFFFF_FFFF, 64'h0000_FFFF_FFFF, 64'd999_990_000);
    run(50_000);
    if (ptp_time_sec != 48'h1_0000_0000) fail("seconds did not carry past bit 31");
    set_rate(255, 64'h1357_9BDF, 64'h7FFF_FFFF_FFFF, 64'd998_000_000);
    run(50_000);
    set_rate(0, 64'h0000_0001, 64'd3, 64'd999_999_999);
    run(2_000);
    set_rate(3, 64'h0, 64'd42, 64'd999_999_900);
    run(3_000);

    // 1PPS width and edges near a boundary
    set_rate(2, 64'h8000_0000, 64'd9, 64'd999_999_000);
    wr(PPS_WIDTH, 32'd1000);
    m_pps_width = 1000;
    begin
      int rises;
      rises = pps_rises;
      run(2_000);
      if (pps_rises != rises + 1) fail("no 1PPS rise at the second boundary");
    end

    // Offsets: positive and negative, across a boundary, near the limits
    set_time(64'd20, 64'd999_000_000);
    add_offset(64'd5_000_000);
    run(100);
    if (ptp_time_sec != 48'd21) fail("positive offset did not carry into seconds");
    set_time(64'd20, 64'd1_000);
    add_offset(-64'd5_000);
    run(100);
    if (ptp_time_sec != 48'd19) fail("negative offset did not borrow from seconds");
    set_time(64'd30, 64'd999_999_990);
    add_offset(64'd999_999_999);
    run(100);
    if (ptp_time_sec != 48'd32) fail("largest offset near a boundary");
    set_time(64'd40, 64'd3);
    add_offset(-64'd999_999_999);
    run(100);
    set_time(64'd50, 64'd500_000_000);
    add_offset(64'd0);
    add_offset(64'd1);
    add_offset(-64'd1);
    for (int n = 0; n < 40; n++) begin
      automatic longint off = longint'($urandom_range(0, 999_999_999));
      if ($urandom_range(0, 1)) off = -off;
      add_offset(off);
      run($urandom_range(1, 200));
    end

    // Set and add in one command reach both extremes of the offset range
    combined_set_add(64'd60, 64'd999_999_999, 64'd999_999_999, 32'h6);
    run(50);
    if (ptp_time_sec != 48'd62) fail("set and add past two seconds");
    combined_set_add(64'd70, 64'd0, -64'd999_999_999, 32'h6);
    run(50);
    if (ptp_time_sec != 48'd69) fail("set and largest negative add");
    combined_set_add(64'd80, 64'd999_999_998, 64'd999_999_999, 32'h6);
    combined_set_add(64'd90, 64'd999_999_997, 64'd3, 32'h6);

    // Capture, set and add in one command happen in that order
    begin
      logic [31:0] data;
      bit err;
      int ak;
      longint before_sec;
      longint before_ns;
      wr(SET_SEC_HI, 32'h0);
      wr(SET_SEC_LO, 32'd77);
      wr(SET_NS, 32'd999_999_000);
      wr(OFFSET, 32'd2_000);
      repeat (4) @(negedge clk);
      before_sec = longint'(ptp_time_sec);
      steps.push_back('{1, 77, 999_999_000, 0});
      steps.push_back('{0, 0, 0, 2_000});
      cfg_access(1, CMD, 32'h7, data, err, ak);
      wait_steps_done();
      rd(SEC_LO, data);
      if (longint'(data) != before_sec)
        fail("capture in a combined command did not see the old time");
      run(10);
      if (ptp_time_sec != 48'd78) fail("combined set and add");
    end

    run(100);
    if (step_count == 0 || wraps_seen == 0 || irq_count == 0)
      fail("no steps or rollovers observed");

    if (errors == 0) begin
      $display("TEST PASSED: time, %0d cycles compared, %0d steps, %0d rollovers", compared,
               step_count, wraps_seen);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #20ms;
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
