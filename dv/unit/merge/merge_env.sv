// One line port with reader models, a link partner that speaks the merge sublayer, and a
// scoreboard that checks every mPacket, fragment and counter event against the specification
`timescale 1ns / 1ps

module merge_env #(
    parameter int  W        = 4,
    parameter real LINE_NS  = 400.0,
    parameter real TICK_NS  = 100000.0,
    parameter int  N_RANDOM = 40
) (
    input  logic clk_core,
    output bit   done
);

  localparam int L = 8 / W;
  localparam bit SPUR = (W == 4);
  localparam string NAME = SPUR ? "spur" : "trunk";
  localparam int IPG_LANES = 12 * L;
  localparam real BYTE_NS = LINE_NS * L;

  // Reason codes and counters as the interface specification numbers them
  localparam int RSN_OK = 0;
  localparam int RSN_FCS = 1;
  localparam int RSN_RX_ERROR = 4;
  localparam int RSN_JABBER = 5;
  localparam int RSN_RX_RESET = 8;
  localparam int RSN_PORT_DOWN = 20;
  localparam int RSN_RX_DISABLED = 21;

  localparam int MIB_TX_FRAMES = 3;
  localparam int MIB_TX_UNDERRUN = 6;
  localparam int MIB_RX_CUTOFF = 7;
  localparam int MIB_RX_REENABLE = 8;
  localparam int MIB_MM_SMD_ERROR = 13;
  localparam int MIB_MM_FRAG_TX = 16;
  localparam int MIB_MM_HOLD = 17;
  localparam int MIB_MM_VERIFY_FAIL = 18;
  localparam int MIB_DROP_BASE = 32;

  // Delimiters
  localparam byte unsigned SMD_E = 8'hD5;
  localparam byte unsigned SMD_V = 8'h07;
  localparam byte unsigned SMD_R = 8'h19;
  localparam byte unsigned SMD_S[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  localparam byte unsigned SMD_C[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  localparam byte unsigned FRAG_CNT[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  localparam int VS_UNKNOWN = 0;
  localparam int VS_INITIAL = 1;
  localparam int VS_VERIFYING = 2;
  localparam int VS_SUCCEEDED = 3;
  localparam int VS_FAILED = 4;
  localparam int VS_DISABLED = 5;

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------------------
  // Clocks and DUT

  logic rx_clk = 1'b0;
  logic tx_clk = 1'b0;

  // the line clocks stop once this port is done, to save simulation time
  initial begin
    #(LINE_NS * 0.093);
    while (!done) #(LINE_NS / 2.0 * (1.0 - 70.0e-6)) rx_clk = ~rx_clk;
  end

  initial begin
    #(LINE_NS * 0.281);
    while (!done) #(LINE_NS / 2.0 * (1.0 + 50.0e-6)) tx_clk = ~tx_clk;
  end

  logic          rst_core_n = 1'b1;
  logic          init_done = 1'b0;
  logic          rst_rx_n = 1'b1;
  logic          rst_tx_n = 1'b1;

  logic [ W-1:0] rxd = '0;
  logic          rx_dv = 1'b0;
  logic          rx_er = 1'b0;
  wire  [ W-1:0] txd;
  wire           tx_en;
  wire           tx_er;

  wire           rx_valid;
  wire  [   7:0] rx_data;
  wire           rx_first;
  wire           rx_end;
  wire  [   4:0] rx_status;

  logic          tx_valid = 1'b0;
  wire           tx_ready;
  logic [   7:0] tx_data = 8'd0;
  logic          tx_first = 1'b0;
  logic          tx_last = 1'b0;
  logic          tx_fcs_gen = 1'b0;
  logic          tx_pending = 1'b0;

  logic          ptx_valid = 1'b0;
  wire           ptx_ready;
  logic [   7:0] ptx_data = 8'd0;
  logic          ptx_first = 1'b0;
  logic          ptx_last = 1'b0;
  logic          ptx_fcs_gen = 1'b0;
  logic [  10:0] ptx_len = 11'd0;

  wire           frag_sof;
  wire           frag_cont;
  wire  [   1:0] frag_fcnt;
  wire  [   1:0] frag_ccnt;
  wire           frag_valid;
  wire  [   7:0] frag_data;
  wire           frag_end;
  wire           frag_final;
  wire  [   4:0] frag_status;

  logic          cfg_rx_enable = 1'b1;
  logic          cfg_tx_enable = 1'b1;
  logic [  15:0] cfg_jabber_limit = 16'h07D0;
  logic [  15:0] cfg_tx_max_bytes = 16'h0640;
  logic          cfg_rx_reenable = 1'b0;
  logic          cfg_mm_enable = 1'b0;
  logic          cfg_mm_disable_verify = 1'b0;
  logic [   1:0] cfg_mm_add_frag_size = 2'd0;
  logic [   6:0] cfg_mm_verify_time = 7'd2;
  logic [   3:0] cfg_mm_verify_limit = 4'd3;
  logic          hold = 1'b0;
  logic          tick_1ms = 1'b0;

  wire           sts_rx_cut;
  wire           sts_port_down;
  wire           sts_tx_open;
  wire           sts_ptx_open;
  wire           sts_tx_active;
  wire           sts_tx_pre;
  wire  [   2:0] sts_mm_status;
  wire           sts_mm_active;
  wire           sts_mm_verifying;
  wire           sts_mm_hold;
  wire           ev_verify_fail;

  wire           mib_valid;
  logic          mib_ready = 1'b0;
  wire  [   5:0] mib_counter;
  wire  [  15:0] mib_octets;

  // merge sublayer boundary, for the cut decision model
  wire           mon_e_valid;
  wire           mon_p_valid;
  wire           mon_wr_en;
  wire  [ W+1:0] mon_wr_data;
  wire           mon_start;
  wire  [   7:0] mon_smd;
  wire           mon_start_e;
  wire           mon_tx_in_reset;

  if (SPUR) begin : g_spur
    /* verilator lint_off PINCONNECTEMPTY */
    icn_spur_port #(
        .PORT(3)
    ) dut (
        .clk_core             (clk_core),
        .rst_core_n           (rst_core_n),
        .init_done            (init_done),
        .mii_rx_clk           (rx_clk),
        .mii_rxd              (rxd),
        .mii_rx_dv            (rx_dv),
        .mii_rx_er            (rx_er),
        .mii_tx_clk           (tx_clk),
        .mii_txd              (txd),
        .mii_tx_en            (tx_en),
        .mii_tx_er            (tx_er),
        .rst_rx_n             (rst_rx_n),
        .rst_tx_n             (rst_tx_n),
        .rx_valid             (rx_valid),
        .rx_data              (rx_data),
        .rx_first             (rx_first),
        .rx_end               (rx_end),
        .rx_status            (rx_status),
        .tx_valid             (tx_valid),
        .tx_ready             (tx_ready),
        .tx_data              (tx_data),
        .tx_first             (tx_first),
        .tx_last              (tx_last),
        .tx_fcs_gen           (tx_fcs_gen),
        .tx_pending           (tx_pending),
        .ptx_valid            (ptx_valid),
        .ptx_ready            (ptx_ready),
        .ptx_data             (ptx_data),
        .ptx_first            (ptx_first),
        .ptx_last             (ptx_last),
        .ptx_fcs_gen          (ptx_fcs_gen),
        .ptx_len              (ptx_len),
        .frag_sof             (frag_sof),
        .frag_cont            (frag_cont),
        .frag_fcnt            (frag_fcnt),
        .frag_ccnt            (frag_ccnt),
        .frag_valid           (frag_valid),
        .frag_data            (frag_data),
        .frag_end             (frag_end),
        .frag_final           (frag_final),
        .frag_status          (frag_status),
        .cfg_rx_enable        (cfg_rx_enable),
        .cfg_tx_enable        (cfg_tx_enable),
        .cfg_jabber_limit     (cfg_jabber_limit),
        .cfg_rx_timeout       (16'h0640),
        .cfg_tx_stall         (16'h0640),
        .cfg_tx_max_bytes     (cfg_tx_max_bytes),
        .cfg_rx_reenable      (cfg_rx_reenable),
        .cfg_tx_reenable      (1'b0),
        .cfg_mm_enable        (cfg_mm_enable),
        .cfg_mm_disable_verify(cfg_mm_disable_verify),
        .cfg_mm_add_frag_size (cfg_mm_add_frag_size),
        .cfg_mm_verify_time   (cfg_mm_verify_time),
        .cfg_mm_verify_limit  (cfg_mm_verify_limit),
        .hold                 (hold),
        .tick_1ms             (tick_1ms),
        .sts_rx_cut           (sts_rx_cut),
        .sts_tx_cut           (),
        .sts_rx_in_reset      (),
        .sts_tx_in_reset      (),
        .sts_port_down        (sts_port_down),
        .sts_tx_open          (sts_tx_open),
        .sts_ptx_open         (sts_ptx_open),
        .sts_tx_active        (sts_tx_active),
        .sts_tx_pre           (sts_tx_pre),
        .sts_mm_status        (sts_mm_status),
        .sts_mm_active        (sts_mm_active),
        .sts_mm_verifying     (sts_mm_verifying),
        .sts_mm_hold          (sts_mm_hold),
        .ev_verify_fail       (ev_verify_fail),
        .mib_valid            (mib_valid),
        .mib_ready            (mib_ready),
        .mib_counter          (mib_counter),
        .mib_octets           (mib_octets)
    );
    /* verilator lint_on PINCONNECTEMPTY */
    assign mon_e_valid = dut.u_merge.e_valid;
    assign mon_p_valid = dut.u_merge.p_valid;
    assign mon_wr_en   = dut.txf_wr_en;
    assign mon_wr_data = dut.txf_wr_data;
    assign mon_start   = dut.u_merge.pkt_valid && dut.u_merge.pkt_ready;
    assign mon_smd     = dut.u_merge.pkt_smd;
    assign mon_start_e = dut.u_merge.u_tx.sel_e;
    assign mon_tx_in_reset = dut.txf_wr_in_reset;
  end else begin : g_trunk
    /* verilator lint_off PINCONNECTEMPTY */
    icn_trunk_port #(
        .PORT(12)
    ) dut (
        .clk_core             (clk_core),
        .rst_core_n           (rst_core_n),
        .init_done            (init_done),
        .gmii_rx_clk          (rx_clk),
        .gmii_rxd             (rxd),
        .gmii_rx_dv           (rx_dv),
        .gmii_rx_er           (rx_er),
        .gmii_tx_clk          (tx_clk),
        .gmii_gtx_clk         (),
        .gmii_txd             (txd),
        .gmii_tx_en           (tx_en),
        .gmii_tx_er           (tx_er),
        .rst_rx_n             (rst_rx_n),
        .rst_tx_n             (rst_tx_n),
        .rx_valid             (rx_valid),
        .rx_data              (rx_data),
        .rx_first             (rx_first),
        .rx_end               (rx_end),
        .rx_status            (rx_status),
        .tx_valid             (tx_valid),
        .tx_ready             (tx_ready),
        .tx_data              (tx_data),
        .tx_first             (tx_first),
        .tx_last              (tx_last),
        .tx_fcs_gen           (tx_fcs_gen),
        .tx_pending           (tx_pending),
        .ptx_valid            (ptx_valid),
        .ptx_ready            (ptx_ready),
        .ptx_data             (ptx_data),
        .ptx_first            (ptx_first),
        .ptx_last             (ptx_last),
        .ptx_fcs_gen          (ptx_fcs_gen),
        .ptx_len              (ptx_len),
        .frag_sof             (frag_sof),
        .frag_cont            (frag_cont),
        .frag_fcnt            (frag_fcnt),
        .frag_ccnt            (frag_ccnt),
        .frag_valid           (frag_valid),
        .frag_data            (frag_data),
        .frag_end             (frag_end),
        .frag_final           (frag_final),
        .frag_status          (frag_status),
        .cfg_rx_enable        (cfg_rx_enable),
        .cfg_tx_enable        (cfg_tx_enable),
        .cfg_mm_enable        (cfg_mm_enable),
        .cfg_mm_disable_verify(cfg_mm_disable_verify),
        .cfg_mm_add_frag_size (cfg_mm_add_frag_size),
        .cfg_mm_verify_time   (cfg_mm_verify_time),
        .cfg_mm_verify_limit  (cfg_mm_verify_limit),
        .hold                 (hold),
        .tick_1ms             (tick_1ms),
        .sts_rx_in_reset      (),
        .sts_tx_in_reset      (),
        .sts_port_down        (sts_port_down),
        .sts_tx_open          (sts_tx_open),
        .sts_ptx_open         (sts_ptx_open),
        .sts_tx_active        (sts_tx_active),
        .sts_tx_pre           (sts_tx_pre),
        .sts_mm_status        (sts_mm_status),
        .sts_mm_active        (sts_mm_active),
        .sts_mm_verifying     (sts_mm_verifying),
        .sts_mm_hold          (sts_mm_hold),
        .ev_verify_fail       (ev_verify_fail),
        .mib_valid            (mib_valid),
        .mib_ready            (mib_ready),
        .mib_counter          (mib_counter),
        .mib_octets           (mib_octets)
    );
    /* verilator lint_on PINCONNECTEMPTY */
    assign sts_rx_cut  = 1'b0;
    assign mon_e_valid = dut.u_merge.e_valid;
    assign mon_p_valid = dut.u_merge.p_valid;
    assign mon_wr_en   = dut.txf_wr_en;
    assign mon_wr_data = dut.txf_wr_data;
    assign mon_start   = dut.u_merge.pkt_valid && dut.u_merge.pkt_ready;
    assign mon_smd     = dut.u_merge.pkt_smd;
    assign mon_start_e = dut.u_merge.u_tx.sel_e;
    assign mon_tx_in_reset = dut.txf_wr_in_reset;
  end

  // Shaper window against the pins
  wire_window_check #(
      .W      (W),
      .LINE_NS(LINE_NS),
      .NAME   (NAME)
  ) u_window (
      .clk_core   (clk_core),
      .enable     (rst_core_n && init_done),
      .tx_clk     (tx_clk),
      .tx_en      (tx_en),
      .tx_er      (tx_er),
      .txd        (txd),
      .tx_in_reset(mon_tx_in_reset),
      .tx_active  (sts_tx_active),
      .tx_pre     (sts_tx_pre)
  );

  // The millisecond tick is sped up to TICK_NS so that verification runs in simulation time
  initial begin
    forever begin
      #(TICK_NS);
      @(posedge clk_core);
      tick_1ms <= 1'b1;
      @(posedge clk_core);
      tick_1ms <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Failure reporting and CRC

  function automatic void fail(string msg);
    $display("TEST FAILED: %s: %s (at %0t)", NAME, msg, $time);
    $fatal(1, msg);
  endfunction

  function automatic void note(string msg);
    $display("%s: %s (at %0t)", NAME, msg, $time);
    $fflush();
  endfunction

  bit [31:0] crc_table[256];

  function automatic void crc_init();
    for (int i = 0; i < 256; i++) begin
      bit [31:0] c = i;
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
      crc_table[i] = c;
    end
  endfunction

  function automatic bit [31:0] fcs_of(bytes_t b);
    bit [31:0] c = 32'hFFFFFFFF;
    foreach (b[i]) c = crc_table[(c^b[i])&8'hFF] ^ (c >> 8);
    return ~c;
  endfunction

  function automatic bytes_t with_fcs(bytes_t b);
    bytes_t r = b;
    bit [31:0] f = fcs_of(b);
    for (int i = 0; i < 4; i++) r.push_back(f[8*i+:8]);
    return r;
  endfunction

  // data followed by its mCRC: the FCS with its last two bytes on the wire inverted
  function automatic bytes_t with_mcrc(bytes_t b);
    bytes_t r = b;
    bit [31:0] f = fcs_of(b);
    r.push_back(f[7:0]);
    r.push_back(f[15:8]);
    r.push_back(~f[23:16]);
    r.push_back(~f[31:24]);
    return r;
  endfunction

  function automatic bytes_t random_bytes(int n);
    bytes_t r;
    for (int i = 0; i < n; i++) r.push_back(8'($urandom));
    return r;
  endfunction

  function automatic bytes_t slice(bytes_t b, int from, int n);
    bytes_t r;
    for (int i = from; i < from + n; i++) r.push_back(b[i]);
    return r;
  endfunction

  // what the MAC sends for a stream frame
  function automatic bytes_t wire_frame(bytes_t b, bit fcs_gen);
    bytes_t r = b;
    if (!fcs_gen) return r;
    while (r.size() < 60) r.push_back(8'h00);
    return with_fcs(r);
  endfunction

  function automatic string hex(bytes_t b, int from, int n);
    string s = "";
    for (int i = from; i < from + n && i < b.size(); i++) s = {s, $sformatf("%02x ", b[i])};
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Counter events

  bit [21:0] mib_got[$];
  bit [21:0] mib_exp[$];

  always @(posedge clk_core) begin
    // a merged event of another counter stands for as many events as its octet field says
    if (mib_valid && mib_ready) begin
      if (int'(mib_counter) == MIB_TX_FRAMES) mib_got.push_back({mib_counter, mib_octets});
      else repeat (int'(mib_octets)) mib_got.push_back({mib_counter, 16'd0});
    end
    mib_ready <= ($urandom_range(0, 3) != 0);
  end

  function automatic void mib_expect(int counter, int octets = 0);
    mib_exp.push_back({counter[5:0], octets[15:0]});
  endfunction

  function automatic int mib_count(bit [21:0] q[$], int counter);
    int n = 0;
    foreach (q[i]) if (int'(q[i][21:16]) == counter) n++;
    return n;
  endfunction

  task automatic mib_check(string what);
    bit [21:0] got[$];
    bit [21:0] exp[$];
    #(30 * BYTE_NS + 2000);
    got = mib_got;
    exp = mib_exp;
    got.sort();
    exp.sort();
    if (got != exp) begin
      foreach (exp[i]) $display("  expected counter %0d octets %0d", exp[i][21:16], exp[i][15:0]);
      foreach (got[i]) $display("  got      counter %0d octets %0d", got[i][21:16], got[i][15:0]);
      fail($sformatf("%s: counter events differ", what));
    end
  endtask

  int      verify_fail_pulses = 0;
  realtime verify_fail_t = 0.0;

  always @(posedge clk_core)
    if (ev_verify_fail) begin
      verify_fail_pulses++;
      verify_fail_t = $realtime;
    end

  // ---------------------------------------------------------------------------------------
  // Reader models: valid/ready streams into the port

  realtime e_accept[$];

  task automatic e_drive(bytes_t d, bit fcs_gen);
    for (int i = 0; i < d.size(); i++) begin
      tx_valid   <= 1'b1;
      tx_data    <= d[i];
      tx_first   <= (i == 0);
      tx_last    <= (i == d.size() - 1);
      tx_fcs_gen <= fcs_gen;
      forever begin
        @(posedge clk_core);
        if (tx_ready) break;
        wait (tx_ready);
      end
      if (i == 0) begin
        e_accept.push_back($realtime);
        tx_pending <= 1'b0;
      end
    end
    tx_valid <= 1'b0;
    tx_first <= 1'b0;
    tx_last  <= 1'b0;
  endtask

  // stall_at: byte index before which valid drops for stall_ns
  task automatic p_drive(bytes_t d, bit fcs_gen, int len, int stall_at = -1, real stall_ns = 0.0);
    for (int i = 0; i < d.size(); i++) begin
      if (i == stall_at) begin
        ptx_valid <= 1'b0;
        #(stall_ns);
        @(posedge clk_core);
      end
      ptx_valid   <= 1'b1;
      ptx_data    <= d[i];
      ptx_first   <= (i == 0);
      ptx_last    <= (i == d.size() - 1);
      ptx_fcs_gen <= fcs_gen;
      ptx_len     <= 11'(len);
      forever begin
        @(posedge clk_core);
        if (ptx_ready) break;
        wait (ptx_ready);
      end
    end
    ptx_valid <= 1'b0;
    ptx_first <= 1'b0;
    ptx_last  <= 1'b0;
  endtask

  // Frames the model expects on the line, in reader order per MAC
  bytes_t e_expect[$];
  bytes_t p_expect[$];

  // A reader waits for its open status at a clock edge, as the scheduler does. Waits sleep on
  // the signal between edges to keep the simulation fast. Like the scheduler and the express
  // reader, the model raises tx_pending from its offer until the first byte is taken, and
  // latency is the reader's start-up in core cycles.
  realtime e_ready_t[$];

  task automatic e_send(bytes_t d, bit fcs_gen, int latency = 0);
    e_ready_t.push_back($realtime);
    forever begin
      @(posedge clk_core);
      if (sts_tx_open) break;
      wait (sts_tx_open);
    end
    tx_pending <= 1'b1;
    e_expect.push_back(wire_frame(d, fcs_gen));
    if (latency > 0) core_cycles(latency);
    e_drive(d, fcs_gen);
  endtask

  // Express before preemptable. An express frame that has waited at its reader for more than a
  // few cycles goes before any new preemptable mPacket, so its wait for the wire is never a
  // whole continuation longer than the frame ahead of it. The few cycles cover the offer's way
  // through tx_pending when the path was open already.
  localparam realtime CORE_NS = 2.5;
  localparam realtime EXPRESS_SEEN_NS = 4 * CORE_NS;

  always @(posedge clk_core) begin
    if (mon_start && mon_start_e) begin
      if (e_ready_t.size() != 0) void'(e_ready_t.pop_front());
    end else if (mon_start && (mon_smd inside {SMD_S[0], SMD_S[1], SMD_S[2], SMD_S[3],
                                               SMD_C[0], SMD_C[1], SMD_C[2], SMD_C[3]})) begin
      if (e_ready_t.size() != 0 && e_ready_t[0] <= $realtime - EXPRESS_SEEN_NS) begin
        fail($sformatf("mPacket %02x started while an express frame waited since %0t", mon_smd,
                       e_ready_t[0]));
      end
    end
  end

  task automatic p_send(bytes_t d, bit fcs_gen, int stall_at = -1, real stall_ns = 0.0);
    bytes_t w = wire_frame(d, fcs_gen);
    forever begin
      @(posedge clk_core);
      if (sts_ptx_open) break;
      wait (sts_ptx_open);
    end
    p_expect.push_back(w);
    p_drive(d, fcs_gen, w.size(), stall_at, stall_ns);
  endtask

  // random stream frame: a frame with its own FCS, or payload for a new FCS
  function automatic void random_frame(int min_len, int max_len, output bytes_t d,
                                       output bit fcs_gen);
    int len = $urandom_range(min_len, max_len);
    fcs_gen = $urandom_range(0, 1);
    d = fcs_gen ? random_bytes((len <= 64) ? $urandom_range(1, 60) : len - 4) :
        with_fcs(random_bytes(len - 4));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Core side of the line: mPackets as written into the transmit FIFO, and the cut decision
  // at every byte boundary. After a byte's last lane is written the merge sublayer decides in
  // the first cycle that has the next byte or a reason to cut (an express frame ready, or hold
  // as the sublayer sees it), and it must cut exactly when a reason is present then.

  class core_pkt;
    realtime t_first;
    bytes_t  data;
    bit      decided[$];
    bit      request[$];
  endclass

  // A directed case can ask for a strobe when an mPacket reaches a number of bytes (a lane
  // short of it on MII) or a delimiter byte
  int      trig_bytes = -1;
  bit      trig_hit = 1'b0;

  core_pkt core_q[$];
  // a directed case logs its mPackets, bursts and requests
  bit      case_logging = 1'b0;
  core_pkt core_log[$];
  core_pkt core_cur;
  bit      core_in = 1'b0;
  int      core_lane = 0;
  bit [7:0] core_byte;
  bit      core_pending = 1'b0;
  int      core_pending_idx;
  bit      core_check = 1'b1;
  int      hold_high_cycles = 0;
  int      hold_start_violations = 0;

  // A delimiter is written about eight byte times after its mPacket was started, so one
  // written later than this after the rise of hold means the mPacket started during hold.
  localparam int HOLD_START_CYCLES = int'(10.0 * BYTE_NS / 2.5);

  // Lane of the mPacket that the sublayer writes in each core cycle. A lane's cycles run up to
  // and including its write, and the cycle after a byte's last lane still counts for that byte,
  // because the next byte is pulled and the cut decided in that cycle.
  core_pkt lane_pkt;
  int      lane_byte = -1;
  int      lane_index = 0;
  int      lane_age = 0;
  int      pos_byte;
  int      pos_lane;

  function automatic bit is_continuation(core_pkt c);
    return c.data[6] inside {SMD_C[0], SMD_C[1], SMD_C[2], SMD_C[3]};
  endfunction

  // Requests as they reach the sublayer: an express frame's first byte, or a rise of hold
  class request_rec;
    bit      by_hold;
    core_pkt pkt;
    int      pkt_byte;
    int      lane;
    realtime t;
  endclass

  request_rec request_log[$];
  bit      express_seen_q = 1'b0;
  bit      hold_seen_q = 1'b0;

  // A directed case asks for a strobe at the write of one lane of a preemptable mPacket
  int      aim_byte = -1;
  int      aim_lane;
  bit      aim_cont;
  bit      aim_hit = 1'b0;

  always @(posedge clk_core) begin
    bit req;
    bit lane_now;
    int lane_now_byte;
    int lane_now_index;
    bit express_rise;
    bit hold_rise;
    req = mon_e_valid || sts_mm_hold;
    hold_high_cycles = sts_mm_hold ? hold_high_cycles + 1 : 0;
    lane_now = rst_core_n && init_done && mon_wr_en && mon_wr_data[W];
    lane_now_byte = core_in ? core_cur.data.size() : 0;
    lane_now_index = core_in ? core_lane : 0;

    if (core_pending && (req || mon_p_valid)) begin
      core_cur.decided[core_pending_idx] = 1'b1;
      core_cur.request[core_pending_idx] = req;
      core_pending = 1'b0;
    end

    if (!rst_core_n || !init_done) begin
      core_in = 1'b0;
      core_pending = 1'b0;
    end else if (mon_wr_en) begin
      if (mon_wr_data[W]) begin
        if (!core_in) begin
          core_cur = new;
          core_cur.t_first = $realtime;
          core_in = 1'b1;
          core_lane = 0;
        end
        core_byte[W*core_lane+:W] = mon_wr_data[W-1:0];
        if (trig_bytes >= 0 && core_cur.data.size() == trig_bytes - 1 && core_lane == 0) begin
          trig_hit = 1'b1;
          trig_bytes = -1;
        end
        if (core_lane == L - 1) begin
          core_cur.data.push_back(core_byte);
          core_cur.decided.push_back(1'b0);
          core_cur.request.push_back(1'b0);
          core_pending = 1'b1;
          core_pending_idx = core_cur.data.size() - 1;
          core_lane = 0;
          // a preemptable mPacket starts once its delimiter is written
          if (core_cur.data.size() == 8 || core_cur.data.size() == 7) begin
            byte unsigned smd;
            smd = core_cur.data[core_cur.data.size()-1];
            if ((smd inside {SMD_S[0], SMD_S[1], SMD_S[2], SMD_S[3]} &&
                 core_cur.data.size() == 8) ||
                (smd inside {SMD_C[0], SMD_C[1], SMD_C[2], SMD_C[3]} &&
                 core_cur.data.size() == 7))
              if (hold_high_cycles > HOLD_START_CYCLES) hold_start_violations++;
          end
        end else begin
          core_lane++;
        end
      end else if (core_in) begin
        core_q.push_back(core_cur);
        if (case_logging) core_log.push_back(core_cur);
        core_in = 1'b0;
        core_pending = 1'b0;
      end
    end

    // position of this cycle
    if (lane_now) begin
      lane_pkt = core_cur;
      lane_byte = lane_now_byte;
      lane_index = lane_now_index;
      lane_age = 0;
      pos_byte = lane_byte;
      pos_lane = lane_index;
    end else begin
      if (lane_age < 2) lane_age++;
      if (lane_index == L - 1 && lane_age == 1) begin
        pos_byte = lane_byte;
        pos_lane = L - 1;
      end else if (lane_index < L - 1) begin
        pos_byte = lane_byte;
        pos_lane = lane_index + 1;
      end else begin
        pos_byte = lane_byte + 1;
        pos_lane = 0;
      end
    end

    express_rise = mon_e_valid && !express_seen_q;
    hold_rise = sts_mm_hold && !hold_seen_q;
    if (case_logging && (express_rise || hold_rise)) begin
      request_rec r;
      r = new;
      r.by_hold = !express_rise;
      r.pkt = lane_pkt;
      r.pkt_byte = pos_byte;
      r.lane = pos_lane;
      r.t = $realtime - CORE_NS;
      request_log.push_back(r);
    end
    express_seen_q = mon_e_valid;
    hold_seen_q = sts_mm_hold;

    if (aim_byte >= 0 && lane_now && lane_byte == aim_byte && lane_index == aim_lane &&
        lane_byte > 8 && is_continuation(lane_pkt) == aim_cont) begin
      aim_hit = 1'b1;
      aim_byte = -1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Line side: bursts on the PHY transmit pins

  class burst;
    bytes_t  data;
    bit      er;
    int      idle_before;
    realtime t_start;
    realtime t_end;
  endclass

  burst    line_q      [$];
  burst    line_cur;
  bit      line_in = 1'b0;
  int      line_idle = 1000;
  int      line_lane = 0;
  bit [7:0] line_byte;

  always @(negedge tx_clk) begin
    if (tx_en) begin
      if (!line_in) begin
        line_cur = new;
        line_cur.idle_before = line_idle;
        line_cur.t_start = $realtime;
        line_in = 1'b1;
        line_lane = 0;
      end
      if (tx_er) line_cur.er = 1'b1;
      line_byte[W*line_lane+:W] = txd;
      if (line_lane == L - 1) begin
        line_cur.data.push_back(line_byte);
        line_lane = 0;
      end else begin
        line_lane++;
      end
    end else begin
      if (tx_er) fail("tx_er without tx_en");
      if (line_in) begin
        if (line_lane != 0) line_cur.er = 1'b1;
        line_cur.t_end = $realtime;
        line_q.push_back(line_cur);
        line_in = 1'b0;
        line_idle = 0;
      end
      line_idle++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Transmit scoreboard: the merge sublayer of the specification, one mPacket at a time

  int      sb_add_frag = 0;
  int      sb_next_fcnt = 0;
  bit      sb_open = 1'b0;
  bytes_t  sb_frame;
  int      sb_sent;
  int      sb_fcnt;
  int      sb_ccnt;
  int      sb_verify_seen = 0;
  realtime sb_verify_t[$];
  int      sb_respond_seen = 0;
  int      sb_fragments = 0;
  int      sb_cuts = 0;
  int      sb_cut_at_min = 0;
  int      sb_cut_at_last = 0;
  int      sb_express = 0;
  realtime sb_wait_max = 0.0;
  realtime sb_wait_by_size[4] = '{0.0, 0.0, 0.0, 0.0};
  bit      partner_answers = 1'b1;
  int      sb_bursts = 0;
  bit      sb_skip = 1'b0;
  bit      sb_wait_check = 1'b0;
  byte unsigned sb_smd_log[$];
  burst    sb_burst_log[$];

  // the bound of the specification plus the transmit FIFO crossing
  localparam real CROSSING_BYTES = SPUR ? 6.0 : 12.0;

  function automatic real wait_bound_ns();
    return (143 + 64 * sb_add_frag + CROSSING_BYTES) * BYTE_NS;
  endfunction

  function automatic int frag_min();
    return 64 * (1 + sb_add_frag) - 4;
  endfunction

  task automatic partner_respond();
    bytes_t r;
    repeat (60) r.push_back(8'h00);
    phy_queue_mpacket(SMD_R, 7, with_mcrc(r));
  endtask

  // Check one fragment's data bytes and its cut decision against the model
  task automatic sb_fragment(burst b, int hdr, bit cont);
    core_pkt c;
    bytes_t body = slice(b.data, hdr, b.data.size() - hdr);
    int len = sb_frame.size();
    int rest = len - sb_sent;
    bit final_frag;
    int n;
    int expect_cut = -1;

    sb_fragments++;
    if (body.size() == rest) begin
      final_frag = 1'b1;
      n = rest;
      for (int i = 0; i < rest; i++)
      if (body[i] != sb_frame[sb_sent+i])
        fail($sformatf("final fragment byte %0d is %02x, expected %02x", i, body[i],
                       sb_frame[sb_sent+i]));
    end else begin
      final_frag = 1'b0;
      n = body.size() - 4;
      if (n < 1 || n >= rest) fail($sformatf("fragment of %0d bytes for a rest of %0d", n, rest));
      if (with_mcrc(slice(sb_frame, sb_sent, n)) != body)
        fail($sformatf("fragment of %0d bytes at %0d: data or mCRC wrong: %s", n, sb_sent,
                       hex(body, n, 4)));
      if (n < frag_min()) fail($sformatf("fragment of %0d bytes, minimum %0d", n, frag_min()));
      if (rest - n < 64) fail($sformatf("cut leaves %0d bytes", rest - n));
      sb_cuts++;
      if (n == frag_min()) sb_cut_at_min++;
      if (rest - n == 64) sb_cut_at_last++;
    end

    // the cut decision at every legal boundary
    if (core_q.size() == 0) fail("no core record for a fragment");
    c = core_q.pop_front();
    if (c.data != b.data) fail("line and transmit FIFO differ");
    begin
      for (int k = frag_min(); k <= n && expect_cut < 0; k++) begin
        if (rest - k < 64) break;
        if (!c.decided[hdr+k-1]) fail($sformatf("no decision after fragment byte %0d", k));
        if (c.request[hdr+k-1]) expect_cut = k;
      end
      if (final_frag && expect_cut >= 0)
        fail($sformatf("not cut at byte %0d of %0d with a request", expect_cut, rest));
      if (!final_frag && expect_cut != n)
        fail($sformatf("cut after %0d bytes, model cuts after %0d", n, expect_cut));
    end

    if (cont) mib_expect(MIB_MM_FRAG_TX);
    if (final_frag) begin
      mib_expect(MIB_TX_FRAMES, len);
      sb_open = 1'b0;
    end else begin
      sb_sent += n;
    end
  endtask

  task automatic sb_run();
    forever begin
      burst b;
      int pre = 0;
      byte unsigned smd;
      wait (line_q.size() != 0);
      b = line_q.pop_front();
      sb_bursts++;
      if (case_logging) sb_burst_log.push_back(b);
      if (b.er && !sb_skip) fail("tx_er or a broken nibble count in a burst");
      if (sb_bursts > 1 && b.idle_before < IPG_LANES)
        fail($sformatf("gap of %0d lanes", b.idle_before));
      while (pre < b.data.size() && b.data[pre] == 8'h55) pre++;
      if (pre >= b.data.size()) fail("burst of preamble only");
      smd = b.data[pre];
      sb_smd_log.push_back(smd);

      // mPackets cut by the port going down are only followed for their frame count
      if (sb_skip) begin
        if (core_q.size() != 0) void'(core_q.pop_front());
        for (int i = 0; i < 4; i++) if (smd == SMD_S[i]) sb_next_fcnt = (i + 1) % 4;
        continue;
      end

      if (smd == SMD_E) begin
        bytes_t exp;
        realtime wait_ns;
        if (pre != 7) fail($sformatf("SMD-E after %0d preamble bytes", pre));
        if (core_q.size() != 0) void'(core_q.pop_front());
        if (e_expect.size() != 0) begin
          exp = e_expect.pop_front();
          wait_ns = b.t_start - e_accept.pop_front();
          sb_express++;
          if (wait_ns > sb_wait_max) sb_wait_max = wait_ns;
          if (sb_wait_check && wait_ns > sb_wait_by_size[sb_add_frag])
            sb_wait_by_size[sb_add_frag] = wait_ns;
          if (sb_wait_check && wait_ns > wait_bound_ns())
            fail($sformatf("express frame waited %0.1f ns, bound %0.1f ns", wait_ns,
                           wait_bound_ns()));
        end else if (p_expect.size() != 0 && !sb_open) begin
          exp = p_expect.pop_front();
        end else begin
          fail("express mPacket with no frame to send");
        end
        if (slice(b.data, 8, b.data.size() - 8) != exp) begin
          $display("  line     %0d bytes: %s", b.data.size() - 8, hex(b.data, 8, 16));
          $display("  expected %0d bytes: %s", exp.size(), hex(exp, 0, 16));
          fail($sformatf("express frame of %0d bytes differs", exp.size()));
        end
        mib_expect(MIB_TX_FRAMES, exp.size());

      end else if (smd inside {SMD_S[0], SMD_S[1], SMD_S[2], SMD_S[3]}) begin
        if (pre != 7) fail($sformatf("SMD-S after %0d preamble bytes", pre));
        if (sb_open) fail("SMD-S while a preemptable frame is open");
        if (smd != SMD_S[sb_next_fcnt])
          fail($sformatf("SMD-S %02x, frame count %0d expected", smd, sb_next_fcnt));
        if (p_expect.size() == 0) fail("SMD-S with no preemptable frame");
        sb_fcnt = sb_next_fcnt;
        sb_next_fcnt = (sb_next_fcnt + 1) % 4;
        sb_frame = p_expect.pop_front();
        sb_sent = 0;
        sb_ccnt = 0;
        sb_open = 1'b1;
        sb_fragment(b, 8, 1'b0);

      end else if (smd inside {SMD_C[0], SMD_C[1], SMD_C[2], SMD_C[3]}) begin
        if (pre != 6) fail($sformatf("SMD-C after %0d preamble bytes", pre));
        if (!sb_open) fail("SMD-C with no open frame");
        if (smd != SMD_C[sb_fcnt]) fail($sformatf("SMD-C %02x for frame count %0d", smd, sb_fcnt));
        if (b.data[7] != FRAG_CNT[sb_ccnt])
          fail($sformatf("fragment count %02x, expected count %0d", b.data[7], sb_ccnt));
        sb_ccnt = (sb_ccnt + 1) % 4;
        sb_fragment(b, 8, 1'b1);

      end else if (smd == SMD_V || smd == SMD_R) begin
        bytes_t z;
        repeat (60) z.push_back(8'h00);
        if (core_q.size() != 0) void'(core_q.pop_front());
        if (pre != 7) fail($sformatf("SMD %02x after %0d preamble bytes", smd, pre));
        if (sb_open) fail("verify or respond inside a preemptable frame");
        if (slice(b.data, 8, b.data.size() - 8) != with_mcrc(z))
          fail($sformatf("SMD %02x mPacket body wrong", smd));
        if (smd == SMD_V) begin
          sb_verify_seen++;
          sb_verify_t.push_back(b.t_start);
          if (partner_answers) begin
            fork
              begin
                #(20 * BYTE_NS);
                partner_respond();
              end
            join_none
          end
        end else begin
          sb_respond_seen++;
        end

      end else begin
        fail($sformatf("unknown SMD %02x on the line", smd));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Link partner transmit: mPackets into the port's receive pins

  bit [W-1:0] phy_lane_q[$];
  bit         phy_dv_q  [$];
  bit         phy_er_q  [$];

  function automatic void phy_queue_lanes(bytes_t b, int er_at = -1);
    foreach (b[i]) begin
      for (int l = 0; l < L; l++) begin
        phy_lane_q.push_back(b[i][W*l+:W]);
        phy_dv_q.push_back(1'b1);
        phy_er_q.push_back(i == er_at);
      end
    end
    for (int i = 0; i < IPG_LANES; i++) begin
      phy_lane_q.push_back('0);
      phy_dv_q.push_back(1'b0);
      phy_er_q.push_back(1'b0);
    end
  endfunction

  function automatic void phy_queue_mpacket(byte unsigned smd, int pre, bytes_t body,
                                            int er_at = -1);
    bytes_t b;
    repeat (pre) b.push_back(8'h55);
    b.push_back(smd);
    foreach (body[i]) b.push_back(body[i]);
    phy_queue_lanes(b, (er_at < 0) ? -1 : er_at + pre + 1);
  endfunction

  always @(negedge rx_clk) begin
    if (phy_lane_q.size() != 0) begin
      rxd   <= phy_lane_q.pop_front();
      rx_dv <= phy_dv_q.pop_front();
      rx_er <= phy_er_q.pop_front();
    end else begin
      rxd   <= '0;
      rx_dv <= 1'b0;
      rx_er <= 1'b0;
    end
  end

  task automatic phy_wait_idle();
    while (phy_lane_q.size() != 0) @(negedge rx_clk);
    repeat (4) @(negedge rx_clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive monitors: express frames and the fragment stream

  class frag_rec;
    bit     cont;
    int     fcnt;
    int     ccnt;
    bytes_t data;
    bit     final_frag;
    int     status;
    bit     bare;
  endclass

  frag_rec frag_got[$];
  frag_rec frag_cur;
  bit      frag_in = 1'b0;
  bytes_t  rx_got_data[$];
  int      rx_got_status[$];
  bytes_t  rx_cur;

  always @(posedge clk_core) begin
    if (frag_sof) begin
      if (frag_in) fail("frag_sof inside a fragment");
      frag_cur = new;
      frag_cur.cont = frag_cont;
      frag_cur.fcnt = frag_fcnt;
      frag_cur.ccnt = frag_ccnt;
      frag_in = 1'b1;
    end
    if (frag_valid) begin
      if (!frag_in) fail("frag_valid outside a fragment");
      frag_cur.data.push_back(frag_data);
    end
    if (frag_end && !frag_in) begin
      // receive reset between mPackets
      if (frag_status != RSN_RX_RESET) fail("frag_end outside a fragment");
      frag_cur = new;
      frag_cur.bare = 1'b1;
      frag_cur.final_frag = frag_final;
      frag_cur.status = frag_status;
      frag_got.push_back(frag_cur);
    end else if (frag_end) begin
      if (frag_valid) fail("frag_end with a byte");
      frag_cur.final_frag = frag_final;
      frag_cur.status = frag_status;
      frag_got.push_back(frag_cur);
      frag_in = 1'b0;
    end
    if (rx_valid) begin
      if (rx_first) rx_cur = {};
      rx_cur.push_back(rx_data);
    end
    if (rx_end) begin
      rx_got_data.push_back(rx_cur);
      rx_got_status.push_back(rx_status);
    end
  end

  frag_rec frag_exp[$];
  bytes_t  rx_exp_data[$];

  function automatic void expect_frag(bit cont, int fcnt, int ccnt, bytes_t data, bit final_frag,
                                      int status = RSN_OK);
    frag_rec r = new;
    r.cont = cont;
    r.fcnt = fcnt;
    r.ccnt = ccnt;
    r.data = data;
    r.final_frag = final_frag;
    r.status = status;
    frag_exp.push_back(r);
  endfunction

  function automatic void expect_reset_end();
    frag_rec r = new;
    r.bare = 1'b1;
    r.final_frag = 1'b1;
    r.status = RSN_RX_RESET;
    frag_exp.push_back(r);
  endfunction

  // The partner sends a preemptable frame as fragments cut at the given points, with express
  // frames between them
  function automatic void partner_frame(bytes_t frame, int fcnt, int cuts[$], int express_between);
    int at = 0;
    for (int f = 0; f <= cuts.size(); f++) begin
      int n = (f == cuts.size()) ? frame.size() - at : cuts[f];
      bytes_t part = slice(frame, at, n);
      bytes_t body;
      bit last = (f == cuts.size());
      if (f > 0) body.push_back(FRAG_CNT[(f-1)%4]);
      if (last) foreach (part[i]) body.push_back(part[i]);
      else begin
        bytes_t m = with_mcrc(part);
        foreach (m[i]) body.push_back(m[i]);
      end
      phy_queue_mpacket((f == 0) ? SMD_S[fcnt] : SMD_C[fcnt], (f == 0) ? 7 : 6, body);
      expect_frag(f > 0, fcnt, (f > 0) ? (f - 1) % 4 : 0, part, last);
      at += n;
      if (!last) begin
        for (int e = 0; e < express_between; e++) begin
          bytes_t x = with_fcs(random_bytes($urandom_range(60, 120)));
          phy_queue_mpacket(SMD_E, 7, x);
          rx_exp_data.push_back(x);
        end
      end
    end
  endfunction

  task automatic rx_check(string what);
    phy_wait_idle();
    #(20 * BYTE_NS + 1000);
    if (frag_got.size() != frag_exp.size())
      fail($sformatf("%s: %0d fragments, expected %0d", what, frag_got.size(), frag_exp.size()));
    foreach (frag_exp[i]) begin
      frag_rec g = frag_got[i];
      frag_rec e = frag_exp[i];
      if (g.bare != e.bare)
        fail($sformatf("%s: fragment %0d bare end %0b, expected %0b", what, i, g.bare, e.bare));
      if (g.cont != e.cont || g.fcnt != e.fcnt || (e.cont && g.ccnt != e.ccnt))
        fail($sformatf("%s: fragment %0d delimiter %0b/%0d/%0d, expected %0b/%0d/%0d", what, i,
                       g.cont, g.fcnt, g.ccnt, e.cont, e.fcnt, e.ccnt));
      if (g.data != e.data)
        fail($sformatf("%s: fragment %0d has %0d bytes, expected %0d", what, i, g.data.size(),
                       e.data.size()));
      if (g.final_frag != e.final_frag || g.status != e.status)
        fail($sformatf("%s: fragment %0d final %0b status %0d, expected %0b %0d", what, i,
                       g.final_frag, g.status, e.final_frag, e.status));
    end
    if (rx_got_data.size() != rx_exp_data.size())
      fail($sformatf("%s: %0d express frames, expected %0d", what, rx_got_data.size(),
                     rx_exp_data.size()));
    foreach (rx_exp_data[i]) begin
      if (rx_got_data[i] != rx_exp_data[i] || rx_got_status[i] != RSN_OK) begin
        $display("  got      %0d bytes: %s", rx_got_data[i].size(), hex(rx_got_data[i], 0, 16));
        $display("  expected %0d bytes: %s", rx_exp_data[i].size(), hex(rx_exp_data[i], 0, 16));
        foreach (rx_exp_data[i][k])
          if (k < rx_got_data[i].size() && rx_got_data[i][k] != rx_exp_data[i][k])
            $display("  byte %0d: %02x, expected %02x", k, rx_got_data[i][k], rx_exp_data[i][k]);
        fail($sformatf("%s: express frame %0d differs or status %0d", what, i, rx_got_status[i]));
      end
    end
    frag_got = {};
    frag_exp = {};
    rx_got_data = {};
    rx_got_status = {};
    rx_exp_data = {};
  endtask

  // ---------------------------------------------------------------------------------------
  // Helpers

  task automatic core_cycles(int n);
    repeat (n) @(posedge clk_core);
  endtask

  task automatic wait_quiet();
    // both intakes empty, nothing open, the line idle for a whole gap
    forever begin
      core_cycles(64);
      if (!tx_valid && !ptx_valid && !sb_open && !sts_tx_active && e_expect.size() == 0 &&
          p_expect.size() == 0 && line_q.size() == 0 && !line_in && !core_in)
        break;
    end
    #(16 * BYTE_NS);
  endtask

  task automatic wait_status(int status, realtime limit_ns, string what);
    realtime t0 = $realtime;
    while (sts_mm_status != status) begin
      core_cycles(8);
      if ($realtime - t0 > limit_ns)
        fail($sformatf("%s: status %0d, expected %0d", what, sts_mm_status, status));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Random traffic: express and preemptable frames at random times, random hold

  // state shared with the background processes of a phase
  bit phase_done;
  bit hold_exited;
  bit verify_exited;
  int holds;
  int verifies;

  task automatic random_phase(int add_frag, int n_p, int n_e, bit with_hold, string what);
    int frags0 = sb_fragments;
    int cuts0 = sb_cuts;
    int responds0 = sb_respond_seen;
    phase_done = 1'b0;
    hold_exited = !with_hold;
    verify_exited = 1'b0;
    holds = 0;
    verifies = 0;
    cfg_mm_add_frag_size = 2'(add_frag);
    sb_add_frag = add_frag;
    sb_wait_check = 1'b1;
    if (with_hold) begin
      fork
        begin
          while (!phase_done) begin
            #($urandom_range(100, 800) * BYTE_NS + $urandom_range(0, 400) * 2.5);
            if (phase_done) break;
            @(posedge clk_core);
            hold <= 1'b1;
            holds++;
            #($urandom_range(50, 400) * BYTE_NS);
            @(posedge clk_core);
            hold <= 1'b0;
          end
          hold_exited = 1'b1;
        end
      join_none
    end
    // the partner verifies now and then, and each verify must be answered
    fork
      begin
        while (!phase_done) begin
          bytes_t z;
          #($urandom_range(2000, 6000) * BYTE_NS);
          if (phase_done) break;
          repeat (60) z.push_back(8'h00);
          phy_queue_mpacket(SMD_V, 7, with_mcrc(z));
          verifies++;
        end
        verify_exited = 1'b1;
      end
    join_none
    fork
      begin
        for (int i = 0; i < n_p; i++) begin
          bytes_t d;
          bit g;
          random_frame(64, ($urandom_range(0, 3) == 0) ? 1518 : 400, d, g);
          #($urandom_range(0, 30) * BYTE_NS);
          p_send(d, g);
        end
      end
      begin
        for (int i = 0; i < n_e; i++) begin
          bytes_t d;
          bit g;
          random_frame(64, ($urandom_range(0, 7) == 0) ? 600 : 128, d, g);
          #($urandom_range(0, 200 + 64 * add_frag) * BYTE_NS + $urandom_range(0, 400) * 2.5);
          e_send(d, g, $urandom_range(0, 40));
        end
      end
    join
    wait_quiet();
    phase_done = 1'b1;
    wait (hold_exited && verify_exited);
    phy_wait_idle();
    #(120 * BYTE_NS);
    wait_quiet();
    if (sb_respond_seen - responds0 != verifies)
      fail($sformatf("%s: %0d responds to %0d verifies", what, sb_respond_seen - responds0,
                     verifies));
    repeat (holds) mib_expect(MIB_MM_HOLD);
    sb_wait_check = 1'b0;
    note($sformatf("%s: %0d fragments, %0d cuts, %0d holds, %0d verifies answered", what,
                   sb_fragments - frags0, sb_cuts - cuts0, holds, verifies));
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed cases

  // An express frame offered while the byte where the fragment reaches its minimum is being
  // written, around the frame's last legal cut point, and on the frame's last byte. The model
  // decides each case from the recorded decision cycles.
  task automatic corner_points();
    int len = 300;
    int frags0 = sb_fragments;
    int cut_min0 = sb_cut_at_min;
    int cut_last0 = sb_cut_at_last;
    sb_wait_check = 1'b1;
    for (int target = 0; target < 3; target++) begin
      for (int shift = -2; shift <= ((target == 2) ? 0 : 1); shift++) begin
        // fragment data byte whose last lane is the point of interest
        int at = (target == 0) ? frag_min() : (target == 1) ? len - 64 : len;
        bytes_t d = with_fcs(random_bytes(len - 4));
        wait_quiet();
        fork
          p_send(d, 1'b0);
          begin
            // the first lane of fragment byte at + shift is written
            trig_hit = 1'b0;
            trig_bytes = 8 + at + shift;
            wait (trig_hit);
            e_send(with_fcs(random_bytes(60)), 1'b0);
          end
        join
        wait_quiet();
      end
    end
    sb_wait_check = 1'b0;
    if (sb_cut_at_min == cut_min0) fail("no cut at the minimum fragment");
    if (sb_cut_at_last == cut_last0) fail("no cut leaving exactly 64 bytes");
    note($sformatf("corner cases: %0d cuts at the minimum, %0d leaving 64 bytes, %0d fragments",
                   sb_cut_at_min - cut_min0, sb_cut_at_last - cut_last0, sb_fragments - frags0));
  endtask

  // Requests placed on one lane: around the byte where the start fragment reaches its
  // minimum, and on the last two lanes of a frame that ends whole

  // Cut of a fragment that starts at frame byte sent: the first boundary at or after its data
  // byte k that leaves the minimum fragment behind it and 64 bytes ahead, or -1
  function automatic int model_cut(int len, int sent, int k);
    int b = (k > frag_min()) ? k : frag_min();
    return (len - sent - b >= 64) ? b : -1;
  endfunction

  function automatic bytes_t model_mpacket(byte unsigned smd, int pre, bytes_t body);
    bytes_t r;
    repeat (pre) r.push_back(8'h55);
    r.push_back(smd);
    foreach (body[i]) r.push_back(body[i]);
    return r;
  endfunction

  // From the request, the express frame's first preamble lane reaches the pins after up to one
  // lane until the request's own lane is written, that lane and the ones after it with the gap,
  // and the FIFO crossing of at most 4 line clocks. The choice adds up to 20 ns, and the line
  // monitor samples half a lane after the pins change.
  function automatic void check_request_wait(string what, request_rec r, int pkt_bytes,
                                             burst b, core_pkt c);
    string unit = SPUR ? "nibble" : "byte";
    int lanes = (pkt_bytes - r.pkt_byte - 1) * L + (L - 1 - r.lane) + IPG_LANES;
    real wait_lanes = (b.t_start - r.t) / LINE_NS;
    real high = real'(lanes) + 2.0 + 4.0 + 0.5 + 20.0 / LINE_NS;
    real crossing = (b.t_start - LINE_NS / 2.0 - c.t_first) / LINE_NS;
    note($sformatf("%s: express wait %0.2f %s times, %0d after the request's, crossing %0.2f", what,
                   wait_lanes, unit, lanes, crossing));
    if (wait_lanes < real'(lanes + 1) || wait_lanes > high)
      fail($sformatf("%s: express wait of %0.2f lanes, expected %0d to %0.2f", what, wait_lanes,
                     lanes + 1, high));
    if (crossing > 4.0 * (1.0 + 100.0e-6))
      fail($sformatf("%s: express frame crossed the FIFO in %0.2f line clocks", what, crossing));
  endfunction

  localparam int AIM_DELAY = SPUR ? 78 : 1;

  // target: mPacket byte (preamble included) and lane of the request; in_cont puts it in the
  // continuation left by an express frame that cut the start fragment at its minimum
  task automatic request_case(string what, bit by_hold, int target_byte, int target_lane,
                              bit in_cont);
    int len = 300;
    bytes_t frame = with_fcs(random_bytes(len - 4));
    bytes_t early = with_fcs(random_bytes(60));
    bytes_t late = with_fcs(random_bytes(60));
    bytes_t want[$];
    request_rec r;
    request_rec first;
    int fcnt;
    int sent = 0;
    int k;
    int cut;
    int pkt_bytes;
    int got;
    realtime t_release = 0.0;

    wait_quiet();
    fcnt = sb_next_fcnt;
    sb_burst_log = {};
    core_log = {};
    case_logging = 1'b1;
    sb_wait_check = 1'b1;
    request_log = {};
    aim_hit = 1'b0;
    aim_cont = in_cont;
    aim_lane = (target_lane > 0) ? target_lane - 1 : L - 1;
    aim_byte = (target_lane > 0) ? target_byte : target_byte - 1;
    fork
      p_send(frame, 1'b0);
      begin
        if (in_cont) begin
          trig_hit = 1'b0;
          trig_bytes = 8 + 20;
          wait (trig_hit);
          express_now(early);
        end
        wait (aim_hit);
        core_cycles(AIM_DELAY);
        if (by_hold) begin
          hold <= 1'b1;
          mib_expect(MIB_MM_HOLD);
          @(negedge tx_en);
          #(30 * BYTE_NS);
          @(posedge clk_core);
          hold <= 1'b0;
          t_release = $realtime;
        end else begin
          express_now(late);
        end
      end
    join
    wait_quiet();
    case_logging = 1'b0;
    sb_wait_check = 1'b0;

    // the request as it reached the sublayer
    if (request_log.size() != (in_cont ? 2 : 1))
      fail($sformatf("%s: %0d requests seen", what, request_log.size()));
    r = request_log[request_log.size()-1];
    if (r.by_hold != by_hold || r.pkt_byte != target_byte || r.lane != target_lane ||
        r.pkt == null || is_continuation(r.pkt) != in_cont)
      fail($sformatf("%s: request on byte %0d lane %0d, aimed at byte %0d lane %0d", what,
                     r.pkt_byte, r.lane, target_byte, target_lane));

    // the line as the transmit rules give it
    if (in_cont) begin
      first = request_log[0];
      sent = model_cut(len, 0, first.pkt_byte - 7);
      if (sent < 0) fail($sformatf("%s: the first request leaves no cut", what));
      want.push_back(model_mpacket(SMD_S[fcnt], 7, with_mcrc(slice(frame, 0, sent))));
      want.push_back(model_mpacket(SMD_E, 7, early));
    end
    k = r.pkt_byte - 7;
    cut = model_cut(len, sent, k);
    begin
      bytes_t body;
      if (in_cont) body.push_back(FRAG_CNT[0]);
      if (cut >= 0) begin
        bytes_t m = with_mcrc(slice(frame, sent, cut));
        foreach (m[i]) body.push_back(m[i]);
      end else begin
        bytes_t m = slice(frame, sent, len - sent);
        foreach (m[i]) body.push_back(m[i]);
      end
      want.push_back(in_cont ? model_mpacket(SMD_C[fcnt], 6, body) :
                               model_mpacket(SMD_S[fcnt], 7, body));
      pkt_bytes = want[want.size()-1].size();
    end
    if (!by_hold) want.push_back(model_mpacket(SMD_E, 7, late));
    if (cut >= 0) begin
      bytes_t body;
      body.push_back(FRAG_CNT[in_cont ? 1 : 0]);
      foreach (frame[i]) if (i >= sent + cut) body.push_back(frame[i]);
      want.push_back(model_mpacket(SMD_C[fcnt], 6, body));
    end

    got = sb_burst_log.size();
    if (got != want.size())
      fail($sformatf("%s: %0d mPackets, expected %0d", what, got, want.size()));
    foreach (want[i]) begin
      if (sb_burst_log[i].data != want[i]) begin
        $display("  line     %0d bytes: %s", sb_burst_log[i].data.size(),
                 hex(sb_burst_log[i].data, 0, 12));
        $display("  expected %0d bytes: %s", want[i].size(), hex(want[i], 0, 12));
        fail($sformatf("%s: mPacket %0d differs from the model", what, i));
      end
    end

    if (by_hold) begin
      if (cut >= 0 && sb_burst_log[got-1].t_start < t_release)
        fail($sformatf("%s: continuation started during hold", what));
    end else begin
      int e = in_cont ? 3 : 1;
      core_pkt c = null;
      foreach (core_log[i]) if (core_log[i].data == sb_burst_log[e].data) c = core_log[i];
      if (c == null) fail($sformatf("%s: no FIFO record of the express frame", what));
      check_request_wait(what, r, pkt_bytes, sb_burst_log[e], c);
    end

    begin
      string kind = by_hold ? "hold" : "express";
      string where = in_cont ? "continuation" : "start fragment";
      string outcome = (cut >= 0) ? $sformatf("cut after %0d bytes", cut) : "frame ends whole";
      note($sformatf("%s: %s on byte %0d lane %0d of the %s, %s", what, kind, k, r.lane, where,
                     outcome));
    end
  endtask

  task automatic request_points();
    int last = 7 + 300;
    int minimum = 7 + frag_min();
    for (int h = 0; h < 2; h++) begin
      string kind = h ? "hold" : "express";
      if (SPUR) begin
        request_case({kind, " on the nibble before the minimum"}, h, minimum, 0, 1'b0);
        request_case({kind, " on the nibble reaching the minimum"}, h, minimum, 1, 1'b0);
        request_case({kind, " on the nibble after the minimum"}, h, minimum + 1, 0, 1'b0);
        request_case({kind, " on the nibble before the last"}, h, last, 0, 1'b0);
        request_case({kind, " on the last nibble"}, h, last, 1, 1'b0);
      end else begin
        request_case({kind, " on the byte before the minimum"}, h, minimum - 1, 0, 1'b0);
        request_case({kind, " on the byte reaching the minimum"}, h, minimum, 0, 1'b0);
        request_case({kind, " on the byte after the minimum"}, h, minimum + 1, 0, 1'b0);
        request_case({kind, " on the byte before the last"}, h, last - 1, 0, 1'b0);
        request_case({kind, " on the last byte"}, h, last, 0, 1'b0);
      end
    end
    request_case("express on the last lane of a continuation", 1'b0, last - frag_min(), L - 1,
                 1'b1);
    note("placed requests checked");
  endtask

  // Express frame offered while the express path is open, with its first byte driven at once
  task automatic express_now(bytes_t d);
    if (!sts_tx_open) fail("express path closed at a placed request");
    e_ready_t.push_back($realtime);
    e_expect.push_back(d);
    tx_pending <= 1'b1;
    e_drive(d, 1'b0);
  endtask

  // The longest wait: a second express frame that arrives as an unsplittable continuation of
  // 64 * addFragSize + 123 bytes starts
  task automatic worst_wait();
    bytes_t d = with_fcs(random_bytes(frag_min() + 64 * sb_add_frag + 123 - 4));
    wait_quiet();
    sb_wait_max = 0.0;
    sb_wait_check = 1'b1;
    fork
      p_send(d, 1'b0);
      begin
        trig_hit = 1'b0;
        trig_bytes = 10;
        wait (trig_hit);
        e_send(with_fcs(random_bytes(60)), 1'b0);
        @(posedge sts_tx_pre);
        e_send(with_fcs(random_bytes(60)), 1'b0);
      end
    join
    wait_quiet();
    sb_wait_check = 1'b0;
    note($sformatf("longest express wait at addFragSize %0d: %0.1f ns, %0.1f byte times (bound %0d and the crossing)",
                   sb_add_frag, sb_wait_max, sb_wait_max / BYTE_NS, 143 + 64 * sb_add_frag));
    if (sb_wait_max / BYTE_NS < 141 + 64 * sb_add_frag)
      fail("the directed case did not meet the longest wait");
  endtask

  // Two express frames in a row. The second is offered only once the first has left, and its
  // reader takes 30 cycles to bring the first byte. It must still go ahead of the unsplittable
  // continuation that is ready at once, and ahead of a new preemptable frame whose reader
  // waits for the path, so it never waits for a continuation on top of the first express frame.
  task automatic express_queue();
    int rest = 64 * sb_add_frag + 123;
    bytes_t d = with_fcs(random_bytes(frag_min() + rest - 4));
    int first;
    byte unsigned seen[$];
    byte unsigned want[$];

    wait_quiet();
    sb_wait_check = 1'b1;
    first = sb_smd_log.size();
    fork
      p_send(d, 1'b0);
      begin
        trig_hit = 1'b0;
        trig_bytes = 10;
        wait (trig_hit);
        e_send(with_fcs(random_bytes(60)), 1'b0, 30);
        e_send(with_fcs(random_bytes(60)), 1'b0, 30);
      end
    join
    wait_quiet();
    seen = sb_smd_log[first:$];
    want = {SMD_S[(sb_next_fcnt + 3) % 4], SMD_E, SMD_E, SMD_C[sb_fcnt]};
    if (seen != want)
      fail($sformatf("two express frames and a continuation went out as %p", seen));

    first = sb_smd_log.size();
    fork
      e_send(with_fcs(random_bytes(60)), 1'b0, 30);
      begin
        @(posedge sts_tx_active);
        fork
          e_send(with_fcs(random_bytes(60)), 1'b0, 30);
          p_send(with_fcs(random_bytes(200)), 1'b0);
        join
      end
    join
    wait_quiet();
    sb_wait_check = 1'b0;
    seen = sb_smd_log[first:$];
    want = {SMD_E, SMD_E, SMD_S[(sb_next_fcnt + 3) % 4]};
    if (seen != want)
      fail($sformatf("two express frames and a new preemptable frame went out as %p", seen));
    note("express frames in a row go ahead of a continuation and of a new preemptable frame");
  endtask

  // ---------------------------------------------------------------------------------------
  // Sequence

  task automatic verify_sequence();
    int v0;
    realtime t0;
    bytes_t d;

    // enabled with a partner that answers: one verify, one respond, active
    partner_answers = 1'b1;
    cfg_mm_verify_time = 7'd2;
    cfg_mm_verify_limit = 4'd3;
    cfg_mm_enable = 1'b1;
    wait_status(VS_SUCCEEDED, 20 * TICK_NS, "verify with a partner");
    if (!sts_mm_active) fail("not active after verify success");
    if (sb_verify_seen != 1) fail($sformatf("%0d verifies for one success", sb_verify_seen));

    // the partner's verify is answered with a respond
    v0 = sb_respond_seen;
    d = {};
    repeat (60) d.push_back(8'h00);
    phy_queue_mpacket(SMD_V, 7, with_mcrc(d));
    phy_wait_idle();
    #(200 * BYTE_NS);
    if (sb_respond_seen != v0 + 1) fail("no respond to the partner's verify");

    // a damaged verify is not answered
    d[10] = 8'h01;
    phy_queue_mpacket(SMD_V, 7, with_mcrc(d));
    phy_wait_idle();
    #(200 * BYTE_NS);
    if (sb_respond_seen != v0 + 1) fail("respond to a damaged verify");

    // disable: unknown; enable with a silent partner: verifyLimit verifies at verifyTime
    cfg_mm_enable = 1'b0;
    core_cycles(4);
    if (sts_mm_status != VS_UNKNOWN || sts_mm_active) fail("status not unknown when disabled");
    partner_answers = 1'b0;
    v0 = sb_verify_seen;
    sb_verify_t = {};
    cfg_mm_enable = 1'b1;
    wait_status(VS_VERIFYING, 4 * TICK_NS, "verifying");

    // an express frame during verify meets the bound, and a short preemptable class frame goes
    // as an express frame
    e_send(with_fcs(random_bytes(100)), 1'b0);
    wait (sb_verify_t.size() != 0);
    e_send(with_fcs(random_bytes(136)), 1'b0);
    if (!sts_mm_verifying) fail("verifying not shown while verifying");
    wait_status(VS_FAILED, 20 * TICK_NS, "failed");
    mib_expect(MIB_MM_VERIFY_FAIL);
    core_cycles(4);
    if (verify_fail_pulses != 1) fail($sformatf("%0d verify failure pulses", verify_fail_pulses));
    if (sts_mm_verifying) fail("verifying shown after a failure");
    if (sts_mm_active) fail("active after a failed verify");
    if (sb_verify_seen - v0 != 3) fail($sformatf("%0d verifies, limit 3", sb_verify_seen - v0));
    for (int i = 1; i < sb_verify_t.size(); i++) begin
      realtime gap = sb_verify_t[i] - sb_verify_t[i-1];
      if (gap < 2 * TICK_NS || gap > 3 * TICK_NS + 200 * BYTE_NS)
        fail($sformatf("verify %0d follows after %0.1f ns, verifyTime 2 ticks", i, gap));
    end

    // The last verify's wait runs from its start for 2 to 3 ticks. Its start on the line lags
    // the transmitter's decision by the FIFO crossing, hence the margin on the short side.
    if (sb_verify_t.size() != 0) begin
      realtime last_wait = verify_fail_t - sb_verify_t[sb_verify_t.size()-1];
      if (last_wait < 2 * TICK_NS - 8 * BYTE_NS || last_wait > 3 * (TICK_NS + 10.0))
        fail($sformatf("failed %0.1f ns after the last verify, verifyTime 2 ticks", last_wait));
    end
    wait_quiet();

    // a late respond is ignored; a re-enable restarts verification
    partner_respond();
    phy_wait_idle();
    core_cycles(10);
    if (sts_mm_status != VS_FAILED) fail("late respond changed a failed verify");
    cfg_mm_enable = 1'b0;
    core_cycles(4);
    partner_answers = 1'b1;
    cfg_mm_enable = 1'b1;
    wait_status(VS_SUCCEEDED, 20 * TICK_NS, "verify again");
    wait_quiet();

    // disableVerify: active at once without a verify, and clearing it verifies again
    v0 = sb_verify_seen;
    cfg_mm_disable_verify = 1'b1;
    core_cycles(4);
    if (sts_mm_status != VS_DISABLED || !sts_mm_active) fail("disableVerify not active at once");
    #(200 * BYTE_NS);
    if (sb_verify_seen != v0) fail("verify sent with disableVerify set");
    cfg_mm_disable_verify = 1'b0;
    wait_status(VS_SUCCEEDED, 20 * TICK_NS, "verify after disableVerify");
    if (sb_verify_seen != v0 + 1) fail("no verify after disableVerify was cleared");
    wait_quiet();
  endtask

  // A verify or respond that becomes due while an express frame is on its way from the reader
  // goes after that frame, because the scheduler's fit check has no room for it. The partner's
  // verify ends while the reader model still fetches, and so does our own first verify when
  // the sublayer is enabled during the fetch.
  task automatic vr_after_express();
    bytes_t z;
    int first;
    byte unsigned seen[$];
    int fetch = int'(80.0 * BYTE_NS / 2.5);
    int responds;
    realtime t0;

    wait_quiet();
    repeat (60) z.push_back(8'h00);
    first = sb_smd_log.size();
    responds = sb_respond_seen;
    fork
      phy_queue_mpacket(SMD_V, 7, with_mcrc(z));
      begin
        wait (rx_dv);
        e_send(with_fcs(random_bytes(80)), 1'b0, fetch);
      end
    join
    // the line is quiet in the gap before the respond, so wait for the respond itself
    t0 = $realtime;
    while (sb_respond_seen == responds && $realtime - t0 < 400 * BYTE_NS) core_cycles(64);
    wait_quiet();
    seen = sb_smd_log[first:$];
    if (seen != '{SMD_E, SMD_R})
      fail($sformatf("respond and an express frame chosen before it went out as %p", seen));

    cfg_mm_enable = 1'b0;
    core_cycles(4);
    partner_answers = 1'b1;
    first = sb_smd_log.size();
    fork
      e_send(with_fcs(random_bytes(80)), 1'b0, 200);
      begin
        wait (tx_pending);
        cfg_mm_enable = 1'b1;
      end
    join
    wait_status(VS_SUCCEEDED, 20 * TICK_NS, "verify after an express frame");
    wait_quiet();
    seen = sb_smd_log[first:$];
    if (seen != '{SMD_E, SMD_V})
      fail($sformatf("verify and an express frame chosen before it went out as %p", seen));
  endtask

  task automatic receive_sequence();
    bytes_t f;
    int cuts[$];

    // whole frames and fragmented frames, express frames between the fragments
    f = with_fcs(random_bytes(96));
    partner_frame(f, 0, cuts, 0);
    f = with_fcs(random_bytes(400));
    cuts = '{60, 124, 70};
    partner_frame(f, 1, cuts, 1);
    f = with_fcs(random_bytes(1000));
    cuts = '{200, 60, 60, 60, 60, 300};
    partner_frame(f, 2, cuts, 2);
    rx_check("fragmented frames");

    // unknown SMD and a bad fragment count byte: counted, ignored, and the open frame goes on
    f = with_fcs(random_bytes(300));
    phy_queue_mpacket(SMD_S[3], 7, with_mcrc(slice(f, 0, 100)));
    expect_frag(1'b0, 3, 0, slice(f, 0, 100), 1'b0);
    phy_queue_mpacket(8'hAB, 7, random_bytes(80));
    mib_expect(MIB_MM_SMD_ERROR);
    begin
      bytes_t body;
      body.push_back(8'h11);
      foreach (f[i]) if (i >= 100) body.push_back(f[i]);
      phy_queue_mpacket(SMD_C[3], 6, body);
      mib_expect(MIB_MM_SMD_ERROR);
      body[0] = FRAG_CNT[0];
      phy_queue_mpacket(SMD_C[3], 6, body);
      expect_frag(1'b1, 3, 0, slice(f, 100, f.size() - 100), 1'b1);
    end
    rx_check("delimiter errors");

    // Receive reset between two fragments: the open frame ends there, and the continuation
    // after the reset comes out on its own
    f = with_fcs(random_bytes(200));
    phy_queue_mpacket(SMD_S[2], 7, with_mcrc(slice(f, 0, 80)));
    expect_frag(1'b0, 2, 0, slice(f, 0, 80), 1'b0);
    phy_wait_idle();
    rst_rx_n = 1'b0;
    repeat (2) @(negedge rx_clk);
    rst_rx_n = 1'b1;
    repeat (24) @(negedge rx_clk);
    expect_reset_end();
    begin
      bytes_t body;
      body.push_back(FRAG_CNT[0]);
      foreach (f[i]) if (i >= 80) body.push_back(f[i]);
      phy_queue_mpacket(SMD_C[2], 6, body);
      expect_frag(1'b1, 2, 0, slice(f, 80, f.size() - 80), 1'b1);
    end
    rx_check("receive reset between fragments");

    // rx_er in a fragment
    f = with_fcs(random_bytes(200));
    phy_queue_mpacket(SMD_S[0], 7, with_mcrc(slice(f, 0, 80)), 30);
    expect_frag(1'b0, 0, 0, slice(f, 0, 80), 1'b0, RSN_RX_ERROR);
    rx_check("rx_er in a fragment");

    // receive disabled: the start fragment counted, its continuations dropped silently, and an
    // open frame's continuation still passed
    f = with_fcs(random_bytes(300));
    phy_queue_mpacket(SMD_S[1], 7, with_mcrc(slice(f, 0, 100)));
    expect_frag(1'b0, 1, 0, slice(f, 0, 100), 1'b0);
    phy_wait_idle();
    cfg_rx_enable = 1'b0;
    begin
      bytes_t body;
      body.push_back(FRAG_CNT[0]);
      foreach (f[i]) if (i >= 100) body.push_back(f[i]);
      phy_queue_mpacket(SMD_C[1], 6, body);
      expect_frag(1'b1, 1, 0, slice(f, 100, f.size() - 100), 1'b1);
      f = with_fcs(random_bytes(300));
      phy_queue_mpacket(SMD_S[2], 7, with_mcrc(slice(f, 0, 100)));
      mib_expect(MIB_DROP_BASE + RSN_RX_DISABLED);
      body = {};
      body.push_back(FRAG_CNT[0]);
      foreach (f[i]) if (i >= 100) body.push_back(f[i]);
      phy_queue_mpacket(SMD_C[2], 6, body);
    end
    phy_wait_idle();
    cfg_rx_enable = 1'b1;
    rx_check("receive disabled");

    // jabber cut-off in the middle of a preemptable fragment, then the port is cut off
    if (SPUR) begin
      cfg_jabber_limit = 16'd150;
      f = with_fcs(random_bytes(400));
      phy_queue_mpacket(SMD_S[0], 7, slice(f, 0, 400));
      mib_expect(MIB_RX_CUTOFF);
      phy_wait_idle();
      #(2000);
      if (!sts_rx_cut) fail("jabber did not cut receive off");
      if (frag_got.size() != 1 || frag_got[0].status != RSN_JABBER || !frag_got[0].final_frag)
        fail("jabber: fragment not ended as final with JABBER");
      if (frag_got[0].data.size() < 100 || frag_got[0].data.size() > 150 ||
          frag_got[0].data != slice(f, 0, frag_got[0].data.size()))
        fail($sformatf("jabber: %0d bytes passed", frag_got[0].data.size()));
      frag_got = {};
      f = with_fcs(random_bytes(200));
      phy_queue_mpacket(SMD_S[1], 7, with_mcrc(slice(f, 0, 100)));
      mib_expect(MIB_DROP_BASE + RSN_RX_DISABLED);
      rx_check("cut off after jabber");
      @(posedge clk_core);
      cfg_rx_reenable <= 1'b1;
      @(posedge clk_core);
      cfg_rx_reenable <= 1'b0;
      mib_expect(MIB_RX_REENABLE);
      cfg_jabber_limit = 16'h07D0;
      f = with_fcs(random_bytes(128));
      cuts = {};
      partner_frame(f, 3, cuts, 0);
      rx_check("after jabber re-enable");
    end
  endtask

  // The transmit watchdog's byte limit counts one mPacket: a 400-byte frame cut into
  // fragments shorter than the limit goes out without a cut-off
  task automatic tx_max_bytes_sequence();
    bytes_t p = with_fcs(random_bytes(396));
    wait_quiet();
    cfg_tx_max_bytes = 16'd200;
    sb_wait_check = 1'b1;
    fork
      p_send(p, 1'b0);
      begin
        trig_hit = 1'b0;
        trig_bytes = 10;
        wait (trig_hit);
        // each express frame comes while a continuation is on the line, so it cuts that one
        for (int i = 0; i < 5; i++) begin
          if (i != 0) @(posedge sts_tx_pre);
          e_send(with_fcs(random_bytes(60)), 1'b0);
        end
      end
    join
    wait_quiet();
    sb_wait_check = 1'b0;
    if (sts_port_down) fail("byte limit cut off a fragmented frame");
    cfg_tx_max_bytes = 16'h0640;
  endtask

  // A preemptable reader that stalls in a start fragment and in a continuation: each frame
  // counts one TX_UNDERRUN, the rest of it is dropped, and the next frame goes out whole
  task automatic underrun_sequence();
    bytes_t p;
    wait_quiet();
    sb_skip = 1'b1;
    p = with_fcs(random_bytes(300));
    p_send(p, 1'b0, 150, 80.0 * BYTE_NS);
    mib_expect(MIB_TX_UNDERRUN);
    #(600 * BYTE_NS);
    p_expect = {};
    core_q = {};
    wait_quiet();
    p = with_fcs(random_bytes(400));
    fork
      p_send(p, 1'b0, 250, 80.0 * BYTE_NS);
      begin
        trig_hit = 1'b0;
        trig_bytes = 20;
        wait (trig_hit);
        e_send(with_fcs(random_bytes(60)), 1'b0);
      end
    join
    mib_expect(MIB_TX_FRAMES, 64);
    mib_expect(MIB_TX_UNDERRUN);
    #(600 * BYTE_NS);
    e_expect = {};
    e_accept = {};
    p_expect = {};
    core_q = {};
    wait_quiet();
    sb_skip = 1'b0;
    random_phase(0, 4, 2, 1'b0, "after underruns");
  endtask

  // Transmit disabled while a preemptable frame is open and an express frame is on the line:
  // both counted once as PORT_DOWN, and verification starts over
  task automatic port_down_sequence();
    bytes_t p = with_fcs(random_bytes(600));
    bytes_t e = with_fcs(random_bytes(400));
    wait_quiet();
    sb_skip = 1'b1;
    fork
      p_send(p, 1'b0);
      begin
        trig_hit = 1'b0;
        trig_bytes = 200;
        wait (trig_hit);
        fork
          e_send(e, 1'b0);
        join_none
        // the express frame is on the line once the fragment has ended
        @(negedge sts_tx_pre);
        trig_hit = 1'b0;
        trig_bytes = 100;
        wait (trig_hit);
        cfg_tx_enable = 1'b0;
      end
    join
    mib_expect(MIB_DROP_BASE + RSN_PORT_DOWN);
    mib_expect(MIB_DROP_BASE + RSN_PORT_DOWN);
    core_cycles(4);
    if (sts_mm_status != VS_INITIAL) fail("verification not restarted by transmit disable");
    // the line shows the fragment and the cut express frame, and neither is counted as sent
    #(1000 * BYTE_NS);
    if (sts_mm_active) fail("active while transmit is disabled");
    core_q = {};
    e_expect = {};
    e_accept = {};
    p_expect = {};
    sb_open = 1'b0;
    cfg_tx_enable = 1'b1;
    sb_skip = 1'b0;
    wait_status(VS_SUCCEEDED, 20 * TICK_NS, "verify after transmit disable");
    wait_quiet();
  endtask

  task automatic run_all();
    #(1);
    rst_core_n = 1'b0;
    rst_rx_n   = 1'b0;
    rst_tx_n   = 1'b0;
    #(300);
    rst_rx_n = 1'b1;
    rst_tx_n = 1'b1;
    #(700);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    core_cycles(4200);
    init_done = 1'b1;
    #(20 * BYTE_NS);

    fork
      sb_run();
    join_none

    // merge disabled: an SMD-S burst is a false carrier, frames are plain
    begin
      bytes_t f;
      f = with_fcs(random_bytes(100));
      phy_queue_mpacket(SMD_S[0], 7, f);
      phy_queue_mpacket(SMD_E, 7, f);
      rx_exp_data.push_back(f);
      rx_check("merge disabled");
      if (sts_mm_status != VS_UNKNOWN || sts_ptx_open) fail("merge state while disabled");
    end
    e_send(with_fcs(random_bytes(200)), 1'b0);
    wait_quiet();

    note("merge disabled checked");
    verify_sequence();
    note("verify checked");
    vr_after_express();
    note("verify and respond after a chosen express frame checked");
    receive_sequence();
    note("receive checked");

    for (int a = 0; a < 4 && !$test$plusargs("directed_only"); a++) begin
      random_phase(a, N_RANDOM / (a + 1), N_RANDOM / (a + 1), 1'b0,
                   $sformatf("addFragSize %0d", a));
      random_phase(a, N_RANDOM / (2 * a + 2), N_RANDOM / (2 * a + 2), 1'b1,
                   $sformatf("addFragSize %0d with hold", a));
    end
    cfg_mm_add_frag_size = 2'd0;
    sb_add_frag = 0;
    random_phase(0, 4, 0, 1'b0, "settle");
    corner_points();
    request_points();
    worst_wait();
    express_queue();
    for (int a = 0; a < 4; a++)
      note($sformatf("worst express wait at addFragSize %0d over all cases: %0.1f ns, %0.1f byte times",
                     a, sb_wait_by_size[a], sb_wait_by_size[a] / BYTE_NS));
    if (hold_start_violations != 0)
      fail($sformatf("%0d preemptable mPackets started during hold", hold_start_violations));

    if (SPUR) begin
      int cuts0 = sb_cuts;
      tx_max_bytes_sequence();
      note($sformatf("byte limit per mPacket checked, %0d cuts", sb_cuts - cuts0));
      if (sb_cuts - cuts0 < 4) fail("byte limit case cut the frame too few times");
    end
    underrun_sequence();
    note("underruns checked");
    port_down_sequence();
    note("transmit disable checked");
    mib_check("all counter events");
    note($sformatf("%0d express frames, %0d fragments on the line", sb_express, sb_fragments));
    note($sformatf("shaper window: %s", u_window.summary()));
    if (u_window.n_express == 0 || u_window.n_pre == 0 || u_window.n_vr == 0 ||
        u_window.n_after_idle == 0 || u_window.n_back_to_back == 0)
      fail("shaper window not checked for every kind of mPacket, after an idle line and back to back");
    done = 1'b1;
  endtask

  initial begin
    done = 1'b0;
    crc_init();
    // a skipped port is held in reset
    if ($test$plusargs(SPUR ? "skip_spur" : "skip_trunk")) begin
      rst_core_n = 1'b0;
      done = 1'b1;
    end else begin
      run_all();
    end
  end

endmodule
