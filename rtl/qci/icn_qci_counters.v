// Filter counters: one 192-bit row of six 32-bit counters per filter. An event reads its row
// (C0), registers it (C1) and writes it back incremented (C2). Events come from frames, which
// are at least four cycles apart, so a row is never read while its last write is pending. A
// register read takes a cycle without an event.

module icn_qci_counters #(
    parameter FILTERS = 128
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // count event
    input wire       ev_valid,
    input wire [6:0] ev_filter,
    input wire [5:0] ev_inc,

    // register read
    input  wire        rd_req,
    input  wire [ 6:0] rd_filter,
    input  wire [ 2:0] rd_sel,
    output wire        rd_gnt,
    output wire        rd_valid,
    output wire [31:0] rd_data
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_qci_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NC = ICN_QCI_COUNTERS;
  localparam CW = ICN_QCI_CNT_W;
  localparam RW = NC * CW;
  localparam FW = (FILTERS > 1) ? $clog2(FILTERS) : 1;
  localparam integer LAST_INDEX = FILTERS - 1;
  localparam [6:0] LAST_ROW = LAST_INDEX[6:0];

  // Init walk
  reg       ct_walk_q;
  reg [6:0] ct_walk_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_walk_q     <= 1'b1;
      ct_walk_row_q <= 7'd0;
    end else if (ct_walk_q) begin
      ct_walk_row_q <= ct_walk_row_q + 7'd1;
      if (ct_walk_row_q == LAST_ROW) ct_walk_q <= 1'b0;
    end
  end

  assign init_done = !ct_walk_q;

  // C0: read
  wire          ct_rd_en = ev_valid || rd_gnt;
  wire [   6:0] ct_rd_row = ev_valid ? ev_filter : rd_filter;
  wire [RW-1:0] ct_row;
  reg           ct_c2_valid_q;
  reg  [   6:0] ct_c2_row_q;
  reg  [NC-1:0] ct_c2_inc_q;
  reg  [RW-1:0] ct_c2_data_q;
  wire          ct_wr_en = ct_walk_q || ct_c2_valid_q;
  wire [   6:0] ct_wr_row = ct_walk_q ? ct_walk_row_q : ct_c2_row_q;
  reg  [RW-1:0] ct_wr_data;

  assign rd_gnt = rd_req && !ev_valid && !ct_walk_q;

  icn_ram_1r1w #(
      .DEPTH (FILTERS),
      .WIDTH (RW),
      .ADDR_W(FW)
  ) u_count_ram (
      .clk    (clk),
      .wr_en  (ct_wr_en),
      .wr_addr(ct_wr_row[FW-1:0]),
      .wr_data(ct_wr_data),
      .rd_en  (ct_rd_en),
      .rd_addr(ct_rd_row[FW-1:0]),
      .rd_data(ct_row)
  );

  // C1: register the row, or pick the counter for a register read
  reg         ct_c1_valid_q;
  reg  [ 6:0] ct_c1_row_q;
  reg  [NC-1:0] ct_c1_inc_q;
  reg         ct_c1_read_q;
  reg  [ 2:0] ct_c1_sel_q;
  reg         ct_rd_valid_q;
  reg  [31:0] ct_rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_c1_valid_q <= 1'b0;
      ct_c1_row_q   <= 7'd0;
      ct_c1_inc_q   <= {NC{1'b0}};
      ct_c1_read_q  <= 1'b0;
      ct_c1_sel_q   <= 3'd0;
      ct_c2_valid_q <= 1'b0;
      ct_c2_row_q   <= 7'd0;
      ct_c2_inc_q   <= {NC{1'b0}};
      ct_c2_data_q  <= {RW{1'b0}};
      ct_rd_valid_q <= 1'b0;
      ct_rd_data_q  <= 32'd0;
    end else begin
      ct_c1_valid_q <= ev_valid;
      ct_c1_row_q   <= ev_filter;
      ct_c1_inc_q   <= ev_inc;
      ct_c1_read_q  <= rd_gnt;
      ct_c1_sel_q   <= rd_sel;

      ct_c2_valid_q <= ct_c1_valid_q;
      ct_c2_row_q   <= ct_c1_row_q;
      ct_c2_inc_q   <= ct_c1_inc_q;
      if (ct_c1_valid_q) ct_c2_data_q <= ct_row;

      ct_rd_valid_q <= ct_c1_read_q;
      if (ct_c1_read_q) ct_rd_data_q <= ct_row[CW*ct_c1_sel_q+:CW];
    end
  end

  // C2: increment and write
  integer c;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      ct_wr_data[CW*c+:CW] = ct_walk_q ? {CW{1'b0}} :
          ct_c2_data_q[CW*c+:CW] + {{(CW - 1) {1'b0}}, ct_c2_inc_q[c]};
    end
  end

  assign rd_valid = ct_rd_valid_q;
  assign rd_data  = ct_rd_data_q;

endmodule
