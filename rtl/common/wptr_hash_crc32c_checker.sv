// Residue check for wptr_hash_crc32c.
module wptr_hash_crc32c_checker #(
    parameter int unsigned KEY_BYTES = 8
) (
    input logic [KEY_BYTES*8-1:0] key,
    input logic [           31:0] crc
);

  // A message followed by its own CRC-32C, low byte first, always has the CRC
  // 0x48674BC7. The check runs its own bit-serial CRC over the whole stream.
  localparam logic [31:0] RESIDUE = 32'h4867_4BC7;
  localparam int unsigned STREAM_BITS = KEY_BYTES * 8 + 32;

  function automatic logic [31:0] stream_crc(input logic [STREAM_BITS-1:0] stream);
    logic [31:0] state = '1;
    for (int bit_index = 0; bit_index < STREAM_BITS; bit_index++) begin
      if (state[0] ^ stream[bit_index]) begin
        state = (state >> 1) ^ 32'h82F6_3B78;
      end else begin
        state = state >> 1;
      end
    end
    return ~state;
  endfunction

  always_comb begin
    if (!$isunknown(key)) begin
      assert final (stream_crc({crc, key}) == RESIDUE)
      else $error("crc %h of key %h fails the residue check", crc, key);
    end
  end

endmodule

bind wptr_hash_crc32c wptr_hash_crc32c_checker #(
    .KEY_BYTES(KEY_BYTES)
) u_wptr_hash_crc32c_checker (
    .key(key),
    .crc(crc)
);
