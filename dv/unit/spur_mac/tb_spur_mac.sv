// Spur port testbench: MII PHY model, receive and transmit checks, the choice point, guards
// and resets
`timescale 1ns / 1ps

module tb_spur_mac;

  // Reason codes and counters as the interface specification numbers them
  localparam int RSN_OK = 0;
  localparam int RSN_FCS = 1;
  localparam int RSN_RUNT = 2;
  localparam int RSN_OVERSIZE = 3;
  localparam int RSN_RX_ERROR = 4;
  localparam int RSN_JABBER = 5;
  localparam int RSN_RX_TIMEOUT = 6;
  localparam int RSN_RX_RESET = 8;
  localparam int RSN_PORT_DOWN = 20;
  localparam int RSN_RX_DISABLED = 21;

  localparam int MIB_TX_FRAMES = 3;
  localparam int MIB_TX_UNDERRUN = 6;
  localparam int MIB_RX_CUTOFF = 7;
  localparam int MIB_RX_REENABLE = 8;
  localparam int MIB_TX_CUTOFF = 9;
  localparam int MIB_TX_REENABLE = 10;
  localparam int MIB_DROP_BASE = 32;
  localparam int MIB_PORT_DOWN = MIB_DROP_BASE + RSN_PORT_DOWN;
  localparam int MIB_RX_DISABLED = MIB_DROP_BASE + RSN_RX_DISABLED;

  // Line timing: 2.5 MHz, receive 80 ppm fast, transmit 60 ppm slow
  localparam real CORE_HALF = 1.25;
  localparam real RX_HALF = 200.0 * (1.0 - 80.0e-6);
  localparam real TX_HALF = 200.0 * (1.0 + 60.0e-6);
  localparam int IPG_NIBBLES = 24;
  localparam int PRE_NIBBLES = 16;
  localparam int INIT_CYCLES = 4200;

  // Choice point. A port may choose no earlier than 2 us before the end of the previous gap.
  // The reader model hands over its first byte about READER_START_CYCLES after it sees the
  // port open. The scheduler's two registers and a spur reader's start-up at top level take
  // up to 47 core cycles, and the rest is margin for buffer contention.
  localparam real CHOICE_LEAD_NS = 2000.0;
  localparam int READER_START_CYCLES = 100;

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------------------
  // Clocks and DUT

  logic        clk_core = 1'b0;
  logic        mii_rx_clk = 1'b0;
  logic        mii_tx_clk = 1'b0;
  bit          rx_clk_run = 1'b1;
  bit          tx_clk_run = 1'b1;

  // resets start high so that their fall resets the random initial state
  logic        rst_core_n = 1'b1;
  logic        init_done = 1'b0;
  logic        rst_rx_n = 1'b1;
  logic        rst_tx_n = 1'b1;

  logic [ 3:0] mii_rxd = 4'd0;
  logic        mii_rx_dv = 1'b0;
  logic        mii_rx_er = 1'b0;
  wire  [ 3:0] mii_txd;
  wire         mii_tx_en;
  wire         mii_tx_er;

  wire         rx_valid;
  wire  [ 7:0] rx_data;
  wire         rx_first;
  wire         rx_end;
  wire  [ 4:0] rx_status;

  logic        tx_valid = 1'b0;
  wire         tx_ready;
  logic [ 7:0] tx_data = 8'd0;
  logic        tx_first = 1'b0;
  logic        tx_last = 1'b0;
  logic        tx_fcs_gen = 1'b0;

  logic        cfg_rx_enable = 1'b1;
  logic        cfg_tx_enable = 1'b1;
  logic [15:0] cfg_jabber_limit = 16'h07D0;
  logic [15:0] cfg_rx_timeout = 16'h0640;
  logic [15:0] cfg_tx_stall = 16'h0640;
  logic [15:0] cfg_tx_max_bytes = 16'h0640;
  logic        cfg_rx_reenable = 1'b0;
  logic        cfg_tx_reenable = 1'b0;

  wire         sts_rx_cut;
  wire         sts_tx_cut;
  wire         sts_rx_in_reset;
  wire         sts_tx_in_reset;
  wire         sts_port_down;
  wire         sts_tx_open;

  // preemptable path and merge sublayer, disabled here
  logic        ptx_valid = 1'b0;
  wire         ptx_ready;
  logic [ 7:0] ptx_data = 8'd0;
  logic        ptx_first = 1'b0;
  logic        ptx_last = 1'b0;
  logic        ptx_fcs_gen = 1'b0;
  logic [10:0] ptx_len = 11'd0;
  wire         frag_sof;
  wire         frag_cont;
  wire  [ 1:0] frag_fcnt;
  wire  [ 1:0] frag_ccnt;
  wire         frag_valid;
  wire  [ 7:0] frag_data;
  wire         frag_end;
  wire         frag_final;
  wire  [ 4:0] frag_status;
  logic        cfg_mm_enable = 1'b0;
  logic        cfg_mm_disable_verify = 1'b0;
  logic [ 1:0] cfg_mm_add_frag_size = 2'd0;
  logic [ 6:0] cfg_mm_verify_time = 7'd10;
  logic [ 3:0] cfg_mm_verify_limit = 4'd3;
  logic        hold = 1'b0;
  logic        tick_1ms = 1'b0;
  wire         sts_ptx_open;
  wire         sts_tx_active;
  wire         sts_tx_pre;
  wire  [ 2:0] sts_mm_status;
  wire         sts_mm_active;
  wire         sts_mm_verifying;
  wire         sts_mm_hold;
  wire         ev_verify_fail;

  wire         mib_valid;
  logic        mib_ready = 1'b0;
  wire  [ 5:0] mib_counter;
  wire  [15:0] mib_octets;

  always #(CORE_HALF) clk_core = ~clk_core;

  initial begin
    #(37.3);
    forever begin
      #(RX_HALF);
      if (rx_clk_run) mii_rx_clk = ~mii_rx_clk;
    end
  end

  initial begin
    #(111.9);
    forever begin
      #(TX_HALF);
      if (tx_clk_run) mii_tx_clk = ~mii_tx_clk;
    end
  end

  icn_spur_port #(
      .PORT(3)
  ) dut (
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
      .init_done       (init_done),
      .mii_rx_clk      (mii_rx_clk),
      .mii_rxd         (mii_rxd),
      .mii_rx_dv       (mii_rx_dv),
      .mii_rx_er       (mii_rx_er),
      .mii_tx_clk      (mii_tx_clk),
      .mii_txd         (mii_txd),
      .mii_tx_en       (mii_tx_en),
      .mii_tx_er       (mii_tx_er),
      .rst_rx_n        (rst_rx_n),
      .rst_tx_n        (rst_tx_n),
      .rx_valid        (rx_valid),
      .rx_data         (rx_data),
      .rx_first        (rx_first),
      .rx_end          (rx_end),
      .rx_status       (rx_status),
      .tx_valid        (tx_valid),
      .tx_ready        (tx_ready),
      .tx_data         (tx_data),
      .tx_first        (tx_first),
      .tx_last         (tx_last),
      .tx_fcs_gen      (tx_fcs_gen),
      .tx_pending      (1'b0),
      .ptx_valid       (ptx_valid),
      .ptx_ready       (ptx_ready),
      .ptx_data        (ptx_data),
      .ptx_first       (ptx_first),
      .ptx_last        (ptx_last),
      .ptx_fcs_gen     (ptx_fcs_gen),
      .ptx_len         (ptx_len),
      .frag_sof        (frag_sof),
      .frag_cont       (frag_cont),
      .frag_fcnt       (frag_fcnt),
      .frag_ccnt       (frag_ccnt),
      .frag_valid      (frag_valid),
      .frag_data       (frag_data),
      .frag_end        (frag_end),
      .frag_final      (frag_final),
      .frag_status     (frag_status),
      .cfg_rx_enable   (cfg_rx_enable),
      .cfg_tx_enable   (cfg_tx_enable),
      .cfg_jabber_limit(cfg_jabber_limit),
      .cfg_rx_timeout  (cfg_rx_timeout),
      .cfg_tx_stall    (cfg_tx_stall),
      .cfg_tx_max_bytes(cfg_tx_max_bytes),
      .cfg_rx_reenable (cfg_rx_reenable),
      .cfg_tx_reenable (cfg_tx_reenable),
      .cfg_mm_enable   (cfg_mm_enable),
      .cfg_mm_disable_verify(cfg_mm_disable_verify),
      .cfg_mm_add_frag_size(cfg_mm_add_frag_size),
      .cfg_mm_verify_time(cfg_mm_verify_time),
      .cfg_mm_verify_limit(cfg_mm_verify_limit),
      .hold            (hold),
      .tick_1ms        (tick_1ms),
      .sts_rx_cut      (sts_rx_cut),
      .sts_tx_cut      (sts_tx_cut),
      .sts_rx_in_reset (sts_rx_in_reset),
      .sts_tx_in_reset (sts_tx_in_reset),
      .sts_port_down   (sts_port_down),
      .sts_tx_open     (sts_tx_open),
      .sts_ptx_open    (sts_ptx_open),
      .sts_tx_active   (sts_tx_active),
      .sts_tx_pre      (sts_tx_pre),
      .sts_mm_status   (sts_mm_status),
      .sts_mm_active   (sts_mm_active),
      .sts_mm_verifying(sts_mm_verifying),
      .sts_mm_hold     (sts_mm_hold),
      .ev_verify_fail  (ev_verify_fail),
      .mib_valid       (mib_valid),
      .mib_ready       (mib_ready),
      .mib_counter     (mib_counter),
      .mib_octets      (mib_octets)
  );

  // ---------------------------------------------------------------------------------------
  // Failure reporting

  int errors = 0;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (at %0t)", msg, $time);
    errors++;
    $fatal(1, msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Merge sublayer disabled unless mm_on is set: the preemptable paths stay idle, and the
  // shaper window of every burst on the line is checked against the pins

  bit mm_on = 1'b0;

  always @(posedge clk_core) begin
    if (rst_core_n && init_done && !mm_on) begin
      if (frag_sof || frag_valid || frag_end) fail("fragment stream with the merge sublayer disabled");
      if (sts_ptx_open || sts_tx_pre || sts_mm_active || sts_mm_hold || ev_verify_fail)
        fail("merge status with the merge sublayer disabled");
      if (sts_mm_status != 3'd0) fail("verify status not unknown while disabled");
    end
  end

  wire_window_check #(
      .W      (4),
      .LINE_NS(2.0 * TX_HALF),
      .NAME   ("spur")
  ) u_window (
      .clk_core   (clk_core),
      .enable     (rst_core_n && init_done),
      .tx_clk     (mii_tx_clk),
      .tx_en      (mii_tx_en),
      .tx_er      (mii_tx_er),
      .txd        (mii_txd),
      .tx_in_reset(dut.txf_wr_in_reset),
      .tx_active  (sts_tx_active),
      .tx_pre     (sts_tx_pre)
  );

  // ---------------------------------------------------------------------------------------
  // CRC-32, table driven, byte at a time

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

  function automatic bytes_t random_bytes(int n);
    bytes_t r;
    for (int i = 0; i < n; i++) r.push_back(8'($urandom));
    return r;
  endfunction

  // frame of len bytes including a good FCS
  function automatic bytes_t good_frame(int len);
    return with_fcs(random_bytes(len - 4));
  endfunction

  // what the transmitter must put on the wire for a stream frame
  function automatic bytes_t wire_frame(bytes_t b, bit fcs_gen);
    bytes_t r = b;
    if (!fcs_gen) return r;
    while (r.size() < 60) r.push_back(8'h00);
    return with_fcs(r);
  endfunction

  // ---------------------------------------------------------------------------------------
  // MII PHY receive model: nibbles change on the falling edge

  bit [3:0] nq_data[$];
  bit       nq_er  [$];

  function automatic void nq_clear();
    nq_data = {};
    nq_er   = {};
  endfunction

  function automatic void nq_nibble(bit [3:0] d, bit er = 1'b0);
    nq_data.push_back(d);
    nq_er.push_back(er);
  endfunction

  // fives preamble nibbles, then the high nibble of the SFD
  function automatic void nq_preamble(int fives);
    for (int i = 0; i < fives; i++) nq_nibble(4'h5);
    nq_nibble(4'hD);
  endfunction

  function automatic void nq_byte(bit [7:0] b);
    nq_nibble(b[3:0]);
    nq_nibble(b[7:4]);
  endfunction

  function automatic void nq_bytes(bytes_t b);
    foreach (b[i]) nq_byte(b[i]);
  endfunction

  // standard burst: seven 55, D5, frame
  function automatic void nq_frame(bytes_t b);
    nq_clear();
    nq_preamble(15);
    nq_bytes(b);
  endfunction

  task automatic phy_drive(bit [3:0] d, bit dv, bit er);
    @(negedge mii_rx_clk);
    mii_rxd   <= d;
    mii_rx_dv <= dv;
    mii_rx_er <= er;
  endtask

  task automatic phy_send();
    foreach (nq_data[i]) phy_drive(nq_data[i], 1'b1, nq_er[i]);
    phy_drive(4'h0, 1'b0, 1'b0);
  endtask

  task automatic phy_idle(int clocks);
    repeat (clocks) phy_drive(4'h0, 1'b0, 1'b0);
  endtask

  // burst then the minimum gap
  task automatic phy_frame(bytes_t b);
    nq_frame(b);
    phy_send();
    phy_idle(IPG_NIBBLES - 1);
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive stream monitor

  class rx_rec;
    bytes_t  data;
    int      status;
    realtime t_end;
  endclass

  rx_rec  rx_got         [$];
  bytes_t rx_cur;
  bit     rx_open = 1'b0;

  always @(posedge clk_core) begin
    if (rx_valid) begin
      if (rx_first) rx_cur = {};
      rx_cur.push_back(rx_data);
    end
    if (rx_end) begin
      rx_rec r;
      r = new;
      r.data = rx_cur;
      r.status = int'(rx_status);
      r.t_end = $realtime;
      rx_got.push_back(r);
      rx_cur = {};
    end
  end

  localparam int M_EXACT = 0;  // every byte
  localparam int M_PREFIX = 1;  // a nonempty prefix
  localparam int M_FIRST = 2;  // exactly the first n bytes

  task automatic rx_expect(bytes_t exp, int status, int mode, string what, int n = 0,
                           bit after_burst = 1'b0);
    rx_rec r;
    int waited = 0;
    while (rx_got.size() == 0) begin
      #(100);
      waited += 100;
      if (waited > 1500000) fail($sformatf("%s: no receive frame", what));
    end
    r = rx_got.pop_front();
    if (r.status != status) fail($sformatf("%s: status %0d, expected %0d", what, r.status, status));
    case (mode)
      M_EXACT: begin
        if (r.data.size() != exp.size())
          fail($sformatf("%s: %0d bytes, expected %0d", what, r.data.size(), exp.size()));
      end
      M_PREFIX: begin
        if (r.data.size() == 0 || r.data.size() >= exp.size())
          fail($sformatf("%s: %0d bytes is no prefix of %0d", what, r.data.size(), exp.size()));
      end
      default: begin
        if (r.data.size() != n)
          fail($sformatf("%s: %0d bytes, expected the first %0d", what, r.data.size(), n));
      end
    endcase
    foreach (r.data[i])
      if (r.data[i] != exp[i])
        fail($sformatf("%s: byte %0d is %02x, expected %02x", what, i, r.data[i], exp[i]));
    if (after_burst && mii_rx_dv) fail($sformatf("%s: ended before the burst", what));
  endtask

  task automatic rx_expect_none(string what);
    #(2000);
    if (rx_got.size() != 0) fail($sformatf("%s: unexpected receive frame", what));
  endtask

  // ---------------------------------------------------------------------------------------
  // Fragment stream monitor, with the merge sublayer on

  class frag_rec;
    bit     cont;
    bytes_t data;
    bit     final_frag;
    int     status;
  endclass

  frag_rec frag_got[$];
  frag_rec frag_cur;

  always @(posedge clk_core) begin
    if (mm_on) begin
      if (frag_sof) begin
        frag_cur = new;
        frag_cur.cont = frag_cont;
      end
      if (frag_valid && frag_cur != null) frag_cur.data.push_back(frag_data);
      if (frag_end) begin
        if (frag_cur == null) frag_cur = new;
        frag_cur.final_frag = frag_final;
        frag_cur.status = int'(frag_status);
        frag_got.push_back(frag_cur);
        frag_cur = null;
      end
    end
  end

  task automatic frag_expect(bit cont, bytes_t exp, int status, string what);
    frag_rec r;
    int waited = 0;
    while (frag_got.size() == 0) begin
      #(100);
      waited += 100;
      if (waited > 1500000) fail($sformatf("%s: no fragment", what));
    end
    r = frag_got.pop_front();
    if (r.cont != cont) fail($sformatf("%s: continuation flag %0d", what, r.cont));
    if (!r.final_frag) fail($sformatf("%s: not final", what));
    if (r.status != status) fail($sformatf("%s: status %0d, expected %0d", what, r.status, status));
    if (r.data != exp) fail($sformatf("%s: %0d bytes differ from the %0d sent", what,
                                      r.data.size(), exp.size()));
  endtask

  // ---------------------------------------------------------------------------------------
  // Counter events: random backpressure, compared as a multiset at the end

  bit [21:0] mib_got[$];
  bit [21:0] mib_exp[$];

  // With mib_slow set, an event is taken only in the last cycle of the MIB's worst wait
  localparam int MIB_WAIT = 38;
  bit mib_slow = 1'b0;
  int mib_age = 0;

  always @(posedge clk_core) begin
    // a merged event of another counter stands for as many events as its octet field says
    if (mib_valid && mib_ready) begin
      if (int'(mib_counter) == MIB_TX_FRAMES) mib_got.push_back({mib_counter, mib_octets});
      else repeat (int'(mib_octets)) mib_got.push_back({mib_counter, 16'd0});
    end
    mib_age = (mib_valid && !mib_ready) ? mib_age + 1 : 0;
    if (mib_slow) mib_ready <= (mib_age >= MIB_WAIT - 1);
    else mib_ready <= ($urandom_range(0, 3) != 0);
  end

  function automatic void mib_expect(int counter, int octets = 0);
    mib_exp.push_back({counter[5:0], octets[15:0]});
  endfunction

  function automatic int mib_count(int counter);
    int n = 0;
    foreach (mib_got[i]) if (int'(mib_got[i][21:16]) == counter) n++;
    return n;
  endfunction

  function automatic int mib_count_expected(int counter);
    int n = 0;
    foreach (mib_exp[i]) if (int'(mib_exp[i][21:16]) == counter) n++;
    return n;
  endfunction

  // Counters that only one of the two sequences produces can be checked as it runs. The
  // wait covers the gap that TX_FRAMES waits for.
  task automatic mib_count_check(int counter, string what);
    int got_n;
    int exp_n;
    #(15000);
    got_n = mib_count(counter);
    exp_n = mib_count_expected(counter);
    if (got_n != exp_n)
      fail($sformatf("%s: %0d events of counter %0d, expected %0d", what, got_n, counter, exp_n));
  endtask

  task automatic mib_check(string what);
    bit [21:0] got[$] = mib_got;
    bit [21:0] exp[$] = mib_exp;
    #(2000);
    got = mib_got;
    got.sort();
    exp.sort();
    if (got != exp) begin
      foreach (exp[i]) $display("  expected counter %0d octets %0d", exp[i][21:16], exp[i][15:0]);
      foreach (got[i]) $display("  got      counter %0d octets %0d", got[i][21:16], got[i][15:0]);
      fail($sformatf("%s: counter events differ", what));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Transmit stream driver

  bit tx_taken_before_init = 1'b0;

  always @(posedge clk_core) begin
    if (tx_valid && tx_ready && !init_done) tx_taken_before_init <= 1'b1;
  end

  // stall_at: byte index before which valid drops for stall_ns
  // set when a stream driven in the background has been taken
  bit tx_drive_done;

  task automatic tx_drive(bytes_t d, bit fcs_gen, int stall_at = -1, real stall_ns = 0.0);
    @(posedge clk_core);
    for (int i = 0; i < d.size(); i++) begin
      if (i == stall_at) begin
        tx_valid <= 1'b0;
        #(stall_ns);
        @(posedge clk_core);
      end
      tx_valid   <= 1'b1;
      tx_data    <= d[i];
      tx_first   <= (i == 0);
      tx_last    <= (i == d.size() - 1);
      tx_fcs_gen <= fcs_gen;
      @(posedge clk_core);
      while (!tx_ready) @(posedge clk_core);
    end
    tx_valid <= 1'b0;
    tx_first <= 1'b0;
    tx_last  <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Transmit line monitor: the PHY samples at the rising edge, outputs are stable by the
  // falling edge

  class tx_burst;
    bit [3:0] nib         [$];
    bit       er          [$];
    int       idle_before;
  endclass

  tx_burst tx_got          [$];
  tx_burst tx_cur;
  int      tx_idle = 1000;
  bit      tx_in = 1'b0;
  bit      tx_quiet = 1'b0;

  always @(negedge mii_tx_clk) begin
    if (mii_tx_en) begin
      if (tx_quiet) fail("tx_en while the port must stay quiet");
      if (!tx_in) begin
        tx_cur = new;
        tx_cur.idle_before = tx_idle;
        tx_in = 1'b1;
      end
      tx_cur.nib.push_back(mii_txd);
      tx_cur.er.push_back(mii_tx_er);
    end else begin
      if (mii_tx_er) fail("tx_er without tx_en");
      if (tx_in) begin
        tx_got.push_back(tx_cur);
        tx_in   = 1'b0;
        tx_idle = 0;
      end
      tx_idle++;
    end
  end

  // tx_en must be low at once whenever the transmit domain or the core is in reset. Before the
  // first line clock the outputs still hold their random initial values.
  bit tx_clocked = 1'b0;

  always @(posedge mii_tx_clk) tx_clocked <= 1'b1;

  always @(mii_tx_en or rst_tx_n or rst_core_n) begin
    #(0.5);
    if (tx_clocked && mii_tx_en && (!rst_tx_n || !rst_core_n)) fail("tx_en during reset");
  end

  function automatic void line_nibbles(bytes_t b, ref bit [3:0] n[$]);
    n = {};
    for (int i = 0; i < 15; i++) n.push_back(4'h5);
    n.push_back(4'hD);
    foreach (b[i]) begin
      n.push_back(b[i][3:0]);
      n.push_back(b[i][7:4]);
    end
  endfunction

  localparam int T_EXACT = 0;  // whole frame without error
  localparam int T_ERROR = 1;  // a correct prefix, then tx_er to the end
  localparam int T_TRUNC = 2;  // a correct prefix without error
  localparam int T_CUT = 3;  // a correct prefix, with or without tx_er after it

  int tx_first_er;

  task automatic tx_expect(bytes_t wire_bytes, int mode, string what, int exact_idle = -1);
    tx_burst b;
    bit [3:0] exp[$];
    int first_er = -1;
    int good;
    int waited = 0;
    while (tx_got.size() == 0) begin
      #(100);
      waited += 100;
      if (waited > 1500000) fail($sformatf("%s: no transmit burst", what));
    end
    b = tx_got.pop_front();
    line_nibbles(wire_bytes, exp);
    foreach (b.er[i]) if (b.er[i] && first_er < 0) first_er = i;
    tx_first_er = first_er;
    case (mode)
      T_EXACT: begin
        if (first_er >= 0) fail($sformatf("%s: tx_er at nibble %0d", what, first_er));
        if (b.nib.size() != exp.size())
          fail($sformatf("%s: %0d nibbles, expected %0d", what, b.nib.size(), exp.size()));
        if (b.idle_before < IPG_NIBBLES)
          fail($sformatf("%s: gap of %0d nibbles", what, b.idle_before));
        if (exact_idle >= 0 && b.idle_before != exact_idle)
          fail($sformatf("%s: gap of %0d nibbles, expected %0d", what, b.idle_before, exact_idle));
        foreach (exp[i])
        if (b.nib[i] != exp[i])
          fail($sformatf("%s: nibble %0d is %x, expected %x", what, i, b.nib[i], exp[i]));
      end
      T_ERROR: begin
        if (first_er < 1) fail($sformatf("%s: no tx_er after data", what));
        for (int i = first_er; i < b.er.size(); i++)
        if (!b.er[i]) fail($sformatf("%s: tx_er drops at nibble %0d", what, i));
        for (int i = 0; i < first_er; i++)
        if (i >= exp.size() || b.nib[i] != exp[i])
          fail($sformatf("%s: nibble %0d wrong before the error", what, i));
        if (first_er >= exp.size()) fail($sformatf("%s: error after the whole frame", what));
      end
      T_TRUNC: begin
        if (first_er >= 0) fail($sformatf("%s: unexpected tx_er", what));
        if (b.nib.size() >= exp.size()) fail($sformatf("%s: burst not truncated", what));
        foreach (b.nib[i]) if (b.nib[i] != exp[i]) fail($sformatf("%s: nibble %0d wrong", what, i));
      end
      default: begin
        good = (first_er >= 0) ? first_er : b.nib.size();
        if (good >= exp.size()) fail($sformatf("%s: burst not cut", what));
        for (int i = 0; i < good; i++)
        if (b.nib[i] != exp[i]) fail($sformatf("%s: nibble %0d wrong", what, i));
        for (int i = good; i < b.er.size(); i++)
        if (!b.er[i]) fail($sformatf("%s: tx_er drops at nibble %0d", what, i));
      end
    endcase
  endtask

  task automatic tx_expect_none(string what);
    if (tx_got.size() != 0 || tx_in) fail($sformatf("%s: unexpected transmit burst", what));
  endtask

  task automatic core_cycles(int n);
    repeat (n) @(posedge clk_core);
  endtask

  task automatic pulse_rx_reenable();
    @(posedge clk_core);
    cfg_rx_reenable <= 1'b1;
    @(posedge clk_core);
    cfg_rx_reenable <= 1'b0;
  endtask

  task automatic pulse_tx_reenable();
    @(posedge clk_core);
    cfg_tx_reenable <= 1'b1;
    @(posedge clk_core);
    cfg_tx_reenable <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive sequence

  bit rx_done = 1'b0;

  task automatic rx_sequence();
    bytes_t f;
    bytes_t g;
    bit saw_in_reset;
    int good_sizes[6] = '{64, 65, 127, 1518, 64, 64};
    int fives[4] = '{3, 4, 6, 31};
    int pre_er_at[5] = '{0, 5, 13, 14, 15};
    int stop_after[3] = '{3, 10, 6};

    // A frame that starts during core reset and ends after the walk is lost, uncounted
    f = good_frame(64);
    phy_frame(f);
    rx_expect_none("frame during reset and walk");

    // Good frames at the minimum gap
    foreach (good_sizes[i]) begin
      f = good_frame(good_sizes[i]);
      phy_frame(f);
      rx_expect(f, RSN_OK, M_EXACT, $sformatf("good frame %0d bytes", good_sizes[i]));
    end

    // Back to back with a gap shrunk to two clocks
    f = good_frame(80);
    g = good_frame(70);
    nq_frame(f);
    phy_send();
    phy_idle(1);
    nq_frame(g);
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_OK, M_EXACT, "shrunk gap, first");
    rx_expect(g, RSN_OK, M_EXACT, "shrunk gap, second");

    // Longest legal frame
    f = good_frame(1522);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "1522 bytes");

    // Bad FCS
    f = good_frame(64);
    f[20] ^= 8'h10;
    phy_frame(f);
    rx_expect(f, RSN_FCS, M_EXACT, "bad FCS");

    // Runts
    f = good_frame(63);
    phy_frame(f);
    rx_expect(f, RSN_RUNT, M_EXACT, "63 bytes");
    f = good_frame(20);
    phy_frame(f);
    rx_expect(f, RSN_RUNT, M_EXACT, "20 bytes");

    // Odd nibble count: a good 64-byte frame and one more nibble
    f = good_frame(64);
    nq_frame(f);
    nq_nibble(4'h3);
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RUNT, M_EXACT, "odd nibble count");

    // rx_er: in a good frame, with a bad FCS, in a runt, and on a trailing odd nibble
    f = good_frame(100);
    nq_frame(f);
    nq_er[16+2*50] = 1'b1;
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "rx_er in frame");
    f = good_frame(100);
    f[3] ^= 8'h01;
    nq_frame(f);
    nq_er[16+2*70+1] = 1'b1;
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "rx_er and bad FCS");
    f = good_frame(30);
    nq_frame(f);
    nq_er[16+5] = 1'b1;
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "rx_er in a runt");
    f = good_frame(70);
    nq_frame(f);
    nq_nibble(4'h7, 1'b1);
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "rx_er on a trailing nibble");

    // Oversize: 1,522 bytes pass and the frame ends with its burst, whose whole length
    // decides the reason, so rx_er past the limit still gives RX_ERROR
    f = good_frame(1530);
    fork
      phy_frame(f);
      rx_expect(f, RSN_OVERSIZE, M_FIRST, "1530 bytes", 1522, 1'b1);
    join
    f = good_frame(1530);
    nq_frame(f);
    nq_er[16+2*1524] = 1'b1;
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_ERROR, M_FIRST, "1530 bytes, rx_er after the limit", 1522);
    f = good_frame(1530);
    nq_frame(f);
    nq_er[16+2*1000] = 1'b1;
    phy_send();
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_ERROR, M_FIRST, "1530 bytes with rx_er", 1522);
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after oversize");

    // SFD and no byte, SFD and one nibble: counted by the port itself as runts
    nq_clear();
    nq_preamble(15);
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_DROP_BASE + RSN_RUNT);
    nq_clear();
    nq_preamble(15);
    nq_nibble(4'hA);
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_DROP_BASE + RSN_RUNT);
    nq_clear();
    nq_preamble(15);
    nq_nibble(4'hA, 1'b1);
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_DROP_BASE + RSN_RX_ERROR);
    rx_expect_none("SFD without bytes");
    mib_count_check(MIB_DROP_BASE + RSN_RUNT, "SFD without a whole byte");
    mib_count_check(MIB_DROP_BASE + RSN_RX_ERROR, "SFD and an errored nibble");

    // rx_er on a preamble nibble or on either nibble of the SFD: the frame is passed and ends
    // with RX_ERROR, and an SFD without bytes is counted by the port
    foreach (pre_er_at[i]) begin
      f = good_frame(64 + 10 * i);
      nq_frame(f);
      nq_er[pre_er_at[i]] = 1'b1;
      phy_send();
      phy_idle(IPG_NIBBLES);
      rx_expect(f, RSN_RX_ERROR, M_EXACT, $sformatf("rx_er on preamble nibble %0d", pre_er_at[i]));
    end
    nq_clear();
    nq_preamble(15);
    nq_er[15] = 1'b1;
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_DROP_BASE + RSN_RX_ERROR);
    rx_expect_none("SFD with rx_er and no bytes");
    mib_count_check(MIB_DROP_BASE + RSN_RX_ERROR, "SFD with rx_er and no bytes");

    // Preamble variants that open a frame
    foreach (fives[i]) begin
      f = good_frame(64);
      nq_clear();
      nq_preamble(fives[i]);
      nq_bytes(f);
      phy_send();
      phy_idle(IPG_NIBBLES);
      rx_expect(f, RSN_OK, M_EXACT, $sformatf("preamble of %0d fives", fives[i]));
    end

    // Bursts that are ignored: short preamble, garbage, SMD-S0, no SFD, rx_er in a preamble
    // without SFD, false carrier
    f = good_frame(64);
    nq_clear();
    nq_preamble(2);
    nq_bytes(f);
    phy_send();
    phy_idle(IPG_NIBBLES);
    nq_clear();
    for (int i = 0; i < 4; i++) nq_nibble(4'h5);
    nq_nibble(4'hA);
    nq_preamble(10);
    nq_bytes(f);
    phy_send();
    phy_idle(IPG_NIBBLES);
    nq_clear();
    for (int i = 0; i < 14; i++) nq_nibble(4'h5);
    nq_nibble(4'h6);
    nq_nibble(4'hE);
    nq_bytes(f);
    phy_send();
    phy_idle(IPG_NIBBLES);
    nq_clear();
    for (int i = 0; i < 12; i++) nq_nibble(4'h5);
    phy_send();
    phy_idle(IPG_NIBBLES);
    nq_clear();
    for (int i = 0; i < 12; i++) nq_nibble(4'h5, (i == 6));
    phy_send();
    phy_idle(IPG_NIBBLES);
    repeat (6) phy_drive(4'hE, 1'b0, 1'b1);
    phy_idle(IPG_NIBBLES);
    rx_expect_none("ignored bursts");
    mib_count_check(MIB_DROP_BASE + RSN_RX_ERROR, "ignored bursts");
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after ignored bursts");

    // Receive disabled: every frame counted by the port as disabled whatever it holds, false
    // carriers still ignored, nothing passed
    cfg_rx_enable = 1'b0;
    f = good_frame(64);
    phy_frame(f);
    mib_expect(MIB_RX_DISABLED);
    phy_frame(good_frame(20));
    mib_expect(MIB_RX_DISABLED);
    f = good_frame(80);
    f[7] ^= 8'h04;
    phy_frame(f);
    mib_expect(MIB_RX_DISABLED);
    f = good_frame(1530);
    nq_frame(f);
    nq_er[PRE_NIBBLES+30] = 1'b1;
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_RX_DISABLED);
    nq_clear();
    nq_preamble(15);
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_RX_DISABLED);
    nq_clear();
    nq_preamble(15);
    nq_nibble(4'h1, 1'b1);
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_RX_DISABLED);
    nq_clear();
    nq_preamble(15);
    nq_er[4] = 1'b1;
    nq_bytes(good_frame(64));
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_RX_DISABLED);
    rx_expect_none("receive disabled");
    mib_count_check(MIB_RX_DISABLED, "receive disabled");

    // The decision is taken at the SFD: enabling in mid-frame does not pick the frame up, and
    // disabling in mid-frame does not cut it
    f = good_frame(100);
    fork
      phy_frame(f);
      begin
        repeat (PRE_NIBBLES + 60) @(negedge mii_rx_clk);
        cfg_rx_enable = 1'b1;
      end
    join
    mib_expect(MIB_RX_DISABLED);
    rx_expect_none("enabled in mid-frame");
    mib_count_check(MIB_RX_DISABLED, "enabled in mid-frame");
    f = good_frame(100);
    fork
      phy_frame(f);
      begin
        repeat (PRE_NIBBLES + 60) @(negedge mii_rx_clk);
        cfg_rx_enable = 1'b0;
      end
    join
    rx_expect(f, RSN_OK, M_EXACT, "disabled in mid-frame");
    cfg_rx_enable = 1'b1;
    mib_count_check(MIB_RX_DISABLED, "disabled in mid-frame");
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "receive enabled again");

    // A re-enable while receive is not cut off is ignored and not counted
    pulse_rx_reenable();
    core_cycles(2);
    if (sts_rx_cut) fail("sts_rx_cut set by a re-enable");
    mib_count_check(MIB_RX_REENABLE, "re-enable while not cut off");
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after an ignored re-enable");

    // Jabber guard at 100 bytes per burst
    cfg_jabber_limit = 16'd100;
    f = good_frame(200);
    phy_frame(f);
    rx_expect(f, RSN_JABBER, M_PREFIX, "jabber");
    mib_expect(MIB_RX_CUTOFF);
    if (!sts_rx_cut) fail("sts_rx_cut not set by jabber");

    // while cut off: counted as disabled, and a second long burst does not cut again
    f = good_frame(64);
    phy_frame(f);
    mib_expect(MIB_DROP_BASE + RSN_RX_DISABLED);
    f = good_frame(150);
    phy_frame(f);
    mib_expect(MIB_DROP_BASE + RSN_RX_DISABLED);
    nq_clear();
    nq_preamble(15);
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_DROP_BASE + RSN_RX_DISABLED);
    repeat (6) phy_drive(4'hE, 1'b0, 1'b1);
    phy_idle(IPG_NIBBLES);
    rx_expect_none("cut off");
    mib_count_check(MIB_RX_DISABLED, "cut off");
    mib_count_check(MIB_RX_CUTOFF, "one cut-off for two long bursts");

    // re-enable in the preamble of a burst: that burst is still refused
    f = good_frame(64);
    nq_clear();
    nq_preamble(40);
    nq_bytes(f);
    fork
      phy_send();
      begin
        repeat (8) @(negedge mii_rx_clk);
        pulse_rx_reenable();
        core_cycles(2);
        if (sts_rx_cut) fail("sts_rx_cut still set after re-enable");
        repeat (20) @(negedge mii_rx_clk);
        pulse_rx_reenable();
      end
    join
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_RX_REENABLE);
    mib_expect(MIB_DROP_BASE + RSN_RX_DISABLED);
    rx_expect_none("re-enable during a burst");
    mib_count_check(MIB_RX_REENABLE, "second re-enable while waiting for rx_dv to fall");
    f = good_frame(90);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after re-enable");

    // Jabber cut-off before the SFD: 60 preamble bytes at a limit of 40. The burst counts as
    // JABBER and the rest of it is ignored.
    cfg_jabber_limit = 16'd40;
    f = good_frame(64);
    nq_clear();
    nq_preamble(121);
    nq_bytes(f);
    phy_send();
    phy_idle(IPG_NIBBLES);
    mib_expect(MIB_RX_CUTOFF);
    mib_expect(MIB_DROP_BASE + RSN_JABBER);
    rx_expect_none("jabber before the SFD");
    if (!sts_rx_cut) fail("sts_rx_cut not set by jabber before the SFD");
    mib_count_check(MIB_DROP_BASE + RSN_JABBER, "jabber before the SFD");
    pulse_rx_reenable();
    mib_expect(MIB_RX_REENABLE);

    // Jabber cut-off after byte 1,522 outranks OVERSIZE
    cfg_jabber_limit = 16'd1600;
    f = good_frame(2000);
    phy_frame(f);
    rx_expect(f, RSN_JABBER, M_FIRST, "jabber after byte 1522", 1522);
    mib_expect(MIB_RX_CUTOFF);
    mib_count_check(MIB_RX_CUTOFF, "jabber after byte 1522");
    pulse_rx_reenable();
    mib_expect(MIB_RX_REENABLE);
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after jabber past byte 1522");
    cfg_jabber_limit = 16'h07D0;

    // Receive timeout: the PHY stops its clock in mid-frame, then finishes the burst
    f = good_frame(100);
    nq_frame(f);
    fork
      phy_send();
      begin
        repeat (16 + 60) @(negedge mii_rx_clk);
        rx_clk_run = 1'b0;
        #(20000);
        if (rx_got.size() != 1) fail("no timeout while the clock is stopped");
        rx_clk_run = 1'b1;
      end
    join
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_TIMEOUT, M_PREFIX, "receive timeout");
    rx_expect_none("rest of a timed-out burst");
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after timeout");

    // Receive timeout before the SFD: the clock stops after a few preamble nibbles. The burst
    // counts as RX_TIMEOUT, or as RX_DISABLED while receive is off, and the rest of it is
    // ignored.
    foreach (stop_after[i]) begin
      f = good_frame(64);
      nq_frame(f);
      cfg_rx_enable = (i != 2);
      fork
        phy_send();
        begin
          repeat (stop_after[i]) @(negedge mii_rx_clk);
          rx_clk_run = 1'b0;
          #(20000);
          rx_clk_run = 1'b1;
        end
      join
      phy_idle(IPG_NIBBLES);
      mib_expect(cfg_rx_enable ? MIB_DROP_BASE + RSN_RX_TIMEOUT : MIB_RX_DISABLED);
      rx_expect_none($sformatf("timeout after %0d preamble nibbles", stop_after[i]));
      cfg_rx_enable = 1'b1;
      mib_count_check(MIB_DROP_BASE + RSN_RX_TIMEOUT,
                      $sformatf("timeout after %0d preamble nibbles", stop_after[i]));
      mib_count_check(MIB_RX_DISABLED,
                      $sformatf("timeout after %0d preamble nibbles", stop_after[i]));
    end

    // Receive timeout after byte 1,522 outranks OVERSIZE
    f = good_frame(1600);
    nq_frame(f);
    fork
      phy_send();
      begin
        repeat (PRE_NIBBLES + 2 * 1550) @(negedge mii_rx_clk);
        rx_clk_run = 1'b0;
        #(20000);
        rx_clk_run = 1'b1;
      end
    join
    phy_idle(IPG_NIBBLES);
    rx_expect(f, RSN_RX_TIMEOUT, M_FIRST, "timeout after byte 1522", 1522);
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after timeout past byte 1522");

    // Receive reset in mid-frame, released while the burst still runs
    f = good_frame(200);
    nq_frame(f);
    saw_in_reset = 1'b0;
    fork
      phy_send();
      begin
        repeat (16 + 100) @(negedge mii_rx_clk);
        rst_rx_n = 1'b0;
        #(3000);
        saw_in_reset = sts_rx_in_reset;
        rst_rx_n = 1'b1;
      end
    join
    phy_idle(IPG_NIBBLES);
    if (!saw_in_reset) fail("sts_rx_in_reset not set during receive reset");
    rx_expect(f, RSN_RX_RESET, M_PREFIX, "receive reset");
    rx_expect_none("rest of the burst after receive reset");
    if (sts_rx_in_reset) fail("sts_rx_in_reset stays set");
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after receive reset");

    rx_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------
  // Choice point monitor

  realtime tx_wire_end = 0.0;

  always @(negedge mii_tx_en) tx_wire_end = $realtime;

  // The port stays closed while the intake holds part of a frame. The status is registered,
  // so it may lag a taken beat by two core cycles.
  bit tx_held = 1'b0;
  int tx_held_cycles = 0;

  always @(posedge clk_core) begin
    if (init_done && !sts_port_down && tx_held && tx_held_cycles >= 2 && sts_tx_open)
      fail("port open while the intake holds a frame");
    if (tx_valid && tx_ready && tx_first) begin
      tx_held        <= !tx_last;
      tx_held_cycles <= 0;
    end else if (tx_valid && tx_ready && tx_last) begin
      tx_held <= 1'b0;
    end else begin
      tx_held_cycles <= tx_held_cycles + 1;
    end
  end

  task automatic wait_open(output realtime opened);
    do @(posedge clk_core); while (!sts_tx_open);
    opened = $realtime;
  endtask

  // A reader model waits for the port to open and then hands over its next frame. Each frame
  // must leave exactly 12 bytes after the one before, and the port must not have opened more
  // than 2 us before the end of that gap.
  task automatic tx_choice_sequence();
    localparam int N = 5;
    int sizes[N] = '{64, 200, 1, 100, 64};
    bit fcs_gen[N];
    bytes_t q[N];
    realtime opened[N];
    realtime gap_end[N];
    realtime lead_max = 0.0;

    foreach (q[i]) begin
      fcs_gen[i] = (sizes[i] < 60) || (i == 3);
      q[i] = fcs_gen[i] ? random_bytes(sizes[i]) : good_frame(sizes[i]);
    end
    while (mii_tx_en || tx_got.size() != 0) @(negedge mii_tx_clk);
    fork
      foreach (q[i]) begin
        wait_open(opened[i]);
        core_cycles(READER_START_CYCLES);
        tx_drive(q[i], fcs_gen[i]);
        core_cycles(2);
      end
      foreach (q[i]) begin
        bytes_t w = wire_frame(q[i], fcs_gen[i]);
        tx_expect(w, T_EXACT, $sformatf("choice point %0d", i), (i == 0) ? -1 : IPG_NIBBLES);
        gap_end[i] = tx_wire_end + IPG_NIBBLES * 2.0 * TX_HALF;
        mib_expect(MIB_TX_FRAMES, w.size());
      end
    join

    for (int i = 1; i < N; i++) begin
      realtime lead = gap_end[i-1] - opened[i];
      if (lead > lead_max) lead_max = lead;
      if (lead > CHOICE_LEAD_NS)
        fail($sformatf("choice point %0d: open %0.1f ns before the end of the gap", i, lead));
    end
    $display("choice point: open at most %0.1f ns before the end of the gap", lead_max);

    // open again by the end of the last gap
    while ($realtime < gap_end[N-1]) @(posedge clk_core);
    @(posedge clk_core);
    if (!sts_tx_open) fail("port not open at the end of the gap");
  endtask

  // ---------------------------------------------------------------------------------------
  // Transmit sequence

  bit tx_done = 1'b0;

  task automatic tx_send(bytes_t f, bit fcs_gen, string what, int exact_idle = -1);
    bytes_t w = wire_frame(f, fcs_gen);
    tx_drive(f, fcs_gen);
    tx_expect(w, T_EXACT, what, exact_idle);
    mib_expect(MIB_TX_FRAMES, w.size());
  endtask

  // the transmit FIFO shows in reset while a watchdog flush runs
  bit tx_in_reset_seen = 1'b0;

  always @(posedge clk_core) if (sts_tx_in_reset) tx_in_reset_seen <= 1'b1;

  task automatic tx_reset_after_burst(int clocks);
    while (!mii_tx_en) @(negedge mii_tx_clk);
    while (mii_tx_en) @(negedge mii_tx_clk);
    repeat (clocks) @(negedge mii_tx_clk);
    rst_tx_n = 1'b0;
    #(5000);
    rst_tx_n = 1'b1;
  endtask

  task automatic tx_sequence(bytes_t first);
    int sent_before;
    bytes_t f;
    bytes_t w;
    bytes_t q[4];
    bytes_t follow;
    realtime released;
    bit saw;

    // the frame offered in the first cycle after reset leaves after the walk
    tx_expect(wire_frame(first, 1'b1), T_EXACT, "frame offered at reset");
    mib_expect(MIB_TX_FRAMES, 64);
    if (tx_taken_before_init) fail("transmit beat taken before the walk ended");

    // FCS present, FCS generated, padding
    tx_send(good_frame(64), 1'b0, "64 bytes with FCS");
    tx_send(good_frame(1522), 1'b0, "1522 bytes with FCS");
    tx_send(random_bytes(60), 1'b1, "60 bytes, FCS generated");
    tx_send(random_bytes(20), 1'b1, "20 bytes, padded");
    tx_send(random_bytes(1), 1'b1, "1 byte, padded");
    tx_send(random_bytes(100), 1'b1, "100 bytes, FCS generated");

    // Back to back: the gap is exactly 12 bytes
    foreach (q[i]) q[i] = random_bytes(60 + 7 * i);
    fork
      foreach (q[i]) tx_drive(q[i], 1'b1);
      foreach (q[i]) begin
        w = wire_frame(q[i], 1'b1);
        tx_expect(w, T_EXACT, $sformatf("back to back %0d", i), (i == 0) ? -1 : IPG_NIBBLES);
        mib_expect(MIB_TX_FRAMES, w.size());
      end
    join

    tx_choice_sequence();

    // Underrun: the stream stalls after byte 40; the rest of the frame is taken and dropped
    f = good_frame(100);
    fork
      tx_drive(f, 1'b0, 40, 30000.0);
      tx_expect(f, T_ERROR, "underrun");
    join
    mib_expect(MIB_TX_UNDERRUN);
    if (sts_port_down) fail("port down after underrun");
    tx_send(good_frame(80), 1'b0, "after underrun");

    // Underrun, then transmit disabled while the rest of that frame is still to come: the
    // frame stays an underrun, and the next one is sent whole
    f = good_frame(100);
    fork
      tx_drive(f, 1'b0, 40, 30000.0);
      tx_expect(f, T_ERROR, "underrun before disable");
      begin
        @(posedge mii_tx_er);
        #(2000);
        cfg_tx_enable = 1'b0;
      end
    join
    mib_expect(MIB_TX_UNDERRUN);
    cfg_tx_enable = 1'b1;
    core_cycles(2);
    tx_send(good_frame(70), 1'b0, "after underrun and disable");
    mib_count_check(MIB_PORT_DOWN, "underrun and disable");
    mib_count_check(MIB_TX_UNDERRUN, "underrun and disable");

    // Transmit disabled: port down, frames taken, dropped and counted
    cfg_tx_enable = 1'b0;
    core_cycles(2);
    if (!sts_port_down) fail("port not down with transmit disabled");
    tx_drive(good_frame(64), 1'b0);
    mib_expect(MIB_PORT_DOWN);
    tx_drive(random_bytes(30), 1'b1);
    mib_expect(MIB_PORT_DOWN);

    // a re-enable does not bring a disabled port up, and is not counted
    pulse_tx_reenable();
    core_cycles(2);
    if (!sts_port_down || sts_tx_cut) fail("re-enable changed a disabled port");
    #(30000);
    tx_expect_none("transmit disabled");
    mib_count_check(MIB_PORT_DOWN, "transmit disabled");
    mib_count_check(MIB_TX_REENABLE, "re-enable while disabled");

    // enabled while a frame is being dropped: the rest of it is dropped too
    fork
      tx_drive(good_frame(90), 1'b0, 30, 2000.0);
      begin
        #(1000);
        cfg_tx_enable = 1'b1;
      end
    join
    mib_expect(MIB_PORT_DOWN);
    core_cycles(2);
    if (sts_port_down) fail("port still down after enable");
    tx_send(good_frame(64), 1'b0, "transmit enabled again");
    tx_expect_none("rest of a frame dropped while disabled");
    mib_count_check(MIB_PORT_DOWN, "enabled in mid-frame");

    // disabled in mid-frame: the copy is abandoned and counted once, not as sent
    f = good_frame(200);
    fork
      tx_drive(f, 1'b0);
      begin
        while (!mii_tx_en) @(negedge mii_tx_clk);
        repeat (150) @(negedge mii_tx_clk);
        cfg_tx_enable = 1'b0;
      end
    join
    tx_expect(f, T_CUT, "disabled in mid-frame");
    mib_expect(MIB_PORT_DOWN);
    cfg_tx_enable = 1'b1;
    core_cycles(2);
    tx_send(good_frame(64), 1'b0, "after disable in mid-frame");
    mib_count_check(MIB_PORT_DOWN, "disabled in mid-frame");
    mib_count_check(MIB_TX_FRAMES, "disabled in mid-frame");

    // Watchdog, byte limit: 100 bytes per transmission, preamble and SFD included. The cut
    // comes with the byte that runs past the limit.
    cfg_tx_max_bytes = 16'd100;
    f = good_frame(150);
    tx_in_reset_seen = 1'b0;
    fork
      tx_drive(f, 1'b0);
      tx_expect(f, T_ERROR, "byte limit");
    join
    if (tx_first_er < 2 * 100 || tx_first_er > 2 * 102)
      fail($sformatf("byte limit: tx_er at nibble %0d, expected 200 to 204", tx_first_er));
    mib_expect(MIB_TX_CUTOFF);
    mib_expect(MIB_PORT_DOWN);
    core_cycles(2);
    if (!sts_tx_cut || !sts_port_down) fail("byte limit did not cut transmit off");
    for (int i = 0; i < 20000 && !tx_in_reset_seen; i++) core_cycles(1);
    if (!tx_in_reset_seen) fail("transmit not shown in reset during the flush");
    tx_drive(good_frame(64), 1'b0);
    mib_expect(MIB_PORT_DOWN);
    #(20000);
    tx_expect_none("cut off by byte limit");
    mib_count_check(MIB_PORT_DOWN, "byte limit");
    cfg_tx_max_bytes = 16'h0640;
    pulse_tx_reenable();
    mib_expect(MIB_TX_REENABLE);
    core_cycles(2);
    if (sts_tx_cut) fail("sts_tx_cut still set after re-enable");
    while (sts_port_down) core_cycles(1);
    tx_send(good_frame(64), 1'b0, "after byte limit re-enable");

    // Watchdog, stall: the PHY stops its clock in mid-frame; nothing of that frame is sent
    // after the clock comes back
    f = good_frame(200);
    fork
      tx_drive(f, 1'b0);
      begin
        while (!mii_tx_en) @(negedge mii_tx_clk);
        repeat (120) @(negedge mii_tx_clk);
        tx_clk_run = 1'b0;
        #(20000);
        if (!sts_tx_cut || !sts_port_down) fail("stall did not cut transmit off");
        if (mii_tx_en) fail("tx_en still high after a stall cut-off");
        tx_quiet   = 1'b1;
        tx_clk_run = 1'b1;
      end
    join
    mib_expect(MIB_TX_CUTOFF);
    mib_expect(MIB_PORT_DOWN);
    tx_drive(good_frame(64), 1'b0);
    mib_expect(MIB_PORT_DOWN);
    #(40000);
    tx_expect(f, T_TRUNC, "stalled frame");
    tx_expect_none("after the stall");
    mib_count_check(MIB_PORT_DOWN, "stall");
    mib_count_check(MIB_TX_CUTOFF, "stall");
    tx_quiet = 1'b0;
    pulse_tx_reenable();
    mib_expect(MIB_TX_REENABLE);
    while (sts_port_down) core_cycles(1);
    tx_send(good_frame(64), 1'b0, "after stall re-enable");

    // A re-enable while not cut off is ignored and not counted
    pulse_tx_reenable();
    core_cycles(2);
    if (sts_tx_cut || sts_port_down) fail("re-enable while up changed the port");
    mib_count_check(MIB_TX_REENABLE, "re-enable while not cut off");
    tx_send(good_frame(64), 1'b0, "after an ignored re-enable");

    // Re-enabled at the byte-limit cut, while the drain and flush still run. The port reads
    // up at once, the rest of the cut frame is still dropped, and a frame offered then waits
    // at the intake for the flush and goes out whole.
    cfg_tx_max_bytes = 16'd71;
    f = good_frame(100);
    follow = good_frame(64);
    tx_drive_done = 1'b0;
    fork
      begin
        tx_drive(f, 1'b0);
        tx_drive_done = 1'b1;
      end
      tx_expect(f, T_ERROR, "byte limit, re-enabled in the flush");
      begin
        while (!sts_tx_cut) @(posedge clk_core);
        cfg_tx_max_bytes = 16'h0640;
        pulse_tx_reenable();
        if (!dut.tx_wd_busy) fail("re-enable in the flush: the flush had ended");
        core_cycles(2);
        if (sts_port_down || sts_tx_cut) fail("re-enable in the flush: port still down");
        wait (tx_drive_done);
        if (!dut.tx_wd_busy) fail("re-enable in the flush: the flush ended before the offer");
        tx_drive(follow, 1'b0);
      end
    join
    mib_expect(MIB_TX_CUTOFF);
    mib_expect(MIB_PORT_DOWN);
    mib_expect(MIB_TX_REENABLE);
    tx_expect(follow, T_EXACT, "frame offered in the flush after a re-enable");
    mib_expect(MIB_TX_FRAMES, follow.size());
    mib_count_check(MIB_PORT_DOWN, "re-enable in the flush");
    mib_count_check(MIB_TX_FRAMES, "re-enable in the flush");

    // Re-enabled while a stall flush waits for a stopped transmit clock. The port reads up for
    // the recover window of 10,240 core cycles and then down until the clock is back, so a
    // frame offered in the window is dropped as PORT_DOWN.
    f = good_frame(200);
    fork
      tx_drive(f, 1'b0);
      begin
        while (!mii_tx_en) @(negedge mii_tx_clk);
        repeat (120) @(negedge mii_tx_clk);
        tx_clk_run = 1'b0;
      end
    join
    for (int i = 0; i < 20000 && !sts_tx_cut; i++) core_cycles(1);
    if (!sts_tx_cut) fail("stopped clock: stall did not cut transmit off");
    core_cycles(4);
    if (mii_tx_en) fail("stopped clock: tx_en still high after the stall cut-off");
    tx_quiet = 1'b1;
    mib_expect(MIB_TX_CUTOFF);
    mib_expect(MIB_PORT_DOWN);
    core_cycles(100);
    pulse_tx_reenable();
    mib_expect(MIB_TX_REENABLE);
    released = $realtime;
    core_cycles(2);
    if (sts_port_down) fail("stopped clock: port not up after a re-enable in the flush");
    follow = good_frame(64);
    tx_drive_done = 1'b0;
    fork
      begin
        tx_drive(follow, 1'b0);
        tx_drive_done = 1'b1;
      end
    join_none
    for (int i = 0; i < 20000 && !sts_port_down; i++) @(posedge clk_core);
    if (!sts_port_down) fail("stopped clock: port still up 50 us after a re-enable in the flush");
    $display("re-enable in a stalled flush: port up for %0.1f ns", $realtime - released);
    if ($realtime - released < 25000.0 || $realtime - released > 26000.0)
      fail("stopped clock: recover window after a re-enable not 10,240 core cycles");
    mib_expect(MIB_PORT_DOWN);
    wait (tx_drive_done);
    mib_count_check(MIB_PORT_DOWN, "frame offered after a re-enable with the clock stopped");
    tx_clk_run = 1'b1;
    for (int i = 0; i < 8000 && sts_port_down; i++) @(posedge clk_core);
    if (sts_port_down) fail("stopped clock: port still down after the clock came back");
    #(20000);
    tx_quiet = 1'b0;
    tx_expect(f, T_TRUNC, "frame stalled before a re-enable");
    tx_expect_none("after a re-enable with the clock stopped");
    tx_send(good_frame(64), 1'b0, "after a re-enable with the clock stopped");
    mib_count_check(MIB_PORT_DOWN, "re-enable with the clock stopped");
    mib_count_check(MIB_TX_FRAMES, "re-enable with the clock stopped");

    // Transmit reset in mid-frame
    f   = good_frame(300);
    saw = 1'b0;
    fork
      tx_drive(f, 1'b0);
      begin
        while (!mii_tx_en) @(negedge mii_tx_clk);
        repeat (200) @(negedge mii_tx_clk);
        rst_tx_n = 1'b0;
        #(5000);
        saw = sts_tx_in_reset && sts_port_down;
        #(20000);
        rst_tx_n = 1'b1;
      end
    join
    if (!saw) fail("transmit reset did not take the port down");
    tx_expect(f, T_TRUNC, "frame cut by transmit reset");
    mib_expect(MIB_PORT_DOWN);
    while (sts_port_down) core_cycles(1);
    tx_send(good_frame(64), 1'b0, "after transmit reset");
    mib_count_check(MIB_PORT_DOWN, "transmit reset");
    mib_count_check(MIB_TX_FRAMES, "transmit reset");

    // Transmit reset in mid-frame, released with the next frame offered at once. That frame
    // is queued after the release, so it must go out whole. The release is synchronous to the
    // line clock, and the offer comes at the next line clock edge.
    f = good_frame(200);
    follow = good_frame(64);
    fork
      tx_drive(f, 1'b0);
      begin
        while (!mii_tx_en) @(negedge mii_tx_clk);
        repeat (75) @(negedge mii_tx_clk);
        rst_tx_n = 1'b0;
      end
    join
    #(20000);
    @(negedge mii_tx_clk);
    rst_tx_n = 1'b1;
    released = $realtime;
    fork
      begin
        @(posedge mii_tx_clk);
        tx_drive(follow, 1'b0);
      end
    join_none
    for (int i = 0; i < 4000 && sts_port_down; i++) @(posedge clk_core);
    $display("transmit reset: port down for %0.1f ns after the release", $realtime - released);
    tx_expect(f, T_TRUNC, "frame cut by transmit reset before an offer");
    mib_expect(MIB_PORT_DOWN);
    tx_expect(follow, T_EXACT, "frame offered at the transmit reset release");
    mib_expect(MIB_TX_FRAMES, follow.size());
    mib_count_check(MIB_PORT_DOWN, "offer at the transmit reset release");
    mib_count_check(MIB_TX_FRAMES, "offer at the transmit reset release");

    // A 2 us transmit reset in mid-frame, with the next frame offered at the release. The
    // reset and the FIFO handshake are shorter than a gap, so the port itself must wait out
    // the rest of the gap after the fall of tx_en.
    f = good_frame(200);
    follow = good_frame(64);
    fork
      tx_drive(f, 1'b0);
      begin
        while (!mii_tx_en) @(negedge mii_tx_clk);
        repeat (75) @(negedge mii_tx_clk);
        rst_tx_n = 1'b0;
        #(2000);
        @(negedge mii_tx_clk);
        rst_tx_n = 1'b1;
      end
    join
    while (sts_port_down) @(posedge clk_core);
    tx_drive(follow, 1'b0);
    tx_expect(f, T_TRUNC, "frame cut by a short transmit reset");
    mib_expect(MIB_PORT_DOWN);
    tx_expect(follow, T_EXACT, "frame after a short transmit reset");
    mib_expect(MIB_TX_FRAMES, follow.size());
    mib_count_check(MIB_PORT_DOWN, "short transmit reset");

    // Transmit reset released while the PHY runs no transmit clock. The port reads up for the
    // recover window of 64 line clocks (10,240 core cycles), then down until the clock is back
    // and the FIFO has left its reset. A frame offered in the window is dropped as PORT_DOWN.
    core_cycles(100);
    @(negedge mii_tx_clk);
    tx_clk_run = 1'b0;
    tx_quiet   = 1'b1;
    rst_tx_n   = 1'b0;
    #(5000);
    rst_tx_n = 1'b1;
    released = $realtime;
    core_cycles(4);
    if (sts_port_down) fail("clock stopped: port not up after the transmit reset release");
    follow = good_frame(64);
    tx_drive_done = 1'b0;
    fork
      begin
        tx_drive(follow, 1'b0);
        tx_drive_done = 1'b1;
      end
    join_none
    for (int i = 0; i < 20000 && !sts_port_down; i++) @(posedge clk_core);
    if (!sts_port_down) fail("clock stopped: port still up 50 us after the transmit reset release");
    $display("clock stopped: port up for %0.1f ns after the release", $realtime - released);
    if ($realtime - released < 25000.0 || $realtime - released > 26000.0)
      fail("clock stopped: recover window not 10,240 core cycles");
    if (!sts_tx_in_reset) fail("clock stopped: not shown in reset after the recover window");
    mib_expect(MIB_PORT_DOWN);
    wait (tx_drive_done);
    tx_drive(good_frame(64), 1'b0);
    mib_expect(MIB_PORT_DOWN);
    mib_count_check(MIB_PORT_DOWN, "frames offered with the transmit clock stopped");
    if (!sts_port_down) fail("clock stopped: port came up without the transmit clock");
    tx_quiet   = 1'b0;
    tx_clk_run = 1'b1;
    for (int i = 0; i < 4000 && sts_port_down; i++) @(posedge clk_core);
    if (sts_port_down) fail("clock back: port still down");
    tx_expect_none("transmit reset with the clock stopped");
    tx_send(good_frame(64), 1'b0, "after a transmit reset with the clock stopped");
    mib_count_check(MIB_PORT_DOWN, "transmit reset with the clock stopped");
    mib_count_check(MIB_TX_FRAMES, "transmit reset with the clock stopped");

    // Transmit reset in the gap after a frame that went out whole. Well into the gap the
    // frame counts as sent. Right at its end it is counted exactly once, as sent or dropped.
    f = good_frame(100);
    fork
      tx_drive(f, 1'b0);
      tx_reset_after_burst(16);
      tx_expect(f, T_EXACT, "transmit reset late in the gap");
    join
    mib_expect(MIB_TX_FRAMES, f.size());
    while (sts_port_down) core_cycles(1);
    mib_count_check(MIB_TX_FRAMES, "transmit reset late in the gap");
    mib_count_check(MIB_PORT_DOWN, "transmit reset late in the gap");

    f = good_frame(100);
    sent_before = mib_count(MIB_TX_FRAMES) + mib_count(MIB_PORT_DOWN);
    fork
      tx_drive(f, 1'b0);
      tx_reset_after_burst(0);
      tx_expect(f, T_EXACT, "transmit reset at the end of a frame");
    join
    while (sts_port_down) core_cycles(1);
    #(2000);
    if (mib_count(MIB_TX_FRAMES) + mib_count(MIB_PORT_DOWN) != sent_before + 1)
      fail("transmit reset at the end of a frame: not counted exactly once");
    if (mib_count(MIB_TX_FRAMES) > mib_count_expected(MIB_TX_FRAMES))
      mib_expect(MIB_TX_FRAMES, f.size());
    else mib_expect(MIB_PORT_DOWN);
    tx_send(good_frame(64), 1'b0, "after transmit reset in the gap");

    tx_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------
  // Flood of the shortest bursts the receive path takes, two preamble nibbles, a delimiter and
  // a one-nibble gap, so a counter event every 5 nibbles. Runts, bad SMDs and, with receive
  // off, refused start fragments and frames are mixed at random while the MIB takes an event
  // only at the end of its worst wait.

  task automatic rx_flood(int bursts);
    localparam int MIB_MM_SMD_ERROR = 13;
    int runts = 0;
    mm_on = 1'b1;
    cfg_mm_disable_verify = 1'b1;
    cfg_mm_enable = 1'b1;
    mib_slow = 1'b1;
    for (int i = 0; i < bursts; i++) begin
      int kind = $urandom_range(0, 3);
      if ((i % 200) == 0) begin
        phy_idle(4);
        core_cycles(200);
        cfg_rx_enable = ($urandom_range(0, 3) != 0);
      end
      nq_clear();
      nq_nibble(4'h5);
      nq_nibble(4'h5);
      case (kind)
        0: begin
          nq_nibble(4'h0);
          nq_nibble(4'h0);
          mib_expect(MIB_MM_SMD_ERROR);
        end
        1: begin
          // SMD-S0; an empty start fragment is the reassembly unit's to count
          nq_nibble(4'h6);
          nq_nibble(4'hE);
          if (!cfg_rx_enable) mib_expect(MIB_RX_DISABLED);
        end
        default: begin
          nq_nibble(4'h5);
          nq_nibble(4'hD);
          mib_expect(cfg_rx_enable ? MIB_DROP_BASE + RSN_RUNT : MIB_RX_DISABLED);
          runts++;
        end
      endcase
      phy_send();
    end
    phy_idle(IPG_NIBBLES);
    cfg_rx_enable = 1'b1;
    core_cycles(2000);
    mib_slow = 1'b0;
    cfg_mm_enable = 1'b0;
    cfg_mm_disable_verify = 1'b0;
    core_cycles(100);
    mm_on = 1'b0;
    $display("receive flood: %0d bursts, %0d runts", bursts, runts);
  endtask

  // ---------------------------------------------------------------------------------------
  // Merge sublayer on: rx_er in the preamble or on the SMD cuts a start fragment or a
  // continuation as one in its data does

  task automatic rx_merge_errors();
    localparam bit [7:0] SMD_S1 = 8'h4C;
    localparam bit [7:0] SMD_C1 = 8'h52;
    localparam bit [7:0] FRAG_CNT0 = 8'hE6;
    int er_at[4] = '{0, 7, 14, 15};
    bytes_t f;
    mm_on = 1'b1;
    cfg_mm_disable_verify = 1'b1;
    cfg_mm_enable = 1'b1;
    core_cycles(100);

    f = good_frame(80);
    foreach (er_at[i]) begin
      nq_clear();
      repeat (7) nq_byte(8'h55);
      nq_byte(SMD_S1);
      nq_bytes(f);
      nq_er[er_at[i]] = 1'b1;
      phy_send();
      phy_idle(IPG_NIBBLES);
      frag_expect(1'b0, f, RSN_RX_ERROR, $sformatf("SMD-S, rx_er on nibble %0d", er_at[i]));
      nq_clear();
      repeat (6) nq_byte(8'h55);
      nq_byte(SMD_C1);
      nq_byte(FRAG_CNT0);
      nq_bytes(f);
      nq_er[er_at[i]] = 1'b1;
      phy_send();
      phy_idle(IPG_NIBBLES);
      frag_expect(1'b1, f, RSN_RX_ERROR, $sformatf("SMD-C, rx_er on nibble %0d", er_at[i]));
    end
    nq_clear();
    repeat (7) nq_byte(8'h55);
    nq_byte(SMD_S1);
    nq_bytes(f);
    phy_send();
    phy_idle(IPG_NIBBLES);
    frag_expect(1'b0, f, RSN_OK, "SMD-S without rx_er");
    if (frag_got.size() != 0) fail("merge errors: fragments left over");

    cfg_mm_enable = 1'b0;
    cfg_mm_disable_verify = 1'b0;
    core_cycles(100);
    mm_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Main

  initial begin
    bytes_t first;
    crc_init();
    first = random_bytes(50);

    // Line domains leave reset first; the core follows. A transmit frame is offered in the
    // first cycle after core reset, while a receive burst is already on the wire.
    #(1);
    rst_core_n = 1'b0;
    rst_rx_n   = 1'b0;
    rst_tx_n   = 1'b0;
    fork
      begin
        #(300);
        rst_rx_n = 1'b1;
        rst_tx_n = 1'b1;
        #(700);
        @(negedge clk_core);
        rst_core_n = 1'b1;
        core_cycles(INIT_CYCLES / 2);
        if (!sts_rx_in_reset) fail("receive not shown in reset during the walk");
        core_cycles(INIT_CYCLES - INIT_CYCLES / 2);
        init_done = 1'b1;
      end
      begin
        #(500);
        rx_sequence();
      end
      begin
        @(posedge clk_core iff rst_core_n);
        tx_drive(first, 1'b1);
      end
    join_none

    @(posedge init_done);
    tx_sequence(first);
    wait (rx_done);
    rx_merge_errors();
    rx_flood(1500);
    mib_check("all counter events");
    $display("shaper window: %s", u_window.summary());
    if (u_window.n_after_idle == 0 || u_window.n_back_to_back == 0)
      fail("shaper window not checked both after an idle line and back to back");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(30ms);
    fail("timeout");
  end

endmodule
