// Formal harness of the reassembly unit at two ports, checked against the ghost model

module formal_reassembly (
    input logic clk,

    // fragment streams, free
    input logic [ 1:0] frag_sof,
    input logic [ 1:0] frag_cont,
    input logic [ 3:0] frag_fcnt,
    input logic [ 3:0] frag_ccnt,
    input logic [ 1:0] frag_valid,
    input logic [15:0] frag_data,
    input logic [ 1:0] frag_end,
    input logic [ 1:0] frag_final,
    input logic [ 9:0] frag_status,

    input logic mib_ready
);

  `include "icn_drop_reasons.vh"
  `include "icn_mib_map.vh"

  localparam int NP = 2;
  localparam int KINDS = 10;
  localparam int CNT_W = 3;
  localparam int SUM_W = CNT_W + 2;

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

  function automatic logic legal_counter(input logic [5:0] counter);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < KINDS; k++) hit = hit || counter == kind_counter(k);
    return hit;
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  wire rst_n = !init_q;

  logic [ 1:0] prx_valid;
  logic [15:0] prx_data;
  logic [ 1:0] prx_first;
  logic [ 1:0] prx_end;
  logic [ 9:0] prx_status;
  logic        mib_valid;
  logic [ 3:0] mib_port;
  logic [ 5:0] mib_counter;
  logic [15:0] mib_octets;

  icn_reassembly #(
      .NUM_PORTS(NP),
      .PRESENT  (2'b11),
      .CNT_W    (CNT_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .frag_sof   (frag_sof),
      .frag_cont  (frag_cont),
      .frag_fcnt  (frag_fcnt),
      .frag_ccnt  (frag_ccnt),
      .frag_valid (frag_valid),
      .frag_data  (frag_data),
      .frag_end   (frag_end),
      .frag_final (frag_final),
      .frag_status(frag_status),
      .prx_valid  (prx_valid),
      .prx_data   (prx_data),
      .prx_first  (prx_first),
      .prx_end    (prx_end),
      .prx_status (prx_status),
      .mib_valid  (mib_valid),
      .mib_ready  (mib_ready),
      .mib_port   (mib_port),
      .mib_counter(mib_counter),
      .mib_octets (mib_octets)
  );

  wire mib_take = mib_valid && mib_ready;

  // Event port
  always_comb begin
    if (!init_q) begin
      a_mib_counter_legal : assert (!mib_valid || legal_counter(mib_counter));
      a_mib_port_present : assert (!mib_valid || mib_port < NP);
      l_out_amount : assert (!dut.out_valid_q || dut.out_amount_q != '0);
      a_mib_amount : assert (!mib_valid || (mib_octets != 16'd0 && mib_octets < (17'd1 << CNT_W)));
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_p
    wire       sof = frag_sof[p];
    wire       valid = frag_valid[p];
    wire       fend = frag_end[p];
    wire [4:0] status = frag_status[5*p+:5];

    // The port gives one strobe a cycle, and only the statuses of its contract
    always_comb begin
      assume (!(sof && valid) && !(sof && fend) && !(valid && fend));
      assume (!fend || status == ICN_RSN_OK || status == ICN_RSN_RX_ERROR ||
              status == ICN_RSN_RUNT || status == ICN_RSN_JABBER ||
              status == ICN_RSN_RX_TIMEOUT || status == ICN_RSN_RX_RESET);
      if (init_q) assume (!sof && !valid && !fend);
    end

    icn_reassembly_ghost u_ghost (
        .clk              (clk),
        .rst_n            (rst_n),
        .frag_sof         (sof),
        .frag_cont        (frag_cont[p]),
        .frag_fcnt        (frag_fcnt[2*p+:2]),
        .frag_ccnt        (frag_ccnt[2*p+:2]),
        .frag_valid       (valid),
        .frag_data        (frag_data[8*p+:8]),
        .frag_end         (fend),
        .frag_final       (frag_final[p]),
        .frag_status      (status),
        .exp_valid        (),
        .exp_data         (),
        .exp_first        (),
        .exp_end          (),
        .exp_status       (),
        .exp_frag_rx      (),
        .exp_smd_error    (),
        .exp_ass_error    (),
        .exp_ass_ok       (),
        .exp_drop         (),
        .exp_drop_reason  (),
        .exp_from_cont    (),
        .exp_cont_expected(),
        .exp_clean        (),
        .exp_outcome      (),
        .live             (),
        .opened           (),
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

    wire       o_valid = prx_valid[p];
    wire [7:0] o_data = prx_data[8*p+:8];
    wire       o_first = prx_first[p];
    wire       o_end = prx_end[p];
    wire [4:0] o_status = prx_status[5*p+:5];

    // the unit's raw events of this port
    wire       ev_frag_rx = dut.g_port[p].g_present.ev_frag_rx;
    wire       ev_smd_error = dut.g_port[p].g_present.ev_smd_error;
    wire       ev_ass_error = dut.g_port[p].g_present.ev_ass_error;
    wire       ev_ass_ok = dut.g_port[p].g_present.ev_ass_ok;
    wire       ev_drop = dut.g_port[p].g_present.ev_drop;
    wire [4:0] ev_drop_reason = dut.g_port[p].g_present.ev_drop_reason;

    // Frames ended by the unit, by stream end or by drop event
    logic [1:0] ended_q = 2'd0;
    wire        outcome = o_end || ev_drop;
    always_ff @(posedge clk) ended_q <= init_q ? 2'd0 : ended_q + 2'(outcome);

    // Receive stream framing
    logic stream_open_q = 1'b0;
    always_ff @(posedge clk) begin
      if (init_q || o_end) stream_open_q <= 1'b0;
      else if (o_valid) stream_open_q <= 1'b1;
    end

    always_comb begin
      if (!init_q) begin
        // a continuation's bytes pass only with the expected frame and fragment counts
        a_count_order : assert (!(o_valid && u_ghost.exp_from_cont) || u_ghost.exp_cont_expected);

        // the stream is exactly the bytes taken, in order, framed as the rules frame them
        a_bytes : assert (o_valid == u_ghost.exp_valid);
        a_data : assert (!o_valid || o_data == u_ghost.exp_data);
        a_first : assert (o_first == (u_ghost.exp_valid && u_ghost.exp_first));
        a_end : assert (o_end == u_ghost.exp_end);
        a_status : assert (!o_end || o_status == u_ghost.exp_status);

        // an errored or aborted frame never ends OK
        a_ok_clean : assert (!(o_end && o_status == ICN_RSN_OK) || u_ghost.exp_clean);

        // every opened frame ends exactly once
        a_once : assert (2'(u_ghost.opened - ended_q - 2'(outcome)) == 2'(u_ghost.live));
        a_outcome_time : assert (outcome == u_ghost.exp_outcome);

        // receive stream format
        a_first_opens : assert (!o_valid || o_first == !stream_open_q);
        a_end_after_byte : assert (!o_end || (stream_open_q && !o_valid));

        // counter events
        a_ev_frag_rx : assert (ev_frag_rx == u_ghost.exp_frag_rx);
        a_ev_smd_error : assert (ev_smd_error == u_ghost.exp_smd_error);
        a_ev_ass_error : assert (ev_ass_error == u_ghost.exp_ass_error);
        a_ev_ass_ok : assert (ev_ass_ok == u_ghost.exp_ass_ok);
        a_ev_drop : assert (ev_drop == u_ghost.exp_drop);
        a_ev_drop_reason : assert (!ev_drop || ev_drop_reason == u_ghost.exp_drop_reason);
      end
    end

    // Lemmas: the unit's context is the ghost's
    always_comb begin
      if (!init_q) begin
        l_in : assert ({dut.g_port[p].g_present.u_port.in_sof_q,
                        dut.g_port[p].g_present.u_port.in_cont_q,
                        dut.g_port[p].g_present.u_port.in_fcnt_q,
                        dut.g_port[p].g_present.u_port.in_ccnt_q,
                        dut.g_port[p].g_present.u_port.in_valid_q,
                        dut.g_port[p].g_present.u_port.in_data_q,
                        dut.g_port[p].g_present.u_port.in_end_q,
                        dut.g_port[p].g_present.u_port.in_final_q,
                        dut.g_port[p].g_present.u_port.in_status_q} ==
                       {u_ghost.s_sof, u_ghost.s_cont, u_ghost.s_fcnt, u_ghost.s_ccnt,
                        u_ghost.s_valid, u_ghost.s_data, u_ghost.s_end, u_ghost.s_final,
                        u_ghost.s_status});
        l_open : assert (dut.g_port[p].g_present.u_port.ctx_open_q == u_ghost.frame);
        l_over : assert (dut.g_port[p].g_present.u_port.ctx_over_q == u_ghost.over);
        l_fcnt : assert (dut.g_port[p].g_present.u_port.ctx_fcnt_q == u_ghost.fc);
        l_ccnt : assert (dut.g_port[p].g_present.u_port.ctx_ccnt_q == u_ghost.next_cc);
        l_multi : assert (dut.g_port[p].g_present.u_port.ctx_multi_q == u_ghost.conts);
        l_len : assert (dut.g_port[p].g_present.u_port.ctx_len_q == u_ghost.count);
        l_crc : assert (dut.g_port[p].g_present.u_port.ctx_crc_q == u_ghost.crc);
        l_active : assert (dut.g_port[p].g_present.u_port.pkt_active_q == u_ghost.mpkt);
        l_pass : assert (dut.g_port[p].g_present.u_port.pkt_pass_q == u_ghost.take);
        l_status_legal : assert (!u_ghost.s_end || u_ghost.s_status == ICN_RSN_OK ||
                                 u_ghost.s_status == ICN_RSN_RX_ERROR ||
                                 u_ghost.s_status == ICN_RSN_RUNT ||
                                 u_ghost.s_status == ICN_RSN_JABBER ||
                                 u_ghost.s_status == ICN_RSN_RX_TIMEOUT ||
                                 u_ghost.s_status == ICN_RSN_RX_RESET);
        l_one_strobe : assert (!(u_ghost.s_sof && u_ghost.s_valid) &&
                               !(u_ghost.s_sof && u_ghost.s_end) &&
                               !(u_ghost.s_valid && u_ghost.s_end));
        l_count_max : assert (u_ghost.count <= 11'd1522);
        l_over_full : assert (!u_ghost.over || u_ghost.count == 11'd1522);
        l_take_live : assert (!u_ghost.take || (u_ghost.mpkt && u_ghost.frame));
        l_live_takes : assert (!(u_ghost.mpkt && u_ghost.frame) || u_ghost.take);
        l_take_expected : assert (!(u_ghost.take && u_ghost.cur_cont) || u_ghost.cur_expected);
        l_stream_open : assert ((o_end ? 1'b0 : (o_valid || stream_open_q)) ==
                                (u_ghost.live && u_ghost.count != 11'd0));
        l_first_byte : assert (!u_ghost.exp_valid || u_ghost.exp_first == (u_ghost.count == 11'd1));
      end
    end

    // Reachability of the cases the checks speak about
    always_comb begin
      if (!init_q) begin
        c_cont_byte : cover (o_valid && u_ghost.exp_from_cont);
        c_abort_after_bytes : cover (o_end && o_status == ICN_RSN_REASSEMBLY);
        c_abort_before_bytes : cover (ev_drop && ev_drop_reason == ICN_RSN_REASSEMBLY);
        c_smd_error : cover (ev_smd_error);
        c_cut : cover (o_end && o_status == ICN_RSN_RX_ERROR);
        c_drop_event_out : cover (mib_take && mib_port == p &&
                                  mib_counter == ICN_MIB_DROP_BASE + ICN_RSN_RUNT);
        c_merged_out : cover (mib_take && mib_port == p && mib_octets > 16'd1);
      end
    end

    // Pending events: produced minus the amounts emitted is what the port's event queue and the
    // output register hold, unless an event has ever found its count full
    logic ovf_seen_q = 1'b0;
    always_ff @(posedge clk)
      ovf_seen_q <= !init_q && (ovf_seen_q || dut.g_port[p].g_present.ev_lost);

    wire [KINDS-1:0] produced;
    assign produced[0] = ev_frag_rx;
    assign produced[1] = ev_smd_error;
    assign produced[2] = ev_ass_error;
    assign produced[3] = ev_ass_ok;
    assign produced[4] = ev_drop && ev_drop_reason == ICN_RSN_REASSEMBLY;
    assign produced[5] = ev_drop && ev_drop_reason == ICN_RSN_RX_RESET;
    assign produced[6] = ev_drop && ev_drop_reason == ICN_RSN_JABBER;
    assign produced[7] = ev_drop && ev_drop_reason == ICN_RSN_RX_TIMEOUT;
    assign produced[8] = ev_drop && ev_drop_reason == ICN_RSN_RX_ERROR;
    assign produced[9] = ev_drop && ev_drop_reason == ICN_RSN_RUNT;

    wire             head_valid = dut.g_port[p].g_present.u_mib_queue.mib_valid;
    wire [      5:0] head_counter = dut.g_port[p].g_present.u_mib_queue.mib_counter;
    wire [     15:0] head_octets = dut.g_port[p].g_present.u_mib_queue.mib_octets;
    wire [CNT_W-1:0] head_amount = head_octets[CNT_W-1:0];

    always_comb begin
      if (!init_q) begin
        a_drop_reason_known : assert (!ev_drop || (|produced[9:4]));
        l_head_legal : assert (!head_valid || legal_counter(head_counter));
        l_head_amount : assert (!head_valid || (head_amount != '0 && head_octets[15:CNT_W] == '0));
      end
    end

    for (genvar k = 0; k < KINDS; k++) begin : g_kind
      logic [SUM_W-1:0] produced_q = '0;
      logic [SUM_W-1:0] emitted_q = '0;

      wire emit_now = mib_take && mib_port == p && mib_counter == kind_counter(k);
      wire out_here = dut.out_valid_q && dut.out_port_q == p &&
          dut.out_counter_q == kind_counter(k);

      always_ff @(posedge clk) begin
        produced_q <= init_q ? '0 : produced_q + SUM_W'(produced[k]);
        emitted_q  <= init_q ? '0 : emitted_q + (emit_now ? SUM_W'(mib_octets) : '0);
      end

      wire [CNT_W-1:0] count = dut.g_port[p].g_present.u_mib_queue.mq_count_q[CNT_W*k+:CNT_W];
      wire [SUM_W-1:0] held = SUM_W'(count) +
          (head_valid && head_counter == kind_counter(k) ? SUM_W'(head_amount) : '0) +
          (out_here ? SUM_W'(dut.out_amount_q) : '0);

      always_comb begin
        if (!init_q) begin
          l_nonzero : assert (dut.g_port[p].g_present.u_mib_queue.mq_nonzero_q[k] == (count != '0));
          a_events_kept : assert (ovf_seen_q || produced_q - emitted_q == held);
        end
      end
    end
  end

endmodule
