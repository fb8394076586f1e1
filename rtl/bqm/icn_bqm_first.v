// Lowest set bit of a vector, one-hot, built from one OR tree per bit

module icn_bqm_first #(
    parameter N = 4
) (
    input  wire [N-1:0] in,
    output wire [N-1:0] first
);

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < N; bit_idx = bit_idx + 1) begin : g_bit
      localparam [N-1:0] BELOW = ~({N{1'b1}} << bit_idx);
      assign first[bit_idx] = in[bit_idx] && !(|(in & BELOW));
    end
  endgenerate

endmodule
