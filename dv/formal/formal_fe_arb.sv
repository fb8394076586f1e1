// Formal harness of the frame-end event arbitration at a small number of writers

module formal_fe_arb #(
    parameter int N     = 4,
    parameter int IDX_W = 2
) (
    input logic         clk,
    input logic [N-1:0] ev_valid,
    input logic         a_move_free
);

  localparam int CNT_W = $clog2(N + 1);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Stage A as in icn_fe. The move of its frame is left free, because it depends on the queues
  // and the frame info port behind it.
  logic         fe_a_valid_q;
  logic [N-1:0] fe_ev_grant;
  logic         fe_ev_any;

  wire          fe_a_move = fe_a_valid_q && a_move_free;
  wire          fe_a_free = !fe_a_valid_q || fe_a_move;

  icn_arb_rr #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_ev_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ev_valid),
      .advance    (fe_a_free),
      .grant      (fe_ev_grant),
      .grant_idx  (),
      .grant_valid(fe_ev_any)
  );

  wire [N-1:0] ev_ready = fe_a_free ? fe_ev_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_a_valid_q <= 1'b0;
    else if (fe_a_free) fe_a_valid_q <= fe_ev_any;
  end

  // Writers hold an event until it is taken
  logic [N-1:0] ev_waiting_q;

  always_ff @(posedge clk) ev_waiting_q <= rst_n ? ev_valid & ~ev_ready : '0;

  always_comb begin
    if (!init_q) assume ((ev_waiting_q & ~ev_valid) == '0);
  end

  wire [N-1:0] ev_taken = ev_valid & ev_ready;

  always_comb begin
    if (!init_q) begin
      a_one_taken : assert ((ev_ready & (ev_ready - 1'b1)) == '0 && (ev_ready & ~ev_valid) == '0);
    end
  end

  // Events of other writers taken while one writer waits
  for (genvar c = 0; c < N; c++) begin : g_writer
    logic [CNT_W-1:0] passed_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !ev_valid[c] || ev_taken[c]) passed_q <= '0;
      else if (|ev_taken && passed_q != '1) passed_q <= passed_q + 1'b1;
    end

    always_comb begin
      if (!init_q) begin
        a_wait : assert (passed_q <= CNT_W'(N - 1));
        c_wait_longest : cover (passed_q == CNT_W'(N - 1) && ev_taken[c]);
      end
    end
  end

endmodule
