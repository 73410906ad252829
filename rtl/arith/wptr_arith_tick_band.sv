// Tick band lookup by signed floor, with the price magnitude for the tick check.
module wptr_arith_tick_band
  import wptr_pkg::*;
(
    input  logic               clk,
    input  logic        [ 2:1] stage_valid,
    input  price_t             price_x1,
    input  tick_table_t        tick_table_x1,
    output logic               missing_x3,     // no floor at or below the price
    output logic        [ 5:0] shift_x3,
    output logic        [63:0] inverse_x3,
    output logic        [63:0] bound_x3,
    output logic        [63:0] magnitude_x3
);

  localparam logic [PRICE_W-1:0] SIGN_FLIP = {1'b1, {(PRICE_W - 1) {1'b0}}};

  typedef struct packed {
    logic [63:0] inverse;
    logic [63:0] bound;
    logic [5:0]  shift;
  } tick_size_t;

  // FLOOR COMPARES
  // Flipping the sign bit turns the signed compare into an unsigned one.
  logic       [TICK_BANDS-1:0] above_price_x2;
  tick_size_t                  size_x2        [TICK_BANDS];

  for (genvar band = 0; band < TICK_BANDS; band++) begin : g_band
    wptr_arith_compare #(
        .WIDTH(PRICE_W)
    ) floor_compare (
        .clk          (clk),
        .stage_valid  (stage_valid[1]),
        .first        (tick_table_x1[band].floor ^ SIGN_FLIP),
        .second       (price_x1 ^ SIGN_FLIP),
        .first_greater(above_price_x2[band])
    );

    always_ff @(posedge clk) begin
      if (stage_valid[1]) begin
        size_x2[band] <= '{
            inverse: tick_table_x1[band].tick_inverse,
            bound: tick_table_x1[band].tick_bound,
            shift: tick_table_x1[band].tick_shift
        };
      end
    end
  end

  // HIGHEST QUALIFYING BAND
  tick_size_t size_selected_x2;
  logic       missing_x2;

  always_comb begin
    size_selected_x2 = size_x2[0];
    missing_x2 = 1'b1;
    for (int band = 0; band < TICK_BANDS; band++) begin
      if (!above_price_x2[band]) begin
        size_selected_x2 = size_x2[band];
        missing_x2 = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      shift_x3   <= size_selected_x2.shift;
      inverse_x3 <= size_selected_x2.inverse;
      bound_x3   <= size_selected_x2.bound;
      missing_x3 <= missing_x2;
    end
  end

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
