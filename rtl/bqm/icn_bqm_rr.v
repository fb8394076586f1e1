// Round-robin pick for a pick register kept by the user. The pointer moves past the winner when
// the user loads it, not when it is granted, so the picks visit the requesters in one strict
// cycle and a client that keeps its request sees at most N - 1 grants to others. Every "below"
// term is its own OR tree, so the pick is a few gates deep for any N.

module icn_bqm_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         load,
    output wire [N-1:0] pick
);

  reg  [N-1:0] rr_above_q;

  wire [N-1:0] rr_masked = req & rr_above_q;
  wire [N-1:0] rr_masked_below;
  wire [N-1:0] rr_req_below;

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < N; bit_idx = bit_idx + 1) begin : g_below
      localparam [N-1:0] BELOW = ~({N{1'b1}} << bit_idx);
      assign rr_masked_below[bit_idx] = |(rr_masked & BELOW);
      assign rr_req_below[bit_idx]    = |(req & BELOW);
    end
  endgenerate

  // Lowest request above the pointer, else the lowest request. A bit lies above the winner
  // exactly when its "below" term is set, so the new pointer costs only the select.
  wire         rr_use_masked = |rr_masked;
  wire [N-1:0] rr_above_next = rr_use_masked ? rr_masked_below : rr_req_below;

  assign pick = rr_use_masked ? rr_masked & ~rr_masked_below : req & ~rr_req_below;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_above_q <= {N{1'b1}};
    else if (load && |req) rr_above_q <= rr_above_next;
  end

endmodule
