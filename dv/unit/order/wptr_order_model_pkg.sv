// Serial reference model of the live-order table for the order unit testbench.
package wptr_order_model_pkg;

  import wptr_pkg::*;

  // MODEL RULES
  // Ages are in cycles between the sequencing of two transactions.
  localparam int REPORT_MIN_AGE = 24;  // report after the new order it names
  localparam int FLAG_MIN_AGE = 24;  // report after the cancel or replace it answers
  localparam int INDEX_SEEN_AGE = 22;  // older new orders are found through the index
  localparam int PENDING_SEEN_AGE = 19;  // older replaces show in the order view
  localparam int YOUNG_SPAN = 21;
  localparam int HISTORY_CYCLES = 64;

  typedef logic [EXTRA_NOTIONAL_W-1:0] extra_notional_t;

  typedef enum int {
    KIND_IDLE,
    KIND_NEW,
    KIND_CANCEL,
    KIND_REPLACE,
    KIND_REPORT,
    KIND_STEP,
    KIND_QUERY,
    KIND_OTHER
  } kind_e;

  // CRC-32C
  function automatic logic [31:0] crc32c(input logic [71:0] bytes, input int length);
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    for (int index = 0; index < length; index++) begin
      state = state ^ {24'h0, bytes[index*8+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (state[0]) state = (state >> 1) ^ 32'h82F6_3B78;
        else state = state >> 1;
      end
    end
    return ~state;
  endfunction

  function automatic logic [31:0] key_hash(input session_t session, input client_id_t client);
    return crc32c({client, 5'b0, session}, 9);
  endfunction

  function automatic index_bucket_t key_bucket(input session_t session, input client_id_t client,
                                               input int table_id);
    logic [31:0] hash;
    hash = key_hash(session, client);
    return table_id == 0 ? hash[13:0] : hash[27:14];
  endfunction

  // TRANSACTION RECORD
  typedef struct {
    bit              valid;
    int              cycle;
    kind_e           kind;
    txn_t            txn;
    extra_notional_t extra_notional;
    bit              other_pass;
    epoch_t          epoch;           // EPOCH at sequencing
    group_t          group;
    firm_t           firm;
    m9_t             m9;
    // outputs seen at the unit ports
    order_view_t     view_seen;
    position_op_t    op_seen;
    position_apply_t apply_seen;
    vote_t           vote_seen;
    handle_t         handle_seen;
    // results
    bit              accept;
    reason_mask_t    reasons;
    logic [7:0]      outcome;
  } record_t;

  // ORDER STATE
  typedef struct {
    bit              live;
    generation_t     generation;
    int              create_cycle;
    session_t        session;
    client_id_t      client_order_id;
    account_t        account;
    instrument_t     instrument;
    side_e           side;
    venue_t          venue;
    group_t          group;
    firm_t           firm;
    m9_t             m9;
    epoch_t          epoch;
    price_t          price;
    quantity_t       total;
    quantity_t       filled;
    bit              cancel_pending;
    int              cancel_cycle;
    bit              replace_pending;
    int              replace_cycle;
    price_t          pending_price;
    quantity_t       pending_total;
    extra_notional_t extra_notional;
    int              table_id;
    index_bucket_t   bucket;
    int              way;
  } order_t;

  order_t orders[ORDER_SLOTS];
  bit way_valid[2][INDEX_BUCKETS][INDEX_WAYS];
  int live_count;
  int key_slot[logic [66:0]];
  record_t processed[HISTORY_CYCLES];  // by cycle, for the young-order window
  int live_list[$];  // live slots in no order
  int live_position[ORDER_SLOTS];

  // The transaction directly ahead, kept so that its effect can be undone or
  // added for the other hypothesis.
  typedef struct {
    bit              valid;
    int              cycle;
    bit              accepted;
    bit              new_order;
    bit              placed;
    int              table_id;
    index_bucket_t   bucket;
    int              way;
    bit              setter;
    int              slot;
    bit              set_cancel;
    bit              set_replace;
    bit              previous_cancel;
    bit              previous_replace;
    int              previous_cancel_cycle;
    int              previous_replace_cycle;
    price_t          previous_price;
    quantity_t       previous_total;
    extra_notional_t previous_extra;
    price_t          pending_price;
    quantity_t       pending_total;
    extra_notional_t extra_notional;
  } ahead_t;

  ahead_t ahead;
  bit toggled;  // evaluate with the other outcome of the transaction ahead

  function automatic logic [66:0] key_of(input session_t session, input client_id_t client);
    return {session, client};
  endfunction

  task automatic reset_model();
    for (int slot = 0; slot < ORDER_SLOTS; slot++) begin
      orders[slot].live = 1'b0;
      orders[slot].generation = '0;
    end
    for (int table_id = 0; table_id < 2; table_id++) begin
      for (int bucket = 0; bucket < INDEX_BUCKETS; bucket++) begin
        for (int way = 0; way < INDEX_WAYS; way++) begin
          way_valid[table_id][bucket][way] = 1'b0;
        end
      end
    end
    live_count = 0;
    key_slot.delete();
    live_list.delete();
    for (int index = 0; index < HISTORY_CYCLES; index++) begin
      processed[index].valid = 1'b0;
    end
    ahead.valid = 1'b0;
    toggled = 1'b0;
  endtask

  // STATE SEEN UNDER A HYPOTHESIS
  function automatic bit toggles(input int slot);
    return toggled && ahead.valid && ahead.setter && ahead.slot == slot;
  endfunction

  function automatic bit cancel_flag(input int slot);
    if (toggles(slot) && ahead.set_cancel) begin
      return ahead.accepted ? ahead.previous_cancel : 1'b1;
    end
    return orders[slot].cancel_pending;
  endfunction

  function automatic bit replace_flag(input int slot);
    if (toggles(slot) && ahead.set_replace) begin
      return ahead.accepted ? ahead.previous_replace : 1'b1;
    end
    return orders[slot].replace_pending;
  endfunction

  function automatic quantity_t replace_total(input int slot);
    if (toggles(slot) && ahead.set_replace) begin
      return ahead.accepted ? ahead.previous_total : ahead.pending_total;
    end
    return orders[slot].pending_total;
  endfunction

  function automatic extra_notional_t replace_extra(input int slot);
    if (toggles(slot) && ahead.set_replace) begin
      return ahead.accepted ? ahead.previous_extra : ahead.extra_notional;
    end
    return orders[slot].extra_notional;
  endfunction

  function automatic bit way_used(input int table_id, input index_bucket_t bucket, input int way);
    if (toggled && ahead.valid && ahead.new_order && ahead.placed && ahead.table_id == table_id
        && ahead.bucket == bucket && ahead.way == way) begin
      return !ahead.accepted;
    end
    return way_valid[table_id][bucket][way];
  endfunction

  function automatic int live_orders();
    if (toggled && ahead.valid && ahead.new_order) begin
      return ahead.accepted ? live_count - 1 : live_count + 1;
    end
    return live_count;
  endfunction

  function automatic int ways_in(input int table_id, input index_bucket_t bucket);
    int count;
    count = 0;
    for (int way = 0; way < INDEX_WAYS; way++) begin
      count += int'(way_used(table_id, bucket, way));
    end
    return count;
  endfunction

  // Placement of a new key: fewer used ways, table 0 on a tie, lowest free way.
  function automatic bit place(input index_bucket_t bucket0, input index_bucket_t bucket1,
                               output int table_id, output index_bucket_t bucket, output int way);
    int used0;
    int used1;
    used0 = ways_in(0, bucket0);
    used1 = ways_in(1, bucket1);
    table_id = used0 <= used1 ? 0 : 1;
    bucket = table_id == 0 ? bucket0 : bucket1;
    way = 0;
    if (used0 == INDEX_WAYS && used1 == INDEX_WAYS) return 1'b0;
    for (int candidate = INDEX_WAYS - 1; candidate >= 0; candidate--) begin
      if (!way_used(table_id, bucket, candidate)) way = candidate;
    end
    return 1'b1;
  endfunction

  // LOOKUPS
  function automatic int live_key_slot(input txn_t txn);
    logic [66:0] key;
    key = key_of(txn.session, txn.client_order_id);
    if (key_slot.exists(key)) return key_slot[key];
    return -1;
  endfunction

  // Base of a report or a mass-cancel step: live, same generation, and not
  // created within the report age.
  function automatic bit handle_base(input record_t record);
    int slot;
    slot = int'(record.txn.handle.slot);
    return orders[slot].live && orders[slot].generation == record.txn.handle.generation
        && record.cycle - orders[slot].create_cycle >= REPORT_MIN_AGE;
  endfunction

  function automatic reason_mask_t reason_bit(input reason_e reason);
    reason_mask_t mask;
    mask = '0;
    mask[int'(reason)] = 1'b1;
    return mask;
  endfunction

  function automatic quantity_t positive_difference(input quantity_t left, input quantity_t right);
    return left > right ? left - right : '0;
  endfunction

  // REPORT VALIDATION
  typedef struct {
    logic [7:0] outcome;
    bit         applied;
    bit         ends;
    bit         overfill;
  } report_result_t;

  function automatic report_result_t check_report(input record_t record);
    report_result_t result;
    order_t order;
    quantity_t remaining;
    quantity_t fill;
    order = orders[int'(record.txn.handle.slot)];
    remaining = order.total - order.filled;
    fill = record.txn.quantity;
    result.outcome = 8'(REASON_NONE);
    result.applied = 1'b0;
    result.ends = 1'b0;
    result.overfill = 1'b0;
    if (record.txn.malformed) begin
      result.outcome = 8'(REASON_MALFORMED);
    end else if (record.txn.handle.epoch != record.epoch) begin
      result.outcome = 8'(OUTCOME_EPOCH_MISMATCH);
    end else if (!handle_base(record)) begin
      result.outcome = 8'(OUTCOME_STALE_HANDLE);
    end else if (record.txn.account != order.account || record.txn.instrument != order.instrument
                 || record.txn.report_venue != order.venue) begin
      result.outcome = 8'(OUTCOME_ECHO_MISMATCH);
    end else if ((record.txn.record_type == TYPE_REPLACE_ACK
                  || record.txn.record_type == TYPE_REPLACE_REJECT)
                 && !(order.replace_pending
                      && record.cycle - order.replace_cycle >= FLAG_MIN_AGE)) begin
      result.outcome = 8'(OUTCOME_UNEXPECTED);
    end else if (record.txn.record_type == TYPE_CANCEL_REJECT
                 && !(order.cancel_pending
                      && record.cycle - order.cancel_cycle >= FLAG_MIN_AGE)) begin
      result.outcome = 8'(OUTCOME_UNEXPECTED);
    end else begin
      result.applied = 1'b1;
      case (record.txn.record_type)
        TYPE_FILL: begin
          result.ends = fill >= remaining;
          result.overfill = fill > remaining;
        end
        TYPE_REPLACE_ACK: result.ends = order.pending_total <= order.filled;
        TYPE_CANCELED, TYPE_REJECTED: result.ends = 1'b1;
        default: result.ends = 1'b0;
      endcase
      if (result.overfill) result.outcome = 8'(OUTCOME_OVERFILL);
    end
    return result;
  endfunction

  // EXPECTED PORT VALUES
  typedef struct {
    order_view_t     view;
    position_op_t    op;
    vote_t           vote;
    handle_t         handle;         // not for new orders
    position_apply_t apply;
    report_result_t  report;
    int              base;           // slot of the base order, or -1
    bit              base_mismatch;
    bit              young_base;
  } expected_t;

  function automatic order_view_t view_of_slot(input int slot, input int cycle);
    order_view_t view;
    order_t order;
    order = orders[slot];
    view = '0;
    view.base_kind = BASE_INDEX;
    view.handle.epoch = order.epoch;
    view.handle.generation = order.generation;
    view.handle.slot = slot_t'(slot);
    view.session = order.session;
    view.side = order.side;
    view.venue = order.venue;
    view.instrument = order.instrument;
    view.account = order.account;
    view.group = order.group;
    view.firm = order.firm;
    view.m9 = order.m9;
    view.client_order_id = order.client_order_id;
    view.price = order.price;
    view.total = order.total;
    view.filled = order.filled;
    if (order.replace_pending && cycle - order.replace_cycle >= PENDING_SEEN_AGE) begin
      view.pending_price = order.pending_price;
      view.pending_total = order.pending_total;
    end
    return view;
  endfunction

  // The youngest new order of the window with the key and the same header,
  // else the youngest with the key.
  function automatic bit young_pick(input record_t record, output record_t picked);
    bit found;
    bit header_found;
    record_t candidate;
    found = 1'b0;
    header_found = 1'b0;
    for (int distance = 1; distance <= YOUNG_SPAN; distance++) begin
      candidate = processed[int'((record.cycle-distance)%HISTORY_CYCLES)];
      if (candidate.valid && candidate.cycle == record.cycle - distance
          && candidate.kind == KIND_NEW && candidate.txn.session == record.txn.session
          && candidate.txn.client_order_id == record.txn.client_order_id) begin
        if (!found) picked = candidate;
        found = 1'b1;
        if (!header_found && candidate.txn.account == record.txn.account
            && candidate.txn.instrument == record.txn.instrument
            && candidate.txn.side == record.txn.side && candidate.txn.venue == record.txn.venue)
        begin
          picked = candidate;
          header_found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  function automatic logic signed [POSITION_W:0] wide(input quantity_t quantity);
    return (POSITION_W + 1)'(quantity);
  endfunction

  // Votes and report deltas under the current hypothesis
  function automatic void hypothesis(
      input record_t record, input expected_t expected, output reason_mask_t reasons,
      output logic signed [POSITION_W:0] quantity_change, output extra_notional_t extra_release);
    int slot;
    bit ends;
    bit replace;
    quantity_t total;
    quantity_t filled;
    quantity_t pending_total;
    quantity_t extra;
    index_bucket_t bucket;
    int table_id;
    int way;
    reasons = '0;
    quantity_change = '0;
    extra_release = '0;
    slot = expected.base;
    case (record.kind)
      KIND_NEW: begin
        if (slot >= 0) reasons |= reason_bit(REASON_DUPLICATE_ID);
        if (!place(record.txn.index_bucket0, record.txn.index_bucket1, table_id, bucket, way)) begin
          reasons |= reason_bit(REASON_ORDER_INDEX_FULL);
        end
        if (live_orders() >= ORDER_SLOTS) reasons |= reason_bit(REASON_ORDER_TABLE_FULL);
      end
      KIND_CANCEL, KIND_REPLACE, KIND_STEP: begin
        if (slot < 0 || expected.base_mismatch) reasons |= reason_bit(REASON_UNKNOWN_ORDER);
        if (slot >= 0 && cancel_flag(slot)) reasons |= reason_bit(REASON_CANCEL_PENDING);
        if (record.kind == KIND_REPLACE && slot >= 0 && replace_flag(slot)) begin
          reasons |= reason_bit(REASON_REPLACE_PENDING);
        end
      end
      KIND_REPORT: begin
        if (expected.report.applied) begin
          total = orders[slot].total;
          filled = orders[slot].filled;
          replace = replace_flag(slot);
          pending_total = replace_total(slot);
          extra = replace ? positive_difference(pending_total, total) : '0;
          ends = expected.report.ends;
          if (ends) begin
            quantity_change = -wide(total + extra - filled);
          end else if (record.txn.record_type == TYPE_FILL) begin
            quantity_change = -wide(record.txn.quantity);
          end else if (record.txn.record_type == TYPE_REPLACE_ACK) begin
            quantity_change = wide(pending_total) -
                wide(total > pending_total ? total : pending_total);
          end else if (record.txn.record_type == TYPE_REPLACE_REJECT) begin
            quantity_change = -wide(extra);
          end
          if ((ends || record.txn.record_type == TYPE_REPLACE_ACK
               || record.txn.record_type == TYPE_REPLACE_REJECT) && replace) begin
            extra_release = replace_extra(slot);
          end
        end
      end
      default: begin
      end
    endcase
  endfunction

  function automatic expected_t evaluate(input record_t record);
    expected_t expected;
    record_t young;
    int slot;
    order_t order;
    bit ahead_counts;
    reason_mask_t reasons_actual;
    reason_mask_t reasons_other;
    logic signed [POSITION_W:0] change_actual;
    logic signed [POSITION_W:0] change_other;
    extra_notional_t extra_actual;
    extra_notional_t extra_other;

    expected.view = '0;
    expected.op = '0;
    expected.vote = '0;
    expected.handle = '0;
    expected.apply = '0;
    expected.report = '{outcome: 8'h00, applied: 1'b0, ends: 1'b0, overfill: 1'b0};
    expected.base = -1;
    expected.base_mismatch = 1'b0;
    expected.young_base = 1'b0;
    toggled = 1'b0;

    case (record.kind)
      KIND_NEW, KIND_CANCEL, KIND_REPLACE: begin
        slot = live_key_slot(record.txn);
        expected.base = slot;
        if (slot >= 0 && record.cycle - orders[slot].create_cycle >= INDEX_SEEN_AGE) begin
          expected.view = view_of_slot(slot, record.cycle);
        end else if (young_pick(record, young)) begin
          expected.view.base_kind = BASE_YOUNG;
          expected.view.session = young.txn.session;
          expected.view.side = young.txn.side;
          expected.view.venue = young.txn.venue;
          expected.view.instrument = young.txn.instrument;
          expected.view.account = young.txn.account;
          expected.view.group = young.group;
          expected.view.firm = young.firm;
          expected.view.m9 = young.m9;
          expected.view.client_order_id = young.txn.client_order_id;
          expected.view.price = young.txn.price;
          expected.view.total = young.txn.quantity;
        end
        if (slot >= 0) begin
          order = orders[slot];
          expected.young_base = record.cycle - order.create_cycle < INDEX_SEEN_AGE;
          expected.base_mismatch = order.account != record.txn.account
              || order.instrument != record.txn.instrument || order.side != record.txn.side
              || order.venue != record.txn.venue;
          if (record.kind != KIND_NEW) begin
            expected.handle.epoch = order.epoch;
            expected.handle.generation = order.generation;
            expected.handle.slot = slot_t'(slot);
          end
        end
        if (record.kind == KIND_NEW) begin
          expected.op.valid = 1'b1;
          expected.op.kind = EXPOSURE_CHECK;
          expected.op.insert = 1'b1;
          expected.op.side = record.txn.side;
          expected.op.increase_quantity = record.txn.quantity;
        end else if (record.kind == KIND_REPLACE) begin
          expected.op.valid = 1'b1;
          expected.op.kind = EXPOSURE_CHECK;
          expected.op.replace = 1'b1;
          expected.op.side = record.txn.side;
          if (slot >= 0) begin
            expected.op.increase_quantity =
                positive_difference(record.txn.quantity, orders[slot].total);
            if (expected.young_base) begin
              expected.op.young_base = 1'b1;
              expected.op.young_distance = 5'(record.cycle - orders[slot].create_cycle);
            end
          end
        end
      end
      KIND_REPORT: begin
        expected.handle = record.txn.handle;
        expected.report = check_report(record);
        slot = int'(record.txn.handle.slot);
        if (!record.txn.malformed && handle_base(record)) begin
          expected.view = view_of_slot(slot, record.cycle);
        end
        expected.view.report_outcome = expected.report.outcome;
        expected.view.report_ends = expected.report.ends;
        expected.view.report_overfill = expected.report.overfill;
        if (expected.report.applied) begin
          expected.base = slot;
          order = orders[slot];
          expected.op.valid = 1'b1;
          expected.op.kind = EXPOSURE_APPLY;
          expected.op.side = order.side;
          case (record.txn.record_type)
            TYPE_FILL: begin
              expected.op.notional_mode = expected.report.ends ? NOTIONAL_RELEASE_B :
                  NOTIONAL_RELEASE_A;
              expected.op.net_change = order.side == SIDE_BUY ? wide(record.txn.quantity) :
                  -wide(record.txn.quantity);
            end
            TYPE_REPLACE_ACK: begin
              expected.op.notional_mode = expected.report.ends ? NOTIONAL_RELEASE_B :
                  NOTIONAL_SETTLE;
            end
            TYPE_CANCELED, TYPE_REJECTED: expected.op.notional_mode = NOTIONAL_RELEASE_B;
            default: expected.op.notional_mode = NOTIONAL_KEEP;
          endcase
        end
      end
      KIND_STEP: begin
        expected.handle = record.txn.handle;
        slot = int'(record.txn.handle.slot);
        if (handle_base(record)) begin
          expected.base = slot;
          expected.view = view_of_slot(slot, record.cycle);
          expected.base_mismatch = orders[slot].session != record.txn.session;
        end
      end
      KIND_QUERY: begin
        expected.op.valid = 1'b1;
        expected.op.kind  = EXPOSURE_QUERY;
      end
      default: begin
      end
    endcase

    // Both outcomes of the transaction directly ahead
    ahead_counts = ahead.valid && ahead.cycle == record.cycle - 1;
    toggled = 1'b0;
    hypothesis(record, expected, reasons_actual, change_actual, extra_actual);
    toggled = ahead_counts;
    hypothesis(record, expected, reasons_other, change_other, extra_other);
    toggled = 1'b0;
    if (ahead_counts && ahead.accepted) begin
      expected.vote.if_ahead_commits = reasons_actual;
      expected.vote.if_ahead_rejected = reasons_other;
      expected.apply.quantity_change_if_ahead_commits = change_actual;
      expected.apply.quantity_change_if_ahead_rejected = change_other;
      expected.apply.extra_release_if_ahead_commits = extra_actual;
      expected.apply.extra_release_if_ahead_rejected = extra_other;
    end else begin
      expected.vote.if_ahead_commits = reasons_other;
      expected.vote.if_ahead_rejected = reasons_actual;
      expected.apply.quantity_change_if_ahead_commits = change_other;
      expected.apply.quantity_change_if_ahead_rejected = change_actual;
      expected.apply.extra_release_if_ahead_commits = extra_other;
      expected.apply.extra_release_if_ahead_rejected = extra_actual;
    end
    return expected;
  endfunction

  // Reasons that apply to the actual outcome of the transaction ahead
  function automatic reason_mask_t actual_reasons(input record_t record, input vote_t vote);
    if (ahead.valid && ahead.cycle == record.cycle - 1 && ahead.accepted) begin
      return vote.if_ahead_commits;
    end
    return vote.if_ahead_rejected;
  endfunction

  // EFFECTS
  function automatic void list_add(input int slot);
    live_position[slot] = live_list.size();
    live_list.push_back(slot);
  endfunction

  function automatic void list_remove(input int slot);
    int position;
    int last;
    position = live_position[slot];
    last = live_list[live_list.size()-1];
    live_list[position] = last;
    live_position[last] = position;
    void'(live_list.pop_back());
  endfunction

  // Applies a decided transaction. new_slot is the slot the unit chose for an
  // accepted new order. Returns an error text, empty when the slot is usable.
  function automatic string commit(input record_t record, input expected_t expected,
                                   input bit accept, input handle_t new_handle);
    string error;
    int slot;
    order_t order;
    int table_id;
    index_bucket_t bucket;
    int way;
    bit placed;
    error = "";
    ahead = '{default: '0};
    ahead.valid = 1'b0;
    ahead.cycle = record.cycle;
    ahead.accepted = accept;

    case (record.kind)
      KIND_NEW: begin
        placed = place(record.txn.index_bucket0, record.txn.index_bucket1, table_id, bucket, way);
        ahead.valid = 1'b1;
        ahead.new_order = 1'b1;
        ahead.placed = placed;
        ahead.table_id = table_id;
        ahead.bucket = bucket;
        ahead.way = way;
        if (accept) begin
          slot = int'(new_handle.slot);
          if (!placed) error = "accepted new order has no index way";
          if (orders[slot].live) error = $sformatf("new order given live slot %0d", slot);
          if (new_handle.generation != orders[slot].generation) begin
            error = $sformatf(
                "slot %0d generation %0d, expected %0d",
                slot,
                new_handle.generation,
                orders[slot].generation
            );
          end
          if (new_handle.epoch != record.epoch) begin
            error = $sformatf("new handle epoch %0d, expected %0d", new_handle.epoch, record.epoch);
          end
          if (new_handle.reserved != '0) error = "new handle reserved bits set";
          order = orders[slot];
          order.live = 1'b1;
          order.create_cycle = record.cycle;
          order.session = record.txn.session;
          order.client_order_id = record.txn.client_order_id;
          order.account = record.txn.account;
          order.instrument = record.txn.instrument;
          order.side = record.txn.side;
          order.venue = record.txn.venue;
          order.group = record.group;
          order.firm = record.firm;
          order.m9 = record.m9;
          order.epoch = record.epoch;
          order.price = record.txn.price;
          order.total = record.txn.quantity;
          order.filled = '0;
          order.cancel_pending = 1'b0;
          order.replace_pending = 1'b0;
          order.table_id = table_id;
          order.bucket = bucket;
          order.way = way;
          orders[slot] = order;
          way_valid[table_id][bucket][way] = 1'b1;
          key_slot[key_of(record.txn.session, record.txn.client_order_id)] = slot;
          live_count++;
          list_add(slot);
        end
      end
      KIND_CANCEL, KIND_REPLACE, KIND_STEP: begin
        slot = expected.base;
        if (slot >= 0) begin
          ahead.valid = 1'b1;
          ahead.setter = 1'b1;
          ahead.slot = slot;
          ahead.set_cancel = record.kind != KIND_REPLACE;
          ahead.set_replace = record.kind == KIND_REPLACE;
          ahead.previous_cancel = orders[slot].cancel_pending;
          ahead.previous_replace = orders[slot].replace_pending;
          ahead.previous_total = orders[slot].pending_total;
          ahead.previous_extra = orders[slot].extra_notional;
          ahead.pending_price = record.txn.price;
          ahead.pending_total = record.txn.quantity;
          ahead.extra_notional = record.extra_notional;
          if (accept) begin
            if (record.kind == KIND_REPLACE) begin
              orders[slot].replace_pending = 1'b1;
              orders[slot].replace_cycle   = record.cycle;
              orders[slot].pending_price   = record.txn.price;
              orders[slot].pending_total   = record.txn.quantity;
              orders[slot].extra_notional  = record.extra_notional;
            end else begin
              orders[slot].cancel_pending = 1'b1;
              orders[slot].cancel_cycle   = record.cycle;
            end
          end
        end
      end
      KIND_REPORT: begin
        if (expected.report.applied) begin
          slot  = int'(record.txn.handle.slot);
          order = orders[slot];
          case (record.txn.record_type)
            TYPE_FILL: order.filled = order.filled + record.txn.quantity;
            TYPE_REPLACE_ACK: begin
              order.price = order.pending_price;
              order.total = order.pending_total;
              order.replace_pending = 1'b0;
            end
            TYPE_REPLACE_REJECT: order.replace_pending = 1'b0;
            TYPE_CANCEL_REJECT: order.cancel_pending = 1'b0;
            default: begin
            end
          endcase
          if (expected.report.ends) begin
            order.live = 1'b0;
            order.generation = order.generation + 1'b1;
            order.cancel_pending = 1'b0;
            order.replace_pending = 1'b0;
            way_valid[order.table_id][order.bucket][order.way] = 1'b0;
            key_slot.delete(key_of(order.session, order.client_order_id));
            live_count--;
            list_remove(slot);
          end
          orders[slot] = order;
        end
      end
      default: begin
      end
    endcase

    processed[int'(record.cycle%HISTORY_CYCLES)] = record;
    return error;
  endfunction

endpackage
