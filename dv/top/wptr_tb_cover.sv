// Test plan cover points of the gate, bound into wptr_top.
module wptr_tb_cover
  import wptr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sync_rst_n,

    input decided_t decided_s22,

    // ports
    input logic [STRATEGY_PORTS-1:0] strategy_tvalid,
    input logic [STRATEGY_PORTS-1:0] response_tvalid,
    input logic [   VENUE_PORTS-1:0] venue_tvalid,
    input logic [   VENUE_PORTS-1:0] report_tvalid,
    input logic                      feed_valid,
    input logic                      axil_awvalid,
    input logic                      axil_wvalid,
    input logic                      axil_bvalid,
    input logic                      axil_arvalid,
    input logic                      axil_rvalid,
    input logic                      load_awvalid,
    input logic                      load_wvalid,
    input logic                      load_bvalid,
    input logic                      load_arvalid,
    input logic                      load_rvalid,
    input logic                      audit_awvalid,
    input logic                      audit_wvalid,
    input logic                      audit_bvalid,
    input logic [STRATEGY_PORTS-1:0] strategy_link_up,

    // mass cancel
    input logic                                                      mass_cancel_request,
    input wptr_csr_pkg::mass_cancel_command_t                        mass_cancel_command,
    input logic                                                      mass_cancel_ready,
    input logic                                                      mass_cancel_busy,
    input logic                               [2*STRATEGY_PORTS-1:0] mass_cancel_retry,

    // audit ring
    input logic [31:0] ring_dropped,
    input logic        ring_fail_closed,
    input logic        ring_consumer_write,
    input logic        ring_fail_closed_clear,
    input logic [31:0] ring_producer,

    // client-ID index placement
    input logic [INDEX_WAYS-1:0] index_ways_if_commits0_s20,
    input logic [INDEX_WAYS-1:0] index_ways_if_commits1_s20,
    input logic [INDEX_WAYS-1:0] index_ways_if_rejected0_s20,
    input logic [INDEX_WAYS-1:0] index_ways_if_rejected1_s20,
    input logic                  index_accept_s22,
    input logic                  index_key_write_s22,
    input logic                  index_table_s22,

    // position store placement
    input logic [1:0][POSITION_WAYS-1:0] position_used_s21,
    input logic                          position_created_s21,
    input logic                          position_new_choice_s21,
    input logic                          position_commits_s22
);

  localparam int unsigned HISTORY = 64;
  localparam int unsigned SOURCE_STEP = 16;
  localparam int unsigned SOURCE_QUERY = 17;

  // TRANSACTION CLASSES
  typedef enum logic [3:0] {
    CLASS_OTHER,
    CLASS_NEW,
    CLASS_CANCEL,
    CLASS_REPLACE,
    CLASS_FILL,
    CLASS_REPORT,
    CLASS_STEP
  } class_e;

  typedef enum logic [2:0] {
    DISTANCE_NONE,
    DISTANCE_1,
    DISTANCE_2,
    DISTANCE_3_TO_6,
    DISTANCE_7_TO_23,
    DISTANCE_24_UP
  } distance_e;

  typedef struct packed {
    logic             valid;
    logic [31:0]      cycle;
    class_e           kind;
    logic             names_order;
    slot_t            slot;
    generation_t      generation;
    logic             strategy;
    session_t         session;
    client_id_t       client_order_id;
    logic             order_check;       // new order or replace
    logic             has_header;
    account_t         account;
    instrument_t      instrument;
    logic             sends_venue;
    venue_t           venue;
    logic             new_order;
    index_bucket_t    index_bucket0;
    index_bucket_t    index_bucket1;
    position_bucket_t position_bucket0;
    position_bucket_t position_bucket1;
  } entry_t;

  function automatic distance_e distance_of(input logic [31:0] later, input logic [31:0] earlier);
    logic [31:0] gap;
    gap = later - earlier;
    if (gap == 32'd1) return DISTANCE_1;
    if (gap == 32'd2) return DISTANCE_2;
    if (gap <= 32'd6) return DISTANCE_3_TO_6;
    if (gap <= 32'd23) return DISTANCE_7_TO_23;
    return DISTANCE_24_UP;
  endfunction

  // DECIDED TRANSACTION
  txn_t txn;
  logic decided_valid;
  logic is_strategy;
  logic is_report;
  logic is_step;
  logic is_query;
  logic [7:0] outcome;
  entry_t current;

  assign txn = decided_s22.txn;
  assign decided_valid = txn.valid;
  assign is_strategy = txn.source < 5'(STRATEGY_PORTS);
  assign is_report = txn.source >= 5'(STRATEGY_PORTS) && txn.source < 5'(SOURCE_STEP);
  assign is_step = txn.source == 5'(SOURCE_STEP);
  assign is_query = txn.source == 5'(SOURCE_QUERY);
  assign outcome = decided_s22.outcome;

  always_comb begin
    current = '0;
    current.valid = decided_valid;
    current.cycle = txn.cycle[31:0];
    current.kind = CLASS_OTHER;
    if (!txn.malformed) begin
      if (is_strategy) begin
        case (txn.record_type)
          TYPE_NEW_ORDER: current.kind = CLASS_NEW;
          TYPE_CANCEL: current.kind = CLASS_CANCEL;
          TYPE_REPLACE: current.kind = CLASS_REPLACE;
          default: current.kind = CLASS_OTHER;
        endcase
      end else if (is_report) begin
        current.kind = txn.record_type == TYPE_FILL ? CLASS_FILL : CLASS_REPORT;
      end else if (is_step) begin
        current.kind = CLASS_STEP;
      end
    end

    // A rejected new order, an unknown order and a discarded report name no order.
    case (current.kind)
      CLASS_NEW: current.names_order = decided_s22.accept;
      CLASS_CANCEL, CLASS_REPLACE: current.names_order = outcome != REASON_UNKNOWN_ORDER;
      CLASS_FILL, CLASS_REPORT:
      current.names_order = outcome != OUTCOME_STALE_HANDLE && outcome != OUTCOME_EPOCH_MISMATCH;
      CLASS_STEP: current.names_order = 1'b1;
      default: current.names_order = 1'b0;
    endcase
    current.slot = decided_s22.handle.slot;
    current.generation = decided_s22.handle.generation;

    current.strategy = is_strategy && !txn.malformed;
    current.session = txn.session;
    current.client_order_id = txn.client_order_id;
    current.order_check = current.kind == CLASS_NEW || current.kind == CLASS_REPLACE;
    current.has_header = (is_strategy || is_report) && !txn.malformed;
    current.account = txn.account;
    current.instrument = txn.instrument;
    current.sends_venue = decided_s22.send_venue;
    current.venue = is_step ? decided_s22.order_venue : txn.venue;
    current.new_order = current.kind == CLASS_NEW;
    current.index_bucket0 = txn.index_bucket0;
    current.index_bucket1 = txn.index_bucket1;
    current.position_bucket0 = txn.position_bucket0;
    current.position_bucket1 = txn.position_bucket1;
  end

  // HISTORY OF DECIDED TRANSACTIONS
  // Pairs further apart than the history are not seen, which only lowers the
  // counts of the longest distance bin.
  entry_t history[HISTORY];

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      for (int index = 0; index < HISTORY; index++) history[index].valid <= 1'b0;
    end else if (decided_valid) begin
      history[0] <= current;
      for (int index = 1; index < HISTORY; index++) history[index] <= history[index-1];
    end
  end

  // NEAREST EARLIER TRANSACTION ON THE SAME ORDER, KEY OR RESOURCE
  entry_t order_match;
  entry_t key_match;
  entry_t account_match;
  entry_t position_match;
  entry_t venue_match;
  entry_t position_bucket_match;
  entry_t index_bucket_match;

  always_comb begin
    order_match = '0;
    key_match = '0;
    account_match = '0;
    position_match = '0;
    venue_match = '0;
    position_bucket_match = '0;
    index_bucket_match = '0;
    for (int index = HISTORY - 1; index >= 0; index--) begin
      if (history[index].valid) begin
        if (current.names_order && history[index].names_order
            && history[index].slot == current.slot
            && history[index].generation == current.generation) begin
          order_match = history[index];
        end
        if (current.strategy && history[index].strategy && history[index].session == current.session
            && history[index].client_order_id == current.client_order_id) begin
          key_match = history[index];
        end
        if (current.order_check && history[index].order_check
            && history[index].account == current.account) begin
          account_match = history[index];
        end
        if ((current.order_check || current.kind == CLASS_FILL)
            && (history[index].order_check || history[index].kind == CLASS_FILL)
            && history[index].account == current.account
            && history[index].instrument == current.instrument) begin
          position_match = history[index];
        end
        if (current.sends_venue && history[index].sends_venue
            && history[index].venue == current.venue) begin
          venue_match = history[index];
        end
        if (current.new_order && history[index].new_order
            && (history[index].account != current.account
                || history[index].instrument != current.instrument)
            && (history[index].position_bucket0 == current.position_bucket0
                || history[index].position_bucket1 == current.position_bucket1)) begin
          position_bucket_match = history[index];
        end
        if (current.new_order && history[index].new_order
            && (history[index].session != current.session
                || history[index].client_order_id != current.client_order_id)
            && (history[index].index_bucket0 == current.index_bucket0
                || history[index].index_bucket1 == current.index_bucket1)) begin
          index_bucket_match = history[index];
        end
      end
    end
  end

  distance_e order_distance;
  distance_e key_distance;
  distance_e account_distance;
  distance_e position_distance;
  distance_e venue_distance;
  distance_e position_bucket_distance;
  distance_e index_bucket_distance;

  assign order_distance = order_match.valid ? distance_of(
      current.cycle, order_match.cycle
  ) : DISTANCE_NONE;
  assign key_distance = key_match.valid ? distance_of(
      current.cycle, key_match.cycle
  ) : DISTANCE_NONE;
  assign account_distance = account_match.valid ? distance_of(
      current.cycle, account_match.cycle
  ) : DISTANCE_NONE;
  assign position_distance = position_match.valid ? distance_of(
      current.cycle, position_match.cycle
  ) : DISTANCE_NONE;
  assign venue_distance = venue_match.valid ? distance_of(
      current.cycle, venue_match.cycle
  ) : DISTANCE_NONE;
  assign position_bucket_distance = position_bucket_match.valid ? distance_of(
      current.cycle, position_bucket_match.cycle
  ) : DISTANCE_NONE;
  assign index_bucket_distance = index_bucket_match.valid ? distance_of(
      current.cycle, index_bucket_match.cycle
  ) : DISTANCE_NONE;

  function automatic logic order_pair(input class_e earlier, input class_e later);
    return decided_valid && order_match.valid && order_match.kind == earlier
        && current.kind == later;
  endfunction

  function automatic logic report_pair();
    return decided_valid && order_match.valid
        && (order_match.kind == CLASS_FILL || order_match.kind == CLASS_REPORT)
        && (current.kind == CLASS_FILL || current.kind == CLASS_REPORT);
  endfunction

  function automatic logic pair_at(input class_e earlier, input class_e later,
                                   input distance_e distance);
    return order_pair(earlier, later) && order_distance == distance;
  endfunction

  function automatic logic next_cycle_pair(input class_e earlier, input class_e later,
                                           input logic next_cycle);
    return order_pair(earlier, later) && (order_distance == DISTANCE_1) == next_cycle;
  endfunction

  function automatic logic next_cycle_outcome(input class_e earlier, input class_e later,
                                              input logic next_cycle, input logic [7:0] code);
    return next_cycle_pair(earlier, later, next_cycle) && outcome == code;
  endfunction

  function automatic logic key_new_new_at(input distance_e distance);
    return decided_valid && key_match.valid && key_match.kind == CLASS_NEW
        && current.kind == CLASS_NEW && key_distance == distance;
  endfunction

  function automatic logic report_at(input distance_e distance);
    return report_pair() && order_distance == distance;
  endfunction

  // ORDER STATE SEEN BY STEPS
  logic replace_pending[ORDER_SLOTS];
  logic stepped[ORDER_SLOTS];
  session_t stepped_session[ORDER_SLOTS];
  logic applied;

  assign applied = decided_valid && is_report && outcome == REASON_NONE;

  always_ff @(posedge clk) begin
    if (decided_valid && current.kind == CLASS_NEW && decided_s22.accept) begin
      replace_pending[current.slot] <= 1'b0;
      stepped[current.slot] <= 1'b0;
    end
    if (decided_valid && current.kind == CLASS_REPLACE && decided_s22.accept) begin
      replace_pending[current.slot] <= 1'b1;
    end
    if (applied && (txn.record_type == TYPE_REPLACE_ACK || txn.record_type == TYPE_REPLACE_REJECT
                    || txn.record_type == TYPE_CANCELED || txn.record_type == TYPE_REJECTED)) begin
      replace_pending[current.slot] <= 1'b0;
    end
    if (decided_valid && is_step && decided_s22.accept) begin
      stepped[current.slot] <= 1'b1;
      stepped_session[current.slot] <= txn.session;
    end
  end

  logic step_on_replace_pending;
  logic cancel_reject_after_step;
  logic cancel_reject_after_step_link_down;

  assign step_on_replace_pending =
      decided_valid && is_step && decided_s22.accept && replace_pending[current.slot];
  assign cancel_reject_after_step =
      applied && txn.record_type == TYPE_CANCEL_REJECT && stepped[current.slot];
  assign cancel_reject_after_step_link_down =
      cancel_reject_after_step && !strategy_link_up[stepped_session[current.slot]];

  // MASS-CANCEL REQUESTS
  logic [STRATEGY_PORTS-1:0] link_up_q;
  logic [STRATEGY_PORTS-1:0] link_fell;
  logic [STRATEGY_PORTS-1:0] fell_while_busy;
  logic busy_q;
  logic host_accepted;

  assign link_fell = link_up_q & ~strategy_link_up;
  assign host_accepted = mass_cancel_request && mass_cancel_ready;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      link_up_q <= '0;
      busy_q <= 1'b0;
      fell_while_busy <= '0;
    end else begin
      link_up_q <= strategy_link_up;
      busy_q <= mass_cancel_busy;
      if (!mass_cancel_busy) fell_while_busy <= link_fell;
      else fell_while_busy <= fell_while_busy | link_fell;
    end
  end

  logic all_links_fall;
  logic second_disconnect;
  logic host_during_disconnect;
  logic link_back_during_walk;
  logic host_refused;

  assign all_links_fall = link_up_q == '1 && strategy_link_up == '0;
  assign second_disconnect = mass_cancel_busy && (link_fell & fell_while_busy) != '0;
  assign host_during_disconnect = host_accepted && mass_cancel_busy
      && !strategy_link_up[mass_cancel_command.session]
      && fell_while_busy[mass_cancel_command.session];
  assign link_back_during_walk = mass_cancel_busy && (~link_up_q & strategy_link_up) != '0;
  assign host_refused = mass_cancel_request && !mass_cancel_ready;

  // AUDIT RING
  logic [31:0] ring_dropped_q;
  logic ring_fail_closed_q;
  logic ring_dropped_since_clear;
  logic ring_reopened;
  logic [31:0] ring_producer_q;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      ring_dropped_q <= '0;
      ring_fail_closed_q <= 1'b0;
      ring_dropped_since_clear <= 1'b0;
      ring_reopened <= 1'b0;
      ring_producer_q <= '0;
    end else begin
      ring_dropped_q <= ring_dropped;
      ring_fail_closed_q <= ring_fail_closed;
      ring_producer_q <= ring_producer;
      if (ring_dropped != ring_dropped_q) ring_dropped_since_clear <= 1'b1;
      if (ring_fail_closed_q && !ring_fail_closed && ring_dropped_since_clear) begin
        ring_reopened <= 1'b1;
        ring_dropped_since_clear <= 1'b0;
      end
      if (ring_fail_closed) ring_reopened <= 1'b0;
    end
  end

  // CLIENT-ID INDEX PLACEMENT
  logic [1:0] index_full_if_commits_s21;
  logic [1:0] index_full_if_rejected_s21;
  logic [1:0] index_full_s21;
  logic [1:0] index_full_s22;

  always_ff @(posedge clk) begin
    index_full_if_commits_s21 <= {&index_ways_if_commits1_s20, &index_ways_if_commits0_s20};
    index_full_if_rejected_s21 <= {&index_ways_if_rejected1_s20, &index_ways_if_rejected0_s20};
    index_full_s22 <= index_full_s21;
  end

  // The placement of stage 21 takes the outcome of the transaction ahead, now in stage 22.
  assign index_full_s21 = index_accept_s22 ? index_full_if_commits_s21 : index_full_if_rejected_s21;

  // POSITION STORE PLACEMENT
  logic [1:0] position_full_created_s22;

  always_ff @(posedge clk) begin
    position_full_created_s22[0] <=
        position_created_s21 && &position_used_s21[0] && position_new_choice_s21;
    position_full_created_s22[1] <=
        position_created_s21 && &position_used_s21[1] && !position_new_choice_s21;
  end

  // RESET DURING TRANSFERS
  logic rst_n_q;
  logic [STRATEGY_PORTS-1:0] strategy_tvalid_q;
  logic [STRATEGY_PORTS-1:0] response_tvalid_q;
  logic [VENUE_PORTS-1:0] venue_tvalid_q;
  logic [VENUE_PORTS-1:0] report_tvalid_q;
  logic [13:0] support_valid_q;
  logic reset_start;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    strategy_tvalid_q <= strategy_tvalid;
    response_tvalid_q <= response_tvalid;
    venue_tvalid_q <= venue_tvalid;
    report_tvalid_q <= report_tvalid;
    support_valid_q <= {
      feed_valid,
      axil_awvalid,
      axil_wvalid,
      axil_bvalid,
      axil_arvalid,
      axil_rvalid,
      load_awvalid,
      load_wvalid,
      load_bvalid,
      load_arvalid,
      load_rvalid,
      audit_awvalid,
      audit_wvalid,
      audit_bvalid
    };
  end

  assign reset_start = rst_n_q && !rst_n;

  // COVER POINTS
  `define WPTR_COVER(name, condition) \
    name: cover property (@(posedge clk) condition);
  `define WPTR_OUTCOME(name, source_ok, record, code) \
    name: cover property (@(posedge clk) decided_valid && !txn.malformed && (source_ok) \
        && txn.record_type == (record) && outcome == (code));

  // NEW ORDER OUTCOMES
  `WPTR_OUTCOME(cover_new_accepted, is_strategy, TYPE_NEW_ORDER, REASON_NONE)
  `WPTR_OUTCOME(cover_new_gate_closed, is_strategy, TYPE_NEW_ORDER, REASON_GATE_CLOSED)
  `WPTR_OUTCOME(cover_new_session_not_permitted, is_strategy, TYPE_NEW_ORDER,
                REASON_SESSION_NOT_PERMITTED)
  `WPTR_OUTCOME(cover_new_kill, is_strategy, TYPE_NEW_ORDER, REASON_KILL)
  `WPTR_OUTCOME(cover_new_instrument_state, is_strategy, TYPE_NEW_ORDER, REASON_INSTRUMENT_STATE)
  `WPTR_OUTCOME(cover_new_venue_not_allowed, is_strategy, TYPE_NEW_ORDER, REASON_VENUE_NOT_ALLOWED)
  `WPTR_OUTCOME(cover_new_venue_down, is_strategy, TYPE_NEW_ORDER, REASON_VENUE_DOWN)
  `WPTR_OUTCOME(cover_new_duplicate_id, is_strategy, TYPE_NEW_ORDER, REASON_DUPLICATE_ID)
  `WPTR_OUTCOME(cover_new_lot, is_strategy, TYPE_NEW_ORDER, REASON_LOT)
  `WPTR_OUTCOME(cover_new_quantity_limit, is_strategy, TYPE_NEW_ORDER, REASON_QUANTITY_LIMIT)
  `WPTR_OUTCOME(cover_new_tick, is_strategy, TYPE_NEW_ORDER, REASON_TICK)
  `WPTR_OUTCOME(cover_new_collar, is_strategy, TYPE_NEW_ORDER, REASON_COLLAR)
  `WPTR_OUTCOME(cover_new_stale_reference, is_strategy, TYPE_NEW_ORDER, REASON_STALE_REFERENCE)
  `WPTR_OUTCOME(cover_new_notional_overflow, is_strategy, TYPE_NEW_ORDER, REASON_NOTIONAL_OVERFLOW)
  `WPTR_OUTCOME(cover_new_order_notional_limit, is_strategy, TYPE_NEW_ORDER,
                REASON_ORDER_NOTIONAL_LIMIT)
  `WPTR_OUTCOME(cover_new_rate_limit, is_strategy, TYPE_NEW_ORDER, REASON_RATE_LIMIT)
  `WPTR_OUTCOME(cover_new_position_limit, is_strategy, TYPE_NEW_ORDER, REASON_POSITION_LIMIT)
  `WPTR_OUTCOME(cover_new_account_open_limit, is_strategy, TYPE_NEW_ORDER,
                REASON_ACCOUNT_OPEN_LIMIT)
  `WPTR_OUTCOME(cover_new_group_open_limit, is_strategy, TYPE_NEW_ORDER, REASON_GROUP_OPEN_LIMIT)
  `WPTR_OUTCOME(cover_new_firm_open_limit, is_strategy, TYPE_NEW_ORDER, REASON_FIRM_OPEN_LIMIT)
  `WPTR_OUTCOME(cover_new_position_bucket_full, is_strategy, TYPE_NEW_ORDER,
                REASON_POSITION_BUCKET_FULL)
  `WPTR_OUTCOME(cover_new_order_index_full, is_strategy, TYPE_NEW_ORDER, REASON_ORDER_INDEX_FULL)
  `WPTR_OUTCOME(cover_new_order_table_full, is_strategy, TYPE_NEW_ORDER, REASON_ORDER_TABLE_FULL)
  `WPTR_OUTCOME(cover_new_venue_busy, is_strategy, TYPE_NEW_ORDER, REASON_VENUE_BUSY)
  `WPTR_OUTCOME(cover_new_audit_fail_closed, is_strategy, TYPE_NEW_ORDER, REASON_AUDIT_FAIL_CLOSED)

  // REPLACE OUTCOMES
  `WPTR_OUTCOME(cover_replace_accepted, is_strategy, TYPE_REPLACE, REASON_NONE)
  `WPTR_OUTCOME(cover_replace_gate_closed, is_strategy, TYPE_REPLACE, REASON_GATE_CLOSED)
  `WPTR_OUTCOME(cover_replace_session_not_permitted, is_strategy, TYPE_REPLACE,
                REASON_SESSION_NOT_PERMITTED)
  `WPTR_OUTCOME(cover_replace_kill, is_strategy, TYPE_REPLACE, REASON_KILL)
  `WPTR_OUTCOME(cover_replace_instrument_state, is_strategy, TYPE_REPLACE, REASON_INSTRUMENT_STATE)
  `WPTR_OUTCOME(cover_replace_venue_not_allowed, is_strategy, TYPE_REPLACE,
                REASON_VENUE_NOT_ALLOWED)
  `WPTR_OUTCOME(cover_replace_venue_down, is_strategy, TYPE_REPLACE, REASON_VENUE_DOWN)
  `WPTR_OUTCOME(cover_replace_unknown_order, is_strategy, TYPE_REPLACE, REASON_UNKNOWN_ORDER)
  `WPTR_OUTCOME(cover_replace_cancel_pending, is_strategy, TYPE_REPLACE, REASON_CANCEL_PENDING)
  `WPTR_OUTCOME(cover_replace_replace_pending, is_strategy, TYPE_REPLACE, REASON_REPLACE_PENDING)
  `WPTR_OUTCOME(cover_replace_lot, is_strategy, TYPE_REPLACE, REASON_LOT)
  `WPTR_OUTCOME(cover_replace_quantity_limit, is_strategy, TYPE_REPLACE, REASON_QUANTITY_LIMIT)
  `WPTR_OUTCOME(cover_replace_tick, is_strategy, TYPE_REPLACE, REASON_TICK)
  `WPTR_OUTCOME(cover_replace_collar, is_strategy, TYPE_REPLACE, REASON_COLLAR)
  `WPTR_OUTCOME(cover_replace_stale_reference, is_strategy, TYPE_REPLACE, REASON_STALE_REFERENCE)
  `WPTR_OUTCOME(cover_replace_notional_overflow, is_strategy, TYPE_REPLACE,
                REASON_NOTIONAL_OVERFLOW)
  `WPTR_OUTCOME(cover_replace_order_notional_limit, is_strategy, TYPE_REPLACE,
                REASON_ORDER_NOTIONAL_LIMIT)
  `WPTR_OUTCOME(cover_replace_rate_limit, is_strategy, TYPE_REPLACE, REASON_RATE_LIMIT)
  `WPTR_OUTCOME(cover_replace_position_limit, is_strategy, TYPE_REPLACE, REASON_POSITION_LIMIT)
  `WPTR_OUTCOME(cover_replace_account_open_limit, is_strategy, TYPE_REPLACE,
                REASON_ACCOUNT_OPEN_LIMIT)
  `WPTR_OUTCOME(cover_replace_group_open_limit, is_strategy, TYPE_REPLACE, REASON_GROUP_OPEN_LIMIT)
  `WPTR_OUTCOME(cover_replace_firm_open_limit, is_strategy, TYPE_REPLACE, REASON_FIRM_OPEN_LIMIT)
  `WPTR_OUTCOME(cover_replace_venue_busy, is_strategy, TYPE_REPLACE, REASON_VENUE_BUSY)
  `WPTR_OUTCOME(cover_replace_audit_fail_closed, is_strategy, TYPE_REPLACE,
                REASON_AUDIT_FAIL_CLOSED)

  // CANCEL OUTCOMES
  `WPTR_OUTCOME(cover_cancel_accepted, is_strategy, TYPE_CANCEL, REASON_NONE)
  `WPTR_OUTCOME(cover_cancel_venue_down, is_strategy, TYPE_CANCEL, REASON_VENUE_DOWN)
  `WPTR_OUTCOME(cover_cancel_unknown_order, is_strategy, TYPE_CANCEL, REASON_UNKNOWN_ORDER)
  `WPTR_OUTCOME(cover_cancel_cancel_pending, is_strategy, TYPE_CANCEL, REASON_CANCEL_PENDING)
  `WPTR_OUTCOME(cover_cancel_venue_busy, is_strategy, TYPE_CANCEL, REASON_VENUE_BUSY)

  // REPORT OUTCOMES
  `WPTR_OUTCOME(cover_new_ack_applied, is_report, TYPE_NEW_ACK, REASON_NONE)
  `WPTR_OUTCOME(cover_new_ack_stale_handle, is_report, TYPE_NEW_ACK, OUTCOME_STALE_HANDLE)
  `WPTR_OUTCOME(cover_new_ack_epoch_mismatch, is_report, TYPE_NEW_ACK, OUTCOME_EPOCH_MISMATCH)
  `WPTR_OUTCOME(cover_new_ack_echo_mismatch, is_report, TYPE_NEW_ACK, OUTCOME_ECHO_MISMATCH)
  `WPTR_OUTCOME(cover_replace_ack_applied, is_report, TYPE_REPLACE_ACK, REASON_NONE)
  `WPTR_OUTCOME(cover_replace_ack_stale_handle, is_report, TYPE_REPLACE_ACK, OUTCOME_STALE_HANDLE)
  `WPTR_OUTCOME(cover_replace_ack_epoch_mismatch, is_report, TYPE_REPLACE_ACK,
                OUTCOME_EPOCH_MISMATCH)
  `WPTR_OUTCOME(cover_replace_ack_echo_mismatch, is_report, TYPE_REPLACE_ACK, OUTCOME_ECHO_MISMATCH)
  `WPTR_OUTCOME(cover_replace_ack_unexpected, is_report, TYPE_REPLACE_ACK, OUTCOME_UNEXPECTED)
  `WPTR_OUTCOME(cover_replace_reject_applied, is_report, TYPE_REPLACE_REJECT, REASON_NONE)
  `WPTR_OUTCOME(cover_replace_reject_stale_handle, is_report, TYPE_REPLACE_REJECT,
                OUTCOME_STALE_HANDLE)
  `WPTR_OUTCOME(cover_replace_reject_epoch_mismatch, is_report, TYPE_REPLACE_REJECT,
                OUTCOME_EPOCH_MISMATCH)
  `WPTR_OUTCOME(cover_replace_reject_echo_mismatch, is_report, TYPE_REPLACE_REJECT,
                OUTCOME_ECHO_MISMATCH)
  `WPTR_OUTCOME(cover_replace_reject_unexpected, is_report, TYPE_REPLACE_REJECT, OUTCOME_UNEXPECTED)
  `WPTR_OUTCOME(cover_fill_applied, is_report, TYPE_FILL, REASON_NONE)
  `WPTR_OUTCOME(cover_fill_stale_handle, is_report, TYPE_FILL, OUTCOME_STALE_HANDLE)
  `WPTR_OUTCOME(cover_fill_epoch_mismatch, is_report, TYPE_FILL, OUTCOME_EPOCH_MISMATCH)
  `WPTR_OUTCOME(cover_fill_echo_mismatch, is_report, TYPE_FILL, OUTCOME_ECHO_MISMATCH)
  `WPTR_OUTCOME(cover_fill_overfill, is_report, TYPE_FILL, OUTCOME_OVERFILL)
  `WPTR_OUTCOME(cover_canceled_applied, is_report, TYPE_CANCELED, REASON_NONE)
  `WPTR_OUTCOME(cover_canceled_stale_handle, is_report, TYPE_CANCELED, OUTCOME_STALE_HANDLE)
  `WPTR_OUTCOME(cover_canceled_epoch_mismatch, is_report, TYPE_CANCELED, OUTCOME_EPOCH_MISMATCH)
  `WPTR_OUTCOME(cover_canceled_echo_mismatch, is_report, TYPE_CANCELED, OUTCOME_ECHO_MISMATCH)
  `WPTR_OUTCOME(cover_rejected_applied, is_report, TYPE_REJECTED, REASON_NONE)
  `WPTR_OUTCOME(cover_rejected_stale_handle, is_report, TYPE_REJECTED, OUTCOME_STALE_HANDLE)
  `WPTR_OUTCOME(cover_rejected_epoch_mismatch, is_report, TYPE_REJECTED, OUTCOME_EPOCH_MISMATCH)
  `WPTR_OUTCOME(cover_rejected_echo_mismatch, is_report, TYPE_REJECTED, OUTCOME_ECHO_MISMATCH)
  `WPTR_OUTCOME(cover_cancel_reject_applied, is_report, TYPE_CANCEL_REJECT, REASON_NONE)
  `WPTR_OUTCOME(cover_cancel_reject_stale_handle, is_report, TYPE_CANCEL_REJECT,
                OUTCOME_STALE_HANDLE)
  `WPTR_OUTCOME(cover_cancel_reject_epoch_mismatch, is_report, TYPE_CANCEL_REJECT,
                OUTCOME_EPOCH_MISMATCH)
  `WPTR_OUTCOME(cover_cancel_reject_echo_mismatch, is_report, TYPE_CANCEL_REJECT,
                OUTCOME_ECHO_MISMATCH)
  `WPTR_OUTCOME(cover_cancel_reject_unexpected, is_report, TYPE_CANCEL_REJECT, OUTCOME_UNEXPECTED)

  // STEPS, QUERIES AND MALFORMED RECORDS
  `WPTR_OUTCOME(cover_step_accepted, is_step, TYPE_MASS_CANCEL, REASON_NONE)
  `WPTR_OUTCOME(cover_step_walk_skip, is_step, TYPE_MASS_CANCEL, OUTCOME_WALK_SKIP)
  `WPTR_OUTCOME(cover_query_taken, is_query, TYPE_EXPOSURE_QUERY, REASON_NONE)
  `WPTR_COVER(cover_strategy_malformed,
              decided_valid && is_strategy && txn.malformed && outcome == REASON_MALFORMED)
  `WPTR_COVER(cover_report_malformed,
              decided_valid && is_report && txn.malformed && outcome == REASON_MALFORMED)

  // ONE ORDER: FILL AND REPLACE
  `WPTR_COVER(cover_order_fill_replace_1, pair_at(CLASS_FILL, CLASS_REPLACE, DISTANCE_1))
  `WPTR_COVER(cover_order_fill_replace_2, pair_at(CLASS_FILL, CLASS_REPLACE, DISTANCE_2))
  `WPTR_COVER(cover_order_fill_replace_3_to_6, pair_at(CLASS_FILL, CLASS_REPLACE, DISTANCE_3_TO_6))
  `WPTR_COVER(cover_order_fill_replace_7_to_23, pair_at(CLASS_FILL, CLASS_REPLACE, DISTANCE_7_TO_23
              ))
  `WPTR_COVER(cover_order_fill_replace_24_up, pair_at(CLASS_FILL, CLASS_REPLACE, DISTANCE_24_UP))
  `WPTR_COVER(cover_order_replace_fill_1, pair_at(CLASS_REPLACE, CLASS_FILL, DISTANCE_1))
  `WPTR_COVER(cover_order_replace_fill_2, pair_at(CLASS_REPLACE, CLASS_FILL, DISTANCE_2))
  `WPTR_COVER(cover_order_replace_fill_3_to_6, pair_at(CLASS_REPLACE, CLASS_FILL, DISTANCE_3_TO_6))
  `WPTR_COVER(cover_order_replace_fill_7_to_23, pair_at(CLASS_REPLACE, CLASS_FILL, DISTANCE_7_TO_23
              ))
  `WPTR_COVER(cover_order_replace_fill_24_up, pair_at(CLASS_REPLACE, CLASS_FILL, DISTANCE_24_UP))

  // ONE ORDER: REPORTS AHEAD OF REPORTS
  `WPTR_COVER(cover_order_report_report_1, report_at(DISTANCE_1))
  `WPTR_COVER(cover_order_report_report_2, report_at(DISTANCE_2))
  `WPTR_COVER(cover_order_report_report_3_to_6, report_at(DISTANCE_3_TO_6))
  `WPTR_COVER(cover_order_report_report_7_to_23, report_at(DISTANCE_7_TO_23))
  `WPTR_COVER(cover_order_report_report_24_up, report_at(DISTANCE_24_UP))

  // ONE ORDER: YOUNG ORDERS AND PENDING STATES
  // Strategy records of one session are at least three cycles apart.
  `WPTR_COVER(cover_order_new_cancel_3_to_6, pair_at(CLASS_NEW, CLASS_CANCEL, DISTANCE_3_TO_6))
  `WPTR_COVER(cover_order_new_cancel_7_to_23, pair_at(CLASS_NEW, CLASS_CANCEL, DISTANCE_7_TO_23))
  `WPTR_COVER(cover_order_new_cancel_24_up, pair_at(CLASS_NEW, CLASS_CANCEL, DISTANCE_24_UP))
  `WPTR_COVER(cover_order_new_replace_3_to_6, pair_at(CLASS_NEW, CLASS_REPLACE, DISTANCE_3_TO_6))
  `WPTR_COVER(cover_order_new_replace_7_to_23, pair_at(CLASS_NEW, CLASS_REPLACE, DISTANCE_7_TO_23))
  `WPTR_COVER(cover_order_new_replace_24_up, pair_at(CLASS_NEW, CLASS_REPLACE, DISTANCE_24_UP))
  `WPTR_COVER(cover_order_replace_replace_3_to_6, pair_at(CLASS_REPLACE, CLASS_REPLACE,
                                                          DISTANCE_3_TO_6))
  `WPTR_COVER(cover_order_replace_replace_7_to_23, pair_at(CLASS_REPLACE, CLASS_REPLACE,
                                                           DISTANCE_7_TO_23))
  `WPTR_COVER(cover_order_replace_replace_24_up, pair_at(CLASS_REPLACE, CLASS_REPLACE,
                                                         DISTANCE_24_UP))
  `WPTR_COVER(cover_order_cancel_replace_3_to_6, pair_at(CLASS_CANCEL, CLASS_REPLACE,
                                                         DISTANCE_3_TO_6))
  `WPTR_COVER(cover_order_cancel_replace_7_to_23, pair_at(CLASS_CANCEL, CLASS_REPLACE,
                                                          DISTANCE_7_TO_23))
  `WPTR_COVER(cover_order_cancel_replace_24_up, pair_at(CLASS_CANCEL, CLASS_REPLACE, DISTANCE_24_UP
              ))

  // ONE KEY: DUPLICATE CLIENT ORDER ID
  `WPTR_COVER(cover_key_new_new_3_to_6, key_new_new_at(DISTANCE_3_TO_6))
  `WPTR_COVER(cover_key_new_new_7_to_23, key_new_new_at(DISTANCE_7_TO_23))
  `WPTR_COVER(cover_key_new_new_24_up, key_new_new_at(DISTANCE_24_UP))

  // ONE ORDER: MASS-CANCEL STEPS
  `WPTR_COVER(cover_step_then_cancel_1, next_cycle_outcome(CLASS_STEP, CLASS_CANCEL, 1'b1,
                                                           REASON_CANCEL_PENDING))
  `WPTR_COVER(cover_step_then_cancel_2_up, next_cycle_outcome(CLASS_STEP, CLASS_CANCEL, 1'b0,
                                                              REASON_CANCEL_PENDING))
  `WPTR_COVER(cover_cancel_then_step_1, next_cycle_outcome(CLASS_CANCEL, CLASS_STEP, 1'b1,
                                                           OUTCOME_WALK_SKIP))
  `WPTR_COVER(cover_cancel_then_step_2_up, next_cycle_outcome(CLASS_CANCEL, CLASS_STEP, 1'b0,
                                                              OUTCOME_WALK_SKIP))
  `WPTR_COVER(cover_fill_then_step_1, next_cycle_outcome(CLASS_FILL, CLASS_STEP, 1'b1,
                                                         OUTCOME_WALK_SKIP))
  `WPTR_COVER(cover_fill_then_step_2_up, next_cycle_outcome(CLASS_FILL, CLASS_STEP, 1'b0,
                                                            OUTCOME_WALK_SKIP))
  `WPTR_COVER(cover_step_then_fill_1, next_cycle_pair(CLASS_STEP, CLASS_FILL, 1'b1))
  `WPTR_COVER(cover_step_then_fill_2_up, next_cycle_pair(CLASS_STEP, CLASS_FILL, 1'b0))
  `WPTR_COVER(cover_step_then_replace_1, next_cycle_outcome(CLASS_STEP, CLASS_REPLACE, 1'b1,
                                                            REASON_CANCEL_PENDING))
  `WPTR_COVER(cover_step_then_replace_2_up, next_cycle_outcome(CLASS_STEP, CLASS_REPLACE, 1'b0,
                                                               REASON_CANCEL_PENDING))
  `WPTR_COVER(cover_step_on_replace_pending, step_on_replace_pending)
  `WPTR_COVER(cover_cancel_reject_after_step, cancel_reject_after_step)
  `WPTR_COVER(cover_cancel_reject_after_step_link_down, cancel_reject_after_step_link_down)

  // MASS-CANCEL REQUESTS
  `WPTR_COVER(cover_mass_all_links_fall, sync_rst_n && all_links_fall)
  `WPTR_COVER(cover_mass_host_during_disconnect, host_during_disconnect)
  `WPTR_COVER(cover_mass_second_disconnect, second_disconnect)
  `WPTR_COVER(cover_mass_link_back_during_walk, link_back_during_walk)
  `WPTR_COVER(cover_mass_venue_retry, mass_cancel_busy && mass_cancel_retry != '0)
  `WPTR_COVER(cover_mass_host_refused, host_refused)
  `WPTR_COVER(cover_mass_reset_during_walk, reset_start && busy_q)
  `WPTR_COVER(cover_mass_done, busy_q && !mass_cancel_busy && sync_rst_n)

  // ONE ACCOUNT, POSITION ENTRY, VENUE AND BUCKET
  `WPTR_COVER(cover_account_1, decided_valid && account_distance == DISTANCE_1)
  `WPTR_COVER(cover_account_2, decided_valid && account_distance == DISTANCE_2)
  `WPTR_COVER(cover_account_3_to_6, decided_valid && account_distance == DISTANCE_3_TO_6)
  `WPTR_COVER(cover_account_7_to_23, decided_valid && account_distance == DISTANCE_7_TO_23)
  `WPTR_COVER(cover_account_24_up, decided_valid && account_distance == DISTANCE_24_UP)
  `WPTR_COVER(cover_position_1, decided_valid && position_distance == DISTANCE_1)
  `WPTR_COVER(cover_position_2, decided_valid && position_distance == DISTANCE_2)
  `WPTR_COVER(cover_position_3_to_6, decided_valid && position_distance == DISTANCE_3_TO_6)
  `WPTR_COVER(cover_position_7_to_23, decided_valid && position_distance == DISTANCE_7_TO_23)
  `WPTR_COVER(cover_position_24_up, decided_valid && position_distance == DISTANCE_24_UP)
  `WPTR_COVER(cover_venue_1, decided_valid && venue_distance == DISTANCE_1)
  `WPTR_COVER(cover_venue_2, decided_valid && venue_distance == DISTANCE_2)
  `WPTR_COVER(cover_venue_3_to_6, decided_valid && venue_distance == DISTANCE_3_TO_6)
  `WPTR_COVER(cover_venue_7_to_23, decided_valid && venue_distance == DISTANCE_7_TO_23)
  `WPTR_COVER(cover_venue_24_up, decided_valid && venue_distance == DISTANCE_24_UP)
  `WPTR_COVER(cover_position_bucket_1, decided_valid && position_bucket_distance == DISTANCE_1)
  `WPTR_COVER(cover_position_bucket_2, decided_valid && position_bucket_distance == DISTANCE_2)
  `WPTR_COVER(cover_position_bucket_3_to_6,
              decided_valid && position_bucket_distance == DISTANCE_3_TO_6)
  `WPTR_COVER(cover_position_bucket_7_to_23,
              decided_valid && position_bucket_distance == DISTANCE_7_TO_23)
  `WPTR_COVER(cover_position_bucket_24_up,
              decided_valid && position_bucket_distance == DISTANCE_24_UP)
  `WPTR_COVER(cover_index_bucket_1, decided_valid && index_bucket_distance == DISTANCE_1)
  `WPTR_COVER(cover_index_bucket_2, decided_valid && index_bucket_distance == DISTANCE_2)
  `WPTR_COVER(cover_index_bucket_3_to_6, decided_valid && index_bucket_distance == DISTANCE_3_TO_6)
  `WPTR_COVER(cover_index_bucket_7_to_23,
              decided_valid && index_bucket_distance == DISTANCE_7_TO_23)
  `WPTR_COVER(cover_index_bucket_24_up, decided_valid && index_bucket_distance == DISTANCE_24_UP)

  // FULL BUCKETS
  `WPTR_COVER(cover_index_table0_full_placed1,
              index_key_write_s22 && index_table_s22 && index_full_s22[0])
  `WPTR_COVER(cover_index_table1_full_placed0,
              index_key_write_s22 && !index_table_s22 && index_full_s22[1])
  `WPTR_COVER(cover_position_table0_full_placed1,
              position_commits_s22 && position_full_created_s22[0])
  `WPTR_COVER(cover_position_table1_full_placed0,
              position_commits_s22 && position_full_created_s22[1])

  // AUDIT RING
  `WPTR_COVER(cover_ring_drop, sync_rst_n && ring_dropped != ring_dropped_q)
  `WPTR_COVER(
      cover_ring_fail_closed_without_drop,
      sync_rst_n && ring_fail_closed && !ring_fail_closed_q && ring_dropped == ring_dropped_q)
  `WPTR_COVER(cover_ring_consumer_write_while_closed, ring_consumer_write && ring_fail_closed)
  `WPTR_COVER(cover_ring_clear_while_closed, ring_fail_closed_clear && ring_fail_closed)
  `WPTR_COVER(cover_ring_reopen_write, ring_reopened && ring_producer != ring_producer_q)

  // RESET DURING TRANSFERS
  `WPTR_COVER(cover_reset_strategy_0, reset_start && strategy_tvalid_q[0])
  `WPTR_COVER(cover_reset_strategy_1, reset_start && strategy_tvalid_q[1])
  `WPTR_COVER(cover_reset_strategy_2, reset_start && strategy_tvalid_q[2])
  `WPTR_COVER(cover_reset_strategy_3, reset_start && strategy_tvalid_q[3])
  `WPTR_COVER(cover_reset_strategy_4, reset_start && strategy_tvalid_q[4])
  `WPTR_COVER(cover_reset_strategy_5, reset_start && strategy_tvalid_q[5])
  `WPTR_COVER(cover_reset_strategy_6, reset_start && strategy_tvalid_q[6])
  `WPTR_COVER(cover_reset_strategy_7, reset_start && strategy_tvalid_q[7])
  `WPTR_COVER(cover_reset_response_0, reset_start && response_tvalid_q[0])
  `WPTR_COVER(cover_reset_response_1, reset_start && response_tvalid_q[1])
  `WPTR_COVER(cover_reset_response_2, reset_start && response_tvalid_q[2])
  `WPTR_COVER(cover_reset_response_3, reset_start && response_tvalid_q[3])
  `WPTR_COVER(cover_reset_response_4, reset_start && response_tvalid_q[4])
  `WPTR_COVER(cover_reset_response_5, reset_start && response_tvalid_q[5])
  `WPTR_COVER(cover_reset_response_6, reset_start && response_tvalid_q[6])
  `WPTR_COVER(cover_reset_response_7, reset_start && response_tvalid_q[7])
  `WPTR_COVER(cover_reset_venue_0, reset_start && venue_tvalid_q[0])
  `WPTR_COVER(cover_reset_venue_1, reset_start && venue_tvalid_q[1])
  `WPTR_COVER(cover_reset_venue_2, reset_start && venue_tvalid_q[2])
  `WPTR_COVER(cover_reset_venue_3, reset_start && venue_tvalid_q[3])
  `WPTR_COVER(cover_reset_venue_4, reset_start && venue_tvalid_q[4])
  `WPTR_COVER(cover_reset_venue_5, reset_start && venue_tvalid_q[5])
  `WPTR_COVER(cover_reset_venue_6, reset_start && venue_tvalid_q[6])
  `WPTR_COVER(cover_reset_venue_7, reset_start && venue_tvalid_q[7])
  `WPTR_COVER(cover_reset_report_0, reset_start && report_tvalid_q[0])
  `WPTR_COVER(cover_reset_report_1, reset_start && report_tvalid_q[1])
  `WPTR_COVER(cover_reset_report_2, reset_start && report_tvalid_q[2])
  `WPTR_COVER(cover_reset_report_3, reset_start && report_tvalid_q[3])
  `WPTR_COVER(cover_reset_report_4, reset_start && report_tvalid_q[4])
  `WPTR_COVER(cover_reset_report_5, reset_start && report_tvalid_q[5])
  `WPTR_COVER(cover_reset_report_6, reset_start && report_tvalid_q[6])
  `WPTR_COVER(cover_reset_report_7, reset_start && report_tvalid_q[7])
  `WPTR_COVER(cover_reset_feed, reset_start && support_valid_q[13])
  `WPTR_COVER(cover_reset_axil_aw, reset_start && support_valid_q[12])
  `WPTR_COVER(cover_reset_axil_w, reset_start && support_valid_q[11])
  `WPTR_COVER(cover_reset_axil_b, reset_start && support_valid_q[10])
  `WPTR_COVER(cover_reset_axil_ar, reset_start && support_valid_q[9])
  `WPTR_COVER(cover_reset_axil_r, reset_start && support_valid_q[8])
  `WPTR_COVER(cover_reset_load_aw, reset_start && support_valid_q[7])
  `WPTR_COVER(cover_reset_load_w, reset_start && support_valid_q[6])
  `WPTR_COVER(cover_reset_load_b, reset_start && support_valid_q[5])
  `WPTR_COVER(cover_reset_load_ar, reset_start && support_valid_q[4])
  `WPTR_COVER(cover_reset_load_r, reset_start && support_valid_q[3])
  `WPTR_COVER(cover_reset_audit_aw, reset_start && support_valid_q[2])
  `WPTR_COVER(cover_reset_audit_w, reset_start && support_valid_q[1])
  `WPTR_COVER(cover_reset_audit_b, reset_start && support_valid_q[0])

  `undef WPTR_COVER
  `undef WPTR_OUTCOME

endmodule

bind wptr_top wptr_tb_cover u_tb_cover (
    .clk(clk),
    .rst_n(rst_n),
    .sync_rst_n(sync_rst_n),
    .decided_s22(decision_audit_decided_s22),
    .strategy_tvalid(s_strategy_tvalid),
    .response_tvalid(m_response_tvalid),
    .venue_tvalid(m_venue_tvalid),
    .report_tvalid(s_report_tvalid),
    .feed_valid(feed_valid),
    .axil_awvalid(s_axil_awvalid),
    .axil_wvalid(s_axil_wvalid),
    .axil_bvalid(s_axil_bvalid),
    .axil_arvalid(s_axil_arvalid),
    .axil_rvalid(s_axil_rvalid),
    .load_awvalid(s_axi_load_awvalid),
    .load_wvalid(s_axi_load_wvalid),
    .load_bvalid(s_axi_load_bvalid),
    .load_arvalid(s_axi_load_arvalid),
    .load_rvalid(s_axi_load_rvalid),
    .audit_awvalid(m_axi_audit_awvalid),
    .audit_wvalid(m_axi_audit_wvalid),
    .audit_bvalid(m_axi_audit_bvalid),
    .strategy_link_up(strategy_link_up),
    .mass_cancel_request(csr_mass_cancel_request),
    .mass_cancel_command(csr_mass_cancel_command),
    .mass_cancel_ready(mass_cancel_csr_ready),
    .mass_cancel_busy(mass_cancel_csr_busy),
    .mass_cancel_retry(u_mass_cancel.place_retry_q),
    .ring_dropped(audit_csr_dropped),
    .ring_fail_closed(audit_csr_fail_closed),
    .ring_consumer_write(csr_audit_consumer_write),
    .ring_fail_closed_clear(csr_audit_fail_closed_clear),
    .ring_producer(audit_csr_producer),
    .index_ways_if_commits0_s20(u_order.u_index.ways_if_commits[0]),
    .index_ways_if_commits1_s20(u_order.u_index.ways_if_commits[1]),
    .index_ways_if_rejected0_s20(u_order.u_index.ways_if_rejected[0]),
    .index_ways_if_rejected1_s20(u_order.u_index.ways_if_rejected[1]),
    .index_accept_s22(u_order.u_index.decision_order_accept_s22),
    .index_key_write_s22(u_order.u_index.key_write),
    .index_table_s22(u_order.u_index.placement_s22.table_id),
    .position_used_s21(u_position.commits_s22 ? u_position.g_update[1].u_update.used :
        u_position.g_update[0].u_update.used),
    .position_created_s21(u_position.commits_s22 ? u_position.g_update[1].u_update.created_s21 :
        u_position.g_update[0].u_update.created_s21),
    .position_new_choice_s21(u_position.commits_s22 ? u_position.g_update[1].u_update.new_choice :
        u_position.g_update[0].u_update.new_choice),
    .position_commits_s22(u_position.commits_s22)
);
