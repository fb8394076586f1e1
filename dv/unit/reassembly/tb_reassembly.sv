// Unit testbench of the reassembly unit: fragment sequences with injected faults on every port,
// checked against a transaction model of the receive rules, plus a layout-size copy of the unit

`timescale 1ns / 1ps

module tb_reassembly;

  `include "icn_drop_reasons.vh"
  `include "icn_mib_map.vh"

  localparam int NP = 14;
  localparam logic [NP-1:0] LAYOUT = 14'b01_0000_0000_1111;
  localparam int FRAME_MAX = 1522;
  localparam int CYCLE_LIMIT = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  always #1.25 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Per-port drive, packed into the flattened buses below
  logic       d_sof   [NP];
  logic       d_cont  [NP];
  logic [1:0] d_fcnt  [NP];
  logic [1:0] d_ccnt  [NP];
  logic       d_valid [NP];
  logic [7:0] d_data  [NP];
  logic       d_end   [NP];
  logic       d_final [NP];
  logic [4:0] d_status[NP];

  logic [  NP-1:0] frag_sof;
  logic [  NP-1:0] frag_cont;
  logic [2*NP-1:0] frag_fcnt;
  logic [2*NP-1:0] frag_ccnt;
  logic [  NP-1:0] frag_valid;
  logic [8*NP-1:0] frag_data;
  logic [  NP-1:0] frag_end;
  logic [  NP-1:0] frag_final;
  logic [5*NP-1:0] frag_status;

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      frag_sof[p]          = d_sof[p];
      frag_cont[p]         = d_cont[p];
      frag_fcnt[2*p+:2]    = d_fcnt[p];
      frag_ccnt[2*p+:2]    = d_ccnt[p];
      frag_valid[p]        = d_valid[p];
      frag_data[8*p+:8]    = d_data[p];
      frag_end[p]          = d_end[p];
      frag_final[p]        = d_final[p];
      frag_status[5*p+:5]  = d_status[p];
    end
  end

  // Full-size unit
  logic [  NP-1:0] prx_valid;
  logic [8*NP-1:0] prx_data;
  logic [  NP-1:0] prx_first;
  logic [  NP-1:0] prx_end;
  logic [5*NP-1:0] prx_status;
  logic            mib_valid;
  logic            mib_ready = 1'b1;
  logic [     3:0] mib_port;
  logic [     5:0] mib_counter;
  logic [    15:0] mib_octets;

  icn_reassembly #(
      .NUM_PORTS(NP)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frag_sof   (frag_sof),
      .frag_cont  (frag_cont),
      .frag_fcnt  (frag_fcnt),
      .frag_ccnt  (frag_ccnt),
      .frag_valid (frag_valid),
      .frag_data  (frag_data),
      .frag_end   (frag_end),
      .frag_final (frag_final),
      .frag_status(frag_status),
      .prx_valid  (prx_valid),
      .prx_data   (prx_data),
      .prx_first  (prx_first),
      .prx_end    (prx_end),
      .prx_status (prx_status),
      .mib_valid  (mib_valid),
      .mib_ready  (mib_ready),
      .mib_port   (mib_port),
      .mib_counter(mib_counter),
      .mib_octets (mib_octets)
  );

  // Layout-size unit on the same streams: spurs 4 to 11 and trunk 13 absent
  logic [  NP-1:0] lay_valid;
  logic [8*NP-1:0] lay_data;
  logic [  NP-1:0] lay_first;
  logic [  NP-1:0] lay_end;
  logic [5*NP-1:0] lay_status;
  logic            lay_mib_valid;
  logic            lay_mib_ready = 1'b1;
  logic [     3:0] lay_mib_port;
  logic [     5:0] lay_mib_counter;
  logic [    15:0] lay_mib_octets;

  icn_reassembly #(
      .NUM_PORTS(NP),
      .PRESENT  (LAYOUT)
  ) dut_layout (
      .clk        (clk),
      .rst_n      (rst_n),
      .frag_sof   (frag_sof),
      .frag_cont  (frag_cont),
      .frag_fcnt  (frag_fcnt),
      .frag_ccnt  (frag_ccnt),
      .frag_valid (frag_valid),
      .frag_data  (frag_data),
      .frag_end   (frag_end),
      .frag_final (frag_final),
      .frag_status(frag_status),
      .prx_valid  (lay_valid),
      .prx_data   (lay_data),
      .prx_first  (lay_first),
      .prx_end    (lay_end),
      .prx_status (lay_status),
      .mib_valid  (lay_mib_valid),
      .mib_ready  (lay_mib_ready),
      .mib_port   (lay_mib_port),
      .mib_counter(lay_mib_counter),
      .mib_octets (lay_mib_octets)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR t=%0t: %s", $time, msg);
      if (errors > 20) begin
        $display("TEST FAILED: too many errors");
        $fatal(1);
      end
    end
  endtask

  // Ethernet CRC-32 of a byte string, as sent (complemented)
  function automatic logic [31:0] fcs_of(input byte unsigned data[$]);
    logic [31:0] c = 32'hFFFFFFFF;
    foreach (data[i]) begin
      c = c ^ {24'd0, data[i]};
      repeat (8) c = c[0] ? (c >> 1) ^ 32'hEDB88320 : c >> 1;
    end
    return ~c;
  endfunction

  function automatic bit fcs_good(input byte unsigned data[$]);
    byte unsigned body[$];
    logic [31:0] fcs;
    if (data.size() < 4) return 1'b0;
    body = data[0:data.size()-5];
    fcs = fcs_of(body);
    return data[data.size()-4] == fcs[7:0] && data[data.size()-3] == fcs[15:8] &&
        data[data.size()-2] == fcs[23:16] && data[data.size()-1] == fcs[31:24];
  endfunction

  // A frame of len bytes, DA to FCS, with a good FCS
  function automatic void make_frame(input int len, ref byte unsigned f[$]);
    logic [31:0] fcs;
    f.delete();
    for (int i = 0; i < len - 4; i++) f.push_back(8'($urandom()));
    fcs = fcs_of(f);
    for (int i = 0; i < 4; i++) f.push_back(fcs[8*i+:8]);
  endfunction

  // One mPacket as the port hands it over, or a lone end strobe
  class mpkt_t;
    bit lone;
    bit cont;
    bit [1:0] fcnt;
    bit [1:0] ccnt;
    byte unsigned data[$];
    bit final_frag;
    bit [4:0] status;
  endclass

  class frame_t;
    byte unsigned data[$];
    bit [4:0] status;
  endclass

  // Transaction model of the receive rules, one context per port
  class port_model;
    int port;
    bit open;
    bit over;
    bit [1:0] fc;
    bit [1:0] next_cc;
    bit multi;
    byte unsigned bytes[$];
    frame_t expected[$];
    int counts[64];

    function new(int p);
      port = p;
    endfunction

    function void reset();
      open = 0;
      over = 0;
      bytes.delete();
    endfunction

    function void outcome(bit [4:0] reason);
      if (bytes.size() > 0) begin
        frame_t f = new();
        f.data = bytes;
        f.status = reason;
        expected.push_back(f);
      end else begin
        counts[ICN_MIB_DROP_BASE+reason]++;
      end
    endfunction

    function void abort(bit [4:0] reason);
      counts[ICN_MIB_MM_ASS_ERROR]++;
      outcome(reason);
    endfunction

    // bytes of a fragment that belongs to the open frame, then its end; bytes past the
    // longest frame are dropped and the frame stays open
    function void take(mpkt_t m);
      foreach (m.data[i]) begin
        if (bytes.size() == FRAME_MAX) over = 1;
        else bytes.push_back(m.data[i]);
      end
      if (!(m.final_frag || m.status != ICN_RSN_OK)) return;
      open = 0;
      if (m.status inside {ICN_RSN_RX_RESET, ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT, ICN_RSN_RX_ERROR})
        abort(m.status);
      else if (over) outcome(ICN_RSN_OVERSIZE);
      else if (m.status == ICN_RSN_RUNT || bytes.size() < 64) outcome(ICN_RSN_RUNT);
      else if (!fcs_good(bytes)) outcome(ICN_RSN_FCS);
      else begin
        outcome(ICN_RSN_OK);
        if (multi) counts[ICN_MIB_MM_ASS_OK]++;
      end
    endfunction

    function void step(mpkt_t m);
      if (m.lone) begin
        if (m.status == ICN_RSN_RX_RESET && open) begin
          abort(ICN_RSN_REASSEMBLY);
          open = 0;
        end
        return;
      end
      if (!m.cont) begin
        if (open) abort(ICN_RSN_REASSEMBLY);
        open = 1;
        over = 0;
        fc = m.fcnt;
        next_cc = 0;
        multi = 0;
        bytes.delete();
        take(m);
        return;
      end
      counts[ICN_MIB_MM_FRAG_RX]++;
      if (!open) begin
        counts[ICN_MIB_MM_SMD_ERROR]++;
        return;
      end
      if (m.fcnt != fc || m.ccnt != next_cc) begin
        abort(ICN_RSN_REASSEMBLY);
        open = 0;
        return;
      end
      next_cc++;
      multi = 1;
      take(m);
    endfunction
  endclass

  port_model model[NP];

  // Driver: each port sends its mPackets in order, bytes with random spacing
  mpkt_t send_q[NP][$];
  int byte_gap_max = 3;
  int start_spacing = 270;
  int port_spacing[NP];
  bit dense = 0;
  bit driving[NP];

  task automatic drive_port(int p);
    int last_start = -1000000;
    forever begin
      mpkt_t m;
      while (send_q[p].size() == 0) @(posedge clk);
      m = send_q[p].pop_front();
      driving[p] = 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      while (cycle - last_start < start_spacing || cycle - last_start < port_spacing[p])
        @(posedge clk);
      last_start = cycle;
      if (!m.lone) begin
        d_sof[p]  <= 1'b1;
        d_cont[p] <= m.cont;
        d_fcnt[p] <= m.fcnt;
        d_ccnt[p] <= m.ccnt;
        @(posedge clk);
        d_sof[p] <= 1'b0;
        d_cont[p] <= 1'($urandom());
        d_fcnt[p] <= 2'($urandom());
        d_ccnt[p] <= 2'($urandom());
        foreach (m.data[i]) begin
          if (!dense) repeat ($urandom_range(0, byte_gap_max)) @(posedge clk);
          d_valid[p] <= 1'b1;
          d_data[p]  <= m.data[i];
          @(posedge clk);
          d_valid[p] <= 1'b0;
          d_data[p]  <= 8'($urandom());
        end
        if (!dense) repeat ($urandom_range(0, 2)) @(posedge clk);
      end
      d_end[p]    <= 1'b1;
      d_final[p]  <= m.final_frag;
      d_status[p] <= m.status;
      @(posedge clk);
      d_end[p]    <= 1'b0;
      d_final[p]  <= 1'($urandom());
      d_status[p] <= 5'($urandom());
      driving[p] = 1'b0;
    end
  endtask

  function automatic void send(int p, mpkt_t m);
    model[p].step(m);
    send_q[p].push_back(m);
  endfunction

  // Receive monitor: every frame byte for byte against the model, in order
  byte unsigned got[NP][$];
  int delivered[NP];
  int status_seen[32];
  int last_status[NP];
  int last_bytes[NP];
  int prev_status[NP];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (prx_valid[p]) begin
          check(prx_first[p] == (got[p].size() == 0), $sformatf("port %0d first flag", p));
          got[p].push_back(prx_data[8*p+:8]);
        end
        if (prx_end[p]) begin
          if (model[p].expected.size() == 0) begin
            check(0, $sformatf("port %0d ended a frame the model does not have", p));
          end else begin
            frame_t f;
            f = model[p].expected.pop_front();
            check(prx_status[5*p+:5] == f.status,
                  $sformatf("port %0d frame %0d status %0d, model %0d", p, delivered[p],
                            prx_status[5*p+:5], f.status));
            check(got[p].size() == f.data.size(),
                  $sformatf("port %0d frame %0d has %0d bytes, model %0d", p, delivered[p],
                            got[p].size(), f.data.size()));
            if (got[p].size() == f.data.size()) begin
              foreach (f.data[i]) begin
                if (got[p][i] != f.data[i]) begin
                  check(0, $sformatf("port %0d frame %0d byte %0d is %02x, model %02x", p,
                                     delivered[p], i, got[p][i], f.data[i]));
                  break;
                end
              end
            end
          end
          status_seen[prx_status[5*p+:5]]++;
          prev_status[p] = last_status[p];
          last_status[p] = int'(prx_status[5*p+:5]);
          last_bytes[p]  = got[p].size();
          delivered[p]++;
          got[p].delete();
        end
      end
    end
  end

  // Layout copy: present ports match the full unit, absent ports stay quiet
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (LAYOUT[p]) begin
          if ({lay_valid[p], lay_first[p], lay_end[p]} != {prx_valid[p], prx_first[p], prx_end[p]}
              || (lay_valid[p] && lay_data[8*p+:8] != prx_data[8*p+:8])
              || (lay_end[p] && lay_status[5*p+:5] != prx_status[5*p+:5]))
            check(0, $sformatf("layout unit differs on port %0d", p));
        end else if (lay_valid[p] || lay_end[p]) begin
          check(0, $sformatf("layout unit drives absent port %0d", p));
        end
      end
    end
  end

  // Counter events of both units. An event adds its octet field to its counter.
  int counted[NP][64];
  int lay_counted[NP][64];
  int ready_pct = 100;
  int max_pending = 0;

  // With slow_ready set, an event is taken only in the last cycle of the MIB's worst wait
  localparam int MIB_WAIT = 38;
  bit slow_ready = 0;
  int mib_age = 0;
  int lay_mib_age = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mib_valid && mib_ready) counted[mib_port][mib_counter] += int'(mib_octets);
      if (lay_mib_valid && lay_mib_ready)
        lay_counted[lay_mib_port][lay_mib_counter] += int'(lay_mib_octets);
    end
    mib_age = (mib_valid && !mib_ready) ? mib_age + 1 : 0;
    lay_mib_age = (lay_mib_valid && !lay_mib_ready) ? lay_mib_age + 1 : 0;
    if (slow_ready) begin
      mib_ready     <= (mib_age >= MIB_WAIT - 1);
      lay_mib_ready <= (lay_mib_age >= MIB_WAIT - 1);
    end else begin
      mib_ready     <= ($urandom_range(0, 99) < ready_pct);
      lay_mib_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // deepest pending count seen on any port
  localparam int PEND_W = 10;

  always @(posedge clk) begin
    for (int k = 0; k < 10; k++) begin
      int depth;
      depth = int'(dut.g_port[12].g_present.u_mib_queue.mq_count_q[PEND_W*k+:PEND_W]);
      if (rst_n && depth > max_pending) max_pending = depth;
      depth = int'(dut.g_port[13].g_present.u_mib_queue.mq_count_q[PEND_W*k+:PEND_W]);
      if (rst_n && depth > max_pending) max_pending = depth;
      depth = int'(dut.g_port[0].g_present.u_mib_queue.mq_count_q[PEND_W*k+:PEND_W]);
      if (rst_n && depth > max_pending) max_pending = depth;
    end
  end

  task automatic wait_idle();
    int quiet = 0;
    int guard = 0;
    int saved = ready_pct;
    forever begin
      bit busy = 0;
      for (int p = 0; p < NP; p++) if (send_q[p].size() > 0 || driving[p]) busy = 1;
      if (!busy) break;
      @(posedge clk);
    end
    ready_pct = 100;
    while (quiet < 40) begin
      @(posedge clk);
      quiet = (mib_valid || lay_mib_valid || |prx_valid || |frag_valid || |frag_end) ? 0 : quiet + 1;
      if (++guard > 200000) begin
        $display("TEST FAILED: events or bytes still coming after the last mPacket");
        $fatal(1);
      end
    end
    ready_pct = saved;
  endtask

  // Counters of every port against the model, and the layout unit's against the same
  task automatic check_counts(string phase);
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < 64; c++) begin
        if (counted[p][c] != model[p].counts[c])
          check(0, $sformatf("%s: port %0d counter %0d is %0d, model %0d", phase, p, c,
                             counted[p][c], model[p].counts[c]));
        if (lay_counted[p][c] != (LAYOUT[p] ? model[p].counts[c] : 0))
          check(0, $sformatf("%s: layout port %0d counter %0d is %0d", phase, p, c,
                             lay_counted[p][c]));
      end
      check(model[p].expected.size() == 0,
            $sformatf("%s: port %0d has %0d frames not delivered", phase, p,
                      model[p].expected.size()));
    end
  endtask

  // Sending whole frames
  bit [1:0] tx_fcnt[NP];

  // fragments of a frame: a start and up to max_conts continuations, cut at random points
  function automatic void fragment(input byte unsigned f[$], input int max_conts, input int p,
                                   ref mpkt_t list[$]);
    int cuts[$];
    int conts = $urandom_range(0, max_conts);
    int at = 0;
    list.delete();
    if (f.size() < conts + 1) conts = 0;
    for (int i = 0; i < conts; i++) cuts.push_back($urandom_range(0, f.size()));
    cuts.sort();
    cuts.push_back(f.size());
    for (int i = 0; i <= conts; i++) begin
      mpkt_t m = new();
      m.cont = (i != 0);
      m.fcnt = tx_fcnt[p];
      m.ccnt = 2'(i - 1);
      for (int b = at; b < cuts[i]; b++) m.data.push_back(f[b]);
      at = cuts[i];
      m.final_frag = (i == conts);
      m.status = ICN_RSN_OK;
      list.push_back(m);
    end
    tx_fcnt[p]++;
  endfunction

  // a frame in pieces of equal size, the last taking the remainder
  function automatic void split(input int p, input byte unsigned f[$], input int pieces,
                                ref mpkt_t list[$]);
    int size = f.size() / pieces;
    list.delete();
    for (int i = 0; i < pieces; i++) begin
      mpkt_t m = new();
      int last = (i == pieces - 1) ? f.size() - 1 : size * (i + 1) - 1;
      m.cont = (i != 0);
      m.fcnt = tx_fcnt[p];
      m.ccnt = 2'(i - 1);
      m.data = f[size*i:last];
      m.final_frag = (i == pieces - 1);
      m.status = ICN_RSN_OK;
      list.push_back(m);
    end
    tx_fcnt[p]++;
  endfunction

  function automatic mpkt_t copy_of(mpkt_t m);
    mpkt_t c = new();
    c.lone = m.lone;
    c.cont = m.cont;
    c.fcnt = m.fcnt;
    c.ccnt = m.ccnt;
    c.data = m.data;
    c.final_frag = m.final_frag;
    c.status = m.status;
    return c;
  endfunction

  function automatic int pick_len();
    int r = $urandom_range(0, 99);
    if (r < 70) return $urandom_range(64, 300);
    if (r < 90) return $urandom_range(301, 1522);
    return $urandom_range(1400, 1522);
  endfunction

  // Fault kinds of the random phase
  typedef enum int {
    F_NONE,
    F_FCS,
    F_RUNT,
    F_OVERSIZE,
    F_LOST_CONT,
    F_DUP_CONT,
    F_DUP_START,
    F_REORDER,
    F_BAD_FCNT,
    F_BAD_CCNT,
    F_START_WHILE_OPEN,
    F_ORPHAN_CONT,
    F_LOST_FINAL,
    F_LOST_FINAL_AND_START,
    F_CUT,
    F_RUNT_STATUS,
    F_BAD_MCRC,
    F_LONE_RESET,
    F_EMPTY_FRAGMENT,
    F_KINDS
  } fault_t;

  int fault_seen[F_KINDS];
  bit drop_next_start[NP];

  task automatic send_frame(int p, fault_t fault);
    byte unsigned f[$];
    mpkt_t list[$];
    int len = pick_len();
    int max_conts = ($urandom_range(0, 3) == 0) ? 7 : 3;

    if (fault == F_RUNT) len = $urandom_range(5, 63);
    if (fault == F_OVERSIZE) len = $urandom_range(1523, 1700);
    make_frame(len, f);
    if (fault == F_FCS) f[$urandom_range(0, f.size() - 1)] ^= 8'(1 << $urandom_range(0, 7));
    fragment(f, max_conts, p, list);

    // faults that need continuations fall back to a clean frame without them
    if (list.size() < 2 && fault inside {F_DUP_CONT, F_REORDER, F_BAD_FCNT, F_BAD_CCNT,
                                         F_LOST_FINAL, F_LOST_FINAL_AND_START, F_BAD_MCRC,
                                         F_START_WHILE_OPEN})
      fault = F_NONE;
    if (list.size() < 3 && fault == F_LOST_CONT) fault = F_NONE;

    case (fault)
      F_LOST_CONT: list.delete($urandom_range(1, list.size() - 2));
      F_DUP_CONT: begin
        int i = $urandom_range(1, list.size() - 1);
        list.insert(i + 1, copy_of(list[i]));
      end
      F_DUP_START: list.insert(1, copy_of(list[0]));
      F_REORDER: begin
        int i = $urandom_range(0, list.size() - 2);
        mpkt_t t = list[i];
        list[i] = list[i+1];
        list[i+1] = t;
      end
      F_BAD_FCNT: begin
        int i = $urandom_range(1, list.size() - 1);
        list[i].fcnt ^= 2'($urandom_range(1, 3));
      end
      F_BAD_CCNT: begin
        int i = $urandom_range(1, list.size() - 1);
        list[i].ccnt ^= 2'($urandom_range(1, 3));
      end
      F_START_WHILE_OPEN: list = list[0:$urandom_range(0, list.size() - 2)];
      F_LOST_FINAL: list.delete(list.size() - 1);
      F_LOST_FINAL_AND_START: begin
        list.delete(list.size() - 1);
        drop_next_start[p] = 1;
      end
      F_CUT: begin
        int i = $urandom_range(0, list.size() - 1);
        int keep = $urandom_range(0, list[i].data.size());
        while (list[i].data.size() > keep) list[i].data.delete(list[i].data.size() - 1);
        case ($urandom_range(0, 3))
          0: list[i].status = ICN_RSN_JABBER;
          1: list[i].status = ICN_RSN_RX_TIMEOUT;
          2: list[i].status = ICN_RSN_RX_ERROR;
          default: list[i].status = ICN_RSN_RX_RESET;
        endcase
        list[i].final_frag = 1'($urandom());
        if ($urandom_range(0, 1)) list = list[0:i];
      end
      F_RUNT_STATUS: begin
        int i = $urandom_range(0, list.size() - 1);
        list[i].status = ICN_RSN_RUNT;
        list[i].final_frag = 1'($urandom());
      end
      F_BAD_MCRC: list[$urandom_range(0, list.size() - 2)].final_frag = 1'b1;
      F_OVERSIZE: begin
        // now and then a cut at the end, which outranks the length
        case ($urandom_range(0, 5))
          0: list[list.size()-1].status = ICN_RSN_RX_ERROR;
          1: list[list.size()-1].status = ICN_RSN_JABBER;
          2: list[list.size()-1].status = ICN_RSN_RUNT;
          default: ;
        endcase
      end
      F_EMPTY_FRAGMENT: begin
        mpkt_t e = new();
        int i = $urandom_range(0, list.size() - 1);
        e.cont = 1'b1;
        e.fcnt = list[0].fcnt;
        e.final_frag = 1'b0;
        e.status = ICN_RSN_OK;
        if (i == 0) begin
          // the start fragment goes out empty and its bytes follow as a continuation
          e.data = list[0].data;
          e.final_frag = list[0].final_frag;
          list[0].data.delete();
          list[0].final_frag = 1'b0;
          list.insert(1, e);
        end else begin
          list.insert(i, e);
        end
        for (int j = 1; j < list.size(); j++) list[j].ccnt = 2'(j - 1);
      end
      default: ;
    endcase
    fault_seen[fault]++;

    if (drop_next_start[p] && fault != F_LOST_FINAL_AND_START) begin
      drop_next_start[p] = 0;
      if (list.size() > 1) list.delete(0);
    end

    foreach (list[i]) send(p, list[i]);
  endtask

  task automatic send_orphan(int p);
    mpkt_t m = new();
    m.cont = 1'b1;
    m.fcnt = 2'($urandom());
    m.ccnt = 2'($urandom());
    repeat ($urandom_range(0, 80)) m.data.push_back(8'($urandom()));
    m.final_frag = 1'($urandom());
    m.status = ICN_RSN_OK;
    send(p, m);
  endtask

  task automatic send_lone_reset(int p);
    mpkt_t m = new();
    m.lone = 1'b1;
    m.status = ($urandom_range(0, 3) == 0) ? ICN_RSN_RX_ERROR : ICN_RSN_RX_RESET;
    send(p, m);
  endtask

  task automatic random_traffic(int p, int frames, int fault_pct);
    for (int i = 0; i < frames; i++) begin
      fault_t fault = F_NONE;
      if ($urandom_range(0, 99) < fault_pct) fault = fault_t'($urandom_range(1, F_KINDS - 1));
      case (fault)
        F_ORPHAN_CONT: begin
          send_orphan(p);
          fault_seen[fault]++;
        end
        F_LONE_RESET: begin
          send_lone_reset(p);
          fault_seen[fault]++;
        end
        default: send_frame(p, fault);
      endcase
    end
  endtask

  // Counter deltas over a directed case
  int marked[64];

  task automatic mark(int p);
    for (int c = 0; c < 64; c++) marked[c] = counted[p][c];
  endtask

  function automatic int delta(int p, int c);
    return counted[p][c] - marked[c];
  endfunction

  // Flood of the shortest mPackets: every event kind on every port at once
  task automatic flood_mpkt(int p);
    mpkt_t m = new();
    int r = $urandom_range(0, 99);
    m.fcnt = tx_fcnt[p];
    m.status = ICN_RSN_OK;
    if (r < 25) begin
      m.cont = 1'b1;
      m.fcnt = 2'($urandom());
      m.ccnt = 2'($urandom());
      m.final_frag = 1'($urandom());
    end else if (r < 45) begin
      m.final_frag = 1'b0;
    end else if (r < 60) begin
      m.final_frag = 1'b1;
    end else if (r < 80) begin
      case ($urandom_range(0, 3))
        0: m.status = ICN_RSN_RX_ERROR;
        1: m.status = ICN_RSN_JABBER;
        2: m.status = ICN_RSN_RX_TIMEOUT;
        default: m.status = ICN_RSN_RX_RESET;
      endcase
      m.final_frag = 1'($urandom());
    end else if (r < 90) begin
      m.lone = 1'b1;
      m.status = ICN_RSN_RX_RESET;
    end else if (r < 95) begin
      m.data.push_back(8'($urandom()));
      m.status = ICN_RSN_RUNT;
    end else begin
      // a clean frame in two pieces, for MM_ASS_OK
      byte unsigned f[$];
      mpkt_t l[$];
      make_frame(64, f);
      split(p, f, 2, l);
      foreach (l[i]) send(p, l[i]);
      return;
    end
    if (!m.cont && !m.lone) tx_fcnt[p]++;
    send(p, m);
  endtask

  // Directed cases from the merge link model and the receive rules, with the outcome written
  // out here rather than taken from the model
  task automatic directed();
    byte unsigned f[$];
    mpkt_t a[$], b[$], c[$];
    int d0;
    bit [4:0] cut_reasons[4] = '{ICN_RSN_RX_ERROR, ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT,
                                 ICN_RSN_RX_RESET};

    // Final fragment of a preempted frame lost, nothing preemptable after it
    mark(0);
    d0 = delivered[0];
    make_frame(200, f);
    split(0, f, 3, a);
    send(0, a[0]);
    send(0, a[1]);
    wait_idle();
    repeat (2000) @(posedge clk);
    check(delivered[0] == d0, "lost final: a frame was delivered");
    check(delta(0, ICN_MIB_MM_ASS_ERROR) == 0, "lost final: counted before the next start");
    make_frame(300, f);
    split(0, f, 2, b);
    foreach (b[i]) send(0, b[i]);
    wait_idle();
    check(delivered[0] == d0 + 2, "lost final: expected the aborted frame and the next one");
    check(delta(0, ICN_MIB_MM_ASS_ERROR) == 1, "lost final: one reassembly error");
    check(delta(0, ICN_MIB_DROP_BASE + ICN_RSN_REASSEMBLY) == 0,
          "lost final: the aborted frame had bytes, so the writer counts it");
    check(delta(0, ICN_MIB_MM_ASS_OK) == 1, "lost final: next frame reassembled");
    check(delta(0, ICN_MIB_MM_FRAG_RX) == 2, "lost final: two continuations received");
    check(status_seen[ICN_RSN_REASSEMBLY] > 0, "lost final: no REASSEMBLY end");

    // Final fragment of n and start fragment of n+1 lost
    mark(1);
    d0 = delivered[1];
    for (int n = 0; n < 3; n++) begin
      make_frame(240, f);
      split(1, f, 3, c);
      if (n == 0) c.delete(2);
      if (n == 1) c.delete(0);
      foreach (c[i]) send(1, c[i]);
    end
    wait_idle();
    check(delivered[1] == d0 + 2, "lost final and start: frame n ends aborted and n+2 is delivered");
    check(delta(1, ICN_MIB_MM_ASS_ERROR) == 1, "lost final and start: one reassembly error");
    check(delta(1, ICN_MIB_MM_SMD_ERROR) == 1,
          "lost final and start: the second continuation of n+1 finds no frame open");
    check(delta(1, ICN_MIB_MM_ASS_OK) == 1, "lost final and start: only n+2 reassembled");
    check(delta(1, ICN_MIB_MM_FRAG_RX) == 5, "lost final and start: five continuations");

    // Start fragment while a frame is open
    mark(2);
    d0 = delivered[2];
    make_frame(128, f);
    begin
      mpkt_t s = new();
      s.fcnt = tx_fcnt[2]++;
      s.data = f[0:63];
      s.status = ICN_RSN_OK;
      send(2, s);
    end
    make_frame(100, f);
    begin
      mpkt_t s = new();
      s.fcnt = tx_fcnt[2]++;
      s.data = f;
      s.final_frag = 1;
      s.status = ICN_RSN_OK;
      send(2, s);
    end
    wait_idle();
    check(delivered[2] == d0 + 2, "start while open: aborted frame and new frame");
    check(delta(2, ICN_MIB_MM_ASS_ERROR) == 1, "start while open: one reassembly error");
    check(delta(2, ICN_MIB_MM_ASS_OK) == 0, "start while open: new frame was one mPacket");

    // Aborted before any byte: an empty start fragment and a continuation with a bad count
    mark(3);
    d0 = delivered[3];
    begin
      mpkt_t s = new(), k = new();
      s.fcnt = tx_fcnt[3];
      s.status = ICN_RSN_OK;
      k.cont = 1;
      k.fcnt = tx_fcnt[3]++;
      k.ccnt = 2;
      repeat (70) k.data.push_back(8'($urandom()));
      k.final_frag = 1;
      k.status = ICN_RSN_OK;
      send(3, s);
      send(3, k);
    end
    wait_idle();
    check(delivered[3] == d0, "empty abort: nothing reaches the writer");
    check(delta(3, ICN_MIB_MM_ASS_ERROR) == 1, "empty abort: one reassembly error");
    check(delta(3, ICN_MIB_DROP_BASE + ICN_RSN_REASSEMBLY) == 1, "empty abort: REASSEMBLY drop");
    check(delta(3, ICN_MIB_MM_FRAG_RX) == 1, "empty abort: continuation counted");

    // Oversize over three fragments: 1,522 bytes pass and the frame ends with its final
    // fragment
    mark(12);
    d0 = delivered[12];
    make_frame(1600, f);
    split(12, f, 3, c);
    foreach (c[i]) send(12, c[i]);
    wait_idle();
    check(delivered[12] == d0 + 1, "oversize: one frame ended");
    check(last_status[12] == ICN_RSN_OVERSIZE && last_bytes[12] == FRAME_MAX,
          $sformatf("oversize: status %0d after %0d bytes", last_status[12], last_bytes[12]));
    check(delta(12, ICN_MIB_MM_FRAG_RX) == 2 && delta(12, ICN_MIB_MM_SMD_ERROR) == 0,
          "oversize: later fragments are part of the frame");
    check(delta(12, ICN_MIB_MM_ASS_ERROR) == 0, "oversize: not an assembly error");

    // A 1,600-byte frame as a start fragment of 1,000 bytes and a continuation of 600, cut
    // at its end: the cut outranks the length and aborts the frame
    foreach (cut_reasons[k]) begin
      mark(13);
      d0 = delivered[13];
      make_frame(1600, f);
      split(13, f, 2, c);
      c[0].data = f[0:999];
      c[1].data = f[1000:1599];
      c[1].status = cut_reasons[k];
      foreach (c[i]) send(13, c[i]);
      wait_idle();
      check(delivered[13] == d0 + 1 && last_status[13] == cut_reasons[k] &&
            last_bytes[13] == FRAME_MAX,
            $sformatf("oversize cut with %0d: status %0d after %0d bytes", cut_reasons[k],
                      last_status[13], last_bytes[13]));
      check(delta(13, ICN_MIB_MM_ASS_ERROR) == 1,
            $sformatf("oversize cut with %0d: one reassembly error", cut_reasons[k]));
    end

    // An oversize frame left open is still aborted by a start fragment, and by a continuation
    // with a wrong count
    for (int k = 0; k < 2; k++) begin
      mark(12);
      d0 = delivered[12];
      make_frame(1600, f);
      split(12, f, 3, c);
      c[0].data = f[0:999];
      c[1].data = f[1000:1599];
      c[1].final_frag = 1'b0;
      c[2].data.delete();
      c[2].ccnt = 2'd3;
      send(12, c[0]);
      send(12, c[1]);
      if (k == 1) send(12, c[2]);
      make_frame(100, f);
      split(12, f, 1, b);
      send(12, b[0]);
      wait_idle();
      check(delivered[12] == d0 + 2, $sformatf("open oversize %0d: two frames ended", k));
      check(prev_status[12] == ICN_RSN_REASSEMBLY && delta(12, ICN_MIB_MM_ASS_ERROR) == 1,
            $sformatf("open oversize %0d: ended with %0d, not aborted", k, prev_status[12]));
      check(last_status[12] == ICN_RSN_OK, $sformatf("open oversize %0d: next frame lost", k));
    end
  endtask

  initial begin
    for (int p = 0; p < NP; p++) begin
      model[p] = new(p);
      d_sof[p] = 0;
      d_cont[p] = 0;
      d_fcnt[p] = 0;
      d_ccnt[p] = 0;
      d_valid[p] = 0;
      d_data[p] = 0;
      d_end[p] = 0;
      d_final[p] = 0;
      d_status[p] = 0;
      tx_fcnt[p] = 2'($urandom());
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int p = 0; p < NP; p++) begin
      automatic int port = p;
      fork
        drive_port(port);
      join_none
    end

    directed();
    check_counts("directed");
    $display("directed cases done at cycle %0d", cycle);

    // Clean traffic on every port
    for (int p = 0; p < NP; p++) random_traffic(p, 40, 0);
    wait_idle();
    check_counts("clean");
    $display("clean phase done at cycle %0d", cycle);

    // Faults on every port, with the event port stalling
    for (int phase = 0; phase < 4; phase++) begin
      ready_pct = (phase % 2) ? 50 : 100;
      dense = (phase == 2);
      for (int p = 0; p < NP; p++) random_traffic(p, 60, 60);
      wait_idle();
      check_counts($sformatf("faults %0d", phase));
      $display("fault phase %0d done at cycle %0d", phase, cycle);
    end

    // A burst of short faulty mPackets on one trunk while the event port is held
    $display("deepest pending count before the burst %0d", max_pending);
    ready_pct = 0;
    start_spacing = 40;
    send_lone_reset(12);
    for (int i = 0; i < 6; i++) send_orphan(12);
    while (send_q[12].size() > 0 || driving[12]) @(posedge clk);
    repeat (100) @(posedge clk);
    start_spacing = 270;
    ready_pct = 100;
    wait_idle();
    check_counts("burst");
    check(max_pending >= 5, $sformatf("burst reached only %0d pending events", max_pending));

    // Flood at the worst event rate: a trunk raises an mPacket every 10 cycles (a GMII orphan
    // continuation needs 12.8) and a spur every 80 (an MII runt start needs 80), and the event
    // port takes each event only in the last cycle of the MIB's worst wait.
    begin
      int flood_start;
      flood_start = cycle;
      max_pending = 0;
      dense = 1;
      start_spacing = 0;
      slow_ready = 1;
      for (int p = 0; p < NP; p++) port_spacing[p] = (p >= 12) ? 10 : 80;
      for (int p = 0; p < NP; p++) begin
        for (int i = 0; i < ((p >= 12) ? 16000 : 2000); i++) flood_mpkt(p);
      end
      forever begin
        bit busy;
        busy = 0;
        for (int p = 0; p < NP; p++) if (send_q[p].size() > 0 || driving[p]) busy = 1;
        if (!busy) break;
        @(posedge clk);
      end

      slow_ready = 0;
      wait_idle();
      for (int p = 0; p < NP; p++) port_spacing[p] = 0;
      start_spacing = 270;
      dense = 0;
      check_counts("flood");
      $display("flood done at cycle %0d after %0d cycles, deepest pending count %0d", cycle,
               cycle - flood_start, max_pending);
      check(max_pending >= 100, $sformatf("flood reached only %0d pending events", max_pending));
    end

    // Core reset with frames left open: every context starts closed again
    for (int p = 0; p < NP; p++) begin
      byte unsigned f[$];
      mpkt_t l[$];
      make_frame(200, f);
      fragment(f, 0, p, l);
      l[0].final_frag = 0;
      send(p, l[0]);
    end
    wait_idle();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int p = 0; p < NP; p++) begin
      model[p].reset();
      got[p].delete();
      for (int c = 0; c < 64; c++) begin
        counted[p][c] = 0;
        lay_counted[p][c] = 0;
        model[p].counts[c] = 0;
      end
      send_orphan(p);
      random_traffic(p, 10, 30);
    end
    wait_idle();
    check_counts("after reset");

    // Every status, event kind and fault must have come up
    foreach (status_seen[s]) begin
      if (s inside {ICN_RSN_OK, ICN_RSN_FCS, ICN_RSN_RUNT, ICN_RSN_OVERSIZE, ICN_RSN_RX_ERROR,
                    ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT, ICN_RSN_REASSEMBLY, ICN_RSN_RX_RESET})
        check(status_seen[s] > 0, $sformatf("no frame ended with status %0d", s));
    end
    for (int k = 1; k < F_KINDS; k++)
      check(fault_seen[k] > 0, $sformatf("fault %0d never injected", k));
    begin
      int total = 0;
      foreach (delivered[p]) total += delivered[p];
      $display("frames ended %0d, deepest pending count %0d, checks %0d", total, max_pending,
               checks);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule
