// One port's line FIFOs and icn_ts_port, with a PHY model on free-running line clocks that
// records when every delimiter crosses the MII or GMII

`timescale 1ps / 1ps

module ts_lane #(
    parameter int          LANE_W  = 4,
    parameter int          PTR_W   = 3,
    parameter int          LINE_PS = 400000,
    parameter int unsigned SEED    = 1
) (
    input bit          clk_core,
    input logic        rst_core_n,
    input logic        init_done,
    input logic [47:0] ptp_sec,
    input logic [29:0] ptp_ns,
    input logic [15:0] ptp_frac,
    input bit          run,
    output bit         drained,
    output int         errors,
    output int         rx_checked,
    output int         tx_checked,
    output int         skipped
);

  import ts_tb_pkg::*;

  localparam int ENT_W = LANE_W + 2;
  localparam int LANES = 8 / LANE_W;
  localparam bit SPUR = (LANE_W == 4);
  localparam int IN_FLIGHT = 4;

  localparam logic [7:0] SMD_E = 8'hD5;
  localparam logic [7:0] SMD_S[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam logic [7:0] SMD_C[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam logic [7:0] SMD_V = 8'h07;
  localparam logic [7:0] SMD_R = 8'h19;

  // Marks of the symbol that ends a delimiter
  localparam logic [1:0] MARK_NONE = 2'd0;
  localparam logic [1:0] MARK_EXPRESS = 2'd1;
  localparam logic [1:0] MARK_START = 2'd2;

  // Random numbers
  int unsigned rng_state = SEED * 32'h9E3779B9 + 32'h7F4A7C15;

  initial begin
    int unsigned seed_offset;
    if ($value$plusargs("ts_seed=%d", seed_offset))
      rng_state = (SEED + seed_offset * 131) * 32'h9E3779B9 + 32'h7F4A7C15;
    if (rng_state == 0) rng_state = 1;
  end

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state % range;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("[%0t] %m: %s", $time, msg);
  endtask

  // PHY latencies: mostly a few microseconds, sometimes close to the register's limit
  logic [31:0] rx_latency;
  logic [31:0] tx_latency;

  function automatic logic [31:0] pick_latency();
    if (rnd(4) == 0) return {16'(65000 + rnd(536)), 16'(rnd(65536))};
    return {16'(rnd(4000)), 16'(rnd(65536))};
  endfunction

  initial begin
    rx_latency = pick_latency();
    tx_latency = pick_latency();
  end

  // Line clocks: each has its own frequency within 100 ppm and its own phase. Edges are kept
  // on a real-valued schedule so the offset is exact on average.
  bit  rx_clk = 1'b0;
  bit  tx_clk = 1'b0;
  real rx_ppm;
  real tx_ppm;

  initial begin
    real half;
    real edge_at;
    rx_ppm  = (real'(rnd(20001)) - 10000.0) / 100.0;
    half    = real'(LINE_PS) / 2.0 * (1.0 + rx_ppm * 1.0e-6);
    edge_at = 1000.0 + real'(rnd(LINE_PS));
    forever begin
      #(longint'(edge_at) - longint'($time));
      rx_clk = ~rx_clk;
      edge_at += half;
    end
  end

  initial begin
    real half;
    real edge_at;
    tx_ppm  = (real'(rnd(20001)) - 10000.0) / 100.0;
    half    = real'(LINE_PS) / 2.0 * (1.0 + tx_ppm * 1.0e-6);
    edge_at = 1000.0 + real'(rnd(LINE_PS));
    forever begin
      #(longint'(edge_at) - longint'($time));
      tx_clk = ~tx_clk;
      edge_at += half;
    end
  end

  // Line resets leave shortly after the core reset
  logic rst_rx_n = 1'b1;
  logic rst_tx_n = 1'b1;

  initial begin
    #1;
    rst_rx_n = 1'b0;
    rst_tx_n = 1'b0;
    #(2 * LINE_PS + rnd(LINE_PS));
    rst_rx_n = 1'b1;
    rst_tx_n = 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Receive line

  typedef struct packed {
    logic       dv;
    logic       er;
    logic [7:0] data;
    logic [1:0] mark;
  } sym_t;

  sym_t rx_syms[$];
  int   rx_frames;

  // Symbols of one byte, low nibble first on the MII
  task automatic put_byte(logic [7:0] value, logic er, logic [1:0] mark);
    if (SPUR) begin
      rx_syms.push_back('{1'b1, er, {4'd0, value[3:0]}, MARK_NONE});
      rx_syms.push_back('{1'b1, er, {4'd0, value[7:4]}, mark});
    end else begin
      rx_syms.push_back('{1'b1, er, value, mark});
    end
  endtask

  task automatic put_nibble(logic [3:0] value, logic er, logic [1:0] mark);
    rx_syms.push_back('{1'b1, er, {4'd0, value}, mark});
  endtask

  // One burst. Preambles are legal unless the case says otherwise: at least one 55 byte on
  // the GMII, and on the MII at least two fives before the delimiter's first nibble.
  task automatic build_rx_burst();
    int pick;
    int shape;
    logic [7:0] smd;
    logic [1:0] mark;
    int pre;
    int err_at;
    int data_bytes;
    pick = int'(rnd(100));
    if (pick < 40) begin
      smd  = SMD_E;
      mark = MARK_EXPRESS;
    end else if (pick < 70) begin
      smd  = SMD_S[rnd(4)];
      mark = MARK_START;
    end else if (pick < 80) begin
      smd  = SMD_C[rnd(4)];
      mark = MARK_NONE;
    end else if (pick < 85) begin
      smd  = SMD_V;
      mark = MARK_NONE;
    end else if (pick < 90) begin
      smd  = SMD_R;
      mark = MARK_NONE;
    end else begin
      smd  = (rnd(2) == 0) ? SMD_E : SMD_S[rnd(4)];
      mark = (smd == SMD_E) ? MARK_EXPRESS : MARK_START;
    end

    // 0: normal, 1: preamble too short, 2: no preamble, 3: rx_er in the preamble or on the
    // delimiter, which is stamped all the same
    shape = (pick >= 90) ? 1 + int'(rnd(3)) : 0;
    if (shape == 1 || shape == 2) mark = MARK_NONE;

    if (SPUR) begin
      int fives;
      // the 5 of D5 counts among the fives in front of its D
      if (shape == 0 || shape == 3) fives = (smd == SMD_E) ? 3 + int'(rnd(13)) : 2 + int'(rnd(13));
      else if (shape == 1) fives = (smd == SMD_E) ? 2 : 1;
      else fives = (smd == SMD_E) ? 1 : 0;
      if (smd == SMD_E) fives = fives - 1;
      err_at = (shape == 3) ? int'(rnd(fives + 1)) : -1;
      for (int i = 0; i < fives; i++) put_nibble(4'h5, (i == err_at), MARK_NONE);
      put_byte(smd, (err_at == fives), mark);
    end else begin
      pre = (shape == 0 || shape == 3) ? 1 + int'(rnd(7)) : 0;
      err_at = (shape == 3) ? int'(rnd(pre + 1)) : -1;
      for (int i = 0; i < pre; i++) put_byte(8'h55, (i == err_at), MARK_NONE);
      put_byte(smd, (err_at == pre), mark);
    end

    data_bytes = 8 + int'(rnd(30));
    for (int i = 0; i < data_bytes; i++) put_byte(8'(rnd(256)), (rnd(50) == 0), MARK_NONE);

    // idle gap
    for (int i = 0; i < (12 + int'(rnd(8))) * LANES; i++)
      rx_syms.push_back('{1'b0, 1'b0, 8'd0, MARK_NONE});
    rx_frames++;
  endtask

  // PHY: drive on the falling edge, note the sampling edge of each marked symbol
  logic [LANE_W-1:0] rxd = '0;
  logic              rx_dv = 1'b0;
  logic              rx_er = 1'b0;
  logic [       1:0] rx_mark_on_wire = MARK_NONE;
  bit                rx_busy;

  typedef struct packed {
    longint     at_ps;
    logic [1:0] kind;
  } expect_t;

  expect_t rx_expect[$];

  always @(negedge rx_clk) begin
    sym_t sym;
    if (rx_syms.size() == 0 && run && rst_rx_n) build_rx_burst();
    if (rx_syms.size() != 0) begin
      sym = rx_syms.pop_front();
      rxd             <= sym.data[LANE_W-1:0];
      rx_dv           <= sym.dv;
      rx_er           <= sym.er;
      rx_mark_on_wire <= sym.mark;
      rx_busy         <= 1'b1;
    end else begin
      rxd             <= '0;
      rx_dv           <= 1'b0;
      rx_er           <= 1'b0;
      rx_mark_on_wire <= MARK_NONE;
      rx_busy         <= 1'b0;
    end
  end

  always @(posedge rx_clk) begin
    if (rx_mark_on_wire != MARK_NONE && init_done) rx_expect.push_back('{longint'($time), rx_mark_on_wire});
  end

  // Receive FIFO and entry register, as in the ports
  wire             rxf_wr_en;
  wire [ENT_W-1:0] rxf_wr_data;
  wire             rxf_wr_full;
  wire             rxf_wr_in_reset;
  wire             rxf_rd_en;
  wire [ENT_W-1:0] rxf_rd_data;
  wire             rxf_rd_empty;
  wire             rxf_rd_in_reset;
  wire             rxf_rd_vis_valid;

  icn_mac_rx_line #(
      .DATA_W(LANE_W)
  ) u_rx_line (
      .rx_clk       (rx_clk),
      .rst_rx_n     (rst_rx_n),
      .rxd          (rxd),
      .rx_dv        (rx_dv),
      .rx_er        (rx_er),
      .fifo_full    (rxf_wr_full),
      .fifo_in_reset(rxf_wr_in_reset),
      .fifo_wr_en   (rxf_wr_en),
      .fifo_wr_data (rxf_wr_data)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  icn_cdc_fifo #(
      .WIDTH(ENT_W),
      .PTR_W(PTR_W)
  ) u_rx_fifo (
      .wr_clk      (rx_clk),
      .wr_rst_n    (rst_rx_n),
      .wr_flush    (1'b0),
      .wr_en       (rxf_wr_en),
      .wr_data     (rxf_wr_data),
      .wr_full     (rxf_wr_full),
      .wr_level    (),
      .wr_in_reset (rxf_wr_in_reset),
      .wr_ptr      (),
      .wr_vis_valid(),
      .wr_vis_ptr  (),
      .rd_clk      (clk_core),
      .rd_rst_n    (rst_core_n),
      .rd_flush    (!init_done),
      .rd_en       (rxf_rd_en),
      .rd_data     (rxf_rd_data),
      .rd_empty    (rxf_rd_empty),
      .rd_level    (),
      .rd_in_reset (rxf_rd_in_reset),
      .rd_ptr      (),
      .rd_vis_valid(rxf_rd_vis_valid),
      .rd_vis_ptr  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rxf_rd_en = !rxf_rd_empty && !rxf_rd_in_reset;

  logic             rx_ent_valid_q;
  logic [ENT_W-1:0] rx_ent_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      rx_ent_valid_q <= 1'b0;
      rx_ent_q       <= '0;
    end else begin
      rx_ent_valid_q <= rxf_rd_en;
      if (rxf_rd_en) rx_ent_q <= rxf_rd_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Transmit line

  typedef logic [ENT_W-1:0] ent_t;

  ent_t tx_ents[$];
  bit   tx_pmacs[$];
  bit   tx_kinds[$];
  int   tx_frames;
  bit   tx_pmac_now;

  task automatic put_tx_byte(logic [7:0] value, logic en, logic er);
    for (int lane = 0; lane < LANES; lane++) begin
      tx_ents.push_back({er, en, value[lane*LANE_W+:LANE_W]});
      tx_pmacs.push_back(tx_pmac_now);
    end
  endtask

  // One mPacket as the codec would write it: preamble, delimiter, data, gap. Some are cut
  // with tx_er in the preamble and never send a delimiter. Some SFD frames come from the pMAC,
  // as after preemption stops, and must still get the start kind.
  task automatic build_tx_burst();
    int pick;
    logic [7:0] smd;
    int pre;
    int cut_at;
    pick = int'(rnd(100));
    if (pick < 45) smd = SMD_E;
    else if (pick < 75) smd = SMD_S[rnd(4)];
    else if (pick < 85) smd = SMD_C[rnd(4)];
    else if (pick < 90) smd = SMD_V;
    else smd = SMD_R;
    tx_pmac_now = (smd == SMD_E) ? (rnd(4) == 0) : (pick >= 45 && pick < 85);
    pre = (smd == SMD_C[0] || smd == SMD_C[1] || smd == SMD_C[2] || smd == SMD_C[3]) ? 6 : 7;
    cut_at = (rnd(20) == 0) ? int'(rnd(pre)) : -1;
    for (int i = 0; i < pre; i++) begin
      if (i == cut_at) begin
        put_tx_byte(8'd0, 1'b1, 1'b1);
        break;
      end
      put_tx_byte(8'h55, 1'b1, 1'b0);
    end
    if (cut_at < 0) begin
      put_tx_byte(smd, 1'b1, 1'b0);
      if (smd == SMD_E || (pick >= 45 && pick < 75)) tx_kinds.push_back(tx_pmac_now);
      for (int i = 0; i < 8 + int'(rnd(30)); i++) put_tx_byte(8'(rnd(256)), 1'b1, 1'b0);
    end
    for (int i = 0; i < 12 + int'(rnd(8)); i++) put_tx_byte(8'd0, 1'b0, 1'b0);
    tx_frames++;
  endtask

  // Writer, paced to IN_FLIGHT entries like the codec
  wire             txf_wr_full;
  wire [  PTR_W:0] txf_wr_level;
  wire             txf_wr_in_reset;
  wire [  PTR_W:0] txf_wr_ptr;
  wire             txf_wr_vis_valid;
  wire [  PTR_W:0] txf_wr_vis_ptr;
  wire             txf_rd_en;
  wire [ENT_W-1:0] txf_rd_data;
  wire             txf_rd_empty;
  wire             txf_rd_in_reset;
  logic            txf_wr_en;
  logic [ENT_W-1:0] txf_wr_data;
  logic            txf_pmac;
  logic            tx_room_q;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) tx_room_q <= 1'b0;
    else tx_room_q <= !txf_wr_in_reset && (int'(txf_wr_level) + int'(txf_wr_en) < IN_FLIGHT);
  end

  // The write is decided between edges, so the queue is only touched by procedural code.
  initial begin
    txf_wr_en   = 1'b0;
    txf_wr_data = '0;
    txf_pmac    = 1'b0;
  end

  always @(negedge clk_core) begin
    if (tx_ents.size() == 0 && run && init_done) build_tx_burst();
    txf_wr_en   <= tx_room_q && init_done && (tx_ents.size() != 0) && !txf_wr_in_reset;
    txf_wr_data <= (tx_ents.size() != 0) ? tx_ents[0] : '0;
    if (tx_pmacs.size() != 0) txf_pmac <= tx_pmacs[0];
  end

  always @(posedge clk_core) begin
    if (txf_wr_en) begin
      void'(tx_ents.pop_front());
      void'(tx_pmacs.pop_front());
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  icn_cdc_fifo #(
      .WIDTH(ENT_W),
      .PTR_W(PTR_W)
  ) u_tx_fifo (
      .wr_clk      (clk_core),
      .wr_rst_n    (rst_core_n),
      .wr_flush    (1'b0),
      .wr_en       (txf_wr_en),
      .wr_data     (txf_wr_data),
      .wr_full     (txf_wr_full),
      .wr_level    (txf_wr_level),
      .wr_in_reset (txf_wr_in_reset),
      .wr_ptr      (txf_wr_ptr),
      .wr_vis_valid(txf_wr_vis_valid),
      .wr_vis_ptr  (txf_wr_vis_ptr),
      .rd_clk      (tx_clk),
      .rd_rst_n    (rst_tx_n),
      .rd_flush    (1'b0),
      .rd_en       (txf_rd_en),
      .rd_data     (txf_rd_data),
      .rd_empty    (txf_rd_empty),
      .rd_level    (),
      .rd_in_reset (txf_rd_in_reset),
      .rd_ptr      (),
      .rd_vis_valid(),
      .rd_vis_ptr  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [LANE_W-1:0] txd;
  logic              tx_en;
  logic              tx_er;
  logic              tx_underrun;

  icn_mac_tx_line #(
      .DATA_W(LANE_W)
  ) u_tx_line (
      .tx_clk       (tx_clk),
      .rst_tx_n     (rst_tx_n),
      .kill         (!init_done),
      .fifo_empty   (txf_rd_empty),
      .fifo_in_reset(txf_rd_in_reset),
      .fifo_rd_data (txf_rd_data),
      .fifo_rd_en   (txf_rd_en),
      .txd          (txd),
      .tx_en        (tx_en),
      .tx_er        (tx_er),
      .underrun     (tx_underrun)
  );

  // PHY: sample on the rising edge and find the delimiter, the first byte that is not 55
  expect_t tx_expect[$];
  bit      tx_in_burst = 1'b0;
  bit      tx_found;
  bit      tx_lane;
  logic [3:0] tx_low;

  always @(posedge tx_clk) begin
    if (!tx_en) begin
      tx_in_burst = 1'b0;
    end else begin
      logic [7:0] value;
      bit whole;
      if (!tx_in_burst) begin
        tx_in_burst = 1'b1;
        tx_found    = 1'b0;
        tx_lane     = 1'b0;
      end
      if (tx_er) tx_found = 1'b1;
      whole = 1'b0;
      if (SPUR) begin
        if (!tx_lane) tx_low = txd[3:0];
        else begin
          value = {txd[3:0], tx_low};
          whole = 1'b1;
        end
        tx_lane = !tx_lane;
      end else begin
        value = 8'(txd);
        whole = 1'b1;
      end
      if (whole && !tx_found && value != 8'h55) begin
        tx_found = 1'b1;
        if (value == SMD_E || value == SMD_S[0] || value == SMD_S[1] || value == SMD_S[2] ||
            value == SMD_S[3]) begin
          if (tx_kinds.size() == 0) fail("transmit delimiter that no burst sent");
          else tx_expect.push_back('{longint'($time), tx_kinds.pop_front() ? MARK_START : MARK_EXPRESS});
        end
      end
    end
  end

  always @(posedge tx_clk) if (tx_underrun && init_done) fail("transmit FIFO ran dry");

  // ---------------------------------------------------------------------------------------
  // Timestamp unit

  wire        rx_ts_cap;
  wire        rx_ts_cap_kind;
  wire        rx_ts_valid;
  wire        rx_ts_kind;
  wire [47:0] rx_ts_sec;
  wire [29:0] rx_ts_ns;
  wire        tx_ts_pending;
  wire        tx_ts_valid;
  wire        tx_ts_kind;
  wire [47:0] tx_ts_sec;
  wire [29:0] tx_ts_ns;

  icn_ts_port #(
      .LANE_W (LANE_W),
      .PTR_W  (PTR_W),
      .LINE_PS(LINE_PS)
  ) u_dut (
      .clk              (clk_core),
      .rst_n            (rst_core_n),
      .ptp_time_sec     (ptp_sec),
      .ptp_time_ns      (ptp_ns),
      .ptp_time_frac    (ptp_frac),
      .cfg_rx_latency   (rx_latency),
      .cfg_tx_latency   (tx_latency),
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
      .tx_fifo_pmac     (txf_pmac),
      .rx_ts_cap        (rx_ts_cap),
      .rx_ts_cap_kind   (rx_ts_cap_kind),
      .rx_ts_valid      (rx_ts_valid),
      .rx_ts_kind       (rx_ts_kind),
      .rx_ts_sec        (rx_ts_sec),
      .rx_ts_ns         (rx_ts_ns),
      .tx_ts_pending    (tx_ts_pending),
      .tx_ts_valid      (tx_ts_valid),
      .tx_ts_kind       (tx_ts_kind),
      .tx_ts_sec        (tx_ts_sec),
      .tx_ts_ns         (tx_ts_ns)
  );

  // ---------------------------------------------------------------------------------------
  // Scoreboard

  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
    logic        kind;
  } stamp_t;

  stamp_t rx_got[$];
  stamp_t tx_got[$];
  int     rx_caps;
  int     rx_stamps;

  always @(posedge clk_core) begin
    if (rx_ts_valid) rx_got.push_back('{rx_ts_sec, rx_ts_ns, rx_ts_kind});
    if (rx_ts_valid) rx_stamps++;
    if (tx_ts_valid) tx_got.push_back('{tx_ts_sec, tx_ts_ns, tx_ts_kind});
    if (rx_ts_cap) rx_caps++;
  end

  // Compare one timestamp with the PHY's record. The PHY latency moves the reference away from
  // the line: earlier on receive, later on transmit.
  task automatic check_one(string dir, stamp_t got, expect_t want, real latency_ns);
    longint ref_sec;
    real    ref_ns;
    real    err;
    logic   want_kind;
    want_kind = (want.kind == MARK_START);
    if (got.kind !== want_kind)
      fail($sformatf("%s kind %0d, expected %0d for the delimiter at %0d ps", dir, got.kind,
                     want_kind, want.at_ps));
    if (ptp_set_distance(want.at_ps) < 3_000_000) begin
      skipped++;
      return;
    end
    ptp_at(want.at_ps, ref_sec, ref_ns);
    ts_shift(ref_sec, ref_ns, (dir == "rx") ? -latency_ns : latency_ns, ref_sec, ref_ns);
    err = ts_error_ns(longint'(got.sec), longint'(got.ns), ref_sec, ref_ns);
    if (err > 2.5 || err < -2.5)
      fail($sformatf("%s timestamp %0d.%09d is %0.3f ns from %0d.%012.3f (delimiter at %0d ps)",
                     dir, got.sec, got.ns, err, ref_sec, ref_ns, want.at_ps));
    if (dir == "rx") begin
      if ((err < 0 ? -err : err) > worst_rx_ns) worst_rx_ns = (err < 0 ? -err : err);
      rx_checked++;
    end else begin
      if ((err < 0 ? -err : err) > worst_tx_ns) worst_tx_ns = (err < 0 ? -err : err);
      tx_checked++;
    end
  endtask

  always @(negedge clk_core) begin
    while (rx_got.size() != 0 && rx_expect.size() != 0)
      check_one("rx", rx_got.pop_front(), rx_expect.pop_front(), real'(rx_latency) / 65536.0);
    while (tx_got.size() != 0 && tx_expect.size() != 0)
      check_one("tx", tx_got.pop_front(), tx_expect.pop_front(), real'(tx_latency) / 65536.0);
  end

  // Timestamps the PHY never asked for, or delimiters without one, show up once traffic stops.
  initial begin
    wait (run);
    wait (!run);
    while (rx_busy || tx_ents.size() != 0 || tx_en) #(LINE_PS);
    #(40 * LINE_PS);
    if (rx_got.size() != 0) fail($sformatf("%0d receive timestamps without a delimiter", rx_got.size()));
    if (rx_expect.size() != 0)
      fail($sformatf("%0d received delimiters without a timestamp", rx_expect.size()));
    if (tx_got.size() != 0) fail($sformatf("%0d transmit timestamps without a delimiter", tx_got.size()));
    if (tx_expect.size() != 0)
      fail($sformatf("%0d sent delimiters without a timestamp", tx_expect.size()));
    if (rx_caps != rx_stamps)
      fail($sformatf("%0d receive captures but %0d timestamps", rx_caps, rx_stamps));
    $display("%m: %s at %0.1f ppm rx, %0.1f ppm tx, latencies %0.3f / %0.3f ns: %0d rx and %0d tx timestamps checked, %0d skipped near a time set, %0d errors",
             SPUR ? "spur" : "trunk", rx_ppm, tx_ppm, real'(rx_latency) / 65536.0,
             real'(tx_latency) / 65536.0, rx_checked, tx_checked, skipped, errors);
    drained = 1'b1;
  end

endmodule
