// Registered request pick: the winner is chosen a cycle ahead and granted with its live request.
// The next pick leaves out the current one, so a requester is served at most every other cycle.
// A pick that still requests but is not granted, because of hold or a low enable, is kept until
// it is granted. The round-robin pointer moves past each new pick as it is loaded, so the picks
// visit the requesters in a strict cycle and a waiting client sees at most N - 1 grants to others.

module icn_bqm_pick #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         enable,
    input  wire         hold,
    input  wire [N-1:0] req,
    output wire [N-1:0] gnt,
    output reg  [N-1:0] pick_q
);

  reg  [N-1:0] pick_above_q;

  wire         pick_open = enable && !hold;
  wire         pick_wait = |(pick_q & req) && !pick_open;

  assign gnt = pick_q & req & {N{pick_open}};

  // Candidates and their masked copy
  wire [N-1:0] pick_req = req & ~pick_q;
  wire [N-1:0] pick_masked = pick_req & pick_above_q;
  wire [N-1:0] pick_masked_below;
  wire [N-1:0] pick_req_below;

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < N; bit_idx = bit_idx + 1) begin : g_below
      localparam [N-1:0] BELOW = ~({N{1'b1}} << bit_idx);
      assign pick_masked_below[bit_idx] = |(pick_masked & BELOW);
      assign pick_req_below[bit_idx]    = |(pick_req & BELOW);
    end
  endgenerate

  // Lowest candidate above the pointer, else the lowest candidate. A bit lies above the winner
  // exactly when its "below" term is set, so the new pointer costs only the select.
  wire         pick_use_masked = |pick_masked;
  wire [N-1:0] pick_next = pick_use_masked ? pick_masked & ~pick_masked_below :
                                             pick_req & ~pick_req_below;
  wire [N-1:0] pick_above_next = pick_use_masked ? pick_masked_below : pick_req_below;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q       <= {N{1'b0}};
      pick_above_q <= {N{1'b1}};
    end else if (!pick_wait) begin
      pick_q <= pick_next;
      if (|pick_req) pick_above_q <= pick_above_next;
    end
  end

endmodule
