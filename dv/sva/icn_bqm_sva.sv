// Checker for icn_bqm, bound to every instance

module icn_bqm_sva #(
    parameter int BUF_CELLS = 1536,
    parameter int NUM_DESC  = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // buffer
    input logic [     28:0] wr_buf_req,
    input logic [     28:0] wr_buf_gnt,
    input logic [     28:0] rd_buf_req,
    input logic [29*15-1:0] rd_buf_addr,
    input logic [     28:0] rd_buf_gnt,
    input logic [     28:0] rd_buf_rvalid,
    input logic             hdr_buf_req,
    input logic [     14:0] hdr_buf_addr,
    input logic             hdr_buf_gnt,
    input logic             hdr_buf_rvalid,

    // allocator
    input logic [28:0] alloc_gnt,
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
    input logic              depth_wr,
    input logic [       6:0] depth_queue,
    input logic              pipe_busy,
    input logic [       2:0] stage_on_queue,
    input logic [   3*7-1:0] stage_queue,
    input logic              dnext_en,
    input logic              dnext_we,
    input logic [      10:0] dnext_addr,
    input logic [      21:0] dnext_wdata,
    input logic              ddata_en,
    input logic              ddata_we,
    input logic [      10:0] ddata_addr,
    input logic [      14:0] ddata_wdata,
    input logic [      10:0] q_head          [120],
    input logic [      10:0] q_tail          [120],
    input logic [120*12-1:0] q_frames,
    input logic [120*12-1:0] q_cells,
    input logic [     119:0] q_nonempty,
    input logic [120*11-1:0] q_head_len,
    input logic [     119:0] q_head_valid,
    input logic              head_clear,
    input logic [       6:0] head_clear_queue,
    input logic [      11:0] desc_free,
    input logic              frel_push,
    input logic              frel_wr_ready,
    input logic              fmib_wr_ready,

    // handshakes
    input logic        enq_valid,
    input logic        enq_ready,
    input logic [10:0] enq_head,
    input logic [10:0] enq_len,
    input logic [14:0] enq_mask,
    input logic        adm_rvalid,
    input logic [14:0] adm_accept,
    input logic [14:0] adm_nodesc,
    input logic [14:0] adm_maxsdu,
    input logic [14:0] adm_mask_held,
    input logic        adm_valid,
    input logic        adm_ready,
    input logic        free_valid,
    input logic        free_ready,
    input logic [28:0] deq_valid,
    input logic [28:0] deq_ready,
    input logic [28:0] rel_valid,
    input logic [28:0] rel_ready,
    input logic [28:0] deq_rvalid,
    input logic [28:0] link_rd_rvalid,
    input logic [28:0] rd_fi_rvalid,
    input logic        fe_fi_rvalid
);

  localparam int NQ = 120;
  localparam int NC = 29;

  // Sizes: whole banks of 128 cells up to the 2,048 that a cell number can name, and a power of
  // two of descriptors up to the 2,048 that a descriptor number can name
  initial
    size_legal :
    assert (BUF_CELLS >= 256 && BUF_CELLS <= 2048 && BUF_CELLS % 128 == 0 && NUM_DESC >= 256 &&
            NUM_DESC <= 2048 && (NUM_DESC & (NUM_DESC - 1)) == 0)
    else $fatal(1, "BUF_CELLS %0d or NUM_DESC %0d out of range", BUF_CELLS, NUM_DESC);

  // client groups of the buffer arbiter: express trunk and host clients, preemptable trunk ones
  function automatic bit fast_client(int c);
    return (c >= 12 && c <= 14) || c >= 27;
  endfunction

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
  assert property (@(posedge clk) disable iff (!rst_n) hdr_buf_gnt |-> ##4 hdr_buf_rvalid);

  buf_hdr_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_buf_rvalid |-> $past(hdr_buf_gnt, 4));

  buf_hdr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_buf_req && !hdr_buf_gnt |=> hdr_buf_req && $stable(
      hdr_buf_addr
  ));

  buf_rvalid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({hdr_buf_rvalid, rd_buf_rvalid}));

  for (genvar p = 0; p < NC; p++) begin : g_port
    buf_rd_latency :
    assert property (@(posedge clk) disable iff (!rst_n) rd_buf_gnt[p] |-> ##4 rd_buf_rvalid[p]);

    buf_rd_no_stray :
    assert property (@(posedge clk) disable iff (!rst_n) rd_buf_rvalid[p] |-> $past(
        rd_buf_gnt[p], 4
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

  // Grant delays. The groups take turns in the order header, fast, slow, fast, so a trunk or host
  // client (ten in round robin) waits at most 2 * 10 cycles and a spur client (48 in round robin)
  // at most 4 * 48.
  localparam int FAST_WAIT_MAX = 20;
  localparam int SLOW_WAIT_MAX = 192;

  int buf_wr_wait[NC];
  int buf_rd_wait[NC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !init_done) begin
      for (int p = 0; p < NC; p++) begin
        buf_wr_wait[p] = 0;
        buf_rd_wait[p] = 0;
      end
    end else begin
      for (int p = 0; p < NC; p++) begin
        buf_wr_wait[p] = (wr_buf_req[p] && !wr_buf_gnt[p]) ? buf_wr_wait[p] + 1 : 0;
        buf_rd_wait[p] = (rd_buf_req[p] && !rd_buf_gnt[p]) ? buf_rd_wait[p] + 1 : 0;
        assert (buf_wr_wait[p] <= (fast_client(p) ? FAST_WAIT_MAX : SLOW_WAIT_MAX))
        else $error("buffer writer %0d waited %0d cycles", p, buf_wr_wait[p]);
        assert (buf_rd_wait[p] <= (fast_client(p) ? FAST_WAIT_MAX : SLOW_WAIT_MAX))
        else $error("buffer reader %0d waited %0d cycles", p, buf_rd_wait[p]);
      end
    end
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
      && ((adm_maxsdu & ~adm_mask_held) == '0) && ((adm_accept & adm_nodesc) == '0)
      && ((adm_maxsdu & (adm_accept | adm_nodesc)) == '0));

  enq_within_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && enq_ready |-> ((enq_mask & ~adm_accept) == '0));

  // No request to the queue manager waits for ever. Releases go first and each reader holds at
  // most one, so every wait here is bounded well below the limit.
  localparam int LIVE_MAX = 2000;

  int adm_wait, enq_wait, free_wait;
  int deq_wait[NC];
  int rel_wait[NC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_wait  = 0;
      enq_wait  = 0;
      free_wait = 0;
      for (int p = 0; p < NC; p++) begin
        deq_wait[p] = 0;
        rel_wait[p] = 0;
      end
    end else begin
      adm_wait  = (adm_valid && !adm_ready) ? adm_wait + 1 : 0;
      enq_wait  = (enq_valid && !enq_ready) ? enq_wait + 1 : 0;
      free_wait = (free_valid && !free_ready) ? free_wait + 1 : 0;
      assert (adm_wait < LIVE_MAX && enq_wait < LIVE_MAX && free_wait < LIVE_MAX)
      else
        $error(
            "frame-end request stuck: admission %0d, enqueue %0d, free %0d cycles",
            adm_wait,
            enq_wait,
            free_wait
        );
      for (int p = 0; p < NC; p++) begin
        deq_wait[p] = (deq_valid[p] && !deq_ready[p]) ? deq_wait[p] + 1 : 0;
        rel_wait[p] = (rel_valid[p] && !rel_ready[p]) ? rel_wait[p] + 1 : 0;
        assert (deq_wait[p] < LIVE_MAX && rel_wait[p] < LIVE_MAX)
        else
          $error(
              "reader %0d request stuck: dequeue %0d, release %0d cycles",
              p,
              deq_wait[p],
              rel_wait[p]
          );
      end
    end
  end

  // Two operations on one queue are never in S1 to S3 together
  for (genvar a = 0; a < 3; a++) begin : g_stage_a
    for (genvar b = a + 1; b < 3; b++) begin : g_stage_b
      qm_interlock :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(stage_on_queue[a] && stage_on_queue[b] && (stage_queue[7*a+:7] == stage_queue[7*b+:7])));
    end
  end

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

  // Shadow of the descriptor RAMs and queue walks. The head length of a queue is checked against
  // the length each frame was enqueued with, found through the descriptor's head cell.
  int shadow_dnext [2048];
  int shadow_dcells[2048];
  int shadow_dcell [2048];
  int shadow_flen  [2048];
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
        assert (q_head_valid[walk_queue] == (frames != 0))
        else $error("queue %0d head length valid is wrong after its update", walk_queue);
        if (frames != 0) begin
          assert (int'(q_head_len[11*walk_queue+:11]) ==
                  shadow_flen[shadow_dcell[q_head[walk_queue]]])
          else
            $error(
                "queue %0d head length %0d, its head frame was enqueued with %0d",
                walk_queue,
                q_head_len[11*walk_queue+:11],
                shadow_flen[shadow_dcell[q_head[walk_queue]]]
            );
        end
      end
      walk_pending = depth_wr;
      walk_queue   = depth_queue;

      if (dnext_en && dnext_we) shadow_dnext[dnext_addr] = dnext_wdata[10:0];
      if (ddata_en && ddata_we) begin
        shadow_dcells[ddata_addr] = ddata_wdata[14:11];
        shadow_dcell[ddata_addr]  = ddata_wdata[10:0];
      end
      if (enq_valid && enq_ready) shadow_flen[enq_head] = enq_len;
    end
  end

  // A queue being dequeued shows no head length until its new head is known
  head_stale_after_dequeue :
  assert property (@(posedge clk) disable iff (!rst_n) head_clear |=> !q_head_valid[$past(
      head_clear_queue
  )]);

  head_valid_implies_frames :
  assert property (@(posedge clk) disable iff (!rst_n) (q_head_valid & ~q_nonempty) == '0);

  // Descriptors are either free or in a queue while the pipeline is idle
  int queued_frames;
  always_comb begin
    queued_frames = 0;
    for (int q = 0; q < NQ; q++) queued_frames += q_frames[12*q+:12];
  end

  desc_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !pipe_busy |-> queued_frames + desc_free == NUM_DESC);

endmodule

bind icn_bqm icn_bqm_sva #(
    .BUF_CELLS(BUF_CELLS),
    .NUM_DESC (NUM_DESC)
) u_icn_bqm_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .wr_buf_req(wr_buf_req),
    .wr_buf_gnt(wr_buf_gnt),
    .rd_buf_req(rd_buf_req),
    .rd_buf_addr(rd_buf_addr),
    .rd_buf_gnt(rd_buf_gnt),
    .rd_buf_rvalid(rd_buf_rvalid),
    .hdr_buf_req(hdr_buf_req),
    .hdr_buf_addr(hdr_buf_addr),
    .hdr_buf_gnt(hdr_buf_gnt),
    .hdr_buf_rvalid(hdr_buf_rvalid),
    .alloc_gnt(alloc_gnt),
    .alloc_cell(alloc_cell),
    .fl_tail(u_alloc.fl_tail_q),
    .fl_free(u_alloc.fl_free_q),
    .link_acc_valid(u_alloc.acc_valid_q),
    .link_acc_write(u_alloc.acc_write_q),
    .link_acc_addr(u_alloc.acc_addr_q),
    .link_acc_wdata(u_alloc.acc_wdata_q),
    .link_walk(u_alloc.walk_active_q),
    .splice_valid(u_alloc.splice_valid),
    .splice_head(u_alloc.splice_head),
    .splice_tail(u_alloc.splice_tail),
    .splice_cells(u_alloc.splice_cells),
    .s2_rel(u_qm.s2_rel_q),
    .refs_now(u_qm.s2_refs_now),
    .depth_wr(u_qm.s4_cells_wr_q),
    .depth_queue(u_qm.s4_queue_q),
    .pipe_busy     (u_qm.s1_enq_q || u_qm.s1_deq_q || u_qm.s1_flush_q || u_qm.s1_rel_q
        || u_qm.s1_free_q || u_qm.s2_enq_q || u_qm.s2_deq_q || u_qm.s2_rel_q || u_qm.s2_free_q
        || u_qm.s3_enq_q || u_qm.s3_deq_q || u_qm.s3_free_q),
    .stage_on_queue({
      u_qm.s3_enq_q || u_qm.s3_deq_q,
      u_qm.s2_enq_q || u_qm.s2_deq_q,
      u_qm.s1_enq_q || u_qm.s1_deq_q || u_qm.s1_flush_q
    }),
    .stage_queue({u_qm.s3_queue_q, u_qm.s2_queue_q, u_qm.s1_queue_q}),
    .dnext_en(u_qm.u_desc_next_ram.en),
    .dnext_we(u_qm.u_desc_next_ram.we),
    .dnext_addr(u_qm.u_desc_next_ram.addr),
    .dnext_wdata(u_qm.u_desc_next_ram.wdata),
    .ddata_en(u_qm.u_desc_data_ram.en),
    .ddata_we(u_qm.u_desc_data_ram.we),
    .ddata_addr(u_qm.u_desc_data_ram.addr),
    .ddata_wdata(u_qm.u_desc_data_ram.wdata),
    .q_head(u_qm.u_state.q_head_q),
    .q_tail(u_qm.u_state.q_tail_q),
    .q_frames(u_qm.q_frames),
    .q_cells(u_qm.q_cells),
    .q_nonempty(q_nonempty),
    .q_head_len(q_head_len),
    .q_head_valid(q_head_valid),
    .head_clear(u_qm.u_state.head_clear),
    .head_clear_queue(u_qm.u_state.head_clear_queue),
    .desc_free(u_desc.free_q),
    .frel_push(u_qm.s3_flush_hit),
    .frel_wr_ready(u_qm.frel_wr_ready),
    .fmib_wr_ready(u_qm.fmib_wr_ready),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .enq_head(enq_head),
    .enq_len(enq_len),
    .enq_mask(enq_mask),
    .adm_rvalid(adm_rvalid),
    .adm_accept(adm_accept),
    .adm_nodesc(adm_nodesc),
    .adm_maxsdu(adm_maxsdu),
    .adm_mask_held(u_admit.a1_mask_q),
    .adm_valid(adm_valid),
    .adm_ready(adm_ready),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .deq_valid(deq_valid),
    .deq_ready(deq_ready),
    .rel_valid(rel_valid),
    .rel_ready(rel_ready),
    .deq_rvalid(deq_rvalid),
    .link_rd_rvalid(link_rd_rvalid),
    .rd_fi_rvalid(rd_fi_rvalid),
    .fe_fi_rvalid(fe_fi_rvalid)
);

// Test plan cover points
module icn_bqm_cover (
    input logic             clk,
    input logic             rst_n,
    input logic [     28:0] rel_valid,
    input logic [29*11-1:0] rel_head,
    input logic             s1_deq,
    input logic             s1_flush,
    input logic [      6:0] s1_queue,
    input logic             s2_deq,
    input logic             s2_flush,
    input logic [      6:0] s2_queue,
    input logic             s3_deq,
    input logic             s3_flush,
    input logic [      6:0] s3_queue,
    input logic [     28:0] alloc_gnt,
    input logic [     11:0] fl_free,
    input logic             splice_valid,
    input logic             adm_rvalid,
    input logic [     14:0] adm_nodesc,
    input logic             deq_picked,
    input logic [      6:0] deq_queue,
    input logic             flush_picked,
    input logic [      6:0] flush_queue
);
  logic double_release;
  always_comb begin
    double_release = 1'b0;
    for (int i = 0; i < 29; i++)
      for (int j = i + 1; j < 29; j++)
        if (rel_valid[i] && rel_valid[j] && rel_head[11*i+:11] == rel_head[11*j+:11])
          double_release = 1'b1;
  end

  // A plain dequeue and a flush dequeue of one queue picked together, or in the pipeline together
  wire race_s2 = s2_queue == s1_queue && ((s1_deq && s2_flush) || (s1_flush && s2_deq && !s2_flush));
  wire race_s3 = s3_queue == s1_queue && ((s1_deq && s3_flush) || (s1_flush && s3_deq && !s3_flush));
  wire flush_in_pipe = (s1_flush && s1_queue == deq_queue) || (s2_flush && s2_queue == deq_queue) ||
      (s3_flush && s3_queue == deq_queue);
  wire deq_in_pipe = (s1_deq && s1_queue == flush_queue) ||
      (s2_deq && !s2_flush && s2_queue == flush_queue) || (s3_deq && !s3_flush && s3_queue == flush_queue);
  wire race_pick = (deq_picked && flush_picked && deq_queue == flush_queue) ||
      (deq_picked && flush_in_pipe) || (flush_picked && deq_in_pipe);

  c_bqm_deq_flush_race :
  cover property (@(posedge clk) disable iff (!rst_n) race_s2 || race_s3 || race_pick);
  c_bqm_double_release :
  cover property (@(posedge clk) disable iff (!rst_n) double_release);
  c_bqm_last_cell_splice :
  cover property (@(posedge clk) disable iff (!rst_n) (|alloc_gnt) && fl_free == 12'd1 && splice_valid);
  c_bqm_no_desc :
  cover property (@(posedge clk) disable iff (!rst_n) adm_rvalid && (|adm_nodesc));
endmodule

bind icn_bqm icn_bqm_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .rel_valid   (rel_valid),
    .rel_head    (rel_head),
    .s1_deq      (u_qm.s1_deq_q),
    .s1_flush    (u_qm.s1_flush_q),
    .s1_queue    (u_qm.s1_queue_q),
    .s2_deq      (u_qm.s2_deq_q),
    .s2_flush    (u_qm.s2_flush_q),
    .s2_queue    (u_qm.s2_queue_q),
    .s3_deq      (u_qm.s3_deq_q),
    .s3_flush    (u_qm.s3_flush_q),
    .s3_queue    (u_qm.s3_queue_q),
    .alloc_gnt   (alloc_gnt),
    .fl_free     (u_alloc.fl_free_q),
    .splice_valid(u_alloc.splice_valid),
    .adm_rvalid  (adm_rvalid),
    .adm_nodesc  (adm_nodesc),
    .deq_picked  (|(u_qm.u_issue.deq_pick_q & u_qm.u_issue.deq_slot_valid_q)),
    .deq_queue   ({u_qm.u_issue.deq_port_q, u_qm.u_issue.deq_class_q}),
    .flush_picked(u_qm.u_issue.flush_pick_valid_q),
    .flush_queue (u_qm.u_issue.flush_pick_queue_q)
);

// round robin inside the buffer's fast and slow groups
bind icn_bqm_buffer icn_bqm_pick_wait_sva #(
    .N(FAST_N)
) u_fast_wait_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (arb_fast_req),
    .gnt  (arb_fast_gnt)
);

bind icn_bqm_buffer icn_bqm_pick_wait_sva #(
    .N(SLOW_N)
) u_slow_wait_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (arb_slow_req),
    .gnt  (arb_slow_gnt)
);

// release and dequeue picks of the queue manager
bind icn_bqm_qm_issue icn_bqm_pick_wait_sva #(
    .N(ICN_NUM_READERS + 1)
) u_rel_wait_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .req  ({frel_valid, rel_slot_valid_q}),
    .gnt  (rel_taken)
);

bind icn_bqm_qm_issue icn_bqm_pick_wait_sva #(
    .N(ICN_NUM_READERS)
) u_deq_wait_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (deq_slot_valid_q),
    .gnt  (deq_taken)
);

// Cell ownership at the allocator: a ghost owner per cell, set by grants and cleared by splices
module icn_bqm_alloc_sva #(
    parameter int BUF_CELLS = 1536
) (
    input logic        clk,
    input logic        rst_n,
    input logic        walk_done,
    input logic [28:0] alloc_gnt,
    input logic [10:0] alloc_cell,
    input logic [10:0] fl_head,
    input logic [10:0] fl_tail,
    input logic [11:0] free_cells,
    input logic        refill_take,
    input logic        acc_valid,
    input logic        acc_write,
    input logic [10:0] acc_addr,
    input logic [10:0] acc_wdata,
    input logic        splice_valid,
    input logic [10:0] splice_head,
    input logic [10:0] splice_tail,
    input logic [ 3:0] splice_cells
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Ghost owners: 0 for a free cell, else the writer's number plus one
  logic [5:0] owner[BUF_CELLS];
  logic [10:0] link[2048];
  logic ready;
  int free_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready  <= 1'b0;
      free_n <= 0;
    end else begin
      if (walk_done && !ready) begin
        for (int c = 0; c < BUF_CELLS; c++) owner[c] <= 6'd0;
        free_n <= BUF_CELLS;
        ready  <= 1'b1;
      end
      if (ready && alloc_gnt != '0) begin
        for (int w = 0; w < 29; w++) if (alloc_gnt[w]) owner[alloc_cell] <= 6'(w + 1);
      end
      if (ready && splice_valid) begin
        automatic logic [10:0] cur = splice_head;
        for (int k = 0; k < 15; k++) begin
          if (k < splice_cells) begin
            owner[cur] <= 6'd0;
            cur = link[cur];
          end
        end
      end
      if (ready) free_n <= free_n - int'(alloc_gnt != '0) + (splice_valid ? int'(splice_cells) : 0);
      if (acc_valid && acc_write) link[acc_addr] <= acc_wdata;
    end
  end

  // the cells a splice returns, followed through the shadow links
  logic splice_owned;
  logic [10:0] splice_last;
  always_comb begin
    automatic logic [10:0] cur = splice_head;
    splice_owned = 1'b1;
    splice_last  = splice_head;
    for (int k = 0; k < 15; k++) begin
      if (k < splice_cells) begin
        splice_owned = splice_owned && cur < BUF_CELLS && owner[cur] != 6'd0;
        splice_last = cur;
        cur = link[cur];
      end
    end
  end

  wire alloc_cell_free = alloc_cell < BUF_CELLS && owner[alloc_cell] == 6'd0;
  wire tail_free = fl_tail < BUF_CELLS && owner[fl_tail] == 6'd0;

  // Allocation hands out a free cell, never the list tail
  own_alloc_free :
  assert property (ready && alloc_gnt != '0 |-> alloc_cell_free);
  own_alloc_not_tail :
  assert property (alloc_gnt != '0 |-> alloc_cell != fl_tail);

  // The tail stays free and on the list, and the refill never takes it
  own_tail_free :
  assert property (ready |-> tail_free);
  own_refill_not_tail :
  assert property (refill_take |-> fl_head != fl_tail);
  own_splice_tail :
  assert property (splice_valid |=> fl_tail == $past(splice_tail));

  // A splice returns owned cells only, exactly the frame's chain, so no cell is freed twice
  own_splice_once :
  assert property (ready && splice_valid |-> splice_owned && splice_last == splice_tail);

  // The free count is every free cell but the tail
  own_free_count :
  assert property (ready ##1 ready |-> int'(free_cells) + 1 == free_n);

endmodule

bind icn_bqm_alloc icn_bqm_alloc_sva #(
    .BUF_CELLS(BUF_CELLS)
) u_own_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .walk_done   (walk_done),
    .alloc_gnt   (alloc_gnt),
    .alloc_cell  (alloc_cell),
    .fl_head     (fl_head_q),
    .fl_tail     (fl_tail_q),
    .free_cells  (free_cells),
    .refill_take (refill_take),
    .acc_valid   (acc_valid_q),
    .acc_write   (acc_write_q),
    .acc_addr    (acc_addr_q),
    .acc_wdata   (acc_wdata_q),
    .splice_valid(splice_valid),
    .splice_head (splice_head),
    .splice_tail (splice_tail),
    .splice_cells(splice_cells)
);

// Reference counts: a ghost count and frame record per head cell
module icn_bqm_qm_refs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s1_enq_first,
    input logic [10:0] s1_cell,
    input logic [10:0] s1_tail,
    input logic [ 3:0] s1_ncells,
    input logic        s2_rel,
    input logic        s2_enq_first,
    input logic [10:0] s2_cell,
    input logic [ 3:0] s2_refs,
    input logic [10:0] s2_frame_tail,
    input logic [ 3:0] s2_frame_ncells,
    input logic [ 3:0] s2_refs_now,
    input logic        s2_rel_last
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [3:0] refs[2048];
  logic [14:0] record[2048];
  logic [2047:0] known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else begin
      if (s1_enq_first) record[s1_cell] <= {s1_ncells, s1_tail};
      if (s2_enq_first) begin
        refs[s2_cell]  <= s2_refs;
        known[s2_cell] <= 1'b1;
      end
      if (s2_rel) refs[s2_cell] <= refs[s2_cell] - 4'd1;
    end
  end

  wire [3:0] ghost_refs = refs[s2_cell];
  wire ghost_known = known[s2_cell];
  wire [14:0] ghost_record = record[s2_cell];

  // A release finds the count the enqueue set less the releases since
  refs_rel_counted :
  assert property (s2_rel && ghost_known |-> ghost_refs != 4'd0 && s2_refs_now == ghost_refs);

  // The last reference, and only the last, frees the frame
  refs_last_once :
  assert property (s2_rel && ghost_known |-> s2_rel_last == (ghost_refs == 4'd1));
  refs_first_not_last :
  assert property (s2_rel && ghost_known && ghost_refs != 4'd1 |-> !s2_rel_last);

  // The splice gets the record the first enqueue wrote
  refs_record :
  assert property (s2_rel && ghost_known |-> {s2_frame_ncells, s2_frame_tail} == ghost_record);

endmodule

bind icn_bqm_qm_refs icn_bqm_qm_refs_sva u_refs_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s1_enq_first   (s1_enq_first),
    .s1_cell        (s1_cell),
    .s1_tail        (s1_tail),
    .s1_ncells      (s1_ncells),
    .s2_rel         (s2_rel),
    .s2_enq_first   (s2_enq_first),
    .s2_cell        (s2_cell),
    .s2_refs        (s2_refs),
    .s2_frame_tail  (s2_frame_tail),
    .s2_frame_ncells(s2_frame_ncells),
    .s2_refs_now    (s2_refs_now),
    .s2_rel_last    (s2_rel_last)
);
