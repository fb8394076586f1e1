// One egress reader with models of its queues, frame info, link RAM, buffer and MAC.
// MAC_MODE 0 stalls at random, MAC_MODE 1 takes a byte every 3.2 cycles like a trunk and flags
// an underrun or a late frame start, and MAC_MODE 2 is a preemptable path whose frames stop for
// hundreds of cycles in mid-frame while express frames go out. The MAC model has no FIFO of its own, so it is stricter
// than the trunk port by the few bytes its line FIFO holds.

`timescale 1ns / 1ps

module reader_harness #(
    parameter PORT       = 3,
    parameter MAC_MODE   = 0,
    parameter NUM_FRAMES = 300,
    parameter BUF_DELAY  = 8,
    parameter SEED       = 1,
    parameter FLUSH      = 1,
    parameter OUTAGE     = 0,
    parameter RTAG       = 0
) (
    input  wire clk,
    input  wire rst_n,
    output reg  finished
);

  localparam BUF_CELLS = 1536;
  localparam HOST = 14;

  // DUT ports
  logic        sel_valid;
  wire         sel_ready;
  logic [ 2:0] sel_class;
  wire         deq_valid;
  wire  [ 2:0] deq_class;
  wire         deq_ready;
  logic        deq_rvalid;
  logic        deq_empty;
  logic [10:0] deq_head;
  wire         fi_req;
  wire  [10:0] fi_cell;
  wire         fi_gnt;
  logic        fi_rvalid;
  logic [61:0] fi_hdr;
  logic [10:0] fi_len;
  logic [16:0] fi_gen;
  wire         buf_req;
  wire  [14:0] buf_addr;
  wire         buf_gnt;
  logic        buf_rvalid;
  logic [63:0] buf_rdata;
  wire         link_req;
  wire  [10:0] link_cell;
  wire         link_gnt;
  logic        link_rvalid;
  logic [10:0] link_next;
  wire         rel_valid;
  wire         rel_ready;
  wire  [10:0] rel_head;
  wire         tx_valid;
  logic        tx_ready;
  wire  [ 7:0] tx_data;
  wire         tx_first;
  wire         tx_last;
  wire         tx_fcs_gen;
  wire  [ 3:0] tx_inport;
  wire  [10:0] tx_len;
  wire         busy;

  icn_bqm_reader #(
      .PORT(PORT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .sel_valid  (sel_valid),
      .sel_ready  (sel_ready),
      .sel_class  (sel_class),
      .deq_valid  (deq_valid),
      .deq_class  (deq_class),
      .deq_ready  (deq_ready),
      .deq_rvalid (deq_rvalid),
      .deq_empty  (deq_empty),
      .deq_head   (deq_head),
      .fi_req     (fi_req),
      .fi_cell    (fi_cell),
      .fi_gnt     (fi_gnt),
      .fi_rvalid  (fi_rvalid),
      .fi_hdr     ({25'd0, fi_hdr}),
      .fi_len     (fi_len),
      .fi_gen     (fi_gen),
      .buf_req    (buf_req),
      .buf_addr   (buf_addr),
      .buf_gnt    (buf_gnt),
      .buf_rvalid (buf_rvalid),
      .buf_rdata  (buf_rdata),
      .link_req   (link_req),
      .link_cell  (link_cell),
      .link_gnt   (link_gnt),
      .link_rvalid(link_rvalid),
      .link_next  (link_next),
      .rel_valid  (rel_valid),
      .rel_ready  (rel_ready),
      .rel_head   (rel_head),
      .tx_valid   (tx_valid),
      .tx_ready   (tx_ready),
      .tx_data    (tx_data),
      .tx_first   (tx_first),
      .tx_last    (tx_last),
      .tx_fcs_gen (tx_fcs_gen),
      .tx_inport  (tx_inport),
      .tx_len     (tx_len),
      .cfg_rtag_insert(RTAG != 0),
      .cfg_rtag_remove(1'b0),
      .busy       (busy)
  );

  // Frames
  typedef struct {
    int          len;
    byte         data[];
    logic [61:0] hdr;
    logic [16:0] gen;
    bit          rtag_short;
    bit          rtag_long;
    int          cells[];
    byte         exp[];
    bit          exp_fcs_gen;
    int          reads;
    int          returned;
  } frame_t;

  frame_t        frames      [NUM_FRAMES];
  int            queue       [         8] [$];
  int            tx_order    [         $];
  int            read_order  [         $];
  int            rel_order   [         $];
  int            free_cells  [         $];
  logic   [63:0] mem         [int];
  int            link        [int];
  int            head_of     [int];
  int            enqueued;
  int            sent;
  int            flushed;
  int            edit_count  [         5];
  int            rtag_short;
  int            rtag_long;
  longint        cyc;
  int            underruns;
  int            late_starts;
  int            worst_gap;

  task automatic fail(input string msg);
    $display("TEST FAILED: reader port %0d: %s (cycle %0d)", PORT, msg, cyc);
    $fatal(1, "%s", msg);
  endtask

  always @(posedge clk) cyc <= cyc + 1;

  // Expected bytes on the wire, built from the egress editing rules
  function automatic void expect_frame(int fid);
    byte   d[] = frames[fid].data;
    int    len = frames[fid].len;
    logic [61:0] h = frames[fid].hdr;
    bit    is_tagged = h[49];
    bit    untag = h[15+PORT];
    bit    keep = (PORT == HOST) || h[57] || (h[61:58] == 4'd14);
    byte   q[$];
    int    kind;
    if (keep) begin
      kind = 0;
    end else if (is_tagged && untag) begin
      kind = 2;
    end else if (!is_tagged && !untag) begin
      kind = 1;
    end else if (is_tagged && {d[14][3:0], d[15]} == 12'd0) begin
      kind = 3;
    end else begin
      kind = 4;
    end
    edit_count[kind]++;
    case (kind)
      1: begin
        for (int n = 0; n < 12; n++) q.push_back(d[n]);
        q.push_back(8'h81);
        q.push_back(8'h00);
        q.push_back({h[47:45], h[48], h[44:41]});
        q.push_back(h[40:33]);
        for (int n = 12; n < len - 4; n++) q.push_back(d[n]);
      end
      2: begin
        for (int n = 0; n < len - 4; n++) if (n < 12 || n > 15) q.push_back(d[n]);
      end
      3: begin
        for (int n = 0; n < len - 4; n++) begin
          if (n == 14) q.push_back({d[14][7:4], h[44:41]});
          else if (n == 15) q.push_back(h[40:33]);
          else q.push_back(d[n]);
        end
      end
      default: begin
        for (int n = 0; n < len; n++) q.push_back(d[n]);
      end
    endcase
    frames[fid].exp_fcs_gen = (kind == 1) || (kind == 2) || (kind == 3);

    // R-TAG of a numbered frame, after the VLAN tag of a frame that leaves tagged
    if (!keep && frames[fid].gen[16]) begin
      int p = ((kind == 1) || (kind == 3) || (kind == 4 && is_tagged)) ? 16 : 12;
      if (!frames[fid].exp_fcs_gen) repeat (4) void'(q.pop_back());
      q.insert(p, frames[fid].gen[7:0]);
      q.insert(p, frames[fid].gen[15:8]);
      q.insert(p, 8'h00);
      q.insert(p, 8'h00);
      q.insert(p, 8'hC1);
      q.insert(p, 8'hF1);
      frames[fid].exp_fcs_gen = 1'b1;
      frames[fid].rtag_short = (kind == 2) && (len < 68);
      frames[fid].rtag_long  = (q.size() + 4 > 1526);
    end
    frames[fid].exp = q;
  endfunction

  function automatic int pick_len();
    int edges[8] = '{64, 65, 72, 127, 128, 129, 1518, 1522};
    int r;
    r = $urandom_range(0, 5);
    if (r == 0) return edges[$urandom_range(0, 7)];
    // short frames that may lose a tag, and long ones that may reach 1,532 bytes with an R-TAG
    if (RTAG != 0 && r == 1) return $urandom_range(64, 67);
    if (RTAG != 0 && r == 2) return $urandom_range(1517, 1522);
    if (r < 3) return $urandom_range(64, 200);
    return $urandom_range(64, 1522);
  endfunction

  // Builds a frame in the buffer and puts it on a queue
  task automatic make_frame(int fid);
    int len = pick_len();
    int ncells = (len + 127) / 128;
    bit is_tagged = $urandom_range(0, 1);
    bit prio = is_tagged && ($urandom_range(0, 2) == 0);
    logic [2:0] pcp = 3'($urandom);
    bit dei = $urandom_range(0, 1);
    logic [11:0] vid = 12'($urandom_range(1, 4094));
    logic [11:0] pvid = 12'($urandom_range(1, 4094));
    logic [61:0] h = 62'({$urandom, $urandom});
    int inport;
    int r = $urandom_range(0, 9);
    inport = (r == 0) ? HOST : $urandom_range(0, 13);
    frames[fid].len = len;
    frames[fid].data = new[len];
    foreach (frames[fid].data[n]) frames[fid].data[n] = byte'($urandom);
    if (is_tagged) begin
      frames[fid].data[12] = 8'h81;
      frames[fid].data[13] = 8'h00;
      frames[fid].data[14] = {pcp, dei, prio ? 4'd0 : vid[11:8]};
      frames[fid].data[15] = prio ? 8'd0 : vid[7:0];
    end else if (frames[fid].data[12] == 8'h81) begin
      frames[fid].data[12] = 8'h08;
    end
    h[44:33] = (is_tagged && !prio) ? vid : pvid;
    h[47:45] = pcp;
    h[48] = is_tagged ? dei : 1'b0;
    h[49] = is_tagged;
    h[56:51] = 6'd0;
    h[57] = ($urandom_range(0, 9) == 0);
    h[61:58] = 4'(inport);
    frames[fid].hdr = h;
    frames[fid].gen = 17'd0;
    frames[fid].rtag_short = 1'b0;
    frames[fid].rtag_long = 1'b0;
    if (RTAG != 0) frames[fid].gen = {$urandom_range(0, 1) == 1, 16'($urandom)};
    frames[fid].cells = new[ncells];
    foreach (frames[fid].cells[k]) begin
      frames[fid].cells[k] = free_cells.pop_front();
      head_of[frames[fid].cells[k]] = fid;
    end
    for (int k = 0; k + 1 < ncells; k++) link[frames[fid].cells[k]] = frames[fid].cells[k+1];
    for (int w = 0; w < ncells * 16; w++) begin
      logic [63:0] word = {$urandom, $urandom};
      for (int b = 0; b < 8; b++) if (w * 8 + b < len) word[8*b+:8] = frames[fid].data[w*8+b];
      mem[frames[fid].cells[w/16]*16+w%16] = word;
    end
    expect_frame(fid);
    queue[$urandom_range(0, 7)].push_back(fid);
    enqueued++;
  endtask

  // Scheduler stand-in: highest nonempty class, held until taken
  logic [7:0] nonempty;
  logic sel_ready_seen;
  always @(negedge clk) begin
    for (int c = 0; c < 8; c++) nonempty[c] = (queue[c].size() > 0);
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else if (!sel_valid || sel_ready_seen) begin
      sel_valid <= 1'b0;
      if (nonempty != 0) begin
        sel_valid <= 1'b1;
        for (int c = 0; c < 8; c++) if (nonempty[c]) sel_class <= 3'(c);
      end
    end
  end

  always @(posedge clk) sel_ready_seen <= sel_valid && sel_ready;

  // Request models: each grant after a random delay, each answer after a fixed latency
  int deq_wait, deq_delay, fi_wait, fi_delay, link_wait, link_delay, buf_wait, buf_delay;
  int rel_wait, rel_delay;
  longint last_outage = -1000;
  int outages;
  assign deq_ready = deq_valid && (deq_wait >= deq_delay);
  assign fi_gnt    = fi_req && (fi_wait >= fi_delay);
  assign link_gnt  = link_req && (link_wait >= link_delay);
  assign buf_gnt   = buf_req && (buf_wait >= buf_delay);
  assign rel_ready = rel_valid && (rel_wait >= rel_delay);

  typedef struct {
    bit empty;
    int fid;
  } deq_ans_t;
  deq_ans_t deq_due       [longint];
  int       fi_due        [longint];
  int       link_due      [longint];
  int       buf_due       [longint];
  bit       no_answer_yet;

  always @(posedge clk) begin
    if (!rst_n) begin
      deq_wait  <= 0;
      fi_wait   <= 0;
      link_wait <= 0;
      buf_wait  <= 0;
      rel_wait  <= 0;
    end else begin
      // dequeue, with the odd queue flushed under the reader's feet
      if (deq_ready) begin
        deq_ans_t a;
        if (FLUSH && queue[deq_class].size() > 0 && $urandom_range(0, 29) == 0) begin
          while (queue[deq_class].size() > 0) begin
            int f;
            f = queue[deq_class].pop_front();
            foreach (frames[f].cells[k]) free_cells.push_back(frames[f].cells[k]);
            flushed++;
          end
        end
        a.empty = (queue[deq_class].size() == 0);
        a.fid   = a.empty ? -1 : queue[deq_class].pop_front();
        if (!a.empty) begin
          tx_order.push_back(a.fid);
          read_order.push_back(a.fid);
          rel_order.push_back(a.fid);
        end
        deq_due[cyc+$urandom_range(1, 3)] = a;
        deq_wait  <= 0;
        deq_delay <= $urandom_range(0, 4);
      end else if (deq_valid) deq_wait <= deq_wait + 1;

      if (fi_gnt) begin
        if (!head_of.exists(fi_cell) || frames[head_of[fi_cell]].cells[0] != fi_cell)
          fail("frame info read of a cell that is no head");
        fi_due[cyc+$urandom_range(1, 2)] = head_of[fi_cell];
        fi_wait  <= 0;
        fi_delay <= $urandom_range(0, 4);
      end else if (fi_req) fi_wait <= fi_wait + 1;

      if (link_gnt) begin
        if (!link.exists(link_cell)) fail("link read of a cell without a link");
        link_due[cyc+$urandom_range(1, 2)] = link[link_cell];
        link_wait  <= 0;
        link_delay <= $urandom_range(0, 4);
      end else if (link_req) link_wait <= link_wait + 1;

      if (buf_gnt) begin
        int f;
        int w;
        if (read_order.size() == 0) fail("buffer read without a frame");
        f = read_order[0];
        w = frames[f].reads;
        if (buf_addr != 15'(frames[f].cells[w/16] * 16 + w % 16))
          fail($sformatf("read %0d of frame %0d at %h", w, f, buf_addr));
        frames[f].reads++;
        if (frames[f].reads == (frames[f].len + 7) / 8) void'(read_order.pop_front());
        buf_due[cyc+4] = f;  // ICN_BUF_RD_LAT
        buf_wait <= 0;
        // now and then one long wait, never two close together
        if (OUTAGE > 0 && cyc > last_outage + 4 * OUTAGE && $urandom_range(0, 199) == 0) begin
          buf_delay   <= OUTAGE;
          last_outage <= cyc;
          outages++;
        end else
          buf_delay <= ($urandom_range(0, 3) == 0) ? BUF_DELAY : $urandom_range(0, BUF_DELAY);
      end else if (buf_req) buf_wait <= buf_wait + 1;

      if (rel_ready) begin
        int f;
        if (rel_order.size() == 0) fail("release without a frame");
        f = rel_order.pop_front();
        if (rel_head != frames[f].cells[0][10:0]) fail($sformatf("release of frame %0d wrong", f));
        if (frames[f].returned != (frames[f].len + 7) / 8)
          fail($sformatf("frame %0d released before its last word came back", f));
        foreach (frames[f].cells[k]) begin
          for (int w = 0; w < 16; w++) mem[frames[f].cells[k]*16+w] = {$urandom, $urandom};
          link.delete(frames[f].cells[k]);
          head_of.delete(frames[f].cells[k]);
          free_cells.push_back(frames[f].cells[k]);
        end
        rel_wait  <= 0;
        rel_delay <= $urandom_range(0, 5);
      end else if (rel_valid) rel_wait <= rel_wait + 1;
    end
  end

  // Answers, driven for the posedge they are due at
  always @(negedge clk) begin
    deq_rvalid  <= 1'b0;
    fi_rvalid   <= 1'b0;
    link_rvalid <= 1'b0;
    buf_rvalid  <= 1'b0;
    deq_empty   <= 1'bx;
    deq_head    <= 11'hxxx;
    if (deq_due.exists(cyc)) begin
      deq_rvalid <= 1'b1;
      deq_empty  <= deq_due[cyc].empty;
      deq_head   <= deq_due[cyc].empty ? 11'($urandom) : frames[deq_due[cyc].fid].cells[0][10:0];
      deq_due.delete(cyc);
    end
    if (fi_due.exists(cyc)) begin
      fi_rvalid <= 1'b1;
      fi_hdr    <= frames[fi_due[cyc]].hdr;
      fi_len    <= frames[fi_due[cyc]].len[10:0];
      fi_gen    <= frames[fi_due[cyc]].gen;
      fi_due.delete(cyc);
    end
    if (link_due.exists(cyc)) begin
      link_rvalid <= 1'b1;
      link_next   <= link_due[cyc][10:0];
      link_due.delete(cyc);
    end
    if (buf_due.exists(cyc)) begin
      int f;
      int w;
      f = buf_due[cyc];
      w = frames[f].returned;
      buf_rvalid <= 1'b1;
      buf_rdata  <= mem[frames[f].cells[w/16]*16+w%16];
      frames[f].returned++;
      buf_due.delete(cyc);
    end
  end

  // MAC model and output check
  int preemptions;

  function automatic int wire_len(int fid);
    int n = frames[fid].exp.size();
    if (!frames[fid].exp_fcs_gen) return n;
    return ((n < 60) ? 60 : n) + 4;
  endfunction

  int     out_fid;
  int     out_pos;
  longint frame_start;
  longint next_due;
  longint last_end;
  bit     first_frame_done;

  always @(negedge clk) begin
    if (!rst_n) begin
      tx_ready <= 1'b0;
    end else if (MAC_MODE == 0) begin
      tx_ready <= ($urandom_range(0, 3) != 0);
    end else if (MAC_MODE == 2) begin
      if (cyc < next_due) tx_ready <= 1'b0;
      else if (out_pos > 0 && $urandom_range(0, 99) == 0) begin
        tx_ready <= 1'b0;
        next_due <= cyc + $urandom_range(100, 1500);
        preemptions++;
      end else tx_ready <= 1'b1;
    end else begin
      tx_ready <= (cyc >= next_due);
    end
  end

  always @(posedge clk) begin
    if (rst_n && MAC_MODE == 1 && tx_ready && !tx_valid && out_pos > 0) begin
      underruns++;
      fail($sformatf("underrun in frame %0d at byte %0d", out_fid, out_pos));
    end
    // a long grant wait may delay the next frame's start, though never a byte in mid-frame
    if (rst_n && MAC_MODE == 1 && tx_ready && !tx_valid && out_pos == 0 && first_frame_done &&
        sent < NUM_FRAMES && cyc == next_due && cyc > last_outage + OUTAGE + 64) begin
      late_starts++;
    end
    if (rst_n && tx_valid && tx_ready) begin
      if (out_pos == 0) begin
        if (tx_order.size() == 0) fail("frame sent that was never dequeued");
        out_fid = tx_order.pop_front();
        frame_start = cyc;
        if (first_frame_done && cyc - last_end > worst_gap) worst_gap = int'(cyc - last_end);
        if (!tx_first) fail("first byte without tx_first");
      end else if (tx_first) begin
        fail("tx_first in mid-frame");
      end
      if (out_pos >= frames[out_fid].exp.size()) fail($sformatf("frame %0d too long", out_fid));
      if (tx_data != frames[out_fid].exp[out_pos])
        fail($sformatf(
             "frame %0d byte %0d: %h, expected %h",
             out_fid,
             out_pos,
             tx_data,
             frames[out_fid].exp[out_pos]
             ));
      if (tx_fcs_gen != frames[out_fid].exp_fcs_gen)
        fail($sformatf("frame %0d: tx_fcs_gen %0d", out_fid, tx_fcs_gen));
      if (tx_inport != frames[out_fid].hdr[61:58]) fail("tx_inport wrong");
      // length on the wire: the bytes sent, or padded to 60 and given a new FCS
      if (tx_len != wire_len(out_fid))
        fail($sformatf("frame %0d: tx_len %0d, expected %0d", out_fid, tx_len, wire_len(out_fid)));
      if (tx_last != (out_pos == frames[out_fid].exp.size() - 1))
        fail($sformatf("frame %0d: tx_last at byte %0d", out_fid, out_pos));
      out_pos++;
      // a byte every 3.2 cycles; the next frame may start 20 byte times after the last
      if (MAC_MODE == 1) next_due <= frame_start + (longint'(out_pos) * 16 + 4) / 5;
      if (tx_last) begin
        out_pos = 0;
        sent++;
        if (frames[out_fid].rtag_short) rtag_short++;
        if (frames[out_fid].rtag_long) rtag_long++;
        first_frame_done = 1;
        last_end = cyc;
        if (MAC_MODE == 1) next_due <= cyc + 64;
      end
    end
  end

  initial begin
    finished = 1'b0;
    cyc = 0;
    void'($urandom(SEED));
    for (int c = 0; c < BUF_CELLS; c++) free_cells.push_back(c);
    free_cells.shuffle();
    wait (rst_n);

    // the trunk gets its whole load at once, so it can run back to back
    for (int fid = 0; fid < NUM_FRAMES; fid++) begin
      while (free_cells.size() < 16) begin
        @(negedge clk);
        if (cyc > 3000000) fail("no cells came back");
      end
      make_frame(fid);
      if (MAC_MODE == 0) repeat ($urandom_range(0, 120)) @(negedge clk);
    end

    while (sent + flushed < NUM_FRAMES) begin
      @(negedge clk);
      if (cyc > 3000000) fail("frames did not drain");
    end
    repeat (50) @(negedge clk);
    if (busy) fail("reader still busy at the end");
    $display(
        "reader port %0d: %0d sent, %0d flushed, pass %0d insert %0d remove %0d rewrite %0d keep-tag %0d, late starts %0d, worst gap %0d cycles",
        PORT, sent, flushed, edit_count[0], edit_count[1], edit_count[2], edit_count[3],
        edit_count[4], late_starts, worst_gap);
    if (MAC_MODE == 1 && late_starts != 0) fail("trunk frames not back to back");
    if (MAC_MODE == 2 && preemptions < 100)
      fail($sformatf("only %0d frames stopped in mid-frame", preemptions));
    if (OUTAGE > 0 && outages < 20) fail($sformatf("only %0d long grant waits", outages));
    if (PORT != HOST && (edit_count[1] == 0 || edit_count[2] == 0 || edit_count[3] == 0))
      fail("an edit case was not exercised");
    if (RTAG != 0) begin
      $display("reader port %0d: sent with an R-TAG after a removed tag and short %0d, over 1,526 bytes %0d",
               PORT, rtag_short, rtag_long);
      if (rtag_short == 0 || rtag_long == 0) fail("an R-TAG length case was not exercised");
    end
    finished = 1'b1;
  end

endmodule
