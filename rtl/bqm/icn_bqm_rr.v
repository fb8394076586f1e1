// Round-robin pick whose pointer moves past the requester actually served.
// Every "below" term is its own OR tree, so the pick is a few gates deep for any N.

module icn_bqm_rr #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire [N-1:0] taken,
    output wire [N-1:0] pick
);

  reg  [N-1:0] rr_above_q;

  wire [N-1:0] rr_masked = req & rr_above_q;
  wire [N-1:0] rr_masked_below;
  wire [N-1:0] rr_req_below;
  wire [N-1:0] rr_taken_below;

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < N; bit_idx = bit_idx + 1) begin : g_below
      localparam [N-1:0] BELOW = ~({N{1'b1}} << bit_idx);
      assign rr_masked_below[bit_idx] = |(rr_masked & BELOW);
      assign rr_req_below[bit_idx]    = |(req & BELOW);
      assign rr_taken_below[bit_idx]  = |(taken & BELOW);
    end
  endgenerate

  // lowest request above the pointer, else the lowest request
  wire [N-1:0] rr_pick_masked = rr_masked & ~rr_masked_below;
  wire [N-1:0] rr_pick_plain = req & ~rr_req_below;

  assign pick = (|rr_masked) ? rr_pick_masked : rr_pick_plain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_above_q <= {N{1'b1}};
    else if (|taken) rr_above_q <= rr_taken_below;
  end

endmodule
