// Stream filter table and its match. The keys and controls of all filters are flops. In
// the first cycle every filter compares its key with the frame and the hits are registered. In
// the second a binary tree picks the lowest hit, each node carrying the filter number and
// controls of its lower hit, so no index is decoded after the tree.

module icn_qci_match #(
    parameter FILTERS = 128
) (
    input wire clk,
    input wire rst_n,

    // frame in the compare cycle
    input wire       cmp_skip,
    input wire       cmp_stream,
    input wire [6:0] cmp_handle,
    input wire [2:0] cmp_pcp,

    // lowest hit, registered when load is high
    input  wire        tree_load,
    output wire        mt_hit,
    output wire [ 6:0] mt_filter,
    output wire [22:0] mt_ctrl,

    // register access to one filter
    input  wire        reg_key_we,
    input  wire        reg_ctrl_we,
    input  wire [ 6:0] reg_filter,
    input  wire [12:0] reg_key_wdata,
    input  wire [22:0] reg_ctrl_wdata,
    output wire [12:0] reg_key_rdata,
    output wire [22:0] reg_ctrl_rdata
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_qci_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF = FILTERS;
  localparam KW = ICN_QCI_FK_W;
  localparam CW = ICN_QCI_FC_W;
  localparam LEVELS = $clog2(NF);
  localparam FW = (NF > 1) ? LEVELS : 1;

  // the register block refuses a filter number at or above NF
  wire [FW-1:0] reg_index = reg_filter[FW-1:0];

  reg [KW-1:0] mt_key_q [0:NF-1];
  reg [CW-1:0] mt_ctrl_q[0:NF-1];

  // Table
  integer f;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < NF; f = f + 1) begin
        mt_key_q[f]  <= {KW{1'b0}};
        mt_ctrl_q[f] <= {CW{1'b0}};
      end
    end else begin
      if (reg_key_we) mt_key_q[reg_index] <= reg_key_wdata;
      if (reg_ctrl_we) mt_ctrl_q[reg_index] <= reg_ctrl_wdata;
    end
  end

  assign reg_key_rdata  = mt_key_q[reg_index];
  assign reg_ctrl_rdata = mt_ctrl_q[reg_index];

  // Compare
  reg [NF-1:0] mt_hits;
  reg [NF-1:0] mt_hits_q;
  integer k;

  always @(*) begin
    for (k = 0; k < NF; k = k + 1) begin
      mt_hits[k] = !cmp_skip && mt_key_q[k][ICN_QCI_FK_VALID_BIT] &&
          (mt_key_q[k][ICN_QCI_FK_HWILD_BIT] ||
           (cmp_stream && (mt_key_q[k][ICN_QCI_FK_HANDLE_LSB+:7] == cmp_handle))) &&
          (mt_key_q[k][ICN_QCI_FK_PWILD_BIT] || (mt_key_q[k][ICN_QCI_FK_PRI_LSB+:3] == cmp_pcp));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mt_hits_q <= {NF{1'b0}};
    else mt_hits_q <= mt_hits;
  end

  // Lowest-hit tree. Level l has NF >> l nodes; node n of level l covers filters
  // n * 2^l to (n + 1) * 2^l - 1 and carries the low l bits of its hit's number.
  wire [NF-1:0] tr_hit[0:LEVELS];
  wire [NF*LEVELS-1:0] tr_idx[0:LEVELS];
  wire [NF*CW-1:0] tr_ctrl[0:LEVELS];

  genvar lv, nd;
  generate
    for (nd = 0; nd < NF; nd = nd + 1) begin : g_leaf
      assign tr_hit[0][nd] = mt_hits_q[nd];
      assign tr_idx[0][nd*LEVELS+:LEVELS] = {LEVELS{1'b0}};
      assign tr_ctrl[0][nd*CW+:CW] = mt_ctrl_q[nd];
    end

    for (lv = 1; lv <= LEVELS; lv = lv + 1) begin : g_level
      for (nd = 0; nd < (NF >> lv); nd = nd + 1) begin : g_node
        wire lo_hit = tr_hit[lv-1][2*nd];
        wire hi_hit = tr_hit[lv-1][2*nd+1];
        wire [LEVELS-1:0] lo_idx = tr_idx[lv-1][(2*nd)*LEVELS+:LEVELS];
        wire [LEVELS-1:0] hi_idx = tr_idx[lv-1][(2*nd+1)*LEVELS+:LEVELS];
        wire [LEVELS-1:0] pick_idx = lo_hit ? lo_idx : hi_idx;

        assign tr_hit[lv][nd] = lo_hit || hi_hit;
        assign tr_idx[lv][nd*LEVELS+:LEVELS] = pick_idx | ({{(LEVELS - 1) {1'b0}}, !lo_hit} << (lv - 1));
        assign tr_ctrl[lv][nd*CW+:CW] = lo_hit ? tr_ctrl[lv-1][(2*nd)*CW+:CW] :
            tr_ctrl[lv-1][(2*nd+1)*CW+:CW];
      end

      // upper nodes of a level are unused
      for (nd = (NF >> lv); nd < NF; nd = nd + 1) begin : g_pad
        assign tr_hit[lv][nd] = 1'b0;
        assign tr_idx[lv][nd*LEVELS+:LEVELS] = {LEVELS{1'b0}};
        assign tr_ctrl[lv][nd*CW+:CW] = {CW{1'b0}};
      end
    end
  endgenerate

  reg [   6:0] tr_filter;

  always @(*) begin
    tr_filter              = 7'd0;
    tr_filter[LEVELS-1:0] = tr_idx[LEVELS][LEVELS-1:0];
  end

  reg          mt_hit_q;
  reg [   6:0] mt_filter_q;
  reg [CW-1:0] mt_pick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_hit_q    <= 1'b0;
      mt_filter_q <= 7'd0;
      mt_pick_q   <= {CW{1'b0}};
    end else if (tree_load) begin
      mt_hit_q    <= tr_hit[LEVELS][0];
      mt_filter_q <= tr_filter;
      mt_pick_q   <= tr_ctrl[LEVELS][CW-1:0];
    end
  end

  assign mt_hit    = mt_hit_q;
  assign mt_filter = mt_filter_q;
  assign mt_ctrl   = mt_pick_q;

endmodule
