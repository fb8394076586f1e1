// Bounded wait of a registered pick

module icn_bqm_pick_wait_sva #(
    parameter int N     = 4,
    parameter int BOUND = N
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] gnt
);

  // A client that keeps its request sees at most BOUND grants to other clients before its
  // own. The round-robin order gives N - 1, and one more covers a requester that slips in
  // below the pointer while the previous pick waits.
  int passed_q[N];

  for (genvar client = 0; client < N; client++) begin : g_client
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) passed_q[client] <= 0;
      else if (!req[client] || gnt[client]) passed_q[client] <= 0;
      else if (|(gnt & ~(N'(1) << client))) passed_q[client] <= passed_q[client] + 1;
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[client] <= BOUND)
    else $error("client %0d passed over %0d times", client, passed_q[client]);
  end

endmodule

bind icn_bqm_pick icn_bqm_pick_wait_sva #(
    .N(N)
) u_wait_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (req),
    .gnt  (gnt)
);
