// Packet buffer banks and their arbiter.
// Cell c lives in bank c / 128, so a buffer address splits into the bank in bits 14:11 and the
// word index in bits 10:0. One access is granted per cycle. The header pipeline, the trunk and
// host clients, and the spur clients take turns as groups in the order header, fast, slow, fast,
// each group in round robin inside, so a trunk client is granted within 20 cycles even while
// every other client and the header pipeline request back to back. The winner is picked a cycle
// ahead, the access is registered once centrally and once more per bank, and a read granted in
// cycle t is on buf_rdata in t+4.

module icn_bqm_buffer #(
    parameter BUF_CELLS = 1536
) (
    input wire clk,
    input wire rst_n,
    input wire enable,

    input  wire [     28:0] wr_buf_req,
    input  wire [29*15-1:0] wr_buf_addr,
    input  wire [29*64-1:0] wr_buf_wdata,
    output wire [     28:0] wr_buf_gnt,

    input  wire [     28:0] rd_buf_req,
    input  wire [29*15-1:0] rd_buf_addr,
    output wire [     28:0] rd_buf_gnt,
    output wire [     28:0] rd_buf_rvalid,

    input  wire        hdr_buf_req,
    input  wire [14:0] hdr_buf_addr,
    output wire        hdr_buf_gnt,
    output wire        hdr_buf_rvalid,

    output wire [63:0] buf_rdata
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_BANKS = BUF_CELLS / 128;
  localparam BANK_W = 4;
  localparam INDEX_W = 11;
  localparam NC = ICN_NUM_WRITERS;
  localparam FAST_N = 10;
  localparam SLOW_N = 48;
  localparam TURNS = 4;

  // Turn positions, one-hot; the fast group has two of the four
  localparam TURN_HDR = 0;
  localparam TURN_FAST = 1;
  localparam TURN_SLOW = 2;
  localparam TURN_FAST2 = 3;

  // Client groups, writers below readers in each
  // fast: express clients 12..14 and preemptable trunk clients 27..28
  // slow: express spur clients 0..11 and preemptable spur clients 15..26
  wire [FAST_N-1:0] arb_fast_req = {
    rd_buf_req[28:27], rd_buf_req[14:12], wr_buf_req[28:27], wr_buf_req[14:12]
  };
  wire [SLOW_N-1:0] arb_slow_req = {
    rd_buf_req[26:15], rd_buf_req[11:0], wr_buf_req[26:15], wr_buf_req[11:0]
  };

  reg arb_hdr_pick_q;
  reg [FAST_N-1:0] arb_fast_pick_q;
  reg [SLOW_N-1:0] arb_slow_pick_q;
  reg [TURNS-1:0] arb_turn_q;

  wire arb_hdr_gnt = arb_hdr_pick_q && hdr_buf_req && enable;
  wire [FAST_N-1:0] arb_fast_gnt = arb_fast_pick_q & arb_fast_req & {FAST_N{enable}};
  wire [SLOW_N-1:0] arb_slow_gnt = arb_slow_pick_q & arb_slow_req & {SLOW_N{enable}};

  assign hdr_buf_gnt = arb_hdr_gnt;
  assign wr_buf_gnt = {
    arb_fast_gnt[4:3], arb_slow_gnt[23:12], arb_fast_gnt[2:0], arb_slow_gnt[11:0]
  };
  assign rd_buf_gnt = {
    arb_fast_gnt[9:8], arb_slow_gnt[47:36], arb_fast_gnt[7:5], arb_slow_gnt[35:24]
  };

  // Next pick
  // A picked client holds its request until the grant, so the current pick is left out of the
  // next one without waiting for the grant. The header pipeline stays eligible while it
  // requests, so alone it reads back to back, and its last read leaves one picked slot unused.
  wire              arb_hdr_wait = hdr_buf_req;
  wire [FAST_N-1:0] arb_fast_wait = arb_fast_req & ~arb_fast_pick_q;
  wire [SLOW_N-1:0] arb_slow_wait = arb_slow_req & ~arb_slow_pick_q;
  wire [FAST_N-1:0] arb_fast_next;
  wire [SLOW_N-1:0] arb_slow_next;
  wire              arb_choose_fast;
  wire              arb_choose_slow;

  icn_bqm_rr #(
      .N(FAST_N)
  ) u_rr_fast (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (arb_fast_wait),
      .load (arb_choose_fast),
      .pick (arb_fast_next)
  );

  icn_bqm_rr #(
      .N(SLOW_N)
  ) u_rr_slow (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (arb_slow_wait),
      .load (arb_choose_slow),
      .pick (arb_slow_next)
  );

  // first turn position with a waiting group, counting from the current turn
  wire    [TURNS-1:0] arb_want = {|arb_fast_wait, |arb_slow_wait, |arb_fast_wait, arb_hdr_wait};
  reg     [TURNS-1:0] arb_choose;
  reg                 arb_found;
  integer             turn_idx;
  integer             step_idx;

  always @(*) begin
    arb_choose = {TURNS{1'b0}};
    for (turn_idx = 0; turn_idx < TURNS; turn_idx = turn_idx + 1) begin
      arb_found = 1'b0;
      for (step_idx = 0; step_idx < TURNS; step_idx = step_idx + 1) begin
        if (arb_turn_q[turn_idx] && !arb_found && arb_want[(turn_idx+step_idx)%TURNS]) begin
          arb_choose[(turn_idx+step_idx)%TURNS] = 1'b1;
          arb_found = 1'b1;
        end
      end
    end
  end

  wire arb_choose_hdr = arb_choose[TURN_HDR];
  assign arb_choose_fast = arb_choose[TURN_FAST] || arb_choose[TURN_FAST2];
  assign arb_choose_slow = arb_choose[TURN_SLOW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_hdr_pick_q  <= 1'b0;
      arb_fast_pick_q <= {FAST_N{1'b0}};
      arb_slow_pick_q <= {SLOW_N{1'b0}};
      arb_turn_q      <= 4'b0001;
    end else begin
      arb_hdr_pick_q  <= arb_choose_hdr;
      arb_fast_pick_q <= arb_choose_fast ? arb_fast_next : {FAST_N{1'b0}};
      arb_slow_pick_q <= arb_choose_slow ? arb_slow_next : {SLOW_N{1'b0}};
      if (|arb_choose) arb_turn_q <= {arb_choose[TURNS-2:0], arb_choose[TURNS-1]};
    end
  end

  // Access select, driven by the registered pick
  // clients: writers in bits 28:0, readers in bits 57:29, header pipeline in bit 58
  wire [NC-1:0] sel_wr_pick = {
    arb_fast_pick_q[4:3], arb_slow_pick_q[23:12], arb_fast_pick_q[2:0], arb_slow_pick_q[11:0]
  };
  wire [NC-1:0] sel_rd_pick = {
    arb_fast_pick_q[9:8], arb_slow_pick_q[47:36], arb_fast_pick_q[7:5], arb_slow_pick_q[35:24]
  };
  wire [ICN_BUF_ADDR_W-1:0] sel_addr;
  wire [ICN_WORD_W-1:0] sel_wdata;

  icn_bqm_sel #(
      .N(2 * NC + 1),
      .W(ICN_BUF_ADDR_W)
  ) u_sel_addr (
      .sel ({arb_hdr_pick_q, sel_rd_pick, sel_wr_pick}),
      .data({hdr_buf_addr, rd_buf_addr, wr_buf_addr}),
      .out (sel_addr)
  );

  icn_bqm_sel #(
      .N(NC),
      .W(ICN_WORD_W)
  ) u_sel_wdata (
      .sel (sel_wr_pick),
      .data(wr_buf_wdata),
      .out (sel_wdata)
  );

  wire                  sel_valid = arb_hdr_gnt || (|arb_fast_gnt) || (|arb_slow_gnt);
  wire                  sel_write = |wr_buf_gnt;
  wire [          NC:0] sel_reader = {arb_hdr_gnt, rd_buf_gnt};

  // Bank access stage
  reg                   acc_valid_q;
  reg                   acc_write_q;
  reg  [    BANK_W-1:0] acc_bank_q;
  reg  [   INDEX_W-1:0] acc_index_q;
  reg  [ICN_WORD_W-1:0] acc_wdata_q;
  reg  [          NC:0] acc_reader_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q  <= 1'b0;
      acc_write_q  <= 1'b0;
      acc_bank_q   <= {BANK_W{1'b0}};
      acc_reader_q <= {(NC + 1) {1'b0}};
    end else begin
      acc_valid_q  <= sel_valid;
      acc_write_q  <= sel_write;
      acc_bank_q   <= sel_addr[ICN_BUF_ADDR_W-1:INDEX_W];
      acc_reader_q <= sel_reader;
    end
  end

  always @(posedge clk) begin
    acc_index_q <= sel_addr[INDEX_W-1:0];
    acc_wdata_q <= sel_wdata;
  end

  // Bank stage
  // Each bank takes its own copy of the access, so every macro pin is driven by a flop next to
  // its bank rather than by one flop spread over all 24 macros. The copies load only when their
  // bank is addressed, which also keeps synthesis from merging them back into one.
  reg  [          NUM_BANKS-1:0] bank_en_q;
  reg  [          NUM_BANKS-1:0] bank_we_q;
  reg  [  NUM_BANKS*INDEX_W-1:0] bank_index_q;
  reg  [NUM_BANKS*ICN_WORD_W-1:0] bank_wdata_q;
  reg  [             BANK_W-1:0] bank_num_q;
  reg  [                   NC:0] bank_reader_q;
  wire [NUM_BANKS*ICN_WORD_W-1:0] bank_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_num_q    <= {BANK_W{1'b0}};
      bank_reader_q <= {(NC + 1) {1'b0}};
    end else begin
      bank_num_q    <= acc_bank_q;
      bank_reader_q <= (acc_valid_q && !acc_write_q) ? acc_reader_q : {(NC + 1) {1'b0}};
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire bank_hit = acc_valid_q && (acc_bank_q == bank);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_en_q[bank] <= 1'b0;
          bank_we_q[bank] <= 1'b0;
        end else begin
          bank_en_q[bank] <= bank_hit;
          bank_we_q[bank] <= bank_hit && acc_write_q;
        end
      end

      always @(posedge clk) begin
        if (bank_hit) begin
          bank_index_q[INDEX_W*bank+:INDEX_W]       <= acc_index_q;
          bank_wdata_q[ICN_WORD_W*bank+:ICN_WORD_W] <= acc_wdata_q;
        end
      end

      icn_ram_sp #(
          .DEPTH (2048),
          .WIDTH (ICN_WORD_W),
          .ADDR_W(INDEX_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en_q[bank]),
          .we   (bank_we_q[bank]),
          .addr (bank_index_q[INDEX_W*bank+:INDEX_W]),
          .wdata(bank_wdata_q[ICN_WORD_W*bank+:ICN_WORD_W]),
          .rdata(bank_rdata[ICN_WORD_W*bank+:ICN_WORD_W])
      );
    end
  endgenerate

  // Read select stage
  reg [BANK_W-1:0] rsel_bank_q;
  reg [      NC:0] rsel_reader_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsel_bank_q   <= {BANK_W{1'b0}};
      rsel_reader_q <= {(NC + 1) {1'b0}};
    end else begin
      rsel_bank_q   <= bank_num_q;
      rsel_reader_q <= bank_reader_q;
    end
  end

  // Output stage
  reg [ICN_WORD_W-1:0] out_rdata_q;
  reg [          NC:0] out_rvalid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_rvalid_q <= {(NC + 1) {1'b0}};
    else out_rvalid_q <= rsel_reader_q;
  end

  always @(posedge clk) begin
    if (|rsel_reader_q) out_rdata_q <= bank_rdata[ICN_WORD_W*rsel_bank_q+:ICN_WORD_W];
  end

  assign buf_rdata      = out_rdata_q;
  assign hdr_buf_rvalid = out_rvalid_q[NC];
  assign rd_buf_rvalid  = out_rvalid_q[NC-1:0];

endmodule
