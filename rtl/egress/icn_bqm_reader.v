module icn_bqm_reader #(
    parameter PORT = 0
) (
    input  wire        clk,
    input  wire        rst_n,

    // class selected by the scheduler
    input  wire        sel_valid,
    output wire        sel_ready,
    input  wire [ 2:0] sel_class,

    // dequeue
    output wire        deq_valid,
    output wire [ 2:0] deq_class,
    input  wire        deq_ready,
    input  wire        deq_rvalid,
    input  wire        deq_empty,
    input  wire [10:0] deq_head,

    // frame info read
    output wire        fi_req,
    output wire [10:0] fi_cell,
    input  wire        fi_gnt,
    input  wire        fi_rvalid,
    input  wire [61:0] fi_hdr,
    input  wire [10:0] fi_len,

    // buffer read
    output wire        buf_req,
    output wire [14:0] buf_addr,
    input  wire        buf_gnt,
    input  wire        buf_rvalid,
    input  wire [63:0] buf_rdata,

    // cell link read
    output wire        link_req,
    output wire [10:0] link_cell,
    input  wire        link_gnt,
    input  wire        link_rvalid,
    input  wire [10:0] link_next,

    // release
    output wire        rel_valid,
    input  wire        rel_ready,
    output wire [10:0] rel_head,

    // transmit stream
    output wire        tx_valid,
    input  wire        tx_ready,
    output wire [ 7:0] tx_data,
    output wire        tx_first,
    output wire        tx_last,
    output wire        tx_fcs_gen,
    output wire [ 3:0] tx_inport,

    output wire        busy
);
endmodule
