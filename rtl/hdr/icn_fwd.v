module icn_fwd #(
    parameter FDB_ENTRIES = 2048
) (
    input  wire        clk,
    input  wire        rst_n,
    output wire        init_done,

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
endmodule
