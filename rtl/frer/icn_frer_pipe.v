// FRER pipeline. Stage 0 reads the function's configuration and state words, stage 1 forms
// every sum and mask the decision needs and, for a frame, waits for its admission answer, and
// stage 2 decides and writes both words back at the end of its cycle. Nothing is forwarded:
// the entry interlock keeps a second operation of a function out of stages 0 and 1 while one
// is in flight. A frame waiting in stage 1 holds stages 0 and 1, and stage 2 always finishes.

module icn_frer_pipe #(
    parameter FUNCS = 128
) (
    input wire clk,
    input wire rst_n,

    // operation entering stage 0
    input wire        op_valid,
    input wire [ 2:0] op_kind,
    input wire [ 6:0] op_fn,
    input wire        op_rtag,
    input wire [15:0] op_seq,
    input wire [ 2:0] op_reg,
    input wire [31:0] op_wdata,

    // stages as seen by the entry
    output wire       hold,
    output wire       s0_valid,
    output wire [6:0] s0_fn,
    output wire       s1_valid,
    output wire [6:0] s1_fn,
    output wire       busy,

    // admission answer of the oldest frame without one
    input wire adm_valid,
    input wire adm_any,

    // frame result
    output wire        res_valid,
    output wire        res_pass,
    output wire        res_rogue,
    output wire        res_gen,
    output wire [15:0] res_seq,

    // register access result
    output wire        sw_done,
    output wire [31:0] sw_rdata,

    // counter event
    output wire        ev_valid,
    output wire [ 6:0] ev_fn,
    output wire        ev_clear,
    output wire [ 7:0] ev_inc,
    output wire [31:0] ev_lost,

    // latent error found
    output wire       lat_valid,
    output wire [6:0] lat_fn
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_frer_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CW = ICN_FRER_C_W;
  localparam SW = ICN_FRER_S_W;

  // Stage registers
  reg         s0_valid_q;
  reg  [ 2:0] s0_kind_q;
  localparam FW = (FUNCS > 1) ? $clog2(FUNCS) : 1;

  reg  [ 6:0] s0_fn_q;
  reg         s0_rtag_q;
  reg  [15:0] s0_seq_q;
  reg  [ 2:0] s0_reg_q;
  reg  [31:0] s0_wdata_q;
  reg         s0_ans_q;
  reg         s0_any_q;

  reg         s1_valid_q;
  reg  [ 2:0] s1_kind_q;
  reg  [ 6:0] s1_fn_q;
  reg         s1_rtag_q;
  reg  [15:0] s1_seq_q;
  reg  [ 2:0] s1_reg_q;
  reg  [31:0] s1_wdata_q;
  reg         s1_ans_q;
  reg         s1_any_q;

  reg         s2_valid_q;
  reg  [ 2:0] s2_kind_q;
  reg  [ 6:0] s2_fn_q;
  reg         s2_rtag_q;
  reg  [15:0] s2_seq_q;
  reg  [ 2:0] s2_reg_q;
  reg  [31:0] s2_wdata_q;
  reg         s2_any_q;
  reg [CW-1:0] s2_cfg_q;
  reg [SW-1:0] s2_st_q;

  // Admission answers go to the older waiting frame
  wire s1_frame = s1_valid_q && (s1_kind_q == ICN_FRER_OP_FRAME);
  wire s0_frame = s0_valid_q && (s0_kind_q == ICN_FRER_OP_FRAME);
  wire adm_to_s1 = adm_valid && s1_frame && !s1_ans_q;
  wire adm_to_s0 = adm_valid && !adm_to_s1 && s0_frame && !s0_ans_q;
  wire s1_ans_now = s1_ans_q || adm_to_s1;
  wire s1_any_now = s1_ans_q ? s1_any_q : adm_any;
  wire s0_ans_now = s0_ans_q || adm_to_s0;
  wire s0_any_now = s0_ans_q ? s0_any_q : adm_any;

  wire pipe_hold = s1_frame && !s1_ans_now;
  wire s2_load = s1_valid_q && !pipe_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_kind_q  <= ICN_FRER_OP_FRAME;
      s0_fn_q    <= 7'd0;
      s0_rtag_q  <= 1'b0;
      s0_seq_q   <= 16'd0;
      s0_reg_q   <= 3'd0;
      s0_wdata_q <= 32'd0;
      s0_ans_q   <= 1'b0;
      s0_any_q   <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_kind_q  <= ICN_FRER_OP_FRAME;
      s1_fn_q    <= 7'd0;
      s1_rtag_q  <= 1'b0;
      s1_seq_q   <= 16'd0;
      s1_reg_q   <= 3'd0;
      s1_wdata_q <= 32'd0;
      s1_ans_q   <= 1'b0;
      s1_any_q   <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_kind_q  <= ICN_FRER_OP_FRAME;
      s2_fn_q    <= 7'd0;
      s2_rtag_q  <= 1'b0;
      s2_seq_q   <= 16'd0;
      s2_reg_q   <= 3'd0;
      s2_wdata_q <= 32'd0;
      s2_any_q   <= 1'b0;
    end else if (pipe_hold) begin
      s2_valid_q <= 1'b0;
      s0_ans_q   <= s0_ans_now;
      s0_any_q   <= s0_any_now;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_kind_q  <= s1_kind_q;
      s2_fn_q    <= s1_fn_q;
      s2_rtag_q  <= s1_rtag_q;
      s2_seq_q   <= s1_seq_q;
      s2_reg_q   <= s1_reg_q;
      s2_wdata_q <= s1_wdata_q;
      s2_any_q   <= s1_any_now;

      s1_valid_q <= s0_valid_q;
      s1_kind_q  <= s0_kind_q;
      s1_fn_q    <= s0_fn_q;
      s1_rtag_q  <= s0_rtag_q;
      s1_seq_q   <= s0_seq_q;
      s1_reg_q   <= s0_reg_q;
      s1_wdata_q <= s0_wdata_q;
      s1_ans_q   <= s0_ans_now;
      s1_any_q   <= s0_any_now;

      s0_valid_q <= op_valid;
      if (op_valid) begin
        s0_kind_q  <= op_kind;
        s0_fn_q    <= op_fn;
        s0_rtag_q  <= op_rtag;
        s0_seq_q   <= op_seq;
        s0_reg_q   <= op_reg;
        s0_wdata_q <= op_wdata;
      end
      s0_ans_q <= 1'b0;
      s0_any_q <= 1'b0;
    end
  end

  assign hold     = pipe_hold;
  assign s0_valid = s0_valid_q;
  assign s0_fn    = s0_fn_q;
  assign s1_valid = s1_valid_q;
  assign s1_fn    = s1_fn_q;
  assign busy     = s0_valid_q || s1_valid_q || s2_valid_q;

  // Tables: read in stage 0, written at the end of stage 2
  wire          tbl_rd_en = s0_valid_q && !pipe_hold;
  wire [CW-1:0] cfg_rd;
  wire [SW-1:0] st_rd;
  wire          cfg_wr_en;
  wire [CW-1:0] cfg_wr;
  wire          st_wr_en;
  wire [SW-1:0] st_wr;

  icn_ram_1r1w #(
      .DEPTH (FUNCS),
      .WIDTH (CW),
      .ADDR_W(FW)
  ) u_cfg_ram (
      .clk    (clk),
      .wr_en  (cfg_wr_en),
      .wr_addr(s2_fn_q[FW-1:0]),
      .wr_data(cfg_wr),
      .rd_en  (tbl_rd_en),
      .rd_addr(s0_fn_q[FW-1:0]),
      .rd_data(cfg_rd)
  );

  icn_ram_1r1w #(
      .DEPTH (FUNCS),
      .WIDTH (SW),
      .ADDR_W(FW)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (st_wr_en),
      .wr_addr(s2_fn_q[FW-1:0]),
      .wr_data(st_wr),
      .rd_en  (tbl_rd_en),
      .rd_addr(s0_fn_q[FW-1:0]),
      .rd_data(st_rd)
  );

  always @(posedge clk) begin
    if (s2_load) begin
      s2_cfg_q <= cfg_rd;
      s2_st_q  <= st_rd;
    end
  end

  // Stage 2 fields
  wire [ 1:0] c_mode = s2_cfg_q[ICN_FRER_C_MODE_LSB+:2];
  wire        c_indiv = s2_cfg_q[ICN_FRER_C_INDIV_BIT];
  wire        c_noseq = s2_cfg_q[ICN_FRER_C_NOSEQ_BIT];
  wire        c_latent = s2_cfg_q[ICN_FRER_C_LATENT_BIT];
  wire [ 4:0] c_hlm1 = s2_cfg_q[ICN_FRER_C_HLM1_LSB+:5];
  wire [ 2:0] c_paths = s2_cfg_q[ICN_FRER_C_PATHS_LSB+:3];
  wire [15:0] c_reset = s2_cfg_q[ICN_FRER_C_RESET_LSB+:16];
  wire [15:0] c_ldiff = s2_cfg_q[ICN_FRER_C_LDIFF_LSB+:16];
  wire [15:0] c_lperiod = s2_cfg_q[ICN_FRER_C_LPERIOD_LSB+:16];
  wire [15:0] c_lreset = s2_cfg_q[ICN_FRER_C_LRESET_LSB+:16];

  wire        t_take_any = s2_st_q[ICN_FRER_S_TAKE_ANY_BIT];
  wire [15:0] t_recov = s2_st_q[ICN_FRER_S_RECOV_LSB+:16];
  wire [31:0] t_history = s2_st_q[ICN_FRER_S_HIST_LSB+:32];
  wire [ 5:0] t_fill = s2_st_q[ICN_FRER_S_FILL_LSB+:6];
  wire [15:0] t_remain = s2_st_q[ICN_FRER_S_REMAIN_LSB+:16];
  wire [15:0] t_gen = s2_st_q[ICN_FRER_S_GEN_LSB+:16];
  wire [31:0] t_diff = s2_st_q[ICN_FRER_S_DIFF_LSB+:32];
  wire [15:0] t_test = s2_st_q[ICN_FRER_S_TEST_LSB+:16];
  wire [15:0] t_lrst = s2_st_q[ICN_FRER_S_LRST_LSB+:16];

  // Operation
  wire        op_frame = s2_valid_q && (s2_kind_q == ICN_FRER_OP_FRAME);
  wire        op_tick = s2_valid_q && (s2_kind_q == ICN_FRER_OP_TICK);
  wire        op_init = s2_valid_q && (s2_kind_q == ICN_FRER_OP_INIT);
  wire        op_read = s2_valid_q && (s2_kind_q == ICN_FRER_OP_READ);
  wire        op_write = s2_valid_q && (s2_kind_q == ICN_FRER_OP_WRITE);
  wire        op_cmd = s2_valid_q && (s2_kind_q == ICN_FRER_OP_CMD);

  wire        m_recovery = (c_mode == ICN_FRER_MODE_RCVY);
  wire        m_generation = (c_mode == ICN_FRER_MODE_GEN);
  wire        f_recover = op_frame && s2_any_q && m_recovery;
  wire        latent_on = m_recovery && c_latent && (c_paths >= 3'd2);

  wire        wr_ctrl = op_write && (s2_reg_q == ICN_FRER_WIN_CTRL);
  wire        restart = op_init || wr_ctrl;
  wire        wr_reset_msec = op_write && (s2_reg_q == ICN_FRER_WIN_RESET_MSEC);
  wire        wr_lat_period = op_write && (s2_reg_q == ICN_FRER_WIN_LAT_PERIOD);

  // Vector recovery
  wire v_tagless, v_untagged, v_first, v_rogue, v_dup, v_late, v_fresh;
  wire [4:0] v_shift;
  wire [4:0] v_late_mag;

  icn_frer_vector u_vector (
      .clk          (clk),
      .load         (s2_load),
      .s1_seq       (s1_seq_q),
      .s1_recov     (st_rd[ICN_FRER_S_RECOV_LSB+:16]),
      .s2_take_any  (t_take_any),
      .s2_rtag      (s2_rtag_q),
      .s2_noseq     (c_noseq),
      .s2_hlm1      (c_hlm1),
      .s2_history   (t_history),
      .tagless      (v_tagless),
      .untagged_drop(v_untagged),
      .first        (v_first),
      .rogue        (v_rogue),
      .duplicate    (v_dup),
      .late         (v_late),
      .fresh        (v_fresh),
      .shift        (v_shift),
      .late_mag     (v_late_mag)
  );

  wire c_tagless = f_recover && v_tagless;
  wire c_untagged = f_recover && v_untagged;
  wire c_first = f_recover && v_first;
  wire c_rogue = f_recover && v_rogue;
  wire c_dup = f_recover && v_dup;
  wire c_late = f_recover && v_late;
  wire c_fresh = f_recover && v_fresh;
  wire c_passed = c_first || c_late || c_fresh;
  wire c_reload = c_passed || (c_indiv && (c_rogue || c_dup));

  // History
  wire [31:0] h_history;
  wire [ 5:0] h_fill;
  wire [31:0] h_lost;

  icn_frer_history u_history (
      .clk       (clk),
      .load      (s2_load),
      .s1_hlm1   (cfg_rd[ICN_FRER_C_HLM1_LSB+:5]),
      .s1_fill   (st_rd[ICN_FRER_S_FILL_LSB+:6]),
      .s2_history(t_history),
      .s2_fill   (t_fill),
      .first     (c_first),
      .late      (c_late),
      .fresh     (c_fresh),
      .shift     (v_shift),
      .late_mag  (v_late_mag),
      .history   (h_history),
      .fill      (h_fill),
      .lost      (h_lost)
  );

  // Timers
  wire [15:0] m_remain;
  wire [15:0] m_test;
  wire [15:0] m_lrst;
  wire        m_timeout;
  wire        m_test_now;
  wire        m_latent_reset;

  icn_frer_timer u_timer (
      .clk          (clk),
      .load         (s2_load),
      .s1_remaining (st_rd[ICN_FRER_S_REMAIN_LSB+:16]),
      .s1_test      (st_rd[ICN_FRER_S_TEST_LSB+:16]),
      .s1_lrst      (st_rd[ICN_FRER_S_LRST_LSB+:16]),
      .s1_reset_msec(cfg_rd[ICN_FRER_C_RESET_LSB+:16]),
      .s1_lperiod   (cfg_rd[ICN_FRER_C_LPERIOD_LSB+:16]),
      .s1_lreset    (cfg_rd[ICN_FRER_C_LRESET_LSB+:16]),
      .tick         (op_tick),
      .reload       (c_reload),
      .recovery     (m_recovery),
      .take_any     (t_take_any),
      .latent_on    (latent_on),
      .s2_remaining (t_remain),
      .s2_test      (t_test),
      .s2_lrst      (t_lrst),
      .s2_reset_msec(c_reset),
      .s2_lperiod   (c_lperiod),
      .s2_lreset    (c_lreset),
      .remaining    (m_remain),
      .test         (m_test),
      .lrst         (m_lrst),
      .timeout      (m_timeout),
      .test_now     (m_test_now),
      .latent_reset (m_latent_reset)
  );

  // Latent error difference
  wire [31:0] l_diff;
  wire        l_over;

  icn_frer_latent u_latent (
      .clk      (clk),
      .load     (s2_load),
      .s1_diff  (st_rd[ICN_FRER_S_DIFF_LSB+:32]),
      .s1_paths (cfg_rd[ICN_FRER_C_PATHS_LSB+:3]),
      .s1_limit (cfg_rd[ICN_FRER_C_LDIFF_LSB+:16]),
      .s2_diff  (t_diff),
      .passed   (c_passed),
      .discarded(c_dup),
      .clear    (m_latent_reset || restart),
      .diff     (l_diff),
      .over     (l_over)
  );

  // Sequence generation
  wire        g_number = op_frame && s2_any_q && m_generation && !s2_rtag_q;
  wire [15:0] g_gen;

  icn_frer_seqgen u_seqgen (
      .clk      (clk),
      .load     (s2_load),
      .s1_gen   (st_rd[ICN_FRER_S_GEN_LSB+:16]),
      .s2_gen   (t_gen),
      .number   (g_number),
      .restart  (restart),
      .set      (op_write && (s2_reg_q == ICN_FRER_WIN_GEN_SEQ)),
      .set_value(s2_wdata_q[15:0]),
      .gen      (g_gen)
  );

  // New state word
  wire        rec_reset = m_timeout || restart || (op_cmd && s2_wdata_q[0]);
  reg [SW-1:0] st_new;

  always @(*) begin
    st_new = s2_st_q;
    st_new[ICN_FRER_S_TAKE_ANY_BIT]    = rec_reset || (t_take_any && !c_first);
    st_new[ICN_FRER_S_RECOV_LSB+:16]   = rec_reset ? 16'hFFFF : ((c_first || c_fresh) ? s2_seq_q : t_recov);
    st_new[ICN_FRER_S_HIST_LSB+:32]    = rec_reset ? 32'd0 : h_history;
    st_new[ICN_FRER_S_FILL_LSB+:6]     = rec_reset ? 6'd0 : h_fill;
    st_new[ICN_FRER_S_REMAIN_LSB+:16]  = restart ? 16'd0 :
        (wr_reset_msec ? s2_wdata_q[15:0] : m_remain);
    st_new[ICN_FRER_S_GEN_LSB+:16]     = g_gen;
    st_new[ICN_FRER_S_DIFF_LSB+:32]    = l_diff;
    st_new[ICN_FRER_S_TEST_LSB+:16]    = op_init ? 16'd0 : (wr_ctrl ? c_lperiod :
        (wr_lat_period ? s2_wdata_q[15:0] : m_test));
    st_new[ICN_FRER_S_LRST_LSB+:16]    = op_init ? 16'd0 : (wr_ctrl ? c_lreset :
        (wr_lat_period ? s2_wdata_q[31:16] : m_lrst));
  end

  // New configuration word
  wire [ 5:0] w_hl = s2_wdata_q[13:8];
  wire [ 4:0] w_hlm1 = (w_hl == 6'd0) ? 5'd0 : (w_hl[5] ? 5'd31 : w_hl[4:0] - 5'd1);
  reg [CW-1:0] cfg_new;

  always @(*) begin
    cfg_new = s2_cfg_q;
    if (op_init) cfg_new = {CW{1'b0}};
    if (op_write) begin
      case (s2_reg_q)
        ICN_FRER_WIN_CTRL: begin
          cfg_new[ICN_FRER_C_MODE_LSB+:2]  = s2_wdata_q[1:0];
          cfg_new[ICN_FRER_C_INDIV_BIT]    = s2_wdata_q[4];
          cfg_new[ICN_FRER_C_NOSEQ_BIT]    = s2_wdata_q[5];
          cfg_new[ICN_FRER_C_LATENT_BIT]   = s2_wdata_q[6];
          cfg_new[ICN_FRER_C_HLM1_LSB+:5]  = w_hlm1;
          cfg_new[ICN_FRER_C_PATHS_LSB+:3] = s2_wdata_q[18:16];
        end
        ICN_FRER_WIN_RESET_MSEC: cfg_new[ICN_FRER_C_RESET_LSB+:16] = s2_wdata_q[15:0];
        ICN_FRER_WIN_LAT_DIFF:   cfg_new[ICN_FRER_C_LDIFF_LSB+:16] = s2_wdata_q[15:0];
        ICN_FRER_WIN_LAT_PERIOD: begin
          cfg_new[ICN_FRER_C_LPERIOD_LSB+:16] = s2_wdata_q[15:0];
          cfg_new[ICN_FRER_C_LRESET_LSB+:16]  = s2_wdata_q[31:16];
        end
        default: ;
      endcase
    end
  end

  assign cfg_wr_en = op_init || op_write;
  assign cfg_wr    = cfg_new;
  assign st_wr_en  = op_frame || op_tick || op_init || op_write || op_cmd;
  assign st_wr     = st_new;

  // Register read value
  reg [31:0] rd_value;

  always @(*) begin
    rd_value = 32'd0;
    case (s2_reg_q)
      ICN_FRER_WIN_CTRL:
      rd_value = {
        13'd0, c_paths, 2'd0, {1'b0, c_hlm1} + 6'd1, 1'b0, c_latent, c_noseq, c_indiv, 2'd0, c_mode
      };
      ICN_FRER_WIN_RESET_MSEC: rd_value = {16'd0, c_reset};
      ICN_FRER_WIN_LAT_DIFF:   rd_value = {16'd0, c_ldiff};
      ICN_FRER_WIN_LAT_PERIOD: rd_value = {c_lreset, c_lperiod};
      ICN_FRER_WIN_STATE:      rd_value = {15'd0, t_take_any, t_recov};
      ICN_FRER_WIN_HISTORY:    rd_value = t_history;
      ICN_FRER_WIN_GEN_SEQ:    rd_value = {16'd0, t_gen};
      default:                 rd_value = 32'd0;
    endcase
  end

  // Results
  reg        res_valid_q;
  reg        res_pass_q;
  reg        res_rogue_q;
  reg        res_gen_q;
  reg [15:0] res_seq_q;
  reg        sw_done_q;
  reg [31:0] sw_rdata_q;
  reg        ev_valid_q;
  reg [ 6:0] ev_fn_q;
  reg        ev_clear_q;
  reg [ 7:0] ev_inc_q;
  reg [31:0] ev_lost_q;
  reg        lat_valid_q;
  reg [ 6:0] lat_fn_q;

  wire       c_drop = c_rogue || c_dup || c_untagged;
  wire       e_clear = op_init || (op_cmd && s2_wdata_q[1]);

  reg  [7:0] e_inc;
  always @(*) begin
    e_inc = 8'd0;
    e_inc[ICN_FRER_CNT_PASSED]        = c_passed;
    e_inc[ICN_FRER_CNT_DISCARDED]     = c_dup;
    e_inc[ICN_FRER_CNT_OUT_OF_ORDER]  = c_late || (c_fresh && (v_shift != 5'd1));
    e_inc[ICN_FRER_CNT_ROGUE]         = c_rogue;
    e_inc[ICN_FRER_CNT_TAGLESS]       = c_tagless || c_untagged;
    e_inc[ICN_FRER_CNT_RESETS]        = m_timeout;
    e_inc[ICN_FRER_CNT_LATENT_RESETS] = m_latent_reset;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_pass_q  <= 1'b0;
      res_rogue_q <= 1'b0;
      res_gen_q   <= 1'b0;
      res_seq_q   <= 16'd0;
      sw_done_q   <= 1'b0;
      sw_rdata_q  <= 32'd0;
      ev_valid_q  <= 1'b0;
      ev_fn_q     <= 7'd0;
      ev_clear_q  <= 1'b0;
      ev_inc_q    <= 8'd0;
      ev_lost_q   <= 32'd0;
      lat_valid_q <= 1'b0;
      lat_fn_q    <= 7'd0;
    end else begin
      res_valid_q <= op_frame;
      if (op_frame) begin
        res_pass_q  <= !c_drop;
        res_rogue_q <= c_rogue || c_untagged;
        res_gen_q   <= g_number;
        res_seq_q   <= t_gen;
      end

      sw_done_q <= op_read || op_write || op_cmd;
      if (op_read) sw_rdata_q <= rd_value;
      else if (op_write || op_cmd) sw_rdata_q <= 32'd0;

      ev_valid_q <= (|e_inc) || (h_lost != 32'd0) || e_clear;
      ev_fn_q    <= s2_fn_q;
      ev_clear_q <= e_clear;
      ev_inc_q   <= e_inc;
      ev_lost_q  <= h_lost;

      lat_valid_q <= m_test_now && l_over;
      lat_fn_q    <= s2_fn_q;
    end
  end

  assign res_valid = res_valid_q;
  assign res_pass  = res_pass_q;
  assign res_rogue = res_rogue_q;
  assign res_gen   = res_gen_q;
  assign res_seq   = res_seq_q;
  assign sw_done   = sw_done_q;
  assign sw_rdata  = sw_rdata_q;
  assign ev_valid  = ev_valid_q;
  assign ev_fn     = ev_fn_q;
  assign ev_clear  = ev_clear_q;
  assign ev_inc    = ev_inc_q;
  assign ev_lost   = ev_lost_q;
  assign lat_valid = lat_valid_q;
  assign lat_fn    = lat_fn_q;

endmodule
