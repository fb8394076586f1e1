// Admission of one frame's copies.
// Rules 1 to 3 are tested for every queue of the mask in parallel, then the descriptors
// that may be reserved are handed to the passing copies from the lowest port up, and the
// copies left over are refused for lack of descriptors. A new request is taken only after
// the previous frame's enqueue has updated the queue depths, so every admission sees them.

module icn_bqm_admit (
    input wire clk,
    input wire rst_n,
    input wire enable,

    input  wire        adm_valid,
    output wire        adm_ready,
    input  wire [14:0] adm_mask,
    input  wire [ 2:0] adm_class,
    input  wire [ 3:0] adm_cells,
    output wire        adm_rvalid,
    output wire [14:0] adm_accept,
    output wire [14:0] adm_nodesc,

    input  wire       enq_take,
    input  wire       enq_quiet,
    output wire [3:0] accept_count,
    output wire [3:0] reserve_add,

    input wire [120*12-1:0] q_frames,
    input wire [120*12-1:0] q_cells,
    input wire [      11:0] free_cells,
    input wire [      11:0] free_desc,

    input wire [    11:0] cfg_cell_reserve,
    input wire [    11:0] cfg_desc_reserve,
    input wire [     7:0] cfg_desc_classes,
    input wire [    11:0] cfg_frame_limit,
    input wire [8*12-1:0] cfg_class_limit
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NP = ICN_NUM_PORTS;
  localparam NW = ICN_CELL_CNT_W;

  // One frame between admission and its enqueue
  reg wait_enq_q;

  assign adm_ready = enable && !wait_enq_q && enq_quiet;
  wire                   take = adm_valid && adm_ready;

  // A1: depths of the class, cell room and descriptor allowance
  reg                    a1_valid_q;
  reg  [ ICN_MASK_W-1:0] a1_mask_q;
  reg  [ICN_CLASS_W-1:0] a1_class_q;
  reg  [            3:0] a1_cells_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a1_valid_q <= 1'b0;
    else a1_valid_q <= take;
  end

  always @(posedge clk) begin
    if (take) begin
      a1_mask_q  <= adm_mask;
      a1_class_q <= adm_class;
      a1_cells_q <= adm_cells;
    end
  end

  wire [NW-1:0] a1_limit = cfg_class_limit[NW*a1_class_q+:NW];
  wire [NW:0] a1_room = {1'b0, a1_limit} - {{(NW - 3) {1'b0}}, a1_cells_q};
  wire [NW:0] a1_spare = {1'b0, free_desc} - {1'b0, cfg_desc_reserve};
  wire a1_privileged = cfg_desc_classes[a1_class_q];
  wire [NW-1:0] a1_allow_wide = a1_privileged ? free_desc :
      (a1_spare[NW] || (a1_spare[NW-1:0] == {NW{1'b0}})) ? {NW{1'b0}} : a1_spare[NW-1:0];
  wire [3:0] a1_allow = (a1_allow_wide > 12'd15) ? 4'd15 : a1_allow_wide[3:0];

  reg a2_valid_q;
  reg [ICN_MASK_W-1:0] a2_mask_q;
  reg [NW:0] a2_room_q;
  reg a2_cells_ok_q;
  reg [3:0] a2_allow_q;
  reg [NW*NP-1:0] a2_qframes_q;
  reg [NW*NP-1:0] a2_qcells_q;

  integer port_idx;
  integer pass_idx;
  integer rank_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a2_valid_q <= 1'b0;
    else a2_valid_q <= a1_valid_q;
  end

  always @(posedge clk) begin
    a2_mask_q     <= a1_mask_q;
    a2_room_q     <= a1_room;
    a2_cells_ok_q <= (free_cells >= cfg_cell_reserve);
    a2_allow_q    <= a1_allow;
    for (port_idx = 0; port_idx < NP; port_idx = port_idx + 1) begin
      a2_qframes_q[NW*port_idx+:NW] <= q_frames[NW*(port_idx*ICN_NUM_CLASSES+{29'd0, a1_class_q})+:NW];
      a2_qcells_q[NW*port_idx+:NW]  <= q_cells[NW*(port_idx*ICN_NUM_CLASSES+{29'd0, a1_class_q})+:NW];
    end
  end

  // A2: rules 1 to 3 per copy
  reg [ICN_MASK_W-1:0] a2_pass;
  always @(*) begin
    for (pass_idx = 0; pass_idx < NP; pass_idx = pass_idx + 1)
    a2_pass[pass_idx] = a2_mask_q[pass_idx] && a2_cells_ok_q && !a2_room_q[NW]
          && (a2_qcells_q[NW*pass_idx+:NW] <= a2_room_q[NW-1:0])
          && (a2_qframes_q[NW*pass_idx+:NW] < cfg_frame_limit);
  end

  reg                  a3_valid_q;
  reg [ICN_MASK_W-1:0] a3_pass_q;
  reg [           3:0] a3_allow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a3_valid_q <= 1'b0;
    else a3_valid_q <= a2_valid_q;
  end

  always @(posedge clk) begin
    a3_pass_q  <= a2_pass;
    a3_allow_q <= a2_allow_q;
  end

  // A3: descriptors to the lowest passing ports
  reg [ICN_MASK_W-1:0] a3_accept;
  reg [           3:0] a3_rank;
  always @(*) begin
    a3_rank = 4'd0;
    for (rank_idx = 0; rank_idx < NP; rank_idx = rank_idx + 1) begin
      a3_accept[rank_idx] = a3_pass_q[rank_idx] && (a3_rank < a3_allow_q);
      a3_rank = a3_rank + {3'd0, a3_pass_q[rank_idx]};
    end
  end

  wire [           3:0] a3_accept_count = (a3_rank < a3_allow_q) ? a3_rank : a3_allow_q;

  // Answer
  reg                   out_valid_q;
  reg  [ICN_MASK_W-1:0] out_accept_q;
  reg  [ICN_MASK_W-1:0] out_nodesc_q;
  reg  [           3:0] out_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_accept_q <= {ICN_MASK_W{1'b0}};
      out_nodesc_q <= {ICN_MASK_W{1'b0}};
      out_count_q  <= 4'd0;
      wait_enq_q   <= 1'b0;
    end else begin
      out_valid_q <= a3_valid_q;
      if (a3_valid_q) begin
        out_accept_q <= a3_accept;
        out_nodesc_q <= a3_pass_q & ~a3_accept;
        out_count_q  <= a3_accept_count;
      end
      if (take) wait_enq_q <= 1'b1;
      else if (enq_take) wait_enq_q <= 1'b0;
    end
  end

  assign adm_rvalid   = out_valid_q;
  assign adm_accept   = out_accept_q;
  assign adm_nodesc   = out_nodesc_q;
  assign accept_count = out_count_q;
  assign reserve_add  = out_valid_q ? out_count_q : 4'd0;

endmodule
