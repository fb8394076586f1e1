// Preemptable frame reassembly of every line port. Each present port has its own context that
// turns the port's fragment stream into a receive stream for its preemptable writer, and its own
// event queue, the one the line ports use, with a merged count per kind of event. One round-robin
// arbiter moves the ports' events into a single output register in front of the event port. An
// event carries in its octet field the number of events of its counter that it stands for.

module icn_reassembly #(
    parameter                 NUM_PORTS = 14,
    parameter [NUM_PORTS-1:0] PRESENT   = {NUM_PORTS{1'b1}},
    parameter                 CNT_W     = 10
) (
    input wire clk,
    input wire rst_n,

    // fragment streams
    input wire [  NUM_PORTS-1:0] frag_sof,
    input wire [  NUM_PORTS-1:0] frag_cont,
    input wire [2*NUM_PORTS-1:0] frag_fcnt,
    input wire [2*NUM_PORTS-1:0] frag_ccnt,
    input wire [  NUM_PORTS-1:0] frag_valid,
    input wire [8*NUM_PORTS-1:0] frag_data,
    input wire [  NUM_PORTS-1:0] frag_end,
    input wire [  NUM_PORTS-1:0] frag_final,
    input wire [5*NUM_PORTS-1:0] frag_status,

    // receive streams
    output wire [  NUM_PORTS-1:0] prx_valid,
    output wire [8*NUM_PORTS-1:0] prx_data,
    output wire [  NUM_PORTS-1:0] prx_first,
    output wire [  NUM_PORTS-1:0] prx_end,
    output wire [5*NUM_PORTS-1:0] prx_status,

    // counter events
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 3:0] mib_port,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_drop_reasons.vh"
  `include "icn_mib_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORT_IDX_W = ICN_PORT_W;

  // Counter of each event kind, highest kind first
  localparam KINDS = 10;
  localparam [6*KINDS-1:0] KIND_COUNTERS = {
    ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RUNT},
    ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RX_ERROR},
    ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RX_TIMEOUT},
    ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_JABBER},
    ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RX_RESET},
    ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_REASSEMBLY},
    ICN_MIB_MM_ASS_OK,
    ICN_MIB_MM_ASS_ERROR,
    ICN_MIB_MM_SMD_ERROR,
    ICN_MIB_MM_FRAG_RX
  };

  wire [      NUM_PORTS-1:0] head_valid;
  wire [    6*NUM_PORTS-1:0] head_counter;
  wire [CNT_W*NUM_PORTS-1:0] head_amount;
  wire [      NUM_PORTS-1:0] head_take;

  // Per-port contexts and event queues
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      if (PRESENT[p]) begin : g_present
        wire       ev_frag_rx;
        wire       ev_smd_error;
        wire       ev_ass_error;
        wire       ev_ass_ok;
        wire       ev_drop;
        wire [4:0] ev_drop_reason;

        icn_reassembly_port u_port (
            .clk           (clk),
            .rst_n         (rst_n),
            .frag_sof      (frag_sof[p]),
            .frag_cont     (frag_cont[p]),
            .frag_fcnt     (frag_fcnt[2*p+:2]),
            .frag_ccnt     (frag_ccnt[2*p+:2]),
            .frag_valid    (frag_valid[p]),
            .frag_data     (frag_data[8*p+:8]),
            .frag_end      (frag_end[p]),
            .frag_final    (frag_final[p]),
            .frag_status   (frag_status[5*p+:5]),
            .prx_valid     (prx_valid[p]),
            .prx_data      (prx_data[8*p+:8]),
            .prx_first     (prx_first[p]),
            .prx_end       (prx_end[p]),
            .prx_status    (prx_status[5*p+:5]),
            .ev_frag_rx    (ev_frag_rx),
            .ev_smd_error  (ev_smd_error),
            .ev_ass_error  (ev_ass_error),
            .ev_ass_ok     (ev_ass_ok),
            .ev_drop       (ev_drop),
            .ev_drop_reason(ev_drop_reason)
        );

        /* verilator lint_off UNUSEDSIGNAL */
        // read by the bound checker only
        wire        ev_lost;
        // a merged amount fits in CNT_W bits
        wire [15:0] head_octets;
        /* verilator lint_on UNUSEDSIGNAL */

        icn_mac_mib_queue #(
            .NUM_SRC(KINDS),
            .CNT_W  (CNT_W)
        ) u_mib_queue (
            .clk(clk),
            .rst_n(rst_n),
            .ev_valid({
              ev_drop && ev_drop_reason == ICN_RSN_RUNT,
              ev_drop && ev_drop_reason == ICN_RSN_RX_ERROR,
              ev_drop && ev_drop_reason == ICN_RSN_RX_TIMEOUT,
              ev_drop && ev_drop_reason == ICN_RSN_JABBER,
              ev_drop && ev_drop_reason == ICN_RSN_RX_RESET,
              ev_drop && ev_drop_reason == ICN_RSN_REASSEMBLY,
              ev_ass_ok,
              ev_ass_error,
              ev_smd_error,
              ev_frag_rx
            }),
            .ev_counter(KIND_COUNTERS),
            .ev_octets({(16 * KINDS) {1'b0}}),
            .mib_valid(head_valid[p]),
            .mib_ready(head_take[p]),
            .mib_counter(head_counter[6*p+:6]),
            .mib_octets(head_octets),
            .ev_lost(ev_lost)
        );

        assign head_amount[CNT_W*p+:CNT_W] = head_octets[CNT_W-1:0];

      end else begin : g_absent
        assign prx_valid[p]                = 1'b0;
        assign prx_data[8*p+:8]            = 8'd0;
        assign prx_first[p]                = 1'b0;
        assign prx_end[p]                  = 1'b0;
        assign prx_status[5*p+:5]          = 5'd0;
        assign head_valid[p]               = 1'b0;
        assign head_counter[6*p+:6]        = 6'd0;
        assign head_amount[CNT_W*p+:CNT_W] = {CNT_W{1'b0}};

        /* verilator lint_off UNUSEDSIGNAL */
        wire absent_inputs = &{frag_sof[p], frag_cont[p], frag_fcnt[2*p+:2], frag_ccnt[2*p+:2],
                               frag_valid[p], frag_data[8*p+:8], frag_end[p], frag_final[p],
                               frag_status[5*p+:5], head_take[p]};
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

  // Event arbiter. The output register loads only while empty, which keeps the MIB's ready
  // out of the arbiter path at the cost of one event every two cycles.
  reg                   out_valid_q;
  reg  [PORT_IDX_W-1:0] out_port_q;
  reg  [           5:0] out_counter_q;
  reg  [     CNT_W-1:0] out_amount_q;

  wire [ NUM_PORTS-1:0] arb_grant;
  wire [PORT_IDX_W-1:0] arb_grant_idx;
  wire                  arb_grant_valid;

  icn_arb_rr #(
      .N    (NUM_PORTS),
      .IDX_W(PORT_IDX_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (head_valid),
      .advance    (!out_valid_q),
      .grant      (arb_grant),
      .grant_idx  (arb_grant_idx),
      .grant_valid(arb_grant_valid)
  );

  assign head_take = out_valid_q ? {NUM_PORTS{1'b0}} : arb_grant;

  // counter and amount of the granted head
  reg     [      5:0] arb_counter;
  reg     [CNT_W-1:0] arb_amount;
  integer             mux_index;
  always @(*) begin
    arb_counter = 6'd0;
    arb_amount  = {CNT_W{1'b0}};
    for (mux_index = 0; mux_index < NUM_PORTS; mux_index = mux_index + 1) begin
      arb_counter = arb_counter | (head_counter[6*mux_index+:6] & {6{arb_grant[mux_index]}});
      arb_amount = arb_amount |
          (head_amount[CNT_W*mux_index+:CNT_W] & {CNT_W{arb_grant[mux_index]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_port_q    <= {PORT_IDX_W{1'b0}};
      out_counter_q <= 6'd0;
      out_amount_q  <= {CNT_W{1'b0}};
    end else if (!out_valid_q) begin
      out_valid_q   <= arb_grant_valid;
      out_port_q    <= arb_grant_idx;
      out_counter_q <= arb_counter;
      out_amount_q  <= arb_amount;
    end else if (mib_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign mib_valid   = out_valid_q;
  assign mib_port    = out_port_q;
  assign mib_counter = out_counter_q;
  assign mib_octets  = {{(16 - CNT_W) {1'b0}}, out_amount_q};

endmodule
