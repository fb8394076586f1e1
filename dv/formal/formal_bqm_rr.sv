// Formal harness of icn_bqm_rr with the pick register of each of its users

module formal_bqm_rr #(
    parameter int N      = 4,
    parameter int KEEP   = 1,
    parameter int GRANTS = N - 1,
    parameter int CYCLES = N + 1
) (
    input logic         clk,
    input logic         open,
    input logic         choose,
    input logic [N-1:0] req
);

  localparam int CNT_W = $clog2(CYCLES + 2);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  logic [N-1:0] pick_q;
  logic [N-1:0] pick_next;
  logic [N-1:0] gnt;
  logic         load;

  icn_bqm_rr #(
      .N(N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req & ~pick_q),
      .load (load),
      .pick (pick_next)
  );

  assign gnt = pick_q & req & {N{open}};

  // Pick register of the queue manager (KEEP 1): a pick is granted in the next open cycle and
  // kept until then, and open stands for the issue. Pick register of the buffer (KEEP 0): a
  // pick loads when its group has the turn and is dropped if not granted in the next cycle,
  // and open stands for the buffer's enable, which rises once after reset.
  generate
    if (KEEP != 0) begin : g_keep
      assign load = !(|(pick_q & req) && !open);
    end else begin : g_drop
      assign load = choose;

      logic open_q;
      always_ff @(posedge clk) open_q <= rst_n && open;
      always_comb if (!init_q) assume (!open_q || open);
    end
  endgenerate

  always_ff @(posedge clk) begin
    if (!rst_n) pick_q <= '0;
    else if (load) pick_q <= pick_next;
    else if (KEEP == 0) pick_q <= '0;
  end

  always_comb begin
    if (!init_q) begin
      a_onehot : assert ((pick_q & (pick_q - 1'b1)) == '0 && (gnt & (gnt - 1'b1)) == '0);
      a_pick_requested : assert ((pick_next & ~req) == '0 && (pick_next & pick_q) == '0);
      a_pick_any : assert ((pick_next == '0) == ((req & ~pick_q) == '0));
    end
  end

  // A client withdraws a request that was not granted
  logic [N-1:0] req_waiting_q;

  always_ff @(posedge clk) req_waiting_q <= rst_n ? req & ~gnt : '0;

  wire withdrawn = |(req_waiting_q & ~req);

  // Grants to other clients while one keeps its request, and open cycles while no client
  // withdraws a request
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
        c_wait_longest : cover (passed_q == CNT_W'(GRANTS) && gnt[c]);
        if (KEEP != 0) begin
          a_wait_open : assert (waited_q < CNT_W'(CYCLES));
          c_wait_open : cover (waited_q == CNT_W'(CYCLES - 1) && gnt[c]);
        end
      end
    end
  end

endmodule
