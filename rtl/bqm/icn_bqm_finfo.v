// Frame info under each head cell: the header result in one lane and the frame length with its
// generated FRER number in another, so the header pipeline and the enqueue write them at different times without a
// write mask. The length write from the queue manager has the port to itself in its cycle.
// Header writes, frame-end reads and reader reads share the rest one per cycle, and read
// data comes back three cycles after the grant.

module icn_bqm_finfo #(
    parameter BUF_CELLS = 1536
) (
    input wire clk,
    input wire rst_n,
    input wire enable,

    input  wire        fi_hdr_valid,
    output wire        fi_hdr_ready,
    input  wire [10:0] fi_hdr_cell,
    input  wire [86:0] fi_hdr_data,

    input  wire        fe_fi_req,
    input  wire [10:0] fe_fi_cell,
    output wire        fe_fi_gnt,
    output wire        fe_fi_rvalid,

    input  wire [     28:0] rd_fi_req,
    input  wire [29*11-1:0] rd_fi_cell,
    output wire [     28:0] rd_fi_gnt,
    output wire [     28:0] rd_fi_rvalid,

    output wire [86:0] fi_rd_hdr,
    output wire [10:0] fi_rd_len,
    output wire [16:0] fi_rd_gen,

    input wire        len_wr_valid,
    input wire [10:0] len_wr_cell,
    input wire [10:0] len_wr_len,
    input wire [16:0] len_wr_gen
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_hdr_result.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NC = ICN_NUM_READERS;
  localparam CELL_AW = $clog2(BUF_CELLS);

  // Clients: header write in bit 0, frame-end read in bit 1, readers in bits 30:2
  wire [NC+1:0] fi_gnt;
  wire [NC+1:0] fi_pick_q;

  icn_bqm_pick #(
      .N(NC + 2)
  ) u_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .hold  (len_wr_valid),
      .req   ({rd_fi_req, fe_fi_req, fi_hdr_valid}),
      .gnt   (fi_gnt),
      .pick_q(fi_pick_q)
  );

  assign fi_hdr_ready = fi_gnt[0];
  assign fe_fi_gnt    = fi_gnt[1];
  assign rd_fi_gnt    = fi_gnt[NC+1:2];

  wire [ICN_CELL_W-1:0] client_cell;

  icn_bqm_sel #(
      .N(NC + 2),
      .W(ICN_CELL_W)
  ) u_sel_cell (
      .sel (fi_pick_q),
      .data({rd_fi_cell, fe_fi_cell, fi_hdr_cell}),
      .out (client_cell)
  );

  // Access stage
  reg                   acc_hdr_en_q;
  reg                   acc_len_en_q;
  reg                   acc_hdr_we_q;
  reg                   acc_len_we_q;
  reg  [ICN_CELL_W-1:0] acc_cell_q;
  reg  [ ICN_HDR_W-1:0] acc_hdr_q;
  reg  [ICN_LEN_W+16:0] acc_len_q;
  reg  [          NC:0] acc_reader_q;

  wire                  sel_read = |fi_gnt[NC+1:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_hdr_en_q <= 1'b0;
      acc_len_en_q <= 1'b0;
      acc_hdr_we_q <= 1'b0;
      acc_len_we_q <= 1'b0;
      acc_reader_q <= {(NC + 1) {1'b0}};
    end else begin
      acc_hdr_en_q <= fi_gnt[0] || sel_read;
      acc_len_en_q <= len_wr_valid || sel_read;
      acc_hdr_we_q <= fi_gnt[0];
      acc_len_we_q <= len_wr_valid;
      acc_reader_q <= fi_gnt[NC+1:1];
    end
  end

  always @(posedge clk) begin
    acc_cell_q <= len_wr_valid ? len_wr_cell : client_cell;
    acc_hdr_q  <= fi_hdr_data;
    acc_len_q  <= {len_wr_gen, len_wr_len};
  end

  wire [ ICN_HDR_W-1:0] hdr_rdata;
  wire [ICN_LEN_W+16:0] len_rdata;

  icn_ram_sp #(
      .DEPTH (BUF_CELLS),
      .WIDTH (ICN_HDR_W),
      .ADDR_W(CELL_AW)
  ) u_hdr_ram (
      .clk  (clk),
      .en   (acc_hdr_en_q),
      .we   (acc_hdr_we_q),
      .addr (acc_cell_q[CELL_AW-1:0]),
      .wdata(acc_hdr_q),
      .rdata(hdr_rdata)
  );

  icn_ram_sp #(
      .DEPTH (BUF_CELLS),
      .WIDTH (ICN_LEN_W + 17),
      .ADDR_W(CELL_AW)
  ) u_len_ram (
      .clk  (clk),
      .en   (acc_len_en_q),
      .we   (acc_len_we_q),
      .addr (acc_cell_q[CELL_AW-1:0]),
      .wdata(acc_len_q),
      .rdata(len_rdata)
  );

  // Read return and output stages
  reg [          NC:0] ret_reader_q;
  reg [          NC:0] out_rvalid_q;
  reg [ ICN_HDR_W-1:0] out_hdr_q;
  reg [ICN_LEN_W+16:0] out_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_reader_q <= {(NC + 1) {1'b0}};
      out_rvalid_q <= {(NC + 1) {1'b0}};
    end else begin
      ret_reader_q <= acc_reader_q;
      out_rvalid_q <= ret_reader_q;
    end
  end

  always @(posedge clk) begin
    if (|ret_reader_q) begin
      out_hdr_q <= hdr_rdata;
      out_len_q <= len_rdata;
    end
  end

  assign fe_fi_rvalid = out_rvalid_q[0];
  assign rd_fi_rvalid = out_rvalid_q[NC:1];
  assign fi_rd_hdr    = out_hdr_q;
  assign fi_rd_len    = out_len_q[ICN_LEN_W-1:0];
  assign fi_rd_gen    = out_len_q[ICN_LEN_W+:17];

endmodule
