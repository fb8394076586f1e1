module icn_cdc_fifo #(
    parameter WIDTH = 6,
    parameter PTR_W = 3
) (
    // write half
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_flush,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_full,
    output wire [  PTR_W:0] wr_level,
    output wire             wr_in_reset,

    // read half
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             rd_flush,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_empty,
    output wire [  PTR_W:0] rd_level,
    output wire             rd_in_reset
);
endmodule
