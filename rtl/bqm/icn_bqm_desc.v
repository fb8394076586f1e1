// Descriptor free pool.
// Free descriptors sit on a stack in RAM, with up to eight of them held in flops so that an
// enqueue takes one in the cycle it issues. A descriptor freed by a dequeue goes back to the flops
// when there is room and spills to the stack otherwise. Fills and spills happen at different pool
// levels, so they never want the RAM port in the same cycle. FREE_DESC is the free count less the
// reservations made at admission.

module icn_bqm_desc #(
    parameter NUM_DESC = 2048
) (
    input  wire clk,
    input  wire rst_n,
    output wire walk_done,

    output wire        pop_avail,
    output wire [10:0] pop_desc,
    input  wire        pop,

    input wire        push,
    input wire [10:0] push_desc,

    input wire [3:0] reserve_add,
    input wire [3:0] reserve_sub,

    output wire [11:0] free_desc
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam POOL_DEPTH = 8;
  localparam POOL_CNT_W = 4;
  localparam FILL_BELOW = 4;
  localparam COUNT_W = 12;
  localparam [COUNT_W-1:0] DESC_COUNT = NUM_DESC[COUNT_W-1:0];
  localparam [COUNT_W-1:0] LAST_DESC = DESC_COUNT - 1'b1;
  localparam DESC_AW = $clog2(NUM_DESC);

  // Init walk
  reg               walk_active_q;
  reg [COUNT_W-1:0] walk_desc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_desc_q   <= {COUNT_W{1'b0}};
    end else if (walk_active_q) begin
      walk_desc_q <= walk_desc_q + 1'b1;
      if (walk_desc_q == LAST_DESC) walk_active_q <= 1'b0;
    end
  end

  assign walk_done = !walk_active_q;

  // Pool and stack state
  reg [ICN_DESC_W-1:0] pool_desc_q[0:POOL_DEPTH-1];
  reg [POOL_CNT_W-1:0] pool_count_q;
  reg fill_busy_q;
  reg [COUNT_W-1:0] stack_count_q;
  reg [COUNT_W-1:0] stack_top_q;
  reg [COUNT_W-1:0] free_q;
  reg [COUNT_W-1:0] reserved_q;
  reg [COUNT_W-1:0] free_desc_q;

  // the pool counts a fill in flight as taken
  wire pool_full = (pool_count_q == POOL_DEPTH) || (fill_busy_q && (pool_count_q == POOL_DEPTH - 1));
  wire pool_low = (pool_count_q < FILL_BELOW - 1) || (!fill_busy_q && (pool_count_q == FILL_BELOW - 1));
  wire to_pool = push && !pool_full;
  wire spill = push && pool_full;
  wire fill = !walk_active_q && !spill && (stack_count_q != {COUNT_W{1'b0}}) && pool_low;

  assign pop_avail = !walk_active_q && (pool_count_q != {POOL_CNT_W{1'b0}});
  wire [POOL_CNT_W-2:0] pool_top = pool_count_q[POOL_CNT_W-2:0] - 1'b1;
  assign pop_desc = pool_desc_q[pool_top];

  // Stack RAM, addressed by the count and the index of its top entry, which move together
  wire [ICN_DESC_W-1:0] ram_addr = walk_active_q ? walk_desc_q[ICN_DESC_W-1:0] :
      spill ? stack_count_q[ICN_DESC_W-1:0] : stack_top_q[ICN_DESC_W-1:0];
  wire [ICN_DESC_W-1:0] ram_wdata = walk_active_q ? walk_desc_q[ICN_DESC_W-1:0] : push_desc;
  wire [ICN_DESC_W-1:0] ram_rdata;

  icn_ram_sp #(
      .DEPTH (NUM_DESC),
      .WIDTH (ICN_DESC_W),
      .ADDR_W(DESC_AW)
  ) u_stack_ram (
      .clk  (clk),
      .en   (walk_active_q || spill || fill),
      .we   (walk_active_q || spill),
      .addr (ram_addr[DESC_AW-1:0]),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Pool update: a pop frees the top, then the fill and the freed descriptor are pushed
  wire [POOL_CNT_W-1:0] pool_after_pop = pop ? pool_count_q - 1'b1 : pool_count_q;
  wire [POOL_CNT_W-1:0] pool_after_fill = pool_after_pop + {{(POOL_CNT_W - 1) {1'b0}}, fill_busy_q};

  // counts, with both results ready before the pop is known
  wire [COUNT_W-1:0] free_plus = free_q + {{(COUNT_W - 1) {1'b0}}, push};
  wire [COUNT_W-1:0] free_minus = free_plus - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] reserved_base = reserved_q + {{(COUNT_W - 4) {1'b0}}, reserve_add}
      - {{(COUNT_W - 4) {1'b0}}, reserve_sub};
  wire [COUNT_W-1:0] reserved_minus = reserved_base - {{(COUNT_W - 1) {1'b0}}, 1'b1};

  integer pool_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_count_q  <= {POOL_CNT_W{1'b0}};
      fill_busy_q   <= 1'b0;
      stack_count_q <= {COUNT_W{1'b0}};
      stack_top_q   <= {COUNT_W{1'b1}};
      free_q        <= {COUNT_W{1'b0}};
      reserved_q    <= {COUNT_W{1'b0}};
      free_desc_q   <= {COUNT_W{1'b0}};
      for (pool_idx = 0; pool_idx < POOL_DEPTH; pool_idx = pool_idx + 1) begin
        pool_desc_q[pool_idx] <= {ICN_DESC_W{1'b0}};
      end
    end else begin
      fill_busy_q <= fill;

      if (walk_active_q) begin
        if (walk_desc_q == LAST_DESC) begin
          stack_count_q <= DESC_COUNT;
          stack_top_q   <= LAST_DESC;
          free_q        <= DESC_COUNT;
        end
      end else begin
        if (spill) begin
          stack_count_q <= stack_count_q + 1'b1;
          stack_top_q   <= stack_count_q;
        end else if (fill) begin
          stack_count_q <= stack_top_q;
          stack_top_q   <= stack_top_q - 1'b1;
        end
        free_q <= pop ? free_minus : free_plus;
      end

      reserved_q  <= pop ? reserved_minus : reserved_base;
      free_desc_q <= free_q - reserved_q;

      if (fill_busy_q) pool_desc_q[pool_after_pop[POOL_CNT_W-2:0]] <= ram_rdata;
      if (to_pool) pool_desc_q[pool_after_fill[POOL_CNT_W-2:0]] <= push_desc;
      pool_count_q <= pool_after_fill + {{(POOL_CNT_W - 1) {1'b0}}, to_pool};
    end
  end

  assign free_desc = free_desc_q;

endmodule
