// Quantity limits, order notional limits and the notional overflow edge.
module wptr_arith_limits
  import wptr_pkg::*;
(
    input  logic                 clk,
    input  logic          [10:1] stage_valid,
    input  quantity_t            order_quantity_x1,
    input  quantity_t            quantity_floor_x1,
    input  quantity_t            instrument_max_quantity_x1,
    input  arith_limits_t        limits_x3,
    input  notional_t            notional_x10,
    output logic                 quantity_fail_x11,
    output logic                 overflow_x11,
    output logic                 order_limit_x11
);

  localparam int unsigned LEVELS = 3;
  localparam notional_t OVERFLOW_EDGE = notional_t'({128{1'b1}}) * notional_t'(100_000);

  typedef logic [LIMIT9_W-1:0] scaled_limit_t;

  // INSTRUMENT QUANTITY
  logic      instrument_quantity_fail_x2;
  logic      instrument_quantity_fail_x4;
  quantity_t order_quantity_x4;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      instrument_quantity_fail_x2 <= (order_quantity_x1 <= quantity_floor_x1) ||
          (order_quantity_x1 > instrument_max_quantity_x1);
    end
  end

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(2),
      .LAST_STAGE (4)
  ) instrument_quantity_delay (
      .clk        (clk),
      .stage_valid(stage_valid[3:2]),
      .data_first (instrument_quantity_fail_x2),
      .data_last  (instrument_quantity_fail_x4)
  );

  wptr_arith_delay #(
      .WIDTH      (QUANTITY_W),
      .FIRST_STAGE(1),
      .LAST_STAGE (4)
  ) order_quantity_delay (
      .clk        (clk),
      .stage_valid(stage_valid[3:1]),
      .data_first (order_quantity_x1),
      .data_last  (order_quantity_x4)
  );

  // LEVEL LIMITS
  // Open limits travel in the same record but are checked elsewhere.
  quantity_t max_quantity_x4[LEVELS];
  limit_t    max_notional_x4[LEVELS];

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      max_quantity_x4[0] <= limits_x3.account.max_order_quantity;
      max_quantity_x4[1] <= limits_x3.group.max_order_quantity;
      max_quantity_x4[2] <= limits_x3.firm.max_order_quantity;
      max_notional_x4[0] <= limits_x3.account.max_order_notional;
      max_notional_x4[1] <= limits_x3.group.max_order_notional;
      max_notional_x4[2] <= limits_x3.firm.max_order_notional;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  limit_t unused_open_limit_x3;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_open_limit_x3 = limits_x3.account.open_limit ^ limits_x3.group.open_limit ^
      limits_x3.firm.open_limit;

  // LEVEL QUANTITY
  logic quantity_fail_x5;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      quantity_fail_x5 <= instrument_quantity_fail_x4 ||
          (order_quantity_x4 > max_quantity_x4[0]) ||
          (order_quantity_x4 > max_quantity_x4[1]) ||
          (order_quantity_x4 > max_quantity_x4[2]);
    end
  end

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(5),
      .LAST_STAGE (11)
  ) quantity_delay (
      .clk        (clk),
      .stage_valid(stage_valid[10:5]),
      .data_first (quantity_fail_x5),
      .data_last  (quantity_fail_x11)
  );

  // LIMIT X 10^5
  // 10^5 = 2^16 + 2^15 + 2^10 + 2^9 + 2^7 + 2^5. The limit waits in its
  // narrow form, and the scaled limit meets the notional at x10.
  logic [LEVELS-1:0] over_limit_x11;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    limit_t        max_notional_x8;
    scaled_limit_t row_x8          [6];
    scaled_limit_t sum_x8;
    scaled_limit_t carry_x8;
    scaled_limit_t scaled_x10;

    wptr_arith_delay #(
        .WIDTH      (LIMIT_W),
        .FIRST_STAGE(4),
        .LAST_STAGE (8)
    ) notional_limit_delay (
        .clk        (clk),
        .stage_valid(stage_valid[7:4]),
        .data_first (max_notional_x4[level]),
        .data_last  (max_notional_x8)
    );

    assign row_x8[0] = LIMIT9_W'(max_notional_x8) << 16;
    assign row_x8[1] = LIMIT9_W'(max_notional_x8) << 15;
    assign row_x8[2] = LIMIT9_W'(max_notional_x8) << 10;
    assign row_x8[3] = LIMIT9_W'(max_notional_x8) << 9;
    assign row_x8[4] = LIMIT9_W'(max_notional_x8) << 7;
    assign row_x8[5] = LIMIT9_W'(max_notional_x8) << 5;

    wptr_arith_csa_tree #(
        .ROWS (6),
        .WIDTH(LIMIT9_W)
    ) scale_tree (
        .rows (row_x8),
        .sum  (sum_x8),
        .carry(carry_x8)
    );

    wptr_arith_adder #(
        .WIDTH(LIMIT9_W)
    ) scaled_adder (
        .clk        (clk),
        .stage_valid(stage_valid[9:8]),
        .first      (sum_x8),
        .second     (carry_x8),
        .carry_in   (1'b0),
        .sum        (scaled_x10)
    );

    wptr_arith_compare #(
        .WIDTH(NOTIONAL_W)
    ) limit_compare (
        .clk          (clk),
        .stage_valid  (stage_valid[10]),
        .first        (notional_x10),
        .second       (NOTIONAL_W'(scaled_x10)),
        .first_greater(over_limit_x11[level])
    );
  end

  assign order_limit_x11 = |over_limit_x11;

  // OVERFLOW
  wptr_arith_compare #(
      .WIDTH(NOTIONAL_W)
  ) overflow_compare (
      .clk          (clk),
      .stage_valid  (stage_valid[10]),
      .first        (notional_x10),
      .second       (OVERFLOW_EDGE),
      .first_greater(overflow_x11)
  );

endmodule
