// MII PHY model for one spur
`timescale 1ns/1ps

module mii_phy #(
  parameter int PORT = 0
) (
  output logic       rx_clk,
  output logic [3:0] rxd,
  output logic       rx_dv,
  output logic       rx_er,
  output logic       tx_clk,
  input  logic [3:0] txd,
  input  logic       tx_en,
  input  logic       tx_er,
  input  logic       tx_rst_n,
  input  logic       rx_rst_n,
  input  logic       core_rst_n
);
  import tb_pkg::*;

  localparam real HALF_NS = 200.0;

  port_agent ag;
  bit        tx_held;

  initial begin
    ag = agent(PORT);
    rx_clk = 0;
    tx_clk = 0;
    rxd = 0;
    rx_dv = 0;
    rx_er = 0;
  end

  // Receive clock
  initial begin : rx_clock
    real t;
    #0.001;
    t = $realtime + ag.rx_phase;
    forever begin
      t += HALF_NS * (1.0 + ag.rx_ppm * 1.0e-6);
      #((rx_clk ? core_edge(t) : t) - $realtime);
      if (rx_clk == 0 && ag.rx_hold) begin
        while (ag.rx_hold) #(HALF_NS);
        t = $realtime;
      end
      rx_clk = ~rx_clk;
    end
  end

  // Transmit clock
  initial begin : tx_clock
    real t;
    #0.001;
    t = $realtime + ag.tx_phase;
    forever begin
      t += HALF_NS * (1.0 + ag.tx_ppm * 1.0e-6);
      #((tx_clk ? core_edge(t) : t) - $realtime);
      if (tx_clk == 0 && ag.tx_hold) begin
        tx_held = 1;
        while (ag.tx_hold) #(HALF_NS);
        t = $realtime;
      end
      tx_clk = ~tx_clk;
    end
  end

  // Receive driver
  bit      need_start, rx_reset_seen, core_down_seen;
  realtime start_time;
  line_item current;

  always @(negedge rx_rst_n) rx_reset_seen = 1;

  // Receive clock edges since the end of a receive reset and since the end of the reset walk
  int edges_after_reset = 1000;
  int edges_after_walk = 1000;

  always @(posedge rx_clk) begin
    edges_after_reset = !rx_rst_n ? 0 : edges_after_reset < 1000 ? edges_after_reset + 1 : 1000;
    edges_after_walk = core_down ? 0 : edges_after_walk < 1000 ? edges_after_walk + 1 : 1000;
  end

  // Called on the falling edge that drives the first symbol, which is sampled on the next edge
  function automatic void mark_start(line_item item);
    int reset_index = edges_after_reset + 1;
    int walk_index = edges_after_walk + 1;
    item.start_index = item.after_walk ? walk_index : reset_index;
    item.maybe_lost = rx_rst_n && !core_down &&
                      (reset_index <= RX_RECOVERY_CYCLES || walk_index <= RX_RECOVERY_CYCLES);
  endfunction

  // Waits so that the first symbol is sampled on edge start_edge after the recovery point
  task automatic wait_start_edge(line_item item);
    if (item.start_edge <= 0) return;
    forever begin
      @(negedge rx_clk);
      if (item.after_walk ? (!core_down && edges_after_walk == item.start_edge - 2)
                          : (rx_rst_n && edges_after_reset == item.start_edge - 2)) break;
    end
  endtask

  task automatic put_nibble(logic [3:0] value, logic error);
    @(negedge rx_clk);
    rxd = value;
    rx_dv = 1;
    rx_er = error;
    if (core_down) core_down_seen = 1;
    if (need_start) begin
      mark_start(current);
      @(posedge rx_clk);
      start_time = $realtime;
      need_start = 0;
    end
  endtask

  task automatic put_byte(logic [7:0] value, logic error);
    put_nibble(value[3:0], error);
    put_nibble(value[7:4], 0);
  endtask

  // Preamble and delimiter nibbles, with the item's faults placed by symbol number
  int       header_symbol;
  bit       header_er;
  line_item no_faults = new();

  task automatic header_nibble(logic [3:0] value, line_item item);
    if (header_symbol == item.pre_stop_at) begin
      ag.rx_hold = 1;
      #(item.stop_ns);
      ag.rx_hold = 0;
    end
    put_nibble(value, header_symbol == item.pre_er_at);
    if (header_symbol == item.pre_er_at) header_er = 1;
    header_symbol++;
  endtask

  task automatic header_byte(logic [7:0] value, line_item item);
    header_nibble(value[3:0], item);
    header_nibble(value[7:4], item);
  endtask

  realtime t_last_sample;

  // The SFD's last nibble is sampled on the rising edge after the falling edge that drove it
  bit sfd_pending;

  always @(posedge rx_clk) if (sfd_pending) begin
    sfd_pending = 0;
    current.t_sfd = $realtime;
    current.t_medium = $realtime - ag.rx_latency;
  end

  task automatic end_burst();
    @(posedge rx_clk);
    t_last_sample = $realtime;
    @(negedge rx_clk);
    rx_dv = 0;
    rx_er = 0;
    rxd = 0;
    @(posedge rx_clk);
  endtask

  task automatic wait_gap(int ipg);
    repeat (2 * ipg - 1) @(negedge rx_clk);
  endtask

  task automatic drive(line_item item);
    int count = item.cut_at >= 0 && item.cut_at < item.data.size() ? item.cut_at : item.data.size();
    int flags = item.flags;
    int sent = 0;
    bit reset_at_start;

    if (item.start_at > $realtime) #(item.start_at - $realtime);
    wait_start_edge(item);
    reset_at_start = !rx_rst_n;
    current = item;
    need_start = 1;
    rx_reset_seen = 0;
    core_down_seen = core_down;

    for (int i = 0; i < item.garbage; i++) begin
      put_nibble(4'h0, 0);
      put_nibble(4'hF, 0);
    end
    header_symbol = 0;
    header_er = 0;
    for (int i = 0; i < item.preamble; i++) header_byte(8'h55, item);
    if (!item.no_sfd) begin
      header_byte(8'hD5, item);
      sfd_pending = 1;
    end
    if (header_er) flags |= tb_model::LF_RX_ER;
    item.t_start = start_time;

    for (int i = 0; i < count; i++) begin
      if (i == item.stop_clk_at) begin
        ag.rx_hold = 1;
        #(item.stop_ns);
        ag.rx_hold = 0;
        if (item.end_after_stop) break;
      end
      put_nibble(item.data[i][3:0], i == item.rx_er_at);
      put_nibble(item.data[i][7:4], 0);
      if (i == item.rx_er_at) flags |= tb_model::LF_RX_ER;
      sent++;
    end
    item.sent_bytes = sent;
    if (item.odd_nibble) begin
      put_nibble(4'h0, 0);
      flags |= tb_model::LF_DRIBBLE;
    end
    end_burst();
    item.t_last = t_last_sample;

    if (item.no_sfd || item.garbage > 0) flags |= tb_model::LF_NO_SFD;
    if (core_down_seen || core_down || reset_at_start) flags |= tb_model::LF_LOST;
    else if (rx_reset_seen) flags |= tb_model::LF_RX_RESET;
    if (item.mm == MM_RAW) raw_done(item, flags);
    else tb_model::rx(PORT, item, flags);

    wait_gap(item.ipg);
  endtask

  `include "phy_mm.svh"

  initial begin : rx_driver
    line_item item;
    #0.002;
    forever begin
      while (!ag.has_work()) #100;
      if (ag.respond_req > 0) begin
        ag.respond_req--;
        send_control(tb_mm::ICN_SMD_R);
        ag.responds_sent++;
        ag.t_respond = t_last_sample;
        continue;
      end
      if (ag.verify_req > 0) begin
        ag.verify_req--;
        send_control(tb_mm::ICN_SMD_V);
        ag.verifies_sent++;
        continue;
      end
      item = ag.express.size() != 0 ? ag.express.pop_front() : ag.ingress.pop_front();
      debug($sformatf("port %0d: driving %0d bytes %s", PORT, item.data.size(), hex(item.data)));
      if (item.mm == MM_PREEMPT && ag.mm_active) drive_preempt(item);
      else drive(item);
      item.done = 1;
      ag.queued--;
    end
  end

  // Transmit monitor
  logic [3:0] nibbles[$];
  bit         in_frame, saw_er, saw_hold, saw_reset;
  int         idle_clocks = 1000;
  realtime    t_rise, t_first;

  int         core_reset_clocks, after_hold, first_er;
  realtime    t_sym[$];

  always @(posedge tx_en) t_rise = $realtime;

  always @(negedge tx_rst_n) begin
    if (in_frame) saw_reset = 1;
    tb_mm::egress_reset(PORT);
  end

  always @(negedge core_rst_n) begin
    if (in_frame) saw_reset = 1;
    tb_mm::egress_reset(PORT);
  end

  always @(posedge tx_clk) begin
    if (!tx_rst_n && tx_en) fail($sformatf("port %0d: tx_en high during transmit reset", PORT));
    core_reset_clocks = core_rst_n ? 0 : core_reset_clocks + 1;
    if (core_reset_clocks > 4 && tx_en) fail($sformatf("port %0d: tx_en high during core reset", PORT));
    if (tx_held) begin
      tx_held = 0;
      if (in_frame) begin
        saw_hold = 1;
        after_hold = 0;
      end
    end
    if (tx_en) begin
      if (!in_frame) begin
        in_frame = 1;
        t_first = $realtime;
        ag.tx_starts++;
        ag.tx_first = t_first;
        nibbles.delete();
        t_sym.delete();
        saw_er = 0;
        saw_hold = 0;
        saw_reset = 0;
        if (ag.check_ipg && idle_clocks < 24)
          fail($sformatf("port %0d: gap of %0d nibbles before a frame", PORT, idle_clocks));
      end
      if (saw_hold) begin
        after_hold++;
        // The symbol presented when the clock stopped is sampled at the first edge after it
        // returns; anything later without tx_er is the rest of the old frame.
        if (!tx_er && after_hold > 1)
          fail($sformatf("port %0d: rest of a frame sent after its transmit clock stopped", PORT));
        else if (after_hold == 16)
          fail($sformatf("port %0d: burst still going 16 clocks after its transmit clock came back", PORT));
      end
      if (tx_er && !saw_er) first_er = nibbles.size();
      if (t_sym.size() < 48) t_sym.push_back($realtime);
      nibbles.push_back(txd);
      if (tx_er) saw_er = 1;
      ag.last_tx_activity = $realtime;
    end else begin
      if (in_frame) begin
        in_frame = 0;
        finish_frame();
        idle_clocks = 0;
      end
      if (tx_er) fail($sformatf("port %0d: tx_er without tx_en", PORT));
      if (idle_clocks < 1000) idle_clocks++;
    end
  end

  function automatic void finish_frame();
    egress_record rec = new();
    octets_t all;
    realtime t_byte[$];
    int sfd = -1;
    rec.port = PORT;
    rec.t_rise = t_rise;
    rec.t_start = t_first;
    rec.t_end = $realtime;
    rec.tx_er = saw_er;
    rec.abandoned = saw_reset || saw_hold;
    rec.odd_nibble = nibbles.size() % 2;
    // Nibbles from the first tx_er on carry no frame data
    if (saw_er) nibbles = nibbles[0:first_er - 1];
    for (int i = 0; i + 1 < nibbles.size(); i += 2) begin
      logic [7:0] b = {nibbles[i+1], nibbles[i]};
      all.push_back(b);
      if (i < t_sym.size()) t_byte.push_back(t_sym[i]);
      if (sfd < 0 && b == 8'hD5) sfd = i / 2;
      else if (sfd >= 0) rec.data.push_back(b);
    end
    rec.preamble_ok = sfd == 7;
    for (int i = 0; i < 14 && i < nibbles.size(); i++) if (nibbles[i] != 4'h5) rec.preamble_ok = 0;
    if (sfd >= 0 && 2 * sfd + 1 < t_sym.size()) begin
      rec.t_sfd = t_sym[2 * sfd + 1];
      rec.t_medium = rec.t_sfd + ag.tx_latency;
    end

    void'(tb_mm::monitor::egress(PORT, all, rec, t_byte));
    to_model(rec, all);
  endfunction

  // Bursts with the SFD after seven preamble bytes go to the model as frames, every other one
  // as an mPacket with the bytes after its delimiter
  function automatic void to_model(egress_record rec, octets_t all);
    int pre = 0;
    while (pre < all.size() && all[pre] == 8'h55) pre++;
    if (pre >= all.size() || all[pre] == 8'hD5 && pre == 7) tb_model::egress(rec);
    else begin
      rec.data = tb_mm::slice(all, pre + 1, all.size() - pre - 1);
      tb_model::egress_mpacket(rec, all[pre], pre);
    end
  endfunction

endmodule
