// Lookahead window of a gate engine.
// Slot 0 is the entry in force and slots 1 to 5 the next events, each with a distance in
// nanoseconds that counts down with the PTP clock. When slot 1's distance reaches zero the
// window shifts, and a walker appends the following event with a few adds on the list offsets,
// so no absolute time is needed inside a list. The change time enters only as its own countdown,
// and a pending change turns the walker's next event into the swap when that event would fall at
// or after the change time, or would start a cycle that ends after it. Per class, the window
// gives the distance to the first of the next four events that closes the gate. Hold rises a
// lead ahead of a SetAndHoldMAC event and of an event that closes a preemptable class.

module icn_sched_window (
    input wire clk,
    input wire rst_n,
    input wire time_step,

    // time base
    input wire [ 9:0] delta_q,
    input wire        distance_valid,
    input wire [33:0] distance,
    input wire        distance_far,

    // list parameters, admin values stand still while a change is pending
    input wire [29:0] adm_cycle,
    input wire [ 6:0] adm_len,
    input wire [29:0] oper_cycle,
    input wire [ 6:0] oper_len,

    // list RAM read, never refused
    output wire        rd_en,
    output wire [ 6:0] rd_addr,
    // entries use the low 40 bits of the word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // change commit
    input  wire       commit_start,
    input  wire [7:0] commit_always,
    output wire       commit_applied,

    // hold lead in nanoseconds, and the preemptable classes, whose closes get hold early
    input wire [21:0] hold_lead,
    input wire [ 7:0] hold_classes,

    // engine state
    output wire       running,
    output wire       pending,
    output wire       oper_bank,
    output wire       swap_now,
    output wire       swap_pulse,
    output wire [5:0] head_index,
    output wire       hold,

    // gates and their closes
    output wire [  7:0] gate_open,
    output wire [  7:0] gate_closing,
    output wire [8*34-1:0] close_dist,
    output wire [  7:0] close_hold,
    output wire [  7:0] never_close
);

  `include "icn_sched_defs.vh"

  localparam NSL = 6;
  localparam NLOOK = 4;
  localparam DW = 34;
  localparam [DW-1:0] DIST_FAR = {1'b0, {(DW - 1) {1'b1}}};
  localparam [DW-1:0] DIST_LOW = {2'b10, {(DW - 2) {1'b0}}};
  // wide sums are taken in a low and a high part on successive cycles
  localparam LW = 17;
  localparam HW = DW + 1 - LW;

  // Walker states
  localparam [3:0] W_IDLE = 4'd0;
  localparam [3:0] W_CALC = 4'd1;
  localparam [3:0] W_DECIDE = 4'd2;
  localparam [3:0] W_LEFT_LO = 4'd3;
  localparam [3:0] W_LEFT_HI = 4'd4;
  localparam [3:0] W_SWAP = 4'd5;
  localparam [3:0] W_READ = 4'd6;
  localparam [3:0] W_APPEND = 4'd7;

  // Commit states
  localparam [3:0] K_IDLE = 4'd0;
  localparam [3:0] K_WAIT = 4'd1;
  localparam [3:0] K_SNAP = 4'd2;
  localparam [3:0] K_X_LO = 4'd3;
  localparam [3:0] K_X_HI = 4'd4;
  localparam [3:0] K_Y_LO = 4'd5;
  localparam [3:0] K_Y_HI = 4'd6;
  localparam [3:0] K_MARK = 4'd7;
  localparam [3:0] K_APPLY = 4'd8;

  // Slots
  reg           sl_v_q    [0:NSL-1];
  reg  [DW-1:0] sl_d_q    [0:NSL-1];
  reg           sl_due_q  [0:NSL-1];
  reg  [   7:0] sl_gates_q[0:NSL-1];
  reg  [   1:0] sl_op_q   [0:NSL-1];
  reg           sl_swap_q [0:NSL-1];
  reg           sl_cs_q   [0:NSL-1];
  reg           sl_bank_q [0:NSL-1];
  reg  [   5:0] sl_idx_q  [0:NSL-1];
  reg  [  29:0] sl_off_q  [0:NSL-1];
  reg  [  29:0] sl_ivl_q  [0:NSL-1];

  // Engine state
  reg           eng_running_q;
  reg           eng_pending_q;
  reg           eng_swap_in_q;
  reg           eng_oper_bank_q;
  reg  [   7:0] eng_oper_always_q;
  reg  [   7:0] eng_pend_always_q;
  reg           eng_hold_state_q;
  reg           eng_hold_q;
  reg  [   7:0] eng_closing_q;
  reg           eng_swap_pulse_q;
  reg  [DW-1:0] eng_cct_d_q;

  reg  [   3:0] wlk_state_q;
  reg  [   3:0] cmt_state_q;

  wire          cmt_freeze = (cmt_state_q != K_IDLE) && (cmt_state_q != K_WAIT);
  wire          cmt_block_walk = (cmt_state_q != K_IDLE);

  // Countdowns
  // Every distance drops by the nanoseconds of the last cycle. A distance is due next cycle
  // when it is at most that step, which is a compare of the low bits beside the subtract.
  wire [DW-1:0] dec_delta = {{(DW - 10) {1'b0}}, delta_q};

  function due_next;
    input [DW-1:0] distance_now;
    input [9:0] step;
    begin
      due_next = distance_now[DW-1] ||
                 ((distance_now[DW-2:10] == {(DW - 11) {1'b0}}) && (distance_now[9:0] <= step));
    end
  endfunction

  reg  [DW-1:0] dec_sub     [0:NSL-1];
  reg           dec_stop    [0:NSL-1];
  reg  [DW-1:0] dec_d       [0:NSL-1];
  reg           dec_due     [0:NSL-1];
  integer k1;
  integer k2;
  integer k3;
  integer k4;
  integer k5;
  integer k6;
  integer k7;

  always @(*) begin
    for (k1 = 0; k1 < NSL; k1 = k1 + 1) begin
      // the entry in force may run long while idle, so its distance stops at -2^32
      dec_sub[k1]  = sl_d_q[k1] - dec_delta;
      dec_stop[k1] = (sl_d_q[k1][DW-1:DW-2] == 2'b10);
      dec_d[k1]    = dec_stop[k1] ? sl_d_q[k1] : dec_sub[k1];
      dec_due[k1]  = due_next(sl_d_q[k1], delta_q);
    end
  end

  // Change time countdown
  // While the change time is too far to count, it is loaded again from the time base on every
  // cycle, and once near it counts down like the slots. The fresh and the kept distance are
  // both counted down, and the reload only picks between the results.
  reg           eng_cct_far_q;
  wire          cct_load = (cmt_state_q == K_SNAP);
  wire          cct_reload = cct_load || (eng_cct_far_q && distance_valid);
  wire          cct_src_far = cct_reload ? distance_far : eng_cct_far_q;
  wire [DW-1:0] cct_load_sub = distance - dec_delta;
  wire [DW-1:0] cct_keep_sub = eng_cct_d_q - dec_delta;
  wire          cct_load_due = due_next(distance, delta_q);
  wire          cct_keep_due = due_next(eng_cct_d_q, delta_q);
  wire [DW-1:0] cct_dec = cct_src_far ? DIST_FAR : cct_reload ? cct_load_sub : cct_keep_sub;
  wire          cct_due_next = !cct_src_far && (cct_reload ? cct_load_due : cct_keep_due);

  // Window shift
  wire          win_shift = sl_v_q[1] && sl_due_q[1] && !cmt_freeze && !time_step;
  wire          win_swap = win_shift && sl_swap_q[1];

  // Walker registers
  // A step snapshots the tail's distance and the change time's, works on the snapshots in
  // half-width adds, and takes off the nanoseconds that passed since when it appends.
  reg           wlk_bank_q;
  reg  [   5:0] wlk_idx_q;
  reg  [  29:0] wlk_off_q;
  reg  [  29:0] wlk_ivl_q;
  reg  [  29:0] wlk_cycle_q;
  reg  [   6:0] wlk_len_q;
  reg           wlk_check_q;
  reg  [DW-1:0] wlk_tail_d_q;
  reg  [DW-1:0] wlk_cct_d_q;
  reg  [  13:0] wlk_passed_q;
  reg  [  LW:0] wlk_r_lo_q;
  reg  [HW-1:0] wlk_r_hi_q;
  // the sum of an offset and an interval is below the cycle time whenever it is used
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  30:0] wlk_next_off_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg           wlk_over_q;
  reg           wlk_last_q;
  reg  [  29:0] wlk_rest_q;
  reg           wlk_wrap_q;
  reg  [  29:0] wlk_dur_q;
  reg  [  LW:0] wlk_left_lo_q;
  reg  [HW-1:0] wlk_left_hi_q;
  reg  [  LW:0] wlk_next_lo_q;
  reg  [DW-1:0] wlk_next_d_q;
  reg           wlk_swap_q;
  reg  [   5:0] wlk_nidx_q;
  reg  [  29:0] wlk_noff_q;
  reg  [DW-1:0] wlk_pre_d_q;

  // tail: the last valid slot, slots are filled from 0 without gaps
  reg  [   2:0] tail;
  always @(*) begin
    tail = 3'd0;
    for (k2 = 1; k2 < NSL; k2 = k2 + 1) if (sl_v_q[k2]) tail = k2[2:0];
  end

  wire wlk_direct_swap = !eng_running_q && eng_pending_q && !eng_swap_in_q;
  wire wlk_has_work = eng_running_q || eng_swap_in_q || wlk_direct_swap;
  wire wlk_start = (wlk_state_q == W_IDLE) && !sl_v_q[NSL-1] && wlk_has_work && !cmt_block_walk &&
                   !time_step;
  wire wlk_tail_oper = (sl_bank_q[tail] == eng_oper_bank_q);

  wire [30:0] wlk_sum = {1'b0, wlk_off_q} + {1'b0, wlk_ivl_q};
  // only the sign is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] wlk_over_sum = {2'b00, wlk_off_q} + {2'b00, wlk_ivl_q} - {2'b00, wlk_cycle_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  DW:0] wlk_tail_ext = {wlk_tail_d_q[DW-1], wlk_tail_d_q};
  wire [  DW:0] wlk_cct_ext = {wlk_cct_d_q[DW-1], wlk_cct_d_q};
  wire [  DW:0] wlk_dur_ext = {{(DW - 29) {1'b0}}, wlk_dur_q};
  wire [  DW:0] wlk_left = {wlk_left_hi_q, wlk_left_lo_q[LW-1:0]};
  wire          wlk_left_none = wlk_left[DW] || (wlk_left == {(DW + 1) {1'b0}});
  wire          wlk_left_short = (wlk_left[DW:30] == {(DW - 29) {1'b0}}) &&
                                 (wlk_left[29:0] < wlk_cycle_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlk_state_q    <= W_IDLE;
      wlk_bank_q     <= 1'b0;
      wlk_idx_q      <= 6'd0;
      wlk_off_q      <= 30'd0;
      wlk_ivl_q      <= 30'd0;
      wlk_cycle_q    <= 30'd0;
      wlk_len_q      <= 7'd0;
      wlk_check_q    <= 1'b0;
      wlk_tail_d_q   <= {DW{1'b0}};
      wlk_cct_d_q    <= {DW{1'b0}};
      wlk_passed_q   <= 14'd0;
      wlk_r_lo_q     <= {(LW + 1) {1'b0}};
      wlk_r_hi_q     <= {HW{1'b0}};
      wlk_next_off_q <= 31'd0;
      wlk_over_q     <= 1'b0;
      wlk_last_q     <= 1'b0;
      wlk_rest_q     <= 30'd0;
      wlk_wrap_q     <= 1'b0;
      wlk_dur_q      <= 30'd0;
      wlk_left_lo_q  <= {(LW + 1) {1'b0}};
      wlk_left_hi_q  <= {HW{1'b0}};
      wlk_next_lo_q  <= {(LW + 1) {1'b0}};
      wlk_next_d_q   <= {DW{1'b0}};
      wlk_swap_q     <= 1'b0;
      wlk_nidx_q     <= 6'd0;
      wlk_noff_q     <= 30'd0;
      wlk_pre_d_q    <= {DW{1'b0}};
    end else if (time_step) begin
      wlk_state_q <= W_IDLE;
    end else begin
      wlk_passed_q <= wlk_passed_q + {4'd0, delta_q};
      case (wlk_state_q)
        W_IDLE: begin
          if (wlk_start) begin
            // the snapshots hold the distances of the next cycle, from which time is counted
            wlk_tail_d_q <= dec_d[tail];
            wlk_cct_d_q  <= cct_dec;
            wlk_passed_q <= 14'd0;
            if (wlk_direct_swap) begin
              wlk_swap_q  <= 1'b1;
              wlk_state_q <= W_READ;
            end else begin
              wlk_swap_q  <= 1'b0;
              wlk_bank_q  <= sl_bank_q[tail];
              wlk_idx_q   <= sl_idx_q[tail];
              wlk_off_q   <= sl_off_q[tail];
              wlk_ivl_q   <= sl_ivl_q[tail];
              wlk_cycle_q <= wlk_tail_oper ? oper_cycle : adm_cycle;
              wlk_len_q   <= wlk_tail_oper ? oper_len : adm_len;
              wlk_check_q <= eng_pending_q && !eng_swap_in_q && wlk_tail_oper;
              wlk_state_q <= W_CALC;
            end
          end
        end
        W_CALC: begin
          wlk_r_lo_q     <= {1'b0, wlk_cct_ext[LW-1:0]} - {1'b0, wlk_tail_ext[LW-1:0]};
          wlk_next_off_q <= wlk_sum;
          wlk_over_q     <= !wlk_over_sum[31];
          wlk_last_q     <= ({1'b0, wlk_idx_q} + 7'd1 >= wlk_len_q);
          wlk_rest_q     <= wlk_cycle_q - wlk_off_q;
          wlk_state_q    <= W_DECIDE;
        end
        W_DECIDE: begin
          wlk_r_hi_q  <= wlk_cct_ext[DW:LW] - wlk_tail_ext[DW:LW] - {{(HW - 1) {1'b0}}, wlk_r_lo_q[LW]};
          wlk_wrap_q  <= wlk_last_q || wlk_over_q;
          wlk_dur_q   <= (wlk_last_q || wlk_over_q) ? wlk_rest_q : wlk_ivl_q;
          wlk_nidx_q  <= (wlk_last_q || wlk_over_q) ? 6'd0 : wlk_idx_q + 6'd1;
          wlk_noff_q  <= (wlk_last_q || wlk_over_q) ? 30'd0 : wlk_next_off_q[29:0];
          wlk_state_q <= W_LEFT_LO;
        end
        W_LEFT_LO: begin
          wlk_left_lo_q <= {1'b0, wlk_r_lo_q[LW-1:0]} - {1'b0, wlk_dur_ext[LW-1:0]};
          wlk_next_lo_q <= {1'b0, wlk_tail_ext[LW-1:0]} + {1'b0, wlk_dur_ext[LW-1:0]};
          wlk_state_q   <= W_LEFT_HI;
        end
        W_LEFT_HI: begin
          wlk_left_hi_q <= wlk_r_hi_q - wlk_dur_ext[DW:LW] -
                           {{(HW - 1) {1'b0}}, wlk_left_lo_q[LW]};
          wlk_next_d_q  <= {wlk_tail_ext[DW-1:LW] + wlk_dur_ext[DW-1:LW] +
                            {{(HW - 2) {1'b0}}, wlk_next_lo_q[LW]}, wlk_next_lo_q[LW-1:0]};
          wlk_state_q   <= W_SWAP;
        end
        W_SWAP: begin
          // the next event is the swap when it falls at or after the change time, or when
          // it starts a cycle that would end after the change time
          wlk_swap_q  <= wlk_check_q && (wlk_left_none || (wlk_wrap_q && wlk_left_short));
          wlk_state_q <= W_READ;
        end
        W_READ: begin
          wlk_pre_d_q <= wlk_next_d_q - {{(DW - 15) {1'b0}}, wlk_passed_q + {5'd0, delta_q}};
          wlk_state_q <= W_APPEND;
        end
        default: wlk_state_q <= W_IDLE;
      endcase
    end
  end

  // The appended distance is the snapshot sum less every step since the snapshot. The steps up
  // to the read come off in W_READ, so only this cycle's step is left for the append path.
  wire [DW-1:0] wlk_dn = wlk_pre_d_q - dec_delta;
  wire          wlk_dn_due = wlk_pre_d_q[DW-1] ||
                             ((wlk_pre_d_q[DW-2:10] == {(DW - 11) {1'b0}}) &&
                              (wlk_pre_d_q[9:0] <= delta_q));
  wire          wlk_append = (wlk_state_q == W_APPEND) && !time_step;
  wire [7:0] ram_gates = rd_data[ICN_GCL_GATES_LSB+:8];
  wire [1:0] ram_op = rd_data[ICN_GCL_OP_LSB+:2];
  wire [29:0] ram_ivl = rd_data[ICN_GCL_IVL_LSB+:30];

  assign rd_en   = (wlk_state_q == W_READ);
  assign rd_addr = wlk_swap_q ? {!eng_oper_bank_q, 6'd0} : {wlk_bank_q, wlk_nidx_q};

  // Commit of a change
  // The window stands still while every slot is checked against the change time, on snapshots
  // and in half-width adds, and the first slot that the change removes is dropped with all after
  // it. The walker then finds the swap as the next event.
  reg [  DW:0] cmt_x_q[1:NSL-1];
  reg [  DW:0] cmt_y_q[1:NSL-1];
  reg [  DW:0] cmt_cct_q;
  reg [NSL-1:1] cmt_carry_q;
  reg [NSL-1:0] cmt_cut_q;
  reg [   7:0] cmt_always_q;
  wire [  DW:0] cmt_cycle_ext = {{(DW - 29) {1'b0}}, oper_cycle};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_state_q  <= K_IDLE;
      cmt_cut_q    <= {NSL{1'b0}};
      cmt_carry_q  <= {(NSL - 1) {1'b0}};
      cmt_always_q <= 8'd0;
      cmt_cct_q    <= {(DW + 1) {1'b0}};
      for (k3 = 1; k3 < NSL; k3 = k3 + 1) begin
        cmt_x_q[k3] <= {(DW + 1) {1'b0}};
        cmt_y_q[k3] <= {(DW + 1) {1'b0}};
      end
    end else if (time_step) begin
      cmt_state_q <= K_IDLE;
    end else begin
      case (cmt_state_q)
        K_IDLE: begin
          if (commit_start) begin
            cmt_always_q <= commit_always;
            cmt_state_q  <= K_WAIT;
          end
        end
        K_WAIT: if ((wlk_state_q == W_IDLE) && distance_valid) cmt_state_q <= K_SNAP;
        K_SNAP: begin
          for (k3 = 1; k3 < NSL; k3 = k3 + 1) cmt_x_q[k3] <= {sl_d_q[k3][DW-1], sl_d_q[k3]};
          cmt_cct_q   <= {distance[DW-1], distance};
          cmt_state_q <= K_X_LO;
        end
        K_X_LO: begin
          for (k3 = 1; k3 < NSL; k3 = k3 + 1)
            {cmt_carry_q[k3], cmt_x_q[k3][LW-1:0]} <= {1'b0, cmt_x_q[k3][LW-1:0]} -
                                                      {1'b0, cmt_cct_q[LW-1:0]};
          cmt_state_q <= K_X_HI;
        end
        K_X_HI: begin
          for (k3 = 1; k3 < NSL; k3 = k3 + 1)
            cmt_x_q[k3][DW:LW] <= cmt_x_q[k3][DW:LW] - cmt_cct_q[DW:LW] -
                                  {{(HW - 1) {1'b0}}, cmt_carry_q[k3]};
          cmt_state_q <= K_Y_LO;
        end
        K_Y_LO: begin
          for (k3 = 1; k3 < NSL; k3 = k3 + 1)
            {cmt_carry_q[k3], cmt_y_q[k3][LW-1:0]} <= {1'b0, cmt_x_q[k3][LW-1:0]} +
                                                      {1'b0, cmt_cycle_ext[LW-1:0]};
          cmt_state_q <= K_Y_HI;
        end
        K_Y_HI: begin
          for (k3 = 1; k3 < NSL; k3 = k3 + 1)
            cmt_y_q[k3][DW:LW] <= cmt_x_q[k3][DW:LW] + cmt_cycle_ext[DW:LW] +
                                  {{(HW - 1) {1'b0}}, cmt_carry_q[k3]};
          cmt_state_q <= K_MARK;
        end
        K_MARK: begin
          // a slot at or after the change time, or a cycle start whose cycle ends after it
          cmt_cut_q[0] <= 1'b0;
          for (k3 = 1; k3 < NSL; k3 = k3 + 1)
            cmt_cut_q[k3] <= sl_v_q[k3] && (!cmt_x_q[k3][DW] || (sl_cs_q[k3] && !cmt_y_q[k3][DW] &&
                                                                (cmt_y_q[k3] != {(DW + 1) {1'b0}})));
          cmt_state_q <= K_APPLY;
        end
        default: cmt_state_q <= K_IDLE;
      endcase
    end
  end

  wire cmt_apply = (cmt_state_q == K_APPLY) && !time_step;

  // slots from the first cut one on are dropped
  reg [NSL-1:0] cmt_drop;
  always @(*) begin
    cmt_drop[0] = 1'b0;
    for (k4 = 1; k4 < NSL; k4 = k4 + 1) cmt_drop[k4] = cmt_drop[k4-1] || cmt_cut_q[k4];
  end

  assign commit_applied = cmt_apply;

  // Window update
  // A slot keeps its event or takes the one above on a shift, a swap slot follows the change
  // time, and the walker appends at the first free slot. Slots fill from 0 without gaps, and an
  // append never meets a commit, so the free slot comes from the valid bits as they are. Every
  // countdown is subtracted ahead, and the selects only pick a finished distance.
  wire          upd_move = sl_v_q[1] && sl_due_q[1] && !cmt_freeze;
  reg           upd_up   [0:NSL-1];
  reg           upd_app  [0:NSL-1];
  reg           upd_sw   [0:NSL-1];
  reg           upd_cct  [0:NSL-1];
  reg           upd_slot [0:NSL-1];
  reg           nxt_keep [0:NSL-1];
  reg           nxt_v    [0:NSL-1];
  reg  [DW-1:0] nxt_d    [0:NSL-1];
  reg           nxt_due  [0:NSL-1];
  reg  [   7:0] nxt_gates[0:NSL-1];
  reg  [   1:0] nxt_op   [0:NSL-1];
  reg           nxt_swap [0:NSL-1];
  reg           nxt_cs   [0:NSL-1];
  reg           nxt_bank [0:NSL-1];
  reg  [   5:0] nxt_idx  [0:NSL-1];
  reg  [  29:0] nxt_off  [0:NSL-1];
  reg  [  29:0] nxt_ivl  [0:NSL-1];
  reg  [   2:0] s;
  reg  [   2:0] u;

  always @(*) begin
    for (k5 = 0; k5 < NSL; k5 = k5 + 1) begin
      upd_up[k5]    = upd_move && (k5 < NSL - 1);
      s             = upd_up[k5] ? k5[2:0] + 3'd1 : k5[2:0];
      u             = (k5 < NSL - 1) ? k5[2:0] + 3'd1 : k5[2:0];
      nxt_keep[k5]  = (upd_move && k5 == NSL - 1) ? 1'b0 : sl_v_q[s];
      if (cmt_apply && cmt_drop[k5]) nxt_keep[k5] = 1'b0;

      // the tail slot on a shift, the slot after it otherwise
      upd_app[k5] = 1'b0;
      if (k5 > 0)
        upd_app[k5] = wlk_append && (upd_move ? (sl_v_q[k5] && (k5 == NSL - 1 || !sl_v_q[u])) :
                                                (sl_v_q[k5-1] && !sl_v_q[k5]));
      upd_sw[k5]   = (k5 > 0) && sl_swap_q[s];
      upd_cct[k5]  = upd_app[k5] ? wlk_swap_q : upd_sw[k5];
      upd_slot[k5] = !upd_app[k5] && !upd_sw[k5];

      nxt_v[k5]     = nxt_keep[k5] || upd_app[k5];
      nxt_gates[k5] = upd_app[k5] ? ram_gates : sl_gates_q[s];
      nxt_op[k5]    = upd_app[k5] ? ram_op : sl_op_q[s];
      nxt_ivl[k5]   = upd_app[k5] ? ram_ivl : sl_ivl_q[s];
      nxt_swap[k5]  = upd_app[k5] ? wlk_swap_q : upd_sw[k5];
      if (upd_app[k5] && wlk_swap_q) begin
        nxt_cs[k5]   = 1'b1;
        nxt_bank[k5] = !eng_oper_bank_q;
        nxt_idx[k5]  = 6'd0;
        nxt_off[k5]  = 30'd0;
      end else if (upd_app[k5]) begin
        nxt_cs[k5]   = wlk_wrap_q;
        nxt_bank[k5] = wlk_bank_q;
        nxt_idx[k5]  = wlk_nidx_q;
        nxt_off[k5]  = wlk_noff_q;
      end else begin
        nxt_cs[k5]   = sl_cs_q[s];
        nxt_bank[k5] = sl_bank_q[s];
        nxt_idx[k5]  = sl_idx_q[s];
        nxt_off[k5]  = sl_off_q[s];
      end

      // distance and due flag, one-hot over the finished countdowns
      nxt_d[k5] = ({DW{upd_slot[k5] && !upd_up[k5] && dec_stop[k5]}} & sl_d_q[k5]) |
                  ({DW{upd_slot[k5] && !upd_up[k5] && !dec_stop[k5]}} & dec_sub[k5]) |
                  ({DW{upd_slot[k5] && upd_up[k5] && dec_stop[u]}} & sl_d_q[u]) |
                  ({DW{upd_slot[k5] && upd_up[k5] && !dec_stop[u]}} & dec_sub[u]) |
                  ({DW{upd_cct[k5] && cct_src_far}} & DIST_FAR) |
                  ({DW{upd_cct[k5] && !cct_src_far && cct_reload}} & cct_load_sub) |
                  ({DW{upd_cct[k5] && !cct_src_far && !cct_reload}} & cct_keep_sub) |
                  ({DW{upd_app[k5] && !wlk_swap_q}} & wlk_dn);
      nxt_due[k5] = (upd_slot[k5] && (upd_up[k5] ? dec_due[u] : dec_due[k5])) ||
                    (upd_cct[k5] && cct_due_next) || (upd_app[k5] && !wlk_swap_q && wlk_dn_due);
    end
    nxt_v[0] = 1'b1;
  end

  // first free slot after the shift and drop, for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2:0] nxt_free;
  /* verilator lint_on UNUSEDSIGNAL */
  integer k8;
  always @(*) begin
    nxt_free = NSL[2:0];
    for (k8 = NSL - 1; k8 > 0; k8 = k8 - 1) if (!nxt_keep[k8]) nxt_free = k8[2:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k6 = 0; k6 < NSL; k6 = k6 + 1) begin
        sl_v_q[k6]     <= (k6 == 0);
        sl_d_q[k6]     <= DIST_LOW;
        sl_due_q[k6]   <= 1'b0;
        sl_gates_q[k6] <= 8'hFF;
        sl_op_q[k6]    <= ICN_GCL_OP_SET;
        sl_swap_q[k6]  <= 1'b0;
        sl_cs_q[k6]    <= 1'b0;
        sl_bank_q[k6]  <= 1'b0;
        sl_idx_q[k6]   <= 6'd0;
        sl_off_q[k6]   <= 30'd0;
        sl_ivl_q[k6]   <= 30'd0;
      end
    end else if (time_step) begin
      for (k6 = 0; k6 < NSL; k6 = k6 + 1) begin
        sl_v_q[k6]     <= (k6 == 0);
        sl_d_q[k6]     <= DIST_LOW;
        sl_due_q[k6]   <= 1'b0;
        sl_gates_q[k6] <= 8'hFF;
        sl_op_q[k6]    <= ICN_GCL_OP_SET;
        sl_swap_q[k6]  <= 1'b0;
        sl_cs_q[k6]    <= 1'b0;
        sl_idx_q[k6]   <= 6'd0;
      end
    end else begin
      for (k6 = 0; k6 < NSL; k6 = k6 + 1) begin
        sl_v_q[k6]     <= nxt_v[k6];
        sl_d_q[k6]     <= nxt_d[k6];
        sl_due_q[k6]   <= nxt_due[k6];
        sl_gates_q[k6] <= nxt_gates[k6];
        sl_op_q[k6]    <= nxt_op[k6];
        sl_swap_q[k6]  <= nxt_swap[k6];
        sl_cs_q[k6]    <= nxt_cs[k6];
        sl_bank_q[k6]  <= nxt_bank[k6];
        sl_idx_q[k6]   <= nxt_idx[k6];
        sl_off_q[k6]   <= nxt_off[k6];
        sl_ivl_q[k6]   <= nxt_ivl[k6];
      end
    end
  end

  // Engine state
  wire hold_set = win_shift && (sl_op_q[1] == ICN_GCL_OP_HOLD);
  wire hold_clear = win_shift && ((sl_op_q[1] == ICN_GCL_OP_RELEASE) || win_swap) && !hold_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_running_q     <= 1'b0;
      eng_pending_q     <= 1'b0;
      eng_swap_in_q     <= 1'b0;
      eng_oper_bank_q   <= 1'b0;
      eng_oper_always_q <= 8'hFF;
      eng_pend_always_q <= 8'hFF;
      eng_hold_state_q  <= 1'b0;
      eng_closing_q     <= 8'd0;
      eng_swap_pulse_q  <= 1'b0;
      eng_cct_d_q       <= DIST_FAR;
      eng_cct_far_q     <= 1'b1;
    end else if (time_step) begin
      eng_running_q    <= 1'b0;
      eng_pending_q    <= 1'b0;
      eng_swap_in_q    <= 1'b0;
      eng_hold_state_q <= 1'b0;
      eng_closing_q    <= 8'd0;
      eng_swap_pulse_q <= 1'b0;
      eng_cct_d_q      <= DIST_FAR;
      eng_cct_far_q    <= 1'b1;
    end else begin
      eng_cct_d_q      <= cct_dec;
      eng_cct_far_q    <= cct_src_far;
      eng_closing_q    <= win_shift ? (sl_gates_q[0] & ~sl_gates_q[1]) : 8'd0;
      eng_swap_pulse_q <= win_swap;
      if (hold_set) eng_hold_state_q <= 1'b1;
      else if (hold_clear) eng_hold_state_q <= 1'b0;
      if (cmt_apply) begin
        eng_pending_q     <= 1'b1;
        eng_pend_always_q <= cmt_always_q;
      end
      if (wlk_append && wlk_swap_q) eng_swap_in_q <= 1'b1;
      if (win_swap) begin
        eng_running_q     <= 1'b1;
        eng_pending_q     <= 1'b0;
        eng_swap_in_q     <= 1'b0;
        eng_oper_bank_q   <= !eng_oper_bank_q;
        eng_oper_always_q <= eng_pend_always_q;
      end
    end
  end

  // Closes per class over the next four events
  reg [DW-1:0] cls_dist[0:7];
  reg [7:0] cls_hold;
  reg [7:0] cls_never;
  reg [7:0] cls_found;
  reg [7:0] cls_open_before;
  reg cls_swap_seen;
  reg [DW-1:0] cls_horizon;
  reg cls_early;
  reg cls_lead_in[1:NLOOK];
  reg cls_pre_close[1:NLOOK];
  integer c1;
  integer c2;

  always @(*) begin
    // the horizon is the fourth event, or the last one the walker has made so far
    cls_horizon = {DW{1'b0}};
    for (k7 = 1; k7 <= NLOOK; k7 = k7 + 1) if (sl_v_q[k7]) cls_horizon = sl_d_q[k7];
    cls_found       = 8'd0;
    cls_hold        = 8'd0;
    cls_open_before = 8'hFF;
    cls_swap_seen   = 1'b0;
    cls_never       = 8'd0;
    for (c1 = 0; c1 < 8; c1 = c1 + 1) cls_dist[c1] = cls_horizon;
    for (k7 = 1; k7 <= NLOOK; k7 = k7 + 1) begin
      if (sl_v_q[k7]) begin
        if (sl_swap_q[k7] && !cls_swap_seen) begin
          cls_swap_seen = 1'b1;
          cls_never     = cls_open_before & eng_pend_always_q;
        end
        for (c1 = 0; c1 < 8; c1 = c1 + 1) begin
          if (!cls_found[c1] && !sl_gates_q[k7][c1]) begin
            cls_found[c1] = 1'b1;
            cls_dist[c1]  = sl_d_q[k7];
            cls_hold[c1]  = (sl_op_q[k7] == ICN_GCL_OP_HOLD) || hold_classes[c1];
          end
        end
        if (!cls_swap_seen) cls_open_before = cls_open_before & sl_gates_q[k7];
      end
    end
    if (!eng_pending_q) cls_never = eng_running_q ? eng_oper_always_q : 8'hFF;
    else if (!cls_swap_seen) cls_never = 8'd0;
    cls_never = cls_never & sl_gates_q[0];

    // hold rises once a SetAndHoldMAC event, or an event that closes a preemptable class, is
    // within the lead
    cls_early = 1'b0;
    for (k7 = 1; k7 <= NLOOK; k7 = k7 + 1) begin
      cls_lead_in[k7] = sl_d_q[k7][DW-1] ||
                        ((sl_d_q[k7][DW-2:22] == {(DW - 23) {1'b0}}) &&
                         (sl_d_q[k7][21:0] <= hold_lead));
      cls_pre_close[k7] = |(sl_gates_q[k7-1] & ~sl_gates_q[k7] & hold_classes);
      if (sl_v_q[k7] && ((sl_op_q[k7] == ICN_GCL_OP_HOLD) || cls_pre_close[k7]) &&
          cls_lead_in[k7])
        cls_early = 1'b1;
    end
  end

  reg [8*DW-1:0] out_dist_q;
  reg [7:0] out_hold_q;
  reg [7:0] out_never_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dist_q  <= {(8 * DW) {1'b0}};
      out_hold_q  <= 8'd0;
      out_never_q <= 8'hFF;
      eng_hold_q  <= 1'b0;
    end else if (time_step) begin
      out_dist_q  <= {(8 * DW) {1'b0}};
      out_hold_q  <= 8'd0;
      out_never_q <= 8'hFF;
      eng_hold_q  <= 1'b0;
    end else begin
      for (c2 = 0; c2 < 8; c2 = c2 + 1) out_dist_q[DW*c2+:DW] <= cls_dist[c2];
      out_hold_q  <= cls_hold;
      out_never_q <= cls_never;
      eng_hold_q  <= (eng_hold_state_q && !hold_clear) || hold_set || cls_early;
    end
  end

  assign running      = eng_running_q;
  assign pending      = eng_pending_q;
  assign oper_bank    = eng_oper_bank_q;
  assign swap_now     = win_swap;
  assign swap_pulse   = eng_swap_pulse_q;
  assign head_index   = sl_idx_q[0];
  assign hold         = eng_hold_q;
  assign gate_open    = sl_gates_q[0];
  assign gate_closing = eng_closing_q;
  assign close_dist   = out_dist_q;
  assign close_hold   = out_hold_q;
  assign never_close  = out_never_q;

endmodule
