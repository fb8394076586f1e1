// Queue manager issue stage.
// Releases and dequeues wait in one slot per reader (client), the frame-end pipeline's enqueue and free in
// one holder each, and flushes come from a queue picked a cycle ahead. One of them is issued each
// cycle, in the order release, enqueue, free, dequeue, flush, and an operation waits while
// another one on its queue is in S1 to S3. A multicast enqueue goes out once per port.

module icn_bqm_qm_issue (
    input wire clk,
    input wire rst_n,
    input wire enable,

    // enqueue or release of the admitted frame
    input  wire        enq_valid,
    output wire        enq_ready,
    input  wire [10:0] enq_head,
    input  wire [10:0] enq_tail,
    input  wire [10:0] enq_len,
    input  wire [ 2:0] enq_class,
    input  wire [14:0] enq_mask,
    input  wire [ 3:0] adm_accept_count,

    // free of a dropped frame
    input  wire        free_valid,
    output wire        free_ready,
    input  wire [10:0] free_head,
    input  wire [10:0] free_tail,
    input  wire [ 3:0] free_cells,

    // readers
    input  wire [     28:0] deq_valid,
    input  wire [ 29*3-1:0] deq_class,
    output wire [     28:0] deq_ready,
    input  wire [     28:0] rel_valid,
    input  wire [29*11-1:0] rel_head,
    output wire [     28:0] rel_ready,

    // flush
    input  wire [ 14:0] flush_port,
    input  wire [119:0] q_nonempty,
    input  wire         flush_room,
    input  wire         frel_valid,
    input  wire [ 10:0] frel_cell,
    output wire         frel_pop,
    output wire         flush_issue,

    // queues with an operation in S1, S2 and S3
    input wire [    2:0] busy_valid,
    input wire [3*7-1:0] busy_queue,

    // descriptor pool
    input  wire        desc_avail,
    input  wire [10:0] desc_pop_desc,
    output wire        desc_pop,
    output wire [ 3:0] desc_reserve_sub,

    // enqueue or free not yet issued
    output wire holder_busy,

    // issued operation
    output reg        s1_enq_q,
    output reg        s1_deq_q,
    output reg        s1_flush_q,
    output reg        s1_rel_q,
    output reg        s1_free_q,
    output reg [ 6:0] s1_queue_q,
    output reg [ 3:0] s1_port_q,
    output reg [ 4:0] s1_client_q,
    output reg [10:0] s1_cell_q,
    output reg [10:0] s1_tail_q,
    output reg [ 3:0] s1_ncells_q,
    output reg [ 3:0] s1_refs_q,
    output reg [10:0] s1_len_q,
    output reg        s1_first_q,
    output reg [10:0] s1_desc_q
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NP = ICN_NUM_PORTS;
  localparam NR = ICN_NUM_READERS;
  localparam NQ = ICN_NUM_QUEUES;
  localparam QW = ICN_QUEUE_W;
  localparam CW = ICN_CELL_W;
  localparam NCW = 4;

  localparam [NP*ICN_PORT_W-1:0] PORT_NUMBERS = {
    4'd14, 4'd13, 4'd12, 4'd11, 4'd10, 4'd9, 4'd8, 4'd7, 4'd6, 4'd5, 4'd4, 4'd3, 4'd2, 4'd1, 4'd0
  };

  // port and number of each reader client; client 15 + p is the preemptable reader of port p
  localparam [NR*ICN_PORT_W-1:0] CLIENT_PORTS = {
    PORT_NUMBERS[ICN_NUM_LINE*ICN_PORT_W-1:0], PORT_NUMBERS
  };
  localparam [NR*ICN_CLIENT_W-1:0] CLIENT_NUMBERS = {
    5'd28,
    5'd27,
    5'd26,
    5'd25,
    5'd24,
    5'd23,
    5'd22,
    5'd21,
    5'd20,
    5'd19,
    5'd18,
    5'd17,
    5'd16,
    5'd15,
    5'd14,
    5'd13,
    5'd12,
    5'd11,
    5'd10,
    5'd9,
    5'd8,
    5'd7,
    5'd6,
    5'd5,
    5'd4,
    5'd3,
    5'd2,
    5'd1,
    5'd0
  };
  localparam [ICN_NUM_CLASSES*ICN_CLASS_W-1:0] CLASS_NUMBERS = {
    3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0
  };

  function queue_busy;
    input [QW-1:0] queue;
    begin
      queue_busy = (busy_valid[0] && (busy_queue[0+:QW] == queue))
          || (busy_valid[1] && (busy_queue[QW+:QW] == queue))
          || (busy_valid[2] && (busy_queue[2*QW+:QW] == queue));
    end
  endfunction

  // Reader slots
  reg [            NR-1:0] rel_slot_valid_q;
  reg [         NR*CW-1:0] rel_slot_head_q;
  reg [            NR-1:0] deq_slot_valid_q;
  reg [NR*ICN_CLASS_W-1:0] deq_slot_class_q;

  assign rel_ready = ~rel_slot_valid_q & {NR{enable}};
  assign deq_ready = ~deq_slot_valid_q & {NR{enable}};

  // Enqueue holder
  reg                   enq_hold_q;
  reg                   enq_none_q;
  reg                   enq_first_q;
  reg [ ICN_MASK_W-1:0] enq_mask_q;
  reg [ ICN_MASK_W-1:0] enq_low_q;
  reg [ ICN_PORT_W-1:0] enq_port_q;
  reg [         CW-1:0] enq_head_q;
  reg [         CW-1:0] enq_tail_q;
  reg [  ICN_LEN_W-1:0] enq_len_q;
  reg [ICN_CLASS_W-1:0] enq_class_q;
  reg [        NCW-1:0] enq_ncells_q;
  reg [        NCW-1:0] enq_refs_q;
  reg [        NCW-1:0] reserve_sub_q;

  assign enq_ready = enable && !enq_hold_q;
  wire                  enq_take = enq_valid && enq_ready;

  // port order of the copies, lowest first
  wire [ICN_MASK_W-1:0] enq_in_low;
  wire [ICN_MASK_W-1:0] enq_rest = enq_mask_q & ~enq_low_q;
  wire [ICN_MASK_W-1:0] enq_rest_low;
  wire [ICN_PORT_W-1:0] enq_in_port;
  wire [ICN_PORT_W-1:0] enq_rest_port;
  wire [       NCW-1:0] enq_in_refs;

  icn_bqm_first #(
      .N(ICN_MASK_W)
  ) u_enq_in_first (
      .in   (enq_mask),
      .first(enq_in_low)
  );

  icn_bqm_first #(
      .N(ICN_MASK_W)
  ) u_enq_rest_first (
      .in   (enq_rest),
      .first(enq_rest_low)
  );

  icn_bqm_sel #(
      .N(NP),
      .W(ICN_PORT_W)
  ) u_enq_in_port (
      .sel (enq_in_low),
      .data(PORT_NUMBERS),
      .out (enq_in_port)
  );

  icn_bqm_sel #(
      .N(NP),
      .W(ICN_PORT_W)
  ) u_enq_rest_port (
      .sel (enq_rest_low),
      .data(PORT_NUMBERS),
      .out (enq_rest_port)
  );

  icn_bqm_ones u_enq_ones (
      .mask (enq_mask),
      .count(enq_in_refs)
  );

  // cells of an enqueued frame, ceil(len / 128)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ICN_LEN_W-1:0] enq_len_round = enq_len + 11'd127;
  /* verilator lint_on UNUSEDSIGNAL */

  // reservations of accepted copies that are not enqueued go back two cycles after the take
  reg                  enq_new_q;

  assign desc_reserve_sub = reserve_sub_q;

  // Free holder
  reg           free_hold_q;
  reg [ CW-1:0] free_head_q;
  reg [ CW-1:0] free_tail_q;
  reg [NCW-1:0] free_ncells_q;

  assign free_ready  = enable && !free_hold_q;
  assign holder_busy = enq_hold_q || free_hold_q;

  // Candidates
  wire [QW-1:0] enq_queue = {enq_port_q, enq_class_q};
  wire          cand_enq_free = enq_hold_q && enq_none_q;
  wire          cand_enq = enq_hold_q && !enq_none_q && desc_avail && !queue_busy(enq_queue);
  wire          cand_free = free_hold_q;

  // Releases: reader slots in bits 28:0, flush FIFO in bit 29, picked a cycle ahead. A picked
  // release issues in the next enabled cycle, so the next pick leaves it out, and it is kept
  // while enable is low.
  wire [  NR:0] rel_req = {frel_valid, rel_slot_valid_q};
  wire [  NR:0] rel_next;
  wire [  NR:0] rel_taken;
  wire          rel_load;
  wire [CW-1:0] rel_cell;
  reg  [  NR:0] rel_pick_q;
  wire          cand_rel = |(rel_pick_q & rel_req);

  icn_bqm_rr #(
      .N(NR + 1)
  ) u_rel_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (rel_req & ~rel_pick_q),
      .load (rel_load),
      .pick (rel_next)
  );

  icn_bqm_sel #(
      .N(NR + 1),
      .W(CW)
  ) u_rel_cell (
      .sel (rel_pick_q),
      .data({frel_cell, rel_slot_head_q}),
      .out (rel_cell)
  );

  // Dequeues, picked a cycle ahead from the waiting slots. A pick that does not issue, because
  // its queue is busy or another operation goes first, is kept until it issues. A queue is busy
  // for at most three cycles, and moving on would let the pointer pass over the slot.
  reg [NR-1:0] deq_pick_q;
  reg [ICN_PORT_W-1:0] deq_port_q;
  reg [ICN_CLIENT_W-1:0] deq_client_q;
  reg [ICN_CLASS_W-1:0] deq_class_q;
  wire [NR-1:0] deq_next;
  wire [NR-1:0] deq_taken;
  wire deq_load;
  wire [ICN_PORT_W-1:0] deq_next_port;
  wire [ICN_CLIENT_W-1:0] deq_next_client;
  wire [ICN_CLASS_W-1:0] deq_next_class;
  wire cand_deq = |(deq_pick_q & deq_slot_valid_q) && !queue_busy({deq_port_q, deq_class_q});

  icn_bqm_rr #(
      .N(NR)
  ) u_deq_rr (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (deq_slot_valid_q & ~deq_pick_q),
      .load (deq_load),
      .pick (deq_next)
  );

  icn_bqm_sel #(
      .N(NR),
      .W(ICN_PORT_W)
  ) u_deq_port (
      .sel (deq_next),
      .data(CLIENT_PORTS),
      .out (deq_next_port)
  );

  icn_bqm_sel #(
      .N(NR),
      .W(ICN_CLIENT_W)
  ) u_deq_client (
      .sel (deq_next),
      .data(CLIENT_NUMBERS),
      .out (deq_next_client)
  );

  icn_bqm_sel #(
      .N(NR),
      .W(ICN_CLASS_W)
  ) u_deq_class (
      .sel (deq_next),
      .data(deq_slot_class_q),
      .out (deq_next_class)
  );

  // Flushes: one queue picked a cycle ahead, the lowest of the lowest flushed port. The queue
  // just picked is left out of the next pick because its depth still shows the frame in flight.
  reg  [            NQ-1:0] flush_pick_q;
  reg                       flush_pick_valid_q;
  reg  [            QW-1:0] flush_pick_queue_q;

  wire [            NQ-1:0] flush_cand;
  wire [            NQ-1:0] flush_next;
  wire [            NP-1:0] flush_port_any;
  wire [            NP-1:0] flush_port_first;
  wire [NP*ICN_CLASS_W-1:0] flush_port_class;
  wire [    ICN_PORT_W-1:0] flush_next_port;
  wire [   ICN_CLASS_W-1:0] flush_next_class;

  genvar flush_port_idx;
  generate
    for (
        flush_port_idx = 0; flush_port_idx < NP; flush_port_idx = flush_port_idx + 1
    ) begin : g_flush
      localparam LSB = ICN_NUM_CLASSES * flush_port_idx;
      wire [ICN_NUM_CLASSES-1:0] first_class;

      assign flush_cand[LSB+:ICN_NUM_CLASSES] = q_nonempty[LSB+:ICN_NUM_CLASSES]
          & ~flush_pick_q[LSB+:ICN_NUM_CLASSES] & {ICN_NUM_CLASSES{flush_port[flush_port_idx]}};
      assign flush_port_any[flush_port_idx] = |flush_cand[LSB+:ICN_NUM_CLASSES];

      icn_bqm_first #(
          .N(ICN_NUM_CLASSES)
      ) u_class_first (
          .in   (flush_cand[LSB+:ICN_NUM_CLASSES]),
          .first(first_class)
      );

      assign flush_next[LSB+:ICN_NUM_CLASSES] = first_class
          & {ICN_NUM_CLASSES{flush_port_first[flush_port_idx]}};

      icn_bqm_sel #(
          .N(ICN_NUM_CLASSES),
          .W(ICN_CLASS_W)
      ) u_class_number (
          .sel (first_class),
          .data(CLASS_NUMBERS),
          .out (flush_port_class[ICN_CLASS_W*flush_port_idx+:ICN_CLASS_W])
      );
    end
  endgenerate

  icn_bqm_first #(
      .N(NP)
  ) u_flush_port_first (
      .in   (flush_port_any),
      .first(flush_port_first)
  );

  icn_bqm_sel #(
      .N(NP),
      .W(ICN_PORT_W)
  ) u_flush_port_number (
      .sel (flush_port_first),
      .data(PORT_NUMBERS),
      .out (flush_next_port)
  );

  icn_bqm_sel #(
      .N(NP),
      .W(ICN_CLASS_W)
  ) u_flush_class_number (
      .sel (flush_port_first),
      .data(flush_port_class),
      .out (flush_next_class)
  );

  wire cand_flush = flush_pick_valid_q && flush_room && !queue_busy(
      flush_pick_queue_q
  ) && flush_port[flush_pick_queue_q[QW-1:ICN_CLASS_W]];

  // Issue, releases first
  wire issue_rel = enable && cand_rel;
  wire issue_enq_free = enable && !cand_rel && cand_enq_free;
  wire issue_enq = enable && !cand_rel && cand_enq;
  wire issue_free = enable && !cand_rel && !cand_enq_free && !cand_enq && cand_free;
  wire issue_deq = enable && !cand_rel && !cand_enq_free && !cand_enq && !cand_free && cand_deq;
  wire issue_flush = enable && !cand_rel && !cand_enq_free && !cand_enq && !cand_free
      && !cand_deq && cand_flush;

  // picks that wait for their issue
  wire rel_wait = cand_rel && !issue_rel;
  wire deq_wait = |(deq_pick_q & deq_slot_valid_q) && !issue_deq;

  assign rel_taken   = issue_rel ? rel_pick_q : {(NR + 1) {1'b0}};
  assign deq_taken   = issue_deq ? deq_pick_q : {NR{1'b0}};
  assign rel_load    = !rel_wait;
  assign deq_load    = !deq_wait;
  assign desc_pop    = issue_enq;
  assign frel_pop    = issue_rel && rel_pick_q[NR];
  assign flush_issue = issue_flush;

  // S1 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_enq_q   <= 1'b0;
      s1_deq_q   <= 1'b0;
      s1_flush_q <= 1'b0;
      s1_rel_q   <= 1'b0;
      s1_free_q  <= 1'b0;
      s1_first_q <= 1'b0;
    end else begin
      s1_enq_q   <= issue_enq;
      s1_deq_q   <= issue_deq;
      s1_flush_q <= issue_flush;
      s1_rel_q   <= issue_rel;
      s1_free_q  <= issue_enq_free || issue_free;
      s1_first_q <= enq_first_q;
    end
  end

  always @(posedge clk) begin
    if (issue_enq) s1_queue_q <= enq_queue;
    else if (issue_deq) s1_queue_q <= {deq_port_q, deq_class_q};
    else s1_queue_q <= flush_pick_queue_q;

    if (issue_deq) s1_port_q <= deq_port_q;
    else s1_port_q <= flush_pick_queue_q[QW-1:ICN_CLASS_W];
    s1_client_q <= deq_client_q;

    if (issue_rel) s1_cell_q <= rel_cell;
    else if (issue_free) s1_cell_q <= free_head_q;
    else s1_cell_q <= enq_head_q;

    s1_tail_q   <= issue_free ? free_tail_q : enq_tail_q;
    s1_ncells_q <= issue_free ? free_ncells_q : enq_ncells_q;
    s1_refs_q   <= enq_refs_q;
    s1_len_q    <= enq_len_q;
    s1_desc_q   <= desc_pop_desc;
  end

  // Holders, slots and the flush pick
  integer slot_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_hold_q         <= 1'b0;
      enq_none_q         <= 1'b0;
      enq_first_q        <= 1'b0;
      enq_mask_q         <= {ICN_MASK_W{1'b0}};
      enq_low_q          <= {ICN_MASK_W{1'b0}};
      enq_port_q         <= {ICN_PORT_W{1'b0}};
      enq_class_q        <= {ICN_CLASS_W{1'b0}};
      enq_new_q          <= 1'b0;
      reserve_sub_q      <= {NCW{1'b0}};
      free_hold_q        <= 1'b0;
      rel_slot_valid_q   <= {NR{1'b0}};
      rel_slot_head_q    <= {(NR * CW) {1'b0}};
      deq_slot_valid_q   <= {NR{1'b0}};
      deq_slot_class_q   <= {(NR * ICN_CLASS_W) {1'b0}};
      flush_pick_q       <= {NQ{1'b0}};
      flush_pick_valid_q <= 1'b0;
      flush_pick_queue_q <= {QW{1'b0}};
      rel_pick_q         <= {(NR + 1) {1'b0}};
      deq_pick_q         <= {NR{1'b0}};
      deq_port_q         <= {ICN_PORT_W{1'b0}};
      deq_client_q       <= {ICN_CLIENT_W{1'b0}};
      deq_class_q        <= {ICN_CLASS_W{1'b0}};
    end else begin
      enq_new_q     <= enq_take;
      reserve_sub_q <= enq_new_q ? adm_accept_count - enq_refs_q : {NCW{1'b0}};

      if (enq_take) begin
        enq_hold_q  <= 1'b1;
        enq_none_q  <= (enq_mask == {ICN_MASK_W{1'b0}});
        enq_first_q <= 1'b1;
        enq_mask_q  <= enq_mask;
        enq_low_q   <= enq_in_low;
        enq_port_q  <= enq_in_port;
        enq_class_q <= enq_class;
      end else if (issue_enq_free) begin
        enq_hold_q <= 1'b0;
      end else if (issue_enq) begin
        enq_hold_q  <= (enq_rest != {ICN_MASK_W{1'b0}});
        enq_first_q <= 1'b0;
        enq_mask_q  <= enq_rest;
        enq_low_q   <= enq_rest_low;
        enq_port_q  <= enq_rest_port;
      end

      if (free_valid && free_ready) free_hold_q <= 1'b1;
      else if (issue_free) free_hold_q <= 1'b0;

      for (slot_idx = 0; slot_idx < NR; slot_idx = slot_idx + 1) begin
        if (rel_valid[slot_idx] && rel_ready[slot_idx]) begin
          rel_slot_valid_q[slot_idx]       <= 1'b1;
          rel_slot_head_q[CW*slot_idx+:CW] <= rel_head[CW*slot_idx+:CW];
        end else if (rel_taken[slot_idx]) begin
          rel_slot_valid_q[slot_idx] <= 1'b0;
        end
        if (deq_valid[slot_idx] && deq_ready[slot_idx]) begin
          deq_slot_valid_q[slot_idx] <= 1'b1;
          deq_slot_class_q[ICN_CLASS_W*slot_idx+:ICN_CLASS_W] <=
              deq_class[ICN_CLASS_W*slot_idx+:ICN_CLASS_W];
        end else if (deq_taken[slot_idx]) begin
          deq_slot_valid_q[slot_idx] <= 1'b0;
        end
      end

      flush_pick_q       <= flush_next;
      flush_pick_valid_q <= |flush_port_any;
      flush_pick_queue_q <= {flush_next_port, flush_next_class};
      if (rel_load) rel_pick_q <= rel_next;

      if (deq_load) begin
        deq_pick_q   <= deq_next;
        deq_port_q   <= deq_next_port;
        deq_client_q <= deq_next_client;
        deq_class_q  <= deq_next_class;
      end
    end
  end

  always @(posedge clk) begin
    if (enq_take) begin
      enq_head_q   <= enq_head;
      enq_tail_q   <= enq_tail;
      enq_len_q    <= enq_len;
      enq_ncells_q <= enq_len_round[ICN_LEN_W-1:7];
      enq_refs_q   <= enq_in_refs;
    end
    if (free_valid && free_ready) begin
      free_head_q   <= free_head;
      free_tail_q   <= free_tail;
      free_ncells_q <= free_cells;
    end
  end

endmodule
