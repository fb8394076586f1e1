// Checker for icn_sync_fifo, bound to every instance

module icn_sync_fifo_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int PTR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_valid,
    input logic             rd_ready,
    input logic [WIDTH-1:0] rd_data,
    input logic [  PTR_W:0] count
);

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;

  depth_fits_pointer :
  assert property (@(posedge clk) DEPTH >= 1 && DEPTH <= (1 << PTR_W));

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready == (count != DEPTH));

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == (count != 0));

  count_tracks_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ));

  // output side follows the stream rules
  rd_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid);

  rd_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> $stable(rd_data));

endmodule

bind icn_sync_fifo icn_sync_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_icn_sync_fifo_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);
