// MAC merge sublayer of one line port, between the two MACs' FCS generators and the line FIFOs.
// The transmit side interleaves express frames, preemptable fragments, verify and respond into
// mPackets and frames them in the codec, DATA_W bits per line clock. The receive side taps the
// codec's byte stream, hands SMD-S and SMD-C mPackets out as fragments and answers verifies.
// Express frames pass through unchanged, so with the sublayer disabled the port behaves as a
// plain MAC.

module icn_mac_merge #(
    parameter DATA_W    = 4,
    parameter PTR_W     = 3,
    parameter IN_FLIGHT = 4,
    parameter OPEN_LEAD = 0,
    parameter BYTE_CYCLES = 321
) (
    input wire clk,
    input wire rst_n,
    input wire port_down,

    // eMAC byte stream
    input  wire       e_valid,
    output wire       e_ready,
    input  wire [7:0] e_data,
    input  wire       e_last,
    input  wire       e_idle,
    input  wire       e_pending,

    // pMAC byte stream, and the frame length taken with the first byte at its intake
    input  wire        p_valid,
    output wire        p_ready,
    input  wire [ 7:0] p_data,
    input  wire        p_last,
    input  wire        p_idle,
    input  wire        p_len_load,
    input  wire [10:0] p_len,

    // transmit FIFO write half
    input  wire              fifo_in_reset,
    input  wire [   PTR_W:0] fifo_level,
    output wire              fifo_wr_en,
    output wire [DATA_W+1:0] fifo_wr_data,
    input  wire [ PTR_W-1:0] fifo_wr_index,
    input  wire              fifo_vis_valid,
    input  wire [ PTR_W-1:0] fifo_vis_index,
    input  wire              underrun,

    // watchdog
    output wire tx_busy,
    output wire line_byte,

    // receive codec stream
    input wire       rx_allow,
    input wire       rx_in_reset,
    input wire       rx_sof,
    input wire [7:0] rx_smd,
    input wire       rx_valid,
    input wire [7:0] rx_data,
    input wire       rx_err,
    input wire       rx_end,
    input wire [4:0] rx_reason,

    // fragment stream
    output wire       frag_sof,
    output wire       frag_cont,
    output wire [1:0] frag_fcnt,
    output wire [1:0] frag_ccnt,
    output wire       frag_valid,
    output wire [7:0] frag_data,
    output wire       frag_end,
    output wire       frag_final,
    output wire [4:0] frag_status,

    // configuration
    input wire       cfg_mm_enable,
    input wire       cfg_mm_disable_verify,
    input wire [1:0] cfg_mm_add_frag_size,
    input wire [6:0] cfg_mm_verify_time,
    input wire [3:0] cfg_mm_verify_limit,
    input wire       hold,
    input wire       tick_1ms,

    // status, the open conditions before the port's own registers
    output wire       tx_open,
    output wire       ptx_open,
    output wire       tx_active,
    output wire       tx_pre,
    output wire       tx_pmac,
    output wire [2:0] mm_status,
    output wire       mm_active,
    output wire       mm_verifying,
    output wire       mm_hold,

    // events
    output wire        ev_tx_frame,
    output wire [15:0] ev_tx_octets,
    output wire        ev_tx_underrun,
    output wire        ev_e_down,
    output wire        ev_p_down,
    output wire        ev_frag_tx,
    output reg         ev_hold,
    output wire        ev_verify_fail,
    output wire        ev_smd_error,
    output wire        ev_rx_disabled
);

  localparam [1:0] RESPOND_MAX = 2'd3;

  // The scheduler shows an offer on the express path three cycles after tx_open rises (port
  // register, pick, our register of e_pending), so a preemptable mPacket waits this long after
  // the path opens before it may start.
  localparam [3:0] EXPRESS_SETTLE = 4'd8;

  // cycles a verify or respond keeps the express path closed before it may start
  localparam [1:0] VR_SETTLE = 2'd2;

  // Hold and length registers
  reg        mm_hold_q;
  reg [10:0] mm_p_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_hold_q  <= 1'b0;
      ev_hold    <= 1'b0;
      mm_p_len_q <= 11'd0;
    end else begin
      mm_hold_q <= hold;
      ev_hold   <= hold && !mm_hold_q;
      if (p_len_load) mm_p_len_q <= p_len;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Verify and respond

  wire verify_req;
  wire verify_start;
  wire respond_start;
  wire rx_verify;
  wire rx_respond;

  icn_mac_merge_verify u_verify (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_enable        (cfg_mm_enable),
      .cfg_disable_verify(cfg_mm_disable_verify),
      .cfg_verify_time   (cfg_mm_verify_time),
      .cfg_verify_limit  (cfg_mm_verify_limit),
      .tick_1ms          (tick_1ms),
      .link_up           (!port_down),
      .verify_req        (verify_req),
      .verify_start      (verify_start),
      .rx_respond        (rx_respond),
      .status            (mm_status),
      .active            (mm_active),
      .verifying         (mm_verifying),
      .ev_fail           (ev_verify_fail)
  );

  // Responds owed, one for each good verify received
  reg [1:0] mm_respond_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mm_respond_q <= 2'd0;
    else if (!cfg_mm_enable) mm_respond_q <= 2'd0;
    else if (rx_verify && !respond_start) begin
      if (mm_respond_q != RESPOND_MAX) mm_respond_q <= mm_respond_q + 2'd1;
    end else if (respond_start && !rx_verify) begin
      mm_respond_q <= mm_respond_q - 2'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Transmit

  wire        pkt_valid;
  wire        pkt_ready;
  wire [ 7:0] pkt_smd;
  wire        pkt_short_pre;
  wire        cdc_in_ready;
  wire        cdc_in_valid;
  wire [ 7:0] cdc_in_data;
  wire        cdc_in_last;
  wire        cdc_gap_open;
  wire        cdc_ev_frame;
  wire [15:0] cdc_ev_octets;
  wire        cdc_ev_underrun;
  wire        cdc_ev_down;
  wire        e_draining;
  wire        p_draining;
  wire        p_open;
  wire        cur_pre;
  wire        cur_pmac;
  wire        cur_vr;
  wire        vr_waiting;
  wire        vr_clear;
  wire        e_wait;
  /* verilator lint_off UNUSEDSIGNAL */
  // fragment decisions, seen by the bound checker
  wire        cut_take;
  wire        p_data_take;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_mac_merge_tx u_tx (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_down      (port_down),
      .e_valid        (e_valid),
      .e_ready        (e_ready),
      .e_data         (e_data),
      .e_last         (e_last),
      .e_wait         (e_wait),
      .p_valid        (p_valid),
      .p_ready        (p_ready),
      .p_data         (p_data),
      .p_last         (p_last),
      .p_len          (mm_p_len_q),
      .mm_active      (mm_active),
      .add_frag_size  (cfg_mm_add_frag_size),
      .hold           (mm_hold_q),
      .verify_req     (verify_req),
      .verify_start   (verify_start),
      .respond_req    (mm_respond_q != 2'd0),
      .respond_start  (respond_start),
      .vr_clear       (vr_clear),
      .pkt_valid      (pkt_valid),
      .pkt_ready      (pkt_ready),
      .pkt_smd        (pkt_smd),
      .pkt_short_pre  (pkt_short_pre),
      .in_ready       (cdc_in_ready),
      .in_valid       (cdc_in_valid),
      .in_data        (cdc_in_data),
      .in_last        (cdc_in_last),
      .cdc_ev_frame   (cdc_ev_frame),
      .cdc_ev_octets  (cdc_ev_octets),
      .cdc_ev_underrun(cdc_ev_underrun),
      .cdc_ev_down    (cdc_ev_down),
      .e_draining     (e_draining),
      .p_draining     (p_draining),
      .p_open         (p_open),
      .cur_pre        (cur_pre),
      .cur_pmac       (cur_pmac),
      .cur_vr         (cur_vr),
      .vr_waiting     (vr_waiting),
      .ev_frame       (ev_tx_frame),
      .ev_octets      (ev_tx_octets),
      .ev_underrun    (ev_tx_underrun),
      .ev_e_down      (ev_e_down),
      .ev_p_down      (ev_p_down),
      .ev_frag_tx     (ev_frag_tx),
      .cut_take       (cut_take),
      .p_data_take    (p_data_take)
  );

  icn_mac_tx_codec #(
      .LANE_W   (DATA_W),
      .PTR_W    (PTR_W),
      .IN_FLIGHT(IN_FLIGHT),
      .OPEN_LEAD(OPEN_LEAD),
      .BYTE_CYCLES(BYTE_CYCLES)
  ) u_codec (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_down    (port_down),
      .pkt_valid    (pkt_valid),
      .pkt_ready    (pkt_ready),
      .pkt_smd      (pkt_smd),
      .pkt_short_pre(pkt_short_pre),
      .in_ready     (cdc_in_ready),
      .in_valid     (cdc_in_valid),
      .in_data      (cdc_in_data),
      .in_last      (cdc_in_last),
      .fifo_in_reset(fifo_in_reset),
      .fifo_level   (fifo_level),
      .fifo_wr_en   (fifo_wr_en),
      .fifo_wr_data (fifo_wr_data),
      .underrun     (underrun),
      .tx_busy      (tx_busy),
      .line_byte    (line_byte),
      .gap_open     (cdc_gap_open),
      .ev_frame     (cdc_ev_frame),
      .ev_octets    (cdc_ev_octets),
      .ev_underrun  (cdc_ev_underrun),
      .ev_down      (cdc_ev_down)
  );

  // The express path opens as the previous gap ends, or at once while a preemptable mPacket is
  // on the line that it may cut. A verify or respond that may go next keeps it closed. The
  // preemptable path opens only when nothing else is waiting.
  assign tx_open = e_idle && !e_draining && !vr_waiting &&
      (cdc_gap_open || (mm_active && cur_pre && tx_busy));

  // Express frame on its way
  // An express frame that waits in its queue reaches the eMAC intake only some 30 cycles after
  // the path opens, while a continuation is ready at once. So no preemptable mPacket starts, and
  // the preemptable path stays closed, until the express path has been open for the settle time
  // with nothing offered or fetched on it.
  reg [3:0] mm_settle_q;
  reg       mm_e_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_settle_q    <= 4'd0;
      mm_e_pending_q <= 1'b0;
    end else begin
      mm_e_pending_q <= e_pending;
      if (!tx_open) mm_settle_q <= 4'd0;
      else if (mm_settle_q != EXPRESS_SETTLE) mm_settle_q <= mm_settle_q + 4'd1;
    end
  end

  assign e_wait = (mm_settle_q != EXPRESS_SETTLE) || mm_e_pending_q;

  // Verify and respond after a chosen express frame
  // A verify or respond that is due closes the express path, but the scheduler can still take an
  // offer in the cycle it closes, which only shows here a cycle later in e_pending. So it starts
  // once the path has been closed for it that long and no express frame is offered, fetched or
  // in the intake, to keep the fit check free of its 84 byte times.
  reg [1:0] mm_vr_settle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mm_vr_settle_q <= 2'd0;
    else if (!vr_waiting) mm_vr_settle_q <= 2'd0;
    else if (mm_vr_settle_q != VR_SETTLE) mm_vr_settle_q <= mm_vr_settle_q + 2'd1;
  end

  assign vr_clear = (mm_vr_settle_q == VR_SETTLE) && !mm_e_pending_q && e_idle;

  assign ptx_open = mm_active && p_idle && !p_open && !p_draining && !mm_hold_q && e_idle &&
      !e_draining && !vr_waiting && cdc_gap_open && !e_wait;

  // Frame on the wire
  // tx_busy follows the codec's writes, which run up to IN_FLIGHT entries ahead of the line, so
  // the shapers take their window from the pops instead. Each entry written gets a frame bit
  // (tx_en of a reader's mPacket, never of a verify or respond) and a preemptable bit at its
  // FIFO index, and we show the bits of the entry last popped as the write half sees it.
  localparam DEPTH = 1 << PTR_W;

  reg  [DEPTH-1:0] mm_wire_frame_q;
  reg  [DEPTH-1:0] mm_wire_pre_q;
  reg              mm_wire_active_q;
  reg              mm_wire_pre_active_q;
  wire [PTR_W-1:0] mm_wire_pop_index = fifo_vis_index - {{(PTR_W - 1) {1'b0}}, 1'b1};
  wire             mm_wire_pop_frame = mm_wire_frame_q[mm_wire_pop_index];
  wire             mm_wire_pop_pre = mm_wire_pre_q[mm_wire_pop_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mm_wire_frame_q      <= {DEPTH{1'b0}};
      mm_wire_pre_q        <= {DEPTH{1'b0}};
      mm_wire_active_q     <= 1'b0;
      mm_wire_pre_active_q <= 1'b0;
    end else begin
      if (fifo_wr_en) begin
        mm_wire_frame_q[fifo_wr_index] <= fifo_wr_data[DATA_W] && !cur_vr;
        mm_wire_pre_q[fifo_wr_index]   <= cur_pre;
      end
      if (fifo_in_reset) begin
        mm_wire_active_q     <= 1'b0;
        mm_wire_pre_active_q <= 1'b0;
      end else if (fifo_vis_valid) begin
        mm_wire_active_q     <= mm_wire_pop_frame;
        mm_wire_pre_active_q <= mm_wire_pop_frame && mm_wire_pop_pre;
      end
    end
  end

  assign tx_active = mm_wire_active_q;
  assign tx_pre    = mm_wire_pre_active_q;
  assign tx_pmac   = cur_pmac;
  assign mm_hold   = mm_hold_q;

  // ---------------------------------------------------------------------------------------
  // Receive

  icn_mac_merge_rx u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .mm_enable     (cfg_mm_enable),
      .rx_allow      (rx_allow),
      .rx_reset      (rx_in_reset),
      .in_sof        (rx_sof),
      .in_smd        (rx_smd),
      .in_valid      (rx_valid),
      .in_data       (rx_data),
      .in_err        (rx_err),
      .in_end        (rx_end),
      .in_reason     (rx_reason),
      .frag_sof      (frag_sof),
      .frag_cont     (frag_cont),
      .frag_fcnt     (frag_fcnt),
      .frag_ccnt     (frag_ccnt),
      .frag_valid    (frag_valid),
      .frag_data     (frag_data),
      .frag_end      (frag_end),
      .frag_final    (frag_final),
      .frag_status   (frag_status),
      .rx_verify     (rx_verify),
      .rx_respond    (rx_respond),
      .ev_smd_error  (ev_smd_error),
      .ev_rx_disabled(ev_rx_disabled)
  );

endmodule
