// Round-robin pick whose pointer moves past the requester actually served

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
  wire [N-1:0] rr_pool = (|rr_masked) ? rr_masked : req;

  // lowest set bit
  assign pick = rr_pool & (~rr_pool + {{(N - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_above_q <= {N{1'b1}};
    else if (|taken) rr_above_q <= ~(taken | (taken -{{(N - 1) {1'b0}}, 1'b1}));
  end

endmodule
