// Transmit timestamp capture. We parse the entries the codec writes into the transmit FIFO,
// assembling bytes lane by lane, and note the FIFO pointer of the entry that completes an SFD
// or SMD-S. When the write half reports that the line half has popped that entry, we latch the
// time bus. A FIFO reset drops a delimiter that is still waiting. The kind of the timestamp
// follows the MAC the mPacket came from, not the delimiter byte.

module icn_ts_tx_capture #(
    parameter LANE_W = 4,
    parameter PTR_W  = 3
) (
    input wire clk,
    input wire rst_n,

    // transmit FIFO write half
    input wire              fifo_wr_en,
    input wire [LANE_W+1:0] fifo_wr_data,
    input wire [   PTR_W:0] fifo_wr_ptr,
    input wire              fifo_in_reset,
    input wire              fifo_vis_valid,
    input wire [   PTR_W:0] fifo_vis_ptr,

    // the mPacket being written comes from the pMAC
    input wire fifo_pmac,

    // time bus
    input wire [47:0] time_sec,
    input wire [29:0] time_ns,
    input wire [15:0] time_frac,

    // captured delimiter
    output reg        cap_valid,
    output reg        cap_kind,
    output reg [47:0] cap_sec,
    output reg [29:0] cap_ns,
    output reg [15:0] cap_frac,

    // a delimiter is waiting for its pop
    output wire pending
);

  /* verilator lint_off UNUSEDPARAM */
  `include "icn_smd_codes.vh"
  `include "icn_ts_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 8 / LANE_W;
  localparam [0:0] LAST_LANE = (LANES == 2) ? 1'b1 : 1'b0;
  localparam [PTR_W:0] PTR_ONE = 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PRE = 2'd1;
  localparam [1:0] ST_FRAME = 2'd2;

  wire [LANE_W-1:0] txd_lane = fifo_wr_data[LANE_W-1:0];
  wire              txd_en = fifo_wr_data[LANE_W];
  wire              txd_er = fifo_wr_data[LANE_W+1];

  reg  [       1:0] txd_state_q;
  reg  [       0:0] txd_lane_q;

  // Byte completed by this entry
  wire [       7:0] txd_byte;
  wire              txd_byte_done = (txd_lane_q == LAST_LANE);

  generate
    if (LANE_W == 4) begin : g_nibble
      reg [3:0] txd_low_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) txd_low_q <= 4'd0;
        else if (fifo_wr_en) txd_low_q <= txd_lane;
      end

      assign txd_byte = {txd_lane, txd_low_q};
    end else begin : g_byte
      assign txd_byte = txd_lane;
    end
  endgenerate

  wire txd_open = (txd_state_q == ST_IDLE) || (txd_state_q == ST_PRE);
  wire txd_smd = fifo_wr_en && txd_en && !txd_er && txd_open && txd_byte_done &&
                 (txd_byte != ICN_PREAMBLE);
  wire txd_express = (txd_byte == ICN_SMD_E);
  wire txd_start = (txd_byte == ICN_SMD_S0) || (txd_byte == ICN_SMD_S1) ||
                   (txd_byte == ICN_SMD_S2) || (txd_byte == ICN_SMD_S3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txd_state_q <= ST_IDLE;
      txd_lane_q  <= 1'b0;
    end else if (fifo_in_reset) begin
      txd_state_q <= ST_IDLE;
      txd_lane_q  <= 1'b0;
    end else if (fifo_wr_en) begin
      if (!txd_en) begin
        txd_state_q <= ST_IDLE;
        txd_lane_q  <= 1'b0;
      end else if (txd_er) begin
        txd_state_q <= ST_FRAME;
      end else begin
        txd_lane_q <= txd_byte_done ? 1'b0 : txd_lane_q + 1'b1;
        if (txd_smd) txd_state_q <= ST_FRAME;
        else if (txd_state_q == ST_IDLE) txd_state_q <= ST_PRE;
      end
    end
  end

  // Delimiter waiting for its pop
  reg           wait_valid_q;
  reg           wait_kind_q;
  reg [PTR_W:0] wait_ptr_q;

  wire          wait_popped = wait_valid_q && fifo_vis_valid && (fifo_vis_ptr == wait_ptr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_kind_q  <= ICN_TS_KIND_EXPRESS;
      wait_ptr_q   <= {(PTR_W + 1) {1'b0}};
    end else if (fifo_in_reset) begin
      wait_valid_q <= 1'b0;
    end else if (txd_smd && (txd_express || txd_start)) begin
      wait_valid_q <= 1'b1;
      // A pMAC frame sent with an SFD after preemption stopped still belongs to the
      // preemptable path's lookup, so it takes the start kind.
      wait_kind_q  <= (txd_start || fifo_pmac) ? ICN_TS_KIND_START : ICN_TS_KIND_EXPRESS;
      wait_ptr_q   <= fifo_wr_ptr + PTR_ONE;
    end else if (wait_popped) begin
      wait_valid_q <= 1'b0;
    end
  end

  assign pending = wait_valid_q;

  // Capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
      cap_kind  <= ICN_TS_KIND_EXPRESS;
      cap_sec   <= 48'd0;
      cap_ns    <= 30'd0;
      cap_frac  <= 16'd0;
    end else begin
      cap_valid <= wait_popped && !fifo_in_reset;
      if (wait_popped) begin
        cap_kind <= wait_kind_q;
        cap_sec  <= time_sec;
        cap_ns   <= time_ns;
        cap_frac <= time_frac;
      end
    end
  end

endmodule
