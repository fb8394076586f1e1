// Bound checks of the receive frame check: every burst gets the reason the whole burst calls for

module icn_mac_fcs_check_sva (
    input logic clk,
    input logic rst_n,
    input logic rx_allow,

    // codec byte stream
    input logic       in_sof,
    input logic [7:0] in_smd,
    input logic       in_valid,
    input logic       in_err,
    input logic       in_end,
    input logic [4:0] in_reason,

    // receive stream and drops
    input logic       rx_valid,
    input logic       rx_end,
    input logic [4:0] rx_status,
    input logic       drop_valid,
    input logic [4:0] drop_reason
);

  `include "icn_drop_reasons.vh"
  `include "icn_smd_codes.vh"

  localparam int FRAME_MAX = 1522;
  localparam int COUNT_MAX = 2047;

  // Ghost of the burst since its delimiter
  logic burst_q;
  logic taken_q;
  logic err_q;
  int   bytes_q;
  int   passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q  <= 1'b0;
      taken_q  <= 1'b0;
      err_q    <= 1'b0;
      bytes_q  <= 0;
      passed_q <= 0;
    end else if (in_sof) begin
      burst_q  <= 1'b1;
      taken_q  <= (in_smd == ICN_SFD) && rx_allow;
      err_q    <= in_err;
      bytes_q  <= 0;
      passed_q <= 0;
    end else begin
      if (in_valid) begin
        err_q <= err_q || in_err;
        if (bytes_q < COUNT_MAX) bytes_q <= bytes_q + 1;
      end
      if (rx_valid) passed_q <= passed_q + 1;
      if (in_end) burst_q <= 1'b0;
    end
  end

  // Reason of a cut, rx_er or the length, in the order of the table, or OK when only runt
  // and FCS are left to decide
  function automatic logic [4:0] cut_status(input logic [4:0] reason, input logic err,
                                            input int bytes);
    if (reason == ICN_RSN_RX_RESET || reason == ICN_RSN_JABBER || reason == ICN_RSN_RX_TIMEOUT)
      return reason;
    if (err || reason == ICN_RSN_RX_ERROR) return ICN_RSN_RX_ERROR;
    if (bytes > FRAME_MAX) return ICN_RSN_OVERSIZE;
    return ICN_RSN_OK;
  endfunction

  wire  [4:0] end_cut = cut_status(in_reason, err_q, bytes_q);

  // What the end strobe seen in the previous cycle calls for
  logic       due_end_q;
  logic       due_drop_q;
  logic       due_bare_q;
  logic       due_refused_q;
  logic [4:0] due_cut_q;
  logic [4:0] due_reason_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_end_q     <= 1'b0;
      due_drop_q    <= 1'b0;
      due_bare_q    <= 1'b0;
      due_refused_q <= 1'b0;
      due_cut_q     <= ICN_RSN_OK;
      due_reason_q  <= ICN_RSN_OK;
    end else begin
      due_end_q     <= in_end && burst_q && taken_q && bytes_q > 0;
      due_drop_q    <= in_end && burst_q && taken_q && bytes_q == 0;
      due_bare_q    <= in_end && !burst_q;
      due_refused_q <= in_sof && in_smd == ICN_SFD && !rx_allow;
      due_cut_q     <= end_cut;
      due_reason_q  <= in_reason;
    end
  end

  a_fcs_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_refused_q |-> drop_valid && drop_reason == ICN_RSN_RX_DISABLED);

  a_fcs_bytes_max :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> passed_q < FRAME_MAX);

  a_fcs_frame_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_end_q |-> rx_end && (due_cut_q == ICN_RSN_OK ?
      rx_status inside {ICN_RSN_OK, ICN_RSN_FCS, ICN_RSN_RUNT} : rx_status == due_cut_q));

  a_fcs_empty_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_drop_q |-> drop_valid &&
      drop_reason == (due_cut_q == ICN_RSN_OK ? ICN_RSN_RUNT : due_cut_q));

  // A burst cut before its delimiter ends without a start, and is counted all the same
  a_fcs_bare_end_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_end && !burst_q |-> in_reason inside {ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT});

  a_fcs_bare_end_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_bare_q |-> drop_valid &&
      (drop_reason == due_reason_q || drop_reason == ICN_RSN_RX_DISABLED));

endmodule

bind icn_mac_fcs_check icn_mac_fcs_check_sva u_sva (.*);
