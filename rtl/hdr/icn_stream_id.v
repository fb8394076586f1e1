// Stream identification. The entries sit in flops and every entry compares its key with
// the frame in the first stage. The second stage picks the lowest matching entry through a
// binary tree that carries the entry's handle, so no index has to be turned back into a
// handle. A lookup is taken every cycle and answers exactly two cycles later.

module icn_stream_id #(
    parameter SID_ENTRIES = 128,
    parameter FRER_FUNCS  = 128
) (
    input wire clk,
    input wire rst_n,

    // region 10
    input  wire        cfg_req,
    input  wire        cfg_we,
    // byte lanes of the address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    // lookup
    input  wire        id_valid,
    input  wire [47:0] id_da,
    input  wire [47:0] id_sa,
    input  wire [11:0] id_vid,
    output wire        id_rvalid,
    output wire        id_hit,
    output wire [ 6:0] id_handle
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_frer_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NE = SID_ENTRIES;
  localparam HW = ICN_HANDLE_W;
  localparam LEVELS = $clog2(NE);
  localparam EW = (NE > 1) ? LEVELS : 1;
  localparam [7:0] ENTRY_LIMIT = NE[7:0];
  localparam [7:0] HANDLE_LIMIT = FRER_FUNCS[7:0];

  // Entries
  reg  [  NE-1:0] sid_valid_q;
  reg  [  NE-1:0] sid_type_q;
  reg  [    47:0] sid_mac_q          [0:NE-1];
  reg  [    11:0] sid_vid_q          [0:NE-1];
  reg  [  HW-1:0] sid_handle_q       [0:NE-1];

  // Register decode
  // An entry at or above the table's size and a handle with no FRER function are refused.
  wire [     6:0] cfg_block = cfg_addr[10:4];
  wire [  EW-1:0] cfg_entry = cfg_block[EW-1:0];
  wire [     1:0] cfg_word = cfg_addr[3:2];
  wire            cfg_handle_bad = cfg_we && (cfg_word == ICN_SID_REG_CTRL) &&
      ({1'b0, cfg_wdata[8+:HW]} >= HANDLE_LIMIT);
  wire            cfg_bad = cfg_addr[11] || (cfg_word == 2'd3) || ({1'b0, cfg_block} >= ENTRY_LIMIT) ||
      cfg_handle_bad;

  reg             sid_ack_q;
  reg             sid_err_q;
  reg  [    31:0] sid_rdata_q;
  reg  [    31:0] sid_read_value;
  reg             sid_hwr_q;
  reg  [  EW-1:0] sid_hwr_entry_q;
  reg  [  HW-1:0] sid_hwr_handle_q;

  always @(*) begin
    case (cfg_word)
      ICN_SID_REG_MAC_LO: sid_read_value = sid_mac_q[cfg_entry][31:0];
      ICN_SID_REG_MAC_HI: sid_read_value = {4'd0, sid_vid_q[cfg_entry], sid_mac_q[cfg_entry][47:32]};
      ICN_SID_REG_CTRL:
      sid_read_value = {
        17'd0, sid_handle_q[cfg_entry], 6'd0, sid_type_q[cfg_entry], sid_valid_q[cfg_entry]
      };
      default: sid_read_value = 32'd0;
    endcase
  end

  integer entry_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sid_ack_q   <= 1'b0;
      sid_err_q   <= 1'b0;
      sid_rdata_q <= 32'd0;
      sid_valid_q <= {NE{1'b0}};
      sid_type_q  <= {NE{1'b0}};
      for (entry_idx = 0; entry_idx < NE; entry_idx = entry_idx + 1) begin
        sid_mac_q[entry_idx]    <= 48'd0;
        sid_vid_q[entry_idx]    <= 12'd0;
        sid_handle_q[entry_idx] <= {HW{1'b0}};
      end
    end else begin
      sid_ack_q <= cfg_req;
      if (cfg_req) begin
        sid_err_q   <= cfg_bad;
        sid_rdata_q <= (cfg_we || cfg_bad) ? 32'd0 : sid_read_value;
        if (cfg_we && !cfg_bad) begin
          case (cfg_word)
            ICN_SID_REG_MAC_LO: sid_mac_q[cfg_entry][31:0] <= cfg_wdata;
            ICN_SID_REG_MAC_HI: begin
              sid_mac_q[cfg_entry][47:32] <= cfg_wdata[15:0];
              sid_vid_q[cfg_entry]        <= cfg_wdata[27:16];
            end
            default: begin
              sid_valid_q[cfg_entry] <= cfg_wdata[0];
              sid_type_q[cfg_entry]  <= cfg_wdata[1];
            end
          endcase
        end
      end
      if (sid_hwr_q) sid_handle_q[sid_hwr_entry_q] <= sid_hwr_handle_q;
    end
  end

  // The handle is read a cycle after the compare, so its write lands a cycle after the valid
  // bit's, and every lookup sees one version of the entry.
  wire sid_hwr = cfg_req && cfg_we && !cfg_bad && (cfg_word == ICN_SID_REG_CTRL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sid_hwr_q        <= 1'b0;
      sid_hwr_entry_q  <= {EW{1'b0}};
      sid_hwr_handle_q <= {HW{1'b0}};
    end else begin
      sid_hwr_q <= sid_hwr;
      if (sid_hwr) begin
        sid_hwr_entry_q  <= cfg_entry;
        sid_hwr_handle_q <= cfg_wdata[8+:HW];
      end
    end
  end

  assign cfg_ack   = sid_ack_q;
  assign cfg_err   = sid_err_q;
  assign cfg_rdata = sid_rdata_q;

  // Stage 1: every entry against the frame
  reg          sid_s1_valid_q;
  reg [NE-1:0] sid_s1_match_q;

  genvar cmp_idx;
  generate
    for (cmp_idx = 0; cmp_idx < NE; cmp_idx = cmp_idx + 1) begin : g_cmp
      wire [47:0] key = sid_type_q[cmp_idx] ? id_sa : id_da;
      wire        match = sid_valid_q[cmp_idx] && (key == sid_mac_q[cmp_idx])
          && (id_vid == sid_vid_q[cmp_idx]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) sid_s1_match_q[cmp_idx] <= 1'b0;
        else if (id_valid) sid_s1_match_q[cmp_idx] <= match;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sid_s1_valid_q <= 1'b0;
    else sid_s1_valid_q <= id_valid;
  end

  // Stage 2: lowest match. Level l holds NE >> l nodes, each a hit and the handle of its
  // lowest hit, and a node prefers its lower child.
  wire [NE-1:0] tree_hit[0:LEVELS];
  wire [NE*HW-1:0] tree_handle[0:LEVELS];

  genvar level, node;
  generate
    for (node = 0; node < NE; node = node + 1) begin : g_leaf
      assign tree_hit[0][node]             = sid_s1_match_q[node];
      assign tree_handle[0][HW*node+:HW] = sid_handle_q[node];
    end

    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = NE >> level;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire low_hit = tree_hit[level-1][2*node];
        assign tree_hit[level][node] = low_hit || tree_hit[level-1][2*node+1];
        assign tree_handle[level][HW*node+:HW] = low_hit ?
            tree_handle[level-1][HW*(2*node)+:HW] : tree_handle[level-1][HW*(2*node+1)+:HW];
      end
      // upper nodes of a level are not used
      assign tree_hit[level][NE-1:NODES] = {(NE - NODES) {1'b0}};
      assign tree_handle[level][NE*HW-1:NODES*HW] = {((NE - NODES) * HW) {1'b0}};
    end
  endgenerate

  reg          sid_s2_valid_q;
  reg          sid_s2_hit_q;
  reg [HW-1:0] sid_s2_handle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sid_s2_valid_q  <= 1'b0;
      sid_s2_hit_q    <= 1'b0;
      sid_s2_handle_q <= {HW{1'b0}};
    end else begin
      sid_s2_valid_q <= sid_s1_valid_q;
      if (sid_s1_valid_q) begin
        sid_s2_hit_q    <= tree_hit[LEVELS][0];
        sid_s2_handle_q <= tree_hit[LEVELS][0] ? tree_handle[LEVELS][HW-1:0] : {HW{1'b0}};
      end
    end
  end

  assign id_rvalid = sid_s2_valid_q;
  assign id_hit    = sid_s2_hit_q;
  assign id_handle = sid_s2_handle_q;

endmodule
