// Bench around icn_qci shared by the Qci and meter testbenches: clock and PTP time, the DUT,
// register tasks, a frame driver, and a monitor that applies every pipeline operation to the
// reference models in the order the design takes them, and checks every result against them.

localparam int NF = 128;
localparam int NG = QCI_GATES;
localparam int NM = QCI_METERS;
localparam int LAG_CYCLES = 48;

localparam int OP_FRAME = 0;
localparam int OP_INIT = 1;
localparam int OP_REFRESH = 2;
localparam int OP_MREAD = 3;
localparam int OP_MWRITE = 4;
localparam int OP_FCLEAR = 5;
localparam int OP_GCLEAR = 6;

localparam int RSN_OK = 0;
localparam int RSN_MAX_SDU = 14;
localparam int RSN_BLOCKED = 15;
localparam int RSN_GATE_CLOSED = 16;
localparam int RSN_METER_RED = 17;

localparam bit [11:0] A_FSEL = 12'h000;
localparam bit [11:0] A_GSEL = 12'h004;
localparam bit [11:0] A_MSEL = 12'h008;
localparam bit [11:0] A_FKEY = 12'h100;
localparam bit [11:0] A_FCTRL = 12'h104;
localparam bit [11:0] A_FSTATUS = 12'h108;
localparam bit [11:0] A_FCOUNT = 12'h120;
localparam bit [11:0] A_GCTRL = 12'h200;
localparam bit [11:0] A_GSTATUS = 12'h204;
localparam bit [11:0] A_GCMD = 12'h208;
localparam bit [11:0] A_GERR = 12'h20C;
localparam bit [11:0] A_ABASE_HI = 12'h210;
localparam bit [11:0] A_ABASE_LO = 12'h214;
localparam bit [11:0] A_ABASE_NS = 12'h218;
localparam bit [11:0] A_ACYCLE = 12'h21C;
localparam bit [11:0] A_ALEN = 12'h220;
localparam bit [11:0] A_OBASE_HI = 12'h230;
localparam bit [11:0] A_OBASE_LO = 12'h234;
localparam bit [11:0] A_OBASE_NS = 12'h238;
localparam bit [11:0] A_OCYCLE = 12'h23C;
localparam bit [11:0] A_OLEN = 12'h240;
localparam bit [11:0] A_AENTRY = 12'h280;
localparam bit [11:0] A_OENTRY = 12'h300;
localparam bit [11:0] A_METER = 12'h400;

reg clk = 1'b0;
reg rst_n = 1'b0;
int cycle = 0;
always #1.25 clk = !clk;
always @(posedge clk) cycle <= cycle + 1;

// PTP time, advancing 2 and 3 ns in turn
reg [47:0] ptp_sec = 48'd100;
reg [29:0] ptp_ns = 30'd0;
reg time_step = 1'b0;
bit time_odd = 0;
bit time_jump_req = 0;
longint time_jump_to;

function automatic longint now_ns();
  return longint'(ptp_sec) * NS_PER_S + longint'(ptp_ns);
endfunction

always @(posedge clk) begin
  longint t;
  time_step <= 1'b0;
  if (time_jump_req) begin
    t = time_jump_to;
    time_jump_req = 0;
    time_step <= 1'b1;
  end else begin
    t = now_ns() + (time_odd ? 3 : 2);
    time_odd = !time_odd;
  end
  ptp_sec <= t / NS_PER_S;
  ptp_ns  <= t % NS_PER_S;
end

// DUT
reg [15*24-1:0] cfg_pcp_map = '0;
reg qc_valid = 1'b0;
wire qc_ready;
reg qc_stream = 1'b0;
reg [6:0] qc_handle = '0;
reg [2:0] qc_pcp = '0;
reg qc_dei = 1'b0;
reg [10:0] qc_len = '0;
reg [3:0] qc_port = '0;
reg qc_trap = 1'b0;
wire qc_res_valid;
wire qc_res_drop;
wire [4:0] qc_res_reason;
wire qc_res_remap;
wire [2:0] qc_res_class;
reg cfg_req = 1'b0;
reg cfg_we = 1'b0;
reg [11:0] cfg_addr = '0;
reg [31:0] cfg_wdata = '0;
wire cfg_ack;
wire [31:0] cfg_rdata;
wire cfg_err;
wire init_done;

icn_qci #(
    .GATES (NG),
    .METERS(NM)
) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .ptp_time_sec (ptp_sec),
    .ptp_time_ns  (ptp_ns),
    .time_step    (time_step),
    .cfg_pcp_map  (cfg_pcp_map),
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
    .cfg_req      (cfg_req),
    .cfg_we       (cfg_we),
    .cfg_addr     (cfg_addr),
    .cfg_wdata    (cfg_wdata),
    .cfg_ack      (cfg_ack),
    .cfg_rdata    (cfg_rdata),
    .cfg_err      (cfg_err)
);

// Random numbers: xorshift, seeded from the command line
int unsigned rng_state = 32'h1234_5678;

function automatic int unsigned rand32();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

function automatic int rnd(input int lo, input int hi);
  return lo + int'(rand32() % (hi - lo + 1));
endfunction

int errors = 0;
int checks = 0;

function automatic void check(input bit ok, input string msg);
  checks++;
  if (!ok) begin
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    $fflush();
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  end
endfunction

// Models
typedef struct {
  bit valid;
  bit [6:0] handle;
  bit hwild;
  bit [2:0] pri;
  bit pwild;
} fkey_t;

typedef struct {
  bit [10:0] sdu;
  bit [3:0] gate;
  bit [5:0] meter;
  bit men;
  bit ben;
} fctrl_t;

fkey_t m_key[NF];
fctrl_t m_ctrl[NF];
bit m_blocked[NF];
int unsigned m_cnt[NF][6];
qci_meter_model mm[NM];
qci_gate_model gm[NG];
bit m_inv[NG];
bit m_octx[NG];
bit m_inv_en[NG];
bit m_oct_en[NG];
longint m_rem[NG];
longint m_rem_run[NG];
entry_t m_list[NG][2][8];
bit m_half[NG];
longint m_abase[NG];
longint m_acycle[NG];
int m_alen[NG];
int unsigned m_gerr[NG];
bit [6:0] m_fsel = 0;
bit [3:0] m_gsel = 0;
bit [5:0] m_msel = 0;

initial begin
  for (int i = 0; i < NM; i++) mm[i] = new();
  for (int i = 0; i < NG; i++) begin
    gm[i] = new();
    m_rem_run[i] = -2;
  end
end

// Frames
typedef struct {
  bit stream;
  bit [6:0] handle;
  bit [2:0] pcp;
  bit dei;
  int len;
  bit [3:0] port;
  bit trap;
  int tag;
} frame_t;

typedef struct {
  bit drop;
  int reason;
  bit remap;
  bit [2:0] cls;
  int tag;
  int filter;
  color_t col;
  bit metered;
  int len;
  string why;
} result_t;

frame_t send_q[$];
frame_t taken_q[$];
result_t expect_q[$];
result_t last_result;
int frames_sent = 0;
int frames_done = 0;
int next_tag = 0;
int ambiguous = 0;
int results_drop[32];
longint pass_bytes[NF];

always @(posedge clk) begin
  frame_t f;
  if (qc_valid && qc_ready) taken_q.push_back(send_q.pop_front());
  // the head of the queue is offered and held until it is taken
  if (send_q.size() > 0) begin
    f = send_q[0];
    qc_valid  <= 1'b1;
    qc_stream <= f.stream;
    qc_handle <= f.handle;
    qc_pcp    <= f.pcp;
    qc_dei    <= f.dei;
    qc_len    <= f.len[10:0];
    qc_port   <= f.port;
    qc_trap   <= f.trap;
  end else begin
    qc_valid <= 1'b0;
  end
end

task automatic send(input bit stream, input int handle, input int pcp, input bit dei, input int len,
                    input int port = 0, input bit trap = 0);
  frame_t f;
  f.stream = stream;
  f.handle = handle;
  f.pcp = pcp;
  f.dei = dei;
  f.len = len;
  f.port = port;
  f.trap = trap;
  f.tag = next_tag++;
  send_q.push_back(f);
  frames_sent++;
endtask

task automatic drain();
  int guard = 0;
  while ((send_q.size() > 0 || taken_q.size() > 0 || expect_q.size() > 0 || qc_valid) &&
         guard < 4000000) begin
    @(posedge clk);
    guard++;
  end
  repeat (12) @(posedge clk);
  check(send_q.size() == 0 && taken_q.size() == 0 && expect_q.size() == 0, "frames did not drain");
endtask

// Gate state allowed for a frame or an output: any state in force within the lag window
function automatic bit view_same(gate_view_t a, gate_view_t b);
  return a.open == b.open && a.ipv_valid == b.ipv_valid && a.ipv == b.ipv &&
      a.oct_valid == b.oct_valid && a.octets == b.octets && a.run_id == b.run_id;
endfunction

function automatic longint lag_ns();
  return longint'(LAG_CYCLES) * 5 / 2 + 3;
endfunction

// Filter match of the model
function automatic int match(frame_t f);
  if (f.trap || f.port == 14) return -1;
  for (int i = 0; i < NF; i++) begin
    if (m_key[i].valid && (m_key[i].hwild || (f.stream && m_key[i].handle == f.handle)) &&
        (m_key[i].pwild || m_key[i].pri == f.pcp))
      return i;
  end
  return -1;
endfunction

// The frame at M3, judged on the gate as sampled in M2
function automatic result_t judge(frame_t f, longint t2);
  result_t r;
  int fi, g;
  gate_view_t v, vo;
  bit closed, oct_fail;
  r.drop = 0;
  r.reason = RSN_OK;
  r.remap = 0;
  r.cls = 0;
  r.tag = f.tag;
  r.len = f.len;
  r.metered = 0;
  r.col = GREEN;
  fi = match(f);
  r.filter = fi;
  if (fi < 0) return r;
  m_cnt[fi][0]++;
  if (m_blocked[fi]) begin
    r.drop = 1;
    r.reason = RSN_BLOCKED;
    m_cnt[fi][4]++;
    return r;
  end
  if (m_ctrl[fi].sdu != 0 && f.len > m_ctrl[fi].sdu) begin
    r.drop = 1;
    r.reason = RSN_MAX_SDU;
    if (m_ctrl[fi].ben) m_blocked[fi] = 1;
    m_cnt[fi][4]++;
    return r;
  end
  m_cnt[fi][3]++;
  g = m_ctrl[fi].gate;
  v = gm[g].view(t2);
  vo = gm[g].view(t2 - lag_ns());
  r.why = $sformatf("gate %0d t2 %0d: model %0d/%0h run %0d, lag %0d/%0h run %0d, design %0d/%0h",
                    g, t2, v.open, {v.ipv_valid, v.ipv}, v.run_id, vo.open, {vo.ipv_valid, vo.ipv},
                    vo.run_id, dut.u_pipe.m3_open_q, dut.u_pipe.m3_ipv_q);
  if (!view_same(v, vo)) begin
    // an event inside the window: the design may show either state
    bit dopen = dut.u_pipe.m3_open_q;
    bit [3:0] dipv = dut.u_pipe.m3_ipv_q;
    ambiguous++;
    check(v.oct_valid == 0 && vo.oct_valid == 0, "octet limit in force near an event");
    if (dopen == vo.open && dipv == {vo.ipv_valid, vo.ipv}) v = vo;
    check(dopen == v.open && dipv == {v.ipv_valid, v.ipv}, $sformatf(
          "gate %0d sampled open %0d ipv %0h, model allows %0d/%0h or %0d/%0h", g, dopen, dipv,
          v.open, {v.ipv_valid, v.ipv}, vo.open, {vo.ipv_valid, vo.ipv}));
  end
  closed = !v.open || m_inv[g] || m_octx[g];
  if (v.oct_valid && m_rem_run[g] != v.run_id) begin
    m_rem[g] = v.octets;
    m_rem_run[g] = v.run_id;
  end
  oct_fail = v.oct_valid && f.len > m_rem[g];
  if (closed || oct_fail) begin
    r.drop = 1;
    r.reason = RSN_GATE_CLOSED;
    if (closed && m_inv_en[g]) m_inv[g] = 1;
    if (!closed && m_oct_en[g]) m_octx[g] = 1;
    m_cnt[fi][2]++;
    return r;
  end
  m_cnt[fi][1]++;
  if (v.oct_valid) m_rem[g] -= f.len;
  if (m_ctrl[fi].men) begin
    r.metered = 1;
    r.col = mm[m_ctrl[fi].meter].frame(f.len, f.dei);
    if (mm[m_ctrl[fi].meter].dropped(r.col)) begin
      r.drop = 1;
      r.reason = RSN_METER_RED;
      m_cnt[fi][5]++;
      return r;
    end
  end
  if (v.ipv_valid) begin
    r.remap = 1;
    r.cls = cfg_pcp_map[24*f.port+3*v.ipv+:3];
  end
  return r;
endfunction

// Pipeline monitor: each operation is applied when it is in M3, which keeps the design's order
int last_refresh_cycle[NM];
int last_refresh_op = -1;
int last_refresh_meter = -1;
int refresh_ops = 0;
int init_ops = 0;
bit [31:0] sw_expect;
bit sw_seen = 0;
int cov_frame_reserved = 0;
int cov_frame_interlock = 0;
int cov_sw_blocked = 0;
int cov_refresh_after_frame = 0;
int last_frame_meter_cycle[NM];
longint t_m2 = 0;

initial for (int i = 0; i < NM; i++) begin
  last_refresh_cycle[i] = -1;
  last_frame_meter_cycle[i] = -1000;
end

always @(posedge clk) begin
  if (rst_n) begin
    if (dut.u_pipe.vld_q[3]) begin
      int kind, meter, index;
      kind  = dut.u_pipe.m3_kind;
      meter = dut.u_pipe.rec_q[3][9:4];
      index = dut.u_pipe.m3_index;
      case (kind)
        OP_FRAME: begin
          frame_t f;
          result_t r;
          check(taken_q.size() > 0, "frame in the pipeline that was never taken");
          if (taken_q.size() > 0) begin
            f = taken_q.pop_front();
            r = judge(f, t_m2);
            expect_q.push_back(r);
            if (r.metered) begin
              if (cycle - last_refresh_cycle[meter] <= 12) cov_refresh_after_frame++;
              last_frame_meter_cycle[meter] = cycle;
            end
          end
        end
        OP_INIT: begin
          mm[meter].init();
          init_ops++;
        end
        OP_REFRESH: begin
          // with fewer than 64 meters the sweep steps past the last one issue nothing
          if (last_refresh_op >= 0) begin
            check(cycle - last_refresh_op == ((meter == 0) ? 4 * (65 - NM) : 4), $sformatf(
                  "refresh %0d cycles after the last", cycle - last_refresh_op));
            check(meter == (last_refresh_meter + 1) % NM, "refresh out of sweep order");
          end
          if (last_refresh_cycle[meter] >= 0)
            check(cycle - last_refresh_cycle[meter] == 256, $sformatf(
                  "meter %0d refreshed after %0d cycles", meter, cycle - last_refresh_cycle[meter]));
          if (cycle - last_frame_meter_cycle[meter] <= 12) cov_refresh_after_frame++;
          mm[meter].refresh();
          last_refresh_cycle[meter] = cycle;
          last_refresh_op = cycle;
          last_refresh_meter = meter;
          refresh_ops++;
        end
        OP_MREAD: begin
          check(meter == m_msel, "meter read of another meter than the selected");
          sw_expect = mm[meter].read(dut.u_pipe.rec_q[3][66:64]);
          sw_seen = 1;
        end
        OP_MWRITE: begin
          check(meter == m_msel, "meter write of another meter than the selected");
          mm[meter].write(dut.u_pipe.rec_q[3][66:64], dut.u_pipe.rec_q[3][98:67]);
          sw_expect = 0;
          sw_seen = 1;
        end
        OP_FCLEAR: begin
          check(index == m_fsel, "filter clear of another filter than the selected");
          m_blocked[index] = 0;
          sw_expect = 0;
          sw_seen = 1;
        end
        OP_GCLEAR: begin
          check(index == m_gsel, "gate clear of another gate than the selected");
          if (dut.u_pipe.m3_field[0]) m_inv[index] = 0;
          if (dut.u_pipe.m3_field[1]) m_octx[index] = 0;
          sw_expect = 0;
          sw_seen = 1;
        end
        default: check(0, $sformatf("unknown operation %0d", kind));
      endcase
    end
    // the time the design's M2 sees, for the frame that is in M3 next cycle
    t_m2 = now_ns();

    // entry rule coverage
    if (dut.u_issue.iss_f2_valid_q && dut.u_issue.iss_slot_q == 2'd0 && !dut.u_issue.iss_frame_go) begin
      if (dut.u_issue.iss_frame_meter == dut.u_issue.iss_sweep_q) cov_frame_reserved++;
      else cov_frame_interlock++;
    end
    if (dut.u_issue.sw_valid && dut.u_issue.iss_slot_q == 2'd1 && !dut.u_issue.sw_ready)
      cov_sw_blocked++;

    // results in order
    if (qc_res_valid) begin
      result_t r;
      check(expect_q.size() > 0, "result without a frame");
      if (expect_q.size() > 0) begin
        r = expect_q.pop_front();
        check(qc_res_drop == r.drop && qc_res_reason == r.reason[4:0] && qc_res_remap == r.remap &&
              (!r.remap || qc_res_class == r.cls), $sformatf(
              "frame %0d: drop %0d reason %0d remap %0d class %0d, expected %0d %0d %0d %0d",
              r.tag, qc_res_drop, qc_res_reason, qc_res_remap, qc_res_class, r.drop, r.reason,
              r.remap, r.cls));
        if (qc_res_drop != r.drop || qc_res_remap != r.remap) $display("  %s", r.why);
        last_result = r;
        if (!qc_res_drop && r.filter >= 0) pass_bytes[r.filter] += r.len;
        results_drop[r.reason]++;
        frames_done++;
      end
    end
  end
end

// Gate outputs against the list model, every cycle
typedef struct {
  bit open;
  bit [3:0] ipv;
  longint since;
} shown_t;

shown_t g_hist[NG][$];
bit gate_watch = 1;
int gate_checks = 0;

always @(posedge clk) begin
  if (rst_n && init_done) begin
    longint t;
    t = now_ns();
    for (int g = 0; g < NG; g++) begin
      gate_view_t v;
      shown_t s;
      bit ok;
      ok = 0;
      if (gm[g].swap_due(t)) gm[g].do_swap();
      v = gm[g].view(t);
      s.open = v.open;
      s.ipv = {v.ipv_valid, v.ipv};
      s.since = t;
      if (g_hist[g].size() == 0 || g_hist[g][$].open != s.open || g_hist[g][$].ipv != s.ipv)
        g_hist[g].push_back(s);
      while (g_hist[g].size() > 1 && g_hist[g][1].since <= t - lag_ns()) void'(g_hist[g].pop_front());
      if (gate_watch) begin
        foreach (g_hist[g][k]) begin
          if (g_hist[g][k].open == dut.gate_open[g] && g_hist[g][k].ipv == dut.gate_ipv[4*g+:4]) ok = 1;
        end
        gate_checks++;
        check(ok, $sformatf("gate %0d shows open %0d ipv %0h, model %0d %0h", g, dut.gate_open[g],
                            dut.gate_ipv[4*g+:4], s.open, s.ipv));
      end
    end
  end
end

// Register access, blocking
task automatic cfg_access(input bit we, input bit [11:0] addr, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit err);
  @(posedge clk);
  cfg_req   <= 1'b1;
  cfg_we    <= we;
  cfg_addr  <= addr;
  cfg_wdata <= wdata;
  sw_seen = 0;
  @(posedge clk);
  cfg_req <= 1'b0;
  while (!cfg_ack) @(posedge clk);
  rdata = cfg_rdata;
  err   = cfg_err;
endtask

task automatic wr(input bit [11:0] addr, input bit [31:0] data, input bit exp_err = 0);
  bit [31:0] rd;
  bit err;
  cfg_access(1, addr, data, rd, err);
  check(err == exp_err, $sformatf("write %03x: pslverr %0d, expected %0d", addr, err, exp_err));
  if (!err) begin
    if (addr == A_FSEL) m_fsel = data[6:0];
    if (addr == A_GSEL) m_gsel = data[3:0];
    if (addr == A_MSEL) m_msel = data[5:0];
    if (addr == A_FKEY) m_key[m_fsel] = '{data[0], data[14:8], data[15], data[18:16], data[19]};
    if (addr == A_FCTRL) m_ctrl[m_fsel] = '{data[10:0], data[19:16], data[29:24], data[30], data[31]};
    if (addr == A_GCTRL) begin
      gm[m_gsel].adm_open = data[0];
      gm[m_gsel].adm_ipv = data[6:4];
      gm[m_gsel].adm_ipv_valid = data[7];
      m_inv_en[m_gsel] = data[8];
      m_oct_en[m_gsel] = data[9];
    end
  end
endtask

task automatic rd_check(input bit [11:0] addr, input bit [31:0] exp, input bit exp_err = 0);
  bit [31:0] rd;
  bit err;
  cfg_access(0, addr, 0, rd, err);
  check(err == exp_err, $sformatf("read %03x: pslverr %0d, expected %0d", addr, err, exp_err));
  check(rd == exp, $sformatf("read %03x: %08x, expected %08x", addr, rd, exp));
endtask

task automatic rd_val(input bit [11:0] addr, output bit [31:0] rd);
  bit err;
  cfg_access(0, addr, 0, rd, err);
  check(!err, $sformatf("read %03x: unexpected pslverr", addr));
endtask

// A meter register read checked against the model at the moment the design reads
task automatic meter_read_check(input int field);
  bit [31:0] rd;
  bit err;
  cfg_access(0, A_METER + 4 * field, 0, rd, err);
  check(!err && sw_seen, "meter read did not go through the pipeline");
  check(rd == sw_expect, $sformatf("meter %0d field %0d read %08x, model %08x", m_msel, field, rd,
                                   sw_expect));
endtask

// Configuration helpers
task automatic set_filter(input int f, input bit valid, input int handle, input bit hwild,
                          input int pri, input bit pwild, input int sdu, input int gate,
                          input int meter, input bit men, input bit ben);
  wr(A_FSEL, f);
  wr(A_FKEY, {12'd0, pwild, pri[2:0], hwild, handle[6:0], 7'd0, valid});
  wr(A_FCTRL, {ben, men, meter[5:0], 4'd0, gate[3:0], 5'd0, sdu[10:0]});
endtask

task automatic set_meter(input int m, input int cir, input int cbs, input int eir, input int ebs,
                         input bit cf, input bit cm, input bit doy, input bit mafr);
  wr(A_MSEL, m);
  wr(A_METER + 0, cir);
  wr(A_METER + 4, cbs);
  wr(A_METER + 8, eir);
  wr(A_METER + 12, ebs);
  wr(A_METER + 16, {mafr, doy, cm, cf});
endtask

task automatic set_gate_ctrl(input int g, input bit open, input bit ipv_valid, input int ipv,
                             input bit inv_en, input bit oct_en);
  wr(A_GSEL, g);
  wr(A_GCTRL, {oct_en, inv_en, ipv_valid, ipv[2:0], 3'd0, open});
endtask

task automatic write_entry(input int g, input int e, input entry_t x);
  wr(A_GSEL, g);
  wr(A_AENTRY + 16 * e + 0, {24'd0, x.ipv_valid, x.ipv, 3'd0, x.open});
  wr(A_AENTRY + 16 * e + 4, x.interval[31:0]);
  wr(A_AENTRY + 16 * e + 8, x.octets[31:0]);
  m_list[g][!m_half[g]][e] = x;
endtask

task automatic write_admin(input int g, input longint base, input longint cyc, input int len);
  wr(A_GSEL, g);
  wr(A_ABASE_HI, (base / NS_PER_S) >> 32);
  wr(A_ABASE_LO, (base / NS_PER_S) & 64'hFFFF_FFFF);
  wr(A_ABASE_NS, base % NS_PER_S);
  wr(A_ACYCLE, cyc);
  wr(A_ALEN, len);
  m_abase[g] = base;
  m_acycle[g] = cyc;
  m_alen[g] = len;
endtask

// ConfigChange; the model accepts it when the design does, and the test says what it expects
task automatic config_change(input int g, input bit exp_accept);
  bit [31:0] st;
  qci_list_model l;
  longint t0 = now_ns();
  wr(A_GSEL, g);
  wr(A_GCMD, 1);
  rd_val(A_GSTATUS, st);
  check(st[0] == exp_accept, $sformatf("gate %0d change %s, expected %s (base %0d, written at %0d)",
                                       g, st[0] ? "accepted" : "refused",
                                       exp_accept ? "accepted" : "refused", m_abase[g], t0));
  if (st[0]) begin
    l = new();
    l.len = m_alen[g];
    l.base = m_abase[g];
    l.cycle = m_acycle[g];
    for (int e = 0; e < 8; e++) l.ent[e] = m_list[g][!m_half[g]][e];
    gm[g].accept(l, t0);
  end else begin
    m_gerr[g]++;
  end
  rd_check(A_GERR, m_gerr[g]);
endtask

// Swap bookkeeping of the list halves, done by the gate monitor's model swap
always @(posedge clk) begin
  if (rst_n) begin
    for (int g = 0; g < NG; g++) begin
      if (dut.u_gate.gs_half_q[g] != m_half[g]) begin
        check(gm[g].running && !gm[g].pending, $sformatf("gate %0d swapped halves unexpectedly", g));
        m_half[g] = dut.u_gate.gs_half_q[g];
      end
    end
  end
end

// A set or offset of the PTP clock: every list stops
task automatic time_jump(input longint to);
  time_jump_to  = to;
  time_jump_req = 1;
  @(posedge clk);
  for (int g = 0; g < NG; g++) gm[g].stop();
endtask

task automatic reset_dut();
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n = 1'b1;
  while (!init_done) @(posedge clk);
  repeat (4) @(posedge clk);
  check(init_ops == NM, $sformatf("%0d meters initialized", init_ops));
endtask

task automatic finish();
  drain();
  $display("frames %0d, results %0d, checks %0d, gate checks %0d, ambiguous %0d", frames_sent,
           frames_done, checks, gate_checks, ambiguous);
  $display("cover: reserved %0d, interlock %0d, sw blocked %0d, refresh near frame %0d",
           cov_frame_reserved, cov_frame_interlock, cov_sw_blocked, cov_refresh_after_frame);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", errors);
  $finish;
endtask
