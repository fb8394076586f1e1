// R-TAG edit on an egress byte stream, behind the VLAN editor. We insert a generated number's
// R-TAG, or drop a received one, right after the VLAN tag when the outgoing frame has one at
// bytes 12 and 13, and right after the SA otherwise. Bytes wait in a small queue until the
// byte four places on has arrived, so that an edited frame can lose its old FCS and mark the
// byte before it as last. One frame is in the queue at a time.

module icn_frer_rtag_edit (
    input wire clk,
    input wire rst_n,

    // frame settings, sampled with the first byte
    input wire        edit_insert,
    input wire        edit_remove,
    input wire [15:0] edit_seq,

    // stream from the VLAN editor
    input  wire       in_valid,
    output wire       in_ready,
    input  wire [7:0] in_data,
    input  wire       in_first,
    input  wire       in_last,
    input  wire       in_fcs_gen,
    input  wire [3:0] in_inport,
    input  wire [10:0] in_len,

    // stream to the MAC
    output wire       out_valid,
    input  wire       out_ready,
    output wire [7:0] out_data,
    output wire       out_first,
    output wire       out_last,
    output wire       out_fcs_gen,
    output wire [3:0] out_inport,
    output wire [10:0] out_len,

    output wire busy
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [ICN_LEN_W-1:0] SA_END = 11'd12;
  localparam [ICN_LEN_W-1:0] TAG_END = 11'd16;
  localparam [ICN_LEN_W-1:0] RTAG_BYTES = 11'd6;
  localparam [ICN_LEN_W-1:0] FCS_BYTES = 11'd4;
  localparam [ICN_LEN_W-1:0] LOOKAHEAD = 11'd5;
  localparam [15:0] ETYPE_RTAG = 16'hF1C1;
  localparam [15:0] TPID_VLAN = 16'h8100;
  localparam [ICN_LEN_W-1:0] MIN_FRAME = ICN_FRAME_MIN;

  // Frame state
  reg                  rt_open_q;
  reg                  rt_insert_q;
  reg                  rt_remove_q;
  reg [          15:0] rt_seq_q;
  reg                  rt_fcs_gen_q;
  reg [           3:0] rt_inport_q;
  reg [ICN_LEN_W-1:0]  rt_in_idx_q;
  reg [ICN_LEN_W-1:0]  rt_out_idx_q;
  reg                  rt_last_in_q;
  reg [ICN_LEN_W-1:0]  rt_last_idx_q;
  reg [           7:0] rt_byte12_q;
  reg                  rt_tagged_q;
  reg [           2:0] rt_ins_q;
  reg [ICN_LEN_W-1:0]  rt_len_q;

  // Length on the wire, DA to FCS, after the edit and the MAC's padding. The VLAN editor hands
  // on its length unpadded, so a frame that loses its tag and gains an R-TAG is padded once,
  // here. An inserted R-TAG always gives 64 bytes or more.
  wire [ICN_LEN_W-1:0] rt_len_edited = edit_remove ? in_len - RTAG_BYTES : in_len;
  wire [ICN_LEN_W-1:0] rt_new_len = edit_insert ? in_len + RTAG_BYTES :
      (rt_len_edited < MIN_FRAME) ? MIN_FRAME : rt_len_edited;

  // Byte queue
  wire                 rt_q_push;
  wire                 rt_q_pop;
  wire                 rt_q_ready;
  wire                 rt_q_valid;
  wire [           7:0] rt_q_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           3:0] rt_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A new frame waits until the previous one has left
  assign in_ready  = rt_q_ready && !(in_first && rt_open_q);
  assign rt_q_push = in_valid && in_ready;

  icn_sync_fifo #(
      .WIDTH(8),
      .DEPTH(8),
      .PTR_W(3)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rt_q_push),
      .wr_ready(rt_q_ready),
      .wr_data (in_data),
      .rd_valid(rt_q_valid),
      .rd_ready(rt_q_pop),
      .rd_data (rt_q_data),
      .count   (rt_q_count)
  );

  // Head byte
  wire                 rt_edit = rt_insert_q || rt_remove_q;
  wire                 rt_strip = rt_edit && !rt_fcs_gen_q;
  wire [ICN_LEN_W-1:0] rt_pos = rt_tagged_q ? TAG_END : SA_END;
  wire [ICN_LEN_W-1:0] rt_end = rt_strip ? rt_last_idx_q - FCS_BYTES : rt_last_idx_q;
  wire                 rt_ahead = rt_last_in_q || (rt_in_idx_q >= rt_out_idx_q + LOOKAHEAD);
  wire                 rt_ready = rt_open_q && rt_q_valid && rt_ahead;
  wire                 rt_at_pos = (rt_out_idx_q == rt_pos);
  wire                 rt_inserting = rt_insert_q && rt_at_pos && (rt_ins_q != 3'd6);
  wire                 rt_in_rtag = rt_remove_q && (rt_out_idx_q >= rt_pos) &&
      (rt_out_idx_q < rt_pos + RTAG_BYTES);
  wire                 rt_in_fcs = rt_strip && rt_last_in_q && (rt_out_idx_q > rt_end);
  wire                 rt_drop = rt_in_rtag || rt_in_fcs;
  wire                 rt_is_last = rt_last_in_q && (rt_out_idx_q == rt_end) && !rt_inserting;

  // the frame has left when its last queued byte is popped
  wire                 rt_done = rt_q_pop && rt_last_in_q && (rt_out_idx_q == rt_last_idx_q);

  reg [7:0] rt_ins_byte;
  always @(*) begin
    case (rt_ins_q)
      3'd0: rt_ins_byte = ETYPE_RTAG[15:8];
      3'd1: rt_ins_byte = ETYPE_RTAG[7:0];
      3'd4: rt_ins_byte = rt_seq_q[15:8];
      3'd5: rt_ins_byte = rt_seq_q[7:0];
      default: rt_ins_byte = 8'h00;
    endcase
  end

  assign out_valid   = rt_ready && !(rt_drop && !rt_inserting);
  assign out_data    = rt_inserting ? rt_ins_byte : rt_q_data;
  assign out_first   = (rt_out_idx_q == {ICN_LEN_W{1'b0}}) && !rt_inserting;
  assign out_last    = rt_is_last;
  assign out_fcs_gen = rt_edit || rt_fcs_gen_q;
  assign out_inport  = rt_inport_q;
  assign out_len     = rt_len_q;
  assign busy        = rt_open_q || rt_q_valid;

  assign rt_q_pop    = rt_ready && !rt_inserting && (rt_drop || out_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_open_q     <= 1'b0;
      rt_insert_q   <= 1'b0;
      rt_remove_q   <= 1'b0;
      rt_seq_q      <= 16'd0;
      rt_fcs_gen_q  <= 1'b0;
      rt_inport_q   <= 4'd0;
      rt_in_idx_q   <= {ICN_LEN_W{1'b0}};
      rt_out_idx_q  <= {ICN_LEN_W{1'b0}};
      rt_last_in_q  <= 1'b0;
      rt_last_idx_q <= {ICN_LEN_W{1'b0}};
      rt_byte12_q   <= 8'd0;
      rt_tagged_q   <= 1'b0;
      rt_ins_q      <= 3'd0;
      rt_len_q      <= {ICN_LEN_W{1'b0}};
    end else begin
      // input side
      if (rt_q_push) begin
        rt_in_idx_q <= rt_in_idx_q + 11'd1;
        if (in_first) begin
          rt_open_q    <= 1'b1;
          rt_insert_q  <= edit_insert;
          rt_remove_q  <= edit_remove;
          rt_seq_q     <= edit_seq;
          rt_fcs_gen_q <= in_fcs_gen;
          rt_inport_q  <= in_inport;
          rt_len_q     <= rt_new_len;
          rt_tagged_q  <= 1'b0;
        end
        if (rt_in_idx_q == SA_END) rt_byte12_q <= in_data;
        if (rt_in_idx_q == SA_END + 11'd1) rt_tagged_q <= ({rt_byte12_q, in_data} == TPID_VLAN);
        if (in_last) begin
          rt_last_in_q  <= 1'b1;
          rt_last_idx_q <= in_first ? {ICN_LEN_W{1'b0}} : rt_in_idx_q;
        end
      end

      // output side
      if (rt_ready && rt_inserting && out_ready) rt_ins_q <= rt_ins_q + 3'd1;
      if (rt_q_pop) rt_out_idx_q <= rt_out_idx_q + 11'd1;
      if (rt_done) begin
        rt_open_q    <= 1'b0;
        rt_last_in_q <= 1'b0;
        rt_in_idx_q  <= {ICN_LEN_W{1'b0}};
        rt_out_idx_q <= {ICN_LEN_W{1'b0}};
        rt_ins_q     <= 3'd0;
      end
    end
  end

endmodule
