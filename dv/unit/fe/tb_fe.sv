// Unit testbench of the frame-end pipeline with models of the writers, frame info,
// admission, FDB learn port and counters

`timescale 1ns / 1ps

module tb_fe;

  localparam NP = 15;
  localparam NC = 29;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  int cycle = 0;
  always #1.25 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  reg  [     28:0] ev_valid = '0;
  wire [     28:0] ev_ready;
  reg  [29*11-1:0] ev_head = '0;
  reg  [29*11-1:0] ev_tail = '0;
  reg  [29*11-1:0] ev_len = '0;
  reg  [ 29*4-1:0] ev_cells = '0;
  reg  [ 29*5-1:0] ev_status = '0;
  reg  [29*48-1:0] ev_sa = '0;
  wire             fi_req;
  wire [     10:0] fi_cell;
  reg              fi_gnt;
  reg              fi_rvalid = 1'b0;
  reg  [     61:0] fi_hdr = '0;
  wire             learn_valid;
  reg              learn_ready;
  wire [     47:0] learn_mac;
  wire [     11:0] learn_vid;
  wire [      3:0] learn_port;
  wire             adm_valid;
  reg              adm_ready;
  wire [     14:0] adm_mask;
  wire [      2:0] adm_class;
  wire [      3:0] adm_cells;
  wire [     10:0] adm_len;
  reg              adm_rvalid = 1'b0;
  reg  [     14:0] adm_accept = '0;
  reg  [     14:0] adm_nodesc = '0;
  reg  [     14:0] adm_maxsdu = '0;
  wire             enq_valid;
  reg              enq_ready;
  wire [     10:0] enq_head;
  wire [     10:0] enq_tail;
  wire [     10:0] enq_len;
  wire [      2:0] enq_class;
  wire [     14:0] enq_mask;
  wire             free_valid;
  reg              free_ready;
  wire [     10:0] free_head;
  wire [     10:0] free_tail;
  wire [      3:0] free_cells;
  reg  [     14:0] port_down = '0;
  reg              host_down = 1'b0;
  wire             mib_valid;
  reg              mib_ready;
  wire [      3:0] mib_port;
  wire [      5:0] mib_counter;
  wire [     15:0] mib_octets;

  // Qci step: no filter set up, so every frame passes, except in the phase where one filter
  // takes every frame to a closed gate
  reg         qc_cfg_req = 1'b0;
  reg         qc_cfg_we = 1'b0;
  reg  [11:0] qc_cfg_addr = '0;
  reg  [31:0] qc_cfg_wdata = '0;
  wire        qc_cfg_ack;
  bit         qci_closed = 0;
  int         qci_drops = 0;
  wire        qc_valid;
  wire        qc_ready;
  wire        qc_stream;
  wire [ 6:0] qc_handle;
  wire [ 2:0] qc_pcp;
  wire        qc_dei;
  wire [10:0] qc_len;
  wire [ 3:0] qc_port;
  wire        qc_trap;
  wire        qc_res_valid;
  wire        qc_res_drop;
  wire [ 4:0] qc_res_reason;
  wire        qc_res_remap;
  wire [ 2:0] qc_res_class;

  icn_qci u_qci (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (),
      .ptp_time_sec (48'd0),
      .ptp_time_ns  (30'd0),
      .time_step    (1'b0),
      .cfg_pcp_map  ({15{24'hFAC688}}),
      .qc_valid     (qc_valid),
      .qc_ready     (qc_ready),
      .qc_stream    (qc_stream),
      .qc_handle    (qc_handle),
      .qc_pcp       (qc_pcp),
      .qc_dei       (qc_dei),
      .qc_len       (qc_len),
      .qc_port      (qc_port),
      .qc_trap      (qc_trap),
      .qc_res_valid (qc_res_valid),
      .qc_res_drop  (qc_res_drop),
      .qc_res_reason(qc_res_reason),
      .qc_res_remap (qc_res_remap),
      .qc_res_class (qc_res_class),
      .cfg_req      (qc_cfg_req),
      .cfg_we       (qc_cfg_we),
      .cfg_addr     (qc_cfg_addr),
      .cfg_wdata    (qc_cfg_wdata),
      .cfg_ack      (qc_cfg_ack),
      .cfg_rdata    (),
      .cfg_err      ()
  );

  icn_fe dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ev_valid   (ev_valid),
      .ev_ready   (ev_ready),
      .ev_head    (ev_head),
      .ev_tail    (ev_tail),
      .ev_len     (ev_len),
      .ev_cells   (ev_cells),
      .ev_status  (ev_status),
      .ev_sa      (ev_sa),
      .fi_req     (fi_req),
      .fi_cell    (fi_cell),
      .fi_gnt     (fi_gnt),
      .fi_rvalid  (fi_rvalid),
      .fi_hdr     (fi_hdr),
      .learn_valid(learn_valid),
      .learn_ready(learn_ready),
      .learn_mac  (learn_mac),
      .learn_vid  (learn_vid),
      .learn_port (learn_port),
      .adm_valid  (adm_valid),
      .adm_ready  (adm_ready),
      .adm_mask   (adm_mask),
      .adm_class  (adm_class),
      .adm_cells  (adm_cells),
      .adm_len    (adm_len),
      .adm_rvalid (adm_rvalid),
      .adm_accept (adm_accept),
      .adm_nodesc (adm_nodesc),
      .adm_maxsdu (adm_maxsdu),
      .enq_valid  (enq_valid),
      .enq_ready  (enq_ready),
      .enq_head   (enq_head),
      .enq_tail   (enq_tail),
      .enq_len    (enq_len),
      .enq_class  (enq_class),
      .enq_mask   (enq_mask),
      .enq_gen    (),
      .enq_seq    (),
      .qc_valid   (qc_valid),
      .qc_ready   (qc_ready),
      .qc_stream  (qc_stream),
      .qc_handle  (qc_handle),
      .qc_pcp     (qc_pcp),
      .qc_dei     (qc_dei),
      .qc_len     (qc_len),
      .qc_port    (qc_port),
      .qc_trap    (qc_trap),
      .qc_res_valid(qc_res_valid),
      .qc_res_drop(qc_res_drop),
      .qc_res_reason(qc_res_reason),
      .qc_res_remap(qc_res_remap),
      .qc_res_class(qc_res_class),
      .fr_valid   (),
      .fr_ready   (1'b0),
      .fr_handle  (),
      .fr_rtag    (),
      .fr_seq     (),
      .fr_adm_valid(),
      .fr_adm_any (),
      .fr_res_valid(1'b0),
      .fr_res_pass(1'b0),
      .fr_res_rogue(1'b0),
      .fr_res_gen (1'b0),
      .fr_res_seq (16'd0),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_head  (free_head),
      .free_tail  (free_tail),
      .free_cells (free_cells),
      .port_down  (port_down),
      .host_down  (host_down),
      .mib_valid  (mib_valid),
      .mib_ready  (mib_ready),
      .mib_port   (mib_port),
      .mib_counter(mib_counter),
      .mib_octets (mib_octets)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR t=%0t: %s", $time, msg);
      if (errors > 20) begin
        $display("TEST FAILED: too many errors");
        $fatal(1);
      end
    end
  endtask

  // Frames and the outputs the rules give for them
  typedef struct {
    int port;
    bit [10:0] head;
    bit [10:0] tail;
    bit [10:0] len;
    bit [3:0] cells;
    bit [4:0] status;
    bit [47:0] sa;
    bit [61:0] hdr;
  } frame_t;

  typedef struct {
    int port;
    int counter;
    int octets;
  } count_t;

  // counter events of one frame, completed by its admission answer where there is one
  class group_t;
    count_t items[$];
    bit open;
  endclass

  // one event queue per writer client; client 15 + p is the preemptable writer of port p
  frame_t port_q[NC][$];
  group_t groups[$];
  group_t exp_adm_group_q[$];
  group_t adm_group;
  bit [61:0] frame_info[bit [10:0]];
  frame_t taken_q[$];
  frame_t exp_learn_q[$];
  frame_t exp_free_q[$];
  frame_t exp_adm_q[$];
  bit [14:0] exp_adm_mask_q[$];
  int frames_sent = 0;
  int frames_done = 0;
  int counted = 0;
  int learns = 0;
  int frees = 0;
  int enqueues = 0;
  int ready_pct = 100;

  // Handshake partners with random stalls
  always @(posedge clk) begin
    learn_ready <= ($urandom_range(0, 99) < ready_pct);
    adm_ready   <= ($urandom_range(0, 99) < ready_pct);
    enq_ready   <= ($urandom_range(0, 99) < ready_pct);
    free_ready  <= ($urandom_range(0, 99) < ready_pct);
    mib_ready   <= ($urandom_range(0, 99) < ready_pct);
  end
  always @(*) fi_gnt = fi_req && ((cycle % 7) < 5 || ready_pct == 100);

  // Writers: each event held until taken
  always @(posedge clk) begin
    for (int p = 0; p < NC; p++) begin
      if (ev_valid[p] && ev_ready[p]) begin
        taken_q.push_back(port_q[p].pop_front());
      end
    end
    for (int p = 0; p < NC; p++) begin
      if (port_q[p].size() > 0) begin
        ev_valid[p]       <= 1'b1;
        ev_head[11*p+:11] <= port_q[p][0].head;
        ev_tail[11*p+:11] <= port_q[p][0].tail;
        ev_len[11*p+:11]  <= port_q[p][0].len;
        ev_cells[4*p+:4]  <= port_q[p][0].cells;
        ev_status[5*p+:5] <= port_q[p][0].status;
        ev_sa[48*p+:48]   <= port_q[p][0].sa;
      end else begin
        ev_valid[p] <= 1'b0;
      end
    end
  end

  // Frame info: answers in order after 1 to 4 cycles
  typedef struct {
    int due;
    bit [61:0] hdr;
  } fi_ans_t;
  fi_ans_t fi_q[$];
  always @(posedge clk) begin
    fi_rvalid <= 1'b0;
    fi_hdr    <= 'x;
    if (rst_n && fi_req && fi_gnt) begin
      automatic int due = cycle + $urandom_range(1, 4);
      if (fi_q.size() > 0 && due <= fi_q[$].due) due = fi_q[$].due + 1;
      check(frame_info.exists(fi_cell), "frame info read of an unknown cell");
      fi_q.push_back('{due: due, hdr: frame_info[fi_cell]});
    end
    if (fi_q.size() > 0 && fi_q[0].due <= cycle) begin
      fi_rvalid <= 1'b1;
      fi_hdr    <= fi_q[0].hdr;
      void'(fi_q.pop_front());
    end
  end

  // Model: what the rules give for each frame, in the order the pipeline takes them
  function automatic void model_frame(frame_t f);
    bit [4:0] reason = f.hdr[55:51];
    bit [14:0] fwd = f.hdr[14:0];
    group_t g = new;
    groups.push_back(g);
    // a frame without a free cell was good on the wire, so it also counts as received
    if (f.status == 11) g.items.push_back('{port: f.port, counter: 0, octets: f.len});
    if (f.status != 0) begin
      g.items.push_back('{port: f.port, counter: 32 + f.status, octets: 0});
      if (f.cells != 0) exp_free_q.push_back(f);
      else frames_done++;
      return;
    end
    g.items.push_back('{port: f.port, counter: 0, octets: f.len});
    if (f.hdr[50]) exp_learn_q.push_back(f);
    if (reason != 0) begin
      g.items.push_back('{port: f.port, counter: 32 + reason, octets: 0});
      exp_free_q.push_back(f);
      return;
    end
    // GATE_CLOSED for every frame that is neither trapped nor from the host port
    if (qci_closed && !f.hdr[57] && f.port != 14) begin
      g.items.push_back('{port: f.port, counter: 32 + 16, octets: 0});
      exp_free_q.push_back(f);
      qci_drops++;
      return;
    end
    for (int p = 0; p < NP; p++)
    if (fwd[p] && port_down[p]) g.items.push_back('{port: p, counter: 52, octets: 0});
    if ((fwd & ~port_down) == 0) begin
      exp_free_q.push_back(f);
      return;
    end
    g.open = 1;
    exp_adm_q.push_back(f);
    exp_adm_mask_q.push_back(fwd & ~port_down);
    exp_adm_group_q.push_back(g);
  endfunction

  always @(posedge clk) begin
    if (rst_n && taken_q.size() > 0) begin
      model_frame(taken_q.pop_front());
    end
  end

  // Admission: one request at a time, answered after 1 to 3 cycles, then one enqueue
  bit adm_open = 0;
  int adm_due;
  bit [14:0] adm_req_mask;
  bit [14:0] adm_acc_q[$];
  bit [14:0] cur_accept, cur_nodesc, cur_maxsdu;
  frame_t adm_frame;
  int accept_mode = 0;
  always @(posedge clk) begin
    adm_rvalid <= 1'b0;
    adm_accept <= 'x;
    adm_nodesc <= 'x;
    adm_maxsdu <= 'x;
    if (rst_n && adm_valid && adm_ready) begin
      check(!adm_open, "admission asked before the previous enqueue");
      if (exp_adm_q.size() == 0) begin
        check(0, "unexpected admission");
        adm_group = null;
      end else begin
        adm_frame = exp_adm_q.pop_front();
        adm_req_mask = exp_adm_mask_q.pop_front();
        adm_group = exp_adm_group_q.pop_front();
        check(
            adm_mask == adm_req_mask && adm_class == adm_frame.hdr[32:30] &&
              adm_cells == adm_frame.cells && adm_len == adm_frame.len,
            $sformatf(
            "admission mask %h class %0d cells %0d, model %h %0d %0d",
            adm_mask,
            adm_class,
            adm_cells,
            adm_req_mask,
            adm_frame.hdr[32:30],
            adm_frame.cells
            ));
      end
      adm_open = 1;
      adm_due  = cycle + $urandom_range(1, 3);
      case (accept_mode)
        0: cur_accept = adm_mask;
        1: cur_accept = 15'd0;
        default: cur_accept = adm_mask & 15'($urandom());
      endcase
      cur_maxsdu = adm_mask & ~cur_accept & 15'($urandom());
      cur_nodesc = adm_mask & ~cur_accept & ~cur_maxsdu & 15'($urandom());
    end
    if (adm_open && adm_due == cycle) begin
      adm_rvalid <= 1'b1;
      adm_accept <= cur_accept;
      adm_nodesc <= cur_nodesc;
      adm_maxsdu <= cur_maxsdu;
      adm_acc_q.push_back(cur_accept);
      // reason 22 TX_MAX_SDU, 13 NO_DESC, 12 ADMISSION
      for (int p = 0; p < NP; p++)
      if (adm_req_mask[p] && !cur_accept[p])
        if (adm_group != null)
          adm_group.items.push_back(
              '{port: p, counter: cur_maxsdu[p] ? 54 : cur_nodesc[p] ? 45 : 44, octets: 0});
      if (adm_group != null) adm_group.open = 0;
    end
    if (rst_n && enq_valid && enq_ready) begin
      automatic bit [14:0] acc = adm_acc_q.size() > 0 ? adm_acc_q.pop_front() : 15'h7FFF;
      check(adm_open, "enqueue without an admission");
      check(
          enq_head == adm_frame.head && enq_tail == adm_frame.tail && enq_len == adm_frame.len &&
            enq_class == adm_frame.hdr[32:30] && enq_mask == acc,
          $sformatf(
          "enqueue head %0d mask %h, model head %0d mask %h",
          enq_head,
          enq_mask,
          adm_frame.head,
          acc
          ));
      adm_open = 0;
      enqueues++;
      frames_done++;
    end
  end

  // Learns, frees and counter events against the model
  always @(posedge clk) begin
    if (rst_n) begin
      if (learn_valid && learn_ready) begin
        if (exp_learn_q.size() == 0) check(0, "unexpected learn");
        else begin
          automatic frame_t f = exp_learn_q.pop_front();
          check(learn_mac == f.sa && learn_vid == f.hdr[44:33] && learn_port == 4'(f.port),
                $sformatf(
                "learn %h vid %0d port %0d, model %h %0d %0d",
                learn_mac,
                learn_vid,
                learn_port,
                f.sa,
                f.hdr[44:33],
                f.port
                ));
          learns++;
        end
      end
      if (free_valid && free_ready) begin
        if (exp_free_q.size() == 0) check(0, "unexpected free");
        else begin
          automatic frame_t f = exp_free_q.pop_front();
          check(free_head == f.head && free_tail == f.tail && free_cells == f.cells, $sformatf(
                "free %0d..%0d of %0d cells, model %0d..%0d of %0d",
                free_head,
                free_tail,
                free_cells,
                f.head,
                f.tail,
                f.cells
                ));
          frees++;
          frames_done++;
        end
      end
      while (groups.size() > 0 && groups[0].items.size() == 0 && !groups[0].open)
      void'(groups.pop_front());
      // events of one frame may come in any order, frames in order. A host port drop goes
      // between frames, and it is told apart because port 14 is never down here.
      if (mib_valid && mib_ready && mib_port == 4'd14 && mib_counter == 6'd52 &&
          host_drops_counted < host_drops_sent) begin
        check(mib_octets == 16'd0, "host port drop with octets");
        host_drops_counted++;
      end else if (mib_valid && mib_ready) begin
        automatic int hit = -1;
        if (groups.size() > 0)
          foreach (groups[0].items[k])
          if (hit < 0 && mib_port == 4'(groups[0].items[k].port) &&
                mib_counter == 6'(groups[0].items[k].counter) &&
                mib_octets == 16'(groups[0].items[k].octets))
            hit = k;
        if (hit < 0) begin
          check(0, $sformatf(
                "count port %0d counter %0d octets %0d not expected for this frame",
                mib_port,
                mib_counter,
                mib_octets
                ));
        end else begin
          groups[0].items.delete(hit);
          checks++;
          counted++;
        end
      end
    end
  end

  // Host port drops, one pulse at a time and at most one every other cycle, as the host port
  // raises them
  int host_pct = 0;
  int host_drops_sent = 0;
  int host_drops_counted = 0;
  always @(posedge clk) begin
    host_down <= rst_n && !host_down && ($urandom_range(0, 999) < host_pct);
    if (host_down) host_drops_sent++;
  end

  // Stimulus
  bit [10:0] next_head = 0;
  int bad_pct = 20;
  int reason_pct = 20;
  int learn_pct = 50;

  task automatic send(int client);
    frame_t f;
    bit [4:0] reason;
    int port = (client < NP) ? client : client - NP;
    f.port = port;
    f.head = next_head;
    f.len = 11'($urandom_range(64, 1522));
    f.cells = 4'((f.len + 127) / 128);
    f.tail = next_head + 11'(f.cells) - 11'd1;
    next_head = next_head + 11'(f.cells);
    f.status = ($urandom_range(0, 99) < bad_pct) ? 5'($urandom_range(1, 11)) : 5'd0;
    if (f.status == 11 && $urandom_range(0, 1)) f.cells = 0;
    f.sa = {$urandom(), $urandom()};
    f.hdr = {$urandom(), $urandom()};
    f.hdr[61:58] = 4'(port);
    f.hdr[50] = ($urandom_range(0, 99) < learn_pct);
    reason = ($urandom_range(0, 99) < reason_pct) ? 5'($urandom_range(9, 10)) : 5'd0;
    if ($urandom_range(0, 9) == 0 && reason != 0) reason = 21;
    f.hdr[55:51] = reason;
    if ($urandom_range(0, 9) == 0) f.hdr[14:0] = 15'd0;
    frame_info[f.head] = f.hdr;
    port_q[client].push_back(f);
    frames_sent++;
  endtask

  task automatic qci_write(input bit [11:0] addr, input bit [31:0] data);
    @(posedge clk);
    qc_cfg_req   <= 1'b1;
    qc_cfg_we    <= 1'b1;
    qc_cfg_addr  <= addr;
    qc_cfg_wdata <= data;
    @(posedge clk);
    qc_cfg_req <= 1'b0;
    while (!qc_cfg_ack) @(posedge clk);
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (frames_done < frames_sent || groups.size() > 0 || exp_learn_q.size() > 0 ||
           host_drops_counted < host_drops_sent) begin
      @(posedge clk);
      if (++guard > 100000) begin
        $display("TEST FAILED: stuck with %0d of %0d frames done, %0d count groups left",
                 frames_done, frames_sent, groups.size());
        $fatal(1);
      end
    end
    repeat (10) @(posedge clk);
  endtask

  initial begin
    int t0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Random phases: stalls, down ports, refused copies
    for (int phase = 0; phase < 6; phase++) begin
      ready_pct   = (phase % 2) ? 40 : 100;
      accept_mode = (phase < 2) ? 0 : (phase < 4) ? 2 : 1;
      port_down   = (phase >= 2) ? 15'($urandom()) & 15'h0F0F : 15'd0;
      host_pct    = (phase >= 3) ? 20 : 0;
      for (int i = 0; i < 250; i++) send($urandom_range(0, NC - 1));
      repeat (1500) @(posedge clk);
      host_pct = 0;
      wait_idle();
      $display("phase %0d: %0d frames, %0d counts, %0d learns, %0d frees, %0d enqueues", phase,
               frames_sent, counted, learns, frees, enqueues);
    end

    // Stream filtering drops: filter 0 matches every frame and its gate 0 is closed
    ready_pct = 40;
    accept_mode = 1;
    port_down = 15'h0101;
    qci_write(12'h100, 32'h0008_8001);
    qci_write(12'h200, 32'h0);
    qci_closed = 1;
    for (int i = 0; i < 250; i++) send($urandom_range(0, NC - 1));
    wait_idle();
    qci_closed = 0;
    qci_write(12'h200, 32'h1);
    qci_write(12'h100, 32'h0);
    $display("Qci phase: %0d frames dropped at the gate", qci_drops);
    $display("%0d host port drops counted", host_drops_counted);
    check(host_drops_counted > 20 && host_drops_counted == host_drops_sent,
          "host port drops not counted one for one");
    check(qci_drops > 50, "too few frames dropped by stream filtering");

    // Throughput of good frames with light counting
    ready_pct = 100;
    accept_mode = 0;
    port_down = 15'd0;
    bad_pct = 0;
    reason_pct = 0;
    learn_pct = 100;
    repeat (10) @(posedge clk);
    t0 = cycle;
    for (int i = 0; i < 200; i++) send(i % NC);
    wait_idle();
    $display("200 good frames in %0d cycles", cycle - t0 - 10);
    check(cycle - t0 - 10 <= 200 * 4 + 40, "slower than one frame per 4 cycles");

    check(exp_free_q.size() == 0 && exp_adm_q.size() == 0, "frees or admissions missing");
    check(frees > 100 && enqueues > 100 && learns > 100, "too few frees, enqueues or learns");
    $display("frames %0d, counts %0d, checks %0d", frames_sent, counted, checks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (cycle > 400000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

endmodule
