// Transmit side of the merge sublayer. Between mPackets we pick the next one (express frame,
// continuation of the open preemptable frame, respond, verify, new preemptable frame) and then
// answer each byte pull of the codec. A preemptable fragment is cut at the first byte boundary
// where both the fragment and the rest of the frame are long enough while an express frame waits
// or hold is asserted. The cut is decided on the pull of the next byte, which comes after the
// boundary byte's last lane is written, so an express frame that becomes ready while that byte is
// still being written ends the fragment there. We also turn the codec's per-mPacket outcomes
// into frame counts, and count a preemptable frame abandoned between its fragments ourselves.

module icn_mac_merge_tx (
    input wire clk,
    input wire rst_n,
    input wire port_down,

    // eMAC byte stream
    input  wire       e_valid,
    output wire       e_ready,
    input  wire [7:0] e_data,
    input  wire       e_last,
    input  wire       e_wait,

    // pMAC byte stream and the wire length of its frame
    input  wire        p_valid,
    output wire        p_ready,
    input  wire [ 7:0] p_data,
    input  wire        p_last,
    input  wire [10:0] p_len,

    // merge control
    input  wire       mm_active,
    input  wire [1:0] add_frag_size,
    input  wire       hold,
    input  wire       verify_req,
    output wire       verify_start,
    input  wire       respond_req,
    output wire       respond_start,
    input  wire       vr_clear,

    // codec
    output wire        pkt_valid,
    input  wire        pkt_ready,
    output reg  [ 7:0] pkt_smd,
    output wire        pkt_short_pre,
    input  wire        in_ready,
    output reg         in_valid,
    output reg  [ 7:0] in_data,
    output reg         in_last,
    input  wire        cdc_ev_frame,
    input  wire [15:0] cdc_ev_octets,
    input  wire        cdc_ev_underrun,
    input  wire        cdc_ev_down,

    // state for the port's status
    output wire e_draining,
    output wire p_draining,
    output wire p_open,
    output wire cur_pre,
    output wire cur_pmac,
    output wire cur_vr,
    output wire vr_waiting,

    // events
    output reg        ev_frame,
    output reg [15:0] ev_octets,
    output reg        ev_underrun,
    output reg        ev_e_down,
    output reg        ev_p_down,
    output reg        ev_frag_tx,

    // fragment decisions, for the bound checker
    output wire cut_take,
    output wire p_data_take
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_smd_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] FEED_NONE = 3'd0;
  localparam [2:0] FEED_E = 3'd1;
  localparam [2:0] FEED_COUNT = 3'd2;
  localparam [2:0] FEED_P = 3'd3;
  localparam [2:0] FEED_ZERO = 3'd4;
  localparam [2:0] FEED_MCRC = 3'd5;

  localparam [1:0] KIND_E = 2'd0;
  localparam [1:0] KIND_P = 2'd1;
  localparam [1:0] KIND_VR = 2'd2;

  localparam [1:0] PF_NONE = 2'd0;
  localparam [1:0] PF_OPEN = 2'd1;
  localparam [1:0] PF_FINAL = 2'd2;

  // Verify and respond carry 60 zero bytes. A fragment must carry 64 * (1 + addFragSize) - 4
  // data bytes before it can be cut, and 64 bytes of the frame must be left after the cut.
  localparam [5:0] VR_ZERO_LAST = 6'd59;
  localparam [7:0] FRAG_MIN_0 = 8'd60;
  localparam [7:0] FRAG_STEP = 8'd64;

  reg  [ 2:0] mtx_feed_q;
  reg  [ 1:0] mtx_kind_q;
  reg         mtx_cur_cont_q;
  reg         mtx_cur_final_q;
  reg  [ 1:0] mtx_pf_q;
  reg         mtx_p_first_q;
  reg         mtx_p_express_q;
  reg  [ 1:0] mtx_next_fcnt_q;
  reg  [ 1:0] mtx_p_fcnt_q;
  reg  [ 1:0] mtx_ccnt_q;
  reg  [ 7:0] mtx_frag_need_q;
  reg  [10:0] mtx_p_left_q;
  reg  [10:0] mtx_p_octets_q;
  reg  [31:0] mtx_crc_q;
  reg  [ 5:0] mtx_zero_q;
  reg  [ 1:0] mtx_mcrc_idx_q;
  reg         mtx_e_mid_q;
  reg         mtx_drain_e_q;
  reg         mtx_drain_p_q;

  wire        mtx_p_touched = (mtx_pf_q == PF_OPEN);
  wire        mtx_codec_event = cdc_ev_frame || cdc_ev_underrun || cdc_ev_down;

  // ---------------------------------------------------------------------------------------
  // Next mPacket

  // A continuation or a new preemptable frame also gives way to an express frame that the
  // scheduler has offered or the express reader is still fetching.
  wire        sel_e = e_valid && !mtx_drain_e_q;
  wire        sel_cont = mtx_p_touched && !hold && !e_wait;
  // A verify or respond also waits for an express frame that was chosen before it became due.
  wire        sel_vr_ok = !mtx_p_touched;
  wire        sel_vr_go = sel_vr_ok && vr_clear;
  wire        sel_respond = respond_req && sel_vr_go;
  wire        sel_verify = verify_req && sel_vr_go;
  wire        sel_p_new = p_valid && !mtx_p_touched && !mtx_drain_p_q && !(mm_active && hold) &&
      !e_wait;

  // A start waits out the cycle in which the codec reports an outcome, so the outcome is
  // always taken against the mPacket it belongs to.
  wire        mtx_can_start = (mtx_feed_q == FEED_NONE) && !mtx_codec_event;

  assign pkt_valid = mtx_can_start && (sel_e || sel_cont || sel_respond || sel_verify ||
      sel_p_new);
  wire mtx_start = pkt_valid && pkt_ready;

  reg [2:0] start_feed;
  reg [1:0] start_kind;

  always @(*) begin
    if (sel_e) begin
      start_feed = FEED_E;
      start_kind = KIND_E;
      pkt_smd    = ICN_SMD_E;
    end else if (sel_cont) begin
      start_feed = FEED_COUNT;
      start_kind = KIND_P;
      case (mtx_p_fcnt_q)
        2'd0: pkt_smd = ICN_SMD_C0;
        2'd1: pkt_smd = ICN_SMD_C1;
        2'd2: pkt_smd = ICN_SMD_C2;
        default: pkt_smd = ICN_SMD_C3;
      endcase
    end else if (sel_respond) begin
      start_feed = FEED_ZERO;
      start_kind = KIND_VR;
      pkt_smd    = ICN_SMD_R;
    end else if (sel_verify) begin
      start_feed = FEED_ZERO;
      start_kind = KIND_VR;
      pkt_smd    = ICN_SMD_V;
    end else begin
      start_feed = FEED_P;
      start_kind = KIND_P;
      if (!mm_active) begin
        pkt_smd = ICN_SMD_E;
      end else begin
        case (mtx_next_fcnt_q)
          2'd0: pkt_smd = ICN_SMD_S0;
          2'd1: pkt_smd = ICN_SMD_S1;
          2'd2: pkt_smd = ICN_SMD_S2;
          default: pkt_smd = ICN_SMD_S3;
        endcase
      end
    end
  end

  assign pkt_short_pre = !sel_e && sel_cont;
  assign respond_start = mtx_start && !sel_e && !sel_cont && sel_respond;
  assign verify_start  = mtx_start && !sel_e && !sel_cont && !sel_respond && sel_verify;

  wire start_p_new = mtx_start && (start_feed == FEED_P);

  reg [7:0] frag_min;
  always @(*) begin
    case (add_frag_size)
      2'd0: frag_min = FRAG_MIN_0;
      2'd1: frag_min = FRAG_MIN_0 + FRAG_STEP;
      2'd2: frag_min = FRAG_MIN_0 + 2 * FRAG_STEP;
      default: frag_min = FRAG_MIN_0 + 3 * FRAG_STEP;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Byte pulls

  wire [31:0] mtx_mcrc = ~mtx_crc_q ^ ICN_MCRC_XOR;
  wire        mtx_cut_legal = !mtx_p_express_q && (mtx_frag_need_q == 8'd0) &&
      (mtx_p_left_q[10:6] != 5'd0);
  // The bytes of an underrun express frame that the intake drains are no reason to cut.
  wire        mtx_cut = (mtx_feed_q == FEED_P) && mtx_cut_legal && (sel_e || hold);

  reg  [ 7:0] frag_count_byte;
  always @(*) begin
    case (mtx_ccnt_q)
      2'd0: frag_count_byte = ICN_FRAG_CNT0;
      2'd1: frag_count_byte = ICN_FRAG_CNT1;
      2'd2: frag_count_byte = ICN_FRAG_CNT2;
      default: frag_count_byte = ICN_FRAG_CNT3;
    endcase
  end

  always @(*) begin
    in_valid = 1'b0;
    in_data  = 8'd0;
    in_last  = 1'b0;
    case (mtx_feed_q)
      FEED_E: begin
        in_valid = e_valid;
        in_data  = e_data;
        in_last  = e_last;
      end
      FEED_COUNT: begin
        in_valid = 1'b1;
        in_data  = frag_count_byte;
      end
      FEED_P: begin
        in_valid = mtx_cut || p_valid;
        in_data  = mtx_cut ? mtx_mcrc[7:0] : p_data;
        in_last  = !mtx_cut && p_last;
      end
      FEED_ZERO: begin
        in_valid = 1'b1;
      end
      FEED_MCRC: begin
        in_valid = 1'b1;
        in_data  = mtx_mcrc[8*mtx_mcrc_idx_q+:8];
        in_last  = (mtx_mcrc_idx_q == 2'd3);
      end
      default: ;
    endcase
  end

  wire mtx_take = in_valid && in_ready;
  wire mtx_take_p = mtx_take && (mtx_feed_q == FEED_P) && !mtx_cut;
  wire mtx_take_zero = mtx_take && (mtx_feed_q == FEED_ZERO);

  assign e_ready = ((mtx_feed_q == FEED_E) && in_ready) || mtx_drain_e_q;
  assign p_ready = ((mtx_feed_q == FEED_P) && in_ready && !mtx_cut) || mtx_drain_p_q;

  assign cut_take    = mtx_take && mtx_cut;
  assign p_data_take = mtx_take_p;

  // fragment CRC over data bytes only
  wire [31:0] mtx_crc_next;

  icn_crc32 #(
      .DATA_W(8)
  ) u_crc (
      .crc_in (mtx_crc_q),
      .data   (mtx_take_zero ? 8'd0 : p_data),
      .crc_out(mtx_crc_next)
  );

  // ---------------------------------------------------------------------------------------
  // Outcomes of the mPacket in the codec

  wire out_frame = cdc_ev_frame && ((mtx_kind_q == KIND_E) ||
      (mtx_kind_q == KIND_P && mtx_cur_final_q));
  wire out_underrun = cdc_ev_underrun && ((mtx_kind_q == KIND_E) ||
      (mtx_kind_q == KIND_P && mtx_pf_q != PF_NONE));
  wire out_p_down = (mtx_p_touched && !mtx_p_first_q && port_down) ||
      (cdc_ev_down && mtx_kind_q == KIND_P && mtx_pf_q == PF_FINAL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_frame    <= 1'b0;
      ev_octets   <= 16'd0;
      ev_underrun <= 1'b0;
      ev_e_down   <= 1'b0;
      ev_p_down   <= 1'b0;
      ev_frag_tx  <= 1'b0;
    end else begin
      ev_frame    <= out_frame;
      ev_underrun <= out_underrun;
      ev_e_down   <= cdc_ev_down && (mtx_kind_q == KIND_E);
      ev_p_down   <= out_p_down;
      ev_frag_tx  <= cdc_ev_frame && (mtx_kind_q == KIND_P) && mtx_cur_cont_q;
      if (out_frame)
        ev_octets <= (mtx_kind_q == KIND_E) ? cdc_ev_octets : {5'd0, mtx_p_octets_q};
    end
  end

  // ---------------------------------------------------------------------------------------
  // State

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtx_feed_q      <= FEED_NONE;
      mtx_kind_q      <= KIND_E;
      mtx_cur_cont_q  <= 1'b0;
      mtx_cur_final_q <= 1'b0;
      mtx_pf_q        <= PF_NONE;
      mtx_p_first_q   <= 1'b0;
      mtx_p_express_q <= 1'b0;
      mtx_next_fcnt_q <= 2'd0;
      mtx_p_fcnt_q    <= 2'd0;
      mtx_ccnt_q      <= 2'd0;
      mtx_frag_need_q <= 8'd0;
      mtx_p_left_q    <= 11'd0;
      mtx_p_octets_q  <= 11'd0;
      mtx_crc_q       <= 32'hFFFFFFFF;
      mtx_zero_q      <= 6'd0;
      mtx_mcrc_idx_q  <= 2'd0;
      mtx_e_mid_q     <= 1'b0;
      mtx_drain_e_q   <= 1'b0;
      mtx_drain_p_q   <= 1'b0;
    end else if (port_down) begin
      // the intakes drop what is left of both frames, and the codec abandons its mPacket
      mtx_feed_q    <= FEED_NONE;
      mtx_e_mid_q   <= 1'b0;
      mtx_drain_e_q <= 1'b0;
      mtx_drain_p_q <= 1'b0;
      if (mtx_p_touched || (mtx_codec_event && mtx_kind_q == KIND_P)) mtx_pf_q <= PF_NONE;
    end else begin
      // drains after an underrun
      if (mtx_drain_e_q && e_valid && e_last) mtx_drain_e_q <= 1'b0;
      if (mtx_drain_p_q && p_valid && p_last) mtx_drain_p_q <= 1'b0;

      // outcome of the mPacket in the codec
      if (cdc_ev_underrun) begin
        mtx_feed_q <= FEED_NONE;
        if (mtx_kind_q == KIND_E) begin
          mtx_drain_e_q <= mtx_e_mid_q;
          mtx_e_mid_q   <= 1'b0;
        end else if (mtx_kind_q == KIND_P) begin
          mtx_drain_p_q <= mtx_p_touched;
          mtx_pf_q      <= PF_NONE;
        end
      end else if (cdc_ev_frame || cdc_ev_down) begin
        if (mtx_kind_q == KIND_P && mtx_pf_q == PF_FINAL) mtx_pf_q <= PF_NONE;
      end

      // start
      if (mtx_start) begin
        mtx_feed_q      <= start_feed;
        mtx_kind_q      <= start_kind;
        mtx_cur_cont_q  <= (start_feed == FEED_COUNT);
        mtx_cur_final_q <= 1'b0;
        mtx_zero_q      <= 6'd0;
        mtx_frag_need_q <= frag_min;
        mtx_crc_q       <= 32'hFFFFFFFF;
        if (start_feed == FEED_E) mtx_e_mid_q <= 1'b1;
        if (start_p_new) begin
          mtx_pf_q        <= PF_OPEN;
          mtx_p_first_q   <= 1'b1;
          mtx_p_express_q <= !mm_active;
          mtx_p_fcnt_q    <= mtx_next_fcnt_q;
          mtx_ccnt_q      <= 2'd0;
          if (mm_active) mtx_next_fcnt_q <= mtx_next_fcnt_q + 2'd1;
        end
      end

      // bytes
      if (mtx_take) begin
        case (mtx_feed_q)
          FEED_E: begin
            if (e_last) begin
              mtx_feed_q  <= FEED_NONE;
              mtx_e_mid_q <= 1'b0;
            end
          end
          FEED_COUNT: begin
            mtx_feed_q <= FEED_P;
            mtx_ccnt_q <= mtx_ccnt_q + 2'd1;
          end
          FEED_P: begin
            if (mtx_cut) begin
              mtx_feed_q     <= FEED_MCRC;
              mtx_mcrc_idx_q <= 2'd1;
            end else begin
              mtx_crc_q     <= mtx_crc_next;
              mtx_p_first_q <= 1'b0;
              if (mtx_frag_need_q != 8'd0) mtx_frag_need_q <= mtx_frag_need_q - 8'd1;
              if (mtx_p_first_q) begin
                mtx_p_left_q   <= p_len - 11'd1;
                mtx_p_octets_q <= 11'd1;
              end else begin
                mtx_p_left_q   <= mtx_p_left_q - 11'd1;
                mtx_p_octets_q <= mtx_p_octets_q + 11'd1;
              end
              if (p_last) begin
                mtx_feed_q      <= FEED_NONE;
                mtx_pf_q        <= PF_FINAL;
                mtx_cur_final_q <= 1'b1;
              end
            end
          end
          FEED_ZERO: begin
            mtx_crc_q  <= mtx_crc_next;
            mtx_zero_q <= mtx_zero_q + 6'd1;
            if (mtx_zero_q == VR_ZERO_LAST) begin
              mtx_feed_q     <= FEED_MCRC;
              mtx_mcrc_idx_q <= 2'd0;
            end
          end
          FEED_MCRC: begin
            mtx_mcrc_idx_q <= mtx_mcrc_idx_q + 2'd1;
            if (mtx_mcrc_idx_q == 2'd3) mtx_feed_q <= FEED_NONE;
          end
          default: ;
        endcase
      end
    end
  end

  assign e_draining = mtx_drain_e_q;
  assign p_draining = mtx_drain_p_q;
  assign p_open     = mtx_p_touched;
  assign cur_pre    = (mtx_kind_q == KIND_P) && !mtx_p_express_q;
  assign cur_pmac   = (mtx_kind_q == KIND_P);
  assign cur_vr     = (mtx_kind_q == KIND_VR);
  assign vr_waiting = (respond_req || verify_req) && sel_vr_ok;

endmodule
