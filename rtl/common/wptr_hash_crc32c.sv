// CRC-32C of a key given as bytes, byte 0 in bits [7:0] first.
module wptr_hash_crc32c #(
    parameter int unsigned KEY_BYTES = 8
) (
    input  logic [KEY_BYTES*8-1:0] key,
    output logic [           31:0] crc
);

  // Castagnoli polynomial 0x1EDC6F41, bit-reversed for the LSB-first shift
  localparam logic [31:0] POLYNOMIAL_REFLECTED = 32'h82F6_3B78;

  function automatic logic [31:0] crc32c(input logic [KEY_BYTES*8-1:0] bytes);
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    for (int byte_index = 0; byte_index < KEY_BYTES; byte_index++) begin
      state ^= {24'h0, bytes[byte_index*8+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        state = {1'b0, state[31:1]} ^ (state[0] ? POLYNOMIAL_REFLECTED : 32'h0);
      end
    end
    return state ^ 32'hFFFF_FFFF;
  endfunction

  assign crc = crc32c(key);

endmodule
