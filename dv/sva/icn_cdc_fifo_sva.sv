// Checker for icn_cdc_fifo, bound to every instance

module icn_cdc_fifo_sva #(
    parameter int WIDTH = 6,
    parameter int PTR_W = 3
) (
    input logic           wr_clk,
    input logic           wr_rst_n,
    input logic           wr_flush,
    input logic           wr_en,
    input logic           wr_full,
    input logic [PTR_W:0] wr_level,
    input logic           wr_in_reset,
    input logic           rd_clk,
    input logic           rd_rst_n,
    input logic           rd_flush,
    input logic           rd_en,
    input logic           rd_empty,
    input logic [PTR_W:0] rd_level,
    input logic           rd_in_reset,
    input logic           wr_assert_q,
    input logic           wr_release_q,
    input logic [PTR_W:0] wr_ptr_bin_q,
    input logic [PTR_W:0] wr_ptr_gray_q,
    input logic           wr_rd_ack_sync,
    input logic           wr_rd_request_sync,
    input logic [PTR_W:0] wr_rd_gray_sync,
    input logic [PTR_W:0] wr_fill,
    input logic           rd_request_q,
    input logic           rd_ack_q,
    input logic [PTR_W:0] rd_ptr_bin_q,
    input logic [PTR_W:0] rd_ptr_gray_q,
    input logic           rd_wr_assert_sync,
    input logic [PTR_W:0] rd_wr_gray_sync,
    input logic [PTR_W:0] rd_fill
);

  localparam int DEPTH = 1 << PTR_W;

  // Checks start once each half has been seen in reset, because the initial state is random.
  bit wr_started = 1'b0;
  bit rd_started = 1'b0;

  always @(posedge wr_clk) if (wr_in_reset) wr_started <= 1'b1;
  always @(posedge rd_clk) if (rd_in_reset) rd_started <= 1'b1;

  wire wr_push = wr_en && !wr_full;
  wire rd_pop = rd_en && !rd_empty;

  // Transitions out of reset, taken on the coming edge
  wire wr_leaving = wr_release_q && !wr_rd_ack_sync && !wr_flush && !wr_rd_request_sync
      && (wr_rd_gray_sync == '0);
  wire rd_leaving = rd_ack_q && !rd_wr_assert_sync && !rd_flush && (rd_wr_gray_sync == '0);

  // Write half
  wr_in_reset_on_raw_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_started) !wr_rst_n |-> wr_in_reset);

  wr_in_reset_on_flush :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) wr_flush |=> wr_in_reset);

  wr_full_in_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) wr_in_reset |-> wr_full && (wr_level == '0));

  wr_no_push_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n)
      !wr_push && !wr_release_q |=> $stable(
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
      !wr_release_q |=> $countones(
      wr_ptr_gray_q ^ $past(wr_ptr_gray_q)
  ) <= 1);

  wr_cleared_on_leaving :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) wr_leaving |-> wr_ptr_bin_q == '0);

  // the write half leaves last
  wr_leaves_after_read_half :
  assert property (@(posedge wr_clk) disable iff (!wr_started || !wr_rst_n) wr_leaving |-> !rd_ack_q);

  // Read half
  rd_in_reset_on_raw_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_started) !rd_rst_n |-> rd_in_reset);

  rd_in_reset_on_flush :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n) rd_flush |=> rd_in_reset);

  rd_empty_in_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n) rd_in_reset |-> rd_empty && (rd_level == '0));

  rd_no_pop_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n)
      !rd_pop && !rd_ack_q |=> $stable(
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
      !rd_ack_q |=> $countones(
      rd_ptr_gray_q ^ $past(rd_ptr_gray_q)
  ) <= 1);

  // the read half leaves while the write half still holds reset
  rd_leaves_before_write_half :
  assert property (@(posedge rd_clk) disable iff (!rd_started || !rd_rst_n) rd_leaving |-> wr_in_reset);

  rd_request_and_ack_exclusive :
  assert property (@(posedge rd_clk) disable iff (!rd_started) !(rd_request_q && rd_ack_q));

  wr_assert_and_release_exclusive :
  assert property (@(posedge wr_clk) disable iff (!wr_started) !(wr_assert_q && wr_release_q));

endmodule

bind icn_cdc_fifo icn_cdc_fifo_sva #(
    .WIDTH(WIDTH),
    .PTR_W(PTR_W)
) u_icn_cdc_fifo_sva (
    .wr_clk            (wr_clk),
    .wr_rst_n          (wr_rst_n),
    .wr_flush          (wr_flush),
    .wr_en             (wr_en),
    .wr_full           (wr_full),
    .wr_level          (wr_level),
    .wr_in_reset       (wr_in_reset),
    .rd_clk            (rd_clk),
    .rd_rst_n          (rd_rst_n),
    .rd_flush          (rd_flush),
    .rd_en             (rd_en),
    .rd_empty          (rd_empty),
    .rd_level          (rd_level),
    .rd_in_reset       (rd_in_reset),
    .wr_assert_q       (wr_assert_q),
    .wr_release_q      (wr_release_q),
    .wr_ptr_bin_q      (wr_ptr_bin_q),
    .wr_ptr_gray_q     (wr_ptr_gray_q),
    .wr_rd_ack_sync    (wr_rd_ack_sync),
    .wr_rd_request_sync(wr_rd_request_sync),
    .wr_rd_gray_sync   (wr_rd_gray_sync),
    .wr_fill           (wr_fill),
    .rd_request_q      (rd_request_q),
    .rd_ack_q          (rd_ack_q),
    .rd_ptr_bin_q      (rd_ptr_bin_q),
    .rd_ptr_gray_q     (rd_ptr_gray_q),
    .rd_wr_assert_sync (rd_wr_assert_sync),
    .rd_wr_gray_sync   (rd_wr_gray_sync),
    .rd_fill           (rd_fill)
);
