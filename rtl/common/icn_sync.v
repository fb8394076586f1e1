// Multi-flop synchronizer for level signals

module icn_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [WIDTH-1:0] sync_stage_q[0:STAGES-1];

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < STAGES; i = i + 1) sync_stage_q[i] <= {WIDTH{1'b0}};
    end else begin
      sync_stage_q[0] <= d;
      for (i = 1; i < STAGES; i = i + 1) sync_stage_q[i] <= sync_stage_q[i-1];
    end
  end

  assign q = sync_stage_q[STAGES-1];

endmodule
