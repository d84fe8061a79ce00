// Flit CRC-32 network

module mh_crc32
  import mh_crc32_pkg::*;
(
    input  logic [CRC32_DATA_BITS-1:0] i_data,
    output logic [     CRC32_BITS-1:0] o_crc
);

  // Reduce each output bit over its mask
  always_comb begin
    for (int unsigned k = 0; k < CRC32_BITS; k++) begin
      o_crc[k] = ^(i_data & CRC32_MASK[k]) ^ CRC32_CONST[k];
    end
  end

endmodule
