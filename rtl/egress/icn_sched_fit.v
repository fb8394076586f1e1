// Fit check of one port.
// Each class's head frame needs its wire time, with room for an inserted VLAN tag and, on a port
// that inserts R-TAGs, an R-TAG, plus the start allowance before its gate closes. With preemption
// active an express frame may first wait for a preemptable mPacket to reach a cut, so express
// classes need the hold lead in place of the allowance. Hold rises ahead of every close of a
// preemptable class and cuts its frame in time, so such a class needs the hold lead plus the
// allowance whatever its length, to start before hold. Byte times are multiplied out
// with shifts and adds, 800 ns on a spur and 8 ns on a trunk. The host port has no wire, so every
// frame fits there.

module icn_sched_fit #(
    parameter PORT = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [8*11-1:0] q_head_len,
    input wire [     7:0] preempt_mask,
    input wire            mm_active,
    input wire [     1:0] add_frag_size,
    input wire            rtag_insert,

    // from the gate engine
    input wire [8*34-1:0] close_dist,
    // hold rises ahead of the close
    input wire [     7:0] close_hold,
    input wire [     7:0] never_close,

    output wire [21:0] hold_lead,
    output wire [ 7:0] fit_ok,
    output wire [ 7:0] short_ok
);

  `include "icn_params.vh"

  localparam IS_SPUR = (PORT < ICN_TRUNK_BASE);
  localparam IS_TRUNK = (PORT >= ICN_TRUNK_BASE) && (PORT < ICN_HOST_PORT);
  localparam [11:0] START_BYTES = IS_SPUR ? 12'd5 : 12'd50;
  // preamble, SFD and gap, and a tag that egress editing may insert
  localparam [11:0] FRAME_EXTRA = 12'd24;
  localparam [11:0] RTAG_BYTES = 12'd6;
  localparam [11:0] HOLD_BYTES = 12'd143;
  // the longest stored frame that, even with its tags added, holds a spur no longer than the
  // longest unsplittable fragment
  localparam [10:0] SPUR_SHORT_MAX = 11'd119;
  localparam [10:0] SPUR_SHORT_MAX_RTAG = 11'd113;
  localparam NW = 22;

  // byte times to nanoseconds
  function [NW-1:0] byte_ns;
    input [11:0] bytes;
    begin
      if (IS_SPUR)
        byte_ns = {1'b0, bytes, 9'd0} + {2'b00, bytes, 8'd0} + {5'd0, bytes, 5'd0};
      else if (IS_TRUNK) byte_ns = {7'd0, bytes, 3'd0};
      else byte_ns = {NW{1'b0}};
    end
  endfunction

  // Needs
  reg  [NW-1:0] fit_need_q      [0:7];
  reg  [NW-1:0] fit_lead_q;
  reg  [NW-1:0] fit_hold_need_q;
  wire [  11:0] fit_lead_bytes = HOLD_BYTES + {4'd0, add_frag_size, 6'd0} + START_BYTES;
  wire [  10:0] fit_short_max = rtag_insert ? SPUR_SHORT_MAX_RTAG : SPUR_SHORT_MAX;
  integer c1;
  integer c2;

  // The fixed part of the need depends on four mode bits only, so it is a small table in
  // nanoseconds added beside the length's shifted copies, and no byte count is summed ahead of
  // the multiply.
  function [NW-1:0] extra_ns;
    input rtag;
    input wait_cut;
    input [1:0] frag;
    begin
      extra_ns = byte_ns(FRAME_EXTRA + START_BYTES + (rtag ? RTAG_BYTES : 12'd0) +
                         (wait_cut ? HOLD_BYTES + {4'd0, frag, 6'd0} : 12'd0));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c1 = 0; c1 < 8; c1 = c1 + 1) fit_need_q[c1] <= {NW{1'b0}};
      fit_lead_q      <= {NW{1'b0}};
      fit_hold_need_q <= {NW{1'b0}};
    end else begin
      for (c1 = 0; c1 < 8; c1 = c1 + 1)
        fit_need_q[c1] <= byte_ns({1'b0, q_head_len[11*c1+:11]}) +
                          extra_ns(rtag_insert, mm_active && !preempt_mask[c1], add_frag_size);
      fit_lead_q      <= byte_ns(fit_lead_bytes);
      fit_hold_need_q <= byte_ns(fit_lead_bytes + START_BYTES);
    end
  end

  // Compare with the distance to the close
  reg  [     7:0] fit_ok_q;
  reg  [     7:0] fit_short_q;
  reg  [     7:0] fit_pass;
  reg  [     7:0] fit_short_pass;
  reg  [  NW-1:0] fit_want  [0:7];
  reg  [    33:0] fit_dist  [0:7];

  always @(*) begin
    for (c2 = 0; c2 < 8; c2 = c2 + 1) begin
      fit_dist[c2]  = close_dist[34*c2+:34];
      fit_want[c2]  = (close_hold[c2] && preempt_mask[c2] && mm_active) ? fit_hold_need_q :
                     fit_need_q[c2];
      fit_pass[c2]  = !(IS_SPUR || IS_TRUNK) || never_close[c2] ||
                     (!fit_dist[c2][33] && ((fit_dist[c2][32:NW] != {(33 - NW) {1'b0}}) ||
                                            (fit_dist[c2][NW-1:0] >= fit_want[c2])));
      fit_short_pass[c2] = !IS_SPUR || (q_head_len[11*c2+:11] <= fit_short_max);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_ok_q    <= 8'd0;
      fit_short_q <= 8'd0;
    end else begin
      fit_ok_q    <= fit_pass;
      fit_short_q <= fit_short_pass;
    end
  end

  assign hold_lead = fit_lead_q;
  assign fit_ok    = fit_ok_q;
  assign short_ok  = fit_short_q;

endmodule
