// Frame-end pipeline. End events of the 29 writers are taken in round robin and their frame
// info is read in order, so several frames can be between the event and the decision. The decision stage
// handles one frame at a time: it drops, learns, asks for admission and enqueues, and hands
// the frame's counter events as one bundle to a small queue that feeds the counter port one
// event per cycle. A frame with no admission work leaves the decision stage after one cycle.

module icn_fe (
    input wire clk,
    input wire rst_n,

    // end events from writers, index = client
    input  wire [     28:0] ev_valid,
    output wire [     28:0] ev_ready,
    input  wire [29*11-1:0] ev_head,
    input  wire [29*11-1:0] ev_tail,
    input  wire [29*11-1:0] ev_len,
    input  wire [ 29*4-1:0] ev_cells,
    input  wire [ 29*5-1:0] ev_status,
    input  wire [29*48-1:0] ev_sa,

    // frame info read
    output wire        fi_req,
    output wire [10:0] fi_cell,
    input  wire        fi_gnt,
    input  wire        fi_rvalid,
    input  wire [86:0] fi_hdr,

    // learning
    output wire        learn_valid,
    input  wire        learn_ready,
    output wire [47:0] learn_mac,
    output wire [11:0] learn_vid,
    output wire [ 3:0] learn_port,

    // admission
    output wire        adm_valid,
    input  wire        adm_ready,
    output wire [14:0] adm_mask,
    output wire [ 2:0] adm_class,
    output wire [ 3:0] adm_cells,
    output wire [10:0] adm_len,
    input  wire        adm_rvalid,
    input  wire [14:0] adm_accept,
    input  wire [14:0] adm_nodesc,
    input  wire [14:0] adm_maxsdu,

    // enqueue
    output wire        enq_valid,
    input  wire        enq_ready,
    output wire [10:0] enq_head,
    output wire [10:0] enq_tail,
    output wire [10:0] enq_len,
    output wire [ 2:0] enq_class,
    output wire [14:0] enq_mask,
    output wire        enq_gen,
    output wire [15:0] enq_seq,

    // stream filtering and policing
    output wire        qc_valid,
    input  wire        qc_ready,
    output wire        qc_stream,
    output wire [ 6:0] qc_handle,
    output wire [ 2:0] qc_pcp,
    output wire        qc_dei,
    output wire [10:0] qc_len,
    output wire [ 3:0] qc_port,
    output wire        qc_trap,
    input  wire        qc_res_valid,
    input  wire        qc_res_drop,
    input  wire [ 4:0] qc_res_reason,
    input  wire        qc_res_remap,
    input  wire [ 2:0] qc_res_class,

    // frame replication and elimination
    output wire        fr_valid,
    input  wire        fr_ready,
    output wire [ 6:0] fr_handle,
    output wire        fr_rtag,
    output wire [15:0] fr_seq,
    output wire        fr_adm_valid,
    output wire        fr_adm_any,
    input  wire        fr_res_valid,
    input  wire        fr_res_pass,
    input  wire        fr_res_rogue,
    input  wire        fr_res_gen,
    input  wire [15:0] fr_res_seq,

    // free of a dropped frame
    output wire        free_valid,
    input  wire        free_ready,
    output wire [10:0] free_head,
    output wire [10:0] free_tail,
    output wire [ 3:0] free_cells,

    // egress ports that are down
    input wire [14:0] port_down,

    // a frame taken for extraction was abandoned while port 14 was down
    input wire host_down,

    // counter events
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 3:0] mib_port,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_hdr_result.vh"
  `include "icn_drop_reasons.vh"
  `include "icn_mib_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NP = ICN_NUM_PORTS;
  localparam NC = ICN_NUM_WRITERS;
  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam [5:0] CNT_PORT_DOWN = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_PORT_DOWN};
  localparam [5:0] CNT_NO_DESC = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_NO_DESC};
  localparam [5:0] CNT_ADMISSION = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_ADMISSION};
  localparam [5:0] CNT_TX_MAX_SDU = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_TX_MAX_SDU};
  localparam [5:0] CNT_FRER_DUP = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_FRER_DUP};
  localparam [5:0] CNT_FRER_ROGUE = ICN_MIB_DROP_BASE + {1'b0, ICN_RSN_FRER_ROGUE};
  localparam [3:0] HOST_PORT = ICN_HOST_PORT;
  localparam HOST_CNT_W = 4;

  // ingress port of each writer client; client 15 + p is the preemptable writer of port p
  localparam [NC*ICN_PORT_W-1:0] CLIENT_PORTS = {
    4'd13,
    4'd12,
    4'd11,
    4'd10,
    4'd9,
    4'd8,
    4'd7,
    4'd6,
    4'd5,
    4'd4,
    4'd3,
    4'd2,
    4'd1,
    4'd0,
    4'd14,
    4'd13,
    4'd12,
    4'd11,
    4'd10,
    4'd9,
    4'd8,
    4'd7,
    4'd6,
    4'd5,
    4'd4,
    4'd3,
    4'd2,
    4'd1,
    4'd0
  };

  // Frame record
  localparam F_PORT_LSB = 0;
  localparam F_HEAD_LSB = 4;
  localparam F_TAIL_LSB = 15;
  localparam F_LEN_LSB = 26;
  localparam F_CELLS_LSB = 37;
  localparam F_STATUS_LSB = 41;
  localparam F_SA_LSB = 46;
  localparam F_W = 94;

  // Count bundle: one event at the ingress port, then one per bit of a port mask
  localparam B_PORT_LSB = 0;
  localparam B_COUNTER_LSB = 4;
  localparam B_OCTETS_LSB = 10;
  localparam B_MASK_LSB = 21;
  localparam B_DOWN_LSB = 36;
  localparam B_NODESC_LSB = 51;
  localparam B_MCOUNTER_LSB = 66;
  localparam B_MAXSDU_LSB = 72;
  localparam B_FRER_LSB = 87;
  localparam B_ROGUE_BIT = 102;
  localparam B_W = 103;

  // A: event arbitration
  reg            fe_a_valid_q;
  reg  [F_W-1:0] fe_a_q;
  wire           fe_fq_in_ready;
  wire           fe_a_ok = fe_a_q[F_STATUS_LSB+:5] == ICN_RSN_OK;
  wire           fe_a_move = fe_a_valid_q && fe_fq_in_ready && (!fe_a_ok || fi_gnt);
  wire           fe_a_free = !fe_a_valid_q || fe_a_move;

  wire [ NC-1:0] fe_ev_grant;
  // the event is selected by the one-hot grant, so the index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    4:0] fe_ev_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire           fe_ev_any;

  icn_arb_rr #(
      .N    (NC),
      .IDX_W(5)
  ) u_ev_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ev_valid),
      .advance    (fe_a_free),
      .grant      (fe_ev_grant),
      .grant_idx  (fe_ev_idx),
      .grant_valid(fe_ev_any)
  );

  assign ev_ready = fe_a_free ? fe_ev_grant : {NC{1'b0}};

  // Winner's event through an AND-OR select on the one-hot grant
  reg     [F_W-1:0] fe_ev_pick;
  integer           client_idx;
  always @(*) begin
    fe_ev_pick = {F_W{1'b0}};
    for (client_idx = 0; client_idx < NC; client_idx = client_idx + 1) begin
      if (fe_ev_grant[client_idx]) begin
        fe_ev_pick = fe_ev_pick | {
          ev_sa[48*client_idx+:48],
          ev_status[5*client_idx+:5],
          ev_cells[4*client_idx+:4],
          ev_len[11*client_idx+:11],
          ev_tail[11*client_idx+:11],
          ev_head[11*client_idx+:11],
          CLIENT_PORTS[ICN_PORT_W*client_idx+:ICN_PORT_W]
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_a_valid_q <= 1'b0;
      fe_a_q       <= {F_W{1'b0}};
    end else if (fe_a_free) begin
      fe_a_valid_q <= fe_ev_any;
      if (fe_ev_any) fe_a_q <= fe_ev_pick;
    end
  end

  // Frame info read for good frames; frames and answers queue in order
  assign fi_req  = fe_a_valid_q && fe_a_ok && fe_fq_in_ready;
  assign fi_cell = fe_a_q[F_HEAD_LSB+:11];

  // the header queue holds no more entries than the frame queue, so it cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 fe_hq_in_ready;
  wire [      PTR_W:0] fe_fq_count;
  wire [      PTR_W:0] fe_hq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 fe_fq_valid;
  wire [      F_W-1:0] fe_fq;
  wire                 fe_hq_valid;
  wire [ICN_HDR_W-1:0] fe_hq;
  wire                 fe_d_load;
  wire                 fe_fq_ok = fe_fq[F_STATUS_LSB+:5] == ICN_RSN_OK;

  icn_sync_fifo #(
      .WIDTH(F_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_frame_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fe_a_move),
      .wr_ready(fe_fq_in_ready),
      .wr_data (fe_a_q),
      .rd_valid(fe_fq_valid),
      .rd_ready(fe_d_load),
      .rd_data (fe_fq),
      .count   (fe_fq_count)
  );

  icn_sync_fifo #(
      .WIDTH(ICN_HDR_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_hdr_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fi_rvalid),
      .wr_ready(fe_hq_in_ready),
      .wr_data (fi_hdr),
      .rd_valid(fe_hq_valid),
      .rd_ready(fe_d_load && fe_fq_ok),
      .rd_data (fe_hq),
      .count   (fe_hq_count)
  );

  // Qci step, run ahead of the decision stage. A frame with a good header is filtered as its
  // header arrives; its length and port wait in a side queue from the frame info request. Each
  // queue holds no more entries than the header queue, so none can overflow, and results come
  // back in order for the decision stage to take with the frame.
  localparam QC_W = 1 + 7 + 3 + 1 + 1 + 11 + 4;
  localparam QR_W = 1 + 5 + 1 + 3;

  /* verilator lint_off UNUSEDSIGNAL */
  wire                 fe_sq_in_ready;
  wire [      PTR_W:0] fe_sq_count;
  wire                 fe_sq_valid;
  wire                 fe_qq_in_ready;
  wire [      PTR_W:0] fe_qq_count;
  wire                 fe_rq_in_ready;
  wire [      PTR_W:0] fe_rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         14:0] fe_sq;
  wire [     QC_W-1:0] fe_qq;
  wire                 fe_rq_valid;
  wire [     QR_W-1:0] fe_rq;
  wire                 fe_rq_pop;
  wire                 fe_hdr_ok = fi_hdr[ICN_HDR_REASON_LSB+:5] == ICN_RSN_OK;

  icn_sync_fifo #(
      .WIDTH(15),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_side_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fe_a_move && fe_a_ok),
      .wr_ready(fe_sq_in_ready),
      .wr_data ({fe_a_q[F_PORT_LSB+:4], fe_a_q[F_LEN_LSB+:11]}),
      .rd_valid(fe_sq_valid),
      .rd_ready(fi_rvalid),
      .rd_data (fe_sq),
      .count   (fe_sq_count)
  );

  icn_sync_fifo #(
      .WIDTH(QC_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_qci_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fi_rvalid && fe_hdr_ok),
      .wr_ready(fe_qq_in_ready),
      .wr_data ({
        fi_hdr[ICN_HDR_STREAM_BIT],
        fi_hdr[ICN_HDR_HANDLE_LSB+:7],
        fi_hdr[ICN_HDR_PCP_LSB+:3],
        fi_hdr[ICN_HDR_DEI_BIT],
        fi_hdr[ICN_HDR_TRAP_BIT],
        fe_sq
      }),
      .rd_valid(qc_valid),
      .rd_ready(qc_ready),
      .rd_data (fe_qq),
      .count   (fe_qq_count)
  );

  assign {qc_stream, qc_handle, qc_pcp, qc_dei, qc_trap, qc_port, qc_len} = fe_qq;

  icn_sync_fifo #(
      .WIDTH(QR_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_result_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(qc_res_valid),
      .wr_ready(fe_rq_in_ready),
      .wr_data ({qc_res_drop, qc_res_reason, qc_res_remap, qc_res_class}),
      .rd_valid(fe_rq_valid),
      .rd_ready(fe_rq_pop),
      .rd_data (fe_rq),
      .count   (fe_rq_count)
  );

  wire       fe_rq_drop = fe_rq[QR_W-1];
  wire [4:0] fe_rq_reason = fe_rq[QR_W-2-:5];
  wire       fe_rq_remap = fe_rq[3];
  wire [2:0] fe_rq_class = fe_rq[2:0];

  // D: decision and actions of one frame
  reg fe_d_valid_q;
  reg [3:0] fe_d_port_q;
  reg [10:0] fe_d_head_q;
  reg [10:0] fe_d_tail_q;
  reg [10:0] fe_d_len_q;
  reg [3:0] fe_d_cells_q;
  reg [47:0] fe_d_sa_q;
  reg [11:0] fe_d_vid_q;
  reg [2:0] fe_d_tc_q;
  reg [14:0] fe_d_rem_q;
  reg [14:0] fe_d_accept_q;
  reg fe_d_learn_q;
  reg fe_d_free_q;
  reg fe_d_adm_q;
  reg fe_d_wait_q;
  reg fe_d_enq_q;
  reg [B_W-1:0] fe_d_count_q;

  // FRER step: the frame goes to its function before admission is asked, and its enqueue
  // waits for the verdict
  reg fe_d_frer_q;
  reg fe_d_fr_op_q;
  reg fe_d_fr_wait_q;
  reg fe_d_fr_pass_q;
  reg fe_d_gen_q;
  reg [15:0] fe_d_seq_q;
  reg [6:0] fe_d_handle_q;
  reg fe_d_rtag_q;
  reg [15:0] fe_d_rseq_q;

  // the frame leaves in the cycle its last action is taken
  wire fe_cq_in_ready;
  wire fe_adm_back = fe_d_wait_q && adm_rvalid;
  wire fe_d_done = fe_d_valid_q && (!fe_d_learn_q || learn_ready) && (!fe_d_free_q || free_ready) &&
      !fe_d_adm_q && (!fe_d_wait_q || (adm_rvalid && enq_ready && !fe_d_frer_q)) &&
      (!fe_d_enq_q || (enq_ready && !fe_d_fr_wait_q));
  wire fe_d_free = !fe_d_valid_q || (fe_d_done && fe_cq_in_ready);

  // decision from the event and the header result
  wire [    4:0] fe_n_status = fe_fq[F_STATUS_LSB+:5];
  wire [    3:0] fe_n_port = fe_fq[F_PORT_LSB+:4];
  wire [    4:0] fe_n_reason = fe_hq[ICN_HDR_REASON_LSB+:5];
  wire [   14:0] fe_n_fwd = fe_hq[ICN_HDR_FWD_LSB+:15];
  wire [   14:0] fe_n_down = fe_n_fwd & port_down;
  wire [   14:0] fe_n_rem = fe_n_fwd & ~port_down;
  wire           fe_n_hdr_drop = fe_n_reason != ICN_RSN_OK;
  wire           fe_n_qc = fe_fq_ok && !fe_n_hdr_drop;
  wire           fe_n_drop = fe_n_hdr_drop || (fe_n_qc && fe_rq_drop);
  wire [    4:0] fe_n_drop_reason = fe_n_hdr_drop ? fe_n_reason : fe_rq_reason;
  wire [    2:0] fe_n_tc = (fe_n_qc && fe_rq_remap) ? fe_rq_class : fe_hq[ICN_HDR_TC_LSB+:3];
  wire           fe_n_adm = fe_fq_ok && !fe_n_drop && (fe_n_rem != 15'd0);

  // a good frame waits for its Qci result
  assign fe_d_load = fe_d_free && fe_fq_valid &&
      (!fe_fq_ok || (fe_hq_valid && (fe_n_hdr_drop || fe_rq_valid)));
  assign fe_rq_pop = fe_d_load && fe_n_qc;

  wire           fe_n_cells_any = fe_fq[F_CELLS_LSB+:4] != 4'd0;

  // A frame dropped for want of a cell was good on the wire, so it also counts as received
  wire           fe_n_rx_good = fe_fq_ok || (fe_n_status == ICN_RSN_NO_BUFFER);
  wire           fe_n_in_drop = !fe_fq_ok || fe_n_drop;
  wire [    4:0] fe_n_in_reason = fe_fq_ok ? fe_n_drop_reason : fe_n_status;

  reg  [B_W-1:0] fe_n_count;
  always @(*) begin
    fe_n_count = {B_W{1'b0}};
    fe_n_count[B_PORT_LSB+:4] = fe_n_port;
    if (!fe_n_rx_good) begin
      fe_n_count[B_COUNTER_LSB+:6] = ICN_MIB_DROP_BASE + {1'b0, fe_n_status};
    end else begin
      fe_n_count[B_COUNTER_LSB+:6] = ICN_MIB_RX_FRAMES;
      fe_n_count[B_OCTETS_LSB+:11] = fe_fq[F_LEN_LSB+:11];
      if (fe_n_in_drop) begin
        fe_n_count[B_MASK_LSB+:15]    = 15'd1 << fe_n_port;
        fe_n_count[B_MCOUNTER_LSB+:6] = ICN_MIB_DROP_BASE + {1'b0, fe_n_in_reason};
      end else begin
        fe_n_count[B_MASK_LSB+:15]    = fe_n_down;
        fe_n_count[B_DOWN_LSB+:15]    = fe_n_down;
        fe_n_count[B_MCOUNTER_LSB+:6] = CNT_ADMISSION;
      end
    end
  end

  // admission answer: refused copies join the count mask
  wire [   14:0] fe_refused = fe_d_rem_q & ~adm_accept;
  reg  [B_W-1:0] fe_d_count;

  always @(*) begin
    fe_d_count = fe_d_count_q;
    if (fe_adm_back) begin
      fe_d_count[B_MASK_LSB+:15]   = fe_d_count_q[B_MASK_LSB+:15] | fe_refused;
      fe_d_count[B_NODESC_LSB+:15] = fe_refused & adm_nodesc;
      fe_d_count[B_MAXSDU_LSB+:15] = fe_refused & adm_maxsdu;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_d_valid_q  <= 1'b0;
      fe_d_port_q   <= 4'd0;
      fe_d_head_q   <= 11'd0;
      fe_d_tail_q   <= 11'd0;
      fe_d_len_q    <= 11'd0;
      fe_d_cells_q  <= 4'd0;
      fe_d_sa_q     <= 48'd0;
      fe_d_vid_q    <= 12'd0;
      fe_d_tc_q     <= 3'd0;
      fe_d_rem_q    <= 15'd0;
      fe_d_accept_q <= 15'd0;
      fe_d_learn_q  <= 1'b0;
      fe_d_free_q   <= 1'b0;
      fe_d_adm_q    <= 1'b0;
      fe_d_wait_q   <= 1'b0;
      fe_d_enq_q    <= 1'b0;
      fe_d_count_q  <= {B_W{1'b0}};
      fe_d_frer_q   <= 1'b0;
      fe_d_fr_op_q  <= 1'b0;
      fe_d_fr_wait_q <= 1'b0;
      fe_d_fr_pass_q <= 1'b0;
      fe_d_gen_q    <= 1'b0;
      fe_d_seq_q    <= 16'd0;
      fe_d_handle_q <= 7'd0;
      fe_d_rtag_q   <= 1'b0;
      fe_d_rseq_q   <= 16'd0;
    end else begin
      // actions
      if (learn_valid && learn_ready) fe_d_learn_q <= 1'b0;
      if (free_valid && free_ready) fe_d_free_q <= 1'b0;
      if (adm_valid && adm_ready) begin
        fe_d_adm_q  <= 1'b0;
        fe_d_wait_q <= 1'b1;
      end
      if (fe_adm_back) begin
        fe_d_wait_q   <= 1'b0;
        fe_d_enq_q    <= !enq_ready || fe_d_frer_q;
        fe_d_accept_q <= adm_accept;
        fe_d_count_q  <= fe_d_count;
      end
      if (fe_d_enq_q && enq_ready && !fe_d_fr_wait_q) fe_d_enq_q <= 1'b0;

      // a dropped frame counts once at its ingress port
      if (fr_valid && fr_ready) begin
        fe_d_fr_op_q   <= 1'b0;
        fe_d_fr_wait_q <= 1'b1;
      end
      if (fr_res_valid) begin
        fe_d_fr_wait_q <= 1'b0;
        fe_d_fr_pass_q <= fr_res_pass;
        fe_d_gen_q     <= fr_res_gen;
        fe_d_seq_q     <= fr_res_seq;
        if (!fr_res_pass) begin
          fe_d_count_q[B_MASK_LSB+:15] <= fe_d_count_q[B_MASK_LSB+:15] | (15'd1 << fe_d_port_q);
          fe_d_count_q[B_FRER_LSB+:15] <= 15'd1 << fe_d_port_q;
          fe_d_count_q[B_ROGUE_BIT]    <= fr_res_rogue;
        end
      end

      // next frame
      if (fe_d_free) begin
        fe_d_valid_q <= fe_d_load;
        if (fe_d_load) begin
          fe_d_port_q  <= fe_n_port;
          fe_d_head_q  <= fe_fq[F_HEAD_LSB+:11];
          fe_d_tail_q  <= fe_fq[F_TAIL_LSB+:11];
          fe_d_len_q   <= fe_fq[F_LEN_LSB+:11];
          fe_d_cells_q <= fe_fq[F_CELLS_LSB+:4];
          fe_d_sa_q    <= fe_fq[F_SA_LSB+:48];
          fe_d_vid_q   <= fe_hq[ICN_HDR_VID_LSB+:12];
          fe_d_tc_q    <= fe_n_tc;
          fe_d_rem_q   <= fe_n_rem;
          fe_d_learn_q <= fe_fq_ok && fe_hq[ICN_HDR_LEARN_BIT];
          fe_d_free_q  <= fe_fq_ok ? (fe_n_drop || (fe_n_rem == 15'd0)) : fe_n_cells_any;
          fe_d_adm_q   <= fe_n_adm;
          fe_d_wait_q  <= 1'b0;
          fe_d_enq_q   <= 1'b0;
          fe_d_count_q <= fe_n_count;
          fe_d_frer_q  <= fe_n_adm && fe_hq[ICN_HDR_STREAM_BIT];
          fe_d_fr_op_q <= fe_n_adm && fe_hq[ICN_HDR_STREAM_BIT];
          fe_d_fr_wait_q <= 1'b0;
          fe_d_gen_q   <= 1'b0;
          fe_d_handle_q <= fe_hq[ICN_HDR_HANDLE_LSB+:7];
          fe_d_rtag_q  <= fe_hq[ICN_HDR_RTAG_BIT];
          fe_d_rseq_q  <= fe_hq[ICN_HDR_SEQ_LSB+:16];
        end
      end
    end
  end

  assign learn_valid = fe_d_valid_q && fe_d_learn_q;
  assign learn_mac   = fe_d_sa_q;
  assign learn_vid   = fe_d_vid_q;
  assign learn_port  = fe_d_port_q;

  assign free_valid  = fe_d_valid_q && fe_d_free_q;
  assign free_head   = fe_d_head_q;
  assign free_tail   = fe_d_tail_q;
  assign free_cells  = fe_d_cells_q;

  assign adm_valid   = fe_d_valid_q && fe_d_adm_q && !fe_d_fr_op_q;
  assign adm_mask    = fe_d_rem_q;
  assign adm_class   = fe_d_tc_q;
  assign adm_cells   = fe_d_cells_q;
  assign adm_len     = fe_d_len_q;

  // The enqueue goes out in the cycle of the admission answer and holds from the register. A
  // frame of a stream waits for its FRER verdict, and a dropped one is enqueued with no queue,
  // which frees it and returns its reservations.
  assign enq_valid   = fe_d_valid_q && ((fe_d_enq_q && !fe_d_fr_wait_q) || (fe_adm_back && !fe_d_frer_q));
  assign enq_head    = fe_d_head_q;
  assign enq_tail    = fe_d_tail_q;
  assign enq_len     = fe_d_len_q;
  assign enq_class   = fe_d_tc_q;
  assign enq_mask    = fe_d_enq_q ? (fe_d_accept_q & {15{fe_d_fr_pass_q || !fe_d_frer_q}}) : adm_accept;
  assign enq_gen     = fe_d_enq_q && fe_d_gen_q;
  assign enq_seq     = fe_d_seq_q;

  assign fr_valid     = fe_d_valid_q && fe_d_fr_op_q;
  assign fr_handle    = fe_d_handle_q;
  assign fr_rtag      = fe_d_rtag_q;
  assign fr_seq       = fe_d_rseq_q;
  assign fr_adm_valid = fe_adm_back && fe_d_frer_q;
  assign fr_adm_any   = (adm_accept != 15'd0);

  // Count bundles
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PTR_W:0] fe_cq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire           fe_cq_valid;
  wire [B_W-1:0] fe_cq;
  wire           fe_cq_pop;

  icn_sync_fifo #(
      .WIDTH(B_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_count_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fe_d_done),
      .wr_ready(fe_cq_in_ready),
      .wr_data (fe_d_count),
      .rd_valid(fe_cq_valid),
      .rd_ready(fe_cq_pop),
      .rd_data (fe_cq),
      .count   (fe_cq_count)
  );

  // Serializer: the ingress event first, then the mask from its lowest port up
  reg         fe_s_single_q;
  reg  [ 3:0] fe_s_port_q;
  reg  [ 5:0] fe_s_counter_q;
  reg  [10:0] fe_s_octets_q;
  reg  [14:0] fe_s_mask_q;
  reg  [14:0] fe_s_down_q;
  reg  [14:0] fe_s_nodesc_q;
  reg  [14:0] fe_s_maxsdu_q;
  reg  [14:0] fe_s_frer_q;
  reg         fe_s_rogue_q;
  reg  [ 5:0] fe_s_mcounter_q;
  reg         fe_m_valid_q;
  reg  [ 3:0] fe_m_port_q;
  reg  [ 5:0] fe_m_counter_q;
  reg  [15:0] fe_m_octets_q;

  wire        fe_m_free = !fe_m_valid_q || mib_ready;
  wire        fe_s_empty = !fe_s_single_q && (fe_s_mask_q == 15'd0);

  // Host port drops go out between two bundles, ahead of the next one. The host port abandons
  // the ready frame and the one being taken at most each time it goes down, so a small count is
  // enough, and the bound checker asserts that it never fills.
  reg  [HOST_CNT_W-1:0] fe_h_count_q;
  wire                  fe_h_pending = (fe_h_count_q != {HOST_CNT_W{1'b0}});
  wire                  fe_h_send = fe_m_free && fe_s_empty && fe_h_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_h_count_q <= {HOST_CNT_W{1'b0}};
    else if (host_down && !fe_h_send) fe_h_count_q <= fe_h_count_q + 1'b1;
    else if (fe_h_send && !host_down) fe_h_count_q <= fe_h_count_q - 1'b1;
  end

  assign fe_cq_pop = fe_s_empty && fe_cq_valid && !fe_h_pending;

  // Lowest port of the mask, as a one-hot and as a number. The number is ORed from the
  // one-hot so no priority chain sits in front of the counter select.
  reg     [14:0] fe_s_low_bit;
  reg     [ 3:0] fe_s_low;
  reg            fe_s_below;
  integer        i;
  always @(*) begin
    fe_s_below = 1'b0;
    fe_s_low   = 4'd0;
    for (i = 0; i < NP; i = i + 1) begin
      fe_s_low_bit[i] = fe_s_mask_q[i] && !fe_s_below;
      fe_s_below      = fe_s_below || fe_s_mask_q[i];
      if (fe_s_low_bit[i]) fe_s_low = fe_s_low | i[3:0];
    end
  end

  wire [5:0] fe_s_low_counter = |(fe_s_frer_q & fe_s_low_bit) ?
      (fe_s_rogue_q ? CNT_FRER_ROGUE : CNT_FRER_DUP) :
      |(fe_s_down_q & fe_s_low_bit) ? CNT_PORT_DOWN :
      |(fe_s_maxsdu_q & fe_s_low_bit) ? CNT_TX_MAX_SDU :
      |(fe_s_nodesc_q & fe_s_low_bit) ? CNT_NO_DESC : fe_s_mcounter_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_s_single_q   <= 1'b0;
      fe_s_port_q     <= 4'd0;
      fe_s_counter_q  <= 6'd0;
      fe_s_octets_q   <= 11'd0;
      fe_s_mask_q     <= 15'd0;
      fe_s_down_q     <= 15'd0;
      fe_s_nodesc_q   <= 15'd0;
      fe_s_maxsdu_q   <= 15'd0;
      fe_s_frer_q     <= 15'd0;
      fe_s_rogue_q    <= 1'b0;
      fe_s_mcounter_q <= 6'd0;
      fe_m_valid_q    <= 1'b0;
      fe_m_port_q     <= 4'd0;
      fe_m_counter_q  <= 6'd0;
      fe_m_octets_q   <= 16'd0;
    end else begin
      if (fe_cq_pop) begin
        fe_s_single_q   <= 1'b1;
        fe_s_port_q     <= fe_cq[B_PORT_LSB+:4];
        fe_s_counter_q  <= fe_cq[B_COUNTER_LSB+:6];
        fe_s_octets_q   <= fe_cq[B_OCTETS_LSB+:11];
        fe_s_mask_q     <= fe_cq[B_MASK_LSB+:15];
        fe_s_down_q     <= fe_cq[B_DOWN_LSB+:15];
        fe_s_nodesc_q   <= fe_cq[B_NODESC_LSB+:15];
        fe_s_maxsdu_q   <= fe_cq[B_MAXSDU_LSB+:15];
        fe_s_frer_q     <= fe_cq[B_FRER_LSB+:15];
        fe_s_rogue_q    <= fe_cq[B_ROGUE_BIT];
        fe_s_mcounter_q <= fe_cq[B_MCOUNTER_LSB+:6];
      end
      if (fe_m_free) begin
        fe_m_valid_q <= !fe_s_empty || fe_h_pending;
        if (fe_s_single_q) begin
          fe_s_single_q  <= 1'b0;
          fe_m_port_q    <= fe_s_port_q;
          fe_m_counter_q <= fe_s_counter_q;
          fe_m_octets_q  <= {5'd0, fe_s_octets_q};
        end else if (fe_s_mask_q != 15'd0) begin
          fe_s_mask_q    <= fe_s_mask_q & ~fe_s_low_bit;
          fe_m_port_q    <= fe_s_low;
          fe_m_counter_q <= fe_s_low_counter;
          fe_m_octets_q  <= 16'd0;
        end else if (fe_h_pending) begin
          fe_m_port_q    <= HOST_PORT;
          fe_m_counter_q <= CNT_PORT_DOWN;
          fe_m_octets_q  <= 16'd0;
        end
      end
    end
  end

  assign mib_valid   = fe_m_valid_q;
  assign mib_port    = fe_m_port_q;
  assign mib_counter = fe_m_counter_q;
  assign mib_octets  = fe_m_octets_q;

endmodule
