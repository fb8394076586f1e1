// Unit testbench of stream identification with a table model that scans the entries in order

`timescale 1ns / 1ps

module tb_stream_id #(
    parameter int SID_ENTRIES = 128,
    parameter int FRER_FUNCS  = 128
);

  localparam NE = SID_ENTRIES;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  int cycle = 0;
  always #1.25 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  reg         cfg_req = 1'b0;
  reg         cfg_we = 1'b0;
  reg  [11:0] cfg_addr = '0;
  reg  [31:0] cfg_wdata = '0;
  wire        cfg_ack;
  wire [31:0] cfg_rdata;
  wire        cfg_err;
  reg         id_valid = 1'b0;
  reg  [47:0] id_da = '0;
  reg  [47:0] id_sa = '0;
  reg  [11:0] id_vid = '0;
  wire        id_rvalid;
  wire        id_hit;
  wire [ 6:0] id_handle;

  icn_stream_id #(
      .SID_ENTRIES(SID_ENTRIES),
      .FRER_FUNCS (FRER_FUNCS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_req  (cfg_req),
      .cfg_we   (cfg_we),
      .cfg_addr (cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_ack  (cfg_ack),
      .cfg_rdata(cfg_rdata),
      .cfg_err  (cfg_err),
      .id_valid (id_valid),
      .id_da    (id_da),
      .id_sa    (id_sa),
      .id_vid   (id_vid),
      .id_rvalid(id_rvalid),
      .id_hit   (id_hit),
      .id_handle(id_handle)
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

  // Table model
  bit [47:0] m_mac[NE];
  bit [11:0] m_vid[NE];
  bit m_valid[NE];
  bit m_type[NE];
  bit [6:0] m_handle[NE];

  function automatic void model_write(bit [11:0] addr, bit [31:0] data);
    int e = addr[10:4];
    case (addr[3:2])
      2'd0: m_mac[e][31:0] = data;
      2'd1: begin
        m_mac[e][47:32] = data[15:0];
        m_vid[e] = data[27:16];
      end
      2'd2: begin
        m_valid[e] = data[0];
        m_type[e] = data[1];
        m_handle[e] = data[14:8];
      end
      default: ;
    endcase
  endfunction

  function automatic bit [31:0] model_read(bit [11:0] addr);
    int e = addr[10:4];
    case (addr[3:2])
      2'd0: return m_mac[e][31:0];
      2'd1: return {4'd0, m_vid[e], m_mac[e][47:32]};
      2'd2: return {17'd0, m_handle[e], 6'd0, m_type[e], m_valid[e]};
      default: return 0;
    endcase
  endfunction

  // an entry beyond the table, or a handle with no FRER function, is refused
  function automatic bit addr_bad(bit [11:0] addr, bit we, bit [31:0] data);
    return addr[11] || (addr[3:2] == 2'd3) || (int'(addr[10:4]) >= NE) ||
        (we && addr[3:2] == 2'd2 && int'(data[14:8]) >= FRER_FUNCS);
  endfunction

  // Expected answers: hit and handle of the lowest entry that matches
  typedef struct {
    bit hit;
    bit [6:0] handle;
  } answer_t;

  answer_t exp_q[$];
  int hits = 0;
  int lookups = 0;
  int multi = 0;

  function automatic answer_t model_lookup(bit [47:0] da, bit [47:0] sa, bit [11:0] vid);
    answer_t a;
    int n = 0;
    a.hit = 0;
    a.handle = 0;
    for (int e = NE - 1; e >= 0; e--) begin
      if (m_valid[e] && m_vid[e] == vid && m_mac[e] == (m_type[e] ? sa : da)) begin
        a.hit = 1;
        a.handle = m_handle[e];
        n++;
      end
    end
    if (n > 1) multi++;
    return a;
  endfunction

  // Pools that make collisions likely, smaller for a small table
  localparam int POOL = (NE < 128) ? NE / 4 : 64;
  bit [47:0] mac_pool[64];
  bit [11:0] vid_pool[4];

  // Register accesses: one at a time, each checked against the model as it stood
  typedef struct {
    bit we;
    bit [11:0] addr;
    bit [31:0] data;
  } access_t;

  access_t acc_q[$];
  bit acc_busy = 0;
  bit [31:0] acc_expect;
  bit acc_expect_err;
  int accesses = 0;

  // Lookup driver: a random frame in a given share of cycles
  int look_pct = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // lookups sampled at this edge see the entries from before this edge's write
      if (id_valid) begin
        exp_q.push_back(model_lookup(id_da, id_sa, id_vid));
        lookups++;
      end
      if (cfg_req) begin
        acc_expect_err = addr_bad(cfg_addr, cfg_we, cfg_wdata);
        acc_expect = (cfg_we || acc_expect_err) ? 32'd0 : model_read(cfg_addr);
        if (cfg_we && !acc_expect_err) model_write(cfg_addr, cfg_wdata);
      end

      if (id_rvalid) begin
        answer_t a;
        check(exp_q.size() > 0, "answer without a lookup");
        if (exp_q.size() > 0) begin
          a = exp_q.pop_front();
          check(id_hit == a.hit && id_handle == a.handle, $sformatf(
                "lookup: got hit %0d handle %0d, expected hit %0d handle %0d", id_hit, id_handle,
                a.hit, a.handle));
          if (a.hit) hits++;
        end
      end
      if (cfg_ack) begin
        check(acc_busy, "ack without a request");
        check(cfg_err == acc_expect_err, "pslverr differs");
        check(cfg_rdata == acc_expect, $sformatf(
              "read data %08x, expected %08x", cfg_rdata, acc_expect));
        acc_busy = 0;
        accesses++;
      end

      cfg_req <= 1'b0;
      if (!acc_busy && !cfg_req && acc_q.size() > 0) begin
        access_t x;
        x = acc_q.pop_front();
        cfg_req   <= 1'b1;
        cfg_we    <= x.we;
        cfg_addr  <= x.addr;
        cfg_wdata <= x.data;
        acc_busy = 1;
      end

      id_valid <= ($urandom_range(0, 99) < look_pct);
      id_da    <= ($urandom_range(0, 9) == 0) ? {$urandom, $urandom} : mac_pool[$urandom_range(0, POOL - 1)];
      id_sa    <= ($urandom_range(0, 9) == 0) ? {$urandom, $urandom} : mac_pool[$urandom_range(0, POOL - 1)];
      id_vid   <= vid_pool[$urandom_range(0, 3)];
    end
  end

  task automatic write(bit [11:0] addr, bit [31:0] data);
    access_t x;
    x.we = 1;
    x.addr = addr;
    x.data = data;
    acc_q.push_back(x);
  endtask

  task automatic read(bit [11:0] addr);
    access_t x;
    x.we = 0;
    x.addr = addr;
    x.data = $urandom;
    acc_q.push_back(x);
  endtask

  task automatic wait_idle();
    while (acc_q.size() > 0 || acc_busy || cfg_req) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // A third of the entries copy the key of another, so that several entries match
  task automatic program_entry(int e);
    bit [47:0] mac = mac_pool[$urandom_range(0, POOL - 1)];
    bit [11:0] vid = vid_pool[$urandom_range(0, 3)];
    bit [31:0] ctrl;
    int other = $urandom_range(0, NE - 1);
    if ($urandom_range(0, 2) == 0) begin
      mac = m_mac[other];
      vid = m_vid[other];
    end
    write(12'(16 * e), mac[31:0]);
    write(12'(16 * e + 4), {$urandom_range(0, 15), 4'd0, vid, mac[47:32]});
    ctrl = $urandom;
    ctrl[14:8] = 7'(int'(ctrl[14:8]) % FRER_FUNCS);
    ctrl[0] = ($urandom_range(0, 3) != 0);
    write(12'(16 * e + 8), ctrl);
  endtask

  int t0;

  initial begin
    for (int e = 0; e < NE; e++) begin
      m_mac[e] = 0;
      m_vid[e] = 0;
      m_valid[e] = 0;
      m_type[e] = 0;
      m_handle[e] = 0;
    end
    for (int i = 0; i < 64; i++) mac_pool[i] = {$urandom, $urandom};
    vid_pool[0] = 1;
    vid_pool[1] = 12'd100;
    vid_pool[2] = 12'hFFF;
    vid_pool[3] = 12'd7;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Reset values and unmapped offsets
    for (int a = 0; a < 4096; a += 4) if (a < 2048 || (a % 64) == 12) read(12'(a));
    wait_idle();
    $display("reset values read at cycle %0d, %0d accesses", cycle, accesses);
    write(12'h80C, 32'hFFFF_FFFF);
    write(12'h00C, 32'hFFFF_FFFF);
    read(12'h00C);
    wait_idle();

    // Every entry programmed from the pools, then lookups with no writes
    for (int e = 0; e < NE; e++) program_entry(e);
    wait_idle();
    for (int e = 0; e < NE; e++) for (int w = 0; w < 3; w++) read(12'(16 * e + 4 * w));
    wait_idle();
    look_pct = 100;
    t0 = cycle;
    repeat (3000) @(posedge clk);
    look_pct = 0;
    repeat (5) @(posedge clk);
    check(lookups >= 2990, $sformatf("only %0d lookups in 3,000 cycles", lookups));

    // Entries rewritten while frames are looked up every cycle
    look_pct = 100;
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 40; i++) program_entry($urandom_range(0, NE - 1));
      for (int i = 0; i < 10; i++) read(12'(16 * $urandom_range(0, NE - 1) + 4 * $urandom_range(0, 2)));
      wait_idle();
    end
    look_pct = 60;
    for (int round = 0; round < 10; round++) begin
      for (int i = 0; i < 40; i++) write(12'(16 * $urandom_range(0, NE - 1) + 8), $urandom);
      wait_idle();
    end
    look_pct = 0;
    repeat (5) @(posedge clk);

    check(exp_q.size() == 0, "lookups left without an answer");
    check(hits > 1000 && hits < lookups - 500, $sformatf(
          "poor mix: %0d hits of %0d lookups", hits, lookups));
    check(multi > 300, $sformatf("only %0d lookups matched several entries", multi));
    $display("lookups %0d, hits %0d, several matches %0d, accesses %0d, checks %0d", lookups, hits,
             multi, accesses, checks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > 200000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule
