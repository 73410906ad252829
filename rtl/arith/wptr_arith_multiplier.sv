// Exact notional |price| x quantity x m9 through two Booth trees.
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

  localparam int unsigned INVERTED_W = PRICE_W - 1;

  typedef logic [PRODUCT_W-1:0] product_t;

  // PRICE MAGNITUDE
  // A negative price is inverted and the missing +1 enters the tree as one
  // quantity added to the product, so no increment sits in front of it. The
  // inverted price never has its sign bit set.
  logic                      price_negative_x1;
  logic     [INVERTED_W-1:0] price_inverted_x1;
  product_t                  correction_x1;

  assign price_negative_x1 = price_x1[PRICE_W-1];
  assign price_inverted_x1 = price_x1[INVERTED_W-1:0] ^ {INVERTED_W{price_negative_x1}};
  assign correction_x1 = price_negative_x1 ? PRODUCT_W'(quantity_x1) : '0;

  // PRICE X QUANTITY
  product_t product_sum_x1;
  product_t product_carry_x1;
  product_t product_x3;

  wptr_arith_booth #(
      .MULTIPLICAND_W(INVERTED_W),
      .MULTIPLIER_W  (QUANTITY_W),
      .WIDTH         (PRODUCT_W)
  ) product_tree (
      .multiplicand(price_inverted_x1),
      .multiplier  (quantity_x1),
      .addend      (correction_x1),
      .sum         (product_sum_x1),
      .carry       (product_carry_x1)
  );

  wptr_arith_adder #(
      .WIDTH(PRODUCT_W)
  ) product_adder (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .first      (product_sum_x1),
      .second     (product_carry_x1),
      .carry_in   (1'b0),
      .sum        (product_x3)
  );

  m9_t m9_x3;

  wptr_arith_delay #(
      .WIDTH      (M9_W),
      .FIRST_STAGE(1),
      .LAST_STAGE (3)
  ) m9_delay (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .data_first (m9_x1),
      .data_last  (m9_x3)
  );

  // PRODUCT X M9
  notional_t notional_sum_x3;
  notional_t notional_carry_x3;
  notional_t notional_x5;

  wptr_arith_booth #(
      .MULTIPLICAND_W(PRODUCT_W),
      .MULTIPLIER_W  (M9_W),
      .WIDTH         (NOTIONAL_W)
  ) notional_tree (
      .multiplicand(product_x3),
      .multiplier  (m9_x3),
      .addend      ('0),
      .sum         (notional_sum_x3),
      .carry       (notional_carry_x3)
  );

  wptr_arith_adder #(
      .WIDTH(NOTIONAL_W)
  ) notional_adder (
      .clk        (clk),
      .stage_valid(stage_valid[4:3]),
      .first      (notional_sum_x3),
      .second     (notional_carry_x3),
      .carry_in   (1'b0),
      .sum        (notional_x5)
  );

  wptr_arith_delay #(
      .WIDTH      (NOTIONAL_W),
      .FIRST_STAGE(5),
      .LAST_STAGE (10)
  ) notional_delay (
      .clk        (clk),
      .stage_valid(stage_valid[9:5]),
      .data_first (notional_x5),
      .data_last  (notional_x10)
  );

endmodule
