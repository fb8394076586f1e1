// Shaper window of a line port against the bursts on its PHY transmit pins
`timescale 1ns / 1ps

module wire_window_check #(
    parameter int    W       = 4,
    parameter real   LINE_NS = 400.0,
    // read pointer crossing into the core, and the error allowed on a window's length
    parameter real   LAT_NS  = 15.0,
    parameter real   TOL_NS  = 5.0,
    parameter string NAME    = "port"
) (
    input logic         clk_core,
    input logic         enable,
    input logic         tx_clk,
    input logic         tx_en,
    input logic         tx_er,
    input logic [W-1:0] txd,
    input logic         tx_in_reset,
    input logic         tx_active,
    input logic         tx_pre
);

  localparam int L = 8 / W;
  localparam real IDLE_NS = 24.0 * LINE_NS * L;
  localparam real BACK_TO_BACK_NS = 16.0 * LINE_NS * L;

  int      n_checked = 0;
  int      n_express = 0;
  int      n_pre = 0;
  int      n_vr = 0;
  int      n_after_idle = 0;
  int      n_back_to_back = 0;
  int      n_skipped = 0;

  // Window edges in the core domain
  typedef struct {
    realtime t;
    bit      active;
    bit      pre;
  } edge_t;

  edge_t   edges[$];
  bit      active_q = 1'b0;
  bit      pre_q = 1'b0;
  realtime reset_t = -1.0e9;

  always @(posedge clk_core) begin
    if (tx_in_reset) reset_t = $realtime;
    if (tx_active !== active_q || tx_pre !== pre_q) begin
      edges.push_back('{$realtime, tx_active, tx_pre});
      active_q = tx_active;
      pre_q    = tx_pre;
    end
  end

  // Bursts on the pins
  realtime rise_t = 0.0;
  realtime last_end_t = -1.0e9;
  realtime edge_t_q = 0.0;
  bit      in_burst = 1'b0;
  bit      burst_er = 1'b0;
  int      lane = 0;
  bit [7:0] byte_q;
  byte unsigned smd;
  bit      smd_seen = 1'b0;

  always @(posedge tx_clk) edge_t_q = $realtime;

  always @(negedge tx_clk) begin
    if (tx_en) begin
      if (!in_burst) begin
        in_burst = 1'b1;
        rise_t   = edge_t_q;
        burst_er = 1'b0;
        lane     = 0;
        smd_seen = 1'b0;
      end
      if (tx_er) burst_er = 1'b1;
      byte_q[W*lane+:W] = txd;
      if (lane == L - 1) begin
        lane = 0;
        if (!smd_seen && byte_q != 8'h55) begin
          smd      = byte_q;
          smd_seen = 1'b1;
        end
      end else begin
        lane++;
      end
    end else if (in_burst) begin
      in_burst = 1'b0;
      // the declarations take their values now, before the call starts
      fork
        automatic realtime t_start = rise_t;
        automatic realtime t_end = edge_t_q;
        automatic realtime prev_end = last_end_t;
        automatic bit bad = burst_er || !smd_seen;
        automatic byte unsigned delim = smd;
        check_burst(t_start, t_end, prev_end, bad, delim);
      join_none
      last_end_t = edge_t_q;
    end
  end

  function automatic void fail(string msg);
    $display("TEST FAILED: %s: %s (at %0t)", NAME, msg, $realtime);
    $fatal(1, msg);
  endfunction

  // A reader's mPacket must show one window from its first to its last lane on the pins, and
  // a verify or respond none. Bursts that end in tx_er or meet a FIFO reset are left out.
  task automatic check_burst(realtime t_start, realtime t_end, realtime prev_end, bit bad,
                             byte unsigned delim);
    bit vr = (delim == 8'h07) || (delim == 8'h19);
    bit pre = (delim inside {8'hE6, 8'h4C, 8'h7F, 8'hB3, 8'h61, 8'h52, 8'h9E, 8'h2A});
    edge_t mine[$];
    #(LAT_NS + 1.0);
    while (edges.size() != 0 && edges[0].t <= t_end + LAT_NS) mine.push_back(edges.pop_front());
    // a line half reset reaches the write half a few core cycles after the pins go idle
    #(4.0 * LAT_NS);
    if (!enable || bad || reset_t >= t_start - LAT_NS) begin
      n_skipped++;
      return;
    end
    n_checked++;
    if (vr) begin
      n_vr++;
      if (mine.size() != 0)
        fail($sformatf("window during a verify or respond on the wire from %0t to %0t",
                       t_start, t_end));
      return;
    end
    if (pre) n_pre++;
    else n_express++;
    if (t_start - prev_end > IDLE_NS) n_after_idle++;
    if (t_start - prev_end < BACK_TO_BACK_NS) n_back_to_back++;
    if (mine.size() != 2 || !mine[0].active || mine[1].active) begin
      fail($sformatf("%0d window edges for the mPacket %02x on the wire from %0t to %0t",
                     mine.size(), delim, t_start, t_end));
      return;
    end
    if (mine[0].pre != pre || mine[1].pre)
      fail($sformatf("sts_tx_pre %0b for the mPacket %02x", mine[0].pre, delim));
    if (mine[0].t < t_start || mine[0].t > t_start + LAT_NS)
      fail($sformatf("window opens at %0t for the mPacket %02x on the wire from %0t", mine[0].t,
                     delim, t_start));
    if (mine[1].t < t_end || mine[1].t > t_end + LAT_NS)
      fail($sformatf("window closes at %0t for the mPacket %02x on the wire until %0t",
                     mine[1].t, delim, t_end));
    if ((mine[1].t - mine[0].t) < (t_end - t_start) - TOL_NS ||
        (mine[1].t - mine[0].t) > (t_end - t_start) + TOL_NS)
      fail($sformatf("window of %0.1f ns for the mPacket %02x of %0.1f ns on the wire",
                     mine[1].t - mine[0].t, delim, t_end - t_start));
  endtask

  // Results for the testbench's end of test
  function automatic string summary();
    return $sformatf("%0d windows checked (%0d express, %0d preemptable, %0d after an idle line, %0d back to back), %0d verify or respond, %0d left out",
                     n_checked - n_vr, n_express, n_pre, n_after_idle, n_back_to_back, n_vr,
                     n_skipped);
  endfunction

endmodule
