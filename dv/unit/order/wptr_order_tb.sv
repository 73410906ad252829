// Live-order table test against a serial model, directed cases then random traffic.
module wptr_order_tb;

  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
  import wptr_order_model_pkg::*;

  localparam int RING = 64;
  localparam int STAGE_VIEW = 7;
  localparam int STAGE_OP = 19;
  localparam int STAGE_APPLY = 20;
  localparam int STAGE_VOTE = 21;
  localparam int STAGE_COMMIT = 22;
  localparam int SESSION_SPACING = 3;
  localparam int SETTLE_CYCLES = 30;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_active;
  logic [11:0] init_address;
  txn_t txn_s1;
  epoch_t epoch_value;
  logic epoch_write;
  instrument_attr_t instrument_attr_s7;
  account_attr_t account_attr_s7;
  order_view_t view_s7;
  position_op_t op_s19;
  position_apply_t apply_s20;
  extra_notional_t extra_notional_s21;
  extra_notional_t extra_notional_s22;
  vote_t vote_s21;
  logic accept_s22;
  handle_t handle_s22;
  logic [SLOT_W:0] dut_live_count;
  links_op_t links_op_s22;

  always #5 clk = !clk;

  wptr_order u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_address(init_address),
      .sequencer_order_txn_s1(txn_s1),
      .csr_order_epoch(epoch_value),
      .csr_order_epoch_write(epoch_write),
      .instrument_decision_attr_s7(instrument_attr_s7),
      .account_decision_attr_s7(account_attr_s7),
      .order_decision_view_s7(view_s7),
      .order_position_op_s19(op_s19),
      .order_position_apply_s20(apply_s20),
      .position_order_extra_notional_s21(extra_notional_s21),
      .position_order_extra_notional_s22(extra_notional_s22),
      .order_decision_vote_s21(vote_s21),
      .decision_order_accept_s22(accept_s22),
      .order_decision_handle_s22(handle_s22),
      .order_csr_live_count(dut_live_count),
      .order_links_op_s22(links_op_s22)
  );

  // TESTBENCH STATE
  int cycle;  // cycles since reset release; a transaction is issued in its stage 1
  int total_cycles;
  record_t ring[RING];
  bit issue_valid;
  record_t issue_record;
  int session_last[STRATEGY_PORTS];
  int attr_version;
  epoch_t epoch_current;
  epoch_t epoch_previous;
  int epoch_cycle;
  bit epoch_pending;
  epoch_t epoch_pending_value;
  client_id_t next_client[STRATEGY_PORTS];
  int checks;
  int transactions;
  int errors_seen;

  // Results by stage-1 cycle, for the directed cases
  typedef struct {
    bit           done;
    bit           accept;
    reason_mask_t reasons;
    logic [7:0]   outcome;
    int           base;
    bit           young_base;
    handle_t      handle;
  } result_t;

  result_t results[int];
  int reason_count[REASONS+1];
  int outcome_count[256];
  int index_full_rejects;
  int table_full_rejects;
  int young_bases;

  // Distance from a transaction to the last report and the last accepted
  // cancel or replace on the same order
  int last_report[ORDER_SLOTS];
  int last_setter[ORDER_SLOTS];
  int report_distance[1:31];
  int split_votes;
  int split_deltas;
  int setter_distance[1:31];

  // ATTRIBUTE TABLES
  function automatic group_t group_of(input account_t account);
    return group_t'((account * 7 + attr_version * 13) % GROUPS);
  endfunction

  function automatic firm_t firm_of(input account_t account);
    return firm_t'((account * 3 + attr_version) % FIRMS);
  endfunction

  function automatic m9_t m9_of(input instrument_t instrument);
    return m9_t'(instrument) * 62'd1000 + m9_t'(attr_version) + 62'd1;
  endfunction

  function automatic extra_notional_t random_extra();
    return extra_notional_t'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  function automatic record_t blank_record();
    record_t record;
    record.valid = 1'b0;
    record.cycle = 0;
    record.kind = KIND_IDLE;
    record.txn = '0;
    record.extra_notional = '0;
    record.other_pass = 1'b1;
    record.epoch = '0;
    record.group = '0;
    record.firm = '0;
    record.m9 = '0;
    record.view_seen = '0;
    record.op_seen = '0;
    record.apply_seen = '0;
    record.vote_seen = '0;
    record.handle_seen = '0;
    record.accept = 1'b0;
    record.reasons = '0;
    record.outcome = '0;
    return record;
  endfunction

  // TRANSACTION BUILDERS
  function automatic txn_t strategy_txn(
      input logic [7:0] record_type, input session_t session, input client_id_t client,
      input account_t account, input instrument_t instrument, input side_e side,
      input venue_t venue, input price_t price, input quantity_t quantity);
    txn_t txn;
    txn = '0;
    txn.valid = 1'b1;
    txn.source = source_t'(session);
    txn.record_type = record_type;
    txn.session = session;
    txn.side = side;
    txn.venue = venue;
    txn.instrument = instrument;
    txn.account = account;
    txn.client_order_id = client;
    txn.price = price;
    txn.quantity = quantity;
    txn.tag = {$urandom, $urandom};
    txn.index_bucket0 = key_bucket(session, client, 0);
    txn.index_bucket1 = key_bucket(session, client, 1);
    txn.position_bucket0 = position_bucket_t'($urandom);
    txn.position_bucket1 = position_bucket_t'($urandom);
    return txn;
  endfunction

  function automatic txn_t report_txn(input logic [7:0] record_type, input venue_t venue,
                                      input handle_t handle, input account_t account,
                                      input instrument_t instrument, input quantity_t quantity);
    txn_t txn;
    txn = '0;
    txn.valid = 1'b1;
    txn.source = SOURCE_REPORT_BASE + source_t'(venue);
    txn.record_type = record_type;
    txn.report_venue = venue;
    txn.instrument = instrument;
    txn.account = account;
    txn.handle = handle;
    txn.quantity = quantity;
    txn.price = price_t'({$urandom, $urandom});
    return txn;
  endfunction

  function automatic txn_t step_txn(input session_t session, input handle_t handle);
    txn_t txn;
    txn = '0;
    txn.valid = 1'b1;
    txn.source = SOURCE_MASS_CANCEL;
    txn.record_type = TYPE_MASS_CANCEL;
    txn.session = session;
    txn.handle = handle;
    return txn;
  endfunction

  function automatic txn_t query_txn();
    txn_t txn;
    txn = '0;
    txn.valid = 1'b1;
    txn.source = SOURCE_HOST_QUERY;
    txn.record_type = TYPE_EXPOSURE_QUERY;
    txn.account = account_t'($urandom);
    txn.instrument = instrument_t'($urandom);
    return txn;
  endfunction

  // Random content with valid low, which the unit must ignore
  function automatic txn_t idle_txn();
    logic [$bits(txn_t)-1:0] bits;
    for (int offset = 0; offset < $bits(txn_t); offset += 32) begin
      bits = (bits << 32) | $bits(txn_t)'($urandom);
    end
    bits[$bits(txn_t)-1] = 1'b0;
    return txn_t'(bits);
  endfunction

  function automatic kind_e kind_of(input txn_t txn);
    if (!txn.valid) return KIND_IDLE;
    if (txn.source < SOURCE_REPORT_BASE) begin
      if (txn.malformed) return KIND_OTHER;
      case (txn.record_type)
        TYPE_NEW_ORDER: return KIND_NEW;
        TYPE_CANCEL: return KIND_CANCEL;
        TYPE_REPLACE: return KIND_REPLACE;
        default: return KIND_OTHER;
      endcase
    end
    if (txn.source < SOURCE_MASS_CANCEL) return KIND_REPORT;
    if (txn.source == SOURCE_MASS_CANCEL) return KIND_STEP;
    if (txn.source == SOURCE_HOST_QUERY) return KIND_QUERY;
    return KIND_IDLE;
  endfunction

  function automatic handle_t handle_of(input int slot);
    handle_t handle;
    handle = '0;
    handle.epoch = orders[slot].epoch;
    handle.generation = orders[slot].generation;
    handle.slot = slot_t'(slot);
    return handle;
  endfunction

  // CHECKS
  task automatic fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    $fatal(1, "order unit mismatch");
  endtask

  task automatic compare(input record_t record, input expected_t expected, input bit accept);
    string name;
    name = $sformatf(
        "%s at stage-1 cycle %0d (type %02h)",
        record.kind.name(),
        record.cycle,
        record.txn.record_type
    );
    if (record.view_seen !== expected.view) begin
      $display("view seen     %p", record.view_seen);
      $display("view expected %p", expected.view);
      fail({name, ": view"});
    end
    if (record.op_seen !== expected.op) begin
      $display("op seen     %p", record.op_seen);
      $display("op expected %p", expected.op);
      fail({name, ": exposure operation"});
    end
    if (record.apply_seen !== expected.apply) begin
      $display("apply seen     %p", record.apply_seen);
      $display("apply expected %p", expected.apply);
      fail({name, ": report deltas"});
    end
    if (record.vote_seen !== expected.vote) begin
      $display("vote seen     commits %b rejected %b", record.vote_seen.if_ahead_commits,
               record.vote_seen.if_ahead_rejected);
      $display("vote expected commits %b rejected %b", expected.vote.if_ahead_commits,
               expected.vote.if_ahead_rejected);
      fail({name, ": vote"});
    end
    if (record.kind != KIND_NEW && record.handle_seen !== expected.handle) begin
      $display("handle seen %p expected %p", record.handle_seen, expected.handle);
      fail({name, ": handle"});
    end
    checks += 5;
  endtask

  // ONE CYCLE
  // All per-cycle work is in this one process, and scenarios wait on
  // cycle_done, so that the model code is elaborated once.
  event cycle_done;
  bit   running;

  initial begin : p_cycle
    record_t record;
    record_t at_view;
    expected_t expected;
    reason_mask_t reasons;
    bit accept;
    int index;
    string error;
    result_t result;
    links_op_t links_expected;

    forever begin
      @(posedge clk);
      #1;
      if (running) begin
        // stage 1
        record = blank_record();
        if (issue_valid) begin
          record = issue_record;
          record.valid = 1'b1;
          record.cycle = cycle;
          record.kind = kind_of(record.txn);
          record.epoch = cycle - 3 >= epoch_cycle ? epoch_current : epoch_previous;
          transactions++;
        end
        ring[int'(cycle%RING)] = record;
        txn_s1 = issue_valid ? record.txn : idle_txn();
        issue_valid = 1'b0;

        epoch_write = epoch_pending;
        epoch_value = epoch_pending ? epoch_pending_value : epoch_t'($urandom);
        if (epoch_pending) begin
          epoch_previous = epoch_current;
          epoch_current = epoch_pending_value;
          epoch_cycle = cycle;
          epoch_pending = 1'b0;
        end

        // stage 7 attributes
        index = int'((cycle - (STAGE_VIEW - 1)) % RING);
        at_view = ring[index];
        instrument_attr_s7 = '0;
        account_attr_s7 = '0;
        instrument_attr_s7.m9 = m9_t'({$urandom, $urandom});
        account_attr_s7.group = group_t'($urandom);
        account_attr_s7.firm = firm_t'($urandom);
        if (at_view.valid && cycle >= STAGE_VIEW - 1) begin
          ring[index].group = group_of(at_view.txn.account);
          ring[index].firm = firm_of(at_view.txn.account);
          ring[index].m9 = m9_of(at_view.txn.instrument);
          instrument_attr_s7.m9 = ring[index].m9;
          account_attr_s7.group = ring[index].group;
          account_attr_s7.firm = ring[index].firm;
        end

        // stages 21 and 22 extra notional
        index = int'((cycle - (STAGE_VOTE - 1)) % RING);
        extra_notional_s21 = cycle >= STAGE_VOTE - 1 && ring[index].valid ?
              ring[index].extra_notional : random_extra();
        index = int'((cycle - (STAGE_COMMIT - 1)) % RING);
        extra_notional_s22 = cycle >= STAGE_COMMIT - 1 && ring[index].valid ?
              ring[index].extra_notional : random_extra();

        // stage 22 decision
        record = cycle >= STAGE_COMMIT - 1 ? ring[index] : blank_record();
        accept = 1'($urandom);
        if (record.valid) begin
          expected = evaluate(record);
          reasons  = actual_reasons(record, expected.vote);
          case (record.kind)
            KIND_NEW, KIND_CANCEL, KIND_REPLACE, KIND_STEP:
            accept = reasons == '0 && record.other_pass;
            KIND_REPORT: accept = expected.report.applied;
            KIND_QUERY: accept = 1'b1;
            default: accept = 1'b0;
          endcase
        end
        accept_s22 = accept;

        #1;
        if (cycle >= STAGE_VIEW - 1) begin
          ring[int'((cycle-(STAGE_VIEW-1))%RING)].view_seen = view_s7;
        end
        if (cycle >= STAGE_OP - 1) ring[int'((cycle-(STAGE_OP-1))%RING)].op_seen = op_s19;
        if (cycle >= STAGE_APPLY - 1)
          ring[int'((cycle-(STAGE_APPLY-1))%RING)].apply_seen = apply_s20;
        if (cycle >= STAGE_VOTE - 1) ring[int'((cycle-(STAGE_VOTE-1))%RING)].vote_seen = vote_s21;

        if (dut_live_count !== (SLOT_W + 1)'(wptr_order_model_pkg::live_count)) begin
          fail($sformatf(
               "live count %0d, model %0d", dut_live_count, wptr_order_model_pkg::live_count));
        end

        links_expected = '0;
        if (record.valid && record.kind == KIND_NEW && accept) begin
          links_expected.valid = 1'b1;
          links_expected.kind = LINKS_INSERT;
          links_expected.session = record.txn.session;
          links_expected.slot = handle_s22.slot;
          links_expected.generation = handle_s22.generation;
          links_expected.venue = record.txn.venue;
          links_expected.account = record.txn.account;
        end else if (record.valid && record.kind == KIND_REPORT && expected.report.ends) begin
          links_expected.valid = 1'b1;
          links_expected.kind = LINKS_REMOVE;
          links_expected.session = orders[int'(record.txn.handle.slot)].session;
          links_expected.slot = record.txn.handle.slot;
          links_expected.generation = orders[int'(record.txn.handle.slot)].generation + 1'b1;
        end
        if (links_op_s22 !== links_expected) begin
          $display("list operation seen %p expected %p", links_op_s22, links_expected);
          fail("session list operation");
        end

        if (record.valid) begin
          record = ring[index];
          record.handle_seen = handle_s22;
          compare(record, expected, accept);
          error = commit(record, expected, accept, handle_s22);
          if (error != "") fail(error);
          result.done = 1'b1;
          result.accept = accept;
          result.reasons = reasons;
          result.outcome = expected.report.outcome;
          result.base = expected.base;
          result.young_base = expected.young_base;
          result.handle = record.kind == KIND_NEW ? handle_s22 : expected.handle;
          results[record.cycle] = result;
          for (int reason = 1; reason <= REASONS; reason++) begin
            if (record.kind != KIND_REPORT && reasons[reason]) reason_count[reason]++;
          end
          if (record.kind == KIND_NEW && !accept && reasons[REASON_ORDER_INDEX_FULL]) begin
            index_full_rejects++;
          end
          if (record.kind == KIND_NEW && reasons[REASON_ORDER_TABLE_FULL]) table_full_rejects++;
          if (record.kind == KIND_REPORT) outcome_count[expected.report.outcome]++;
          if (expected.young_base && record.kind != KIND_NEW) young_bases++;
          if (expected.vote.if_ahead_commits != expected.vote.if_ahead_rejected) split_votes++;
          if (expected.apply.quantity_change_if_ahead_commits
                != expected.apply.quantity_change_if_ahead_rejected
                || expected.apply.extra_release_if_ahead_commits
                != expected.apply.extra_release_if_ahead_rejected) begin
            split_deltas++;
          end
          if (expected.base >= 0) begin
            if (record.cycle - last_report[expected.base] inside {[1 : 31]}) begin
              report_distance[record.cycle-last_report[expected.base]]++;
            end
            if (record.cycle - last_setter[expected.base] inside {[1 : 31]}) begin
              setter_distance[record.cycle-last_setter[expected.base]]++;
            end
            if (record.kind == KIND_REPORT && expected.report.applied) begin
              last_report[expected.base] = record.cycle;
            end
            if (record.kind inside {KIND_CANCEL, KIND_REPLACE, KIND_STEP} && accept) begin
              last_setter[expected.base] = record.cycle;
            end
          end
        end

        cycle++;
        total_cycles++;
        if (total_cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog");
      end
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic idle(input int cycles);
    for (int index = 0; index < cycles; index++) tick();
  endtask

  // Issues a transaction in the next cycle and returns its stage-1 cycle.
  task automatic issue(input txn_t txn, input bit other_pass, output int issued);
    kind_e kind;
    kind = kind_of(txn);
    if (txn.source < SOURCE_REPORT_BASE) begin
      if (cycle - session_last[txn.session] < SESSION_SPACING) begin
        $fatal(1, "testbench broke the session spacing");
      end
      session_last[txn.session] = cycle;
    end
    issue_valid = 1'b1;
    issue_record = blank_record();
    issue_record.txn = txn;
    issue_record.other_pass = other_pass;
    issue_record.extra_notional = random_extra();
    issued = cycle;
    tick();
  endtask

  task automatic issue_only(input txn_t txn, input bit other_pass);
    int issued;
    issue(txn, other_pass, issued);
  endtask

  // Waits until the transaction issued in cycle issued has been decided.
  task automatic wait_result(input int issued, output result_t result);
    while (!results.exists(issued)) tick();
    result = results[issued];
  endtask

  task automatic expect_true(input bit condition, input string text);
    checks++;
    if (!condition) fail({"directed: ", text});
  endtask

  // RESET AND INIT
  task automatic reset_and_init(input int hold_cycles);
    running = 1'b0;
    rst_n = 1'b0;
    init_active = 1'b1;
    init_address = '0;
    issue_valid = 1'b0;
    txn_s1 = '0;
    accept_s22 = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    reset_model();
    for (int index = 0; index < RING; index++) ring[index] = blank_record();
    for (int slot = 0; slot < ORDER_SLOTS; slot++) begin
      last_report[slot] = -1000;
      last_setter[slot] = -1000;
    end
    for (int session = 0; session < STRATEGY_PORTS; session++) session_last[session] = -100;
    results.delete();
    cycle = 0;
    epoch_current = '0;
    epoch_previous = '0;
    epoch_cycle = -100;
    epoch_pending = 1'b0;
    for (int address = 0; address < INIT_SWEEP_CYCLES; address++) begin
      init_active = 1'b1;
      init_address = 12'(address);
      txn_s1 = '0;
      epoch_write = 1'b0;
      accept_s22 = 1'($urandom);
      @(posedge clk);
      #1;
    end
    init_active = 1'b0;
    cycle = 0;
    running = 1'b1;
    tick();
  endtask

  // HELPERS FOR DIRECTED CASES
  task automatic new_order(input session_t session, input client_id_t client, input bit pass,
                           output int issued);
    txn_t txn;
    txn = strategy_txn(
        TYPE_NEW_ORDER,
        session,
        client,
        account_t'(session * 100 + 5),
        instrument_t'(session * 1000 + 7),
        side_e'(session[0]),
        venue_t'(session),
        price_t'(1000) + price_t'(session),
        quantity_t'(100)
    );
    issue(txn, pass, issued);
  endtask

  task automatic follow_up(input logic [7:0] record_type, input session_t session,
                           input client_id_t client, input quantity_t quantity, input bit pass,
                           output int issued);
    txn_t txn;
    txn = strategy_txn(
        record_type,
        session,
        client,
        account_t'(session * 100 + 5),
        instrument_t'(session * 1000 + 7),
        side_e'(session[0]),
        venue_t'(session),
        record_type == TYPE_NEW_ORDER ? price_t'(1000) : price_t'(990),
        quantity
    );
    issue(txn, pass, issued);
  endtask

  task automatic wait_cycles_after(input int issued, input int distance);
    while (cycle < issued + distance) tick();
  endtask

  function automatic int slot_of_key(input session_t session, input client_id_t client);
    logic [66:0] key;
    key = {session, client};
    return key_slot.exists(key) ? key_slot[key] : -1;
  endfunction

  task automatic report_on(input logic [7:0] record_type, input int slot, input quantity_t quantity,
                           output int issued);
    order_t  order;
    handle_t handle;
    txn_t    txn;
    order = orders[slot];
    handle = handle_of(slot);
    txn = report_txn(record_type, order.venue, handle, order.account, order.instrument, quantity);
    issue(txn, 1'b1, issued);
  endtask

  // A canceled report from the order's venue
  task automatic end_order(input int slot);
    order_t  order;
    handle_t handle;
    txn_t    txn;
    order = orders[slot];
    handle = handle_of(slot);
    txn = report_txn(TYPE_CANCELED, order.venue, handle, order.account, order.instrument, 0);
    issue_only(txn, 1'b1);
  endtask

  function automatic client_id_t fresh_client(input session_t session);
    next_client[session] = next_client[session] + 1;
    return next_client[session];
  endfunction

  // DIRECTED CASES
  // Cancel, replace and duplicate new order 3 and 8 cycles behind a new order
  // that is accepted or rejected.
  task automatic case_follow_up_young();
    logic [7:0] types[3];
    int distances[2];
    int first;
    int second;
    result_t first_result;
    result_t second_result;
    client_id_t client;
    session_t session;
    types[0] = TYPE_CANCEL;
    types[1] = TYPE_REPLACE;
    types[2] = TYPE_NEW_ORDER;
    distances[0] = 3;
    distances[1] = 8;
    $display("CASE follow-up behind a young new order");
    for (int type_index = 0; type_index < 3; type_index++) begin
      for (int distance_index = 0; distance_index < 2; distance_index++) begin
        for (int accepted = 0; accepted < 2; accepted++) begin
          session = session_t'((type_index * 4 + distance_index * 2 + accepted) % 8);
          idle(SESSION_SPACING);
          client = fresh_client(session);
          new_order(session, client, 1'(accepted), first);
          wait_cycles_after(first, distances[distance_index]);
          follow_up(types[type_index], session, client, quantity_t'(150), 1'b1, second);
          wait_result(second, second_result);
          first_result = results[first];
          expect_true(first_result.accept == 1'(accepted), "new order outcome as forced");
          if (types[type_index] == TYPE_NEW_ORDER) begin
            expect_true(second_result.accept == !first_result.accept,
                        "duplicate rejected only behind an accepted order");
            expect_true(second_result.reasons[REASON_DUPLICATE_ID] == first_result.accept,
                        "duplicate reason");
          end else begin
            expect_true(second_result.accept == first_result.accept,
                        "cancel or replace finds only an accepted young order");
            expect_true(second_result.reasons[REASON_UNKNOWN_ORDER] == !first_result.accept,
                        "unknown order behind a rejected new order");
            if (first_result.accept) begin
              expect_true(second_result.young_base, "young base");
              expect_true(second_result.handle == first_result.handle, "handle of the young base");
            end
          end
          idle(SETTLE_CYCLES);
        end
      end
    end
  endtask

  // A rejected duplicate between a live order and its cancel or replace.
  task automatic case_duplicate_between();
    int first;
    int duplicate;
    int second;
    result_t result;
    client_id_t client;
    session_t session;
    $display("CASE rejected duplicate between a live order and its cancel or replace");
    for (int type_index = 0; type_index < 2; type_index++) begin
      for (int old_order = 0; old_order < 2; old_order++) begin
        session = session_t'(type_index * 2 + old_order);
        client  = fresh_client(session);
        new_order(session, client, 1'b1, first);
        // An old base is found through the index, a recent one is young
        wait_cycles_after(first, old_order != 0 ? SETTLE_CYCLES : SESSION_SPACING);
        follow_up(TYPE_NEW_ORDER, session, client, quantity_t'(100), 1'b1, duplicate);
        wait_cycles_after(duplicate, SESSION_SPACING);
        follow_up(type_index == 0 ? TYPE_CANCEL : TYPE_REPLACE, session, client, quantity_t'(120),
                  1'b1, second);
        wait_result(second, result);
        expect_true(!results[duplicate].accept && results[duplicate].reasons[REASON_DUPLICATE_ID],
                    "duplicate rejected");
        expect_true(result.accept, "cancel or replace accepted on the live order");
        expect_true(result.handle == results[first].handle, "acts on the first order");
        idle(SETTLE_CYCLES);
      end
    end
  endtask

  // Creates an accepted order and waits until reports may name it.
  task automatic live_order(input session_t session, output int slot, output client_id_t client);
    int issued;
    result_t result;
    client = fresh_client(session);
    new_order(session, client, 1'b1, issued);
    wait_result(issued, result);
    if (!result.accept) fail("directed new order was not accepted");
    idle(REPORT_MIN_AGE + 2);
    slot = int'(result.handle.slot);
  endtask

  // Fill and replace of one order in adjacent cycles, in both orders.
  task automatic case_fill_and_replace_adjacent();
    int slot;
    client_id_t client;
    int fill;
    int replace;
    result_t result;
    $display("CASE fill and replace in adjacent cycles");
    for (int replace_first = 0; replace_first < 2; replace_first++) begin
      live_order(session_t'(replace_first + 4), slot, client);
      if (replace_first != 0) begin
        follow_up(TYPE_REPLACE, session_t'(replace_first + 4), client, quantity_t'(300), 1'b1,
                  replace);
        report_on(TYPE_FILL, slot, quantity_t'(30), fill);
      end else begin
        report_on(TYPE_FILL, slot, quantity_t'(30), fill);
        follow_up(TYPE_REPLACE, session_t'(replace_first + 4), client, quantity_t'(300), 1'b1,
                  replace);
      end
      wait_result(replace, result);
      wait_result(fill, result);
      expect_true(result.outcome == 8'h00, $sformatf("fill applied, outcome %02h", result.outcome));
      result = results[replace];
      expect_true(result.accept, "replace accepted");
      expect_true(orders[slot].filled == quantity_t'(30), "filled quantity");
      expect_true(orders[slot].replace_pending, "replace pending");
      idle(SETTLE_CYCLES);
    end
  endtask

  // Replace ack, then a second replace.
  task automatic case_ack_then_replace();
    int slot;
    client_id_t client;
    int issued;
    result_t result;
    $display("CASE replace ack then replace");
    live_order(session_t'(1), slot, client);
    follow_up(TYPE_REPLACE, session_t'(1), client, quantity_t'(250), 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.accept, "first replace accepted");
    idle(FLAG_MIN_AGE);
    report_on(TYPE_REPLACE_ACK, slot, '0, issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'h00, "ack applied");
    expect_true(orders[slot].total == quantity_t'(250) && orders[slot].price == price_t'(990),
                "ack switched price and total");
    follow_up(TYPE_REPLACE, session_t'(1), client, quantity_t'(400), 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.accept, "second replace accepted");
    idle(SETTLE_CYCLES);
  endtask

  // Replace accepted, a full fill ends the order, then the replace reject is stale.
  task automatic case_fill_then_replace_reject();
    int slot;
    client_id_t client;
    int issued;
    result_t result;
    $display("CASE replace accepted then full fill then replace reject");
    live_order(session_t'(2), slot, client);
    follow_up(TYPE_REPLACE, session_t'(2), client, quantity_t'(180), 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.accept, "replace accepted");
    idle(FLAG_MIN_AGE);
    report_on(TYPE_FILL, slot, quantity_t'(100), issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'h00 && !orders[slot].live, "full fill ends the order");
    report_on(TYPE_REPLACE_REJECT, slot, '0, issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'(OUTCOME_STALE_HANDLE), "replace reject after the end");
    idle(SETTLE_CYCLES);
  endtask

  // Replace ack after fills that leaves nothing remaining ends the order.
  task automatic case_ack_ends_order();
    int slot;
    client_id_t client;
    int issued;
    result_t result;
    $display("CASE replace ack that leaves nothing remaining");
    live_order(session_t'(3), slot, client);
    report_on(TYPE_FILL, slot, quantity_t'(40), issued);
    follow_up(TYPE_REPLACE, session_t'(3), client, quantity_t'(60), 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.accept, "replace accepted");
    idle(FLAG_MIN_AGE);
    report_on(TYPE_FILL, slot, quantity_t'(25), issued);
    report_on(TYPE_REPLACE_ACK, slot, '0, issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'h00 && !orders[slot].live, "ack ended the order");
    idle(SETTLE_CYCLES);
  endtask

  // Cancel reject, then a second cancel.
  task automatic case_cancel_reject_then_cancel();
    int slot;
    client_id_t client;
    int issued;
    result_t result;
    $display("CASE cancel reject then a second cancel");
    live_order(session_t'(6), slot, client);
    follow_up(TYPE_CANCEL, session_t'(6), client, '0, 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.accept, "first cancel accepted");
    follow_up(TYPE_CANCEL, session_t'(6), client, '0, 1'b1, issued);
    wait_result(issued, result);
    expect_true(!result.accept && result.reasons[REASON_CANCEL_PENDING], "cancel pending");
    idle(FLAG_MIN_AGE);
    report_on(TYPE_CANCEL_REJECT, slot, '0, issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'h00 && !orders[slot].cancel_pending, "cancel reject applied");
    follow_up(TYPE_CANCEL, session_t'(6), client, '0, 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.accept, "second cancel accepted");
    idle(SETTLE_CYCLES);
  endtask

  // Overfill, stale generation, old epoch, echo mismatch and a young handle.
  task automatic case_report_checks();
    int slot;
    client_id_t client;
    int issued;
    int created;
    result_t result;
    handle_t handle;
    order_t order;
    txn_t txn;
    $display("CASE overfill");
    live_order(session_t'(7), slot, client);
    report_on(TYPE_FILL, slot, quantity_t'(130), issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'(OUTCOME_OVERFILL) && !orders[slot].live, "overfill");

    $display("CASE stale generation");
    order = orders[slot];
    handle = handle_of(slot);
    handle.generation = handle.generation - 1'b1;
    txn = report_txn(TYPE_FILL, order.venue, handle, order.account, order.instrument, 5);
    issue(txn, 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'(OUTCOME_STALE_HANDLE), "stale generation");

    $display("CASE old epoch");
    live_order(session_t'(0), slot, client);
    epoch_pending = 1'b1;
    epoch_pending_value = epoch_current + 16'd5;
    idle(4);
    report_on(TYPE_FILL, slot, quantity_t'(1), issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'(OUTCOME_EPOCH_MISMATCH), "old epoch");

    $display("CASE echo mismatch");
    live_order(session_t'(5), slot, client);
    order = orders[slot];
    handle = handle_of(slot);
    txn = report_txn(TYPE_FILL, order.venue, handle, order.account + 1'b1, order.instrument, 1);
    issue(txn, 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'(OUTCOME_ECHO_MISMATCH), "echo account");
    txn = report_txn(TYPE_FILL, order.venue + 1'b1, handle, order.account, order.instrument, 1);
    issue(txn, 1'b1, issued);
    wait_result(issued, result);
    expect_true(result.outcome == 8'(OUTCOME_ECHO_MISMATCH), "echo venue");

    $display("CASE report naming an order sequenced fewer than 24 cycles earlier");
    // The handle is taken from the free-slot queue head before the unit
    // reports it, and checked against the unit's choice afterwards.
    for (int age = 14; age <= 26; age++) begin
      idle(SETTLE_CYCLES);
      client = fresh_client(session_t'(4));
      handle.epoch = epoch_current;
      handle.generation = u_dut.free_head_generation;
      handle.reserved = '0;
      handle.slot = u_dut.free_head_slot;
      order = orders[0];
      order.account = account_t'(4 * 100 + 5);
      order.instrument = instrument_t'(4 * 1000 + 7);
      order.venue = venue_t'(4);
      new_order(session_t'(4), client, 1'b1, created);
      wait_cycles_after(created, age);
      txn = report_txn(TYPE_NEW_ACK, order.venue, handle, order.account, order.instrument, 0);
      issue(txn, 1'b1, issued);
      wait_result(issued, result);
      expect_true(results[created].accept && results[created].handle == handle, "predicted handle");
      expect_true((result.outcome == 8'(OUTCOME_STALE_HANDLE)) == (age < REPORT_MIN_AGE), $sformatf(
                  "young handle at age %0d", age));
    end
    idle(SETTLE_CYCLES);
  endtask

  // A replace, then a report that ends the order one or two cycles behind it
  task automatic case_replace_then_end();
    int slot;
    client_id_t client;
    int replace;
    int ending;
    result_t result;
    $display("CASE canceled report and full fill right behind a replace");
    for (int variant = 0; variant < 8; variant++) begin
      live_order(session_t'(2), slot, client);
      follow_up(TYPE_REPLACE, session_t'(2), client, quantity_t'(variant[2] ? 60 : 300), variant[0],
                replace);
      if (variant[1]) tick();
      if (variant[2]) report_on(TYPE_FILL, slot, quantity_t'(100), ending);
      else report_on(TYPE_CANCELED, slot, '0, ending);
      wait_result(ending, result);
      expect_true(results[replace].accept == variant[0], "replace outcome as forced");
      expect_true(result.outcome == 8'h00 && !orders[slot].live, "order ended");
      idle(SETTLE_CYCLES);
    end
  endtask

  // Mass-cancel steps and strategy cancels of one order in adjacent cycles
  task automatic case_step_and_cancel();
    int slot;
    client_id_t client;
    int first;
    int second;
    result_t result;
    $display("CASE mass-cancel step and cancel in adjacent cycles");
    for (int step_first = 0; step_first < 2; step_first++) begin
      live_order(session_t'(3), slot, client);
      if (step_first != 0) begin
        issue(step_txn(session_t'(3), handle_of(slot)), 1'b1, first);
        follow_up(TYPE_CANCEL, session_t'(3), client, '0, 1'b1, second);
      end else begin
        follow_up(TYPE_CANCEL, session_t'(3), client, '0, 1'b1, first);
        issue(step_txn(session_t'(3), handle_of(slot)), 1'b1, second);
      end
      wait_result(second, result);
      expect_true(results[first].accept, "first accepted");
      expect_true(!result.accept && result.reasons[REASON_CANCEL_PENDING], "second pending");
      issue(step_txn(session_t'(4), handle_of(slot)), 1'b1, first);
      wait_result(first, result);
      expect_true(result.reasons[REASON_UNKNOWN_ORDER], "step of another session");
      idle(SETTLE_CYCLES);
    end
  endtask

  // Cancel and replace flags on a young base
  task automatic case_young_base_flags();
    client_id_t client;
    int created;
    int first;
    int second;
    int third;
    result_t result;
    $display("CASE cancel and replace pending on a young base");
    client = fresh_client(session_t'(5));
    new_order(session_t'(5), client, 1'b1, created);
    wait_cycles_after(created, SESSION_SPACING);
    follow_up(TYPE_CANCEL, session_t'(5), client, '0, 1'b1, first);
    wait_cycles_after(first, SESSION_SPACING);
    follow_up(TYPE_REPLACE, session_t'(5), client, quantity_t'(200), 1'b1, second);
    wait_result(second, result);
    expect_true(results[first].accept && results[first].young_base, "cancel on young base");
    expect_true(!result.accept && result.reasons[REASON_CANCEL_PENDING], "young cancel pending");
    idle(SETTLE_CYCLES);

    client = fresh_client(session_t'(6));
    new_order(session_t'(6), client, 1'b1, created);
    wait_cycles_after(created, SESSION_SPACING);
    follow_up(TYPE_REPLACE, session_t'(6), client, quantity_t'(200), 1'b1, first);
    wait_cycles_after(first, SESSION_SPACING);
    follow_up(TYPE_REPLACE, session_t'(6), client, quantity_t'(250), 1'b1, second);
    wait_cycles_after(second, SESSION_SPACING);
    follow_up(TYPE_CANCEL, session_t'(6), client, '0, 1'b1, third);
    wait_result(third, result);
    expect_true(results[first].accept, "replace on young base");
    expect_true(results[second].reasons[REASON_REPLACE_PENDING], "young replace pending");
    expect_true(result.accept, "cancel behind a pending replace");
    idle(SETTLE_CYCLES);
  endtask

  // A report answers only a cancel or replace sequenced at least 24 cycles earlier.
  task automatic case_flag_age();
    int slot;
    client_id_t client;
    int setter;
    int issued;
    result_t result;
    $display("CASE replace ack, replace reject and cancel reject by age");
    for (int age = 18; age <= 26; age++) begin
      live_order(session_t'(7), slot, client);
      follow_up(TYPE_REPLACE, session_t'(7), client, quantity_t'(150), 1'b1, setter);
      wait_cycles_after(setter, age);
      report_on(age[0] ? TYPE_REPLACE_ACK : TYPE_REPLACE_REJECT, slot, '0, issued);
      wait_result(issued, result);
      expect_true(results[setter].accept, "replace accepted");
      expect_true((result.outcome == 8'(OUTCOME_UNEXPECTED)) == (age < FLAG_MIN_AGE), $sformatf(
                  "replace answer at age %0d", age));
      follow_up(TYPE_CANCEL, session_t'(7), client, '0, 1'b1, setter);
      wait_cycles_after(setter, age);
      report_on(TYPE_CANCEL_REJECT, slot, '0, issued);
      wait_result(issued, result);
      expect_true((result.outcome == 8'(OUTCOME_UNEXPECTED)) == (age < FLAG_MIN_AGE), $sformatf(
                  "cancel reject at age %0d", age));
      idle(SETTLE_CYCLES);
    end
  endtask

  // INDEX-FULL CASE
  // CRC-32C is affine in the key bits, so client IDs with a chosen h[27:0]
  // are solved for directly.
  function automatic client_id_t client_for_buckets(input session_t session,
                                                    input logic [27:0] target);
    logic [63:0] rows[28];
    logic rhs[28];
    int pivot[28];
    int rank;
    logic [31:0] base;
    logic [31:0] column;
    logic [63:0] swap_row;
    logic swap_rhs;
    logic [63:0] pivot_mask;
    logic [31:0] check;
    client_id_t client;
    base = key_hash(session, '0);
    for (int row = 0; row < 28; row++) begin
      rows[row] = '0;
      rhs[row]  = target[row] ^ base[row];
    end
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      column = key_hash(session, client_id_t'(1) << bit_index) ^ base;
      for (int row = 0; row < 28; row++) rows[row][bit_index] = column[row];
    end
    rank = 0;
    pivot_mask = '0;
    for (int bit_index = 0; bit_index < 64 && rank < 28; bit_index++) begin
      int found;
      found = -1;
      for (int row = rank; row < 28; row++) begin
        if (found < 0 && rows[row][bit_index]) found = row;
      end
      if (found >= 0) begin
        swap_row = rows[found];
        rows[found] = rows[rank];
        rows[rank] = swap_row;
        swap_rhs = rhs[found];
        rhs[found] = rhs[rank];
        rhs[rank] = swap_rhs;
        for (int row = 0; row < 28; row++) begin
          if (row != rank && rows[row][bit_index]) begin
            rows[row] ^= rows[rank];
            rhs[row] ^= rhs[rank];
          end
        end
        pivot[rank] = bit_index;
        pivot_mask[bit_index] = 1'b1;
        rank++;
      end
    end
    if (rank != 28) $fatal(1, "hash rank %0d", rank);
    client = {$urandom, $urandom} & ~pivot_mask;
    for (int row = 0; row < 28; row++) begin
      client[pivot[row]] = rhs[row] ^ (^(rows[row] & client));
    end
    check = key_hash(session, client);
    if (check[27:0] != target) $fatal(1, "key solve failed");
    return client;
  endfunction

  task automatic index_key(input logic [27:0] target, input bit pass, output int issued);
    session_t session;
    session = session_t'(cycle % STRATEGY_PORTS);
    while (!session_ready(
        session
    )) begin
      tick();
      session = session_t'(cycle % STRATEGY_PORTS);
    end
    follow_up(TYPE_NEW_ORDER, session, client_for_buckets(session, target), 100, pass, issued);
  endtask

  function automatic int ways_of_target(input logic [27:0] target);
    return ways_in(0, target[13:0]) + ways_in(1, target[27:14]);
  endfunction

  task automatic end_order_in(input logic [27:0] target);
    int slot;
    int issued;
    result_t result;
    slot = -1;
    foreach (live_list[index]) begin
      if (orders[live_list[index]].table_id == 0 && orders[live_list[index]].bucket == target[13:0]
          || orders[live_list[index]].table_id == 1
          && orders[live_list[index]].bucket == target[27:14]) begin
        slot = live_list[index];
      end
    end
    expect_true(slot >= 0, "an order in the target buckets");
    idle(REPORT_MIN_AGE + 2);
    report_on(TYPE_CANCELED, slot, '0, issued);
    wait_result(issued, result);
  endtask

  // Every key names the same bucket in both tables, so sixteen keys fill the
  // pair. Two keys in adjacent cycles meet the last free way.
  task automatic case_index_full();
    logic [27:0] target;
    int issued;
    int first;
    int second;
    result_t result;
    $display("CASE directed index full");
    target = 28'($urandom);
    while (ways_of_target(
        target
    ) < 2 * INDEX_WAYS - 1) begin
      index_key(target, 1'b1, issued);
      wait_result(issued, result);
      expect_true(result.accept, "key placed");
    end
    index_key(target, 1'b0, first);
    index_key(target, 1'b1, second);
    wait_result(second, result);
    expect_true(second == first + 1, "adjacent keys");
    expect_true(result.accept && !results[first].accept, "last way taken by the second key");
    index_key(target, 1'b1, issued);
    wait_result(issued, result);
    expect_true(!result.accept && result.reasons[REASON_ORDER_INDEX_FULL], "index full");

    end_order_in(target);
    index_key(target, 1'b1, first);
    index_key(target, 1'b1, second);
    wait_result(second, result);
    expect_true(results[first].accept, "freed way reused");
    expect_true(!result.accept && result.reasons[REASON_ORDER_INDEX_FULL],
                "index full behind the key that took the last way");
    idle(SETTLE_CYCLES);
  endtask

  // Index updates one per cycle that all land in one bitmap word of each
  // table, then a cancel of every key by its client ID.
  task automatic case_index_word();
    logic [10:0] word0;
    logic [10:0] word1;
    session_t key_session[$];
    client_id_t key_client[$];
    int slot;
    session_t session;
    client_id_t client;
    int issued;
    $display("CASE index updates in adjacent cycles on one bitmap word");
    word0 = 11'($urandom);
    word1 = 11'($urandom);
    for (int round = 0; round < 4; round++) begin
      for (int index = 0; index < 40; index++) begin
        session = session_t'(cycle % STRATEGY_PORTS);
        client  = client_for_buckets(session, {word1, 3'($urandom), word0, 3'($urandom)});
        key_session.push_back(session);
        key_client.push_back(client);
        follow_up(TYPE_NEW_ORDER, session, client, 100, $urandom_range(9) != 0, issued);
        // Every other cycle a report ends an old order of the same word
        if (round > 0 && index % 2 == 0) begin
          for (int tries = 0; tries < 20; tries++) begin
            slot = slot_of_key(
                key_session[$urandom_range(
                    key_session.size()-1
                )],
                key_client[$urandom_range(
                    key_client.size()-1)]
            );
            if (slot >= 0 && cycle - orders[slot].create_cycle >= REPORT_MIN_AGE + 2) break;
          end
          if (slot >= 0 && cycle - orders[slot].create_cycle >= REPORT_MIN_AGE + 2) begin
            end_order(slot);
          end
        end
      end
      idle(SETTLE_CYCLES);
    end
    while (key_session.size() > 0) begin
      session = session_t'(cycle % STRATEGY_PORTS);
      slot = -1;
      foreach (key_session[index]) begin
        if (slot < 0 && key_session[index] == session) slot = index;
      end
      if (slot < 0) begin
        tick();
      end else begin
        follow_up(TYPE_CANCEL, session, key_client[slot], 0, 1'b1, issued);
        key_session.delete(slot);
        key_client.delete(slot);
      end
    end
    idle(SETTLE_CYCLES);
  endtask

  // FULL TABLE
  task automatic fill_new_order(input bit pass);
    session_t session;
    txn_t txn;
    session = session_t'(cycle % STRATEGY_PORTS);
    txn = strategy_txn(
        TYPE_NEW_ORDER,
        session,
        fresh_client(
            session
        ),
        account_t'($urandom_range(
            ACCOUNTS - 1
        )),
        instrument_t'($urandom_range(
            INSTRUMENTS - 1
        )),
        side_e'($urandom_range(
            1
        )),
        venue_t'($urandom_range(
            7
        )),
        price_t'($urandom_range(
            5000, 1
        )),
        quantity_t'($urandom_range(
            1000, 1))
    );
    if (session_ready(session)) issue_only(txn, pass);
    else tick();
  endtask

  // Fills the table to 131,072 live orders, then ends and replaces orders at
  // full load.
  task automatic case_full_table(input int churn);
    int outstanding[$];
    int index_full_before;
    int table_full_before;
    int slot;
    int ended;
    int created;
    order_t order;
    txn_t txn;
    session_t reuse_session;
    client_id_t reuse_client;
    int issued;
    result_t result;
    $display("CASE fill to %0d live orders", ORDER_SLOTS);
    index_full_before = index_full_rejects;
    while (wptr_order_model_pkg::live_count < ORDER_SLOTS) begin
      while (outstanding.size() > 0 && outstanding[0] < cycle - STAGE_COMMIT) begin
        void'(outstanding.pop_front());
      end
      if (wptr_order_model_pkg::live_count + outstanding.size() < ORDER_SLOTS) begin
        fill_new_order(1'b1);
        if (ring[int'((cycle-1)%RING)].kind == KIND_NEW) outstanding.push_back(cycle - 1);
      end else begin
        tick();
      end
    end
    idle(SETTLE_CYCLES);
    $display("table full after %0d cycles, index-full rejects while filling: %0d", cycle,
             index_full_rejects - index_full_before);

    // With every slot live, a freed slot is the next one handed out.
    $display("CASE slot reused by a young order right after a cancel of its previous order");
    for (int variant = 0; variant < 2; variant++) begin
      slot = -1;
      for (int tries = 0; tries < 1000 && slot < 0; tries++) begin
        slot = pick_live();
        if (orders[slot].epoch != epoch_current || orders[slot].cancel_pending
            || orders[slot].replace_pending) begin
          slot = -1;
        end
      end
      expect_true(slot >= 0, "an order to end");
      reuse_session = orders[slot].session + 1'b1;
      idle(SETTLE_CYCLES);
      order = orders[slot];
      txn = strategy_txn(
          variant == 0 ? TYPE_CANCEL : TYPE_REPLACE,
          order.session,
          order.client_order_id,
          order.account,
          order.instrument,
          order.side,
          order.venue,
          order.price,
          order.total + 1
      );
      issue_only(txn, 1'b1);
      end_order(slot);
      reuse_client = fresh_client(reuse_session);
      follow_up(TYPE_NEW_ORDER, reuse_session, reuse_client, 100, 1'b1, created);
      wait_cycles_after(created, SESSION_SPACING);
      follow_up(variant == 0 ? TYPE_CANCEL : TYPE_REPLACE, reuse_session, reuse_client, 150, 1'b1,
                issued);
      wait_result(issued, result);
      expect_true(results[created].accept && results[created].handle.slot == slot_t'(slot),
                  "slot reused at once");
      expect_true(result.accept && result.young_base, "young order with a fresh state");
      idle(SETTLE_CYCLES);
    end

    $display("CASE order table full");
    table_full_before = table_full_rejects;
    for (int index = 0; index < 16; index++) fill_new_order(1'b1);
    idle(SETTLE_CYCLES);
    expect_true(table_full_rejects - table_full_before >= 8, "table-full rejects at full load");

    $display("CASE two new orders in adjacent cycles meet the last free slot");
    for (int first_pass = 0; first_pass < 2; first_pass++) begin
      slot = pick_live();
      end_order(slot);
      idle(SETTLE_CYCLES);
      issued = cycle;
      fill_new_order(1'(first_pass));
      fill_new_order(1'b1);
      wait_result(issued + 1, result);
      expect_true(results[issued].accept == 1'(first_pass), "first new order as forced");
      expect_true(result.accept != 1'(first_pass), "second new order meets the first");
      expect_true(result.reasons[REASON_ORDER_TABLE_FULL] == 1'(first_pass), "table full");
      idle(SETTLE_CYCLES);
    end

    $display("CASE churn at full load");
    for (int index = 0; index < churn; index++) begin
      if ($urandom_range(1) != 0) begin
        slot = pick_live();
        if (slot >= 0) begin
          end_order(slot);
        end
      end else begin
        fill_new_order(1'b1);
      end
    end
    idle(SETTLE_CYCLES);
    $display("index-full rejects at full load: %0d, live orders %0d",
             index_full_rejects - index_full_before, wptr_order_model_pkg::live_count);

    $display("CASE allocation at one per cycle after the never-used counter is spent");
    expect_true(u_dut.u_free.fresh_next_q == (SLOT_W + 1)'(ORDER_SLOTS), "counter spent");
    // Free 64 slots with reports the unit applies: current epoch, old enough
    ended = 0;
    for (int index = 0; index < live_list.size() && ended < 64; index++) begin
      slot = live_list[index];
      if (orders[slot].epoch == epoch_current
          && cycle - orders[slot].create_cycle >= REPORT_MIN_AGE + 2) begin
        end_order(slot);
        ended++;
      end
    end
    expect_true(ended == 64, "orders to free");
    idle(SETTLE_CYCLES);
    for (int index = 0; index < 64; index++) begin
      fill_new_order(1'b1);
      expect_true(ring[int'((cycle-1)%RING)].kind == KIND_NEW, "one new order per cycle");
      outstanding.push_back(cycle - 1);
    end
    issued = outstanding[outstanding.size()-1];
    wait_result(issued, result);
    for (int index = 0; index < 64; index++) begin
      expect_true(results[outstanding[outstanding.size()-1-index]].accept,
                  "burst new order accepted");
    end
    idle(SETTLE_CYCLES);
  endtask

  // RANDOM TRAFFIC
  typedef struct {
    int percent_strategy;
    int percent_report;
    int percent_step;
    int percent_query;
    int percent_fail;      // other checks fail
    int percent_young;     // cancel or replace on a recent new order
    int percent_garbage;   // reports with bad fields
    int client_space;      // small spaces make duplicates
    int percent_follow;    // report or step on the order touched in the cycle before
  } traffic_t;

  int follow_slot;
  int follow_cycle;

  int recent_cycle[$];
  record_t recent_new[$];

  function automatic bit session_ready(input session_t session);
    return cycle - session_last[session] >= SESSION_SPACING;
  endfunction

  function automatic int pick_live();
    if (live_list.size() == 0) return -1;
    return live_list[$urandom_range(live_list.size()-1)];
  endfunction

  task automatic random_strategy(input traffic_t traffic);
    int session;
    int slot;
    int roll;
    txn_t txn;
    client_id_t client;
    bit pass;
    bit target_found;
    session = -1;
    for (int tries = 0; tries < 8 && session < 0; tries++) begin
      roll = $urandom_range(STRATEGY_PORTS - 1);
      if (session_ready(session_t'(roll))) session = roll;
    end
    if (session < 0) begin
      tick();
      return;
    end
    pass = $urandom_range(99) >= traffic.percent_fail;
    if ($urandom_range(99) < 45) begin
      client = traffic.client_space > 0 ? client_id_t'($urandom_range(traffic.client_space)) |
          (client_id_t'(session) << 56) : fresh_client(session_t'(session));
      txn = strategy_txn(
          TYPE_NEW_ORDER,
          session_t'(session),
          client,
          account_t'($urandom_range(
              15
          )),
          instrument_t'($urandom_range(
              31
          )),
          side_e'($urandom_range(
              1
          )),
          venue_t'($urandom_range(
              7
          )),
          price_t'($urandom_range(
              2000
          )) - 1000,
          quantity_t'($urandom_range(
              500, 1))
      );
    end else begin
      // Target a recent new order or a live order of this session
      target_found = 1'b0;
      if ($urandom_range(99) < traffic.percent_young) begin
        foreach (recent_new[index]) begin
          if (!target_found && recent_new[index].txn.session == session_t'(session)) begin
            txn = recent_new[index].txn;
            target_found = 1'b1;
          end
        end
      end
      for (int tries = 0; tries < 12 && !target_found; tries++) begin
        slot = pick_live();
        if (slot >= 0 && orders[slot].session == session_t'(session)) begin
          follow_slot = slot;
          follow_cycle = cycle;
          txn = strategy_txn(
              TYPE_NEW_ORDER,
              session_t'(session),
              orders[slot].client_order_id,
              orders[slot].account,
              orders[slot].instrument,
              orders[slot].side,
              orders[slot].venue,
              orders[slot].price,
              orders[slot].total
          );
          target_found = 1'b1;
        end
      end
      if (!target_found) begin
        txn = strategy_txn(
            TYPE_NEW_ORDER,
            session_t'(session),
            fresh_client(
                session_t'(session)
            ),
            1,
            1,
            SIDE_BUY,
            1,
            10,
            10
        );
      end
      roll = $urandom_range(99);
      if (roll < 40) begin
        txn.record_type = TYPE_CANCEL;
        txn.price = '0;
        txn.quantity = '0;
      end else if (roll < 85) begin
        txn.record_type = TYPE_REPLACE;
        txn.price = txn.price + price_t'($urandom_range(20)) - 10;
        txn.quantity = quantity_t'($urandom_range(600, 1));
      end else begin
        txn.record_type = TYPE_NEW_ORDER;
      end
      if ($urandom_range(99) < 5) begin
        txn.account = txn.account + 1'b1;
      end
    end
    if ($urandom_range(99) < 3) begin
      txn.malformed = 1'b1;
    end
    issue_only(txn, pass);
  endtask

  task automatic random_report(input traffic_t traffic, input int chosen);
    int slot;
    int roll;
    order_t order;
    logic [7:0] record_type;
    quantity_t quantity;
    handle_t handle;
    txn_t txn;
    slot = chosen >= 0 ? chosen : pick_live();
    follow_slot = slot;
    follow_cycle = cycle;
    if (slot < 0) begin
      slot = $urandom_range(ORDER_SLOTS - 1);
    end
    order = orders[slot];
    handle = handle_of(slot);
    quantity = '0;
    roll = $urandom_range(99);
    if (order.replace_pending && roll < 30) begin
      record_type = $urandom_range(1) != 0 ? TYPE_REPLACE_ACK : TYPE_REPLACE_REJECT;
    end else if (order.cancel_pending && roll < 60) begin
      record_type = $urandom_range(3) != 0 ? TYPE_CANCELED : TYPE_CANCEL_REJECT;
    end else begin
      roll = $urandom_range(99);
      if (roll < 50) begin
        record_type = TYPE_FILL;
        quantity = $urandom_range(4) == 0 ? order.total - order.filled +
            quantity_t'($urandom_range(2)) : quantity_t'($urandom_range(40, 1));
        if (quantity == '0) quantity = 1;
      end else if (roll < 60) begin
        record_type = TYPE_NEW_ACK;
      end else if (roll < 70) begin
        record_type = TYPE_REJECTED;
      end else if (roll < 80) begin
        record_type = TYPE_CANCELED;
      end else if (roll < 90) begin
        record_type = TYPE_REPLACE_ACK;
      end else begin
        record_type = TYPE_CANCEL_REJECT;
      end
    end
    txn = report_txn(record_type, order.venue, handle, order.account, order.instrument, quantity);
    if ($urandom_range(99) < traffic.percent_garbage) begin
      roll = $urandom_range(4);
      case (roll)
        0: txn.handle.generation = txn.handle.generation + 1'b1;
        1: txn.handle.epoch = txn.handle.epoch + 1'b1;
        2: txn.instrument = txn.instrument + 1'b1;
        3: txn.malformed = 1'b1;
        default: txn.handle.slot = slot_t'($urandom);
      endcase
    end
    issue_only(txn, 1'b1);
  endtask

  task automatic random_traffic(input int count, input traffic_t traffic);
    int roll;
    int slot;
    int target;
    target = transactions + count;
    while (transactions < target) begin
      while (recent_new.size() > 0 && recent_new[0].cycle < cycle - 21) begin
        void'(recent_new.pop_front());
      end
      roll = $urandom_range(99);
      if (follow_cycle == cycle - 1 && follow_slot >= 0 && $urandom_range(
              99
          ) < traffic.percent_follow) begin
        if ($urandom_range(3) == 0) begin
          issue_only(step_txn(orders[follow_slot].session, handle_of(follow_slot)), 1'b1);
        end else begin
          random_report(traffic, follow_slot);
        end
      end else if (roll < traffic.percent_strategy) begin
        random_strategy(traffic);
        if (ring[int'((cycle-1)%RING)].kind == KIND_NEW) begin
          recent_new.push_back(ring[int'((cycle-1)%RING)]);
        end
      end else if (roll < traffic.percent_strategy + traffic.percent_report) begin
        random_report(traffic, -1);
      end else if (roll < traffic.percent_strategy + traffic.percent_report
                   + traffic.percent_step) begin
        slot = pick_live();
        if (slot < 0) slot = 0;
        follow_slot  = slot;
        follow_cycle = cycle;
        issue_only(
            step_txn(
            $urandom_range(3) == 0 ? session_t'($urandom) : orders[slot].session, handle_of(slot)),
            1'b1);
      end else if (roll < traffic.percent_strategy + traffic.percent_report
                   + traffic.percent_step + traffic.percent_query) begin
        issue_only(query_txn(), 1'b1);
      end else begin
        tick();
      end
    end
  endtask

  // MAIN
  initial begin
    traffic_t traffic;
    int random_count;
    int full_cycles;
    follow_slot = -1;
    follow_cycle = -100;
    checks = 0;
    transactions = 0;
    total_cycles = 0;
    attr_version = 0;
    index_full_rejects = 0;
    table_full_rejects = 0;
    young_bases = 0;
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      next_client[session] = client_id_t'(session) << 56;
    end
    if (!$value$plusargs("random=%d", random_count)) random_count = 24000;
    if (!$value$plusargs("churn=%d", full_cycles)) full_cycles = 5000;
    epoch_write = 1'b0;
    epoch_value = '0;
    if (crc32c(72'h39_3837_3635_3433_3231, 9) != 32'hE306_9283) begin
      $fatal(1, "testbench CRC-32C misses the check value");
    end
    reset_and_init(3);

    case_follow_up_young();
    case_duplicate_between();
    case_fill_and_replace_adjacent();
    case_ack_then_replace();
    case_fill_then_replace_reject();
    case_ack_ends_order();
    case_cancel_reject_then_cancel();
    case_report_checks();
    case_replace_then_end();
    case_step_and_cancel();
    case_young_base_flags();
    case_flag_age();
    case_index_full();
    case_index_word();

    $display("CASE random phase with duplicates and young bases");
    traffic.percent_strategy = 45;
    traffic.percent_report = 35;
    traffic.percent_step = 4;
    traffic.percent_query = 2;
    traffic.percent_fail = 20;
    traffic.percent_young = 40;
    traffic.percent_garbage = 10;
    traffic.client_space = 0;
    traffic.percent_follow = 30;
    random_traffic(random_count / 3, traffic);

    $display("CASE reset in mid-traffic");
    random_traffic(200, traffic);
    reset_and_init(2);

    $display("CASE dense random phase on few orders, attributes changed halfway");
    traffic.percent_strategy = 40;
    traffic.percent_report = 45;
    traffic.percent_step = 5;
    traffic.percent_query = 2;
    traffic.percent_fail = 15;
    traffic.percent_young = 50;
    traffic.percent_garbage = 5;
    traffic.client_space = 6;
    random_traffic(random_count / 6, traffic);
    attr_version = 1;
    random_traffic(random_count / 6, traffic);

    $display("CASE random phase with reused client IDs and a new epoch");
    epoch_pending = 1'b1;
    epoch_pending_value = epoch_t'($urandom);
    traffic.client_space = 200;
    traffic.percent_report = 35;
    random_traffic(random_count / 3, traffic);

    if (full_cycles > 0) begin
      case_full_table(full_cycles);
      traffic.client_space = 0;
      random_traffic(2000, traffic);
    end
    idle(SETTLE_CYCLES);

    $display("transactions %0d, checks %0d, young bases %0d, index-full rejects %0d", transactions,
             checks, young_bases, index_full_rejects);
    $display("votes that depend on the transaction ahead %0d, report deltas %0d", split_votes,
             split_deltas);
    for (int distance = 1; distance <= 31; distance++) begin
      $display("same order %0d cycles behind: report %0d, cancel or replace %0d", distance,
               report_distance[distance], setter_distance[distance]);
    end
    for (int reason = 1; reason <= REASONS; reason++) begin
      if (reason_count[reason] != 0) begin
        $display("reason %0d raised %0d times", reason, reason_count[reason]);
      end
    end
    for (int outcome = 0; outcome < 256; outcome++) begin
      if (outcome_count[outcome] != 0)
        $display("report outcome %02h: %0d", outcome, outcome_count[outcome]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
