// Formal harness of icn_cdc_fifo with both clocks, resets and flushes free on the formal clock

module formal_cdc_fifo #(
    parameter int WIDTH = 1,
    parameter int PTR_W = 2,
    parameter bit FLUSH = 1,
    parameter bit NORMAL = 0,
    parameter bit ORDER = 1,
    parameter bit EPISODES = 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_flush,
    input logic             wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_flush,
    input logic             rd_en,

    // push whose entry the scoreboard follows
    input logic track
);

  localparam int DEPTH = 1 << PTR_W;
  localparam int CNT_W = PTR_W + 2;

  localparam logic [2:0] WR_SETTLE = 3'd0;
  localparam logic [2:0] WR_RUN = 3'd4;
  localparam logic [1:0] RD_ACK = 2'b11;
  localparam logic [1:0] RD_RUN = 2'b00;

  logic             wr_full;
  logic             wr_in_reset;
  logic [WIDTH-1:0] rd_data;
  logic             rd_empty;
  logic             rd_in_reset;

  icn_cdc_fifo #(
      .WIDTH(WIDTH),
      .PTR_W(PTR_W)
  ) dut (
      .wr_clk      (wr_clk),
      .wr_rst_n    (wr_rst_n),
      .wr_flush    (wr_flush),
      .wr_en       (wr_en),
      .wr_data     (wr_data),
      .wr_full     (wr_full),
      .wr_level    (),
      .wr_in_reset (wr_in_reset),
      .wr_ptr      (),
      .wr_vis_valid(),
      .wr_vis_ptr  (),
      .rd_clk      (rd_clk),
      .rd_rst_n    (rd_rst_n),
      .rd_flush    (rd_flush),
      .rd_en       (rd_en),
      .rd_data     (rd_data),
      .rd_empty    (rd_empty),
      .rd_level    (),
      .rd_in_reset (rd_in_reset),
      .rd_ptr      (),
      .rd_vis_valid(),
      .rd_vis_ptr  ()
  );

  // Harness state on the global formal clock, all zero at power-up. A design flop takes the
  // value of the step before its edge, so every sampled signal is registered here once.
  typedef struct packed {
    logic             started;
    logic             wr_clk;
    logic             rd_clk;
    logic             push_ok;
    logic             pop_ok;
    logic [WIDTH-1:0] wr_data;
    logic [WIDTH-1:0] rd_data;
    logic             track;
    logic             wr_running;
    logic             rd_running;
    logic [CNT_W-1:0] queued;
    logic             tracked;
    logic [CNT_W-1:0] ahead;
    logic [WIDTH-1:0] tracked_data;
    logic             checked;
    logic             deep;
    logic             wr_unmet;
    logic             rd_unmet;
    logic             wr_rst_n;
    logic             rd_rst_n;
    logic             wr_rst_edge;
    logic             rd_rst_edge;
    logic             wr_pulse;
    logic             rd_pulse;
    logic             wr_short;
    logic             rd_short;
    logic             rd_reset_in_handshake;
    logic             wr_reset_in_handshake;
    logic             wr_flush;
    logic             rd_flush;
  } state_t;

  logic   [63:0] step_q;
  state_t        now;
  state_t        next;

  formal_step u_step (
      .d(64'(next)),
      .q(step_q)
  );

  assign now = state_t'(step_q[$bits(state_t)-1:0]);

  // Power-up with both raw resets asserted, and without FLUSH no flushes
  always_comb begin
    if (!now.started) assume (!wr_rst_n && !rd_rst_n);
    if (!FLUSH) assume (!wr_flush && !rd_flush);
  end

  // With NORMAL, a reset or flush starts only while both halves run
  wire wr_starts = (now.wr_rst_n && !wr_rst_n) || (!now.wr_flush && wr_flush);
  wire rd_starts = (now.rd_rst_n && !rd_rst_n) || (!now.rd_flush && rd_flush);

  always_comb
    if (NORMAL && now.started)
      assume (!(wr_starts || rd_starts) || (now.wr_running && now.rd_running));

  wire wr_edge = wr_clk && !now.wr_clk;
  wire rd_edge = rd_clk && !now.rd_clk;
  wire push = wr_edge && now.push_ok;
  wire pop = rd_edge && now.pop_ok;

  // Both halves in reset at once. Every entry still queued is dropped then.
  wire overlap = wr_in_reset && rd_in_reset;

  wire wr_leaves = !now.wr_running && !wr_in_reset && now.started;
  wire rd_leaves = !now.rd_running && !rd_in_reset && now.started;

  wire [CNT_W-1:0] queued_after_pop = now.queued - CNT_W'(pop);
  wire tracked_pop = pop && now.tracked && (now.ahead == '0);

  always_comb begin
    next            = now;
    next.started    = 1'b1;
    next.wr_clk     = wr_clk;
    next.rd_clk     = rd_clk;
    next.push_ok    = wr_en && !wr_full;
    next.pop_ok     = rd_en && !rd_empty;
    next.wr_data    = wr_data;
    next.rd_data    = rd_data;
    next.track      = track;
    next.wr_running = !wr_in_reset;
    next.rd_running = !rd_in_reset;
    next.checked    = tracked_pop;

    // Scoreboard: entries queued since the last overlap, and one entry followed to its pop
    if (overlap) begin
      next.queued  = '0;
      next.tracked = 1'b0;
    end else begin
      next.queued = queued_after_pop + CNT_W'(push);
      if (tracked_pop) next.tracked = 1'b0;
      else if (now.tracked && pop) next.ahead = now.ahead - 1'b1;
      else if (!now.tracked && push && now.track) begin
        next.tracked      = 1'b1;
        next.ahead        = queued_after_pop;
        next.tracked_data = now.wr_data;
        next.deep         = queued_after_pop == CNT_W'(DEPTH - 1);
      end
    end

    // Episodes: a half that enters reset must meet the other half in reset before it leaves
    if (overlap) next.wr_unmet = 1'b0;
    else if (now.wr_running && wr_in_reset) next.wr_unmet = 1'b1;
    if (overlap) next.rd_unmet = 1'b0;
    else if (now.rd_running && rd_in_reset) next.rd_unmet = 1'b1;

    // Reset pulses with no edge of their own clock inside, then an entry checked
    next.wr_rst_n = wr_rst_n;
    next.rd_rst_n = rd_rst_n;
    next.wr_flush = wr_flush;
    next.rd_flush = rd_flush;
    if (now.wr_rst_n && !wr_rst_n) next.wr_rst_edge = wr_edge;
    else if (!wr_rst_n && wr_edge) next.wr_rst_edge = 1'b1;
    if (now.rd_rst_n && !rd_rst_n) next.rd_rst_edge = rd_edge;
    else if (!rd_rst_n && rd_edge) next.rd_rst_edge = 1'b1;
    if (now.started && !now.wr_rst_n && wr_rst_n && !now.wr_rst_edge) next.wr_pulse = 1'b1;
    if (now.started && !now.rd_rst_n && rd_rst_n && !now.rd_rst_edge) next.rd_pulse = 1'b1;
    if (now.wr_pulse && tracked_pop) next.wr_short = 1'b1;
    if (now.rd_pulse && tracked_pop) next.rd_short = 1'b1;

    // Raw resets inside the other half's handshake
    if (!rd_rst_n && wr_in_reset && dut.wr_state_q != WR_SETTLE) next.rd_reset_in_handshake = 1'b1;
    if (!wr_rst_n && dut.rd_state_q == RD_ACK) next.wr_reset_in_handshake = 1'b1;
  end

  // Stall: no reset or flush, every synchronizer stage holds what its source holds, and at its
  // next edge neither half would change its state, phase, echo or ping, yet they do not both run.
  // Clock edges can then change nothing more, so the halves would wait for ever. The pointers
  // may still move with pushes and pops, which the other properties cover.
  wire quiet = wr_rst_n && rd_rst_n && !wr_flush && !rd_flush && dut.wr_rst_sync_n &&
               dut.rd_rst_sync_n && (&dut.u_wr_rst_sync.rsync_chain_q) &&
               (&dut.u_rd_rst_sync.rsync_chain_q);
  wire [4:0] wr_ctl_source = {dut.rd_state_q, dut.rd_echo_q, dut.rd_pong_q};
  wire [4:0] rd_ctl_source = {dut.wr_assert_q, dut.wr_release_q, dut.wr_phase_q, dut.wr_ping_q};
  wire settled = dut.u_wr_ctl_sync.sync_stage_q[0] == wr_ctl_source &&
                 dut.u_wr_ctl_sync.sync_stage_q[1] == wr_ctl_source &&
                 dut.u_rd_ctl_sync.sync_stage_q[0] == rd_ctl_source &&
                 dut.u_rd_ctl_sync.sync_stage_q[1] == rd_ctl_source &&
                 dut.u_wr_ptr_sync.sync_stage_q[0] == dut.rd_ptr_gray_q &&
                 dut.u_wr_ptr_sync.sync_stage_q[1] == dut.rd_ptr_gray_q &&
                 dut.u_rd_ptr_sync.sync_stage_q[0] == dut.wr_ptr_gray_q &&
                 dut.u_rd_ptr_sync.sync_stage_q[1] == dut.wr_ptr_gray_q &&
                 dut.wr_pong_seen_q == dut.wr_rd_pong_sync &&
                 dut.rd_pong_q == dut.rd_wr_ping_sync;
  wire wr_frozen = dut.wr_state_next == dut.wr_state_q && dut.wr_state_q != WR_SETTLE &&
                   (dut.wr_pongs_q == 2'd2 || dut.wr_rd_pong_sync != dut.wr_ping_q);
  wire rd_frozen = dut.rd_state_next == dut.rd_state_q && !dut.rd_take;
  wire both_run = dut.wr_state_q == WR_RUN && dut.rd_state_q == RD_RUN;
  wire stalled = quiet && settled && wr_frozen && rd_frozen && !both_run;

  // Properties
  always_comb begin
    if (now.started) begin
      if (ORDER) begin
        a_visible : assert (!pop || now.queued != '0);
        a_no_overfill : assert (now.queued <= CNT_W'(DEPTH));
        a_order : assert (!tracked_pop || now.rd_data == now.tracked_data);
      end
      if (EPISODES) begin
        a_wr_raw_reset : assert (wr_rst_n || wr_in_reset);
        a_rd_raw_reset : assert (rd_rst_n || rd_in_reset);
        a_wr_episode : assert (!wr_leaves || !now.wr_unmet);
        a_rd_episode : assert (!rd_leaves || !now.rd_unmet);
        a_wr_cleared : assert (!wr_leaves || (dut.wr_ptr_bin_q == '0 && dut.wr_ptr_gray_q == '0));
        a_rd_cleared : assert (!rd_leaves || (dut.rd_ptr_bin_q == '0 && dut.rd_ptr_gray_q == '0));
        a_no_stall : assert (!stalled);
      end
    end
  end

  // Covers
  always_comb begin
    if (now.started) begin
      c_full : cover (now.queued == CNT_W'(DEPTH) && !overlap);
      c_settled_run : cover (quiet && settled && wr_frozen && rd_frozen && both_run);
      c_checked_deep : cover (now.checked && now.deep);
      c_discarded : cover (push && rd_in_reset && !wr_in_reset);
      c_wr_short_reset : cover (now.wr_short);
      c_rd_short_reset : cover (now.rd_short);
      c_rd_reset_in_handshake : cover (now.rd_reset_in_handshake && tracked_pop);
      c_wr_reset_in_handshake : cover (now.wr_reset_in_handshake && tracked_pop);
    end
  end

endmodule
