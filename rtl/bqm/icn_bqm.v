module icn_bqm #(
    parameter BUF_CELLS = 1536,
    parameter NUM_DESC  = 2048
) (
    input  wire           clk,
    input  wire           rst_n,
    output wire           init_done,

    // writer buffer ports, index = port
    input  wire [   14:0] wr_buf_req,
    input  wire [15*15-1:0] wr_buf_addr,
    input  wire [15*64-1:0] wr_buf_wdata,
    output wire [   14:0] wr_buf_gnt,

    // reader buffer ports, read data ICN_BUF_RD_LAT cycles after the grant
    input  wire [   14:0] rd_buf_req,
    input  wire [15*15-1:0] rd_buf_addr,
    output wire [   14:0] rd_buf_gnt,
    output wire [   14:0] rd_buf_rvalid,

    // header pipeline buffer port
    input  wire           hdr_buf_req,
    input  wire [   14:0] hdr_buf_addr,
    output wire           hdr_buf_gnt,
    output wire           hdr_buf_rvalid,

    // read data shared by readers and the header pipeline
    output wire [   63:0] buf_rdata,

    // cell allocation for writers
    input  wire [   14:0] alloc_req,
    output wire [   14:0] alloc_gnt,
    output wire [   10:0] alloc_cell,

    // cell links written by writers
    input  wire [   14:0] link_wr_req,
    input  wire [15*11-1:0] link_wr_cell,
    input  wire [15*11-1:0] link_wr_next,
    output wire [   14:0] link_wr_gnt,

    // cell links read by readers
    input  wire [   14:0] link_rd_req,
    input  wire [15*11-1:0] link_rd_cell,
    output wire [   14:0] link_rd_gnt,
    output wire [   14:0] link_rd_rvalid,
    output wire [   10:0] link_rd_next,

    // header result write from the header pipeline
    input  wire           fi_hdr_valid,
    output wire           fi_hdr_ready,
    input  wire [   10:0] fi_hdr_cell,
    input  wire [   61:0] fi_hdr_data,

    // frame info read by the frame-end pipeline
    input  wire           fe_fi_req,
    input  wire [   10:0] fe_fi_cell,
    output wire           fe_fi_gnt,
    output wire           fe_fi_rvalid,

    // frame info read by readers
    input  wire [   14:0] rd_fi_req,
    input  wire [15*11-1:0] rd_fi_cell,
    output wire [   14:0] rd_fi_gnt,
    output wire [   14:0] rd_fi_rvalid,

    // frame info read data, shared
    output wire [   61:0] fi_rd_hdr,
    output wire [   10:0] fi_rd_len,

    // admission from the frame-end pipeline
    input  wire           adm_valid,
    output wire           adm_ready,
    input  wire [   14:0] adm_mask,
    input  wire [    2:0] adm_class,
    input  wire [    3:0] adm_cells,
    output wire           adm_rvalid,
    output wire [   14:0] adm_accept,
    output wire [   14:0] adm_nodesc,

    // enqueue or release of the admitted frame
    input  wire           enq_valid,
    output wire           enq_ready,
    input  wire [   10:0] enq_head,
    input  wire [   10:0] enq_tail,
    input  wire [   10:0] enq_len,
    input  wire [    2:0] enq_class,
    input  wire [   14:0] enq_mask,

    // free of a dropped frame that holds no reservation
    input  wire           free_valid,
    output wire           free_ready,
    input  wire [   10:0] free_head,
    input  wire [   10:0] free_tail,

    // queue state and dequeue by readers
    output wire [  119:0] q_nonempty,
    input  wire [   14:0] deq_valid,
    input  wire [15*3-1:0] deq_class,
    output wire [   14:0] deq_ready,
    output wire [   14:0] deq_rvalid,
    output wire           deq_empty,
    output wire [   10:0] deq_head,

    // release after the last word is read
    input  wire [   14:0] rel_valid,
    input  wire [15*11-1:0] rel_head,
    output wire [   14:0] rel_ready,

    // ports whose queues are flushed
    input  wire [   14:0] flush_port,

    // configuration region
    input  wire           cfg_req,
    input  wire           cfg_we,
    input  wire [   11:0] cfg_addr,
    input  wire [   31:0] cfg_wdata,
    output wire           cfg_ack,
    output wire [   31:0] cfg_rdata,
    output wire           cfg_err,

    // counter events
    output wire           mib_valid,
    input  wire           mib_ready,
    output wire [    3:0] mib_port,
    output wire [    5:0] mib_counter,
    output wire [   15:0] mib_octets
);
endmodule
