// Spur receive guards. The jabber guard counts the bytes of each burst and cuts receive off
// when the count passes the limit, until software re-enables it and the burst has ended. The
// receive timeout aborts a frame whose nibbles stop arriving.

module icn_spur_rx_guard (
    input wire clk,
    input wire rst_n,

    // receive FIFO entries and codec state
    input wire ent_valid,
    input wire ent_dv,
    input wire fifo_in_reset,
    input wire rx_decoding,

    // configuration
    input wire [15:0] cfg_jabber_limit,
    input wire [15:0] cfg_rx_timeout,
    input wire        cfg_rx_reenable,

    // codec abort
    output wire       abort,
    output wire [4:0] abort_reason,

    // state and events
    output reg  rx_block,
    output reg  rx_cut,
    output wire ev_cutoff,
    output wire ev_reenable
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_drop_reasons.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [15:0] COUNT_MAX = 16'hFFFF;

  reg         grd_burst_q;
  reg         grd_half_q;
  reg  [15:0] grd_bytes_q;
  reg         grd_jabber_over_q;
  reg  [15:0] grd_idle_q;
  reg         grd_timeout_over_q;
  reg         grd_reenable_wait_q;

  wire        grd_burst_end = fifo_in_reset || (ent_valid && !ent_dv);
  wire        grd_nibble = ent_valid && ent_dv;

  // burst byte count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grd_burst_q       <= 1'b0;
      grd_half_q        <= 1'b0;
      grd_bytes_q       <= 16'd0;
      grd_jabber_over_q <= 1'b0;
    end else if (grd_burst_end) begin
      grd_burst_q       <= 1'b0;
      grd_half_q        <= 1'b0;
      grd_bytes_q       <= 16'd0;
      grd_jabber_over_q <= 1'b0;
    end else begin
      if (grd_nibble) begin
        grd_burst_q <= 1'b1;
        grd_half_q  <= !grd_half_q;
        if (grd_half_q && grd_bytes_q != COUNT_MAX) grd_bytes_q <= grd_bytes_q + 16'd1;
      end
      grd_jabber_over_q <= (grd_bytes_q > cfg_jabber_limit);
    end
  end

  // cycles without a nibble while a frame is being decoded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grd_idle_q         <= 16'd0;
      grd_timeout_over_q <= 1'b0;
    end else begin
      if (!rx_decoding || ent_valid) grd_idle_q <= 16'd0;
      else if (grd_idle_q != COUNT_MAX) grd_idle_q <= grd_idle_q + 16'd1;
      grd_timeout_over_q <= rx_decoding && (grd_idle_q >= cfg_rx_timeout);
    end
  end

  wire grd_jabber = grd_jabber_over_q && grd_burst_q && !rx_block;
  wire grd_timeout = grd_timeout_over_q && rx_decoding;

  assign abort        = grd_jabber || grd_timeout;
  assign abort_reason = grd_jabber ? ICN_RSN_JABBER : ICN_RSN_RX_TIMEOUT;
  assign ev_cutoff    = grd_jabber;
  assign ev_reenable  = cfg_rx_reenable && rx_cut;

  // Cut-off status clears on the re-enable write, but receive stays blocked until the burst
  // in progress has ended, so a jabbering burst is never picked up halfway. A write while
  // the status is clear, including one during that wait, is ignored.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_block            <= 1'b0;
      rx_cut              <= 1'b0;
      grd_reenable_wait_q <= 1'b0;
    end else if (grd_jabber) begin
      rx_block            <= 1'b1;
      rx_cut              <= 1'b1;
      grd_reenable_wait_q <= 1'b0;
    end else begin
      if (cfg_rx_reenable && rx_cut) begin
        rx_cut              <= 1'b0;
        grd_reenable_wait_q <= 1'b1;
      end
      if (grd_reenable_wait_q && !grd_burst_q) begin
        rx_block            <= 1'b0;
        grd_reenable_wait_q <= 1'b0;
      end
    end
  end

endmodule
