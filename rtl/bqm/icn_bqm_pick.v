// Registered request pick: the winner is chosen a cycle ahead and granted with its live request.
// The next pick leaves out the current one, so a requester is served at most every other cycle.
// A pick that still requests but is not granted, because of hold or a low enable, is kept until
// it is granted. Dropping it would let the pointer pass over it, and a client could then starve
// when the hold comes every other cycle.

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

  wire [N-1:0] pick_next;
  wire         pick_wait = |(pick_q & req) && !(enable && !hold);

  assign gnt = pick_q & req & {N{enable && !hold}};

  icn_bqm_rr #(
      .N(N)
  ) u_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req & ~pick_q),
      .taken(gnt),
      .pick (pick_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_q <= {N{1'b0}};
    else if (!pick_wait) pick_q <= pick_next;
  end

endmodule
