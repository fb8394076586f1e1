module icn_bqm_writer #(
    parameter PORT = 0
) (
    input  wire        clk,
    input  wire        rst_n,

    // receive stream
    input  wire        rx_valid,
    input  wire [ 7:0] rx_data,
    input  wire        rx_first,
    input  wire        rx_end,
    input  wire [ 4:0] rx_status,
    input  wire [14:0] rx_dir_mask,
    input  wire [ 2:0] rx_dir_class,

    // buffer write
    output wire        buf_req,
    output wire [14:0] buf_addr,
    output wire [63:0] buf_wdata,
    input  wire        buf_gnt,

    // cell allocation
    output wire        alloc_req,
    input  wire        alloc_gnt,
    input  wire [10:0] alloc_cell,

    // cell link write
    output wire        link_wr_req,
    output wire [10:0] link_wr_cell,
    output wire [10:0] link_wr_next,
    input  wire        link_wr_gnt,

    // header post
    output wire        post_valid,
    input  wire        post_ready,
    output wire [10:0] post_cell,
    output wire [14:0] post_dir_mask,
    output wire [ 2:0] post_dir_class,

    // header done broadcast
    input  wire        done_valid,
    input  wire [10:0] done_cell,

    // end event
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [10:0] ev_head,
    output wire [10:0] ev_tail,
    output wire [10:0] ev_len,
    output wire [ 3:0] ev_cells,
    output wire [ 4:0] ev_status,
    output wire [47:0] ev_sa
);
endmodule
