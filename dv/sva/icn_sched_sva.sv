// Offer rules of icn_sched

module icn_sched_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       exp_sel_valid,
    input logic       exp_sel_ready,
    input logic [2:0] exp_sel_class,
    input logic       pre_sel_valid,
    input logic       pre_sel_ready,
    input logic [2:0] pre_sel_class,
    input logic       exp_busy,
    input logic       pre_busy,
    input logic       sch_exp_up,
    input logic       sch_pre_up,
    input logic       hold,
    input logic       sts_mm_active,
    input logic [7:0] sch_pre_elig_q,
    input logic [87:0] q_head_len
);

  function automatic logic [10:0] len_of(input logic [87:0] lens, input logic [2:0] c);
    return lens[11*c+:11];
  endfunction

  // the fit check behind a new offer saw the length its class's head has now
  a_exp_offer_len_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(exp_sel_valid) |-> (len_of($past(q_head_len, 1), exp_sel_class) ==
                                len_of($past(q_head_len, 2), exp_sel_class)) &&
                               (len_of($past(q_head_len, 2), exp_sel_class) ==
                                len_of($past(q_head_len, 3), exp_sel_class)) &&
                               (len_of($past(q_head_len, 3), exp_sel_class) ==
                                len_of($past(q_head_len, 4), exp_sel_class)) &&
                               (len_of(q_head_len, exp_sel_class) ==
                                len_of($past(q_head_len, 1), exp_sel_class)));

  a_pre_offer_len_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(pre_sel_valid) |-> (len_of($past(q_head_len, 1), pre_sel_class) ==
                                len_of($past(q_head_len, 2), pre_sel_class)) &&
                               (len_of($past(q_head_len, 2), pre_sel_class) ==
                                len_of($past(q_head_len, 3), pre_sel_class)) &&
                               (len_of($past(q_head_len, 3), pre_sel_class) ==
                                len_of($past(q_head_len, 4), pre_sel_class)) &&
                               (len_of(q_head_len, pre_sel_class) ==
                                len_of($past(q_head_len, 1), pre_sel_class)));

  // an offer stays, unchanged, until it is taken or its path closes
  a_exp_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_sel_valid && !exp_sel_ready ##1 sch_exp_up |-> exp_sel_valid &&
      $stable(exp_sel_class));

  a_pre_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pre_sel_valid && !pre_sel_ready ##1 sch_pre_up |-> pre_sel_valid &&
      $stable(pre_sel_class));

  // no preemptable frame is chosen under hold or without preemption
  a_pre_not_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pre_sel_valid |-> !hold);

  a_pre_elig_only_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sts_mm_active ##1 !sts_mm_active |-> sch_pre_elig_q == 8'd0);

  // Classes of the frames each reader has taken since it was last idle
  logic [7:0] exp_open;
  logic [7:0] pre_open;
  wire        exp_take = exp_sel_valid && exp_sel_ready;
  wire        pre_take = pre_sel_valid && pre_sel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_open <= 8'd0;
      pre_open <= 8'd0;
    end else begin
      exp_open <= (exp_busy ? exp_open : 8'd0) | (exp_take ? 8'd1 << exp_sel_class : 8'd0);
      pre_open <= (pre_busy ? pre_open : 8'd0) | (pre_take ? 8'd1 << pre_sel_class : 8'd0);
    end
  end

  // a class is offered on one path at a time, and never while the other still has its frame
  a_class_on_one_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(exp_sel_valid && pre_sel_valid && exp_sel_class == pre_sel_class));

  a_exp_take_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n) exp_take |-> !pre_open[exp_sel_class]);

  a_pre_take_after_exp :
  assert property (@(posedge clk) disable iff (!rst_n) pre_take |-> !exp_open[pre_sel_class]);

  a_offers_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({exp_sel_valid, pre_sel_valid, hold}));

endmodule

bind icn_sched icn_sched_sva u_icn_sched_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .exp_sel_valid (exp_sel_valid),
    .exp_sel_ready (exp_sel_ready),
    .exp_sel_class (exp_sel_class),
    .pre_sel_valid (pre_sel_valid),
    .pre_sel_ready (pre_sel_ready),
    .pre_sel_class (pre_sel_class),
    .exp_busy      (exp_busy),
    .pre_busy      (pre_busy),
    .sch_exp_up    (sch_exp_up),
    .sch_pre_up    (sch_pre_up),
    .hold          (hold),
    .sts_mm_active (sts_mm_active),
    .sch_pre_elig_q(sch_pre_elig_q),
    .q_head_len    (q_head_len)
);

// Test plan cover points
module icn_sched_cbs_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] enable,
    input logic [20:0] credit[8],
    input logic [20:0] high [8],
    input logic [20:0] low  [8]
);
  logic at_high, at_low;
  always_comb begin
    at_high = 1'b0;
    at_low  = 1'b0;
    for (int c = 0; c < 8; c++) begin
      if (enable[c] && high[c] != 21'd0 && credit[c] == high[c]) at_high = 1'b1;
      if (enable[c] && low[c] != 21'd0 && credit[c] == low[c]) at_low = 1'b1;
    end
  end

  c_cbs_credit_high :
  cover property (@(posedge clk) disable iff (!rst_n) at_high);
  c_cbs_credit_low :
  cover property (@(posedge clk) disable iff (!rst_n) at_low);
endmodule

bind icn_sched_cbs icn_sched_cbs_cover u_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .enable(cbs_enable),
    .credit(cbs_int_q),
    .high  (upd_hi),
    .low   (upd_lo)
);

module icn_sched_gate_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       time_step,
    input logic       pending,
    input logic       running,
    input logic       swap,
    input logic       hold,
    input logic [5:0] head_index,
    input logic [7:0] closing,
    input logic [7:0] transmit
);
  // Entry in force in the cycle before a swap
  logic [5:0] head_before;
  always @(posedge clk) head_before <= head_index;

  c_gate_change_across_step :
  cover property (@(posedge clk) disable iff (!rst_n) pending && time_step);
  c_gate_swap_in_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) swap && running && head_before != 6'd0);
  c_gate_swap_held :
  cover property (@(posedge clk) disable iff (!rst_n) swap && hold);
  c_gate_swap_on_wire :
  cover property (@(posedge clk) disable iff (!rst_n) swap && |(closing & transmit));
endmodule

bind icn_sched icn_sched_gate_cover u_gate_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .time_step (u_gate.time_step),
    .pending   (u_gate.pending),
    .running   (u_gate.running),
    .swap      (u_gate.swap_pulse),
    .hold      (u_gate.hold),
    .head_index(u_gate.head_index),
    .closing   (gate_closing),
    .transmit  (wire_transmit)
);

// A gate that opens for one entry of 40 ns only, with a frame at its class's head that the fit
// check refuses
module icn_sched_fit_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic [ 5:0] head,
    input logic [29:0] interval,
    input logic [ 7:0] gates,
    input logic [ 7:0] next_gates,
    input logic [ 7:0] queued,
    input logic [ 7:0] fit_ok
);
  logic [5:0] head_q;
  logic [7:0] gates_q, before_gates;
  always @(posedge clk) begin
    head_q  <= head;
    gates_q <= gates;
    if (head != head_q) before_gates <= gates_q;
  end

  c_gate_40ns_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && interval == 30'd40 && |(~before_gates & gates & ~next_gates & queued & ~fit_ok));
endmodule

bind icn_sched icn_sched_fit_cover u_fit_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid     (u_gate.u_window.sl_v_q[0] && u_gate.u_window.sl_v_q[1] && u_gate.running),
    .head      (u_gate.u_window.sl_idx_q[0]),
    .interval  (u_gate.u_window.sl_ivl_q[0]),
    .gates     (u_gate.u_window.sl_gates_q[0]),
    .next_gates(u_gate.u_window.sl_gates_q[1]),
    .queued    (q_head_valid),
    .fit_ok    (fit_ok)
);
