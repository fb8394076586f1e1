// Egress scheduler.
// Eligible classes are registered, split into the express and preemptable sets, and the highest
// class of each set is offered to its reader, but only while that reader is ready. After a class
// is taken we wait a few cycles before offering it again, because its queue state may not yet
// show the dequeue, and we offer no lower class meanwhile so strict priority holds. An offer
// stands only while the port is up, so the reader always takes a class chosen while the port
// was open to a new frame.

module icn_sched #(
    // every port's scheduler is the same, the number only names the instance
    /* verilator lint_off UNUSEDPARAM */
    parameter PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // eligibility inputs per class
    input wire [7:0] q_nonempty,
    input wire [7:0] gate_open,
    input wire [7:0] shaper_ok,
    input wire [7:0] express_mask,
    input wire       preempt_active,
    input wire       hold,
    input wire       port_up,

    // express reader
    output wire       exp_sel_valid,
    input  wire       exp_sel_ready,
    output wire [2:0] exp_sel_class,

    // preemptable reader
    output wire       pre_sel_valid,
    input  wire       pre_sel_ready,
    output wire [2:0] pre_sel_class
);

  `include "icn_params.vh"

  // cycles from a taken offer until the queue state shows the dequeue
  localparam [2:0] STALE_CYCLES = 3'd6;

  // Eligibility
  reg [ICN_NUM_CLASSES-1:0] sch_exp_elig_q;
  reg [ICN_NUM_CLASSES-1:0] sch_pre_elig_q;

  wire [ICN_NUM_CLASSES-1:0] sch_elig = q_nonempty & gate_open & shaper_ok &
                                        {ICN_NUM_CLASSES{port_up}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_exp_elig_q <= {ICN_NUM_CLASSES{1'b0}};
      sch_pre_elig_q <= {ICN_NUM_CLASSES{1'b0}};
    end else begin
      sch_exp_elig_q <= preempt_active ? (sch_elig & express_mask) : sch_elig;
      sch_pre_elig_q <= (preempt_active && !hold) ? (sch_elig & ~express_mask)
                                                  : {ICN_NUM_CLASSES{1'b0}};
    end
  end

  // Offers
  // A pending offer is drained through the pick's take path as soon as port_up falls, so
  // an offer chosen before is never taken later with an out-of-date class. The hold-off this
  // starts only delays the first offer after the port comes back by a few cycles.
  wire                       sch_exp_valid;
  wire                       sch_pre_valid;
  wire [ICN_NUM_CLASSES-1:0] sch_up_mask = {ICN_NUM_CLASSES{port_up}};

  icn_sched_pick u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .elig     (sch_exp_elig_q & sch_up_mask),
      .stale    (STALE_CYCLES),
      .sel_valid(sch_exp_valid),
      .sel_ready(exp_sel_ready || !port_up),
      .sel_class(exp_sel_class)
  );

  icn_sched_pick u_pre (
      .clk      (clk),
      .rst_n    (rst_n),
      .elig     (sch_pre_elig_q & sch_up_mask),
      .stale    (STALE_CYCLES),
      .sel_valid(sch_pre_valid),
      .sel_ready(pre_sel_ready || !port_up),
      .sel_class(pre_sel_class)
  );

  assign exp_sel_valid = sch_exp_valid && port_up;
  assign pre_sel_valid = sch_pre_valid && port_up;

endmodule
