// Line resets and preemption corners at a spur or trunk port
`ifndef ICN_LINE_PORT_COVER_SVH
`define ICN_LINE_PORT_COVER_SVH

module icn_line_port_cover (
    input logic clk_core,
    input logic rst_core_n,
    input logic rx_clk,
    input logic rx_dv,
    input logic rst_rx_n,
    input logic tx_clk,
    input logic tx_en,
    input logic rst_tx_n,
    input logic p_open,
    input logic tx_recover,
    input logic frame_taken,
    input logic jabber_in_pframe
);
  // Core cycles since the port last left its transmit reset recovery, saturating
  int unsigned since_release = 1000;
  always @(posedge clk_core)
    if (tx_recover) since_release <= 0;
    else if (since_release < 1000) since_release <= since_release + 1;

  c_port_rx_reset_in_frame :
  cover property (@(posedge rx_clk) $fell(rst_rx_n) && rx_dv);
  c_port_tx_reset_in_frame :
  cover property (@(posedge tx_clk) $fell(rst_tx_n) && tx_en);
  c_port_core_reset_in_traffic :
  cover property (@(posedge clk_core) $fell(rst_core_n) && (rx_dv || tx_en));
  c_port_frame_at_rx_release :
  cover property (@(posedge rx_clk) $rose(rst_rx_n) && rx_dv);
  c_port_frame_after_tx_release :
  cover property (@(posedge clk_core) disable iff (!rst_core_n)
      frame_taken && since_release > 0 && since_release <= 64);
  c_port_tx_reset_pframe_open :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) $fell(rst_tx_n) && p_open);
  c_port_jabber_in_pframe :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) jabber_in_pframe);
endmodule

`endif
