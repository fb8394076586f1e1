// Random traffic on one icn_ram_1r1w against a behavioural model

`timescale 1ns / 1ps

module ram_1r1w_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 6,
    parameter int OPS    = 20000
) (
    input  bit clk,
    input  bit start,
    output bit done,
    output int errors
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  icn_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model_mem[int];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] read_value;
  bit read_known;
  bit expected_known = 1'b0;
  bit reading = 1'b0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  initial begin
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wait (start);
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (reading) begin
        expected_known = read_known;
        expected = read_value;
      end
      if (expected_known && rd_data !== expected) begin
        errors++;
        $display("[%0t] %m: rd_data %h, expected %h", $time, rd_data, expected);
      end

      wr_en = ($urandom % 2) != 0;
      rd_en = ($urandom % 4) != 0;
      wr_addr = ADDR_W'($urandom % DEPTH);
      // reads often hit the word written on the same edge
      rd_addr = ($urandom % 3 == 0) ? wr_addr : ADDR_W'($urandom % DEPTH);
      wr_data = random_word();

      // the read sees the word as it was before this edge's write
      reading = rd_en;
      read_known = model_mem.exists(int'(rd_addr));
      if (read_known) read_value = model_mem[int'(rd_addr)];
      if (wr_en) model_mem[int'(wr_addr)] = wr_data;
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule
