// Directed tests of order-state hazards, sequence points and commits.

localparam logic [15:0] WIDE_INSTRUMENT = 16'd32;  // exponent 0, collar never binds
localparam logic [15:0] HALTED_INSTRUMENT = 16'd14;  // halted in the bank of a commit
localparam logic [11:0] TIGHT_ACCOUNT = 12'd32;  // open limit of 100,000 x M9
localparam logic [11:0] RAISE_ACCOUNT = 12'd33;  // open limit of 3,000 x M9 at exponent 0
localparam logic [11:0] MOVED_ACCOUNT = 12'd34;  // group 34, then group 35 after a commit
localparam logic [11:0] SPARE_ACCOUNT = 12'd35;  // group 35 in both banks
localparam logic [11:0] FOLLOW_ACCOUNT = 12'd36;  // group 36, then group 34 after a commit
localparam logic [11:0] SECOND_TIGHT_ACCOUNT = 12'd37;
localparam int unsigned DIRECTED_FIRST = 32;
localparam int unsigned DIRECTED_LAST = 39;
localparam logic [63:0] M9_CENTS = 64'd10_000_000;  // multiplier 1, exponent -2
localparam logic [63:0] M9_UNITS = 64'd1_000_000_000;  // multiplier 1, exponent 0
localparam logic [63:0] FILLER_HANDLE_SLOT = 64'h1_FFFF;
localparam int unsigned AUDIT_SOURCES = 18;
localparam int unsigned AUDIT_WAIT_CYCLES = 3000;

typedef struct {
  int          port;
  logic [63:0] client_id;
  logic [2:0]  venue;
  logic [15:0] instrument;
  logic [11:0] account;
  logic        side;
  logic [63:0] price;
  logic [39:0] quantity;
} directed_order_t;

logic [63:0] directed_client_next = 64'h00D1_0000_0000_0001;
logic [15:0] directed_epoch = '0;
int unsigned directed_sent[AUDIT_SOURCES];

// AUDIT RECORDS AS WRITTEN
audit_record_t directed_audit[$];
audit_record_t directed_audit_of[AUDIT_SOURCES][$];

always @(posedge clk) begin
  if (!rst_n) begin
    directed_audit.delete();
    for (int source = 0; source < AUDIT_SOURCES; source++) begin
      directed_audit_of[source].delete();
      directed_sent[source] = 0;
    end
  end else if (m_axi_audit_wvalid && m_axi_audit_wready) begin
    for (int half = 0; half < 2; half++) begin
      if (m_axi_audit_wstrb[32*half+:32] == '1) begin
        automatic audit_record_t record = m_axi_audit_wdata[256*half+:256];
        directed_audit.push_back(record);
        if (int'(record.info.source) < AUDIT_SOURCES) begin
          directed_audit_of[record.info.source].push_back(record);
        end
      end
    end
  end
end

// VENUE RECORDS AS SENT
logic [63:0] directed_handles[logic [66:0]];  // {session, client ID} of every venue new order
logic [63:0] directed_venue_handle[logic [63:0]];  // handle of every venue record by sequence
record_t directed_venue_assembly[VENUES];
int unsigned directed_venue_beat[VENUES];

always @(posedge clk) begin
  if (!rst_n) begin
    directed_handles.delete();
    directed_venue_handle.delete();
    for (int venue = 0; venue < VENUES; venue++) directed_venue_beat[venue] = 0;
  end else begin
    for (int venue = 0; venue < VENUES; venue++) begin
      if (m_venue_tvalid[venue] && m_venue_tready[venue]) begin
        directed_venue_assembly[venue][directed_venue_beat[venue]] = m_venue_tdata[venue];
        if (directed_venue_beat[venue] == 7) begin
          automatic record_t beats = directed_venue_assembly[venue];
          automatic header_t header = beats[0];
          if (header.kind == TYPE_VENUE_NEW)
            directed_handles[{header.session, beats[4]}] = beats[1];
          directed_venue_handle[beats[5]] = beats[1];
          directed_venue_beat[venue] = 0;
        end else begin
          directed_venue_beat[venue]++;
        end
      end
    end
  end
end

// EVENT CYCLES
// Each is the cycle the specification gives the event: the handshake, or the
// first cycle with the new level.
longint directed_write_cycle[logic [11:0]];
longint directed_feed_cycle = -1;
longint directed_load_aw_cycle = -1;
longint directed_load_awvalid_cycle = -1;
longint directed_strategy_link_cycle = -1;
longint directed_venue_link_cycle = -1;
logic [7:0] directed_strategy_link_last = '0;
logic [7:0] directed_venue_link_last = '0;
logic directed_load_awvalid_last = 1'b0;

always @(posedge clk) begin
  if (rst_n && edges_high == 2'd2) begin
    automatic longint cycle = longint'(cycle_now);
    if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
      directed_write_cycle[s_axil_awaddr] = cycle;
    end
    if (feed_valid && feed_ready) directed_feed_cycle = cycle;
    if (s_axi_load_awvalid && !directed_load_awvalid_last) directed_load_awvalid_cycle = cycle;
    if (s_axi_load_awvalid && s_axi_load_awready) directed_load_aw_cycle = cycle;
    if (strategy_link_up != directed_strategy_link_last) directed_strategy_link_cycle = cycle;
    if (venue_link_up != directed_venue_link_last) directed_venue_link_cycle = cycle;
  end
  directed_strategy_link_last = strategy_link_up;
  directed_venue_link_last = venue_link_up;
  directed_load_awvalid_last = s_axi_load_awvalid && !s_axi_load_awready;
end

// SERVICES
// Every BFM and host task is called from one process each, and tests queue
// their requests. Verilator expands a task at each of its call sites.
typedef struct {
  record_t beats;
  longint  start;
} directed_send_t;

typedef struct {
  bit          write;
  logic [11:0] address;
  logic [31:0] data;
} directed_access_t;

typedef struct {
  logic [11:0]   account;
  logic [15:0]   instrument;
  query_result_t want;
  string         what;
} directed_query_t;

directed_send_t directed_strategy_queue[PORTS][$];
directed_send_t directed_report_queue[VENUES][$];
bit directed_strategy_busy[PORTS];
bit directed_report_busy[VENUES];
directed_access_t directed_accesses[$];
logic [31:0] directed_read_data;
int unsigned directed_accesses_done = 0;
directed_query_t directed_queries[$];
int unsigned directed_queries_done = 0;
bit directed_setup_moved[$];
int unsigned directed_setups_done = 0;

// A request starts in the cycle after its start cycle, records of one port back to back
for (genvar port = 0; port < PORTS; port++) begin : g_directed_strategy
  initial begin
    forever begin
      @(posedge clk);
      while (directed_strategy_queue[port].size() > 0 &&
             longint'(cycle_now) >= directed_strategy_queue[port][0].start) begin
        automatic directed_send_t item = directed_strategy_queue[port].pop_front();
        directed_strategy_busy[port] = 1'b1;
        g_strategy[port].u_strategy.u_source.send_record(item.beats);
        directed_strategy_busy[port] = 1'b0;
      end
    end
  end
end

for (genvar venue = 0; venue < VENUES; venue++) begin : g_directed_report
  initial begin
    forever begin
      @(posedge clk);
      while (directed_report_queue[venue].size() > 0 &&
             longint'(cycle_now) >= directed_report_queue[venue][0].start) begin
        automatic directed_send_t item = directed_report_queue[venue].pop_front();
        directed_report_busy[venue] = 1'b1;
        g_venue[venue].u_venue.u_source.send_record(item.beats);
        directed_report_busy[venue] = 1'b0;
      end
    end
  end
end

initial begin
  forever begin
    @(posedge clk);
    while (directed_accesses.size() > 0) begin
      automatic directed_access_t access = directed_accesses[0];
      if (access.write) u_host.write_ok(access.address, access.data);
      else u_host.read_ok(access.address, directed_read_data);
      void'(directed_accesses.pop_front());
      directed_accesses_done++;
    end
  end
end

// Exposure query checked against the model and against the expected figures
initial begin
  forever begin
    @(posedge clk);
    while (directed_queries.size() > 0) begin
      automatic directed_query_t request = directed_queries[0];
      automatic logic [31:0] status;
      automatic logic [63:0] sequence_number;
      automatic query_result_t seen;
      automatic int unsigned waited = 0;
      u_host.write_ok(REG_QUERY_KEY, {request.instrument, 4'd0, request.account});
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
      if (seen !== request.want) begin
        directed_fail($sformatf("%s\n  seen %p\n  want %p", request.what, seen, request.want));
      end
      void'(directed_queries.pop_front());
      directed_queries_done++;
    end
  end
end

// Directed tables loaded into the shadow bank and committed
initial begin
  forever begin
    @(posedge clk);
    while (directed_setup_moved.size() > 0) begin
      load_directed_tables(shadow_bank, directed_setup_moved[0]);
      if (!directed_setup_moved[0]) begin
        commit();
        u_feed.update(WIDE_INSTRUMENT, 64'd15);
      end
      void'(directed_setup_moved.pop_front());
      directed_setups_done++;
    end
  end
end

function automatic int unsigned host_queue(input bit write, input logic [11:0] address,
                                           input logic [31:0] data);
  directed_access_t access;
  access.write = write;
  access.address = address;
  access.data = data;
  directed_accesses.push_back(access);
  return directed_accesses_done + directed_accesses.size();
endfunction

task automatic host_write(input logic [11:0] address, input logic [31:0] data);
  /*verilator no_inline_task*/
  int unsigned target = host_queue(1'b1, address, data);
  while (directed_accesses_done < target) @(posedge clk);
endtask

task automatic host_read(input logic [11:0] address, output logic [31:0] data);
  /*verilator no_inline_task*/
  int unsigned target = host_queue(1'b0, address, '0);
  while (directed_accesses_done < target) @(posedge clk);
  data = directed_read_data;
endtask

task automatic query_expect(input logic [11:0] account, input logic [15:0] instrument,
                            input query_result_t want, input string what);
  /*verilator no_inline_task*/
  int unsigned target = directed_queries_done + directed_queries.size() + 1;
  directed_query_t request;
  request.account = account;
  request.instrument = instrument;
  request.want = want;
  request.what = what;
  directed_queries.push_back(request);
  while (directed_queries_done < target) @(posedge clk);
endtask

task automatic directed_setup(input bit moved);
  /*verilator no_inline_task*/
  int unsigned target = directed_setups_done + directed_setup_moved.size() + 1;
  directed_setup_moved.push_back(moved);
  while (directed_setups_done < target) @(posedge clk);
endtask

// Every queued record sent
task automatic senders_idle();
  /*verilator no_inline_task*/
  bit busy = 1'b1;
  while (busy) begin
    @(posedge clk);
    busy = 1'b0;
    for (int index = 0; index < PORTS; index++) begin
      if (directed_strategy_queue[index].size() != 0 || directed_strategy_busy[index]) busy = 1'b1;
      if (directed_report_queue[index].size() != 0 || directed_report_busy[index]) busy = 1'b1;
    end
  end
endtask

// Number of the next record of a source, counted in audit order
function automatic int unsigned claim(input int source);
  return directed_sent[source]++;
endfunction

function automatic int report_source(input logic [2:0] venue);
  return int'(SOURCE_REPORT_BASE) + int'(venue);
endfunction

// Record queued to start after a delay, with its number among the source's records
task automatic strategy_after(input int port, input record_t beats, input int unsigned delay,
                              output int unsigned number);
  /*verilator no_inline_task*/
  directed_send_t item;
  number = claim(port);
  item.beats = beats;
  item.start = longint'(cycle_now) + 1 + longint'(delay);
  directed_strategy_queue[port].push_back(item);
endtask

task automatic report_after(input logic [2:0] venue, input record_t beats, input int unsigned delay,
                            output int unsigned number);
  /*verilator no_inline_task*/
  directed_send_t item;
  number = claim(report_source(venue));
  item.beats = beats;
  item.start = longint'(cycle_now) + 1 + longint'(delay);
  directed_report_queue[venue].push_back(item);
endtask

// RECORDS
function automatic directed_order_t make_order(
    input int port, input logic [2:0] venue, input logic [15:0] instrument,
    input logic [11:0] account, input logic side, input logic [63:0] price,
    input logic [39:0] quantity);
  directed_order_t order;
  order.port = port;
  order.client_id = directed_client_next;
  directed_client_next++;
  order.venue = venue;
  order.instrument = instrument;
  order.account = account;
  order.side = side;
  order.price = price;
  order.quantity = quantity;
  return order;
endfunction

function automatic record_t new_beats(input directed_order_t order);
  ingress_record_t record = strategy_record(
      TYPE_NEW,
      order.side,
      order.venue,
      order.instrument,
      order.account,
      order.client_id,
      order.price,
      order.quantity,
      order.client_id ^ 64'h00AA_0000_0000_0000
  );
  return record.beats;
endfunction

function automatic record_t cancel_beats(input directed_order_t order);
  ingress_record_t record = strategy_record(
      TYPE_CANCEL,
      order.side,
      order.venue,
      order.instrument,
      order.account,
      order.client_id,
      '0,
      '0,
      order.client_id ^ 64'h00CC_0000_0000_0000
  );
  return record.beats;
endfunction

function automatic record_t replace_beats(input directed_order_t order, input logic [63:0] price,
                                          input logic [39:0] total);
  ingress_record_t record = strategy_record(
      TYPE_REPLACE,
      order.side,
      order.venue,
      order.instrument,
      order.account,
      order.client_id,
      price,
      total,
      order.client_id ^ 64'h00EE_0000_0000_0000
  );
  return record.beats;
endfunction

function automatic record_t report_beats(input directed_order_t order, input logic [7:0] kind,
                                         input logic [63:0] handle, input logic [39:0] quantity);
  ingress_record_t record = report_record(
      kind, order.instrument, order.account, handle, order.price, quantity, 64'hE0 | 64'(kind)
  );
  return record.beats;
endfunction

// An acknowledgement naming no live order, discarded with outcome 0x40
function automatic record_t filler_beats();
  ingress_record_t record = report_record(
      TYPE_ACK,
      16'd0,
      12'd0,
      handle_word(
          17'(FILLER_HANDLE_SLOT), 16'hFFFF, directed_epoch
      ),
      '0,
      '0,
      64'hF111
  );
  return record.beats;
endfunction

function automatic logic [63:0] with_epoch(input logic [63:0] handle, input logic [15:0] epoch);
  handle_t value = handle;
  value.epoch = epoch;
  return value;
endfunction

// CHECKS
function automatic void directed_fail(input string text);
  $error("cycle %0d: %s", cycle_now, text);
  scoreboard.failures++;
endfunction

task automatic audit_of(input int source, input int unsigned number, output audit_record_t record);
  /*verilator no_inline_task*/
  int unsigned waited = 0;
  while (directed_audit_of[source].size() <= number) begin
    @(posedge clk);
    waited++;
    if (waited > AUDIT_WAIT_CYCLES) begin
      $fatal(1, "record %0d of source %0d never sequenced", number, source);
    end
  end
  record = directed_audit_of[source][number];
endtask

function automatic void expect_outcome(input audit_record_t record, input logic [7:0] outcome,
                                       input string what);
  if (record.info.outcome !== outcome) begin
    directed_fail($sformatf(
                  "%s: seq %0d outcome %0d, expected %0d",
                  what,
                  record.sequence_number,
                  record.info.outcome,
                  outcome
                  ));
  end
endfunction

// The placement a test asks for must really have happened
function automatic void expect_gap(input audit_record_t first, input audit_record_t second,
                                   input longint cycles, input string what);
  longint gap = longint'(second.cycle) - longint'(first.cycle);
  if (gap != cycles) begin
    directed_fail($sformatf(
                  "%s: seq %0d in cycle %0d and seq %0d in cycle %0d, placement of %0d cycles not reached",
                  what,
                  first.sequence_number,
                  first.cycle,
                  second.sequence_number,
                  second.cycle,
                  cycles
                  ));
  end
endfunction

task automatic send_expect(input int port, input record_t beats, input logic [7:0] outcome,
                           input string what, output audit_record_t record);
  /*verilator no_inline_task*/
  int unsigned number;
  strategy_after(port, beats, 0, number);
  audit_of(port, number, record);
  expect_outcome(record, outcome, what);
endtask

task automatic report_expect(input logic [2:0] venue, input record_t beats,
                             input logic [7:0] outcome, input string what,
                             output audit_record_t record);
  /*verilator no_inline_task*/
  int unsigned number;
  report_after(venue, beats, 0, number);
  audit_of(report_source(venue), number, record);
  expect_outcome(record, outcome, what);
endtask

task automatic handle_of(input directed_order_t order, output logic [63:0] handle);
  /*verilator no_inline_task*/
  logic [66:0] key = {3'(order.port), order.client_id};
  int unsigned waited = 0;
  while (!directed_handles.exists(
      key
  )) begin
    @(posedge clk);
    waited++;
    if (waited > AUDIT_WAIT_CYCLES) $fatal(1, "no venue record for client ID %h", order.client_id);
  end
  handle = directed_handles[key];
endtask

// Venue record of a transaction, by its sequence number
task automatic venue_handle_of(input logic [63:0] sequence_number, output logic [63:0] handle);
  /*verilator no_inline_task*/
  int unsigned waited = 0;
  while (!directed_venue_handle.exists(
      sequence_number
  )) begin
    @(posedge clk);
    waited++;
    if (waited > AUDIT_WAIT_CYCLES) $fatal(1, "no venue record for seq %0d", sequence_number);
  end
  handle = directed_venue_handle[sequence_number];
endtask

// New order accepted and at the venue, optionally acknowledged
task automatic place_order(input directed_order_t order, input bit acknowledge,
                           output logic [63:0] handle);
  /*verilator no_inline_task*/
  audit_record_t record;
  send_expect(order.port, new_beats(order), REASON_ACCEPTED, "new order", record);
  handle_of(order, handle);
  if (acknowledge) begin
    report_expect(order.venue, report_beats(order, TYPE_ACK, handle, '0), OUTCOME_APPLIED,
                  "new-order ack", record);
  end
endtask

function automatic logic [127:0] open_of(input longint price_quantity, input logic [63:0] m9);
  return 128'(price_quantity) * 128'(m9);
endfunction

function automatic query_result_t exposure(
    input bit found, input logic [63:0] open_buy, input logic [63:0] open_sell,
    input logic [63:0] net, input logic [127:0] account_open, input logic [127:0] group_open,
    input logic [127:0] firm_open);
  query_result_t value;
  value.found = found;
  value.open_buy = open_buy;
  value.open_sell = open_sell;
  value.net = net;
  value.account_open = account_open;
  value.group_open = group_open;
  value.firm_open = firm_open;
  return value;
endfunction


// TABLES
function automatic logic [63:0] account_word0(input int group, input int firm);
  return 64'(group) | (64'(firm) << 16) | (64'hFF << 24);
endfunction

// Standard tables, plus the wide instrument and accounts, groups and firms 32 to 39
task automatic load_directed_tables(input bit bank, input bit moved);
  /*verilator no_inline_task*/
  logic [63:0] words[$];
  load_tables(bank);
  words = '{
      {32'd1, 4'd0, 4'h0, 8'hFF, 6'd0, STATE_OPEN, 8'd0},
      64'd1_000_000,
      64'd1,
      '1,
      {32'd1_000_000_000, 16'd1000, 16'd0},
      64'h7FFF_FFFF_FFFF_FFFF,
      64'd0,
      64'd0
  };
  u_load.load_entry(bank, LOAD_INSTRUMENTS, 32'(WIDE_INSTRUMENT), 8, words);
  if (moved) begin
    words = '{
        instrument_word0(8'd0, 32'd1) & ~(64'h3 << 8) | (64'(STATE_HALTED) << 8),
        64'd1_000_000,
        64'd1,
        '1,
        {32'd1_000_000_000, 16'd1000, 16'd0},
        64'd0,
        64'd0,
        64'd0
    };
    u_load.load_entry(bank, LOAD_INSTRUMENTS, 32'(HALTED_INSTRUMENT), 8, words);
  end
  for (int index = DIRECTED_FIRST; index <= DIRECTED_LAST; index++) begin
    logic [95:0] open_limit = {32'hFFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF};
    int group = index;
    if (index == int'(TIGHT_ACCOUNT) || index == int'(SECOND_TIGHT_ACCOUNT)) begin
      open_limit = 96'd10_000_000;
    end
    if (index == int'(RAISE_ACCOUNT)) open_limit = 96'd30_000_000;
    if (moved && index == int'(MOVED_ACCOUNT)) group = int'(SPARE_ACCOUNT);
    if (moved && index == int'(FOLLOW_ACCOUNT)) group = int'(MOVED_ACCOUNT);
    words = '{
        account_word0(group, index),
        64'd1_000_000,
        '1,
        64'hFFFF_FFFF,
        open_limit[63:0],
        64'(open_limit[95:64]),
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
endtask

// Venues silent, the directed tables active and the wide instrument priced
task automatic directed_begin();
  /*verilator no_inline_task*/
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, 1'b0);
  directed_setup(1'b0);
  wait_cycles(50);
endtask

// A report from every venue in every cycle, staggered by one cycle per venue
task automatic report_flood(input int unsigned per_venue);
  /*verilator no_inline_task*/
  int unsigned number;
  for (int venue = 0; venue < VENUES; venue++) begin
    for (int unsigned index = 0; index < per_venue; index++) begin
      report_after(3'(venue), filler_beats(), venue, number);
    end
  end
endtask

// New orders back to back on one port
task automatic stream_port(input int port, input int unsigned count, input logic [15:0] instrument,
                           input logic [63:0] price);
  /*verilator no_inline_task*/
  for (int unsigned index = 0; index < count; index++) begin
    directed_order_t order = make_order(
        port, 3'(port), instrument, 12'(port), 1'(index % 2), price, 40'd1
    );
    int unsigned number;
    strategy_after(port, new_beats(order), 0, number);
  end
endtask

// One new order in every cycle from the eight ports
task automatic stream_orders(input int unsigned per_port, input logic [15:0] instrument,
                             input logic [63:0] price);
  /*verilator no_inline_task*/
  for (int port = 0; port < PORTS; port++) stream_port(port, per_port, instrument, price);
endtask

// Audit record of the transaction sequenced in a cycle
task automatic audit_at(input longint cycle, output bit found, output audit_record_t record);
  /*verilator no_inline_task*/
  int unsigned waited = 0;
  found = 1'b0;
  while ((directed_audit.size() == 0 || longint'(directed_audit[$].cycle) <= cycle) &&
         waited < AUDIT_WAIT_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  foreach (directed_audit[index]) begin
    if (longint'(directed_audit[index].cycle) == cycle) begin
      record = directed_audit[index];
      found  = 1'b1;
    end
  end
endtask

// New orders sequenced in cycles first and first + 1, the second one seeing the event
task automatic check_edge(input longint first, input logic [7:0] outcome_before,
                          input logic [7:0] outcome_after, input string what);
  /*verilator no_inline_task*/
  audit_record_t records[2];
  for (int index = 0; index < 2; index++) begin
    bit found;
    audit_at(first + longint'(index), found, records[index]);
    if (!found) begin
      directed_fail($sformatf("%s: nothing sequenced in cycle %0d", what, first + longint'(index)));
      return;
    end
    if (records[index].info.kind != TYPE_NEW || records[index].info.source >= SOURCE_REPORT_BASE) begin
      directed_fail($sformatf(
                    "%s: seq %0d in cycle %0d is not a new order",
                    what,
                    records[index].sequence_number,
                    first + longint'(index)
                    ));
      return;
    end
  end
  expect_outcome(records[0], outcome_before, {what, ", cycle c + k - 1"});
  expect_outcome(records[1], outcome_after, {what, ", cycle c + k"});
endtask

// TESTS
// A fill and a replace of one order in adjacent cycles, both ways round
task automatic test_fill_replace_adjacent();
  /*verilator no_inline_task*/
  directed_order_t order;
  logic [63:0] handle;
  audit_record_t fill;
  audit_record_t change;
  audit_record_t record;
  int unsigned fill_number;
  int unsigned change_number;
  directed_begin();

  // FILL FIRST
  // The open limit is 100,000 x M9. The replace to 120 at 10.10 fits only
  // once the fill of 30 has left 70 remaining.
  order = make_order(0, 3'd1, 16'd1, TIGHT_ACCOUNT, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  report_after(order.venue, report_beats(order, TYPE_FILL, handle, 40'd30), 0, fill_number);
  strategy_after(order.port, replace_beats(order, 64'd1010, 40'd120), 0, change_number);
  audit_of(report_source(order.venue), fill_number, fill);
  audit_of(order.port, change_number, change);
  expect_gap(fill, change, 1, "fill then replace");
  expect_outcome(fill, OUTCOME_APPLIED, "fill before replace");
  expect_outcome(change, REASON_ACCEPTED, "replace after fill");
  query_expect(TIGHT_ACCOUNT, 16'd1, exposure(
               1'b1,
               64'd90,
               64'd0,
               64'd30,
               open_of(
                   90_900, M9_CENTS
               ),
               open_of(
                   90_900, M9_CENTS
               ),
               open_of(
                   90_900, M9_CENTS)
               ), "fill then replace");
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), OUTCOME_APPLIED,
                "replace ack", record);
  query_expect(TIGHT_ACCOUNT, 16'd1, exposure(
               1'b1,
               64'd90,
               64'd0,
               64'd30,
               open_of(
                   90_900, M9_CENTS
               ),
               open_of(
                   90_900, M9_CENTS
               ),
               open_of(
                   90_900, M9_CENTS)
               ), "replace acknowledged at 10.10");

  // REPLACE FIRST, SAME LIMIT
  // With 100 remaining the replace would reach 121,200 x M9 and is refused.
  order = make_order(1, 3'd2, 16'd2, SECOND_TIGHT_ACCOUNT, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  strategy_after(order.port, replace_beats(order, 64'd1010, 40'd120), 0, change_number);
  report_after(order.venue, report_beats(order, TYPE_FILL, handle, 40'd30), 1, fill_number);
  audit_of(report_source(order.venue), fill_number, fill);
  audit_of(order.port, change_number, change);
  expect_gap(change, fill, 1, "replace then fill, tight");
  expect_outcome(change, REASON_ACCOUNT_OPEN, "replace before fill, tight");
  expect_outcome(fill, OUTCOME_APPLIED, "fill after refused replace");
  query_expect(SECOND_TIGHT_ACCOUNT, 16'd2, exposure(
               1'b1,
               64'd70,
               64'd0,
               64'd30,
               open_of(
                   70_000, M9_CENTS
               ),
               open_of(
                   70_000, M9_CENTS
               ),
               open_of(
                   70_000, M9_CENTS)
               ), "refused replace then fill");

  // REPLACE FIRST, FILL WHILE PENDING
  // The fill releases 30 at the acknowledged 10.00, not at the pending 10.10.
  order = make_order(2, 3'd3, 16'd3, 12'd3, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  strategy_after(order.port, replace_beats(order, 64'd1010, 40'd120), 0, change_number);
  report_after(order.venue, report_beats(order, TYPE_FILL, handle, 40'd30), 1, fill_number);
  audit_of(report_source(order.venue), fill_number, fill);
  audit_of(order.port, change_number, change);
  expect_gap(change, fill, 1, "replace then fill");
  expect_outcome(change, REASON_ACCEPTED, "replace before fill");
  expect_outcome(fill, OUTCOME_APPLIED, "fill while replace pending");
  query_expect(12'd3, 16'd3, exposure(
               1'b1,
               64'd90,
               64'd0,
               64'd30,
               open_of(
                   91_200, M9_CENTS
               ),
               open_of(
                   91_200, M9_CENTS
               ),
               open_of(
                   91_200, M9_CENTS)
               ), "fill while replace pending");
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), OUTCOME_APPLIED,
                "replace ack after fill", record);
  query_expect(12'd3, 16'd3, exposure(
               1'b1,
               64'd90,
               64'd0,
               64'd30,
               open_of(
                   90_900, M9_CENTS
               ),
               open_of(
                   90_900, M9_CENTS
               ),
               open_of(
                   90_900, M9_CENTS)
               ), "replace acknowledged after fill");
endtask

// A replace in the cycle after the report that settles the previous one
task automatic test_replace_after_ack();
  /*verilator no_inline_task*/
  directed_order_t order;
  logic [63:0] handle;
  audit_record_t answer;
  audit_record_t change;
  audit_record_t record;
  int unsigned answer_number;
  int unsigned change_number;
  directed_begin();

  // ACK, THEN REPLACE
  order = make_order(1, 3'd2, 16'd3, 12'd4, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  send_expect(order.port, replace_beats(order, 64'd1000, 40'd150), REASON_ACCEPTED, "first replace",
              record);
  handle_of(order, handle);
  wait_cycles(30);
  report_after(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), 0, answer_number);
  strategy_after(order.port, replace_beats(order, 64'd990, 40'd160), 0, change_number);
  audit_of(report_source(order.venue), answer_number, answer);
  audit_of(order.port, change_number, change);
  expect_gap(answer, change, 1, "ack then replace");
  expect_outcome(answer, OUTCOME_APPLIED, "replace ack");
  expect_outcome(change, REASON_ACCEPTED, "replace after ack");
  query_expect(12'd4, 16'd3, exposure(
               1'b1,
               64'd160,
               64'd0,
               64'd0,
               open_of(
                   158_400, M9_CENTS
               ),
               open_of(
                   158_400, M9_CENTS
               ),
               open_of(
                   158_400, M9_CENTS)
               ), "second replace pending");
  wait_cycles(30);
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), OUTCOME_APPLIED,
                "second replace ack", record);
  query_expect(12'd4, 16'd3, exposure(
               1'b1,
               64'd160,
               64'd0,
               64'd0,
               open_of(
                   158_400, M9_CENTS
               ),
               open_of(
                   158_400, M9_CENTS
               ),
               open_of(
                   158_400, M9_CENTS)
               ), "second replace acknowledged");

  // REJECT, THEN REPLACE
  order = make_order(2, 3'd4, 16'd5, 12'd5, 1'b1, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  send_expect(order.port, replace_beats(order, 64'd1000, 40'd150), REASON_ACCEPTED,
              "replace to be refused", record);
  wait_cycles(30);
  report_after(order.venue, report_beats(order, TYPE_REPLACE_REJECT, handle, '0), 0, answer_number);
  strategy_after(order.port, replace_beats(order, 64'd1000, 40'd120), 0, change_number);
  audit_of(report_source(order.venue), answer_number, answer);
  audit_of(order.port, change_number, change);
  expect_gap(answer, change, 1, "reject then replace");
  expect_outcome(answer, OUTCOME_APPLIED, "replace reject");
  expect_outcome(change, REASON_ACCEPTED, "replace after reject");
  query_expect(12'd5, 16'd5, exposure(
               1'b1,
               64'd0,
               64'd120,
               64'd0,
               open_of(
                   120_000, M9_CENTS
               ),
               open_of(
                   120_000, M9_CENTS
               ),
               open_of(
                   120_000, M9_CENTS)
               ), "replace after reject pending");
endtask

// Cancels, replaces and duplicates right behind their new order
task automatic chase(input int port, input bit accepted, input logic [7:0] kind, input string what);
  /*verilator no_inline_task*/
  directed_order_t order;
  record_t chaser;
  audit_record_t first;
  audit_record_t second;
  int unsigned first_number;
  int unsigned second_number;
  logic [7:0] first_outcome;
  logic [7:0] second_outcome;
  order = make_order(port, 3'(port), 16'(port), 12'(port), 1'b0, 64'd1000,
                     accepted ? 40'd100 : 40'd1_000_001);
  first_outcome = accepted ? REASON_ACCEPTED : REASON_QUANTITY;
  case (kind)
    TYPE_CANCEL: begin
      chaser = cancel_beats(order);
      second_outcome = accepted ? REASON_ACCEPTED : REASON_UNKNOWN;
    end
    TYPE_REPLACE: begin
      chaser = replace_beats(order, 64'd1000, 40'd120);
      second_outcome = accepted ? REASON_ACCEPTED : REASON_UNKNOWN;
    end
    default: begin
      directed_order_t again = order;
      again.quantity = 40'd50;
      chaser = new_beats(again);
      second_outcome = accepted ? REASON_DUPLICATE : REASON_ACCEPTED;
    end
  endcase

  // Reports hold both records at arbitration until the flood ends
  report_flood(6);
  strategy_after(port, new_beats(order), 10, first_number);
  strategy_after(port, chaser, 10, second_number);
  audit_of(port, first_number, first);
  audit_of(port, second_number, second);
  expect_gap(first, second, 3, what);
  if (second.sequence_number != first.sequence_number + 64'd1) begin
    directed_fail($sformatf(
                  "%s: seq %0d behind seq %0d, not the next record",
                  what,
                  second.sequence_number,
                  first.sequence_number
                  ));
  end
  expect_outcome(first, first_outcome, {what, ", new order"});
  expect_outcome(second, second_outcome, {what, ", chaser"});
endtask

task automatic test_chase_new_order();
  /*verilator no_inline_task*/
  directed_order_t order;
  directed_order_t other;
  directed_order_t again;
  audit_record_t first;
  audit_record_t second;
  audit_record_t third;
  int unsigned first_number;
  int unsigned second_number;
  int unsigned third_number;
  directed_begin();

  // SAME SESSION, NEXT RECORD
  // A port is not granted in the two cycles after its own grant, so the
  // closest a record can follow its new order on one session is 3 cycles.
  host_write(REG_ARB_REPORT_RUN, 32'd255);
  for (int index = 0; index < 6; index++) begin
    logic [7:0] kinds[3] = '{TYPE_CANCEL, TYPE_REPLACE, TYPE_NEW};
    string names[3] = '{"cancel", "replace", "duplicate"};
    chase(index, index < 3, kinds[index%3], $sformatf(
          "%s behind %s order", names[index%3], (index < 3) ? "accepted" : "refused"));
  end
  host_write(REG_ARB_REPORT_RUN, 32'd8);

  // OTHER SESSIONS, NEXT CYCLES
  // The client-ID key holds the session, so the same ID on another session
  // names nothing and is no duplicate.
  order = make_order(6, 3'd6, 16'd6, 12'd6, 1'b0, 64'd1000, 40'd100);
  other = order;
  other.port = 7;
  wait_cycles(50);
  again = order;
  again.port = 0;
  strategy_after(6, new_beats(order), 0, first_number);
  strategy_after(7, cancel_beats(other), 1, second_number);
  strategy_after(0, new_beats(again), 2, third_number);
  audit_of(6, first_number, first);
  audit_of(7, second_number, second);
  audit_of(0, third_number, third);
  expect_gap(first, second, 1, "cancel on another session");
  expect_gap(second, third, 1, "new order on another session");
  expect_outcome(first, REASON_ACCEPTED, "new order before other sessions");
  expect_outcome(second, REASON_UNKNOWN, "cancel of the ID on another session");
  expect_outcome(third, REASON_ACCEPTED, "same ID on another session");
endtask

// Replace accepted, then the order ends before the venue answers it
task automatic test_replace_fill_reject();
  /*verilator no_inline_task*/
  directed_order_t order;
  logic [63:0] handle;
  audit_record_t fill;
  audit_record_t late;
  audit_record_t other;
  audit_record_t record;
  int unsigned fill_number;
  int unsigned late_number;
  int unsigned other_number;
  directed_begin();

  // FULL FILL, THEN THE REJECT
  // The reject of the next cycle comes on another venue: 0x40 shows the
  // order already ended, 0x42 would show it still live.
  order = make_order(2, 3'd3, 16'd4, 12'd4, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  send_expect(order.port, replace_beats(order, 64'd1010, 40'd120), REASON_ACCEPTED,
              "replace before full fill", record);
  query_expect(12'd4, 16'd4, exposure(
               1'b1,
               64'd120,
               64'd0,
               64'd0,
               open_of(
                   121_200, M9_CENTS
               ),
               open_of(
                   121_200, M9_CENTS
               ),
               open_of(
                   121_200, M9_CENTS)
               ), "replace pending");
  report_after(order.venue, report_beats(order, TYPE_FILL, handle, 40'd100), 0, fill_number);
  report_after(order.venue, report_beats(order, TYPE_REPLACE_REJECT, handle, '0), 0, late_number);
  report_after(3'd5, report_beats(order, TYPE_REPLACE_REJECT, handle, '0), 1, other_number);
  audit_of(report_source(order.venue), fill_number, fill);
  audit_of(report_source(order.venue), late_number, late);
  audit_of(report_source(3'd5), other_number, other);
  expect_gap(fill, other, 1, "full fill then reject");
  expect_outcome(fill, OUTCOME_APPLIED, "full fill with replace pending");
  expect_outcome(other, OUTCOME_NO_ORDER, "reject in the next cycle");
  expect_outcome(late, OUTCOME_NO_ORDER, "reject after full fill");
  query_expect(12'd4, 16'd4, exposure(1'b1, 64'd0, 64'd0, 64'd100, '0, '0, '0),
               "full fill with replace pending");

  // CANCELED WITH A REPLACE PENDING
  order = make_order(3, 3'd5, 16'd5, 12'd5, 1'b1, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  send_expect(order.port, replace_beats(order, 64'd1010, 40'd120), REASON_ACCEPTED,
              "replace before cancel", record);
  send_expect(order.port, cancel_beats(order), REASON_ACCEPTED, "cancel with replace pending",
              record);
  report_expect(order.venue, report_beats(order, TYPE_CANCELED, handle, '0), OUTCOME_APPLIED,
                "canceled with replace pending", record);
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), OUTCOME_NO_ORDER,
                "replace ack after canceled", record);
  query_expect(12'd5, 16'd5, exposure(1'b0, '0, '0, '0, '0, '0, '0),
               "canceled with replace pending");

  // REJECTED WITH A REPLACE PENDING
  order = make_order(4, 3'd6, 16'd6, 12'd6, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b0, handle);
  send_expect(order.port, replace_beats(order, 64'd990, 40'd200), REASON_ACCEPTED,
              "replace before rejected", record);
  report_expect(order.venue, report_beats(order, TYPE_REJECTED, handle, '0), OUTCOME_APPLIED,
                "rejected with replace pending", record);
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_REJECT, handle, '0), OUTCOME_NO_ORDER,
                "replace reject after rejected", record);
  query_expect(12'd6, 16'd6, exposure(1'b0, '0, '0, '0, '0, '0, '0),
               "rejected with replace pending");
endtask

// 100 at 20 replaced by 300 at 10, with 50 filled before the ack
task automatic test_replace_ack_raise();
  /*verilator no_inline_task*/
  directed_order_t order;
  directed_order_t probe;
  logic [63:0] handle;
  audit_record_t record;
  directed_begin();

  order = make_order(5, 3'd7, WIDE_INSTRUMENT, RAISE_ACCOUNT, 1'b0, 64'd20, 40'd100);
  place_order(order, 1'b1, handle);
  send_expect(order.port, replace_beats(order, 64'd10, 40'd300), REASON_ACCEPTED,
              "replace to 300 at 10", record);
  query_expect(RAISE_ACCOUNT, WIDE_INSTRUMENT, exposure(
               1'b1,
               64'd300,
               64'd0,
               64'd0,
               open_of(
                   3000, M9_UNITS
               ),
               open_of(
                   3000, M9_UNITS
               ),
               open_of(
                   3000, M9_UNITS)
               ), "replace pending at the open limit");

  // The fill releases 50 at 20, the ack then holds 250 at 10
  report_expect(order.venue, report_beats(order, TYPE_FILL, handle, 40'd50), OUTCOME_APPLIED,
                "fill of 50 at 20", record);
  query_expect(RAISE_ACCOUNT, WIDE_INSTRUMENT, exposure(
               1'b1,
               64'd250,
               64'd0,
               64'd50,
               open_of(
                   2000, M9_UNITS
               ),
               open_of(
                   2000, M9_UNITS
               ),
               open_of(
                   2000, M9_UNITS)
               ), "fill while pending");
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), OUTCOME_APPLIED,
                "ack above what was held", record);
  query_expect(RAISE_ACCOUNT, WIDE_INSTRUMENT, exposure(
               1'b1,
               64'd250,
               64'd0,
               64'd50,
               open_of(
                   2500, M9_UNITS
               ),
               open_of(
                   2500, M9_UNITS
               ),
               open_of(
                   2500, M9_UNITS)
               ), "ack settled at 250 x 10");

  // The limit of 3,000 leaves exactly 500 after the ack
  probe = make_order(5, 3'd7, WIDE_INSTRUMENT, RAISE_ACCOUNT, 1'b0, 64'd501, 40'd1);
  send_expect(probe.port, new_beats(probe), REASON_ACCOUNT_OPEN, "501 over the settled ack",
              record);
  probe = make_order(5, 3'd7, WIDE_INSTRUMENT, RAISE_ACCOUNT, 1'b0, 64'd500, 40'd1);
  send_expect(probe.port, new_beats(probe), REASON_ACCEPTED, "500 up to the limit", record);
  query_expect(RAISE_ACCOUNT, WIDE_INSTRUMENT, exposure(
               1'b1,
               64'd251,
               64'd0,
               64'd50,
               open_of(
                   3000, M9_UNITS
               ),
               open_of(
                   3000, M9_UNITS
               ),
               open_of(
                   3000, M9_UNITS)
               ), "limit filled after the ack");
endtask

// Replace acks that leave nothing remaining after fills
task automatic test_replace_ack_empty();
  /*verilator no_inline_task*/
  directed_order_t order;
  logic [63:0] handle;
  audit_record_t record;
  directed_begin();

  // NEW TOTAL EQUAL TO THE FILLS
  order = make_order(6, 3'd0, 16'd7, 12'd7, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  send_expect(order.port, replace_beats(order, 64'd1000, 40'd60), REASON_ACCEPTED,
              "replace down to 60", record);
  report_expect(order.venue, report_beats(order, TYPE_FILL, handle, 40'd40), OUTCOME_APPLIED,
                "fill of 40", record);
  report_expect(order.venue, report_beats(order, TYPE_FILL, handle, 40'd20), OUTCOME_APPLIED,
                "fill of 20", record);
  query_expect(12'd7, 16'd7, exposure(
               1'b1,
               64'd40,
               64'd0,
               64'd60,
               open_of(
                   40_000, M9_CENTS
               ),
               open_of(
                   40_000, M9_CENTS
               ),
               open_of(
                   40_000, M9_CENTS)
               ), "40 left before the ack");
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), OUTCOME_APPLIED,
                "ack with nothing remaining", record);
  query_expect(12'd7, 16'd7, exposure(1'b1, 64'd0, 64'd0, 64'd60, '0, '0, '0),
               "ack ended the order");
  send_expect(order.port, cancel_beats(order), REASON_UNKNOWN, "cancel after the order ended",
              record);
  report_expect(order.venue, report_beats(order, TYPE_FILL, handle, 40'd1), OUTCOME_NO_ORDER,
                "fill on the freed slot", record);

  // NEW TOTAL BELOW THE FILLS
  order = make_order(7, 3'd1, 16'd8, 12'd8, 1'b1, 64'd1000, 40'd100);
  place_order(order, 1'b0, handle);
  send_expect(order.port, replace_beats(order, 64'd1005, 40'd50), REASON_ACCEPTED,
              "replace down to 50", record);
  report_expect(order.venue, report_beats(order, TYPE_FILL, handle, 40'd60), OUTCOME_APPLIED,
                "fill of 60", record);
  query_expect(12'd8, 16'd8, exposure(
               1'b1,
               64'd0,
               64'd40,
               -64'sd60,
               open_of(
                   40_000, M9_CENTS
               ),
               open_of(
                   40_000, M9_CENTS
               ),
               open_of(
                   40_000, M9_CENTS)
               ), "40 left, new total below the fills");
  report_expect(order.venue, report_beats(order, TYPE_REPLACE_ACK, handle, '0), OUTCOME_APPLIED,
                "ack below the fills", record);
  query_expect(12'd8, 16'd8, exposure(1'b1, 64'd0, 64'd0, -64'sd60, '0, '0, '0),
               "ack below the fills ended the order");
endtask

// A refused duplicate between an order and its cancel or replace
task automatic test_duplicate_between();
  /*verilator no_inline_task*/
  directed_order_t order;
  directed_order_t twin;
  logic [63:0] handle;
  logic [63:0] sent;
  audit_record_t records[3];
  int unsigned numbers[3];
  directed_begin();

  // NEW, DUPLICATE, CANCEL BACK TO BACK
  order = make_order(0, 3'd2, 16'd9, 12'd9, 1'b0, 64'd1000, 40'd100);
  twin = order;
  twin.price = 64'd1005;
  twin.quantity = 40'd50;
  strategy_after(0, new_beats(order), 0, numbers[0]);
  strategy_after(0, new_beats(twin), 0, numbers[1]);
  strategy_after(0, cancel_beats(order), 0, numbers[2]);
  for (int index = 0; index < 3; index++) audit_of(0, numbers[index], records[index]);
  expect_outcome(records[0], REASON_ACCEPTED, "order before duplicate");
  expect_outcome(records[1], REASON_DUPLICATE, "duplicate");
  expect_outcome(records[2], REASON_ACCEPTED, "cancel behind duplicate");
  handle_of(order, handle);
  venue_handle_of(records[2].sequence_number, sent);
  if (sent !== handle)
    directed_fail($sformatf("cancel sent handle %h, order has %h", sent, handle));
  query_expect(12'd9, 16'd9, exposure(
               1'b1,
               64'd100,
               64'd0,
               64'd0,
               open_of(
                   100_000, M9_CENTS
               ),
               open_of(
                   100_000, M9_CENTS
               ),
               open_of(
                   100_000, M9_CENTS)
               ), "duplicate changed nothing");
  report_expect(order.venue, report_beats(order, TYPE_CANCELED, handle, '0), OUTCOME_APPLIED,
                "canceled", records[0]);
  query_expect(12'd9, 16'd9, exposure(1'b0, '0, '0, '0, '0, '0, '0), "canceled after duplicate");

  // NEW, DUPLICATE, REPLACE BACK TO BACK
  // The replace to 120 adds 20 to the order's 100, not to the duplicate's 300.
  order = make_order(1, 3'd3, 16'd10, 12'd10, 1'b0, 64'd1000, 40'd100);
  twin = order;
  twin.price = 64'd990;
  twin.quantity = 40'd300;
  strategy_after(1, new_beats(order), 0, numbers[0]);
  strategy_after(1, new_beats(twin), 0, numbers[1]);
  strategy_after(1, replace_beats(order, 64'd1000, 40'd120), 0, numbers[2]);
  for (int index = 0; index < 3; index++) audit_of(1, numbers[index], records[index]);
  expect_outcome(records[0], REASON_ACCEPTED, "order before duplicate");
  expect_outcome(records[1], REASON_DUPLICATE, "duplicate");
  expect_outcome(records[2], REASON_ACCEPTED, "replace behind duplicate");
  handle_of(order, handle);
  venue_handle_of(records[2].sequence_number, sent);
  if (sent !== handle)
    directed_fail($sformatf("replace sent handle %h, order has %h", sent, handle));
  query_expect(12'd10, 16'd10, exposure(
               1'b1,
               64'd120,
               64'd0,
               64'd0,
               open_of(
                   120_000, M9_CENTS
               ),
               open_of(
                   120_000, M9_CENTS
               ),
               open_of(
                   120_000, M9_CENTS)
               ), "replace after duplicate");

  // DUPLICATE OF A SETTLED ORDER
  order = make_order(2, 3'd4, 16'd11, 12'd11, 1'b1, 64'd1000, 40'd10);
  twin = order;
  twin.quantity = 40'd10;
  place_order(order, 1'b1, handle);
  send_expect(2, new_beats(twin), REASON_DUPLICATE, "duplicate of a settled order", records[0]);
  send_expect(2, cancel_beats(order), REASON_ACCEPTED, "cancel after duplicate", records[0]);
endtask

// The venue refuses a cancel, the strategy cancels again
task automatic test_venue_cancel_reject();
  /*verilator no_inline_task*/
  directed_order_t order;
  logic [63:0] handle;
  audit_record_t answer;
  audit_record_t again;
  audit_record_t record;
  int unsigned answer_number;
  int unsigned again_number;
  directed_begin();

  order = make_order(2, 3'd4, 16'd11, 12'd11, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  report_expect(order.venue, report_beats(order, TYPE_CANCEL_REJECT, handle, '0),
                OUTCOME_NOT_PENDING, "cancel reject with no cancel", record);
  send_expect(order.port, cancel_beats(order), REASON_ACCEPTED, "first cancel", record);
  send_expect(order.port, replace_beats(order, 64'd1000, 40'd120), REASON_CANCEL_PENDING,
              "replace while cancel pending", record);
  send_expect(order.port, cancel_beats(order), REASON_CANCEL_PENDING, "cancel while pending",
              record);
  wait_cycles(30);

  // Cancel reject, then the second cancel in the next cycle
  report_after(order.venue, report_beats(order, TYPE_CANCEL_REJECT, handle, '0), 0, answer_number);
  strategy_after(order.port, cancel_beats(order), 0, again_number);
  audit_of(report_source(order.venue), answer_number, answer);
  audit_of(order.port, again_number, again);
  expect_gap(answer, again, 1, "cancel reject then cancel");
  expect_outcome(answer, OUTCOME_APPLIED, "cancel reject");
  expect_outcome(again, REASON_ACCEPTED, "second cancel");
  query_expect(12'd11, 16'd11, exposure(
               1'b1,
               64'd100,
               64'd0,
               64'd0,
               open_of(
                   100_000, M9_CENTS
               ),
               open_of(
                   100_000, M9_CENTS
               ),
               open_of(
                   100_000, M9_CENTS)
               ), "order live after cancel reject");
  report_expect(order.venue, report_beats(order, TYPE_CANCELED, handle, '0), OUTCOME_APPLIED,
                "canceled after second cancel", record);
  query_expect(12'd11, 16'd11, exposure(1'b0, '0, '0, '0, '0, '0, '0), "canceled");
endtask

// EPOCH changed while orders are live
task automatic test_old_epoch();
  /*verilator no_inline_task*/
  directed_order_t older;
  directed_order_t newer;
  logic [63:0] old_handle;
  logic [63:0] new_handle;
  logic [63:0] sent;
  audit_record_t record;
  directed_begin();

  older = make_order(3, 3'd5, 16'd12, 12'd12, 1'b0, 64'd1000, 40'd100);
  place_order(older, 1'b1, old_handle);
  if (old_handle[63:48] != 16'd0) directed_fail("first handle not in epoch 0");
  host_write(REG_EPOCH, 32'd5);
  directed_epoch = 16'd5;

  newer = make_order(4, 3'd5, 16'd12, 12'd12, 1'b0, 64'd1000, 40'd50);
  place_order(newer, 1'b1, new_handle);
  if (new_handle[63:48] != 16'd5) begin
    directed_fail($sformatf("handle %h after EPOCH 5", new_handle));
  end

  // Reports compare the handle's epoch only with EPOCH
  report_expect(older.venue, report_beats(older, TYPE_FILL, old_handle, 40'd10), OUTCOME_OLD_EPOCH,
                "fill on an old handle", record);
  query_expect(12'd12, 16'd12, exposure(
               1'b1,
               64'd150,
               64'd0,
               64'd0,
               open_of(
                   150_000, M9_CENTS
               ),
               open_of(
                   150_000, M9_CENTS
               ),
               open_of(
                   150_000, M9_CENTS)
               ), "old handle changed nothing");
  report_expect(newer.venue, report_beats(newer, TYPE_FILL, new_handle, 40'd10), OUTCOME_APPLIED,
                "fill on a new handle", record);
  report_expect(older.venue, report_beats(older, TYPE_FILL, with_epoch(old_handle, 16'd5), 40'd10),
                OUTCOME_APPLIED, "fill on an old slot in the new epoch", record);
  query_expect(12'd12, 16'd12, exposure(
               1'b1,
               64'd130,
               64'd0,
               64'd20,
               open_of(
                   130_000, M9_CENTS
               ),
               open_of(
                   130_000, M9_CENTS
               ),
               open_of(
                   130_000, M9_CENTS)
               ), "fills in the new epoch");

  // The venue cancel of the older order still carries its own handle
  send_expect(older.port, cancel_beats(older), REASON_ACCEPTED, "cancel of the older order",
              record);
  venue_handle_of(record.sequence_number, sent);
  if (sent !== old_handle)
    directed_fail($sformatf("cancel sent %h, order has %h", sent, old_handle));
  report_expect(older.venue, report_beats(older, TYPE_CANCELED, old_handle, '0), OUTCOME_OLD_EPOCH,
                "canceled on an old handle", record);
  report_expect(older.venue, report_beats(older, TYPE_CANCELED, with_epoch(old_handle, 16'd5), '0),
                OUTCOME_APPLIED, "canceled in the new epoch", record);
  query_expect(12'd12, 16'd12, exposure(
               1'b1,
               64'd40,
               64'd0,
               64'd20,
               open_of(
                   40_000, M9_CENTS
               ),
               open_of(
                   40_000, M9_CENTS
               ),
               open_of(
                   40_000, M9_CENTS)
               ), "older order ended");
endtask

// Commits between orders streaming at one per cycle
task automatic test_commit_between();
  /*verilator no_inline_task*/
  directed_order_t order;
  logic [63:0] handle;
  logic [63:0] commit_sequence;
  audit_record_t record;
  bit old_bank;
  bit new_bank;
  logic [63:0] group_words[$];
  longint commit_cycle;
  longint previous_commit;
  longint last_cycle;
  int unsigned seen_in_window;
  directed_begin();

  // ORDER ACCEPTED IN GROUP 34
  order = make_order(0, 3'd0, 16'd15, MOVED_ACCOUNT, 1'b0, 64'd1000, 40'd100);
  place_order(order, 1'b1, handle);
  directed_setup(1'b1);
  old_bank = !shadow_bank;
  new_bank = shadow_bank;
  group_words = '{64'd1_000_000, '1, 64'hFFFF_FFFF, '1, 64'hFFFF_FFFF, 64'd0, 64'd0, 64'd0};
  wait_cycles(20);

  // COMMIT WHILE EVERY CYCLE SEQUENCES AN ORDER
  stream_orders(24, HALTED_INSTRUMENT, 64'd1000);
  wait_cycles(90);
  previous_commit = directed_write_cycle[REG_COMMIT];
  void'(host_queue(1'b1, REG_COMMIT, 32'd1));
  while (directed_write_cycle[REG_COMMIT] == previous_commit) @(posedge clk);

  // A shadow write presented right after the commit is held
  u_load.load_entry(!new_bank, LOAD_GROUPS, 20, 8, group_words);
  shadow_bank  = !new_bank;
  commit_cycle = directed_write_cycle[REG_COMMIT];
  if (directed_load_awvalid_cycle > commit_cycle + 12) begin
    directed_fail($sformatf("shadow write presented only in cycle %0d", directed_load_awvalid_cycle
                  ));
  end
  if (directed_load_aw_cycle != commit_cycle + 13) begin
    directed_fail($sformatf(
                  "commit taken in cycle %0d, held shadow write accepted in cycle %0d",
                  commit_cycle,
                  directed_load_aw_cycle
                  ));
  end

  // One record in every cycle around the switch, new bank from c + 2
  wait_cycles(100);
  seen_in_window = 0;
  last_cycle = -1;
  foreach (directed_audit[index]) begin
    automatic audit_record_t item = directed_audit[index];
    automatic longint cycle = longint'(item.cycle);
    if (cycle < commit_cycle - 8 || cycle > commit_cycle + 12) continue;
    seen_in_window++;
    if (last_cycle >= 0 && cycle != last_cycle + 1) begin
      directed_fail($sformatf("no transaction sequenced in cycle %0d", last_cycle + 1));
    end
    last_cycle = cycle;
    if (item.info.bank != ((cycle >= commit_cycle + 2) ? new_bank : old_bank)) begin
      directed_fail($sformatf(
                    "seq %0d in cycle %0d has bank %0d, commit taken in cycle %0d",
                    item.sequence_number,
                    cycle,
                    item.info.bank,
                    commit_cycle
                    ));
    end
    if (item.info.kind == TYPE_NEW && item.info.source < SOURCE_REPORT_BASE) begin
      expect_outcome(item, (cycle >= commit_cycle + 2) ? REASON_INSTRUMENT_STATE : REASON_ACCEPTED,
                     "order on an instrument halted by the commit");
    end
    if (cycle == commit_cycle + 2) record = item;
  end
  if (seen_in_window != 21)
    directed_fail($sformatf("%0d records around the commit", seen_in_window));
  host_read(REG_COMMIT_SEQ, commit_sequence[31:0]);
  host_read(REG_COMMIT_SEQ + 12'd4, commit_sequence[63:32]);
  if (commit_sequence != record.sequence_number) begin
    directed_fail($sformatf(
                  "COMMIT_SEQ %0d, first transaction of the new bank is %0d",
                  commit_sequence,
                  record.sequence_number
                  ));
  end

  // RELEASE FROM THE GROUP OF THE ACCEPT
  // Account 34 is now in group 35, and account 36 in group 34.
  query_expect(
      MOVED_ACCOUNT, 16'd15, exposure(
      1'b1, 64'd100, 64'd0, 64'd0, open_of(100_000, M9_CENTS), '0, open_of(100_000, M9_CENTS)),
      "moved account, group of the new bank");
  query_expect(FOLLOW_ACCOUNT, 16'd15, exposure(1'b0, '0, '0, '0, '0, open_of(100_000, M9_CENTS), '0
               ), "group of the accept");
  send_expect(order.port, replace_beats(order, 64'd1000, 40'd120), REASON_ACCEPTED,
              "replace after the move", record);
  report_expect(order.venue, report_beats(order, TYPE_FILL, handle, 40'd30), OUTCOME_APPLIED,
                "fill after the move", record);
  query_expect(FOLLOW_ACCOUNT, 16'd15, exposure(1'b0, '0, '0, '0, '0, open_of(90_000, M9_CENTS), '0
               ), "replace and fill in the group of the accept");
  send_expect(order.port, cancel_beats(order), REASON_ACCEPTED, "cancel after the move", record);
  report_expect(order.venue, report_beats(order, TYPE_CANCELED, handle, '0), OUTCOME_APPLIED,
                "canceled after the move", record);
  query_expect(FOLLOW_ACCOUNT, 16'd15, exposure(1'b0, '0, '0, '0, '0, '0, '0),
               "released from the group of the accept");
  query_expect(MOVED_ACCOUNT, 16'd15, exposure(1'b1, 64'd0, 64'd0, 64'd30, '0, '0, '0),
               "moved account released");
endtask

// Outside events placed between transactions of adjacent cycles
task automatic edge_settle();
  /*verilator no_inline_task*/
  senders_idle();
  wait_cycles(60);
endtask

task automatic edge_register(input logic [11:0] address, input logic [31:0] data,
                             input longint offset, input logic [7:0] outcome_before,
                             input logic [7:0] outcome_after, input string what);
  /*verilator no_inline_task*/
  stream_orders(12, 16'd1, 64'd1000);
  wait_cycles(40);
  host_write(address, data);
  check_edge(directed_write_cycle[address] + offset - 1, outcome_before, outcome_after, what);
endtask

task automatic edge_links(input bit strategy, input logic [7:0] links,
                          input logic [7:0] outcome_before, input logic [7:0] outcome_after,
                          input string what);
  /*verilator no_inline_task*/
  stream_orders(12, 16'd1, 64'd1000);
  wait_cycles(40);
  if (strategy) strategy_link_up <= links;
  else venue_link_up <= links;
  wait_cycles(2);
  check_edge((strategy ? directed_strategy_link_cycle : directed_venue_link_cycle) - 20,
             outcome_before, outcome_after, what);
endtask

task automatic edge_feed(input logic [63:0] price, input logic [7:0] outcome_before,
                         input logic [7:0] outcome_after, input string what);
  /*verilator no_inline_task*/
  stream_orders(12, 16'd9, 64'd1000);
  wait_cycles(40);
  u_feed.update(16'd9, price);
  check_edge(directed_feed_cycle + 1, outcome_before, outcome_after, what);
endtask

task automatic edge_epoch(input logic [15:0] epoch);
  /*verilator no_inline_task*/
  logic [15:0] previous = directed_epoch;
  logic [63:0] handles[2];
  bit found;
  audit_record_t records[2];
  longint cycle;
  stream_orders(12, 16'd1, 64'd1000);
  wait_cycles(40);
  host_write(REG_EPOCH, 32'(epoch));
  directed_epoch = epoch;
  cycle = directed_write_cycle[REG_EPOCH];
  check_edge(cycle + 1, REASON_ACCEPTED, REASON_ACCEPTED, "EPOCH");
  for (int index = 0; index < 2; index++) begin
    audit_at(cycle + 1 + longint'(index), found, records[index]);
    venue_handle_of(records[index].sequence_number, handles[index]);
  end
  if (handles[0][63:48] != previous || handles[1][63:48] != epoch) begin
    directed_fail(
        $sformatf(
        "EPOCH %0d written in cycle %0d: handles %h and %h", epoch, cycle, handles[0], handles[1]));
  end
endtask

// A session's burst cut to 1 while its tokens run far ahead
task automatic edge_session_rate();
  /*verilator no_inline_task*/
  longint written[PORTS];
  int unsigned exact_before = 0;
  int unsigned exact_after = 0;
  for (int port = 0; port < PORTS; port++) begin
    host_write(REG_SESSION_RATE + 12'(8 * port), 32'd1_000_000);
    host_write(REG_SESSION_RATE + 12'(8 * port + 4), 32'd65535);
  end
  stream_orders(40, 16'd1, 64'd1000);
  wait_cycles(20);
  for (int port = 0; port < PORTS; port++) begin
    wait_cycles(10 + port);
    host_write(REG_SESSION_RATE + 12'(8 * port + 4), 32'd1);
    written[port] = directed_write_cycle[REG_SESSION_RATE+12'(8*port+4)];
  end
  senders_idle();
  wait_cycles(40);

  // Per session: the last order before c + 2 conforms, the first from c + 2 does not
  for (int port = 0; port < PORTS; port++) begin
    audit_record_t last_conforming;
    audit_record_t first_limited;
    bit have_before = 1'b0;
    bit have_after = 1'b0;
    foreach (directed_audit_of[port][index]) begin
      automatic audit_record_t item = directed_audit_of[port][index];
      if (longint'(item.cycle) <= written[port] + 1) begin
        last_conforming = item;
        have_before = 1'b1;
      end else if (!have_after) begin
        first_limited = item;
        have_after = 1'b1;
      end
    end
    if (!have_before || !have_after) begin
      directed_fail($sformatf("session %0d: no orders around its rate write", port));
      continue;
    end
    expect_outcome(last_conforming, REASON_ACCEPTED, $sformatf(
                   "session %0d before its burst write", port));
    expect_outcome(first_limited, REASON_RATE, $sformatf("session %0d after its burst write", port
                   ));
    if (longint'(last_conforming.cycle) == written[port] + 1) exact_before++;
    if (longint'(first_limited.cycle) == written[port] + 2) exact_after++;
  end
  // Every session is granted at most every third cycle, so each edge is met
  // exactly by some sessions only.
  if (exact_before == 0 || exact_after == 0) begin
    directed_fail($sformatf(
                  "session rate: %0d sessions in c + 1, %0d in c + 2", exact_before, exact_after));
  end
  for (int port = 0; port < PORTS; port++) begin
    host_write(REG_SESSION_RATE + 12'(8 * port), 32'd0);
    host_write(REG_SESSION_RATE + 12'(8 * port + 4), 32'd0);
  end
endtask

// The clear lets exactly one order through, whose own claim fails closed again
task automatic edge_fail_closed();
  /*verilator no_inline_task*/
  bit found;
  audit_record_t record;
  longint cycle;
  logic [31:0] value;
  host_write(REG_RING_LOW_WATER, 32'hFFFF_FFFF);
  stream_orders(12, 16'd1, 64'd1000);
  wait_cycles(40);
  host_write(REG_FAIL_CLOSED, 32'd1);
  cycle = directed_write_cycle[REG_FAIL_CLOSED];
  check_edge(cycle + 1, REASON_FAIL_CLOSED, REASON_ACCEPTED, "FAIL_CLOSED clear");
  audit_at(cycle + 3, found, record);
  if (!found) directed_fail("nothing sequenced two cycles after the clear");
  else expect_outcome(record, REASON_FAIL_CLOSED, "order after the reopening claim");
  senders_idle();
  wait_cycles(50);
  host_write(REG_RING_LOW_WATER, 32'd0);
  host_write(REG_FAIL_CLOSED, 32'd1);
  wait_cycles(10);
  host_read(REG_FAIL_CLOSED, value);
  if (value[0]) directed_fail("still fail-closed with the low-water mark at 0");
endtask

// RING_CONSUMER moved so that the ring is nearly full from its sequence point
task automatic edge_ring_consumer();
  /*verilator no_inline_task*/
  logic [31:0] producer;
  longint cycle;
  host_read(REG_RING_PRODUCER, producer);
  host_write(REG_RING_LOW_WATER, 32'd1000);
  stream_orders(12, 16'd1, 64'd1000);
  wait_cycles(40);
  host_write(REG_RING_CONSUMER, producer + 32'd200 - 32'd65536);
  cycle = directed_write_cycle[REG_RING_CONSUMER];

  // The claim in c + 1 still sees room, so the order in c + 2 is accepted.
  // Its own claim sees about 170 free records, below the low-water mark.
  check_edge(cycle + 2, REASON_ACCEPTED, REASON_FAIL_CLOSED, "RING_CONSUMER");
  senders_idle();
  wait_cycles(50);
  host_write(REG_RING_CONSUMER, 32'd0);
  host_write(REG_RING_LOW_WATER, 32'd0);
  host_write(REG_FAIL_CLOSED, 32'd1);
endtask

task automatic test_event_edges();
  /*verilator no_inline_task*/
  directed_begin();

  // EVENTS AT K = -19
  for (int index = 0; index < 4; index++) begin
    logic [11:0] addresses[4] = '{REG_KILL, REG_KILL, REG_CONTROL, REG_CONTROL};
    logic [31:0] values[4] = '{32'h0001_0000, 32'h0000_0000, 32'd0, 32'd1};
    logic [7:0] reasons[4] = '{REASON_KILL, REASON_KILL, REASON_GATE_CLOSED, REASON_GATE_CLOSED};
    string names[4] = '{"KILL set", "KILL clear", "CONTROL close", "CONTROL open"};
    logic [7:0] seen_before = (index % 2 == 0) ? REASON_ACCEPTED : reasons[index];
    logic [7:0] seen_after = (index % 2 == 0) ? reasons[index] : REASON_ACCEPTED;
    edge_register(addresses[index], values[index], -19, seen_before, seen_after, names[index]);
    edge_settle();
  end
  for (int index = 0; index < 4; index++) begin
    bit strategy = index < 2;
    logic [7:0] reason = strategy ? REASON_KILL : REASON_VENUE_DOWN;
    bit down = index % 2 == 0;
    edge_links(strategy, down ? 8'h00 : 8'hFF, down ? REASON_ACCEPTED : reason,
               down ? reason : REASON_ACCEPTED, $sformatf(
               "%s links %s", strategy ? "strategy" : "venue", down ? "down" : "up"));
    edge_settle();
  end

  // EVENTS AT K = +2
  for (int index = 0; index < 2; index++) begin
    edge_feed((index == 0) ? 64'd2000 : 64'd1000, (index == 0) ? REASON_ACCEPTED : REASON_COLLAR,
              (index == 0) ? REASON_COLLAR : REASON_ACCEPTED,
              (index == 0) ? "feed update out of the collar" : "feed update back");
    edge_settle();
  end
  for (int index = 0; index < 2; index++) begin
    edge_epoch((index == 0) ? 16'd7 : 16'd0);
    edge_settle();
  end
  edge_session_rate();
  edge_settle();
  edge_fail_closed();
  edge_settle();
  edge_ring_consumer();
endtask
