// Audit ring, kill-edge and bus-model tests of wptr_top_tb.

localparam int unsigned RING_TEST_LOG2 = 7;
localparam int unsigned RING_TEST_RECORDS = 1 << RING_TEST_LOG2;
localparam logic [31:0] RING_REOPEN_LOW_WATER = 32'd16;
localparam logic [11:0] EDGE_ACCOUNT = 12'd3;
localparam int unsigned EDGE_LINK_PORT = 4;
localparam int EDGE_FIRST_OFFSET = -4;
localparam int EDGE_LAST_OFFSET = 6;
localparam int unsigned EDGE_DECISION_STAGE = 21;  // decision 21 cycles after sequencing
localparam int unsigned EDGE_SEEN_AFTER = 2;  // decisions from c + 2 see an event of cycle c

typedef struct {
  longint start;
  longint stop;
  int level;  // KILL level, or -1 for a link drop
  int unsigned index;
} edge_event_t;

// Ring settings have no sequence point, so they are set before bring-up
task automatic configure_ring_test(input string name);
  /*verilator no_inline_task*/
  if (name == "ring_reopen") begin
    ring_log2_setting = RING_TEST_LOG2;
    ring_low_water_setting = RING_REOPEN_LOW_WATER;
  end
  if (name == "ring_full_traffic" || name == "fail_closed_clear") begin
    ring_log2_setting = RING_TEST_LOG2;
    ring_low_water_setting = '0;
  end
endtask

function automatic void ring_fail(input string text);
  scoreboard.fail(text);
endfunction

task automatic ring_expect(input logic [11:0] address, input logic [31:0] want, input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  u_host.read_ok(address, value);
  if (value != want) ring_fail($sformatf("%s reads %0d, want %0d", what, value, want));
endtask

task automatic ring_expect_bit(input logic [11:0] address, input int bit_index, input bit want,
                               input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  u_host.read_ok(address, value);
  if (value[bit_index] != want)
    ring_fail($sformatf("%s is %0d, want %0d", what, value[bit_index], want));
endtask

function automatic int unsigned audit_outcomes(input logic [4:0] first_source,
                                               input logic [4:0] last_source,
                                               input logic [7:0] kind, input logic [7:0] outcome);
  int unsigned count = 0;
  foreach (audit_log[i]) begin
    if (audit_log[i].info.source >= first_source && audit_log[i].info.source <= last_source &&
        audit_log[i].info.kind == kind && audit_log[i].info.outcome == outcome) begin
      count++;
    end
  end
  return count;
endfunction

// Every record written once, in sequence order
function automatic void check_log_order();
  for (int i = 1; i < audit_log.size(); i++) begin
    if (audit_log[i].sequence_number <= audit_log[i-1].sequence_number) begin
      ring_fail($sformatf(
                "audit record of seq %0d written after seq %0d",
                audit_log[i].sequence_number,
                audit_log[i-1].sequence_number
                ));
    end
  end
endfunction

// RING CLOSED AND REOPENED
// A ring of 128 records with low water 16 and no consumer. It fails closed
// at 16 free slots and drops records once full. A clear without space fails
// closed again on the next claim, a consumer write and a clear reopen it,
// and a reset starts it afresh.
task automatic test_ring_reopen();
  /*verilator no_inline_task*/
  logic [31:0] producer;
  logic [31:0] dropped;
  longint written;

  audit_log_enable = 1'b1;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  g_strategy[1].u_strategy.traffic_new(RING_TEST_RECORDS + 22);
  wait_cycles(300);

  // Closed: 128 records written, the rest dropped
  ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b1, "FAIL_CLOSED on a full ring");
  ring_expect_bit(REG_STATUS, STATUS_FAIL_CLOSED, 1'b1, "STATUS.fail_closed on a full ring");
  ring_expect_bit(REG_IRQ_STATUS, 0, 1'b1, "IRQ_STATUS fail-closed on a full ring");
  ring_expect(REG_RING_PRODUCER, 32'(RING_TEST_RECORDS), "RING_PRODUCER of a full ring");
  ring_expect(REG_RING_CONSUMER, '0, "RING_CONSUMER before any consumer write");
  ring_expect(REG_RING_DROPPED, 32'd22, "RING_DROPPED of a full ring");
  if (audit_records != longint'(RING_TEST_RECORDS)) begin
    ring_fail($sformatf(
              "%0d audit records written to a ring of %0d", audit_records, RING_TEST_RECORDS));
  end
  if (audit_outcomes(5'd1, 5'd1, TYPE_NEW, REASON_FAIL_CLOSED) == 0) begin
    ring_fail("no new order rejected as audit fail-closed below low water");
  end

  // Cleared without space: the next claim fails closed again
  u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
  wait_cycles(20);
  ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b0, "FAIL_CLOSED after its clear");
  g_strategy[1].u_strategy.traffic_new(1);
  wait_cycles(100);
  ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b1, "FAIL_CLOSED after a claim on a full ring");
  ring_expect(REG_RING_DROPPED, 32'd23, "RING_DROPPED after a claim on a full ring");
  ring_expect(REG_RING_PRODUCER, 32'(RING_TEST_RECORDS), "RING_PRODUCER after a dropped record");

  // Reopened: consumer catches up and the clear lets orders through again
  u_host.read_ok(REG_RING_PRODUCER, producer);
  u_host.write_ok(REG_RING_CONSUMER, producer);
  u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
  fork
    g_strategy[1].u_strategy.traffic(40);
    g_strategy[6].u_strategy.traffic(40);
  join
  wait_cycles(300);
  ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b0, "FAIL_CLOSED after the ring reopened");
  written = audit_records;
  ring_expect(REG_RING_PRODUCER, 32'(written), "RING_PRODUCER after the ring reopened");
  ring_expect(REG_RING_CONSUMER, producer, "RING_CONSUMER after the host wrote it");
  ring_expect(REG_RING_DROPPED, 32'd23, "RING_DROPPED after the ring reopened");
  if (written != longint'(RING_TEST_RECORDS) + 80) begin
    ring_fail($sformatf("%0d records written, want %0d", written, RING_TEST_RECORDS + 80));
  end
  if (scoreboard.model.ring_dropped != 23) begin
    ring_fail($sformatf("model dropped %0d records, the gate 23", scoreboard.model.ring_dropped));
  end
  check_log_order();
  consume_ring();

  // A reset clears every ring counter and restarts at slot 0
  reset_gate();
  bring_up();
  ring_expect(REG_RING_PRODUCER, '0, "RING_PRODUCER after reset");
  ring_expect(REG_RING_CONSUMER, '0, "RING_CONSUMER after reset");
  ring_expect(REG_RING_DROPPED, '0, "RING_DROPPED after reset");
  ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b0, "FAIL_CLOSED after reset");
  audit_log_enable = 1'b1;
  g_strategy[3].u_strategy.traffic(30);
  counter_settle();
  ring_expect(REG_RING_PRODUCER, 32'(audit_records), "RING_PRODUCER after reset and traffic");
  if (audit_log.size() == 0 || audit_log[0].sequence_number != 0) begin
    ring_fail("first record after reset is not seq 0");
  end
  consume_ring();
endtask

// RING FULL UNDER LINE-RATE TRAFFIC
// Eight ports at line rate into a ring of 128 records that the host empties
// every few hundred cycles, clearing fail-closed 60 cycles after it makes
// space. Venues hold their reports, so every dropped record is a strategy
// record that its output names.
bit ring_traffic_done;

task automatic ring_consumer(output int unsigned closed_seen, output int unsigned clears);
  /*verilator no_inline_task*/
  closed_seen = 0;
  clears = 0;
  while (!ring_traffic_done) begin
    logic [31:0] value;
    logic [31:0] producer;
    wait_cycles(150 + $urandom % 100);
    u_host.read_ok(REG_FAIL_CLOSED, value);
    if (value[0]) closed_seen++;
    u_host.read_ok(REG_RING_PRODUCER, producer);
    u_host.write_ok(REG_RING_CONSUMER, producer);
    wait_cycles(60);
    u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
    clears++;
  end
endtask

task automatic set_idle_max(input int unsigned cycles);
  /*verilator no_inline_task*/
  g_strategy[0].u_strategy.idle_max = cycles;
  g_strategy[1].u_strategy.idle_max = cycles;
  g_strategy[2].u_strategy.idle_max = cycles;
  g_strategy[3].u_strategy.idle_max = cycles;
  g_strategy[4].u_strategy.idle_max = cycles;
  g_strategy[5].u_strategy.idle_max = cycles;
  g_strategy[6].u_strategy.idle_max = cycles;
  g_strategy[7].u_strategy.idle_max = cycles;
endtask

task automatic test_ring_full_traffic();
  /*verilator no_inline_task*/
  int unsigned closed_seen;
  int unsigned clears;
  int unsigned cancels_closed = 0;
  bit closed = 1'b0;
  logic [31:0] value;

  audit_log_enable = 1'b1;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  set_idle_max(0);
  ring_traffic_done = 1'b0;
  fork
    begin
      fork
        g_strategy[0].u_strategy.traffic(150);
        g_strategy[1].u_strategy.traffic(150);
        g_strategy[2].u_strategy.traffic(150);
        g_strategy[3].u_strategy.traffic(150);
        g_strategy[4].u_strategy.traffic(150);
        g_strategy[5].u_strategy.traffic(150);
        g_strategy[6].u_strategy.traffic(150);
        g_strategy[7].u_strategy.traffic(150);
      join
      ring_traffic_done = 1'b1;
    end
    ring_consumer(closed_seen, clears);
  join
  set_idle_max(4);
  wait_cycles(300);
  consume_ring();
  u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b1);
  g_strategy[0].u_strategy.traffic(20);
  counter_settle();
  consume_ring();

  // Written plus dropped is every transaction, and each record is written once
  check_log_order();
  u_host.read_ok(REG_RING_DROPPED, value);
  if (value == 0) ring_fail("line-rate traffic never filled the ring");
  if (longint'(value) != longint'(scoreboard.model.ring_dropped)) begin
    ring_fail($sformatf(
              "RING_DROPPED %0d, the model drops %0d", value, scoreboard.model.ring_dropped));
  end
  if (audit_records + longint'(value) != longint'(scoreboard.model.next_sequence)) begin
    ring_fail($sformatf(
              "%0d records written and %0d dropped, %0d transactions sequenced",
              audit_records,
              value,
              scoreboard.model.next_sequence
              ));
  end
  u_host.read_ok(REG_RING_PRODUCER, value);
  if (longint'(value) != audit_records) begin
    ring_fail($sformatf("RING_PRODUCER %0d, %0d records written", value, audit_records));
  end
  if (closed_seen == 0) ring_fail("the host never saw the gate fail closed");

  // Dropped records are placed by the rule that every written one follows
  if (scoreboard.placement_checked == 0) ring_fail("no strategy record placement checked");
  if (scoreboard.placement_late != 0) begin
    ring_fail($sformatf(
              "%0d of %0d strategy records sequenced after their earliest cycle",
              scoreboard.placement_late,
              scoreboard.placement_checked
              ));
  end

  // Cancels go on while new orders are refused
  foreach (audit_log[i]) begin
    if (audit_log[i].info.source >= SOURCE_REPORT_BASE) continue;
    if (audit_log[i].info.kind == TYPE_NEW && audit_log[i].info.outcome == REASON_FAIL_CLOSED) begin
      closed = 1'b1;
    end else if (audit_log[i].info.kind == TYPE_NEW && audit_log[i].info.outcome == REASON_ACCEPTED) begin
      closed = 1'b0;
    end else if (closed && audit_log[i].info.kind == TYPE_CANCEL &&
                 audit_log[i].info.outcome == REASON_ACCEPTED) begin
      cancels_closed++;
    end
  end
  if (cancels_closed == 0) ring_fail("no cancel accepted while the gate was fail-closed");
  note($sformatf("ring full: %0d clears, %0d cancels accepted while closed", clears, cancels_closed
       ));
endtask

// FAIL_CLOSED READ AFTER ITS CLEAR
// The ring is filled until it drops records, then FAIL_CLOSED is cleared
// and read back after a growing delay. In the quiet pass nothing is
// sequenced near the clear, and one new order on the full ring closes the
// gate again before the next clear. In the traffic pass eight ports stream
// new orders and the host frees the ring before each clear. A read whose AR
// handshake comes after the B of the clear must return 0, unless a claim
// from the clear's point on found the ring full again.
localparam int unsigned CLEAR_DELAYS = 28;
localparam int unsigned CLEAR_SETTLE_CYCLES = 100;
localparam int unsigned CLEAR_REACH_ORDERS = 16;  // new orders after a clear checked for space
localparam int unsigned CLEAR_SEQUENCE_POINT = 2;  // transactions from c + 2 see a clear in c
localparam int unsigned CLEAR_RESPONSE_LIMIT = 32;  // test bound on the B of a clear
localparam int unsigned WRITE_RESPONSE_DELAY = 1;  // B of every other register

typedef struct {
  longint write_cycle;
  longint response_cycle;
  logic [31:0] consumer;  // RING_CONSUMER last written before the clear
} clear_record_t;

typedef struct {
  int clear_index;
  logic [11:0] address;
  longint accept_cycle;
  bit value;
} clear_read_t;

longint clear_write_cycle;
longint clear_cycles_seen[$];
bit clear_streams_done;
bit clear_bus_watch = 1'b0;
clear_record_t clear_records[$];
clear_read_t clear_reads[$];
logic [31:0] clear_consumer_written = '0;
longint clear_data_cycles[longint];  // R handshake by AR handshake
longint clear_base_records;  // records written before the audit log was enabled
bit clear_write_pending = 1'b0;
longint clear_pending_cycle;
logic [11:0] clear_pending_address;
bit clear_pending_is_clear;
int unsigned clear_response_delays[int];
int unsigned clear_other_responses = 0;

// Write responses
// The host runs one access at a time, so a B answers the latest AW and W
// handshake. The B is taken before the handshake of the same cycle.
always @(posedge clk) begin
  if (rst_n && clear_bus_watch && s_axil_rvalid && s_axil_rready) begin
    clear_data_cycles[u_host.read_accept_cycle] = longint'(cycle_now);
  end

  if (rst_n && clear_bus_watch && s_axil_bvalid && s_axil_bready) begin
    if (!clear_write_pending) begin
      ring_fail($sformatf("B in cycle %0d with no register write waiting", cycle_now));
    end else if (clear_pending_is_clear) begin
      automatic int delay = int'(longint'(cycle_now) - clear_pending_cycle);
      clear_response_delays[delay]++;
      clear_records[clear_records.size()-1].response_cycle = longint'(cycle_now);
    end else begin
      clear_other_responses++;
      if (longint'(cycle_now) - clear_pending_cycle != longint'(WRITE_RESPONSE_DELAY)) begin
        ring_fail($sformatf(
                  "B of the write to %03h in cycle %0d came in cycle %0d",
                  clear_pending_address,
                  clear_pending_cycle,
                  cycle_now
                  ));
      end
    end
    clear_write_pending = 1'b0;
  end

  if (rst_n && s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
    if (s_axil_awaddr == REG_RING_CONSUMER) clear_consumer_written = s_axil_wdata;
    if (s_axil_awaddr == REG_FAIL_CLOSED && s_axil_wdata[0]) begin
      clear_record_t item;
      item.write_cycle = longint'(cycle_now);
      item.response_cycle = -1;
      item.consumer = clear_consumer_written;
      clear_write_cycle = longint'(cycle_now);
      clear_cycles_seen.push_back(longint'(cycle_now));
      clear_records.push_back(item);
    end
    clear_write_pending = clear_bus_watch;
    clear_pending_cycle = longint'(cycle_now);
    clear_pending_address = s_axil_awaddr;
    clear_pending_is_clear = s_axil_awaddr == REG_FAIL_CLOSED && s_axil_wdata[0];
  end

  if (rst_n && clear_write_pending && clear_pending_is_clear &&
      longint'(cycle_now) - clear_pending_cycle == longint'(CLEAR_RESPONSE_LIMIT)) begin
    ring_fail($sformatf(
              "no B for the FAIL_CLOSED clear of cycle %0d after %0d cycles",
              clear_pending_cycle,
              CLEAR_RESPONSE_LIMIT
              ));
  end
end

// Clear, wait, read, and return the read's AR handshake cycle after the clear
task automatic clear_and_read(input logic [11:0] address, input int unsigned delay,
                              output int offset, output logic [31:0] value,
                              output clear_read_t read);
  /*verilator no_inline_task*/
  u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
  wait_cycles(delay);
  u_host.read_ok(address, value);
  offset = int'(u_host.read_accept_cycle - clear_write_cycle);
  read.clear_index = clear_records.size() - 1;
  read.address = address;
  read.accept_cycle = u_host.read_accept_cycle;
  read.value = address == REG_STATUS ? value[STATUS_FAIL_CLOSED] : value[0];
  clear_reads.push_back(read);
endtask

function automatic string read_profile(input bit values[int]);
  string text = "";
  foreach (values[offset]) text = {text, $sformatf(" %0d:%0d", offset, values[offset])};
  return text;
endfunction

function automatic string read_name(input clear_read_t read);
  return read.address == REG_STATUS ? "STATUS.fail_closed" : "FAIL_CLOSED";
endfunction

// Returns whether the read falls under the rule, that is, after the B
function automatic bit after_response(input clear_read_t read);
  clear_record_t clear = clear_records[read.clear_index];
  string what = read_name(read);
  if (clear.response_cycle < 0) begin
    ring_fail($sformatf(
              "%s read in cycle %0d before any B for the clear of cycle %0d",
              what,
              read.accept_cycle,
              clear.write_cycle
              ));
    return 1'b0;
  end
  return read.accept_cycle > clear.response_cycle;
endfunction

// Quiet: nothing can set the flag again
function automatic void check_quiet_read(input clear_read_t read, inout int unsigned checked);
  clear_record_t clear = clear_records[read.clear_index];
  string what = read_name(read);
  if (!after_response(read)) return;
  checked++;
  if (read.value) begin
    ring_fail($sformatf(
              "%s reads 1 with its AR handshake in cycle %0d, after the B in cycle %0d of the clear in cycle %0d",
              what,
              read.accept_cycle,
              clear.response_cycle,
              clear.write_cycle
              ));
  end
endfunction

// Earliest cycle in which a claim after the clear's point can find the ring
// full, from the records written. Every claim before that cycle is kept, so
// the records from the point on, in sequence order, show where the free
// space runs out. The low water mark of this test is 0, so only a full ring
// closes the gate.
function automatic longint clear_refill_cycle(input clear_record_t clear);
  longint point = clear.write_cycle + longint'(CLEAR_SEQUENCE_POINT);
  longint kept = clear_base_records;
  longint free;
  longint later[$];
  foreach (audit_log[i]) begin
    if (audit_log[i].cycle < point) kept++;
    else later.push_back(audit_log[i].cycle);
  end
  free = longint'(RING_TEST_RECORDS) - (kept - longint'(clear.consumer));
  if (free <= 0) return point;
  if (longint'(later.size()) < free) return -1;
  return later[free-1] + 1;
endfunction

// Traffic: a 1 needs a full ring again by the read's R handshake
function automatic void check_traffic_read(input clear_read_t read, inout int unsigned checked,
                                           inout int unsigned refilled);
  clear_record_t clear = clear_records[read.clear_index];
  string what = read_name(read);
  longint data_cycle = -1;
  longint refill;
  if (!after_response(read)) return;
  checked++;
  if (!read.value) return;
  if (clear_data_cycles.exists(read.accept_cycle)) begin
    data_cycle = clear_data_cycles[read.accept_cycle];
  end else begin
    ring_fail($sformatf("no R seen for the read accepted in cycle %0d", read.accept_cycle));
  end
  refill = clear_refill_cycle(clear);
  if (refill >= 0 && refill <= data_cycle) begin
    refilled++;
    return;
  end
  ring_fail($sformatf(
            "%s reads 1 with its AR handshake in cycle %0d, after the B in cycle %0d of the clear in cycle %0d, and no claim can find the ring full before cycle %0d",
            what,
            read.accept_cycle,
            clear.response_cycle,
            clear.write_cycle,
            refill
            ));
endfunction

function automatic int first_zero_offset(input bit values[int]);
  foreach (values[offset]) if (!values[offset]) return offset;
  return -1;
endfunction

// Offsets that read 1 must all come before those that read 0
function automatic int first_clear_offset(input bit values[int], input string what);
  int first = first_zero_offset(values);
  foreach (values[offset]) begin
    if (values[offset] && first >= 0 && offset > first) begin
      ring_fail($sformatf(
                "%s reads 1 at %0d cycles after the clear, 0 already at %0d", what, offset, first));
    end
  end
  if (first < 0) note($sformatf("%s reads 1 at every offset scanned", what));
  return first;
endfunction

function automatic string response_profile();
  string text = "";
  foreach (clear_response_delays[delay]) begin
    text = {text, $sformatf(" %0d cycles x%0d", delay, clear_response_delays[delay])};
  end
  return text;
endfunction

task automatic fail_closed_streams();
  /*verilator no_inline_task*/
  fork
    while (!clear_streams_done) g_strategy[0].u_strategy.traffic_new(4);
    while (!clear_streams_done) g_strategy[1].u_strategy.traffic_new(4);
    while (!clear_streams_done) g_strategy[2].u_strategy.traffic_new(4);
    while (!clear_streams_done) g_strategy[3].u_strategy.traffic_new(4);
    while (!clear_streams_done) g_strategy[4].u_strategy.traffic_new(4);
    while (!clear_streams_done) g_strategy[5].u_strategy.traffic_new(4);
    while (!clear_streams_done) g_strategy[6].u_strategy.traffic_new(4);
    while (!clear_streams_done) g_strategy[7].u_strategy.traffic_new(4);
  join
endtask

task automatic test_fail_closed_clear();
  /*verilator no_inline_task*/
  bit quiet_values[int];
  bit status_values[int];
  bit traffic_values[int];
  logic [31:0] value;
  logic [31:0] dropped_before;
  logic [31:0] dropped_after;
  clear_read_t read;
  int offset;
  int quiet_first;
  int status_first;
  int traffic_first;
  int unsigned traffic_clears = 0;
  int unsigned checked_orders = 0;
  int unsigned closed_before = 0;
  int unsigned quiet_checked = 0;
  int unsigned traffic_checked = 0;
  int unsigned traffic_refilled = 0;
  longint traffic_clear_cycles[$];

  clear_base_records = audit_records;
  audit_log_enable = 1'b1;
  clear_bus_watch = 1'b1;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  g_strategy[1].u_strategy.traffic_new(RING_TEST_RECORDS + 8);
  wait_cycles(CLEAR_SETTLE_CYCLES + 200);
  ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b1, "FAIL_CLOSED on a full ring");
  u_host.read_ok(REG_RING_DROPPED, dropped_before);

  // Quiet pass, FAIL_CLOSED and then STATUS.fail_closed
  for (int pass = 0; pass < 2; pass++) begin
    for (int unsigned delay = 0; delay <= CLEAR_DELAYS; delay++) begin
      if (pass == 0) begin
        clear_and_read(REG_FAIL_CLOSED, delay, offset, value, read);
        quiet_values[offset] = read.value;
      end else begin
        clear_and_read(REG_STATUS, delay, offset, value, read);
        status_values[offset] = read.value;
      end
      check_quiet_read(read, quiet_checked);
      wait_cycles(CLEAR_SETTLE_CYCLES);
      ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b0, "FAIL_CLOSED long after its clear");

      // The next claim on the full ring drops its record and closes the gate
      g_strategy[2].u_strategy.traffic_new(1);
      wait_cycles(CLEAR_SETTLE_CYCLES);
      ring_expect_bit(REG_FAIL_CLOSED, 0, 1'b1, "FAIL_CLOSED after a claim on a full ring");
    end
  end
  u_host.read_ok(REG_RING_DROPPED, dropped_after);
  if (dropped_after - dropped_before != 32'(2 * (CLEAR_DELAYS + 1))) begin
    ring_fail($sformatf(
              "RING_DROPPED rose by %0d over %0d claims on a full ring",
              dropped_after - dropped_before,
              2 * (CLEAR_DELAYS + 1)
              ));
  end
  quiet_first = first_clear_offset(quiet_values, "FAIL_CLOSED without traffic");
  status_first = first_clear_offset(status_values, "STATUS.fail_closed without traffic");

  // Traffic pass: the host frees the ring, clears, and reads back
  clear_streams_done = 1'b0;
  clear_cycles_seen.delete();
  clear_reads.delete();
  fork
    fail_closed_streams();
    begin
      for (int unsigned delay = 0; delay <= CLEAR_DELAYS; delay++) begin
        do begin
          wait_cycles(CLEAR_SETTLE_CYCLES);
          u_host.read_ok(REG_FAIL_CLOSED, value);
        end while (!value[0]);
        wait_cycles(CLEAR_SETTLE_CYCLES);
        consume_ring();
        clear_and_read(REG_FAIL_CLOSED, delay, offset, value, read);
        traffic_values[offset] = read.value;
        traffic_clears++;
      end
      clear_streams_done = 1'b1;
    end
  join
  traffic_clear_cycles = clear_cycles_seen;
  traffic_first = first_zero_offset(traffic_values);

  // Records written after the last drops let the scoreboard place them
  wait_cycles(CLEAR_SETTLE_CYCLES);
  consume_ring();
  u_host.write_ok(REG_FAIL_CLOSED, 32'd1);
  g_strategy[0].u_strategy.traffic_new(4);
  counter_settle();
  consume_ring();
  if (clear_base_records + longint'(audit_log.size()) != audit_records) begin
    ring_fail($sformatf(
              "%0d audit records logged and %0d before the log, %0d written",
              audit_log.size(),
              clear_base_records,
              audit_records
              ));
  end
  foreach (clear_reads[i]) check_traffic_read(clear_reads[i], traffic_checked, traffic_refilled);

  // New orders sequenced from the clear's point on are logged and not
  // refused as fail-closed, those just before it still are
  foreach (traffic_clear_cycles[c]) begin
    int unsigned after = 0;
    foreach (audit_log[i]) begin
      logged_audit_t record = audit_log[i];
      if (record.info.source >= SOURCE_REPORT_BASE || record.info.kind != TYPE_NEW) continue;
      if (record.cycle < traffic_clear_cycles[c] + longint'(CLEAR_SEQUENCE_POINT)) begin
        if (record.cycle >= traffic_clear_cycles[c] - 8 &&
            record.info.outcome == REASON_FAIL_CLOSED) begin
          closed_before++;
        end
        continue;
      end
      if (after == CLEAR_REACH_ORDERS) break;
      after++;
      checked_orders++;
      if (record.info.outcome == REASON_FAIL_CLOSED) begin
        ring_fail($sformatf(
                  "seq %0d sequenced in cycle %0d refused as fail-closed after the clear in cycle %0d",
                  record.sequence_number,
                  record.cycle,
                  traffic_clear_cycles[c]
                  ));
      end
    end
    if (after < CLEAR_REACH_ORDERS) begin
      ring_fail($sformatf(
                "%0d new orders logged after the clear in cycle %0d", after, traffic_clear_cycles[c]
                ));
    end
  end
  if (closed_before == 0) ring_fail("no new order refused as fail-closed just before a clear");
  check_log_order();

  // Every read must have been judged
  if (quiet_checked != 2 * (CLEAR_DELAYS + 1)) begin
    ring_fail($sformatf(
              "%0d of %0d quiet reads came after the B of their clear",
              quiet_checked,
              2 * (CLEAR_DELAYS + 1)
              ));
  end
  if (traffic_checked != traffic_clears) begin
    ring_fail($sformatf(
              "%0d of %0d reads under traffic came after the B of their clear",
              traffic_checked,
              traffic_clears
              ));
  end
  if (clear_response_delays.size() == 0) ring_fail("no B seen for any FAIL_CLOSED clear");
  if (clear_other_responses == 0) ring_fail("no B seen for any other register write");
  clear_bus_watch = 1'b0;

  note($sformatf(
       "FAIL_CLOSED without traffic, cycles after the clear:%s", read_profile(quiet_values)));
  note($sformatf("STATUS.fail_closed without traffic:%s", read_profile(status_values)));
  note($sformatf("FAIL_CLOSED with traffic:%s", read_profile(traffic_values)));
  note($sformatf(
       "FAIL_CLOSED first reads 0 at %0d cycles without traffic, %0d with, STATUS at %0d",
       quiet_first,
       traffic_first,
       status_first
       ));
  note($sformatf(
       "B of a FAIL_CLOSED clear after its handshake:%s, B of %0d other writes checked at %0d cycle",
       response_profile(),
       clear_other_responses,
       WRITE_RESPONSE_DELAY
       ));
  note($sformatf(
       "%0d quiet reads and %0d reads under traffic after the B, %0d of them 1 on a ring full again",
       quiet_checked,
       traffic_checked,
       traffic_refilled
       ));
  note($sformatf(
       "%0d clears under traffic, %0d new orders after them checked, %0d refused just before",
       traffic_clears,
       checked_orders,
       closed_before
       ));
endtask

// KILL AND LINK-DROP EDGE
// Eight ports stream new orders of account 3 back to back, one port a cycle
// apart from the next, so that an order is decided in every cycle around a
// KILL write or a drop of every link. Drops of one session are also placed
// against its own orders. An order decided in cycle c + 2 or later sees an
// event of cycle c, one decided earlier does not.
edge_event_t edge_events[$];
logic [7:0] edge_link_seen = '0;

always @(posedge clk) begin
  if (rst_n && s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
      s_axil_awaddr == REG_KILL) begin
    if (s_axil_wdata[16]) begin
      edge_event_t item;
      item.start = longint'(cycle_now);
      item.stop  = -1;
      item.level = int'(s_axil_wdata[13:12]);
      item.index = int'(s_axil_wdata[11:0]);
      edge_events.push_back(item);
    end else begin
      foreach (edge_events[i]) begin
        if (edge_events[i].stop < 0 && edge_events[i].level == int'(s_axil_wdata[13:12]) &&
            edge_events[i].index == int'(s_axil_wdata[11:0])) begin
          edge_events[i].stop = longint'(cycle_now);
        end
      end
    end
  end
  if (rst_n && edges_high == 2'd2 && strategy_link_up != edge_link_seen) begin
    for (int p = 0; p < PORTS; p++) begin
      if (edge_link_seen[p] && !strategy_link_up[p]) begin
        edge_event_t item;
        item.start = longint'(cycle_now);
        item.stop  = -1;
        item.level = -1;
        item.index = p;
        edge_events.push_back(item);
      end
      if (!edge_link_seen[p] && strategy_link_up[p]) begin
        foreach (edge_events[i]) begin
          if (edge_events[i].stop < 0 && edge_events[i].level < 0 && edge_events[i].index == p) begin
            edge_events[i].stop = longint'(cycle_now);
          end
        end
      end
    end
  end
  edge_link_seen <= strategy_link_up;
end

task automatic edge_stream(input int port, input int unsigned records);
  /*verilator no_inline_task*/
  for (int unsigned number = 0; number < records; number++) begin
    case (port)
      0:
      g_strategy[0].u_strategy.new_order(3'd0, 16'd0, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
      1:
      g_strategy[1].u_strategy.new_order(3'd1, 16'd1, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
      2:
      g_strategy[2].u_strategy.new_order(3'd2, 16'd2, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
      3:
      g_strategy[3].u_strategy.new_order(3'd3, 16'd3, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
      4:
      g_strategy[4].u_strategy.new_order(3'd4, 16'd4, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
      5:
      g_strategy[5].u_strategy.new_order(3'd5, 16'd5, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
      6:
      g_strategy[6].u_strategy.new_order(3'd6, 16'd6, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
      default:
      g_strategy[7].u_strategy.new_order(3'd7, 16'd7, EDGE_ACCOUNT, 1'(number % 2), REFERENCE,
                                         40'd1);
    endcase
  end
endtask

// Drop in the cycle that puts the decision of the session's next order at
// the offset, taking its sequencing two cycles after its last beat
task automatic edge_link_drop(input int offset);
  /*verilator no_inline_task*/
  logic [63:0] last_beat = g_strategy[EDGE_LINK_PORT].u_strategy.u_source.last_beat_cycle;
  longint drop_cycle;
  while (g_strategy[EDGE_LINK_PORT].u_strategy.u_source.last_beat_cycle == last_beat) begin
    @(posedge clk);
  end
  drop_cycle = longint'(g_strategy[EDGE_LINK_PORT].u_strategy.u_source.last_beat_cycle) + 8 + 2 +
      longint'(EDGE_DECISION_STAGE) - longint'(offset);
  @(negedge clk);
  while (longint'(cycle_now) < drop_cycle) @(negedge clk);
  strategy_link_up[EDGE_LINK_PORT] = 1'b0;
  wait_cycles(40);
  @(negedge clk);
  strategy_link_up[EDGE_LINK_PORT] = 1'b1;
  wait_cycles(40);
endtask

task automatic edge_kill(input logic [1:0] level, input logic [11:0] index);
  /*verilator no_inline_task*/
  u_host.write_ok(REG_KILL, {15'd0, 1'b1, 2'd0, level, index});
  wait_cycles(60);
  u_host.write_ok(REG_KILL, {15'd0, 1'b0, 2'd0, level, index});
  wait_cycles(60);
endtask

function automatic bit edge_in_scope(input edge_event_t item, input int port);
  if (item.level < 0) return port == int'(item.index);
  case (item.level)
    int'(KILL_GLOBAL): return 1'b1;
    int'(KILL_ACCOUNT): return item.index == int'(EDGE_ACCOUNT);
    int'(KILL_GROUP): return item.index == int'(EDGE_ACCOUNT) % GROUPS;
    default: return item.index == int'(EDGE_ACCOUNT) % FIRMS;
  endcase
endfunction

task automatic test_kill_edge();
  /*verilator no_inline_task*/
  int unsigned kill_hits[EDGE_LAST_OFFSET-EDGE_FIRST_OFFSET+1] = '{default: 0};
  int unsigned link_hits[EDGE_LAST_OFFSET-EDGE_FIRST_OFFSET+1] = '{default: 0};
  int unsigned checked = 0;

  audit_log_enable = 1'b1;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  fork
    begin
      fork
        edge_stream(0, 300);
        begin
          wait_cycles(1);
          edge_stream(1, 300);
        end
        begin
          wait_cycles(2);
          edge_stream(2, 300);
        end
        begin
          wait_cycles(3);
          edge_stream(3, 300);
        end
        begin
          wait_cycles(4);
          edge_stream(4, 300);
        end
        begin
          wait_cycles(5);
          edge_stream(5, 300);
        end
        begin
          wait_cycles(6);
          edge_stream(6, 300);
        end
        begin
          wait_cycles(7);
          edge_stream(7, 300);
        end
      join
    end
    begin
      wait_cycles(120);
      edge_kill(KILL_ACCOUNT, EDGE_ACCOUNT);
      edge_kill(KILL_GLOBAL, '0);
      edge_kill(KILL_GROUP, 12'(int'(EDGE_ACCOUNT) % GROUPS));
      edge_kill(KILL_FIRM, 12'(int'(EDGE_ACCOUNT) % FIRMS));
      @(negedge clk);
      strategy_link_up = '0;
      wait_cycles(60);
      @(negedge clk);
      strategy_link_up = '1;
      wait_cycles(60);
      for (int offset = EDGE_FIRST_OFFSET; offset <= EDGE_LAST_OFFSET; offset++) begin
        edge_link_drop(offset);
      end
    end
  join
  wait_cycles(300);

  // Each new order against every event whose reach it is decided in
  foreach (audit_log[i]) begin
    logged_audit_t record = audit_log[i];
    int port = int'(record.info.source);
    longint decided = record.cycle + longint'(EDGE_DECISION_STAGE);
    if (record.info.source >= SOURCE_REPORT_BASE || record.info.kind != TYPE_NEW) continue;
    foreach (edge_events[e]) begin
      edge_event_t item = edge_events[e];
      longint offset = decided - item.start;
      int hit;
      bit sees;
      if (!edge_in_scope(item, port)) continue;
      if (offset < longint'(EDGE_FIRST_OFFSET) || offset > longint'(EDGE_LAST_OFFSET)) continue;
      hit  = int'(offset) - EDGE_FIRST_OFFSET;
      sees = offset >= longint'(EDGE_SEEN_AFTER);
      if (item.level < 0) link_hits[hit]++;
      else kill_hits[hit]++;
      checked++;
      if (sees != (record.info.outcome == REASON_KILL)) begin
        ring_fail($sformatf(
                  "kill edge: seq %0d decided %0d cycles after the %s in cycle %0d, reason %0d",
                  record.sequence_number,
                  offset,
                  item.level < 0 ? "link drop" : "KILL write",
                  item.start,
                  record.info.outcome
                  ));
      end
    end
  end
  for (int offset = 0; offset <= EDGE_LAST_OFFSET; offset++) begin
    if (kill_hits[offset-EDGE_FIRST_OFFSET] == 0) begin
      ring_fail($sformatf("kill edge: no order decided %0d cycles after a KILL write", offset));
    end
    if (link_hits[offset-EDGE_FIRST_OFFSET] == 0) begin
      ring_fail($sformatf("kill edge: no order decided %0d cycles after a link drop", offset));
    end
  end
  note($sformatf("kill edge: %0d decisions checked, %0d events", checked, edge_events.size()));
endtask

// STREAM SOURCE FROM A FALLING EDGE
// Records sent back to back, each call made at a falling edge, while the
// response port stalls so that TREADY of the strategy port comes and goes.
task automatic test_source_negedge();
  /*verilator no_inline_task*/
  logic [63:0] first_client;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  g_strategy[2].u_strategy.u_responses.stall_percent = 85;
  g_strategy[2].u_strategy.new_order(3'd2, 16'd2, 12'd2, 1'b0, REFERENCE, 40'd1);
  first_client = g_strategy[2].u_strategy.sent[0].client_id;
  for (int number = 0; number < 120; number++) begin
    ingress_record_t record;
    @(negedge clk);
    if (number % 2 == 0) begin
      g_strategy[2].u_strategy.new_order(3'd2, 16'd2, 12'd2, 1'(number % 4 == 0), REFERENCE, 40'd1);
    end else begin
      record = strategy_record(TYPE_NEW, 1'b0, 3'd2, 16'd2, 12'd2, first_client, REFERENCE, 40'd1,
                               64'(number));
      g_strategy[2].u_strategy.u_source.send_record(record.beats);
    end
  end
  wait_cycles(2000);
  g_strategy[2].u_strategy.u_responses.stall_percent = 0;
  wait_cycles(500);
  if (scoreboard.outcome_count.exists({TYPE_NEW, REASON_MALFORMED})) begin
    ring_fail($sformatf(
              "%0d records sent whole were taken as malformed",
              scoreboard.outcome_count[{
                TYPE_NEW, REASON_MALFORMED
              }]
              ));
  end
  if (!scoreboard.outcome_count.exists({TYPE_NEW, REASON_DUPLICATE})) begin
    ring_fail("no duplicate rejected, the response port never held the strategy port");
  end
endtask

// QUERY START WHILE BUSY
// The second start is ignored by the gate. If the host took it as a query,
// its key would be paired with the next query, which has a position entry
// where the ignored key has none.
task automatic test_query_busy_start();
  /*verilator no_inline_task*/
  logic [31:0] status_before;
  logic [31:0] status_after;
  query_result_t seen;
  logic [63:0] sequence_number;
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  g_strategy[2].u_strategy.new_order(3'd2, 16'd2, 12'd2, 1'b0, REFERENCE, 40'd5);
  wait_cycles(200);
  audit_log_enable = 1'b1;
  u_host.write_ok(REG_QUERY_KEY, {16'd2, 4'd0, 12'd2});
  u_host.write_ok(REG_QUERY_START, 32'd1);
  u_host.write_ok(REG_QUERY_KEY, {16'd5, 4'd0, 12'd3});
  u_host.read_ok(REG_QUERY_STATUS, status_before);
  u_host.write_ok(REG_QUERY_START, 32'd1);
  u_host.read_ok(REG_QUERY_STATUS, status_after);
  if (!status_before[0] || !status_after[0]) begin
    ring_fail("query no longer busy at the second start, the case was not reached");
  end
  rate_query_collect(seen, sequence_number);
  if (!seen.found) ring_fail("the ignored start replaced the key of the running query");
  exposure_query(12'd2, 16'd2);
  wait_cycles(200);
  if (audit_outcomes(SOURCE_QUERY, SOURCE_QUERY, TYPE_QUERY, OUTCOME_APPLIED) != 2) begin
    ring_fail($sformatf(
              "%0d queries sequenced, want 2",
              audit_outcomes(
                  SOURCE_QUERY, SOURCE_QUERY, TYPE_QUERY, OUTCOME_APPLIED
              )
              ));
  end
endtask
