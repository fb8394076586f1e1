// GMII receive codec: finds the preamble and start delimiter in the byte entries of the
// receive FIFO. Any byte other than 55 that follows at least one 55 is reported as the start
// delimiter on rx_smd, and the next stage decides whether it opens a frame. Bytes are matched
// by value even under rx_er, and an rx_er in the preamble or on the delimiter comes out on
// rx_err with rx_sof.

module icn_trunk_mac_rx (
    input wire clk,
    input wire rst_n,

    // receive FIFO entries
    input wire       ent_valid,
    input wire [7:0] ent_byte,
    input wire       ent_dv,
    input wire       ent_er,
    input wire       fifo_in_reset,

    // byte stream
    output reg       rx_sof,
    output reg [7:0] rx_smd,
    output reg       rx_valid,
    output reg [7:0] rx_data,
    output reg       rx_err,
    output reg       rx_end,
    output reg [4:0] rx_reason
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_drop_reasons.vh"
  `include "icn_smd_codes.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PRE = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;
  localparam [1:0] ST_SKIP = 2'd3;

  reg [1:0] rx_state_q;
  reg       rx_pre_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state_q   <= ST_IDLE;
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
        if (rx_state_q == ST_DATA) begin
          rx_end    <= 1'b1;
          rx_reason <= ICN_RSN_RX_RESET;
        end
        rx_state_q <= ST_IDLE;

      end else if (ent_valid) begin
        case (rx_state_q)
          ST_IDLE: begin
            rx_pre_err_q <= ent_er;
            if (ent_dv) rx_state_q <= (ent_byte == ICN_PREAMBLE) ? ST_PRE : ST_SKIP;
          end

          ST_PRE: begin
            rx_pre_err_q <= rx_pre_err_q || ent_er;
            if (!ent_dv) begin
              rx_state_q <= ST_IDLE;
            end else if (ent_byte != ICN_PREAMBLE) begin
              rx_sof     <= 1'b1;
              rx_smd     <= ent_byte;
              rx_err     <= rx_pre_err_q || ent_er;
              rx_state_q <= ST_DATA;
            end
          end

          ST_DATA: begin
            if (!ent_dv) begin
              rx_end     <= 1'b1;
              rx_reason  <= ICN_RSN_OK;
              rx_state_q <= ST_IDLE;
            end else begin
              rx_valid <= 1'b1;
              rx_data  <= ent_byte;
              rx_err   <= ent_er;
            end
          end

          default: begin
            if (!ent_dv) rx_state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

endmodule
