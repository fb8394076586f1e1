// APB protocol and configuration bus checker for icn_regs

module icn_regs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic [15:0] cfg_req,
    input logic        cfg_we,
    input logic [11:0] cfg_addr,
    input logic [31:0] cfg_wdata,
    input logic [15:0] cfg_ack,
    input logic [ 9:0] irq_set,
    input logic [ 9:0] irq_clear,
    input logic [ 9:0] irq_status_q
);

  // Outstanding forwarded request
  logic [15:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= '0;
    else if (|cfg_req) pending_q <= cfg_req;
    else if (|(cfg_ack & pending_q)) pending_q <= '0;
  end

  // Master side
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable &&
      $stable(
      apb_pwrite
  ) && $stable(
      apb_paddr
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  // Slave side
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_no_ready_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !apb_pready);

  // Configuration bus
  a_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cfg_req));

  a_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) |cfg_req |=> cfg_req == '0);

  a_req_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) |cfg_req |-> pending_q == '0);

  a_req_payload_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_q != '0 && !(|(cfg_ack & pending_q)) |=>
      $stable(
      cfg_we
  ) && $stable(
      cfg_addr
  ) && $stable(
      cfg_wdata
  ));

  a_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_ack & ~pending_q) == '0);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  // Interrupt status: an event always sets its bit, and a bit falls only by a clearing write
  logic [9:0] irq_set_q;
  logic [9:0] irq_clear_q;
  logic [9:0] irq_status_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_set_q         <= '0;
      irq_clear_q       <= '0;
      irq_status_prev_q <= '0;
    end else begin
      irq_set_q         <= irq_set;
      irq_clear_q       <= irq_clear;
      irq_status_prev_q <= irq_status_q;
    end
  end

  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_status_q & irq_set_q) == irq_set_q);

  a_status_falls_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (irq_status_prev_q & ~irq_status_q & ~irq_clear_q) == '0);

endmodule

bind icn_regs icn_regs_sva u_icn_regs_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pstrb   (apb_pstrb),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .cfg_req     (cfg_req),
    .cfg_we      (cfg_we),
    .cfg_addr    (cfg_addr),
    .cfg_wdata   (cfg_wdata),
    .cfg_ack     (cfg_ack),
    .irq_set     (irq_set),
    .irq_clear   (irq_clear),
    .irq_status_q(irq_status_q)
);

// Test plan cover points
module icn_regs_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] irq_set,
    input logic [11:0] irq_clear
);
  c_regs_w1c_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) |(irq_set & irq_clear));
endmodule

bind icn_regs icn_regs_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .irq_set  (irq_set),
    .irq_clear(irq_clear)
);
