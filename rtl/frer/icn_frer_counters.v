// Recovery counters: eight 32-bit counters per function in one row of a register file. An
// event reads its row, adds one to each counter it names and the number of lost positions to
// LOST, and writes the row back two cycles later. The two rows written last are forwarded, so
// events may come every cycle. A register read is an event with nothing to add, taken when no
// counting event waits, so it is ordered with the counts around it.

module icn_frer_counters #(
    parameter FUNCS = 128
) (
    input wire clk,
    input wire rst_n,

    // counting event
    input wire        ev_valid,
    input wire [ 6:0] ev_fn,
    input wire        ev_clear,
    input wire [ 7:0] ev_inc,
    input wire [31:0] ev_lost,

    // register read
    input  wire        rd_req,
    output wire        rd_gnt,
    input  wire [ 6:0] rd_fn,
    input  wire [ 2:0] rd_sel,
    output wire        rd_valid,
    output wire [31:0] rd_data,

    output wire idle
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_frer_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NC = ICN_FRER_COUNTERS;
  localparam ROW_W = 32 * NC;

  // C0: take the event or the read, count the lost positions
  wire cnt_take_rd = rd_req && !ev_valid;

  assign rd_gnt = cnt_take_rd;

  // lost positions summed as a tree of pairs
  wire [31:0] cnt_sum1 = ev_lost;
  wire [31:0] cnt_sum2;
  wire [23:0] cnt_sum4;
  wire [15:0] cnt_sum8;
  wire [ 9:0] cnt_sum16;
  wire [ 5:0] cnt_lost_sum;

  genvar pair;
  generate
    for (pair = 0; pair < 16; pair = pair + 1) begin : g_sum2
      assign cnt_sum2[2*pair+:2] = {1'b0, cnt_sum1[2*pair]} + {1'b0, cnt_sum1[2*pair+1]};
    end
    for (pair = 0; pair < 8; pair = pair + 1) begin : g_sum4
      assign cnt_sum4[3*pair+:3] = {1'b0, cnt_sum2[4*pair+:2]} + {1'b0, cnt_sum2[4*pair+2+:2]};
    end
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_sum8
      assign cnt_sum8[4*pair+:4] = {1'b0, cnt_sum4[6*pair+:3]} + {1'b0, cnt_sum4[6*pair+3+:3]};
    end
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_sum16
      assign cnt_sum16[5*pair+:5] = {1'b0, cnt_sum8[8*pair+:4]} + {1'b0, cnt_sum8[8*pair+4+:4]};
    end
  endgenerate

  assign cnt_lost_sum = {1'b0, cnt_sum16[4:0]} + {1'b0, cnt_sum16[9:5]};

  reg       c1_valid_q;
  reg       c1_read_q;
  reg [6:0] c1_fn_q;
  reg       c1_clear_q;
  reg [7:0] c1_inc_q;
  reg [5:0] c1_lost_q;
  reg [2:0] c1_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_read_q  <= 1'b0;
      c1_fn_q    <= 7'd0;
      c1_clear_q <= 1'b0;
      c1_inc_q   <= 8'd0;
      c1_lost_q  <= 6'd0;
      c1_sel_q   <= 3'd0;
    end else begin
      c1_valid_q <= ev_valid || cnt_take_rd;
      c1_read_q  <= cnt_take_rd;
      c1_fn_q    <= ev_valid ? ev_fn : rd_fn;
      c1_clear_q <= ev_valid && ev_clear;
      c1_inc_q   <= ev_valid ? ev_inc : 8'd0;
      c1_lost_q  <= ev_valid ? cnt_lost_sum : 6'd0;
      c1_sel_q   <= rd_sel;
    end
  end

  wire [ROW_W-1:0] cnt_rd_row;
  reg              c2_valid_q;
  reg              c2_write_q;
  localparam FW = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  reg  [      6:0] c2_fn_q;
  reg  [ROW_W-1:0] c2_row_q;
  reg              c3_valid_q;
  reg  [      6:0] c3_fn_q;
  reg  [ROW_W-1:0] c3_row_q;

  icn_ram_1r1w #(
      .DEPTH (FUNCS),
      .WIDTH (ROW_W),
      .ADDR_W(FW)
  ) u_count_ram (
      .clk    (clk),
      .wr_en  (c2_write_q),
      .wr_addr(c2_fn_q[FW-1:0]),
      .wr_data(c2_row_q),
      .rd_en  (ev_valid || cnt_take_rd),
      .rd_addr(ev_valid ? ev_fn[FW-1:0] : rd_fn[FW-1:0]),
      .rd_data(cnt_rd_row)
  );

  // C1: the row as it stands after the events ahead, plus this event's counts
  wire [ROW_W-1:0] c1_old = (c2_valid_q && (c2_fn_q == c1_fn_q)) ? c2_row_q :
      (c3_valid_q && (c3_fn_q == c1_fn_q)) ? c3_row_q : cnt_rd_row;

  reg [ROW_W-1:0] c1_new;
  integer         cnt_idx;
  always @(*) begin
    for (cnt_idx = 0; cnt_idx < NC; cnt_idx = cnt_idx + 1) begin
      if (c1_clear_q) c1_new[32*cnt_idx+:32] = 32'd0;
      else if (cnt_idx == ICN_FRER_CNT_LOST)
        c1_new[32*cnt_idx+:32] = c1_old[32*cnt_idx+:32] + {26'd0, c1_lost_q};
      else c1_new[32*cnt_idx+:32] = c1_old[32*cnt_idx+:32] + {31'd0, c1_inc_q[cnt_idx]};
    end
  end

  reg        rd_valid_q;
  reg [31:0] rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q <= 1'b0;
      c2_write_q <= 1'b0;
      c2_fn_q    <= 7'd0;
      c3_valid_q <= 1'b0;
      c3_fn_q    <= 7'd0;
      rd_valid_q <= 1'b0;
      rd_data_q  <= 32'd0;
    end else begin
      c2_valid_q <= c1_valid_q;
      c2_write_q <= c1_valid_q && !c1_read_q;
      c2_fn_q    <= c1_fn_q;
      c3_valid_q <= c2_valid_q;
      c3_fn_q    <= c2_fn_q;
      rd_valid_q <= c1_valid_q && c1_read_q;
      if (c1_valid_q && c1_read_q) rd_data_q <= c1_old[32*c1_sel_q+:32];
    end
  end

  always @(posedge clk) begin
    if (c1_valid_q) c2_row_q <= c1_new;
    if (c2_valid_q) c3_row_q <= c2_row_q;
  end

  assign rd_valid = rd_valid_q;
  assign rd_data  = rd_data_q;
  assign idle     = !c1_valid_q && !c2_valid_q;

endmodule
