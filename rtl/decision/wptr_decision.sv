// Decision unit that carries each transaction to stage 22, gathers its checks and decides at D.
module wptr_decision
  import wptr_pkg::*;
  import wptr_decision_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SEQUENCER AND AUDIT
    input txn_t sequencer_decision_txn_s1,
    input logic audit_decision_fail_closed_s2,

    // STAGE E
    input  instrument_attr_t instrument_decision_attr_s7,
    input  tick_table_t      instrument_decision_ticks_s7,
    input  reference_t       instrument_decision_reference_s7,
    input  account_attr_t    account_decision_attr_s7,
    input  order_view_t      order_decision_view_s7,
    output arith_in_t        decision_arith_operands_s7,
    output level_select_t    decision_account_level_select_s7,
    output level_select_t    decision_position_levels_s7,

    // LIMITS AND ARITHMETIC
    input  level_limits_t account_decision_group_limits_s10,
    input  level_limits_t account_decision_firm_limits_s10,
    output arith_limits_t decision_arith_limits_s10,
    input  arith_out_t    arith_decision_result_s19,

    // D-1
    output logic                  decision_account_kill_lookup_valid_s20,
    output account_t              decision_account_kill_lookup_account_s20,
    output group_t                decision_account_kill_lookup_group_s20,
    output firm_t                 decision_account_kill_lookup_firm_s20,
    output credit_request_t       decision_egress_credit_s20,
    input  logic                  csr_decision_gate_open,
    input  logic            [7:0] strategy_link_up,
    input  logic            [7:0] venue_link_up,

    // D
    input vote_t order_decision_vote_s21,
    input vote_t position_decision_vote_s21,
    input vote_t egress_decision_vote_s21,
    input vote_t rate_decision_vote_s21,
    input logic  account_decision_kill_s21,

    // DECIDED
    input  handle_t  order_decision_handle_s22,
    output logic     decision_order_accept_s22,
    output logic     decision_position_accept_s22,
    output logic     decision_egress_accept_s22,
    output decided_t decision_audit_decided_s22,
    output decided_t decision_egress_decided_s22,
    output decided_t decision_csr_decided_s22,
    output decided_t decision_mass_cancel_decided_s22
);

  // STAGE VALID
  logic [  STAGE_F1:STAGE_TXN] stage_valid;
  logic [STAGE_F1:STAGE_TXN+1] valid_q;

  assign stage_valid = {valid_q, sequencer_decision_txn_s1.valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= stage_valid[STAGE_F1-1:STAGE_TXN];
    end
  end

  // STAGE 1: DECODE
  // verilator lint_off UNUSEDSIGNAL
  txn_t txn_s1;  // hashes and handle not needed
  // verilator lint_on UNUSEDSIGNAL
  kind_e kind_s1;
  early_t early_stage[STAGE_TXN:STAGE_E];
  payload_t payload_s1;

  assign txn_s1 = sequencer_decision_txn_s1;

  always_comb begin
    if (txn_s1.source < SOURCE_REPORT_BASE) begin
      if (txn_s1.malformed) begin
        kind_s1 = KIND_MALFORMED;
      end else begin
        case (txn_s1.record_type)
          TYPE_NEW_ORDER: kind_s1 = KIND_NEW;
          TYPE_CANCEL: kind_s1 = KIND_CANCEL;
          TYPE_REPLACE: kind_s1 = KIND_REPLACE;
          default: kind_s1 = KIND_MALFORMED;
        endcase
      end
    end else if (txn_s1.source < SOURCE_MASS_CANCEL) begin
      kind_s1 = KIND_REPORT;
    end else if (txn_s1.source == SOURCE_MASS_CANCEL) begin
      kind_s1 = KIND_STEP;
    end else if (txn_s1.source == SOURCE_HOST_QUERY) begin
      kind_s1 = KIND_QUERY;
    end else begin
      kind_s1 = KIND_NONE;
    end
  end

  assign early_stage[STAGE_TXN] = '{
          kind: kind_s1,
          malformed: txn_s1.malformed,
          fill: !txn_s1.malformed && txn_s1.record_type == TYPE_FILL,
          replace_ack: !txn_s1.malformed && txn_s1.record_type == TYPE_REPLACE_ACK,
          session: txn_s1.session,
          side: txn_s1.side,
          venue: txn_s1.venue,
          instrument: txn_s1.instrument,
          account: txn_s1.account,
          price: txn_s1.price,
          quantity: txn_s1.quantity,
          ptp: txn_s1.ptp,
          bank: txn_s1.bank,
          fail_closed: 1'b0
      };

  assign payload_s1 = '{
          source: txn_s1.source,
          record_type: txn_s1.record_type,
          malformed: txn_s1.malformed,
          side: txn_s1.side,
          instrument: txn_s1.instrument,
          client_order_id: txn_s1.client_order_id,
          price: txn_s1.price,
          quantity: txn_s1.quantity,
          tag: txn_s1.tag,
          sequence_number: txn_s1.sequence_number,
          cycle: txn_s1.cycle,
          ptp: txn_s1.ptp,
          bank: txn_s1.bank
      };

  // STAGES 1 TO 7
  for (genvar stage = STAGE_TXN; stage < STAGE_E; stage++) begin : g_early
    early_t early_next;

    always_comb begin
      early_next = early_stage[stage];
      if (stage == STAGE_FAIL_CLOSED) begin
        early_next.fail_closed = audit_decision_fail_closed_s2;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        early_stage[stage+1] <= early_next;
      end
    end
  end

  // STAGE E
  late_t late_stage[STAGE_E:STAGE_F1];
  order_fields_t order_fields_s7;
  level_select_t level_select_s7;

  wptr_decision_operands u_operands (
      .valid_s7(stage_valid[STAGE_E]),
      .early_s7(early_stage[STAGE_E]),
      .instrument_decision_attr_s7(instrument_decision_attr_s7),
      .ticks_s7(instrument_decision_ticks_s7),
      .reference_s7(instrument_decision_reference_s7),
      .account_decision_attr_s7(account_decision_attr_s7),
      .order_decision_view_s7(order_decision_view_s7),
      .operands_s7(decision_arith_operands_s7),
      .level_select_s7(level_select_s7),
      .late_s7(late_stage[STAGE_E]),
      .order_fields_s7(order_fields_s7)
  );

  assign decision_account_level_select_s7 = level_select_s7;
  assign decision_position_levels_s7 = level_select_s7;

  // STAGES 7 TO 22
  for (genvar stage = STAGE_E; stage < STAGE_F1; stage++) begin : g_late
    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        late_stage[stage+1] <= late_stage[stage];
      end
    end
  end

  // ACCOUNT LIMITS, STAGES 7 TO 10
  level_limits_t account_limits_stage[STAGE_E:STAGE_LIMITS];

  assign account_limits_stage[STAGE_E] = '{
          max_order_quantity: account_decision_attr_s7.max_order_quantity,
          max_order_notional: account_decision_attr_s7.max_order_notional,
          open_limit: account_decision_attr_s7.open_limit
      };

  for (genvar stage = STAGE_E; stage < STAGE_LIMITS; stage++) begin : g_limits
    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        account_limits_stage[stage+1] <= account_limits_stage[stage];
      end
    end
  end

  assign decision_arith_limits_s10 = '{
          account: account_limits_stage[STAGE_LIMITS],
          group: account_decision_group_limits_s10,
          firm: account_decision_firm_limits_s10
      };

  // ARITHMETIC REASONS
  // verilator lint_off UNUSEDSIGNAL
  arith_out_t   arith_result_s19;  // notionals go to the position unit
  // verilator lint_on UNUSEDSIGNAL
  reason_mask_t arith_reasons_s20;

  assign arith_result_s19 = arith_decision_result_s19;

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_ARITH_OUT]) begin
      arith_reasons_s20 <= arith_result_s19.reasons & ARITH_REASONS;
    end
  end

  // LINKS
  // Registered once and read by D-1, so a change is seen two cycles later.
  logic [STRATEGY_PORTS-1:0] strategy_link_q;
  logic [VENUE_PORTS-1:0] venue_link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strategy_link_q <= '0;
      venue_link_q <= '0;
    end else begin
      strategy_link_q <= strategy_link_up;
      venue_link_q <= venue_link_up;
    end
  end

  // D-1
  // The gate level is already the CONTROL flop, so it is read here unregistered.
  // verilator lint_off UNUSEDSIGNAL
  late_t late_s20;
  // verilator lint_on UNUSEDSIGNAL
  reason_mask_t applies_s20;
  reason_mask_t static_s20;
  logic by_reasons_s20;
  logic fixed_accept_s20;

  assign late_s20 = late_stage[STAGE_D1];

  always_comb begin
    by_reasons_s20   = 1'b1;
    fixed_accept_s20 = 1'b0;
    case (late_s20.kind)
      KIND_NEW: applies_s20 = APPLIES_NEW;
      KIND_REPLACE: applies_s20 = APPLIES_REPLACE;
      KIND_CANCEL: applies_s20 = APPLIES_CANCEL;
      KIND_MALFORMED: applies_s20 = APPLIES_MALFORMED;
      KIND_STEP: applies_s20 = APPLIES_STEP;
      KIND_REPORT: begin
        applies_s20 = '0;
        by_reasons_s20 = 1'b0;
        fixed_accept_s20 = late_s20.report_applied;
      end
      KIND_QUERY: begin
        applies_s20 = '0;
        by_reasons_s20 = 1'b0;
        fixed_accept_s20 = 1'b1;
      end
      default: begin
        applies_s20 = '0;
        by_reasons_s20 = 1'b0;
      end
    endcase
  end

  always_comb begin
    static_s20 = arith_reasons_s20;
    static_s20[REASON_MALFORMED] = late_s20.kind == KIND_MALFORMED;
    static_s20[REASON_GATE_CLOSED] = !csr_decision_gate_open;
    static_s20[REASON_SESSION_NOT_PERMITTED] = late_s20.session_blocked;
    static_s20[REASON_KILL] = !strategy_link_q[late_s20.session];
    static_s20[REASON_INSTRUMENT_STATE] = late_s20.instrument_closed;
    static_s20[REASON_VENUE_NOT_ALLOWED] = late_s20.venue_not_allowed;
    static_s20[REASON_VENUE_DOWN] = !venue_link_q[late_s20.venue];
    static_s20[REASON_AUDIT_FAIL_CLOSED] = late_s20.fail_closed;
    static_s20 &= applies_s20;
  end

  assign decision_account_kill_lookup_valid_s20 = stage_valid[STAGE_D1]
      && (late_s20.kind == KIND_NEW || late_s20.kind == KIND_REPLACE);
  assign decision_account_kill_lookup_account_s20 = late_s20.account;
  assign decision_account_kill_lookup_group_s20 = late_s20.group;
  assign decision_account_kill_lookup_firm_s20 = late_s20.firm;

  assign decision_egress_credit_s20 = '{
          valid: stage_valid[STAGE_D1] && late_s20.credit_kind != CREDIT_NONE,
          kind: late_s20.credit_kind,
          venue: late_s20.credit_venue
      };

  reason_mask_t applies_s21;
  reason_mask_t static_s21;
  logic by_reasons_s21;
  logic fixed_accept_s21;

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_D1]) begin
      applies_s21 <= applies_s20;
      static_s21 <= static_s20;
      by_reasons_s21 <= by_reasons_s20;
      fixed_accept_s21 <= fixed_accept_s20;
    end
  end

  // D
  reason_mask_t kill_s21;
  reason_mask_t mask_if_ahead_commits;
  reason_mask_t mask_if_ahead_rejected;
  logic reject_if_ahead_commits;
  logic reject_if_ahead_rejected;
  logic accept_d;
  logic accept_q;

  always_comb begin
    kill_s21 = '0;
    kill_s21[REASON_KILL] = account_decision_kill_s21;
    mask_if_ahead_commits = static_s21 | ((kill_s21 | order_decision_vote_s21.if_ahead_commits
        | position_decision_vote_s21.if_ahead_commits | egress_decision_vote_s21.if_ahead_commits
        | rate_decision_vote_s21.if_ahead_commits) & applies_s21);
    mask_if_ahead_rejected = static_s21 | ((kill_s21 | order_decision_vote_s21.if_ahead_rejected
        | position_decision_vote_s21.if_ahead_rejected
        | egress_decision_vote_s21.if_ahead_rejected | rate_decision_vote_s21.if_ahead_rejected)
        & applies_s21);
  end

  assign reject_if_ahead_commits = |mask_if_ahead_commits;
  assign reject_if_ahead_rejected = |mask_if_ahead_rejected;

  // The one-cycle loop: the accept of the transaction ahead selects, and
  // this transaction's accept is registered for the one behind.
  assign accept_d = stage_valid[STAGE_D] && (by_reasons_s21 ?
      !(accept_q ? reject_if_ahead_commits : reject_if_ahead_rejected) : fixed_accept_s21);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept_d;
    end
  end

  reason_mask_t mask_s22;

  always_ff @(posedge clk) begin
    if (stage_valid[STAGE_D]) begin
      mask_s22 <= accept_q ? mask_if_ahead_commits : mask_if_ahead_rejected;
    end
  end

  // STAGE 22: REASON AND DECIDED TRANSACTION
  payload_t payload_s22;
  order_fields_t order_fields_s22;
  // verilator lint_off UNUSEDSIGNAL
  late_t late_s22;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] reason_s22;
  decided_t decided_s22;

  wptr_decision_ring #(
      .WIDTH($bits(payload_t)),
      .DELAY(PAYLOAD_DELAY)
  ) u_payload (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(stage_valid[STAGE_TXN]),
      .write_data(payload_s1),
      .read_enable(stage_valid[STAGE_F1-1]),
      .read_data(payload_s22)
  );

  wptr_decision_ring #(
      .WIDTH($bits(order_fields_t)),
      .DELAY(ORDER_FIELDS_DELAY)
  ) u_order_fields (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(stage_valid[STAGE_E]),
      .write_data(order_fields_s7),
      .read_enable(stage_valid[STAGE_F1-1]),
      .read_data(order_fields_s22)
  );

  assign late_s22 = late_stage[STAGE_F1];

  // Lowest code wins
  always_comb begin
    reason_s22 = 8'(REASON_NONE);
    for (int code = REASONS; code >= 1; code--) begin
      if (mask_s22[code]) begin
        reason_s22 = 8'(code);
      end
    end
  end

  always_comb begin
    logic strategy_record;
    logic sends_order;
    strategy_record = late_s22.kind == KIND_NEW || late_s22.kind == KIND_CANCEL
        || late_s22.kind == KIND_REPLACE || late_s22.kind == KIND_MALFORMED;
    sends_order = late_s22.kind == KIND_NEW || late_s22.kind == KIND_CANCEL
        || late_s22.kind == KIND_REPLACE || late_s22.kind == KIND_STEP;

    decided_s22 = '0;
    decided_s22.txn.valid = stage_valid[STAGE_F1];
    decided_s22.txn.source = payload_s22.source;
    decided_s22.txn.record_type = payload_s22.record_type;
    decided_s22.txn.malformed = payload_s22.malformed;
    decided_s22.txn.session = late_s22.session;
    decided_s22.txn.side = payload_s22.side;
    decided_s22.txn.venue = late_s22.venue;
    decided_s22.txn.instrument = payload_s22.instrument;
    decided_s22.txn.account = late_s22.account;
    decided_s22.txn.client_order_id = payload_s22.client_order_id;
    decided_s22.txn.price = payload_s22.price;
    decided_s22.txn.quantity = payload_s22.quantity;
    decided_s22.txn.tag = payload_s22.tag;
    decided_s22.txn.sequence_number = payload_s22.sequence_number;
    decided_s22.txn.cycle = payload_s22.cycle;
    decided_s22.txn.ptp = payload_s22.ptp;
    decided_s22.txn.bank = payload_s22.bank;

    decided_s22.accept = accept_q;
    case (late_s22.kind)
      KIND_NEW, KIND_CANCEL, KIND_REPLACE, KIND_MALFORMED: begin
        decided_s22.outcome = accept_q ? 8'(REASON_NONE) : reason_s22;
      end
      KIND_STEP: decided_s22.outcome = accept_q ? 8'(REASON_NONE) : 8'(OUTCOME_WALK_SKIP);
      KIND_REPORT: decided_s22.outcome = late_s22.report_outcome;
      default: decided_s22.outcome = 8'(REASON_NONE);
    endcase

    // A rejected new order owns no slot
    decided_s22.handle = late_s22.kind == KIND_NEW && !accept_q ? '0 : order_decision_handle_s22;

    decided_s22.send_venue = accept_q && sends_order;
    decided_s22.send_response = stage_valid[STAGE_F1] && !accept_q && strategy_record;
    if (decided_s22.send_venue) begin
      case (late_s22.kind)
        KIND_NEW: decided_s22.venue_type = TYPE_VENUE_NEW;
        KIND_REPLACE: decided_s22.venue_type = TYPE_VENUE_REPLACE;
        default: decided_s22.venue_type = TYPE_VENUE_CANCEL;
      endcase
    end

    decided_s22.order_session = order_fields_s22.session;
    decided_s22.order_side = order_fields_s22.side;
    decided_s22.order_venue = order_fields_s22.venue;
    decided_s22.order_instrument = order_fields_s22.instrument;
    decided_s22.order_account = order_fields_s22.account;
    decided_s22.order_client_id = order_fields_s22.client_order_id;
  end

  assign decision_order_accept_s22 = accept_q;
  assign decision_position_accept_s22 = accept_q;
  assign decision_egress_accept_s22 = accept_q;
  assign decision_audit_decided_s22 = decided_s22;
  assign decision_egress_decided_s22 = decided_s22;
  assign decision_csr_decided_s22 = decided_s22;
  assign decision_mass_cancel_decided_s22 = decided_s22;

endmodule
