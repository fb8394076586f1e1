// Bound checks of the spur port: receive stream, transmit handshake, line FIFOs and events

module icn_spur_port_sva (
    input logic clk_core,
    input logic rst_core_n,
    input logic init_done,
    input logic mii_rx_clk,
    input logic rst_rx_n,

    // receive stream
    input logic       rx_valid,
    input logic       rx_first,
    input logic       rx_end,
    input logic [4:0] rx_status,

    // transmit stream
    input logic       tx_valid,
    input logic       tx_ready,
    input logic [7:0] tx_data,
    input logic       tx_first,
    input logic       tx_last,
    input logic       tx_fcs_gen,
    input logic       sts_port_down,
    input logic       tx_hold,
    input logic       tx_busy,
    input logic       sts_tx_open,

    // preemptable transmit stream
    input logic        ptx_valid,
    input logic        ptx_ready,
    input logic [ 7:0] ptx_data,
    input logic        ptx_first,
    input logic        ptx_last,
    input logic        ptx_fcs_gen,
    input logic [10:0] ptx_len,
    input logic        ptx_hold,
    input logic        sts_ptx_open,
    input logic        tx_busy_pre,
    input logic        sts_mm_active,

    // fragment stream
    input logic       frag_sof,
    input logic       frag_valid,
    input logic       frag_end,
    input logic [4:0] frag_status,

    // transmit outcomes
    input logic ev_tx_frame,
    input logic ev_tx_underrun,
    input logic ev_tx_abandon,
    input logic ev_tx_discard,
    input logic ev_ptx_abandon,
    input logic ev_ptx_discard,

    // guards
    input logic rx_block,
    input logic sts_rx_cut,
    input logic sts_tx_cut,
    input logic ev_rx_reenable,
    input logic ev_tx_reenable,

    // line FIFOs
    input logic rx_line_want,
    input logic rxf_wr_full,
    input logic rxf_wr_in_reset,
    input logic txf_wr_en,
    input logic txf_wr_full,

    // counter events
    input logic        mib_valid,
    input logic        mib_ready,
    input logic [ 5:0] mib_counter,
    input logic [15:0] mib_octets,
    input logic        mib_ev_lost
);

  `include "icn_drop_reasons.vh"

  // Receive stream framing
  logic rx_open_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) rx_open_q <= 1'b0;
    else if (rx_end) rx_open_q <= 1'b0;
    else if (rx_valid) rx_open_q <= 1'b1;
  end

  a_rx_first_with_byte :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) rx_first |-> rx_valid);

  a_rx_first_only_first :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) rx_valid |-> (rx_first == !rx_open_q));

  a_rx_end_after_byte :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) rx_end |-> rx_open_q && !rx_valid);

  a_rx_status_known :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      rx_end |-> rx_status inside {ICN_RSN_OK, ICN_RSN_FCS, ICN_RSN_RUNT, ICN_RSN_OVERSIZE,
                                   ICN_RSN_RX_ERROR, ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT,
                                   ICN_RSN_RX_RESET});

  // Transmit handshake
  logic tx_in_frame_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) tx_in_frame_q <= 1'b0;
    else if (tx_valid && tx_ready) tx_in_frame_q <= !tx_last;
  end

  a_tx_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      {tx_data, tx_first, tx_last, tx_fcs_gen}
  ));

  a_tx_first_framing :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      tx_valid |-> (tx_first == !tx_in_frame_q))
  else $error("tx_first %0b after a frame that %s", tx_first, tx_in_frame_q ? "is open" : "ended");

  // the intake pauses for one cycle when it flushes a tiny frame that it counts itself
  a_tx_down_takes :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      init_done && sts_port_down && !tx_hold |-> tx_ready);

  // Preemptable transmit handshake, the same rules and the length held for the frame
  logic ptx_in_frame_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) ptx_in_frame_q <= 1'b0;
    else if (ptx_valid && ptx_ready) ptx_in_frame_q <= !ptx_last;
  end

  a_ptx_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      ptx_valid && !ptx_ready |=> ptx_valid && $stable(
      {ptx_data, ptx_first, ptx_last, ptx_fcs_gen, ptx_len}
  ));

  a_ptx_first_framing :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      ptx_valid |-> (ptx_first == !ptx_in_frame_q));

  a_ptx_len_held :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      ptx_valid && ptx_in_frame_q |-> ptx_len == $past(ptx_len));

  a_ptx_down_takes :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      init_done && sts_port_down && !ptx_hold |-> ptx_ready);

  // Every frame taken from either reader gets exactly one outcome: sent, underrun or dropped.
  // At most two of each reader are open at once, one in its intake and one further on.
  int tx_open_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) tx_open_q <= 0;
    else
      tx_open_q <= tx_open_q + int'(tx_valid && tx_ready && tx_first) +
          int'(ptx_valid && ptx_ready && ptx_first) - int'(ev_tx_frame) - int'(ev_tx_underrun) -
          int'(ev_tx_abandon) - int'(ev_tx_discard) - int'(ev_ptx_abandon) -
          int'(ev_ptx_discard);
  end

  a_tx_one_outcome :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) tx_open_q >= 0 && tx_open_q <= 4)
  else $error("%0d transmit frames without an outcome", tx_open_q);

  a_tx_no_ready_in_walk :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !init_done |-> !tx_ready);

  a_ptx_no_ready_in_walk :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !init_done |-> !ptx_ready);

  // Fragment stream framing
  logic frag_open_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) frag_open_q <= 1'b0;
    else if (frag_sof) frag_open_q <= 1'b1;
    else if (frag_end) frag_open_q <= 1'b0;
  end

  a_frag_sof_closed :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) frag_sof |-> !frag_open_q);

  a_frag_bytes_inside :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      frag_valid |-> frag_open_q && !frag_sof && !frag_end);

  // a receive reset between mPackets ends the open frame with a bare frag_end
  a_frag_end_inside :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      frag_end |-> frag_open_q || frag_status == ICN_RSN_RX_RESET);

  a_frag_status_known :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      frag_end |-> frag_status inside {ICN_RSN_OK, ICN_RSN_RUNT, ICN_RSN_RX_ERROR,
                                       ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT, ICN_RSN_RX_RESET});

  // Choice point
  a_tx_open_closed_by_frame :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      tx_valid && tx_ready && tx_first && !sts_port_down |=> ##1 !sts_tx_open);

  // Only a preemptable mPacket on the line lets the express path open early
  a_tx_open_codec_idle :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      sts_tx_open |-> !$past(tx_busy) || $past(tx_busy_pre && sts_mm_active));

  a_ptx_open_codec_idle :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      sts_ptx_open |-> !$past(tx_busy) && $past(sts_mm_active));

  // Re-enables count only when they lift a cut-off
  a_rx_reenable_when_cut :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) ev_rx_reenable |-> sts_rx_cut);

  a_tx_reenable_when_cut :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) ev_tx_reenable |-> sts_tx_cut);

  a_rx_cut_blocks :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) sts_rx_cut |-> rx_block);

  // Line FIFOs never overflow
  a_txf_no_overflow :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) txf_wr_en |-> !txf_wr_full);

  a_rxf_no_overflow :
  assert property (@(posedge mii_rx_clk) disable iff (!rst_rx_n)
      rx_line_want && !rxf_wr_in_reset |-> !rxf_wr_full);

  // Counter events
  a_mib_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      mib_valid && !mib_ready |=> mib_valid && $stable(
      {mib_counter, mib_octets}
  ));

  a_mib_no_loss :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !mib_ev_lost);

endmodule

bind icn_spur_port icn_spur_port_sva u_sva (
    .rx_line_want(u_rx_line.line_armed_q && (u_rx_line.line_dv_q || u_rx_line.line_er_q ||
                                             u_rx_line.line_dv_prev_q)),
    .tx_hold(u_tx_fcs.gen_lost_tail),
    .ptx_hold(u_ptx_fcs.gen_lost_tail),
    .tx_busy_pre(tx_busy && u_merge.cur_pre),
    .*
);

// Test plan cover points
module icn_spur_rx_guard_cover (
    input logic clk,
    input logic rst_n,
    input logic jabber,
    input logic reenable,
    input logic burst
);
  c_spur_jabber_cutoff :
  cover property (@(posedge clk) disable iff (!rst_n) jabber);
  c_spur_reenable_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n) reenable && burst);
endmodule

module icn_spur_tx_guard_cover (
    input logic clk,
    input logic rst_n,
    input logic stall_cut,
    input logic tx_busy
);
  c_spur_tx_stall_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n) stall_cut && tx_busy);
endmodule

bind icn_spur_rx_guard icn_spur_rx_guard_cover u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .jabber  (grd_jabber),
    .reenable(cfg_rx_reenable && rx_cut),
    .burst   (grd_burst_q)
);

bind icn_spur_tx_guard icn_spur_tx_guard_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .stall_cut(wd_trigger && wd_stall_over_q),
    .tx_busy  (tx_busy)
);

`include "dv/sva/icn_line_port_cover.svh"

bind icn_spur_port icn_line_port_cover u_cover (
    .clk_core        (clk_core),
    .rst_core_n      (rst_core_n),
    .rx_clk          (mii_rx_clk),
    .rx_dv           (mii_rx_dv),
    .rst_rx_n        (rst_rx_n),
    .tx_clk          (mii_tx_clk),
    .tx_en           (mii_tx_en),
    .rst_tx_n        (rst_tx_n),
    .p_open          (u_merge.p_open),
    .tx_recover      (tx_recover),
    .frame_taken     (tx_valid && tx_ready && tx_first),
    .jabber_in_pframe(u_rx_guard.grd_jabber && u_merge.u_rx.mrx_open_q)
);
