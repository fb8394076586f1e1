module icn_trunk_port #(
    parameter PORT = 12
) (
    input  wire        clk_core,
    input  wire        rst_core_n,
    input  wire        init_done,

    // GMII
    input  wire        gmii_rx_clk,
    input  wire [ 7:0] gmii_rxd,
    input  wire        gmii_rx_dv,
    input  wire        gmii_rx_er,
    input  wire        gmii_tx_clk,
    output wire        gmii_gtx_clk,
    output wire [ 7:0] gmii_txd,
    output wire        gmii_tx_en,
    output wire        gmii_tx_er,
    input  wire        rst_rx_n,
    input  wire        rst_tx_n,

    // receive stream
    output wire        rx_valid,
    output wire [ 7:0] rx_data,
    output wire        rx_first,
    output wire        rx_end,
    output wire [ 4:0] rx_status,

    // transmit stream
    input  wire        tx_valid,
    output wire        tx_ready,
    input  wire [ 7:0] tx_data,
    input  wire        tx_first,
    input  wire        tx_last,
    input  wire        tx_fcs_gen,

    // configuration
    input  wire        cfg_rx_enable,
    input  wire        cfg_tx_enable,

    // status
    output wire        sts_rx_in_reset,
    output wire        sts_tx_in_reset,
    output wire        sts_port_down,

    // counter events
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets
);
endmodule
