// icn_cdc_fifo started from X in Icarus, as RTL or as a mapped netlist
`timescale 1ps / 1ps

module tb_cdc_fifo_x;

  // the defaults of icn_cdc_fifo, with which the netlist is synthesized
  localparam WIDTH = 6;
  localparam PTR_W = 3;
  localparam CASES = 12;

  reg              wr_clk = 1'b0;
  reg              rd_clk = 1'b0;
  reg              wr_rst_n = 1'b0;
  reg              rd_rst_n = 1'b0;
  reg              wr_flush = 1'b0;
  reg              rd_flush = 1'b0;
  reg              wr_en = 1'b0;
  reg              rd_en = 1'b0;
  reg  [WIDTH-1:0] wr_data = {WIDTH{1'b0}};
  wire [WIDTH-1:0] rd_data;
  wire             wr_full;
  wire [  PTR_W:0] wr_level;
  wire             wr_in_reset;
  wire [  PTR_W:0] wr_ptr;
  wire             wr_vis_valid;
  wire [  PTR_W:0] wr_vis_ptr;
  wire             rd_empty;
  wire [  PTR_W:0] rd_level;
  wire             rd_in_reset;
  wire [  PTR_W:0] rd_ptr;
  wire             rd_vis_valid;
  wire [  PTR_W:0] rd_vis_ptr;

  icn_cdc_fifo u_dut (
      .wr_clk      (wr_clk),
      .wr_rst_n    (wr_rst_n),
      .wr_flush    (wr_flush),
      .wr_en       (wr_en),
      .wr_data     (wr_data),
      .wr_full     (wr_full),
      .wr_level    (wr_level),
      .wr_in_reset (wr_in_reset),
      .wr_ptr      (wr_ptr),
      .wr_vis_valid(wr_vis_valid),
      .wr_vis_ptr  (wr_vis_ptr),
      .rd_clk      (rd_clk),
      .rd_rst_n    (rd_rst_n),
      .rd_flush    (rd_flush),
      .rd_en       (rd_en),
      .rd_data     (rd_data),
      .rd_empty    (rd_empty),
      .rd_level    (rd_level),
      .rd_in_reset (rd_in_reset),
      .rd_ptr      (rd_ptr),
      .rd_vis_valid(rd_vis_valid),
      .rd_vis_ptr  (rd_vis_ptr)
  );

  // Clock half periods in ps for each case: spur, trunk, near-equal and odd ratios both ways
  reg [31:0] wr_half[0:CASES-1];
  reg [31:0] rd_half[0:CASES-1];
  integer    wr_half_now = 1250;
  integer    rd_half_now = 1250;

  initial begin
    wr_half[0]  = 200000;
    rd_half[0]  = 1250;
    wr_half[1]  = 1250;
    rd_half[1]  = 200000;
    wr_half[2]  = 4000;
    rd_half[2]  = 1250;
    wr_half[3]  = 1250;
    rd_half[3]  = 4000;
    wr_half[4]  = 1250;
    rd_half[4]  = 1251;
    wr_half[5]  = 2917;
    rd_half[5]  = 1709;
    wr_half[6]  = 1709;
    rd_half[6]  = 2917;
    wr_half[7]  = 4000;
    rd_half[7]  = 3993;
    wr_half[8]  = 1250;
    rd_half[8]  = 1250;
    wr_half[9]  = 3000;
    rd_half[9]  = 1000;
    wr_half[10] = 1000;
    rd_half[10] = 3000;
    wr_half[11] = 2500;
    rd_half[11] = 2501;
  end

  always #(wr_half_now) wr_clk = !wr_clk;
  always #(rd_half_now) rd_clk = !rd_clk;

  integer errors = 0;
  integer checks = 0;
  integer case_now = 0;

  task fail;
    input [8*64-1:0] msg;
    begin
      errors = errors + 1;
      $display("[%0t] case %0d: %0s", $time, case_now, msg);
    end
  endtask

  // Every output but the read data must be known
  task check_known;
    begin
      checks = checks + 1;
      if (^{wr_full, wr_level, wr_in_reset, wr_ptr, wr_vis_valid, wr_vis_ptr} === 1'bx)
        fail("unknown write half output");
      if (^{rd_empty, rd_level, rd_in_reset, rd_ptr, rd_vis_valid, rd_vis_ptr} === 1'bx)
        fail("unknown read half output");
    end
  endtask

  task wait_running;
    input integer limit_ps;
    integer waited;
    begin
      waited = 0;
      while ((wr_in_reset !== 1'b0 || rd_in_reset !== 1'b0) && waited < limit_ps) begin
        #(1000);
        waited = waited + 1000;
      end
      if (wr_in_reset !== 1'b0 || rd_in_reset !== 1'b0) fail("halves did not leave reset");
    end
  endtask

  // Three entries across, then the FIFO must be empty and known again
  task transfer;
    integer n;
    begin
      for (n = 0; n < 3; n = n + 1) begin
        @(negedge wr_clk);
        wr_data = n + 5;
        wr_en   = 1'b1;
        @(negedge wr_clk);
        wr_en = 1'b0;
      end
      repeat (6) @(negedge rd_clk);
      repeat (4) @(negedge wr_clk);
      for (n = 0; n < 3; n = n + 1) begin
        @(negedge rd_clk);
        if (rd_empty !== 1'b0) fail("entry missing");
        else if (rd_data !== n + 5) fail("entry wrong");
        rd_en = 1'b1;
        @(negedge rd_clk);
        rd_en = 1'b0;
      end
      repeat (6) @(negedge rd_clk);
      repeat (4) @(negedge wr_clk);
      if (rd_empty !== 1'b1 || wr_level !== 0) fail("not empty after the transfer");
      check_known;
    end
  endtask

  integer limit;
  integer c;

  // One case a run, selected with +case=N, so that every flop starts unknown. Both halves are
  // reset with releases at different times and must leave reset with known outputs, then each
  // half is reset alone while the other runs.
  initial begin
    if (!$value$plusargs("case=%d", c)) c = 0;
    case_now = c;
    wr_half_now = wr_half[c];
    rd_half_now = rd_half[c];
    limit = 80 * 2 * ((wr_half[c] > rd_half[c]) ? wr_half[c] : rd_half[c]);
    #(3 * 2 * wr_half[c] + 7 * c);
    wr_rst_n = 1'b1;
    #(2 * rd_half[c] + 3 * c);
    rd_rst_n = 1'b1;
    wait_running(limit);
    check_known;
    transfer;

    wr_rst_n = 1'b0;
    #(wr_half[c] / 3 + 1);
    wr_rst_n = 1'b1;
    wait_running(limit);
    check_known;
    transfer;

    rd_rst_n = 1'b0;
    #(rd_half[c] / 3 + 1);
    rd_rst_n = 1'b1;
    wait_running(limit);
    check_known;
    transfer;

    if (errors != 0 || checks != 6) $display("TEST FAILED: case %0d, %0d errors", c, errors);
    else $display("TEST PASSED: case %0d from X, %0d checks", c, checks);
    $finish;
  end

endmodule
