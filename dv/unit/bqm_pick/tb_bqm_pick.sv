// Unit test of the registered pick under hold and enable patterns

`timescale 1ns / 1ps

module tb_bqm_pick;

  localparam int N = 4;
  localparam int CYCLES = 4000;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         enable = 1'b1;
  logic         hold = 1'b0;
  logic [N-1:0] req = '0;
  logic [N-1:0] active = '0;
  wire  [N-1:0] gnt;
  wire  [N-1:0] pick_q;
  int           errors = 0;

  always #1 clk = ~clk;

  icn_bqm_pick #(
      .N(N)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .hold  (hold),
      .req   (req),
      .gnt   (gnt),
      .pick_q(pick_q)
  );

  function automatic void fail(string msg);
    $display("TEST FAILED: %s (at %0t)", msg, $time);
    errors++;
  endfunction

  // Clients request again in the cycle after their grant, as the buffer clients do
  always @(posedge clk) begin
    if (gnt & ~req) fail("grant without a request");
    if ($countones(gnt) > 1) fail("more than one grant");
    req <= active;
  end

  // Hold patterns: period and the cycles of each period that hold
  int grants[N];
  int wait_now[N];
  int wait_max[N];
  int open_cycles;

  task automatic run(string name, int clients, int period, int held, bit random_enable);
    int phase = 0;
    active = '0;
    for (int i = 0; i < clients; i++) active[i] = 1'b1;
    foreach (grants[i]) begin
      grants[i]   = 0;
      wait_now[i] = 0;
      wait_max[i] = 0;
    end
    open_cycles = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      hold   = (phase < held);
      enable = random_enable ? ($urandom_range(0, 3) != 0) : 1'b1;
      phase  = (phase + 1) % period;
      @(posedge clk);
      #0;
      if (enable && !hold) open_cycles++;
      for (int i = 0; i < clients; i++) begin
        if (gnt[i]) begin
          grants[i]++;
          wait_now[i] = 0;
        end else if (req[i] && |gnt) begin
          wait_now[i]++;
          if (wait_now[i] > wait_max[i]) wait_max[i] = wait_now[i];
        end
      end
    end
    active = '0;
    repeat (4) @(posedge clk);

    // every client gets at least half of an even share of the grants given
    for (int i = 0; i < clients; i++) begin
      int total = 0;
      foreach (grants[j]) total += grants[j];
      $display("%s: client %0d granted %0d of %0d, at most %0d other grants while it waited",
               name, i, grants[i], total, wait_max[i]);
      if (grants[i] * 2 * clients < total) fail($sformatf("%s: client %0d starved", name, i));
      if (wait_max[i] > clients - 1) fail($sformatf("%s: client %0d passed over too often", name, i));
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    run("2 clients, hold every other cycle", 2, 2, 1, 1'b0);
    run("3 clients, hold every other cycle", 3, 2, 1, 1'b0);
    run("4 clients, hold two cycles in three", 4, 3, 2, 1'b0);
    run("4 clients, hold one cycle in three", 4, 3, 1, 1'b0);
    run("4 clients, no hold", 4, 1, 0, 1'b0);
    run("4 clients, hold every other cycle, random enable", 4, 2, 1, 1'b1);
    run("3 clients, hold three cycles in four", 3, 4, 3, 1'b0);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
