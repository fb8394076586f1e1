// Formal harness of cell ownership: allocator and reference counts with two writers and two readers

module formal_bqm_own #(
    parameter int N = 8,
    parameter int IW = $clog2(N)
) (
    input logic clk,
    input logic enable,

    // writer actions: 0 none, 1 frame start, 2 next cell, 3 frame end
    input logic [1:0] wr_act0,
    input logic [1:0] wr_act1,

    // queue manager operation in S1: 0 none, 1 first enqueue, 2 free, 3 release
    input logic [1:0] op_kind,
    input logic       op_writer,
    input logic [IW-1:0] op_head,
    input logic [3:0] op_refs,

    // reader link reads
    input logic [1:0] rd_req,
    input logic [IW-1:0] rd_cell0,
    input logic [IW-1:0] rd_cell1
);

  localparam int NC = 29;

  // ghost owner states
  localparam logic [2:0] LIST = 3'd0;
  localparam logic [2:0] STACK = 3'd1;
  localparam logic [2:0] WRITER0 = 3'd2;
  localparam logic [2:0] WRITER1 = 3'd3;
  localparam logic [2:0] QUEUED = 3'd4;
  localparam logic [2:0] FREEING = 3'd5;

  localparam logic [1:0] OP_ENQ = 2'd1;
  localparam logic [1:0] OP_FREE = 2'd2;
  localparam logic [1:0] OP_REL = 2'd3;

  localparam logic [1:0] ACT_START = 2'd1;
  localparam logic [1:0] ACT_NEXT = 2'd2;
  localparam logic [1:0] ACT_END = 2'd3;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  // Writer models
  logic [1:0] spare_valid_q;
  logic [1:0][IW-1:0] spare_q;
  logic [1:0] open_q;
  logic [1:0][IW-1:0] open_head_q;
  logic [1:0][IW-1:0] open_last_q;
  logic [1:0][3:0] open_len_q;
  logic [1:0] link_pend_q;
  logic [1:0][IW-1:0] link_cell_q;
  logic [1:0][IW-1:0] link_next_q;

  wire [1:0][1:0] wr_act;
  assign wr_act[0] = wr_act0;
  assign wr_act[1] = wr_act1;

  // Ghost state: owner, frame head and position (rank on the free list) of every cell
  logic [N-1:0][2:0] own_q;
  logic [N-1:0][IW-1:0] frame_q;
  logic [N-1:0][3:0] pos_q;
  logic [N-1:0] in_frame_q;
  logic [N-1:0] closed_q;
  logic [N-1:0][3:0] len_q;
  logic [N-1:0][IW-1:0] tail_q;
  logic [N-1:0][3:0] refs_q;
  logic [3:0] list_n_q;
  logic [N-1:0][IW-1:0] rank_cell_q;
  logic [N-1:0][1:0] stack_pos_q;
  logic [N-1:0][N-1:0][IW-1:0] frame_cell_q;

  // Unit under proof
  wire [NC-1:0] alloc_gnt;
  wire [10:0] alloc_cell;
  wire [NC-1:0] link_wr_gnt;
  wire [NC-1:0] link_rd_gnt;
  wire [NC-1:0] link_rd_rvalid;
  wire [10:0] link_rd_next;
  wire [11:0] free_cells;
  wire walk_done;

  logic splice_valid_q;
  logic [10:0] splice_head_q;
  logic [10:0] splice_tail_q;
  logic [3:0] splice_cells_q;

  wire [NC-1:0] alloc_req = {{(NC - 2) {1'b0}}, ~spare_valid_q};
  wire [NC-1:0] link_wr_req = {{(NC - 2) {1'b0}}, link_pend_q};
  wire [NC*11-1:0] link_wr_cell = {{(NC - 2) * 11{1'b0}}, (11-IW)'(0), link_cell_q[1], (11-IW)'(0), link_cell_q[0]};
  wire [NC*11-1:0] link_wr_next = {{(NC - 2) * 11{1'b0}}, (11-IW)'(0), link_next_q[1], (11-IW)'(0), link_next_q[0]};
  wire [NC-1:0] link_rd_req = {{(NC - 2) {1'b0}}, rd_req};
  wire [NC*11-1:0] link_rd_cell = {{(NC - 2) * 11{1'b0}}, (11-IW)'(0), rd_cell1, (11-IW)'(0), rd_cell0};

  icn_bqm_alloc #(
      .BUF_CELLS (N),
      .LINK_WORDS(N)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .walk_done     (walk_done),
      .alloc_req     (alloc_req),
      .alloc_gnt     (alloc_gnt),
      .alloc_cell    (alloc_cell),
      .link_wr_req   (link_wr_req),
      .link_wr_cell  (link_wr_cell),
      .link_wr_next  (link_wr_next),
      .link_wr_gnt   (link_wr_gnt),
      .link_rd_req   (link_rd_req),
      .link_rd_cell  (link_rd_cell),
      .link_rd_gnt   (link_rd_gnt),
      .link_rd_rvalid(link_rd_rvalid),
      .link_rd_next  (link_rd_next),
      .splice_valid  (splice_valid_q),
      .splice_head   (splice_head_q),
      .splice_tail   (splice_tail_q),
      .splice_cells  (splice_cells_q),
      .free_cells    (free_cells)
  );

  // S1 operation, legal by the assumptions below
  wire op_enq = !init_q && op_kind == OP_ENQ;
  wire op_free = !init_q && op_kind == OP_FREE;
  wire op_rel = !init_q && op_kind == OP_REL;
  wire op_last = op_free || (op_rel && refs_q[op_head] == 4'd1);

  wire s2_rel_last;
  wire [10:0] s2_frame_tail;
  wire [3:0] s2_frame_ncells;
  wire [3:0] s2_refs_now;

  logic s2_rel_q, s2_enq_q, s2_free_q;
  logic [10:0] s2_cell_q, s2_tail_q;
  logic [3:0] s2_ncells_q, s2_refs_q;

  icn_bqm_qm_refs #(
      .CELLS(N)
  ) u_refs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s1_rel         (op_rel),
      .s1_enq_first   (op_enq),
      .s1_cell        ({(11-IW)'(0), op_head}),
      .s1_tail        ({(11-IW)'(0), tail_q[op_head]}),
      .s1_ncells      (len_q[op_head]),
      .s2_rel         (s2_rel_q),
      .s2_enq_first   (s2_enq_q),
      .s2_cell        (s2_cell_q),
      .s2_refs        (s2_refs_q),
      .s2_frame_tail  (s2_frame_tail),
      .s2_frame_ncells(s2_frame_ncells),
      .s2_refs_now    (s2_refs_now),
      .s2_rel_last    (s2_rel_last)
  );

  // S2 and the splice register, as the queue manager has them
  always_ff @(posedge clk) begin
    s2_rel_q       <= op_rel;
    s2_enq_q       <= op_enq;
    s2_free_q      <= op_free;
    s2_cell_q      <= {(11-IW)'(0), op_head};
    s2_tail_q      <= {(11-IW)'(0), tail_q[op_head]};
    s2_ncells_q    <= len_q[op_head];
    s2_refs_q      <= op_refs;
    splice_valid_q <= !init_q && (s2_rel_last || s2_free_q);
    splice_head_q  <= s2_cell_q;
    splice_tail_q  <= s2_free_q ? s2_tail_q : s2_frame_tail;
    splice_cells_q <= s2_free_q ? s2_ncells_q : s2_frame_ncells;
  end

  // Ghost of the frames on their way to the free list
  logic due2_q, due3_q;
  logic [IW-1:0] due2_head_q, due3_head_q;

  always_ff @(posedge clk) begin
    due2_q      <= op_last;
    due2_head_q <= op_head;
    due3_q      <= !init_q && due2_q;
    due3_head_q <= due2_head_q;
  end

  // Design state seen by the lemmas
  wire walking = u_alloc.walk_active_q;
  wire [10:0] fl_head = u_alloc.fl_head_q;
  wire [10:0] fl_tail = u_alloc.fl_tail_q;
  wire [2:0] pf_count = u_alloc.pf_count_q;
  wire alloc_take = |alloc_gnt;
  wire alloc_writer = alloc_gnt[1];
  wire pop = u_alloc.ret_refill_q;
  wire [IW-1:0] fl_head_i = fl_head[IW-1:0];
  wire [IW-1:0] fl_tail_i = fl_tail[IW-1:0];
  wire [IW-1:0] alloc_cell_i = alloc_cell[IW-1:0];
  wire [IW-1:0] splice_head_i = splice_head_q[IW-1:0];

  // link word of each cell with the write in the access stage applied
  logic [N-1:0][10:0] link;
  always_comb begin
    for (int c = 0; c < N; c++) begin
      link[c] = u_alloc.u_link_ram.g_flops.ram_mem_q[c];
      if (u_alloc.acc_valid_q && u_alloc.acc_write_q && u_alloc.acc_addr_q == c)
        link[c] = u_alloc.acc_wdata_q;
    end
  end

  function automatic logic is_free(input logic [2:0] own);
    return own == LIST || own == STACK;
  endfunction

  function automatic logic is_writer(input logic [2:0] own);
    return own == WRITER0 || own == WRITER1;
  endfunction

  function automatic logic [2:0] writer_state(input logic w);
    return w ? WRITER1 : WRITER0;
  endfunction

  function automatic logic onehot0_4(input logic [3:0] v);
    return (v & (v - 4'd1)) == 4'd0;
  endfunction

  function automatic logic is_head(input int h);
    return in_frame_q[h] && frame_q[h] == h && pos_q[h] == 4'd0;
  endfunction

  // Environment: writers and the queue manager act only on what they own
  for (genvar w = 0; w < 2; w++) begin : g_writer_rules
    always_comb begin
      if (init_q || !walk_done) assume (wr_act[w] == 2'd0);
      if (wr_act[w] == ACT_START) assume (spare_valid_q[w] && !open_q[w]);
      if (wr_act[w] == ACT_NEXT)
        assume (spare_valid_q[w] && open_q[w] && !link_pend_q[w] && open_len_q[w] != 4'd15);
      if (wr_act[w] == ACT_END) assume (open_q[w]);
    end
  end

  always_comb begin
    if (op_enq || op_free)
      assume (own_q[op_head] == writer_state(op_writer) && is_head(op_head) &&
              closed_q[op_head] && !link_pend_q[op_writer]);
    if (op_enq) assume (op_refs != 4'd0);
    if (op_rel) assume (own_q[op_head] == QUEUED && is_head(op_head) && refs_q[op_head] != 4'd0);
  end

  // a reader holds its request and cell until granted
  logic [1:0] rd_wait_q;
  logic [1:0][IW-1:0] rd_cell_q;
  always_ff @(posedge clk) begin
    rd_wait_q   <= init_q ? 2'b00 : rd_req & ~link_rd_gnt[1:0];
    rd_cell_q[0] <= rd_cell0;
    rd_cell_q[1] <= rd_cell1;
  end
  always_comb begin
    if (rd_wait_q[0]) assume (rd_req[0] && rd_cell0 == rd_cell_q[0]);
    if (rd_wait_q[1]) assume (rd_req[1] && rd_cell1 == rd_cell_q[1]);
  end

  // Writer model update
  always_ff @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (init_q) begin
        spare_valid_q[w] <= 1'b0;
        open_q[w] <= 1'b0;
        link_pend_q[w] <= 1'b0;
      end else begin
        if (alloc_gnt[w]) begin
          spare_valid_q[w] <= 1'b1;
          spare_q[w] <= alloc_cell_i;
        end
        if (link_wr_gnt[w]) link_pend_q[w] <= 1'b0;
        case (wr_act[w])
          ACT_START: begin
            spare_valid_q[w] <= 1'b0;
            open_q[w] <= 1'b1;
            open_head_q[w] <= spare_q[w];
            open_last_q[w] <= spare_q[w];
            open_len_q[w] <= 4'd1;
          end
          ACT_NEXT: begin
            spare_valid_q[w] <= 1'b0;
            open_last_q[w] <= spare_q[w];
            open_len_q[w] <= open_len_q[w] + 4'd1;
            link_pend_q[w] <= 1'b1;
            link_cell_q[w] <= open_last_q[w];
            link_next_q[w] <= spare_q[w];
          end
          ACT_END: open_q[w] <= 1'b0;
          default: ;
        endcase
      end
    end
  end

  // Ghost update
  wire [3:0] list_n_popped = list_n_q - 4'(pop);
  wire [2:0] push_index = alloc_take ? pf_count - 3'd1 : pf_count;

  always_ff @(posedge clk) begin
    if (init_q) begin
      for (int c = 0; c < N; c++) begin
        own_q[c] <= LIST;
        pos_q[c] <= 4'(c);
        rank_cell_q[c] <= IW'(c);
        in_frame_q[c] <= 1'b0;
        closed_q[c] <= 1'b0;
      end
      list_n_q <= 4'(N);
    end else begin
      list_n_q <= list_n_popped + (due3_q ? len_q[due3_head_q] : 4'd0);

      // free list by rank: the refill takes rank 0, a splice appends the frame in order
      for (int r = 0; r < N; r++) begin
        if (r < list_n_popped) begin
          if (pop) rank_cell_q[r] <= rank_cell_q[(r+1)%N];
        end else if (due3_q && 4'(r) - list_n_popped < len_q[due3_head_q]) begin
          rank_cell_q[r] <= frame_cell_q[due3_head_q][(4'(r)-list_n_popped)%N];
        end
      end

      for (int c = 0; c < N; c++) begin
        if (own_q[c] == LIST) begin
          if (pop && fl_head_i == c) begin
            own_q[c] <= STACK;
            stack_pos_q[c] <= push_index[1:0];
          end else pos_q[c] <= pos_q[c] - 4'(pop);
        end

        // allocation to a writer's spare
        if (alloc_take && alloc_cell_i == c) begin
          own_q[c] <= writer_state(alloc_writer);
          in_frame_q[c] <= 1'b0;
        end

        // frame start and next cell
        for (int w = 0; w < 2; w++) begin
          if (wr_act[w] == ACT_START && spare_q[w] == c) begin
            in_frame_q[c] <= 1'b1;
            frame_q[c] <= IW'(c);
            pos_q[c] <= 4'd0;
            len_q[c] <= 4'd1;
            tail_q[c] <= IW'(c);
            frame_cell_q[c][0] <= IW'(c);
            closed_q[c] <= 1'b0;
          end
          if (wr_act[w] == ACT_NEXT && spare_q[w] == c) begin
            in_frame_q[c] <= 1'b1;
            frame_q[c] <= open_head_q[w];
            pos_q[c] <= open_len_q[w];
          end
          if (wr_act[w] == ACT_NEXT && open_head_q[w] == c) begin
            len_q[c] <= len_q[c] + 4'd1;
            tail_q[c] <= spare_q[w];
            frame_cell_q[c][open_len_q[w][IW-1:0]] <= spare_q[w];
          end
          if (wr_act[w] == ACT_END && open_head_q[w] == c) closed_q[c] <= 1'b1;
        end

        // operations on whole frames
        if (in_frame_q[c] && frame_q[c] == op_head && own_q[c] == own_q[op_head]) begin
          if (op_enq) own_q[c] <= QUEUED;
          if (op_last) own_q[c] <= FREEING;
        end
        if ((op_enq || op_free) && op_head == c) closed_q[c] <= 1'b0;
        if (op_enq && op_head == c) refs_q[c] <= op_refs;
        if (op_rel && op_head == c) refs_q[c] <= refs_q[c] - 4'd1;

        // splice onto the free list, behind the tail
        if (due3_q && own_q[c] == FREEING && frame_q[c] == due3_head_q) begin
          own_q[c] <= LIST;
          in_frame_q[c] <= 1'b0;
          pos_q[c] <= list_n_popped + pos_q[c];
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (!init_q) begin
      // allocation hands out a free cell off the list, never the tail
      a_alloc_free : assert (!alloc_take || (alloc_cell < N && own_q[alloc_cell_i] == STACK));
      a_alloc_not_tail : assert (!alloc_take || alloc_cell != fl_tail);
      a_alloc_one : assert (alloc_gnt[1:0] != 2'b11 && alloc_gnt[NC-1:2] == '0);

      // the tail stays on the list and the refill never takes it
      a_tail_listed : assert (walking || (fl_tail < N && own_q[fl_tail_i] == LIST));
      a_refill_not_tail : assert (!u_alloc.refill_take || fl_head != fl_tail);

      // a frame joins the free list when its last reference goes, and only then
      a_last_release : assert (!s2_rel_q || s2_rel_last == due2_q);
      a_splice_due : assert (splice_valid_q == due3_q);
      a_splice_frame : assert (!splice_valid_q || (splice_head_q == due3_head_q &&
                                                    splice_tail_q == tail_q[due3_head_q] &&
                                                    splice_cells_q == len_q[due3_head_q]));

      // the free count is the list and the prefetch stack, less the tail
      a_free_count : assert (walking || free_cells + 12'd1 == 12'(list_n_q) + 12'(pf_count));
    end
  end

  for (genvar c = 0; c < N; c++) begin : g_cell
    wire [2:0] own = own_q[c];
    wire [IW-1:0] head = frame_q[c];
    wire [3:0] refs_stored = u_refs.u_refs_ram.g_flops.ram_mem_q[0][4*c+:4];
    wire [14:0] record = u_refs.u_frame_ram.g_flops.ram_mem_q[c];
    wire head_refs_stored = !(s2_enq_q && s2_cell_q == c);

    always_comb begin
      if (!init_q) begin
        // every cell is free, a writer's, queued with a reference, or on its way back
        a_owner_legal : assert (own <= FREEING);
        a_queued_referenced : assert (!(own == QUEUED && is_head(c)) || refs_q[c] != 4'd0);
        a_queued_refs : assert (!(own == QUEUED && is_head(c) && head_refs_stored) ||
                                refs_stored == refs_q[c] + 4'(s2_rel_q && s2_cell_q == c));
        a_queued_record : assert (!(is_head(c) && (own == QUEUED ||
                                                   (own == FREEING && s2_rel_q && s2_cell_q == c))) ||
                                  record == {len_q[c], (11-IW)'(0), tail_q[c]});
        a_freeing_due : assert (own != FREEING || (due2_q && head == due2_head_q) ||
                                (due3_q && head == due3_head_q));

        // free list and prefetch stack
        l_walk : assert (!walking || (own == LIST && pos_q[c] == c && rank_cell_q[c] == c &&
                                      (c >= u_alloc.walk_cell_q || link[c] == c + 1)));
        l_rank : assert (own != LIST || (pos_q[c] < list_n_q && rank_cell_q[pos_q[c][IW-1:0]] == c));
        l_stack : assert (own != STACK || (!walking && 3'(stack_pos_q[c]) < pf_count &&
                                           u_alloc.pf_cell_q[stack_pos_q[c]] == c));
        l_free_no_frame : assert (!is_free(own) || !in_frame_q[c]);

        // frames and spares
        l_frame_owner : assert (is_free(own) || !in_frame_q[c] ||
                                (own_q[head] == own && is_head(head) && pos_q[c] < len_q[head] &&
                                 frame_cell_q[head][pos_q[c][IW-1:0]] == c));
        l_spare_cell : assert (!is_writer(own) || in_frame_q[c] ||
                               (spare_valid_q[own == WRITER1] && spare_q[own == WRITER1] == c));
        l_queued_in_frame : assert (!(own == QUEUED || own == FREEING) || in_frame_q[c]);
        l_closed : assert (!(is_writer(own) && is_head(c)) ||
                           closed_q[c] != (open_q[own == WRITER1] && open_head_q[own == WRITER1] == c));
        l_head_frame : assert (is_free(own) || !is_head(c) ||
                               (len_q[c] != 4'd0 && len_q[c] <= N &&
                                tail_q[c] == frame_cell_q[c][(len_q[c] - 4'd1) % N]));
      end
    end

    // cells of the frame headed here, in order, linked along
    for (genvar k = 0; k < N; k++) begin : g_pos
      wire [IW-1:0] slot_cell = frame_cell_q[c][k];
      wire [IW-1:0] next_cell = frame_cell_q[c][(k+1)%N];
      wire pend = link_pend_q[own == WRITER1] && link_cell_q[own == WRITER1] == slot_cell &&
                  is_writer(own);
      always_comb begin
        if (!init_q) begin
          l_frame_cell : assert (is_free(own) || !is_head(c) || k >= len_q[c] ||
                                 (own_q[slot_cell] == own && in_frame_q[slot_cell] && frame_q[slot_cell] == c &&
                                  pos_q[slot_cell] == k));
          l_frame_link : assert (is_free(own) || !is_head(c) || k + 1 >= len_q[c] || pend ||
                                 link[slot_cell] == next_cell);
        end
      end
    end
  end

  for (genvar r = 0; r < N; r++) begin : g_rank
    wire [IW-1:0] slot_cell = rank_cell_q[r];
    always_comb begin
      if (!init_q) begin
        l_rank_cell : assert (walking || r >= list_n_q || (own_q[slot_cell] == LIST && pos_q[slot_cell] == r));
        l_rank_link : assert (walking || r + 1 >= list_n_q || link[slot_cell] == rank_cell_q[(r+1)%N]);
      end
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_stack
    wire [10:0] entry = u_alloc.pf_cell_q[i];
    always_comb begin
      if (!init_q) begin
        l_stack_entry : assert (i >= pf_count || (entry < N && own_q[entry[IW-1:0]] == STACK &&
                                                  stack_pos_q[entry[IW-1:0]] == i));
      end
    end
  end

  // Lemmas on the allocator's registers
  always_comb begin
    if (!init_q) begin
      l_walk_state : assert (!walking || (list_n_q == N && pf_count == 3'd0 && fl_head == 11'd0 &&
                                          fl_tail == N - 1 && !u_alloc.refill_busy_q &&
                                          !u_alloc.acc_refill_q && !u_alloc.ret_refill_q &&
                                          free_cells == 12'd0 && u_alloc.walk_cell_q < N &&
                                          spare_valid_q == 2'b00 && !due2_q && !due3_q &&
                                          !s2_enq_q && !s2_rel_q && !s2_free_q &&
                                          !splice_valid_q));
      l_walk_write : assert (!walking || u_alloc.walk_cell_q == 11'd0 ||
                             (u_alloc.acc_valid_q && u_alloc.acc_write_q &&
                              u_alloc.acc_addr_q == u_alloc.walk_cell_q - 11'd1));
      l_list_n : assert (list_n_q != 4'd0 && list_n_q <= N);
      l_head : assert (walking || fl_head == rank_cell_q[0]);
      l_tail : assert (walking || fl_tail == rank_cell_q[(list_n_q - 4'd1) % N]);
      l_avail : assert (u_alloc.fl_avail_q == (fl_head != fl_tail) || walking);
      l_pf_count : assert (pf_count <= 3'd4);
      l_refill_busy : assert (u_alloc.refill_busy_q == (u_alloc.acc_refill_q || u_alloc.ret_refill_q));
      l_refill_one : assert (!(u_alloc.acc_refill_q && u_alloc.ret_refill_q));
      l_refill_room : assert (!u_alloc.refill_busy_q || pf_count < 3'd4);
      l_refill_acc : assert (!u_alloc.acc_refill_q || (u_alloc.acc_valid_q && !u_alloc.acc_write_q &&
                                                        u_alloc.acc_addr_q == fl_head &&
                                                        list_n_q > 4'd1));
      l_refill_ret : assert (!u_alloc.ret_refill_q || (u_alloc.ret_cell_q == fl_head &&
                                                        u_alloc.u_link_ram.rdata == link[fl_head_i] &&
                                                        list_n_q > 4'd1));
      l_pick_alloc : assert (u_alloc.u_alloc_pick.pick_q[1:0] != 2'b11 &&
                             u_alloc.u_alloc_pick.pick_q[NC-1:2] == '0);
      l_pick_link : assert (onehot0_4({u_alloc.u_link_pick.pick_q[NC+1:NC], u_alloc.u_link_pick.pick_q[1:0]}) &&
                            u_alloc.u_link_pick.pick_q[2*NC-1:NC+2] == '0 &&
                            u_alloc.u_link_pick.pick_q[NC-1:2] == '0);
      l_splice_pipe : assert (!due2_q || (s2_free_q || s2_rel_q) && s2_cell_q == due2_head_q);
      l_s2_cell : assert (s2_cell_q < N && s2_tail_q < N);
      l_s2_free : assert (!s2_free_q || (due2_q && s2_tail_q == tail_q[due2_head_q] &&
                                         s2_ncells_q == len_q[due2_head_q]));
      l_s2_enq : assert (!s2_enq_q || (own_q[s2_cell_q[IW-1:0]] == QUEUED &&
                                       is_head(s2_cell_q[IW-1:0]) &&
                                       s2_refs_q == refs_q[s2_cell_q[IW-1:0]]));
      l_s2_rel : assert (!s2_rel_q || (u_refs.u_frame_ram.rdata ==
                                       u_refs.u_frame_ram.g_flops.ram_mem_q[s2_cell_q[IW-1:0]]));
      l_s2_row : assert (!(s2_rel_q || s2_enq_q) ||
                         (u_refs.fwd_q ? u_refs.row_written_q : u_refs.u_refs_ram.rd_data) ==
                         u_refs.u_refs_ram.g_flops.ram_mem_q[0]);
      l_fwd : assert (!u_refs.fwd_q || u_refs.row_written_q == u_refs.u_refs_ram.g_flops.ram_mem_q[0]);
      l_s2_rel_live : assert (!s2_rel_q || (is_head(s2_cell_q[IW-1:0]) &&
                                            (own_q[s2_cell_q[IW-1:0]] == QUEUED ||
                                             (own_q[s2_cell_q[IW-1:0]] == FREEING && due2_q))));
      l_s2_one : assert (!(s2_rel_q && s2_enq_q) && !(s2_rel_q && s2_free_q) && !(s2_enq_q && s2_free_q));
      l_due2 : assert (!due2_q || (own_q[due2_head_q] == FREEING && is_head(due2_head_q)));
      l_due3 : assert (!due3_q || (own_q[due3_head_q] == FREEING && is_head(due3_head_q)));
      l_due_distinct : assert (!(due2_q && due3_q) || due2_head_q != due3_head_q);
      l_acc_addr : assert (!u_alloc.acc_valid_q || u_alloc.acc_addr_q < N);
      l_splice_regs : assert (!splice_valid_q || (splice_head_q < N && splice_tail_q < N));
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_writer_lemmas
    always_comb begin
      if (!init_q) begin
        l_spare : assert (!spare_valid_q[w] || (own_q[spare_q[w]] == writer_state(w) &&
                                                !in_frame_q[spare_q[w]]));
        l_open : assert (!open_q[w] || (own_q[open_head_q[w]] == writer_state(w) &&
                                        is_head(open_head_q[w]) && !closed_q[open_head_q[w]] &&
                                        tail_q[open_head_q[w]] == open_last_q[w] &&
                                        len_q[open_head_q[w]] == open_len_q[w]));
        l_link_pend : assert (!link_pend_q[w] ||
                              (own_q[link_cell_q[w]] == writer_state(w) &&
                               in_frame_q[link_cell_q[w]] &&
                               own_q[link_next_q[w]] == writer_state(w) &&
                               in_frame_q[link_next_q[w]] &&
                               frame_q[link_next_q[w]] == frame_q[link_cell_q[w]] &&
                               pos_q[link_next_q[w]] == pos_q[link_cell_q[w]] + 4'd1));
      end
    end
  end

  // Reachability
  logic [N-1:0][1:0] recycled_q;
  logic due3_rel_q, due2_rel_q;
  always_ff @(posedge clk) begin
    due2_rel_q <= op_rel;
    due3_rel_q <= due2_rel_q;
    for (int c = 0; c < N; c++) begin
      if (init_q) recycled_q[c] <= 2'd0;
      else if (due3_q && own_q[c] == FREEING && frame_q[c] == due3_head_q && recycled_q[c] != 2'd3)
        recycled_q[c] <= recycled_q[c] + 2'd1;
    end
  end

  logic recycled_twice;
  always_comb begin
    recycled_twice = 1'b0;
    for (int c = 0; c < N; c++) recycled_twice = recycled_twice || recycled_q[c] == 2'd2;
  end

  logic [N-1:0][3:0] enq_refs_q;
  always_ff @(posedge clk) begin
    for (int c = 0; c < N; c++) if (op_enq && op_head == c) enq_refs_q[c] <= op_refs;
  end

  always_comb begin
    if (!init_q) begin
      c_cell_recycled_twice : cover (recycled_twice);
      c_multicast_freed_second : cover (splice_valid_q && due3_rel_q && enq_refs_q[splice_head_i] == 4'd2);
      c_drop_freed : cover (splice_valid_q && splice_cells_q == 4'd2);
      c_list_one : cover (!walking && fl_head == fl_tail && alloc_take);
    end
  end

endmodule
