// Reset synchronizer: asynchronous assertion, synchronous release

module icn_reset_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [STAGES-1:0] rsync_chain_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) rsync_chain_q <= {STAGES{1'b0}};
    else rsync_chain_q <= {rsync_chain_q[STAGES-2:0], 1'b1};
  end

  assign rst_out_n = rsync_chain_q[STAGES-1];

endmodule
