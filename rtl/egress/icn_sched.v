// Egress scheduler of one port.
// A class is eligible when its head frame is known, its gate is open, the frame fits before the
// gate closes and its shaper allows it. While preemption is active the express classes go to
// the express reader and the preemptable ones to the preemptable reader, which is closed while
// hold is asserted. Hold rises ahead of SetAndHoldMAC events and of every close of a
// preemptable class. Otherwise every class goes to the express reader, and during verify a
// preemptable class waits for a frame short enough for the blocking bound. The highest eligible
// class of each set is offered while that path is open. A class taken on one path is not offered
// on the other until the first path's reader is idle, so a change of the preemption mode never
// lets a frame pass an earlier one of its class. The class of each frame taken is kept until the
// MAC shows the frame on the wire, which drives the shapers' transmit state and, on a line port,
// the overrun count at gate closes.

module icn_sched #(
    parameter PORT = 0
) (
    input wire clk,
    input wire rst_n,

    // buffer manager: queue state and head frame lengths of this port's queues
    input wire [     7:0] q_nonempty,
    input wire [     7:0] q_head_valid,
    input wire [8*11-1:0] q_head_len,

    // port registers: PORT_PREEMPT, addFragSize from PORT_MM_CTRL, and R-TAG insertion from
    // FRER_PORT_RTAG
    input wire [7:0] preempt_mask,
    input wire [1:0] add_frag_size,
    input wire       rtag_insert,

    // Port status: sts_port_down and the merge sublayer's sts_*, and hold back to the merge
    // sublayer. sts_tx_active must be high while a reader's frame or mPacket is on the wire, but
    // not for verify or respond, and sts_ptx_open must not rise before the last preemptable frame
    // has been sent whole.
    input  wire port_down,
    input  wire sts_tx_open,
    input  wire sts_ptx_open,
    input  wire sts_mm_active,
    input  wire sts_mm_verifying,
    input  wire sts_tx_active,
    input  wire sts_tx_pre,
    output wire hold,

    // icn_time: time bus and the pulse of every set or offset
    input wire [47:0] ptp_time_sec,
    input wire [29:0] ptp_time_ns,
    input wire        time_step,

    // icn_sched_regs: this port's block of region 8 (sch_cfg_*)
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [ 7:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    // icn_sched_regs: sch_gate_change, sch_gate_error and sch_overrun, one-cycle pulses
    output wire irq_gate_change,
    output wire irq_gate_error,
    output wire overrun,

    // Express reader, or the only reader of the host port. exp_busy must be high from the cycle
    // after a take until the frame's last byte has entered the MAC.
    output wire       exp_sel_valid,
    input  wire       exp_sel_ready,
    output wire [2:0] exp_sel_class,
    input  wire       exp_busy,

    // preemptable reader, with busy as above
    output wire       pre_sel_valid,
    input  wire       pre_sel_ready,
    output wire [2:0] pre_sel_class,
    input  wire       pre_busy
);

  `include "icn_params.vh"

  // Cycles from a taken offer until the head state and the fit check show the next frame: the
  // queue state takes 6, and the fit check adds two stages.
  localparam [3:0] STALE_CYCLES = 4'd8;
  localparam NC = ICN_NUM_CLASSES;
  localparam IS_HOST = (PORT == ICN_HOST_PORT);

  // Registers
  wire [    47:0] adm_base_sec;
  wire [    29:0] adm_base_ns;
  wire [    29:0] adm_cycle;
  wire [    29:0] adm_ext;
  wire [     6:0] adm_len;
  wire            commit_req;
  wire            commit_done;
  wire            commit_ok;
  wire            lst_req;
  wire            lst_we;
  wire            lst_oper;
  wire [     5:0] lst_index;
  wire [     7:0] lst_wgates;
  wire [     1:0] lst_wop;
  wire [    29:0] lst_wivl;
  wire            lst_done;
  wire [     7:0] lst_rgates;
  wire [     1:0] lst_rop;
  wire [    29:0] lst_rivl;
  wire            gate_running;
  wire            gate_pending;
  wire            gate_hold;
  wire [     5:0] gate_head_index;
  wire [    47:0] cct_sec;
  wire [    29:0] cct_ns;
  wire [    47:0] oper_base_sec;
  wire [    29:0] oper_base_ns;
  wire [    29:0] oper_cycle;
  wire [    29:0] oper_ext;
  wire [     6:0] oper_len;
  wire [     7:0] cbs_enable;
  wire [8*28-1:0] cbs_idle_slope;
  wire [8*19-1:0] cbs_hi_credit;
  wire [8*19-1:0] cbs_lo_credit;
  wire [8*21-1:0] cbs_send_int;
  wire [8*20-1:0] cbs_send_frac;
  wire [8*22-1:0] cbs_lo_margin;
  wire [8*22-1:0] cbs_hi_margin;
  wire [8*32-1:0] cbs_credit;
  wire [  NC-1:0] gate_open;

  icn_sched_cfg u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_req       (cfg_req),
      .cfg_we        (cfg_we),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ack       (cfg_ack),
      .cfg_rdata     (cfg_rdata),
      .cfg_err       (cfg_err),
      .adm_base_sec  (adm_base_sec),
      .adm_base_ns   (adm_base_ns),
      .adm_cycle     (adm_cycle),
      .adm_ext       (adm_ext),
      .adm_len       (adm_len),
      .commit_req    (commit_req),
      .commit_done   (commit_done),
      .commit_ok     (commit_ok),
      .lst_req       (lst_req),
      .lst_we        (lst_we),
      .lst_oper      (lst_oper),
      .lst_index     (lst_index),
      .lst_wgates    (lst_wgates),
      .lst_wop       (lst_wop),
      .lst_wivl      (lst_wivl),
      .lst_done      (lst_done),
      .lst_rgates    (lst_rgates),
      .lst_rop       (lst_rop),
      .lst_rivl      (lst_rivl),
      .running       (gate_running),
      .pending       (gate_pending),
      .hold          (gate_hold),
      .gate_open     (gate_open),
      .head_index    (gate_head_index),
      .cct_sec       (cct_sec),
      .cct_ns        (cct_ns),
      .oper_base_sec (oper_base_sec),
      .oper_base_ns  (oper_base_ns),
      .oper_cycle    (oper_cycle),
      .oper_ext      (oper_ext),
      .oper_len      (oper_len),
      .cbs_enable    (cbs_enable),
      .cbs_idle_slope(cbs_idle_slope),
      .cbs_hi_credit (cbs_hi_credit),
      .cbs_lo_credit (cbs_lo_credit),
      .cbs_send_int  (cbs_send_int),
      .cbs_send_frac (cbs_send_frac),
      .cbs_lo_margin (cbs_lo_margin),
      .cbs_hi_margin (cbs_hi_margin),
      .cbs_credit    (cbs_credit),
      .irq_gate_error(irq_gate_error)
  );

  // Gate engine
  wire [       21:0] hold_lead;
  wire [     NC-1:0] gate_closing;
  wire [   8*34-1:0] close_dist;
  wire [     NC-1:0] close_hold;
  wire [     NC-1:0] never_close;

  icn_sched_gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .ptp_time_sec (ptp_time_sec),
      .ptp_time_ns  (ptp_time_ns),
      .time_step    (time_step),
      .adm_base_sec (adm_base_sec),
      .adm_base_ns  (adm_base_ns),
      .adm_cycle    (adm_cycle),
      .adm_ext      (adm_ext),
      .adm_len      (adm_len),
      .commit_req   (commit_req),
      .commit_done  (commit_done),
      .commit_ok    (commit_ok),
      .lst_req      (lst_req),
      .lst_we       (lst_we),
      .lst_oper     (lst_oper),
      .lst_index    (lst_index),
      .lst_wgates   (lst_wgates),
      .lst_wop      (lst_wop),
      .lst_wivl     (lst_wivl),
      .lst_done     (lst_done),
      .lst_rgates   (lst_rgates),
      .lst_rop      (lst_rop),
      .lst_rivl     (lst_rivl),
      .hold_lead    (hold_lead),
      .hold_classes (preempt_mask),
      .running      (gate_running),
      .pending      (gate_pending),
      .hold         (gate_hold),
      .swap_pulse   (irq_gate_change),
      .head_index   (gate_head_index),
      .cct_sec      (cct_sec),
      .cct_ns       (cct_ns),
      .oper_base_sec(oper_base_sec),
      .oper_base_ns (oper_base_ns),
      .oper_cycle   (oper_cycle),
      .oper_ext     (oper_ext),
      .oper_len     (oper_len),
      .gate_open    (gate_open),
      .gate_closing (gate_closing),
      .close_dist   (close_dist),
      .close_hold   (close_hold),
      .never_close  (never_close)
  );

  assign hold = gate_hold;

  // Fit check
  wire [NC-1:0] fit_ok;
  wire [NC-1:0] short_ok;

  icn_sched_fit #(
      .PORT(PORT)
  ) u_fit (
      .clk          (clk),
      .rst_n        (rst_n),
      .q_head_len   (q_head_len),
      .preempt_mask (preempt_mask),
      .mm_active    (sts_mm_active),
      .add_frag_size(add_frag_size),
      .rtag_insert  (rtag_insert),
      .close_dist   (close_dist),
      .close_hold   (close_hold),
      .never_close  (never_close),
      .hold_lead    (hold_lead),
      .fit_ok       (fit_ok),
      .short_ok     (short_ok)
  );

  // Frames on the wire
  // A frame goes on the wire some time after its class was taken, and the next take on the
  // same path only comes once the frame has left, so the class is latched when the MAC shows
  // the path active.
  reg  [     2:0] wire_exp_last_q;
  reg  [     2:0] wire_pre_last_q;
  reg  [     2:0] wire_exp_class_q;
  reg  [     2:0] wire_pre_class_q;
  reg             wire_exp_seen_q;
  reg             wire_pre_seen_q;
  reg             wire_exp_act_q;
  reg             wire_pre_act_q;
  reg             wire_overrun_q;
  wire            wire_exp_act = sts_tx_active && !sts_tx_pre;
  wire            wire_pre_act = sts_tx_active && sts_tx_pre;
  wire            wire_exp_rise = wire_exp_act && !wire_exp_act_q;
  wire            wire_pre_rise = wire_pre_act && !wire_pre_act_q;
  wire [     2:0] wire_exp_class = wire_exp_rise ? wire_exp_last_q : wire_exp_class_q;
  wire [     2:0] wire_pre_class = wire_pre_rise ? wire_pre_last_q : wire_pre_class_q;
  reg  [  NC-1:0] wire_transmit;
  integer c1;

  always @(*) begin
    for (c1 = 0; c1 < NC; c1 = c1 + 1)
      wire_transmit[c1] = (wire_exp_act && wire_exp_seen_q && (wire_exp_class == c1[2:0])) ||
                         (wire_pre_act && wire_pre_seen_q && (wire_pre_class == c1[2:0]));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_exp_last_q  <= 3'd0;
      wire_pre_last_q  <= 3'd0;
      wire_exp_class_q <= 3'd0;
      wire_pre_class_q <= 3'd0;
      wire_exp_seen_q  <= 1'b0;
      wire_pre_seen_q  <= 1'b0;
      wire_exp_act_q   <= 1'b0;
      wire_pre_act_q   <= 1'b0;
      wire_overrun_q   <= 1'b0;
    end else begin
      wire_exp_act_q   <= wire_exp_act;
      wire_pre_act_q   <= wire_pre_act;
      wire_exp_class_q <= wire_exp_class;
      wire_pre_class_q <= wire_pre_class;
      if (exp_sel_valid && exp_sel_ready) begin
        wire_exp_last_q <= exp_sel_class;
        wire_exp_seen_q <= 1'b1;
      end
      if (pre_sel_valid && pre_sel_ready) begin
        wire_pre_last_q <= pre_sel_class;
        wire_pre_seen_q <= 1'b1;
      end
      wire_overrun_q <= |(gate_closing & wire_transmit);
    end
  end

  assign overrun = IS_HOST ? 1'b0 : wire_overrun_q;

  // Shapers
  wire [NC-1:0] shaper_ok;

  icn_sched_cbs u_cbs (
      .clk           (clk),
      .rst_n         (rst_n),
      .cbs_enable    (cbs_enable),
      .cbs_idle_slope(cbs_idle_slope),
      .cbs_hi_credit (cbs_hi_credit),
      .cbs_lo_credit (cbs_lo_credit),
      .cbs_send_int  (cbs_send_int),
      .cbs_send_frac (cbs_send_frac),
      .cbs_lo_margin (cbs_lo_margin),
      .cbs_hi_margin (cbs_hi_margin),
      .transmit      (wire_transmit),
      .gate_open     (gate_open),
      .q_nonempty    (q_nonempty),
      .shaper_ok     (shaper_ok),
      .credit        (cbs_credit)
  );

  // Fit inputs settled
  // fit_ok shows the head length of two cycles ago, so a frame that has just reached the head
  // of an empty queue waits until it has been there that long. A change of the preemption mode
  // waits the same way.
  reg  [NC-1:0] head_seen_q1;
  reg  [NC-1:0] head_seen_q2;
  reg  [  11:0] fit_mode_q1;
  reg  [  11:0] fit_mode_q2;
  wire [  11:0] fit_mode = {rtag_insert, sts_mm_active, add_frag_size, preempt_mask};
  wire          fit_mode_steady = (fit_mode == fit_mode_q1) && (fit_mode_q1 == fit_mode_q2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen_q1 <= {NC{1'b0}};
      head_seen_q2 <= {NC{1'b0}};
      fit_mode_q1  <= 12'd0;
      fit_mode_q2  <= 12'd0;
    end else begin
      head_seen_q1 <= q_head_valid;
      head_seen_q2 <= q_head_valid & head_seen_q1;
      fit_mode_q1  <= fit_mode;
      fit_mode_q2  <= fit_mode_q1;
    end
  end

  // Eligibility
  reg  [NC-1:0] sch_exp_elig_q;
  reg  [NC-1:0] sch_pre_elig_q;
  wire [NC-1:0] sch_held_by_exp;
  wire [NC-1:0] sch_held_by_pre;
  wire [NC-1:0] sch_base = q_head_valid & head_seen_q2 & {NC{fit_mode_steady}} & gate_open &
                           fit_ok & shaper_ok;
  wire [NC-1:0] sch_long_in_verify = preempt_mask & ~short_ok & {NC{sts_mm_verifying}};
  wire [NC-1:0] sch_exp_want = sch_base & ~sch_long_in_verify &
                               (sts_mm_active ? ~preempt_mask : {NC{1'b1}});
  wire [NC-1:0] sch_pre_want = sts_mm_active ? (sch_base & preempt_mask) : {NC{1'b0}};

  // Once the mode has moved a class off the preemptable path while a frame of it is open there,
  // that path takes no new frame until its reader is idle. Otherwise a steady stream of other
  // preemptable classes would keep the reader busy, and the class would wait on the express path
  // for as long.
  wire          sch_pre_drain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_exp_elig_q <= {NC{1'b0}};
      sch_pre_elig_q <= {NC{1'b0}};
    end else begin
      sch_exp_elig_q <= sch_exp_want & ~sch_held_by_pre;
      sch_pre_elig_q <= sch_pre_want & ~sch_held_by_exp & {NC{!sch_pre_drain}};
    end
  end

  // Classes held by each path
  // A class is held from the cycle it is eligible on a path until that path's reader is idle
  // with no offer pending. Its frame has then entered the MAC except for a few bytes, too few to
  // be cut, so a frame the other path takes afterwards goes on the wire behind it. The two
  // eligible sets are never both set for one class, because a mode change holds every class
  // back for two cycles.
  reg  [NC-1:0] sch_exp_taken_q;
  reg  [NC-1:0] sch_pre_taken_q;
  reg  [NC-1:0] sch_exp_offered;
  reg  [NC-1:0] sch_pre_offered;
  wire          sch_exp_valid;
  wire          sch_pre_valid;
  integer c2;

  always @(*) begin
    for (c2 = 0; c2 < NC; c2 = c2 + 1) begin
      sch_exp_offered[c2] = sch_exp_valid && (exp_sel_class == c2[2:0]);
      sch_pre_offered[c2] = sch_pre_valid && (pre_sel_class == c2[2:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_exp_taken_q <= {NC{1'b0}};
      sch_pre_taken_q <= {NC{1'b0}};
    end else begin
      sch_exp_taken_q <= (exp_busy ? sch_exp_taken_q : {NC{1'b0}}) | sch_exp_offered;
      sch_pre_taken_q <= (pre_busy ? sch_pre_taken_q : {NC{1'b0}}) | sch_pre_offered;
    end
  end

  assign sch_held_by_exp = sch_exp_elig_q | sch_exp_offered | sch_exp_taken_q;
  assign sch_held_by_pre = sch_pre_elig_q | sch_pre_offered | sch_pre_taken_q;
  assign sch_pre_drain   = |((sch_pre_offered | sch_pre_taken_q) & ~preempt_mask);

  // Offers
  // A pending offer is drained through the pick's take path as soon as its path closes, so an
  // offer chosen before is never taken later with an out-of-date class. The hold-off this
  // starts only delays the first offer after the path opens again by a few cycles.
  wire sch_exp_up = !port_down && sts_tx_open;
  wire sch_pre_up = !port_down && sts_ptx_open && !gate_hold;

  icn_sched_pick u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .elig     (sch_exp_elig_q & {NC{sch_exp_up}}),
      .stale    (STALE_CYCLES),
      .sel_valid(sch_exp_valid),
      .sel_ready(exp_sel_ready || !sch_exp_up),
      .sel_class(exp_sel_class)
  );

  icn_sched_pick u_pre (
      .clk      (clk),
      .rst_n    (rst_n),
      .elig     (sch_pre_elig_q & {NC{sch_pre_up}}),
      .stale    (STALE_CYCLES),
      .sel_valid(sch_pre_valid),
      .sel_ready(pre_sel_ready || !sch_pre_up),
      .sel_class(pre_sel_class)
  );

  assign exp_sel_valid = sch_exp_valid && sch_exp_up;
  assign pre_sel_valid = sch_pre_valid && sch_pre_up;

endmodule
