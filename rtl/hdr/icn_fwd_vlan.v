// VLAN table and its register region. Header reads own the RAM port whenever they come,
// because their answer is due exactly two cycles later; the init walk and software table
// accesses take the cycles in between, and a software access completes its APB transfer only
// once it has reached the table.

module icn_fwd_vlan (
    input  wire clk,
    input  wire rst_n,
    output wire init_done,

    // header read
    input  wire        vlan_rd_valid,
    input  wire [11:0] vlan_rd_vid,
    output reg         vlan_rd_rvalid,
    output reg  [14:0] vlan_rd_members,
    output reg  [14:0] vlan_rd_untagged,
    output reg         vlan_rd_learn,

    // configuration region
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output reg         cfg_ack,
    output reg  [31:0] cfg_rdata,
    output reg         cfg_err
);

  // shared definitions, of which each module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "icn_reg_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam VIDS = 4096;
  localparam VID_W = 12;
  localparam ENTRY_W = 31;
  localparam [11:0] DEFAULT_VID = 12'd1;
  localparam [ENTRY_W-1:0] DEFAULT_ENTRY = {1'b1, 15'h3FFF, 15'h3FFF};
  localparam [1:0] SW_IDLE = 2'd0;
  localparam [1:0] SW_READ = 2'd1;
  localparam [1:0] SW_WRITE = 2'd2;

  // Registers
  reg [VID_W-1:0] vlan_vid_q;
  reg [14:0] vlan_members_q;
  reg [14:0] vlan_untagged_q;
  reg vlan_learn_q;

  // Init walk
  reg [VID_W-1:0] vlan_init_vid_q;
  reg vlan_init_done_q;

  // Table access in flight
  reg [1:0] vlan_sw_pend_q;
  reg vlan_hdr_rd_q;
  reg vlan_sw_rd_q;
  reg vlan_sw_wr_q;

  wire vlan_init_go = !vlan_init_done_q && !vlan_rd_valid;
  wire vlan_sw_go = vlan_init_done_q && !vlan_rd_valid && (vlan_sw_pend_q != SW_IDLE);

  wire vlan_ram_en = vlan_rd_valid || vlan_init_go || vlan_sw_go;
  wire               vlan_ram_we = !vlan_rd_valid && (vlan_init_go || (vlan_sw_go &&
      (vlan_sw_pend_q == SW_WRITE)));
  wire [  VID_W-1:0] vlan_ram_addr = vlan_rd_valid ? vlan_rd_vid : vlan_init_go ? vlan_init_vid_q :
      vlan_vid_q;
  wire [ENTRY_W-1:0] vlan_ram_wdata = vlan_init_go ?
      ((vlan_init_vid_q == DEFAULT_VID) ? DEFAULT_ENTRY : {ENTRY_W{1'b0}}) :
      {vlan_learn_q, vlan_untagged_q, vlan_members_q};
  wire [ENTRY_W-1:0] vlan_ram_rdata;

  icn_ram_sp #(
      .DEPTH (VIDS),
      .WIDTH (ENTRY_W),
      .ADDR_W(VID_W)
  ) u_vlan_ram (
      .clk  (clk),
      .en   (vlan_ram_en),
      .we   (vlan_ram_we),
      .addr (vlan_ram_addr),
      .wdata(vlan_ram_wdata),
      .rdata(vlan_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_init_vid_q  <= {VID_W{1'b0}};
      vlan_init_done_q <= 1'b0;
    end else if (vlan_init_go) begin
      vlan_init_vid_q <= vlan_init_vid_q + 1'b1;
      if (vlan_init_vid_q == VIDS[VID_W-1:0] - 1'b1) vlan_init_done_q <= 1'b1;
    end
  end

  assign init_done = vlan_init_done_q;

  // Header answer two cycles after the read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_hdr_rd_q    <= 1'b0;
      vlan_rd_rvalid   <= 1'b0;
      vlan_rd_members  <= 15'd0;
      vlan_rd_untagged <= 15'd0;
      vlan_rd_learn    <= 1'b0;
    end else begin
      vlan_hdr_rd_q  <= vlan_rd_valid;
      vlan_rd_rvalid <= vlan_hdr_rd_q;
      if (vlan_hdr_rd_q) begin
        vlan_rd_members  <= vlan_ram_rdata[14:0];
        vlan_rd_untagged <= vlan_ram_rdata[29:15];
        vlan_rd_learn    <= vlan_ram_rdata[30];
      end
    end
  end

  // Register region
  wire vlan_wr = cfg_req && cfg_we;
  wire vlan_cmd_wr = vlan_wr && (cfg_addr == ICN_REG_VLAN_CMD);
  wire vlan_cmd_ok = (cfg_wdata == 32'd1) || (cfg_wdata == 32'd2);
  wire vlan_mapped = (cfg_addr == ICN_REG_VLAN_VID) || (cfg_addr == ICN_REG_VLAN_MEMBERS) ||
      (cfg_addr == ICN_REG_VLAN_UNTAGGED) || (cfg_addr == ICN_REG_VLAN_CMD);

  reg [31:0] vlan_rd_data;
  always @(*) begin
    case (cfg_addr)
      ICN_REG_VLAN_VID:      vlan_rd_data = {20'd0, vlan_vid_q};
      ICN_REG_VLAN_MEMBERS:  vlan_rd_data = {vlan_learn_q, 16'd0, vlan_members_q};
      ICN_REG_VLAN_UNTAGGED: vlan_rd_data = {17'd0, vlan_untagged_q};
      default:               vlan_rd_data = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_vid_q      <= {VID_W{1'b0}};
      vlan_members_q  <= 15'd0;
      vlan_untagged_q <= 15'd0;
      vlan_learn_q    <= 1'b0;
      vlan_sw_pend_q  <= SW_IDLE;
      vlan_sw_rd_q    <= 1'b0;
      vlan_sw_wr_q    <= 1'b0;
      cfg_ack         <= 1'b0;
      cfg_rdata       <= 32'd0;
      cfg_err         <= 1'b0;
    end else begin
      cfg_ack      <= 1'b0;
      cfg_rdata    <= 32'd0;
      cfg_err      <= 1'b0;
      vlan_sw_rd_q <= vlan_sw_go && (vlan_sw_pend_q == SW_READ);
      vlan_sw_wr_q <= vlan_sw_go && (vlan_sw_pend_q == SW_WRITE);
      if (vlan_sw_go) vlan_sw_pend_q <= SW_IDLE;

      // plain register accesses answer at once
      if (cfg_req && !(vlan_cmd_wr && vlan_cmd_ok)) begin
        cfg_ack   <= 1'b1;
        cfg_rdata <= cfg_we ? 32'd0 : vlan_rd_data;
        cfg_err   <= !vlan_mapped || vlan_cmd_wr;
      end
      if (vlan_wr) begin
        case (cfg_addr)
          ICN_REG_VLAN_VID: vlan_vid_q <= cfg_wdata[VID_W-1:0];
          ICN_REG_VLAN_MEMBERS: begin
            vlan_members_q <= cfg_wdata[14:0];
            vlan_learn_q   <= cfg_wdata[31];
          end
          ICN_REG_VLAN_UNTAGGED: vlan_untagged_q <= cfg_wdata[14:0];
          default: ;
        endcase
      end

      // table commands answer once the table has been reached
      if (vlan_cmd_wr && vlan_cmd_ok) vlan_sw_pend_q <= cfg_wdata[1:0];
      if (vlan_sw_wr_q) cfg_ack <= 1'b1;
      if (vlan_sw_rd_q) begin
        cfg_ack         <= 1'b1;
        vlan_members_q  <= vlan_ram_rdata[14:0];
        vlan_untagged_q <= vlan_ram_rdata[29:15];
        vlan_learn_q    <= vlan_ram_rdata[30];
      end
    end
  end

endmodule
