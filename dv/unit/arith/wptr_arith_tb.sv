// Unit testbench for wptr_arith against the wide-integer model.
module wptr_arith_tb;
  import wptr_pkg::*;
  import wptr_arith_model_pkg::*;

  localparam int RANDOM_TRANSACTIONS = 30_000;
  localparam int WATCHDOG_CYCLES = 250_000;
  localparam int RANDOM_COVERAGE_MIN = 200;
  localparam int CLOCK_HALF_PERIOD = 1;
  localparam logic [63:0] WORD_ONES = '1;
  localparam price_t PRICE_MIN = price_t'(64'h8000_0000_0000_0000);
  localparam price_t PRICE_MAX = price_t'(64'h7fff_ffff_ffff_ffff);
  localparam quantity_t QUANTITY_MAX = '1;
  localparam limit_t LIMIT_MAX = '1;

  // CASES
  localparam int CASE_NOTIONAL_EDGE = 0;
  localparam int CASE_EXPONENT_SWEEP = 1;
  localparam int CASE_MAXIMUM_OPERANDS = 2;
  localparam int CASE_COLLAR_EDGE = 3;
  localparam int CASE_STALENESS = 4;
  localparam int CASE_NOTIONAL_LIMIT = 5;
  localparam int CASE_QUANTITY_LIMIT = 6;
  localparam int CASE_LOT = 7;
  localparam int CASE_TICK = 8;
  localparam int CASE_TICK_BAND = 9;
  localparam int CASE_CHECK_ORDER_LOW = 10;
  localparam int CASE_RESET = 11;
  localparam int CASE_MULTIPLIER_CORNERS = 12;
  localparam int CASE_RANDOM = 13;
  localparam int CASES = 14;

  localparam int ARITH_CODES[7] = '{
      int'(REASON_LOT),
      int'(REASON_QUANTITY_LIMIT),
      int'(REASON_TICK),
      int'(REASON_COLLAR),
      int'(REASON_STALE_REFERENCE),
      int'(REASON_NOTIONAL_OVERFLOW),
      int'(REASON_ORDER_NOTIONAL_LIMIT)
  };

  function automatic string case_label(int group);
    case (group)
      CASE_NOTIONAL_EDGE: return "notional_edge_128_negative_price";
      CASE_EXPONENT_SWEEP: return "exponent_sweep_minus9_to_0";
      CASE_MAXIMUM_OPERANDS: return "maximum_operands";
      CASE_COLLAR_EDGE: return "collar_edge_and_min_width";
      CASE_STALENESS: return "staleness_threshold";
      CASE_NOTIONAL_LIMIT: return "order_notional_limit_headroom";
      CASE_QUANTITY_LIMIT: return "quantity_maximum_and_floor";
      CASE_LOT: return "lot_divisibility_host_fields";
      CASE_TICK: return "tick_divisibility_host_fields";
      CASE_TICK_BAND: return "tick_band_selection";
      CASE_CHECK_ORDER_LOW: return "check_order_low";
      CASE_RESET: return "reset_in_flight";
      CASE_MULTIPLIER_CORNERS: return "multiplier_corner_operands";
      CASE_RANDOM: return "random_mixed";
      default: return "unknown";
    endcase
  endfunction

  // DUT
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  arith_in_t     operands;
  arith_limits_t limits;
  arith_out_t    result;

  wptr_arith dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .decision_arith_operands_s7(operands),
      .account_arith_limits_s10  (limits),
      .arith_decision_result_s19 (result)
  );

  always #(CLOCK_HALF_PERIOD) clk = ~clk;

  // WATCHDOG
  int cycles_run = 0;

  always @(posedge clk) begin
    cycles_run <= cycles_run + 1;
    if (cycles_run > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycles_run);
    end
  end

  // RANDOM HELPERS
  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [63:0] random_bits(int bits);
    logic [63:0] word;
    word = random_word();
    return (bits >= 64) ? word : word & ((64'd1 << bits) - 64'd1);
  endfunction

  function automatic logic [63:0] random_range(logic [63:0] low, logic [63:0] high);
    logic [63:0] span;
    span = high - low + 64'd1;
    return (span == '0) ? random_word() : low + (random_word() % span);
  endfunction

  function automatic arith_in_t random_operands();
    logic [$bits(arith_in_t)-1:0] bits;
    for (int index = 0; index < $bits(arith_in_t); index++) begin
      bits[index] = 1'($urandom);
    end
    return arith_in_t'(bits);
  endfunction

  function automatic arith_limits_t random_limits();
    logic [$bits(arith_limits_t)-1:0] bits;
    for (int index = 0; index < $bits(arith_limits_t); index++) begin
      bits[index] = 1'($urandom);
    end
    return arith_limits_t'(bits);
  endfunction

  function automatic logic [63:0] power_of_ten(int exponent);
    logic [63:0] value = 64'd1;
    for (int index = 0; index < exponent; index++) begin
      value = value * 64'd10;
    end
    return value;
  endfunction

  function automatic m9_t make_m9(logic [MULTIPLIER_W-1:0] multiplier, int exponent);
    return m9_t'(64'(multiplier) * power_of_ten(exponent + 9));
  endfunction

  // HOST ENCODING OF A SIZE
  typedef struct packed {
    logic [5:0]  shift;
    logic [63:0] inverse;
    logic [63:0] bound;
  } host_size_t;

  function automatic host_size_t host_size(logic [63:0] size);
    host_size_t fields;
    logic [63:0] odd;
    if (size == '0) begin
      $fatal(1, "host size of zero");
    end
    fields.shift = '0;
    odd = size;
    while (!odd[0]) begin
      odd = odd >> 1;
      fields.shift = fields.shift + 6'd1;
    end
    // Newton steps double the correct low bits of the inverse
    fields.inverse = odd;
    for (int step = 0; step < 6; step++) begin
      fields.inverse = fields.inverse * (64'd2 - odd * fields.inverse);
    end
    if (odd * fields.inverse != 64'd1) begin
      $fatal(1, "no inverse for %0d", odd);
    end
    fields.bound = WORD_ONES / odd;
    return fields;
  endfunction

  function automatic logic [63:0] random_size(int max_bits);
    int bits;
    case ($urandom_range(
        0, 4
    ))
      0: return 64'd1;
      1: return 64'd1 << $urandom_range(0, max_bits - 1);
      2: return random_range(64'd2, 64'd999) | 64'd1;
      3: begin
        bits = $urandom_range(2, max_bits - 8);
        return (random_bits(bits) | 64'd1) << $urandom_range(0, 6);
      end
      default: return random_range(64'd1, 64'd10_000);
    endcase
  endfunction

  function automatic tick_band_t tick_band_for(price_t floor, logic [63:0] size);
    host_size_t fields;
    fields = host_size(size);
    return
    '{
        floor: floor,
        tick_inverse: fields.inverse,
        tick_bound: fields.bound,
        tick_shift: fields.shift
    }
    ;
  endfunction

  function automatic tick_table_t uniform_table(logic [63:0] size);
    tick_table_t table_entries;
    for (int band = 0; band < TICK_BANDS; band++) begin
      table_entries[band] = tick_band_for(PRICE_MIN, size);
    end
    return table_entries;
  endfunction

  // STIMULUS
  typedef struct {
    arith_in_t     operands;
    arith_limits_t limits;
    int            group;
    int            reset_cycles;  // hold reset for this many cycles instead
  } stimulus_t;

  stimulus_t plan   [    $];
  int        planned[CASES] = '{default: 0};

  function automatic stimulus_t base_stimulus(int group);
    stimulus_t  stimulus;
    host_size_t lot;
    lot = host_size(64'd1);
    stimulus.operands = '0;
    stimulus.operands.valid = 1'b1;
    stimulus.operands.check_order = 1'b1;
    stimulus.operands.a_price = 64'sd1_000_000;
    stimulus.operands.a_quantity = 40'd100;
    stimulus.operands.b_price = -64'sd250_000;
    stimulus.operands.b_quantity = 40'd7;
    stimulus.operands.m9 = make_m9(32'd1, 0);
    stimulus.operands.b_m9 = make_m9(32'd3, -2);
    stimulus.operands.order_quantity = 40'd100;
    stimulus.operands.quantity_floor = 40'd0;
    stimulus.operands.instrument_max_quantity = 40'd1_000_000;
    stimulus.operands.tick_table = uniform_table(64'd1);
    stimulus.operands.lot_inverse = lot.inverse;
    stimulus.operands.lot_bound = lot.bound;
    stimulus.operands.lot_shift = lot.shift;
    stimulus.operands.collar_bp = 16'd500;
    stimulus.operands.collar_min_width = 64'd0;
    stimulus.operands.stale_threshold = 32'd1_000_000;
    stimulus.operands.reference_price = '{valid: 1'b1, price: 64'sd1_000_000, arrival: 64'd5000};
    stimulus.operands.ptp = 64'd6000;
    stimulus.limits = random_limits();
    stimulus.limits.account.max_order_quantity = 40'd1_000_000;
    stimulus.limits.group.max_order_quantity = 40'd1_000_000;
    stimulus.limits.firm.max_order_quantity = 40'd1_000_000;
    stimulus.limits.account.max_order_notional = LIMIT_MAX;
    stimulus.limits.group.max_order_notional = LIMIT_MAX;
    stimulus.limits.firm.max_order_notional = LIMIT_MAX;
    stimulus.group = group;
    stimulus.reset_cycles = 0;
    return stimulus;
  endfunction

  // A directed case that misses its own edge is a testbench fault
  function automatic void expect_reason(stimulus_t stimulus, reason_e code, bit raised,
                                        string what);
    arith_out_t expected;
    expected = expected_result(stimulus.operands, stimulus.limits);
    if (expected.reasons[int'(code)] != raised) begin
      $fatal(1, "stimulus fault in %s (%s): model gives reason %0d = %0b, intended %0b",
             case_label(stimulus.group), what, code, expected.reasons[int'(code)], raised);
    end
  endfunction

  function automatic void add(stimulus_t stimulus);
    plan.push_back(stimulus);
    planned[stimulus.group]++;
  endfunction

  // NOTIONAL EDGE
  // (2^128 - 1) x 10^5 splits into |price| = (2^64+1)/274177 x 65537,
  // quantity = 6700417 x 641 x 17 and m9 = 274177 x 257 x 15 x 10^5.
  // One more notional unit needs an odd m9 above 2^41, so the nearest
  // achievable neighbours are one price unit away.
  function automatic void plan_notional_edge();
    stimulus_t        stimulus;
    logic      [63:0] edge_magnitude;
    quantity_t        edge_quantity;
    m9_t              edge_m9;
    edge_magnitude = 64'd67280421310721 * 64'd65537;
    edge_quantity = 40'(64'd6700417 * 64'd641 * 64'd17);
    edge_m9 = make_m9(32'(64'd274177 * 64'd257 * 64'd15), -4);
    if (notional(price_t'(-edge_magnitude), edge_quantity, edge_m9) != OVERFLOW_EDGE) begin
      $fatal(1, "edge operands miss (2^128 - 1) x 10^5");
    end
    for (int negative = 1; negative >= 0; negative--) begin
      for (int step = -1; step <= 1; step++) begin
        stimulus = base_stimulus(CASE_NOTIONAL_EDGE);
        stimulus.operands.a_price = price_t'(edge_magnitude + 64'(step));
        if (negative != 0) begin
          stimulus.operands.a_price = -stimulus.operands.a_price;
        end
        stimulus.operands.a_quantity = edge_quantity;
        stimulus.operands.b_price = stimulus.operands.a_price;
        stimulus.operands.b_quantity = edge_quantity;
        stimulus.operands.m9 = edge_m9;
        stimulus.operands.reference_price.price = stimulus.operands.a_price;
        expect_reason(stimulus, REASON_NOTIONAL_OVERFLOW, step > 0, "overflow edge");
        add(stimulus);
      end
    end
  endfunction

  // EXPONENTS
  function automatic void plan_exponent_sweep();
    stimulus_t                    stimulus;
    logic      [MULTIPLIER_W-1:0] multiplier;
    for (int exponent = -9; exponent <= 0; exponent++) begin
      for (int variant = 0; variant < 4; variant++) begin
        stimulus = base_stimulus(CASE_EXPONENT_SWEEP);
        case (variant)
          0: multiplier = 32'd1;
          1: multiplier = '1;
          default: multiplier = $urandom;
        endcase
        stimulus.operands.m9 = make_m9(multiplier, exponent);
        stimulus.operands.a_price = price_t'(random_word());
        stimulus.operands.a_quantity = quantity_t'(random_word());
        stimulus.operands.b_price = price_t'(random_bits(40));
        stimulus.operands.b_quantity = quantity_t'(random_bits(20));
        if (variant[0]) begin
          stimulus.operands.b_price = -stimulus.operands.b_price;
        end
        stimulus.operands.reference_price.price = stimulus.operands.a_price;
        add(stimulus);
      end
    end
  endfunction

  // MAXIMUM OPERANDS
  function automatic void plan_maximum_operands();
    stimulus_t stimulus;
    for (int variant = 0; variant < 4; variant++) begin
      stimulus = base_stimulus(CASE_MAXIMUM_OPERANDS);
      stimulus.operands.a_price = variant[0] ? PRICE_MAX : PRICE_MIN;
      stimulus.operands.b_price = variant[0] ? PRICE_MIN : PRICE_MAX;
      stimulus.operands.a_quantity = QUANTITY_MAX;
      stimulus.operands.b_quantity = variant[1] ? 40'd0 : QUANTITY_MAX;
      stimulus.operands.m9 = make_m9('1, 0);
      stimulus.operands.reference_price.price = stimulus.operands.a_price;
      expect_reason(stimulus, REASON_NOTIONAL_OVERFLOW, 1'b1, "maximum notional");
      add(stimulus);
    end
  endfunction

  // COLLAR
  function automatic void plan_collar_edge();
    stimulus_t stimulus;
    longint    scale;
    longint    reference;
    longint    distance;
    int        bp;
    for (int draw = 0; draw < 3; draw++) begin
      for (int negative = 0; negative < 2; negative++) begin
        for (int below = 0; below < 2; below++) begin
          for (int delta = -1; delta <= 1; delta++) begin
            // |r| x bp = 10^4 x scale x bp, so the edge distance is scale x bp
            scale = longint'($urandom_range(1, 1_000_000_000));
            bp = $urandom_range(1, 65535);
            reference = (negative != 0) ? -10_000 * scale : 10_000 * scale;
            distance = scale * longint'(bp) + longint'(delta);
            stimulus = base_stimulus(CASE_COLLAR_EDGE);
            stimulus.operands.reference_price.price = reference;
            stimulus.operands.collar_bp = 16'(bp);
            stimulus.operands.a_price = (below != 0) ? reference - distance : reference + distance;
            expect_reason(stimulus, REASON_COLLAR, delta > 0, "bp edge");
            add(stimulus);
          end
        end
      end
    end

    // minimum width decides, the bp term is far below it
    for (int negative = 0; negative < 2; negative++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        distance = longint'($urandom_range(1_000_000, 2_000_000));
        reference = (negative != 0) ? -64'sd100_000_000 : 64'sd100_000_000;
        stimulus = base_stimulus(CASE_COLLAR_EDGE);
        stimulus.operands.reference_price.price = reference;
        stimulus.operands.collar_bp = 16'd1;
        stimulus.operands.collar_min_width = distance;
        stimulus.operands.a_price = reference + distance + longint'(delta);
        expect_reason(stimulus, REASON_COLLAR, delta > 0, "minimum width edge");
        add(stimulus);
      end
    end

    // zero reference, widest distance, no reference
    stimulus = base_stimulus(CASE_COLLAR_EDGE);
    stimulus.operands.reference_price.price = 64'sd0;
    stimulus.operands.a_price = 64'sd0;
    expect_reason(stimulus, REASON_COLLAR, 1'b0, "zero reference, zero distance");
    add(stimulus);
    stimulus.operands.a_price = -64'sd1;
    expect_reason(stimulus, REASON_COLLAR, 1'b1, "zero reference, one unit");
    add(stimulus);
    stimulus = base_stimulus(CASE_COLLAR_EDGE);
    stimulus.operands.reference_price.price = PRICE_MIN;
    stimulus.operands.a_price = PRICE_MAX;
    stimulus.operands.collar_bp = 16'd65535;
    expect_reason(stimulus, REASON_COLLAR, 1'b0, "widest distance inside");
    add(stimulus);
    stimulus.operands.collar_bp = 16'd10_000;
    expect_reason(stimulus, REASON_COLLAR, 1'b1, "widest distance outside");
    add(stimulus);
    stimulus.operands.collar_min_width = WORD_ONES;
    expect_reason(stimulus, REASON_COLLAR, 1'b0, "widest distance at the widest minimum");
    add(stimulus);
    stimulus.operands.reference_price.valid = 1'b0;
    stimulus.operands.collar_min_width = 64'd0;
    expect_reason(stimulus, REASON_COLLAR, 1'b0, "no reference");
    add(stimulus);
  endfunction

  // STALENESS
  function automatic void plan_staleness();
    stimulus_t stimulus;
    logic [31:0] threshold;
    logic [63:0] arrival;
    for (int variant = 0; variant < 5; variant++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        case (variant)
          0: begin
            threshold = $urandom;
            arrival   = random_word();
          end
          1: begin
            threshold = $urandom_range(10, 100_000);
            arrival   = -64'd3;  // age wraps through zero
          end
          2: begin
            threshold = 32'd0;
            arrival   = random_word();
          end
          3: begin
            threshold = '1;
            arrival   = random_word();
          end
          default: begin
            threshold = $urandom;
            arrival   = 64'(threshold) - 64'd1;
          end
        endcase
        stimulus = base_stimulus(CASE_STALENESS);
        stimulus.operands.stale_threshold = threshold;
        stimulus.operands.reference_price.arrival = arrival;
        stimulus.operands.ptp = arrival + 64'(threshold) + longint'(delta);
        expect_reason(stimulus, REASON_STALE_REFERENCE, delta > 0 || (threshold == 0 && delta < 0),
                      "threshold edge");
        add(stimulus);
      end
    end
    stimulus = base_stimulus(CASE_STALENESS);
    stimulus.operands.reference_price.valid = 1'b0;
    stimulus.operands.ptp = stimulus.operands.reference_price.arrival;
    expect_reason(stimulus, REASON_STALE_REFERENCE, 1'b1, "invalid reference");
    add(stimulus);
  endfunction

  // ORDER NOTIONAL LIMITS
  // (2^96 - 1) x 10^5 splits into |price| = 22253377 x 65537 x 673 x 257,
  // quantity = 241 x 193 x 97 x 17 and m9 = 13 x 7 x 5 x 9 x 10^5.
  function automatic void set_level_limit(inout stimulus_t stimulus, input int level,
                                          input limit_t limit);
    case (level)
      0: stimulus.limits.account.max_order_notional = limit;
      1: stimulus.limits.group.max_order_notional = limit;
      default: stimulus.limits.firm.max_order_notional = limit;
    endcase
  endfunction

  function automatic void plan_notional_limit();
    stimulus_t stimulus;
    wide_t     notional_a;
    wide_t     headroom;
    for (int draw = 0; draw < 3; draw++) begin
      for (int level = 0; level < 3; level++) begin
        for (int delta = -1; delta <= 1; delta++) begin
          stimulus = base_stimulus(CASE_NOTIONAL_LIMIT);
          stimulus.operands.a_price = price_t'(random_range(64'd1, 64'd1 << 30));
          if (draw[0]) begin
            stimulus.operands.a_price = -stimulus.operands.a_price;
          end
          stimulus.operands.a_quantity = quantity_t'(random_range(64'd1, 64'd1 << 20));
          stimulus.operands.m9 =
              make_m9(32'(random_range(64'd1, 64'd1 << 20)), int'($urandom_range(0, 4)) - 4);
          stimulus.operands.reference_price.price = stimulus.operands.a_price;
          notional_a = notional(stimulus.operands.a_price, stimulus.operands.a_quantity,
                                stimulus.operands.m9);
          headroom = notional_a / TEN_5;
          if (headroom * TEN_5 != notional_a) begin
            $fatal(1, "limit case notional not a multiple of 10^5");
          end
          set_level_limit(stimulus, level, limit_t'(headroom + wide_t'(signed'(delta))));
          expect_reason(stimulus, REASON_ORDER_NOTIONAL_LIMIT, delta < 0, "limit headroom");
          add(stimulus);
        end
      end
    end

    for (int step = -1; step <= 1; step++) begin
      stimulus = base_stimulus(CASE_NOTIONAL_LIMIT);
      stimulus.operands.a_price = -price_t'(64'd22253377 * 64'd65537 * 64'd673 * 64'd257 +
                                            longint'(step));
      stimulus.operands.a_quantity = 40'(64'd241 * 64'd193 * 64'd97 * 64'd17);
      stimulus.operands.m9 = make_m9(32'd4095, -4);
      stimulus.operands.reference_price.price = stimulus.operands.a_price;
      if (step == 0 && notional(
              stimulus.operands.a_price, stimulus.operands.a_quantity, stimulus.operands.m9
          ) != wide_t'(LIMIT_MAX) * TEN_5) begin
        $fatal(1, "limit edge operands miss (2^96 - 1) x 10^5");
      end
      expect_reason(stimulus, REASON_ORDER_NOTIONAL_LIMIT, step > 0, "widest limit");
      add(stimulus);
    end

    stimulus = base_stimulus(CASE_NOTIONAL_LIMIT);
    stimulus.operands.a_quantity = 40'd0;
    set_level_limit(stimulus, 1, '0);
    expect_reason(stimulus, REASON_ORDER_NOTIONAL_LIMIT, 1'b0, "zero limit, zero notional");
    add(stimulus);
    stimulus.operands.a_quantity = 40'd1;
    stimulus.operands.a_price = 64'sd1;
    stimulus.operands.m9 = make_m9(32'd1, -9);
    expect_reason(stimulus, REASON_ORDER_NOTIONAL_LIMIT, 1'b1, "zero limit, smallest notional");
    add(stimulus);
  endfunction

  // QUANTITY LIMITS
  function automatic void plan_quantity_limit();
    stimulus_t stimulus;
    quantity_t quantity;
    quantity_t bound;
    for (int which = 0; which < 5; which++) begin
      for (int delta = -1; delta <= 1; delta++) begin
        quantity = quantity_t'(random_range(64'd2, 64'(QUANTITY_MAX) - 64'd2));
        bound = quantity + quantity_t'(delta);
        stimulus = base_stimulus(CASE_QUANTITY_LIMIT);
        stimulus.operands.order_quantity = quantity;
        stimulus.operands.instrument_max_quantity = QUANTITY_MAX;
        stimulus.limits.account.max_order_quantity = QUANTITY_MAX;
        stimulus.limits.group.max_order_quantity = QUANTITY_MAX;
        stimulus.limits.firm.max_order_quantity = QUANTITY_MAX;
        case (which)
          0: stimulus.operands.instrument_max_quantity = bound;
          1: stimulus.limits.account.max_order_quantity = bound;
          2: stimulus.limits.group.max_order_quantity = bound;
          3: stimulus.limits.firm.max_order_quantity = bound;
          default: stimulus.operands.quantity_floor = bound;
        endcase
        expect_reason(stimulus, REASON_QUANTITY_LIMIT, (which == 4) ? delta >= 0 : delta < 0,
                      "quantity bound");
        add(stimulus);
      end
    end
    stimulus = base_stimulus(CASE_QUANTITY_LIMIT);
    stimulus.operands.order_quantity = QUANTITY_MAX;
    stimulus.operands.quantity_floor = QUANTITY_MAX - 40'd1;
    stimulus.operands.instrument_max_quantity = QUANTITY_MAX;
    stimulus.limits.account.max_order_quantity = QUANTITY_MAX;
    stimulus.limits.group.max_order_quantity = QUANTITY_MAX;
    stimulus.limits.firm.max_order_quantity = QUANTITY_MAX;
    expect_reason(stimulus, REASON_QUANTITY_LIMIT, 1'b0, "largest quantity");
    add(stimulus);
    stimulus = base_stimulus(CASE_QUANTITY_LIMIT);
    stimulus.operands.order_quantity = 40'd0;
    expect_reason(stimulus, REASON_QUANTITY_LIMIT, 1'b1, "zero quantity at zero floor");
    add(stimulus);
  endfunction

  // LOT
  function automatic void plan_lot();
    stimulus_t stimulus;
    host_size_t fields;
    logic [63:0] size;
    logic [63:0] value;
    for (int draw = 0; draw < 24; draw++) begin
      case (draw % 6)
        0: size = 64'd1;
        1: size = 64'd1 << $urandom_range(1, 39);
        2: size = random_range(64'd3, 64'd65_535) | 64'd1;
        3: size = random_bits(35) | 64'd1;
        4: size = (random_range(64'd3, 64'd4095) | 64'd1) << $urandom_range(1, 20);
        default: size = random_range(64'd2, 64'd1_000_000);
      endcase
      fields = host_size(size);
      for (int variant = 0; variant < 4; variant++) begin
        case (variant)
          0: value = 64'd0;
          1: value = size * random_range(64'd1, 64'(QUANTITY_MAX) / size);
          2: value = size * (64'(QUANTITY_MAX) / size);
          default:
          value = size * random_range(64'd0, 64'(QUANTITY_MAX) / size - 64'd1) +
              random_range(64'd1, size - 64'd1);
        endcase
        if (variant == 3 && size == 64'd1) begin
          continue;
        end
        stimulus = base_stimulus(CASE_LOT);
        stimulus.operands.order_quantity = quantity_t'(value);
        stimulus.operands.instrument_max_quantity = QUANTITY_MAX;
        stimulus.limits.account.max_order_quantity = QUANTITY_MAX;
        stimulus.limits.group.max_order_quantity = QUANTITY_MAX;
        stimulus.limits.firm.max_order_quantity = QUANTITY_MAX;
        stimulus.operands.lot_shift = fields.shift;
        stimulus.operands.lot_inverse = fields.inverse;
        stimulus.operands.lot_bound = fields.bound;
        if (divisible(
                value, fields.shift, fields.inverse, fields.bound
            ) != (value % size == 0)) begin
          $fatal(1, "host encoding of lot %0d disagrees with %0d mod size", size, value);
        end
        expect_reason(stimulus, REASON_LOT, value % size != 0, "lot multiple");
        add(stimulus);
      end
    end
  endfunction

  // TICK
  function automatic void plan_tick();
    stimulus_t         stimulus;
    host_size_t        fields;
    logic       [63:0] size;
    logic       [63:0] value;
    logic       [63:0] limit;
    bit                negative;
    for (int draw = 0; draw < 28; draw++) begin
      case (draw % 7)
        0: size = 64'd1;
        1: size = 64'd1 << $urandom_range(1, 62);
        2: size = 64'd1 << 63;
        3: size = random_range(64'd3, 64'd65_535) | 64'd1;
        4: size = random_bits(40) | 64'd1;
        5: size = (random_bits(30) | 64'd1) << $urandom_range(1, 30);
        default: size = random_range(64'd2, 64'd100_000);
      endcase
      fields = host_size(size);
      for (int variant = 0; variant < 4; variant++) begin
        negative = variant[0];
        // |-2^63| is allowed, 2^63 is not
        limit = negative ? (64'd1 << 63) : (64'd1 << 63) - 64'd1;
        if (variant < 2) begin
          value = size * random_range(64'd0, limit / size);
        end else begin
          if (size == 64'd1 || size > limit) begin
            continue;
          end
          value = size * random_range(64'd0, limit / size - 64'd1) +
              random_range(64'd1, size - 64'd1);
        end
        stimulus = base_stimulus(CASE_TICK);
        for (int band = 0; band < TICK_BANDS - 1; band++) begin
          stimulus.operands.tick_table[band] =
              tick_band_for(PRICE_MIN, random_range(64'd2, 64'd1 << 40));
        end
        stimulus.operands.tick_table[TICK_BANDS-1] = tick_band_for(PRICE_MIN, size);
        stimulus.operands.a_price = negative ? -price_t'(value) : price_t'(value);
        stimulus.operands.reference_price.price = stimulus.operands.a_price;
        if (divisible(
                value, fields.shift, fields.inverse, fields.bound
            ) != (value % size == 0)) begin
          $fatal(1, "host encoding of tick %0d disagrees with %0d mod size", size, value);
        end
        expect_reason(stimulus, REASON_TICK, value % size != 0, "tick multiple");
        add(stimulus);
      end
    end
  endfunction

  // TICK BANDS
  // The built-in sort of this simulator treats signed floors as unsigned
  function automatic void sort_floors(inout price_t floors[TICK_BANDS]);
    price_t held;
    for (int outer = 1; outer < TICK_BANDS; outer++) begin
      for (int inner = outer; inner > 0 && floors[inner-1] > floors[inner]; inner--) begin
        held = floors[inner];
        floors[inner] = floors[inner-1];
        floors[inner-1] = held;
      end
    end
  endfunction

  // Only the intended band has tick size 1, every other band has a size
  // that cannot divide the price, so a wrong band shows as a tick reason.
  function automatic void plan_tick_band();
    stimulus_t        stimulus;
    price_t           floors          [TICK_BANDS];
    price_t           price;
    logic      [63:0] price_magnitude;
    int               intended;
    for (int draw = 0; draw < 4; draw++) begin
      for (int band = 0; band < TICK_BANDS; band++) begin
        floors[band] = price_t'(random_word());
      end
      sort_floors(floors);
      if (draw == 0) begin
        floors[0] = PRICE_MIN;
      end
      for (int band = 0; band < TICK_BANDS; band++) begin
        for (int below = 0; below < 2; below++) begin
          if (draw == 0 && band == 0 && below != 0) begin
            continue;
          end
          price = floors[band] - price_t'(below);
          intended = band - below;
          while (intended >= 0 && floors[intended] > price) begin
            intended--;
          end
          price_magnitude = (price < 0) ? 64'(-price) : 64'(price);
          if (price_magnitude == '0) begin
            continue;
          end
          stimulus = base_stimulus(CASE_TICK_BAND);
          for (int entry = 0; entry < TICK_BANDS; entry++) begin
            stimulus.operands.tick_table[entry] =
                tick_band_for(floors[entry], (entry == intended) ? 64'd1 : price_magnitude + 64'd1);
          end
          stimulus.operands.a_price = price;
          stimulus.operands.reference_price.price = price;
          if (tick_band(price, stimulus.operands.tick_table) != intended) begin
            $fatal(1, "tick band stimulus picks the wrong band");
          end
          expect_reason(stimulus, REASON_TICK, intended < 0, "band floor");
          add(stimulus);
        end
      end
    end
  endfunction

  // MULTIPLIER CORNERS
  // Every product operand runs through zero, one, a power of two, all ones,
  // the top bit alone and alternating bits. The alternating patterns make
  // every Booth digit negative or positive at once.
  localparam int CORNER_PATTERNS = 9;

  function automatic logic [63:0] corner_word(int pattern, int bits);
    logic [63:0] mask;
    mask = (bits >= 64) ? WORD_ONES : (64'd1 << bits) - 64'd1;
    case (pattern)
      0: return '0;
      1: return 64'd1;
      2: return 64'd1 << $urandom_range(0, bits - 1);
      3: return mask;
      4: return 64'h5555_5555_5555_5555 & mask;
      5: return 64'haaaa_aaaa_aaaa_aaaa & mask;
      6: return 64'd1 << (bits - 1);
      7: return mask ^ (64'd1 << $urandom_range(0, bits - 1));
      default: return random_word() & mask;
    endcase
  endfunction

  function automatic void plan_multiplier_corners();
    stimulus_t stimulus;
    int        rotated;
    for (int price_pattern = 0; price_pattern < CORNER_PATTERNS; price_pattern++) begin
      for (int quantity_pattern = 0; quantity_pattern < CORNER_PATTERNS; quantity_pattern++) begin
        for (int m9_pattern = 0; m9_pattern < CORNER_PATTERNS; m9_pattern++) begin
          rotated = (price_pattern + quantity_pattern + m9_pattern) % CORNER_PATTERNS;
          stimulus = base_stimulus(CASE_MULTIPLIER_CORNERS);
          stimulus.operands.a_price = price_t'(corner_word(price_pattern, PRICE_W));
          stimulus.operands.a_quantity = quantity_t'(corner_word(quantity_pattern, QUANTITY_W));
          stimulus.operands.m9 = m9_t'(corner_word(m9_pattern, M9_W));
          stimulus.operands.b_price = -price_t'(corner_word(m9_pattern, PRICE_W));
          stimulus.operands.b_quantity = quantity_t'(corner_word(price_pattern, QUANTITY_W));
          stimulus.operands.b_m9 = m9_t'(corner_word(quantity_pattern, M9_W));

          // divisibility and collar products on the same patterns
          stimulus.operands.order_quantity = stimulus.operands.a_quantity;
          stimulus.operands.lot_inverse = corner_word(m9_pattern, 64);
          stimulus.operands.lot_bound = corner_word(rotated, 64);
          stimulus.operands.lot_shift = 6'(corner_word(price_pattern, 6));
          for (int band = 0; band < TICK_BANDS; band++) begin
            stimulus.operands.tick_table[band] = '{
                floor: PRICE_MIN,
                tick_inverse: corner_word(quantity_pattern, 64),
                tick_bound: corner_word(rotated, 64),
                tick_shift: 6'(corner_word(m9_pattern, 6))
            };
          end
          stimulus.operands.reference_price.price = price_t'(corner_word(rotated, PRICE_W));
          stimulus.operands.collar_bp = COLLAR_BP_W'(corner_word(quantity_pattern, COLLAR_BP_W));
          add(stimulus);
        end
      end
    end
  endfunction

  // RANDOM OPERANDS
  function automatic price_t random_price();
    case ($urandom_range(
        0, 6
    ))
      0, 1: return price_t'(random_word());
      2: return price_t'(random_bits(20)) - price_t'(64'd1 << 19);
      3: return PRICE_MIN + price_t'(random_bits(12));
      4: return PRICE_MAX - price_t'(random_bits(12));
      5: return 64'sd0;
      default: return price_t'(random_bits(41)) - price_t'(64'd1 << 40);
    endcase
  endfunction

  function automatic quantity_t random_quantity();
    case ($urandom_range(
        0, 5
    ))
      0, 1: return quantity_t'(random_word());
      2, 3: return quantity_t'(random_range(64'd0, 64'd1000));
      4: return QUANTITY_MAX;
      default: return quantity_t'(random_bits(20));
    endcase
  endfunction

  function automatic m9_t random_m9();
    logic [MULTIPLIER_W-1:0] multiplier;
    case ($urandom_range(
        0, 2
    ))
      0: multiplier = $urandom;
      1: multiplier = 32'(random_range(64'd1, 64'd1000));
      default: multiplier = '1;
    endcase
    if ($urandom_range(0, 9) == 0) begin
      return m9_t'(random_word());
    end
    return make_m9(multiplier, int'($urandom_range(0, 9)) - 9);
  endfunction

  function automatic quantity_t near_quantity(quantity_t quantity);
    case ($urandom_range(
        0, 4
    ))
      0, 1: return QUANTITY_MAX;
      2, 3: return quantity + quantity_t'($urandom_range(0, 4)) - 40'd2;
      default: return random_quantity();
    endcase
  endfunction

  function automatic limit_t near_limit(wide_t notional_a);
    wide_t headroom;
    headroom = notional_a / TEN_5;
    case ($urandom_range(
        0, 4
    ))
      0, 1: return LIMIT_MAX;
      2, 3: return limit_t'(headroom + wide_t'($urandom_range(0, 2)) - wide_t'(1));
      default: return limit_t'({$urandom, random_word()});
    endcase
  endfunction

  function automatic stimulus_t random_stimulus(int group);
    stimulus_t         stimulus;
    host_size_t        fields;
    logic       [63:0] size;
    logic       [63:0] age;
    price_t            floors     [TICK_BANDS];
    int                floor_mode;
    wide_t             notional_a;

    stimulus.group = group;
    stimulus.reset_cycles = 0;
    stimulus.operands = random_operands();
    stimulus.limits = random_limits();
    stimulus.operands.valid = 1'b1;
    stimulus.operands.check_order = $urandom_range(0, 9) != 0;
    stimulus.operands.a_price = random_price();
    stimulus.operands.b_price = random_price();
    stimulus.operands.a_quantity = random_quantity();
    stimulus.operands.b_quantity = random_quantity();
    stimulus.operands.m9 = random_m9();
    stimulus.operands.b_m9 = $urandom_range(0, 3) == 0 ? random_m9() : stimulus.operands.m9;

    // tick table, floors all at the minimum, sorted or scattered
    floor_mode = $urandom_range(0, 2);
    for (int band = 0; band < TICK_BANDS; band++) begin
      floors[band] = (floor_mode == 0) ? PRICE_MIN : random_price();
    end
    if (floor_mode == 1) begin
      sort_floors(floors);
    end
    for (int band = 0; band < TICK_BANDS; band++) begin
      if ($urandom_range(0, 3) == 0) begin
        stimulus.operands.tick_table[band].floor = floors[band];
      end else begin
        stimulus.operands.tick_table[band] = tick_band_for(floors[band], random_size(40));
      end
    end
    if (floor_mode == 0 && $urandom_range(0, 1) == 0) begin
      size = random_size(40);
      stimulus.operands.tick_table[TICK_BANDS-1] = tick_band_for(PRICE_MIN, size);
      stimulus.operands.a_price = price_t'(size * random_range(64'd0, (64'd1 << 62) / size));
      if ($urandom_range(0, 1) == 0) begin
        stimulus.operands.a_price = -stimulus.operands.a_price;
      end
    end

    // lot
    stimulus.operands.order_quantity = random_quantity();
    if ($urandom_range(0, 3) != 0) begin
      size = random_size(30);
      fields = host_size(size);
      stimulus.operands.lot_shift = fields.shift;
      stimulus.operands.lot_inverse = fields.inverse;
      stimulus.operands.lot_bound = fields.bound;
      if ($urandom_range(0, 1) == 0) begin
        stimulus.operands.order_quantity =
            quantity_t'(size * random_range(64'd0, 64'(QUANTITY_MAX) / size));
      end
    end

    // quantities
    case ($urandom_range(
        0, 3
    ))
      0, 1: stimulus.operands.quantity_floor = '0;
      2:
      stimulus.operands.quantity_floor = stimulus.operands.order_quantity +
          quantity_t'($urandom_range(0, 2)) - 40'd1;
      default: stimulus.operands.quantity_floor = random_quantity();
    endcase
    stimulus.operands.instrument_max_quantity = near_quantity(stimulus.operands.order_quantity);
    stimulus.limits.account.max_order_quantity = near_quantity(stimulus.operands.order_quantity);
    stimulus.limits.group.max_order_quantity = near_quantity(stimulus.operands.order_quantity);
    stimulus.limits.firm.max_order_quantity = near_quantity(stimulus.operands.order_quantity);

    // reference
    stimulus.operands.reference_price.valid = $urandom_range(0, 19) != 0;
    case ($urandom_range(
        0, 3
    ))
      0, 1:
      stimulus.operands.reference_price.price =
          stimulus.operands.a_price + price_t'(random_bits(17)) - price_t'(64'd1 << 16);
      2: stimulus.operands.reference_price.price = random_price();
      default: stimulus.operands.reference_price.price = stimulus.operands.a_price;
    endcase
    case ($urandom_range(
        0, 3
    ))
      0, 1: stimulus.operands.collar_min_width = '0;
      2: stimulus.operands.collar_min_width = random_bits(16);
      default: stimulus.operands.collar_min_width = random_word();
    endcase
    stimulus.operands.collar_bp = ($urandom_range(0, 1) == 0) ? 16'($urandom_range(0, 20)) :
        16'($urandom);
    stimulus.operands.stale_threshold = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 1000) :
        $urandom;
    if ($urandom_range(0, 3) != 0) begin
      age = 64'(stimulus.operands.stale_threshold) + 64'($urandom_range(0, 4)) - 64'd2;
      stimulus.operands.reference_price.arrival = stimulus.operands.ptp - age;
    end

    // notional limits
    notional_a =
        notional(stimulus.operands.a_price, stimulus.operands.a_quantity, stimulus.operands.m9);
    stimulus.limits.account.max_order_notional = near_limit(notional_a);
    stimulus.limits.group.max_order_notional = near_limit(notional_a);
    stimulus.limits.firm.max_order_notional = near_limit(notional_a);
    return stimulus;
  endfunction

  function automatic int reason_count(arith_out_t expected);
    int count = 0;
    for (int code = 1; code <= REASONS; code++) begin
      count += int'(expected.reasons[code]);
    end
    return count;
  endfunction

  function automatic void plan_check_order_low();
    stimulus_t  stimulus;
    arith_out_t expected;
    int         added = 0;
    while (added < 24) begin
      stimulus = random_stimulus(CASE_CHECK_ORDER_LOW);
      stimulus.operands.check_order = 1'b1;
      expected = expected_result(stimulus.operands, stimulus.limits);
      if (reason_count(expected) >= 2) begin
        stimulus.operands.check_order = 1'b0;
        add(stimulus);
        added++;
      end
    end
  endfunction

  function automatic void plan_reset();
    stimulus_t stimulus;
    for (int index = 0; index < 20; index++) begin
      add(random_stimulus(CASE_RESET));
    end
    stimulus = base_stimulus(CASE_RESET);
    stimulus.reset_cycles = 3;
    plan.push_back(stimulus);
    for (int index = 0; index < 20; index++) begin
      add(random_stimulus(CASE_RESET));
    end
  endfunction

  // DRIVER AND SCOREBOARD
  typedef struct {
    bit         valid;
    arith_out_t expected;
    int         group;
    longint     cycle;
  } pending_t;

  pending_t      pending      [        $];
  arith_limits_t limits_line  [        $];
  longint        cycle = 0;
  longint        checks = 0;
  int            checked      [    CASES];
  int            random_raised[REASONS+1];
  int            random_clear [REASONS+1];

  task automatic compare_result();
    pending_t entry;
    if (pending.size() < ARITH_LATENCY) begin
      checks++;
      if (result.valid !== 1'b0) begin
        $fatal(1, "cycle %0d: result valid with nothing in flight", cycle);
      end
      return;
    end
    entry = pending.pop_front();
    checks++;
    if (result.valid !== entry.valid) begin
      $fatal(1, "cycle %0d: result valid %0b, expected %0b for the operands of cycle %0d (%s)",
             cycle, result.valid, entry.valid, entry.cycle, case_label(entry.group));
    end
    if (!entry.valid) begin
      return;
    end
    checks += 3;
    checked[entry.group]++;
    if (result.notional_a !== entry.expected.notional_a) begin
      $fatal(1, "cycle %0d (%s): notional_a %h, expected %h", entry.cycle, case_label(entry.group),
             result.notional_a, entry.expected.notional_a);
    end
    if (result.notional_b !== entry.expected.notional_b) begin
      $fatal(1, "cycle %0d (%s): notional_b %h, expected %h", entry.cycle, case_label(entry.group),
             result.notional_b, entry.expected.notional_b);
    end
    if (result.reasons !== entry.expected.reasons) begin
      $fatal(1, "cycle %0d (%s): reasons %b, expected %b", entry.cycle, case_label(entry.group),
             result.reasons, entry.expected.reasons);
    end
    if (entry.group == CASE_RANDOM) begin
      foreach (ARITH_CODES[index]) begin
        if (entry.expected.reasons[ARITH_CODES[index]]) begin
          random_raised[ARITH_CODES[index]]++;
        end else begin
          random_clear[ARITH_CODES[index]]++;
        end
      end
    end
  endtask

  task automatic drive_cycle(stimulus_t stimulus, bit active, bit reset_low);
    pending_t      entry;
    arith_in_t     driven;
    arith_limits_t driven_limits;
    @(negedge clk);
    compare_result();

    // reset empties the pipeline at once
    if (reset_low) begin
      rst_n = 1'b0;
      foreach (pending[index]) begin
        pending[index].valid = 1'b0;
      end
    end else begin
      rst_n = 1'b1;
    end

    driven = random_operands();
    driven.valid = 1'b0;
    driven_limits = random_limits();
    if (active) begin
      driven = stimulus.operands;
      driven_limits = stimulus.limits;
    end else if (reset_low) begin
      driven.valid = 1'b1;
    end
    operands = driven;
    limits_line.push_back(driven_limits);
    limits = (limits_line.size() > ARITH_LIMITS_DELAY) ? limits_line.pop_front() : random_limits();

    entry.valid = active && !reset_low;
    entry.expected = entry.valid ? expected_result(driven, driven_limits) : '0;
    entry.group = stimulus.group;
    entry.cycle = cycle;
    pending.push_back(entry);
    cycle++;
  endtask

  // SEQUENCE
  int unsigned seed;

  initial begin
    stimulus_t idle;

    if ($value$plusargs("verilator+seed+%d", seed)) begin
      $display("seed %0d", seed);
    end

    plan_notional_edge();
    plan_exponent_sweep();
    plan_maximum_operands();
    plan_collar_edge();
    plan_staleness();
    plan_notional_limit();
    plan_quantity_limit();
    plan_lot();
    plan_tick();
    plan_tick_band();
    plan_check_order_low();
    plan_reset();
    plan_multiplier_corners();
    for (int index = 0; index < RANDOM_TRANSACTIONS; index++) begin
      add(random_stimulus(CASE_RANDOM));
    end
    for (int group = 0; group < CASES; group++) begin
      $display("CASE %s: %0d transactions planned", case_label(group), planned[group]);
    end

    idle = base_stimulus(CASE_RANDOM);
    operands = random_operands();
    operands.valid = 1'b0;
    limits = random_limits();
    for (int index = 0; index < 5; index++) begin
      drive_cycle(idle, 1'b0, 1'b1);
    end

    while (plan.size() != 0) begin
      stimulus_t next;
      if ($urandom_range(0, 9) == 0) begin
        drive_cycle(idle, 1'b0, 1'b0);
        continue;
      end
      next = plan.pop_front();
      if (next.reset_cycles != 0) begin
        $display("CASE %s: reset for %0d cycles with %0d in flight", case_label(next.group),
                 next.reset_cycles, pending.size());
        for (int index = 0; index < next.reset_cycles; index++) begin
          drive_cycle(next, 1'b0, 1'b1);
        end
        continue;
      end
      drive_cycle(next, 1'b1, 1'b0);
    end
    for (int index = 0; index < ARITH_LATENCY + 4; index++) begin
      drive_cycle(idle, 1'b0, 1'b0);
    end

    // SUMMARY
    for (int group = 0; group < CASES; group++) begin
      $display("CASE %s: %0d transactions checked", case_label(group), checked[group]);
      if (checked[group] == 0) begin
        $fatal(1, "case %s checked nothing", case_label(group));
      end
    end
    foreach (ARITH_CODES[index]) begin
      $display("random reason %0d: raised %0d, clear %0d", ARITH_CODES[index],
               random_raised[ARITH_CODES[index]], random_clear[ARITH_CODES[index]]);
      if (random_raised[ARITH_CODES[index]] < RANDOM_COVERAGE_MIN ||
          random_clear[ARITH_CODES[index]] < RANDOM_COVERAGE_MIN) begin
        $fatal(1, "random phase covers reason %0d too thinly", ARITH_CODES[index]);
      end
    end
    $display("%0d checks over %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
