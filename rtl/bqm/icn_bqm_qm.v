// Queue manager pipeline.
// One operation a cycle (enqueue to one queue, dequeue, flush dequeue, release or free)
// is issued in S0, reads queue state in S1, touches the descriptor and reference-count RAMs
// in S2 and writes queue state in S3. An operation is held in S0 while another one on the
// same queue is in S1 or S2, so queue state needs no forwarding. Reference counts are read
// in S1 and written in S2, and the write of the previous cycle is forwarded, so two releases
// of one frame back to back see each other and the frame is spliced exactly once. The
// counts are packed 16 to a RAM row, so each update rewrites its whole row.

module icn_bqm_qm (
    input wire clk,
    input wire rst_n,
    input wire enable,

    // enqueue or release of the admitted frame
    input  wire        enq_valid,
    output wire        enq_ready,
    input  wire [10:0] enq_head,
    input  wire [10:0] enq_tail,
    input  wire [10:0] enq_len,
    input  wire [ 2:0] enq_class,
    input  wire [14:0] enq_mask,
    input  wire [ 3:0] adm_accept_count,
    output wire        enq_quiet,

    // free of a dropped frame
    input  wire        free_valid,
    output wire        free_ready,
    input  wire [10:0] free_head,
    input  wire [10:0] free_tail,
    input  wire [ 3:0] free_cells,

    // readers
    output wire [    119:0] q_nonempty,
    input  wire [     14:0] deq_valid,
    input  wire [ 15*3-1:0] deq_class,
    output wire [     14:0] deq_ready,
    output wire [     14:0] deq_rvalid,
    output wire             deq_empty,
    output wire [     10:0] deq_head,
    input  wire [     14:0] rel_valid,
    input  wire [15*11-1:0] rel_head,
    output wire [     14:0] rel_ready,
    input  wire [     14:0] flush_port,

    // descriptor pool
    input  wire        desc_avail,
    input  wire [10:0] desc_pop_desc,
    output wire        desc_pop,
    output wire        desc_push,
    output wire [10:0] desc_push_desc,
    output wire [ 3:0] desc_reserve_sub,

    // cell splice to the allocator
    output wire        splice_valid,
    output wire [10:0] splice_head,
    output wire [10:0] splice_tail,
    output wire [ 3:0] splice_cells,

    // length write to frame info
    output wire        len_wr_valid,
    output wire [10:0] len_wr_cell,
    output wire [10:0] len_wr_len,

    // queue depths
    output wire [120*12-1:0] q_frames,
    output wire [120*12-1:0] q_cells,

    // flush counter events
    output wire       mib_valid,
    input  wire       mib_ready,
    output wire [3:0] mib_port
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NQ = ICN_NUM_QUEUES;
  localparam QW = ICN_QUEUE_W;
  localparam CW = ICN_CELL_W;
  localparam NW = ICN_CELL_CNT_W;
  localparam NCW = 4;

  localparam [2:0] OP_ENQ = 3'd0;
  localparam [2:0] OP_DEQ = 3'd1;
  localparam [2:0] OP_FLUSH = 3'd2;
  localparam [2:0] OP_REL = 3'd3;
  localparam [2:0] OP_FREE = 3'd4;

  localparam FLUSH_FIFO_DEPTH = 4;

  // reference count rows
  localparam ROW_W = CW - NCW;
  localparam REF_ROWS = 1 << ROW_W;
  localparam ROW_BITS = NCW << NCW;

  // Queue state
  reg  [        CW-1:0] q_head_q                                          [0:NQ-1];
  reg  [        CW-1:0] q_tail_q                                          [0:NQ-1];
  reg  [        NW-1:0] q_frames_q                                        [0:NQ-1];
  reg  [        NW-1:0] q_cells_q                                         [0:NQ-1];
  reg  [        NQ-1:0] q_nonempty_q;

  // Pipeline registers
  reg                   s1_valid_q;
  reg  [           2:0] s1_op_q;
  reg  [        QW-1:0] s1_queue_q;
  reg  [ICN_PORT_W-1:0] s1_port_q;
  reg  [        CW-1:0] s1_cell_q;
  reg  [        CW-1:0] s1_tail_q;
  reg  [       NCW-1:0] s1_ncells_q;
  reg  [       NCW-1:0] s1_refs_q;
  reg  [ ICN_LEN_W-1:0] s1_len_q;
  reg                   s1_first_q;
  reg  [ICN_DESC_W-1:0] s1_desc_q;

  reg                   s2_valid_q;
  reg  [           2:0] s2_op_q;
  reg  [        QW-1:0] s2_queue_q;
  reg  [ICN_PORT_W-1:0] s2_port_q;
  reg  [        CW-1:0] s2_cell_q;
  reg  [        CW-1:0] s2_tail_q;
  reg  [       NCW-1:0] s2_ncells_q;
  reg  [       NCW-1:0] s2_refs_q;
  reg  [ ICN_LEN_W-1:0] s2_len_q;
  reg                   s2_first_q;
  reg  [ICN_DESC_W-1:0] s2_desc_q;
  reg  [        CW-1:0] s2_qhead_q;
  reg  [        CW-1:0] s2_qtail_q;
  reg  [        NW-1:0] s2_qframes_q;
  reg  [        NW-1:0] s2_qcells_q;

  reg                   s3_valid_q;
  reg  [           2:0] s3_op_q;
  reg  [        QW-1:0] s3_queue_q;
  reg  [ICN_PORT_W-1:0] s3_port_q;
  reg                   s3_empty_q;
  reg  [ICN_DESC_W-1:0] s3_desc_q;
  reg  [        CW-1:0] s3_qhead_q;
  reg  [        NW-1:0] s3_qframes_q;
  reg  [        NW-1:0] s3_qcells_q;

  wire                  s1_on_queue = s1_valid_q && (s1_op_q <= OP_FLUSH);
  wire                  s2_on_queue = s2_valid_q && (s2_op_q <= OP_FLUSH);

  function queue_busy;
    input [QW-1:0] queue;
    begin
      queue_busy = (s1_on_queue && (s1_queue_q == queue)) || (s2_on_queue && (s2_queue_q == queue));
    end
  endfunction

  // Request slots for readers
  reg [           14:0] rel_slot_valid_q;
  reg [         CW-1:0] rel_slot_head_q  [0:14];
  reg [           14:0] deq_slot_valid_q;
  reg [ICN_CLASS_W-1:0] deq_slot_class_q [0:14];

  assign rel_ready = ~rel_slot_valid_q & {15{enable}};
  assign deq_ready = ~deq_slot_valid_q & {15{enable}};

  // Enqueue holder
  reg                   enq_hold_q;
  reg [         CW-1:0] enq_head_q;
  reg [         CW-1:0] enq_tail_q;
  reg [  ICN_LEN_W-1:0] enq_len_q;
  reg [ICN_CLASS_W-1:0] enq_class_q;
  reg [ ICN_MASK_W-1:0] enq_mask_q;
  reg [        NCW-1:0] enq_ncells_q;
  reg [        NCW-1:0] enq_refs_q;
  reg                   enq_first_q;

  assign enq_ready = enable && !enq_hold_q;
  wire              enq_take = enq_valid && enq_ready;

  reg     [NCW-1:0] enq_mask_count;
  integer           count_idx;
  always @(*) begin
    enq_mask_count = {NCW{1'b0}};
    for (count_idx = 0; count_idx < ICN_MASK_W; count_idx = count_idx + 1)
    enq_mask_count = enq_mask_count + {{(NCW - 1) {1'b0}}, enq_mask[count_idx]};
  end

  // cells of an enqueued frame, ceil(len / 128)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ICN_LEN_W-1:0] enq_len_round = enq_len + 11'd127;
  /* verilator lint_on UNUSEDSIGNAL */
  assign desc_reserve_sub = enq_take ? adm_accept_count - enq_mask_count : {NCW{1'b0}};

  // Free holder
  reg           free_hold_q;
  reg [ CW-1:0] free_head_q;
  reg [ CW-1:0] free_tail_q;
  reg [NCW-1:0] free_ncells_q;

  assign free_ready = enable && !free_hold_q;

  // Flush FIFOs: release of each flushed frame and its counter event
  wire    [           2:0] frel_count;
  wire                     frel_valid;
  wire    [        CW-1:0] frel_cell;
  wire    [           2:0] fmib_count;
  reg     [           1:0] flush_in_flight;

  // Flushes are issued only with room in both FIFOs, so their ready outputs are checked by
  // assertions and not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     frel_wr_ready;
  wire                     fmib_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // S0 candidates
  wire    [ICN_PORT_W-1:0] enq_port;
  reg     [ICN_PORT_W-1:0] enq_port_r;
  integer                  port_idx;
  always @(*) begin
    enq_port_r = {ICN_PORT_W{1'b0}};
    for (port_idx = ICN_MASK_W - 1; port_idx >= 0; port_idx = port_idx - 1)
    if (enq_mask_q[port_idx]) enq_port_r = port_idx[ICN_PORT_W-1:0];
  end
  assign enq_port = enq_port_r;
  wire [QW-1:0] enq_queue = {enq_port, enq_class_q};

  wire cand_enq_free = enq_hold_q && (enq_mask_q == {ICN_MASK_W{1'b0}});
  wire cand_enq = enq_hold_q && (enq_mask_q != {ICN_MASK_W{1'b0}}) && desc_avail && !queue_busy(
      enq_queue
  );
  wire cand_free = free_hold_q;

  // releases: reader slots in bits 14:0, flush FIFO in bit 15
  wire [15:0] rel_req = {frel_valid, rel_slot_valid_q};
  wire [15:0] rel_pick;
  wire [15:0] rel_taken;
  wire cand_rel = |rel_req;

  icn_bqm_rr #(
      .N(16)
  ) u_rel_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (rel_req),
      .taken(rel_taken),
      .pick (rel_pick)
  );

  reg     [CW-1:0] rel_cell;
  integer          rel_idx;
  always @(*) begin
    rel_cell = rel_pick[15] ? frel_cell : {CW{1'b0}};
    for (rel_idx = 0; rel_idx < 15; rel_idx = rel_idx + 1)
    if (rel_pick[rel_idx]) rel_cell = rel_cell | rel_slot_head_q[rel_idx];
  end

  // dequeues
  reg [14:0] deq_ok;
  integer    deq_idx;
  always @(*) begin
    for (deq_idx = 0; deq_idx < 15; deq_idx = deq_idx + 1)
    deq_ok[deq_idx] = deq_slot_valid_q[deq_idx] &&
        !queue_busy({deq_idx[ICN_PORT_W-1:0], deq_slot_class_q[deq_idx]});
  end

  wire [14:0] deq_pick;
  wire [14:0] deq_taken;
  wire        cand_deq = |deq_ok;

  icn_bqm_rr #(
      .N(15)
  ) u_deq_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (deq_ok),
      .taken(deq_taken),
      .pick (deq_pick)
  );

  reg [ ICN_PORT_W-1:0] deq_port;
  reg [ICN_CLASS_W-1:0] deq_pick_class;
  integer               pick_idx;
  always @(*) begin
    deq_port = {ICN_PORT_W{1'b0}};
    deq_pick_class = {ICN_CLASS_W{1'b0}};
    for (pick_idx = 0; pick_idx < 15; pick_idx = pick_idx + 1)
    if (deq_pick[pick_idx]) begin
      deq_port = pick_idx[ICN_PORT_W-1:0];
      deq_pick_class = deq_slot_class_q[pick_idx];
    end
  end

  // flushes: one queue picked a cycle ahead
  reg flush_pick_valid_q;
  reg [QW-1:0] flush_pick_queue_q;
  wire cand_flush = flush_pick_valid_q && !queue_busy(
      flush_pick_queue_q
  ) && flush_port[flush_pick_queue_q[QW-1:ICN_CLASS_W]] &&
      ({1'b0, fmib_count} + {2'b00, flush_in_flight} < FLUSH_FIFO_DEPTH) &&
      ({1'b0, frel_count} + {2'b00, flush_in_flight} < FLUSH_FIFO_DEPTH);

  reg [NQ-1:0] flush_cand;
  reg flush_next_valid;
  reg [QW-1:0] flush_next_queue;
  integer flush_idx;
  always @(*) begin
    for (flush_idx = 0; flush_idx < NQ; flush_idx = flush_idx + 1)
    flush_cand[flush_idx] = q_nonempty_q[flush_idx] && flush_port[flush_idx/ICN_NUM_CLASSES]
          && !(flush_pick_valid_q && (flush_pick_queue_q == flush_idx[QW-1:0]));
    flush_next_valid = 1'b0;
    flush_next_queue = {QW{1'b0}};
    for (flush_idx = NQ - 1; flush_idx >= 0; flush_idx = flush_idx - 1)
    if (flush_cand[flush_idx]) begin
      flush_next_valid = 1'b1;
      flush_next_queue = flush_idx[QW-1:0];
    end
  end

  // S0 issue, releases first
  wire issue_rel = enable && cand_rel;
  wire issue_enq_free = enable && !cand_rel && cand_enq_free;
  wire issue_enq = enable && !cand_rel && cand_enq;
  wire issue_free = enable && !cand_rel && !cand_enq_free && !cand_enq && cand_free;
  wire issue_deq = enable && !cand_rel && !cand_enq_free && !cand_enq && !cand_free && cand_deq;
  wire issue_flush = enable && !cand_rel && !cand_enq_free && !cand_enq && !cand_free
      && !cand_deq && cand_flush;

  assign rel_taken = issue_rel ? rel_pick : 16'd0;
  assign deq_taken = issue_deq ? deq_pick : 15'd0;
  assign desc_pop  = issue_enq;

  wire frel_pop = issue_rel && rel_pick[15];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_op_q    <= OP_ENQ;
    end else begin
      s1_valid_q <= issue_rel || issue_enq_free || issue_enq || issue_free || issue_deq
          || issue_flush;
      if (issue_rel) s1_op_q <= OP_REL;
      else if (issue_enq_free || issue_free) s1_op_q <= OP_FREE;
      else if (issue_enq) s1_op_q <= OP_ENQ;
      else if (issue_deq) s1_op_q <= OP_DEQ;
      else s1_op_q <= OP_FLUSH;
    end
  end

  always @(posedge clk) begin
    s1_queue_q  <= issue_enq ? enq_queue : issue_deq ? {deq_port, deq_pick_class} :
        flush_pick_queue_q;
    s1_port_q <= issue_deq ? deq_port : flush_pick_queue_q[QW-1:ICN_CLASS_W];
    s1_cell_q <= issue_rel ? rel_cell : issue_free ? free_head_q : enq_head_q;
    s1_tail_q <= issue_free ? free_tail_q : enq_tail_q;
    s1_ncells_q <= issue_free ? free_ncells_q : enq_ncells_q;
    s1_refs_q <= enq_refs_q;
    s1_len_q <= enq_len_q;
    s1_first_q <= enq_first_q;
    s1_desc_q <= desc_pop_desc;
  end

  // Holders and slots
  integer slot_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_hold_q       <= 1'b0;
      enq_mask_q       <= {ICN_MASK_W{1'b0}};
      enq_first_q      <= 1'b0;
      free_hold_q      <= 1'b0;
      rel_slot_valid_q <= 15'd0;
      deq_slot_valid_q <= 15'd0;
      for (slot_idx = 0; slot_idx < 15; slot_idx = slot_idx + 1) begin
        rel_slot_head_q[slot_idx]  <= {CW{1'b0}};
        deq_slot_class_q[slot_idx] <= {ICN_CLASS_W{1'b0}};
      end
    end else begin
      if (enq_take) begin
        enq_hold_q  <= 1'b1;
        enq_mask_q  <= enq_mask;
        enq_first_q <= 1'b1;
      end else if (issue_enq_free) begin
        enq_hold_q <= 1'b0;
      end else if (issue_enq) begin
        enq_mask_q  <= enq_mask_q & ~(15'd1 << enq_port);
        enq_first_q <= 1'b0;
        if ((enq_mask_q & ~(15'd1 << enq_port)) == {ICN_MASK_W{1'b0}}) enq_hold_q <= 1'b0;
      end

      if (free_valid && free_ready) free_hold_q <= 1'b1;
      else if (issue_free) free_hold_q <= 1'b0;

      for (slot_idx = 0; slot_idx < 15; slot_idx = slot_idx + 1) begin
        if (rel_valid[slot_idx] && rel_ready[slot_idx]) begin
          rel_slot_valid_q[slot_idx] <= 1'b1;
          rel_slot_head_q[slot_idx]  <= rel_head[11*slot_idx+:11];
        end else if (rel_taken[slot_idx]) begin
          rel_slot_valid_q[slot_idx] <= 1'b0;
        end
        if (deq_valid[slot_idx] && deq_ready[slot_idx]) begin
          deq_slot_valid_q[slot_idx] <= 1'b1;
          deq_slot_class_q[slot_idx] <= deq_class[3*slot_idx+:3];
        end else if (deq_taken[slot_idx]) begin
          deq_slot_valid_q[slot_idx] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (enq_take) begin
      enq_head_q   <= enq_head;
      enq_tail_q   <= enq_tail;
      enq_len_q    <= enq_len;
      enq_class_q  <= enq_class;
      enq_ncells_q <= enq_len_round[ICN_LEN_W-1:7];
      enq_refs_q   <= enq_mask_count;
    end
    if (free_valid && free_ready) begin
      free_head_q   <= free_head;
      free_tail_q   <= free_tail;
      free_ncells_q <= free_cells;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pick_valid_q <= 1'b0;
      flush_pick_queue_q <= {QW{1'b0}};
    end else begin
      flush_pick_valid_q <= flush_next_valid;
      flush_pick_queue_q <= flush_next_queue;
    end
  end

  // S1: queue state read, frame RAM and reference count read
  wire [CW+NCW-1:0] frame_rdata;

  icn_ram_sp #(
      .DEPTH (2048),
      .WIDTH (CW + NCW),
      .ADDR_W(CW)
  ) u_frame_ram (
      .clk  (clk),
      .en   (s1_valid_q && ((s1_op_q == OP_REL) || ((s1_op_q == OP_ENQ) && s1_first_q))),
      .we   (s1_op_q == OP_ENQ),
      .addr (s1_cell_q),
      .wdata({s1_ncells_q, s1_tail_q}),
      .rdata(frame_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_op_q    <= OP_ENQ;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_op_q    <= s1_op_q;
    end
  end

  always @(posedge clk) begin
    s2_queue_q   <= s1_queue_q;
    s2_port_q    <= s1_port_q;
    s2_cell_q    <= s1_cell_q;
    s2_tail_q    <= s1_tail_q;
    s2_ncells_q  <= s1_ncells_q;
    s2_refs_q    <= s1_refs_q;
    s2_len_q     <= s1_len_q;
    s2_first_q   <= s1_first_q;
    s2_desc_q    <= s1_desc_q;
    s2_qhead_q   <= q_head_q[s1_queue_q];
    s2_qtail_q   <= q_tail_q[s1_queue_q];
    s2_qframes_q <= q_frames_q[s1_queue_q];
    s2_qcells_q  <= q_cells_q[s1_queue_q];
  end

  // S2: descriptors and reference counts
  wire s2_enq = s2_valid_q && (s2_op_q == OP_ENQ);
  wire s2_deq = s2_valid_q && ((s2_op_q == OP_DEQ) || (s2_op_q == OP_FLUSH));
  wire s2_rel = s2_valid_q && (s2_op_q == OP_REL);
  wire s2_free = s2_valid_q && (s2_op_q == OP_FREE);
  wire s2_qempty = (s2_qframes_q == {NW{1'b0}});

  wire [ICN_DESC_W-1:0] dnext_rdata;
  wire [CW+NCW-1:0] ddata_rdata;

  icn_ram_sp #(
      .DEPTH (2048),
      .WIDTH (ICN_DESC_W),
      .ADDR_W(ICN_DESC_W)
  ) u_desc_next_ram (
      .clk  (clk),
      .en   ((s2_enq && !s2_qempty) || (s2_deq && !s2_qempty)),
      .we   (s2_enq),
      .addr (s2_enq ? s2_qtail_q : s2_qhead_q),
      .wdata(s2_desc_q),
      .rdata(dnext_rdata)
  );

  icn_ram_sp #(
      .DEPTH (2048),
      .WIDTH (CW + NCW),
      .ADDR_W(ICN_DESC_W)
  ) u_desc_data_ram (
      .clk  (clk),
      .en   (s2_enq || (s2_deq && !s2_qempty)),
      .we   (s2_enq),
      .addr (s2_enq ? s2_desc_q : s2_qhead_q),
      .wdata({s2_ncells_q, s2_cell_q}),
      .rdata(ddata_rdata)
  );

  // reference counts, 16 to a row, updated by read-modify-write of the row
  wire [ROW_W-1:0] s1_refs_row = s1_cell_q[CW-1:NCW];
  wire [ROW_W-1:0] s2_refs_row = s2_cell_q[CW-1:NCW];
  wire [NCW-1:0] s2_refs_slot = s2_cell_q[NCW-1:0];
  wire [ROW_BITS-1:0] refs_row_rdata;

  reg refs_wr_valid_q;
  reg [ROW_W-1:0] refs_wr_row_q;
  reg [ROW_BITS-1:0] refs_wr_data_q;

  wire [ROW_BITS-1:0] refs_row_now = (refs_wr_valid_q && (refs_wr_row_q == s2_refs_row)) ?
      refs_wr_data_q : refs_row_rdata;
  wire [NCW-1:0] refs_now = refs_row_now[NCW*s2_refs_slot+:NCW];
  wire [NCW-1:0] refs_dec = refs_now - 1'b1;
  wire refs_wr = s2_rel || (s2_enq && s2_first_q);
  wire [NCW-1:0] refs_wr_value = s2_rel ? refs_dec : s2_refs_q;
  wire rel_last = s2_rel && (refs_dec == {NCW{1'b0}});

  reg [ROW_BITS-1:0] refs_row_new;
  always @(*) begin
    refs_row_new = refs_row_now;
    refs_row_new[NCW*s2_refs_slot+:NCW] = refs_wr_value;
  end

  icn_ram_1r1w #(
      .DEPTH (REF_ROWS),
      .WIDTH (ROW_BITS),
      .ADDR_W(ROW_W)
  ) u_refs_ram (
      .clk    (clk),
      .wr_en  (refs_wr),
      .wr_addr(s2_refs_row),
      .wr_data(refs_row_new),
      .rd_en  (s1_valid_q && ((s1_op_q == OP_REL) || ((s1_op_q == OP_ENQ) && s1_first_q))),
      .rd_addr(s1_refs_row),
      .rd_data(refs_row_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) refs_wr_valid_q <= 1'b0;
    else refs_wr_valid_q <= refs_wr;
  end

  always @(posedge clk) begin
    refs_wr_row_q  <= s2_refs_row;
    refs_wr_data_q <= refs_row_new;
  end

  // splice and length write, registered
  reg                 splice_valid_q;
  reg [       CW-1:0] splice_head_q;
  reg [       CW-1:0] splice_tail_q;
  reg [      NCW-1:0] splice_cells_q;
  reg                 len_wr_valid_q;
  reg [       CW-1:0] len_wr_cell_q;
  reg [ICN_LEN_W-1:0] len_wr_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_valid_q <= 1'b0;
      len_wr_valid_q <= 1'b0;
    end else begin
      splice_valid_q <= rel_last || s2_free;
      len_wr_valid_q <= s2_enq && s2_first_q;
    end
  end

  always @(posedge clk) begin
    splice_head_q  <= s2_cell_q;
    splice_tail_q  <= s2_free ? s2_tail_q : frame_rdata[CW-1:0];
    splice_cells_q <= s2_free ? s2_ncells_q : frame_rdata[CW+NCW-1:CW];
    len_wr_cell_q  <= s2_cell_q;
    len_wr_len_q   <= s2_len_q;
  end

  assign splice_valid = splice_valid_q;
  assign splice_head  = splice_head_q;
  assign splice_tail  = splice_tail_q;
  assign splice_cells = splice_cells_q;
  assign len_wr_valid = len_wr_valid_q;
  assign len_wr_cell  = len_wr_cell_q;
  assign len_wr_len   = len_wr_len_q;

  // S2 to S3
  reg [CW-1:0] s3_new_head_q;
  reg [NW-1:0] s3_new_cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_op_q    <= OP_ENQ;
    end else begin
      s3_valid_q <= s2_valid_q && (s2_op_q <= OP_FLUSH);
      s3_op_q    <= s2_op_q;
    end
  end

  always @(posedge clk) begin
    s3_queue_q     <= s2_queue_q;
    s3_port_q      <= s2_port_q;
    s3_empty_q     <= s2_qempty;
    s3_desc_q      <= s2_desc_q;
    s3_qhead_q     <= s2_qhead_q;
    s3_qframes_q   <= s2_qframes_q;
    s3_qcells_q    <= s2_qcells_q;
    s3_new_head_q  <= s2_qempty ? s2_desc_q : s2_qhead_q;
    s3_new_cells_q <= s2_qcells_q + {{(NW - NCW) {1'b0}}, s2_ncells_q};
  end

  // S3: queue state write
  wire s3_enq = s3_valid_q && (s3_op_q == OP_ENQ);
  wire s3_deq_any = s3_valid_q && (s3_op_q != OP_ENQ);
  wire s3_deq_hit = s3_deq_any && !s3_empty_q;
  wire [CW-1:0] s3_frame_head = ddata_rdata[CW-1:0];
  wire [NCW-1:0] s3_frame_ncells = ddata_rdata[CW+NCW-1:CW];

  integer q_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_nonempty_q <= {NQ{1'b0}};
      for (q_idx = 0; q_idx < NQ; q_idx = q_idx + 1) begin
        q_frames_q[q_idx] <= {NW{1'b0}};
        q_cells_q[q_idx]  <= {NW{1'b0}};
      end
    end else if (s3_enq) begin
      q_nonempty_q[s3_queue_q] <= 1'b1;
      q_frames_q[s3_queue_q]   <= s3_qframes_q + 1'b1;
      q_cells_q[s3_queue_q]    <= s3_new_cells_q;
    end else if (s3_deq_hit) begin
      q_nonempty_q[s3_queue_q] <= (s3_qframes_q != {{(NW - 1) {1'b0}}, 1'b1});
      q_frames_q[s3_queue_q]   <= s3_qframes_q - 1'b1;
      q_cells_q[s3_queue_q]    <= s3_qcells_q - {{(NW - NCW) {1'b0}}, s3_frame_ncells};
    end
  end

  always @(posedge clk) begin
    if (s3_enq) begin
      q_head_q[s3_queue_q] <= s3_new_head_q;
      q_tail_q[s3_queue_q] <= s3_desc_q;
    end else if (s3_deq_hit) begin
      q_head_q[s3_queue_q] <= dnext_rdata;
    end
  end

  assign desc_push      = s3_deq_hit;
  assign desc_push_desc = s3_qhead_q;

  // Dequeue answers
  reg [  14:0] deq_rvalid_q;
  reg          deq_empty_q;
  reg [CW-1:0] deq_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) deq_rvalid_q <= 15'd0;
    else deq_rvalid_q <= (s3_valid_q && (s3_op_q == OP_DEQ)) ? (15'd1 << s3_port_q) : 15'd0;
  end

  always @(posedge clk) begin
    if (s3_valid_q && (s3_op_q == OP_DEQ)) begin
      deq_empty_q <= s3_empty_q;
      deq_head_q  <= s3_frame_head;
    end
  end

  assign deq_rvalid = deq_rvalid_q;
  assign deq_empty  = deq_empty_q;
  assign deq_head   = deq_head_q;

  // Flush release and counter event
  wire s3_flush_hit = s3_deq_hit && (s3_op_q == OP_FLUSH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_in_flight <= 2'd0;
    else
      flush_in_flight <= flush_in_flight + {1'b0, issue_flush}
          - {1'b0, s3_valid_q && (s3_op_q == OP_FLUSH)};
  end

  icn_sync_fifo #(
      .WIDTH(CW),
      .DEPTH(FLUSH_FIFO_DEPTH),
      .PTR_W(2)
  ) u_frel_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(s3_flush_hit),
      .wr_ready(frel_wr_ready),
      .wr_data (s3_frame_head),
      .rd_valid(frel_valid),
      .rd_ready(frel_pop),
      .rd_data (frel_cell),
      .count   (frel_count)
  );

  icn_sync_fifo #(
      .WIDTH(ICN_PORT_W),
      .DEPTH(FLUSH_FIFO_DEPTH),
      .PTR_W(2)
  ) u_fmib_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(s3_flush_hit),
      .wr_ready(fmib_wr_ready),
      .wr_data (s3_port_q),
      .rd_valid(mib_valid),
      .rd_ready(mib_ready),
      .rd_data (mib_port),
      .count   (fmib_count)
  );

  // Depth outputs
  genvar q_out;
  generate
    for (q_out = 0; q_out < NQ; q_out = q_out + 1) begin : g_depth
      assign q_frames[NW*q_out+:NW] = q_frames_q[q_out];
      assign q_cells[NW*q_out+:NW]  = q_cells_q[q_out];
    end
  endgenerate

  assign q_nonempty = q_nonempty_q;

  // Admission waits until enqueues and frees have reached the queue depths and the free count
  wire depth_in_flight = (s1_valid_q && ((s1_op_q == OP_ENQ) || (s1_op_q == OP_FREE)))
      || (s2_valid_q && ((s2_op_q == OP_ENQ) || (s2_op_q == OP_FREE))) || s3_enq || splice_valid_q;
  assign enq_quiet = !enq_hold_q && !free_hold_q && !depth_in_flight;

endmodule
