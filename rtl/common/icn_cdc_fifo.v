// Dual-clock FIFO with gray-coded pointers and a reset handshake between its halves.
// The write half runs every reset episode: it raises assert with a two-bit phase that names the
// episode, waits until the read half acknowledges with that phase as its echo, clears its pointer
// and sends a release, and runs again once the read half has left reset with the same echo. A
// raw reset or flush on the read side is held as a request until the write half starts an
// episode, so a reset of any length on either side ends with both pointers cleared.
// Each half also reports, a cycle late, when the synchronized pointer of the other half moves,
// so a timestamp unit can tell in which cycle an entry or a pop first became visible.

module icn_cdc_fifo #(
    parameter WIDTH = 6,
    parameter PTR_W = 3
) (
    // write half
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_flush,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_full,
    output wire [  PTR_W:0] wr_level,
    output wire             wr_in_reset,
    output wire [  PTR_W:0] wr_ptr,
    output wire             wr_vis_valid,
    output wire [  PTR_W:0] wr_vis_ptr,

    // read half
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             rd_flush,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_empty,
    output wire [  PTR_W:0] rd_level,
    output wire             rd_in_reset,
    output wire [  PTR_W:0] rd_ptr,
    output wire             rd_vis_valid,
    output wire [  PTR_W:0] rd_vis_ptr
);

  localparam DEPTH = 1 << PTR_W;
  localparam [PTR_W:0] PTR_ONE = 1;
  localparam [PTR_W:0] PTR_ZERO = 0;
  localparam [PTR_W:0] FIFO_FULL = {1'b1, {PTR_W{1'b0}}};

  // Write half states
  localparam [2:0] WR_SETTLE = 3'd0;
  localparam [2:0] WR_ACK = 3'd2;
  localparam [2:0] WR_RELEASE = 3'd3;
  localparam [2:0] WR_RUN = 3'd4;
  localparam [1:0] WR_SETTLE_CYCLES = 2'd3;
  localparam [1:0] PONGS_NEEDED = 2'd2;

  // Read half states, gray coded because the write half samples them with the echo. Every move
  // flips one bit, except a reset and a phase taken on the move from RD_RUN to RD_REQ.
  localparam [1:0] RD_RUN = 2'b00;
  localparam [1:0] RD_REQ = 2'b01;
  localparam [1:0] RD_ACK = 2'b11;
  localparam [1:0] RD_EXIT = 2'b10;

  // Episode phases, in the gray order 00, 01, 11, 10
  localparam [1:0] PHASE_RESET = 2'b00;

  function [1:0] phase_next;
    input [1:0] phase;
    phase_next = {phase[0], !phase[1]};
  endfunction

  function [1:0] phase_prev;
    input [1:0] phase;
    phase_prev = {!phase[0], phase[1]};
  endfunction

  function [PTR_W:0] gray_to_bin;
    input [PTR_W:0] gray;
    integer i;
    begin
      gray_to_bin[PTR_W] = gray[PTR_W];
      for (i = PTR_W - 1; i >= 0; i = i - 1) gray_to_bin[i] = gray_to_bin[i+1] ^ gray[i];
    end
  endfunction

  // Domain resets
  wire wr_rst_sync_n;
  wire rd_rst_sync_n;

  icn_reset_sync u_wr_rst_sync (
      .clk      (wr_clk),
      .rst_in_n (wr_rst_n),
      .rst_out_n(wr_rst_sync_n)
  );

  icn_reset_sync u_rd_rst_sync (
      .clk      (rd_clk),
      .rst_in_n (rd_rst_n),
      .rst_out_n(rd_rst_sync_n)
  );

  // Storage
  reg  [WIDTH-1:0] fifo_mem_q       [0:DEPTH-1];

  // Write half state
  reg  [      2:0] wr_state_q;
  reg  [      1:0] wr_settle_q;
  reg              wr_assert_q;
  reg              wr_release_q;
  reg  [      1:0] wr_phase_q;
  reg              wr_ping_q;
  reg              wr_pong_seen_q;
  reg  [      1:0] wr_pongs_q;
  reg  [  PTR_W:0] wr_ptr_bin_q;
  reg  [  PTR_W:0] wr_ptr_gray_q;

  // Read half state
  reg  [      1:0] rd_state_q;
  reg  [      1:0] rd_echo_q;
  reg              rd_pong_q;
  reg  [  PTR_W:0] rd_ptr_bin_q;
  reg  [  PTR_W:0] rd_ptr_gray_q;

  // Crossings into the write domain
  wire [      1:0] wr_rd_state_sync;
  wire [      1:0] wr_rd_echo_sync;
  wire             wr_rd_pong_sync;
  wire [  PTR_W:0] wr_rd_gray_sync;

  icn_sync #(
      .WIDTH(5)
  ) u_wr_ctl_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_sync_n),
      .d    ({rd_state_q, rd_echo_q, rd_pong_q}),
      .q    ({wr_rd_state_sync, wr_rd_echo_sync, wr_rd_pong_sync})
  );

  icn_sync #(
      .WIDTH(PTR_W + 1)
  ) u_wr_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_sync_n),
      .d    (rd_ptr_gray_q),
      .q    (wr_rd_gray_sync)
  );

  wire [PTR_W:0] wr_rd_bin_sync = gray_to_bin(wr_rd_gray_sync);

  // Crossings into the read domain
  wire           rd_wr_assert_sync;
  wire           rd_wr_release_sync;
  wire [    1:0] rd_wr_phase_sync;
  wire           rd_wr_ping_sync;
  wire [PTR_W:0] rd_wr_gray_sync;

  icn_sync #(
      .WIDTH(5)
  ) u_rd_ctl_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_sync_n),
      .d    ({wr_assert_q, wr_release_q, wr_phase_q, wr_ping_q}),
      .q    ({rd_wr_assert_sync, rd_wr_release_sync, rd_wr_phase_sync, rd_wr_ping_sync})
  );

  icn_sync #(
      .WIDTH(PTR_W + 1)
  ) u_rd_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_sync_n),
      .d    (wr_ptr_gray_q),
      .q    (rd_wr_gray_sync)
  );

  wire [PTR_W:0] rd_wr_bin_sync = gray_to_bin(rd_wr_gray_sync);

  // Write half status
  wire           wr_run = (wr_state_q == WR_RUN);
  wire [PTR_W:0] wr_fill = wr_ptr_bin_q - wr_rd_bin_sync;
  wire           wr_push = wr_en && !wr_full;
  wire [PTR_W:0] wr_ptr_bin_next = wr_ptr_bin_q + PTR_ONE;
  wire           wr_rd_echoed = (wr_rd_echo_sync == wr_phase_q);
  wire           wr_rd_acked = (wr_rd_state_sync == RD_ACK) && wr_rd_echoed;
  wire           wr_rd_out = (wr_rd_state_sync == RD_RUN) || (wr_rd_state_sync == RD_EXIT);
  wire           wr_rd_running = wr_rd_out && wr_rd_echoed;

  // A new phase is one step from the echo, so the echo moves one bit, and differs from our own
  wire [    1:0] wr_echo_next = phase_next(wr_rd_echo_sync);
  wire [    1:0] wr_echo_prev = phase_prev(wr_rd_echo_sync);
  wire [    1:0] wr_phase_pick = (wr_echo_next != wr_phase_q) ? wr_echo_next : wr_echo_prev;

  assign wr_full     = !wr_run || (wr_fill == FIFO_FULL);
  assign wr_level    = wr_run ? wr_fill : PTR_ZERO;
  assign wr_in_reset = !wr_run;

  // Write half episode. WR_SETTLE lets the synchronizers fill with values sampled since the
  // episode began, then the phase is picked against the echo. Any read state or echo but our
  // acknowledge or run, while we release or run, starts a new episode, and so does a read half
  // that runs with our phase before we have released.
  reg [2:0] wr_state_next;

  always @(*) begin
    wr_state_next = wr_state_q;
    case (wr_state_q)
      WR_SETTLE: if (wr_settle_q == 2'd0) wr_state_next = WR_ACK;
      WR_ACK: begin
        if (wr_rd_acked && !wr_flush && (wr_pongs_q == PONGS_NEEDED)) wr_state_next = WR_RELEASE;
        else if (wr_rd_running) wr_state_next = WR_SETTLE;
      end
      WR_RELEASE: begin
        if (wr_flush || !(wr_rd_acked || wr_rd_running)) wr_state_next = WR_SETTLE;
        else if (wr_rd_running && (wr_rd_gray_sync == PTR_ZERO)) wr_state_next = WR_RUN;
      end
      default:   if (wr_flush || !wr_rd_running) wr_state_next = WR_SETTLE;
    endcase
  end

  always @(posedge wr_clk or negedge wr_rst_sync_n) begin
    if (!wr_rst_sync_n) begin
      wr_state_q  <= WR_SETTLE;
      wr_settle_q <= WR_SETTLE_CYCLES;
      wr_assert_q <= 1'b1;
    end else begin
      wr_state_q  <= wr_state_next;
      wr_assert_q <= (wr_state_next != WR_RELEASE) && (wr_state_next != WR_RUN);
      if (wr_state_q != WR_SETTLE) wr_settle_q <= WR_SETTLE_CYCLES;
      else if (wr_settle_q != 2'd0) wr_settle_q <= wr_settle_q - 2'd1;
    end
  end

  // Release and phase, sent with assert
  always @(posedge wr_clk or negedge wr_rst_sync_n) begin
    if (!wr_rst_sync_n) begin
      wr_release_q <= 1'b0;
      wr_phase_q   <= PHASE_RESET;
    end else begin
      wr_release_q <= (wr_state_next == WR_RELEASE);
      if ((wr_state_q == WR_SETTLE) && (wr_state_next == WR_ACK)) wr_phase_q <= wr_phase_pick;
    end
  end

  // Pings after a reset. The read synchronizer can still hold two samples of the phase we had
  // before our reset, and the read half may act on them after we have picked a new one. We
  // release only once the pong has moved twice, because the read half has then had two edges
  // since our reset. The pong is compared only once the synchronizer holds real samples.
  wire wr_pong_valid = !((wr_state_q == WR_SETTLE) && (wr_settle_q != 2'd0));

  always @(posedge wr_clk or negedge wr_rst_sync_n) begin
    if (!wr_rst_sync_n) begin
      wr_ping_q      <= 1'b0;
      wr_pong_seen_q <= 1'b0;
      wr_pongs_q     <= 2'd0;
    end else begin
      wr_pong_seen_q <= wr_rd_pong_sync;
      if ((wr_pongs_q != PONGS_NEEDED) && (wr_rd_pong_sync == wr_ping_q)) wr_ping_q <= !wr_ping_q;
      if ((wr_pongs_q != PONGS_NEEDED) && wr_pong_valid && (wr_rd_pong_sync != wr_pong_seen_q))
        wr_pongs_q <= wr_pongs_q + 2'd1;
    end
  end

  // The pointer has no reset, because an asynchronous jump to zero would reach a read half that
  // is still running. It is cleared on the edge that sends the release, so the read half never
  // sees the release ahead of the cleared pointer, nor an unknown pointer after power-up.
  always @(posedge wr_clk) begin
    if (wr_state_next == WR_RELEASE) begin
      wr_ptr_bin_q  <= PTR_ZERO;
      wr_ptr_gray_q <= PTR_ZERO;
    end else if (wr_push) begin
      wr_ptr_bin_q  <= wr_ptr_bin_next;
      wr_ptr_gray_q <= wr_ptr_bin_next ^ (wr_ptr_bin_next >> 1);
    end
  end

  always @(posedge wr_clk) begin
    if (wr_push) fifo_mem_q[wr_ptr_bin_q[PTR_W-1:0]] <= wr_data;
  end

  // Pops seen by the write half. wr_vis_ptr is the synchronized read pointer of the previous
  // cycle, and wr_vis_valid marks the cycle after it moved while the half was running.
  reg [PTR_W:0] wr_vis_ptr_q;
  reg           wr_vis_valid_q;

  always @(posedge wr_clk or negedge wr_rst_sync_n) begin
    if (!wr_rst_sync_n) begin
      wr_vis_ptr_q   <= PTR_ZERO;
      wr_vis_valid_q <= 1'b0;
    end else begin
      wr_vis_ptr_q   <= wr_rd_bin_sync;
      wr_vis_valid_q <= wr_run && (wr_rd_bin_sync != wr_vis_ptr_q);
    end
  end

  assign wr_ptr       = wr_ptr_bin_q;
  assign wr_vis_valid = wr_vis_valid_q;
  assign wr_vis_ptr   = wr_vis_ptr_q;

  // Read half status
  wire           rd_run = (rd_state_q == RD_RUN) || (rd_state_q == RD_EXIT);
  wire [PTR_W:0] rd_fill = rd_wr_bin_sync - rd_ptr_bin_q;
  wire           rd_pop = rd_en && !rd_empty;
  wire [PTR_W:0] rd_ptr_bin_next = rd_ptr_bin_q + PTR_ONE;

  assign rd_empty    = !rd_run || (rd_wr_gray_sync == rd_ptr_gray_q);
  assign rd_level    = rd_run ? rd_fill : PTR_ZERO;
  assign rd_in_reset = !rd_run;
  assign rd_data     = fifo_mem_q[rd_ptr_bin_q[PTR_W-1:0]];

  // Read half handshake. The echo takes a new phase under assert before we acknowledge, so the
  // move to RD_ACK flips no echo bit, and a new phase seen in RD_ACK is taken alone. An assert
  // with the phase we have already run is an old one and is ignored while we run. We leave only
  // on a release, never on the run code that follows it.
  wire       rd_phase_same = (rd_wr_phase_sync == rd_echo_q);
  wire       rd_take = (rd_state_q != RD_EXIT) && rd_wr_assert_sync && !rd_phase_same;
  wire       rd_released = !rd_wr_assert_sync && rd_wr_release_sync && rd_phase_same;
  reg  [1:0] rd_state_next;

  always @(*) begin
    rd_state_next = rd_state_q;
    case (rd_state_q)
      RD_RUN:  if ((rd_wr_assert_sync && !rd_phase_same) || rd_flush) rd_state_next = RD_REQ;
      RD_REQ:  if (rd_wr_assert_sync && rd_phase_same) rd_state_next = RD_ACK;
      RD_ACK: begin
        if (rd_released && !rd_flush && (rd_wr_gray_sync == PTR_ZERO)) rd_state_next = RD_EXIT;
      end
      default: rd_state_next = RD_RUN;
    endcase
  end

  always @(posedge rd_clk or negedge rd_rst_sync_n) begin
    if (!rd_rst_sync_n) begin
      rd_state_q <= RD_REQ;
      rd_echo_q  <= PHASE_RESET;
      rd_pong_q  <= 1'b0;
    end else begin
      rd_state_q <= rd_state_next;
      rd_pong_q  <= rd_wr_ping_sync;
      if (rd_take) rd_echo_q <= rd_wr_phase_sync;
    end
  end

  // Entries seen by the read half, reported like the pops on the write side
  reg [PTR_W:0] rd_vis_ptr_q;
  reg           rd_vis_valid_q;

  always @(posedge rd_clk or negedge rd_rst_sync_n) begin
    if (!rd_rst_sync_n) begin
      rd_vis_ptr_q   <= PTR_ZERO;
      rd_vis_valid_q <= 1'b0;
    end else begin
      rd_vis_ptr_q   <= rd_wr_bin_sync;
      rd_vis_valid_q <= rd_run && (rd_wr_bin_sync != rd_vis_ptr_q);
    end
  end

  assign rd_ptr       = rd_ptr_bin_q;
  assign rd_vis_valid = rd_vis_valid_q;
  assign rd_vis_ptr   = rd_vis_ptr_q;

  always @(posedge rd_clk) begin
    if (rd_state_q == RD_ACK) begin
      rd_ptr_bin_q  <= PTR_ZERO;
      rd_ptr_gray_q <= PTR_ZERO;
    end else if (rd_pop) begin
      rd_ptr_bin_q  <= rd_ptr_bin_next;
      rd_ptr_gray_q <= rd_ptr_bin_next ^ (rd_ptr_bin_next >> 1);
    end
  end

endmodule
