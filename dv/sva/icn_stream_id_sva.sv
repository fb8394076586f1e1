// Bound checker of stream identification

module icn_stream_id_sva #(
    parameter int NE = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic         cfg_req,
    input logic         cfg_ack,
    input logic         id_valid,
    input logic         id_rvalid,
    input logic         id_hit,
    input logic [  6:0] id_handle,
    input logic         sid_s1_valid_q,
    input logic [NE-1:0] sid_s1_match_q,
    input logic [NE-1:0] sid_valid_q,
    input logic [   6:0] sid_handle_q  [NE]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Fixed latency of two cycles and one answer per lookup
  a_latency :
  assert property (##2 (id_rvalid == $past(id_valid, 2)));

  // One-cycle register access
  a_cfg_ack :
  assert property (##1 (cfg_ack == $past(cfg_req)));

  // an answer is never unknown
  a_known :
  assert property (id_rvalid |-> !$isunknown({id_hit, id_handle}));

  // Only entries that were valid at the compare can match
  a_match_valid :
  assert property (sid_s1_valid_q |-> (sid_s1_match_q & ~$past(sid_valid_q)) == '0);

  // Reference for the priority tree: the handle of the lowest-numbered matching entry, read in
  // the cycle of the tree, and handle 0 for a miss
  logic       ref_hit;
  logic [6:0] ref_handle;

  always_comb begin
    ref_hit    = 1'b0;
    ref_handle = 7'd0;
    for (int entry = NE - 1; entry >= 0; entry--) begin
      if (sid_s1_match_q[entry]) begin
        ref_hit    = 1'b1;
        ref_handle = sid_handle_q[entry];
      end
    end
  end

  a_lowest_match :
  assert property (sid_s1_valid_q |=> id_rvalid && id_hit == $past(ref_hit) &&
      id_handle == $past(ref_handle))
  else $error("handle %0d hit %0b, expected %0d hit %0b", id_handle, id_hit, $past(ref_handle),
              $past(ref_hit));

endmodule

bind icn_stream_id icn_stream_id_sva #(
    .NE(SID_ENTRIES)
) u_stream_id_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_req       (cfg_req),
    .cfg_ack       (cfg_ack),
    .id_valid      (id_valid),
    .id_rvalid     (id_rvalid),
    .id_hit        (id_hit),
    .id_handle     (id_handle),
    .sid_s1_valid_q(sid_s1_valid_q),
    .sid_s1_match_q(sid_s1_match_q),
    .sid_valid_q   (sid_valid_q),
    .sid_handle_q  (sid_handle_q)
);
