// Position and exposure store with the two-choice position hash, level sums and limit votes.
module wptr_position
  import wptr_pkg::*;
  import wptr_position_pkg::*;
#(
    parameter int unsigned BUCKETS = POSITION_BUCKETS,  // per choice, smaller for timing runs
    localparam int unsigned INIT_ADDRESS_W = $clog2(INIT_SWEEP_CYCLES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   init_active,
    input  logic            [  INIT_ADDRESS_W-1:0] init_address,
    input  txn_t                                   sequencer_position_txn_s1,
    input  level_select_t                          decision_position_levels_s7,
    input  account_attr_t                          account_decision_attr_s7,
    input  level_limits_t                          account_decision_group_limits_s10,
    input  level_limits_t                          account_decision_firm_limits_s10,
    input  arith_out_t                             arith_decision_result_s19,
    input  position_op_t                           order_position_op_s19,
    input  position_apply_t                        order_position_apply_s20,
    output vote_t                                  position_decision_vote_s21,
    input  logic                                   decision_position_accept_s22,
    output logic            [EXTRA_NOTIONAL_W-1:0] position_order_extra_notional_s21,
    output logic            [EXTRA_NOTIONAL_W-1:0] position_order_extra_notional_s22,
    output position_query_t                        position_csr_query,
    output logic                                   position_csr_query_valid
);

  localparam int unsigned STAGE_LIMITS = STAGE_CONFIG + ARITH_LIMITS_DELAY;  // group and firm

  // STAGE VALID
  logic [  STAGE_COMMIT:STAGE_TXN] stage_valid;
  logic [STAGE_COMMIT:STAGE_TXN+1] stage_valid_q;

  assign stage_valid = {stage_valid_q, sequencer_position_txn_s1.valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= stage_valid[STAGE_COMMIT-1:STAGE_TXN];
    end
  end

  // PLACE
  // Key and buckets from the sequencer, group and firm from stage 7.
  position_place_t place_stage[STAGE_TXN:STAGE_COMMIT];

  assign place_stage[STAGE_TXN] = '{
          key: '{
              account: sequencer_position_txn_s1.account,
              instrument: sequencer_position_txn_s1.instrument
          },
          buckets: {
            sequencer_position_txn_s1.position_bucket1, sequencer_position_txn_s1.position_bucket0
          },
          group: '0,
          firm: '0
      };

  for (genvar stage = STAGE_TXN; stage < STAGE_COMMIT; stage++) begin : g_place
    position_place_t place_next;

    always_comb begin
      place_next = place_stage[stage];
      if (stage == STAGE_CONFIG) begin
        place_next.group = decision_position_levels_s7.group;
        place_next.firm  = decision_position_levels_s7.firm;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        place_stage[stage+1] <= place_next;
      end
    end
  end

  // LIMITS
  position_limit_t long_limit_s19;
  position_limit_t short_limit_s19;
  limit_t account_limit_s16;
  limit_t group_limit_s16;
  limit_t firm_limit_s16;
  limit9_t account_limit_s19;
  limit9_t group_limit_s19;
  limit9_t firm_limit_s19;

  wptr_position_delay #(
      .WIDTH      (2 * POSITION_W),
      .FIRST_STAGE(STAGE_CONFIG),
      .LAST_STAGE (STAGE_HEADROOM)
  ) u_position_limits (
      .clk        (clk),
      .stage_valid(stage_valid[STAGE_HEADROOM-1:STAGE_CONFIG]),
      .data_first ({account_decision_attr_s7.long_limit, account_decision_attr_s7.short_limit}),
      .data_last  ({long_limit_s19, short_limit_s19})
  );

  wptr_position_delay #(
      .WIDTH      (LIMIT_W),
      .FIRST_STAGE(STAGE_CONFIG),
      .LAST_STAGE (STAGE_READ)
  ) u_account_limit (
      .clk        (clk),
      .stage_valid(stage_valid[STAGE_READ-1:STAGE_CONFIG]),
      .data_first (account_decision_attr_s7.open_limit),
      .data_last  (account_limit_s16)
  );

  wptr_position_delay #(
      .WIDTH      (2 * LIMIT_W),
      .FIRST_STAGE(STAGE_LIMITS),
      .LAST_STAGE (STAGE_READ)
  ) u_level_limits (
      .clk(clk),
      .stage_valid(stage_valid[STAGE_READ-1:STAGE_LIMITS]),
      .data_first({
        account_decision_group_limits_s10.open_limit, account_decision_firm_limits_s10.open_limit
      }),
      .data_last({group_limit_s16, firm_limit_s16})
  );

  wptr_position_scale u_account_scale (
      .clk         (clk),
      .stage_valid (stage_valid[STAGE_HEADROOM-1:STAGE_READ]),
      .limit       (account_limit_s16),
      .limit_scaled(account_limit_s19)
  );

  wptr_position_scale u_group_scale (
      .clk         (clk),
      .stage_valid (stage_valid[STAGE_HEADROOM-1:STAGE_READ]),
      .limit       (group_limit_s16),
      .limit_scaled(group_limit_s19)
  );

  wptr_position_scale u_firm_scale (
      .clk         (clk),
      .stage_valid (stage_valid[STAGE_HEADROOM-1:STAGE_READ]),
      .limit       (firm_limit_s16),
      .limit_scaled(firm_limit_s19)
  );

  // OPERATION
  position_op_t op_s20;
  position_op_t op_s21;
  logic op_valid_s22;
  exposure_kind_e op_kind_s22;

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_HEADROOM]) begin
      op_s20 <= order_position_op_s19;
    end
    if (stage_valid[STAGE_VOTE]) begin
      op_s21 <= op_s20;
    end
    if (stage_valid[STAGE_UPDATE]) begin
      op_valid_s22 <= op_s21.valid;
      op_kind_s22  <= op_s21.kind;
    end
  end

  function automatic logic is_kind(logic valid, logic op_valid, exposure_kind_e op_kind,
                                   exposure_kind_e kind);
    return valid && op_valid && op_kind == kind;
  endfunction

  logic check_s20;
  logic apply_s20;
  logic check_s21;
  logic apply_s21;
  logic check_s22;
  logic apply_s22;
  logic query_s22;
  logic touches_s20;
  logic touches_s21;
  logic touches_s22;

  assign check_s20 = is_kind(stage_valid[STAGE_VOTE], op_s20.valid, op_s20.kind, EXPOSURE_CHECK);
  assign apply_s20 = is_kind(stage_valid[STAGE_VOTE], op_s20.valid, op_s20.kind, EXPOSURE_APPLY);
  assign check_s21 = is_kind(stage_valid[STAGE_UPDATE], op_s21.valid, op_s21.kind, EXPOSURE_CHECK);
  assign apply_s21 = is_kind(stage_valid[STAGE_UPDATE], op_s21.valid, op_s21.kind, EXPOSURE_APPLY);
  assign check_s22 = is_kind(stage_valid[STAGE_COMMIT], op_valid_s22, op_kind_s22, EXPOSURE_CHECK);
  assign apply_s22 = is_kind(stage_valid[STAGE_COMMIT], op_valid_s22, op_kind_s22, EXPOSURE_APPLY);
  assign query_s22 = is_kind(stage_valid[STAGE_COMMIT], op_valid_s22, op_kind_s22, EXPOSURE_QUERY);
  assign touches_s20 = check_s20 || apply_s20;
  assign touches_s21 = check_s21 || apply_s21;
  assign touches_s22 = check_s22 || apply_s22;

  // The transaction in stage 22 takes effect when accepted or when it is a report
  logic commits_s22;

  assign commits_s22 = decision_position_accept_s22 || apply_s22;

  // STORE
  position_way_t [CHOICES-1:0][POSITION_WAYS-1:0] ways_s18;
  logic [CHOICES-1:0][VALID_WORD_W-1:0] valid_words_s18;
  open_notional_t account_open_s18;
  open_notional_t group_open_s18;
  open_notional_t firm_open_s18;
  position_commit_t commit_s22;
  position_commit_t commit_s23;
  logic commit_write_s22;
  logic commit_write_s23;
  logic way_write_s22;
  logic way_write_s23;
  logic [CHOICES-1:0] word_write_s22;
  logic [CHOICES-1:0] word_write_s23;

  wptr_position_store #(
      .BUCKETS(BUCKETS)
  ) u_store (
      .clk             (clk),
      .init_active     (init_active),
      .init_address    (init_address),
      .read_enable_s15 (stage_valid[STAGE_ADDRESS]),
      .place_s15       (place_stage[STAGE_ADDRESS]),
      .ways_s18        (ways_s18),
      .valid_words_s18 (valid_words_s18),
      .account_open_s18(account_open_s18),
      .group_open_s18  (group_open_s18),
      .firm_open_s18   (firm_open_s18),
      .commit_write_s23(commit_write_s23),
      .way_write_s23   (way_write_s23),
      .word_write_s23  (word_write_s23),
      .commit_s23      (commit_s23)
  );

  // DECIDED WRITES NOT YET READABLE
  // The RAMs are written from stage 23 so that their inputs come from flops,
  // and a read presented at stage 15 sees only writes presented before it. It
  // misses the writes of the eight transactions ahead. Those in stages 23 to
  // 26 are held here, the others are merged one per stage as they pass stage 22.
  logic commit_valid_s23;
  logic commit_valid_s24;
  logic commit_valid_s25;
  logic commit_valid_s26;
  position_place_t commit_place_s23;
  position_place_t commit_place_s24;
  position_place_t commit_place_s25;
  position_place_t commit_place_s26;
  position_view_t commit_view_s23;
  position_view_t commit_view_s24;
  position_view_t commit_view_s25;
  position_view_t commit_view_s26;
  position_commit_t commit_s24;
  position_commit_t commit_s25;
  position_commit_t commit_s26;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_s23 <= 1'b0;
      commit_valid_s24 <= 1'b0;
      commit_valid_s25 <= 1'b0;
      commit_valid_s26 <= 1'b0;
      commit_write_s23 <= 1'b0;
    end else begin
      commit_valid_s23 <= commit_s22.valid;
      commit_valid_s24 <= commit_valid_s23;
      commit_valid_s25 <= commit_valid_s24;
      commit_valid_s26 <= commit_valid_s25;
      commit_write_s23 <= commit_write_s22;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_s22.valid) begin
      commit_place_s23 <= commit_s22.place;
      commit_view_s23  <= commit_s22.view;
      way_write_s23    <= way_write_s22;
      word_write_s23   <= word_write_s22;
    end
    if (commit_valid_s23) begin
      commit_place_s24 <= commit_place_s23;
      commit_view_s24  <= commit_view_s23;
    end
    if (commit_valid_s24) begin
      commit_place_s25 <= commit_place_s24;
      commit_view_s25  <= commit_view_s24;
    end
    if (commit_valid_s25) begin
      commit_place_s26 <= commit_place_s25;
      commit_view_s26  <= commit_view_s25;
    end
  end

  assign commit_s23 = '{valid: commit_valid_s23, place: commit_place_s23, view: commit_view_s23};
  assign commit_s24 = '{valid: commit_valid_s24, place: commit_place_s24, view: commit_view_s24};
  assign commit_s25 = '{valid: commit_valid_s25, place: commit_place_s25, view: commit_view_s25};
  assign commit_s26 = '{valid: commit_valid_s26, place: commit_place_s26, view: commit_view_s26};

  // STAGE 18 LOOKUP
  // verilator lint_off UNUSEDSIGNAL
  logic [CHOICES-1:0][POSITION_WAYS-1:0] lookup_matches_s18;  // read by the checker
  // verilator lint_on UNUSEDSIGNAL
  position_view_t lookup_view_s18;
  position_view_t merged_s26_view_s18;
  position_view_t merged_s25_view_s18;
  position_view_t merged_s24_view_s18;
  position_view_t merged_s23_view_s18;
  position_view_t merged_view_s18;
  position_view_t view_s19;

  wptr_position_lookup u_lookup (
      .place       (place_stage[STAGE_LOOKUP]),
      .ways        (ways_s18),
      .valid_words (valid_words_s18),
      .account_open(account_open_s18),
      .group_open  (group_open_s18),
      .firm_open   (firm_open_s18),
      .way_matches (lookup_matches_s18),
      .view        (lookup_view_s18)
  );

  wptr_position_merge u_merge_s26_at_s18 (
      .place   (place_stage[STAGE_LOOKUP]),
      .view_in (lookup_view_s18),
      .commit  (commit_s26),
      .view_out(merged_s26_view_s18)
  );

  wptr_position_merge u_merge_s25_at_s18 (
      .place   (place_stage[STAGE_LOOKUP]),
      .view_in (merged_s26_view_s18),
      .commit  (commit_s25),
      .view_out(merged_s25_view_s18)
  );

  wptr_position_merge u_merge_s24_at_s18 (
      .place   (place_stage[STAGE_LOOKUP]),
      .view_in (merged_s25_view_s18),
      .commit  (commit_s24),
      .view_out(merged_s24_view_s18)
  );

  wptr_position_merge u_merge_s23_at_s18 (
      .place   (place_stage[STAGE_LOOKUP]),
      .view_in (merged_s24_view_s18),
      .commit  (commit_s23),
      .view_out(merged_s23_view_s18)
  );

  wptr_position_merge u_merge_s22_at_s18 (
      .place   (place_stage[STAGE_LOOKUP]),
      .view_in (merged_s23_view_s18),
      .commit  (commit_s22),
      .view_out(merged_view_s18)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_LOOKUP]) begin
      view_s19 <= merged_view_s18;
    end
  end

  // STAGE 19 HEADROOM
  position_view_t merged_view_s19;
  position_view_t view_s20;
  position_headroom_t headroom_s20;
  logic ahead_same_key_s20;

  wptr_position_merge u_merge_s22_at_s19 (
      .place   (place_stage[STAGE_HEADROOM]),
      .view_in (view_s19),
      .commit  (commit_s22),
      .view_out(merged_view_s19)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_HEADROOM]) begin
      view_s20 <= merged_view_s19;
    end
  end

  assign ahead_same_key_s20 = touches_s20 &&
      place_stage[STAGE_VOTE].key == place_stage[STAGE_HEADROOM].key;

  wptr_position_headroom u_headroom (
      .clk               (clk),
      .stage_valid_s19   (stage_valid[STAGE_HEADROOM]),
      .op_s19            (order_position_op_s19),
      .notional_a_s19    (arith_decision_result_s19.notional_a),
      .notional_b_s19    (arith_decision_result_s19.notional_b),
      .account_limit_s19 (account_limit_s19),
      .group_limit_s19   (group_limit_s19),
      .firm_limit_s19    (firm_limit_s19),
      .long_limit_s19    (long_limit_s19),
      .short_limit_s19   (short_limit_s19),
      .ahead_same_key_s20(ahead_same_key_s20),
      .ahead_op_s20      (op_s20),
      .ahead_apply_s20   (order_position_apply_s20),
      .headroom_s20      (headroom_s20)
  );

  // STAGE 20 (D-1)
  // Like stage 21, the vote is formed for both outcomes of the transaction in
  // stage 22, and its accept picks the one to register.
  position_view_t view_s22;
  position_view_t post_s22;
  position_commit_t [1:0] outcome_commit_s22;  // by the outcome of stage 22
  position_view_t [1:0] outcome_view_s20;
  vote_t [1:0] outcome_vote_s20;
  position_view_t merged_view_s20;
  position_view_t view_s21;
  position_report_delta_t [1:0] report_delta_s21;
  notional_t notional_delta_s21;
  logic [EXTRA_NOTIONAL_W-1:0] extra_notional_s21;
  position_view_t post_s21;
  position_view_t [1:0] outcome_post_s21;

  // Report change for each outcome of the transaction ahead
  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_VOTE]) begin
      view_s21 <= merged_view_s20;
      notional_delta_s21 <= headroom_s20.notional_delta;
      extra_notional_s21 <= headroom_s20.extra_notional;
      report_delta_s21[1].quantity_change <=
          order_position_apply_s20.quantity_change_if_ahead_commits;
      report_delta_s21[0].quantity_change <=
          order_position_apply_s20.quantity_change_if_ahead_rejected;
      report_delta_s21[1].notional_change <= headroom_s20.report_change -
          LEVEL_DELTA_W'(order_position_apply_s20.extra_release_if_ahead_commits);
      report_delta_s21[0].notional_change <= headroom_s20.report_change -
          LEVEL_DELTA_W'(order_position_apply_s20.extra_release_if_ahead_rejected);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  position_report_delta_t report_delta_actual_s21;  // read by the checker
  // verilator lint_on UNUSEDSIGNAL

  assign report_delta_actual_s21 = report_delta_s21[commits_s22];

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_vote
    assign outcome_commit_s22[outcome] = '{
            valid: touches_s22,
            place: place_stage[STAGE_COMMIT],
            view: outcome == 1 ? post_s22 : view_s22
        };

    wptr_position_merge u_merge_s22_at_s20 (
        .place   (place_stage[STAGE_VOTE]),
        .view_in (view_s20),
        .commit  (outcome_commit_s22[outcome]),
        .view_out(outcome_view_s20[outcome])
    );

    wptr_position_vote u_vote (
        .check_s20               (check_s20),
        .two_ahead_commits       (1'(outcome)),
        .op_s20                  (op_s20),
        .place_s20               (place_stage[STAGE_VOTE]),
        .headroom_s20            (headroom_s20),
        .view_s20                (outcome_view_s20[outcome]),
        .ahead_touches_s21       (touches_s21),
        .ahead_op_s21            (op_s21),
        .ahead_place_s21         (place_stage[STAGE_UPDATE]),
        .ahead_notional_delta_s21(notional_delta_s21),
        .ahead_report_delta_s21  (report_delta_s21[outcome]),
        .ahead_post_s21          (outcome_post_s21[outcome]),
        .vote_s20                (outcome_vote_s20[outcome])
    );
  end

  assign merged_view_s20 = outcome_view_s20[commits_s22];

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_VOTE]) begin
      position_decision_vote_s21 <= outcome_vote_s20[commits_s22];
    end
  end

  // STAGE 21 (D)
  // The merge and update run once for each outcome of the transaction in
  // stage 22, and its accept only picks the result. This keeps the accept off
  // the level sum clamps of the loop that closes in this stage.
  position_view_t merged_view_s21;
  // verilator lint_off UNUSEDSIGNAL
  logic created_s21;  // read by the checker
  logic freed_s21;
  // verilator lint_on UNUSEDSIGNAL
  logic way_write_s21;
  logic [CHOICES-1:0] word_write_s21;
  logic [EXTRA_NOTIONAL_W-1:0] extra_notional_s22;
  position_view_t [1:0] outcome_merged_s21;
  logic [1:0] outcome_created_s21;
  logic [1:0] outcome_freed_s21;
  logic [1:0] outcome_way_write_s21;
  logic [1:0][CHOICES-1:0] outcome_word_write_s21;

  for (genvar outcome = 0; outcome < 2; outcome++) begin : g_update
    wptr_position_merge u_merge_s22_at_s21 (
        .place   (place_stage[STAGE_UPDATE]),
        .view_in (view_s21),
        .commit  (outcome_commit_s22[outcome]),
        .view_out(outcome_merged_s21[outcome])
    );

    wptr_position_update u_update (
        .check_s21         (check_s21),
        .apply_s21         (apply_s21),
        .op_s21            (op_s21),
        .place_s21         (place_stage[STAGE_UPDATE]),
        .view_s21          (outcome_merged_s21[outcome]),
        .notional_delta_s21(notional_delta_s21),
        .report_delta_s21  (report_delta_s21[outcome]),
        .post_s21          (outcome_post_s21[outcome]),
        .created_s21       (outcome_created_s21[outcome]),
        .freed_s21         (outcome_freed_s21[outcome]),
        .way_write_s21     (outcome_way_write_s21[outcome]),
        .word_write_s21    (outcome_word_write_s21[outcome])
    );
  end

  assign merged_view_s21 = outcome_merged_s21[commits_s22];
  assign post_s21 = outcome_post_s21[commits_s22];
  assign created_s21 = outcome_created_s21[commits_s22];
  assign freed_s21 = outcome_freed_s21[commits_s22];
  assign way_write_s21 = outcome_way_write_s21[commits_s22];
  assign word_write_s21 = outcome_word_write_s21[commits_s22];

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_UPDATE]) begin
      view_s22 <= merged_view_s21;
      post_s22 <= post_s21;
      way_write_s22 <= way_write_s21;
      word_write_s22 <= word_write_s21;
      extra_notional_s22 <= op_s21.replace ? extra_notional_s21 : '0;
    end
  end

  // STAGE 22 COMMIT
  assign commit_write_s22 = touches_s22 && commits_s22;
  assign commit_s22 = '{
          valid: touches_s22,
          place: place_stage[STAGE_COMMIT],
          view: commit_write_s22 ? post_s22 : view_s22
      };

  // Fields of shared records that this unit does not use
  logic unused_inputs;

  assign unused_inputs = ^{
    sequencer_position_txn_s1,
    decision_position_levels_s7,
    account_decision_attr_s7,
    account_decision_group_limits_s10,
    account_decision_firm_limits_s10,
    arith_decision_result_s19
  };

  // OUTPUTS
  assign position_order_extra_notional_s21 = op_s21.replace ? extra_notional_s21 : '0;
  assign position_order_extra_notional_s22 = extra_notional_s22;
  assign position_csr_query_valid = query_s22;
  assign position_csr_query = '{
          found: view_s22.entry.found,
          open_buy: view_s22.entry.amounts.open_buy,
          open_sell: view_s22.entry.amounts.open_sell,
          net: view_s22.entry.amounts.net,
          account_open: view_s22.account_open,
          group_open: view_s22.group_open,
          firm_open: view_s22.firm_open
      };

endmodule
