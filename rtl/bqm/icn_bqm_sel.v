// One-hot AND-OR select of N words, built as one OR tree per output bit

module icn_bqm_sel #(
    parameter N = 4,
    parameter W = 8
) (
    input  wire [  N-1:0] sel,
    input  wire [N*W-1:0] data,
    output wire [  W-1:0] out
);

  genvar word_idx;
  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < W; bit_idx = bit_idx + 1) begin : g_bit
      wire [N-1:0] column;
      for (word_idx = 0; word_idx < N; word_idx = word_idx + 1) begin : g_word
        assign column[word_idx] = data[W*word_idx+bit_idx];
      end
      assign out[bit_idx] = |(column & sel);
    end
  endgenerate

endmodule
