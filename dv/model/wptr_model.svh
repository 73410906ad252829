// Serial machine of the gate, one transaction at a time in sequence order.
class wptr_model;

  wptr_model_config config_banks;
  wptr_model_hash #(INDEX_BUCKET_BITS, INDEX_WAYS) index_store;
  wptr_model_hash #(POSITION_BUCKET_BITS, POSITION_WAYS) position_store;

  // Consistency errors found while stepping, drained by the caller
  string errors[$];

  // ORDER STATE
  order_t orders[SLOTS];
  logic [15:0] generations[SLOTS];
  bit slot_used[SLOTS];  // taken at least once since reset
  int unsigned live_count;
  int unsigned index_map[logic [66:0]];
  position_t positions[logic [27:0]];

  // LEVEL SUMS
  logic [127:0] account_open[ACCOUNTS];
  logic [127:0] group_open[GROUPS];
  logic [127:0] firm_open[FIRMS];
  bit account_saturated[ACCOUNTS];
  bit group_saturated[GROUPS];
  bit firm_saturated[FIRMS];

  // REFERENCE PRICES
  bit reference_valid[INSTRUMENTS];
  logic [63:0] reference_price[INSTRUMENTS];
  logic [63:0] reference_time[INSTRUMENTS];

  // RATE BUCKETS
  logic [63:0] session_tat[PORTS];
  logic [63:0] account_tat[ACCOUNTS];
  logic [31:0] session_interval[PORTS];
  logic [15:0] session_burst[PORTS];

  // GATE CONTROL
  bit kill_global;
  bit kill_firm[FIRMS];
  bit kill_group[GROUPS];
  bit kill_account[ACCOUNTS];
  logic [7:0] strategy_link;
  logic [7:0] venue_link;
  bit gate_open;
  int credits[VENUES];
  logic [15:0] epoch;
  bit active_bank;

  // AUDIT RING
  logic [31:0] ring_claimed;
  logic [31:0] ring_consumer;
  logic [4:0] ring_size_log2;
  logic [31:0] ring_low_water;
  logic [31:0] ring_dropped;
  bit fail_closed;

  // MASS CANCEL
  // Each request keeps the orders it covered at its sequence point, keyed by
  // request and slot, until busy is seen low after it.
  localparam longint NOT_SETTLED = 64'h7FFF_FFFF_FFFF_FFFF;
  mass_request_t mass_requests[$];
  mass_end_check_t mass_end_checks[$];
  mass_covered_t mass_covered[logic [48:0]];
  bit mass_cancel_answers[longint];  // 1 when the write at that cycle answered OKAY
  longint host_closed_raised[$];
  int unsigned mass_request_next;
  int unsigned mass_requests_raised;
  int unsigned mass_requests_checked;
  int unsigned mass_rejects_raising;
  int unsigned mass_steps_accepted;
  int unsigned mass_steps_ignored;
  int unsigned mass_steps_repeated;  // a retry walk can step an order its first walk stepped

  // OUTSIDE EVENTS
  event_t pending_events[$];
  int unsigned event_order;
  longint last_cycle;

  logic [63:0] next_sequence;
  // Clear to take whatever generation the gate reports for the first use
  // of a slot after reset
  bit unknown_generation_is_zero;
  int unsigned overfills;
  int unsigned reports_discarded;

  function new();
    config_banks = new();
    index_store = new();
    position_store = new();
    unknown_generation_is_zero = 1'b1;
    reset();
  endfunction

  // Everything but the configuration banks
  function void reset();
    for (int slot = 0; slot < SLOTS; slot++) begin
      orders[slot] = '0;
      generations[slot] = '0;
      slot_used[slot] = 1'b0;
    end
    live_count = 0;
    index_map.delete();
    positions.delete();
    index_store.clear();
    position_store.clear();
    for (int i = 0; i < ACCOUNTS; i++) begin
      account_open[i] = '0;
      account_saturated[i] = 1'b0;
      account_tat[i] = '0;
      kill_account[i] = 1'b0;
    end
    for (int i = 0; i < GROUPS; i++) begin
      group_open[i] = '0;
      group_saturated[i] = 1'b0;
      kill_group[i] = 1'b0;
    end
    for (int i = 0; i < FIRMS; i++) begin
      firm_open[i] = '0;
      firm_saturated[i] = 1'b0;
      kill_firm[i] = 1'b0;
    end
    for (int i = 0; i < INSTRUMENTS; i++) begin
      reference_valid[i] = 1'b0;
      reference_price[i] = '0;
      reference_time[i]  = '0;
    end
    for (int p = 0; p < PORTS; p++) begin
      session_tat[p] = '0;
      session_interval[p] = '0;
      session_burst[p] = '0;
    end
    for (int v = 0; v < VENUES; v++) credits[v] = VENUE_CREDITS;
    kill_global = 1'b0;
    strategy_link = '0;
    venue_link = '0;
    gate_open = 1'b0;
    epoch = '0;
    active_bank = 1'b0;
    ring_claimed = '0;
    ring_consumer = '0;
    ring_size_log2 = 5'd7;
    ring_low_water = '0;
    ring_dropped = '0;
    fail_closed = 1'b0;
    mass_requests.delete();
    mass_end_checks.delete();
    mass_covered.delete();
    mass_cancel_answers.delete();
    host_closed_raised.delete();
    mass_request_next = 0;
    mass_requests_raised = 0;
    mass_requests_checked = 0;
    mass_rejects_raising = 0;
    mass_steps_accepted = 0;
    mass_steps_ignored = 0;
    mass_steps_repeated = 0;
    pending_events.delete();
    event_order = 0;
    last_cycle = -(longint'(1) << 62);
    next_sequence = '0;
    overfills = 0;
    reports_discarded = 0;
  endfunction

  function void error(input string text);
    errors.push_back(text);
  endfunction

  // OUTSIDE EVENTS
  function void log_event(input event_kind_e kind, input longint cycle, input logic [63:0] arg0,
                          input logic [63:0] arg1, input logic [63:0] arg2);
    event_t item;
    int position;
    item.kind = kind;
    item.cycle = cycle;
    item.effective = cycle + event_delay(kind);
    item.arg0 = arg0;
    item.arg1 = arg1;
    item.arg2 = arg2;
    item.order = event_order++;
    if (item.effective <= last_cycle) begin
      error($sformatf(
            "event %s at cycle %0d logged after a transaction of cycle %0d",
            kind.name(),
            cycle,
            last_cycle
            ));
    end
    position = pending_events.size();
    while (position > 0 && pending_events[position-1].effective > item.effective) position--;
    pending_events.insert(position, item);
  endfunction

  function void feed_update(input longint cycle, input logic [15:0] instrument,
                            input logic [63:0] price, input logic [63:0] ptp);
    log_event(EVENT_FEED, cycle, 64'(instrument), price, ptp);
  endfunction

  function void kill_write(input longint cycle, input logic [31:0] data);
    log_event(EVENT_KILL, cycle, 64'(data), '0, '0);
  endfunction

  function void strategy_link_change(input longint cycle, input logic [7:0] links);
    log_event(EVENT_STRATEGY_LINK, cycle, 64'(links), '0, '0);
  endfunction

  function void venue_link_change(input longint cycle, input logic [7:0] links);
    log_event(EVENT_VENUE_LINK, cycle, 64'(links), '0, '0);
  endfunction

  function void control_write(input longint cycle, input logic [31:0] data);
    log_event(EVENT_CONTROL, cycle, 64'(data), '0, '0);
  endfunction

  function void venue_departure(input longint cycle, input logic [2:0] venue);
    log_event(EVENT_DEPARTURE, cycle, 64'(venue), '0, '0);
  endfunction

  function void ring_consumer_write(input longint cycle, input logic [31:0] data);
    log_event(EVENT_RING_CONSUMER, cycle, 64'(data), '0, '0);
  endfunction

  function void fail_closed_clear(input longint cycle);
    log_event(EVENT_FAIL_CLOSED_CLEAR, cycle, '0, '0, '0);
  endfunction

  function void commit_taken(input longint cycle);
    log_event(EVENT_COMMIT, cycle, '0, '0, '0);
  endfunction

  function void epoch_write(input longint cycle, input logic [31:0] data);
    log_event(EVENT_EPOCH, cycle, 64'(data), '0, '0);
  endfunction

  function void session_interval_write(input longint cycle, input logic [2:0] session,
                                       input logic [31:0] data);
    log_event(EVENT_SESSION_INTERVAL, cycle, 64'(session), 64'(data), '0);
  endfunction

  function void session_burst_write(input longint cycle, input logic [2:0] session,
                                    input logic [31:0] data);
    log_event(EVENT_SESSION_BURST, cycle, 64'(session), 64'(data), '0);
  endfunction

  function void ring_size_write(input longint cycle, input logic [31:0] data);
    log_event(EVENT_RING_SIZE, cycle, 64'(data), '0, '0);
  endfunction

  function void ring_low_water_write(input longint cycle, input logic [31:0] data);
    log_event(EVENT_RING_LOW_WATER, cycle, 64'(data), '0, '0);
  endfunction

  function void mass_cancel_write(input longint cycle, input logic [31:0] data);
    log_event(EVENT_MASS_CANCEL, cycle, 64'(data), '0, '0);
  endfunction

  // The write's answer decides whether it raised a request
  function void mass_cancel_answer(input longint cycle, input bit okay);
    mass_cancel_answers[cycle] = okay;
  endfunction

  // Busy read low in read_cycle. Requests raised two or more cycles earlier
  // have finished, and the done interrupt is set if one was raised after the
  // last clear of IRQ_STATUS[2].
  function void mass_cancel_idle(input longint read_cycle, input longint clear_cycle,
                                 input bit irq_set);
    mass_end_check_t check;
    check.read_cycle = read_cycle;
    check.clear_cycle = clear_cycle;
    check.irq_set = irq_set;
    check.host_only = 1'b0;
    push_end_check(check);
  endfunction

  function void apply_events(input longint cycle);
    while (pending_events.size() > 0 && pending_events[0].effective <= cycle) begin
      event_t item = pending_events.pop_front();
      apply_event(item);
    end
  endfunction

  function void apply_event(input event_t item);
    case (item.kind)
      EVENT_FEED: begin
        reference_valid[item.arg0[15:0]] = 1'b1;
        reference_price[item.arg0[15:0]] = item.arg1;
        reference_time[item.arg0[15:0]]  = item.arg2;
      end
      EVENT_KILL: begin
        logic [11:0] index = item.arg0[11:0];
        logic set = item.arg0[16];
        case (item.arg0[13:12])
          KILL_GLOBAL: kill_global = set;
          KILL_FIRM: kill_firm[index[7:0]] = set;
          KILL_GROUP: kill_group[index[9:0]] = set;
          default: kill_account[index] = set;
        endcase
      end
      EVENT_STRATEGY_LINK: begin
        logic [7:0] dropped = strategy_link & ~item.arg0[7:0];
        for (int p = 0; p < PORTS; p++) begin
          if (dropped[p]) raise_request(1'b1, 3'(p), 1'b0, '0, item.cycle);
        end
        strategy_link = item.arg0[7:0];
      end
      EVENT_REJECT_RAISE: begin
        if (!strategy_link[item.arg0[2:0]]) begin
          mass_rejects_raising++;
          raise_request(1'b1, item.arg0[2:0], 1'b0, '0, item.cycle);
        end
      end
      EVENT_MASS_CANCEL: host_command(item.cycle, item.arg0[31:0]);
      EVENT_VENUE_LINK: venue_link = item.arg0[7:0];
      EVENT_CONTROL: gate_open = item.arg0[0];
      EVENT_DEPARTURE: begin
        credits[item.arg0[2:0]]++;
        if (credits[item.arg0[2:0]] > VENUE_CREDITS) begin
          error($sformatf("venue %0d returned more credits than it holds", item.arg0[2:0]));
        end
      end
      EVENT_RING_CONSUMER: ring_consumer = item.arg0[31:0];
      EVENT_FAIL_CLOSED_CLEAR: fail_closed = 1'b0;
      EVENT_COMMIT: active_bank = !active_bank;
      EVENT_EPOCH: epoch = item.arg0[15:0];
      EVENT_SESSION_INTERVAL: session_interval[item.arg0[2:0]] = item.arg1[31:0];
      EVENT_SESSION_BURST: session_burst[item.arg0[2:0]] = item.arg1[15:0];
      EVENT_RING_SIZE: ring_size_log2 = ring_size_clamp(item.arg0[4:0]);
      EVENT_RING_LOW_WATER: ring_low_water = item.arg0[31:0];
      default: ;
    endcase
  endfunction

  // LOOKUPS
  function bit find_order(input logic [2:0] session, input logic [63:0] client_id,
                          output int unsigned slot);
    logic [66:0] key = {session, client_id};
    slot = 0;
    if (!index_map.exists(key)) return 1'b0;
    slot = index_map[key];
    return 1'b1;
  endfunction

  function bit find_position(input logic [11:0] account, input logic [15:0] instrument,
                             output position_t entry);
    logic [27:0] key = {account, instrument};
    entry = '0;
    if (!positions.exists(key)) return 1'b0;
    entry = positions[key];
    return 1'b1;
  endfunction

  function logic [63:0] reserved_quantity(input order_t order);
    return 64'(order.total - order.filled) + 64'(order.extra_quantity);
  endfunction

  function wide_t reserved_notional(input order_t order);
    return notional(order.price, 64'(order.total - order.filled), order.m9) + order.extra_notional;
  endfunction

  // LEVEL SUMS AND POSITIONS
  function void levels_add(input logic [11:0] account, input logic [9:0] group,
                           input logic [7:0] firm, input wide_t amount);
    if (wide_t'(account_open[account]) + amount > wide_t'(OPEN_MAX)) account_saturated[account] = 1;
    if (wide_t'(group_open[group]) + amount > wide_t'(OPEN_MAX)) group_saturated[group] = 1;
    if (wide_t'(firm_open[firm]) + amount > wide_t'(OPEN_MAX)) firm_saturated[firm] = 1;
    account_open[account] = open_add(account_open[account], amount);
    group_open[group] = open_add(group_open[group], amount);
    firm_open[firm] = open_add(firm_open[firm], amount);
  endfunction

  function void levels_sub(input logic [11:0] account, input logic [9:0] group,
                           input logic [7:0] firm, input wide_t amount);
    if (!account_saturated[account] && amount > wide_t'(account_open[account])) begin
      error($sformatf("account %0d open notional released below zero", account));
    end
    account_open[account] = open_sub(account_open[account], amount);
    group_open[group] = open_sub(group_open[group], amount);
    firm_open[firm] = open_sub(firm_open[firm], amount);
  endfunction

  function void open_quantity_add(input logic [27:0] key, input logic side,
                                  input logic [63:0] quantity);
    if (side) positions[key].open_sell += quantity;
    else positions[key].open_buy += quantity;
  endfunction

  function void open_quantity_sub(input logic [27:0] key, input logic side,
                                  input logic [63:0] quantity);
    logic [63:0] open = side ? positions[key].open_sell : positions[key].open_buy;
    if (quantity > open) error($sformatf("position %07h open quantity released below zero", key));
    if (side) positions[key].open_sell -= quantity;
    else positions[key].open_buy -= quantity;
  endfunction

  function void release_position_if_empty(input logic [27:0] key);
    position_t entry;
    if (!positions.exists(key)) return;
    entry = positions[key];
    if (entry.open_buy == 0 && entry.open_sell == 0 && entry.net == 0) begin
      void'(position_store.remove(int'(entry.table_index), int'(entry.bucket), int'(entry.way)));
      positions.delete(key);
    end
  endfunction

  // Whole reservation released, key removed, slot freed
  function void end_order(input int unsigned slot);
    order_t order = orders[slot];
    logic [27:0] key = {order.account, order.instrument};
    settle_covered(slot, last_cycle);
    open_quantity_sub(key, order.side, reserved_quantity(order));
    levels_sub(order.account, order.group, order.firm, reserved_notional(order));
    void'(index_store.remove(
        int'(order.index_table), int'(order.index_bucket), int'(order.index_way)
    ));
    index_map.delete({order.session, order.client_id});
    orders[slot].live = 1'b0;
    generations[slot] = generations[slot] + 16'd1;
    live_count--;
  endfunction

  // RATE BUCKETS
  function bit bucket_conforms(input logic [63:0] tat, input logic [63:0] cycle,
                               input logic [31:0] interval, input logic [15:0] burst);
    logic [127:0] bound;
    logic [ 15:0] effective_burst = (burst == 0) ? 16'd1 : burst;
    if (interval == 0) return 1'b1;
    bound = 128'(cycle) + 128'(effective_burst - 16'd1) * 128'(interval);
    return 128'(tat) <= bound;
  endfunction

  function logic [63:0] bucket_advance(input logic [63:0] tat, input logic [63:0] cycle,
                                       input logic [31:0] interval);
    return ((tat > cycle) ? tat : cycle) + 64'(interval);
  endfunction

  // AUDIT RING
  function logic [4:0] ring_size_clamp(input logic [4:0] value);
    if (value < 5'd7) return 5'd7;
    if (value > 5'd24) return 5'd24;
    return value;
  endfunction

  function bit ring_claim();
    longint size = longint'(1) << ring_size_log2;
    longint free = size - longint'({32'd0, ring_claimed - ring_consumer});
    if (free <= 0) begin
      ring_dropped++;
      fail_closed = 1'b1;
      return 1'b0;
    end
    ring_claimed++;
    if (free - 1 < longint'(ring_low_water)) fail_closed = 1'b1;
    return 1'b1;
  endfunction

  // MALFORMED RULES
  function bit strategy_malformed(input ingress_record_t record);
    header_t header = record.beats[0];
    if (record.count != 8 || !record.tlast_on_last) return 1'b1;
    if (!(header.kind inside {TYPE_NEW, TYPE_CANCEL, TYPE_REPLACE})) return 1'b1;
    if (header.reserved_15 != 0 || header.reserved_23 != 0 || header.reserved_31 != 0 ||
        header.reserved_63 != 0 || header.session != 0) begin
      return 1'b1;
    end
    if (record.beats[5] != 0 || record.beats[6] != 0 || record.beats[7] != 0) return 1'b1;
    if (header.kind == TYPE_CANCEL) return record.beats[2] != 0 || record.beats[3] != 0;
    return record.beats[3][63:40] != 0 || record.beats[3][39:0] == 0;
  endfunction

  function bit report_malformed(input ingress_record_t record);
    header_t header = record.beats[0];
    handle_t handle = record.beats[1];
    if (record.count != 8 || !record.tlast_on_last) return 1'b1;
    if (handle.zero != 0) return 1'b1;
    if (header.kind < TYPE_ACK || header.kind > TYPE_CANCEL_REJECT) return 1'b1;
    if (header.reserved_15 != 0 || header.reserved_23 != 0 || header.reserved_31 != 0 ||
        header.reserved_63 != 0 || header.session != 0 || header.side != 0 || header.venue != 0) begin
      return 1'b1;
    end
    if (record.beats[5] != 0 || record.beats[6] != 0 || record.beats[7] != 0) return 1'b1;
    if (record.beats[3][63:40] != 0) return 1'b1;
    if (header.kind == TYPE_FILL) return record.beats[3][39:0] == 0;
    return record.beats[3] != 0;
  endfunction

  // OUTPUT RECORDS
  function record_t venue_record(input logic [7:0] kind, input order_t order,
                                 input logic [63:0] price, input logic [39:0] quantity,
                                 input logic [63:0] sequence_number, input logic [63:0] tag);
    record_t beats = '0;
    beats[0] =
        header_word(kind, order.side, order.session, order.venue, order.instrument, order.account);
    beats[1] = order.handle;
    beats[2] = price;
    beats[3] = 64'(quantity);
    beats[4] = order.client_id;
    beats[5] = sequence_number;
    beats[6] = tag;
    return beats;
  endfunction

  function record_t response_record(input ingress_record_t record, input logic [7:0] reason,
                                    input logic [63:0] sequence_number, input logic [63:0] ptp);
    record_t beats = '0;
    beats[0] = {40'd0, record.beats[0][7:0], reason, TYPE_RESPONSE};
    beats[1] = record.beats[1];
    beats[2] = sequence_number;
    beats[3] = ptp;
    beats[4] = record.beats[4];
    return beats;
  endfunction

  function logic [7:0] lowest_reason(input logic [REASON_LAST:1] raised);
    for (int code = 1; code <= REASON_LAST; code++) begin
      if (raised[code]) return 8'(code);
    end
    return REASON_ACCEPTED;
  endfunction

  // CHECKS SHARED BY NEW ORDER AND REPLACE
  function void price_checks(input bit bank, input instrument_t instrument,
                             input logic [15:0] instrument_index, input logic [63:0] price,
                             input logic [63:0] quantity, input logic [63:0] ptp,
                             inout logic [REASON_LAST:1] raised);
    tick_band_t band;
    logic [64:0] distance;
    wide_t distance_scaled;
    wide_t reference_scaled;
    if (!divisible(
            quantity, instrument.lot_shift, instrument.lot_inverse, instrument.lot_bound
        )) begin
      raised[REASON_LOT] = 1'b1;
    end
    if (!config_banks.tick_band_of(
            bank, instrument.tick_table, price, band
        ) || !divisible(
            magnitude(price), band.shift, band.inverse, band.bound
        )) begin
      raised[REASON_TICK] = 1'b1;
    end
    if (!reference_valid[instrument_index]) begin
      raised[REASON_STALE] = 1'b1;
    end else begin
      logic [64:0] difference = {price[63], price} - {reference_price[instrument_index][63],
                                                      reference_price[instrument_index]};
      distance = difference[64] ? (~difference + 65'd1) : difference;
      distance_scaled = wide_t'(distance) * wide_t'(10000);
      reference_scaled = wide_t'(magnitude(reference_price[instrument_index])) *
          wide_t'(instrument.collar_bp);
      if (distance_scaled > reference_scaled && distance > 65'(instrument.collar_min_width)) begin
        raised[REASON_COLLAR] = 1'b1;
      end
      if (ptp - reference_time[instrument_index] > 64'(instrument.stale_threshold)) begin
        raised[REASON_STALE] = 1'b1;
      end
    end
  endfunction

  function bit position_over(input logic [11:0] account, input logic [15:0] instrument,
                             input logic side, input logic [63:0] increase, input account_t entry);
    position_t position;
    logic signed [71:0] net;
    logic signed [71:0] total;
    void'(find_position(account, instrument, position));
    net = 72'($signed(position.net));
    if (!side) begin
      total = net + $signed({8'd0, position.open_buy}) + $signed({8'd0, increase});
      return total > $signed({8'd0, entry.long_limit});
    end
    total = $signed({8'd0, position.open_sell}) + $signed({8'd0, increase}) - net;
    return total > $signed({8'd0, entry.short_limit});
  endfunction

  function void open_checks(input logic [11:0] account, input logic [9:0] group,
                            input logic [7:0] firm, input bit bank, input wide_t increase,
                            inout logic [REASON_LAST:1] raised);
    if (wide_t'(account_open[account]) + increase > limit_scaled(
            config_banks.accounts[bank][account].open_limit
        )) begin
      raised[REASON_ACCOUNT_OPEN] = 1'b1;
    end
    if (wide_t'(group_open[group]) + increase > limit_scaled(
            config_banks.groups[bank][group].open_limit
        )) begin
      raised[REASON_GROUP_OPEN] = 1'b1;
    end
    if (wide_t'(firm_open[firm]) + increase > limit_scaled(
            config_banks.firms[bank][firm].open_limit
        )) begin
      raised[REASON_FIRM_OPEN] = 1'b1;
    end
  endfunction

  function void order_limit_checks(input account_t account, input level_t group, input level_t firm,
                                   input instrument_t instrument, input logic [63:0] quantity,
                                   input wide_t order_notional, inout logic [REASON_LAST:1] raised);
    if (quantity > 64'(instrument.max_quantity) || quantity > 64'(account.max_quantity) ||
        quantity > 64'(group.max_quantity) || quantity > 64'(firm.max_quantity)) begin
      raised[REASON_QUANTITY] = 1'b1;
    end
    if (order_notional > OVERFLOW_BOUND) raised[REASON_OVERFLOW] = 1'b1;
    if (order_notional > limit_scaled(
            account.max_notional
        ) || order_notional > limit_scaled(
            group.max_notional
        ) || order_notional > limit_scaled(
            firm.max_notional
        )) begin
      raised[REASON_ORDER_NOTIONAL] = 1'b1;
    end
  endfunction

  function bit rate_blocked(input logic [2:0] session, input logic [11:0] account,
                            input account_t entry, input logic [63:0] cycle);
    return !bucket_conforms(session_tat[session], cycle, session_interval[session],
                            session_burst[session]) ||
        !bucket_conforms(account_tat[account], cycle, entry.rate_interval, entry.rate_burst);
  endfunction

  function void rate_take(input logic [2:0] session, input logic [11:0] account,
                          input account_t entry, input logic [63:0] cycle);
    session_tat[session] = bucket_advance(session_tat[session], cycle, session_interval[session]);
    account_tat[account] = bucket_advance(account_tat[account], cycle, entry.rate_interval);
  endfunction

  function void credit_take(input logic [2:0] venue);
    credits[venue]--;
    if (credits[venue] < 0) error($sformatf("venue %0d credit taken below zero", venue));
  endfunction

  // NEW ORDER
  function void new_order(input txn_t txn, inout result_t result);
    ingress_record_t record = txn.record;
    header_t header = record.beats[0];
    logic [2:0] session = txn.source[2:0];
    bit bank = active_bank;
    account_t account = config_banks.accounts[bank][header.account];
    level_t group = config_banks.groups[bank][account.group];
    level_t firm = config_banks.firms[bank][account.firm];
    instrument_t instrument = config_banks.instruments[bank][header.instrument];
    logic [63:0] client_id = record.beats[1];
    logic [63:0] price = record.beats[2];
    logic [63:0] quantity = 64'(record.beats[3][39:0]);
    logic [27:0] position_key = {header.account, header.instrument};
    logic [REASON_LAST:1] raised = '0;
    wide_t order_notional = notional(price, quantity, instrument.m9);
    int unsigned existing;
    int unsigned slot;
    order_t order;
    int table_index;
    int unsigned bucket;
    int unsigned way;

    raised[REASON_GATE_CLOSED] = !gate_open;
    raised[REASON_SESSION] = !account.session_mask[session];
    raised[REASON_KILL] = kill_global || kill_account[header.account] ||
        kill_group[account.group] || kill_firm[account.firm] || !strategy_link[session];
    raised[REASON_INSTRUMENT_STATE] = instrument.trading_state != STATE_OPEN;
    raised[REASON_VENUE_NOT_ALLOWED] = !instrument.venue_mask[header.venue];
    raised[REASON_VENUE_DOWN] = !venue_link[header.venue];
    raised[REASON_DUPLICATE] = find_order(session, client_id, existing);
    price_checks(bank, instrument, header.instrument, price, quantity, txn.ptp, raised);
    order_limit_checks(account, group, firm, instrument, quantity, order_notional, raised);
    raised[REASON_RATE] = rate_blocked(session, header.account, account, txn.cycle);
    raised[REASON_POSITION] =
        position_over(header.account, header.instrument, header.side, quantity, account);
    open_checks(header.account, account.group, account.firm, bank, order_notional, raised);
    raised[REASON_POSITION_FULL] = !positions.exists(position_key) &&
        position_store.both_full(position_hash(header.account, header.instrument));
    raised[REASON_INDEX_FULL] = index_store.both_full(index_hash(session, client_id));
    raised[REASON_TABLE_FULL] = live_count >= SLOTS;
    raised[REASON_VENUE_BUSY] = credits[header.venue] <= CANCEL_RESERVE;
    raised[REASON_FAIL_CLOSED] = fail_closed;
    result.outcome = lowest_reason(raised);
    if (result.outcome != REASON_ACCEPTED) return;

    // Slot as the gate chose it
    slot = int'(txn.slot);
    if (orders[slot].live) begin
      error($sformatf("seq %0d: new order placed in live slot %0d", txn.sequence_number, slot));
    end else if (!slot_used[slot] && !unknown_generation_is_zero) begin
      generations[slot] = txn.generation;
    end else if (txn.generation != generations[slot]) begin
      error($sformatf(
            "seq %0d: slot %0d generation %0d, model holds %0d",
            txn.sequence_number,
            slot,
            txn.generation,
            generations[slot]
            ));
    end
    slot_used[slot] = 1'b1;

    order = '0;
    order.live = 1'b1;
    order.session = session;
    order.client_id = client_id;
    order.account = header.account;
    order.group = account.group;
    order.firm = account.firm;
    order.instrument = header.instrument;
    order.side = header.side;
    order.venue = header.venue;
    order.m9 = instrument.m9;
    order.price = price;
    order.total = quantity[39:0];
    order.created_cycle = txn.cycle;
    order.handle = handle_word(17'(slot), generations[slot], epoch);
    void'(index_store.insert(index_hash(session, client_id), table_index, bucket, way));
    order.index_table = table_index[0];
    order.index_bucket = 14'(bucket);
    order.index_way = 3'(way);
    orders[slot] = order;
    index_map[{session, client_id}] = slot;
    live_count++;

    if (!positions.exists(position_key)) begin
      position_t entry = '0;
      void'(position_store.insert(
          position_hash(header.account, header.instrument), table_index, bucket, way
      ));
      entry.table_index = table_index[0];
      entry.bucket = 15'(bucket);
      entry.way = 2'(way);
      positions[position_key] = entry;
    end
    open_quantity_add(position_key, header.side, quantity);
    levels_add(header.account, account.group, account.firm, order_notional);
    rate_take(session, header.account, account, txn.cycle);
    credit_take(header.venue);

    result.slot = 17'(slot);
    result.generation = generations[slot];
    result.venue_valid = 1'b1;
    result.venue = header.venue;
    result.venue_beats = venue_record(TYPE_VENUE_NEW, order, price, quantity[39:0],
                                      txn.sequence_number, record.beats[4]);
  endfunction

  // Key found and every repeated field equal
  function bit match_order(input logic [2:0] session, input header_t header,
                           input logic [63:0] client_id, output int unsigned slot,
                           output bit key_found);
    order_t order;
    key_found = find_order(session, client_id, slot);
    if (!key_found) return 1'b0;
    order = orders[slot];
    return order.account == header.account && order.instrument == header.instrument &&
        order.side == header.side && order.venue == header.venue;
  endfunction

  // CANCEL
  function void cancel(input txn_t txn, inout result_t result);
    ingress_record_t record = txn.record;
    header_t header = record.beats[0];
    logic [2:0] session = txn.source[2:0];
    logic [REASON_LAST:1] raised = '0;
    int unsigned slot;
    bit key_found;
    bit matched = match_order(session, header, record.beats[1], slot, key_found);

    raised[REASON_VENUE_DOWN] = !venue_link[header.venue];
    raised[REASON_UNKNOWN] = !matched;
    raised[REASON_CANCEL_PENDING] = matched && orders[slot].cancel_pending;
    raised[REASON_VENUE_BUSY] = credits[header.venue] == 0;
    if (key_found) begin
      result.slot = 17'(slot);
      result.generation = generations[slot];
    end
    result.outcome = lowest_reason(raised);
    if (result.outcome != REASON_ACCEPTED) return;

    orders[slot].cancel_pending = 1'b1;
    settle_covered(slot, longint'(txn.cycle));
    credit_take(header.venue);
    result.venue_valid = 1'b1;
    result.venue = header.venue;
    result.venue_beats =
        venue_record(TYPE_VENUE_CANCEL, orders[slot], '0, '0, txn.sequence_number, record.beats[4]);
  endfunction

  // CANCEL-REPLACE
  function void replace(input txn_t txn, inout result_t result);
    ingress_record_t record = txn.record;
    header_t header = record.beats[0];
    logic [2:0] session = txn.source[2:0];
    bit bank = active_bank;
    account_t account = config_banks.accounts[bank][header.account];
    instrument_t instrument = config_banks.instruments[bank][header.instrument];
    logic [63:0] new_price = record.beats[2];
    logic [39:0] new_total = record.beats[3][39:0];
    logic [REASON_LAST:1] raised = '0;
    int unsigned slot;
    bit key_found;
    bit matched = match_order(session, header, record.beats[1], slot, key_found);
    order_t order = orders[slot];
    logic [9:0] group_index = matched ? order.group : account.group;
    logic [7:0] firm_index = matched ? order.firm : account.firm;
    level_t group = config_banks.groups[bank][group_index];
    level_t firm = config_banks.firms[bank][firm_index];
    logic [63:0] remaining = 64'(order.total - order.filled);
    logic [63:0] new_remaining;
    wide_t new_notional;
    wide_t held_notional;
    logic [63:0] extra_quantity;
    wide_t extra_notional;

    raised[REASON_GATE_CLOSED] = !gate_open;
    raised[REASON_SESSION] = !account.session_mask[session];
    raised[REASON_KILL] = kill_global || kill_account[header.account] || kill_group[group_index] ||
        kill_firm[firm_index] || !strategy_link[session];
    raised[REASON_INSTRUMENT_STATE] = instrument.trading_state != STATE_OPEN;
    raised[REASON_VENUE_NOT_ALLOWED] = !instrument.venue_mask[header.venue];
    raised[REASON_VENUE_DOWN] = !venue_link[header.venue];
    raised[REASON_UNKNOWN] = !matched;
    if (key_found) begin
      result.slot = 17'(slot);
      result.generation = generations[slot];
    end
    if (!matched) begin
      result.outcome = lowest_reason(raised);
      return;
    end

    raised[REASON_CANCEL_PENDING] = order.cancel_pending;
    raised[REASON_REPLACE_PENDING] = order.replace_pending;
    new_remaining = (new_total > order.filled) ? 64'(new_total - order.filled) : 64'd0;
    new_notional = notional(new_price, new_remaining, instrument.m9);
    held_notional = notional(order.price, remaining, order.m9);
    extra_quantity = (new_remaining > remaining) ? new_remaining - remaining : 64'd0;
    extra_notional = (new_notional > held_notional) ? new_notional - held_notional : '0;
    price_checks(bank, instrument, header.instrument, new_price, 64'(new_total), txn.ptp, raised);
    order_limit_checks(account, group, firm, instrument, 64'(new_total), new_notional, raised);
    if (new_total <= order.filled) raised[REASON_QUANTITY] = 1'b1;
    raised[REASON_RATE] = rate_blocked(session, header.account, account, txn.cycle);
    if (extra_quantity != 0) begin
      raised[REASON_POSITION] =
          position_over(header.account, header.instrument, header.side, extra_quantity, account);
    end
    if (extra_notional != 0) begin
      open_checks(header.account, group_index, firm_index, bank, extra_notional, raised);
    end
    raised[REASON_VENUE_BUSY] = credits[header.venue] <= CANCEL_RESERVE;
    raised[REASON_FAIL_CLOSED] = fail_closed;
    result.outcome = lowest_reason(raised);
    if (result.outcome != REASON_ACCEPTED) return;

    orders[slot].replace_pending = 1'b1;
    orders[slot].new_price = new_price;
    orders[slot].new_total = new_total;
    orders[slot].extra_quantity = extra_quantity[39:0];
    orders[slot].extra_notional = extra_notional;
    open_quantity_add({order.account, order.instrument}, order.side, extra_quantity);
    levels_add(order.account, order.group, order.firm, extra_notional);
    rate_take(session, header.account, account, txn.cycle);
    credit_take(header.venue);
    result.venue_valid = 1'b1;
    result.venue = header.venue;
    result.venue_beats = venue_record(TYPE_VENUE_REPLACE, orders[slot], new_price, new_total,
                                      txn.sequence_number, record.beats[4]);
  endfunction

  // EXECUTION REPORT
  function void report(input txn_t txn, inout result_t result);
    ingress_record_t record = txn.record;
    header_t header = record.beats[0];
    handle_t handle = record.beats[1];
    logic [2:0] venue = 3'(txn.source - SOURCE_REPORT_BASE);
    int unsigned slot = int'(handle.slot);
    order_t order = orders[slot];
    logic [27:0] position_key = {order.account, order.instrument};
    logic [63:0] remaining = 64'(order.total - order.filled);

    result.slot = handle.slot;
    result.generation = handle.generation;
    if (report_malformed(record)) result.outcome = OUTCOME_MALFORMED;
    else if (handle.epoch != epoch) result.outcome = OUTCOME_OLD_EPOCH;
    else if (!order.live || handle.generation != generations[slot] ||
             txn.cycle - order.created_cycle < 64'(REPORT_MIN_AGE)) begin
      result.outcome = OUTCOME_NO_ORDER;
    end
    else if (header.account != order.account || header.instrument != order.instrument ||
             venue != order.venue) begin
      result.outcome = OUTCOME_MISMATCH;
    end else if ((header.kind inside {TYPE_REPLACE_ACK, TYPE_REPLACE_REJECT} &&
                  !order.replace_pending) ||
                 (header.kind == TYPE_CANCEL_REJECT && !order.cancel_pending)) begin
      result.outcome = OUTCOME_NOT_PENDING;
    end else begin
      result.outcome = OUTCOME_APPLIED;
    end
    if (result.outcome != OUTCOME_APPLIED) begin
      reports_discarded++;
      return;
    end

    case (header.kind)
      TYPE_FILL: begin
        logic [63:0] fill = 64'(record.beats[3][39:0]);
        if (order.side) positions[position_key].net -= fill;
        else positions[position_key].net += fill;
        if (fill < remaining) begin
          orders[slot].filled = order.filled + fill[39:0];
          open_quantity_sub(position_key, order.side, fill);
          levels_sub(order.account, order.group, order.firm, notional(order.price, fill, order.m9));
        end else begin
          if (fill > remaining) begin
            result.outcome = OUTCOME_OVERFILL;
            overfills++;
          end
          end_order(slot);
        end
      end
      TYPE_REPLACE_ACK: begin
        if (order.new_total <= order.filled) begin
          end_order(slot);
        end else begin
          logic [63:0] new_remaining = 64'(order.new_total - order.filled);
          logic [63:0] held_quantity = reserved_quantity(order);
          wide_t held_notional = reserved_notional(order);
          wide_t new_notional = notional(order.new_price, new_remaining, order.m9);
          if (new_remaining >= held_quantity) begin
            open_quantity_add(position_key, order.side, new_remaining - held_quantity);
          end else begin
            open_quantity_sub(position_key, order.side, held_quantity - new_remaining);
          end
          if (new_notional >= held_notional) begin
            levels_add(order.account, order.group, order.firm, new_notional - held_notional);
          end else begin
            levels_sub(order.account, order.group, order.firm, held_notional - new_notional);
          end
          orders[slot].price = order.new_price;
          orders[slot].total = order.new_total;
          orders[slot].replace_pending = 1'b0;
          orders[slot].new_price = '0;
          orders[slot].new_total = '0;
          orders[slot].extra_quantity = '0;
          orders[slot].extra_notional = '0;
        end
      end
      TYPE_REPLACE_REJECT: begin
        open_quantity_sub(position_key, order.side, 64'(order.extra_quantity));
        levels_sub(order.account, order.group, order.firm, order.extra_notional);
        orders[slot].replace_pending = 1'b0;
        orders[slot].new_price = '0;
        orders[slot].new_total = '0;
        orders[slot].extra_quantity = '0;
        orders[slot].extra_notional = '0;
      end
      TYPE_CANCELED, TYPE_REJECTED: end_order(slot);
      TYPE_CANCEL_REJECT: begin
        orders[slot].cancel_pending = 1'b0;
        log_event(EVENT_REJECT_RAISE, longint'(txn.cycle) + 22, 64'(order.session), '0, '0);
      end
      default: ;
    endcase
    release_position_if_empty(position_key);
  endfunction

  // MASS-CANCEL REQUESTS
  function logic [48:0] covered_key(input int unsigned id, input int unsigned slot);
    return {32'(id), 17'(slot)};
  endfunction

  function bit disconnect_allowed(input bit bank, input logic [11:0] account);
    return config_banks.accounts[bank][account].cancel_on_disconnect;
  endfunction

  // Applied at the request's sequence point, so the scan sees exactly the
  // orders left live by the transactions before it
  function void raise_request(input bit disconnect, input logic [2:0] session,
                              input bit account_filter, input logic [11:0] account,
                              input longint cycle);
    mass_request_t request;
    request.id = mass_request_next++;
    request.disconnect = disconnect;
    request.session = session;
    request.account_filter = account_filter;
    request.account = account;
    request.raised_cycle = cycle;
    request.point_sequence = next_sequence - 64'd1;
    request.active_bank = active_bank;
    request.covered = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      mass_covered_t entry;
      if (!orders[slot].live || orders[slot].session != session) continue;
      if (account_filter && orders[slot].account != account) continue;
      entry.generation = generations[slot];
      entry.account = orders[slot].account;
      entry.required = !disconnect || disconnect_allowed(active_bank, orders[slot].account);
      entry.steps = '0;
      entry.settled = orders[slot].cancel_pending ? -64'sd1 : NOT_SETTLED;
      mass_covered[covered_key(request.id, slot)] = entry;
      request.covered++;
    end
    mass_requests.push_back(request);
    mass_requests_raised++;
  endfunction

  function void host_command(input longint cycle, input logic [31:0] data);
    mass_end_check_t check;
    bit okay;
    if (!mass_cancel_answers.exists(cycle)) begin
      error($sformatf("MASS_CANCEL write of cycle %0d has no recorded answer", cycle));
      return;
    end
    okay = mass_cancel_answers[cycle];
    mass_cancel_answers.delete(cycle);
    if (!okay) return;
    if (data[9] && !data[8]) begin
      error($sformatf("MASS_CANCEL %08h of every session without an account was accepted", data));
    end

    // The previous host command has finished before a write is taken
    check.read_cycle = cycle;
    check.clear_cycle = cycle;
    check.irq_set = 1'b1;
    check.host_only = 1'b1;
    push_end_check(check);

    if (data[9]) begin
      for (int p = 0; p < PORTS; p++) raise_request(1'b0, 3'(p), 1'b1, data[27:16], cycle);
    end else begin
      raise_request(1'b0, data[2:0], data[8], data[27:16], cycle);
    end
  endfunction

  function void push_end_check(input mass_end_check_t check);
    int position = mass_end_checks.size();
    while (position > 0 && mass_end_checks[position-1].read_cycle > check.read_cycle) position--;
    mass_end_checks.insert(position, check);
  endfunction

  // A cancel, step or end of the order settles it for every request
  function void settle_covered(input int unsigned slot, input longint cycle);
    foreach (mass_requests[i]) begin
      logic [48:0] key = covered_key(mass_requests[i].id, slot);
      if (!mass_covered.exists(key)) continue;
      if (mass_covered[key].generation != generations[slot]) continue;
      if (mass_covered[key].settled == NOT_SETTLED) mass_covered[key].settled = cycle;
    end
  endfunction

  function string request_name(input mass_request_t request);
    if (request.disconnect) return $sformatf("disconnect of session %0d", request.session);
    if (request.account_filter) begin
      return $sformatf("MASS_CANCEL of session %0d account %0d", request.session, request.account);
    end
    return $sformatf("MASS_CANCEL of session %0d", request.session);
  endfunction

  // End-of-request property of a request that finished before read_cycle
  function void verify_request(input mass_request_t request, input longint read_cycle);
    logic [48:0] key = covered_key(request.id, 0);
    int unsigned missed = 0;
    bit more = mass_covered.exists(key) != 0 || mass_covered.next(key) != 0;
    while (more && key[48:17] == 32'(request.id)) begin
      mass_covered_t entry = mass_covered[key];
      bit required = entry.required && (!request.disconnect || disconnect_allowed(
          active_bank, entry.account
      ));
      if (required && entry.settled >= read_cycle) begin
        missed++;
        if (missed <= 4) begin
          error($sformatf(
                "%s (cycle %0d, seq %0d) finished before cycle %0d, slot %0d generation %0d was left live and not cancelled",
                request_name(
                    request
                ),
                request.raised_cycle,
                request.point_sequence,
                read_cycle,
                key[16:0],
                entry.generation
                ));
        end
      end
      more = mass_covered.next(key) != 0;
    end
    if (missed > 4)
      error($sformatf("%s: %0d covered orders missed", request_name(request), missed));
    mass_requests_checked++;
  endfunction

  function void close_request(input int index);
    logic [48:0] key = covered_key(mass_requests[index].id, 0);
    logic [48:0] found[$];
    bit more = mass_covered.exists(key) != 0 || mass_covered.next(key) != 0;
    while (more && key[48:17] == 32'(mass_requests[index].id)) begin
      found.push_back(key);
      more = mass_covered.next(key) != 0;
    end
    foreach (found[i]) mass_covered.delete(found[i]);
    mass_requests.delete(index);
  endfunction

  function void run_end_check(input mass_end_check_t check);
    bit raised_since_clear = 1'b0;
    int index = 0;
    while (index < mass_requests.size()) begin
      mass_request_t request = mass_requests[index];
      bit due = check.host_only ? !request.disconnect && request.raised_cycle < check.read_cycle :
          request.raised_cycle + 2 <= check.read_cycle;
      if (!due) begin
        index++;
        continue;
      end
      if (request.raised_cycle > check.clear_cycle) raised_since_clear = 1'b1;
      verify_request(request, check.read_cycle);
      if (check.host_only) host_closed_raised.push_back(request.raised_cycle);
      close_request(index);
    end
    if (check.host_only) return;
    while (host_closed_raised.size() > 0 && host_closed_raised[0] + 2 <= check.read_cycle) begin
      if (host_closed_raised[0] > check.clear_cycle) raised_since_clear = 1'b1;
      void'(host_closed_raised.pop_front());
    end
    if (raised_since_clear && !check.irq_set) begin
      error($sformatf(
            "busy low in cycle %0d after a request raised since cycle %0d, IRQ_STATUS[2] clear",
            check.read_cycle,
            check.clear_cycle
            ));
    end
  endfunction

  function void run_end_checks(input longint cycle);
    while (mass_end_checks.size() > 0 && mass_end_checks[0].read_cycle <= cycle) begin
      run_end_check(mass_end_checks.pop_front());
    end
  endfunction

  // MASS-CANCEL STEP
  // The audit record names no session. A live order of the named generation
  // belongs to the session of its walk in a working gate, so the step is
  // decided on the order's own session, and a separate check finds the
  // request that covered the order at its sequence point. A retry walk
  // visits the orders of its venues again, also those its first walk
  // stepped, so a request may step an order more than once.
  function void mass_cancel_step(input txn_t txn, inout result_t result);
    int unsigned slot = int'(txn.slot);
    order_t order = orders[slot];
    bit session_walked = 1'b0;
    int owner = -1;
    bit refused_disconnect = 1'b0;
    result.slot = txn.slot;
    result.generation = txn.generation;

    foreach (mass_requests[i]) begin
      logic [48:0] key = covered_key(mass_requests[i].id, slot);
      if (order.live && mass_requests[i].session == order.session) session_walked = 1'b1;
      if (owner >= 0 || !mass_covered.exists(key)) continue;
      if (mass_covered[key].generation != txn.generation) continue;
      if (mass_requests[i].disconnect && !disconnect_allowed(
              active_bank, mass_covered[key].account
          )) begin
        refused_disconnect = 1'b1;
        continue;
      end
      owner = i;
      if (mass_covered[key].steps != 0) mass_steps_repeated++;
      mass_covered[key].steps = mass_covered[key].steps + 8'd1;
    end
    if (owner < 0 && refused_disconnect) begin
      error($sformatf(
            "seq %0d: disconnect step of slot %0d for an account without cancel-on-disconnect in bank %0d",
            txn.sequence_number,
            slot,
            active_bank
            ));
    end else if (owner < 0) begin
      error($sformatf(
            "seq %0d: step of slot %0d generation %0d, which no open request covers",
            txn.sequence_number,
            slot,
            txn.generation
            ));
    end

    if (!order.live || txn.generation != generations[slot] || !session_walked ||
        order.cancel_pending) begin
      result.outcome = OUTCOME_STEP_IGNORED;
      mass_steps_ignored++;
      return;
    end
    result.outcome = OUTCOME_APPLIED;
    mass_steps_accepted++;
    orders[slot].cancel_pending = 1'b1;
    settle_covered(slot, longint'(txn.cycle));
    credit_take(order.venue);
    result.venue_valid = 1'b1;
    result.venue = order.venue;
    result.venue_beats =
        venue_record(TYPE_VENUE_CANCEL, orders[slot], '0, '0, txn.sequence_number, '0);
  endfunction

  // EXPOSURE QUERY
  function void query(input txn_t txn, inout result_t result);
    position_t entry;
    account_t  account = config_banks.accounts[active_bank][txn.query_account];
    result.outcome = OUTCOME_APPLIED;
    result.query_valid = 1'b1;
    result.query.found = find_position(txn.query_account, txn.query_instrument, entry);
    result.query.open_buy = entry.open_buy;
    result.query.open_sell = entry.open_sell;
    result.query.net = entry.net;
    result.query.account_open = account_open[txn.query_account];
    result.query.group_open = group_open[account.group];
    result.query.firm_open = firm_open[account.firm];
  endfunction

  // One transaction in sequence_number order
  function void step(input txn_t txn, output result_t result);
    logic [7:0] kind = txn.record.beats[0][7:0];
    bit audit_kept;
    result = '{default: '0};
    if (longint'(txn.cycle) < last_cycle) begin
      error($sformatf(
            "seq %0d sequenced in cycle %0d after cycle %0d",
            txn.sequence_number,
            txn.cycle,
            last_cycle
            ));
    end
    if (txn.sequence_number != next_sequence) begin
      error($sformatf("sequence_number %0d where %0d was due", txn.sequence_number, next_sequence));
    end
    next_sequence = txn.sequence_number + 64'd1;
    last_cycle = longint'(txn.cycle);
    apply_events(longint'(txn.cycle));
    run_end_checks(longint'(txn.cycle));

    if (txn.source < SOURCE_REPORT_BASE) begin
      if (strategy_malformed(txn.record)) result.outcome = REASON_MALFORMED;
      else if (kind == TYPE_NEW) new_order(txn, result);
      else if (kind == TYPE_CANCEL) cancel(txn, result);
      else replace(txn, result);
      if (result.outcome != REASON_ACCEPTED) begin
        result.response_valid = 1'b1;
        result.port = txn.source[2:0];
        result.response_beats =
            response_record(txn.record, result.outcome, txn.sequence_number, txn.ptp);
      end
    end else if (txn.source < SOURCE_MASS_CANCEL) begin
      report(txn, result);
    end else if (txn.source == SOURCE_MASS_CANCEL) begin
      kind = TYPE_MASS_CANCEL;
      mass_cancel_step(txn, result);
    end else begin
      kind = TYPE_QUERY;
      query(txn, result);
    end

    audit_kept = ring_claim();
    result.audit_dropped = !audit_kept;
    result.audit.sequence_number = txn.sequence_number;
    result.audit.cycle = txn.cycle;
    result.audit.ptp = txn.ptp;
    result.audit.info.kind = kind;
    result.audit.info.outcome = result.outcome;
    result.audit.info.source = txn.source;
    result.audit.info.bank = active_bank;
    result.audit.info.slot = result.slot;
    result.audit.info.generation = result.generation;
  endfunction

  // INVARIANTS
  // Open quantity of every position entry and open notional of every level
  // equal the reservations of the live orders.
  function int unsigned check_invariants();
    logic [63:0] buy_sum[logic [27:0]];
    logic [63:0] sell_sum[logic [27:0]];
    wide_t account_sum[int];
    wide_t group_sum[int];
    wide_t firm_sum[int];
    int unsigned failures = 0;
    int unsigned counted = 0;
    int unsigned errors_before = errors.size();
    run_end_checks(NOT_SETTLED);
    failures += errors.size() - errors_before;
    for (int slot = 0; slot < SLOTS; slot++) begin
      order_t order = orders[slot];
      logic [27:0] key = {order.account, order.instrument};
      if (!order.live) continue;
      counted++;
      if (order.total <= order.filled) begin
        error($sformatf("live order in slot %0d has nothing remaining", slot));
        failures++;
      end
      if (!buy_sum.exists(key)) begin
        buy_sum[key]  = '0;
        sell_sum[key] = '0;
      end
      if (order.side) sell_sum[key] += reserved_quantity(order);
      else buy_sum[key] += reserved_quantity(order);
      if (!account_sum.exists(int'(order.account))) account_sum[int'(order.account)] = '0;
      if (!group_sum.exists(int'(order.group))) group_sum[int'(order.group)] = '0;
      if (!firm_sum.exists(int'(order.firm))) firm_sum[int'(order.firm)] = '0;
      account_sum[int'(order.account)] += reserved_notional(order);
      group_sum[int'(order.group)] += reserved_notional(order);
      firm_sum[int'(order.firm)] += reserved_notional(order);
    end
    if (counted != live_count) begin
      error($sformatf("%0d live orders, count says %0d", counted, live_count));
      failures++;
    end
    foreach (positions[key]) begin
      logic [63:0] buy = buy_sum.exists(key) ? buy_sum[key] : 64'd0;
      logic [63:0] sell = sell_sum.exists(key) ? sell_sum[key] : 64'd0;
      if (positions[key].open_buy != buy || positions[key].open_sell != sell) begin
        error($sformatf(
              "position %07h open %0d/%0d, live orders reserve %0d/%0d",
              key,
              positions[key].open_buy,
              positions[key].open_sell,
              buy,
              sell
              ));
        failures++;
      end
    end
    foreach (buy_sum[key]) begin
      if (!positions.exists(key)) begin
        error($sformatf("live orders on missing position %07h", key));
        failures++;
      end
    end
    for (int i = 0; i < ACCOUNTS; i++) begin
      wide_t sum = account_sum.exists(i) ? account_sum[i] : '0;
      if (!account_saturated[i] && wide_t'(account_open[i]) != sum) begin
        error($sformatf("account %0d open %0d, live orders reserve %0d", i, account_open[i], sum));
        failures++;
      end
    end
    for (int i = 0; i < GROUPS; i++) begin
      wide_t sum = group_sum.exists(i) ? group_sum[i] : '0;
      if (!group_saturated[i] && wide_t'(group_open[i]) != sum) begin
        error($sformatf("group %0d open %0d, live orders reserve %0d", i, group_open[i], sum));
        failures++;
      end
    end
    for (int i = 0; i < FIRMS; i++) begin
      wide_t sum = firm_sum.exists(i) ? firm_sum[i] : '0;
      if (!firm_saturated[i] && wide_t'(firm_open[i]) != sum) begin
        error($sformatf("firm %0d open %0d, live orders reserve %0d", i, firm_open[i], sum));
        failures++;
      end
    end
    return failures;
  endfunction

  // Covered orders of the latest request, or of the requests of the latest
  // command, that are live and not cancel-pending
  function int unsigned walk_remaining();
    int unsigned count = 0;
    longint latest;
    if (mass_requests.size() == 0) return 0;
    latest = mass_requests[$].raised_cycle;
    foreach (mass_requests[i]) begin
      logic [48:0] key = covered_key(mass_requests[i].id, 0);
      bit more = mass_covered.exists(key) != 0 || mass_covered.next(key) != 0;
      if (mass_requests[i].raised_cycle != latest) continue;
      while (more && key[48:17] == 32'(mass_requests[i].id)) begin
        int unsigned slot = int'(key[16:0]);
        if (mass_covered[key].required && orders[slot].live && !orders[slot].cancel_pending &&
            generations[slot] == mass_covered[key].generation) begin
          count++;
        end
        more = mass_covered.next(key) != 0;
      end
    end
    return count;
  endfunction

endclass
