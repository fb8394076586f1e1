// Event port and configuration port checker for icn_mib

module icn_mib_sva #(
    parameter NUM_SRC = 18
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic [   NUM_SRC-1:0] ev_valid,
    input logic [   NUM_SRC-1:0] ev_ready,
    input logic [ 4*NUM_SRC-1:0] ev_port,
    input logic [ 6*NUM_SRC-1:0] ev_counter,
    input logic [16*NUM_SRC-1:0] ev_octets,
    input logic                  cfg_req,
    input logic                  cfg_ack,
    input logic                  cfg_err,
    input logic [           2:0] queue_count
);

  // Request outstanding on the configuration port
  logic cfg_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_pending_q <= 1'b0;
    else if (cfg_req) cfg_pending_q <= 1'b1;
    else if (cfg_ack) cfg_pending_q <= 1'b0;
  end

  genvar i;
  generate
    for (i = 0; i < NUM_SRC; i = i + 1) begin : g_src
      // sources hold their event until it is taken
      a_event_held :
      assert property (@(posedge clk) disable iff (!rst_n)
        ev_valid[i] && !ev_ready[i] |=> ev_valid[i] &&
          $stable(
          ev_port[4*i+:4]
      ) && $stable(
          ev_counter[6*i+:6]
      ) && $stable(
          ev_octets[16*i+:16]
      ));
    end
  endgenerate

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ev_ready & ev_valid));

  a_no_event_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> (ev_ready == '0));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd4);

  a_ack_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |-> cfg_pending_q && !cfg_req);

  a_req_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req |-> !cfg_pending_q);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_err |-> cfg_ack);

  // a software read takes priority over events, so its latency is fixed, and a refused access
  // is answered a cycle sooner
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req && init_done |-> ##[2:3] cfg_ack);

endmodule

bind icn_mib icn_mib_sva #(
    .NUM_SRC(NUM_SRC)
) u_icn_mib_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .ev_valid   (ev_valid),
    .ev_ready   (ev_ready),
    .ev_port    (ev_port),
    .ev_counter (ev_counter),
    .ev_octets  (ev_octets),
    .cfg_req    (cfg_req),
    .cfg_ack    (cfg_ack),
    .cfg_err    (cfg_err),
    .queue_count(queue_count)
);

// Test plan cover points
module icn_mib_cover #(
    parameter int ROW_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cfg_issue,
    input logic [        3:0] cfg_port,
    input logic [        5:0] cfg_word,
    input logic [  ROW_W-1:0] cfg_row,
    input logic               queue_valid,
    input logic [        3:0] queue_port,
    input logic [        5:0] queue_counter,
    input logic [        3:0] s1_active,
    input logic [4*ROW_W-1:0] s1_row,
    input logic [        3:0] s2_active,
    input logic [4*ROW_W-1:0] s2_row
);
  // The read's bank holds an update of the same row, or the queue head is the same counter
  wire [1:0] bank = cfg_word[1:0];
  wire in_flight = (s1_active[bank] && s1_row[ROW_W*bank+:ROW_W] == cfg_row) ||
      (s2_active[bank] && s2_row[ROW_W*bank+:ROW_W] == cfg_row);
  wire waiting = queue_valid && queue_port == cfg_port && queue_counter == cfg_word;

  c_mib_read_with_increment :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_issue && (in_flight || waiting));
endmodule

bind icn_mib icn_mib_cover #(
    .ROW_W(ROW_W)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_issue    (cfg_issue),
    .cfg_port     (cfg_port_q),
    .cfg_word     (cfg_word_q),
    .cfg_row      (cfg_row),
    .queue_valid  (queue_rd_valid),
    .queue_port   (s0_port),
    .queue_counter(s0_counter),
    .s1_active    (s1_active_q),
    .s1_row       (s1_row_q),
    .s2_active    (s2_active_q),
    .s2_row       (s2_row_q)
);
