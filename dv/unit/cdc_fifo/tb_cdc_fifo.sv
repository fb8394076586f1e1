// icn_cdc_fifo at the spur and trunk clock ratios, near-equal clocks and a random pair

`timescale 1ps / 1ps

module tb_cdc_fifo;

  localparam int NUM = 7;

  bit [NUM-1:0] done;
  int errors[NUM];
  int transfers[NUM];

  // spur receive and transmit, 2.5 MHz line against the 400 MHz core
  cdc_fifo_harness #(
      .PTR_W(3),
      .WR_HALF_PS(200000),
      .RD_HALF_PS(1250),
      .SEED(11),
      .EVENTS(24)
  ) u_spur_rx (
      .done(done[0]),
      .errors(errors[0]),
      .transfers(transfers[0])
  );
  cdc_fifo_harness #(
      .PTR_W(3),
      .WR_HALF_PS(1250),
      .RD_HALF_PS(200000),
      .SEED(12),
      .EVENTS(24)
  ) u_spur_tx (
      .done(done[1]),
      .errors(errors[1]),
      .transfers(transfers[1])
  );

  // trunk receive and transmit, 125 MHz
  cdc_fifo_harness #(
      .PTR_W(4),
      .WR_HALF_PS(4000),
      .RD_HALF_PS(1250),
      .SEED(13),
      .EVENTS(60)
  ) u_trunk_rx (
      .done(done[2]),
      .errors(errors[2]),
      .transfers(transfers[2])
  );
  cdc_fifo_harness #(
      .PTR_W(4),
      .WR_HALF_PS(1250),
      .RD_HALF_PS(4000),
      .SEED(14),
      .EVENTS(60)
  ) u_trunk_tx (
      .done(done[3]),
      .errors(errors[3]),
      .transfers(transfers[3])
  );

  // near-equal clocks
  cdc_fifo_harness #(
      .PTR_W(3),
      .WR_HALF_PS(1250),
      .RD_HALF_PS(1251),
      .SEED(15),
      .EVENTS(60)
  ) u_near_core (
      .done(done[4]),
      .errors(errors[4]),
      .transfers(transfers[4])
  );
  cdc_fifo_harness #(
      .PTR_W(4),
      .WR_HALF_PS(4000),
      .RD_HALF_PS(3993),
      .SEED(16),
      .EVENTS(60)
  ) u_near_trunk (
      .done(done[5]),
      .errors(errors[5]),
      .transfers(transfers[5])
  );

  // an odd ratio
  cdc_fifo_harness #(
      .PTR_W(3),
      .WR_HALF_PS(2917),
      .RD_HALF_PS(1709),
      .SEED(17),
      .EVENTS(60)
  ) u_odd (
      .done(done[6]),
      .errors(errors[6]),
      .transfers(transfers[6])
  );

  initial begin
    int total_errors;
    int total_transfers;
    wait (&done);
    total_errors = 0;
    total_transfers = 0;
    foreach (errors[i]) begin
      total_errors += errors[i];
      total_transfers += transfers[i];
    end
    if (total_errors != 0) begin
      $display("TEST FAILED: %0d scoreboard errors", total_errors);
      $fatal(1);
    end
    $display("TEST PASSED: %0d transfers checked", total_transfers);
    $finish;
  end

  // watchdog
  initial begin
    #(64'd60_000_000_000);
    $display("TEST FAILED: timeout, done %b", done);
    $fatal(1);
  end

endmodule
