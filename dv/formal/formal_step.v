// Register on the global formal clock

// Read with read_verilog, because read_slang has no global clock. It has no parameters, because
// read_slang passes none to a module it did not elaborate.
module formal_step (
    input  wire [63:0] d,
    output reg  [63:0] q
);

  initial q = 64'd0;

  always @($global_clock) q <= d;

endmodule
