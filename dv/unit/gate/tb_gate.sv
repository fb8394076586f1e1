// Gate engine testbench: two schedulers (spur port 2, trunk port 12) behind the region 8 block,
// checked every cycle against the schedule model for gates, hold and the fit check, and the host
// port's scheduler for its overrun rule

`timescale 1ns / 1ps

module tb_gate;

  `include "gate_model.svh"

  localparam int NI = 2;
  localparam int SPUR = 0;
  localparam int TRUNK = 1;
  localparam longint NS_PER_SEC = 64'd1_000_000_000;

  // Register offsets in a port block
  localparam int GATE_CMD = 'h00;
  localparam int GATE_STATUS = 'h04;
  localparam int ADMIN_SEC_HI = 'h08;
  localparam int ADMIN_SEC_LO = 'h0C;
  localparam int ADMIN_NS = 'h10;
  localparam int ADMIN_CYCLE = 'h14;
  localparam int ADMIN_EXT = 'h18;
  localparam int ADMIN_LEN = 'h1C;
  localparam int LIST_INDEX = 'h20;
  localparam int LIST_GATES = 'h24;
  localparam int LIST_INTERVAL = 'h28;
  localparam int LIST_CMD = 'h2C;
  localparam int CHANGE_ERRORS = 'h30;
  localparam int CHANGE_SEC_LO = 'h38;
  localparam int CHANGE_NS = 'h3C;
  localparam int OPER_SEC_LO = 'h44;
  localparam int OPER_NS = 'h48;
  localparam int OPER_CYCLE = 'h4C;
  localparam int OPER_LEN = 'h54;

  // Latencies from the time bus to the outputs, in cycles
  localparam int LAT_GATE = 3;
  localparam int LAT_FIT_WIN = 5;
  localparam int LAT_FIT_DIST = 4;
  localparam int LAT_HOLD_WIN = 4;
  localparam int LAT_HOLD_DIST = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cyc);
    $fatal(1, "%s", msg);
  endtask

  // PTP time bus, in half nanoseconds so 2.5 ns per cycle is exact
  longint t2 = 64'd2_000_000_000_000;
  int     incr2 = 5;
  longint step_to = -1;
  logic [47:0] bus_sec = '0;
  logic [29:0] bus_ns = '0;
  logic        bus_step = 1'b0;
  longint      hist[0:15];
  longint      step_cycle = -100;

  always @(posedge clk) begin
    longint ns;
    if (step_to >= 0) begin
      t2 = step_to * 2;
      step_to = -1;
      bus_step <= 1'b1;
      step_cycle = cyc;
    end else begin
      t2 = t2 + incr2;
      bus_step <= 1'b0;
    end
    ns = t2 / 2;
    bus_sec <= 48'(ns / NS_PER_SEC);
    bus_ns <= 30'(ns % NS_PER_SEC);
    for (int j = 15; j > 0; j--) hist[j] <= hist[j-1];
    hist[0] <= ns;
  end

  function automatic longint now_ns();
    return hist[0];
  endfunction

  // DUT
  logic        cfg_req = 1'b0;
  logic        cfg_we = 1'b0;
  logic [11:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  wire         cfg_ack;
  wire  [31:0] cfg_rdata;
  wire         cfg_err;
  wire  [14:0] sch_cfg_req;
  wire         sch_cfg_we;
  wire  [ 7:0] sch_cfg_addr;
  wire  [31:0] sch_cfg_wdata;
  logic [14:0] sch_cfg_ack;
  logic [15*32-1:0] sch_cfg_rdata;
  logic [14:0] sch_cfg_err;
  logic [14:0] sch_gate_change;
  logic [14:0] sch_gate_error;
  logic [14:0] sch_overrun;
  wire         irq_gate_change;
  wire         irq_gate_error;
  wire         mib_valid;
  logic        mib_ready = 1'b1;
  wire  [ 3:0] mib_port;
  wire  [ 5:0] mib_counter;
  wire  [15:0] mib_octets;

  icn_sched_regs #(
      .PORT_PRESENT(15'h5004)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_req        (cfg_req),
      .cfg_we         (cfg_we),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_ack        (cfg_ack),
      .cfg_rdata      (cfg_rdata),
      .cfg_err        (cfg_err),
      .sch_cfg_req    (sch_cfg_req),
      .sch_cfg_we     (sch_cfg_we),
      .sch_cfg_addr   (sch_cfg_addr),
      .sch_cfg_wdata  (sch_cfg_wdata),
      .sch_cfg_ack    (sch_cfg_ack),
      .sch_cfg_rdata  (sch_cfg_rdata),
      .sch_cfg_err    (sch_cfg_err),
      .sch_gate_change(sch_gate_change),
      .sch_gate_error (sch_gate_error),
      .sch_overrun    (sch_overrun),
      .irq_gate_change(irq_gate_change),
      .irq_gate_error (irq_gate_error),
      .mib_valid      (mib_valid),
      .mib_ready      (mib_ready),
      .mib_port       (mib_port),
      .mib_counter    (mib_counter),
      .mib_octets     (mib_octets)
  );

  // Per-instance port signals
  logic [7:0] q_nonempty[NI];
  logic [7:0] q_head_valid[NI];
  logic [10:0] head_len[NI][8];
  logic [7:0] preempt_mask[NI];
  logic [1:0] add_frag[NI];
  logic rtag[NI];
  logic port_down[NI];
  logic tx_open[NI];
  logic ptx_open[NI];
  logic mm_active[NI];
  logic mm_verifying[NI];
  logic tx_active[NI];
  logic tx_pre[NI];
  wire hold[NI];
  wire exp_valid[NI];
  logic exp_ready[NI];
  wire [2:0] exp_class[NI];
  wire pre_valid[NI];
  logic pre_ready[NI];
  wire [2:0] pre_class[NI];
  wire [7:0] gate_open[NI];
  wire [7:0] fit_ok[NI];

  function automatic int port_of(int i);
    return (i == SPUR) ? 2 : 12;
  endfunction

  generate
    for (genvar i = 0; i < NI; i++) begin : g_dut
      localparam int P = (i == 0) ? 2 : 12;
      wire [8*11-1:0] len_bus;
      for (genvar c = 0; c < 8; c++) begin : g_len
        assign len_bus[11*c+:11] = head_len[i][c];
      end
      wire ack;
      wire [31:0] rdata;
      wire err;
      wire change;
      wire error;
      wire ovr;

      icn_sched #(
          .PORT(P)
      ) u_sched (
          .clk             (clk),
          .rst_n           (rst_n),
          .q_nonempty      (q_nonempty[i]),
          .q_head_valid    (q_head_valid[i]),
          .q_head_len      (len_bus),
          .preempt_mask    (preempt_mask[i]),
          .add_frag_size   (add_frag[i]),
          .rtag_insert     (rtag[i]),
          .port_down       (port_down[i]),
          .sts_tx_open     (tx_open[i]),
          .sts_ptx_open    (ptx_open[i]),
          .sts_mm_active   (mm_active[i]),
          .sts_mm_verifying(mm_verifying[i]),
          .sts_tx_active   (tx_active[i]),
          .sts_tx_pre      (tx_pre[i]),
          .hold            (hold[i]),
          .ptp_time_sec    (bus_sec),
          .ptp_time_ns     (bus_ns),
          .time_step       (bus_step),
          .cfg_req         (sch_cfg_req[P]),
          .cfg_we          (sch_cfg_we),
          .cfg_addr        (sch_cfg_addr),
          .cfg_wdata       (sch_cfg_wdata),
          .cfg_ack         (ack),
          .cfg_rdata       (rdata),
          .cfg_err         (err),
          .irq_gate_change (change),
          .irq_gate_error  (error),
          .overrun         (ovr),
          .exp_sel_valid   (exp_valid[i]),
          .exp_sel_ready   (exp_ready[i]),
          .exp_sel_class   (exp_class[i]),
          .exp_busy        (1'b0),
          .pre_sel_valid   (pre_valid[i]),
          .pre_sel_ready   (pre_ready[i]),
          .pre_sel_class   (pre_class[i]),
          .pre_busy        (1'b0)
      );

      assign gate_open[i] = u_sched.gate_open;
      assign fit_ok[i]    = u_sched.fit_ok;
    end
  endgenerate

  // Host port scheduler, wired as the top level wires it: no merge sublayer, and the wire busy
  // while its reader holds a frame
  logic [7:0] host_queued = 8'h00;
  logic       host_ready = 1'b0;
  logic       host_busy = 1'b0;
  logic       host_poke = 1'b0;
  wire        host_ack;
  wire [31:0] host_rdata;
  wire        host_err;
  wire        host_change;
  wire        host_error;
  wire        host_ovr;
  wire        host_exp_valid;
  wire [ 2:0] host_exp_class;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        host_hold;
  wire        host_pre_valid;
  wire [ 2:0] host_pre_class;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_sched #(
      .PORT(14)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_n),
      .q_nonempty      (host_queued),
      .q_head_valid    (host_queued),
      .q_head_len      ({8{11'd1518}}),
      .preempt_mask    (8'h00),
      .add_frag_size   (2'd0),
      .rtag_insert     (1'b0),
      .port_down       (1'b0),
      .sts_tx_open     (1'b1),
      .sts_ptx_open    (1'b0),
      .sts_mm_active   (1'b0),
      .sts_mm_verifying(1'b0),
      .sts_tx_active   (host_busy),
      .sts_tx_pre      (1'b0),
      .hold            (host_hold),
      .ptp_time_sec    (bus_sec),
      .ptp_time_ns     (bus_ns),
      .time_step       (bus_step),
      .cfg_req         (sch_cfg_req[14]),
      .cfg_we          (sch_cfg_we),
      .cfg_addr        (sch_cfg_addr),
      .cfg_wdata       (sch_cfg_wdata),
      .cfg_ack         (host_ack),
      .cfg_rdata       (host_rdata),
      .cfg_err         (host_err),
      .irq_gate_change (host_change),
      .irq_gate_error  (host_error),
      .overrun         (host_ovr),
      .exp_sel_valid   (host_exp_valid),
      .exp_sel_ready   (host_ready),
      .exp_sel_class   (host_exp_class),
      .exp_busy        (host_busy),
      .pre_sel_valid   (host_pre_valid),
      .pre_sel_ready   (1'b0),
      .pre_sel_class   (host_pre_class),
      .pre_busy        (1'b0)
  );

  always @(*) begin
    sch_cfg_ack     = '0;
    sch_cfg_rdata   = '0;
    sch_cfg_err     = '0;
    sch_gate_change = '0;
    sch_gate_error  = '0;
    sch_overrun     = '0;
    sch_cfg_ack[2]            = g_dut[0].ack;
    sch_cfg_rdata[2*32+:32]   = g_dut[0].rdata;
    sch_cfg_err[2]            = g_dut[0].err;
    sch_gate_change[2]        = g_dut[0].change;
    sch_gate_error[2]         = g_dut[0].error;
    sch_overrun[2]            = g_dut[0].ovr;
    sch_cfg_ack[12]           = g_dut[1].ack;
    sch_cfg_rdata[12*32+:32]  = g_dut[1].rdata;
    sch_cfg_err[12]           = g_dut[1].err;
    sch_gate_change[12]       = g_dut[1].change;
    sch_gate_error[12]        = g_dut[1].error;
    sch_overrun[12]           = g_dut[1].ovr;
    sch_cfg_ack[14]           = host_ack;
    sch_cfg_rdata[14*32+:32]  = host_rdata;
    sch_cfg_err[14]           = host_err;
    sch_gate_change[14]       = host_change;
    sch_gate_error[14]        = host_error;
    sch_overrun[14]           = host_ovr || host_poke;
  end

  // Register access
  task automatic reg_access(input int port, input int off, input bit we, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    @(negedge clk);
    cfg_req   = 1'b1;
    cfg_we    = we;
    cfg_addr  = 12'(port * 'h100 + off);
    cfg_wdata = wdata;
    @(negedge clk);
    cfg_req = 1'b0;
    for (int k = 0; k < 2000 && !cfg_ack; k++) @(negedge clk);
    if (!cfg_ack) fail("configuration access never answered");
    rdata = cfg_rdata;
    err   = cfg_err;
  endtask

  task automatic wr(input int port, input int off, input logic [31:0] data);
    logic [31:0] rd;
    bit err;
    reg_access(port, off, 1'b1, data, rd, err);
    if (err) fail($sformatf("write of port %0d offset %0h refused", port, off));
  endtask

  task automatic rd(input int port, input int off, output logic [31:0] data);
    bit err;
    reg_access(port, off, 1'b0, 32'd0, data, err);
    if (err) fail($sformatf("read of port %0d offset %0h refused", port, off));
  endtask

  // Models and checks
  gate_model model[NI];
  int        mib_count[16];
  int        checks_gate = 0;
  int        checks_hold = 0;
  int        checks_fit = 0;
  int        fit_true = 0;
  int        fit_false = 0;
  int        hold_rises = 0;
  int        hold_rises_port[NI] = '{0, 0};
  longint    quiet_until[NI];
  bit        checking = 1'b0;
  bit        hold_prev[NI];

  always @(negedge clk) for (int i = 0; i < NI; i++) hold_prev[i] <= hold[i];

  // the fit check sees a new length or mode a few cycles late
  longint fit_input_cycle[NI];
  longint preempt_cycle[NI];
  logic [10:0] len_prev[NI][8];
  logic [7:0] preempt_prev[NI];
  logic active_prev[NI];
  logic [1:0] frag_prev[NI];
  logic rtag_prev[NI];
  always @(negedge clk) begin
    for (int i = 0; i < NI; i++) begin
      bit changed;
      changed = 0;
      for (int c = 0; c < 8; c++) if (len_prev[i][c] != head_len[i][c]) changed = 1;
      if (preempt_prev[i] != preempt_mask[i] || active_prev[i] != mm_active[i] ||
          frag_prev[i] != add_frag[i] || rtag_prev[i] != rtag[i])
        changed = 1;
      if (changed) fit_input_cycle[i] = cyc;
      if (preempt_prev[i] != preempt_mask[i]) preempt_cycle[i] = cyc;
      len_prev[i] = head_len[i];
      preempt_prev[i] = preempt_mask[i];
      active_prev[i] = mm_active[i];
      frag_prev[i] = add_frag[i];
      rtag_prev[i] = rtag[i];
    end
  end

  always @(posedge clk) begin
    if (rst_n && mib_valid && mib_ready) begin
      if (mib_counter != 6'd19) fail("counter event that is not TX_OVERRUN");
      mib_count[mib_port]++;
    end
  end

  task automatic dump_window(input logic v[6], input logic [33:0] d[6], input logic [7:0] g[6],
                             input logic [1:0] op[6], input logic sw[6]);
    for (int k = 0; k < 6; k++)
      $display("slot %0d: v %0d d %0d gates %h op %0d swap %0d", k, v[k], $signed(d[k]), g[k],
               op[k], sw[k]);
  endtask

  // Window and model state, printed when a check fails
  task automatic dump(input int i);
    $display("bus: %0d %0d %0d %0d %0d", hist[0], hist[1], hist[2], hist[3], hist[4]);
    for (int k = 0; k < model[i].evq.size() && k < 8; k++)
      $display("model ev %0d: t %0d gates %h op %0d swap %0d lst %0d idx %0d", k,
               model[i].evq[k].t, model[i].evq[k].gates, model[i].evq[k].op,
               model[i].evq[k].swap, model[i].evq[k].lst, model[i].evq[k].idx);
    if (i == TRUNK) dump_window(g_dut[1].u_sched.u_gate.u_window.sl_v_q,
                                g_dut[1].u_sched.u_gate.u_window.sl_d_q,
                                g_dut[1].u_sched.u_gate.u_window.sl_gates_q,
                                g_dut[1].u_sched.u_gate.u_window.sl_op_q,
                                g_dut[1].u_sched.u_gate.u_window.sl_swap_q);
    else dump_window(g_dut[0].u_sched.u_gate.u_window.sl_v_q,
                     g_dut[0].u_sched.u_gate.u_window.sl_d_q,
                     g_dut[0].u_sched.u_gate.u_window.sl_gates_q,
                     g_dut[0].u_sched.u_gate.u_window.sl_op_q,
                     g_dut[0].u_sched.u_gate.u_window.sl_swap_q);
    $display("pending %0d/%0d model %0d, preempt %h active %0d frag %0d", g_dut[0].u_sched.u_gate.pending,
             g_dut[1].u_sched.u_gate.pending, model[i].pending_at(hist[LAT_FIT_WIN]),
             preempt_mask[i], mm_active[i], add_frag[i]);
  endtask

  // The model follows the window's time; every output is compared with the model at the time
  // the bus showed its latency ago
  always @(negedge clk) begin
    if (rst_n && checking) begin
      for (int i = 0; i < NI; i++) begin
        if (cyc > step_cycle + 8 && hist[LAT_FIT_WIN] >= quiet_until[i]) begin
          model[i].advance(hist[LAT_FIT_WIN]);
          if (gate_open[i] !== 8'(model[i].gates_at(hist[LAT_GATE]))) begin
            dump(i);
            fail($sformatf("port %0d gates %h, model %h at %0d ns", port_of(i), gate_open[i],
                           model[i].gates_at(hist[LAT_GATE]), hist[LAT_GATE]));
          end
          checks_gate++;
          // hold follows a new preemptable mask a cycle late
          if (cyc >= preempt_cycle[i] + 3) begin
            if (hold[i] !== model[i].hold_at(hist[LAT_GATE], hist[LAT_HOLD_WIN],
                                             hist[LAT_HOLD_DIST], int'(add_frag[i]),
                                             int'(preempt_mask[i]))) begin
              dump(i);
              fail($sformatf("port %0d hold %b, model %b at %0d ns", port_of(i), hold[i],
                             !hold[i], hist[LAT_GATE]));
            end
            checks_hold++;
          end
          if (hold[i] && !hold_prev[i]) begin
            hold_rises++;
            hold_rises_port[i]++;
          end
          for (int c = 0; c < 8; c++) begin
            bit want;
            if (cyc < fit_input_cycle[i] + 6 || len_prev[i][c] != head_len[i][c] ||
                preempt_prev[i] != preempt_mask[i] || active_prev[i] != mm_active[i] ||
                frag_prev[i] != add_frag[i] || rtag_prev[i] != rtag[i])
              continue;
            // the fit check only matters while the gate is open
            if (((model[i].gates_at(hist[LAT_FIT_WIN]) >> c) & 1) == 0) continue;
            want = model[i].fit_at(hist[LAT_FIT_WIN], hist[LAT_FIT_DIST], c, int'(head_len[i][c]),
                                       preempt_mask[i][c], mm_active[i], int'(add_frag[i]),
                                       rtag[i]);
            if (fit_ok[i][c] !== want) begin
              dump(i);
              fail($sformatf("port %0d class %0d fit %b, model %b at %0d ns (len %0d)",
                             port_of(i), c, fit_ok[i][c], want, hist[LAT_FIT_DIST],
                             head_len[i][c]));
            end
            checks_fit++;
            if (want) fit_true++;
            else fit_false++;
          end
        end
      end
    end
  end

  // List programming
  task automatic write_list(input int i, input gcl_list_t l);
    int p = port_of(i);
    wr(p, ADMIN_SEC_HI, 32'(l.base / NS_PER_SEC >> 32));
    wr(p, ADMIN_SEC_LO, 32'(l.base / NS_PER_SEC));
    wr(p, ADMIN_NS, 32'(l.base % NS_PER_SEC));
    wr(p, ADMIN_CYCLE, 32'(l.cycle));
    wr(p, ADMIN_EXT, 32'd1000);
    wr(p, ADMIN_LEN, 32'(l.len));
    for (int e = 0; e < l.len; e++) begin
      wr(p, LIST_INDEX, 32'(e));
      wr(p, LIST_GATES, 32'((l.op[e] << 16) | l.gates[e]));
      wr(p, LIST_INTERVAL, 32'(l.ivl[e]));
      wr(p, LIST_CMD, 32'd2);
    end
  endtask

  task automatic write_base(input int i, input longint base);
    int p = port_of(i);
    wr(p, ADMIN_SEC_HI, 32'(base / NS_PER_SEC >> 32));
    wr(p, ADMIN_SEC_LO, 32'(base / NS_PER_SEC));
    wr(p, ADMIN_NS, 32'(base % NS_PER_SEC));
  endtask

  // ConfigChange; the model takes the list when the hardware accepts it
  longint change_cycles_max = 0;

  task automatic change(input int i, input gcl_list_t l, input bit expect_ok);
    logic [31:0] errors_old, errors_new;
    longint t_write;
    int p = port_of(i);
    rd(p, CHANGE_ERRORS, errors_old);
    quiet_until[i] = 64'h7FFF_FFFF_FFFF_FFFF;
    t_write = cyc;
    wr(p, GATE_CMD, 32'd1);
    if (cyc - t_write > change_cycles_max) change_cycles_max = cyc - t_write;
    if (cyc - t_write > 200 + 8) fail($sformatf("ConfigChange took %0d cycles", cyc - t_write));
    l.accept = now_ns();
    rd(p, CHANGE_ERRORS, errors_new);
    if (expect_ok) begin
      if (errors_new != errors_old) fail($sformatf("port %0d change refused", p));
      model[i].accept(l);
    end else if (errors_new != errors_old + 1) begin
      fail($sformatf("port %0d change accepted, expected a refusal", p));
    end
    // the window is rebuilt after a change, so the checks pause briefly
    quiet_until[i] = now_ns() + 400;
  endtask

  function automatic gcl_list_t make_list(longint base, longint cycle, int len);
    gcl_list_t l;
    l.base = base;
    l.cycle = cycle;
    l.len = len;
    l.accept = 0;
    for (int e = 0; e < 64; e++) begin
      l.ivl[e] = 1000;
      l.gates[e] = 'hFF;
      l.op[e] = OP_SET;
    end
    return l;
  endfunction

  task automatic wait_ns(input longint t);
    longint t_end = now_ns() + t;
    while (now_ns() < t_end) @(negedge clk);
  endtask

  task automatic time_set(input longint t);
    @(negedge clk);
    step_to = t;
    @(negedge clk);
    for (int i = 0; i < NI; i++) model[i].reset(now_ns());
  endtask

  // Scenarios

  // after reset every gate is open and hold is released
  task automatic test_reset_state();
    logic [31:0] st;
    for (int i = 0; i < NI; i++) begin
      if (gate_open[i] !== 8'hFF) fail("a gate is closed after reset");
      if (hold[i] !== 1'b0) fail("hold asserted after reset");
      rd(port_of(i), GATE_STATUS, st);
      if (st !== 32'h0000_FF00) fail($sformatf("GATE_STATUS %h after reset", st));
    end
    $display("reset state: gates open, hold released");
  endtask

  // first list after reset starts at its base time, 64 entries of 16 cycles each
  task automatic test_first_list_prefetch();
    gcl_list_t l = make_list(now_ns() + 20_000, 64 * 40, 64);
    for (int e = 0; e < 64; e++) begin
      l.ivl[e] = 40;
      l.gates[e] = (e * 37 + 11) & 'hFF;
    end
    write_list(TRUNK, l);
    change(TRUNK, l, 1);
    wait_ns(l.base - now_ns() + 10 * l.cycle);
    $display("first list: 64 entries of 40 ns followed for 10 cycles");
  endtask

  // a new list with its base time in the middle of an old cycle
  task automatic test_swap_mid_cycle();
    gcl_list_t a = make_list(now_ns() + 10_000, 10_000, 3);
    gcl_list_t b;
    a.ivl[0] = 2_000; a.gates[0] = 'h81;
    a.ivl[1] = 3_000; a.gates[1] = 'h42;
    a.ivl[2] = 1_000; a.gates[2] = 'h24;
    write_list(TRUNK, a);
    change(TRUNK, a, 1);
    wait_ns(a.base - now_ns() + 2 * a.cycle + 500);
    // base time 3.25 cycles ahead, so one whole cycle and part of the next are cut
    b = make_list(a.base + 5 * a.cycle + 3_250, 7_000, 2);
    b.ivl[0] = 1_500; b.gates[0] = 'h0F;
    b.ivl[1] = 5_000; b.gates[1] = 'hF0;
    write_list(TRUNK, b);
    change(TRUNK, b, 1);
    wait_ns(b.base - now_ns() + 3 * b.cycle);
    $display("swap in mid-cycle at the base time");
  endtask

  // a base time in the past is refused and the old list keeps running
  task automatic test_base_in_past();
    gcl_list_t b = make_list(now_ns() + 500, 5_000, 1);
    logic [31:0] errors;
    int irq_seen = 0;
    fork
      begin
        for (int k = 0; k < 4000; k++) begin
          @(posedge clk);
          if (irq_gate_error) irq_seen++;
        end
      end
      begin
        b.gates[0] = 'h01;
        b.ivl[0] = 5_000;
        write_list(TRUNK, b);
        b.base = now_ns() - 1000;
        wr(port_of(TRUNK), ADMIN_SEC_HI, 32'(b.base / NS_PER_SEC >> 32));
        wr(port_of(TRUNK), ADMIN_SEC_LO, 32'(b.base / NS_PER_SEC));
        wr(port_of(TRUNK), ADMIN_NS, 32'(b.base % NS_PER_SEC));
        change(TRUNK, b, 0);
        // one that is only a little ahead is refused too
        b.base = now_ns() + 300;
        wr(port_of(TRUNK), ADMIN_SEC_LO, 32'(b.base / NS_PER_SEC));
        wr(port_of(TRUNK), ADMIN_NS, 32'(b.base % NS_PER_SEC));
        change(TRUNK, b, 0);
      end
    join
    if (irq_seen != 2) fail($sformatf("GATE_ERROR raised %0d times for two refusals", irq_seen));
    rd(port_of(TRUNK), CHANGE_ERRORS, errors);
    wait_ns(30_000);
    $display("base time in the past refused, %0d errors counted", errors);
  endtask

  // set the time back and forward: gates open, hold released, nothing pending
  task automatic test_time_step();
    gcl_list_t l = make_list(now_ns() + 5_000, 4_000, 2);
    logic [31:0] st;
    l.ivl[0] = 2_000; l.gates[0] = 'h00; l.op[0] = OP_HOLD;
    l.ivl[1] = 2_000; l.gates[1] = 'h00; l.op[1] = OP_SET;
    write_list(TRUNK, l);
    change(TRUNK, l, 1);
    wait_ns(l.base - now_ns() + 3_000);
    if (gate_open[TRUNK] !== 8'h00 || hold[TRUNK] !== 1'b1) fail("list not in force before the step");
    time_set(now_ns() - 1_000_000_000);
    repeat (4) @(negedge clk);
    if (gate_open[TRUNK] !== 8'hFF) fail("gates not open after a step back");
    if (hold[TRUNK] !== 1'b0) fail("hold not released after a step back");
    rd(port_of(TRUNK), GATE_STATUS, st);
    if (st[1:0] !== 2'b00) fail("list still running after a step");
    wait_ns(20_000);
    // a pending change is dropped by a step forward
    l.base = now_ns() + 50_000;
    write_list(TRUNK, l);
    change(TRUNK, l, 1);
    time_set(now_ns() + 2_000_000_000);
    repeat (4) @(negedge clk);
    rd(port_of(TRUNK), GATE_STATUS, st);
    if (st[0] !== 1'b0) fail("change still pending after a step");
    wait_ns(60_000);
    if (gate_open[TRUNK] !== 8'hFF) fail("dropped change took effect");
    // and a new base time starts the list again
    l.base = now_ns() + 3_000;
    write_list(TRUNK, l);
    change(TRUNK, l, 1);
    wait_ns(l.base - now_ns() + 10_000);
    $display("time steps back and forward");
  endtask

  // hold rises its lead before a SetAndHoldMAC entry and falls with SetAndReleaseMAC
  task automatic test_hold_spur();
    gcl_list_t l = make_list(now_ns() + 10_000, 1_000_000, 4);
    longint lead = model[SPUR].hold_lead_ns(0);
    l.ivl[0] = 400_000; l.gates[0] = 'h7F; l.op[0] = OP_SET;
    l.ivl[1] = 200_000; l.gates[1] = 'h80; l.op[1] = OP_HOLD;
    l.ivl[2] = 300_000; l.gates[2] = 'hFF; l.op[2] = OP_RELEASE;
    l.ivl[3] = 100_000; l.gates[3] = 'h80; l.op[3] = OP_HOLD;
    preempt_mask[SPUR] = 8'h0F;
    mm_active[SPUR] = 1'b1;
    write_list(SPUR, l);
    change(SPUR, l, 1);
    // 25 ns per cycle for the long intervals
    incr2 = 50;
    wait_ns(l.base - now_ns() + 400_000 - lead - 2_000);
    if (hold[SPUR]) fail("hold early");
    wait_ns(4_000);
    if (!hold[SPUR]) fail("hold not raised by its lead");
    wait_ns(2 * l.cycle);
    incr2 = 5;
    $display("hold lead %0d ns before SetAndHoldMAC", lead);
  endtask


  // Reader: takes every offer while on, and keeps the classes and times of the takes
  bit     reader_on[NI];
  int     take_class[NI][$];
  longint take_time[NI][$];
  longint take_cycle[NI][$];

  always @(negedge clk) begin
    for (int i = 0; i < NI; i++) begin
      exp_ready[i] = reader_on[i];
      pre_ready[i] = reader_on[i];
    end
  end

  // takes of the preemptable path
  int     pre_take_class[NI][$];
  longint pre_take_time[NI][$];

  always @(posedge clk) begin
    for (int i = 0; i < NI; i++) begin
      if (rst_n && pre_valid[i] && pre_ready[i]) begin
        pre_take_class[i].push_back(int'(pre_class[i]));
        pre_take_time[i].push_back(hist[0]);
      end
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < NI; i++) begin
      if (rst_n && exp_valid[i] && exp_ready[i]) begin
        take_class[i].push_back(int'(exp_class[i]));
        take_time[i].push_back(hist[0]);
        take_cycle[i].push_back(cyc);
      end
    end
  end

  // a class whose frame never fits its window is never offered, and a shorter frame goes only
  // at the start of the window
  task automatic test_never_fits();
    gcl_list_t l = make_list(now_ns() + 5_000, 10_000, 2);
    int takes3 = 0;
    int takes0 = 0;
    l.ivl[0] = 2_000; l.gates[0] = 'h08;
    l.ivl[1] = 8_000; l.gates[1] = 'h01;
    head_len[TRUNK][3] = 11'd1522;
    head_len[TRUNK][0] = 11'd64;
    q_head_valid[TRUNK] = 8'h09;
    write_list(TRUNK, l);
    change(TRUNK, l, 1);
    tx_open[TRUNK] = 1'b1;
    take_class[TRUNK].delete();
    take_time[TRUNK].delete();
    reader_on[TRUNK] = 1'b1;
    wait_ns(l.base - now_ns() + 5 * l.cycle);
    foreach (take_class[TRUNK][k]) begin
      if (take_class[TRUNK][k] == 3) fail("a frame that never fits was offered");
      if (take_class[TRUNK][k] == 0) takes0++;
    end
    if (takes0 == 0) fail("class 0 never offered");
    // 100 bytes need 174 byte times, so they may start in the first 608 ns of the window
    head_len[TRUNK][3] = 11'd100;
    take_class[TRUNK].delete();
    take_time[TRUNK].delete();
    wait_ns(5 * l.cycle);
    reader_on[TRUNK] = 1'b0;
    foreach (take_class[TRUNK][k]) begin
      if (take_class[TRUNK][k] == 3) begin
        longint offset = (take_time[TRUNK][k] - l.base) % l.cycle;
        takes3++;
        if (offset > 608 + 20) fail($sformatf("class 3 taken %0d ns into its window", offset));
      end
    end
    if (takes3 == 0) fail("a frame that fits was never offered");
    tx_open[TRUNK] = 1'b0;
    $display("fit check: 1,522 bytes never offered, 100 bytes offered %0d times", takes3);
  endtask

  // With preemption active an express frame may wait for a preemptable mPacket to reach a cut,
  // so it needs the hold lead in place of the start allowance. 100 bytes need 174 byte times
  // without preemption, and 124 plus the lead of 193 (addFragSize 0) or 257 (addFragSize 1)
  // with it, so in a 3 us window they may start in its first 1,608 ns, its first 464 ns, or never.
  task automatic test_express_wait();
    gcl_list_t l = make_list(now_ns() + 5_000, 10_000, 2);
    longint limit[3] = '{464, -1, 1_608};
    l.ivl[0] = 3_000; l.gates[0] = 'h20;
    l.ivl[1] = 7_000; l.gates[1] = 'h01;
    head_len[TRUNK][5] = 11'd100;
    q_head_valid[TRUNK] = 8'h20;
    preempt_mask[TRUNK] = 8'h0F;
    write_list(TRUNK, l);
    change(TRUNK, l, 1);
    wait_ns(l.base - now_ns() + l.cycle);
    tx_open[TRUNK] = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      longint latest = -1;
      int takes = 0;
      mm_active[TRUNK] = (phase < 2);
      add_frag[TRUNK] = 2'(phase == 1);
      wait_ns(l.cycle);
      take_class[TRUNK].delete();
      take_time[TRUNK].delete();
      reader_on[TRUNK] = 1'b1;
      wait_ns(5 * l.cycle);
      reader_on[TRUNK] = 1'b0;
      foreach (take_class[TRUNK][k]) begin
        longint offset = (take_time[TRUNK][k] - l.base) % l.cycle;
        if (take_class[TRUNK][k] != 5) continue;
        takes++;
        if (offset > latest) latest = offset;
      end
      if (limit[phase] < 0 && takes != 0)
        fail($sformatf("express class offered with no room for the wait, addFragSize %0d",
                       add_frag[TRUNK]));
      if (limit[phase] >= 0 && takes == 0) fail($sformatf("express class never offered (%0d)", phase));
      if (latest > limit[phase] + 20)
        fail($sformatf("express class taken %0d ns into its window, %0d allowed (%0d)", latest,
                       limit[phase], phase));
      if (phase == 2 && latest <= limit[0] + 20)
        fail("without preemption the express class was held back as if waiting for a cut");
      $display("express wait: phase %0d, %0d takes, latest %0d ns into the window", phase, takes,
               latest);
    end
    tx_open[TRUNK] = 1'b0;
    q_head_valid[TRUNK] = 8'h00;
    preempt_mask[TRUNK] = 8'h00;
    mm_active[TRUNK] = 1'b0;
    add_frag[TRUNK] = 2'd0;
  endtask

  // Hold also rises its lead before a SetGateStates entry that closes a preemptable class and
  // falls as the entry starts. With preemption active the class then needs only the lead and
  // the allowance, 193 + 50 byte times, so in a 10 us window a 1,500-byte frame, which needs
  // 1,574 byte times whole, is offered on the preemptable path in the first 8,056 ns. Without
  // preemption it never fits.
  task automatic test_pre_close_hold();
    gcl_list_t l = make_list(now_ns() + 5_000, 20_000, 2);
    longint lead = model[TRUNK].hold_lead_ns(0);
    longint limit = 10_000 - lead - 50 * 8;
    longint close_t;
    int rises;
    l.ivl[0] = 10_000; l.gates[0] = 'h03; l.op[0] = OP_SET;
    l.ivl[1] = 10_000; l.gates[1] = 'h02; l.op[1] = OP_SET;
    preempt_mask[TRUNK] = 8'h01;
    mm_active[TRUNK] = 1'b1;
    head_len[TRUNK][0] = 11'd1500;
    q_head_valid[TRUNK] = 8'h01;
    write_list(TRUNK, l);
    change(TRUNK, l, 1);
    close_t = l.base + l.cycle + 10_000;
    wait_ns(close_t - now_ns() - lead - 200);
    if (hold[TRUNK]) fail("hold early before the close of a preemptable class");
    wait_ns(400);
    if (!hold[TRUNK]) fail("hold not raised by its lead before the close of a preemptable class");
    wait_ns(close_t - now_ns() + 100);
    if (hold[TRUNK]) fail("hold kept after the close of a preemptable class");

    // one rise a cycle, and long frames offered up to the lead before the close
    for (int phase = 0; phase < 2; phase++) begin
      longint latest = -1;
      int takes = 0;
      mm_active[TRUNK] = (phase == 0);
      tx_open[TRUNK] = 1'b1;
      ptx_open[TRUNK] = 1'b1;
      wait_ns(l.cycle);
      take_class[TRUNK].delete();
      pre_take_class[TRUNK].delete();
      pre_take_time[TRUNK].delete();
      rises = hold_rises_port[TRUNK];
      reader_on[TRUNK] = 1'b1;
      wait_ns(4 * l.cycle);
      reader_on[TRUNK] = 1'b0;
      rises = hold_rises_port[TRUNK] - rises;
      foreach (pre_take_class[TRUNK][k]) begin
        longint offset = (pre_take_time[TRUNK][k] - l.base) % l.cycle;
        if (pre_take_class[TRUNK][k] != 0) continue;
        takes++;
        if (offset > latest) latest = offset;
      end
      foreach (take_class[TRUNK][k])
        if (take_class[TRUNK][k] == 0) fail("1,500-byte frame offered on the express path");
      if (rises != 4) fail($sformatf("%0d hold rises in 4 cycles with one close each", rises));
      if (phase == 0) begin
        if (takes == 0) fail("long preemptable frame never offered ahead of hold");
        if (latest > limit + 20 || latest < limit - 100)
          fail($sformatf("preemptable class last taken %0d ns into its window, %0d allowed",
                         latest, limit));
      end else if (takes != 0) begin
        fail("preemptable class offered on the preemptable path without preemption");
      end
      $display("hold ahead of a preemptable close: phase %0d, %0d takes, latest %0d ns, %0d rises",
               phase, takes, latest, rises);
    end
    tx_open[TRUNK] = 1'b0;
    ptx_open[TRUNK] = 1'b0;
    q_head_valid[TRUNK] = 8'h00;
    preempt_mask[TRUNK] = 8'h00;
    mm_active[TRUNK] = 1'b0;
  endtask

  // a frame on the wire when a swap closes its gate counts TX_OVERRUN
  task automatic test_overrun();
    gcl_list_t a = make_list(now_ns() + 5_000, 10_000, 1);
    gcl_list_t b;
    int overrun_old = mib_count[12];
    a.gates[0] = 'hFF; a.ivl[0] = 10_000;
    write_list(TRUNK, a);
    change(TRUNK, a, 1);
    wait_ns(a.base - now_ns() + 1_000);
    q_head_valid[TRUNK] = 8'h04;
    head_len[TRUNK][2] = 11'd200;
    tx_open[TRUNK] = 1'b1;
    take_class[TRUNK].delete();
    reader_on[TRUNK] = 1'b1;
    while (take_class[TRUNK].size() == 0 || take_class[TRUNK][$] != 2) @(negedge clk);
    reader_on[TRUNK] = 1'b0;
    tx_open[TRUNK] = 1'b0;
    repeat (10) @(negedge clk);
    tx_active[TRUNK] = 1'b1;
    // a change accepted while the frame is on the wire closes its gate at the swap
    b = make_list(0, 10_000, 2);
    b.gates[0] = 'hFB; b.ivl[0] = 5_000;
    b.gates[1] = 'hFF; b.ivl[1] = 5_000;
    write_list(TRUNK, b);
    b.base = now_ns() + 3_000;
    write_base(TRUNK, b.base);
    change(TRUNK, b, 1);
    wait_ns(b.base - now_ns() + 200);
    tx_active[TRUNK] = 1'b0;
    repeat (40) @(negedge clk);
    if (mib_count[12] != overrun_old + 1)
      fail($sformatf("TX_OVERRUN counted %0d times, expected once", mib_count[12] - overrun_old));
    // closes with nothing on the wire count nothing
    wait_ns(3 * b.cycle);
    if (mib_count[12] != overrun_old + 1) fail("TX_OVERRUN counted without a frame on the wire");
    if (mib_count[2] != 0) fail("TX_OVERRUN counted on the spur");
    $display("TX_OVERRUN counted for a gate closed by a swap");
  endtask

  // The host port counts no TX_OVERRUN. Class 0 is closed for 9 us and open for 1 us of a 10 us
  // cycle, and a 1,518-byte frame waiting in it is taken in the open window. Its extraction keeps
  // the reader busy across the close. A pulse on the region block's host input counts nothing
  // either.
  task automatic test_host_overrun();
    longint base = now_ns() + 5_000;
    int count_old = mib_count[14];
    int pulses = 0;
    bit taken = 0;
    wr(14, ADMIN_SEC_HI, 32'(base / NS_PER_SEC >> 32));
    wr(14, ADMIN_SEC_LO, 32'(base / NS_PER_SEC));
    wr(14, ADMIN_NS, 32'(base % NS_PER_SEC));
    wr(14, ADMIN_CYCLE, 32'd10_000);
    wr(14, ADMIN_EXT, 32'd1000);
    wr(14, ADMIN_LEN, 32'd2);
    wr(14, LIST_INDEX, 32'd0);
    wr(14, LIST_GATES, 32'h0000_00FE);
    wr(14, LIST_INTERVAL, 32'd9_000);
    wr(14, LIST_CMD, 32'd2);
    wr(14, LIST_INDEX, 32'd1);
    wr(14, LIST_GATES, 32'h0000_00FF);
    wr(14, LIST_INTERVAL, 32'd1_000);
    wr(14, LIST_CMD, 32'd2);
    wr(14, GATE_CMD, 32'd1);
    wait_ns(base - now_ns() + 2_000);
    host_queued = 8'h01;
    host_ready  = 1'b1;
    fork
      begin
        while (now_ns() < base + 14_000) begin
          @(posedge clk);
          if (host_ovr) pulses++;
        end
      end
      begin
        while (!taken) begin
          @(posedge clk);
          if (host_exp_valid && host_ready) begin
            taken = 1;
            if (now_ns() < base + 9_000 || now_ns() > base + 10_000)
              fail($sformatf("host frame taken %0d ns into its cycle", now_ns() - base));
          end
        end
        @(negedge clk);
        host_ready  = 1'b0;
        host_queued = 8'h00;
        host_busy   = 1'b1;
        wait_ns(base + 12_000 - now_ns());
        host_busy = 1'b0;
      end
    join
    if (pulses != 0) fail($sformatf("host scheduler raised overrun %0d times", pulses));
    @(negedge clk);
    host_poke = 1'b1;
    @(negedge clk);
    host_poke = 1'b0;
    repeat (40) @(negedge clk);
    if (mib_count[14] != count_old)
      fail($sformatf("TX_OVERRUN counted %0d times on the host port", mib_count[14] - count_old));
    $display("host port: frame busy across its gate's close, no TX_OVERRUN");
  endtask

  // hold at swaps: released unless the new list starts with SetAndHoldMAC
  task automatic test_hold_swaps();
    gcl_list_t l;
    int changes = 0;
    int swaps;
    fork
      begin
        for (int k = 0; k < 40_000; k++) begin
          @(posedge clk);
          if (irq_gate_change) changes++;
        end
      end
      begin
        l = make_list(0, 4_000, 2);
        l.ivl[0] = 2_000; l.gates[0] = 'h80; l.op[0] = OP_HOLD;
        l.ivl[1] = 2_000; l.gates[1] = 'hFF; l.op[1] = OP_SET;
        write_list(TRUNK, l);
        l.base = now_ns() + 4_000;
        write_base(TRUNK, l.base);
        change(TRUNK, l, 1);
        wait_ns(l.base - now_ns() + 3_000);
        if (!hold[TRUNK]) fail("hold not kept by a list without a release");
        l.op[0] = OP_SET;
        l.gates[0] = 'hFF;
        write_list(TRUNK, l);
        l.base = now_ns() + 4_000;
        write_base(TRUNK, l.base);
        change(TRUNK, l, 1);
        wait_ns(l.base - now_ns() + 100);
        if (hold[TRUNK]) fail("hold not released by a swap");
        l.op[0] = OP_HOLD;
        write_list(TRUNK, l);
        l.base = now_ns() + 4_000;
        write_base(TRUNK, l.base);
        change(TRUNK, l, 1);
        wait_ns(l.base - now_ns() + 100);
        if (!hold[TRUNK]) fail("hold released at a swap to a list that starts with SetAndHoldMAC");
        wait_ns(10_000);
      end
    join
    swaps = 3;
    if (changes != swaps) fail($sformatf("GATE_CHANGE raised %0d times for %0d swaps", changes, swaps));
    $display("hold at swaps, GATE_CHANGE once per swap");
  endtask

  // register rules: refusals while pending, read-back, absent and unmapped ports
  task automatic test_registers();
    gcl_list_t l = make_list(0, 7_000, 3);
    logic [31:0] v;
    bit err;
    l.ivl[0] = 1_000; l.gates[0] = 'h11; l.op[0] = OP_SET;
    l.ivl[1] = 2_000; l.gates[1] = 'h22; l.op[1] = OP_RELEASE;
    l.ivl[2] = 3_000; l.gates[2] = 'h44; l.op[2] = OP_SET;
    write_list(TRUNK, l);
    l.base = now_ns() + 40_000;
    write_base(TRUNK, l.base);
    change(TRUNK, l, 1);
    rd(port_of(TRUNK), GATE_STATUS, v);
    if (v[0] !== 1'b1) fail("ConfigPending not set");
    reg_access(port_of(TRUNK), ADMIN_CYCLE, 1'b1, 32'd5000, v, err);
    if (!err) fail("admin write accepted while pending");
    reg_access(port_of(TRUNK), LIST_CMD, 1'b1, 32'd2, v, err);
    if (!err) fail("admin list write accepted while pending");
    reg_access(port_of(TRUNK), GATE_CMD, 1'b1, 32'd1, v, err);
    if (!err) fail("ConfigChange accepted while pending");
    rd(port_of(TRUNK), CHANGE_NS, v);
    if (v !== 32'(l.base % NS_PER_SEC)) fail("ConfigChangeTime read-back");
    wait_ns(l.base - now_ns() + 1_000);
    rd(port_of(TRUNK), GATE_STATUS, v);
    if (v[1:0] !== 2'b10) fail("list not running after its base time");
    rd(port_of(TRUNK), OPER_CYCLE, v);
    if (v !== 32'd7000) fail("OPER_CYCLE read-back");
    rd(port_of(TRUNK), OPER_LEN, v);
    if (v !== 32'd3) fail("OPER_LEN read-back");
    rd(port_of(TRUNK), OPER_NS, v);
    if (v !== 32'(l.base % NS_PER_SEC)) fail("OPER_NS read-back");
    rd(port_of(TRUNK), OPER_SEC_LO, v);
    if (v !== 32'(l.base / NS_PER_SEC)) fail("OPER_SEC_LO read-back");
    // the operational list reads back, and cannot be written
    for (int e = 0; e < 3; e++) begin
      wr(port_of(TRUNK), LIST_INDEX, 32'('h100 | e));
      wr(port_of(TRUNK), LIST_CMD, 32'd1);
      rd(port_of(TRUNK), LIST_GATES, v);
      if (v !== 32'((l.op[e] << 16) | l.gates[e])) fail($sformatf("operational entry %0d gates", e));
      rd(port_of(TRUNK), LIST_INTERVAL, v);
      if (v !== 32'(l.ivl[e])) fail($sformatf("operational entry %0d interval", e));
    end
    reg_access(port_of(TRUNK), LIST_CMD, 1'b1, 32'd2, v, err);
    if (!err) fail("operational list write accepted");
    wr(port_of(TRUNK), LIST_INDEX, 32'd0);
    // read-only, unknown, absent and unmapped
    reg_access(port_of(TRUNK), OPER_CYCLE, 1'b1, 32'd1, v, err);
    if (!err) fail("write to a read-only register accepted");
    reg_access(port_of(TRUNK), 'h5C, 1'b0, 32'd0, v, err);
    if (!err) fail("read of an unmapped offset accepted");
    reg_access(5, ADMIN_CYCLE, 1'b1, 32'd1234, v, err);
    if (err) fail("write to an absent port refused");
    reg_access(5, ADMIN_CYCLE, 1'b0, 32'd0, v, err);
    if (err || v !== 32'd0) fail("absent port does not read as 0");
    reg_access(15, 0, 1'b0, 32'd0, v, err);
    if (!err) fail("offset 0xF00 answered without an error");
    $display("register rules");
  endtask


  // Shaper model of one class of the trunk, in units of 2^-20 bit
  localparam int CBS_CLASS = 5;
  localparam int CBS_BASE = 'h80 + 16 * CBS_CLASS;
  bit     cbs_on = 1'b0;
  longint cbs_idle = 0;
  longint cbs_send = 0;
  longint cbs_hi = 0;
  longint cbs_lo = 0;
  longint cbs_credit = 0;
  longint cbs_hist[0:7];
  int     cbs_wire_class = -1;
  int     cbs_ok_checks = 0;
  longint cbs_zero_cycle = 0;
  bit     cbs_act_prev = 1'b0;

  always @(negedge clk) begin
    bit transmit;
    bit gate;
    bit queued;
    // the class on the wire is the last one taken when the wire became active
    if (tx_active[TRUNK] && !cbs_act_prev && take_class[TRUNK].size() != 0)
      cbs_wire_class = take_class[TRUNK][$];
    cbs_act_prev = tx_active[TRUNK];
    transmit = tx_active[TRUNK] && !tx_pre[TRUNK] && (cbs_wire_class == CBS_CLASS);
    gate = gate_open[TRUNK][CBS_CLASS];
    queued = q_nonempty[TRUNK][CBS_CLASS];
    if (rst_n && cbs_on) begin
      // shaper_ok shows the credit of the cycle before
      if (cbs_hist[0] > (1 << 20) || cbs_hist[0] < -(1 << 20)) begin
        if (g_dut[1].u_sched.shaper_ok[CBS_CLASS] !== (cbs_hist[0] >= 0))
          fail($sformatf("shaper_ok %b with credit %0d", g_dut[1].u_sched.shaper_ok[CBS_CLASS],
                         cbs_hist[0] >>> 20));
        cbs_ok_checks++;
      end
    end
    for (int j = 7; j > 0; j--) cbs_hist[j] = cbs_hist[j-1];
    cbs_hist[0] = cbs_credit;
    if (cbs_hist[0] >= 0 && cbs_hist[1] < 0) cbs_zero_cycle = cyc;
    if (!cbs_on) cbs_credit = 0;
    else if (transmit) begin
      cbs_credit -= cbs_send;
      if (cbs_credit < -(cbs_lo << 20)) cbs_credit = -(cbs_lo << 20);
    end else if (!gate) begin
    end else if (queued) begin
      cbs_credit += cbs_idle;
      if (cbs_credit > (cbs_hi << 20)) cbs_credit = cbs_hi << 20;
    end else if (cbs_credit > 0) begin
      cbs_credit = 0;
    end else if (cbs_credit < 0) begin
      cbs_credit += cbs_idle;
      if (cbs_credit > 0) cbs_credit = 0;
    end
  end

  // compare the read-back with the model; tol is in bits
  task automatic check_credit(input string what, input longint tol_bits);
    logic [31:0] v;
    longint got;
    longint want = cbs_credit;
    rd(port_of(TRUNK), 'h60 + 4 * CBS_CLASS, v);
    got = longint'($signed(v)) <<< 8;
    if (got - want > (tol_bits << 20) || want - got > (tol_bits << 20))
      fail($sformatf("%s: credit %0d, model %0d (2^-20 bit)", what, got, want));
  endtask

  // credit climbs to hiCredit while queued, falls to loCredit while sending, holds while the
  // gate is closed, and resets when the queue empties
  task automatic test_shaper();
    gcl_list_t l;
    longint t_end;
    int offered_negative = 0;
    // a step of the clock stops the list left by the tests before
    time_set(now_ns() + 1_000);
    wait_ns(1_000);
    cbs_idle = 262_144;
    cbs_send = 2_359_296;
    cbs_hi = 2_000;
    cbs_lo = 3_000;
    wr(port_of(TRUNK), CBS_BASE + 0, 32'(cbs_idle));
    wr(port_of(TRUNK), CBS_BASE + 4, 32'(cbs_send));
    wr(port_of(TRUNK), CBS_BASE + 8, 32'(cbs_hi));
    wr(port_of(TRUNK), CBS_BASE + 12, 32'(cbs_lo));
    q_nonempty[TRUNK] = 8'h00;
    q_head_valid[TRUNK] = 8'h00;
    head_len[TRUNK][CBS_CLASS] = 11'd500;
    @(negedge clk);
    wr(port_of(TRUNK), 'h58, 32'(1 << CBS_CLASS));
    cbs_on = 1'b1;
    // queued, not sent: up to hiCredit and held there
    q_nonempty[TRUNK][CBS_CLASS] = 1'b1;
    wait_ns(5_000);
    check_credit("climbing", 8);
    wait_ns(25_000);
    check_credit("at hiCredit", 1);
    // one frame on the wire for 10 us, down to loCredit
    take_class[TRUNK].delete();
    q_head_valid[TRUNK][CBS_CLASS] = 1'b1;
    tx_open[TRUNK] = 1'b1;
    reader_on[TRUNK] = 1'b1;
    while (take_class[TRUNK].size() == 0) @(negedge clk);
    reader_on[TRUNK] = 1'b0;
    tx_open[TRUNK] = 1'b0;
    repeat (10) @(negedge clk);
    tx_active[TRUNK] = 1'b1;
    wait_ns(2_000);
    check_credit("sending", 8);
    wait_ns(8_000);
    check_credit("at loCredit", 1);
    tx_active[TRUNK] = 1'b0;
    // negative credit holds the class back until it is back at 0
    take_class[TRUNK].delete();
    take_cycle[TRUNK].delete();
    tx_open[TRUNK] = 1'b1;
    reader_on[TRUNK] = 1'b1;
    t_end = now_ns() + 60_000;
    while (now_ns() < t_end) begin
      @(negedge clk);
      if (take_class[TRUNK].size() != 0) break;
      if (cbs_credit < 0) offered_negative++;
    end
    if (take_class[TRUNK].size() == 0) fail("class never offered again after its credit recovered");
    // the offer follows the credit's return to 0 by the shaper, eligibility and pick stages
    if (take_cycle[TRUNK][0] < cbs_zero_cycle + 2 || take_cycle[TRUNK][0] > cbs_zero_cycle + 12)
      fail($sformatf("class offered %0d cycles after its credit reached 0",
                     take_cycle[TRUNK][0] - cbs_zero_cycle));
    reader_on[TRUNK] = 1'b0;
    tx_open[TRUNK] = 1'b0;
    // a closed gate holds the credit
    l = make_list(0, 20_000, 2);
    l.ivl[0] = 10_000; l.gates[0] = 'hFF & ~(1 << CBS_CLASS);
    l.ivl[1] = 10_000; l.gates[1] = 'hFF;
    write_list(TRUNK, l);
    l.base = now_ns() + 4_000;
    write_base(TRUNK, l.base);
    change(TRUNK, l, 1);
    wait_ns(l.base - now_ns() + 5_000);
    check_credit("gate closed", 1);
    tx_active[TRUNK] = 1'b1;
    wait_ns(2_000);
    tx_active[TRUNK] = 1'b0;
    wait_ns(l.base + l.cycle + 2_000 - now_ns());
    // an empty queue, with every gate open again: negative credit climbs to 0, positive credit
    // drops to 0
    time_set(now_ns() + 1_000);
    q_nonempty[TRUNK][CBS_CLASS] = 1'b0;
    q_head_valid[TRUNK][CBS_CLASS] = 1'b0;
    wait_ns(60_000);
    check_credit("empty queue", 1);
    if (cbs_credit != 0) fail("model credit not back at 0 with an empty queue");
    q_nonempty[TRUNK][CBS_CLASS] = 1'b1;
    wait_ns(3_000);
    if (cbs_credit < (100 << 20)) fail("credit did not climb before the queue emptied");
    q_nonempty[TRUNK][CBS_CLASS] = 1'b0;
    repeat (4) @(negedge clk);
    check_credit("emptied with positive credit", 1);

    // The last frame is taken with positive credit and dequeued before its preamble, so the
    // credit drops to 0 at the dequeue and the frame's send starts from 0.
    q_nonempty[TRUNK][CBS_CLASS] = 1'b1;
    wait_ns(3_000);
    if (cbs_credit < (100 << 20)) fail("credit did not climb before the last frame was taken");
    take_class[TRUNK].delete();
    q_head_valid[TRUNK][CBS_CLASS] = 1'b1;
    tx_open[TRUNK] = 1'b1;
    reader_on[TRUNK] = 1'b1;
    while (take_class[TRUNK].size() == 0) @(negedge clk);
    reader_on[TRUNK] = 1'b0;
    tx_open[TRUNK] = 1'b0;
    check_credit("last frame taken", 1);
    if (cbs_credit <= 0) fail("credit not positive when the last frame was taken");
    repeat (4) @(negedge clk);
    q_nonempty[TRUNK][CBS_CLASS] = 1'b0;
    q_head_valid[TRUNK][CBS_CLASS] = 1'b0;
    repeat (40) @(negedge clk);
    check_credit("last frame dequeued before its preamble", 0);
    if (cbs_credit != 0) fail("model credit not 0 between the dequeue and the preamble");
    tx_active[TRUNK] = 1'b1;
    wait_ns(1_000);
    tx_active[TRUNK] = 1'b0;
    check_credit("sent from 0 after the dequeue", 1);
    if (cbs_credit >= 0) fail("credit not below 0 after the last frame was sent");
    wait_ns(20_000);
    check_credit("back at 0 with the queue empty", 1);

    wr(port_of(TRUNK), 'h58, 32'd0);
    cbs_on = 1'b0;
    check_credit("disabled", 0);
    $display("shaper: %0d shaper_ok checks, held back %0d cycles at negative credit", cbs_ok_checks,
             offered_negative);
  endtask


  // a list running across a second boundary of the clock
  task automatic test_second_boundary();
    gcl_list_t l = make_list(0, 3_000, 3);
    longint next_sec;
    l.ivl[0] = 1_000; l.gates[0] = 'h3C; l.op[0] = OP_SET;
    l.ivl[1] = 700;   l.gates[1] = 'hC3; l.op[1] = OP_HOLD;
    l.ivl[2] = 900;   l.gates[2] = 'h5A; l.op[2] = OP_RELEASE;
    next_sec = (now_ns() / NS_PER_SEC + 1) * NS_PER_SEC;
    time_set(next_sec - 40_000);
    write_list(TRUNK, l);
    l.base = next_sec - 20_000 + 123;
    write_base(TRUNK, l.base);
    change(TRUNK, l, 1);
    wait_ns(next_sec + 30_000 - now_ns());
    $display("list across a second boundary");
  endtask

  // a base time 1.5 s ahead: the change time is far, then near, then counted down
  task automatic test_far_base();
    gcl_list_t l = make_list(0, 50_000, 2);
    l.ivl[0] = 20_000; l.gates[0] = 'h0F;
    l.ivl[1] = 30_000; l.gates[1] = 'hF0;
    time_set(now_ns() + 1_000);
    write_list(TRUNK, l);
    l.base = now_ns() + 1_500_000_000 + 777;
    write_base(TRUNK, l.base);
    change(TRUNK, l, 1);
    // 1,000 ns a cycle, the largest step the engine takes, until just before the base time
    incr2 = 2_000;
    while (now_ns() < l.base - 200_000) @(negedge clk);
    incr2 = 5;
    wait_ns(l.base - now_ns() + 3 * l.cycle);
    $display("base time 1.5 s ahead");
  endtask


  // A burst of five short entries runs the window dry, so the walker appends the event after the
  // long entry that follows straight behind the entry in force. The long entries grow by 25 ns
  // each, so one of them leaves that distance just above a multiple of 1,024 ns whatever the
  // walker's exact delay. Only the long entries open a gate, and every opening is checked
  // against the start of its entry.
  task automatic run_far_list(input int span, input int burst, input int phase, input int cycles);
    gcl_list_t l = make_list(0, 0, 63);
    int n = 0;
    int opens = 0;
    bit open_prev = 1'b1;
    longint t_end;
    for (int g = 0; g < 9; g++) begin
      l.ivl[n] = 500;
      l.gates[n] = 'h5A ^ g;
      n++;
      for (int k = 0; k < 5; k++) begin
        l.ivl[n] = burst;
        l.gates[n] = 'h00;
        n++;
      end
      l.ivl[n] = span + 25 * g + 12;
      l.gates[n] = 'h00;
      n++;
    end
    l.cycle = model[TRUNK].offset_of(l, l.len);
    write_list(TRUNK, l);
    l.base = now_ns() + 10_000 + phase;
    write_base(TRUNK, l.base);
    change(TRUNK, l, 1);

    t_end = l.base + cycles * l.cycle + 200;
    while (now_ns() < t_end) begin
      @(negedge clk);
      if (gate_open[TRUNK] != 8'h00 && !open_prev) begin
        gcl_event_t e = model[TRUNK].evq[model[TRUNK].at(hist[LAT_GATE])];
        if (e.t <= hist[LAT_GATE+1] || gate_open[TRUNK] !== 8'(e.gates))
          fail($sformatf("gates %h opened at %0d ns, model has entry %0d from %0d ns",
                         gate_open[TRUNK], hist[LAT_GATE], e.idx, e.t));
        opens++;
      end
      open_prev = (gate_open[TRUNK] != 8'h00);
    end
    if (opens != 9 * cycles)
      fail($sformatf("%0d openings after far events, expected %0d", opens, 9 * cycles));
    time_set(now_ns() + 1_000);
  endtask

  // far events after bursts, on intervals from 2^10 and from 2^15 ns, at 25 ns a cycle
  task automatic test_far_appends();
    int spans[2] = '{1_024, 32_768};
    int lists = 0;
    time_set(now_ns() + 1_000);
    incr2 = 50;
    foreach (spans[s])
      for (int burst = 50; burst <= 75; burst += 25)
        for (int phase = 0; phase < 25; phase += 12) begin
          run_far_list(spans[s], burst, phase, (spans[s] < 4_096) ? 2 : 1);
          lists++;
        end
    incr2 = 5;
    $display("far events after bursts: %0d lists", lists);
  endtask

  // every kind of bad change is refused and counted
  task automatic test_bad_changes();
    gcl_list_t good = make_list(0, 8_000, 4);
    gcl_list_t bad;
    logic [31:0] v;
    for (int e = 0; e < 4; e++) begin
      good.ivl[e] = 2_000;
      good.gates[e] = 1 << e;
    end
    // list length 0 and 65
    bad = good;
    write_list(SPUR, bad);
    bad.base = now_ns() + 50_000;
    write_base(SPUR, bad.base);
    wr(port_of(SPUR), ADMIN_LEN, 32'd0);
    change(SPUR, bad, 0);
    wr(port_of(SPUR), ADMIN_LEN, 32'd65);
    change(SPUR, bad, 0);
    wr(port_of(SPUR), ADMIN_LEN, 32'd4);
    // cycle time below 40 ns and at 10^9 ns
    wr(port_of(SPUR), ADMIN_CYCLE, 32'd39);
    change(SPUR, bad, 0);
    wr(port_of(SPUR), ADMIN_CYCLE, 32'd1_000_000_000);
    change(SPUR, bad, 0);
    wr(port_of(SPUR), ADMIN_CYCLE, 32'd8_000);
    // an interval of 39 ns, and the reserved operation, in the last entry
    wr(port_of(SPUR), LIST_INDEX, 32'd3);
    wr(port_of(SPUR), LIST_INTERVAL, 32'd39);
    wr(port_of(SPUR), LIST_CMD, 32'd2);
    change(SPUR, bad, 0);
    wr(port_of(SPUR), LIST_INTERVAL, 32'd2_000);
    wr(port_of(SPUR), LIST_GATES, 32'h0003_0008);
    wr(port_of(SPUR), LIST_CMD, 32'd2);
    change(SPUR, bad, 0);
    wr(port_of(SPUR), LIST_GATES, 32'h0000_0008);
    wr(port_of(SPUR), LIST_CMD, 32'd2);
    // base nanoseconds of 10^9
    wr(port_of(SPUR), ADMIN_NS, 32'd1_000_000_000);
    change(SPUR, bad, 0);
    // the same list with good values is taken
    good.base = now_ns() + 20_000;
    write_base(SPUR, good.base);
    change(SPUR, good, 1);
    wait_ns(good.base - now_ns() + 2 * good.cycle);
    // a step of the clock while the change is being checked refuses it
    write_list(TRUNK, good);
    good.base = now_ns() + 60_000;
    write_base(TRUNK, good.base);
    fork
      change(TRUNK, good, 0);
      begin
        repeat (6) @(negedge clk);
        time_set(now_ns() + 10_000);
      end
    join
    rd(port_of(TRUNK), GATE_STATUS, v);
    if (v[1:0] !== 2'b00) fail("a change survived a step during its check");
    $display("bad changes refused");
  endtask

  localparam int MIN_FAST_IVL = 400;

  // Waits until no cycle of the running list that would end after the new base time starts
  // soon, because which side of the acceptance such a cycle falls on is not exact. Returns the
  // base time, lead ns after the time it returns.
  task automatic wait_clear_of_cycle_start(input int i, input longint span, input longint lead,
                                           output longint base);
    bit clear = 0;
    while (!clear) begin
      int w;
      gcl_event_t e;
      clear = 1;
      base = now_ns() + lead;
      w = model[i].at(now_ns());
      for (int k = 1; k < 8; k++) begin
        e = model[i].evq[w+k];
        if (e.idx == 0 && e.lst >= 0 && e.t < now_ns() + span &&
            e.t + model[i].lists[e.lst].cycle > base)
          clear = 0;
      end
      if (!clear) wait_ns(200);
    end
  endtask

  // Randomized lists on both ports, with lengths changing
  task automatic test_random(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < NI; i++) begin
        gcl_list_t l;
        int len = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 64) : $urandom_range(1, 6);
        longint unit = (i == SPUR) ? 20_000 : 400;
        longint sum = 0;
        int cut;
        l = make_list(0, 0, len);
        // every entry lasts at least 16 cycles at 25 ns a cycle, the one cut by the cycle end
        // included
        for (int e = 0; e < len; e++) begin
          l.ivl[e] = int'(MIN_FAST_IVL + $urandom_range(0, int'(unit * 3)));
          l.gates[e] = ($urandom_range(0, 3) == 0) ? 'hFF : int'($urandom_range(0, 255));
          l.op[e] = $urandom_range(0, 2);
          sum += l.ivl[e];
        end
        case ($urandom_range(0, 2))
          0: l.cycle = sum;
          1: l.cycle = sum + $urandom_range(0, int'(unit * 2));
          default: begin
            cut = $urandom_range(0, len - 1);
            l.cycle = model[i].offset_of(l, cut) + $urandom_range(MIN_FAST_IVL, l.ivl[cut]);
          end
        endcase
        preempt_mask[i] = 8'($urandom);
        mm_active[i] = $urandom_range(0, 1);
        add_frag[i] = 2'($urandom);
        rtag[i] = $urandom_range(0, 1);
        for (int c = 0; c < 8; c++) head_len[i][c] = 11'($urandom_range(64, 1522));
        write_list(i, l);
        // the change is written when no cycle of the old list starts soon after, because
        // which side of the acceptance such a cycle falls on is not exact
        wait_clear_of_cycle_start(i, 2_000, 5_000 + $urandom_range(0, int'(unit * 20)), l.base);
        write_base(i, l.base);
        change(i, l, 1);
      end
      incr2 = 50;
      wait_ns(500_000);
      incr2 = 5;
    end
    $display("random rounds %0d", rounds);
  endtask

  initial begin
    for (int i = 0; i < NI; i++) begin
      model[i] = new(port_of(i));
      q_nonempty[i] = 8'hFF;
      q_head_valid[i] = 8'hFF;
      for (int c = 0; c < 8; c++) head_len[i][c] = 11'd64;
      preempt_mask[i] = 8'h00;
      add_frag[i] = 2'd0;
      rtag[i] = 1'b0;
      port_down[i] = 1'b0;
      tx_open[i] = 1'b0;
      ptx_open[i] = 1'b0;
      mm_active[i] = 1'b0;
      mm_verifying[i] = 1'b0;
      tx_active[i] = 1'b0;
      tx_pre[i] = 1'b0;
      exp_ready[i] = 1'b0;
      pre_ready[i] = 1'b0;
      quiet_until[i] = 0;
      reader_on[i] = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    test_reset_state();
    checking = 1'b1;
    test_first_list_prefetch();
    test_swap_mid_cycle();
    test_base_in_past();
    test_time_step();
    test_hold_spur();
    test_never_fits();
    test_express_wait();
    test_pre_close_hold();
    test_overrun();
    test_host_overrun();
    test_hold_swaps();
    test_registers();
    test_shaper();
    test_bad_changes();
    test_second_boundary();
    test_far_base();
    test_far_appends();
    test_random(8);
    $display("longest ConfigChange write %0d cycles", change_cycles_max);
    $display("checks: gates %0d, hold %0d, fit %0d (fits %0d, held back %0d), hold rises %0d",
             checks_gate, checks_hold, checks_fit, fit_true, fit_false, hold_rises);
    if (fit_true == 0 || fit_false == 0 || hold_rises == 0) fail("a case was not exercised");
    $display("TEST PASSED");
    $finish;
  end

endmodule
