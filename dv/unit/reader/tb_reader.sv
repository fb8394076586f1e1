// Egress reader testbench: a spur with random stalls and R-TAG insertion, a trunk at line rate
// and the host port

`timescale 1ns / 1ps

module tb_reader;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  wire spur_done;
  wire trunk_done;
  wire host_done;
  wire pre_done;

  reader_harness #(
      .PORT      (3),
      .MAC_MODE  (0),
      .NUM_FRAMES(400),
      .BUF_DELAY (12),
      .SEED      (11),
      .FLUSH     (1),
      .RTAG      (1)
  ) u_spur (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(spur_done)
  );

  // Buffer grants up to 20 cycles late, the bound of the trunk group in the buffer arbiter, and
  // now and then one grant 30 cycles late. Two words of prefetch cover about 33 cycles at line
  // rate where a removed tag takes four bytes out of the cushion.
  reader_harness #(
      .PORT      (12),
      .MAC_MODE  (1),
      .NUM_FRAMES(150),
      .BUF_DELAY (20),
      .SEED      (12),
      .FLUSH     (0),
      .OUTAGE    (30)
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

  // A preemptable reader whose frames stop in mid-frame for up to 1,500 cycles at a time
  reader_harness #(
      .PORT      (6),
      .MAC_MODE  (2),
      .NUM_FRAMES(200),
      .BUF_DELAY (12),
      .SEED      (16),
      .FLUSH     (1)
  ) u_pre (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(pre_done)
  );

  initial begin
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (spur_done && trunk_done && host_done && pre_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
