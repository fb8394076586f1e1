// Scheduler testbench: strict priority, express and preemptable split, hold, the hold-off
// after a taken class and offers that follow port_up

`timescale 1ns / 1ps

module tb_sched;

  localparam NUM_TRIALS = 4000;
  localparam NUM_PORT_TRIALS = 1000;
  localparam STALE = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  logic [7:0] q_nonempty = 8'd0;
  logic [7:0] gate_open = 8'd0;
  logic [7:0] shaper_ok = 8'd0;
  logic [7:0] express_mask = 8'd0;
  logic       preempt_active = 1'b0;
  logic       hold = 1'b0;
  logic       port_up = 1'b0;
  wire        exp_sel_valid;
  logic       exp_sel_ready = 1'b0;
  wire  [2:0] exp_sel_class;
  wire        pre_sel_valid;
  logic       pre_sel_ready = 1'b0;
  wire  [2:0] pre_sel_class;

  icn_sched #(
      .PORT(5)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .q_nonempty    (q_nonempty),
      .gate_open     (gate_open),
      .shaper_ok     (shaper_ok),
      .express_mask  (express_mask),
      .preempt_active(preempt_active),
      .hold          (hold),
      .port_up       (port_up),
      .exp_sel_valid (exp_sel_valid),
      .exp_sel_ready (exp_sel_ready),
      .exp_sel_class (exp_sel_class),
      .pre_sel_valid (pre_sel_valid),
      .pre_sel_ready (pre_sel_ready),
      .pre_sel_class (pre_sel_class)
  );

  longint cycle;
  longint take_cycle;
  int     exp_taken;
  int     pre_taken;
  int     hold_trials;
  int     stale_trials;
  int     drained_trials;
  int     port_taken;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "%s", msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Offers are held until taken and never made to a reader that was not ready
  logic exp_ready_q, pre_ready_q;
  always @(posedge clk) begin
    exp_ready_q <= exp_sel_ready;
    pre_ready_q <= pre_sel_ready;
    if (rst_n) begin
      if (exp_sel_valid && !$past(exp_sel_valid) && !exp_ready_q)
        fail("express offer to a reader that was not ready");
      if (pre_sel_valid && !$past(pre_sel_valid) && !pre_ready_q)
        fail("preemptable offer to a reader that was not ready");
      if ($past(
              exp_sel_valid && !exp_sel_ready
          ) && (!exp_sel_valid || exp_sel_class != $past(
              exp_sel_class
          )))
        fail("express offer withdrawn or changed");
      if ($past(
              pre_sel_valid && !pre_sel_ready
          ) && (!pre_sel_valid || pre_sel_class != $past(
              pre_sel_class
          )))
        fail("preemptable offer withdrawn or changed");
    end
  end

  function automatic int top(input logic [7:0] set);
    for (int c = 7; c >= 0; c--) if (set[c]) return c;
    return -1;
  endfunction

  // Offers follow port_up. In the port phase the queue set changes only while the port is down,
  // so every take must come with the port up and be the top class of the set it came up with.
  bit         port_phase = 1'b0;
  logic [7:0] up_set = 8'd0;

  always @(posedge clk) begin
    if (rst_n && port_phase) begin
      if (exp_sel_valid && exp_sel_ready) begin
        port_taken++;
        if (!port_up) fail("offer taken while the port was down");
        if (32'(exp_sel_class) != top(up_set))
          fail($sformatf("class %0d taken with the port up on set %b", exp_sel_class, up_set));
      end
      if (pre_sel_valid) fail("preemptable offer without preemption");
      // coverage only: an offer was pending when the port went down
      if (dut.sch_exp_valid && !port_up) drained_trials++;
    end
  end

  // One output's expected class, or -1 for no offer
  logic [7:0] elig, exp_set, pre_set;
  always @(*) begin
    elig    = q_nonempty & gate_open & shaper_ok & {8{port_up}};
    exp_set = preempt_active ? (elig & express_mask) : elig;
    pre_set = (preempt_active && !hold) ? (elig & ~express_mask) : 8'd0;
  end

  // Waits for the offers with both readers ready and checks them; returns the classes taken
  task automatic offer_round(output int got_exp, output int got_pre, input int window);
    int want_exp = top(exp_set);
    int want_pre = top(pre_set);
    got_exp = -1;
    got_pre = -1;
    @(negedge clk);
    exp_sel_ready <= 1'b1;
    pre_sel_ready <= 1'b1;
    for (int k = 0; k < window; k++) begin
      if ((got_exp >= 0 || want_exp < 0) && (got_pre >= 0 || want_pre < 0) &&
          (want_exp >= 0 || want_pre >= 0))
        break;
      @(posedge clk);
      if (exp_sel_valid && exp_sel_ready && got_exp < 0) begin
        got_exp = exp_sel_class;
        take_cycle = cycle;
        exp_taken++;
      end
      if (pre_sel_valid && pre_sel_ready && got_pre < 0) begin
        got_pre = pre_sel_class;
        pre_taken++;
      end
      @(negedge clk);
      if (got_exp >= 0) exp_sel_ready <= 1'b0;
      if (got_pre >= 0) pre_sel_ready <= 1'b0;
    end
    exp_sel_ready <= 1'b0;
    pre_sel_ready <= 1'b0;
    if (got_exp != want_exp)
      fail($sformatf("express offered %0d, expected %0d (set %b)", got_exp, want_exp, exp_set));
    if (got_pre != want_pre)
      fail($sformatf("preemptable offered %0d, expected %0d (set %b)", got_pre, want_pre, pre_set));
  endtask

  initial begin
    int ge, gp, first_class;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int t = 0; t < NUM_TRIALS; t++) begin
      // new inputs while no reader is ready, then let them settle past the hold-off
      q_nonempty     = 8'($urandom);
      gate_open      = ($urandom_range(0, 1)) ? 8'hFF : 8'($urandom);
      shaper_ok      = ($urandom_range(0, 1)) ? 8'hFF : 8'($urandom);
      express_mask   = ($urandom_range(0, 2) == 0) ? 8'hFF : 8'($urandom);
      preempt_active = $urandom_range(0, 1);
      hold           = ($urandom_range(0, 3) == 0);
      port_up        = ($urandom_range(0, 7) != 0);
      // elig follows these inputs only after the process yields, so the count uses them directly
      if (preempt_active && hold && port_up &&
          (q_nonempty & gate_open & shaper_ok & ~express_mask) != 0)
        hold_trials++;
      repeat (STALE + 3) @(negedge clk);
      offer_round(ge, gp, 6);

      // take the same class again at once: nothing lower may jump in during the hold-off,
      // and the class comes back once it has passed
      if (ge >= 0 && $urandom_range(0, 2) == 0) begin
        first_class = ge;
        stale_trials++;
        @(negedge clk);
        exp_sel_ready <= 1'b1;
        if (cycle > take_cycle + 2) fail("testbench too slow for the hold-off check");
        // the hold-off ends STALE cycles after the take, and the offer is registered
        while (!exp_sel_valid && cycle < take_cycle + STALE + 6) @(posedge clk);
        if (!exp_sel_valid) fail("class not offered again after the hold-off");
        if (exp_sel_class != first_class[2:0]) fail("lower class offered during the hold-off");
        if (cycle < take_cycle + STALE + 2) fail("class offered again inside the hold-off");
        @(negedge clk);
        exp_sel_ready <= 1'b0;
        @(posedge clk);
      end
    end

    // Port up and down around the offer: the port goes down a few cycles after it came up,
    // more classes arrive while it is down, and the first take after it is up again must be
    // the top of the new set
    @(negedge clk);
    exp_sel_ready  = 1'b0;
    pre_sel_ready  = 1'b0;
    gate_open      = 8'hFF;
    shaper_ok      = 8'hFF;
    express_mask   = 8'hFF;
    preempt_active = 1'b0;
    hold           = 1'b0;
    port_phase     = 1'b1;
    for (int t = 0; t < NUM_PORT_TRIALS; t++) begin
      int taken_before = port_taken;
      port_up    = 1'b0;
      q_nonempty = 8'($urandom_range(1, 255));
      repeat (STALE + 3) @(negedge clk);

      up_set        = q_nonempty;
      port_up       = 1'b1;
      exp_sel_ready = 1'b1;
      repeat ($urandom_range(0, 4)) @(negedge clk);
      port_up = 1'b0;
      if (port_taken != taken_before) exp_sel_ready = 1'b0;
      @(negedge clk);
      q_nonempty = q_nonempty | 8'($urandom);
      repeat ($urandom_range(2, 4)) @(negedge clk);

      taken_before  = port_taken;
      up_set        = q_nonempty;
      port_up       = 1'b1;
      exp_sel_ready = 1'b1;
      for (int k = 0; k < STALE + 6 && port_taken == taken_before; k++) @(negedge clk);
      if (port_taken == taken_before) fail("no offer after the port came up again");
      exp_sel_ready = 1'b0;
    end
    port_phase = 1'b0;

    $display("trials %0d, express taken %0d, preemptable taken %0d, hold %0d, hold-off %0d",
             NUM_TRIALS, exp_taken, pre_taken, hold_trials, stale_trials);
    $display("port trials %0d, taken %0d, offers drained %0d", NUM_PORT_TRIALS, port_taken,
             drained_trials);
    if (pre_taken == 0 || hold_trials == 0 || stale_trials == 0 || drained_trials == 0)
      fail("a case was not exercised");
    $display("TEST PASSED");
    $finish;
  end

endmodule
