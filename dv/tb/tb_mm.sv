// Link partner's MAC merge sublayer: mPacket codes, the switch's reassembly rules, its mPackets
`timescale 1ns/1ps

package tb_mm;
  import tb_pkg::*;

  `include "icn_smd_codes.vh"

  localparam logic [7:0] SMD_S[4] = '{ICN_SMD_S0, ICN_SMD_S1, ICN_SMD_S2, ICN_SMD_S3};
  localparam logic [7:0] SMD_C[4] = '{ICN_SMD_C0, ICN_SMD_C1, ICN_SMD_C2, ICN_SMD_C3};
  localparam logic [7:0] FRAG_CODE[4] = '{ICN_FRAG_CNT0, ICN_FRAG_CNT1, ICN_FRAG_CNT2, ICN_FRAG_CNT3};

  // mPacket kinds
  localparam int PK_EXPRESS = 0;
  localparam int PK_START   = 1;
  localparam int PK_CONT    = 2;
  localparam int PK_VERIFY  = 3;
  localparam int PK_RESPOND = 4;
  localparam int PK_UNKNOWN = 5;   // unknown SMD, or SMD-C with a bad fragment count byte

  localparam int CONTROL_BYTES = 60;

  function automatic int index_of(logic [7:0] code, logic [7:0] table_codes[4]);
    for (int i = 0; i < 4; i++) if (code == table_codes[i]) return i;
    return -1;
  endfunction

  function automatic int min_fragment(int add_frag_size);
    return 64 * (1 + add_frag_size) - 4;
  endfunction

  function automatic logic [31:0] crc_of(octets_t data, int from, int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = from; i < from + count; i++) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // The FCS of the fragment's data with its last two bytes on the wire inverted. For diagnosis
  // only, +mm_mcrc_head inverts the first two instead, as some implementations do.
  bit mcrc_head;

  function automatic logic [31:0] mcrc_of(octets_t data, int from, int count);
    return crc_of(data, from, count) ^ (mcrc_head ? 32'h0000_FFFF : 32'hFFFF_0000);
  endfunction

  function automatic void push_word(ref octets_t data, input logic [31:0] word);
    for (int i = 0; i < 4; i++) data.push_back(word[8*i +: 8]);
  endfunction

  // Body = data and four CRC bytes; checks the CRC bytes as an mCRC
  function automatic bit mcrc_ok(octets_t body);
    logic [31:0] crc;
    int n = body.size();
    if (n < 5) return 0;
    crc = mcrc_of(body, 0, n - 4);
    for (int i = 0; i < 4; i++) if (body[n - 4 + i] != crc[8*i +: 8]) return 0;
    return 1;
  endfunction

  function automatic octets_t slice(octets_t data, int from, int count);
    octets_t out;
    for (int i = from; i < from + count && i < data.size(); i++) out.push_back(data[i]);
    return out;
  endfunction

  // Verify or respond: SMD, 60 zero bytes and their mCRC, sent after seven preamble bytes
  function automatic octets_t control_mpacket(logic [7:0] smd);
    octets_t data, zeros;
    data.push_back(smd);
    for (int i = 0; i < CONTROL_BYTES; i++) zeros.push_back(8'h00);
    data = {data, zeros};
    push_word(data, mcrc_of(zeros, 0, CONTROL_BYTES));
    return data;
  endfunction

  // Random legal preemption points of an n-byte frame, at most max_cuts, ends of the legal
  // range favoured
  function automatic void plan_cuts(line_item item, int add_frag_size, rng gen, int max_cuts = 4);
    int start = 0;
    int n = item.data.size();
    item.cuts.delete();
    while (item.cuts.size() < max_cuts) begin
      int lo = start + min_fragment(add_frag_size);
      int hi = n - 64;
      int at;
      if (lo > hi || !gen.chance(70)) break;
      case (gen.range(0, 3))
        0:       at = lo;
        1:       at = hi;
        default: at = gen.range(lo, hi);
      endcase
      item.cuts.push_back(at);
      start = at;
    end
  endfunction

  // One mPacket as the receiving side of the line sees it
  class mpacket;
    int      kind;
    int      frame_count = -1;
    int      frag_count = -1;
    int      preamble;
    octets_t body;            // after the SMD and fragment count byte, CRC included
    int      burst_bytes;     // byte times with rx_dv high
    bit      rx_er, timeout, rx_reset, lost, cut;
    realtime t_start, t_smd, t_end;
  endclass

  // Classifies preamble count and the bytes after it (SMD first)
  function automatic mpacket parse(int preamble, octets_t data);
    mpacket pk = new();
    logic [7:0] smd = data.size() > 0 ? data[0] : 8'h00;
    int skip = 1;
    pk.preamble = preamble;
    pk.kind = PK_UNKNOWN;
    if (smd == ICN_SMD_E) pk.kind = PK_EXPRESS;
    else if (smd == ICN_SMD_V) pk.kind = PK_VERIFY;
    else if (smd == ICN_SMD_R) pk.kind = PK_RESPOND;
    else if (index_of(smd, SMD_S) >= 0) begin
      pk.kind = PK_START;
      pk.frame_count = index_of(smd, SMD_S);
    end else if (index_of(smd, SMD_C) >= 0 && data.size() > 1 && index_of(data[1], FRAG_CODE) >= 0) begin
      pk.kind = PK_CONT;
      pk.frame_count = index_of(smd, SMD_C);
      pk.frag_count = index_of(data[1], FRAG_CODE);
      skip = 2;
    end
    pk.body = slice(data, skip, data.size() - skip);
    pk.burst_bytes = preamble + data.size();
    return pk;
  endfunction

  // One mPacket seen leaving the switch
  class fragment_record;
    int      kind;
    int      offset;          // frame bytes sent before it
    int      count;           // data bytes, without CRC
    bit      final_fragment;
    int      fragments;       // mPackets of the frame so far
    realtime t_start, t_smd, t_end;
    octets_t frame;           // the frame, once whole (final fragment and express frames)
  endclass

  // Per-port state of both directions
  class mm_port;
    int port;
    bit spur;

    // Partner transmit: next SMD-S frame count
    int tx_frame_count;

    // Switch receive, predicted from the specification's reassembly rules
    bit      dut_enable;      // the switch's merge sublayer is enabled on this port
    bit      rx_cut;          // receive cut off by the jabber guard
    bit      open;
    int      open_fc, next_frag, open_frags;
    octets_t acc;
    int      ass_error, smd_error, ass_ok, frag_rx;
    int      reassembly_drops, disabled_drops;  // for the test's log
    int      delivered;       // preemptable frames handed to the model whole

    // Switch transmit, checked on the partner's receive side
    bit      mon_open, mon_link_reset;
    int      mon_fc, mon_next_frag, mon_frags;
    int      mon_next_start = -1;
    octets_t mon_acc;
    int      mon_cuts[$];
    realtime mon_start, mon_smd;
    int      frag_tx;         // continuations seen
    int      preempted;       // frames seen in two or more mPackets
    int      mpackets;
    int      aborted;         // open frames abandoned by a reset or tx_er
    int      verify_fails;    // MM_VERIFY_FAIL the test expects
    fragment_record log[$];

    function new(int port);
      this.port = port;
      spur = port < NUM_SPUR;
    endfunction
  endclass

  mm_port ports[NUM_PORTS];
  int     jabber_limit = 2000;
  int     log_fd;
  bit     log_open_done;

  function automatic mm_port port_of(int port);
    if (ports[port] == null) ports[port] = new(port);
    return ports[port];
  endfunction

  // Forgets all link state, as after a core reset
  function automatic void reset_all();
    for (int p = 0; p < NUM_PORTS; p++) ports[p] = null;
    jabber_limit = 2000;
  endfunction

  // mPackets leaving the switch, one line each for the pcap conversion: time in ps, port, a cut
  // or reset mark, and the bytes from the preamble on
  function automatic void log_line(int port, realtime t, string mark, octets_t bytes);
    string line;
    if (!log_open_done) begin
      log_fd = $fopen("mpackets.txt", "w");
      log_open_done = 1;
    end
    if (log_fd == 0) return;
    line = $sformatf("%0d %0d %s ", longint'(t * 1000.0 + 0.5), port, mark);
    foreach (bytes[i]) line = {line, $sformatf("%02x", bytes[i])};
    $fdisplay(log_fd, "%s", line);
    $fflush(log_fd);
  endfunction

  function automatic void log_close();
    if (log_open_done && log_fd != 0) $fclose(log_fd);
    log_open_done = 0;
  endfunction

  // ----------------------------------------------------------------------------------------
  // Switch receive

  function automatic void abort(mm_port mp, int reason);
    mp.ass_error++;
    mp.open = 0;
    if (reason == ICN_RSN_REASSEMBLY) mp.reassembly_drops++;
    debug($sformatf("port %0d: reassembly aborted with reason %0d", mp.port, reason));
  endfunction

  // Data of a start or accepted continuation fragment
  function automatic void take_body(mm_port mp, mpacket pk);
    bit jabber = mp.spur && pk.burst_bytes > jabber_limit;
    if (pk.rx_reset) abort(mp, ICN_RSN_RX_RESET);
    else if (jabber) begin
      abort(mp, ICN_RSN_JABBER);
      mp.rx_cut = 1;
    end else if (pk.timeout && mp.spur) abort(mp, ICN_RSN_RX_TIMEOUT);
    else if (pk.rx_er) abort(mp, ICN_RSN_RX_ERROR);
    else if (mcrc_ok(pk.body)) mp.acc = {mp.acc, slice(pk.body, 0, pk.body.size() - 4)};
    else begin
      octets_t frame = {mp.acc, pk.body};
      mp.open = 0;
      if (mp.open_frags >= 2 && fcs_ok(frame)) mp.ass_ok++;
      mp.delivered++;
    end
  endfunction

  // A receive reset outside any mPacket closes the open frame
  function automatic void ingress_reset(int port);
    mm_port mp = port_of(port);
    if (mp.open) abort(mp, ICN_RSN_REASSEMBLY);
  endfunction

  // MM_* counters as the receive rules and the switch's own mPackets give them
  function automatic longint expected_mm(int port, int counter);
    mm_port mp = port_of(port);
    case (counter)
      ICN_MIB_MM_ASS_ERROR: return mp.ass_error;
      ICN_MIB_MM_SMD_ERROR: return mp.smd_error;
      ICN_MIB_MM_ASS_OK:    return mp.ass_ok;
      ICN_MIB_MM_FRAG_RX:   return mp.frag_rx;
      ICN_MIB_MM_FRAG_TX:   return mp.frag_tx;
      ICN_MIB_MM_VERIFY_FAIL: return mp.verify_fails;
      default:              return 0;
    endcase
  endfunction

  // ----------------------------------------------------------------------------------------
  // Switch transmit

  function automatic void mon_fail(mm_port mp, string msg);
    fail($sformatf("port %0d: %s", mp.port, msg));
  endfunction

  // The open frame is abandoned by tx_er or a reset
  function automatic void mon_abandon(mm_port mp);
    mp.mon_open = 0;
    mp.aborted++;
  endfunction

  function automatic void record(mm_port mp, mpacket pk, int offset, int count, bit final_fragment, octets_t frame);
    fragment_record r = new();
    r.kind = pk.kind;
    r.offset = offset;
    r.count = count;
    r.final_fragment = final_fragment;
    r.fragments = pk.kind == PK_EXPRESS ? 1 : mp.mon_frags;
    r.t_start = pk.t_start;
    r.t_smd = pk.t_smd;
    r.t_end = pk.t_end;
    r.frame = frame;
    mp.log.push_back(r);
  endfunction

  // A transmit or core reset: the switch may leave an open frame and restart its frame count
  function automatic void egress_reset(int port);
    port_of(port).mon_link_reset = 1;
    port_of(port).mon_next_start = -1;
    log_line(port, $realtime, "reset", octets_t'{8'h00});
  endfunction

  // At the end of a test no frame may be left half sent
  function automatic void check_closed();
    for (int p = 0; p < NUM_PORTS; p++)
      if (ports[p] != null && ports[p].mon_open && !ports[p].mon_link_reset)
        fail($sformatf("port %0d: preemptable frame still open at the end, %0d fragments seen", p,
                       ports[p].mon_frags));
  endfunction

  // ----------------------------------------------------------------------------------------
  // Checks called from every PHY instance

  // A package function is inlined into every caller, so these two are class methods, which are
  // compiled once.
  class monitor;
    // One mPacket put on the switch's receive line by the partner, seen whole
    static function void ingress(int port, mpacket pk);
      mm_port mp = port_of(port);
      if (pk.lost || pk.kind == PK_EXPRESS) return;
      if (!mp.dut_enable) return;
      case (pk.kind)
        PK_UNKNOWN: if (!mp.rx_cut) mp.smd_error++;
        PK_START: begin
          if (mp.rx_cut) begin
            mp.disabled_drops++;
            return;
          end
          if (mp.open) abort(mp, ICN_RSN_REASSEMBLY);
          mp.open = 1;
          mp.open_fc = pk.frame_count;
          mp.next_frag = 0;
          mp.open_frags = 1;
          mp.acc.delete();
          take_body(mp, pk);
        end
        PK_CONT: begin
          if (mp.rx_cut) return;
          mp.frag_rx++;
          if (!mp.open) mp.smd_error++;
          else if (pk.frame_count != mp.open_fc || pk.frag_count != mp.next_frag) abort(mp, ICN_RSN_REASSEMBLY);
          else begin
            mp.open_frags++;
            mp.next_frag = (mp.next_frag + 1) % 4;
            take_body(mp, pk);
          end
        end
        default: ;
      endcase
    endfunction

    // One burst seen leaving the switch, bytes from the first preamble byte on, checked here
    // independently of the model. Returns the whole frame when the burst completes a preemptable
    // one, else null.
    static function egress_record egress(int port, octets_t bytes, egress_record rec, realtime t_byte[$]);
      mm_port mp = port_of(port);
      port_agent ag = agent(port);
      bit cut = rec.tx_er || rec.abandoned;
      int pre = 0;
      mpacket pk;

      while (pre < bytes.size() && bytes[pre] == ICN_PREAMBLE) pre++;
      if (pre >= bytes.size()) return null;
      pk = parse(pre, slice(bytes, pre, bytes.size() - pre));
      pk.t_start = rec.t_start;
      pk.t_smd = pre < t_byte.size() ? t_byte[pre] : rec.t_start;
      pk.t_end = rec.t_end;
      rec.t_smd = pk.t_smd;
      if (pk.kind == PK_EXPRESS) begin
        if (!cut) record(mp, pk, 0, pk.body.size() > 4 ? pk.body.size() - 4 : 0, 1, pk.body);
        return null;
      end

      log_line(port, rec.t_start, cut ? "cut" : "whole", bytes);
      mp.mpackets++;
      if (!ag.mm_enable) begin
        mon_fail(mp, $sformatf("delimiter %02x sent to a partner without a merge sublayer", bytes[pre]));
        return null;
      end
      if (pk.kind == PK_CONT ? pre != 6 : pre != 7)
        mon_fail(mp, $sformatf("%0d preamble bytes before delimiter %02x", pre, bytes[pre]));

      case (pk.kind)
        PK_VERIFY, PK_RESPOND: begin
          // A transmit or core reset abandons the open frame, so the verify after it is legal
          if (mp.mon_open && mp.mon_link_reset) mon_abandon(mp);
          else if (mp.mon_open) mon_fail(mp, "verify or respond inside a preemptable frame");
          if (cut) return null;
          if (pk.body.size() != CONTROL_BYTES + 4 || !mcrc_ok(pk.body) || pk.body[0] != 0 ||
              slice(pk.body, 0, CONTROL_BYTES) != slice(control_mpacket(ICN_SMD_V), 1, CONTROL_BYTES))
            mon_fail(mp, $sformatf("malformed %s mPacket, %0d bytes ending %s", pk.kind == PK_VERIFY ? "verify" : "respond",
                                   pk.body.size(), hex(slice(pk.body, pk.body.size() - 8, 8))));
          else if (pk.kind == PK_VERIFY) begin
            ag.verifies_seen++;
            if (ag.mm_respond) ag.respond_req++;
          end else ag.responds_seen++;
          return null;
        end

        PK_START: begin
          if (mp.mon_open) begin
            if (mp.mon_link_reset) mon_abandon(mp);
            else mon_fail(mp, "SMD-S while a preemptable frame is open");
          end
          if (mp.mon_next_start >= 0 && !mp.mon_link_reset && pk.frame_count != mp.mon_next_start)
            mon_fail(mp, $sformatf("SMD-S frame count %0d, expected %0d", pk.frame_count, mp.mon_next_start));
          mp.mon_next_start = (pk.frame_count + 1) % 4;
          mp.mon_link_reset = 0;
          mp.mon_open = 1;
          mp.mon_fc = pk.frame_count;
          mp.mon_next_frag = 0;
          mp.mon_frags = 1;
          mp.mon_acc.delete();
          mp.mon_cuts.delete();
          mp.mon_start = rec.t_start;
          mp.mon_smd = pk.t_smd;
        end

        PK_CONT: begin
          mp.frag_tx++;
          if (!mp.mon_open) begin
            mon_fail(mp, "continuation with no preemptable frame open");
            return null;
          end
          if (pk.frame_count != mp.mon_fc || pk.frag_count != mp.mon_next_frag)
            mon_fail(mp, $sformatf("continuation with frame count %0d, fragment count %0d; expected %0d, %0d",
                                   pk.frame_count, pk.frag_count, mp.mon_fc, mp.mon_next_frag));
          mp.mon_next_frag = (mp.mon_next_frag + 1) % 4;
          mp.mon_frags++;
        end

        default: begin
          mon_fail(mp, $sformatf("unknown delimiter %s", hex(slice(bytes, pre, 2))));
          return null;
        end
      endcase

      // Fragment data of an open frame
      if (cut) begin
        mp.mon_acc = {mp.mon_acc, pk.body};
        mon_abandon(mp);
        return null;
      end
      if (mcrc_ok(pk.body)) begin
        int count = pk.body.size() - 4;
        if (count < min_fragment(ag.dut_frag_size))
          mon_fail(mp, $sformatf("fragment of %0d bytes, shorter than the minimum %0d", count,
                                 min_fragment(ag.dut_frag_size)));
        record(mp, pk, mp.mon_acc.size(), count, 0, octets_t'{});
        mp.mon_acc = {mp.mon_acc, slice(pk.body, 0, count)};
        mp.mon_cuts.push_back(mp.mon_acc.size());
        return null;
      end

      // Final fragment: the frame's own FCS ends it
      begin
        egress_record whole = new();
        whole.port = port;
        whole.data = {mp.mon_acc, pk.body};
        whole.t_rise = rec.t_rise;
        whole.t_start = mp.mon_start;
        whole.t_smd = mp.mon_smd;
        whole.t_end = rec.t_end;
        whole.preamble_ok = 1;
        whole.odd_nibble = rec.odd_nibble;
        whole.fragments = mp.mon_frags;
        mp.mon_open = 0;
        if (!fcs_ok(whole.data))
          mon_fail(mp, $sformatf("fragment ends with neither a good mCRC nor the frame's FCS: %s", hex(pk.body)));
        foreach (mp.mon_cuts[i])
          if (whole.data.size() - mp.mon_cuts[i] < 64)
            mon_fail(mp, $sformatf("frame of %0d bytes preempted with %0d bytes left", whole.data.size(),
                                   whole.data.size() - mp.mon_cuts[i]));
        if (mp.mon_frags >= 2) mp.preempted++;
        record(mp, pk, mp.mon_acc.size(), pk.body.size(), 1, whole.data);
        return whole;
      end
    endfunction
  endclass

endpackage
