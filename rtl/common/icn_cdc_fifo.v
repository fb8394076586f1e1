// Dual-clock FIFO with gray-coded pointers and a reset handshake between its halves.
// The write half leads every reset episode: it asserts reset towards the read half, waits
// for the read half to acknowledge, clears its pointer, and returns to operation only after
// the read half has left reset. A raw reset or flush on the read side asks the write half
// to start an episode, so either side's reset ends with both pointers cleared.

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

    // read half
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             rd_flush,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_empty,
    output wire [  PTR_W:0] rd_level,
    output wire             rd_in_reset
);

  localparam DEPTH = 1 << PTR_W;
  localparam [PTR_W:0] PTR_ONE = 1;
  localparam [PTR_W:0] PTR_ZERO = 0;
  localparam [PTR_W:0] FIFO_FULL = {1'b1, {PTR_W{1'b0}}};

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
  reg  [WIDTH-1:0] fifo_mem_q         [0:DEPTH-1];

  // Write half state
  reg              wr_assert_q;
  reg              wr_release_q;
  reg  [  PTR_W:0] wr_ptr_bin_q;
  reg  [  PTR_W:0] wr_ptr_gray_q;

  // Read half state
  reg              rd_request_q;
  reg              rd_ack_q;
  reg  [  PTR_W:0] rd_ptr_bin_q;
  reg  [  PTR_W:0] rd_ptr_gray_q;

  // Crossings into the write domain
  wire             wr_rd_request_sync;
  wire             wr_rd_ack_sync;
  wire [  PTR_W:0] wr_rd_gray_sync;

  icn_sync #(
      .WIDTH(2)
  ) u_wr_ctl_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_sync_n),
      .d    ({rd_request_q, rd_ack_q}),
      .q    ({wr_rd_request_sync, wr_rd_ack_sync})
  );

  icn_sync #(
      .WIDTH(PTR_W + 1)
  ) u_wr_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_sync_n),
      .d    (rd_ptr_gray_q),
      .q    (wr_rd_gray_sync)
  );

  // Crossings into the read domain
  wire           rd_wr_assert_sync;
  wire [PTR_W:0] rd_wr_gray_sync;

  icn_sync #(
      .WIDTH(1)
  ) u_rd_ctl_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_sync_n),
      .d    (wr_assert_q),
      .q    (rd_wr_assert_sync)
  );

  icn_sync #(
      .WIDTH(PTR_W + 1)
  ) u_rd_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_sync_n),
      .d    (wr_ptr_gray_q),
      .q    (rd_wr_gray_sync)
  );

  // Write half status
  wire           wr_run = !wr_assert_q && !wr_release_q;
  wire [PTR_W:0] wr_fill = wr_ptr_bin_q - gray_to_bin(wr_rd_gray_sync);
  wire           wr_push = wr_en && !wr_full;
  wire [PTR_W:0] wr_ptr_bin_next = wr_ptr_bin_q + PTR_ONE;

  assign wr_full     = !wr_run || (wr_fill == FIFO_FULL);
  assign wr_level    = wr_run ? wr_fill : PTR_ZERO;
  assign wr_in_reset = !wr_run;

  // Write half reset handshake. The pointer is cleared only while the read half has
  // acknowledged and reads nothing, and it is deliberately not reset by wr_rst_n: an
  // asynchronous jump to zero would reach a read half that is still running. A raw reset
  // must last four cycles of a running read clock, so an acknowledge left over from an
  // episode that the reset cut short has settled before it is sampled again.
  always @(posedge wr_clk or negedge wr_rst_sync_n) begin
    if (!wr_rst_sync_n) begin
      wr_assert_q  <= 1'b1;
      wr_release_q <= 1'b0;
    end else if (wr_assert_q) begin
      if (wr_rd_ack_sync && !wr_flush) begin
        wr_assert_q  <= 1'b0;
        wr_release_q <= 1'b1;
      end
    end else if (wr_release_q) begin
      if (!wr_rd_ack_sync) begin
        if (wr_flush || wr_rd_request_sync) begin
          wr_assert_q  <= 1'b1;
          wr_release_q <= 1'b0;
        end else if (wr_rd_gray_sync == PTR_ZERO) begin
          wr_release_q <= 1'b0;
        end
      end
    end else if (wr_flush || wr_rd_request_sync) begin
      wr_assert_q <= 1'b1;
    end
  end

  always @(posedge wr_clk) begin
    if (wr_release_q) begin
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

  // Read half status
  wire           rd_run = !rd_request_q && !rd_ack_q;
  wire [PTR_W:0] rd_fill = gray_to_bin(rd_wr_gray_sync) - rd_ptr_bin_q;
  wire           rd_pop = rd_en && !rd_empty;
  wire [PTR_W:0] rd_ptr_bin_next = rd_ptr_bin_q + PTR_ONE;

  assign rd_empty    = !rd_run || (rd_wr_gray_sync == rd_ptr_gray_q);
  assign rd_level    = rd_run ? rd_fill : PTR_ZERO;
  assign rd_in_reset = !rd_run;
  assign rd_data     = fifo_mem_q[rd_ptr_bin_q[PTR_W-1:0]];

  // Read half reset handshake. The read half leaves reset only after the write half has
  // dropped its assert and cleared its pointer, so the write half is always the last to leave.
  always @(posedge rd_clk or negedge rd_rst_sync_n) begin
    if (!rd_rst_sync_n) begin
      rd_request_q <= 1'b1;
      rd_ack_q     <= 1'b0;
    end else if (rd_ack_q) begin
      if (!rd_wr_assert_sync && !rd_flush && (rd_wr_gray_sync == PTR_ZERO)) rd_ack_q <= 1'b0;
    end else if (rd_wr_assert_sync) begin
      rd_request_q <= 1'b0;
      rd_ack_q     <= 1'b1;
    end else if (rd_flush) begin
      rd_request_q <= 1'b1;
    end
  end

  always @(posedge rd_clk) begin
    if (rd_ack_q) begin
      rd_ptr_bin_q  <= PTR_ZERO;
      rd_ptr_gray_q <= PTR_ZERO;
    end else if (rd_pop) begin
      rd_ptr_bin_q  <= rd_ptr_bin_next;
      rd_ptr_gray_q <= rd_ptr_bin_next ^ (rd_ptr_bin_next >> 1);
    end
  end

endmodule
