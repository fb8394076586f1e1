// Lookahead window invariants of icn_sched_window

module icn_sched_window_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        time_step,
    input logic [ 5:0] valid,
    input logic [ 5:0] swap,
    input logic [33:0] d1,
    input logic [33:0] d2,
    input logic [33:0] d3,
    input logic [33:0] d4,
    input logic [33:0] d5,
    input logic        wlk_append,
    input logic [ 2:0] nxt_free,
    input logic [ 5:0] append_at,
    input logic        cmt_apply,
    input logic        win_shift,
    input logic        due1,
    input logic        pending,
    input logic        running,
    input logic        swap_in,
    input logic        distance_valid,
    input logic [33:0] distance,
    input logic [33:0] cct_d,
    input logic [ 3:0] cmt_state
);

  localparam [33:0] DIST_FAR = {1'b0, {33{1'b1}}};

  function automatic bit le(input logic [33:0] a, input logic [33:0] b);
    return $signed(a) <= $signed(b);
  endfunction

  // slots fill from 0 without gaps, and the entry in force is always there
  a_slots_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid[0] && (valid[5:1] & ~valid[4:0]) == 5'd0);

  // events stay in time order
  a_slots_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!valid[2] || le(d1, d2)) && (!valid[3] || le(d2, d3)) && (!valid[4] || le(d3, d4)) &&
      (!valid[5] || le(d4, d5)));

  // the walker only appends where there is room
  a_append_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) wlk_append |-> nxt_free != 3'd6);

  // the append slot taken from the valid bits is the first slot left free by the shift and the
  // drop, because an append never meets a commit
  a_append_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(wlk_append && cmt_apply));

  a_append_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      wlk_append |-> append_at == (6'd1 << nxt_free));

  a_append_only :
  assert property (@(posedge clk) disable iff (!rst_n) !wlk_append |-> append_at == 6'd0);

  // a shift is due
  a_shift_due :
  assert property (@(posedge clk) disable iff (!rst_n) win_shift |-> valid[1] && due1);

  // at most one swap waits in the window, and only for a pending change
  a_one_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(swap & valid));

  a_swap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) |(swap & valid) |-> pending && swap_in);

  // the change time countdown agrees with a fresh distance from the time base
  a_cct_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || time_step)
      pending && distance_valid && cct_d != DIST_FAR && distance != DIST_FAR &&
      cmt_state == 4'd0 |-> cct_d == distance);

  // a list runs only once a change was taken
  a_running_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(running) |-> !time_step);

endmodule

bind icn_sched_window icn_sched_window_sva u_icn_sched_window_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .time_step     (time_step),
    .valid         ({sl_v_q[5], sl_v_q[4], sl_v_q[3], sl_v_q[2], sl_v_q[1], sl_v_q[0]}),
    .swap          ({sl_swap_q[5], sl_swap_q[4], sl_swap_q[3], sl_swap_q[2], sl_swap_q[1], sl_swap_q[0]}),
    .d1            (sl_d_q[1]),
    .d2            (sl_d_q[2]),
    .d3            (sl_d_q[3]),
    .d4            (sl_d_q[4]),
    .d5            (sl_d_q[5]),
    .wlk_append    (wlk_append),
    .nxt_free      (nxt_free),
    .append_at     ({upd_app[5], upd_app[4], upd_app[3], upd_app[2], upd_app[1], upd_app[0]}),
    .cmt_apply     (cmt_apply),
    .win_shift     (win_shift),
    .due1          (sl_due_q[1]),
    .pending       (eng_pending_q),
    .running       (eng_running_q),
    .swap_in       (eng_swap_in_q),
    .distance_valid(distance_valid),
    .distance      (distance),
    .cct_d         (eng_cct_d_q),
    .cmt_state     (cmt_state_q)
);

// Test plan cover points
module icn_sched_window_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic [ 5:0] head,
    input logic [29:0] interval,
    input logic [ 7:0] gates,
    input logic [ 7:0] next_gates,
    input logic        shift,
    input logic [29:0] next_interval,
    input logic        after_valid,
    input logic [ 1:0] after_op,
    input logic [ 7:0] after_gates
);
  // Gates of the entry before the one in force
  logic [5:0] head_q;
  logic [7:0] gates_q, before_gates;
  always @(posedge clk) begin
    head_q  <= head;
    gates_q <= gates;
    if (head != head_q) before_gates <= gates_q;
  end

  c_gate_closed_by_40ns :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && interval == 30'd40 && |(before_gates & next_gates & ~gates));

  // a window of 70 us opening, closed by the SetAndHoldMAC entry after it
  c_gate_hold_70us :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && shift && next_interval == 30'd70_000 && after_valid && after_op == 2'd1 &&
      |(~gates & next_gates & ~after_gates));
endmodule

bind icn_sched_window icn_sched_window_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (sl_v_q[0] && sl_v_q[1] && eng_running_q),
    .head         (sl_idx_q[0]),
    .interval     (sl_ivl_q[0]),
    .gates        (sl_gates_q[0]),
    .next_gates   (sl_gates_q[1]),
    .shift        (win_shift),
    .next_interval(sl_ivl_q[1]),
    .after_valid  (sl_v_q[2]),
    .after_op     (sl_op_q[2]),
    .after_gates  (sl_gates_q[2])
);
