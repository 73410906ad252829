// Test sequences of wptr_top_tb.

localparam int unsigned TABLE_ENTRIES = 16;
localparam logic [63:0] REFERENCE = 64'd1000;

bit shadow_bank;

// RESET AND BRING-UP
task automatic reset_gate();
  rst_n <= 1'b0;
  repeat (4) @(posedge clk);
  scoreboard.gate_reset();
  shadow_bank = 1'b1;
  @(negedge clk);
  rst_n <= 1'b1;
  while (cycle_now != 64'd0) @(posedge clk);
  scoreboard.model.strategy_link_change(0, strategy_link_up);
  scoreboard.model.venue_link_change(0, venue_link_up);
endtask

task automatic idle_strategy(input int port);
  case (port)
    0: g_strategy[0].u_strategy.u_source.idle();
    1: g_strategy[1].u_strategy.u_source.idle();
    2: g_strategy[2].u_strategy.u_source.idle();
    3: g_strategy[3].u_strategy.u_source.idle();
    4: g_strategy[4].u_strategy.u_source.idle();
    5: g_strategy[5].u_strategy.u_source.idle();
    6: g_strategy[6].u_strategy.u_source.idle();
    default: g_strategy[7].u_strategy.u_source.idle();
  endcase
endtask

task automatic wait_cycles(input int unsigned cycles);
  repeat (cycles) @(posedge clk);
endtask

function automatic logic [63:0] instrument_word0(input logic [7:0] tick_table,
                                                 input logic [31:0] multiplier);
  // Open, every venue, exponent -2
  return {multiplier, 4'd0, 4'hE, 8'hFF, 6'd0, STATE_OPEN, tick_table};
endfunction

// Instruments, tick tables, accounts, groups and firms used by the tests
task automatic load_tables(input bit bank);
  logic [63:0] words[$];
  for (int index = 0; index < TABLE_ENTRIES; index++) begin
    words = '{
        instrument_word0(8'd0, 32'd1),
        64'd1_000_000,
        64'd1,
        '1,
        {32'd1_000_000_000, 16'd1000, 16'd0},
        64'd0,
        64'd0,
        64'd0
    };
    u_load.load_entry(bank, LOAD_INSTRUMENTS, index, 8, words);
    words = '{
        64'(index % GROUPS) | (64'(index % FIRMS) << 16) | (64'hFF << 24),
        64'd1_000_000,
        '1,
        64'hFFFF_FFFF,
        '1,
        64'hFFFF_FFFF,
        64'd1_000_000_000_000,
        64'd1_000_000_000_000,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0
    };
    u_load.load_entry(bank, LOAD_ACCOUNTS, index, 16, words);
    words = '{64'd1_000_000, '1, 64'hFFFF_FFFF, '1, 64'hFFFF_FFFF, 64'd0, 64'd0, 64'd0};
    u_load.load_entry(bank, LOAD_GROUPS, index, 8, words);
    u_load.load_entry(bank, LOAD_FIRMS, index, 8, words);
  end
  for (int band = 0; band < 8; band++) begin
    words = '{(band == 0) ? 64'h8000_0000_0000_0000 : 64'h7FFF_FFFF_FFFF_FFFF, 64'd1, '1, 64'd0};
    u_load.load_entry(bank, LOAD_TICK_BANDS, band, 4, words);
  end

  // An exponent of +1 is refused
  words = '{
      {32'd1, 4'd0, 4'h1, 8'hFF, 6'd0, STATE_OPEN, 8'd0},
      64'd1,
      64'd1,
      '1,
      64'd0,
      64'd0,
      64'd0,
      64'd0
  };
  u_load.load_entry(bank, LOAD_INSTRUMENTS, TABLE_ENTRIES, 8, words);
  for (int index = 0; index < 4; index++) begin
    u_load.check_entry(bank, LOAD_INSTRUMENTS, index, 8);
    u_load.check_entry(bank, LOAD_ACCOUNTS, index, 16);
    u_load.check_entry(bank, LOAD_GROUPS, index, 8);
    u_load.check_entry(bank, LOAD_FIRMS, index, 8);
    u_load.check_entry(bank, LOAD_TICK_BANDS, index, 4);
  end
endtask

task automatic commit();
  logic [31:0] status;
  u_host.write_ok(REG_COMMIT, 32'd1);
  do u_host.read_ok(REG_STATUS, status); while (status[STATUS_COMMIT_BUSY]);
  shadow_bank = !shadow_bank;
endtask

task automatic bring_up();
  logic [31:0] value;
  while (cycle_now < 64'(INIT_CYCLES)) @(posedge clk);
  u_host.read_ok(REG_ID, value);
  if (value != 32'h5750_5452) $fatal(1, "ID %08h", value);
  u_host.read_ok(REG_VERSION, value);
  if (value != 32'h0001_0000) $fatal(1, "VERSION %08h", value);
  u_host.read_ok(REG_STATUS, value);
  if (!value[STATUS_INIT_DONE]) $fatal(1, "init_done low at cycle %0d", cycle_now);
  u_host.write_ok(REG_RING_BASE, RING_BASE_ADDRESS[31:0]);
  u_host.write_ok(REG_RING_BASE + 12'd4, RING_BASE_ADDRESS[63:32]);
  u_host.write_ok(REG_RING_SIZE_LOG2, RING_LOG2);
  u_audit.ring_base = RING_BASE_ADDRESS;
  u_audit.ring_records = 1 << RING_LOG2;
  load_tables(shadow_bank);
  commit();
  strategy_link_up <= 8'hFF;
  venue_link_up <= 8'hFF;
  u_host.write_ok(REG_CONTROL, 32'd1);
  for (int index = 0; index < TABLE_ENTRIES; index++) u_feed.update(16'(index), REFERENCE);
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b1);
endtask

task automatic set_answering(input int venue, input bit answering);
  case (venue)
    0: g_venue[0].u_venue.answering = answering;
    1: g_venue[1].u_venue.answering = answering;
    2: g_venue[2].u_venue.answering = answering;
    3: g_venue[3].u_venue.answering = answering;
    4: g_venue[4].u_venue.answering = answering;
    5: g_venue[5].u_venue.answering = answering;
    6: g_venue[6].u_venue.answering = answering;
    default: g_venue[7].u_venue.answering = answering;
  endcase
endtask

// Host keeps the ring drained so that it never fills by accident
task automatic consume_ring();
  logic [31:0] producer;
  u_host.read_ok(REG_RING_PRODUCER, producer);
  u_host.write_ok(REG_RING_CONSUMER, producer);
endtask

// EXPOSURE QUERY
task automatic exposure_query(input logic [11:0] account, input logic [15:0] instrument);
  logic [31:0] status;
  logic [63:0] sequence_number;
  query_result_t seen;
  int unsigned waited = 0;
  u_host.write_ok(REG_QUERY_KEY, {instrument, 4'd0, account});
  u_host.write_ok(REG_QUERY_START, 32'd1);
  do u_host.read_ok(REG_QUERY_STATUS, status); while (status[0]);
  seen.found = status[1];
  u_host.read64(REG_QUERY_SEQ, sequence_number);
  u_host.read64(REG_QUERY_OPEN_BUY, seen.open_buy);
  u_host.read64(REG_QUERY_OPEN_SELL, seen.open_sell);
  u_host.read64(REG_QUERY_NET, seen.net);
  u_host.read128(REG_QUERY_ACCOUNT_OPEN, seen.account_open);
  u_host.read128(REG_QUERY_GROUP_OPEN, seen.group_open);
  u_host.read128(REG_QUERY_FIRM_OPEN, seen.firm_open);
  while (scoreboard.query_expected.size() == 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  scoreboard.check_query(seen, sequence_number);
endtask

// Every output drained and every report answered
task automatic drain();
  logic [63:0] commit_sequence;
  int unsigned quiet = 0;
  int unsigned waited = 0;
  while (quiet < 200 && waited < 200_000) begin
    bit busy = 1'b0;
    @(posedge clk);
    waited++;
    for (int p = 0; p < PORTS; p++) begin
      if (scoreboard.strategy_sent[p].size() != 0 || scoreboard.response_expected[p].size() != 0) begin
        busy = 1'b1;
      end
    end
    for (int v = 0; v < VENUES; v++) begin
      if (scoreboard.report_sent[v].size() != 0 || scoreboard.venue_expected[v].size() != 0) begin
        busy = 1'b1;
      end
    end
    if (scoreboard.audit_seen.size() != 0) busy = 1'b1;
    quiet = busy ? 0 : quiet + 1;
  end
  for (int account = 0; account < 4; account++) exposure_query(12'(account), 16'd0);
  u_host.read64(REG_COMMIT_SEQ, commit_sequence);
  scoreboard.check_commit_sequence(commit_sequence);
  wait_cycles(100);
endtask

// TESTS
task automatic test_smoke();
  g_strategy[0].u_strategy.new_order(3'd0, 16'd1, 12'd1, 1'b0, REFERENCE, 40'd10);
  g_strategy[1].u_strategy.new_order(3'd1, 16'd1, 12'd1, 1'b1, REFERENCE, 40'd5);
  g_strategy[2].u_strategy.new_order(3'd2, 16'd2, 12'd2, 1'b0, REFERENCE + 64'd1, 40'd0);
  wait_cycles(200);
  exposure_query(12'd1, 16'd1);
  g_strategy[0].u_strategy.cancel(g_strategy[0].u_strategy.sent[0]);
  wait_cycles(200);
endtask

// A lone record reaches its output port 26 cycles after its last beat
task automatic test_latency();
  longint last_beat;
  int unsigned count_before;
  ingress_record_t duplicate;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  wait_cycles(100);
  count_before = g_venue[3].u_venue.u_sink.records_seen;
  g_strategy[5].u_strategy.new_order(3'd3, 16'd4, 12'd4, 1'b0, REFERENCE, 40'd7);
  last_beat = longint'(g_strategy[5].u_strategy.u_source.last_beat_cycle);
  while (g_venue[3].u_venue.u_sink.records_seen == count_before) @(posedge clk);
  if (g_venue[3].u_venue.u_sink.last_start != last_beat + LATENCY_CYCLES) begin
    $fatal(1, "venue record first beat in cycle %0d, last strategy beat in cycle %0d",
           g_venue[3].u_venue.u_sink.last_start, last_beat);
  end

  // A rejected duplicate comes back after the same latency
  wait_cycles(100);
  count_before = g_strategy[5].u_strategy.u_responses.records_seen;
  duplicate = strategy_record(
      TYPE_NEW,
      1'b0,
      3'd3,
      16'd4,
      12'd4,
      g_strategy[5].u_strategy.sent[0].client_id,
      REFERENCE,
      40'd7,
      64'd0
  );
  g_strategy[5].u_strategy.u_source.send_record(duplicate.beats);
  last_beat = longint'(g_strategy[5].u_strategy.u_source.last_beat_cycle);
  while (g_strategy[5].u_strategy.u_responses.records_seen == count_before) @(posedge clk);
  if (g_strategy[5].u_strategy.u_responses.last_start != last_beat + LATENCY_CYCLES) begin
    $fatal(1, "response first beat in cycle %0d, last strategy beat in cycle %0d",
           g_strategy[5].u_strategy.u_responses.last_start, last_beat);
  end
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b1);
endtask

// Eight ports streaming: one transaction every cycle in the steady part
task automatic test_throughput();
  logic [63:0] cycles[logic [63:0]];
  logic [63:0] first;
  int unsigned count = 0;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  fork
    g_strategy[0].u_strategy.traffic_new(120);
    g_strategy[1].u_strategy.traffic_new(120);
    g_strategy[2].u_strategy.traffic_new(120);
    g_strategy[3].u_strategy.traffic_new(120);
    g_strategy[4].u_strategy.traffic_new(120);
    g_strategy[5].u_strategy.traffic_new(120);
    g_strategy[6].u_strategy.traffic_new(120);
    g_strategy[7].u_strategy.traffic_new(120);
  join
  wait_cycles(300);
  foreach (u_audit.memory[address]) begin
    audit_record_t record = u_audit.memory[address];
    cycles[record.sequence_number] = record.cycle;
  end
  void'(cycles.first(first));
  for (logic [63:0] number = first + 64'd100; number < first + 64'd800; number++) begin
    if (!cycles.exists(number) || !cycles.exists(number + 1)) continue;
    count++;
    if (cycles[number+1] != cycles[number] + 64'd1) begin
      $fatal(1, "seq %0d in cycle %0d, seq %0d in cycle %0d", number, cycles[number], number + 1,
             cycles[number+1]);
    end
  end
  if (count < 600) $fatal(1, "only %0d back-to-back pairs seen", count);
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b1);
endtask

// Random TREADY on every output, gaps on every input
task automatic set_stalls(input int unsigned percent);
  g_venue[0].u_venue.u_sink.stall_percent = percent;
  g_strategy[0].u_strategy.u_responses.stall_percent = percent;
  g_strategy[0].u_strategy.u_source.gap_percent = percent;
  g_venue[1].u_venue.u_sink.stall_percent = percent;
  g_strategy[1].u_strategy.u_responses.stall_percent = percent;
  g_strategy[1].u_strategy.u_source.gap_percent = percent;
  g_venue[2].u_venue.u_sink.stall_percent = percent;
  g_strategy[2].u_strategy.u_responses.stall_percent = percent;
  g_strategy[2].u_strategy.u_source.gap_percent = percent;
  g_venue[3].u_venue.u_sink.stall_percent = percent;
  g_strategy[3].u_strategy.u_responses.stall_percent = percent;
  g_strategy[3].u_strategy.u_source.gap_percent = percent;
  g_venue[4].u_venue.u_sink.stall_percent = percent;
  g_strategy[4].u_strategy.u_responses.stall_percent = percent;
  g_strategy[4].u_strategy.u_source.gap_percent = percent;
  g_venue[5].u_venue.u_sink.stall_percent = percent;
  g_strategy[5].u_strategy.u_responses.stall_percent = percent;
  g_strategy[5].u_strategy.u_source.gap_percent = percent;
  g_venue[6].u_venue.u_sink.stall_percent = percent;
  g_strategy[6].u_strategy.u_responses.stall_percent = percent;
  g_strategy[6].u_strategy.u_source.gap_percent = percent;
  g_venue[7].u_venue.u_sink.stall_percent = percent;
  g_strategy[7].u_strategy.u_responses.stall_percent = percent;
  g_strategy[7].u_strategy.u_source.gap_percent = percent;
  u_audit.stall_percent = percent;
endtask

// Mixed traffic with outside events in between
task automatic test_random();
  set_stalls(20);
  fork
    g_strategy[0].u_strategy.traffic(300);
    g_strategy[1].u_strategy.traffic(300);
    g_strategy[2].u_strategy.traffic(300);
    g_strategy[3].u_strategy.traffic(300);
    g_strategy[4].u_strategy.traffic(300);
    g_strategy[5].u_strategy.traffic(300);
    g_strategy[6].u_strategy.traffic(300);
    g_strategy[7].u_strategy.traffic(300);
    begin
      for (int round = 0; round < 20; round++) begin
        wait_cycles(50 + $urandom % 100);
        case ($urandom % 6)
          0: u_feed.update(16'($urandom % 8), REFERENCE + 64'($urandom % 3));
          1: u_host.write_ok(REG_KILL, {15'd0, 1'b1, 2'd0, KILL_ACCOUNT, 12'($urandom % 8)});
          2: u_host.write_ok(REG_KILL, {15'd0, 1'b0, 2'd0, KILL_ACCOUNT, 12'($urandom % 8)});
          3: exposure_query(12'($urandom % 8), 16'($urandom % 8));
          4: begin
            int unsigned venue = $urandom % 8;
            venue_link_up[venue] <= !venue_link_up[venue];
          end
          default: consume_ring();
        endcase
      end
      venue_link_up <= 8'hFF;
      set_stalls(0);
      for (int account = 0; account < 8; account++) begin
        u_host.write_ok(REG_KILL, {15'd0, 1'b0, 2'd0, KILL_ACCOUNT, 12'(account)});
      end
    end
  join
endtask

// Kill raised and cleared while orders stream through the pipeline
task automatic test_kill_pipeline();
  fork
    g_strategy[0].u_strategy.traffic_new(200);
    g_strategy[3].u_strategy.traffic_new(200);
    g_strategy[6].u_strategy.traffic_new(200);
    begin
      wait_cycles(150);
      u_host.write_ok(REG_KILL, 32'h0001_0000);
      wait_cycles(40);
      u_host.write_ok(REG_KILL, 32'h0000_0000);
      wait_cycles(60);
      strategy_link_up[3] <= 1'b0;
      wait_cycles(30);
      strategy_link_up[3] <= 1'b1;
    end
  join
endtask

// Ring of 128 records without the host consuming, then reopened
task automatic test_audit_ring();
  logic [31:0] value;
  u_host.write_ok(REG_RING_SIZE_LOG2, 32'd7);
  u_audit.ring_records = 128;
  u_host.write_ok(REG_RING_LOW_WATER, 32'd16);
  fork
    g_strategy[1].u_strategy.traffic(200);
    g_strategy[2].u_strategy.traffic(200);
  join
  wait_cycles(200);
  u_host.read_ok(REG_FAIL_CLOSED, value);
  if (!value[0]) $fatal(1, "ring of 128 records never failed closed");
  consume_ring();
  u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
  g_strategy[1].u_strategy.traffic(20);
  consume_ring();
endtask

// Reset in the middle of traffic, then an order in the first cycle after the sweep
task automatic test_reset_traffic();
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  wait_cycles(100);
  fork
    begin
      fork
        g_strategy[0].u_strategy.traffic(400);
        g_strategy[4].u_strategy.traffic(400);
      join_none
      wait_cycles(300);
      disable fork;
    end
  join
  for (int port = 0; port < PORTS; port++) idle_strategy(port);
  reset_gate();
  while (cycle_now < 64'(INIT_CYCLES) - 64'd2) @(posedge clk);
  g_strategy[2].u_strategy.new_order(3'd1, 16'd1, 12'd1, 1'b0, REFERENCE, 40'd1);
  bring_up();
  g_strategy[2].u_strategy.traffic(50);
endtask
