// Line half of a receive FIFO: samples the PHY and writes {rx_er, rx_dv, rxd} entries

module icn_mac_rx_line #(
    parameter DATA_W = 4
) (
    input  wire              rx_clk,
    input  wire              rst_rx_n,
    input  wire [DATA_W-1:0] rxd,
    input  wire              rx_dv,
    input  wire              rx_er,
    input  wire              fifo_full,
    input  wire              fifo_in_reset,
    output wire              fifo_wr_en,
    output wire [DATA_W+1:0] fifo_wr_data
);

  wire line_rst_n;

  icn_reset_sync u_line_rst (
      .clk      (rx_clk),
      .rst_in_n (rst_rx_n),
      .rst_out_n(line_rst_n)
  );

  reg [DATA_W-1:0] line_rxd_q;
  reg              line_dv_q;
  reg              line_er_q;
  reg              line_dv_prev_q;
  reg              line_armed_q;

  // input registers
  always @(posedge rx_clk or negedge line_rst_n) begin
    if (!line_rst_n) begin
      line_rxd_q     <= {DATA_W{1'b0}};
      line_dv_q      <= 1'b0;
      line_er_q      <= 1'b0;
      line_dv_prev_q <= 1'b0;
    end else begin
      line_rxd_q     <= rxd;
      line_dv_q      <= rx_dv;
      line_er_q      <= rx_er;
      line_dv_prev_q <= line_dv_q;
    end
  end

  // After any FIFO reset we start writing only once rx_dv has been seen low, so the core
  // never sees the tail of a burst without its start.
  always @(posedge rx_clk or negedge line_rst_n) begin
    if (!line_rst_n) line_armed_q <= 1'b0;
    else if (fifo_in_reset) line_armed_q <= 1'b0;
    else if (!line_dv_q) line_armed_q <= 1'b1;
  end

  // write while rx_dv or rx_er is high, and once more as rx_dv falls
  assign fifo_wr_en   = line_armed_q && !fifo_full && (line_dv_q || line_er_q || line_dv_prev_q);
  assign fifo_wr_data = {line_er_q, line_dv_q, line_rxd_q};

endmodule
