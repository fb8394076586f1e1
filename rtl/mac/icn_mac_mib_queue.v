// Counter events of one port. Each source holds one pending event, and the lowest pending
// source moves into a four-entry queue in front of the event port.

module icn_mac_mib_queue #(
    parameter NUM_SRC = 7
) (
    input wire clk,
    input wire rst_n,

    // sources
    input  wire [   NUM_SRC-1:0] ev_valid,
    input  wire [ 6*NUM_SRC-1:0] ev_counter,
    input  wire [16*NUM_SRC-1:0] ev_octets,

    // event port
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets,

    // an event arrived while its source still held one
    output wire ev_lost
);

  localparam EV_W = 6 + 16;

  reg [   NUM_SRC-1:0] mq_pending_q;
  reg [ 6*NUM_SRC-1:0] mq_counter_q;
  reg [16*NUM_SRC-1:0] mq_octets_q;

  // lowest pending source
  reg [NUM_SRC-1:0] mq_pick;
  reg [   EV_W-1:0] mq_pick_event;
  integer pick_index;

  always @(*) begin
    mq_pick       = {NUM_SRC{1'b0}};
    mq_pick_event = {EV_W{1'b0}};
    for (pick_index = NUM_SRC - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (mq_pending_q[pick_index]) begin
        mq_pick             = {NUM_SRC{1'b0}};
        mq_pick[pick_index] = 1'b1;
        mq_pick_event       = {mq_counter_q[6*pick_index+:6], mq_octets_q[16*pick_index+:16]};
      end
    end
  end

  wire mq_push_ready;
  wire mq_push = |mq_pending_q;
  wire [NUM_SRC-1:0] mq_moved = mq_push_ready ? mq_pick : {NUM_SRC{1'b0}};

  assign ev_lost = |(ev_valid & mq_pending_q & ~mq_moved);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mq_pending_q <= {NUM_SRC{1'b0}};
    else mq_pending_q <= (mq_pending_q & ~mq_moved) | ev_valid;
  end

  // One process per source: a loop index in a clocked process with an asynchronous reset
  // becomes a flop without a reset value in Yosys.
  genvar src;
  generate
    for (src = 0; src < NUM_SRC; src = src + 1) begin : g_src
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mq_counter_q[6*src+:6]  <= 6'd0;
          mq_octets_q[16*src+:16] <= 16'd0;
        end else if (ev_valid[src]) begin
          mq_counter_q[6*src+:6]  <= ev_counter[6*src+:6];
          mq_octets_q[16*src+:16] <= ev_octets[16*src+:16];
        end
      end
    end
  endgenerate

  wire [EV_W-1:0] mq_out_event;
  /* verilator lint_off UNUSEDSIGNAL */
  // room is taken from wr_ready
  wire [     2:0] mq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_sync_fifo #(
      .WIDTH(EV_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mq_push),
      .wr_ready(mq_push_ready),
      .wr_data (mq_pick_event),
      .rd_valid(mib_valid),
      .rd_ready(mib_ready),
      .rd_data (mq_out_event),
      .count   (mq_count)
  );

  assign mib_counter = mq_out_event[EV_W-1:16];
  assign mib_octets  = mq_out_event[15:0];

endmodule
