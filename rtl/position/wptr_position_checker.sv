// Assertions for wptr_position.
module wptr_position_checker
  import wptr_pkg::*;
  import wptr_position_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_active,
    input txn_t sequencer_position_txn_s1,
    input logic [STAGE_COMMIT:STAGE_TXN] stage_valid,
    input position_op_t order_position_op_s19,
    input logic [CHOICES-1:0][POSITION_WAYS-1:0] lookup_matches_s18,
    input logic check_s21,
    input logic apply_s21,
    input position_op_t op_s21,
    input position_view_t merged_view_s21,
    input position_report_delta_t report_delta_actual_s21,
    input position_view_t post_s21,
    input logic created_s21,
    input logic freed_s21,
    input vote_t position_decision_vote_s21,
    input logic check_s22,
    input logic commits_s22,
    input logic commit_write_s22,
    input logic commit_write_s23,
    input logic decision_position_accept_s22,
    input logic position_csr_query_valid,
    input position_query_t position_csr_query
);

  logic unused_fields;

  assign unused_fields = ^{
    sequencer_position_txn_s1, order_position_op_s19, op_s21, merged_view_s21, post_s21
  };

  // INIT
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active |-> !sequencer_position_txn_s1.valid)
  else $error("transaction during the init sweep");

  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !commit_write_s23)
  else $error("RAM write from a commit during the init sweep");

  // OPERATION
  assert property (@(posedge clk) disable iff (!rst_n)
      order_position_op_s19.valid |-> stage_valid[STAGE_HEADROOM])
  else $error("operation without a transaction in stage 19");

  assert property (@(posedge clk) disable iff (!rst_n)
      order_position_op_s19.valid && order_position_op_s19.kind == EXPOSURE_CHECK &&
      order_position_op_s19.young_base |->
      order_position_op_s19.young_distance >= 5'(YOUNG_DISTANCE_MIN) &&
      order_position_op_s19.young_distance <= 5'(YOUNG_HISTORY))
  else $error("young distance %0d out of range", order_position_op_s19.young_distance);

  // LOOKUP
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[STAGE_LOOKUP] |-> $countones(
      lookup_matches_s18
  ) <= 1)
  else $error("key found in more than one way: %b", lookup_matches_s18);

  // ENTRY
  assert property (@(posedge clk) disable iff (!rst_n) apply_s21 |-> merged_view_s21.entry.found)
  else $error("report without its position entry");

  assert property (@(posedge clk) disable iff (!rst_n) created_s21 |-> !merged_view_s21.entry.found)
  else $error("entry created over an existing one");

  assert property (@(posedge clk) disable iff (!rst_n)
      freed_s21 |-> apply_s21 && !post_s21.entry.found && post_s21.entry.amounts == '0)
  else $error("entry freed while not zero");

  // A replace that commits always has its entry, because its order is live.
  logic replace_missing_s22;

  always_ff @(posedge clk) begin
    replace_missing_s22 <= check_s21 && !op_s21.insert && !merged_view_s21.entry.found;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_write_s22 && check_s22 |-> !replace_missing_s22)
  else $error("replace committed without its position entry");

  // AMOUNTS STAY IN RANGE
  logic signed [POSITION_W+1:0] quantity_change;
  logic signed [POSITION_W+1:0] open_exact;
  logic signed [POSITION_W+1:0] net_exact;

  assign quantity_change = check_s21 ? (POSITION_W + 2)'($signed(
      {1'b0, op_s21.increase_quantity}
  )) : (POSITION_W + 2)'(report_delta_actual_s21.quantity_change);
  assign open_exact = quantity_change + $signed(
      {2'b00,
      op_s21.side == SIDE_BUY ? merged_view_s21.entry.amounts.open_buy :
                                merged_view_s21.entry.amounts.open_sell}
  );
  assign net_exact = (POSITION_W + 2)'(merged_view_s21.entry.amounts.net) +
      (apply_s21 ? (POSITION_W + 2)'(op_s21.net_change) : '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      (check_s21 || apply_s21) && merged_view_s21.entry.found |->
      open_exact >= 0 && open_exact < $signed(
      {2'b01, POSITION_W'(0)}
  ))
  else $error("open quantity leaves 64 bits: %0d", open_exact);

  assert property (@(posedge clk) disable iff (!rst_n)
      apply_s21 && merged_view_s21.entry.found |->
      net_exact >= -(POSITION_W + 2)'($signed(
      {2'b01, (POSITION_W - 1)'(0)}
  )) && net_exact < (POSITION_W + 2)'($signed(
      {2'b01, (POSITION_W - 1)'(0)}
  )))
  else $error("net position wraps: %0d", net_exact);

  // LEVEL SUMS NEVER WRAP
  function automatic logic moves_with(open_notional_t old_sum, open_notional_t new_sum,
                                      logic decrease);
    return decrease ? new_sum <= old_sum : new_sum >= old_sum;
  endfunction

  logic level_decrease;

  assign level_decrease = apply_s21 && report_delta_actual_s21.notional_change < 0;

  assert property (@(posedge clk) disable iff (!rst_n) check_s21 || apply_s21 |-> moves_with(
      merged_view_s21.account_open, post_s21.account_open, level_decrease
  ) && moves_with(
      merged_view_s21.group_open, post_s21.group_open, level_decrease
  ) && moves_with(
      merged_view_s21.firm_open, post_s21.firm_open, level_decrease
  ))
  else $error("level sum moved against its change");

  // VOTES
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[STAGE_UPDATE] |-> !$isunknown(
      position_decision_vote_s21
  ))
  else $error("vote unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[STAGE_UPDATE] && !check_s21 |-> position_decision_vote_s21 == '0)
  else $error("vote raised for a transaction that is not a check");

  // Accept only after a clean vote for the actual outcome ahead
  reason_mask_t selected_reasons_s22;

  always_ff @(posedge clk) begin
    selected_reasons_s22 <= commits_s22 ? position_decision_vote_s21.if_ahead_commits :
        position_decision_vote_s21.if_ahead_rejected;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      check_s22 && decision_position_accept_s22 |-> selected_reasons_s22 == '0)
  else $error("check accepted against its vote %h", selected_reasons_s22);

  // QUERY
  assert property (@(posedge clk) disable iff (!rst_n) position_csr_query_valid |-> !$isunknown(
      position_csr_query
  ))
  else $error("query result unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      position_csr_query_valid && !position_csr_query.found |->
      position_csr_query.open_buy == '0 && position_csr_query.open_sell == '0 &&
      position_csr_query.net == '0)
  else $error("missing entry reported with amounts");

endmodule

bind wptr_position wptr_position_checker u_position_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .init_active                 (init_active),
    .sequencer_position_txn_s1   (sequencer_position_txn_s1),
    .stage_valid                 (stage_valid),
    .order_position_op_s19       (order_position_op_s19),
    .lookup_matches_s18          (lookup_matches_s18),
    .check_s21                   (check_s21),
    .apply_s21                   (apply_s21),
    .op_s21                      (op_s21),
    .merged_view_s21             (merged_view_s21),
    .report_delta_actual_s21     (report_delta_actual_s21),
    .post_s21                    (post_s21),
    .created_s21                 (created_s21),
    .freed_s21                   (freed_s21),
    .position_decision_vote_s21  (position_decision_vote_s21),
    .check_s22                   (check_s22),
    .commits_s22                 (commits_s22),
    .commit_write_s22            (commit_write_s22),
    .commit_write_s23            (commit_write_s23),
    .decision_position_accept_s22(decision_position_accept_s22),
    .position_csr_query_valid    (position_csr_query_valid),
    .position_csr_query          (position_csr_query)
);
