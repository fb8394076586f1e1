// Stream identification and FRER tests of tb_env

  // Regions 10 and 12
  localparam logic [11:0] FRER_SELECT        = 12'h000;
  localparam logic [11:0] FRER_PORT_RTAG     = 12'h004;
  localparam logic [11:0] FRER_LATENT_STATUS = 12'h010;
  localparam logic [11:0] FRER_CTRL          = 12'h100;
  localparam logic [11:0] FRER_RESET_MSEC    = 12'h104;
  localparam logic [11:0] FRER_LATENT_DIFF   = 12'h108;
  localparam logic [11:0] FRER_LATENT_PERIOD = 12'h10C;
  localparam logic [11:0] FRER_STATE         = 12'h110;
  localparam logic [11:0] FRER_HISTORY       = 12'h114;
  localparam logic [11:0] FRER_GEN_SEQ       = 12'h118;
  localparam logic [11:0] FRER_CMD           = 12'h11C;
  localparam logic [11:0] FRER_COUNT         = 12'h120;

  localparam int FC_PASSED = 0, FC_DISCARDED = 1, FC_OUT_OF_ORDER = 2, FC_ROGUE = 3, FC_LOST = 4,
                 FC_TAGLESS = 5, FC_RESETS = 6, FC_LATENT_RESETS = 7;

  localparam int RTAG_KEEP = 0, RTAG_INSERT = 1, RTAG_REMOVE = 2;
  localparam int IRQ_FRER_LATENT = 11;

  localparam logic [47:0] TALKER = 48'h0200_5E70_0001;

  function logic [47:0] listener(int index);
    return {8'h02, 8'h00, 8'h5E, 8'h70, 8'h01, 8'(index)};
  endfunction

  function logic [15:0] stream_reg(int entry, logic [3:0] offset);
    return 16'hA000 + 16'(entry * 'h10) + 16'(offset);
  endfunction

  function logic [15:0] frer_reg(logic [11:0] offset);
    return 16'hC000 + 16'(offset);
  endfunction

  function logic [31:0] frer_ctrl(int mode, int history, bit individual = 0, bit take_no_sequence = 0,
                                  bit latent = 0, int paths = 0);
    return {13'd0, 3'(paths), 2'd0, 6'(history), 1'b0, latent, take_no_sequence, individual, 2'd0, 2'(mode)};
  endfunction

  task stream_set(int entry, logic [47:0] mac, int vid, bit by_sa, int handle, bit valid = 1);
    wr(stream_reg(entry, 4'h0), mac[31:0]);
    wr(stream_reg(entry, 4'h4), {4'd0, 12'(vid), mac[47:32]});
    wr(stream_reg(entry, 4'h8), {17'd0, 7'(handle), 6'd0, by_sa, valid});
  endtask

  task frer_function(int handle, logic [31:0] ctrl, int reset_msec = 0);
    wr(frer_reg(FRER_SELECT), 32'(handle));
    wr(frer_reg(FRER_RESET_MSEC), 32'(reset_msec));
    wr(frer_reg(FRER_CTRL), ctrl);
  endtask

  task frer_rtag_ports(int settings[int]);
    logic [31:0] value = 0;
    foreach (settings[p]) value[2*p +: 2] = 2'(settings[p]);
    wr(frer_reg(FRER_PORT_RTAG), value);
  endtask

  task frer_counts(int handle, output int counts[8]);
    logic [31:0] value;
    wr(frer_reg(FRER_SELECT), 32'(handle));
    for (int c = 0; c < 8; c++) begin
      rd(frer_reg(FRER_COUNT + 12'(4 * c)), value);
      counts[c] = int'(value);
    end
  endtask

  // Checks the named counters of a function; -1 leaves a counter to the model
  task expect_frer_counts(int handle, int want[8], string what);
    int counts[8];
    string names[8] = '{"PASSED", "DISCARDED", "OUT_OF_ORDER", "ROGUE", "LOST", "TAGLESS", "RESETS",
                        "LATENT_RESETS"};
    frer_counts(handle, counts);
    for (int c = 0; c < 8; c++)
      if (want[c] >= 0 && counts[c] != want[c])
        fail($sformatf("%s: function %0d counts %0d %s, expected %0d", what, handle, counts[c], names[c], want[c]));
  endtask

  // Frame with an R-TAG (seq < 0: none); the payload repeats the number and carries a marker
  function octets_t rtag_frame(logic [47:0] da, logic [47:0] sa, int seq, int length, int vid = -1,
                               logic [7:0] marker = 0);
    octets_t f;
    put_mac(f, da);
    put_mac(f, sa);
    if (vid >= 0) begin
      f.push_back(8'h81);
      f.push_back(8'h00);
      f.push_back({4'd0, vid[11:8]});
      f.push_back(vid[7:0]);
    end
    if (seq >= 0) begin
      f.push_back(8'hF1);
      f.push_back(8'hC1);
      f.push_back(8'h00);
      f.push_back(8'h00);
      f.push_back(seq[15:8]);
      f.push_back(seq[7:0]);
    end
    f.push_back(8'h88);
    f.push_back(8'hB5);
    f.push_back(marker);
    f.push_back(seq[15:8]);
    f.push_back(seq[7:0]);
    for (int i = f.size(); i < length - 4; i++) f.push_back(8'(i));
    append_fcs(f);
    return f;
  endfunction

  function int rtag_seq_of(octets_t data);
    int off = (data.size() > 18 && data[12] == 8'h81 && data[13] == 8'h00) ? 16 : 12;
    if (data.size() < off + 10 || data[off] != 8'hF1 || data[off + 1] != 8'hC1) return -1;
    return int'({data[off + 4], data[off + 5]});
  endfunction

  function int marker_after_rtag(octets_t data);
    int off = (data.size() > 18 && data[12] == 8'h81 && data[13] == 8'h00) ? 16 : 12;
    if (rtag_seq_of(data) >= 0) off += 6;
    return data.size() > off + 2 ? int'(data[off + 2]) : -1;
  endfunction

  // Copy with an R-TAG put in before byte at, or with the one at byte at taken out and padded
  function octets_t rtag_insert(octets_t data, int at, int seq);
    octets_t out;
    for (int i = 0; i < data.size() - 4; i++) begin
      if (i == at) begin
        out.push_back(8'hF1);
        out.push_back(8'hC1);
        out.push_back(8'h00);
        out.push_back(8'h00);
        out.push_back(seq[15:8]);
        out.push_back(seq[7:0]);
      end
      out.push_back(data[i]);
    end
    append_fcs(out);
    return out;
  endfunction

  function octets_t rtag_remove(octets_t data, int at);
    octets_t out;
    for (int i = 0; i < data.size() - 4; i++) if (i < at || i >= at + 6) out.push_back(data[i]);
    while (out.size() < 60) out.push_back(8'h00);
    append_fcs(out);
    return out;
  endfunction

  function int frer_sign(int value);
    return value > 0 ? 1 : value < 0 ? -1 : 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // The replication target: one talker's stream over both trunks to a spur. It runs as three
  // parts of their own seeds so that each fits the wall-clock limit, and every part takes the
  // skew to 30 both ways, wraps the number and loses copies on both trunks.

  task test_frer_replication(int part);
    int count = 66;
    real slot_ns = 68000.0;
    int base, wrap_at, skew = 0, target, skew_min = 0, skew_max = 0, copies = 0, extremes = 0;
    int first_lossy, highest_sent = -1, late_across_wrap = 0;
    int pos[2] = '{0, 0};
    int lost_copies[2] = '{0, 0};
    int forced_loss[2];
    int lose[int];
    int seen[int];
    int duplicates = 0, losses = 0, wrap_seen = 0;
    int want[8];
    realtime t0;
    rng local_gen = new(seed * 1000 + 77 + 11 * part);
    port_agent listener_agent = agent(0);

    void'($value$plusargs("frer_count=%d", count));
    wrap_at = local_gen.range(12, 26);
    base = 65536 - wrap_at;
    target = part == 1 ? 30 : part == 2 ? -30 : (local_gen.chance(50) ? 30 : -30);
    first_lossy = local_gen.chance(50) ? 12 : 13;
    forced_loss[0] = local_gen.range(2, count / 2 - 2);
    forced_loss[1] = local_gen.range(count / 2 + 2, count - 4);
    power_on();
    fdb_static(listener(0), 1, 15'h0001);
    stream_set(0, listener(0), 1, 0, 1);
    frer_function(1, frer_ctrl(2, 32), 10);
    #20000;
    agent(0).keep_egress = 1;

    // The leading path sends one new number a slot, which keeps the spur just below its line
    // rate (a 64-byte frame with preamble and gap takes 67.2 us). The skew grows by one a slot
    // while the lagging path pauses, and shrinks in bursts from the lagging path, which carry
    // duplicates only and so cost the spur nothing.
    t0 = $realtime + 10000.0;
    for (int k = 0; (pos[0] > pos[1] ? pos[0] : pos[1]) < count; k++) begin
      int next_skew, top, first;
      int ends[2];
      realtime slot_start = t0 + real'(k) * slot_ns;

      if (skew == target) begin
        extremes++;
        target = extremes == 1 ? -target : local_gen.range(-30, 30);
      end
      if (skew != 0 && frer_sign(target - skew) == -frer_sign(skew)) begin
        next_skew = skew - frer_sign(skew) * local_gen.range(6, 15);
        if (frer_sign(next_skew) != frer_sign(skew)) next_skew = 0;
        if (frer_sign(target - next_skew) != frer_sign(target - skew)) next_skew = target;
      end else begin
        next_skew = skew + frer_sign(target - skew);
      end
      top = (pos[0] > pos[1] ? pos[0] : pos[1]) + 1;
      ends[0] = next_skew >= 0 ? top : top + next_skew;
      ends[1] = next_skew >= 0 ? top - next_skew : top;

      first = local_gen.range(0, 1);
      for (int i = 0; i < 2; i++) begin
        int p = i ^ first;
        if (ends[p] > count) ends[p] = count;
        for (int n = pos[p]; n < ends[p]; n++)
          frer_copy(p, n, count, base, wrap_at, first_lossy, forced_loss, local_gen,
                    slot_start + real'(i) * 15000.0 + real'(local_gen.range(0, 3000)),
                    lose, lost_copies, copies, highest_sent, late_across_wrap);
        if (ends[p] > pos[p]) pos[p] = ends[p];
      end
      skew = pos[0] - pos[1];
      if (skew < skew_min) skew_min = skew;
      if (skew > skew_max) skew_max = skew;
      if (slot_start > $realtime) #(slot_start - $realtime);
    end

    // The lagging path sends its last numbers in one burst
    #(slot_ns);
    for (int p = 0; p < 2; p++)
      for (int n = pos[p]; n < count; n++)
        frer_copy(p, n, count, base, wrap_at, first_lossy, forced_loss, local_gen, $realtime + 1000.0,
                  lose, lost_copies, copies, highest_sent, late_across_wrap);
    drain(6000.0, 300.0);

    // Every number exactly once at the listener
    foreach (listener_agent.egress[i]) begin
      egress_record rec = listener_agent.egress[i];
      int n;
      if (rec.tx_er || rec.abandoned) continue;
      n = rtag_seq_of(rec.data);
      if (n < 0) begin
        fail($sformatf("listener: frame without an R-TAG %s", hex(rec.data)));
        continue;
      end
      n = (n - base) & 'hFFFF;
      if (n >= count) begin
        fail($sformatf("listener: number %0d was never sent", (base + n) & 'hFFFF));
        continue;
      end
      if (seen.exists(n)) duplicates++;
      else seen[n] = 1;
      if (((base + n) & 'hFFFF) == 0) wrap_seen = 1;
    end
    for (int n = 0; n < count; n++) if (!seen.exists(n)) losses++;
    $display("frer_duplicates %0d", duplicates);
    $display("frer_losses %0d", losses);
    note($sformatf("part %0d: %0d numbers from %0d to %0d, %0d copies sent, %0d and %0d copies lost on trunks 12 and 13, skew %0d to %0d, %0d copies behind the wrap",
                   part, count, base, (base + count - 1) & 'hFFFF, copies, lost_copies[0], lost_copies[1],
                   skew_min, skew_max, late_across_wrap));
    if (duplicates != 0) fail($sformatf("%0d numbers delivered more than once", duplicates));
    if (losses != 0) fail($sformatf("%0d numbers never delivered", losses));

    // Stimulus coverage
    if (!wrap_seen) fail("the run did not pass number 0");
    if (late_across_wrap == 0) fail("no copy from before number 0 came after one from past it");
    if (skew_min > -30 || skew_max < 30) fail("the run did not reach a skew of 30 both ways");
    if (lost_copies[0] == 0 || lost_copies[1] == 0) fail("the run did not lose copies on both trunks");

    want = '{count, copies - count, -1, 0, 0, 0, 0, 0};
    expect_frer_counts(1, want, "replication");
  endtask

  // One copy of number n on trunk 12 + p, unless it is one of the copies to lose. Each number
  // loses at most one copy, on trunk first_lossy in the first half of the run and on the other
  // trunk in the second half, and each half has at least one loss.
  task frer_copy(int p, int n, int count, int base, int wrap_at, int first_lossy, int forced_loss[2], rng local_gen,
                 realtime start_at, ref int lose[int], ref int lost_copies[2], ref int copies,
                 ref int highest_sent, ref int late_across_wrap);
    line_item item;
    if (!lose.exists(n)) begin
      int lossy = n < count / 2 ? first_lossy : 25 - first_lossy;
      lose[n] = (n == forced_loss[0] || n == forced_loss[1] || local_gen.chance(8)) ? lossy : -1;
    end
    if (lose[n] == 12 + p) begin
      lost_copies[p]++;
      return;
    end
    if (n < wrap_at && highest_sent >= wrap_at) late_across_wrap++;
    if (n > highest_sent) highest_sent = n;
    item = item_of(rtag_frame(listener(0), TALKER, (base + n) & 'hFFFF, 64, -1, 8'(12 + p)));
    item.start_at = start_at;
    agent(12 + p).send(item);
    copies++;
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed cases

  // Sends each (port, number) with a gap, so that the frame-end order is the sending order
  task frer_sequence(logic [47:0] da, int ports[$], int numbers[$], real gap_ns = 20000.0);
    foreach (numbers[i]) begin
      line_item item = item_of(rtag_frame(da, TALKER, numbers[i], 64, -1, 8'(ports[i])));
      send_item(ports[i], item);
      wait_item(item);
      #(gap_ns);
    end
  endtask

  function void collect_numbers(int port, output int numbers[$], output int markers[$]);
    port_agent ag = agent(port);
    numbers.delete();
    markers.delete();
    foreach (ag.egress[i]) begin
      egress_record rec = ag.egress[i];
      if (rec.tx_er || rec.abandoned) continue;
      numbers.push_back(rtag_seq_of(rec.data));
      markers.push_back(marker_after_rtag(rec.data));
    end
  endfunction

  function string list_text(int values[$]);
    string s = "";
    foreach (values[i]) s = {s, $sformatf("%s%0d", i ? " " : "", values[i])};
    return s;
  endfunction

  task frer_case_wrap();
    int ports[$] = '{12, 12, 13, 12, 13, 13, 12, 12, 13, 13, 12, 13, 13, 13, 12, 12, 13};
    int numbers[$] = '{65532, 65533, 65532, 65535, 65533, 65534, 0, 1, 65535, 0, 3, 1, 2, 3, 2, 4, 4};
    int want_numbers[$] = '{65532, 65533, 65535, 65534, 0, 1, 3, 2, 4};
    int got[$], markers[$];
    int want[8] = '{9, 8, 4, 0, 0, 0, 0, 0};

    note("case: sequence wrap with duplicates out of order");
    fdb_static(listener(1), 1, 15'h0001);
    stream_set(1, listener(1), 1, 0, 1);
    frer_function(1, frer_ctrl(2, 8));
    #10000;
    frer_sequence(listener(1), ports, numbers);
    drain(2000.0, 200.0);
    collect_numbers(0, got, markers);
    if (got != want_numbers)
      fail($sformatf("wrap case: listener got %s, expected %s", list_text(got), list_text(want_numbers)));
    expect_frer_counts(1, want, "wrap case");
  endtask

  task frer_case_congestion();
    int got[$], markers[$];
    int want[8] = '{2, 1, 0, 0, 0, 0, 0, 0};
    logic [31:0] admission_before, admission_after, refused_before, refused_after;
    int ports[$];
    int numbers[$];

    note("case: a copy refused for congestion on one path, the other path's copy passes");
    fdb_static(listener(2), 1, 15'h0002);
    fdb_static(mac_of(1, 9), 1, 15'h0002);
    stream_set(2, listener(2), 1, 0, 2);
    frer_function(2, frer_ctrl(2, 8));
    read_counter(1, 32 + ICN_RSN_ADMISSION, admission_before);

    // Spur 1's class 0 queue is held at its limit of 4 cells by 250-byte frames
    wr(bqm_reg(12'h020), 32'd4);
    #10000;
    for (int i = 0; i < 3; i++) send(13, make_frame(mac_of(1, 9), mac_of(13, 9), 250, -1, 0, 0, 16'h88B5, gen));
    wait_sent();
    #2000;
    read_counter(1, 32 + ICN_RSN_ADMISSION, refused_before);
    ports = '{12};
    numbers = '{50};
    frer_sequence(listener(2), ports, numbers, 1000.0);
    #1000000;
    read_counter(1, 32 + ICN_RSN_ADMISSION, refused_after);
    wr(bqm_reg(12'h020), 32'h100);
    #10000;
    ports = '{13, 12, 13};
    numbers = '{50, 51, 51};
    frer_sequence(listener(2), ports, numbers);
    drain(2000.0, 200.0);

    begin
      int all[$], all_markers[$];
      collect_numbers(1, all, all_markers);
      foreach (all[i])
        if (all[i] >= 0) begin
          got.push_back(all[i]);
          markers.push_back(all_markers[i]);
        end
    end
    if (got != '{50, 51} || markers != '{13, 12})
      fail($sformatf("congestion case: listener got numbers %s from ports %s, expected 50 from 13 and 51 from 12",
                     list_text(got), list_text(markers)));
    read_counter(1, 32 + ICN_RSN_ADMISSION, admission_after);
    if (admission_after == admission_before) fail("congestion case: no copy refused at spur 1");
    expect_frer_counts(2, want, "congestion case");

    // Spur 1 sees no other frame while number 50 from trunk 12 arrives, so a refusal counted
    // then is that copy's
    if (refused_after - refused_before == 1 && got == '{50, 51} && markers == '{13, 12})
      note("cover: copy 50 from trunk 12 refused at admission on spur 1, the copy from trunk 13 passed");
    else
      note($sformatf("congestion case: %0d refusals at spur 1 while copy 50 from trunk 12 arrived",
                     refused_after - refused_before));
  endtask

  task frer_case_reset();
    int ports[$];
    int numbers[$];
    int got[$], markers[$];
    int want[8] = '{5, 2, 0, 2, 0, 0, 1, 0};
    logic [31:0] state;

    note("case: rogue numbers outside the history, then the reset timeout");
    fdb_static(listener(3), 1, 15'h0004);
    stream_set(3, listener(3), 1, 0, 3);
    frer_function(3, frer_ctrl(2, 8), 2);
    #10000;
    ports = '{12, 12, 12, 13, 12, 13};
    numbers = '{100, 101, 102, 102, 9000, 90};
    frer_sequence(listener(3), ports, numbers);
    rd(frer_reg(FRER_STATE), state);
    if (state != 32'd102) fail($sformatf("reset case: FRER_STATE %08x after the rogue numbers, expected 102", state));
    // The timer runs out at the second tick after the last frame, so at most 2 ms after it
    #2100000;
    rd(frer_reg(FRER_STATE), state);
    if (state != 32'h1FFFF) fail($sformatf("reset case: FRER_STATE %08x 2.1 ms on, expected TakeAny", state));
    ports = '{12, 13, 12};
    numbers = '{9000, 9001, 9001};
    frer_sequence(listener(3), ports, numbers);
    drain(2000.0, 200.0);
    collect_numbers(2, got, markers);
    if (got != '{100, 101, 102, 9000, 9001})
      fail($sformatf("reset case: listener got %s, expected 100 101 102 9000 9001", list_text(got)));
    expect_frer_counts(3, want, "reset case");
  endtask

  task frer_case_latent();
    int got[$], markers[$];
    logic [31:0] value;
    realtime t_ctrl;

    note("case: latent error detection on a path that goes silent");
    fdb_static(listener(4), 1, 15'h0008);
    stream_set(4, listener(4), 1, 0, 4);
    wr(frer_reg(FRER_SELECT), 32'd4);
    wr(frer_reg(FRER_LATENT_DIFF), 32'd3);
    wr(frer_reg(FRER_LATENT_PERIOD), 32'd1);
    wr(ICN_REG_IRQ_STATUS, 32'h800);
    wr(ICN_REG_IRQ_ENABLE, 32'h800);
    wr(frer_reg(FRER_CTRL), frer_ctrl(2, 8, 0, 0, 1, 2));
    t_ctrl = $realtime;

    // Both paths deliver through the first tests
    for (int n = 0; n < 8; n++) begin
      send(12, rtag_frame(listener(4), TALKER, n, 64, -1, 8'd12));
      #20000;
      send(13, rtag_frame(listener(4), TALKER, n, 64, -1, 8'd13));
      #80000;
    end
    #(t_ctrl + 2200000.0 - $realtime);
    rd(frer_reg(FRER_LATENT_STATUS), value);
    if (value[4]) fail("latent case: error flagged while both paths deliver");
    if (vif.irq !== 1'b0) fail("latent case: irq high while both paths deliver");

    // Trunk 13 goes silent
    for (int n = 8; n < 14; n++) begin
      send(12, rtag_frame(listener(4), TALKER, n, 64, -1, 8'd12));
      #100000;
    end
    #1500000;
    rd(frer_reg(FRER_LATENT_STATUS), value);
    if (!value[4]) fail($sformatf("latent case: FRER_LATENT_STATUS %08x after trunk 13 went silent", value));
    rd(ICN_REG_IRQ_STATUS, value);
    if (!value[IRQ_FRER_LATENT]) fail($sformatf("latent case: IRQ_STATUS %08x without FRER_LATENT", value));
    core_cycles_wait(4);
    if (vif.irq !== 1'b1) fail("latent case: irq low with FRER_LATENT enabled and set");
    wr(frer_reg(FRER_LATENT_STATUS), 32'h10);
    wr(ICN_REG_IRQ_STATUS, 32'h800);
    core_cycles_wait(4);
    if (vif.irq !== 1'b0) fail("latent case: irq still high after clearing FRER_LATENT");
    rd(frer_reg(FRER_LATENT_STATUS), value);
    wr(ICN_REG_IRQ_ENABLE, 32'h0);
    drain(2000.0, 200.0);
    collect_numbers(3, got, markers);
    if (got.size() != 14) fail($sformatf("latent case: listener got %0d frames, expected 14", got.size()));
  endtask

  task frer_case_generation();
    octets_t f, tagged_copy;
    logic [47:0] source = mac_of(2, 1), gen_dst = listener(5), rem_dst = listener(6);
    int settings[int];
    logic [31:0] value;

    note("case: sequence generation with R-TAG insertion, and removal");
    vlan_set(20, 15'h300C, 15'h100C);
    port_vlan(2, 20);
    fdb_static(gen_dst, 20, 15'h3000);
    fdb_static(rem_dst, 20, 15'h0008);
    stream_set(5, source, 20, 1, 5);
    frer_function(5, frer_ctrl(1, 1));
    wr(frer_reg(FRER_GEN_SEQ), 32'hFFFE);
    settings[12] = RTAG_INSERT;
    settings[13] = RTAG_INSERT;
    settings[3] = RTAG_REMOVE;
    frer_rtag_ports(settings);
    tb_model::strict[12] = 1;
    tb_model::strict[13] = 1;
    tb_model::strict[3] = 1;
    #10000;

    // Numbered on both trunks, after the SA untagged and after the VLAN tag on trunk 13
    for (int i = 0; i < 4; i++) begin
      int number = (16'hFFFE + i) & 'hFFFF;
      f = make_frame(gen_dst, source, 64 + 20 * i, -1, 0, 0, 16'h88B5, gen);
      tb_model::expect_frame(12, rtag_insert(f, 12, number));
      tagged_copy = add_tag(f, 20, 0);
      tb_model::expect_frame(13, rtag_insert(tagged_copy, 16, number));
      send_and_settle(2, f);
    end

    // A frame with an R-TAG keeps it and takes no number
    f = rtag_frame(gen_dst, source, 16'h4321, 80, -1, 8'd5);
    tb_model::expect_frame(12, f);
    tb_model::expect_frame(13, add_tag(f, 20, 0));
    send_and_settle(2, f);

    // Removal on spur 3, with and without a VLAN tag to lose as well
    f = rtag_frame(rem_dst, mac_of(12, 2), 16'h0777, 64, 20, 8'd12);
    tb_model::expect_frame(3, rtag_remove(untag(f), 12));
    send_and_settle(12, f);
    f = rtag_frame(rem_dst, mac_of(2, 2), 16'h0778, 100, -1, 8'd5);
    tb_model::expect_frame(3, rtag_remove(f, 12));
    send_and_settle(2, f);
    f = rtag_frame(rem_dst, mac_of(13, 2), 16'h0779, 100, 20, 8'd13);
    tb_model::expect_frame(3, rtag_remove(untag(f), 12));
    send_and_settle(13, f);
    drain(2000.0, 200.0);
    wait_expected(12, 100.0);
    wait_expected(13, 100.0);
    wait_expected(3, 100.0);
    wr(frer_reg(FRER_SELECT), 32'd5);
    rd(frer_reg(FRER_GEN_SEQ), value);
    if (value != 32'd2) fail($sformatf("generation case: FRER_GEN_SEQ %0d after four numbers from 65534", value));
    tb_model::strict[12] = 0;
    tb_model::strict[13] = 0;
    tb_model::strict[3] = 0;
  endtask

  // The directed cases run as parts of their own seeds. The reset case waits out a 2 ms timer
  // and the latent case two latent test periods, so each of them is a part of its own.
  localparam int FRER_CASE_PARTS = 4;

  task test_frer_cases(int part);
    gen = new(seed * 1000 + 800 + part);
    note($sformatf("frer cases part %0d of %0d", part, FRER_CASE_PARTS));
    power_on();
    agent(0).keep_egress = 1;
    case (part)
      1: begin
        frer_case_wrap();
        frer_case_congestion();
      end
      2: frer_case_generation();
      3: frer_case_reset();
      default: frer_case_latent();
    endcase
  endtask

  // ------------------------------------------------------------------------------------------
  // Stream identification: random entries and frames, each handle numbering its own frames

  typedef struct {
    bit          valid;
    bit          by_sa;
    logic [47:0] mac;
    int          vid;
    int          handle;
  } stream_entry_t;

  task test_stream_id();
    localparam int POOL = 6;
    int handles[$] = '{3, 17, 40, 77, 99, 126};
    int in_ports[$] = '{0, 1, 2, 3, 13};
    logic [47:0] pool[POOL];
    stream_entry_t entries[128];
    int next_number[int];
    int used_entries[$];
    int frames = 60, numbered = 0, unnumbered = 0, several = 0, hits[int];
    int settings[int];
    rng local_gen = new(seed * 1000 + 91);

    void'($value$plusargs("stream_frames=%d", frames));
    power_on();
    host_poll = 1;
    for (int i = 0; i < POOL; i++) pool[i] = {8'h02, 8'h00, 8'h5E, 8'h71, 8'h00, 8'(i)};
    vlan_set(30, 15'h300F, 15'h100F);
    port_vlan(2, 30);
    port_vlan(3, 30);
    for (int i = 0; i < POOL; i++) begin
      fdb_static(pool[i], 1, 15'h1000);
      fdb_static(pool[i], 30, 15'h1000);
    end
    foreach (handles[k]) begin
      frer_function(handles[k], frer_ctrl(1, 1));
      wr(frer_reg(FRER_GEN_SEQ), 32'(16'h1000 * (k + 1)));
      next_number[handles[k]] = 16'h1000 * (k + 1);
    end
    settings[12] = RTAG_INSERT;
    frer_rtag_ports(settings);

    // Entries at random places, keys drawn from a small pool so that several match one frame;
    // some name a handle without a function
    for (int n = 0; n < 24; n++) begin
      int e;
      do e = local_gen.range(0, 127); while (entries[e].valid);
      entries[e].valid = 1;
      entries[e].by_sa = local_gen.chance(50);
      entries[e].mac = pool[local_gen.range(0, POOL - 1)];
      entries[e].vid = local_gen.chance(50) ? 1 : 30;
      entries[e].handle = local_gen.chance(85) ? handles[local_gen.range(0, handles.size() - 1)] : 55;
      stream_set(e, entries[e].mac, entries[e].vid, entries[e].by_sa, entries[e].handle);
      used_entries.push_back(e);
    end
    tb_model::strict[12] = 1;
    #20000;

    for (int n = 0; n < frames; n++) begin
      int port = in_ports[local_gen.range(0, in_ports.size() - 1)];
      int vid, tag_vid = -1, handle = -1, da_index, sa_index;
      octets_t f, out_frame;
      line_item item;

      // Every few frames an entry is changed while the switch is idle
      if (n % 15 == 14) begin
        int e = used_entries[local_gen.range(0, used_entries.size() - 1)];
        wr(stream_reg(e, 4'h8), 32'd0);
        entries[e].mac = pool[local_gen.range(0, POOL - 1)];
        entries[e].by_sa = !entries[e].by_sa;
        stream_set(e, entries[e].mac, entries[e].vid, entries[e].by_sa, entries[e].handle);
        #5000;
      end

      da_index = local_gen.range(0, POOL - 1);
      do sa_index = local_gen.range(0, POOL - 1); while (sa_index == da_index);
      vid = port == 2 || port == 3 ? 30 : 1;
      if (port == 13 || local_gen.chance(30)) begin
        tag_vid = port == 13 ? (local_gen.chance(50) ? 1 : 30) : (local_gen.chance(50) ? 30 : 0);
        if (tag_vid != 0) vid = tag_vid;
      end
      f = make_frame(pool[da_index], pool[sa_index], local_gen.range(64, 120), tag_vid, 0, 0, 16'h88B5, local_gen);

      // The lowest valid entry whose key the frame carries gives the handle
      begin
        int matching = 0;
        for (int e = 127; e >= 0; e--)
          if (entries[e].valid && entries[e].vid == vid &&
              entries[e].mac == (entries[e].by_sa ? pool[sa_index] : pool[da_index])) begin
            handle = entries[e].handle;
            matching++;
          end
        if (matching > 1) several++;
      end
      out_frame = tag_vid >= 0 ? untag(f) : f;
      if (handle >= 0 && next_number.exists(handle)) begin
        out_frame = rtag_insert(out_frame, 12, next_number[handle]);
        next_number[handle] = (next_number[handle] + 1) & 'hFFFF;
        numbered++;
        hits[handle] = hits.exists(handle) ? hits[handle] + 1 : 1;
      end else begin
        unnumbered++;
      end
      tb_model::expect_frame(12, out_frame);
      item = item_of(f);
      send_item(port, item);
      wait_item(item);
      #5000;
    end

    // Neither a trapped frame nor an injected one is identified, so they take no number
    begin
      bit err;
      octets_t f = make_frame(48'h0180_C200_000E, pool[0], 64, -1, 0, 0, 16'h88B5, local_gen);
      send_and_settle(0, f);
      f = make_frame(pool[1], pool[0], 64, -1, 0, 0, 16'h88B5, local_gen);
      tb_model::expect_frame(12, f);
      repeat (4) void'(f.pop_back());
      host_inject(f, 15'h1000, 0, err);
      if (err) fail("host injection refused");
      #20000;
    end
    for (int n = 0; n < 4; n++) begin
      octets_t f = make_frame(pool[n % 2], pool[2 + n % 3], 64, -1, 0, 0, 16'h88B5, local_gen);
      int handle = -1;
      for (int e = 0; e < 128; e++)
        if (entries[e].valid && entries[e].vid == 1 &&
            entries[e].mac == (entries[e].by_sa ? pool[2 + n % 3] : pool[n % 2])) begin
          handle = entries[e].handle;
          break;
        end
      if (handle >= 0 && next_number.exists(handle)) begin
        tb_model::expect_frame(12, rtag_insert(f, 12, next_number[handle]));
        next_number[handle] = (next_number[handle] + 1) & 'hFFFF;
        numbered++;
      end else begin
        tb_model::expect_frame(12, f);
      end
      send_and_settle(1, f);
    end
    drain(3000.0, 200.0);
    wait_expected(12, 200.0);
    tb_model::strict[12] = 0;
    note($sformatf("stream identification: %0d frames numbered, %0d without a stream or function, %0d handles hit, %0d frames matching several entries",
                   numbered, unnumbered, hits.num(), several));
    if (hits.num() < 4) fail("fewer than four handles were hit");
  endtask
