// Round-robin arbiter; the pointer moves past the winner only when the grant is taken

module icn_arb_rr #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [    N-1:0] req,
    input  wire             advance,
    output reg  [    N-1:0] grant,
    output reg  [IDX_W-1:0] grant_idx,
    output wire             grant_valid
);

  reg [N-1:0] arb_mask_q;
  reg [N-1:0] arb_mask_next;

  // requests above the last winner come first
  wire [N-1:0] arb_req_masked = req & arb_mask_q;
  wire [N-1:0] arb_req_pick = (|arb_req_masked) ? arb_req_masked : req;

  // lowest picked index wins
  integer i;
  always @(*) begin
    grant     = {N{1'b0}};
    grant_idx = {IDX_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (arb_req_pick[i]) begin
        grant     = {N{1'b0}};
        grant[i]  = 1'b1;
        grant_idx = i[IDX_W-1:0];
      end
    end
  end

  assign grant_valid = |req;

  // next mask: every index above the winner
  integer j;
  always @(*) begin
    arb_mask_next = {N{1'b0}};
    for (j = 1; j < N; j = j + 1) arb_mask_next[j] = arb_mask_next[j-1] | grant[j-1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arb_mask_q <= {N{1'b1}};
    else if (advance && grant_valid) arb_mask_q <= arb_mask_next;
  end

endmodule
