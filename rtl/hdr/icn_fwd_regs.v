// FDB register region, command sequencer and aging timer. A command write starts one engine
// operation, or one per bucket for FLUSH, and busy holds until the last one returns. The
// aging timer counts microseconds of 400 core cycles and starts a pass over all buckets every
// AGE_TIME of them; a pass that comes due while one is running follows it.

module icn_fwd_regs #(
    parameter FDB_ENTRIES = 2048
) (
    input wire clk,
    input wire rst_n,
    input wire walk_done,

    // configuration region
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output reg         cfg_ack,
    output reg  [31:0] cfg_rdata,
    output reg         cfg_err,
    output reg         irq_fdb_done,

    // command operations to the engine
    output wire        cmd_valid,
    input  wire        cmd_ready,
    output wire [ 3:0] cmd_op,
    output wire [47:0] cmd_mac,
    output wire [11:0] cmd_vid,
    output wire [14:0] cmd_ports,
    output wire [10:0] cmd_index,
    output wire        cmd_last,
    input  wire        cmd_rvalid,
    input  wire        cmd_rlast,
    input  wire        cmd_found,
    input  wire        cmd_full,
    input  wire [79:0] cmd_entry,

    // aging steps to the engine
    output wire       age_valid,
    input  wire       age_ready,
    output wire [8:0] age_bucket
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_reg_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [8:0] CYCLES_PER_US = 9'd400;
  localparam integer BUCKETS = FDB_ENTRIES / 4;
  localparam [8:0] LAST_BUCKET = BUCKETS[8:0] - 9'd1;
  localparam [11:0] INDEX_LIMIT = FDB_ENTRIES[11:0];
  localparam [31:0] AGE_TIME_RESET = 32'h0000012C;

  // Entry fields
  localparam E_PORTS_LSB = 60;
  localparam E_AGE_LSB = 75;
  localparam E_STATIC_BIT = 77;
  localparam E_VALID_BIT = 78;

  // Registers
  reg [31:0] fdb_mac_lo_q;
  reg [15:0] fdb_mac_hi_q;
  reg [11:0] fdb_vid_q;
  reg [14:0] fdb_ports_q;
  reg fdb_valid_q;
  reg [1:0] fdb_age_q;
  reg fdb_static_q;
  reg [3:0] fdb_cmd_op_q;
  reg [10:0] fdb_cmd_index_q;
  reg fdb_busy_q;
  reg fdb_found_q;
  reg fdb_full_q;
  reg [31:0] fdb_age_time_q;

  // Command sequencer
  reg fdb_issue_q;
  reg [8:0] fdb_flush_bucket_q;

  wire fdb_wr = cfg_req && cfg_we;
  wire fdb_op_known = (cfg_wdata[3:0] >= ICN_FDB_OP_LOOKUP) && (cfg_wdata[3:0] <= ICN_FDB_OP_FLUSH);
  wire fdb_index_bad = {1'b0, cfg_wdata[26:16]} >= INDEX_LIMIT;
  wire fdb_cmd_ok = !fdb_busy_q && fdb_op_known && !fdb_index_bad;
  wire fdb_cmd_start = fdb_wr && (cfg_addr == ICN_REG_FDB_CMD) && fdb_cmd_ok;
  wire fdb_is_flush = fdb_cmd_op_q == ICN_FDB_OP_FLUSH;
  wire fdb_cmd_take = fdb_issue_q && cmd_ready;

  assign cmd_valid = fdb_issue_q;
  assign cmd_op    = fdb_cmd_op_q;
  assign cmd_mac   = {fdb_mac_hi_q, fdb_mac_lo_q};
  assign cmd_vid   = fdb_vid_q;
  assign cmd_ports = fdb_ports_q;
  assign cmd_index = fdb_is_flush ? {fdb_flush_bucket_q, 2'b00} : fdb_cmd_index_q;
  assign cmd_last  = !fdb_is_flush || (fdb_flush_bucket_q == LAST_BUCKET);

  // Result of the last operation
  wire fdb_load_entry = cmd_rvalid && ((fdb_cmd_op_q == ICN_FDB_OP_READ) ||
      ((fdb_cmd_op_q == ICN_FDB_OP_LOOKUP) && cmd_found));
  wire fdb_set_status = cmd_rvalid && (fdb_cmd_op_q != ICN_FDB_OP_FLUSH);

  // READ reports the valid bit of the entry it loads; the engine's found is a key match
  wire fdb_found = (fdb_cmd_op_q == ICN_FDB_OP_READ) ? cmd_entry[E_VALID_BIT] : cmd_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_mac_lo_q       <= 32'd0;
      fdb_mac_hi_q       <= 16'd0;
      fdb_vid_q          <= 12'd0;
      fdb_ports_q        <= 15'd0;
      fdb_valid_q        <= 1'b0;
      fdb_age_q          <= 2'd0;
      fdb_static_q       <= 1'b0;
      fdb_cmd_op_q       <= 4'd0;
      fdb_cmd_index_q    <= 11'd0;
      fdb_busy_q         <= 1'b0;
      fdb_found_q        <= 1'b0;
      fdb_full_q         <= 1'b0;
      fdb_age_time_q     <= AGE_TIME_RESET;
      fdb_issue_q        <= 1'b0;
      fdb_flush_bucket_q <= 9'd0;
      irq_fdb_done       <= 1'b0;
    end else begin
      irq_fdb_done <= 1'b0;

      // software writes
      if (fdb_wr) begin
        case (cfg_addr)
          ICN_REG_FDB_MAC_LO: fdb_mac_lo_q <= cfg_wdata;
          ICN_REG_FDB_MAC_HI: begin
            fdb_mac_hi_q <= cfg_wdata[15:0];
            fdb_vid_q    <= cfg_wdata[27:16];
          end
          ICN_REG_FDB_PORTS: begin
            fdb_ports_q  <= cfg_wdata[14:0];
            fdb_valid_q  <= cfg_wdata[28];
            fdb_age_q    <= cfg_wdata[30:29];
            fdb_static_q <= cfg_wdata[31];
          end
          ICN_REG_FDB_AGE_TIME: fdb_age_time_q <= cfg_wdata;
          default: ;
        endcase
      end

      // command start
      if (fdb_cmd_start) begin
        fdb_cmd_op_q       <= cfg_wdata[3:0];
        fdb_cmd_index_q    <= cfg_wdata[26:16];
        fdb_busy_q         <= 1'b1;
        fdb_found_q        <= 1'b0;
        fdb_full_q         <= 1'b0;
        fdb_issue_q        <= 1'b1;
        fdb_flush_bucket_q <= 9'd0;
      end

      // issue
      if (fdb_cmd_take) begin
        if (cmd_last) fdb_issue_q <= 1'b0;
        else fdb_flush_bucket_q <= fdb_flush_bucket_q + 9'd1;
      end

      // results
      if (fdb_set_status) begin
        fdb_found_q <= fdb_found;
        fdb_full_q  <= cmd_full;
      end
      if (fdb_load_entry) begin
        fdb_mac_lo_q <= cmd_entry[31:0];
        fdb_mac_hi_q <= cmd_entry[47:32];
        fdb_vid_q    <= cmd_entry[59:48];
        fdb_ports_q  <= cmd_entry[E_PORTS_LSB+:15];
        fdb_age_q    <= cmd_entry[E_AGE_LSB+:2];
        fdb_static_q <= cmd_entry[E_STATIC_BIT];
        fdb_valid_q  <= cmd_entry[E_VALID_BIT];
      end
      if (cmd_rvalid && cmd_rlast) begin
        fdb_busy_q   <= 1'b0;
        irq_fdb_done <= 1'b1;
      end
    end
  end

  // Register reads and errors
  reg [31:0] fdb_rd_data;
  reg        fdb_rd_err;

  always @(*) begin
    fdb_rd_data = 32'd0;
    fdb_rd_err  = 1'b0;
    case (cfg_addr)
      ICN_REG_FDB_MAC_LO: fdb_rd_data = fdb_mac_lo_q;
      ICN_REG_FDB_MAC_HI: fdb_rd_data = {4'd0, fdb_vid_q, fdb_mac_hi_q};
      ICN_REG_FDB_PORTS: fdb_rd_data = {fdb_static_q, fdb_age_q, fdb_valid_q, 13'd0, fdb_ports_q};
      ICN_REG_FDB_CMD: fdb_rd_data = {5'd0, fdb_cmd_index_q, 12'd0, fdb_cmd_op_q};
      ICN_REG_FDB_STATUS: begin
        fdb_rd_data = {29'd0, fdb_full_q, fdb_found_q, fdb_busy_q};
        fdb_rd_err  = cfg_we;
      end
      ICN_REG_FDB_AGE_TIME: fdb_rd_data = fdb_age_time_q;
      default: fdb_rd_err = 1'b1;
    endcase
    // a command written while busy, with an unknown code or with an index past the table is
    // refused
    if (cfg_we && (cfg_addr == ICN_REG_FDB_CMD) && !fdb_cmd_ok) fdb_rd_err = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ack   <= 1'b0;
      cfg_rdata <= 32'd0;
      cfg_err   <= 1'b0;
    end else begin
      cfg_ack   <= cfg_req;
      cfg_rdata <= (cfg_req && !cfg_we) ? fdb_rd_data : 32'd0;
      cfg_err   <= cfg_req && fdb_rd_err;
    end
  end

  // Aging timer
  reg  [ 8:0] age_prescale_q;
  reg  [31:0] age_left_q;
  reg         age_due_q;
  reg         age_active_q;
  reg  [ 8:0] age_bucket_q;

  wire        age_time_wr = fdb_wr && (cfg_addr == ICN_REG_FDB_AGE_TIME);
  wire        age_tick = (fdb_age_time_q != 32'd0) && (age_prescale_q == CYCLES_PER_US - 9'd1);
  wire        age_pass = age_tick && (age_left_q[31:1] == 31'd0);
  wire        age_take = age_active_q && age_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_prescale_q <= 9'd0;
      age_left_q     <= AGE_TIME_RESET;
      age_due_q      <= 1'b0;
      age_active_q   <= 1'b0;
      age_bucket_q   <= 9'd0;
    end else begin
      // microseconds left in the period
      if (age_time_wr) begin
        age_prescale_q <= 9'd0;
        age_left_q     <= cfg_wdata;
      end else if ((fdb_age_time_q != 32'd0) && walk_done) begin
        if (age_tick) begin
          age_prescale_q <= 9'd0;
          age_left_q     <= age_pass ? fdb_age_time_q : age_left_q - 32'd1;
        end else begin
          age_prescale_q <= age_prescale_q + 9'd1;
        end
      end

      // bucket walk
      if (age_take) begin
        age_bucket_q <= age_bucket_q + 9'd1;
        if (age_bucket_q == LAST_BUCKET) age_active_q <= 1'b0;
      end
      if (!age_active_q && age_due_q) begin
        age_active_q <= 1'b1;
        age_bucket_q <= 9'd0;
      end
      age_due_q <= (age_due_q && age_active_q) || (age_pass && !age_time_wr);
    end
  end

  assign age_valid  = age_active_q;
  assign age_bucket = age_bucket_q;

endmodule
