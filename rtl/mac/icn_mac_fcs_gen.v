// Transmit intake and FCS generation. Frames with tx_fcs_gen high are padded with zeros to
// 60 bytes and get a new FCS, others pass unchanged. While the port is down every beat is
// taken and dropped, and after the port comes back up the rest of a frame that was cut is
// dropped too, so the codec only ever sees whole frames. Nothing is taken before the init walk
// has ended. Output goes through a two-entry buffer so that tx_ready depends on registers only.
// We hold one frame at a time, and a frame dropped before the codec took its first byte is
// counted here as a drop. We are idle when no part of a frame is held or still to come.

module icn_mac_fcs_gen (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire port_down,

    // transmit stream
    input  wire       tx_valid,
    output wire       tx_ready,
    input  wire [7:0] tx_data,
    input  wire       tx_first,
    input  wire       tx_last,
    input  wire       tx_fcs_gen,

    // byte stream to the codec
    output wire       out_valid,
    input  wire       out_ready,
    output wire [7:0] out_data,
    output wire       out_last,

    // no frame held
    output wire idle,

    // frame dropped before the codec took any of it
    output reg ev_down
);

  localparam [5:0] PAD_BYTES = 6'd60;  // minimum frame without FCS
  localparam [5:0] COUNT_MAX = 6'd63;

  localparam [1:0] ST_DATA = 2'd0;
  localparam [1:0] ST_PAD = 2'd1;
  localparam [1:0] ST_FCS = 2'd2;

  // Drop gate
  reg         gen_up_mid_q;
  reg         gen_dropping_q;
  reg         gen_handed_q;
  wire        gen_drop = init_done && (port_down || (gen_dropping_q && gen_up_mid_q));

  reg  [ 1:0] gen_state_q;
  reg  [ 5:0] gen_count_q;
  reg  [31:0] gen_crc_q;
  reg  [ 1:0] gen_fcs_idx_q;

  // output buffer
  reg  [ 7:0] buf_data_q                                                                    [0:1];
  reg  [ 1:0] buf_last_q;
  reg         buf_wr_ptr_q;
  reg         buf_rd_ptr_q;
  reg  [ 1:0] buf_count_q;
  wire        buf_room = (buf_count_q != 2'd2);

  // The input of a frame is complete, but not its output
  wire        gen_tail = (gen_state_q != ST_DATA) || (!gen_up_mid_q && buf_count_q != 2'd0);

  // A dropped tail that the codec never touched is counted in its flush cycle, and the next
  // frame waits one cycle so that two drops never share an event.
  wire        gen_lost_tail = gen_drop && gen_tail && !gen_handed_q;

  wire        gen_ready = init_done && (gen_state_q == ST_DATA) && buf_room && !gen_tail;
  wire        gen_take = tx_valid && !gen_drop && gen_ready;

  assign tx_ready = (gen_drop && !gen_lost_tail) || gen_ready;

  wire gen_beat = tx_valid && tx_ready;
  wire gen_lost_last = gen_beat && tx_last && gen_drop && (tx_first || !gen_handed_q);
  wire buf_pop = out_valid && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_up_mid_q   <= 1'b0;
      gen_dropping_q <= 1'b0;
      gen_handed_q   <= 1'b0;
      ev_down        <= 1'b0;
    end else begin
      if (gen_beat) gen_up_mid_q <= !tx_last;
      gen_dropping_q <= gen_drop;

      if (gen_beat && tx_first) gen_handed_q <= 1'b0;
      else if (buf_pop) gen_handed_q <= 1'b1;

      ev_down <= gen_lost_tail || gen_lost_last;
    end
  end

  // Byte source
  reg buf_push;
  reg [7:0] buf_push_data;
  reg buf_push_last;

  wire [5:0] gen_count_next = (gen_take && tx_first) ? 6'd1 :
      (gen_count_q == COUNT_MAX) ? COUNT_MAX : gen_count_q + 6'd1;
  wire [31:0] gen_crc_in = (gen_take && tx_first) ? 32'hFFFFFFFF : gen_crc_q;
  wire [31:0] gen_crc_next;
  wire [31:0] gen_fcs = ~gen_crc_q;

  icn_crc32 #(
      .DATA_W(8)
  ) u_crc (
      .crc_in (gen_crc_in),
      .data   (buf_push_data),
      .crc_out(gen_crc_next)
  );

  always @(*) begin
    buf_push      = 1'b0;
    buf_push_data = 8'd0;
    buf_push_last = 1'b0;
    case (gen_state_q)
      ST_DATA: begin
        buf_push      = gen_take;
        buf_push_data = tx_data;
        buf_push_last = tx_last && !tx_fcs_gen;
      end
      ST_PAD: begin
        buf_push = buf_room;
      end
      default: begin
        buf_push      = buf_room;
        buf_push_data = gen_fcs[8*gen_fcs_idx_q+:8];
        buf_push_last = (gen_fcs_idx_q == 2'd3);
      end
    endcase
  end

  // Frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q   <= ST_DATA;
      gen_count_q   <= 6'd0;
      gen_crc_q     <= 32'hFFFFFFFF;
      gen_fcs_idx_q <= 2'd0;
    end else if (gen_drop) begin
      gen_state_q   <= ST_DATA;
      gen_fcs_idx_q <= 2'd0;
    end else if (buf_push) begin
      case (gen_state_q)
        ST_DATA: begin
          gen_count_q <= gen_count_next;
          gen_crc_q   <= gen_crc_next;
          if (tx_last && tx_fcs_gen) gen_state_q <= (gen_count_next < PAD_BYTES) ? ST_PAD : ST_FCS;
        end
        ST_PAD: begin
          gen_count_q <= gen_count_next;
          gen_crc_q   <= gen_crc_next;
          if (gen_count_next == PAD_BYTES) gen_state_q <= ST_FCS;
        end
        default: begin
          gen_fcs_idx_q <= gen_fcs_idx_q + 2'd1;
          if (gen_fcs_idx_q == 2'd3) gen_state_q <= ST_DATA;
        end
      endcase
    end
  end

  // Output buffer
  always @(posedge clk) begin
    if (buf_push) buf_data_q[buf_wr_ptr_q] <= buf_push_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_last_q   <= 2'b00;
      buf_wr_ptr_q <= 1'b0;
      buf_rd_ptr_q <= 1'b0;
      buf_count_q  <= 2'd0;
    end else if (gen_drop) begin
      buf_wr_ptr_q <= 1'b0;
      buf_rd_ptr_q <= 1'b0;
      buf_count_q  <= 2'd0;
    end else begin
      if (buf_push) begin
        buf_last_q[buf_wr_ptr_q] <= buf_push_last;
        buf_wr_ptr_q             <= !buf_wr_ptr_q;
      end
      if (buf_pop) buf_rd_ptr_q <= !buf_rd_ptr_q;
      buf_count_q <= buf_count_q + {1'b0, buf_push} - {1'b0, buf_pop};
    end
  end

  assign out_valid = (buf_count_q != 2'd0);
  assign out_data = buf_data_q[buf_rd_ptr_q];
  assign out_last = buf_last_q[buf_rd_ptr_q];

  assign idle = !gen_up_mid_q && (gen_state_q == ST_DATA) && (buf_count_q == 2'd0);

endmodule
