// Time bus and configuration port checker for icn_time

module icn_time_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [29:0] ptp_time_ns,
    input logic        ptp_time_valid,
    input logic        time_step,
    input logic        irq_pps,
    input logic        cfg_req,
    input logic        cfg_ack,
    input logic        cfg_err
);

  localparam [29:0] NS_LAST = 30'd999_999_999;

  a_ns_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ptp_time_ns <= NS_LAST || time_step);

  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ptp_time_valid |=> ptp_time_valid);

  a_valid_rises_with_step :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ptp_time_valid) |-> time_step);

  // two boundaries in a row only follow a step that lands just below one
  a_irq_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) irq_pps && !time_step |=> !irq_pps);

  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req |=> cfg_ack);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_err |-> cfg_ack);

endmodule

bind icn_time icn_time_sva u_icn_time_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ptp_time_ns   (ptp_time_ns),
    .ptp_time_valid(ptp_time_valid),
    .time_step     (time_step),
    .irq_pps       (irq_pps),
    .cfg_req       (cfg_req),
    .cfg_ack       (cfg_ack),
    .cfg_err       (cfg_err)
);
