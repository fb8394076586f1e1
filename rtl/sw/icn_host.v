module icn_host (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        init_done,

    // injection into the host writer
    output wire        rx_valid,
    output wire [ 7:0] rx_data,
    output wire        rx_first,
    output wire        rx_end,
    output wire [ 4:0] rx_status,
    output wire [14:0] rx_dir_mask,
    output wire [ 2:0] rx_dir_class,

    // extraction from the host reader
    input  wire        tx_valid,
    output wire        tx_ready,
    input  wire [ 7:0] tx_data,
    input  wire        tx_first,
    input  wire        tx_last,
    input  wire        tx_fcs_gen,
    input  wire [ 3:0] tx_inport,

    // configuration region
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    output wire        irq_host_rx,
    output wire        irq_host_tx
);
endmodule
