// Test sequences of wptr_top_tb.

localparam int unsigned TABLE_ENTRIES = 16;
localparam int unsigned MIXED_FIRST = 16;  // entries 16 to 23 carry tighter or unusual settings
localparam int unsigned MIXED_ENTRIES = 8;
localparam logic [15:0] UNFED_INSTRUMENT = 16'd18;
localparam logic [63:0] REFERENCE = 64'd1000;
localparam logic [63:0] SIGNED_MIN = 64'h8000_0000_0000_0000;
localparam logic [63:0] SIGNED_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
localparam logic [63:0] NO_LIMIT = '1;

bit shadow_bank;
int unsigned ring_log2_setting = RING_LOG2;
logic [31:0] ring_low_water_setting = '0;
int unsigned queries_checked;

// Ring settings have no sequence point, so they are written before the gate opens
task automatic configure_test(input string name);
  /*verilator no_inline_task*/
  if (name == "audit_ring") begin
    ring_log2_setting = 7;
    ring_low_water_setting = 32'd16;
  end
endtask

function automatic void note(input string text);
  $display("cycle %0d: %s", cycle_now, text);
endfunction

// RESET AND BRING-UP
function automatic bit any_port_ready();
  return s_strategy_tready != 0 || s_report_tready != 0 || feed_ready || s_axil_awready ||
      s_axil_arready || s_axil_wready || s_axi_load_awready || s_axi_load_arready ||
      s_axi_load_wready;
endfunction

// No port may take a transfer during reset either
task automatic reset_gate();
  /*verilator no_inline_task*/
  rst_n <= 1'b0;
  repeat (4) begin
    @(posedge clk);
    if (any_port_ready()) begin
      $error("a port is ready during reset");
      scoreboard.failures++;
    end
  end
  scoreboard.gate_reset();
  shadow_bank = 1'b1;
  @(negedge clk);
  rst_n <= 1'b1;
  while (cycle_now != 64'd0) @(posedge clk);
  scoreboard.model.strategy_link_change(0, strategy_link_up);
  scoreboard.model.venue_link_change(0, venue_link_up);
endtask

task automatic idle_strategy(input int port);
  /*verilator no_inline_task*/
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
  /*verilator no_inline_task*/
  repeat (cycles) @(posedge clk);
endtask

// CONFIGURATION
function automatic logic [63:0] instrument_word0(input logic [7:0] tick_table,
                                                 input logic [31:0] multiplier);
  // Open, every venue, exponent -2
  return {multiplier, 3'd0, -5'sd2, 8'hFF, 6'd0, STATE_OPEN, tick_table};
endfunction

// Inverse of an odd value modulo 2^64, by Newton steps
function automatic logic [63:0] odd_inverse(input logic [63:0] value);
  logic [63:0] inverse = value;
  for (int step = 0; step < 6; step++) inverse = inverse * (64'd2 - value * inverse);
  return inverse;
endfunction

// Tick band or lot words for a size d: shift, inverse and bound
function automatic void divisor_fields(input logic [63:0] size, output logic [5:0] shift,
                                       output logic [63:0] inverse, output logic [63:0] bound);
  logic [63:0] odd = size;
  shift = '0;
  while (!odd[0]) begin
    odd = odd >> 1;
    shift++;
  end
  inverse = odd_inverse(odd);
  bound   = NO_LIMIT / odd;
endfunction

task automatic load_tick_band(input bit bank, input int unsigned entry, input logic [63:0] floor,
                              input logic [63:0] size);
  /*verilator no_inline_task*/
  logic [63:0] words[$];
  logic [5:0] shift;
  logic [63:0] inverse;
  logic [63:0] bound;
  divisor_fields(size, shift, inverse, bound);
  words = '{floor, inverse, bound, 64'(shift)};
  u_load.load_entry(bank, LOAD_TICK_BANDS, entry, 4, words);
endtask

// Instruments, tick tables, accounts, groups and firms used by the tests
task automatic load_tables(input bit bank);
  /*verilator no_inline_task*/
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
    load_tick_band(bank, band, (band == 0) ? SIGNED_MIN : SIGNED_MAX, 64'd1);
  end
  load_mixed_tables(bank);

  // An exponent of +1 or -10 is refused
  words = '{
      {32'd1, 3'd0, 5'sd1, 8'hFF, 6'd0, STATE_OPEN, 8'd0},
      64'd1,
      64'd1,
      '1,
      64'd0,
      64'd0,
      64'd0,
      64'd0
  };
  u_load.load_entry(bank, LOAD_INSTRUMENTS, MIXED_FIRST + MIXED_ENTRIES, 8, words);
  words[0][28:24] = -5'sd10;
  u_load.load_entry(bank, LOAD_INSTRUMENTS, MIXED_FIRST + MIXED_ENTRIES, 8, words);
  for (int index = 0; index < 4; index++) begin
    u_load.check_entry(bank, LOAD_INSTRUMENTS, index, 8);
    u_load.check_entry(bank, LOAD_ACCOUNTS, index, 16);
    u_load.check_entry(bank, LOAD_GROUPS, index, 8);
    u_load.check_entry(bank, LOAD_FIRMS, index, 8);
    u_load.check_entry(bank, LOAD_TICK_BANDS, index, 4);
  end
  for (int index = MIXED_FIRST; index < MIXED_FIRST + MIXED_ENTRIES; index++) begin
    u_load.check_entry(bank, LOAD_INSTRUMENTS, index, 8);
    u_load.check_entry(bank, LOAD_ACCOUNTS, index, 16);
  end
  for (int band = 8; band < 16; band++) u_load.check_entry(bank, LOAD_TICK_BANDS, band, 4);
endtask

// Entries 16 to 23: one unusual setting each
task automatic load_mixed_tables(input bit bank);
  /*verilator no_inline_task*/
  logic [63:0] words[$];
  logic [63:0] level[$];

  // Tick table 1: size 1, then 5 from 1,002, then 2 from 1,004
  load_tick_band(bank, 8, SIGNED_MIN, 64'd1);
  load_tick_band(bank, 9, 64'd1002, 64'd5);
  load_tick_band(bank, 10, 64'd1004, 64'd2);
  for (int band = 3; band < 8; band++) load_tick_band(bank, 8 + band, SIGNED_MAX, 64'd1);

  for (int index = MIXED_FIRST; index < MIXED_FIRST + MIXED_ENTRIES; index++) begin
    int unsigned group = MIXED_FIRST + int'(index[0]);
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
    case (index - MIXED_FIRST)
      0: words[0][9:8] = STATE_HALTED;
      1: words[0][23:16] = 8'h0F;
      3: begin
        words[2] = 64'd1;
        words[4][5:0] = 6'd1;
      end
      4: words[0][7:0] = 8'd1;
      5: begin
        words[0][63:32] = 32'd3;
        words[0][28:24] = -5'sd9;
      end
      6: begin
        words[0][63:32] = 32'd7;
        words[0][28:24] = 5'sd0;
      end
      7: begin
        words[4] = {32'd500, 16'd0, 16'd0};
        words[5] = 64'd2;
      end
      default: ;
    endcase
    u_load.load_entry(bank, LOAD_INSTRUMENTS, index, 8, words);

    words = '{
        64'(group) | (64'(MIXED_FIRST) << 16) | (64'hFF << 24),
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
    case (index - MIXED_FIRST)
      0: words[0][31:24] = 8'h0F;
      1: begin
        words[6] = 64'd60;
        words[7] = 64'd60;
      end
      2: words[8] = {16'd0, 16'd4, 32'd300};
      3: begin
        words[4] = 64'd20_000_000;
        words[5] = 64'd0;
      end
      4: begin
        words[2] = 64'd1_500_000;
        words[3] = 64'd0;
      end
      5: words[1] = 64'd12;
      6: words[0][32] = 1'b1;
      default: ;
    endcase
    u_load.load_entry(bank, LOAD_ACCOUNTS, index, 16, words);
  end

  // Group 16 has an open limit, group 17 a quantity limit, firm 16 an open limit
  level = '{64'd1_000_000, '1, 64'hFFFF_FFFF, 64'd60_000_000, 64'd0, 64'd0, 64'd0, 64'd0};
  u_load.load_entry(bank, LOAD_GROUPS, MIXED_FIRST, 8, level);
  level = '{64'd18, '1, 64'hFFFF_FFFF, '1, 64'hFFFF_FFFF, 64'd0, 64'd0, 64'd0};
  u_load.load_entry(bank, LOAD_GROUPS, MIXED_FIRST + 1, 8, level);
  level = '{64'd1_000_000, '1, 64'hFFFF_FFFF, 64'd150_000_000, 64'd0, 64'd0, 64'd0, 64'd0};
  u_load.load_entry(bank, LOAD_FIRMS, MIXED_FIRST, 8, level);
endtask

task automatic commit();
  /*verilator no_inline_task*/
  logic [31:0] status;
  u_host.write_ok(REG_COMMIT, 32'd1);
  do u_host.read_ok(REG_STATUS, status); while (status[STATUS_COMMIT_BUSY]);
  shadow_bank = !shadow_bank;
endtask

task automatic bring_up();
  /*verilator no_inline_task*/
  logic [31:0] value;
  while (cycle_now < 64'(INIT_CYCLES)) @(posedge clk);
  note("bring-up");
  u_host.read_ok(REG_ID, value);
  if (value != 32'h5750_5452) $fatal(1, "ID %08h", value);
  u_host.read_ok(REG_VERSION, value);
  if (value != 32'h0001_0000) $fatal(1, "VERSION %08h", value);
  u_host.read_ok(REG_STATUS, value);
  if (!value[STATUS_INIT_DONE]) $fatal(1, "init_done low at cycle %0d", cycle_now);
  note("init sweep done");
  u_host.write_ok(REG_RING_BASE, RING_BASE_ADDRESS[31:0]);
  u_host.write_ok(REG_RING_BASE + 12'd4, RING_BASE_ADDRESS[63:32]);
  u_host.write_ok(REG_RING_SIZE_LOG2, 32'(ring_log2_setting));
  u_host.write_ok(REG_RING_LOW_WATER, ring_low_water_setting);
  u_audit.ring_base = RING_BASE_ADDRESS;
  u_audit.ring_records = 1 << ring_log2_setting;
  load_tables(shadow_bank);
  note("tables loaded");
  commit();
  note("commit taken");
  strategy_link_up <= 8'hFF;
  venue_link_up <= 8'hFF;
  u_host.write_ok(REG_CONTROL, 32'd1);
  for (int index = 0; index < TABLE_ENTRIES; index++) u_feed.update(16'(index), REFERENCE);
  for (int index = MIXED_FIRST; index < MIXED_FIRST + MIXED_ENTRIES; index++) begin
    if (16'(index) != UNFED_INSTRUMENT) u_feed.update(16'(index), REFERENCE);
  end
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b1);
  note("gate open");
endtask

task automatic set_answering(input int venue, input bit answering);
  /*verilator no_inline_task*/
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

function automatic int unsigned venue_backlog();
  return g_venue[0].u_venue.schedule.size() + g_venue[1].u_venue.schedule.size() +
      g_venue[2].u_venue.schedule.size() + g_venue[3].u_venue.schedule.size() +
      g_venue[4].u_venue.schedule.size() + g_venue[5].u_venue.schedule.size() +
      g_venue[6].u_venue.schedule.size() + g_venue[7].u_venue.schedule.size();
endfunction

// Host keeps the ring drained so that it never fills by accident
task automatic consume_ring();
  /*verilator no_inline_task*/
  logic [31:0] producer;
  u_host.read_ok(REG_RING_PRODUCER, producer);
  u_host.write_ok(REG_RING_CONSUMER, producer);
endtask

// EXPOSURE QUERY
task automatic exposure_query(input logic [11:0] account, input logic [15:0] instrument);
  /*verilator no_inline_task*/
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
  queries_checked++;
endtask

// Every output drained and every report answered
task automatic drain();
  /*verilator no_inline_task*/
  logic [63:0] commit_sequence;
  int unsigned quiet = 0;
  int unsigned waited = 0;
  while (quiet < 200 && waited < 200_000) begin
    bit busy = venue_backlog() != 0;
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

  note(waited >= 200_000 ? "drain timed out" : "drained");

  // Exposure of every account the tests use, as the gate holds it
  for (int account = 0; account < TABLE_ENTRIES; account++) begin
    exposure_query(12'(account), 16'(account % 8));
  end
  for (int account = MIXED_FIRST; account < MIXED_FIRST + MIXED_ENTRIES; account++) begin
    exposure_query(12'(account), 16'(account));
  end
  u_host.read64(REG_COMMIT_SEQ, commit_sequence);
  scoreboard.check_commit_sequence(commit_sequence);
  wait_cycles(100);
  scoreboard.report_outcomes();
endtask

// TESTS
task automatic test_smoke();
  /*verilator no_inline_task*/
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
  /*verilator no_inline_task*/
  longint last_beat;
  int unsigned count_before;
  ingress_record_t duplicate;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  wait_cycles(100);
  count_before = g_venue[3].u_venue.u_sink.records_seen;
  g_strategy[5].u_strategy.new_order(3'd3, 16'd4, 12'd4, 1'b0, REFERENCE, 40'd7);
  @(negedge clk);
  last_beat = longint'(g_strategy[5].u_strategy.u_source.last_beat_cycle);
  while (g_venue[3].u_venue.u_sink.records_seen == count_before) @(posedge clk);
  if (g_venue[3].u_venue.u_sink.last_start != last_beat + longint'(LATENCY_CYCLES)) begin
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
  @(negedge clk);
  last_beat = longint'(g_strategy[5].u_strategy.u_source.last_beat_cycle);
  while (g_strategy[5].u_strategy.u_responses.records_seen == count_before) @(posedge clk);
  if (g_strategy[5].u_strategy.u_responses.last_start != last_beat + longint'(LATENCY_CYCLES)) begin
    $fatal(1, "response first beat in cycle %0d, last strategy beat in cycle %0d",
           g_strategy[5].u_strategy.u_responses.last_start, last_beat);
  end
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b1);
endtask

// Eight ports streaming: one transaction every cycle in the steady part
task automatic test_throughput();
  /*verilator no_inline_task*/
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
  /*verilator no_inline_task*/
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

// Venue and strategy behaviour of the random test
task automatic set_random_traffic(input bit enable);
  /*verilator no_inline_task*/
  int unsigned malformed = enable ? 3 : 0;
  int unsigned odd = enable ? 5 : 0;
  int unsigned overfill = enable ? 2 : 0;
  int unsigned bad_report = enable ? 3 : 0;
  g_venue[0].u_venue.overfill_percent = overfill;
  g_venue[0].u_venue.bad_report_percent = bad_report;
  g_venue[1].u_venue.overfill_percent = overfill;
  g_venue[1].u_venue.bad_report_percent = bad_report;
  g_venue[2].u_venue.overfill_percent = overfill;
  g_venue[2].u_venue.bad_report_percent = bad_report;
  g_venue[3].u_venue.overfill_percent = overfill;
  g_venue[3].u_venue.bad_report_percent = bad_report;
  g_venue[4].u_venue.overfill_percent = overfill;
  g_venue[4].u_venue.bad_report_percent = bad_report;
  g_venue[5].u_venue.overfill_percent = overfill;
  g_venue[5].u_venue.bad_report_percent = bad_report;
  g_venue[6].u_venue.overfill_percent = overfill;
  g_venue[6].u_venue.bad_report_percent = bad_report;
  g_venue[7].u_venue.overfill_percent = overfill;
  g_venue[7].u_venue.bad_report_percent = bad_report;
  g_strategy[0].u_strategy.malformed_percent = malformed;
  g_strategy[0].u_strategy.odd_percent = odd;
  g_strategy[0].u_strategy.mixed_percent = enable ? 30 : 0;
  g_strategy[1].u_strategy.malformed_percent = malformed;
  g_strategy[1].u_strategy.odd_percent = odd;
  g_strategy[1].u_strategy.mixed_percent = enable ? 30 : 0;
  g_strategy[2].u_strategy.malformed_percent = malformed;
  g_strategy[2].u_strategy.odd_percent = odd;
  g_strategy[2].u_strategy.mixed_percent = enable ? 30 : 0;
  g_strategy[3].u_strategy.malformed_percent = malformed;
  g_strategy[3].u_strategy.odd_percent = odd;
  g_strategy[3].u_strategy.mixed_percent = enable ? 30 : 0;
  g_strategy[4].u_strategy.malformed_percent = malformed;
  g_strategy[4].u_strategy.odd_percent = odd;
  g_strategy[4].u_strategy.mixed_percent = enable ? 30 : 0;
  g_strategy[5].u_strategy.malformed_percent = malformed;
  g_strategy[5].u_strategy.odd_percent = odd;
  g_strategy[5].u_strategy.mixed_percent = enable ? 30 : 0;
  g_strategy[6].u_strategy.malformed_percent = malformed;
  g_strategy[6].u_strategy.odd_percent = odd;
  g_strategy[6].u_strategy.mixed_percent = enable ? 30 : 0;
  g_strategy[7].u_strategy.malformed_percent = malformed;
  g_strategy[7].u_strategy.odd_percent = odd;
  g_strategy[7].u_strategy.mixed_percent = enable ? 30 : 0;
endtask

// One random outside event or host action
task automatic random_event(inout logic [31:0] kills[$]);
  /*verilator no_inline_task*/
  case ($urandom % 10)
    0: begin
      int unsigned pick = $urandom % (TABLE_ENTRIES / 2 + MIXED_ENTRIES);
      logic [15:0] instrument = (pick < TABLE_ENTRIES / 2) ? 16'(pick) :
          16'(MIXED_FIRST + pick - TABLE_ENTRIES / 2);
      if (instrument != UNFED_INSTRUMENT) begin
        u_feed.update(instrument, REFERENCE + 64'($urandom % 3) - 64'd1);
      end
    end
    1: begin
      logic [31:0] kill;
      case ($urandom % 8)
        0: kill = {15'd0, 1'b1, 2'd0, KILL_GLOBAL, 12'd0};
        1: kill = {15'd0, 1'b1, 2'd0, KILL_FIRM, 12'(MIXED_FIRST)};
        2: kill = {15'd0, 1'b1, 2'd0, KILL_GROUP, 12'(MIXED_FIRST + $urandom % 2)};
        3: kill = {15'd0, 1'b1, 2'd0, KILL_GROUP, 12'($urandom % 8)};
        default: kill = {15'd0, 1'b1, 2'd0, KILL_ACCOUNT, 12'($urandom % 8)};
      endcase
      u_host.write_ok(REG_KILL, kill);
      kills.push_back(kill);
    end
    2: begin
      if (kills.size() > 0) begin
        logic [31:0] kill = kills.pop_front();
        kill[16] = 1'b0;
        u_host.write_ok(REG_KILL, kill);
      end
    end
    3: exposure_query(12'($urandom % 8), 16'($urandom % 8));
    4: begin
      int unsigned venue = $urandom % VENUES;
      venue_link_up[venue] <= !venue_link_up[venue];
    end
    5: begin
      int unsigned session = $urandom % PORTS;
      u_host.write_ok(REG_SESSION_RATE + 12'(8 * session), ($urandom % 2 == 0) ? 32'd0 : 32'd200);
      u_host.write_ok(REG_SESSION_RATE + 12'(8 * session + 4), 32'($urandom % 4));
    end
    6: u_host.write_ok(REG_ARB_REPORT_RUN, 32'($urandom % 10));
    default: consume_ring();
  endcase
endtask

// Mixed traffic with outside events in between
task automatic test_random();
  /*verilator no_inline_task*/
  logic [31:0] kills[$];
  set_stalls(20);
  set_random_traffic(1'b1);
  u_audit.response_delay_max = 12;
  g_venue[7].u_venue.u_sink.stall_percent = 85;
  fork
    g_strategy[0].u_strategy.traffic(250);
    g_strategy[1].u_strategy.traffic(250);
    g_strategy[2].u_strategy.traffic(250);
    g_strategy[3].u_strategy.traffic(250);
    g_strategy[4].u_strategy.traffic(250);
    g_strategy[5].u_strategy.traffic(250);
    g_strategy[6].u_strategy.traffic(250);
    g_strategy[7].u_strategy.traffic(250);
    begin
      for (int round = 0; round < 40; round++) begin
        wait_cycles(20 + $urandom % 80);
        random_event(kills);
      end
    end
  join
  venue_link_up <= 8'hFF;
  set_stalls(0);
  set_random_traffic(1'b0);
  while (kills.size() > 0) begin
    logic [31:0] kill = kills.pop_front();
    kill[16] = 1'b0;
    u_host.write_ok(REG_KILL, kill);
  end
  for (int session = 0; session < PORTS; session++) begin
    u_host.write_ok(REG_SESSION_RATE + 12'(8 * session), 32'd0);
  end
  consume_ring();
endtask

// Kill raised and cleared while orders stream through the pipeline
task automatic test_kill_pipeline();
  /*verilator no_inline_task*/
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
      wait_cycles(20);
      u_host.write_ok(REG_CONTROL, 32'd0);
      wait_cycles(25);
      u_host.write_ok(REG_CONTROL, 32'd1);
    end
  join
endtask

// Ring of 128 records with low water 16 and no consumer, then reopened
task automatic test_audit_ring();
  /*verilator no_inline_task*/
  logic [31:0] value;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  fork
    g_strategy[1].u_strategy.traffic(100);
    g_strategy[2].u_strategy.traffic(100);
  join
  wait_cycles(200);
  u_host.read_ok(REG_FAIL_CLOSED, value);
  if (!value[0]) $fatal(1, "ring of 128 records never failed closed");
  u_host.read_ok(REG_RING_DROPPED, value);
  if (value == 0) $fatal(1, "no record dropped on a full ring");
  consume_ring();
  u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
  g_strategy[1].u_strategy.traffic(20);
  wait_cycles(100);
  consume_ring();
endtask

// Reset in the middle of traffic, then an order in the first cycle after the sweep
task automatic test_reset_traffic();
  /*verilator no_inline_task*/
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
  fork
    forever begin
      @(posedge clk);
      if (cycle_now >= 64'(INIT_CYCLES)) break;
      begin
        if (any_port_ready()) begin
          $error("a port is ready in cycle %0d, before the init sweep ends", cycle_now);
          scoreboard.failures++;
        end
      end
    end
    begin
      while (cycle_now < 64'(INIT_CYCLES) - 64'd2) @(posedge clk);
      g_strategy[2].u_strategy.new_order(3'd1, 16'd1, 12'd1, 1'b0, REFERENCE, 40'd1);
    end
  join
  bring_up();
  g_strategy[2].u_strategy.traffic(50);
endtask

// PTP TIME OF EVERY CYCLE
always @(posedge clk) begin
  if (rst_n && edges_high == 2'd2) scoreboard.note_time(longint'(cycle_now), ptp_time);
end
