// FRER registers (region 0xC000). The function select, the R-TAG port settings and the
// latent error status live here. Accesses to the selected function's window become operations
// of the FRER pipeline, and counter reads go to the counter RAM, so both complete when the
// answer comes back.

module icn_frer_regs #(
    parameter FUNCS = 128
) (
    input wire clk,
    input wire rst_n,

    input  wire        cfg_req,
    input  wire        cfg_we,
    // byte lanes of the address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] cfg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    // window operations
    output wire        sw_valid,
    input  wire        sw_ready,
    output wire [ 2:0] sw_kind,
    output wire [ 6:0] sw_fn,
    output wire [ 2:0] sw_reg,
    output wire [31:0] sw_wdata,
    input  wire        sw_done,
    input  wire [31:0] sw_rdata,

    // counter reads
    output wire        cnt_req,
    input  wire        cnt_gnt,
    output wire [ 6:0] cnt_fn,
    output wire [ 2:0] cnt_sel,
    input  wire        cnt_valid,
    input  wire [31:0] cnt_data,

    // latent errors
    input  wire       lat_valid,
    input  wire [6:0] lat_fn,
    output wire       irq_latent,

    output wire [14:0] rtag_insert,
    output wire [14:0] rtag_remove
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_frer_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF = FUNCS;
  localparam [7:0] FUNC_LIMIT = FUNCS[7:0];
  // latent error words of 32 functions, the last one filled up to NF
  localparam LAT_WORDS = (NF + 31) / 32;
  localparam [2:0] LAT_WORD_LIMIT = LAT_WORDS[2:0];
  localparam LW = 32 * LAT_WORDS;
  localparam NL = ICN_NUM_LINE;

  // Access states
  localparam [1:0] ACC_IDLE = 2'd0;
  localparam [1:0] ACC_OP = 2'd1;
  localparam [1:0] ACC_WAIT = 2'd2;
  localparam [1:0] ACC_CNT = 2'd3;

  reg  [     1:0] acc_state_q;
  reg  [     6:0] reg_select_q;
  reg  [2*NL-1:0] reg_rtag_q;
  reg  [  LW-1:0] reg_latent_q;

  // Decode
  wire [    11:0] dec_addr = {cfg_addr[11:2], 2'b00};
  wire [     2:0] dec_word = cfg_addr[4:2];
  wire            dec_select = (dec_addr == ICN_FRER_REG_SELECT);
  wire            dec_rtag = (dec_addr == ICN_FRER_REG_PORT_RTAG);
  wire            dec_latent = (dec_addr[11:4] == ICN_FRER_REG_LATENT[11:4]);
  wire            dec_window = (dec_addr[11:5] == ICN_FRER_REG_WINDOW[11:5]);
  wire            dec_count = (dec_addr[11:5] == ICN_FRER_REG_COUNT[11:5]);
  wire            dec_win_ro = (dec_word == ICN_FRER_WIN_STATE) || (dec_word == ICN_FRER_WIN_HISTORY);
  wire            dec_win_cmd = (dec_word == ICN_FRER_WIN_CMD);
  wire            dec_index_bad = (cfg_we && dec_select && ({1'b0, cfg_wdata[6:0]} >= FUNC_LIMIT)) ||
      (dec_latent && ({1'b0, cfg_addr[3:2]} >= LAT_WORD_LIMIT));
  wire dec_bad = !(dec_select || dec_rtag || dec_latent || dec_window || dec_count) ||
      (cfg_we && dec_window && dec_win_ro) || (cfg_we && dec_count) || dec_index_bad;
  wire dec_local = dec_select || dec_rtag || dec_latent || (dec_window && dec_win_cmd && !cfg_we);
  wire [1:0] dec_lat_word = cfg_addr[3:2];

  reg  [    31:0] dec_read;
  always @(*) begin
    dec_read = 32'd0;
    if (dec_select) dec_read[6:0] = reg_select_q;
    if (dec_rtag) dec_read[2*NL-1:0] = reg_rtag_q;
    if (dec_latent) dec_read = reg_latent_q[32*dec_lat_word+:32];
  end

  // Pending operation
  reg  [ 2:0] op_kind_q;
  reg  [ 2:0] op_reg_q;
  reg  [31:0] op_wdata_q;
  reg  [ 2:0] op_sel_q;

  reg         ack_q;
  reg         err_q;
  reg  [31:0] rdata_q;

  // Latent errors: a set in the cycle of a clear wins
  wire [LW-1:0] lat_set = lat_valid ? ({{(LW - 1) {1'b0}}, 1'b1} << lat_fn) : {LW{1'b0}};
  reg  [LW-1:0] lat_clear;
  always @(*) begin
    lat_clear = {LW{1'b0}};
    if (acc_state_q == ACC_IDLE && cfg_req && cfg_we && dec_latent)
      lat_clear[32*dec_lat_word+:32] = cfg_wdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q  <= ACC_IDLE;
      reg_select_q <= 7'd0;
      reg_rtag_q   <= {2 * NL{1'b0}};
      reg_latent_q <= {LW{1'b0}};
      op_kind_q    <= ICN_FRER_OP_READ;
      op_reg_q     <= 3'd0;
      op_wdata_q   <= 32'd0;
      op_sel_q     <= 3'd0;
      ack_q        <= 1'b0;
      err_q        <= 1'b0;
      rdata_q      <= 32'd0;
    end else begin
      ack_q        <= 1'b0;
      reg_latent_q <= (reg_latent_q & ~lat_clear) | lat_set;

      case (acc_state_q)
        ACC_IDLE: begin
          if (cfg_req) begin
            op_reg_q   <= dec_word;
            op_wdata_q <= cfg_wdata;
            op_sel_q   <= dec_word;
            op_kind_q  <= !cfg_we ? ICN_FRER_OP_READ :
                (dec_win_cmd ? ICN_FRER_OP_CMD : ICN_FRER_OP_WRITE);
            if (dec_bad || dec_local) begin
              ack_q   <= 1'b1;
              err_q   <= dec_bad;
              rdata_q <= (cfg_we || dec_bad) ? 32'd0 : dec_read;
              if (cfg_we && !dec_bad && dec_select) reg_select_q <= cfg_wdata[6:0];
              if (cfg_we && !dec_bad && dec_rtag) reg_rtag_q <= cfg_wdata[2*NL-1:0];
            end else if (dec_window) begin
              acc_state_q <= ACC_OP;
            end else begin
              acc_state_q <= ACC_CNT;
            end
          end
        end
        ACC_OP: begin
          if (sw_ready) acc_state_q <= ACC_WAIT;
        end
        ACC_WAIT: begin
          if (sw_done) begin
            acc_state_q <= ACC_IDLE;
            ack_q       <= 1'b1;
            err_q       <= 1'b0;
            rdata_q     <= sw_rdata;
          end
        end
        default: begin
          if (cnt_valid) begin
            acc_state_q <= ACC_IDLE;
            ack_q       <= 1'b1;
            err_q       <= 1'b0;
            rdata_q     <= cnt_data;
          end
        end
      endcase
    end
  end

  // A counter read is requested until granted, and its data comes two cycles later
  reg cnt_sent_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnt_sent_q <= 1'b0;
    else if (acc_state_q != ACC_CNT) cnt_sent_q <= 1'b0;
    else if (cnt_gnt) cnt_sent_q <= 1'b1;
  end

  assign cfg_ack    = ack_q;
  assign cfg_err    = err_q;
  assign cfg_rdata  = rdata_q;

  assign sw_valid   = (acc_state_q == ACC_OP);
  assign sw_kind    = op_kind_q;
  assign sw_fn      = reg_select_q;
  assign sw_reg     = op_reg_q;
  assign sw_wdata   = op_wdata_q;

  assign cnt_req    = (acc_state_q == ACC_CNT) && !cnt_sent_q;
  assign cnt_fn     = reg_select_q;
  assign cnt_sel    = op_sel_q;

  assign irq_latent = lat_valid;

  genvar port;
  generate
    for (port = 0; port < NL; port = port + 1) begin : g_rtag
      assign rtag_insert[port] = (reg_rtag_q[2*port+:2] == 2'd1);
      assign rtag_remove[port] = (reg_rtag_q[2*port+:2] == 2'd2);
    end
  endgenerate

  assign rtag_insert[ICN_HOST_PORT] = 1'b0;
  assign rtag_remove[ICN_HOST_PORT] = 1'b0;

endmodule
