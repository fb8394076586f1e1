// One-read, one-write RAM wrapper, one cycle read latency, read data held until the next
// read. A read of the word being written on the same edge returns the old word.
// Arrays of up to 4,096 bits are flops, larger ones are tiled from fakeregfile_128x64
// macros, and the wrapper holds the read data because the macro output is not defined
// after a cycle without a read.

module icn_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  localparam RAM_BITS = DEPTH * WIDTH;
  localparam RAM_FLOP_MAX = 4096;
  localparam MACRO_WORDS = 128;
  localparam MACRO_BITS = 64;
  localparam MACRO_ADDR_W = 7;
  localparam COLS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam ROWS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam PAD_W = COLS * MACRO_BITS;

  generate
    if (RAM_BITS <= RAM_FLOP_MAX) begin : g_flops
      reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) ram_mem_q[wr_addr] <= wr_data;
        if (rd_en) rd_data <= ram_mem_q[rd_addr];
      end

    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] ram_wr_macro_addr;
      wire [MACRO_ADDR_W-1:0] ram_rd_macro_addr;
      wire [       ROW_W-1:0] ram_wr_row;
      wire [       ROW_W-1:0] ram_rd_row;
      reg  [       PAD_W-1:0] ram_wr_data_pad;
      wire [  ROWS*PAD_W-1:0] ram_rd_data_all;
      reg  [       ROW_W-1:0] ram_rd_row_q;
      reg                     ram_rd_pending_q;
      reg  [       WIDTH-1:0] ram_hold_q;

      // address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign ram_wr_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign ram_rd_macro_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign ram_wr_row        = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign ram_rd_row        = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_full
        assign ram_wr_macro_addr = wr_addr;
        assign ram_rd_macro_addr = rd_addr;
        assign ram_wr_row        = 1'b0;
        assign ram_rd_row        = 1'b0;
      end else begin : g_short
        assign ram_wr_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign ram_rd_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign ram_wr_row        = 1'b0;
        assign ram_rd_row        = 1'b0;
      end

      always @(*) begin
        ram_wr_data_pad            = {PAD_W{1'b0}};
        ram_wr_data_pad[WIDTH-1:0] = wr_data;
      end

      // macro array
      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;
        wire ram_wen = wr_en && (ram_wr_row == ROW_ID);
        wire ram_ren = rd_en && (ram_rd_row == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (ram_wen),
              .waddr_in (ram_wr_macro_addr),
              .wdata_in (ram_wr_data_pad[col*MACRO_BITS+:MACRO_BITS]),
              .wmask_in ({MACRO_BITS{1'b1}}),
              .rclk     (clk),
              .ren_in   (ram_ren),
              .raddr_in (ram_rd_macro_addr),
              .rdata_out(ram_rd_data_all[(row*COLS+col)*MACRO_BITS+:MACRO_BITS])
          );
        end
      end

      // read data hold
      always @(posedge clk) begin
        ram_rd_pending_q <= rd_en;
        if (rd_en) ram_rd_row_q <= ram_rd_row;
        ram_hold_q <= rd_data;
      end

      always @(*) begin
        if (ram_rd_pending_q) rd_data = ram_rd_data_all[ram_rd_row_q*PAD_W+:WIDTH];
        else rd_data = ram_hold_q;
      end
    end
  endgenerate

endmodule
