// Unit testbench of the forwarding tables against a model of the FDB and VLAN rules

`timescale 1ns / 1ps

module tb_fdb #(
    parameter int FDB_ENTRIES = 2048
);

  localparam int NB = FDB_ENTRIES / 4;
  localparam int BW = $clog2(NB);

  localparam CYCLES_PER_US = 400;
  localparam [3:0] OP_LOOKUP = 4'd1;
  localparam [3:0] OP_WRITE = 4'd2;
  localparam [3:0] OP_DELETE = 4'd3;
  localparam [3:0] OP_READ = 4'd4;
  localparam [3:0] OP_FLUSH = 4'd5;
  localparam [11:0] REG_MAC_LO = 12'h000;
  localparam [11:0] REG_MAC_HI = 12'h004;
  localparam [11:0] REG_PORTS = 12'h008;
  localparam [11:0] REG_CMD = 12'h00C;
  localparam [11:0] REG_STATUS = 12'h010;
  localparam [11:0] REG_AGE_TIME = 12'h014;
  localparam [11:0] REG_VLAN_VID = 12'h000;
  localparam [11:0] REG_VLAN_MEMBERS = 12'h004;
  localparam [11:0] REG_VLAN_UNTAGGED = 12'h008;
  localparam [11:0] REG_VLAN_CMD = 12'h00C;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  int cycle = 0;
  always #1.25 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  wire        init_done;
  reg         vlan_rd_valid = 1'b0;
  reg  [11:0] vlan_rd_vid = 12'd0;
  wire        vlan_rd_rvalid;
  wire [14:0] vlan_rd_members;
  wire [14:0] vlan_rd_untagged;
  wire        vlan_rd_learn;
  reg         fdb_lu_valid = 1'b0;
  wire        fdb_lu_ready;
  reg  [47:0] fdb_lu_mac = 48'd0;
  reg  [11:0] fdb_lu_vid = 12'd0;
  wire        fdb_lu_rvalid;
  wire        fdb_lu_hit;
  wire [14:0] fdb_lu_ports;
  reg         learn_valid = 1'b0;
  wire        learn_ready;
  reg  [47:0] learn_mac = 48'd0;
  reg  [11:0] learn_vid = 12'd0;
  reg  [ 3:0] learn_port = 4'd0;
  reg         cfg_fdb_req = 1'b0;
  reg         cfg_vlan_req = 1'b0;
  reg         cfg_we = 1'b0;
  reg  [11:0] cfg_addr = 12'd0;
  reg  [31:0] cfg_wdata = 32'd0;
  wire        cfg_fdb_ack;
  wire [31:0] cfg_fdb_rdata;
  wire        cfg_fdb_err;
  wire        cfg_vlan_ack;
  wire [31:0] cfg_vlan_rdata;
  wire        cfg_vlan_err;
  wire        irq_fdb_done;
  wire        irq_learn_full;
  wire        mib_valid;
  reg         mib_ready = 1'b1;
  wire [ 3:0] mib_port;
  wire [ 5:0] mib_counter;
  wire [15:0] mib_octets;

  // The switch's walk ends some time after this unit's own, and aging counts from there.
  localparam int WALK_LAG = 1000;
  int walk_count;
  reg walk_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count <= 0;
      walk_done  <= 1'b0;
    end else if (init_done && !walk_done) begin
      walk_count <= walk_count + 1;
      walk_done  <= (walk_count == WALK_LAG - 1);
    end
  end

  icn_fwd #(
      .FDB_ENTRIES(FDB_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .walk_done       (walk_done),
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
      .cfg_fdb_req     (cfg_fdb_req),
      .cfg_vlan_req    (cfg_vlan_req),
      .cfg_we          (cfg_we),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_fdb_ack     (cfg_fdb_ack),
      .cfg_fdb_rdata   (cfg_fdb_rdata),
      .cfg_fdb_err     (cfg_fdb_err),
      .cfg_vlan_ack    (cfg_vlan_ack),
      .cfg_vlan_rdata  (cfg_vlan_rdata),
      .cfg_vlan_err    (cfg_vlan_err),
      .irq_fdb_done    (irq_fdb_done),
      .irq_learn_full  (irq_learn_full),
      .mib_valid       (mib_valid),
      .mib_ready       (mib_ready),
      .mib_port        (mib_port),
      .mib_counter     (mib_counter),
      .mib_octets      (mib_octets)
  );

  // Checks
  int errors = 0;
  int checks = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // Model of the FDB, written from the forwarding and learning rules
  typedef struct packed {
    bit        valid;
    bit        is_static;
    bit [1:0]  age;
    bit [14:0] mask;
    bit [11:0] vid;
    bit [47:0] mac;
  } entry_t;

  entry_t model           [NB] [4];
  int     model_full_count[ 15];

  // bit j of the bucket is the XOR of the key bits j, j + BW, j + 2 BW and so on
  function automatic int bucket_of(bit [47:0] mac, bit [11:0] vid);
    bit [59:0] key = {vid, mac};
    int h = 0;
    for (int i = 0; i < 60; i++) if (key[i]) h ^= 1 << (i % BW);
    return h;
  endfunction

  function automatic int find_way(int b, bit [47:0] mac, bit [11:0] vid);
    for (int w = 0; w < 4; w++)
    if (model[b][w].valid && model[b][w].mac == mac && model[b][w].vid == vid) return w;
    return -1;
  endfunction

  function automatic int free_way(int b);
    for (int w = 0; w < 4; w++) if (!model[b][w].valid) return w;
    return -1;
  endfunction

  // returns 1 when the learn was dropped for a full bucket
  function automatic bit model_learn(bit [47:0] mac, bit [11:0] vid, bit [3:0] port);
    int b = bucket_of(mac, vid);
    int w = find_way(b, mac, vid);
    if (w >= 0) begin
      if (!model[b][w].is_static) begin
        model[b][w].mask = 15'd1 << port;
        model[b][w].age  = 2'd3;
      end
      return 0;
    end
    w = free_way(b);
    if (w < 0) return 1;
    model[b][w] = '{valid: 1, is_static: 0, age: 3, mask: 15'd1 << port, vid: vid, mac: mac};
    return 0;
  endfunction

  function automatic void model_write(bit [47:0] mac, bit [11:0] vid, bit [14:0] mask,
                                      output bit found, output bit full);
    int b = bucket_of(mac, vid);
    int w = find_way(b, mac, vid);
    found = (w >= 0);
    full  = 0;
    if (w < 0) w = free_way(b);
    if (w < 0) for (int i = 3; i >= 0; i--) if (!model[b][i].is_static) w = i;
    if (w < 0) begin
      full = 1;
      return;
    end
    model[b][w] = '{valid: 1, is_static: 1, age: 0, mask: mask, vid: vid, mac: mac};
  endfunction

  function automatic bit model_delete(bit [47:0] mac, bit [11:0] vid);
    int b = bucket_of(mac, vid);
    int w = find_way(b, mac, vid);
    if (w < 0) return 0;
    model[b][w] = '0;
    return 1;
  endfunction

  function automatic void model_flush(int b, bit [14:0] mask);
    for (int w = 0; w < 4; w++)
    if (model[b][w].valid && !model[b][w].is_static && (model[b][w].mask & mask) != 0)
      model[b][w] = '0;
  endfunction

  function automatic void model_age(int b);
    for (int w = 0; w < 4; w++)
    if (model[b][w].valid && !model[b][w].is_static) begin
      if (model[b][w].age == 0) model[b][w] = '0;
      else model[b][w].age = model[b][w].age - 1;
    end
  endfunction

  // Keys: a MAC for a chosen bucket by fixing up its lowest slice
  function automatic bit [47:0] mac_in_bucket(int b, bit [11:0] vid, int seed);
    bit [47:0] mac;
    mac = {$urandom(seed), $urandom()};
    mac[40] = 1'b0;
    mac[BW-1:0] = mac[BW-1:0] ^ BW'(bucket_of(mac, vid) ^ (b % NB));
    return mac;
  endfunction

  // Configuration bus
  task automatic cfg_access(input bit vlan, input bit we, input [11:0] addr, input [31:0] wdata,
                            output [31:0] rdata, output bit err);
    int wait_cycles = 0;
    @(posedge clk);
    cfg_fdb_req  <= !vlan;
    cfg_vlan_req <= vlan;
    cfg_we       <= we;
    cfg_addr     <= addr;
    cfg_wdata    <= wdata;
    @(posedge clk);
    cfg_fdb_req  <= 1'b0;
    cfg_vlan_req <= 1'b0;
    while (!(vlan ? cfg_vlan_ack : cfg_fdb_ack)) begin
      @(posedge clk);
      if (++wait_cycles > 200) begin
        $display("TEST FAILED: no configuration ack");
        $fatal(1);
      end
    end
    rdata = vlan ? cfg_vlan_rdata : cfg_fdb_rdata;
    err   = vlan ? cfg_vlan_err : cfg_fdb_err;
  endtask

  task automatic fdb_wr(input [11:0] addr, input [31:0] data);
    bit [31:0] rd;
    bit err;
    cfg_access(0, 1, addr, data, rd, err);
    check(!err, $sformatf("FDB write %h refused", addr));
  endtask

  task automatic fdb_rd(input [11:0] addr, output [31:0] data);
    bit err;
    cfg_access(0, 0, addr, 32'd0, data, err);
    check(!err, $sformatf("FDB read %h refused", addr));
  endtask

  // Software commands; the model applies each bucket operation when the engine takes it
  bit     [ 3:0] cmd_op_pend;
  bit     [47:0] cmd_mac_pend;
  bit     [11:0] cmd_vid_pend;
  bit     [14:0] cmd_mask_pend;
  bit     [10:0] cmd_index_pend;
  int            cmd_flush_next;
  bit            exp_found;
  bit            exp_full;
  entry_t        exp_entry;
  bit            exp_load;
  int            done_pulses = 0;

  task automatic fdb_cmd(input [3:0] op, input [47:0] mac, input [11:0] vid, input [14:0] mask,
                         input [10:0] index);
    bit [31:0] rd;
    int guard = 0;
    fdb_wr(REG_MAC_LO, mac[31:0]);
    fdb_wr(REG_MAC_HI, {4'd0, vid, mac[47:32]});
    fdb_wr(REG_PORTS, {17'd0, mask});
    cmd_op_pend    = op;
    cmd_mac_pend   = mac;
    cmd_vid_pend   = vid;
    cmd_mask_pend  = mask;
    cmd_index_pend = index;
    cmd_flush_next = 0;
    fdb_wr(REG_CMD, {5'd0, index, 12'd0, op});
    do begin
      fdb_rd(REG_STATUS, rd);
      if (++guard > 5000) begin
        $display("TEST FAILED: FDB command %0d never finished", op);
        $fatal(1);
      end
    end while (rd[0]);
    check(rd[1] == exp_found, $sformatf("command %0d found %0b, model %0b", op, rd[1], exp_found));
    check(rd[2] == exp_full, $sformatf("command %0d full %0b, model %0b", op, rd[2], exp_full));
    if (exp_load) begin
      bit [31:0] lo, hi, ports;
      fdb_rd(REG_MAC_LO, lo);
      fdb_rd(REG_MAC_HI, hi);
      fdb_rd(REG_PORTS, ports);
      check({hi[15:0], lo} == exp_entry.mac, $sformatf(
            "command %0d MAC %h, model %h", op, {hi[15:0], lo}, exp_entry.mac));
      check(hi[27:16] == exp_entry.vid, "command VID differs from the model");
      check(ports[14:0] == exp_entry.mask, $sformatf(
            "command %0d mask %h, model %h", op, ports[14:0], exp_entry.mask));
      check(ports[28] == exp_entry.valid, "command valid bit differs from the model");
      check(ports[30:29] == exp_entry.age, "command age differs from the model");
      check(ports[31] == exp_entry.is_static, "command static bit differs from the model");
    end
  endtask

  // Lookup and learn streams
  typedef struct {
    bit [47:0] mac;
    bit [11:0] vid;
    bit [3:0]  port;
  } req_t;

  req_t learn_q[$];
  req_t lookup_q[$];
  bit exp_lu_hit_q[$];
  bit [14:0] exp_lu_mask_q[$];
  int exp_mib_q[$];
  int lookups_done = 0;
  int learn_full_irqs = 0;
  int learn_accepts = 0;
  int learn_hold = 0;

  always @(posedge clk) begin
    if (!learn_valid || learn_ready) begin
      if (learn_valid) learn_q.pop_front();
      if (learn_q.size() > 0 && learn_hold == 0) begin
        learn_valid <= 1'b1;
        learn_mac   <= learn_q[0].mac;
        learn_vid   <= learn_q[0].vid;
        learn_port  <= learn_q[0].port;
      end else begin
        learn_valid <= 1'b0;
      end
    end
    if (!fdb_lu_valid || fdb_lu_ready) begin
      if (fdb_lu_valid) lookup_q.pop_front();
      if (lookup_q.size() > 0) begin
        fdb_lu_valid <= 1'b1;
        fdb_lu_mac   <= lookup_q[0].mac;
        fdb_lu_vid   <= lookup_q[0].vid;
      end else begin
        fdb_lu_valid <= 1'b0;
      end
    end
  end

  // Monitor: apply every accepted operation to the model in engine order
  int age_next_bucket = 0;
  int age_steps = 0;
  int cmd_open = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (learn_valid && learn_ready) begin
        learn_accepts++;
        if (model_learn(learn_mac, learn_vid, learn_port)) exp_mib_q.push_back(int'(learn_port));
      end
      if (fdb_lu_valid && fdb_lu_ready) begin
        automatic int b = bucket_of(fdb_lu_mac, fdb_lu_vid);
        automatic int w = find_way(b, fdb_lu_mac, fdb_lu_vid);
        exp_lu_hit_q.push_back(w >= 0);
        exp_lu_mask_q.push_back(w >= 0 ? model[b][w].mask : 15'd0);
      end
      if (dut.u_fdb.cmd_rvalid) begin
        if (cmd_open == 0) fail("command result without a command");
        else cmd_open--;
      end
      if (dut.u_fdb.cmd_valid && dut.u_fdb.cmd_ready) begin
        cmd_open++;
        if (dut.u_fdb.cmd_op != cmd_op_pend) fail("engine took an unexpected command");
        exp_load  = 0;
        exp_full  = 0;
        exp_found = 0;
        case (cmd_op_pend)
          OP_LOOKUP: begin
            automatic int b = bucket_of(cmd_mac_pend, cmd_vid_pend);
            automatic int w = find_way(b, cmd_mac_pend, cmd_vid_pend);
            exp_found = (w >= 0);
            exp_load  = (w >= 0);
            if (w >= 0) exp_entry = model[b][w];
          end
          OP_WRITE:  model_write(cmd_mac_pend, cmd_vid_pend, cmd_mask_pend, exp_found, exp_full);
          OP_DELETE: exp_found = model_delete(cmd_mac_pend, cmd_vid_pend);
          OP_READ: begin
            exp_load  = 1;
            exp_entry = model[int'(cmd_index_pend[10:2])][cmd_index_pend[1:0]];
            exp_found = exp_entry.valid;
          end
          OP_FLUSH: begin
            if (int'(dut.u_fdb.cmd_index[10:2]) != cmd_flush_next) fail("flush bucket out of order");
            model_flush(cmd_flush_next, cmd_mask_pend);
            cmd_flush_next++;
          end
          default:   fail("unknown command taken");
        endcase
      end
      if (dut.u_fdb.age_valid && dut.u_fdb.age_ready) begin
        if (int'(dut.u_fdb.age_bucket) != age_next_bucket) fail("aging bucket out of order");
        model_age(age_next_bucket);
        age_next_bucket = (age_next_bucket + 1) % NB;
        age_steps++;
      end
      if (fdb_lu_rvalid) begin
        if (exp_lu_hit_q.size() == 0) fail("lookup answer without a lookup");
        else begin
          automatic bit h = exp_lu_hit_q.pop_front();
          automatic bit [14:0] m = exp_lu_mask_q.pop_front();
          check(fdb_lu_hit == h, $sformatf(
                "lookup %0d hit %0b, model %0b", lookups_done, fdb_lu_hit, h));
          if (h)
            check(fdb_lu_ports == m, $sformatf(
                  "lookup %0d ports %h, model %h", lookups_done, fdb_lu_ports, m));
          lookups_done++;
        end
      end
      if (mib_valid && mib_ready) begin
        if (exp_mib_q.size() == 0) fail("LEARN_FULL event not expected");
        else begin
          automatic int p = exp_mib_q.pop_front();
          check(mib_port == 4'(p) && mib_counter == 6'd11, $sformatf(
                "LEARN_FULL event port %0d counter %0d, model port %0d", mib_port, mib_counter, p));
          model_full_count[p]++;
        end
      end
      if (irq_learn_full) learn_full_irqs++;
      if (irq_fdb_done) done_pulses++;
    end
  end

  // Wait until every queued learn and lookup has been answered
  task automatic drain();
    int guard = 0;
    while (learn_q.size() > 0 || lookup_q.size() > 0 || exp_lu_hit_q.size() > 0 ||
           learn_valid || fdb_lu_valid) begin
      @(posedge clk);
      if (++guard > 100000) begin
        $display("TEST FAILED: learns or lookups stuck");
        $fatal(1);
      end
    end
    repeat (12) @(posedge clk);
  endtask

  task automatic add_learn(input [47:0] mac, input [11:0] vid, input [3:0] port);
    learn_q.push_back('{mac: mac, vid: vid, port: port});
  endtask

  task automatic add_lookup(input [47:0] mac, input [11:0] vid);
    lookup_q.push_back('{mac: mac, vid: vid, port: 4'd0});
  endtask

  // Full table compare through READ commands
  task automatic dump_compare(input string when);
    int errors_at_start = errors;
    for (int i = 0; i < FDB_ENTRIES; i++) begin
      bit [31:0] lo, hi, ports;
      entry_t e;
      fdb_cmd(OP_READ, 48'd0, 12'd0, 15'd0, 11'(i));
      if (errors != errors_at_start) begin
        $display("  (table dump %s, entry %0d)", when, i);
        break;
      end
    end
  endtask

  // Count of valid entries of a key in its bucket, through READ
  task automatic count_key(input [47:0] mac, input [11:0] vid, output int n);
    bit [31:0] lo, hi, ports;
    int b = bucket_of(mac, vid);
    n = 0;
    for (int w = 0; w < 4; w++) begin
      fdb_cmd(OP_READ, 48'd0, 12'd0, 15'd0, 11'(b * 4 + w));
      fdb_rd(REG_MAC_LO, lo);
      fdb_rd(REG_MAC_HI, hi);
      fdb_rd(REG_PORTS, ports);
      if (ports[28] && {hi[15:0], lo} == mac && hi[27:16] == vid) n++;
    end
  endtask

  // A software VLAN write takes effect in the cycle it reaches the table, which is also where the
  // header reads are ordered against it
  bit vlan_wr_pend = 0;
  bit [11:0] vlan_wr_vid;
  bit [30:0] vlan_wr_val;

  // VLAN helpers
  task automatic vlan_rd_entry(input [11:0] vid, output [14:0] members, output [14:0] untagged,
                               output bit learn);
    bit [31:0] rd;
    bit err;
    cfg_access(1, 1, REG_VLAN_VID, {20'd0, vid}, rd, err);
    check(!err, "VLAN_VID write refused");
    cfg_access(1, 1, REG_VLAN_CMD, 32'd1, rd, err);
    check(!err, "VLAN read command refused");
    cfg_access(1, 0, REG_VLAN_MEMBERS, 32'd0, rd, err);
    members = rd[14:0];
    learn   = rd[31];
    cfg_access(1, 0, REG_VLAN_UNTAGGED, 32'd0, rd, err);
    untagged = rd[14:0];
  endtask

  task automatic vlan_wr_entry(input [11:0] vid, input [14:0] members, input [14:0] untagged,
                               input bit learn);
    bit [31:0] rd;
    bit err;
    cfg_access(1, 1, REG_VLAN_VID, {20'd0, vid}, rd, err);
    cfg_access(1, 1, REG_VLAN_MEMBERS, {learn, 16'd0, members}, rd, err);
    cfg_access(1, 1, REG_VLAN_UNTAGGED, {17'd0, untagged}, rd, err);
    vlan_wr_vid  = vid;
    vlan_wr_val  = {learn, untagged, members};
    vlan_wr_pend = 1;
    cfg_access(1, 1, REG_VLAN_CMD, 32'd2, rd, err);
    check(!vlan_wr_pend, "VLAN write command acknowledged before the table was written");
    check(!err, "VLAN write command refused");
  endtask

  // Header-side VLAN reads with a fixed two-cycle answer, racing software accesses
  bit [30:0] vlan_model[int];
  int vlan_hdr_reads = 0;
  bit vlan_hdr_run = 0;
  int vlan_hdr_pending[$];
  bit [30:0] vlan_hdr_exp[$];

  function automatic bit [30:0] vlan_expect(int vid);
    if (vlan_model.exists(vid)) return vlan_model[vid];
    return (vid == 1) ? {1'b1, 15'h3FFF, 15'h3FFF} : 31'd0;
  endfunction

  int vlan_rd_age[$];
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_vlan.vlan_init_done_q && dut.u_vlan.vlan_ram_en && dut.u_vlan.vlan_ram_we) begin
        if (!vlan_wr_pend) fail("VLAN table written without a write command");
        check(dut.u_vlan.vlan_ram_addr == vlan_wr_vid && dut.u_vlan.vlan_ram_wdata == vlan_wr_val,
              "VLAN write command wrote the wrong entry");
        vlan_model[int'(vlan_wr_vid)] = vlan_wr_val;
        vlan_wr_pend = 0;
      end
      foreach (vlan_rd_age[i]) vlan_rd_age[i]++;
      if (vlan_rd_valid) begin
        vlan_rd_age.push_back(0);
        vlan_hdr_exp.push_back(vlan_expect(int'(vlan_rd_vid)));
      end
      if (vlan_rd_rvalid) begin
        if (vlan_rd_age.size() == 0) fail("VLAN answer without a read");
        else begin
          automatic bit [30:0] e = vlan_hdr_exp.pop_front();
          check(vlan_rd_age.pop_front() == 2, "VLAN answer not two cycles after the read");
          check(
              {vlan_rd_learn, vlan_rd_untagged, vlan_rd_members} == e, $sformatf(
              "VLAN header read %h, model %h", {vlan_rd_learn, vlan_rd_untagged, vlan_rd_members}, e
              ));
          vlan_hdr_reads++;
        end
      end
      vlan_rd_valid <= 1'b0;
      if (vlan_hdr_run && ($urandom_range(0, 2) == 0)) begin
        vlan_rd_valid <= 1'b1;
        vlan_rd_vid   <= 12'($urandom_range(0, 7));
      end
    end
  end

  // Stimulus
  initial begin
    bit [31:0] rd;
    bit err;
    int n;
    bit [47:0] macs[8];
    bit [14:0] mem, unt;
    bit lrn;

    for (int b = 0; b < NB; b++) for (int w = 0; w < 4; w++) model[b][w] = '0;
    foreach (model_full_count[i]) model_full_count[i] = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Init walk
    check(!fdb_lu_ready && !learn_ready, "engine ready during the init walk");
    n = 0;
    while (!init_done) begin
      @(posedge clk);
      if (++n > 6000) begin
        $display("TEST FAILED: init walk did not end");
        $fatal(1);
      end
    end
    $display("init walk %0d cycles", n);
    check(n >= 4096, "init walk shorter than the VLAN table");

    // First aging pass one reset AGE_TIME (300 us) after the end of the whole walk
    while (!walk_done) @(posedge clk);
    n = 0;
    while (!dut.u_fdb.age_valid) begin
      @(posedge clk);
      if (++n > 130000) break;
    end
    $display("first aging pass %0d cycles after the walk", n);
    check(n >= 300 * 400 && n <= 300 * 400 + 20, "first aging pass not one AGE_TIME after the walk");

    // Aging off while the rules are checked
    fdb_wr(REG_AGE_TIME, 32'd0);

    // VLAN defaults, software access, header reads racing software
    vlan_rd_entry(12'd1, mem, unt, lrn);
    check(mem == 15'h3FFF && unt == 15'h3FFF && lrn, $sformatf(
          "VID 1 reads %h %h %0b", mem, unt, lrn));
    vlan_rd_entry(12'd2, mem, unt, lrn);
    check(mem == 0 && unt == 0 && !lrn, "VID 2 not cleared by the init walk");
    vlan_rd_entry(12'd4095, mem, unt, lrn);
    check(mem == 0 && unt == 0 && !lrn, "VID 4095 not cleared by the init walk");
    vlan_hdr_run = 1;
    for (int v = 2; v < 8; v++) begin
      automatic bit [14:0] m = 15'($urandom());
      automatic bit [14:0] u = 15'($urandom());
      automatic bit l = 1'($urandom());
      vlan_wr_entry(12'(v), m, u, l);
      vlan_rd_entry(12'(v), mem, unt, lrn);
      check({lrn, unt, mem} == {l, u, m}, $sformatf("VID %0d read back %h", v, {lrn, unt, mem}));
    end
    repeat (20) @(posedge clk);
    vlan_hdr_run = 0;
    repeat (5) @(posedge clk);
    check(vlan_hdr_reads > 10, "too few header VLAN reads");
    cfg_access(1, 1, REG_VLAN_CMD, 32'd3, rd, err);
    check(err, "unknown VLAN command accepted");
    cfg_access(1, 0, 12'h010, 32'd0, rd, err);
    check(err, "unmapped VLAN register accepted");

    // Register rules
    cfg_access(0, 1, REG_STATUS, 32'd1, rd, err);
    check(err, "write to FDB_STATUS accepted");
    cfg_access(0, 0, 12'h01C, 32'd0, rd, err);
    check(err, "unmapped FDB register accepted");
    fdb_rd(REG_AGE_TIME, rd);
    check(rd == 32'd0, "FDB_AGE_TIME write lost");

    // Hash collisions: fill bucket 77 of VID 1, then one more
    for (int i = 0; i < 6; i++) macs[i] = mac_in_bucket(77, 12'd1, 100 + i);
    for (int i = 0; i < 5; i++) add_learn(macs[i], 12'd1, 4'(i + 1));
    drain();
    for (int i = 0; i < 6; i++) add_lookup(macs[i], 12'd1);
    drain();
    check(model_full_count[5] == 1, "learn into the full bucket not counted at port 5");
    check(learn_full_irqs == 1, "irq_learn_full not pulsed once");

    // Static entries: WRITE replaces the lowest dynamic way, learning never touches statics
    fdb_cmd(OP_WRITE, macs[5], 12'd1, 15'h0C00, 11'd0);
    add_learn(macs[5], 12'd1, 4'd9);
    drain();
    fdb_cmd(OP_LOOKUP, macs[5], 12'd1, 15'd0, 11'd0);
    for (int i = 1; i < 4; i++) fdb_cmd(OP_WRITE, macs[i], 12'd1, 15'(1 << i), 11'd0);
    fdb_cmd(OP_WRITE, macs[0], 12'd1, 15'h0001, 11'd0);
    check(exp_full, "bucket of four statics not reported full");
    add_learn(macs[0], 12'd1, 4'd3);
    add_learn(macs[4], 12'd1, 4'd3);
    drain();
    for (int i = 0; i < 6; i++) add_lookup(macs[i], 12'd1);
    drain();
    for (int i = 1; i < 6; i++) fdb_cmd(OP_DELETE, macs[i], 12'd1, 15'd0, 11'd0);
    fdb_cmd(OP_DELETE, macs[1], 12'd1, 15'd0, 11'd0);
    check(!exp_found, "second delete found an entry");

    // Two learns of one new address back to back, also on another VID of the same key
    macs[6] = mac_in_bucket(200, 12'd5, 7);
    learn_hold = 1;
    @(posedge clk);
    add_learn(macs[6], 12'd5, 4'd2);
    add_learn(macs[6], 12'd5, 4'd2);
    add_learn(macs[6], 12'd5, 4'd3);
    @(posedge clk);
    learn_hold = 0;
    drain();
    count_key(macs[6], 12'd5, n);
    check(n == 1, $sformatf("back-to-back learns made %0d entries", n));
    fdb_cmd(OP_LOOKUP, macs[6], 12'd5, 15'd0, 11'd0);

    // Station move
    add_learn(macs[6], 12'd5, 4'd12);
    drain();
    add_lookup(macs[6], 12'd5);
    drain();
    fdb_cmd(OP_LOOKUP, macs[6], 12'd5, 15'd0, 11'd0);
    check(exp_entry.mask == 15'h1000, "station move not reflected in the model");

    // FLUSH: port 12 goes, static and other ports stay
    macs[7] = mac_in_bucket(300, 12'd5, 9);
    add_learn(macs[7], 12'd5, 4'd4);
    drain();
    fdb_cmd(OP_WRITE, mac_in_bucket(300, 12'd5, 10), 12'd5, 15'h1000, 11'd0);
    fdb_cmd(OP_FLUSH, 48'd0, 12'd0, 15'h1000, 11'd0);
    add_lookup(macs[6], 12'd5);
    add_lookup(macs[7], 12'd5);
    drain();
    check(cmd_flush_next == NB, "flush did not visit every bucket");

    // Busy: a command written while one runs is refused
    fdb_wr(REG_PORTS, 32'h0000_0001);
    fdb_wr(REG_CMD, {28'd0, OP_FLUSH});
    cmd_op_pend = OP_FLUSH;
    cmd_mask_pend = 15'h0001;
    cmd_flush_next = 0;
    cfg_access(0, 1, REG_CMD, {28'd0, OP_READ}, rd, err);
    check(err, "command accepted while busy");
    do fdb_rd(REG_STATUS, rd); while (rd[0]);
    cfg_access(0, 1, REG_CMD, 32'd6, rd, err);
    check(err, "unknown FDB command accepted");

    // Entry index: the last entry is read, one past the table is refused and changes nothing
    fdb_cmd(OP_READ, 48'd0, 12'd0, 15'd0, 11'(FDB_ENTRIES - 1));
    fdb_rd(REG_CMD, rd);
    check(rd[26:16] == 11'(FDB_ENTRIES - 1), "FDB_CMD index of the last entry not kept");
    if (FDB_ENTRIES < 2048) begin
      cfg_access(0, 1, REG_CMD, {5'd0, 11'(FDB_ENTRIES), 12'd0, OP_READ}, rd, err);
      check(err, "READ of an entry past the table accepted");
      cfg_access(0, 1, REG_CMD, {5'd0, 11'h7FF, 12'd0, OP_LOOKUP}, rd, err);
      check(err, "index past the table accepted with LOOKUP");
      fdb_rd(REG_STATUS, rd);
      check(!rd[0], "refused command started");
      fdb_rd(REG_CMD, rd);
      check(rd[26:16] == 11'(FDB_ENTRIES - 1) && rd[3:0] == OP_READ,
            "refused command changed FDB_CMD");
    end

    // Lookups in order, racing learns and a WRITE/DELETE on the same keys
    for (int i = 0; i < 300; i++) begin
      automatic
      bit [47:0]
      m = mac_in_bucket(
          $urandom_range(0, 7), 12'd1, 1000 + $urandom_range(0, 19)
      );
      if ($urandom_range(0, 1)) add_learn(m, 12'd1, 4'($urandom_range(0, 13)));
      add_lookup(m, 12'd1);
      add_lookup(mac_in_bucket($urandom_range(0, 7), 12'd1, 1000 + $urandom_range(0, 19)), 12'd1);
    end
    fork
      begin
        for (int i = 0; i < 8; i++) begin
          automatic bit [47:0] m = mac_in_bucket(i, 12'd1, 1000 + $urandom_range(0, 19));
          fdb_cmd($urandom_range(0, 1) ? OP_WRITE : OP_DELETE, m, 12'd1, 15'h0100, 11'd0);
          fdb_cmd(OP_LOOKUP, m, 12'd1, 15'd0, 11'd0);
        end
      end
      drain();
    join
    drain();
    $display("lookups answered %0d", lookups_done);

    // Flush racing learns of other ports
    for (int i = 0; i < 60; i++)
    add_learn(mac_in_bucket($urandom_range(0, NB - 1), 12'd7, 5000 + i), 12'd7, 4'($urandom_range(0, 3
              )));
    fork
      fdb_cmd(OP_FLUSH, 48'd0, 12'd0, 15'h000F, 11'd0);
      drain();
    join
    dump_compare("after the racing flush");

    // Aging: AGE_TIME 4 us, so a pass every 1,600 cycles
    for (int i = 0; i < 20; i++)
    add_learn(mac_in_bucket($urandom_range(0, NB - 1), 12'd9, 7000 + i), 12'd9, 4'd6);
    drain();
    fdb_cmd(OP_WRITE, mac_in_bucket(33, 12'd9, 7100), 12'd9, 15'h0040, 11'd0);
    macs[0] = mac_in_bucket(400, 12'd9, 7200);
    add_learn(macs[0], 12'd9, 4'd1);
    drain();
    fdb_wr(REG_AGE_TIME, 32'd10);
    // refresh one address every period, let the rest age out
    for (int period = 0; period < 6; period++) begin
      repeat (10 * CYCLES_PER_US / 2) @(posedge clk);
      add_learn(macs[0], 12'd9, 4'd1);
      add_lookup(macs[0], 12'd9);
      repeat (10 * CYCLES_PER_US / 2) @(posedge clk);
      if (period == 2) dump_compare("after three aging periods");
    end
    drain();
    fdb_cmd(OP_LOOKUP, macs[0], 12'd9, 15'd0, 11'd0);
    check(exp_found, "refreshed address aged out");

    // Aging timing: an address learned once is removed 3 to 4 periods later, plus the time
    // the pass takes to reach its bucket
    begin
      int t0, t_gone;
      macs[1] = mac_in_bucket(450, 12'd9, 7300);
      add_learn(macs[1], 12'd9, 4'd2);
      drain();
      t0 = cycle;
      t_gone = 0;
      for (int i = 0; i < 250 && t_gone == 0; i++) begin
        repeat (100) @(posedge clk);
        add_lookup(macs[1], 12'd9);
        drain();
        if (find_way(bucket_of(macs[1], 12'd9), macs[1], 12'd9) < 0) t_gone = cycle;
      end
      fdb_wr(REG_AGE_TIME, 32'd0);
      t_gone = t_gone - t0;
      $display("unrefreshed entry removed after %0d cycles, period %0d", t_gone,
               10 * CYCLES_PER_US);
      check(t_gone >= 3 * 10 * CYCLES_PER_US && t_gone <= 4 * 10 * CYCLES_PER_US + 2600,
            "entry not removed between 3 and 4 periods");
    end
    repeat (3000) @(posedge clk);
    check(age_steps >= 5 * NB, $sformatf("only %0d aging steps", age_steps));
    check(age_steps % NB == 0, "aging stopped in mid-pass");
    dump_compare("after aging");
    begin
      automatic int present = 0;
      for (int b = 0; b < NB; b++)
      for (int w = 0; w < 4; w++) if (model[b][w].valid && model[b][w].vid == 12'd9) present++;
      check(present == 1, $sformatf("%0d VID 9 entries left, expected only the static", present));
    end

    // Random mix against the model
    fdb_wr(REG_AGE_TIME, 32'd3);
    for (int i = 0; i < 400; i++) begin
      automatic int b = $urandom_range(0, 15);
      automatic bit [47:0] m = mac_in_bucket(b, 12'd2, 9000 + $urandom_range(0, 39));
      case ($urandom_range(
          0, 3
      ))
        0, 1: add_learn(m, 12'd2, 4'($urandom_range(0, 14)));
        default: add_lookup(m, 12'd2);
      endcase
    end
    fork
      for (int i = 0; i < 6; i++) begin
        automatic
        bit [47:0]
        m = mac_in_bucket(
            $urandom_range(0, 15), 12'd2, 9000 + $urandom_range(0, 39)
        );
        case ($urandom_range(
            0, 3
        ))
          0: fdb_cmd(OP_WRITE, m, 12'd2, 15'($urandom()), 11'd0);
          1: fdb_cmd(OP_DELETE, m, 12'd2, 15'd0, 11'd0);
          2: fdb_cmd(OP_LOOKUP, m, 12'd2, 15'd0, 11'd0);
          default: fdb_cmd(OP_FLUSH, 48'd0, 12'd0, 15'($urandom()), 11'd0);
        endcase
      end
      begin
        repeat (300) @(posedge clk);
        mib_ready <= 1'b0;
        repeat (200) @(posedge clk);
        mib_ready <= 1'b1;
      end
      drain();
    join
    drain();
    fdb_wr(REG_AGE_TIME, 32'd0);
    repeat (3000) @(posedge clk);
    dump_compare("after the random mix");

    check(exp_mib_q.size() == 0, "LEARN_FULL events missing");
    check(exp_lu_hit_q.size() == 0, "lookup answers missing");
    check(done_pulses > 20, "irq_fdb_done not pulsed per command");
    begin
      automatic int fulls = 0;
      foreach (model_full_count[i]) fulls += model_full_count[i];
      check(fulls == learn_full_irqs, "irq_learn_full count differs from LEARN_FULL events");
      $display("learns %0d, full %0d, lookups %0d, aging steps %0d, checks %0d", learn_accepts,
               fulls, lookups_done, age_steps, checks);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > 3000000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule
