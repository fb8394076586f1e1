// Formal harness of icn_arb_rr with free requests and advance

module formal_arb_rr #(
    parameter int N     = 4,
    parameter int IDX_W = 2
) (
    input logic         clk,
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int CNT_W = $clog2(N + 1);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;

  icn_arb_rr #(
      .N    (N),
      .IDX_W(IDX_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  wire taken = advance && grant_valid;

  always_comb begin
    if (!init_q) begin
      a_onehot : assert ((grant & (grant - 1'b1)) == '0 && (grant_valid == |grant));
      a_granted_requests : assert ((grant & ~req) == '0);
      a_index : assert (!grant_valid || grant[grant_idx]);
    end
  end

  // Grants taken by other requesters while one keeps its request
  for (genvar c = 0; c < N; c++) begin : g_client
    logic [CNT_W-1:0] passed_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !req[c] || (taken && grant[c])) passed_q <= '0;
      else if (taken && passed_q != '1) passed_q <= passed_q + 1'b1;
    end

    always_comb begin
      if (!init_q) begin
        a_wait : assert (passed_q <= CNT_W'(N - 1));
        c_wait_longest : cover (passed_q == CNT_W'(N - 1) && taken && grant[c]);
      end
    end
  end

endmodule
