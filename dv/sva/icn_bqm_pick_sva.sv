// Checkers for icn_bqm_pick, bound to every instance

// The wait checker is also bound to the picks built on icn_bqm_rr: the buffer's fast and slow
// groups and the release and dequeue picks of the queue manager.
module icn_bqm_pick_wait_sva #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic [N-1:0] gnt
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A client that keeps its request sees at most N - 1 grants to other clients before its own
  int passed_q[N];

  for (genvar client = 0; client < N; client++) begin : g_client
    wire [N-1:0] others = gnt & ~(N'(1) << client);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) passed_q[client] <= 0;
      else if (!req[client] || gnt[client]) passed_q[client] <= 0;
      else if (others != '0) passed_q[client] <= passed_q[client] + 1;
    end

    a_bounded_wait :
    assert property (req[client] && passed_q[client] == N - 1 |-> others == '0)
    else $error("client %0d passed over %0d times", client, N);

    c_pick_passed_over :
    cover property (req[client] && passed_q[client] == N - 1 && gnt[client]);
  end

endmodule

module icn_bqm_pick_sva #(
    parameter int N      = 4,
    parameter int CYCLES = N + 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input logic         hold,
    input logic [N-1:0] req,
    input logic [N-1:0] gnt,
    input logic [N-1:0] pick_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire open = enable && !hold;

  // Grant rules
  a_pick_onehot :
  assert property ($onehot0(pick_q) && $onehot0(gnt));
  a_pick_granted_requests :
  assert property ((gnt & ~req) == '0);
  a_pick_open :
  assert property (gnt != '0 |-> open);

  // A waiting client is granted within CYCLES open cycles, its grant included, as long as no
  // client withdraws a request that was not granted. A withdrawn pick gives no grant, so
  // requests that come and go can hold the pick away from a waiting client for ever.
  int waited_q[N];
  logic [N-1:0] req_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_waiting_q <= '0;
    else req_waiting_q <= req & ~gnt;
  end

  wire withdrawn = |(req_waiting_q & ~req);

  for (genvar client = 0; client < N; client++) begin : g_client
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waited_q[client] <= 0;
      else if (!req[client] || gnt[client] || withdrawn) waited_q[client] <= 0;
      else if (open) waited_q[client] <= waited_q[client] + 1;
    end

    a_wait_open :
    assert property (req[client] && open && !withdrawn && waited_q[client] == CYCLES - 1 |->
        gnt[client])
    else $error("client %0d not granted in %0d open cycles", client, CYCLES);

    a_every_other :
    assert property (gnt[client] |=> !gnt[client]);

    c_pick_open_wait :
    cover property (req[client] && waited_q[client] == CYCLES - 1 && gnt[client]);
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

bind icn_bqm_pick icn_bqm_pick_sva #(
    .N(N)
) u_pick_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .enable(enable),
    .hold  (hold),
    .req   (req),
    .gnt   (gnt),
    .pick_q(pick_q)
);
