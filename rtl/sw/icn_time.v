module icn_time (
    input  wire        clk,
    input  wire        rst_n,

    // time outputs
    output wire        ptp_pps,
    output wire [47:0] ptp_time_sec,
    output wire [29:0] ptp_time_ns,
    output wire        ptp_time_valid,
    output wire        time_step,

    // configuration region
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    output wire        irq_pps
);
endmodule
