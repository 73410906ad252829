// View after the transaction in stage 21 (D), should it commit.
module wptr_position_update
  import wptr_pkg::*;
  import wptr_position_pkg::*;
(
    input logic check_s21,
    input logic apply_s21,
    input position_op_t op_s21,
    input position_place_t place_s21,
    input position_view_t view_s21,  // after the transaction ahead
    input notional_t notional_delta_s21,
    input position_report_delta_t report_delta_s21,  // for the actual outcome ahead
    output position_view_t post_s21,
    output logic created_s21,
    output logic freed_s21,
    output logic way_write_s21,
    output logic [CHOICES-1:0] word_write_s21
);

  // PLACEMENT
  // Fewer used ways wins, table 0 on a tie, then the lowest free way.
  logic [CHOICES-1:0][POSITION_WAYS-1:0] used;
  logic [CHOICES-1:0][WAY_W:0] used_count;
  logic new_choice;
  logic [WAY_W-1:0] new_way;
  logic room;

  always_comb begin
    for (int choice = 0; choice < CHOICES; choice++) begin
      used[choice] = bucket_slots(view_s21.valid_words[choice], place_s21.buckets[choice]);
      used_count[choice] = '0;
      for (int way = 0; way < POSITION_WAYS; way++) begin
        used_count[choice] += (WAY_W + 1)'(used[choice][way]);
      end
    end

    new_choice = used_count[1] < used_count[0];
    new_way = '0;
    for (int way = POSITION_WAYS - 1; way >= 0; way--) begin
      if (!used[new_choice][way]) begin
        new_way = WAY_W'(way);
      end
    end
    room = !(&used[0] && &used[1]);
  end

  // ENTRY
  logic touches;
  logic present;
  logic signed [POSITION_W:0] quantity_change;
  logic signed [POSITION_W:0] net_change;
  position_amounts_t changed;
  logic all_zero;

  assign touches = check_s21 || apply_s21;
  assign created_s21 = touches && !view_s21.entry.found && room;
  assign present = view_s21.entry.found || created_s21;

  assign quantity_change = check_s21 ? (POSITION_W + 1)'($signed(
      {1'b0, op_s21.increase_quantity}
  )) : apply_s21 ? report_delta_s21.quantity_change : '0;
  assign net_change = apply_s21 ? op_s21.net_change : '0;

  always_comb begin
    changed = view_s21.entry.amounts;
    if (op_s21.side == SIDE_BUY) begin
      changed.open_buy = view_s21.entry.amounts.open_buy + quantity_change[POSITION_W-1:0];
    end else begin
      changed.open_sell = view_s21.entry.amounts.open_sell + quantity_change[POSITION_W-1:0];
    end
    changed.net = view_s21.entry.amounts.net + net_change[POSITION_W-1:0];
  end

  assign all_zero  = changed.open_buy == '0 && changed.open_sell == '0 && changed.net == '0;
  assign freed_s21 = apply_s21 && present && all_zero;

  // LEVEL SUMS
  // Clamped to 0 and 2^128 - 1. A check only adds.
  logic signed [LEVEL_DELTA_W-1:0] level_change;

  assign level_change = check_s21 ? LEVEL_DELTA_W'(notional_delta_s21) :
      apply_s21 ? report_delta_s21.notional_change : '0;

  function automatic open_notional_t clamp_sum(open_notional_t sum,
                                               logic signed [LEVEL_DELTA_W-1:0] change);
    logic signed [LEVEL_DELTA_W:0] exact;
    exact = $signed({1'b0, LEVEL_DELTA_W'(sum)}) + change;
    if (exact < 0) return '0;
    if (exact > $signed({1'b0, LEVEL_DELTA_W'(OPEN_NOTIONAL_MAX)})) return OPEN_NOTIONAL_MAX;
    return exact[OPEN_NOTIONAL_W-1:0];
  endfunction

  // POST VIEW
  always_comb begin
    post_s21 = view_s21;
    word_write_s21 = '0;

    if (touches) begin
      post_s21.account_open = clamp_sum(view_s21.account_open, level_change);
      post_s21.group_open   = clamp_sum(view_s21.group_open, level_change);
      post_s21.firm_open    = clamp_sum(view_s21.firm_open, level_change);
    end

    if (created_s21) begin
      post_s21.entry.choice = new_choice;
      post_s21.entry.way = new_way;
    end

    if (present) begin
      post_s21.entry.found   = !freed_s21;
      post_s21.entry.amounts = freed_s21 ? '0 : changed;
    end

    // A way created and freed by the same report leaves the word as it was.
    if (created_s21 != freed_s21) begin
      word_write_s21[post_s21.entry.choice] = 1'b1;
      post_s21.valid_words[post_s21.entry.choice] = set_slot(
        view_s21.valid_words[post_s21.entry.choice],
        place_s21.buckets[post_s21.entry.choice],
        post_s21.entry.way,
        created_s21
      );
    end
  end

  assign way_write_s21 = touches && post_s21.entry.found;

  logic unused_fields;

  assign unused_fields = ^{op_s21, place_s21, quantity_change, net_change};

endmodule
