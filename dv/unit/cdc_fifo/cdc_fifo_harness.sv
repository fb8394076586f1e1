// One icn_cdc_fifo under random traffic, resets and flushes, with its own clocks

`timescale 1ps / 1ps

module cdc_fifo_harness #(
    parameter int          PTR_W      = 3,
    parameter int          WR_HALF_PS = 1250,
    parameter int          RD_HALF_PS = 1250,
    parameter int unsigned SEED       = 1,
    parameter int          EVENTS     = 24,
    parameter int          PULSES     = 0
) (
    output bit done,
    output int errors,
    output int transfers
);

  localparam int WIDTH = 16;
  localparam int DEPTH = 1 << PTR_W;
  localparam int SLOW_PS = 2 * ((WR_HALF_PS > RD_HALF_PS) ? WR_HALF_PS : RD_HALF_PS);

  // DUT
  bit wr_clk;
  bit rd_clk;
  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_flush;
  logic rd_flush;
  logic wr_en;
  logic rd_en;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] rd_data;
  logic wr_full;
  logic rd_empty;
  logic [PTR_W:0] wr_level;
  logic [PTR_W:0] rd_level;
  logic wr_in_reset;
  logic rd_in_reset;
  logic [PTR_W:0] wr_ptr;
  logic wr_vis_valid;
  logic [PTR_W:0] wr_vis_ptr;
  logic [PTR_W:0] rd_ptr;
  logic rd_vis_valid;
  logic [PTR_W:0] rd_vis_ptr;

  icn_cdc_fifo #(
      .WIDTH(WIDTH),
      .PTR_W(PTR_W)
  ) u_dut (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .wr_flush   (wr_flush),
      .wr_en      (wr_en),
      .wr_data    (wr_data),
      .wr_full    (wr_full),
      .wr_level   (wr_level),
      .wr_in_reset(wr_in_reset),
      .wr_ptr(wr_ptr),
      .wr_vis_valid(wr_vis_valid),
      .wr_vis_ptr(wr_vis_ptr),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .rd_flush   (rd_flush),
      .rd_en      (rd_en),
      .rd_data    (rd_data),
      .rd_empty   (rd_empty),
      .rd_level   (rd_level),
      .rd_in_reset(rd_in_reset),
      .rd_ptr(rd_ptr),
      .rd_vis_valid(rd_vis_valid),
      .rd_vis_ptr(rd_vis_ptr)
  );

  // Random numbers, xorshift so every harness has its own stream; +cdc_seed=N moves every stream
  int unsigned rng_state = SEED * 32'h9E3779B9 + 32'h1234567;

  initial begin
    int unsigned seed_offset;
    if ($value$plusargs("cdc_seed=%d", seed_offset)) begin
      rng_state = (SEED + seed_offset * 101) * 32'h9E3779B9 + 32'h1234567;
      if (rng_state == 0) rng_state = 1;
    end
  end

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state % range;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("[%0t] %m: %s", $time, msg);
  endtask

  // Clocks with a random phase
  int rd_phase_ps;
  initial begin
    rd_phase_ps = 1 + int'(rnd(2 * RD_HALF_PS));
    forever #(WR_HALF_PS) wr_clk = ~wr_clk;
  end
  initial begin
    #(rd_phase_ps);
    forever #(RD_HALF_PS) rd_clk = ~rd_clk;
  end

  // Traffic
  int push_pct = 50;
  int pop_pct = 50;
  bit traffic_on = 1'b1;
  bit draining = 1'b0;
  logic [WIDTH-1:0] next_data = '0;

  always @(negedge wr_clk) begin
    wr_en   <= traffic_on && (int'(rnd(100)) < push_pct);
    wr_data <= next_data;
  end

  always @(negedge rd_clk) rd_en <= draining || (int'(rnd(100)) < pop_pct);

  // Scoreboard
  logic [WIDTH-1:0] model_q[$];
  bit wr_in_reset_prev = 1'b1;
  bit rd_seen_in_episode;
  int first_cycle_pushes;
  int episodes;
  bit checks_on = 1'b0;
  bit wr_started = 1'b0;
  bit rd_started = 1'b0;

  always @(posedge wr_clk) begin
    // Every entry still queued when the write half leaves reset was discarded by the episode.
    if (wr_in_reset_prev && !wr_in_reset) model_q.delete();

    if (wr_started) begin
      if (!wr_in_reset && !rd_in_reset && int'(wr_level) < model_q.size())
        fail($sformatf("wr_level %0d below occupancy %0d", wr_level, model_q.size()));
      if (int'(wr_level) > DEPTH) fail("wr_level above depth");
      if (!wr_in_reset && wr_full != (int'(wr_level) == DEPTH))
        fail("wr_full disagrees with wr_level");
    end

    if (wr_en && !wr_full) begin
      if (wr_in_reset) fail("push accepted while the write half is in reset");
      if (wr_in_reset_prev) first_cycle_pushes++;
      model_q.push_back(wr_data);
      next_data <= wr_data + 1'b1;
      transfers++;
    end

    if (wr_in_reset) wr_started <= 1'b1;

    wr_in_reset_prev <= wr_in_reset;
  end

  always @(posedge rd_clk) begin
    if (rd_started && !rd_in_reset && int'(rd_level) > model_q.size())
      fail($sformatf("rd_level %0d above occupancy %0d", rd_level, model_q.size()));
    if (rd_in_reset) rd_started <= 1'b1;

    // the read half's random power-up state counts only once it has been in reset
    if (rd_started && rd_en && !rd_empty) begin
      if (rd_in_reset) fail("pop while the read half is in reset");
      if (model_q.size() == 0) fail($sformatf("popped %h with nothing expected", rd_data));
      else begin
        logic [WIDTH-1:0] expected;
        expected = model_q.pop_front();
        if (rd_data !== expected) fail($sformatf("popped %h, expected %h", rd_data, expected));
      end
    end
  end

  // Pointer visibility. Distances are taken modulo twice the depth, like the pointers.
  localparam int PTR_SPAN = 2 * DEPTH;

  function automatic int ptr_dist(logic [PTR_W:0] ahead, logic [PTR_W:0] behind);
    return (int'(ahead) - int'(behind) + PTR_SPAN) % PTR_SPAN;
  endfunction

  int wr_pushes_in_episode;
  bit rd_popped_prev = 1'b0;
  logic [PTR_W:0] rd_popped_ptr;
  logic [PTR_W:0] rd_vis_prev;
  logic [PTR_W:0] wr_vis_prev;
  bit rd_ran_prev = 1'b0;
  bit wr_ran_prev = 1'b0;
  int vis_entries;
  int vis_pops;

  always @(posedge rd_clk) begin
    if (rd_started && !rd_in_reset) begin
      // a popped entry is shown by the next cycle
      if (rd_popped_prev && (ptr_dist(rd_vis_ptr, rd_popped_ptr) < 1 ||
                             ptr_dist(rd_vis_ptr, rd_popped_ptr) > DEPTH))
        fail($sformatf("entry %0d popped but rd_vis_ptr is %0d", rd_popped_ptr, rd_vis_ptr));
      if (rd_vis_valid) begin
        if (ptr_dist(rd_vis_ptr, rd_vis_prev) < 1 || ptr_dist(rd_vis_ptr, rd_vis_prev) > DEPTH)
          fail($sformatf("rd_vis_valid with rd_vis_ptr %0d after %0d", rd_vis_ptr, rd_vis_prev));
        vis_entries++;
      end else if (rd_vis_ptr != rd_vis_prev && rd_ran_prev) begin
        fail("rd_vis_ptr moved without rd_vis_valid");
      end
    end
    rd_popped_prev <= rd_started && rd_en && !rd_empty;
    rd_popped_ptr  <= rd_ptr;
    rd_vis_prev    <= rd_vis_ptr;
    rd_ran_prev    <= !rd_in_reset;
  end

  // every entry shown was pushed and not yet popped, checked between edges
  always @(negedge rd_clk) begin
    if (rd_started && !rd_in_reset && ptr_dist(rd_vis_ptr, rd_ptr) > model_q.size())
      fail($sformatf("rd_vis_ptr %0d shows %0d entries beyond rd_ptr %0d, %0d queued",
                     rd_vis_ptr, ptr_dist(rd_vis_ptr, rd_ptr), rd_ptr, model_q.size()));
  end

  always @(posedge wr_clk) begin
    if (wr_in_reset) begin
      wr_pushes_in_episode <= 0;
    end else if (wr_started) begin
      if (int'(wr_ptr) != wr_pushes_in_episode % PTR_SPAN)
        fail($sformatf("wr_ptr %0d after %0d pushes", wr_ptr, wr_pushes_in_episode));
      // pops are never shown before they happen, nor beyond the last push
      if (!rd_in_reset && ptr_dist(rd_ptr, wr_vis_ptr) > DEPTH)
        fail($sformatf("wr_vis_ptr %0d ahead of rd_ptr %0d", wr_vis_ptr, rd_ptr));
      if (ptr_dist(wr_ptr, wr_vis_ptr) > DEPTH)
        fail($sformatf("wr_vis_ptr %0d ahead of wr_ptr %0d", wr_vis_ptr, wr_ptr));
      if (wr_vis_valid) begin
        if (ptr_dist(wr_vis_ptr, wr_vis_prev) < 1 || ptr_dist(wr_vis_ptr, wr_vis_prev) > DEPTH)
          fail($sformatf("wr_vis_valid with wr_vis_ptr %0d after %0d", wr_vis_ptr, wr_vis_prev));
        vis_pops++;
      end else if (wr_vis_ptr != wr_vis_prev && wr_ran_prev) begin
        fail("wr_vis_ptr moved without wr_vis_valid");
      end
      if (wr_en && !wr_full) wr_pushes_in_episode <= wr_pushes_in_episode + 1;
    end
    wr_vis_prev <= wr_vis_ptr;
    wr_ran_prev <= !wr_in_reset;
  end

  // Episode order: the read half takes part in every episode and leaves before the write half
  always @(negedge rd_in_reset) begin
    if (checks_on && !wr_in_reset) fail("read half left reset before the write half");
  end

  always @(posedge wr_clk) begin
    if (!wr_in_reset_prev && wr_in_reset) rd_seen_in_episode <= rd_in_reset;
    else if (wr_in_reset && rd_in_reset) rd_seen_in_episode <= 1'b1;

    if (wr_started && wr_in_reset_prev && !wr_in_reset) begin
      episodes++;
      if (!rd_seen_in_episode) fail("write half left reset without the read half taking part");
    end
  end

  always @(posedge rd_clk) if (wr_in_reset && rd_in_reset) rd_seen_in_episode <= 1'b1;

  int wr_reset_rises;
  int rd_reset_rises;

  always @(posedge wr_in_reset) wr_reset_rises++;
  always @(posedge rd_in_reset) rd_reset_rises++;

  // Reset and flush events. A raw reset is as short as a glitch, shorter than either clock
  // period, or many slow cycles long.
  int short_resets;

  task automatic raw_reset(bit write_side);
    int hold_ps;
    int own_ps;
    int other_ps;
    int length_kind;
    own_ps = 2 * (write_side ? WR_HALF_PS : RD_HALF_PS);
    other_ps = 2 * (write_side ? RD_HALF_PS : WR_HALF_PS);
    length_kind = int'(rnd(4));
    case (length_kind)
      0: hold_ps = 1 + int'(rnd(own_ps));
      1: hold_ps = 1 + int'(rnd(other_ps));
      2: hold_ps = 1 + int'(rnd(4 * other_ps));
      default: hold_ps = (4 + int'(rnd(12))) * SLOW_PS + int'(rnd(SLOW_PS));
    endcase
    if (hold_ps < 4 * other_ps) short_resets++;
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    #(hold_ps);
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
  endtask

  task automatic flush(bit write_side);
    int cycles;
    cycles = 1 + int'(rnd(4));
    if (write_side) begin
      @(negedge wr_clk) wr_flush <= 1'b1;
      repeat (cycles) @(negedge wr_clk);
      wr_flush <= 1'b0;
    end else begin
      @(negedge rd_clk) rd_flush <= 1'b1;
      repeat (cycles) @(negedge rd_clk);
      rd_flush <= 1'b0;
    end
  endtask

  task automatic glitch(bit write_side, int max_ps);
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    #(1 + int'(rnd(max_ps)));
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
    short_resets++;
  endtask

  // A reset shorter than a write clock period that hits the read half just after it joined an
  // episode, while the write half may still be waiting for its acknowledge.
  task automatic read_glitch_in_episode();
    fork
      flush(1'b1);
      begin
        for (int guard = 0; guard < 400 && !rd_in_reset; guard++) @(posedge rd_clk);
        #(int'(rnd(10 * RD_HALF_PS)));
        glitch(1'b0, 2 * WR_HALF_PS);
      end
    join
  endtask

  // A short write reset just after the read half left reset, while the write half's release
  // may still be on its way to the read half.
  task automatic write_glitch_after_release();
    fork
      flush(1'b0);
      begin
        for (int guard = 0; guard < 400 && !rd_in_reset; guard++) @(posedge rd_clk);
        for (int guard = 0; guard < 400 && rd_in_reset; guard++) @(posedge rd_clk);
        #(int'(rnd(6 * WR_HALF_PS)));
        glitch(1'b1, 2 * WR_HALF_PS);
      end
    join
  endtask

  // A read reset shorter than a read cycle, between two read edges, after the read half has
  // acknowledged and while the write half still asserts. We start it a few read edges after the
  // acknowledge, so it can find the acknowledge still on its way to the write half.
  int ack_pulses;

  task automatic read_pulse_in_ack_wait(int edges, int offset_ps);
    fork
      flush(1'b1);
      begin
        for (int guard = 0; guard < 400 && !(u_dut.rd_state_q == 2'b11 && u_dut.wr_assert_q);
             guard++)
          @(posedge rd_clk);
        repeat (edges) @(posedge rd_clk);
        if (u_dut.rd_state_q == 2'b11 && u_dut.wr_assert_q) begin
          #(offset_ps);
          rd_rst_n = 1'b0;
          #(RD_HALF_PS - offset_ps / 2);
          rd_rst_n = 1'b1;
          ack_pulses++;
          short_resets++;
        end
      end
    join
  endtask

  task automatic one_cause(int kind);
    case (kind)
      0: raw_reset(1'b1);
      1: raw_reset(1'b0);
      2: flush(1'b1);
      3: flush(1'b0);
      4: read_glitch_in_episode();
      default: write_glitch_after_release();
    endcase
  endtask

  task automatic wait_settled();
    int waited;
    waited = 0;
    while ((wr_in_reset || rd_in_reset) && waited < 40) begin
      #(SLOW_PS);
      waited++;
    end
    if (wr_in_reset || rd_in_reset)
      fail("halves still in reset 40 slow cycles after the last cause");
  endtask

  task automatic pick_traffic();
    int mode;
    mode = int'(rnd(4));
    push_pct = (mode == 0) ? 100 : 10 + int'(rnd(90));
    pop_pct = (mode == 1) ? 100 : 10 + int'(rnd(90));
  endtask

  // Both resets fall after time zero, so the asynchronous resets see an edge.
  initial begin
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    wr_flush = 1'b0;
    rd_flush = 1'b0;
    #1;
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    #1;
    checks_on = 1'b1;
    #(3 * SLOW_PS + int'(rnd(SLOW_PS)));
    wr_rst_n = 1'b1;
    #(int'(rnd(2 * SLOW_PS)));
    rd_rst_n = 1'b1;
    wait_settled();

    // short read resets in the write half's wait for the acknowledge, over the read cycle
    for (int p = 0; p < PULSES; p++) begin
      pick_traffic();
      #((10 + int'(rnd(20))) * SLOW_PS + int'(rnd(SLOW_PS)));
      read_pulse_in_ack_wait(p % 4, 1 + (p / 4) * (RD_HALF_PS / 4) % RD_HALF_PS);
      wait_settled();
    end
    if (PULSES > 0 && ack_pulses == 0) fail("no read reset landed in the acknowledge wait");

    for (int e = 0; e < EVENTS; e++) begin
      int wr_rises_before;
      int rd_rises_before;
      pick_traffic();
      #((10 + int'(rnd(60))) * SLOW_PS + int'(rnd(SLOW_PS)));
      // every fourth event overlaps a second cause with the first
      if (e % 4 == 3) begin
        int first_kind;
        int second_kind;
        int offset_ps;
        first_kind = int'(rnd(6));
        second_kind = int'(rnd(6));
        offset_ps = int'(rnd(4 * SLOW_PS));
        wr_rises_before = wr_reset_rises;
        rd_rises_before = rd_reset_rises;
        fork
          one_cause(first_kind);
          begin
            #(offset_ps);
            one_cause(second_kind);
          end
        join
      end else begin
        wr_rises_before = wr_reset_rises;
        rd_rises_before = rd_reset_rises;
        one_cause(int'(rnd(6)));
      end
      wait_settled();
      if (wr_reset_rises == wr_rises_before || rd_reset_rises == rd_rises_before)
        fail("a reset or flush did not take both halves through reset");
    end

    // quiet traffic, then drain
    pick_traffic();
    #(40 * SLOW_PS);
    traffic_on = 1'b0;
    #(4 * SLOW_PS);
    draining = 1'b1;
    #((DEPTH + 8) * SLOW_PS);
    if (model_q.size() != 0) fail($sformatf("%0d entries never arrived", model_q.size()));
    if (!rd_empty) fail("FIFO not empty after draining");
    if (first_cycle_pushes == 0) fail("no push on the first cycle after a reset");
    if (episodes < EVENTS)
      fail($sformatf("only %0d reset episodes for %0d causes", episodes, EVENTS));
    if (short_resets == 0) fail("no reset shorter than four cycles of the other clock");
    if (vis_entries == 0 || vis_pops == 0) fail("no visibility report seen");
    $display(
        "%m: %0d transfers, %0d episodes, %0d short resets, %0d in the acknowledge wait, %0d first-cycle pushes, %0d entry and %0d pop reports, %0d errors",
        transfers, episodes, short_resets, ack_pulses, first_cycle_pushes, vis_entries, vis_pops,
        errors);
    done = 1'b1;
  end

endmodule
