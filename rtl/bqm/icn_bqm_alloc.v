// Cell allocator and cell-link RAM.
// Free cells form a list through the link RAM from fl_head to fl_tail. The tail is never
// handed out, so the one write that splices a freed frame (link[fl_tail] = frame head) can
// never land on a cell that a writer owns. Cells are detached from the head ahead of demand
// into a small prefetch stack, so a grant never waits for the RAM. The one RAM port serves,
// in this order, the init walk, splices, urgent refills, writer link writes and reader link
// reads, and refills otherwise. Reader link data comes back three cycles after the grant.

module icn_bqm_alloc #(
    parameter BUF_CELLS = 1536
) (
    input  wire clk,
    input  wire rst_n,
    input  wire enable,
    output wire walk_done,

    input  wire [14:0] alloc_req,
    output wire [14:0] alloc_gnt,
    output wire [10:0] alloc_cell,

    input  wire [     14:0] link_wr_req,
    input  wire [15*11-1:0] link_wr_cell,
    input  wire [15*11-1:0] link_wr_next,
    output wire [     14:0] link_wr_gnt,

    input  wire [     14:0] link_rd_req,
    input  wire [15*11-1:0] link_rd_cell,
    output wire [     14:0] link_rd_gnt,
    output wire [     14:0] link_rd_rvalid,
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

  localparam PF_DEPTH = 4;
  localparam PF_CNT_W = 3;
  localparam [ICN_CELL_W-1:0] LAST_CELL = BUF_CELLS - 1;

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
  reg [ICN_CELL_CNT_W-1:0] fl_free_q;
  reg [ICN_CELL_W-1:0] pf_cell_q[0:PF_DEPTH-1];
  reg [PF_CNT_W-1:0] pf_count_q;
  reg refill_busy_q;

  wire [PF_CNT_W-1:0] pf_level = pf_count_q + {{(PF_CNT_W - 1) {1'b0}}, refill_busy_q};
  wire refill_ok = walk_done && !refill_busy_q && (fl_head_q != fl_tail_q) && (pf_level < PF_DEPTH);
  wire refill_urgent = refill_ok && (pf_level < 2);

  // Allocation grants, all from the one prefetch stack
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] alloc_pick_q;
  /* verilator lint_on UNUSEDSIGNAL */

  icn_bqm_pick #(
      .N(15)
  ) u_alloc_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .hold  (pf_count_q == {PF_CNT_W{1'b0}}),
      .req   (alloc_req),
      .gnt   (alloc_gnt),
      .pick_q(alloc_pick_q)
  );

  wire alloc_take = |alloc_gnt;
  wire [PF_CNT_W-2:0] pf_top = pf_count_q[PF_CNT_W-2:0] - 1'b1;
  assign alloc_cell = pf_cell_q[pf_top];

  // Link clients: writers in bits 14:0, readers in bits 29:15
  wire        link_hold = walk_active_q || splice_valid || refill_urgent;
  wire [29:0] link_gnt;
  wire [29:0] link_pick_q;

  icn_bqm_pick #(
      .N(30)
  ) u_link_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(enable),
      .hold  (link_hold),
      .req   ({link_rd_req, link_wr_req}),
      .gnt   (link_gnt),
      .pick_q(link_pick_q)
  );

  assign link_wr_gnt = link_gnt[14:0];
  assign link_rd_gnt = link_gnt[29:15];

  reg     [ICN_CELL_W-1:0] client_cell;
  reg     [ICN_CELL_W-1:0] client_next;
  integer                  client_idx;

  always @(*) begin
    client_cell = {ICN_CELL_W{1'b0}};
    client_next = {ICN_CELL_W{1'b0}};
    for (client_idx = 0; client_idx < 15; client_idx = client_idx + 1) begin
      if (link_pick_q[client_idx]) begin
        client_cell = client_cell | link_wr_cell[11*client_idx+:11];
        client_next = client_next | link_wr_next[11*client_idx+:11];
      end
      if (link_pick_q[15+client_idx]) client_cell = client_cell | link_rd_cell[11*client_idx+:11];
    end
  end

  // Port select
  wire                  client_take = |link_gnt;
  wire                  refill_take = !walk_active_q && !splice_valid && refill_ok && !client_take;

  reg                   sel_valid;
  reg                   sel_write;
  reg  [ICN_CELL_W-1:0] sel_addr;
  reg  [ICN_CELL_W-1:0] sel_wdata;

  always @(*) begin
    sel_valid = 1'b1;
    sel_write = 1'b1;
    sel_addr  = client_cell;
    sel_wdata = client_next;
    if (walk_active_q) begin
      sel_addr  = walk_cell_q;
      sel_wdata = walk_cell_q + 1'b1;
    end else if (splice_valid) begin
      sel_addr  = fl_tail_q;
      sel_wdata = splice_head;
    end else if (refill_take) begin
      sel_write = 1'b0;
      sel_addr  = fl_head_q;
    end else if (client_take) begin
      sel_write = |link_gnt[14:0];
    end else begin
      sel_valid = 1'b0;
    end
  end

  // Access stage
  reg                  acc_valid_q;
  reg                  acc_write_q;
  reg [ICN_CELL_W-1:0] acc_addr_q;
  reg [ICN_CELL_W-1:0] acc_wdata_q;
  reg                  acc_refill_q;
  reg [          14:0] acc_reader_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q  <= 1'b0;
      acc_write_q  <= 1'b0;
      acc_refill_q <= 1'b0;
      acc_reader_q <= 15'd0;
    end else begin
      acc_valid_q  <= sel_valid;
      acc_write_q  <= sel_write;
      acc_refill_q <= refill_take;
      acc_reader_q <= link_gnt[29:15];
    end
  end

  always @(posedge clk) begin
    acc_addr_q  <= sel_addr;
    acc_wdata_q <= sel_wdata;
  end

  wire [ICN_CELL_W-1:0] ram_rdata;

  icn_ram_sp #(
      .DEPTH (2048),
      .WIDTH (ICN_CELL_W),
      .ADDR_W(ICN_CELL_W)
  ) u_link_ram (
      .clk  (clk),
      .en   (acc_valid_q),
      .we   (acc_write_q),
      .addr (acc_addr_q),
      .wdata(acc_wdata_q),
      .rdata(ram_rdata)
  );

  // Read return stage
  reg                  ret_refill_q;
  reg [ICN_CELL_W-1:0] ret_cell_q;
  reg [          14:0] ret_reader_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_refill_q <= 1'b0;
      ret_reader_q <= 15'd0;
    end else begin
      ret_refill_q <= acc_refill_q;
      ret_reader_q <= acc_reader_q;
    end
  end

  always @(posedge clk) ret_cell_q <= acc_addr_q;

  // Reader link output
  reg [          14:0] out_rvalid_q;
  reg [ICN_CELL_W-1:0] out_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_rvalid_q <= 15'd0;
    else out_rvalid_q <= ret_reader_q;
  end

  always @(posedge clk) begin
    if (|ret_reader_q) out_next_q <= ram_rdata;
  end

  assign link_rd_rvalid = out_rvalid_q;
  assign link_rd_next   = out_next_q;

  // Head, tail, count and prefetch stack
  integer pf_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_head_q     <= {ICN_CELL_W{1'b0}};
      fl_tail_q     <= LAST_CELL;
      fl_free_q     <= {ICN_CELL_CNT_W{1'b0}};
      pf_count_q    <= {PF_CNT_W{1'b0}};
      refill_busy_q <= 1'b0;
      for (pf_idx = 0; pf_idx < PF_DEPTH; pf_idx = pf_idx + 1)
      pf_cell_q[pf_idx] <= {ICN_CELL_W{1'b0}};
    end else begin
      if (walk_active_q && (walk_cell_q == LAST_CELL)) fl_free_q <= BUF_CELLS - 1;
      else
        fl_free_q <= fl_free_q + (splice_valid ? {{(ICN_CELL_CNT_W - 4) {1'b0}}, splice_cells} :
            {ICN_CELL_CNT_W{1'b0}}) - {{(ICN_CELL_CNT_W - 1) {1'b0}}, alloc_take};

      if (!walk_active_q && splice_valid) fl_tail_q <= splice_tail;

      if (refill_take) refill_busy_q <= 1'b1;
      else if (ret_refill_q) refill_busy_q <= 1'b0;

      if (ret_refill_q) fl_head_q <= ram_rdata;

      // a pop and a push in one cycle replace the top entry
      if (ret_refill_q && alloc_take) begin
        pf_cell_q[pf_top] <= ret_cell_q;
      end else if (ret_refill_q) begin
        pf_cell_q[pf_count_q[PF_CNT_W-2:0]] <= ret_cell_q;
        pf_count_q <= pf_count_q + 1'b1;
      end else if (alloc_take) begin
        pf_count_q <= pf_count_q - 1'b1;
      end
    end
  end

  assign free_cells = fl_free_q;

endmodule
