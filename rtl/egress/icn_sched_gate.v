// Gate engine of one port: the list RAM, software access to it, the check of a ConfigChange
// and the operational values.
// A ConfigChange first reads the whole admin list, which gives the classes open in every entry
// and finds bad entries, then checks the parameters and the base time against the PTP time. An
// accepted change goes to the window, which takes it in at a point where no event is due. The
// walker has the RAM read port whenever it asks, and the scan and software reads take the
// cycles it leaves.

module icn_sched_gate (
    input wire clk,
    input wire rst_n,

    // PTP time bus
    input wire [47:0] ptp_time_sec,
    input wire [29:0] ptp_time_ns,
    input wire        time_step,

    // admin values
    input wire [47:0] adm_base_sec,
    input wire [29:0] adm_base_ns,
    input wire [29:0] adm_cycle,
    input wire [29:0] adm_ext,
    input wire [ 6:0] adm_len,

    // ConfigChange
    input  wire commit_req,
    output wire commit_done,
    output wire commit_ok,

    // list entry access
    input  wire        lst_req,
    input  wire        lst_we,
    input  wire        lst_oper,
    input  wire [ 5:0] lst_index,
    input  wire [ 7:0] lst_wgates,
    input  wire [ 1:0] lst_wop,
    input  wire [29:0] lst_wivl,
    output wire        lst_done,
    output wire [ 7:0] lst_rgates,
    output wire [ 1:0] lst_rop,
    output wire [29:0] lst_rivl,

    input wire [21:0] hold_lead,
    input wire [ 7:0] hold_classes,

    // state and operational values
    output wire        running,
    output wire        pending,
    output wire        hold,
    output wire        swap_pulse,
    output wire [ 5:0] head_index,
    output wire [47:0] cct_sec,
    output wire [29:0] cct_ns,
    output wire [47:0] oper_base_sec,
    output wire [29:0] oper_base_ns,
    output wire [29:0] oper_cycle,
    output wire [29:0] oper_ext,
    output wire [ 6:0] oper_len,

    // gates and their closes
    output wire [       7:0] gate_open,
    output wire [       7:0] gate_closing,
    output wire [8*34-1:0] close_dist,
    output wire [       7:0] close_hold,
    output wire [       7:0] never_close
);

  `include "icn_sched_defs.vh"

  localparam [6:0] LEN_MAX = ICN_GCL_ENTRIES;
  localparam [29:0] NS_LAST = 30'd999_999_999;
  localparam [2:0] CHECK_WAIT = 3'd5;

  // Sequencer states
  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_SCAN = 3'd1;
  localparam [2:0] C_CHECK = 3'd2;
  localparam [2:0] C_WINDOW = 3'd3;

  // RAM read owners
  localparam [1:0] SRC_NONE = 2'd0;
  localparam [1:0] SRC_WALK = 2'd1;
  localparam [1:0] SRC_SCAN = 2'd2;
  localparam [1:0] SRC_SW = 2'd3;

  // Time base
  wire [ 9:0] tim_delta;
  wire        tim_dist_valid;
  wire        tim_dist_far;
  wire [33:0] tim_dist;

  icn_sched_time u_time (
      .clk         (clk),
      .rst_n       (rst_n),
      .ptp_time_sec(ptp_time_sec),
      .ptp_time_ns (ptp_time_ns),
      .time_step   (time_step),
      .target_sec  (adm_base_sec),
      .target_ns   (adm_base_ns),
      .delta_q     (tim_delta),
      .distance_valid  (tim_dist_valid),
      .distance_far    (tim_dist_far),
      .distance        (tim_dist)
  );

  // List RAM
  wire        win_rd_en;
  wire [ 6:0] win_rd_addr;
  wire [63:0] ram_rd_data;
  wire        win_oper_bank;
  reg  [ 1:0] ram_src_q;

  reg  [ 2:0] cmt_state_q;
  reg  [ 6:0] cmt_issue_q;
  reg         sw_rd_pend_q;
  reg         sw_oper_q;
  reg  [ 5:0] sw_index_q;

  wire        scan_want = (cmt_state_q == C_SCAN) && (cmt_issue_q < adm_len);
  wire        scan_rd = scan_want && !win_rd_en;
  wire        sw_rd = sw_rd_pend_q && !win_rd_en && !scan_want;
  wire        ram_rd_en = win_rd_en || scan_rd || sw_rd;
  reg  [ 6:0] ram_rd_addr;

  always @(*) begin
    if (win_rd_en) ram_rd_addr = win_rd_addr;
    else if (scan_rd) ram_rd_addr = {!win_oper_bank, cmt_issue_q[5:0]};
    else ram_rd_addr = {sw_oper_q ? win_oper_bank : !win_oper_bank, sw_index_q};
  end

  wire        ram_wr_en = lst_req && lst_we;
  wire [63:0] ram_wr_data;
  assign ram_wr_data[ICN_GCL_IVL_LSB+:30]  = lst_wivl;
  assign ram_wr_data[ICN_GCL_GATES_LSB+:8] = lst_wgates;
  assign ram_wr_data[ICN_GCL_OP_LSB+:2]    = lst_wop;
  assign ram_wr_data[63:ICN_GCL_OP_LSB+2]  = {(64 - ICN_GCL_OP_LSB - 2) {1'b0}};

  icn_ram_1r1w #(
      .DEPTH (ICN_GCL_RAM_DEPTH),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_list (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr({!win_oper_bank, lst_index}),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ram_src_q <= SRC_NONE;
    else if (win_rd_en) ram_src_q <= SRC_WALK;
    else if (scan_rd) ram_src_q <= SRC_SCAN;
    else if (sw_rd) ram_src_q <= SRC_SW;
    else ram_src_q <= SRC_NONE;
  end

  // Software access
  reg        sw_done_q;
  // entries use the low 40 bits of the word
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] sw_data_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_rd_pend_q <= 1'b0;
      sw_oper_q    <= 1'b0;
      sw_index_q   <= 6'd0;
      sw_done_q    <= 1'b0;
      sw_data_q    <= 64'd0;
    end else begin
      sw_done_q <= (lst_req && lst_we) || (ram_src_q == SRC_SW);
      if (lst_req && !lst_we) begin
        sw_rd_pend_q <= 1'b1;
        sw_oper_q    <= lst_oper;
        sw_index_q   <= lst_index;
      end else if (sw_rd) begin
        sw_rd_pend_q <= 1'b0;
      end
      if (ram_src_q == SRC_SW) sw_data_q <= ram_rd_data;
    end
  end

  assign lst_done   = sw_done_q;
  assign lst_rgates = sw_data_q[ICN_GCL_GATES_LSB+:8];
  assign lst_rop    = sw_data_q[ICN_GCL_OP_LSB+:2];
  assign lst_rivl   = sw_data_q[ICN_GCL_IVL_LSB+:30];

  // ConfigChange sequencer
  // The scan result is registered before its range checks, so a bad entry is seen two cycles
  // after its read.
  reg        cmt_bad_q;
  reg  [7:0] cmt_always_q;
  reg  [6:0] cmt_seen_q;
  reg        scan_valid_q;
  reg  [7:0] scan_gates_q;
  reg  [1:0] scan_op_q;
  reg [29:0] scan_ivl_q;
  reg  [2:0] cmt_wait_q;
  reg        cmt_done_q;
  reg        cmt_ok_q;
  reg        cmt_start_q;
  reg [47:0] cct_sec_q;
  reg [29:0] cct_ns_q;
  wire       win_applied;

  wire       scan_ivl_bad = (scan_ivl_q < ICN_GCL_TIME_MIN) || (scan_ivl_q > ICN_GCL_TIME_MAX);
  wire       len_bad = (adm_len == 7'd0) || (adm_len > LEN_MAX);
  wire       cycle_bad = (adm_cycle < ICN_GCL_TIME_MIN) || (adm_cycle > ICN_GCL_TIME_MAX);
  wire       base_bad = (adm_base_ns > NS_LAST);
  wire       lead_short = tim_dist[33] || ((tim_dist[32:10] == 23'd0) &&
                                         (tim_dist[9:0] < ICN_GCL_LEAD_MIN[9:0]));
  wire       cmt_active = (cmt_state_q != C_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_state_q  <= C_IDLE;
      cmt_issue_q  <= 7'd0;
      cmt_seen_q   <= 7'd0;
      cmt_bad_q    <= 1'b0;
      cmt_always_q <= 8'hFF;
      scan_valid_q <= 1'b0;
      scan_gates_q <= 8'd0;
      scan_op_q    <= 2'd0;
      scan_ivl_q   <= 30'd0;
      cmt_wait_q   <= 3'd0;
      cmt_done_q   <= 1'b0;
      cmt_ok_q     <= 1'b0;
      cmt_start_q  <= 1'b0;
      cct_sec_q    <= 48'd0;
      cct_ns_q     <= 30'd0;
    end else begin
      cmt_done_q   <= 1'b0;
      cmt_start_q  <= 1'b0;
      scan_valid_q <= (ram_src_q == SRC_SCAN);
      scan_gates_q <= ram_rd_data[ICN_GCL_GATES_LSB+:8];
      scan_op_q    <= ram_rd_data[ICN_GCL_OP_LSB+:2];
      scan_ivl_q   <= ram_rd_data[ICN_GCL_IVL_LSB+:30];

      if (scan_valid_q) begin
        cmt_seen_q   <= cmt_seen_q + 7'd1;
        cmt_always_q <= cmt_always_q & scan_gates_q;
        if (scan_ivl_bad || (scan_op_q == ICN_GCL_OP_BAD)) cmt_bad_q <= 1'b1;
      end
      if (scan_rd) cmt_issue_q <= cmt_issue_q + 7'd1;

      // a set or offset of the clock in the middle refuses the change
      if (cmt_active && time_step) begin
        cmt_state_q <= C_IDLE;
        cmt_done_q  <= 1'b1;
        cmt_ok_q    <= 1'b0;
      end else begin
        case (cmt_state_q)
          C_IDLE: begin
            if (commit_req) begin
              cmt_issue_q  <= 7'd0;
              cmt_seen_q   <= 7'd0;
              cmt_bad_q    <= len_bad;
              cmt_always_q <= 8'hFF;
              cmt_wait_q   <= CHECK_WAIT;
              cmt_state_q  <= len_bad ? C_CHECK : C_SCAN;
            end
          end
          C_SCAN: begin
            if ((cmt_seen_q == adm_len) && !scan_valid_q) cmt_state_q <= C_CHECK;
          end
          C_CHECK: begin
            if (cmt_wait_q != 3'd0) begin
              cmt_wait_q <= cmt_wait_q - 3'd1;
            end else if (tim_dist_valid) begin
              if (cmt_bad_q || cycle_bad || base_bad || lead_short) begin
                cmt_state_q <= C_IDLE;
                cmt_done_q  <= 1'b1;
                cmt_ok_q    <= 1'b0;
              end else begin
                cmt_start_q <= 1'b1;
                cmt_state_q <= C_WINDOW;
              end
            end
          end
          default: begin
            if (win_applied) begin
              cct_sec_q   <= adm_base_sec;
              cct_ns_q    <= adm_base_ns;
              cmt_state_q <= C_IDLE;
              cmt_done_q  <= 1'b1;
              cmt_ok_q    <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign commit_done = cmt_done_q;
  assign commit_ok   = cmt_ok_q;
  assign cct_sec     = cct_sec_q;
  assign cct_ns      = cct_ns_q;

  // Operational values, taken on the edge the swap happens so the walker never sees a mix
  reg [47:0] oper_sec_q;
  reg [29:0] oper_ns_q;
  reg [29:0] oper_cycle_q;
  reg [29:0] oper_ext_q;
  reg [ 6:0] oper_len_q;
  wire       win_swap_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_sec_q   <= 48'd0;
      oper_ns_q    <= 30'd0;
      oper_cycle_q <= 30'd0;
      oper_ext_q   <= 30'd0;
      oper_len_q   <= 7'd0;
    end else if (win_swap_now) begin
      oper_sec_q   <= cct_sec_q;
      oper_ns_q    <= cct_ns_q;
      oper_cycle_q <= adm_cycle;
      oper_ext_q   <= adm_ext;
      oper_len_q   <= adm_len;
    end
  end

  assign oper_base_sec = oper_sec_q;
  assign oper_base_ns  = oper_ns_q;
  assign oper_cycle    = oper_cycle_q;
  assign oper_ext      = oper_ext_q;
  assign oper_len      = oper_len_q;

  // Window
  icn_sched_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_step     (time_step),
      .delta_q       (tim_delta),
      .distance_valid    (tim_dist_valid),
      .distance_far      (tim_dist_far),
      .distance          (tim_dist),
      .adm_cycle     (adm_cycle),
      .adm_len       (adm_len),
      .oper_cycle    (oper_cycle_q),
      .oper_len      (oper_len_q),
      .rd_en         (win_rd_en),
      .rd_addr       (win_rd_addr),
      .rd_data       (ram_rd_data),
      .commit_start  (cmt_start_q),
      .commit_always (cmt_always_q),
      .commit_applied(win_applied),
      .hold_lead     (hold_lead),
      .hold_classes  (hold_classes),
      .running       (running),
      .pending       (pending),
      .oper_bank     (win_oper_bank),
      .swap_now      (win_swap_now),
      .swap_pulse    (swap_pulse),
      .head_index    (head_index),
      .hold          (hold),
      .gate_open     (gate_open),
      .gate_closing  (gate_closing),
      .close_dist    (close_dist),
      .close_hold    (close_hold),
      .never_close   (never_close)
  );

endmodule
