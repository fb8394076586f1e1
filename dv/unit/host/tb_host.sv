// Unit testbench for icn_host, with the host port's writer behind it and models of the buffer,
// the header pipeline and the frame-end pipeline

`timescale 1ns / 1ps

module tb_host;

  localparam [11:0] TX_CTRL = 12'h000;
  localparam [11:0] TX_DATA = 12'h004;
  localparam [11:0] TX_STATUS = 12'h008;
  localparam [11:0] RX_STATUS = 12'h010;
  localparam [11:0] RX_DATA = 12'h014;
  localparam [11:0] RX_POP = 12'h018;
  localparam [4:0] RSN_OK = 5'd0;
  localparam [4:0] RSN_RX_DISABLED = 5'd21;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  int   cyc = 0;
  int   errors = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  logic rx_valid;
  logic [7:0] rx_data;
  logic rx_first;
  logic rx_end;
  logic [4:0] rx_status;
  logic [14:0] rx_dir_mask;
  logic [2:0] rx_dir_class;
  logic tx_valid = 1'b0;
  logic tx_ready;
  logic [7:0] tx_data = '0;
  logic tx_first = 1'b0;
  logic tx_last = 1'b0;
  logic tx_fcs_gen = 1'b0;
  logic [3:0] tx_inport = '0;
  logic cfg_req = 1'b0;
  logic cfg_we = 1'b0;
  logic [11:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_ack;
  logic [31:0] cfg_rdata;
  logic cfg_err;
  logic irq_host_rx;
  logic irq_host_tx;
  logic cfg_rx_enable = 1'b1;
  logic cfg_tx_enable = 1'b1;
  wire sts_rx_ready;
  wire sts_port_down;
  wire ev_down;
  wire slot_free;

  icn_host u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .rx_valid     (rx_valid),
      .rx_data      (rx_data),
      .rx_first     (rx_first),
      .rx_end       (rx_end),
      .rx_status    (rx_status),
      .rx_dir_mask  (rx_dir_mask),
      .rx_dir_class (rx_dir_class),
      .rx_slot_free (slot_free),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx_data      (tx_data),
      .tx_first     (tx_first),
      .tx_last      (tx_last),
      .tx_fcs_gen   (tx_fcs_gen),
      .tx_inport    (tx_inport),
      .cfg_req      (cfg_req),
      .cfg_we       (cfg_we),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_ack      (cfg_ack),
      .cfg_rdata    (cfg_rdata),
      .cfg_err      (cfg_err),
      .irq_host_rx  (irq_host_rx),
      .irq_host_tx  (irq_host_tx),
      .cfg_rx_enable(cfg_rx_enable),
      .cfg_tx_enable(cfg_tx_enable),
      .sts_rx_ready (sts_rx_ready),
      .sts_port_down(sts_port_down),
      .ev_down      (ev_down)
  );

  // Host writer. Buffer and link writes are granted at once and cells come from a counter; the
  // header done follows each post after done_delay cycles, and the frame-end pipeline takes
  // events only while fe_ready is set.
  wire         wr_buf_req;
  wire  [14:0] wr_buf_addr;
  wire  [63:0] wr_buf_wdata;
  wire         wr_alloc_req;
  logic [10:0] wr_alloc_cell = 11'd0;
  wire         wr_link_req;
  wire  [10:0] wr_link_cell;
  wire  [10:0] wr_link_next;
  wire         wr_post_valid;
  wire  [10:0] wr_post_cell;
  wire  [14:0] wr_post_mask;
  wire  [ 2:0] wr_post_class;
  logic        wr_done_valid = 1'b0;
  logic [10:0] wr_done_cell = 11'd0;
  wire         wr_ev_valid;
  logic        fe_ready = 1'b1;
  wire  [10:0] wr_ev_head;
  wire  [10:0] wr_ev_tail;
  wire  [10:0] wr_ev_len;
  wire  [ 3:0] wr_ev_cells;
  wire  [ 4:0] wr_ev_status;
  wire  [47:0] wr_ev_sa;
  int          done_delay = 20;

  icn_bqm_writer #(
      .PORT(14)
  ) u_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_valid      (rx_valid),
      .rx_data       (rx_data),
      .rx_first      (rx_first),
      .rx_end        (rx_end),
      .rx_status     (rx_status),
      .rx_dir_mask   (rx_dir_mask),
      .rx_dir_class  (rx_dir_class),
      .buf_req       (wr_buf_req),
      .buf_addr      (wr_buf_addr),
      .buf_wdata     (wr_buf_wdata),
      .buf_gnt       (wr_buf_req),
      .alloc_req     (wr_alloc_req),
      .alloc_gnt     (wr_alloc_req),
      .alloc_cell    (wr_alloc_cell),
      .link_wr_req   (wr_link_req),
      .link_wr_cell  (wr_link_cell),
      .link_wr_next  (wr_link_next),
      .link_wr_gnt   (wr_link_req),
      .post_valid    (wr_post_valid),
      .post_ready    (1'b1),
      .post_cell     (wr_post_cell),
      .post_dir_mask (wr_post_mask),
      .post_dir_class(wr_post_class),
      .done_valid    (wr_done_valid),
      .done_cell     (wr_done_cell),
      .ev_valid      (wr_ev_valid),
      .ev_ready      (fe_ready),
      .ev_head       (wr_ev_head),
      .ev_tail       (wr_ev_tail),
      .ev_len        (wr_ev_len),
      .ev_cells      (wr_ev_cells),
      .ev_status     (wr_ev_status),
      .ev_sa         (wr_ev_sa),
      .ev_slot_free  (slot_free)
  );

  always @(posedge clk) if (wr_alloc_req) wr_alloc_cell <= wr_alloc_cell + 11'd1;

  int post_cells[$];
  int post_due  [$];
  always @(posedge clk) begin
    wr_done_valid <= 1'b0;
    if (rst_n && wr_post_valid) begin
      post_cells.push_back(wr_post_cell);
      post_due.push_back(cyc + done_delay);
    end
    if (post_due.size() != 0 && post_due[0] <= cyc) begin
      wr_done_valid <= 1'b1;
      wr_done_cell  <= 11'(post_cells.pop_front());
      void'(post_due.pop_front());
    end
  end

  // end events, in injection order, each with the frame's length including its FCS and its
  // status
  int ev_lens[$];
  int ev_statuses[$];
  always @(posedge clk) begin
    if (rst_n && wr_ev_valid && fe_ready) begin
      ev_lens.push_back(wr_ev_len);
      ev_statuses.push_back(wr_ev_status);
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endtask

  // IEEE 802.3 CRC-32, bit by bit, least significant bit first
  function automatic logic [31:0] crc32(byte unsigned data[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      for (int b = 0; b < 8; b++) begin
        if (crc[0] ^ data[i][b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic void append_fcs(ref byte unsigned frame[$]);
    logic [31:0] fcs = crc32(frame);
    for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
  endfunction

  // Injected frames as seen on the writer stream
  typedef struct {
    byte unsigned bytes[$];
    logic [14:0]  mask;
    logic [2:0]   tclass;
    logic [4:0]   status;
  } inj_t;

  inj_t injected[$];
  inj_t cur;
  bit in_frame = 0;
  int last_byte_cycle = -10;
  int host_tx_irqs = 0;
  int host_rx_irqs = 0;
  int down_events = 0;
  int first_valid_cycle = -1;

  always @(negedge clk) begin
    if (rst_n) begin
      if (rx_valid) begin
        if (first_valid_cycle < 0) first_valid_cycle = cyc;
        if (rx_first) begin
          if (in_frame) fail("rx_first inside a frame");
          in_frame   = 1;
          cur.bytes  = {};
          cur.mask   = rx_dir_mask;
          cur.tclass = rx_dir_class;
        end else if (!in_frame) fail("byte outside a frame");
        cur.bytes.push_back(rx_data);
        last_byte_cycle = cyc;
      end
      if (in_frame && (rx_dir_mask !== cur.mask || rx_dir_class !== cur.tclass))
        fail("direction changed within a frame");
      if (rx_end) begin
        if (rx_valid) fail("rx_end with a byte");
        if (!in_frame) fail("rx_end outside a frame");
        cur.status = rx_status;
        in_frame   = 0;
        injected.push_back(cur);
      end
      if (irq_host_tx) begin
        host_tx_irqs++;
        if (in_frame) fail("HOST_TX interrupt before the frame was handed over");
      end
      if (irq_host_rx) host_rx_irqs++;
      if (ev_down) down_events++;
    end
  end

  // Register access
  task automatic cfg_access(input bit we, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] data, output bit err);
    int guard = 0;
    @(posedge clk);
    #0.3;
    cfg_req = 1'b1;
    cfg_we = we;
    cfg_addr = addr;
    cfg_wdata = wdata;
    @(posedge clk);
    #0.3;
    cfg_req = 1'b0;
    while (1) begin
      @(negedge clk);
      if (cfg_ack) break;
      if (++guard > 50) begin
        fail($sformatf("no ack for %h", addr));
        break;
      end
    end
    data = cfg_rdata;
    err  = cfg_err;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err,
                    input string what);
    logic [31:0] unused;
    bit err;
    cfg_access(1, addr, data, unused, err);
    if (err !== exp_err)
      fail($sformatf("%s: write %h err %b, expected %b", what, addr, err, exp_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    cfg_access(0, addr, 32'h0, data, err);
    if (err) fail($sformatf("read %h returned an error", addr));
  endtask

  function automatic logic [31:0] ctrl_word(logic [14:0] mask, logic [2:0] tclass, int len);
    return {12'(len), 1'b0, tclass, 1'b0, mask};
  endfunction

  // Software side of injection
  task automatic write_frame(byte unsigned frame[$], logic [14:0] mask, logic [2:0] tclass);
    int words = (frame.size() + 3) / 4;
    logic [31:0] status;
    wr(TX_CTRL, ctrl_word(mask, tclass, frame.size()), 0, "HOST_TX_CTRL");
    rd(TX_STATUS, status);
    if (status !== 32'h1) fail("HOST_TX_STATUS not busy after HOST_TX_CTRL");
    for (int w = 0; w < words; w++) begin
      logic [31:0] word = '0;
      for (int b = 0; b < 4; b++) if (4 * w + b < frame.size()) word[8*b+:8] = frame[4*w+b];
      // a stray HOST_TX_CTRL while loading is refused
      if (w == words / 2 && $urandom_range(0, 3) == 0)
        wr(TX_CTRL, ctrl_word(15'h7FFF, 3'd7, 100), 1, "CTRL while loading");
      wr(TX_DATA, word, 0, "HOST_TX_DATA");
    end
  endtask

  function automatic void random_frame(ref byte unsigned frame[$], input int len);
    frame = {};
    for (int i = 0; i < len; i++) frame.push_back(8'($urandom));
  endfunction

  task automatic wait_injected(int count);
    int guard = 0;
    while (injected.size() < count && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    if (injected.size() < count) fail("injected frame never arrived");
  endtask

  task automatic check_injected(byte unsigned frame[$], logic [14:0] mask, logic [2:0] tclass,
                                string what, input logic [4:0] end_status = RSN_OK);
    inj_t got;
    byte unsigned exp[$];
    logic [31:0] status;
    exp = frame;
    append_fcs(exp);
    wait_injected(1);
    if (injected.size() == 0) return;
    got = injected.pop_front();
    if (got.mask !== mask || got.tclass !== tclass)
      fail($sformatf(
           "%s: direction %h/%0d, expected %h/%0d", what, got.mask, got.tclass, mask, tclass));
    if (got.status !== end_status)
      fail($sformatf("%s: rx_status %0d at the end, expected %0d", what, got.status, end_status));
    if (got.bytes.size() != exp.size())
      fail($sformatf("%s: %0d bytes, expected %0d", what, got.bytes.size(), exp.size()));
    else
      foreach (exp[i])
        if (got.bytes[i] !== exp[i]) begin
          fail($sformatf("%s: byte %0d is %h, expected %h", what, i, got.bytes[i], exp[i]));
          break;
        end
    repeat (3) @(negedge clk);
    rd(TX_STATUS, status);
    if (status !== 32'h0) fail($sformatf("%s: HOST_TX_STATUS still busy", what));
  endtask

  // Reader stream: frames offered to the extraction buffer
  typedef struct {
    byte unsigned bytes[$];
    logic [3:0]   inport;
  } ext_t;

  ext_t ext_queue[$];
  int ext_taken_frames = 0;
  int ext_pos = 0;
  int gap_pct = 30;
  bit ext_take;

  always @(negedge clk) ext_take = tx_valid && tx_ready;

  always @(posedge clk) begin
    #0.2;
    if (ext_take) begin
      ext_pos++;
      if (ext_pos == ext_queue[0].bytes.size()) begin
        void'(ext_queue.pop_front());
        ext_pos = 0;
        ext_taken_frames++;
      end
      tx_valid = 1'b0;
    end
    ext_take = 0;
    if (!tx_valid && ext_queue.size() != 0 && $urandom_range(0, 99) >= gap_pct) begin
      tx_valid  = 1'b1;
      tx_data   = ext_queue[0].bytes[ext_pos];
      tx_first  = (ext_pos == 0);
      tx_last   = (ext_pos == ext_queue[0].bytes.size() - 1);
      tx_inport = ext_queue[0].inport;
    end
  end

  // Software side of extraction; reads whole words and checks the zero fill past the end
  task automatic read_extracted(ext_t exp, int read_words, string what);
    logic [31:0] status;
    logic [31:0] word;
    int len = exp.bytes.size();
    int guard = 0;
    do begin
      rd(RX_STATUS, status);
      guard++;
    end while (!status[0] && guard < 2000);
    if (!status[0]) begin
      fail({what, ": frame never became ready"});
      return;
    end
    if (status[14:4] != len || status[19:16] != exp.inport || status[31:20] != 0 || status[3:1] != 0 || status[15] != 0)
      fail($sformatf(
           "%s: HOST_RX_STATUS %h, expected length %0d port %0d", what, status, len, exp.inport));
    for (int w = 0; w < read_words; w++) begin
      logic [31:0] exp_word = '0;
      for (int b = 0; b < 4; b++) if (4 * w + b < len) exp_word[8*b+:8] = exp.bytes[4*w+b];
      rd(RX_DATA, word);
      if (word !== exp_word) begin
        fail($sformatf("%s: word %0d is %h, expected %h", what, w, word, exp_word));
        break;
      end
    end
  endtask

  task automatic make_ext(ref ext_t e, input int len, input logic [3:0] inport);
    random_frame(e.bytes, len - 4);
    append_fcs(e.bytes);
    e.inport = inport;
  endtask

  // A pop written in the same cycle as the last byte of the next frame is taken
  task automatic pop_on_last_byte(string what);
    int guard = 0;
    bit err;
    do begin
      @(posedge clk);
      #0.25;
      guard++;
    end while (!(tx_valid && tx_last && tx_ready) && guard < 5000);
    if (guard >= 5000) begin
      fail({what, ": last byte never offered"});
      return;
    end
    #0.05;
    cfg_req = 1'b1;
    cfg_we = 1'b1;
    cfg_addr = RX_POP;
    cfg_wdata = 32'h0;
    @(posedge clk);
    #0.3;
    cfg_req = 1'b0;
    guard   = 0;
    while (!cfg_ack && guard < 50) begin
      @(negedge clk);
      guard++;
    end
    err = cfg_err;
    if (err) fail({what, ": HOST_RX_POP returned an error"});
  endtask

  byte unsigned frame[$];
  logic [31:0] data;
  bit err;

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Nothing is injected before the init walk ends
    random_frame(frame, 60);
    write_frame(frame, 15'h0003, 3'd5);
    repeat (300) @(negedge clk);
    if (first_valid_cycle >= 0) fail("frame injected before init_done");
    if (tx_ready) fail("extraction ready before init_done");
    init_done = 1'b1;
    check_injected(frame, 15'h0003, 3'd5, "frame held for init");

    // Register errors and read-only registers
    wr(TX_STATUS, 32'h1, 1, "write HOST_TX_STATUS");
    wr(RX_STATUS, 32'h1, 1, "write HOST_RX_STATUS");
    wr(RX_DATA, 32'h1, 1, "write HOST_RX_DATA");
    wr(12'h00C, 32'h1, 1, "write unmapped 0x00C");
    wr(12'h01C, 32'h1, 1, "write unmapped 0x01C");
    cfg_access(0, 12'h020, 32'h0, data, err);
    if (!err) fail("read unmapped 0x020 without error");
    cfg_access(0, 12'hFFC, 32'h0, data, err);
    if (!err) fail("read unmapped 0xFFC without error");
    wr(TX_DATA, 32'h1, 1, "HOST_TX_DATA without a frame");
    wr(TX_CTRL, ctrl_word(15'h1, 3'd0, 59), 1, "length 59");
    wr(TX_CTRL, ctrl_word(15'h1, 3'd0, 1519), 1, "length 1519");
    wr(TX_CTRL, ctrl_word(15'h1, 3'd0, 0), 1, "length 0");
    wr(TX_CTRL, 32'hFFFF_FFFF, 1, "length 4095");
    rd(TX_STATUS, data);
    if (data !== 32'h0) fail("refused HOST_TX_CTRL left the port busy");
    if (injected.size() != 0) fail("a refused frame was injected");
    rd(TX_CTRL, data);
    rd(RX_POP, data);

    // Injection of every length class
    for (int i = 0; i < 12; i++) begin
      automatic int lens[12] = '{60, 61, 62, 63, 64, 65, 127, 128, 129, 1514, 1517, 1518};
      automatic logic [14:0] mask = 15'($urandom);
      automatic logic [2:0] tclass = 3'($urandom);
      random_frame(frame, lens[i]);
      write_frame(frame, mask, tclass);
      // one data word too many is refused once the frame is complete
      if (i % 3 == 0) wr(TX_DATA, 32'hFFFF_FFFF, 1, "extra HOST_TX_DATA");
      if (i % 3 == 1) wr(TX_CTRL, ctrl_word(15'h1, 3'd1, 64), 1, "CTRL while injecting");
      check_injected(frame, mask, tclass, $sformatf("injected length %0d", lens[i]));
    end
    for (int n = 0; n < 20; n++) begin
      automatic logic [14:0] mask = 15'($urandom);
      automatic logic [ 2:0] tclass = 3'($urandom);
      random_frame(frame, $urandom_range(60, 1518));
      write_frame(frame, mask, tclass);
      check_injected(frame, mask, tclass, $sformatf("random injection %0d", n));
    end
    repeat (5) @(negedge clk);
    if (host_tx_irqs != 33) fail($sformatf("%0d HOST_TX interrupts for 33 frames", host_tx_irqs));

    // Event slots: with the frame-end pipeline stalled, two frames fill the writer's end-event
    // slots, and the third waits in the host port, busy, until one frees. Without the wait the
    // writer would have no slot for the third frame's end and would lose its cells.
    begin
      byte unsigned held[3][$];
      int events_before;
      logic [31:0] status;
      repeat (200) @(negedge clk);
      if (ev_lens.size() != 33) fail($sformatf("%0d end events for 33 frames", ev_lens.size()));
      events_before = ev_lens.size();
      fe_ready = 1'b0;
      for (int k = 0; k < 3; k++) begin
        random_frame(held[k], 60 + 17 * k);
        write_frame(held[k], 15'h0001 << k, 3'(k));
        if (k < 2) check_injected(held[k], 15'h0001 << k, 3'(k), "frame into a free slot");
      end
      repeat (2000) @(negedge clk);
      if (injected.size() != 0) fail("third frame injected while both event slots were held");
      rd(TX_STATUS, status);
      if (status !== 32'h1) fail("HOST_TX_STATUS not busy while waiting for an event slot");
      wr(TX_CTRL, ctrl_word(15'h1, 3'd0, 64), 1, "CTRL while waiting for an event slot");
      if (ev_lens.size() != events_before) fail("end event taken while the pipeline was stalled");
      fe_ready = 1'b1;
      check_injected(held[2], 15'h0004, 3'd2, "frame that waited for a slot");
      repeat (200) @(negedge clk);
      if (ev_lens.size() != events_before + 3)
        fail($sformatf("%0d end events for 3 frames", ev_lens.size() - events_before));
      else
        for (int k = 0; k < 3; k++)
        if (ev_lens[events_before+k] != 64 + 17 * k)
          fail($sformatf(
               "end event %0d has %0d bytes, expected %0d", k, ev_lens[events_before+k], 64 + 17 * k
               ));
      foreach (ev_statuses[k])
      if (ev_statuses[k] != RSN_OK)
        fail($sformatf("end event %0d has status %0d", k, ev_statuses[k]));
    end

    // Receive enable of port 14: a frame takes the enable of its HOST_TX_CTRL write. One started
    // while receive is disabled is still streamed whole and ends with RX_DISABLED, whatever the
    // enable is by its last data word.
    begin
      byte unsigned frames[4][$];
      bit enable_at_ctrl[4] = '{0, 0, 0, 1};
      int events_before;
      int irqs_before;
      events_before = ev_lens.size();
      irqs_before   = host_tx_irqs;
      for (int k = 0; k < 4; k++) begin
        random_frame(frames[k], 60 + 31 * k);
        cfg_rx_enable = enable_at_ctrl[k];
        fork
          write_frame(frames[k], 15'h1000, 3'd1);
          begin
            // turn the enable over while the data words are written
            if (k >= 2) begin
              repeat (40) @(negedge clk);
              cfg_rx_enable = !enable_at_ctrl[k];
            end
          end
        join
        check_injected(frames[k], 15'h1000, 3'd1, $sformatf(
                       "injection %0d with receive enable %0d", k, enable_at_ctrl[k]),
                       enable_at_ctrl[k] ? RSN_OK : RSN_RX_DISABLED);
      end
      cfg_rx_enable = 1'b1;
      repeat (200) @(negedge clk);
      if (ev_lens.size() != events_before + 4)
        fail($sformatf("%0d end events for 4 frames", ev_lens.size() - events_before));
      else
        for (int k = 0; k < 4; k++) begin
          automatic logic [4:0] want = enable_at_ctrl[k] ? RSN_OK : RSN_RX_DISABLED;
          if (ev_statuses[events_before+k] != want || ev_lens[events_before+k] != 64 + 31 * k)
            fail($sformatf(
                 "end event %0d: status %0d, %0d bytes, expected %0d, %0d bytes",
                 k,
                 ev_statuses[events_before+k],
                 ev_lens[events_before+k],
                 want,
                 64 + 31 * k
                 ));
        end
      if (host_tx_irqs != irqs_before + 4)
        fail($sformatf("%0d HOST_TX interrupts for 4 frames", host_tx_irqs - irqs_before));
    end

    // Extraction: a frame waits in its queue while the buffer is full
    begin
      ext_t e1;
      ext_t e2;
      ext_t e3;
      logic [31:0] status;
      make_ext(e1, 64, 4'd3);
      make_ext(e2, 1522, 4'd12);
      make_ext(e3, 65, 4'd0);
      ext_queue.push_back(e1);
      ext_queue.push_back(e2);
      ext_queue.push_back(e3);
      read_extracted(e1, 18, "first extracted frame");
      repeat (200) @(negedge clk);
      if (ext_taken_frames != 1 || ext_pos != 0)
        fail("second frame entered while the first waited");
      if (tx_ready) fail("tx_ready high while a frame waits");
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP");
      read_extracted(e2, 383, "1522-byte frame");
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP");
      // pop in the middle of a frame discards the rest
      read_extracted(e3, 5, "partly read frame");
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP");
      repeat (10) @(negedge clk);
      rd(RX_STATUS, status);
      if (status[0]) fail("frame ready after the last pop");
      rd(RX_DATA, data);
      if (data !== 32'h0) fail("HOST_RX_DATA not 0 with no frame");
    end
    for (int n = 0; n < 25; n++) begin
      automatic ext_t e;
      make_ext(e, $urandom_range(64, 1522), 4'($urandom_range(0, 13)));
      gap_pct = (n % 2) ? 0 : 60;
      ext_queue.push_back(e);
      read_extracted(e, (e.bytes.size() + 3) / 4 + 1, $sformatf("random extraction %0d", n));
      if (crc32(e.bytes) != 32'h2144_DF1C) fail("test frame without a good FCS");
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP");
    end
    repeat (5) @(negedge clk);
    if (host_rx_irqs != 28) fail($sformatf("%0d HOST_RX interrupts for 28 frames", host_rx_irqs));

    // Pops while no frame is ready: the frame being collected stays whole
    begin
      automatic ext_t e;
      logic [31:0] status;
      make_ext(e, 1522, 4'd7);
      gap_pct = 80;
      ext_queue.push_back(e);
      while (ext_pos < 300) @(negedge clk);
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP while collecting");
      rd(RX_STATUS, status);
      if (status !== 32'h0) fail($sformatf("HOST_RX_STATUS %h while collecting", status));
      while (ext_pos < 900) @(negedge clk);
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP while collecting");
      read_extracted(e, (e.bytes.size() + 3) / 4, "frame collected across pops");
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP");
    end
    for (int n = 0; n < 6; n++) begin
      automatic ext_t e;
      make_ext(e, 64 + 37 * n, 4'(n));
      gap_pct = (n % 2) ? 0 : 50;
      ext_queue.push_back(e);
      pop_on_last_byte($sformatf("pop on the last byte %0d", n));
      read_extracted(e, (e.bytes.size() + 3) / 4, $sformatf("frame completed under a pop %0d", n));
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP");
    end
    repeat (5) @(negedge clk);
    if (host_rx_irqs != 35) fail($sformatf("%0d HOST_RX interrupts for 35 frames", host_rx_irqs));
    if (down_events != 0) fail($sformatf("%0d frames abandoned with the port up", down_events));

    // Transmit disable takes the port down. The ready frame is abandoned, every frame the reader
    // offers is taken and dropped, and each frame counts once.
    begin
      ext_t e;
      ext_t dropped[3];
      logic [31:0] status;
      int taken_before;
      gap_pct = 30;
      make_ext(e, 200, 4'd12);
      ext_queue.push_back(e);
      read_extracted(e, 3, "frame ready before the port goes down");
      cfg_tx_enable = 1'b0;
      repeat (3) @(negedge clk);
      if (!sts_port_down) fail("sts_port_down low with transmit disabled");
      if (sts_rx_ready) fail("frame still ready with the port down");
      if (down_events != 1)
        fail($sformatf("%0d abandon events for the ready frame, expected 1", down_events));
      rd(RX_STATUS, status);
      if (status !== 32'h0) fail($sformatf("HOST_RX_STATUS %h after the port went down", status));
      rd(RX_DATA, data);
      if (data !== 32'h0) fail($sformatf("HOST_RX_DATA %h after the port went down", data));
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP with the port down");

      // frames offered while down leave the reader whole and never become ready
      taken_before = ext_taken_frames;
      for (int k = 0; k < 3; k++) begin
        make_ext(dropped[k], 64 + 700 * k, 4'(k));
        ext_queue.push_back(dropped[k]);
      end
      while (ext_queue.size() != 0) @(negedge clk);
      repeat (5) @(negedge clk);
      if (ext_taken_frames != taken_before + 3) fail("frames offered while down were not taken");
      if (down_events != 4)
        fail($sformatf("%0d abandon events after 3 frames taken while down, expected 4", down_events
             ));
      if (host_rx_irqs != 36) fail("HOST_RX interrupt for a frame taken while down");
      rd(RX_STATUS, status);
      if (status !== 32'h0) fail($sformatf("HOST_RX_STATUS %h with the port down", status));

      // a frame cut in the middle is dropped to its end even after the port comes back up
      cfg_tx_enable = 1'b1;
      gap_pct = 80;
      make_ext(e, 1522, 4'd13);
      ext_queue.push_back(e);
      while (ext_pos < 300) @(negedge clk);
      cfg_tx_enable = 1'b0;
      repeat (4) @(negedge clk);
      cfg_tx_enable = 1'b1;
      while (ext_queue.size() != 0) @(negedge clk);
      repeat (5) @(negedge clk);
      if (down_events != 5)
        fail($sformatf("%0d abandon events after a cut frame, expected 5", down_events));
      if (sts_rx_ready) fail("rest of a cut frame made ready");

      // the port is up again, so the next frame is extracted whole
      gap_pct = 30;
      make_ext(e, 333, 4'd5);
      ext_queue.push_back(e);
      read_extracted(e, (e.bytes.size() + 3) / 4 + 1, "frame after the port came back up");
      wr(RX_POP, 32'h0, 0, "HOST_RX_POP");
      repeat (5) @(negedge clk);
      if (host_rx_irqs != 37) fail($sformatf("%0d HOST_RX interrupts for 37 frames", host_rx_irqs));
      if (down_events != 5) fail("abandon event with the port up");
      if (sts_port_down) fail("sts_port_down high with transmit enabled");
    end

    if (errors == 0) begin
      $display("TEST PASSED: host");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #5ms;
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
