// Formal harness of icn_bqm_pick with free requests, enable and hold

module formal_bqm_pick #(
    parameter int N      = 4,
    parameter int GRANTS = N - 1,
    parameter int CYCLES = N + 1
) (
    input logic         clk,
    input logic         enable,
    input logic         hold,
    input logic [N-1:0] req
);

  localparam int CNT_W = $clog2(CYCLES + 2);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  logic [N-1:0] gnt;
  logic [N-1:0] pick_q;

  icn_bqm_pick #(
      .N(N)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .hold  (hold),
      .req   (req),
      .gnt   (gnt),
      .pick_q(pick_q)
  );

  always_comb begin
    if (!init_q) begin
      a_onehot : assert ((pick_q & (pick_q - 1'b1)) == '0 && (gnt & (gnt - 1'b1)) == '0);
      a_granted_requests : assert ((gnt & ~req) == '0);
      a_granted_open : assert (gnt == '0 || (enable && !hold));
    end
  end

  // A client withdraws a request that was not granted
  logic [N-1:0] req_waiting_q;

  always_ff @(posedge clk) req_waiting_q <= rst_n ? req & ~gnt : '0;

  wire withdrawn = |(req_waiting_q & ~req);

  // Grants to other clients while one keeps its request, and open cycles while no client
  // withdraws a request
  wire open = enable && !hold;

  for (genvar c = 0; c < N; c++) begin : g_client
    logic [CNT_W-1:0] passed_q;
    logic [CNT_W-1:0] waited_q;
    logic             gnt_q;

    wire other = |(gnt & ~(N'(1) << c));

    always_ff @(posedge clk) begin
      gnt_q <= gnt[c] && rst_n;
      if (!rst_n || !req[c] || gnt[c]) passed_q <= '0;
      else if (other && passed_q != '1) passed_q <= passed_q + 1'b1;
      if (!rst_n || !req[c] || gnt[c] || withdrawn) waited_q <= '0;
      else if (open && waited_q != '1) waited_q <= waited_q + 1'b1;
    end

    always_comb begin
      if (!init_q) begin
        a_wait : assert (passed_q <= CNT_W'(GRANTS));
        a_every_other : assert (!(gnt_q && gnt[c]));
        a_wait_open : assert (waited_q < CNT_W'(CYCLES));
        c_wait_longest : cover (passed_q == CNT_W'(GRANTS) && gnt[c]);
        c_wait_open : cover (waited_q == CNT_W'(CYCLES - 1) && gnt[c]);
      end
    end
  end

endmodule
