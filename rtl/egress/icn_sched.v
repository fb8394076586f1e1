module icn_sched #(
    parameter PORT = 0
) (
    input  wire       clk,
    input  wire       rst_n,

    // eligibility inputs per class
    input  wire [7:0] q_nonempty,
    input  wire [7:0] gate_open,
    input  wire [7:0] shaper_ok,
    input  wire [7:0] express_mask,
    input  wire       preempt_active,
    input  wire       hold,
    input  wire       port_up,

    // express reader
    output wire       exp_sel_valid,
    input  wire       exp_sel_ready,
    output wire [2:0] exp_sel_class,

    // preemptable reader
    output wire       pre_sel_valid,
    input  wire       pre_sel_ready,
    output wire [2:0] pre_sel_class
);
endmodule
