// Unit testbench of FRER with a model of the frame-end pipeline around it and a reference
// model of every function. The model applies each operation when the design takes it into
// its pipeline, so background operations and frames of one function meet in the design's
// order, and every verdict, read value, counter and latent error is predicted by the model.

`timescale 1ns / 1ps

module tb_frer;

  `include "frer_model.svh"

  localparam NF = 128;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  int cycle = 0;
  always #1.25 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  wire        init_done;
  reg         tick_1ms = 1'b0;
  reg         fr_valid = 1'b0;
  wire        fr_ready;
  reg  [ 6:0] fr_handle = '0;
  reg         fr_rtag = 1'b0;
  reg  [15:0] fr_seq = '0;
  reg         fr_adm_valid = 1'b0;
  reg         fr_adm_any = 1'b0;
  wire        fr_res_valid;
  wire        fr_res_pass;
  wire        fr_res_rogue;
  wire        fr_res_gen;
  wire [15:0] fr_res_seq;
  reg         cfg_req = 1'b0;
  reg         cfg_we = 1'b0;
  reg  [11:0] cfg_addr = '0;
  reg  [31:0] cfg_wdata = '0;
  wire        cfg_ack;
  wire [31:0] cfg_rdata;
  wire        cfg_err;
  wire        irq_latent;
  wire [14:0] rtag_insert;
  wire [14:0] rtag_remove;

  icn_frer dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .tick_1ms    (tick_1ms),
      .fr_valid    (fr_valid),
      .fr_ready    (fr_ready),
      .fr_handle   (fr_handle),
      .fr_rtag     (fr_rtag),
      .fr_seq      (fr_seq),
      .fr_adm_valid(fr_adm_valid),
      .fr_adm_any  (fr_adm_any),
      .fr_res_valid(fr_res_valid),
      .fr_res_pass (fr_res_pass),
      .fr_res_rogue(fr_res_rogue),
      .fr_res_gen  (fr_res_gen),
      .fr_res_seq  (fr_res_seq),
      .cfg_req     (cfg_req),
      .cfg_we      (cfg_we),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_ack     (cfg_ack),
      .cfg_rdata   (cfg_rdata),
      .cfg_err     (cfg_err),
      .irq_latent  (irq_latent),
      .rtag_insert (rtag_insert),
      .rtag_remove (rtag_remove)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR t=%0t cycle %0d: %s", $time, cycle, msg);
      if (errors > 20) begin
        $display("TEST FAILED: too many errors");
        $fatal(1);
      end
    end
  endtask

  // Models
  frer_fn_model fn_m[NF];
  bit [6:0] m_select = 0;
  bit [27:0] m_rtag = 0;
  bit [127:0] m_latent = 0;

  // Operation monitor: the op that enters stage 0 at this edge
  wire       op_valid = dut.u_issue.op_valid;
  wire [2:0] op_kind = dut.u_issue.op_kind;
  wire [6:0] op_fn = dut.u_issue.op_fn;
  wire [2:0] op_reg = dut.u_issue.op_reg;
  wire [31:0] op_wdata = dut.u_issue.op_wdata;

  // Frames: each with its admission answer and the delay to it
  typedef struct {
    bit [6:0] fn;
    bit rtag;
    bit [15:0] seq;
    bit any;
    int delay;
    int tag;
  } frame_t;

  typedef struct {
    int due;
    bit any;
  } answer_t;

  typedef struct {
    verdict_t v;
    int tag;
  } expect_t;

  frame_t frame_q[$];
  answer_t answer_q[$];
  expect_t expect_q[$];
  verdict_t result_log[int];
  int max_open = 1;
  int open_frames = 0;
  int frames_issued = 0;
  int frames_done = 0;

  // Register accesses
  typedef struct {
    bit we;
    bit [11:0] addr;
    bit [31:0] data;
  } access_t;

  access_t acc_q[$];
  bit acc_busy = 0;
  bit acc_late = 0;
  bit [31:0] acc_expect;
  bit acc_expect_err;
  bit [31:0] last_read;
  int accesses = 0;

  // Latent errors and ticks
  int latent_q[$];
  int latent_seen = 0;
  int tick_ops[NF];
  int tick_issue_cycle[NF];
  int last_tick_cycle = -1;
  int ticks = 0;
  int tick_period = 0;
  int tick_req = 0;
  int tick_check_on = 1;

  // Counter reads racing frames of one function: PASSED after each frame, by issue cycle
  int race_fn = -1;
  int race_cycle_q[$];
  bit [31:0] race_count_q[$];
  bit acc_at_grant = 0;
  int race_reads = 0;

  // Coverage
  int cov_blocked = 0;
  int cov_hold = 0;
  int cov_early = 0;
  int cov_tick_after_frame = 0;
  int cov_frame_after_tick = 0;
  int last_frame_issue[NF];
  int last_frame_fn = -1;

  function automatic bit local_bad(bit we, bit [11:0] a);
    bit [11:0] w = {a[11:2], 2'b00};
    bit ok = (w == 12'h000) || (w == 12'h004) || (w[11:4] == 8'h01) || (w[11:5] == 7'h08) ||
        (w[11:5] == 7'h09);
    if (!ok) return 1;
    if (we && w[11:5] == 7'h08 && (a[4:2] == 3'd4 || a[4:2] == 3'd5)) return 1;
    if (we && w[11:5] == 7'h09) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Operations taken at this edge, in the design's order
      if (op_valid) begin
        case (op_kind)
          3'd0: begin
            frame_t f;
            expect_t e;
            f = frame_q.pop_front();
            check(f.fn == op_fn && f.rtag == dut.u_issue.op_rtag && f.seq == dut.u_issue.op_seq,
                  "frame taken is not the one offered");
            e.v = fn_m[f.fn].frame(f.rtag, f.seq, f.any);
            if (f.fn == race_fn) begin
              race_cycle_q.push_back(cycle);
              race_count_q.push_back(fn_m[f.fn].cnt[0]);
            end
            e.tag = f.tag;
            expect_q.push_back(e);
            answer_q.push_back('{cycle + f.delay, f.any});
            frames_issued++;
            open_frames++;
            if (last_tick_cycle >= 0 && tick_issue_cycle[f.fn] > last_frame_issue[f.fn] &&
                cycle - tick_issue_cycle[f.fn] <= 8)
              cov_frame_after_tick++;
            last_frame_issue[f.fn] = cycle;
          end
          3'd1: begin
            if (fn_m[op_fn].tick()) latent_q.push_back(op_fn);
            tick_ops[op_fn]++;
            if (cycle - last_frame_issue[op_fn] == 3) cov_tick_after_frame++;
            tick_issue_cycle[op_fn] = cycle;
            if (tick_check_on)
              check(cycle - last_tick_cycle <= 8 * (op_fn + 1) + 24, $sformatf(
                    "tick of function %0d waited %0d cycles", op_fn, cycle - last_tick_cycle));
          end
          3'd2: fn_m[op_fn].init();
          3'd3: begin
            check(acc_busy && acc_late, "read operation without a waiting access");
            check(op_fn == m_select, "read of a function other than the selected one");
            acc_expect = fn_m[op_fn].read(op_reg);
            acc_late   = 0;
          end
          default: begin
            check(acc_busy && acc_late, "write operation without a waiting access");
            fn_m[op_fn].write(op_reg, op_wdata);
            acc_expect = 0;
            acc_late   = 0;
          end
        endcase
      end

      // Register request: expected values known now, or when its operation is taken
      if (cfg_req) begin
        bit [11:0] w;
        w = {cfg_addr[11:2], 2'b00};
        acc_expect_err = local_bad(cfg_we, cfg_addr);
        acc_expect = 0;
        acc_late = 0;
        if (!acc_expect_err) begin
          if (w == 12'h000) begin
            if (cfg_we) m_select = cfg_wdata[6:0];
            else acc_expect = {25'd0, m_select};
          end else if (w == 12'h004) begin
            if (cfg_we) m_rtag = cfg_wdata[27:0];
            else acc_expect = {4'd0, m_rtag};
          end else if (w[11:4] == 8'h01) begin
            if (cfg_we) m_latent[32*w[3:2]+:32] &= ~cfg_wdata;
            else acc_expect = m_latent[32*w[3:2]+:32];
          end else if (w[11:5] == 7'h09) begin
            acc_expect = fn_m[m_select].cnt[w[4:2]];
            acc_at_grant = (m_select == race_fn);
          end else if (!(w[4:2] == 3'd7 && !cfg_we)) begin
            acc_late = 1;
          end
        end
      end

      // A racing read counts the frames whose events entered the counters before it: those
      // taken into the pipeline at least five cycles before its grant
      if (dut.u_counters.rd_gnt && acc_at_grant) begin
        while (race_cycle_q.size() > 1 && race_cycle_q[1] <= cycle - 5) begin
          void'(race_cycle_q.pop_front());
          void'(race_count_q.pop_front());
        end
        if (race_cycle_q.size() > 0 && race_cycle_q[0] <= cycle - 5) acc_expect = race_count_q[0];
        acc_at_grant = 0;
        race_reads++;
      end

      if (cfg_ack) begin
        check(acc_busy, "ack without a request");
        check(!acc_at_grant, "counter read answered before its grant");
        check(!acc_late, "ack before the access's operation");
        check(cfg_err == acc_expect_err, $sformatf("pslverr %0d, expected %0d", cfg_err, acc_expect_err));
        check(cfg_rdata == acc_expect, $sformatf("read %08x, expected %08x at %03x", cfg_rdata,
                                                 acc_expect, cfg_addr));
        last_read = cfg_rdata;
        acc_busy = 0;
        accesses++;
      end

      // Frame results in order
      if (fr_res_valid) begin
        expect_t e;
        check(expect_q.size() > 0, "result without a frame");
        if (expect_q.size() > 0) begin
          e = expect_q.pop_front();
          check(fr_res_pass == e.v.pass && fr_res_rogue == (e.v.rogue && !e.v.pass) &&
                fr_res_gen == e.v.gen && (!e.v.gen || fr_res_seq == e.v.seq), $sformatf(
                "frame %0d: got pass %0d rogue %0d gen %0d seq %0d, expected %0d %0d %0d %0d",
                e.tag, fr_res_pass, fr_res_rogue, fr_res_gen, fr_res_seq, e.v.pass, e.v.rogue,
                e.v.gen, e.v.seq));
          result_log[e.tag] = e.v;
          result_log[e.tag].pass = fr_res_pass;
          open_frames--;
          frames_done++;
        end
      end

      // Latent errors
      if (irq_latent) begin
        int f;
        check(latent_q.size() > 0, "latent error the model did not find");
        if (latent_q.size() > 0) begin
          f = latent_q.pop_front();
          check(dut.u_pipe.lat_fn == f[6:0], $sformatf(
                "latent error of function %0d, expected %0d", dut.u_pipe.lat_fn, f));
          m_latent[f] = 1;
        end
        latent_seen++;
      end

      // Coverage of the entry rules
      if (fr_valid && dut.u_issue.iss_slot_q == 2'd0 && !dut.u_pipe.hold && !fr_ready && init_done)
        cov_blocked++;
      if (dut.u_pipe.hold) cov_hold++;
      if (fr_adm_valid && dut.u_pipe.adm_to_s0) cov_early++;

      // Drivers
      cfg_req <= 1'b0;
      if (!acc_busy && !cfg_req && acc_q.size() > 0) begin
        access_t x;
        x = acc_q.pop_front();
        cfg_req   <= 1'b1;
        cfg_we    <= x.we;
        cfg_addr  <= x.addr;
        cfg_wdata <= x.data;
        acc_busy = 1;
      end

      // the head frame is offered while fewer than max_open frames wait for results
      if (frame_q.size() > 0 && open_frames < max_open) begin
        fr_valid  <= 1'b1;
        fr_handle <= frame_q[0].fn;
        fr_rtag   <= frame_q[0].rtag;
        fr_seq    <= frame_q[0].seq;
      end else begin
        fr_valid <= 1'b0;
      end

      fr_adm_valid <= 1'b0;
      if (answer_q.size() > 0 && answer_q[0].due <= cycle + 1) begin
        answer_t a;
        a = answer_q.pop_front();
        fr_adm_valid <= 1'b1;
        fr_adm_any   <= a.any;
      end

      tick_1ms <= 1'b0;
      if (tick_req > 0) begin
        tick_1ms <= 1'b1;
        tick_req--;
      end else if (tick_period > 0 && (cycle % tick_period) == tick_period - 1) begin
        tick_1ms <= 1'b1;
      end
    end
  end

  // A tick pulse: every function was ticked exactly once since the previous one
  always @(posedge clk) begin
    if (rst_n && tick_1ms) begin
      if (last_tick_cycle >= 0 && tick_check_on) begin
        for (int f = 0; f < NF; f++)
          check(tick_ops[f] == 1, $sformatf("function %0d ticked %0d times in one period", f,
                                            tick_ops[f]));
      end
      for (int f = 0; f < NF; f++) tick_ops[f] = 0;
      last_tick_cycle = cycle + 1;
      ticks++;
    end
  end

  // Stimulus helpers
  int tag_next = 0;

  function automatic int add_frame(int fn, bit rtag, int seq, bit any = 1, int delay = 1);
    frame_t f;
    f.fn = fn;
    f.rtag = rtag;
    f.seq = seq;
    f.any = any;
    f.delay = delay;
    f.tag = tag_next++;
    frame_q.push_back(f);
    return f.tag;
  endfunction

  task automatic write(bit [11:0] addr, bit [31:0] data);
    access_t x;
    x.we = 1;
    x.addr = addr;
    x.data = data;
    acc_q.push_back(x);
  endtask

  task automatic read(bit [11:0] addr);
    access_t x;
    x.we = 0;
    x.addr = addr;
    x.data = $urandom;
    acc_q.push_back(x);
  endtask

  task automatic wait_regs();
    while (acc_q.size() > 0 || acc_busy || cfg_req) @(posedge clk);
  endtask

  task automatic wait_frames();
    while (frame_q.size() > 0 || open_frames > 0 || fr_valid || expect_q.size() > 0)
      @(posedge clk);
  endtask

  // quiet: nothing in the pipeline or the counters, no sweep running
  task automatic wait_quiet();
    wait_frames();
    wait_regs();
    while (dut.u_pipe.busy || dut.u_issue.iss_sweep_q || dut.u_issue.iss_tick_pend_q ||
           !dut.u_counters.idle || dut.u_pipe.ev_valid)
      @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic select(int fn);
    write(12'h000, fn);
  endtask

  // configure a function: mode, history length, paths and flags in one control word
  task automatic setup(int fn, int mode, int hl, int paths, int reset_ms, bit indiv = 0,
                       bit noseq = 0, bit latent = 0, int ldiff = 0, int lperiod = 0,
                       int lreset = 0);
    select(fn);
    write(12'h104, reset_ms);
    write(12'h108, ldiff);
    write(12'h10C, {16'(lreset), 16'(lperiod)});
    write(12'h100, {13'd0, 3'(paths), 2'd0, 6'(hl), 1'b0, latent, noseq, indiv, 2'd0, 2'(mode)});
  endtask

  task automatic check_counts(int fn);
    select(fn);
    for (int c = 0; c < 8; c++) read(12'h120 + 12'(4 * c));
    read(12'h110);
    read(12'h114);
    read(12'h118);
    wait_regs();
  endtask

  // read one counter and return it
  task automatic get_count(int fn, int c, output bit [31:0] value);
    select(fn);
    read(12'h120 + 12'(4 * c));
    wait_regs();
    value = last_read;
  endtask

  task automatic pulse_tick();
    tick_req++;
    while (tick_req > 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic ticks_and_wait(int n);
    for (int i = 0; i < n; i++) begin
      pulse_tick();
      repeat (700) @(posedge clk);
    end
    wait_quiet();
  endtask

  // The R-TAG editor runs its own random frames alongside
  logic rtag_start = 0;
  logic rtag_done;
  int rtag_errors;
  int rtag_frames;

  rtag_edit_check u_rtag_check (
      .clk   (clk),
      .rst_n (rst_n),
      .start (rtag_start),
      .done  (rtag_done),
      .errors(rtag_errors),
      .frames(rtag_frames)
  );

  // Replication runs of test_replication, more of them in make regress
  int replication_runs = 60;

  `include "tests_frer.svh"

  initial begin
    for (int f = 0; f < NF; f++) begin
      fn_m[f] = new();
      tick_ops[f] = 0;
      tick_issue_cycle[f] = -100;
      last_frame_issue[f] = -100;
    end
    void'($value$plusargs("replication_runs=%d", replication_runs));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    $display("init done at cycle %0d", cycle);
    check(cycle < 1200, "reset walk longer than 1,200 cycles");

    rtag_start = 1;
    run_tests();
    while (!rtag_done) @(posedge clk);
    check(rtag_errors == 0, $sformatf("%0d R-TAG editor errors", rtag_errors));

    wait_quiet();
    check(expect_q.size() == 0 && answer_q.size() == 0, "frames left over");
    check(latent_q.size() == 0, "latent errors the design did not report");
    $display("frames %0d, accesses %0d, ticks %0d, latent errors %0d, checks %0d", frames_done,
             accesses, ticks, latent_seen, checks);
    $display("cover: interlock waits %0d, admission holds %0d, early answers %0d", cov_blocked,
             cov_hold, cov_early);
    $display("cover: tick 3 cycles after a frame %0d, frame right behind a tick %0d",
             cov_tick_after_frame, cov_frame_after_tick);
    check(cov_blocked > 0 && cov_hold > 0 && cov_early > 0, "entry rules not exercised");
    check(cov_tick_after_frame > 0 && cov_frame_after_tick > 0, "tick races not reached");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > 3000000 + replication_runs * 5000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule
