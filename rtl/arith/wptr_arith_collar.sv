// Price collar around the reference price, in basis points with a minimum width.
module wptr_arith_collar
  import wptr_pkg::*;
(
    input  logic                     clk,
    input  logic   [            7:1] stage_valid,
    input  price_t                   price_x1,
    input  logic                     reference_valid_x1,
    input  price_t                   reference_price_x1,
    input  logic   [COLLAR_BP_W-1:0] collar_bp_x1,
    input  logic   [           63:0] collar_min_width_x1,
    output logic                     outside_x8
);

  localparam int unsigned DISTANCE_W = PRICE_W + 1;
  localparam int unsigned SCALED_W = 80;  // 10^4 x distance and bp x |reference| both fit

  typedef logic [DISTANCE_W-1:0] distance_t;
  typedef logic [SCALED_W-1:0] scaled_t;

  // BOTH DIFFERENCES AND |REFERENCE|
  // a - r and r - a are formed side by side, the sign of a - r then picks
  // the distance without a negate after the subtract.
  distance_t               price_wide_x1;
  distance_t               reference_wide_x1;
  logic                    reference_negative_x1;
  distance_t               forward_x3;
  distance_t               backward_x3;
  logic      [PRICE_W-1:0] reference_magnitude_x3;

  assign price_wide_x1 = {price_x1[PRICE_W-1], price_x1};
  assign reference_wide_x1 = {reference_price_x1[PRICE_W-1], reference_price_x1};
  assign reference_negative_x1 = reference_price_x1[PRICE_W-1];

  wptr_arith_adder #(
      .WIDTH(DISTANCE_W)
  ) forward_adder (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .first      (price_wide_x1),
      .second     (~reference_wide_x1),
      .carry_in   (1'b1),
      .sum        (forward_x3)
  );

  wptr_arith_adder #(
      .WIDTH(DISTANCE_W)
  ) backward_adder (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .first      (reference_wide_x1),
      .second     (~price_wide_x1),
      .carry_in   (1'b1),
      .sum        (backward_x3)
  );

  wptr_arith_adder #(
      .WIDTH(PRICE_W)
  ) reference_adder (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .first      (reference_price_x1 ^ {PRICE_W{reference_negative_x1}}),
      .second     ('0),
      .carry_in   (reference_negative_x1),
      .sum        (reference_magnitude_x3)
  );

  logic [COLLAR_BP_W-1:0] collar_bp_x3;
  logic [           63:0] collar_min_width_x3;
  logic                   reference_valid_x7;

  wptr_arith_delay #(
      .WIDTH      (COLLAR_BP_W + 64),
      .FIRST_STAGE(1),
      .LAST_STAGE (3)
  ) setting_delay (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .data_first ({collar_bp_x1, collar_min_width_x1}),
      .data_last  ({collar_bp_x3, collar_min_width_x3})
  );

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(1),
      .LAST_STAGE (7)
  ) valid_delay (
      .clk        (clk),
      .stage_valid(stage_valid[6:1]),
      .data_first (reference_valid_x1),
      .data_last  (reference_valid_x7)
  );

  // DISTANCE
  distance_t distance_x3;

  assign distance_x3 = forward_x3[DISTANCE_W-1] ? backward_x3 : forward_x3;

  // DISTANCE X 10^4 AND |REFERENCE| X BP
  // 10^4 = 2^13 + 2^10 + 2^9 + 2^8 + 2^4
  distance_t                   distance_x4;
  logic      [    PRICE_W-1:0] reference_magnitude_x4;
  logic      [COLLAR_BP_W-1:0] collar_bp_x4;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      distance_x4            <= distance_x3;
      reference_magnitude_x4 <= reference_magnitude_x3;
      collar_bp_x4           <= collar_bp_x3;
    end
  end

  scaled_t distance_row_x4  [5];
  scaled_t scaled_sum_x4;
  scaled_t scaled_carry_x4;
  scaled_t allowed_sum_x4;
  scaled_t allowed_carry_x4;

  assign distance_row_x4[0] = SCALED_W'(distance_x4) << 13;
  assign distance_row_x4[1] = SCALED_W'(distance_x4) << 10;
  assign distance_row_x4[2] = SCALED_W'(distance_x4) << 9;
  assign distance_row_x4[3] = SCALED_W'(distance_x4) << 8;
  assign distance_row_x4[4] = SCALED_W'(distance_x4) << 4;

  wptr_arith_csa_tree #(
      .ROWS (5),
      .WIDTH(SCALED_W)
  ) scale_tree (
      .rows (distance_row_x4),
      .sum  (scaled_sum_x4),
      .carry(scaled_carry_x4)
  );

  wptr_arith_booth #(
      .MULTIPLICAND_W(PRICE_W),
      .MULTIPLIER_W  (COLLAR_BP_W),
      .WIDTH         (SCALED_W)
  ) allowed_tree (
      .multiplicand(reference_magnitude_x4),
      .multiplier  (collar_bp_x4),
      .addend      ('0),
      .sum         (allowed_sum_x4),
      .carry       (allowed_carry_x4)
  );

  // MINIMUM WIDTH
  logic wide_x4;
  logic wide_x7;

  wptr_arith_compare #(
      .WIDTH(DISTANCE_W)
  ) width_compare (
      .clk          (clk),
      .stage_valid  (stage_valid[3]),
      .first        (distance_x3),
      .second       (DISTANCE_W'(collar_min_width_x3)),
      .first_greater(wide_x4)
  );

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(4),
      .LAST_STAGE (7)
  ) wide_delay (
      .clk        (clk),
      .stage_valid(stage_valid[6:4]),
      .data_first (wide_x4),
      .data_last  (wide_x7)
  );

  // BOTH SIDES RESOLVED
  scaled_t scaled_x6;
  scaled_t allowed_x6;

  wptr_arith_adder #(
      .WIDTH(SCALED_W)
  ) scaled_adder (
      .clk        (clk),
      .stage_valid(stage_valid[5:4]),
      .first      (scaled_sum_x4),
      .second     (scaled_carry_x4),
      .carry_in   (1'b0),
      .sum        (scaled_x6)
  );

  wptr_arith_adder #(
      .WIDTH(SCALED_W)
  ) allowed_adder (
      .clk        (clk),
      .stage_valid(stage_valid[5:4]),
      .first      (allowed_sum_x4),
      .second     (allowed_carry_x4),
      .carry_in   (1'b0),
      .sum        (allowed_x6)
  );

  // COLLAR
  logic beyond_x7;

  wptr_arith_compare #(
      .WIDTH(SCALED_W)
  ) collar_compare (
      .clk          (clk),
      .stage_valid  (stage_valid[6]),
      .first        (scaled_x6),
      .second       (allowed_x6),
      .first_greater(beyond_x7)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      outside_x8 <= reference_valid_x7 && beyond_x7 && wide_x7;
    end
  end

endmodule
