// FDB engine. Header lookups, learns, software commands and aging steps all run down one
// pipeline. Each operation reads the four ways of its bucket on four cycles of the one-port
// entry RAM, compares them as they stream past, decides once the last way is in, and then
// writes back only the ways it changes, with the write taking the RAM port over new reads.
// An operation waits before its first read while an older operation that may write the same
// bucket is still in flight, so two learns of one new address make one entry. Results leave
// in issue order.

module icn_fwd_fdb #(
    parameter FDB_ENTRIES = 2048
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // header lookups
    input  wire        lu_valid,
    output wire        lu_ready,
    input  wire [47:0] lu_mac,
    input  wire [11:0] lu_vid,
    output wire        lu_rvalid,
    output wire        lu_hit,
    output wire [14:0] lu_ports,

    // learns
    input  wire        learn_valid,
    output wire        learn_ready,
    input  wire [47:0] learn_mac,
    input  wire [11:0] learn_vid,
    input  wire [ 3:0] learn_port,

    // software command operations, one bucket each
    input  wire        cmd_valid,
    output wire        cmd_ready,
    input  wire [ 3:0] cmd_op,
    input  wire [47:0] cmd_mac,
    input  wire [11:0] cmd_vid,
    input  wire [14:0] cmd_ports,
    input  wire [10:0] cmd_index,
    input  wire        cmd_last,
    output wire        cmd_rvalid,
    output wire        cmd_rlast,
    output wire        cmd_found,
    output wire        cmd_full,
    output wire [79:0] cmd_entry,

    // aging steps, one bucket each
    input  wire       age_valid,
    output wire       age_ready,
    input  wire [8:0] age_bucket,

    // learn into a full bucket
    output wire        irq_learn_full,
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 3:0] mib_port,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_reg_map.vh"
  `include "icn_mib_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Geometry
  localparam WAYS = 4;
  localparam INDEX_W = $clog2(FDB_ENTRIES);
  localparam BUCKET_W = INDEX_W - 2;
  localparam ENTRY_W = 80;
  localparam BUCKET_BITS = WAYS * ENTRY_W;

  // Entry fields
  localparam E_MAC_LSB = 0;
  localparam E_VID_LSB = 48;
  localparam E_PORTS_LSB = 60;
  localparam E_AGE_LSB = 75;
  localparam E_STATIC_BIT = 77;
  localparam E_VALID_BIT = 78;
  localparam [1:0] AGE_NEW = 2'd3;

  // Operation context carried down the pipeline
  localparam C_OP_LSB = 0;
  localparam C_MAC_LSB = 4;
  localparam C_VID_LSB = 52;
  localparam C_PORTS_LSB = 64;
  localparam C_PORT_LSB = 79;
  localparam C_WAY_LSB = 83;
  localparam C_LAST_BIT = 85;
  localparam C_BUCKET_LSB = 86;
  localparam C_WRITES_BIT = C_BUCKET_LSB + BUCKET_W;
  localparam CTX_W = C_WRITES_BIT + 1;

  // Engine operations; software codes pass through unchanged
  localparam [3:0] OP_HDR = 4'd8;
  localparam [3:0] OP_LEARN = 4'd9;
  localparam [3:0] OP_AGE = 4'd10;

  // Learn-full events queued for the counters
  localparam FULL_DEPTH = 8;
  localparam FULL_PTR_W = 3;
  localparam PIPE_OPS = 5;

  // Bucket of a key: XOR of the BUCKET_W-bit slices of {VID, MAC}, zero-extended to whole
  // slices, which is seven 9-bit slices of {3'b000, VID, MAC} at full size
  localparam KEY_W = 60;
  localparam SLICES = (KEY_W + BUCKET_W - 1) / BUCKET_W;

  function [BUCKET_W-1:0] fdb_hash;
    input [47:0] mac;
    input [11:0] vid;
    reg [SLICES*BUCKET_W-1:0] key;
    integer slice;
    begin
      key = {SLICES * BUCKET_W{1'b0}};
      key[KEY_W-1:0] = {vid, mac};
      fdb_hash = {BUCKET_W{1'b0}};
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        fdb_hash = fdb_hash ^ key[slice*BUCKET_W+:BUCKET_W];
      end
    end
  endfunction

  function fdb_op_writes;
    input [3:0] op;
    begin
      fdb_op_writes = (op == OP_LEARN) || (op == OP_AGE) || (op == ICN_FDB_OP_WRITE) ||
          (op == ICN_FDB_OP_DELETE) || (op == ICN_FDB_OP_FLUSH);
    end
  endfunction

  function [WAYS-1:0] fdb_first;
    input [WAYS-1:0] bits;
    begin
      fdb_first[0] = bits[0];
      fdb_first[1] = bits[1] && !bits[0];
      fdb_first[2] = bits[2] && !bits[1] && !bits[0];
      fdb_first[3] = bits[3] && !bits[2] && !bits[1] && !bits[0];
    end
  endfunction

  // Init walk
  reg  [INDEX_W-1:0] fdb_init_index_q;
  reg                fdb_init_done_q;
  wire               fdb_init_wr = !fdb_init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_init_index_q <= {INDEX_W{1'b0}};
      fdb_init_done_q  <= 1'b0;
    end else if (!fdb_init_done_q) begin
      fdb_init_index_q <= fdb_init_index_q + 1'b1;
      if (fdb_init_index_q == FDB_ENTRIES[INDEX_W-1:0] - 1'b1) fdb_init_done_q <= 1'b1;
    end
  end

  assign init_done = fdb_init_done_q;

  // Stage registers
  reg fdb_s1_valid_q;
  reg [CTX_W-1:0] fdb_s1_ctx_q;
  reg [1:0] fdb_s1_way_q;
  reg fdb_rd_valid_q;
  reg [CTX_W-1:0] fdb_rd_ctx_q;
  reg [1:0] fdb_rd_way_q;
  reg fdb_bt_valid_q;
  reg [CTX_W-1:0] fdb_bt_ctx_q;
  reg [1:0] fdb_bt_way_q;
  reg [ENTRY_W-1:0] fdb_bt_entry_q;
  reg fdb_dc_valid_q;
  reg [CTX_W-1:0] fdb_dc_ctx_q;
  reg [BUCKET_BITS-1:0] fdb_acc_entry_q;
  reg [WAYS-1:0] fdb_acc_mac_hi_eq_q;
  reg [WAYS-1:0] fdb_acc_mac_lo_eq_q;
  reg [WAYS-1:0] fdb_acc_vid_eq_q;
  reg [WAYS-1:0] fdb_acc_shares_q;
  reg fdb_wb_valid_q;
  reg [BUCKET_W-1:0] fdb_wb_bucket_q;
  reg [WAYS-1:0] fdb_wb_mask_q;
  reg [BUCKET_BITS-1:0] fdb_wb_data_q;
  reg fdb_res_valid_q;
  reg [3:0] fdb_res_op_q;
  reg [3:0] fdb_res_port_q;
  reg fdb_res_last_q;
  reg fdb_res_hit_q;
  reg fdb_res_full_q;
  reg [14:0] fdb_res_ports_q;
  reg [ENTRY_W-1:0] fdb_res_entry_q;

  // Learn-full queue room for every learn that may be in flight
  wire [FULL_PTR_W:0] fdb_full_count;
  wire fdb_full_room = fdb_full_count <= FULL_DEPTH - PIPE_OPS;

  // Source select: header lookups first, then learns, commands and aging
  wire fdb_learn_ok = learn_valid && fdb_full_room;
  wire fdb_take_hdr = fdb_init_done_q && lu_valid;
  wire fdb_take_learn = fdb_init_done_q && !lu_valid && fdb_learn_ok;
  wire fdb_take_cmd = fdb_init_done_q && !lu_valid && !fdb_learn_ok && cmd_valid;
  wire fdb_take_age = fdb_init_done_q && !lu_valid && !fdb_learn_ok && !cmd_valid && age_valid;

  // Issue hazard: an older operation that may still write the same bucket. The write-back
  // stage needs no compare because no read issues while it holds the port.
  wire [BUCKET_W-1:0] fdb_s1_bucket = fdb_s1_ctx_q[C_BUCKET_LSB+:BUCKET_W];
  wire fdb_hazard =
      (fdb_rd_valid_q && fdb_rd_ctx_q[C_WRITES_BIT] &&
       (fdb_rd_ctx_q[C_BUCKET_LSB+:BUCKET_W] == fdb_s1_bucket)) ||
      (fdb_bt_valid_q && fdb_bt_ctx_q[C_WRITES_BIT] &&
       (fdb_bt_ctx_q[C_BUCKET_LSB+:BUCKET_W] == fdb_s1_bucket)) ||
      (fdb_dc_valid_q && fdb_dc_ctx_q[C_WRITES_BIT] &&
       (fdb_dc_ctx_q[C_BUCKET_LSB+:BUCKET_W] == fdb_s1_bucket));

  // write-back owns the RAM port while it has ways to write
  wire fdb_s1_read = fdb_s1_valid_q && !fdb_wb_valid_q && !((fdb_s1_way_q == 2'd0) && fdb_hazard);
  wire fdb_s1_free = !fdb_s1_valid_q || (fdb_s1_read && (fdb_s1_way_q == 2'd3));

  assign lu_ready    = fdb_s1_free && fdb_take_hdr;
  assign learn_ready = fdb_s1_free && fdb_take_learn;
  assign cmd_ready   = fdb_s1_free && fdb_take_cmd;
  assign age_ready   = fdb_s1_free && fdb_take_age;

  wire fdb_in_take = fdb_take_hdr || fdb_take_learn || fdb_take_cmd || fdb_take_age;
  wire [ 3:0] fdb_in_op = fdb_take_hdr ? OP_HDR : fdb_take_learn ? OP_LEARN :
      fdb_take_cmd ? cmd_op : OP_AGE;
  wire [47:0] fdb_in_mac = fdb_take_hdr ? lu_mac : fdb_take_learn ? learn_mac : cmd_mac;
  wire [11:0] fdb_in_vid = fdb_take_hdr ? lu_vid : fdb_take_learn ? learn_vid : cmd_vid;
  wire fdb_in_indexed = fdb_take_age ||
      (fdb_take_cmd && ((cmd_op == ICN_FDB_OP_READ) || (cmd_op == ICN_FDB_OP_FLUSH)));
  wire [BUCKET_W-1:0] fdb_in_bucket = !fdb_in_indexed ? fdb_hash(
      fdb_in_mac, fdb_in_vid
  ) : fdb_take_age ? age_bucket[BUCKET_W-1:0] : cmd_index[INDEX_W-1:2];
  wire [CTX_W-1:0] fdb_in_ctx = {
    fdb_op_writes(fdb_in_op),
    fdb_in_bucket,
    cmd_last,
    cmd_index[1:0],
    learn_port,
    cmd_ports,
    fdb_in_vid,
    fdb_in_mac,
    fdb_in_op
  };

  // S1: issue, then four way reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_s1_valid_q <= 1'b0;
      fdb_s1_ctx_q   <= {CTX_W{1'b0}};
      fdb_s1_way_q   <= 2'd0;
    end else begin
      if (fdb_s1_read) fdb_s1_way_q <= fdb_s1_way_q + 2'd1;
      if (fdb_s1_free) begin
        fdb_s1_valid_q <= fdb_in_take;
        if (fdb_in_take) fdb_s1_ctx_q <= fdb_in_ctx;
      end
    end
  end

  // Entry RAM: init walk, then write-back, then reads
  wire    [   WAYS-1:0] fdb_wb_sel = fdb_first(fdb_wb_mask_q);
  reg     [        1:0] fdb_wb_way;
  reg     [ENTRY_W-1:0] fdb_wb_entry;

  integer               wb_idx;
  always @(*) begin
    fdb_wb_way   = 2'd0;
    fdb_wb_entry = fdb_wb_data_q[0+:ENTRY_W];
    for (wb_idx = WAYS - 1; wb_idx >= 0; wb_idx = wb_idx - 1) begin
      if (fdb_wb_sel[wb_idx]) begin
        fdb_wb_way   = wb_idx[1:0];
        fdb_wb_entry = fdb_wb_data_q[wb_idx*ENTRY_W+:ENTRY_W];
      end
    end
  end

  wire fdb_ram_en = fdb_init_wr || fdb_wb_valid_q || fdb_s1_read;
  wire fdb_ram_we = fdb_init_wr || fdb_wb_valid_q;
  wire [INDEX_W-1:0] fdb_ram_addr = fdb_init_wr ? fdb_init_index_q :
      fdb_wb_valid_q ? {fdb_wb_bucket_q, fdb_wb_way} : {fdb_s1_bucket, fdb_s1_way_q};
  wire [ENTRY_W-1:0] fdb_ram_wdata = fdb_init_wr ? {ENTRY_W{1'b0}} : fdb_wb_entry;
  wire [ENTRY_W-1:0] fdb_ram_rdata;

  icn_ram_sp #(
      .DEPTH (FDB_ENTRIES),
      .WIDTH (ENTRY_W),
      .ADDR_W(INDEX_W)
  ) u_fdb_ram (
      .clk  (clk),
      .en   (fdb_ram_en),
      .we   (fdb_ram_we),
      .addr (fdb_ram_addr),
      .wdata(fdb_ram_wdata),
      .rdata(fdb_ram_rdata)
  );

  // RD and BT: read in flight, then the entry captured
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_rd_valid_q <= 1'b0;
      fdb_rd_ctx_q   <= {CTX_W{1'b0}};
      fdb_rd_way_q   <= 2'd0;
      fdb_bt_valid_q <= 1'b0;
      fdb_bt_ctx_q   <= {CTX_W{1'b0}};
      fdb_bt_way_q   <= 2'd0;
    end else begin
      fdb_rd_valid_q <= fdb_s1_read;
      if (fdb_s1_read) begin
        fdb_rd_ctx_q <= fdb_s1_ctx_q;
        fdb_rd_way_q <= fdb_s1_way_q;
      end
      fdb_bt_valid_q <= fdb_rd_valid_q;
      if (fdb_rd_valid_q) begin
        fdb_bt_ctx_q <= fdb_rd_ctx_q;
        fdb_bt_way_q <= fdb_rd_way_q;
      end
    end
  end

  // the macro output is only good in the cycle after a read
  always @(posedge clk) begin
    if (fdb_rd_valid_q) fdb_bt_entry_q <= fdb_ram_rdata;
  end

  // CP: key compares of one way, split into two MAC halves, collected per bucket
  wire [47:0] fdb_bt_mac = fdb_bt_ctx_q[C_MAC_LSB+:48];
  wire fdb_bt_mac_hi_eq = fdb_bt_entry_q[E_MAC_LSB+24+:24] == fdb_bt_mac[47:24];
  wire fdb_bt_mac_lo_eq = fdb_bt_entry_q[E_MAC_LSB+:24] == fdb_bt_mac[23:0];
  wire fdb_bt_vid_eq = fdb_bt_entry_q[E_VID_LSB+:12] == fdb_bt_ctx_q[C_VID_LSB+:12];
  wire fdb_bt_shares = |(fdb_bt_entry_q[E_PORTS_LSB+:15] & fdb_bt_ctx_q[C_PORTS_LSB+:15]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_dc_valid_q      <= 1'b0;
      fdb_dc_ctx_q        <= {CTX_W{1'b0}};
      fdb_acc_mac_hi_eq_q <= {WAYS{1'b0}};
      fdb_acc_mac_lo_eq_q <= {WAYS{1'b0}};
      fdb_acc_vid_eq_q    <= {WAYS{1'b0}};
      fdb_acc_shares_q    <= {WAYS{1'b0}};
    end else begin
      fdb_dc_valid_q <= fdb_bt_valid_q && (fdb_bt_way_q == 2'd3);
      if (fdb_bt_valid_q) begin
        fdb_dc_ctx_q                      <= fdb_bt_ctx_q;
        fdb_acc_mac_hi_eq_q[fdb_bt_way_q] <= fdb_bt_mac_hi_eq;
        fdb_acc_mac_lo_eq_q[fdb_bt_way_q] <= fdb_bt_mac_lo_eq;
        fdb_acc_vid_eq_q[fdb_bt_way_q]    <= fdb_bt_vid_eq;
        fdb_acc_shares_q[fdb_bt_way_q]    <= fdb_bt_shares;
      end
    end
  end

  always @(posedge clk) begin
    if (fdb_bt_valid_q) fdb_acc_entry_q[fdb_bt_way_q*ENTRY_W+:ENTRY_W] <= fdb_bt_entry_q;
  end

  // DC: way choice and the new entries, once all four ways are in
  wire [3:0] fdb_dc_op = fdb_dc_ctx_q[C_OP_LSB+:4];
  wire [14:0] fdb_dc_ports = fdb_dc_ctx_q[C_PORTS_LSB+:15];
  wire [3:0] fdb_dc_port = fdb_dc_ctx_q[C_PORT_LSB+:4];
  wire [1:0] fdb_dc_way = fdb_dc_ctx_q[C_WAY_LSB+:2];
  wire [59:0] fdb_dc_key = fdb_dc_ctx_q[C_MAC_LSB+:60];

  reg [WAYS-1:0] fdb_dc_valid_way;
  reg [WAYS-1:0] fdb_dc_static_way;
  reg [WAYS-1:0] fdb_dc_age_zero;
  wire [WAYS-1:0] fdb_dc_match = fdb_dc_valid_way & fdb_acc_mac_hi_eq_q & fdb_acc_mac_lo_eq_q &
      fdb_acc_vid_eq_q;
  wire [WAYS-1:0] fdb_dc_dynamic = fdb_dc_valid_way & ~fdb_dc_static_way;
  wire [WAYS-1:0] fdb_dc_hit_sel = fdb_first(fdb_dc_match);
  wire [WAYS-1:0] fdb_dc_free_sel = fdb_first(~fdb_dc_valid_way);
  wire [WAYS-1:0] fdb_dc_dyn_sel = fdb_first(fdb_dc_dynamic);
  wire fdb_dc_hit = |fdb_dc_match;
  wire fdb_dc_free_any = |(~fdb_dc_valid_way);
  wire fdb_dc_dyn_any = |fdb_dc_dynamic;

  wire fdb_dc_is_learn = fdb_dc_op == OP_LEARN;
  wire fdb_dc_is_write = fdb_dc_op == ICN_FDB_OP_WRITE;
  wire fdb_dc_is_delete = fdb_dc_op == ICN_FDB_OP_DELETE;
  wire fdb_dc_is_flush = fdb_dc_op == ICN_FDB_OP_FLUSH;
  wire fdb_dc_is_age = fdb_dc_op == OP_AGE;
  wire fdb_dc_is_read = fdb_dc_op == ICN_FDB_OP_READ;

  // learn: refresh a dynamic hit, else take the lowest free way
  wire [WAYS-1:0] fdb_dc_learn_sel = fdb_dc_hit ? (fdb_dc_hit_sel & ~fdb_dc_static_way) :
      fdb_dc_free_sel;
  // write: the key's way, else the lowest free way, else the lowest dynamic way
  wire [WAYS-1:0] fdb_dc_write_sel = fdb_dc_hit ? fdb_dc_hit_sel :
      fdb_dc_free_any ? fdb_dc_free_sel : fdb_dc_dyn_sel;
  wire [WAYS-1:0] fdb_dc_new_sel = fdb_dc_is_learn ? fdb_dc_learn_sel :
      fdb_dc_is_write ? fdb_dc_write_sel : {WAYS{1'b0}};
  wire [WAYS-1:0] fdb_dc_clear_sel =
      ({WAYS{fdb_dc_is_delete}} & fdb_dc_hit_sel) |
      ({WAYS{fdb_dc_is_flush}} & fdb_dc_dynamic & fdb_acc_shares_q) |
      ({WAYS{fdb_dc_is_age}} & fdb_dc_dynamic & fdb_dc_age_zero);
  wire [WAYS-1:0] fdb_dc_dec_sel = {WAYS{fdb_dc_is_age}} & fdb_dc_dynamic & ~fdb_dc_age_zero;
  wire [WAYS-1:0] fdb_dc_wr_mask = fdb_dc_new_sel | fdb_dc_clear_sel | fdb_dc_dec_sel;

  wire [14:0] fdb_dc_learn_mask = 15'd1 << fdb_dc_port;
  wire [ENTRY_W-1:0] fdb_dc_new_entry = fdb_dc_is_learn ?
      {1'b0, 1'b1, 1'b0, AGE_NEW, fdb_dc_learn_mask, fdb_dc_key} :
      {1'b0, 1'b1, 1'b1, 2'd0, fdb_dc_ports, fdb_dc_key};

  reg [BUCKET_BITS-1:0] fdb_dc_new_data;
  reg [ENTRY_W-1:0] fdb_dc_way_entry;
  reg [ENTRY_W-1:0] fdb_dc_hit_entry;
  reg [ENTRY_W-1:0] fdb_dc_entry;
  integer w;

  always @(*) begin
    fdb_dc_way_entry = {ENTRY_W{1'b0}};
    fdb_dc_hit_entry = {ENTRY_W{1'b0}};
    fdb_dc_new_data  = fdb_acc_entry_q;
    for (w = 0; w < WAYS; w = w + 1) begin
      fdb_dc_entry         = fdb_acc_entry_q[w*ENTRY_W+:ENTRY_W];
      fdb_dc_valid_way[w]  = fdb_dc_entry[E_VALID_BIT];
      fdb_dc_static_way[w] = fdb_dc_entry[E_STATIC_BIT];
      fdb_dc_age_zero[w]   = fdb_dc_entry[E_AGE_LSB+:2] == 2'd0;
      if (fdb_dc_way == w[1:0]) fdb_dc_way_entry = fdb_dc_entry;
      if (fdb_dc_hit_sel[w]) fdb_dc_hit_entry = fdb_dc_entry;
    end
    for (w = 0; w < WAYS; w = w + 1) begin
      fdb_dc_entry = fdb_acc_entry_q[w*ENTRY_W+:ENTRY_W];
      if (fdb_dc_new_sel[w]) fdb_dc_entry = fdb_dc_new_entry;
      else if (fdb_dc_clear_sel[w]) fdb_dc_entry = {ENTRY_W{1'b0}};
      else if (fdb_dc_dec_sel[w]) fdb_dc_entry[E_AGE_LSB+:2] = fdb_dc_entry[E_AGE_LSB+:2] - 2'd1;
      fdb_dc_new_data[w*ENTRY_W+:ENTRY_W] = fdb_dc_entry;
    end
  end

  wire fdb_dc_full = (fdb_dc_is_learn && !fdb_dc_hit && !fdb_dc_free_any) ||
      (fdb_dc_is_write && !fdb_dc_hit && !fdb_dc_free_any && !fdb_dc_dyn_any);

  // WB: write back the changed ways, one a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_wb_valid_q  <= 1'b0;
      fdb_wb_bucket_q <= {BUCKET_W{1'b0}};
      fdb_wb_mask_q   <= {WAYS{1'b0}};
    end else if (fdb_dc_valid_q && (|fdb_dc_wr_mask)) begin
      fdb_wb_valid_q  <= 1'b1;
      fdb_wb_bucket_q <= fdb_dc_ctx_q[C_BUCKET_LSB+:BUCKET_W];
      fdb_wb_mask_q   <= fdb_dc_wr_mask;
    end else if (fdb_wb_valid_q) begin
      fdb_wb_mask_q  <= fdb_wb_mask_q & ~fdb_wb_sel;
      fdb_wb_valid_q <= |(fdb_wb_mask_q & ~fdb_wb_sel);
    end
  end

  always @(posedge clk) begin
    if (fdb_dc_valid_q) fdb_wb_data_q <= fdb_dc_new_data;
  end

  // Results in issue order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_res_valid_q <= 1'b0;
      fdb_res_op_q    <= 4'd0;
      fdb_res_port_q  <= 4'd0;
      fdb_res_last_q  <= 1'b0;
      fdb_res_hit_q   <= 1'b0;
      fdb_res_full_q  <= 1'b0;
      fdb_res_ports_q <= 15'd0;
      fdb_res_entry_q <= {ENTRY_W{1'b0}};
    end else begin
      fdb_res_valid_q <= fdb_dc_valid_q;
      if (fdb_dc_valid_q) begin
        fdb_res_op_q    <= fdb_dc_op;
        fdb_res_port_q  <= fdb_dc_port;
        fdb_res_last_q  <= fdb_dc_ctx_q[C_LAST_BIT];
        fdb_res_hit_q   <= fdb_dc_hit;
        fdb_res_full_q  <= fdb_dc_full;
        fdb_res_ports_q <= fdb_dc_hit_entry[E_PORTS_LSB+:15];
        fdb_res_entry_q <= fdb_dc_is_read ? fdb_dc_way_entry : fdb_dc_hit_entry;
      end
    end
  end

  assign lu_rvalid  = fdb_res_valid_q && (fdb_res_op_q == OP_HDR);
  assign lu_hit     = fdb_res_hit_q;
  assign lu_ports   = fdb_res_ports_q;

  assign cmd_rvalid = fdb_res_valid_q && (fdb_res_op_q <= ICN_FDB_OP_FLUSH);
  assign cmd_rlast  = fdb_res_last_q;
  assign cmd_found  = fdb_res_hit_q;
  assign cmd_full   = fdb_res_full_q;
  assign cmd_entry  = fdb_res_entry_q;

  // Learn-full counting
  wire fdb_full_event = fdb_res_valid_q && (fdb_res_op_q == OP_LEARN) && fdb_res_full_q;
  // the queue never overflows because learns wait for room; the bound checker watches it
  /* verilator lint_off UNUSEDSIGNAL */
  wire fdb_full_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign irq_learn_full = fdb_full_event;

  icn_sync_fifo #(
      .WIDTH(4),
      .DEPTH(FULL_DEPTH),
      .PTR_W(FULL_PTR_W)
  ) u_full_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fdb_full_event),
      .wr_ready(fdb_full_push_ready),
      .wr_data (fdb_res_port_q),
      .rd_valid(mib_valid),
      .rd_ready(mib_ready),
      .rd_data (mib_port),
      .count   (fdb_full_count)
  );

  assign mib_counter = ICN_MIB_LEARN_FULL;
  assign mib_octets  = 16'd0;

endmodule
