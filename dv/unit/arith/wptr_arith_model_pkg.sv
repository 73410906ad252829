// Reference arithmetic for the wptr_arith testbench, in wide integers.
package wptr_arith_model_pkg;
  import wptr_pkg::*;

  typedef logic [255:0] wide_t;

  localparam wide_t TEN_4 = 256'd10_000;
  localparam wide_t TEN_5 = 256'd100_000;
  localparam wide_t WORD_MASK = (256'd1 << 64) - 256'd1;
  localparam wide_t OVERFLOW_EDGE = ((256'd1 << 128) - 256'd1) * TEN_5;

  function automatic wide_t sign_extend(price_t price);
    return {{(256 - PRICE_W) {price[PRICE_W-1]}}, price};
  endfunction

  function automatic wide_t magnitude(price_t price);
    wide_t extended = sign_extend(price);
    return extended[255] ? -extended : extended;
  endfunction

  function automatic wide_t notional(price_t price, quantity_t quantity, m9_t m9);
    return magnitude(price) * wide_t'(quantity) * wide_t'(m9);
  endfunction

  // Host encoding of a lot or tick size d = odd x 2^shift
  function automatic bit divisible(logic [63:0] value, logic [5:0] shift, logic [63:0] inverse,
                                   logic [63:0] bound);
    wide_t low;
    wide_t quotient;
    wide_t product;
    low = wide_t'(value) & ((256'd1 << shift) - 256'd1);
    quotient = wide_t'(value) >> shift;
    product = (quotient * wide_t'(inverse)) & WORD_MASK;
    return low == '0 && product <= wide_t'(bound);
  endfunction

  // Highest band whose floor is at or below the price, -1 for none
  function automatic int tick_band(price_t price, tick_table_t table_entries);
    int band = -1;
    for (int index = 0; index < TICK_BANDS; index++) begin
      if ($signed(table_entries[index].floor) <= $signed(price)) begin
        band = index;
      end
    end
    return band;
  endfunction

  function automatic bit collar_outside(price_t price, reference_t reference,
                                        logic [COLLAR_BP_W-1:0] collar_bp,
                                        logic [63:0] collar_min_width);
    wide_t difference;
    wide_t distance;
    difference = sign_extend(price) - sign_extend(reference.price);
    distance   = difference[255] ? -difference : difference;
    return reference.valid && (distance * TEN_4 > magnitude(
        reference.price
    ) * wide_t'(collar_bp)) && (distance > wide_t'(collar_min_width));
  endfunction

  function automatic bit stale(ptp_t ptp, reference_t reference, logic [STALE_W-1:0] threshold);
    ptp_t age;
    age = ptp - reference.arrival;
    return !reference.valid || (age > PTP_W'(threshold));
  endfunction

  function automatic bit quantity_fail(arith_in_t operands, arith_limits_t limits);
    quantity_t quantity;
    quantity = operands.order_quantity;
    return quantity <= operands.quantity_floor || quantity > operands.instrument_max_quantity
        || quantity > limits.account.max_order_quantity
        || quantity > limits.group.max_order_quantity
        || quantity > limits.firm.max_order_quantity;
  endfunction

  function automatic bit order_limit_fail(wide_t notional_a, arith_limits_t limits);
    return notional_a > wide_t'(limits.account.max_order_notional) * TEN_5
        || notional_a > wide_t'(limits.group.max_order_notional) * TEN_5
        || notional_a > wide_t'(limits.firm.max_order_notional) * TEN_5;
  endfunction

  function automatic bit tick_fail(arith_in_t operands);
    int    band;
    wide_t price_magnitude;
    band = tick_band(operands.a_price, operands.tick_table);
    price_magnitude = magnitude(operands.a_price);
    if (band < 0) begin
      return 1'b1;
    end
    return !divisible(
        price_magnitude[63:0],
        operands.tick_table[band].tick_shift,
        operands.tick_table[band].tick_inverse,
        operands.tick_table[band].tick_bound
    );
  endfunction

  function automatic arith_out_t expected_result(arith_in_t operands, arith_limits_t limits);
    arith_out_t result;
    wide_t      notional_a;
    wide_t      notional_b;

    notional_a = notional(operands.a_price, operands.a_quantity, operands.m9);
    notional_b = notional(operands.b_price, operands.b_quantity, operands.b_m9);
    if ((notional_a >> NOTIONAL_W) != '0 || (notional_b >> NOTIONAL_W) != '0) begin
      $fatal(1, "model notional wider than %0d bits", NOTIONAL_W);
    end

    result = '0;
    result.valid = 1'b1;
    result.notional_a = notional_a[NOTIONAL_W-1:0];
    result.notional_b = notional_b[NOTIONAL_W-1:0];
    if (operands.check_order) begin
      result.reasons[int'(REASON_LOT)] = !divisible(64'(operands.order_quantity), operands.lot_shift
                                                    , operands.lot_inverse, operands.lot_bound);
      result.reasons[int'(REASON_QUANTITY_LIMIT)] = quantity_fail(operands, limits);
      result.reasons[int'(REASON_TICK)] = tick_fail(operands);
      result.reasons[int'(REASON_COLLAR)] =
          collar_outside(operands.a_price, operands.reference_price, operands.collar_bp,
                         operands.collar_min_width);
      result.reasons[int'(REASON_STALE_REFERENCE)] =
          stale(operands.ptp, operands.reference_price, operands.stale_threshold);
      result.reasons[int'(REASON_NOTIONAL_OVERFLOW)] = notional_a > OVERFLOW_EDGE;
      result.reasons[int'(REASON_ORDER_NOTIONAL_LIMIT)] = order_limit_fail(notional_a, limits);
    end
    return result;
  endfunction

endpackage
