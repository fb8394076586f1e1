// Test environment: the tests run as methods of one class
`timescale 1ns/1ps

interface tb_if (input logic clk_core);
  import tb_pkg::*;

  logic                 rst_core_n = 0;
  logic [NUM_SPUR-1:0]  rst_spur_rx_n = '0;
  logic [NUM_SPUR-1:0]  rst_spur_tx_n = '0;
  logic [NUM_TRUNK-1:0] rst_trunk_rx_n = '0;
  logic [NUM_TRUNK-1:0] rst_trunk_tx_n = '0;
  logic                 irq;
  logic                 ptp_pps;
  logic [47:0]          ptp_time_sec;
  logic [29:0]          ptp_time_ns;
  logic                 ptp_time_valid;
  logic [NUM_SPUR-1:0]  mii_rx_dv, mii_tx_en;
  logic [NUM_TRUNK-1:0] gmii_rx_dv, gmii_tx_en;

  // The core clock never stops, so its cycle count follows from the time
  function automatic longint unsigned core_cycles();
    return longint'($realtime / 2.5);
  endfunction
endinterface

package tb_env_pkg;
  import tb_pkg::*;
  import tb_apb::*;

  // Methods of a class are not inlined by Verilator, which keeps the generated code small.
  class tb_env;
    virtual tb_if vif;
    apb_master    apb;
    string        test_name;
    int           seed;
    rng           gen;

    function new(virtual tb_if vif, apb_master apb, string test_name, int seed);
      this.vif = vif;
      this.apb = apb;
      this.test_name = test_name;
      this.seed = seed;
      gen = new(seed);
    endfunction

    `include "tb_util.svh"
    `include "tests_basic.svh"
    `include "tests_traffic.svh"
    `include "tests_errors.svh"
    `include "tests_resets.svh"
    `include "tests_review.svh"
    `include "tests_cases.svh"
    `include "tests_ptp.svh"
    `include "tests_preempt.svh"
    `include "tests_sched.svh"
    `include "tests_fit.svh"
    `include "tests_ts.svh"
    `include "tests_frer.svh"
    `include "tests_qci.svh"
    `include "tests_flood.svh"
    `include "tests_reasons.svh"
    `include "tests_ports.svh"
    `include "tests_layout.svh"

    task run();
      fork
        host_poller();
      join_none
      case (test_name)
        "smoke":       test_smoke();
        "registers":   test_registers();
        "latency":     test_latency();
        "vlan":        test_vlan();
        "aging":       test_aging();
        "host":        test_host();
        "host_pop":    test_host_pop();
        "congestion":  test_congestion();
        "traffic":     test_traffic();
        "line_rate":   test_line_rate();
        "errors_rx":   test_errors_rx();
        "jabber":      test_jabber();
        "rx_timeout":  test_rx_timeout();
        "tx_watchdog": test_tx_watchdog();
        "tx_max_bytes": test_tx_max_bytes();
        "reset_lines": test_reset_lines();
        "reset_port":  test_reset_port();
        "reset_core":  test_reset_core();
        "reset_tx_release": test_reset_tx_release();
        "reset_rx_end": test_reset_rx_end();
        "desc_flood":  test_desc_flood();
        "cell_drain":  test_cell_drain();
        "short_frame": test_short_frame();
        "bad_sa":      test_bad_sa();
        "cases":       test_cases();
        "ptp":         test_ptp();
        "blocking":    test_blocking();
        "preempt_random_1", "preempt_random_2", "preempt_random_3": test_preempt_random();
        "preempt_errors":  test_preempt_errors();
        "preempt_corners": test_preempt_corners();
        "preempt_resets":  test_preempt_resets();
        "gates":       test_gates();
        "gate_cases":  test_gate_cases();
        "gate_spur":   test_gate_spur();
        "cbs":         test_cbs();
        "fit_verify":  test_fit_verify();
        "fit_preempt": test_fit_preempt();
        "timestamps":  test_timestamps();
        "frer_replication_1": test_frer_replication(1);
        "frer_replication_2": test_frer_replication(2);
        "frer_replication_3": test_frer_replication(3);
        "frer_cases_1":     test_frer_cases(1);
        "frer_cases_2":     test_frer_cases(2);
        "frer_cases_3":     test_frer_cases(3);
        "frer_cases_4":     test_frer_cases(4);
        "stream_id":        test_stream_id();
        "qci_1":            test_qci(1);
        "qci_2":            test_qci(2);
        "qci_3":            test_qci(3);
        "mpacket_flood":    test_mpacket_flood();
        "rx_reason_long":   test_rx_reason_long();
        "rx_reason_preamble": test_rx_reason_preamble();
        "preempt_order":    test_preempt_order();
        "tx_reenable":      test_tx_reenable();
        "host_controls":    test_host_controls();
        "absent_ports":     test_absent_ports();
        "absent_flood":     test_absent_flood();
        default: begin
          fail($sformatf("unknown test %s", test_name));
          verdict();
        end
      endcase
      finish_test();
    endtask
  endclass

endpackage
