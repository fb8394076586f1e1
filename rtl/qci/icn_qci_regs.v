// Region 11 registers. Selects, gate controls and admin gate settings are flops here, and filter
// keys and controls are written into the match unit. Meter accesses and latch clears become
// operations of the Qci pipeline, and a list entry field write reads its entry first. A
// ConfigChange is checked here for its static rules and then by the gate engine for a base time
// in the future, and the access completes with the engine's answer.

module icn_qci_regs #(
    parameter FILTERS    = 128,
    parameter GATES      = 16,
    parameter METERS     = 64,
    parameter FRER_FUNCS = 128
) (
    input wire clk,
    input wire rst_n,

    // region 11
    input  wire        cfg_req,
    input  wire        cfg_we,
    // bits 1:0 of the byte offset are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] cfg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    // filter table
    output wire        key_we,
    output wire        ctrl_we,
    output wire [ 6:0] filter_sel,
    output wire [12:0] key_wdata,
    output wire [22:0] ctrl_wdata,
    input  wire [12:0] key_rdata,
    input  wire [22:0] ctrl_rdata,

    // pipeline operations
    output wire        sw_valid,
    input  wire        sw_ready,
    output wire [ 2:0] sw_kind,
    output wire [ 6:0] sw_index,
    output wire [ 2:0] sw_field,
    output wire [31:0] sw_wdata,
    input  wire        sw_done,
    input  wire [31:0] sw_rdata,

    // counters
    output wire        cnt_req,
    output wire [ 6:0] cnt_filter,
    output wire [ 2:0] cnt_sel,
    input  wire        cnt_gnt,
    input  wire        cnt_valid,
    input  wire [31:0] cnt_data,

    // latched states
    input wire [    127:0] filter_blocked,
    input wire [GATES-1:0] gate_inv,
    input wire [GATES-1:0] gate_octx,

    // gate settings
    output wire [GATES*48-1:0] adm_sec,
    output wire [GATES*30-1:0] adm_ns,
    output wire [GATES*30-1:0] adm_cycle,
    output wire [ GATES*4-1:0] adm_len,
    output wire [   GATES-1:0] adm_open,
    output wire [ GATES*4-1:0] adm_ipv,
    output wire [   GATES-1:0] gate_inv_en,
    output wire [   GATES-1:0] gate_oct_en,

    // gate engine
    output wire                     chg_valid,
    output wire [              3:0] chg_gate,
    input  wire                     chg_done,
    input  wire                     chg_accept,
    output wire                     lr_wr_en,
    output wire [$clog2(GATES)+3:0] lr_wr_addr,
    output wire [             62:0] lr_wr_data,
    output wire                     lr_rd_req,
    output wire [$clog2(GATES)+3:0] lr_rd_addr,
    input  wire                     lr_rd_gnt,
    input  wire                     lr_rd_valid,
    input  wire [             62:0] lr_rd_data,
    input  wire [        GATES-1:0] gate_open,
    input  wire [      GATES*4-1:0] gate_ipv,
    input  wire [        GATES-1:0] st_run,
    input  wire [        GATES-1:0] st_pend,
    input  wire [        GATES-1:0] st_half,
    input  wire [      GATES*3-1:0] st_entry,
    input  wire [     GATES*48-1:0] st_oper_sec,
    input  wire [     GATES*30-1:0] st_oper_ns,
    input  wire [     GATES*30-1:0] st_oper_cycle,
    input  wire [      GATES*4-1:0] st_oper_len
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_qci_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NG = GATES;
  localparam GW = $clog2(NG);
  localparam LIST_AW = GW + 4;
  localparam [7:0] FILTER_LIMIT = FILTERS[7:0];
  localparam [4:0] GATE_LIMIT = NG[4:0];
  localparam [6:0] METER_LIMIT = METERS[6:0];
  localparam [7:0] HANDLE_LIMIT = FRER_FUNCS[7:0];
  localparam [29:0] IVL_MIN = ICN_QCI_IVL_MIN;
  localparam [29:0] IVL_MAX = ICN_QCI_IVL_MAX;
  localparam [29:0] NS_MAX = 30'd999_999_999;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SW = 3'd1;
  localparam [2:0] ST_CNT = 3'd2;
  localparam [2:0] ST_LIST = 3'd3;
  localparam [2:0] ST_CHECK = 3'd4;
  localparam [2:0] ST_CHANGE = 3'd5;

  // Registers
  reg  [   2:0] rg_state_q;
  reg           rg_ack_q;
  reg           rg_err_q;
  reg  [  31:0] rg_rdata_q;
  reg           rg_we_q;
  reg  [   2:0] rg_word_q;
  reg  [  31:0] rg_wdata_q;
  reg           rg_then_change_q;

  reg  [   6:0] rg_filter_sel_q;
  reg  [   3:0] rg_gate_sel_q;
  reg  [   5:0] rg_meter_sel_q;
  reg           rg_key_we_q;
  reg           rg_ctrl_we_q;

  reg           rg_sw_valid_q;
  reg  [   2:0] rg_sw_kind_q;
  reg  [   6:0] rg_sw_index_q;
  reg  [   2:0] rg_sw_field_q;
  reg           rg_cnt_req_q;
  reg           rg_lr_req_q;
  reg  [LIST_AW-1:0] rg_lr_addr_q;
  reg           rg_lr_wr_q;
  reg  [  62:0] rg_lr_wdata_q;
  reg           rg_chg_q;

  reg  [  47:0] rg_adm_sec_q   [0:NG-1];
  reg  [  29:0] rg_adm_ns_q    [0:NG-1];
  reg  [  29:0] rg_adm_cyc_q   [0:NG-1];
  reg  [   3:0] rg_adm_len_q   [0:NG-1];
  reg  [   9:0] rg_gate_ctrl_q [0:NG-1];
  reg  [  31:0] rg_errors_q    [0:NG-1];
  reg  [NG*16-1:0] rg_ivl_ok_q;

  // Decode of the access
  wire [   3:0] gsel = rg_gate_sel_q;
  // the select refuses a gate at or above NG
  wire [  GW-1:0] gidx = gsel[GW-1:0];
  wire          rg_pend = st_pend[gidx];
  wire          rg_admin_half = !st_half[gidx];
  wire [  11:0] a = {cfg_addr[11:2], 2'b00};
  wire          a_entry = (a[11:7] == 5'b0_0101) && (a[3:2] != 2'b11);
  wire          a_oper_entry = (a[11:7] == 5'b0_0110) && (a[3:2] != 2'b11);
  wire          a_meter = a[11:5] == 7'b0100_000;
  wire          a_count = (a[11:5] == 7'b0001_001) && (a[4:2] < 3'd6);
  wire [   2:0] a_entry_idx = a[6:4];

  // Filter key and control in register layout
  wire [  31:0] rd_key = {
    12'd0,
    key_rdata[ICN_QCI_FK_PWILD_BIT],
    key_rdata[ICN_QCI_FK_PRI_LSB+:3],
    key_rdata[ICN_QCI_FK_HWILD_BIT],
    key_rdata[ICN_QCI_FK_HANDLE_LSB+:7],
    7'd0,
    key_rdata[ICN_QCI_FK_VALID_BIT]
  };
  wire [  31:0] rd_ctrl = {
    ctrl_rdata[ICN_QCI_FC_BEN_BIT],
    ctrl_rdata[ICN_QCI_FC_MEN_BIT],
    ctrl_rdata[ICN_QCI_FC_METER_LSB+:6],
    4'd0,
    ctrl_rdata[ICN_QCI_FC_GATE_LSB+:4],
    5'd0,
    ctrl_rdata[ICN_QCI_FC_SDU_LSB+:11]
  };

  assign key_wdata = {
    rg_wdata_q[19], rg_wdata_q[18:16], rg_wdata_q[15], rg_wdata_q[14:8], rg_wdata_q[0]
  };
  assign ctrl_wdata = {
    rg_wdata_q[31], rg_wdata_q[30], rg_wdata_q[29:24], rg_wdata_q[19:16], rg_wdata_q[10:0]
  };

  wire [31:0] rd_gate_status = {
    14'd0,
    gate_octx[gidx],
    gate_inv[gidx],
    5'd0,
    st_entry[3*gidx+:3],
    gate_ipv[4*gidx+:4],
    1'b0,
    gate_open[gidx],
    st_run[gidx],
    st_pend[gidx]
  };
  wire [ 9:0] rg_gate_ctrl = rg_gate_ctrl_q[gidx];

  // A write that names a filter, gate, meter or stream handle beyond the table is refused
  reg         wr_index_bad;
  always @(*) begin
    case (a)
      ICN_QCI_REG_FILTER_SELECT: wr_index_bad = {1'b0, cfg_wdata[6:0]} >= FILTER_LIMIT;
      ICN_QCI_REG_GATE_SELECT: wr_index_bad = {1'b0, cfg_wdata[3:0]} >= GATE_LIMIT;
      ICN_QCI_REG_METER_SELECT: wr_index_bad = {1'b0, cfg_wdata[5:0]} >= METER_LIMIT;
      ICN_QCI_REG_FILTER_KEY: wr_index_bad = {1'b0, cfg_wdata[14:8]} >= HANDLE_LIMIT;
      ICN_QCI_REG_FILTER_CTRL:
      wr_index_bad = ({1'b0, cfg_wdata[29:24]} >= METER_LIMIT) ||
          ({1'b0, cfg_wdata[19:16]} >= GATE_LIMIT);
      default: wr_index_bad = 1'b0;
    endcase
  end

  // Simple registers: read data, error, and whether the write is allowed
  reg  [31:0] simple_rdata;
  reg         simple_hit;
  reg         simple_ro;
  reg         simple_locked;
  always @(*) begin
    simple_rdata  = 32'd0;
    simple_hit    = 1'b1;
    simple_ro     = 1'b0;
    simple_locked = 1'b0;
    case (a)
      ICN_QCI_REG_FILTER_SELECT: simple_rdata = {25'd0, rg_filter_sel_q};
      ICN_QCI_REG_GATE_SELECT: simple_rdata = {28'd0, rg_gate_sel_q};
      ICN_QCI_REG_METER_SELECT: simple_rdata = {26'd0, rg_meter_sel_q};
      ICN_QCI_REG_FILTER_KEY: simple_rdata = rd_key;
      ICN_QCI_REG_FILTER_CTRL: simple_rdata = rd_ctrl;
      ICN_QCI_REG_GATE_CTRL: simple_rdata = {22'd0, rg_gate_ctrl};
      ICN_QCI_REG_GATE_STATUS: begin
        simple_rdata = rd_gate_status;
        simple_ro    = 1'b1;
      end
      ICN_QCI_REG_GATE_ERRORS: begin
        simple_rdata = rg_errors_q[gidx];
        simple_ro    = 1'b1;
      end
      ICN_QCI_REG_ADMIN_SEC_HI: begin
        simple_rdata  = {16'd0, rg_adm_sec_q[gidx][47:32]};
        simple_locked = rg_pend;
      end
      ICN_QCI_REG_ADMIN_SEC_LO: begin
        simple_rdata  = rg_adm_sec_q[gidx][31:0];
        simple_locked = rg_pend;
      end
      ICN_QCI_REG_ADMIN_NS: begin
        simple_rdata  = {2'd0, rg_adm_ns_q[gidx]};
        simple_locked = rg_pend;
      end
      ICN_QCI_REG_ADMIN_CYCLE: begin
        simple_rdata  = {2'd0, rg_adm_cyc_q[gidx]};
        simple_locked = rg_pend;
      end
      ICN_QCI_REG_ADMIN_LEN: begin
        simple_rdata  = {28'd0, rg_adm_len_q[gidx]};
        simple_locked = rg_pend;
      end
      ICN_QCI_REG_OPER_SEC_HI: begin
        simple_rdata = {16'd0, st_oper_sec[48*gidx+32+:16]};
        simple_ro    = 1'b1;
      end
      ICN_QCI_REG_OPER_SEC_LO: begin
        simple_rdata = st_oper_sec[48*gidx+:32];
        simple_ro    = 1'b1;
      end
      ICN_QCI_REG_OPER_NS: begin
        simple_rdata = {2'd0, st_oper_ns[30*gidx+:30]};
        simple_ro    = 1'b1;
      end
      ICN_QCI_REG_OPER_CYCLE: begin
        simple_rdata = {2'd0, st_oper_cycle[30*gidx+:30]};
        simple_ro    = 1'b1;
      end
      ICN_QCI_REG_OPER_LEN: begin
        simple_rdata = {28'd0, st_oper_len[4*gidx+:4]};
        simple_ro    = 1'b1;
      end
      default: simple_hit = 1'b0;
    endcase
  end

  // Static checks of a ConfigChange on the selected gate
  wire [ 3:0] chk_len = rg_adm_len_q[gidx];
  wire [29:0] chk_cyc = rg_adm_cyc_q[gidx];
  wire [ 7:0] chk_ok_flags = rg_ivl_ok_q[{gidx, rg_admin_half, 3'd0}+:8];
  reg         chk_ivl_ok;
  integer     e;
  always @(*) begin
    chk_ivl_ok = 1'b1;
    for (e = 0; e < ICN_QCI_ENTRIES; e = e + 1) begin
      if ((e < chk_len) && !chk_ok_flags[e]) chk_ivl_ok = 1'b0;
    end
  end
  wire chk_pass = (chk_len != 4'd0) && (chk_len <= 4'd8) && (chk_cyc >= IVL_MIN) &&
      (chk_cyc <= IVL_MAX) && (rg_adm_ns_q[gidx] <= NS_MAX) && chk_ivl_ok;

  // List entry field merge
  wire [62:0] lr_merged;
  assign lr_merged = (rg_word_q[1:0] == 2'd0) ?
      {lr_rd_data[62:5], rg_wdata_q[7], rg_wdata_q[6:4], rg_wdata_q[0]} :
      (rg_word_q[1:0] == 2'd1) ? {lr_rd_data[62:35], rg_wdata_q[29:0], lr_rd_data[4:0]} :
      {rg_wdata_q[27:0], lr_rd_data[34:0]};
  wire [31:0] lr_field = (rg_word_q[1:0] == 2'd0) ?
      {24'd0, lr_rd_data[ICN_QCI_GE_IPVV_BIT], lr_rd_data[ICN_QCI_GE_IPV_LSB+:3], 3'd0,
       lr_rd_data[ICN_QCI_GE_OPEN_BIT]} :
      (rg_word_q[1:0] == 2'd1) ? {2'd0, lr_rd_data[ICN_QCI_GE_IVL_LSB+:30]} :
      {4'd0, lr_rd_data[ICN_QCI_GE_OCT_LSB+:28]};
  wire lr_ivl_legal = (rg_wdata_q[29:0] >= IVL_MIN) && (rg_wdata_q[29:0] <= IVL_MAX);

  integer g;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_state_q       <= ST_IDLE;
      rg_ack_q         <= 1'b0;
      rg_err_q         <= 1'b0;
      rg_rdata_q       <= 32'd0;
      rg_we_q          <= 1'b0;
      rg_word_q        <= 3'd0;
      rg_wdata_q       <= 32'd0;
      rg_then_change_q <= 1'b0;
      rg_filter_sel_q  <= 7'd0;
      rg_gate_sel_q    <= 4'd0;
      rg_meter_sel_q   <= 6'd0;
      rg_key_we_q      <= 1'b0;
      rg_ctrl_we_q     <= 1'b0;
      rg_sw_valid_q    <= 1'b0;
      rg_sw_kind_q     <= ICN_QCI_OP_MREAD;
      rg_sw_index_q    <= 7'd0;
      rg_sw_field_q    <= 3'd0;
      rg_cnt_req_q     <= 1'b0;
      rg_lr_req_q      <= 1'b0;
      rg_lr_addr_q     <= {LIST_AW{1'b0}};
      rg_lr_wr_q       <= 1'b0;
      rg_lr_wdata_q    <= 63'd0;
      rg_chg_q         <= 1'b0;
      rg_ivl_ok_q      <= {(NG * 16) {1'b0}};
      for (g = 0; g < NG; g = g + 1) begin
        rg_adm_sec_q[g]   <= 48'd0;
        rg_adm_ns_q[g]    <= 30'd0;
        rg_adm_cyc_q[g]   <= 30'd0;
        rg_adm_len_q[g]   <= 4'd0;
        rg_gate_ctrl_q[g] <= 10'd1;
        rg_errors_q[g]    <= 32'd0;
      end
    end else begin
      rg_ack_q     <= 1'b0;
      rg_err_q     <= 1'b0;
      rg_key_we_q  <= 1'b0;
      rg_ctrl_we_q <= 1'b0;
      rg_lr_wr_q   <= 1'b0;
      rg_chg_q     <= 1'b0;

      case (rg_state_q)
        ST_IDLE: begin
          if (cfg_req) begin
            rg_we_q    <= cfg_we;
            rg_word_q  <= cfg_addr[4:2];
            rg_wdata_q <= cfg_wdata;
            rg_rdata_q <= 32'd0;

            if (a == ICN_QCI_REG_FILTER_STATUS) begin
              rg_rdata_q <= {31'd0, filter_blocked[rg_filter_sel_q]};
              if (cfg_we && cfg_wdata[0]) begin
                rg_sw_valid_q <= 1'b1;
                rg_sw_kind_q  <= ICN_QCI_OP_FCLEAR;
                rg_sw_index_q <= rg_filter_sel_q;
                rg_state_q    <= ST_SW;
              end else begin
                rg_ack_q <= 1'b1;
              end
            end else if (a == ICN_QCI_REG_GATE_CMD) begin
              if (!cfg_we) begin
                rg_ack_q <= 1'b1;
              end else if (cfg_wdata[0] && rg_pend) begin
                rg_ack_q <= 1'b1;
                rg_err_q <= 1'b1;
              end else if (cfg_wdata[2:1] != 2'd0) begin
                rg_sw_valid_q    <= 1'b1;
                rg_sw_kind_q     <= ICN_QCI_OP_GCLEAR;
                rg_sw_index_q    <= {3'd0, gsel};
                rg_sw_field_q    <= {1'b0, cfg_wdata[2:1]};
                rg_then_change_q <= cfg_wdata[0];
                rg_state_q       <= ST_SW;
              end else if (cfg_wdata[0]) begin
                rg_state_q <= ST_CHECK;
              end else begin
                rg_ack_q <= 1'b1;
              end
            end else if (a_meter) begin
              if (cfg_we && (a[4:2] >= ICN_QCI_MF_C_TOKENS)) begin
                rg_ack_q <= 1'b1;
                rg_err_q <= 1'b1;
              end else begin
                rg_sw_valid_q <= 1'b1;
                rg_sw_kind_q  <= cfg_we ? ICN_QCI_OP_MWRITE : ICN_QCI_OP_MREAD;
                rg_sw_index_q <= {1'b0, rg_meter_sel_q};
                rg_sw_field_q <= a[4:2];
                rg_state_q    <= ST_SW;
              end
            end else if (a_count) begin
              if (cfg_we) begin
                rg_ack_q <= 1'b1;
                rg_err_q <= 1'b1;
              end else begin
                rg_cnt_req_q <= 1'b1;
                rg_state_q   <= ST_CNT;
              end
            end else if (a_entry || a_oper_entry) begin
              if (cfg_we && (a_oper_entry || rg_pend)) begin
                rg_ack_q <= 1'b1;
                rg_err_q <= 1'b1;
              end else begin
                rg_lr_req_q  <= 1'b1;
                rg_lr_addr_q <= {gidx, a_oper_entry ? !rg_admin_half : rg_admin_half, a_entry_idx};
                rg_state_q   <= ST_LIST;
              end
            end else if (simple_hit) begin
              rg_ack_q   <= 1'b1;
              rg_rdata_q <= simple_rdata;
              if (cfg_we && (simple_ro || simple_locked || wr_index_bad)) begin
                rg_err_q <= 1'b1;
              end else if (cfg_we) begin
                case (a)
                  ICN_QCI_REG_FILTER_SELECT: rg_filter_sel_q <= cfg_wdata[6:0];
                  ICN_QCI_REG_GATE_SELECT: rg_gate_sel_q <= cfg_wdata[3:0];
                  ICN_QCI_REG_METER_SELECT: rg_meter_sel_q <= cfg_wdata[5:0];
                  ICN_QCI_REG_FILTER_KEY: rg_key_we_q <= 1'b1;
                  ICN_QCI_REG_FILTER_CTRL: rg_ctrl_we_q <= 1'b1;
                  ICN_QCI_REG_GATE_CTRL: rg_gate_ctrl_q[gidx] <= {cfg_wdata[9:4], 3'd0, cfg_wdata[0]};
                  ICN_QCI_REG_ADMIN_SEC_HI: rg_adm_sec_q[gidx][47:32] <= cfg_wdata[15:0];
                  ICN_QCI_REG_ADMIN_SEC_LO: rg_adm_sec_q[gidx][31:0] <= cfg_wdata;
                  ICN_QCI_REG_ADMIN_NS: rg_adm_ns_q[gidx] <= cfg_wdata[29:0];
                  ICN_QCI_REG_ADMIN_CYCLE: rg_adm_cyc_q[gidx] <= cfg_wdata[29:0];
                  ICN_QCI_REG_ADMIN_LEN: rg_adm_len_q[gidx] <= cfg_wdata[3:0];
                  default: ;
                endcase
              end
            end else begin
              rg_ack_q <= 1'b1;
              rg_err_q <= 1'b1;
            end
          end
        end

        ST_SW: begin
          if (sw_ready) rg_sw_valid_q <= 1'b0;
          if (sw_done) begin
            if (!rg_we_q) rg_rdata_q <= sw_rdata;
            if (rg_then_change_q) begin
              rg_then_change_q <= 1'b0;
              rg_state_q       <= ST_CHECK;
            end else begin
              rg_ack_q   <= 1'b1;
              rg_state_q <= ST_IDLE;
            end
          end
        end

        ST_CNT: begin
          if (cnt_gnt) rg_cnt_req_q <= 1'b0;
          if (cnt_valid) begin
            rg_rdata_q <= cnt_data;
            rg_ack_q   <= 1'b1;
            rg_state_q <= ST_IDLE;
          end
        end

        ST_LIST: begin
          if (lr_rd_gnt) rg_lr_req_q <= 1'b0;
          if (lr_rd_valid) begin
            rg_ack_q   <= 1'b1;
            rg_state_q <= ST_IDLE;
            if (rg_we_q) begin
              rg_lr_wr_q    <= 1'b1;
              rg_lr_wdata_q <= lr_merged;
              if (rg_word_q[1:0] == 2'd1) rg_ivl_ok_q[rg_lr_addr_q] <= lr_ivl_legal;
            end else begin
              rg_rdata_q <= lr_field;
            end
          end
        end

        ST_CHECK: begin
          if (chk_pass) begin
            rg_chg_q   <= 1'b1;
            rg_state_q <= ST_CHANGE;
          end else begin
            rg_errors_q[gidx] <= rg_errors_q[gidx] + 32'd1;
            rg_ack_q          <= 1'b1;
            rg_state_q        <= ST_IDLE;
          end
        end

        ST_CHANGE: begin
          if (chg_done) begin
            if (!chg_accept) rg_errors_q[gidx] <= rg_errors_q[gidx] + 32'd1;
            rg_ack_q   <= 1'b1;
            rg_state_q <= ST_IDLE;
          end
        end

        default: rg_state_q <= ST_IDLE;
      endcase
    end
  end

  assign cfg_ack    = rg_ack_q;
  assign cfg_rdata  = rg_rdata_q;
  assign cfg_err    = rg_err_q;

  assign key_we     = rg_key_we_q;
  assign ctrl_we    = rg_ctrl_we_q;
  assign filter_sel = rg_filter_sel_q;

  assign sw_valid   = rg_sw_valid_q;
  assign sw_kind    = rg_sw_kind_q;
  assign sw_index   = rg_sw_index_q;
  assign sw_field   = rg_sw_field_q;
  assign sw_wdata   = rg_wdata_q;

  assign cnt_req    = rg_cnt_req_q;
  assign cnt_filter = rg_filter_sel_q;
  assign cnt_sel    = rg_word_q;

  assign chg_valid  = rg_chg_q;
  assign chg_gate   = gsel;
  assign lr_wr_en   = rg_lr_wr_q;
  assign lr_wr_addr = rg_lr_addr_q;
  assign lr_wr_data = rg_lr_wdata_q;
  assign lr_rd_req  = rg_lr_req_q;
  assign lr_rd_addr = rg_lr_addr_q;

  genvar gg;
  generate
    for (gg = 0; gg < NG; gg = gg + 1) begin : g_adm
      assign adm_sec[48*gg+:48] = rg_adm_sec_q[gg];
      assign adm_ns[30*gg+:30] = rg_adm_ns_q[gg];
      assign adm_cycle[30*gg+:30] = rg_adm_cyc_q[gg];
      assign adm_len[4*gg+:4] = rg_adm_len_q[gg];
      assign adm_open[gg] = rg_gate_ctrl_q[gg][0];
      assign adm_ipv[4*gg+:4] = rg_gate_ctrl_q[gg][7:4];
      assign gate_inv_en[gg] = rg_gate_ctrl_q[gg][8];
      assign gate_oct_en[gg] = rg_gate_ctrl_q[gg][9];
    end
  endgenerate

endmodule
