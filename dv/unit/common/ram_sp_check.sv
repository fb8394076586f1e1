// Random traffic on one icn_ram_sp against a behavioural model

`timescale 1ns / 1ps

module ram_sp_check #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 8,
    parameter int ADDR_W = 8,
    parameter int OPS    = 20000
) (
    input  bit clk,
    input  bit start,
    output bit done,
    output int errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  icn_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model_mem[int];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  bit reading = 1'b0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wait (start);
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      // the previous cycle's read lands now, later cycles must hold it
      if (reading) begin
        expected_known = model_mem.exists(int'(addr));
        if (expected_known) expected = model_mem[int'(addr)];
      end
      if (expected_known && rdata !== expected) begin
        errors++;
        $display("[%0t] %m: rdata %h, expected %h", $time, rdata, expected);
      end

      en = ($urandom % 4) != 0;
      we = ($urandom % 2) != 0;
      // a small address window makes rereads and overwrites common
      addr = ADDR_W'((op < OPS / 2) ? $urandom % DEPTH : ($urandom % 8) * (DEPTH / 8));
      wdata = random_word();
      reading = en && !we;
      if (en && we) model_mem[int'(addr)] = wdata;
    end
    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
