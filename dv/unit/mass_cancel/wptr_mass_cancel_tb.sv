// Mass-cancel walker beside the real session lists, against a serial order model.
module wptr_mass_cancel_tb;

  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
  import wptr_mass_cancel_pkg::*;

  localparam int unsigned PIPE = 64;
  localparam longint PIPE_L = longint'(PIPE);
  localparam longint D_STAGE = longint'(STAGE_D);
  localparam longint F1_STAGE = longint'(STAGE_F1);
  localparam int unsigned SLOT_POOL = 160;
  localparam int unsigned ACCOUNT_POOL = 10;
  localparam int unsigned CREDITS = EGRESS_RECORDS;
  localparam longint FIRST_STEP_DELAY = 8;  // disconnect in c, first step asked in c + 8
  localparam longint QUIET_BOUND = 64'd40_000;
  localparam longint WATCHDOG_CYCLES = 64'd4_000_000;

  typedef enum int {
    T_NONE,
    T_NEW,
    T_CANCEL,
    T_END,
    T_REJECT,
    T_STEP
  } kind_e;

  typedef struct {
    kind_e kind;
    int    session;
    int    slot;
    int    generation;
    int    venue;
    int    account;
    int    bank;
    bit    accepted;       // order created, cancel or step accepted, report applied
    int    order_session;
  } txn_rec_t;

  typedef struct {
    bit live;
    int session;
    int generation;
    int venue;
    int account;
    bit cancel_pending;
  } order_t;

  typedef struct {
    int slot;
    int generation;
    int account;
    bit pending;
    bit cod;  // cancel_on_disconnect in the active bank at the sequence point
  } covered_t;

  class request_c;
    bit host;
    int session;
    bit filter;
    int account;
    longint raise_cycle;
    longint point;  // covers transactions sequenced at or before this cycle
    bit taken;
    covered_t orders[$];
  endclass

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [STRATEGY_PORTS-1:0] link_up;
  logic csr_request;
  wptr_csr_pkg::mass_cancel_command_t csr_command;
  logic csr_ready;
  logic csr_busy;
  logic csr_done;
  logic step_request;
  session_t step_session;
  slot_t step_slot;
  generation_t step_generation;
  venue_t step_venue;
  logic step_grant;
  logic hold;
  logic valid_s0;
  source_t source_s0;
  header_t header_s0;
  logic next_bank;
  credit_count_t [VENUE_PORTS-1:0] credit_free;
  decided_t decided_s22;
  load_write_t load_write;
  links_op_t links_op;
  walker_read_t walker_read;
  logic read_ready;
  links_result_t read_result;
  links_heads_t heads;
  links_remove_t remove_notice;
  links_count_t [STRATEGY_PORTS-1:0] session_count;

  always #5 clk = !clk;

  wptr_order_links u_links (
      .clk(clk),
      .rst_n(rst_n),
      .order_links_op_l0(links_op),
      .walker_links_read_l0(walker_read),
      .links_walker_read_ready(read_ready),
      .links_walker_result_l4(read_result),
      .links_walker_remove_l4(remove_notice),
      .links_walker_head(heads),
      .links_csr_session_count(session_count)
  );

  wptr_mass_cancel u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .strategy_link_up(link_up),
      .csr_mass_cancel_request(csr_request),
      .csr_mass_cancel_command(csr_command),
      .mass_cancel_csr_ready(csr_ready),
      .mass_cancel_csr_busy(csr_busy),
      .mass_cancel_csr_done(csr_done),
      .mass_cancel_arbiter_request(step_request),
      .mass_cancel_arbiter_session(step_session),
      .mass_cancel_arbiter_slot(step_slot),
      .mass_cancel_arbiter_generation(step_generation),
      .mass_cancel_arbiter_venue(step_venue),
      .arbiter_mass_cancel_grant(step_grant),
      .mass_cancel_arbiter_hold(hold),
      .arbiter_sequencer_valid_s0(valid_s0),
      .arbiter_sequencer_source_s0(source_s0),
      .arbiter_sequencer_header_s0(header_s0),
      .sequencer_mass_cancel_bank(next_bank),
      .egress_mass_cancel_credit_free(credit_free),
      .decision_mass_cancel_decided_s22(decided_s22),
      .bank_load_write(load_write),
      .walker_links_read_l0(walker_read),
      .links_walker_read_ready(read_ready),
      .links_walker_result_l4(read_result),
      .links_walker_head(heads),
      .links_walker_remove_l4(remove_notice)
  );

  longint watchdog;
  bit trace = $test$plusargs("trace");

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) $fatal(1, "watchdog after %0d cycles", watchdog);
  end

  // MODEL STATE
  longint cycle;
  bit running;
  txn_rec_t pipe[PIPE];
  order_t orders[int];
  int pool[SLOT_POOL];
  int free_slots[$];
  int generation_of[int];
  int accounts[ACCOUNT_POOL];
  longint last_cancel[longint];  // sequencing cycle of the newest accepted cancel of an order
  int credits[VENUE_PORTS];
  bit stuck[VENUE_PORTS];
  bit cod[2][ACCOUNTS];
  longint cod_changed[int];  // cycle from which the active bit last changed
  int active_bank;
  int bank_of_cycle[PIPE];
  longint commit_cycle;
  longint last_load_cycle;
  bit link_model[STRATEGY_PORTS];
  request_c requests[$];
  bit busy_before;
  bit pending_host;
  wptr_csr_pkg::mass_cancel_command_t pending_command;
  load_write_t pending_loads[$];

  // Traffic weights, in percent of the cycles without a step grant
  int weight_new;
  int weight_cancel;
  int weight_end;
  int weight_reject;
  int grant_percent;
  int end_burst;  // remaining reports sequenced back to back

  // Counts
  int steps_granted;
  int steps_accepted;
  int steps_late;  // logged with 0x45
  int requests_raised;
  int requests_checked;
  int orders_checked;
  int reject_raises;
  int holds;
  int skips;
  int merges;
  int reuses;
  int commits;
  int resets;
  int resets_busy;
  int checks;

  function automatic longint order_key(input int slot, input int generation);
    return (longint'(slot) << 16) | longint'(generation[15:0]);
  endfunction

  function automatic void fail(input string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endfunction

  // BANKS
  // A commit in cycle k switches the bank of transactions sequenced from k + 2.
  function automatic int bank_for(input longint sequence_cycle);
    if (sequence_cycle >= commit_cycle + 2) return active_bank;
    return 1 - active_bank;
  endfunction

  function automatic load_write_t account_write(input int bank, input int account, input bit flag);
    load_write_t write;
    account_entry_t entry;
    entry = account_entry_t'({$urandom, $urandom, $urandom, $urandom});
    entry.cancel_on_disconnect = flag;
    write = '0;
    write.valid = 1'b1;
    write.table_id = TABLE_ACCOUNT;
    write.bank = bank[0];
    write.index = 16'(account);
    write.data = LOAD_ENTRY_W'(entry);
    return write;
  endfunction

  // REQUESTS
  function automatic void raise(input bit host, input int session, input bit filter,
                                input int account);
    request_c request = new();
    request.host = host;
    request.session = session;
    request.filter = filter;
    request.account = account;
    request.raise_cycle = cycle;
    request.point = cycle - (D_STAGE - 1);
    request.taken = 1'b0;
    requests.push_back(request);
    requests_raised++;
  endfunction

  function automatic void take_snapshots();
    foreach (requests[index]) begin
      request_c request = requests[index];
      if (!request.taken && request.point <= cycle - D_STAGE) begin
        request.taken = 1'b1;
        foreach (orders[slot]) begin
          order_t   order = orders[slot];
          covered_t covered;
          if (!order.live || order.session != request.session) continue;
          if (request.host && request.filter && order.account != request.account) continue;
          covered.slot = slot;
          covered.generation = order.generation;
          covered.account = order.account;
          covered.pending = order.cancel_pending;
          covered.cod = cod[bank_for(request.point)][order.account];
          request.orders.push_back(covered);
        end
      end
    end
  endfunction

  // A step must name an order that an open request covers.
  function automatic void check_step(input int session, input int slot, input int generation,
                                     input int bank);
    foreach (requests[index]) begin
      request_c request = requests[index];
      if (!request.taken || request.session != session) continue;
      foreach (request.orders[position]) begin
        covered_t covered = request.orders[position];
        if (covered.slot == slot && covered.generation == generation &&
            (request.host || cod[bank][covered.account])) begin
          return;
        end
      end
    end
    fail($sformatf(
         "step of session %0d names slot %0d generation %0d, covered by no request",
         session,
         slot,
         generation
         ));
  endfunction

  // When busy falls, every covered order has ended, was cancel-pending, or has
  // had a cancel accepted after the sequence point.
  function automatic void check_requests();
    foreach (requests[index]) begin
      request_c request = requests[index];
      if (!request.taken) fail("busy fell before a request reached its sequence point");
      foreach (request.orders[position]) begin
        covered_t covered = request.orders[position];
        longint key = order_key(covered.slot, covered.generation);
        bit ended = !orders.exists(
            covered.slot
        ) || !orders[covered.slot].live || orders[covered.slot].generation != covered.generation;
        bit cancelled = last_cancel.exists(key) && last_cancel[key] > request.point;
        if (!request.host) begin
          if (!covered.cod) continue;
          if (cod_changed.exists(covered.account) && cod_changed[covered.account] > request.point)
            continue;
        end
        orders_checked++;
        if (!ended && !covered.pending && !cancelled) begin
          fail($sformatf(
               "%s request of session %0d raised in %0d left slot %0d live",
               request.host ? "host" : "disconnect",
               request.session,
               request.raise_cycle,
               covered.slot
               ));
        end
      end
      requests_checked++;
    end
    requests.delete();
    checks++;
  endfunction

  // DECISIONS AT D
  function automatic void decide(inout txn_rec_t txn);
    txn.bank = bank_for(cycle - D_STAGE);
    case (txn.kind)
      T_NEW: begin
        txn.accepted = 1'b0;
        if (free_slots.size() != 0 && credits[txn.venue] > int'(EGRESS_CANCEL_RESERVE) &&
            link_model[txn.session]) begin
          int pick = $urandom_range(
              99, 0
          ) < 60 ? free_slots.size() - 1 : $urandom_range(
              free_slots.size() - 1, 0
          );
          txn.slot = free_slots[pick];
          free_slots.delete(pick);
          if (!generation_of.exists(txn.slot)) generation_of[txn.slot] = $urandom_range(65535, 0);
          txn.generation   = generation_of[txn.slot];
          orders[txn.slot] = '{1'b1, txn.session, txn.generation, txn.venue, txn.account, 1'b0};
          credits[txn.venue]--;
          txn.accepted = 1'b1;
        end
      end

      T_CANCEL, T_STEP: begin
        txn.accepted = orders.exists(txn.slot) && orders[txn.slot].live &&
            orders[txn.slot].generation == txn.generation &&
            orders[txn.slot].session == txn.session && !orders[txn.slot].cancel_pending;
        if (txn.accepted && credits[txn.venue] == 0) begin
          if (txn.kind == T_STEP) fail($sformatf("step met venue %0d without credit", txn.venue));
          txn.accepted = 1'b0;
        end
        if (txn.accepted) begin
          orders[txn.slot].cancel_pending = 1'b1;
          credits[txn.venue]--;
          last_cancel[order_key(txn.slot, txn.generation)] = cycle - D_STAGE;
        end
        if (txn.kind == T_STEP) begin
          if (txn.accepted) steps_accepted++;
          else steps_late++;
        end
      end

      T_END: begin
        txn.accepted = orders.exists(txn.slot) && orders[txn.slot].live &&
            orders[txn.slot].generation == txn.generation;
        if (txn.accepted) begin
          txn.order_session = orders[txn.slot].session;
          orders[txn.slot].live = 1'b0;
          generation_of[txn.slot] = (txn.generation + 1) & 32'hFFFF;
          free_slots.push_back(txn.slot);
        end
      end

      T_REJECT: begin
        txn.accepted = orders.exists(txn.slot) && orders[txn.slot].live &&
            orders[txn.slot].generation == txn.generation && orders[txn.slot].cancel_pending;
        txn.order_session = orders.exists(txn.slot) ? orders[txn.slot].session : 0;
        if (txn.accepted) orders[txn.slot].cancel_pending = 1'b0;
      end

      default: begin
      end
    endcase
  endfunction

  // TRANSACTION CHOICE
  // Orders that a report already in the pipeline ends are left out.
  function automatic bit end_in_flight(input int slot);
    foreach (pipe[index]) begin
      if (pipe[index].kind == T_END && pipe[index].slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int random_live(input bit pending_only);
    int live[$];
    foreach (orders[slot]) begin
      if (orders[slot].live && (!pending_only || orders[slot].cancel_pending) && !end_in_flight(
              slot
          )) begin
        live.push_back(slot);
      end
    end
    if (live.size() == 0) return -1;
    return live[$urandom_range(live.size()-1, 0)];
  endfunction

  function automatic txn_rec_t choose(input bit no_report);
    txn_rec_t txn;
    int roll = $urandom_range(99, 0);
    int slot;
    txn = '{kind: T_NONE, default: 0};
    if (end_burst > 0 && !no_report) begin
      slot = random_live(1'b0);
      if (slot >= 0) begin
        end_burst--;
        txn.kind = T_END;
        txn.slot = slot;
        txn.generation = orders[slot].generation;
        txn.venue = orders[slot].venue;
        return txn;
      end
    end
    if (roll < weight_new) begin
      txn.kind = T_NEW;
      txn.session = $urandom_range(STRATEGY_PORTS - 1, 0);
      txn.venue = $urandom_range(VENUE_PORTS - 1, 0);
      txn.account = accounts[$urandom_range(ACCOUNT_POOL-1, 0)];
      return txn;
    end
    roll -= weight_new;
    if (roll < weight_cancel) begin
      slot = random_live(1'b0);
      if (slot >= 0) begin
        txn.kind = T_CANCEL;
        txn.slot = slot;
        txn.session = orders[slot].session;
        txn.generation = orders[slot].generation;
        txn.venue = orders[slot].venue;
      end
      return txn;
    end
    roll -= weight_cancel;
    if (no_report) return txn;
    if (roll < weight_end) begin
      slot = random_live(1'b0);
      if (slot >= 0) begin
        txn.kind = T_END;
        txn.slot = slot;
        txn.generation = orders[slot].generation;
        txn.venue = orders[slot].venue;
      end
      return txn;
    end
    roll -= weight_end;
    if (roll < weight_reject) begin
      slot = random_live(1'b1);
      if (slot >= 0) begin
        txn.kind = T_REJECT;
        txn.slot = slot;
        txn.generation = orders[slot].generation;
        txn.venue = orders[slot].venue;
      end
    end
    return txn;
  endfunction

  // INPUT VIEWS OF ONE TRANSACTION
  function automatic header_t header_of(input txn_rec_t txn);
    header_t header;
    header = header_t'({$urandom, $urandom});
    header.venue = venue_t'(txn.venue);
    case (txn.kind)
      T_NEW: header.record_type = TYPE_NEW_ORDER;
      T_CANCEL: header.record_type = TYPE_CANCEL;
      T_END: header.record_type = TYPE_CANCELED;
      T_REJECT: header.record_type = TYPE_CANCEL_REJECT;
      T_STEP: header.record_type = TYPE_MASS_CANCEL;
      default: header.record_type = 8'($urandom);
    endcase
    return header;
  endfunction

  function automatic source_t source_of(input txn_rec_t txn);
    case (txn.kind)
      T_NEW, T_CANCEL: return source_t'(txn.session);
      T_END, T_REJECT: return SOURCE_REPORT_BASE + source_t'(txn.venue);
      T_STEP: return SOURCE_MASS_CANCEL;
      default: return SOURCE_HOST_QUERY;
    endcase
  endfunction

  function automatic decided_t decided_of(input txn_rec_t txn);
    decided_t decided;
    decided = decided_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    decided.txn.valid = txn.kind != T_NONE;
    decided.txn.source = source_of(txn);
    decided.txn.record_type = header_of(txn).record_type;
    decided.outcome = txn.accepted ? 8'h00 : 8'h43;
    decided.order_session = session_t'(txn.order_session);
    return decided;
  endfunction

  function automatic links_op_t links_op_of(input txn_rec_t txn);
    links_op_t op;
    op = links_op_t'({$urandom, $urandom, $urandom});
    op.valid = 1'b0;
    if (txn.kind == T_NEW && txn.accepted) begin
      op.valid = 1'b1;
      op.kind = LINKS_INSERT;
      op.session = session_t'(txn.session);
      op.slot = slot_t'(txn.slot);
      op.generation = generation_t'(txn.generation);
      op.venue = venue_t'(txn.venue);
      op.account = account_t'(txn.account);
    end else if (txn.kind == T_END && txn.accepted) begin
      op.valid = 1'b1;
      op.kind = LINKS_REMOVE;
      op.session = session_t'(txn.order_session);
      op.slot = slot_t'(txn.slot);
    end
    return op;
  endfunction

  // ONE CYCLE
  logic [STRATEGY_PORTS-1:0] link_target;
  longint first_request_cycle;

  // Inputs are driven at the falling edge, and the step grant one time unit
  // later, once the request has settled.
  int bank_next;

  always begin
    @(negedge clk);
    if (running) begin
      drive_inputs();
      #1;
      arbitrate();
    end
  end

  function automatic void drive_inputs();
    txn_rec_t stage22;
    txn_rec_t stage0;

    cycle++;
    stage22 = pipe[int'((cycle-F1_STAGE)%PIPE_L)];
    stage0  = pipe[int'(cycle%PIPE_L)];

    // Busy and ready against the requests
    if (busy_before && !csr_busy) check_requests();
    if (!csr_busy && !csr_ready) fail("host command in progress while not busy");
    foreach (requests[index]) begin
      if (requests[index].raise_cycle < cycle && !csr_busy) fail("request without busy");
    end
    busy_before = csr_busy;

    // Inputs of this cycle
    links_op = links_op_of(stage22);
    decided_s22 = decided_of(stage22);
    valid_s0 = stage0.kind != T_NONE;
    source_s0 = source_of(stage0);
    header_s0 = header_of(stage0);
    for (int venue = 0; venue < VENUE_PORTS; venue++) begin
      credit_free[venue] = credit_count_t'(credits[venue]);
    end
    bank_next = bank_for(cycle + 1);
    next_bank = bank_next[0];
    bank_of_cycle[int'((cycle+1)%PIPE_L)] = bank_next;

    load_write = '0;
    load_write.data = {LOAD_ENTRY_W / 32{$urandom}};
    if (pending_loads.size() != 0 && cycle >= commit_cycle + 13) begin
      load_write = pending_loads.pop_front();
      if (load_write.table_id == TABLE_ACCOUNT) begin
        cod[load_write.bank][load_write.index[ACCOUNT_W-1:0]] = load_write.data[32];
      end
      last_load_cycle = cycle;
    end

    // Links, and cancel rejects applied while a session is down
    link_up = link_target;
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      if (link_model[session] && !link_target[session]) raise(1'b0, session, 1'b0, 0);
      link_model[session] = link_target[session];
    end
    if (stage22.kind == T_REJECT && stage22.accepted && !link_model[stage22.order_session]) begin
      raise(1'b0, stage22.order_session, 1'b0, 0);
      reject_raises++;
    end

    csr_request = 1'b0;
    csr_command = wptr_csr_pkg::mass_cancel_command_t'($urandom);
    if (pending_host && csr_ready) begin
      csr_request  = 1'b1;
      csr_command  = pending_command;
      pending_host = 1'b0;
      for (int session = 0; session < STRATEGY_PORTS; session++) begin
        if (pending_command.all_sessions || int'(pending_command.session) == session) begin
          raise(1'b1, session, pending_command.account_filter, int'(pending_command.account));
        end
      end
    end

    // Decision of the transaction in stage 21, then credit returns
    decide(pipe[int'((cycle-D_STAGE)%PIPE_L)]);
    take_snapshots();
    for (int venue = 0; venue < VENUE_PORTS; venue++) begin
      if (!stuck[venue] && credits[venue] < int'(CREDITS) && $urandom_range(7, 0) == 0) begin
        credits[venue]++;
      end
    end

  endfunction

  // Arbitration of this cycle, for the transaction sequenced in the next
  function automatic void arbitrate();
    txn_rec_t granted;
    if (trace) begin
      $display(
          "%0d: link %b busy %b places %b walk %b/%0d visit %b slot %0d req %b hold %b read %b/%b",
          cycle, link_up, csr_busy, u_dut.place_valid_q, u_dut.walk_active_q, u_dut.walk_place_q,
          u_dut.visit_active_q, u_dut.visit_link_q.slot, step_request, hold, walker_read.valid,
          read_ready);
      $display("    pass %b credit %b cod %b set %b ok %b venue %0d account %0d",
               u_dut.visit_pass_over, u_dut.visit_credit_ok, u_dut.visit_cancel_on_disconnect,
               u_dut.walk_venue_set_q, u_dut.credit_step_ok, u_dut.visit_link_q.venue,
               u_dut.visit_link_q.account);
    end
    if (hold) holds++;
    // Reports rank first, so a burst of reports holds steps off.
    step_grant = 1'b0;
    if (step_request) begin
      if (first_request_cycle < 0) first_request_cycle = cycle;
      if ($urandom_range(99, 0) < grant_percent && (end_burst == 0 || hold)) step_grant = 1'b1;
    end
    if (step_grant) begin
      granted = '{kind: T_STEP, default: 0};
      granted.session = int'(step_session);
      granted.slot = int'(step_slot);
      granted.generation = int'(step_generation);
      granted.venue = int'(step_venue);
      check_step(granted.session, granted.slot, granted.generation, bank_next);
      steps_granted++;
    end else begin
      granted = choose(hold);
    end
    pipe[int'((cycle+1)%PIPE_L)] = granted;
    if (u_dut.visit_active_q && u_dut.visit_skip && !u_dut.visit_step_done_q) skips++;
  endfunction

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_quiet(input string what);
    longint start = cycle;
    run(2);
    while (csr_busy || pending_host) begin
      run(1);
      if (cycle - start > QUIET_BOUND) fail($sformatf("busy did not fall after %s", what));
    end
    run(2);
  endtask

  // STIMULUS HELPERS
  task automatic traffic(input int new_weight, input int cancel_weight, input int end_weight,
                         input int reject_weight);
    weight_new = new_weight;
    weight_cancel = cancel_weight;
    weight_end = end_weight;
    weight_reject = reject_weight;
  endtask

  task automatic build_orders(input int count);
    int start = orders_live();
    traffic(70, 0, 0, 0);
    while (orders_live() < start + count && free_slots.size() > 8) run(1);
    traffic(0, 0, 0, 0);
    run(STAGE_F1 + 4);
  endtask

  function automatic int orders_live();
    int count = 0;
    foreach (orders[slot]) count += orders[slot].live ? 1 : 0;
    return count;
  endfunction

  task automatic host_command(input int session, input bit filter, input bit all_sessions,
                              input int account);
    pending_command = '0;
    pending_command.session = session_t'(session);
    pending_command.account_filter = filter;
    pending_command.all_sessions = all_sessions && filter;
    pending_command.account = account_t'(account);
    pending_host = 1'b1;
  endtask

  task automatic commit();
    // Loads were taken at least one cycle before, and the next loads wait 13 cycles.
    while (cycle < last_load_cycle + 2 || pending_loads.size() != 0) run(1);
    commit_cycle = cycle;
    active_bank  = 1 - active_bank;
    for (int index = 0; index < ACCOUNT_POOL; index++) begin
      int account = accounts[index];
      if (cod[0][account] != cod[1][account]) cod_changed[account] = commit_cycle + 2;
    end
    commits++;
  endtask

  task automatic load_accounts(input int percent_set);
    int shadow = 1 - bank_for(cycle + 1);
    for (int index = 0; index < ACCOUNT_POOL; index++) begin
      pending_loads.push_back(account_write(
                              shadow, accounts[index], $urandom_range(99, 0) < percent_set));
    end
    pending_loads.push_back(account_write(shadow, 0, 1'b1));
    pending_loads[$].table_id = TABLE_INSTRUMENT;
  endtask

  task automatic reset_gate(input int cycles_low);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    running = 1'b0;
    links_op.valid = 1'b0;
    csr_request = 1'b0;
    step_grant = 1'b0;
    valid_s0 = 1'b0;
    decided_s22.txn.valid = 1'b0;
    load_write.valid = 1'b0;
    link_up = '0;
    repeat (cycles_low) @(posedge clk);
    #1;
    if (csr_busy || step_request || hold || walker_read.valid) fail("outputs not cleared in reset");
    @(negedge clk);
    #2;
    for (int index = 0; index < PIPE; index++) pipe[index] = '{kind: T_NONE, default: 0};
    orders.delete();
    free_slots.delete();
    for (int index = 0; index < SLOT_POOL; index++) free_slots.push_back(pool[index]);
    requests.delete();
    last_cancel.delete();
    cod_changed.delete();
    pending_loads.delete();
    pending_host = 1'b0;
    end_burst = 0;
    for (int venue = 0; venue < VENUE_PORTS; venue++) credits[venue] = CREDITS;
    for (int bank = 0; bank < 2; bank++) begin
      for (int account = 0; account < ACCOUNTS; account++) cod[bank][account] = 1'b0;
    end
    active_bank  = 0;
    commit_cycle = -100;
    for (int session = 0; session < STRATEGY_PORTS; session++) link_model[session] = 1'b0;
    link_target = '0;
    busy_before = 1'b0;
    rst_n = 1'b1;
    running = 1'b1;
    resets++;
    run(1);
    link_target = '1;
    run(2);
  endtask

  function automatic int walked_session_orders(input int session);
    int count = 0;
    foreach (orders[slot]) count += orders[slot].live && orders[slot].session == session ? 1 : 0;
    return count;
  endfunction

  // DIRECTED CASES
  task automatic case_first_step();
    longint fall;
    $display("case: first step of a disconnect is asked in c + %0d", FIRST_STEP_DELAY);
    traffic(0, 0, 0, 0);
    grant_percent = 100;
    pending_loads.push_back(account_write(1 - bank_for(cycle + 1), accounts[0], 1'b1));
    pending_loads.push_back(account_write(bank_for(cycle + 1), accounts[0], 1'b1));
    run(20);
    pipe[int'((cycle+1)%PIPE_L)] = '{
        kind: T_NEW,
        session: 2,
        venue: 1,
        account: accounts[0],
        default: 0
    };
    run(40);
    first_request_cycle = -1;
    link_target[2] = 1'b0;
    run(1);
    fall = cycle;
    run(40);
    if (first_request_cycle != fall + FIRST_STEP_DELAY) begin
      fail($sformatf("first step asked in %0d, disconnect in %0d", first_request_cycle, fall));
    end
    wait_quiet("the first disconnect");
    link_target[2] = 1'b1;
    run(4);
    checks++;
  endtask

  task automatic case_all_links();
    $display("case: all eight links fall in one cycle");
    build_orders(60);
    traffic(10, 5, 5, 5);
    link_target = '0;
    run(200);
    traffic(0, 5, 5, 5);
    wait_quiet("all links fell");
    link_target = '1;
    run(4);
  endtask

  task automatic case_host_during_disconnect();
    int session = $urandom_range(STRATEGY_PORTS - 1, 0);
    $display("case: host command during a disconnect walk of session %0d", session);
    build_orders(50);
    traffic(10, 5, 5, 5);
    link_target[session] = 1'b0;
    run($urandom_range(30, 8));
    host_command(session, 1'($urandom_range(1, 0)), 1'b0, accounts[$urandom_range(ACCOUNT_POOL-1, 0
                 )]);
    wait_quiet("host command during a disconnect");
    link_target[session] = 1'b1;
    run(4);
  endtask

  task automatic case_second_disconnect();
    int session = $urandom_range(STRATEGY_PORTS - 1, 0);
    $display("case: second disconnect of session %0d during its walk", session);
    build_orders(60);
    traffic(20, 5, 5, 5);
    link_target[session] = 1'b0;
    run($urandom_range(60, 10));
    link_target[session] = 1'b1;
    run($urandom_range(40, 5));
    link_target[session] = 1'b0;
    if (csr_busy) merges++;
    run($urandom_range(30, 2));
    link_target[session] = 1'b1;
    run($urandom_range(20, 2));
    link_target[session] = 1'b0;
    wait_quiet("a second disconnect");
    link_target[session] = 1'b1;
    run(4);
  endtask

  task automatic case_link_returns();
    int session = $urandom_range(STRATEGY_PORTS - 1, 0);
    $display("case: link of session %0d comes back during its walk", session);
    build_orders(60);
    traffic(30, 5, 5, 0);
    link_target[session] = 1'b0;
    run($urandom_range(40, 10));
    link_target[session] = 1'b1;
    wait_quiet("a link returned");
  endtask

  task automatic case_stuck_venue();
    int venue = $urandom_range(VENUE_PORTS - 1, 0);
    int session = $urandom_range(STRATEGY_PORTS - 1, 0);
    $display("case: venue %0d without credit during a disconnect of session %0d", venue, session);
    build_orders(60);
    stuck[venue] = 1'b1;
    if (credits[venue] > 5) credits[venue] = 5;
    traffic(5, 5, 5, 5);
    link_target[session] = 1'b0;
    host_command((session + 1) % STRATEGY_PORTS, 1'b0, 1'b0, 0);
    run($urandom_range(900, 300));
    if (walked_session_orders(session) != 0 && !csr_busy) begin
      $display("note: session %0d had nothing left on the stuck venue", session);
    end
    stuck[venue] = 1'b0;
    wait_quiet("a venue without credit");
    link_target[session] = 1'b1;
    run(4);
  endtask

  task automatic case_reuse();
    int session = $urandom_range(STRATEGY_PORTS - 1, 0);
    $display("case: slots freed and reused during a walk of session %0d", session);
    build_orders(80);
    grant_percent = 30;
    traffic(45, 0, 40, 0);
    host_command(session, 1'b0, 1'b0, 0);
    repeat (6) begin
      run($urandom_range(60, 20));
      end_burst = $urandom_range(14, 9);
    end
    traffic(0, 0, 20, 0);
    grant_percent = 70;
    wait_quiet("slot reuse");
  endtask

  task automatic case_reject_while_down();
    int session = $urandom_range(STRATEGY_PORTS - 1, 0);
    $display("case: cancel rejects while session %0d is down", session);
    build_orders(50);
    traffic(5, 5, 5, 40);
    link_target[session] = 1'b0;
    run(600);
    traffic(0, 0, 10, 0);
    wait_quiet("rejects while down");
    link_target[session] = 1'b1;
    run(4);
  endtask

  task automatic case_commits();
    int session = $urandom_range(STRATEGY_PORTS - 1, 0);
    $display("case: commits change cancel_on_disconnect during a walk of session %0d", session);
    build_orders(60);
    traffic(10, 5, 5, 5);
    link_target[session] = 1'b0;
    repeat (3) begin
      load_accounts(50);
      run($urandom_range(30, 14));
      commit();
      run($urandom_range(40, 4));
    end
    wait_quiet("commits during a walk");
    link_target[session] = 1'b1;
    run(4);
  endtask

  task automatic case_all_sessions();
    int account = accounts[$urandom_range(ACCOUNT_POOL-1, 0)];
    $display("case: account %0d on every session", account);
    build_orders(60);
    traffic(10, 5, 5, 5);
    host_command(0, 1'b1, 1'b1, account);
    wait_quiet("an all-sessions command");
  endtask

  task automatic case_reset_mid_walk();
    $display("case: reset in the middle of a walk");
    build_orders(60);
    traffic(10, 5, 5, 5);
    link_target[$urandom_range(STRATEGY_PORTS-1, 0)] = 1'b0;
    host_command($urandom_range(STRATEGY_PORTS - 1, 0), 1'b0, 1'b0, 0);
    run($urandom_range(40, 10));
    if (csr_busy) resets_busy++;
    reset_gate($urandom_range(4, 1));
    load_accounts(70);
    run(20);
    commit();
    run(20);
    load_accounts(70);
    run(30);
  endtask

  task automatic case_random();
    $display("case: random requests and traffic");
    traffic($urandom_range(40, 5), $urandom_range(10, 0), $urandom_range(20, 2), $urandom_range(
            15, 0));
    grant_percent = $urandom_range(100, 20);
    repeat (12) begin
      int roll = $urandom_range(9, 0);
      if (roll < 3) link_target[$urandom_range(STRATEGY_PORTS-1, 0)] ^= 1'b1;
      else if (roll < 5 && !pending_host) begin
        host_command($urandom_range(STRATEGY_PORTS - 1, 0), 1'($urandom_range(1, 0)),
                     1'($urandom_range(1, 0)), accounts[$urandom_range(ACCOUNT_POOL-1, 0)]);
      end else if (roll < 6) begin
        int venue = $urandom_range(VENUE_PORTS - 1, 0);
        stuck[venue] = !stuck[venue];
        if (credits[venue] > 5) credits[venue] = 5;
      end else if (roll < 7) end_burst = 12;
      run($urandom_range(150, 5));
    end
    for (int venue = 0; venue < VENUE_PORTS; venue++) stuck[venue] = 1'b0;
    link_target   = '1;
    grant_percent = 70;
    traffic(0, 0, 5, 0);
    wait_quiet("random traffic");
  endtask

  // MAIN
  initial begin
    watchdog = 0;
    cycle = 0;
    running = 1'b0;
    first_request_cycle = -1;
    grant_percent = 70;
    link_up = '0;
    link_target = '0;
    csr_request = 1'b0;
    csr_command = '0;
    step_grant = 1'b0;
    valid_s0 = 1'b0;
    source_s0 = '0;
    header_s0 = '0;
    next_bank = 1'b0;
    credit_free = '0;
    decided_s22 = '0;
    load_write = '0;
    links_op = '0;
    for (int index = 0; index < SLOT_POOL; index++) begin
      int slot;
      do slot = $urandom_range(ORDER_SLOTS - 1, 0); while (generation_of.exists(slot));
      generation_of[slot] = $urandom_range(65535, 0);
      pool[index] = slot;
    end
    for (int index = 0; index < ACCOUNT_POOL; index++) accounts[index] = index * 409 + 3;
    accounts[1] = ACCOUNTS - 1;

    repeat (3) @(posedge clk);
    reset_gate(2);
    load_accounts(100);
    run(30);
    commit();
    run(20);
    load_accounts(60);
    run(40);

    case_first_step();
    for (int round = 0; round < 3; round++) begin
      case_all_links();
      case_host_during_disconnect();
      case_second_disconnect();
      case_link_returns();
      case_stuck_venue();
      case_reuse();
      case_reject_while_down();
      case_commits();
      case_all_sessions();
      case_reset_mid_walk();
      repeat (3) case_random();
    end

    $display("steps granted %0d, accepted %0d, logged 0x45 %0d", steps_granted, steps_accepted,
             steps_late);
    $display("requests raised %0d, checked %0d, covered orders checked %0d", requests_raised,
             requests_checked, orders_checked);
    $display("reject raises %0d, holds %0d, skips %0d, merges %0d, commits %0d", reject_raises,
             holds, skips, merges, commits);
    $display("resets %0d, of them during a walk %0d", resets, resets_busy);
    if (steps_accepted == 0 || steps_late == 0 || orders_checked == 0 || reject_raises == 0 ||
        holds == 0 || skips == 0 || merges == 0 || resets_busy == 0) begin
      $fatal(1, "a case was not reached");
    end
    $display("checks %0d", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
