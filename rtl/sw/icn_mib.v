// Counter RAM and increment engine.
// Events are taken in round robin into a short queue, and the engine performs one read-modify-write
// per cycle. The counters sit in four RAM banks selected by the low two bits of the counter number,
// two counters to a 64-bit row, so the three words of a frame counter and its octet pair land in
// three different banks and are updated together in one pass. Rows still on their way to the RAM
// are forwarded to younger events, and software reads borrow the read ports for one cycle. A
// source marked in COUNT_SRC sends merged events, whose octet field is the amount to add to any
// counter other than the frame counters.

module icn_mib #(
    parameter               NUM_SRC   = 18,
    parameter [NUM_SRC-1:0] COUNT_SRC = {NUM_SRC{1'b0}}
) (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // counter events
    input wire [NUM_SRC-1:0] ev_valid,
    output wire [NUM_SRC-1:0] ev_ready,
    input wire [4*NUM_SRC-1:0] ev_port,
    input wire [6*NUM_SRC-1:0] ev_counter,
    input wire [16*NUM_SRC-1:0] ev_octets,

    // configuration region
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err
);

  // The shared include files define more than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_params.vh"
  `include "icn_mib_map.vh"
  `include "icn_drop_reasons.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SRC_W = (NUM_SRC > 1) ? $clog2(NUM_SRC) : 1;
  localparam PW = ICN_PORT_W;
  localparam CW = ICN_MIB_CNT_W;
  localparam OW = ICN_MIB_OCT_W;
  localparam EV_W = 1 + PW + CW + OW;
  localparam BANKS = 4;
  localparam ROW_W = PW + CW - 3;
  localparam RW = 64;
  localparam ROWS = 1 << ROW_W;
  localparam [ROW_W-1:0] ROW_LAST = {ROW_W{1'b1}};
  localparam [PW-1:0] PORT_LAST = ICN_NUM_PORTS - 1;
  localparam [CW-1:0] DROP_END = ICN_MIB_DROP_BASE + ICN_RSN_COUNT;

  // Update kinds per bank
  localparam [1:0] KIND_ONE = 2'd0;
  localparam [1:0] KIND_OCTETS = 2'd1;
  localparam [1:0] KIND_CARRY = 2'd2;

  // Init walk
  reg             init_active_q;
  reg [ROW_W-1:0] init_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= {ROW_W{1'b0}};
    end else if (init_active_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == ROW_LAST) init_active_q <= 1'b0;
    end
  end

  assign init_done = !init_active_q;

  // Source arbitration into the event queue
  wire [NUM_SRC-1:0] arb_grant;
  wire [  SRC_W-1:0] arb_grant_idx;
  wire               arb_grant_valid;
  wire               queue_wr_ready;
  wire               queue_push_ok = queue_wr_ready && init_done;

  icn_arb_rr #(
      .N    (NUM_SRC),
      .IDX_W(SRC_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ev_valid),
      .advance    (queue_push_ok),
      .grant      (arb_grant),
      .grant_idx  (arb_grant_idx),
      .grant_valid(arb_grant_valid)
  );

  assign ev_ready = arb_grant & {NUM_SRC{queue_push_ok}};

  wire [EV_W-1:0] queue_wr_data = {
    COUNT_SRC[arb_grant_idx],
    ev_port[PW*arb_grant_idx+:PW],
    ev_counter[CW*arb_grant_idx+:CW],
    ev_octets[OW*arb_grant_idx+:OW]
  };
  wire queue_rd_valid;
  wire queue_rd_ready;
  wire [EV_W-1:0] queue_rd_data;
  wire [2:0] queue_count;

  icn_sync_fifo #(
      .WIDTH(EV_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(arb_grant_valid && init_done),
      .wr_ready(queue_wr_ready),
      .wr_data (queue_wr_data),
      .rd_valid(queue_rd_valid),
      .rd_ready(queue_rd_ready),
      .rd_data (queue_rd_data),
      .count   (queue_count)
  );

  // Software read request
  reg           cfg_pend_q;
  reg           cfg_pend_err_q;
  reg  [PW-1:0] cfg_port_q;
  reg  [CW-1:0] cfg_word_q;
  wire          cfg_issue = cfg_pend_q && !cfg_pend_err_q && init_done;
  wire          cfg_fail = cfg_pend_q && cfg_pend_err_q;

  // Words other than the named counters and the drop reasons are unmapped.
  wire [CW-1:0] cfg_addr_word = cfg_addr[7:2];
  wire          cfg_addr_named = (cfg_addr_word <= ICN_MIB_TX_OVERRUN);
  wire          cfg_addr_drop = (cfg_addr_word >= ICN_MIB_DROP_BASE) && (cfg_addr_word < DROP_END);
  wire          cfg_addr_mapped = cfg_addr_named || cfg_addr_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pend_q     <= 1'b0;
      cfg_pend_err_q <= 1'b0;
      cfg_port_q     <= {PW{1'b0}};
      cfg_word_q     <= {CW{1'b0}};
    end else if (cfg_req) begin
      cfg_pend_q     <= 1'b1;
      cfg_pend_err_q <= cfg_we || (cfg_addr[11:8] > PORT_LAST) || !cfg_addr_mapped;
      cfg_port_q     <= cfg_addr[11:8];
      cfg_word_q     <= cfg_addr_word;
    end else if (cfg_issue || cfg_fail) begin
      cfg_pend_q <= 1'b0;
    end
  end

  // Stage 0: event decode and RAM read
  wire [PW-1:0] s0_port = queue_rd_data[OW+CW+:PW];
  wire [CW-1:0] s0_counter = queue_rd_data[OW+:CW];
  wire [OW-1:0] s0_octets = queue_rd_data[0+:OW];
  wire          s0_merged = queue_rd_data[OW+CW+PW];
  wire          s0_group = (s0_counter == ICN_MIB_RX_FRAMES) || (s0_counter == ICN_MIB_TX_FRAMES);
  wire          s0_valid = queue_rd_valid && init_done && !cfg_issue;
  wire [CW-1:0] s0_word_lo = s0_counter + 1'b1;
  wire [CW-1:0] s0_word_hi = s0_counter + 6'd2;

  assign queue_rd_ready = init_done && !cfg_issue;

  reg  [   BANKS-1:0] s0_active;
  reg  [BANKS*2-1:0] s0_kind;
  reg  [BANKS*ROW_W-1:0] s0_row;
  reg  [   BANKS-1:0] s0_lane;

  integer dec_bank;
  integer rd_bank;
  integer add_bank;
  integer fwd_bank;
  always @(*) begin
    for (dec_bank = 0; dec_bank < BANKS; dec_bank = dec_bank + 1) begin
      s0_active[dec_bank]           = 1'b0;
      s0_kind[2*dec_bank+:2]        = KIND_ONE;
      s0_row[ROW_W*dec_bank+:ROW_W] = {s0_port, s0_counter[CW-1:3]};
      s0_lane[dec_bank]             = s0_counter[2];
      if (s0_counter[1:0] == dec_bank[1:0]) begin
        s0_active[dec_bank] = s0_valid;
        if (s0_merged && !s0_group) s0_kind[2*dec_bank+:2] = KIND_OCTETS;
      end
      if (s0_group && (s0_word_lo[1:0] == dec_bank[1:0])) begin
        s0_active[dec_bank]           = s0_valid;
        s0_kind[2*dec_bank+:2]        = KIND_OCTETS;
        s0_row[ROW_W*dec_bank+:ROW_W] = {s0_port, s0_word_lo[CW-1:3]};
        s0_lane[dec_bank]             = s0_word_lo[2];
      end
      if (s0_group && (s0_word_hi[1:0] == dec_bank[1:0])) begin
        s0_active[dec_bank]           = s0_valid;
        s0_kind[2*dec_bank+:2]        = KIND_CARRY;
        s0_row[ROW_W*dec_bank+:ROW_W] = {s0_port, s0_word_hi[CW-1:3]};
        s0_lane[dec_bank]             = s0_word_hi[2];
      end
    end
  end

  // Software read address: the word itself, plus the high word when a low octet word is read
  wire                   cfg_lo_rx = (cfg_word_q == ICN_MIB_RX_OCTETS_LO);
  wire                   cfg_lo_tx = (cfg_word_q == ICN_MIB_TX_OCTETS_LO);
  wire [         CW-1:0] cfg_word_hi = cfg_word_q + 1'b1;
  wire [      ROW_W-1:0] cfg_row = {cfg_port_q, cfg_word_q[CW-1:3]};
  wire [      ROW_W-1:0] cfg_row_hi = {cfg_port_q, cfg_word_hi[CW-1:3]};

  // Pipeline registers
  reg  [      BANKS-1:0] s1_active_q;
  reg  [    BANKS*2-1:0] s1_kind_q;
  reg  [BANKS*ROW_W-1:0] s1_row_q;
  reg  [      BANKS-1:0] s1_lane_q;
  reg  [      BANKS-1:0] s1_fwd2_q;
  reg  [      BANKS-1:0] s1_fwd3_q;
  reg  [         OW-1:0] s1_octets_q;
  reg  [            1:0] s1_lo_bank_q;
  reg  [      BANKS-1:0] s2_active_q;
  reg  [BANKS*ROW_W-1:0] s2_row_q;
  reg  [   BANKS*RW-1:0] s2_value_q;
  reg  [   BANKS*RW-1:0] s3_value_q;

  wire [   BANKS*RW-1:0] ram_rd_data;
  reg  [      BANKS-1:0] ram_rd_en;
  reg  [BANKS*ROW_W-1:0] ram_rd_addr;

  always @(*) begin
    for (rd_bank = 0; rd_bank < BANKS; rd_bank = rd_bank + 1) begin
      ram_rd_en[rd_bank] = s0_active[rd_bank];
      ram_rd_addr[ROW_W*rd_bank+:ROW_W] = s0_row[ROW_W*rd_bank+:ROW_W];
      if (cfg_issue && (cfg_word_q[1:0] == rd_bank[1:0])) begin
        ram_rd_en[rd_bank] = 1'b1;
        ram_rd_addr[ROW_W*rd_bank+:ROW_W] = cfg_row;
      end
      if (cfg_issue && (cfg_lo_rx || cfg_lo_tx) && (cfg_word_hi[1:0] == rd_bank[1:0])) begin
        ram_rd_en[rd_bank] = 1'b1;
        ram_rd_addr[ROW_W*rd_bank+:ROW_W] = cfg_row_hi;
      end
    end
  end

  // Stage 1: forward, add
  // Stage 2 writes this cycle and stage 3 wrote at the edge where our read was sampled, so both
  // can hold a newer value than the RAM returned. Stage 2 is the younger and wins.
  reg [BANKS*RW-1:0] s1_row_data;
  reg [BANKS*32-1:0] s1_operand;
  reg [BANKS*32-1:0] s1_sum;
  reg [BANKS-1:0] s1_carry;
  reg [BANKS*32-1:0] s1_result;
  reg [BANKS*RW-1:0] s1_value;

  always @(*) begin
    for (add_bank = 0; add_bank < BANKS; add_bank = add_bank + 1) begin
      if (s1_fwd2_q[add_bank]) s1_row_data[RW*add_bank+:RW] = s2_value_q[RW*add_bank+:RW];
      else if (s1_fwd3_q[add_bank]) s1_row_data[RW*add_bank+:RW] = s3_value_q[RW*add_bank+:RW];
      else s1_row_data[RW*add_bank+:RW] = ram_rd_data[RW*add_bank+:RW];
      s1_operand[32*add_bank+:32] = s1_lane_q[add_bank] ? s1_row_data[RW*add_bank+32+:32] : s1_row_data[RW*add_bank+:32];
      {s1_carry[add_bank], s1_sum[32*add_bank+:32]} = {1'b0, s1_operand[32*add_bank+:32]} +
          ((s1_kind_q[2*add_bank+:2] == KIND_OCTETS) ? {17'd0, s1_octets_q} : 33'd1);
    end
    for (add_bank = 0; add_bank < BANKS; add_bank = add_bank + 1) begin
      if (s1_kind_q[2*add_bank+:2] == KIND_CARRY)
        s1_result[32*add_bank+:32] = s1_carry[s1_lo_bank_q] ? s1_sum[32*add_bank+:32] : s1_operand[32*add_bank+:32];
      else s1_result[32*add_bank+:32] = s1_sum[32*add_bank+:32];
      s1_value[RW*add_bank+:RW] = s1_lane_q[add_bank] ? {s1_result[32*add_bank+:32], s1_row_data[RW*add_bank+:32]}
                                        : {s1_row_data[RW*add_bank+32+:32], s1_result[32*add_bank+:32]};
    end
  end

  // Rows that will be in stages 2 and 3 when this event reaches stage 1
  reg [BANKS-1:0] s0_fwd2;
  reg [BANKS-1:0] s0_fwd3;

  always @(*) begin
    for (fwd_bank = 0; fwd_bank < BANKS; fwd_bank = fwd_bank + 1) begin
      s0_fwd2[fwd_bank] = s1_active_q[fwd_bank] &&
          (s1_row_q[ROW_W*fwd_bank+:ROW_W] == s0_row[ROW_W*fwd_bank+:ROW_W]);
      s0_fwd3[fwd_bank] = s2_active_q[fwd_bank] &&
          (s2_row_q[ROW_W*fwd_bank+:ROW_W] == s0_row[ROW_W*fwd_bank+:ROW_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_active_q  <= {BANKS{1'b0}};
      s1_kind_q    <= {(BANKS * 2) {1'b0}};
      s1_row_q     <= {(BANKS * ROW_W) {1'b0}};
      s1_lane_q    <= {BANKS{1'b0}};
      s1_fwd2_q    <= {BANKS{1'b0}};
      s1_fwd3_q    <= {BANKS{1'b0}};
      s1_octets_q  <= {OW{1'b0}};
      s1_lo_bank_q <= 2'd0;
      s2_active_q  <= {BANKS{1'b0}};
      s2_row_q     <= {(BANKS * ROW_W) {1'b0}};
      s2_value_q   <= {(BANKS * RW) {1'b0}};
      s3_value_q   <= {(BANKS * RW) {1'b0}};
    end else begin
      s1_active_q  <= s0_active;
      s1_kind_q    <= s0_kind;
      s1_row_q     <= s0_row;
      s1_lane_q    <= s0_lane;
      s1_octets_q  <= s0_octets;
      s1_lo_bank_q <= s0_word_lo[1:0];
      s1_fwd2_q    <= s0_fwd2;
      s1_fwd3_q    <= s0_fwd3;
      s2_active_q  <= s1_active_q;
      s2_row_q     <= s1_row_q;
      s2_value_q   <= s1_value;
      s3_value_q   <= s2_value_q;
    end
  end

  // Stage 2: write back, or clear during the init walk
  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      icn_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (RW),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (init_active_q || s2_active_q[gb]),
          .wr_addr(init_active_q ? init_row_q : s2_row_q[ROW_W*gb+:ROW_W]),
          .wr_data(init_active_q ? {RW{1'b0}} : s2_value_q[RW*gb+:RW]),
          .rd_en  (ram_rd_en[gb]),
          .rd_addr(ram_rd_addr[ROW_W*gb+:ROW_W]),
          .rd_data(ram_rd_data[RW*gb+:RW])
      );
    end
  endgenerate

  // Software read return and the octet high-word latches
  reg           cfg_s1_q;
  reg  [   1:0] cfg_s1_bank_q;
  reg           cfg_s1_latch_rx_q;
  reg           cfg_s1_latch_tx_q;
  reg           cfg_s1_use_rx_q;
  reg           cfg_s1_use_tx_q;
  reg  [   1:0] cfg_s1_hi_bank_q;
  reg           cfg_s1_lane_q;
  reg           cfg_s1_hi_lane_q;
  reg           latch_rx_valid_q;
  reg  [PW-1:0] latch_rx_port_q;
  reg  [  31:0] latch_rx_value_q;
  reg           latch_tx_valid_q;
  reg  [PW-1:0] latch_tx_port_q;
  reg  [  31:0] latch_tx_value_q;
  reg           cfg_ack_q;
  reg           cfg_err_q;
  reg  [  31:0] cfg_rdata_q;

  wire          cfg_hi_rx = (cfg_word_q == ICN_MIB_RX_OCTETS_HI);
  wire          cfg_hi_tx = (cfg_word_q == ICN_MIB_TX_OCTETS_HI);
  wire          cfg_use_rx = cfg_hi_rx && latch_rx_valid_q && (latch_rx_port_q == cfg_port_q);
  wire          cfg_use_tx = cfg_hi_tx && latch_tx_valid_q && (latch_tx_port_q == cfg_port_q);
  wire [RW-1:0] cfg_s1_row = ram_rd_data[RW*cfg_s1_bank_q+:RW];
  wire [RW-1:0] cfg_s1_hi_row = ram_rd_data[RW*cfg_s1_hi_bank_q+:RW];
  wire [  31:0] cfg_s1_word = cfg_s1_lane_q ? cfg_s1_row[63:32] : cfg_s1_row[31:0];
  wire [  31:0] cfg_s1_hi_word = cfg_s1_hi_lane_q ? cfg_s1_hi_row[63:32] : cfg_s1_hi_row[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_s1_q          <= 1'b0;
      cfg_s1_bank_q     <= 2'd0;
      cfg_s1_latch_rx_q <= 1'b0;
      cfg_s1_latch_tx_q <= 1'b0;
      cfg_s1_use_rx_q   <= 1'b0;
      cfg_s1_use_tx_q   <= 1'b0;
      cfg_s1_hi_bank_q  <= 2'd0;
      cfg_s1_lane_q     <= 1'b0;
      cfg_s1_hi_lane_q  <= 1'b0;
      latch_rx_valid_q  <= 1'b0;
      latch_rx_port_q   <= {PW{1'b0}};
      latch_rx_value_q  <= 32'd0;
      latch_tx_valid_q  <= 1'b0;
      latch_tx_port_q   <= {PW{1'b0}};
      latch_tx_value_q  <= 32'd0;
      cfg_ack_q         <= 1'b0;
      cfg_err_q         <= 1'b0;
      cfg_rdata_q       <= 32'd0;
    end else begin
      cfg_s1_q          <= cfg_issue;
      cfg_s1_bank_q     <= cfg_word_q[1:0];
      cfg_s1_hi_bank_q  <= cfg_word_hi[1:0];
      cfg_s1_lane_q     <= cfg_word_q[2];
      cfg_s1_hi_lane_q  <= cfg_word_hi[2];
      cfg_s1_latch_rx_q <= cfg_issue && cfg_lo_rx;
      cfg_s1_latch_tx_q <= cfg_issue && cfg_lo_tx;
      cfg_s1_use_rx_q   <= cfg_use_rx;
      cfg_s1_use_tx_q   <= cfg_use_tx;

      // a high-word read of the same port consumes its latch
      if (cfg_issue && cfg_use_rx) latch_rx_valid_q <= 1'b0;
      if (cfg_issue && cfg_use_tx) latch_tx_valid_q <= 1'b0;
      if (cfg_issue && cfg_lo_rx) latch_rx_port_q <= cfg_port_q;
      if (cfg_issue && cfg_lo_tx) latch_tx_port_q <= cfg_port_q;
      if (cfg_s1_latch_rx_q) begin
        latch_rx_valid_q <= 1'b1;
        latch_rx_value_q <= cfg_s1_hi_word;
      end
      if (cfg_s1_latch_tx_q) begin
        latch_tx_valid_q <= 1'b1;
        latch_tx_value_q <= cfg_s1_hi_word;
      end

      cfg_ack_q <= cfg_s1_q || cfg_fail;
      cfg_err_q <= cfg_fail;
      if (cfg_fail) cfg_rdata_q <= 32'd0;
      else if (cfg_s1_use_rx_q) cfg_rdata_q <= latch_rx_value_q;
      else if (cfg_s1_use_tx_q) cfg_rdata_q <= latch_tx_value_q;
      else if (cfg_s1_q) cfg_rdata_q <= cfg_s1_word;
    end
  end

  assign cfg_ack   = cfg_ack_q;
  assign cfg_err   = cfg_err_q;
  assign cfg_rdata = cfg_rdata_q;

  // Counters are read only, and the byte address bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] cfg_wdata_unused = cfg_wdata;
  wire [ 1:0] cfg_byte_unused = cfg_addr[1:0];
  wire [ 2:0] queue_count_unused = queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
