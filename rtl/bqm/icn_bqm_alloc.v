// Cell allocator and cell-link RAM.
// Free cells form a list through the link RAM from fl_head to fl_tail. The tail is never handed
// out, so the one write that splices a freed frame (link[fl_tail] = frame head) can never land on
// a cell that a writer owns. Cells are taken off the head ahead of demand into a four-deep
// prefetch stack, one every three cycles, and grants come from that stack only.

module icn_bqm_alloc #(
    parameter BUF_CELLS  = 1536,
    parameter LINK_WORDS = BUF_CELLS
) (
    input  wire clk,
    input  wire rst_n,
    input  wire enable,
    output wire walk_done,

    input  wire [28:0] alloc_req,
    output wire [28:0] alloc_gnt,
    output wire [10:0] alloc_cell,

    input  wire [     28:0] link_wr_req,
    input  wire [29*11-1:0] link_wr_cell,
    input  wire [29*11-1:0] link_wr_next,
    output wire [     28:0] link_wr_gnt,

    input  wire [     28:0] link_rd_req,
    input  wire [29*11-1:0] link_rd_cell,
    output wire [     28:0] link_rd_gnt,
    output wire [     28:0] link_rd_rvalid,
    output wire [     10:0] link_rd_next,

    input wire        splice_valid,
    input wire [10:0] splice_head,
    input wire [10:0] splice_tail,
    input wire [ 3:0] splice_cells,

    output wire [11:0] free_cells
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NC = ICN_NUM_WRITERS;
  localparam PF_DEPTH = 4;
  localparam PF_CNT_W = 3;
  localparam [ICN_CELL_W-1:0] LAST_CELL = BUF_CELLS[ICN_CELL_W-1:0] - 1'b1;
  localparam [ICN_CELL_CNT_W-1:0] WALK_FREE = BUF_CELLS[ICN_CELL_CNT_W-1:0] - 1'b1;
  localparam LINK_AW = $clog2(LINK_WORDS);

  // Init walk
  reg                  walk_active_q;
  reg [ICN_CELL_W-1:0] walk_cell_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_cell_q   <= {ICN_CELL_W{1'b0}};
    end else if (walk_active_q) begin
      walk_cell_q <= walk_cell_q + 1'b1;
      if (walk_cell_q == LAST_CELL) walk_active_q <= 1'b0;
    end
  end

  assign walk_done = !walk_active_q;

  // Free list state
  reg [ICN_CELL_W-1:0] fl_head_q;
  reg [ICN_CELL_W-1:0] fl_tail_q;
  reg fl_avail_q;
  reg [ICN_CELL_CNT_W-1:0] fl_free_q;
  reg [ICN_CELL_W-1:0] pf_cell_q[0:PF_DEPTH-1];
  reg [PF_CNT_W-1:0] pf_count_q;
  reg refill_busy_q;

  // Refills go one at a time, so the stack level is the count alone when a refill may start
  wire refill_ok = walk_done && !refill_busy_q && fl_avail_q && (pf_count_q < PF_DEPTH);

  // Allocation grants, all from the one prefetch stack
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NC-1:0] alloc_pick_q;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_bqm_pick #(
      .N(NC)
  ) u_alloc_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .hold  (pf_count_q == {PF_CNT_W{1'b0}}),
      .req   (alloc_req),
      .gnt   (alloc_gnt),
      .pick_q(alloc_pick_q)
  );

  wire                alloc_take = |alloc_gnt;
  wire [PF_CNT_W-2:0] pf_top = pf_count_q[PF_CNT_W-2:0] - 1'b1;
  assign alloc_cell = pf_cell_q[pf_top];

  // Link clients: writers in bits 28:0, readers in bits 57:29
  // A refill holds the clients off whenever it may start, at most one cycle in three, so the
  // port choice does not wait for the client grants.
  wire            refill_take = !walk_active_q && !splice_valid && refill_ok;
  wire            link_hold = walk_active_q || splice_valid || refill_ok;
  wire [2*NC-1:0] link_gnt;
  wire [2*NC-1:0] link_pick_q;

  icn_bqm_pick #(
      .N(2 * NC)
  ) u_link_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .hold  (link_hold),
      .req   ({link_rd_req, link_wr_req}),
      .gnt   (link_gnt),
      .pick_q(link_pick_q)
  );

  assign link_wr_gnt = link_gnt[NC-1:0];
  assign link_rd_gnt = link_gnt[2*NC-1:NC];

  wire [ICN_CELL_W-1:0] client_cell;
  wire [ICN_CELL_W-1:0] client_next;

  icn_bqm_sel #(
      .N(2 * NC),
      .W(ICN_CELL_W)
  ) u_sel_cell (
      .sel (link_pick_q),
      .data({link_rd_cell, link_wr_cell}),
      .out (client_cell)
  );

  icn_bqm_sel #(
      .N(NC),
      .W(ICN_CELL_W)
  ) u_sel_next (
      .sel (link_pick_q[NC-1:0]),
      .data(link_wr_next),
      .out (client_next)
  );

  // Port select
  wire                  client_take = |link_gnt;
  wire                  sel_valid = walk_active_q || splice_valid || refill_take || client_take;
  wire                  sel_write = walk_active_q || splice_valid || (|link_wr_gnt);
  reg  [ICN_CELL_W-1:0] sel_addr;
  reg  [ICN_CELL_W-1:0] sel_wdata;

  always @(*) begin
    if (walk_active_q) begin
      sel_addr  = walk_cell_q;
      sel_wdata = walk_cell_q + 1'b1;
    end else if (splice_valid) begin
      sel_addr  = fl_tail_q;
      sel_wdata = splice_head;
    end else if (refill_take) begin
      sel_addr  = fl_head_q;
      sel_wdata = client_next;
    end else begin
      sel_addr  = client_cell;
      sel_wdata = client_next;
    end
  end

  // Access stage
  reg                  acc_valid_q;
  reg                  acc_write_q;
  reg [ICN_CELL_W-1:0] acc_addr_q;
  reg [ICN_CELL_W-1:0] acc_wdata_q;
  reg                  acc_refill_q;
  reg [        NC-1:0] acc_reader_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q  <= 1'b0;
      acc_write_q  <= 1'b0;
      acc_refill_q <= 1'b0;
      acc_reader_q <= {NC{1'b0}};
    end else begin
      acc_valid_q  <= sel_valid;
      acc_write_q  <= sel_write;
      acc_refill_q <= refill_take;
      acc_reader_q <= link_rd_gnt;
    end
  end

  always @(posedge clk) begin
    acc_addr_q  <= sel_addr;
    acc_wdata_q <= sel_wdata;
  end

  wire [ICN_CELL_W-1:0] ram_rdata;

  icn_ram_sp #(
      .DEPTH (LINK_WORDS),
      .WIDTH (ICN_CELL_W),
      .ADDR_W(LINK_AW)
  ) u_link_ram (
      .clk  (clk),
      .en   (acc_valid_q),
      .we   (acc_write_q),
      .addr (acc_addr_q[LINK_AW-1:0]),
      .wdata(acc_wdata_q),
      .rdata(ram_rdata)
  );

  // Read return stage
  reg                  ret_refill_q;
  reg [ICN_CELL_W-1:0] ret_cell_q;
  reg [        NC-1:0] ret_reader_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_refill_q <= 1'b0;
      ret_reader_q <= {NC{1'b0}};
    end else begin
      ret_refill_q <= acc_refill_q;
      ret_reader_q <= acc_reader_q;
    end
  end

  always @(posedge clk) ret_cell_q <= acc_addr_q;

  // Reader link output
  reg [        NC-1:0] out_rvalid_q;
  reg [ICN_CELL_W-1:0] out_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_rvalid_q <= {NC{1'b0}};
    else out_rvalid_q <= ret_reader_q;
  end

  always @(posedge clk) begin
    if (|ret_reader_q) out_next_q <= ram_rdata;
  end

  assign link_rd_rvalid = out_rvalid_q;
  assign link_rd_next   = out_next_q;

  // Head, tail, count and prefetch stack
  wire [ICN_CELL_W-1:0] fl_head_next = ret_refill_q ? ram_rdata : fl_head_q;
  wire [ICN_CELL_W-1:0] fl_tail_next = (!walk_active_q && splice_valid) ? splice_tail : fl_tail_q;

  // both sums are ready before the grant is known
  wire [ICN_CELL_CNT_W-1:0] fl_free_plus = fl_free_q
      + (splice_valid ? {{(ICN_CELL_CNT_W - 4) {1'b0}}, splice_cells} : {ICN_CELL_CNT_W{1'b0}});
  wire [ICN_CELL_CNT_W-1:0] fl_free_minus = fl_free_plus - {{(ICN_CELL_CNT_W - 1) {1'b0}}, 1'b1};

  integer pf_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_head_q     <= {ICN_CELL_W{1'b0}};
      fl_tail_q     <= LAST_CELL;
      fl_avail_q    <= 1'b0;
      fl_free_q     <= {ICN_CELL_CNT_W{1'b0}};
      pf_count_q    <= {PF_CNT_W{1'b0}};
      refill_busy_q <= 1'b0;
      for (pf_idx = 0; pf_idx < PF_DEPTH; pf_idx = pf_idx + 1) begin
        pf_cell_q[pf_idx] <= {ICN_CELL_W{1'b0}};
      end
    end else begin
      if (walk_active_q && (walk_cell_q == LAST_CELL)) fl_free_q <= WALK_FREE;
      else if (alloc_take) fl_free_q <= fl_free_minus;
      else fl_free_q <= fl_free_plus;

      fl_head_q  <= fl_head_next;
      fl_tail_q  <= fl_tail_next;
      fl_avail_q <= (fl_head_next != fl_tail_next);

      if (refill_take) refill_busy_q <= 1'b1;
      else if (ret_refill_q) refill_busy_q <= 1'b0;

      // a pop and a push in one cycle replace the top entry
      if (ret_refill_q && alloc_take) begin
        pf_cell_q[pf_top] <= ret_cell_q;
      end else if (ret_refill_q) begin
        pf_cell_q[pf_count_q[PF_CNT_W-2:0]] <= ret_cell_q;
        pf_count_q                          <= pf_count_q + 1'b1;
      end else if (alloc_take) begin
        pf_count_q <= pf_count_q - 1'b1;
      end
    end
  end

  assign free_cells = fl_free_q;

endmodule
