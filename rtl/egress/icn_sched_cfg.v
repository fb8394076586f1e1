// Register block of one port in region 8: admin list values, list entry access, ConfigChange,
// status and operational read-back, and the shaper settings.
// Plain registers answer in the cycle after the request. LIST_CMD and a ConfigChange wait for
// the gate engine, and the access is acknowledged when it is done.

module icn_sched_cfg (
    input wire clk,
    input wire rst_n,

    // port block access
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [ 7:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    // admin values
    output wire [47:0] adm_base_sec,
    output wire [29:0] adm_base_ns,
    output wire [29:0] adm_cycle,
    output wire [29:0] adm_ext,
    output wire [ 6:0] adm_len,

    // gate engine
    output wire        commit_req,
    input  wire        commit_done,
    input  wire        commit_ok,
    output wire        lst_req,
    output wire        lst_we,
    output wire        lst_oper,
    output wire [ 5:0] lst_index,
    output wire [ 7:0] lst_wgates,
    output wire [ 1:0] lst_wop,
    output wire [29:0] lst_wivl,
    input  wire        lst_done,
    input  wire [ 7:0] lst_rgates,
    input  wire [ 1:0] lst_rop,
    input  wire [29:0] lst_rivl,
    input  wire        running,
    input  wire        pending,
    input  wire        hold,
    input  wire [ 7:0] gate_open,
    input  wire [ 5:0] head_index,
    input  wire [47:0] cct_sec,
    input  wire [29:0] cct_ns,
    input  wire [47:0] oper_base_sec,
    input  wire [29:0] oper_base_ns,
    input  wire [29:0] oper_cycle,
    input  wire [29:0] oper_ext,
    input  wire [ 6:0] oper_len,

    // shapers
    output wire [     7:0] cbs_enable,
    output wire [8*28-1:0] cbs_idle_slope,
    output wire [8*19-1:0] cbs_hi_credit,
    output wire [8*19-1:0] cbs_lo_credit,
    output wire [8*21-1:0] cbs_send_int,
    output wire [8*20-1:0] cbs_send_frac,
    output wire [8*22-1:0] cbs_lo_margin,
    output wire [8*22-1:0] cbs_hi_margin,
    input  wire [8*32-1:0] cbs_credit,

    // a refused ConfigChange
    output wire irq_gate_error
);

  `include "icn_sched_defs.vh"

  // Access states
  localparam [1:0] ACC_IDLE = 2'd0;
  localparam [1:0] ACC_CHANGE = 2'd1;
  localparam [1:0] ACC_LIST = 2'd2;

  // Registers
  reg [15:0] reg_sec_hi_q;
  reg [31:0] reg_sec_lo_q;
  reg [29:0] reg_ns_q;
  reg [29:0] reg_cycle_q;
  reg [29:0] reg_ext_q;
  reg [ 6:0] reg_len_q;
  reg [ 5:0] reg_index_q;
  reg        reg_index_oper_q;
  reg [ 7:0] reg_gates_q;
  reg [ 1:0] reg_op_q;
  reg [29:0] reg_ivl_q;
  reg [31:0] reg_errors_q;
  reg [ 7:0] reg_cbs_enable_q;
  reg [27:0] reg_idle_q[0:7];
  reg [27:0] reg_send_q[0:7];
  reg [18:0] reg_hi_q  [0:7];
  reg [18:0] reg_lo_q  [0:7];

  // Decode
  wire [ 7:0] dec_off = {cfg_addr[7:2], 2'b00};
  // Byte address bits 1:0 are ignored on this bus.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 1:0] dec_byte_unused = cfg_addr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire        dec_cbs = (dec_off >= ICN_SCH_CBS_CLASS);
  wire        dec_credit = (dec_off >= ICN_SCH_CBS_CREDIT) && !dec_cbs;
  wire [ 2:0] dec_class = dec_cbs ? dec_off[6:4] : dec_off[4:2];
  wire [ 3:0] dec_field = {dec_off[3:2], 2'b00};
  reg         dec_known;
  reg         dec_ro;
  reg         dec_admin;
  reg  [31:0] dec_rdata;
  integer c1;

  always @(*) begin
    dec_known = 1'b1;
    dec_ro    = 1'b0;
    dec_admin = 1'b0;
    dec_rdata = 32'd0;
    if (dec_cbs) begin
      case (dec_field)
        ICN_SCH_CBS_IDLE: dec_rdata = {4'd0, reg_idle_q[dec_class]};
        ICN_SCH_CBS_SEND: dec_rdata = {4'd0, reg_send_q[dec_class]};
        ICN_SCH_CBS_HI:   dec_rdata = {13'd0, reg_hi_q[dec_class]};
        default:          dec_rdata = {13'd0, reg_lo_q[dec_class]};
      endcase
    end else if (dec_credit) begin
      dec_ro    = 1'b1;
      dec_rdata = cbs_credit[32*dec_class+:32];
    end else begin
      case (dec_off)
        ICN_SCH_GATE_CMD: dec_admin = 1'b1;
        ICN_SCH_GATE_STATUS: begin
          dec_ro    = 1'b1;
          dec_rdata = {10'd0, head_index, gate_open, 5'd0, hold, running, pending};
        end
        ICN_SCH_ADMIN_SEC_HI: begin
          dec_admin = 1'b1;
          dec_rdata = {16'd0, reg_sec_hi_q};
        end
        ICN_SCH_ADMIN_SEC_LO: begin
          dec_admin = 1'b1;
          dec_rdata = reg_sec_lo_q;
        end
        ICN_SCH_ADMIN_NS: begin
          dec_admin = 1'b1;
          dec_rdata = {2'd0, reg_ns_q};
        end
        ICN_SCH_ADMIN_CYCLE: begin
          dec_admin = 1'b1;
          dec_rdata = {2'd0, reg_cycle_q};
        end
        ICN_SCH_ADMIN_EXT: begin
          dec_admin = 1'b1;
          dec_rdata = {2'd0, reg_ext_q};
        end
        ICN_SCH_ADMIN_LEN: begin
          dec_admin = 1'b1;
          dec_rdata = {25'd0, reg_len_q};
        end
        ICN_SCH_LIST_INDEX:    dec_rdata = {23'd0, reg_index_oper_q, 2'd0, reg_index_q};
        ICN_SCH_LIST_GATES:    dec_rdata = {14'd0, reg_op_q, 8'd0, reg_gates_q};
        ICN_SCH_LIST_INTERVAL: dec_rdata = {2'd0, reg_ivl_q};
        ICN_SCH_LIST_CMD:      dec_rdata = 32'd0;
        ICN_SCH_CHANGE_ERRORS: begin
          dec_ro    = 1'b1;
          dec_rdata = reg_errors_q;
        end
        ICN_SCH_CHANGE_SEC_HI: begin
          dec_ro    = 1'b1;
          dec_rdata = {16'd0, cct_sec[47:32]};
        end
        ICN_SCH_CHANGE_SEC_LO: begin
          dec_ro    = 1'b1;
          dec_rdata = cct_sec[31:0];
        end
        ICN_SCH_CHANGE_NS: begin
          dec_ro    = 1'b1;
          dec_rdata = {2'd0, cct_ns};
        end
        ICN_SCH_OPER_SEC_HI: begin
          dec_ro    = 1'b1;
          dec_rdata = {16'd0, oper_base_sec[47:32]};
        end
        ICN_SCH_OPER_SEC_LO: begin
          dec_ro    = 1'b1;
          dec_rdata = oper_base_sec[31:0];
        end
        ICN_SCH_OPER_NS: begin
          dec_ro    = 1'b1;
          dec_rdata = {2'd0, oper_base_ns};
        end
        ICN_SCH_OPER_CYCLE: begin
          dec_ro    = 1'b1;
          dec_rdata = {2'd0, oper_cycle};
        end
        ICN_SCH_OPER_EXT: begin
          dec_ro    = 1'b1;
          dec_rdata = {2'd0, oper_ext};
        end
        ICN_SCH_OPER_LEN: begin
          dec_ro    = 1'b1;
          dec_rdata = {25'd0, oper_len};
        end
        ICN_SCH_CBS_ENABLE: dec_rdata = {24'd0, reg_cbs_enable_q};
        default:            dec_known = 1'b0;
      endcase
    end
  end

  // admin values, the admin list and ConfigChange stand still while a change is pending
  wire [1:0] dec_list_cmd = cfg_wdata[1:0];
  wire dec_list_write = (dec_off == ICN_SCH_LIST_CMD) && (dec_list_cmd == ICN_SCH_LIST_WRITE);
  wire dec_list_read = (dec_off == ICN_SCH_LIST_CMD) && (dec_list_cmd == ICN_SCH_LIST_READ);
  wire dec_bad = !dec_known || (cfg_we && dec_ro) ||
                 (cfg_we && pending && (dec_admin || dec_list_write)) ||
                 (cfg_we && dec_list_write && reg_index_oper_q);
  wire acc_wr = cfg_req && cfg_we && !dec_bad;
  wire acc_change = acc_wr && (dec_off == ICN_SCH_GATE_CMD) && cfg_wdata[ICN_SCH_CMD_CHANGE];
  wire acc_list = acc_wr && (dec_list_write || dec_list_read);

  reg [1:0] acc_state_q;
  reg acc_ack_q;
  reg acc_err_q;
  reg [31:0] acc_rdata_q;
  reg acc_commit_q;
  reg acc_lst_req_q;
  reg acc_lst_we_q;
  reg acc_irq_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q      <= ACC_IDLE;
      acc_ack_q        <= 1'b0;
      acc_err_q        <= 1'b0;
      acc_rdata_q      <= 32'd0;
      acc_commit_q     <= 1'b0;
      acc_lst_req_q    <= 1'b0;
      acc_lst_we_q     <= 1'b0;
      acc_irq_error_q  <= 1'b0;
      reg_sec_hi_q     <= 16'd0;
      reg_sec_lo_q     <= 32'd0;
      reg_ns_q         <= 30'd0;
      reg_cycle_q      <= 30'd0;
      reg_ext_q        <= 30'd0;
      reg_len_q        <= 7'd0;
      reg_index_q      <= 6'd0;
      reg_index_oper_q <= 1'b0;
      reg_gates_q      <= 8'd0;
      reg_op_q         <= 2'd0;
      reg_ivl_q        <= 30'd0;
      reg_errors_q     <= 32'd0;
      reg_cbs_enable_q <= 8'd0;
      for (c1 = 0; c1 < 8; c1 = c1 + 1) begin
        reg_idle_q[c1] <= 28'd0;
        reg_send_q[c1] <= 28'd0;
        reg_hi_q[c1]   <= 19'd0;
        reg_lo_q[c1]   <= 19'd0;
      end
    end else begin
      acc_ack_q       <= 1'b0;
      acc_err_q       <= 1'b0;
      acc_commit_q    <= 1'b0;
      acc_lst_req_q   <= 1'b0;
      acc_irq_error_q <= 1'b0;
      case (acc_state_q)
        ACC_IDLE: begin
          if (cfg_req) begin
            acc_rdata_q <= (cfg_we || dec_bad) ? 32'd0 : dec_rdata;
            if (acc_change) begin
              acc_commit_q <= 1'b1;
              acc_state_q  <= ACC_CHANGE;
            end else if (acc_list) begin
              acc_lst_req_q <= 1'b1;
              acc_lst_we_q  <= dec_list_write;
              acc_state_q   <= ACC_LIST;
            end else begin
              acc_ack_q <= 1'b1;
              acc_err_q <= dec_bad;
            end
          end
          if (acc_wr) begin
            if (dec_cbs) begin
              case (dec_field)
                ICN_SCH_CBS_IDLE: reg_idle_q[dec_class] <= cfg_wdata[27:0];
                ICN_SCH_CBS_SEND: reg_send_q[dec_class] <= cfg_wdata[27:0];
                ICN_SCH_CBS_HI:   reg_hi_q[dec_class] <= cfg_wdata[18:0];
                default:          reg_lo_q[dec_class] <= cfg_wdata[18:0];
              endcase
            end else begin
              case (dec_off)
                ICN_SCH_ADMIN_SEC_HI:  reg_sec_hi_q <= cfg_wdata[15:0];
                ICN_SCH_ADMIN_SEC_LO:  reg_sec_lo_q <= cfg_wdata;
                ICN_SCH_ADMIN_NS:      reg_ns_q <= cfg_wdata[29:0];
                ICN_SCH_ADMIN_CYCLE:   reg_cycle_q <= cfg_wdata[29:0];
                ICN_SCH_ADMIN_EXT:     reg_ext_q <= cfg_wdata[29:0];
                ICN_SCH_ADMIN_LEN:     reg_len_q <= cfg_wdata[6:0];
                ICN_SCH_LIST_INDEX: begin
                  reg_index_q      <= cfg_wdata[5:0];
                  reg_index_oper_q <= cfg_wdata[ICN_SCH_INDEX_OPER];
                end
                ICN_SCH_LIST_GATES: begin
                  reg_gates_q <= cfg_wdata[7:0];
                  reg_op_q    <= cfg_wdata[17:16];
                end
                ICN_SCH_LIST_INTERVAL: reg_ivl_q <= cfg_wdata[29:0];
                ICN_SCH_CBS_ENABLE:    reg_cbs_enable_q <= cfg_wdata[7:0];
                default:               ;
              endcase
            end
          end
        end
        ACC_CHANGE: begin
          if (commit_done) begin
            acc_ack_q   <= 1'b1;
            acc_state_q <= ACC_IDLE;
            if (!commit_ok) begin
              reg_errors_q    <= reg_errors_q + 32'd1;
              acc_irq_error_q <= 1'b1;
            end
          end
        end
        default: begin
          if (lst_done) begin
            acc_ack_q   <= 1'b1;
            acc_state_q <= ACC_IDLE;
            if (!acc_lst_we_q) begin
              reg_gates_q <= lst_rgates;
              reg_op_q    <= lst_rop;
              reg_ivl_q   <= lst_rivl;
            end
          end
        end
      endcase
    end
  end

  assign cfg_ack        = acc_ack_q;
  assign cfg_err        = acc_err_q;
  assign cfg_rdata      = acc_rdata_q;
  assign irq_gate_error = acc_irq_error_q;

  assign adm_base_sec   = {reg_sec_hi_q, reg_sec_lo_q};
  assign adm_base_ns    = reg_ns_q;
  assign adm_cycle      = reg_cycle_q;
  assign adm_ext        = reg_ext_q;
  assign adm_len        = reg_len_q;

  assign commit_req     = acc_commit_q;
  assign lst_req        = acc_lst_req_q;
  assign lst_we         = acc_lst_we_q;
  assign lst_oper       = reg_index_oper_q;
  assign lst_index      = reg_index_q;
  assign lst_wgates     = reg_gates_q;
  assign lst_wop        = reg_op_q;
  assign lst_wivl       = reg_ivl_q;
  assign cbs_enable     = reg_cbs_enable_q;

  // Shaper margins
  // The send step is kept negated, and the low limit plus that step and the idle step less the
  // high limit are kept as margins, so the shaper tests its limits without an add in front. They
  // are formed from the write data as the slope or limit is written, so a write reaches the
  // shaper in the same cycle as the register itself.
  wire        mgn_wr = (acc_state_q == ACC_IDLE) && acc_wr && dec_cbs;
  wire        mgn_wr_frac = (cfg_wdata[19:0] != 20'd0);
  wire [20:0] mgn_wr_send_int = ~{13'd0, cfg_wdata[27:20]} + {20'd0, !mgn_wr_frac};
  wire [19:0] mgn_wr_send_frac = -cfg_wdata[19:0];

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_cbs
      reg  [20:0] mgn_send_int_q;
      reg  [19:0] mgn_send_frac_q;
      reg  [21:0] mgn_lo_q;
      reg  [21:0] mgn_hi_q;
      wire        mgn_class = mgn_wr && (dec_class == g);
      wire        mgn_idle = mgn_class && (dec_field == ICN_SCH_CBS_IDLE);
      wire        mgn_send = mgn_class && (dec_field == ICN_SCH_CBS_SEND);
      wire        mgn_hi = mgn_class && (dec_field == ICN_SCH_CBS_HI);
      wire        mgn_lo = mgn_class && (dec_field == ICN_SCH_CBS_LO);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mgn_send_int_q  <= 21'd0;
          mgn_send_frac_q <= 20'd0;
          mgn_lo_q        <= 22'd0;
          mgn_hi_q        <= 22'd0;
        end else begin
          if (mgn_send) begin
            mgn_send_int_q  <= mgn_wr_send_int;
            mgn_send_frac_q <= mgn_wr_send_frac;
            mgn_lo_q        <= {3'd0, reg_lo_q[g]} + {mgn_wr_send_int[20], mgn_wr_send_int};
          end else if (mgn_lo) begin
            mgn_lo_q <= {3'd0, cfg_wdata[18:0]} + {mgn_send_int_q[20], mgn_send_int_q};
          end
          if (mgn_idle) mgn_hi_q <= {14'd0, cfg_wdata[27:20]} - {3'd0, reg_hi_q[g]};
          else if (mgn_hi) mgn_hi_q <= {14'd0, reg_idle_q[g][27:20]} - {3'd0, cfg_wdata[18:0]};
        end
      end

      assign cbs_idle_slope[28*g+:28] = reg_idle_q[g];
      assign cbs_hi_credit[19*g+:19]  = reg_hi_q[g];
      assign cbs_lo_credit[19*g+:19]  = reg_lo_q[g];
      assign cbs_send_int[21*g+:21]   = mgn_send_int_q;
      assign cbs_send_frac[20*g+:20]  = mgn_send_frac_q;
      assign cbs_lo_margin[22*g+:22]  = mgn_lo_q;
      assign cbs_hi_margin[22*g+:22]  = mgn_hi_q;
    end
  endgenerate

endmodule
