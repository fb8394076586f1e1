// Header pipeline. Posts from the ingress writers are taken one every 8 cycles, express writers
// in round robin ahead of preemptable ones, and each frame's first 8 words are read through the
// buffer port. We parse as soon
// as word 2 is in, then ask the VLAN table (fixed 2-cycle answer) and the FDB (answers in
// order) for the frame, and queue both answers until the result can be written into frame
// info. Up to four frames are in flight between the post and the frame info write.

module icn_hdr #(
    parameter        SID_ENTRIES  = 128,
    parameter        FRER_FUNCS   = 128,
    parameter [14:0] PORT_PRESENT = 15'h7FFF
) (
    input wire clk,
    input wire rst_n,

    // header posts from writers, index = client
    input  wire [     28:0] post_valid,
    output wire [     28:0] post_ready,
    input  wire [29*11-1:0] post_cell,
    input  wire [     14:0] host_dir_mask,
    input  wire [      2:0] host_dir_class,

    // buffer read
    output wire        buf_req,
    output wire [14:0] buf_addr,
    input  wire        buf_gnt,
    input  wire        buf_rvalid,
    input  wire [63:0] buf_rdata,

    // VLAN table read
    output wire        vlan_rd_valid,
    output wire [11:0] vlan_rd_vid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        vlan_rd_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [14:0] vlan_rd_members,
    input  wire [14:0] vlan_rd_untagged,
    input  wire        vlan_rd_learn,

    // FDB lookup of the destination
    output wire        fdb_lu_valid,
    input  wire        fdb_lu_ready,
    output wire [47:0] fdb_lu_mac,
    output wire [11:0] fdb_lu_vid,
    input  wire        fdb_lu_rvalid,
    input  wire        fdb_lu_hit,
    input  wire [14:0] fdb_lu_ports,

    // header result write
    output wire        fi_valid,
    input  wire        fi_ready,
    output wire [10:0] fi_cell,
    output wire [86:0] fi_data,

    // header done broadcast to the writer that posted
    output wire        done_valid,
    output wire [10:0] done_cell,
    output wire [ 4:0] done_client,

    // stream identification region
    input  wire        cfg_sid_req,
    input  wire        cfg_sid_we,
    input  wire [11:0] cfg_sid_addr,
    input  wire [31:0] cfg_sid_wdata,
    output wire        cfg_sid_ack,
    output wire [31:0] cfg_sid_rdata,
    output wire        cfg_sid_err,

    // port configuration
    input wire [     14:0] cfg_rx_enable,
    input wire [15*12-1:0] cfg_pvid,
    input wire [ 15*3-1:0] cfg_default_pcp,
    input wire [15*24-1:0] cfg_pcp_map
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_hdr_result.vh"
  `include "icn_drop_reasons.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NP = ICN_NUM_PORTS;
  localparam NC = ICN_NUM_WRITERS;
  localparam NL = ICN_NUM_LINE;
  localparam MAX_FRAMES = 4;
  localparam FIFO_PTR_W = 2;
  localparam [15:0] TPID_VLAN = 16'h8100;
  localparam [15:0] ETYPE_PTP = 16'h88F7;
  localparam [15:0] ETYPE_RTAG = 16'hF1C1;
  localparam [43:0] LINK_LOCAL_PREFIX = 44'h0180C200000;
  localparam [3:0] HOST_PORT = ICN_HOST_PORT;

  // Parsed frame, queued for the lookups
  localparam P_PORT_LSB = 0;
  localparam P_CELL_LSB = 4;
  localparam P_DA_LSB = 15;
  localparam P_BCAST_BIT = 63;
  localparam P_TRAP_BIT = 64;
  localparam P_SA_MC_BIT = 65;
  localparam P_VID_LSB = 66;
  localparam P_PCP_LSB = 78;
  localparam P_DEI_BIT = 81;
  localparam P_TAGGED_BIT = 82;
  localparam P_PTP_BIT = 83;
  localparam P_TC_LSB = 84;
  localparam P_RX_EN_BIT = 87;
  localparam P_HOST_BIT = 88;
  localparam P_HMASK_LSB = 89;
  localparam P_HCLASS_LSB = 104;
  localparam P_CLIENT_LSB = 107;
  localparam P_RTAG_BIT = 112;
  localparam P_SEQ_LSB = 113;
  localparam P_W = 129;

  // Frames between post and frame info write
  reg [2:0] hdr_frames_q;
  wire hdr_fi_fire = fi_valid && fi_ready;

  // Post arbitration and the read sequence
  reg hdr_rd_active_q;
  reg [2:0] hdr_rd_word_q;
  reg [3:0] hdr_rd_port_q;
  reg [4:0] hdr_rd_client_q;
  reg [10:0] hdr_rd_cell_q;
  reg hdr_rd_rx_en_q;
  reg [11:0] hdr_rd_pvid_q;
  reg [2:0] hdr_rd_pcp_q;
  reg [23:0] hdr_rd_map_q;
  reg [14:0] hdr_rd_hmask_q;
  reg [2:0] hdr_rd_hclass_q;

  wire hdr_rd_last = hdr_rd_active_q && buf_gnt && (hdr_rd_word_q == 3'd7);
  wire hdr_can_take = (!hdr_rd_active_q || hdr_rd_last) && (hdr_frames_q < MAX_FRAMES[2:0]);

  // Express posts (clients 0..14) in round robin first, then preemptable ones (15..28)
  wire [NP-1:0] hdr_exp_grant;
  wire [NL-1:0] hdr_pre_grant;
  wire [3:0] hdr_exp_idx;
  wire [3:0] hdr_pre_idx;
  wire hdr_exp_any;
  wire hdr_pre_any;
  wire hdr_post_any = hdr_exp_any || hdr_pre_any;
  wire hdr_post_take = hdr_can_take && hdr_post_any;

  icn_arb_rr #(
      .N    (NP),
      .IDX_W(4)
  ) u_exp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (post_valid[NP-1:0]),
      .advance    (hdr_can_take),
      .grant      (hdr_exp_grant),
      .grant_idx  (hdr_exp_idx),
      .grant_valid(hdr_exp_any)
  );

  icn_arb_rr #(
      .N    (NL),
      .IDX_W(4)
  ) u_pre_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (post_valid[NC-1:NP]),
      .advance    (hdr_can_take && !hdr_exp_any),
      .grant      (hdr_pre_grant),
      .grant_idx  (hdr_pre_idx),
      .grant_valid(hdr_pre_any)
  );

  wire [NC-1:0] hdr_post_grant = hdr_exp_any ? {{NL{1'b0}}, hdr_exp_grant} : {hdr_pre_grant, {NP{1'b0}}};
  wire [3:0] hdr_post_port = hdr_exp_any ? hdr_exp_idx : hdr_pre_idx;
  wire [4:0] hdr_post_client = hdr_exp_any ? {1'b0, hdr_exp_idx} : {1'b0, hdr_pre_idx} + NP[4:0];

  // ingress port of the winner, one-hot: a preemptable client is its line port
  wire [NP-1:0] hdr_post_port_hot = hdr_exp_any ? hdr_exp_grant : {1'b0, hdr_pre_grant};

  assign post_ready = hdr_can_take ? hdr_post_grant : {NC{1'b0}};

  // Winner's cell and port settings through an AND-OR select on the one-hot grant, which keeps
  // the index encoder off this path
  reg     [10:0] hdr_post_cell;
  reg            hdr_post_rx_en;
  reg     [11:0] hdr_post_pvid;
  reg     [ 2:0] hdr_post_pcp;
  reg     [23:0] hdr_post_map;
  integer        client_idx;
  integer        port_idx;

  always @(*) begin
    hdr_post_cell = 11'd0;
    for (client_idx = 0; client_idx < NC; client_idx = client_idx + 1) begin
      if (hdr_post_grant[client_idx]) hdr_post_cell = hdr_post_cell | post_cell[11*client_idx+:11];
    end
  end

  always @(*) begin
    hdr_post_rx_en = 1'b0;
    hdr_post_pvid  = 12'd0;
    hdr_post_pcp   = 3'd0;
    hdr_post_map   = 24'd0;
    for (port_idx = 0; port_idx < NP; port_idx = port_idx + 1) begin
      if (hdr_post_port_hot[port_idx]) begin
        hdr_post_rx_en = hdr_post_rx_en | cfg_rx_enable[port_idx];
        hdr_post_pvid  = hdr_post_pvid | cfg_pvid[12*port_idx+:12];
        hdr_post_pcp   = hdr_post_pcp | cfg_default_pcp[3*port_idx+:3];
        hdr_post_map   = hdr_post_map | cfg_pcp_map[24*port_idx+:24];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_rd_active_q <= 1'b0;
      hdr_rd_word_q   <= 3'd0;
      hdr_rd_port_q   <= 4'd0;
      hdr_rd_client_q <= 5'd0;
      hdr_rd_cell_q   <= 11'd0;
      hdr_rd_rx_en_q  <= 1'b0;
      hdr_rd_pvid_q   <= 12'd0;
      hdr_rd_pcp_q    <= 3'd0;
      hdr_rd_map_q    <= 24'd0;
      hdr_rd_hmask_q  <= 15'd0;
      hdr_rd_hclass_q <= 3'd0;
    end else begin
      if (hdr_rd_active_q && buf_gnt) hdr_rd_word_q <= hdr_rd_word_q + 3'd1;
      if (hdr_rd_last) hdr_rd_active_q <= 1'b0;
      if (hdr_post_take) begin
        hdr_rd_active_q <= 1'b1;
        hdr_rd_word_q   <= 3'd0;
        hdr_rd_port_q   <= hdr_post_port;
        hdr_rd_client_q <= hdr_post_client;
        hdr_rd_cell_q   <= hdr_post_cell;
        hdr_rd_rx_en_q  <= hdr_post_rx_en;
        hdr_rd_pvid_q   <= hdr_post_pvid;
        hdr_rd_pcp_q    <= hdr_post_pcp;
        hdr_rd_map_q    <= hdr_post_map;
        hdr_rd_hmask_q  <= host_dir_mask;
        hdr_rd_hclass_q <= host_dir_class;
      end
    end
  end

  assign buf_req  = hdr_rd_active_q;
  assign buf_addr = {hdr_rd_cell_q, 1'b0, hdr_rd_word_q};

  // Words 0 to 2 back from the buffer; the read context stays valid until word 7 is granted,
  // which is always after word 2 has been parsed
  reg [ 2:0] hdr_rx_word_q;
  reg [63:0] hdr_w0_q;
  reg [63:0] hdr_w1_q;
  reg [47:0] hdr_w2_q;
  reg        hdr_parse_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_rx_word_q <= 3'd0;
      hdr_parse_q   <= 1'b0;
    end else begin
      hdr_parse_q <= buf_rvalid && (hdr_rx_word_q == 3'd2);
      if (buf_rvalid) hdr_rx_word_q <= hdr_rx_word_q + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (buf_rvalid && (hdr_rx_word_q == 3'd0)) hdr_w0_q <= buf_rdata;
    if (buf_rvalid && (hdr_rx_word_q == 3'd1)) hdr_w1_q <= buf_rdata;
    if (buf_rvalid && (hdr_rx_word_q == 3'd2)) hdr_w2_q <= buf_rdata[47:0];
  end

  // Parse: byte n sits in lane n mod 8 of word n / 8. The reserved bytes of an R-TAG are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [175:0] hdr_bytes = {hdr_w2_q, hdr_w1_q, hdr_w0_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [47:0] hdr_da = {
    hdr_bytes[0+:8],
    hdr_bytes[8+:8],
    hdr_bytes[16+:8],
    hdr_bytes[24+:8],
    hdr_bytes[32+:8],
    hdr_bytes[40+:8]
  };
  wire hdr_sa_mc = hdr_bytes[48];
  wire [15:0] hdr_type0 = {hdr_bytes[96+:8], hdr_bytes[104+:8]};
  wire [15:0] hdr_tci = {hdr_bytes[112+:8], hdr_bytes[120+:8]};
  wire [15:0] hdr_type1 = {hdr_bytes[128+:8], hdr_bytes[136+:8]};

  wire hdr_tagged = hdr_type0 == TPID_VLAN;
  wire [11:0] hdr_tag_vid = hdr_tci[11:0];
  wire hdr_use_pvid = !hdr_tagged || (hdr_tag_vid == 12'd0);
  wire [11:0] hdr_vid = hdr_use_pvid ? hdr_rd_pvid_q : hdr_tag_vid;
  wire [2:0] hdr_pcp = hdr_tagged ? hdr_tci[15:13] : hdr_rd_pcp_q;
  wire hdr_dei = hdr_tagged && hdr_tci[12];
  wire hdr_ptp = (hdr_tagged ? hdr_type1 : hdr_type0) == ETYPE_PTP;
  wire [2:0] hdr_tc = hdr_rd_map_q[3*hdr_pcp+:3];
  wire hdr_trap = hdr_da[47:4] == LINK_LOCAL_PREFIX;
  wire hdr_bcast = &hdr_da;
  wire hdr_host = hdr_rd_port_q == HOST_PORT;

  // R-TAG after the VLAN tag or the SA
  wire [15:0] hdr_type2 = {hdr_bytes[160+:8], hdr_bytes[168+:8]};
  wire hdr_rtag = (hdr_tagged ? hdr_type1 : hdr_type0) == ETYPE_RTAG;
  wire [15:0] hdr_seq = hdr_tagged ? hdr_type2 : hdr_type1;

  // Stream identification answers two cycles after the parse, in frame order, and is read
  // back with the frame's lookups
  wire [47:0] hdr_sa = {
    hdr_bytes[48+:8],
    hdr_bytes[56+:8],
    hdr_bytes[64+:8],
    hdr_bytes[72+:8],
    hdr_bytes[80+:8],
    hdr_bytes[88+:8]
  };
  wire hdr_id_rvalid;
  wire hdr_id_hit;
  wire [6:0] hdr_id_handle;

  icn_stream_id #(
      .SID_ENTRIES(SID_ENTRIES),
      .FRER_FUNCS (FRER_FUNCS)
  ) u_stream_id (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_req  (cfg_sid_req),
      .cfg_we   (cfg_sid_we),
      .cfg_addr (cfg_sid_addr),
      .cfg_wdata(cfg_sid_wdata),
      .cfg_ack  (cfg_sid_ack),
      .cfg_rdata(cfg_sid_rdata),
      .cfg_err  (cfg_sid_err),
      .id_valid (hdr_parse_q),
      .id_da    (hdr_da),
      .id_sa    (hdr_sa),
      .id_vid   (hdr_vid),
      .id_rvalid(hdr_id_rvalid),
      .id_hit   (hdr_id_hit),
      .id_handle(hdr_id_handle)
  );

  wire [P_W-1:0] hdr_parsed = {
    hdr_seq,
    hdr_rtag,
    hdr_rd_client_q,
    hdr_rd_hclass_q,
    hdr_rd_hmask_q,
    hdr_host,
    hdr_rd_rx_en_q,
    hdr_tc,
    hdr_ptp,
    hdr_tagged,
    hdr_dei,
    hdr_pcp,
    hdr_vid,
    hdr_sa_mc,
    hdr_trap,
    hdr_bcast,
    hdr_da,
    hdr_rd_cell_q,
    hdr_rd_port_q
  };

  // Parsed frames waiting for the lookups. The frame limit keeps every queue below its
  // depth, so their ready and count outputs are left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire hdr_pq_in_ready;
  wire [FIFO_PTR_W:0] hdr_pq_count;
  wire hdr_vq_in_ready;
  wire hdr_rq_in_ready;
  wire [FIFO_PTR_W:0] hdr_vq_count;
  wire [FIFO_PTR_W:0] hdr_rq_count;
  wire hdr_sq_in_ready;
  wire [FIFO_PTR_W:0] hdr_sq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire hdr_pq_valid;
  wire [P_W-1:0] hdr_pq;
  wire hdr_pq_host = hdr_pq[P_HOST_BIT];
  wire hdr_pq_fire = hdr_pq_valid && (hdr_pq_host || fdb_lu_ready);

  icn_sync_fifo #(
      .WIDTH(P_W),
      .DEPTH(MAX_FRAMES),
      .PTR_W(FIFO_PTR_W)
  ) u_parsed_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(hdr_parse_q),
      .wr_ready(hdr_pq_in_ready),
      .wr_data (hdr_parsed),
      .rd_valid(hdr_pq_valid),
      .rd_ready(hdr_pq_fire),
      .rd_data (hdr_pq),
      .count   (hdr_pq_count)
  );

  // Lookups: the FDB in order, the VLAN table in the same cycle
  assign fdb_lu_valid  = hdr_pq_valid && !hdr_pq_host;
  assign fdb_lu_mac    = hdr_pq[P_DA_LSB+:48];
  assign fdb_lu_vid    = hdr_pq[P_VID_LSB+:12];
  assign vlan_rd_valid = hdr_pq_valid && !hdr_pq_host && fdb_lu_ready;
  assign vlan_rd_vid   = hdr_pq[P_VID_LSB+:12];

  // Two cycles to the VLAN answer
  reg           hdr_v1_valid_q;
  reg [P_W-1:0] hdr_v1_q;
  reg           hdr_v2_valid_q;
  reg [P_W-1:0] hdr_v2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_v1_valid_q <= 1'b0;
      hdr_v2_valid_q <= 1'b0;
    end else begin
      hdr_v1_valid_q <= hdr_pq_fire;
      hdr_v2_valid_q <= hdr_v1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (hdr_pq_fire) hdr_v1_q <= hdr_pq;
    if (hdr_v1_valid_q) hdr_v2_q <= hdr_v1_q;
  end

  // Frames with their VLAN entry, and FDB answers, both in order
  localparam V_W = P_W + 31;

  wire           hdr_vq_valid;
  wire [V_W-1:0] hdr_vq;
  wire           hdr_rq_valid;
  wire [   15:0] hdr_rq;
  wire           hdr_out_free;
  wire           hdr_vq_host = hdr_vq[P_HOST_BIT];
  wire           hdr_sq_valid;
  wire           hdr_fin = hdr_vq_valid && (hdr_vq_host || hdr_rq_valid) && hdr_sq_valid &&
      hdr_out_free;

  icn_sync_fifo #(
      .WIDTH(V_W),
      .DEPTH(MAX_FRAMES),
      .PTR_W(FIFO_PTR_W)
  ) u_vlan_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(hdr_v2_valid_q),
      .wr_ready(hdr_vq_in_ready),
      .wr_data ({vlan_rd_learn, vlan_rd_untagged, vlan_rd_members, hdr_v2_q}),
      .rd_valid(hdr_vq_valid),
      .rd_ready(hdr_fin),
      .rd_data (hdr_vq),
      .count   (hdr_vq_count)
  );

  icn_sync_fifo #(
      .WIDTH(16),
      .DEPTH(MAX_FRAMES),
      .PTR_W(FIFO_PTR_W)
  ) u_fdb_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fdb_lu_rvalid),
      .wr_ready(hdr_rq_in_ready),
      .wr_data ({fdb_lu_hit, fdb_lu_ports}),
      .rd_valid(hdr_rq_valid),
      .rd_ready(hdr_fin && !hdr_vq_host),
      .rd_data (hdr_rq),
      .count   (hdr_rq_count)
  );

  wire [7:0] hdr_sq;

  icn_sync_fifo #(
      .WIDTH(8),
      .DEPTH(MAX_FRAMES),
      .PTR_W(FIFO_PTR_W)
  ) u_stream_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(hdr_id_rvalid),
      .wr_ready(hdr_sq_in_ready),
      .wr_data ({hdr_id_hit, hdr_id_handle}),
      .rd_valid(hdr_sq_valid),
      .rd_ready(hdr_fin),
      .rd_data (hdr_sq),
      .count   (hdr_sq_count)
  );

  // Forwarding decision
  wire [3:0] hdr_f_port = hdr_vq[P_PORT_LSB+:4];
  // An absent port is never a member in effect, whatever software wrote into the VLAN table, so
  // a flood counts nothing there.
  wire [14:0] hdr_f_members = hdr_vq[P_W+:15] & PORT_PRESENT;
  wire [14:0] hdr_f_untagged = hdr_vq[P_W+15+:15];
  wire hdr_f_learn_en = hdr_vq[P_W+30];
  wire [14:0] hdr_f_inport = 15'd1 << hdr_f_port;
  wire hdr_f_hit = hdr_rq[15] && !hdr_vq[P_BCAST_BIT];
  wire [14:0] hdr_f_base = hdr_vq[P_TRAP_BIT] ? (15'd1 << HOST_PORT) :
      hdr_f_hit ? (hdr_rq[14:0] & hdr_f_members) : hdr_f_members;
  wire [14:0] hdr_f_mask = hdr_f_base & ~hdr_f_inport;
  wire hdr_f_member = |(hdr_f_members & hdr_f_inport);

  // an injected frame keeps its directed mask less port 14 and skips the VLAN check
  wire [14:0] hdr_f_host_mask = hdr_vq[P_HMASK_LSB+:15] & ~hdr_f_inport;

  reg [4:0] hdr_f_reason;
  always @(*) begin
    if (!hdr_vq[P_RX_EN_BIT]) hdr_f_reason = ICN_RSN_RX_DISABLED;
    else if (hdr_vq_host) hdr_f_reason = (hdr_f_host_mask == 15'd0) ? ICN_RSN_NO_DEST : ICN_RSN_OK;
    else if (!hdr_f_member) hdr_f_reason = ICN_RSN_VLAN_INGRESS;
    else if (hdr_f_mask == 15'd0) hdr_f_reason = ICN_RSN_NO_DEST;
    else hdr_f_reason = ICN_RSN_OK;
  end

  // a frame that passed the ingress checks learns even when nothing is left to send it to
  wire hdr_f_learn = hdr_f_learn_en && !hdr_vq[P_SA_MC_BIT] &&
      ((hdr_f_reason == ICN_RSN_OK) || (hdr_f_reason == ICN_RSN_NO_DEST));

  reg [ICN_HDR_W-1:0] hdr_f_result;
  always @(*) begin
    hdr_f_result = {ICN_HDR_W{1'b0}};
    hdr_f_result[ICN_HDR_INPORT_LSB+:4] = hdr_f_port;
    hdr_f_result[ICN_HDR_PTP_BIT] = hdr_vq[P_PTP_BIT];
    hdr_f_result[ICN_HDR_VID_LSB+:12] = hdr_vq[P_VID_LSB+:12];
    hdr_f_result[ICN_HDR_PCP_LSB+:3] = hdr_vq[P_PCP_LSB+:3];
    hdr_f_result[ICN_HDR_RTAG_BIT] = hdr_vq[P_RTAG_BIT];
    hdr_f_result[ICN_HDR_SEQ_LSB+:16] = hdr_vq[P_SEQ_LSB+:16];
    if (hdr_vq_host) begin
      hdr_f_result[ICN_HDR_FWD_LSB+:15] = (hdr_f_reason == ICN_RSN_OK) ? hdr_f_host_mask : 15'd0;
      hdr_f_result[ICN_HDR_UNTAG_LSB+:15] = {15{1'b1}};
      hdr_f_result[ICN_HDR_TC_LSB+:3] = hdr_vq[P_HCLASS_LSB+:3];
      hdr_f_result[ICN_HDR_REASON_LSB+:5] = hdr_f_reason;
    end else begin
      hdr_f_result[ICN_HDR_FWD_LSB+:15] = (hdr_f_reason == ICN_RSN_OK) ? hdr_f_mask : 15'd0;
      hdr_f_result[ICN_HDR_UNTAG_LSB+:15] = hdr_f_untagged;
      hdr_f_result[ICN_HDR_TC_LSB+:3] = hdr_vq[P_TC_LSB+:3];
      hdr_f_result[ICN_HDR_DEI_BIT] = hdr_vq[P_DEI_BIT];
      hdr_f_result[ICN_HDR_TAGGED_BIT] = hdr_vq[P_TAGGED_BIT];
      hdr_f_result[ICN_HDR_LEARN_BIT] = hdr_f_learn;
      hdr_f_result[ICN_HDR_REASON_LSB+:5] = hdr_f_reason;
      hdr_f_result[ICN_HDR_TRAP_BIT] = hdr_vq[P_TRAP_BIT];
      hdr_f_result[ICN_HDR_STREAM_BIT] = hdr_sq[7] && !hdr_vq[P_TRAP_BIT];
      hdr_f_result[ICN_HDR_HANDLE_LSB+:7] = (hdr_sq[7] && !hdr_vq[P_TRAP_BIT]) ? hdr_sq[6:0] : 7'd0;
    end
  end

  // Frame info write and done
  reg                 hdr_out_valid_q;
  reg [         10:0] hdr_out_cell_q;
  reg [ICN_HDR_W-1:0] hdr_out_data_q;
  reg [          4:0] hdr_out_client_q;
  reg                 hdr_done_q;
  reg [         10:0] hdr_done_cell_q;
  reg [          4:0] hdr_done_client_q;

  assign hdr_out_free = !hdr_out_valid_q || fi_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_out_valid_q   <= 1'b0;
      hdr_out_cell_q    <= 11'd0;
      hdr_out_client_q  <= 5'd0;
      hdr_out_data_q    <= {ICN_HDR_W{1'b0}};
      hdr_done_q        <= 1'b0;
      hdr_done_cell_q   <= 11'd0;
      hdr_done_client_q <= 5'd0;
      hdr_frames_q      <= 3'd0;
    end else begin
      if (hdr_out_free) begin
        hdr_out_valid_q <= hdr_fin;
        if (hdr_fin) begin
          hdr_out_cell_q   <= hdr_vq[P_CELL_LSB+:11];
          hdr_out_client_q <= hdr_vq[P_CLIENT_LSB+:5];
          hdr_out_data_q   <= hdr_f_result;
        end
      end
      hdr_done_q <= hdr_fi_fire;
      if (hdr_fi_fire) begin
        hdr_done_cell_q   <= hdr_out_cell_q;
        hdr_done_client_q <= hdr_out_client_q;
      end
      hdr_frames_q <= hdr_frames_q + {2'd0, hdr_post_take} - {2'd0, hdr_fi_fire};
    end
  end

  assign fi_valid   = hdr_out_valid_q;
  assign fi_cell    = hdr_out_cell_q;
  assign fi_data    = hdr_out_data_q;
  assign done_valid = hdr_done_q;
  assign done_cell  = hdr_done_cell_q;
  assign done_client = hdr_done_client_q;

endmodule
