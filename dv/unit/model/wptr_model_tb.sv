// Directed self-test of the reference model with hand-worked expectations.
module wptr_model_tb;

  import wptr_model_types_pkg::*;
  import wptr_model_pkg::*;

  // Helpers and scenarios are class methods. Verilator 5.052 lost task
  // arguments when the same tasks were inlined into one large initial block.
  class wptr_model_tb_case;

    localparam longint START_CYCLE = 100;
    localparam logic [63:0] PTP_BASE = 64'd5_000_000;
    localparam logic [95:0] LIMIT_NONE = {96{1'b1}};
    localparam logic [63:0] TAG_NEW = 64'h0000_7A90_0000_0001;
    localparam logic [63:0] TAG_CANCEL = 64'h0000_7A90_0000_0002;
    localparam logic [63:0] TAG_REPLACE = 64'h0000_7A90_0000_0003;
    localparam logic [63:0] EXECUTION_ID = 64'h0000_E0E0_0000_0001;
    localparam logic [63:0] SIGNED_MIN = 64'h8000_0000_0000_0000;
    localparam logic [63:0] SIGNED_MAX = 64'h7FFF_FFFF_FFFF_FFFF;

    typedef struct packed {
      logic [2:0]  port;
      logic [2:0]  venue;
      logic [15:0] instrument;
      logic [11:0] account;
      logic        side;
      logic [63:0] client_id;
      logic [63:0] price;
      logic [39:0] quantity;
      logic [63:0] handle;
    } order_ref_t;

    wptr_model model;
    longint now;
    logic [63:0] sequence_next;
    int unsigned slot_next;
    logic [15:0] epoch_expected;
    bit bank_expected;
    bit invariants_each_step;
    bit ptp_forced;
    bit errors_expected;
    bit report_early;  // send reports without waiting for the venue
    longint accepted_cycle[int unsigned];
    logic [63:0] ptp_value;
    int unsigned checks;
    int unsigned transactions;
    string scenario;
    result_t last;

    // CHECK PRIMITIVES
    task fail(input string text);
      $fatal(1, "[%s] seq %0d cycle %0d: %s", scenario, sequence_next - 1, now - 1, text);
    endtask

    task expect_value(input string what, input logic [255:0] seen, input logic [255:0] expected);
      checks++;
      if (seen !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
    endtask

    function logic [63:0] ptp_of(input longint cycle);
      return PTP_BASE + 64'(cycle) * 64'd3;
    endfunction

    // CONFIGURATION ENCODERS
    function words8_t encode_instrument(input instrument_t entry);
      words8_t words = '0;
      words[0] = {
        entry.multiplier,
        3'd0,
        entry.exponent,
        entry.venue_mask,
        6'd0,
        entry.trading_state,
        entry.tick_table
      };
      words[1] = {24'd0, entry.max_quantity};
      words[2] = entry.lot_inverse;
      words[3] = entry.lot_bound;
      words[4] = {entry.stale_threshold, entry.collar_bp, 10'd0, entry.lot_shift};
      words[5] = entry.collar_min_width;
      return words;
    endfunction

    function words8_t encode_tick_band(input tick_band_t entry);
      words8_t words = '0;
      words[0] = entry.floor;
      words[1] = entry.inverse;
      words[2] = entry.bound;
      words[3] = {58'd0, entry.shift};
      return words;
    endfunction

    function words16_t encode_account(input account_t entry);
      words16_t words = '0;
      words[0] = {
        31'd0, entry.cancel_on_disconnect, entry.session_mask, entry.firm, 6'd0, entry.group
      };
      words[1] = {24'd0, entry.max_quantity};
      words[2] = entry.max_notional[63:0];
      words[3] = {32'd0, entry.max_notional[95:64]};
      words[4] = entry.open_limit[63:0];
      words[5] = {32'd0, entry.open_limit[95:64]};
      words[6] = entry.long_limit;
      words[7] = entry.short_limit;
      words[8] = {16'd0, entry.rate_burst, entry.rate_interval};
      return words;
    endfunction

    function words8_t encode_level(input level_t entry);
      words8_t words = '0;
      words[0] = {24'd0, entry.max_quantity};
      words[1] = entry.max_notional[63:0];
      words[2] = {32'd0, entry.max_notional[95:64]};
      words[3] = entry.open_limit[63:0];
      words[4] = {32'd0, entry.open_limit[95:64]};
      return words;
    endfunction

    // DEFAULT TABLES
    // Tick size 1 and lot size 1, exponent -2 with multiplier 1, so M9 is 10^7.
    function instrument_t default_instrument();
      instrument_t entry = '0;
      entry.tick_table = 8'd0;
      entry.trading_state = STATE_OPEN;
      entry.venue_mask = 8'hFF;
      entry.exponent = -5'sd2;
      entry.multiplier = 32'd1;
      entry.max_quantity = 40'd1_000_000;
      entry.lot_inverse = 64'd1;
      entry.lot_bound = '1;
      entry.lot_shift = 6'd0;
      entry.collar_bp = 16'd1000;
      entry.stale_threshold = 32'd1_000_000;
      entry.collar_min_width = 64'd0;
      return entry;
    endfunction

    function tick_band_t tick_band(input logic [63:0] floor, input logic [5:0] shift,
                                   input logic [63:0] inverse, input logic [63:0] bound);
      tick_band_t entry;
      entry.floor   = floor;
      entry.shift   = shift;
      entry.inverse = inverse;
      entry.bound   = bound;
      return entry;
    endfunction

    function account_t default_account(input int unsigned index);
      account_t entry = '0;
      entry.group = 10'(index % GROUPS);
      entry.firm = 8'(index % FIRMS);
      entry.session_mask = 8'hFF;
      entry.cancel_on_disconnect = 1'b0;
      entry.max_quantity = 40'd1_000_000;
      entry.max_notional = LIMIT_NONE;
      entry.open_limit = LIMIT_NONE;
      entry.long_limit = 64'd1_000_000_000_000;
      entry.short_limit = 64'd1_000_000_000_000;
      entry.rate_interval = 32'd0;
      entry.rate_burst = 16'd0;
      return entry;
    endfunction

    function level_t default_level();
      level_t entry;
      entry.max_quantity = 40'd1_000_000;
      entry.max_notional = LIMIT_NONE;
      entry.open_limit   = LIMIT_NONE;
      return entry;
    endfunction

    // Table 1 has tick 5 from 0 and tick 10 from 1,000; every other table tick 1.
    task load_defaults(input bit bank);
      words8_t instrument_entry = encode_instrument(default_instrument());
      words8_t level_entry = encode_level(default_level());
      for (int index = 0; index < INSTRUMENTS; index++) begin
        void'(model.config_banks.load_instrument(bank, index, instrument_entry));
      end
      for (int table_index = 0; table_index < TICK_ENTRIES / 8; table_index++) begin
        for (int band = 0; band < 8; band++) begin
          tick_band_t entry = tick_band(SIGNED_MAX, 6'd0, 64'd1, '1);
          if (band == 0) entry.floor = SIGNED_MIN;
          if (table_index == 1 && band == 0) begin
            entry = tick_band(64'd0, 6'd0, 64'hCCCC_CCCC_CCCC_CCCD, 64'h3333_3333_3333_3333);
          end
          if (table_index == 1 && band == 1) begin
            entry = tick_band(64'd1000, 6'd1, 64'hCCCC_CCCC_CCCC_CCCD, 64'h3333_3333_3333_3333);
          end
          model.config_banks.load_tick_band(bank, 8 * table_index + band, encode_tick_band(entry));
        end
      end
      for (int index = 0; index < ACCOUNTS; index++) begin
        model.config_banks.load_account(bank, index, encode_account(default_account(index)));
      end
      for (int index = 0; index < GROUPS; index++) begin
        model.config_banks.load_group(bank, index, level_entry);
      end
      for (int index = 0; index < FIRMS; index++) begin
        model.config_banks.load_firm(bank, index, level_entry);
      end
    endtask

    task put_instrument(input int unsigned index, input instrument_t entry);
      if (!model.config_banks.load_instrument(bank_expected, index, encode_instrument(entry))) begin
        fail("instrument entry refused");
      end
    endtask

    task put_account(input int unsigned index, input account_t entry);
      model.config_banks.load_account(bank_expected, index, encode_account(entry));
    endtask

    task put_group(input int unsigned index, input level_t entry);
      model.config_banks.load_group(bank_expected, index, encode_level(entry));
    endtask

    task put_firm(input int unsigned index, input level_t entry);
      model.config_banks.load_firm(bank_expected, index, encode_level(entry));
    endtask

    // SCENARIO FRAME
    // Gate open, every link up and a ring far larger than any scenario.
    task begin_scenario(input string name);
      scenario = name;
      model.reset();
      load_defaults(1'b0);
      load_defaults(1'b1);
      now = START_CYCLE;
      sequence_next = '0;
      slot_next = 0;
      epoch_expected = '0;
      bank_expected = 1'b0;
      invariants_each_step = 1'b1;
      ptp_forced = 1'b0;
      errors_expected = 1'b0;
      report_early = 1'b0;
      accepted_cycle.delete();
      model.strategy_link_change(0, 8'hFF);
      model.venue_link_change(0, 8'hFF);
      model.control_write(0, 32'd1);
      model.ring_size_write(0, 32'd24);
    endtask

    task end_scenario();
      if (model.check_invariants() != 0) fail(model.errors.pop_front());
      $display("scenario %s done, %0d transactions", scenario, sequence_next);
    endtask

    // Events that reach the next transaction
    task feed(input logic [15:0] instrument, input logic [63:0] price);
      model.feed_update(now - 2, instrument, price, ptp_of(now - 2));
    endtask

    task kill(input logic [1:0] level, input logic [11:0] index, input bit set);
      model.kill_write(now + 19, {15'd0, set, 2'd0, level, index});
    endtask

    task strategy_links(input logic [7:0] links);
      model.strategy_link_change(now + 19, links);
    endtask

    task venue_links(input logic [7:0] links);
      model.venue_link_change(now + 19, links);
    endtask

    task gate(input bit open);
      model.control_write(now + 19, {31'd0, open});
    endtask

    task departure(input logic [2:0] venue);
      model.venue_departure(now + 19, venue);
    endtask

    // TRANSACTIONS
    task run(input logic [4:0] source, input ingress_record_t record, input logic [16:0] slot,
             input logic [15:0] generation, input logic [11:0] query_account,
             input logic [15:0] query_instrument);
      txn_t txn;
      txn.sequence_number = sequence_next;
      txn.cycle = 64'(now);
      txn.ptp = ptp_forced ? ptp_value : ptp_of(now);
      txn.source = source;
      txn.record = record;
      txn.slot = slot;
      txn.generation = generation;
      txn.query_account = query_account;
      txn.query_instrument = query_instrument;
      ptp_forced = 1'b0;
      model.step(txn, last);
      sequence_next++;
      now++;
      transactions++;
      if (!errors_expected && model.errors.size() != 0) fail(model.errors.pop_front());
      if (invariants_each_step && model.check_invariants() != 0) fail(model.errors.pop_front());
      expect_value("audit sequence", 256'(last.audit.sequence_number), 256'(txn.sequence_number));
      expect_value("audit cycle", 256'(last.audit.cycle), 256'(txn.cycle));
      expect_value("audit ptp", 256'(last.audit.ptp), 256'(txn.ptp));
      expect_value("audit source", 256'(last.audit.info.source), 256'(source));
      expect_value("audit bank", 256'(last.audit.info.bank), 256'(bank_expected));
      expect_value("audit zero bits", 256'(last.audit.info.zero), 256'd0);
    endtask

    task expect_audit(input logic [7:0] kind, input logic [7:0] outcome, input logic [16:0] slot,
                      input logic [15:0] generation);
      expect_value("outcome", 256'(last.outcome), 256'(outcome));
      expect_value("audit type", 256'(last.audit.info.kind), 256'(kind));
      expect_value("audit outcome", 256'(last.audit.info.outcome), 256'(outcome));
      expect_value("audit slot", 256'(last.audit.info.slot), 256'(slot));
      expect_value("audit generation", 256'(last.audit.info.generation), 256'(generation));
    endtask

    task expect_venue(input logic [2:0] venue, input record_t beats);
      checks++;
      if (!last.venue_valid) fail("no venue record");
      if (last.response_valid) fail("response record on an accepted record");
      expect_value("venue", 256'(last.venue), 256'(venue));
      if (last.venue_beats !== beats) begin
        fail($sformatf(
             "venue record\n  seen %s\n  want %s",
             record_string(
                 last.venue_beats
             ),
             record_string(
                 beats
             )
             ));
      end
    endtask

    task expect_response(input logic [2:0] port, input record_t beats);
      checks++;
      if (!last.response_valid) fail("no response record");
      if (last.venue_valid) fail("venue record on a rejected record");
      expect_value("response port", 256'(last.port), 256'(port));
      if (last.response_beats !== beats) begin
        fail($sformatf(
             "response record\n  seen %s\n  want %s",
             record_string(
                 last.response_beats
             ),
             record_string(
                 beats
             )
             ));
      end
    endtask

    task expect_silent();
      checks++;
      if (last.venue_valid || last.response_valid) fail("output record where none is due");
    endtask

    function record_t response_beats(input ingress_record_t record, input logic [7:0] reason,
                                     input logic [63:0] sequence_number, input logic [63:0] ptp);
      record_t beats = '0;
      beats[0] = {40'd0, record.beats[0][7:0], reason, 8'h81};
      beats[1] = (record.count > 1) ? record.beats[1] : 64'd0;
      beats[2] = sequence_number;
      beats[3] = ptp;
      beats[4] = (record.count > 4) ? record.beats[4] : 64'd0;
      return beats;
    endfunction

    function order_ref_t order_of(input logic [2:0] port, input logic [2:0] venue,
                                  input logic [15:0] instrument, input logic [11:0] account,
                                  input logic side, input logic [63:0] client_id,
                                  input logic [63:0] price, input logic [39:0] quantity);
      order_ref_t order;
      order.port = port;
      order.venue = venue;
      order.instrument = instrument;
      order.account = account;
      order.side = side;
      order.client_id = client_id;
      order.price = price;
      order.quantity = quantity;
      order.handle = '0;
      return order;
    endfunction

    task new_order(inout order_ref_t order, input logic [7:0] reason);
      order_ref_t placed;
      placed = order;
      new_order_in(placed, reason, 17'(slot_next), 16'd0);
      order = placed;
      if (reason == REASON_ACCEPTED) slot_next++;
    endtask

    // New order that the gate places in the given slot
    task new_order_in(inout order_ref_t order, input logic [7:0] reason, input logic [16:0] slot,
                      input logic [15:0] generation);
      logic [63:0] sequence_number;
      logic [63:0] ptp;
      ingress_record_t record;
      record_t beats;
      sequence_number = sequence_next;
      ptp = ptp_forced ? ptp_value : ptp_of(now);
      record = strategy_record(
          TYPE_NEW,
          order.side,
          order.venue,
          order.instrument,
          order.account,
          order.client_id,
          order.price,
          order.quantity,
          TAG_NEW
      );
      beats = '0;
      run(5'(order.port), record, slot, generation, '0, '0);
      if (reason == REASON_ACCEPTED) begin
        accepted_cycle[int'(slot)] = now - 1;
        order.handle = handle_word(slot, generation, epoch_expected);
        beats[0] = header_word(TYPE_VENUE_NEW, order.side, order.port, order.venue,
                               order.instrument, order.account);
        beats[1] = order.handle;
        beats[2] = order.price;
        beats[3] = 64'(order.quantity);
        beats[4] = order.client_id;
        beats[5] = sequence_number;
        beats[6] = TAG_NEW;
        expect_audit(TYPE_NEW, REASON_ACCEPTED, slot, generation);
        expect_venue(order.venue, beats);
      end else begin
        expect_audit(TYPE_NEW, reason, '0, '0);
        expect_response(order.port, response_beats(record, reason, sequence_number, ptp));
      end
    endtask

    task cancel(input order_ref_t order, input logic [7:0] reason, input bit key_found);
      logic [63:0] sequence_number;
      ingress_record_t record;
      handle_t handle;
      record_t beats;
      logic [63:0] ptp;
      sequence_number = sequence_next;
      record = strategy_record(
          TYPE_CANCEL,
          order.side,
          order.venue,
          order.instrument,
          order.account,
          order.client_id,
          '0,
          '0,
          TAG_CANCEL
      );
      handle = key_found ? order.handle : '0;
      beats = '0;
      ptp = ptp_of(now);
      run(5'(order.port), record, '0, '0, '0, '0);
      expect_audit(TYPE_CANCEL, reason, handle.slot, handle.generation);
      if (reason == REASON_ACCEPTED) begin
        beats[0] = header_word(TYPE_VENUE_CANCEL, order.side, order.port, order.venue,
                               order.instrument, order.account);
        beats[1] = order.handle;
        beats[4] = order.client_id;
        beats[5] = sequence_number;
        beats[6] = TAG_CANCEL;
        expect_venue(order.venue, beats);
      end else begin
        expect_response(order.port, response_beats(record, reason, sequence_number, ptp));
      end
    endtask

    task replace(input order_ref_t order, input logic [63:0] new_price,
                 input logic [39:0] new_total, input logic [7:0] reason, input bit key_found);
      logic [63:0] sequence_number;
      ingress_record_t record;
      handle_t handle;
      record_t beats;
      logic [63:0] ptp;
      sequence_number = sequence_next;
      record = strategy_record(
          TYPE_REPLACE,
          order.side,
          order.venue,
          order.instrument,
          order.account,
          order.client_id,
          new_price,
          new_total,
          TAG_REPLACE
      );
      handle = key_found ? order.handle : '0;
      beats = '0;
      ptp = ptp_of(now);
      run(5'(order.port), record, '0, '0, '0, '0);
      expect_audit(TYPE_REPLACE, reason, handle.slot, handle.generation);
      if (reason == REASON_ACCEPTED) begin
        beats[0] = header_word(TYPE_VENUE_REPLACE, order.side, order.port, order.venue,
                               order.instrument, order.account);
        beats[1] = order.handle;
        beats[2] = new_price;
        beats[3] = 64'(new_total);
        beats[4] = order.client_id;
        beats[5] = sequence_number;
        beats[6] = TAG_REPLACE;
        expect_venue(order.venue, beats);
      end else begin
        expect_response(order.port, response_beats(record, reason, sequence_number, ptp));
      end
    endtask

    task strategy_raw(input logic [2:0] port, input ingress_record_t record,
                      input logic [7:0] reason);
      logic [63:0] sequence_number;
      logic [63:0] ptp;
      sequence_number = sequence_next;
      ptp = ptp_of(now);
      run(5'(port), record, '0, '0, '0, '0);
      expect_audit(record.beats[0][7:0], reason, '0, '0);
      expect_response(port, response_beats(record, reason, sequence_number, ptp));
    endtask

    task report(input order_ref_t order, input logic [7:0] kind, input logic [39:0] fill,
                input logic [7:0] outcome);
      ingress_record_t record;
      record = report_record(kind, order.instrument, order.account, order.handle, order.price, fill,
                             EXECUTION_ID);
      report_raw(order.venue, record, outcome);
    endtask

    task report_raw(input logic [2:0] venue, input ingress_record_t record,
                    input logic [7:0] outcome);
      handle_t handle;
      handle = record.beats[1];
      // A venue answers 24 or more cycles after the new order
      if (!report_early && accepted_cycle.exists(
              int'(handle.slot)
          ) && now < accepted_cycle[int'(handle.slot)] + 24) begin
        now = accepted_cycle[int'(handle.slot)] + 24;
      end
      run(SOURCE_REPORT_BASE + 5'(venue), record, '0, '0, '0, '0);
      expect_audit(record.beats[0][7:0], outcome, handle.slot, handle.generation);
      expect_silent();
    endtask

    task query(input logic [11:0] account, input logic [15:0] instrument, input bit found,
               input logic [63:0] open_buy, input logic [63:0] open_sell, input logic [63:0] net,
               input logic [127:0] account_open, input logic [127:0] group_open,
               input logic [127:0] firm_open);
      ingress_record_t record;
      record.beats = '0;
      record.count = 0;
      record.tlast_on_last = 1'b0;
      run(SOURCE_QUERY, record, '0, '0, account, instrument);
      expect_audit(TYPE_QUERY, OUTCOME_APPLIED, '0, '0);
      expect_silent();
      checks++;
      if (!last.query_valid) fail("no query result");
      expect_value("query found", 256'(last.query.found), 256'(found));
      expect_value("query open buy", 256'(last.query.open_buy), 256'(open_buy));
      expect_value("query open sell", 256'(last.query.open_sell), 256'(open_sell));
      expect_value("query net", 256'(last.query.net), 256'(net));
      expect_value("query account open", 256'(last.query.account_open), 256'(account_open));
      expect_value("query group open", 256'(last.query.group_open), 256'(group_open));
      expect_value("query firm open", 256'(last.query.firm_open), 256'(firm_open));
    endtask

    // Query whose account is alone in its group and firm
    task exposure(input logic [11:0] account, input logic [15:0] instrument, input bit found,
                  input logic [63:0] open_buy, input logic [63:0] open_sell, input logic [63:0] net,
                  input logic [127:0] open);
      query(account, instrument, found, open_buy, open_sell, net, open, open, open);
    endtask

    task filler();
      query(12'd0, 16'd0, 1'b0, '0, '0, '0, '0, '0, '0);
    endtask

    task mass_cancel_step(input order_ref_t order, input logic [16:0] slot,
                          input logic [15:0] generation, input logic [7:0] outcome);
      logic [63:0] sequence_number;
      ingress_record_t record;
      record_t beats;
      sequence_number = sequence_next;
      beats = '0;
      record.beats = '0;
      record.count = 0;
      record.tlast_on_last = 1'b0;
      run(SOURCE_MASS_CANCEL, record, slot, generation, '0, '0);
      expect_audit(TYPE_MASS_CANCEL, outcome, slot, generation);
      if (outcome == OUTCOME_APPLIED) begin
        beats[0] = header_word(TYPE_VENUE_CANCEL, order.side, order.port, order.venue,
                               order.instrument, order.account);
        beats[1] = order.handle;
        beats[4] = order.client_id;
        beats[5] = sequence_number;
        expect_venue(order.venue, beats);
      end else begin
        expect_silent();
      end
    endtask

    `include "wptr_model_tb_cases.svh"

    task run_all();
      model = new();
      checks = 0;
      transactions = 0;
      scenario_lifecycle();
      scenario_new_order_priority();
      scenario_cancel_replace_reasons();
      scenario_malformed();
      scenario_replace_increase();
      scenario_replace_settlement();
      scenario_replace_fill_reject();
      scenario_replace_ack_empty();
      scenario_cancel_reject();
      scenario_overfill();
      scenario_report_discards();
      scenario_commit_group_move();
      scenario_position_full();
      scenario_index_full();
      scenario_staleness_edge();
      scenario_overflow_edge();
      scenario_limit_edges();
      scenario_rate_edges();
      scenario_audit_ring();
      scenario_event_edges();
      scenario_mass_cancel();
      scenario_table_full();
      $display("%0d transactions, %0d checks", transactions, checks);
    endtask

  endclass

  initial begin
    static wptr_model_tb_case test = new();
    test.run_all();
    $display("TEST PASSED");
    $finish;
  end

endmodule
