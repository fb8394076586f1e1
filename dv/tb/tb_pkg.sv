// Shared testbench types, frame helpers and per-port agents
`timescale 1ns/1ps

package tb_pkg;

  `include "icn_params.vh"
  `include "icn_reg_map.vh"
  `include "icn_mib_map.vh"
  `include "icn_drop_reasons.vh"

  typedef logic [7:0] octets_t[$];

  // Port numbering, the same at every size: spurs 0..11, trunks 12..13, host 14
  localparam int NUM_SPUR  = 12;
  localparam int NUM_TRUNK = 2;
  localparam int HOST_PORT = 14;
  localparam int NUM_PORTS = 15;

  // Ports the build has, the lowest spurs and trunks of the numbering
`ifndef TB_SPURS
  `define TB_SPURS 12
`endif
`ifndef TB_TRUNKS
  `define TB_TRUNKS 2
`endif
  localparam int PRESENT_SPURS  = `TB_SPURS;
  localparam int PRESENT_TRUNKS = `TB_TRUNKS;

  function automatic bit port_present(int port);
    return port < NUM_SPUR ? port < PRESENT_SPURS :
           port < NUM_SPUR + NUM_TRUNK ? port - NUM_SPUR < PRESENT_TRUNKS : port == HOST_PORT;
  endfunction

  // Core clock edges every 1.25 ns from time 0
  localparam real CORE_HALF_NS = 1.25;

  // The line clocks fall on the nearest core clock edge. The RTL uses only their rising edges,
  // and a falling edge at a time of its own costs the model a whole time step.
  function automatic realtime core_edge(realtime t);
    return real'(longint'(t / CORE_HALF_NS)) * CORE_HALF_NS;
  endfunction

  // Test status
  int unsigned errors;
  string       first_error = "";
  int unsigned max_errors = 20;
  bit          verbose;

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= max_errors) $display("[%0.3f us] ERROR %s", $realtime / 1000.0, msg);
  endfunction

  function automatic void note(string msg);
    $display("[%0.3f us] %s", $realtime / 1000.0, msg);
  endfunction

  function automatic void debug(string msg);
    if (verbose) note(msg);
  endfunction

  // xorshift64, so stimulus does not depend on the simulator's random streams
  class rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0] ^ state[63:32];
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // CRC-32 of IEEE 802.3, reflected, sent least significant byte first
  function automatic logic [31:0] crc32(octets_t data, int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void append_fcs(ref octets_t data);
    logic [31:0] crc = crc32(data, data.size());
    for (int i = 0; i < 4; i++) data.push_back(crc[8*i +: 8]);
  endfunction

  function automatic bit fcs_ok(octets_t data);
    logic [31:0] crc;
    if (data.size() < 5) return 0;
    crc = crc32(data, data.size() - 4);
    for (int i = 0; i < 4; i++) if (data[data.size() - 4 + i] != crc[8*i +: 8]) return 0;
    return 1;
  endfunction

  function automatic void put_mac(ref octets_t data, input logic [47:0] mac);
    for (int i = 5; i >= 0; i--) data.push_back(mac[8*i +: 8]);
  endfunction

  // Frame of total length bytes, DA to FCS; vid < 0 leaves it untagged
  function automatic octets_t make_frame(logic [47:0] da, logic [47:0] sa, int length, int vid = -1,
                                         int pcp = 0, int dei = 0, logic [15:0] ethertype = 16'h88B5,
                                         rng gen = null);
    octets_t f;
    put_mac(f, da);
    put_mac(f, sa);
    if (vid >= 0) begin
      f.push_back(8'h81);
      f.push_back(8'h00);
      f.push_back({pcp[2:0], dei[0], vid[11:8]});
      f.push_back(vid[7:0]);
    end
    f.push_back(ethertype[15:8]);
    f.push_back(ethertype[7:0]);
    for (int i = f.size(); i < length - 4; i++) f.push_back(gen == null ? 8'(i) : 8'(gen.next()));
    append_fcs(f);
    return f;
  endfunction

  function automatic string hex(octets_t data, input int count = 24);
    string s = "";
    for (int i = 0; i < data.size() && i < count; i++) s = {s, $sformatf("%02x", data[i])};
    if (data.size() > count) s = {s, "..."};
    return s;
  endfunction

  // line_item.mm: ordinary frame, express frame that may overtake preemptable ones,
  // preemptable frame sent as SMD-S and SMD-C mPackets, or raw delimiter and bytes
  localparam int MM_PLAIN   = 0;
  localparam int MM_EXPRESS = 1;
  localparam int MM_PREEMPT = 2;
  localparam int MM_RAW     = 3;

  // One burst driven into a port by its PHY model
  class line_item;
    octets_t data;            // DA to FCS as put on the wire
    int      preamble = 7;    // 55 bytes before the SFD
    int      garbage = 0;     // non-preamble bytes ahead of the preamble
    bit      no_sfd = 0;      // burst without SFD
    int      ipg = 12;        // idle byte times after the burst
    int      rx_er_at = -1;   // byte index where rx_er is raised with rx_dv
    // Faults before the frame's first byte, in symbols (nibbles on MII, bytes on GMII) counted
    // from the first preamble symbol of the burst, or of the first mPacket of a preemptable item
    int      pre_er_at = -1;  // symbol where rx_er is raised with rx_dv
    int      pre_stop_at = -1;// receive clock stops for stop_ns before this symbol, then runs on
    bit      odd_nibble = 0;  // one more nibble after the last byte (MII)
    int      cut_at = -1;     // rx_dv falls after this many bytes
    int      stop_clk_at = -1;// receive clock stops before this byte
    real     stop_ns = 0;
    bit      end_after_stop = 1;
    int      flags;           // model line flags the test knows about (timeout)
    int      start_edge = 0;  // > 0: first preamble nibble sampled on this receive clock edge
    realtime start_at;        // not driven before this time
    bit      after_walk;      // counting edges from the end of the reset walk, else from rx reset
    bit      maybe_lost;      // started inside a recovery window
    int      start_index;     // receive clock edges from the recovery point to the start
    int      sent_bytes;
    int      id;
    bit      done;
    realtime t_start;         // first preamble nibble sampled
    realtime t_last;          // last byte sampled by the switch

    // merge sublayer of the link partner
    int      mm = MM_PLAIN;
    int      cuts[$];         // planned preemption points, bytes of the frame sent before each
    int      drop_frag[$];    // fragments not put on the wire, 0 being the SMD-S one
    int      frag_code[int];  // fragment count sent with fragment f (f > 0) instead of f - 1
    int      frame_code[int]; // frame count sent with fragment f instead of the frame's own
    int      bad_crc[$];      // fragments whose mCRC is corrupted
    int      fragments;       // mPackets put on the wire
    realtime t_smd;           // first SMD sampled
    realtime t_sfd;           // edge sampling the SFD's last nibble or its byte
    realtime t_medium;        // the same instant on the medium, before the PHY's receive latency
  endclass

  // One burst seen leaving a port
  class egress_record;
    int      port;
    octets_t data;            // after the SFD
    realtime t_rise;          // tx_en rising
    realtime t_start;         // first edge with tx_en sampled high
    realtime t_end;
    bit      tx_er;
    bit      preamble_ok;
    bit      odd_nibble;
    bit      abandoned;       // cut by a transmit reset or clock stop
    realtime t_smd;           // first nibble or byte of the first SMD sampled
    int      fragments = 1;   // mPackets the frame came in
    realtime t_sfd;           // edge where the PHY sampled the SFD's last nibble or its byte
    realtime t_medium;        // the same instant on the medium, after the PHY's transmit latency
  endclass

  class port_agent;
    int      port;
    bit      trunk;
    line_item ingress[$];
    int      queued;          // items handed to the driver and not finished

    // clock set-up, read by the PHY model's clock generators
    real     rx_ppm, tx_ppm, rx_phase, tx_phase;
    bit      rx_hold, tx_hold;

    // PHY latencies between the medium and the MII or GMII, in ns
    real     rx_latency, tx_latency;

    // egress statistics and history
    egress_record egress[$];
    bit      keep_egress = 1;
    int      tx_bursts;
    realtime last_tx_activity;
    int      tx_starts;       // bursts begun, counted at their first sampled symbol
    realtime tx_first;        // that symbol's sampling time
    bit      check_ipg = 1;

    // Merge sublayer of the link partner. Express and raw items may overtake the preemptable
    // frame on the line, verifies and responds go between frames.
    line_item express[$];
    bit      mm_enable;       // answers verifies and takes SMD-S and SMD-C mPackets
    bit      mm_respond = 1;  // answers verifies
    bit      mm_active;       // sends preemptable items as mPackets, else as plain frames
    int      mm_frag_size;    // own addFragSize
    int      dut_frag_size;   // the switch's addFragSize on this port, for checking its fragments
    int      verify_req;      // verifies still to send
    int      respond_req;     // responds still to send
    int      verifies_seen, responds_seen, verifies_sent, responds_sent;
    realtime t_respond;       // last respond sent, at its end

    function new(int port);
      this.port = port;
      trunk = port >= NUM_SPUR;
    endfunction

    // A plain queue polled by the driver: Verilator re-evaluates a blocked mailbox get on
    // every time step, which costs more than polling every 100 ns.
    function void send(line_item item);
      if (!port_present(port)) fail($sformatf("port %0d: stimulus for a port this build does not have", port));
      queued++;
      if (item.mm == MM_EXPRESS || item.mm == MM_RAW) express.push_back(item);
      else ingress.push_back(item);
    endfunction

    function bit idle();
      return queued == 0 && verify_req == 0 && respond_req == 0;
    endfunction

    function bit has_work();
      return ingress.size() != 0 || express.size() != 0 || verify_req != 0 || respond_req != 0;
    endfunction
  endclass

  port_agent agents[NUM_PORTS];

  // Core reset or reset walk in progress: frames on the wires are lost
  bit core_down = 1;

  // Receive clock cycles after a receive reset or the reset walk in which a burst may be lost
  localparam int RX_RECOVERY_CYCLES = 16;

  function automatic port_agent agent(int port);
    if (agents[port] == null) agents[port] = new(port);
    return agents[port];
  endfunction

endpackage
