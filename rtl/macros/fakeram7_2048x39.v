// Simulation model of the ASAP7 fakeram7_2048x39 one-port macro

module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] mem_q[0:2047];

  // The macro's output after a write or an idle cycle is not specified, so the model
  // makes it unknown and every wrapper must hold its own read data.
  always @(posedge clk) begin
    if (ce_in && we_in) mem_q[addr_in] <= wd_in;

    if (ce_in && !we_in) rd_out <= mem_q[addr_in];
    else rd_out <= {39{1'bx}};
  end

endmodule
