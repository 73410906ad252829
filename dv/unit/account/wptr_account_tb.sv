// Account, group and firm tables, kill bits and readback against a model.
module wptr_account_tb;
  import wptr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam longint ACCOUNT_DELAY = longint'(STAGE_CONFIG) - longint'(STAGE_TXN);
  localparam longint LEVEL_DELAY = longint'(ARITH_LIMITS_DELAY);
  localparam longint READBACK_DELAY = longint'(LOAD_READ_LATENCY);
  localparam longint DRAIN_CYCLES = 13;  // commit to the first loader access
  localparam longint SWITCH_DELAY = longint'(SEQ_POINT_COMMIT) + longint'(STAGE_TXN);
  localparam longint LEVEL_STAGE_OFFSET = longint'(STAGE_CONFIG) - longint'(STAGE_TXN);
  localparam int unsigned ACCOUNT_POOL = 48;
  localparam int unsigned GROUP_POOL = 24;
  localparam int unsigned FIRM_POOL = 16;
  localparam int unsigned ACCOUNT_ENTRY_W = $bits(account_entry_t);
  localparam int unsigned LEVEL_ENTRY_W = $bits(level_entry_t);
  localparam int unsigned RANDOM_W = 2 * LOAD_ENTRY_W;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // DEVICE UNDER TEST
  txn_t txn_s1;
  account_attr_t attr_s7;
  level_select_t level_select_s7;
  level_limits_t group_limits_s10;
  level_limits_t firm_limits_s10;
  kill_command_t kill_command;
  logic lookup_valid;
  account_t lookup_account;
  group_t lookup_group;
  firm_t lookup_firm;
  logic kill_s21;
  load_write_t load_write;
  load_read_t load_read;
  logic [LOAD_ENTRY_W-1:0] read_data;

  wptr_account u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sequencer_account_txn_s1(txn_s1),
      .account_decision_attr_s7(attr_s7),
      .decision_account_level_select_s7(level_select_s7),
      .account_decision_group_limits_s10(group_limits_s10),
      .account_decision_firm_limits_s10(firm_limits_s10),
      .csr_account_kill(kill_command),
      .decision_account_kill_lookup_valid_s20(lookup_valid),
      .decision_account_kill_lookup_account_s20(lookup_account),
      .decision_account_kill_lookup_group_s20(lookup_group),
      .decision_account_kill_lookup_firm_s20(lookup_firm),
      .account_decision_kill_s21(kill_s21),
      .bank_load_write(load_write),
      .bank_load_read(load_read),
      .account_bank_read_data(read_data)
  );

  // MODEL
  typedef struct {
    account_attr_t  attr;
    account_entry_t readback;
  } account_model_t;

  typedef struct {
    level_limits_t limits;
    level_entry_t  readback;
  } level_model_t;

  typedef struct {
    longint        due;
    account_t      account;
    bit            known;
    account_attr_t attr;
  } account_expected_t;

  typedef struct {
    longint        due;
    bit            group_known;
    bit            firm_known;
    level_limits_t group_limits;
    level_limits_t firm_limits;
  } level_expected_t;

  typedef struct {
    longint                  due;
    logic [LOAD_ENTRY_W-1:0] data;
  } readback_t;

  account_model_t account_model[2][int];
  level_model_t group_model[2][int];
  level_model_t firm_model[2][int];
  bit kill_global;
  bit kill_firm[FIRMS];
  bit kill_group[GROUPS];
  bit kill_account[ACCOUNTS];
  account_expected_t account_queue[$];
  level_expected_t level_queue[$];
  readback_t readback_queue[$];
  bit kill_expected_valid;
  bit kill_expected;

  account_t account_pool[ACCOUNT_POOL];
  group_t group_pool[GROUP_POOL];
  firm_t firm_pool[FIRM_POOL];

  // CYCLE STATE
  longint cycle;
  longint total_cycles;
  logic active_bank;
  logic previous_bank;
  longint switch_stage1_cycle;
  longint loader_resume_cycle;
  bit random_bank_mode;

  // COVERAGE COUNTS
  int unsigned account_checks;
  int unsigned level_checks;
  int unsigned readback_checks;
  int unsigned kill_checks;
  int unsigned kill_hits;
  int unsigned kill_edge_checks;
  int unsigned commits;

  // RANDOM DATA
  function automatic logic [RANDOM_W-1:0] random_wide();
    logic [RANDOM_W-1:0] value;
    for (int word = 0; word < RANDOM_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic account_attr_t attr_of(account_entry_t entry);
    account_attr_t attr;
    attr.group = entry.group;
    attr.firm = entry.firm;
    attr.session_mask = entry.session_mask;
    attr.cancel_on_disconnect = entry.cancel_on_disconnect;
    attr.max_order_quantity = entry.max_order_quantity;
    attr.max_order_notional = entry.max_order_notional;
    attr.open_limit = entry.open_limit;
    attr.long_limit = entry.long_limit;
    attr.short_limit = entry.short_limit;
    attr.rate_interval = entry.rate_interval;
    attr.rate_burst = entry.rate_burst;
    return attr;
  endfunction

  function automatic account_entry_t account_readback(account_entry_t entry);
    account_entry_t clean = entry;
    clean.reserved_hi = '0;
    clean.reserved_8  = '0;
    clean.reserved_5  = '0;
    clean.reserved_3  = '0;
    clean.reserved_1  = '0;
    clean.reserved_0b = '0;
    clean.reserved_0a = '0;
    return clean;
  endfunction

  function automatic level_limits_t limits_of(level_entry_t entry);
    level_limits_t limits;
    limits.max_order_quantity = entry.max_order_quantity;
    limits.max_order_notional = entry.max_order_notional;
    limits.open_limit = entry.open_limit;
    return limits;
  endfunction

  function automatic level_entry_t level_readback(level_entry_t entry);
    level_entry_t clean = entry;
    clean.reserved_hi = '0;
    clean.reserved_4  = '0;
    clean.reserved_2  = '0;
    clean.reserved_0  = '0;
    return clean;
  endfunction

  // CYCLE DRIVER
  function automatic logic bank_for_stage1(longint stage1_cycle);
    return (stage1_cycle >= switch_stage1_cycle) ? active_bank : previous_bank;
  endfunction

  function automatic bit loader_allowed();
    return cycle >= loader_resume_cycle && !random_bank_mode;
  endfunction

  task automatic drive_idle();
    txn_s1 = txn_t'(random_wide() >> (RANDOM_W - $bits(txn_t)));
    txn_s1.valid = 1'b0;
    level_select_s7 = level_select_t'(random_wide() >> (RANDOM_W - $bits(level_select_t)));
    level_select_s7.valid = 1'b0;
    kill_command = kill_command_t'(random_wide() >> (RANDOM_W - $bits(kill_command_t)));
    kill_command.valid = 1'b0;
    lookup_valid = 1'b0;
    lookup_account = account_t'($urandom);
    lookup_group = group_t'($urandom);
    lookup_firm = firm_t'($urandom);
    load_write = load_write_t'(random_wide() >> (RANDOM_W - $bits(load_write_t)));
    load_write.valid = 1'b0;
    load_read = load_read_t'(random_wide() >> (RANDOM_W - $bits(load_read_t)));
    load_read.valid = 1'b0;
  endtask

  function automatic bit kill_state(account_t account, group_t group, firm_t firm);
    return kill_global || kill_account[account] || kill_group[group] || kill_firm[firm];
  endfunction

  // Records what the current cycle's inputs mean for the model.
  task automatic settle_cycle();
    if (!rst_n) return;

    if (txn_s1.valid) begin
      account_expected_t expected;
      expected.due = cycle + ACCOUNT_DELAY;
      expected.account = txn_s1.account;
      expected.known = account_model[txn_s1.bank].exists(int'(txn_s1.account));
      if (expected.known) expected.attr = account_model[txn_s1.bank][int'(txn_s1.account)].attr;
      account_queue.push_back(expected);
    end

    if (level_select_s7.valid) begin
      level_expected_t expected;
      int group_key = int'(level_select_s7.group);
      int firm_key = int'(level_select_s7.firm);
      expected.due = cycle + LEVEL_DELAY;
      expected.group_known = group_model[level_select_s7.bank].exists(group_key);
      expected.firm_known = firm_model[level_select_s7.bank].exists(firm_key);
      if (expected.group_known) begin
        expected.group_limits = group_model[level_select_s7.bank][group_key].limits;
      end
      if (expected.firm_known) begin
        expected.firm_limits = firm_model[level_select_s7.bank][firm_key].limits;
      end
      level_queue.push_back(expected);
    end

    // the lookup sees kill commands of earlier cycles only
    kill_expected_valid = 1'b1;
    kill_expected = lookup_valid && kill_state(lookup_account, lookup_group, lookup_firm);

    if (kill_command.valid) begin
      case (kill_command.level)
        KILL_GLOBAL: kill_global = kill_command.value;
        KILL_FIRM: kill_firm[kill_command.index[FIRM_W-1:0]] = kill_command.value;
        KILL_GROUP: kill_group[kill_command.index[GROUP_W-1:0]] = kill_command.value;
        default: kill_account[kill_command.index] = kill_command.value;
      endcase
    end

    if (load_write.valid) begin
      int key = int'(load_write.index);
      case (load_write.table_id)
        TABLE_ACCOUNT: begin
          account_entry_t entry = account_entry_t'(load_write.data[ACCOUNT_ENTRY_W-1:0]);
          account_model[load_write.bank][key] = '{
              attr: attr_of(entry),
              readback: account_readback(entry)
          };
        end
        TABLE_GROUP: begin
          level_entry_t entry = level_entry_t'(load_write.data[LEVEL_ENTRY_W-1:0]);
          group_model[load_write.bank][key] = '{
              limits: limits_of(entry),
              readback: level_readback(entry)
          };
        end
        default: begin
          level_entry_t entry = level_entry_t'(load_write.data[LEVEL_ENTRY_W-1:0]);
          firm_model[load_write.bank][key] = '{
              limits: limits_of(entry),
              readback: level_readback(entry)
          };
        end
      endcase
    end

    if (load_read.valid) begin
      readback_t readback;
      int key = int'(load_read.index);
      readback.due = cycle + READBACK_DELAY;
      case (load_read.table_id)
        TABLE_ACCOUNT: readback.data = LOAD_ENTRY_W'(account_model[load_read.bank][key].readback);
        TABLE_GROUP: readback.data = LOAD_ENTRY_W'(group_model[load_read.bank][key].readback);
        default: readback.data = LOAD_ENTRY_W'(firm_model[load_read.bank][key].readback);
      endcase
      readback_queue.push_back(readback);
    end
  endtask

  task automatic check_cycle();
    if (!rst_n) begin
      kill_expected_valid = 1'b0;
      return;
    end

    if (kill_expected_valid) begin
      if (kill_s21 !== kill_expected) begin
        $fatal(1, "cycle %0d: kill result %b, expected %b", cycle, kill_s21, kill_expected);
      end
      kill_checks++;
      if (kill_expected) kill_hits++;
    end

    while (account_queue.size() != 0 && account_queue[0].due == cycle) begin
      account_expected_t expected = account_queue.pop_front();
      if (expected.known) begin
        if (attr_s7 !== expected.attr) begin
          $fatal(1, "cycle %0d: account %0d\n  expected %h\n  seen     %h", cycle,
                 expected.account, expected.attr, attr_s7);
        end
        account_checks++;
      end
    end

    while (level_queue.size() != 0 && level_queue[0].due == cycle) begin
      level_expected_t expected = level_queue.pop_front();
      if (expected.group_known) begin
        if (group_limits_s10 !== expected.group_limits) begin
          $fatal(1, "cycle %0d: group limits\n  expected %h\n  seen     %h", cycle,
                 expected.group_limits, group_limits_s10);
        end
        level_checks++;
      end
      if (expected.firm_known) begin
        if (firm_limits_s10 !== expected.firm_limits) begin
          $fatal(1, "cycle %0d: firm limits\n  expected %h\n  seen     %h", cycle,
                 expected.firm_limits, firm_limits_s10);
        end
        level_checks++;
      end
    end

    while (readback_queue.size() != 0 && readback_queue[0].due == cycle) begin
      readback_t readback = readback_queue.pop_front();
      if (read_data !== readback.data) begin
        $fatal(1, "cycle %0d: readback\n  expected %h\n  seen     %h", cycle, readback.data,
               read_data);
      end
      readback_checks++;
    end

    if ((account_queue.size() != 0 && account_queue[0].due < cycle) ||
        (level_queue.size() != 0 && level_queue[0].due < cycle) ||
        (readback_queue.size() != 0 && readback_queue[0].due < cycle)) begin
      $fatal(1, "cycle %0d: an expectation was missed", cycle);
    end
  endtask

  // Ends the current cycle and starts the next one with idle inputs.
  task automatic step();
    #1;
    settle_cycle();
    @(negedge clk);
    cycle++;
    total_cycles++;
    if (total_cycles > longint'(WATCHDOG_CYCLES))
      $fatal(1, "watchdog after %0d cycles", total_cycles);
    drive_idle();
    #1;
    check_cycle();
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // STIMULUS
  task automatic drive_write(load_table_e table_id, int index, logic [LOAD_ENTRY_W-1:0] data);
    load_write.valid = 1'b1;
    load_write.table_id = table_id;
    load_write.bank = !active_bank;
    load_write.index = 16'(index);
    load_write.data = data;
  endtask

  task automatic drive_read(load_table_e table_id, int index);
    load_read.valid = 1'b1;
    load_read.table_id = table_id;
    load_read.bank = !active_bank;
    load_read.index = 16'(index);
  endtask

  task automatic drive_kill(kill_level_e level, int index, logic value);
    kill_command.valid = 1'b1;
    kill_command.level = level;
    kill_command.index = 12'(index);
    kill_command.value = value;
  endtask

  task automatic drive_lookup(account_t account, group_t group, firm_t firm);
    lookup_valid = 1'b1;
    lookup_account = account;
    lookup_group = group;
    lookup_firm = firm;
  endtask

  function automatic account_t random_account();
    if ($urandom_range(0, 9) == 0) return account_t'($urandom);
    return account_pool[$urandom_range(0, ACCOUNT_POOL-1)];
  endfunction

  function automatic group_t random_group();
    if ($urandom_range(0, 9) == 0) return group_t'($urandom);
    return group_pool[$urandom_range(0, GROUP_POOL-1)];
  endfunction

  function automatic firm_t random_firm();
    if ($urandom_range(0, 9) == 0) return firm_t'($urandom);
    return firm_pool[$urandom_range(0, FIRM_POOL-1)];
  endfunction

  // Random reads, level selects, kills and lookups in the current cycle.
  task automatic background(int percent);
    if ($urandom_range(0, 99) < percent) begin
      txn_s1.valid = 1'b1;
      txn_s1.bank = random_bank_mode ? 1'($urandom) : bank_for_stage1(cycle);
      txn_s1.account = random_account();
    end
    if ($urandom_range(0, 99) < percent) begin
      level_select_s7.valid = 1'b1;
      level_select_s7.bank = random_bank_mode ? 1'($urandom) :
          bank_for_stage1(cycle - LEVEL_STAGE_OFFSET);
      level_select_s7.group = random_group();
      level_select_s7.firm = random_firm();
    end
    if ($urandom_range(0, 99) < percent) begin
      drive_lookup(random_account(), random_group(), random_firm());
    end
    if ($urandom_range(0, 99) < 5) begin
      case ($urandom_range(
          0, 9
      ))
        0: drive_kill(KILL_GLOBAL, $urandom_range(0, 4095), $urandom_range(0, 3) == 0);
        1, 2: drive_kill(KILL_FIRM, int'(random_firm()), 1'($urandom));
        3, 4, 5: drive_kill(KILL_GROUP, int'(random_group()), 1'($urandom));
        default: drive_kill(KILL_ACCOUNT, int'(random_account()), 1'($urandom));
      endcase
    end
  endtask

  task automatic commit_banks();
    previous_bank = bank_for_stage1(cycle);
    active_bank = !active_bank;
    switch_stage1_cycle = cycle + SWITCH_DELAY;
    loader_resume_cycle = cycle + DRAIN_CYCLES;
    commits++;
  endtask

  // Loads every pool entry of the three tables into the shadow bank, with
  // readbacks and pipeline traffic around them.
  task automatic load_shadow();
    int pending_writes[$];
    int written[$];
    while (!loader_allowed()) begin
      background(70);
      step();
    end
    for (int item = 0; item < ACCOUNT_POOL; item++) pending_writes.push_back(item);
    for (int item = 0; item < GROUP_POOL; item++) pending_writes.push_back(1000 + item);
    for (int item = 0; item < FIRM_POOL; item++) pending_writes.push_back(2000 + item);
    pending_writes.shuffle();
    while (pending_writes.size() != 0) begin
      int choice = $urandom_range(0, 9);
      background(70);
      if (choice < 5) begin
        int item = pending_writes.pop_front();
        logic [RANDOM_W-1:0] data = random_wide();
        if (item >= 2000)
          drive_write(TABLE_FIRM, int'(firm_pool[item-2000]), data[LOAD_ENTRY_W-1:0]);
        else if (item >= 1000)
          drive_write(TABLE_GROUP, int'(group_pool[item-1000]), data[LOAD_ENTRY_W-1:0]);
        else drive_write(TABLE_ACCOUNT, int'(account_pool[item]), data[LOAD_ENTRY_W-1:0]);
        written.push_back(item);
      end else if (choice < 8 && written.size() != 0) begin
        int item = written[$urandom_range(0, written.size()-1)];
        if (item >= 2000) drive_read(TABLE_FIRM, int'(firm_pool[item-2000]));
        else if (item >= 1000) drive_read(TABLE_GROUP, int'(group_pool[item-1000]));
        else drive_read(TABLE_ACCOUNT, int'(account_pool[item]));
      end
      step();
    end
  endtask

  task automatic traffic(int cycles, int percent);
    repeat (cycles) begin
      background(percent);
      step();
    end
  endtask

  // A set in cycle c and a clear in c+1, with a lookup of the target in
  // every cycle around them. Only the lookup in c+1 may see the bit.
  task automatic kill_edge_test(kill_level_e level);
    account_t account = account_pool[$urandom_range(0, ACCOUNT_POOL-1)];
    group_t group = group_pool[$urandom_range(0, GROUP_POOL-1)];
    firm_t firm = firm_pool[$urandom_range(0, FIRM_POOL-1)];
    int index;
    // start from a clear state for this target
    drive_kill(KILL_GLOBAL, 0, 1'b0);
    step();
    drive_kill(KILL_ACCOUNT, int'(account), 1'b0);
    step();
    drive_kill(KILL_GROUP, int'(group), 1'b0);
    step();
    drive_kill(KILL_FIRM, int'(firm), 1'b0);
    step();
    case (level)
      KILL_GLOBAL: index = $urandom_range(0, 4095);
      KILL_FIRM: index = int'(firm);
      KILL_GROUP: index = int'(group);
      default: index = int'(account);
    endcase
    for (int offset = 0; offset < 5; offset++) begin
      drive_lookup(account, group, firm);
      if (offset == 2) drive_kill(level, index, 1'b1);
      if (offset == 3) drive_kill(level, index, 1'b0);
      step();
      // result of the lookup of the previous cycle
      if (kill_s21 !== (offset == 3)) begin
        $fatal(1, "cycle %0d: level %0d kill edge, lookup %0d gave %b", cycle, level, offset,
               kill_s21);
      end
      kill_edge_checks++;
    end
  endtask

  task automatic reset_device(int hold_cycles);
    rst_n = 1'b0;
    account_queue.delete();
    level_queue.delete();
    readback_queue.delete();
    account_model[0].delete();
    account_model[1].delete();
    group_model[0].delete();
    group_model[1].delete();
    firm_model[0].delete();
    firm_model[1].delete();
    kill_global = 1'b0;
    kill_firm = '{default: 1'b0};
    kill_group = '{default: 1'b0};
    kill_account = '{default: 1'b0};
    kill_expected_valid = 1'b0;
    active_bank = 1'b0;
    previous_bank = 1'b0;
    switch_stage1_cycle = 0;
    loader_resume_cycle = 0;
    repeat (hold_cycles) step();
    @(posedge clk);
    rst_n <= 1'b1;
    cycle = -1;
    step();
  endtask

  // MAIN
  initial begin
    cycle = 0;
    total_cycles = 0;
    commits = 0;
    random_bank_mode = 1'b0;
    drive_idle();

    for (int item = 0; item < ACCOUNT_POOL; item++) account_pool[item] = account_t'($urandom);
    account_pool[0] = '0;
    account_pool[1] = '1;
    for (int item = 0; item < GROUP_POOL; item++) group_pool[item] = group_t'($urandom);
    group_pool[0] = '0;
    group_pool[1] = '1;
    for (int item = 0; item < FIRM_POOL; item++) firm_pool[item] = firm_t'($urandom);
    firm_pool[0] = '0;
    firm_pool[1] = '1;

    // an edge on rst_n, so the asynchronous resets take effect at once
    #1;
    reset_device(3);
    traffic(50, 80);
    load_shadow();
    commit_banks();
    traffic(30, 80);
    for (int round = 0; round < 5; round++) begin
      load_shadow();
      traffic($urandom_range(0, 3), 80);
      commit_banks();
      traffic(30, 90);
    end

    while (!loader_allowed()) begin
      background(80);
      step();
    end
    random_bank_mode = 1'b1;
    traffic(3000, 90);
    random_bank_mode = 1'b0;

    kill_edge_test(KILL_GLOBAL);
    kill_edge_test(KILL_FIRM);
    kill_edge_test(KILL_GROUP);
    kill_edge_test(KILL_ACCOUNT);

    // set many bits, then reset in mid-traffic and check they are clear
    for (int item = 0; item < ACCOUNT_POOL; item++) begin
      drive_kill(KILL_ACCOUNT, int'(account_pool[item]), 1'b1);
      background(60);
      step();
    end
    for (int item = 0; item < GROUP_POOL; item++) begin
      drive_kill(KILL_GROUP, int'(group_pool[item]), 1'b1);
      step();
    end
    load_shadow();
    traffic(5, 100);
    reset_device(4);
    for (int item = 0; item < ACCOUNT_POOL; item++) begin
      drive_lookup(account_pool[item], group_pool[item%GROUP_POOL], firm_pool[item%FIRM_POOL]);
      step();
    end
    step();
    load_shadow();
    commit_banks();
    traffic(2000, 80);
    run_cycles(int'(ACCOUNT_DELAY) + 2);

    if (account_queue.size() != 0 || level_queue.size() != 0 || readback_queue.size() != 0) begin
      $fatal(1, "expectations left over");
    end
    if (account_checks < 4000 || level_checks < 6000 || readback_checks < 300 ||
        kill_checks < 5000 || kill_hits < 500 || kill_edge_checks != 20 || commits < 7) begin
      $fatal(1, "too little checked: account %0d level %0d readback %0d kill %0d hits %0d",
             account_checks, level_checks, readback_checks, kill_checks, kill_hits);
    end
    $display("account %0d level %0d readback %0d kill %0d hits %0d", account_checks, level_checks,
             readback_checks, kill_checks, kill_hits);
    $display("TEST PASSED");
    $finish;
  end

endmodule
