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
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned PARTIAL_W = 2 * SLICE_W;
  localparam int unsigned SLICES = WORD_W / SLICE_W;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [PARTIAL_W-1:0] partial_t;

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

  // PARTIAL PRODUCTS MOD 2^64
  // Slice pairs with weight 48 only need their low half, weights above 48
  // fall off the top.
  partial_t partial_00_x5;
  partial_t partial_10_x5;
  partial_t partial_01_x5;
  partial_t partial_20_x5;
  partial_t partial_11_x5;
  partial_t partial_02_x5;
  slice_t   partial_30_x5;
  slice_t   partial_21_x5;
  slice_t   partial_12_x5;
  slice_t   partial_03_x5;

  slice_t   value_slice_x4  [SLICES];
  slice_t   inverse_slice_x4[SLICES];

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      value_slice_x4[slice]   = shifted_x4[slice*SLICE_W+:SLICE_W];
      inverse_slice_x4[slice] = inverse_x4[slice*SLICE_W+:SLICE_W];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      partial_00_x5 <= PARTIAL_W'(value_slice_x4[0]) * PARTIAL_W'(inverse_slice_x4[0]);
      partial_10_x5 <= PARTIAL_W'(value_slice_x4[1]) * PARTIAL_W'(inverse_slice_x4[0]);
      partial_01_x5 <= PARTIAL_W'(value_slice_x4[0]) * PARTIAL_W'(inverse_slice_x4[1]);
      partial_20_x5 <= PARTIAL_W'(value_slice_x4[2]) * PARTIAL_W'(inverse_slice_x4[0]);
      partial_11_x5 <= PARTIAL_W'(value_slice_x4[1]) * PARTIAL_W'(inverse_slice_x4[1]);
      partial_02_x5 <= PARTIAL_W'(value_slice_x4[0]) * PARTIAL_W'(inverse_slice_x4[2]);
      partial_30_x5 <= value_slice_x4[3] * inverse_slice_x4[0];
      partial_21_x5 <= value_slice_x4[2] * inverse_slice_x4[1];
      partial_12_x5 <= value_slice_x4[1] * inverse_slice_x4[2];
      partial_03_x5 <= value_slice_x4[0] * inverse_slice_x4[3];
    end
  end

  // ROWS
  word_t row_x5[7];

  assign row_x5[0] = {partial_20_x5, partial_00_x5};
  assign row_x5[1] = {partial_30_x5, partial_10_x5, slice_t'(0)};
  assign row_x5[2] = {partial_21_x5, partial_01_x5, slice_t'(0)};
  assign row_x5[3] = {partial_11_x5, partial_t'(0)};
  assign row_x5[4] = {partial_02_x5, partial_t'(0)};
  assign row_x5[5] = {partial_12_x5, 48'd0};
  assign row_x5[6] = {partial_03_x5, 48'd0};

  // REDUCTION, 7 TO 4
  word_t first_level_x5[4];
  word_t reduced_x5[4];
  word_t reduced_x6[4];

  wptr_arith_csa #(
      .WIDTH(WORD_W)
  ) reduce_low (
      .first (row_x5[0]),
      .second(row_x5[1]),
      .third (row_x5[2]),
      .sum   (first_level_x5[0]),
      .carry (first_level_x5[1])
  );

  wptr_arith_csa #(
      .WIDTH(WORD_W)
  ) reduce_high (
      .first (row_x5[3]),
      .second(row_x5[4]),
      .third (row_x5[5]),
      .sum   (first_level_x5[2]),
      .carry (first_level_x5[3])
  );

  wptr_arith_csa #(
      .WIDTH(WORD_W)
  ) reduce_mixed (
      .first (first_level_x5[0]),
      .second(first_level_x5[1]),
      .third (first_level_x5[2]),
      .sum   (reduced_x5[0]),
      .carry (reduced_x5[1])
  );

  assign reduced_x5[2] = first_level_x5[3];
  assign reduced_x5[3] = row_x5[6];

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      reduced_x6 <= reduced_x5;
    end
  end

  // REDUCTION, 4 TO 2
  word_t second_level_x6[2];
  word_t sum_x6;
  word_t carry_x6;
  word_t sum_x7;
  word_t carry_x7;

  wptr_arith_csa #(
      .WIDTH(WORD_W)
  ) reduce_again (
      .first (reduced_x6[0]),
      .second(reduced_x6[1]),
      .third (reduced_x6[2]),
      .sum   (second_level_x6[0]),
      .carry (second_level_x6[1])
  );

  wptr_arith_csa #(
      .WIDTH(WORD_W)
  ) reduce_last (
      .first (second_level_x6[0]),
      .second(second_level_x6[1]),
      .third (reduced_x6[3]),
      .sum   (sum_x6),
      .carry (carry_x6)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      sum_x7   <= sum_x6;
      carry_x7 <= carry_x6;
    end
  end

  // PRODUCT AND BOUND
  word_t product_x9;
  word_t bound_x9;
  logic  low_clear_x10;
  logic  over_bound_x10;

  wptr_arith_adder #(
      .WIDTH(WORD_W)
  ) product_adder (
      .clk        (clk),
      .stage_valid(stage_valid[8:7]),
      .first      (sum_x7),
      .second     (carry_x7),
      .carry_in   (1'b0),
      .sum        (product_x9)
  );

  wptr_arith_delay #(
      .WIDTH      (WORD_W),
      .FIRST_STAGE(4),
      .LAST_STAGE (9)
  ) bound_delay (
      .clk        (clk),
      .stage_valid(stage_valid[8:4]),
      .data_first (bound_x4),
      .data_last  (bound_x9)
  );

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(4),
      .LAST_STAGE (10)
  ) low_clear_delay (
      .clk        (clk),
      .stage_valid(stage_valid[9:4]),
      .data_first (low_clear_x4),
      .data_last  (low_clear_x10)
  );

  wptr_arith_compare #(
      .WIDTH(WORD_W)
  ) bound_compare (
      .clk          (clk),
      .stage_valid  (stage_valid[9]),
      .first        (product_x9),
      .second       (bound_x9),
      .first_greater(over_bound_x10)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[10]) begin
      fail_x11 <= !low_clear_x10 || over_bound_x10;
    end
  end

endmodule
