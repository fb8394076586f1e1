// Receive side of the merge sublayer. It sorts the codec's bursts by start delimiter while the
// sublayer is enabled: SMD-S and SMD-C mPackets go out on the fragment stream, SMD-V and SMD-R
// are checked for the verify exchange, and SMD-E is left to the eMAC frame check. The last four
// bytes of a fragment are held back until the burst ends, because only then do we know whether
// they are an mCRC, which is dropped, or the frame's FCS, which is passed on.

module icn_mac_merge_rx (
    input wire clk,
    input wire rst_n,
    input wire mm_enable,
    input wire rx_allow,
    input wire rx_reset,

    // codec byte stream
    input wire       in_sof,
    input wire [7:0] in_smd,
    input wire       in_valid,
    input wire [7:0] in_data,
    input wire       in_err,
    input wire       in_end,
    input wire [4:0] in_reason,

    // fragment stream
    output reg       frag_sof,
    output reg       frag_cont,
    output reg [1:0] frag_fcnt,
    output reg [1:0] frag_ccnt,
    output reg       frag_valid,
    output reg [7:0] frag_data,
    output reg       frag_end,
    output reg       frag_final,
    output reg [4:0] frag_status,

    // verify exchange
    output reg rx_verify,
    output reg rx_respond,

    // events
    output reg ev_smd_error,
    output reg ev_rx_disabled
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_drop_reasons.vh"
  `include "icn_smd_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CRC register after data followed by its mCRC, before inversion
  localparam [31:0] MCRC_RESIDUE = 32'h609D321C;

  localparam [6:0] VR_BYTES = 7'd64;
  localparam [6:0] VR_ZEROS = 7'd60;
  localparam [6:0] COUNT_MAX = 7'd127;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_COUNT = 3'd1;
  localparam [2:0] ST_FRAG = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_FLUSH = 3'd4;
  localparam [2:0] ST_IGNORE = 3'd5;

  reg  [ 2:0] mrx_state_q;
  reg         mrx_respond_q;
  reg  [ 1:0] mrx_fcnt_q;
  reg  [31:0] mrx_crc_q;
  reg         mrx_err_q;
  reg  [ 6:0] mrx_count_q;
  reg         mrx_nonzero_q;
  reg  [31:0] mrx_held_q;
  reg  [ 2:0] mrx_held_n_q;
  reg         mrx_open_q;
  reg  [ 4:0] mrx_status_q;

  // Delimiter classes
  reg         smd_start;
  reg         smd_cont;
  reg  [ 1:0] smd_fcnt;

  always @(*) begin
    smd_start = 1'b0;
    smd_cont  = 1'b0;
    smd_fcnt  = 2'd0;
    case (in_smd)
      ICN_SMD_S0: smd_start = 1'b1;
      ICN_SMD_S1: begin
        smd_start = 1'b1;
        smd_fcnt  = 2'd1;
      end
      ICN_SMD_S2: begin
        smd_start = 1'b1;
        smd_fcnt  = 2'd2;
      end
      ICN_SMD_S3: begin
        smd_start = 1'b1;
        smd_fcnt  = 2'd3;
      end
      ICN_SMD_C0: smd_cont = 1'b1;
      ICN_SMD_C1: begin
        smd_cont = 1'b1;
        smd_fcnt = 2'd1;
      end
      ICN_SMD_C2: begin
        smd_cont = 1'b1;
        smd_fcnt = 2'd2;
      end
      ICN_SMD_C3: begin
        smd_cont = 1'b1;
        smd_fcnt = 2'd3;
      end
      default: ;
    endcase
  end

  wire smd_vr = (in_smd == ICN_SMD_V) || (in_smd == ICN_SMD_R);
  wire smd_express = (in_smd == ICN_SMD_E);

  reg  count_known;
  reg [1:0] count_value;

  always @(*) begin
    count_known = 1'b1;
    count_value = 2'd0;
    case (in_data)
      ICN_FRAG_CNT0: count_value = 2'd0;
      ICN_FRAG_CNT1: count_value = 2'd1;
      ICN_FRAG_CNT2: count_value = 2'd2;
      ICN_FRAG_CNT3: count_value = 2'd3;
      default: count_known = 1'b0;
    endcase
  end

  // CRC over every data byte, trailer included
  wire [31:0] mrx_crc_next;

  icn_crc32 #(
      .DATA_W(8)
  ) u_crc (
      .crc_in (mrx_crc_q),
      .data   (in_data),
      .crc_out(mrx_crc_next)
  );

  // end status, cut reasons first
  reg [4:0] end_status;
  always @(*) begin
    if (in_reason == ICN_RSN_RX_RESET || in_reason == ICN_RSN_JABBER ||
        in_reason == ICN_RSN_RX_TIMEOUT)
      end_status = in_reason;
    else if (mrx_err_q || in_reason == ICN_RSN_RX_ERROR) end_status = ICN_RSN_RX_ERROR;
    else if (in_reason == ICN_RSN_RUNT) end_status = ICN_RSN_RUNT;
    else end_status = ICN_RSN_OK;
  end

  wire mrx_mcrc_good = (mrx_held_n_q == 3'd4) && (mrx_crc_q == MCRC_RESIDUE);
  wire mrx_vr_good = (in_reason == ICN_RSN_OK) && !mrx_err_q && !mrx_nonzero_q &&
      (mrx_count_q == VR_BYTES) && (mrx_crc_q == MCRC_RESIDUE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrx_state_q    <= ST_IDLE;
      mrx_respond_q  <= 1'b0;
      mrx_fcnt_q     <= 2'd0;
      mrx_crc_q      <= 32'hFFFFFFFF;
      mrx_err_q      <= 1'b0;
      mrx_count_q    <= 7'd0;
      mrx_nonzero_q  <= 1'b0;
      mrx_held_q     <= 32'd0;
      mrx_held_n_q   <= 3'd0;
      mrx_open_q     <= 1'b0;
      mrx_status_q   <= ICN_RSN_OK;
      frag_sof       <= 1'b0;
      frag_cont      <= 1'b0;
      frag_fcnt      <= 2'd0;
      frag_ccnt      <= 2'd0;
      frag_valid     <= 1'b0;
      frag_data      <= 8'd0;
      frag_end       <= 1'b0;
      frag_final     <= 1'b0;
      frag_status    <= ICN_RSN_OK;
      rx_verify      <= 1'b0;
      rx_respond     <= 1'b0;
      ev_smd_error   <= 1'b0;
      ev_rx_disabled <= 1'b0;
    end else begin
      frag_sof       <= 1'b0;
      frag_valid     <= 1'b0;
      frag_end       <= 1'b0;
      rx_verify      <= 1'b0;
      rx_respond     <= 1'b0;
      ev_smd_error   <= 1'b0;
      ev_rx_disabled <= 1'b0;

      if (in_sof) begin
        mrx_crc_q     <= 32'hFFFFFFFF;
        mrx_err_q     <= in_err;
        mrx_count_q   <= 7'd0;
        mrx_nonzero_q <= 1'b0;
        mrx_held_n_q  <= 3'd0;
        mrx_fcnt_q    <= smd_fcnt;
        mrx_respond_q <= (in_smd == ICN_SMD_R);
        if (!mm_enable || smd_express) begin
          mrx_state_q <= ST_IGNORE;
        end else if (smd_start) begin
          // a start fragment is refused while receive is off, and so is the rest of its frame
          mrx_open_q <= rx_allow;
          if (rx_allow) begin
            frag_sof    <= 1'b1;
            frag_cont   <= 1'b0;
            frag_fcnt   <= smd_fcnt;
            frag_ccnt   <= 2'd0;
            mrx_state_q <= ST_FRAG;
          end else begin
            ev_rx_disabled <= 1'b1;
            mrx_state_q    <= ST_IGNORE;
          end
        end else if (smd_cont) begin
          mrx_state_q <= ST_COUNT;
        end else if (smd_vr) begin
          mrx_state_q <= ST_CHECK;
        end else begin
          ev_smd_error <= 1'b1;
          mrx_state_q  <= ST_IGNORE;
        end

      end else begin
        case (mrx_state_q)
          // A receive reset between mPackets ends the open frame with a bare frag_end, and the
          // reassembly counts it as REASSEMBLY. Without it the next continuation would resume
          // the frame across the reset.
          ST_IDLE: begin
            if (rx_reset && mrx_open_q) begin
              frag_end    <= 1'b1;
              frag_final  <= 1'b1;
              frag_status <= ICN_RSN_RX_RESET;
              mrx_open_q  <= 1'b0;
            end
          end

          ST_COUNT: begin
            if (in_end) begin
              mrx_state_q <= ST_IDLE;
            end else if (in_valid) begin
              if (!count_known) begin
                ev_smd_error <= 1'b1;
                mrx_state_q  <= ST_IGNORE;
              end else if (rx_allow || mrx_open_q) begin
                frag_sof    <= 1'b1;
                frag_cont   <= 1'b1;
                frag_fcnt   <= mrx_fcnt_q;
                frag_ccnt   <= count_value;
                mrx_err_q   <= mrx_err_q || in_err;
                mrx_state_q <= ST_FRAG;
              end else begin
                mrx_state_q <= ST_IGNORE;
              end
            end
          end

          ST_FRAG: begin
            if (in_end) begin
              mrx_status_q <= end_status;
              if (mrx_mcrc_good) begin
                frag_end    <= 1'b1;
                frag_final  <= 1'b0;
                frag_status <= end_status;
                mrx_open_q  <= mrx_open_q && (end_status == ICN_RSN_OK);
                mrx_state_q <= ST_IDLE;
              end else begin
                mrx_open_q  <= 1'b0;
                mrx_state_q <= ST_FLUSH;
              end
            end else if (in_valid) begin
              mrx_crc_q  <= mrx_crc_next;
              mrx_err_q  <= mrx_err_q || in_err;
              mrx_held_q <= {in_data, mrx_held_q[31:8]};
              if (mrx_held_n_q == 3'd4) begin
                frag_valid <= 1'b1;
                frag_data  <= mrx_held_q[7:0];
              end else begin
                mrx_held_n_q <= mrx_held_n_q + 3'd1;
              end
            end
          end

          // the held trailer is the frame's FCS, or what is left of a cut mPacket
          ST_FLUSH: begin
            if (mrx_held_n_q != 3'd0) begin
              frag_valid   <= 1'b1;
              frag_data    <= mrx_held_q[8*(4-mrx_held_n_q)+:8];
              mrx_held_n_q <= mrx_held_n_q - 3'd1;
            end else begin
              frag_end    <= 1'b1;
              frag_final  <= 1'b1;
              frag_status <= mrx_status_q;
              mrx_state_q <= ST_IDLE;
            end
          end

          ST_CHECK: begin
            if (in_end) begin
              rx_verify   <= mrx_vr_good && !mrx_respond_q;
              rx_respond  <= mrx_vr_good && mrx_respond_q;
              mrx_state_q <= ST_IDLE;
            end else if (in_valid) begin
              mrx_crc_q <= mrx_crc_next;
              mrx_err_q <= mrx_err_q || in_err;
              if (mrx_count_q != COUNT_MAX) mrx_count_q <= mrx_count_q + 7'd1;
              if (mrx_count_q < VR_ZEROS && in_data != 8'd0) mrx_nonzero_q <= 1'b1;
            end
          end

          ST_IGNORE: begin
            if (in_end) mrx_state_q <= ST_IDLE;
          end

          default: ;
        endcase
      end
    end
  end

endmodule
