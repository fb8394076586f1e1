// Common cells: CRC-32, round-robin arbiter, synchronous FIFO and the RAM wrappers

`timescale 1ns / 1ps

module tb_common;

  bit clk;
  bit rst_n;
  int errors;

  always #1.25 clk = ~clk;

  task automatic fail(string msg);
    errors++;
    $display("[%0t] %s", $time, msg);
  endtask

  // CRC-32, checked against a table-driven byte model and the standard check value
  logic [31:0] crc8_in;
  logic [ 7:0] crc8_data;
  logic [31:0] crc8_out;
  logic [31:0] crc4_in;
  logic [ 3:0] crc4_data;
  logic [31:0] crc4_out;

  icn_crc32 #(
      .DATA_W(8)
  ) u_crc8 (
      .crc_in (crc8_in),
      .data   (crc8_data),
      .crc_out(crc8_out)
  );

  icn_crc32 #(
      .DATA_W(4)
  ) u_crc4 (
      .crc_in (crc4_in),
      .data   (crc4_data),
      .crc_out(crc4_out)
  );

  logic [31:0] crc_table[256];

  function automatic logic [31:0] table_step(logic [31:0] crc, logic [7:0] data);
    return (crc >> 8) ^ crc_table[(crc[7:0]^data)];
  endfunction

  task automatic check_crc();
    string check_text;
    logic [31:0] model_crc;
    logic [31:0] dut_crc;
    logic [31:0] nibble_crc;

    // table from the normal polynomial 04C11DB7, built MSB first and reflected
    for (int n = 0; n < 256; n++) begin
      logic [31:0] value;
      logic [31:0] reflected;
      logic [ 7:0] index_reflected;
      index_reflected = {<<{8'(n)}};
      value = {index_reflected, 24'd0};
      for (int k = 0; k < 8; k++) value = value[31] ? (value << 1) ^ 32'h04C11DB7 : value << 1;
      reflected = {<<{value}};
      crc_table[n] = reflected;
    end

    check_text = "123456789";
    dut_crc = 32'hFFFFFFFF;
    for (int i = 0; i < check_text.len(); i++) begin
      crc8_in   = dut_crc;
      crc8_data = check_text[i];
      #1;
      dut_crc = crc8_out;
    end
    if ((dut_crc ^ 32'hFFFFFFFF) !== 32'hCBF43926)
      fail($sformatf("CRC-32 check value %h", dut_crc ^ 32'hFFFFFFFF));

    model_crc  = 32'hFFFFFFFF;
    dut_crc    = 32'hFFFFFFFF;
    nibble_crc = 32'hFFFFFFFF;
    for (int i = 0; i < 3000; i++) begin
      logic [7:0] data;
      data = 8'($urandom);
      model_crc = table_step(model_crc, data);
      crc8_in = dut_crc;
      crc8_data = data;
      crc4_in = nibble_crc;
      crc4_data = data[3:0];
      #1;
      dut_crc   = crc8_out;
      crc4_in   = crc4_out;
      crc4_data = data[7:4];
      #1;
      nibble_crc = crc4_out;
      if (dut_crc !== model_crc) fail($sformatf("byte CRC %h, model %h", dut_crc, model_crc));
      if (nibble_crc !== model_crc)
        fail($sformatf("nibble CRC %h, model %h", nibble_crc, model_crc));
    end
  endtask

  // Round-robin arbiter against a last-winner model
  localparam int ARB_N = 5;
  logic [ARB_N-1:0] arb_req;
  logic arb_advance;
  logic [ARB_N-1:0] arb_grant;
  logic [2:0] arb_grant_idx;
  logic arb_grant_valid;
  int arb_last;
  int arb_wins[ARB_N];

  icn_arb_rr #(
      .N    (ARB_N),
      .IDX_W(3)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_req),
      .advance    (arb_advance),
      .grant      (arb_grant),
      .grant_idx  (arb_grant_idx),
      .grant_valid(arb_grant_valid)
  );

  task automatic check_arb();
    arb_last = ARB_N - 1;
    for (int cycle = 0; cycle < 5000; cycle++) begin
      int expected;
      @(negedge clk);
      arb_req = (cycle < 2500) ? ARB_N'($urandom) : ARB_N'({ARB_N{1'b1}});
      arb_advance = ($urandom % 4) != 0;
      #0.1;
      expected = -1;
      for (int k = 1; k <= ARB_N && expected < 0; k++)
      if (arb_req[(arb_last+k)%ARB_N]) expected = (arb_last + k) % ARB_N;
      if (arb_grant_valid !== (expected >= 0)) fail("arbiter grant_valid wrong");
      if (expected >= 0) begin
        if (arb_grant !== ARB_N'(1 << expected) || int'(arb_grant_idx) != expected)
          fail($sformatf(
               "arbiter granted %b, expected index %0d for req %b", arb_grant, expected, arb_req));
        if (arb_advance) begin
          arb_last = expected;
          arb_wins[expected]++;
        end
      end else if (arb_grant !== '0) fail("arbiter grant without request");
    end
    arb_req = '0;
    arb_advance = 1'b0;
    foreach (arb_wins[k]) if (arb_wins[k] < 500) fail($sformatf("requester %0d starved", k));
  endtask

  // Synchronous FIFO, 5 deep so the wrap is not a power of two
  localparam int SF_DEPTH = 5;
  logic sf_wr_valid;
  logic sf_wr_ready;
  logic [15:0] sf_wr_data;
  logic sf_rd_valid;
  logic sf_rd_ready;
  logic [15:0] sf_rd_data;
  logic [3:0] sf_count;
  logic [15:0] sf_model[$];

  icn_sync_fifo #(
      .WIDTH(16),
      .DEPTH(SF_DEPTH),
      .PTR_W(3)
  ) u_sync_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(sf_wr_valid),
      .wr_ready(sf_wr_ready),
      .wr_data (sf_wr_data),
      .rd_valid(sf_rd_valid),
      .rd_ready(sf_rd_ready),
      .rd_data (sf_rd_data),
      .count   (sf_count)
  );

  icn_handshake_sva #(
      .WIDTH(16)
  ) u_sf_rd_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sf_rd_valid),
      .ready  (sf_rd_ready),
      .payload(sf_rd_data)
  );

  icn_handshake_sva #(
      .WIDTH(16)
  ) u_sf_wr_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sf_wr_valid),
      .ready  (sf_wr_ready),
      .payload(sf_wr_data)
  );

  task automatic check_sync_fifo();
    logic [15:0] next_value;
    int transfers;
    int full_cycles;
    bit sf_wr_taken;
    sf_wr_taken = 1'b0;
    next_value  = 0;
    transfers   = 0;
    full_cycles = 0;
    sf_wr_valid = 1'b0;
    sf_rd_ready = 1'b0;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      int phase;
      phase = cycle / 2000;
      @(negedge clk);
      // the producer keeps valid and data until taken
      if (!sf_wr_valid || sf_wr_taken) begin
        sf_wr_valid = ($urandom % 10) < ((phase % 2) ? 9 : 3);
        sf_wr_data  = next_value;
      end
      sf_rd_ready = ($urandom % 10) < ((phase % 2) ? 3 : 9);
      #0.1;
      if (int'(sf_count) != sf_model.size())
        fail($sformatf("FIFO count %0d, model %0d", sf_count, sf_model.size()));
      if (sf_count == SF_DEPTH) full_cycles++;
      @(posedge clk);
      if (sf_rd_valid && sf_rd_ready) begin
        if (sf_model.size() == 0) fail("FIFO popped while the model is empty");
        else if (sf_rd_data !== sf_model.pop_front()) fail("FIFO data out of order");
        transfers++;
      end
      sf_wr_taken = sf_wr_valid && sf_wr_ready;
      if (sf_wr_taken) begin
        sf_model.push_back(sf_wr_data);
        next_value++;
      end
    end
    if (transfers < 5000 || full_cycles < 100)
      fail($sformatf(
           "FIFO exercise too thin: %0d transfers, %0d full cycles", transfers, full_cycles));
  endtask

  // Synchronizers: a level reaches the output after exactly STAGES edges, and the reset
  // synchronizer asserts without a clock and releases after exactly STAGES edges
  logic [2:0] sync_d;
  logic [2:0] sync2_q;
  logic [2:0] sync3_q;
  bit sync_rst_n;
  logic rsync_in_n;
  logic rsync2_out_n;
  logic rsync3_out_n;

  icn_sync #(
      .WIDTH (3),
      .STAGES(2)
  ) u_sync2 (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .d    (sync_d),
      .q    (sync2_q)
  );

  icn_sync #(
      .WIDTH (3),
      .STAGES(3)
  ) u_sync3 (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .d    (sync_d),
      .q    (sync3_q)
  );

  icn_reset_sync #(
      .STAGES(2)
  ) u_rsync2 (
      .clk      (clk),
      .rst_in_n (rsync_in_n),
      .rst_out_n(rsync2_out_n)
  );

  icn_reset_sync #(
      .STAGES(3)
  ) u_rsync3 (
      .clk      (clk),
      .rst_in_n (rsync_in_n),
      .rst_out_n(rsync3_out_n)
  );

  task automatic check_sync();
    logic [2:0] history[$];
    sync_rst_n = 1'b1;
    rsync_in_n = 1'b1;
    sync_d = '0;
    @(negedge clk);
    sync_rst_n = 1'b0;
    #0.1;
    if (sync2_q !== '0 || sync3_q !== '0) fail("icn_sync not cleared by its reset");
    @(negedge clk);
    sync_rst_n = 1'b1;
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(negedge clk);
      history.push_front(sync_d);
      if (history.size() > 3) void'(history.pop_back());
      if (history.size() > 1 && sync2_q !== history[1])
        fail($sformatf("icn_sync of 2 stages gave %b, expected %b", sync2_q, history[1]));
      sync_d = 3'($urandom);
    end

    // release after STAGES edges, assertion between edges without one
    for (int n = 0; n < 20; n++) begin
      int edges;
      @(negedge clk);
      #(0.1 + 0.1 * $urandom_range(0, 10));
      rsync_in_n = 1'b0;
      #0.05;
      if (rsync2_out_n !== 1'b0 || rsync3_out_n !== 1'b0)
        fail("reset synchronizer did not assert without a clock edge");
      #(0.01 + 0.01 * $urandom_range(0, 20));
      rsync_in_n = 1'b1;
      edges = 0;
      while (rsync2_out_n !== 1'b1 && edges < 10) begin
        @(posedge clk);
        #0.01;
        edges++;
        if (rsync3_out_n === 1'b1) fail("three-stage reset synchronizer released early");
      end
      if (edges != 2)
        fail($sformatf("two-stage reset synchronizer released after %0d edges", edges));
      @(posedge clk);
      #0.01;
      if (rsync3_out_n !== 1'b1) fail("three-stage reset synchronizer not released after 3 edges");
    end
  endtask

  // the three-stage copy trails the two-stage one by one edge
  logic [2:0] sync2_prev_q = '0;
  bit sync_check_on = 1'b0;
  int sync3_checks = 0;

  always @(negedge clk) begin
    if (sync_check_on) begin
      sync3_checks++;
      if (sync3_q !== sync2_prev_q)
        fail($sformatf("icn_sync of 3 stages gave %b, expected %b", sync3_q, sync2_prev_q));
    end
    sync2_prev_q <= sync2_q;
  end

  // RAM wrappers as flops and as macro arrays
  bit ram_start;
  bit [5:0] ram_done;
  int ram_errors[6];

  ram_sp_check #(
      .DEPTH (256),
      .WIDTH (16),
      .ADDR_W(8)
  ) u_sp_flops (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[0]),
      .errors(ram_errors[0])
  );
  ram_sp_check #(
      .DEPTH (4096),
      .WIDTH (40),
      .ADDR_W(12)
  ) u_sp_macro_grid (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[1]),
      .errors(ram_errors[1])
  );
  ram_sp_check #(
      .DEPTH (512),
      .WIDTH (39),
      .ADDR_W(9)
  ) u_sp_macro_short (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[2]),
      .errors(ram_errors[2])
  );
  ram_1r1w_check #(
      .DEPTH (64),
      .WIDTH (32),
      .ADDR_W(6)
  ) u_1r1w_flops (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[3]),
      .errors(ram_errors[3])
  );
  ram_1r1w_check #(
      .DEPTH (256),
      .WIDTH (70),
      .ADDR_W(8)
  ) u_1r1w_macro_grid (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[4]),
      .errors(ram_errors[4])
  );
  ram_1r1w_check #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_1r1w_macro (
      .clk(clk),
      .start(ram_start),
      .done(ram_done[5]),
      .errors(ram_errors[5])
  );

  initial begin
    arb_req = '0;
    arb_advance = 1'b0;
    sf_wr_valid = 1'b0;
    sf_rd_ready = 1'b0;
    sf_wr_data = '0;
    #0.5 rst_n = 1'b0;
    #10 rst_n = 1'b1;

    check_crc();
    fork
      check_sync();
      begin
        repeat (6) @(negedge clk);
        sync_check_on = 1'b1;
      end
    join
    sync_check_on = 1'b0;
    if (sync3_checks < 300) fail("icn_sync of 3 stages hardly checked");
    ram_start = 1'b1;
    check_arb();
    check_sync_fifo();
    wait (&ram_done);
    foreach (ram_errors[k]) errors += ram_errors[k];

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
