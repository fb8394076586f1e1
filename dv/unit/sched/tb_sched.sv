// Scheduler testbench: strict priority, the express and preemptable split, the paths opening
// and closing, hold from a SetAndHoldMAC list, the short-frame rule during verify, the hold-off
// after a taken class, offers that follow the port, and the order of one class's frames when the
// preemption mode moves the class to the other path. A spur and a trunk get the same inputs.

`timescale 1ns / 1ps

module tb_sched;

  localparam int NUM_TRIALS = 3000;
  localparam int NUM_PORT_TRIALS = 600;
  localparam int NUM_ORDER_TRIALS = 400;
  localparam int STALE = 8;
  localparam int NI = 2;
  localparam int SPUR_SHORT_MAX = 119;
  localparam int SPUR_SHORT_MAX_RTAG = 113;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "%s", msg);
  endtask

  // PTP time, 2.5 ns per cycle from 100 s
  longint t2 = 64'd200_000_000_000;
  logic [47:0] ptp_sec = '0;
  logic [29:0] ptp_ns = '0;
  always @(posedge clk) begin
    t2 = t2 + 5;
    ptp_sec <= 48'((t2 / 2) / 1_000_000_000);
    ptp_ns <= 30'((t2 / 2) % 1_000_000_000);
  end

  // Shared inputs
  logic [7:0] q_head_valid = 8'd0;
  logic [10:0] head_len[8];
  logic [7:0] preempt_mask = 8'd0;
  logic       mm_active = 1'b0;
  logic       rtag = 1'b0;
  logic       mm_verifying = 1'b0;
  logic       port_down = 1'b0;
  logic       tx_open = 1'b0;
  logic       ptx_open = 1'b0;
  wire  [8*11-1:0] len_bus;
  for (genvar c = 0; c < 8; c++) begin : g_len
    assign len_bus[11*c+:11] = head_len[c];
  end

  // Per DUT
  wire       hold[NI];
  wire       exp_valid[NI];
  logic      exp_ready[NI];
  wire [2:0] exp_class[NI];
  wire       pre_valid[NI];
  logic      pre_ready[NI];
  wire [2:0] pre_class[NI];
  logic      exp_busy[NI];
  logic      pre_busy[NI];
  logic      cfg_req[NI];
  logic      cfg_we = 1'b0;
  logic [7:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  wire       cfg_ack[NI];

  for (genvar i = 0; i < NI; i++) begin : g_dut
    localparam int P = (i == 0) ? 5 : 13;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [31:0] rdata;
    wire err;
    wire change;
    wire error;
    wire ovr;
    /* verilator lint_on UNUSEDSIGNAL */

    icn_sched #(
        .PORT(P)
    ) u_sched (
        .clk             (clk),
        .rst_n           (rst_n),
        .q_nonempty      (q_head_valid),
        .q_head_valid    (q_head_valid),
        .q_head_len      (len_bus),
        .preempt_mask    (preempt_mask),
        .add_frag_size   (2'd0),
        .rtag_insert     (rtag),
        .port_down       (port_down),
        .sts_tx_open     (tx_open),
        .sts_ptx_open    (ptx_open),
        .sts_mm_active   (mm_active),
        .sts_mm_verifying(mm_verifying),
        .sts_tx_active   (1'b0),
        .sts_tx_pre      (1'b0),
        .hold            (hold[i]),
        .ptp_time_sec    (ptp_sec),
        .ptp_time_ns     (ptp_ns),
        .time_step       (1'b0),
        .cfg_req         (cfg_req[i]),
        .cfg_we          (cfg_we),
        .cfg_addr        (cfg_addr),
        .cfg_wdata       (cfg_wdata),
        .cfg_ack         (cfg_ack[i]),
        .cfg_rdata       (rdata),
        .cfg_err         (err),
        .irq_gate_change (change),
        .irq_gate_error  (error),
        .overrun         (ovr),
        .exp_sel_valid   (exp_valid[i]),
        .exp_sel_ready   (exp_ready[i]),
        .exp_sel_class   (exp_class[i]),
        .exp_busy        (exp_busy[i]),
        .pre_sel_valid   (pre_valid[i]),
        .pre_sel_ready   (pre_ready[i]),
        .pre_sel_class   (pre_class[i]),
        .pre_busy        (pre_busy[i])
    );
  end

  // Reader models
  // A take keeps its reader busy from the next cycle for the path's frame time, or until a case
  // ends the frame. A frame time of 0 leaves the reader idle.
  localparam int UNTIL_ENDED = 1_000_000;
  int exp_frame_cycles = 0;
  int pre_frame_cycles = 0;
  int exp_left[NI];
  int pre_left[NI];
  bit exp_end[NI];
  bit pre_end[NI];

  always @(posedge clk) begin
    for (int i = 0; i < NI; i++) begin
      if (exp_valid[i] && exp_ready[i]) exp_left[i] <= exp_frame_cycles;
      else if (exp_end[i]) exp_left[i] <= 0;
      else if (exp_left[i] > 0) exp_left[i] <= exp_left[i] - 1;
      if (pre_valid[i] && pre_ready[i]) pre_left[i] <= pre_frame_cycles;
      else if (pre_end[i]) pre_left[i] <= 0;
      else if (pre_left[i] > 0) pre_left[i] <= pre_left[i] - 1;
    end
  end

  always_comb begin
    for (int i = 0; i < NI; i++) begin
      exp_busy[i] = (exp_left[i] > 0);
      pre_busy[i] = (pre_left[i] > 0);
    end
  end

  // Register writes to both DUTs at once
  task automatic wr(input int off, input logic [31:0] data);
    @(negedge clk);
    for (int i = 0; i < NI; i++) cfg_req[i] = 1'b1;
    cfg_we    = 1'b1;
    cfg_addr  = 8'(off);
    cfg_wdata = data;
    @(negedge clk);
    for (int i = 0; i < NI; i++) cfg_req[i] = 1'b0;
    for (int k = 0; k < 1000 && !cfg_ack[0]; k++) @(negedge clk);
    if (!cfg_ack[0]) fail("register write not answered");
  endtask

  // A one-entry list, all gates open, with the given operation, from 5 us ahead
  task automatic start_list(input int op);
    longint base = t2 / 2 + 5_000;
    wr('h08, 32'((base / 1_000_000_000) >> 32));
    wr('h0C, 32'(base / 1_000_000_000));
    wr('h10, 32'(base % 1_000_000_000));
    wr('h14, 32'd1000);
    wr('h1C, 32'd1);
    wr('h20, 32'd0);
    wr('h24, 32'((op << 16) | 'hFF));
    wr('h28, 32'd1000);
    wr('h2C, 32'd2);
    wr('h00, 32'd1);
    while (t2 / 2 < base + 100) @(negedge clk);
  endtask

  // A two-entry list: every gate open for 20 us, then class c closed for 2 us
  task automatic start_close_list(input int c, output longint base);
    base = t2 / 2 + 5_000;
    wr('h08, 32'((base / 1_000_000_000) >> 32));
    wr('h0C, 32'(base / 1_000_000_000));
    wr('h10, 32'(base % 1_000_000_000));
    wr('h14, 32'd22_000);
    wr('h1C, 32'd2);
    wr('h20, 32'd0);
    wr('h24, 32'h0000_00FF);
    wr('h28, 32'd20_000);
    wr('h2C, 32'd2);
    wr('h20, 32'd1);
    wr('h24, 32'(8'hFF & ~(1 << c)));
    wr('h28, 32'd2_000);
    wr('h2C, 32'd2);
    wr('h00, 32'd1);
    while (t2 / 2 < base + 100) @(negedge clk);
  endtask

  // A frame that reaches the head of an empty queue is offered only once the fit check has seen
  // its own length, not the stale length the queue showed while it was empty. On the trunk the
  // close is 5 to 8 us ahead, so a 64-byte frame fits (1,104 ns) and a 1,500-byte one does not
  // (12,592 ns). Returns the number of arrivals checked.
  task automatic arrivals_at_close(input int rounds, output int checked);
    longint base, into;
    int c;
    checked = 0;
    preempt_mask = 8'h00;
    mm_active    = 1'b0;
    mm_verifying = 1'b0;
    rtag         = 1'b0;
    ptx_open     = 1'b0;
    port_down    = 1'b0;
    tx_open      = 1'b1;
    q_head_valid = 8'h00;
    c = 3;
    for (int k = 0; k < 8; k++) head_len[k] = 11'd64;
    start_close_list(c, base);
    for (int r = 0; r < rounds; r++) begin
      bit long_frame = r[0];
      into = (t2 / 2 - base) % 22_000;
      while (into < 12_000 || into > 15_000) begin
        @(negedge clk);
        into = (t2 / 2 - base) % 22_000;
      end
      repeat ($urandom_range(0, 7)) @(negedge clk);
      for (int i = 0; i < NI; i++) exp_ready[i] = 1'b1;
      q_head_valid[c] = 1'b1;
      head_len[c] = long_frame ? 11'd1500 : 11'd64;
      for (int k = 0; k < STALE + 8; k++) begin
        @(posedge clk);
        if (exp_valid[1] && exp_ready[1]) begin
          if (long_frame) fail($sformatf("1,500-byte frame offered %0d ns before its gate closes",
                                         20_000 - (t2 / 2 - base) % 22_000));
          exp_ready[1] <= 1'b0;
        end
        if (exp_valid[0] && exp_ready[0]) fail("spur offered a frame that cannot fit");
      end
      if (!long_frame && exp_ready[1]) fail("64-byte frame not offered with room before the close");
      for (int i = 0; i < NI; i++) exp_ready[i] = 1'b0;
      q_head_valid[c] = 1'b0;
      head_len[c] = 11'd64;
      checked++;
      repeat (STALE + 4) @(negedge clk);
    end
  endtask

  // Order across a mode change. Frame A of class 0 is open on one path when the mode moves the
  // class to the other: the enable cleared (case 0) or the class made express (case 1) with A on
  // the preemptable path, or the class made preemptable (case 2) with A on the express path.
  // Frame B of class 0 waits behind A with class 7 (express) and class 2 (preemptable). B may
  // only be taken once A's reader is idle, and must be taken soon after. In case 1 the
  // preemptable path takes nothing else meanwhile, so A's reader drains.
  localparam int ORDER_WAIT = 400;

  task automatic order_case(input int kind);
    bit a_pre = (kind != 2);
    bit taken_a[NI], taken_b[NI], taken_c2[NI];
    int exp7 = 0;
    preempt_mask = a_pre ? 8'h05 : 8'h04;
    mm_active    = 1'b1;
    mm_verifying = 1'b0;
    rtag         = 1'b0;
    port_down    = 1'b0;
    tx_open      = 1'b1;
    ptx_open     = 1'b1;
    q_head_valid = 8'h00;
    for (int c = 0; c < 8; c++) head_len[c] = 11'd64;
    exp_frame_cycles = a_pre ? 40 : UNTIL_ENDED;
    pre_frame_cycles = a_pre ? UNTIL_ENDED : 40;
    repeat (STALE + 5) @(negedge clk);

    // A
    q_head_valid = 8'h01;
    for (int i = 0; i < NI; i++) begin
      taken_a[i] = 0;
      if (a_pre) pre_ready[i] = 1'b1;
      else exp_ready[i] = 1'b1;
    end
    for (int k = 0; k < STALE + 8; k++) begin
      @(posedge clk);
      for (int i = 0; i < NI; i++) begin
        if (a_pre && pre_valid[i] && pre_ready[i]) taken_a[i] = (pre_class[i] == 3'd0);
        if (!a_pre && exp_valid[i] && exp_ready[i]) taken_a[i] = (exp_class[i] == 3'd0);
      end
      @(negedge clk);
      for (int i = 0; i < NI; i++) begin
        if (taken_a[i]) begin
          pre_ready[i] = 1'b0;
          exp_ready[i] = 1'b0;
        end
      end
    end
    for (int i = 0; i < NI; i++) if (!taken_a[i]) fail($sformatf("case %0d: A not taken", kind));

    // B behind A, and the change while A is open
    q_head_valid = 8'h85;
    repeat (STALE) @(negedge clk);
    case (kind)
      0: begin
        mm_active = 1'b0;
        ptx_open  = 1'b0;
      end
      1: preempt_mask = 8'h04;
      default: preempt_mask = 8'h05;
    endcase
    repeat (4) @(negedge clk);
    for (int i = 0; i < NI; i++) begin
      exp_ready[i] = 1'b1;
      pre_ready[i] = 1'b1;
    end
    for (int k = 0; k < ORDER_WAIT; k++) begin
      @(posedge clk);
      for (int i = 0; i < NI; i++) begin
        if (exp_valid[i] && exp_ready[i]) begin
          if (exp_class[i] == 3'd0)
            fail($sformatf("case %0d: B taken for express while A is open on the other path", kind));
          if (exp_class[i] == 3'd7) exp7++;
        end
        if (pre_valid[i] && pre_ready[i]) begin
          if (pre_class[i] == 3'd0)
            fail($sformatf("case %0d: B taken for preemption while A is open on the other path",
                           kind));
          if (kind == 1)
            fail($sformatf("case %0d: class %0d taken for preemption while class 0 waits for A",
                           kind, pre_class[i]));
        end
      end
    end
    if (exp7 == 0) fail($sformatf("case %0d: class 7 not sent while A is open", kind));

    // A ends once class 7 has gone, and B follows on its new path. Class 2 stays queued only
    // where it has a path of its own (case 1), so that it cannot pass B by priority.
    q_head_valid = (kind == 1) ? 8'h05 : 8'h01;
    repeat (2 * STALE) @(negedge clk);
    for (int i = 0; i < NI; i++) begin
      taken_b[i] = 0;
      taken_c2[i] = 0;
      if (a_pre) pre_end[i] = 1'b1;
      else exp_end[i] = 1'b1;
    end
    @(negedge clk);
    for (int i = 0; i < NI; i++) begin
      pre_end[i] = 1'b0;
      exp_end[i] = 1'b0;
    end
    for (int k = 0; k < 4 * STALE + 16; k++) begin
      @(posedge clk);
      for (int i = 0; i < NI; i++) begin
        if (exp_valid[i] && exp_ready[i] && exp_class[i] == 3'd0) taken_b[i] = 1;
        if (pre_valid[i] && pre_ready[i] && pre_class[i] == 3'd0) taken_b[i] = 1;
        if (pre_valid[i] && pre_ready[i] && pre_class[i] == 3'd2) taken_c2[i] = 1;
      end
    end
    for (int i = 0; i < NI; i++) begin
      if (!taken_b[i]) fail($sformatf("case %0d: B not taken after A ended", kind));
      if (kind == 1 && !taken_c2[i])
        fail($sformatf("case %0d: class 2 not taken for preemption after A ended", kind));
      exp_ready[i] = 1'b0;
      pre_ready[i] = 1'b0;
    end
    q_head_valid = 8'h00;
    repeat (4 * STALE) @(negedge clk);
    for (int i = 0; i < NI; i++) begin
      exp_end[i] = 1'b1;
      pre_end[i] = 1'b1;
    end
    @(negedge clk);
    for (int i = 0; i < NI; i++) begin
      exp_end[i] = 1'b0;
      pre_end[i] = 1'b0;
    end
    exp_frame_cycles = 0;
    pre_frame_cycles = 0;
    $display("order case %0d: B held %0d cycles behind A, then taken", kind, ORDER_WAIT);
  endtask

  // Random modes, queues and frame times with both readers always ready; the order checker
  // above watches every take
  task automatic order_trials(input int n);
    for (int i = 0; i < NI; i++) begin
      exp_ready[i] = 1'b1;
      pre_ready[i] = 1'b1;
    end
    for (int t = 0; t < n; t++) begin
      @(negedge clk);
      q_head_valid = 8'($urandom);
      if ($urandom_range(0, 1) == 0) preempt_mask = 8'($urandom);
      mm_active = ($urandom_range(0, 3) != 0);
      mm_verifying = !mm_active && ($urandom_range(0, 1) == 0);
      ptx_open = ($urandom_range(0, 4) != 0);
      tx_open = ($urandom_range(0, 7) != 0);
      exp_frame_cycles = $urandom_range(1, 60);
      pre_frame_cycles = $urandom_range(1, 300);
      repeat ($urandom_range(5, 120)) @(negedge clk);
    end
    for (int i = 0; i < NI; i++) begin
      exp_ready[i] = 1'b0;
      pre_ready[i] = 1'b0;
    end
    q_head_valid = 8'h00;
    exp_frame_cycles = 0;
    pre_frame_cycles = 0;
    repeat (400) @(negedge clk);
  endtask

  int exp_taken;
  int pre_taken;
  int hold_trials;
  int verify_trials;
  int stale_trials;
  int drained_trials;
  int port_taken[NI];
  longint take_cycle[NI];

  // Offers are held until taken and never made to a reader that was not ready
  logic exp_ready_q[NI], pre_ready_q[NI], exp_valid_q[NI], pre_valid_q[NI];
  logic [2:0] exp_class_q[NI], pre_class_q[NI];
  always @(posedge clk) begin
    for (int i = 0; i < NI; i++) begin
      if (rst_n) begin
        if (exp_valid[i] && !exp_valid_q[i] && !exp_ready_q[i])
          fail("express offer to a reader that was not ready");
        if (pre_valid[i] && !pre_valid_q[i] && !pre_ready_q[i])
          fail("preemptable offer to a reader that was not ready");
        if (exp_valid_q[i] && !exp_ready_q[i] && (!exp_valid[i] || exp_class[i] != exp_class_q[i]))
          fail("express offer withdrawn or changed");
        if (pre_valid_q[i] && !pre_ready_q[i] && (!pre_valid[i] || pre_class[i] != pre_class_q[i]))
          fail("preemptable offer withdrawn or changed");
      end
      exp_ready_q[i] <= exp_ready[i];
      pre_ready_q[i] <= pre_ready[i];
      exp_valid_q[i] <= exp_valid[i];
      pre_valid_q[i] <= pre_valid[i];
      exp_class_q[i] <= exp_class[i];
      pre_class_q[i] <= pre_class[i];
    end
  end

  // Frames of one class leave in order: a class is never taken on one path while the other
  // path's reader still has a frame of it. A take of a class whose last frame went on the other
  // path is a path change.
  logic [7:0] exp_open[NI], pre_open[NI];
  int last_path[NI][8];
  int path_changes = 0;

  initial
    for (int i = 0; i < NI; i++) begin
      exp_open[i] = 8'd0;
      pre_open[i] = 8'd0;
      for (int c = 0; c < 8; c++) last_path[i][c] = -1;
    end

  always @(posedge clk) begin
    for (int i = 0; i < NI; i++) begin
      bit exp_take, pre_take;
      exp_take = exp_valid[i] && exp_ready[i];
      pre_take = pre_valid[i] && pre_ready[i];
      if (rst_n) begin
        if (exp_take && pre_open[i][exp_class[i]])
          fail($sformatf("port %0d class %0d taken for express while its preemptable frame is open",
                         i, exp_class[i]));
        if (pre_take && exp_open[i][pre_class[i]])
          fail($sformatf("port %0d class %0d taken for preemption while its express frame is open",
                         i, pre_class[i]));
        if (exp_take) begin
          if (last_path[i][exp_class[i]] == 1) path_changes++;
          last_path[i][exp_class[i]] = 0;
        end
        if (pre_take) begin
          if (last_path[i][pre_class[i]] == 0) path_changes++;
          last_path[i][pre_class[i]] = 1;
        end
      end
      exp_open[i] <= (exp_busy[i] ? exp_open[i] : 8'd0) | (exp_take ? 8'd1 << exp_class[i] : 8'd0);
      pre_open[i] <= (pre_busy[i] ? pre_open[i] : 8'd0) | (pre_take ? 8'd1 << pre_class[i] : 8'd0);
    end
  end

  // coverage only: a class waited on one path for its frame on the other
  int order_waits = 0;
  always @(posedge clk)
    if (rst_n && (|(g_dut[0].u_sched.sch_exp_want & g_dut[0].u_sched.sch_pre_taken_q) ||
                  |(g_dut[0].u_sched.sch_pre_want & g_dut[0].u_sched.sch_exp_taken_q)))
      order_waits++;

  // coverage only: an offer was pending when its path closed
  always @(posedge clk)
    if (rst_n && g_dut[0].u_sched.sch_exp_valid && !g_dut[0].u_sched.sch_exp_up) drained_trials++;

  function automatic int top(input logic [7:0] set);
    for (int c = 7; c >= 0; c--) if (set[c]) return c;
    return -1;
  endfunction

  // Expected sets of one DUT
  function automatic logic [7:0] short_set(input int i);
    logic [7:0] s;
    for (int c = 0; c < 8; c++)
      s[c] = (i == 1) || (head_len[c] <= (rtag ? SPUR_SHORT_MAX_RTAG : SPUR_SHORT_MAX));
    return s;
  endfunction

  function automatic logic [7:0] exp_set(input int i);
    logic [7:0] base = q_head_valid & {8{!port_down && tx_open}};
    logic [7:0] long_in_verify = preempt_mask & ~short_set(i) & {8{mm_verifying}};
    return base & ~long_in_verify & (mm_active ? ~preempt_mask : 8'hFF);
  endfunction

  function automatic logic [7:0] pre_set(input int i, input bit hold_on);
    logic [7:0] base = q_head_valid & {8{!port_down && ptx_open && !hold_on}};
    return mm_active ? (base & preempt_mask) : 8'd0;
  endfunction

  // Waits for the offers with every reader ready and checks them
  task automatic offer_round(input bit hold_on, output int got_exp0, input int window);
    int want_e[NI], want_p[NI], got_e[NI], got_p[NI];
    bit done;
    for (int i = 0; i < NI; i++) begin
      want_e[i] = top(exp_set(i));
      want_p[i] = top(pre_set(i, hold_on));
      got_e[i] = -1;
      got_p[i] = -1;
      exp_ready[i] <= 1'b1;
      pre_ready[i] <= 1'b1;
    end
    @(negedge clk);
    for (int k = 0; k < window; k++) begin
      done = 1;
      for (int i = 0; i < NI; i++)
        if ((got_e[i] < 0 && want_e[i] >= 0) || (got_p[i] < 0 && want_p[i] >= 0)) done = 0;
      if (done && k > 0) break;
      @(posedge clk);
      for (int i = 0; i < NI; i++) begin
        if (exp_valid[i] && exp_ready[i] && got_e[i] < 0) begin
          got_e[i] = exp_class[i];
          take_cycle[i] = cycle;
          exp_taken++;
        end
        if (pre_valid[i] && pre_ready[i] && got_p[i] < 0) begin
          got_p[i] = pre_class[i];
          pre_taken++;
        end
      end
      @(negedge clk);
      for (int i = 0; i < NI; i++) begin
        if (got_e[i] >= 0) exp_ready[i] <= 1'b0;
        if (got_p[i] >= 0) pre_ready[i] <= 1'b0;
      end
    end
    for (int i = 0; i < NI; i++) begin
      exp_ready[i] <= 1'b0;
      pre_ready[i] <= 1'b0;
      if (got_e[i] != want_e[i])
        fail($sformatf("port %0d express offered %0d, expected %0d (set %b)", i, got_e[i],
                       want_e[i], exp_set(i)));
      if (got_p[i] != want_p[i])
        fail($sformatf("port %0d preemptable offered %0d, expected %0d (set %b)", i, got_p[i],
                       want_p[i], pre_set(i, hold_on)));
    end
    got_exp0 = got_e[0];
  endtask

  // Random trials; hold_on says whether a SetAndHoldMAC list is running
  task automatic trials(input int n, input bit hold_on);
    int ge, first_class;
    for (int t = 0; t < n; t++) begin
      q_head_valid = 8'($urandom);
      preempt_mask = ($urandom_range(0, 2) == 0) ? 8'h00 : 8'($urandom);
      mm_active = $urandom_range(0, 1);
      mm_verifying = !mm_active && ($urandom_range(0, 1) == 0);
      rtag = $urandom_range(0, 1);
      tx_open = ($urandom_range(0, 5) != 0);
      ptx_open = ($urandom_range(0, 3) != 0);
      port_down = ($urandom_range(0, 9) == 0);
      for (int c = 0; c < 8; c++)
        head_len[c] = ($urandom_range(0, 1) == 0) ? 11'($urandom_range(108, 142)) :
                                                    11'($urandom_range(64, 1522));
      if (mm_active && hold_on && (q_head_valid & preempt_mask) != 0) hold_trials++;
      if (mm_verifying && (q_head_valid & preempt_mask & ~short_set(0)) != 0) verify_trials++;
      repeat (STALE + 5) @(negedge clk);
      offer_round(hold_on, ge, 8);

      // take the same class again at once: nothing lower may jump in during the hold-off,
      // and the class comes back once it has passed
      if (ge >= 0 && $urandom_range(0, 2) == 0) begin
        first_class = ge;
        stale_trials++;
        @(negedge clk);
        exp_ready[0] <= 1'b1;
        if (cycle > take_cycle[0] + 2) fail("testbench too slow for the hold-off check");
        while (!exp_valid[0] && cycle < take_cycle[0] + STALE + 6) @(posedge clk);
        if (!exp_valid[0]) fail("class not offered again after the hold-off");
        if (exp_class[0] != first_class[2:0]) fail("lower class offered during the hold-off");
        if (cycle < take_cycle[0] + STALE + 2) fail("class offered again inside the hold-off");
        @(negedge clk);
        exp_ready[0] <= 1'b0;
        @(posedge clk);
      end
    end
  endtask

  initial begin
    int taken_before[NI];
    int arrivals;
    for (int i = 0; i < NI; i++) begin
      exp_ready[i] = 1'b0;
      pre_ready[i] = 1'b0;
      cfg_req[i] = 1'b0;
      exp_left[i] = 0;
      pre_left[i] = 0;
      exp_end[i] = 1'b0;
      pre_end[i] = 1'b0;
    end
    for (int c = 0; c < 8; c++) head_len[c] = 11'd64;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    for (int i = 0; i < NI; i++) if (hold[i] !== 1'b0) fail("hold asserted after reset");

    trials(NUM_TRIALS, 1'b0);

    // hold from a list of one SetAndHoldMAC entry closes the preemptable path
    q_head_valid = 8'd0;
    start_list(1);
    for (int i = 0; i < NI; i++) if (hold[i] !== 1'b1) fail("hold not asserted by SetAndHoldMAC");
    trials(NUM_TRIALS / 3, 1'b1);
    q_head_valid = 8'd0;
    start_list(2);
    for (int i = 0; i < NI; i++) if (hold[i] !== 1'b0) fail("hold not released by SetAndReleaseMAC");
    trials(NUM_TRIALS / 3, 1'b0);

    // Port up and down around the offer: the port goes down a few cycles after it came up,
    // more classes arrive while it is down, and the first take after it is up again must be
    // the top of the new set
    @(negedge clk);
    preempt_mask = 8'h00;
    mm_active    = 1'b0;
    mm_verifying = 1'b0;
    ptx_open     = 1'b0;
    for (int c = 0; c < 8; c++) head_len[c] = 11'd64;
    for (int t = 0; t < NUM_PORT_TRIALS; t++) begin
      logic [7:0] up_set;
      for (int i = 0; i < NI; i++) taken_before[i] = port_taken[i];
      tx_open    = 1'b0;
      q_head_valid = 8'($urandom_range(1, 255));
      repeat (STALE + 4) @(negedge clk);
      tx_open = 1'b1;
      for (int i = 0; i < NI; i++) exp_ready[i] = 1'b1;
      repeat ($urandom_range(0, 4)) @(negedge clk);
      tx_open = 1'b0;
      for (int i = 0; i < NI; i++) exp_ready[i] = 1'b0;
      @(negedge clk);
      q_head_valid = q_head_valid | 8'($urandom);
      // a new head is eligible once the fit check has seen its length, two cycles on
      repeat ($urandom_range(4, 6)) @(negedge clk);
      up_set = q_head_valid;
      for (int i = 0; i < NI; i++) taken_before[i] = port_taken[i];
      tx_open = 1'b1;
      for (int i = 0; i < NI; i++) exp_ready[i] = 1'b1;
      for (int k = 0; k < STALE + 8; k++) begin
        @(posedge clk);
        for (int i = 0; i < NI; i++) begin
          if (exp_valid[i] && exp_ready[i]) begin
            if (port_taken[i] == taken_before[i] && 32'(exp_class[i]) != top(up_set))
              fail($sformatf("class %0d taken on set %b after the port came up", exp_class[i],
                             up_set));
            port_taken[i]++;
          end
        end
        @(negedge clk);
        for (int i = 0; i < NI; i++) if (port_taken[i] != taken_before[i]) exp_ready[i] = 1'b0;
      end
      for (int i = 0; i < NI; i++)
        if (port_taken[i] == taken_before[i]) fail("no offer after the port came up again");
      tx_open = 1'b0;
    end

    arrivals_at_close(40, arrivals);
    $display("arrivals at an empty queue near a close: %0d", arrivals);

    for (int kind = 0; kind < 3; kind++) order_case(kind);
    order_trials(NUM_ORDER_TRIALS);
    $display("order trials %0d, classes moved between paths %0d, cycles a class waited %0d",
             NUM_ORDER_TRIALS, path_changes, order_waits);

    $display("trials %0d, express taken %0d, preemptable taken %0d, hold %0d, verify %0d, hold-off %0d",
             NUM_TRIALS * 5 / 3, exp_taken, pre_taken, hold_trials, verify_trials, stale_trials);
    $display("port trials %0d, taken %0d, offers drained %0d", NUM_PORT_TRIALS, port_taken[0],
             drained_trials);
    if (pre_taken == 0 || hold_trials == 0 || verify_trials == 0 || stale_trials == 0 ||
        drained_trials == 0 || path_changes == 0 || order_waits == 0)
      fail("a case was not exercised");
    $display("TEST PASSED");
    $finish;
  end

endmodule
