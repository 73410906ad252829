// Event counters of wptr_top_tb read back and compared with the testbench's own counts.

localparam int unsigned COUNTERS = 11;
localparam int unsigned CLEARABLE_COUNTERS = 10;
localparam int unsigned CYCLE_COUNTER = 10;
localparam int unsigned COUNTER_READ_DELAY = 24;  // a transaction is counted from s + 24
localparam int unsigned COUNTER_CLEAR_REACH = 23;  // a clear in c removes s < c - 23
localparam logic [11:0] REG_COUNTER_CLEAR = 12'h158;

typedef logic [CLEARABLE_COUNTERS-1:0] counter_mask_t;

typedef struct {
  logic [63:0] sequence_number;
  longint cycle;
  audit_info_t info;
} logged_audit_t;

// AUDIT LOG TALLIES
// Counts by counter of the audit records written since the last reset,
// taken from the audit port itself.
longint audit_tally[CLEARABLE_COUNTERS];
longint audit_steps_accepted;
longint audit_records;
bit audit_log_enable = 1'b0;
logged_audit_t audit_log[$];

// OUTPUT TALLIES
longint venue_new_records;
longint venue_cancel_records;
longint venue_replace_records;
longint response_records;
longint response_busy_records;
int unsigned venue_beat[VENUES];
int unsigned response_beat[PORTS];

// Counts that a COUNTER_CLEAR removed, and the clear writes seen
longint counter_base[CLEARABLE_COUNTERS];
longint clear_cycles[$];
counter_mask_t clear_masks[$];

function automatic counter_mask_t counter_classes(input audit_info_t info);
  counter_mask_t classes = counter_mask_t'(1);
  if (info.source < SOURCE_REPORT_BASE) begin
    if (info.outcome == REASON_ACCEPTED) begin
      if (info.kind == TYPE_NEW) classes[1] = 1'b1;
      if (info.kind == TYPE_REPLACE) classes[2] = 1'b1;
      if (info.kind == TYPE_CANCEL) classes[3] = 1'b1;
    end else begin
      classes[4] = 1'b1;
      classes[8] = info.outcome == REASON_VENUE_BUSY;
    end
  end else if (info.source < SOURCE_MASS_CANCEL) begin
    if (info.outcome == OUTCOME_APPLIED || info.outcome == OUTCOME_OVERFILL) classes[5] = 1'b1;
    else classes[6] = 1'b1;
    classes[7] = info.outcome == OUTCOME_OVERFILL;
  end else if (info.source == SOURCE_MASS_CANCEL) begin
    classes[9] = 1'b1;
  end
  return classes;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int n = 0; n < CLEARABLE_COUNTERS; n++) begin
      audit_tally[n]  = 0;
      counter_base[n] = 0;
    end
    audit_steps_accepted = 0;
    audit_records = 0;
    audit_log.delete();
    clear_cycles.delete();
    clear_masks.delete();
  end else if (m_axi_audit_wvalid && m_axi_audit_wready) begin
    for (int half = 0; half < 2; half++) begin
      if (m_axi_audit_wstrb[32*half+:32] == '1) begin
        automatic audit_record_t record = m_axi_audit_wdata[256*half+:256];
        automatic counter_mask_t classes = counter_classes(record.info);
        for (int n = 0; n < CLEARABLE_COUNTERS; n++) audit_tally[n] += classes[n] ? 1 : 0;
        if (record.info.source == SOURCE_MASS_CANCEL && record.info.outcome == OUTCOME_APPLIED) begin
          audit_steps_accepted++;
        end
        audit_records++;
        if (audit_log_enable) begin
          automatic logged_audit_t item;
          item.sequence_number = record.sequence_number;
          item.cycle = longint'(record.cycle);
          item.info = record.info;
          audit_log.push_back(item);
        end
      end
    end
  end
end

// Record types at the output ports, from the first beat of each record
always @(posedge clk) begin
  if (!rst_n) begin
    venue_new_records = 0;
    venue_cancel_records = 0;
    venue_replace_records = 0;
    response_records = 0;
    response_busy_records = 0;
    for (int v = 0; v < VENUES; v++) venue_beat[v] = 0;
    for (int p = 0; p < PORTS; p++) response_beat[p] = 0;
  end else begin
    for (int v = 0; v < VENUES; v++) begin
      if (m_venue_tvalid[v] && m_venue_tready[v]) begin
        if (venue_beat[v] == 0) begin
          case (m_venue_tdata[v][7:0])
            TYPE_VENUE_NEW: venue_new_records++;
            TYPE_VENUE_CANCEL: venue_cancel_records++;
            TYPE_VENUE_REPLACE: venue_replace_records++;
            default: ;
          endcase
        end
        venue_beat[v] = m_venue_tlast[v] ? 0 : venue_beat[v] + 1;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (m_response_tvalid[p] && m_response_tready[p]) begin
        if (response_beat[p] == 0) begin
          response_records++;
          if (m_response_tdata[p][15:8] == REASON_VENUE_BUSY) response_busy_records++;
        end
        response_beat[p] = m_response_tlast[p] ? 0 : response_beat[p] + 1;
      end
    end
  end
end

// COUNTER_CLEAR writes, by the cycle of their AW and W handshake
always @(posedge clk) begin
  if (rst_n && s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
      s_axil_awaddr == REG_COUNTER_CLEAR) begin
    clear_cycles.push_back(longint'(cycle_now));
    clear_masks.push_back(counter_mask_t'(s_axil_wdata));
  end
end

// EXPECTED COUNTS
function automatic longint reports_sequenced();
  return longint'(g_venue[0].u_venue.u_source.records_assembled) +
      longint'(g_venue[1].u_venue.u_source.records_assembled) +
      longint'(g_venue[2].u_venue.u_source.records_assembled) +
      longint'(g_venue[3].u_venue.u_source.records_assembled) +
      longint'(g_venue[4].u_venue.u_source.records_assembled) +
      longint'(g_venue[5].u_venue.u_source.records_assembled) +
      longint'(g_venue[6].u_venue.u_source.records_assembled) +
      longint'(g_venue[7].u_venue.u_source.records_assembled);
endfunction

// Counts since reset of every transaction the scoreboard has decided, also
// those whose audit record was dropped. Strategy outcomes come from the
// records that left the gate, report outcomes from the model, and steps are
// what remains of the sequence.
function automatic void expected_counts(output longint counts[CLEARABLE_COUNTERS]);
  longint reports = reports_sequenced();
  counts[0] = longint'(scoreboard.model.next_sequence);
  counts[1] = venue_new_records;
  counts[2] = venue_replace_records;
  counts[3] = venue_cancel_records - audit_steps_accepted;
  counts[4] = response_records;
  counts[5] = reports - longint'(scoreboard.model.reports_discarded);
  counts[6] = longint'(scoreboard.model.reports_discarded);
  counts[7] = longint'(scoreboard.model.overfills);
  counts[8] = response_busy_records;
  counts[9] = counts[0] - longint'(scoreboard.strategy_records) - reports -
      longint'(u_host.queries_taken);
endfunction

// The two ways of counting agree whenever no audit record was dropped
task automatic check_tallies(input longint counts[CLEARABLE_COUNTERS]);
  /*verilator no_inline_task*/
  if (scoreboard.model.ring_dropped != 0) return;
  for (int n = 0; n < CLEARABLE_COUNTERS; n++) begin
    if (counts[n] != audit_tally[n]) begin
      scoreboard.fail($sformatf(
                      "counter %0d: audit log counts %0d, outputs and model count %0d",
                      n,
                      audit_tally[n],
                      counts[n]
                      ));
    end
  end
endtask

// Low word first, then the high word it latched
task automatic read_counter(input int unsigned counter, output logic [63:0] value,
                            output longint accept_cycle);
  /*verilator no_inline_task*/
  logic [31:0] low;
  logic [31:0] high;
  u_host.read_ok(REG_COUNTER + 12'(8 * counter), low);
  accept_cycle = u_host.read_accept_cycle;
  u_host.read_ok(REG_COUNTER + 12'(8 * counter) + 12'd4, high);
  value = {high, low};
endtask

// END-OF-TEST CHECK
// Every transaction has left the pipeline and been compared before the reads.
task automatic check_counters();
  /*verilator no_inline_task*/
  longint counts[CLEARABLE_COUNTERS];
  logic [63:0] value;
  longint accept_cycle;
  int unsigned waited = 0;
  while (scoreboard.audit_seen.size() != 0 && waited < 10_000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(100);
  expected_counts(counts);
  check_tallies(counts);
  for (int n = 0; n < CLEARABLE_COUNTERS; n++) begin
    longint want = counts[n] - counter_base[n];
    read_counter(n, value, accept_cycle);
    if (value != 64'(want)) begin
      scoreboard.fail($sformatf("COUNTER[%0d] reads %0d, the testbench counts %0d", n, value, want
                      ));
    end
  end
  read_counter(CYCLE_COUNTER, value, accept_cycle);
  if (value != 64'(accept_cycle)) begin
    scoreboard.fail($sformatf(
                    "COUNTER[10] reads %0d, its low word was read in cycle %0d", value, accept_cycle
                    ));
  end
  $display("counters: %0d transactions, %0d new orders, %0d rejected, %0d reports, %0d steps",
           counts[0] - counter_base[0], counts[1] - counter_base[1], counts[4] - counter_base[4],
           counts[5] + counts[6] - counter_base[5] - counter_base[6], counts[9] - counter_base[9]);
endtask

// DIRECTED TEST OF CLEAR AND LATCH
// Transactions of a counter's class sequenced in [first, last]
function automatic longint logged_count(input int unsigned counter, input longint first,
                                        input longint last);
  longint count = 0;
  foreach (audit_log[i]) begin
    counter_mask_t classes = counter_classes(audit_log[i].info);
    if (classes[counter] && audit_log[i].cycle >= first && audit_log[i].cycle <= last) count++;
  end
  return count;
endfunction

typedef struct {
  int unsigned counter;
  longint accept_cycle;
  logic [63:0] value;
} counter_sample_t;

// What a read accepted in a cycle sees, after the clears so far
function automatic longint sample_expected(input counter_sample_t sample);
  longint first = -(longint'(1) << 62);
  foreach (clear_cycles[i]) begin
    if (clear_masks[i][sample.counter] && clear_cycles[i] <= sample.accept_cycle) begin
      first = clear_cycles[i] - longint'(COUNTER_CLEAR_REACH);
    end
  end
  return logged_count(sample.counter, first, sample.accept_cycle - longint'(COUNTER_READ_DELAY));
endfunction

task automatic counter_sample_reads(input int unsigned rounds, inout counter_sample_t samples[$]);
  /*verilator no_inline_task*/
  for (int round = 0; round < rounds; round++) begin
    counter_sample_t sample;
    sample.counter = (round % 3 == 0) ? 0 : ((round % 3 == 1) ? 1 : 4);
    read_counter(sample.counter, sample.value, sample.accept_cycle);
    samples.push_back(sample);
    wait_cycles($urandom % 7);
  end
endtask

task automatic counter_traffic(input int unsigned records);
  /*verilator no_inline_task*/
  fork
    g_strategy[0].u_strategy.traffic(records);
    g_strategy[2].u_strategy.traffic(records);
    g_strategy[5].u_strategy.traffic(records);
    g_strategy[7].u_strategy.traffic(records);
  join
endtask

task automatic counter_settle();
  /*verilator no_inline_task*/
  int unsigned quiet = 0;
  int unsigned waited = 0;
  while (quiet < 200 && waited < 100_000) begin
    bit busy = venue_backlog() != 0 || scoreboard.audit_seen.size() != 0;
    for (int p = 0; p < PORTS; p++) busy |= scoreboard.strategy_sent[p].size() != 0;
    for (int v = 0; v < VENUES; v++) busy |= scoreboard.report_sent[v].size() != 0;
    @(posedge clk);
    waited++;
    quiet = busy ? 0 : quiet + 1;
  end
  if (quiet < 200) scoreboard.fail("counter test: traffic never settled");
endtask

// Reads and clears in the middle of traffic, each compared with the audit log
// by the cycle in which it was accepted.
task automatic test_counter_clear();
  /*verilator no_inline_task*/
  counter_sample_t samples[$];
  logic [63:0] value;
  logic [31:0] low;
  logic [31:0] high;
  longint accept_cycle;
  int unsigned moving = 0;

  if (scoreboard.model.next_sequence != 0)
    scoreboard.fail("counter test: transactions before the log");
  audit_log_enable = 1'b1;

  // Reads while traffic runs
  fork
    counter_traffic(120);
    counter_sample_reads(60, samples);
  join
  counter_settle();

  // Clear of every other counter and then of all, both while traffic runs
  fork
    counter_traffic(120);
    begin
      wait_cycles(200);
      u_host.write_ok(REG_COUNTER_CLEAR, 32'h2AA);
      counter_sample_reads(30, samples);
      u_host.write_ok(REG_COUNTER_CLEAR, 32'h3FF);
      counter_sample_reads(30, samples);
    end
  join
  counter_settle();
  if (clear_cycles.size() != 2) scoreboard.fail("counter test: clear writes not seen");

  foreach (samples[i]) begin
    longint want = sample_expected(samples[i]);
    if (i >= 3 && samples[i].value != samples[i-3].value) moving++;
    if (samples[i].value != 64'(want)) begin
      scoreboard.fail($sformatf(
                      "COUNTER[%0d] read in cycle %0d: %0d, the audit log gives %0d",
                      samples[i].counter,
                      samples[i].accept_cycle,
                      samples[i].value,
                      want
                      ));
    end
  end
  if (moving < 40) begin
    scoreboard.fail($sformatf("counter test: only %0d reads saw a count move", moving));
  end

  // The cycle count is not cleared, and a low read latches the high word
  read_counter(CYCLE_COUNTER, value, accept_cycle);
  if (value != 64'(accept_cycle)) begin
    scoreboard.fail($sformatf(
                    "COUNTER[10] reads %0d after a clear of all, low word read in cycle %0d",
                    value,
                    accept_cycle
                    ));
  end
  u_host.read_ok(REG_COUNTER + 12'(8 * CYCLE_COUNTER), low);
  accept_cycle = u_host.read_accept_cycle;
  counter_traffic(10);
  u_host.write_ok(REG_COUNTER_CLEAR, 32'h3FF);
  u_host.read_ok(REG_COUNTER + 12'(8 * CYCLE_COUNTER) + 12'd4, high);
  if ({high, low} != 64'(accept_cycle)) begin
    scoreboard.fail(
        $sformatf(
        "COUNTER[10] low %0d high %0d, low word read in cycle %0d", low, high, accept_cycle));
  end
  counter_settle();

  // The end-of-test check counts from the last clear of each counter
  for (int n = 0; n < CLEARABLE_COUNTERS; n++) begin
    longint first = -(longint'(1) << 62);
    foreach (clear_cycles[i]) begin
      if (clear_masks[i][n]) first = clear_cycles[i] - longint'(COUNTER_CLEAR_REACH);
    end
    counter_base[n] = logged_count(n, -(longint'(1) << 62), first - 1);
  end
  counter_traffic(20);
endtask
