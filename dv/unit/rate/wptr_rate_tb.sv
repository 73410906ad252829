// Unit testbench for wptr_rate against a serial model of the token buckets.
module wptr_rate_tb;
  import wptr_pkg::*;
  import wptr_rate_model_pkg::*;

  localparam longint RING = 64;

  // Cycles from stage 1 to the attribute, vote and accept stages, and from
  // the last session write a slot sees to its stage 1
  localparam longint ATTR_OFFSET = longint'(STAGE_CONFIG) - longint'(STAGE_TXN);
  localparam longint VOTE_OFFSET = longint'(STAGE_D) - longint'(STAGE_TXN);
  localparam longint ACCEPT_OFFSET = longint'(STAGE_D) + 1 - longint'(STAGE_TXN);
  localparam longint PARAMS_OFFSET = longint'(SEQ_POINT_RATE_CONFIG) + longint'(STAGE_TXN);
  localparam int DRAIN_CYCLES = int'(ACCEPT_OFFSET) + 4;
  localparam int DISTANCES = 7;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam longint unsigned INTERVAL_FAST = 384;  // 1,000,000 orders per second
  localparam longint unsigned INTERVAL_SLOW = 384_000_000;  // 1 order per second
  localparam logic [31:0] INTERVAL_MAX = '1;
  localparam logic [15:0] BURST_MAX = '1;
  localparam int RANDOM_CYCLES = 120_000;
  localparam int RANDOM_RESETS = 2;
  localparam int HOT_ACCOUNTS = 6;
  localparam int WARM_ACCOUNTS = 24;

  // OUTCOMES OF TAGGED SLOTS
  localparam int OUTCOME_ACCEPTED = 1;
  localparam int OUTCOME_RATE = 2;
  localparam int OUTCOME_OTHER = 3;

  // PASS MODES
  localparam int PASS_RANDOM = 0;
  localparam int PASS_FORCE = 1;

  // CLOCK AND UNIT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_active;
  logic [11:0] init_address;
  txn_t txn_s1;
  account_attr_t attr_s7;
  logic [STRATEGY_PORTS-1:0][RATE_INTERVAL_W-1:0] csr_interval;
  logic [STRATEGY_PORTS-1:0][RATE_BURST_W-1:0] csr_burst;
  logic csr_write;
  vote_t vote_s21;
  logic accept_s22;

  always #5 clk = !clk;

  wptr_rate u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_address(init_address),
      .sequencer_rate_txn_s1(txn_s1),
      .account_decision_attr_s7(attr_s7),
      .csr_rate_session_interval(csr_interval),
      .csr_rate_session_burst(csr_burst),
      .csr_rate_write(csr_write),
      .rate_decision_vote_s21(vote_s21),
      .decision_rate_accept_s22(accept_s22)
  );

  // SLOTS
  typedef struct {
    bit             valid;
    logic [7:0]     record_type;
    bit             malformed;
    int             session;
    int             account;
    logic [63:0]    cycle;
    bucket_params_t account_params;
    int             pass_mode;
    int             tag;
  } request_t;

  typedef struct {
    bit             valid;
    bit             checked;
    logic [7:0]     record_type;
    bit             malformed;
    int             session;
    int             account;
    logic [63:0]    cycle;
    bucket_params_t session_params;
    bucket_params_t account_params;
    bit             other_pass;
    bit             accept;
    bit             rate_raised;
    int             tag;
  } pipe_slot_t;

  typedef struct {
    int          session;
    bit          burst;
    logic [31:0] value;
  } csr_request_t;

  pipe_slot_t ring[int'(RING)];
  bucket_params_t params_now[STRATEGY_PORTS];
  bucket_params_t params_history[int'(RING)][STRATEGY_PORTS];
  csr_request_t csr_queue[$];
  int outcome[int];

  // MODEL STATE
  logic [63:0] session_tat[STRATEGY_PORTS];
  logic [63:0] account_tat[ACCOUNTS];

  // TESTBENCH STATE
  longint cycle_count;
  int reset_cycles;
  int init_remaining;
  logic [63:0] time_now;
  int next_tag;
  int hot_account[HOT_ACCOUNTS];
  int warm_account[WARM_ACCOUNTS];
  bucket_params_t account_table[ACCOUNTS];
  int previous_session;
  int previous_account;
  bit random_phase;

  // COVERAGE COUNTS
  longint vote_checks;
  longint rate_blocks;
  longint tokens_taken;
  longint hypotheses_split;
  longint session_hits[DISTANCES+1];
  longint account_hits[DISTANCES+1];
  longint random_checked;
  longint random_back_to_back;
  longint interval_zero_checks;
  longint burst_zero_checks;
  longint burst_edges;
  longint slow_edges;
  longint sequence_edges;
  longint resets_in_traffic;
  longint unchecked_accepts;

  // RANDOM HELPERS
  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint unsigned log_uniform(longint unsigned low, longint unsigned high);
    real fraction;
    real value;
    fraction = real'($urandom) / 4294967296.0;
    value = $exp($ln(real'(low)) + fraction * ($ln(real'(high)) - $ln(real'(low))));
    if (value < real'(low)) return low;
    if (value > real'(high)) return high;
    return longint'(value);
  endfunction

  function automatic bucket_params_t random_params();
    bucket_params_t params;
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 12) params.interval = 0;
    else if (pick < 45) params.interval = $urandom_range(32'(INTERVAL_FAST), 2000);
    else if (pick < 50) params.interval = 32'(INTERVAL_SLOW);
    else params.interval = 32'(log_uniform(INTERVAL_FAST, INTERVAL_SLOW));
    pick = $urandom_range(0, 99);
    if (pick < 10) params.burst = 0;
    else if (pick < 50) params.burst = 16'($urandom_range(1, 4));
    else if (pick < 85) params.burst = 16'($urandom_range(5, 64));
    else params.burst = 16'($urandom_range(65, 65535));
    return params;
  endfunction

  function automatic txn_t random_txn();
    logic [$bits(txn_t)-1:0] bits;
    for (int word = 0; word * 32 < $bits(txn_t); word++) begin
      bits[word*32+:32] = $urandom;
    end
    return txn_t'(bits);
  endfunction

  function automatic account_attr_t random_attr();
    logic [$bits(account_attr_t)-1:0] bits;
    for (int word = 0; word * 32 < $bits(account_attr_t); word++) begin
      bits[word*32+:32] = $urandom;
    end
    return account_attr_t'(bits);
  endfunction

  function automatic int ring_index(longint cycle);
    return int'(((cycle % RING) + RING) % RING);
  endfunction

  // STATE CLEARING
  function automatic void clear_state();
    pipe_slot_t empty;
    empty = '{default: 0};
    for (int index = 0; index < int'(RING); index++) begin
      ring[index] = empty;
      for (int session = 0; session < STRATEGY_PORTS; session++) begin
        params_history[index][session] = '0;
      end
    end
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      params_now[session]  = '0;
      session_tat[session] = '0;
    end
    for (int account = 0; account < ACCOUNTS; account++) begin
      account_tat[account] = '0;
    end
    csr_queue.delete();
  endfunction

  // MODEL STEP AT D
  function automatic bit rate_raise(pipe_slot_t slot, logic [63:0] session_state,
                                    logic [63:0] account_state);
    return !(bucket_conforms(session_state, slot.cycle, slot.session_params) &&
             bucket_conforms(account_state, slot.cycle, slot.account_params));
  endfunction

  function automatic void count_hazards(pipe_slot_t slot, longint slot_cycle);
    for (int distance = 1; distance <= DISTANCES; distance++) begin
      pipe_slot_t older;
      older = ring[ring_index(slot_cycle-longint'(distance))];
      if (older.valid && older.checked && older.accept) begin
        if (older.session == slot.session) session_hits[distance]++;
        if (older.account == slot.account) account_hits[distance]++;
      end
    end
  endfunction

  // The slot in stage 21 is compared with the model for both outcomes of
  // the slot in stage 22, whose accept goes out this cycle.
  task automatic check_and_decide();
    int x_index;
    int y_index;
    pipe_slot_t x;
    pipe_slot_t y;
    logic [63:0] session_if_commits;
    logic [63:0] account_if_commits;
    bit raise_if_commits;
    bit raise_if_rejected;
    vote_t expected;

    x_index = ring_index(cycle_count - VOTE_OFFSET);
    y_index = ring_index(cycle_count - ACCEPT_OFFSET);
    x = ring[x_index];
    y = ring[y_index];

    raise_if_commits = 1'b0;
    raise_if_rejected = 1'b0;
    if (x.valid && x.checked) begin
      session_if_commits = session_tat[x.session];
      account_if_commits = account_tat[x.account];
      if (y.valid && y.checked) begin
        if (y.session == x.session) begin
          session_if_commits = bucket_take(session_if_commits, y.cycle, y.session_params.interval);
        end
        if (y.account == x.account) begin
          account_if_commits = bucket_take(account_if_commits, y.cycle, y.account_params.interval);
        end
      end
      raise_if_commits  = rate_raise(x, session_if_commits, account_if_commits);
      raise_if_rejected = rate_raise(x, session_tat[x.session], account_tat[x.account]);
    end

    expected = '0;
    expected.if_ahead_commits[REASON_RATE_LIMIT] = raise_if_commits;
    expected.if_ahead_rejected[REASON_RATE_LIMIT] = raise_if_rejected;
    if (vote_s21 !== expected) begin
      $fatal(1, {
             "vote mismatch at cycle %0d: seen %b/%b expected %b/%b, slot session %0d account %0d",
             " t %0d, session I %0d B %0d, account I %0d B %0d, session TAT %0d account TAT %0d,",
             " ahead checked %0b accepted %0b session %0d account %0d t %0d"}, cycle_count,
             vote_s21.if_ahead_commits[REASON_RATE_LIMIT],
             vote_s21.if_ahead_rejected[REASON_RATE_LIMIT], raise_if_commits, raise_if_rejected,
             x.session, x.account, x.cycle, x.session_params.interval, x.session_params.burst,
             x.account_params.interval, x.account_params.burst, session_tat[x.session],
             account_tat[x.account], y.checked, y.accept, y.session, y.account, y.cycle);
    end

    // Commit the slot ahead
    if (y.valid && y.checked && y.accept) begin
      session_tat[y.session] =
          bucket_take(session_tat[y.session], y.cycle, y.session_params.interval);
      account_tat[y.account] =
          bucket_take(account_tat[y.account], y.cycle, y.account_params.interval);
      tokens_taken++;
    end

    // Decide this slot
    if (x.valid && x.checked) begin
      vote_checks++;
      if (raise_if_commits != raise_if_rejected) hypotheses_split++;
      x.rate_raised = y.accept ? raise_if_commits : raise_if_rejected;
      if (x.rate_raised != rate_raise(x, session_tat[x.session], account_tat[x.account])) begin
        $fatal(1, "testbench hypotheses disagree with the serial model at cycle %0d", cycle_count);
      end
      x.accept = !x.rate_raised && x.other_pass;
      if (x.rate_raised) rate_blocks++;
      if (x.session_params.interval == 0 || x.account_params.interval == 0) begin
        interval_zero_checks++;
      end
      if ((x.session_params.burst == 0 && x.session_params.interval != 0) ||
          (x.account_params.burst == 0 && x.account_params.interval != 0)) begin
        burst_zero_checks++;
      end
      count_hazards(x, cycle_count - VOTE_OFFSET);
    end else begin
      x.accept = x.valid && x.other_pass;
      if (x.accept) unchecked_accepts++;
    end
    if (x.valid && x.tag != 0) begin
      outcome[x.tag] = x.accept ? OUTCOME_ACCEPTED : (x.rate_raised ? OUTCOME_RATE : OUTCOME_OTHER);
    end
    ring[x_index] = x;
  endtask

  // CSR
  // Like the CSR block, the written value is on the outputs in the write cycle.
  task automatic apply_csr();
    csr_write = 1'b0;
    if (rst_n && csr_queue.size() > 0) begin
      csr_request_t request;
      request   = csr_queue.pop_front();
      csr_write = 1'b1;
      if (request.burst) params_now[request.session].burst = request.value[15:0];
      else params_now[request.session].interval = request.value;
    end
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      csr_interval[session] = params_now[session].interval;
      csr_burst[session] = params_now[session].burst;
    end
    params_history[ring_index(cycle_count)] = params_now;
  endtask

  // SLOT PLACEMENT AND DRIVE
  task automatic place(request_t request);
    pipe_slot_t slot;
    bucket_params_t applied[STRATEGY_PORTS];
    slot = '{default: 0};
    if (request.valid && rst_n && init_remaining == 0) begin
      applied = params_history[ring_index(cycle_count-PARAMS_OFFSET)];
      slot.valid = 1'b1;
      slot.record_type = request.record_type;
      slot.malformed = request.malformed;
      slot.checked = !request.malformed &&
          (request.record_type == TYPE_NEW_ORDER || request.record_type == TYPE_REPLACE);
      slot.session = request.session;
      slot.account = request.account;
      slot.cycle = request.cycle;
      slot.session_params = applied[request.session];
      slot.account_params = request.account_params;
      slot.other_pass = (request.pass_mode == PASS_FORCE) || ($urandom_range(0, 99) < 85);
      slot.tag = request.tag;
    end
    ring[ring_index(cycle_count)] = slot;
  endtask

  task automatic drive();
    pipe_slot_t stage1;
    pipe_slot_t stage7;
    pipe_slot_t stage22;
    stage1 = ring[ring_index(cycle_count)];
    stage7 = ring[ring_index(cycle_count-ATTR_OFFSET)];
    stage22 = ring[ring_index(cycle_count-ACCEPT_OFFSET)];

    txn_s1 = random_txn();
    txn_s1.valid = stage1.valid;
    if (stage1.valid) begin
      txn_s1.record_type = stage1.record_type;
      txn_s1.malformed = stage1.malformed;
      txn_s1.session = session_t'(stage1.session);
      txn_s1.account = account_t'(stage1.account);
      txn_s1.cycle = stage1.cycle;
    end

    attr_s7 = random_attr();
    if (stage7.valid && stage7.checked) begin
      attr_s7.rate_interval = stage7.account_params.interval;
      attr_s7.rate_burst = stage7.account_params.burst;
    end

    accept_s22   = stage22.valid && stage22.accept;

    init_active  = init_remaining > 0;
    init_address = 12'(INIT_SWEEP_CYCLES - init_remaining);
    if (init_remaining > 0) init_remaining--;
  endtask

  // One clock cycle with one slot entering stage 1
  task automatic cycle_step(request_t request);
    @(posedge clk);
    #1;
    cycle_count++;
    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      clear_state();
      reset_cycles--;
    end else if (!rst_n) begin
      rst_n = 1'b1;
      init_remaining = INIT_SWEEP_CYCLES;
    end
    if (rst_n) check_and_decide();
    apply_csr();
    place(request);
    drive();
  endtask

  function automatic request_t idle_request();
    request_t request;
    request = '{default: 0};
    request.valid = 1'b0;
    return request;
  endfunction

  function automatic request_t order_request(int session, int account,
                                             bucket_params_t account_params, logic [63:0] cycle,
                                             int pass_mode, int tag);
    request_t request;
    request.valid = 1'b1;
    request.record_type = TYPE_NEW_ORDER;
    request.malformed = 1'b0;
    request.session = session;
    request.account = account;
    request.cycle = cycle;
    request.account_params = account_params;
    request.pass_mode = pass_mode;
    request.tag = tag;
    return request;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) cycle_step(idle_request());
  endtask

  task automatic drain();
    idle(DRAIN_CYCLES);
  endtask

  task automatic reset_and_init(int hold_cycles);
    reset_cycles = hold_cycles;
    while (reset_cycles > 0 || !rst_n || init_remaining > 0) cycle_step(idle_request());
    idle(2);
  endtask

  function automatic int new_tag();
    next_tag++;
    return next_tag;
  endfunction

  task automatic write_session(int session, logic [31:0] interval, logic [15:0] burst);
    csr_queue.push_back('{session: session, burst: 1'b0, value: interval});
    csr_queue.push_back('{session: session, burst: 1'b1, value: 32'(burst)});
    while (csr_queue.size() > 0) cycle_step(idle_request());
    idle(int'(PARAMS_OFFSET));
  endtask

  task automatic clear_sessions();
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      write_session(session, 0, 0);
    end
  endtask

  function automatic logic [63:0] fresh_time(logic [63:0] tat);
    logic [63:0] start;
    start = time_now + 1;
    if (tat >= start) start = tat + 1;
    return start + 64'($urandom_range(0, 1000));
  endfunction

  // BURST EDGE
  // From a full bucket, B orders back to back conform and the next does not.
  task automatic run_burst_edge(bit session_bucket, int repeats);
    for (int run = 0; run < repeats; run++) begin
      int session;
      int account;
      bucket_params_t params;
      bucket_params_t zero;
      int effective;
      int first_tag;
      int accepted;
      logic [63:0] start;
      zero = '0;
      session = $urandom_range(0, STRATEGY_PORTS - 1);
      account = $urandom_range(0, ACCOUNTS - 1);
      params.interval = 32'(log_uniform(INTERVAL_FAST, INTERVAL_SLOW));
      case ($urandom_range(
          0, 9
      ))
        0: params.burst = 0;
        1, 2: params.burst = 1;
        3: params.burst = 2;
        4: params.burst = 16'($urandom_range(300, 370));
        default: params.burst = 16'($urandom_range(3, 40));
      endcase
      if (run == 0) params.interval = 32'(INTERVAL_FAST);
      if (run == 1) params.interval = 32'(INTERVAL_SLOW);
      effective = (params.burst == 0) ? 1 : int'(params.burst);
      if (session_bucket) write_session(session, params.interval, params.burst);
      start = fresh_time(session_bucket ? session_tat[session] : account_tat[account]);
      first_tag = next_tag + 1;
      for (int index = 0; index < effective + 2; index++) begin
        cycle_step(order_request(
                   session,
                   account,
                   session_bucket ? zero : params,
                   start + 64'(index),
                   PASS_FORCE,
                   new_tag()
                   ));
      end
      time_now = start + 64'(effective + 1);
      drain();
      accepted = 0;
      for (int index = 0; index < effective + 2; index++) begin
        int result;
        result = outcome[first_tag+index];
        if (index < effective && result != OUTCOME_ACCEPTED) begin
          $fatal(1, "burst %0d: order %0d of a full bucket was not accepted", effective, index);
        end
        if (index >= effective && result != OUTCOME_RATE) begin
          $fatal(1, "burst %0d: order %0d past the burst was not rate limited", effective, index);
        end
        if (result == OUTCOME_ACCEPTED) accepted++;
      end
      if (accepted == effective) burst_edges++;
      if (session_bucket) write_session(session, 0, 0);
    end
  endtask

  // SLOW-RATE EDGE
  // Pump the bucket far ahead with a huge tolerance, then probe one cycle
  // below and exactly at t = TAT - (B - 1) x I.
  task automatic run_slow_edge(bit session_bucket, int repeats);
    for (int run = 0; run < repeats; run++) begin
      int session;
      int account;
      bucket_params_t pump;
      bucket_params_t probe;
      bucket_params_t zero;
      int pumps;
      logic [63:0] tat;
      logic [63:0] headroom;
      logic [63:0] tolerance;
      logic [63:0] edge_time;
      longint unsigned burst_limit;
      int first_tag;
      zero = '0;
      session = $urandom_range(0, STRATEGY_PORTS - 1);
      account = $urandom_range(0, ACCOUNTS - 1);
      pump.interval = (run % 2 == 0) ? INTERVAL_MAX : 32'(INTERVAL_SLOW);
      pump.burst = BURST_MAX;
      pumps = $urandom_range(1, 120);
      if (run % 5 == 0) time_now = time_now + log_uniform(1000, 64'd1 << 56);

      if (session_bucket) write_session(session, pump.interval, pump.burst);
      for (int index = 0; index < pumps; index++) begin
        time_now = fresh_time(0);
        cycle_step(order_request(
                   session, account, session_bucket ? zero : pump, time_now, PASS_FORCE, 0));
      end
      drain();
      tat = session_bucket ? session_tat[session] : account_tat[account];
      headroom = tat - time_now - 64'd4;

      probe.interval = 32'(log_uniform(INTERVAL_FAST, INTERVAL_SLOW));
      if (run % 4 == 1) probe.interval = 32'(INTERVAL_FAST);
      if (run % 4 == 2) probe.interval = 32'(INTERVAL_SLOW);
      burst_limit = headroom / 64'(probe.interval) + 1;
      if (burst_limit > 65535) burst_limit = 65535;
      probe.burst = 16'(log_uniform(1, burst_limit));
      if (run % 7 == 3) probe.burst = 0;
      if (run % 7 == 4) probe.burst = 16'(burst_limit);
      tolerance = (probe.burst == 0) ? 0 : 64'(probe.burst - 1) * 64'(probe.interval);
      edge_time = tat - tolerance;
      if (edge_time <= time_now + 1) $fatal(1, "slow edge setup left no room below the edge");

      if (session_bucket) write_session(session, probe.interval, probe.burst);
      first_tag = next_tag + 1;
      cycle_step(
          order_request(
          session, account, session_bucket ? zero : probe, edge_time - 1, PASS_FORCE, new_tag()));
      cycle_step(order_request(
                 session, account, session_bucket ? zero : probe, edge_time, PASS_FORCE, new_tag()
                 ));
      time_now = edge_time;
      drain();
      if (outcome[first_tag] != OUTCOME_RATE || outcome[first_tag+1] != OUTCOME_ACCEPTED) begin
        $fatal(1, "slow edge I %0d B %0d TAT %0d: outcomes %0d %0d, expected rate then accept",
               probe.interval, probe.burst, tat, outcome[first_tag], outcome[first_tag+1]);
      end

      // I = 0 conforms even far below the TAT
      probe.interval = 0;
      probe.burst = 16'($urandom_range(0, 3));
      if (session_bucket) write_session(session, probe.interval, probe.burst);
      first_tag = next_tag + 1;
      time_now  = fresh_time(0);
      cycle_step(order_request(
                 session, account, session_bucket ? zero : probe, time_now, PASS_FORCE, new_tag()));
      drain();
      if (outcome[first_tag] != OUTCOME_ACCEPTED) begin
        $fatal(1, "interval 0 below the TAT was not accepted");
      end
      slow_edges++;
      if (session_bucket) write_session(session, 0, 0);
    end
  endtask

  // SEQUENCE POINT
  // A write in cycle c reaches slots sequenced in c + 2, not c + 1. Slots
  // enter stage 1 one cycle after sequencing.
  task automatic run_sequence_point(int repeats);
    for (int run = 0; run < repeats; run++) begin
      int session;
      int account;
      bucket_params_t zero;
      logic [31:0] interval;
      int first_tag;
      int expected[4];
      bit burst_case;
      zero = '0;
      burst_case = run % 2 == 1;
      session = $urandom_range(0, STRATEGY_PORTS - 1);
      account = $urandom_range(0, ACCOUNTS - 1);
      interval = 32'(log_uniform(100_000, INTERVAL_SLOW));

      // Three tokens taken at once leave the TAT about 3 x I ahead
      write_session(session, interval, burst_case ? 16'd3 : 16'd1);
      time_now = fresh_time(session_tat[session]);
      for (int index = 0; index < (burst_case ? 3 : 1); index++) begin
        cycle_step(order_request(session, account, zero, time_now, PASS_FORCE, 0));
        time_now++;
      end
      drain();

      // The write is in the first of these steps, cycle c
      if (burst_case) csr_queue.push_back('{session: session, burst: 1'b1, value: 32'd5});
      else csr_queue.push_back('{session: session, burst: 1'b0, value: 32'd0});
      first_tag = next_tag + 1;
      for (int index = 0; index < 4; index++) begin
        time_now++;
        cycle_step(order_request(session, account, zero, time_now, PASS_FORCE, new_tag()));
      end
      drain();
      expected = '{OUTCOME_RATE, OUTCOME_RATE, OUTCOME_RATE, OUTCOME_ACCEPTED};
      for (int index = 0; index < 4; index++) begin
        if (outcome[first_tag+index] != expected[index]) begin
          $fatal(1, "sequence point: slot sequenced at c + %0d has outcome %0d, expected %0d",
                 index - 1, outcome[first_tag+index], expected[index]);
        end
      end
      sequence_edges++;
      write_session(session, 0, 0);
    end
  endtask

  // RANDOM TRAFFIC
  function automatic logic [7:0] random_type(output bit malformed);
    int pick;
    pick = $urandom_range(0, 99);
    malformed = 1'b0;
    if (pick < 50) return TYPE_NEW_ORDER;
    if (pick < 70) return TYPE_REPLACE;
    if (pick < 85) return TYPE_CANCEL;
    if (pick < 90) begin
      malformed = 1'b1;
      return ($urandom_range(0, 1) == 0) ? TYPE_NEW_ORDER : TYPE_REPLACE;
    end
    case ($urandom_range(
        0, 3
    ))
      0: return TYPE_FILL;
      1: return TYPE_CANCELED;
      2: return TYPE_MASS_CANCEL;
      default: return 8'($urandom_range(0, 255));
    endcase
  endfunction

  function automatic int random_account();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 55) return hot_account[$urandom_range(0, HOT_ACCOUNTS-1)];
    if (pick < 85) return warm_account[$urandom_range(0, WARM_ACCOUNTS-1)];
    return $urandom_range(0, ACCOUNTS - 1);
  endfunction

  function automatic logic [63:0] random_step();
    int pick;
    pick = $urandom_range(0, 999);
    if (pick < 900) return 1;
    if (pick < 990) return log_uniform(2, 2_000_000);
    return log_uniform(2_000_000, 64'd1 << 40);
  endfunction

  task automatic run_random(int cycles);
    int reset_at[RANDOM_RESETS];
    for (int index = 0; index < RANDOM_RESETS; index++) begin
      reset_at[index] = $urandom_range(
          (index * 2 + 1) * cycles / (RANDOM_RESETS * 2 + 1),
          (index * 2 + 2) * cycles / (RANDOM_RESETS * 2 + 1)
      );
    end
    for (int index = 0; index < HOT_ACCOUNTS; index++) begin
      hot_account[index] = $urandom_range(0, ACCOUNTS - 1);
    end
    for (int index = 0; index < WARM_ACCOUNTS; index++) begin
      warm_account[index] = $urandom_range(0, ACCOUNTS - 1);
    end
    for (int account = 0; account < ACCOUNTS; account++) begin
      account_table[account] = random_params();
    end
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      bucket_params_t params;
      params = random_params();
      csr_queue.push_back('{session: session, burst: 1'b0, value: params.interval});
      csr_queue.push_back('{session: session, burst: 1'b1, value: 32'(params.burst)});
    end
    previous_session = 0;
    previous_account = hot_account[0];
    random_phase = 1'b1;

    for (int step = 0; step < cycles; step++) begin
      request_t request;
      bit malformed;
      int pick;

      for (int index = 0; index < RANDOM_RESETS; index++) begin
        if (step == reset_at[index]) begin
          random_phase = 1'b0;
          reset_and_init($urandom_range(1, 5));
          resets_in_traffic++;
          for (int session = 0; session < STRATEGY_PORTS; session++) begin
            bucket_params_t params;
            params = random_params();
            csr_queue.push_back('{session: session, burst: 1'b0, value: params.interval});
            csr_queue.push_back('{session: session, burst: 1'b1, value: 32'(params.burst)});
          end
          random_phase = 1'b1;
        end
      end

      // Parameter changes: a session write, or an account entry as after a commit
      if ($urandom_range(0, 299) == 0 && csr_queue.size() == 0) begin
        bucket_params_t params;
        int session;
        params  = random_params();
        session = $urandom_range(0, STRATEGY_PORTS - 1);
        if ($urandom_range(0, 1) == 0) begin
          csr_queue.push_back('{session: session, burst: 1'b0, value: params.interval});
        end else begin
          csr_queue.push_back('{session: session, burst: 1'b1, value: 32'(params.burst)});
        end
      end
      if ($urandom_range(0, 199) == 0) begin
        account_table[hot_account[$urandom_range(0, HOT_ACCOUNTS-1)]] = random_params();
      end

      request = idle_request();
      if ($urandom_range(0, 99) < 92) begin
        request.valid = 1'b1;
        request.record_type = random_type(malformed);
        request.malformed = malformed;
        pick = $urandom_range(0, 99);
        if (pick < 22) begin
          request.session = previous_session;
          request.account = previous_account;
        end else if (pick < 34) begin
          request.session = previous_session;
          request.account = random_account();
        end else if (pick < 46) begin
          request.session = $urandom_range(0, STRATEGY_PORTS - 1);
          request.account = previous_account;
        end else begin
          request.session = $urandom_range(0, STRATEGY_PORTS - 1);
          request.account = random_account();
        end
        request.account_params = account_table[request.account];
        request.pass_mode = PASS_RANDOM;
        request.tag = 0;
        if (request.malformed || !(request.record_type == TYPE_NEW_ORDER ||
                                   request.record_type == TYPE_REPLACE)) begin
          request.cycle = random64();
        end else begin
          time_now = time_now + random_step();
          request.cycle = time_now;
          random_checked++;
          if (request.session == previous_session && request.account == previous_account) begin
            random_back_to_back++;
          end
        end
        previous_session = request.session;
        previous_account = request.account;
      end
      cycle_step(request);
    end
    random_phase = 1'b0;
    drain();
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // MAIN
  initial begin
    cycle_count = 0;
    next_tag = 0;
    time_now = 64'd1_000;
    init_remaining = 0;
    csr_write = 1'b0;
    csr_interval = '0;
    csr_burst = '0;
    txn_s1 = random_txn();
    txn_s1.valid = 1'b0;
    attr_s7 = random_attr();
    accept_s22 = 1'b0;
    init_active = 1'b0;
    init_address = '0;
    clear_state();

    reset_and_init(4);
    run_burst_edge(1'b0, 40);
    run_burst_edge(1'b1, 24);
    run_slow_edge(1'b0, 40);
    run_slow_edge(1'b1, 24);
    run_sequence_point(16);
    clear_sessions();
    run_random(RANDOM_CYCLES);

    $display("votes %0d, rate blocks %0d, tokens %0d, split hypotheses %0d", vote_checks,
             rate_blocks, tokens_taken, hypotheses_split);
    for (int distance = 1; distance <= DISTANCES; distance++) begin
      $display("tokens taken %0d ahead in the same bucket: session %0d, account %0d", distance,
               session_hits[distance], account_hits[distance]);
    end
    $display("random checked %0d, back to back %0d, I = 0 %0d, B = 0 %0d, unchecked accepts %0d",
             random_checked, random_back_to_back, interval_zero_checks, burst_zero_checks,
             unchecked_accepts);
    $display("burst edges %0d, slow edges %0d, sequence points %0d, resets %0d", burst_edges,
             slow_edges, sequence_edges, resets_in_traffic);

    if (burst_edges != 64 || slow_edges != 64 || sequence_edges != 16) begin
      $fatal(1, "a directed case did not complete");
    end
    if (resets_in_traffic != longint'(RANDOM_RESETS)) $fatal(1, "reset in traffic missed");
    if (random_back_to_back * 10 < random_checked) $fatal(1, "too few back-to-back slots");
    if (rate_blocks < 1000 || tokens_taken < 1000) $fatal(1, "too few blocks or tokens");
    if (hypotheses_split < 500) $fatal(1, "vote hypotheses rarely differed");
    if (interval_zero_checks < 100 || burst_zero_checks < 100) $fatal(1, "I = 0 or B = 0 rare");
    if (unchecked_accepts < 100) $fatal(1, "too few accepted slots without a token");
    for (int distance = 1; distance <= DISTANCES; distance++) begin
      if (session_hits[distance] < 100 || account_hits[distance] < 100) begin
        $fatal(1, "too few same-bucket tokens taken at distance %0d", distance);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
