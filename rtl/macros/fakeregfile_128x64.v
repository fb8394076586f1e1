// Simulation model of the ASAP7 fakeregfile_128x64 one-read, one-write macro

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem_q[0:127];

  // write, a mask bit of one enables its data bit
  always @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
  end

  // A read of the word written on the same edge returns the old word. The output after a
  // cycle without a read is not specified, so the model makes it unknown.
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
    else rdata_out <= {64{1'bx}};
  end

endmodule
