// Egress editor.
// We shift the frame's buffer words out a byte per cycle and insert, remove or rewrite the VLAN
// tag on the way, so no wide shifter is needed. A tagged frame that stays tagged is rewritten
// only when its VID is 0, which is read from the second word before the first byte leaves. The
// first byte also waits for a full word queue, giving the MAC three words of cushion against late
// buffer grants. Edited frames lose the old FCS and go out with tx_fcs_gen high. Each byte also
// carries the frame's length on the wire, known from the edit mode at the start.

module icn_egress_editor #(
    parameter PORT = 0
) (
    input wire clk,
    input wire rst_n,

    // frame taken by the reader
    input  wire        frame_valid,
    output wire        frame_ready,
    input  wire [10:0] frame_len,
    // the FRER fields of the header result are used behind the editor
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [86:0] frame_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // frame words in order
    input  wire        word_valid,
    output wire        word_ready,
    input  wire [63:0] word_data,
    input  wire [ 1:0] word_count,

    // transmit stream
    output wire        tx_valid,
    input  wire        tx_ready,
    output wire [ 7:0] tx_data,
    output wire        tx_first,
    output wire        tx_last,
    output wire        tx_fcs_gen,
    output wire [ 3:0] tx_inport,
    output wire [10:0] tx_len,

    output wire busy
);

  `include "icn_params.vh"
  `include "icn_hdr_result.vh"

  localparam NO_PORT_EDIT = (PORT == ICN_HOST_PORT);

  // Edit modes
  localparam [2:0] MODE_PASS = 3'd0;
  localparam [2:0] MODE_INSERT = 3'd1;
  localparam [2:0] MODE_REMOVE = 3'd2;
  localparam [2:0] MODE_REWRITE = 3'd3;
  localparam [2:0] MODE_CHECK = 3'd4;

  localparam [ICN_LEN_W-1:0] TAG_BYTE = 11'd12;
  localparam [ICN_LEN_W-1:0] TCI_BYTE = 11'd14;
  localparam [ICN_LEN_W-1:0] VID_BYTE = 11'd15;
  localparam [ICN_LEN_W-1:0] FCS_BYTES = 11'd4;
  localparam [ICN_LEN_W-1:0] TAG_BYTES = 11'd4;
  localparam OUT_W = ICN_LEN_W + 8 + 1 + 1 + 1 + ICN_PORT_W;

  // Header fields
  wire [ICN_VID_W-1:0] ed_hdr_vid = frame_hdr[ICN_HDR_VID_LSB+:ICN_VID_W];
  wire [ICN_PCP_W-1:0] ed_hdr_pcp = frame_hdr[ICN_HDR_PCP_LSB+:ICN_PCP_W];
  wire ed_hdr_dei = frame_hdr[ICN_HDR_DEI_BIT];
  wire ed_hdr_tagged = frame_hdr[ICN_HDR_TAGGED_BIT];
  wire ed_hdr_trap = frame_hdr[ICN_HDR_TRAP_BIT];
  wire [ICN_PORT_W-1:0] ed_hdr_inport = frame_hdr[ICN_HDR_INPORT_LSB+:ICN_PORT_W];
  wire ed_hdr_untag = frame_hdr[ICN_HDR_UNTAG_LSB+PORT];
  wire ed_no_edit = NO_PORT_EDIT || ed_hdr_trap || (ed_hdr_inport == ICN_HOST_PORT[ICN_PORT_W-1:0]);

  reg [2:0] ed_start_mode;
  always @(*) begin
    if (ed_no_edit) ed_start_mode = MODE_PASS;
    else if (ed_hdr_tagged && ed_hdr_untag) ed_start_mode = MODE_REMOVE;
    else if (ed_hdr_tagged) ed_start_mode = MODE_CHECK;
    else if (!ed_hdr_untag) ed_start_mode = MODE_INSERT;
    else ed_start_mode = MODE_PASS;
  end

  // Frame state
  reg ed_active_q;
  reg ed_first_q;
  reg ed_tail_q;
  reg [2:0] ed_mode_q;
  reg [2:0] ed_insert_q;
  reg [ICN_LEN_W-1:0] ed_len_m1_q;
  reg [ICN_LEN_W-1:0] ed_last_q;
  reg [15:0] ed_tci_q;
  reg [ICN_PORT_W-1:0] ed_inport_q;
  reg [ICN_LEN_W-1:0] ed_wire_len_q;

  // Length DA to FCS: a tag adds 4 bytes, a removed tag takes 4 away and a rewrite keeps the
  // length. We leave the padding to 64 bytes to the R-TAG stage behind, so that a frame that
  // loses its tag and gains an R-TAG is not padded twice.
  reg [ICN_LEN_W-1:0] ed_start_wire_len;
  always @(*) begin
    if (ed_start_mode == MODE_INSERT) ed_start_wire_len = frame_len + TAG_BYTES;
    else if (ed_start_mode == MODE_REMOVE) ed_start_wire_len = frame_len - TAG_BYTES;
    else ed_start_wire_len = frame_len;
  end

  // Serializer
  reg [ICN_WORD_W-1:0] ed_ser_q;
  reg [3:0] ed_ser_count_q;
  reg [ICN_LEN_W-1:0] ed_idx_q;

  // Output queue
  wire ed_out_ready;
  wire ed_out_push;
  wire [OUT_W-1:0] ed_out_data;
  wire [OUT_W-1:0] ed_out_head;
  wire [1:0] ed_out_count;

  wire ed_ser_empty = (ed_ser_count_q == 4'd0);
  wire ed_start = frame_valid && !ed_active_q;
  wire ed_load = ed_active_q && ed_ser_empty && word_valid;

  // A tagged frame that stays tagged needs its VID, bytes 14 and 15 in the head of the word
  // queue, while the first word sits in the serializer. A one-word frame has no tag to check.
  wire ed_check = ed_active_q && (ed_mode_q == MODE_CHECK) && !ed_ser_empty &&
                  (word_valid || (ed_len_m1_q[ICN_LEN_W-1:3] == 8'd0));
  wire ed_vid_zero = word_valid && ({word_data[51:48], word_data[63:56]} == 12'd0);

  assign frame_ready = !ed_active_q;
  assign word_ready  = ed_load;

  // Byte step
  wire [7:0] ed_byte = ed_ser_q[7:0];
  wire ed_primed = (word_count == 2'd2) || (ed_len_m1_q[ICN_LEN_W-1:3] <= {6'd0, word_count});
  wire ed_go = ed_active_q && !ed_ser_empty && (ed_mode_q != MODE_CHECK) && ed_out_ready &&
               (!ed_first_q || ed_primed);
  wire ed_at_tag = (ed_idx_q == TAG_BYTE);
  wire ed_in_tag = (ed_idx_q[ICN_LEN_W-1:2] == TAG_BYTE[ICN_LEN_W-1:2]);
  wire ed_inserting = (ed_mode_q == MODE_INSERT) && ed_at_tag && (ed_insert_q != 3'd4);
  wire ed_drop = ed_tail_q || ((ed_mode_q == MODE_REMOVE) && ed_in_tag);
  wire ed_is_last = (ed_idx_q == ed_last_q) && !ed_inserting;
  wire ed_frame_done = ed_go && (ed_idx_q == ed_len_m1_q) && !ed_inserting;

  reg [7:0] ed_tx_byte;
  always @(*) begin
    ed_tx_byte = ed_byte;
    if (ed_inserting) begin
      case (ed_insert_q[1:0])
        2'd0: ed_tx_byte = 8'h81;
        2'd1: ed_tx_byte = 8'h00;
        2'd2: ed_tx_byte = ed_tci_q[15:8];
        default: ed_tx_byte = ed_tci_q[7:0];
      endcase
    end else if (ed_mode_q == MODE_REWRITE) begin
      // keep the frame's own PCP and DEI, take the VID from the header result
      if (ed_idx_q == TCI_BYTE) ed_tx_byte = {ed_byte[7:4], ed_tci_q[11:8]};
      else if (ed_idx_q == VID_BYTE) ed_tx_byte = ed_tci_q[7:0];
    end
  end

  wire ed_fcs_gen = (ed_mode_q != MODE_PASS);

  assign ed_out_push = ed_go && !ed_drop;
  assign ed_out_data = {ed_wire_len_q, ed_tx_byte, ed_first_q, ed_is_last, ed_fcs_gen, ed_inport_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ed_active_q    <= 1'b0;
      ed_first_q     <= 1'b0;
      ed_tail_q      <= 1'b0;
      ed_mode_q      <= MODE_PASS;
      ed_insert_q    <= 3'd0;
      ed_ser_count_q <= 4'd0;
    end else begin
      if (ed_start) begin
        ed_active_q <= 1'b1;
        ed_first_q  <= 1'b1;
        ed_tail_q   <= 1'b0;
        ed_mode_q   <= ed_start_mode;
        ed_insert_q <= 3'd0;
      end

      if (ed_check) ed_mode_q <= ed_vid_zero ? MODE_REWRITE : MODE_PASS;

      if (ed_load) begin
        ed_ser_count_q <= 4'd8;
      end else if (ed_go) begin
        if (ed_inserting) begin
          ed_insert_q <= ed_insert_q + 3'd1;
        end else if (ed_frame_done) begin
          ed_ser_count_q <= 4'd0;
          ed_active_q    <= 1'b0;
        end else begin
          ed_ser_count_q <= ed_ser_count_q - 4'd1;
        end
        if (ed_out_push) ed_first_q <= 1'b0;
        if (ed_out_push && ed_is_last) ed_tail_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ed_start) begin
      ed_len_m1_q <= frame_len - 11'd1;
      ed_last_q <= (ed_start_mode == MODE_PASS) ? frame_len - 11'd1 : frame_len - FCS_BYTES - 11'd1;
      ed_tci_q <= {ed_hdr_pcp, ed_hdr_dei, ed_hdr_vid};
      ed_inport_q <= ed_hdr_inport;
      ed_wire_len_q <= ed_start_wire_len;
      ed_idx_q <= {ICN_LEN_W{1'b0}};
    end

    // a PASS decided late keeps the whole frame
    if (ed_check && !ed_vid_zero) ed_last_q <= ed_len_m1_q;

    if (ed_load) begin
      ed_ser_q <= word_data;
    end else if (ed_go && !ed_inserting) begin
      ed_ser_q <= {8'd0, ed_ser_q[63:8]};
      ed_idx_q <= ed_idx_q + 11'd1;
    end
  end

  icn_sync_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_out_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ed_out_push),
      .wr_ready(ed_out_ready),
      .wr_data (ed_out_data),
      .rd_valid(tx_valid),
      .rd_ready(tx_ready),
      .rd_data (ed_out_head),
      .count   (ed_out_count)
  );

  // The length is held from the first byte to the next frame's, so it stays put in a gap
  // between bytes, where the queue head is stale.
  reg [ICN_LEN_W-1:0] ed_tx_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ed_tx_len_q <= {ICN_LEN_W{1'b0}};
    else if (tx_valid && tx_ready && tx_first) ed_tx_len_q <= ed_out_head[OUT_W-1-:ICN_LEN_W];
  end

  assign tx_len     = (tx_valid && tx_first) ? ed_out_head[OUT_W-1-:ICN_LEN_W] : ed_tx_len_q;
  assign tx_data    = ed_out_head[OUT_W-ICN_LEN_W-1-:8];
  assign tx_first   = ed_out_head[ICN_PORT_W+2];
  assign tx_last    = ed_out_head[ICN_PORT_W+1];
  assign tx_fcs_gen = ed_out_head[ICN_PORT_W];
  assign tx_inport  = ed_out_head[ICN_PORT_W-1:0];

  assign busy       = ed_active_q || (ed_out_count != 2'd0);

endmodule
