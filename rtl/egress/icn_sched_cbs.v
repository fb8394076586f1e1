// Credit-based shapers of one port, one per class.
// Credit is kept in bits with 20 fraction bits. The fraction and the integer part are added in
// separate halves, and the carry out of the fraction reaches the integer part a cycle later, so
// the value is the integer part plus that pending carry plus the fraction. The limits are checked
// on the new integer part, which keeps the credit within a bit of them. We form every candidate
// sum at once and test the limits on the old credit against margins kept by the register block,
// so the table's case only selects among finished sums.

module icn_sched_cbs #(
    parameter SLOPE_W = 28,
    parameter LIMIT_W = 19
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [                 7:0] cbs_enable,
    input wire [8*SLOPE_W-1:0] cbs_idle_slope,
    input wire [8*LIMIT_W-1:0] cbs_hi_credit,
    input wire [8*LIMIT_W-1:0] cbs_lo_credit,

    // from the register block: the send step as an add, and the limits less the step
    input wire [8*21-1:0] cbs_send_int,
    input wire [8*20-1:0] cbs_send_frac,
    input wire [8*22-1:0] cbs_lo_margin,
    input wire [8*22-1:0] cbs_hi_margin,

    // class state
    input wire [7:0] transmit,
    input wire [7:0] gate_open,
    input wire [7:0] q_nonempty,

    output wire [  7:0] shaper_ok,
    output wire [8*32-1:0] credit
);

  localparam FW = 20;
  localparam IW = 21;
  localparam SW = SLOPE_W - FW;

  reg [IW-1:0] cbs_int_q  [0:7];
  reg [FW-1:0] cbs_frac_q [0:7];
  reg          cbs_carry_q[0:7];
  reg [   7:0] cbs_ok_q;

  // Per-class update
  reg          upd_neg      [0:7];
  reg [IW-1:0] upd_hi       [0:7];
  reg [IW-1:0] upd_lo       [0:7];
  reg [IW-1:0] upd_hold_int [0:7];
  reg [IW-1:0] upd_send_int [0:7];
  reg [  FW:0] upd_send_frac[0:7];
  reg [IW-1:0] upd_idle_int [0:7];
  reg [  FW:0] upd_idle_frac[0:7];
  reg [  IW:0] upd_lo_test  [0:7];
  reg [  IW:0] upd_hi_test  [0:7];
  reg          upd_below_lo [0:7];
  reg          upd_at_hi    [0:7];
  reg [IW-1:0] nxt_int      [0:7];
  reg [FW-1:0] nxt_frac     [0:7];
  reg          nxt_carry    [0:7];
  integer c1;
  integer c2;

  // The sign of the integer part with its pending carry is taken from reductions of the integer
  // part rather than from the increment, which keeps an adder off the front of the step select.
  reg          upd_ones     [0:7];

  always @(*) begin
    for (c1 = 0; c1 < 8; c1 = c1 + 1) begin
      upd_ones[c1] = &cbs_int_q[c1][IW-2:0];
      upd_neg[c1]  = cbs_carry_q[c1] ? (cbs_int_q[c1][IW-1] ^ upd_ones[c1]) : cbs_int_q[c1][IW-1];
      upd_hi[c1]  = {{(IW - LIMIT_W) {1'b0}}, cbs_hi_credit[LIMIT_W*c1+:LIMIT_W]};
      upd_lo[c1]  = -{{(IW - LIMIT_W) {1'b0}}, cbs_lo_credit[LIMIT_W*c1+:LIMIT_W]};

      // candidate sums
      upd_hold_int[c1]  = cbs_int_q[c1] + {{(IW - 1) {1'b0}}, cbs_carry_q[c1]};
      upd_send_int[c1]  = cbs_int_q[c1] + cbs_send_int[IW*c1+:IW] +
                          {{(IW - 1) {1'b0}}, cbs_carry_q[c1]};
      upd_send_frac[c1] = {1'b0, cbs_frac_q[c1]} + {1'b0, cbs_send_frac[FW*c1+:FW]};
      upd_idle_int[c1]  = cbs_int_q[c1] + {{(IW - SW) {1'b0}}, cbs_idle_slope[SLOPE_W*c1+FW+:SW]} +
                          {{(IW - 1) {1'b0}}, cbs_carry_q[c1]};
      upd_idle_frac[c1] = {1'b0, cbs_frac_q[c1]} + {1'b0, cbs_idle_slope[SLOPE_W*c1+:FW]};

      // Limit tests on the old credit, beside the sums. The send sum is below the low limit
      // when the credit plus the low margin is negative, and the idle sum reaches the high
      // limit when the credit plus the high margin is not.
      upd_lo_test[c1]   = {cbs_int_q[c1][IW-1], cbs_int_q[c1]} + cbs_lo_margin[(IW+1)*c1+:IW+1] +
                          {{IW{1'b0}}, cbs_carry_q[c1]};
      upd_hi_test[c1]   = {cbs_int_q[c1][IW-1], cbs_int_q[c1]} + cbs_hi_margin[(IW+1)*c1+:IW+1] +
                          {{IW{1'b0}}, cbs_carry_q[c1]};
      upd_below_lo[c1]  = upd_lo_test[c1][IW];
      upd_at_hi[c1]     = !upd_hi_test[c1][IW];

      // the first matching case of the shaper table picks the result
      nxt_int[c1]   = {IW{1'b0}};
      nxt_frac[c1]  = {FW{1'b0}};
      nxt_carry[c1] = 1'b0;
      if (!cbs_enable[c1]) begin
      end else if (transmit[c1]) begin
        if (upd_below_lo[c1]) begin
          nxt_int[c1] = upd_lo[c1];
        end else begin
          nxt_int[c1]   = upd_send_int[c1];
          nxt_frac[c1]  = upd_send_frac[c1][FW-1:0];
          nxt_carry[c1] = upd_send_frac[c1][FW];
        end
      end else if (!gate_open[c1]) begin
        nxt_int[c1]  = upd_hold_int[c1];
        nxt_frac[c1] = cbs_frac_q[c1];
      end else if (q_nonempty[c1]) begin
        if (upd_at_hi[c1]) begin
          nxt_int[c1] = upd_hi[c1];
        end else begin
          nxt_int[c1]   = upd_idle_int[c1];
          nxt_frac[c1]  = upd_idle_frac[c1][FW-1:0];
          nxt_carry[c1] = upd_idle_frac[c1][FW];
        end
      end else if (upd_neg[c1] && upd_idle_int[c1][IW-1]) begin
        // an empty queue climbs back to zero and stops there
        nxt_int[c1]   = upd_idle_int[c1];
        nxt_frac[c1]  = upd_idle_frac[c1][FW-1:0];
        nxt_carry[c1] = upd_idle_frac[c1][FW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c2 = 0; c2 < 8; c2 = c2 + 1) begin
        cbs_int_q[c2]   <= {IW{1'b0}};
        cbs_frac_q[c2]  <= {FW{1'b0}};
        cbs_carry_q[c2] <= 1'b0;
      end
      cbs_ok_q <= 8'hFF;
    end else begin
      for (c2 = 0; c2 < 8; c2 = c2 + 1) begin
        cbs_int_q[c2]   <= nxt_int[c2];
        cbs_frac_q[c2]  <= nxt_frac[c2];
        cbs_carry_q[c2] <= nxt_carry[c2];
        cbs_ok_q[c2]    <= !cbs_enable[c2] || !upd_neg[c2];
      end
    end
  end

  // Credit read-back, whole bits in 31:12 and the top fraction bits below
  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_credit
      // the limits keep the credit within 20 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire [IW-1:0] rd_eff = cbs_int_q[g] + {{(IW - 1) {1'b0}}, cbs_carry_q[g]};
      /* verilator lint_on UNUSEDSIGNAL */
      assign credit[32*g+:32] = {rd_eff[19:0], cbs_frac_q[g][FW-1:FW-12]};
    end
  endgenerate

  assign shaper_ok = cbs_ok_q;

endmodule
