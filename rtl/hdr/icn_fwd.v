// Forwarding tables: the VLAN table with its register region, and the FDB engine with its
// command registers and aging timer. Both tables are cleared by their own init walks, and
// init_done rises when both have finished.

module icn_fwd #(
    parameter FDB_ENTRIES = 2048
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // the switch's whole reset walk has ended, so aging may count
    input wire walk_done,

    // VLAN table read, fixed latency
    input  wire        vlan_rd_valid,
    input  wire [11:0] vlan_rd_vid,
    output wire        vlan_rd_rvalid,
    output wire [14:0] vlan_rd_members,
    output wire [14:0] vlan_rd_untagged,
    output wire        vlan_rd_learn,

    // FDB lookup, answered in order
    input  wire        fdb_lu_valid,
    output wire        fdb_lu_ready,
    input  wire [47:0] fdb_lu_mac,
    input  wire [11:0] fdb_lu_vid,
    output wire        fdb_lu_rvalid,
    output wire        fdb_lu_hit,
    output wire [14:0] fdb_lu_ports,

    // learning from the frame-end pipeline
    input  wire        learn_valid,
    output wire        learn_ready,
    input  wire [47:0] learn_mac,
    input  wire [11:0] learn_vid,
    input  wire [ 3:0] learn_port,

    // configuration regions FDB and VLAN
    input  wire        cfg_fdb_req,
    input  wire        cfg_vlan_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_fdb_ack,
    output wire [31:0] cfg_fdb_rdata,
    output wire        cfg_fdb_err,
    output wire        cfg_vlan_ack,
    output wire [31:0] cfg_vlan_rdata,
    output wire        cfg_vlan_err,
    output wire        irq_fdb_done,
    output wire        irq_learn_full,

    // counter events
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 3:0] mib_port,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets
);

  wire fwd_vlan_init_done;
  wire fwd_fdb_init_done;

  assign init_done = fwd_vlan_init_done && fwd_fdb_init_done;

  // VLAN table
  icn_fwd_vlan u_vlan (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (fwd_vlan_init_done),
      .vlan_rd_valid   (vlan_rd_valid),
      .vlan_rd_vid     (vlan_rd_vid),
      .vlan_rd_rvalid  (vlan_rd_rvalid),
      .vlan_rd_members (vlan_rd_members),
      .vlan_rd_untagged(vlan_rd_untagged),
      .vlan_rd_learn   (vlan_rd_learn),
      .cfg_req         (cfg_vlan_req),
      .cfg_we          (cfg_we),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_ack         (cfg_vlan_ack),
      .cfg_rdata       (cfg_vlan_rdata),
      .cfg_err         (cfg_vlan_err)
  );

  // FDB commands and aging
  wire        fwd_cmd_valid;
  wire        fwd_cmd_ready;
  wire [ 3:0] fwd_cmd_op;
  wire [47:0] fwd_cmd_mac;
  wire [11:0] fwd_cmd_vid;
  wire [14:0] fwd_cmd_ports;
  wire [10:0] fwd_cmd_index;
  wire        fwd_cmd_last;
  wire        fwd_cmd_rvalid;
  wire        fwd_cmd_rlast;
  wire        fwd_cmd_found;
  wire        fwd_cmd_full;
  wire [79:0] fwd_cmd_entry;
  wire        fwd_age_valid;
  wire        fwd_age_ready;
  wire [ 8:0] fwd_age_bucket;

  icn_fwd_regs #(
      .FDB_ENTRIES(FDB_ENTRIES)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .walk_done   (walk_done),
      .cfg_req     (cfg_fdb_req),
      .cfg_we      (cfg_we),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_ack     (cfg_fdb_ack),
      .cfg_rdata   (cfg_fdb_rdata),
      .cfg_err     (cfg_fdb_err),
      .irq_fdb_done(irq_fdb_done),
      .cmd_valid   (fwd_cmd_valid),
      .cmd_ready   (fwd_cmd_ready),
      .cmd_op      (fwd_cmd_op),
      .cmd_mac     (fwd_cmd_mac),
      .cmd_vid     (fwd_cmd_vid),
      .cmd_ports   (fwd_cmd_ports),
      .cmd_index   (fwd_cmd_index),
      .cmd_last    (fwd_cmd_last),
      .cmd_rvalid  (fwd_cmd_rvalid),
      .cmd_rlast   (fwd_cmd_rlast),
      .cmd_found   (fwd_cmd_found),
      .cmd_full    (fwd_cmd_full),
      .cmd_entry   (fwd_cmd_entry),
      .age_valid   (fwd_age_valid),
      .age_ready   (fwd_age_ready),
      .age_bucket  (fwd_age_bucket)
  );

  // FDB engine
  icn_fwd_fdb #(
      .FDB_ENTRIES(FDB_ENTRIES)
  ) u_fdb (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (fwd_fdb_init_done),
      .lu_valid      (fdb_lu_valid),
      .lu_ready      (fdb_lu_ready),
      .lu_mac        (fdb_lu_mac),
      .lu_vid        (fdb_lu_vid),
      .lu_rvalid     (fdb_lu_rvalid),
      .lu_hit        (fdb_lu_hit),
      .lu_ports      (fdb_lu_ports),
      .learn_valid   (learn_valid),
      .learn_ready   (learn_ready),
      .learn_mac     (learn_mac),
      .learn_vid     (learn_vid),
      .learn_port    (learn_port),
      .cmd_valid     (fwd_cmd_valid),
      .cmd_ready     (fwd_cmd_ready),
      .cmd_op        (fwd_cmd_op),
      .cmd_mac       (fwd_cmd_mac),
      .cmd_vid       (fwd_cmd_vid),
      .cmd_ports     (fwd_cmd_ports),
      .cmd_index     (fwd_cmd_index),
      .cmd_last      (fwd_cmd_last),
      .cmd_rvalid    (fwd_cmd_rvalid),
      .cmd_rlast     (fwd_cmd_rlast),
      .cmd_found     (fwd_cmd_found),
      .cmd_full      (fwd_cmd_full),
      .cmd_entry     (fwd_cmd_entry),
      .age_valid     (fwd_age_valid),
      .age_ready     (fwd_age_ready),
      .age_bucket    (fwd_age_bucket),
      .irq_learn_full(irq_learn_full),
      .mib_valid     (mib_valid),
      .mib_ready     (mib_ready),
      .mib_port      (mib_port),
      .mib_counter   (mib_counter),
      .mib_octets    (mib_octets)
  );

endmodule
