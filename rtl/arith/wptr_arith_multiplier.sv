// Exact notional |price| x quantity x m9 from 16-bit partial products.
module wptr_arith_multiplier
  import wptr_pkg::*;
(
    input  logic            clk,
    input  logic      [9:1] stage_valid,
    input  price_t          price_x1,
    input  quantity_t       quantity_x1,
    input  m9_t             m9_x1,
    output notional_t       notional_x10
);

  localparam int unsigned SLICE_W = 16;
  localparam int unsigned PARTIAL_W = 2 * SLICE_W;
  localparam int unsigned PRICE_SLICES = (PRICE_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned QUANTITY_SLICES = (QUANTITY_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PRODUCT_SLICES = (PRODUCT_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned M9_SLICES = (M9_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned FIRST_ROWS = 2 * QUANTITY_SLICES;
  localparam int unsigned SECOND_ROWS = 2 * M9_SLICES;

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [PARTIAL_W-1:0] partial_t;

  // PRICE MAGNITUDE
  // A negative price is inverted here and the missing +1 enters the sum as
  // one extra quantity row, so no 64-bit increment sits in front of the
  // partial products.
  logic                               price_negative_x1;
  logic [                PRICE_W-1:0] price_inverted_x1;
  logic [QUANTITY_SLICES*SLICE_W-1:0] quantity_padded_x1;

  assign price_negative_x1  = price_x1[PRICE_W-1];
  assign price_inverted_x1  = price_x1 ^ {PRICE_W{price_negative_x1}};
  assign quantity_padded_x1 = (QUANTITY_SLICES * SLICE_W)'(quantity_x1);

  // PRICE X QUANTITY PARTIAL PRODUCTS
  partial_t  first_partial_x2[PRICE_SLICES][QUANTITY_SLICES];
  quantity_t correction_x2;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int price_slice = 0; price_slice < PRICE_SLICES; price_slice++) begin
        for (int quantity_slice = 0; quantity_slice < QUANTITY_SLICES; quantity_slice++) begin
          first_partial_x2[price_slice][quantity_slice] <=
              PARTIAL_W'(price_inverted_x1[price_slice*SLICE_W+:SLICE_W]) *
              PARTIAL_W'(quantity_padded_x1[quantity_slice*SLICE_W+:SLICE_W]);
        end
      end
      correction_x2 <= price_negative_x1 ? quantity_x1 : '0;
    end
  end

  // FIRST ROWS
  // Row 2j holds the even price slices times quantity slice j and row 2j+1
  // the odd ones, so partials within a row never overlap.
  product_t first_row_x2[FIRST_ROWS];

  always_comb begin
    for (int row = 0; row < FIRST_ROWS; row++) begin
      first_row_x2[row] = '0;
    end
    for (int quantity_slice = 0; quantity_slice < QUANTITY_SLICES; quantity_slice++) begin
      for (int price_slice = 0; price_slice < PRICE_SLICES; price_slice++) begin
        first_row_x2[2*quantity_slice+(price_slice&1)] |=
            PRODUCT_W'(first_partial_x2[price_slice][quantity_slice]) <<
            (SLICE_W * (price_slice + quantity_slice));
      end
    end
    // the top odd row starts at bit 48, the correction ends below it
    first_row_x2[FIRST_ROWS-1] |= PRODUCT_W'(correction_x2);
  end

  // FIRST REDUCTION, 6 TO 2
  product_t first_level_x2 [4];
  product_t second_level_x2[2];
  product_t first_sum_x3;
  product_t first_carry_x3;
  product_t first_sum_x2;
  product_t first_carry_x2;

  wptr_arith_csa #(
      .WIDTH(PRODUCT_W)
  ) first_reduce_low (
      .first (first_row_x2[0]),
      .second(first_row_x2[1]),
      .third (first_row_x2[2]),
      .sum   (first_level_x2[0]),
      .carry (first_level_x2[1])
  );

  wptr_arith_csa #(
      .WIDTH(PRODUCT_W)
  ) first_reduce_high (
      .first (first_row_x2[3]),
      .second(first_row_x2[4]),
      .third (first_row_x2[5]),
      .sum   (first_level_x2[2]),
      .carry (first_level_x2[3])
  );

  wptr_arith_csa #(
      .WIDTH(PRODUCT_W)
  ) first_reduce_middle (
      .first (first_level_x2[0]),
      .second(first_level_x2[1]),
      .third (first_level_x2[2]),
      .sum   (second_level_x2[0]),
      .carry (second_level_x2[1])
  );

  wptr_arith_csa #(
      .WIDTH(PRODUCT_W)
  ) first_reduce_last (
      .first (second_level_x2[0]),
      .second(second_level_x2[1]),
      .third (first_level_x2[3]),
      .sum   (first_sum_x2),
      .carry (first_carry_x2)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      first_sum_x3   <= first_sum_x2;
      first_carry_x3 <= first_carry_x2;
    end
  end

  // PRICE X QUANTITY
  product_t product_x5;

  wptr_arith_adder #(
      .WIDTH(PRODUCT_W)
  ) product_adder (
      .clk        (clk),
      .stage_valid(stage_valid[4:3]),
      .first      (first_sum_x3),
      .second     (first_carry_x3),
      .carry_in   (1'b0),
      .sum        (product_x5)
  );

  m9_t m9_x5;

  wptr_arith_delay #(
      .WIDTH      (M9_W),
      .FIRST_STAGE(1),
      .LAST_STAGE (5)
  ) m9_delay (
      .clk        (clk),
      .stage_valid(stage_valid[4:1]),
      .data_first (m9_x1),
      .data_last  (m9_x5)
  );

  // PRODUCT X M9 PARTIAL PRODUCTS
  logic     [PRODUCT_SLICES*SLICE_W-1:0] product_padded_x5;
  logic     [     M9_SLICES*SLICE_W-1:0] m9_padded_x5;
  partial_t                              second_partial_x6 [PRODUCT_SLICES][M9_SLICES];

  assign product_padded_x5 = (PRODUCT_SLICES * SLICE_W)'(product_x5);
  assign m9_padded_x5 = (M9_SLICES * SLICE_W)'(m9_x5);

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      for (int product_slice = 0; product_slice < PRODUCT_SLICES; product_slice++) begin
        for (int m9_slice = 0; m9_slice < M9_SLICES; m9_slice++) begin
          second_partial_x6[product_slice][m9_slice] <=
              PARTIAL_W'(product_padded_x5[product_slice*SLICE_W+:SLICE_W]) *
              PARTIAL_W'(m9_padded_x5[m9_slice*SLICE_W+:SLICE_W]);
        end
      end
    end
  end

  // SECOND ROWS
  notional_t second_row_x6[SECOND_ROWS];

  always_comb begin
    for (int row = 0; row < SECOND_ROWS; row++) begin
      second_row_x6[row] = '0;
    end
    for (int m9_slice = 0; m9_slice < M9_SLICES; m9_slice++) begin
      for (int product_slice = 0; product_slice < PRODUCT_SLICES; product_slice++) begin
        second_row_x6[2*m9_slice+(product_slice&1)] |=
            NOTIONAL_W'(second_partial_x6[product_slice][m9_slice]) <<
            (SLICE_W * (product_slice + m9_slice));
      end
    end
  end

  // SECOND REDUCTION, 8 TO 4
  notional_t third_level_x6[4];
  notional_t reduced_x6[4];
  notional_t reduced_x7[4];

  wptr_arith_csa #(
      .WIDTH(NOTIONAL_W)
  ) second_reduce_low (
      .first (second_row_x6[0]),
      .second(second_row_x6[1]),
      .third (second_row_x6[2]),
      .sum   (third_level_x6[0]),
      .carry (third_level_x6[1])
  );

  wptr_arith_csa #(
      .WIDTH(NOTIONAL_W)
  ) second_reduce_high (
      .first (second_row_x6[3]),
      .second(second_row_x6[4]),
      .third (second_row_x6[5]),
      .sum   (third_level_x6[2]),
      .carry (third_level_x6[3])
  );

  wptr_arith_csa #(
      .WIDTH(NOTIONAL_W)
  ) second_reduce_mixed (
      .first (third_level_x6[0]),
      .second(third_level_x6[1]),
      .third (third_level_x6[2]),
      .sum   (reduced_x6[0]),
      .carry (reduced_x6[1])
  );

  wptr_arith_csa #(
      .WIDTH(NOTIONAL_W)
  ) second_reduce_rest (
      .first (third_level_x6[3]),
      .second(second_row_x6[6]),
      .third (second_row_x6[7]),
      .sum   (reduced_x6[2]),
      .carry (reduced_x6[3])
  );

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      reduced_x7 <= reduced_x6;
    end
  end

  // SECOND REDUCTION, 4 TO 2
  notional_t fifth_level_x7  [2];
  notional_t second_sum_x7;
  notional_t second_carry_x7;
  notional_t second_sum_x8;
  notional_t second_carry_x8;

  wptr_arith_csa #(
      .WIDTH(NOTIONAL_W)
  ) third_reduce_first (
      .first (reduced_x7[0]),
      .second(reduced_x7[1]),
      .third (reduced_x7[2]),
      .sum   (fifth_level_x7[0]),
      .carry (fifth_level_x7[1])
  );

  wptr_arith_csa #(
      .WIDTH(NOTIONAL_W)
  ) third_reduce_second (
      .first (fifth_level_x7[0]),
      .second(fifth_level_x7[1]),
      .third (reduced_x7[3]),
      .sum   (second_sum_x7),
      .carry (second_carry_x7)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      second_sum_x8   <= second_sum_x7;
      second_carry_x8 <= second_carry_x7;
    end
  end

  // NOTIONAL
  wptr_arith_adder #(
      .WIDTH(NOTIONAL_W)
  ) notional_adder (
      .clk        (clk),
      .stage_valid(stage_valid[9:8]),
      .first      (second_sum_x8),
      .second     (second_carry_x8),
      .carry_in   (1'b0),
      .sum        (notional_x10)
  );

endmodule
