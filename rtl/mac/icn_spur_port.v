module icn_spur_port #(
    parameter PORT = 0
) (
    input  wire        clk_core,
    input  wire        rst_core_n,
    input  wire        init_done,

    // MII
    input  wire        mii_rx_clk,
    input  wire [ 3:0] mii_rxd,
    input  wire        mii_rx_dv,
    input  wire        mii_rx_er,
    input  wire        mii_tx_clk,
    output wire [ 3:0] mii_txd,
    output wire        mii_tx_en,
    output wire        mii_tx_er,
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
    input  wire [15:0] cfg_jabber_limit,
    input  wire [15:0] cfg_rx_timeout,
    input  wire [15:0] cfg_tx_stall,
    input  wire [15:0] cfg_tx_max_bytes,
    input  wire        cfg_rx_reenable,
    input  wire        cfg_tx_reenable,

    // status
    output wire        sts_rx_cut,
    output wire        sts_tx_cut,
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
