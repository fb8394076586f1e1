// Directed and random cases of the FRER unit test, run in order by run_tests

localparam int MODE_OFF = 0;
localparam int MODE_GEN = 1;
localparam int MODE_RCVY = 2;

// passes recorded for a list of frames
function automatic int passes(int tags[$]);
  int n = 0;
  foreach (tags[i]) if (result_log.exists(tags[i]) && result_log[tags[i]].pass) n++;
  return n;
endfunction

// Registers after the reset walk, decode errors, clamps and the port settings
task automatic test_registers();
  int fns[4] = '{0, 1, 64, 127};
  int lens[6] = '{0, 1, 17, 32, 33, 63};
  $display("registers");
  foreach (fns[i]) begin
    select(fns[i]);
    for (int r = 0; r < 8; r++) read(12'h100 + 12'(4 * r));
    for (int c = 0; c < 8; c++) read(12'h120 + 12'(4 * c));
  end
  read(12'h000);
  read(12'h004);
  for (int w = 0; w < 4; w++) read(12'h010 + 12'(4 * w));
  read(12'h008);
  read(12'h020);
  read(12'h0FC);
  read(12'h140);
  read(12'hFFC);
  write(12'h00C, 32'h1);
  write(12'h110, 32'h1);
  write(12'h114, 32'h1);
  write(12'h124, 32'h1);
  wait_regs();

  write(12'h000, 32'hFFFF_FFFF);
  read(12'h000);
  write(12'h004, 32'hFFFF_FFFF);
  read(12'h004);
  wait_regs();
  check(rtag_insert == 15'd0 && rtag_remove == 15'd0, "R-TAG setting 3 acts as keep");
  write(12'h004, 32'h0555_5555);
  wait_regs();
  check(rtag_insert == 15'h3FFF && rtag_remove == 15'd0, "insert on every line port");
  write(12'h004, 32'h0AAA_AAA9);
  wait_regs();
  check(rtag_insert == 15'h0001 && rtag_remove == 15'h3FFE, "mixed R-TAG settings");
  write(12'h004, 32'h0);
  wait_regs();

  // history length clamps and the control word
  foreach (lens[i]) begin
    int len = lens[i];
    select(3);
    write(12'h100, {13'd0, 3'd5, 2'd0, 6'(len), 8'h73});
    read(12'h100);
  end
  write(12'h11C, 32'h3);
  read(12'h11C);
  wait_regs();
endtask

// Sequence wrap with out-of-order duplicates on two paths
task automatic test_wrap();
  int fn = 5;
  int order_a[12] = '{65530, 65531, 65532, 65533, 65534, 65535, 0, 1, 2, 3, 4, 5};
  int order_b[12] = '{65531, 65530, 65533, 65532, 65535, 0, 65534, 2, 1, 4, 3, 5};
  int tags[int][$];
  $display("sequence wrap with out-of-order duplicates");
  setup(fn, MODE_RCVY, 8, 2, 100);
  wait_regs();
  for (int i = 0; i < 12; i++) begin
    if (i % 3 == 2) begin
      tags[order_b[i]].push_back(add_frame(fn, 1, order_b[i], 1, $urandom_range(1, 4)));
      tags[order_a[i]].push_back(add_frame(fn, 1, order_a[i], 1, $urandom_range(1, 4)));
    end else begin
      tags[order_a[i]].push_back(add_frame(fn, 1, order_a[i], 1, $urandom_range(1, 4)));
      tags[order_b[i]].push_back(add_frame(fn, 1, order_b[i], 1, $urandom_range(1, 4)));
    end
  end
  wait_quiet();
  foreach (tags[n]) check(passes(tags[n]) == 1, $sformatf("number %0d passed %0d times", n,
                                                           passes(tags[n])));
  check(fn_m[fn].n_late > 0 && fn_m[fn].n_new > 0, "no late frames across the wrap");
  check_counts(fn);
endtask

// A frame of function 0 and its tick in every relative position (review case 2)
task automatic test_tick_race();
  int fn = 0;
  $display("tick racing a frame of the same function");
  setup(fn, MODE_RCVY, 4, 2, 50);
  wait_quiet();
  for (int offset = 0; offset < 16; offset++) begin
    int a, b;
    int seq = 1000 + offset;
    a = add_frame(fn, 1, seq, 1, 1);
    repeat (offset) @(posedge clk);
    tick_req++;
    b = add_frame(fn, 1, seq, 1, 1);
    wait_quiet();
    check(result_log[a].pass && !result_log[b].pass, $sformatf(
          "offset %0d: copies passed %0d and %0d", offset, result_log[a].pass,
          result_log[b].pass));
  end
  check_counts(fn);
endtask

// The leading copy of 0 after 65,535 refused by admission (review case 10)
task automatic test_refused_copy();
  int fn = 7;
  int lag;
  $display("leading copy refused by admission at the wrap");
  setup(fn, MODE_RCVY, 4, 2, 100);
  wait_regs();
  void'(add_frame(fn, 1, 65534, 1, 2));
  void'(add_frame(fn, 1, 65534, 1, 1));
  void'(add_frame(fn, 1, 65535, 1, 3));
  void'(add_frame(fn, 1, 65535, 1, 1));
  void'(add_frame(fn, 1, 0, 0, 4));
  lag = add_frame(fn, 1, 0, 1, 2);
  void'(add_frame(fn, 1, 1, 1, 1));
  void'(add_frame(fn, 1, 1, 1, 1));
  wait_quiet();
  check(result_log[lag].pass, "lagging copy of 0 was not delivered");
  check_counts(fn);
endtask

// Reset timeout after three ticks without a frame
task automatic test_reset_timeout();
  int fn = 9;
  int first;
  $display("reset timeout");
  setup(fn, MODE_RCVY, 4, 2, 3);
  wait_quiet();
  void'(add_frame(fn, 1, 500));
  wait_quiet();
  ticks_and_wait(2);
  select(fn);
  read(12'h110);
  wait_regs();
  check(!last_read[16], "reset before its third tick");
  ticks_and_wait(1);
  select(fn);
  read(12'h110);
  wait_regs();
  check(last_read[16], "no reset at the third tick");
  first = add_frame(fn, 1, 9000);
  wait_quiet();
  check(result_log[first].pass, "no fresh start after the reset");
  check_counts(fn);
endtask

// Numbers outside the history are rogue
task automatic test_rogue();
  int fn = 10;
  int t[6];
  $display("rogue frames outside the history");
  setup(fn, MODE_RCVY, 4, 2, 100);
  wait_regs();
  t[0] = add_frame(fn, 1, 100);
  t[1] = add_frame(fn, 1, 104);
  t[2] = add_frame(fn, 1, 96);
  t[3] = add_frame(fn, 1, 97);
  t[4] = add_frame(fn, 1, 103);
  t[5] = add_frame(fn, 1, 99);
  wait_quiet();
  check(result_log[t[0]].pass && !result_log[t[1]].pass && !result_log[t[2]].pass &&
        result_log[t[3]].pass && result_log[t[4]].pass && !result_log[t[5]].pass,
        "rogue verdicts");
  check_counts(fn);
endtask

// A path goes silent and the latent error test finds it
task automatic test_latent();
  int fn = 11;
  bit [31:0] v;
  $display("latent error on a silent path");
  setup(fn, MODE_RCVY, 8, 2, 0, 0, 0, 1, 3, 2, 0);
  wait_quiet();
  for (int n = 0; n < 20; n++) begin
    void'(add_frame(fn, 1, n));
    void'(add_frame(fn, 1, n));
  end
  wait_quiet();
  ticks_and_wait(3);
  check(!m_latent[fn] && latent_seen == 0, "latent error while both paths deliver");
  for (int n = 20; n < 30; n++) void'(add_frame(fn, 1, n));
  wait_quiet();
  ticks_and_wait(2);
  check(m_latent[fn], "silent path not reported");
  read(12'h010);
  wait_regs();
  check(last_read[fn], "latent status bit clear");
  write(12'h010, 32'd1 << fn);
  read(12'h010);
  wait_regs();
  // latent error resets every 2 ticks from the next restart
  setup(fn, MODE_RCVY, 8, 2, 0, 0, 0, 1, 3, 4, 2);
  wait_quiet();
  for (int n = 0; n < 10; n++) void'(add_frame(fn, 1, n));
  wait_quiet();
  ticks_and_wait(4);
  get_count(fn, 7, v);
  check(v == 2, $sformatf("%0d latent error resets in 4 ticks", v));
  check_counts(fn);
endtask

// Frames of one function at the full rate for more than 1 ms
task automatic test_full_rate();
  int fn = 13;
  int t0, n0;
  bit [31:0] v;
  $display("full rate for 3 ms");
  setup(fn, MODE_RCVY, 4, 2, 2);
  wait_quiet();
  max_open = 3;
  tick_period = 400000;
  t0 = cycle;
  n0 = frames_issued;
  for (int i = 0; i < 300000; i++) void'(add_frame(fn, 1, 42));
  wait_frames();
  check(cycle - t0 <= 1210000, $sformatf("300,000 frames took %0d cycles", cycle - t0));
  wait_quiet();
  tick_period = 0;
  max_open = 1;
  get_count(fn, 6, v);
  check(v >= 1, "reset timeout starved by frames");
  check_counts(fn);
endtask

// Refused copies for a whole history length, then rogue until the reset
task automatic test_refused_run();
  int fn = 15;
  int r1, r2, f1;
  $display("history length of refused copies");
  setup(fn, MODE_RCVY, 4, 2, 2);
  wait_quiet();
  void'(add_frame(fn, 1, 10));
  void'(add_frame(fn, 1, 10));
  for (int n = 11; n < 15; n++) begin
    void'(add_frame(fn, 1, n, 0, $urandom_range(1, 5)));
    void'(add_frame(fn, 1, n, 0, $urandom_range(1, 5)));
  end
  r1 = add_frame(fn, 1, 15);
  r2 = add_frame(fn, 1, 16);
  wait_quiet();
  check(!result_log[r1].pass && !result_log[r2].pass, "frames after the refusals not rogue");
  ticks_and_wait(2);
  f1 = add_frame(fn, 1, 17);
  void'(add_frame(fn, 1, 17));
  wait_quiet();
  check(result_log[f1].pass, "delivery did not resume after the reset");
  check_counts(fn);
endtask

// Sequence generation
task automatic test_generation();
  int fn = 20;
  $display("sequence generation");
  setup(fn, MODE_GEN, 1, 0, 0);
  wait_regs();
  for (int i = 0; i < 3; i++) void'(add_frame(fn, 0, 0));
  void'(add_frame(fn, 1, 777));
  void'(add_frame(fn, 0, 0, 0, 3));
  void'(add_frame(fn, 0, 0));
  wait_quiet();
  select(fn);
  write(12'h118, 65534);
  read(12'h118);
  wait_regs();
  for (int i = 0; i < 3; i++) void'(add_frame(fn, 0, 0, 1, $urandom_range(1, 3)));
  wait_quiet();
  select(fn);
  read(12'h118);
  wait_regs();
  check(last_read == 1, "GenSeqNum did not wrap");
endtask

// Individual recovery keeps its timer running on discards, TakeNoSequence, the commands
task automatic test_individual();
  bit [31:0] v21, v22;
  $display("individual recovery, tagless frames and commands");
  setup(21, MODE_RCVY, 4, 2, 2, 1, 0);
  setup(22, MODE_RCVY, 4, 2, 2, 0, 1);
  wait_quiet();
  void'(add_frame(21, 1, 5));
  void'(add_frame(22, 1, 5));
  void'(add_frame(21, 0, 0));
  void'(add_frame(22, 0, 0));
  wait_quiet();
  for (int k = 0; k < 4; k++) begin
    void'(add_frame(21, 1, 5));
    void'(add_frame(22, 1, 5));
    wait_quiet();
    ticks_and_wait(1);
  end
  get_count(21, 6, v21);
  get_count(22, 6, v22);
  check(v21 == 0 && v22 >= 1, $sformatf("resets %0d (individual) and %0d", v21, v22));
  check_counts(21);
  check_counts(22);
  select(21);
  write(12'h11C, 32'h2);
  write(12'h11C, 32'h1);
  wait_regs();
  check_counts(21);
endtask

// Random streams over several paths with skew, loss, refusals and register traffic
typedef struct {
  int fn;
  int paths;
  int base;
  int count;
  int idx[3];
} stream_t;

task automatic test_random();
  stream_t st[12];
  int active;
  $display("random streams");
  tick_period = 3000;
  for (int s = 0; s < 12; s++) begin
    int hl = $urandom_range(1, 32);
    st[s].fn = 30 + s;
    st[s].paths = $urandom_range(1, 3);
    st[s].base = $urandom_range(0, 65535);
    st[s].count = $urandom_range(150, 400);
    for (int p = 0; p < 3; p++) st[s].idx[p] = 0;
    if (s >= 10)
      setup(st[s].fn, (s == 10) ? MODE_GEN : 0, hl, 0, 0);
    else
      setup(st[s].fn, MODE_RCVY, hl, $urandom_range(0, 3), $urandom_range(0, 6),
            $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 1),
            $urandom_range(0, 6), $urandom_range(0, 3), $urandom_range(0, 5));
  end
  wait_regs();

  for (int round = 0; round < 6; round++) begin
    max_open = $urandom_range(1, 3);
    active = 12;
    while (active > 0) begin
      int s = $urandom_range(0, 11);
      int p = $urandom_range(0, st[s].paths - 1);
      int lead = 0;
      int lag = st[s].idx[0];
      for (int q = 0; q < st[s].paths; q++) begin
        if (st[s].idx[q] > lead) lead = st[s].idx[q];
        if (st[s].idx[q] < lag) lag = st[s].idx[q];
      end
      // paths drift apart by up to 4 numbers
      if (st[s].idx[p] - lag > 4)
        for (int q = 0; q < st[s].paths; q++) if (st[s].idx[q] == lag) p = q;
      if (st[s].idx[p] >= st[s].count) begin
        active = 0;
        for (int q = 0; q < 12; q++)
          for (int r = 0; r < st[q].paths; r++) if (st[q].idx[r] < st[q].count) active = 1;
        continue;
      end
      if ($urandom_range(0, 99) >= 5) begin
        int seq = st[s].base + st[s].idx[p];
        bit rtag = ($urandom_range(0, 99) >= 2);
        if ($urandom_range(0, 199) == 0) seq += $urandom_range(5, 40000);
        void'(add_frame(st[s].fn, rtag, 16'(seq), $urandom_range(0, 99) >= 10,
                        $urandom_range(1, 6)));
      end
      st[s].idx[p]++;

      // register traffic while frames flow
      if ($urandom_range(0, 199) == 0) begin
        int f = st[$urandom_range(0, 9)].fn;
        select(f);
        case ($urandom_range(0, 5))
          0: write(12'h104, $urandom_range(0, 6));
          1: write(12'h108, $urandom_range(0, 6));
          2: write(12'h10C, {16'($urandom_range(0, 5)), 16'($urandom_range(0, 3))});
          3: write(12'h11C, $urandom_range(1, 3));
          4: read(12'h100 + 12'(4 * $urandom_range(0, 6)));
          default: read(12'h010 + 12'(4 * $urandom_range(0, 3)));
        endcase
      end
      if (frame_q.size() > 20) while (frame_q.size() > 5) @(posedge clk);
    end
    wait_quiet();
    for (int s = 0; s < 12; s++) begin
      check_counts(st[s].fn);
      st[s].base = st[s].base + st[s].count + $urandom_range(0, 3);
      for (int p = 0; p < 3; p++) st[s].idx[p] = 0;
    end
    for (int w = 0; w < 4; w++) read(12'h010 + 12'(4 * w));
    write(12'h010, 32'hFFFF_FFFF);
    write(12'h014, 32'hFFFF_FFFF);
    wait_regs();
  end
  tick_period = 0;
  wait_quiet();
endtask

// Counter reads while frames of the function run at full rate. Every read must include
// exactly the frames whose counts reached the counters before it.
task automatic test_count_race();
  int fn = 23;
  bit [31:0] first_count;
  $display("counter reads racing frames");
  setup(fn, MODE_RCVY, 32, 2, 0);
  wait_quiet();
  get_count(fn, 0, first_count);
  race_fn = fn;
  race_cycle_q.delete();
  race_count_q.delete();
  race_cycle_q.push_back(0);
  race_count_q.push_back(first_count);
  max_open = 3;
  for (int n = 0; n < 4000; n++) void'(add_frame(fn, 1, n));
  while (frame_q.size() > 0) begin
    read(12'h120);
    wait_regs();
    repeat ($urandom_range(0, 5)) @(posedge clk);
  end
  wait_quiet();
  race_fn = -1;
  max_open = 1;
  check(race_reads > 500, $sformatf("only %0d racing reads", race_reads));
  check_counts(fn);
endtask

// Clears of the latent status in every cycle around a latent error of function 1
task automatic test_latent_clear_race();
  int fn = 1;
  $display("latent status cleared as errors are found");
  setup(fn, MODE_RCVY, 8, 2, 0, 0, 0, 1, 0, 1, 0);
  wait_quiet();
  void'(add_frame(fn, 1, 3));
  wait_quiet();
  for (int offset = 0; offset < 24; offset++) begin
    tick_req++;
    repeat (offset) @(posedge clk);
    write(12'h010, 32'hFFFF_FFFF);
    wait_quiet();
    repeat (700) @(posedge clk);
    read(12'h010);
    wait_regs();
  end
  setup(fn, MODE_OFF, 1, 0, 0);
  write(12'h010, 32'hFFFF_FFFF);
  wait_quiet();
endtask

// Timer registers written on a live function restart their timers with the new value
task automatic test_timer_write();
  int fn = 30;
  int first;
  $display("timer registers written on a live function");
  setup(fn, MODE_RCVY, 4, 2, 0);
  wait_quiet();
  void'(add_frame(fn, 1, 700));
  wait_quiet();
  select(fn);
  write(12'h104, 3);
  wait_quiet();
  ticks_and_wait(2);
  select(fn);
  read(12'h110);
  wait_regs();
  check(!last_read[16], "reset within two ticks of a FRER_RESET_MSEC write of 3");
  ticks_and_wait(1);
  select(fn);
  read(12'h110);
  wait_regs();
  check(last_read[16], "no reset at the third tick after a FRER_RESET_MSEC write of 3");
  first = add_frame(fn, 1, 9000);
  wait_quiet();
  check(result_log[first].pass, "no fresh start after the reset");
  check_counts(fn);

  // latent error test period written after the restart, with one path silent
  fn = 31;
  setup(fn, MODE_RCVY, 8, 2, 0, 0, 0, 1, 3, 0, 0);
  wait_quiet();
  for (int n = 0; n < 10; n++) void'(add_frame(fn, 1, n));
  wait_quiet();
  select(fn);
  write(12'h10C, 32'd2);
  wait_quiet();
  ticks_and_wait(1);
  check(!m_latent[fn], "latent error test on the first tick after a FRER_LATENT_PERIOD write of 2");
  ticks_and_wait(1);
  check(m_latent[fn], "no latent error test at the second tick after a FRER_LATENT_PERIOD write");
  write(12'h010, 32'd1 << (fn % 32));
  wait_regs();
  check_counts(fn);
endtask

function automatic int sign(int value);
  return value > 0 ? 1 : value < 0 ? -1 : 0;
endfunction

// Replication over two paths whose skew walks to 30 both ways and to random targets, across
// the wrap, with copies lost on both paths. The leading path sends one new number a slot while
// the other pauses, and the lagging path catches up in bursts of 6 to 15 duplicates. Every
// number must pass exactly once.
task automatic test_replication(int runs, int count);
  $display("replication runs, %0d of %0d numbers", runs, count);
  for (int run = 0; run < runs; run++) begin
    int fn = 60 + run % 60;
    int wrap_at = $urandom_range(12, 26);
    int base = 65536 - wrap_at;
    int target = run % 3 == 0 ? 30 : run % 3 == 1 ? -30 : ($urandom_range(0, 1) ? 30 : -30);
    int first_lossy = $urandom_range(0, 1);
    int skew = 0, skew_min = 0, skew_max = 0, extremes = 0, late = 0, highest = -1;
    int pos[2] = '{0, 0};
    int lost[2] = '{0, 0};
    int lose[int];
    int tags[int][$];
    int duplicates = 0, losses = 0;

    setup(fn, MODE_RCVY, 32, 2, 0);
    wait_regs();
    while ((pos[0] > pos[1] ? pos[0] : pos[1]) < count) begin
      int next_skew, top, first;
      int ends[2];
      if (skew == target) begin
        extremes++;
        target = extremes == 1 ? -target : $urandom_range(0, 60) - 30;
      end
      if (skew != 0 && sign(target - skew) == -sign(skew)) begin
        next_skew = skew - sign(skew) * $urandom_range(6, 15);
        if (sign(next_skew) != sign(skew)) next_skew = 0;
        if (sign(target - next_skew) != sign(target - skew)) next_skew = target;
      end else begin
        next_skew = skew + sign(target - skew);
      end
      top = (pos[0] > pos[1] ? pos[0] : pos[1]) + 1;
      ends[0] = next_skew >= 0 ? top : top + next_skew;
      ends[1] = next_skew >= 0 ? top - next_skew : top;

      first = $urandom_range(0, 1);
      for (int i = 0; i < 2; i++) begin
        int p = i ^ first;
        if (ends[p] > count) ends[p] = count;
        for (int n = pos[p]; n < ends[p]; n++) begin
          if (!lose.exists(n)) begin
            int lossy = n < count / 2 ? first_lossy : 1 - first_lossy;
            lose[n] = $urandom_range(0, 99) < 8 ? lossy : -1;
          end
          if (lose[n] == p) begin
            lost[p]++;
            continue;
          end
          if (n < wrap_at && highest >= wrap_at) late++;
          if (n > highest) highest = n;
          tags[n].push_back(add_frame(fn, 1, (base + n) & 'hFFFF, 1, $urandom_range(1, 4)));
        end
        if (ends[p] > pos[p]) pos[p] = ends[p];
      end
      skew = pos[0] - pos[1];
      if (skew < skew_min) skew_min = skew;
      if (skew > skew_max) skew_max = skew;
      if (frame_q.size() > 20) while (frame_q.size() > 5) @(posedge clk);
    end
    for (int p = 0; p < 2; p++)
      for (int n = pos[p]; n < count; n++)
        if (lose[n] != p) tags[n].push_back(add_frame(fn, 1, (base + n) & 'hFFFF, 1, 1));
    wait_quiet();

    for (int n = 0; n < count; n++) begin
      int k = tags.exists(n) ? passes(tags[n]) : 0;
      if (k > 1) duplicates++;
      if (k == 0) losses++;
    end
    $display("  run %0d: skew %0d to %0d, %0d and %0d copies lost, %0d copies behind the wrap, %0d duplicates, %0d losses",
             run, skew_min, skew_max, lost[0], lost[1], late, duplicates, losses);
    check(duplicates == 0 && losses == 0, $sformatf("run %0d: %0d numbers passed more than once, %0d never",
                                                   run, duplicates, losses));
    check(skew_min <= -30 && skew_max >= 30, $sformatf("run %0d did not reach a skew of 30 both ways", run));
    check(lost[0] > 0 && lost[1] > 0 && late > 0, $sformatf("run %0d lost no copy on a path or had none late across the wrap", run));
    check_counts(fn);
    setup(fn, MODE_OFF, 1, 0, 0);
    wait_regs();
  end
endtask

task automatic run_tests();
  test_registers();
  test_wrap();
  test_tick_race();
  test_refused_copy();
  test_reset_timeout();
  test_rogue();
  test_latent();
  test_refused_run();
  test_generation();
  test_individual();
  test_count_race();
  test_latent_clear_race();
  test_timer_write();
  test_random();
  test_full_rate();
  test_replication(replication_runs, 240);
endtask
