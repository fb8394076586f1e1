// Trunk port testbench: GMII PHY model, line-rate traffic both ways, the choice point, errors
// and resets
`timescale 1ns / 1ps

module tb_trunk_mac;

  // Reason codes and counters as the interface specification numbers them
  localparam int RSN_OK = 0;
  localparam int RSN_FCS = 1;
  localparam int RSN_RUNT = 2;
  localparam int RSN_OVERSIZE = 3;
  localparam int RSN_RX_ERROR = 4;
  localparam int RSN_RX_RESET = 8;
  localparam int RSN_PORT_DOWN = 20;
  localparam int RSN_RX_DISABLED = 21;

  localparam int MIB_TX_FRAMES = 3;
  localparam int MIB_TX_UNDERRUN = 6;
  localparam int MIB_DROP_BASE = 32;
  localparam int MIB_PORT_DOWN = MIB_DROP_BASE + RSN_PORT_DOWN;
  localparam int MIB_RX_DISABLED = MIB_DROP_BASE + RSN_RX_DISABLED;

  // Line timing: 125 MHz, receive 100 ppm fast, transmit 100 ppm slow
  localparam real CORE_HALF = 1.25;
  localparam real RX_HALF = 4.0 * (1.0 - 100.0e-6);
  localparam real TX_HALF = 4.0 * (1.0 + 100.0e-6);
  localparam int IPG_BYTES = 12;
  localparam int INIT_CYCLES = 4200;

  // Choice point. A port may choose no earlier than 2 us before the end of the previous gap.
  // The reader model hands over its first byte about READER_START_CYCLES after it sees the
  // port open. The scheduler's two registers and a reader's start-up at top level take 29
  // core cycles, and the rest is margin for buffer contention.
  localparam real CHOICE_LEAD_NS = 2000.0;
  localparam int READER_START_CYCLES = 32;

  typedef byte unsigned bytes_t[$];

  // ---------------------------------------------------------------------------------------
  // Clocks and DUT

  logic        clk_core = 1'b0;
  logic        gmii_rx_clk = 1'b0;
  logic        gmii_tx_clk = 1'b0;
  bit          tx_clk_run = 1'b1;

  // resets start high so that their fall resets the random initial state
  logic        rst_core_n = 1'b1;
  logic        init_done = 1'b0;
  logic        rst_rx_n = 1'b1;
  logic        rst_tx_n = 1'b1;

  logic [ 7:0] gmii_rxd = 8'd0;
  logic        gmii_rx_dv = 1'b0;
  logic        gmii_rx_er = 1'b0;
  wire         gmii_gtx_clk;
  wire  [ 7:0] gmii_txd;
  wire         gmii_tx_en;
  wire         gmii_tx_er;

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
    #(1.37);
    forever #(RX_HALF) gmii_rx_clk = ~gmii_rx_clk;
  end

  initial begin
    #(2.71);
    forever begin
      #(TX_HALF);
      if (tx_clk_run) gmii_tx_clk = ~gmii_tx_clk;
    end
  end

  icn_trunk_port #(
      .PORT(12)
  ) dut (
      .clk_core       (clk_core),
      .rst_core_n     (rst_core_n),
      .init_done      (init_done),
      .gmii_rx_clk    (gmii_rx_clk),
      .gmii_rxd       (gmii_rxd),
      .gmii_rx_dv     (gmii_rx_dv),
      .gmii_rx_er     (gmii_rx_er),
      .gmii_tx_clk    (gmii_tx_clk),
      .gmii_gtx_clk   (gmii_gtx_clk),
      .gmii_txd       (gmii_txd),
      .gmii_tx_en     (gmii_tx_en),
      .gmii_tx_er     (gmii_tx_er),
      .rst_rx_n       (rst_rx_n),
      .rst_tx_n       (rst_tx_n),
      .rx_valid       (rx_valid),
      .rx_data        (rx_data),
      .rx_first       (rx_first),
      .rx_end         (rx_end),
      .rx_status      (rx_status),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_data        (tx_data),
      .tx_first       (tx_first),
      .tx_last        (tx_last),
      .tx_fcs_gen     (tx_fcs_gen),
      .tx_pending     (1'b0),
      .ptx_valid      (ptx_valid),
      .ptx_ready      (ptx_ready),
      .ptx_data       (ptx_data),
      .ptx_first      (ptx_first),
      .ptx_last       (ptx_last),
      .ptx_fcs_gen    (ptx_fcs_gen),
      .ptx_len        (ptx_len),
      .frag_sof       (frag_sof),
      .frag_cont      (frag_cont),
      .frag_fcnt      (frag_fcnt),
      .frag_ccnt      (frag_ccnt),
      .frag_valid     (frag_valid),
      .frag_data      (frag_data),
      .frag_end       (frag_end),
      .frag_final     (frag_final),
      .frag_status    (frag_status),
      .cfg_rx_enable  (cfg_rx_enable),
      .cfg_tx_enable  (cfg_tx_enable),
      .cfg_mm_enable  (cfg_mm_enable),
      .cfg_mm_disable_verify(cfg_mm_disable_verify),
      .cfg_mm_add_frag_size(cfg_mm_add_frag_size),
      .cfg_mm_verify_time(cfg_mm_verify_time),
      .cfg_mm_verify_limit(cfg_mm_verify_limit),
      .hold           (hold),
      .tick_1ms       (tick_1ms),
      .sts_rx_in_reset(sts_rx_in_reset),
      .sts_tx_in_reset(sts_tx_in_reset),
      .sts_port_down  (sts_port_down),
      .sts_tx_open    (sts_tx_open),
      .sts_ptx_open   (sts_ptx_open),
      .sts_tx_active  (sts_tx_active),
      .sts_tx_pre     (sts_tx_pre),
      .sts_mm_status  (sts_mm_status),
      .sts_mm_active  (sts_mm_active),
      .sts_mm_verifying(sts_mm_verifying),
      .sts_mm_hold    (sts_mm_hold),
      .ev_verify_fail (ev_verify_fail),
      .mib_valid      (mib_valid),
      .mib_ready      (mib_ready),
      .mib_counter    (mib_counter),
      .mib_octets     (mib_octets)
  );

  // ---------------------------------------------------------------------------------------
  // Failure reporting

  int errors = 0;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (at %0t)", msg, $time);
    errors++;
    $fatal(1, msg);
  endfunction

  // gtx_clk is the transmit clock passed through
  always @(gmii_tx_clk or gmii_gtx_clk) begin
    #(0.01);
    if (gmii_gtx_clk !== gmii_tx_clk) fail("gmii_gtx_clk differs from gmii_tx_clk");
  end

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
      .W      (8),
      .LINE_NS(2.0 * TX_HALF),
      .NAME   ("trunk")
  ) u_window (
      .clk_core   (clk_core),
      .enable     (rst_core_n && init_done),
      .tx_clk     (gmii_tx_clk),
      .tx_en      (gmii_tx_en),
      .tx_er      (gmii_tx_er),
      .txd        (gmii_txd),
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
  // GMII PHY receive model: bytes change on the falling edge

  bit [7:0] bq_data[$];
  bit       bq_er  [$];

  function automatic void bq_clear();
    bq_data = {};
    bq_er   = {};
  endfunction

  function automatic void bq_byte(bit [7:0] d, bit er = 1'b0);
    bq_data.push_back(d);
    bq_er.push_back(er);
  endfunction

  // count preamble bytes, then the SFD
  function automatic void bq_preamble(int count);
    for (int i = 0; i < count; i++) bq_byte(8'h55);
    bq_byte(8'hD5);
  endfunction

  function automatic void bq_bytes(bytes_t b);
    foreach (b[i]) bq_byte(b[i]);
  endfunction

  function automatic void bq_frame(bytes_t b);
    bq_clear();
    bq_preamble(7);
    bq_bytes(b);
  endfunction

  task automatic phy_drive(bit [7:0] d, bit dv, bit er);
    @(negedge gmii_rx_clk);
    gmii_rxd   <= d;
    gmii_rx_dv <= dv;
    gmii_rx_er <= er;
  endtask

  task automatic phy_send();
    foreach (bq_data[i]) phy_drive(bq_data[i], 1'b1, bq_er[i]);
    phy_drive(8'h00, 1'b0, 1'b0);
  endtask

  task automatic phy_idle(int clocks);
    repeat (clocks) phy_drive(8'h00, 1'b0, 1'b0);
  endtask

  // burst then the minimum gap
  task automatic phy_frame(bytes_t b);
    bq_frame(b);
    phy_send();
    phy_idle(IPG_BYTES - 1);
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive stream monitor

  class rx_rec;
    bytes_t data;
    int     status;
  endclass

  rx_rec  rx_got [$];
  bytes_t rx_cur;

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
      #(10);
      waited += 10;
      if (waited > 100000) fail($sformatf("%s: no receive frame", what));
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
    if (after_burst && gmii_rx_dv) fail($sformatf("%s: ended before the burst", what));
  endtask

  task automatic rx_expect_none(string what);
    #(500);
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
      #(10);
      waited += 10;
      if (waited > 100000) fail($sformatf("%s: no fragment", what));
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

  // Counters that only one of the two sequences produces can be checked as it runs
  task automatic mib_count_check(int counter, string what);
    int got_n;
    int exp_n;
    #(1000);
    got_n = mib_count(counter);
    exp_n = mib_count_expected(counter);
    if (got_n != exp_n)
      fail($sformatf("%s: %0d events of counter %0d, expected %0d", what, got_n, counter, exp_n));
  endtask

  task automatic mib_check(string what);
    bit [21:0] got[$];
    bit [21:0] exp[$] = mib_exp;
    #(500);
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
    bit [7:0] data        [$];
    bit       er          [$];
    int       idle_before;
  endclass

  tx_burst tx_got         [$];
  tx_burst tx_cur;
  int      tx_idle = 1000;
  bit      tx_in = 1'b0;

  always @(negedge gmii_tx_clk) begin
    if (gmii_tx_en) begin
      if (!tx_in) begin
        tx_cur = new;
        tx_cur.idle_before = tx_idle;
        tx_in = 1'b1;
      end
      tx_cur.data.push_back(gmii_txd);
      tx_cur.er.push_back(gmii_tx_er);
    end else begin
      if (gmii_tx_er) fail("tx_er without tx_en");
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

  always @(posedge gmii_tx_clk) tx_clocked <= 1'b1;

  always @(gmii_tx_en or rst_tx_n or rst_core_n) begin
    #(0.5);
    if (tx_clocked && gmii_tx_en && (!rst_tx_n || !rst_core_n)) fail("tx_en during reset");
  end

  function automatic void line_bytes(bytes_t b, ref bit [7:0] n[$]);
    n = {};
    for (int i = 0; i < 7; i++) n.push_back(8'h55);
    n.push_back(8'hD5);
    foreach (b[i]) n.push_back(b[i]);
  endfunction

  localparam int T_EXACT = 0;  // whole frame without error
  localparam int T_ERROR = 1;  // a correct prefix, then tx_er to the end
  localparam int T_TRUNC = 2;  // a correct prefix without error
  localparam int T_CUT = 3;  // a correct prefix, with or without tx_er after it

  task automatic tx_expect(bytes_t wire_bytes, int mode, string what, int exact_idle = -1);
    tx_burst b;
    bit [7:0] exp[$];
    int first_er = -1;
    int good;
    int waited = 0;
    while (tx_got.size() == 0) begin
      #(10);
      waited += 10;
      if (waited > 100000) fail($sformatf("%s: no transmit burst", what));
    end
    b = tx_got.pop_front();
    line_bytes(wire_bytes, exp);
    foreach (b.er[i]) if (b.er[i] && first_er < 0) first_er = i;
    case (mode)
      T_EXACT: begin
        if (first_er >= 0) fail($sformatf("%s: tx_er at byte %0d", what, first_er));
        if (b.data.size() != exp.size())
          fail($sformatf("%s: %0d bytes, expected %0d", what, b.data.size(), exp.size()));
        if (b.idle_before < IPG_BYTES) fail($sformatf("%s: gap of %0d bytes", what, b.idle_before));
        if (exact_idle >= 0 && b.idle_before != exact_idle)
          fail($sformatf("%s: gap of %0d bytes, expected %0d", what, b.idle_before, exact_idle));
        foreach (exp[i])
        if (b.data[i] != exp[i])
          fail($sformatf("%s: byte %0d is %02x, expected %02x", what, i, b.data[i], exp[i]));
      end
      T_ERROR: begin
        if (first_er < 1) fail($sformatf("%s: no tx_er after data", what));
        for (int i = first_er; i < b.er.size(); i++)
        if (!b.er[i]) fail($sformatf("%s: tx_er drops at byte %0d", what, i));
        for (int i = 0; i < first_er; i++)
        if (i >= exp.size() || b.data[i] != exp[i])
          fail($sformatf("%s: byte %0d wrong before the error", what, i));
        if (first_er >= exp.size()) fail($sformatf("%s: error after the whole frame", what));
      end
      T_TRUNC: begin
        if (first_er >= 0) fail($sformatf("%s: unexpected tx_er", what));
        if (b.data.size() >= exp.size()) fail($sformatf("%s: burst not truncated", what));
        foreach (b.data[i]) if (b.data[i] != exp[i]) fail($sformatf("%s: byte %0d wrong", what, i));
      end
      default: begin
        good = (first_er >= 0) ? first_er : b.data.size();
        if (good >= exp.size()) fail($sformatf("%s: burst not cut", what));
        for (int i = 0; i < good; i++)
        if (b.data[i] != exp[i]) fail($sformatf("%s: byte %0d wrong", what, i));
        for (int i = good; i < b.er.size(); i++)
        if (!b.er[i]) fail($sformatf("%s: tx_er drops at byte %0d", what, i));
      end
    endcase
  endtask

  task automatic tx_expect_none(string what);
    if (tx_got.size() != 0 || tx_in) fail($sformatf("%s: unexpected transmit burst", what));
  endtask

  task automatic core_cycles(int n);
    repeat (n) @(posedge clk_core);
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive sequence

  bit rx_done = 1'b0;

  task automatic rx_sequence();
    bytes_t f;
    bytes_t burst[$];
    bit saw_in_reset;
    int sizes[8] = '{64, 1522, 65, 64, 100, 1518, 64, 64};
    int er_at[6] = '{100, 1521, 1522, 1523, 1530, 1599};
    int pre_er_at[4] = '{0, 3, 6, 7};

    // A frame on the wire across the end of the walk is lost, uncounted
    f = good_frame(400);
    bq_frame(f);
    fork
      phy_send();
      begin
        repeat (50) @(posedge clk_core);
        init_done = 1'b1;
      end
    join
    phy_idle(IPG_BYTES - 1);
    rx_expect_none("frame across the end of the walk");

    // Line rate, 12-byte gaps
    for (int rep = 0; rep < 3; rep++) begin
      bytes_t frames[8];
      foreach (frames[i]) frames[i] = good_frame(sizes[i]);
      fork
        foreach (frames[i]) phy_frame(frames[i]);
        foreach (frames[i])
        rx_expect(frames[i], RSN_OK, M_EXACT, $sformatf("line rate %0d bytes", sizes[i]));
      join
    end

    // Errors
    f = good_frame(64);
    f[33] ^= 8'h80;
    phy_frame(f);
    rx_expect(f, RSN_FCS, M_EXACT, "bad FCS");
    f = good_frame(63);
    phy_frame(f);
    rx_expect(f, RSN_RUNT, M_EXACT, "63 bytes");
    f = good_frame(100);
    bq_frame(f);
    bq_er[8+60] = 1'b1;
    phy_send();
    phy_idle(IPG_BYTES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "rx_er in frame");
    f = good_frame(40);
    f[0] ^= 8'h01;
    bq_frame(f);
    bq_er[8+39] = 1'b1;
    phy_send();
    phy_idle(IPG_BYTES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "rx_er in a runt with bad FCS");

    // Oversize: 1,522 bytes pass and the frame ends with its burst
    f = good_frame(1540);
    fork
      phy_frame(f);
      rx_expect(f, RSN_OVERSIZE, M_FIRST, "1540 bytes", 1522, 1'b1);
    join
    f = good_frame(3000);
    phy_frame(f);
    rx_expect(f, RSN_OVERSIZE, M_FIRST, "3000 bytes", 1522);
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after oversize");

    // The reason comes from the whole burst: rx_er or a receive reset past byte 1,522
    // outranks OVERSIZE
    foreach (er_at[i]) begin
      f = good_frame(1600);
      bq_frame(f);
      bq_er[8+er_at[i]] = 1'b1;
      phy_send();
      phy_idle(IPG_BYTES);
      rx_expect(f, RSN_RX_ERROR, M_FIRST, $sformatf("1600 bytes, rx_er on byte %0d", er_at[i]),
                1522);
    end
    f = good_frame(1600);
    bq_frame(f);
    fork
      phy_send();
      begin
        repeat (8 + 1540) @(negedge gmii_rx_clk);
        rst_rx_n = 1'b0;
        repeat (70) @(negedge gmii_rx_clk);
        rst_rx_n = 1'b1;
      end
    join
    phy_idle(IPG_BYTES + 16);
    rx_expect(f, RSN_RX_RESET, M_FIRST, "1600 bytes, receive reset past byte 1522", 1522);
    f = good_frame(1600);
    bq_frame(f);
    phy_send();
    repeat (4) @(negedge gmii_rx_clk);
    rst_rx_n = 1'b0;
    #(100);
    rst_rx_n = 1'b1;
    phy_idle(IPG_BYTES + 16);
    rx_expect(f, RSN_OVERSIZE, M_FIRST, "1600 bytes, receive reset after the burst", 1522);
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after oversize and reset");

    // SFD and nothing after it: counted by the port itself as a runt
    bq_clear();
    bq_preamble(7);
    phy_send();
    phy_idle(IPG_BYTES);
    mib_expect(MIB_DROP_BASE + RSN_RUNT);
    rx_expect_none("SFD without bytes");

    // Shortest preamble
    f = good_frame(64);
    bq_clear();
    bq_preamble(1);
    bq_bytes(f);
    phy_send();
    phy_idle(IPG_BYTES);
    rx_expect(f, RSN_OK, M_EXACT, "one preamble byte");

    // rx_er in the preamble or on the SFD: the frame is passed and ends with RX_ERROR, and an
    // SFD without bytes is counted by the port
    foreach (pre_er_at[i]) begin
      f = good_frame(64 + 20 * i);
      bq_frame(f);
      bq_er[pre_er_at[i]] = 1'b1;
      phy_send();
      phy_idle(IPG_BYTES);
      rx_expect(f, RSN_RX_ERROR, M_EXACT, $sformatf("rx_er on preamble byte %0d", pre_er_at[i]));
    end
    f = good_frame(64);
    bq_clear();
    bq_preamble(1);
    bq_er[0] = 1'b1;
    bq_bytes(f);
    phy_send();
    phy_idle(IPG_BYTES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "rx_er on the only preamble byte");
    bq_clear();
    bq_preamble(7);
    bq_er[7] = 1'b1;
    phy_send();
    phy_idle(IPG_BYTES);
    mib_expect(MIB_DROP_BASE + RSN_RX_ERROR);
    rx_expect_none("SFD with rx_er and no bytes");
    mib_count_check(MIB_DROP_BASE + RSN_RX_ERROR, "SFD with rx_er and no bytes");

    // Ignored bursts: no preamble, garbage before the SFD, SMD-S0, no SFD, rx_er in a
    // preamble without SFD, false carrier
    f = good_frame(64);
    bq_clear();
    bq_preamble(0);
    bq_bytes(f);
    phy_send();
    phy_idle(IPG_BYTES);
    bq_clear();
    bq_byte(8'h55);
    bq_byte(8'h12);
    bq_preamble(5);
    bq_bytes(f);
    phy_send();
    phy_idle(IPG_BYTES);
    bq_clear();
    repeat (7) bq_byte(8'h55);
    bq_byte(8'hE6);
    bq_bytes(f);
    phy_send();
    phy_idle(IPG_BYTES);
    bq_clear();
    repeat (9) bq_byte(8'h55);
    phy_send();
    phy_idle(IPG_BYTES);
    bq_clear();
    repeat (7) bq_byte(8'h55);
    bq_er[3] = 1'b1;
    phy_send();
    phy_idle(IPG_BYTES);
    repeat (5) phy_drive(8'h0E, 1'b0, 1'b1);
    phy_idle(IPG_BYTES);
    rx_expect_none("ignored bursts");
    mib_count_check(MIB_DROP_BASE + RSN_RX_ERROR, "ignored bursts");

    // Receive disabled: every frame counted by the port as disabled whatever it holds, false
    // carriers still ignored, nothing passed
    cfg_rx_enable = 1'b0;
    f = good_frame(64);
    phy_frame(f);
    mib_expect(MIB_RX_DISABLED);
    phy_frame(good_frame(30));
    mib_expect(MIB_RX_DISABLED);
    f = good_frame(64);
    f[50] ^= 8'h20;
    phy_frame(f);
    mib_expect(MIB_RX_DISABLED);
    phy_frame(good_frame(2000));
    mib_expect(MIB_RX_DISABLED);
    f = good_frame(100);
    bq_frame(f);
    bq_er[8+20] = 1'b1;
    phy_send();
    phy_idle(IPG_BYTES);
    mib_expect(MIB_RX_DISABLED);
    bq_clear();
    bq_preamble(7);
    phy_send();
    phy_idle(IPG_BYTES);
    mib_expect(MIB_RX_DISABLED);
    bq_clear();
    bq_preamble(7);
    bq_er[2] = 1'b1;
    bq_bytes(good_frame(64));
    phy_send();
    phy_idle(IPG_BYTES);
    mib_expect(MIB_RX_DISABLED);
    rx_expect_none("receive disabled");
    mib_count_check(MIB_RX_DISABLED, "receive disabled");

    // The decision is taken at the SFD: enabling in mid-frame does not pick the frame up, and
    // disabling in mid-frame does not cut it
    f = good_frame(300);
    fork
      phy_frame(f);
      begin
        repeat (8 + 100) @(negedge gmii_rx_clk);
        cfg_rx_enable = 1'b1;
      end
    join
    mib_expect(MIB_RX_DISABLED);
    rx_expect_none("enabled in mid-frame");
    mib_count_check(MIB_RX_DISABLED, "enabled in mid-frame");
    f = good_frame(300);
    fork
      phy_frame(f);
      begin
        repeat (8 + 100) @(negedge gmii_rx_clk);
        cfg_rx_enable = 1'b0;
      end
    join
    rx_expect(f, RSN_OK, M_EXACT, "disabled in mid-frame");
    cfg_rx_enable = 1'b1;
    mib_count_check(MIB_RX_DISABLED, "disabled in mid-frame");
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "receive enabled again");

    // Receive reset in mid-frame, released while the burst still runs
    f = good_frame(1000);
    bq_frame(f);
    saw_in_reset = 1'b0;
    fork
      phy_send();
      begin
        repeat (300) @(negedge gmii_rx_clk);
        rst_rx_n = 1'b0;
        #(200);
        saw_in_reset = sts_rx_in_reset;
        rst_rx_n = 1'b1;
      end
    join
    phy_idle(IPG_BYTES);
    if (!saw_in_reset) fail("sts_rx_in_reset not set during receive reset");
    rx_expect(f, RSN_RX_RESET, M_PREFIX, "receive reset");
    rx_expect_none("rest of the burst after receive reset");
    f = good_frame(64);
    phy_frame(f);
    rx_expect(f, RSN_OK, M_EXACT, "after receive reset");

    rx_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------
  // Choice point monitor

  realtime tx_wire_end = 0.0;

  always @(negedge gmii_tx_en) tx_wire_end = $realtime;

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

  // ---------------------------------------------------------------------------------------
  // Transmit sequence

  bit tx_done = 1'b0;

  task automatic tx_send(bytes_t f, bit fcs_gen, string what, int exact_idle = -1);
    bytes_t w = wire_frame(f, fcs_gen);
    tx_drive(f, fcs_gen);
    tx_expect(w, T_EXACT, what, exact_idle);
    mib_expect(MIB_TX_FRAMES, w.size());
  endtask

  task automatic tx_reset_after_burst(int clocks);
    while (!gmii_tx_en) @(negedge gmii_tx_clk);
    while (gmii_tx_en) @(negedge gmii_tx_clk);
    repeat (clocks) @(negedge gmii_tx_clk);
    rst_tx_n = 1'b0;
    #(200);
    rst_tx_n = 1'b1;
  endtask

  // A reader model waits for the port to open and then hands over its next frame. Each frame
  // must leave exactly 12 bytes after the one before, and the port must not have opened more
  // than 2 us before the end of that gap.
  task automatic tx_choice_sequence();
    localparam int N = 8;
    int sizes[N] = '{1522, 64, 20, 1000, 64, 300, 1522, 65};
    bit fcs_gen[N];
    bytes_t q[N];
    realtime opened[N];
    realtime gap_end[N];
    realtime lead_max = 0.0;

    foreach (q[i]) begin
      fcs_gen[i] = (sizes[i] < 60) || (i % 3 == 2);
      q[i] = fcs_gen[i] ? random_bytes(sizes[i]) : good_frame(sizes[i]);
    end
    while (gmii_tx_en || tx_got.size() != 0) @(negedge gmii_tx_clk);
    fork
      foreach (q[i]) begin
        wait_open(opened[i]);
        core_cycles(READER_START_CYCLES);
        tx_drive(q[i], fcs_gen[i]);
        core_cycles(2);
      end
      foreach (q[i]) begin
        bytes_t w = wire_frame(q[i], fcs_gen[i]);
        tx_expect(w, T_EXACT, $sformatf("choice point %0d", i), (i == 0) ? -1 : IPG_BYTES);
        gap_end[i] = tx_wire_end + IPG_BYTES * 2.0 * TX_HALF;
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

  task automatic tx_sequence(bytes_t first);
    int sent_before;
    bytes_t f;
    bytes_t follow;
    realtime released;
    bit saw;
    bit fcs_gen[12];
    bytes_t q[12];

    // the frame offered in the first cycle after reset leaves after the walk
    tx_expect(wire_frame(first, 1'b1), T_EXACT, "frame offered at reset");
    mib_expect(MIB_TX_FRAMES, 64);
    if (tx_taken_before_init) fail("transmit beat taken before the walk ended");

    // Line rate: frames queued back to back leave with exactly 12 idle bytes between them
    for (int rep = 0; rep < 3; rep++) begin
      foreach (q[i]) begin
        fcs_gen[i] = (i % 3 == 1);
        q[i] = fcs_gen[i] ? random_bytes(i == 4 ? 17 : 40 + 97 * i) : good_frame(64 + 131 * i);
      end
      q[0] = good_frame(1522);
      fork
        foreach (q[i]) tx_drive(q[i], fcs_gen[i]);
        foreach (q[i]) begin
          bytes_t w = wire_frame(q[i], fcs_gen[i]);
          tx_expect(w, T_EXACT, $sformatf("line rate %0d", i), (i == 0) ? -1 : IPG_BYTES);
          mib_expect(MIB_TX_FRAMES, w.size());
        end
      join
    end

    tx_choice_sequence();

    // Underrun: the stream stalls after byte 200; the rest is taken and dropped
    f = good_frame(400);
    fork
      tx_drive(f, 1'b0, 200, 500.0);
      tx_expect(f, T_ERROR, "underrun");
    join
    mib_expect(MIB_TX_UNDERRUN);
    if (sts_port_down) fail("port down after underrun");
    tx_send(good_frame(80), 1'b0, "after underrun");

    // Underrun, then transmit disabled while the rest of that frame is still to come: the
    // frame stays an underrun, and the next one is sent whole
    f = good_frame(400);
    fork
      tx_drive(f, 1'b0, 200, 1500.0);
      tx_expect(f, T_ERROR, "underrun before disable");
      begin
        @(posedge gmii_tx_er);
        #(200);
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
    #(2000);
    tx_expect_none("transmit disabled");
    mib_count_check(MIB_PORT_DOWN, "transmit disabled");

    // enabled while a frame is being dropped: the rest of it is dropped too
    fork
      tx_drive(good_frame(90), 1'b0, 30, 200.0);
      begin
        #(100);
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
    f = good_frame(600);
    fork
      tx_drive(f, 1'b0);
      begin
        while (!gmii_tx_en) @(negedge gmii_tx_clk);
        repeat (300) @(negedge gmii_tx_clk);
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

    // Transmit reset in mid-frame
    f   = good_frame(1500);
    saw = 1'b0;
    fork
      tx_drive(f, 1'b0);
      begin
        while (!gmii_tx_en) @(negedge gmii_tx_clk);
        repeat (300) @(negedge gmii_tx_clk);
        rst_tx_n = 1'b0;
        #(100);
        saw = sts_tx_in_reset && sts_port_down;
        #(2000);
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

    // Transmit reset in mid-frame, with the next frame offered in the third core cycle after
    // the release, the first in which the port counts as up. The FIFO is still in its reset
    // episode then, so the frame must wait for it and go out whole. The release is synchronous
    // to the line clock and never lines up with a core edge here.
    f = good_frame(600);
    follow = good_frame(64);
    fork
      tx_drive(f, 1'b0);
      begin
        while (!gmii_tx_en) @(negedge gmii_tx_clk);
        repeat (100) @(negedge gmii_tx_clk);
        rst_tx_n = 1'b0;
      end
    join
    #(2000);
    @(negedge gmii_tx_clk);
    rst_tx_n = 1'b1;
    released = $realtime;
    core_cycles(2);
    fork
      tx_drive(follow, 1'b0);
    join_none
    @(negedge clk_core);
    if (!sts_port_down) fail("transmit reset: port up in the second core cycle after the release");
    @(negedge clk_core);
    if (sts_port_down || sts_tx_in_reset)
      fail("transmit reset: still shown in reset in the third core cycle after the release");
    if (!dut.txf_wr_in_reset) fail("transmit reset: FIFO out of reset before the offer");
    while (dut.txf_wr_in_reset) core_cycles(1);
    $display("transmit reset: FIFO in reset for %0.1f ns after the release", $realtime - released);
    tx_expect(f, T_TRUNC, "frame cut by transmit reset before an offer");
    mib_expect(MIB_PORT_DOWN);
    tx_expect(follow, T_EXACT, "frame offered in the third core cycle after the release");
    mib_expect(MIB_TX_FRAMES, follow.size());
    mib_count_check(MIB_PORT_DOWN, "offer right after the transmit reset release");
    mib_count_check(MIB_TX_FRAMES, "offer right after the transmit reset release");

    // Transmit reset released while the PHY runs no transmit clock. The port reads up for the
    // recover window of 64 line clocks (205 core cycles), then down until the clock is back and
    // the FIFO has left its reset. A frame offered in the window is dropped as PORT_DOWN.
    core_cycles(100);
    @(negedge gmii_tx_clk);
    tx_clk_run = 1'b0;
    rst_tx_n   = 1'b0;
    #(2000);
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
    for (int i = 0; i < 4000 && !sts_port_down; i++) @(posedge clk_core);
    if (!sts_port_down) fail("clock stopped: port still up 10 us after the transmit reset release");
    $display("clock stopped: port up for %0.1f ns after the release", $realtime - released);
    if ($realtime - released < 510.0 || $realtime - released > 540.0)
      fail("clock stopped: recover window not 205 core cycles");
    if (!sts_tx_in_reset) fail("clock stopped: not shown in reset after the recover window");
    mib_expect(MIB_PORT_DOWN);
    wait (tx_drive_done);
    tx_drive(good_frame(64), 1'b0);
    mib_expect(MIB_PORT_DOWN);
    mib_count_check(MIB_PORT_DOWN, "frames offered with the transmit clock stopped");
    if (!sts_port_down) fail("clock stopped: port came up without the transmit clock");
    tx_expect_none("transmit reset with the clock stopped");
    tx_clk_run = 1'b1;
    for (int i = 0; i < 4000 && sts_port_down; i++) @(posedge clk_core);
    if (sts_port_down) fail("clock back: port still down");
    tx_send(good_frame(64), 1'b0, "after a transmit reset with the clock stopped");
    mib_count_check(MIB_PORT_DOWN, "transmit reset with the clock stopped");
    mib_count_check(MIB_TX_FRAMES, "transmit reset with the clock stopped");

    // Transmit reset in the gap after a frame that went out whole. Well into the gap the
    // frame counts as sent. Right at its end it is counted exactly once, as sent or dropped.
    f = good_frame(100);
    fork
      tx_drive(f, 1'b0);
      tx_reset_after_burst(4);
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
  // Flood of the shortest bursts the receive path takes, one preamble byte, a delimiter and a
  // one-byte gap, so a counter event every 3 byte times. Runts, bad SMDs and, with receive
  // off, refused start fragments and frames are mixed at random while the MIB takes an event
  // only at the end of its worst wait.

  task automatic rx_flood(int bursts);
    localparam int MIB_MM_SMD_ERROR = 13;
    localparam bit [7:0] SMD_S0 = 8'hE6;
    int runts = 0;
    mm_on = 1'b1;
    cfg_mm_disable_verify = 1'b1;
    cfg_mm_enable = 1'b1;
    mib_slow = 1'b1;
    for (int i = 0; i < bursts; i++) begin
      int kind = $urandom_range(0, 3);
      if ((i % 500) == 0) begin
        phy_idle(8);
        core_cycles(40);
        cfg_rx_enable = ($urandom_range(0, 3) != 0);
      end
      bq_clear();
      bq_byte(8'h55);
      case (kind)
        0: begin
          bq_byte(8'h00);
          mib_expect(MIB_MM_SMD_ERROR);
        end
        1: begin
          bq_byte(SMD_S0);
          // an empty start fragment is the reassembly unit's to count
          if (!cfg_rx_enable) mib_expect(MIB_RX_DISABLED);
        end
        default: begin
          bq_byte(8'hD5);
          mib_expect(cfg_rx_enable ? MIB_DROP_BASE + RSN_RUNT : MIB_RX_DISABLED);
          runts++;
        end
      endcase
      phy_send();
    end
    phy_idle(IPG_BYTES);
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
  // continuation as one in its data does, and an SMD-E frame as an SFD frame

  task automatic rx_merge_errors();
    localparam bit [7:0] SMD_S1 = 8'h4C;
    localparam bit [7:0] SMD_C1 = 8'h52;
    localparam bit [7:0] FRAG_CNT0 = 8'hE6;
    bytes_t f;
    mm_on = 1'b1;
    cfg_mm_disable_verify = 1'b1;
    cfg_mm_enable = 1'b1;
    core_cycles(100);

    f = good_frame(100);
    for (int at = 0; at < 9; at++) begin
      bq_clear();
      repeat (7) bq_byte(8'h55);
      bq_byte(SMD_S1);
      bq_bytes(f);
      if (at < 8) bq_er[at] = 1'b1;
      phy_send();
      phy_idle(IPG_BYTES);
      frag_expect(1'b0, f, (at < 8) ? RSN_RX_ERROR : RSN_OK,
                  $sformatf("SMD-S, rx_er on byte %0d", at));
    end
    for (int at = 0; at < 9; at++) begin
      bq_clear();
      repeat (6) bq_byte(8'h55);
      bq_byte(SMD_C1);
      bq_byte(FRAG_CNT0);
      bq_bytes(f);
      if (at < 8) bq_er[at] = 1'b1;
      phy_send();
      phy_idle(IPG_BYTES);
      frag_expect(1'b1, f, (at < 8) ? RSN_RX_ERROR : RSN_OK,
                  $sformatf("SMD-C, rx_er on byte %0d", at));
    end
    bq_frame(f);
    bq_er[7] = 1'b1;
    phy_send();
    phy_idle(IPG_BYTES);
    rx_expect(f, RSN_RX_ERROR, M_EXACT, "SMD-E with rx_er");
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
    first = random_bytes(33);

    // Line domains leave reset first; the core follows. A transmit frame is offered in the
    // first cycle after core reset.
    #(1);
    rst_core_n = 1'b0;
    rst_rx_n   = 1'b0;
    rst_tx_n   = 1'b0;
    fork
      begin
        #(30);
        rst_rx_n = 1'b1;
        rst_tx_n = 1'b1;
        #(70);
        @(negedge clk_core);
        rst_core_n = 1'b1;
        core_cycles(INIT_CYCLES / 2);
        if (!sts_rx_in_reset) fail("receive not shown in reset during the walk");
        core_cycles(INIT_CYCLES - INIT_CYCLES / 2);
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
    rx_flood(6000);
    mib_check("all counter events");
    $display("shaper window: %s", u_window.summary());
    if (u_window.n_after_idle == 0 || u_window.n_back_to_back == 0)
      fail("shaper window not checked both after an idle line and back to back");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(5ms);
    fail("timeout");
  end

endmodule
