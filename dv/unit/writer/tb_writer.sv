// Ingress writer testbench with models of the buffer, allocator, link RAM and header pipeline

`timescale 1ns / 1ps

module tb_writer;

  localparam PORT = 14;
  localparam NUM_FRAMES = 1500;
  // the last frames come at the host port's fastest rate, 64 to 80 bytes with 48 cycles of
  // register writes between them, and their done may take up to 150 cycles after the post
  localparam HOST_RATE_FRAMES = 200;
  localparam HOST_GAP = 48;
  localparam HOST_DONE_DELAY = 150;
  localparam BUF_CELLS = 1536;
  localparam [4:0] RSN_OK = 5'd0;
  localparam [4:0] RSN_NO_BUFFER = 5'd11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // DUT ports
  logic        rx_valid = 1'b0;
  logic [ 7:0] rx_data = 8'd0;
  logic        rx_first = 1'b0;
  logic        rx_end = 1'b0;
  logic [ 4:0] rx_status = 5'd0;
  logic [14:0] rx_dir_mask = 15'd0;
  logic [ 2:0] rx_dir_class = 3'd0;
  wire         buf_req;
  wire  [14:0] buf_addr;
  wire  [63:0] buf_wdata;
  wire         buf_gnt;
  wire         alloc_req;
  wire         alloc_gnt;
  wire  [10:0] alloc_cell;
  wire         link_wr_req;
  wire  [10:0] link_wr_cell;
  wire  [10:0] link_wr_next;
  wire         link_wr_gnt;
  wire         post_valid;
  logic        post_ready = 1'b0;
  wire  [10:0] post_cell;
  wire  [14:0] post_dir_mask;
  wire  [ 2:0] post_dir_class;
  logic        done_valid = 1'b0;
  logic [10:0] done_cell = 11'd0;
  wire         ev_valid;
  logic        ev_ready = 1'b0;
  wire  [10:0] ev_head;
  wire  [10:0] ev_tail;
  wire  [10:0] ev_len;
  wire  [ 3:0] ev_cells;
  wire  [ 4:0] ev_status;
  wire  [47:0] ev_sa;

  icn_bqm_writer #(
      .PORT(PORT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_valid      (rx_valid),
      .rx_data       (rx_data),
      .rx_first      (rx_first),
      .rx_end        (rx_end),
      .rx_status     (rx_status),
      .rx_dir_mask   (rx_dir_mask),
      .rx_dir_class  (rx_dir_class),
      .buf_req       (buf_req),
      .buf_addr      (buf_addr),
      .buf_wdata     (buf_wdata),
      .buf_gnt       (buf_gnt),
      .alloc_req     (alloc_req),
      .alloc_gnt     (alloc_gnt),
      .alloc_cell    (alloc_cell),
      .link_wr_req   (link_wr_req),
      .link_wr_cell  (link_wr_cell),
      .link_wr_next  (link_wr_next),
      .link_wr_gnt   (link_wr_gnt),
      .post_valid    (post_valid),
      .post_ready    (post_ready),
      .post_cell     (post_cell),
      .post_dir_mask (post_dir_mask),
      .post_dir_class(post_dir_class),
      .done_valid    (done_valid),
      .done_cell     (done_cell),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev_head       (ev_head),
      .ev_tail       (ev_tail),
      .ev_len        (ev_len),
      .ev_cells      (ev_cells),
      .ev_status     (ev_status),
      .ev_sa         (ev_sa)
  );

  // Frame records
  typedef struct {
    int          len;
    byte         data[];
    logic [4:0]  mac_status;
    int          exp_cells;
    logic [4:0]  exp_status;
    logic [14:0] mask;
    logic [2:0]  cls;
    int          head;
    bit          posted;
    bit          done_sent;
  } frame_t;

  frame_t frames         [NUM_FRAMES];
  int     post_order     [         $];
  int     ev_order       [         $];
  int     ended;
  int     events_taken;
  int     posts_expected;
  int     posts_taken;
  int     errors;
  longint cycle;

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    errors++;
    $fatal(1, "%s", msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Buffer model
  logic [63:0] mem[int];
  int buf_wait, buf_delay, buf_max_delay;
  assign buf_gnt = buf_req && (buf_wait >= buf_delay);
  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wait <= 0;
    end else if (buf_req && buf_gnt) begin
      mem[buf_addr] = buf_wdata;
      buf_wait  <= 0;
      buf_delay <= $urandom_range(0, buf_max_delay);
    end else if (buf_req) begin
      buf_wait <= buf_wait + 1;
    end
  end

  // Allocator model: unlimited, or a budget of grants while dry
  int free_cells[$];
  bit owned[int];
  bit alloc_dry;
  int alloc_budget;
  int alloc_wait, alloc_delay;
  logic alloc_allow;
  logic [10:0] alloc_head;
  assign alloc_gnt  = alloc_req && alloc_allow && (alloc_wait >= alloc_delay);
  assign alloc_cell = alloc_head;

  // the queue is sampled into plain variables, which continuous assignments follow
  always @(negedge clk) begin
    alloc_allow <= (free_cells.size() > 0) && (!alloc_dry || alloc_budget > 0);
    alloc_head  <= (free_cells.size() > 0) ? free_cells[0][10:0] : 11'd0;
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_wait <= 0;
    end else if (alloc_gnt) begin
      if (owned.exists(free_cells[0]) || free_cells[0] != alloc_head)
        fail("allocator model out of step");
      owned[free_cells[0]] = 1'b1;
      void'(free_cells.pop_front());
      if (alloc_dry) alloc_budget--;
      alloc_wait  <= 0;
      alloc_delay <= $urandom_range(0, 3);
    end else if (alloc_req) begin
      alloc_wait <= alloc_wait + 1;
    end
  end

  // Link model
  int link[int];
  int link_wait, link_delay;
  assign link_wr_gnt = link_wr_req && (link_wait >= link_delay);
  always @(posedge clk) begin
    if (!rst_n) begin
      link_wait <= 0;
    end else if (link_wr_gnt) begin
      if (!owned.exists(link_wr_cell) || !owned.exists(link_wr_next))
        fail($sformatf(
             "link %0d -> %0d between cells the writer does not own (%0d %0d)",
             link_wr_cell,
             link_wr_next,
             owned.exists(
                 link_wr_cell
             ),
             owned.exists(
                 link_wr_next
             )
             ));
      link[link_wr_cell] = link_wr_next;
      link_wait  <= 0;
      link_delay <= $urandom_range(0, 6);
    end else if (link_wr_req) begin
      link_wait <= link_wait + 1;
    end
  end

  // Byte n of the frame as stored in its cell list
  function automatic bit stored_byte_ok(int head, int n, byte value);
    int cur = head;
    int addr;
    logic [63:0] word;
    for (int k = 0; k < n / 128; k++) begin
      if (!link.exists(cur)) return 0;
      cur = link[cur];
    end
    addr = cur * 16 + (n % 128) / 8;
    if (!mem.exists(addr)) return 0;
    word = mem[addr];
    return word[8*(n%8)+:8] == value;
  endfunction

  // Header pipeline model
  typedef struct {
    int     fid;
    longint due;
  } done_t;
  done_t  done_q         [$];
  longint last_due;
  int     done_max_delay;

  always @(posedge clk) begin
    if (rst_n && post_valid && post_ready) begin
      int fid;
      int upto;
      if (post_order.size() == 0) fail("post without a frame that has a cell");
      fid = post_order.pop_front();
      frames[fid].head = post_cell;
      frames[fid].posted = 1;
      posts_taken++;
      if (!owned.exists(post_cell)) fail("posted head is not a granted cell");
      if (post_dir_mask != frames[fid].mask || post_dir_class != frames[fid].cls)
        fail($sformatf("frame %0d: directed mask or class wrong", fid));
      upto = (frames[fid].len < 64) ? frames[fid].len : 64;
      for (int n = 0; n < upto; n++) begin
        if (!stored_byte_ok(post_cell, n, frames[fid].data[n]))
          fail($sformatf("frame %0d: byte %0d not in the buffer at post", fid, n));
      end
      begin
        done_t d;
        d.fid = fid;
        d.due = cycle + $urandom_range(1, done_max_delay);
        if (d.due <= last_due) d.due = last_due + 1;
        last_due = d.due;
        done_q.push_back(d);
      end
    end
  end

  // A held frame's done waits for its end strobe and then lands in the writer's end cycle
  int hold_done_fid = -1;

  always @(negedge clk) begin
    done_valid <= 1'b0;
    if (done_q.size() > 0 && done_q[0].due <= cycle && (done_q[0].fid != hold_done_fid || rx_end))
    begin
      done_valid <= 1'b1;
      done_cell  <= frames[done_q[0].fid].head[10:0];
      frames[done_q[0].fid].done_sent = 1;
      void'(done_q.pop_front());
    end
    post_ready <= ($urandom_range(0, 3) != 0);
    ev_ready   <= ($urandom_range(0, 2) != 0);
  end

  // Frame-end consumer: checks the event and frees the cells
  always @(posedge clk) begin
    if (rst_n && ev_valid && ev_ready) begin
      int fid;
      int cur;
      int stored;
      bit seen[int];
      logic [47:0] sa;
      if (ev_order.size() == 0) fail("event without a frame");
      fid = ev_order.pop_front();
      events_taken++;
      seen.delete();
      if (ev_len != frames[fid].len[10:0])
        fail($sformatf("frame %0d: length %0d, expected %0d", fid, ev_len, frames[fid].len));
      if (ev_cells != frames[fid].exp_cells[3:0])
        fail($sformatf("frame %0d: %0d cells, expected %0d", fid, ev_cells, frames[fid].exp_cells));
      if (ev_status != frames[fid].exp_status)
        fail($sformatf("frame %0d: status %0d, expected %0d", fid, ev_status, frames[fid].exp_status
             ));
      if (frames[fid].len >= 12) begin
        for (int n = 6; n < 12; n++) sa = {sa[39:0], frames[fid].data[n]};
        if (ev_sa != sa) fail($sformatf("frame %0d: SA %h, expected %h", fid, ev_sa, sa));
      end
      if (ev_cells != 0) begin
        if (frames[fid].len >= 64 || frames[fid].exp_status == RSN_OK) begin
          if (!frames[fid].posted || ev_head != frames[fid].head[10:0])
            fail($sformatf("frame %0d: event head does not match the post", fid));
          if (!frames[fid].done_sent) fail($sformatf("frame %0d: event before done", fid));
        end else if (frames[fid].posted) begin
          fail($sformatf("frame %0d: short failed frame was posted", fid));
        end
        cur = ev_head;
        for (int k = 0; k < ev_cells; k++) begin
          if (seen.exists(cur) || !owned.exists(cur))
            fail($sformatf("frame %0d: bad cell chain", fid));
          seen[cur] = 1;
          if (k < ev_cells - 1) cur = link[cur];
        end
        if (cur != ev_tail) fail($sformatf("frame %0d: tail is not the chain end", fid));
        stored = (frames[fid].len < ev_cells * 128) ? frames[fid].len : ev_cells * 128;
        for (int n = 0; n < stored; n++) begin
          if (!stored_byte_ok(ev_head, n, frames[fid].data[n]))
            fail($sformatf("frame %0d: byte %0d not in the buffer at the event", fid, n));
        end
        // scribble over the freed cells to catch late writes and stale reads
        foreach (seen[c]) begin
          for (int w = 0; w < 16; w++) mem[c*16+w] = {$urandom, $urandom};
          link.delete(c);
          owned.delete(c);
          free_cells.push_back(c);
        end
      end else if (frames[fid].posted) begin
        fail($sformatf("frame %0d: frame without cells was posted", fid));
      end
    end
  end

  // Watchdog: some event must come while frames are outstanding
  longint last_progress;
  always @(posedge clk) begin
    if (ev_valid && ev_ready) last_progress <= cycle;
    else if (ended == events_taken) last_progress <= cycle;
    else if (cycle - last_progress > 20000) fail("no event for 20000 cycles");
  end

  // Expected cells from the allocator budget, mirroring the writer's spare
  function automatic void plan_cells(int fid, ref bit have, ref int budget, input bit dry);
    int need = (frames[fid].len + 127) / 128;
    int cells = 0;
    for (int k = 0; k < need; k++) begin
      if (!have) break;
      cells++;
      have = 0;
      if (!dry || budget > 0) begin
        if (dry) budget--;
        have = 1;
      end
    end
    frames[fid].exp_cells = cells;
    if (frames[fid].mac_status != RSN_OK) frames[fid].exp_status = frames[fid].mac_status;
    else if (cells < need) frames[fid].exp_status = RSN_NO_BUFFER;
    else frames[fid].exp_status = RSN_OK;
  endfunction

  function automatic int pick_len();
    int edges[16] = '{1, 7, 8, 9, 63, 64, 65, 127, 128, 129, 255, 256, 257, 1518, 1522, 1536};
    int r;
    r = $urandom_range(0, 9);
    if (r < 3) return edges[$urandom_range(0, 15)];
    if (r < 6) return $urandom_range(60, 200);
    return $urandom_range(1, 1600);
  endfunction

  // Receive stream with gaps between bytes
  task automatic send_frame(int fid, int pace);
    for (int n = 0; n < frames[fid].len; n++) begin
      @(negedge clk);
      rx_valid     <= 1'b1;
      rx_first     <= (n == 0);
      rx_data      <= frames[fid].data[n];
      rx_dir_mask  <= (n == 0) ? frames[fid].mask : 15'($urandom);
      rx_dir_class <= (n == 0) ? frames[fid].cls : 3'($urandom);
      @(negedge clk);
      rx_valid <= 1'b0;
      rx_first <= 1'b0;
      // pace 1: random gaps, 2: trunk rate
      if (pace == 1) repeat ($urandom_range(0, 3)) @(negedge clk);
      if (pace == 2) repeat ((n % 5 == 0) ? 3 : 2) @(negedge clk);
    end
  endtask

  // Byte-per-cycle sender, kept separate so the stream has no holes
  task automatic send_frame_fast(int fid);
    for (int n = 0; n < frames[fid].len; n++) begin
      @(negedge clk);
      rx_valid     <= 1'b1;
      rx_first     <= (n == 0);
      rx_data      <= frames[fid].data[n];
      rx_dir_mask  <= (n == 0) ? frames[fid].mask : 15'($urandom);
      rx_dir_class <= (n == 0) ? frames[fid].cls : 3'($urandom);
    end
    @(negedge clk);
    rx_valid <= 1'b0;
    rx_first <= 1'b0;
  endtask

  // Races and capacity the frame mix must reach
  int done_at_end;
  int done_after_end;
  int two_events;
  int aborted_posted;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.wr_frame_end && dut.wr_done_hit) done_at_end++;
      if (done_valid && !dut.wr_active_q && dut.wr_slot_valid_q[0] && dut.wr_slot_valid_q[1])
        done_after_end++;
      if (dut.wr_slot_valid_q[0] && dut.wr_slot_valid_q[1]) two_events++;
      if (dut.wr_frame_end && dut.wr_posted_q && (dut.wr_end_status != RSN_OK)) aborted_posted++;
    end
  end

  int dry_frames;
  int nobuf_mid;
  int nocell;
  int done_early;

  initial begin
    bit have;
    int budget;
    errors = 0;
    for (int c = 0; c < BUF_CELLS; c++) free_cells.push_back(c);
    free_cells.shuffle();
    alloc_dry = 0;
    alloc_budget = 0;
    buf_max_delay = 4;
    done_max_delay = 40;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int fid = 0; fid < NUM_FRAMES; fid++) begin
      int pace;
      bit dry;
      bit host_rate;
      host_rate = (fid >= NUM_FRAMES - HOST_RATE_FRAMES);
      pace = host_rate ? 0 : $urandom_range(0, 2);
      dry = !host_rate && ($urandom_range(0, 9) == 0);

      frames[fid].len = host_rate ? $urandom_range(64, 80) : pick_len();
      frames[fid].data = new[frames[fid].len];
      foreach (frames[fid].data[n]) frames[fid].data[n] = byte'($urandom);
      frames[fid].mac_status = ($urandom_range(0, 7) == 0) ? 5'($urandom_range(1, 8)) : RSN_OK;
      frames[fid].mask = 15'($urandom);
      frames[fid].cls = 3'($urandom);
      frames[fid].head = -1;
      if (host_rate) done_max_delay = HOST_DONE_DELAY;
      else done_max_delay = ($urandom_range(0, 3) == 0) ? 400 : 40;

      // grant delays of the previous pace must not spill into this frame
      while (buf_req) @(negedge clk);
      buf_delay = 0;
      buf_max_delay = (pace == 2) ? 24 : 6;

      // Outside the host-rate run, at most one older frame may wait for its event or post when
      // this one starts. The host-rate run leans on the two slots alone.
      while (!host_rate && ((ended - events_taken) > 1 || (posts_expected - posts_taken) > 1))
      @(negedge clk);

      // a normal frame starts with the spare in hand
      if (!alloc_dry) begin
        while (alloc_req) @(negedge clk);
        have = 1;
      end else begin
        // let a budgeted grant for the previous frame land first
        repeat (10) @(negedge clk);
      end

      if (dry && !alloc_dry) begin
        alloc_budget = $urandom_range(0, 2);
        budget = alloc_budget;
        alloc_dry = 1;
        dry_frames = 2;
      end
      plan_cells(fid, have, budget, alloc_dry);
      if (frames[fid].exp_cells == 0) nocell++;
      else if (frames[fid].exp_cells < (frames[fid].len + 127) / 128) nobuf_mid++;

      ev_order.push_back(fid);
      // a short frame that already failed is not posted
      if (frames[fid].exp_cells > 0 && (frames[fid].len >= 64 || frames[fid].exp_status == RSN_OK)) begin
        post_order.push_back(fid);
        posts_expected++;
      end

      if (frames[fid].len >= 100 && $urandom_range(0, 3) == 0) hold_done_fid = fid;
      if (pace == 0) send_frame_fast(fid);
      else send_frame(fid, pace);
      repeat ($urandom_range(0, 2)) @(negedge clk);
      rx_end    <= 1'b1;
      rx_status <= frames[fid].mac_status;
      @(negedge clk);
      rx_end <= 1'b0;
      hold_done_fid = -1;
      ended++;
      if (frames[fid].done_sent) done_early++;
      if (host_rate) repeat (HOST_GAP) @(negedge clk);
      else repeat ($urandom_range(0, 8)) @(negedge clk);

      if (alloc_dry) begin
        dry_frames--;
        if (dry_frames == 0) begin
          // leave dry only once the budget is spent, so the model stays exact
          alloc_dry = 0;
        end
      end
    end

    // drain
    fork
      begin
        while (events_taken < NUM_FRAMES) @(negedge clk);
      end
      begin
        repeat (200000) @(negedge clk);
        fail("events did not drain");
      end
    join_any
    disable fork;
    repeat (20) @(negedge clk);
    if (alloc_req == 1'b1) fail("writer holds no spare at the end");
    if (owned.size() != 1)
      fail($sformatf("%0d cells owned at the end, expected the spare", owned.size()));
    $display("frames %0d, without cells %0d, no buffer in mid-frame %0d, done before the end %0d",
             NUM_FRAMES, nocell, nobuf_mid, done_early);
    $display(
        "done in the end cycle %0d, done with both slots held %0d, cycles with two events %0d, aborted after the post %0d",
        done_at_end, done_after_end, two_events, aborted_posted);
    if (nocell < 5 || nobuf_mid < 5) fail("too few no-buffer cases");
    if (done_early < 5) fail("too few frames with the done ahead of the end");
    if (done_at_end < 20 || done_after_end < 5 || aborted_posted < 20)
      fail("too few dones in the end cycle, behind two held events or after an abort");
    $display("TEST PASSED");
    $finish;
  end

endmodule
