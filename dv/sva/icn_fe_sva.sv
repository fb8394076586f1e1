// Bound checker of the frame-end pipeline

module icn_fe_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [28:0] ev_valid,
    input logic [28:0] ev_ready,
    input logic        fi_req,
    input logic [10:0] fi_cell,
    input logic        fi_gnt,
    input logic        fi_rvalid,
    input logic        learn_valid,
    input logic        learn_ready,
    input logic [47:0] learn_mac,
    input logic [11:0] learn_vid,
    input logic [ 3:0] learn_port,
    input logic        adm_valid,
    input logic        adm_ready,
    input logic [14:0] adm_mask,
    input logic [ 2:0] adm_class,
    input logic [ 3:0] adm_cells,
    input logic [10:0] adm_len,
    input logic        adm_rvalid,
    input logic [14:0] adm_accept,
    input logic        enq_valid,
    input logic        enq_ready,
    input logic [10:0] enq_head,
    input logic [14:0] enq_mask,
    input logic        free_valid,
    input logic        free_ready,
    input logic [10:0] free_head,
    input logic [10:0] free_tail,
    input logic [ 3:0] free_cells,
    input logic        mib_valid,
    input logic        mib_ready,
    input logic [ 3:0] mib_port,
    input logic [ 5:0] mib_counter,
    input logic [15:0] mib_octets,
    input logic        fe_a_valid_q,
    input logic        fe_a_ok,
    input logic [ 3:0] fe_a_cells,
    input logic        fe_hq_in_ready,
    input logic        fe_d_wait_q,
    input logic [14:0] fe_d_rem_q,
    input logic        host_down,
    input logic [ 3:0] fe_h_count_q,
    input logic        fe_h_send
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshake rules
  a_ev_one :
  assert property ($onehot0(ev_ready) && ((ev_ready & ~ev_valid) == 29'd0));
  a_fi_hold :
  assert property (fi_req && !fi_gnt |=> fi_req && $stable(fi_cell));
  a_learn_hold :
  assert property (learn_valid && !learn_ready |=> learn_valid && $stable(
      {learn_mac, learn_vid, learn_port}
  ));
  a_adm_hold :
  assert property (adm_valid && !adm_ready |=> adm_valid && $stable(
      {adm_mask, adm_class, adm_cells, adm_len}
  ));
  a_enq_hold :
  assert property (enq_valid && !enq_ready |=> enq_valid && $stable({enq_head, enq_mask}));
  a_free_hold :
  assert property (free_valid && !free_ready |=> free_valid && $stable(
      {free_head, free_tail, free_cells}
  ));

  // Only a frame that holds cells is freed
  a_free_cells :
  assert property (free_valid |-> free_cells != 4'd0);
  a_mib_hold :
  assert property (mib_valid && !mib_ready |=> mib_valid && $stable(
      {mib_port, mib_counter, mib_octets}
  ));

  // A good frame always has cells, so its frame info can be read
  a_good_cells :
  assert property (fe_a_valid_q && fe_a_ok |-> fe_a_cells != 4'd0);

  // Admission: one open at a time, answered only while waiting, never wider than asked
  a_adm_answer :
  assert property (adm_rvalid |-> fe_d_wait_q);
  a_adm_single :
  assert property (adm_valid |-> !fe_d_wait_q);
  a_adm_subset :
  assert property (adm_rvalid |-> (adm_accept & ~fe_d_rem_q) == 15'd0);
  a_enq_subset :
  assert property (enq_valid |-> (enq_mask & ~fe_d_rem_q) == 15'd0);

  // The count of host port drops never fills
  a_host_room :
  assert property (host_down && !fe_h_send |-> fe_h_count_q != 4'hF);

  // Header answers never outrun their queue
  a_hdr_room :
  assert property (fi_rvalid |-> fe_hq_in_ready);

  // A writer that keeps its event sees at most 28 events of other writers taken before its own
  int ev_passed_q[29];
  logic [28:0] ev_taken_late;

  wire [28:0] ev_taken = ev_valid & ev_ready;

  for (genvar writer = 0; writer < 29; writer++) begin : g_writer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ev_passed_q[writer] <= 0;
      else if (!ev_valid[writer] || ev_taken[writer]) ev_passed_q[writer] <= 0;
      else if (ev_taken != 29'd0) ev_passed_q[writer] <= ev_passed_q[writer] + 1;
    end

    a_ev_wait :
    assert property (ev_valid[writer] && ev_passed_q[writer] == 28 && ev_taken != 29'd0 |->
        ev_taken[writer])
    else $error("writer %0d passed over %0d times", writer, ev_passed_q[writer] + 1);

    assign ev_taken_late[writer] = ev_taken[writer] && ev_passed_q[writer] != 0;
  end

  c_ev_taken_late :
  cover property (ev_taken_late != 29'd0);

endmodule

bind icn_fe icn_fe_sva u_fe_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ev_valid      (ev_valid),
    .ev_ready      (ev_ready),
    .fi_req        (fi_req),
    .fi_cell       (fi_cell),
    .fi_gnt        (fi_gnt),
    .fi_rvalid     (fi_rvalid),
    .learn_valid   (learn_valid),
    .learn_ready   (learn_ready),
    .learn_mac     (learn_mac),
    .learn_vid     (learn_vid),
    .learn_port    (learn_port),
    .adm_valid     (adm_valid),
    .adm_ready     (adm_ready),
    .adm_mask      (adm_mask),
    .adm_class     (adm_class),
    .adm_cells     (adm_cells),
    .adm_len       (adm_len),
    .adm_rvalid    (adm_rvalid),
    .adm_accept    (adm_accept),
    .enq_valid     (enq_valid),
    .enq_ready     (enq_ready),
    .enq_head      (enq_head),
    .enq_mask      (enq_mask),
    .free_valid    (free_valid),
    .free_ready    (free_ready),
    .free_head     (free_head),
    .free_tail     (free_tail),
    .free_cells    (free_cells),
    .mib_valid     (mib_valid),
    .mib_ready     (mib_ready),
    .mib_port      (mib_port),
    .mib_counter   (mib_counter),
    .mib_octets    (mib_octets),
    .fe_a_valid_q  (fe_a_valid_q),
    .fe_a_ok       (fe_a_ok),
    .fe_a_cells    (fe_a_q[40:37]),
    .fe_hq_in_ready(fe_hq_in_ready),
    .fe_d_wait_q   (fe_d_wait_q),
    .fe_d_rem_q    (fe_d_rem_q),
    .host_down     (host_down),
    .fe_h_count_q  (fe_h_count_q),
    .fe_h_send     (fe_h_send)
);
