// Bound checks of the reassembly unit: each port against the ghost model, the event queues and
// the event port

module icn_reassembly_port_sva (
    input logic clk,
    input logic rst_n,

    // fragment stream
    input logic       frag_sof,
    input logic       frag_cont,
    input logic [1:0] frag_fcnt,
    input logic [1:0] frag_ccnt,
    input logic       frag_valid,
    input logic [7:0] frag_data,
    input logic       frag_end,
    input logic       frag_final,
    input logic [4:0] frag_status,

    // receive stream
    input logic       prx_valid,
    input logic [7:0] prx_data,
    input logic       prx_first,
    input logic       prx_end,
    input logic [4:0] prx_status,

    // counter events
    input logic       ev_frag_rx,
    input logic       ev_smd_error,
    input logic       ev_ass_error,
    input logic       ev_ass_ok,
    input logic       ev_drop,
    input logic [4:0] ev_drop_reason
);

  `include "icn_drop_reasons.vh"

  logic       exp_valid;
  logic [7:0] exp_data;
  logic       exp_first;
  logic       exp_end;
  logic [4:0] exp_status;
  logic       exp_frag_rx;
  logic       exp_smd_error;
  logic       exp_ass_error;
  logic       exp_ass_ok;
  logic       exp_drop;
  logic [4:0] exp_drop_reason;
  logic       exp_from_cont;
  logic       exp_cont_expected;
  logic       exp_clean;
  logic       exp_outcome;
  logic       live;
  logic [1:0] opened;

  icn_reassembly_ghost u_ghost (
      .clk              (clk),
      .rst_n            (rst_n),
      .frag_sof         (frag_sof),
      .frag_cont        (frag_cont),
      .frag_fcnt        (frag_fcnt),
      .frag_ccnt        (frag_ccnt),
      .frag_valid       (frag_valid),
      .frag_data        (frag_data),
      .frag_end         (frag_end),
      .frag_final       (frag_final),
      .frag_status      (frag_status),
      .exp_valid        (exp_valid),
      .exp_data         (exp_data),
      .exp_first        (exp_first),
      .exp_end          (exp_end),
      .exp_status       (exp_status),
      .exp_frag_rx      (exp_frag_rx),
      .exp_smd_error    (exp_smd_error),
      .exp_ass_error    (exp_ass_error),
      .exp_ass_ok       (exp_ass_ok),
      .exp_drop         (exp_drop),
      .exp_drop_reason  (exp_drop_reason),
      .exp_from_cont    (exp_from_cont),
      .exp_cont_expected(exp_cont_expected),
      .exp_clean        (exp_clean),
      .exp_outcome      (exp_outcome),
      .live             (live),
      .opened           (opened),
      .mpkt             (),
      .take             (),
      .frame            (),
      .over             (),
      .fc               (),
      .next_cc          (),
      .conts            (),
      .count            (),
      .crc              ()
  );

  // Fragment stream contract of the port
  a_frag_one_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(frag_sof && frag_valid) && !(frag_sof && frag_end) && !(frag_valid && frag_end));

  a_frag_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      frag_end |-> frag_status inside {ICN_RSN_OK, ICN_RSN_RX_ERROR, ICN_RSN_RUNT,
                                       ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT, ICN_RSN_RX_RESET});

  // A continuation's bytes pass only with the expected frame and fragment counts
  a_count_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prx_valid && exp_from_cont |-> exp_cont_expected);

  // The stream is exactly the bytes taken, in order, framed as the rules frame them
  a_bytes_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_valid |-> prx_valid && prx_data == exp_data && prx_first == exp_first);

  a_bytes_only_expected :
  assert property (@(posedge clk) disable iff (!rst_n) prx_valid |-> exp_valid);

  a_end_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_end |-> prx_end && prx_status == exp_status);

  a_end_only_expected :
  assert property (@(posedge clk) disable iff (!rst_n) prx_end |-> exp_end);

  // An errored or aborted frame never ends OK
  a_ok_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      prx_end && prx_status == ICN_RSN_OK |-> exp_clean);

  // Every opened frame ends exactly once, by stream end or drop event
  logic [1:0] ended_q;
  wire        outcome = prx_end || ev_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ended_q <= 2'd0;
    else ended_q <= ended_q + 2'(outcome);
  end

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      2'(opened - ended_q - 2'(outcome)) == 2'(live));

  a_outcome_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) exp_outcome |-> outcome);

  a_outcome_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) outcome |-> exp_outcome);

  // Receive stream format
  logic stream_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stream_open_q <= 1'b0;
    else if (prx_end) stream_open_q <= 1'b0;
    else if (prx_valid) stream_open_q <= 1'b1;
  end

  a_first_with_byte :
  assert property (@(posedge clk) disable iff (!rst_n) prx_first |-> prx_valid);

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) prx_valid |-> prx_first == !stream_open_q);

  a_end_after_byte :
  assert property (@(posedge clk) disable iff (!rst_n) prx_end |-> stream_open_q && !prx_valid);

  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      prx_end |-> prx_status inside {ICN_RSN_OK, ICN_RSN_FCS, ICN_RSN_RUNT, ICN_RSN_OVERSIZE,
                                     ICN_RSN_RX_ERROR, ICN_RSN_JABBER, ICN_RSN_RX_TIMEOUT,
                                     ICN_RSN_REASSEMBLY, ICN_RSN_RX_RESET});

  // Counter events
  a_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      {ev_frag_rx, ev_smd_error, ev_ass_error, ev_ass_ok, ev_drop} ==
      {exp_frag_rx, exp_smd_error, exp_ass_error, exp_ass_ok, exp_drop});

  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_drop |-> ev_drop_reason == exp_drop_reason);

  a_drop_reason_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_drop |-> ev_drop_reason inside {ICN_RSN_REASSEMBLY, ICN_RSN_RX_RESET, ICN_RSN_JABBER,
                                         ICN_RSN_RX_TIMEOUT, ICN_RSN_RX_ERROR, ICN_RSN_RUNT});

endmodule

module icn_reassembly_sva #(
    parameter int                   NUM_PORTS = 14,
    parameter logic [NUM_PORTS-1:0] PRESENT   = '1,
    parameter int                   CNT_W     = 10
) (
    input logic clk,
    input logic rst_n,

    input logic [  NUM_PORTS-1:0] prx_valid,
    input logic [  NUM_PORTS-1:0] prx_end,

    input logic        mib_valid,
    input logic        mib_ready,
    input logic [ 3:0] mib_port,
    input logic [ 5:0] mib_counter,
    input logic [15:0] mib_octets
);

  `include "icn_drop_reasons.vh"
  `include "icn_mib_map.vh"

  localparam int KINDS = 10;

  // counter number of each event kind, in the order of the port's event queue
  function automatic logic [5:0] kind_counter(input int kind);
    case (kind)
      0: return ICN_MIB_MM_FRAG_RX;
      1: return ICN_MIB_MM_SMD_ERROR;
      2: return ICN_MIB_MM_ASS_ERROR;
      3: return ICN_MIB_MM_ASS_OK;
      4: return ICN_MIB_DROP_BASE + ICN_RSN_REASSEMBLY;
      5: return ICN_MIB_DROP_BASE + ICN_RSN_RX_RESET;
      6: return ICN_MIB_DROP_BASE + ICN_RSN_JABBER;
      7: return ICN_MIB_DROP_BASE + ICN_RSN_RX_TIMEOUT;
      8: return ICN_MIB_DROP_BASE + ICN_RSN_RX_ERROR;
      default: return ICN_MIB_DROP_BASE + ICN_RSN_RUNT;
    endcase
  endfunction

  icn_handshake_sva #(
      .WIDTH(26)
  ) u_mib_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (mib_valid),
      .ready  (mib_ready),
      .payload({mib_port, mib_counter, mib_octets})
  );

  a_mib_port_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      mib_valid |-> mib_port < NUM_PORTS && PRESENT[mib_port]);

  a_mib_amount :
  assert property (@(posedge clk) disable iff (!rst_n)
      mib_valid |-> mib_octets != 16'd0 && mib_octets < (17'd1 << CNT_W));

  wire mib_take = mib_valid && mib_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    if (PRESENT[p]) begin : g_present
      // Head of the port's event queue
      wire             head_valid = g_port[p].g_present.u_mib_queue.mib_valid;
      wire [      5:0] head_counter = g_port[p].g_present.u_mib_queue.mib_counter;
      wire [     15:0] head_octets = g_port[p].g_present.u_mib_queue.mib_octets;
      wire [CNT_W-1:0] head_amount = head_octets[CNT_W-1:0];
      wire             head_take = g_port[p].g_present.u_mib_queue.mib_ready;

      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) !g_port[p].g_present.ev_lost)
      else $error("reassembly event lost: a pending count was full");

      a_take_held :
      assert property (@(posedge clk) disable iff (!rst_n) head_take |-> head_valid);

      // A head not taken stays as it is. Verilator samples $past of these hierarchical wires
      // wrongly, so we keep the previous head in flops of our own.
      logic        held_q;
      logic [ 5:0] held_counter_q;
      logic [15:0] held_octets_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q         <= 1'b0;
          held_counter_q <= '0;
          held_octets_q  <= '0;
        end else begin
          held_q         <= head_valid && !head_take;
          held_counter_q <= head_counter;
          held_octets_q  <= head_octets;
        end
      end

      a_head_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_q |-> head_valid && head_counter == held_counter_q && head_octets == held_octets_q);

      a_head_amount :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_valid |-> head_amount != '0 && head_octets < (17'd1 << CNT_W));

      a_head_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_valid |-> head_counter inside {ICN_MIB_MM_FRAG_RX, ICN_MIB_MM_SMD_ERROR,
                                              ICN_MIB_MM_ASS_ERROR, ICN_MIB_MM_ASS_OK,
                                              ICN_MIB_DROP_BASE + ICN_RSN_REASSEMBLY,
                                              ICN_MIB_DROP_BASE + ICN_RSN_RX_RESET,
                                              ICN_MIB_DROP_BASE + ICN_RSN_JABBER,
                                              ICN_MIB_DROP_BASE + ICN_RSN_RX_TIMEOUT,
                                              ICN_MIB_DROP_BASE + ICN_RSN_RX_ERROR,
                                              ICN_MIB_DROP_BASE + ICN_RSN_RUNT});

      // Events produced minus events taken is what the event queue's counts, its output register
      // and the unit's output register hold. The sums wrap two bits above what a port can hold.
      wire [KINDS-1:0] produced = {
        g_port[p].g_present.ev_drop && g_port[p].g_present.ev_drop_reason == ICN_RSN_RUNT,
        g_port[p].g_present.ev_drop && g_port[p].g_present.ev_drop_reason == ICN_RSN_RX_ERROR,
        g_port[p].g_present.ev_drop && g_port[p].g_present.ev_drop_reason == ICN_RSN_RX_TIMEOUT,
        g_port[p].g_present.ev_drop && g_port[p].g_present.ev_drop_reason == ICN_RSN_JABBER,
        g_port[p].g_present.ev_drop && g_port[p].g_present.ev_drop_reason == ICN_RSN_RX_RESET,
        g_port[p].g_present.ev_drop && g_port[p].g_present.ev_drop_reason == ICN_RSN_REASSEMBLY,
        g_port[p].g_present.ev_ass_ok,
        g_port[p].g_present.ev_ass_error,
        g_port[p].g_present.ev_smd_error,
        g_port[p].g_present.ev_frag_rx
      };

      for (genvar k = 0; k < KINDS; k++) begin : g_kind
        localparam int SUM_W = CNT_W + 2;

        logic [SUM_W-1:0] produced_q;
        logic [SUM_W-1:0] taken_q;

        wire taken_now = mib_take && mib_port == p && mib_counter == kind_counter(k);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            produced_q <= '0;
            taken_q    <= '0;
          end else begin
            produced_q <= produced_q + SUM_W'(produced[k]);
            taken_q    <= taken_q + (taken_now ? SUM_W'(mib_octets) : '0);
          end
        end

        wire head_here = head_valid && head_counter == kind_counter(k);
        wire out_here = mib_valid && mib_port == p && mib_counter == kind_counter(k);

        wire [CNT_W-1:0] count = g_port[p].g_present.u_mib_queue.mq_count_q[CNT_W*k+:CNT_W];
        wire [SUM_W-1:0] held = SUM_W'(count) + (head_here ? SUM_W'(head_amount) : '0) +
            (out_here ? SUM_W'(mib_octets) : '0);

        a_events_kept :
        assert property (@(posedge clk) disable iff (!rst_n) produced_q - taken_q == held);
      end

    end else begin : g_absent
      a_absent_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) !prx_valid[p] && !prx_end[p]);
    end
  end

endmodule

bind icn_reassembly_port icn_reassembly_port_sva u_sva (.*);

bind icn_reassembly icn_reassembly_sva #(
    .NUM_PORTS(NUM_PORTS),
    .PRESENT  (PRESENT),
    .CNT_W    (CNT_W)
) u_sva (
    .*
);
