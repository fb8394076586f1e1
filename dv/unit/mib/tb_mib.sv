// Unit testbench for icn_mib

`timescale 1ns / 1ps

module tb_mib;

  localparam NUM_SRC = 19;
  localparam NP = 15;
  localparam WORDS = 64;
  localparam RX_FRAMES = 0;
  localparam TX_FRAMES = 3;
  localparam WINDOW = 12;
  localparam LAST_NAMED = 19;
  localparam DROP_BASE = 32;
  localparam DROP_COUNT = 23;

  // sources that merge events, as at the top level: the reassembly unit and the line ports
  localparam logic [NUM_SRC-1:0] COUNT_SRC = 19'b111_1111_1111_1110_1000;

  // longest wait of a source for its event to be taken, as stated for the event ports
  localparam MIB_WAIT = 2 * NUM_SRC;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  logic init_done;
  logic [NUM_SRC-1:0] ev_valid = '0;
  logic [NUM_SRC-1:0] ev_ready;
  logic [4*NUM_SRC-1:0] ev_port = '0;
  logic [6*NUM_SRC-1:0] ev_counter = '0;
  logic [16*NUM_SRC-1:0] ev_octets = '0;
  logic cfg_req = 1'b0;
  logic cfg_we = 1'b0;
  logic [11:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_ack;
  logic [31:0] cfg_rdata;
  logic cfg_err;

  icn_mib #(
      .NUM_SRC  (NUM_SRC),
      .COUNT_SRC(COUNT_SRC)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .ev_valid  (ev_valid),
      .ev_ready  (ev_ready),
      .ev_port   (ev_port),
      .ev_counter(ev_counter),
      .ev_octets (ev_octets),
      .cfg_req   (cfg_req),
      .cfg_we    (cfg_we),
      .cfg_addr  (cfg_addr),
      .cfg_wdata (cfg_wdata),
      .cfg_ack   (cfg_ack),
      .cfg_rdata (cfg_rdata),
      .cfg_err   (cfg_err)
  );

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  // Counter model with a history of values, one entry per change
  typedef struct {
    int cycle;
    logic [31:0] value;
  } hist_t;

  logic [31:0] model[NP][WORDS];
  hist_t history[NP][WORDS][$];

  function automatic void model_set(int p, int w, logic [31:0] v);
    model[p][w] = v;
    history[p][w].push_back('{cyc, v});
    if (history[p][w].size() > 64) void'(history[p][w].pop_front());
  endfunction

  // A merged event adds its octet field to any counter other than the frame counters
  function automatic void model_event(int src, int p, int c, logic [15:0] octets);
    automatic bit group = (c == RX_FRAMES || c == TX_FRAMES);
    model_set(p, c, model[p][c] + ((COUNT_SRC[src] && !group) ? 32'(octets) : 32'd1));
    if (group) begin
      automatic logic [63:0] pair = {model[p][c+2], model[p][c+1]} + 64'(octets);
      model_set(p, c + 1, pair[31:0]);
      if (pair[63:32] != model[p][c+2]) model_set(p, c + 2, pair[63:32]);
    end
  endfunction

  // value held at some cycle in [from, to]
  function automatic bit seen_in_window(int p, int w, logic [31:0] v, int from, int to);
    for (int i = 0; i < history[p][w].size(); i++) begin
      automatic int start = history[p][w][i].cycle;
      automatic int stop = (i + 1 < history[p][w].size()) ? history[p][w][i+1].cycle : to;
      if (history[p][w][i].value == v && stop >= from && start <= to) return 1;
    end
    return 0;
  endfunction

  // Event sources: each source holds its event until taken
  typedef enum {
    MODE_OFF,
    MODE_RANDOM,
    MODE_FULL,
    MODE_HOT
  } mode_e;

  mode_e src_mode = MODE_OFF;
  int hot_port = 0;
  int hot_counter = 0;
  int src_budget[NUM_SRC];
  int taken_total = 0;

  function automatic void new_event(int i);
    int p;
    int c;
    logic [15:0] o;
    if (src_mode == MODE_HOT) begin
      p = hot_port;
      c = hot_counter;
      o = 16'hFFFF;
    end else begin
      automatic int pick = $urandom_range(0, 99);
      p = (pick < 25) ? 0 : $urandom_range(0, NP - 1);
      if (pick < 25) c = RX_FRAMES;
      else if (pick < 60) c = ($urandom_range(0, 1) != 0) ? RX_FRAMES : TX_FRAMES;
      else if (pick < 75) c = $urandom_range(6, LAST_NAMED);
      else c = $urandom_range(DROP_BASE, DROP_BASE + DROP_COUNT - 1);
      o = ($urandom_range(0, 3) == 0) ? 16'($urandom) : 16'($urandom_range(64, 1522));
      if (COUNT_SRC[i] && c != RX_FRAMES && c != TX_FRAMES)
        o = ($urandom_range(0, 1) != 0) ? 16'd1 : 16'($urandom_range(2, 1023));
    end
    ev_port[4*i+:4] = 4'(p);
    ev_counter[6*i+:6] = 6'(c);
    ev_octets[16*i+:16] = o;
  endfunction

  // Handshakes are final at the falling edge, and sources move after the rising edge
  logic [NUM_SRC-1:0] take = '0;

  int wait_cycles[NUM_SRC];
  int wait_max = 0;

  always @(negedge clk) begin
    take = ev_valid & ev_ready;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (ev_valid[i]) wait_cycles[i]++;
      if (take[i]) begin
        taken_total++;
        if (wait_cycles[i] > wait_max) wait_max = wait_cycles[i];
        wait_cycles[i] = 0;
      end
    end
  end

  always @(posedge clk) begin
    #0.2;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (take[i]) begin
        model_event(i, ev_port[4*i+:4], ev_counter[6*i+:6], ev_octets[16*i+:16]);
        ev_valid[i] = 1'b0;
        src_budget[i]--;
      end
      if (!ev_valid[i] && src_mode != MODE_OFF && src_budget[i] > 0) begin
        if (src_mode != MODE_RANDOM || $urandom_range(0, 3) != 0) begin
          new_event(i);
          ev_valid[i] = 1'b1;
        end
      end
    end
    take = '0;
  end

  // Software reads
  task automatic cfg_access(input bit we, input logic [11:0] addr, output logic [31:0] data,
                            output bit err, output int req_cycle, output int ack_cycle);
    int guard = 0;
    @(posedge clk);
    #0.3;
    cfg_req = 1'b1;
    cfg_we = we;
    cfg_addr = addr;
    cfg_wdata = $urandom;
    req_cycle = cyc;
    @(posedge clk);
    #0.3;
    cfg_req = 1'b0;
    while (1) begin
      @(negedge clk);
      if (cfg_ack) break;
      if (++guard > 100) begin
        fail($sformatf("no ack for %h", addr));
        break;
      end
    end
    data = cfg_rdata;
    err = cfg_err;
    ack_cycle = cyc;
  endtask

  task automatic read_counter(int p, int w, output logic [31:0] data, output int req_cycle,
                              output int ack_cycle);
    bit err;
    cfg_access(0, 12'(p * 'h100 + w * 4), data, err, req_cycle, ack_cycle);
    if (err) fail($sformatf("read of port %0d word %0d returned an error", p, w));
  endtask

  task automatic check_exact(int p, int w, string what);
    logic [31:0] data;
    int rq;
    int ak;
    read_counter(p, w, data, rq, ak);
    if (data !== model[p][w])
      fail($sformatf("%s: port %0d word %0d read %h, expected %h", what, p, w, data, model[p][w]));
  endtask

  function automatic bit mapped(int w);
    return w <= LAST_NAMED || (w >= DROP_BASE && w < DROP_BASE + DROP_COUNT);
  endfunction

  task automatic check_all(string what);
    for (int p = 0; p < NP; p++)
      for (int w = 0; w < WORDS; w++) if (mapped(w)) check_exact(p, w, what);
  endtask

  task automatic drain();
    src_mode = MODE_OFF;
    while (ev_valid != '0) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  function automatic bit busy_sources();
    for (int i = 0; i < NUM_SRC; i++) if (src_budget[i] > 0) return 1;
    return 0;
  endfunction

  task automatic start(mode_e mode, int budget);
    for (int i = 0; i < NUM_SRC; i++) src_budget[i] = budget;
    src_mode = mode;
  endtask

  // Concurrent reads: the value must have been held within the read's window
  task automatic random_read_check();
    logic [31:0] data;
    int rq;
    int ak;
    automatic int p = ($urandom_range(0, 1) != 0) ? 0 : $urandom_range(0, NP - 1);
    automatic int w = $urandom_range(0, 11);
    read_counter(p, w, data, rq, ak);
    if (!seen_in_window(p, w, data, rq - WINDOW, ak))
      fail($sformatf(
           "concurrent read port %0d word %0d got %h, never held in its window", p, w, data));
  endtask

  // A low-word read followed by the high-word read must give one 64-bit value of the pair
  task automatic pair_read_check(int p, int lo);
    logic [31:0] lo_val;
    logic [31:0] hi_val;
    int rq;
    int ak;
    int rq2;
    int ak2;
    bit ok = 0;
    read_counter(p, lo, lo_val, rq, ak);
    read_counter(p, lo + 1, hi_val, rq2, ak2);
    // find a cycle in the low read's window where both words matched
    for (int t = rq - WINDOW; t <= ak && !ok; t++) begin
      if (value_at(p, lo, t) == lo_val && value_at(p, lo + 1, t) == hi_val) ok = 1;
    end
    if (!ok)
      fail($sformatf(
           "octet pair of port %0d word %0d read %h:%h, not a value of the pair",
           p,
           lo,
           hi_val,
           lo_val
           ));
  endtask

  // A low-word read latches the high word. Reads of other counters, a carry into the high word
  // and the other pair's reads must leave the latch alone until the high word of the pair is read.
  task automatic latch_check(int p, int frames);
    automatic int lo = frames + 1;
    automatic int hi = frames + 2;
    automatic int other = (frames == RX_FRAMES) ? TX_FRAMES : RX_FRAMES;
    automatic string name = (frames == RX_FRAMES) ? "RX" : "TX";
    logic [31:0] hi_before;
    logic [31:0] value;
    int rq;
    int ak;

    // low word just below a carry
    hi_before = model[p][hi];
    hot_port = p;
    hot_counter = frames;
    start(MODE_HOT, 65536 / NUM_SRC + 10);
    while (model[p][lo] < 32'hFFE0_0000 && model[p][hi] == hi_before) @(negedge clk);
    drain();
    if (model[p][hi] != hi_before) fail($sformatf("%s latch phase overshot the carry", name));

    read_counter(p, lo, value, rq, ak);
    if (value !== model[p][lo])
      fail($sformatf("%s low word %h, expected %h", name, value, model[p][lo]));

    // other counters before the carry
    check_exact((p + 1) % NP, hi, {name, " high word of another port while latched"});
    check_exact(p, frames, {name, " frame counter while latched"});

    start(MODE_HOT, 20);
    while (busy_sources()) @(negedge clk);
    drain();
    if (model[p][hi] == hi_before) fail($sformatf("%s latch phase produced no carry", name));

    // and after it, including the other pair of the same port
    check_exact((p + 3) % NP, hi, {name, " high word of another port after the carry"});
    check_exact(p, other + 1, {name, " latched, other low word"});
    check_exact(p, other + 2, {name, " latched, other high word"});

    read_counter(p, hi, value, rq, ak);
    if (value !== hi_before)
      fail($sformatf("%s latched high word %h, expected %h from the low read", name, value,
                     hi_before));
    check_exact(p, hi, {name, " high word read after the latched one"});
  endtask

  function automatic logic [31:0] value_at(int p, int w, int t);
    logic [31:0] v = 32'h0;
    for (int i = 0; i < history[p][w].size(); i++)
    if (history[p][w][i].cycle <= t) v = history[p][w][i].value;
    return v;
  endfunction

  logic [31:0] data;
  bit err;
  int rq;
  int ak;

  initial begin
    for (int p = 0; p < NP; p++)
    for (int w = 0; w < WORDS; w++) begin
      model[p][w] = 32'h0;
      history[p][w].push_back('{0, 32'h0});
    end

    // Events offered during the init walk wait for it
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ev_valid[4] = 1'b1;
    ev_port[4*4+:4] = 4'd7;
    ev_counter[6*4+:6] = 6'd40;
    src_budget[4] = 1;
    for (int i = 0; i < 1000 && !init_done; i++) begin
      @(negedge clk);
      if (ev_ready != '0 && !init_done) fail("event taken during the init walk");
    end
    if (!init_done) fail("init walk did not end");
    repeat (5) @(negedge clk);
    if (ev_valid[4]) fail("held event not taken after init");

    // Every counter starts from 0 whatever the RAM held
    check_all("after init");

    // Errors
    cfg_access(1, 12'h000, data, err, rq, ak);
    if (!err) fail("write to a counter did not return an error");
    cfg_access(1, 12'h104, data, err, rq, ak);
    if (!err) fail("write to a counter did not return an error");
    cfg_access(0, 12'hF00, data, err, rq, ak);
    if (!err) fail("read of port 15 did not return an error");
    cfg_access(0, 12'hFFC, data, err, rq, ak);
    if (!err) fail("read of port 15 did not return an error");
    for (int w = 0; w < WORDS; w++) begin
      automatic int p = $urandom_range(0, NP - 1);
      cfg_access(0, 12'(p * 'h100 + w * 4), data, err, rq, ak);
      if (err == mapped(w))
        fail($sformatf(
             "read of port %0d word %0d: error %b on a%s word",
             p,
             w,
             err,
             mapped(
                 w
             ) ? " mapped" : "n unmapped"
             ));
    end
    check_exact(0, 0, "after write attempt");

    // Random events from every source with concurrent reads
    start(MODE_RANDOM, 1500);
    for (int n = 0; busy_sources(); n++) begin
      random_read_check();
      if ((n % 8) == 0) pair_read_check(0, 1);
      if ((n % 8) == 4) pair_read_check($urandom_range(0, NP - 1), 4);
    end
    drain();
    check_all("after random traffic");
    $display("random phase: %0d events", taken_total);

    // Every source offers an event in every cycle while software reads back to back. No source
    // may wait longer than the bound the event ports are sized for.
    wait_max = 0;
    start(MODE_FULL, 1000);
    while (busy_sources()) random_read_check();
    drain();
    check_all("after full load");
    $display("full load: longest wait %0d cycles, bound %0d", wait_max, MIB_WAIT);
    if (wait_max > MIB_WAIT)
      fail($sformatf("a source waited %0d cycles, above %0d", wait_max, MIB_WAIT));

    // Every source on one counter, back to back, until the octet low word carries
    hot_port = 5;
    hot_counter = TX_FRAMES;
    start(MODE_HOT, 4000);
    while (busy_sources()) begin
      random_read_check();
      pair_read_check(5, 4);
    end
    drain();
    check_all("after back-to-back traffic");
    if (model[5][5] == 0) fail("back-to-back phase did not carry into the high octet word");
    $display("hot phase: %0d events in total, port 5 TX octets %h%h", taken_total, model[5][5],
             model[5][4]);

    // The latch holds the high word across other reads and a carry
    latch_check(9, RX_FRAMES);
    latch_check(12, TX_FRAMES);

    check_all("end");

    if (errors == 0) begin
      $display("TEST PASSED: mib, %0d events", taken_total);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #5ms;
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
