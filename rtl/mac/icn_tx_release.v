// Transmit release window of one line port.
// The FIFO handshake after a transmit reset takes about eight line clocks, so we show the port
// up and out of reset two core cycles after the release reaches the core, and a frame queued
// from then on waits in the intake. A reset too short for the core to see keeps the port down
// for its whole episode. A re-enable that lifts a spur's cut-off while its watchdog flush still
// runs opens the same window. The handshake needs the line clock, so the port reads up for at
// most RECOVER_CYCLES core cycles and then reads down again until the FIFO and the flush are done.

module icn_tx_release #(
    parameter integer RECOVER_CYCLES = 205
) (
    input  wire clk,
    input  wire rst_n,
    input  wire init_done,
    input  wire rst_tx_n,
    input  wire fifo_in_reset,
    input  wire flush_busy,
    input  wire reenable,
    output wire recover
);

  localparam integer WIN_W = $clog2(RECOVER_CYCLES);
  localparam integer LOAD = RECOVER_CYCLES - 1;
  localparam [WIN_W-1:0] WIN_LOAD = LOAD[WIN_W-1:0];

  wire             line_rst_n_sync;
  reg              line_rst_n_q;
  reg              recover_q;
  reg  [WIN_W-1:0] window_q;

  icn_reset_sync u_line_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_tx_n),
      .rst_out_n(line_rst_n_sync)
  );

  wire window_open = (window_q != {WIN_W{1'b0}});
  wire window_start = !line_rst_n_q || reenable;
  wire settling = fifo_in_reset || flush_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_rst_n_q <= 1'b1;
      recover_q    <= 1'b0;
      window_q     <= {WIN_W{1'b0}};
    end else begin
      line_rst_n_q <= line_rst_n_sync;
      recover_q    <= init_done && settling && line_rst_n_sync &&
          ((recover_q && window_open) || window_start);

      // recover window
      if (window_start) window_q <= WIN_LOAD;
      else if (recover_q && window_open) window_q <= window_q - 1'b1;
    end
  end

  assign recover = recover_q;

endmodule
