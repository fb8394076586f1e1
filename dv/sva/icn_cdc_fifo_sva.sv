// Checker for icn_cdc_fifo, bound to every instance

module icn_cdc_fifo_sva #(
    parameter int WIDTH = 6,
    parameter int PTR_W = 3
) (
    input logic           wr_clk,
    input logic           wr_rst_n,
    input logic           wr_rst_sync_n,
    input logic           wr_flush,
    input logic           wr_en,
    input logic           wr_full,
    input logic [PTR_W:0] wr_level,
    input logic           wr_in_reset,
    input logic           rd_clk,
    input logic           rd_rst_n,
    input logic           rd_rst_sync_n,
    input logic           rd_flush,
    input logic           rd_en,
    input logic           rd_empty,
    input logic [PTR_W:0] rd_level,
    input logic           rd_in_reset,
    input logic [    2:0] wr_state_q,
    input logic [    2:0] wr_state_next,
    input logic           wr_assert_q,
    input logic           wr_release_q,
    input logic [    1:0] wr_phase_q,
    input logic [    1:0] wr_pongs_q,
    input logic [PTR_W:0] wr_ptr_bin_q,
    input logic [PTR_W:0] wr_ptr_gray_q,
    input logic [    1:0] wr_rd_state_sync,
    input logic [    1:0] wr_rd_echo_sync,
    input logic [PTR_W:0] wr_rd_gray_sync,
    input logic [PTR_W:0] wr_fill,
    input logic [    1:0] rd_state_q,
    input logic [PTR_W:0] rd_ptr_bin_q,
    input logic [PTR_W:0] rd_ptr_gray_q,
    input logic [    1:0] rd_echo_q,
    input logic           rd_wr_assert_sync,
    input logic           rd_wr_release_sync,
    input logic [    1:0] rd_wr_phase_sync,
    input logic [PTR_W:0] rd_wr_gray_sync,
    input logic [PTR_W:0] rd_fill,
    input logic           wr_vis_valid,
    input logic [PTR_W:0] wr_vis_ptr,
    input logic           rd_vis_valid,
    input logic [PTR_W:0] rd_vis_ptr
);

  localparam int DEPTH = 1 << PTR_W;

  // States, as in icn_cdc_fifo
  localparam logic [2:0] WR_SETTLE = 3'd0;
  localparam logic [2:0] WR_ACK = 3'd2;
  localparam logic [2:0] WR_RELEASE = 3'd3;
  localparam logic [2:0] WR_RUN = 3'd4;
  localparam logic [1:0] RD_RUN = 2'b00;
  localparam logic [1:0] RD_REQ = 2'b01;
  localparam logic [1:0] RD_ACK = 2'b11;
  localparam logic [1:0] RD_EXIT = 2'b10;

  // Checks start once each half has been seen in reset, because the initial state is random.
  bit wr_started = 1'b0;
  bit rd_started = 1'b0;

  always @(posedge wr_clk) if (wr_in_reset) wr_started <= 1'b1;
  always @(posedge rd_clk) if (rd_in_reset) rd_started <= 1'b1;

  wire wr_push = wr_en && !wr_full;
  wire rd_pop = rd_en && !rd_empty;
  wire wr_leaving = (wr_state_q == WR_RELEASE) && (wr_state_next == WR_RUN);
  wire rd_leaving = (rd_state_q == RD_ACK) && !rd_wr_assert_sync && rd_wr_release_sync &&
      !rd_flush && (rd_wr_phase_sync == rd_echo_q) && (rd_wr_gray_sync == '0);

  // Write half
  wr_in_reset_on_raw_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_started) !wr_rst_n |-> wr_in_reset);

  wr_in_reset_on_flush :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) wr_flush |=> wr_in_reset);

  wr_full_in_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) wr_in_reset |-> wr_full && (wr_level == '0));

  wr_state_legal :
  assert property (@(posedge wr_clk) disable iff (!wr_started) wr_state_q <= WR_RUN);

  wr_assert_follows_state :
  assert property (@(posedge wr_clk) disable iff (!wr_started)
      wr_assert_q == (wr_state_q != WR_RELEASE && wr_state_q != WR_RUN));

  wr_release_follows_state :
  assert property (@(posedge wr_clk) disable iff (!wr_started)
      wr_release_q == (wr_state_q == WR_RELEASE));

  // the phase moves only as the settle step ends, and never to the echo it was picked against
  wr_phase_moves_after_settle :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_sync_n) $changed(
      wr_phase_q
  ) |-> $past(
      wr_state_q
  ) == WR_SETTLE && wr_state_q == WR_ACK && wr_phase_q != $past(
      wr_rd_echo_sync
  ));

  wr_release_after_ack :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_sync_n)
      wr_state_q == WR_RELEASE && $past(
      wr_state_q
  ) != WR_RELEASE |-> $past(
      wr_state_q
  ) == WR_ACK && $past(
      wr_rd_state_sync
  ) == RD_ACK && $past(
      wr_rd_echo_sync
  ) == wr_phase_q && $past(
      wr_pongs_q
  ) == 2'd2);

  wr_no_push_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n)
      !wr_push && wr_state_next != WR_RELEASE |=> $stable(
      wr_ptr_bin_q
  ));

  wr_push_advances_by_one :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n)
      wr_push |=> wr_ptr_bin_q == $past(
      wr_ptr_bin_q
  ) + 1'b1);

  wr_fill_in_range :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) !wr_in_reset |-> wr_fill <= DEPTH);

  wr_gray_matches_bin :
  assert property (@(posedge wr_clk) disable iff (!wr_started || wr_in_reset)
      wr_ptr_gray_q == (wr_ptr_bin_q ^ (wr_ptr_bin_q >> 1)));

  wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n)
      wr_state_next != WR_RELEASE |=> $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1);

  wr_cleared_on_leaving :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) wr_leaving |-> wr_ptr_bin_q == '0);

  // the write half leaves last
  wr_leaves_after_read_half :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n)
      wr_leaving |-> rd_state_q == RD_RUN || rd_state_q == RD_EXIT || rd_state_q == RD_REQ);

  // Read half
  rd_in_reset_on_raw_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_started) !rd_rst_n |-> rd_in_reset);

  // a flush that arrives in RD_EXIT is taken one cycle later
  rd_in_reset_on_flush :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n)
      rd_flush ##1 rd_flush |=> rd_in_reset);

  rd_empty_in_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n) rd_in_reset |-> rd_empty && (rd_level == '0));

  // the state moves one bit at a time and apart from a reset the echo never moves with it,
  // except for a phase taken as a request starts
  rd_state_gray :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_sync_n) $past(
      rd_rst_sync_n
  ) && !($past(
      rd_state_q
  ) == RD_RUN && rd_state_q == RD_REQ) |-> $countones(
      rd_state_q ^ $past(rd_state_q)
  ) <= 1 && ($stable(
      rd_state_q
  ) || $stable(
      rd_echo_q
  )));

  // a phase is taken only from an assert in force
  rd_echo_under_assert :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_sync_n) $changed(
      rd_echo_q
  ) |-> $past(
      rd_wr_assert_sync
  ) && rd_echo_q == $past(
      rd_wr_phase_sync
  ));

  rd_no_pop_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n)
      !rd_pop && rd_state_q != RD_ACK |=> $stable(
      rd_ptr_bin_q
  ));

  rd_pop_advances_by_one :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n)
      rd_pop |=> rd_ptr_bin_q == $past(
      rd_ptr_bin_q
  ) + 1'b1);

  rd_fill_in_range :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n) !rd_in_reset |-> rd_fill <= DEPTH);

  rd_empty_matches_level :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n)
      !rd_in_reset |-> rd_empty == (rd_level == '0));

  rd_gray_matches_bin :
  assert property (@(posedge rd_clk) disable iff (!rd_started || rd_in_reset)
      rd_ptr_gray_q == (rd_ptr_bin_q ^ (rd_ptr_bin_q >> 1)));

  rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n)
      rd_state_q != RD_ACK |=> $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1);

  // Visibility reports move forward by at most a FIFO's worth and never pass the pointers
  wr_vis_forward :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_sync_n)
      wr_vis_valid |-> (PTR_W + 1)'(wr_vis_ptr - $past(wr_vis_ptr)) != '0 &&
      (PTR_W + 1)'(wr_vis_ptr - $past(wr_vis_ptr)) <= DEPTH);

  wr_vis_behind_push :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n)
      !wr_in_reset |-> (PTR_W + 1)'(wr_ptr_bin_q - wr_vis_ptr) <= DEPTH);

  rd_vis_forward :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_sync_n)
      rd_vis_valid |-> (PTR_W + 1)'(rd_vis_ptr - $past(rd_vis_ptr)) != '0 &&
      (PTR_W + 1)'(rd_vis_ptr - $past(rd_vis_ptr)) <= DEPTH);

  rd_vis_ahead_of_pop :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n)
      !rd_in_reset |-> (PTR_W + 1)'(rd_vis_ptr - rd_ptr_bin_q) <= DEPTH);

  // the read half leaves while the write half still holds reset
  rd_leaves_before_write_half :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n) rd_leaving |-> wr_in_reset);

endmodule

bind icn_cdc_fifo icn_cdc_fifo_sva #(
    .WIDTH(WIDTH),
    .PTR_W(PTR_W)
) u_icn_cdc_fifo_sva (
    .wr_clk            (wr_clk),
    .wr_rst_n          (wr_rst_n),
    .wr_rst_sync_n     (wr_rst_sync_n),
    .wr_flush          (wr_flush),
    .wr_en             (wr_en),
    .wr_full           (wr_full),
    .wr_level          (wr_level),
    .wr_in_reset       (wr_in_reset),
    .rd_clk            (rd_clk),
    .rd_rst_n          (rd_rst_n),
    .rd_rst_sync_n     (rd_rst_sync_n),
    .rd_flush          (rd_flush),
    .rd_en             (rd_en),
    .rd_empty          (rd_empty),
    .rd_level          (rd_level),
    .rd_in_reset       (rd_in_reset),
    .wr_state_q        (wr_state_q),
    .wr_state_next     (wr_state_next),
    .wr_assert_q       (wr_assert_q),
    .wr_release_q      (wr_release_q),
    .wr_phase_q        (wr_phase_q),
    .wr_pongs_q        (wr_pongs_q),
    .wr_ptr_bin_q      (wr_ptr_bin_q),
    .wr_ptr_gray_q     (wr_ptr_gray_q),
    .wr_rd_state_sync  (wr_rd_state_sync),
    .wr_rd_echo_sync   (wr_rd_echo_sync),
    .wr_rd_gray_sync   (wr_rd_gray_sync),
    .wr_fill           (wr_fill),
    .rd_state_q        (rd_state_q),
    .rd_ptr_bin_q      (rd_ptr_bin_q),
    .rd_ptr_gray_q     (rd_ptr_gray_q),
    .rd_echo_q         (rd_echo_q),
    .rd_wr_assert_sync (rd_wr_assert_sync),
    .rd_wr_release_sync(rd_wr_release_sync),
    .rd_wr_phase_sync  (rd_wr_phase_sync),
    .rd_wr_gray_sync   (rd_wr_gray_sync),
    .rd_fill           (rd_fill),
    .wr_vis_valid      (wr_vis_valid),
    .wr_vis_ptr        (wr_vis_ptr),
    .rd_vis_valid      (rd_vis_valid),
    .rd_vis_ptr        (rd_vis_ptr)
);

// Test plan cover points
module icn_cdc_fifo_cover (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic rd_clk,
    input logic rd_rst_n
);
  // A reset pulse is short when no edge of its own clock fell inside it. Each short pulse
  // flips a bit that the cover property then sees as a change on the next edge.
  bit wr_edge_seen, wr_short, wr_short_seen;
  bit rd_edge_seen, rd_short, rd_short_seen;

  always @(negedge wr_rst_n) wr_edge_seen = 1'b0;
  always @(posedge wr_rst_n) if (!wr_edge_seen) wr_short = !wr_short;
  always @(posedge wr_clk) begin
    if (!wr_rst_n) wr_edge_seen = 1'b1;
    wr_short_seen <= wr_short;
  end

  always @(negedge rd_rst_n) rd_edge_seen = 1'b0;
  always @(posedge rd_rst_n) if (!rd_edge_seen) rd_short = !rd_short;
  always @(posedge rd_clk) begin
    if (!rd_rst_n) rd_edge_seen = 1'b1;
    rd_short_seen <= rd_short;
  end

  c_cdc_wr_reset_short :
  cover property (@(posedge wr_clk) wr_short != wr_short_seen);
  c_cdc_rd_reset_short :
  cover property (@(posedge rd_clk) rd_short != rd_short_seen);
endmodule

bind icn_cdc_fifo icn_cdc_fifo_cover u_cover (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n)
);

// Order, visibility and reset episodes of icn_cdc_fifo, the same properties as its formal proof
module icn_cdc_fifo_order_sva #(
    parameter int WIDTH = 6,
    parameter int PTR_W = 3
) (
    input logic             wr_clk,
    input logic             wr_en,
    input logic [WIDTH-1:0] wr_data,
    input logic             wr_full,
    input logic             wr_in_reset,
    input logic             wr_rst_n,
    input logic             wr_flush,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_en,
    input logic [WIDTH-1:0] rd_data,
    input logic             rd_empty,
    input logic             rd_in_reset,
    input logic [      2:0] wr_state_q,
    input logic [      2:0] wr_state_next,
    input logic [  PTR_W:0] wr_ptr_bin_q,
    input logic [  PTR_W:0] wr_ptr_gray_q,
    input logic [      1:0] rd_state_q,
    input logic [  PTR_W:0] rd_ptr_bin_q,
    input logic [  PTR_W:0] rd_ptr_gray_q,
    input logic [      1:0] rd_echo_q,
    input logic             rd_wr_assert_sync,
    input logic             rd_wr_release_sync,
    input logic [      1:0] rd_wr_phase_sync,
    input logic             rd_flush,
    input logic [  PTR_W:0] rd_wr_gray_sync
);

  localparam int DEPTH = 1 << PTR_W;
  localparam int RING = 4 * DEPTH;

  // Edges of each clock after the last reset or flush by which both halves run again
  localparam int PROGRESS_EDGES = 40;

  localparam logic [2:0] WR_RELEASE = 3'd3;
  localparam logic [2:0] WR_RUN = 3'd4;
  localparam logic [1:0] RD_ACK = 2'b11;

  wire push = wr_en && !wr_full;
  wire pop = rd_en && !rd_empty;
  wire overlap = wr_in_reset && rd_in_reset;
  wire wr_leaving = (wr_state_q == WR_RELEASE) && (wr_state_next == WR_RUN);
  wire rd_leaving = (rd_state_q == RD_ACK) && !rd_wr_assert_sync && rd_wr_release_sync &&
                    !rd_flush && (rd_wr_phase_sync == rd_echo_q) && (rd_wr_gray_sync == '0);

  // Scoreboard of the entries pushed since both halves were last in reset together. Each
  // counter has one writer, and an overlap drops what is still queued.
  bit               live = 1'b0;
  int               pushed_q = 0;
  int               popped_q = 0;
  int               dropped = 0;
  logic [WIDTH-1:0] ring_q     [RING];

  int               head;
  int               queued;
  logic [WIDTH-1:0] head_data;

  assign head      = popped_q + dropped;
  assign queued    = pushed_q - head;
  assign head_data = ring_q[head%RING];

  // Reset episodes: a half that enters reset must meet the other half in reset before it leaves
  bit               wr_unmet = 1'b0;
  bit               rd_unmet = 1'b0;

  always @(posedge wr_clk or posedge rd_clk or wr_in_reset or rd_in_reset) begin
    if (overlap) begin
      live     = 1'b1;
      dropped  = pushed_q - popped_q;
      wr_unmet = 1'b0;
      rd_unmet = 1'b0;
    end
  end

  always @(posedge wr_in_reset) if (!rd_in_reset) wr_unmet = 1'b1;
  always @(posedge rd_in_reset) if (!wr_in_reset) rd_unmet = 1'b1;

  always @(posedge wr_clk) begin
    if (live && push) begin
      ring_q[pushed_q%RING] <= wr_data;
      pushed_q <= pushed_q + 1;
    end
  end

  always @(posedge rd_clk) if (live && pop) popped_q <= popped_q + 1;

  // Entries leave in order, none before it was written, and never more than DEPTH are queued
  a_cdc_visible :
  assert property (@(posedge rd_clk) disable iff (!live) pop |-> queued > 0);

  a_cdc_order :
  assert property (@(posedge rd_clk) disable iff (!live) pop && queued > 0 |-> rd_data == head_data)
  else $error("popped %h, expected %h", rd_data, head_data);

  a_cdc_no_overfill :
  assert property (@(posedge wr_clk) disable iff (!live) push |-> queued < DEPTH);

  // Each half leaves a reset episode only after meeting the other, with its pointers cleared
  a_cdc_wr_episode :
  assert property (@(posedge wr_clk) disable iff (!live) wr_leaving |-> !wr_unmet);

  a_cdc_rd_episode :
  assert property (@(posedge rd_clk) disable iff (!live) rd_leaving |-> !rd_unmet);

  a_cdc_wr_cleared :
  assert property (@(posedge wr_clk) disable iff (!live)
      wr_leaving |=> wr_ptr_bin_q == '0 && wr_ptr_gray_q == '0);

  a_cdc_rd_cleared :
  assert property (@(posedge rd_clk) disable iff (!live)
      rd_leaving |=> rd_ptr_bin_q == '0 && rd_ptr_gray_q == '0);

  // Both halves run again once each clock has had PROGRESS_EDGES edges without a reset or flush
  int causes = 0;
  int wr_cause_seen = 0;
  int rd_cause_seen = 0;
  int wr_edges = 0;
  int rd_edges = 0;

  always @(negedge wr_rst_n or negedge rd_rst_n or posedge wr_flush or posedge rd_flush) causes++;

  always @(posedge wr_clk) begin
    if (!wr_rst_n || !rd_rst_n || wr_flush || rd_flush || wr_cause_seen != causes) begin
      wr_cause_seen <= causes;
      wr_edges <= 0;
    end else if (wr_edges < PROGRESS_EDGES) begin
      wr_edges <= wr_edges + 1;
    end
  end

  always @(posedge rd_clk) begin
    if (!wr_rst_n || !rd_rst_n || wr_flush || rd_flush || rd_cause_seen != causes) begin
      rd_cause_seen <= causes;
      rd_edges <= 0;
    end else if (rd_edges < PROGRESS_EDGES) begin
      rd_edges <= rd_edges + 1;
    end
  end

  a_cdc_progress :
  assert property (@(posedge wr_clk) disable iff (!live)
      wr_edges == PROGRESS_EDGES && rd_edges == PROGRESS_EDGES && wr_cause_seen == causes &&
      rd_cause_seen == causes |-> !wr_in_reset && !rd_in_reset);

  c_cdc_pop_checked :
  cover property (@(posedge rd_clk) disable iff (!live) pop && queued > 0);
  c_cdc_queue_full :
  cover property (@(posedge wr_clk) disable iff (!live) queued == DEPTH);
  c_cdc_wr_leaves :
  cover property (@(posedge wr_clk) disable iff (!live) wr_leaving);
  c_cdc_rd_leaves :
  cover property (@(posedge rd_clk) disable iff (!live) rd_leaving);

endmodule

bind icn_cdc_fifo icn_cdc_fifo_order_sva #(
    .WIDTH(WIDTH),
    .PTR_W(PTR_W)
) u_icn_cdc_fifo_order_sva (
    .wr_clk            (wr_clk),
    .wr_en             (wr_en),
    .wr_data           (wr_data),
    .wr_full           (wr_full),
    .wr_in_reset       (wr_in_reset),
    .wr_rst_n          (wr_rst_n),
    .wr_flush          (wr_flush),
    .rd_clk            (rd_clk),
    .rd_rst_n          (rd_rst_n),
    .rd_en             (rd_en),
    .rd_data           (rd_data),
    .rd_empty          (rd_empty),
    .rd_in_reset       (rd_in_reset),
    .wr_state_q        (wr_state_q),
    .wr_state_next     (wr_state_next),
    .wr_ptr_bin_q      (wr_ptr_bin_q),
    .wr_ptr_gray_q     (wr_ptr_gray_q),
    .rd_state_q        (rd_state_q),
    .rd_ptr_bin_q      (rd_ptr_bin_q),
    .rd_ptr_gray_q     (rd_ptr_gray_q),
    .rd_echo_q         (rd_echo_q),
    .rd_wr_assert_sync (rd_wr_assert_sync),
    .rd_wr_release_sync(rd_wr_release_sync),
    .rd_wr_phase_sync  (rd_wr_phase_sync),
    .rd_flush          (rd_flush),
    .rd_wr_gray_sync   (rd_wr_gray_sync)
);
