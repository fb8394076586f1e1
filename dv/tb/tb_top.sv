// Top-level testbench for icn_switch at full size or with fewer ports and smaller tables
`timescale 1ns/1ps

module tb_top #(
  parameter int BUF_CELLS   = 1536,
  parameter int NUM_DESC    = 2048,
  parameter int FDB_ENTRIES = 2048,
  parameter int SID_ENTRIES = 128,
  parameter int QCI_FILTERS = 128,
  parameter int QCI_GATES   = 16,
  parameter int QCI_METERS  = 64,
  parameter int FRER_FUNCS  = 128
);
  import tb_pkg::*;

  // Clocks and resets
  logic clk_core = 0;

  initial begin : core_clock
    real t = 0;
    forever begin
      t += CORE_HALF_NS;
      #(t - $realtime);
      clk_core = ~clk_core;
    end
  end

  // Testbench interface
  tb_if tbi (.clk_core(clk_core));
  wire                 rst_core_n = tbi.rst_core_n;
  wire [NUM_SPUR-1:0]  rst_spur_rx_n = tbi.rst_spur_rx_n;
  wire [NUM_SPUR-1:0]  rst_spur_tx_n = tbi.rst_spur_tx_n;
  wire [NUM_TRUNK-1:0] rst_trunk_rx_n = tbi.rst_trunk_rx_n;
  wire [NUM_TRUNK-1:0] rst_trunk_tx_n = tbi.rst_trunk_tx_n;

  logic [NUM_SPUR-1:0]    mii_rx_clk, mii_rx_dv, mii_rx_er, mii_tx_clk, mii_tx_en, mii_tx_er;
  logic [4*NUM_SPUR-1:0]  mii_rxd, mii_txd;
  logic [NUM_TRUNK-1:0]   gmii_rx_clk, gmii_rx_dv, gmii_rx_er, gmii_tx_clk, gmii_gtx_clk;
  logic [NUM_TRUNK-1:0]   gmii_tx_en, gmii_tx_er;
  logic [8*NUM_TRUNK-1:0] gmii_rxd, gmii_txd;
  logic        apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr, irq;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata, apb_prdata;
  logic [3:0]  apb_pstrb;
  logic        ptp_pps, ptp_time_valid;
  logic [47:0] ptp_time_sec;
  logic [29:0] ptp_time_ns;

  // Switch
  localparam int S = PRESENT_SPURS;
  localparam int T = PRESENT_TRUNKS;

  icn_switch #(
    .NUM_SPUR   (S),
    .NUM_TRUNK  (T),
    .BUF_CELLS  (BUF_CELLS),
    .NUM_DESC   (NUM_DESC),
    .FDB_ENTRIES(FDB_ENTRIES),
    .SID_ENTRIES(SID_ENTRIES),
    .QCI_FILTERS(QCI_FILTERS),
    .QCI_GATES  (QCI_GATES),
    .QCI_METERS (QCI_METERS),
    .FRER_FUNCS (FRER_FUNCS)
  ) dut (
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .mii_rx_clk    (mii_rx_clk[S-1:0]),
    .mii_rxd       (mii_rxd[4*S-1:0]),
    .mii_rx_dv     (mii_rx_dv[S-1:0]),
    .mii_rx_er     (mii_rx_er[S-1:0]),
    .mii_tx_clk    (mii_tx_clk[S-1:0]),
    .mii_txd       (mii_txd[4*S-1:0]),
    .mii_tx_en     (mii_tx_en[S-1:0]),
    .mii_tx_er     (mii_tx_er[S-1:0]),
    .rst_spur_rx_n (rst_spur_rx_n[S-1:0]),
    .rst_spur_tx_n (rst_spur_tx_n[S-1:0]),
    .gmii_rx_clk   (gmii_rx_clk[T-1:0]),
    .gmii_rxd      (gmii_rxd[8*T-1:0]),
    .gmii_rx_dv    (gmii_rx_dv[T-1:0]),
    .gmii_rx_er    (gmii_rx_er[T-1:0]),
    .gmii_tx_clk   (gmii_tx_clk[T-1:0]),
    .gmii_gtx_clk  (gmii_gtx_clk[T-1:0]),
    .gmii_txd      (gmii_txd[8*T-1:0]),
    .gmii_tx_en    (gmii_tx_en[T-1:0]),
    .gmii_tx_er    (gmii_tx_er[T-1:0]),
    .rst_trunk_rx_n(rst_trunk_rx_n[T-1:0]),
    .rst_trunk_tx_n(rst_trunk_tx_n[T-1:0]),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_prdata    (apb_prdata),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .irq           (irq),
    .ptp_pps       (ptp_pps),
    .ptp_time_sec  (ptp_time_sec),
    .ptp_time_ns   (ptp_time_ns),
    .ptp_time_valid(ptp_time_valid)
  );

  // PHY models
  for (genvar p = 0; p < S; p++) begin : spur
    mii_phy #(.PORT(p)) phy (
      .rx_clk  (mii_rx_clk[p]),
      .rxd     (mii_rxd[4*p +: 4]),
      .rx_dv   (mii_rx_dv[p]),
      .rx_er   (mii_rx_er[p]),
      .tx_clk  (mii_tx_clk[p]),
      .txd     (mii_txd[4*p +: 4]),
      .tx_en   (mii_tx_en[p]),
      .tx_er   (mii_tx_er[p]),
      .tx_rst_n  (rst_spur_tx_n[p]),
      .rx_rst_n  (rst_spur_rx_n[p]),
      .core_rst_n(rst_core_n)
    );
  end

  for (genvar t = 0; t < T; t++) begin : trunk
    gmii_phy #(.PORT(NUM_SPUR + t)) phy (
      .rx_clk  (gmii_rx_clk[t]),
      .rxd     (gmii_rxd[8*t +: 8]),
      .rx_dv   (gmii_rx_dv[t]),
      .rx_er   (gmii_rx_er[t]),
      .tx_clk  (gmii_tx_clk[t]),
      .gtx_clk (gmii_gtx_clk[t]),
      .txd     (gmii_txd[8*t +: 8]),
      .tx_en   (gmii_tx_en[t]),
      .tx_er   (gmii_tx_er[t]),
      .tx_rst_n  (rst_trunk_tx_n[t]),
      .rx_rst_n  (rst_trunk_rx_n[t]),
      .core_rst_n(rst_core_n)
    );
  end

  // Absent ports keep their numbers and stay idle
  if (S < NUM_SPUR) begin : no_spur
    assign mii_rx_clk[NUM_SPUR-1:S] = '0;
    assign mii_rx_dv[NUM_SPUR-1:S] = '0;
    assign mii_rx_er[NUM_SPUR-1:S] = '0;
    assign mii_rxd[4*NUM_SPUR-1:4*S] = '0;
    assign mii_tx_clk[NUM_SPUR-1:S] = '0;
    assign mii_tx_en[NUM_SPUR-1:S] = '0;
    assign mii_tx_er[NUM_SPUR-1:S] = '0;
    assign mii_txd[4*NUM_SPUR-1:4*S] = '0;
  end
  if (T < NUM_TRUNK) begin : no_trunk
    assign gmii_rx_clk[NUM_TRUNK-1:T] = '0;
    assign gmii_rx_dv[NUM_TRUNK-1:T] = '0;
    assign gmii_rx_er[NUM_TRUNK-1:T] = '0;
    assign gmii_rxd[8*NUM_TRUNK-1:8*T] = '0;
    assign gmii_tx_clk[NUM_TRUNK-1:T] = '0;
    assign gmii_gtx_clk[NUM_TRUNK-1:T] = '0;
    assign gmii_tx_en[NUM_TRUNK-1:T] = '0;
    assign gmii_tx_er[NUM_TRUNK-1:T] = '0;
    assign gmii_txd[8*NUM_TRUNK-1:8*T] = '0;
  end

  apb_if bus (.clk(clk_core));
  assign apb_psel = bus.psel;
  assign apb_penable = bus.penable;
  assign apb_pwrite = bus.pwrite;
  assign apb_paddr = bus.paddr;
  assign apb_pwdata = bus.pwdata;
  assign apb_pstrb = bus.pstrb;
  assign bus.prdata = apb_prdata;
  assign bus.pready = apb_pready;
  assign bus.pslverr = apb_pslverr;

  tb_apb::apb_master apb = new(bus);

  assign tbi.irq = irq;
  assign tbi.ptp_pps = ptp_pps;
  assign tbi.ptp_time_sec = ptp_time_sec;
  assign tbi.ptp_time_ns = ptp_time_ns;
  assign tbi.ptp_time_valid = ptp_time_valid;
  assign tbi.mii_rx_dv = mii_rx_dv;
  assign tbi.mii_tx_en = mii_tx_en;
  assign tbi.gmii_rx_dv = gmii_rx_dv;
  assign tbi.gmii_tx_en = gmii_tx_en;

  // Test selection and the watchdog
  string test_name = "smoke";
  int    seed = 1;
  real   limit_us;
  tb_env_pkg::tb_env env;

  function automatic real default_limit(string name);
    case (name)
      "registers", "latency":                                return 3000.0;
      "smoke", "host", "host_pop", "rx_timeout", "tx_watchdog", "bad_sa": return 6000.0;
      "tx_max_bytes", "reset_tx_release":                     return 3000.0;
      "rx_reason_long", "rx_reason_preamble":                 return 3000.0;
      "preempt_order", "tx_reenable", "host_controls":        return 3000.0;
      "desc_flood", "errors_rx", "jabber", "short_frame":     return 6000.0;
      "vlan", "aging", "reset_lines", "reset_core":           return 9000.0;
      "cell_drain", "reset_port", "congestion":               return 10000.0;
      "cases":                                                return 40000.0;
      "preempt_errors":                                       return 25000.0;
      "gate_cases", "gate_spur":                              return 20000.0;
      "frer_replication_1", "frer_replication_2", "frer_replication_3": return 8000.0;
      "stream_id":                                            return 25000.0;
      "frer_cases_1", "frer_cases_2", "qci_1", "qci_2", "qci_3": return 8000.0;
      "frer_cases_3", "frer_cases_4":                         return 10000.0;
      default:                                               return 15000.0;
    endcase
  endfunction

  initial begin : main
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    limit_us = default_limit(test_name);
    void'($value$plusargs("limit_us=%f", limit_us));
    verbose = $test$plusargs("verbose");
    tb_mm::mcrc_head = $test$plusargs("mm_mcrc_head");
    env = new(tbi, apb, test_name, seed);
    env.setup_clocks();
    tb_model::open(test_name, seed);
    note($sformatf("test %s seed %0d", test_name, seed));

    fork
      begin
        #(limit_us * 1000.0);
        env.watchdog_fired = 1;
        fail($sformatf("watchdog: test still running after %0.0f us (%0d core cycles)", limit_us, tbi.core_cycles()));
        env.verdict();
      end
    join_none
    env.run();
  end

  final tb_model::close();

endmodule
