// Reset synchronizer: asynchronous assertion, synchronous release

module icn_reset_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg     [STAGES-2:0] rsync_chain_q;
  reg                  rsync_out_q;

  integer              i;

  // The last stage is its own flop because it drives asynchronous resets elsewhere.
  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rsync_chain_q <= {(STAGES - 1) {1'b0}};
      rsync_out_q   <= 1'b0;
    end else begin
      for (i = 0; i < STAGES - 2; i = i + 1) rsync_chain_q[i] <= rsync_chain_q[i+1];
      rsync_chain_q[STAGES-2] <= 1'b1;
      rsync_out_q             <= rsync_chain_q[0];
    end
  end

  assign rst_out_n = rsync_out_q;

endmodule
