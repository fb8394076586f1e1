// Frame replication and elimination: 128 functions, each off, a sequence generator or a
// vector recovery function, run as operations of one pipeline inside the frame-end step. The
// frame-end pipeline hands in each identified frame before its admission answer and gets a
// pass or drop, and a generated number, after it. The 1 ms tick, register accesses and the
// reset walk run as background operations of the same pipeline, so it is the only writer of
// the function tables.

module icn_frer #(
    parameter FUNCS = 128
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,
    input  wire tick_1ms,

    // frames from the frame-end pipeline
    input  wire        fr_valid,
    output wire        fr_ready,
    input  wire [ 6:0] fr_handle,
    input  wire        fr_rtag,
    input  wire [15:0] fr_seq,
    input  wire        fr_adm_valid,
    input  wire        fr_adm_any,
    output wire        fr_res_valid,
    output wire        fr_res_pass,
    output wire        fr_res_rogue,
    output wire        fr_res_gen,
    output wire [15:0] fr_res_seq,

    // region 12
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    output wire        irq_latent,
    output wire [14:0] rtag_insert,
    output wire [14:0] rtag_remove
);

  wire        sw_valid;
  wire        sw_ready;
  wire [ 2:0] sw_kind;
  wire [ 6:0] sw_fn;
  wire [ 2:0] sw_reg;
  wire [31:0] sw_wdata;
  wire        sw_done;
  wire [31:0] sw_rdata;

  wire        hold;
  wire        s0_valid;
  wire [ 6:0] s0_fn;
  wire        s1_valid;
  wire [ 6:0] s1_fn;
  wire        pipe_busy;

  wire        op_valid;
  wire [ 2:0] op_kind;
  wire [ 6:0] op_fn;
  wire        op_rtag;
  wire [15:0] op_seq;
  wire [ 2:0] op_reg;
  wire [31:0] op_wdata;
  wire        walk_done;

  wire        ev_valid;
  wire [ 6:0] ev_fn;
  wire        ev_clear;
  wire [ 7:0] ev_inc;
  wire [31:0] ev_lost;
  wire        cnt_req;
  wire        cnt_gnt;
  wire [ 6:0] cnt_fn;
  wire [ 2:0] cnt_sel;
  wire        cnt_valid;
  wire [31:0] cnt_data;
  wire        cnt_idle;

  wire        lat_valid;
  wire [ 6:0] lat_fn;
  reg         init_done_q;

  icn_frer_issue #(
      .FUNCS(FUNCS)
  ) u_issue (
      .clk      (clk),
      .rst_n    (rst_n),
      .tick_1ms (tick_1ms),
      .frames_on(init_done_q),
      .fr_valid (fr_valid),
      .fr_ready (fr_ready),
      .fr_handle(fr_handle),
      .fr_rtag  (fr_rtag),
      .fr_seq   (fr_seq),
      .sw_valid (sw_valid),
      .sw_ready (sw_ready),
      .sw_kind  (sw_kind),
      .sw_fn    (sw_fn),
      .sw_reg   (sw_reg),
      .sw_wdata (sw_wdata),
      .hold     (hold),
      .s0_valid (s0_valid),
      .s0_fn    (s0_fn),
      .s1_valid (s1_valid),
      .s1_fn    (s1_fn),
      .op_valid (op_valid),
      .op_kind  (op_kind),
      .op_fn    (op_fn),
      .op_rtag  (op_rtag),
      .op_seq   (op_seq),
      .op_reg   (op_reg),
      .op_wdata (op_wdata),
      .walk_done(walk_done)
  );

  icn_frer_pipe #(
      .FUNCS(FUNCS)
  ) u_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .op_valid (op_valid),
      .op_kind  (op_kind),
      .op_fn    (op_fn),
      .op_rtag  (op_rtag),
      .op_seq   (op_seq),
      .op_reg   (op_reg),
      .op_wdata (op_wdata),
      .hold     (hold),
      .s0_valid (s0_valid),
      .s0_fn    (s0_fn),
      .s1_valid (s1_valid),
      .s1_fn    (s1_fn),
      .busy     (pipe_busy),
      .adm_valid(fr_adm_valid),
      .adm_any  (fr_adm_any),
      .res_valid(fr_res_valid),
      .res_pass (fr_res_pass),
      .res_rogue(fr_res_rogue),
      .res_gen  (fr_res_gen),
      .res_seq  (fr_res_seq),
      .sw_done  (sw_done),
      .sw_rdata (sw_rdata),
      .ev_valid (ev_valid),
      .ev_fn    (ev_fn),
      .ev_clear (ev_clear),
      .ev_inc   (ev_inc),
      .ev_lost  (ev_lost),
      .lat_valid(lat_valid),
      .lat_fn   (lat_fn)
  );

  icn_frer_counters #(
      .FUNCS(FUNCS)
  ) u_counters (
      .clk     (clk),
      .rst_n   (rst_n),
      .ev_valid(ev_valid),
      .ev_fn   (ev_fn),
      .ev_clear(ev_clear),
      .ev_inc  (ev_inc),
      .ev_lost (ev_lost),
      .rd_req  (cnt_req),
      .rd_gnt  (cnt_gnt),
      .rd_fn   (cnt_fn),
      .rd_sel  (cnt_sel),
      .rd_valid(cnt_valid),
      .rd_data (cnt_data),
      .idle    (cnt_idle)
  );

  icn_frer_regs #(
      .FUNCS(FUNCS)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_req    (cfg_req),
      .cfg_we     (cfg_we),
      .cfg_addr   (cfg_addr),
      .cfg_wdata  (cfg_wdata),
      .cfg_ack    (cfg_ack),
      .cfg_rdata  (cfg_rdata),
      .cfg_err    (cfg_err),
      .sw_valid   (sw_valid),
      .sw_ready   (sw_ready),
      .sw_kind    (sw_kind),
      .sw_fn      (sw_fn),
      .sw_reg     (sw_reg),
      .sw_wdata   (sw_wdata),
      .sw_done    (sw_done),
      .sw_rdata   (sw_rdata),
      .cnt_req    (cnt_req),
      .cnt_gnt    (cnt_gnt),
      .cnt_fn     (cnt_fn),
      .cnt_sel    (cnt_sel),
      .cnt_valid  (cnt_valid),
      .cnt_data   (cnt_data),
      .lat_valid  (lat_valid),
      .lat_fn     (lat_fn),
      .irq_latent (irq_latent),
      .rtag_insert(rtag_insert),
      .rtag_remove(rtag_remove)
  );

  // The walk's last operations drain through the pipeline and the counters before frames
  // are taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else if (walk_done && !pipe_busy && !ev_valid && cnt_idle) init_done_q <= 1'b1;
  end

  assign init_done = init_done_q;

endmodule
