// Ingress writer checker

module icn_bqm_writer_sva (
    input wire        clk,
    input wire        rst_n,
    input wire        rx_valid,
    input wire        rx_first,
    input wire        rx_end,
    input wire        buf_req,
    input wire [14:0] buf_addr,
    input wire [63:0] buf_wdata,
    input wire        buf_gnt,
    input wire        alloc_req,
    input wire        alloc_gnt,
    input wire        link_wr_req,
    input wire [10:0] link_wr_cell,
    input wire [10:0] link_wr_next,
    input wire        link_wr_gnt,
    input wire        post_valid,
    input wire        post_ready,
    input wire [10:0] post_cell,
    input wire [14:0] post_dir_mask,
    input wire [ 2:0] post_dir_class,
    input wire        ev_valid,
    input wire        ev_ready,
    input wire [10:0] ev_head,
    input wire [10:0] ev_tail,
    input wire [10:0] ev_len,
    input wire [ 3:0] ev_cells,
    input wire [ 4:0] ev_status,
    input wire [47:0] ev_sa,
    input wire        frame_end,
    input wire        slot_full,
    input wire        stage_overflow,
    input wire        post_push,
    input wire        post_full,
    input wire        post_pop,
    input wire        link_new,
    input wire        link_pend,
    input wire        active,
    input wire        in_first,
    input wire        slot_free,
    input wire        slot_at_wptr
);

  // Receive stream contract
  a_first_with_byte :
  assert property (@(posedge clk) disable iff (!rst_n) rx_first |-> rx_valid);
  a_end_without_byte :
  assert property (@(posedge clk) disable iff (!rst_n) rx_end |-> !rx_valid);
  a_first_outside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> !active);

  // Capacity
  a_no_third_event :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> !slot_full);
  a_no_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !stage_overflow);
  a_no_third_post :
  assert property (@(posedge clk) disable iff (!rst_n) post_push |-> !post_full || post_pop);
  a_one_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_new |-> !link_pend || link_wr_gnt);

  // Requests hold until taken
  a_buf_hold :
  assert property (@(posedge clk) disable iff (!rst_n) buf_req && !buf_gnt |=> buf_req && $stable(
      buf_addr
  ) && $stable(
      buf_wdata
  ));
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req && !alloc_gnt |=> alloc_req);
  a_link_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_wr_req && !link_wr_gnt |=> link_wr_req && $stable(
      link_wr_cell
  ) && $stable(
      link_wr_next
  ));
  a_post_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !post_ready |=> post_valid && $stable(
      post_cell
  ) && $stable(
      post_dir_mask
  ) && $stable(
      post_dir_class
  ));
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_valid && !ev_ready |=> ev_valid && $stable(
      ev_head
  ) && $stable(
      ev_tail
  ) && $stable(
      ev_len
  ) && $stable(
      ev_cells
  ) && $stable(
      ev_status
  ) && $stable(
      ev_sa
  ));

  // A free slot is shown only while no frame is under way and the next push has room
  a_slot_free_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free |-> !slot_at_wptr && !active && !in_first);

  // A frame without cells is always a drop
  a_no_cell_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid && (ev_cells == 4'd0) |->
      (ev_status != 5'd0));

endmodule

bind icn_bqm_writer icn_bqm_writer_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_valid      (rx_valid),
    .rx_first      (rx_first),
    .rx_end        (rx_end),
    .buf_req       (buf_req),
    .buf_addr      (buf_addr),
    .buf_wdata     (buf_wdata),
    .buf_gnt       (buf_gnt),
    .alloc_req     (alloc_req),
    .alloc_gnt     (alloc_gnt),
    .link_wr_req   (link_wr_req),
    .link_wr_cell  (link_wr_cell),
    .link_wr_next  (link_wr_next),
    .link_wr_gnt   (link_wr_gnt),
    .post_valid    (post_valid),
    .post_ready    (post_ready),
    .post_cell     (post_cell),
    .post_dir_mask (post_dir_mask),
    .post_dir_class(post_dir_class),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .ev_head       (ev_head),
    .ev_tail       (ev_tail),
    .ev_len        (ev_len),
    .ev_cells      (ev_cells),
    .ev_status     (ev_status),
    .ev_sa         (ev_sa),
    .frame_end     (wr_frame_end),
    .slot_full     (wr_slot_full),
    .stage_overflow(wr_overflow),
    .post_push     (wr_post_push),
    .post_full     (wr_post_valid_q[wr_post_wptr_q]),
    .post_pop      (wr_post_pop),
    .link_new      (wr_link),
    .link_pend     (wr_link_pend_q),
    .active        (wr_active_q),
    .in_first      (wr_in_first_q),
    .slot_free     (ev_slot_free),
    .slot_at_wptr  (wr_slot_valid_q[wr_slot_wptr_q])
);

// Test plan cover points
module icn_bqm_writer_cover (
    input logic clk,
    input logic rst_n,
    input logic frame_end,
    input logic done_hit,
    input logic starve,
    input logic in_first
);
  c_writer_done_at_end :
  cover property (@(posedge clk) disable iff (!rst_n) frame_end && done_hit);
  c_writer_dry_first :
  cover property (@(posedge clk) disable iff (!rst_n) starve && in_first);
  c_writer_dry_mid :
  cover property (@(posedge clk) disable iff (!rst_n) starve && !in_first);
endmodule

bind icn_bqm_writer icn_bqm_writer_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .frame_end(wr_frame_end),
    .done_hit (wr_done_hit),
    .starve   (wr_starve),
    .in_first (wr_in_first_q)
);
