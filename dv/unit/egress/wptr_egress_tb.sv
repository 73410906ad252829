// Egress testbench against a credit, record and slot model.
module wptr_egress_tb;
  import wptr_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int CREDITS = EGRESS_RECORDS;
  localparam int RESERVE = EGRESS_CANCEL_RESERVE;
  localparam int SLOTS = RESPONSE_RECORDS;
  localparam int NEVER = -1000;
  localparam int HISTORY = 4;

  typedef enum int {
    KIND_BUBBLE,
    KIND_NEW,
    KIND_REPLACE,
    KIND_CANCEL,
    KIND_STEP,
    KIND_REPORT,
    KIND_QUERY,
    KIND_MALFORMED
  } kind_e;

  typedef struct {
    kind_e           kind;
    decided_t        decided;
    credit_request_t credit;
    int              other_reason;  // lowest reason other than venue busy, 0 for none
  } transaction_t;

  typedef struct {
    logic [RECORD_W-1:0] beats;
    int                  stage22_cycle;
    kind_e               kind;
  } expected_t;

  // Traffic profile of one phase
  typedef struct {
    int          cycles;
    int          load;              // percent of cycles with a transaction
    int          weight_new;
    int          weight_replace;
    int          weight_cancel;
    int          weight_step;
    int          weight_report;
    int          weight_query;
    int          weight_malformed;
    logic [7:0]  venues;            // venues the traffic may name
    int          reject;            // percent rejected for another reason
    int          ready_on;          // percent of cycles a ready port is ready
    int          stall_cycles;      // longest stall of a bursty port
    logic [15:0] bursty;            // ports 0-7 venue, 8-15 response
    logic [15:0] stalled;           // never ready
    int          reset_at;          // cycle of the phase to reset in, or -1
  } profile_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic init_active;
  credit_request_t credit_s20;
  vote_t vote_s21;
  logic accept_s22;
  decided_t decided_s22;
  logic [VENUE_PORTS-1:0][BEAT_W-1:0] venue_tdata;
  logic [VENUE_PORTS-1:0] venue_tvalid;
  logic [VENUE_PORTS-1:0] venue_tready;
  logic [VENUE_PORTS-1:0] venue_tlast;
  logic [STRATEGY_PORTS-1:0][BEAT_W-1:0] response_tdata;
  logic [STRATEGY_PORTS-1:0] response_tvalid;
  logic [STRATEGY_PORTS-1:0] response_tready;
  logic [STRATEGY_PORTS-1:0] response_tlast;
  logic [STRATEGY_PORTS-1:0] slot_return;
  logic [VENUE_PORTS-1:0][$clog2(CREDITS + 1)-1:0] step_free;

  always #5 clk = !clk;

  wptr_egress u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .decision_egress_credit_s20(credit_s20),
      .egress_decision_vote_s21(vote_s21),
      .decision_egress_accept_s22(accept_s22),
      .decision_egress_decided_s22(decided_s22),
      .m_venue_tdata(venue_tdata),
      .m_venue_tvalid(venue_tvalid),
      .m_venue_tready(venue_tready),
      .m_venue_tlast(venue_tlast),
      .m_response_tdata(response_tdata),
      .m_response_tvalid(response_tvalid),
      .m_response_tready(response_tready),
      .m_response_tlast(response_tlast),
      .egress_ingress_slot_return(slot_return),
      .egress_mass_cancel_credit_free(step_free)
  );

  // STATE
  int cycle;
  transaction_t stage20;
  transaction_t stage21;
  transaction_t stage22;
  sequence_t next_sequence;

  // Credit model: takes by decisions, returns by TLAST handshake cycle
  int taken[VENUE_PORTS];
  int returned[VENUE_PORTS];
  int returned_in[VENUE_PORTS][HISTORY];

  // Output monitors
  expected_t venue_expected[VENUE_PORTS][$];
  expected_t response_expected[STRATEGY_PORTS][$];
  int venue_beat[VENUE_PORTS];
  int response_beat[STRATEGY_PORTS];
  bit venue_started[VENUE_PORTS];
  bit response_started[STRATEGY_PORTS];
  int venue_last_done[VENUE_PORTS];
  int response_last_done[STRATEGY_PORTS];
  int stall_left[2*VENUE_PORTS];
  int run_left[2*VENUE_PORTS];

  // Slot model
  int slots_used[STRATEGY_PORTS];
  int slots_owed[STRATEGY_PORTS];
  int slot_events[STRATEGY_PORTS];
  int last_grant[STRATEGY_PORTS];

  // COVERAGE
  int cover_order_free_5;
  int cover_order_free_4;
  int cover_cancel_free_1;
  int cover_cancel_free_0;
  int cover_ahead_decides_commit;
  int cover_ahead_decides_reject;
  int cover_return_just_seen;
  int cover_return_not_yet_seen;
  int cover_step_in_reserve;
  int cover_step_free_after_take;
  int cover_latency_empty_port;
  int cover_latency_behind_older;
  int cover_slot_double_event;
  int cover_reset_in_flight;
  int records_checked;
  int responses_checked;

  // HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic bit venue_busy(credit_kind_e kind, int free);
    if (kind == CREDIT_ORDER) return free <= RESERVE;
    if (kind == CREDIT_CANCEL) return free <= 0;
    return 1'b0;
  endfunction

  function automatic bit takes_credit(credit_request_t request);
    return request.valid && request.kind != CREDIT_NONE;
  endfunction

  function automatic logic [63:0] handle_word(handle_t handle);
    return {handle.epoch, handle.generation, 15'h0, handle.slot};
  endfunction

  // Venue record beats as the specification tables lay them out
  function automatic logic [RECORD_W-1:0] venue_record(transaction_t t);
    logic [63:0] beat[8];
    logic [RECORD_W-1:0] record;
    txn_t txn;
    decided_t d;
    bit is_new;
    bit is_cancel;
    logic [SESSION_W-1:0] session;
    logic side;
    venue_t venue;
    instrument_t instrument;
    account_t account;
    client_id_t client_id;
    d = t.decided;
    txn = d.txn;
    is_new = d.venue_type == 8'h41;
    is_cancel = d.venue_type == 8'h42;
    session = is_new ? txn.session : d.order_session;
    side = is_new ? txn.side : d.order_side;
    venue = is_new ? txn.venue : d.order_venue;
    instrument = is_new ? txn.instrument : d.order_instrument;
    account = is_new ? txn.account : d.order_account;
    client_id = is_new ? txn.client_order_id : d.order_client_id;
    beat[0] = {4'h0, account, instrument, 5'h0, venue, 5'h0, session, 7'h0, side, d.venue_type};
    beat[1] = handle_word(d.handle);
    beat[2] = is_cancel ? 64'h0 : 64'(txn.price);
    beat[3] = is_cancel ? 64'h0 : {24'h0, txn.quantity};
    beat[4] = client_id;
    beat[5] = txn.sequence_number;
    beat[6] = t.kind == KIND_STEP ? 64'h0 : txn.tag;
    beat[7] = 64'h0;
    for (int b = 0; b < 8; b++) record[64*b+:64] = beat[b];
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] response_record(transaction_t t);
    logic [63:0] beat[8];
    logic [RECORD_W-1:0] record;
    beat[0] = {40'h0, t.decided.txn.record_type, t.decided.outcome, 8'h81};
    beat[1] = t.decided.txn.client_order_id;
    beat[2] = t.decided.txn.sequence_number;
    beat[3] = t.decided.txn.ptp;
    beat[4] = t.decided.txn.tag;
    beat[5] = 64'h0;
    beat[6] = 64'h0;
    beat[7] = 64'h0;
    for (int b = 0; b < 8; b++) record[64*b+:64] = beat[b];
    return record;
  endfunction

  // GENERATION
  function automatic venue_t pick_venue(logic [7:0] venues);
    venue_t venue;
    do venue = venue_t'($urandom_range(VENUE_PORTS - 1, 0)); while (!venues[venue]);
    return venue;
  endfunction

  function automatic handle_t random_handle();
    handle_t handle;
    handle = '0;
    handle.slot = slot_t'($urandom);
    handle.generation = generation_t'($urandom);
    handle.epoch = epoch_t'($urandom);
    return handle;
  endfunction

  function automatic kind_e pick_kind(profile_t profile);
    int total;
    int draw;
    total = profile.weight_new + profile.weight_replace + profile.weight_cancel +
        profile.weight_step + profile.weight_report + profile.weight_query +
        profile.weight_malformed;
    draw = $urandom_range(total - 1, 0);
    if (draw < profile.weight_new) return KIND_NEW;
    draw -= profile.weight_new;
    if (draw < profile.weight_replace) return KIND_REPLACE;
    draw -= profile.weight_replace;
    if (draw < profile.weight_cancel) return KIND_CANCEL;
    draw -= profile.weight_cancel;
    if (draw < profile.weight_step) return KIND_STEP;
    draw -= profile.weight_step;
    if (draw < profile.weight_report) return KIND_REPORT;
    draw -= profile.weight_report;
    if (draw < profile.weight_query) return KIND_QUERY;
    return KIND_MALFORMED;
  endfunction

  function automatic int pick_port();
    int ports[$];
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      if (slots_used[p] < SLOTS && cycle - last_grant[p] >= 3) ports.push_back(p);
    end
    if (ports.size() == 0) return -1;
    return ports[$urandom_range(ports.size()-1, 0)];
  endfunction

  function automatic transaction_t generate_transaction(profile_t profile);
    transaction_t t;
    txn_t txn;
    decided_t d;
    int port;
    venue_t venue;
    t.kind = KIND_BUBBLE;
    t.decided = '0;
    t.credit = '0;
    t.other_reason = 0;
    if (!chance(profile.load)) return t;

    t.kind = pick_kind(profile);
    port   = -1;
    if (t.kind inside {KIND_NEW, KIND_REPLACE, KIND_CANCEL, KIND_MALFORMED}) begin
      port = pick_port();
      if (port < 0) t.kind = KIND_REPORT;
    end
    venue = pick_venue(profile.venues);
    if (t.kind == KIND_STEP && CREDITS - taken[venue] + returned[venue] < 1) begin
      t.kind = KIND_QUERY;
    end

    // Fields every transaction carries
    txn = '0;
    txn.valid = 1'b1;
    txn.side = side_e'($urandom_range(1, 0));
    txn.venue = venue;
    txn.instrument = instrument_t'($urandom);
    txn.account = account_t'($urandom);
    txn.client_order_id = random_word();
    txn.price = price_t'(random_word());
    txn.quantity = quantity_t'(random_word());
    txn.tag = random_word();
    txn.sequence_number = next_sequence;
    txn.cycle = cycle_t'(cycle);
    txn.ptp = random_word();
    txn.session = session_t'($urandom);
    next_sequence++;

    d = '0;
    d.handle = random_handle();
    d.order_session = session_t'($urandom);
    d.order_side = side_e'($urandom_range(1, 0));
    d.order_venue = venue_t'($urandom);
    d.order_instrument = instrument_t'($urandom);
    d.order_account = account_t'($urandom);
    d.order_client_id = random_word();
    t.other_reason = chance(profile.reject) ? $urandom_range(26, 1) : 0;
    if (t.other_reason != 0 && chance(10)) t.other_reason = 28;

    case (t.kind)
      KIND_NEW: begin
        txn.source = source_t'(port);
        txn.session = session_t'(port);
        txn.record_type = TYPE_NEW_ORDER;
        d.venue_type = TYPE_VENUE_NEW;
        t.credit = '{valid: 1'b1, kind: CREDIT_ORDER, venue: venue};
      end
      KIND_REPLACE, KIND_CANCEL: begin
        txn.source = source_t'(port);
        txn.session = session_t'(port);
        d.order_session = txn.session;
        d.order_side = txn.side;
        d.order_venue = txn.venue;
        d.order_instrument = txn.instrument;
        d.order_account = txn.account;
        d.order_client_id = txn.client_order_id;
        if (t.kind == KIND_REPLACE) begin
          txn.record_type = TYPE_REPLACE;
          d.venue_type = TYPE_VENUE_REPLACE;
          t.credit = '{valid: 1'b1, kind: CREDIT_ORDER, venue: venue};
        end else begin
          txn.record_type = TYPE_CANCEL;
          d.venue_type = TYPE_VENUE_CANCEL;
          t.credit = '{valid: 1'b1, kind: CREDIT_CANCEL, venue: venue};
          if (chance(70)) begin
            txn.price = '0;
            txn.quantity = '0;
          end
        end
      end
      KIND_MALFORMED: begin
        txn.source = source_t'(port);
        txn.session = session_t'(port);
        txn.malformed = 1'b1;
        txn.record_type = 8'($urandom);
        t.other_reason = 1;
        if (chance(50)) t.credit = '{valid: 1'b1, kind: CREDIT_CANCEL, venue: venue};
      end
      KIND_STEP: begin
        txn.source = SOURCE_MASS_CANCEL;
        txn.record_type = TYPE_MASS_CANCEL;
        d.order_venue = venue;
        d.venue_type = TYPE_VENUE_CANCEL;
        t.credit = '{valid: 1'b1, kind: CREDIT_STEP, venue: venue};
      end
      KIND_REPORT: begin
        txn.source = SOURCE_REPORT_BASE + source_t'(venue);
        txn.record_type = 8'($urandom_range(8'h27, 8'h21));
        txn.report_venue = venue;
      end
      default: begin
        txn.source = SOURCE_HOST_QUERY;
        txn.record_type = TYPE_EXPOSURE_QUERY;
      end
    endcase

    if (port >= 0) begin
      slots_used[port]++;
      last_grant[port] = cycle;
    end
    d.txn = txn;
    t.decided = d;
    return t;
  endfunction

  // DECISION
  // The transaction in stage 21 is decided against the model's free credits
  // of its venue, and the vote of the DUT must match both hypotheses.
  task automatic decide(ref transaction_t t, input transaction_t ahead);
    credit_request_t request;
    int venue;
    bit ahead_takes;
    int taken_before_ahead;
    int visible_returns;
    int free_if_rejected;
    int free_if_commits;
    int free;
    bit busy_if_rejected;
    bit busy_if_commits;
    bit busy;
    int outcome;

    request = t.credit;
    venue   = int'(request.venue);
    if (t.kind == KIND_BUBBLE) begin
      if (vote_s21 != '0) $fatal(1, "cycle %0d: vote %h for an empty stage", cycle, vote_s21);
      return;
    end

    ahead_takes = takes_credit(ahead.credit) && ahead.credit.venue == request.venue;
    taken_before_ahead = taken[venue] - int'(ahead.decided.accept && ahead_takes);
    visible_returns = returned[venue] - returned_in[venue][(cycle-1)%HISTORY];
    free_if_rejected = CREDITS - taken_before_ahead + visible_returns;
    free_if_commits = free_if_rejected - int'(ahead_takes);
    if (free_if_commits < -1 || free_if_rejected > CREDITS) begin
      $fatal(1, "cycle %0d: model free credits %0d out of range", cycle, free_if_rejected);
    end
    busy_if_rejected = request.valid && venue_busy(request.kind, free_if_rejected);
    busy_if_commits  = request.valid && venue_busy(request.kind, free_if_commits);

    if (vote_s21.if_ahead_rejected != reason_mask_t'(busy_if_rejected) << (REASON_VENUE_BUSY - 1) ||
        vote_s21.if_ahead_commits != reason_mask_t'(busy_if_commits) << (REASON_VENUE_BUSY - 1))
    begin
      $fatal(
          1,
          "cycle %0d: sequence %0d venue %0d kind %0d free %0d/%0d: vote %h, expected busy %b/%b",
          cycle, t.decided.txn.sequence_number, venue, request.kind, free_if_rejected,
          free_if_commits, vote_s21, busy_if_rejected, busy_if_commits);
    end

    free = ahead.decided.accept ? free_if_commits : free_if_rejected;
    busy = ahead.decided.accept ? busy_if_commits : busy_if_rejected;

    // Coverage of the edges
    if (request.valid && request.kind == CREDIT_ORDER && free == RESERVE + 1) cover_order_free_5++;
    if (request.valid && request.kind == CREDIT_ORDER && free == RESERVE) cover_order_free_4++;
    if (request.valid && request.kind == CREDIT_CANCEL && free == 1) cover_cancel_free_1++;
    if (request.valid && request.kind == CREDIT_CANCEL && free == 0) cover_cancel_free_0++;
    if (request.valid && request.kind == CREDIT_STEP && free <= RESERVE) cover_step_in_reserve++;
    if (busy_if_rejected != busy_if_commits) begin
      if (ahead.decided.accept) cover_ahead_decides_commit++;
      else cover_ahead_decides_reject++;
    end
    if (request.valid && returned_in[venue][(cycle-2)%HISTORY] != 0 && venue_busy(
            request.kind, free - returned_in[venue][(cycle-2)%HISTORY]
        ) != busy) begin
      cover_return_just_seen++;
    end
    if (request.valid && returned_in[venue][(cycle-1)%HISTORY] != 0 && venue_busy(
            request.kind, free + returned_in[venue][(cycle-1)%HISTORY]
        ) != busy) begin
      cover_return_not_yet_seen++;
    end

    // Outcome: the lowest reason raised
    outcome = t.other_reason;
    if (busy && (outcome == 0 || outcome > int'(REASON_VENUE_BUSY))) begin
      outcome = int'(REASON_VENUE_BUSY);
    end
    t.decided.accept = outcome == 0;
    if (t.kind == KIND_STEP && !t.decided.accept) outcome = int'(OUTCOME_WALK_SKIP);
    if (t.kind == KIND_REPORT && !t.decided.accept) outcome = int'($urandom_range(32'h44, 32'h40));
    t.decided.outcome = 8'(outcome);
    t.decided.send_venue = t.decided.accept && takes_credit(request);
    t.decided.send_response = !t.decided.accept &&
        t.kind inside {KIND_NEW, KIND_REPLACE, KIND_CANCEL, KIND_MALFORMED};
    if (t.decided.send_venue) taken[venue]++;
  endtask

  // STAGE 22: the decision reaches the DUT and the records are expected
  task automatic present_stage22(transaction_t t);
    expected_t e;
    accept_s22  = t.kind != KIND_BUBBLE && t.decided.accept;
    decided_s22 = t.decided;
    if (t.kind == KIND_BUBBLE) return;
    e.stage22_cycle = cycle;
    e.kind = t.kind;
    if (t.decided.send_venue) begin
      e.beats = venue_record(t);
      venue_expected[t.credit.venue].push_back(e);
    end
    if (t.decided.send_response) begin
      e.beats = response_record(t);
      response_expected[t.decided.txn.session].push_back(e);
    end
    if (t.decided.accept && t.kind inside {KIND_NEW, KIND_REPLACE, KIND_CANCEL}) begin
      slot_events[t.decided.txn.session]++;
    end
  endtask

  // SLOT RETURNS
  // A strobe must follow an event of an earlier cycle, and owed returns
  // stay few.
  task automatic check_slot_returns();
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      if (slot_return[p]) begin
        if (slots_owed[p] == 0) $fatal(1, "cycle %0d: port %0d slot returned early", cycle, p);
        if (slots_used[p] == 0) $fatal(1, "cycle %0d: port %0d slot returned twice", cycle, p);
        slots_owed[p]--;
        slots_used[p]--;
      end
      if (slots_owed[p] > 2)
        $fatal(1, "cycle %0d: port %0d owes %0d slots", cycle, p, slots_owed[p]);
    end
  endtask

  task automatic settle_slot_events();
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      if (slot_events[p] > 1) cover_slot_double_event++;
      slots_owed[p] += slot_events[p];
      slot_events[p] = 0;
    end
  endtask

  // The walker's free count leaves out the take of stage 21, which the model
  // has already counted, and returns of this cycle, which land at its end.
  task automatic check_step_free();
    int expected;
    for (int v = 0; v < VENUE_PORTS; v++) begin
      expected = CREDITS - taken[v] + returned[v] - returned_in[v][cycle%HISTORY];
      if (stage21.kind != KIND_BUBBLE && stage21.decided.send_venue &&
          int'(stage21.credit.venue) == v) begin
        expected++;
      end
      if (int'(step_free[v]) != expected) begin
        $fatal(1, "cycle %0d: venue %0d free for steps %0d, expected %0d", cycle, v, step_free[v],
               expected);
      end
    end
    if (stage22.kind != KIND_BUBBLE && stage22.decided.send_venue) cover_step_free_after_take++;
  endtask

  // READY
  function automatic logic drive_ready(int port, profile_t profile);
    if (profile.stalled[port]) return 1'b0;
    if (!profile.bursty[port]) return chance(profile.ready_on);
    if (stall_left[port] > 0) begin
      stall_left[port]--;
      return 1'b0;
    end
    if (run_left[port] > 0) begin
      run_left[port]--;
      return 1'b1;
    end
    stall_left[port] = $urandom_range(profile.stall_cycles, 1);
    run_left[port]   = 8 * $urandom_range(2, 1) - 1;
    return 1'b1;
  endfunction

  // MONITORS
  task automatic monitor_port(input bit is_venue, input int port, input logic valid,
                              input logic ready, input logic [63:0] data, input logic last);
    expected_t e;
    int beat;
    int first_cycle;
    string name;
    name = is_venue ? "venue" : "response";
    beat = is_venue ? venue_beat[port] : response_beat[port];
    if (!valid) return;
    if (is_venue ? venue_expected[port].size() == 0 : response_expected[port].size() == 0) begin
      $fatal(1, "cycle %0d: %s %0d TVALID with no record expected", cycle, name, port);
    end
    e = is_venue ? venue_expected[port][0] : response_expected[port][0];

    // First beat: stage 24 unless an older record still holds the port
    if (beat == 0 && !(is_venue ? venue_started[port] : response_started[port])) begin
      first_cycle = e.stage22_cycle + 2;
      if ((is_venue ? venue_last_done[port] : response_last_done[port]) + 1 > first_cycle) begin
        first_cycle = (is_venue ? venue_last_done[port] : response_last_done[port]) + 1;
        cover_latency_behind_older++;
      end else begin
        cover_latency_empty_port++;
      end
      if (cycle != first_cycle) begin
        $fatal(1, "cycle %0d: %s %0d first beat expected in cycle %0d (stage 22 in %0d)", cycle,
               name, port, first_cycle, e.stage22_cycle);
      end
      if (is_venue) venue_started[port] = 1'b1;
      else response_started[port] = 1'b1;
    end

    if (data !== e.beats[64*beat+:64] || last !== (beat == 7)) begin
      $fatal(1, "cycle %0d: %s %0d beat %0d: %h last %b, expected %h", cycle, name, port, beat,
             data, last, e.beats[64*beat+:64]);
    end
    if (!ready) return;

    if (beat == 7) begin
      if (is_venue) begin
        void'(venue_expected[port].pop_front());
        venue_started[port]   = 1'b0;
        venue_last_done[port] = cycle;
        returned[port]++;
        returned_in[port][cycle%HISTORY]++;
        records_checked++;
      end else begin
        void'(response_expected[port].pop_front());
        response_started[port]   = 1'b0;
        response_last_done[port] = cycle;
        slot_events[port]++;
        responses_checked++;
      end
    end
    if (is_venue) venue_beat[port] = (beat + 1) % 8;
    else response_beat[port] = (beat + 1) % 8;
  endtask

  // Ports that are not valid must be idle while nothing is expected
  task automatic check_idle_ports();
    for (int v = 0; v < VENUE_PORTS; v++) begin
      if (venue_expected[v].size() != 0 && !venue_started[v] &&
          cycle > venue_expected[v][0].stage22_cycle + 2 &&
          cycle > venue_last_done[v] + 1) begin
        $fatal(1, "cycle %0d: venue %0d record of stage 22 cycle %0d not presented", cycle, v,
               venue_expected[v][0].stage22_cycle);
      end
    end
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      if (response_expected[p].size() != 0 && !response_started[p] &&
          cycle > response_expected[p][0].stage22_cycle + 2 &&
          cycle > response_last_done[p] + 1) begin
        $fatal(1, "cycle %0d: response %0d record of stage 22 cycle %0d not presented", cycle, p,
               response_expected[p][0].stage22_cycle);
      end
    end
  endtask

  // RESET
  function automatic transaction_t empty_transaction();
    transaction_t t;
    t.kind = KIND_BUBBLE;
    t.decided = '0;
    t.credit = '0;
    t.other_reason = 0;
    return t;
  endfunction

  task automatic clear_model();
    stage20 = empty_transaction();
    stage21 = empty_transaction();
    stage22 = empty_transaction();
    for (int v = 0; v < VENUE_PORTS; v++) begin
      taken[v] = 0;
      returned[v] = 0;
      for (int h = 0; h < HISTORY; h++) returned_in[v][h] = 0;
      venue_expected[v].delete();
      venue_beat[v] = 0;
      venue_started[v] = 1'b0;
      venue_last_done[v] = NEVER;
    end
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      response_expected[p].delete();
      response_beat[p] = 0;
      response_started[p] = 1'b0;
      response_last_done[p] = NEVER;
      slots_used[p] = 0;
      slots_owed[p] = 0;
      slot_events[p] = 0;
      last_grant[p] = NEVER;
    end
    for (int port = 0; port < 2 * VENUE_PORTS; port++) begin
      stall_left[port] = 0;
      run_left[port]   = 0;
    end
  endtask

  task automatic idle_inputs();
    credit_s20 = '0;
    accept_s22 = 1'b0;
    decided_s22 = '0;
    venue_tready = '0;
    response_tready = '0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    init_active = 1'b1;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      cycle++;
      venue_tready = '1;
      response_tready = '1;
      #1;
      if (venue_tvalid != '0 || response_tvalid != '0) begin
        $fatal(1, "cycle %0d: TVALID after reset", cycle);
      end
    end
    @(negedge clk);
    init_active = 1'b0;
  endtask

  // ONE CYCLE
  task automatic run_cycle(profile_t profile, bit generate_traffic);
    @(negedge clk);
    cycle++;
    for (int v = 0; v < VENUE_PORTS; v++) returned_in[v][cycle%HISTORY] = 0;

    check_slot_returns();
    decide(stage21, stage22);
    present_stage22(stage22);
    stage20 = generate_traffic ? generate_transaction(profile) : empty_transaction();
    credit_s20 = stage20.credit;
    for (int v = 0; v < VENUE_PORTS; v++) venue_tready[v] = drive_ready(v, profile);
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      response_tready[p] = drive_ready(VENUE_PORTS + p, profile);
    end

    #1;
    for (int v = 0; v < VENUE_PORTS; v++) begin
      monitor_port(1'b1, v, venue_tvalid[v], venue_tready[v], venue_tdata[v], venue_tlast[v]);
    end
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      monitor_port(1'b0, p, response_tvalid[p], response_tready[p], response_tdata[p],
                   response_tlast[p]);
    end
    check_idle_ports();
    settle_slot_events();
    check_step_free();

    stage22 = stage21;
    stage21 = stage20;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
  endtask

  task automatic run_phase(string name, profile_t profile);
    int in_flight;
    for (int c = 0; c < profile.cycles; c++) begin
      if (c == profile.reset_at) begin
        in_flight = 0;
        for (int v = 0; v < VENUE_PORTS; v++) in_flight += venue_expected[v].size();
        for (int p = 0; p < STRATEGY_PORTS; p++) in_flight += response_expected[p].size();
        if (in_flight != 0) cover_reset_in_flight++;
        $display("phase %s: reset at cycle %0d with %0d records in flight", name, cycle, in_flight);
        apply_reset();
      end
      run_cycle(profile, 1'b1);
    end
    $display("phase %s: done at cycle %0d, %0d venue and %0d response records checked", name,
             cycle, records_checked, responses_checked);
  endtask

  // Drain with every port ready, then the model must be back at rest
  task automatic drain();
    profile_t profile;
    int pending;
    int waited;
    waited = 0;
    profile = '{
        cycles: 0,
        load: 0,
        weight_new: 1,
        weight_replace: 0,
        weight_cancel: 0,
        weight_step: 0,
        weight_report: 0,
        weight_query: 0,
        weight_malformed: 0,
        venues: 8'hFF,
        reject: 0,
        ready_on: 100,
        stall_cycles: 1,
        bursty: '0,
        stalled: '0,
        reset_at: -1
    };
    do begin
      run_cycle(profile, 1'b0);
      waited++;
      if (waited > 2000) $fatal(1, "drain stuck at cycle %0d", cycle);
      pending = 0;
      for (int v = 0; v < VENUE_PORTS; v++) pending += venue_expected[v].size();
      for (int p = 0; p < STRATEGY_PORTS; p++) begin
        pending += response_expected[p].size() + slots_owed[p];
      end
    end while (pending != 0 || stage21.kind != KIND_BUBBLE || stage22.kind != KIND_BUBBLE);
    repeat (4) run_cycle(profile, 1'b0);
    for (int v = 0; v < VENUE_PORTS; v++) begin
      if (CREDITS - taken[v] + returned[v] != CREDITS) begin
        $fatal(1, "venue %0d: model holds %0d credits after drain", v,
               CREDITS - taken[v] + returned[v]);
      end
    end
    for (int p = 0; p < STRATEGY_PORTS; p++) begin
      if (slots_used[p] != 0) $fatal(1, "port %0d: %0d slots not returned", p, slots_used[p]);
    end
  endtask

  // Every credit must be free again: 28 orders fit on a stalled venue and
  // the 29th is busy, then cancels take the last four.
  task automatic probe_credits(venue_t venue);
    profile_t profile;
    int accepted;
    profile = '{
        cycles: 0,
        load: 100,
        weight_new: 1,
        weight_replace: 0,
        weight_cancel: 0,
        weight_step: 0,
        weight_report: 0,
        weight_query: 0,
        weight_malformed: 0,
        venues: 8'(1) << venue,
        reject: 0,
        ready_on: 100,
        stall_cycles: 1,
        bursty: '0,
        stalled: 16'(1) << venue,
        reset_at: -1
    };
    accepted = taken[venue];
    for (int c = 0; c < 200; c++) run_cycle(profile, 1'b1);
    profile.weight_new = 0;
    profile.weight_cancel = 1;
    for (int c = 0; c < 200; c++) run_cycle(profile, 1'b1);
    profile.load = 0;
    repeat (4) run_cycle(profile, 1'b0);
    if (taken[venue] - accepted != CREDITS) begin
      $fatal(1, "venue %0d: %0d credits taken by the probe", venue, taken[venue] - accepted);
    end
    drain();
  endtask

  // PHASES
  initial begin
    profile_t saturate;
    profile_t mixed;
    profile_t full_rate;
    profile_t with_reset;

    saturate = '{
        cycles: 12000,
        load: 90,
        weight_new: 30,
        weight_replace: 10,
        weight_cancel: 30,
        weight_step: 8,
        weight_report: 10,
        weight_query: 2,
        weight_malformed: 3,
        venues: 8'b0000_0011,
        reject: 20,
        ready_on: 90,
        stall_cycles: 120,
        bursty: 16'h00FF,
        stalled: '0,
        reset_at: -1
    };
    mixed = '{
        cycles: 15000,
        load: 80,
        weight_new: 30,
        weight_replace: 10,
        weight_cancel: 20,
        weight_step: 5,
        weight_report: 20,
        weight_query: 2,
        weight_malformed: 5,
        venues: 8'hFF,
        reject: 25,
        ready_on: 40,
        stall_cycles: 60,
        bursty: 16'h0F0F,
        stalled: '0,
        reset_at: -1
    };
    full_rate = '{
        cycles: 8000,
        load: 100,
        weight_new: 40,
        weight_replace: 10,
        weight_cancel: 20,
        weight_step: 5,
        weight_report: 15,
        weight_query: 0,
        weight_malformed: 5,
        venues: 8'hFF,
        reject: 30,
        ready_on: 100,
        stall_cycles: 1,
        bursty: '0,
        stalled: '0,
        reset_at: -1
    };
    with_reset = mixed;
    with_reset.cycles = 6000;
    with_reset.ready_on = 20;
    with_reset.venues = 8'b0011_0000;
    with_reset.reset_at = 3000;

    cycle = 0;
    next_sequence = '0;
    rst_n = 1'b0;
    init_active = 1'b1;
    idle_inputs();
    clear_model();
    apply_reset();

    probe_credits(venue_t'(3));
    run_phase("saturate", saturate);
    drain();
    run_phase("mixed", mixed);
    drain();
    run_phase("reset", with_reset);
    drain();
    run_phase("full rate", full_rate);
    drain();
    probe_credits(venue_t'(0));

    $display("coverage: order at 5/4 free %0d/%0d, cancel at 1/0 free %0d/%0d", cover_order_free_5,
             cover_order_free_4, cover_cancel_free_1, cover_cancel_free_0);
    $display("coverage: hypotheses differ, ahead commits %0d, ahead rejected %0d",
             cover_ahead_decides_commit, cover_ahead_decides_reject);
    $display("coverage: return seen at c+2 %0d, unseen at c+1 %0d, step in reserve %0d",
             cover_return_just_seen, cover_return_not_yet_seen, cover_step_in_reserve);
    $display("coverage: first beat on empty port %0d, behind older %0d, double slot events %0d",
             cover_latency_empty_port, cover_latency_behind_older, cover_slot_double_event);
    $display("coverage: resets with records in flight %0d", cover_reset_in_flight);
    $display("coverage: step free count checked with a take in stage 22 %0d",
             cover_step_free_after_take);
    if (cover_order_free_5 == 0 || cover_order_free_4 == 0 || cover_cancel_free_1 == 0 ||
        cover_cancel_free_0 == 0 || cover_ahead_decides_commit == 0 ||
        cover_ahead_decides_reject == 0 || cover_return_just_seen == 0 ||
        cover_return_not_yet_seen == 0 || cover_step_in_reserve == 0 ||
        cover_latency_empty_port == 0 || cover_latency_behind_older == 0 ||
        cover_slot_double_event == 0 || cover_reset_in_flight == 0 ||
        cover_step_free_after_take == 0) begin
      $fatal(1, "a coverage target was not reached");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
