// Inconnu-TSN switch top level.
// Every port's line side crosses into the core clock through its own FIFOs, and all switching
// runs on clk_core. Ports 0..11 are spurs, 12..13 trunks and 14 the host port, whatever the
// configuration, so an absent port keeps its number and simply has no logic behind it. Each line
// port has an express writer and reader (buffer client p) and a preemptable pair (client 15 + p)
// behind its merge sublayer; the host port has only the express pair.

module icn_switch #(
    parameter NUM_SPUR    = 12,
    parameter NUM_TRUNK   = 2,
    parameter BUF_CELLS   = 1536,
    parameter NUM_DESC    = 2048,
    parameter FDB_ENTRIES = 2048,
    parameter SID_ENTRIES = 128,
    parameter QCI_FILTERS = 128,
    parameter QCI_GATES   = 16,
    parameter QCI_METERS  = 64,
    parameter FRER_FUNCS  = 128
) (
    input wire clk_core,
    input wire rst_core_n,

    // spur MII
    input  wire [  NUM_SPUR-1:0] mii_rx_clk,
    input  wire [4*NUM_SPUR-1:0] mii_rxd,
    input  wire [  NUM_SPUR-1:0] mii_rx_dv,
    input  wire [  NUM_SPUR-1:0] mii_rx_er,
    input  wire [  NUM_SPUR-1:0] mii_tx_clk,
    output wire [4*NUM_SPUR-1:0] mii_txd,
    output wire [  NUM_SPUR-1:0] mii_tx_en,
    output wire [  NUM_SPUR-1:0] mii_tx_er,
    input  wire [  NUM_SPUR-1:0] rst_spur_rx_n,
    input  wire [  NUM_SPUR-1:0] rst_spur_tx_n,

    // trunk GMII
    input  wire [  NUM_TRUNK-1:0] gmii_rx_clk,
    input  wire [8*NUM_TRUNK-1:0] gmii_rxd,
    input  wire [  NUM_TRUNK-1:0] gmii_rx_dv,
    input  wire [  NUM_TRUNK-1:0] gmii_rx_er,
    input  wire [  NUM_TRUNK-1:0] gmii_tx_clk,
    output wire [  NUM_TRUNK-1:0] gmii_gtx_clk,
    output wire [8*NUM_TRUNK-1:0] gmii_txd,
    output wire [  NUM_TRUNK-1:0] gmii_tx_en,
    output wire [  NUM_TRUNK-1:0] gmii_tx_er,
    input  wire [  NUM_TRUNK-1:0] rst_trunk_rx_n,
    input  wire [  NUM_TRUNK-1:0] rst_trunk_tx_n,

    // APB slave, PCLK is clk_core
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [15:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,
    output wire        irq,

    // time
    output wire        ptp_pps,
    output wire [47:0] ptp_time_sec,
    output wire [29:0] ptp_time_ns,
    output wire        ptp_time_valid
);

  // the include file declares more constants than the top uses
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NP = ICN_NUM_PORTS;
  localparam NL = ICN_NUM_LINE;
  localparam NC = ICN_NUM_WRITERS;
  localparam PB = ICN_PMAC_BASE;
  localparam MIB_SRC_FE = 0;
  localparam MIB_SRC_FWD = 1;
  localparam MIB_SRC_BQM = 2;
  localparam MIB_SRC_REASM = 3;
  localparam MIB_SRC_SCHED = 4;
  localparam MIB_SRC_PORT = 5;
  localparam MIB_NUM_SRC = MIB_SRC_PORT + NL;

  // the sources that merge repeated events of one counter
  localparam [MIB_NUM_SRC-1:0] MIB_SRC_ONE = 1;
  localparam [MIB_NUM_SRC-1:0] MIB_COUNT_SRC = ({MIB_NUM_SRC{1'b1}} << MIB_SRC_PORT) |
      (MIB_SRC_ONE << MIB_SRC_REASM);
  localparam TICK_1MS_CYCLES = 400000;

  // regions served by a unit: global, ports, counters, FDB, VLAN, buffer, host, time, scheduled
  // traffic, timestamps, stream identification, Qci and FRER
  localparam [15:0] REGION_PRESENT = 16'h1FFF;

  // Ports present in this configuration
  localparam [NP-1:0] PORT_PRESENT = {
    1'b1, {(2 - NUM_TRUNK) {1'b0}}, {NUM_TRUNK{1'b1}}, {(12 - NUM_SPUR) {1'b0}}, {NUM_SPUR{1'b1}}
  };

  // Core reset and init
  wire core_rst_n;
  wire bqm_init_done;
  wire fwd_init_done;
  wire mib_init_done;
  wire frer_init_done;
  wire qci_init_done;
  wire core_init_done = bqm_init_done & fwd_init_done & mib_init_done & frer_init_done &
      qci_init_done;

  icn_reset_sync u_core_rst (
      .clk      (clk_core),
      .rst_in_n (rst_core_n),
      .rst_out_n(core_rst_n)
  );

  // Millisecond tick for the merge sublayers' verify timers and the FRER timers
  wire tick_1ms;

  icn_tick #(
      .PERIOD(TICK_1MS_CYCLES)
  ) u_tick (
      .clk  (clk_core),
      .rst_n(core_rst_n),
      .tick (tick_1ms)
  );

  // Receive streams, index = port
  wire [            NP-1:0] port_rx_valid;
  wire [          NP*8-1:0] port_rx_data;
  wire [            NP-1:0] port_rx_first;
  wire [            NP-1:0] port_rx_end;
  wire [          NP*5-1:0] port_rx_status;

  // Transmit streams, index = port
  wire [            NP-1:0] port_tx_valid;
  wire [            NP-1:0] port_tx_ready;
  wire [          NP*8-1:0] port_tx_data;
  wire [            NP-1:0] port_tx_first;
  wire [            NP-1:0] port_tx_last;
  wire [            NP-1:0] port_tx_fcs_gen;
  // only the host port takes the ingress port of a frame
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          NP*4-1:0] port_tx_inport;
  /* verilator lint_on UNUSEDSIGNAL */

  // Preemptable streams of the line ports: fragments in, reassembled frames to the preemptable
  // writers, and the preemptable readers' frames out
  wire [            NL-1:0] frag_sof;
  wire [            NL-1:0] frag_cont;
  wire [          NL*2-1:0] frag_fcnt;
  wire [          NL*2-1:0] frag_ccnt;
  wire [            NL-1:0] frag_valid;
  wire [          NL*8-1:0] frag_data;
  wire [            NL-1:0] frag_end;
  wire [            NL-1:0] frag_final;
  wire [          NL*5-1:0] frag_status;
  wire [            NL-1:0] prx_valid;
  wire [          NL*8-1:0] prx_data;
  wire [            NL-1:0] prx_first;
  wire [            NL-1:0] prx_end;
  wire [          NL*5-1:0] prx_status;
  wire [            NL-1:0] port_ptx_valid;
  wire [            NL-1:0] port_ptx_ready;
  wire [          NL*8-1:0] port_ptx_data;
  wire [            NL-1:0] port_ptx_first;
  wire [            NL-1:0] port_ptx_last;
  wire [            NL-1:0] port_ptx_fcs_gen;
  wire [         NL*11-1:0] port_ptx_len;
  wire [            NL-1:0] port_tx_pending;

  // Port state
  wire [            NP-1:0] port_down;
  wire [            NP-1:0] port_rx_cut;
  wire [            NP-1:0] port_tx_cut;
  wire [            NP-1:0] port_rx_in_reset;
  wire [            NP-1:0] port_tx_in_reset;
  wire [            NP-1:0] port_tx_open;
  wire [            NP-1:0] port_ptx_open;
  wire [            NP-1:0] port_tx_active;
  wire [            NP-1:0] port_tx_pre;
  wire [            NP-1:0] port_mm_active;
  wire [            NP-1:0] port_mm_verifying;
  // the host port has no merge sublayer to hold
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            NP-1:0] port_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          NL*3-1:0] port_mm_status;
  wire [            NL-1:0] port_mm_hold;
  wire [            NL-1:0] port_verify_fail;

  // Port configuration
  wire [            NP-1:0] cfg_rx_enable;
  wire [            NP-1:0] cfg_tx_enable;
  wire [         NP*12-1:0] cfg_pvid;
  wire [          NP*3-1:0] cfg_default_pcp;
  wire [         NP*24-1:0] cfg_pcp_map;
  // trunks and the host port have no guards to re-enable
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            NP-1:0] cfg_rx_reenable;
  wire [            NP-1:0] cfg_tx_reenable;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              15:0] cfg_jabber_limit;
  wire [              15:0] cfg_rx_timeout;
  wire [              15:0] cfg_tx_stall;
  wire [              15:0] cfg_tx_max_bytes;
  wire [            NL-1:0] cfg_mm_enable;
  wire [            NL-1:0] cfg_mm_disable_verify;
  wire [          NL*2-1:0] cfg_mm_add_frag_size;
  wire [          NL*7-1:0] cfg_mm_verify_time;
  wire [          NL*4-1:0] cfg_mm_verify_limit;
  wire [          NL*8-1:0] cfg_preempt;

  // Counter events
  wire [   MIB_NUM_SRC-1:0] mib_ev_valid;
  wire [   MIB_NUM_SRC-1:0] mib_ev_ready;
  wire [ 4*MIB_NUM_SRC-1:0] mib_ev_port;
  wire [ 6*MIB_NUM_SRC-1:0] mib_ev_counter;
  wire [16*MIB_NUM_SRC-1:0] mib_ev_octets;

  // Configuration bus
  // regions 0, 1 and 10 to 15 have no unit behind the bus
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              15:0] cfg_req;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      cfg_we;
  wire [              11:0] cfg_addr;
  wire [              31:0] cfg_wdata;
  wire [              15:0] cfg_ack;
  wire [         16*32-1:0] cfg_rdata;
  wire [              15:0] cfg_err;

  // Buffer and queue manager clients, index = client
  wire [            NC-1:0] wr_buf_req;
  wire [         NC*15-1:0] wr_buf_addr;
  wire [         NC*64-1:0] wr_buf_wdata;
  wire [            NC-1:0] wr_buf_gnt;
  wire [            NC-1:0] rd_buf_req;
  wire [         NC*15-1:0] rd_buf_addr;
  wire [            NC-1:0] rd_buf_gnt;
  wire [            NC-1:0] rd_buf_rvalid;
  wire                      hdr_buf_req;
  wire [              14:0] hdr_buf_addr;
  wire                      hdr_buf_gnt;
  wire                      hdr_buf_rvalid;
  wire [              63:0] buf_rdata;
  wire [            NC-1:0] alloc_req;
  wire [            NC-1:0] alloc_gnt;
  wire [              10:0] alloc_cell;
  wire [            NC-1:0] link_wr_req;
  wire [         NC*11-1:0] link_wr_cell;
  wire [         NC*11-1:0] link_wr_next;
  wire [            NC-1:0] link_wr_gnt;
  wire [            NC-1:0] link_rd_req;
  wire [         NC*11-1:0] link_rd_cell;
  wire [            NC-1:0] link_rd_gnt;
  wire [            NC-1:0] link_rd_rvalid;
  wire [              10:0] link_rd_next;
  wire                      fi_hdr_valid;
  wire                      fi_hdr_ready;
  wire [              10:0] fi_hdr_cell;
  wire [              86:0] fi_hdr_data;
  wire                      fe_fi_req;
  wire [              10:0] fe_fi_cell;
  wire                      fe_fi_gnt;
  wire                      fe_fi_rvalid;
  wire [            NC-1:0] rd_fi_req;
  wire [         NC*11-1:0] rd_fi_cell;
  wire [            NC-1:0] rd_fi_gnt;
  wire [            NC-1:0] rd_fi_rvalid;
  wire [              86:0] fi_rd_hdr;
  wire [              10:0] fi_rd_len;
  wire [              16:0] fi_rd_gen;
  wire                      adm_valid;
  wire                      adm_ready;
  wire [              14:0] adm_mask;
  wire [               2:0] adm_class;
  wire [               3:0] adm_cells;
  wire [              10:0] adm_len;
  wire                      adm_rvalid;
  wire [              14:0] adm_accept;
  wire [              14:0] adm_nodesc;
  wire [              14:0] adm_maxsdu;
  wire                      enq_valid;
  wire                      enq_ready;
  wire [              10:0] enq_head;
  wire [              10:0] enq_tail;
  wire [              10:0] enq_len;
  wire [               2:0] enq_class;
  wire [              14:0] enq_mask;
  wire                      enq_gen;
  wire [              15:0] enq_seq;

  // Stream filtering and policing
  wire                      qc_valid;
  wire                      qc_ready;
  wire                      qc_stream;
  wire [               6:0] qc_handle;
  wire [               2:0] qc_pcp;
  wire                      qc_dei;
  wire [              10:0] qc_len;
  wire [               3:0] qc_port;
  wire                      qc_trap;
  wire                      qc_res_valid;
  wire                      qc_res_drop;
  wire [               4:0] qc_res_reason;
  wire                      qc_res_remap;
  wire [               2:0] qc_res_class;

  // Frame replication and elimination, and the R-TAG setting of each port
  wire                      fr_valid;
  wire                      fr_ready;
  wire [               6:0] fr_handle;
  wire                      fr_rtag;
  wire [              15:0] fr_seq;
  wire                      fr_adm_valid;
  wire                      fr_adm_any;
  wire                      fr_res_valid;
  wire                      fr_res_pass;
  wire                      fr_res_rogue;
  wire                      fr_res_gen;
  wire [              15:0] fr_res_seq;
  wire                      irq_frer_latent;
  wire [              14:0] rtag_insert;
  wire [              14:0] rtag_remove;
  wire                      free_valid;
  wire                      free_ready;
  wire [              10:0] free_head;
  wire [              10:0] free_tail;
  wire [               3:0] free_cells;
  wire [             119:0] q_nonempty;
  wire [        120*11-1:0] q_head_len;
  wire [             119:0] q_head_valid;
  wire [            NC-1:0] deq_valid;
  wire [          NC*3-1:0] deq_class;
  wire [            NC-1:0] deq_ready;
  wire [            NC-1:0] deq_rvalid;
  wire                      deq_empty;
  wire [              10:0] deq_head;
  wire [            NC-1:0] rel_valid;
  wire [         NC*11-1:0] rel_head;
  wire [            NC-1:0] rel_ready;

  // Header pipeline and frame end
  wire [            NC-1:0] post_valid;
  wire [            NC-1:0] post_ready;
  wire [         NC*11-1:0] post_cell;
  wire [              14:0] host_post_mask;
  wire [               2:0] host_post_class;
  wire                      hdr_done_valid;
  wire [              10:0] hdr_done_cell;
  wire [               4:0] hdr_done_client;
  wire [            NC-1:0] ev_valid;
  wire [            NC-1:0] ev_ready;
  wire [         NC*11-1:0] ev_head;
  wire [         NC*11-1:0] ev_tail;
  wire [         NC*11-1:0] ev_len;
  wire [          NC*4-1:0] ev_cells;
  wire [          NC*5-1:0] ev_status;
  wire [         NC*48-1:0] ev_sa;

  // Forwarding
  wire                      vlan_rd_valid;
  wire [              11:0] vlan_rd_vid;
  wire                      vlan_rd_rvalid;
  wire [              14:0] vlan_rd_members;
  wire [              14:0] vlan_rd_untagged;
  wire                      vlan_rd_learn;
  wire                      fdb_lu_valid;
  wire                      fdb_lu_ready;
  wire [              47:0] fdb_lu_mac;
  wire [              11:0] fdb_lu_vid;
  wire                      fdb_lu_rvalid;
  wire                      fdb_lu_hit;
  wire [              14:0] fdb_lu_ports;
  wire                      learn_valid;
  wire                      learn_ready;
  wire [              47:0] learn_mac;
  wire [              11:0] learn_vid;
  wire [               3:0] learn_port;

  // Scheduled traffic
  wire [            NP-1:0] sch_cfg_req;
  wire                      sch_cfg_we;
  wire [               7:0] sch_cfg_addr;
  wire [              31:0] sch_cfg_wdata;
  wire [            NP-1:0] sch_cfg_ack;
  wire [         NP*32-1:0] sch_cfg_rdata;
  wire [            NP-1:0] sch_cfg_err;
  wire [            NP-1:0] sch_gate_change;
  wire [            NP-1:0] sch_gate_error;
  wire [            NP-1:0] sch_overrun;

  // Host port and interrupts
  wire [              14:0] host_rx_dir_mask;
  wire [               2:0] host_rx_dir_class;
  wire                      host_slot_free;
  wire                      irq_fdb_done;
  wire                      irq_learn_full;
  wire                      irq_host_rx;
  wire                      irq_host_tx;
  wire                      irq_pps;
  wire                      irq_gate_change;
  wire                      irq_gate_error;
  wire                      time_step;

  // Timestamps
  wire [              15:0] ptp_time_frac;
  wire [         NL*32-1:0] cfg_rx_phy_latency;
  wire [         NL*32-1:0] cfg_tx_phy_latency;
  wire [            NL-1:0] ts_rx_cap;
  wire [            NL-1:0] ts_rx_cap_kind;
  wire [            NL-1:0] ts_rx_valid;
  wire [            NL-1:0] ts_rx_kind;
  wire [         NL*48-1:0] ts_rx_sec;
  wire [         NL*30-1:0] ts_rx_ns;
  wire [            NL-1:0] ts_tx_pending;
  wire [            NL-1:0] ts_tx_valid;
  wire [            NL-1:0] ts_tx_kind;
  wire [         NL*48-1:0] ts_tx_sec;
  wire [         NL*30-1:0] ts_tx_ns;
  wire [            NC-1:0] wr_head_valid;
  wire [         NC*11-1:0] wr_head_cell;
  wire [         NP*11-1:0] port_tx_head;
  wire [         NL*11-1:0] port_ptx_head;
  wire                      host_ts_req;
  wire                      host_rx_ready;
  wire                      host_down;

  // Spur ports
  genvar p;
  generate
    for (p = 0; p < 12; p = p + 1) begin : g_spur
      if (p < NUM_SPUR) begin : g_on
        icn_spur_port #(
            .PORT(p)
        ) u_port (
            .clk_core             (clk_core),
            .rst_core_n           (core_rst_n),
            .init_done            (core_init_done),
            .mii_rx_clk           (mii_rx_clk[p]),
            .mii_rxd              (mii_rxd[4*p+:4]),
            .mii_rx_dv            (mii_rx_dv[p]),
            .mii_rx_er            (mii_rx_er[p]),
            .mii_tx_clk           (mii_tx_clk[p]),
            .mii_txd              (mii_txd[4*p+:4]),
            .mii_tx_en            (mii_tx_en[p]),
            .mii_tx_er            (mii_tx_er[p]),
            .rst_rx_n             (rst_spur_rx_n[p]),
            .rst_tx_n             (rst_spur_tx_n[p]),
            .rx_valid             (port_rx_valid[p]),
            .rx_data              (port_rx_data[8*p+:8]),
            .rx_first             (port_rx_first[p]),
            .rx_end               (port_rx_end[p]),
            .rx_status            (port_rx_status[5*p+:5]),
            .tx_valid             (port_tx_valid[p]),
            .tx_ready             (port_tx_ready[p]),
            .tx_data              (port_tx_data[8*p+:8]),
            .tx_first             (port_tx_first[p]),
            .tx_last              (port_tx_last[p]),
            .tx_fcs_gen           (port_tx_fcs_gen[p]),
            .tx_pending           (port_tx_pending[p]),
            .ptx_valid            (port_ptx_valid[p]),
            .ptx_ready            (port_ptx_ready[p]),
            .ptx_data             (port_ptx_data[8*p+:8]),
            .ptx_first            (port_ptx_first[p]),
            .ptx_last             (port_ptx_last[p]),
            .ptx_fcs_gen          (port_ptx_fcs_gen[p]),
            .ptx_len              (port_ptx_len[11*p+:11]),
            .frag_sof             (frag_sof[p]),
            .frag_cont            (frag_cont[p]),
            .frag_fcnt            (frag_fcnt[2*p+:2]),
            .frag_ccnt            (frag_ccnt[2*p+:2]),
            .frag_valid           (frag_valid[p]),
            .frag_data            (frag_data[8*p+:8]),
            .frag_end             (frag_end[p]),
            .frag_final           (frag_final[p]),
            .frag_status          (frag_status[5*p+:5]),
            .cfg_rx_enable        (cfg_rx_enable[p]),
            .cfg_tx_enable        (cfg_tx_enable[p]),
            .cfg_jabber_limit     (cfg_jabber_limit),
            .cfg_rx_timeout       (cfg_rx_timeout),
            .cfg_tx_stall         (cfg_tx_stall),
            .cfg_tx_max_bytes     (cfg_tx_max_bytes),
            .cfg_rx_reenable      (cfg_rx_reenable[p]),
            .cfg_tx_reenable      (cfg_tx_reenable[p]),
            .cfg_mm_enable        (cfg_mm_enable[p]),
            .cfg_mm_disable_verify(cfg_mm_disable_verify[p]),
            .cfg_mm_add_frag_size (cfg_mm_add_frag_size[2*p+:2]),
            .cfg_mm_verify_time   (cfg_mm_verify_time[7*p+:7]),
            .cfg_mm_verify_limit  (cfg_mm_verify_limit[4*p+:4]),
            .hold                 (port_hold[p]),
            .tick_1ms             (tick_1ms),
            .sts_rx_cut           (port_rx_cut[p]),
            .sts_tx_cut           (port_tx_cut[p]),
            .sts_rx_in_reset      (port_rx_in_reset[p]),
            .sts_tx_in_reset      (port_tx_in_reset[p]),
            .sts_port_down        (port_down[p]),
            .sts_tx_open          (port_tx_open[p]),
            .sts_ptx_open         (port_ptx_open[p]),
            .sts_tx_active        (port_tx_active[p]),
            .sts_tx_pre           (port_tx_pre[p]),
            .sts_mm_status        (port_mm_status[3*p+:3]),
            .sts_mm_active        (port_mm_active[p]),
            .sts_mm_verifying     (port_mm_verifying[p]),
            .sts_mm_hold          (port_mm_hold[p]),
            .ev_verify_fail       (port_verify_fail[p]),
            .mib_valid            (mib_ev_valid[MIB_SRC_PORT+p]),
            .mib_ready            (mib_ev_ready[MIB_SRC_PORT+p]),
            .mib_counter          (mib_ev_counter[6*(MIB_SRC_PORT+p)+:6]),
            .mib_octets           (mib_ev_octets[16*(MIB_SRC_PORT+p)+:16]),
            .ptp_time_sec         (ptp_time_sec),
            .ptp_time_ns          (ptp_time_ns),
            .ptp_time_frac        (ptp_time_frac),
            .cfg_rx_phy_latency   (cfg_rx_phy_latency[32*p+:32]),
            .cfg_tx_phy_latency   (cfg_tx_phy_latency[32*p+:32]),
            .ts_rx_cap            (ts_rx_cap[p]),
            .ts_rx_cap_kind       (ts_rx_cap_kind[p]),
            .ts_rx_valid          (ts_rx_valid[p]),
            .ts_rx_kind           (ts_rx_kind[p]),
            .ts_rx_sec            (ts_rx_sec[48*p+:48]),
            .ts_rx_ns             (ts_rx_ns[30*p+:30]),
            .ts_tx_pending        (ts_tx_pending[p]),
            .ts_tx_valid          (ts_tx_valid[p]),
            .ts_tx_kind           (ts_tx_kind[p]),
            .ts_tx_sec            (ts_tx_sec[48*p+:48]),
            .ts_tx_ns             (ts_tx_ns[30*p+:30])
        );
      end else begin : g_off
        assign port_rx_valid[p]                       = 1'b0;
        assign port_rx_data[8*p+:8]                   = 8'd0;
        assign port_rx_first[p]                       = 1'b0;
        assign port_rx_end[p]                         = 1'b0;
        assign port_rx_status[5*p+:5]                 = 5'd0;
        assign port_tx_ready[p]                       = 1'b1;
        assign port_ptx_ready[p]                      = 1'b1;
        assign frag_sof[p]                            = 1'b0;
        assign frag_cont[p]                           = 1'b0;
        assign frag_fcnt[2*p+:2]                      = 2'd0;
        assign frag_ccnt[2*p+:2]                      = 2'd0;
        assign frag_valid[p]                          = 1'b0;
        assign frag_data[8*p+:8]                      = 8'd0;
        assign frag_end[p]                            = 1'b0;
        assign frag_final[p]                          = 1'b0;
        assign frag_status[5*p+:5]                    = 5'd0;
        // an absent port reads as held in reset
        assign port_rx_cut[p]                         = 1'b0;
        assign port_tx_cut[p]                         = 1'b0;
        assign port_rx_in_reset[p]                    = 1'b1;
        assign port_tx_in_reset[p]                    = 1'b1;
        assign port_down[p]                           = 1'b1;
        assign port_tx_open[p]                        = 1'b0;
        assign port_ptx_open[p]                       = 1'b0;
        assign port_tx_active[p]                      = 1'b0;
        assign port_tx_pre[p]                         = 1'b0;
        assign port_mm_status[3*p+:3]                 = 3'd0;
        assign port_mm_active[p]                      = 1'b0;
        assign port_mm_verifying[p]                   = 1'b0;
        assign port_mm_hold[p]                        = 1'b0;
        assign port_verify_fail[p]                    = 1'b0;
        assign mib_ev_valid[MIB_SRC_PORT+p]           = 1'b0;
        assign mib_ev_counter[6*(MIB_SRC_PORT+p)+:6]  = 6'd0;
        assign mib_ev_octets[16*(MIB_SRC_PORT+p)+:16] = 16'd0;
        assign ts_rx_cap[p]                           = 1'b0;
        assign ts_rx_cap_kind[p]                      = 1'b0;
        assign ts_rx_valid[p]                         = 1'b0;
        assign ts_rx_kind[p]                          = 1'b0;
        assign ts_rx_sec[48*p+:48]                    = 48'd0;
        assign ts_rx_ns[30*p+:30]                     = 30'd0;
        assign ts_tx_pending[p]                       = 1'b0;
        assign ts_tx_valid[p]                         = 1'b0;
        assign ts_tx_kind[p]                          = 1'b0;
        assign ts_tx_sec[48*p+:48]                    = 48'd0;
        assign ts_tx_ns[30*p+:30]                     = 30'd0;
      end
      assign mib_ev_port[4*(MIB_SRC_PORT+p)+:4] = p[3:0];
    end
  endgenerate

  // Trunk ports
  genvar t;
  generate
    for (t = 0; t < 2; t = t + 1) begin : g_trunk
      localparam TP = ICN_TRUNK_BASE + t;
      if (t < NUM_TRUNK) begin : g_on
        icn_trunk_port #(
            .PORT(TP)
        ) u_port (
            .clk_core             (clk_core),
            .rst_core_n           (core_rst_n),
            .init_done            (core_init_done),
            .gmii_rx_clk          (gmii_rx_clk[t]),
            .gmii_rxd             (gmii_rxd[8*t+:8]),
            .gmii_rx_dv           (gmii_rx_dv[t]),
            .gmii_rx_er           (gmii_rx_er[t]),
            .gmii_tx_clk          (gmii_tx_clk[t]),
            .gmii_gtx_clk         (gmii_gtx_clk[t]),
            .gmii_txd             (gmii_txd[8*t+:8]),
            .gmii_tx_en           (gmii_tx_en[t]),
            .gmii_tx_er           (gmii_tx_er[t]),
            .rst_rx_n             (rst_trunk_rx_n[t]),
            .rst_tx_n             (rst_trunk_tx_n[t]),
            .rx_valid             (port_rx_valid[TP]),
            .rx_data              (port_rx_data[8*TP+:8]),
            .rx_first             (port_rx_first[TP]),
            .rx_end               (port_rx_end[TP]),
            .rx_status            (port_rx_status[5*TP+:5]),
            .tx_valid             (port_tx_valid[TP]),
            .tx_ready             (port_tx_ready[TP]),
            .tx_data              (port_tx_data[8*TP+:8]),
            .tx_first             (port_tx_first[TP]),
            .tx_last              (port_tx_last[TP]),
            .tx_fcs_gen           (port_tx_fcs_gen[TP]),
            .tx_pending           (port_tx_pending[TP]),
            .ptx_valid            (port_ptx_valid[TP]),
            .ptx_ready            (port_ptx_ready[TP]),
            .ptx_data             (port_ptx_data[8*TP+:8]),
            .ptx_first            (port_ptx_first[TP]),
            .ptx_last             (port_ptx_last[TP]),
            .ptx_fcs_gen          (port_ptx_fcs_gen[TP]),
            .ptx_len              (port_ptx_len[11*TP+:11]),
            .frag_sof             (frag_sof[TP]),
            .frag_cont            (frag_cont[TP]),
            .frag_fcnt            (frag_fcnt[2*TP+:2]),
            .frag_ccnt            (frag_ccnt[2*TP+:2]),
            .frag_valid           (frag_valid[TP]),
            .frag_data            (frag_data[8*TP+:8]),
            .frag_end             (frag_end[TP]),
            .frag_final           (frag_final[TP]),
            .frag_status          (frag_status[5*TP+:5]),
            .cfg_rx_enable        (cfg_rx_enable[TP]),
            .cfg_tx_enable        (cfg_tx_enable[TP]),
            .cfg_mm_enable        (cfg_mm_enable[TP]),
            .cfg_mm_disable_verify(cfg_mm_disable_verify[TP]),
            .cfg_mm_add_frag_size (cfg_mm_add_frag_size[2*TP+:2]),
            .cfg_mm_verify_time   (cfg_mm_verify_time[7*TP+:7]),
            .cfg_mm_verify_limit  (cfg_mm_verify_limit[4*TP+:4]),
            .hold                 (port_hold[TP]),
            .tick_1ms             (tick_1ms),
            .sts_rx_in_reset      (port_rx_in_reset[TP]),
            .sts_tx_in_reset      (port_tx_in_reset[TP]),
            .sts_port_down        (port_down[TP]),
            .sts_tx_open          (port_tx_open[TP]),
            .sts_ptx_open         (port_ptx_open[TP]),
            .sts_tx_active        (port_tx_active[TP]),
            .sts_tx_pre           (port_tx_pre[TP]),
            .sts_mm_status        (port_mm_status[3*TP+:3]),
            .sts_mm_active        (port_mm_active[TP]),
            .sts_mm_verifying     (port_mm_verifying[TP]),
            .sts_mm_hold          (port_mm_hold[TP]),
            .ev_verify_fail       (port_verify_fail[TP]),
            .mib_valid            (mib_ev_valid[MIB_SRC_PORT+TP]),
            .mib_ready            (mib_ev_ready[MIB_SRC_PORT+TP]),
            .mib_counter          (mib_ev_counter[6*(MIB_SRC_PORT+TP)+:6]),
            .mib_octets           (mib_ev_octets[16*(MIB_SRC_PORT+TP)+:16]),
            .ptp_time_sec         (ptp_time_sec),
            .ptp_time_ns          (ptp_time_ns),
            .ptp_time_frac        (ptp_time_frac),
            .cfg_rx_phy_latency   (cfg_rx_phy_latency[32*TP+:32]),
            .cfg_tx_phy_latency   (cfg_tx_phy_latency[32*TP+:32]),
            .ts_rx_cap            (ts_rx_cap[TP]),
            .ts_rx_cap_kind       (ts_rx_cap_kind[TP]),
            .ts_rx_valid          (ts_rx_valid[TP]),
            .ts_rx_kind           (ts_rx_kind[TP]),
            .ts_rx_sec            (ts_rx_sec[48*TP+:48]),
            .ts_rx_ns             (ts_rx_ns[30*TP+:30]),
            .ts_tx_pending        (ts_tx_pending[TP]),
            .ts_tx_valid          (ts_tx_valid[TP]),
            .ts_tx_kind           (ts_tx_kind[TP]),
            .ts_tx_sec            (ts_tx_sec[48*TP+:48]),
            .ts_tx_ns             (ts_tx_ns[30*TP+:30])
        );
      end else begin : g_off
        assign port_rx_valid[TP]                       = 1'b0;
        assign port_rx_data[8*TP+:8]                   = 8'd0;
        assign port_rx_first[TP]                       = 1'b0;
        assign port_rx_end[TP]                         = 1'b0;
        assign port_rx_status[5*TP+:5]                 = 5'd0;
        assign port_tx_ready[TP]                       = 1'b1;
        assign port_ptx_ready[TP]                      = 1'b1;
        assign frag_sof[TP]                            = 1'b0;
        assign frag_cont[TP]                           = 1'b0;
        assign frag_fcnt[2*TP+:2]                      = 2'd0;
        assign frag_ccnt[2*TP+:2]                      = 2'd0;
        assign frag_valid[TP]                          = 1'b0;
        assign frag_data[8*TP+:8]                      = 8'd0;
        assign frag_end[TP]                            = 1'b0;
        assign frag_final[TP]                          = 1'b0;
        assign frag_status[5*TP+:5]                    = 5'd0;
        // an absent port reads as held in reset
        assign port_rx_in_reset[TP]                    = 1'b1;
        assign port_tx_in_reset[TP]                    = 1'b1;
        assign port_down[TP]                           = 1'b1;
        assign port_tx_open[TP]                        = 1'b0;
        assign port_ptx_open[TP]                       = 1'b0;
        assign port_tx_active[TP]                      = 1'b0;
        assign port_tx_pre[TP]                         = 1'b0;
        assign port_mm_status[3*TP+:3]                 = 3'd0;
        assign port_mm_active[TP]                      = 1'b0;
        assign port_mm_verifying[TP]                   = 1'b0;
        assign port_mm_hold[TP]                        = 1'b0;
        assign port_verify_fail[TP]                    = 1'b0;
        assign mib_ev_valid[MIB_SRC_PORT+TP]           = 1'b0;
        assign mib_ev_counter[6*(MIB_SRC_PORT+TP)+:6]  = 6'd0;
        assign mib_ev_octets[16*(MIB_SRC_PORT+TP)+:16] = 16'd0;
        assign ts_rx_cap[TP]                           = 1'b0;
        assign ts_rx_cap_kind[TP]                      = 1'b0;
        assign ts_rx_valid[TP]                         = 1'b0;
        assign ts_rx_kind[TP]                          = 1'b0;
        assign ts_rx_sec[48*TP+:48]                    = 48'd0;
        assign ts_rx_ns[30*TP+:30]                     = 30'd0;
        assign ts_tx_pending[TP]                       = 1'b0;
        assign ts_tx_valid[TP]                         = 1'b0;
        assign ts_tx_kind[TP]                          = 1'b0;
        assign ts_tx_sec[48*TP+:48]                    = 48'd0;
        assign ts_tx_ns[30*TP+:30]                     = 30'd0;
      end
      // trunks have no receive or transmit guard
      assign port_rx_cut[TP] = 1'b0;
      assign port_tx_cut[TP] = 1'b0;
      assign mib_ev_port[4*(MIB_SRC_PORT+TP)+:4] = TP[3:0];
    end
  endgenerate

  // Reassembly of the line ports' preemptable frames
  icn_reassembly #(
      .NUM_PORTS(NL),
      .PRESENT  (PORT_PRESENT[NL-1:0])
  ) u_reassembly (
      .clk        (clk_core),
      .rst_n      (core_rst_n),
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
      .mib_valid  (mib_ev_valid[MIB_SRC_REASM]),
      .mib_ready  (mib_ev_ready[MIB_SRC_REASM]),
      .mib_port   (mib_ev_port[4*MIB_SRC_REASM+:4]),
      .mib_counter(mib_ev_counter[6*MIB_SRC_REASM+:6]),
      .mib_octets (mib_ev_octets[16*MIB_SRC_REASM+:16])
  );

  // Host port
  icn_host u_host (
      .clk          (clk_core),
      .rst_n        (core_rst_n),
      .init_done    (core_init_done),
      .rx_valid     (port_rx_valid[ICN_HOST_PORT]),
      .rx_data      (port_rx_data[8*ICN_HOST_PORT+:8]),
      .rx_first     (port_rx_first[ICN_HOST_PORT]),
      .rx_end       (port_rx_end[ICN_HOST_PORT]),
      .rx_status    (port_rx_status[5*ICN_HOST_PORT+:5]),
      .rx_dir_mask  (host_rx_dir_mask),
      .rx_dir_class (host_rx_dir_class),
      .rx_ts_req    (host_ts_req),
      .rx_slot_free (host_slot_free),
      .tx_valid     (port_tx_valid[ICN_HOST_PORT]),
      .tx_ready     (port_tx_ready[ICN_HOST_PORT]),
      .tx_data      (port_tx_data[8*ICN_HOST_PORT+:8]),
      .tx_first     (port_tx_first[ICN_HOST_PORT]),
      .tx_last      (port_tx_last[ICN_HOST_PORT]),
      .tx_fcs_gen   (port_tx_fcs_gen[ICN_HOST_PORT]),
      .tx_inport    (port_tx_inport[4*ICN_HOST_PORT+:4]),
      .cfg_req      (cfg_req[6]),
      .cfg_we       (cfg_we),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_ack      (cfg_ack[6]),
      .cfg_rdata    (cfg_rdata[6*32+:32]),
      .cfg_err      (cfg_err[6]),
      .irq_host_rx  (irq_host_rx),
      .irq_host_tx  (irq_host_tx),
      .cfg_rx_enable(cfg_rx_enable[ICN_HOST_PORT]),
      .cfg_tx_enable(cfg_tx_enable[ICN_HOST_PORT]),
      .sts_rx_ready (host_rx_ready),
      .sts_port_down(port_down[ICN_HOST_PORT]),
      .ev_down      (host_down)
  );

  // The host port has no merge sublayer, so its preemptable path is closed
  assign port_rx_cut[ICN_HOST_PORT]       = 1'b0;
  assign port_tx_cut[ICN_HOST_PORT]       = 1'b0;
  assign port_rx_in_reset[ICN_HOST_PORT]  = 1'b0;
  assign port_tx_in_reset[ICN_HOST_PORT]  = 1'b0;
  assign port_tx_open[ICN_HOST_PORT]      = 1'b1;
  assign port_ptx_open[ICN_HOST_PORT]     = 1'b0;
  assign port_tx_pre[ICN_HOST_PORT]       = 1'b0;
  assign port_mm_active[ICN_HOST_PORT]    = 1'b0;
  assign port_mm_verifying[ICN_HOST_PORT] = 1'b0;

  // Writers, readers and schedulers of every present port. A line port has a second writer and
  // reader on client PB + p, fed by its reassembly context and feeding its merge sublayer.
  // only the host writer carries a directed mask and class, and only the host port waits for
  // a writer's event slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NC*15-1:0] post_dir_mask;
  wire [ NC*3-1:0] post_dir_class;
  wire [   NC-1:0] wr_slot_free;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (p = 0; p < NP; p = p + 1) begin : g_path
      localparam IS_LINE = (p < NL);
      if (PORT_PRESENT[p]) begin : g_on
        wire        exp_sel_valid;
        wire        exp_sel_ready;
        wire [ 2:0] exp_sel_class;
        wire        pre_sel_valid;
        wire        pre_sel_ready;
        wire [ 2:0] pre_sel_class;
        wire        exp_busy;
        wire        pre_busy;
        // the express path has no use for the wire length, which the merge sublayer needs
        // only on the preemptable path
        /* verilator lint_off UNUSEDSIGNAL */
        wire [10:0] exp_tx_len;
        /* verilator lint_on UNUSEDSIGNAL */

        icn_bqm_writer #(
            .PORT(p)
        ) u_writer (
            .clk           (clk_core),
            .rst_n         (core_rst_n),
            .rx_valid      (port_rx_valid[p]),
            .rx_data       (port_rx_data[8*p+:8]),
            .rx_first      (port_rx_first[p]),
            .rx_end        (port_rx_end[p]),
            .rx_status     (port_rx_status[5*p+:5]),
            .rx_dir_mask   ((p == ICN_HOST_PORT) ? host_rx_dir_mask : 15'd0),
            .rx_dir_class  ((p == ICN_HOST_PORT) ? host_rx_dir_class : 3'd0),
            .buf_req       (wr_buf_req[p]),
            .buf_addr      (wr_buf_addr[15*p+:15]),
            .buf_wdata     (wr_buf_wdata[64*p+:64]),
            .buf_gnt       (wr_buf_gnt[p]),
            .alloc_req     (alloc_req[p]),
            .alloc_gnt     (alloc_gnt[p]),
            .alloc_cell    (alloc_cell),
            .link_wr_req   (link_wr_req[p]),
            .link_wr_cell  (link_wr_cell[11*p+:11]),
            .link_wr_next  (link_wr_next[11*p+:11]),
            .link_wr_gnt   (link_wr_gnt[p]),
            .post_valid    (post_valid[p]),
            .post_ready    (post_ready[p]),
            .post_cell     (post_cell[11*p+:11]),
            .post_dir_mask (post_dir_mask[15*p+:15]),
            .post_dir_class(post_dir_class[3*p+:3]),
            .done_valid    (hdr_done_valid && (hdr_done_client == p[4:0])),
            .done_cell     (hdr_done_cell),
            .ev_valid      (ev_valid[p]),
            .ev_ready      (ev_ready[p]),
            .ev_head       (ev_head[11*p+:11]),
            .ev_tail       (ev_tail[11*p+:11]),
            .ev_len        (ev_len[11*p+:11]),
            .ev_cells      (ev_cells[4*p+:4]),
            .ev_status     (ev_status[5*p+:5]),
            .ev_sa         (ev_sa[48*p+:48]),
            .ev_slot_free  (wr_slot_free[p]),
            .head_valid    (wr_head_valid[p]),
            .head_cell     (wr_head_cell[11*p+:11])
        );

        icn_sched #(
            .PORT(p)
        ) u_sched (
            .clk             (clk_core),
            .rst_n           (core_rst_n),
            .q_nonempty      (q_nonempty[8*p+:8]),
            .q_head_valid    (q_head_valid[8*p+:8]),
            .q_head_len      (q_head_len[88*p+:88]),
            .preempt_mask    (IS_LINE ? cfg_preempt[8*(p%NL)+:8] : 8'h00),
            .add_frag_size   (IS_LINE ? cfg_mm_add_frag_size[2*(p%NL)+:2] : 2'd0),
            .rtag_insert     (rtag_insert[p]),
            .port_down       (port_down[p]),
            .sts_tx_open     (port_tx_open[p]),
            .sts_ptx_open    (port_ptx_open[p]),
            .sts_mm_active   (port_mm_active[p]),
            .sts_mm_verifying(port_mm_verifying[p]),
            .sts_tx_active   (port_tx_active[p]),
            .sts_tx_pre      (port_tx_pre[p]),
            .hold            (port_hold[p]),
            .ptp_time_sec    (ptp_time_sec),
            .ptp_time_ns     (ptp_time_ns),
            .time_step       (time_step),
            .cfg_req         (sch_cfg_req[p]),
            .cfg_we          (sch_cfg_we),
            .cfg_addr        (sch_cfg_addr),
            .cfg_wdata       (sch_cfg_wdata),
            .cfg_ack         (sch_cfg_ack[p]),
            .cfg_rdata       (sch_cfg_rdata[32*p+:32]),
            .cfg_err         (sch_cfg_err[p]),
            .irq_gate_change (sch_gate_change[p]),
            .irq_gate_error  (sch_gate_error[p]),
            .overrun         (sch_overrun[p]),
            .exp_sel_valid   (exp_sel_valid),
            .exp_sel_ready   (exp_sel_ready),
            .exp_sel_class   (exp_sel_class),
            .exp_busy        (exp_busy),
            .pre_sel_valid   (pre_sel_valid),
            .pre_sel_ready   (pre_sel_ready),
            .pre_sel_class   (pre_sel_class),
            .pre_busy        (pre_busy)
        );

        icn_bqm_reader #(
            .PORT(p)
        ) u_reader (
            .clk        (clk_core),
            .rst_n      (core_rst_n),
            .sel_valid  (exp_sel_valid),
            .sel_ready  (exp_sel_ready),
            .sel_class  (exp_sel_class),
            .deq_valid  (deq_valid[p]),
            .deq_class  (deq_class[3*p+:3]),
            .deq_ready  (deq_ready[p]),
            .deq_rvalid (deq_rvalid[p]),
            .deq_empty  (deq_empty),
            .deq_head   (deq_head),
            .fi_req     (rd_fi_req[p]),
            .fi_cell    (rd_fi_cell[11*p+:11]),
            .fi_gnt     (rd_fi_gnt[p]),
            .fi_rvalid  (rd_fi_rvalid[p]),
            .fi_hdr     (fi_rd_hdr),
            .fi_len     (fi_rd_len),
            .fi_gen     (fi_rd_gen),
            .buf_req    (rd_buf_req[p]),
            .buf_addr   (rd_buf_addr[15*p+:15]),
            .buf_gnt    (rd_buf_gnt[p]),
            .buf_rvalid (rd_buf_rvalid[p]),
            .buf_rdata  (buf_rdata),
            .link_req   (link_rd_req[p]),
            .link_cell  (link_rd_cell[11*p+:11]),
            .link_gnt   (link_rd_gnt[p]),
            .link_rvalid(link_rd_rvalid[p]),
            .link_next  (link_rd_next),
            .rel_valid  (rel_valid[p]),
            .rel_ready  (rel_ready[p]),
            .rel_head   (rel_head[11*p+:11]),
            .tx_valid   (port_tx_valid[p]),
            .tx_ready   (port_tx_ready[p]),
            .tx_data    (port_tx_data[8*p+:8]),
            .tx_first   (port_tx_first[p]),
            .tx_last    (port_tx_last[p]),
            .tx_fcs_gen (port_tx_fcs_gen[p]),
            .tx_inport  (port_tx_inport[4*p+:4]),
            .tx_len     (exp_tx_len),
            .tx_head    (port_tx_head[11*p+:11]),
            .cfg_rtag_insert(rtag_insert[p]),
            .cfg_rtag_remove(rtag_remove[p]),
            .busy       (exp_busy)
        );

        if (IS_LINE) begin : g_pre
          localparam C = PB + p;
          // the ingress port is for the host port only
          /* verilator lint_off UNUSEDSIGNAL */
          wire [3:0] pre_tx_inport;
          /* verilator lint_on UNUSEDSIGNAL */

          assign port_tx_pending[p] = exp_sel_valid || exp_busy;

          icn_bqm_writer #(
              .PORT(p)
          ) u_pre_writer (
              .clk           (clk_core),
              .rst_n         (core_rst_n),
              .rx_valid      (prx_valid[p]),
              .rx_data       (prx_data[8*p+:8]),
              .rx_first      (prx_first[p]),
              .rx_end        (prx_end[p]),
              .rx_status     (prx_status[5*p+:5]),
              .rx_dir_mask   (15'd0),
              .rx_dir_class  (3'd0),
              .buf_req       (wr_buf_req[C]),
              .buf_addr      (wr_buf_addr[15*C+:15]),
              .buf_wdata     (wr_buf_wdata[64*C+:64]),
              .buf_gnt       (wr_buf_gnt[C]),
              .alloc_req     (alloc_req[C]),
              .alloc_gnt     (alloc_gnt[C]),
              .alloc_cell    (alloc_cell),
              .link_wr_req   (link_wr_req[C]),
              .link_wr_cell  (link_wr_cell[11*C+:11]),
              .link_wr_next  (link_wr_next[11*C+:11]),
              .link_wr_gnt   (link_wr_gnt[C]),
              .post_valid    (post_valid[C]),
              .post_ready    (post_ready[C]),
              .post_cell     (post_cell[11*C+:11]),
              .post_dir_mask (post_dir_mask[15*C+:15]),
              .post_dir_class(post_dir_class[3*C+:3]),
              .done_valid    (hdr_done_valid && (hdr_done_client == C[4:0])),
              .done_cell     (hdr_done_cell),
              .ev_valid      (ev_valid[C]),
              .ev_ready      (ev_ready[C]),
              .ev_head       (ev_head[11*C+:11]),
              .ev_tail       (ev_tail[11*C+:11]),
              .ev_len        (ev_len[11*C+:11]),
              .ev_cells      (ev_cells[4*C+:4]),
              .ev_status     (ev_status[5*C+:5]),
              .ev_sa         (ev_sa[48*C+:48]),
              .ev_slot_free  (wr_slot_free[C]),
              .head_valid    (wr_head_valid[C]),
              .head_cell     (wr_head_cell[11*C+:11])
          );

          icn_bqm_reader #(
              .PORT(p)
          ) u_pre_reader (
              .clk        (clk_core),
              .rst_n      (core_rst_n),
              .sel_valid  (pre_sel_valid),
              .sel_ready  (pre_sel_ready),
              .sel_class  (pre_sel_class),
              .deq_valid  (deq_valid[C]),
              .deq_class  (deq_class[3*C+:3]),
              .deq_ready  (deq_ready[C]),
              .deq_rvalid (deq_rvalid[C]),
              .deq_empty  (deq_empty),
              .deq_head   (deq_head),
              .fi_req     (rd_fi_req[C]),
              .fi_cell    (rd_fi_cell[11*C+:11]),
              .fi_gnt     (rd_fi_gnt[C]),
              .fi_rvalid  (rd_fi_rvalid[C]),
              .fi_hdr     (fi_rd_hdr),
              .fi_len     (fi_rd_len),
              .fi_gen     (fi_rd_gen),
              .buf_req    (rd_buf_req[C]),
              .buf_addr   (rd_buf_addr[15*C+:15]),
              .buf_gnt    (rd_buf_gnt[C]),
              .buf_rvalid (rd_buf_rvalid[C]),
              .buf_rdata  (buf_rdata),
              .link_req   (link_rd_req[C]),
              .link_cell  (link_rd_cell[11*C+:11]),
              .link_gnt   (link_rd_gnt[C]),
              .link_rvalid(link_rd_rvalid[C]),
              .link_next  (link_rd_next),
              .rel_valid  (rel_valid[C]),
              .rel_ready  (rel_ready[C]),
              .rel_head   (rel_head[11*C+:11]),
              .tx_valid   (port_ptx_valid[p]),
              .tx_ready   (port_ptx_ready[p]),
              .tx_data    (port_ptx_data[8*p+:8]),
              .tx_first   (port_ptx_first[p]),
              .tx_last    (port_ptx_last[p]),
              .tx_fcs_gen (port_ptx_fcs_gen[p]),
              .tx_inport  (pre_tx_inport),
              .tx_len     (port_ptx_len[11*p+:11]),
              .tx_head    (port_ptx_head[11*p+:11]),
              .cfg_rtag_insert(rtag_insert[p]),
              .cfg_rtag_remove(rtag_remove[p]),
              .busy       (pre_busy)
          );
        end else begin : g_host
          // the host port's transmit is busy while its reader holds a frame, and it has no
          // preemptable reader
          /* verilator lint_off UNUSEDSIGNAL */
          wire unused_pre = pre_sel_valid || (|pre_sel_class);
          /* verilator lint_on UNUSEDSIGNAL */
          assign pre_sel_ready     = 1'b0;
          assign pre_busy          = 1'b0;
          assign port_tx_active[p] = exp_busy;
        end
      end else begin : g_off
        assign wr_buf_req[p]           = 1'b0;
        assign wr_buf_addr[15*p+:15]   = 15'd0;
        assign wr_buf_wdata[64*p+:64]  = 64'd0;
        assign alloc_req[p]            = 1'b0;
        assign link_wr_req[p]          = 1'b0;
        assign link_wr_cell[11*p+:11]  = 11'd0;
        assign link_wr_next[11*p+:11]  = 11'd0;
        assign post_valid[p]           = 1'b0;
        assign post_cell[11*p+:11]     = 11'd0;
        assign post_dir_mask[15*p+:15] = 15'd0;
        assign post_dir_class[3*p+:3]  = 3'd0;
        assign wr_slot_free[p]         = 1'b0;
        assign wr_head_valid[p]        = 1'b0;
        assign wr_head_cell[11*p+:11]  = 11'd0;
        assign port_tx_head[11*p+:11]  = 11'd0;
        assign ev_valid[p]             = 1'b0;
        assign ev_head[11*p+:11]       = 11'd0;
        assign ev_tail[11*p+:11]       = 11'd0;
        assign ev_len[11*p+:11]        = 11'd0;
        assign ev_cells[4*p+:4]        = 4'd0;
        assign ev_status[5*p+:5]       = 5'd0;
        assign ev_sa[48*p+:48]         = 48'd0;
        assign deq_valid[p]            = 1'b0;
        assign deq_class[3*p+:3]       = 3'd0;
        assign rd_fi_req[p]            = 1'b0;
        assign rd_fi_cell[11*p+:11]    = 11'd0;
        assign rd_buf_req[p]           = 1'b0;
        assign rd_buf_addr[15*p+:15]   = 15'd0;
        assign link_rd_req[p]          = 1'b0;
        assign link_rd_cell[11*p+:11]  = 11'd0;
        assign rel_valid[p]            = 1'b0;
        assign rel_head[11*p+:11]      = 11'd0;
        assign port_tx_valid[p]        = 1'b0;
        assign port_tx_data[8*p+:8]    = 8'd0;
        assign port_tx_first[p]        = 1'b0;
        assign port_tx_last[p]         = 1'b0;
        assign port_tx_fcs_gen[p]      = 1'b0;
        assign port_tx_inport[4*p+:4]  = 4'd0;
        assign port_hold[p]            = 1'b0;
        assign sch_cfg_ack[p]          = 1'b0;
        assign sch_cfg_rdata[32*p+:32] = 32'd0;
        assign sch_cfg_err[p]          = 1'b0;
        assign sch_gate_change[p]      = 1'b0;
        assign sch_gate_error[p]       = 1'b0;
        assign sch_overrun[p]          = 1'b0;

        if (IS_LINE) begin : g_pre_off
          localparam C = PB + p;
          assign wr_buf_req[C]           = 1'b0;
          assign wr_buf_addr[15*C+:15]   = 15'd0;
          assign wr_buf_wdata[64*C+:64]  = 64'd0;
          assign alloc_req[C]            = 1'b0;
          assign link_wr_req[C]          = 1'b0;
          assign link_wr_cell[11*C+:11]  = 11'd0;
          assign link_wr_next[11*C+:11]  = 11'd0;
          assign post_valid[C]           = 1'b0;
          assign post_cell[11*C+:11]     = 11'd0;
          assign post_dir_mask[15*C+:15] = 15'd0;
          assign post_dir_class[3*C+:3]  = 3'd0;
          assign wr_slot_free[C]         = 1'b0;
          assign wr_head_valid[C]        = 1'b0;
          assign wr_head_cell[11*C+:11]  = 11'd0;
          assign port_ptx_head[11*p+:11] = 11'd0;
          assign port_tx_pending[p]      = 1'b0;
          assign ev_valid[C]             = 1'b0;
          assign ev_head[11*C+:11]       = 11'd0;
          assign ev_tail[11*C+:11]       = 11'd0;
          assign ev_len[11*C+:11]        = 11'd0;
          assign ev_cells[4*C+:4]        = 4'd0;
          assign ev_status[5*C+:5]       = 5'd0;
          assign ev_sa[48*C+:48]         = 48'd0;
          assign deq_valid[C]            = 1'b0;
          assign deq_class[3*C+:3]       = 3'd0;
          assign rd_fi_req[C]            = 1'b0;
          assign rd_fi_cell[11*C+:11]    = 11'd0;
          assign rd_buf_req[C]           = 1'b0;
          assign rd_buf_addr[15*C+:15]   = 15'd0;
          assign link_rd_req[C]          = 1'b0;
          assign link_rd_cell[11*C+:11]  = 11'd0;
          assign rel_valid[C]            = 1'b0;
          assign rel_head[11*C+:11]      = 11'd0;
          assign port_ptx_valid[p]       = 1'b0;
          assign port_ptx_data[8*p+:8]   = 8'd0;
          assign port_ptx_first[p]       = 1'b0;
          assign port_ptx_last[p]        = 1'b0;
          assign port_ptx_fcs_gen[p]     = 1'b0;
          assign port_ptx_len[11*p+:11]  = 11'd0;
        end
      end
    end
  endgenerate

  assign host_post_mask  = post_dir_mask[15*ICN_HOST_PORT+:15];
  assign host_post_class = post_dir_class[3*ICN_HOST_PORT+:3];
  assign host_slot_free  = wr_slot_free[ICN_HOST_PORT];

  // Scheduled-traffic region: the port blocks of the schedulers
  icn_sched_regs #(
      .PORT_PRESENT(PORT_PRESENT)
  ) u_sched_regs (
      .clk            (clk_core),
      .rst_n          (core_rst_n),
      .cfg_req        (cfg_req[8]),
      .cfg_we         (cfg_we),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_ack        (cfg_ack[8]),
      .cfg_rdata      (cfg_rdata[8*32+:32]),
      .cfg_err        (cfg_err[8]),
      .sch_cfg_req    (sch_cfg_req),
      .sch_cfg_we     (sch_cfg_we),
      .sch_cfg_addr   (sch_cfg_addr),
      .sch_cfg_wdata  (sch_cfg_wdata),
      .sch_cfg_ack    (sch_cfg_ack),
      .sch_cfg_rdata  (sch_cfg_rdata),
      .sch_cfg_err    (sch_cfg_err),
      .sch_gate_change(sch_gate_change),
      .sch_gate_error (sch_gate_error),
      .sch_overrun    (sch_overrun),
      .irq_gate_change(irq_gate_change),
      .irq_gate_error (irq_gate_error),
      .mib_valid      (mib_ev_valid[MIB_SRC_SCHED]),
      .mib_ready      (mib_ev_ready[MIB_SRC_SCHED]),
      .mib_port       (mib_ev_port[4*MIB_SRC_SCHED+:4]),
      .mib_counter    (mib_ev_counter[6*MIB_SRC_SCHED+:6]),
      .mib_octets     (mib_ev_octets[16*MIB_SRC_SCHED+:16])
  );

  // Buffer and queue manager
  icn_bqm #(
      .BUF_CELLS(BUF_CELLS),
      .NUM_DESC (NUM_DESC)
  ) u_bqm (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .init_done     (bqm_init_done),
      .wr_buf_req    (wr_buf_req),
      .wr_buf_addr   (wr_buf_addr),
      .wr_buf_wdata  (wr_buf_wdata),
      .wr_buf_gnt    (wr_buf_gnt),
      .rd_buf_req    (rd_buf_req),
      .rd_buf_addr   (rd_buf_addr),
      .rd_buf_gnt    (rd_buf_gnt),
      .rd_buf_rvalid (rd_buf_rvalid),
      .hdr_buf_req   (hdr_buf_req),
      .hdr_buf_addr  (hdr_buf_addr),
      .hdr_buf_gnt   (hdr_buf_gnt),
      .hdr_buf_rvalid(hdr_buf_rvalid),
      .buf_rdata     (buf_rdata),
      .alloc_req     (alloc_req),
      .alloc_gnt     (alloc_gnt),
      .alloc_cell    (alloc_cell),
      .link_wr_req   (link_wr_req),
      .link_wr_cell  (link_wr_cell),
      .link_wr_next  (link_wr_next),
      .link_wr_gnt   (link_wr_gnt),
      .link_rd_req   (link_rd_req),
      .link_rd_cell  (link_rd_cell),
      .link_rd_gnt   (link_rd_gnt),
      .link_rd_rvalid(link_rd_rvalid),
      .link_rd_next  (link_rd_next),
      .fi_hdr_valid  (fi_hdr_valid),
      .fi_hdr_ready  (fi_hdr_ready),
      .fi_hdr_cell   (fi_hdr_cell),
      .fi_hdr_data   (fi_hdr_data),
      .fe_fi_req     (fe_fi_req),
      .fe_fi_cell    (fe_fi_cell),
      .fe_fi_gnt     (fe_fi_gnt),
      .fe_fi_rvalid  (fe_fi_rvalid),
      .rd_fi_req     (rd_fi_req),
      .rd_fi_cell    (rd_fi_cell),
      .rd_fi_gnt     (rd_fi_gnt),
      .rd_fi_rvalid  (rd_fi_rvalid),
      .fi_rd_hdr     (fi_rd_hdr),
      .fi_rd_len     (fi_rd_len),
      .fi_rd_gen     (fi_rd_gen),
      .adm_valid     (adm_valid),
      .adm_ready     (adm_ready),
      .adm_mask      (adm_mask),
      .adm_class     (adm_class),
      .adm_cells     (adm_cells),
      .adm_len       (adm_len),
      .adm_rvalid    (adm_rvalid),
      .adm_accept    (adm_accept),
      .adm_nodesc    (adm_nodesc),
      .adm_maxsdu    (adm_maxsdu),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq_head      (enq_head),
      .enq_tail      (enq_tail),
      .enq_len       (enq_len),
      .enq_class     (enq_class),
      .enq_mask      (enq_mask),
      .enq_gen       (enq_gen),
      .enq_seq       (enq_seq),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_head     (free_head),
      .free_tail     (free_tail),
      .free_cells    (free_cells),
      .q_nonempty    (q_nonempty),
      .q_head_len    (q_head_len),
      .q_head_valid  (q_head_valid),
      .deq_valid     (deq_valid),
      .deq_class     (deq_class),
      .deq_ready     (deq_ready),
      .deq_rvalid    (deq_rvalid),
      .deq_empty     (deq_empty),
      .deq_head      (deq_head),
      .rel_valid     (rel_valid),
      .rel_head      (rel_head),
      .rel_ready     (rel_ready),
      .flush_port    (port_down),
      .cfg_req       (cfg_req[5]),
      .cfg_we        (cfg_we),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ack       (cfg_ack[5]),
      .cfg_rdata     (cfg_rdata[5*32+:32]),
      .cfg_err       (cfg_err[5]),
      .mib_valid     (mib_ev_valid[MIB_SRC_BQM]),
      .mib_ready     (mib_ev_ready[MIB_SRC_BQM]),
      .mib_port      (mib_ev_port[4*MIB_SRC_BQM+:4]),
      .mib_counter   (mib_ev_counter[6*MIB_SRC_BQM+:6]),
      .mib_octets    (mib_ev_octets[16*MIB_SRC_BQM+:16])
  );

  // Header pipeline
  icn_hdr #(
      .SID_ENTRIES (SID_ENTRIES),
      .FRER_FUNCS  (FRER_FUNCS),
      .PORT_PRESENT(PORT_PRESENT)
  ) u_hdr (
      .clk             (clk_core),
      .rst_n           (core_rst_n),
      .post_valid      (post_valid),
      .post_ready      (post_ready),
      .post_cell       (post_cell),
      .host_dir_mask   (host_post_mask),
      .host_dir_class  (host_post_class),
      .buf_req         (hdr_buf_req),
      .buf_addr        (hdr_buf_addr),
      .buf_gnt         (hdr_buf_gnt),
      .buf_rvalid      (hdr_buf_rvalid),
      .buf_rdata       (buf_rdata),
      .vlan_rd_valid   (vlan_rd_valid),
      .vlan_rd_vid     (vlan_rd_vid),
      .vlan_rd_rvalid  (vlan_rd_rvalid),
      .vlan_rd_members (vlan_rd_members),
      .vlan_rd_untagged(vlan_rd_untagged),
      .vlan_rd_learn   (vlan_rd_learn),
      .fdb_lu_valid    (fdb_lu_valid),
      .fdb_lu_ready    (fdb_lu_ready),
      .fdb_lu_mac      (fdb_lu_mac),
      .fdb_lu_vid      (fdb_lu_vid),
      .fdb_lu_rvalid   (fdb_lu_rvalid),
      .fdb_lu_hit      (fdb_lu_hit),
      .fdb_lu_ports    (fdb_lu_ports),
      .fi_valid        (fi_hdr_valid),
      .fi_ready        (fi_hdr_ready),
      .fi_cell         (fi_hdr_cell),
      .fi_data         (fi_hdr_data),
      .done_valid      (hdr_done_valid),
      .done_cell       (hdr_done_cell),
      .done_client     (hdr_done_client),
      .cfg_sid_req     (cfg_req[10]),
      .cfg_sid_we      (cfg_we),
      .cfg_sid_addr    (cfg_addr),
      .cfg_sid_wdata   (cfg_wdata),
      .cfg_sid_ack     (cfg_ack[10]),
      .cfg_sid_rdata   (cfg_rdata[10*32+:32]),
      .cfg_sid_err     (cfg_err[10]),
      .cfg_rx_enable   (cfg_rx_enable),
      .cfg_pvid        (cfg_pvid),
      .cfg_default_pcp (cfg_default_pcp),
      .cfg_pcp_map     (cfg_pcp_map)
  );

  // Forwarding tables
  icn_fwd #(
      .FDB_ENTRIES(FDB_ENTRIES)
  ) u_fwd (
      .clk             (clk_core),
      .rst_n           (core_rst_n),
      .init_done       (fwd_init_done),
      .walk_done       (core_init_done),
      .vlan_rd_valid   (vlan_rd_valid),
      .vlan_rd_vid     (vlan_rd_vid),
      .vlan_rd_rvalid  (vlan_rd_rvalid),
      .vlan_rd_members (vlan_rd_members),
      .vlan_rd_untagged(vlan_rd_untagged),
      .vlan_rd_learn   (vlan_rd_learn),
      .fdb_lu_valid    (fdb_lu_valid),
      .fdb_lu_ready    (fdb_lu_ready),
      .fdb_lu_mac      (fdb_lu_mac),
      .fdb_lu_vid      (fdb_lu_vid),
      .fdb_lu_rvalid   (fdb_lu_rvalid),
      .fdb_lu_hit      (fdb_lu_hit),
      .fdb_lu_ports    (fdb_lu_ports),
      .learn_valid     (learn_valid),
      .learn_ready     (learn_ready),
      .learn_mac       (learn_mac),
      .learn_vid       (learn_vid),
      .learn_port      (learn_port),
      .cfg_fdb_req     (cfg_req[3]),
      .cfg_vlan_req    (cfg_req[4]),
      .cfg_we          (cfg_we),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_fdb_ack     (cfg_ack[3]),
      .cfg_fdb_rdata   (cfg_rdata[3*32+:32]),
      .cfg_fdb_err     (cfg_err[3]),
      .cfg_vlan_ack    (cfg_ack[4]),
      .cfg_vlan_rdata  (cfg_rdata[4*32+:32]),
      .cfg_vlan_err    (cfg_err[4]),
      .irq_fdb_done    (irq_fdb_done),
      .irq_learn_full  (irq_learn_full),
      .mib_valid       (mib_ev_valid[MIB_SRC_FWD]),
      .mib_ready       (mib_ev_ready[MIB_SRC_FWD]),
      .mib_port        (mib_ev_port[4*MIB_SRC_FWD+:4]),
      .mib_counter     (mib_ev_counter[6*MIB_SRC_FWD+:6]),
      .mib_octets      (mib_ev_octets[16*MIB_SRC_FWD+:16])
  );

  // Frame-end pipeline
  icn_fe u_fe (
      .clk        (clk_core),
      .rst_n      (core_rst_n),
      .ev_valid   (ev_valid),
      .ev_ready   (ev_ready),
      .ev_head    (ev_head),
      .ev_tail    (ev_tail),
      .ev_len     (ev_len),
      .ev_cells   (ev_cells),
      .ev_status  (ev_status),
      .ev_sa      (ev_sa),
      .fi_req     (fe_fi_req),
      .fi_cell    (fe_fi_cell),
      .fi_gnt     (fe_fi_gnt),
      .fi_rvalid  (fe_fi_rvalid),
      .fi_hdr     (fi_rd_hdr),
      .learn_valid(learn_valid),
      .learn_ready(learn_ready),
      .learn_mac  (learn_mac),
      .learn_vid  (learn_vid),
      .learn_port (learn_port),
      .adm_valid  (adm_valid),
      .adm_ready  (adm_ready),
      .adm_mask   (adm_mask),
      .adm_class  (adm_class),
      .adm_cells  (adm_cells),
      .adm_len    (adm_len),
      .adm_rvalid (adm_rvalid),
      .adm_accept (adm_accept),
      .adm_nodesc (adm_nodesc),
      .adm_maxsdu (adm_maxsdu),
      .enq_valid  (enq_valid),
      .enq_ready  (enq_ready),
      .enq_head   (enq_head),
      .enq_tail   (enq_tail),
      .enq_len    (enq_len),
      .enq_class  (enq_class),
      .enq_mask   (enq_mask),
      .enq_gen    (enq_gen),
      .enq_seq    (enq_seq),
      .qc_valid   (qc_valid),
      .qc_ready   (qc_ready),
      .qc_stream  (qc_stream),
      .qc_handle  (qc_handle),
      .qc_pcp     (qc_pcp),
      .qc_dei     (qc_dei),
      .qc_len     (qc_len),
      .qc_port    (qc_port),
      .qc_trap    (qc_trap),
      .qc_res_valid(qc_res_valid),
      .qc_res_drop(qc_res_drop),
      .qc_res_reason(qc_res_reason),
      .qc_res_remap(qc_res_remap),
      .qc_res_class(qc_res_class),
      .fr_valid   (fr_valid),
      .fr_ready   (fr_ready),
      .fr_handle  (fr_handle),
      .fr_rtag    (fr_rtag),
      .fr_seq     (fr_seq),
      .fr_adm_valid(fr_adm_valid),
      .fr_adm_any (fr_adm_any),
      .fr_res_valid(fr_res_valid),
      .fr_res_pass(fr_res_pass),
      .fr_res_rogue(fr_res_rogue),
      .fr_res_gen (fr_res_gen),
      .fr_res_seq (fr_res_seq),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_head  (free_head),
      .free_tail  (free_tail),
      .free_cells (free_cells),
      .port_down  (port_down),
      .host_down  (host_down),
      .mib_valid  (mib_ev_valid[MIB_SRC_FE]),
      .mib_ready  (mib_ev_ready[MIB_SRC_FE]),
      .mib_port   (mib_ev_port[4*MIB_SRC_FE+:4]),
      .mib_counter(mib_ev_counter[6*MIB_SRC_FE+:6]),
      .mib_octets (mib_ev_octets[16*MIB_SRC_FE+:16])
  );

  // Stream filtering and policing
  icn_qci #(
      .FILTERS   (QCI_FILTERS),
      .GATES     (QCI_GATES),
      .METERS    (QCI_METERS),
      .FRER_FUNCS(FRER_FUNCS)
  ) u_qci (
      .clk          (clk_core),
      .rst_n        (core_rst_n),
      .init_done    (qci_init_done),
      .ptp_time_sec (ptp_time_sec),
      .ptp_time_ns  (ptp_time_ns),
      .time_step    (time_step),
      .cfg_pcp_map  (cfg_pcp_map),
      .qc_valid     (qc_valid),
      .qc_ready     (qc_ready),
      .qc_stream    (qc_stream),
      .qc_handle    (qc_handle),
      .qc_pcp       (qc_pcp),
      .qc_dei       (qc_dei),
      .qc_len       (qc_len),
      .qc_port      (qc_port),
      .qc_trap      (qc_trap),
      .qc_res_valid (qc_res_valid),
      .qc_res_drop  (qc_res_drop),
      .qc_res_reason(qc_res_reason),
      .qc_res_remap (qc_res_remap),
      .qc_res_class (qc_res_class),
      .cfg_req      (cfg_req[11]),
      .cfg_we       (cfg_we),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_ack      (cfg_ack[11]),
      .cfg_rdata    (cfg_rdata[11*32+:32]),
      .cfg_err      (cfg_err[11])
  );

  // Frame replication and elimination
  icn_frer #(
      .FUNCS(FRER_FUNCS)
  ) u_frer (
      .clk         (clk_core),
      .rst_n       (core_rst_n),
      .init_done   (frer_init_done),
      .tick_1ms    (tick_1ms),
      .fr_valid    (fr_valid),
      .fr_ready    (fr_ready),
      .fr_handle   (fr_handle),
      .fr_rtag     (fr_rtag),
      .fr_seq      (fr_seq),
      .fr_adm_valid(fr_adm_valid),
      .fr_adm_any  (fr_adm_any),
      .fr_res_valid(fr_res_valid),
      .fr_res_pass (fr_res_pass),
      .fr_res_rogue(fr_res_rogue),
      .fr_res_gen  (fr_res_gen),
      .fr_res_seq  (fr_res_seq),
      .cfg_req     (cfg_req[12]),
      .cfg_we      (cfg_we),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_ack     (cfg_ack[12]),
      .cfg_rdata   (cfg_rdata[12*32+:32]),
      .cfg_err     (cfg_err[12]),
      .irq_latent  (irq_frer_latent),
      .rtag_insert (rtag_insert),
      .rtag_remove (rtag_remove)
  );

  // Counters
  icn_mib #(
      .NUM_SRC  (MIB_NUM_SRC),
      .COUNT_SRC(MIB_COUNT_SRC)
  ) u_mib (
      .clk       (clk_core),
      .rst_n     (core_rst_n),
      .init_done (mib_init_done),
      .ev_valid  (mib_ev_valid),
      .ev_ready  (mib_ev_ready),
      .ev_port   (mib_ev_port),
      .ev_counter(mib_ev_counter),
      .ev_octets (mib_ev_octets),
      .cfg_req   (cfg_req[2]),
      .cfg_we    (cfg_we),
      .cfg_addr  (cfg_addr),
      .cfg_wdata (cfg_wdata),
      .cfg_ack   (cfg_ack[2]),
      .cfg_rdata (cfg_rdata[2*32+:32]),
      .cfg_err   (cfg_err[2])
  );

  // PTP clock
  icn_time u_time (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .ptp_pps       (ptp_pps),
      .ptp_time_sec  (ptp_time_sec),
      .ptp_time_ns   (ptp_time_ns),
      .ptp_time_frac (ptp_time_frac),
      .ptp_time_valid(ptp_time_valid),
      .time_step     (time_step),
      .cfg_req       (cfg_req[7]),
      .cfg_we        (cfg_we),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ack       (cfg_ack[7]),
      .cfg_rdata     (cfg_rdata[7*32+:32]),
      .cfg_err       (cfg_err[7]),
      .irq_pps       (irq_pps)
  );

  // Timestamps: region 9, receive timestamps for the host port, transmit timestamp requests.
  // A frame is taken by a path's MAC, or by the host port for extraction, on its first byte.
  wire irq_tx_ts;

  icn_ts #(
      .NUM_SPUR (NUM_SPUR),
      .NUM_TRUNK(NUM_TRUNK)
  ) u_ts (
      .clk           (clk_core),
      .rst_n         (core_rst_n),
      .cfg_req       (cfg_req[9]),
      .cfg_we        (cfg_we),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ack       (cfg_ack[9]),
      .cfg_rdata     (cfg_rdata[9*32+:32]),
      .cfg_err       (cfg_err[9]),
      .cfg_rx_latency(cfg_rx_phy_latency),
      .cfg_tx_latency(cfg_tx_phy_latency),
      .rx_ts_cap     (ts_rx_cap),
      .rx_ts_cap_kind(ts_rx_cap_kind),
      .rx_ts_valid   (ts_rx_valid),
      .rx_ts_kind    (ts_rx_kind),
      .rx_ts_sec     (ts_rx_sec),
      .rx_ts_ns      (ts_rx_ns),
      .tx_ts_pending (ts_tx_pending),
      .tx_ts_valid   (ts_tx_valid),
      .tx_ts_kind    (ts_tx_kind),
      .tx_ts_sec     (ts_tx_sec),
      .tx_ts_ns      (ts_tx_ns),
      .head_valid    (wr_head_valid),
      .head_cell     (wr_head_cell),
      .alloc_valid   (|(alloc_req & alloc_gnt)),
      .alloc_cell    (alloc_cell),
      .tx_start      (port_tx_valid[NL-1:0] & port_tx_ready[NL-1:0] & port_tx_first[NL-1:0]),
      .tx_head       (port_tx_head[NL*11-1:0]),
      .ptx_start     (port_ptx_valid & port_ptx_ready & port_ptx_first),
      .ptx_head      (port_ptx_head),
      .host_rx_start (port_tx_valid[ICN_HOST_PORT] && port_tx_ready[ICN_HOST_PORT] &&
                      port_tx_first[ICN_HOST_PORT]),
      .host_rx_head  (port_tx_head[11*ICN_HOST_PORT+:11]),
      .host_rx_ready (host_rx_ready),
      .inj_start     (port_rx_valid[ICN_HOST_PORT] && port_rx_first[ICN_HOST_PORT]),
      .inj_req       (host_ts_req),
      .irq_tx_ts     (irq_tx_ts)
  );

  // Register file and APB slave
  icn_regs #(
      .REGION_PRESENT(REGION_PRESENT)
  ) u_regs (
      .clk                  (clk_core),
      .rst_n                (core_rst_n),
      .init_done            (core_init_done),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .cfg_req              (cfg_req),
      .cfg_we               (cfg_we),
      .cfg_addr             (cfg_addr),
      .cfg_wdata            (cfg_wdata),
      .cfg_ack              (cfg_ack),
      .cfg_rdata            (cfg_rdata),
      .cfg_err              (cfg_err),
      .cfg_rx_enable        (cfg_rx_enable),
      .cfg_tx_enable        (cfg_tx_enable),
      .cfg_pvid             (cfg_pvid),
      .cfg_default_pcp      (cfg_default_pcp),
      .cfg_pcp_map          (cfg_pcp_map),
      .cfg_rx_reenable      (cfg_rx_reenable),
      .cfg_tx_reenable      (cfg_tx_reenable),
      .cfg_jabber_limit     (cfg_jabber_limit),
      .cfg_rx_timeout       (cfg_rx_timeout),
      .cfg_tx_stall         (cfg_tx_stall),
      .cfg_tx_max_bytes     (cfg_tx_max_bytes),
      .cfg_mm_enable        (cfg_mm_enable),
      .cfg_mm_disable_verify(cfg_mm_disable_verify),
      .cfg_mm_add_frag_size (cfg_mm_add_frag_size),
      .cfg_mm_verify_time   (cfg_mm_verify_time),
      .cfg_mm_verify_limit  (cfg_mm_verify_limit),
      .cfg_preempt          (cfg_preempt),
      .sts_rx_cut           (port_rx_cut),
      .sts_tx_cut           (port_tx_cut),
      .sts_rx_in_reset      (port_rx_in_reset),
      .sts_tx_in_reset      (port_tx_in_reset),
      .sts_mm_status        (port_mm_status),
      .sts_mm_active        (port_mm_active[NL-1:0]),
      .sts_mm_hold          (port_mm_hold),
      .ev_verify_fail       (port_verify_fail),
      .irq_fdb_done         (irq_fdb_done),
      .irq_learn_full       (irq_learn_full),
      .irq_host_rx          (irq_host_rx),
      .irq_host_tx          (irq_host_tx),
      .irq_pps              (irq_pps),
      .irq_gate_change      (irq_gate_change),
      .irq_gate_error       (irq_gate_error),
      .irq_tx_ts            (irq_tx_ts),
      .irq_frer_latent      (irq_frer_latent)
  );

  // regions 0 and 1 are served inside the register file, 13 to 15 are not mapped
  assign cfg_ack[1:0]          = 2'b00;
  assign cfg_rdata[0+:64]      = 64'd0;
  assign cfg_err[1:0]          = 2'b00;
  assign cfg_ack[15:13]        = 3'd0;
  assign cfg_rdata[13*32+:96]  = 96'd0;
  assign cfg_err[15:13]        = 3'd0;

endmodule
