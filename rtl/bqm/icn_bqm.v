// Buffer and queue manager.
// Holds the packet buffer, the cell allocator with its link RAM, frame info, the descriptor
// pool, admission and the queue manager pipeline, and starts granting once the cell and
// descriptor free lists have been built by their init walks.

module icn_bqm #(
    parameter BUF_CELLS = 1536,
    parameter NUM_DESC  = 2048
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // writer buffer ports, index = client
    input  wire [     28:0] wr_buf_req,
    input  wire [29*15-1:0] wr_buf_addr,
    input  wire [29*64-1:0] wr_buf_wdata,
    output wire [     28:0] wr_buf_gnt,

    // reader buffer ports, read data ICN_BUF_RD_LAT cycles after the grant
    input  wire [     28:0] rd_buf_req,
    input  wire [29*15-1:0] rd_buf_addr,
    output wire [     28:0] rd_buf_gnt,
    output wire [     28:0] rd_buf_rvalid,

    // header pipeline buffer port
    input  wire        hdr_buf_req,
    input  wire [14:0] hdr_buf_addr,
    output wire        hdr_buf_gnt,
    output wire        hdr_buf_rvalid,

    // read data shared by readers and the header pipeline
    output wire [63:0] buf_rdata,

    // cell allocation for writers
    input  wire [28:0] alloc_req,
    output wire [28:0] alloc_gnt,
    output wire [10:0] alloc_cell,

    // cell links written by writers
    input  wire [     28:0] link_wr_req,
    input  wire [29*11-1:0] link_wr_cell,
    input  wire [29*11-1:0] link_wr_next,
    output wire [     28:0] link_wr_gnt,

    // cell links read by readers
    input  wire [     28:0] link_rd_req,
    input  wire [29*11-1:0] link_rd_cell,
    output wire [     28:0] link_rd_gnt,
    output wire [     28:0] link_rd_rvalid,
    output wire [     10:0] link_rd_next,

    // header result write from the header pipeline
    input  wire        fi_hdr_valid,
    output wire        fi_hdr_ready,
    input  wire [10:0] fi_hdr_cell,
    input  wire [86:0] fi_hdr_data,

    // frame info read by the frame-end pipeline
    input  wire        fe_fi_req,
    input  wire [10:0] fe_fi_cell,
    output wire        fe_fi_gnt,
    output wire        fe_fi_rvalid,

    // frame info read by readers
    input  wire [     28:0] rd_fi_req,
    input  wire [29*11-1:0] rd_fi_cell,
    output wire [     28:0] rd_fi_gnt,
    output wire [     28:0] rd_fi_rvalid,

    // frame info read data, shared
    output wire [86:0] fi_rd_hdr,
    output wire [10:0] fi_rd_len,
    output wire [16:0] fi_rd_gen,

    // admission from the frame-end pipeline
    input  wire        adm_valid,
    output wire        adm_ready,
    input  wire [14:0] adm_mask,
    input  wire [ 2:0] adm_class,
    input  wire [ 3:0] adm_cells,
    input  wire [10:0] adm_len,
    output wire        adm_rvalid,
    output wire [14:0] adm_accept,
    output wire [14:0] adm_nodesc,
    output wire [14:0] adm_maxsdu,

    // enqueue or release of the admitted frame
    input  wire        enq_valid,
    output wire        enq_ready,
    input  wire [10:0] enq_head,
    input  wire [10:0] enq_tail,
    input  wire [10:0] enq_len,
    input  wire [ 2:0] enq_class,
    input  wire [14:0] enq_mask,
    input  wire        enq_gen,
    input  wire [15:0] enq_seq,

    // free of a dropped frame that holds no reservation
    input  wire        free_valid,
    output wire        free_ready,
    input  wire [10:0] free_head,
    input  wire [10:0] free_tail,
    input  wire [ 3:0] free_cells,

    // queue state and dequeue by readers
    output wire [     119:0] q_nonempty,
    output wire [120*11-1:0] q_head_len,
    output wire [     119:0] q_head_valid,
    input  wire [      28:0] deq_valid,
    input  wire [  29*3-1:0] deq_class,
    output wire [      28:0] deq_ready,
    output wire [      28:0] deq_rvalid,
    output wire              deq_empty,
    output wire [      10:0] deq_head,

    // release after the last word is read
    input  wire [     28:0] rel_valid,
    input  wire [29*11-1:0] rel_head,
    output wire [     28:0] rel_ready,

    // ports whose queues are flushed
    input wire [14:0] flush_port,

    // configuration region
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    // counter events
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 3:0] mib_port,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_mib_map.vh"
  `include "icn_drop_reasons.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NW = ICN_CELL_CNT_W;

  // Init
  wire alloc_walk_done;
  wire desc_walk_done;
  reg  init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= alloc_walk_done && desc_walk_done;
  end

  assign init_done = init_done_q;

  // Internal buses
  wire [           NW-1:0] free_cell_count;
  wire [           NW-1:0] free_desc_count;
  wire [       120*NW-1:0] q_frames;
  wire [       120*NW-1:0] q_cells;
  wire                     splice_valid;
  wire [   ICN_CELL_W-1:0] splice_head;
  wire [   ICN_CELL_W-1:0] splice_tail;
  wire [              3:0] splice_cells;
  wire                     len_wr_valid;
  wire [   ICN_CELL_W-1:0] len_wr_cell;
  wire [    ICN_LEN_W-1:0] len_wr_len;
  wire [             16:0] len_wr_gen;
  wire                     desc_avail;
  wire [   ICN_DESC_W-1:0] desc_pop_desc;
  wire                     desc_pop;
  wire                     desc_push;
  wire [   ICN_DESC_W-1:0] desc_push_desc;
  wire [              3:0] reserve_add;
  wire [              3:0] reserve_sub;
  wire [              3:0] accept_count;
  wire                     enq_quiet;
  wire [           NW-1:0] cfg_cell_reserve;
  wire [           NW-1:0] cfg_desc_reserve;
  wire [              7:0] cfg_desc_classes;
  wire [           NW-1:0] cfg_frame_limit;
  wire [         8*NW-1:0] cfg_class_limit;
  wire [120*ICN_LEN_W-1:0] cfg_queue_max_sdu;

  // Buffer
  icn_bqm_buffer #(
      .BUF_CELLS(BUF_CELLS)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (init_done_q),
      .wr_buf_req    (wr_buf_req),
      .wr_buf_addr   (wr_buf_addr),
      .wr_buf_wdata  (wr_buf_wdata),
      .wr_buf_gnt    (wr_buf_gnt),
      .rd_buf_req    (rd_buf_req),
      .rd_buf_addr   (rd_buf_addr),
      .rd_buf_gnt    (rd_buf_gnt),
      .rd_buf_rvalid (rd_buf_rvalid),
      .hdr_buf_req   (hdr_buf_req),
      .hdr_buf_addr  (hdr_buf_addr),
      .hdr_buf_gnt   (hdr_buf_gnt),
      .hdr_buf_rvalid(hdr_buf_rvalid),
      .buf_rdata     (buf_rdata)
  );

  // Cell allocator and links
  icn_bqm_alloc #(
      .BUF_CELLS(BUF_CELLS)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (init_done_q),
      .walk_done     (alloc_walk_done),
      .alloc_req     (alloc_req),
      .alloc_gnt     (alloc_gnt),
      .alloc_cell    (alloc_cell),
      .link_wr_req   (link_wr_req),
      .link_wr_cell  (link_wr_cell),
      .link_wr_next  (link_wr_next),
      .link_wr_gnt   (link_wr_gnt),
      .link_rd_req   (link_rd_req),
      .link_rd_cell  (link_rd_cell),
      .link_rd_gnt   (link_rd_gnt),
      .link_rd_rvalid(link_rd_rvalid),
      .link_rd_next  (link_rd_next),
      .splice_valid  (splice_valid),
      .splice_head   (splice_head),
      .splice_tail   (splice_tail),
      .splice_cells  (splice_cells),
      .free_cells    (free_cell_count)
  );

  // Frame info
  icn_bqm_finfo #(
      .BUF_CELLS(BUF_CELLS)
  ) u_finfo (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (init_done_q),
      .fi_hdr_valid(fi_hdr_valid),
      .fi_hdr_ready(fi_hdr_ready),
      .fi_hdr_cell (fi_hdr_cell),
      .fi_hdr_data (fi_hdr_data),
      .fe_fi_req   (fe_fi_req),
      .fe_fi_cell  (fe_fi_cell),
      .fe_fi_gnt   (fe_fi_gnt),
      .fe_fi_rvalid(fe_fi_rvalid),
      .rd_fi_req   (rd_fi_req),
      .rd_fi_cell  (rd_fi_cell),
      .rd_fi_gnt   (rd_fi_gnt),
      .rd_fi_rvalid(rd_fi_rvalid),
      .fi_rd_hdr   (fi_rd_hdr),
      .fi_rd_len   (fi_rd_len),
      .fi_rd_gen   (fi_rd_gen),
      .len_wr_valid(len_wr_valid),
      .len_wr_cell (len_wr_cell),
      .len_wr_len  (len_wr_len),
      .len_wr_gen  (len_wr_gen)
  );

  // A generated sequence number waits here for its frame's length write, which the queue
  // manager makes for every enqueue with at least one queue, in order
  /* verilator lint_off UNUSEDSIGNAL */
  wire       gen_q_ready;
  wire [1:0] gen_q_count;
  wire       gen_q_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_sync_fifo #(
      .WIDTH(17),
      .DEPTH(2),
      .PTR_W(1)
  ) u_gen_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(enq_valid && enq_ready && (enq_mask != 15'd0)),
      .wr_ready(gen_q_ready),
      .wr_data ({enq_gen, enq_seq}),
      .rd_valid(gen_q_valid),
      .rd_ready(len_wr_valid),
      .rd_data (len_wr_gen),
      .count   (gen_q_count)
  );

  // Descriptor pool
  icn_bqm_desc #(
      .NUM_DESC(NUM_DESC)
  ) u_desc (
      .clk        (clk),
      .rst_n      (rst_n),
      .walk_done  (desc_walk_done),
      .pop_avail  (desc_avail),
      .pop_desc   (desc_pop_desc),
      .pop        (desc_pop),
      .push       (desc_push),
      .push_desc  (desc_push_desc),
      .reserve_add(reserve_add),
      .reserve_sub(reserve_sub),
      .free_desc  (free_desc_count)
  );

  // Admission
  icn_bqm_admit u_admit (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (init_done_q),
      .adm_valid        (adm_valid),
      .adm_ready        (adm_ready),
      .adm_mask         (adm_mask),
      .adm_class        (adm_class),
      .adm_cells        (adm_cells),
      .adm_len          (adm_len),
      .adm_rvalid       (adm_rvalid),
      .adm_accept       (adm_accept),
      .adm_nodesc       (adm_nodesc),
      .adm_maxsdu       (adm_maxsdu),
      .enq_take         (enq_valid && enq_ready),
      .enq_quiet        (enq_quiet),
      .accept_count     (accept_count),
      .reserve_add      (reserve_add),
      .q_frames         (q_frames),
      .q_cells          (q_cells),
      .free_cells       (free_cell_count),
      .free_desc        (free_desc_count),
      .cfg_cell_reserve (cfg_cell_reserve),
      .cfg_desc_reserve (cfg_desc_reserve),
      .cfg_desc_classes (cfg_desc_classes),
      .cfg_frame_limit  (cfg_frame_limit),
      .cfg_class_limit  (cfg_class_limit),
      .cfg_queue_max_sdu(cfg_queue_max_sdu)
  );

  // Queue manager
  wire [ICN_PORT_W-1:0] flush_mib_port;

  icn_bqm_qm #(
      .BUF_CELLS(BUF_CELLS),
      .NUM_DESC (NUM_DESC)
  ) u_qm (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (init_done_q),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_head        (enq_head),
      .enq_tail        (enq_tail),
      .enq_len         (enq_len),
      .enq_class       (enq_class),
      .enq_mask        (enq_mask),
      .adm_accept_count(accept_count),
      .enq_quiet       (enq_quiet),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_head       (free_head),
      .free_tail       (free_tail),
      .free_cells      (free_cells),
      .q_nonempty      (q_nonempty),
      .q_head_len      (q_head_len),
      .q_head_valid    (q_head_valid),
      .deq_valid       (deq_valid),
      .deq_class       (deq_class),
      .deq_ready       (deq_ready),
      .deq_rvalid      (deq_rvalid),
      .deq_empty       (deq_empty),
      .deq_head        (deq_head),
      .rel_valid       (rel_valid),
      .rel_head        (rel_head),
      .rel_ready       (rel_ready),
      .flush_port      (flush_port),
      .desc_avail      (desc_avail),
      .desc_pop_desc   (desc_pop_desc),
      .desc_pop        (desc_pop),
      .desc_push       (desc_push),
      .desc_push_desc  (desc_push_desc),
      .desc_reserve_sub(reserve_sub),
      .splice_valid    (splice_valid),
      .splice_head     (splice_head),
      .splice_tail     (splice_tail),
      .splice_cells    (splice_cells),
      .len_wr_valid    (len_wr_valid),
      .len_wr_cell     (len_wr_cell),
      .len_wr_len      (len_wr_len),
      .q_frames        (q_frames),
      .q_cells         (q_cells),
      .mib_valid       (mib_valid),
      .mib_ready       (mib_ready),
      .mib_port        (flush_mib_port)
  );

  assign mib_port    = flush_mib_port;
  assign mib_counter = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_PORT_DOWN};
  assign mib_octets  = 16'd0;

  // Registers
  icn_bqm_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_req      (cfg_req),
      .cfg_we       (cfg_we),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_ack      (cfg_ack),
      .cfg_rdata    (cfg_rdata),
      .cfg_err      (cfg_err),
      .free_cells   (free_cell_count),
      .free_desc    (free_desc_count),
      .q_frames     (q_frames),
      .q_cells      (q_cells),
      .cell_reserve (cfg_cell_reserve),
      .desc_reserve (cfg_desc_reserve),
      .desc_classes (cfg_desc_classes),
      .frame_limit  (cfg_frame_limit),
      .class_limit  (cfg_class_limit),
      .queue_max_sdu(cfg_queue_max_sdu)
  );

endmodule
