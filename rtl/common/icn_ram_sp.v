// One-port RAM wrapper, one cycle read latency, read data held until the next read

module icn_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) ram_mem_q[addr] <= wdata;
      else rdata <= ram_mem_q[addr];
    end
  end

endmodule
