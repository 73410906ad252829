// Limit and bucket checks in stage 20 (D-1) for both outcomes of the transaction ahead.
module wptr_position_vote
  import wptr_pkg::*;
  import wptr_position_pkg::*;
(
    input  logic                   check_s20,
    input  logic                   two_ahead_commits,         // the transaction in stage 22 commits
    input  position_op_t           op_s20,
    input  position_place_t        place_s20,
    input  position_headroom_t     headroom_s20,
    input  position_view_t         view_s20,                  // every decision before this cycle
    input  logic                   ahead_touches_s21,         // check or report in stage 21
    input  position_op_t           ahead_op_s21,
    input  position_place_t        ahead_place_s21,
    input  notional_t              ahead_notional_delta_s21,
    input  position_report_delta_t ahead_report_delta_s21,    // for the actual outcome ahead of it
    input  position_view_t         ahead_post_s21,            // its view if it commits
    output vote_t                  vote_s20
);

  localparam int unsigned POSITION_BIT = int'(REASON_POSITION_LIMIT);
  localparam int unsigned ACCOUNT_BIT = int'(REASON_ACCOUNT_OPEN_LIMIT);
  localparam int unsigned GROUP_BIT = int'(REASON_GROUP_OPEN_LIMIT);
  localparam int unsigned FIRM_BIT = int'(REASON_FIRM_OPEN_LIMIT);
  localparam int unsigned BUCKET_BIT = int'(REASON_POSITION_BUCKET_FULL);

  localparam int unsigned COMMITS = 1;
  localparam int unsigned REJECTED = 0;

  // TRANSACTION AHEAD
  logic ahead_check;
  logic ahead_apply;
  logic ahead_same_key;
  logic [CHOICES-1:0] ahead_same_word;

  assign ahead_check = ahead_touches_s21 && ahead_op_s21.kind == EXPOSURE_CHECK;
  assign ahead_apply = ahead_touches_s21 && ahead_op_s21.kind == EXPOSURE_APPLY;
  assign ahead_same_key = ahead_touches_s21 && ahead_place_s21.key == place_s20.key;

  for (genvar choice = 0; choice < CHOICES; choice++) begin : g_word
    assign ahead_same_word[choice] = ahead_touches_s21 && word_address(
        ahead_place_s21.buckets[choice]
    ) == word_address(
        place_s20.buckets[choice]
    );
  end

  // Level change of the transaction ahead, per outcome, before the level match
  logic signed [1:0][LEVEL_DELTA_W-1:0] ahead_change;

  always_comb begin
    ahead_change[COMMITS]  = '0;
    ahead_change[REJECTED] = '0;
    if (ahead_apply) begin
      ahead_change[COMMITS]  = ahead_report_delta_s21.notional_change;
      ahead_change[REJECTED] = ahead_report_delta_s21.notional_change;
    end else if (ahead_check) begin
      ahead_change[COMMITS] = LEVEL_DELTA_W'(ahead_notional_delta_s21);
    end
  end

  // OPEN-NOTIONAL LIMITS
  // One carry-save step and one compare, sum + change - headroom > 0. The sum
  // clamps at zero and saturates, so a negative headroom always fails.
  function automatic logic level_over(open_notional_t sum, logic signed [LEVEL_DELTA_W-1:0] change,
                                      logic signed [LEVEL_DELTA_W-1:0] headroom);
    logic signed [LEVEL_COMPARE_W-1:0] excess;
    excess = LEVEL_COMPARE_W'($signed({1'b0, sum})) + LEVEL_COMPARE_W'(change) -
        LEVEL_COMPARE_W'(headroom);
    return headroom < 0 || excess > 0;
  endfunction

  logic [1:0] account_over;
  logic [1:0] group_over;
  logic [1:0] firm_over;
  logic same_account;
  logic same_group;
  logic same_firm;

  assign same_account = ahead_place_s21.key.account == place_s20.key.account;
  assign same_group = ahead_place_s21.group == place_s20.group;
  assign same_firm = ahead_place_s21.firm == place_s20.firm;

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_level
    assign account_over[outcome] = level_over(
        view_s20.account_open,
        same_account ? $signed(
            ahead_change[outcome]
        ) : '0,
        headroom_s20.account_headroom
    );
    assign group_over[outcome] = level_over(
        view_s20.group_open,
        same_group ? $signed(
            ahead_change[outcome]
        ) : '0,
        headroom_s20.group_headroom
    );
    assign firm_over[outcome] = level_over(
        view_s20.firm_open,
        same_firm ? $signed(
            ahead_change[outcome]
        ) : '0,
        headroom_s20.firm_headroom
    );
  end

  // POSITION LIMIT
  logic signed [QUANTITY_SUM_W-1:0] measure_first;
  logic signed [QUANTITY_SUM_W-1:0] measure_second;
  logic [1:0] position_over;

  assign measure_first = op_s20.side == SIDE_BUY ?
      QUANTITY_SUM_W'(view_s20.entry.amounts.net) :
      QUANTITY_SUM_W'($signed(
      {1'b0, view_s20.entry.amounts.open_sell}
  ));
  assign measure_second = op_s20.side == SIDE_BUY ? QUANTITY_SUM_W'($signed(
      {1'b0, view_s20.entry.amounts.open_buy}
  )) : -QUANTITY_SUM_W'(view_s20.entry.amounts.net);

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_position
    logic signed [QUANTITY_SUM_W-1:0] headroom;
    logic signed [QUANTITY_SUM_W-1:0] excess;

    assign headroom = $signed(headroom_s20.position_headroom[outcome][two_ahead_commits]);
    assign excess = measure_first + measure_second - headroom;
    assign position_over[outcome] = excess > 0;
  end

  // BUCKET FULL
  logic [1:0] entry_found;
  logic [1:0] buckets_full;

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_bucket
    logic ahead_counts;
    logic [CHOICES-1:0] full;

    assign ahead_counts = outcome == COMMITS || ahead_apply;
    assign entry_found[outcome] = ahead_counts && ahead_same_key ?
        ahead_post_s21.entry.found : view_s20.entry.found;

    for (genvar choice = 0; choice < CHOICES; choice++) begin : g_choice
      logic [VALID_WORD_W-1:0] word;

      assign word = ahead_counts && ahead_same_word[choice] ?
          ahead_post_s21.valid_words[choice] : view_s20.valid_words[choice];
      assign full[choice] = &bucket_slots(word, place_s20.buckets[choice]);
    end

    assign buckets_full[outcome] = &full;
  end

  logic unused_fields;

  assign unused_fields = ^{
    op_s20, headroom_s20, ahead_op_s21, ahead_report_delta_s21, ahead_post_s21
  };

  // VOTE
  logic quantity_increase;
  reason_mask_t [1:0] reasons;

  assign quantity_increase = op_s20.increase_quantity != '0;

  always_comb begin
    for (int outcome = 0; outcome < 2; outcome++) begin
      reasons[outcome] = '0;
      reasons[outcome][POSITION_BIT] = quantity_increase && position_over[outcome];
      reasons[outcome][ACCOUNT_BIT] = headroom_s20.notional_increase && account_over[outcome];
      reasons[outcome][GROUP_BIT] = headroom_s20.notional_increase && group_over[outcome];
      reasons[outcome][FIRM_BIT] = headroom_s20.notional_increase && firm_over[outcome];
      reasons[outcome][BUCKET_BIT] = op_s20.insert && !entry_found[outcome] &&
          buckets_full[outcome];
      if (!check_s20) begin
        reasons[outcome] = '0;
      end
    end
  end

  assign vote_s20.if_ahead_commits  = reasons[COMMITS];
  assign vote_s20.if_ahead_rejected = reasons[REJECTED];

endmodule
