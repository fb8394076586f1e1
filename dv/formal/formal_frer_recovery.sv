// Formal harness of the FRER pipeline at one function with a history of up to eight numbers

module formal_frer_recovery (
    input logic clk,

    // operation entering stage 0, free apart from the entry rules
    input logic        op_valid,
    input logic [ 2:0] op_kind,
    input logic        op_rtag,
    input logic [15:0] op_seq,
    input logic [ 2:0] op_reg,
    input logic [31:0] op_wdata,

    // admission answer
    input logic adm_valid,
    input logic adm_any
);

  `include "icn_frer_map.vh"

  localparam int HL_MAX = 8;

  // the one number whose passes are followed, any value and held for ever
  logic [15:0] watch;
  always_ff @(posedge clk) watch <= watch;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  wire hold, s0_valid, s1_valid, busy;
  wire [6:0] s0_fn, s1_fn;
  wire res_valid, res_pass, res_rogue, res_gen;
  wire [15:0] res_seq;
  wire sw_done;
  wire [31:0] sw_rdata;
  wire ev_valid, ev_clear;
  wire [6:0] ev_fn;
  wire [7:0] ev_inc;
  wire [31:0] ev_lost;
  wire lat_valid;
  wire [6:0] lat_fn;

  icn_frer_pipe #(
      .FUNCS(1)
  ) u_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .op_valid (op_valid),
      .op_kind  (op_kind),
      .op_fn    (7'd0),
      .op_rtag  (op_rtag),
      .op_seq   (op_seq),
      .op_reg   (op_reg),
      .op_wdata (op_wdata),
      .hold     (hold),
      .s0_valid (s0_valid),
      .s0_fn    (s0_fn),
      .s1_valid (s1_valid),
      .s1_fn    (s1_fn),
      .busy     (busy),
      .adm_valid(adm_valid),
      .adm_any  (adm_any),
      .res_valid(res_valid),
      .res_pass (res_pass),
      .res_rogue(res_rogue),
      .res_gen  (res_gen),
      .res_seq  (res_seq),
      .sw_done  (sw_done),
      .sw_rdata (sw_rdata),
      .ev_valid (ev_valid),
      .ev_fn    (ev_fn),
      .ev_clear (ev_clear),
      .ev_inc   (ev_inc),
      .ev_lost  (ev_lost),
      .lat_valid(lat_valid),
      .lat_fn   (lat_fn)
  );

  // Entry rules of the issue unit: one operation of the function in stages 0 and 1, the reset
  // walk first, answers only to a waiting frame, and a history length of at most eight
  logic walked_q;
  always_ff @(posedge clk) walked_q <= !init_q && (walked_q || (op_valid && op_kind == ICN_FRER_OP_INIT));

  wire s0_frame = u_pipe.s0_valid_q && u_pipe.s0_kind_q == ICN_FRER_OP_FRAME;
  wire s1_frame = u_pipe.s1_valid_q && u_pipe.s1_kind_q == ICN_FRER_OP_FRAME;

  always_comb begin
    if (init_q) assume (!op_valid && !adm_valid);
    if (op_valid) assume (!hold && !s0_valid && !s1_valid && op_kind <= ICN_FRER_OP_CMD);
    if (op_valid && !walked_q) assume (op_kind == ICN_FRER_OP_INIT);
    if (op_valid && op_kind == ICN_FRER_OP_WRITE && op_reg == ICN_FRER_WIN_CTRL)
      assume (op_wdata[13:8] <= HL_MAX);
    if (adm_valid) assume ((s1_frame && !u_pipe.s1_ans_q) || (s0_frame && !u_pipe.s0_ans_q));
  end

  // Operations in flight, oldest first: the one in stage 2, then the one in stage 0 or 1
  logic [1:0] fifo_n_q;
  logic [1:0][2:0] f_kind_q;
  logic [1:0] f_rtag_q, f_ans_q, f_any_q;
  logic [1:0][15:0] f_seq_q;
  logic [1:0][2:0] f_reg_q;
  logic [1:0][31:0] f_wdata_q;

  wire s2_valid = u_pipe.s2_valid_q;
  wire [1:0] after_pop = fifo_n_q - 2'(s2_valid);

  always_ff @(posedge clk) begin
    if (init_q) begin
      fifo_n_q <= 2'd0;
    end else begin
      if (s2_valid) begin
        f_kind_q[0] <= f_kind_q[1];
        f_rtag_q[0] <= f_rtag_q[1];
        f_seq_q[0] <= f_seq_q[1];
        f_reg_q[0] <= f_reg_q[1];
        f_wdata_q[0] <= f_wdata_q[1];
        f_ans_q[0] <= f_ans_q[1];
        f_any_q[0] <= f_any_q[1];
      end
      if (adm_valid) begin
        f_ans_q[fifo_n_q - 2'd1 - 2'(s2_valid)] <= 1'b1;
        f_any_q[fifo_n_q - 2'd1 - 2'(s2_valid)] <= adm_any;
      end
      if (op_valid) begin
        f_kind_q[after_pop] <= op_kind;
        f_rtag_q[after_pop] <= op_rtag;
        f_seq_q[after_pop] <= op_seq;
        f_reg_q[after_pop] <= op_reg;
        f_wdata_q[after_pop] <= op_wdata;
        f_ans_q[after_pop] <= 1'b0;
        f_any_q[after_pop] <= 1'b0;
      end
      fifo_n_q <= after_pop + 2'(op_valid);
    end
  end

  // Ghost of the recovery function as the specification gives it
  logic g_ready_q;
  logic [1:0] g_mode_q;
  logic g_indiv_q, g_noseq_q;
  logic [4:0] g_hlm1_q;
  logic [15:0] g_reset_msec_q;
  logic g_take_any_q;
  logic [15:0] g_recov_q;
  logic [31:0] g_hist_q;
  logic [15:0] g_remain_q;

  // Ghost of the passed numbers: the watched number passed since the last reset and is still
  // inside the window
  logic g_watch_passed_q;

  // operation now in stage 2
  wire [2:0] x_kind = f_kind_q[0];
  wire x_frame = s2_valid && x_kind == ICN_FRER_OP_FRAME;
  wire x_tick = s2_valid && x_kind == ICN_FRER_OP_TICK;
  wire x_init = s2_valid && x_kind == ICN_FRER_OP_INIT;
  wire x_write = s2_valid && x_kind == ICN_FRER_OP_WRITE;
  wire x_cmd = s2_valid && x_kind == ICN_FRER_OP_CMD;
  wire [15:0] x_seq = f_seq_q[0];
  wire x_rtag = f_rtag_q[0];
  wire [31:0] x_wdata = f_wdata_q[0];
  wire x_ctrl = x_write && f_reg_q[0] == ICN_FRER_WIN_CTRL;
  wire x_reset_write = x_write && f_reg_q[0] == ICN_FRER_WIN_RESET_MSEC;

  // vector recovery cases
  wire [5:0] hl = {1'b0, g_hlm1_q} + 6'd1;
  wire [31:0] hl_mask = ~(32'hFFFF_FFFE << g_hlm1_q);
  wire [15:0] delta = x_seq - g_recov_q;
  wire [15:0] back = 16'd0 - delta;
  wire ahead = !delta[15];
  wire recovering = x_frame && f_any_q[0] && g_mode_q == ICN_FRER_MODE_RCVY;
  wire e_tagless = recovering && !x_rtag && g_noseq_q;
  wire e_untagged = recovering && !x_rtag && !g_noseq_q;
  wire e_first = recovering && x_rtag && g_take_any_q;
  wire numbered = recovering && x_rtag && !g_take_any_q;
  wire outside = ahead ? delta >= 16'(hl) : back >= 16'(hl);
  wire seen = g_hist_q[back[4:0]];
  wire e_rogue = numbered && outside;
  wire e_dup = numbered && !outside && (delta == 16'd0 || !ahead) && seen;
  wire e_late = numbered && !outside && !ahead && !seen;
  wire e_new = numbered && !outside && ahead && delta != 16'd0;
  wire e_pass = e_first || e_late || e_new;
  wire e_drop = e_untagged || e_rogue || e_dup;
  wire e_reload = e_pass || (g_indiv_q && (e_rogue || e_dup));
  wire timer_runs = x_tick && g_mode_q == ICN_FRER_MODE_RCVY && !g_take_any_q &&
                    g_reset_msec_q != 16'd0;
  wire e_timeout = timer_runs && g_remain_q == 16'd1;
  wire e_restart = x_init || x_ctrl;
  wire e_reset = e_timeout || e_restart || (x_cmd && x_wdata[0]);
  wire [5:0] write_hl = x_wdata[13:8];

  wire w_frame = recovering && x_rtag && x_seq == watch;
  wire [15:0] watch_back = x_seq - watch;

  always_ff @(posedge clk) begin
    if (init_q) begin
      g_ready_q <= 1'b0;
      g_watch_passed_q <= 1'b0;
    end else begin
      if (x_init) g_ready_q <= 1'b1;

      // configuration
      if (x_init) begin
        g_mode_q <= ICN_FRER_MODE_OFF;
        g_indiv_q <= 1'b0;
        g_noseq_q <= 1'b0;
        g_hlm1_q <= 5'd0;
        g_reset_msec_q <= 16'd0;
      end
      if (x_ctrl) begin
        g_mode_q <= x_wdata[1:0];
        g_indiv_q <= x_wdata[4];
        g_noseq_q <= x_wdata[5];
        g_hlm1_q <= (write_hl == 6'd0) ? 5'd0 : 5'(write_hl - 6'd1);
      end
      if (x_reset_write) g_reset_msec_q <= x_wdata[15:0];

      // recovery state
      if (e_first) begin
        g_take_any_q <= 1'b0;
        g_recov_q <= x_seq;
        g_hist_q <= 32'd1;
      end
      if (e_late) g_hist_q <= g_hist_q | (32'd1 << back[4:0]);
      if (e_new) begin
        g_recov_q <= x_seq;
        g_hist_q <= ((g_hist_q << delta[4:0]) | 32'd1) & hl_mask;
      end
      if (e_reset) begin
        g_take_any_q <= 1'b1;
        g_recov_q <= 16'hFFFF;
        g_hist_q <= 32'd0;
      end

      // reset timer
      if (e_restart) g_remain_q <= 16'd0;
      else if (x_reset_write) g_remain_q <= x_wdata[15:0];
      else if (e_reload) g_remain_q <= g_reset_msec_q;
      else if (timer_runs) g_remain_q <= g_remain_q - 16'd1;

      // passed numbers
      if (e_reset) g_watch_passed_q <= 1'b0;
      else if (e_first) g_watch_passed_q <= x_seq == watch;
      else if (e_pass && x_seq == watch) g_watch_passed_q <= 1'b1;
      else if (e_new && watch_back >= 16'(hl)) g_watch_passed_q <= 1'b0;
    end
  end

  // Expected result of the frame in stage 2, seen at the result port a cycle later
  logic exp_frame_q, exp_pass_q, exp_rogue_q, exp_watch_q, exp_window_q, exp_before_q, exp_out_q;
  always_ff @(posedge clk) begin
    exp_frame_q  <= !init_q && x_frame;
    exp_pass_q   <= !e_drop;
    exp_rogue_q  <= e_rogue || e_untagged;
    exp_watch_q  <= w_frame;
    exp_window_q <= g_take_any_q || !outside;
    exp_before_q <= g_watch_passed_q;
    exp_out_q    <= e_rogue;
  end

  // Design state of the function
  wire [ICN_FRER_S_W-1:0] st = u_pipe.u_state_ram.g_flops.ram_mem_q[0];
  wire [ICN_FRER_C_W-1:0] cfg = u_pipe.u_cfg_ram.g_flops.ram_mem_q[0];
  wire st_take_any = st[ICN_FRER_S_TAKE_ANY_BIT];
  wire [15:0] st_recov = st[ICN_FRER_S_RECOV_LSB+:16];
  wire [31:0] st_hist = st[ICN_FRER_S_HIST_LSB+:32];
  wire [15:0] st_remain = st[ICN_FRER_S_REMAIN_LSB+:16];

  // Properties
  always_comb begin
    if (!init_q && g_ready_q) begin
      // every frame is passed or dropped as the vector recovery algorithm says
      a_result : assert (res_valid == exp_frame_q);
      a_pass : assert (!res_valid || res_pass == exp_pass_q);
      a_rogue_flag : assert (!res_valid || res_rogue == exp_rogue_q);

      // within the window a number passes at most once until a reset
      a_once : assert (!(res_valid && res_pass && exp_watch_q && exp_before_q));

      // the first copy of a number in the window always passes
      a_first_copy : assert (!(res_valid && exp_watch_q && !exp_before_q && exp_window_q) || res_pass);

      // a rogue number is dropped and changes nothing but an individual function's timer
      a_rogue_drop : assert (!(res_valid && exp_out_q) || (!res_pass && res_rogue));
      a_rogue_keeps : assert (!u_pipe.c_rogue ||
                              u_pipe.st_new[ICN_FRER_S_FILL_LSB-1:0] ==
                              u_pipe.s2_st_q[ICN_FRER_S_FILL_LSB-1:0]);

      // the reset timeout comes on the tick that takes the timer from 1 to 0
      a_timeout : assert (!s2_valid || u_pipe.m_timeout == e_timeout);
      a_timeout_counted : assert (!s2_valid || u_pipe.e_inc[ICN_FRER_CNT_RESETS] == e_timeout);
      a_timeout_state : assert (!e_timeout || (u_pipe.st_new[ICN_FRER_S_TAKE_ANY_BIT] &&
                                               u_pipe.st_new[ICN_FRER_S_RECOV_LSB+:16] == 16'hFFFF &&
                                               u_pipe.st_new[ICN_FRER_S_HIST_LSB+:32] == 32'd0));

      // the function's state is the specification's
      a_state : assert (!(g_ready_q && !s2_valid) ||
                        (st_take_any == g_take_any_q && st_recov == g_recov_q &&
                         st_hist == g_hist_q && st_remain == g_remain_q));
    end
  end

  // Lemmas
  always_comb begin
    if (!init_q) begin
      l_fifo : assert (fifo_n_q == 2'(u_pipe.s0_valid_q) + 2'(u_pipe.s1_valid_q) + 2'(s2_valid));
      l_one : assert (!(u_pipe.s0_valid_q && u_pipe.s1_valid_q) && !(u_pipe.s0_valid_q && s2_valid) &&
                      !(u_pipe.s1_valid_q && s2_valid));
      l_s2_op : assert (!s2_valid || (u_pipe.s2_kind_q == f_kind_q[0] && u_pipe.s2_rtag_q == f_rtag_q[0] &&
                                      u_pipe.s2_seq_q == f_seq_q[0] && u_pipe.s2_reg_q == f_reg_q[0] &&
                                      u_pipe.s2_wdata_q == f_wdata_q[0] &&
                                      (f_kind_q[0] != ICN_FRER_OP_FRAME ||
                                       (f_ans_q[0] && u_pipe.s2_any_q == f_any_q[0]))));
      l_s1_op : assert (!u_pipe.s1_valid_q || (u_pipe.s1_kind_q == f_kind_q[fifo_n_q - 2'd1] &&
                                               u_pipe.s1_rtag_q == f_rtag_q[fifo_n_q - 2'd1] &&
                                               u_pipe.s1_seq_q == f_seq_q[fifo_n_q - 2'd1] &&
                                               u_pipe.s1_reg_q == f_reg_q[fifo_n_q - 2'd1] &&
                                               u_pipe.s1_wdata_q == f_wdata_q[fifo_n_q - 2'd1] &&
                                               u_pipe.s1_ans_q == f_ans_q[fifo_n_q - 2'd1] &&
                                               (!u_pipe.s1_ans_q ||
                                                u_pipe.s1_any_q == f_any_q[fifo_n_q - 2'd1])));
      l_s0_op : assert (!u_pipe.s0_valid_q || (u_pipe.s0_kind_q == f_kind_q[0] &&
                                               u_pipe.s0_rtag_q == f_rtag_q[0] &&
                                               u_pipe.s0_seq_q == f_seq_q[0] &&
                                               u_pipe.s0_reg_q == f_reg_q[0] &&
                                               u_pipe.s0_wdata_q == f_wdata_q[0] &&
                                               u_pipe.s0_ans_q == f_ans_q[0] &&
                                               (!u_pipe.s0_ans_q || u_pipe.s0_any_q == f_any_q[0])));
      l_ctrl_hl : assert ((fifo_n_q == 2'd0 || f_kind_q[0] != ICN_FRER_OP_WRITE ||
                           f_reg_q[0] != ICN_FRER_WIN_CTRL || f_wdata_q[0][13:8] <= HL_MAX) &&
                          (fifo_n_q != 2'd2 || f_kind_q[1] != ICN_FRER_OP_WRITE ||
                           f_reg_q[1] != ICN_FRER_WIN_CTRL || f_wdata_q[1][13:8] <= HL_MAX));
      l_fn : assert (u_pipe.s2_fn_q == 7'd0 && u_pipe.s1_fn_q == 7'd0 && u_pipe.s0_fn_q == 7'd0);
      l_walked : assert (walked_q || fifo_n_q == 2'd0 || f_kind_q[0] == ICN_FRER_OP_INIT);
      l_ready : assert (g_ready_q || !walked_q || fifo_n_q != 2'd0 && f_kind_q[0] == ICN_FRER_OP_INIT);
      l_first_init : assert (g_ready_q || !s2_valid || f_kind_q[0] == ICN_FRER_OP_INIT);
    end
    if (!init_q && g_ready_q) begin
      l_cfg : assert (cfg[ICN_FRER_C_MODE_LSB+:2] == g_mode_q && cfg[ICN_FRER_C_INDIV_BIT] == g_indiv_q &&
                      cfg[ICN_FRER_C_NOSEQ_BIT] == g_noseq_q && cfg[ICN_FRER_C_HLM1_LSB+:5] == g_hlm1_q &&
                      cfg[ICN_FRER_C_RESET_LSB+:16] == g_reset_msec_q);
      l_hlm1 : assert (g_hlm1_q < HL_MAX);
      l_hist_window : assert ((g_hist_q & ~hl_mask) == 32'd0);
      l_take_any : assert (!g_take_any_q || (g_hist_q == 32'd0 && g_recov_q == 16'hFFFF));
      l_hist_top : assert (g_take_any_q || g_hist_q[0]);
      l_timer : assert (g_take_any_q || g_mode_q != ICN_FRER_MODE_RCVY || g_reset_msec_q == 16'd0 ||
                        g_remain_q != 16'd0);
      l_state_s2 : assert (!s2_valid || (u_pipe.s2_st_q == st && u_pipe.s2_cfg_q == cfg));
      l_state : assert (st_take_any == g_take_any_q && st_recov == g_recov_q &&
                        st_hist == g_hist_q && st_remain == g_remain_q);
      l_read : assert (!u_pipe.s1_valid_q || (u_pipe.u_state_ram.rd_data == st &&
                                              u_pipe.u_cfg_ram.rd_data == cfg));
      l_vector : assert (!s2_valid || u_pipe.u_vector.vec_delta_q == u_pipe.s2_seq_q - st_recov);
      l_masks : assert (!s2_valid || (u_pipe.u_history.his_hl_mask_q == hl_mask &&
                                      u_pipe.u_history.his_hl_q == hl));
      l_timer_regs : assert (!s2_valid || (u_pipe.u_timer.tmr_rem_dec_q == st_remain - 16'd1 &&
                                           u_pipe.u_timer.tmr_rem_end_q == (st_remain[15:1] == 15'd0) &&
                                           u_pipe.u_timer.tmr_reset_on_q == (g_reset_msec_q != 16'd0)));

      // the watched number's ghost and the history agree
      l_watch : assert (g_watch_passed_q == (!g_take_any_q && 16'(g_recov_q - watch) < 16'(hl) &&
                                             g_hist_q[5'(g_recov_q - watch)]));
    end
  end

  // Reachability
  logic [1:0] watch_passes_q;
  always_ff @(posedge clk) begin
    if (init_q) watch_passes_q <= 2'd0;
    else if (res_valid && res_pass && exp_watch_q && watch_passes_q != 2'd3)
      watch_passes_q <= watch_passes_q + 2'd1;
  end

  always_comb begin
    if (!init_q && g_ready_q) begin
      c_duplicate : cover (res_valid && exp_watch_q && exp_before_q && !res_pass);
      c_rogue : cover (res_valid && exp_out_q && exp_watch_q);
      c_late : cover (s2_valid && e_late && g_hlm1_q == 5'd7);
      c_timeout : cover (e_timeout);
      c_passes_again : cover (watch_passes_q == 2'd2);
    end
  end

endmodule
