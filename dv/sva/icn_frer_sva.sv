// Bound checkers of the FRER pipeline and its register block

module icn_frer_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        tick_1ms,
    input logic        fr_valid,
    input logic        fr_ready,
    input logic [ 6:0] fr_handle,
    input logic        fr_rtag,
    input logic [15:0] fr_seq,
    input logic        fr_adm_valid,
    input logic        fr_res_valid,
    input logic        init_done,
    // entry and stages
    input logic [ 1:0] slot,
    input logic        tick_pend,
    input logic        op_valid,
    input logic [ 2:0] op_kind,
    input logic [ 6:0] op_fn,
    input logic        hold,
    input logic        s0_valid,
    input logic [ 2:0] s0_kind,
    input logic [ 6:0] s0_fn,
    input logic        s0_ans,
    input logic        s1_valid,
    input logic [ 2:0] s1_kind,
    input logic [ 6:0] s1_fn,
    input logic        s1_ans,
    input logic        s2_valid,
    input logic [ 2:0] s2_kind,
    input logic [ 6:0] s2_fn,
    input logic        st_wr_en,
    input logic        cfg_wr_en,
    // recovery cases of the frame in stage 2
    input logic        recover,
    input logic [ 6:0] cases
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] FRAME = 3'd0;

  // Frames enter in slot 0, background operations in slot 3, nothing while stage 1 waits
  a_frame_slot :
  assert property (op_valid && op_kind == FRAME |-> slot == 2'd0);
  a_bg_slot :
  assert property (op_valid && op_kind != FRAME |-> slot == 2'd3);
  a_no_entry_in_hold :
  assert property (hold |-> !op_valid);
  a_frames_after_init :
  assert property (fr_valid && fr_ready |-> init_done);

  // Interlock on the stages before the edge, so that no two operations of one function are
  // ever in flight together
  a_interlock :
  assert property (op_valid |-> !(s0_valid && s0_fn == op_fn) && !(s1_valid && s1_fn == op_fn));
  a_distinct_01 :
  assert property (s0_valid && s1_valid |-> s0_fn != s1_fn);
  a_distinct_02 :
  assert property (s0_valid && s2_valid |-> s0_fn != s2_fn);
  a_distinct_12 :
  assert property (s1_valid && s2_valid |-> s1_fn != s2_fn);

  // Only stage 2 writes, and only the function it holds
  a_write_stage2 :
  assert property (st_wr_en || cfg_wr_en |-> s2_valid);

  // An admission answer always has a frame waiting for it
  a_answer_owner :
  assert property (fr_adm_valid |->
      (s1_valid && s1_kind == FRAME && !s1_ans) || (s0_valid && s0_kind == FRAME && !s0_ans));

  // A waiting frame holds stage 1 and nothing else
  a_hold_frame :
  assert property (hold |-> s1_valid && s1_kind == FRAME && !s1_ans);

  // Nothing can enter behind a waiting frame, because it moved out of stage 0 in a cycle with
  // no slot, so stage 0 is empty whenever stage 1 waits
  a_hold_s0_empty :
  assert property (hold |-> !s0_valid);

  // One result per frame, the cycle after stage 2
  a_result :
  assert property (fr_res_valid |-> $past(s2_valid && s2_kind == FRAME));

  // Every recovered frame falls in exactly one case of the vector algorithm: tagless, untagged,
  // first, rogue, duplicate, late or fresh
  a_one_case :
  assert property (recover |-> $onehot(cases))
  else $error("recovery cases %b", cases);

  // A tick never finds the previous one still waiting for its sweep
  a_tick_overrun :
  assert property (tick_1ms |-> !tick_pend);

endmodule

bind icn_frer icn_frer_sva u_frer_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .tick_1ms    (tick_1ms),
    .fr_valid    (fr_valid),
    .fr_ready    (fr_ready),
    .fr_handle   (fr_handle),
    .fr_rtag     (fr_rtag),
    .fr_seq      (fr_seq),
    .fr_adm_valid(fr_adm_valid),
    .fr_res_valid(fr_res_valid),
    .init_done   (init_done),
    .slot        (u_issue.iss_slot_q),
    .tick_pend   (u_issue.iss_tick_pend_q),
    .op_valid    (op_valid),
    .op_kind     (op_kind),
    .op_fn       (op_fn),
    .hold        (hold),
    .s0_valid    (u_pipe.s0_valid_q),
    .s0_kind     (u_pipe.s0_kind_q),
    .s0_fn       (u_pipe.s0_fn_q),
    .s0_ans      (u_pipe.s0_ans_q),
    .s1_valid    (u_pipe.s1_valid_q),
    .s1_kind     (u_pipe.s1_kind_q),
    .s1_fn       (u_pipe.s1_fn_q),
    .s1_ans      (u_pipe.s1_ans_q),
    .s2_valid    (u_pipe.s2_valid_q),
    .s2_kind     (u_pipe.s2_kind_q),
    .s2_fn       (u_pipe.s2_fn_q),
    .st_wr_en    (u_pipe.st_wr_en),
    .cfg_wr_en   (u_pipe.cfg_wr_en),
    .recover     (u_pipe.f_recover),
    .cases       ({u_pipe.v_tagless, u_pipe.v_untagged, u_pipe.v_first, u_pipe.v_rogue,
                   u_pipe.v_dup, u_pipe.v_late, u_pipe.v_fresh})
);

bind icn_frer icn_handshake_sva #(
    .WIDTH(24)
) u_frer_frame_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (fr_valid),
    .ready  (fr_ready),
    .payload({fr_handle, fr_rtag, fr_seq})
);

// Test plan cover points
module icn_frer_pipe_cover (
    input logic clk,
    input logic rst_n,
    input logic rogue,
    input logic below,
    input logic tick_timeout,
    input logic latent_error
);
  c_frer_rogue_above :
  cover property (@(posedge clk) disable iff (!rst_n) rogue && !below);
  c_frer_rogue_below :
  cover property (@(posedge clk) disable iff (!rst_n) rogue && below);
  c_frer_reset_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) tick_timeout);
  c_frer_latent_error :
  cover property (@(posedge clk) disable iff (!rst_n) latent_error);
endmodule

bind icn_frer_pipe icn_frer_pipe_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .rogue       (c_rogue),
    .below       (u_vector.vec_neg),
    .tick_timeout(op_tick && m_timeout),
    .latent_error(m_test_now && l_over)
);

// Recovery exactly once: a ghost of each function's recovery state, run on the operations in
// stage 2 with the configuration the pipeline read
module icn_frer_recovery_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s2_valid,
    input logic [  2:0] s2_kind,
    input logic [  6:0] s2_fn,
    input logic         s2_rtag,
    input logic [ 15:0] s2_seq,
    input logic         s2_any,
    input logic [  2:0] s2_reg,
    input logic [ 31:0] s2_wdata,
    input logic [ 76:0] s2_cfg,
    input logic [150:0] s2_st,
    input logic         timeout,
    input logic         res_valid,
    input logic         res_pass,
    input logic         res_rogue
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  `include "icn_frer_map.vh"

  logic [127:0] ready;
  logic take_any[128];
  logic [15:0] recov[128];
  logic [31:0] hist[128];
  logic [15:0] remain[128];

  // configuration and ghost state of the function in stage 2
  wire [1:0] mode = s2_cfg[ICN_FRER_C_MODE_LSB+:2];
  wire indiv = s2_cfg[ICN_FRER_C_INDIV_BIT];
  wire noseq = s2_cfg[ICN_FRER_C_NOSEQ_BIT];
  wire [4:0] hlm1 = s2_cfg[ICN_FRER_C_HLM1_LSB+:5];
  wire [15:0] reset_msec = s2_cfg[ICN_FRER_C_RESET_LSB+:16];
  wire [31:0] hl_mask = ~(32'hFFFF_FFFE << hlm1);
  wire [16:0] hl = {12'd0, hlm1} + 17'd1;
  wire g_ready = ready[s2_fn];
  wire g_take_any = take_any[s2_fn];
  wire [15:0] g_recov = recov[s2_fn];
  wire [31:0] g_hist = hist[s2_fn];
  wire [15:0] g_remain = remain[s2_fn];

  wire is_frame = s2_valid && s2_kind == ICN_FRER_OP_FRAME;
  wire is_tick = s2_valid && s2_kind == ICN_FRER_OP_TICK;
  wire is_init = s2_valid && s2_kind == ICN_FRER_OP_INIT;
  wire is_ctrl = s2_valid && s2_kind == ICN_FRER_OP_WRITE && s2_reg == ICN_FRER_WIN_CTRL;
  wire is_reset_write = s2_valid && s2_kind == ICN_FRER_OP_WRITE && s2_reg == ICN_FRER_WIN_RESET_MSEC;
  wire is_cmd_reset = s2_valid && s2_kind == ICN_FRER_OP_CMD && s2_wdata[0];

  // cases of the vector recovery algorithm
  wire [15:0] delta = s2_seq - g_recov;
  wire [15:0] back = 16'd0 - delta;
  wire ahead = !delta[15];
  wire recovering = is_frame && s2_any && mode == ICN_FRER_MODE_RCVY && g_ready;
  wire numbered = recovering && s2_rtag && !g_take_any;
  wire outside = ahead ? {1'b0, delta} >= hl : {1'b0, back} >= hl;
  wire passed_before = numbered && !outside && (delta == 16'd0 || !ahead) && g_hist[back[4:0]];
  wire g_first = recovering && s2_rtag && g_take_any;
  wire g_rogue = numbered && outside;
  wire g_late = numbered && !outside && !ahead && !g_hist[back[4:0]];
  wire g_new = numbered && !outside && ahead && delta != 16'd0;
  wire g_pass = g_first || g_late || g_new;
  wire g_reload = g_pass || (indiv && (g_rogue || passed_before));
  wire timer_runs = is_tick && g_ready && mode == ICN_FRER_MODE_RCVY && !g_take_any &&
                    reset_msec != 16'd0;
  wire g_timeout = timer_runs && g_remain == 16'd1;
  wire g_reset = g_timeout || is_init || is_ctrl || is_cmd_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= '0;
    end else if (s2_valid) begin
      if (is_init) ready[s2_fn] <= 1'b1;
      if (g_first) begin
        take_any[s2_fn] <= 1'b0;
        recov[s2_fn] <= s2_seq;
        hist[s2_fn] <= 32'd1;
      end
      if (g_late) hist[s2_fn] <= g_hist | (32'd1 << back[4:0]);
      if (g_new) begin
        recov[s2_fn] <= s2_seq;
        hist[s2_fn] <= ((g_hist << delta[4:0]) | 32'd1) & hl_mask;
      end
      if (g_reset) begin
        take_any[s2_fn] <= 1'b1;
        recov[s2_fn] <= 16'hFFFF;
        hist[s2_fn] <= 32'd0;
      end
      if (is_init || is_ctrl) remain[s2_fn] <= 16'd0;
      else if (is_reset_write) remain[s2_fn] <= s2_wdata[15:0];
      else if (g_reload) remain[s2_fn] <= reset_msec;
      else if (timer_runs) remain[s2_fn] <= g_remain - 16'd1;
    end
  end

  // The function's state is the algorithm's
  rcvy_state :
  assert property (s2_valid && g_ready |->
      s2_st[ICN_FRER_S_TAKE_ANY_BIT] == g_take_any && s2_st[ICN_FRER_S_RECOV_LSB+:16] == g_recov &&
      s2_st[ICN_FRER_S_HIST_LSB+:32] == g_hist && s2_st[ICN_FRER_S_REMAIN_LSB+:16] == g_remain);

  // Within the window a number passes at most once until a reset
  rcvy_once :
  assert property (recovering && s2_rtag && passed_before |=> res_valid && !res_pass);

  // The first copy of a number in the window passes
  rcvy_first_copy :
  assert property (recovering && s2_rtag && (g_take_any || (!outside && !passed_before)) |=>
      res_valid && res_pass);

  // A rogue number is dropped and counted as rogue
  rcvy_rogue :
  assert property (g_rogue |=> res_valid && !res_pass && res_rogue);

  // The reset timeout comes on the tick that takes the timer from 1 to 0
  rcvy_timeout :
  assert property (is_tick && g_ready |-> timeout == g_timeout);

  c_rcvy_duplicate :
  cover property (recovering && s2_rtag && passed_before);
  c_rcvy_late :
  cover property (g_late);
endmodule

bind icn_frer_pipe icn_frer_recovery_sva u_recovery_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .s2_valid (s2_valid_q),
    .s2_kind  (s2_kind_q),
    .s2_fn    (s2_fn_q),
    .s2_rtag  (s2_rtag_q),
    .s2_seq   (s2_seq_q),
    .s2_any   (s2_any_q),
    .s2_reg   (s2_reg_q),
    .s2_wdata (s2_wdata_q),
    .s2_cfg   (s2_cfg_q),
    .s2_st    (s2_st_q),
    .timeout  (m_timeout),
    .res_valid(res_valid),
    .res_pass (res_pass),
    .res_rogue(res_rogue)
);

module icn_frer_rtag_edit_cover (
    input logic clk,
    input logic rst_n,
    input logic inserting,
    input logic vlan_tagged
);
  c_rtag_after_vlan :
  cover property (@(posedge clk) disable iff (!rst_n) inserting && vlan_tagged);
endmodule

bind icn_frer_rtag_edit icn_frer_rtag_edit_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .inserting  (rt_inserting),
    .vlan_tagged(rt_tagged_q)
);
