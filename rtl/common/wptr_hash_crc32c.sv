// CRC-32C of a key given as bytes, byte 0 in bits [7:0] first.
module wptr_hash_crc32c #(
    parameter int unsigned KEY_BYTES = 8
) (
    input  logic [KEY_BYTES*8-1:0] key,
    output logic [           31:0] crc
);

  localparam int unsigned KEY_BITS = KEY_BYTES * 8;
  localparam int unsigned CRC_W = 32;

  // Castagnoli polynomial 0x1EDC6F41, bit-reversed for the LSB-first shift
  localparam logic [CRC_W-1:0] POLYNOMIAL_REFLECTED = 32'h82F6_3B78;

  typedef logic [CRC_W-1:0][KEY_BITS-1:0] key_masks_t;

  function automatic logic [CRC_W-1:0] shift_zero(input logic [CRC_W-1:0] state);
    return {1'b0, state[CRC_W-1:1]} ^ (state[0] ? POLYNOMIAL_REFLECTED : '0);
  endfunction

  // KEY MASKS
  // The CRC is affine in the key. A single set key bit enters the register as
  // the polynomial and is then shifted by every later key bit, so the column
  // of bit k is the polynomial shifted KEY_BITS - 1 - k times with zero input.
  function automatic key_masks_t key_masks();
    key_masks_t masks;
    logic [CRC_W-1:0] column;
    masks  = '0;
    column = POLYNOMIAL_REFLECTED;
    for (int key_bit = KEY_BITS - 1; key_bit >= 0; key_bit--) begin
      for (int crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin
        masks[crc_bit][key_bit] = column[crc_bit];
      end
      column = shift_zero(column);
    end
    return masks;
  endfunction

  // CRC of the all-zero key, with the initial and final inversions
  function automatic logic [CRC_W-1:0] zero_key_crc();
    logic [CRC_W-1:0] state;
    state = '1;
    for (int key_bit = 0; key_bit < KEY_BITS; key_bit++) begin
      state = shift_zero(state);
    end
    return ~state;
  endfunction

  localparam key_masks_t KEY_MASKS = key_masks();
  localparam logic [CRC_W-1:0] ZERO_KEY_CRC = zero_key_crc();

  // XOR TREES
  for (genvar crc_bit = 0; crc_bit < CRC_W; crc_bit++) begin : g_crc_bit
    assign crc[crc_bit] = ^(key & KEY_MASKS[crc_bit]) ^ ZERO_KEY_CRC[crc_bit];
  end

endmodule
