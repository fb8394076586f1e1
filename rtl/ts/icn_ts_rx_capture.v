// Receive timestamp capture. We follow the entries of the receive FIFO with the same preamble
// and delimiter rules as the codec, and when the entry that completes an SFD or SMD-S is
// reported visible we latch the time bus with the delimiter kind. The port pops each entry in
// the cycle it becomes visible, so the entry register and the FIFO's visibility report name
// the same entry, and the bound checker holds us to that.

module icn_ts_rx_capture #(
    parameter LANE_W = 4
) (
    input wire clk,
    input wire rst_n,

    // receive FIFO entries, the cycle after they were popped
    input wire              ent_valid,
    input wire [LANE_W-1:0] ent_data,
    input wire              ent_dv,
    // rx_er does not move the delimiter, in the codec or here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire              ent_er,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire              fifo_in_reset,
    input wire              fifo_vis_valid,

    // time bus
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire [15:0] time_frac,

    // captured delimiter
    output reg        cap_valid,
    output reg        cap_kind,
    output reg [47:0] cap_sec,
    output reg [29:0] cap_ns,
    output reg [15:0] cap_frac
);

  /* verilator lint_off UNUSEDPARAM */
  `include "icn_smd_codes.vh"
  `include "icn_ts_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PRE = 3'd1;
  localparam [2:0] ST_SMD_HIGH = 3'd2;
  localparam [2:0] ST_FRAME = 3'd3;
  localparam [2:0] ST_SKIP = 3'd4;

  reg  [2:0] rxd_state_q;
  reg  [1:0] rxd_fives_q;

  // Delimiter found in this entry
  reg        rxd_found;
  reg  [7:0] rxd_smd;
  reg  [2:0] rxd_state_next;

  wire       rxd_preamble = (ent_data == ICN_PREAMBLE[LANE_W-1:0]);

  generate
    if (LANE_W == 4) begin : g_nibble
      reg [3:0] rxd_low_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rxd_low_q <= 4'd0;
        else if (ent_valid) rxd_low_q <= ent_data[3:0];
      end

      // Two fives must come before the delimiter, and a D must follow three, as in the codec.
      always @(*) begin
        rxd_found      = 1'b0;
        rxd_smd        = ICN_SFD;
        rxd_state_next = rxd_state_q;
        case (rxd_state_q)
          ST_IDLE: if (ent_dv) rxd_state_next = rxd_preamble ? ST_PRE : ST_SKIP;
          ST_PRE: begin
            if (!ent_dv) rxd_state_next = ST_IDLE;
            else if (rxd_preamble) rxd_state_next = ST_PRE;
            else if ((ent_data == ICN_SFD[7:4]) && (rxd_fives_q == 2'd3)) begin
              rxd_found      = 1'b1;
              rxd_state_next = ST_FRAME;
            end else if (rxd_fives_q >= 2'd2) rxd_state_next = ST_SMD_HIGH;
            else rxd_state_next = ST_SKIP;
          end
          ST_SMD_HIGH: begin
            if (!ent_dv) rxd_state_next = ST_IDLE;
            else begin
              rxd_found      = 1'b1;
              rxd_smd        = {ent_data[3:0], rxd_low_q};
              rxd_state_next = ST_FRAME;
            end
          end
          default: if (!ent_dv) rxd_state_next = ST_IDLE;
        endcase
      end
    end else begin : g_byte
      always @(*) begin
        rxd_found      = 1'b0;
        rxd_smd        = ent_data[7:0];
        rxd_state_next = rxd_state_q;
        case (rxd_state_q)
          ST_IDLE: if (ent_dv) rxd_state_next = rxd_preamble ? ST_PRE : ST_SKIP;
          ST_PRE: begin
            if (!ent_dv) rxd_state_next = ST_IDLE;
            else if (!rxd_preamble) begin
              rxd_found      = 1'b1;
              rxd_state_next = ST_FRAME;
            end
          end
          default: if (!ent_dv) rxd_state_next = ST_IDLE;
        endcase
      end
    end
  endgenerate

  // Kinds that carry a timestamp
  wire rxd_express = (rxd_smd == ICN_SMD_E);
  wire rxd_start = (rxd_smd == ICN_SMD_S0) || (rxd_smd == ICN_SMD_S1) ||
                   (rxd_smd == ICN_SMD_S2) || (rxd_smd == ICN_SMD_S3);
  wire rxd_stamp = ent_valid && rxd_found && (rxd_express || rxd_start);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_state_q <= ST_IDLE;
      rxd_fives_q <= 2'd0;
    end else if (fifo_in_reset) begin
      rxd_state_q <= ST_IDLE;
    end else if (ent_valid) begin
      rxd_state_q <= rxd_state_next;
      if (rxd_state_q == ST_IDLE) rxd_fives_q <= 2'd1;
      else if (rxd_preamble && (rxd_fives_q != 2'd3)) rxd_fives_q <= rxd_fives_q + 2'd1;
    end
  end

  // Capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
      cap_kind  <= ICN_TS_KIND_EXPRESS;
      cap_sec   <= 48'd0;
      cap_ns    <= 30'd0;
      cap_frac  <= 16'd0;
    end else begin
      cap_valid <= rxd_stamp && fifo_vis_valid && !fifo_in_reset;
      if (rxd_stamp) begin
        cap_kind <= rxd_start ? ICN_TS_KIND_START : ICN_TS_KIND_EXPRESS;
        cap_sec  <= time_sec;
        cap_ns   <= time_ns;
        cap_frac <= time_frac;
      end
    end
  end

endmodule
