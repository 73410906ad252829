// Scenarios of the model self-test. Notional is |price| x quantity x 10^7
// with the default instrument, in 10^-9 currency units.

// LIFECYCLE
task scenario_lifecycle();
  order_ref_t first;
  order_ref_t second;
  order_ref_t other;
  order_ref_t reused;
  begin_scenario("lifecycle");
  feed(16'd10, 64'd100);
  first = order_of(3'd0, 3'd1, 16'd10, 12'd5, 1'b0, 64'd1001, 64'd100, 40'd10);
  new_order(first, REASON_ACCEPTED);
  exposure(12'd5, 16'd10, 1'b1, 64'd10, 64'd0, 64'd0, 128'd10_000_000_000);
  report(first, TYPE_ACK, 40'd0, OUTCOME_APPLIED);
  report(first, TYPE_FILL, 40'd4, OUTCOME_APPLIED);
  exposure(12'd5, 16'd10, 1'b1, 64'd6, 64'd0, 64'd4, 128'd6_000_000_000);

  // Same key on another instrument, then the same ID on another session
  other = first;
  other.instrument = 16'd11;
  new_order(other, REASON_DUPLICATE);
  second = order_of(3'd1, 3'd2, 16'd10, 12'd5, 1'b1, 64'd1001, 64'd100, 40'd3);
  new_order(second, REASON_ACCEPTED);
  exposure(12'd5, 16'd10, 1'b1, 64'd6, 64'd3, 64'd4, 128'd9_000_000_000);

  // Cancel stays pending until the venue answers
  cancel(first, REASON_ACCEPTED, 1'b1);
  cancel(first, REASON_CANCEL_PENDING, 1'b1);
  replace(first, 64'd100, 40'd20, REASON_CANCEL_PENDING, 1'b1);
  exposure(12'd5, 16'd10, 1'b1, 64'd6, 64'd3, 64'd4, 128'd9_000_000_000);
  report(first, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  exposure(12'd5, 16'd10, 1'b1, 64'd0, 64'd3, 64'd4, 128'd3_000_000_000);
  cancel(first, REASON_UNKNOWN, 1'b0);
  report(first, TYPE_FILL, 40'd1, OUTCOME_NO_ORDER);

  // A live key whose side differs is unknown, and the lookup still found it
  other = second;
  other.side = 1'b0;
  cancel(other, REASON_UNKNOWN, 1'b1);
  other = second;
  other.client_id = 64'd9999;
  cancel(other, REASON_UNKNOWN, 1'b0);

  // Slot 0 is free again with generation 1
  reused = order_of(3'd0, 3'd1, 16'd10, 12'd5, 1'b0, 64'd1001, 64'd100, 40'd2);
  new_order_in(reused, REASON_ACCEPTED, 17'd0, 16'd1);
  report(first, TYPE_FILL, 40'd1, OUTCOME_NO_ORDER);
  report(reused, TYPE_FILL, 40'd1, OUTCOME_APPLIED);
  exposure(12'd5, 16'd10, 1'b1, 64'd1, 64'd3, 64'd5, 128'd4_000_000_000);
  end_scenario();
endtask

// NEW ORDER PRIORITY
// One record raises every stateful reason, and the causes are removed one
// at a time from the lowest code up.
task scenario_new_order_priority();
  order_ref_t prior;
  order_ref_t crowd;
  order_ref_t probe;
  instrument_t instrument;
  account_t account;
  level_t level;
  begin_scenario("new order priority");
  feed(16'd10, 64'd100);
  account = default_account(7);
  account.rate_interval = 32'd100_000;
  account.rate_burst = 16'd1;
  put_account(7, account);
  prior = order_of(3'd2, 3'd0, 16'd10, 12'd7, 1'b0, 64'd5000, 64'd100, 40'd1);
  new_order(prior, REASON_ACCEPTED);
  for (int number = 1; number <= 28; number++) begin
    crowd = order_of(3'd4, 3'd3, 16'd10, 12'd100, 1'b0, 64'(number), 64'd100, 40'd1);
    new_order(crowd, REASON_ACCEPTED);
  end

  gate(1'b0);
  account.session_mask = 8'hFB;
  account.max_notional = 96'd100_999;
  account.open_limit   = 96'd110_999;
  account.long_limit   = 64'd9;
  put_account(7, account);
  level = default_level();
  level.open_limit = 96'd110_999;
  put_group(7, level);
  put_firm(7, level);
  kill(KILL_ACCOUNT, 12'd7, 1'b1);
  instrument = default_instrument();
  instrument.trading_state = STATE_HALTED;
  instrument.venue_mask = 8'hF7;
  instrument.lot_inverse = 64'hAAAA_AAAA_AAAA_AAAB;
  instrument.lot_bound = 64'h5555_5555_5555_5555;
  instrument.max_quantity = 40'd9;
  instrument.tick_table = 8'd1;
  put_instrument(20, instrument);
  venue_links(8'hF7);
  model.feed_update(now - 2, 16'd20, 64'd200, ptp_of(now) - 64'd2_000_000);
  probe = order_of(3'd2, 3'd3, 16'd20, 12'd7, 1'b0, 64'd5000, 64'd101, 40'd10);

  new_order(probe, REASON_GATE_CLOSED);
  gate(1'b1);
  new_order(probe, REASON_SESSION);
  account.session_mask = 8'hFF;
  put_account(7, account);
  new_order(probe, REASON_KILL);
  kill(KILL_ACCOUNT, 12'd7, 1'b0);
  new_order(probe, REASON_INSTRUMENT_STATE);
  instrument.trading_state = STATE_OPEN;
  put_instrument(20, instrument);
  new_order(probe, REASON_VENUE_NOT_ALLOWED);
  instrument.venue_mask = 8'hFF;
  put_instrument(20, instrument);
  new_order(probe, REASON_VENUE_DOWN);
  venue_links(8'hFF);
  new_order(probe, REASON_DUPLICATE);
  probe.client_id = 64'd5001;
  new_order(probe, REASON_LOT);
  instrument.lot_inverse = 64'd1;
  instrument.lot_bound   = '1;
  put_instrument(20, instrument);
  new_order(probe, REASON_QUANTITY);
  instrument.max_quantity = 40'd1_000_000;
  put_instrument(20, instrument);
  new_order(probe, REASON_TICK);

  // 101 against 200 is 99 away, above 10 % of 200
  instrument.tick_table = 8'd0;
  put_instrument(20, instrument);
  new_order(probe, REASON_COLLAR);
  instrument.collar_min_width = 64'd100;
  put_instrument(20, instrument);
  new_order(probe, REASON_STALE);
  feed(16'd20, 64'd200);

  // 101 x 10 x 10^7 = 1.01e10 against 100,999 x 10^5
  new_order(probe, REASON_ORDER_NOTIONAL);
  account.max_notional = 96'd101_000;
  put_account(7, account);
  new_order(probe, REASON_RATE);
  account.rate_interval = 32'd0;
  put_account(7, account);
  new_order(probe, REASON_POSITION);
  account.long_limit = 64'd10;
  put_account(7, account);

  // Open 1e9 from the prior order, plus 1.01e10
  new_order(probe, REASON_ACCOUNT_OPEN);
  account.open_limit = 96'd111_000;
  put_account(7, account);
  new_order(probe, REASON_GROUP_OPEN);
  level.open_limit = 96'd111_000;
  put_group(7, level);
  new_order(probe, REASON_FIRM_OPEN);
  put_firm(7, level);
  new_order(probe, REASON_VENUE_BUSY);
  departure(3'd3);

  // The filler's claim crosses the low water mark, so the gate fails closed after it
  model.ring_low_water_write(now - 2, 32'h0200_0000);
  query(12'd7, 16'd10, 1'b1, 64'd1, 64'd0, 64'd0, 128'd1_000_000_000, 128'd1_000_000_000,
        128'd1_000_000_000);
  new_order(probe, REASON_FAIL_CLOSED);
  model.ring_low_water_write(now - 2, 32'd0);
  model.fail_closed_clear(now - 2);
  new_order(probe, REASON_ACCEPTED);
  query(12'd7, 16'd20, 1'b1, 64'd10, 64'd0, 64'd0, 128'd11_100_000_000, 128'd11_100_000_000,
        128'd11_100_000_000);
  end_scenario();
endtask

// CANCEL AND REPLACE REASONS
task scenario_cancel_replace_reasons();
  order_ref_t first;
  order_ref_t second;
  order_ref_t stranger;
  order_ref_t crowd[1:28];
  order_ref_t extra;
  account_t account;
  instrument_t instrument;
  begin_scenario("cancel and replace reasons");
  feed(16'd10, 64'd100);
  feed(16'd12, 64'd100);
  first = order_of(3'd1, 3'd2, 16'd10, 12'd8, 1'b0, 64'd77, 64'd100, 40'd10);
  new_order(first, REASON_ACCEPTED);

  venue_links(8'hFB);
  stranger = first;
  stranger.client_id = 64'd78;
  cancel(stranger, REASON_VENUE_DOWN, 1'b0);
  cancel(first, REASON_VENUE_DOWN, 1'b1);
  venue_links(8'hFF);
  stranger = first;
  stranger.instrument = 16'd11;
  cancel(stranger, REASON_UNKNOWN, 1'b1);

  // Pending states
  replace(first, 64'd100, 40'd12, REASON_ACCEPTED, 1'b1);
  exposure(12'd8, 16'd10, 1'b1, 64'd12, 64'd0, 64'd0, 128'd12_000_000_000);
  replace(first, 64'd100, 40'd13, REASON_REPLACE_PENDING, 1'b1);
  cancel(first, REASON_ACCEPTED, 1'b1);
  replace(first, 64'd100, 40'd13, REASON_CANCEL_PENDING, 1'b1);
  cancel(first, REASON_CANCEL_PENDING, 1'b1);
  report(first, TYPE_CANCEL_REJECT, 40'd0, OUTCOME_APPLIED);
  replace(first, 64'd100, 40'd13, REASON_REPLACE_PENDING, 1'b1);
  report(first, TYPE_REPLACE_ACK, 40'd0, OUTCOME_APPLIED);
  exposure(12'd8, 16'd10, 1'b1, 64'd12, 64'd0, 64'd0, 128'd12_000_000_000);

  // Replace against gate, session, the stored group's kill and disconnect
  gate(1'b0);
  replace(first, 64'd100, 40'd13, REASON_GATE_CLOSED, 1'b1);
  gate(1'b1);
  account = default_account(8);
  account.session_mask = 8'hFD;
  put_account(8, account);
  replace(first, 64'd100, 40'd13, REASON_SESSION, 1'b1);
  put_account(8, default_account(8));
  kill(KILL_GROUP, 12'd8, 1'b1);
  replace(first, 64'd100, 40'd13, REASON_KILL, 1'b1);
  kill(KILL_GROUP, 12'd8, 1'b0);
  kill(KILL_FIRM, 12'd8, 1'b1);
  replace(first, 64'd100, 40'd13, REASON_KILL, 1'b1);
  kill(KILL_FIRM, 12'd8, 1'b0);
  strategy_links(8'hFD);
  replace(first, 64'd100, 40'd13, REASON_KILL, 1'b1);
  new_order(stranger, REASON_KILL);
  cancel(first, REASON_ACCEPTED, 1'b1);
  strategy_links(8'hFF);
  report(first, TYPE_CANCEL_REJECT, 40'd0, OUTCOME_APPLIED);

  // New total against F and the lot
  second = order_of(3'd1, 3'd2, 16'd12, 12'd8, 1'b0, 64'd79, 64'd100, 40'd10);
  new_order(second, REASON_ACCEPTED);
  report(second, TYPE_FILL, 40'd4, OUTCOME_APPLIED);
  replace(second, 64'd100, 40'd4, REASON_QUANTITY, 1'b1);
  instrument = default_instrument();
  instrument.lot_inverse = 64'hAAAA_AAAA_AAAA_AAAB;
  instrument.lot_bound = 64'h5555_5555_5555_5555;
  put_instrument(12, instrument);
  replace(second, 64'd100, 40'd10, REASON_LOT, 1'b1);
  replace(second, 64'd100, 40'd4, REASON_LOT, 1'b1);
  replace(second, 64'd100, 40'd9, REASON_ACCEPTED, 1'b1);
  exposure(12'd8, 16'd12, 1'b1, 64'd6, 64'd0, 64'd4, 128'd18_000_000_000);

  // Venue 5 down to zero credits: 28 orders leave 4, four cancels use them
  for (int number = 1; number <= 28; number++) begin
    crowd[number] = order_of(3'd3, 3'd5, 16'd10, 12'd9, 1'b0, 64'(number), 64'd100, 40'd1);
    new_order(crowd[number], REASON_ACCEPTED);
  end
  extra = order_of(3'd3, 3'd5, 16'd10, 12'd9, 1'b0, 64'd99, 64'd100, 40'd1);
  new_order(extra, REASON_VENUE_BUSY);
  for (int number = 1; number <= 4; number++) cancel(crowd[number], REASON_ACCEPTED, 1'b1);
  cancel(crowd[5], REASON_VENUE_BUSY, 1'b1);
  replace(crowd[6], 64'd100, 40'd2, REASON_VENUE_BUSY, 1'b1);
  departure(3'd5);
  cancel(crowd[5], REASON_ACCEPTED, 1'b1);
  end_scenario();
endtask

// MALFORMED STRATEGY RECORDS
task scenario_malformed();
  ingress_record_t base;
  ingress_record_t bad;
  order_ref_t good;
  begin_scenario("malformed records");
  feed(16'd10, 64'd100);
  base = strategy_record(TYPE_NEW, 1'b0, 3'd1, 16'd10, 12'd5, 64'd42, 64'd100, 40'd10, TAG_NEW);
  bad = base;
  bad.beats[0][7:0] = 8'h04;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = base;
  bad.beats[0][9] = 1'b1;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = base;
  bad.beats[0][16] = 1'b1;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = base;
  bad.beats[0][60] = 1'b1;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = base;
  bad.beats[6] = 64'd1;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = base;
  bad.beats[3] = 64'd0;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = base;
  bad.beats[3][40] = 1'b1;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = strategy_record(TYPE_CANCEL, 1'b0, 3'd1, 16'd10, 12'd5, 64'd42, 64'd5, 40'd0, TAG_CANCEL);
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad =
      strategy_record(TYPE_REPLACE, 1'b0, 3'd1, 16'd10, 12'd5, 64'd42, 64'd100, 40'd0, TAG_REPLACE);
  strategy_raw(3'd0, bad, REASON_MALFORMED);

  // Ended at beat 2, and eight beats without TLAST
  bad = base;
  bad.count = 3;
  for (int beat = 3; beat < 8; beat++) bad.beats[beat] = '0;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  bad = base;
  bad.tlast_on_last = 1'b0;
  strategy_raw(3'd0, bad, REASON_MALFORMED);

  // Malformed outranks gate closed
  gate(1'b0);
  bad = base;
  bad.beats[0][7:0] = 8'h04;
  strategy_raw(3'd0, bad, REASON_MALFORMED);
  gate(1'b1);
  good = order_of(3'd0, 3'd1, 16'd10, 12'd5, 1'b0, 64'd42, 64'd100, 40'd10);
  new_order(good, REASON_ACCEPTED);
  end_scenario();
endtask

// Instrument 30 with a 100 % collar around a reference of 20
task collar_instrument();
  instrument_t instrument = default_instrument();
  instrument.collar_bp = 16'd10000;
  put_instrument(30, instrument);
  feed(16'd30, 64'd20);
endtask

// REPLACE INCREASE
task scenario_replace_increase();
  order_ref_t order;
  account_t   account;
  begin_scenario("replace increase");
  collar_instrument();
  account = default_account(40);
  account.long_limit = 64'd150;
  put_account(40, account);
  order = order_of(3'd0, 3'd0, 16'd30, 12'd40, 1'b0, 64'd1, 64'd20, 40'd100);
  new_order(order, REASON_ACCEPTED);
  exposure(12'd40, 16'd30, 1'b1, 64'd100, 64'd0, 64'd0, 128'd20_000_000_000);

  // Xq 40 and Xn 8e9 fit exactly
  account.open_limit = 96'd280_000;
  put_account(40, account);
  replace(order, 64'd20, 40'd140, REASON_ACCEPTED, 1'b1);
  exposure(12'd40, 16'd30, 1'b1, 64'd140, 64'd0, 64'd0, 128'd28_000_000_000);
  report(order, TYPE_REPLACE_REJECT, 40'd0, OUTCOME_APPLIED);
  exposure(12'd40, 16'd30, 1'b1, 64'd100, 64'd0, 64'd0, 128'd20_000_000_000);
  replace(order, 64'd20, 40'd160, REASON_POSITION, 1'b1);
  replace(order, 64'd20, 40'd150, REASON_ACCOUNT_OPEN, 1'b1);

  // No increase, so the position limit already broken is not looked at
  account.long_limit = 64'd50;
  put_account(40, account);
  replace(order, 64'd20, 40'd90, REASON_ACCEPTED, 1'b1);
  exposure(12'd40, 16'd30, 1'b1, 64'd100, 64'd0, 64'd0, 128'd20_000_000_000);
  report(order, TYPE_REPLACE_ACK, 40'd0, OUTCOME_APPLIED);
  exposure(12'd40, 16'd30, 1'b1, 64'd90, 64'd0, 64'd0, 128'd18_000_000_000);

  // Price up only: Xq 0, Xn 9e9
  replace(order, 64'd30, 40'd90, REASON_ACCEPTED, 1'b1);
  exposure(12'd40, 16'd30, 1'b1, 64'd90, 64'd0, 64'd0, 128'd27_000_000_000);
  report(order, TYPE_REPLACE_REJECT, 40'd0, OUTCOME_APPLIED);
  exposure(12'd40, 16'd30, 1'b1, 64'd90, 64'd0, 64'd0, 128'd18_000_000_000);

  // The order notional check takes the whole new notional
  account.max_notional = 96'd170_000;
  put_account(40, account);
  replace(order, 64'd20, 40'd80, REASON_ACCEPTED, 1'b1);
  report(order, TYPE_REPLACE_REJECT, 40'd0, OUTCOME_APPLIED);
  replace(order, 64'd20, 40'd90, REASON_ORDER_NOTIONAL, 1'b1);
  end_scenario();
endtask

// REPLACE SETTLEMENT
// 100 at 20 replaced by 300 at 10, fill of 50 before the ack
task scenario_replace_settlement();
  order_ref_t order;
  begin_scenario("replace settlement");
  collar_instrument();
  order = order_of(3'd0, 3'd0, 16'd30, 12'd41, 1'b0, 64'd1, 64'd20, 40'd100);
  new_order(order, REASON_ACCEPTED);
  replace(order, 64'd10, 40'd300, REASON_ACCEPTED, 1'b1);
  exposure(12'd41, 16'd30, 1'b1, 64'd300, 64'd0, 64'd0, 128'd30_000_000_000);
  report(order, TYPE_FILL, 40'd50, OUTCOME_APPLIED);
  exposure(12'd41, 16'd30, 1'b1, 64'd250, 64'd0, 64'd50, 128'd20_000_000_000);

  // Held 2e10, settles at 250 x 10 x 10^7
  report(order, TYPE_REPLACE_ACK, 40'd0, OUTCOME_APPLIED);
  exposure(12'd41, 16'd30, 1'b1, 64'd250, 64'd0, 64'd50, 128'd25_000_000_000);
  report(order, TYPE_FILL, 40'd250, OUTCOME_APPLIED);
  exposure(12'd41, 16'd30, 1'b1, 64'd0, 64'd0, 64'd300, 128'd0);
  cancel(order, REASON_UNKNOWN, 1'b0);
  end_scenario();
endtask

// REPLACE, FULL FILL, REPLACE REJECT
task scenario_replace_fill_reject();
  order_ref_t order;
  begin_scenario("replace then full fill");
  collar_instrument();
  order = order_of(3'd0, 3'd0, 16'd30, 12'd42, 1'b0, 64'd1, 64'd20, 40'd100);
  new_order(order, REASON_ACCEPTED);
  replace(order, 64'd20, 40'd150, REASON_ACCEPTED, 1'b1);
  exposure(12'd42, 16'd30, 1'b1, 64'd150, 64'd0, 64'd0, 128'd30_000_000_000);
  report(order, TYPE_FILL, 40'd100, OUTCOME_APPLIED);
  exposure(12'd42, 16'd30, 1'b1, 64'd0, 64'd0, 64'd100, 128'd0);
  report(order, TYPE_REPLACE_REJECT, 40'd0, OUTCOME_NO_ORDER);
  exposure(12'd42, 16'd30, 1'b1, 64'd0, 64'd0, 64'd100, 128'd0);
  replace(order, 64'd20, 40'd150, REASON_UNKNOWN, 1'b0);
  end_scenario();
endtask

// REPLACE ACK WITH NOTHING REMAINING
task scenario_replace_ack_empty();
  order_ref_t order;
  order_ref_t sell;
  begin_scenario("replace ack empties");
  collar_instrument();
  order = order_of(3'd0, 3'd0, 16'd30, 12'd43, 1'b0, 64'd1, 64'd20, 40'd100);
  new_order(order, REASON_ACCEPTED);
  replace(order, 64'd20, 40'd60, REASON_ACCEPTED, 1'b1);
  exposure(12'd43, 16'd30, 1'b1, 64'd100, 64'd0, 64'd0, 128'd20_000_000_000);
  report(order, TYPE_FILL, 40'd70, OUTCOME_APPLIED);
  exposure(12'd43, 16'd30, 1'b1, 64'd30, 64'd0, 64'd70, 128'd6_000_000_000);
  report(order, TYPE_REPLACE_ACK, 40'd0, OUTCOME_APPLIED);
  exposure(12'd43, 16'd30, 1'b1, 64'd0, 64'd0, 64'd70, 128'd0);
  cancel(order, REASON_UNKNOWN, 1'b0);
  report(order, TYPE_FILL, 40'd1, OUTCOME_NO_ORDER);

  // Sell side, new total equal to the filled quantity
  sell = order_of(3'd0, 3'd0, 16'd30, 12'd43, 1'b1, 64'd2, 64'd20, 40'd50);
  new_order(sell, REASON_ACCEPTED);
  replace(sell, 64'd20, 40'd30, REASON_ACCEPTED, 1'b1);
  report(sell, TYPE_FILL, 40'd30, OUTCOME_APPLIED);
  exposure(12'd43, 16'd30, 1'b1, 64'd0, 64'd20, 64'd40, 128'd4_000_000_000);
  report(sell, TYPE_REPLACE_ACK, 40'd0, OUTCOME_APPLIED);
  exposure(12'd43, 16'd30, 1'b1, 64'd0, 64'd0, 64'd40, 128'd0);
  end_scenario();
endtask

// CANCEL REJECT
task scenario_cancel_reject();
  order_ref_t order;
  begin_scenario("cancel reject");
  collar_instrument();
  order = order_of(3'd0, 3'd0, 16'd30, 12'd44, 1'b1, 64'd1, 64'd20, 40'd100);
  new_order(order, REASON_ACCEPTED);
  cancel(order, REASON_ACCEPTED, 1'b1);
  report(order, TYPE_CANCEL_REJECT, 40'd0, OUTCOME_APPLIED);
  exposure(12'd44, 16'd30, 1'b1, 64'd0, 64'd100, 64'd0, 128'd20_000_000_000);
  report(order, TYPE_CANCEL_REJECT, 40'd0, OUTCOME_NOT_PENDING);
  report(order, TYPE_REPLACE_ACK, 40'd0, OUTCOME_NOT_PENDING);
  report(order, TYPE_REPLACE_REJECT, 40'd0, OUTCOME_NOT_PENDING);
  cancel(order, REASON_ACCEPTED, 1'b1);
  report(order, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  exposure(12'd44, 16'd30, 1'b0, 64'd0, 64'd0, 64'd0, 128'd0);
  end_scenario();
endtask

// OVERFILL
task scenario_overfill();
  order_ref_t order;
  order_ref_t buy;
  begin_scenario("overfill");
  collar_instrument();
  order = order_of(3'd0, 3'd0, 16'd30, 12'd45, 1'b1, 64'd1, 64'd20, 40'd100);
  new_order(order, REASON_ACCEPTED);
  report(order, TYPE_FILL, 40'd150, OUTCOME_OVERFILL);
  exposure(12'd45, 16'd30, 1'b1, 64'd0, 64'd0, -64'sd150, 128'd0);
  expect_value("overfills", 256'(model.overfills), 256'd1);

  // Net back to zero frees the entry
  buy = order_of(3'd0, 3'd0, 16'd30, 12'd45, 1'b0, 64'd2, 64'd20, 40'd150);
  new_order(buy, REASON_ACCEPTED);
  report(buy, TYPE_FILL, 40'd150, OUTCOME_APPLIED);
  exposure(12'd45, 16'd30, 1'b0, 64'd0, 64'd0, 64'd0, 128'd0);
  end_scenario();
endtask

// REPORT DISCARDS
task scenario_report_discards();
  order_ref_t order;
  order_ref_t second;
  order_ref_t third;
  ingress_record_t base;
  ingress_record_t bad;
  handle_t handle;
  begin_scenario("report discards");
  collar_instrument();
  order = order_of(3'd0, 3'd4, 16'd30, 12'd46, 1'b0, 64'd1, 64'd20, 40'd10);
  new_order(order, REASON_ACCEPTED);
  base = report_record(TYPE_ACK, 16'd30, 12'd46, order.handle, 64'd0, 40'd0, EXECUTION_ID);

  // Malformed first
  bad  = report_record(TYPE_FILL, 16'd30, 12'd46, order.handle, 64'd20, 40'd0, EXECUTION_ID);
  report_raw(3'd4, bad, OUTCOME_MALFORMED);
  handle = order.handle;
  handle.epoch = 16'd3;
  bad.beats[1] = handle;
  report_raw(3'd4, bad, OUTCOME_MALFORMED);
  bad = base;
  bad.beats[0][7:0] = 8'h28;
  report_raw(3'd4, bad, OUTCOME_MALFORMED);
  bad = base;
  bad.beats[0][8] = 1'b1;
  report_raw(3'd4, bad, OUTCOME_MALFORMED);
  bad = base;
  bad.beats[3] = 64'd5;
  report_raw(3'd4, bad, OUTCOME_MALFORMED);
  bad = base;
  bad.count = 4;
  bad.beats[4] = '0;
  report_raw(3'd4, bad, OUTCOME_MALFORMED);
  bad = base;
  bad.beats[7] = 64'd1;
  report_raw(3'd4, bad, OUTCOME_MALFORMED);

  // Epoch, then slot and generation
  bad = base;
  handle = order.handle;
  handle.epoch = 16'd9;
  bad.beats[1] = handle;
  report_raw(3'd4, bad, OUTCOME_OLD_EPOCH);
  handle.generation = 16'd1;
  bad.beats[1] = handle;
  report_raw(3'd4, bad, OUTCOME_OLD_EPOCH);
  handle.epoch = 16'd0;
  bad.beats[1] = handle;
  report_raw(3'd4, bad, OUTCOME_NO_ORDER);
  handle = order.handle;
  handle.slot = 17'd5000;
  bad.beats[1] = handle;
  report_raw(3'd4, bad, OUTCOME_NO_ORDER);
  handle.epoch = 16'd9;
  bad.beats[1] = handle;
  report_raw(3'd4, bad, OUTCOME_OLD_EPOCH);

  // Echo and venue port
  report_raw(3'd5, base, OUTCOME_MISMATCH);
  bad = report_record(TYPE_ACK, 16'd30, 12'd47, order.handle, 64'd0, 40'd0, EXECUTION_ID);
  report_raw(3'd4, bad, OUTCOME_MISMATCH);
  bad = report_record(TYPE_ACK, 16'd31, 12'd46, order.handle, 64'd0, 40'd0, EXECUTION_ID);
  report_raw(3'd4, bad, OUTCOME_MISMATCH);
  bad = report_record(TYPE_REPLACE_ACK, 16'd30, 12'd46, order.handle, 64'd0, 40'd0, EXECUTION_ID);
  report_raw(3'd5, bad, OUTCOME_MISMATCH);

  // Nothing pending
  report(order, TYPE_REPLACE_ACK, 40'd0, OUTCOME_NOT_PENDING);
  report(order, TYPE_REPLACE_REJECT, 40'd0, OUTCOME_NOT_PENDING);
  report(order, TYPE_CANCEL_REJECT, 40'd0, OUTCOME_NOT_PENDING);
  report(order, TYPE_ACK, 40'd0, OUTCOME_APPLIED);
  exposure(12'd46, 16'd30, 1'b1, 64'd10, 64'd0, 64'd0, 128'd2_000_000_000);

  // EPOCH 7: the old handle is refused, new handles carry 7
  model.epoch_write(now - 2, 32'd7);
  epoch_expected = 16'd7;
  report(order, TYPE_ACK, 40'd0, OUTCOME_OLD_EPOCH);
  second = order_of(3'd0, 3'd4, 16'd30, 12'd46, 1'b0, 64'd2, 64'd20, 40'd5);
  new_order(second, REASON_ACCEPTED);
  report(second, TYPE_ACK, 40'd0, OUTCOME_APPLIED);
  model.epoch_write(now - 2, 32'd0);
  epoch_expected = 16'd0;
  report(second, TYPE_ACK, 40'd0, OUTCOME_OLD_EPOCH);
  report(order, TYPE_FILL, 40'd10, OUTCOME_APPLIED);
  exposure(12'd46, 16'd30, 1'b1, 64'd5, 64'd0, 64'd10, 128'd1_000_000_000);
  expect_value("reports discarded", 256'(model.reports_discarded), 256'd21);

  // Handle bits [31:17], then a report younger than 24 cycles
  bad = base;
  bad.beats[1] = order.handle | (64'd1 << 20);
  report_raw(3'd4, bad, OUTCOME_MALFORMED);
  third = order_of(3'd0, 3'd4, 16'd30, 12'd46, 1'b0, 64'd3, 64'd20, 40'd5);
  new_order(third, REASON_ACCEPTED);
  report_early = 1'b1;
  now = now + 22;
  report(third, TYPE_ACK, 40'd0, OUTCOME_NO_ORDER);
  report_early = 1'b0;
  report(third, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  expect_value("reports discarded", 256'(model.reports_discarded), 256'd23);
  end_scenario();
endtask

// COMMIT BETWEEN ACCEPT AND RELEASE
task scenario_commit_group_move();
  order_ref_t moved;
  order_ref_t repriced;
  order_ref_t added;
  account_t account;
  instrument_t instrument;
  begin_scenario("commit moves an account");
  collar_instrument();
  instrument = default_instrument();
  instrument.collar_bp = 16'd10000;
  put_instrument(31, instrument);
  feed(16'd31, 64'd20);
  moved = order_of(3'd0, 3'd0, 16'd30, 12'd30, 1'b0, 64'd1, 64'd20, 40'd100);
  new_order(moved, REASON_ACCEPTED);
  query(12'd30, 16'd30, 1'b1, 64'd100, 64'd0, 64'd0, 128'd20_000_000_000, 128'd20_000_000_000,
        128'd20_000_000_000);
  repriced = order_of(3'd0, 3'd1, 16'd31, 12'd32, 1'b0, 64'd2, 64'd20, 40'd100);
  new_order(repriced, REASON_ACCEPTED);

  // Shadow bank: account 30 in group 31, instrument 31 with multiplier 2
  account = default_account(30);
  account.group = 10'd31;
  model.config_banks.load_account(1'b1, 30, encode_account(account));
  void'(model.config_banks.load_instrument(1'b1, 30, encode_instrument(instrument)));
  instrument.multiplier = 32'd2;
  void'(model.config_banks.load_instrument(1'b1, 31, encode_instrument(instrument)));
  model.commit_taken(now - 2);
  bank_expected = 1'b1;
  query(12'd30, 16'd30, 1'b1, 64'd100, 64'd0, 64'd0, 128'd20_000_000_000, 128'd0,
        128'd20_000_000_000);

  // Account 1054 maps to group 30 and firm 30
  query(12'd1054, 16'd30, 1'b0, 64'd0, 64'd0, 64'd0, 128'd0, 128'd20_000_000_000,
        128'd20_000_000_000);
  added = order_of(3'd0, 3'd0, 16'd30, 12'd30, 1'b0, 64'd3, 64'd20, 40'd10);
  new_order(added, REASON_ACCEPTED);
  query(12'd30, 16'd30, 1'b1, 64'd110, 64'd0, 64'd0, 128'd22_000_000_000, 128'd2_000_000_000,
        128'd22_000_000_000);

  // A replace answers to the group the order was accepted in
  kill(KILL_GROUP, 12'd30, 1'b1);
  replace(moved, 64'd20, 40'd100, REASON_KILL, 1'b1);
  new_order(added, REASON_DUPLICATE);
  kill(KILL_GROUP, 12'd30, 1'b0);
  kill(KILL_GROUP, 12'd31, 1'b1);
  replace(moved, 64'd20, 40'd100, REASON_ACCEPTED, 1'b1);
  replace(added, 64'd20, 40'd10, REASON_KILL, 1'b1);
  report(moved, TYPE_REPLACE_REJECT, 40'd0, OUTCOME_APPLIED);
  kill(KILL_GROUP, 12'd31, 1'b0);
  cancel(moved, REASON_ACCEPTED, 1'b1);
  report(moved, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  query(12'd1054, 16'd30, 1'b0, 64'd0, 64'd0, 64'd0, 128'd0, 128'd0, 128'd2_000_000_000);
  query(12'd30, 16'd30, 1'b1, 64'd10, 64'd0, 64'd0, 128'd2_000_000_000, 128'd2_000_000_000,
        128'd2_000_000_000);

  // N' uses the new M9 of 2e7, the settlement the stored 1e7
  replace(repriced, 64'd20, 40'd100, REASON_ACCEPTED, 1'b1);
  exposure(12'd32, 16'd31, 1'b1, 64'd100, 64'd0, 64'd0, 128'd40_000_000_000);
  report(repriced, TYPE_REPLACE_ACK, 40'd0, OUTCOME_APPLIED);
  exposure(12'd32, 16'd31, 1'b1, 64'd100, 64'd0, 64'd0, 128'd20_000_000_000);
  end_scenario();
endtask

// POSITION BUCKET FULL
// Keys and placements worked out by dv/tests/cases/hash_cases.py
task scenario_position_full();
  logic [39:0] keys[0:29];
  order_ref_t placed[0:28];
  order_ref_t target;
  position_t entry;
  int released;
  string path;
  if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases";
  $readmemh({path, "/position_full.hex"}, keys);
  begin_scenario("position bucket full");
  for (int number = 0; number < 29; number++) begin
    feed(keys[number][15:0], 64'd100);
    placed[number] = order_of(
        3'd0,
        3'(number),
        keys[number][15:0],
        keys[number][27:16],
        1'b0,
        64'(number + 1),
        64'd100,
        40'd1
    );
    new_order(placed[number], REASON_ACCEPTED);
    void'(model.find_position(keys[number][27:16], keys[number][15:0], entry));
    expect_value("position table", 256'(entry.table_index), 256'(keys[number][35:32]));
    expect_value("position way", 256'(entry.way), 256'(keys[number][31:28]));
  end
  feed(keys[29][15:0], 64'd100);
  target = order_of(3'd1, 3'd0, keys[29][15:0], keys[29][27:16], 1'b0, 64'd100, 64'd100, 40'd1);
  new_order(target, REASON_POSITION_FULL);

  released = -1;
  for (int number = 28; number >= 0; number--) begin
    if (keys[number][39:36] == 4'd1) released = number;
  end
  cancel(placed[released], REASON_ACCEPTED, 1'b1);
  report(placed[released], TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  new_order(target, REASON_ACCEPTED);
  void'(model.find_position(keys[29][27:16], keys[29][15:0], entry));
  expect_value("target table", 256'(entry.table_index), 256'd0);
  expect_value("target way", 256'(entry.way), 256'(keys[released][31:28]));
  expect_value("target bucket", 256'(entry.bucket), 256'(position_hash(
               keys[29][27:16], keys[29][15:0]) & 32'h7FFF));
  end_scenario();
endtask

// CLIENT-ID INDEX FULL
task scenario_index_full();
  logic [63:0] ids[0:16];
  order_ref_t placed[0:16];
  order_ref_t order;
  string path;
  int unsigned slot;
  if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases";
  $readmemh({path, "/index_full.hex"}, ids);
  begin_scenario("client-ID index full");
  feed(16'd10, 64'd100);

  // Ties go to table 0, so the keys alternate tables and fill way by way
  for (int number = 0; number < 16; number++) begin
    placed[number] = order_of(3'd3, 3'(number), 16'd10, 12'd50, 1'b0, ids[number], 64'd100, 40'd1);
    new_order(placed[number], REASON_ACCEPTED);
    slot = int'(placed[number].handle[16:0]);
    expect_value("index table", 256'(model.orders[slot].index_table), 256'(number % 2));
    expect_value("index way", 256'(model.orders[slot].index_way), 256'(number / 2));
  end
  order = order_of(3'd3, 3'd0, 16'd10, 12'd50, 1'b0, ids[16], 64'd100, 40'd1);
  new_order(order, REASON_INDEX_FULL);
  cancel(placed[0], REASON_ACCEPTED, 1'b1);
  report(placed[0], TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  new_order(order, REASON_ACCEPTED);
  slot = int'(order.handle[16:0]);
  expect_value("freed index table", 256'(model.orders[slot].index_table), 256'd0);
  expect_value("freed index way", 256'(model.orders[slot].index_way), 256'd0);
  end_scenario();
endtask

// ORDER TABLE FULL
task scenario_table_full();
  order_ref_t order;
  order_ref_t first;
  order_ref_t third;
  order_ref_t fourth;
  order_ref_t overflow;
  begin_scenario("order table full");
  invariants_each_step = 1'b0;
  feed(16'd10, 64'd100);
  for (int port = 0; port < 8; port++) begin
    for (int number = 0; number < 16384; number++) begin
      order = order_of(
          3'(port),
          3'(number),
          16'd10,
          12'(60 + port),
          1'b0,
          64'h1000_0000 + 64'(number),
          64'd100,
          40'd1
      );
      new_order(order, REASON_ACCEPTED);
      if (port == 0 && number == 0) first = order;
      if (port == 0 && number == 2) third = order;
      if (port == 0 && number == 3) fourth = order;
      departure(order.venue);
    end
  end
  expect_value("live orders", 256'(model.live_count), 256'(SLOTS));
  overflow = order_of(3'd0, 3'd0, 16'd10, 12'd60, 1'b0, 64'h1000_0000 + 64'd16384, 64'd100, 40'd1);
  new_order(overflow, REASON_TABLE_FULL);
  if (model.check_invariants() != 0) fail(model.errors.pop_front());

  // Slot 0 comes back with generation 1
  cancel(first, REASON_ACCEPTED, 1'b1);
  report(first, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  new_order_in(overflow, REASON_ACCEPTED, 17'd0, 16'd1);
  expect_value("overflow handle", 256'(overflow.handle), 256'(handle_word(17'd0, 16'd1, 16'd0)));

  // The model refuses a wrong generation and a live slot from the gate. The
  // second error leaves the model inconsistent, so the scenario ends there.
  cancel(third, REASON_ACCEPTED, 1'b1);
  report(third, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  cancel(fourth, REASON_ACCEPTED, 1'b1);
  report(fourth, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  errors_expected = 1'b1;
  order = order_of(3'd1, 3'd0, 16'd10, 12'd61, 1'b0, 64'd7, 64'd100, 40'd1);
  run(5'd1, strategy_record(TYPE_NEW, 1'b0, 3'd0, 16'd10, 12'd61, 64'd7, 64'd100, 40'd1, TAG_NEW),
      17'd2, 16'd0, '0, '0);
  expect_value("wrong generation found", 256'(model.errors.size()), 256'd1);
  model.errors.delete();
  run(5'd1, strategy_record(TYPE_NEW, 1'b0, 3'd0, 16'd10, 12'd61, 64'd8, 64'd100, 40'd1, TAG_NEW),
      17'd2, 16'd1, '0, '0);
  expect_value("live slot found", 256'(model.errors.size()), 256'd1);
  model.errors.delete();
  errors_expected = 1'b0;
  $display("scenario %s done, %0d transactions", scenario, sequence_next);
endtask

// STALENESS THRESHOLD
task scenario_staleness_edge();
  order_ref_t order;
  instrument_t instrument;
  logic [63:0] arrival;
  begin_scenario("staleness threshold");
  instrument = default_instrument();
  instrument.stale_threshold = 32'd1000;
  put_instrument(33, instrument);
  arrival = 64'd9_000_000;
  model.feed_update(now - 2, 16'd33, 64'd100, arrival);
  order = order_of(3'd0, 3'd0, 16'd33, 12'd90, 1'b0, 64'd1, 64'd100, 40'd1);
  ptp_forced = 1'b1;
  ptp_value = arrival + 64'd1000;
  new_order(order, REASON_ACCEPTED);
  order.client_id = 64'd2;
  ptp_forced = 1'b1;
  ptp_value = arrival + 64'd1001;
  new_order(order, REASON_STALE);

  // An arrival after the stamp wraps modulo 2^64
  ptp_forced = 1'b1;
  ptp_value  = arrival - 64'd1;
  new_order(order, REASON_STALE);
  ptp_forced = 1'b1;
  ptp_value  = arrival;
  new_order(order, REASON_ACCEPTED);

  // Never fed: stale, and the collar is not looked at
  order = order_of(3'd0, 3'd0, 16'd34, 12'd90, 1'b0, 64'd3, 64'd1_000_000, 40'd1);
  new_order(order, REASON_STALE);
  end_scenario();
endtask

// NOTIONAL OVERFLOW EDGE
// 4409356971440722177 x 1095216660735 x 70463489 x 10^5 = (2^128 - 1) x 10^5
task scenario_overflow_edge();
  order_ref_t bound_order;
  order_ref_t negative_order;
  instrument_t instrument;
  account_t account;
  level_t level;
  begin_scenario("notional overflow edge");
  instrument = default_instrument();
  instrument.multiplier = 32'd70_463_489;
  instrument.exponent = -5'sd4;
  instrument.max_quantity = '1;
  instrument.collar_bp = 16'd10000;
  put_instrument(34, instrument);
  account = default_account(70);
  account.max_quantity = '1;
  put_account(70, account);
  level = default_level();
  level.max_quantity = '1;
  put_group(70, level);
  put_firm(70, level);
  model.feed_update(now - 2, 16'd34, -64'sd4409356971440722177, ptp_of(now - 2));
  bound_order = order_of(3'd0, 3'd0, 16'd34, 12'd70, 1'b1, 64'd1, -64'sd4409356971440722177,
                         40'd1095216660735);
  new_order(bound_order, REASON_ORDER_NOTIONAL);
  bound_order.client_id = 64'd2;
  bound_order.price = -64'sd4409356971440722178;
  new_order(bound_order, REASON_OVERFLOW);

  // Negative price, negative_order notional: 50 x 2 x 10^7
  feed(16'd35, -64'sd50);
  negative_order = order_of(3'd0, 3'd0, 16'd35, 12'd71, 1'b1, 64'd3, -64'sd50, 40'd2);
  new_order(negative_order, REASON_ACCEPTED);
  exposure(12'd71, 16'd35, 1'b1, 64'd0, 64'd2, 64'd0, 128'd1_000_000_000);
  end_scenario();
endtask

// LIMITS AT HEADROOM
task scenario_limit_edges();
  order_ref_t order;
  account_t   account;
  begin_scenario("limit edges");
  collar_instrument();
  account = default_account(72);

  // Order notional 2e9 against 19,999, 20,000 and 20,001 x 10^5
  account.max_notional = 96'd19_999;
  put_account(72, account);
  order = order_of(3'd0, 3'd0, 16'd30, 12'd72, 1'b0, 64'd1, 64'd20, 40'd10);
  new_order(order, REASON_ORDER_NOTIONAL);
  account.max_notional = 96'd20_000;
  put_account(72, account);
  new_order(order, REASON_ACCEPTED);
  account.max_notional = 96'd20_001;
  put_account(72, account);
  order.client_id = 64'd2;
  new_order(order, REASON_ACCEPTED);

  // Long: 20 open plus 10 against 29, 30, then 40 against 41
  account.long_limit = 64'd29;
  put_account(72, account);
  order.client_id = 64'd3;
  new_order(order, REASON_POSITION);
  account.long_limit = 64'd30;
  put_account(72, account);
  new_order(order, REASON_ACCEPTED);
  account.long_limit = 64'd41;
  put_account(72, account);
  order.client_id = 64'd4;
  new_order(order, REASON_ACCEPTED);

  // Short, with net +10 after a full fill of the first order
  order.client_id = 64'd1;
  order.handle = handle_word(17'd0, 16'd0, 16'd0);
  report(order, TYPE_FILL, 40'd10, OUTCOME_APPLIED);
  account.short_limit = 64'd0;
  put_account(72, account);
  order = order_of(3'd0, 3'd0, 16'd30, 12'd72, 1'b1, 64'd5, 64'd20, 40'd10);
  new_order(order, REASON_ACCEPTED);
  order.client_id = 64'd6;
  account.short_limit = 64'd9;
  put_account(72, account);
  new_order(order, REASON_POSITION);
  account.short_limit = 64'd10;
  put_account(72, account);
  new_order(order, REASON_ACCEPTED);
  exposure(12'd72, 16'd30, 1'b1, 64'd30, 64'd20, 64'd10, 128'd10_000_000_000);

  // Open 1e10 plus 2e9 against 119,999, 120,000, then 1.4e10 against 140,001
  account.long_limit = 64'd1_000_000_000_000;
  account.open_limit = 96'd119_999;
  put_account(72, account);
  order = order_of(3'd0, 3'd0, 16'd30, 12'd72, 1'b0, 64'd7, 64'd20, 40'd10);
  new_order(order, REASON_ACCOUNT_OPEN);
  account.open_limit = 96'd120_000;
  put_account(72, account);
  new_order(order, REASON_ACCEPTED);
  account.open_limit = 96'd140_001;
  put_account(72, account);
  order.client_id = 64'd8;
  new_order(order, REASON_ACCEPTED);
  exposure(12'd72, 16'd30, 1'b1, 64'd50, 64'd20, 64'd10, 128'd14_000_000_000);
  end_scenario();
endtask

// RATE BUCKETS AT THE BURST EDGE
task scenario_rate_edges();
  order_ref_t order;
  account_t account;
  longint start;
  begin_scenario("rate edges");
  collar_instrument();

  // Account bucket I = 100, B = 3
  account = default_account(73);
  account.rate_interval = 32'd100;
  account.rate_burst = 16'd3;
  put_account(73, account);
  start = now;
  for (int number = 1; number <= 3; number++) begin
    order = order_of(3'd0, 3'd0, 16'd30, 12'd73, 1'b0, 64'(number), 64'd20, 40'd1);
    new_order(order, REASON_ACCEPTED);
  end
  order.client_id = 64'd4;
  new_order(order, REASON_RATE);
  now = start + 100;
  new_order(order, REASON_ACCEPTED);
  order.client_id = 64'd5;
  new_order(order, REASON_RATE);

  // Session bucket I = 50, B = 0 counts as 1, then B = 2
  model.session_interval_write(now - 2, 3'd6, 32'd50);
  start = now;
  order = order_of(3'd6, 3'd0, 16'd30, 12'd74, 1'b0, 64'd1, 64'd20, 40'd1);
  new_order(order, REASON_ACCEPTED);
  order.client_id = 64'd2;
  new_order(order, REASON_RATE);
  now = start + 50;
  new_order(order, REASON_ACCEPTED);
  order.client_id = 64'd3;
  new_order(order, REASON_RATE);
  model.session_burst_write(now - 2, 3'd6, 32'd2);
  new_order(order, REASON_ACCEPTED);
  order.client_id = 64'd4;
  new_order(order, REASON_RATE);
  cancel(order, REASON_UNKNOWN, 1'b0);
  order.client_id = 64'd3;
  cancel(order, REASON_ACCEPTED, 1'b1);
  end_scenario();
endtask

task expect_dropped(input bit dropped);
  expect_value("audit record dropped", 256'(last.audit_dropped), 256'(dropped));
endtask

// AUDIT RING TO FAIL-CLOSED
task scenario_audit_ring();
  order_ref_t order;
  order_ref_t blocked;
  begin_scenario("audit ring");
  model.ring_size_write(now - 2, 32'd7);
  feed(16'd10, 64'd100);
  for (int number = 0; number < 127; number++) begin
    filler();
    expect_dropped(1'b0);
  end

  // The 128th claim empties the ring, the next record is dropped
  order = order_of(3'd0, 3'd0, 16'd10, 12'd5, 1'b0, 64'd1, 64'd100, 40'd1);
  new_order(order, REASON_ACCEPTED);
  expect_dropped(1'b0);
  filler();
  expect_dropped(1'b1);
  blocked = order_of(3'd0, 3'd0, 16'd10, 12'd5, 1'b0, 64'd2, 64'd100, 40'd1);
  new_order(blocked, REASON_FAIL_CLOSED);
  expect_dropped(1'b1);
  cancel(order, REASON_ACCEPTED, 1'b1);
  expect_dropped(1'b1);
  report(order, TYPE_CANCEL_REJECT, 40'd0, OUTCOME_APPLIED);
  expect_dropped(1'b1);

  // RING_CONSUMER at c: c + 1 still full, c + 2 has space
  model.ring_consumer_write(now - 1, 32'd64);
  filler();
  expect_dropped(1'b1);
  filler();
  expect_dropped(1'b0);
  new_order(blocked, REASON_FAIL_CLOSED);
  expect_dropped(1'b0);

  // FAIL_CLOSED clear at c
  model.fail_closed_clear(now - 1);
  new_order(blocked, REASON_FAIL_CLOSED);
  new_order(blocked, REASON_ACCEPTED);

  // Low water 59: 59 left after the next claim is not below it, 58 is
  model.ring_low_water_write(now - 2, 32'd59);
  blocked.client_id = 64'd3;
  new_order(blocked, REASON_ACCEPTED);
  blocked.client_id = 64'd4;
  new_order(blocked, REASON_ACCEPTED);
  blocked.client_id = 64'd5;
  new_order(blocked, REASON_FAIL_CLOSED);
  expect_value("dropped records", 256'(model.ring_dropped), 256'd5);
  end_scenario();
endtask

// OUTSIDE EVENTS AT c + k - 1 AND c + k
task scenario_event_edges();
  order_ref_t order;
  order_ref_t crowd;
  logic [63:0] client;
  begin_scenario("event sequence points");
  collar_instrument();
  client = 64'd1;
  order  = order_of(3'd0, 3'd6, 16'd30, 12'd75, 1'b0, client, 64'd20, 40'd1);

  // k = -19: the event at c reaches the transaction sequenced at c - 19
  model.kill_write(now + 20, 32'h0001_0000);
  new_order(order, REASON_ACCEPTED);
  order.client_id = ++client;
  new_order(order, REASON_KILL);
  kill(KILL_GLOBAL, 12'd0, 1'b0);

  model.strategy_link_change(now + 20, 8'hFE);
  new_order(order, REASON_ACCEPTED);
  order.client_id = ++client;
  new_order(order, REASON_KILL);
  strategy_links(8'hFF);

  model.venue_link_change(now + 20, 8'hBF);
  new_order(order, REASON_ACCEPTED);
  order.client_id = ++client;
  new_order(order, REASON_VENUE_DOWN);
  venue_links(8'hFF);

  model.control_write(now + 20, 32'd0);
  new_order(order, REASON_ACCEPTED);
  order.client_id = ++client;
  new_order(order, REASON_GATE_CLOSED);
  gate(1'b1);

  // Venue 6 holds 4 orders already, 24 more leave 4 credits
  for (int number = 1; number <= 24; number++) begin
    crowd = order_of(3'd1, 3'd6, 16'd30, 12'd76, 1'b0, 64'(number), 64'd20, 40'd1);
    new_order(crowd, REASON_ACCEPTED);
  end
  order.client_id = ++client;
  model.venue_departure(now + 20, 3'd6);
  new_order(order, REASON_VENUE_BUSY);
  new_order(order, REASON_ACCEPTED);

  // k = +2
  model.feed_update(now - 1, 16'd36, 64'd20, ptp_of(now - 1));
  order = order_of(3'd0, 3'd0, 16'd36, 12'd75, 1'b0, ++client, 64'd20, 40'd1);
  new_order(order, REASON_STALE);
  new_order(order, REASON_ACCEPTED);

  model.epoch_write(now - 1, 32'd3);
  order.client_id = ++client;
  new_order(order, REASON_ACCEPTED);
  epoch_expected  = 16'd3;
  order.client_id = ++client;
  new_order(order, REASON_ACCEPTED);

  // Interval 0 at c + 1 leaves TAT at c + 1, so c + 2 still conforms
  model.session_interval_write(now - 1, 3'd0, 32'd1000);
  order.client_id = ++client;
  new_order(order, REASON_ACCEPTED);
  order.client_id = ++client;
  new_order(order, REASON_ACCEPTED);
  order.client_id = ++client;
  new_order(order, REASON_RATE);

  model.commit_taken(now - 1);
  filler();
  bank_expected = 1'b1;
  filler();
  end_scenario();
endtask

// MASS-CANCEL STEPS
task scenario_mass_cancel();
  order_ref_t first;
  order_ref_t second;
  order_ref_t other;
  begin_scenario("mass cancel steps");
  feed(16'd10, 64'd100);
  first = order_of(3'd1, 3'd2, 16'd10, 12'd80, 1'b0, 64'd1, 64'd100, 40'd5);
  new_order(first, REASON_ACCEPTED);
  second = order_of(3'd1, 3'd3, 16'd10, 12'd81, 1'b1, 64'd2, 64'd100, 40'd5);
  new_order(second, REASON_ACCEPTED);
  other = order_of(3'd2, 3'd2, 16'd10, 12'd80, 1'b0, 64'd3, 64'd100, 40'd5);
  new_order(other, REASON_ACCEPTED);
  model.mass_cancel_answer(now + 19, 1'b1);
  model.mass_cancel_write(now + 19, 32'd1);
  mass_cancel_step(first, 17'd0, 16'd0, OUTCOME_APPLIED);
  expect_value("walk to do", 256'(model.walk_remaining()), 256'd1);
  mass_cancel_step(first, 17'd0, 16'd0, OUTCOME_STEP_IGNORED);
  cancel(first, REASON_CANCEL_PENDING, 1'b1);

  // A stale generation and another session's order are logged with 0x45,
  // and the model reports both as steps no request covers
  errors_expected = 1'b1;
  mass_cancel_step(second, 17'd1, 16'd1, OUTCOME_STEP_IGNORED);
  mass_cancel_step(other, 17'd2, 16'd0, OUTCOME_STEP_IGNORED);
  expect_value("steps no request covers", 256'(model.errors.size()), 256'd2);
  model.errors.delete();
  errors_expected = 1'b0;
  mass_cancel_step(second, 17'd1, 16'd0, OUTCOME_APPLIED);
  expect_value("walk to do", 256'(model.walk_remaining()), 256'd0);
  report(first, TYPE_CANCELED, 40'd0, OUTCOME_APPLIED);
  report(second, TYPE_CANCEL_REJECT, 40'd0, OUTCOME_APPLIED);
  expect_value("walk to do", 256'(model.walk_remaining()), 256'd1);
  mass_cancel_step(second, 17'd1, 16'd0, OUTCOME_APPLIED);
  mass_cancel_step(first, 17'd0, 16'd0, OUTCOME_STEP_IGNORED);
  end_scenario();
endtask
