// Per-stream filtering and policing (IEEE 802.1Qci): stream filters, stream gates and flow
// meters, run as one step of the frame-end pipeline between the header checks and
// admission. The frame-end pipeline hands in each good frame and gets a pass or a drop reason,
// and possibly a new class, in order. Meter refreshes, latch clears, meter register accesses
// and the reset walk are operations of the same pipeline, which is the only writer of the
// meter buckets, the latches and the gate octet allowances.

module icn_qci #(
    parameter FILTERS    = 128,
    parameter GATES      = 16,
    parameter METERS     = 64,
    parameter FRER_FUNCS = 128
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // PTP time bus
    input wire [47:0] ptp_time_sec,
    input wire [29:0] ptp_time_ns,
    input wire        time_step,

    // port PCP maps, for the class of an IPV
    input wire [15*24-1:0] cfg_pcp_map,

    // frames from the frame-end pipeline
    input  wire        qc_valid,
    output wire        qc_ready,
    input  wire        qc_stream,
    input  wire [ 6:0] qc_handle,
    input  wire [ 2:0] qc_pcp,
    input  wire        qc_dei,
    input  wire [10:0] qc_len,
    input  wire [ 3:0] qc_port,
    input  wire        qc_trap,
    output wire        qc_res_valid,
    output wire        qc_res_drop,
    output wire [ 4:0] qc_res_reason,
    output wire        qc_res_remap,
    output wire [ 2:0] qc_res_class,

    // region 11
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err
);

  // match
  wire        cmp_skip;
  wire        cmp_stream;
  wire [ 6:0] cmp_handle;
  wire [ 2:0] cmp_pcp;
  wire        tree_load;
  wire        mt_hit;
  wire [ 6:0] mt_filter;
  wire [22:0] mt_ctrl;
  wire        key_we;
  wire        ctrl_we;
  wire [ 6:0] filter_sel;
  wire [12:0] key_wdata;
  wire [22:0] ctrl_wdata;
  wire [12:0] key_rdata;
  wire [22:0] ctrl_rdata;

  // pipeline entry
  wire        sw_valid;
  wire        sw_ready;
  wire [ 2:0] sw_kind;
  wire [ 6:0] sw_index;
  wire [ 2:0] sw_field;
  wire [31:0] sw_wdata;
  wire        sw_done;
  wire [31:0] sw_rdata;
  wire [ 4:0] busy_valid;
  wire [29:0] busy_meter;
  wire        op_valid;
  wire [ 2:0] op_kind;
  wire        op_meter_use;
  wire [ 5:0] op_meter;
  wire        op_hit;
  wire [ 6:0] op_filter;
  wire [22:0] op_ctrl;
  wire        op_dei;
  wire [10:0] op_len;
  wire [ 3:0] op_port;
  wire [ 6:0] op_index;
  wire [ 2:0] op_field;
  wire [31:0] op_wdata;
  wire        walk_done;
  // the slot and sweep position are for the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 1:0] slot;
  wire [ 5:0] sweep_meter;
  /* verilator lint_on UNUSEDSIGNAL */

  // gates, each with two lists of 8 entries in the list RAM
  localparam NG = GATES;
  localparam LIST_AW = $clog2(NG) + 4;

  wire [     NG-1:0] gate_open;
  wire [   NG*4-1:0] gate_ipv;
  wire [     NG-1:0] gate_oct_valid;
  wire [  NG*28-1:0] gate_oct;
  wire [     NG-1:0] gate_new;
  wire [     NG-1:0] gate_inv_en;
  wire [     NG-1:0] gate_oct_en;
  wire [      127:0] filter_blocked;
  wire [     NG-1:0] gate_inv;
  wire [     NG-1:0] gate_octx;
  wire [  NG*48-1:0] adm_sec;
  wire [  NG*30-1:0] adm_ns;
  wire [  NG*30-1:0] adm_cycle;
  wire [   NG*4-1:0] adm_len;
  wire [     NG-1:0] adm_open;
  wire [   NG*4-1:0] adm_ipv;
  wire               chg_valid;
  wire [        3:0] chg_gate;
  wire               chg_done;
  wire               chg_accept;
  wire               lr_wr_en;
  wire [LIST_AW-1:0] lr_wr_addr;
  wire [       62:0] lr_wr_data;
  wire               lr_rd_req;
  wire [LIST_AW-1:0] lr_rd_addr;
  wire               lr_rd_gnt;
  wire               lr_rd_valid;
  wire [       62:0] lr_rd_data;
  wire [     NG-1:0] st_run;
  wire [     NG-1:0] st_pend;
  wire [     NG-1:0] st_half;
  wire [   NG*3-1:0] st_entry;
  wire [  NG*48-1:0] st_oper_sec;
  wire [  NG*30-1:0] st_oper_ns;
  wire [  NG*30-1:0] st_oper_cycle;
  wire [   NG*4-1:0] st_oper_len;
  wire               gate_init_done;

  // counters
  wire               ev_valid;
  wire [        6:0] ev_filter;
  wire [        5:0] ev_inc;
  wire               cnt_req;
  wire [        6:0] cnt_filter;
  wire [        2:0] cnt_sel;
  wire               cnt_gnt;
  wire               cnt_valid;
  wire [       31:0] cnt_data;
  wire               cnt_init_done;

  reg                init_done_q;

  icn_qci_match #(
      .FILTERS(FILTERS)
  ) u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmp_skip      (cmp_skip),
      .cmp_stream    (cmp_stream),
      .cmp_handle    (cmp_handle),
      .cmp_pcp       (cmp_pcp),
      .tree_load     (tree_load),
      .mt_hit        (mt_hit),
      .mt_filter     (mt_filter),
      .mt_ctrl       (mt_ctrl),
      .reg_key_we    (key_we),
      .reg_ctrl_we   (ctrl_we),
      .reg_filter    (filter_sel),
      .reg_key_wdata (key_wdata),
      .reg_ctrl_wdata(ctrl_wdata),
      .reg_key_rdata (key_rdata),
      .reg_ctrl_rdata(ctrl_rdata)
  );

  icn_qci_issue #(
      .METERS(METERS)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .frames_on   (init_done_q),
      .qc_valid    (qc_valid),
      .qc_ready    (qc_ready),
      .qc_stream   (qc_stream),
      .qc_handle   (qc_handle),
      .qc_pcp      (qc_pcp),
      .qc_dei      (qc_dei),
      .qc_len      (qc_len),
      .qc_port     (qc_port),
      .qc_trap     (qc_trap),
      .cmp_skip    (cmp_skip),
      .cmp_stream  (cmp_stream),
      .cmp_handle  (cmp_handle),
      .cmp_pcp     (cmp_pcp),
      .tree_load   (tree_load),
      .mt_hit      (mt_hit),
      .mt_filter   (mt_filter),
      .mt_ctrl     (mt_ctrl),
      .sw_valid    (sw_valid),
      .sw_ready    (sw_ready),
      .sw_kind     (sw_kind),
      .sw_index    (sw_index),
      .sw_field    (sw_field),
      .sw_wdata    (sw_wdata),
      .busy_valid  (busy_valid),
      .busy_meter  (busy_meter),
      .op_valid    (op_valid),
      .op_kind     (op_kind),
      .op_meter_use(op_meter_use),
      .op_meter    (op_meter),
      .op_hit      (op_hit),
      .op_filter   (op_filter),
      .op_ctrl     (op_ctrl),
      .op_dei      (op_dei),
      .op_len      (op_len),
      .op_port     (op_port),
      .op_index    (op_index),
      .op_field    (op_field),
      .op_wdata    (op_wdata),
      .walk_done   (walk_done),
      .slot        (slot),
      .sweep_meter (sweep_meter)
  );

  icn_qci_pipe #(
      .FILTERS(FILTERS),
      .GATES  (GATES),
      .METERS (METERS)
  ) u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (op_valid),
      .op_kind       (op_kind),
      .op_meter_use  (op_meter_use),
      .op_meter      (op_meter),
      .op_hit        (op_hit),
      .op_filter     (op_filter),
      .op_ctrl       (op_ctrl),
      .op_dei        (op_dei),
      .op_len        (op_len),
      .op_port       (op_port),
      .op_index      (op_index),
      .op_field      (op_field),
      .op_wdata      (op_wdata),
      .busy_valid    (busy_valid),
      .busy_meter    (busy_meter),
      .gate_open     (gate_open),
      .gate_ipv      (gate_ipv),
      .gate_oct_valid(gate_oct_valid),
      .gate_oct      (gate_oct),
      .gate_new      (gate_new),
      .gate_inv_en   (gate_inv_en),
      .gate_oct_en   (gate_oct_en),
      .cfg_pcp_map   (cfg_pcp_map),
      .res_valid     (qc_res_valid),
      .res_drop      (qc_res_drop),
      .res_reason    (qc_res_reason),
      .res_remap     (qc_res_remap),
      .res_class     (qc_res_class),
      .ev_valid      (ev_valid),
      .ev_filter     (ev_filter),
      .ev_inc        (ev_inc),
      .sw_done       (sw_done),
      .sw_rdata      (sw_rdata),
      .filter_blocked(filter_blocked),
      .gate_inv      (gate_inv),
      .gate_octx     (gate_octx)
  );

  icn_qci_gate #(
      .GATES(GATES)
  ) u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (gate_init_done),
      .ptp_time_sec  (ptp_time_sec),
      .ptp_time_ns   (ptp_time_ns),
      .time_step     (time_step),
      .adm_sec       (adm_sec),
      .adm_ns        (adm_ns),
      .adm_cycle     (adm_cycle),
      .adm_len       (adm_len),
      .adm_open      (adm_open),
      .adm_ipv       (adm_ipv),
      .chg_valid     (chg_valid),
      .chg_gate      (chg_gate),
      .chg_done      (chg_done),
      .chg_accept    (chg_accept),
      .lr_wr_en      (lr_wr_en),
      .lr_wr_addr    (lr_wr_addr),
      .lr_wr_data    (lr_wr_data),
      .lr_rd_req     (lr_rd_req),
      .lr_rd_addr    (lr_rd_addr),
      .lr_rd_gnt     (lr_rd_gnt),
      .lr_rd_valid   (lr_rd_valid),
      .lr_rd_data    (lr_rd_data),
      .gate_open     (gate_open),
      .gate_ipv      (gate_ipv),
      .gate_oct_valid(gate_oct_valid),
      .gate_oct      (gate_oct),
      .gate_new      (gate_new),
      .st_run        (st_run),
      .st_pend       (st_pend),
      .st_half       (st_half),
      .st_entry      (st_entry),
      .st_oper_sec   (st_oper_sec),
      .st_oper_ns    (st_oper_ns),
      .st_oper_cycle (st_oper_cycle),
      .st_oper_len   (st_oper_len)
  );

  icn_qci_counters #(
      .FILTERS(FILTERS)
  ) u_counters (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(cnt_init_done),
      .ev_valid (ev_valid),
      .ev_filter(ev_filter),
      .ev_inc   (ev_inc),
      .rd_req   (cnt_req),
      .rd_filter(cnt_filter),
      .rd_sel   (cnt_sel),
      .rd_gnt   (cnt_gnt),
      .rd_valid (cnt_valid),
      .rd_data  (cnt_data)
  );

  icn_qci_regs #(
      .FILTERS   (FILTERS),
      .GATES     (GATES),
      .METERS    (METERS),
      .FRER_FUNCS(FRER_FUNCS)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_req       (cfg_req),
      .cfg_we        (cfg_we),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_ack       (cfg_ack),
      .cfg_rdata     (cfg_rdata),
      .cfg_err       (cfg_err),
      .key_we        (key_we),
      .ctrl_we       (ctrl_we),
      .filter_sel    (filter_sel),
      .key_wdata     (key_wdata),
      .ctrl_wdata    (ctrl_wdata),
      .key_rdata     (key_rdata),
      .ctrl_rdata    (ctrl_rdata),
      .sw_valid      (sw_valid),
      .sw_ready      (sw_ready),
      .sw_kind       (sw_kind),
      .sw_index      (sw_index),
      .sw_field      (sw_field),
      .sw_wdata      (sw_wdata),
      .sw_done       (sw_done),
      .sw_rdata      (sw_rdata),
      .cnt_req       (cnt_req),
      .cnt_filter    (cnt_filter),
      .cnt_sel       (cnt_sel),
      .cnt_gnt       (cnt_gnt),
      .cnt_valid     (cnt_valid),
      .cnt_data      (cnt_data),
      .filter_blocked(filter_blocked),
      .gate_inv      (gate_inv),
      .gate_octx     (gate_octx),
      .adm_sec       (adm_sec),
      .adm_ns        (adm_ns),
      .adm_cycle     (adm_cycle),
      .adm_len       (adm_len),
      .adm_open      (adm_open),
      .adm_ipv       (adm_ipv),
      .gate_inv_en   (gate_inv_en),
      .gate_oct_en   (gate_oct_en),
      .chg_valid     (chg_valid),
      .chg_gate      (chg_gate),
      .chg_done      (chg_done),
      .chg_accept    (chg_accept),
      .lr_wr_en      (lr_wr_en),
      .lr_wr_addr    (lr_wr_addr),
      .lr_wr_data    (lr_wr_data),
      .lr_rd_req     (lr_rd_req),
      .lr_rd_addr    (lr_rd_addr),
      .lr_rd_gnt     (lr_rd_gnt),
      .lr_rd_valid   (lr_rd_valid),
      .lr_rd_data    (lr_rd_data),
      .gate_open     (gate_open),
      .gate_ipv      (gate_ipv),
      .st_run        (st_run),
      .st_pend       (st_pend),
      .st_half       (st_half),
      .st_entry      (st_entry),
      .st_oper_sec   (st_oper_sec),
      .st_oper_ns    (st_oper_ns),
      .st_oper_cycle (st_oper_cycle),
      .st_oper_len   (st_oper_len)
  );

  // A frame after the walk meets the last initializing operation of its meter through the
  // interlock, so frames need not wait for the walk to drain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else if (walk_done && gate_init_done && cnt_init_done) init_done_q <= 1'b1;
  end

  assign init_done = init_done_q;

endmodule
