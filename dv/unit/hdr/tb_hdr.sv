// Unit testbench of the header pipeline with models of the buffer, VLAN table and FDB

`timescale 1ns / 1ps

module tb_hdr;

  localparam NP = 15;
  localparam NC = 29;
  localparam HOST = 14;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  int cycle = 0;
  always #1.25 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  reg  [     28:0] post_valid = '0;
  wire [     28:0] post_ready;
  reg  [29*11-1:0] post_cell = '0;
  reg  [     14:0] host_dir_mask = '0;
  reg  [      2:0] host_dir_class = '0;
  wire             buf_req;
  wire [     14:0] buf_addr;
  reg              buf_gnt;
  reg              buf_rvalid = 1'b0;
  reg  [     63:0] buf_rdata = '0;
  wire             vlan_rd_valid;
  wire [     11:0] vlan_rd_vid;
  reg              vlan_rd_rvalid = 1'b0;
  reg  [     14:0] vlan_rd_members = '0;
  reg  [     14:0] vlan_rd_untagged = '0;
  reg              vlan_rd_learn = 1'b0;
  wire             fdb_lu_valid;
  reg              fdb_lu_ready;
  wire [     47:0] fdb_lu_mac;
  wire [     11:0] fdb_lu_vid;
  reg              fdb_lu_rvalid = 1'b0;
  reg              fdb_lu_hit = 1'b0;
  reg  [     14:0] fdb_lu_ports = '0;
  wire             fi_valid;
  reg              fi_ready;
  wire [     10:0] fi_cell;
  wire [     86:0] fi_data;
  wire             done_valid;
  wire [     10:0] done_cell;
  wire [      4:0] done_client;
  reg  [     14:0] cfg_rx_enable = '1;
  reg  [15*12-1:0] cfg_pvid = '0;
  reg  [ 15*3-1:0] cfg_default_pcp = '0;
  reg  [15*24-1:0] cfg_pcp_map = '0;

  icn_hdr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .post_valid      (post_valid),
      .post_ready      (post_ready),
      .post_cell       (post_cell),
      .host_dir_mask   (host_dir_mask),
      .host_dir_class  (host_dir_class),
      .buf_req         (buf_req),
      .buf_addr        (buf_addr),
      .buf_gnt         (buf_gnt),
      .buf_rvalid      (buf_rvalid),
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
      .fi_valid        (fi_valid),
      .fi_ready        (fi_ready),
      .fi_cell         (fi_cell),
      .fi_data         (fi_data),
      .done_valid      (done_valid),
      .done_cell       (done_cell),
      .done_client     (done_client),
      .cfg_sid_req     (1'b0),
      .cfg_sid_we      (1'b0),
      .cfg_sid_addr    (12'd0),
      .cfg_sid_wdata   (32'd0),
      .cfg_sid_ack     (),
      .cfg_sid_rdata   (),
      .cfg_sid_err     (),
      .cfg_rx_enable   (cfg_rx_enable),
      .cfg_pvid        (cfg_pvid),
      .cfg_default_pcp (cfg_default_pcp),
      .cfg_pcp_map     (cfg_pcp_map)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR t=%0t: %s", $time, msg);
      if (errors > 20) begin
        $display("TEST FAILED: too many errors");
        $fatal(1);
      end
    end
  endtask

  // Neighbour models
  bit [63:0] buffer[bit [14:0]];
  bit [30:0] vlan_table[bit [11:0]];
  bit [14:0] fdb_table[bit [59:0]];

  function automatic bit [30:0] vlan_of(bit [11:0] vid);
    return vlan_table.exists(vid) ? vlan_table[vid] : 31'd0;
  endfunction

  // buffer: data exactly ICN_BUF_RD_LAT (4) cycles after the grant
  int gnt_pct = 100;
  bit [14:0] rd_pipe[4];
  bit rd_pipe_v[4];
  always @(*) buf_gnt = buf_req && ((cycle % 100) < gnt_pct);
  always @(posedge clk) begin
    buf_rvalid <= rd_pipe_v[3];
    buf_rdata <= rd_pipe_v[3] ? (buffer.exists(rd_pipe[3]) ? buffer[rd_pipe[3]] : 64'hDEAD) : 'x;
    rd_pipe_v[3] <= rd_pipe_v[2];
    rd_pipe[3] <= rd_pipe[2];
    rd_pipe_v[2] <= rd_pipe_v[1];
    rd_pipe[2] <= rd_pipe[1];
    rd_pipe_v[1] <= rst_n && buf_req && buf_gnt;
    rd_pipe[1] <= buf_addr;
  end

  // VLAN table: answer two cycles after the read
  bit vlan_p1;
  bit [11:0] vlan_p1_vid;
  always @(posedge clk) begin
    bit [30:0] e;
    vlan_p1     <= rst_n && vlan_rd_valid;
    vlan_p1_vid <= vlan_rd_vid;
    e = vlan_of(vlan_p1_vid);
    vlan_rd_rvalid   <= vlan_p1;
    vlan_rd_members  <= vlan_p1 ? e[14:0] : 'x;
    vlan_rd_untagged <= vlan_p1 ? e[29:15] : 'x;
    vlan_rd_learn    <= vlan_p1 ? e[30] : 1'bx;
  end

  // FDB: in order, 4 to 9 cycles
  int fdb_ready_pct = 100;
  int fi_ready_pct = 100;
  typedef struct {
    int due;
    bit hit;
    bit [14:0] ports;
  } fdb_ans_t;
  fdb_ans_t fdb_q[$];
  int lookups = 0;
  always @(posedge clk) begin
    fdb_lu_ready <= ($urandom_range(0, 99) < fdb_ready_pct);
    fi_ready     <= ($urandom_range(0, 99) < fi_ready_pct);
  end
  always @(posedge clk) begin
    fdb_lu_rvalid <= 1'b0;
    if (rst_n && fdb_lu_valid && fdb_lu_ready) begin
      automatic int last_due = fdb_q.size() > 0 ? fdb_q[$].due : 0;
      automatic int due = cycle + $urandom_range(4, 9);
      automatic bit [59:0] key = {fdb_lu_vid, fdb_lu_mac};
      lookups++;
      if (due <= last_due) due = last_due + 1;
      fdb_q.push_back('{due: due, hit: fdb_table.exists(key),
                      ports: fdb_table.exists(key) ? fdb_table[key] : 15'd0});
    end
    if (fdb_q.size() > 0 && fdb_q[0].due <= cycle) begin
      fdb_lu_rvalid <= 1'b1;
      fdb_lu_hit    <= fdb_q[0].hit;
      fdb_lu_ports  <= fdb_q[0].ports;
      void'(fdb_q.pop_front());
    end
  end

  // Frames
  typedef struct {
    int port;
    int client;
    bit [10:0] head;
    bit [7:0] bytes[64];
    bit [14:0] hmask;
    bit [2:0] hclass;
  } frame_t;

  frame_t pending[bit [10:0]];
  frame_t port_q[NC][$];
  int results = 0;
  int lookups_expected = 0;
  int dones_expected = 0;
  bit [10:0] next_cell = 0;

  // Reference result, written from the forwarding rules
  function automatic bit [86:0] reference(frame_t f);
    bit [47:0] da = {f.bytes[0], f.bytes[1], f.bytes[2], f.bytes[3], f.bytes[4], f.bytes[5]};
    bit [15:0] t0 = {f.bytes[12], f.bytes[13]};
    bit is_tagged = (t0 == 16'h8100);
    bit [15:0] tci = {f.bytes[14], f.bytes[15]};
    bit [15:0] etype = is_tagged ? {f.bytes[16], f.bytes[17]} : t0;
    bit [11:0] pvid = cfg_pvid[12*f.port+:12];
    bit [11:0] vid = (!is_tagged || tci[11:0] == 0) ? pvid : tci[11:0];
    bit [2:0] pcp = is_tagged ? tci[15:13] : cfg_default_pcp[3*f.port+:3];
    bit [2:0] tc = cfg_pcp_map[24*f.port+3*pcp+:3];
    bit [30:0] v = vlan_of(vid);
    bit [14:0] members = v[14:0];
    bit [59:0] key = {vid, da};
    bit trap = (da[47:4] == 44'h0180C200000);
    bit [14:0] mask;
    bit [4:0] reason = 0;
    bit learn;
    bit [86:0] r = '0;
    // an R-TAG follows the VLAN tag or the SA, its number four bytes after its EtherType
    r[70] = (etype == 16'hF1C1);
    r[86:71] = is_tagged ? {f.bytes[20], f.bytes[21]} : {f.bytes[16], f.bytes[17]};
    r[61:58] = 4'(f.port);
    r[56] = (etype == 16'h88F7);
    r[44:33] = vid;
    r[47:45] = pcp;
    if (f.port == HOST) begin
      // an injected frame goes to its mask except the host port itself, and meets only the
      // receive enable and the empty-mask check
      mask = f.hmask & ~15'h4000;
      if (!cfg_rx_enable[HOST]) reason = 21;
      else if (mask == 0) reason = 10;
      r[14:0]  = (reason == 0) ? mask : 15'd0;
      r[29:15] = 15'h7FFF;
      r[32:30] = f.hclass;
      r[55:51] = reason;
      return r;
    end
    if (trap) mask = 15'h4000;
    else if (fdb_table.exists(key) && da != 48'hFFFFFFFFFFFF) mask = fdb_table[key] & members;
    else mask = members;
    mask[f.port] = 1'b0;
    if (!cfg_rx_enable[f.port]) reason = 21;
    else if (!members[f.port]) reason = 9;
    else if (mask == 0) reason = 10;
    learn = v[30] && !f.bytes[6][0] && (reason == 0 || reason == 10);
    r[14:0] = (reason == 0) ? mask : 15'd0;
    r[29:15] = v[29:15];
    r[32:30] = tc;
    r[48] = is_tagged && tci[12];
    r[49] = is_tagged;
    r[50] = learn;
    r[55:51] = reason;
    r[57] = trap;
    return r;
  endfunction

  // Random frame with the cases of interest
  bit [47:0] stations[8];
  function automatic frame_t make_frame(int port);
    frame_t f;
    bit [47:0] da, sa;
    int kind = $urandom_range(0, 9);
    f.port   = port;
    f.hmask  = 15'($urandom());
    f.hclass = 3'($urandom());
    if ($urandom_range(0, 5) == 0) f.hmask = $urandom_range(0, 1) ? 15'h4000 : 15'h0000;
    foreach (f.bytes[i]) f.bytes[i] = 8'($urandom());
    case (kind)
      0: da = 48'hFFFFFFFFFFFF;
      1: da = {44'h0180C200000, 4'($urandom())};
      2: da = {8'h01, 40'($urandom())};
      3: da = 48'h0180C2000010;
      default: da = stations[$urandom_range(0, 7)];
    endcase
    sa = $urandom_range(0, 4) == 0 ? {8'h03, 40'($urandom())} : stations[$urandom_range(0, 7)];
    for (int i = 0; i < 6; i++) begin
      f.bytes[i]   = da[47-8*i-:8];
      f.bytes[6+i] = sa[47-8*i-:8];
    end
    case ($urandom_range(
        0, 5
    ))
      0, 1: begin
        f.bytes[12] = 8'h81;
        f.bytes[13] = 8'h00;
        f.bytes[14] = {3'($urandom()), 1'($urandom()), 4'd0};
        f.bytes[15] = 8'($urandom_range(0, 6));
        if ($urandom_range(0, 2) == 0) {f.bytes[16], f.bytes[17]} = 16'hF1C1;
      end
      2: begin
        f.bytes[12] = 8'h81;
        f.bytes[13] = 8'h00;
        f.bytes[14] = {3'($urandom()), 1'($urandom()), 4'd0};
        f.bytes[15] = 8'd0;
        if ($urandom_range(0, 1)) {f.bytes[16], f.bytes[17]} = 16'h88F7;
      end
      3: {f.bytes[12], f.bytes[13]} = $urandom_range(0, 1) ? 16'h88F7 : 16'hF1C1;
      4: {f.bytes[12], f.bytes[13]} = 16'h0800;
      default: ;
    endcase
    return f;
  endfunction

  // Writers: one post outstanding per client, held until taken. Client c below 15 is port c's
  // express writer, client 15 + p the preemptable writer of line port p.
  always @(posedge clk) begin
    for (int p = 0; p < NC; p++) begin
      if (post_valid[p] && post_ready[p]) void'(port_q[p].pop_front());
    end
    for (int p = 0; p < NC; p++) begin
      if (port_q[p].size() > 0) begin
        post_valid[p] <= 1'b1;
        post_cell[11*p+:11] <= port_q[p][0].head;
        if (p == HOST) begin
          host_dir_mask  <= port_q[p][0].hmask;
          host_dir_class <= port_q[p][0].hclass;
        end
      end else begin
        post_valid[p] <= 1'b0;
      end
    end
  end

  // Post handshake rules: one taken per cycle, at most one every 8 cycles, and a preemptable
  // post only while no express post waits
  int last_take = -100;
  int pre_taken = 0;
  int pre_behind_exp = 0;
  always @(posedge clk) begin
    if (rst_n && (post_valid & post_ready) != 0) begin
      check($countones(post_valid & post_ready) == 1, "two posts taken in one cycle");
      check((post_ready & ~post_valid) == 0, "ready to a client without a post");
      check(cycle - last_take >= 8, "posts taken less than 8 cycles apart");
      if ((post_valid & post_ready & 29'h1FFF8000) != 0) begin
        check(post_valid[NP-1:0] == 0, "preemptable post taken while an express post waits");
        pre_taken++;
      end
      last_take = cycle;
    end
    if (rst_n && post_valid[NC-1:NP] != 0 && post_valid[NP-1:0] != 0) pre_behind_exp++;
  end

  // Results and done
  bit done_due = 0;
  bit [10:0] done_exp_cell;
  bit [4:0] done_exp_client;
  always @(posedge clk) begin
    if (rst_n) begin
      if (done_due) begin
        check(done_valid && done_cell == done_exp_cell && done_client == done_exp_client,
              "done not pulsed with the cell and client in the cycle after the write");
      end else begin
        check(!done_valid, "done without a frame info write");
      end
      done_due = 0;
      if (fi_valid && fi_ready) begin
        if (!pending.exists(fi_cell)) check(0, $sformatf("result for unknown cell %0d", fi_cell));
        else begin
          automatic frame_t f = pending[fi_cell];
          automatic bit [86:0] e = reference(f);
          check(fi_data == e, $sformatf(
                "cell %0d port %0d result %h, reference %h", fi_cell, f.port, fi_data, e));
          pending.delete(fi_cell);
          results++;
          done_due = 1;
          done_exp_cell = fi_cell;
          done_exp_client = 5'(f.client);
        end
      end
    end
  end

  task automatic send(int client, frame_t f);
    f.client = client;
    f.port = (client < NP) ? client : client - NP;
    f.head = next_cell;
    next_cell = next_cell + 11'd7;
    for (int w = 0; w < 16; w++) begin
      bit [63:0] word;
      for (int b = 0; b < 8; b++) word[8*b+:8] = (w < 8) ? f.bytes[8*w+b] : 8'hEE;
      buffer[{f.head, 4'(w)}] = word;
    end
    pending[f.head] = f;
    port_q[client].push_back(f);
    if (f.port != HOST) lookups_expected++;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (pending.size() > 0) begin
      @(posedge clk);
      if (++guard > 200000) begin
        $display("TEST FAILED: %0d frames never finished", pending.size());
        $fatal(1);
      end
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic setup_tables();
    for (int i = 0; i < 8; i++) stations[i] = {8'h02, 40'($urandom())};
    vlan_table.delete();
    fdb_table.delete();
    for (int v = 0; v < 8; v++)
      vlan_table[12'(v)] = {
        1'($urandom_range(0, 3) != 0), 15'($urandom()), 15'($urandom()) | 15'h3FF0
      };
    for (int i = 0; i < 8; i++)
      for (int v = 0; v < 8; v++)
        if ($urandom_range(0, 1))
          fdb_table[{12'(v), stations[i]}] = 15'(1 << $urandom_range(0, 14));
    fdb_table[{12'd1, 48'hFFFFFFFFFFFF}] = 15'h0001;
    fdb_table[{12'd2, 48'h0180C2000003}] = 15'h0002;
    for (int p = 0; p < NP; p++) begin
      cfg_pvid[12*p+:12] = 12'($urandom_range(1, 6));
      cfg_default_pcp[3*p+:3] = 3'($urandom());
      cfg_pcp_map[24*p+:24] = 24'($urandom());
      cfg_rx_enable[p] = ($urandom_range(0, 7) != 0);
    end
  endtask

  // Directed cases
  task automatic directed();
    frame_t f;
    bit [47:0] da;
    vlan_table[12'd1] = {1'b1, 15'h0F00, 15'h0F28};
    vlan_table[12'd5] = {1'b0, 15'h0000, 15'h0031};
    cfg_pvid[12*3+:12] = 12'd1;
    cfg_default_pcp[3*3+:3] = 3'd5;
    cfg_pcp_map[24*3+:24] = 24'hFAC688;
    cfg_rx_enable[3] = 1'b1;
    // untagged to a known station on port 5 of VID 1
    da = 48'h020000000005;
    fdb_table[{12'd1, da}] = 15'h0020;
    f = make_frame(3);
    for (int i = 0; i < 6; i++) f.bytes[i] = da[47-8*i-:8];
    f.bytes[6] = 8'h02;
    {f.bytes[12], f.bytes[13]} = 16'h0800;
    send(3, f);
    // priority tag: VID 0 takes the PVID and keeps PCP 6
    {f.bytes[12], f.bytes[13], f.bytes[14], f.bytes[15]} = 32'h8100_C000;
    send(3, f);
    // is_tagged VID 5 with DEI, PTP after the tag
    {f.bytes[14], f.bytes[15], f.bytes[16], f.bytes[17]} = 32'h3005_88F7;
    send(3, f);
    // link-local trap, untagged
    f.bytes[0] = 8'h01;
    f.bytes[1] = 8'h80;
    f.bytes[2] = 8'hC2;
    f.bytes[3] = 8'h00;
    f.bytes[4] = 8'h00;
    f.bytes[5] = 8'h0E;
    {f.bytes[12], f.bytes[13]} = 16'h88CC;
    send(3, f);
    // ingress port not a member
    cfg_pvid[12*4+:12] = 12'd1;
    cfg_rx_enable[4]   = 1'b1;
    send(4, f);
    // receive disabled
    cfg_rx_enable[2] = 1'b0;
    send(2, f);
    wait_idle();
    cfg_rx_enable[2] = 1'b1;
    // injected frames: no port, port 14 alone, port 14 and port 0, then receive disabled
    cfg_rx_enable[HOST] = 1'b1;
    f.hclass = 3'd6;
    f.hmask = 15'h0000;
    send(HOST, f);
    f.hmask = 15'h4000;
    send(HOST, f);
    f.hmask = 15'h4001;
    send(HOST, f);
    wait_idle();
    cfg_rx_enable[HOST] = 1'b0;
    f.hmask = 15'h0006;
    send(HOST, f);
    wait_idle();
    cfg_rx_enable[HOST] = 1'b1;
  endtask

  initial begin
    int t0, n;
    for (int i = 0; i < 8; i++) stations[i] = {8'h02, 40'($urandom())};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed();
    $display("directed cases done, %0d results", results);

    // Random frames with stalls on every neighbour
    for (int round = 0; round < 4; round++) begin
      setup_tables();
      gnt_pct = (round == 1) ? 60 : 100;
      fdb_ready_pct = (round >= 2) ? 50 : 100;
      fi_ready_pct = (round == 3) ? 40 : 100;
      for (int i = 0; i < 300; i++) begin
        automatic int c = $urandom_range(0, NC - 1);
        send(c, make_frame((c < NP) ? c : c - NP));
      end
      wait_idle();
    end

    // Throughput: all ports posting, every neighbour ready
    gnt_pct = 100;
    fdb_ready_pct = 100;
    fi_ready_pct = 100;
    repeat (10) @(posedge clk);
    n  = results;
    t0 = cycle;
    for (int i = 0; i < 200; i++) begin
      automatic int c = i % NC;
      send(c, make_frame((c < NP) ? c : c - NP));
    end
    wait_idle();
    $display("200 frames in %0d cycles", cycle - t0);
    check(cycle - t0 <= 200 * 8 + 80, "header pipeline slower than one frame per 8 cycles");
    check(results - n == 200, "frames lost in the throughput run");

    $display("%0d preemptable posts taken, %0d cycles with them behind express posts", pre_taken,
             pre_behind_exp);
    check(pre_taken > 300 && pre_behind_exp > 100, "too few preemptable posts behind express ones");
    check(lookups == lookups_expected, $sformatf(
          "%0d FDB lookups for %0d frames from the ports", lookups, lookups_expected));
    $display("results %0d, lookups %0d, checks %0d", results, lookups, checks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > 500000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule
