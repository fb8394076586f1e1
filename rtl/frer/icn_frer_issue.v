// Entry of operations into the FRER pipeline. Cycles run in slots of four: a frame may enter
// in slot 0 and a background operation (init walk, tick sweep, register access) in slot 3,
// three cycles later. An operation enters only while no operation of its function is in stage
// 0 or 1, checked on the stages before the edge, because stage 2 writes its word at the end of
// its cycle and a later operation reads it in stage 0. The tick sweep visits every function
// once per tick; a register access and the sweep take turns when both wait.

module icn_frer_issue #(
    parameter FUNCS = 128
) (
    input wire clk,
    input wire rst_n,

    input wire tick_1ms,
    input wire frames_on,

    // frames from the frame-end pipeline
    input  wire        fr_valid,
    output wire        fr_ready,
    input  wire [ 6:0] fr_handle,
    input  wire        fr_rtag,
    input  wire [15:0] fr_seq,

    // register accesses
    input  wire        sw_valid,
    output wire        sw_ready,
    input  wire [ 2:0] sw_kind,
    input  wire [ 6:0] sw_fn,
    input  wire [ 2:0] sw_reg,
    input  wire [31:0] sw_wdata,

    // pipeline stages before the edge
    input wire       hold,
    input wire       s0_valid,
    input wire [6:0] s0_fn,
    input wire       s1_valid,
    input wire [6:0] s1_fn,

    // operation entering stage 0
    output wire        op_valid,
    output wire [ 2:0] op_kind,
    output wire [ 6:0] op_fn,
    output wire        op_rtag,
    output wire [15:0] op_seq,
    output wire [ 2:0] op_reg,
    output wire [31:0] op_wdata,

    output wire walk_done
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_frer_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAST_INDEX = FUNCS - 1;
  localparam [6:0] LAST_FN = LAST_INDEX[6:0];

  reg  [1:0] iss_slot_q;
  reg        iss_walk_q;
  reg  [6:0] iss_walk_fn_q;
  reg        iss_sweep_q;
  reg  [6:0] iss_sweep_fn_q;
  reg        iss_tick_pend_q;
  reg        iss_sw_last_q;

  // Interlock on the stages as they stand
  wire       iss_busy_frame = (s0_valid && (s0_fn == fr_handle)) || (s1_valid && (s1_fn == fr_handle));
  wire       iss_busy_sw = (s0_valid && (s0_fn == sw_fn)) || (s1_valid && (s1_fn == sw_fn));
  wire       iss_busy_sweep = (s0_valid && (s0_fn == iss_sweep_fn_q)) ||
      (s1_valid && (s1_fn == iss_sweep_fn_q));

  wire       iss_frame_slot = (iss_slot_q == ICN_FRER_FRAME_SLOT) && !hold;
  wire       iss_bg_slot = (iss_slot_q == ICN_FRER_BG_SLOT) && !hold;

  // Background choice
  wire       iss_sw_ok = sw_valid && !iss_busy_sw && !iss_walk_q;
  wire       iss_sweep_ok = iss_sweep_q && !iss_busy_sweep && !iss_walk_q;
  wire       iss_take_walk = iss_bg_slot && iss_walk_q;
  wire       iss_take_sw = iss_bg_slot && iss_sw_ok && (!iss_sweep_ok || !iss_sw_last_q);
  wire       iss_take_sweep = iss_bg_slot && iss_sweep_ok && !iss_take_sw;
  wire       iss_take_frame = iss_frame_slot && fr_valid && !iss_busy_frame && frames_on;

  assign fr_ready = iss_frame_slot && !iss_busy_frame && frames_on;
  assign sw_ready = iss_take_sw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_slot_q      <= 2'd0;
      iss_walk_q      <= 1'b1;
      iss_walk_fn_q   <= 7'd0;
      iss_sweep_q     <= 1'b0;
      iss_sweep_fn_q  <= 7'd0;
      iss_tick_pend_q <= 1'b0;
      iss_sw_last_q   <= 1'b0;
    end else begin
      iss_slot_q <= iss_slot_q + 2'd1;

      if (iss_take_walk) begin
        iss_walk_fn_q <= iss_walk_fn_q + 7'd1;
        if (iss_walk_fn_q == LAST_FN) iss_walk_q <= 1'b0;
      end

      // A tick during a sweep waits for it to end
      if (tick_1ms) iss_tick_pend_q <= 1'b1;
      if (iss_take_sweep) begin
        iss_sweep_fn_q <= iss_sweep_fn_q + 7'd1;
        if (iss_sweep_fn_q == LAST_FN) iss_sweep_q <= 1'b0;
      end else if (!iss_sweep_q && iss_tick_pend_q && !iss_walk_q) begin
        iss_sweep_q     <= 1'b1;
        iss_sweep_fn_q  <= 7'd0;
        iss_tick_pend_q <= tick_1ms;
      end

      if (iss_take_sw) iss_sw_last_q <= 1'b1;
      else if (iss_take_sweep) iss_sw_last_q <= 1'b0;
    end
  end

  // Operation mux
  reg [ 2:0] iss_kind;
  reg [ 6:0] iss_fn;
  reg [ 2:0] iss_reg;
  reg [31:0] iss_wdata;

  always @(*) begin
    iss_kind  = ICN_FRER_OP_FRAME;
    iss_fn    = fr_handle;
    iss_reg   = 3'd0;
    iss_wdata = 32'd0;
    if (iss_take_walk) begin
      iss_kind = ICN_FRER_OP_INIT;
      iss_fn   = iss_walk_fn_q;
    end else if (iss_take_sw) begin
      iss_kind  = sw_kind;
      iss_fn    = sw_fn;
      iss_reg   = sw_reg;
      iss_wdata = sw_wdata;
    end else if (iss_take_sweep) begin
      iss_kind = ICN_FRER_OP_TICK;
      iss_fn   = iss_sweep_fn_q;
    end
  end

  assign op_valid  = iss_take_frame || iss_take_walk || iss_take_sw || iss_take_sweep;
  assign op_kind   = iss_kind;
  assign op_fn     = iss_fn;
  assign op_rtag   = fr_rtag;
  assign op_seq    = fr_seq;
  assign op_reg    = iss_reg;
  assign op_wdata  = iss_wdata;
  assign walk_done = !iss_walk_q;

endmodule
