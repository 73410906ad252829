// One wptr_hash_crc32c against a table-driven byte-wise CRC-32C.
module wptr_hash_harness #(
    parameter int unsigned KEY_BYTES = 8,
    parameter int unsigned KEYS = 20000
) (
    input  logic start,
    output logic done
);

  localparam logic [31:0] POLYNOMIAL_REFLECTED = 32'h82F6_3B78;

  logic [KEY_BYTES*8-1:0] key;
  logic [31:0] crc;

  wptr_hash_crc32c #(
      .KEY_BYTES(KEY_BYTES)
  ) u_hash (
      .key(key),
      .crc(crc)
  );

  // REFERENCE
  // The table is filled by linearity, entry i+j = entry i ^ entry j, from the
  // single-bit entries.
  logic [31:0] crc_table[256];

  function automatic void build_table();
    logic [31:0] single_bit;
    single_bit   = 32'h1;
    crc_table[0] = '0;
    for (int stride = 128; stride > 0; stride >>= 1) begin
      single_bit = single_bit[0] ? ((single_bit >> 1) ^ POLYNOMIAL_REFLECTED) : (single_bit >> 1);
      for (int base = 0; base < 256; base += 2 * stride) begin
        crc_table[stride+base] = single_bit ^ crc_table[base];
      end
    end
  endfunction

  function automatic logic [31:0] reference_crc(input logic [KEY_BYTES*8-1:0] bytes);
    logic [31:0] state;
    state = '1;
    for (int index = 0; index < KEY_BYTES; index++) begin
      state = (state >> 8) ^ crc_table[state[7:0]^bytes[index*8+:8]];
    end
    return ~state;
  endfunction

  task automatic check(input logic [KEY_BYTES*8-1:0] value, input logic [31:0] expected);
    key = value;
    #1;
    if (crc !== expected) begin
      $fatal(1, "crc32c over %0d bytes of %h: %h, expected %h", KEY_BYTES, value, crc, expected);
    end
  endtask

  initial begin
    logic [KEY_BYTES*8-1:0] value;
    done = 1'b0;
    key  = '0;
    build_table();
    if (u_hash.u_wptr_hash_crc32c_checker.RESIDUE != 32'h4867_4BC7) $fatal(1, "checker not bound");
    wait (start);

    // KNOWN ANSWERS
    if (KEY_BYTES == 9) begin
      string text;
      text = "123456789";
      for (int index = 0; index < 9; index++) value[index*8+:8] = text[index];
      check(value, 32'hE306_9283);
      if (reference_crc(value) != 32'hE306_9283) $fatal(1, "reference model fails 123456789");
    end
    if (KEY_BYTES == 32) begin
      // iSCSI test patterns
      check('0, 32'h8A91_36AA);
      check('1, 32'h62A8_AB43);
      for (int index = 0; index < 32; index++) value[index*8+:8] = 8'(index);
      check(value, 32'h46DD_794E);
      for (int index = 0; index < 32; index++) value[index*8+:8] = 8'(31 - index);
      check(value, 32'h113F_DB5C);
    end

    // RANDOM KEYS
    for (int round = 0; round < KEYS; round++) begin
      for (int offset = 0; offset < KEY_BYTES * 8; offset += 32) begin
        value = (value << 32) | (KEY_BYTES * 8)'($urandom);
      end
      check(value, reference_crc(value));
    end

    // SINGLE BITS
    for (int position = 0; position < KEY_BYTES * 8; position++) begin
      value = '0;
      value[position] = 1'b1;
      check(value, reference_crc(value));
    end

    $display("crc32c over %0d bytes: %0d keys checked", KEY_BYTES, KEYS + KEY_BYTES * 8);
    done = 1'b1;
  end

endmodule
