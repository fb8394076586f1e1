// Frame records and reference counts of the queue manager, both under the head cell.
// The frame record (tail and cell count) is written by a frame's first enqueue and read by its
// releases, in S1. Reference counts are packed sixteen to a row, read in S1 and rewritten in S2.
// A row written in S2 while the next operation reads it in S1 is forwarded from the write
// register, so back-to-back releases of one frame see each other and the last one is found once.

module icn_bqm_qm_refs #(
    parameter CELLS = 1536
) (
    input wire clk,
    input wire rst_n,

    // S1
    input wire        s1_rel,
    input wire        s1_enq_first,
    input wire [10:0] s1_cell,
    input wire [10:0] s1_tail,
    input wire [ 3:0] s1_ncells,

    // S2
    input  wire        s2_rel,
    input  wire        s2_enq_first,
    input  wire [10:0] s2_cell,
    input  wire [ 3:0] s2_refs,
    output wire [10:0] s2_frame_tail,
    output wire [ 3:0] s2_frame_ncells,
    output wire [ 3:0] s2_refs_now,
    output wire        s2_rel_last
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CW = ICN_CELL_W;
  localparam NCW = 4;
  localparam ROW_W = CW - NCW;
  localparam REF_ROWS = (CELLS + (1 << NCW) - 1) >> NCW;
  localparam ROW_BITS = NCW << NCW;
  localparam CELL_AW = $clog2(CELLS);
  localparam ROW_AW = (REF_ROWS > 1) ? $clog2(REF_ROWS) : 1;

  // Frame records
  wire s1_access = s1_rel || s1_enq_first;

  icn_ram_sp #(
      .DEPTH (CELLS),
      .WIDTH (CW + NCW),
      .ADDR_W(CELL_AW)
  ) u_frame_ram (
      .clk  (clk),
      .en   (s1_access),
      .we   (s1_enq_first),
      .addr (s1_cell[CELL_AW-1:0]),
      .wdata({s1_ncells, s1_tail}),
      .rdata({s2_frame_ncells, s2_frame_tail})
  );

  // Reference count rows
  wire [   ROW_W-1:0] s1_row = s1_cell[CW-1:NCW];
  wire [   ROW_W-1:0] s2_row = s2_cell[CW-1:NCW];
  wire [     NCW-1:0] s2_slot = s2_cell[NCW-1:0];
  wire                s2_write = s2_rel || s2_enq_first;
  wire [ROW_BITS-1:0] row_rdata;

  reg                 fwd_q;
  reg  [ROW_BITS-1:0] row_written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fwd_q <= 1'b0;
    else fwd_q <= s1_access && s2_write && (s1_row == s2_row);
  end

  wire [ROW_BITS-1:0] row_now = fwd_q ? row_written_q : row_rdata;
  wire [     NCW-1:0] refs_now = row_now[NCW*s2_slot+:NCW];
  wire [     NCW-1:0] refs_value = s2_rel ? refs_now - 1'b1 : s2_refs;

  reg  [ROW_BITS-1:0] row_new;

  always @(*) begin
    row_new                   = row_now;
    row_new[NCW*s2_slot+:NCW] = refs_value;
  end

  icn_ram_1r1w #(
      .DEPTH (REF_ROWS),
      .WIDTH (ROW_BITS),
      .ADDR_W(ROW_AW)
  ) u_refs_ram (
      .clk    (clk),
      .wr_en  (s2_write),
      .wr_addr(s2_row[ROW_AW-1:0]),
      .wr_data(row_new),
      .rd_en  (s1_access),
      .rd_addr(s1_row[ROW_AW-1:0]),
      .rd_data(row_rdata)
  );

  always @(posedge clk) begin
    if (s2_write) row_written_q <= row_new;
  end

  assign s2_refs_now = refs_now;
  assign s2_rel_last = s2_rel && (refs_now == {{(NCW - 1) {1'b0}}, 1'b1});

endmodule
