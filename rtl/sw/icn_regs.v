module icn_regs #(
    parameter [15:0] REGION_PRESENT = 16'h00FF
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             init_done,

    // APB slave
    input  wire             apb_psel,
    input  wire             apb_penable,
    input  wire             apb_pwrite,
    input  wire [     15:0] apb_paddr,
    input  wire [     31:0] apb_pwdata,
    input  wire [      3:0] apb_pstrb,
    output wire [     31:0] apb_prdata,
    output wire             apb_pready,
    output wire             apb_pslverr,
    output wire             irq,

    // region ports, index = region number
    output wire [     15:0] cfg_req,
    output wire             cfg_we,
    output wire [     11:0] cfg_addr,
    output wire [     31:0] cfg_wdata,
    input  wire [     15:0] cfg_ack,
    input  wire [16*32-1:0] cfg_rdata,
    input  wire [     15:0] cfg_err,

    // port configuration
    output wire [     14:0] cfg_rx_enable,
    output wire [     14:0] cfg_tx_enable,
    output wire [15*12-1:0] cfg_pvid,
    output wire [ 15*3-1:0] cfg_default_pcp,
    output wire [15*24-1:0] cfg_pcp_map,
    output wire [     14:0] cfg_rx_reenable,
    output wire [     14:0] cfg_tx_reenable,
    output wire [     15:0] cfg_jabber_limit,
    output wire [     15:0] cfg_rx_timeout,
    output wire [     15:0] cfg_tx_stall,
    output wire [     15:0] cfg_tx_max_bytes,

    // port status
    input  wire [     14:0] sts_rx_cut,
    input  wire [     14:0] sts_tx_cut,
    input  wire [     14:0] sts_rx_in_reset,
    input  wire [     14:0] sts_tx_in_reset,

    // interrupt events, one-cycle pulses
    input  wire             irq_fdb_done,
    input  wire             irq_learn_full,
    input  wire             irq_host_rx,
    input  wire             irq_host_tx,
    input  wire             irq_pps
);
endmodule
