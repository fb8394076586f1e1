// Receive frame check: takes the codec's byte stream, opens a frame on the SFD, passes the
// bytes on as they come and checks length and FCS. The status is decided at the end strobe
// in the order of the interface specification, over the whole burst, so a cut or rx_er after
// byte 1,522 still outranks OVERSIZE although those bytes are not passed. A frame refused
// before its first byte, or a burst cut before its SFD, never reaches the writer and is
// reported here on drop_valid instead.

module icn_mac_fcs_check (
    input wire clk,
    input wire rst_n,
    input wire rx_allow,

    // codec byte stream
    input wire       in_sof,
    input wire [7:0] in_smd,
    input wire       in_valid,
    input wire [7:0] in_data,
    input wire       in_err,
    input wire       in_end,
    input wire [4:0] in_reason,

    // receive stream
    output reg       rx_valid,
    output reg [7:0] rx_data,
    output reg       rx_first,
    output reg       rx_end,
    output reg [4:0] rx_status,

    // frames dropped before their first byte
    output reg       drop_valid,
    output reg [4:0] drop_reason
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_drop_reasons.vh"
  `include "icn_smd_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  // CRC register after a frame with a good FCS, before inversion
  localparam [31:0] CRC_RESIDUE = 32'hDEBB20E3;
  localparam [ICN_LEN_W-1:0] LEN_MIN = ICN_FRAME_MIN;
  localparam [ICN_LEN_W-1:0] LEN_MAX = ICN_FRAME_MAX;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ARMED = 2'd1;
  localparam [1:0] ST_ACTIVE = 2'd2;
  localparam [1:0] ST_IGNORE = 2'd3;

  reg  [          1:0] chk_state_q;
  reg  [ICN_LEN_W-1:0] chk_len_q;
  reg  [         31:0] chk_crc_q;
  reg                  chk_err_q;
  reg                  chk_over_q;
  reg                  chk_allow_q;

  wire [         31:0] chk_crc_in = (chk_state_q == ST_ARMED) ? 32'hFFFFFFFF : chk_crc_q;
  wire [         31:0] chk_crc_next;

  icn_crc32 #(
      .DATA_W(8)
  ) u_crc (
      .crc_in (chk_crc_in),
      .data   (in_data),
      .crc_out(chk_crc_next)
  );

  // end status
  reg [4:0] chk_status;
  always @(*) begin
    if (in_reason == ICN_RSN_RX_RESET || in_reason == ICN_RSN_JABBER ||
        in_reason == ICN_RSN_RX_TIMEOUT)
      chk_status = in_reason;
    else if (chk_err_q || in_reason == ICN_RSN_RX_ERROR) chk_status = ICN_RSN_RX_ERROR;
    else if (chk_over_q) chk_status = ICN_RSN_OVERSIZE;
    else if (in_reason == ICN_RSN_RUNT || chk_len_q < LEN_MIN) chk_status = ICN_RSN_RUNT;
    else if (chk_crc_q != CRC_RESIDUE) chk_status = ICN_RSN_FCS;
    else chk_status = ICN_RSN_OK;
  end

  wire chk_open = (chk_state_q == ST_ARMED) || (chk_state_q == ST_ACTIVE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_state_q <= ST_IDLE;
      chk_len_q   <= {ICN_LEN_W{1'b0}};
      chk_crc_q   <= 32'hFFFFFFFF;
      chk_err_q   <= 1'b0;
      chk_over_q  <= 1'b0;
      chk_allow_q <= 1'b0;
      rx_valid    <= 1'b0;
      rx_data     <= 8'd0;
      rx_first    <= 1'b0;
      rx_end      <= 1'b0;
      rx_status   <= ICN_RSN_OK;
      drop_valid  <= 1'b0;
      drop_reason <= ICN_RSN_OK;
    end else begin
      rx_valid    <= 1'b0;
      rx_first    <= 1'b0;
      rx_end      <= 1'b0;
      drop_valid  <= 1'b0;

      // The guard blocks receive in the same cycle as its cut reaches us, so a burst cut
      // before its SFD is judged by the permission of the cycle before.
      chk_allow_q <= rx_allow;

      if (in_sof) begin
        // frame start: express frames only, and only while receive is allowed
        chk_len_q  <= {ICN_LEN_W{1'b0}};
        chk_err_q  <= in_err;
        chk_over_q <= 1'b0;
        if (in_smd != ICN_SFD) begin
          chk_state_q <= ST_IGNORE;
        end else if (!rx_allow) begin
          chk_state_q <= ST_IGNORE;
          drop_valid  <= 1'b1;
          drop_reason <= ICN_RSN_RX_DISABLED;
        end else begin
          chk_state_q <= ST_ARMED;
        end

      end else if (in_valid && chk_open) begin
        if (chk_len_q == LEN_MAX) begin
          // past the longest frame: drop the byte, keep its error
          chk_over_q <= 1'b1;
          chk_err_q  <= chk_err_q || in_err;
        end else begin
          rx_valid    <= 1'b1;
          rx_data     <= in_data;
          rx_first    <= (chk_state_q == ST_ARMED);
          chk_len_q   <= chk_len_q + 1'b1;
          chk_crc_q   <= chk_crc_next;
          chk_err_q   <= chk_err_q || in_err;
          chk_state_q <= ST_ACTIVE;
        end

      end else if (in_end) begin
        if (chk_state_q == ST_ACTIVE) begin
          rx_end    <= 1'b1;
          rx_status <= chk_status;
        end else if (chk_state_q == ST_ARMED) begin
          drop_valid  <= 1'b1;
          drop_reason <= chk_status;
        end else if (chk_state_q == ST_IDLE && in_reason != ICN_RSN_OK) begin
          // burst cut before its SFD
          drop_valid  <= 1'b1;
          drop_reason <= chk_allow_q ? in_reason : ICN_RSN_RX_DISABLED;
        end
        chk_state_q <= ST_IDLE;
      end
    end
  end

endmodule
