// Arithmetic order checks and exact notionals, twelve cycles from operands to result.
module wptr_arith
  import wptr_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  arith_in_t     decision_arith_operands_s7,
    input  arith_limits_t account_arith_limits_s10,
    output arith_out_t    arith_decision_result_s19
);

  localparam int unsigned LOT_BIT = int'(REASON_LOT);
  localparam int unsigned QUANTITY_BIT = int'(REASON_QUANTITY_LIMIT);
  localparam int unsigned TICK_BIT = int'(REASON_TICK);
  localparam int unsigned COLLAR_BIT = int'(REASON_COLLAR);
  localparam int unsigned STALE_BIT = int'(REASON_STALE_REFERENCE);
  localparam int unsigned OVERFLOW_BIT = int'(REASON_NOTIONAL_OVERFLOW);
  localparam int unsigned ORDER_LIMIT_BIT = int'(REASON_ORDER_NOTIONAL_LIMIT);

  // STAGE VALID
  // Stage xn is n cycles after the operands, x0 is s7 and x12 is s19.
  logic [ARITH_LATENCY:1] valid_held;
  logic [ARITH_LATENCY:0] stage_valid;

  assign stage_valid = {valid_held, decision_arith_operands_s7.valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_held <= '0;
    end else begin
      valid_held <= stage_valid[ARITH_LATENCY-1:0];
    end
  end

  // OPERANDS
  arith_in_t operands_x1;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      operands_x1 <= decision_arith_operands_s7;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic        unused_valid_x1;  // stage_valid carries the reset copy
  tick_table_t unused_tick_table_x1;  // the tick band is chosen at x0
  // verilator lint_on UNUSEDSIGNAL

  assign unused_valid_x1 = operands_x1.valid;
  assign unused_tick_table_x1 = operands_x1.tick_table;

  // NOTIONALS
  notional_t notional_a_x10;
  notional_t notional_b_x10;

  wptr_arith_multiplier notional_a_multiplier (
      .clk         (clk),
      .stage_valid (stage_valid[9:1]),
      .price_x1    (operands_x1.a_price),
      .quantity_x1 (operands_x1.a_quantity),
      .m9_x1       (operands_x1.m9),
      .notional_x10(notional_a_x10)
  );

  wptr_arith_multiplier notional_b_multiplier (
      .clk         (clk),
      .stage_valid (stage_valid[9:1]),
      .price_x1    (operands_x1.b_price),
      .quantity_x1 (operands_x1.b_quantity),
      .m9_x1       (operands_x1.b_m9),
      .notional_x10(notional_b_x10)
  );

  // LOT
  quantity_t        order_quantity_x3;
  logic      [ 5:0] lot_shift_x3;
  logic      [63:0] lot_inverse_x3;
  logic      [63:0] lot_bound_x3;
  logic             lot_fail_x11;

  wptr_arith_delay #(
      .WIDTH      (QUANTITY_W + 6 + 64 + 64),
      .FIRST_STAGE(1),
      .LAST_STAGE (3)
  ) lot_delay (
      .clk(clk),
      .stage_valid(stage_valid[2:1]),
      .data_first({
        operands_x1.order_quantity,
        operands_x1.lot_shift,
        operands_x1.lot_inverse,
        operands_x1.lot_bound
      }),
      .data_last({order_quantity_x3, lot_shift_x3, lot_inverse_x3, lot_bound_x3})
  );

  wptr_arith_divisible lot_divisible (
      .clk        (clk),
      .stage_valid(stage_valid[10:3]),
      .value_x3   (64'(order_quantity_x3)),
      .shift_x3   (lot_shift_x3),
      .inverse_x3 (lot_inverse_x3),
      .bound_x3   (lot_bound_x3),
      .fail_x11   (lot_fail_x11)
  );

  // TICK
  logic        tick_missing_x3;
  logic        tick_missing_x11;
  logic [ 5:0] tick_shift_x3;
  logic [63:0] tick_inverse_x3;
  logic [63:0] tick_bound_x3;
  logic [63:0] price_magnitude_x3;
  logic        tick_fail_x11;

  wptr_arith_tick_band tick_band (
      .clk          (clk),
      .stage_valid  (stage_valid[2:0]),
      .price_x0     (decision_arith_operands_s7.a_price),
      .tick_table_x0(decision_arith_operands_s7.tick_table),
      .price_x1     (operands_x1.a_price),
      .missing_x3   (tick_missing_x3),
      .shift_x3     (tick_shift_x3),
      .inverse_x3   (tick_inverse_x3),
      .bound_x3     (tick_bound_x3),
      .magnitude_x3 (price_magnitude_x3)
  );

  wptr_arith_divisible tick_divisible (
      .clk        (clk),
      .stage_valid(stage_valid[10:3]),
      .value_x3   (price_magnitude_x3),
      .shift_x3   (tick_shift_x3),
      .inverse_x3 (tick_inverse_x3),
      .bound_x3   (tick_bound_x3),
      .fail_x11   (tick_fail_x11)
  );

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(3),
      .LAST_STAGE (11)
  ) tick_missing_delay (
      .clk        (clk),
      .stage_valid(stage_valid[10:3]),
      .data_first (tick_missing_x3),
      .data_last  (tick_missing_x11)
  );

  // COLLAR
  logic collar_x8;
  logic collar_x11;

  wptr_arith_collar collar (
      .clk                (clk),
      .stage_valid        (stage_valid[7:1]),
      .price_x1           (operands_x1.a_price),
      .reference_valid_x1 (operands_x1.reference_price.valid),
      .reference_price_x1 (operands_x1.reference_price.price),
      .collar_bp_x1       (operands_x1.collar_bp),
      .collar_min_width_x1(operands_x1.collar_min_width),
      .outside_x8         (collar_x8)
  );

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(8),
      .LAST_STAGE (11)
  ) collar_delay (
      .clk        (clk),
      .stage_valid(stage_valid[10:8]),
      .data_first (collar_x8),
      .data_last  (collar_x11)
  );

  // STALENESS
  logic stale_x4;
  logic stale_x11;

  wptr_arith_stale stale (
      .clk                 (clk),
      .stage_valid         (stage_valid[3:1]),
      .ptp_x1              (operands_x1.ptp),
      .reference_valid_x1  (operands_x1.reference_price.valid),
      .reference_arrival_x1(operands_x1.reference_price.arrival),
      .stale_threshold_x1  (operands_x1.stale_threshold),
      .stale_x4            (stale_x4)
  );

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(4),
      .LAST_STAGE (11)
  ) stale_delay (
      .clk        (clk),
      .stage_valid(stage_valid[10:4]),
      .data_first (stale_x4),
      .data_last  (stale_x11)
  );

  // QUANTITY AND NOTIONAL LIMITS
  logic quantity_fail_x11;
  logic overflow_x11;
  logic order_limit_x11;

  wptr_arith_limits limits (
      .clk                       (clk),
      .stage_valid               (stage_valid[10:1]),
      .order_quantity_x1         (operands_x1.order_quantity),
      .quantity_floor_x1         (operands_x1.quantity_floor),
      .instrument_max_quantity_x1(operands_x1.instrument_max_quantity),
      .limits_x3                 (account_arith_limits_s10),
      .notional_x10              (notional_a_x10),
      .quantity_fail_x11         (quantity_fail_x11),
      .overflow_x11              (overflow_x11),
      .order_limit_x11           (order_limit_x11)
  );

  // RESULT
  logic         check_order_x11;
  notional_t    notional_a_x12;
  notional_t    notional_b_x12;
  reason_mask_t reasons_x11;
  reason_mask_t reasons_x12;

  wptr_arith_delay #(
      .WIDTH      (1),
      .FIRST_STAGE(1),
      .LAST_STAGE (11)
  ) check_order_delay (
      .clk        (clk),
      .stage_valid(stage_valid[10:1]),
      .data_first (operands_x1.check_order),
      .data_last  (check_order_x11)
  );

  wptr_arith_delay #(
      .WIDTH      (2 * NOTIONAL_W),
      .FIRST_STAGE(10),
      .LAST_STAGE (12)
  ) notional_delay (
      .clk        (clk),
      .stage_valid(stage_valid[11:10]),
      .data_first ({notional_a_x10, notional_b_x10}),
      .data_last  ({notional_a_x12, notional_b_x12})
  );

  always_comb begin
    reasons_x11 = '0;
    reasons_x11[LOT_BIT] = lot_fail_x11;
    reasons_x11[QUANTITY_BIT] = quantity_fail_x11;
    reasons_x11[TICK_BIT] = tick_missing_x11 || tick_fail_x11;
    reasons_x11[COLLAR_BIT] = collar_x11;
    reasons_x11[STALE_BIT] = stale_x11;
    reasons_x11[OVERFLOW_BIT] = overflow_x11;
    reasons_x11[ORDER_LIMIT_BIT] = order_limit_x11;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[11]) begin
      reasons_x12 <= check_order_x11 ? reasons_x11 : '0;
    end
  end

  assign arith_decision_result_s19 = '{
          valid: stage_valid[ARITH_LATENCY],
          notional_a: notional_a_x12,
          notional_b: notional_b_x12,
          reasons: reasons_x12
      };

endmodule
