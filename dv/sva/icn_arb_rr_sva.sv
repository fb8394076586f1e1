// Checker for icn_arb_rr, bound to every instance

module icn_arb_rr_sva #(
    parameter int N     = 4,
    parameter int IDX_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx,
    input logic             grant_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire taken = advance && grant_valid;

  // Grant rules
  a_arb_onehot :
  assert property ($onehot0(grant) && grant_valid == |grant);
  a_arb_granted_requests :
  assert property ((grant & ~req) == '0);
  a_arb_index :
  assert property (grant_valid |-> grant[grant_idx]);

  // A requester that keeps its request sees at most N - 1 grants taken by the others
  int passed_q[N];
  logic [N-1:0] taken_late;

  for (genvar c = 0; c < N; c++) begin : g_client
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) passed_q[c] <= 0;
      else if (!req[c] || (taken && grant[c])) passed_q[c] <= 0;
      else if (taken) passed_q[c] <= passed_q[c] + 1;
    end

    a_arb_wait :
    assert property (req[c] && passed_q[c] == N - 1 && taken |-> grant[c])
    else $error("requester %0d passed over %0d times", c, passed_q[c] + 1);

    assign taken_late[c] = taken && grant[c] && passed_q[c] != 0;
  end

  c_arb_taken_late :
  cover property (taken_late != '0);

endmodule

bind icn_arb_rr icn_arb_rr_sva #(
    .N    (N),
    .IDX_W(IDX_W)
) u_icn_arb_rr_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid)
);
