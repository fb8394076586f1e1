// MII receive codec: finds the preamble and start delimiter in the nibble entries of the
// receive FIFO and assembles bytes, low nibble first. It reports every start delimiter that
// follows a legal preamble on rx_smd and leaves the choice of delimiters to the next stage.
// Nibbles are matched by value even under rx_er, and an rx_er in the preamble or on the
// delimiter comes out on rx_err with rx_sof. A frame is ended by the fall of rx_dv, by a
// guard abort or by a FIFO reset, and the rest of an aborted burst is skipped. An abort
// before the delimiter gives a bare rx_end with its reason, so the burst is still counted.

module icn_spur_mac_rx (
    input wire clk,
    input wire rst_n,

    // receive FIFO entries
    input wire       ent_valid,
    input wire [3:0] ent_nibble,
    input wire       ent_dv,
    input wire       ent_er,
    input wire       fifo_in_reset,

    // guard abort
    input wire       abort,
    input wire [4:0] abort_reason,

    // byte stream
    output reg        rx_sof,
    output reg  [7:0] rx_smd,
    output reg        rx_valid,
    output reg  [7:0] rx_data,
    output reg        rx_err,
    output reg        rx_end,
    output reg  [4:0] rx_reason,
    output wire       rx_decoding
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_drop_reasons.vh"
  `include "icn_smd_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] NIB_PREAMBLE = ICN_PREAMBLE[3:0];
  localparam [3:0] NIB_SFD_HIGH = ICN_SFD[7:4];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PRE = 3'd1;
  localparam [2:0] ST_SMD_HIGH = 3'd2;
  localparam [2:0] ST_DATA_LOW = 3'd3;
  localparam [2:0] ST_DATA_HIGH = 3'd4;
  localparam [2:0] ST_SKIP = 3'd5;

  reg  [2:0] rx_state_q;
  reg  [1:0] rx_fives_q;
  reg  [3:0] rx_low_q;
  reg        rx_low_er_q;
  reg        rx_pre_err_q;

  wire       rx_in_frame = (rx_state_q == ST_DATA_LOW) || (rx_state_q == ST_DATA_HIGH);
  wire       rx_burst_end = ent_valid && !ent_dv;
  wire       rx_is_preamble = (ent_nibble == NIB_PREAMBLE);

  assign rx_decoding = (rx_state_q != ST_IDLE) && (rx_state_q != ST_SKIP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state_q   <= ST_IDLE;
      rx_fives_q   <= 2'd0;
      rx_low_q     <= 4'd0;
      rx_low_er_q  <= 1'b0;
      rx_pre_err_q <= 1'b0;
      rx_sof       <= 1'b0;
      rx_smd       <= 8'd0;
      rx_valid     <= 1'b0;
      rx_data      <= 8'd0;
      rx_err       <= 1'b0;
      rx_end       <= 1'b0;
      rx_reason    <= ICN_RSN_OK;
    end else begin
      rx_sof   <= 1'b0;
      rx_valid <= 1'b0;
      rx_end   <= 1'b0;

      if (fifo_in_reset) begin
        // receive domain reset
        if (rx_in_frame) begin
          rx_end    <= 1'b1;
          rx_reason <= ICN_RSN_RX_RESET;
        end
        rx_state_q <= ST_IDLE;

      end else if (abort && rx_state_q != ST_IDLE) begin
        // jabber or timeout
        if (rx_decoding) begin
          rx_end    <= 1'b1;
          rx_reason <= abort_reason;
        end
        rx_state_q <= rx_burst_end ? ST_IDLE : ST_SKIP;

      end else if (ent_valid) begin
        case (rx_state_q)
          ST_IDLE: begin
            rx_pre_err_q <= ent_er;
            if (ent_dv) begin
              rx_fives_q <= 2'd1;
              rx_state_q <= rx_is_preamble ? ST_PRE : ST_SKIP;
            end
          end

          // Two preamble nibbles must come before the delimiter. D5 arrives as 5, D, so a D
          // needs three fives in front of it.
          ST_PRE: begin
            rx_pre_err_q <= rx_pre_err_q || ent_er;
            if (!ent_dv) begin
              rx_state_q <= ST_IDLE;
            end else if (rx_is_preamble) begin
              if (rx_fives_q != 2'd3) rx_fives_q <= rx_fives_q + 2'd1;
            end else if (ent_nibble == NIB_SFD_HIGH && rx_fives_q == 2'd3) begin
              rx_sof     <= 1'b1;
              rx_smd     <= ICN_SFD;
              rx_err     <= rx_pre_err_q || ent_er;
              rx_state_q <= ST_DATA_LOW;
            end else if (rx_fives_q >= 2'd2) begin
              rx_low_q   <= ent_nibble;
              rx_state_q <= ST_SMD_HIGH;
            end else begin
              rx_state_q <= ST_SKIP;
            end
          end

          ST_SMD_HIGH: begin
            if (!ent_dv) begin
              rx_state_q <= ST_IDLE;
            end else begin
              rx_sof     <= 1'b1;
              rx_smd     <= {ent_nibble, rx_low_q};
              rx_err     <= rx_pre_err_q || ent_er;
              rx_state_q <= ST_DATA_LOW;
            end
          end

          ST_DATA_LOW: begin
            if (!ent_dv) begin
              rx_end     <= 1'b1;
              rx_reason  <= ICN_RSN_OK;
              rx_state_q <= ST_IDLE;
            end else begin
              rx_low_q    <= ent_nibble;
              rx_low_er_q <= ent_er;
              rx_state_q  <= ST_DATA_HIGH;
            end
          end

          // a burst that ends here stops between nibbles
          ST_DATA_HIGH: begin
            if (!ent_dv) begin
              rx_end     <= 1'b1;
              rx_reason  <= rx_low_er_q ? ICN_RSN_RX_ERROR : ICN_RSN_RUNT;
              rx_state_q <= ST_IDLE;
            end else begin
              rx_valid   <= 1'b1;
              rx_data    <= {ent_nibble, rx_low_q};
              rx_err     <= ent_er || rx_low_er_q;
              rx_state_q <= ST_DATA_LOW;
            end
          end

          ST_SKIP: begin
            if (!ent_dv) rx_state_q <= ST_IDLE;
          end

          default: rx_state_q <= ST_IDLE;
        endcase
      end
    end
  end

endmodule
