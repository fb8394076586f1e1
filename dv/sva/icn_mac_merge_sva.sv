// Bound checks of the merge sublayer: byte pulls, fragment rules, hold, delimiters and counts

module icn_mac_merge_sva #(
    parameter DATA_W = 4,
    parameter PTR_W  = 3
) (
    input logic clk,
    input logic rst_n,
    input logic port_down,

    // intakes
    input logic        e_valid,
    input logic        e_ready,
    input logic        p_valid,
    input logic        p_ready,
    input logic        p_last,
    input logic        e_draining,
    input logic        e_pending,
    input logic        p_draining,
    input logic        p_len_load,
    input logic [10:0] p_len,

    // codec
    input logic       pkt_valid,
    input logic       pkt_ready,
    input logic [7:0] pkt_smd,
    input logic       pkt_short_pre,
    input logic       cdc_in_ready,
    input logic       cdc_in_valid,
    input logic [7:0] cdc_in_data,
    input logic       cdc_in_last,

    // transmit FIFO write half and the wire window
    input logic              fifo_in_reset,
    input logic              fifo_wr_en,
    input logic [DATA_W+1:0] fifo_wr_data,
    input logic [ PTR_W-1:0] fifo_wr_index,
    input logic              fifo_vis_valid,
    input logic [ PTR_W-1:0] fifo_vis_index,
    input logic              tx_active,
    input logic              tx_pre,

    // merge state
    input logic [1:0] cfg_mm_add_frag_size,
    input logic       mm_hold_q,
    input logic       mm_active,
    input logic [1:0] mm_respond_q,
    input logic       respond_start,
    input logic       verify_start,
    input logic       p_open,
    input logic       cut_take,
    input logic       p_data_take,
    input logic       p_express,

    // receive
    input logic rx_sof,
    input logic rx_flushing
);

  `include "icn_smd_codes.vh"

  wire start = pkt_valid && pkt_ready;
  wire start_s = start && (pkt_smd inside {ICN_SMD_S0, ICN_SMD_S1, ICN_SMD_S2, ICN_SMD_S3});
  wire start_c = start && (pkt_smd inside {ICN_SMD_C0, ICN_SMD_C1, ICN_SMD_C2, ICN_SMD_C3});
  wire start_vr = start && (pkt_smd == ICN_SMD_V || pkt_smd == ICN_SMD_R);
  wire pull = cdc_in_valid && cdc_in_ready;

  // Verify and respond after a chosen express frame
  // An express frame offered or fetched in this or the last cycle, or waiting in the intake,
  // goes on the wire before any verify or respond, so the fit check needs no room for one.
  a_vr_after_chosen_express :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_vr |-> !e_pending && !$past(e_pending) && !e_valid);

  // An intake byte moves only with a pull of the codec or a drain
  a_e_byte_pulled :
  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_ready |-> pull || e_draining);

  a_p_byte_pulled :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_valid && p_ready |-> p_data_take || p_draining);

  a_start_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready |-> !pull);

  a_short_preamble_for_c :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> pkt_short_pre == start_c);

  // Our own view of the preemptable frame: its length, the bytes taken in all its fragments
  // and in the current one, the addFragSize of the current fragment
  logic [10:0] len_q;
  int          frame_bytes_q;
  int          frag_bytes_q;
  int          frag_min_q;
  logic        count_next_q;
  logic [ 1:0] fcnt_q;
  logic [ 1:0] next_fcnt_q;
  logic [ 1:0] ccnt_q;
  logic        frame_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_q         <= '0;
      frame_bytes_q <= 0;
      frag_bytes_q  <= 0;
      frag_min_q    <= 60;
      count_next_q  <= 1'b0;
      fcnt_q        <= '0;
      next_fcnt_q   <= '0;
      ccnt_q        <= '0;
      frame_open_q  <= 1'b0;
    end else begin
      if (p_len_load) len_q <= p_len;
      if (start) begin
        frag_bytes_q <= 0;
        frag_min_q   <= 64 * (1 + int'(cfg_mm_add_frag_size)) - 4;
      end
      if (start_s) begin
        frame_bytes_q <= 0;
        fcnt_q        <= next_fcnt_q;
        next_fcnt_q   <= next_fcnt_q + 2'd1;
        ccnt_q        <= '0;
        frame_open_q  <= 1'b1;
      end
      if (start_c) count_next_q <= 1'b1;
      if (pull && count_next_q) begin
        count_next_q <= 1'b0;
        ccnt_q       <= ccnt_q + 2'd1;
      end
      if (p_data_take) begin
        frame_bytes_q <= frame_bytes_q + 1;
        frag_bytes_q  <= frag_bytes_q + 1;
      end
      // a frame ends with its last byte, sent or drained, or with the port going down
      if ((p_valid && p_ready && p_last) || port_down) begin
        frame_bytes_q <= 0;
        frame_open_q  <= 1'b0;
      end
    end
  end

  wire legal_point = !p_express && (frag_bytes_q >= frag_min_q) &&
      (int'(len_q) - frame_bytes_q >= 64);

  // Minimum fragment and remainder
  a_cut_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cut_take |-> legal_point)
  else $error("cut after %0d fragment bytes, %0d of %0d frame bytes", frag_bytes_q, frame_bytes_q,
              len_q);

  // Hold ends the fragment at the first legal point and starts no preemptable mPacket
  a_hold_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) mm_hold_q && legal_point |-> !p_data_take);

  a_hold_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_s |-> !mm_hold_q && mm_active);

  a_hold_no_continuation :
  assert property (@(posedge clk) disable iff (!rst_n) start_c |-> !mm_hold_q);

  // An express frame waiting takes the first legal point too
  a_express_cuts :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_valid && !e_draining && legal_point |-> !p_data_take);

  // Only hold or a waiting express frame cuts, never the bytes of a drained one
  a_cut_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_take |-> mm_hold_q || (e_valid && !e_draining));

  // An express frame offered or in its reader goes before any preemptable mPacket
  a_express_first :
  assert property (@(posedge clk) disable iff (!rst_n) start_s || start_c |-> !$past(e_pending));

  // Delimiters and counts
  a_s_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_s |-> pkt_smd == (next_fcnt_q == 2'd0 ? ICN_SMD_S0 : next_fcnt_q == 2'd1 ? ICN_SMD_S1 :
                              next_fcnt_q == 2'd2 ? ICN_SMD_S2 : ICN_SMD_S3));

  a_c_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_c |-> pkt_smd == (fcnt_q == 2'd0 ? ICN_SMD_C0 : fcnt_q == 2'd1 ? ICN_SMD_C1 :
                              fcnt_q == 2'd2 ? ICN_SMD_C2 : ICN_SMD_C3));

  a_c_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) start_c |-> frame_open_q);

  a_fragment_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pull && count_next_q |-> cdc_in_data == (ccnt_q == 2'd0 ? ICN_FRAG_CNT0 :
                                               ccnt_q == 2'd1 ? ICN_FRAG_CNT1 :
                                               ccnt_q == 2'd2 ? ICN_FRAG_CNT2 : ICN_FRAG_CNT3));

  a_no_new_frame_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) start_s |-> !frame_open_q);

  // The reader's length is the frame as sent
  a_len_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_data_take && p_last |-> frame_bytes_q + 1 == int'(len_q))
  else $error("frame of %0d bytes announced as %0d", frame_bytes_q + 1, len_q);

  // Verify and respond between frames, and a respond only when one is owed
  a_vr_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) start_vr |-> !p_open && !frame_open_q);

  a_respond_owed :
  assert property (@(posedge clk) disable iff (!rst_n) respond_start |-> mm_respond_q != 2'd0);

  a_one_vr_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(respond_start && verify_start));

  // Wire window
  // Our own copy of every FIFO entry's tx_en and mPacket kind, taken from the codec's writes
  // and the delimiter of each start. The window must show the entry last popped as the write
  // half sees it, a reader's frame only, and nothing while the FIFO is in reset.
  localparam DEPTH = 1 << PTR_W;

  logic [DEPTH-1:0] ghost_en_q;
  logic [DEPTH-1:0] ghost_vr_q;
  logic [DEPTH-1:0] ghost_pre_q;
  logic             writing_vr_q;
  logic             writing_pre_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_en_q    <= '0;
      ghost_vr_q    <= '0;
      ghost_pre_q   <= '0;
      writing_vr_q  <= 1'b0;
      writing_pre_q <= 1'b0;
    end else begin
      if (start) begin
        writing_vr_q  <= start_vr;
        writing_pre_q <= start_s || start_c;
      end
      if (fifo_wr_en) begin
        ghost_en_q[fifo_wr_index]  <= fifo_wr_data[DATA_W];
        ghost_vr_q[fifo_wr_index]  <= writing_vr_q;
        ghost_pre_q[fifo_wr_index] <= writing_pre_q;
      end
    end
  end

  // entry last popped
  wire [PTR_W-1:0] last_popped = fifo_vis_index - PTR_W'(1);
  logic            popped_en_q;
  logic            popped_frame_q;
  logic            popped_pre_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_en_q    <= 1'b0;
      popped_frame_q <= 1'b0;
      popped_pre_q   <= 1'b0;
    end else if (fifo_in_reset) begin
      popped_en_q    <= 1'b0;
      popped_frame_q <= 1'b0;
      popped_pre_q   <= 1'b0;
    end else if (fifo_vis_valid) begin
      popped_en_q    <= ghost_en_q[last_popped];
      popped_frame_q <= ghost_en_q[last_popped] && !ghost_vr_q[last_popped];
      popped_pre_q   <= ghost_en_q[last_popped] && !ghost_vr_q[last_popped] &&
          ghost_pre_q[last_popped];
    end
  end

  a_wire_active_has_en :
  assert property (@(posedge clk) disable iff (!rst_n) tx_active |-> popped_en_q);

  a_wire_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_active == popped_frame_q && tx_pre == popped_pre_q);

  a_wire_low_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_reset |=> !tx_active);

  // Receive: no burst starts while the held trailer is still being passed
  a_rx_no_sof_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rx_flushing |-> !rx_sof);

  // Requests on the lanes of a preemptable frame
  // The byte last pulled owns the cycles until its last lane is written, and the cycle after
  // that write as well, because the next byte is pulled and the cut decided in that cycle. A
  // request is an express frame reaching the sublayer or a rise of hold as the sublayer sees it.
  localparam int LANES = 8 / DATA_W;

  logic held_data_q;
  logic held_last_q;
  logic held_before_last_q;
  logic held_min_q;
  int   held_lanes_q;
  logic held_done_q;
  logic express_seen_q;
  logic hold_seen_q;

  wire  express_waits = e_valid && !e_draining;
  wire  lane_write = fifo_wr_en && fifo_wr_data[DATA_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_data_q        <= 1'b0;
      held_last_q        <= 1'b0;
      held_before_last_q <= 1'b0;
      held_min_q         <= 1'b0;
      held_lanes_q       <= LANES;
      held_done_q        <= 1'b0;
      express_seen_q     <= 1'b0;
      hold_seen_q        <= 1'b0;
    end else begin
      express_seen_q <= express_waits;
      hold_seen_q    <= mm_hold_q;
      if (pull) begin
        held_data_q        <= p_data_take && !p_express;
        held_last_q        <= p_last;
        held_before_last_q <= (int'(len_q) - frame_bytes_q == 2);
        held_min_q         <= (frag_bytes_q + 1 == frag_min_q);
        held_lanes_q       <= 0;
        held_done_q        <= 1'b0;
      end else if (lane_write && held_lanes_q < LANES) begin
        held_lanes_q <= held_lanes_q + 1;
        held_done_q  <= (held_lanes_q == LANES - 1);
      end else begin
        held_done_q <= 1'b0;
      end
    end
  end

  wire request = (express_waits && !express_seen_q) || (mm_hold_q && !hold_seen_q);
  wire on_last_lane = held_data_q && (held_lanes_q == LANES - 1 || held_done_q);
  wire on_first_lane = held_data_q && held_lanes_q == 0;

  wire at_last = request && held_last_q && on_last_lane;
  wire at_before_last = request && ((LANES == 2) ? held_last_q && on_first_lane :
                                                   held_before_last_q && on_last_lane);
  wire at_minimum = request && held_min_q && on_last_lane;

  if (LANES == 2) begin : g_nibble
    c_merge_request_last_nibble :
    cover property (@(posedge clk) disable iff (!rst_n) at_last);
    c_merge_request_before_last_nibble :
    cover property (@(posedge clk) disable iff (!rst_n) at_before_last);
    c_merge_request_minimum_nibble :
    cover property (@(posedge clk) disable iff (!rst_n) at_minimum);
  end else begin : g_byte
    c_merge_request_last_byte :
    cover property (@(posedge clk) disable iff (!rst_n) at_last);
    c_merge_request_before_last_byte :
    cover property (@(posedge clk) disable iff (!rst_n) at_before_last);
    c_merge_request_minimum_byte :
    cover property (@(posedge clk) disable iff (!rst_n) at_minimum);
  end

endmodule

bind icn_mac_merge icn_mac_merge_sva #(
    .DATA_W(DATA_W),
    .PTR_W (PTR_W)
) u_sva (
    .pkt_valid    (pkt_valid),
    .pkt_ready    (pkt_ready),
    .pkt_smd      (pkt_smd),
    .pkt_short_pre(pkt_short_pre),
    .cdc_in_ready (cdc_in_ready),
    .cdc_in_valid (cdc_in_valid),
    .cdc_in_data  (cdc_in_data),
    .cdc_in_last  (cdc_in_last),
    .p_express    (u_tx.mtx_p_express_q),
    .rx_flushing  (u_rx.mrx_state_q == u_rx.ST_FLUSH),
    .*
);

// Test plan cover points
module icn_mac_merge_rx_cover (
    input logic clk,
    input logic rst_n,
    input logic start_while_open,
    input logic reset_between
);
  c_merge_start_while_open :
  cover property (@(posedge clk) disable iff (!rst_n) start_while_open);
  c_merge_rx_reset_between :
  cover property (@(posedge clk) disable iff (!rst_n) reset_between);
endmodule

bind icn_mac_merge_rx icn_mac_merge_rx_cover u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .start_while_open(in_sof && mm_enable && !smd_express && smd_start && mrx_open_q),
    .reset_between   (!in_sof && mrx_state_q == 3'd0 && rx_reset && mrx_open_q)
);
