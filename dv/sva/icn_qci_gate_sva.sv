// Bound checkers of the stream gate engine and its list RAM

module icn_qci_gate_sva #(
    parameter int NG = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     time_step,
    input logic                     chg_valid,
    input logic [              3:0] chg_gate,
    input logic                     chg_done,
    input logic                     lr_wr_en,
    input logic [$clog2(NG)+4-1:0] lr_wr_addr,
    input logic                     lr_rd_req,
    input logic                     lr_rd_gnt,
    input logic                     v4_reads,
    input logic [           NG-1:0] gate_new,
    input logic [           NG-1:0] run,
    input logic [           NG-1:0] pend,
    input logic [           NG-1:0] hold,
    input logic [           NG-1:0] half,
    input logic [           NG-1:0] req,
    input logic [              3:0] visit_gate,
    input logic                     v7_valid,
    input logic [              3:0] v7_gate
);

  localparam int LW = $clog2(NG) + 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Register writes reach only the admin half, never while a change waits or before the walk
  a_write_admin_half :
  assert property (lr_wr_en |-> lr_wr_addr[3] == !half[lr_wr_addr[LW-1:4]] &&
                   !pend[lr_wr_addr[LW-1:4]] && init_done);

  // Gates are a power of two from 2 to 16, and only gates that exist are named or visited
  initial
    a_gate_count :
    assert (NG >= 2 && NG <= 16 && (NG & (NG - 1)) == 0)
    else $fatal(1, "%0d stream gates", NG);
  a_gate_named :
  assert property (chg_valid |-> chg_gate < NG);
  a_visit_present :
  assert property (v7_valid |-> v7_gate < NG);

  // The engine's reads come first; a register read is granted only in a cycle it leaves free
  a_read_priority :
  assert property (lr_rd_gnt |-> lr_rd_req && !v4_reads);

  // One change check at a time, for a gate with nothing pending
  a_change_single :
  assert property (chg_valid |-> req == '0 && !pend[chg_gate]);
  a_change_answer :
  assert property (chg_done |-> req != '0);

  // A visit ends before the next visit of its gate begins
  a_visit_order :
  assert property (v7_valid |-> v7_gate == visit_gate + 4'd9);

  // Held and pending states belong to lists that run or wait; a new entry only in a running list
  a_hold_running :
  assert property (hold != '0 |-> (hold & ~(run & pend)) == '0);
  a_new_running :
  assert property ((gate_new & ~run) == '0);

  // A time step stops every list
  a_step_stops :
  assert property (time_step |=> run == '0 && pend == '0 && hold == '0);

endmodule

bind icn_qci_gate icn_qci_gate_sva #(
    .NG(NG)
) u_qci_gate_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_done (init_done),
    .time_step (time_step),
    .chg_valid (chg_valid),
    .chg_gate  (chg_gate),
    .chg_done  (chg_done),
    .lr_wr_en  (lr_wr_en),
    .lr_wr_addr(lr_wr_addr),
    .lr_rd_req (lr_rd_req),
    .lr_rd_gnt (lr_rd_gnt),
    .v4_reads  (v4_reads),
    .gate_new  (gate_new),
    .run       (gs_run_q),
    .pend      (gs_pend_q),
    .hold      (gs_hold_q),
    .half      (gs_half_q),
    .req       (gs_req_q),
    .visit_gate(vc_gate_q),
    .v7_valid  (v7_valid),
    .v7_gate   (v7_gate)
);
