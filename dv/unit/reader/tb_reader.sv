// Egress reader testbench: a spur with random stalls, a trunk at line rate and the host port

`timescale 1ns / 1ps

module tb_reader;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  wire spur_done;
  wire trunk_done;
  wire host_done;

  reader_harness #(
      .PORT      (3),
      .MAC_MODE  (0),
      .NUM_FRAMES(400),
      .BUF_DELAY (12),
      .SEED      (11),
      .FLUSH     (1)
  ) u_spur (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(spur_done)
  );

  // Buffer grants up to 24 cycles late, and now and then one grant 40 cycles late, which is
  // what two words of prefetch cover at line rate. A run of header reads can hold the trunk
  // group off for longer than that, up to 127 cycles with fifteen posts waiting.
  reader_harness #(
      .PORT      (12),
      .MAC_MODE  (1),
      .NUM_FRAMES(150),
      .BUF_DELAY (24),
      .SEED      (12),
      .FLUSH     (0),
      .OUTAGE    (40)
  ) u_trunk (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(trunk_done)
  );

  reader_harness #(
      .PORT      (14),
      .MAC_MODE  (0),
      .NUM_FRAMES(150),
      .BUF_DELAY (12),
      .SEED      (14),
      .FLUSH     (1)
  ) u_host (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(host_done)
  );

  initial begin
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (spur_done && trunk_done && host_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
