// Line half of a transmit FIFO: reads one entry per line clock and drives the PHY. A clock
// that finds the FIFO empty in mid-frame drives tx_er, and tx_er stays on every later clock of
// that frame. The error state is also the underrun report to the core.

module icn_mac_tx_line #(
    parameter DATA_W = 4
) (
    input wire tx_clk,
    input wire rst_tx_n,
    input wire kill,

    // transmit FIFO read half
    input  wire              fifo_empty,
    input  wire              fifo_in_reset,
    input  wire [DATA_W+1:0] fifo_rd_data,
    output wire              fifo_rd_en,

    // PHY
    output reg [DATA_W-1:0] txd,
    output reg              tx_en,
    output reg              tx_er,

    // underrun state, to be synchronized by the core
    output reg underrun
);

  // The core's kill comes from a flop and takes the outputs idle at once, even while the PHY
  // has stopped the clock. Release is synchronous to the line clock.
  wire line_rst_n;

  icn_reset_sync u_line_rst (
      .clk      (tx_clk),
      .rst_in_n (rst_tx_n && !kill),
      .rst_out_n(line_rst_n)
  );

  reg               line_in_frame_q;

  wire [DATA_W-1:0] ent_data = fifo_rd_data[DATA_W-1:0];
  wire              ent_en = fifo_rd_data[DATA_W];
  wire              ent_er = fifo_rd_data[DATA_W+1];

  assign fifo_rd_en = !fifo_empty && !fifo_in_reset;

  always @(posedge tx_clk or negedge line_rst_n) begin
    if (!line_rst_n) begin
      txd             <= {DATA_W{1'b0}};
      tx_en           <= 1'b0;
      tx_er           <= 1'b0;
      underrun        <= 1'b0;
      line_in_frame_q <= 1'b0;
    end else if (fifo_in_reset) begin
      txd             <= {DATA_W{1'b0}};
      tx_en           <= 1'b0;
      tx_er           <= 1'b0;
      underrun        <= 1'b0;
      line_in_frame_q <= 1'b0;
    end else if (!fifo_empty) begin
      txd             <= ent_data;
      tx_en           <= ent_en;
      tx_er           <= ent_er || (underrun && ent_en);
      line_in_frame_q <= ent_en;
      if (!ent_en) underrun <= 1'b0;
    end else if (line_in_frame_q) begin
      // underrun
      txd      <= {DATA_W{1'b0}};
      tx_en    <= 1'b1;
      tx_er    <= 1'b1;
      underrun <= 1'b1;
    end else begin
      txd   <= {DATA_W{1'b0}};
      tx_en <= 1'b0;
      tx_er <= 1'b0;
    end
  end

endmodule
