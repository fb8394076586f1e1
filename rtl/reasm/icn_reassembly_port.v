// Reassembly context of one line port. A start fragment opens a frame and its bytes pass on at
// once. A continuation's frame count and fragment count are checked on its start strobe, one
// cycle before its first byte can arrive, and its bytes pass only when both are the expected
// ones. The frame is checked like an eMAC frame when its final fragment ends, and a frame
// that ends before any byte was passed is reported as an event instead of a stream frame.
// Bytes past the longest frame are not passed, but the frame stays open until its own end,
// so a cut or abort that comes later still decides its reason.

module icn_reassembly_port (
    input wire clk,
    input wire rst_n,

    // fragment stream
    input wire       frag_sof,
    input wire       frag_cont,
    input wire [1:0] frag_fcnt,
    input wire [1:0] frag_ccnt,
    input wire       frag_valid,
    input wire [7:0] frag_data,
    input wire       frag_end,
    input wire       frag_final,
    input wire [4:0] frag_status,

    // receive stream
    output reg       prx_valid,
    output reg [7:0] prx_data,
    output reg       prx_first,
    output reg       prx_end,
    output reg [4:0] prx_status,

    // counter events
    output reg       ev_frag_rx,
    output reg       ev_smd_error,
    output reg       ev_ass_error,
    output reg       ev_ass_ok,
    output reg       ev_drop,
    output reg [4:0] ev_drop_reason
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_drop_reasons.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CRC register after a frame with a good FCS, before inversion
  localparam [31:0] CRC_RESIDUE = 32'hDEBB20E3;
  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam [ICN_LEN_W-1:0] LEN_MIN = ICN_FRAME_MIN;
  localparam [ICN_LEN_W-1:0] LEN_MAX = ICN_FRAME_MAX;
  localparam [ICN_LEN_W-1:0] LEN_ZERO = {ICN_LEN_W{1'b0}};
  localparam [ICN_LEN_W-1:0] LEN_ONE = 1;

  // Input registers
  reg       in_sof_q;
  reg       in_cont_q;
  reg [1:0] in_fcnt_q;
  reg [1:0] in_ccnt_q;
  reg       in_valid_q;
  reg [7:0] in_data_q;
  reg       in_end_q;
  reg       in_final_q;
  reg [4:0] in_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sof_q    <= 1'b0;
      in_cont_q   <= 1'b0;
      in_fcnt_q   <= 2'd0;
      in_ccnt_q   <= 2'd0;
      in_valid_q  <= 1'b0;
      in_data_q   <= 8'd0;
      in_end_q    <= 1'b0;
      in_final_q  <= 1'b0;
      in_status_q <= ICN_RSN_OK;
    end else begin
      in_sof_q    <= frag_sof;
      in_cont_q   <= frag_cont;
      in_fcnt_q   <= frag_fcnt;
      in_ccnt_q   <= frag_ccnt;
      in_valid_q  <= frag_valid;
      in_data_q   <= frag_data;
      in_end_q    <= frag_end;
      in_final_q  <= frag_final;
      in_status_q <= frag_status;
    end
  end

  // Context
  reg                 ctx_open_q;
  reg                 ctx_over_q;
  reg [          1:0] ctx_fcnt_q;
  reg [          1:0] ctx_ccnt_q;
  reg                 ctx_multi_q;
  reg [ICN_LEN_W-1:0] ctx_len_q;
  reg [         31:0] ctx_crc_q;

  // mPacket in progress, and whether its bytes belong to the frame
  reg                 pkt_active_q;
  reg                 pkt_pass_q;

  wire [31:0] ctx_crc_next;

  icn_crc32 #(
      .DATA_W(8)
  ) u_crc (
      .crc_in (ctx_crc_q),
      .data   (in_data_q),
      .crc_out(ctx_crc_next)
  );

  wire ctx_passed = (ctx_len_q != LEN_ZERO);
  wire ctx_counts_ok = (in_fcnt_q == ctx_fcnt_q) && (in_ccnt_q == ctx_ccnt_q);

  wire in_abort = (in_status_q == ICN_RSN_RX_RESET) || (in_status_q == ICN_RSN_JABBER) ||
                  (in_status_q == ICN_RSN_RX_TIMEOUT) || (in_status_q == ICN_RSN_RX_ERROR);
  wire in_frame_end = in_final_q || (in_status_q != ICN_RSN_OK);

  // end status of a frame whose last fragment ends now
  reg [4:0] ctx_end_status;
  always @(*) begin
    if (in_abort) ctx_end_status = in_status_q;
    else if (ctx_over_q) ctx_end_status = ICN_RSN_OVERSIZE;
    else if (in_status_q == ICN_RSN_RUNT || ctx_len_q < LEN_MIN) ctx_end_status = ICN_RSN_RUNT;
    else if (ctx_crc_q != CRC_RESIDUE) ctx_end_status = ICN_RSN_FCS;
    else ctx_end_status = ICN_RSN_OK;
  end

  // Abort of the open frame as REASSEMBLY: a frame with bytes passed ends on the stream, and one
  // without is reported as a drop event.
  task abort_open_frame;
    begin
      ev_ass_error <= 1'b1;
      if (ctx_passed) begin
        prx_end    <= 1'b1;
        prx_status <= ICN_RSN_REASSEMBLY;
      end else begin
        ev_drop        <= 1'b1;
        ev_drop_reason <= ICN_RSN_REASSEMBLY;
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_q     <= 1'b0;
      ctx_over_q     <= 1'b0;
      ctx_fcnt_q     <= 2'd0;
      ctx_ccnt_q     <= 2'd0;
      ctx_multi_q    <= 1'b0;
      ctx_len_q      <= LEN_ZERO;
      ctx_crc_q      <= CRC_INIT;
      pkt_active_q   <= 1'b0;
      pkt_pass_q     <= 1'b0;
      prx_valid      <= 1'b0;
      prx_data       <= 8'd0;
      prx_first      <= 1'b0;
      prx_end        <= 1'b0;
      prx_status     <= ICN_RSN_OK;
      ev_frag_rx     <= 1'b0;
      ev_smd_error   <= 1'b0;
      ev_ass_error   <= 1'b0;
      ev_ass_ok      <= 1'b0;
      ev_drop        <= 1'b0;
      ev_drop_reason <= ICN_RSN_OK;
    end else begin
      prx_valid    <= 1'b0;
      prx_first    <= 1'b0;
      prx_end      <= 1'b0;
      ev_frag_rx   <= 1'b0;
      ev_smd_error <= 1'b0;
      ev_ass_error <= 1'b0;
      ev_ass_ok    <= 1'b0;
      ev_drop      <= 1'b0;

      if (in_sof_q) begin
        pkt_active_q <= 1'b1;

        if (!in_cont_q) begin
          // start fragment: abort an open frame, open the new one
          if (ctx_open_q) begin
            abort_open_frame;
          end
          ctx_open_q  <= 1'b1;
          ctx_over_q  <= 1'b0;
          ctx_fcnt_q  <= in_fcnt_q;
          ctx_ccnt_q  <= 2'd0;
          ctx_multi_q <= 1'b0;
          ctx_len_q   <= LEN_ZERO;
          ctx_crc_q   <= CRC_INIT;
          pkt_pass_q  <= 1'b1;

        end else begin
          // continuation
          ev_frag_rx <= 1'b1;
          if (!ctx_open_q) begin
            ev_smd_error <= 1'b1;
            pkt_pass_q   <= 1'b0;
          end else if (ctx_counts_ok) begin
            ctx_ccnt_q  <= ctx_ccnt_q + 2'd1;
            ctx_multi_q <= 1'b1;
            pkt_pass_q  <= 1'b1;
          end else begin
            abort_open_frame;
            ctx_open_q <= 1'b0;
            pkt_pass_q <= 1'b0;
          end
        end

      end else if (in_valid_q) begin
        if (pkt_pass_q) begin
          if (ctx_len_q == LEN_MAX) begin
            ctx_over_q <= 1'b1;
          end else begin
            prx_valid <= 1'b1;
            prx_data  <= in_data_q;
            prx_first <= !ctx_passed;
            ctx_len_q <= ctx_len_q + LEN_ONE;
            ctx_crc_q <= ctx_crc_next;
          end
        end

      end else if (in_end_q) begin
        pkt_active_q <= 1'b0;
        pkt_pass_q   <= 1'b0;

        if (pkt_pass_q && in_frame_end) begin
          // last fragment of a live frame
          ctx_open_q <= 1'b0;
          if (in_abort) ev_ass_error <= 1'b1;
          if (ctx_passed) begin
            prx_end    <= 1'b1;
            prx_status <= ctx_end_status;
          end else begin
            ev_drop        <= 1'b1;
            ev_drop_reason <= ctx_end_status;
          end
          if (ctx_end_status == ICN_RSN_OK && ctx_multi_q) ev_ass_ok <= 1'b1;

        end else if (!pkt_active_q && ctx_open_q && in_status_q == ICN_RSN_RX_RESET) begin
          // receive reset between mPackets
          abort_open_frame;
          ctx_open_q <= 1'b0;
        end
      end
    end
  end

endmodule
