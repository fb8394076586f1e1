module icn_hdr (
    input  wire             clk,
    input  wire             rst_n,

    // header posts from writers, index = port
    input  wire [     14:0] post_valid,
    output wire [     14:0] post_ready,
    input  wire [15*11-1:0] post_cell,
    input  wire [     14:0] host_dir_mask,
    input  wire [      2:0] host_dir_class,

    // buffer read
    output wire             buf_req,
    output wire [     14:0] buf_addr,
    input  wire             buf_gnt,
    input  wire             buf_rvalid,
    input  wire [     63:0] buf_rdata,

    // VLAN table read
    output wire             vlan_rd_valid,
    output wire [     11:0] vlan_rd_vid,
    input  wire             vlan_rd_rvalid,
    input  wire [     14:0] vlan_rd_members,
    input  wire [     14:0] vlan_rd_untagged,
    input  wire             vlan_rd_learn,

    // FDB lookup of the destination
    output wire             fdb_lu_valid,
    input  wire             fdb_lu_ready,
    output wire [     47:0] fdb_lu_mac,
    output wire [     11:0] fdb_lu_vid,
    input  wire             fdb_lu_rvalid,
    input  wire             fdb_lu_hit,
    input  wire [     14:0] fdb_lu_ports,

    // header result write
    output wire             fi_valid,
    input  wire             fi_ready,
    output wire [     10:0] fi_cell,
    output wire [     61:0] fi_data,

    // header done broadcast
    output wire             done_valid,
    output wire [     10:0] done_cell,
    output wire [      3:0] done_port,

    // port configuration
    input  wire [     14:0] cfg_rx_enable,
    input  wire [15*12-1:0] cfg_pvid,
    input  wire [ 15*3-1:0] cfg_default_pcp,
    input  wire [15*24-1:0] cfg_pcp_map
);
endmodule
