// Session order lists against a queue model, directed neighbour cases then random traffic.
module wptr_order_links_tb;

  import wptr_pkg::*;
  import wptr_order_links_pkg::*;

  localparam longint COUNT_DELAY = 4;  // counts are registered at the end of l3
  localparam int unsigned HOT_SLOTS = 40;
  localparam int unsigned MAX_GAP = 4;
  localparam int unsigned LIVE_WALK_STEPS = 300;
  localparam int unsigned SEGMENT_OPS = 300;
  localparam longint WATCHDOG_CYCLES = 64'd3_000_000;

  typedef links_count_t [STRATEGY_PORTS-1:0] counts_t;

  typedef struct packed {
    slot_t       slot;
    generation_t generation;
    venue_t      venue;
    account_t    account;
  } node_t;

  typedef enum int {
    EXPECT_RESULT,
    EXPECT_HEAD,
    EXPECT_REMOVE
  } expect_kind_e;

  typedef struct packed {
    longint       due;
    expect_kind_e kind;
    int           session;
    slot_t        slot;        // removed slot
    generation_t  generation;  // own generation of the slot read or removed
    next_link_t   link;
    int           walker;      // -1 when no walker waits for it
  } expect_t;

  // Stimulus of one cycle: a list operation, or a head or next read
  typedef enum logic [1:0] {
    STIM_INSERT,
    STIM_REMOVE,
    STIM_READ_HEAD,
    STIM_READ_NEXT
  } stim_kind_e;

  typedef struct packed {
    logic        valid;
    stim_kind_e  kind;
    session_t    session;
    slot_t       slot;
    generation_t generation;
    venue_t      venue;
    account_t    account;
  } stim_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  links_op_t op;
  walker_read_t walker_read;
  logic read_ready;
  links_result_t result;
  links_remove_t remove_notice;
  links_heads_t heads;
  counts_t count;

  always #5 clk = !clk;

  wptr_order_links u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .order_links_op_l0(op),
      .walker_links_read_l0(walker_read),
      .links_walker_read_ready(read_ready),
      .links_walker_result_l4(result),
      .links_walker_remove_l4(remove_notice),
      .links_walker_head(heads),
      .links_csr_session_count(count)
  );

  longint cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog after %0d cycles", cycles);
  end

  // MODEL
  // Lists are held head first. A removed slot keeps the next it had when it
  // was removed, until it is inserted again.
  node_t lists[STRATEGY_PORTS][$];
  int owner[slot_t];
  next_link_t frozen_next[slot_t];
  generation_t generation_of[slot_t];
  slot_t inserted_slots[$];
  bit inserted[slot_t];

  function automatic int position_of(input slot_t slot);
    int session = owner[slot];
    foreach (lists[session][index]) begin
      if (lists[session][index].slot == slot) return index;
    end
    $fatal(1, "model: slot %0d missing from session %0d", slot, session);
    return -1;
  endfunction

  function automatic next_link_t link_to(input int session, input int index);
    next_link_t link;
    link = '0;
    if (index >= lists[session].size()) begin
      link.list_end = 1'b1;
    end else begin
      link.slot = lists[session][index].slot;
      link.generation = lists[session][index].generation;
      link.venue = lists[session][index].venue;
      link.account = lists[session][index].account;
    end
    return link;
  endfunction

  function automatic next_link_t model_next(input slot_t slot);
    if (owner.exists(slot)) return link_to(owner[slot], position_of(slot) + 1);
    if (!frozen_next.exists(slot)) $fatal(1, "model: next of slot %0d never inserted", slot);
    return frozen_next[slot];
  endfunction

  function automatic counts_t model_counts();
    counts_t counts;
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      counts[session] = links_count_t'(lists[session].size());
    end
    return counts;
  endfunction

  function automatic void model_clear();
    for (int session = 0; session < STRATEGY_PORTS; session++) lists[session].delete();
    owner.delete();
    frozen_next.delete();
    inserted.delete();
    inserted_slots.delete();
  endfunction

  // TESTBENCH STATE
  longint tick_count;
  longint history_floor;
  counts_t count_ring[8];
  expect_t expected[$];
  int checks;
  int reads;
  int inserts;
  int removes;
  int back_to_back;
  int neighbour_removes;
  longint last_change_tick;
  bit picked_neighbour;
  int walks;
  int live_walk_steps;
  int resets;
  int paired_reads;
  int refused_reads;
  slot_t hot[HOT_SLOTS];
  slot_t recent[$];  // nodes next to the last insert or remove
  int last_session;

  // Walkers, one per session
  bit walker_active[STRATEGY_PORTS];
  bit walker_ready[STRATEGY_PORTS];
  bit walker_full[STRATEGY_PORTS];  // compare the whole list at the end
  slot_t walker_at[STRATEGY_PORTS];
  int walker_steps[STRATEGY_PORTS];
  node_t walker_seen[STRATEGY_PORTS][$];

  function automatic bit link_matches(input next_link_t seen, input next_link_t want);
    if (want.list_end) return seen.list_end;
    return !seen.list_end && seen.slot == want.slot && seen.generation == want.generation &&
        seen.venue == want.venue && seen.account == want.account;
  endfunction

  function automatic string link_text(input next_link_t link);
    if (link.list_end) return "end";
    return $sformatf("slot %0d generation %0d", link.slot, link.generation);
  endfunction

  // WALKERS
  function automatic void walker_finish(input int session);
    walker_active[session] = 1'b0;
    walker_ready[session]  = 1'b0;
    if (walker_full[session]) begin
      if (walker_seen[session].size() != lists[session].size()) begin
        $fatal(1, "walk of session %0d found %0d orders, model has %0d", session,
               walker_seen[session].size(), lists[session].size());
      end
      foreach (lists[session][index]) begin
        if (walker_seen[session][index] != lists[session][index]) begin
          $fatal(1, "walk of session %0d position %0d: slot %0d generation %0d, model %0d/%0d",
                 session, index, walker_seen[session][index].slot,
                 walker_seen[session][index].generation, lists[session][index].slot,
                 lists[session][index].generation);
        end
      end
      checks++;
      walks++;
    end
  endfunction

  function automatic void walker_advance(input int session, input next_link_t link);
    if (!walker_active[session]) return;
    if (link.list_end) begin
      walker_finish(session);
      return;
    end
    walker_seen[session].push_back({link.slot, link.generation, link.venue, link.account});
    walker_at[session] = link.slot;
    walker_steps[session]++;
    if (walker_full[session] && walker_steps[session] > lists[session].size()) begin
      $fatal(1, "walk of session %0d longer than its %0d orders", session, lists[session].size());
    end
    if (!walker_full[session] && walker_steps[session] >= LIVE_WALK_STEPS) begin
      walker_finish(session);
    end else begin
      walker_ready[session] = 1'b1;
    end
  endfunction

  // OUTPUT CHECKS
  function automatic void check_outputs();
    counts_t want_counts;
    bit want_result = 1'b0;
    bit want_remove = 1'b0;

    while (expected.size() != 0 && expected[0].due == tick_count) begin
      expect_t entry = expected.pop_front();
      case (entry.kind)
        EXPECT_RESULT: begin
          want_result = 1'b1;
          if (!result.valid) $fatal(1, "tick %0d: read result missing", tick_count);
          if (result.word.own_generation != entry.generation) begin
            $fatal(1, "tick %0d: own generation %0d, model %0d", tick_count,
                   result.word.own_generation, entry.generation);
          end
          if (!link_matches(result.word.link, entry.link)) begin
            $fatal(1, "tick %0d: read result %s, model %s", tick_count, link_text(result.word.link
                   ), link_text(entry.link));
          end
          checks++;
          if (entry.walker >= 0) walker_advance(entry.walker, result.word.link);
        end

        EXPECT_HEAD: begin
          if (!link_matches(heads[entry.session], entry.link)) begin
            $fatal(1, "tick %0d: session %0d head %s, model %s", tick_count, entry.session,
                   link_text(heads[entry.session]), link_text(entry.link));
          end
          checks++;
          if (entry.walker >= 0) walker_advance(entry.walker, heads[entry.session]);
        end

        default: begin
          want_remove = 1'b1;
          if (!remove_notice.valid || int'(remove_notice.session) != entry.session ||
              remove_notice.slot != entry.slot || remove_notice.generation != entry.generation ||
              !link_matches(
                  remove_notice.link, entry.link
              )) begin
            $fatal(1, "tick %0d: remove notice %p, model slot %0d generation %0d next %s",
                   tick_count, remove_notice, entry.slot, entry.generation, link_text(entry.link));
          end
          checks++;
        end
      endcase
    end
    if (!want_result && result.valid) $fatal(1, "tick %0d: result without a read", tick_count);
    if (!want_remove && remove_notice.valid) begin
      $fatal(1, "tick %0d: remove notice without a remove", tick_count);
    end

    if (tick_count - COUNT_DELAY < history_floor) begin
      want_counts = '0;
    end else begin
      want_counts = count_ring[3'((tick_count-COUNT_DELAY)%8)];
    end
    if (count != want_counts) begin
      $fatal(1, "tick %0d: session counts %h, model %h", tick_count, count, want_counts);
    end
  endfunction

  // ONE CYCLE
  // The stimulus is driven at the falling edge, and its result is checked at
  // the falling edge four cycles later. A read beside an insert does not see
  // the insert, and a read beside a remove is refused.
  bit pair_read;
  slot_t pair_slot;
  generation_t word_generation[slot_t];

  function automatic links_op_t noise_op();
    logic [127:0] noise;
    links_op_t next_op;
    noise = {$urandom, $urandom, $urandom, $urandom};
    next_op = noise[$bits(links_op_t)-1:0];
    next_op.valid = 1'b0;
    return next_op;
  endfunction

  function automatic walker_read_t noise_read();
    walker_read_t read;
    read.valid = 1'b0;
    read.slot  = slot_t'($urandom);
    return read;
  endfunction

  function automatic void expect_read(input slot_t slot, input int walker);
    expect_t entry;
    entry = '0;
    entry.due = tick_count + longint'(LINKS_RESULT_LATENCY);
    entry.kind = EXPECT_RESULT;
    entry.link = model_next(slot);
    entry.generation = word_generation[slot];
    entry.walker = walker;
    expected.push_back(entry);
    reads++;
  endfunction

  // The cycle's work sits in one always block, and issue() only hands it
  // the stimulus, so the many callers of issue() stay small.
  stim_t pending_stim;
  int pending_walker;
  bit pending_valid;
  bit driving;

  always begin
    @(negedge clk);
    if (driving) begin
      stim_t stim;
      int walker;
      bit is_remove;
      stim = pending_valid ? pending_stim : '0;
      walker = pending_valid ? pending_walker : -1;
      pending_valid = 1'b0;
      is_remove = drive(stim, walker);
      #1;
      if (read_ready !== !is_remove) $fatal(1, "tick %0d: read ready %b", tick_count, read_ready);
    end
  end

  task automatic issue(input stim_t stim, input int walker = -1);
    pending_stim   = stim;
    pending_walker = walker;
    pending_valid  = 1'b1;
    @(posedge clk);
  endtask

  function automatic bit drive(input stim_t stim, input int walker);
    expect_t entry;
    bit is_remove;
    tick_count++;
    check_outputs();
    op = noise_op();
    walker_read = noise_read();
    is_remove = stim.valid && stim.kind == STIM_REMOVE;

    if (pair_read || (stim.valid && stim.kind == STIM_READ_NEXT)) begin
      walker_read.valid = 1'b1;
      walker_read.slot  = pair_read ? pair_slot : stim.slot;
      if (is_remove) begin
        refused_reads++;
      end else begin
        expect_read(walker_read.slot, pair_read ? -1 : walker);
        if (pair_read) paired_reads++;
      end
    end
    pair_read = 1'b0;

    if (stim.valid) begin
      case (stim.kind)
        STIM_INSERT: begin
          if (owner.exists(stim.slot)) $fatal(1, "stimulus: slot %0d inserted twice", stim.slot);
          op.valid = 1'b1;
          op.kind = LINKS_INSERT;
          op.session = stim.session;
          op.slot = stim.slot;
          op.generation = stim.generation;
          op.venue = stim.venue;
          op.account = stim.account;
          lists[stim.session].push_front({stim.slot, stim.generation, stim.venue, stim.account});
          owner[stim.slot] = int'(stim.session);
          word_generation[stim.slot] = stim.generation;
          frozen_next.delete(stim.slot);
          if (!inserted.exists(stim.slot)) inserted_slots.push_back(stim.slot);
          inserted[stim.slot] = 1'b1;
          inserts++;
        end

        STIM_REMOVE: begin
          int index;
          if (!owner.exists(stim.slot) || owner[stim.slot] != int'(stim.session)) begin
            $fatal(1, "stimulus: slot %0d not in session %0d", stim.slot, stim.session);
          end
          op.valid = 1'b1;
          op.kind = LINKS_REMOVE;
          op.session = stim.session;
          op.slot = stim.slot;
          index = position_of(stim.slot);
          frozen_next[stim.slot] = link_to(int'(stim.session), index + 1);
          entry = '0;
          entry.due = tick_count + longint'(LINKS_RESULT_LATENCY);
          entry.kind = EXPECT_REMOVE;
          entry.session = int'(stim.session);
          entry.slot = stim.slot;
          entry.generation = word_generation[stim.slot];
          entry.link = frozen_next[stim.slot];
          entry.walker = -1;
          expected.push_back(entry);
          lists[stim.session].delete(index);
          owner.delete(stim.slot);
          removes++;
        end

        STIM_READ_HEAD: begin
          entry = '0;
          entry.due = tick_count + longint'(LINKS_RESULT_LATENCY);
          entry.kind = EXPECT_HEAD;
          entry.session = int'(stim.session);
          entry.link = link_to(int'(stim.session), 0);
          entry.walker = walker;
          expected.push_back(entry);
          reads++;
        end

        default: begin
        end
      endcase
    end

    count_ring[3'(tick_count%8)] = model_counts();
    return is_remove;
  endfunction

  // STIMULUS BUILDERS
  function automatic stim_t idle_stim();
    return '0;
  endfunction

  function automatic stim_t make_stim(input stim_kind_e kind, input int session, input slot_t slot,
                                      input generation_t generation = '0);
    stim_t stim;
    stim = '0;
    stim.valid = 1'b1;
    stim.kind = kind;
    stim.session = session_t'(session);
    stim.slot = slot;
    stim.generation = generation;
    stim.venue = venue_t'($urandom);
    stim.account = account_t'($urandom);
    return stim;
  endfunction

  function automatic generation_t fresh_generation(input slot_t slot);
    if (!generation_of.exists(slot)) generation_of[slot] = generation_t'($urandom);
    else generation_of[slot] = generation_of[slot] + 1'b1;
    return generation_of[slot];
  endfunction

  function automatic slot_t free_slot();
    slot_t slot;
    do begin
      if ($urandom_range(1, 0) == 1) slot = hot[$urandom_range(HOT_SLOTS-1, 0)];
      else slot = slot_t'($urandom);
    end while (owner.exists(
        slot
    ));
    return slot;
  endfunction

  task automatic insert(input int session, input slot_t slot);
    issue(make_stim(STIM_INSERT, session, slot, fresh_generation(slot)));
  endtask

  task automatic remove(input slot_t slot);
    issue(make_stim(STIM_REMOVE, owner[slot], slot));
  endtask

  task automatic read_next(input slot_t slot);
    issue(make_stim(STIM_READ_NEXT, 0, slot));
  endtask

  task automatic idle(input int ticks);
    repeat (ticks) issue(idle_stim());
  endtask

  // FULL WALK
  // All sessions are walked at once with no list change in between, and the
  // free cycles carry reads of random slots.
  function automatic stim_t filler_op();
    if (inserted_slots.size() != 0 && $urandom_range(2, 0) != 0) begin
      return
          make_stim(STIM_READ_NEXT, 0, inserted_slots[$urandom_range(inserted_slots.size()-1, 0)]);
    end
    if ($urandom_range(1, 0) == 0) return make_stim(STIM_READ_HEAD, $urandom_range(7, 0), '0);
    return idle_stim();
  endfunction

  function automatic int ready_walker(input int start);
    for (int offset = 0; offset < STRATEGY_PORTS; offset++) begin
      int session = (start + offset) % STRATEGY_PORTS;
      if (walker_ready[session]) return session;
    end
    return -1;
  endfunction

  function automatic bit any_walker();
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      if (walker_active[session]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void walker_start(input int session, input bit full);
    walker_active[session] = 1'b1;
    walker_ready[session]  = 1'b0;
    walker_full[session]   = full;
    walker_steps[session]  = 0;
    walker_seen[session].delete();
  endfunction

  task automatic walker_step(input int session);
    walker_ready[session] = 1'b0;
    issue(make_stim(STIM_READ_NEXT, 0, walker_at[session]), session);
    live_walk_steps += walker_full[session] ? 0 : 1;
  endtask

  task automatic walk_all();
    int next_session = 0;
    while (any_walker()) begin
      int session = ready_walker(0);
      if (session >= 0) walker_step(session);
      else issue(filler_op());
    end
    while (next_session < STRATEGY_PORTS || any_walker()) begin
      int session = ready_walker(next_session);
      if (next_session < STRATEGY_PORTS) begin
        walker_start(next_session, 1'b1);
        issue(make_stim(STIM_READ_HEAD, next_session, '0), next_session);
        next_session++;
      end else if (session >= 0) begin
        walker_step(session);
      end else begin
        issue(filler_op());
      end
    end
  endtask

  // RESET IN TRAFFIC
  task automatic reset_in_traffic();
    driving = 1'b0;
    @(negedge clk);
    op = noise_op();
    walker_read = noise_read();
    repeat ($urandom_range(4, 1)) #1;
    rst_n = 1'b0;
    op = noise_op();
    walker_read = noise_read();
    repeat ($urandom_range(5, 2)) @(posedge clk);
    #1;
    if (result.valid || remove_notice.valid || count != '0) begin
      $fatal(1, "outputs not cleared in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    model_clear();
    expected.delete();
    recent.delete();
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      walker_active[session] = 1'b0;
      walker_ready[session]  = 1'b0;
    end
    history_floor = tick_count + 1;
    resets++;
    @(posedge clk);
    driving = 1'b1;
  endtask

  // DIRECTED CASES
  // Each builds a list in session 3, changes it with the given gap between
  // the two operations, then compares every list by a full walk.
  slot_t case_nodes[$];

  task automatic build_list(input int session, input int length);
    while (lists[session].size() != 0) remove(lists[session][0].slot);
    case_nodes.delete();
    repeat (length) begin
      slot_t slot = free_slot();
      insert(session, slot);
      case_nodes.push_front(slot);
    end
    idle(MAX_GAP);
  endtask

  task automatic case_insert_remove(input int gap, input int length);
    slot_t slot;
    build_list(3, length);
    slot = free_slot();
    insert(3, slot);
    idle(gap);
    remove(slot);
    idle(MAX_GAP);
    walk_all();
  endtask

  task automatic case_insert_insert_remove(input int gap);
    slot_t first;
    slot_t second;
    build_list(3, 2);
    first = free_slot();
    insert(3, first);
    second = free_slot();
    insert(3, second);
    idle(gap);
    remove(first);
    remove(second);
    walk_all();
  endtask

  task automatic case_neighbours(input int gap, input int first, input int second);
    build_list(3, 6);
    remove(case_nodes[first]);
    idle(gap);
    remove(case_nodes[second]);
    idle(MAX_GAP);
    walk_all();
  endtask

  task automatic case_three_neighbours(input int start);
    build_list(3, 6);
    remove(case_nodes[start]);
    remove(case_nodes[start+1]);
    remove(case_nodes[start+2]);
    walk_all();
  endtask

  task automatic case_head_after_insert(input int gap, input bit old_head);
    slot_t slot;
    slot_t previous_head;
    build_list(3, 3);
    previous_head = lists[3][0].slot;
    slot = free_slot();
    insert(3, slot);
    idle(gap);
    remove(old_head ? previous_head : slot);
    if (old_head) remove(slot);
    idle(MAX_GAP);
    walk_all();
  endtask

  // The walker stands on B in C, B, A, B is removed, and B's next is read.
  task automatic case_walker_on_removed(input int gap, input bit remove_next_too,
                                        input bit on_head);
    slot_t stand;
    next_link_t want;
    build_list(3, 3);
    stand = on_head ? case_nodes[0] : case_nodes[1];
    want  = link_to(3, position_of(stand) + 1);
    issue(make_stim(STIM_READ_HEAD, 3, '0));
    read_next(case_nodes[0]);
    remove(stand);
    if (remove_next_too) remove(want.slot);
    idle(gap);
    if (!link_matches(model_next(stand), want)) $fatal(1, "model lost the removed order's next");
    read_next(stand);
    idle(MAX_GAP);
    walk_all();
  endtask

  task automatic directed_cases();
    $display("case: insert then remove the same order in adjacent cycles");
    for (int gap = 0; gap <= MAX_GAP; gap++) begin
      case_insert_remove(gap, 0);
      case_insert_remove(gap, 3);
      case_insert_insert_remove(gap);
    end

    $display("case: remove two neighbours in adjacent cycles");
    for (int gap = 0; gap <= MAX_GAP; gap++) begin
      case_neighbours(gap, 2, 3);
      case_neighbours(gap, 3, 2);
      case_neighbours(gap, 0, 1);
      case_neighbours(gap, 1, 0);
      case_neighbours(gap, 5, 4);
      case_neighbours(gap, 4, 5);
    end
    for (int start = 0; start <= 3; start++) case_three_neighbours(start);

    $display("case: remove the head right after inserting it");
    for (int gap = 0; gap <= MAX_GAP; gap++) begin
      case_head_after_insert(gap, 1'b0);
      case_head_after_insert(gap, 1'b1);
    end

    $display("case: a walker on a removed order steps off to its old next");
    for (int gap = 0; gap <= MAX_GAP; gap++) begin
      case_walker_on_removed(gap, 1'b0, 1'b0);
      case_walker_on_removed(gap, 1'b1, 1'b0);
      case_walker_on_removed(gap, 1'b0, 1'b1);
    end
  endtask

  // RANDOM TRAFFIC
  function automatic int total_orders();
    int total = 0;
    for (int session = 0; session < STRATEGY_PORTS; session++) total += lists[session].size();
    return total;
  endfunction

  function automatic int random_member_session();
    int start = $urandom_range(STRATEGY_PORTS - 1, 0);
    for (int offset = 0; offset < STRATEGY_PORTS; offset++) begin
      int session = (start + offset) % STRATEGY_PORTS;
      if (lists[session].size() != 0) return session;
    end
    return -1;
  endfunction

  // Removes favour the nodes next to the last change.
  function automatic slot_t pick_remove();
    int session;
    for (int index = recent.size() - 1; index >= 0; index--) begin
      if (!owner.exists(recent[index])) recent.delete(index);
    end
    picked_neighbour = recent.size() != 0 && $urandom_range(99, 0) < 55;
    if (picked_neighbour) begin
      return recent[$urandom_range(recent.size()-1, 0)];
    end
    session = random_member_session();
    if ($urandom_range(99, 0) < 25) return lists[session][0].slot;
    return lists[session][$urandom_range(lists[session].size()-1, 0)].slot;
  endfunction

  task automatic random_op(input int target);
    int choice = $urandom_range(99, 0);
    int insert_weight = total_orders() < target ? 45 : 25;
    int session;
    slot_t slot;
    int index;
    bit adjacent = last_change_tick == tick_count;

    // A read of a random slot beside an insert or a remove
    if (inserted_slots.size() != 0 && (choice < 90 || choice >= 96) && $urandom_range(
            99, 0
        ) < 30) begin
      pair_read = 1'b1;
      pair_slot = inserted_slots[$urandom_range(inserted_slots.size()-1, 0)];
    end

    if (choice < insert_weight) begin
      session = $urandom_range(STRATEGY_PORTS - 1, 0);
      if ($urandom_range(1, 0) == 0 && last_session >= 0) session = last_session;
      slot = free_slot();
      recent.delete();
      if (lists[session].size() != 0) recent.push_back(lists[session][0].slot);
      recent.push_back(slot);
      if (adjacent && last_session == session) back_to_back++;
      insert(session, slot);
      last_change_tick = tick_count;
      last_session = session;
    end else if (choice < 85 && total_orders() != 0) begin
      slot = pick_remove();
      session = owner[slot];
      index = position_of(slot);
      recent.delete();
      if (index > 0) recent.push_back(lists[session][index-1].slot);
      if (index + 1 < lists[session].size()) recent.push_back(lists[session][index+1].slot);
      if (adjacent && last_session == session) back_to_back++;
      if (adjacent && picked_neighbour) neighbour_removes++;
      remove(slot);
      last_change_tick = tick_count;
      last_session = session;
    end else if (choice < 90) begin
      issue(make_stim(STIM_READ_HEAD, $urandom_range(STRATEGY_PORTS - 1, 0), '0));
    end else if (choice < 96 && inserted_slots.size() != 0) begin
      read_next(inserted_slots[$urandom_range(inserted_slots.size()-1, 0)]);
    end else begin
      idle(1);
    end
  endtask

  // A live walker follows a list while it changes, every step checked.
  task automatic random_segment(input int operations, input int target);
    int done = 0;
    while (done < operations) begin
      int session = ready_walker($urandom_range(STRATEGY_PORTS - 1, 0));
      if (session >= 0 && $urandom_range(1, 0) == 0) begin
        walker_step(session);
      end else if ($urandom_range(19, 0) == 0) begin
        session = $urandom_range(STRATEGY_PORTS - 1, 0);
        if (!walker_active[session]) begin
          walker_start(session, 1'b0);
          issue(make_stim(STIM_READ_HEAD, session, '0), session);
        end else begin
          random_op(target);
        end
      end else begin
        random_op(target);
        done++;
      end
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed_probe;
    op = noise_op();
    walker_read = noise_read();
    op.valid = 1'b0;
    tick_count = 0;
    history_floor = 1;
    cycles = 0;
    last_change_tick = -1;
    last_session = -1;
    for (int index = 0; index < HOT_SLOTS; index++) hot[index] = slot_t'($urandom);
    hot[0] = '0;
    hot[1] = '1;
    hot[2] = slot_t'(127);
    hot[3] = slot_t'(128);
    seed_probe = $urandom;
    $display("random probe %08h", seed_probe);

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    driving = 1'b1;

    directed_cases();
    $display("directed cases done, %0d checks", checks);

    for (int segment = 0; segment < 60; segment++) begin
      automatic int target = (segment % 3 == 0) ? 12 : (segment % 3 == 1) ? 60 : 240;
      random_segment(SEGMENT_OPS, target);
      walk_all();
      if (segment % 20 == 7) begin
        random_segment($urandom_range(40, 5), target);
        reset_in_traffic();
        $display("reset in traffic after segment %0d", segment);
        walk_all();
      end
    end

    idle(LINKS_RESULT_LATENCY + 1);
    if (expected.size() != 0) $fatal(1, "%0d read results never arrived", expected.size());

    $display("inserts %0d, removes %0d, reads %0d", inserts, removes, reads);
    $display("same-session changes in adjacent cycles %0d, neighbour removes %0d", back_to_back,
             neighbour_removes);
    $display("full walks %0d, live walk steps %0d, resets %0d, checks %0d", walks, live_walk_steps,
             resets, checks);
    $display("reads beside an insert or idle %0d, refused beside a remove %0d", paired_reads,
             refused_reads);
    if (paired_reads == 0 || refused_reads == 0) $fatal(1, "no read met a list operation");
    $display("TEST PASSED");
    $finish;
  end

endmodule
