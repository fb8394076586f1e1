// Region 8 of the configuration bus: the port blocks of the scheduled-traffic units.
// Address bits 11:8 pick the port, whose scheduler gets the request a cycle later on its own
// request line, and its answer is passed back a cycle after it comes. The same block gathers
// the schedulers' gate interrupts and the line ports' overrun counts, which leave on one counter
// event port in round robin.

module icn_sched_regs #(
    parameter [14:0] PORT_PRESENT = 15'h7FFF
) (
    input wire clk,
    input wire rst_n,

    // icn_regs region 8: cfg_req[8], cfg_ack[8], cfg_rdata[8*32+:32], cfg_err[8]
    input  wire        cfg_req,
    input  wire        cfg_we,
    input  wire [11:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    output wire        cfg_ack,
    output wire [31:0] cfg_rdata,
    output wire        cfg_err,

    // port blocks: bit p to the scheduler of port p
    output wire [     14:0] sch_cfg_req,
    output wire             sch_cfg_we,
    output wire [      7:0] sch_cfg_addr,
    output wire [     31:0] sch_cfg_wdata,
    input  wire [     14:0] sch_cfg_ack,
    input  wire [15*32-1:0] sch_cfg_rdata,
    input  wire [     14:0] sch_cfg_err,

    // scheduler events, one-cycle pulses
    input wire [14:0] sch_gate_change,
    input wire [14:0] sch_gate_error,
    input wire [14:0] sch_overrun,

    // icn_regs interrupt status events, GATE_CHANGE (bit 8) and GATE_ERROR (bit 9)
    output wire irq_gate_change,
    output wire irq_gate_error,

    // one counter event source of icn_mib (TX_OVERRUN)
    output wire        mib_valid,
    input  wire        mib_ready,
    output wire [ 3:0] mib_port,
    output wire [ 5:0] mib_counter,
    output wire [15:0] mib_octets
);

  `include "icn_params.vh"
  `include "icn_mib_map.vh"

  localparam NP = ICN_NUM_PORTS;
  localparam [3:0] PORT_UNMAPPED = 4'd15;
  localparam [NP-1:0] HOST_BIT = 15'd1 << ICN_HOST_PORT;
  localparam [NP-1:0] OVERRUN_PORTS = PORT_PRESENT & ~HOST_BIT;

  // Access states
  localparam [1:0] ACC_IDLE = 2'd0;
  localparam [1:0] ACC_WAIT = 2'd1;

  reg  [     1:0] acc_state_q;
  reg  [    NP-1:0] acc_req_q;
  reg             acc_we_q;
  reg  [     7:0] acc_addr_q;
  reg  [    31:0] acc_wdata_q;
  reg  [     3:0] acc_port_q;
  reg             acc_ack_q;
  reg             acc_err_q;
  reg  [    31:0] acc_rdata_q;

  wire [     3:0] dec_port = cfg_addr[11:8];
  wire            dec_unmapped = (dec_port == PORT_UNMAPPED);
  wire            dec_present = !dec_unmapped && PORT_PRESENT[dec_port];
  wire            sel_ack = sch_cfg_ack[acc_port_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state_q <= ACC_IDLE;
      acc_req_q   <= {NP{1'b0}};
      acc_we_q    <= 1'b0;
      acc_addr_q  <= 8'd0;
      acc_wdata_q <= 32'd0;
      acc_port_q  <= 4'd0;
      acc_ack_q   <= 1'b0;
      acc_err_q   <= 1'b0;
      acc_rdata_q <= 32'd0;
    end else begin
      acc_req_q <= {NP{1'b0}};
      acc_ack_q <= 1'b0;
      acc_err_q <= 1'b0;
      case (acc_state_q)
        ACC_IDLE: begin
          if (cfg_req) begin
            if (dec_present) begin
              acc_req_q[dec_port] <= 1'b1;
              acc_we_q            <= cfg_we;
              acc_addr_q          <= cfg_addr[7:0];
              acc_wdata_q         <= cfg_wdata;
              acc_port_q          <= dec_port;
              acc_state_q         <= ACC_WAIT;
            end else begin
              // a port that is not present reads as 0 and ignores writes
              acc_ack_q   <= 1'b1;
              acc_err_q   <= dec_unmapped;
              acc_rdata_q <= 32'd0;
            end
          end
        end
        default: begin
          if (sel_ack) begin
            acc_ack_q   <= 1'b1;
            acc_err_q   <= sch_cfg_err[acc_port_q];
            acc_rdata_q <= sch_cfg_rdata[32*acc_port_q+:32];
            acc_state_q <= ACC_IDLE;
          end
        end
      endcase
    end
  end

  assign cfg_ack       = acc_ack_q;
  assign cfg_err       = acc_err_q;
  assign cfg_rdata     = acc_rdata_q;
  assign sch_cfg_req   = acc_req_q;
  assign sch_cfg_we    = acc_we_q;
  assign sch_cfg_addr  = acc_addr_q;
  assign sch_cfg_wdata = acc_wdata_q;

  // Interrupt events
  reg irq_change_q;
  reg irq_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_change_q <= 1'b0;
      irq_error_q  <= 1'b0;
    end else begin
      irq_change_q <= |(sch_gate_change & PORT_PRESENT);
      irq_error_q  <= |(sch_gate_error & PORT_PRESENT);
    end
  end

  assign irq_gate_change = irq_change_q;
  assign irq_gate_error  = irq_error_q;

  // Overrun counts
  // Each line port keeps up to three overruns waiting for the counter port. A gate closes at
  // most once every 16 cycles, so a port never has more waiting than that. The host port counts
  // none.
  reg  [   1:0] ovr_wait_q  [0:NP-1];
  reg  [NP-1:0] ovr_want;
  reg           ovr_valid_q;
  reg  [   3:0] ovr_port_q;
  wire [NP-1:0] ovr_grant;
  wire [   3:0] ovr_grant_idx;
  wire          ovr_grant_valid;
  wire          ovr_load = (!ovr_valid_q || mib_ready) && ovr_grant_valid;
  integer p1;
  integer p2;

  always @(*) begin
    for (p1 = 0; p1 < NP; p1 = p1 + 1) ovr_want[p1] = (ovr_wait_q[p1] != 2'd0);
  end

  icn_arb_rr #(
      .N    (NP),
      .IDX_W(4)
  ) u_ovr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ovr_want),
      .advance    (ovr_load),
      .grant      (ovr_grant),
      .grant_idx  (ovr_grant_idx),
      .grant_valid(ovr_grant_valid)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p2 = 0; p2 < NP; p2 = p2 + 1) ovr_wait_q[p2] <= 2'd0;
      ovr_valid_q <= 1'b0;
      ovr_port_q  <= 4'd0;
    end else begin
      for (p2 = 0; p2 < NP; p2 = p2 + 1) begin
        case ({sch_overrun[p2] && OVERRUN_PORTS[p2], ovr_load && ovr_grant[p2]})
          2'b10: if (ovr_wait_q[p2] != 2'd3) ovr_wait_q[p2] <= ovr_wait_q[p2] + 2'd1;
          2'b01: ovr_wait_q[p2] <= ovr_wait_q[p2] - 2'd1;
          default: ;
        endcase
      end
      if (ovr_load) begin
        ovr_valid_q <= 1'b1;
        ovr_port_q  <= ovr_grant_idx;
      end else if (mib_ready) begin
        ovr_valid_q <= 1'b0;
      end
    end
  end

  assign mib_valid   = ovr_valid_q;
  assign mib_port    = ovr_port_q;
  assign mib_counter = ICN_MIB_TX_OVERRUN;
  assign mib_octets  = 16'd0;

endmodule
