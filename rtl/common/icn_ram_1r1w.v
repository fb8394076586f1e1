// One-read, one-write RAM wrapper, one cycle read latency

module icn_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) ram_mem_q[wr_addr] <= wr_data;
    if (rd_en) rd_data <= ram_mem_q[rd_addr];
  end

endmodule
