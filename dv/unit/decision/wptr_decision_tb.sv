// Decision unit testbench against a model of the reason table and the vote selection.
module wptr_decision_tb;
  import wptr_pkg::*;

  // RUN LENGTH
  localparam int DECISION_STAGE = 21;
  localparam int EVENT_LEAD = 2;  // an event in cycle c is seen by decisions in c + 2 on
  localparam int LAST_EVENT = DECISION_STAGE - EVENT_LEAD;  // from sequencing
  localparam int REASON_CODES = 28;
  localparam int DIRECTED_CYCLES = 1500;
  localparam int GAP_CYCLES = 40;
  localparam int TIMING_CYCLES = 3000;
  localparam int RANDOM_CYCLES = 20000;
  localparam int TIMING_FIRST = DIRECTED_CYCLES + GAP_CYCLES;
  localparam int RANDOM_FIRST = TIMING_FIRST + TIMING_CYCLES + GAP_CYCLES;
  localparam int TOTAL_CYCLES = RANDOM_FIRST + RANDOM_CYCLES + GAP_CYCLES;
  localparam int WATCHDOG_CYCLES = TOTAL_CYCLES + 1000;

  // Index pools. Directed kills use indices of their own so that a kill set
  // for one transaction never reaches another.
  localparam int COMMON_ACCOUNTS = 2048;
  localparam int COMMON_GROUPS = 512;
  localparam int COMMON_FIRMS = 128;

  typedef enum int {
    TXN_BUBBLE,
    TXN_NEW,
    TXN_REPLACE,
    TXN_CANCEL,
    TXN_MALFORMED,
    TXN_REPORT,
    TXN_STEP,
    TXN_QUERY
  } txn_kind_e;

  typedef struct {
    txn_kind_e        kind;
    txn_t             txn;
    logic             fail_closed;
    instrument_attr_t instrument;
    tick_table_t      ticks;
    reference_t       reference;
    account_attr_t    account;
    order_view_t      view;
    level_limits_t    group_limits;
    level_limits_t    firm_limits;
    arith_out_t       arith;
    vote_t            order_vote;
    vote_t            position_vote;
    vote_t            egress_vote;
    vote_t            rate_vote;
    handle_t          handle;
  } stimulus_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  txn_t txn_s1;
  logic fail_closed_s2;
  instrument_attr_t instrument_s7;
  tick_table_t ticks_s7;
  reference_t reference_s7;
  account_attr_t account_s7;
  order_view_t view_s7;
  arith_in_t operands_s7;
  level_select_t account_levels_s7;
  level_select_t position_levels_s7;
  level_limits_t group_limits_s10;
  level_limits_t firm_limits_s10;
  arith_limits_t arith_limits_s10;
  arith_out_t arith_s19;
  logic kill_lookup_valid_s20;
  account_t kill_lookup_account_s20;
  group_t kill_lookup_group_s20;
  firm_t kill_lookup_firm_s20;
  credit_request_t credit_s20;
  logic gate_open;
  logic [7:0] strategy_link_up;
  logic [7:0] venue_link_up;
  vote_t order_vote_s21;
  vote_t position_vote_s21;
  vote_t egress_vote_s21;
  vote_t rate_vote_s21;
  logic kill_s21;
  handle_t handle_s22;
  logic order_accept_s22;
  logic position_accept_s22;
  logic egress_accept_s22;
  decided_t audit_decided_s22;
  decided_t egress_decided_s22;
  decided_t csr_decided_s22;
  decided_t mass_cancel_decided_s22;

  always #5 clk = !clk;

  wptr_decision u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sequencer_decision_txn_s1(txn_s1),
      .audit_decision_fail_closed_s2(fail_closed_s2),
      .instrument_decision_attr_s7(instrument_s7),
      .instrument_decision_ticks_s7(ticks_s7),
      .instrument_decision_reference_s7(reference_s7),
      .account_decision_attr_s7(account_s7),
      .order_decision_view_s7(view_s7),
      .decision_arith_operands_s7(operands_s7),
      .decision_account_level_select_s7(account_levels_s7),
      .decision_position_levels_s7(position_levels_s7),
      .account_decision_group_limits_s10(group_limits_s10),
      .account_decision_firm_limits_s10(firm_limits_s10),
      .decision_arith_limits_s10(arith_limits_s10),
      .arith_decision_result_s19(arith_s19),
      .decision_account_kill_lookup_valid_s20(kill_lookup_valid_s20),
      .decision_account_kill_lookup_account_s20(kill_lookup_account_s20),
      .decision_account_kill_lookup_group_s20(kill_lookup_group_s20),
      .decision_account_kill_lookup_firm_s20(kill_lookup_firm_s20),
      .decision_egress_credit_s20(credit_s20),
      .csr_decision_gate_open(gate_open),
      .strategy_link_up(strategy_link_up),
      .venue_link_up(venue_link_up),
      .order_decision_vote_s21(order_vote_s21),
      .position_decision_vote_s21(position_vote_s21),
      .egress_decision_vote_s21(egress_vote_s21),
      .rate_decision_vote_s21(rate_vote_s21),
      .account_decision_kill_s21(kill_s21),
      .order_decision_handle_s22(handle_s22),
      .decision_order_accept_s22(order_accept_s22),
      .decision_position_accept_s22(position_accept_s22),
      .decision_egress_accept_s22(egress_accept_s22),
      .decision_audit_decided_s22(audit_decided_s22),
      .decision_egress_decided_s22(egress_decided_s22),
      .decision_csr_decided_s22(csr_decided_s22),
      .decision_mass_cancel_decided_s22(mass_cancel_decided_s22)
  );

  // SCHEDULE
  stimulus_t schedule[TOTAL_CYCLES];
  logic gate_write[TOTAL_CYCLES];
  logic gate_value[TOTAL_CYCLES];
  logic [7:0] strategy_links[TOTAL_CYCLES];
  logic [7:0] venue_links[TOTAL_CYCLES];
  kill_command_t kill_commands[TOTAL_CYCLES];

  // CONTROL REGISTER AND ACCOUNT KILL STAGE
  // The gate level comes from a flop written in the handshake cycle, and the
  // kill bits answer a lookup one cycle later, as the account unit does.
  logic gate_write_now;
  logic gate_value_now;
  kill_command_t kill_command_now;
  logic kill_global_q;
  logic [FIRMS-1:0] kill_firm_q;
  logic [GROUPS-1:0] kill_group_q;
  logic [ACCOUNTS-1:0] kill_account_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_open <= 1'b0;
    end else if (gate_write_now) begin
      gate_open <= gate_value_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_global_q  <= 1'b0;
      kill_firm_q    <= '0;
      kill_group_q   <= '0;
      kill_account_q <= '0;
      kill_s21       <= 1'b0;
    end else begin
      if (kill_command_now.valid) begin
        case (kill_command_now.level)
          KILL_GLOBAL: kill_global_q <= kill_command_now.value;
          KILL_FIRM: kill_firm_q[kill_command_now.index[FIRM_W-1:0]] <= kill_command_now.value;
          KILL_GROUP: kill_group_q[kill_command_now.index[GROUP_W-1:0]] <= kill_command_now.value;
          default: kill_account_q[kill_command_now.index] <= kill_command_now.value;
        endcase
      end
      kill_s21 <= kill_lookup_valid_s20 && (kill_global_q || kill_account_q[kill_lookup_account_s20]
          || kill_group_q[kill_lookup_group_s20] || kill_firm_q[kill_lookup_firm_s20]);
    end
  end

  // HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [2047:0] random_bits();
    logic [2047:0] bits;
    for (int word = 0; word < 64; word++) begin
      bits[32*word+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic quantity_t less_floor(quantity_t value, quantity_t floor);
    return value > floor ? value - floor : '0;
  endfunction

  function automatic bit is_strategy(txn_kind_e kind);
    return kind == TXN_NEW || kind == TXN_REPLACE || kind == TXN_CANCEL || kind == TXN_MALFORMED;
  endfunction

  function automatic bit is_checked(txn_kind_e kind);
    return kind == TXN_NEW || kind == TXN_REPLACE || kind == TXN_CANCEL;
  endfunction

  // REASON TABLE
  // Types each reason code applies to, N new order, R replace, C cancel.
  function automatic string reason_types(int code);
    case (code)
      1: return "NRC";
      2, 3, 4, 5, 6: return "NR";
      7: return "NRC";
      8: return "N";
      9, 10: return "RC";
      11: return "R";
      12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23: return "NR";
      24, 25, 26: return "N";
      27: return "NRC";
      28: return "NR";
      default: return "";
    endcase
  endfunction

  function automatic bit applies(int code, txn_kind_e kind);
    string types;
    byte   letter;
    types = reason_types(code);
    case (kind)
      TXN_NEW: letter = "N";
      TXN_REPLACE: letter = "R";
      TXN_CANCEL: letter = "C";
      default: return 1'b0;
    endcase
    for (int i = 0; i < types.len(); i++) begin
      if (types[i] == letter) return 1'b1;
    end
    return 1'b0;
  endfunction

  typedef enum int {
    FROM_MALFORMED,
    FROM_GATE,
    FROM_SESSION,
    FROM_KILL,
    FROM_INSTRUMENT,
    FROM_VENUE_MASK,
    FROM_VENUE_LINK,
    FROM_ORDER,
    FROM_ARITH,
    FROM_RATE,
    FROM_POSITION,
    FROM_EGRESS,
    FROM_AUDIT
  } reason_source_e;

  function automatic reason_source_e reason_source(int code);
    case (code)
      1: return FROM_MALFORMED;
      2: return FROM_GATE;
      3: return FROM_SESSION;
      4: return FROM_KILL;
      5: return FROM_INSTRUMENT;
      6: return FROM_VENUE_MASK;
      7: return FROM_VENUE_LINK;
      8, 9, 10, 11, 25, 26: return FROM_ORDER;
      12, 13, 14, 15, 16, 17, 18: return FROM_ARITH;
      19: return FROM_RATE;
      20, 21, 22, 23, 24: return FROM_POSITION;
      27: return FROM_EGRESS;
      default: return FROM_AUDIT;
    endcase
  endfunction

  function automatic reason_mask_t code_bit(int code);
    reason_mask_t mask;
    mask = '0;
    mask[code] = 1'b1;
    return mask;
  endfunction

  // A vote from a unit raises one of that unit's own codes
  function automatic reason_mask_t random_unit_reason(reason_source_e unit, int percent);
    int codes[$];
    if (!chance(percent)) return '0;
    for (int code = 1; code <= REASON_CODES; code++) begin
      if (reason_source(code) == unit) codes.push_back(code);
    end
    return code_bit(codes[$urandom_range(codes.size()-1, 0)]);
  endfunction

  function automatic vote_t random_vote(reason_source_e unit, int percent);
    vote_t vote;
    vote.if_ahead_commits = random_unit_reason(unit, percent);
    vote.if_ahead_rejected = chance(50) ? vote.if_ahead_commits : random_unit_reason(unit, percent);
    return vote;
  endfunction

  // STIMULUS
  function automatic stimulus_t bubble();
    stimulus_t s;
    logic [2047:0] bits;
    s.kind = TXN_BUBBLE;
    bits = random_bits();
    s.txn = bits[$bits(txn_t)-1:0];
    s.txn.valid = 1'b0;
    s.fail_closed = 1'($urandom);
    bits = random_bits();
    s.instrument = bits[$bits(instrument_attr_t)-1:0];
    bits = random_bits();
    s.ticks = bits[$bits(tick_table_t)-1:0];
    s.reference = {1'($urandom), random_word(), random_word()};
    bits = random_bits();
    s.account = bits[$bits(account_attr_t)-1:0];
    bits = random_bits();
    s.view = bits[$bits(order_view_t)-1:0];
    bits = random_bits();
    s.group_limits = bits[$bits(level_limits_t)-1:0];
    bits = random_bits();
    s.firm_limits = bits[$bits(level_limits_t)-1:0];
    bits = random_bits();
    s.arith = bits[$bits(arith_out_t)-1:0];
    s.order_vote = vote_t'(random_word());
    s.position_vote = vote_t'(random_word());
    s.egress_vote = vote_t'(random_word());
    s.rate_vote = vote_t'(random_word());
    s.handle = random_word();
    return s;
  endfunction

  sequence_t next_sequence;

  // Any transaction, with every check passing unless the kind decides otherwise
  function automatic stimulus_t clean(txn_kind_e kind, int cycle, int accounts, int groups,
                                      int firms);
    stimulus_t s;
    logic [7:0] record_type;
    s = bubble();
    s.kind = kind;
    s.txn.valid = 1'b1;
    s.txn.malformed = 1'b0;
    s.txn.session = session_t'($urandom);
    s.txn.venue = venue_t'($urandom);
    s.txn.side = side_e'($urandom_range(1, 0));
    s.txn.account = account_t'($urandom_range(accounts - 1, 0));
    s.txn.instrument = instrument_t'($urandom);
    s.txn.sequence_number = next_sequence;
    s.txn.cycle = cycle_t'(cycle);
    next_sequence++;
    case (kind)
      TXN_NEW: record_type = TYPE_NEW_ORDER;
      TXN_REPLACE: record_type = TYPE_REPLACE;
      TXN_CANCEL: record_type = TYPE_CANCEL;
      TXN_MALFORMED: record_type = 8'($urandom);
      TXN_REPORT: record_type = 8'($urandom_range(8'h27, 8'h21));
      TXN_STEP: record_type = TYPE_MASS_CANCEL;
      default: record_type = TYPE_EXPOSURE_QUERY;
    endcase
    s.txn.record_type = record_type;
    case (kind)
      TXN_REPORT: s.txn.source = SOURCE_REPORT_BASE + source_t'(s.txn.venue);
      TXN_STEP: s.txn.source = SOURCE_MASS_CANCEL;
      TXN_QUERY: s.txn.source = SOURCE_HOST_QUERY;
      default: s.txn.source = source_t'(s.txn.session);
    endcase
    s.txn.malformed = kind == TXN_MALFORMED;

    // Quantities near each other so that the clamps and minimums matter
    if (chance(70)) begin
      s.txn.quantity = quantity_t'($urandom_range(120, 0));
    end

    s.fail_closed = 1'b0;
    s.instrument.trading_state = TRADING_OPEN;
    s.instrument.venue_mask = 8'hFF;
    s.account.session_mask = 8'hFF;
    s.account.group = group_t'($urandom_range(groups - 1, 0));
    s.account.firm = firm_t'($urandom_range(firms - 1, 0));

    // Order view
    s.view.report_outcome = '0;
    s.view.base_kind = base_kind_e'($urandom_range(2, 0));
    if (kind == TXN_QUERY || kind == TXN_MALFORMED && chance(50)) begin
      s.view = '0;
    end
    if (s.view.base_kind != BASE_NONE) begin
      if (chance(75)) begin
        s.view.account = s.txn.account;
        s.view.instrument = s.txn.instrument;
        s.view.side = s.txn.side;
        s.view.venue = s.txn.venue;
      end else if (chance(50)) begin
        s.view.account = account_t'($urandom_range(accounts - 1, 0));
      end
      s.view.group = group_t'($urandom_range(groups - 1, 0));
      s.view.firm  = firm_t'($urandom_range(firms - 1, 0));
      if (chance(80)) begin
        s.view.total = quantity_t'($urandom_range(100, 1));
        s.view.filled = quantity_t'($urandom_range(110, 0));
        s.view.pending_total = quantity_t'($urandom_range(120, 0));
      end
      if (s.view.base_kind == BASE_YOUNG) begin
        s.view.filled = '0;
        s.view.pending_price = '0;
        s.view.pending_total = '0;
      end
    end
    if (kind == TXN_REPORT) begin
      if (chance(8)) begin
        s.txn.malformed = 1'b1;
        s.view = '0;
        s.view.report_outcome = 8'(REASON_MALFORMED);
      end else if (chance(45)) begin
        s.view = '0;
        s.view.report_outcome = chance(50) ? 8'(OUTCOME_STALE_HANDLE) : 8'(OUTCOME_EPOCH_MISMATCH);
      end else begin
        s.view.base_kind = BASE_INDEX;
        case ($urandom_range(
            9, 0
        ))
          0: s.view.report_outcome = 8'(OUTCOME_ECHO_MISMATCH);
          1: s.view.report_outcome = 8'(OUTCOME_UNEXPECTED);
          2: s.view.report_outcome = 8'(OUTCOME_OVERFILL);
          default: s.view.report_outcome = 8'(REASON_NONE);
        endcase
      end
    end

    s.arith.reasons = '0;
    s.order_vote = '0;
    s.position_vote = '0;
    s.egress_vote = '0;
    s.rate_vote = '0;
    if (kind == TXN_NEW && chance(30)) begin
      s.handle = '0;
    end
    return s;
  endfunction

  function automatic txn_kind_e random_kind();
    int pick;
    pick = $urandom_range(99, 0);
    if (pick < 32) return TXN_NEW;
    if (pick < 47) return TXN_REPLACE;
    if (pick < 62) return TXN_CANCEL;
    if (pick < 67) return TXN_MALFORMED;
    if (pick < 82) return TXN_REPORT;
    if (pick < 86) return TXN_STEP;
    if (pick < 89) return TXN_QUERY;
    return TXN_BUBBLE;
  endfunction

  // Random checks for the random phase; any unit may raise any of its codes
  function automatic void roughen(inout stimulus_t s, input int percent);
    if (chance(percent)) s.fail_closed = 1'b1;
    if (chance(percent)) s.instrument.trading_state = trading_state_e'($urandom_range(2, 0));
    if (chance(percent)) s.instrument.venue_mask = 8'($urandom);
    if (chance(percent)) s.account.session_mask = 8'($urandom);
    for (int code = 12; code <= 18; code++) begin
      if (chance(percent / 2)) s.arith.reasons[code] = 1'b1;
    end
    s.order_vote = random_vote(FROM_ORDER, 2 * percent);
    s.position_vote = random_vote(FROM_POSITION, 2 * percent);
    s.egress_vote = random_vote(FROM_EGRESS, 2 * percent);
    s.rate_vote = random_vote(FROM_RATE, percent);
  endfunction

  // DIRECTED REASONS
  int unique_account;
  int unique_group;
  int unique_firm;

  // Raise one code through the input that carries it, for the transaction
  // sequenced in cycle t only.
  function automatic void raise(inout stimulus_t s, input int t, input int code);
    int event_cycle;
    event_cycle = t + LAST_EVENT;
    case (reason_source(
        code
    ))
      FROM_MALFORMED: begin
        s.kind = TXN_MALFORMED;
        s.txn.malformed = 1'b1;
      end
      FROM_GATE: begin
        gate_write[event_cycle] = 1'b1;
        gate_value[event_cycle] = 1'b0;
        if (!gate_write[event_cycle+1]) begin
          gate_write[event_cycle+1] = 1'b1;
          gate_value[event_cycle+1] = 1'b1;
        end
      end
      FROM_SESSION: s.account.session_mask[s.txn.session] = 1'b0;
      FROM_KILL: begin
        kill_command_t command;
        command.valid = 1'b1;
        command.value = 1'b1;
        case ($urandom_range(
            3, 0
        ))
          0: strategy_links[event_cycle][s.txn.session] = 1'b0;
          1: begin
            command.level = KILL_ACCOUNT;
            command.index = 12'(unique_account);
            s.txn.account = account_t'(unique_account);
            if (s.view.base_kind != BASE_NONE) s.view.account = s.txn.account;
            unique_account++;
            kill_commands[event_cycle] = command;
          end
          2: begin
            command.level = KILL_GROUP;
            command.index = 12'(unique_group);
            s.account.group = group_t'(unique_group);
            s.view.group = group_t'(unique_group);
            unique_group++;
            kill_commands[event_cycle] = command;
          end
          default: begin
            command.level = KILL_FIRM;
            command.index = 12'(unique_firm);
            s.account.firm = firm_t'(unique_firm);
            s.view.firm = firm_t'(unique_firm);
            unique_firm++;
            kill_commands[event_cycle] = command;
          end
        endcase
      end
      FROM_INSTRUMENT: begin
        s.instrument.trading_state = chance(50) ? TRADING_CLOSED : TRADING_HALTED;
      end
      FROM_VENUE_MASK: s.instrument.venue_mask[s.txn.venue] = 1'b0;
      FROM_VENUE_LINK: venue_links[event_cycle][s.txn.venue] = 1'b0;
      FROM_ORDER: begin
        s.order_vote.if_ahead_commits[code]  = 1'b1;
        s.order_vote.if_ahead_rejected[code] = 1'b1;
      end
      FROM_ARITH: s.arith.reasons[code] = 1'b1;
      FROM_RATE: begin
        s.rate_vote.if_ahead_commits[code]  = 1'b1;
        s.rate_vote.if_ahead_rejected[code] = 1'b1;
      end
      FROM_POSITION: begin
        s.position_vote.if_ahead_commits[code]  = 1'b1;
        s.position_vote.if_ahead_rejected[code] = 1'b1;
      end
      FROM_EGRESS: begin
        s.egress_vote.if_ahead_commits[code]  = 1'b1;
        s.egress_vote.if_ahead_rejected[code] = 1'b1;
      end
      default: s.fail_closed = 1'b1;
    endcase
  endfunction

  // SCHEDULE BUILDING
  int planned_pairs;

  task automatic build_schedule();
    int t;
    txn_kind_e kinds[3];
    logic [7:0] strategy_state;
    logic [7:0] venue_state;
    logic gate_state;

    kinds = '{TXN_NEW, TXN_REPLACE, TXN_CANCEL};
    for (int c = 0; c < TOTAL_CYCLES; c++) begin
      schedule[c] = bubble();
      gate_write[c] = 1'b0;
      gate_value[c] = 1'b0;
      strategy_links[c] = 8'hFF;
      venue_links[c] = 8'hFF;
      kill_commands[c] = '0;
    end
    unique_account = COMMON_ACCOUNTS;
    unique_group = COMMON_GROUPS;
    unique_firm = COMMON_FIRMS;
    next_sequence = 64'h0000_0001_0000_0000;

    // Directed: every code alone and every pair, for each type
    gate_write[0] = 1'b1;
    gate_value[0] = 1'b1;
    t = 0;
    planned_pairs = 0;
    for (int first = 1; first <= REASON_CODES; first++) begin
      for (int second = first; second <= REASON_CODES; second++) begin
        foreach (kinds[k]) begin
          if (chance(10)) t++;
          schedule[t] = clean(kinds[k], t, COMMON_ACCOUNTS, COMMON_GROUPS, COMMON_FIRMS);
          raise(schedule[t], t, first);
          if (second != first) raise(schedule[t], t, second);
          planned_pairs++;
          t++;
        end
      end
    end
    if (t > DIRECTED_CYCLES) $fatal(1, "directed phase needs %0d cycles", t);

    // Timing: dense orders against events at every distance
    gate_state = 1'b1;
    strategy_state = 8'hFF;
    venue_state = 8'hFF;
    for (int c = TIMING_FIRST; c < TIMING_FIRST + TIMING_CYCLES; c++) begin
      int pick;
      pick = $urandom_range(99, 0);
      schedule[c] = clean(pick < 60 ? TXN_NEW : pick < 80 ? TXN_REPLACE : TXN_CANCEL, c, 4, 4, 2);
      schedule[c].txn.session = session_t'($urandom_range(3, 0));
      schedule[c].txn.source = source_t'(schedule[c].txn.session);
      schedule[c].txn.venue = venue_t'($urandom_range(3, 0));
      if (chance(25)) begin
        case ($urandom_range(
            4, 0
        ))
          0: begin
            gate_write[c] = 1'b1;
            gate_state = !gate_state;
            gate_value[c] = gate_state;
          end
          1: strategy_state[$urandom_range(3, 0)] ^= 1'b1;
          2: venue_state[$urandom_range(3, 0)] ^= 1'b1;
          default: begin
            kill_commands[c].valid = 1'b1;
            kill_commands[c].level = kill_level_e'($urandom_range(3, 0));
            kill_commands[c].index = 12'($urandom_range(3, 0));
            kill_commands[c].value = chance(50);
          end
        endcase
      end
      strategy_links[c] = strategy_state;
      venue_links[c] = venue_state;
    end
    for (int c = TIMING_FIRST + TIMING_CYCLES; c < RANDOM_FIRST; c++) begin
      strategy_links[c] = strategy_state;
      venue_links[c] = venue_state;
    end

    // Random: every kind, sparse events
    for (int c = RANDOM_FIRST; c < RANDOM_FIRST + RANDOM_CYCLES; c++) begin
      txn_kind_e kind;
      kind = random_kind();
      if (kind != TXN_BUBBLE) begin
        schedule[c] = clean(kind, c, 16, 8, 4);
        if (chance(5)) schedule[c].txn.account = account_t'($urandom_range(COMMON_ACCOUNTS - 1, 0));
        roughen(schedule[c], 6);
      end
      if (chance(2)) begin
        gate_write[c] = 1'b1;
        gate_state = chance(80);
        gate_value[c] = gate_state;
      end
      if (chance(1)) strategy_state[$urandom_range(7, 0)] ^= 1'b1;
      if (chance(1)) venue_state[$urandom_range(7, 0)] ^= 1'b1;
      if (strategy_state != 8'hFF && chance(3)) strategy_state = 8'hFF;
      if (venue_state != 8'hFF && chance(3)) venue_state = 8'hFF;
      if (chance(2)) begin
        kill_commands[c].valid = 1'b1;
        kill_commands[c].level = kill_level_e'($urandom_range(3, 0));
        kill_commands[c].index = 12'($urandom_range(15, 0));
        kill_commands[c].value = chance(30);
      end
      strategy_links[c] = strategy_state;
      venue_links[c] = venue_state;
    end
    for (int c = RANDOM_FIRST + RANDOM_CYCLES; c < TOTAL_CYCLES; c++) begin
      strategy_links[c] = strategy_state;
      venue_links[c] = venue_state;
    end
  endtask

  // MODEL STATE
  // Events are applied in cycle order; a decision in cycle d sees those of
  // cycles up to d - 2.
  int environment_cycle;
  logic model_gate;
  logic model_kill_global;
  logic model_kill_firm[FIRMS];
  logic model_kill_group[GROUPS];
  logic model_kill_account[ACCOUNTS];
  logic model_accept[TOTAL_CYCLES];

  function automatic void environment_reset();
    environment_cycle = -1;
    model_gate = 1'b0;
    model_kill_global = 1'b0;
    foreach (model_kill_firm[i]) model_kill_firm[i] = 1'b0;
    foreach (model_kill_group[i]) model_kill_group[i] = 1'b0;
    foreach (model_kill_account[i]) model_kill_account[i] = 1'b0;
  endfunction

  function automatic void environment_advance(int last_cycle);
    kill_command_t command;
    while (environment_cycle < last_cycle) begin
      environment_cycle++;
      if (gate_write[environment_cycle]) model_gate = gate_value[environment_cycle];
      command = kill_commands[environment_cycle];
      if (command.valid) begin
        case (command.level)
          KILL_GLOBAL: model_kill_global = command.value;
          KILL_FIRM: model_kill_firm[command.index[FIRM_W-1:0]] = command.value;
          KILL_GROUP: model_kill_group[command.index[GROUP_W-1:0]] = command.value;
          default: model_kill_account[command.index] = command.value;
        endcase
      end
    end
  endfunction

  // Group and firm: the account entry's for a new order, the order's own
  // for anything acting on a live order.
  function automatic void model_levels(stimulus_t s, output group_t group, output firm_t firm);
    logic order_levels;
    logic header_equal;
    header_equal = s.view.account == s.txn.account && s.view.instrument == s.txn.instrument
        && s.view.side == s.txn.side && s.view.venue == s.txn.venue;
    case (s.kind)
      TXN_REPLACE, TXN_CANCEL: order_levels = s.view.base_kind != BASE_NONE && header_equal;
      TXN_REPORT, TXN_STEP: order_levels = s.view.base_kind != BASE_NONE;
      default: order_levels = 1'b0;
    endcase
    group = order_levels ? s.view.group : s.account.group;
    firm  = order_levels ? s.view.firm : s.account.firm;
  endfunction

  function automatic logic model_killed(stimulus_t s);
    group_t group;
    firm_t  firm;
    model_levels(s, group, firm);
    return model_kill_global || model_kill_account[s.txn.account] || model_kill_group[group]
        || model_kill_firm[firm];
  endfunction

  function automatic int lowest(reason_mask_t mask);
    for (int code = 1; code <= REASON_CODES; code++) begin
      if (mask[code]) return code;
    end
    return 0;
  endfunction

  // Reasons raised and applicable for a strategy record or a step
  function automatic reason_mask_t model_mask(stimulus_t s, logic ahead_accept, logic gate,
                                              logic killed, logic session_up, logic venue_up);
    reason_mask_t raised;
    vote_t votes;
    if (s.kind == TXN_MALFORMED) return code_bit(1);
    raised = '0;
    votes.if_ahead_commits = s.order_vote.if_ahead_commits | s.position_vote.if_ahead_commits
        | s.egress_vote.if_ahead_commits | s.rate_vote.if_ahead_commits;
    votes.if_ahead_rejected = s.order_vote.if_ahead_rejected
        | s.position_vote.if_ahead_rejected | s.egress_vote.if_ahead_rejected
        | s.rate_vote.if_ahead_rejected;
    if (s.kind == TXN_STEP) begin
      raised = (ahead_accept ? s.order_vote.if_ahead_commits : s.order_vote.if_ahead_rejected)
          & (code_bit(9) | code_bit(10));
      return raised;
    end
    raised[2] = !gate;
    raised[3] = !s.account.session_mask[s.txn.session];
    raised[4] = killed || !session_up;
    raised[5] = s.instrument.trading_state != TRADING_OPEN;
    raised[6] = !s.instrument.venue_mask[s.txn.venue];
    raised[7] = !venue_up;
    raised |= s.arith.reasons;
    raised[28] = s.fail_closed;
    raised |= ahead_accept ? votes.if_ahead_commits : votes.if_ahead_rejected;
    for (int code = 1; code <= REASON_CODES; code++) begin
      if (!applies(code, s.kind)) raised[code] = 1'b0;
    end
    return raised;
  endfunction

  // EXPECTED STAGE OUTPUTS
  function automatic arith_in_t expected_operands(stimulus_t s);
    arith_in_t e;
    quantity_t remaining;
    e = '0;
    e.valid = 1'b1;
    remaining = less_floor(s.view.total, s.view.filled);
    e.b_price = s.view.price;
    e.b_quantity = remaining;
    e.m9 = s.view.m9;
    e.b_m9 = s.view.m9;
    case (s.kind)
      TXN_NEW: begin
        e.check_order = 1'b1;
        e.a_price = s.txn.price;
        e.a_quantity = s.txn.quantity;
        e.b_price = '0;
        e.b_quantity = '0;
        e.m9 = s.instrument.m9;
        e.order_quantity = s.txn.quantity;
      end
      TXN_REPLACE: begin
        e.check_order = 1'b1;
        e.a_price = s.txn.price;
        e.a_quantity = less_floor(s.txn.quantity, s.view.filled);
        e.m9 = s.instrument.m9;
        e.order_quantity = s.txn.quantity;
        e.quantity_floor = s.view.filled;
      end
      TXN_REPORT: begin
        if (!s.txn.malformed && s.txn.record_type == TYPE_FILL) begin
          e.a_price = s.view.price;
          e.a_quantity = s.txn.quantity < remaining ? s.txn.quantity : remaining;
        end else if (!s.txn.malformed && s.txn.record_type == TYPE_REPLACE_ACK) begin
          e.a_price = s.view.pending_price;
          e.a_quantity = less_floor(s.view.pending_total, s.view.filled);
        end
      end
      default: begin
      end
    endcase
    e.instrument_max_quantity = s.instrument.max_order_quantity;
    e.tick_table = s.ticks;
    e.lot_inverse = s.instrument.lot_inverse;
    e.lot_bound = s.instrument.lot_bound;
    e.lot_shift = s.instrument.lot_shift;
    e.collar_bp = s.instrument.collar_bp;
    e.collar_min_width = s.instrument.collar_min_width;
    e.stale_threshold = s.instrument.stale_threshold;
    e.reference_price = s.reference;
    e.ptp = s.txn.ptp;
    return e;
  endfunction

  function automatic credit_request_t expected_credit(stimulus_t s);
    credit_request_t e;
    e = '0;
    case (s.kind)
      TXN_NEW, TXN_REPLACE: e = '{valid: 1'b1, kind: CREDIT_ORDER, venue: s.txn.venue};
      TXN_CANCEL: e = '{valid: 1'b1, kind: CREDIT_CANCEL, venue: s.txn.venue};
      TXN_STEP: e = '{valid: 1'b1, kind: CREDIT_STEP, venue: s.view.venue};
      default: begin
      end
    endcase
    return e;
  endfunction

  // FAILURES
  int cycle;

  function automatic void fail(int t, string what);
    $display("FAIL cycle %0d, transaction sequenced in cycle %0d (kind %s, sequence %0h): %s",
             cycle, t, t >= 0 ? schedule[t].kind.name() : "none",
             t >= 0 ? schedule[t].txn.sequence_number : 0, what);
    $fatal(1, "decision mismatch");
  endfunction

  // COVERAGE
  int cover_outcome[3][REASON_CODES+1];
  int cover_select_commits;
  int cover_select_rejected;
  int cover_select_bubble;
  int cover_gate_edge;
  int cover_kill_edge;
  int cover_session_edge;
  int cover_venue_edge;
  int cover_cancel_unblocked;
  int cover_report_applied;
  int cover_report_discarded;
  int cover_step_accepted;
  int cover_step_skipped;
  int cover_query;
  int cover_malformed;
  int decisions_checked;

  function automatic int type_index(txn_kind_e kind);
    return kind == TXN_NEW ? 0 : kind == TXN_REPLACE ? 1 : 2;
  endfunction

  // CHECKS PER STAGE
  task automatic check_stage7(int x);
    int t;
    t = x - 7;
    if (t >= 0 && schedule[t].kind != TXN_BUBBLE) begin
      arith_in_t expected;
      level_select_t levels;
      expected = expected_operands(schedule[t]);
      if (operands_s7 !== expected) begin
        fail(t, $sformatf(
             {
               "operands a %0d x %0d, b %0d x %0d, m9 %0h, check %b, quantity %0d, floor %0d;",
               " expected a %0d x %0d, b %0d x %0d, m9 %0h, check %b, quantity %0d, floor %0d",
               " (or a pass-through field differs)"
             },
             operands_s7.a_price,
             operands_s7.a_quantity,
             operands_s7.b_price,
             operands_s7.b_quantity,
             operands_s7.m9,
             operands_s7.check_order,
             operands_s7.order_quantity,
             operands_s7.quantity_floor,
             expected.a_price,
             expected.a_quantity,
             expected.b_price,
             expected.b_quantity,
             expected.m9,
             expected.check_order,
             expected.order_quantity,
             expected.quantity_floor
             ));
      end
      levels.valid = 1'b1;
      levels.bank  = schedule[t].txn.bank;
      model_levels(schedule[t], levels.group, levels.firm);
      if (account_levels_s7 !== levels || position_levels_s7 !== levels) begin
        fail(t, $sformatf(
             "level select %0d/%0d and %0d/%0d, expected group %0d firm %0d",
             account_levels_s7.group,
             account_levels_s7.firm,
             position_levels_s7.group,
             position_levels_s7.firm,
             levels.group,
             levels.firm
             ));
      end
    end else if (operands_s7.valid || account_levels_s7.valid || position_levels_s7.valid) begin
      fail(t, "stage 7 outputs valid without a transaction");
    end
  endtask

  task automatic check_stage10(int x);
    int t;
    arith_limits_t expected;
    t = x - 10;
    if (t < 0 || schedule[t].kind == TXN_BUBBLE) return;
    expected.account.max_order_quantity = schedule[t].account.max_order_quantity;
    expected.account.max_order_notional = schedule[t].account.max_order_notional;
    expected.account.open_limit = schedule[t].account.open_limit;
    expected.group = schedule[t].group_limits;
    expected.firm = schedule[t].firm_limits;
    if (arith_limits_s10 !== expected) fail(t, "arithmetic limits at stage 10");
  endtask

  task automatic check_stage20(int x);
    int t;
    stimulus_t s;
    credit_request_t credit;
    logic lookup;
    group_t group;
    firm_t firm;
    t = x - 20;
    if (t < 0 || schedule[t].kind == TXN_BUBBLE) begin
      if (kill_lookup_valid_s20 || credit_s20.valid)
        fail(t, "stage 20 request without a transaction");
      return;
    end
    s = schedule[t];
    lookup = s.kind == TXN_NEW || s.kind == TXN_REPLACE;
    if (kill_lookup_valid_s20 !== lookup)
      fail(t, $sformatf("kill lookup valid %b", kill_lookup_valid_s20));
    if (lookup) begin
      model_levels(s, group, firm);
      if (kill_lookup_account_s20 !== s.txn.account || kill_lookup_group_s20 !== group
          || kill_lookup_firm_s20 !== firm) begin
        fail(t, $sformatf(
             "kill lookup %0d/%0d/%0d, expected %0d/%0d/%0d",
             kill_lookup_account_s20,
             kill_lookup_group_s20,
             kill_lookup_firm_s20,
             s.txn.account,
             group,
             firm
             ));
      end
    end
    credit = expected_credit(s);
    if (credit_s20.valid !== credit.valid
        || credit.valid
        && (credit_s20.kind !== credit.kind || credit_s20.venue !== credit.venue)) begin
      fail(t, $sformatf(
           "credit request %b %s venue %0d, expected %b %s venue %0d",
           credit_s20.valid,
           credit_s20.kind.name(),
           credit_s20.venue,
           credit.valid,
           credit.kind.name(),
           credit.venue
           ));
    end
  endtask

  task automatic check_stage22(int x);
    int t;
    stimulus_t s;
    logic ahead_valid;
    logic ahead_accept;
    logic accept;
    logic [7:0] outcome;
    decided_t d;
    logic gate_before;
    logic killed_before;
    logic killed;
    logic session_up;
    logic session_up_before;
    logic venue_up;
    logic venue_up_before;
    reason_mask_t mask;

    t = x - 22;
    if (t >= 0) begin
      gate_before = model_gate;
    end
    if (t < 0 || schedule[t].kind == TXN_BUBBLE) begin
      if (t >= 0) begin
        environment_advance(t + LAST_EVENT);
        model_accept[t] = 1'b0;
      end
      if (order_accept_s22 || position_accept_s22 || egress_accept_s22
          || egress_decided_s22.txn.valid || egress_decided_s22.send_venue
          || egress_decided_s22.send_response) begin
        fail(t, "stage 22 output without a transaction");
      end
      return;
    end

    s = schedule[t];
    ahead_valid = t >= 1 && schedule[t-1].kind != TXN_BUBBLE;
    ahead_accept = ahead_valid && model_accept[t-1];

    // Environment as of this decision, and as of one cycle earlier
    killed_before = model_killed(s);
    environment_advance(t + LAST_EVENT);
    killed = model_killed(s);
    session_up = strategy_links[t+LAST_EVENT][s.txn.session];
    session_up_before = strategy_links[t+LAST_EVENT-1][s.txn.session];
    venue_up = venue_links[t+LAST_EVENT][s.txn.venue];
    venue_up_before = venue_links[t+LAST_EVENT-1][s.txn.venue];

    case (s.kind)
      TXN_REPORT: begin
        accept = !s.txn.malformed && (s.view.report_outcome == 8'h00
            || s.view.report_outcome == 8'h44);
        outcome = s.txn.malformed ? 8'd1 : s.view.report_outcome;
        if (accept) cover_report_applied++;
        else cover_report_discarded++;
      end
      TXN_QUERY: begin
        accept  = 1'b1;
        outcome = '0;
        cover_query++;
      end
      default: begin
        mask   = model_mask(s, ahead_accept, model_gate, killed, session_up, venue_up);
        accept = mask == '0;
        if (s.kind == TXN_STEP) begin
          outcome = accept ? 8'h00 : 8'h45;
          if (accept) cover_step_accepted++;
          else cover_step_skipped++;
        end else begin
          outcome = 8'(lowest(mask));
        end
        if (s.kind == TXN_MALFORMED) cover_malformed++;

        if (is_checked(s.kind)) begin
          int current;
          current = lowest(mask);
          cover_outcome[type_index(s.kind)][current]++;
          if (lowest(
                  model_mask(s, !ahead_accept, model_gate, killed, session_up, venue_up)
              ) != current) begin
            if (!ahead_valid) cover_select_bubble++;
            else if (ahead_accept) cover_select_commits++;
            else cover_select_rejected++;
          end
          if (lowest(
                  model_mask(s, ahead_accept, gate_before, killed, session_up, venue_up)
              ) != current) begin
            cover_gate_edge++;
          end
          if (lowest(
                  model_mask(s, ahead_accept, model_gate, killed_before, session_up, venue_up)
              ) != current) begin
            cover_kill_edge++;
          end
          if (lowest(
                  model_mask(s, ahead_accept, model_gate, killed, session_up_before, venue_up)
              ) != current) begin
            cover_session_edge++;
          end
          if (lowest(
                  model_mask(s, ahead_accept, model_gate, killed, session_up, venue_up_before)
              ) != current) begin
            cover_venue_edge++;
          end
          if (s.kind == TXN_CANCEL && accept && (!model_gate || killed || !session_up
              || s.fail_closed || !s.account.session_mask[s.txn.session]
              || s.instrument.trading_state != TRADING_OPEN)) begin
            cover_cancel_unblocked++;
          end
        end
      end
    endcase
    model_accept[t] = accept;
    decisions_checked++;

    // Accept ports
    if (order_accept_s22 !== accept || position_accept_s22 !== accept
        || egress_accept_s22 !== accept) begin
      fail(t, $sformatf(
           "accept %b/%b/%b, expected %b",
           order_accept_s22,
           position_accept_s22,
           egress_accept_s22,
           accept
           ));
    end
    if (egress_decided_s22 !== audit_decided_s22 || egress_decided_s22 !== csr_decided_s22 ||
        egress_decided_s22 !== mass_cancel_decided_s22) begin
      fail(t, "decided outputs differ from each other");
    end

    // Decided transaction
    d = egress_decided_s22;
    if (d.accept !== accept || d.outcome !== outcome) begin
      fail(t, $sformatf(
           "decided accept %b outcome %0h, expected accept %b outcome %0h",
           d.accept,
           d.outcome,
           accept,
           outcome
           ));
    end
    if (d.txn.valid !== 1'b1 || d.txn.source !== s.txn.source
        || d.txn.record_type !== s.txn.record_type || d.txn.malformed !== s.txn.malformed
        || d.txn.session !== s.txn.session || d.txn.side !== s.txn.side
        || d.txn.venue !== s.txn.venue || d.txn.instrument !== s.txn.instrument
        || d.txn.account !== s.txn.account || d.txn.client_order_id !== s.txn.client_order_id
        || d.txn.price !== s.txn.price || d.txn.quantity !== s.txn.quantity
        || d.txn.tag !== s.txn.tag || d.txn.sequence_number !== s.txn.sequence_number
        || d.txn.cycle !== s.txn.cycle || d.txn.ptp !== s.txn.ptp
        || d.txn.bank !== s.txn.bank) begin
      fail(t, $sformatf("decided transaction fields differ (sequence %0h)", d.txn.sequence_number));
    end
    if (d.handle !== (s.kind == TXN_NEW && !accept ? handle_t'(0) : s.handle)) begin
      fail(t, $sformatf("handle %0h", d.handle));
    end
    begin
      logic send_venue;
      logic send_response;
      logic [7:0] venue_type;
      send_venue = accept && (s.kind == TXN_NEW || s.kind == TXN_REPLACE || s.kind == TXN_CANCEL
          || s.kind == TXN_STEP);
      send_response = !accept && is_strategy(s.kind);
      venue_type = !send_venue ? 8'h00 : s.kind == TXN_NEW ? 8'h41 :
          s.kind == TXN_REPLACE ? 8'h43 : 8'h42;
      if (d.send_venue !== send_venue || d.send_response !== send_response
          || d.venue_type !== venue_type) begin
        fail(t, $sformatf(
             "venue %b response %b type %0h, expected %b %b %0h",
             d.send_venue,
             d.send_response,
             d.venue_type,
             send_venue,
             send_response,
             venue_type
             ));
      end
    end
    if (d.order_session !== s.view.session || d.order_side !== s.view.side
        || d.order_venue !== s.view.venue || d.order_instrument !== s.view.instrument
        || d.order_account !== s.view.account || d.order_client_id !== s.view.client_order_id) begin
      fail(t, "order fields differ from the view");
    end
  endtask

  // DRIVERS
  stimulus_t idle;

  function automatic stimulus_t at_stage(int x, int stage);
    int t;
    t = x - stage;
    if (t < 0 || t >= TOTAL_CYCLES) return idle;
    return schedule[t];
  endfunction

  task automatic drive(int x);
    stimulus_t s;
    txn_s1 = at_stage(x, 1).txn;
    fail_closed_s2 = at_stage(x, 2).fail_closed;
    s = at_stage(x, 7);
    instrument_s7 = s.instrument;
    ticks_s7 = s.ticks;
    reference_s7 = s.reference;
    account_s7 = s.account;
    view_s7 = s.view;
    s = at_stage(x, 10);
    group_limits_s10 = s.group_limits;
    firm_limits_s10 = s.firm_limits;
    s = at_stage(x, 19);
    arith_s19 = s.arith;
    arith_s19.valid = s.kind != TXN_BUBBLE;
    s = at_stage(x, 21);
    order_vote_s21 = s.order_vote;
    position_vote_s21 = s.position_vote;
    egress_vote_s21 = s.egress_vote;
    rate_vote_s21 = s.rate_vote;
    handle_s22 = at_stage(x, 22).handle;
    if (x >= 0 && x < TOTAL_CYCLES) begin
      gate_write_now = gate_write[x];
      gate_value_now = gate_value[x];
      strategy_link_up = strategy_links[x];
      venue_link_up = venue_links[x];
      kill_command_now = kill_commands[x];
    end else begin
      gate_write_now = 1'b0;
      gate_value_now = 1'b0;
      strategy_link_up = 8'h00;
      venue_link_up = 8'h00;
      kill_command_now = '0;
    end
  endtask

  // RUN
  initial begin
    int watchdog;
    build_schedule();
    idle = bubble();
    environment_reset();
    cycle = -1;
    drive(-100);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < TOTAL_CYCLES; cycle++) begin
      drive(cycle);
      #3;
      check_stage7(cycle);
      check_stage10(cycle);
      check_stage20(cycle);
      check_stage22(cycle);
      @(posedge clk);
      #1;
    end

    $display("directed transactions %0d, decisions checked %0d", planned_pairs, decisions_checked);
    $display("vote select mattered: ahead accepted %0d, ahead rejected %0d, ahead empty %0d",
             cover_select_commits, cover_select_rejected, cover_select_bubble);
    $display("edges at the decision cycle: gate %0d, kill %0d, session link %0d, venue link %0d",
             cover_gate_edge, cover_kill_edge, cover_session_edge, cover_venue_edge);
    $display("cancels accepted past gate, kill, link or fail-closed %0d", cover_cancel_unblocked);
    $display({"reports applied %0d discarded %0d, steps accepted %0d skipped %0d,",
              " queries %0d, malformed %0d"}, cover_report_applied, cover_report_discarded,
               cover_step_accepted, cover_step_skipped, cover_query, cover_malformed);

    // A malformed record is decided as a kind of its own
    for (int code = 2; code <= REASON_CODES; code++) begin
      if (applies(
              code, TXN_NEW
          ) && cover_outcome[0][code] == 0 || applies(
              code, TXN_REPLACE
          ) && cover_outcome[1][code] == 0 || applies(
              code, TXN_CANCEL
          ) && cover_outcome[2][code] == 0) begin
        $fatal(1, "reason %0d never decided for every type it applies to", code);
      end
    end
    if (cover_outcome[0][0] == 0 || cover_outcome[1][0] == 0 || cover_outcome[2][0] == 0) begin
      $fatal(1, "a type was never accepted");
    end
    if (cover_select_commits == 0 || cover_select_rejected == 0 || cover_select_bubble == 0) begin
      $fatal(1, "vote selection not covered for every state of the transaction ahead");
    end
    if (cover_gate_edge == 0 || cover_kill_edge == 0 || cover_session_edge == 0
        || cover_venue_edge == 0) begin
      $fatal(1, "an event kind never changed a decision at its sequence point");
    end
    if (cover_malformed == 0 || cover_cancel_unblocked == 0 || cover_query == 0) begin
      $fatal(1, "malformed records, unblocked cancels or queries not covered");
    end
    if (cover_report_applied == 0 || cover_report_discarded == 0) begin
      $fatal(1, "applied or discarded reports not covered");
    end
    if (cover_step_accepted == 0 || cover_step_skipped == 0) begin
      $fatal(1, "accepted or skipped mass-cancel steps not covered");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES + 10) @(posedge clk);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
