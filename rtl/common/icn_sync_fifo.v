// Synchronous FIFO with valid/ready on both sides

module icn_sync_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data,
    output reg  [  PTR_W:0] count
);

  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W:0] COUNT_ONE = 1;
  localparam [PTR_W:0] FIFO_FULL = DEPTH[PTR_W:0];
  localparam [PTR_W-1:0] FIFO_LAST = FIFO_FULL[PTR_W-1:0] - PTR_ONE;

  reg  [WIDTH-1:0] fifo_mem_q                       [0:DEPTH-1];
  reg  [PTR_W-1:0] fifo_wr_ptr_q;
  reg  [PTR_W-1:0] fifo_rd_ptr_q;

  wire             fifo_push = wr_valid && wr_ready;
  wire             fifo_pop = rd_valid && rd_ready;

  assign wr_ready = (count != FIFO_FULL);
  assign rd_valid = (count != {(PTR_W + 1) {1'b0}});
  assign rd_data  = fifo_mem_q[fifo_rd_ptr_q];

  // storage
  always @(posedge clk) begin
    if (fifo_push) fifo_mem_q[fifo_wr_ptr_q] <= wr_data;
  end

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {PTR_W{1'b0}};
      fifo_rd_ptr_q <= {PTR_W{1'b0}};
      count         <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        if (fifo_wr_ptr_q == FIFO_LAST) fifo_wr_ptr_q <= {PTR_W{1'b0}};
        else fifo_wr_ptr_q <= fifo_wr_ptr_q + PTR_ONE;
      end

      if (fifo_pop) begin
        if (fifo_rd_ptr_q == FIFO_LAST) fifo_rd_ptr_q <= {PTR_W{1'b0}};
        else fifo_rd_ptr_q <= fifo_rd_ptr_q + PTR_ONE;
      end

      if (fifo_push && !fifo_pop) count <= count + COUNT_ONE;
      else if (fifo_pop && !fifo_push) count <= count - COUNT_ONE;
    end
  end

endmodule
