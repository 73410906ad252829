// Rate limiter and exposure query tests of wptr_top_tb.

localparam int unsigned RATE_FIRST = 48;  // accounts, groups and firms 48 to 55
localparam int unsigned RATE_ENTRIES = 8;
localparam int unsigned RATE_SOURCES = 18;
localparam int unsigned RATE_WAIT_CYCLES = 5000;
localparam longint RATE_CLOCK_HZ = 384_000_000;
localparam longint RATE_FIRST_BEAT_TO_SEQUENCE = 9;  // uncontended record, beat 0 to stage 0
localparam logic [11:0] RATE_PLAIN_ACCOUNT = 12'd48;  // no account bucket
localparam logic [11:0] RATE_EDGE_ACCOUNT = 12'd49;
localparam logic [11:0] RATE_ZERO_BURST_ACCOUNT = 12'd50;
localparam logic [11:0] RATE_OFF_ACCOUNT = 12'd51;
localparam logic [11:0] RATE_SLOW_ACCOUNT = 12'd52;
localparam logic [11:0] RATE_FAST_ACCOUNT = 12'd53;
localparam logic [11:0] RATE_WIDE_ACCOUNT = 12'd54;
localparam logic [11:0] RATE_TIGHT_ACCOUNT = 12'd55;
localparam logic [15:0] RATE_QUERY_INSTRUMENT = 16'd3;
localparam logic [15:0] RATE_UNTRADED_INSTRUMENT = 16'd5;
localparam logic [63:0] RATE_LONG_LIMIT = 64'd1_000_000_000_000;
localparam int RATE_RESTING_PORT = 7;  // its venue never answers in the query test
localparam logic [31:0] RATE_CHARGE_INTERVAL = 32'd4_212_900_300;
localparam logic [15:0] RATE_CHARGE_BURST = 16'd14;
localparam logic [31:0] RATE_EDGE_INTERVAL = 32'd900_000;
localparam logic [15:0] RATE_EDGE_BURST = 16'd65_535;

typedef struct {
  logic [31:0] interval;
  logic [15:0] burst;
  logic [63:0] long_limit;
  logic [7:0] group;  // also the firm
} rate_setting_t;

typedef struct {
  longint      cycle;
  bit          bank;
  logic [11:0] account;
  logic [31:0] interval;
  logic [15:0] burst;
} rate_load_t;

typedef struct {
  longint      effective;
  logic [2:0]  session;
  bit          is_burst;
  logic [31:0] value;
} rate_session_write_t;

typedef struct {
  logic [7:0]  kind;
  int          port;
  logic [63:0] client_id;
  logic [2:0]  venue;
  logic [15:0] instrument;
  logic [11:0] account;
  logic        side;
  logic [63:0] price;
  logic [39:0] quantity;
  longint      start;       // cycle of beat 0, or -1 for the next free cycle
} rate_item_t;

typedef struct {
  audit_record_t audit;
  rate_item_t    item;
} rate_txn_t;

rate_setting_t rate_settings[RATE_ENTRIES];
rate_load_t rate_loads[$];
rate_session_write_t rate_session_writes[$];
rate_item_t rate_sent[PORTS][$];  // every strategy record, in audit order per port
int unsigned rate_reports_sent[VENUES];
audit_record_t rate_audit_of[RATE_SOURCES][$];
logic [63:0] rate_handles[logic [66:0]];  // {session, client ID} of every venue new order
record_t rate_venue_assembly[VENUES];
int unsigned rate_venue_beat[VENUES];
logic [63:0] rate_client_next = 64'h00B7_0000_0000_0001;
int unsigned rate_accepted;  // totals of the last replay
int unsigned rate_limited;
int unsigned rate_query_old_bank;
int unsigned rate_query_new_bank;
rate_item_t rate_queue[PORTS][$];
int unsigned rate_driven[PORTS];
record_t rate_report_queue[VENUES][$];
int rate_request = 0;

// MONITORS
always @(posedge clk) begin
  if (!rst_n) begin
    for (int source = 0; source < RATE_SOURCES; source++) rate_audit_of[source].delete();
    rate_handles.delete();
    rate_session_writes.delete();
    for (int venue = 0; venue < VENUES; venue++) rate_venue_beat[venue] = 0;
  end else begin
    if (m_axi_audit_wvalid && m_axi_audit_wready) begin
      for (int half = 0; half < 2; half++) begin
        if (m_axi_audit_wstrb[32*half+:32] == '1) begin
          automatic audit_record_t record = m_axi_audit_wdata[256*half+:256];
          if (int'(record.info.source) < RATE_SOURCES) begin
            rate_audit_of[record.info.source].push_back(record);
          end
        end
      end
    end

    for (int venue = 0; venue < VENUES; venue++) begin
      if (m_venue_tvalid[venue] && m_venue_tready[venue]) begin
        rate_venue_assembly[venue][rate_venue_beat[venue]] = m_venue_tdata[venue];
        if (rate_venue_beat[venue] == 7) begin
          automatic record_t beats = rate_venue_assembly[venue];
          automatic header_t header = beats[0];
          if (header.kind == TYPE_VENUE_NEW) rate_handles[{header.session, beats[4]}] = beats[1];
          rate_venue_beat[venue] = 0;
        end else begin
          rate_venue_beat[venue]++;
        end
      end
    end

    // Session parameters apply from the write cycle + 2
    if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
        s_axil_awaddr >= REG_SESSION_RATE && s_axil_awaddr < REG_SESSION_RATE + 12'h40) begin
      automatic rate_session_write_t item;
      automatic logic [11:0] offset = s_axil_awaddr - REG_SESSION_RATE;
      item.effective = longint'(cycle_now) + 2;
      item.session = offset[5:3];
      item.is_burst = offset[2];
      item.value = s_axil_wdata;
      rate_session_writes.push_back(item);
    end
  end
end

// CHECKS
function automatic void rate_fail(input string text);
  $error("cycle %0d: %s", cycle_now, text);
  scoreboard.failures++;
endfunction

function automatic void rate_expect(input audit_record_t record, input logic [7:0] outcome,
                                    input string what);
  if (record.info.outcome !== outcome) begin
    rate_fail($sformatf(
              "%s: seq %0d in cycle %0d has outcome %0d, expected %0d",
              what,
              record.sequence_number,
              record.cycle,
              record.info.outcome,
              outcome
              ));
  end
endfunction

// The placement a check relies on must really have happened
function automatic void rate_expect_cycle(input audit_record_t record, input longint cycle,
                                          input string what);
  if (longint'(record.cycle) != cycle) begin
    rate_fail($sformatf(
              "%s: seq %0d sequenced in cycle %0d, placement in cycle %0d not reached",
              what,
              record.sequence_number,
              record.cycle,
              cycle
              ));
  end
endfunction

function automatic void rate_expect_before(input audit_record_t record, input longint cycle,
                                           input string what);
  if (longint'(record.cycle) >= cycle) begin
    rate_fail($sformatf(
              "%s: seq %0d sequenced in cycle %0d, placement before cycle %0d not reached",
              what,
              record.sequence_number,
              record.cycle,
              cycle
              ));
  end
endfunction

// The first records of a fresh or drained bucket are accepted, the rest limited
function automatic void rate_expect_burst(input audit_record_t records[$],
                                          input int unsigned accepted, input longint interval,
                                          input string what);
  foreach (records[index]) begin
    rate_expect(records[index], (index < int'(accepted)) ? REASON_ACCEPTED : REASON_RATE, $sformatf(
                "%s, order %0d", what, index));
  end
  if (records.size() > 0) begin
    rate_expect_before(records[$], longint'(records[0].cycle) + interval, {what, ", last order"});
  end
endfunction

// Burst 1 on one fresh bucket: an order conforms from the last accept + I on
function automatic void rate_expect_paced(input audit_record_t records[$], input longint interval,
                                          input string what);
  longint allowed;
  int unsigned accepted = 0;
  if (records.size() == 0) return;
  allowed = longint'(records[0].cycle);
  foreach (records[index]) begin
    longint cycle = longint'(records[index].cycle);
    bit conforms = cycle >= allowed;
    rate_expect(records[index], conforms ? REASON_ACCEPTED : REASON_RATE, $sformatf(
                "%s, order %0d", what, index));
    if (conforms) begin
      allowed = cycle + interval;
      accepted++;
    end
  end
  if (accepted < 2) rate_fail($sformatf("%s: one interval was never crossed", what));
endfunction

// Accepts and limits in adjacent cycles, both ways round
function automatic void rate_expect_alternation(input audit_record_t records[$],
                                                input int unsigned minimum, input string what);
  int unsigned falls = 0;
  int unsigned rises = 0;
  for (int index = 1; index < records.size(); index++) begin
    if (records[index].cycle == records[index-1].cycle + 64'd1) begin
      if (records[index-1].info.outcome == REASON_ACCEPTED &&
          records[index].info.outcome == REASON_RATE) begin
        falls++;
      end
      if (records[index-1].info.outcome == REASON_RATE &&
          records[index].info.outcome == REASON_ACCEPTED) begin
        rises++;
      end
    end
  end
  note($sformatf("%s: %0d accept-limit and %0d limit-accept pairs", what, falls, rises));
  if (falls < minimum || rises < minimum) begin
    rate_fail($sformatf(
              "%s: %0d accept-limit and %0d limit-accept pairs in adjacent cycles, %0d wanted",
              what,
              falls,
              rises,
              minimum
              ));
  end
endfunction

// TABLES
function automatic void rate_defaults();
  for (int index = 0; index < RATE_ENTRIES; index++) begin
    rate_settings[index].interval = '0;
    rate_settings[index].burst = '0;
    rate_settings[index].long_limit = RATE_LONG_LIMIT;
    rate_settings[index].group = 8'(RATE_FIRST + index);
  end
endfunction

function automatic void rate_set(input logic [11:0] account, input logic [31:0] interval,
                                 input logic [15:0] burst);
  rate_settings[int'(account)-RATE_FIRST].interval = interval;
  rate_settings[int'(account)-RATE_FIRST].burst = burst;
endfunction

// Host formula: I = round(384 x 10^6 / r)
function automatic logic [31:0] rate_interval_of(input longint per_second);
  return 32'((RATE_CLOCK_HZ + per_second / 2) / per_second);
endfunction

// Accounts, groups and firms 48 to 55 into the shadow bank
task automatic rate_load_body();
  /*verilator no_inline_task*/
  logic [63:0] words[$];
  for (int index = 0; index < RATE_ENTRIES; index++) begin
    rate_setting_t setting = rate_settings[index];
    rate_load_t load;
    words = '{
        64'(setting.group) | (64'(setting.group) << 16) | (64'hFF << 24),
        64'd1_000_000,
        '1,
        64'hFFFF_FFFF,
        '1,
        64'hFFFF_FFFF,
        setting.long_limit,
        RATE_LONG_LIMIT,
        {16'd0, setting.burst, setting.interval},
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0
    };
    u_load.load_entry(shadow_bank, LOAD_ACCOUNTS, RATE_FIRST + index, 16, words);
    u_load.check_entry(shadow_bank, LOAD_ACCOUNTS, RATE_FIRST + index, 16);
    load.cycle = longint'(cycle_now);
    load.bank = shadow_bank;
    load.account = 12'(RATE_FIRST + index);
    load.interval = setting.interval;
    load.burst = setting.burst;
    rate_loads.push_back(load);
    words = '{64'd1_000_000, '1, 64'hFFFF_FFFF, '1, 64'hFFFF_FFFF, 64'd0, 64'd0, 64'd0};
    u_load.load_entry(shadow_bank, LOAD_GROUPS, RATE_FIRST + index, 8, words);
    u_load.load_entry(shadow_bank, LOAD_FIRMS, RATE_FIRST + index, 8, words);
  end
endtask

task automatic rate_session(input int session, input logic [31:0] interval,
                            input logic [15:0] burst);
  /*verilator no_inline_task*/
  u_host.write_ok(REG_SESSION_RATE + 12'(8 * session), interval);
  u_host.write_ok(REG_SESSION_RATE + 12'(8 * session + 4), 32'(burst));
  wait_cycles(3);
endtask

task automatic rate_wait_until(input longint cycle);
  /*verilator no_inline_task*/
  while (longint'(cycle_now) < cycle) @(posedge clk);
endtask

// RECORDS
function automatic rate_item_t rate_order(input int port, input logic [11:0] account,
                                          input logic [15:0] instrument, input logic side,
                                          input logic [39:0] quantity);
  rate_item_t item;
  item.kind = TYPE_NEW;
  item.port = port;
  item.client_id = rate_client_next;
  rate_client_next++;
  item.venue = 3'(port);
  item.instrument = instrument;
  item.account = account;
  item.side = side;
  item.price = REFERENCE;
  item.quantity = quantity;
  item.start = -1;
  return item;
endfunction

function automatic rate_item_t rate_follow(input rate_item_t order, input logic [7:0] kind,
                                           input logic [63:0] price, input logic [39:0] quantity);
  rate_item_t item = order;
  item.kind = kind;
  item.price = (kind == TYPE_CANCEL) ? '0 : price;
  item.quantity = (kind == TYPE_CANCEL) ? '0 : quantity;
  return item;
endfunction

function automatic record_t rate_beats(input rate_item_t item);
  ingress_record_t record = strategy_record(
      item.kind,
      item.side,
      item.venue,
      item.instrument,
      item.account,
      item.client_id,
      item.price,
      item.quantity,
      {
        8'hB7, item.kind, item.client_id[47:0]
      }
  );
  return record.beats;
endfunction

// SENDING
// Each stream source is driven from one process that takes records from a
// queue. Every task call is inlined in simulation, and the sources are large.
// A record starts right after a clock edge, as the other tests start theirs.
longint rate_cycle_seen = -1;  // cycle in progress at the last falling edge

always @(negedge clk) rate_cycle_seen = longint'(cycle_now);

for (genvar port = 0; port < PORTS; port++) begin : g_rate_strategy
  initial begin
    forever begin
      @(posedge clk);
      while (rate_queue[port].size() > 0 && rate_cycle_seen + 1 >= rate_queue[port][0].start) begin
        automatic rate_item_t item = rate_queue[port].pop_front();
        if (item.start >= 0 && rate_cycle_seen + 1 != item.start) begin
          rate_fail($sformatf(
                    "port %0d: record due in cycle %0d started %0d cycles late",
                    port,
                    item.start,
                    rate_cycle_seen + 1 - item.start
                    ));
        end
        g_strategy[port].u_strategy.u_source.send_record(rate_beats(item));
        rate_driven[port]++;
      end
    end
  end
end

for (genvar venue = 0; venue < VENUES; venue++) begin : g_rate_venue
  initial begin
    forever begin
      @(posedge clk);
      while (rate_report_queue[venue].size() > 0) begin
        g_venue[venue].u_venue.u_source.send_record(rate_report_queue[venue].pop_front());
      end
    end
  end
end

function automatic int unsigned rate_send(input rate_item_t item);
  int unsigned number = rate_sent[item.port].size();
  rate_sent[item.port].push_back(item);
  rate_queue[item.port].push_back(item);
  return number;
endfunction

// Beat 0 in cycle S - 9, so that an uncontended record is sequenced in cycle S
function automatic int unsigned rate_send_at(input rate_item_t item, input longint sequenced);
  rate_item_t timed = item;
  timed.start = sequenced - RATE_FIRST_BEAT_TO_SEQUENCE;
  return rate_send(timed);
endfunction

task automatic rate_port_idle(input int port);
  /*verilator no_inline_task*/
  while (rate_driven[port] < rate_sent[port].size()) @(posedge clk);
endtask

task automatic rate_audit(input int source, input int unsigned number,
                          output audit_record_t record);
  /*verilator no_inline_task*/
  int unsigned waited = 0;
  while (rate_audit_of[source].size() <= int'(number)) begin
    @(posedge clk);
    waited++;
    if (waited > RATE_WAIT_CYCLES)
      $fatal(1, "record %0d of source %0d never logged", number, source);
  end
  record = rate_audit_of[source][number];
endtask

task automatic rate_audit_find(input int source, input logic [63:0] sequence_number,
                               output audit_record_t record);
  /*verilator no_inline_task*/
  int unsigned waited = 0;
  forever begin
    for (int index = 0; index < rate_audit_of[source].size(); index++) begin
      if (rate_audit_of[source][index].sequence_number == sequence_number) begin
        record = rate_audit_of[source][index];
        return;
      end
    end
    @(posedge clk);
    waited++;
    if (waited > RATE_WAIT_CYCLES)
      $fatal(1, "seq %0d of source %0d never logged", sequence_number, source);
  end
endtask

task automatic rate_send_expect(input rate_item_t item, input logic [7:0] outcome,
                                input string what, output audit_record_t record);
  /*verilator no_inline_task*/
  rate_audit(item.port, rate_send(item), record);
  rate_expect(record, outcome, what);
endtask

// Record sequenced in exactly the given cycle, with the given outcome
task automatic rate_check_probe(input int port, input int unsigned number, input longint sequenced,
                                input logic [7:0] outcome, input string what);
  /*verilator no_inline_task*/
  audit_record_t record;
  rate_audit(port, number, record);
  rate_expect_cycle(record, sequenced, what);
  rate_expect(record, outcome, what);
endtask

task automatic rate_probe(input rate_item_t item, input longint sequenced,
                          input logic [7:0] outcome, input string what);
  /*verilator no_inline_task*/
  rate_check_probe(item.port, rate_send_at(item, sequenced), sequenced, outcome, what);
endtask

// Three orders of one account in cycles boundary - 1, boundary and boundary + 1
task automatic rate_probe_edge(input int port, input logic [11:0] account, input longint boundary,
                               input string what);
  /*verilator no_inline_task*/
  int unsigned numbers[3];
  for (int index = 0; index < 3; index++) begin
    numbers[index] = rate_send_at(
        rate_order(
            port + index, account, 16'(port + index), 1'b0, 40'd1
        ),
        boundary - 1 + longint'(index)
    );
  end
  rate_check_probe(port, numbers[0], boundary - 1, REASON_RATE, {what, ", cycle before the edge"});
  rate_check_probe(port + 1, numbers[1], boundary, REASON_ACCEPTED, {what, ", edge cycle"});
  rate_check_probe(port + 2, numbers[2], boundary + 1, REASON_RATE, {what, ", cycle after the edge"
                   });
endtask

task automatic rate_report(input int venue, input logic [7:0] kind, input rate_item_t order,
                           input logic [39:0] quantity, input logic [7:0] outcome,
                           input string what);
  /*verilator no_inline_task*/
  logic [63:0] handle;
  audit_record_t record;
  ingress_record_t report;
  int unsigned number;
  rate_handle_of(order, handle);
  report = report_record(kind, order.instrument, order.account, handle, order.price, quantity,
                         64'hB700 | 64'(kind));
  number = rate_reports_sent[venue];
  rate_reports_sent[venue]++;
  rate_report_queue[venue].push_back(report.beats);
  rate_audit(int'(SOURCE_REPORT_BASE) + venue, number, record);
  rate_expect(record, outcome, what);
endtask

task automatic rate_handle_of(input rate_item_t order, output logic [63:0] handle);
  /*verilator no_inline_task*/
  logic [66:0] key = {3'(order.port), order.client_id};
  int unsigned waited = 0;
  while (!rate_handles.exists(
      key
  )) begin
    @(posedge clk);
    waited++;
    if (waited > RATE_WAIT_CYCLES) $fatal(1, "no venue record for client ID %h", order.client_id);
  end
  handle = rate_handles[key];
endtask

// New orders on the ports of a mask at once, returned in sequence order
task automatic rate_burst(input logic [7:0] ports, input int unsigned per_port,
                          input logic [11:0] account, output audit_record_t records[$]);
  /*verilator no_inline_task*/
  int unsigned first[PORTS];
  audit_record_t by_sequence[logic [63:0]];
  for (int port = 0; port < PORTS; port++) begin
    first[port] = rate_sent[port].size();
    for (int unsigned index = 0; ports[port] && index < per_port; index++) begin
      void'(rate_send(rate_order(port, account, 16'(port), 1'(index % 2), 40'd1)));
    end
  end
  for (int port = 0; port < PORTS; port++) begin
    for (int number = int'(first[port]); number < rate_sent[port].size(); number++) begin
      audit_record_t record;
      rate_audit(port, number, record);
      by_sequence[record.sequence_number] = record;
    end
  end
  records.delete();
  foreach (by_sequence[sequence_number]) records.push_back(by_sequence[sequence_number]);
endtask

// New orders, replaces and cancels of one account on one port, back to back
function automatic void rate_mixed(input int port, input int unsigned count,
                                   input logic [11:0] account, input logic [15:0] instrument);
  rate_item_t live[$];
  for (int unsigned index = 0; index < count; index++) begin
    int unsigned pick = $urandom % 100;
    int unsigned quantity = 1 + $urandom % 20;
    int unsigned offset = $urandom % 3;
    if (live.size() > 0 && pick < 20) begin
      void'(rate_send(rate_follow(live[$urandom%live.size()], TYPE_CANCEL, '0, '0)));
    end else if (live.size() > 0 && pick < 50) begin
      void'(rate_send(
          rate_follow(
              live[$urandom%live.size()], TYPE_REPLACE, REFERENCE + 64'(offset), 40'(quantity))
      ));
    end else begin
      rate_item_t order = rate_order(port, account, instrument, 1'(pick % 2), 40'(quantity));
      void'(rate_send(order));
      live.push_back(order);
      if (live.size() > 16) void'(live.pop_front());
    end
  end
endfunction

task automatic rate_all_idle();
  /*verilator no_inline_task*/
  for (int port = 0; port < PORTS; port++) rate_port_idle(port);
endtask

// BUCKET REPLAY
function automatic bit rate_conforms(input logic [63:0] tat, input logic [63:0] cycle,
                                     input logic [31:0] interval, input logic [15:0] burst);
  logic [15:0] effective = (burst == 16'd0) ? 16'd1 : burst;
  if (interval == 32'd0) return 1'b1;
  return 128'(tat) <= 128'(cycle) + 128'(effective - 16'd1) * 128'(interval);
endfunction

function automatic logic [63:0] rate_advance(input logic [63:0] tat, input logic [63:0] cycle,
                                             input logic [31:0] interval);
  return ((tat > cycle) ? tat : cycle) + 64'(interval);
endfunction

// Account parameters of a bank as last loaded before a cycle
function automatic void rate_account_at(input bit bank, input logic [11:0] account,
                                        input longint cycle, output logic [31:0] interval,
                                        output logic [15:0] burst);
  interval = '0;
  burst = '0;
  foreach (rate_loads[index]) begin
    if (rate_loads[index].bank == bank && rate_loads[index].account == account &&
        rate_loads[index].cycle < cycle) begin
      interval = rate_loads[index].interval;
      burst = rate_loads[index].burst;
    end
  end
endfunction

task automatic rate_settle();
  /*verilator no_inline_task*/
  int unsigned waited = 0;
  for (int port = 0; port < PORTS; port++) begin
    while (rate_audit_of[port].size() < rate_sent[port].size()) begin
      @(posedge clk);
      waited++;
      if (waited > RATE_WAIT_CYCLES) $fatal(1, "port %0d: records never logged", port);
    end
  end
endtask

// Every strategy decision of the test against the virtual-scheduling rule
task automatic rate_replay();
  /*verilator no_inline_task*/
  rate_txn_t by_sequence[logic [63:0]];
  logic [63:0] session_tat[PORTS];
  logic [31:0] session_interval[PORTS];
  logic [15:0] session_burst[PORTS];
  logic [63:0] account_tat[logic [11:0]];
  int unsigned next_write = 0;
  rate_settle();
  for (int port = 0; port < PORTS; port++) begin
    session_tat[port] = '0;
    session_interval[port] = '0;
    session_burst[port] = '0;
    for (int number = 0; number < rate_sent[port].size(); number++) begin
      rate_txn_t txn;
      txn.audit = rate_audit_of[port][number];
      txn.item = rate_sent[port][number];
      by_sequence[txn.audit.sequence_number] = txn;
    end
  end
  rate_accepted = 0;
  rate_limited  = 0;
  foreach (by_sequence[sequence_number]) begin
    rate_txn_t txn = by_sequence[sequence_number];
    logic [63:0] cycle = txn.audit.cycle;
    logic [2:0] session = 3'(txn.item.port);
    logic [11:0] account = txn.item.account;
    logic [7:0] outcome = txn.audit.info.outcome;
    logic [31:0] interval;
    logic [15:0] burst;
    bit conforms;
    while (next_write < rate_session_writes.size() &&
           rate_session_writes[next_write].effective <= longint'(cycle)) begin
      rate_session_write_t write = rate_session_writes[next_write];
      if (write.is_burst) session_burst[write.session] = write.value[15:0];
      else session_interval[write.session] = write.value;
      next_write++;
    end
    if (txn.audit.info.kind != txn.item.kind) begin
      rate_fail($sformatf(
                "seq %0d logged as type %02h, port %0d sent type %02h",
                sequence_number,
                txn.audit.info.kind,
                txn.item.port,
                txn.item.kind
                ));
      continue;
    end
    if (!account_tat.exists(account)) account_tat[account] = '0;
    rate_account_at(txn.audit.info.bank, account, longint'(cycle), interval, burst);
    conforms = rate_conforms(session_tat[session], cycle, session_interval[session],
                             session_burst[session]) &&
        rate_conforms(account_tat[account], cycle, interval, burst);
    if (txn.item.kind == TYPE_CANCEL) begin
      if (outcome == REASON_RATE)
        rate_fail($sformatf("cancel seq %0d rate limited", sequence_number));
    end else if (outcome == REASON_ACCEPTED) begin
      if (!conforms) begin
        rate_fail($sformatf(
                  "seq %0d (port %0d, account %0d, cycle %0d) accepted, its bucket does not conform",
                  sequence_number,
                  txn.item.port,
                  account,
                  cycle
                  ));
      end
      session_tat[session] = rate_advance(session_tat[session], cycle, session_interval[session]);
      account_tat[account] = rate_advance(account_tat[account], cycle, interval);
      rate_accepted++;
    end else if (outcome == REASON_RATE) begin
      if (conforms) begin
        rate_fail($sformatf(
                  "seq %0d (port %0d, account %0d, cycle %0d) rate limited, both buckets conform",
                  sequence_number,
                  txn.item.port,
                  account,
                  cycle
                  ));
      end
      rate_limited++;
    end else if (outcome > REASON_RATE && !conforms) begin
      rate_fail($sformatf(
                "seq %0d rejected with %0d, the rate limit ranks first", sequence_number, outcome));
    end
  end
  note($sformatf("bucket replay: %0d accepted, %0d rate limited", rate_accepted, rate_limited));
endtask

// SERVICE
// Table loads and the final checks run in one process, called from every test.
localparam int RATE_REQUEST_INSTALL = 1;
localparam int RATE_REQUEST_LOAD = 2;
localparam int RATE_REQUEST_FINISH = 3;

initial begin
  forever begin
    wait (rate_request != 0);
    case (rate_request)
      RATE_REQUEST_INSTALL: begin
        for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
        load_tables(shadow_bank);
        rate_load_body();
        commit();
        wait_cycles(20);
      end
      RATE_REQUEST_LOAD: rate_load_body();
      default: begin
        rate_replay();
        for (int index = 0; index < RATE_ENTRIES; index++) begin
          exposure_query(12'(RATE_FIRST + index), 16'(index));
        end
      end
    endcase
    rate_request = 0;
  end
end

task automatic rate_service(input int request);
  /*verilator no_inline_task*/
  rate_request = request;
  wait (rate_request == 0);
endtask

// Standard tables and the rate entries, committed, venues silent
task automatic rate_install();
  /*verilator no_inline_task*/
  rate_service(RATE_REQUEST_INSTALL);
endtask

task automatic rate_load_shadow();
  /*verilator no_inline_task*/
  rate_service(RATE_REQUEST_LOAD);
endtask

// Replay, then the exposure of every account the test used
task automatic rate_finish();
  /*verilator no_inline_task*/
  rate_service(RATE_REQUEST_FINISH);
endtask

// TESTS
task automatic test_rate_burst_edge();
  /*verilator no_inline_task*/
  audit_record_t records[$];
  audit_record_t record;
  int unsigned numbers[5];
  longint first;
  longint boundary;
  rate_defaults();
  rate_set(RATE_EDGE_ACCOUNT, 32'd600, 16'd3);
  rate_set(RATE_ZERO_BURST_ACCOUNT, 32'd700, 16'd0);
  rate_set(RATE_OFF_ACCOUNT, 32'd0, 16'd1);
  rate_install();

  // Session bucket, I = 1,200 and B = 4
  rate_session(0, 32'd1200, 16'd4);
  for (int index = 0; index < 5; index++) begin
    numbers[index] = rate_send(rate_order(0, RATE_PLAIN_ACCOUNT, 16'd0, 1'b0, 40'd1));
  end
  records.delete();
  for (int index = 0; index < 5; index++) begin
    rate_audit(0, numbers[index], record);
    records.push_back(record);
  end
  rate_expect_burst(records, 4, 1200, "session burst of 4");
  first = longint'(records[0].cycle);
  rate_probe(rate_order(0, RATE_PLAIN_ACCOUNT, 16'd0, 1'b0, 40'd1), first + 1199, REASON_RATE,
             "session, cycle before one interval");
  rate_probe(rate_order(0, RATE_PLAIN_ACCOUNT, 16'd0, 1'b0, 40'd1), first + 1260, REASON_ACCEPTED,
             "session, after one interval");
  rate_probe(rate_order(0, RATE_PLAIN_ACCOUNT, 16'd0, 1'b0, 40'd1), first + 2400, REASON_ACCEPTED,
             "session, boundary cycle of the second interval");
  rate_probe(rate_order(0, RATE_PLAIN_ACCOUNT, 16'd0, 1'b0, 40'd1), first + 2460, REASON_RATE,
             "session, bucket full again");

  // I = 0 conforms whatever TAT holds
  rate_session(0, 32'd0, 16'd4);
  rate_burst(8'h01, 3, RATE_PLAIN_ACCOUNT, records);
  rate_expect_burst(records, 3, 1200, "session with I = 0");

  // Session bucket with B = 0, which counts as 1
  rate_session(7, 32'd500, 16'd0);
  rate_burst(8'h80, 2, RATE_PLAIN_ACCOUNT, records);
  rate_expect_burst(records, 1, 500, "session with B = 0");
  first = longint'(records[0].cycle);
  rate_probe(rate_order(7, RATE_PLAIN_ACCOUNT, 16'd7, 1'b0, 40'd1), first + 500, REASON_ACCEPTED,
             "session with B = 0, boundary cycle");
  rate_probe(rate_order(7, RATE_PLAIN_ACCOUNT, 16'd7, 1'b0, 40'd1), first + 560, REASON_RATE,
             "session with B = 0, after the boundary");
  rate_session(7, 32'd0, 16'd0);

  // Account bucket, I = 600 and B = 3, from two sessions
  rate_burst(8'h06, 2, RATE_EDGE_ACCOUNT, records);
  rate_expect_burst(records, 3, 600, "account burst of 3");
  boundary = longint'(records[0].cycle) + 600;
  rate_wait_until(boundary - 40);
  rate_probe_edge(1, RATE_EDGE_ACCOUNT, boundary, "account burst of 3");

  // Account bucket with B = 0
  rate_burst(8'h18, 1, RATE_ZERO_BURST_ACCOUNT, records);
  rate_expect_burst(records, 1, 700, "account with B = 0");
  boundary = longint'(records[0].cycle) + 700;
  rate_wait_until(boundary - 40);
  rate_probe_edge(3, RATE_ZERO_BURST_ACCOUNT, boundary, "account with B = 0");

  // Account with I = 0, eight sessions back to back
  rate_burst(8'hFF, 3, RATE_OFF_ACCOUNT, records);
  rate_expect_burst(records, 24, 1000, "account with I = 0");
  rate_finish();
endtask

// Rates of 1 and 1,000,000 orders per second, bursts of 1 and 65,535
task automatic test_rate_extremes();
  /*verilator no_inline_task*/
  logic [31:0] slow = rate_interval_of(1);
  logic [31:0] fast = rate_interval_of(1_000_000);
  audit_record_t records[$];
  audit_record_t charged[2][$];
  int unsigned numbers[4];
  longint boundary[2];
  if (slow != 32'd384_000_000 || fast != 32'd384) begin
    rate_fail($sformatf("host formula gives %0d and %0d cycles", slow, fast));
  end
  rate_defaults();
  rate_set(RATE_SLOW_ACCOUNT, slow, 16'd1);
  rate_set(RATE_FAST_ACCOUNT, fast, 16'd1);
  rate_set(RATE_WIDE_ACCOUNT, slow, 16'd65_535);
  rate_install();

  // One order per second, burst 1
  rate_burst(8'h03, 2, RATE_SLOW_ACCOUNT, records);
  rate_expect_burst(records, 1, longint'(slow), "account at 1 per second");

  // One order per second, burst 65,535, so (B - 1) x I needs 45 bits
  rate_burst(8'hFF, 8, RATE_WIDE_ACCOUNT, records);
  rate_expect_burst(records, 64, longint'(slow), "account at 1 per second, burst 65,535");

  // 1,000,000 per second, one order every cycle from eight sessions
  rate_burst(8'hFF, 150, RATE_FAST_ACCOUNT, records);
  rate_expect_paced(records, longint'(fast), "account at 1,000,000 per second");

  // Sessions at both rates
  rate_session(2, slow, 16'd1);
  rate_burst(8'h04, 3, RATE_PLAIN_ACCOUNT, records);
  rate_expect_burst(records, 1, longint'(slow), "session at 1 per second");
  rate_session(3, fast, 16'd1);
  rate_burst(8'h08, 100, RATE_PLAIN_ACCOUNT, records);
  rate_expect_paced(records, longint'(fast), "session at 1,000,000 per second");

  // Burst 65,535 at its boundary. Fourteen orders at an interval near 2^32
  // leave TAT 58,980,604,200 cycles ahead, then B = 65,535 at I = 900,000
  // allows 58,980,600,000, so the next order conforms 4,200 cycles after
  // the first. This reaches the boundary without 65,535 orders.
  rate_session(4, RATE_CHARGE_INTERVAL, RATE_CHARGE_BURST);
  rate_session(5, RATE_CHARGE_INTERVAL, RATE_CHARGE_BURST);
  rate_burst(8'h10, 15, RATE_PLAIN_ACCOUNT, charged[0]);
  rate_burst(8'h20, 15, RATE_PLAIN_ACCOUNT, charged[1]);
  for (int side = 0; side < 2; side++) begin
    rate_expect_burst(charged[side], 14, longint'(RATE_CHARGE_INTERVAL), $sformatf(
                      "session %0d, burst of 14 near 2^32", 4 + side));
    boundary[side] = longint'(charged[side][0].cycle) + 14 * longint'(RATE_CHARGE_INTERVAL) -
        65_534 * longint'(RATE_EDGE_INTERVAL);
  end
  rate_session(4, RATE_EDGE_INTERVAL, RATE_EDGE_BURST);
  rate_session(5, RATE_EDGE_INTERVAL, RATE_EDGE_BURST);
  numbers[0] = rate_send_at(rate_order(4, RATE_PLAIN_ACCOUNT, 16'd4, 1'b0, 40'd1), boundary[0] - 1);
  numbers[1] =
      rate_send_at(rate_order(4, RATE_PLAIN_ACCOUNT, 16'd4, 1'b0, 40'd1), boundary[0] + 60);
  numbers[2] = rate_send_at(rate_order(5, RATE_PLAIN_ACCOUNT, 16'd5, 1'b0, 40'd1), boundary[1]);
  numbers[3] =
      rate_send_at(rate_order(5, RATE_PLAIN_ACCOUNT, 16'd5, 1'b0, 40'd1), boundary[1] + 60);
  rate_check_probe(4, numbers[0], boundary[0] - 1, REASON_RATE,
                   "session 4, burst 65,535, cycle before the edge");
  rate_check_probe(4, numbers[1], boundary[0] + 60, REASON_ACCEPTED,
                   "session 4, burst 65,535, after the edge");
  rate_check_probe(5, numbers[2], boundary[1], REASON_ACCEPTED,
                   "session 5, burst 65,535, edge cycle");
  rate_check_probe(5, numbers[3], boundary[1] + 60, REASON_RATE,
                   "session 5, burst 65,535, bucket full again");

  // Still no token at 1 per second
  rate_burst(8'h01, 1, RATE_SLOW_ACCOUNT, records);
  rate_expect(records[0], REASON_RATE, "account at 1 per second, late order");
  rate_finish();
endtask

// Bank A allows I = 1,000 and B = 2, bank B I = 50 and B = 40
task automatic test_rate_commit();
  /*verilator no_inline_task*/
  audit_record_t records[$];
  audit_record_t filled[$];
  bit bank_a;
  int unsigned in_bank[2];
  int unsigned accepted_in_bank[2];
  longint first;
  rate_defaults();
  rate_set(RATE_EDGE_ACCOUNT, 32'd1000, 16'd2);
  rate_install();
  bank_a = !shadow_bank;
  rate_set(RATE_EDGE_ACCOUNT, 32'd50, 16'd40);
  rate_load_shadow();

  // Filled in bank A
  rate_burst(8'h3F, 1, RATE_EDGE_ACCOUNT, filled);
  rate_expect_burst(filled, 2, 1000, "bank A, burst of 2");
  first = longint'(filled[0].cycle);

  // Stream across the commit. TAT is first + 2,000, which bank A allows from
  // first + 1,000 and bank B from first + 50.
  fork
    rate_burst(8'hFF, 20, RATE_EDGE_ACCOUNT, records);
    begin
      wait_cycles(60);
      commit();
    end
  join
  in_bank = '{0, 0};
  accepted_in_bank = '{0, 0};
  foreach (records[index]) begin
    bit bank = records[index].info.bank;
    if (bank == bank_a) begin
      rate_expect(records[index], REASON_RATE, $sformatf("bank A stream, order %0d", index));
      rate_expect_before(records[index], first + 1000, "bank A stream");
    end else if (in_bank[bank] == 0) begin
      rate_expect(records[index], REASON_ACCEPTED, "first order of bank B");
    end
    in_bank[bank]++;
    if (records[index].info.outcome == REASON_ACCEPTED) accepted_in_bank[bank]++;
  end
  note($sformatf(
       "stream: %0d orders in bank A, %0d in bank B, %0d accepted in bank B",
       in_bank[bank_a],
       in_bank[!bank_a],
       accepted_in_bank[!bank_a]
       ));
  if (in_bank[bank_a] == 0 || in_bank[!bank_a] == 0) rate_fail("the commit missed the stream");

  // Drained in bank B, then a burst within B = 40
  wait_cycles(2100);
  rate_burst(8'hFF, 1, RATE_EDGE_ACCOUNT, filled);
  rate_expect_burst(filled, 8, 50, "bank B after draining, burst of 8");
  first = longint'(filled[0].cycle);

  // Back to bank A with TAT about 400 cycles ahead: one order conforms
  commit();
  rate_burst(8'h0F, 1, RATE_EDGE_ACCOUNT, records);
  rate_expect_burst(records, 1, 1000, "bank A again, part-filled bucket");
  foreach (records[index]) begin
    if (records[index].info.bank != bank_a)
      rate_fail("burst after the second commit not in bank A");
  end
  rate_expect_before(records[$], first + 400, "bank A again, last order");
  rate_finish();
endtask

// One account from every session, one transaction per cycle
task automatic test_rate_same_account();
  /*verilator no_inline_task*/
  audit_record_t records[$];
  rate_defaults();
  rate_set(RATE_TIGHT_ACCOUNT, 32'd2, 16'd1);
  rate_install();
  rate_set(RATE_TIGHT_ACCOUNT, 32'd3, 16'd2);
  rate_load_shadow();

  // I = 2, B = 1: accept and limit alternate
  rate_burst(8'hFF, 30, RATE_TIGHT_ACCOUNT, records);
  rate_expect_paced(records, 2, "I = 2, B = 1");
  rate_expect_alternation(records, 40, "I = 2, B = 1");

  // I = 3, B = 2
  commit();
  rate_burst(8'hFF, 30, RATE_TIGHT_ACCOUNT, records);
  rate_expect_alternation(records, 20, "I = 3, B = 2");

  // I = 2, B = 1 with session buckets of I = 16 on four sessions
  commit();
  for (int session = 0; session < 4; session++) rate_session(session, 32'd16, 16'd1);
  rate_burst(8'hFF, 30, RATE_TIGHT_ACCOUNT, records);
  rate_expect_alternation(records, 20, "I = 2, B = 1, four session buckets");

  // New orders, replaces and cancels of the account, no idle cycles
  for (int port = 0; port < PORTS; port++) rate_mixed(port, 30, RATE_TIGHT_ACCOUNT, 16'(port));
  rate_all_idle();
  rate_finish();
  if (rate_limited < 100) rate_fail($sformatf("only %0d orders rate limited", rate_limited));
endtask

// Account bucket I = 1,500 and B = 3, long limit 50
task automatic test_rate_replace_cancel();
  /*verilator no_inline_task*/
  rate_item_t orders[4];
  audit_record_t record;
  longint first;
  rate_defaults();
  rate_set(RATE_EDGE_ACCOUNT, 32'd1500, 16'd3);
  rate_settings[int'(RATE_EDGE_ACCOUNT)-RATE_FIRST].long_limit = 64'd50;
  rate_install();
  for (int index = 0; index < 4; index++) begin
    orders[index] = rate_order(index, RATE_EDGE_ACCOUNT, 16'(index), 1'b0, 40'd1);
  end

  // Three orders fill the bucket
  for (int index = 0; index < 3; index++) begin
    rate_send_expect(orders[index], REASON_ACCEPTED, $sformatf("order %0d", index), record);
    if (index == 0) first = longint'(record.cycle);
  end

  // Full: a replace is limited, a cancel is not
  rate_send_expect(rate_follow(orders[1], TYPE_REPLACE, REFERENCE, 40'd2), REASON_RATE,
                   "replace with the bucket full", record);
  rate_send_expect(rate_follow(orders[0], TYPE_CANCEL, '0, '0), REASON_ACCEPTED,
                   "cancel with the bucket full", record);
  rate_send_expect(rate_order(3, RATE_EDGE_ACCOUNT, 16'd3, 1'b0, 40'd1), REASON_RATE,
                   "new order with the bucket full", record);
  rate_expect_before(record, first + 1500, "bucket full");

  // One token: reports, a cancel and two rejected orders leave it
  rate_wait_until(first + 1500);
  rate_report(1, TYPE_ACK, orders[1], '0, OUTCOME_APPLIED, "ack of order 1");
  rate_report(2, TYPE_ACK, orders[2], '0, OUTCOME_APPLIED, "ack of order 2");
  rate_send_expect(rate_follow(orders[2], TYPE_CANCEL, '0, '0), REASON_ACCEPTED,
                   "cancel with one token", record);
  rate_send_expect(rate_follow(orders[1], TYPE_NEW, REFERENCE, 40'd1), REASON_DUPLICATE,
                   "duplicate with one token", record);
  rate_send_expect(rate_order(3, RATE_EDGE_ACCOUNT, 16'd3, 1'b0, 40'd60), REASON_POSITION,
                   "position limit with one token", record);
  rate_report(0, TYPE_CANCELED, orders[0], '0, OUTCOME_APPLIED, "canceled report of order 0");
  rate_send_expect(rate_follow(orders[1], TYPE_REPLACE, REFERENCE, 40'd2), REASON_ACCEPTED,
                   "replace takes the one token", record);
  rate_send_expect(rate_order(3, RATE_EDGE_ACCOUNT, 16'd3, 1'b0, 40'd1), REASON_RATE,
                   "new order after the replace", record);
  rate_expect_before(record, first + 3000, "first token");

  // One token: rejected replaces and a replace ack leave it
  rate_wait_until(first + 3000);
  rate_send_expect(rate_follow(orders[1], TYPE_REPLACE, REFERENCE, 40'd3), REASON_REPLACE_PENDING,
                   "replace while one is pending", record);
  rate_send_expect(rate_follow(orders[0], TYPE_REPLACE, REFERENCE, 40'd3), REASON_UNKNOWN,
                   "replace of an ended order", record);
  rate_send_expect(rate_follow(orders[2], TYPE_REPLACE, REFERENCE, 40'd3), REASON_CANCEL_PENDING,
                   "replace of a cancel-pending order", record);
  rate_report(1, TYPE_REPLACE_ACK, orders[1], '0, OUTCOME_APPLIED, "replace ack of order 1");
  rate_send_expect(orders[3], REASON_ACCEPTED, "new order takes the one token", record);
  rate_send_expect(rate_follow(orders[1], TYPE_REPLACE, REFERENCE, 40'd4), REASON_RATE,
                   "replace after the new order", record);
  rate_expect_before(record, first + 4500, "second token");

  // One token: an accepted replace takes it
  rate_wait_until(first + 4500);
  rate_send_expect(rate_follow(orders[1], TYPE_REPLACE, REFERENCE, 40'd4), REASON_ACCEPTED,
                   "replace takes the third token", record);
  rate_send_expect(rate_follow(orders[3], TYPE_REPLACE, REFERENCE, 40'd2), REASON_RATE,
                   "replace after the accepted replace", record);
  rate_expect_before(record, first + 6000, "third token");
  rate_finish();
endtask

// Query results read back and checked against the model
task automatic rate_query_collect(output query_result_t seen, output logic [63:0] sequence_number);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int unsigned waited = 0;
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

// Second start while busy, with a new key written in between
task automatic rate_query_busy_start();
  /*verilator no_inline_task*/
  logic [31:0] status_before;
  logic [31:0] status_after;
  query_result_t seen;
  logic [63:0] sequence_number;
  u_host.write_ok(REG_QUERY_KEY, {RATE_QUERY_INSTRUMENT, 4'd0, RATE_PLAIN_ACCOUNT});
  u_host.write_ok(REG_QUERY_START, 32'd1);
  u_host.write_ok(REG_QUERY_KEY, {RATE_UNTRADED_INSTRUMENT, 4'd0, RATE_PLAIN_ACCOUNT});
  u_host.read_ok(REG_QUERY_STATUS, status_before);
  u_host.write_ok(REG_QUERY_START, 32'd1);
  u_host.read_ok(REG_QUERY_STATUS, status_after);

  if (!status_before[0] || !status_after[0]) begin
    rate_fail("query no longer busy at the second start, placement not reached");
  end
  rate_query_collect(seen, sequence_number);
  if (!seen.found) rate_fail("query started while busy replaced the running query's key");
  wait_cycles(100);
  if (rate_audit_of[SOURCE_QUERY].size() == 0 ||
      rate_audit_of[SOURCE_QUERY][$].sequence_number != sequence_number) begin
    rate_fail("a start while the query was busy was sequenced");
  end

  // The key register holds an instrument the account never traded
  u_host.write_ok(REG_QUERY_START, 32'd1);
  rate_query_collect(seen, sequence_number);
  if (seen.found) rate_fail("query of a key with no position entry reports it found");
endtask

// COMMIT and QUERY_START writes a few cycles apart, either order
task automatic rate_query_commit(input bit commit_first, input int unsigned gap);
  /*verilator no_inline_task*/
  logic [31:0] status;
  query_result_t seen;
  logic [63:0] sequence_number;
  audit_record_t record;
  bit old_bank = !shadow_bank;
  u_host.write_ok(REG_QUERY_KEY, {RATE_QUERY_INSTRUMENT, 4'd0, RATE_PLAIN_ACCOUNT});
  if (commit_first) begin
    u_host.write_ok(REG_COMMIT, 32'd1);
    wait_cycles(gap);
    u_host.write_ok(REG_QUERY_START, 32'd1);
  end else begin
    u_host.write_ok(REG_QUERY_START, 32'd1);
    wait_cycles(gap);
    u_host.write_ok(REG_COMMIT, 32'd1);
  end
  rate_query_collect(seen, sequence_number);
  rate_audit_find(int'(SOURCE_QUERY), sequence_number, record);
  if (record.info.bank == old_bank) rate_query_old_bank++;
  else rate_query_new_bank++;
  do u_host.read_ok(REG_STATUS, status); while (status[STATUS_COMMIT_BUSY]);
  shadow_bank = !shadow_bank;

  // A transaction in the new bank before the next commit
  exposure_query(RATE_EDGE_ACCOUNT, RATE_QUERY_INSTRUMENT);
endtask

// Account 48 is in group and firm 48 in one bank and 49 in the other
task automatic test_query_exposure();
  /*verilator no_inline_task*/
  audit_record_t record;
  rate_defaults();
  rate_install();
  rate_settings[int'(RATE_PLAIN_ACCOUNT)-RATE_FIRST].group = 8'(RATE_EDGE_ACCOUNT);
  rate_load_shadow();
  for (int venue = 0; venue < VENUES - 1; venue++) set_answering(venue, 1'b1);

  // Orders that stay live on the silent venue
  rate_send_expect(rate_order(
                   RATE_RESTING_PORT, RATE_PLAIN_ACCOUNT, RATE_QUERY_INSTRUMENT, 1'b0, 40'd5),
                   REASON_ACCEPTED, "resting buy", record);
  rate_send_expect(rate_order(
                   RATE_RESTING_PORT, RATE_EDGE_ACCOUNT, RATE_QUERY_INSTRUMENT, 1'b1, 40'd4),
                   REASON_ACCEPTED, "resting sell", record);

  // Traffic on the queried key, queries in between
  rate_mixed(0, 60, RATE_PLAIN_ACCOUNT, RATE_QUERY_INSTRUMENT);
  rate_mixed(1, 60, RATE_PLAIN_ACCOUNT, RATE_QUERY_INSTRUMENT);
  rate_mixed(2, 60, RATE_EDGE_ACCOUNT, RATE_QUERY_INSTRUMENT);
  for (int query = 0; query < 10; query++) begin
    wait_cycles(20 + $urandom % 40);
    exposure_query(RATE_PLAIN_ACCOUNT, RATE_QUERY_INSTRUMENT);
  end
  rate_all_idle();

  rate_query_busy_start();

  // Commits next to queries
  rate_query_old_bank = 0;
  rate_query_new_bank = 0;
  for (int unsigned trial = 0; trial < 12; trial++) rate_query_commit(trial[0], trial / 2);
  note($sformatf(
       "queries next to a commit: %0d in the old bank, %0d in the new",
       rate_query_old_bank,
       rate_query_new_bank
       ));
  if (rate_query_old_bank == 0 || rate_query_new_bank == 0) begin
    rate_fail("queries next to a commit all fell on one side of it");
  end
  rate_finish();
endtask
