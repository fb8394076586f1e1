// Queue manager pipeline.
// One operation a cycle (an enqueue to one queue, a dequeue, a flush dequeue, a release or a
// free) is issued in S0, reads queue state, its frame record and reference counts in S1, uses the
// descriptor RAMs and rewrites reference counts in S2, writes the queue list and frame count in
// S3 and the cell count in S4. An operation waits in S0 while another one on the same queue is
// in S1 to S3, so queue state needs no forwarding. Each descriptor's link also holds the length
// of the frame linked after it, so a dequeue learns the new head's length from the link it reads.

module icn_bqm_qm #(
    parameter BUF_CELLS = 1536,
    parameter NUM_DESC  = 2048
) (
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
    output wire [     119:0] q_nonempty,
    output wire [120*11-1:0] q_head_len,
    output wire [     119:0] q_head_valid,
    input  wire [      28:0] deq_valid,
    input  wire [  29*3-1:0] deq_class,
    output wire [      28:0] deq_ready,
    output wire [      28:0] deq_rvalid,
    output wire              deq_empty,
    output wire [      10:0] deq_head,
    input  wire [      28:0] rel_valid,
    input  wire [ 29*11-1:0] rel_head,
    output wire [      28:0] rel_ready,
    input  wire [      14:0] flush_port,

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

  localparam QW = ICN_QUEUE_W;
  localparam CW = ICN_CELL_W;
  localparam NW = ICN_CELL_CNT_W;
  localparam NCW = 4;
  localparam LW = ICN_LEN_W;
  localparam NR = ICN_NUM_READERS;
  localparam FLUSH_FIFO_DEPTH = 4;
  localparam DESC_AW = $clog2(NUM_DESC);

  // S0: issue
  wire s1_enq_q;
  wire s1_deq_q;
  wire s1_flush_q;
  wire s1_rel_q;
  wire s1_free_q;
  wire [QW-1:0] s1_queue_q;
  wire [ICN_PORT_W-1:0] s1_port_q;
  wire [ICN_CLIENT_W-1:0] s1_client_q;
  wire [CW-1:0] s1_cell_q;
  wire [CW-1:0] s1_tail_q;
  wire [NCW-1:0] s1_ncells_q;
  wire [NCW-1:0] s1_refs_q;
  wire [ICN_LEN_W-1:0] s1_len_q;
  wire s1_first_q;
  wire [ICN_DESC_W-1:0] s1_desc_q;

  reg s2_enq_q;
  reg s2_deq_q;
  reg s2_flush_q;
  reg [QW-1:0] s2_queue_q;
  reg s3_enq_q;
  reg s3_deq_q;
  reg s3_flush_q;
  reg [QW-1:0] s3_queue_q;

  wire holder_busy;
  wire frel_valid;
  wire [CW-1:0] frel_cell;
  wire frel_pop;
  wire flush_issue;
  wire flush_room;

  // queues with an operation in S1 to S3; S2 and S3 dequeues include flush dequeues
  wire [2:0] busy_valid = {
    s3_enq_q || s3_deq_q, s2_enq_q || s2_deq_q, s1_enq_q || s1_deq_q || s1_flush_q
  };
  wire [3*QW-1:0] busy_queue = {s3_queue_q, s2_queue_q, s1_queue_q};

  icn_bqm_qm_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_head        (enq_head),
      .enq_tail        (enq_tail),
      .enq_len         (enq_len),
      .enq_class       (enq_class),
      .enq_mask        (enq_mask),
      .adm_accept_count(adm_accept_count),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_head       (free_head),
      .free_tail       (free_tail),
      .free_cells      (free_cells),
      .deq_valid       (deq_valid),
      .deq_class       (deq_class),
      .deq_ready       (deq_ready),
      .rel_valid       (rel_valid),
      .rel_head        (rel_head),
      .rel_ready       (rel_ready),
      .flush_port      (flush_port),
      .q_nonempty      (q_nonempty),
      .flush_room      (flush_room),
      .frel_valid      (frel_valid),
      .frel_cell       (frel_cell),
      .frel_pop        (frel_pop),
      .flush_issue     (flush_issue),
      .busy_valid      (busy_valid),
      .busy_queue      (busy_queue),
      .desc_avail      (desc_avail),
      .desc_pop_desc   (desc_pop_desc),
      .desc_pop        (desc_pop),
      .desc_reserve_sub(desc_reserve_sub),
      .holder_busy     (holder_busy),
      .s1_enq_q        (s1_enq_q),
      .s1_deq_q        (s1_deq_q),
      .s1_flush_q      (s1_flush_q),
      .s1_rel_q        (s1_rel_q),
      .s1_free_q       (s1_free_q),
      .s1_queue_q      (s1_queue_q),
      .s1_port_q       (s1_port_q),
      .s1_client_q     (s1_client_q),
      .s1_cell_q       (s1_cell_q),
      .s1_tail_q       (s1_tail_q),
      .s1_ncells_q     (s1_ncells_q),
      .s1_refs_q       (s1_refs_q),
      .s1_len_q        (s1_len_q),
      .s1_first_q      (s1_first_q),
      .s1_desc_q       (s1_desc_q)
  );

  // S1: queue state, frame record and reference count reads
  reg                     s2_rel_q;
  reg                     s2_free_q;
  reg                     s2_first_q;
  reg  [  ICN_PORT_W-1:0] s2_port_q;
  reg  [ICN_CLIENT_W-1:0] s2_client_q;
  reg  [          CW-1:0] s2_cell_q;
  reg  [          CW-1:0] s2_tail_q;
  reg  [         NCW-1:0] s2_ncells_q;
  reg  [         NCW-1:0] s2_refs_q;
  reg  [   ICN_LEN_W-1:0] s2_len_q;
  reg  [  ICN_DESC_W-1:0] s2_desc_q;
  wire [          CW-1:0] s2_qhead;
  wire [          CW-1:0] s2_qtail;
  wire [          NW-1:0] s2_qframes;
  wire [          NW-1:0] s2_qcells;

  // S3 and S4 writes of the queue state
  reg                     s3_hit_q;
  reg  [          CW-1:0] s3_new_head_q;
  reg  [  ICN_DESC_W-1:0] s3_desc_q;
  reg  [          NW-1:0] s3_frames_q;
  reg                     s3_nonempty_q;
  wire [  ICN_DESC_W-1:0] dnext_rdata;
  reg                     s4_cells_wr_q;
  reg  [          QW-1:0] s4_queue_q;
  reg  [          NW-1:0] s4_cells_q;
  reg  [         NCW-1:0] s4_less_q;
  reg                     s3_head_wr_q;
  reg  [          LW-1:0] s3_len_q;
  wire [       LW+CW-1:0] dnext_rdata_all;
  wire [          LW-1:0] dnext_len = dnext_rdata_all[LW+CW-1:CW];

  icn_bqm_qm_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_queue        (s1_queue_q),
      .rd_head_q       (s2_qhead),
      .rd_tail_q       (s2_qtail),
      .rd_frames_q     (s2_qframes),
      .rd_cells_q      (s2_qcells),
      .list_wr         (s3_enq_q || s3_hit_q),
      .list_wr_tail    (s3_enq_q),
      .list_queue      (s3_queue_q),
      .list_head       (s3_enq_q ? s3_new_head_q : dnext_rdata),
      .list_tail       (s3_desc_q),
      .list_frames     (s3_frames_q),
      .list_nonempty   (s3_nonempty_q),
      .cells_wr        (s4_cells_wr_q),
      .cells_queue     (s4_queue_q),
      .cells_value     (s4_cells_q - {{(NW - NCW) {1'b0}}, s4_less_q}),
      .head_clear      (s1_deq_q || s1_flush_q),
      .head_clear_queue(s1_queue_q),
      .head_wr         (s3_head_wr_q),
      .head_len        (s3_enq_q ? s3_len_q : dnext_len),
      .head_valid      (s3_nonempty_q),
      .q_nonempty      (q_nonempty),
      .q_head_len      (q_head_len),
      .q_head_valid    (q_head_valid),
      .q_frames        (q_frames),
      .q_cells         (q_cells)
  );

  wire [ CW-1:0] s2_frame_tail;
  wire [NCW-1:0] s2_frame_ncells;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NCW-1:0] s2_refs_now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire           s2_rel_last;

  icn_bqm_qm_refs #(
      .CELLS(BUF_CELLS)
  ) u_refs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s1_rel         (s1_rel_q),
      .s1_enq_first   (s1_enq_q && s1_first_q),
      .s1_cell        (s1_cell_q),
      .s1_tail        (s1_tail_q),
      .s1_ncells      (s1_ncells_q),
      .s2_rel         (s2_rel_q),
      .s2_enq_first   (s2_enq_q && s2_first_q),
      .s2_cell        (s2_cell_q),
      .s2_refs        (s2_refs_q),
      .s2_frame_tail  (s2_frame_tail),
      .s2_frame_ncells(s2_frame_ncells),
      .s2_refs_now    (s2_refs_now),
      .s2_rel_last    (s2_rel_last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_enq_q   <= 1'b0;
      s2_deq_q   <= 1'b0;
      s2_flush_q <= 1'b0;
      s2_rel_q   <= 1'b0;
      s2_free_q  <= 1'b0;
      s2_first_q <= 1'b0;
    end else begin
      s2_enq_q   <= s1_enq_q;
      s2_deq_q   <= s1_deq_q || s1_flush_q;
      s2_flush_q <= s1_flush_q;
      s2_rel_q   <= s1_rel_q;
      s2_free_q  <= s1_free_q;
      s2_first_q <= s1_first_q;
    end
  end

  always @(posedge clk) begin
    s2_queue_q  <= s1_queue_q;
    s2_port_q   <= s1_port_q;
    s2_client_q <= s1_client_q;
    s2_cell_q   <= s1_cell_q;
    s2_tail_q   <= s1_tail_q;
    s2_ncells_q <= s1_ncells_q;
    s2_refs_q   <= s1_refs_q;
    s2_len_q    <= s1_len_q;
    s2_desc_q   <= s1_desc_q;
  end

  // S2: descriptor RAMs
  wire                  s2_qempty = (s2_qframes == {NW{1'b0}});
  wire [    CW+NCW-1:0] ddata_rdata;

  // link to the next descriptor, with the length of the frame it holds
  wire [ICN_DESC_W-1:0] s2_dnext_addr = s2_enq_q ? s2_qtail : s2_qhead;
  wire [ICN_DESC_W-1:0] s2_ddata_addr = s2_enq_q ? s2_desc_q : s2_qhead;

  icn_ram_sp #(
      .DEPTH (NUM_DESC),
      .WIDTH (LW + ICN_DESC_W),
      .ADDR_W(DESC_AW)
  ) u_desc_next_ram (
      .clk  (clk),
      .en   ((s2_enq_q || s2_deq_q) && !s2_qempty),
      .we   (s2_enq_q),
      .addr (s2_dnext_addr[DESC_AW-1:0]),
      .wdata({s2_len_q, s2_desc_q}),
      .rdata(dnext_rdata_all)
  );

  assign dnext_rdata = dnext_rdata_all[ICN_DESC_W-1:0];

  icn_ram_sp #(
      .DEPTH (NUM_DESC),
      .WIDTH (CW + NCW),
      .ADDR_W(DESC_AW)
  ) u_desc_data_ram (
      .clk  (clk),
      .en   (s2_enq_q || (s2_deq_q && !s2_qempty)),
      .we   (s2_enq_q),
      .addr (s2_ddata_addr[DESC_AW-1:0]),
      .wdata({s2_ncells_q, s2_cell_q}),
      .rdata(ddata_rdata)
  );

  // Splice and length write, registered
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
      splice_valid_q <= s2_rel_last || s2_free_q;
      len_wr_valid_q <= s2_enq_q && s2_first_q;
    end
  end

  always @(posedge clk) begin
    splice_head_q  <= s2_cell_q;
    splice_tail_q  <= s2_free_q ? s2_tail_q : s2_frame_tail;
    splice_cells_q <= s2_free_q ? s2_ncells_q : s2_frame_ncells;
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
  reg                    s3_answer_q;
  reg                    s3_free_q;
  reg                    s3_empty_q;
  reg [  ICN_PORT_W-1:0] s3_port_q;
  reg [ICN_CLIENT_W-1:0] s3_client_q;
  reg [          CW-1:0] s3_qhead_q;
  reg [          NW-1:0] s3_cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_enq_q    <= 1'b0;
      s3_deq_q    <= 1'b0;
      s3_flush_q  <= 1'b0;
      s3_answer_q <= 1'b0;
      s3_free_q   <= 1'b0;
      s3_hit_q    <= 1'b0;
      s3_empty_q  <= 1'b0;
      s3_head_wr_q <= 1'b0;
    end else begin
      s3_enq_q    <= s2_enq_q;
      s3_deq_q    <= s2_deq_q;
      s3_flush_q  <= s2_flush_q;
      s3_answer_q <= s2_deq_q && !s2_flush_q;
      s3_free_q   <= s2_free_q;
      s3_hit_q    <= s2_deq_q && !s2_qempty;
      s3_empty_q  <= s2_qempty;
      // the head length changes with an enqueue to an empty queue and with every dequeue hit
      s3_head_wr_q <= s2_qempty ? s2_enq_q : s2_deq_q;
    end
  end

  always @(posedge clk) begin
    s3_queue_q    <= s2_queue_q;
    s3_port_q     <= s2_port_q;
    s3_client_q   <= s2_client_q;
    s3_len_q      <= s2_len_q;
    s3_desc_q     <= s2_desc_q;
    s3_qhead_q    <= s2_qhead;
    s3_new_head_q <= s2_qempty ? s2_desc_q : s2_qhead;
    s3_frames_q   <= s2_enq_q ? s2_qframes + 1'b1 : s2_qframes - 1'b1;
    s3_nonempty_q <= s2_enq_q || (s2_qframes != {{(NW - 1) {1'b0}}, 1'b1});
    s3_cells_q    <= s2_enq_q ? s2_qcells + {{(NW - NCW) {1'b0}}, s2_ncells_q} : s2_qcells;
  end

  // S3: list write (in u_state), descriptor return and answers
  wire [ CW-1:0] s3_frame_head = ddata_rdata[CW-1:0];
  wire [NCW-1:0] s3_frame_ncells = ddata_rdata[CW+NCW-1:CW];

  assign desc_push      = s3_hit_q;
  assign desc_push_desc = s3_qhead_q;

  // the dequeue's cell count leaves the RAM in S3 and is subtracted in S4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_cells_wr_q <= 1'b0;
    else s4_cells_wr_q <= s3_enq_q || s3_hit_q;
  end

  always @(posedge clk) begin
    s4_queue_q <= s3_queue_q;
    s4_cells_q <= s3_cells_q;
    s4_less_q  <= s3_hit_q ? s3_frame_ncells : {NCW{1'b0}};
  end

  // Dequeue answers
  reg [NR-1:0] deq_rvalid_q;
  reg          deq_empty_q;
  reg [CW-1:0] deq_head_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) deq_rvalid_q <= {NR{1'b0}};
    else deq_rvalid_q <= s3_answer_q ? ({{(NR - 1) {1'b0}}, 1'b1} << s3_client_q) : {NR{1'b0}};
  end

  always @(posedge clk) begin
    if (s3_answer_q) begin
      deq_empty_q <= s3_empty_q;
      deq_head_q  <= s3_frame_head;
    end
  end

  assign deq_rvalid = deq_rvalid_q;
  assign deq_empty  = deq_empty_q;
  assign deq_head   = deq_head_q;

  // Flush release and counter event
  // Flushes are issued only with room in both FIFOs, so their ready outputs are checked by
  // assertions and not used here.
  wire       s3_flush_hit = s3_flush_q && s3_hit_q;
  reg  [1:0] flush_in_flight_q;
  wire [2:0] frel_count;
  wire [2:0] fmib_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire       frel_wr_ready;
  wire       fmib_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_in_flight_q <= 2'd0;
    else flush_in_flight_q <= flush_in_flight_q + {1'b0, flush_issue} - {1'b0, s3_flush_q};
  end

  assign flush_room = ({1'b0, fmib_count} + {2'b00, flush_in_flight_q} < FLUSH_FIFO_DEPTH)
      && ({1'b0, frel_count} + {2'b00, flush_in_flight_q} < FLUSH_FIFO_DEPTH);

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

  // Admission waits until enqueues and frees have reached the queue depths and the free count
  wire s1_depth = s1_enq_q || s1_free_q;
  wire s2_depth = s2_enq_q || s2_free_q;
  wire s3_depth = s3_enq_q || s3_free_q;

  assign enq_quiet = !holder_busy && !s1_depth && !s2_depth && !s3_depth;

endmodule
