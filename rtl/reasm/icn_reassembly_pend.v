// Pending counter events of one port. Each kind of event has its own saturating count, so events
// that come in the same cycle never contend. A round-robin pick moves the whole count of one kind
// into the head slot, and the MIB adds it to the counter in one update, so repeated events of a
// kind cost one event-port slot however many they are.

module icn_reassembly_pend #(
    parameter CNT_W = 10
) (
    input wire clk,
    input wire rst_n,

    // events of the port's context
    input wire       ev_frag_rx,
    input wire       ev_smd_error,
    input wire       ev_ass_error,
    input wire       ev_ass_ok,
    input wire       ev_drop,
    input wire [4:0] ev_drop_reason,

    // head slot
    output reg              head_valid,
    output reg  [      5:0] head_counter,
    output reg  [CNT_W-1:0] head_amount,
    input  wire             head_take,

    // an event found its count full
    output wire overflow
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_drop_reasons.vh"
  `include "icn_mib_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KINDS = 10;
  localparam KIND_W = 4;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_FULL = {CNT_W{1'b1}};

  // Kinds
  localparam K_FRAG_RX = 0;
  localparam K_SMD_ERROR = 1;
  localparam K_ASS_ERROR = 2;
  localparam K_ASS_OK = 3;
  localparam K_DROP_REASSEMBLY = 4;
  localparam K_DROP_RX_RESET = 5;
  localparam K_DROP_JABBER = 6;
  localparam K_DROP_RX_TIMEOUT = 7;
  localparam K_DROP_RX_ERROR = 8;
  localparam K_DROP_RUNT = 9;

  // counter number of each kind
  function [5:0] kind_counter;
    input integer kind;
    begin
      case (kind)
        K_FRAG_RX:         kind_counter = ICN_MIB_MM_FRAG_RX;
        K_SMD_ERROR:       kind_counter = ICN_MIB_MM_SMD_ERROR;
        K_ASS_ERROR:       kind_counter = ICN_MIB_MM_ASS_ERROR;
        K_ASS_OK:          kind_counter = ICN_MIB_MM_ASS_OK;
        K_DROP_REASSEMBLY: kind_counter = ICN_MIB_DROP_BASE + ICN_RSN_REASSEMBLY;
        K_DROP_RX_RESET:   kind_counter = ICN_MIB_DROP_BASE + ICN_RSN_RX_RESET;
        K_DROP_JABBER:     kind_counter = ICN_MIB_DROP_BASE + ICN_RSN_JABBER;
        K_DROP_RX_TIMEOUT: kind_counter = ICN_MIB_DROP_BASE + ICN_RSN_RX_TIMEOUT;
        K_DROP_RX_ERROR:   kind_counter = ICN_MIB_DROP_BASE + ICN_RSN_RX_ERROR;
        default:           kind_counter = ICN_MIB_DROP_BASE + ICN_RSN_RUNT;
      endcase
    end
  endfunction

  // Event kinds of this cycle
  wire [KINDS-1:0] pnd_add;
  assign pnd_add[K_FRAG_RX]         = ev_frag_rx;
  assign pnd_add[K_SMD_ERROR]       = ev_smd_error;
  assign pnd_add[K_ASS_ERROR]       = ev_ass_error;
  assign pnd_add[K_ASS_OK]          = ev_ass_ok;
  assign pnd_add[K_DROP_REASSEMBLY] = ev_drop && ev_drop_reason == ICN_RSN_REASSEMBLY;
  assign pnd_add[K_DROP_RX_RESET]   = ev_drop && ev_drop_reason == ICN_RSN_RX_RESET;
  assign pnd_add[K_DROP_JABBER]     = ev_drop && ev_drop_reason == ICN_RSN_JABBER;
  assign pnd_add[K_DROP_RX_TIMEOUT] = ev_drop && ev_drop_reason == ICN_RSN_RX_TIMEOUT;
  assign pnd_add[K_DROP_RX_ERROR]   = ev_drop && ev_drop_reason == ICN_RSN_RX_ERROR;
  assign pnd_add[K_DROP_RUNT]       = ev_drop && ev_drop_reason == ICN_RSN_RUNT;

  // Counts, with a nonzero flag kept beside each so the pick starts from flops
  reg  [KINDS*CNT_W-1:0] pnd_count_q;
  reg  [      KINDS-1:0] pnd_nonzero_q;
  wire [      KINDS-1:0] pnd_full;

  // Kind pick, round robin
  wire [      KINDS-1:0] pnd_pick;
  wire [     KIND_W-1:0] pnd_pick_idx;
  wire                   pnd_pick_valid;
  wire                   pnd_refill = !head_valid && pnd_pick_valid;

  icn_arb_rr #(
      .N    (KINDS),
      .IDX_W(KIND_W)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pnd_nonzero_q),
      .advance    (!head_valid),
      .grant      (pnd_pick),
      .grant_idx  (pnd_pick_idx),
      .grant_valid(pnd_pick_valid)
  );

  reg     [      5:0] pnd_pick_counter;
  reg     [CNT_W-1:0] pnd_pick_amount;
  integer             pick_index;

  always @(*) begin
    pnd_pick_counter = 6'd0;
    pnd_pick_amount  = CNT_ZERO;
    for (pick_index = 0; pick_index < KINDS; pick_index = pick_index + 1) begin
      pnd_pick_counter = pnd_pick_counter | (kind_counter(pick_index) & {6{pnd_pick[pick_index]}});
      pnd_pick_amount = pnd_pick_amount |
          (pnd_count_q[CNT_W*pick_index+:CNT_W] & {CNT_W{pnd_pick[pick_index]}});
    end
  end

  wire [KINDS-1:0] pnd_sub = pnd_refill ? pnd_pick : {KINDS{1'b0}};

  assign overflow = |(pnd_add & pnd_full & ~pnd_sub);

  // One process per kind: a loop index in a clocked process with an asynchronous reset
  // becomes a flop without a reset value in Yosys.
  genvar kind;
  generate
    for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
      wire [CNT_W-1:0] count = pnd_count_q[CNT_W*kind+:CNT_W];

      assign pnd_full[kind] = (count == CNT_FULL);

      // A count moved to the head restarts from the event of the same cycle. A full count
      // keeps its value, and the lost event raises overflow.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pnd_count_q[CNT_W*kind+:CNT_W] <= CNT_ZERO;
          pnd_nonzero_q[kind]            <= 1'b0;
        end else if (pnd_sub[kind]) begin
          pnd_count_q[CNT_W*kind+:CNT_W] <= pnd_add[kind] ? CNT_ONE : CNT_ZERO;
          pnd_nonzero_q[kind]            <= pnd_add[kind];
        end else if (pnd_add[kind] && !pnd_full[kind]) begin
          pnd_count_q[CNT_W*kind+:CNT_W] <= count + CNT_ONE;
          pnd_nonzero_q[kind]            <= 1'b1;
        end
      end
    end
  endgenerate

  // Head slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_counter <= 6'd0;
      head_amount  <= CNT_ZERO;
    end else if (head_take) begin
      head_valid <= 1'b0;
    end else if (pnd_refill) begin
      head_valid   <= 1'b1;
      head_counter <= pnd_pick_counter;
      head_amount  <= pnd_pick_amount;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the one-hot grant selects
  wire [KIND_W-1:0] pnd_pick_idx_unused = pnd_pick_idx;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
