module icn_mib #(
    parameter NUM_SRC = 18
) (
    input  wire                clk,
    input  wire                rst_n,
    output wire                init_done,

    // counter events
    input  wire [ NUM_SRC-1:0] ev_valid,
    output wire [ NUM_SRC-1:0] ev_ready,
    input  wire [4*NUM_SRC-1:0] ev_port,
    input  wire [6*NUM_SRC-1:0] ev_counter,
    input  wire [16*NUM_SRC-1:0] ev_octets,

    // configuration region
    input  wire                cfg_req,
    input  wire                cfg_we,
    input  wire [        11:0] cfg_addr,
    input  wire [        31:0] cfg_wdata,
    output wire                cfg_ack,
    output wire [        31:0] cfg_rdata,
    output wire                cfg_err
);
endmodule
