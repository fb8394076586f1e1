// Timestamps of one spur or trunk. The receive and transmit captures watch the port's line
// FIFOs, and each feeds a compensation pipeline whose adjustment comes from that direction's
// PHY latency.
//
// The capture latches the time bus two cycles after the synchronizer's first stage took the
// pointer change, and that edge comes up to one core cycle after the change, so we take away
// 6.25 ns, the middle of that window. The pointer itself moves one line clock after the
// timestamp point on receive and one line clock before it on transmit. Half a nanosecond is
// added for rounding.

module icn_ts_port #(
    parameter LANE_W  = 4,
    parameter PTR_W   = 3,
    // line clock period in picoseconds
    parameter LINE_PS = 400000
) (
    input wire clk,
    input wire rst_n,

    // time bus
    input wire [47:0] ptp_time_sec,
    input wire [29:0] ptp_time_ns,
    input wire [15:0] ptp_time_frac,

    // PHY latencies, bits 31:16 nanoseconds, bits 15:0 fraction
    input wire [31:0] cfg_rx_latency,
    input wire [31:0] cfg_tx_latency,

    // receive FIFO read half and entry register
    input wire              rx_ent_valid,
    input wire [LANE_W+1:0] rx_ent,
    input wire              rx_fifo_in_reset,
    input wire              rx_fifo_vis_valid,

    // transmit FIFO write half
    input wire              tx_fifo_wr_en,
    input wire [LANE_W+1:0] tx_fifo_wr_data,
    input wire [   PTR_W:0] tx_fifo_wr_ptr,
    input wire              tx_fifo_in_reset,
    input wire              tx_fifo_vis_valid,
    input wire [   PTR_W:0] tx_fifo_vis_ptr,
    input wire              tx_fifo_pmac,

    // receive timestamps
    output wire        rx_ts_cap,
    output wire        rx_ts_cap_kind,
    output wire        rx_ts_valid,
    output wire        rx_ts_kind,
    output wire [47:0] rx_ts_sec,
    output wire [29:0] rx_ts_ns,

    // transmit timestamps
    output wire        tx_ts_pending,
    output wire        tx_ts_valid,
    output wire        tx_ts_kind,
    output wire [47:0] tx_ts_sec,
    output wire [29:0] tx_ts_ns
);

  // Offsets in units of 2^-16 ns
  localparam signed [47:0] CAPTURE_FX = 48'sd409600;
  localparam signed [47:0] ROUND_FX = 48'sd32768;
  localparam signed [47:0] LINE_FX = (LINE_PS * 48'sd65536) / 48'sd1000;
  localparam signed [47:0] RX_OFFSET = ROUND_FX - CAPTURE_FX - LINE_FX;
  localparam signed [47:0] TX_OFFSET = ROUND_FX - CAPTURE_FX + LINE_FX;

  // Receive
  wire        rx_cap_valid;
  wire        rx_cap_kind;
  wire [47:0] rx_cap_sec;
  wire [29:0] rx_cap_ns;
  wire [15:0] rx_cap_frac;

  icn_ts_rx_capture #(
      .LANE_W(LANE_W)
  ) u_rx_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .ent_valid     (rx_ent_valid),
      .ent_data      (rx_ent[LANE_W-1:0]),
      .ent_dv        (rx_ent[LANE_W]),
      .ent_er        (rx_ent[LANE_W+1]),
      .fifo_in_reset (rx_fifo_in_reset),
      .fifo_vis_valid(rx_fifo_vis_valid),
      .time_sec      (ptp_time_sec),
      .time_ns       (ptp_time_ns),
      .time_frac     (ptp_time_frac),
      .cap_valid     (rx_cap_valid),
      .cap_kind      (rx_cap_kind),
      .cap_sec       (rx_cap_sec),
      .cap_ns        (rx_cap_ns),
      .cap_frac      (rx_cap_frac)
  );

  wire [15:0] rx_adj_frac;
  wire [31:0] rx_adj_ns;
  wire [31:0] rx_adj_ns_wrap;
  wire [31:0] rx_adj_ns_borrow;

  icn_ts_adjust #(
      .SUBTRACT(1),
      .OFFSET  (RX_OFFSET)
  ) u_rx_adjust (
      .clk          (clk),
      .rst_n        (rst_n),
      .latency      (cfg_rx_latency),
      .adj_frac     (rx_adj_frac),
      .adj_ns       (rx_adj_ns),
      .adj_ns_wrap  (rx_adj_ns_wrap),
      .adj_ns_borrow(rx_adj_ns_borrow)
  );

  icn_ts_comp u_rx_comp (
      .clk          (clk),
      .rst_n        (rst_n),
      .adj_frac     (rx_adj_frac),
      .adj_ns       (rx_adj_ns),
      .adj_ns_wrap  (rx_adj_ns_wrap),
      .adj_ns_borrow(rx_adj_ns_borrow),
      .in_valid     (rx_cap_valid),
      .in_kind      (rx_cap_kind),
      .in_sec       (rx_cap_sec),
      .in_ns        (rx_cap_ns),
      .in_frac      (rx_cap_frac),
      .out_valid    (rx_ts_valid),
      .out_kind     (rx_ts_kind),
      .out_sec      (rx_ts_sec),
      .out_ns       (rx_ts_ns)
  );

  assign rx_ts_cap      = rx_cap_valid;
  assign rx_ts_cap_kind = rx_cap_kind;

  // Transmit
  wire        tx_cap_valid;
  wire        tx_cap_kind;
  wire [47:0] tx_cap_sec;
  wire [29:0] tx_cap_ns;
  wire [15:0] tx_cap_frac;
  wire        tx_cap_pending;

  icn_ts_tx_capture #(
      .LANE_W(LANE_W),
      .PTR_W (PTR_W)
  ) u_tx_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_wr_en    (tx_fifo_wr_en),
      .fifo_wr_data  (tx_fifo_wr_data),
      .fifo_wr_ptr   (tx_fifo_wr_ptr),
      .fifo_in_reset (tx_fifo_in_reset),
      .fifo_vis_valid(tx_fifo_vis_valid),
      .fifo_vis_ptr  (tx_fifo_vis_ptr),
      .fifo_pmac     (tx_fifo_pmac),
      .time_sec      (ptp_time_sec),
      .time_ns       (ptp_time_ns),
      .time_frac     (ptp_time_frac),
      .cap_valid     (tx_cap_valid),
      .cap_kind      (tx_cap_kind),
      .cap_sec       (tx_cap_sec),
      .cap_ns        (tx_cap_ns),
      .cap_frac      (tx_cap_frac),
      .pending       (tx_cap_pending)
  );

  wire [15:0] tx_adj_frac;
  wire [31:0] tx_adj_ns;
  wire [31:0] tx_adj_ns_wrap;
  wire [31:0] tx_adj_ns_borrow;

  icn_ts_adjust #(
      .SUBTRACT(0),
      .OFFSET  (TX_OFFSET)
  ) u_tx_adjust (
      .clk          (clk),
      .rst_n        (rst_n),
      .latency      (cfg_tx_latency),
      .adj_frac     (tx_adj_frac),
      .adj_ns       (tx_adj_ns),
      .adj_ns_wrap  (tx_adj_ns_wrap),
      .adj_ns_borrow(tx_adj_ns_borrow)
  );

  icn_ts_comp u_tx_comp (
      .clk          (clk),
      .rst_n        (rst_n),
      .adj_frac     (tx_adj_frac),
      .adj_ns       (tx_adj_ns),
      .adj_ns_wrap  (tx_adj_ns_wrap),
      .adj_ns_borrow(tx_adj_ns_borrow),
      .in_valid     (tx_cap_valid),
      .in_kind      (tx_cap_kind),
      .in_sec       (tx_cap_sec),
      .in_ns        (tx_cap_ns),
      .in_frac      (tx_cap_frac),
      .out_valid    (tx_ts_valid),
      .out_kind     (tx_ts_kind),
      .out_sec      (tx_ts_sec),
      .out_ns       (tx_ts_ns)
  );

  // A delimiter is on its way from the FIFO write until its timestamp leaves the pipeline.
  reg [2:0] tx_comp_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_comp_busy_q <= 3'd0;
    else tx_comp_busy_q <= {tx_comp_busy_q[1:0], tx_cap_valid};
  end

  assign tx_ts_pending = tx_cap_pending || tx_cap_valid || (|tx_comp_busy_q);

endmodule
