// Qci testbench: the region 11 register map, filter matching, each drop reason and latch with
// its clear, filter counters, IPV classes, and the stream gate schedule against the bench's own
// model of the list arithmetic through list changes, holds, refusals and time steps.

`timescale 1ns / 1ps

module tb_qci #(
    parameter int QCI_GATES  = 16,
    parameter int QCI_METERS = 64
);

  `include "qci_model.svh"
  `include "qci_bench.svh"

  // Gate engine events, for the cover report
  int cov_ev[8];
  int cov_cut = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_gate.v7_do) begin
      cov_ev[dut.u_gate.v7_event]++;
      if (dut.u_gate.v7_event == 3'd2 && dut.u_gate.gs_run_q[dut.u_gate.v7_gate] &&
          !dut.u_gate.gs_hold_q[dut.u_gate.v7_gate])
        cov_cut++;
    end
  end

  // Gate g of the full-size tests. With fewer gates the numbers fold, which from 4 gates keeps the
  // gates of one test apart. The admin-state tests keep clear of gate 0, which the filters of the
  // match tests still use, and the octet test of gates 0 and 1, whose lists still run then.
  function automatic int gt(input int g);
    return g % NG;
  endfunction

  function automatic int gt_admin(input int g);
    return (g < NG) ? g : 1 + (g - 1) % (NG - 1);
  endfunction

  // Meter m of the full-size tests, folded the same way
  function automatic int mt(input int m);
    return m % NM;
  endfunction

  task automatic wait_until(input longint t);
    while (now_ns() < t) @(posedge clk);
  endtask

  // one frame, judged by the model, with the reason the test expects written out as well
  task automatic expect_one(input bit stream, input int handle, input int pcp, input int len,
                            input int exp_reason, input int port = 0, input bit trap = 0,
                            input bit dei = 0);
    send(stream, handle, pcp, dei, len, port, trap);
    drain();
    check(last_result.reason == exp_reason && last_result.drop == (exp_reason != RSN_OK),
          $sformatf("frame of handle %0d len %0d: reason %0d, expected %0d", handle, len,
                    last_result.reason, exp_reason));
  endtask

  task automatic check_counters(input int f);
    wr(A_FSEL, f);
    for (int c = 0; c < 6; c++) rd_check(A_FCOUNT + 4 * c, m_cnt[f][c]);
  endtask

  task automatic test_register_map();
    bit [11:0] unmapped[$] = '{12'h00C, 12'h010, 12'h0FC, 12'h10C, 12'h110, 12'h138, 12'h140,
                               12'h224, 12'h22C, 12'h244, 12'h28C, 12'h2FC, 12'h30C, 12'h380,
                               12'h420, 12'h500, 12'hFFC};
    bit [11:0] read_only[$] = '{A_GSTATUS, A_GERR, A_OBASE_HI, A_OBASE_LO, A_OBASE_NS, A_OCYCLE,
                                A_OLEN, A_OENTRY, A_OENTRY + 4, A_OENTRY + 8, A_FCOUNT,
                                A_FCOUNT + 20, A_METER + 24, A_METER + 28};
    $display("register map");
    $fflush();
    // reset values
    rd_check(A_FSEL, 0);
    rd_check(A_GSEL, 0);
    rd_check(A_MSEL, 0);
    foreach (read_only[i]) begin
      if (read_only[i] == A_GSTATUS) rd_check(read_only[i], 32'h4);
      else if (read_only[i] < A_METER) rd_check(read_only[i], 0);
    end
    for (int f = 0; f < NF; f += 127) begin
      wr(A_FSEL, f);
      rd_check(A_FKEY, 0);
      rd_check(A_FCTRL, 0);
      rd_check(A_FSTATUS, 0);
      for (int c = 0; c < 6; c++) rd_check(A_FCOUNT + 4 * c, 0);
    end
    for (int g = 0; g < NG; g += NG - 1) begin
      wr(A_GSEL, g);
      rd_check(A_GCTRL, 1);
      rd_check(A_GSTATUS, 4);
      rd_check(A_GCMD, 0);
      rd_check(A_GERR, 0);
      for (int a = A_ABASE_HI; a <= A_ALEN; a += 4) rd_check(a, 0);
      for (int e = 0; e < 8; e++) begin
        for (int w = 0; w < 3; w++) begin
          rd_check(A_AENTRY + 16 * e + 4 * w, 0);
          rd_check(A_OENTRY + 16 * e + 4 * w, 0);
        end
      end
    end
    // errors
    foreach (unmapped[i]) begin
      rd_check(unmapped[i], 0, 1);
      wr(unmapped[i], 32'hFFFF_FFFF, 1);
    end
    foreach (read_only[i]) wr(read_only[i], 32'hFFFF_FFFF, 1);
    rd_check(A_GSTATUS, 4);
    // field masks
    wr(A_FSEL, 32'hFFFF_FFFF);
    rd_check(A_FSEL, 32'h7F);
    wr(A_GSEL, 0);
    wr(A_GSEL, 32'hFFFF_FFFF, NG < 16);
    rd_check(A_GSEL, NG < 16 ? 0 : 32'hF);
    if (NG < 16) begin
      // a gate past the table is refused in the select and in a filter
      wr(A_GSEL, NG, 1);
      rd_check(A_GSEL, 0);
      wr(A_GSEL, NG - 1);
      rd_check(A_GSEL, NG - 1);
      wr(A_FCTRL, NG << 16, 1);
      rd_check(A_FCTRL, 0);
      wr(A_FCTRL, (NG - 1) << 16);
      rd_check(A_FCTRL, (NG - 1) << 16);
      wr(A_FCTRL, 0);
    end
    wr(A_MSEL, 0);
    wr(A_MSEL, 32'hFFFF_FFFF, NM < 64);
    rd_check(A_MSEL, NM < 64 ? 0 : 32'h3F);
    if (NM < 64) begin
      // a meter past the table is refused in the select and in a filter
      wr(A_MSEL, NM, 1);
      rd_check(A_MSEL, 0);
      wr(A_MSEL, NM - 1);
      rd_check(A_MSEL, NM - 1);
      wr(A_FCTRL, NM << 24, 1);
      rd_check(A_FCTRL, 0);
      wr(A_FCTRL, (NM - 1) << 24);
      rd_check(A_FCTRL, (NM - 1) << 24);
      wr(A_FCTRL, 0);
    end
    wr(A_FKEY, 32'hFFFF_FFFF);
    rd_check(A_FKEY, 32'h000F_FF01);
    wr(A_FCTRL, 32'hFFFF_FFFF, NG < 16 || NM < 64);
    rd_check(A_FCTRL, (NG < 16 || NM < 64) ? 0 : 32'hFF0F_07FF);
    wr(A_GCTRL, 32'hFFFF_FFFF);
    rd_check(A_GCTRL, 32'h0000_03F1);
    wr(A_ABASE_HI, 32'hFFFF_FFFF);
    rd_check(A_ABASE_HI, 32'hFFFF);
    wr(A_ABASE_LO, 32'hFFFF_FFFF);
    rd_check(A_ABASE_LO, 32'hFFFF_FFFF);
    wr(A_ABASE_NS, 32'hFFFF_FFFF);
    rd_check(A_ABASE_NS, 32'h3FFF_FFFF);
    wr(A_ACYCLE, 32'hFFFF_FFFF);
    rd_check(A_ACYCLE, 32'h3FFF_FFFF);
    wr(A_ALEN, 32'hFFFF_FFFF);
    rd_check(A_ALEN, 32'hF);
    wr(A_AENTRY + 16 * 7, 32'hFFFF_FFFF);
    rd_check(A_AENTRY + 16 * 7, 32'hF1);
    wr(A_AENTRY + 16 * 7 + 4, 32'hFFFF_FFFF);
    rd_check(A_AENTRY + 16 * 7 + 4, 32'h3FFF_FFFF);
    wr(A_AENTRY + 16 * 7 + 8, 32'hFFFF_FFFF);
    rd_check(A_AENTRY + 16 * 7 + 8, 32'h0FFF_FFFF);
    rd_check(A_AENTRY + 16 * 7, 32'hF1);
    rd_check(A_AENTRY + 16 * 6 + 4, 0);
    // back to reset values
    wr(A_FKEY, 0);
    wr(A_FCTRL, 0);
    wr(A_GCTRL, 1);
    for (int a = A_ABASE_HI; a <= A_ALEN; a += 4) wr(a, 0);
    for (int w = 0; w < 3; w++) wr(A_AENTRY + 16 * 7 + 4 * w, 0);
    wr(A_FSEL, 0);
    wr(A_GSEL, 0);
    wr(A_MSEL, 0);
  endtask

  task automatic test_match();
    $display("filter match");
    $fflush();
    set_filter(5, 0, 5, 0, 3, 0, 50, 0, 0, 0, 0);
    set_filter(10, 1, 5, 0, 3, 0, 100, 0, 0, 0, 0);
    set_filter(20, 1, 5, 0, 0, 1, 200, 0, 0, 0, 0);
    set_filter(30, 1, 0, 1, 3, 0, 300, 0, 0, 0, 0);
    set_filter(40, 1, 0, 1, 0, 1, 400, 0, 0, 0, 0);
    expect_one(1, 5, 3, 150, RSN_MAX_SDU);
    expect_one(1, 5, 3, 100, RSN_OK);
    expect_one(1, 5, 1, 250, RSN_MAX_SDU);
    expect_one(1, 5, 1, 150, RSN_OK);
    expect_one(1, 6, 3, 350, RSN_MAX_SDU);
    expect_one(0, 5, 3, 350, RSN_MAX_SDU);
    expect_one(0, 5, 2, 450, RSN_MAX_SDU);
    expect_one(1, 7, 7, 399, RSN_OK);
    expect_one(1, 5, 3, 1500, RSN_OK, 0, 1);
    expect_one(1, 5, 3, 1500, RSN_OK, 14);
    // a filter that becomes valid takes over
    set_filter(5, 1, 5, 0, 3, 0, 50, 0, 0, 0, 0);
    expect_one(1, 5, 3, 60, RSN_MAX_SDU);
    check_counters(5);
    check_counters(10);
    check_counters(20);
    check_counters(30);
    check_counters(40);
    for (int f = 5; f <= 40; f += 5) set_filter(f, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic test_reasons();
    bit [31:0] v;
    $display("drop reasons and latches");
    $fflush();
    // maximum SDU without the block
    set_filter(50, 1, 50, 0, 0, 1, 500, 0, 0, 0, 0);
    expect_one(1, 50, 0, 501, RSN_MAX_SDU);
    expect_one(1, 50, 0, 500, RSN_OK);
    expect_one(1, 50, 0, 501, RSN_MAX_SDU);
    // blocked due to oversize, and its clear
    set_filter(51, 1, 51, 0, 0, 1, 500, 0, 0, 0, 1);
    expect_one(1, 51, 0, 100, RSN_OK);
    expect_one(1, 51, 0, 600, RSN_MAX_SDU);
    rd_check(A_FSTATUS, 1);
    expect_one(1, 51, 0, 100, RSN_BLOCKED);
    expect_one(1, 51, 0, 900, RSN_BLOCKED);
    wr(A_FSTATUS, 0);
    rd_check(A_FSTATUS, 1);
    wr(A_FSTATUS, 1);
    rd_check(A_FSTATUS, 0);
    expect_one(1, 51, 0, 100, RSN_OK);
    // gate closed by its admin state
    set_filter(52, 1, 52, 0, 0, 1, 0, gt_admin(3), 0, 0, 0);
    set_gate_ctrl(gt_admin(3), 0, 0, 0, 0, 0);
    expect_one(1, 52, 0, 64, RSN_GATE_CLOSED);
    set_gate_ctrl(gt_admin(3), 1, 0, 0, 0, 0);
    expect_one(1, 52, 0, 64, RSN_OK);
    // meter that was never set up
    set_filter(53, 1, 53, 0, 0, 1, 0, gt_admin(3), mt(10), 1, 0);
    expect_one(1, 53, 0, 64, RSN_METER_RED);
    // closed due to invalid rx, latched until cleared
    set_filter(55, 1, 55, 0, 0, 1, 0, gt_admin(4), 0, 0, 0);
    set_gate_ctrl(gt_admin(4), 0, 0, 0, 1, 0);
    expect_one(1, 55, 0, 64, RSN_GATE_CLOSED);
    rd_check(A_GSTATUS, 32'h0001_0000);
    set_gate_ctrl(gt_admin(4), 1, 0, 0, 1, 0);
    expect_one(1, 55, 0, 64, RSN_GATE_CLOSED);
    wr(A_GCMD, 4);
    rd_check(A_GSTATUS, 32'h0001_0004);
    wr(A_GCMD, 2);
    rd_check(A_GSTATUS, 32'h0000_0004);
    expect_one(1, 55, 0, 64, RSN_OK);
    // an oversize frame is dropped before the gate and does not latch it
    set_filter(56, 1, 56, 0, 0, 1, 100, gt_admin(4), 0, 0, 0);
    set_gate_ctrl(gt_admin(4), 0, 0, 0, 1, 0);
    expect_one(1, 56, 0, 200, RSN_MAX_SDU);
    rd_check(A_GSTATUS, 32'h0000_0000);
    set_gate_ctrl(gt_admin(4), 1, 0, 0, 0, 0);
    for (int f = 50; f <= 56; f++) check_counters(f);
  endtask

  task automatic test_ipv();
    bit [2:0] cls;
    $display("internal priority values");
    $fflush();
    for (int p = 0; p < 15; p++) cfg_pcp_map[24*p+:24] = rand32();
    set_filter(57, 1, 57, 0, 0, 1, 0, gt_admin(5), 0, 0, 0);
    set_gate_ctrl(gt_admin(5), 1, 1, 6, 0, 0);
    for (int p = 0; p < 14; p++) begin
      expect_one(1, 57, 0, 64, RSN_OK, p);
      cls = cfg_pcp_map[24*p+18+:3];
      check(last_result.remap && last_result.cls == cls, $sformatf(
            "port %0d: IPV 6 gives class %0d, expected %0d", p, last_result.cls, cls));
    end
    set_gate_ctrl(gt_admin(5), 1, 0, 6, 0, 0);
    expect_one(1, 57, 0, 64, RSN_OK, 3);
    check(!last_result.remap, "class changed without an IPV");
    // a dropped frame gets no IPV
    set_gate_ctrl(gt_admin(5), 0, 1, 2, 0, 0);
    expect_one(1, 57, 0, 64, RSN_GATE_CLOSED, 3);
    set_gate_ctrl(gt_admin(5), 1, 0, 0, 0, 0);
  endtask

  // A random list for gate g, starting base_lead ns from now
  task automatic random_list(input int g, input longint base_lead, input int min_ivl);
    entry_t x;
    int len = rnd(1, 8);
    longint sum = 0;
    longint cyc;
    for (int e = 0; e < 8; e++) begin
      x.open = rnd(0, 2) != 0;
      x.ipv_valid = rnd(0, 1);
      x.ipv = rnd(0, 7);
      x.interval = (e < len) ? rnd(min_ivl, min_ivl * 20) : rnd(0, 2000);
      x.octets = 0;
      if (e < len) sum += x.interval;
      write_entry(g, e, x);
    end
    case (rnd(0, 2))
      0: cyc = sum;
      1: cyc = sum + rnd(100, 20000);
      default: cyc = (sum > 2 * min_ivl) ? sum - rnd(1, sum / 2) : sum;
    endcase
    write_admin(g, now_ns() + base_lead, cyc, len);
  endtask

  task automatic frames_for(input longint span, input int first_filter, input int count);
    longint t_end = now_ns() + span;
    while (now_ns() < t_end) begin
      send(1, first_filter + rnd(0, count - 1), 0, 0, rnd(64, 400), rnd(0, 13));
      repeat (rnd(4, 60)) @(posedge clk);
    end
    drain();
  endtask

  task automatic test_schedule();
    bit [31:0] v;
    $display("gate schedules");
    $fflush();
    for (int i = 0; i < 4; i++) begin
      automatic int g = gt(8 + i);
      set_filter(60 + i, 1, 60 + i, 0, 0, 1, 0, g, 0, 0, 0);
      random_list(g, rnd(5000, 30000), 1000);
      config_change(g, 1);
    end
    frames_for(150_000, 60, 4);
    for (int i = 0; i < 4; i++) begin
      automatic int g = gt(8 + i);
      wr(A_GSEL, g);
      rd_val(A_GSTATUS, v);
      check(v[1:0] == 2'b10, $sformatf("gate %0d status %08x after its swap", g, v));
      rd_check(A_OLEN, m_alen[g]);
      rd_check(A_OCYCLE, m_acycle[g]);
      rd_check(A_OBASE_NS, m_abase[g] % NS_PER_S);
      rd_check(A_OBASE_LO, m_abase[g] / NS_PER_S);
      // the admin half now holds what ran before: zeros after reset
      for (int e = 0; e < 8; e++) rd_check(A_AENTRY + 16 * e + 4, m_list[g][!m_half[g]][e].interval);
      for (int e = 0; e < 8; e++) rd_check(A_OENTRY + 16 * e + 4, m_list[g][m_half[g]][e].interval);
    end
    // changes while lists run: some cut a cycle, some hold after the last whole cycle
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 4; i++) begin
        automatic int g = gt(8 + i);
        random_list(g, rnd(3000, 120_000), 1000);
        config_change(g, 1);
        wr(A_GSEL, g);
        wr(A_ALEN, 3, 1);
        wr(A_AENTRY + 4, 5000, 1);
        wr(A_GCMD, 1, 1);
      end
      frames_for(130_000, 60, 4);
      for (int i = 0; i < 4; i++) begin
        automatic int g = gt(8 + i);
        wr(A_GSEL, g);
        rd_val(A_GSTATUS, v);
        check(v[1:0] == 2'b10, $sformatf("gate %0d status %08x after its swap", g, v));
        for (int e = 0; e < 8; e++) rd_check(A_AENTRY + 16 * e, {24'd0,
            m_list[g][!m_half[g]][e].ipv_valid, m_list[g][!m_half[g]][e].ipv, 3'd0,
            m_list[g][!m_half[g]][e].open});
      end
    end
    // the shortest intervals, and lists across a second boundary; the jump stops every list
    time_jump((now_ns() / NS_PER_S + 1) * NS_PER_S - 40_000);
    for (int i = 0; i < 2; i++) begin
      automatic int g = gt(8 + i);
      random_list(g, rnd(20000, 30000), 100);
      config_change(g, 1);
    end
    frames_for(80_000, 60, 2);
  endtask

  task automatic test_refusals();
    int g_13;
    entry_t x;
    $display("refused changes");
    $fflush();
    g_13 = gt(13);
    x = '{1, 0, 0, 5000, 0};
    for (int e = 0; e < 8; e++) write_entry(g_13, e, x);
    write_admin(g_13, now_ns() + 50_000, 20_000, 0);
    config_change(g_13, 0);
    write_admin(g_13, now_ns() + 50_000, 20_000, 9);
    config_change(g_13, 0);
    write_admin(g_13, now_ns() + 50_000, 99, 2);
    config_change(g_13, 0);
    write_admin(g_13, now_ns() + 50_000, 1_000_000_000, 2);
    config_change(g_13, 0);
    write_admin(g_13, now_ns() - 1000, 20_000, 2);
    config_change(g_13, 0);
    write_admin(g_13, now_ns() + 500, 20_000, 2);
    config_change(g_13, 0);
    // nanoseconds of 10^9 or more
    write_admin(g_13, now_ns() + 50_000, 20_000, 2);
    wr(A_ABASE_NS, 1_000_000_000);
    config_change(g_13, 0);
    // an illegal interval inside the list, then beyond its length
    x.interval = 99;
    write_entry(g_13, 2, x);
    write_admin(g_13, now_ns() + 50_000, 20_000, 3);
    config_change(g_13, 0);
    write_admin(g_13, now_ns() + 50_000, 20_000, 2);
    x.interval = 1_000_000_000;
    write_entry(g_13, 3, x);
    config_change(g_13, 1);
    // while pending: admin registers, list and ConfigChange refuse, latch clears do not
    wr(A_GSEL, g_13);
    wr(A_ABASE_NS, 0, 1);
    wr(A_ALEN, 1, 1);
    wr(A_AENTRY + 16, 0, 1);
    wr(A_GCMD, 1, 1);
    wr(A_GCMD, 6);
    rd_check(A_GERR, m_gerr[g_13]);
    wait_until(m_abase[g_13] + 30_000);
    // a base time 3 us ahead is accepted; the admin half now holds the old operational list
    x.interval = 5000;
    for (int e = 0; e < 4; e++) write_entry(g_13, e, x);
    write_admin(g_13, now_ns() + 3000, 20_000, 4);
    config_change(g_13, 1);
    wait_until(m_abase[g_13] + 30_000);
  endtask

  task automatic test_time_step();
    int g_14;
    bit [31:0] v;
    int len1;
    $display("time step");
    $fflush();
    g_14 = gt(14);
    set_filter(66, 1, 66, 0, 0, 1, 0, g_14, 0, 0, 0);
    set_gate_ctrl(g_14, 1, 1, 5, 0, 0);
    random_list(g_14, 10_000, 2000);
    config_change(g_14, 1);
    wait_until(m_abase[g_14] + 20_000);
    len1 = m_alen[g_14];
    random_list(g_14, 200_000, 2000);
    config_change(g_14, 1);
    frames_for(5000, 66, 1);
    time_jump(now_ns() - NS_PER_S);
    repeat (4) @(posedge clk);
    wr(A_GSEL, g_14);
    rd_val(A_GSTATUS, v);
    check(v[1:0] == 2'b00 && v[2] == 1 && v[7:4] == 4'hD, $sformatf("status %08x after a time step", v));
    rd_check(A_OLEN, len1);
    frames_for(5000, 66, 1);
    set_gate_ctrl(g_14, 0, 0, 0, 0, 0);
    expect_one(1, 66, 0, 64, RSN_GATE_CLOSED);
    set_gate_ctrl(g_14, 1, 0, 0, 0, 0);
  endtask

  // Octet limits of entries, with and without the latch
  task automatic test_octets();
    int g_12;
    entry_t x;
    int idx;
    longint start;
    bit [31:0] v;
    $display("octet limits");
    $fflush();
    g_12 = gt_admin(12);
    set_filter(70, 1, 70, 0, 0, 1, 0, g_12, 0, 0, 0);
    set_filter(71, 1, 71, 0, 0, 1, 0, g_12, 0, 0, 0);
    x = '{1, 0, 0, 40_000, 3000};
    write_entry(g_12, 0, x);
    x = '{0, 0, 0, 10_000, 0};
    write_entry(g_12, 1, x);
    write_admin(g_12, now_ns() + 10_000, 50_000, 2);
    config_change(g_12, 1);
    for (int pass = 0; pass < 3; pass++) begin
      // the middle of the open entry of the next cycle
      do @(posedge clk); while (gm[g_12].view(now_ns()).open == 0 || gm[g_12].view(now_ns()).run_id < 0);
      wait_until(gm[g_12].view(now_ns()).run_id + 5000);
      if (pass == 2) set_gate_ctrl(g_12, 1, 0, 0, 0, 1);
      expect_one(1, 70, 0, 1500, RSN_OK);
      expect_one(1, 71, 0, 1400, RSN_OK);
      expect_one(1, 70, 0, 200, RSN_GATE_CLOSED);
      expect_one(1, 71, 0, 100, pass == 2 ? RSN_GATE_CLOSED : RSN_OK);
      wait_until(gm[g_12].view(now_ns()).run_id + 45_000);
    end
    wr(A_GSEL, g_12);
    rd_val(A_GSTATUS, v);
    check(v[17] == 1, "octets-exceeded latch not set");
    do @(posedge clk); while (gm[g_12].view(now_ns()).open == 0);
    wait_until(gm[g_12].view(now_ns()).run_id + 5000);
    expect_one(1, 70, 0, 64, RSN_GATE_CLOSED);
    wr(A_GCMD, 4);
    rd_val(A_GSTATUS, v);
    check(v[17] == 0, "octets-exceeded latch not cleared");
    expect_one(1, 70, 0, 64, RSN_OK);
    check_counters(70);
    check_counters(71);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", rng_state)) $display("seed %0d", rng_state);
    for (int p = 0; p < 15; p++) cfg_pcp_map[24*p+:24] = 24'hFAC688;
    reset_dut();
    test_register_map();
    test_match();
    test_reasons();
    test_ipv();
    test_refusals();
    test_schedule();
    test_octets();
    test_time_step();
    for (int f = 50; f < 72; f++) if (m_key[f].valid) check_counters(f);
    $display("gate events: check %0d, swap %0d (cutting a cycle %0d), hold %0d, cycle %0d, entry %0d",
             cov_ev[1], cov_ev[2], cov_cut, cov_ev[3], cov_ev[4], cov_ev[5]);
    check(cov_cut > 0 && cov_ev[3] > 0, "no cut cycle or no hold in the schedule tests");
    finish();
  end

  initial begin
    #60ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
