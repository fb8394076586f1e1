// icn_cdc_fifo at the spur and trunk clock ratios, near-equal clocks and a random pair

`timescale 1ps / 1ps

module tb_cdc_fifo;

  localparam int NUM = 10;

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

  // short read resets in the acknowledge wait, at three clock ratios
  cdc_fifo_harness #(
      .PTR_W(2),
      .WR_HALF_PS(4000),
      .RD_HALF_PS(1250),
      .SEED(18),
      .EVENTS(8),
      .PULSES(32)
  ) u_pulse_rd_fast (
      .done(done[7]),
      .errors(errors[7]),
      .transfers(transfers[7])
  );
  cdc_fifo_harness #(
      .PTR_W(2),
      .WR_HALF_PS(1250),
      .RD_HALF_PS(1709),
      .SEED(19),
      .EVENTS(8),
      .PULSES(32)
  ) u_pulse_near (
      .done(done[8]),
      .errors(errors[8]),
      .transfers(transfers[8])
  );
  cdc_fifo_harness #(
      .PTR_W(2),
      .WR_HALF_PS(1250),
      .RD_HALF_PS(4000),
      .SEED(20),
      .EVENTS(8),
      .PULSES(32)
  ) u_pulse_rd_slow (
      .done(done[9]),
      .errors(errors[9]),
      .transfers(transfers[9])
  );

  // Replay of the 51 steps after which the earlier handshake let the read half leave reset while
  // the write half ran: a read reset of one step while the write half waited for the echo. The
  // clocks and inputs follow the formal trace, one step per nanosecond, with inputs set half a
  // step after the clocks so an edge takes the inputs of the step before, as in the proof.
  localparam int REPLAY_STEPS = 52;
  localparam int REPLAY_STEP_PS = 1000;
  localparam bit [0:REPLAY_STEPS-1] REPLAY_WR_CLK =
      52'b0010101010101001001010100010001010101010101010101011;
  localparam bit [0:REPLAY_STEPS-1] REPLAY_RD_CLK =
      52'b0010101111000101010111001010101010000111010010101011;
  localparam bit [0:REPLAY_STEPS-1] REPLAY_RD_RST_N =
      52'b0111111111111111111111011111111111111111111111111111;
  localparam bit [0:REPLAY_STEPS-1] REPLAY_WR_EN =
      52'b0000000000001111111111111101111111110111111111000100;
  localparam bit [0:REPLAY_STEPS-1] REPLAY_RD_EN =
      52'b0000000101111111111111001111111111000101010001110100;
  localparam bit [0:REPLAY_STEPS-1] REPLAY_WR_DATA =
      52'b0000000000000000000000000000000000111011010110101000;

  bit         replay_done = 1'b0;
  int         replay_errors = 0;
  bit         replay_wr_clk = 1'b0;
  bit         replay_rd_clk = 1'b0;
  logic       replay_wr_rst_n = 1'b0;
  logic       replay_rd_rst_n = 1'b0;
  logic       replay_wr_en = 1'b0;
  logic       replay_rd_en = 1'b0;
  logic [3:0] replay_wr_data = '0;
  wire  [3:0] replay_rd_data;
  wire        replay_wr_full;
  wire        replay_rd_empty;
  wire        replay_wr_in_reset;
  wire        replay_rd_in_reset;

  icn_cdc_fifo #(
      .WIDTH(4),
      .PTR_W(2)
  ) u_replay (
      .wr_clk      (replay_wr_clk),
      .wr_rst_n    (replay_wr_rst_n),
      .wr_flush    (1'b0),
      .wr_en       (replay_wr_en),
      .wr_data     (replay_wr_data),
      .wr_full     (replay_wr_full),
      .wr_level    (),
      .wr_in_reset (replay_wr_in_reset),
      .wr_ptr      (),
      .wr_vis_valid(),
      .wr_vis_ptr  (),
      .rd_clk      (replay_rd_clk),
      .rd_rst_n    (replay_rd_rst_n),
      .rd_flush    (1'b0),
      .rd_en       (replay_rd_en),
      .rd_data     (replay_rd_data),
      .rd_empty    (replay_rd_empty),
      .rd_level    (),
      .rd_in_reset (replay_rd_in_reset),
      .rd_ptr      (),
      .rd_vis_valid(),
      .rd_vis_ptr  ()
  );

  function automatic void replay_fail(string msg);
    replay_errors++;
    $display("[%0t] replay: %s", $time, msg);
  endfunction

  // Episodes: a half that enters reset meets the other half in reset before it leaves
  bit replay_wr_unmet = 1'b0;
  bit replay_rd_unmet = 1'b0;

  always @(replay_wr_in_reset or replay_rd_in_reset) begin
    if (replay_wr_in_reset && replay_rd_in_reset) begin
      replay_wr_unmet = 1'b0;
      replay_rd_unmet = 1'b0;
    end
  end

  always @(posedge replay_wr_in_reset) if (!replay_rd_in_reset) replay_wr_unmet = 1'b1;
  always @(posedge replay_rd_in_reset) if (!replay_wr_in_reset) replay_rd_unmet = 1'b1;
  always @(negedge replay_wr_in_reset)
    if (replay_wr_unmet) replay_fail("write half left reset without meeting the read half");
  always @(negedge replay_rd_in_reset)
    if (replay_rd_unmet) replay_fail("read half left reset without meeting the write half");

  initial begin
    u_replay.u_wr_ctl_sync.exact = 1'b1;
    u_replay.u_wr_ptr_sync.exact = 1'b1;
    u_replay.u_rd_ctl_sync.exact = 1'b1;
    u_replay.u_rd_ptr_sync.exact = 1'b1;

    // the pointers have no reset, and the trace starts them at zero
    u_replay.wr_ptr_bin_q  = '0;
    u_replay.wr_ptr_gray_q = '0;
    u_replay.rd_ptr_bin_q  = '0;
    u_replay.rd_ptr_gray_q = '0;

    for (int step = 0; step < REPLAY_STEPS; step++) begin
      replay_wr_clk = REPLAY_WR_CLK[step];
      replay_rd_clk = REPLAY_RD_CLK[step];
      #(REPLAY_STEP_PS / 2);
      replay_wr_rst_n = (step > 0);
      replay_rd_rst_n = REPLAY_RD_RST_N[step];
      replay_wr_en    = REPLAY_WR_EN[step];
      replay_rd_en    = REPLAY_RD_EN[step];
      replay_wr_data  = {3'b000, REPLAY_WR_DATA[step]};
      #(REPLAY_STEP_PS / 2);
    end

    // Free clocks: both halves must run again and pass entries in order
    replay_wr_en = 1'b0;
    replay_rd_en = 1'b0;
    fork
      repeat (400) #(4000) replay_wr_clk = ~replay_wr_clk;
      repeat (1280) #(1250) replay_rd_clk = ~replay_rd_clk;
      begin
        #(400_000);
        if (replay_wr_in_reset || replay_rd_in_reset)
          replay_fail($sformatf("still in reset, write %0b read %0b", replay_wr_in_reset,
                                replay_rd_in_reset));
        for (int entry = 0; entry < 3; entry++) begin
          @(negedge replay_wr_clk);
          replay_wr_en   = 1'b1;
          replay_wr_data = 4'(entry + 5);
          @(posedge replay_wr_clk);
          #1 replay_wr_en = 1'b0;
        end
        #(200_000);
        for (int entry = 0; entry < 3; entry++) begin
          @(negedge replay_rd_clk);
          if (replay_rd_empty) replay_fail($sformatf("entry %0d missing", entry));
          else if (replay_rd_data != 4'(entry + 5))
            replay_fail($sformatf("popped %0d, expected %0d", replay_rd_data, entry + 5));
          replay_rd_en = 1'b1;
          @(posedge replay_rd_clk);
          #1 replay_rd_en = 1'b0;
        end
      end
    join
    $display("replay: %0d errors", replay_errors);
    replay_done = 1'b1;
  end

  initial begin
    int total_errors;
    int total_transfers;
    wait (&done && replay_done);
    total_errors = replay_errors;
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
