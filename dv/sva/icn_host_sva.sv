// Stream and configuration port checker for icn_host

module icn_host_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       init_done,
    input logic       rx_valid,
    input logic       rx_first,
    input logic       rx_end,
    input logic       tx_valid,
    input logic       tx_ready,
    input logic [7:0] tx_data,
    input logic       tx_first,
    input logic       tx_last,
    input logic       tx_fcs_gen,
    input logic [3:0] tx_inport,
    input logic       cfg_req,
    input logic       cfg_ack,
    input logic       cfg_err,
    input logic       irq_host_rx,
    input logic       rx_ready_q,
    input logic       pop,
    input logic       port_down,
    input logic       ev_down
);

  // Requests outstanding on the configuration port
  logic [1:0] cfg_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_pending_q <= '0;
    else cfg_pending_q <= cfg_pending_q + 2'(cfg_req) - 2'(cfg_ack);
  end

  a_no_injection_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !rx_valid && !rx_end);

  a_end_after_byte :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end |-> !rx_valid);

  a_first_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_first |-> rx_valid);

  // frames to the host are never edited, so they always carry their FCS
  a_no_fcs_gen :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> !tx_fcs_gen);

  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_data
  ) && $stable(
      tx_first
  ) && $stable(
      tx_last
  ) && $stable(
      tx_inport
  ));

  a_ack_answers_req :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |-> cfg_pending_q != 0);

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req |-> cfg_pending_q == 0);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_err |-> cfg_ack);

  // Extraction buffer: one frame at a time, and a frame stays ready until software pops it or
  // the port goes down
  a_no_take_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_ready |-> !rx_ready_q);

  a_ready_on_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq_host_rx |-> rx_ready_q);

  a_ready_until_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ready_q && !pop && !port_down |=> rx_ready_q);

  // Port down: the ready frame is abandoned and counted, and a frame whose last byte is taken
  // while down never becomes ready
  a_down_abandons_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ready_q && !pop && port_down |=> !rx_ready_q && ev_down);

  a_down_last_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && tx_ready && tx_last && port_down |=> !rx_ready_q && !irq_host_rx);

endmodule

bind icn_host icn_host_sva u_icn_host_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .rx_valid   (rx_valid),
    .rx_first   (rx_first),
    .rx_end     (rx_end),
    .tx_valid   (tx_valid),
    .tx_ready   (tx_ready),
    .tx_data    (tx_data),
    .tx_first   (tx_first),
    .tx_last    (tx_last),
    .tx_fcs_gen (tx_fcs_gen),
    .tx_inport  (tx_inport),
    .cfg_req    (cfg_req),
    .cfg_ack    (cfg_ack),
    .cfg_err    (cfg_err),
    .irq_host_rx(irq_host_rx),
    .rx_ready_q (rx_ready_q),
    .pop        (pop),
    .port_down  (port_down),
    .ev_down    (ev_down)
);
