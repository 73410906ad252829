// Instrument tables, tick tables, reference prices and readback against a model.
module wptr_instrument_tb;
  import wptr_pkg::*;

  localparam longint WATCHDOG_CYCLES = 200000;
  localparam longint OUTPUT_DELAY = longint'(STAGE_CONFIG) - longint'(STAGE_TXN);
  localparam longint READBACK_DELAY = longint'(LOAD_READ_LATENCY);
  localparam longint FEED_DELAY = longint'(SEQ_POINT_FEED);
  localparam longint SWITCH_DELAY = longint'(SEQ_POINT_COMMIT) + longint'(STAGE_TXN);
  localparam longint DRAIN_CYCLES = 13;  // commit to the first loader access
  localparam longint INIT_CYCLES = longint'(INIT_SWEEP_CYCLES);
  localparam int unsigned POOL_SIZE = 64;
  localparam int unsigned DENSE_INSTRUMENTS = 24;  // 0 to 23, two valid words
  localparam int unsigned USED_TABLES = 9;
  localparam int unsigned INSTRUMENT_ENTRY_W = $bits(instrument_entry_t);
  localparam int unsigned TICK_ENTRY_W = $bits(tick_band_entry_t);

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // DEVICE UNDER TEST
  logic init_active;
  logic [11:0] init_address;
  txn_t txn_s1;
  instrument_attr_t attr_s7;
  tick_table_t ticks_s7;
  reference_t reference_s7;
  logic feed_valid;
  logic feed_ready;
  instrument_t feed_instrument;
  price_t feed_price;
  ptp_t ptp_time;
  load_write_t load_write;
  load_read_t load_read;
  logic [LOAD_ENTRY_W-1:0] read_data;

  wptr_instrument u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_address(init_address),
      .sequencer_instrument_txn_s1(txn_s1),
      .instrument_decision_attr_s7(attr_s7),
      .instrument_decision_ticks_s7(ticks_s7),
      .instrument_decision_reference_s7(reference_s7),
      .feed_valid(feed_valid),
      .feed_ready(feed_ready),
      .feed_instrument(feed_instrument),
      .feed_price(feed_price),
      .ptp_time(ptp_time),
      .bank_load_write(load_write),
      .bank_load_read(load_read),
      .instrument_bank_read_data(read_data)
  );

  // MODEL
  typedef struct {
    instrument_attr_t  attr;
    instrument_entry_t readback;
  } attr_model_t;

  typedef struct {
    longint      cycle;
    instrument_t instrument;
    price_t      price;
    ptp_t        arrival;
  } update_t;

  typedef struct {
    longint           due;
    longint           stage1_cycle;
    instrument_t      instrument;
    logic             bank;
    bit               attr_known;
    instrument_attr_t attr;
    bit [7:0]         band_known;
    tick_table_t      ticks;
    reference_t       reference;
  } expected_t;

  typedef struct {
    longint                  due;
    logic [LOAD_ENTRY_W-1:0] data;
  } readback_t;

  attr_model_t attr_model[2][int];
  tick_band_t tick_model[2][int];  // keyed by 8 x table + band
  tick_band_entry_t tick_readback_model[2][int];
  reference_t reference_model[int];
  update_t pending_updates[$];
  expected_t expected_queue[$];
  readback_t readback_queue[$];

  instrument_t pool[POOL_SIZE];
  logic [7:0] used_tables[USED_TABLES];

  // CYCLE STATE
  longint cycle;
  longint total_cycles;
  logic active_bank;
  logic previous_bank;
  longint switch_stage1_cycle;
  longint loader_resume_cycle;
  bit feed_holding;
  bit random_bank_mode;

  // COVERAGE COUNTS
  int unsigned attr_checks;
  int unsigned band_checks;
  int unsigned reference_checks;
  int unsigned reference_valid_checks;
  int unsigned readback_checks;
  int unsigned m9_checks;
  int unsigned bank_switch_checks;
  int unsigned sequence_point_checks;

  // RANDOM DATA
  localparam int unsigned RANDOM_W = 2 * LOAD_ENTRY_W;

  function automatic logic [RANDOM_W-1:0] random_wide();
    logic [RANDOM_W-1:0] value;
    for (int word = 0; word < RANDOM_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic exponent_t random_exponent();
    // every value from -9 to 0
    return exponent_t'(-int'($urandom_range(0, 9)));
  endfunction

  // M9 from the arithmetic rules, in 64-bit integer arithmetic
  function automatic m9_t expected_m9(multiplier_t multiplier, exponent_t exponent);
    longint unsigned power = 1;
    for (int step = 0; step < int'(exponent) + 9; step++) begin
      power = power * 10;
    end
    return m9_t'(longint'(multiplier) * power);
  endfunction

  function automatic instrument_attr_t attr_of(instrument_entry_t entry);
    instrument_attr_t attr;
    attr.trading_state = entry.trading_state;
    attr.venue_mask = entry.venue_mask;
    attr.tick_table = entry.tick_table;
    attr.exponent = entry.exponent;
    attr.multiplier = entry.multiplier;
    attr.m9 = expected_m9(entry.multiplier, entry.exponent);
    attr.max_order_quantity = entry.max_order_quantity;
    attr.lot_inverse = entry.lot_inverse;
    attr.lot_bound = entry.lot_bound;
    attr.lot_shift = entry.lot_shift;
    attr.collar_bp = entry.collar_bp;
    attr.collar_min_width = entry.collar_min_width;
    attr.stale_threshold = entry.stale_threshold;
    return attr;
  endfunction

  function automatic instrument_entry_t without_reserved(instrument_entry_t entry);
    instrument_entry_t clean = entry;
    clean.reserved_hi = '0;
    clean.reserved_4  = '0;
    clean.reserved_1  = '0;
    clean.reserved_0b = '0;
    clean.reserved_0a = '0;
    return clean;
  endfunction

  function automatic instrument_entry_t random_instrument_entry();
    instrument_entry_t entry;
    entry = instrument_entry_t'(random_wide() >> (RANDOM_W - INSTRUMENT_ENTRY_W));
    entry.exponent = random_exponent();
    entry.tick_table = used_tables[$urandom_range(0, USED_TABLES-1)];
    case ($urandom_range(
        0, 5
    ))
      0: entry.multiplier = '1;
      1: entry.multiplier = multiplier_t'($urandom_range(0, 3));
      default: entry.multiplier = $urandom;
    endcase
    return entry;
  endfunction

  function automatic tick_band_entry_t random_band_entry();
    return tick_band_entry_t'(random_wide() >> (RANDOM_W - TICK_ENTRY_W));
  endfunction

  function automatic tick_band_t band_of(tick_band_entry_t entry);
    tick_band_t band;
    band.floor = entry.floor;
    band.tick_inverse = entry.tick_inverse;
    band.tick_bound = entry.tick_bound;
    band.tick_shift = entry.tick_shift;
    return band;
  endfunction

  function automatic tick_band_entry_t band_readback(tick_band_entry_t entry);
    tick_band_entry_t clean = entry;
    clean.reserved = '0;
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
    if (!feed_holding) begin
      feed_valid = 1'b0;
      feed_instrument = instrument_t'($urandom);
      feed_price = {$urandom, $urandom};
    end
    load_write = load_write_t'(random_wide() >> (RANDOM_W - $bits(load_write_t)));
    load_write.valid = 1'b0;
    load_read = load_read_t'(random_wide() >> (RANDOM_W - $bits(load_read_t)));
    load_read.valid = 1'b0;
  endtask

  task automatic apply_updates_until(longint last_cycle);
    while (pending_updates.size() != 0 && pending_updates[0].cycle <= last_cycle) begin
      update_t update = pending_updates.pop_front();
      reference_model[int'(update.instrument)] = '{
          valid: 1'b1,
          price: update.price,
          arrival: update.arrival
      };
    end
  endtask

  // Records what the current cycle's inputs mean for the model.
  task automatic settle_cycle();
    if (rst_n && feed_valid && feed_ready) begin
      pending_updates.push_back('{cycle: cycle, instrument: feed_instrument, price: feed_price,
                                arrival: ptp_time});
    end
    feed_holding = rst_n && feed_valid && !feed_ready;

    if (rst_n && txn_s1.valid) begin
      expected_t expected;
      int key;
      expected.due = cycle + OUTPUT_DELAY;
      expected.stage1_cycle = cycle;
      expected.instrument = txn_s1.instrument;
      expected.bank = txn_s1.bank;
      key = int'(txn_s1.instrument);
      // sequenced in cycle - 1, so updates up to cycle - 3 apply
      apply_updates_until(cycle - 1 - FEED_DELAY);
      expected.reference  = reference_model.exists(key) ? reference_model[key] : '0;
      expected.attr_known = attr_model[txn_s1.bank].exists(key);
      expected.band_known = '0;
      if (expected.attr_known) begin
        expected.attr = attr_model[txn_s1.bank][key].attr;
        for (int band = 0; band < TICK_BANDS; band++) begin
          int band_key = int'(expected.attr.tick_table) * TICK_BANDS + band;
          if (tick_model[txn_s1.bank].exists(band_key)) begin
            expected.band_known[band] = 1'b1;
            expected.ticks[band] = tick_model[txn_s1.bank][band_key];
          end
        end
      end
      expected_queue.push_back(expected);
    end

    if (rst_n && load_write.valid) begin
      if (load_write.table_id == TABLE_INSTRUMENT) begin
        instrument_entry_t entry = instrument_entry_t'(load_write.data[INSTRUMENT_ENTRY_W-1:0]);
        attr_model[load_write.bank][int'(load_write.index)] = '{
            attr: attr_of(entry),
            readback: without_reserved(entry)
        };
      end else begin
        tick_band_entry_t entry = tick_band_entry_t'(load_write.data[TICK_ENTRY_W-1:0]);
        tick_model[load_write.bank][int'(load_write.index)] = band_of(entry);
        tick_readback_model[load_write.bank][int'(load_write.index)] = band_readback(entry);
      end
    end

    if (rst_n && load_read.valid) begin
      readback_t readback;
      readback.due = cycle + READBACK_DELAY;
      if (load_read.table_id == TABLE_INSTRUMENT) begin
        readback.data = LOAD_ENTRY_W'(attr_model[load_read.bank][int'(load_read.index)].readback);
      end else begin
        readback.data = LOAD_ENTRY_W'(tick_readback_model[load_read.bank][int'(load_read.index)]);
      end
      readback_queue.push_back(readback);
    end
  endtask

  task automatic check_cycle();
    if (!rst_n) begin
      if (feed_ready !== 1'b0) $fatal(1, "feed_ready high during reset");
      return;
    end
    if (feed_ready !== (cycle >= INIT_CYCLES)) begin
      $fatal(1, "cycle %0d: feed_ready %b with init_active %b", cycle, feed_ready, init_active);
    end

    while (expected_queue.size() != 0 && expected_queue[0].due == cycle) begin
      expected_t expected = expected_queue.pop_front();
      if (expected.attr_known) begin
        if (attr_s7 !== expected.attr) begin
          $fatal(1, "cycle %0d: instrument %0d bank %0d attr\n  expected %h\n  seen     %h", cycle,
                 expected.instrument, expected.bank, expected.attr, attr_s7);
        end
        attr_checks++;
        for (int band = 0; band < TICK_BANDS; band++) begin
          if (expected.band_known[band]) begin
            if (ticks_s7[band] !== expected.ticks[band]) begin
              $fatal(
                  1,
                  "cycle %0d: instrument %0d bank %0d table %0d band %0d\n  expected %h\n  seen %h",
                  cycle, expected.instrument, expected.bank, expected.attr.tick_table, band,
                  expected.ticks[band], ticks_s7[band]);
            end
            band_checks++;
          end
        end
      end
      if (reference_s7.valid !== expected.reference.valid ||
          (expected.reference.valid && (reference_s7.price !== expected.reference.price ||
                                        reference_s7.arrival !== expected.reference.arrival))) begin
        $fatal(
            1, "cycle %0d: instrument %0d (stage 1 in %0d) reference\n  expected %h\n  seen     %h",
            cycle, expected.instrument, expected.stage1_cycle, expected.reference, reference_s7);
      end
      reference_checks++;
      if (expected.reference.valid) reference_valid_checks++;
    end
    if (expected_queue.size() != 0 && expected_queue[0].due < cycle) begin
      $fatal(1, "cycle %0d: expectation for cycle %0d missed", cycle, expected_queue[0].due);
    end

    while (readback_queue.size() != 0 && readback_queue[0].due == cycle) begin
      readback_t readback = readback_queue.pop_front();
      if (read_data !== readback.data) begin
        $fatal(1, "cycle %0d: readback\n  expected %h\n  seen     %h", cycle, readback.data,
               read_data);
      end
      readback_checks++;
    end
  endtask

  // Ends the current cycle and starts the next one with idle inputs.
  task automatic step();
    #1;
    settle_cycle();
    @(negedge clk);
    cycle++;
    total_cycles++;
    if (total_cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog after %0d cycles", total_cycles);
    init_active = rst_n && cycle < INIT_CYCLES;
    init_address = 12'(cycle);
    ptp_time = ptp_time + 64'($urandom_range(1, 5));
    drive_idle();
    #1;
    check_cycle();
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // STIMULUS
  task automatic drive_txn(logic bank, instrument_t instrument);
    txn_s1.valid = 1'b1;
    txn_s1.bank = bank;
    txn_s1.instrument = instrument;
  endtask

  task automatic drive_feed(instrument_t instrument, price_t price);
    if (feed_holding) return;
    feed_valid = 1'b1;
    feed_instrument = instrument;
    feed_price = price;
  endtask

  task automatic drive_write_instrument(int index, instrument_entry_t entry);
    load_write.valid = 1'b1;
    load_write.table_id = TABLE_INSTRUMENT;
    load_write.bank = !active_bank;
    load_write.index = 16'(index);
    load_write.data[INSTRUMENT_ENTRY_W-1:0] = entry;
  endtask

  task automatic drive_write_band(int table_number, int band, tick_band_entry_t entry);
    load_write.valid = 1'b1;
    load_write.table_id = TABLE_TICK_BAND;
    load_write.bank = !active_bank;
    load_write.index = 16'(table_number * TICK_BANDS + band);
    load_write.data[TICK_ENTRY_W-1:0] = entry;
  endtask

  task automatic drive_read(load_table_e table_id, int index);
    load_read.valid = 1'b1;
    load_read.table_id = table_id;
    load_read.bank = !active_bank;
    load_read.index = 16'(index);
  endtask

  function automatic instrument_t random_instrument();
    if ($urandom_range(0, 9) == 0) return instrument_t'($urandom);
    return pool[$urandom_range(0, POOL_SIZE-1)];
  endfunction

  // Random transactions and feed updates in the current cycle.
  task automatic background(int txn_percent, int feed_percent);
    if ($urandom_range(0, 99) < txn_percent) begin
      logic bank = random_bank_mode ? 1'($urandom) : bank_for_stage1(cycle);
      drive_txn(bank, random_instrument());
    end
    if ($urandom_range(0, 99) < feed_percent) begin
      drive_feed(random_instrument(), {$urandom, $urandom});
    end
  endtask

  task automatic commit_banks();
    // no loader access in this cycle, so the last one was at least a cycle ago
    previous_bank = bank_for_stage1(cycle);
    active_bank = !active_bank;
    switch_stage1_cycle = cycle + SWITCH_DELAY;
    loader_resume_cycle = cycle + DRAIN_CYCLES;
    bank_switch_checks++;
  endtask

  // Loads every used tick table and every pool instrument into the shadow
  // bank, with readbacks, transactions and feed updates around them.
  task automatic load_shadow(int directed_m9);
    int pending_writes[$];
    int written[$];
    while (!loader_allowed()) begin
      background(70, 30);
      step();
    end
    for (int table_index = 0; table_index < USED_TABLES; table_index++) begin
      for (int band = 0; band < TICK_BANDS; band++) begin
        pending_writes.push_back(-(int'(used_tables[table_index]) * TICK_BANDS + band) - 1);
      end
    end
    for (int entry = 0; entry < POOL_SIZE; entry++) pending_writes.push_back(entry);
    pending_writes.shuffle();
    while (pending_writes.size() != 0) begin
      int choice = $urandom_range(0, 9);
      background(70, 30);
      if (choice < 5) begin
        int item = pending_writes.pop_front();
        if (item < 0) begin
          int band_index = -item - 1;
          drive_write_band(band_index / TICK_BANDS, band_index % TICK_BANDS, random_band_entry());
        end else begin
          instrument_entry_t entry = random_instrument_entry();
          if (directed_m9 != 0 && item < 10) begin
            entry.exponent   = exponent_t'(-int'(item));
            entry.multiplier = (item == 0) ? multiplier_t'(0) : '1;
          end
          drive_write_instrument(int'(pool[item]), entry);
        end
        written.push_back(item);
      end else if (choice < 8 && written.size() != 0) begin
        int item = written[$urandom_range(0, written.size()-1)];
        if (item < 0) drive_read(TABLE_TICK_BAND, -item - 1);
        else drive_read(TABLE_INSTRUMENT, int'(pool[item]));
      end
      step();
    end
  endtask

  task automatic traffic(int cycles, int txn_percent, int feed_percent);
    repeat (cycles) begin
      background(txn_percent, feed_percent);
      step();
    end
  endtask

  // Two feed updates of one instrument in consecutive cycles, with a
  // transaction on it in every cycle. The old, first and second prices all
  // differ, so seeing an update one cycle early or late is a mismatch.
  task automatic sequence_point_test(instrument_t instrument);
    price_t first_price;
    price_t second_price;
    int checks_before;
    first_price   = {$urandom, $urandom};
    second_price  = ~first_price;
    checks_before = reference_checks;
    for (int offset = 0; offset < 10; offset++) begin
      drive_txn(bank_for_stage1(cycle), instrument);
      if (offset == 3 || offset == 4) begin
        if (feed_holding || !feed_ready) $fatal(1, "cycle %0d: feed port not ready", cycle);
        drive_feed(instrument, (offset == 3) ? first_price : second_price);
      end
      step();
    end
    run_cycles(int'(OUTPUT_DELAY));
    if (reference_checks - checks_before < 10) $fatal(1, "sequence point test checked too little");
    sequence_point_checks++;
  endtask

  // Instruments 0 to 9 carry every exponent with the largest multiplier, and
  // a zero multiplier, in the bank just committed.
  task automatic m9_test();
    int checks_before;
    while (cycle < switch_stage1_cycle) begin
      background(0, 30);
      step();
    end
    run_cycles(int'(OUTPUT_DELAY));
    checks_before = attr_checks;
    for (int item = 0; item < 10; item++) begin
      drive_txn(bank_for_stage1(cycle), pool[item]);
      step();
    end
    run_cycles(int'(OUTPUT_DELAY));
    if (attr_checks - checks_before != 10) $fatal(1, "M9 entries not all checked");
    m9_checks += 10;
  endtask

  task automatic dense_feed_test();
    for (int instrument = 0; instrument < DENSE_INSTRUMENTS; instrument++) begin
      drive_feed(instrument_t'(instrument), {$urandom, $urandom});
      if (instrument >= 3) drive_txn(bank_for_stage1(cycle), instrument_t'(instrument - 3));
      step();
    end
    for (int instrument = 0; instrument < DENSE_INSTRUMENTS; instrument++) begin
      drive_txn(bank_for_stage1(cycle), instrument_t'(instrument));
      step();
    end
    run_cycles(int'(OUTPUT_DELAY));
  endtask

  task automatic reset_device(int hold_cycles);
    rst_n = 1'b0;
    expected_queue.delete();
    readback_queue.delete();
    pending_updates.delete();
    reference_model.delete();
    attr_model[0].delete();
    attr_model[1].delete();
    tick_model[0].delete();
    tick_model[1].delete();
    tick_readback_model[0].delete();
    tick_readback_model[1].delete();
    feed_holding = 1'b0;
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

  // Runs through the init sweep with a feed update waiting from before its
  // end. The update must go through in the first cycle after the sweep.
  task automatic init_sweep();
    while (cycle < INIT_CYCLES - 8) step();
    drive_feed(pool[0], {$urandom, $urandom});
    while (cycle < INIT_CYCLES) begin
      if (!feed_holding && cycle > INIT_CYCLES - 8) begin
        $fatal(1, "cycle %0d: feed accepted during the init sweep", cycle);
      end
      step();
    end
    // cycle 4096, the first with feed_ready
    if (!feed_holding || !feed_valid) $fatal(1, "held feed update lost before the sweep ended");
    drive_txn(1'b0, pool[0]);
    step();
    if (pending_updates.size() != 1 || pending_updates[0].cycle != INIT_CYCLES) begin
      $fatal(1, "feed update not taken in the first cycle after the sweep");
    end
  endtask

  // Every pool instrument must read invalid after the sweep.
  task automatic invalid_after_reset_test();
    int invalid_before = reference_checks - reference_valid_checks;
    for (int index = 1; index < POOL_SIZE; index++) begin
      drive_txn(1'($urandom), pool[index]);
      step();
    end
    run_cycles(int'(OUTPUT_DELAY));
    if (reference_checks - reference_valid_checks < invalid_before + POOL_SIZE - 1) begin
      $fatal(1, "pool references not all invalid after the sweep");
    end
  endtask

  // MAIN
  initial begin
    cycle = 0;
    total_cycles = 0;
    ptp_time = {$urandom, $urandom};
    feed_holding = 1'b0;
    random_bank_mode = 1'b0;
    init_active = 1'b0;
    init_address = '0;
    drive_idle();

    for (int index = 0; index < DENSE_INSTRUMENTS; index++) pool[index] = instrument_t'(index);
    pool[DENSE_INSTRUMENTS] = instrument_t'(INSTRUMENTS - 1);
    for (int index = DENSE_INSTRUMENTS + 1; index < POOL_SIZE; index++) begin
      pool[index] = instrument_t'($urandom_range(DENSE_INSTRUMENTS, INSTRUMENTS - 2));
    end
    for (int index = 0; index < USED_TABLES - 1; index++) used_tables[index] = 8'(index);
    used_tables[USED_TABLES-1] = 8'd255;

    // an edge on rst_n, so the asynchronous resets take effect at once
    #1;
    reset_device(3);
    init_sweep();
    invalid_after_reset_test();

    // bank 1 loaded while bank 0 is active, then swapped back and forth
    load_shadow(1);
    commit_banks();
    m9_test();
    traffic(40, 80, 30);
    load_shadow(0);
    commit_banks();
    traffic(40, 80, 30);
    for (int round = 0; round < 4; round++) begin
      load_shadow(0);
      traffic($urandom_range(0, 3), 80, 30);
      commit_banks();
      traffic(30, 90, 40);
    end

    // bank select per transaction with both banks loaded
    while (!loader_allowed()) begin
      background(80, 30);
      step();
    end
    random_bank_mode = 1'b1;
    traffic(3000, 90, 50);
    random_bank_mode = 1'b0;

    sequence_point_test(pool[5]);
    sequence_point_test(pool[DENSE_INSTRUMENTS+3]);
    dense_feed_test();
    traffic(2000, 70, 60);

    // reset in mid-traffic, with loads, feeds and transactions in flight
    load_shadow(0);
    repeat (3) begin
      background(90, 90);
      if (loader_allowed()) drive_write_instrument(int'(pool[1]), random_instrument_entry());
      step();
    end
    reset_device(4);
    init_sweep();
    invalid_after_reset_test();
    load_shadow(1);
    commit_banks();
    m9_test();
    traffic(3000, 80, 40);
    run_cycles(int'(OUTPUT_DELAY + READBACK_DELAY) + 2);

    if (expected_queue.size() != 0 || readback_queue.size() != 0) begin
      $fatal(1, "expectations left over");
    end
    if (attr_checks < 5000 || band_checks < 20000 || reference_valid_checks < 2000 ||
        reference_checks < 6000 || readback_checks < 300 || m9_checks != 20 ||
        bank_switch_checks < 7 || sequence_point_checks != 2) begin
      $fatal(1, "too little checked: attr %0d band %0d reference %0d valid %0d readback %0d m9 %0d",
             attr_checks, band_checks, reference_checks, reference_valid_checks, readback_checks,
             m9_checks);
    end
    $display("attr %0d band %0d reference %0d valid %0d readback %0d", attr_checks, band_checks,
             reference_checks, reference_valid_checks, readback_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
