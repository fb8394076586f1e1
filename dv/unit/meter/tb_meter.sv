// Flow meter testbench: the two-rate three-color meters of icn_qci against the reference model
// over a long random run, the refresh period and sweep order, refreshes racing frames of the
// same meter, each color path and latch, and the long-run rates against the formula of the
// interface specification.

`timescale 1ns / 1ps

module tb_meter #(
    parameter int QCI_GATES = 16
);

  // The meter cases use up to 16 meters, so this bench keeps the full meter table at every size.
  localparam int QCI_METERS = 64;

  `include "qci_model.svh"
  `include "qci_bench.svh"

  // filter m sends stream handle m to meter m through the always-open gate 0
  task automatic setup_filters(input int count);
    for (int m = 0; m < count; m++) set_filter(m, 1, m, 0, 0, 1, 0, 0, m, 1, 0);
  endtask

  // one frame of meter m, and the color the model gave it once it is through
  task automatic one(input int m, input int len, input bit dei, input color_t exp, input bit exp_drop);
    send(1, m, 0, dei, len);
    drain();
    check(last_result.metered && last_result.col == exp && last_result.drop == exp_drop, $sformatf(
          "meter %0d frame of %0d: color %0d drop %0d, expected %0d %0d", m, len, last_result.col,
          last_result.drop, exp, exp_drop));
  endtask

  task automatic test_registers();
    bit [31:0] v;
    $display("registers");
    $fflush();
    for (int m = 0; m < NM; m += 21) begin
      wr(A_MSEL, m);
      for (int f = 0; f < 8; f++) meter_read_check(f);
    end
    wr(A_MSEL, 7);
    wr(A_METER + 0, 32'hFFFF_FFFF);
    wr(A_METER + 4, 32'hFFFF_FFFF);
    wr(A_METER + 8, 32'h1234_5678);
    wr(A_METER + 12, 32'h000A_BCDE);
    wr(A_METER + 16, 32'hFFFF_FFF5);
    for (int f = 0; f < 8; f++) meter_read_check(f);
    // the model is written from the same words, so the masks are checked by value too
    rd_val(A_METER + 0, v);
    check(v == 32'h00FF_FFFF, "CIR mask");
    rd_val(A_METER + 4, v);
    check(v == 32'h000F_FFFF, "CBS mask");
    rd_val(A_METER + 24, v);
    check(v == 32'h000F_FFFF, "CBS write fills the committed bucket");
    rd_val(A_METER + 28, v);
    check(v == 32'h000A_BCDE, "EBS write fills the excess bucket");
    rd_val(A_METER + 16, v);
    check(v == 32'h0000_0005, "CTRL mask");
    wr(A_METER + 24, 0, 1);
    wr(A_METER + 28, 0, 1);
    rd_check(A_METER + 32, 0, 1);
    set_meter(7, 0, 0, 0, 0, 0, 0, 0, 0);
    for (int f = 0; f < 8; f++) meter_read_check(f);
  endtask

  task automatic test_colors();
    bit [31:0] v;
    $display("colors");
    $fflush();
    // color-blind, no refill: three green, two yellow, then red
    set_meter(1, 0, 3000, 0, 2000, 0, 0, 0, 0);
    one(1, 1000, 0, GREEN, 0);
    one(1, 1000, 1, GREEN, 0);
    one(1, 1000, 0, GREEN, 0);
    one(1, 1000, 0, YELLOW, 0);
    one(1, 1000, 0, YELLOW, 0);
    one(1, 64, 0, RED, 1);
    wr(A_MSEL, 1);
    meter_read_check(6);
    meter_read_check(7);

    // color-aware: a DEI frame never takes committed tokens
    set_meter(2, 0, 3000, 0, 1000, 0, 1, 0, 0);
    one(2, 800, 1, YELLOW, 0);
    one(2, 800, 1, RED, 1);
    one(2, 800, 0, GREEN, 0);

    // drop-on-yellow
    set_meter(3, 0, 1000, 0, 1000, 0, 0, 1, 0);
    one(3, 900, 0, GREEN, 0);
    one(3, 900, 0, YELLOW, 1);
    one(3, 900, 0, RED, 1);

    // mark-all-frames-red latches on the first red and holds despite full buckets
    set_meter(4, 0, 1000, 0, 0, 0, 0, 0, 1);
    one(4, 600, 0, GREEN, 0);
    one(4, 600, 0, RED, 1);
    wr(A_MSEL, 4);
    wr(A_METER + 4, 1000);
    rd_check(A_METER + 20, 1);
    one(4, 100, 0, RED, 1);
    wr(A_METER + 20, 0);
    rd_check(A_METER + 20, 1);
    wr(A_METER + 20, 1);
    rd_check(A_METER + 20, 0);
    one(4, 100, 0, GREEN, 0);

    // coupling: committed overflow fills the excess bucket only with the flag. Both excess
    // buckets are emptied by yellow frames first, because a new EBS fills its bucket.
    set_meter(5, 65536 * 40, 100, 0, 5000, 1, 0, 0, 0);
    set_meter(6, 65536 * 40, 100, 0, 5000, 0, 0, 0, 0);
    for (int i = 0; i < 3; i++) begin
      one(5, 1500, 0, YELLOW, 0);
      one(6, 1500, 0, YELLOW, 0);
    end
    one(5, 500, 0, YELLOW, 0);
    one(6, 500, 0, YELLOW, 0);
    wr(A_MSEL, 6);
    meter_read_check(7);
    repeat (256 * 90) @(posedge clk);
    wr(A_MSEL, 5);
    rd_val(A_METER + 28, v);
    check(v >= 3000, $sformatf("coupled excess bucket holds %0d bytes", v));
    meter_read_check(7);
    wr(A_MSEL, 6);
    rd_check(A_METER + 28, 0);
    one(5, 1500, 0, YELLOW, 0);
    one(6, 1500, 0, RED, 1);
  endtask

  // Frames of one meter at the full rate, so that many meet the meter's refresh
  task automatic test_race();
    bit [31:0] c_before, c_after;
    longint passed, residual;
    int refresh_before, refreshes;
    int cov0 = cov_frame_reserved;
    $display("refresh racing frames");
    $fflush();
    // 16 bytes per refresh, into a bucket that the frames keep below its size
    set_meter(9, 16 * 65536, 200000, 0, 0, 0, 0, 0, 0);
    send(1, 9, 0, 0, 1500);
    drain();
    wr(A_MSEL, 9);
    rd_val(A_METER + 24, c_before);
    refresh_before = mm[9].refreshes;
    passed = pass_bytes[9];
    for (int i = 0; i < 3000; i++) send(1, 9, 0, 0, 64);
    drain();
    rd_val(A_METER + 24, c_after);
    refreshes = mm[9].refreshes - refresh_before;
    passed = pass_bytes[9] - passed;
    meter_read_check(6);
    // conservation, independent of the model's order: what came in, less what passed, is
    // what is left, to within the one refresh that the reads may straddle
    residual = longint'(c_before) + longint'(refreshes) * 16 - passed - longint'(c_after);
    check(residual >= -17 && residual <= 17, $sformatf(
          "committed tokens: %0d + %0d refreshes of 16 - %0d passed = %0d left, read %0d",
          c_before, refreshes, passed, c_before + refreshes * 16 - passed, c_after));
    check(passed == 3000 * 64, "a frame of the race did not pass");
    check(cov_frame_reserved > cov0, "no frame met its meter's refresh round");
    $display("  %0d refreshes, %0d bytes passed, %0d frames held for the refresh", refreshes,
             passed, cov_frame_reserved - cov0);
  endtask

  // Random meters and frames for a long time, every color from the model
  task automatic test_random(input int frames);
    int sent = 0;
    $display("random run");
    $fflush();
    for (int m = 16; m < 32; m++) begin
      set_meter(m, rnd(0, 5_300_000), rnd(0, 30000), rnd(0, 2_000_000), rnd(0, 30000), rnd(0, 1),
                rnd(0, 1), rnd(0, 3) == 0, rnd(0, 7) == 0);
    end
    while (sent < frames) begin
      int burst = rnd(1, 40);
      for (int i = 0; i < burst; i++) begin
        send(1, rnd(16, 31), 0, rnd(0, 1), rnd(64, 1522));
        sent++;
      end
      while (send_q.size() > 4) @(posedge clk);
      if (sent % 2000 < burst) begin
        $display("  %0d frames by cycle %0d", sent, cycle);
        $fflush();
      end
      if (rnd(0, 9) == 0) repeat (rnd(1, 2000)) @(posedge clk);
      // accesses among the frames, ordered with them by the pipeline
      if (rnd(0, 5) == 0) begin
        wr(A_MSEL, rnd(16, 31));
        meter_read_check(rnd(0, 7));
      end
      if (rnd(0, 40) == 0) begin
        wr(A_MSEL, rnd(16, 31));
        wr(A_METER + 4 * rnd(0, 5), rnd(0, 1) ? rnd(0, 5_000_000) : rnd(0, 30000));
      end
    end
    drain();
    for (int m = 16; m < 32; m++) begin
      wr(A_MSEL, m);
      meter_read_check(6);
      meter_read_check(7);
      meter_read_check(5);
    end
  endtask

  // Long-run rates against the specification's formula, not the model
  task automatic test_rates();
    int unsigned green_bytes = 0, yellow_bytes = 0;
    int start_cycle, cycles;
    real exp_green, exp_yellow, per_refresh_c, per_refresh_e;
    int cir = 2_621_440;  // 500 Mb/s: 500e6 * 640e-9 / 8 * 65536
    int eir = 1_048_576;  // 200 Mb/s
    $display("rates");
    $fflush();
    set_meter(40, cir, 3000, 0, 0, 0, 0, 0, 0);
    set_meter(41, 0, 0, eir, 2000, 0, 0, 0, 0);
    start_cycle = cycle;
    for (int i = 0; i < 60000; i++) send(1, 40 + (i % 2), 0, 0, 64);
    drain();
    green_bytes = pass_bytes[40];
    yellow_bytes = pass_bytes[41];
    cycles = cycle - start_cycle;
    per_refresh_c = real'(cir) / 65536.0;
    per_refresh_e = real'(eir) / 65536.0;
    exp_green = 3000.0 + real'(cycles) / 256.0 * per_refresh_c;
    exp_yellow = 2000.0 + real'(cycles) / 256.0 * per_refresh_e;
    $display("  %0d cycles: green %0d bytes (formula %0.1f), yellow %0d (formula %0.1f)", cycles,
             green_bytes, exp_green, yellow_bytes, exp_yellow);
    check(real'(green_bytes) <= exp_green + per_refresh_c + 1.0 &&
          real'(green_bytes) >= exp_green - per_refresh_c - 64.0 - 1522.0,
          "committed rate off the formula");
    check(real'(yellow_bytes) <= exp_yellow + per_refresh_e + 1.0 &&
          real'(yellow_bytes) >= exp_yellow - per_refresh_e - 64.0 - 1522.0,
          "excess rate off the formula");
    // 500 Mb/s within 0.5 percent over the run, the bucket taken out
    check((real'(green_bytes) - 3000.0) * 8.0 / (real'(cycles) * 2.5e-9) > 497.5e6 &&
          (real'(green_bytes) - 3000.0) * 8.0 / (real'(cycles) * 2.5e-9) < 502.5e6,
          "committed rate is not 500 Mb/s");
  endtask

  // Meter 44 at 1 Mb/s committed and 0.5 Mb/s excess, both buckets 500 bytes, under 4 Mb/s of
  // 100-byte frames for 8 ms. Past the 1,000 bytes of burst, 1.5 Mb/s passes, so 10 + 3n/8 of
  // n frames, within two.
  task automatic test_long_run();
    int frames = 0, passed = 0, expected;
    int start_cycle;
    $display("meter run for 8 ms");
    $fflush();
    set_meter(44, 5243, 500, 2621, 500, 0, 0, 0, 0);
    start_cycle = cycle;
    for (int i = 0; i < 40; i++) begin
      while (cycle < start_cycle + i * 80000) @(posedge clk);
      send(1, 44, 0, 0, 100);
      drain();
      frames++;
      if (!last_result.drop) passed++;
    end
    expected = 10 + frames * 3 / 8;
    $display("  %0d frames, %0d passed, formula %0d", frames, passed, expected);
    check(passed >= expected - 2 && passed <= expected + 2,
          $sformatf("meter run: %0d of %0d frames passed, expected %0d within two", passed, frames,
                    expected));
  endtask

  initial begin
    if ($value$plusargs("seed=%d", rng_state)) $display("seed %0d", rng_state);
    for (int p = 0; p < 15; p++) cfg_pcp_map[24*p+:24] = 24'hFAC688;
    reset_dut();
    setup_filters(48);
    test_registers();
    test_colors();
    test_race();
    test_random(60000);
    test_rates();
    test_long_run();
    finish();
  end

  initial begin
    #80ms;
    $display("TEST FAILED: watchdog");
    $fflush();
    $finish;
  end

endmodule
