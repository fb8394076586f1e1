// Unit testbench for icn_bqm with behavioural writers, readers and frame-end pipeline. Client c
// below 15 is port c's express writer or reader, client 15 + p the preemptable one of port p.
`timescale 1ns / 1ps

module tb_bqm #(
    parameter int BUF_CELLS = 1536,
    parameter int NUM_DESC  = 2048
);

  `include "icn_params.vh"
  `include "icn_reg_map.vh"
  `include "icn_mib_map.vh"
  `include "icn_drop_reasons.vh"

  localparam int NP = 15;
  localparam int NC = 29;
  localparam int NQ = 120;
  localparam int CELLS = BUF_CELLS;
  localparam int DESCS = NUM_DESC;
  localparam int INIT_FREE = CELLS - 1;
  localparam int WAIT_MAX = 20000;
  // QUEUE_MAX_SDU of queue q at this offset + 4q, from the interface specification
  localparam int REG_QUEUE_MAX_SDU = 12'h800;

  // Clock, reset and DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  wire               init_done;

  logic              wr_req_a       [NC];
  logic [      14:0] wr_addr_a      [NC];
  logic [      63:0] wr_data_a      [NC];
  logic              rd_req_a       [NC];
  logic [      14:0] rd_addr_a      [NC];
  logic              alloc_req_a    [NC];
  logic              lw_req_a       [NC];
  logic [      10:0] lw_cell_a      [NC];
  logic [      10:0] lw_next_a      [NC];
  logic              lr_req_a       [NC];
  logic [      10:0] lr_cell_a      [NC];
  logic              rfi_req_a      [NC];
  logic [      10:0] rfi_cell_a     [NC];
  logic              deq_valid_a    [NC];
  logic [       2:0] deq_class_a    [NC];
  logic              rel_valid_a    [NC];
  logic [      10:0] rel_head_a     [NC];

  wire  [      28:0] wr_buf_req;
  wire  [ 29*15-1:0] wr_buf_addr;
  wire  [ 29*64-1:0] wr_buf_wdata;
  wire  [      28:0] wr_buf_gnt;
  wire  [      28:0] rd_buf_req;
  wire  [ 29*15-1:0] rd_buf_addr;
  wire  [      28:0] rd_buf_gnt;
  wire  [      28:0] rd_buf_rvalid;
  logic              hdr_buf_req;
  logic [      14:0] hdr_buf_addr;
  wire               hdr_buf_gnt;
  wire               hdr_buf_rvalid;
  wire  [      63:0] buf_rdata;
  wire  [      28:0] alloc_req;
  wire  [      28:0] alloc_gnt;
  wire  [      10:0] alloc_cell;
  wire  [      28:0] link_wr_req;
  wire  [ 29*11-1:0] link_wr_cell;
  wire  [ 29*11-1:0] link_wr_next;
  wire  [      28:0] link_wr_gnt;
  wire  [      28:0] link_rd_req;
  wire  [ 29*11-1:0] link_rd_cell;
  wire  [      28:0] link_rd_gnt;
  wire  [      28:0] link_rd_rvalid;
  wire  [      10:0] link_rd_next;
  logic              fi_hdr_valid;
  wire               fi_hdr_ready;
  logic [      10:0] fi_hdr_cell;
  logic [      61:0] fi_hdr_data;
  logic              fe_fi_req;
  logic [      10:0] fe_fi_cell;
  wire               fe_fi_gnt;
  wire               fe_fi_rvalid;
  wire  [      28:0] rd_fi_req;
  wire  [ 29*11-1:0] rd_fi_cell;
  wire  [      28:0] rd_fi_gnt;
  wire  [      28:0] rd_fi_rvalid;
  wire  [      61:0] fi_rd_hdr;
  wire  [      10:0] fi_rd_len;
  logic              adm_valid;
  wire               adm_ready;
  logic [      14:0] adm_mask;
  logic [       2:0] adm_class;
  logic [       3:0] adm_cells;
  logic [      10:0] adm_len;
  wire               adm_rvalid;
  wire  [      14:0] adm_accept;
  wire  [      14:0] adm_nodesc;
  wire  [      14:0] adm_maxsdu;
  logic              enq_valid;
  wire               enq_ready;
  logic [      10:0] enq_head;
  logic [      10:0] enq_tail;
  logic [      10:0] enq_len;
  logic [       2:0] enq_class;
  logic [      14:0] enq_mask;
  logic              free_valid;
  wire               free_ready;
  logic [      10:0] free_head;
  logic [      10:0] free_tail;
  logic [       3:0] free_cells;
  wire  [     119:0] q_nonempty;
  wire  [120*11-1:0] q_head_len;
  wire  [     119:0] q_head_valid;
  wire  [      28:0] deq_valid;
  wire  [  29*3-1:0] deq_class;
  wire  [      28:0] deq_ready;
  wire  [      28:0] deq_rvalid;
  wire               deq_empty;
  wire  [      10:0] deq_head;
  wire  [      28:0] rel_valid;
  wire  [ 29*11-1:0] rel_head;
  wire  [      28:0] rel_ready;
  logic [      14:0] flush_port;
  logic              cfg_req;
  logic              cfg_we;
  logic [      11:0] cfg_addr;
  logic [      31:0] cfg_wdata;
  wire               cfg_ack;
  wire  [      31:0] cfg_rdata;
  wire               cfg_err;
  wire               mib_valid;
  logic              mib_ready;
  wire  [       3:0] mib_port;
  wire  [       5:0] mib_counter;
  wire  [      15:0] mib_octets;

  for (genvar p = 0; p < NC; p++) begin : g_flat
    assign wr_buf_req[p]          = wr_req_a[p];
    assign wr_buf_addr[15*p+:15]  = wr_addr_a[p];
    assign wr_buf_wdata[64*p+:64] = wr_data_a[p];
    assign rd_buf_req[p]          = rd_req_a[p];
    assign rd_buf_addr[15*p+:15]  = rd_addr_a[p];
    assign alloc_req[p]           = alloc_req_a[p];
    assign link_wr_req[p]         = lw_req_a[p];
    assign link_wr_cell[11*p+:11] = lw_cell_a[p];
    assign link_wr_next[11*p+:11] = lw_next_a[p];
    assign link_rd_req[p]         = lr_req_a[p];
    assign link_rd_cell[11*p+:11] = lr_cell_a[p];
    assign rd_fi_req[p]           = rfi_req_a[p];
    assign rd_fi_cell[11*p+:11]   = rfi_cell_a[p];
    assign deq_valid[p]           = deq_valid_a[p];
    assign deq_class[3*p+:3]      = deq_class_a[p];
    assign rel_valid[p]           = rel_valid_a[p];
    assign rel_head[11*p+:11]     = rel_head_a[p];
  end

  icn_bqm #(
      .BUF_CELLS(CELLS),
      .NUM_DESC (DESCS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .wr_buf_req    (wr_buf_req),
      .wr_buf_addr   (wr_buf_addr),
      .wr_buf_wdata  (wr_buf_wdata),
      .wr_buf_gnt    (wr_buf_gnt),
      .rd_buf_req    (rd_buf_req),
      .rd_buf_addr   (rd_buf_addr),
      .rd_buf_gnt    (rd_buf_gnt),
      .rd_buf_rvalid (rd_buf_rvalid),
      .hdr_buf_req   (hdr_buf_req),
      .hdr_buf_addr  (hdr_buf_addr),
      .hdr_buf_gnt   (hdr_buf_gnt),
      .hdr_buf_rvalid(hdr_buf_rvalid),
      .buf_rdata     (buf_rdata),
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
      .fi_hdr_valid  (fi_hdr_valid),
      .fi_hdr_ready  (fi_hdr_ready),
      .fi_hdr_cell   (fi_hdr_cell),
      .fi_hdr_data   (fi_hdr_data),
      .fe_fi_req     (fe_fi_req),
      .fe_fi_cell    (fe_fi_cell),
      .fe_fi_gnt     (fe_fi_gnt),
      .fe_fi_rvalid  (fe_fi_rvalid),
      .rd_fi_req     (rd_fi_req),
      .rd_fi_cell    (rd_fi_cell),
      .rd_fi_gnt     (rd_fi_gnt),
      .rd_fi_rvalid  (rd_fi_rvalid),
      .fi_rd_hdr     (fi_rd_hdr),
      .fi_rd_len     (fi_rd_len),
      .adm_valid     (adm_valid),
      .adm_ready     (adm_ready),
      .adm_mask      (adm_mask),
      .adm_class     (adm_class),
      .adm_cells     (adm_cells),
      .adm_len       (adm_len),
      .adm_rvalid    (adm_rvalid),
      .adm_accept    (adm_accept),
      .adm_nodesc    (adm_nodesc),
      .adm_maxsdu    (adm_maxsdu),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq_head      (enq_head),
      .enq_tail      (enq_tail),
      .enq_len       (enq_len),
      .enq_class     (enq_class),
      .enq_mask      (enq_mask),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_head     (free_head),
      .free_tail     (free_tail),
      .free_cells    (free_cells),
      .q_nonempty    (q_nonempty),
      .q_head_len    (q_head_len),
      .q_head_valid  (q_head_valid),
      .deq_valid     (deq_valid),
      .deq_class     (deq_class),
      .deq_ready     (deq_ready),
      .deq_rvalid    (deq_rvalid),
      .deq_empty     (deq_empty),
      .deq_head      (deq_head),
      .rel_valid     (rel_valid),
      .rel_head      (rel_head),
      .rel_ready     (rel_ready),
      .flush_port    (flush_port),
      .cfg_req       (cfg_req),
      .cfg_we        (cfg_we),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ack       (cfg_ack),
      .cfg_rdata     (cfg_rdata),
      .cfg_err       (cfg_err),
      .mib_valid     (mib_valid),
      .mib_ready     (mib_ready),
      .mib_port      (mib_port),
      .mib_counter   (mib_counter),
      .mib_octets    (mib_octets)
  );

  // Reference model
  class Frame;
    int          id;
    int          port;
    int          len;
    int          ncells;
    int          cells  [$];
    logic [61:0] hdr;
    logic [14:0] mask;
    int          cls;
    int          copies;
    int          seen;
  endclass

  Frame     frames                   [int];
  int       qexp                     [NQ]                   [$];
  int       next_id = 1;
  int       model_free;
  int       frames_done;
  int       copies_out;
  int       mib_events               [NP];
  bit       reader_on                [NC];
  bit       reader_busy              [NC];
  int       deq_empties;
  int       head_checks;

  // configuration as written
  int       cfg_cell_reserve = 16;
  int       cfg_desc_reserve = 64;
  int       cfg_desc_classes = 8'hC0;
  int       cfg_frame_limit = 256;
  int       cfg_class_limit          [ 8] = '{default: 256};
  int       cfg_max_sdu              [NQ] = '{default: 0};

  semaphore hdr_sem = new(1);
  semaphore fe_sem = new(1);
  semaphore adm_sem = new(1);
  semaphore cfg_sem = new(1);

  function automatic void fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endfunction

  // port of a buffer client
  function automatic int client_port(int c);
    return (c < NP) ? c : c - NP;
  endfunction

  function automatic logic [63:0] pattern(int id, int cell_idx, int word);
    return {id[15:0], cell_idx[7:0], word[7:0], 32'h5A3C_0000 ^ (id * 32'h9E37_79B9)};
  endfunction

  // words of cell cell_idx that hold bytes of a frame of len bytes
  function automatic int cell_words(int len, int cell_idx);
    int left = len - ICN_CELL_BYTES * cell_idx;
    int words = (left + ICN_WORD_BYTES - 1) / ICN_WORD_BYTES;
    return (words > ICN_CELL_WORDS) ? ICN_CELL_WORDS : words;
  endfunction

  function automatic int queue_cells(int q);
    int sum = 0;
    for (int i = 0; i < qexp[q].size(); i++) sum += frames[qexp[q][i]].ncells;
    return sum;
  endfunction

  function automatic int queued_copies();
    int sum = 0;
    for (int q = 0; q < NQ; q++) sum += qexp[q].size();
    return sum;
  endfunction

  // Handshake tasks
  task automatic buf_write(int p, int cell_no, int word, logic [63:0] data);
    int n = 0;
    @(negedge clk);
    wr_req_a[p]  = 1'b1;
    wr_addr_a[p] = {cell_no[10:0], word[3:0]};
    wr_data_a[p] = data;
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("buffer write grant");
    end while (!(wr_req_a[p] && wr_buf_gnt[p]));
    wr_req_a[p] <= 1'b0;
  endtask

  task automatic buf_read(int p, int cell_no, int word, output logic [63:0] data);
    int n = 0;
    @(negedge clk);
    rd_req_a[p]  = 1'b1;
    rd_addr_a[p] = {cell_no[10:0], word[3:0]};
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("buffer read grant");
    end while (!(rd_req_a[p] && rd_buf_gnt[p]));
    rd_req_a[p] <= 1'b0;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (!rd_buf_rvalid[p] && n < 10);
    if (n != ICN_BUF_RD_LAT) fail($sformatf("reader %0d buffer read latency %0d", p, n));
    data = buf_rdata;
  endtask

  task automatic hdr_read(int cell_no, int word, output logic [63:0] data);
    int n = 0;
    @(negedge clk);
    hdr_buf_req  = 1'b1;
    hdr_buf_addr = {cell_no[10:0], word[3:0]};
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("header read grant");
    end while (!(hdr_buf_req && hdr_buf_gnt));
    hdr_buf_req <= 1'b0;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (!hdr_buf_rvalid && n < 10);
    if (n != ICN_BUF_RD_LAT) fail($sformatf("header read latency %0d", n));
    data = buf_rdata;
  endtask

  // returns -1 when nothing is granted within limit cycles
  task automatic alloc(int p, int limit, output int cell_no);
    int n = 0;
    @(negedge clk);
    alloc_req_a[p] = 1'b1;
    do begin
      @(posedge clk);
      n++;
    end while (!alloc_gnt[p] && n < limit);
    alloc_req_a[p] <= 1'b0;
    if (alloc_gnt[p]) begin
      cell_no = alloc_cell;
      model_free--;
    end else begin
      cell_no = -1;
    end
  endtask

  task automatic link_write(int p, int cell_no, int next);
    int n = 0;
    @(negedge clk);
    lw_req_a[p]  = 1'b1;
    lw_cell_a[p] = cell_no[10:0];
    lw_next_a[p] = next[10:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("link write grant");
    end while (!(lw_req_a[p] && link_wr_gnt[p]));
    lw_req_a[p] <= 1'b0;
  endtask

  task automatic link_read(int p, int cell_no, output int next);
    int n = 0;
    @(negedge clk);
    lr_req_a[p]  = 1'b1;
    lr_cell_a[p] = cell_no[10:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("link read grant");
    end while (!(lr_req_a[p] && link_rd_gnt[p]));
    lr_req_a[p] <= 1'b0;
    n = 0;
    do begin
      @(posedge clk);
      if (++n > 100) fail("link read answer");
    end while (!link_rd_rvalid[p]);
    next = link_rd_next;
  endtask

  task automatic fi_write(int cell_no, logic [61:0] hdr);
    int n = 0;
    @(negedge clk);
    fi_hdr_valid = 1'b1;
    fi_hdr_cell  = cell_no[10:0];
    fi_hdr_data  = hdr;
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("frame info write");
    end while (!(fi_hdr_valid && fi_hdr_ready));
    fi_hdr_valid <= 1'b0;
  endtask

  task automatic fe_read(int cell_no, output logic [61:0] hdr);
    int n = 0;
    @(negedge clk);
    fe_fi_req  = 1'b1;
    fe_fi_cell = cell_no[10:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("frame-end info grant");
    end while (!(fe_fi_req && fe_fi_gnt));
    fe_fi_req <= 1'b0;
    n = 0;
    do begin
      @(posedge clk);
      if (++n > 100) fail("frame-end info answer");
    end while (!fe_fi_rvalid);
    hdr = fi_rd_hdr;
  endtask

  task automatic rd_fi_read(int p, int cell_no, output logic [61:0] hdr, output int len);
    int n = 0;
    @(negedge clk);
    rfi_req_a[p]  = 1'b1;
    rfi_cell_a[p] = cell_no[10:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("reader info grant");
    end while (!(rfi_req_a[p] && rd_fi_gnt[p]));
    rfi_req_a[p] <= 1'b0;
    n = 0;
    do begin
      @(posedge clk);
      if (++n > 100) fail("reader info answer");
    end while (!rd_fi_rvalid[p]);
    hdr = fi_rd_hdr;
    len = fi_rd_len;
  endtask

  task automatic admit(logic [14:0] mask, int cls, int ncells, int len, output logic [14:0] accept,
                       output logic [14:0] nodesc, output logic [14:0] maxsdu);
    int n = 0;
    @(negedge clk);
    adm_valid = 1'b1;
    adm_mask  = mask;
    adm_class = cls[2:0];
    adm_cells = ncells[3:0];
    adm_len   = len[10:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("admission ready");
    end while (!(adm_valid && adm_ready));
    adm_valid <= 1'b0;
    n = 0;
    do begin
      @(posedge clk);
      if (++n > 100) fail("admission answer");
    end while (!adm_rvalid);
    accept = adm_accept;
    nodesc = adm_nodesc;
    maxsdu = adm_maxsdu;
  endtask

  task automatic enqueue(Frame f, logic [14:0] mask, int cls);
    int n = 0;
    @(negedge clk);
    enq_valid = 1'b1;
    enq_head  = f.cells[0];
    enq_tail  = f.cells[$];
    enq_len   = f.len[10:0];
    enq_class = cls[2:0];
    enq_mask  = mask;
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("enqueue ready");
    end while (!(enq_valid && enq_ready));
    enq_valid <= 1'b0;
  endtask

  task automatic free_chain(int head, int tail, int ncells);
    int n = 0;
    @(negedge clk);
    free_valid = 1'b1;
    free_head  = head[10:0];
    free_tail  = tail[10:0];
    free_cells = ncells[3:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("free ready");
    end while (!(free_valid && free_ready));
    free_valid <= 1'b0;
    model_free += ncells;
  endtask

  task automatic dequeue(int p, int cls, output bit empty, output int head);
    int n = 0;
    @(negedge clk);
    deq_valid_a[p] = 1'b1;
    deq_class_a[p] = cls[2:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("dequeue ready");
    end while (!(deq_valid_a[p] && deq_ready[p]));
    deq_valid_a[p] <= 1'b0;
    n = 0;
    do begin
      @(posedge clk);
      if (++n > 100) fail("dequeue answer");
    end while (!deq_rvalid[p]);
    empty = deq_empty;
    head  = deq_head;
  endtask

  task automatic release_frame(int p, int head);
    int n = 0;
    @(negedge clk);
    rel_valid_a[p] = 1'b1;
    rel_head_a[p]  = head[10:0];
    do begin
      @(posedge clk);
      if (++n > WAIT_MAX) fail("release ready");
    end while (!(rel_valid_a[p] && rel_ready[p]));
    rel_valid_a[p] <= 1'b0;
  endtask

  task automatic cfg_access(bit we, int addr, int wdata, output int rdata, output bit err);
    int n = 0;
    cfg_sem.get();
    @(negedge clk);
    cfg_req   = 1'b1;
    cfg_we    = we;
    cfg_addr  = addr[11:0];
    cfg_wdata = wdata;
    @(posedge clk);
    cfg_req <= 1'b0;
    do begin
      @(posedge clk);
      if (++n > 100) fail("configuration ack");
    end while (!cfg_ack);
    rdata = cfg_rdata;
    err   = cfg_err;
    cfg_sem.put();
  endtask

  task automatic cfg_write(int addr, int value);
    int rdata;
    bit err;
    cfg_access(1, addr, value, rdata, err);
    if (err) fail($sformatf("write to %03x refused", addr));
  endtask

  task automatic cfg_read(int addr, output int value);
    bit err;
    cfg_access(0, addr, 0, value, err);
    if (err) fail($sformatf("read of %03x refused", addr));
  endtask

  task automatic set_limits(int cell_reserve, int desc_reserve, int desc_classes, int frame_limit,
                            int class_limit);
    cfg_cell_reserve = cell_reserve;
    cfg_desc_reserve = desc_reserve;
    cfg_desc_classes = desc_classes;
    cfg_frame_limit  = frame_limit;
    cfg_write(ICN_REG_BQM_CELL_RESERVE, cell_reserve);
    cfg_write(ICN_REG_BQM_DESC_RESERVE, (desc_classes << 16) | desc_reserve);
    cfg_write(ICN_REG_BQM_FRAME_LIMIT, frame_limit);
    for (int c = 0; c < 8; c++) begin
      cfg_class_limit[c] = class_limit;
      cfg_write(ICN_REG_BQM_CLASS_LIMIT + 4 * c, class_limit);
    end
  endtask

  // Admission expected from the model; exact only while no reader runs
  function automatic void expect_admit(logic [14:0] mask, int cls, int ncells, int len,
                                       output logic [14:0] accept, output logic [14:0] nodesc,
                                       output logic [14:0] maxsdu);
    int avail = DESCS - queued_copies();
    int allow;
    int given = 0;
    if (cfg_desc_classes[cls]) allow = avail;
    else allow = (avail > cfg_desc_reserve) ? avail - cfg_desc_reserve : 0;
    accept = '0;
    nodesc = '0;
    maxsdu = '0;
    for (int p = 0; p < NP; p++) begin
      int q = p * 8 + cls;
      bit pass;
      if (!mask[p]) continue;
      if (cfg_max_sdu[q] != 0 && len > cfg_max_sdu[q]) begin
        maxsdu[p] = 1'b1;
        continue;
      end
      pass = (queue_cells(q) + ncells <= cfg_class_limit[cls]) &&
          (qexp[q].size() < cfg_frame_limit) && (model_free >= cfg_cell_reserve);
      if (!pass) continue;
      if (given < allow) begin
        accept[p] = 1'b1;
        given++;
      end else begin
        nodesc[p] = 1'b1;
      end
    end
  endfunction

  // Writer and frame-end model: one frame from ingress port p
  // mode 0: enqueue the accepted mask, 1: enqueue part of it, 2: drop the frame events_before
  // admission, 3: check admission exactly against the model
  task automatic send_frame(int p, int len, logic [14:0] mask, int cls, int mode, output Frame f);
    logic [14:0] enq_bits;
    prepare_frame(p, len, mask, cls, mode, f, enq_bits);
    if (mode != 2) finish_frame(f, enq_bits, cls);
  endtask

  // Everything up to the admission answer. Unless the frame is dropped (mode 2), the caller
  // holds the frame-end pipeline and must call finish_frame.
  task automatic prepare_frame(int p, int len, logic [14:0] mask, int cls, int mode, output Frame f,
                               output logic [14:0] enq_bits);
    stage_frame(p, len, mask, cls, f);
    if (mode == 2) begin
      f.copies = 0;
      enq_bits = '0;
      free_chain(f.cells[0], f.cells[$], f.ncells);
      frames_done++;
    end else begin
      admit_frame(f, mode, enq_bits);
    end
  endtask

  // Writer, header pipeline and frame-end read of one frame
  task automatic stage_frame(int p, int len, logic [14:0] mask, int cls, output Frame f);
    logic [63:0] word;
    logic [61:0] hdr;
    int cell_no;

    f = new;
    f.id = next_id++;
    f.port = p;
    f.len = len;
    f.mask = mask;
    f.cls = cls;
    f.ncells = (len + 127) / 128;
    f.hdr = {f.id[13:0], 48'h0};
    f.hdr[47:0] = {16'(len), 17'(mask), 15'(cls)};
    frames[f.id] = f;

    for (int i = 0; i < f.ncells; i++) begin
      alloc(p, WAIT_MAX, cell_no);
      if (cell_no < 0) fail("no cell for a frame");
      f.cells.push_back(cell_no);
    end

    for (int i = 0; i < f.ncells; i++)
      for (int w = 0; w < cell_words(len, i); w++) buf_write(p, f.cells[i], w, pattern(f.id, i, w));
    for (int i = 0; i + 1 < f.ncells; i++) link_write(p, f.cells[i], f.cells[i+1]);

    // header pipeline
    hdr_sem.get();
    for (int w = 0; w < ICN_HDR_WORDS; w++) begin
      hdr_read(f.cells[0], w, word);
      if (word !== pattern(f.id, 0, w))
        fail($sformatf("header read of frame %0d word %0d: %h", f.id, w, word));
    end
    fi_write(f.cells[0], f.hdr);
    hdr_sem.put();

    // frame end
    fe_sem.get();
    fe_read(f.cells[0], hdr);
    fe_sem.put();
    if (hdr !== f.hdr) fail($sformatf("frame-end info of frame %0d", f.id));
  endtask

  // Admission, checked against the model in mode 3. The caller then holds the frame-end
  // pipeline until finish_frame.
  task automatic admit_frame(Frame f, int mode, output logic [14:0] enq_bits);
    logic [14:0] accept, nodesc, maxsdu, exp_accept, exp_nodesc, exp_maxsdu;
    adm_sem.get();
    expect_admit(f.mask, f.cls, f.ncells, f.len, exp_accept, exp_nodesc, exp_maxsdu);
    admit(f.mask, f.cls, f.ncells, f.len, accept, nodesc, maxsdu);
    if ((accept & nodesc) != 0 || ((accept | nodesc) & maxsdu) != 0
        || ((accept | nodesc | maxsdu) & ~f.mask) != 0)
      fail($sformatf("admission answer %h %h %h for mask %h", accept, nodesc, maxsdu, f.mask));
    // rule 5 depends on nothing that moves, so it is exact in every mode
    if (maxsdu !== exp_maxsdu)
      fail($sformatf(
           "frame %0d of %0d bytes: maximum SDU refusals %h, model %h",
           f.id,
           f.len,
           maxsdu,
           exp_maxsdu
           ));
    if (mode == 3 && (accept !== exp_accept || nodesc !== exp_nodesc))
      fail($sformatf(
           "frame %0d admission accept %h nodesc %h, model %h %h (mask %h class %0d cells %0d)",
           f.id,
           accept,
           nodesc,
           exp_accept,
           exp_nodesc,
           f.mask,
           f.cls,
           f.ncells
           ));
    enq_bits = accept;
    if (mode == 1 && accept != 0) begin
      int drop;
      do drop = $urandom_range(0, NP - 1); while (!accept[drop]);
      enq_bits[drop] = 1'b0;
    end
  endtask

  // The enqueue that follows the admission
  task automatic finish_frame(Frame f, logic [14:0] enq_bits, int cls);
    f.copies = $countones(enq_bits);
    for (int e = 0; e < NP; e++) if (enq_bits[e]) qexp[e*8+cls].push_back(f.id);
    enqueue(f, enq_bits, cls);
    adm_sem.put();
    if (f.copies == 0) begin
      model_free += f.ncells;
      frames_done++;
    end
  endtask

  // Reader model: read the frame back, check it and release it
  task automatic read_frame(int p, int cls, int head, bit do_release);
    Frame f;
    logic [63:0] word;
    logic [61:0] hdr;
    int len, next, q;
    q = client_port(p) * 8 + cls;
    if (qexp[q].size() == 0) fail($sformatf("queue %0d gave cell %0d, model is empty", q, head));
    f = frames[qexp[q].pop_front()];
    if (head != f.cells[0])
      fail($sformatf("queue %0d gave cell %0d, frame %0d starts at %0d", q, head, f.id, f.cells[0]
           ));
    rd_fi_read(p, head, hdr, len);
    if (hdr !== f.hdr || len != f.len) fail($sformatf("reader info of frame %0d", f.id));
    for (int i = 0; i < f.ncells; i++) begin
      for (int w = 0; w < cell_words(f.len, i); w++) begin
        buf_read(p, f.cells[i], w, word);
        if (word !== pattern(f.id, i, w))
          fail($sformatf("frame %0d cell %0d word %0d: %h", f.id, i, w, word));
      end
      if (i + 1 < f.ncells) begin
        link_read(p, f.cells[i], next);
        if (next != f.cells[i+1]) fail($sformatf("frame %0d link %0d", f.id, i));
      end
    end
    copies_out++;
    if (do_release) release_frame(p, head);
    if (do_release) note_release(f);
  endtask

  function automatic void note_release(Frame f);
    f.seen++;
    if (f.seen > f.copies) fail($sformatf("frame %0d released too often", f.id));
    if (f.seen == f.copies) begin
      model_free += f.ncells;
      frames_done++;
    end
  endfunction

  // On a line port the express reader takes classes 4 to 7 and the preemptable one 0 to 3, so no
  // other reader dequeues a queue while its reader looks at the head length.
  function automatic logic [7:0] reader_classes(int c);
    if (c == ICN_HOST_PORT) return 8'hFF;
    return (c < NP) ? 8'hF0 : 8'h0F;
  endfunction

  task automatic reader(int c);
    bit empty;
    int head, cls, q;
    int port = client_port(c);
    logic [7:0] mine = reader_classes(c);
    forever begin
      @(posedge clk);
      if (!reader_on[c] || (q_nonempty[port*8+:8] & mine) == 0) continue;
      reader_busy[c] = 1;
      cls = 7;
      while (!(q_nonempty[port*8+cls] && mine[cls])) cls--;
      q = port * 8 + cls;
      // the head length shows the frame this dequeue will get
      if (!q_head_valid[q]) fail($sformatf("queue %0d not empty and its head length not valid", q));
      if (qexp[q].size() != 0) begin
        if (q_head_len[11*q+:11] != frames[qexp[q][0]].len[10:0])
          fail($sformatf(
               "queue %0d head length %0d, model head frame %0d has %0d bytes",
               q,
               q_head_len[11*q+:11],
               qexp[q][0],
               frames[qexp[q][0]].len
               ));
        head_checks++;
      end
      dequeue(c, cls, empty, head);
      if (empty) deq_empties++;
      else read_frame(c, cls, head, 1);
      reader_busy[c] = 0;
    end
  endtask

  // Flushed frames are counted on the event port
  always @(posedge clk) begin
    if (rst_n && mib_valid && mib_ready) begin
      if (mib_counter != ICN_MIB_DROP_BASE + ICN_RSN_PORT_DOWN || mib_octets != 0)
        fail("flush event counter");
      mib_events[mib_port]++;
    end
  end

  initial begin
    mib_ready = 1'b0;
    forever begin
      @(posedge clk);
      mib_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Waits
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drained();
    int n = 0;
    while (queued_copies() != 0 || q_nonempty != 0 || reader_any_busy()) begin
      @(posedge clk);
      if (++n > 400000) fail($sformatf("queues not drained, %0d copies left", queued_copies()));
    end
    wait_cycles(30);
  endtask

  function automatic bit reader_any_busy();
    for (int c = 0; c < NC; c++) if (reader_busy[c]) return 1;
    return 0;
  endfunction

  task automatic readers(bit on);
    for (int c = 0; c < NC; c++) reader_on[c] = on;
    if (!on) while (reader_any_busy()) @(posedge clk);
  endtask

  task automatic check_free_counts(string when);
    int value;
    // let frees and splices in flight land
    wait_cycles(10);
    cfg_read(ICN_REG_BQM_FREE_CELLS, value);
    if (value != model_free)
      fail($sformatf("%s: FREE_CELLS %0d, model %0d", when, value, model_free));
    cfg_read(ICN_REG_BQM_FREE_DESC, value);
    if (value != DESCS - queued_copies())
      fail($sformatf("%s: FREE_DESC %0d, model %0d", when, value, DESCS - queued_copies()));
  endtask

  task automatic check_depths(string when);
    int value;
    for (int q = 0; q < NQ; q++) begin
      cfg_read(ICN_REG_BQM_QUEUE_DEPTH + 4 * q, value);
      if (value != ((qexp[q].size() << 16) | queue_cells(q)))
        fail($sformatf(
             "%s: QUEUE_DEPTH %0d is %08x, model %0d frames %0d cells",
             when,
             q,
             value,
             qexp[q].size(),
             queue_cells(
                 q
             )
             ));
    end
  endtask

  // Tests
  task automatic test_registers();
    int value;
    bit err;
    int addr;
    int read_only[4] = '{
        ICN_REG_BQM_FREE_CELLS,
        ICN_REG_BQM_FREE_DESC,
        ICN_REG_BQM_QUEUE_DEPTH,
        ICN_REG_BQM_QUEUE_DEPTH + 4 * 119
    };
    int unmapped[9] = '{
        12'h014,
        12'h018,
        12'h040,
        12'h3FC,
        12'h5E0,
        12'h600,
        12'h9E0,
        12'hA00,
        12'hFFC
    };
    cfg_read(ICN_REG_BQM_FREE_CELLS, value);
    if (value != INIT_FREE) fail($sformatf("FREE_CELLS after init %0d", value));
    cfg_read(ICN_REG_BQM_FREE_DESC, value);
    if (value != DESCS) fail($sformatf("FREE_DESC after init %0d", value));
    cfg_read(ICN_REG_BQM_CELL_RESERVE, value);
    if (value != 32'h10) fail("CELL_RESERVE reset value");
    cfg_read(ICN_REG_BQM_DESC_RESERVE, value);
    if (value != 32'h00C00040) fail("DESC_RESERVE reset value");
    cfg_read(ICN_REG_BQM_FRAME_LIMIT, value);
    if (value != 32'h100) fail("FRAME_LIMIT reset value");
    for (int c = 0; c < 8; c++) begin
      cfg_read(ICN_REG_BQM_CLASS_LIMIT + 4 * c, value);
      if (value != 32'h100) fail("CLASS_LIMIT reset value");
    end
    for (int q = 0; q < NQ; q++) begin
      cfg_read(REG_QUEUE_MAX_SDU + 4 * q, value);
      if (value != 0) fail($sformatf("QUEUE_MAX_SDU %0d reset value %08x", q, value));
    end
    check_depths("after init");

    // writes to read-only registers and unmapped offsets are refused
    foreach (read_only[i]) begin
      addr = read_only[i];
      cfg_access(1, addr, 32'h1234, value, err);
      if (!err) fail($sformatf("write to read-only %03x accepted", addr));
    end
    foreach (unmapped[i]) begin
      addr = unmapped[i];
      cfg_access(0, addr, 0, value, err);
      if (!err) fail($sformatf("read of unmapped %03x accepted", addr));
      cfg_access(1, addr, 1, value, err);
      if (!err) fail($sformatf("write to unmapped %03x accepted", addr));
    end

    // read back
    cfg_write(ICN_REG_BQM_CLASS_LIMIT + 4 * 3, 32'hFFFF_F123);
    cfg_read(ICN_REG_BQM_CLASS_LIMIT + 4 * 3, value);
    if (value != 32'h123) fail("CLASS_LIMIT 3 read back");
    cfg_write(ICN_REG_BQM_DESC_RESERVE, 32'hFF5A_F777);
    cfg_read(ICN_REG_BQM_DESC_RESERVE, value);
    if (value != 32'h005A_0777) fail($sformatf("DESC_RESERVE read back %08x", value));
    for (int q = 0; q < NQ; q += 17) begin
      cfg_write(REG_QUEUE_MAX_SDU + 4 * q, 32'hFFFF_F800 | (q * 13 + 5));
      cfg_read(REG_QUEUE_MAX_SDU + 4 * q, value);
      if (value != q * 13 + 5) fail($sformatf("QUEUE_MAX_SDU %0d read back %08x", q, value));
      cfg_write(REG_QUEUE_MAX_SDU + 4 * q, 0);
    end
    set_limits(16, 64, 8'hC0, 256, 256);
  endtask

  // Random unicast and multicast traffic with every reader running
  task automatic test_random(int frames_per_port, int sources);
    readers(1);
    fork
      begin
        for (int s = 0; s < sources; s++) begin
          fork
            automatic int p = s;
            begin
              Frame f;
              for (int i = 0; i < frames_per_port; i++) begin
                logic [14:0] mask;
                int kind = $urandom_range(0, 9);
                int len = (kind < 5) ? $urandom_range(64, 256) : $urandom_range(64, 1522);
                mask = 15'(1) << $urandom_range(0, NP - 1);
                if (kind >= 7) mask |= 15'($urandom());
                send_frame(p, len, mask, $urandom_range(0, 7),
                           (kind == 9) ? 1 : (kind == 8) ? 2 : 0, f);
                wait_cycles($urandom_range(0, 40));
              end
            end
          join_none
        end
        wait fork;
      end
    join
    wait_drained();
    check_free_counts("after random traffic");
  endtask

  // Admission at each limit, checked exactly with the readers stopped
  task automatic test_admission();
    Frame f;
    readers(0);
    // class limit: 10 cells for class 2 frames of 3 cells on port 1
    set_limits(0, 0, 8'hFF, 4095, 4095);
    cfg_write(ICN_REG_BQM_CLASS_LIMIT + 4 * 2, 10);
    cfg_class_limit[2] = 10;
    for (int i = 0; i < 5; i++) send_frame(0, 300, 15'h0002, 2, 3, f);
    if (qexp[1*8+2].size() != 3) fail("class limit did not stop the fourth frame");
    check_depths("class limit");

    // frame limit of 2 on class 5
    cfg_write(ICN_REG_BQM_FRAME_LIMIT, 2);
    cfg_frame_limit = 2;
    for (int i = 0; i < 4; i++) send_frame(3, 64, 15'h0030, 5, 3, f);
    if (qexp[4*8+5].size() != 2 || qexp[5*8+5].size() != 2) fail("frame limit");
    cfg_write(ICN_REG_BQM_FRAME_LIMIT, 4095);
    cfg_frame_limit = 4095;

    // cell reserve just above and at the free count
    wait_cycles(10);
    cfg_write(ICN_REG_BQM_CELL_RESERVE, model_free - 2 + 1);
    cfg_cell_reserve = model_free - 2 + 1;
    send_frame(2, 200, 15'h0100, 1, 3, f);
    if (f.copies != 0) fail("cell reserve did not refuse");
    cfg_write(ICN_REG_BQM_CELL_RESERVE, model_free - 2);
    cfg_cell_reserve = model_free - 2;
    send_frame(2, 200, 15'h0100, 1, 3, f);
    if (f.copies != 1) fail("cell reserve at the free count refused");
    cfg_write(ICN_REG_BQM_CELL_RESERVE, 0);
    cfg_cell_reserve = 0;

    // descriptor reserve: leave 20 beyond the reserve, then send 15-copy frames of both kinds
    begin
      int avail = DESCS - queued_copies();
      set_limits(0, avail - 20, 8'h80, 4095, 4095);
    end
    send_frame(4, 64, 15'h7FFF, 3, 3, f);
    if (f.copies != 15) fail("descriptor reserve, first frame");
    send_frame(4, 64, 15'h7FFF, 3, 3, f);
    if (f.copies != 5) fail("descriptor reserve, second frame");
    send_frame(4, 64, 15'h7FFF, 3, 3, f);
    if (f.copies != 0) fail("descriptor reserve, third frame");
    send_frame(4, 64, 15'h7FFF, 7, 3, f);
    if (f.copies != 15) fail("reserved class refused");
    check_free_counts("descriptor reserve");
    check_depths("descriptor reserve");

    // random frames against the model with random limits
    for (int i = 0; i < 150; i++) begin
      if (i % 25 == 0) begin
        int avail = DESCS - queued_copies();
        set_limits($urandom_range(0, 1) ? 0 : model_free - $urandom_range(0, 12), $urandom_range(
                   0, avail), $urandom_range(0, 255), $urandom_range(1, 12), $urandom_range(4, 60));
      end
      send_frame($urandom_range(0, NP - 1), $urandom_range(64, 700), 15'($urandom()),
                 $urandom_range(0, 7), 3, f);
    end
    check_free_counts("random admission");
    check_depths("random admission");
    set_limits(0, 0, 8'hFF, 4095, 4095);
    readers(1);
    wait_drained();
    check_free_counts("admission drained");
  endtask

  // Admission of a frame taken right after the previous frame's enqueue must see that enqueue
  // in the queue depths and the descriptor count. Each round sets one limit so that the first
  // frame takes the last room and the second one is refused.
  task automatic test_admission_back_to_back();
    int q = 6 * 8 + 4;
    readers(0);
    for (int round = 0; round < 9; round++) begin
      Frame fa, fb;
      logic [14:0] bits_a, bits_b;
      int rule = round % 3;
      set_limits(0, 0, 8'hFF, 4095, 4095);
      if (rule == 0) begin
        cfg_write(ICN_REG_BQM_FRAME_LIMIT, qexp[q].size() + 1);
        cfg_frame_limit = qexp[q].size() + 1;
      end else if (rule == 1) begin
        cfg_write(ICN_REG_BQM_CLASS_LIMIT + 4 * 4, queue_cells(q) + 2 + round % 2);
        cfg_class_limit[4] = queue_cells(q) + 2 + round % 2;
      end else begin
        set_limits(0, DESCS - queued_copies() - 3, 8'h00, 4095, 4095);
      end
      stage_frame(round % NP, 200, 15'h0C40, 4, fa);
      stage_frame((round + 1) % NP, 150, 15'h0C40, 4, fb);
      admit_frame(fa, 3, bits_a);
      finish_frame(fa, bits_a, 4);
      admit_frame(fb, 3, bits_b);
      finish_frame(fb, bits_b, 4);
      if (bits_b[6])
        fail($sformatf("back-to-back admission, rule %0d: second frame admitted", rule));
      check_depths("back-to-back admission");
    end
    set_limits(0, 0, 8'hFF, 4095, 4095);
    readers(1);
    wait_drained();
    check_free_counts("back-to-back admission");
  endtask

  // Descriptor exhaustion with 15-copy frames of one cell
  task automatic test_descriptors();
    Frame f;
    int   full = DESCS / NP;
    readers(0);
    set_limits(0, 0, 8'hFF, 4095, 4095);
    for (int i = 0; i < full; i++) send_frame(i % NP, 64, 15'h7FFF, i % 8, 3, f);
    send_frame(1, 64, 15'h7FFF, 6, 3, f);
    if (f.copies != DESCS - full * NP) fail("partial frame at descriptor exhaustion");
    send_frame(1, 64, 15'h7FFF, 6, 3, f);
    if (f.copies != 0) fail("frame admitted with no descriptor");
    check_free_counts("descriptors exhausted");
    readers(1);
    wait_drained();
    check_free_counts("descriptors drained");
  endtask

  // Two and three readers releasing one frame in the same cycle
  task automatic test_release_race();
    Frame f;
    int   heads [NP];
    bit   empty;
    readers(0);
    for (int round = 0; round < 6; round++) begin
      logic [14:0] mask = (round % 2) ? 15'h0018 : 15'h4C00;
      send_frame(0, 400, mask, 4, 3, f);
      for (int p = 0; p < NP; p++) begin
        if (!mask[p]) continue;
        dequeue(p, 4, empty, heads[p]);
        if (empty) fail("release race dequeue");
        read_frame(p, 4, heads[p], 0);
      end
      // the outer fork keeps wait fork away from the reader processes
      fork
        begin
          for (int p = 0; p < NP; p++) begin
            if (!mask[p]) continue;
            fork
              automatic int rp = p;
              automatic int delay = (round >= 4) ? rp % 2 : 0;
              begin
                wait_cycles(delay);
                release_frame(rp, heads[rp]);
              end
            join_none
          end
          wait fork;
        end
      join
      for (int p = 0; p < NP; p++) if (mask[p]) note_release(f);
      wait_cycles(10);
      check_free_counts("release race");
    end
  endtask

  // Allocation of the last free cell racing the splice of a released frame, and cell
  // exhaustion
  task automatic test_alloc_race();
    Frame pending[$];
    int held[$];
    int heads[$];
    int cell_no;
    bit empty;
    Frame f;
    readers(0);
    set_limits(0, 0, 8'hFF, 4095, 4095);

    // frames to release later, already dequeued
    for (int i = 0; i < 16; i++) begin
      send_frame(1, (i % 3 + 1) * 120, 15'h0040, 0, 3, f);
      pending.push_back(f);
    end
    for (int i = 0; i < 16; i++) begin
      int head;
      dequeue(6, 0, empty, head);
      read_frame(6, 0, head, 0);
      heads.push_back(head);
    end

    // exhaust the cells
    forever begin
      alloc(2, 50, cell_no);
      if (cell_no < 0) break;
      held.push_back(cell_no);
    end
    if (model_free != 0) fail($sformatf("allocator stopped with %0d cells free", model_free));
    check_free_counts("cells exhausted");

    // race: the last cell (or none) against a splice, at several offsets
    for (int i = 0; i < 16; i++) begin
      int offset = i % 8 - 3;
      int want_free = (i < 8) ? 1 : 0;
      while (model_free > want_free) begin
        alloc(2, 100, cell_no);
        if (cell_no < 0) fail("allocation with free cells left");
        held.push_back(cell_no);
      end
      if (want_free == 1 && model_free == 0) begin
        cell_no = held.pop_back();
        free_chain(cell_no, cell_no, 1);
        wait_cycles(8);
      end
      fork
        begin
          if (offset > 0) wait_cycles(offset);
          alloc(3, 400, cell_no);
          if (cell_no < 0) fail("allocation lost against a splice");
          held.push_back(cell_no);
        end
        begin
          if (offset < 0) wait_cycles(-offset);
          release_frame(6, heads[i]);
          note_release(pending[i]);
        end
      join
      wait_cycles(12);
      check_free_counts("allocation race");
    end

    // give every held cell back in chains of up to 12
    while (held.size() != 0) begin
      int chain[$];
      while (chain.size() < 12 && held.size() != 0) chain.push_back(held.pop_front());
      for (int k = 0; k + 1 < chain.size(); k++) link_write(4, chain[k], chain[k+1]);
      free_chain(chain[0], chain[$], chain.size());
    end
    wait_cycles(20);
    check_free_counts("cells returned");
    if (model_free != INIT_FREE) fail("model lost cells");
  endtask

  // Flush of a port with frames queued, some of them multicast
  task automatic test_flush();
    Frame f;
    int   events_before;
    int   queued;
    readers(0);
    set_limits(0, 0, 8'hFF, 4095, 4095);
    for (int i = 0; i < 40; i++)
      send_frame(i % 5, $urandom_range(64, 900), (i % 3 == 0) ? 15'h0180 : 15'h0080, i % 8, 3, f);
    queued = 0;
    for (int c = 0; c < 8; c++) queued += qexp[7*8+c].size();
    events_before = mib_events[7];
    flush_port[7] <= 1'b1;
    begin
      int n = 0;
      while (q_nonempty[7*8+:8] != 0 || mib_events[7] - events_before != queued) begin
        @(posedge clk);
        if (++n > 20000) fail("flush did not finish");
      end
    end
    wait_cycles(20);
    flush_port[7] <= 1'b0;
    if (mib_events[7] - events_before != queued)
      fail($sformatf("flush counted %0d of %0d frames", mib_events[7] - events_before, queued));
    for (int c = 0; c < 8; c++)
      while (qexp[7*8+c].size() != 0) note_release(frames[qexp[7*8+c].pop_front()]);
    check_free_counts("after flush");
    readers(1);
    wait_drained();
    check_free_counts("flush drained");
  endtask

  // A reader's dequeue racing the flush of its queue: it gets the frame or deq_empty, and the
  // frame is counted as flushed exactly when the reader did not get it
  task automatic test_flush_race();
    Frame f;
    bit   empty;
    int head, events_before, got, missed;
    readers(0);
    got = 0;
    missed = 0;
    for (int round = 0; round < 12; round++) begin
      send_frame(2, 150, 15'h0200, 1, 3, f);
      wait_cycles(8);
      events_before = mib_events[9];
      fork
        begin
          wait_cycles(round % 3);
          flush_port[9] <= 1'b1;
        end
        begin
          wait_cycles(round / 3);
          dequeue(9, 1, empty, head);
        end
      join
      if (empty) begin
        missed++;
        deq_empties++;
        wait_cycles(20);
        if (mib_events[9] - events_before != 1) fail("flushed frame not counted");
        note_release(frames[qexp[9*8+1].pop_front()]);
      end else begin
        got++;
        read_frame(9, 1, head, 1);
        wait_cycles(20);
        if (mib_events[9] != events_before) fail("dequeued frame counted as flushed");
      end
      flush_port[9] <= 1'b0;
      wait_cycles(4);
    end
    if (got == 0 || missed == 0)
      fail($sformatf("flush race hit one side only (%0d dequeued, %0d flushed)", got, missed));
    check_free_counts("flush race");
  endtask

  // Every buffer client requests on every cycle while the header pipeline reads back to back.
  // A trunk or host client must be served within about the time a trunk sends the word its
  // reader holds (8 bytes, 25.6 cycles, less the read latency), and a spur client within the
  // bound of the arbiter, 4 cycles for each of the 48 spur clients, well inside a spur byte
  // time (320 cycles).
  localparam int FAST_WAIT_MAX = 20;
  localparam int SLOW_WAIT_MAX = 192;

  function automatic bit fast_client(int c);
    return (client_port(c) >= ICN_TRUNK_BASE);
  endfunction
  localparam int STORM_CYCLES = 3000;

  task automatic storm_client(bit is_read, int p, int cell_no, int wait_max, output int worst,
                              output int served);
    int waited = 0;
    int word = 0;
    bit done = 0;
    worst  = 0;
    served = 0;
    if (is_read) begin
      rd_req_a[p]  <= 1'b1;
      rd_addr_a[p] <= {cell_no[10:0], 4'd0};
    end else begin
      wr_req_a[p]  <= 1'b1;
      wr_addr_a[p] <= {cell_no[10:0], 4'd0};
      wr_data_a[p] <= 64'(p);
    end
    for (int c = 0; !done; c++) begin
      @(posedge clk);
      if (is_read ? rd_buf_gnt[p] : wr_buf_gnt[p]) begin
        if (waited > worst) worst = waited;
        served++;
        waited = 0;
        word++;
        if (c >= STORM_CYCLES) begin
          done = 1;
          if (is_read) rd_req_a[p] <= 1'b0;
          else wr_req_a[p] <= 1'b0;
        end else if (is_read) begin
          rd_addr_a[p] <= {cell_no[10:0], word[3:0]};
        end else begin
          wr_addr_a[p] <= {cell_no[10:0], word[3:0]};
        end
      end else if (++waited > wait_max) begin
        fail($sformatf(
             "buffer %s client %0d waited over %0d cycles", is_read ? "read" : "write", p, wait_max
             ));
      end
    end
  endtask

  task automatic test_arbiter();
    int cells[NC];
    int worst[2][NC];
    int served[2][NC];
    int hdr_served = 0;
    int fast_worst = 0;
    int slow_worst = 0;
    bit storm_on = 1;
    readers(0);
    for (int c = 0; c < NC; c++) alloc(c, WAIT_MAX, cells[c]);
    hdr_sem.get();
    fork
      begin
        int word = 0;
        hdr_buf_req  <= 1'b1;
        hdr_buf_addr <= {cells[0][10:0], 4'd0};
        while (storm_on) begin
          @(posedge clk);
          if (hdr_buf_gnt) begin
            hdr_served++;
            word++;
            hdr_buf_addr <= {cells[word%NC][10:0], word[3:0]};
          end
        end
        while (!hdr_buf_gnt) @(posedge clk);
        hdr_buf_req <= 1'b0;
      end
      begin
        for (int c = 0; c < NC; c++) begin
          fork
            automatic int cp = c;
            automatic int wait_max = fast_client(cp) ? FAST_WAIT_MAX : SLOW_WAIT_MAX;
            storm_client(0, cp, cells[cp], wait_max, worst[0][cp], served[0][cp]);
            storm_client(1, cp, cells[(cp+1)%NC], wait_max, worst[1][cp], served[1][cp]);
          join_none
        end
        wait fork;
        storm_on = 0;
      end
    join
    hdr_sem.put();
    wait_cycles(10);

    for (int k = 0; k < 2; k++) begin
      for (int c = 0; c < NC; c++) begin
        if (served[k][c] == 0)
          fail($sformatf("buffer client %0d of client %0d never served", k, c));
        if (fast_client(c)) fast_worst = (worst[k][c] > fast_worst) ? worst[k][c] : fast_worst;
        else slow_worst = (worst[k][c] > slow_worst) ? worst[k][c] : slow_worst;
      end
    end
    $display(
        "buffer storm: trunk and host clients waited %0d cycles at most, spur clients %0d, header pipeline served %0d times",
        fast_worst, slow_worst, hdr_served);
    if (fast_worst > FAST_WAIT_MAX)
      fail($sformatf("a trunk or host buffer client waited %0d cycles", fast_worst));
    if (slow_worst > SLOW_WAIT_MAX)
      fail($sformatf("a spur buffer client waited %0d cycles", slow_worst));
    if (hdr_served == 0) fail("header pipeline starved");

    for (int c = 0; c < NC; c++) free_chain(cells[c], cells[c], 1);
    check_free_counts("after the buffer storm");
  endtask

  // Three writers ask for cells on every cycle. The host writer needs one cell per 64 cycles
  // (128 bytes at 4 bytes per two-cycle APB write), a trunk writer one per 410 cycles.
  localparam int RATE_CYCLES = 1200;
  localparam int HOST_CELL_CYCLES = 64;

  task automatic test_alloc_rate();
    int got  [$];
    int count[3];
    readers(0);
    for (int k = 0; k < 3; k++) count[k] = 0;
    fork
      begin
        for (int k = 0; k < 3; k++) begin
          fork
            automatic int ck = k;
            automatic int p = ICN_TRUNK_BASE + k;
            begin
              bit done = 0;
              alloc_req_a[p] <= 1'b1;
              for (int c = 0; !done; c++) begin
                @(posedge clk);
                if (alloc_gnt[p]) begin
                  got.push_back(alloc_cell);
                  model_free--;
                  count[ck]++;
                  if (c >= RATE_CYCLES) begin
                    done = 1;
                    alloc_req_a[p] <= 1'b0;
                  end
                end
              end
            end
          join_none
        end
        wait fork;
      end
    join
    $display("allocation: %0d, %0d and %0d cells in %0d cycles", count[0], count[1], count[2],
             RATE_CYCLES);
    for (int k = 0; k < 3; k++)
      if (count[k] < RATE_CYCLES / HOST_CELL_CYCLES)
        fail($sformatf(
             "writer %0d got %0d cells in %0d cycles", ICN_TRUNK_BASE + k, count[k], RATE_CYCLES));
    check_free_counts("after the allocation run");

    while (got.size() != 0) begin
      int chain[$];
      while (chain.size() < 12 && got.size() != 0) chain.push_back(got.pop_front());
      for (int k = 0; k + 1 < chain.size(); k++) link_write(4, chain[k], chain[k+1]);
      free_chain(chain[0], chain[$], chain.size());
    end
    check_free_counts("allocation run returned");
  endtask

  // An enqueue and a dequeue of one queue a few cycles apart, on a queue that holds a frame
  // and on an empty one
  task automatic test_same_queue();
    int q = 5 * 8 + 2;
    readers(0);
    set_limits(0, 0, 8'hFF, 4095, 4095);
    for (int round = 0; round < 14; round++) begin
      Frame fa, fb;
      logic [14:0] bits;
      bit empty;
      int head;
      int offset = round % 7 - 3;
      if (round < 7) send_frame(0, 200, 15'h0020, 2, 3, fa);
      prepare_frame(1, 150, (round % 2) ? 15'h0120 : 15'h0020, 2, 3, fb, bits);
      fork
        begin
          if (offset > 0) wait_cycles(offset);
          finish_frame(fb, bits, 2);
        end
        begin
          if (offset < 0) wait_cycles(-offset);
          dequeue(5, 2, empty, head);
        end
      join
      if (empty) begin
        if (round < 7) fail("dequeue of a queue holding a frame came back empty");
        deq_empties++;
      end else begin
        read_frame(5, 2, head, 1);
      end
      while (qexp[q].size() != 0) begin
        dequeue(5, 2, empty, head);
        if (empty)
          fail($sformatf("queue %0d empty with %0d frames in the model", q, qexp[q].size()));
        read_frame(5, 2, head, 1);
      end
      while (qexp[8*8+2].size() != 0) begin
        dequeue(8, 2, empty, head);
        if (empty) fail("multicast copy missing");
        read_frame(8, 2, head, 1);
      end
      check_depths("same queue");
    end
    check_free_counts("same queue");
  endtask

  // Flush of a port raised a few cycles before or after an enqueue to it
  task automatic test_flush_enqueue();
    readers(0);
    set_limits(0, 0, 8'hFF, 4095, 4095);
    for (int round = 0; round < 10; round++) begin
      Frame f;
      logic [14:0] bits;
      bit empty;
      int head, events_before, n;
      int offset = round - 4;
      prepare_frame(2, 300, 15'h0600, 3, 3, f, bits);
      events_before = mib_events[9];
      fork
        begin
          if (offset > 0) wait_cycles(offset);
          finish_frame(f, bits, 3);
        end
        begin
          if (offset < 0) wait_cycles(-offset);
          flush_port[9] <= 1'b1;
        end
      join
      n = 0;
      while (q_nonempty[9*8+:8] != 0 || mib_events[9] == events_before) begin
        @(posedge clk);
        if (++n > 2000) fail("copy enqueued to a flushed port not flushed");
      end
      wait_cycles(20);
      flush_port[9] <= 1'b0;
      if (mib_events[9] - events_before != 1)
        fail($sformatf("flush counted %0d copies of one", mib_events[9] - events_before));
      note_release(frames[qexp[9*8+3].pop_front()]);
      dequeue(10, 3, empty, head);
      if (empty) fail("copy to the port that stayed up is missing");
      read_frame(10, 3, head, 1);
      wait_cycles(4);
    end
    check_free_counts("flush during enqueue");
  endtask

  // Rule 5: copies longer than their queue's maximum SDU are refused, whatever the other rules
  // say, and take no descriptor. Random limits around the frame lengths, checked exactly.
  task automatic test_max_sdu();
    Frame f;
    int   refused = 0;
    readers(0);
    set_limits(0, 0, 8'hFF, 4095, 4095);
    for (int round = 0; round < 120; round++) begin
      if (round % 20 == 0) begin
        for (int q = 0; q < NQ; q++) begin
          int r = $urandom_range(0, 3);
          cfg_max_sdu[q] = (r == 0) ? 0 : (r == 1) ? 2047 : $urandom_range(64, 700);
          cfg_write(REG_QUEUE_MAX_SDU + 4 * q, cfg_max_sdu[q]);
        end
      end
      // a length on the limit of the first queue of the mask now and then
      begin
        logic [14:0] mask = 15'($urandom()) | (15'(1) << $urandom_range(0, NP - 1));
        int cls = $urandom_range(0, 7);
        int len = $urandom_range(64, 800);
        int first = 0;
        while (!mask[first]) first++;
        if (round % 3 == 0 && cfg_max_sdu[first*8+cls] >= 64 && cfg_max_sdu[first*8+cls] < 1522)
          len = cfg_max_sdu[first*8+cls] + $urandom_range(0, 1);
        send_frame($urandom_range(0, NP - 1), len, mask, cls, 3, f);
        for (int p = 0; p < NP; p++)
        if (mask[p] && cfg_max_sdu[p*8+cls] != 0 && len > cfg_max_sdu[p*8+cls]) refused++;
      end
      if (round % 10 == 9) begin
        readers(1);
        wait_drained();
        readers(0);
      end
    end
    $display("maximum SDU: %0d copies refused", refused);
    if (refused < 100) fail("too few copies refused for their length");
    for (int q = 0; q < NQ; q++) begin
      cfg_max_sdu[q] = 0;
      cfg_write(REG_QUEUE_MAX_SDU + 4 * q, 0);
    end
    check_free_counts("maximum SDU");
    readers(1);
    wait_drained();
  endtask

  // Head length timing: it shows the head frame's length, falls while a dequeue is in flight and
  // comes back with the next head's length in the cycle of the dequeue answer
  task automatic test_head_len();
    Frame f;
    int q = 11 * 8 + 6;
    int lens[4] = '{1522, 64, 777, 129};
    readers(0);
    set_limits(0, 0, 8'hFF, 4095, 4095);
    wait_cycles(10);
    if (q_head_valid[q]) fail("head length valid on an empty queue");
    for (int i = 0; i < 4; i++) begin
      send_frame(3, lens[i], 15'h0800, 6, 3, f);
      wait_cycles(6);
      if (!q_head_valid[q] || q_head_len[11*q+:11] != lens[0])
        fail($sformatf(
             "head length %0d (valid %0d) after enqueue %0d, expected %0d",
             q_head_len[11*q+:11],
             q_head_valid[q],
             i,
             lens[0]
             ));
    end
    for (int i = 0; i < 4; i++) begin
      int n = 0;
      bit valid_before;
      @(negedge clk);
      deq_valid_a[11] = 1'b1;
      deq_class_a[11] = 3'd6;
      do @(posedge clk); while (!deq_ready[11]);
      deq_valid_a[11] <= 1'b0;
      valid_before = 1'b1;
      forever begin
        @(posedge clk);
        if (deq_rvalid[11]) break;
        valid_before = q_head_valid[q];
        if (++n > 100) fail("dequeue answer");
      end
      if (deq_empty) fail("head length test dequeue came back empty");
      if (valid_before) fail("head length still valid in the cycle before the dequeue answer");
      if (i < 3) begin
        if (!q_head_valid[q] || q_head_len[11*q+:11] != lens[i+1])
          fail($sformatf(
               "head length %0d (valid %0d) with dequeue answer %0d, expected %0d",
               q_head_len[11*q+:11],
               q_head_valid[q],
               i,
               lens[i+1]
               ));
      end else if (q_head_valid[q]) begin
        fail("head length valid after the last frame left");
      end
      read_frame(11, 6, deq_head, 1);
    end
    check_free_counts("head length");
  endtask

  // Core reset with frames queued: every count, limit and queue starts over
  task automatic test_reset();
    Frame f;
    int   n = 0;
    readers(0);
    for (int i = 0; i < 12; i++) send_frame(i, 64 + 97 * i, 15'h3C00 >> (i % 4), i % 8, 0, f);
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    frames.delete();
    for (int q = 0; q < NQ; q++) qexp[q].delete();
    model_free = INIT_FREE;
    cfg_cell_reserve = 16;
    cfg_desc_reserve = 64;
    cfg_desc_classes = 8'hC0;
    cfg_frame_limit = 256;
    for (int c = 0; c < 8; c++) cfg_class_limit[c] = 256;
    for (int q = 0; q < NQ; q++) cfg_max_sdu[q] = 0;
    wait_cycles(2);
    if (init_done) fail("init_done during the init walk after a reset");
    while (!init_done) begin
      @(posedge clk);
      if (++n > 10000) fail("init walk after a reset");
    end
    test_registers();
    test_random(4, NP);
  endtask

  // Watchdog
  initial begin
    #20ms;
    fail("simulation watchdog");
  end

  initial begin
    hdr_buf_req  = 1'b0;
    fi_hdr_valid = 1'b0;
    fe_fi_req    = 1'b0;
    adm_valid    = 1'b0;
    enq_valid    = 1'b0;
    free_valid   = 1'b0;
    flush_port   = '0;
    cfg_req      = 1'b0;
    cfg_we       = 1'b0;
    for (int c = 0; c < NC; c++) begin
      wr_req_a[c]    = 1'b0;
      rd_req_a[c]    = 1'b0;
      alloc_req_a[c] = 1'b0;
      lw_req_a[c]    = 1'b0;
      lr_req_a[c]    = 1'b0;
      rfi_req_a[c]   = 1'b0;
      deq_valid_a[c] = 1'b0;
      rel_valid_a[c] = 1'b0;
      reader_on[c]   = 1'b0;
      reader_busy[c] = 1'b0;
    end
    for (int p = 0; p < NP; p++) mib_events[p] = 0;
    model_free = INIT_FREE;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (init_done) fail("init_done events_before the init walk");
    begin
      int n;
      n = 0;
      while (!init_done) begin
        @(posedge clk);
        n++;
      end
      $display("init walk took %0d cycles", n);
    end

    for (int c = 0; c < NC; c++)
    fork
      automatic int rc = c;
      reader(rc);
    join_none

    test_registers();
    $display("registers done");
    test_arbiter();
    $display("buffer arbiter done");
    test_alloc_rate();
    $display("allocation rate done");
    test_release_race();
    $display("release race done");
    test_admission();
    test_admission_back_to_back();
    $display("admission done");
    test_descriptors();
    $display("descriptors done");
    test_alloc_race();
    $display("allocation race done");
    test_flush();
    test_flush_race();
    test_flush_enqueue();
    $display("flush done");
    test_same_queue();
    $display("same queue done");
    test_head_len();
    $display("head length done");
    test_max_sdu();
    $display("maximum SDU done");
    set_limits(0, 0, 8'hFF, 4095, 4095);
    test_random(30, NP);
    $display("random traffic done");
    set_limits(16, 64, 8'hC0, 256, 256);
    test_random(20, NP);
    $display("random traffic with limits done");
    test_reset();
    $display("reset done");

    // final accounting
    readers(0);
    wait_cycles(50);
    check_free_counts("end");
    check_depths("end");
    if (model_free != INIT_FREE) fail($sformatf("model ends with %0d free cells", model_free));
    foreach (frames[id]) begin
      if (frames[id].seen != frames[id].copies)
        fail($sformatf(
             "frame %0d came out %0d times for %0d copies", id, frames[id].seen, frames[id].copies
             ));
    end
    $display("%0d frames, %0d copies delivered, %0d flush events, %0d empty dequeues", next_id - 1,
             copies_out, mib_events.sum(), deq_empties);
    $display("%0d head lengths checked before a dequeue", head_checks);
    if (head_checks < 500) fail("too few head lengths checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
