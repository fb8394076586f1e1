// Host port: frame injection and extraction over the configuration bus.
// Software writes a whole frame into the injection buffer, and the port then streams it to the
// host writer one byte per cycle with the FCS appended. A frame starts only when the writer has
// an end-event slot free for it, because software can inject faster than the header and
// frame-end pipelines answer when every other port is busy. Frames from the host reader are
// collected in a 2 KiB extraction buffer, and the reader is held off until software pops the
// frame. Both buffers are 64-bit RAMs, so 32-bit register words are paired on the way in and
// split on the way out. With transmit disabled the port is down, and we abandon the ready frame
// and take and drop whatever the reader still sends, as a line port's MAC does.

module icn_host (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // injection into the host writer
    output wire        rx_valid,
    output wire [ 7:0] rx_data,
    output wire        rx_first,
    output wire        rx_end,
    output wire [ 4:0] rx_status,
    output wire [14:0] rx_dir_mask,
    output wire [ 2:0] rx_dir_class,
    output wire        rx_ts_req,
    input  wire        rx_slot_free,

    // extraction from the host reader
    input  wire       tx_valid,
    output wire       tx_ready,
    input  wire [7:0] tx_data,
    input  wire       tx_first,
    input  wire       tx_last,
    input  wire       tx_fcs_gen,
    input  wire [3:0] tx_inport,

    // configuration region
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    output wire irq_host_rx,
    output wire irq_host_tx,

    // port 14 settings
    input wire cfg_rx_enable,
    input wire cfg_tx_enable,

    // a frame is ready for extraction
    output wire sts_rx_ready,
    output wire sts_port_down,

    // a frame taken for extraction was abandoned because the port is down
    output reg ev_down
);

  // The shared include files define more than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_reg_map.vh"
  `include "icn_drop_reasons.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LW = ICN_LEN_W;
  localparam BUF_ROWS = 256;
  localparam ROW_W = 8;
  localparam [LW-1:0] TX_LEN_MIN = 11'd60;
  localparam [LW-1:0] TX_LEN_MAX = 11'd1518;
  localparam [11:0] RX_BYTES_MAX = 12'd2046;

  // Injection states
  localparam [2:0] TX_IDLE = 3'd0;
  localparam [2:0] TX_LOAD = 3'd1;
  localparam [2:0] TX_START = 3'd2;
  localparam [2:0] TX_SEND = 3'd3;
  localparam [2:0] TX_END = 3'd4;

  // Register decode
  wire [11:0] cfg_offset = {cfg_addr[11:2], 2'b00};
  wire sel_tx_ctrl = (cfg_offset == ICN_REG_HOST_TX_CTRL);
  wire sel_tx_data = (cfg_offset == ICN_REG_HOST_TX_DATA);
  wire sel_tx_status = (cfg_offset == ICN_REG_HOST_TX_STATUS);
  wire sel_rx_status = (cfg_offset == ICN_REG_HOST_RX_STATUS);
  wire sel_rx_data = (cfg_offset == ICN_REG_HOST_RX_DATA);
  wire sel_rx_pop = (cfg_offset == ICN_REG_HOST_RX_POP);
  wire        sel_known = sel_tx_ctrl || sel_tx_data || sel_tx_status || sel_rx_status ||
                          sel_rx_data || sel_rx_pop;
  wire sel_read_only = sel_tx_status || sel_rx_status || sel_rx_data;

  // Injection control
  reg [2:0] tx_state_q;
  reg [14:0] tx_mask_q;
  reg tx_ts_req_q;
  reg [2:0] tx_class_q;
  reg [LW-1:0] tx_last_idx_q;
  reg [8:0] tx_words_need_q;
  reg [8:0] tx_words_q;
  reg [31:0] tx_hold_q;

  // A frame takes the receive enable of its HOST_TX_CTRL write, which is its start, and one
  // started while receive is disabled is streamed and ended with RX_DISABLED so that the
  // frame-end pipeline counts and frees it.
  reg tx_rx_enable_q;
  wire [LW-1:0] ctrl_len = cfg_wdata[20+:LW];
  wire            ctrl_len_ok = (cfg_wdata[31] == 1'b0) && (ctrl_len >= TX_LEN_MIN) &&
                                (ctrl_len <= TX_LEN_MAX);
  wire tx_busy = (tx_state_q != TX_IDLE);
  wire wr_ctrl = cfg_req && cfg_we && sel_tx_ctrl;
  wire wr_data = cfg_req && cfg_we && sel_tx_data;
  wire ctrl_ok = wr_ctrl && !tx_busy && ctrl_len_ok;
  wire data_ok = wr_data && (tx_state_q == TX_LOAD);
  wire data_last = (tx_words_q == tx_words_need_q - 9'd1);

  // Extraction control. A pop acts only on a ready frame, because the frame still being collected
  // shares the count and must survive a pop that software writes meanwhile.
  reg rx_ready_q;
  reg [11:0] rx_count_q;
  reg [3:0] rx_inport_q;
  reg [8:0] rx_rd_word_q;
  wire pop = cfg_req && cfg_we && sel_rx_pop && rx_ready_q;
  wire rd_rx_data = cfg_req && !cfg_we && sel_rx_data;
  wire [11:0] rx_rd_byte = {1'b0, rx_rd_word_q, 2'b00};
  wire rx_rd_live = rx_ready_q && (rx_rd_byte < rx_count_q);

  // Access result
  wire            acc_err = !sel_known || (cfg_we && sel_read_only) ||
                            (wr_ctrl && !ctrl_ok) || (wr_data && !data_ok);
  reg acc_q;
  reg acc_err_q;
  reg acc_ram_q;
  reg acc_ram_half_q;
  reg [31:0] acc_rdata_q;
  reg [31:0] acc_reg_rdata;

  always @(*) begin
    acc_reg_rdata = 32'd0;
    if (!cfg_we && sel_tx_status) acc_reg_rdata = {31'd0, tx_busy};
    if (!cfg_we && sel_rx_status && rx_ready_q)
      acc_reg_rdata = {12'd0, rx_inport_q, 1'b0, rx_count_q[LW-1:0], 4'b0001};
  end

  // Injection buffer
  wire             tx_ram_wr = data_ok && (tx_words_q[0] || data_last);
  wire [ROW_W-1:0] tx_ram_wr_addr = tx_words_q[8:1];
  wire [     63:0] tx_ram_wr_data = tx_words_q[0] ? {cfg_wdata, tx_hold_q} : {32'd0, cfg_wdata};
  reg              tx_ram_rd;
  reg  [ROW_W-1:0] tx_ram_rd_addr;
  wire [     63:0] tx_ram_rd_data;

  icn_ram_1r1w #(
      .DEPTH (BUF_ROWS),
      .WIDTH (64),
      .ADDR_W(ROW_W)
  ) u_tx_ram (
      .clk    (clk),
      .wr_en  (tx_ram_wr),
      .wr_addr(tx_ram_wr_addr),
      .wr_data(tx_ram_wr_data),
      .rd_en  (tx_ram_rd),
      .rd_addr(tx_ram_rd_addr),
      .rd_data(tx_ram_rd_data)
  );

  // Injection stream
  reg  [LW-1:0] tx_idx_q;
  reg           tx_fcs_q;
  reg  [   1:0] tx_fcs_idx_q;
  reg  [  31:0] tx_crc_q;
  reg           out_valid_q;
  reg  [   7:0] out_data_q;
  reg           out_first_q;
  reg           out_end_q;
  wire [   7:0] tx_frame_byte = tx_ram_rd_data[8*tx_idx_q[2:0]+:8];
  wire [  31:0] tx_fcs = ~tx_crc_q;
  wire [   7:0] tx_fcs_byte = tx_fcs[8*tx_fcs_idx_q+:8];
  wire [  31:0] tx_crc_next;
  wire          tx_send_data = (tx_state_q == TX_SEND) && !tx_fcs_q;
  wire          tx_data_done = (tx_idx_q == tx_last_idx_q);

  icn_crc32 #(
      .DATA_W(8)
  ) u_tx_crc (
      .crc_in (tx_crc_q),
      .data   (tx_frame_byte),
      .crc_out(tx_crc_next)
  );

  always @(*) begin
    tx_ram_rd      = 1'b0;
    tx_ram_rd_addr = tx_idx_q[LW-1:3] + 1'b1;
    if (tx_state_q == TX_START) begin
      tx_ram_rd      = 1'b1;
      tx_ram_rd_addr = {ROW_W{1'b0}};
    end else if (tx_send_data && (tx_idx_q[2:0] == 3'd7) && !tx_data_done) begin
      tx_ram_rd = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state_q      <= TX_IDLE;
      tx_mask_q       <= 15'd0;
      tx_ts_req_q     <= 1'b0;
      tx_class_q      <= 3'd0;
      tx_last_idx_q   <= {LW{1'b0}};
      tx_words_need_q <= 9'd0;
      tx_words_q      <= 9'd0;
      tx_hold_q       <= 32'd0;
      tx_rx_enable_q  <= 1'b1;
      tx_idx_q        <= {LW{1'b0}};
      tx_fcs_q        <= 1'b0;
      tx_fcs_idx_q    <= 2'd0;
      tx_crc_q        <= 32'hFFFF_FFFF;
      out_valid_q     <= 1'b0;
      out_data_q      <= 8'd0;
      out_first_q     <= 1'b0;
      out_end_q       <= 1'b0;
    end else begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_end_q   <= 1'b0;
      case (tx_state_q)
        TX_IDLE: begin
          if (ctrl_ok) begin
            tx_mask_q       <= cfg_wdata[14:0];
            tx_ts_req_q     <= cfg_wdata[19];
            tx_class_q      <= cfg_wdata[18:16];
            tx_rx_enable_q  <= cfg_rx_enable;
            tx_last_idx_q   <= ctrl_len - 1'b1;
            tx_words_need_q <= ctrl_len[LW-1:2] + {8'd0, |ctrl_len[1:0]};
            tx_words_q      <= 9'd0;
            tx_state_q      <= TX_LOAD;
          end
        end
        TX_LOAD: begin
          if (data_ok) begin
            tx_words_q <= tx_words_q + 9'd1;
            if (!tx_words_q[0]) tx_hold_q <= cfg_wdata;
            if (data_last) tx_state_q <= TX_START;
          end
        end
        TX_START: begin
          // the frame leaves only after the init walk, and HOST_TX_STATUS stays busy meanwhile
          if (init_done && rx_slot_free) begin
            tx_idx_q   <= {LW{1'b0}};
            tx_fcs_q   <= 1'b0;
            tx_crc_q   <= 32'hFFFF_FFFF;
            tx_state_q <= TX_SEND;
          end
        end
        TX_SEND: begin
          out_valid_q <= 1'b1;
          if (!tx_fcs_q) begin
            out_data_q  <= tx_frame_byte;
            out_first_q <= (tx_idx_q == {LW{1'b0}});
            tx_crc_q    <= tx_crc_next;
            if (tx_data_done) begin
              tx_fcs_q     <= 1'b1;
              tx_fcs_idx_q <= 2'd0;
            end else begin
              tx_idx_q <= tx_idx_q + 1'b1;
            end
          end else begin
            out_data_q   <= tx_fcs_byte;
            tx_fcs_idx_q <= tx_fcs_idx_q + 2'd1;
            if (tx_fcs_idx_q == 2'd3) tx_state_q <= TX_END;
          end
        end
        TX_END: begin
          out_end_q  <= 1'b1;
          tx_state_q <= TX_IDLE;
        end
        default: tx_state_q <= TX_IDLE;
      endcase
    end
  end

  // Port down. A frame that meets the port down anywhere from its first byte to its last is
  // dropped whole, so the rest of it is dropped even after the port comes back up.
  wire        port_down = !cfg_tx_enable;
  reg         rx_mid_q;
  reg         rx_drop_q;
  wire        rx_take = tx_valid && tx_ready;
  wire        rx_cut = port_down && !rx_drop_q && (rx_mid_q || (rx_take && tx_first));
  wire        rx_cut_ready = port_down && rx_ready_q && !pop;
  wire        rx_keep = rx_take && !rx_drop_q && !rx_cut;

  // Extraction buffer
  reg  [63:0] rx_pack_q;
  wire [11:0] rx_byte_idx = tx_first ? 12'd0 : rx_count_q;
  wire        rx_room = (rx_byte_idx <= RX_BYTES_MAX);
  reg  [63:0] rx_pack_next;
  wire        rx_ram_wr = rx_keep && rx_room && ((rx_byte_idx[2:0] == 3'd7) || tx_last);
  wire [63:0] rx_ram_rd_data;

  always @(*) begin
    rx_pack_next = (rx_byte_idx[2:0] == 3'd0) ? 64'd0 : rx_pack_q;
    rx_pack_next[8*rx_byte_idx[2:0]+:8] = tx_data;
  end

  icn_ram_1r1w #(
      .DEPTH (BUF_ROWS),
      .WIDTH (64),
      .ADDR_W(ROW_W)
  ) u_rx_ram (
      .clk    (clk),
      .wr_en  (rx_ram_wr),
      .wr_addr(rx_byte_idx[10:3]),
      .wr_data(rx_pack_next),
      .rd_en  (rd_rx_data && rx_rd_live),
      .rd_addr(rx_rd_word_q[8:1]),
      .rd_data(rx_ram_rd_data)
  );

  reg irq_rx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ready_q   <= 1'b0;
      rx_count_q   <= 12'd0;
      rx_inport_q  <= 4'd0;
      rx_rd_word_q <= 9'd0;
      rx_pack_q    <= 64'd0;
      rx_mid_q     <= 1'b0;
      rx_drop_q    <= 1'b0;
      irq_rx_q     <= 1'b0;
      ev_down      <= 1'b0;
    end else begin
      irq_rx_q <= 1'b0;
      ev_down  <= rx_cut || rx_cut_ready;
      if (rx_take) rx_mid_q <= !tx_last;
      if (rx_take && tx_last) rx_drop_q <= 1'b0;
      else if (rx_cut) rx_drop_q <= 1'b1;

      if (rx_keep) begin
        if (rx_room) begin
          rx_pack_q  <= rx_pack_next;
          rx_count_q <= rx_byte_idx + 12'd1;
        end
        if (tx_first) rx_inport_q <= tx_inport;
        if (tx_last) begin
          rx_ready_q   <= 1'b1;
          rx_rd_word_q <= 9'd0;
          irq_rx_q     <= 1'b1;
        end
      end
      if (rd_rx_data && rx_rd_live) rx_rd_word_q <= rx_rd_word_q + 9'd1;
      if (pop || rx_cut_ready) begin
        rx_ready_q <= 1'b0;
        rx_count_q <= 12'd0;
      end
    end
  end

  // Response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q          <= 1'b0;
      acc_err_q      <= 1'b0;
      acc_ram_q      <= 1'b0;
      acc_ram_half_q <= 1'b0;
      acc_rdata_q    <= 32'd0;
    end else begin
      acc_q          <= cfg_req;
      acc_err_q      <= cfg_req && acc_err;
      acc_ram_q      <= rd_rx_data && rx_rd_live;
      acc_ram_half_q <= rx_rd_word_q[0];
      acc_rdata_q    <= acc_reg_rdata;
    end
  end

  reg        resp_ack_q;
  reg        resp_err_q;
  reg [31:0] resp_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_ack_q   <= 1'b0;
      resp_err_q   <= 1'b0;
      resp_rdata_q <= 32'd0;
    end else begin
      resp_ack_q <= acc_q;
      resp_err_q <= acc_err_q;
      if (acc_q) begin
        if (acc_err_q) resp_rdata_q <= 32'd0;
        else if (acc_ram_q)
          resp_rdata_q <= acc_ram_half_q ? rx_ram_rd_data[63:32] : rx_ram_rd_data[31:0];
        else resp_rdata_q <= acc_rdata_q;
      end
    end
  end

  assign cfg_ack       = resp_ack_q;
  assign cfg_err       = resp_err_q;
  assign cfg_rdata     = resp_rdata_q;

  assign rx_valid      = out_valid_q;
  assign rx_data       = out_data_q;
  assign rx_first      = out_first_q;
  assign rx_end        = out_end_q;
  assign rx_status     = tx_rx_enable_q ? ICN_RSN_OK : ICN_RSN_RX_DISABLED;
  assign rx_dir_mask   = tx_mask_q;
  assign rx_dir_class  = tx_class_q;
  assign rx_ts_req     = tx_ts_req_q;
  assign sts_rx_ready  = rx_ready_q;
  assign sts_port_down = port_down;
  assign irq_host_tx   = out_end_q;
  assign irq_host_rx   = irq_rx_q;
  assign tx_ready      = init_done && !rx_ready_q;

  // Frames to the host are never edited, so tx_fcs_gen stays low (checked by an assertion).
  /* verilator lint_off UNUSEDSIGNAL */
  wire       tx_fcs_gen_unused = tx_fcs_gen;
  wire [1:0] cfg_byte_unused = cfg_addr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
