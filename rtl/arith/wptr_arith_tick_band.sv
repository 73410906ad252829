// Tick band lookup by signed floor, with the price magnitude for the tick check.
module wptr_arith_tick_band
  import wptr_pkg::*;
(
    input  logic               clk,
    input  logic        [ 2:0] stage_valid,
    input  price_t             price_x0,
    input  tick_table_t        tick_table_x0,
    input  price_t             price_x1,
    output logic               missing_x3,     // no floor at or below the price
    output logic        [ 5:0] shift_x3,
    output logic        [63:0] inverse_x3,
    output logic        [63:0] bound_x3,
    output logic        [63:0] magnitude_x3
);

  localparam logic [PRICE_W-1:0] SIGN_FLIP = {1'b1, {(PRICE_W - 1) {1'b0}}};

  typedef struct packed {
    logic        missing;
    logic [63:0] inverse;
    logic [63:0] bound;
    logic [5:0]  shift;
  } tick_size_t;

  // HIGHEST QUALIFYING BAND
  // The band is chosen ahead of the operand register, so the table itself is
  // never registered here. Flipping the sign bit turns the signed compare
  // into an unsigned one.
  logic       [TICK_BANDS-1:0] above_price_x0;
  tick_size_t                  size_x0;
  tick_size_t                  size_x3;

  always_comb begin
    for (int band = 0; band < TICK_BANDS; band++) begin
      above_price_x0[band] = (tick_table_x0[band].floor ^ SIGN_FLIP) > (price_x0 ^ SIGN_FLIP);
    end
  end

  always_comb begin
    size_x0 = '{
        missing: 1'b1,
        inverse: tick_table_x0[0].tick_inverse,
        bound: tick_table_x0[0].tick_bound,
        shift: tick_table_x0[0].tick_shift
    };
    for (int band = 0; band < TICK_BANDS; band++) begin
      if (!above_price_x0[band]) begin
        size_x0 = '{
            missing: 1'b0,
            inverse: tick_table_x0[band].tick_inverse,
            bound: tick_table_x0[band].tick_bound,
            shift: tick_table_x0[band].tick_shift
        };
      end
    end
  end

  wptr_arith_delay #(
      .WIDTH      ($bits(tick_size_t)),
      .FIRST_STAGE(0),
      .LAST_STAGE (3)
  ) size_delay (
      .clk        (clk),
      .stage_valid(stage_valid[2:0]),
      .data_first (size_x0),
      .data_last  (size_x3)
  );

  assign missing_x3 = size_x3.missing;
  assign shift_x3   = size_x3.shift;
  assign inverse_x3 = size_x3.inverse;
  assign bound_x3   = size_x3.bound;

  // PRICE MAGNITUDE
  logic price_negative_x1;

  assign price_negative_x1 = price_x1[PRICE_W-1];

  wptr_arith_adder #(
      .WIDTH(PRICE_W)
  ) magnitude_adder (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .first      (price_x1 ^ {PRICE_W{price_negative_x1}}),
      .second     ('0),
      .carry_in   (price_negative_x1),
      .sum        (magnitude_x3)
  );

endmodule
