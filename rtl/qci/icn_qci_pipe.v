// Qci pipeline. M0 reads the meter's settings and buckets, M1 registers them, M2 samples the
// filter and gate state, M3 decides the blocked, maximum SDU and gate checks and updates the
// filter and gate latches and the octet allowances, and the meter datapath runs from M2 to M5,
// where the bucket word is written back and the result and counter event leave. Nothing
// stalls. The entry rules keep two operations of one meter apart, and the latches need none
// because only M3 reads and writes them and operations enter at least one cycle apart.

module icn_qci_pipe #(
    parameter FILTERS = 128,
    parameter GATES   = 16,
    parameter METERS  = 64
) (
    input wire clk,
    input wire rst_n,

    // operation entering M0
    input wire        op_valid,
    input wire [ 2:0] op_kind,
    input wire        op_meter_use,
    input wire [ 5:0] op_meter,
    input wire        op_hit,
    input wire [ 6:0] op_filter,
    input wire [22:0] op_ctrl,
    input wire        op_dei,
    input wire [10:0] op_len,
    input wire [ 3:0] op_port,
    input wire [ 6:0] op_index,
    input wire [ 2:0] op_field,
    input wire [31:0] op_wdata,

    // meter operations in M0 to M4
    output wire [   4:0] busy_valid,
    output wire [5*6-1:0] busy_meter,

    // gates as shown by the gate engine
    input wire [   GATES-1:0] gate_open,
    input wire [ GATES*4-1:0] gate_ipv,
    input wire [   GATES-1:0] gate_oct_valid,
    input wire [GATES*28-1:0] gate_oct,
    input wire [   GATES-1:0] gate_new,
    input wire [   GATES-1:0] gate_inv_en,
    input wire [   GATES-1:0] gate_oct_en,
    input wire [15*24-1:0] cfg_pcp_map,

    // frame result
    output wire       res_valid,
    output wire       res_drop,
    output wire [4:0] res_reason,
    output wire       res_remap,
    output wire [2:0] res_class,

    // counter event
    output wire       ev_valid,
    output wire [6:0] ev_filter,
    output wire [5:0] ev_inc,

    // register operation done
    output wire        sw_done,
    output wire [31:0] sw_rdata,

    // latched states
    output wire [127:0] filter_blocked,
    output wire [GATES-1:0] gate_inv,
    output wire [GATES-1:0] gate_octx
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_drop_reasons.vh"
  `include "icn_qci_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NG = GATES;
  localparam GW = $clog2(NG);
  localparam NF = FILTERS;
  localparam FW = (FILTERS > 1) ? $clog2(FILTERS) : 1;
  localparam MW = (METERS > 1) ? $clog2(METERS) : 1;
  localparam OW = ICN_QCI_OCT_W;
  localparam OPW = 3 + 1 + 6 + 1 + 7 + 23 + 1 + 11 + 4 + 7 + 3 + 32;

  // Operation record carried from M0 to M5
  localparam R_KIND = 0;
  localparam R_USE = 3;
  localparam R_METER = 4;
  localparam R_HIT = 10;
  localparam R_FILTER = 11;
  localparam R_CTRL = 18;
  localparam R_DEI = 41;
  localparam R_LEN = 42;
  localparam R_PORT = 53;
  localparam R_INDEX = 57;
  localparam R_FIELD = 64;
  localparam R_WDATA = 67;

  wire [OPW-1:0] op_rec = {
    op_wdata,
    op_field,
    op_index,
    op_port,
    op_len,
    op_dei,
    op_ctrl,
    op_filter,
    op_hit,
    op_meter,
    op_meter_use,
    op_kind
  };

  reg [OPW-1:0] rec_q[0:5];
  reg [5:0] vld_q;

  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= 6'd0;
      for (s = 0; s < 6; s = s + 1) rec_q[s] <= {OPW{1'b0}};
    end else begin
      vld_q <= {vld_q[4:0], op_valid};
      rec_q[0] <= op_rec;
      for (s = 1; s < 6; s = s + 1) rec_q[s] <= rec_q[s-1];
    end
  end

  genvar st;
  generate
    for (st = 0; st < 5; st = st + 1) begin : g_busy
      assign busy_valid[st] = vld_q[st] && rec_q[st][R_USE];
      assign busy_meter[6*st+:6] = rec_q[st][R_METER+:6];
    end
  endgenerate

  // Meter RAMs: read in M0, settings written in M3, buckets in M5
  wire        mc_wr_en;
  wire [91:0] mc_wr;
  wire [91:0] mc_rd;
  wire        ms_wr_en;
  wire [72:0] ms_wr;
  wire [72:0] ms_rd;
  wire        ram_rd_en = vld_q[0] && rec_q[0][R_USE];

  icn_ram_1r1w #(
      .DEPTH (METERS),
      .WIDTH (ICN_QCI_MC_W),
      .ADDR_W(MW)
  ) u_cfg_ram (
      .clk    (clk),
      .wr_en  (mc_wr_en),
      .wr_addr(rec_q[3][R_METER+:MW]),
      .wr_data(mc_wr),
      .rd_en  (ram_rd_en),
      .rd_addr(rec_q[0][R_METER+:MW]),
      .rd_data(mc_rd)
  );

  icn_ram_1r1w #(
      .DEPTH (METERS),
      .WIDTH (ICN_QCI_MS_W),
      .ADDR_W(MW)
  ) u_bucket_ram (
      .clk    (clk),
      .wr_en  (ms_wr_en),
      .wr_addr(rec_q[5][R_METER+:MW]),
      .wr_data(ms_wr),
      .rd_en  (ram_rd_en),
      .rd_addr(rec_q[0][R_METER+:MW]),
      .rd_data(ms_rd)
  );

  reg [91:0] m2_cfg_q;
  reg [72:0] m2_st_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_cfg_q <= 92'd0;
      m2_st_q  <= 73'd0;
    end else if (vld_q[1] && rec_q[1][R_USE]) begin
      m2_cfg_q <= mc_rd;
      m2_st_q  <= ms_rd;
    end
  end

  // M2: filter and gate state of the frame
  wire [  OPW-1:0] m2 = rec_q[2];
  wire [    6:0] m2_filter = m2[R_FILTER+:7];
  wire [    3:0] m2_gate = m2[R_CTRL+ICN_QCI_FC_GATE_LSB+:4];
  // the register block refuses a gate number at or above NG
  wire [   GW-1:0] m2_gate_index = m2_gate[GW-1:0];

  reg  [   NF-1:0] pp_blocked_q;
  reg  [   NG-1:0] pp_inv_q;
  reg  [   NG-1:0] pp_octx_q;
  reg  [   OW-1:0] pp_rem_q      [0:NG-1];

  reg              m3_blocked_q;
  reg              m3_open_q;
  reg  [      3:0] m3_ipv_q;
  reg              m3_oct_valid_q;
  reg  [   OW-1:0] m3_rem_q;
  reg              m3_inv_q;
  reg              m3_octx_q;
  reg              m3_inv_en_q;
  reg              m3_oct_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m3_blocked_q   <= 1'b0;
      m3_open_q      <= 1'b0;
      m3_ipv_q       <= 4'd0;
      m3_oct_valid_q <= 1'b0;
      m3_rem_q       <= {OW{1'b0}};
      m3_inv_q       <= 1'b0;
      m3_octx_q      <= 1'b0;
      m3_inv_en_q    <= 1'b0;
      m3_oct_en_q    <= 1'b0;
    end else begin
      m3_blocked_q   <= pp_blocked_q[m2_filter[FW-1:0]];
      m3_open_q      <= gate_open[m2_gate_index];
      m3_ipv_q       <= gate_ipv[4*m2_gate_index+:4];
      m3_oct_valid_q <= gate_oct_valid[m2_gate_index];
      // an entry that starts in this cycle has a full allowance
      m3_rem_q       <= gate_new[m2_gate_index] ? gate_oct[OW*m2_gate_index+:OW] :
          pp_rem_q[m2_gate_index];
      m3_inv_q       <= pp_inv_q[m2_gate_index];
      m3_octx_q      <= pp_octx_q[m2_gate_index];
      m3_inv_en_q    <= gate_inv_en[m2_gate_index];
      m3_oct_en_q    <= gate_oct_en[m2_gate_index];
    end
  end

  // Meter datapath
  wire m3_green;
  wire m3_yellow;
  wire m3_doy;
  wire m3_reach;
  wire [31:0] m5_rdata;

  icn_qci_meter u_meter (
      .clk           (clk),
      .rst_n         (rst_n),
      .m2_valid      (vld_q[2] && m2[R_USE]),
      .m2_kind       (m2[R_KIND+:3]),
      .m2_field      (m2[R_FIELD+:3]),
      .m2_wdata      (m2[R_WDATA+:24]),
      .m2_len        (m2[R_LEN+:11]),
      .m2_dei        (m2[R_DEI]),
      .m2_cfg        (m2_cfg_q),
      .m2_st         (m2_st_q),
      .m3_green      (m3_green),
      .m3_yellow     (m3_yellow),
      .m3_drop_yellow(m3_doy),
      .m3_reach      (m3_reach),
      .cfg_wr_en     (mc_wr_en),
      .cfg_wr        (mc_wr),
      .st_wr_en      (ms_wr_en),
      .st_wr         (ms_wr),
      .m5_rdata      (m5_rdata)
  );

  // M3: checks of the frame
  wire [OPW-1:0] m3 = rec_q[3];
  wire [2:0] m3_kind = m3[R_KIND+:3];
  wire m3_frame = vld_q[3] && (m3_kind == ICN_QCI_OP_FRAME) && m3[R_HIT];
  wire [10:0] m3_len = m3[R_LEN+:11];
  wire [10:0] m3_sdu = m3[R_CTRL+ICN_QCI_FC_SDU_LSB+:11];
  wire [6:0] m3_filter = m3[R_FILTER+:7];
  wire [3:0] m3_gate = m3[R_CTRL+ICN_QCI_FC_GATE_LSB+:4];
  wire m3_men = m3[R_CTRL+ICN_QCI_FC_MEN_BIT];
  wire m3_ben = m3[R_CTRL+ICN_QCI_FC_BEN_BIT];

  wire m3_oversize = (m3_sdu != 11'd0) && (m3_len > m3_sdu);
  wire m3_drop_sdu = m3_blocked_q || m3_oversize;
  wire m3_closed = !m3_open_q || m3_inv_q || m3_octx_q;
  wire m3_oct_fail = m3_oct_valid_q && ({{(OW - 11) {1'b0}}, m3_len} > m3_rem_q);
  wire m3_drop_gate = !m3_drop_sdu && (m3_closed || m3_oct_fail);
  wire m3_pass_gate = !m3_drop_sdu && !m3_drop_gate;
  wire m3_red = !m3_green && !m3_yellow;
  wire m3_drop_meter = m3_reach && (m3_red || (m3_yellow && m3_doy));

  assign m3_reach = m3_frame && m3_pass_gate && m3_men;

  reg [4:0] m3_reason;
  always @(*) begin
    if (m3_blocked_q) m3_reason = ICN_RSN_BLOCKED;
    else if (m3_oversize) m3_reason = ICN_RSN_MAX_SDU;
    else if (m3_drop_gate) m3_reason = ICN_RSN_GATE_CLOSED;
    else m3_reason = ICN_RSN_METER_RED;
  end

  // Latches and allowances, written only here
  wire m3_fclear = vld_q[3] && (m3_kind == ICN_QCI_OP_FCLEAR);
  wire m3_gclear = vld_q[3] && (m3_kind == ICN_QCI_OP_GCLEAR);
  wire [6:0] m3_index = m3[R_INDEX+:7];
  wire [1:0] m3_field = m3[R_FIELD+:2];

  integer g;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_blocked_q <= {NF{1'b0}};
      pp_inv_q     <= {NG{1'b0}};
      pp_octx_q    <= {NG{1'b0}};
      for (g = 0; g < NG; g = g + 1) pp_rem_q[g] <= {OW{1'b0}};
    end else begin
      if (m3_frame && !m3_blocked_q && m3_oversize && m3_ben) pp_blocked_q[m3_filter[FW-1:0]] <= 1'b1;
      if (m3_fclear) pp_blocked_q[m3_index[FW-1:0]] <= 1'b0;

      if (m3_frame && !m3_drop_sdu && m3_closed && m3_inv_en_q) pp_inv_q[m3_gate[GW-1:0]] <= 1'b1;
      if (m3_frame && !m3_drop_sdu && !m3_closed && m3_oct_fail && m3_oct_en_q)
        pp_octx_q[m3_gate[GW-1:0]] <= 1'b1;
      if (m3_gclear && m3_field[0]) pp_inv_q[m3_index[GW-1:0]] <= 1'b0;
      if (m3_gclear && m3_field[1]) pp_octx_q[m3_index[GW-1:0]] <= 1'b0;

      for (g = 0; g < NG; g = g + 1) begin
        if (gate_new[g]) pp_rem_q[g] <= gate_oct[OW*g+:OW];
        else if (m3_frame && m3_pass_gate && m3_oct_valid_q && (m3_gate == g[3:0]))
          pp_rem_q[g] <= m3_rem_q - {{(OW - 11) {1'b0}}, m3_len};
      end
    end
  end

  // the latches of absent filters read as clear
  generate
    if (NF < 128) begin : g_blocked_pad
      assign filter_blocked[127:NF] = {(128 - NF) {1'b0}};
    end
  endgenerate

  assign filter_blocked[NF-1:0] = pp_blocked_q;
  assign gate_inv       = pp_inv_q;
  assign gate_octx      = pp_octx_q;

  // M4: result and counts
  reg       m4_drop_q;
  reg [4:0] m4_reason_q;
  reg       m4_remap_q;
  reg [2:0] m4_ipv_q;
  reg [5:0] m4_inc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m4_drop_q   <= 1'b0;
      m4_reason_q <= 5'd0;
      m4_remap_q  <= 1'b0;
      m4_ipv_q    <= 3'd0;
      m4_inc_q    <= 6'd0;
    end else begin
      m4_drop_q   <= m3_frame && (m3_drop_sdu || m3_drop_gate || m3_drop_meter);
      m4_reason_q <= m3_reason;
      m4_remap_q  <= m3_frame && m3_pass_gate && !m3_drop_meter && m3_ipv_q[3];
      m4_ipv_q    <= m3_ipv_q[2:0];
      m4_inc_q    <= {
        m3_drop_meter,
        m3_frame && m3_drop_sdu,
        m3_frame && !m3_drop_sdu,
        m3_frame && m3_drop_gate,
        m3_frame && m3_pass_gate,
        m3_frame
      };
    end
  end

  // IPV through the ingress port's map
  wire [3:0] m4_port = rec_q[4][R_PORT+:4];
  wire [23:0] m4_map = cfg_pcp_map[24*m4_port+:24];

  reg       m5_drop_q;
  reg [4:0] m5_reason_q;
  reg       m5_remap_q;
  reg [2:0] m5_class_q;
  reg [5:0] m5_inc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m5_drop_q   <= 1'b0;
      m5_reason_q <= 5'd0;
      m5_remap_q  <= 1'b0;
      m5_class_q  <= 3'd0;
      m5_inc_q    <= 6'd0;
    end else begin
      m5_drop_q   <= m4_drop_q;
      m5_reason_q <= m4_reason_q;
      m5_remap_q  <= m4_remap_q;
      m5_class_q  <= m4_map[3*m4_ipv_q+:3];
      m5_inc_q    <= m4_inc_q;
    end
  end

  // M5: results
  wire [OPW-1:0] m5 = rec_q[5];
  wire [2:0] m5_kind = m5[R_KIND+:3];

  assign res_valid  = vld_q[5] && (m5_kind == ICN_QCI_OP_FRAME);
  assign res_drop   = m5_drop_q;
  assign res_reason = m5_drop_q ? m5_reason_q : ICN_RSN_OK;
  assign res_remap  = m5_remap_q;
  assign res_class  = m5_class_q;

  assign ev_valid   = res_valid && m5[R_HIT];
  assign ev_filter  = m5[R_FILTER+:7];
  assign ev_inc     = m5_inc_q;

  assign sw_done = vld_q[5] && ((m5_kind == ICN_QCI_OP_MREAD) || (m5_kind == ICN_QCI_OP_MWRITE) ||
      (m5_kind == ICN_QCI_OP_FCLEAR) || (m5_kind == ICN_QCI_OP_GCLEAR));
  assign sw_rdata = m5_rdata;

endmodule
