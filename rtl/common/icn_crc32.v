// Ethernet CRC-32 next state for DATA_W bits, least significant bit first

module icn_crc32 #(
    parameter DATA_W = 8
) (
    input  wire [      31:0] crc_in,
    input  wire [DATA_W-1:0] data,
    output reg  [      31:0] crc_out
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB88320;

  integer bit_idx;
  always @(*) begin
    crc_out = crc_in;
    for (bit_idx = 0; bit_idx < DATA_W; bit_idx = bit_idx + 1) begin
      if (crc_out[0] ^ data[bit_idx]) crc_out = (crc_out >> 1) ^ POLY_REFLECTED;
      else crc_out = crc_out >> 1;
    end
  end

endmodule
