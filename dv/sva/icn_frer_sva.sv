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
