// Stream gate engines. The gates share one visiting pipeline: gate g enters V0 whenever the
// visit counter equals g, so each gate is seen every 16 cycles and a visit (V0 to V7) ends before
// the next one of the same gate starts. A visit compares the PTP time with the gate's cycle end,
// entry end and base time, handles at most one event (a change check, a swap, a hold, a cycle
// start or an entry start), reads the entry that starts from the list RAM and writes the gate's
// state in V7. Event times are built from the previous event time, so a late visit never drifts.

module icn_qci_gate #(
    parameter GATES = 16
) (
    input wire clk,
    input wire rst_n,

    output wire init_done,

    // PTP time bus
    input wire [47:0] ptp_time_sec,
    input wire [29:0] ptp_time_ns,
    input wire        time_step,

    // admin settings
    input wire [GATES*48-1:0] adm_sec,
    input wire [GATES*30-1:0] adm_ns,
    input wire [GATES*30-1:0] adm_cycle,
    input wire [ GATES*4-1:0] adm_len,
    input wire [   GATES-1:0] adm_open,
    input wire [ GATES*4-1:0] adm_ipv,

    // change check
    input  wire       chg_valid,
    input  wire [3:0] chg_gate,
    output wire       chg_done,
    output wire       chg_accept,

    // list RAM access from the register block
    input  wire                     lr_wr_en,
    input  wire [$clog2(GATES)+3:0] lr_wr_addr,
    input  wire [             62:0] lr_wr_data,
    input  wire                     lr_rd_req,
    input  wire [$clog2(GATES)+3:0] lr_rd_addr,
    output wire                     lr_rd_gnt,
    output wire                     lr_rd_valid,
    output wire [             62:0] lr_rd_data,

    // gates as seen by frames
    output wire [   GATES-1:0] gate_open,
    output wire [ GATES*4-1:0] gate_ipv,
    output wire [   GATES-1:0] gate_oct_valid,
    output wire [GATES*28-1:0] gate_oct,
    output wire [   GATES-1:0] gate_new,

    // status
    output wire [   GATES-1:0] st_run,
    output wire [   GATES-1:0] st_pend,
    output wire [   GATES-1:0] st_half,
    output wire [ GATES*3-1:0] st_entry,
    output wire [GATES*48-1:0] st_oper_sec,
    output wire [GATES*30-1:0] st_oper_ns,
    output wire [GATES*30-1:0] st_oper_cycle,
    output wire [ GATES*4-1:0] st_oper_len
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_qci_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NG = GATES;
  localparam GW = $clog2(NG);
  localparam LIST_AW = GW + 4;
  localparam [4:0] GATE_LIMIT = NG[4:0];
  localparam EW = ICN_QCI_GE_W;
  localparam OW = ICN_QCI_OCT_W;
  localparam [30:0] NS_1S = 31'd1_000_000_000;
  localparam [30:0] LEAD = ICN_QCI_LEAD_NS;

  localparam [2:0] EV_NONE = 3'd0;
  localparam [2:0] EV_CHECK = 3'd1;
  localparam [2:0] EV_SWAP = 3'd2;
  localparam [2:0] EV_HOLD = 3'd3;
  localparam [2:0] EV_CYCLE = 3'd4;
  localparam [2:0] EV_ENTRY = 3'd5;

  // Compare parts of a >= b on {seconds, nanoseconds}: seconds in 24-bit halves
  function automatic [4:0] ge_parts;
    input [47:0] a_sec;
    input [29:0] a_ns;
    input [47:0] b_sec;
    input [29:0] b_ns;
    begin
      ge_parts = {
        a_sec[47:24] > b_sec[47:24],
        a_sec[47:24] == b_sec[47:24],
        a_sec[23:0] > b_sec[23:0],
        a_sec[23:0] == b_sec[23:0],
        a_ns >= b_ns
      };
    end
  endfunction

  function automatic ge_join;
    input [4:0] p;
    begin
      ge_join = p[4] || (p[3] && (p[2] || (p[1] && p[0])));
    end
  endfunction

  // List RAM init walk
  reg               gt_walk_q;
  reg [LIST_AW-1:0] gt_walk_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gt_walk_q      <= 1'b1;
      gt_walk_addr_q <= {LIST_AW{1'b0}};
    end else if (gt_walk_q) begin
      gt_walk_addr_q <= gt_walk_addr_q + 1'b1;
      if (&gt_walk_addr_q) gt_walk_q <= 1'b0;
    end
  end

  assign init_done = !gt_walk_q;

  // Time: the bus as now, and now plus the lead for change checks
  reg  [47:0] tm_sec_q;
  reg  [29:0] tm_ns_q;
  reg  [47:0] tm_lead_sec_q;
  reg  [30:0] tm_lead_sum_q;
  reg  [47:0] tm_lead2_sec_q;
  reg  [29:0] tm_lead2_ns_q;
  wire [30:0] tm_lead_wrap = tm_lead_sum_q - NS_1S;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_sec_q       <= 48'd0;
      tm_ns_q        <= 30'd0;
      tm_lead_sec_q  <= 48'd0;
      tm_lead_sum_q  <= 31'd0;
      tm_lead2_sec_q <= 48'd0;
      tm_lead2_ns_q  <= 30'd0;
    end else begin
      tm_sec_q      <= ptp_time_sec;
      tm_ns_q       <= ptp_time_ns;
      tm_lead_sec_q <= ptp_time_sec;
      tm_lead_sum_q <= {1'b0, ptp_time_ns} + LEAD;
      if (tm_lead_wrap[30]) begin
        tm_lead2_sec_q <= tm_lead_sec_q;
        tm_lead2_ns_q  <= tm_lead_sum_q[29:0];
      end else begin
        tm_lead2_sec_q <= tm_lead_sec_q + 48'd1;
        tm_lead2_ns_q  <= tm_lead_wrap[29:0];
      end
    end
  end

  // Gate state
  reg [NG-1:0] gs_run_q;
  reg [NG-1:0] gs_pend_q;
  reg [NG-1:0] gs_hold_q;
  reg [NG-1:0] gs_half_q;
  reg [NG-1:0] gs_last_q;
  reg [NG-1:0] gs_req_q;
  reg [NG-1:0] gs_new_q;
  reg [   2:0] gs_idx_q      [0:NG-1];
  reg [  47:0] gs_cyc_sec_q  [0:NG-1];
  reg [  29:0] gs_cyc_ns_q   [0:NG-1];
  reg [  47:0] gs_ent_sec_q  [0:NG-1];
  reg [  29:0] gs_ent_ns_q   [0:NG-1];
  reg [  47:0] gs_oper_sec_q [0:NG-1];
  reg [  29:0] gs_oper_ns_q  [0:NG-1];
  reg [  29:0] gs_oper_cyc_q [0:NG-1];
  reg [   3:0] gs_oper_len_q [0:NG-1];
  reg [NG-1:0] gs_open_q;
  reg [   3:0] gs_ipv_q      [0:NG-1];
  reg [NG-1:0] gs_octv_q;
  reg [OW-1:0] gs_oct_q      [0:NG-1];

  // Visit record carried from V1 to V4: the gate's state and admin settings as V0 saw them
  localparam R_GATE = 0;
  localparam R_REQ = 4;
  localparam R_PEND = 5;
  localparam R_RUN = 6;
  localparam R_HOLD = 7;
  localparam R_LAST = 8;
  localparam R_HALF = 9;
  localparam R_IDX = 10;
  localparam R_CSEC = 13;
  localparam R_CNS = 61;
  localparam R_ESEC = 91;
  localparam R_ENS = 139;
  localparam R_OCYC = 169;
  localparam R_OLEN = 199;
  localparam R_BSEC = 203;
  localparam R_BNS = 251;
  localparam R_ACYC = 281;
  localparam R_ALEN = 311;
  localparam VR_W = 315;

  // V0: select the gate
  // The counter keeps its 16 slots with fewer gates, so the visit rate and the 8-stage spacing
  // of two visits of one gate stay the same. Slots without a gate pass through as empty visits.
  reg  [     3:0] vc_gate_q;
  wire [     3:0] v0_gate = vc_gate_q;
  wire [  GW-1:0] v0_index = vc_gate_q[GW-1:0];
  wire            v0_valid = {1'b0, vc_gate_q} < GATE_LIMIT;
  wire [VR_W-1:0] v0_rec = {
    adm_len[4*v0_index+:4],
    adm_cycle[30*v0_index+:30],
    adm_ns[30*v0_index+:30],
    adm_sec[48*v0_index+:48],
    gs_oper_len_q[v0_index],
    gs_oper_cyc_q[v0_index],
    gs_ent_ns_q[v0_index],
    gs_ent_sec_q[v0_index],
    gs_cyc_ns_q[v0_index],
    gs_cyc_sec_q[v0_index],
    gs_idx_q[v0_index],
    gs_half_q[v0_index],
    gs_last_q[v0_index],
    gs_hold_q[v0_index],
    gs_run_q[v0_index],
    gs_pend_q[v0_index],
    gs_req_q[v0_index],
    v0_gate
  };

  reg  [VR_W-1:0] vr_q      [1:4];
  reg  [     4:1] vr_valid_q;

  integer r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_gate_q  <= 4'd0;
      vr_valid_q <= 4'd0;
      for (r = 1; r <= 4; r = r + 1) vr_q[r] <= {VR_W{1'b0}};
    end else begin
      vc_gate_q  <= vc_gate_q + 4'd1;
      // a time step kills every visit in flight
      vr_valid_q <= time_step ? 4'd0 : {vr_valid_q[3:1], v0_valid};
      vr_q[1]    <= v0_rec;
      for (r = 2; r <= 4; r = r + 1) vr_q[r] <= vr_q[r-1];
    end
  end

  // V1: compares with the time, and the next cycle end
  wire [VR_W-1:0] v1 = vr_q[1];
  wire [    47:0] v1_ref_sec = v1[R_REQ] ? tm_lead2_sec_q : tm_sec_q;
  wire [    29:0] v1_ref_ns = v1[R_REQ] ? tm_lead2_ns_q : tm_ns_q;

  reg  [     4:0] v2_cyc_parts_q;
  reg  [     4:0] v2_ent_parts_q;
  reg  [     4:0] v2_base_parts_q;
  reg  [    30:0] v2_ncyc_sum_q;
  reg  [    47:0] v2_cyc_sec_p1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_cyc_parts_q  <= 5'd0;
      v2_ent_parts_q  <= 5'd0;
      v2_base_parts_q <= 5'd0;
      v2_ncyc_sum_q   <= 31'd0;
      v2_cyc_sec_p1_q <= 48'd0;
    end else begin
      v2_cyc_parts_q  <= ge_parts(tm_sec_q, tm_ns_q, v1[R_CSEC+:48], v1[R_CNS+:30]);
      v2_ent_parts_q  <= ge_parts(tm_sec_q, tm_ns_q, v1[R_ESEC+:48], v1[R_ENS+:30]);
      v2_base_parts_q <= ge_parts(v1_ref_sec, v1_ref_ns, v1[R_BSEC+:48], v1[R_BNS+:30]);
      v2_ncyc_sum_q   <= {1'b0, v1[R_CNS+:30]} + {1'b0, v1[R_OCYC+:30]};
      v2_cyc_sec_p1_q <= v1[R_CSEC+:48] + 48'd1;
    end
  end

  // V2: due flags and the next cycle end wrapped
  wire [    47:0] v2_cyc_sec = vr_q[2][R_CSEC+:48];
  wire [    30:0] v2_ncyc_wrap = v2_ncyc_sum_q - NS_1S;

  reg             v3_cyc_due_q;
  reg             v3_ent_due_q;
  reg             v3_base_due_q;
  reg  [    47:0] v3_ncyc_sec_q;
  reg  [    29:0] v3_ncyc_ns_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_cyc_due_q  <= 1'b0;
      v3_ent_due_q  <= 1'b0;
      v3_base_due_q <= 1'b0;
      v3_ncyc_sec_q <= 48'd0;
      v3_ncyc_ns_q  <= 30'd0;
    end else begin
      v3_cyc_due_q  <= ge_join(v2_cyc_parts_q);
      v3_ent_due_q  <= ge_join(v2_ent_parts_q);
      v3_base_due_q <= ge_join(v2_base_parts_q);
      if (v2_ncyc_wrap[30]) begin
        v3_ncyc_sec_q <= v2_cyc_sec;
        v3_ncyc_ns_q  <= v2_ncyc_sum_q[29:0];
      end else begin
        v3_ncyc_sec_q <= v2_cyc_sec_p1_q;
        v3_ncyc_ns_q  <= v2_ncyc_wrap[29:0];
      end
    end
  end

  // V3: is the base time before the next cycle end
  wire [    47:0] v3_base_sec = vr_q[3][R_BSEC+:48];
  wire [    29:0] v3_base_ns = vr_q[3][R_BNS+:30];

  reg             v4_cyc_due_q;
  reg             v4_ent_due_q;
  reg             v4_base_due_q;
  reg  [    47:0] v4_ncyc_sec_q;
  reg  [    29:0] v4_ncyc_ns_q;
  reg  [     4:0] v4_fits_parts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v4_cyc_due_q    <= 1'b0;
      v4_ent_due_q    <= 1'b0;
      v4_base_due_q   <= 1'b0;
      v4_ncyc_sec_q   <= 48'd0;
      v4_ncyc_ns_q    <= 30'd0;
      v4_fits_parts_q <= 5'd0;
    end else begin
      v4_cyc_due_q    <= v3_cyc_due_q;
      v4_ent_due_q    <= v3_ent_due_q;
      v4_base_due_q   <= v3_base_due_q;
      v4_ncyc_sec_q   <= v3_ncyc_sec_q;
      v4_ncyc_ns_q    <= v3_ncyc_ns_q;
      // the next cycle fits before the base time when base >= next cycle end
      v4_fits_parts_q <= ge_parts(v3_base_sec, v3_base_ns, v3_ncyc_sec_q, v3_ncyc_ns_q);
    end
  end

  wire [VR_W-1:0] v4 = vr_q[4];
  wire            v4_valid = vr_valid_q[4];
  wire [     3:0] v4_gate = v4[R_GATE+:4];
  wire            v4_req = v4[R_REQ];
  wire            v4_pend = v4[R_PEND];
  wire            v4_run = v4[R_RUN];
  wire            v4_hold = v4[R_HOLD];
  wire            v4_last = v4[R_LAST];
  wire            v4_half = v4[R_HALF];
  wire [     2:0] v4_idx = v4[R_IDX+:3];
  wire [    47:0] v4_cyc_sec = v4[R_CSEC+:48];
  wire [    29:0] v4_cyc_ns = v4[R_CNS+:30];
  wire [    47:0] v4_ent_sec = v4[R_ESEC+:48];
  wire [    29:0] v4_ent_ns = v4[R_ENS+:30];
  wire [     3:0] v4_oper_len = v4[R_OLEN+:4];
  wire [    47:0] v4_base_sec = v4[R_BSEC+:48];
  wire [    29:0] v4_base_ns = v4[R_BNS+:30];
  wire [    29:0] v4_adm_cyc = v4[R_ACYC+:30];
  wire [     3:0] v4_adm_len = v4[R_ALEN+:4];

  // V4: the event, and the read of the entry that starts
  wire       v4_active = v4_run && !v4_hold;
  reg  [2:0] v4_event;
  always @(*) begin
    v4_event = EV_NONE;
    if (v4_req) v4_event = EV_CHECK;
    else if (v4_pend && v4_base_due_q) v4_event = EV_SWAP;
    else if (v4_active && v4_cyc_due_q)
      v4_event = (v4_pend && !ge_join(v4_fits_parts_q)) ? EV_HOLD : EV_CYCLE;
    else if (v4_active && !v4_last && v4_ent_due_q) v4_event = EV_ENTRY;
  end

  wire       v4_reads = v4_valid &&
      ((v4_event == EV_SWAP) || (v4_event == EV_CYCLE) || (v4_event == EV_ENTRY));
  wire       v4_new_half = (v4_event == EV_SWAP) ? !v4_half : v4_half;
  wire [2:0] v4_new_idx = (v4_event == EV_ENTRY) ? v4_idx + 3'd1 : 3'd0;

  // start time of the entry that starts
  reg [47:0] v4_start_sec;
  reg [29:0] v4_start_ns;
  always @(*) begin
    case (v4_event)
      EV_SWAP: begin
        v4_start_sec = v4_base_sec;
        v4_start_ns  = v4_base_ns;
      end
      EV_CYCLE: begin
        v4_start_sec = v4_cyc_sec;
        v4_start_ns  = v4_cyc_ns;
      end
      default: begin
        v4_start_sec = v4_ent_sec;
        v4_start_ns  = v4_ent_ns;
      end
    endcase
  end

  // List RAM: the walk, then register writes; the engine reads ahead of the register block
  wire          lr_ram_wr_en = gt_walk_q || lr_wr_en;
  wire [LIST_AW-1:0] lr_ram_wr_addr = gt_walk_q ? gt_walk_addr_q : lr_wr_addr;
  wire [     EW-1:0] lr_ram_wr_data = gt_walk_q ? {EW{1'b0}} : lr_wr_data;
  wire [LIST_AW-1:0] v4_rd_addr = {v4_gate[GW-1:0], v4_new_half, v4_new_idx};
  wire               lr_ram_rd_en = v4_reads || lr_rd_req;
  wire [LIST_AW-1:0] lr_ram_rd_addr = v4_reads ? v4_rd_addr : lr_rd_addr;
  wire [EW-1:0] lr_ram_rd_data;
  reg           lr_rd_valid_q;

  icn_ram_1r1w #(
      .DEPTH (NG * 16),
      .WIDTH (EW),
      .ADDR_W(LIST_AW)
  ) u_list_ram (
      .clk    (clk),
      .wr_en  (lr_ram_wr_en),
      .wr_addr(lr_ram_wr_addr),
      .wr_data(lr_ram_wr_data),
      .rd_en  (lr_ram_rd_en),
      .rd_addr(lr_ram_rd_addr),
      .rd_data(lr_ram_rd_data)
  );

  assign lr_rd_gnt = lr_rd_req && !v4_reads;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lr_rd_valid_q <= 1'b0;
    else lr_rd_valid_q <= lr_rd_gnt;
  end

  assign lr_rd_valid = lr_rd_valid_q;
  assign lr_rd_data  = lr_ram_rd_data;

  // change check: accepted when the base time is past the lead time
  wire       v4_accept = !v4_base_due_q;

  // Event record carried from V5 to V7
  localparam E_GATE = 0;
  localparam E_EVENT = 4;
  localparam E_ACCEPT = 7;
  localparam E_HALF = 8;
  localparam E_IDX = 9;
  localparam E_LAST = 12;
  localparam E_SSEC = 13;
  localparam E_SNS = 61;
  localparam E_NSEC = 91;
  localparam E_NNS = 139;
  localparam E_ACYC = 169;
  localparam E_ALEN = 199;
  localparam ER_W = 203;

  // the last entry of the list in force after the event
  wire [3:0] v4_len = (v4_event == EV_SWAP) ? v4_adm_len : v4_oper_len;
  wire       v4_new_last = ({1'b0, v4_new_idx} + 4'd1) >= v4_len;

  wire [ER_W-1:0] v4_erec = {
    v4_adm_len,
    v4_adm_cyc,
    v4_ncyc_ns_q,
    v4_ncyc_sec_q,
    v4_start_ns,
    v4_start_sec,
    v4_new_last,
    v4_new_idx,
    v4_new_half,
    v4_accept,
    v4_event,
    v4_gate
  };

  reg  [ER_W-1:0] er_q       [5:7];
  reg  [     7:5] er_valid_q;
  reg  [EW-1:0] v6_entry_q;
  reg  [EW-1:0] v7_entry_q;
  reg  [  47:0] v7_start_sec_p1_q;
  reg  [  30:0] v7_ent_sum_q;
  reg  [  30:0] v7_cyc_sum_q;

  // V5 registers the entry word, V6 adds the interval to the start and the cycle time to a
  // swap's base time
  wire [  29:0] v6_ivl = v6_entry_q[ICN_QCI_GE_IVL_LSB+:30];
  wire [  47:0] v6_start_sec = er_q[6][E_SSEC+:48];
  wire [  29:0] v6_start_ns = er_q[6][E_SNS+:30];
  wire [  29:0] v6_adm_cyc = er_q[6][E_ACYC+:30];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_valid_q        <= 3'd0;
      er_q[5]           <= {ER_W{1'b0}};
      er_q[6]           <= {ER_W{1'b0}};
      er_q[7]           <= {ER_W{1'b0}};
      v6_entry_q        <= {EW{1'b0}};
      v7_entry_q        <= {EW{1'b0}};
      v7_start_sec_p1_q <= 48'd0;
      v7_ent_sum_q      <= 31'd0;
      v7_cyc_sum_q      <= 31'd0;
    end else begin
      er_valid_q        <= time_step ? 3'd0 :
          {er_valid_q[6:5], v4_valid && (v4_event != EV_NONE)};
      er_q[5]           <= v4_erec;
      er_q[6]           <= er_q[5];
      er_q[7]           <= er_q[6];
      v6_entry_q        <= lr_ram_rd_data;
      v7_entry_q        <= v6_entry_q;
      v7_start_sec_p1_q <= v6_start_sec + 48'd1;
      v7_ent_sum_q      <= {1'b0, v6_start_ns} + {1'b0, v6_ivl};
      v7_cyc_sum_q      <= {1'b0, v6_start_ns} + {1'b0, v6_adm_cyc};
    end
  end

  wire            v7_valid = er_valid_q[7];
  wire [     3:0] v7_gate = er_q[7][E_GATE+:4];
  wire [     2:0] v7_event = er_q[7][E_EVENT+:3];
  wire            v7_accept = er_q[7][E_ACCEPT];
  wire            v7_half = er_q[7][E_HALF];
  wire [     2:0] v7_idx = er_q[7][E_IDX+:3];
  wire            v7_last = er_q[7][E_LAST];
  wire [    47:0] v7_start_sec = er_q[7][E_SSEC+:48];
  wire [    29:0] v7_start_ns = er_q[7][E_SNS+:30];
  wire [    47:0] v7_ncyc_sec = er_q[7][E_NSEC+:48];
  wire [    29:0] v7_ncyc_ns = er_q[7][E_NNS+:30];
  wire [    29:0] v7_adm_cyc = er_q[7][E_ACYC+:30];
  wire [     3:0] v7_adm_len = er_q[7][E_ALEN+:4];

  // V7: wrap and write the gate
  wire [30:0] v7_ent_wrap = v7_ent_sum_q - NS_1S;
  wire [30:0] v7_cyc_wrap = v7_cyc_sum_q - NS_1S;
  wire [47:0] v7_ent_sec = v7_ent_wrap[30] ? v7_start_sec : v7_start_sec_p1_q;
  wire [29:0] v7_ent_ns = v7_ent_wrap[30] ? v7_ent_sum_q[29:0] : v7_ent_wrap[29:0];
  wire [47:0] v7_swap_cyc_sec = v7_cyc_wrap[30] ? v7_start_sec : v7_start_sec_p1_q;
  wire [29:0] v7_swap_cyc_ns = v7_cyc_wrap[30] ? v7_cyc_sum_q[29:0] : v7_cyc_wrap[29:0];
  wire v7_do = v7_valid && !time_step;
  wire v7_starts = v7_do && ((v7_event == EV_SWAP) || (v7_event == EV_CYCLE) ||
      (v7_event == EV_ENTRY));

  // the register block refuses a gate number at or above NG
  wire [GW-1:0] v7_index = v7_gate[GW-1:0];
  wire [GW-1:0] chg_index = chg_gate[GW-1:0];

  integer g;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gs_run_q  <= {NG{1'b0}};
      gs_pend_q <= {NG{1'b0}};
      gs_hold_q <= {NG{1'b0}};
      gs_half_q <= {NG{1'b0}};
      gs_last_q <= {NG{1'b0}};
      gs_req_q  <= {NG{1'b0}};
      gs_new_q  <= {NG{1'b0}};
      gs_open_q <= {NG{1'b0}};
      gs_octv_q <= {NG{1'b0}};
      for (g = 0; g < NG; g = g + 1) begin
        gs_idx_q[g]      <= 3'd0;
        gs_cyc_sec_q[g]  <= 48'd0;
        gs_cyc_ns_q[g]   <= 30'd0;
        gs_ent_sec_q[g]  <= 48'd0;
        gs_ent_ns_q[g]   <= 30'd0;
        gs_oper_sec_q[g] <= 48'd0;
        gs_oper_ns_q[g]  <= 30'd0;
        gs_oper_cyc_q[g] <= 30'd0;
        gs_oper_len_q[g] <= 4'd0;
        gs_ipv_q[g]      <= 4'd0;
        gs_oct_q[g]      <= {OW{1'b0}};
      end
    end else begin
      gs_new_q <= {NG{1'b0}};
      if (chg_valid) gs_req_q[chg_index] <= 1'b1;

      if (v7_do && (v7_event == EV_CHECK)) begin
        gs_req_q[v7_index]  <= 1'b0;
        gs_pend_q[v7_index] <= v7_accept;
      end

      if (v7_do && (v7_event == EV_HOLD)) gs_hold_q[v7_index] <= 1'b1;

      if (v7_starts) begin
        gs_new_q[v7_index]  <= 1'b1;
        gs_idx_q[v7_index]  <= v7_idx;
        gs_last_q[v7_index] <= v7_last;
        gs_ent_sec_q[v7_index] <= v7_ent_sec;
        gs_ent_ns_q[v7_index]  <= v7_ent_ns;
        gs_open_q[v7_index] <= v7_entry_q[ICN_QCI_GE_OPEN_BIT];
        gs_ipv_q[v7_index]  <= {v7_entry_q[ICN_QCI_GE_IPVV_BIT], v7_entry_q[ICN_QCI_GE_IPV_LSB+:3]};
        gs_octv_q[v7_index] <= v7_entry_q[ICN_QCI_GE_OCT_LSB+:OW] != {OW{1'b0}};
        gs_oct_q[v7_index]  <= v7_entry_q[ICN_QCI_GE_OCT_LSB+:OW];
      end

      if (v7_do && (v7_event == EV_CYCLE)) begin
        gs_cyc_sec_q[v7_index] <= v7_ncyc_sec;
        gs_cyc_ns_q[v7_index]  <= v7_ncyc_ns;
      end

      if (v7_do && (v7_event == EV_SWAP)) begin
        gs_run_q[v7_index]      <= 1'b1;
        gs_pend_q[v7_index]     <= 1'b0;
        gs_hold_q[v7_index]     <= 1'b0;
        gs_half_q[v7_index]     <= v7_half;
        gs_cyc_sec_q[v7_index]  <= v7_swap_cyc_sec;
        gs_cyc_ns_q[v7_index]   <= v7_swap_cyc_ns;
        gs_oper_sec_q[v7_index] <= v7_start_sec;
        gs_oper_ns_q[v7_index]  <= v7_start_ns;
        gs_oper_cyc_q[v7_index] <= v7_adm_cyc;
        gs_oper_len_q[v7_index] <= v7_adm_len;
      end

      // a time step stops every list; it wins over a write in the same cycle
      if (time_step) begin
        gs_run_q  <= {NG{1'b0}};
        gs_pend_q <= {NG{1'b0}};
        gs_hold_q <= {NG{1'b0}};
        gs_new_q  <= {NG{1'b0}};
      end
    end
  end

  assign chg_done   = v7_do && (v7_event == EV_CHECK);
  assign chg_accept = v7_accept;

  // Outputs
  genvar gg;
  generate
    for (gg = 0; gg < NG; gg = gg + 1) begin : g_out
      assign gate_open[gg]          = gs_run_q[gg] ? gs_open_q[gg] : adm_open[gg];
      assign gate_ipv[4*gg+:4]      = gs_run_q[gg] ? gs_ipv_q[gg] : adm_ipv[4*gg+:4];
      assign gate_oct_valid[gg]     = gs_run_q[gg] && gs_octv_q[gg];
      assign gate_oct[OW*gg+:OW]    = gs_oct_q[gg];
      assign st_entry[3*gg+:3]      = gs_run_q[gg] ? gs_idx_q[gg] : 3'd0;
      assign st_oper_sec[48*gg+:48] = gs_oper_sec_q[gg];
      assign st_oper_ns[30*gg+:30]  = gs_oper_ns_q[gg];
      assign st_oper_cycle[30*gg+:30] = gs_oper_cyc_q[gg];
      assign st_oper_len[4*gg+:4]   = gs_oper_len_q[gg];
    end
  endgenerate

  assign gate_new = gs_new_q;
  assign st_run   = gs_run_q;
  assign st_pend  = gs_pend_q;
  assign st_half  = gs_half_q;

endmodule
