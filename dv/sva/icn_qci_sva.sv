// Bound checkers of the Qci pipeline: slots, the meter interlock, refreshes that never wait,
// one result per frame in order, and the counter and register paths

module icn_qci_sva #(
    parameter int METERS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        qc_valid,
    input logic        qc_ready,
    input logic        qc_res_valid,
    input logic        cfg_req,
    input logic        cfg_ack,
    // entry and stages
    input logic [ 1:0] slot,
    input logic        walk_done,
    input logic        op_valid,
    input logic [ 2:0] op_kind,
    input logic        op_meter_use,
    input logic [ 5:0] op_meter,
    input logic [ 5:0] sweep_meter,
    input logic [ 5:0] vld,
    input logic [ 5:0] use_meter,
    input logic [35:0] meters,
    input logic        st_wr_en,
    input logic        cfg_wr_en,
    // counters and register operations
    input logic        ev_valid,
    input logic        cnt_gnt,
    input logic        sw_valid,
    input logic        sw_ready,
    input logic        sw_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] FRAME = 3'd0;
  localparam logic [2:0] INIT = 3'd1;
  localparam logic [2:0] REFRESH = 3'd2;

  // Slots: frames taken in slot 1 and entering in slot 0, register operations in slot 1,
  // the walk and the sweep in slot 3
  a_take_slot :
  assert property (qc_valid && qc_ready |-> slot == 2'd1 && init_done);
  a_frame_slot :
  assert property (op_valid && op_kind == FRAME |-> slot == 2'd0);
  a_sw_slot :
  assert property (op_valid && op_kind != FRAME && op_kind != INIT && op_kind != REFRESH |->
                   slot == 2'd1);
  a_bg_slot :
  assert property (op_valid && (op_kind == INIT || op_kind == REFRESH) |-> slot == 2'd3);

  // The background slot is never lost, so every meter is refreshed every 64 rounds. The sweep
  // keeps 64 steps with fewer meters, and a step past the last meter issues nothing.
  wire bg_meter = !walk_done || (int'(sweep_meter) < METERS);

  a_bg_every_round :
  assert property (slot == 2'd3 && bg_meter |->
                   op_valid && (op_kind == (walk_done ? REFRESH : INIT)));
  a_bg_idle_step :
  assert property (slot == 2'd3 && !bg_meter |-> !op_valid);
  a_refresh_sweep :
  assert property (op_valid && op_kind == REFRESH |-> op_meter == sweep_meter);

  // Interlock: an operation on a meter never enters while one of it is in M0 to M4
  for (genvar s = 0; s < 5; s++) begin : g_entry
    a_interlock :
    assert property (op_valid && op_meter_use |->
                     !(vld[s] && use_meter[s] && meters[6*s+:6] == op_meter));
  end

  // so no two operations of one meter are ever in flight together
  for (genvar i = 0; i < 6; i++) begin : g_pair_i
    for (genvar j = i + 1; j < 6; j++) begin : g_pair_j
      a_one_per_meter :
      assert property (!(vld[i] && vld[j] && use_meter[i] && use_meter[j] &&
                         meters[6*i+:6] == meters[6*j+:6]));
    end
  end

  // Writes come only from the stages that own them
  a_bucket_write :
  assert property (st_wr_en |-> vld[5] && use_meter[5]);
  a_settings_write :
  assert property (cfg_wr_en |-> vld[3] && use_meter[3]);

  // One result per frame, in order, with at most three frames between intake and result
  int in_flight;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= 0;
    else in_flight <= in_flight + int'(qc_valid && qc_ready) - int'(qc_res_valid);
  end

  a_result_owner :
  assert property (qc_res_valid |-> in_flight > 0);
  a_flight_bound :
  assert property (in_flight <= 3);

  // Counter events are frames, so at least four cycles apart, and reads wait for a free cycle
  a_event_spacing :
  assert property (ev_valid |-> !$past(ev_valid, 1) && !$past(ev_valid, 2) && !$past(ev_valid, 3));
  a_read_free_cycle :
  assert property (cnt_gnt |-> !ev_valid);

  // One register access at a time, and one pipeline operation per access
  bit cfg_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cfg_open <= 1'b0;
    else if (cfg_req) cfg_open <= 1'b1;
    else if (cfg_ack) cfg_open <= 1'b0;
  end

  a_cfg_single :
  assert property (cfg_req |-> !cfg_open);
  a_cfg_ack_owner :
  assert property (cfg_ack |-> cfg_open && !cfg_req);
  a_sw_done_owner :
  assert property (sw_done |-> cfg_open && !sw_valid);

endmodule

bind icn_qci icn_qci_sva #(
    .METERS(METERS)
) u_qci_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .qc_valid    (qc_valid),
    .qc_ready    (qc_ready),
    .qc_res_valid(qc_res_valid),
    .cfg_req     (cfg_req),
    .cfg_ack     (cfg_ack),
    .slot        (u_issue.iss_slot_q),
    .walk_done   (u_issue.walk_done),
    .op_valid    (op_valid),
    .op_kind     (op_kind),
    .op_meter_use(op_meter_use),
    .op_meter    (op_meter),
    .sweep_meter (u_issue.iss_sweep_q),
    .vld         (u_pipe.vld_q),
    .use_meter   ({u_pipe.rec_q[5][3], u_pipe.rec_q[4][3], u_pipe.rec_q[3][3],
                   u_pipe.rec_q[2][3], u_pipe.rec_q[1][3], u_pipe.rec_q[0][3]}),
    .meters      ({u_pipe.rec_q[5][9:4], u_pipe.rec_q[4][9:4], u_pipe.rec_q[3][9:4],
                   u_pipe.rec_q[2][9:4], u_pipe.rec_q[1][9:4], u_pipe.rec_q[0][9:4]}),
    .st_wr_en    (u_pipe.ms_wr_en),
    .cfg_wr_en   (u_pipe.mc_wr_en),
    .ev_valid    (ev_valid),
    .cnt_gnt     (cnt_gnt),
    .sw_valid    (sw_valid),
    .sw_ready    (sw_ready),
    .sw_done     (sw_done)
);

bind icn_qci icn_handshake_sva #(
    .WIDTH(29)
) u_qci_frame_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (qc_valid),
    .ready  (qc_ready),
    .payload({qc_stream, qc_handle, qc_pcp, qc_dei, qc_len, qc_port, qc_trap})
);

bind icn_qci icn_handshake_sva #(
    .WIDTH(45)
) u_qci_sw_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (sw_valid),
    .ready  (sw_ready),
    .payload({sw_kind, sw_index, sw_field, sw_wdata})
);

// Test plan cover points
module icn_qci_pipe_cover (
    input logic clk,
    input logic rst_n,
    input logic octets_exceeded,
    input logic invalid_latched,
    input logic invalid_cleared,
    input logic ipv_open
);
  c_qci_octets_exceeded :
  cover property (@(posedge clk) disable iff (!rst_n) octets_exceeded);
  c_qci_invalid_rx_latched :
  cover property (@(posedge clk) disable iff (!rst_n) invalid_latched);
  c_qci_invalid_rx_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) invalid_cleared);
  c_qci_ipv_open :
  cover property (@(posedge clk) disable iff (!rst_n) ipv_open);
endmodule

module icn_qci_meter_cover (
    input logic clk,
    input logic rst_n,
    input logic red_cleared
);
  c_meter_red_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) red_cleared);
endmodule

bind icn_qci_pipe icn_qci_pipe_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .octets_exceeded(m3_frame && !m3_drop_sdu && !m3_closed && m3_oct_fail),
    .invalid_latched(m3_frame && !m3_drop_sdu && m3_closed && m3_inv_en_q),
    .invalid_cleared(m3_gclear && m3_field[0] && pp_inv_q[m3_index[3:0]]),
    .ipv_open       (m3_frame && m3_pass_gate && !m3_drop_meter && m3_ipv_q[3])
);

bind icn_qci_meter icn_qci_meter_cover u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .red_cleared(m3_clear_red && m3_red_latched)
);

// Reference for the filter priority tree: the number and controls of the lowest hit
module icn_qci_match_sva #(
    parameter int NF = 128,
    parameter int CW = 23
) (
    input logic          clk,
    input logic          rst_n,
    input logic          tree_load,
    input logic [NF-1:0] hits,
    input logic [CW-1:0] ctrl     [NF],
    input logic          mt_hit,
    input logic [   6:0] mt_filter,
    input logic [CW-1:0] mt_ctrl
);

  logic          ref_hit;
  logic [   6:0] ref_filter;
  logic [CW-1:0] ref_ctrl;

  always_comb begin
    ref_hit    = 1'b0;
    ref_filter = 7'd0;
    ref_ctrl   = '0;
    for (int filter = NF - 1; filter >= 0; filter--) begin
      if (hits[filter]) begin
        ref_hit    = 1'b1;
        ref_filter = 7'(filter);
        ref_ctrl   = ctrl[filter];
      end
    end
  end

  a_lowest_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_load |=> mt_hit == $past(ref_hit) &&
      (!mt_hit || (mt_filter == $past(ref_filter) && mt_ctrl == $past(ref_ctrl))))
  else $error("filter %0d hit %0b, expected %0d hit %0b", mt_filter, mt_hit, $past(ref_filter),
              $past(ref_hit));

endmodule

bind icn_qci_match icn_qci_match_sva #(
    .NF(NF),
    .CW(ICN_QCI_FC_W)
) u_match_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .tree_load(tree_load),
    .hits     (mt_hits_q),
    .ctrl     (mt_ctrl_q),
    .mt_hit   (mt_hit),
    .mt_filter(mt_filter),
    .mt_ctrl  (mt_ctrl)
);
