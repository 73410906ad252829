// Divisibility by a host-encoded lot or tick size through a modular inverse.
module wptr_arith_divisible (
    input  logic        clk,
    input  logic [10:3] stage_valid,
    input  logic [63:0] value_x3,
    input  logic [ 5:0] shift_x3,
    input  logic [63:0] inverse_x3,
    input  logic [63:0] bound_x3,
    output logic        fail_x11
);

  localparam int unsigned WORD_W = 64;

  typedef logic [WORD_W-1:0] word_t;

  // SHIFT AND LOW BITS
  word_t low_mask_x3;
  word_t shifted_x4;
  logic  low_clear_x4;
  word_t inverse_x4;
  word_t bound_x4;

  assign low_mask_x3 = ~({WORD_W{1'b1}} << shift_x3);

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      shifted_x4   <= value_x3 >> shift_x3;
      low_clear_x4 <= (value_x3 & low_mask_x3) == '0;
      inverse_x4   <= inverse_x3;
      bound_x4     <= bound_x3;
    end
  end

  // PRODUCT MOD 2^64
  // Booth rows above bit 63 are dropped, the check needs only the low word.
  word_t product_sum_x4;
  word_t product_carry_x4;
  word_t product_x6;

  wptr_arith_booth #(
      .MULTIPLICAND_W(WORD_W),
      .MULTIPLIER_W  (WORD_W),
      .WIDTH         (WORD_W)
  ) product_tree (
      .multiplicand(shifted_x4),
      .multiplier  (inverse_x4),
      .addend      ('0),
      .sum         (product_sum_x4),
      .carry       (product_carry_x4)
  );

  wptr_arith_adder #(
      .WIDTH(WORD_W)
  ) product_adder (
      .clk        (clk),
      .stage_valid(stage_valid[5:4]),
      .first      (product_sum_x4),
      .second     (product_carry_x4),
      .carry_in   (1'b0),
      .sum        (product_x6)
  );

  // BOUND
  word_t bound_x6;
  logic  low_clear_x7;
  logic  over_bound_x7;
  logic  fail_x7;

  wptr_arith_delay #(
      .WIDTH      (WORD_W),
      .FIRST_STAGE(4),
      .LAST_STAGE (6)
  ) bound_delay (
      .clk        (clk),
      .stage_valid(stage_valid[5:4]),
      .data_first (bound_x4),
      .data_last  (bound_x6)
  );

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(4),
      .LAST_STAGE (7)
  ) low_clear_delay (
      .clk        (clk),
      .stage_valid(stage_valid[6:4]),
      .data_first (low_clear_x4),
      .data_last  (low_clear_x7)
  );

  wptr_arith_compare #(
      .WIDTH(WORD_W)
  ) bound_compare (
      .clk          (clk),
      .stage_valid  (stage_valid[6]),
      .first        (product_x6),
      .second       (bound_x6),
      .first_greater(over_bound_x7)
  );

  assign fail_x7 = !low_clear_x7 || over_bound_x7;

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(7),
      .LAST_STAGE (11)
  ) fail_delay (
      .clk        (clk),
      .stage_valid(stage_valid[10:7]),
      .data_first (fail_x7),
      .data_last  (fail_x11)
  );

endmodule
