// Arithmetic operands, level selects and kept fields of a transaction at stage E.
module wptr_decision_operands
  import wptr_pkg::*;
  import wptr_decision_pkg::*;
(
    input  logic             valid_s7,
    input  early_t           early_s7,
    input  instrument_attr_t instrument_decision_attr_s7,
    input  tick_table_t      ticks_s7,
    input  reference_t       reference_s7,
    input  account_attr_t    account_decision_attr_s7,
    input  order_view_t      order_decision_view_s7,
    output arith_in_t        operands_s7,
    output level_select_t    level_select_s7,
    output late_t            late_s7,
    output order_fields_t    order_fields_s7
);

  // Only some fields of each record are read
  // verilator lint_off UNUSEDSIGNAL
  instrument_attr_t instrument_attr_s7;
  account_attr_t account_attr_s7;
  order_view_t view_s7;
  // verilator lint_on UNUSEDSIGNAL

  assign instrument_attr_s7 = instrument_decision_attr_s7;
  assign account_attr_s7 = account_decision_attr_s7;
  assign view_s7 = order_decision_view_s7;

  function automatic quantity_t above(quantity_t value, quantity_t floor);
    return value > floor ? value - floor : '0;
  endfunction

  // QUANTITIES OF THE BASE ORDER
  quantity_t remaining;  // R = T - F
  quantity_t new_remaining;  // T' - F of a replace
  quantity_t ack_remaining;  // T' - F of the pending replace
  quantity_t fill_release;

  assign remaining = above(view_s7.total, view_s7.filled);
  assign new_remaining = above(early_s7.quantity, view_s7.filled);
  assign ack_remaining = above(view_s7.pending_total, view_s7.filled);
  assign fill_release = early_s7.quantity < remaining ? early_s7.quantity : remaining;

  // OPERANDS
  logic check_order;

  assign check_order = early_s7.kind == KIND_NEW || early_s7.kind == KIND_REPLACE;

  always_comb begin
    operands_s7 = '0;
    operands_s7.valid = valid_s7;
    operands_s7.check_order = check_order;
    operands_s7.b_price = view_s7.price;
    operands_s7.b_quantity = remaining;

    case (early_s7.kind)
      KIND_NEW: begin
        operands_s7.a_price = early_s7.price;
        operands_s7.a_quantity = early_s7.quantity;
        operands_s7.b_price = '0;
        operands_s7.b_quantity = '0;
        operands_s7.order_quantity = early_s7.quantity;
      end
      KIND_REPLACE: begin
        operands_s7.a_price = early_s7.price;
        operands_s7.a_quantity = new_remaining;
        operands_s7.order_quantity = early_s7.quantity;
        operands_s7.quantity_floor = view_s7.filled;
      end
      KIND_REPORT: begin
        if (early_s7.fill) begin
          operands_s7.a_price = view_s7.price;
          operands_s7.a_quantity = fill_release;
        end else if (early_s7.replace_ack) begin
          operands_s7.a_price = view_s7.pending_price;
          operands_s7.a_quantity = ack_remaining;
        end
      end
      default: begin
      end
    endcase

    // New orders and replaces price with their own bank's M9, the base
    // reservation and everything else with the order's stored M9.
    operands_s7.m9 = check_order ? instrument_attr_s7.m9 : view_s7.m9;
    operands_s7.b_m9 = view_s7.m9;

    operands_s7.instrument_max_quantity = instrument_attr_s7.max_order_quantity;
    operands_s7.tick_table = ticks_s7;
    operands_s7.lot_inverse = instrument_attr_s7.lot_inverse;
    operands_s7.lot_bound = instrument_attr_s7.lot_bound;
    operands_s7.lot_shift = instrument_attr_s7.lot_shift;
    operands_s7.collar_bp = instrument_attr_s7.collar_bp;
    operands_s7.collar_min_width = instrument_attr_s7.collar_min_width;
    operands_s7.stale_threshold = instrument_attr_s7.stale_threshold;
    operands_s7.reference_price = reference_s7;
    operands_s7.ptp = early_s7.ptp;
  end

  // LEVELS
  // A cancel or replace uses the order's stored group and firm only when the
  // order it names repeats the record's header; otherwise it is rejected as
  // unknown, and the kill is looked up on the account entry's levels.
  logic base_present;
  logic base_matches;
  logic order_levels;

  assign base_present = view_s7.base_kind != BASE_NONE;
  assign base_matches = base_present && view_s7.account == early_s7.account
      && view_s7.instrument == early_s7.instrument && view_s7.side == early_s7.side
      && view_s7.venue == early_s7.venue;

  always_comb begin
    case (early_s7.kind)
      KIND_CANCEL, KIND_REPLACE: order_levels = base_matches;
      KIND_REPORT, KIND_STEP: order_levels = base_present;
      default: order_levels = 1'b0;
    endcase
  end

  assign level_select_s7.valid = valid_s7;
  assign level_select_s7.bank  = early_s7.bank;
  assign level_select_s7.group = order_levels ? view_s7.group : account_attr_s7.group;
  assign level_select_s7.firm  = order_levels ? view_s7.firm : account_attr_s7.firm;

  // KEPT FOR THE DECISION
  logic report_applied;

  assign report_applied = !early_s7.malformed && (view_s7.report_outcome == 8'(REASON_NONE)
      || view_s7.report_outcome == 8'(OUTCOME_OVERFILL));

  always_comb begin
    late_s7.kind = early_s7.kind;
    late_s7.session = early_s7.session;
    late_s7.venue = early_s7.venue;
    late_s7.account = early_s7.account;
    late_s7.group = level_select_s7.group;
    late_s7.firm = level_select_s7.firm;
    late_s7.credit_venue = early_s7.venue;

    case (early_s7.kind)
      KIND_NEW, KIND_REPLACE: late_s7.credit_kind = CREDIT_ORDER;
      KIND_CANCEL: late_s7.credit_kind = CREDIT_CANCEL;
      KIND_STEP: begin
        late_s7.credit_kind  = CREDIT_STEP;
        late_s7.credit_venue = view_s7.venue;
      end
      default: late_s7.credit_kind = CREDIT_NONE;
    endcase

    late_s7.fail_closed = early_s7.fail_closed;
    late_s7.session_blocked = !account_attr_s7.session_mask[early_s7.session];
    late_s7.instrument_closed = instrument_attr_s7.trading_state != TRADING_OPEN;
    late_s7.venue_not_allowed = !instrument_attr_s7.venue_mask[early_s7.venue];
    late_s7.report_applied = report_applied;
    late_s7.report_outcome = early_s7.malformed ? 8'(REASON_MALFORMED) : view_s7.report_outcome;
  end

  assign order_fields_s7 = '{
          session: view_s7.session,
          side: view_s7.side,
          venue: view_s7.venue,
          instrument: view_s7.instrument,
          account: view_s7.account,
          client_order_id: view_s7.client_order_id
      };

endmodule
