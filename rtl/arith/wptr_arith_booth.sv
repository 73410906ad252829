// Unsigned product plus addend in carry-save form, from radix-4 Booth rows.
module wptr_arith_booth #(
    parameter int unsigned MULTIPLICAND_W = 64,
    parameter int unsigned MULTIPLIER_W   = 40,
    parameter int unsigned WIDTH          = MULTIPLICAND_W + MULTIPLIER_W
) (
    input  logic [MULTIPLICAND_W-1:0] multiplicand,
    input  logic [  MULTIPLIER_W-1:0] multiplier,
    input  logic [         WIDTH-1:0] addend,
    output logic [         WIDTH-1:0] sum,           // sum + carry = product + addend, mod 2^WIDTH
    output logic [         WIDTH-1:0] carry
);

  // Digits that would start at or above WIDTH are left out.
  localparam int unsigned ALL_DIGITS = MULTIPLIER_W / 2 + 1;
  localparam int unsigned DIGITS = (ALL_DIGITS < (WIDTH + 1) / 2) ? ALL_DIGITS : (WIDTH + 1) / 2;
  localparam int unsigned PARTIAL_W = MULTIPLICAND_W + 1;  // up to twice the multiplicand
  localparam int unsigned ROWS = DIGITS + 3;
  localparam int unsigned NEGATE_ROW = DIGITS;
  localparam int unsigned SIGN_ROW = DIGITS + 1;
  localparam int unsigned ADDEND_ROW = DIGITS + 2;

  typedef logic [WIDTH-1:0] row_t;
  typedef logic [PARTIAL_W-1:0] partial_t;

  // SIGN CONSTANT
  // Every row carries the inverse of its sign one place above its partial
  // product, so one constant row stands in for all the sign extensions.
  function automatic row_t sign_constant();
    row_t total = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      if (PARTIAL_W + 2 * digit < WIDTH) begin
        total += row_t'(1) << (PARTIAL_W + 2 * digit);
      end
    end
    return -total;
  endfunction

  // DIGITS
  logic [2*DIGITS:0] multiplier_padded;
  logic [DIGITS-1:0] digit_negative;
  row_t              row               [ROWS];
  row_t              negate_row;

  if (2 * DIGITS > MULTIPLIER_W) begin : g_pad
    assign multiplier_padded = {{(2 * DIGITS - MULTIPLIER_W) {1'b0}}, multiplier, 1'b0};
  end else begin : g_exact
    assign multiplier_padded = {multiplier[2*DIGITS-1:0], 1'b0};
  end

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
    logic     [2:0] window;
    logic           select_one;
    logic           select_two;
    logic           negative;
    partial_t       magnitude;
    partial_t       partial;

    assign window = multiplier_padded[2*digit+:3];
    assign select_one = window[1] ^ window[0];
    assign select_two = (window == 3'b100) || (window == 3'b011);
    assign negative = window[2];

    assign magnitude = ({1'b0, multiplicand} & {PARTIAL_W{select_one}}) |
        ({multiplicand, 1'b0} & {PARTIAL_W{select_two}});
    assign partial = magnitude ^ {PARTIAL_W{negative}};

    assign row[digit] = row_t'({!negative, partial}) << (2 * digit);
    assign digit_negative[digit] = negative;
  end

  // The +1 of each negated row sits at the row's own weight.
  always_comb begin
    negate_row = '0;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      negate_row[2*digit] = digit_negative[digit];
    end
  end

  assign row[NEGATE_ROW] = negate_row;
  assign row[SIGN_ROW]   = sign_constant();
  assign row[ADDEND_ROW] = addend;

  // REDUCTION
  wptr_arith_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) reduce (
      .rows (row),
      .sum  (sum),
      .carry(carry)
  );

endmodule
