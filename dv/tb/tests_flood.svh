// Short mPacket flood on both trunks of tb_env

  // Idle byte times after every burst of the flood, the least a partner may leave
  localparam int FLOOD_GAP = 12;

  // Flood kinds
  localparam int FK_RUNT      = 0;   // SFD frame of 1 to 63 bytes
  localparam int FK_BAD_SMD   = 1;   // unknown delimiter
  localparam int FK_BAD_COUNT = 2;   // SMD-C whose fragment count byte is none of the four codes
  localparam int FK_START     = 3;   // start fragment with a good mCRC
  localparam int FK_NEXT      = 4;   // continuation of the open frame with the right counts
  localparam int FK_WRONG     = 5;   // continuation with a wrong frame or fragment count
  localparam int FK_ORPHAN    = 6;   // continuation with no frame open
  localparam int FK_BAD_MCRC  = 7;   // fragment with a corrupted mCRC
  localparam int FK_FINAL     = 8;   // final fragment, the frame is whole
  localparam int FK_WHOLE     = 9;   // valid frame in one burst, SFD or SMD-S
  localparam int FK_FRAGMENTS = 10;  // valid frame in 2 to 6 fragments
  localparam int FK_COUNT     = 11;

  localparam int FLOOD_WEIGHT[FK_COUNT] = '{12, 8, 6, 16, 18, 8, 8, 6, 6, 6, 6};

  // Simulated flood per trunk in us when +flood_us is not given
  localparam real FLOOD_US = 2500.0;

  // Storms: both trunks at once send bursts of 1 to 3 data bytes after a single preamble byte,
  // each followed by one idle byte. That is the shortest burst the receive path takes, far
  // below what a conforming partner sends, and each one raises one or two counter events.
  localparam int FLOOD_STORMS = 10;
  localparam int FLOOD_STORM_BURSTS = 2000;
  localparam int FLOOD_STORM_GAP = 1;
  localparam int FLOOD_STORM_PREAMBLE = 1;

  int flood_count[NUM_PORTS][FK_COUNT];
  int flood_bursts[NUM_PORTS];
  int flood_storm_bursts[NUM_PORTS];
  int flood_gap = FLOOD_GAP;
  int flood_preamble;
  int flood_storm_gap = FLOOD_STORM_GAP;
  int flood_storm_preamble = FLOOD_STORM_PREAMBLE;
  int flood_storms = FLOOD_STORMS;
  realtime flood_t_start, flood_t_end;
  bit flood_polling;
  int flood_polls;

  function string flood_kind_name(int kind);
    case (kind)
      FK_RUNT:      return "runt";
      FK_BAD_SMD:   return "bad_smd";
      FK_BAD_COUNT: return "bad_count";
      FK_START:     return "start";
      FK_NEXT:      return "next";
      FK_WRONG:     return "wrong";
      FK_ORPHAN:    return "orphan";
      FK_BAD_MCRC:  return "bad_mcrc";
      FK_FINAL:     return "final";
      FK_WHOLE:     return "whole";
      default:      return "fragments";
    endcase
  endfunction

  function int flood_pick();
    int total = 0;
    int at;
    foreach (FLOOD_WEIGHT[k]) total += FLOOD_WEIGHT[k];
    at = gen.range(0, total - 1);
    foreach (FLOOD_WEIGHT[k]) begin
      if (at < FLOOD_WEIGHT[k]) return k;
      at -= FLOOD_WEIGHT[k];
    end
    return FK_RUNT;
  endfunction

  // Runs of one kind, up to 200 long, build up the events of that kind in the switch
  function int flood_run(int kind);
    int pick = gen.range(0, 99);
    if (kind == FK_FINAL || kind == FK_WHOLE || kind == FK_FRAGMENTS) return 1;
    if (kind == FK_NEXT) return gen.range(1, 4);
    if (pick < 60) return 1;
    if (pick < 85) return gen.range(2, 8);
    if (pick < 95) return gen.range(9, 40);
    return gen.range(41, 200);
  endfunction

  // Fragment data: the minimum fragment or a few bytes
  function int flood_size();
    return gen.chance(30) ? tb_mm::min_fragment(0) : gen.range(2, 8);
  endfunction

  function octets_t flood_bytes(int count);
    octets_t data;
    repeat (count) data.push_back(8'(gen.next()));
    return data;
  endfunction

  function bit flood_code_known(logic [7:0] code);
    if (code == tb_mm::ICN_PREAMBLE || code == tb_mm::ICN_SMD_E || code == tb_mm::ICN_SMD_V ||
        code == tb_mm::ICN_SMD_R)
      return 1;
    return tb_mm::index_of(code, tb_mm::SMD_S) >= 0 || tb_mm::index_of(code, tb_mm::SMD_C) >= 0;
  endfunction

  // Delimiter, fragment count byte (count_code < 0: none), data and its mCRC, corrupted or left out
  function line_item flood_mpacket(logic [7:0] smd, int count_code, octets_t data, bit bad_crc = 0,
                                   bit no_crc = 0);
    line_item item = new();
    logic [31:0] crc = tb_mm::mcrc_of(data, 0, data.size());
    if (bad_crc) crc ^= 32'h0000_0100;
    item.data.push_back(smd);
    if (count_code >= 0) item.data.push_back(count_code[7:0]);
    foreach (data[i]) item.data.push_back(data[i]);
    if (!no_crc) for (int i = 0; i < 4; i++) item.data.push_back(crc[8*i +: 8]);
    item.mm = MM_RAW;
    item.no_sfd = 1;
    item.preamble = flood_preamble > 0 ? flood_preamble : count_code >= 0 ? 6 : 7;
    item.ipg = flood_gap;
    return item;
  endfunction

  function line_item flood_frame_item(octets_t data);
    line_item item = item_of(data, flood_gap);
    item.mm = MM_EXPRESS;
    if (flood_preamble > 0) item.preamble = flood_preamble;
    return item;
  endfunction

  // A valid frame for the other trunk, or now and then a short one for a spur, which stays far
  // below a spur's line rate
  function octets_t flood_frame(int port, int max_length, int index);
    int other = port == NUM_SPUR ? NUM_SPUR + 1 : NUM_SPUR;
    logic [47:0] sa = mac_of(port, 200 + index % 8);
    if (gen.range(0, 63) == 0)
      return make_frame(sink_of(gen.range(0, PRESENT_SPURS - 1)), sa, gen.range(64, 128), -1, 0, 0, 16'h88B5, gen);
    if (gen.chance(50))
      return make_frame(sink_of(other), sa, gen.range(64, max_length), 1, EXPRESS_PCP, 0, 16'h88B5, gen);
    return make_frame(sink_of(other), sa, gen.range(64, max_length), -1, 0, 0, 16'h88B5, gen);
  endfunction

  function realtime flood_storm_at(int storm);
    return flood_t_start + (real'(storm) + 0.5) * (flood_t_end - flood_t_start) / real'(flood_storms);
  endfunction

  task flood_put(int port, line_item item);
    flood_bursts[port]++;
    send_item(port, item);
    while (agent(port).queued > 4) #40;
  endtask

  // The flood of one trunk. The partner side follows the receive rules only to choose what to
  // send next; tb_mm and the model decide every outcome on their own.
  task flood_trunk(int port);
    int frame_count = 0;
    bit open = 0;
    int open_fc, next_frag, sent;
    octets_t frame;
    int kind, run = 0;
    int index = 0;
    int storm = 0;
    int storm_left = 0;

    while ($realtime < flood_t_end || open) begin
      line_item item;
      int size;
      bit dense = 0;

      if (storm < flood_storms && $realtime >= flood_storm_at(storm)) begin
        storm_left = FLOOD_STORM_BURSTS;
        storm++;
      end
      if ($realtime >= flood_t_end) kind = FK_FINAL;
      else if (storm_left > 0) begin
        int pick = gen.range(0, 3);
        storm_left--;
        dense = 1;
        kind = pick == 0 ? FK_START : pick == 1 ? FK_ORPHAN : pick == 2 ? FK_RUNT : FK_BAD_SMD;
      end else if (run == 0) begin
        kind = flood_pick();
        run = flood_run(kind);
      end
      if (!dense) run--;

      // Kinds that need an open frame, or none, change to their nearest kind
      if (!open && (kind == FK_NEXT || kind == FK_FINAL)) kind = FK_START;
      if (!open && kind == FK_WRONG) kind = FK_ORPHAN;
      if (open && kind == FK_ORPHAN) kind = FK_WRONG;
      if (kind == FK_NEXT && frame.size() - sent - 5 < 2) kind = FK_FINAL;

      case (kind)
        FK_RUNT: begin
          octets_t data = flood_bytes(dense ? gen.range(1, 3) : gen.range(1, 59));
          if (!dense && gen.chance(50)) append_fcs(data);
          item = flood_frame_item(data);
        end

        FK_BAD_SMD: begin
          logic [7:0] code;
          do code = 8'(gen.next()); while (flood_code_known(code));
          item = flood_mpacket(code, -1, flood_bytes(dense ? gen.range(1, 2) : gen.range(2, 8)), 0, dense || gen.chance(30));
        end

        FK_BAD_COUNT: begin
          logic [7:0] code;
          do code = 8'(gen.next()); while (tb_mm::index_of(code, tb_mm::FRAG_CODE) >= 0);
          item = flood_mpacket(tb_mm::SMD_C[gen.range(0, 3)], int'(code), flood_bytes(gen.range(2, 8)));
        end

        FK_START: begin
          frame = flood_frame(port, 600, index++);
          size = dense ? 2 : flood_size();
          if (size > frame.size() - 5) size = frame.size() - 5;
          item = flood_mpacket(tb_mm::SMD_S[frame_count], -1, tb_mm::slice(frame, 0, size));
          open = 1;
          open_fc = frame_count;
          frame_count = (frame_count + 1) % 4;
          next_frag = 0;
          sent = size;
        end

        FK_NEXT: begin
          size = flood_size();
          if (size > frame.size() - sent - 5) size = frame.size() - sent - 5;
          item = flood_mpacket(tb_mm::SMD_C[open_fc], int'(tb_mm::FRAG_CODE[next_frag]), tb_mm::slice(frame, sent, size));
          next_frag = (next_frag + 1) % 4;
          sent += size;
        end

        FK_WRONG: begin
          int fc = open_fc;
          int count = next_frag;
          if (gen.chance(50)) fc = (fc + gen.range(1, 3)) % 4;
          else count = (count + gen.range(1, 3)) % 4;
          item = flood_mpacket(tb_mm::SMD_C[fc], int'(tb_mm::FRAG_CODE[count]), flood_bytes(dense ? 2 : gen.range(2, 8)));
          open = 0;
        end

        FK_ORPHAN:
          item = flood_mpacket(tb_mm::SMD_C[gen.range(0, 3)], int'(tb_mm::FRAG_CODE[gen.range(0, 3)]),
                               flood_bytes(dense ? 2 : gen.range(2, 8)), !dense && gen.chance(20));

        // On an open frame a continuation with the right counts ends it, else a start fragment
        // stands alone; either way the frame fails its FCS, or is a runt
        FK_BAD_MCRC: begin
          if (open) begin
            size = flood_size();
            if (size > frame.size() - sent) size = frame.size() - sent;
            item = flood_mpacket(tb_mm::SMD_C[open_fc], int'(tb_mm::FRAG_CODE[next_frag]),
                                 tb_mm::slice(frame, sent, size), 1);
          end else begin
            frame = flood_frame(port, 600, index++);
            item = flood_mpacket(tb_mm::SMD_S[frame_count], -1, tb_mm::slice(frame, 0, flood_size()), 1);
            frame_count = (frame_count + 1) % 4;
          end
          open = 0;
        end

        FK_FINAL: begin
          item = flood_mpacket(tb_mm::SMD_C[open_fc], int'(tb_mm::FRAG_CODE[next_frag]),
                               tb_mm::slice(frame, sent, frame.size() - sent), 0, 1);
          open = 0;
        end

        FK_WHOLE: begin
          octets_t data = flood_frame(port, 300, index++);
          if (gen.chance(50)) item = flood_frame_item(data);
          else begin
            item = flood_mpacket(tb_mm::SMD_S[frame_count], -1, data, 0, 1);
            frame_count = (frame_count + 1) % 4;
            open = 0;
          end
        end

        // A whole frame in fragments of a few bytes or the minimum, the last one put out below
        default: begin
          int continuations = gen.range(1, 5);
          frame = flood_frame(port, 300, index++);
          sent = 0;
          for (int f = 0; f < continuations && frame.size() - sent - 5 >= 2; f++) begin
            size = flood_size();
            if (size > frame.size() - sent - 5) size = frame.size() - sent - 5;
            if (f == 0) flood_put(port, flood_mpacket(tb_mm::SMD_S[frame_count], -1, tb_mm::slice(frame, 0, size)));
            else flood_put(port, flood_mpacket(tb_mm::SMD_C[frame_count], int'(tb_mm::FRAG_CODE[(f - 1) % 4]),
                                               tb_mm::slice(frame, sent, size)));
            sent += size;
            next_frag = f % 4;
          end
          item = flood_mpacket(tb_mm::SMD_C[frame_count], int'(tb_mm::FRAG_CODE[next_frag]),
                               tb_mm::slice(frame, sent, frame.size() - sent), 0, 1);
          frame_count = (frame_count + 1) % 4;
          open = 0;
        end
      endcase

      if (dense) begin
        item.ipg = flood_storm_gap;
        item.preamble = flood_storm_preamble;
        flood_storm_bursts[port]++;
      end
      flood_count[port][kind]++;
      flood_put(port, item);
    end
  endtask

  // Software reads the merge counters of both trunks back to back while the flood runs
  task flood_poll();
    logic [31:0] value;
    while (flood_polling)
      for (int p = NUM_SPUR; p < NUM_SPUR + NUM_TRUNK; p++)
        for (int c = ICN_MIB_MM_ASS_ERROR; c <= ICN_MIB_MM_FRAG_RX; c++) begin
          read_counter(p, c, value);
          flood_polls++;
        end
  endtask

  // Spur traffic at about three quarters of line rate, half to the next spur, half to the
  // trunks, so that no egress port is ever oversubscribed
  task flood_spur(int port, realtime t_end);
    int index = 0;
    while ($realtime < t_end) begin
      int dst = gen.chance(50) ? (port + 1) % PRESENT_SPURS : NUM_SPUR + gen.range(0, 1);
      int length = gen.range(64, 200);
      line_item item;
      if (gen.chance(30)) item = express_item(sink_of(dst), mac_of(port, index % 8), length);
      else item = item_of(make_frame(sink_of(dst), mac_of(port, index % 8), length, -1, 0, 0, 16'h88B5, gen));
      send_item(port, item);
      index++;
      while (agent(port).queued > 1) #2000;
      #(real'(gen.range(0, 100)) * byte_ns(port));
    end
  endtask

  // Every counter word the model predicts must have one value, and the congestion words, which
  // it does not predict one by one, must read 0 because no queue is ever oversubscribed
  task check_exact_counters();
    logic [31:0] value;
    longint lo, hi;
    int inexact = 0;
    tb_model::settle();
    for (int p = 0; p < NUM_PORTS; p++)
      foreach (mib_counters[i]) begin
        int c = mib_counters[i];
        if (icn_model_pkg::icn_model_counter_range(p, c, lo, hi) != 0) begin
          read_counter(p, c, value);
          if (value != 0) fail($sformatf("counter %0d of port %0d is %0d, no congestion drop may happen", c, p, value));
        end else if (lo != hi) begin
          inexact++;
          fail($sformatf("counter %0d of port %0d: the model allows %0d to %0d, the test needs one value", c, p, lo, hi));
        end
      end
    note($sformatf("%0d counter words checked for one model value, %0d with a range", NUM_PORTS * mib_counters.size(),
                   inexact));
  endtask

  task test_mpacket_flood();
    real flood_us = FLOOD_US;
    logic [31:0] status;
    void'($value$plusargs("flood_us=%f", flood_us));
    void'($value$plusargs("flood_gap=%d", flood_gap));
    void'($value$plusargs("flood_preamble=%d", flood_preamble));
    void'($value$plusargs("flood_storms=%d", flood_storms));
    void'($value$plusargs("flood_storm_gap=%d", flood_storm_gap));
    void'($value$plusargs("flood_storm_preamble=%d", flood_storm_preamble));
    power_on();

    // Learning off and static entries for every sink, so that every lookup has one answer
    vlan_set(1, 15'h3FFF, 15'h3FFF, 0);
    for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) if (port_present(p)) fdb_static(sink_of(p), 1, 15'(1 << p));

    // Trunk 12 verifies, trunk 13 has verify disabled
    mm_link(NUM_SPUR, 0, 1);
    mm_link(NUM_SPUR + 1, 0, 0);
    mm_wait_active(NUM_SPUR);
    mm_status(NUM_SPUR + 1, status);
    if (status[3:0] != 4'b1101) fail($sformatf("port 13: PORT_MM_STATUS %08x with verify disabled", status));
    mm_status(NUM_SPUR, status);
    if (status[3:0] != 4'b1011) fail($sformatf("port 12: PORT_MM_STATUS %08x after verify", status));

    // Clear of the merge status window after the last PORT_MM_CTRL write
    #10000;

    mib_counters.delete();
    for (int c = 0; c <= ICN_MIB_TX_OVERRUN; c++) mib_counters.push_back(c);
    for (int r = 0; r < ICN_RSN_COUNT; r++) mib_counters.push_back(32 + r);

    flood_t_start = $realtime;
    flood_t_end = flood_t_start + flood_us * 1000.0;
    note($sformatf("flood of %0.0f us on both trunks with a gap of %0d, %0d storms with a gap of %0d", flood_us,
                   flood_gap, flood_storms, flood_storm_gap));
    flood_polling = !$test$plusargs("flood_no_poll");
    fork
      flood_poll();
    join_none
    fork
      begin
        for (int p = 0; p < NUM_SPUR + NUM_TRUNK; p++) begin
          automatic int port = p;
          if (!port_present(p)) continue;
          fork
            if (port < NUM_SPUR) flood_spur(port, flood_t_end);
            else flood_trunk(port);
          join_none
        end
        wait fork;
      end
    join
    flood_polling = 0;
    drain(5000.0, 300.0);

    for (int p = NUM_SPUR; p < NUM_SPUR + NUM_TRUNK; p++) begin
      string line = "";
      tb_mm::mm_port mp = tb_mm::port_of(p);
      for (int k = 0; k < FK_COUNT; k++) begin
        line = {line, $sformatf(" %s %0d", flood_kind_name(k), flood_count[p][k])};
        if (flood_count[p][k] == 0) fail($sformatf("port %0d: no burst of kind %s in the flood", p, flood_kind_name(k)));
      end
      note($sformatf("port %0d: %0d bursts in %0.0f us, %0d of them in storms:%s", p, flood_bursts[p], flood_us,
                     flood_storm_bursts[p], line));
      note($sformatf("port %0d: the receive rules give %0d aborted, %0d refused, %0d reassembled, %0d continuations",
                     p, mp.ass_error, mp.smd_error, mp.ass_ok, mp.frag_rx));
      $display("flood_bursts_p%0d %0d", p, flood_bursts[p]);
      if (mp.ass_error == 0 || mp.smd_error == 0 || mp.ass_ok == 0)
        fail($sformatf("port %0d: the flood did not reach every reassembly outcome", p));
    end
    note($sformatf("%0d counter reads during the flood", flood_polls));
    check_exact_counters();
  endtask
