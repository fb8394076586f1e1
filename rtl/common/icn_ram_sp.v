// One-port RAM wrapper, one cycle read latency, read data held until the next read.
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from fakeram7_2048x39
// macros in width and depth, and the wrapper holds the read data itself because the
// macro output is not defined after a write or an idle cycle.

module icn_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  localparam RAM_BITS = DEPTH * WIDTH;
  localparam RAM_FLOP_MAX = 4096;
  localparam MACRO_WORDS = 2048;
  localparam MACRO_BITS = 39;
  localparam MACRO_ADDR_W = 11;
  localparam COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam PAD_W = COLS * MACRO_BITS;

  generate
    if (RAM_BITS <= RAM_FLOP_MAX) begin : g_flops
      reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (en) begin
          if (we) ram_mem_q[addr] <= wdata;
          else rdata <= ram_mem_q[addr];
        end
      end

    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] ram_macro_addr;
      wire [       ROW_W-1:0] ram_row;
      reg  [       PAD_W-1:0] ram_wdata_pad;
      wire [  ROWS*PAD_W-1:0] ram_rdata_all;
      reg  [       ROW_W-1:0] ram_row_q;
      reg                     ram_rd_pending_q;
      reg  [       WIDTH-1:0] ram_hold_q;

      // address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign ram_macro_addr = addr[MACRO_ADDR_W-1:0];
        assign ram_row        = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_full
        assign ram_macro_addr = addr;
        assign ram_row        = 1'b0;
      end else begin : g_short
        assign ram_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign ram_row        = 1'b0;
      end

      always @(*) begin
        ram_wdata_pad            = {PAD_W{1'b0}};
        ram_wdata_pad[WIDTH-1:0] = wdata;
      end

      // macro array
      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;
        wire ram_ce = en && (ram_row == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ram_ce),
              .we_in  (we),
              .addr_in(ram_macro_addr),
              .wd_in  (ram_wdata_pad[col*MACRO_BITS+:MACRO_BITS]),
              .rd_out (ram_rdata_all[(row*COLS+col)*MACRO_BITS+:MACRO_BITS])
          );
        end
      end

      // read data hold
      always @(posedge clk) begin
        ram_rd_pending_q <= en && !we;
        if (en && !we) ram_row_q <= ram_row;
        ram_hold_q <= rdata;
      end

      always @(*) begin
        if (ram_rd_pending_q) rdata = ram_rdata_all[ram_row_q*PAD_W+:WIDTH];
        else rdata = ram_hold_q;
      end
    end
  endgenerate

endmodule
