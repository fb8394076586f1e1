// Counter events of one port. Most sources are merged: each keeps a saturating count of its
// events, and a round-robin pick sends the whole count as one event whose octet field holds the
// amount. A source in SINGLE_SRC (a frame count with its octets) holds one event at a time and
// goes ahead of the merged ones. The picked event waits in one output register for the MIB.

module icn_mac_mib_queue #(
    parameter               NUM_SRC    = 7,
    parameter [NUM_SRC-1:0] SINGLE_SRC = {NUM_SRC{1'b0}},
    parameter               CNT_W      = 8
) (
    input wire clk,
    input wire rst_n,

    // sources; a merged source keeps one counter number
    input wire [   NUM_SRC-1:0] ev_valid,
    input wire [ 6*NUM_SRC-1:0] ev_counter,
    input wire [16*NUM_SRC-1:0] ev_octets,

    // event port
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets,

    // an event arrived while its single slot was held or its count was full
    output wire ev_lost
);

  localparam SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_FULL = {CNT_W{1'b1}};

  reg                         out_valid_q;
  reg     [              5:0] out_counter_q;
  reg     [             15:0] out_octets_q;
  wire                        mq_load = !out_valid_q;

  // Single slots
  wire    [      NUM_SRC-1:0] mq_single_q;
  wire    [    6*NUM_SRC-1:0] mq_counter_q;
  wire    [   16*NUM_SRC-1:0] mq_octets_q;

  // Merged counts
  wire    [CNT_W*NUM_SRC-1:0] mq_count_q;
  wire    [      NUM_SRC-1:0] mq_nonzero_q;
  wire    [      NUM_SRC-1:0] mq_full;

  // lowest held single slot
  reg     [      NUM_SRC-1:0] mq_single_pick;
  reg     [              5:0] mq_single_counter;
  reg     [             15:0] mq_single_octets;
  integer                     single_index;

  always @(*) begin
    mq_single_pick    = {NUM_SRC{1'b0}};
    mq_single_counter = 6'd0;
    mq_single_octets  = 16'd0;
    for (single_index = NUM_SRC - 1; single_index >= 0; single_index = single_index - 1) begin
      if (mq_single_q[single_index]) begin
        mq_single_pick               = {NUM_SRC{1'b0}};
        mq_single_pick[single_index] = 1'b1;
        mq_single_counter            = mq_counter_q[6*single_index+:6];
        mq_single_octets             = mq_octets_q[16*single_index+:16];
      end
    end
  end

  wire               mq_single_any = |mq_single_q;

  // Merged pick, round robin
  wire [NUM_SRC-1:0] mq_merged_pick;
  wire [  SRC_W-1:0] mq_merged_idx;
  wire               mq_merged_any;

  icn_arb_rr #(
      .N    (NUM_SRC),
      .IDX_W(SRC_W)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (mq_nonzero_q),
      .advance    (mq_load && !mq_single_any),
      .grant      (mq_merged_pick),
      .grant_idx  (mq_merged_idx),
      .grant_valid(mq_merged_any)
  );

  reg     [      5:0] mq_merged_counter;
  reg     [CNT_W-1:0] mq_merged_amount;
  integer             merged_index;

  always @(*) begin
    mq_merged_counter = 6'd0;
    mq_merged_amount  = CNT_ZERO;
    for (merged_index = 0; merged_index < NUM_SRC; merged_index = merged_index + 1) begin
      mq_merged_counter = mq_merged_counter |
          (ev_counter[6*merged_index+:6] & {6{mq_merged_pick[merged_index]}});
      mq_merged_amount = mq_merged_amount |
          (mq_count_q[CNT_W*merged_index+:CNT_W] & {CNT_W{mq_merged_pick[merged_index]}});
    end
  end

  wire [NUM_SRC-1:0] mq_single_moved = mq_load ? mq_single_pick : {NUM_SRC{1'b0}};
  wire [NUM_SRC-1:0] mq_merged_moved = (mq_load && !mq_single_any) ? mq_merged_pick :
      {NUM_SRC{1'b0}};

  assign ev_lost = |(ev_valid & SINGLE_SRC & mq_single_q & ~mq_single_moved) ||
      |(ev_valid & ~SINGLE_SRC & mq_full & ~mq_merged_moved);

  // One process per source: a loop index in a clocked process with an asynchronous reset
  // becomes a flop without a reset value in Yosys.
  genvar src;
  generate
    for (src = 0; src < NUM_SRC; src = src + 1) begin : g_src
      if (SINGLE_SRC[src]) begin : g_single
        reg        held_q;
        reg [ 5:0] counter_q;
        reg [15:0] octets_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            held_q    <= 1'b0;
            counter_q <= 6'd0;
            octets_q  <= 16'd0;
          end else begin
            held_q <= (held_q && !mq_single_moved[src]) || ev_valid[src];
            if (ev_valid[src]) begin
              counter_q <= ev_counter[6*src+:6];
              octets_q  <= ev_octets[16*src+:16];
            end
          end
        end

        assign mq_single_q[src]             = held_q;
        assign mq_counter_q[6*src+:6]       = counter_q;
        assign mq_octets_q[16*src+:16]      = octets_q;
        assign mq_count_q[CNT_W*src+:CNT_W] = CNT_ZERO;
        assign mq_nonzero_q[src]            = 1'b0;
        assign mq_full[src]                 = 1'b0;

      end else begin : g_merged
        reg  [CNT_W-1:0] count_q;
        reg              nonzero_q;
        wire             full = (count_q == CNT_FULL);

        // a count moved out restarts from the event of the same cycle
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q   <= CNT_ZERO;
            nonzero_q <= 1'b0;
          end else if (mq_merged_moved[src]) begin
            count_q   <= ev_valid[src] ? CNT_ONE : CNT_ZERO;
            nonzero_q <= ev_valid[src];
          end else if (ev_valid[src] && !full) begin
            count_q   <= count_q + CNT_ONE;
            nonzero_q <= 1'b1;
          end
        end

        assign mq_single_q[src]             = 1'b0;
        assign mq_counter_q[6*src+:6]       = 6'd0;
        assign mq_octets_q[16*src+:16]      = 16'd0;
        assign mq_count_q[CNT_W*src+:CNT_W] = count_q;
        assign mq_nonzero_q[src]            = nonzero_q;
        assign mq_full[src]                 = full;

        /* verilator lint_off UNUSEDSIGNAL */
        // a merged event carries its amount instead
        wire [15:0] octets_unused = ev_octets[16*src+:16];
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_counter_q <= 6'd0;
      out_octets_q  <= 16'd0;
    end else if (mq_load) begin
      out_valid_q <= mq_single_any || mq_merged_any;
      if (mq_single_any) begin
        out_counter_q <= mq_single_counter;
        out_octets_q  <= mq_single_octets;
      end else begin
        out_counter_q <= mq_merged_counter;
        out_octets_q  <= {{(16 - CNT_W) {1'b0}}, mq_merged_amount};
      end
    end else if (mib_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign mib_valid   = out_valid_q;
  assign mib_counter = out_counter_q;
  assign mib_octets  = out_octets_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // the one-hot grant selects
  wire [SRC_W-1:0] mq_merged_idx_unused = mq_merged_idx;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
