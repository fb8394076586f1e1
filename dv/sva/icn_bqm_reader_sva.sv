// Egress reader checker

module icn_bqm_reader_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        sel_valid,
    input wire        sel_ready,
    input wire [ 2:0] sel_class,
    input wire        deq_valid,
    input wire [ 2:0] deq_class,
    input wire        deq_ready,
    input wire        deq_rvalid,
    input wire        fi_req,
    input wire [10:0] fi_cell,
    input wire        fi_gnt,
    input wire        fi_rvalid,
    input wire [10:0] fi_len,
    input wire        buf_req,
    input wire [14:0] buf_addr,
    input wire        buf_gnt,
    input wire        buf_rvalid,
    input wire        link_req,
    input wire [10:0] link_cell,
    input wire        link_gnt,
    input wire        link_rvalid,
    input wire        rel_valid,
    input wire        rel_ready,
    input wire [10:0] rel_head,
    input wire        tx_valid,
    input wire        tx_ready,
    input wire [ 7:0] tx_data,
    input wire        tx_first,
    input wire        tx_last,
    input wire        tx_fcs_gen,
    input wire [ 3:0] tx_inport,
    input wire [10:0] tx_len,
    input wire        deq_wait,
    input wire        fi_wait,
    input wire        link_wait,
    input wire        word_room,
    input wire        rt_push,
    input wire        rt_room,
    input wire        busy
);

  // Inputs from the buffer manager
  a_sel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid && !sel_ready |=> sel_valid && $stable(
      sel_class
  ));
  a_deq_answer :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rvalid |-> deq_wait);
  a_fi_answer :
  assert property (@(posedge clk) disable iff (!rst_n) fi_rvalid |-> fi_wait);
  a_fi_length :
  assert property (@(posedge clk) disable iff (!rst_n) fi_rvalid |-> fi_len >= 11'd64);
  a_link_answer :
  assert property (@(posedge clk) disable iff (!rst_n) link_rvalid |-> link_wait);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) buf_req && buf_gnt |-> ##4 buf_rvalid);
  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rvalid |-> $past(buf_req && buf_gnt, 4));

  // Prefetch limit
  a_word_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rvalid |-> word_room);

  // Requests hold until taken
  a_deq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_ready |=> deq_valid && $stable(
      deq_class
  ));
  a_fi_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fi_req && !fi_gnt |=> fi_req && $stable(
      fi_cell
  ));
  a_buf_hold :
  assert property (@(posedge clk) disable iff (!rst_n) buf_req && !buf_gnt |=> buf_req && $stable(
      buf_addr
  ));
  a_link_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_req && !link_gnt |=> link_req && $stable(
      link_cell
  ));
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel_head
  ));
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_data
  ) && $stable(
      tx_first
  ) && $stable(
      tx_last
  ) && $stable(
      tx_fcs_gen
  ) && $stable(
      tx_inport
  ) && $stable(
      tx_len
  ));

  // Transmit framing
  reg tx_in_frame_q;
  reg tx_fcs_gen_q;
  reg [3:0] tx_inport_q;
  reg [10:0] tx_len_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_in_frame_q <= 1'b0;
      tx_fcs_gen_q  <= 1'b0;
      tx_inport_q   <= 4'd0;
      tx_len_q      <= 11'd0;
    end else if (tx_valid && tx_ready) begin
      tx_in_frame_q <= !tx_last;
      tx_fcs_gen_q  <= tx_fcs_gen;
      tx_inport_q   <= tx_inport;
      tx_len_q      <= tx_len;
    end
  end

  a_tx_first :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> (tx_first == !tx_in_frame_q));
  a_tx_frame_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_in_frame_q |-> (tx_fcs_gen == tx_fcs_gen_q) && (tx_inport == tx_inport_q)
      && (tx_len == tx_len_q));

  // the wire length holds from the first byte to the end of the frame, gaps included
  a_tx_len_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_in_frame_q |-> (tx_len == $past(tx_len)));

  // the wire length is a legal frame length, up to 1,522 bytes with a VLAN tag and an R-TAG
  // inserted on top
  a_tx_len_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> (tx_len >= 11'd64) && (tx_len <= 11'd1532));

  // The R-TAG setting queue holds two frames and has no back-pressure. The editor takes a frame
  // only after the previous one has left it, so a push never finds the queue full.
  a_rtag_room :
  assert property (@(posedge clk) disable iff (!rst_n) rt_push |-> rt_room);

  // The scheduler keeps a class off the other path while this reader is busy, so busy must cover
  // a frame from the cycle after its take to its last byte.
  a_busy_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid && sel_ready |=> busy);
  a_busy_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid || tx_in_frame_q |-> busy);

endmodule

bind icn_bqm_reader icn_bqm_reader_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .sel_valid  (sel_valid),
    .sel_ready  (sel_ready),
    .sel_class  (sel_class),
    .deq_valid  (deq_valid),
    .deq_class  (deq_class),
    .deq_ready  (deq_ready),
    .deq_rvalid (deq_rvalid),
    .fi_req     (fi_req),
    .fi_cell    (fi_cell),
    .fi_gnt     (fi_gnt),
    .fi_rvalid  (fi_rvalid),
    .fi_len     (fi_len),
    .buf_req    (buf_req),
    .buf_addr   (buf_addr),
    .buf_gnt    (buf_gnt),
    .buf_rvalid (buf_rvalid),
    .link_req   (link_req),
    .link_cell  (link_cell),
    .link_gnt   (link_gnt),
    .link_rvalid(link_rvalid),
    .rel_valid  (rel_valid),
    .rel_ready  (rel_ready),
    .rel_head   (rel_head),
    .tx_valid   (tx_valid),
    .tx_ready   (tx_ready),
    .tx_data    (tx_data),
    .tx_first   (tx_first),
    .tx_last    (tx_last),
    .tx_fcs_gen (tx_fcs_gen),
    .tx_inport  (tx_inport),
    .tx_len     (tx_len),
    .deq_wait   (rd_state_q == ST_DEQ_WAIT),
    .fi_wait    (rd_state_q == ST_FI_WAIT),
    .link_wait  (rd_link_wait_q),
    .word_room  (rd_word_count != 2'd2),
    .rt_push    (rd_frame_valid && rd_frame_ready),
    .rt_room    (rd_rt_room),
    .busy       (busy)
);

// Test plan cover points
module icn_egress_editor_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       frame_done,
    input logic [2:0] mode
);
  c_edit_insert :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && mode == 3'd1);
  c_edit_remove :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && mode == 3'd2);
  c_edit_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && mode == 3'd3);
endmodule

bind icn_egress_editor icn_egress_editor_cover u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .frame_done(ed_frame_done),
    .mode      (ed_mode_q)
);
