// Entry of operations into the Qci pipeline. A free-running slot counter splits time into
// rounds of four cycles: a frame is taken in slot 1, compared and matched in slots 2 and 3, and
// enters the pipeline in slot 0; register operations enter in slot 1, and the reset walk and
// the meter refresh sweep in slot 3. Because the pipeline reads a meter six cycles before it
// writes it, an operation on meter m waits while another operation of m is in M0 to M4, and a
// frame or register operation on m also stays out of the round in which slot 3 refreshes m.
// The refresh itself therefore never waits.

module icn_qci_issue #(
    parameter METERS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire frames_on,

    // frames from the frame-end pipeline
    input  wire        qc_valid,
    output wire        qc_ready,
    input  wire        qc_stream,
    input  wire [ 6:0] qc_handle,
    input  wire [ 2:0] qc_pcp,
    input  wire        qc_dei,
    input  wire [10:0] qc_len,
    input  wire [ 3:0] qc_port,
    input  wire        qc_trap,

    // match unit
    output wire        cmp_skip,
    output wire        cmp_stream,
    output wire [ 6:0] cmp_handle,
    output wire [ 2:0] cmp_pcp,
    output wire        tree_load,
    input  wire        mt_hit,
    input  wire [ 6:0] mt_filter,
    input  wire [22:0] mt_ctrl,

    // register operations
    input  wire        sw_valid,
    output wire        sw_ready,
    input  wire [ 2:0] sw_kind,
    input  wire [ 6:0] sw_index,
    input  wire [ 2:0] sw_field,
    input  wire [31:0] sw_wdata,

    // meter operations in M0 to M4, before the edge
    input wire [   4:0] busy_valid,
    input wire [5*6-1:0] busy_meter,

    // operation entering M0
    output wire        op_valid,
    output wire [ 2:0] op_kind,
    output wire        op_meter_use,
    output wire [ 5:0] op_meter,
    output wire        op_hit,
    output wire [ 6:0] op_filter,
    output wire [22:0] op_ctrl,
    output wire        op_dei,
    output wire [10:0] op_len,
    output wire [ 3:0] op_port,
    output wire [ 6:0] op_index,
    output wire [ 2:0] op_field,
    output wire [31:0] op_wdata,

    output wire       walk_done,
    output wire [1:0] slot,
    output wire [5:0] sweep_meter
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_qci_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAST_METER = METERS - 1;
  localparam [6:0] METER_LIMIT = METERS[6:0];

  reg  [ 1:0] iss_slot_q;
  reg         iss_walk_q;
  reg  [ 5:0] iss_walk_meter_q;
  reg  [ 5:0] iss_sweep_q;

  // Frame intake and match stages
  reg         iss_f0_valid_q;
  reg         iss_f0_skip_q;
  reg         iss_f0_stream_q;
  reg  [ 6:0] iss_f0_handle_q;
  reg  [ 2:0] iss_f0_pcp_q;
  reg         iss_f0_dei_q;
  reg  [10:0] iss_f0_len_q;
  reg  [ 3:0] iss_f0_port_q;
  reg         iss_f1_valid_q;
  reg         iss_f1_dei_q;
  reg  [10:0] iss_f1_len_q;
  reg  [ 3:0] iss_f1_port_q;
  reg         iss_f2_valid_q;
  reg         iss_f2_dei_q;
  reg  [10:0] iss_f2_len_q;
  reg  [ 3:0] iss_f2_port_q;

  wire        iss_take = qc_valid && qc_ready;
  wire        iss_frame_go;

  assign qc_ready = frames_on && (iss_slot_q == ICN_QCI_TAKE_SLOT) && !iss_f2_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_f0_valid_q  <= 1'b0;
      iss_f0_skip_q   <= 1'b0;
      iss_f0_stream_q <= 1'b0;
      iss_f0_handle_q <= 7'd0;
      iss_f0_pcp_q    <= 3'd0;
      iss_f0_dei_q    <= 1'b0;
      iss_f0_len_q    <= 11'd0;
      iss_f0_port_q   <= 4'd0;
      iss_f1_valid_q  <= 1'b0;
      iss_f1_dei_q    <= 1'b0;
      iss_f1_len_q    <= 11'd0;
      iss_f1_port_q   <= 4'd0;
      iss_f2_valid_q  <= 1'b0;
      iss_f2_dei_q    <= 1'b0;
      iss_f2_len_q    <= 11'd0;
      iss_f2_port_q   <= 4'd0;
    end else begin
      iss_f0_valid_q <= iss_take;
      if (iss_take) begin
        iss_f0_skip_q   <= qc_trap || (qc_port == ICN_HOST_PORT[3:0]);
        iss_f0_stream_q <= qc_stream;
        iss_f0_handle_q <= qc_handle;
        iss_f0_pcp_q    <= qc_pcp;
        iss_f0_dei_q    <= qc_dei;
        iss_f0_len_q    <= qc_len;
        iss_f0_port_q   <= qc_port;
      end

      iss_f1_valid_q <= iss_f0_valid_q;
      iss_f1_dei_q   <= iss_f0_dei_q;
      iss_f1_len_q   <= iss_f0_len_q;
      iss_f1_port_q  <= iss_f0_port_q;

      // intake waits while a frame sits here, so a new one never arrives behind it
      if (iss_f1_valid_q) begin
        iss_f2_valid_q <= 1'b1;
        iss_f2_dei_q   <= iss_f1_dei_q;
        iss_f2_len_q   <= iss_f1_len_q;
        iss_f2_port_q  <= iss_f1_port_q;
      end else if (iss_frame_go) begin
        iss_f2_valid_q <= 1'b0;
      end
    end
  end

  assign cmp_skip   = iss_f0_skip_q;
  assign cmp_stream = iss_f0_stream_q;
  assign cmp_handle = iss_f0_handle_q;
  assign cmp_pcp    = iss_f0_pcp_q;
  assign tree_load  = iss_f1_valid_q;

  // Interlock on M0 to M4 as they stand, and the refresh reservation of this round
  function automatic meter_busy;
    input [5:0] meter;
    input [4:0] valid;
    input [29:0] meters;
    integer s;
    begin
      meter_busy = 1'b0;
      for (s = 0; s < 5; s = s + 1) begin
        if (valid[s] && (meters[6*s+:6] == meter)) meter_busy = 1'b1;
      end
    end
  endfunction

  wire [5:0] iss_frame_meter = mt_ctrl[ICN_QCI_FC_METER_LSB+:6];
  wire       iss_frame_use = mt_hit && mt_ctrl[ICN_QCI_FC_MEN_BIT];
  wire       iss_sw_use = (sw_kind == ICN_QCI_OP_MREAD) || (sw_kind == ICN_QCI_OP_MWRITE);
  wire [5:0] iss_sw_meter = sw_index[5:0];

  // A waiting register operation goes ahead of frames of its meter, which could otherwise
  // take every round in which the meter is free
  wire       iss_frame_block = iss_frame_use &&
      (meter_busy(iss_frame_meter, busy_valid, busy_meter) ||
       (!iss_walk_q && (iss_frame_meter == iss_sweep_q)) ||
       (sw_valid && iss_sw_use && (iss_sw_meter == iss_frame_meter)));
  wire       iss_sw_block = iss_sw_use &&
      (meter_busy(iss_sw_meter, busy_valid, busy_meter) ||
       (!iss_walk_q && (iss_sw_meter == iss_sweep_q)));

  assign iss_frame_go = iss_f2_valid_q && (iss_slot_q == ICN_QCI_FRAME_SLOT) && !iss_frame_block;
  wire iss_sw_go = sw_valid && (iss_slot_q == ICN_QCI_SW_SLOT) && !iss_sw_block && !iss_walk_q;
  wire iss_bg_go = iss_slot_q == ICN_QCI_BG_SLOT;

  // The sweep keeps its 64 steps at every size, because the meter rates are given per
  // 640 ns, and a step with no meter issues nothing.
  wire iss_bg_op = iss_bg_go && (iss_walk_q || ({1'b0, iss_sweep_q} < METER_LIMIT));

  assign sw_ready = iss_sw_go;

  // Slot counter, walk and sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_slot_q       <= 2'd0;
      iss_walk_q       <= 1'b1;
      iss_walk_meter_q <= 6'd0;
      iss_sweep_q      <= 6'd0;
    end else begin
      iss_slot_q <= iss_slot_q + 2'd1;
      if (iss_bg_go) begin
        if (iss_walk_q) begin
          iss_walk_meter_q <= iss_walk_meter_q + 6'd1;
          if (iss_walk_meter_q == LAST_METER[5:0]) iss_walk_q <= 1'b0;
        end else begin
          iss_sweep_q <= iss_sweep_q + 6'd1;
        end
      end
    end
  end

  // Operation mux
  reg [ 2:0] iss_kind;
  reg        iss_use;
  reg [ 5:0] iss_meter;
  reg [ 6:0] iss_index;

  always @(*) begin
    iss_kind  = ICN_QCI_OP_FRAME;
    iss_use   = iss_frame_use;
    iss_meter = iss_frame_meter;
    iss_index = sw_index;
    if (iss_bg_go) begin
      iss_kind  = iss_walk_q ? ICN_QCI_OP_INIT : ICN_QCI_OP_REFRESH;
      iss_use   = 1'b1;
      iss_meter = iss_walk_q ? iss_walk_meter_q : iss_sweep_q;
    end else if (iss_sw_go) begin
      iss_kind  = sw_kind;
      iss_use   = iss_sw_use;
      iss_meter = iss_sw_meter;
    end
  end

  assign op_valid     = iss_frame_go || iss_sw_go || iss_bg_op;
  assign op_kind      = iss_kind;
  assign op_meter_use = iss_use;
  assign op_meter     = iss_meter;
  assign op_hit       = mt_hit;
  assign op_filter    = mt_filter;
  assign op_ctrl      = mt_ctrl;
  assign op_dei       = iss_f2_dei_q;
  assign op_len       = iss_f2_len_q;
  assign op_port      = iss_f2_port_q;
  assign op_index     = iss_index;
  assign op_field     = sw_field;
  assign op_wdata     = sw_wdata;

  assign walk_done    = !iss_walk_q;
  assign slot         = iss_slot_q;
  assign sweep_meter  = iss_sweep_q;

endmodule
