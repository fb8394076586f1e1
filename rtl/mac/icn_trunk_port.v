// Trunk port: GMII line side of one 1 Gb/s port. It has the same structure as a spur port
// with byte-wide FIFO entries and without the guards.

module icn_trunk_port #(
    // port number, for the bound checkers' messages
    /* verilator lint_off UNUSEDPARAM */
    parameter PORT = 12
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk_core,
    input wire rst_core_n,
    input wire init_done,

    // GMII
    input  wire       gmii_rx_clk,
    input  wire [7:0] gmii_rxd,
    input  wire       gmii_rx_dv,
    input  wire       gmii_rx_er,
    input  wire       gmii_tx_clk,
    output wire       gmii_gtx_clk,
    output wire [7:0] gmii_txd,
    output wire       gmii_tx_en,
    output wire       gmii_tx_er,
    input  wire       rst_rx_n,
    input  wire       rst_tx_n,

    // receive stream
    output wire       rx_valid,
    output wire [7:0] rx_data,
    output wire       rx_first,
    output wire       rx_end,
    output wire [4:0] rx_status,

    // transmit stream
    input  wire       tx_valid,
    output wire       tx_ready,
    input  wire [7:0] tx_data,
    input  wire       tx_first,
    input  wire       tx_last,
    input  wire       tx_fcs_gen,
    // the scheduler offers an express frame or the express reader holds one
    input  wire       tx_pending,

    // preemptable transmit stream
    input  wire        ptx_valid,
    output wire        ptx_ready,
    input  wire [ 7:0] ptx_data,
    input  wire        ptx_first,
    input  wire        ptx_last,
    input  wire        ptx_fcs_gen,
    input  wire [10:0] ptx_len,

    // preemptable fragment stream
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
    input wire cfg_rx_enable,
    input wire cfg_tx_enable,

    // merge sublayer configuration and control
    input wire       cfg_mm_enable,
    input wire       cfg_mm_disable_verify,
    input wire [1:0] cfg_mm_add_frag_size,
    input wire [6:0] cfg_mm_verify_time,
    input wire [3:0] cfg_mm_verify_limit,
    input wire       hold,
    input wire       tick_1ms,

    // status
    output wire       sts_rx_in_reset,
    output wire       sts_tx_in_reset,
    output wire       sts_port_down,
    output wire       sts_tx_open,
    output wire       sts_ptx_open,
    output wire       sts_tx_active,
    output wire       sts_tx_pre,
    output wire [2:0] sts_mm_status,
    output wire       sts_mm_active,
    output wire       sts_mm_verifying,
    output wire       sts_mm_hold,
    output wire       ev_verify_fail,

    // counter events
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets,

    // timestamps
    input  wire [47:0] ptp_time_sec,
    input  wire [29:0] ptp_time_ns,
    input  wire [15:0] ptp_time_frac,
    input  wire [31:0] cfg_rx_phy_latency,
    input  wire [31:0] cfg_tx_phy_latency,
    output wire        ts_rx_cap,
    output wire        ts_rx_cap_kind,
    output wire        ts_rx_valid,
    output wire        ts_rx_kind,
    output wire [47:0] ts_rx_sec,
    output wire [29:0] ts_rx_ns,
    output wire        ts_tx_pending,
    output wire        ts_tx_valid,
    output wire        ts_tx_kind,
    output wire [47:0] ts_tx_sec,
    output wire [29:0] ts_tx_ns
);

  // shared constants, not all of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_mib_map.vh"
  `include "icn_drop_reasons.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [5:0] MIB_TX_DOWN = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_PORT_DOWN};
  localparam [5:0] MIB_RX_DISABLED = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RX_DISABLED};

  localparam LANE_W = 8;
  localparam ENT_W = LANE_W + 2;
  localparam PTR_W = 4;
  localparam IN_FLIGHT = 4;
  // a line byte is 3.2 core cycles
  localparam BYTE_CYCLES = 4;

  // The port opens for the next choice as soon as the frame's last byte is written. The reader
  // takes about 30 core cycles from the choice to its first byte, and only the whole gap plus
  // the entries in flight (about 125 ns) cover that at line rate.
  localparam OPEN_LEAD = 12;

  assign gmii_gtx_clk = gmii_tx_clk;

  // ---------------------------------------------------------------------------------------
  // Receive

  wire             rxf_wr_en;
  wire [ENT_W-1:0] rxf_wr_data;
  wire             rxf_wr_full;
  wire             rxf_wr_in_reset;
  wire             rxf_rd_en;
  wire [ENT_W-1:0] rxf_rd_data;
  wire             rxf_rd_empty;
  wire             rxf_rd_in_reset;
  wire             rxf_rd_vis_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // levels are not needed on the receive side, nor pointers besides the timestamp's report
  wire [  PTR_W:0] rxf_wr_level;
  wire [  PTR_W:0] rxf_rd_level;
  wire [  PTR_W:0] rxf_wr_ptr;
  wire             rxf_wr_vis_valid;
  wire [  PTR_W:0] rxf_wr_vis_ptr;
  wire [  PTR_W:0] rxf_rd_ptr;
  wire [  PTR_W:0] rxf_rd_vis_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_mac_rx_line #(
      .DATA_W(LANE_W)
  ) u_rx_line (
      .rx_clk       (gmii_rx_clk),
      .rst_rx_n     (rst_rx_n),
      .rxd          (gmii_rxd),
      .rx_dv        (gmii_rx_dv),
      .rx_er        (gmii_rx_er),
      .fifo_full    (rxf_wr_full),
      .fifo_in_reset(rxf_wr_in_reset),
      .fifo_wr_en   (rxf_wr_en),
      .fifo_wr_data (rxf_wr_data)
  );

  // The core half stays flushed until the init walk ends, so no entry written meanwhile is
  // ever read.
  icn_cdc_fifo #(
      .WIDTH(ENT_W),
      .PTR_W(PTR_W)
  ) u_rx_fifo (
      .wr_clk     (gmii_rx_clk),
      .wr_rst_n   (rst_rx_n),
      .wr_flush   (1'b0),
      .wr_en      (rxf_wr_en),
      .wr_data    (rxf_wr_data),
      .wr_full    (rxf_wr_full),
      .wr_level   (rxf_wr_level),
      .wr_in_reset(rxf_wr_in_reset),
      .rd_clk     (clk_core),
      .rd_rst_n   (rst_core_n),
      .rd_flush   (!init_done),
      .rd_en      (rxf_rd_en),
      .rd_data    (rxf_rd_data),
      .rd_empty   (rxf_rd_empty),
      .rd_level   (rxf_rd_level),
      .rd_in_reset(rxf_rd_in_reset),
      .wr_ptr      (rxf_wr_ptr),
      .wr_vis_valid(rxf_wr_vis_valid),
      .wr_vis_ptr  (rxf_wr_vis_ptr),
      .rd_ptr      (rxf_rd_ptr),
      .rd_vis_valid(rxf_rd_vis_valid),
      .rd_vis_ptr  (rxf_rd_vis_ptr)
  );

  assign rxf_rd_en = !rxf_rd_empty && !rxf_rd_in_reset;

  // entry register
  reg             rx_ent_valid_q;
  reg [ENT_W-1:0] rx_ent_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rx_ent_valid_q <= 1'b0;
      rx_ent_q       <= {ENT_W{1'b0}};
    end else begin
      rx_ent_valid_q <= rxf_rd_en;
      if (rxf_rd_en) rx_ent_q <= rxf_rd_data;
    end
  end

  wire       rxc_sof;
  wire [7:0] rxc_smd;
  wire       rxc_valid;
  wire [7:0] rxc_data;
  wire       rxc_err;
  wire       rxc_end;
  wire [4:0] rxc_reason;

  icn_trunk_mac_rx u_rx_codec (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .ent_valid    (rx_ent_valid_q),
      .ent_byte     (rx_ent_q[LANE_W-1:0]),
      .ent_dv       (rx_ent_q[LANE_W]),
      .ent_er       (rx_ent_q[LANE_W+1]),
      .fifo_in_reset(rxf_rd_in_reset),
      .rx_sof       (rxc_sof),
      .rx_smd       (rxc_smd),
      .rx_valid     (rxc_valid),
      .rx_data      (rxc_data),
      .rx_err       (rxc_err),
      .rx_end       (rxc_end),
      .rx_reason    (rxc_reason)
  );

  wire       ev_rx_drop;
  wire [4:0] ev_rx_drop_reason;

  icn_mac_fcs_check u_rx_check (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .rx_allow   (cfg_rx_enable),
      .in_sof     (rxc_sof),
      .in_smd     (rxc_smd),
      .in_valid   (rxc_valid),
      .in_data    (rxc_data),
      .in_err     (rxc_err),
      .in_end     (rxc_end),
      .in_reason  (rxc_reason),
      .rx_valid   (rx_valid),
      .rx_data    (rx_data),
      .rx_first   (rx_first),
      .rx_end     (rx_end),
      .rx_status  (rx_status),
      .drop_valid (ev_rx_drop),
      .drop_reason(ev_rx_drop_reason)
  );

  assign sts_rx_in_reset = rxf_rd_in_reset;

  // ---------------------------------------------------------------------------------------
  // Transmit

  wire             txf_wr_en;
  wire [ENT_W-1:0] txf_wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // pacing keeps the FIFO from filling, and the bound checker proves it
  wire             txf_wr_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  PTR_W:0] txf_wr_level;
  wire             txf_wr_in_reset;
  wire             txf_rd_en;
  wire [ENT_W-1:0] txf_rd_data;
  wire             txf_rd_empty;
  wire             txf_rd_in_reset;
  wire [  PTR_W:0] txf_wr_ptr;
  wire             txf_wr_vis_valid;
  wire [  PTR_W:0] txf_wr_vis_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  // the line half paces itself by the line clock
  wire [  PTR_W:0] txf_rd_level;
  wire [  PTR_W:0] txf_rd_ptr;
  wire             txf_rd_vis_valid;
  wire [  PTR_W:0] txf_rd_vis_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  wire             tx_recover;
  wire             tx_down = (txf_wr_in_reset && !tx_recover) || !cfg_tx_enable;

  // eMAC and pMAC intakes
  wire             txg_valid;
  wire             txg_ready;
  wire [      7:0] txg_data;
  wire             txg_last;
  wire             txg_idle;
  wire             ev_tx_discard;

  icn_mac_fcs_gen u_tx_fcs (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .init_done (init_done),
      .port_down (tx_down),
      .tx_valid  (tx_valid),
      .tx_ready  (tx_ready),
      .tx_data   (tx_data),
      .tx_first  (tx_first),
      .tx_last   (tx_last),
      .tx_fcs_gen(tx_fcs_gen),
      .out_valid (txg_valid),
      .out_ready (txg_ready),
      .out_data  (txg_data),
      .out_last  (txg_last),
      .idle      (txg_idle),
      .ev_down   (ev_tx_discard)
  );

  wire             ptxg_valid;
  wire             ptxg_ready;
  wire [      7:0] ptxg_data;
  wire             ptxg_last;
  wire             ptxg_idle;
  wire             ev_ptx_discard;

  icn_mac_fcs_gen u_ptx_fcs (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .init_done (init_done),
      .port_down (tx_down),
      .tx_valid  (ptx_valid),
      .tx_ready  (ptx_ready),
      .tx_data   (ptx_data),
      .tx_first  (ptx_first),
      .tx_last   (ptx_last),
      .tx_fcs_gen(ptx_fcs_gen),
      .out_valid (ptxg_valid),
      .out_ready (ptxg_ready),
      .out_data  (ptxg_data),
      .out_last  (ptxg_last),
      .idle      (ptxg_idle),
      .ev_down   (ev_ptx_discard)
  );

  // underrun state of the line half
  wire gmii_underrun;
  wire tx_underrun_sync;
  reg  tx_underrun_seen_q;

  icn_sync u_tx_underrun_sync (
      .clk  (clk_core),
      .rst_n(rst_core_n),
      .d    (gmii_underrun),
      .q    (tx_underrun_sync)
  );

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) tx_underrun_seen_q <= 1'b0;
    else tx_underrun_seen_q <= tx_underrun_sync;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // trunks have no transmit watchdog
  wire        tx_busy;
  wire        tx_line_byte;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        mm_tx_open;
  wire        mm_ptx_open;
  wire        ev_tx_frame;
  wire [15:0] ev_tx_octets;
  wire        ev_tx_underrun;
  wire        ev_tx_abandon;
  wire        ev_ptx_abandon;
  wire        ev_frag_tx;
  wire        ev_hold;
  wire        ev_smd_error;
  wire        ev_frag_disabled;

  wire        tx_pmac;

  icn_mac_merge #(
      .DATA_W   (LANE_W),
      .PTR_W    (PTR_W),
      .IN_FLIGHT(IN_FLIGHT),
      .OPEN_LEAD(OPEN_LEAD),
      .BYTE_CYCLES(BYTE_CYCLES)
  ) u_merge (
      .clk                  (clk_core),
      .rst_n                (rst_core_n),
      .port_down            (tx_down),
      .e_valid              (txg_valid),
      .e_ready              (txg_ready),
      .e_data               (txg_data),
      .e_last               (txg_last),
      .e_idle               (txg_idle),
      .e_pending            (tx_pending),
      .p_valid              (ptxg_valid),
      .p_ready              (ptxg_ready),
      .p_data               (ptxg_data),
      .p_last               (ptxg_last),
      .p_idle               (ptxg_idle),
      .p_len_load           (ptx_valid && ptx_ready && ptx_first),
      .p_len                (ptx_len),
      .fifo_in_reset        (txf_wr_in_reset),
      .fifo_level           (txf_wr_level),
      .fifo_wr_en           (txf_wr_en),
      .fifo_wr_data         (txf_wr_data),
      .fifo_wr_index        (txf_wr_ptr[PTR_W-1:0]),
      .fifo_vis_valid       (txf_wr_vis_valid),
      .fifo_vis_index       (txf_wr_vis_ptr[PTR_W-1:0]),
      .underrun             (tx_underrun_sync && !tx_underrun_seen_q),
      .tx_busy              (tx_busy),
      .line_byte            (tx_line_byte),
      .rx_allow             (cfg_rx_enable),
      .rx_in_reset          (rxf_rd_in_reset),
      .rx_sof               (rxc_sof),
      .rx_smd               (rxc_smd),
      .rx_valid             (rxc_valid),
      .rx_data              (rxc_data),
      .rx_err               (rxc_err),
      .rx_end               (rxc_end),
      .rx_reason            (rxc_reason),
      .frag_sof             (frag_sof),
      .frag_cont            (frag_cont),
      .frag_fcnt            (frag_fcnt),
      .frag_ccnt            (frag_ccnt),
      .frag_valid           (frag_valid),
      .frag_data            (frag_data),
      .frag_end             (frag_end),
      .frag_final           (frag_final),
      .frag_status          (frag_status),
      .cfg_mm_enable        (cfg_mm_enable),
      .cfg_mm_disable_verify(cfg_mm_disable_verify),
      .cfg_mm_add_frag_size (cfg_mm_add_frag_size),
      .cfg_mm_verify_time   (cfg_mm_verify_time),
      .cfg_mm_verify_limit  (cfg_mm_verify_limit),
      .hold                 (hold),
      .tick_1ms             (tick_1ms),
      .tx_open              (mm_tx_open),
      .ptx_open             (mm_ptx_open),
      .tx_active            (sts_tx_active),
      .tx_pre               (sts_tx_pre),
      .tx_pmac              (tx_pmac),
      .mm_status            (sts_mm_status),
      .mm_active            (sts_mm_active),
      .mm_verifying         (sts_mm_verifying),
      .mm_hold              (sts_mm_hold),
      .ev_tx_frame          (ev_tx_frame),
      .ev_tx_octets         (ev_tx_octets),
      .ev_tx_underrun       (ev_tx_underrun),
      .ev_e_down            (ev_tx_abandon),
      .ev_p_down            (ev_ptx_abandon),
      .ev_frag_tx           (ev_frag_tx),
      .ev_hold              (ev_hold),
      .ev_verify_fail       (ev_verify_fail),
      .ev_smd_error         (ev_smd_error),
      .ev_rx_disabled       (ev_frag_disabled)
  );

  icn_cdc_fifo #(
      .WIDTH(ENT_W),
      .PTR_W(PTR_W)
  ) u_tx_fifo (
      .wr_clk     (clk_core),
      .wr_rst_n   (rst_core_n),
      .wr_flush   (1'b0),
      .wr_en      (txf_wr_en),
      .wr_data    (txf_wr_data),
      .wr_full    (txf_wr_full),
      .wr_level   (txf_wr_level),
      .wr_in_reset(txf_wr_in_reset),
      .rd_clk     (gmii_tx_clk),
      .rd_rst_n   (rst_tx_n),
      .rd_flush   (1'b0),
      .rd_en      (txf_rd_en),
      .rd_data    (txf_rd_data),
      .rd_empty   (txf_rd_empty),
      .rd_level   (txf_rd_level),
      .rd_in_reset(txf_rd_in_reset),
      .wr_ptr      (txf_wr_ptr),
      .wr_vis_valid(txf_wr_vis_valid),
      .wr_vis_ptr  (txf_wr_vis_ptr),
      .rd_ptr      (txf_rd_ptr),
      .rd_vis_valid(txf_rd_vis_valid),
      .rd_vis_ptr  (txf_rd_vis_ptr)
  );

  // Timestamps of the delimiters crossing both FIFOs
  icn_ts_port #(
      .LANE_W (LANE_W),
      .PTR_W  (PTR_W),
      .LINE_PS(8000)
  ) u_ts (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .ptp_time_sec     (ptp_time_sec),
      .ptp_time_ns      (ptp_time_ns),
      .ptp_time_frac    (ptp_time_frac),
      .cfg_rx_latency   (cfg_rx_phy_latency),
      .cfg_tx_latency   (cfg_tx_phy_latency),
      .rx_ent_valid     (rx_ent_valid_q),
      .rx_ent           (rx_ent_q),
      .rx_fifo_in_reset (rxf_rd_in_reset),
      .rx_fifo_vis_valid(rxf_rd_vis_valid),
      .tx_fifo_wr_en    (txf_wr_en),
      .tx_fifo_wr_data  (txf_wr_data),
      .tx_fifo_wr_ptr   (txf_wr_ptr),
      .tx_fifo_in_reset (txf_wr_in_reset),
      .tx_fifo_vis_valid(txf_wr_vis_valid),
      .tx_fifo_vis_ptr  (txf_wr_vis_ptr),
      .tx_fifo_pmac     (tx_pmac),
      .rx_ts_cap        (ts_rx_cap),
      .rx_ts_cap_kind   (ts_rx_cap_kind),
      .rx_ts_valid      (ts_rx_valid),
      .rx_ts_kind       (ts_rx_kind),
      .rx_ts_sec        (ts_rx_sec),
      .rx_ts_ns         (ts_rx_ns),
      .tx_ts_pending    (ts_tx_pending),
      .tx_ts_valid      (ts_tx_valid),
      .tx_ts_kind       (ts_tx_kind),
      .tx_ts_sec        (ts_tx_sec),
      .tx_ts_ns         (ts_tx_ns)
  );

  // line half held idle through core reset and the init walk
  reg tx_line_kill_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) tx_line_kill_q <= 1'b1;
    else tx_line_kill_q <= !init_done;
  end

  icn_mac_tx_line #(
      .DATA_W(LANE_W)
  ) u_tx_line (
      .tx_clk       (gmii_tx_clk),
      .rst_tx_n     (rst_tx_n),
      .kill         (tx_line_kill_q),
      .fifo_empty   (txf_rd_empty),
      .fifo_in_reset(txf_rd_in_reset),
      .fifo_rd_data (txf_rd_data),
      .fifo_rd_en   (txf_rd_en),
      .txd          (gmii_txd),
      .tx_en        (gmii_tx_en),
      .tx_er        (gmii_tx_er),
      .underrun     (gmii_underrun)
  );

  // Line reset release, as on a spur but without a watchdog. The scheduler sees the port closed
  // until the FIFO runs.
  icn_tx_release #(
      .RECOVER_CYCLES(205)
  ) u_tx_release (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .init_done    (init_done),
      .rst_tx_n     (rst_tx_n),
      .fifo_in_reset(txf_wr_in_reset),
      .flush_busy   (1'b0),
      .reenable     (1'b0),
      .recover      (tx_recover)
  );

  assign sts_tx_in_reset = txf_wr_in_reset && !tx_recover;
  assign sts_port_down   = tx_down;

  // Open to the next choice
  reg tx_open_q;
  reg ptx_open_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      tx_open_q  <= 1'b0;
      ptx_open_q <= 1'b0;
    end else begin
      tx_open_q  <= mm_tx_open && !txf_wr_in_reset;
      ptx_open_q <= mm_ptx_open && !tx_down;
    end
  end

  assign sts_tx_open  = tx_open_q;
  assign sts_ptx_open = ptx_open_q;

  // ---------------------------------------------------------------------------------------
  // Counter events

  // receive drops split by reason, so that each reason has a merged count of its own
  wire ev_drop_runt = ev_rx_drop && ev_rx_drop_reason == ICN_RSN_RUNT;
  wire ev_drop_rx_error = ev_rx_drop && ev_rx_drop_reason == ICN_RSN_RX_ERROR;
  wire ev_drop_rx_disabled = ev_rx_drop && ev_rx_drop_reason == ICN_RSN_RX_DISABLED;
  wire ev_drop_rx_reset = ev_rx_drop && ev_rx_drop_reason == ICN_RSN_RX_RESET;
  wire ev_drop_other = ev_rx_drop &&
      !(ev_drop_runt || ev_drop_rx_error || ev_drop_rx_disabled || ev_drop_rx_reset);

  localparam NUM_EV = 16;
  localparam [NUM_EV-1:0] EV_ONE = 1;
  localparam [NUM_EV-1:0] EV_SINGLE = (EV_ONE << 5) | EV_ONE;

  /* verilator lint_off UNUSEDSIGNAL */
  // checked by the bound assertions
  wire mib_ev_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_mac_mib_queue #(
      .NUM_SRC   (NUM_EV),
      .SINGLE_SRC(EV_SINGLE)
  ) u_mib_queue (
      .clk(clk_core),
      .rst_n(rst_core_n),
      .ev_valid({
        ev_verify_fail,
        ev_hold,
        ev_frag_tx,
        ev_smd_error,
        ev_frag_disabled,
        ev_ptx_discard,
        ev_ptx_abandon,
        ev_tx_discard,
        ev_tx_abandon,
        ev_tx_underrun,
        ev_tx_frame,
        ev_drop_runt,
        ev_drop_rx_error,
        ev_drop_rx_disabled,
        ev_drop_rx_reset,
        ev_drop_other
      }),
      .ev_counter({
        ICN_MIB_MM_VERIFY_FAIL,
        ICN_MIB_MM_HOLD,
        ICN_MIB_MM_FRAG_TX,
        ICN_MIB_MM_SMD_ERROR,
        MIB_RX_DISABLED,
        MIB_TX_DOWN,
        MIB_TX_DOWN,
        MIB_TX_DOWN,
        MIB_TX_DOWN,
        ICN_MIB_TX_UNDERRUN,
        ICN_MIB_TX_FRAMES,
        ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RUNT},
        ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RX_ERROR},
        ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RX_DISABLED},
        ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_RX_RESET},
        ICN_MIB_DROP_BASE + {1'b0, ev_rx_drop_reason}
      }),
      // a single drop of another reason stands for one event
      .ev_octets({
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        ev_tx_octets,
        16'd0,
        16'd0,
        16'd0,
        16'd0,
        16'd1
      }),
      .mib_valid(mib_valid),
      .mib_ready(mib_ready),
      .mib_counter(mib_counter),
      .mib_octets(mib_octets),
      .ev_lost(mib_ev_lost)
  );

endmodule
