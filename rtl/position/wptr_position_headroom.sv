// Base selection and limit headroom in stage 19, notional increase and report term in stage 20.
module wptr_position_headroom
  import wptr_pkg::*;
  import wptr_position_pkg::*;
(
    input logic clk,
    input logic stage_valid_s19,
    input position_op_t op_s19,
    input notional_t notional_a_s19,
    input notional_t notional_b_s19,
    input limit9_t account_limit_s19,
    input limit9_t group_limit_s19,
    input limit9_t firm_limit_s19,
    input position_limit_t long_limit_s19,
    input position_limit_t short_limit_s19,
    input logic ahead_same_key_s20,  // the transaction in stage 20 changes our entry
    input position_op_t ahead_op_s20,
    input position_apply_t ahead_apply_s20,
    output position_headroom_t headroom_s20
);

  // YOUNG BASE HISTORY
  // Entry n holds the notional A of the transaction n stages ahead. It shifts
  // every cycle, valid or not, so that the index is a distance in cycles.
  notional_t notional_history[1:YOUNG_HISTORY];

  always_ff @(posedge clk) begin
    notional_history[1] <= notional_a_s19;
    for (int distance = 2; distance <= YOUNG_HISTORY; distance++) begin
      notional_history[distance] <= notional_history[distance-1];
    end
  end

  notional_t young_base;

  always_comb begin
    young_base = '0;
    for (int distance = YOUNG_DISTANCE_MIN; distance <= YOUNG_HISTORY; distance++) begin
      if (op_s19.young_distance == 5'(distance)) begin
        young_base = notional_history[distance];
      end
    end
  end

  // BASE SELECTION
  notional_t base;
  logic signed [LEVEL_DELTA_W-1:0] base_credit;

  assign base = op_s19.young_base ? young_base : notional_b_s19;
  assign base_credit = op_s19.replace ? LEVEL_DELTA_W'(base) : '0;

  // STAGE 20 OPERANDS
  // The replace difference, its clamp and the report term are formed in
  // stage 20 from these registers rather than from the stage 19 inputs, which
  // leave too little of the cycle for a 168-bit subtract, compare and clamp.
  // Notional A of the transaction in stage 20 is the first history entry.
  notional_t base_s20;
  notional_t notional_b_s20;
  logic replace_s20;
  notional_mode_e notional_mode_s20;
  notional_t notional_a_s20;

  always_ff @(posedge clk) begin
    if (stage_valid_s19) begin
      base_s20 <= base;
      notional_b_s20 <= notional_b_s19;
      replace_s20 <= op_s19.replace;
      notional_mode_s20 <= op_s19.notional_mode;
    end
  end

  assign notional_a_s20 = notional_history[1];

  // NOTIONAL INCREASE
  notional_t replace_difference;  // used only when A exceeds the base
  logic replace_increase;
  logic notional_increase;
  notional_t notional_delta;

  assign replace_difference = notional_a_s20 - base_s20;
  assign replace_increase = notional_a_s20 > base_s20;
  assign notional_increase = replace_s20 ? replace_increase : notional_a_s20 != '0;
  assign notional_delta = !notional_increase ? '0 :
      replace_s20 ? replace_difference : notional_a_s20;

  // Only an accepted replace keeps its Xn, and acceptance bounds it below the
  // limit width. The clamp reads the difference, not the selected delta.
  logic extra_clamp;
  logic [EXTRA_NOTIONAL_W-1:0] extra_notional;

  assign extra_clamp = replace_difference[NOTIONAL_W-1:EXTRA_NOTIONAL_W] != '0 ||
      &replace_difference[EXTRA_NOTIONAL_W-1:0];
  assign extra_notional = !(replace_s20 && replace_increase) ? '0 :
      extra_clamp ? '1 : replace_difference[EXTRA_NOTIONAL_W-1:0];

  // LEVEL HEADROOM
  // L x 10^5 - N (+ base), so that D-1 compares the level sum against it.
  function automatic logic signed [LEVEL_DELTA_W-1:0] level_headroom(
      limit9_t limit, notional_t notional, logic signed [LEVEL_DELTA_W-1:0] credit);
    return $signed(LEVEL_DELTA_W'(limit)) - $signed(LEVEL_DELTA_W'(notional)) + credit;
  endfunction

  // REPORT MODE TERM
  notional_t report_plus;
  notional_t report_minus;
  logic signed [LEVEL_DELTA_W-1:0] report_change;

  always_comb begin
    report_plus  = '0;
    report_minus = '0;
    case (notional_mode_s20)
      NOTIONAL_RELEASE_A: report_minus = notional_a_s20;
      NOTIONAL_RELEASE_B: report_minus = notional_b_s20;
      NOTIONAL_SETTLE: begin
        report_plus  = notional_a_s20;
        report_minus = notional_b_s20;
      end
      default: ;
    endcase
  end

  assign report_change = $signed(
      LEVEL_DELTA_W'(report_plus)
  ) - $signed(
      LEVEL_DELTA_W'(report_minus)
  );

  // POSITION HEADROOM
  // Limit - dq minus what the transaction ahead adds to our measure (net + open
  // buy for a buy, open sell - net for a sell), one value per outcome of the
  // transaction two ahead. The four terms meet in one carry-save tree.
  logic signed [QUANTITY_SUM_W-1:0] own_headroom;
  logic signed [QUANTITY_SUM_W-1:0] ahead_quantity[2];
  logic signed [QUANTITY_SUM_W-1:0] ahead_net;
  logic ahead_check;
  logic ahead_apply;

  assign ahead_check = ahead_same_key_s20 && ahead_op_s20.kind == EXPOSURE_CHECK;
  assign ahead_apply = ahead_same_key_s20 && ahead_op_s20.kind == EXPOSURE_APPLY;
  assign own_headroom = QUANTITY_SUM_W'($signed(
      {1'b0, op_s19.side == SIDE_BUY ? long_limit_s19 : short_limit_s19}
  )) - QUANTITY_SUM_W'($signed(
      {1'b0, op_s19.increase_quantity}
  ));

  always_comb begin
    ahead_quantity[1] = '0;
    ahead_quantity[0] = '0;
    ahead_net = '0;
    if (ahead_check && ahead_op_s20.side == op_s19.side) begin
      ahead_quantity[1] = QUANTITY_SUM_W'($signed({1'b0, ahead_op_s20.increase_quantity}));
      ahead_quantity[0] = QUANTITY_SUM_W'($signed({1'b0, ahead_op_s20.increase_quantity}));
    end
    if (ahead_apply) begin
      if (ahead_op_s20.side == op_s19.side) begin
        ahead_quantity[1] =
            QUANTITY_SUM_W'($signed(ahead_apply_s20.quantity_change_if_ahead_commits));
        ahead_quantity[0] =
            QUANTITY_SUM_W'($signed(ahead_apply_s20.quantity_change_if_ahead_rejected));
      end
      ahead_net = op_s19.side == SIDE_BUY ? QUANTITY_SUM_W'($signed(ahead_op_s20.net_change)) :
          -QUANTITY_SUM_W'($signed(ahead_op_s20.net_change));
    end
  end

  logic unused_fields;

  assign unused_fields = ^{op_s19, ahead_op_s20, ahead_apply_s20};

  // STAGE 20 REGISTER
  always_ff @(posedge clk) begin
    if (stage_valid_s19) begin
      headroom_s20.account_headroom <= level_headroom(
          account_limit_s19, notional_a_s19, base_credit
      );
      headroom_s20.group_headroom <= level_headroom(group_limit_s19, notional_a_s19, base_credit);
      headroom_s20.firm_headroom <= level_headroom(firm_limit_s19, notional_a_s19, base_credit);
      for (int previous = 0; previous < 2; previous++) begin
        headroom_s20.position_headroom[1][previous] <=
            own_headroom - ahead_quantity[previous] - ahead_net;
        headroom_s20.position_headroom[0][previous] <=
            ahead_apply ? own_headroom - ahead_quantity[previous] - ahead_net : own_headroom;
      end
    end
  end

  assign headroom_s20.notional_increase = notional_increase;
  assign headroom_s20.notional_delta = notional_delta;
  assign headroom_s20.extra_notional = extra_notional;
  assign headroom_s20.report_change = report_change;

endmodule
