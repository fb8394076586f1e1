// Checker for icn_bqm, bound to every instance

module icn_bqm_sva #(
    parameter int BUF_CELLS = 1536,
    parameter int NUM_DESC  = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // buffer
    input logic [     14:0] wr_buf_req,
    input logic [     14:0] wr_buf_gnt,
    input logic [     14:0] rd_buf_req,
    input logic [15*15-1:0] rd_buf_addr,
    input logic [     14:0] rd_buf_gnt,
    input logic [     14:0] rd_buf_rvalid,
    input logic             hdr_buf_req,
    input logic [     14:0] hdr_buf_addr,
    input logic             hdr_buf_gnt,
    input logic             hdr_buf_rvalid,

    // allocator
    input logic [14:0] alloc_gnt,
    input logic [10:0] alloc_cell,
    input logic [10:0] fl_tail,
    input logic [11:0] fl_free,
    input logic        link_acc_valid,
    input logic        link_acc_write,
    input logic [10:0] link_acc_addr,
    input logic [10:0] link_acc_wdata,
    input logic        link_walk,
    input logic        splice_valid,
    input logic [10:0] splice_head,
    input logic [10:0] splice_tail,
    input logic [ 3:0] splice_cells,

    // queue manager
    input logic              s2_rel,
    input logic [       3:0] refs_now,
    input logic              s3_valid,
    input logic [       2:0] s3_op,
    input logic              s3_write,
    input logic [       6:0] s3_queue,
    input logic              s1_valid,
    input logic              s2_valid,
    input logic              dnext_en,
    input logic              dnext_we,
    input logic [      10:0] dnext_addr,
    input logic [      10:0] dnext_wdata,
    input logic              ddata_en,
    input logic              ddata_we,
    input logic [      10:0] ddata_addr,
    input logic [      14:0] ddata_wdata,
    input logic [      10:0] q_head       [120],
    input logic [      10:0] q_tail       [120],
    input logic [120*12-1:0] q_frames,
    input logic [120*12-1:0] q_cells,
    input logic [     119:0] q_nonempty,
    input logic [      11:0] desc_free,
    input logic              frel_push,
    input logic              frel_wr_ready,
    input logic              fmib_wr_ready,

    // handshakes
    input logic        enq_valid,
    input logic        enq_ready,
    input logic [14:0] enq_mask,
    input logic        adm_rvalid,
    input logic [14:0] adm_accept,
    input logic [14:0] adm_nodesc,
    input logic [14:0] adm_mask_held,
    input logic [14:0] deq_rvalid,
    input logic [14:0] link_rd_rvalid,
    input logic [14:0] rd_fi_rvalid,
    input logic        fe_fi_rvalid
);

  localparam int NQ = 120;

  // Buffer grants and fixed read latency
  buf_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hdr_buf_gnt, wr_buf_gnt, rd_buf_gnt}
  ));

  buf_no_grant_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !hdr_buf_gnt && (wr_buf_gnt == '0) && (rd_buf_gnt == '0)
      && (alloc_gnt == '0));

  buf_hdr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_buf_gnt |-> ##3 hdr_buf_rvalid);

  buf_hdr_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_buf_rvalid |-> $past(hdr_buf_gnt, 3));

  buf_hdr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_buf_req && !hdr_buf_gnt |=> hdr_buf_req && $stable(
      hdr_buf_addr
  ));

  buf_rvalid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({hdr_buf_rvalid, rd_buf_rvalid}));

  for (genvar p = 0; p < 15; p++) begin : g_port
    buf_rd_latency :
    assert property (@(posedge clk) disable iff (!rst_n) rd_buf_gnt[p] |-> ##3 rd_buf_rvalid[p]);

    buf_rd_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n) rd_buf_rvalid[p] |-> $past(
        rd_buf_gnt[p], 3
    ));

    buf_rd_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_buf_req[p] && !rd_buf_gnt[p] |=> rd_buf_req[p] && $stable(
        rd_buf_addr[15*p+:15]
    ));

    buf_wr_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_buf_req[p] && !wr_buf_gnt[p] |=> wr_buf_req[p]);
  end

  // Responses are one-hot
  resp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      deq_rvalid
  ) && $onehot0(
      link_rd_rvalid
  ) && $onehot0(
      {fe_fi_rvalid, rd_fi_rvalid}
  ) && $onehot0(
      alloc_gnt
  ));

  // Admission answers and the enqueue that follows
  adm_answer_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_rvalid |-> ((adm_accept & ~adm_mask_held) == '0) && ((adm_nodesc & ~adm_mask_held) == '0)
      && ((adm_accept & adm_nodesc) == '0));

  enq_within_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && enq_ready |-> ((enq_mask & ~adm_accept) == '0));

  // Flush FIFOs never overflow
  flush_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) frel_push |-> frel_wr_ready && fmib_wr_ready);

  // Reference counts never go below zero
  refs_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) s2_rel |-> refs_now != 4'd0);

  // Shadow of the cells: free set, link RAM and free count
  bit cell_free    [BUF_CELLS];
  int shadow_link  [     2048];
  int shadow_free;
  bit shadow_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_ready = 0;
      shadow_free  = 0;
    end else begin
      if (shadow_ready) begin
        assert (int'(fl_free) == shadow_free - 1)
        else $error("FREE_CELLS %0d, shadow free list holds %0d cells", fl_free, shadow_free);
      end
      if (!link_walk && !shadow_ready) begin
        for (int c = 0; c < BUF_CELLS; c++) cell_free[c] = 1;
        shadow_free  = BUF_CELLS;
        shadow_ready = 1;
      end

      if (shadow_ready && (alloc_gnt != '0)) begin
        assert (cell_free[alloc_cell])
        else $error("cell %0d allocated while in use", alloc_cell);
        assert (alloc_cell != fl_tail)
        else $error("free list tail %0d handed out", alloc_cell);
        cell_free[alloc_cell] = 0;
        shadow_free--;
      end

      if (shadow_ready && splice_valid) begin
        int cur;
        cur = splice_head;
        for (int k = 0; k < splice_cells; k++) begin
          assert (!cell_free[cur])
          else $error("cell %0d freed twice", cur);
          cell_free[cur] = 1;
          shadow_free++;
          if (k + 1 < splice_cells) cur = shadow_link[cur];
        end
        assert (cur == splice_tail)
        else
          $error(
              "splice of %0d cells from %0d ends at %0d, not at tail %0d",
              splice_cells,
              splice_head,
              cur,
              splice_tail
          );
      end

      if (link_acc_valid && link_acc_write) shadow_link[link_acc_addr] = link_acc_wdata;
    end
  end

  // Shadow of the descriptor RAMs and queue walks
  int shadow_dnext [2048];
  int shadow_dcells[2048];
  bit walk_pending;
  int walk_queue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pending = 0;
    end else begin
      if (walk_pending) begin
        int frames, cells, desc, sum;
        frames = q_frames[12*walk_queue+:12];
        cells = q_cells[12*walk_queue+:12];
        desc = q_head[walk_queue];
        sum = 0;
        assert (q_nonempty[walk_queue] == (frames != 0))
        else $error("queue %0d nonempty flag wrong", walk_queue);
        if (frames != 0) begin
          for (int k = 0; k < frames; k++) begin
            sum += shadow_dcells[desc];
            if (k + 1 < frames) desc = shadow_dnext[desc];
          end
          assert (desc == int'(q_tail[walk_queue]))
          else $error("queue %0d: %0d frames do not end at its tail", walk_queue, frames);
        end
        assert (sum == cells)
        else
          $error("queue %0d holds %0d cells by count and %0d by its list", walk_queue, cells, sum);
      end
      walk_pending = s3_valid && s3_write;
      walk_queue   = s3_queue;

      if (dnext_en && dnext_we) shadow_dnext[dnext_addr] = dnext_wdata;
      if (ddata_en && ddata_we) shadow_dcells[ddata_addr] = ddata_wdata[14:11];
    end
  end

  // Descriptors are either free or in a queue while the pipeline is idle
  int queued_frames;
  always_comb begin
    queued_frames = 0;
    for (int q = 0; q < NQ; q++) queued_frames += q_frames[12*q+:12];
  end

  desc_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !s1_valid && !s2_valid && !s3_valid |-> queued_frames + desc_free == NUM_DESC);

endmodule

bind icn_bqm icn_bqm_sva #(
    .BUF_CELLS(BUF_CELLS),
    .NUM_DESC (NUM_DESC)
) u_icn_bqm_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .wr_buf_req    (wr_buf_req),
    .wr_buf_gnt    (wr_buf_gnt),
    .rd_buf_req    (rd_buf_req),
    .rd_buf_addr   (rd_buf_addr),
    .rd_buf_gnt    (rd_buf_gnt),
    .rd_buf_rvalid (rd_buf_rvalid),
    .hdr_buf_req   (hdr_buf_req),
    .hdr_buf_addr  (hdr_buf_addr),
    .hdr_buf_gnt   (hdr_buf_gnt),
    .hdr_buf_rvalid(hdr_buf_rvalid),
    .alloc_gnt     (alloc_gnt),
    .alloc_cell    (alloc_cell),
    .fl_tail       (u_alloc.fl_tail_q),
    .fl_free       (u_alloc.fl_free_q),
    .link_acc_valid(u_alloc.acc_valid_q),
    .link_acc_write(u_alloc.acc_write_q),
    .link_acc_addr (u_alloc.acc_addr_q),
    .link_acc_wdata(u_alloc.acc_wdata_q),
    .link_walk     (u_alloc.walk_active_q),
    .splice_valid  (u_alloc.splice_valid),
    .splice_head   (u_alloc.splice_head),
    .splice_tail   (u_alloc.splice_tail),
    .splice_cells  (u_alloc.splice_cells),
    .s2_rel        (u_qm.s2_rel),
    .refs_now      (u_qm.refs_now),
    .s3_valid      (u_qm.s3_valid_q),
    .s3_op         (u_qm.s3_op_q),
    .s3_write      (u_qm.s3_enq || u_qm.s3_deq_hit),
    .s3_queue      (u_qm.s3_queue_q),
    .s1_valid      (u_qm.s1_valid_q),
    .s2_valid      (u_qm.s2_valid_q),
    .dnext_en      (u_qm.u_desc_next_ram.en),
    .dnext_we      (u_qm.u_desc_next_ram.we),
    .dnext_addr    (u_qm.u_desc_next_ram.addr),
    .dnext_wdata   (u_qm.u_desc_next_ram.wdata),
    .ddata_en      (u_qm.u_desc_data_ram.en),
    .ddata_we      (u_qm.u_desc_data_ram.we),
    .ddata_addr    (u_qm.u_desc_data_ram.addr),
    .ddata_wdata   (u_qm.u_desc_data_ram.wdata),
    .q_head        (u_qm.q_head_q),
    .q_tail        (u_qm.q_tail_q),
    .q_frames      (u_qm.q_frames),
    .q_cells       (u_qm.q_cells),
    .q_nonempty    (q_nonempty),
    .desc_free     (u_desc.free_q),
    .frel_push     (u_qm.s3_flush_hit),
    .frel_wr_ready (u_qm.frel_wr_ready),
    .fmib_wr_ready (u_qm.fmib_wr_ready),
    .enq_valid     (enq_valid),
    .enq_ready     (enq_ready),
    .enq_mask      (enq_mask),
    .adm_rvalid    (adm_rvalid),
    .adm_accept    (adm_accept),
    .adm_nodesc    (adm_nodesc),
    .adm_mask_held (u_admit.a1_mask_q),
    .deq_rvalid    (deq_rvalid),
    .link_rd_rvalid(link_rd_rvalid),
    .rd_fi_rvalid  (rd_fi_rvalid),
    .fe_fi_rvalid  (fe_fi_rvalid)
);
