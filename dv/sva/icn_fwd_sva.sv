// Bound checkers of the header pipeline, the VLAN table and the FDB engine

module icn_fwd_fdb_sva #(
    parameter int FDB_ENTRIES = 2048
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        lu_valid,
    input logic        lu_ready,
    input logic [47:0] lu_mac,
    input logic [11:0] lu_vid,
    input logic        lu_rvalid,
    input logic        learn_valid,
    input logic        learn_ready,
    input logic [47:0] learn_mac,
    input logic [11:0] learn_vid,
    input logic [ 3:0] learn_port,
    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic [ 3:0] cmd_op,
    input logic [10:0] cmd_index,
    input logic        age_valid,
    input logic        age_ready,
    input logic [ 8:0] age_bucket,
    input logic        mib_valid,
    input logic        mib_ready,
    input logic [ 3:0] mib_port,
    input logic        fdb_full_event,
    input logic        fdb_full_push_ready,
    input logic        fdb_dc_valid_q,
    input logic [ 3:0] fdb_dc_wr_mask,
    input logic        fdb_wb_valid_q,
    input logic        fdb_s1_read,
    input logic        fdb_init_wr,
    input logic        fdb_res_valid_q,
    input logic [ 3:0] fdb_res_op_q
);

  localparam [3:0] OP_FLUSH = 4'd5;
  localparam [3:0] OP_HDR = 4'd8;
  localparam [3:0] OP_LEARN = 4'd9;
  localparam [3:0] OP_AGE = 4'd10;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The table is a power of two from 256 to the 2,048 that the index fields can name
  initial
    a_fdb_size :
    assert (FDB_ENTRIES >= 256 && FDB_ENTRIES <= 2048 && (FDB_ENTRIES & (FDB_ENTRIES - 1)) == 0)
    else $fatal(1, "FDB_ENTRIES %0d is not a power of two from 256 to 2048", FDB_ENTRIES);

  // Request streams hold until taken
  a_lu_hold :
  assert property (lu_valid && !lu_ready |=> lu_valid && $stable({lu_mac, lu_vid}));
  a_learn_hold :
  assert property (learn_valid && !learn_ready |=> learn_valid && $stable(
      {learn_mac, learn_vid, learn_port}
  ));
  a_cmd_hold :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable({cmd_op, cmd_index}));
  a_age_hold :
  assert property (age_valid && !age_ready |=> age_valid && $stable(age_bucket));
  a_mib_hold :
  assert property (mib_valid && !mib_ready |=> mib_valid && $stable(mib_port));

  // Nothing is taken during the init walk, and one source is taken at a time
  a_init_quiet :
  assert property (!init_done |-> !lu_ready && !learn_ready && !cmd_ready && !age_ready);
  a_one_source :
  assert property ($onehot0({lu_ready, learn_ready, cmd_ready, age_ready}));

  // The RAM port has one user per cycle
  a_port_owner :
  assert property ($onehot0({fdb_init_wr, fdb_wb_valid_q, fdb_s1_read}));

  // A decision never finds the write-back stage still busy
  a_wb_free :
  assert property (fdb_dc_valid_q && (fdb_dc_wr_mask != 4'd0) |-> !fdb_wb_valid_q);

  // The learn-full queue never overflows
  a_full_room :
  assert property (fdb_full_event |-> fdb_full_push_ready);

  // Every lookup answer belongs to an accepted lookup
  int lu_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lu_open <= 0;
    else lu_open <= lu_open + int'(lu_valid && lu_ready) - int'(lu_rvalid);
  end
  a_lu_answer :
  assert property (lu_rvalid |-> lu_open > 0);
  a_lu_bound :
  assert property (lu_open <= 8);

  // Every result belongs to an accepted operation of its kind
  logic res_lu, res_learn, res_cmd, res_age;
  assign res_lu    = fdb_res_valid_q && (fdb_res_op_q == OP_HDR);
  assign res_learn = fdb_res_valid_q && (fdb_res_op_q == OP_LEARN);
  assign res_cmd   = fdb_res_valid_q && (fdb_res_op_q <= OP_FLUSH);
  assign res_age   = fdb_res_valid_q && (fdb_res_op_q == OP_AGE);

  int learn_open, cmd_open, age_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_open <= 0;
      cmd_open   <= 0;
      age_open   <= 0;
    end else begin
      learn_open <= learn_open + int'(learn_valid && learn_ready) - int'(res_learn);
      cmd_open   <= cmd_open + int'(cmd_valid && cmd_ready) - int'(res_cmd);
      age_open   <= age_open + int'(age_valid && age_ready) - int'(res_age);
    end
  end

  a_res_kind :
  assert property (fdb_res_valid_q |-> res_lu || res_learn || res_cmd || res_age);
  a_res_learn :
  assert property (res_learn |-> learn_open > 0);
  a_res_cmd :
  assert property (res_cmd |-> cmd_open > 0);
  a_res_age :
  assert property (res_age |-> age_open > 0);
  a_open_bound :
  assert property (lu_open + learn_open + cmd_open + age_open <= 5);

endmodule

module icn_fwd_vlan_sva (
    input logic clk,
    input logic rst_n,
    input logic vlan_rd_valid,
    input logic vlan_rd_rvalid,
    input logic cfg_req,
    input logic cfg_ack
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Header reads are answered exactly two cycles later
  a_rd_latency :
  assert property (vlan_rd_valid |-> ##2 vlan_rd_rvalid);
  a_rd_origin :
  assert property (vlan_rd_rvalid |-> $past(vlan_rd_valid, 2));

  // One configuration access at a time, each answered once
  logic cfg_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_open <= 1'b0;
    else if (cfg_req) cfg_open <= 1'b1;
    else if (cfg_ack) cfg_open <= 1'b0;
  end
  a_cfg_ack :
  assert property (cfg_ack |-> cfg_open && !cfg_req);
  a_cfg_single :
  assert property (cfg_req |-> !cfg_open);

endmodule

module icn_hdr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [28:0] post_valid,
    input logic [28:0] post_ready,
    input logic        buf_req,
    input logic [14:0] buf_addr,
    input logic        buf_gnt,
    input logic        fdb_lu_valid,
    input logic        fdb_lu_ready,
    input logic [47:0] fdb_lu_mac,
    input logic [11:0] fdb_lu_vid,
    input logic        fdb_lu_rvalid,
    input logic        vlan_rd_rvalid,
    input logic        fi_valid,
    input logic        fi_ready,
    input logic [10:0] fi_cell,
    input logic [61:0] fi_data,
    input logic        hdr_parse_q,
    input logic        hdr_pq_in_ready,
    input logic        hdr_v2_valid_q,
    input logic        hdr_v2_host,
    input logic        hdr_vq_in_ready,
    input logic        hdr_rq_in_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshake rules
  a_post_one :
  assert property ($onehot0(post_ready) && ((post_ready & ~post_valid) == 29'd0));

  // Express posts (clients 0 to 14) go ahead of preemptable ones
  a_post_express_first :
  assert property ((post_ready[28:15] != 14'd0) |-> (post_valid[14:0] == 15'd0));
  a_buf_hold :
  assert property (buf_req && !buf_gnt |=> buf_req && $stable(buf_addr));
  a_lu_hold :
  assert property (fdb_lu_valid && !fdb_lu_ready |=> fdb_lu_valid && $stable(
      {fdb_lu_mac, fdb_lu_vid}
  ));
  a_fi_hold :
  assert property (fi_valid && !fi_ready |=> fi_valid && $stable({fi_cell, fi_data}));

  // The frame limit keeps every queue below its depth
  a_parsed_room :
  assert property (hdr_parse_q |-> hdr_pq_in_ready);
  a_vlan_room :
  assert property (hdr_v2_valid_q |-> hdr_vq_in_ready);
  a_fdb_room :
  assert property (fdb_lu_rvalid |-> hdr_rq_in_ready);

  // No result sends a frame back to its ingress port, the host port included
  a_no_self :
  assert property (fi_valid |-> !fi_data[fi_data[61:58]]);

  // The VLAN answer arrives with the frame that asked for it
  a_vlan_align :
  assert property (hdr_v2_valid_q && !hdr_v2_host |-> vlan_rd_rvalid);
  a_vlan_owner :
  assert property (vlan_rd_rvalid |-> hdr_v2_valid_q && !hdr_v2_host);

endmodule

bind icn_fwd_fdb icn_fwd_fdb_sva #(
    .FDB_ENTRIES(FDB_ENTRIES)
) u_fwd_fdb_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .lu_valid           (lu_valid),
    .lu_ready           (lu_ready),
    .lu_mac             (lu_mac),
    .lu_vid             (lu_vid),
    .lu_rvalid          (lu_rvalid),
    .learn_valid        (learn_valid),
    .learn_ready        (learn_ready),
    .learn_mac          (learn_mac),
    .learn_vid          (learn_vid),
    .learn_port         (learn_port),
    .cmd_valid          (cmd_valid),
    .cmd_ready          (cmd_ready),
    .cmd_op             (cmd_op),
    .cmd_index          (cmd_index),
    .age_valid          (age_valid),
    .age_ready          (age_ready),
    .age_bucket         (age_bucket),
    .mib_valid          (mib_valid),
    .mib_ready          (mib_ready),
    .mib_port           (mib_port),
    .fdb_full_event     (fdb_full_event),
    .fdb_full_push_ready(fdb_full_push_ready),
    .fdb_dc_valid_q     (fdb_dc_valid_q),
    .fdb_dc_wr_mask     (fdb_dc_wr_mask),
    .fdb_wb_valid_q     (fdb_wb_valid_q),
    .fdb_s1_read        (fdb_s1_read),
    .fdb_init_wr        (fdb_init_wr),
    .fdb_res_valid_q    (fdb_res_valid_q),
    .fdb_res_op_q       (fdb_res_op_q)
);

bind icn_fwd_vlan icn_fwd_vlan_sva u_fwd_vlan_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .vlan_rd_valid (vlan_rd_valid),
    .vlan_rd_rvalid(vlan_rd_rvalid),
    .cfg_req       (cfg_req),
    .cfg_ack       (cfg_ack)
);

bind icn_hdr icn_hdr_sva u_hdr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .post_valid     (post_valid),
    .post_ready     (post_ready),
    .buf_req        (buf_req),
    .buf_addr       (buf_addr),
    .buf_gnt        (buf_gnt),
    .fdb_lu_valid   (fdb_lu_valid),
    .fdb_lu_ready   (fdb_lu_ready),
    .fdb_lu_mac     (fdb_lu_mac),
    .fdb_lu_vid     (fdb_lu_vid),
    .fdb_lu_rvalid  (fdb_lu_rvalid),
    .vlan_rd_rvalid (vlan_rd_rvalid),
    .fi_valid       (fi_valid),
    .fi_ready       (fi_ready),
    .fi_cell        (fi_cell),
    .fi_data        (fi_data),
    .hdr_parse_q    (hdr_parse_q),
    .hdr_pq_in_ready(hdr_pq_in_ready),
    .hdr_v2_valid_q (hdr_v2_valid_q),
    .hdr_v2_host    (hdr_v2_q[88]),
    .hdr_vq_in_ready(hdr_vq_in_ready),
    .hdr_rq_in_ready(hdr_rq_in_ready)
);

// Test plan cover points
module icn_fwd_fdb_cover #(
    parameter int CTX_W = 96
) (
    input logic             clk,
    input logic             rst_n,
    input logic             learn_full,
    input logic             s1_valid,
    input logic [CTX_W-1:0] s1_ctx,
    input logic [      2:0] older_valid,
    input logic [CTX_W-1:0] rd_ctx,
    input logic [CTX_W-1:0] bt_ctx,
    input logic [CTX_W-1:0] dc_ctx
);
  localparam logic [3:0] OP_LEARN = 4'd9;

  // Operation code in bits 3:0 of a context, MAC and VID in bits 63:4
  function automatic logic same_learn(logic valid, logic [CTX_W-1:0] older,
                                      logic [CTX_W-1:0] younger);
    return valid && older[3:0] == OP_LEARN && younger[3:0] == OP_LEARN && older[63:4] == younger[63:4];
  endfunction

  function automatic logic learn_of(logic valid, logic [CTX_W-1:0] ctx);
    return valid && ctx[3:0] == OP_LEARN;
  endfunction

  wire s1_command = s1_valid && s1_ctx[3:0] < 4'd8;
  wire learn_in_flight = learn_of(older_valid[0], rd_ctx) || learn_of(older_valid[1], bt_ctx) ||
      learn_of(older_valid[2], dc_ctx);

  c_fdb_learn_full :
  cover property (@(posedge clk) disable iff (!rst_n) learn_full);
  c_fdb_learn_twice :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_valid && (same_learn(older_valid[0], rd_ctx, s1_ctx) ||
      same_learn(older_valid[1], bt_ctx, s1_ctx) || same_learn(older_valid[2], dc_ctx, s1_ctx)));
  c_fdb_command_with_learn :
  cover property (@(posedge clk) disable iff (!rst_n) s1_command && learn_in_flight);
endmodule

bind icn_fwd_fdb icn_fwd_fdb_cover #(
    .CTX_W(CTX_W)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .learn_full (fdb_dc_valid_q && fdb_dc_is_learn && !fdb_dc_hit && !fdb_dc_free_any),
    .s1_valid   (fdb_s1_valid_q),
    .s1_ctx     (fdb_s1_ctx_q),
    .older_valid({fdb_dc_valid_q, fdb_bt_valid_q, fdb_rd_valid_q}),
    .rd_ctx     (fdb_rd_ctx_q),
    .bt_ctx     (fdb_bt_ctx_q),
    .dc_ctx     (fdb_dc_ctx_q)
);
