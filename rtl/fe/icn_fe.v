module icn_fe (
    input  wire             clk,
    input  wire             rst_n,

    // end events from writers, index = port
    input  wire [     14:0] ev_valid,
    output wire [     14:0] ev_ready,
    input  wire [15*11-1:0] ev_head,
    input  wire [15*11-1:0] ev_tail,
    input  wire [15*11-1:0] ev_len,
    input  wire [ 15*4-1:0] ev_cells,
    input  wire [ 15*5-1:0] ev_status,
    input  wire [15*48-1:0] ev_sa,

    // frame info read
    output wire             fi_req,
    output wire [     10:0] fi_cell,
    input  wire             fi_gnt,
    input  wire             fi_rvalid,
    input  wire [     61:0] fi_hdr,

    // learning
    output wire             learn_valid,
    input  wire             learn_ready,
    output wire [     47:0] learn_mac,
    output wire [     11:0] learn_vid,
    output wire [      3:0] learn_port,

    // admission
    output wire             adm_valid,
    input  wire             adm_ready,
    output wire [     14:0] adm_mask,
    output wire [      2:0] adm_class,
    output wire [      3:0] adm_cells,
    input  wire             adm_rvalid,
    input  wire [     14:0] adm_accept,
    input  wire [     14:0] adm_nodesc,

    // enqueue
    output wire             enq_valid,
    input  wire             enq_ready,
    output wire [     10:0] enq_head,
    output wire [     10:0] enq_tail,
    output wire [     10:0] enq_len,
    output wire [      2:0] enq_class,
    output wire [     14:0] enq_mask,

    // free of a dropped frame
    output wire             free_valid,
    input  wire             free_ready,
    output wire [     10:0] free_head,
    output wire [     10:0] free_tail,

    // egress ports that are down
    input  wire [     14:0] port_down,

    // counter events
    output wire             mib_valid,
    input  wire             mib_ready,
    output wire [      3:0] mib_port,
    output wire [      5:0] mib_counter,
    output wire [     15:0] mib_octets
);
endmodule
