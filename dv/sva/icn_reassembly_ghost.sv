// Ghost model of one port's reassembly, written from the receive rules of frame preemption.
// It sees the fragment stream one cycle late, as the unit does, and gives what the unit must
// show on its receive stream and event strobes in the same cycle, plus the facts the checks
// need: whether a byte came from a continuation with the expected counts, whether an ending
// frame is clean, and how many frames were opened.

module icn_reassembly_ghost (
    input logic clk,
    input logic rst_n,

    // fragment stream
    input logic       frag_sof,
    input logic       frag_cont,
    input logic [1:0] frag_fcnt,
    input logic [1:0] frag_ccnt,
    input logic       frag_valid,
    input logic [7:0] frag_data,
    input logic       frag_end,
    input logic       frag_final,
    input logic [4:0] frag_status,

    // expected receive stream
    output logic       exp_valid,
    output logic [7:0] exp_data,
    output logic       exp_first,
    output logic       exp_end,
    output logic [4:0] exp_status,

    // expected events
    output logic       exp_frag_rx,
    output logic       exp_smd_error,
    output logic       exp_ass_error,
    output logic       exp_ass_ok,
    output logic       exp_drop,
    output logic [4:0] exp_drop_reason,

    // facts for the checks, aligned with the outputs
    output logic       exp_from_cont,
    output logic       exp_cont_expected,
    output logic       exp_clean,
    output logic       exp_outcome,
    output logic       live,
    output logic [1:0] opened,

    // state the proof compares with the unit's
    output logic        mpkt,
    output logic        take,
    output logic        frame,
    output logic        over,
    output logic [ 1:0] fc,
    output logic [ 1:0] next_cc,
    output logic        conts,
    output logic [10:0] count,
    output logic [31:0] crc
);

  `include "icn_drop_reasons.vh"

  localparam int FRAME_MIN = 64;
  localparam int FRAME_MAX = 1522;

  // Ethernet CRC-32, reflected, one byte
  function automatic logic [31:0] crc_byte(input logic [31:0] c, input logic [7:0] b);
    logic [31:0] r;
    r = c ^ {24'd0, b};
    for (int i = 0; i < 8; i++) r = r[0] ? ((r >> 1) ^ 32'hEDB88320) : (r >> 1);
    return r;
  endfunction

  function automatic logic cut_reason(input logic [4:0] s);
    return s == ICN_RSN_RX_RESET || s == ICN_RSN_JABBER || s == ICN_RSN_RX_TIMEOUT ||
        s == ICN_RSN_RX_ERROR;
  endfunction

  // The stream as the unit's input registers hold it
  logic       s_sof;
  logic       s_cont;
  logic [1:0] s_fcnt;
  logic [1:0] s_ccnt;
  logic       s_valid;
  logic [7:0] s_data;
  logic       s_end;
  logic       s_final;
  logic [4:0] s_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {s_sof, s_cont, s_fcnt, s_ccnt, s_valid, s_data, s_end, s_final} <= '0;
      s_status <= ICN_RSN_OK;
    end else begin
      {s_sof, s_cont, s_fcnt, s_ccnt} <= {frag_sof, frag_cont, frag_fcnt, frag_ccnt};
      {s_valid, s_data} <= {frag_valid, frag_data};
      {s_end, s_final, s_status} <= {frag_end, frag_final, frag_status};
    end
  end

  // One step of the rules
  logic        n_mpkt;
  logic        n_take;
  logic        n_frame;
  logic        n_over;
  logic [ 1:0] n_fc;
  logic [ 1:0] n_next_cc;
  logic        n_conts;
  logic [10:0] n_count;
  logic [31:0] n_crc;
  logic        n_cur_cont;
  logic        n_cur_expected;
  logic        cur_cont;
  logic        cur_expected;

  logic        o_valid;
  logic        o_first;
  logic        o_end;
  logic [ 4:0] o_status;
  logic        o_frag_rx;
  logic        o_smd_error;
  logic        o_ass_error;
  logic        o_ass_ok;
  logic        o_drop;
  logic [ 4:0] o_drop_reason;
  logic        o_clean;
  logic        o_opened;

  // a frame that ends now: a stream end once a byte went out, an event otherwise
  task automatic finish(input logic [4:0] reason);
    if (count != 0) begin
      o_end    = 1'b1;
      o_status = reason;
    end else begin
      o_drop        = 1'b1;
      o_drop_reason = reason;
    end
  endtask

  always_comb begin
    {n_mpkt, n_take, n_frame, n_over, n_fc, n_next_cc, n_conts, n_count, n_crc} =
        {mpkt, take, frame, over, fc, next_cc, conts, count, crc};
    {n_cur_cont, n_cur_expected} = {cur_cont, cur_expected};
    {o_valid, o_first, o_end, o_frag_rx, o_smd_error, o_ass_error, o_ass_ok, o_drop} = '0;
    o_status      = ICN_RSN_OK;
    o_drop_reason = ICN_RSN_OK;
    o_clean       = 1'b0;
    o_opened      = 1'b0;

    // Rule 1: a start fragment aborts the frame that is open and opens its own
    if (s_sof && !s_cont) begin
      if (frame) begin
        o_ass_error = 1'b1;
        finish(ICN_RSN_REASSEMBLY);
      end
      n_mpkt         = 1'b1;
      n_frame        = 1'b1;
      n_over         = 1'b0;
      n_take         = 1'b1;
      n_fc           = s_fcnt;
      n_next_cc      = 2'd0;
      n_conts        = 1'b0;
      n_count        = '0;
      n_crc          = '1;
      n_cur_cont     = 1'b0;
      n_cur_expected = 1'b0;
      o_opened       = 1'b1;
    end

    // Rules 2 and 3: a continuation is taken only with the expected counts
    if (s_sof && s_cont) begin
      o_frag_rx      = 1'b1;
      n_mpkt         = 1'b1;
      n_cur_cont     = 1'b1;
      n_cur_expected = frame && s_fcnt == fc && s_ccnt == next_cc;
      n_take         = 1'b0;
      if (!frame) begin
        o_smd_error = 1'b1;
      end else if (n_cur_expected) begin
        n_next_cc = next_cc + 2'd1;
        n_conts   = 1'b1;
        n_take    = 1'b1;
      end else begin
        o_ass_error = 1'b1;
        finish(ICN_RSN_REASSEMBLY);
        n_frame = 1'b0;
      end
    end

    // Bytes of a taken fragment, up to the longest frame; the frame stays open past it
    if (s_valid && take) begin
      if (count == 11'(FRAME_MAX)) begin
        n_over = 1'b1;
      end else begin
        o_valid = 1'b1;
        o_first = (count == 0);
        n_count = count + 11'd1;
        n_crc   = crc_byte(crc, s_data);
      end
    end

    // Rules 5 and 6: a fragment that is not a good non-final one ends the frame
    if (s_end && mpkt) begin
      n_mpkt = 1'b0;
      n_take = 1'b0;
      if ((s_final || s_status != ICN_RSN_OK) && frame) begin
        n_frame = 1'b0;
        if (take) begin
          if (cut_reason(s_status)) begin
            o_ass_error = 1'b1;
            finish(s_status);
          end else if (over) begin
            finish(ICN_RSN_OVERSIZE);
          end else if (s_status == ICN_RSN_RUNT || count < 11'(FRAME_MIN)) begin
            finish(ICN_RSN_RUNT);
          end else if (crc != 32'hDEBB20E3) begin
            finish(ICN_RSN_FCS);
          end else begin
            finish(ICN_RSN_OK);
            o_ass_ok = conts;
            o_clean  = (s_status == ICN_RSN_OK);
          end
        end
      end
    end

    // Rule 7: a receive reset between mPackets aborts the frame left open
    if (s_end && !mpkt && s_status == ICN_RSN_RX_RESET && frame) begin
      n_frame     = 1'b0;
      o_ass_error = 1'b1;
      finish(ICN_RSN_REASSEMBLY);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {mpkt, take, frame, over, fc, next_cc, conts, count} <= '0;
      crc <= '1;
      {cur_cont, cur_expected} <= '0;
      {exp_valid, exp_data, exp_first, exp_end} <= '0;
      {exp_frag_rx, exp_smd_error, exp_ass_error, exp_ass_ok, exp_drop} <= '0;
      exp_status <= ICN_RSN_OK;
      exp_drop_reason <= ICN_RSN_OK;
      {exp_from_cont, exp_cont_expected, exp_clean, exp_outcome} <= '0;
      opened <= '0;
    end else begin
      {mpkt, take, frame, over, fc, next_cc, conts, count, crc} <=
          {n_mpkt, n_take, n_frame, n_over, n_fc, n_next_cc, n_conts, n_count, n_crc};
      {cur_cont, cur_expected} <= {n_cur_cont, n_cur_expected};
      exp_valid <= o_valid;
      exp_data <= s_data;
      exp_first <= o_first;
      exp_end <= o_end;
      exp_status <= o_status;
      exp_frag_rx <= o_frag_rx;
      exp_smd_error <= o_smd_error;
      exp_ass_error <= o_ass_error;
      exp_ass_ok <= o_ass_ok;
      exp_drop <= o_drop;
      exp_drop_reason <= o_drop_reason;
      exp_from_cont <= o_valid && cur_cont;
      exp_cont_expected <= cur_expected;
      exp_clean <= o_clean;
      exp_outcome <= o_end || o_drop;
      opened <= opened + 2'(o_opened);
    end
  end

  assign live = frame;

endmodule
