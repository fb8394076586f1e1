// Spur transmit watchdog. It cuts transmit off when the FIFO holds data that the line does not
// take for cfg_tx_stall cycles, or a transmission runs past cfg_tx_max_bytes bytes. After a
// cut it flushes the FIFO through its reset handshake and holds the line half in reset
// meanwhile, so nothing of the old frame is sent when a stopped clock comes back.

module icn_spur_tx_guard #(
    parameter PTR_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // transmit FIFO write half and codec
    input wire           fifo_in_reset,
    input wire [PTR_W:0] fifo_level,
    input wire           fifo_wr_en,
    input wire           tx_busy,
    input wire           line_byte,

    // configuration
    input wire [15:0] cfg_tx_stall,
    input wire [15:0] cfg_tx_max_bytes,
    input wire        cfg_tx_reenable,

    // control and state
    output wire fifo_flush,
    output reg  line_kill,
    output reg  tx_cut,
    output wire wd_busy,
    output wire ev_cutoff,
    output wire ev_reenable
);

  localparam [15:0] COUNT_MAX = 16'hFFFF;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_FLUSH = 3'd2;
  localparam [2:0] ST_WAIT_IN = 3'd3;
  localparam [2:0] ST_WAIT_OUT = 3'd4;

  reg  [      2:0] wd_state_q;
  reg  [  PTR_W:0] wd_level_q;
  reg              wd_wrote_q;
  reg  [     15:0] wd_stall_q;
  reg              wd_stall_over_q;
  reg  [     15:0] wd_bytes_q;
  reg              wd_bytes_over_q;

  // Stall: the level drops below what it was plus our own write only when the line reads
  wire [PTR_W+1:0] wd_expect = {1'b0, wd_level_q} + {{(PTR_W + 1) {1'b0}}, wd_wrote_q};
  wire             wd_drained = ({1'b0, fifo_level} < wd_expect);
  wire             wd_empty = (fifo_level == {(PTR_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_level_q      <= {(PTR_W + 1) {1'b0}};
      wd_wrote_q      <= 1'b0;
      wd_stall_q      <= 16'd0;
      wd_stall_over_q <= 1'b0;
    end else begin
      wd_level_q <= fifo_level;
      wd_wrote_q <= fifo_wr_en;
      if (fifo_in_reset || wd_empty || wd_drained) wd_stall_q <= 16'd0;
      else if (wd_stall_q != COUNT_MAX) wd_stall_q <= wd_stall_q + 16'd1;
      wd_stall_over_q <= !fifo_in_reset && !wd_empty && (wd_stall_q >= cfg_tx_stall);
    end
  end

  // Bytes of one transmission, preamble included
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_bytes_q      <= 16'd0;
      wd_bytes_over_q <= 1'b0;
    end else begin
      if (!tx_busy) wd_bytes_q <= 16'd0;
      else if (line_byte && wd_bytes_q != COUNT_MAX) wd_bytes_q <= wd_bytes_q + 16'd1;
      wd_bytes_over_q <= tx_busy && (wd_bytes_q > cfg_tx_max_bytes);
    end
  end

  wire wd_trigger = (wd_state_q == ST_IDLE) && !tx_cut && !fifo_in_reset &&
      (wd_stall_over_q || wd_bytes_over_q);

  assign ev_cutoff   = wd_trigger;
  assign ev_reenable = cfg_tx_reenable && tx_cut;
  assign fifo_flush  = (wd_state_q == ST_FLUSH);
  assign wd_busy     = (wd_state_q != ST_IDLE);

  // A byte-limit cut first lets the codec's tx_er entry drain to the line. A stall cut
  // flushes at once because the line is not reading.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_state_q <= ST_IDLE;
      tx_cut     <= 1'b0;
    end else begin
      if (wd_trigger) tx_cut <= 1'b1;
      else if (ev_reenable) tx_cut <= 1'b0;

      case (wd_state_q)
        ST_IDLE: begin
          if (wd_trigger) wd_state_q <= wd_stall_over_q ? ST_FLUSH : ST_DRAIN;
        end
        ST_DRAIN: begin
          if (wd_empty || wd_stall_over_q) wd_state_q <= ST_FLUSH;
        end
        ST_FLUSH: begin
          wd_state_q <= ST_WAIT_IN;
        end
        ST_WAIT_IN: begin
          if (fifo_in_reset) wd_state_q <= ST_WAIT_OUT;
        end
        default: begin
          if (!fifo_in_reset) wd_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // line half reset: core reset, init walk and flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_kill <= 1'b1;
    else
      line_kill <= !init_done || (wd_state_q == ST_FLUSH) || (wd_state_q == ST_WAIT_IN) ||
        (wd_state_q == ST_WAIT_OUT && fifo_in_reset);
  end

endmodule
