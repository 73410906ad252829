// Tests of the stated targets, named corner cases and resets of wptr_top_tb.

localparam int unsigned TARGET_LATENCY_LIMIT = 28;
localparam int unsigned TARGET_KILL_BOUND = 4;
localparam int unsigned TARGET_DECISION_STAGE = 21;
localparam int unsigned TARGET_SOURCES = 16;
localparam logic [63:0] TARGET_WIDE_REFERENCE = 64'd1_000_000;

typedef struct {
  logic [7:0]  tick_table;
  logic [1:0]  state;
  logic [7:0]  venue_mask;
  logic [4:0]  exponent;
  logic [31:0] multiplier;
  logic [39:0] max_quantity;
  logic [63:0] lot_inverse;
  logic [63:0] lot_bound;
  logic [5:0]  lot_shift;
  logic [15:0] collar_bp;
  logic [31:0] stale_threshold;
  logic [63:0] collar_min_width;
} target_instrument_t;

typedef struct {
  logic [9:0]  group;
  logic [7:0]  firm;
  logic [7:0]  session_mask;
  logic [39:0] max_quantity;
  logic [95:0] max_notional;
  logic [95:0] open_limit;
  logic [63:0] long_limit;
  logic [63:0] short_limit;
} target_account_t;

typedef struct {
  longint cycle;
  logic [31:0] data;
} target_write_t;

typedef struct {
  longint cycle;
  logic [7:0] links;
} target_link_t;

// AUDIT, INGRESS AND EVENT MONITORS
audit_record_t target_audit[logic [63:0]];
audit_record_t target_audit_of[32][$];  // audit records of each source in sequence order
longint target_ingress_done[TARGET_SOURCES][$];  // cycle in which each record of a source ended
int unsigned target_ingress_beats[TARGET_SOURCES];
bit target_ingress_discard[TARGET_SOURCES];
ingress_record_t target_sent[PORTS][$];  // records sent by these tests, per port
target_write_t target_kill_writes[$];
longint target_commit_writes[$];
target_link_t target_link_events[$];
logic [7:0] target_link_seen;
longint target_feed_cycle;
logic [63:0] target_feed_ptp;

function automatic void target_ingress_step(input int source, input bit beat, input bit last);
  if (!beat) return;
  if (target_ingress_discard[source]) begin
    if (last) target_ingress_discard[source] = 1'b0;
    return;
  end
  target_ingress_beats[source]++;
  if (last || target_ingress_beats[source] == 8) begin
    target_ingress_done[source].push_back(longint'(cycle_now));
    target_ingress_discard[source] = !last;
    target_ingress_beats[source]   = 0;
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int source = 0; source < TARGET_SOURCES; source++) begin
      target_ingress_beats[source]   = 0;
      target_ingress_discard[source] = 1'b0;
    end
  end else begin
    if (m_axi_audit_wvalid && m_axi_audit_wready) begin
      for (int half = 0; half < 2; half++) begin
        if (m_axi_audit_wstrb[32*half+:32] == '1) begin
          automatic audit_record_t record = m_axi_audit_wdata[256*half+:256];
          target_audit[record.sequence_number] = record;
          target_audit_of[record.info.source].push_back(record);
        end
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      target_ingress_step(port, s_strategy_tvalid[port] && s_strategy_tready[port],
                          s_strategy_tlast[port]);
    end
    for (int venue = 0; venue < VENUES; venue++) begin
      target_ingress_step(PORTS + venue, s_report_tvalid[venue] && s_report_tready[venue],
                          s_report_tlast[venue]);
    end
    if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
      if (s_axil_awaddr == REG_KILL)
        target_kill_writes.push_back('{longint'(cycle_now), s_axil_wdata});
      if (s_axil_awaddr == REG_COMMIT && s_axil_wdata[0])
        target_commit_writes.push_back(longint'(cycle_now));
    end
    if (feed_valid && feed_ready) begin
      target_feed_cycle = longint'(cycle_now);
      target_feed_ptp   = ptp_time;
    end
    if (edges_high == 2'd2 && strategy_link_up != target_link_seen) begin
      target_link_events.push_back('{longint'(cycle_now), strategy_link_up});
    end
  end
  target_link_seen <= strategy_link_up;
end

task automatic target_clear_monitors();
  /*verilator no_inline_task*/
  target_audit.delete();
  for (int source = 0; source < 32; source++) target_audit_of[source].delete();
  for (int source = 0; source < TARGET_SOURCES; source++) target_ingress_done[source].delete();
  for (int port = 0; port < PORTS; port++) target_sent[port].delete();
  target_kill_writes.delete();
  target_commit_writes.delete();
  target_link_events.delete();
endtask

// RECORD SENDERS
// Every record of these tests leaves through one process per port. A task
// call is expanded at each call site in the compiled testbench, and the
// expanded copies of the port tasks made the build run out of memory.
ingress_record_t target_send_queue[TARGET_SOURCES][$];
int unsigned target_send_posted[TARGET_SOURCES];
int unsigned target_send_finished[TARGET_SOURCES];

initial begin : target_strategy_sender_0
  forever begin
    if (target_send_queue[0].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[0].u_strategy.u_source.send_record(target_send_queue[0][0].beats);
      void'(target_send_queue[0].pop_front());
      target_send_finished[0]++;
    end
  end
end

initial begin : target_strategy_sender_1
  forever begin
    if (target_send_queue[1].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[1].u_strategy.u_source.send_record(target_send_queue[1][0].beats);
      void'(target_send_queue[1].pop_front());
      target_send_finished[1]++;
    end
  end
end

initial begin : target_strategy_sender_2
  forever begin
    if (target_send_queue[2].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[2].u_strategy.u_source.send_record(target_send_queue[2][0].beats);
      void'(target_send_queue[2].pop_front());
      target_send_finished[2]++;
    end
  end
end

initial begin : target_strategy_sender_3
  forever begin
    if (target_send_queue[3].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[3].u_strategy.u_source.send_record(target_send_queue[3][0].beats);
      void'(target_send_queue[3].pop_front());
      target_send_finished[3]++;
    end
  end
end

initial begin : target_strategy_sender_4
  forever begin
    if (target_send_queue[4].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[4].u_strategy.u_source.send_record(target_send_queue[4][0].beats);
      void'(target_send_queue[4].pop_front());
      target_send_finished[4]++;
    end
  end
end

initial begin : target_strategy_sender_5
  forever begin
    if (target_send_queue[5].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[5].u_strategy.u_source.send_record(target_send_queue[5][0].beats);
      void'(target_send_queue[5].pop_front());
      target_send_finished[5]++;
    end
  end
end

initial begin : target_strategy_sender_6
  forever begin
    if (target_send_queue[6].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[6].u_strategy.u_source.send_record(target_send_queue[6][0].beats);
      void'(target_send_queue[6].pop_front());
      target_send_finished[6]++;
    end
  end
end

initial begin : target_strategy_sender_7
  forever begin
    if (target_send_queue[7].size() == 0) begin
      @(negedge clk);
    end else begin
      g_strategy[7].u_strategy.u_source.send_record(target_send_queue[7][0].beats);
      void'(target_send_queue[7].pop_front());
      target_send_finished[7]++;
    end
  end
end

initial begin : target_report_sender_0
  forever begin
    if (target_send_queue[8].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[0].u_venue.u_source.send_record(target_send_queue[8][0].beats);
      void'(target_send_queue[8].pop_front());
      target_send_finished[8]++;
    end
  end
end

initial begin : target_report_sender_1
  forever begin
    if (target_send_queue[9].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[1].u_venue.u_source.send_record(target_send_queue[9][0].beats);
      void'(target_send_queue[9].pop_front());
      target_send_finished[9]++;
    end
  end
end

initial begin : target_report_sender_2
  forever begin
    if (target_send_queue[10].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[2].u_venue.u_source.send_record(target_send_queue[10][0].beats);
      void'(target_send_queue[10].pop_front());
      target_send_finished[10]++;
    end
  end
end

initial begin : target_report_sender_3
  forever begin
    if (target_send_queue[11].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[3].u_venue.u_source.send_record(target_send_queue[11][0].beats);
      void'(target_send_queue[11].pop_front());
      target_send_finished[11]++;
    end
  end
end

initial begin : target_report_sender_4
  forever begin
    if (target_send_queue[12].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[4].u_venue.u_source.send_record(target_send_queue[12][0].beats);
      void'(target_send_queue[12].pop_front());
      target_send_finished[12]++;
    end
  end
end

initial begin : target_report_sender_5
  forever begin
    if (target_send_queue[13].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[5].u_venue.u_source.send_record(target_send_queue[13][0].beats);
      void'(target_send_queue[13].pop_front());
      target_send_finished[13]++;
    end
  end
end

initial begin : target_report_sender_6
  forever begin
    if (target_send_queue[14].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[6].u_venue.u_source.send_record(target_send_queue[14][0].beats);
      void'(target_send_queue[14].pop_front());
      target_send_finished[14]++;
    end
  end
end

initial begin : target_report_sender_7
  forever begin
    if (target_send_queue[15].size() == 0) begin
      @(negedge clk);
    end else begin
      g_venue[7].u_venue.u_source.send_record(target_send_queue[15][0].beats);
      void'(target_send_queue[15].pop_front());
      target_send_finished[15]++;
    end
  end
end

// Records queued back to back leave without a gap between them
task automatic target_send(input int source, input ingress_record_t record, input bit wait_done);
  /*verilator no_inline_task*/
  int unsigned ticket = target_send_posted[source]++;
  target_send_queue[source].push_back(record);
  if (!wait_done) return;
  while (target_send_finished[source] <= ticket) @(negedge clk);
endtask

task automatic target_strategy_send(input int port, input ingress_record_t record);
  /*verilator no_inline_task*/
  target_sent[port].push_back(record);
  target_send(port, record, 1'b1);
endtask

task automatic target_strategy_queue(input int port, input ingress_record_t record);
  /*verilator no_inline_task*/
  target_sent[port].push_back(record);
  target_send(port, record, 1'b0);
endtask

task automatic target_wait_sent();
  /*verilator no_inline_task*/
  for (int source = 0; source < TARGET_SOURCES; source++) begin
    while (target_send_finished[source] < target_send_posted[source]) @(negedge clk);
  end
endtask

task automatic target_report_send(input int venue, input ingress_record_t record);
  /*verilator no_inline_task*/
  target_send(PORTS + venue, record, 1'b1);
endtask

// TABLE LOADS
// Entries are collected and then written from one call site
typedef struct {
  logic [31:0] base;
  int unsigned index;
  int unsigned count;
  words16_t words;
} target_entry_t;

target_entry_t target_entries[$];

function automatic void target_load(input logic [31:0] base, input int unsigned index,
                                    input int unsigned count, input words16_t words);
  target_entry_t entry;
  entry.base  = base;
  entry.index = index;
  entry.count = count;
  entry.words = words;
  target_entries.push_back(entry);
endfunction

task automatic target_flush_loads();
  /*verilator no_inline_task*/
  while (target_entries.size() > 0) begin
    target_entry_t entry = target_entries.pop_front();
    logic [63:0] words[$];
    for (int word = 0; word < int'(entry.count); word++) words.push_back(entry.words[word]);
    u_load.load_entry(shadow_bank, entry.base, entry.index, entry.count, words);
  end
endtask

task automatic target_commit();
  /*verilator no_inline_task*/
  target_flush_loads();
  commit();
endtask

// The bank behind the shadow is undefined after reset, so a test that commits
// first loads the base tables there (tick table 0, levels 0 to 15 and the rest).
task automatic target_base_tables();
  /*verilator no_inline_task*/
  load_tables(shadow_bank);
endtask

function automatic bit target_strategy_busy(input int port);
  case (port)
    0: return g_strategy[0].u_strategy.u_source.tvalid;
    1: return g_strategy[1].u_strategy.u_source.tvalid;
    2: return g_strategy[2].u_strategy.u_source.tvalid;
    3: return g_strategy[3].u_strategy.u_source.tvalid;
    4: return g_strategy[4].u_strategy.u_source.tvalid;
    5: return g_strategy[5].u_strategy.u_source.tvalid;
    6: return g_strategy[6].u_strategy.u_source.tvalid;
    default: return g_strategy[7].u_strategy.u_source.tvalid;
  endcase
endfunction

function automatic bit target_report_busy(input int venue);
  case (venue)
    0: return g_venue[0].u_venue.u_source.tvalid;
    1: return g_venue[1].u_venue.u_source.tvalid;
    2: return g_venue[2].u_venue.u_source.tvalid;
    3: return g_venue[3].u_venue.u_source.tvalid;
    4: return g_venue[4].u_venue.u_source.tvalid;
    5: return g_venue[5].u_venue.u_source.tvalid;
    6: return g_venue[6].u_venue.u_source.tvalid;
    default: return g_venue[7].u_venue.u_source.tvalid;
  endcase
endfunction

function automatic longint target_last_beat(input int port);
  case (port)
    0: return longint'(g_strategy[0].u_strategy.u_source.last_beat_cycle);
    1: return longint'(g_strategy[1].u_strategy.u_source.last_beat_cycle);
    2: return longint'(g_strategy[2].u_strategy.u_source.last_beat_cycle);
    3: return longint'(g_strategy[3].u_strategy.u_source.last_beat_cycle);
    4: return longint'(g_strategy[4].u_strategy.u_source.last_beat_cycle);
    5: return longint'(g_strategy[5].u_strategy.u_source.last_beat_cycle);
    6: return longint'(g_strategy[6].u_strategy.u_source.last_beat_cycle);
    default: return longint'(g_strategy[7].u_strategy.u_source.last_beat_cycle);
  endcase
endfunction

function automatic int unsigned target_responses_seen(input int port);
  case (port)
    0: return g_strategy[0].u_strategy.u_responses.records_seen;
    1: return g_strategy[1].u_strategy.u_responses.records_seen;
    2: return g_strategy[2].u_strategy.u_responses.records_seen;
    3: return g_strategy[3].u_strategy.u_responses.records_seen;
    4: return g_strategy[4].u_strategy.u_responses.records_seen;
    5: return g_strategy[5].u_strategy.u_responses.records_seen;
    6: return g_strategy[6].u_strategy.u_responses.records_seen;
    default: return g_strategy[7].u_strategy.u_responses.records_seen;
  endcase
endfunction

function automatic longint target_response_start(input int port);
  case (port)
    0: return g_strategy[0].u_strategy.u_responses.last_start;
    1: return g_strategy[1].u_strategy.u_responses.last_start;
    2: return g_strategy[2].u_strategy.u_responses.last_start;
    3: return g_strategy[3].u_strategy.u_responses.last_start;
    4: return g_strategy[4].u_strategy.u_responses.last_start;
    5: return g_strategy[5].u_strategy.u_responses.last_start;
    6: return g_strategy[6].u_strategy.u_responses.last_start;
    default: return g_strategy[7].u_strategy.u_responses.last_start;
  endcase
endfunction

function automatic record_t target_response_latest(input int port);
  case (port)
    0: return g_strategy[0].u_strategy.u_responses.records[$];
    1: return g_strategy[1].u_strategy.u_responses.records[$];
    2: return g_strategy[2].u_strategy.u_responses.records[$];
    3: return g_strategy[3].u_strategy.u_responses.records[$];
    4: return g_strategy[4].u_strategy.u_responses.records[$];
    5: return g_strategy[5].u_strategy.u_responses.records[$];
    6: return g_strategy[6].u_strategy.u_responses.records[$];
    default: return g_strategy[7].u_strategy.u_responses.records[$];
  endcase
endfunction

function automatic int unsigned target_venue_records_seen(input int venue);
  case (venue)
    0: return g_venue[0].u_venue.u_sink.records_seen;
    1: return g_venue[1].u_venue.u_sink.records_seen;
    2: return g_venue[2].u_venue.u_sink.records_seen;
    3: return g_venue[3].u_venue.u_sink.records_seen;
    4: return g_venue[4].u_venue.u_sink.records_seen;
    5: return g_venue[5].u_venue.u_sink.records_seen;
    6: return g_venue[6].u_venue.u_sink.records_seen;
    default: return g_venue[7].u_venue.u_sink.records_seen;
  endcase
endfunction

function automatic longint target_venue_start(input int venue);
  case (venue)
    0: return g_venue[0].u_venue.u_sink.last_start;
    1: return g_venue[1].u_venue.u_sink.last_start;
    2: return g_venue[2].u_venue.u_sink.last_start;
    3: return g_venue[3].u_venue.u_sink.last_start;
    4: return g_venue[4].u_venue.u_sink.last_start;
    5: return g_venue[5].u_venue.u_sink.last_start;
    6: return g_venue[6].u_venue.u_sink.last_start;
    default: return g_venue[7].u_venue.u_sink.last_start;
  endcase
endfunction

// Answers with acks only, quickly, so that a cancel ends its order soon
task automatic target_quick_acks(input int venue);
  /*verilator no_inline_task*/
  case (venue)
    0: begin
      g_venue[0].u_venue.fill_percent = 0;
      g_venue[0].u_venue.reject_percent = 0;
      g_venue[0].u_venue.venue_cancel_percent = 0;
      g_venue[0].u_venue.cancel_reject_percent = 0;
      g_venue[0].u_venue.delay_max = 2;
    end
    1: begin
      g_venue[1].u_venue.fill_percent = 0;
      g_venue[1].u_venue.reject_percent = 0;
      g_venue[1].u_venue.venue_cancel_percent = 0;
      g_venue[1].u_venue.cancel_reject_percent = 0;
      g_venue[1].u_venue.delay_max = 2;
    end
    default: begin
      g_venue[2].u_venue.fill_percent = 0;
      g_venue[2].u_venue.reject_percent = 0;
      g_venue[2].u_venue.venue_cancel_percent = 0;
      g_venue[2].u_venue.cancel_reject_percent = 0;
      g_venue[2].u_venue.delay_max = 2;
    end
  endcase
endtask

task automatic target_answering(input bit answering);
  /*verilator no_inline_task*/
  for (int venue = 0; venue < VENUES; venue++) set_answering(venue, answering);
endtask

// CLIENT IDS AND RECORDS
logic [63:0] target_client_next = 64'h5400_0000_0000_0001;

function automatic int unsigned target_random(input int unsigned range);
  return $urandom % range;
endfunction

function automatic logic [63:0] target_client_id();
  return target_client_next++;
endfunction

function automatic ingress_record_t target_order(
    input logic [2:0] venue, input logic [15:0] instrument, input logic [11:0] account,
    input logic side, input logic [63:0] price, input logic [39:0] quantity,
    input logic [63:0] client_id);
  return strategy_record(TYPE_NEW, side, venue, instrument, account, client_id, price, quantity,
                         client_id ^ 64'h7A67);
endfunction

function automatic ingress_record_t target_follow(
    input logic [7:0] kind, input ingress_record_t order, input logic [63:0] price,
    input logic [39:0] quantity);
  header_t header = order.beats[0];
  return strategy_record(
      kind,
      header.side,
      header.venue,
      header.instrument,
      header.account,
      order.beats[1],
      price,
      quantity,
      64'hF011_0000 | 64'(kind)
  );
endfunction

// TABLE SETTINGS
function automatic target_instrument_t target_plain_instrument();
  target_instrument_t setting;
  setting.tick_table = 8'd0;
  setting.state = STATE_OPEN;
  setting.venue_mask = 8'hFF;
  setting.exponent = -5'sd2;
  setting.multiplier = 32'd1;
  setting.max_quantity = 40'd1_000_000;
  setting.lot_inverse = 64'd1;
  setting.lot_bound = '1;
  setting.lot_shift = 6'd0;
  setting.collar_bp = 16'd1000;
  setting.stale_threshold = 32'd1_000_000_000;
  setting.collar_min_width = 64'd0;
  return setting;
endfunction

function automatic target_account_t target_plain_account(input int unsigned index);
  target_account_t setting;
  setting.group = 10'(index % TABLE_ENTRIES);
  setting.firm = 8'(index % TABLE_ENTRIES);
  setting.session_mask = 8'hFF;
  setting.max_quantity = 40'd1_000_000;
  setting.max_notional = '1;
  setting.open_limit = '1;
  setting.long_limit = 64'd1_000_000_000_000;
  setting.short_limit = 64'd1_000_000_000_000;
  return setting;
endfunction

function automatic words8_t target_instrument_words(input target_instrument_t setting);
  words8_t words = '0;
  words[0] = {
    setting.multiplier,
    3'd0,
    setting.exponent,
    setting.venue_mask,
    6'd0,
    setting.state,
    setting.tick_table
  };
  words[1] = 64'(setting.max_quantity);
  words[2] = setting.lot_inverse;
  words[3] = setting.lot_bound;
  words[4] = {setting.stale_threshold, setting.collar_bp, 10'd0, setting.lot_shift};
  words[5] = setting.collar_min_width;
  return words;
endfunction

function automatic words16_t target_account_words(input target_account_t setting);
  words16_t words = '0;
  words[0] = {32'd0, setting.session_mask, setting.firm, 6'd0, setting.group};
  words[1] = 64'(setting.max_quantity);
  words[2] = setting.max_notional[63:0];
  words[3] = 64'(setting.max_notional[95:64]);
  words[4] = setting.open_limit[63:0];
  words[5] = 64'(setting.open_limit[95:64]);
  words[6] = setting.long_limit;
  words[7] = setting.short_limit;
  return words;
endfunction

function automatic words8_t target_level_words(input logic [39:0] max_quantity,
                                               input logic [95:0] max_notional,
                                               input logic [95:0] open_limit);
  words8_t words = '0;
  words[0] = 64'(max_quantity);
  words[1] = max_notional[63:0];
  words[2] = 64'(max_notional[95:64]);
  words[3] = open_limit[63:0];
  words[4] = 64'(open_limit[95:64]);
  return words;
endfunction

// Entries go to the shadow bank, the model hears of them through the loader
task automatic target_put_instrument(input int unsigned index, input target_instrument_t setting);
  /*verilator no_inline_task*/
  target_load(LOAD_INSTRUMENTS, index, 8, words16_t'(target_instrument_words(setting)));
endtask

task automatic target_put_account(input int unsigned index, input target_account_t setting);
  /*verilator no_inline_task*/
  target_load(LOAD_ACCOUNTS, index, 16, target_account_words(setting));
endtask

task automatic target_put_level(input logic [31:0] base, input int unsigned index,
                                input words8_t words);
  /*verilator no_inline_task*/
  target_load(base, index, 8, words16_t'(words));
endtask

// Plain accounts in bursts of 16 entries
task automatic target_put_account_block(input int unsigned first, input int unsigned count);
  /*verilator no_inline_task*/
  for (int unsigned start = first; start < first + count; start += 16) begin
    logic [63:0] words[$];
    logic [1:0] response;
    int unsigned entries = (first + count - start < 16) ? first + count - start : 16;
    for (int unsigned index = start; index < start + entries; index++) begin
      words16_t packed_words = target_account_words(target_plain_account(index));
      for (int word = 0; word < 16; word++) words.push_back(packed_words[word]);
    end
    u_load.write_burst(LOAD_ACCOUNTS + 32'(start * 128), words, 8'hFF, response);
    if (response != 2'b00) begin
      $error("account block at %0d answered %0d", start, response);
      scoreboard.failures++;
      continue;
    end
    for (int unsigned index = start; index < start + entries; index++) begin
      scoreboard.model.config_banks.load_account(shadow_bank, index, target_account_words(
                                                 target_plain_account(index)));
    end
  end
endtask

// Plain instruments in bursts of 32 entries
task automatic target_put_instrument_block(input int unsigned first, input int unsigned count);
  /*verilator no_inline_task*/
  words8_t packed_words = target_instrument_words(target_plain_instrument());
  for (int unsigned start = first; start < first + count; start += 32) begin
    logic [63:0] words[$];
    logic [1:0] response;
    int unsigned entries = (first + count - start < 32) ? first + count - start : 32;
    for (int unsigned index = 0; index < entries; index++) begin
      for (int word = 0; word < 8; word++) words.push_back(packed_words[word]);
    end
    u_load.write_burst(LOAD_INSTRUMENTS + 32'(start * 64), words, 8'hFF, response);
    if (response != 2'b00) begin
      $error("instrument block at %0d answered %0d", start, response);
      scoreboard.failures++;
      continue;
    end
    for (int unsigned index = start; index < start + entries; index++) begin
      void'(scoreboard.model.config_banks.load_instrument(shadow_bank, index, packed_words));
    end
  end
endtask

// AUDIT LOOKUPS
function automatic bit target_audit_find(input logic [63:0] sequence_number,
                                         output audit_record_t record);
  record = '0;
  if (!target_audit.exists(sequence_number)) return 1'b0;
  record = target_audit[sequence_number];
  return 1'b1;
endfunction

function automatic logic [63:0] target_next_sequence();
  logic [63:0] last;
  if (target_audit.size() == 0) return 64'd0;
  void'(target_audit.last(last));
  return last + 64'd1;
endfunction

task automatic target_fail(input string text);
  /*verilator no_inline_task*/
  $error("%s", text);
  scoreboard.failures++;
endtask

// One record on an idle port, with the reason it comes back with and its latency
task automatic target_decide(input int port, input ingress_record_t record, input logic [7:0] want,
                             input string label, output longint latency);
  /*verilator no_inline_task*/
  header_t header = record.beats[0];
  int venue = int'(header.venue);
  int unsigned responses_before = target_responses_seen(port);
  int unsigned venue_before = target_venue_records_seen(venue);
  longint last_beat;
  longint start = -1;
  logic [7:0] seen = 8'hFF;
  target_strategy_send(port, record);
  @(negedge clk);
  last_beat = target_last_beat(port);
  for (int waited = 0; waited < 300 && start < 0; waited++) begin
    @(negedge clk);
    if (target_responses_seen(port) != responses_before) begin
      record_t beats = target_response_latest(port);
      start = target_response_start(port);
      seen  = beats[0][15:8];
    end else if (target_venue_records_seen(venue) != venue_before) begin
      start = target_venue_start(venue);
      seen  = REASON_ACCEPTED;
    end
  end
  latency = (start < 0) ? -1 : start - last_beat;
  if (start < 0) target_fail($sformatf("%s: nothing came back within 300 cycles", label));
  else if (seen != want) target_fail($sformatf("%s: reason %0d, expected %0d", label, seen, want));
  $display("cycle %0d: %s: reason %0d after %0d cycles", cycle_now, label, seen, latency);
endtask

// Exact notional check of the specification, independent of the model
function automatic logic [7:0] target_notional_reason(
    input logic [63:0] price, input logic [39:0] quantity, input logic [63:0] m9,
    input logic [95:0] limit);
  logic [255:0] amount = 256'(magnitude(price)) * 256'(quantity) * 256'(m9);
  logic [255:0] overflow_edge = 256'({128{1'b1}}) * 256'(100000);
  if (amount > overflow_edge) return REASON_OVERFLOW;
  if (amount > 256'(limit) * 256'(100000)) return REASON_ORDER_NOTIONAL;
  return REASON_ACCEPTED;
endfunction

function automatic bit target_collar_outside(input logic [63:0] price, input logic [63:0] reference,
                                             input logic [15:0] collar_bp,
                                             input logic [63:0] min_width);
  logic [ 64:0] difference = {price[63], price} - {reference[63], reference};
  logic [ 64:0] distance = difference[64] ? ~difference + 65'd1 : difference;
  logic [127:0] scaled_distance = 128'(distance) * 128'd10000;
  logic [127:0] scaled_reference = 128'(magnitude(reference)) * 128'(collar_bp);
  return scaled_distance > scaled_reference && distance > 65'(min_width);
endfunction

// Wait until every record sent has been decided and every output compared
task automatic target_settle(input int unsigned limit);
  /*verilator no_inline_task*/
  int unsigned quiet = 0;
  int unsigned waited = 0;
  while (quiet < 100 && waited < limit) begin
    bit busy = venue_backlog() != 0 || scoreboard.audit_seen.size() != 0;
    @(posedge clk);
    waited++;
    for (int port = 0; port < PORTS; port++) begin
      if (scoreboard.strategy_sent[port].size() != 0 ||
          scoreboard.response_expected[port].size() != 0) begin
        busy = 1'b1;
      end
    end
    for (int venue = 0; venue < VENUES; venue++) begin
      if (scoreboard.report_sent[venue].size() != 0 ||
          scoreboard.venue_expected[venue].size() != 0) begin
        busy = 1'b1;
      end
    end
    quiet = busy ? 0 : quiet + 1;
  end
  if (waited >= limit) target_fail($sformatf("gate not quiet after %0d cycles", limit));
endtask

// Audit record of the n-th transaction of a source since the monitors were cleared
task automatic target_outcome_of(input int source, input int unsigned number,
                                 output audit_record_t record, output bit found);
  /*verilator no_inline_task*/
  record = '0;
  for (int waited = 0; waited < 5000 && target_audit_of[source].size() <= number; waited++) begin
    @(posedge clk);
  end
  found = target_audit_of[source].size() > number;
  if (found) record = target_audit_of[source][number];
endtask

// LINE RATE
localparam int unsigned TARGET_LINE_PER_PORT = 400;
localparam int unsigned TARGET_LINE_FIRST_INSTRUMENT = 64;
localparam int unsigned TARGET_LINE_INSTRUMENTS = 64;
localparam int unsigned TARGET_SAME_KEY_PERCENT = 10;

typedef struct {
  logic [11:0] account;
  logic [15:0] instrument;
} target_key_t;

task automatic target_line_port(input int port, input target_key_t keys[$]);
  /*verilator no_inline_task*/
  for (int index = port; index < keys.size(); index += PORTS) begin
    target_strategy_queue(port, target_order(
                          3'(target_random(
                              VENUES
                          )),
                          keys[index].instrument,
                          keys[index].account,
                          1'(target_random(
                              2
                          )),
                          REFERENCE + 64'(target_random(
                              5
                          )),
                          40'(1 + target_random(
                              20
                          )),
                          target_client_id()
                          ));
  end
endtask

task automatic test_line_rate();
  /*verilator no_inline_task*/
  target_key_t keys[$];
  target_key_t key;
  target_key_t previous_key;
  logic [63:0] first_sequence;
  logic [63:0] last_sequence;
  longint grants[TARGET_SOURCES][$];
  int unsigned taken[PORTS];
  bit busy_cycle[longint];
  bit eligible[longint];
  bit paused[longint];
  longint first_cycle = -1;
  longint last_cycle = -1;
  longint window_start = 0;
  longint window_end = -1;
  int unsigned window_decisions = 0;
  int unsigned window_strategy = 0;
  int unsigned window_busy = 0;
  int unsigned same_key = 0;
  int unsigned strategy_total = 0;
  int unsigned gaps = 0;
  int unsigned paused_idle = 0;
  int unsigned empty_idle = 0;
  bit previous_strategy = 1'b0;

  // Every account, and 64 instruments with a reference price
  target_put_account_block(0, ACCOUNTS);
  target_put_instrument_block(TARGET_LINE_FIRST_INSTRUMENT, TARGET_LINE_INSTRUMENTS);
  target_commit();
  for (int index = 0; index < TARGET_LINE_INSTRUMENTS; index++) begin
    u_feed.update(16'(TARGET_LINE_FIRST_INSTRUMENT + index), REFERENCE);
  end
  u_audit.response_delay_max = 0;
  wait_cycles(200);
  target_clear_monitors();

  // Uniform keys, one in ten repeating the key before it in sequence order
  for (int index = 0; index < PORTS * TARGET_LINE_PER_PORT; index++) begin
    if (index > 0 && target_random(100) < TARGET_SAME_KEY_PERCENT) begin
      key = keys[index-1];
    end else begin
      key.account = 12'(target_random(ACCOUNTS));
      key.instrument = 16'(TARGET_LINE_FIRST_INSTRUMENT + target_random(TARGET_LINE_INSTRUMENTS));
    end
    keys.push_back(key);
  end
  fork
    target_line_port(0, keys);
    target_line_port(1, keys);
    target_line_port(2, keys);
    target_line_port(3, keys);
    target_line_port(4, keys);
    target_line_port(5, keys);
    target_line_port(6, keys);
    target_line_port(7, keys);
  join
  target_wait_sent();
  target_settle(100_000);

  // Sequencing cycle of every record, per source, in sequence order
  if (target_audit.size() == 0) begin
    target_fail("line_rate: no audit record written");
    return;
  end
  void'(target_audit.first(first_sequence));
  void'(target_audit.last(last_sequence));
  for (logic [63:0] number = first_sequence; number <= last_sequence; number++) begin
    audit_record_t record;
    int source;
    if (!target_audit_find(number, record)) begin
      target_fail($sformatf("line_rate: no audit record for sequence %0d", number));
      continue;
    end
    source = int'(record.info.source);
    grants[source].push_back(longint'(record.cycle));
    busy_cycle[longint'(record.cycle)] = 1'b1;
    if (first_cycle < 0) first_cycle = longint'(record.cycle);
    last_cycle = longint'(record.cycle);
    if (source < PORTS) begin
      ingress_record_t sent = target_sent[source][taken[source]++];
      header_t header = sent.beats[0];
      key.account = header.account;
      key.instrument = header.instrument;
      strategy_total++;
      if (previous_strategy && key.account == previous_key.account &&
          key.instrument == previous_key.instrument) begin
        same_key++;
      end
      previous_key = key;
      previous_strategy = 1'b1;
    end else begin
      previous_strategy = 1'b0;
    end
  end

  // A record waits from two cycles after its last beat until its grant. A
  // strategy port is not eligible in the two cycles after its own grant.
  for (int source = 0; source < TARGET_SOURCES; source++) begin
    if (target_ingress_done[source].size() != grants[source].size()) begin
      target_fail($sformatf(
                  "line_rate: source %0d ended %0d records, %0d were sequenced",
                  source,
                  target_ingress_done[source].size(),
                  grants[source].size()
                  ));
    end
    foreach (grants[source][number]) begin
      longint ready_from;
      longint eligible_from;
      if (number >= target_ingress_done[source].size()) break;
      ready_from = target_ingress_done[source][number] + 2;
      eligible_from = ready_from;
      if (source < PORTS && number > 0 && grants[source][number-1] + 3 > eligible_from) begin
        eligible_from = grants[source][number-1] + 3;
      end
      for (longint cycle = ready_from; cycle < grants[source][number]; cycle++) begin
        if (cycle >= eligible_from) eligible[cycle] = 1'b1;
        else paused[cycle] = 1'b1;
      end
    end
  end
  for (longint cycle = first_cycle; cycle <= last_cycle; cycle++) begin
    if (busy_cycle.exists(cycle)) continue;
    if (eligible.exists(cycle)) begin
      gaps++;
      if (gaps <= 10)
        target_fail($sformatf("line_rate: cycle %0d issued nothing while a record waited", cycle));
    end else if (paused.exists(cycle)) begin
      paused_idle++;
    end else begin
      empty_idle++;
    end
  end

  // Measured window: every strategy port streaming
  for (int port = 0; port < PORTS; port++) begin
    if (grants[port].size() == 0) continue;
    if (grants[port][0] + 16 > window_start) window_start = grants[port][0] + 16;
    if (window_end < 0 || grants[port][$] < window_end) window_end = grants[port][$];
  end
  foreach (target_audit[number]) begin
    audit_record_t record = target_audit[number];
    if (longint'(record.cycle) < window_start || longint'(record.cycle) > window_end) continue;
    window_decisions++;
    if (record.info.source < SOURCE_REPORT_BASE) begin
      window_strategy++;
      if (record.info.outcome == REASON_VENUE_BUSY) window_busy++;
    end
  end
  if (window_end <= window_start) begin
    target_fail("line_rate: no window with every port streaming");
  end else begin
    $display(
        "line_rate: window of %0d cycles from cycle %0d, %0d decisions, %0.4f decisions per cycle",
        window_end - window_start + 1, window_start, window_decisions,
        real'(window_decisions) / real'(window_end - window_start + 1));
    $display("line_rate: venue busy %0d of %0d strategy decisions in the window (%0.2f%%)",
             window_busy, window_strategy, 100.0 * real'(window_busy) / real'(window_strategy));
  end
  $display("line_rate: %0d strategy records, %0d (%0.2f%%) with the key of the transaction before",
           strategy_total, same_key, 100.0 * real'(same_key) / real'(strategy_total));
  $display(
      "line_rate: idle cycles from %0d to %0d: %0d with a record eligible, %0d with only paused ports, %0d with nothing waiting",
      first_cycle, last_cycle, gaps, paused_idle, empty_idle);
  u_audit.response_delay_max = 8;
endtask

// LATENCY SWEEP
localparam int unsigned TARGET_EXPONENT_FIRST = 300;  // plain, collar off, venue 7 not allowed
localparam int unsigned TARGET_CHECKED_FIRST = 320;  // tick 5, lot 3, collar 1%
localparam int unsigned TARGET_EDGE_INSTRUMENT = 340;  // exponent 0, largest multiplier
localparam int unsigned TARGET_OPEN_ACCOUNT = 300;  // no limit binds
localparam int unsigned TARGET_SMALL_ACCOUNT = 301;  // order notional limit of 1
localparam int unsigned TARGET_OPEN_LEVEL = 40;
localparam int unsigned TARGET_TICK_TABLE = 21;
localparam logic [39:0] TARGET_QUANTITY_MAX = '1;

task automatic target_open_levels();
  /*verilator no_inline_task*/
  target_account_t account;
  target_put_level(LOAD_GROUPS, TARGET_OPEN_LEVEL, target_level_words('1, '1, '1));
  target_put_level(LOAD_FIRMS, TARGET_OPEN_LEVEL, target_level_words('1, '1, '1));
  account = target_plain_account(TARGET_OPEN_ACCOUNT);
  account.group = 10'(TARGET_OPEN_LEVEL);
  account.firm = 8'(TARGET_OPEN_LEVEL);
  account.max_quantity = '1;
  account.long_limit = '1;
  account.short_limit = '1;
  target_put_account(TARGET_OPEN_ACCOUNT, account);
  account.max_notional = 96'd1;
  target_put_account(TARGET_SMALL_ACCOUNT, account);
endtask

function automatic target_instrument_t target_open_instrument(input int exponent,
                                                              input logic [31:0] multiplier);
  target_instrument_t setting = target_plain_instrument();
  setting.exponent = 5'(exponent);
  setting.multiplier = multiplier;
  setting.max_quantity = '1;
  setting.collar_bp = 16'd0;
  setting.collar_min_width = '1;
  return setting;
endfunction

longint target_latencies[$];

typedef struct {
  ingress_record_t record;
  logic [7:0] want;
  string label;
} target_case_t;

target_case_t target_cases[$];

function automatic void target_add(input ingress_record_t record, input logic [7:0] want,
                                   input string label);
  target_case_t item;
  item.record = record;
  item.want   = want;
  item.label  = label;
  target_cases.push_back(item);
endfunction

// Each case alone on an idle gate, in the order added
task automatic target_run_cases(input int port);
  /*verilator no_inline_task*/
  while (target_cases.size() > 0) begin
    target_case_t item = target_cases.pop_front();
    longint latency;
    target_decide(port, item.record, item.want, item.label, latency);
    target_latencies.push_back(latency);
    wait_cycles(40);
  end
endtask

task automatic test_latency_sweep();
  /*verilator no_inline_task*/
  localparam int PORT = 2;
  logic [63:0] edge_price;
  logic [255:0] edge_divisor;
  ingress_record_t order;
  ingress_record_t record;
  target_instrument_t setting;
  logic [5:0] shift;
  logic [63:0] inverse;
  logic [63:0] bound;

  // Tables: one plain and one checked instrument per exponent
  target_base_tables();
  target_open_levels();
  load_tick_band(shadow_bank, 8 * TARGET_TICK_TABLE, SIGNED_MIN, 64'd5);
  for (int band = 1; band < 8; band++) begin
    load_tick_band(shadow_bank, 8 * TARGET_TICK_TABLE + band, SIGNED_MAX, 64'd1);
  end
  for (int exponent = -9; exponent <= 0; exponent++) begin
    setting = target_open_instrument(exponent, 32'd1);
    setting.venue_mask = 8'h7F;
    target_put_instrument(TARGET_EXPONENT_FIRST + exponent + 9, setting);
    setting = target_plain_instrument();
    setting.exponent = 5'(exponent);
    setting.tick_table = 8'(TARGET_TICK_TABLE);
    setting.collar_bp = 16'd100;
    divisor_fields(64'd3, shift, inverse, bound);
    setting.lot_shift   = shift;
    setting.lot_inverse = inverse;
    setting.lot_bound   = bound;
    target_put_instrument(TARGET_CHECKED_FIRST + exponent + 9, setting);
  end
  target_put_instrument(TARGET_EDGE_INSTRUMENT, target_open_instrument(0, 32'hFFFF_FFFF));
  target_commit();
  for (int index = 0; index < 10; index++) begin
    u_feed.update(16'(TARGET_EXPONENT_FIRST + index), REFERENCE);
    u_feed.update(16'(TARGET_CHECKED_FIRST + index), REFERENCE);
  end
  u_feed.update(16'(TARGET_EDGE_INSTRUMENT), REFERENCE);
  target_answering(1'b0);
  wait_cycles(100);
  target_latencies.delete();

  for (int exponent = -9; exponent <= 0; exponent++) begin
    logic [15:0] plain = 16'(TARGET_EXPONENT_FIRST + exponent + 9);
    logic [15:0] checked = 16'(TARGET_CHECKED_FIRST + exponent + 9);
    string at = $sformatf("exponent %0d", exponent);
    order = target_order(3'd3, plain, 12'(TARGET_OPEN_ACCOUNT), 1'b0, REFERENCE, 40'd3,
                         target_client_id());
    target_add(order, REASON_ACCEPTED, {at, " new order"});
    record = order;
    record.beats[4] = 64'hD0;
    target_add(record, REASON_DUPLICATE, {at, " duplicate"});
    target_add(target_order(
               3'd7, plain, 12'(TARGET_OPEN_ACCOUNT), 1'b0, REFERENCE, 40'd3, target_client_id()),
               REASON_VENUE_NOT_ALLOWED, {at, " venue not allowed"});
    target_add(
        target_order(
        3'd3, checked, 12'(TARGET_OPEN_ACCOUNT), 1'b0, REFERENCE + 64'd2, 40'd3, target_client_id()
        ), REASON_TICK, {at, " tick"});
    target_add(target_order(
               3'd3, checked, 12'(TARGET_OPEN_ACCOUNT), 1'b1, REFERENCE, 40'd4, target_client_id()),
               REASON_LOT, {at, " lot"});
    target_add(target_order(
               3'd3,
               checked,
               12'(TARGET_OPEN_ACCOUNT),
               1'b0,
               REFERENCE + 64'd100,
               40'd3,
               target_client_id()
               ), REASON_COLLAR, {at, " collar"});
    target_add(target_order(
               3'd3, plain, 12'(TARGET_SMALL_ACCOUNT), 1'b0, 64'd100_000, 40'd3, target_client_id()
               ), REASON_ORDER_NOTIONAL, {at, " order notional"});
    target_add(target_follow(TYPE_REPLACE, order, REFERENCE + 64'd1, 40'd6), REASON_ACCEPTED, {
               at, " replace"});
    target_add(target_follow(TYPE_REPLACE, order, REFERENCE + 64'd2, 40'd9), REASON_REPLACE_PENDING,
               {at, " replace while pending"});
    target_add(target_follow(TYPE_CANCEL, order, '0, '0), REASON_ACCEPTED, {at, " cancel"});
    target_add(target_follow(TYPE_CANCEL, order, '0, '0), REASON_CANCEL_PENDING, {
               at, " cancel while pending"});
    record = target_order(3'd3, plain, 12'(TARGET_OPEN_ACCOUNT), 1'b0, REFERENCE, 40'd3,
                          target_client_id());
    target_add(target_follow(TYPE_CANCEL, record, '0, '0), REASON_UNKNOWN, {
               at, " cancel of an unknown order"});
    record.beats[5] = 64'd1;
    target_add(record, REASON_MALFORMED, {at, " malformed"});
  end

  // Extreme operands at exponent -9 and multiplier 1
  target_add(target_order(
             3'd3,
             16'(TARGET_EXPONENT_FIRST),
             12'(TARGET_OPEN_ACCOUNT),
             1'b0,
             REFERENCE,
             TARGET_QUANTITY_MAX,
             target_client_id()
             ), REASON_ACCEPTED, "largest quantity");
  target_add(target_order(
             3'd3,
             16'(TARGET_EXPONENT_FIRST),
             12'(TARGET_OPEN_ACCOUNT),
             1'b1,
             SIGNED_MIN,
             40'd1,
             target_client_id()
             ), REASON_ACCEPTED, "most negative price");
  target_add(target_order(
             3'd3,
             16'(TARGET_EXPONENT_FIRST),
             12'(TARGET_OPEN_ACCOUNT),
             1'b0,
             SIGNED_MAX,
             40'd1,
             target_client_id()
             ), REASON_ACCEPTED, "most positive price");
  target_add(target_order(
             3'd3,
             16'(TARGET_EXPONENT_FIRST),
             12'(TARGET_OPEN_ACCOUNT),
             1'b1,
             SIGNED_MIN,
             TARGET_QUANTITY_MAX,
             target_client_id()
             ), REASON_ACCEPTED, "most negative price, largest quantity");

  // Overflow edge at exponent 0 with the largest multiplier and quantity
  edge_divisor = 256'(TARGET_QUANTITY_MAX) * 256'(64'hFFFF_FFFF) * 256'(64'd1_000_000_000);
  edge_price   = 64'((256'({128{1'b1}}) * 256'(100000)) / edge_divisor);
  target_add(target_order(
             3'd3,
             16'(TARGET_EDGE_INSTRUMENT),
             12'(TARGET_OPEN_ACCOUNT),
             1'b0,
             edge_price,
             TARGET_QUANTITY_MAX,
             target_client_id()
             ), REASON_ORDER_NOTIONAL, "notional at the overflow edge");
  target_add(target_order(
             3'd3,
             16'(TARGET_EDGE_INSTRUMENT),
             12'(TARGET_OPEN_ACCOUNT),
             1'b1,
             -(edge_price + 64'd1),
             TARGET_QUANTITY_MAX,
             target_client_id()
             ), REASON_OVERFLOW, "notional past the overflow edge");

  target_run_cases(PORT);

  // One figure for every record
  begin
    longint low = target_latencies[0];
    longint high = target_latencies[0];
    foreach (target_latencies[index]) begin
      if (target_latencies[index] < low) low = target_latencies[index];
      if (target_latencies[index] > high) high = target_latencies[index];
    end
    $display("latency_sweep: %0d records, last ingress beat to first egress beat %0d to %0d cycles",
             target_latencies.size(), low, high);
    if (low != high)
      target_fail($sformatf("latency_sweep: latency varies from %0d to %0d cycles", low, high));
    if (high > longint'(TARGET_LATENCY_LIMIT))
      target_fail($sformatf("latency_sweep: %0d cycles exceeds %0d", high, TARGET_LATENCY_LIMIT));
    if (low != longint'(LATENCY_CYCLES) || high != longint'(LATENCY_CYCLES)) begin
      target_fail($sformatf("latency_sweep: the specification gives %0d cycles", LATENCY_CYCLES));
    end
  end
  target_answering(1'b1);
endtask

// KILL BOUND
typedef struct {
  string name;
  longint start;
  longint stop;
  int kind;  // kill level, or 4 for a link drop
  int unsigned index;
} target_event_t;

localparam int TARGET_LINK_DROP = 4;

task automatic target_kill_port(input int port, input int unsigned records);
  /*verilator no_inline_task*/
  ingress_record_t orders[$];
  for (int unsigned number = 0; number < records; number++) begin
    if (number % 4 == 3 && orders.size() >= 6) begin
      target_strategy_queue(port, target_follow(TYPE_CANCEL, orders[orders.size()-6], '0, '0));
    end else begin
      ingress_record_t order = target_order(
          3'((number + port) % VENUES),
          16'(number % 8),
          12'((number + port) % 8),
          1'(number % 2),
          REFERENCE,
          40'd1,
          target_client_id()
      );
      orders.push_back(order);
      target_strategy_queue(port, order);
    end
  end
endtask

task automatic target_kill_event(input string name, input int kind, input int unsigned index,
                                 inout target_event_t events[$]);
  /*verilator no_inline_task*/
  target_event_t item;
  item.name  = name;
  item.kind  = kind;
  item.index = index;
  if (kind == TARGET_LINK_DROP) begin
    @(posedge clk);
    strategy_link_up[index] <= 1'b0;
    wait_cycles(3);
    item.start = target_link_events[$].cycle;
    wait_cycles(50);
    strategy_link_up[index] <= 1'b1;
    wait_cycles(3);
    item.stop = target_link_events[$].cycle;
  end else begin
    u_host.write_ok(REG_KILL, {15'd0, 1'b1, 2'd0, 2'(kind), 12'(index)});
    item.start = target_kill_writes[$].cycle;
    wait_cycles(50);
    u_host.write_ok(REG_KILL, {15'd0, 1'b0, 2'd0, 2'(kind), 12'(index)});
    item.stop = target_kill_writes[$].cycle;
  end
  events.push_back(item);
  wait_cycles(40);
endtask

function automatic bit target_in_scope(input target_event_t item, input audit_record_t record,
                                       input header_t header);
  account_t account = scoreboard.model.config_banks.accounts[record.info.bank][header.account];
  case (item.kind)
    TARGET_LINK_DROP: return record.info.source == 5'(item.index);
    int'(KILL_GLOBAL): return 1'b1;
    int'(KILL_FIRM): return account.firm == 8'(item.index);
    int'(KILL_GROUP): return account.group == 10'(item.index);
    default: return header.account == 12'(item.index);
  endcase
endfunction

task automatic test_kill_bound();
  /*verilator no_inline_task*/
  target_event_t events[$];
  int unsigned taken[PORTS];
  longint first_blocked[$];
  longint first_decided[$];
  int unsigned late_checked[$];
  int unsigned cancels_during = 0;

  target_answering(1'b0);
  wait_cycles(100);
  target_clear_monitors();
  fork
    target_kill_port(0, 110);
    target_kill_port(1, 110);
    target_kill_port(2, 110);
    target_kill_port(3, 110);
    begin
      wait_cycles(150);
      target_kill_event("global kill", int'(KILL_GLOBAL), 0, events);
      target_kill_event("firm 3 kill", int'(KILL_FIRM), 3, events);
      target_kill_event("group 5 kill", int'(KILL_GROUP), 5, events);
      target_kill_event("account 6 kill", int'(KILL_ACCOUNT), 6, events);
      target_kill_event("session 1 link drop", TARGET_LINK_DROP, 1, events);
    end
  join
  target_wait_sent();
  target_settle(50_000);

  foreach (events[number]) begin
    first_blocked.push_back(-1);
    first_decided.push_back(-1);
    late_checked.push_back(0);
  end

  // Decision is 21 cycles after sequencing
  foreach (target_audit[sequence_number]) begin
    audit_record_t record = target_audit[sequence_number];
    ingress_record_t sent;
    header_t header;
    longint decided;
    int source = int'(record.info.source);
    if (source >= PORTS) continue;
    if (taken[source] >= target_sent[source].size()) begin
      target_fail($sformatf(
                  "kill_bound: seq %0d from port %0d was never sent",
                  record.sequence_number,
                  record.info.source
                  ));
      continue;
    end
    sent = target_sent[source][taken[source]++];
    header = sent.beats[0];
    decided = longint'(record.cycle) + longint'(TARGET_DECISION_STAGE);
    foreach (events[number]) begin
      target_event_t item = events[number];
      bit held = decided >= item.start + 2 && decided < item.stop + 2;
      if (!target_in_scope(item, record, header)) continue;
      if (header.kind == TYPE_CANCEL) begin
        if (held) cancels_during += (record.info.outcome == REASON_ACCEPTED) ? 1 : 0;
        if (record.info.outcome == REASON_KILL) begin
          target_fail(
              $sformatf(
              "kill_bound: cancel seq %0d rejected as kill or disconnect", record.sequence_number));
        end
        continue;
      end
      if (decided >= item.start + longint'(TARGET_KILL_BOUND) && decided < item.stop) begin
        late_checked[number]++;
      end
      if (held && (first_decided[number] < 0 || decided - item.start < first_decided[number])) begin
        first_decided[number] = decided - item.start;
      end
      if (held && record.info.outcome != REASON_KILL) begin
        target_fail($sformatf(
                    "kill_bound: %s in cycle %0d, seq %0d decided in cycle %0d with reason %0d",
                    item.name,
                    item.start,
                    record.sequence_number,
                    decided,
                    record.info.outcome
                    ));
      end
      if (!held && decided >= item.start - 40 && decided < item.stop + 40 &&
          record.info.outcome == REASON_KILL) begin
        target_fail($sformatf(
                    "kill_bound: seq %0d decided in cycle %0d rejected by %s in cycle %0d",
                    record.sequence_number,
                    decided,
                    item.name,
                    item.start
                    ));
      end
      if (held && record.info.outcome == REASON_KILL &&
          (first_blocked[number] < 0 || decided - item.start < first_blocked[number])) begin
        first_blocked[number] = decided - item.start;
      end
    end
  end
  // The traffic does not always put an order in scope within 4 cycles of an
  // event, so the bound is judged on the first order decided after it.
  foreach (events[number]) begin
    $display(
        "kill_bound: %s in cycle %0d, first order in scope decided %0d cycles after it, first blocked %0d cycles after it, %0d orders decided 4 or more cycles after it checked",
        events[number].name, events[number].start, first_decided[number], first_blocked[number],
        late_checked[number]);
    if (late_checked[number] == 0)
      target_fail({"kill_bound: no order met the ", events[number].name});
    if (first_blocked[number] < 0 || first_blocked[number] != first_decided[number]) begin
      target_fail($sformatf(
                  "kill_bound: %s blocked its first order %0d cycles after it, the first decided came %0d cycles after it",
                  events[number].name,
                  first_blocked[number],
                  first_decided[number]
                  ));
    end
  end
  $display("kill_bound: %0d cancels accepted while a kill or disconnect held", cancels_during);
  if (cancels_during == 0) target_fail("kill_bound: no cancel was decided while a kill held");
  target_answering(1'b1);
endtask

// COMMIT WITHOUT A LOST CYCLE
task automatic target_commit_port(input int port, input int unsigned records);
  /*verilator no_inline_task*/
  for (int unsigned number = 0; number < records; number++) begin
    target_strategy_queue(port, target_order(
                          3'((number + port) % VENUES),
                          16'(number % 8),
                          12'((number + port) % 8),
                          1'(number % 2),
                          REFERENCE,
                          40'(target_random(
                              2
                          ) + 1),
                          target_client_id()
                          ));
  end
endtask

task automatic test_commit_no_gap();
  /*verilator no_inline_task*/
  target_account_t account;
  logic [63:0] commit_sequence;
  logic [63:0] first_sequence;
  logic [63:0] last_sequence;
  logic [63:0] switch_sequence;
  audit_record_t record;
  audit_record_t next;
  bit old_bank;
  bit switched = 1'b0;
  longint commit_cycle;
  int unsigned consecutive = 0;

  // Full tables in the shadow bank, account 5 taking one lot at most
  target_answering(1'b0);
  load_tables(shadow_bank);
  account = target_plain_account(5);
  account.group = 10'd5;
  account.firm = 8'd5;
  account.max_quantity = 40'd1;
  target_put_account(5, account);
  wait_cycles(50);
  target_clear_monitors();
  fork
    target_commit_port(0, 100);
    target_commit_port(1, 100);
    target_commit_port(2, 100);
    target_commit_port(3, 100);
    target_commit_port(4, 100);
    target_commit_port(5, 100);
    target_commit_port(6, 100);
    target_commit_port(7, 100);
    begin
      wait_cycles(300);
      target_commit();
    end
  join
  target_wait_sent();
  target_settle(50_000);
  u_host.read64(REG_COMMIT_SEQ, commit_sequence);

  if (target_commit_writes.size() != 1 || target_audit.size() == 0) begin
    target_fail($sformatf(
                "commit_no_gap: %0d commit writes, %0d audit records",
                target_commit_writes.size(),
                target_audit.size()
                ));
    return;
  end
  commit_cycle = target_commit_writes[0];
  void'(target_audit.first(first_sequence));
  void'(target_audit.last(last_sequence));
  old_bank = target_audit[first_sequence].info.bank;
  for (logic [63:0] number = first_sequence; number <= last_sequence; number++) begin
    if (!target_audit_find(number, record)) begin
      target_fail($sformatf("commit_no_gap: no audit record for seq %0d", number));
      continue;
    end
    if (!switched && record.info.bank != old_bank) begin
      switched = 1'b1;
      switch_sequence = number;
    end else if (switched && record.info.bank == old_bank) begin
      target_fail($sformatf("commit_no_gap: seq %0d back in the old bank", number));
    end
  end
  if (!switched) begin
    target_fail("commit_no_gap: the bank bit never changed");
    return;
  end
  void'(target_audit_find(switch_sequence, record));
  $display(
      "commit_no_gap: commit written in cycle %0d, first transaction of the new bank seq %0d in cycle %0d, COMMIT_SEQ %0d",
      commit_cycle, switch_sequence, record.cycle, commit_sequence);
  if (commit_sequence != switch_sequence)
    target_fail("commit_no_gap: COMMIT_SEQ is not the first sequence of the new bank");
  if (longint'(record.cycle) != commit_cycle + 2)
    target_fail("commit_no_gap: the new bank did not start 2 cycles after the commit");

  // Back to back across the switch
  for (logic [63:0] number = switch_sequence - 64; number < switch_sequence + 64; number++) begin
    if (!target_audit_find(number, record) || !target_audit_find(number + 1, next)) continue;
    if (next.cycle != record.cycle + 64'd1) begin
      target_fail($sformatf(
                  "commit_no_gap: seq %0d in cycle %0d, seq %0d in cycle %0d",
                  number,
                  record.cycle,
                  number + 1,
                  next.cycle
                  ));
    end else begin
      consecutive++;
    end
  end
  $display("commit_no_gap: %0d of 128 pairs around the switch sequenced in consecutive cycles",
           consecutive);
  if (consecutive != 128) target_fail("commit_no_gap: a cycle was lost around the switch");
  target_answering(1'b1);
endtask

// NOTIONAL EDGE
localparam int unsigned TARGET_NOTIONAL_FIRST = 350;  // exponents 0, -4 and -9
localparam logic [63:0] TARGET_EXACT_PRICE = 64'd67280421310721 * 64'd65537;
localparam logic [39:0] TARGET_EXACT_QUANTITY = 40'd219043332147;  // 3 x 17 x 641 x 6,700,417
localparam logic [31:0] TARGET_EXACT_MULTIPLIER = 32'd352317445;  // 5 x 257 x 274,177

function automatic void target_notional_case(input int exponent_slot, input logic [63:0] price,
                                             input logic [39:0] quantity, input string label);
  int exponents[3] = '{0, -4, -9};
  logic [31:0] multipliers[3] = '{32'hFFFF_FFFF, TARGET_EXACT_MULTIPLIER, 32'hFFFF_FFFF};
  logic [63:0] m9 = 64'(multipliers[exponent_slot]) * power_of_ten(
      32'(exponents[exponent_slot] + 9)
  );
  logic [7:0] want = target_notional_reason(price, quantity, m9, '1);
  logic [63:0] spare_price = price;
  target_add(target_order(
             3'd4,
             16'(TARGET_NOTIONAL_FIRST + exponent_slot),
             12'(TARGET_OPEN_ACCOUNT),
             spare_price[63],
             price,
             quantity,
             target_client_id()
             ), want, $sformatf(
             "exponent %0d, %s, price %0d", exponents[exponent_slot], label, $signed(price)));
endfunction

task automatic test_notional_edge();
  /*verilator no_inline_task*/
  logic [63:0] edge_price;
  logic [255:0] divisor;
  int unsigned overflow = 0;
  int unsigned limited = 0;

  target_base_tables();
  target_open_levels();
  target_put_instrument(TARGET_NOTIONAL_FIRST, target_open_instrument(0, 32'hFFFF_FFFF));
  target_put_instrument(TARGET_NOTIONAL_FIRST + 1, target_open_instrument(
                        -4, TARGET_EXACT_MULTIPLIER));
  target_put_instrument(TARGET_NOTIONAL_FIRST + 2, target_open_instrument(-9, 32'hFFFF_FFFF));
  target_commit();
  for (int index = 0; index < 3; index++)
    u_feed.update(16'(TARGET_NOTIONAL_FIRST + index), -64'd1000);
  target_answering(1'b0);
  wait_cycles(50);
  target_latencies.delete();

  // Exponent 0: the largest price whose notional stays at or below the edge
  divisor = 256'(TARGET_QUANTITY_MAX) * 256'(64'hFFFF_FFFF) * 256'(64'd1_000_000_000);
  edge_price = 64'((256'({128{1'b1}}) * 256'(100000)) / divisor);
  target_notional_case(0, -edge_price, TARGET_QUANTITY_MAX, "just below the edge");
  target_notional_case(0, -(edge_price + 64'd1), TARGET_QUANTITY_MAX, "just above the edge");
  target_notional_case(0, edge_price, TARGET_QUANTITY_MAX, "just below the edge");
  target_notional_case(0, edge_price + 64'd1, TARGET_QUANTITY_MAX, "just above the edge");

  // Exponent -4: price x quantity x multiplier is exactly 2^128 - 1
  target_notional_case(1, -TARGET_EXACT_PRICE, TARGET_EXACT_QUANTITY, "exactly at the edge");
  target_notional_case(1, -(TARGET_EXACT_PRICE + 64'd1), TARGET_EXACT_QUANTITY,
                       "one price step above");
  target_notional_case(1, -(TARGET_EXACT_PRICE - 64'd1), TARGET_EXACT_QUANTITY,
                       "one price step below");
  target_notional_case(1, TARGET_EXACT_PRICE, TARGET_EXACT_QUANTITY, "exactly at the edge");
  target_notional_case(1, TARGET_EXACT_PRICE + 64'd1, TARGET_EXACT_QUANTITY,
                       "one price step above");

  // Exponent -9: even the largest operands stay below the edge
  target_notional_case(2, SIGNED_MIN, TARGET_QUANTITY_MAX, "largest operands");
  target_notional_case(2, SIGNED_MAX, TARGET_QUANTITY_MAX, "largest positive operands");
  target_notional_case(2, -64'd1, 40'd1, "smallest operands");
  target_run_cases(6);

  foreach (target_latencies[index]) begin
    if (target_latencies[index] != target_latencies[0])
      target_fail("notional_edge: latency varies");
  end
  target_answering(1'b1);
endtask

// BUCKET PLANNER
// A key is {upper, lower}. The CRC is affine, so hash(upper, lower) is
// hash(upper, 0) XOR a term of lower alone, and the keys that land in a
// chosen bucket are found by table lookup instead of a search. The plan
// starts from the occupancy the model holds for the keys already live.
localparam int unsigned TARGET_PLAN_STEPS = 20_000;

typedef struct {
  logic [47:0] upper;
  logic [15:0] lower;
  int table_index;  // table and bucket the key was placed in
  int unsigned bucket;
} target_plan_key_t;

typedef struct {
  int table_index;
  int unsigned bucket;
  int unsigned fill;
} target_goal_t;

bit target_plan_index;  // client-ID index when set, position store otherwise
logic [2:0] target_plan_session;
int unsigned target_plan_bits;
int unsigned target_plan_ways;
logic [47:0] target_plan_upper_first;
logic [47:0] target_plan_upper_last;
int unsigned target_plan_lower_first;
logic [31:0] target_plan_lower_hash[65536];
int unsigned target_plan_sorted[2][65536];
int unsigned target_plan_start[2][32769];
int unsigned target_plan_fill[2][32768];
bit target_plan_used[logic [63:0]];
target_plan_key_t target_plan[$];

function automatic logic [31:0] target_plan_hash(input logic [47:0] upper,
                                                 input logic [15:0] lower);
  if (target_plan_index) return index_hash(target_plan_session, {upper, lower});
  return position_hash(upper[11:0], lower);
endfunction

function automatic int unsigned target_plan_bucket(input logic [31:0] hash, input int table_index);
  return int'((hash >> (table_index * target_plan_bits)) & ((32'd1 << target_plan_bits) - 1));
endfunction

function automatic void target_plan_setup();
  logic [31:0] base = target_plan_hash('0, '0);
  int unsigned buckets = 1 << target_plan_bits;
  int unsigned count[2][32769];
  for (int table_index = 0; table_index < 2; table_index++) begin
    for (int unsigned bucket = 0; bucket <= buckets; bucket++) count[table_index][bucket] = 0;
    for (int unsigned bucket = 0; bucket < buckets; bucket++) begin
      target_plan_fill[table_index][bucket] = target_plan_index ?
          $countones(scoreboard.model.index_store.used[table_index][bucket]) :
          $countones(scoreboard.model.position_store.used[table_index][bucket]);
    end
  end
  for (int unsigned lower = 0; lower < 65536; lower++) begin
    target_plan_lower_hash[lower] = target_plan_hash('0, 16'(lower)) ^ base;
    for (int table_index = 0; table_index < 2; table_index++) begin
      count[table_index][target_plan_bucket(target_plan_lower_hash[lower], table_index)+1]++;
    end
  end
  for (int table_index = 0; table_index < 2; table_index++) begin
    target_plan_start[table_index][0] = 0;
    for (int unsigned bucket = 1; bucket <= buckets; bucket++) begin
      target_plan_start[table_index][bucket] = target_plan_start[table_index][bucket-1] +
          count[table_index][bucket];
      count[table_index][bucket] = 0;
    end
    for (int unsigned lower = 0; lower < 65536; lower++) begin
      int unsigned bucket = target_plan_bucket(target_plan_lower_hash[lower], table_index);
      target_plan_sorted[table_index][target_plan_start[table_index][bucket]+count[table_index][bucket+1]] = lower;
      count[table_index][bucket+1]++;
    end
  end
  target_plan_used.delete();
  target_plan.delete();
endfunction

// First keys, in a fixed order, that hash to a bucket of one table
function automatic int unsigned target_plan_candidates(
    input int table_index, input int unsigned bucket, input int unsigned wanted,
    output target_plan_key_t found[$]);
  found.delete();
  for (logic [47:0] upper = target_plan_upper_first; upper <= target_plan_upper_last; upper++) begin
    logic [31:0] upper_hash = target_plan_hash(upper, '0);
    int unsigned lower_bucket = bucket ^ target_plan_bucket(upper_hash, table_index);
    for (
        int unsigned position = target_plan_start[table_index][lower_bucket];
        position < target_plan_start[table_index][lower_bucket+1];
        position++
    ) begin
      int unsigned lower = target_plan_sorted[table_index][position];
      target_plan_key_t key;
      if (lower < target_plan_lower_first || target_plan_used.exists({upper, 16'(lower)})) continue;
      key.upper = upper;
      key.lower = 16'(lower);
      key.table_index = -1;
      key.bucket = 0;
      found.push_back(key);
      if (found.size() >= wanted) return found.size();
    end
  end
  return found.size();
endfunction

// Placement rule of the specification: fewer used ways, table 0 on a tie
function automatic bit target_plan_insert(inout target_plan_key_t key);
  logic [31:0] hash = target_plan_hash(key.upper, key.lower);
  int unsigned bucket_0 = target_plan_bucket(hash, 0);
  int unsigned bucket_1 = target_plan_bucket(hash, 1);
  if (target_plan_fill[0][bucket_0] >= target_plan_ways &&
      target_plan_fill[1][bucket_1] >= target_plan_ways) begin
    return 1'b0;
  end
  key.table_index = (target_plan_fill[1][bucket_1] < target_plan_fill[0][bucket_0]) ? 1 : 0;
  key.bucket = (key.table_index == 1) ? bucket_1 : bucket_0;
  target_plan_fill[key.table_index][key.bucket]++;
  target_plan_used[{key.upper, key.lower}] = 1'b1;
  target_plan.push_back(key);
  return 1'b1;
endfunction

// Insertion order that fills both candidate buckets of the target key
function automatic bit target_plan_fill_both(input logic [47:0] upper, input logic [15:0] lower);
  logic [31:0] hash = target_plan_hash(upper, lower);
  target_goal_t goals[$];
  target_plan_key_t found[$];
  int unsigned steps = 0;
  target_plan_used[{upper, lower}] = 1'b1;
  goals.push_back('{1, target_plan_bucket(hash, 1), target_plan_ways});
  goals.push_back('{0, target_plan_bucket(hash, 0), target_plan_ways});
  while (goals.size() > 0 &&
  steps++
  < TARGET_PLAN_STEPS) begin
    target_goal_t goal = goals[$];
    int unsigned fill = target_plan_fill[goal.table_index][goal.bucket];
    int unsigned needed;
    bit placed = 1'b0;
    if (fill >= goal.fill) begin
      void'(goals.pop_back());
      continue;
    end

    // A key lands in table 0 when its table-1 bucket is at least as full,
    // and in table 1 when its table-0 bucket is fuller.
    needed = (goal.table_index == 0) ? fill : fill + 1;
    void'(target_plan_candidates(goal.table_index, goal.bucket, 64, found));
    if (found.size() == 0) return 1'b0;
    foreach (found[number]) begin
      logic [31:0] key_hash = target_plan_hash(found[number].upper, found[number].lower);
      int unsigned other = target_plan_bucket(key_hash, 1 - goal.table_index);
      if (target_plan_bucket(key_hash, goal.table_index) != goal.bucket) return 1'b0;
      if (target_plan_fill[1-goal.table_index][other] >= needed) begin
        if (!target_plan_insert(found[number])) return 1'b0;
        placed = 1'b1;
        break;
      end
    end
    if (!placed) begin
      logic [31:0] key_hash = target_plan_hash(found[0].upper, found[0].lower);
      goals.push_back('{1 - goal.table_index, target_plan_bucket(key_hash, 1 - goal.table_index),
                      needed});
    end
  end
  return target_plan_fill[0][target_plan_bucket(
      hash, 0
  )] == target_plan_ways && target_plan_fill[1][target_plan_bucket(
      hash, 1
  )] == target_plan_ways;
endfunction

// BUCKET FULL AND RELEASE
localparam int unsigned TARGET_BUCKET_ACCOUNT = 4000;
localparam int unsigned TARGET_BUCKET_INSTRUMENT = 60000;
localparam int TARGET_BUCKET_PORT = 4;
localparam int TARGET_BUCKET_VENUE = 1;
localparam int TARGET_INDEX_PORT = 5;
localparam int TARGET_INDEX_VENUE = 2;
localparam logic [47:0] TARGET_INDEX_UPPER = 48'h5500_0000_0000;

task automatic target_wait_canceled(input logic [2:0] venue, input logic [63:0] after,
                                    output bit found);
  /*verilator no_inline_task*/
  int source = int'(SOURCE_REPORT_BASE) + int'(venue);
  int unsigned checked = 0;
  found = 1'b0;
  for (int waited = 0; waited < 20_000 && !found; waited++) begin
    @(posedge clk);
    while (checked < target_audit_of[source].size()) begin
      audit_record_t record = target_audit_of[source][checked++];
      if (record.sequence_number >= after && record.info.kind == TYPE_CANCELED) found = 1'b1;
    end
  end
endtask

// Every planned order is accepted, in plan order, on one port
task automatic target_send_plan(input int port, input ingress_record_t orders[$]);
  /*verilator no_inline_task*/
  audit_record_t record;
  bit found;
  int unsigned base = target_sent[port].size();
  foreach (orders[number]) target_strategy_queue(port, orders[number]);
  foreach (orders[number]) begin
    target_outcome_of(port, base + number, record, found);
    if (!found) begin
      target_fail($sformatf("planned order %0d never decided", number));
      break;
    end
    if (record.info.outcome != REASON_ACCEPTED) begin
      target_fail($sformatf(
                  "planned order %0d rejected with reason %0d", number, record.info.outcome));
    end
  end
endtask

task automatic test_bucket_full_release();
  /*verilator no_inline_task*/
  bit accounts_done[int];
  bit instruments_done[int];
  ingress_record_t orders[$];
  ingress_record_t released;
  audit_record_t record;
  longint latency;
  logic [63:0] from_sequence;
  bit found;
  int release_number = -1;

  // Position store: 4 ways in each of two buckets
  target_plan_index = 1'b0;
  target_plan_bits = POSITION_BUCKET_BITS;
  target_plan_ways = POSITION_WAYS;
  target_plan_upper_first = 48'd64;
  target_plan_upper_last = 48'(ACCOUNTS - 1);
  target_plan_lower_first = 1024;
  target_plan_setup();
  for (int check = 0; check < 8; check++) begin
    logic [47:0] upper = 48'(target_random(ACCOUNTS));
    logic [15:0] lower = 16'(target_random(65536));
    if (target_plan_hash(
            upper, lower
        ) != (target_plan_hash(
            upper, '0
        ) ^ target_plan_lower_hash[lower])) begin
      target_fail("bucket_full_release: the position hash is not affine");
      return;
    end
  end
  if (!target_plan_fill_both(48'(TARGET_BUCKET_ACCOUNT), 16'(TARGET_BUCKET_INSTRUMENT))) begin
    target_fail("bucket_full_release: no plan fills both position buckets");
    return;
  end
  $display("bucket_full_release: %0d position keys fill both buckets of account %0d instrument %0d",
           target_plan.size(), TARGET_BUCKET_ACCOUNT, TARGET_BUCKET_INSTRUMENT);

  // Every account and instrument of the plan, plain
  target_base_tables();
  accounts_done[int'(TARGET_BUCKET_ACCOUNT)] = 1'b1;
  instruments_done[int'(TARGET_BUCKET_INSTRUMENT)] = 1'b1;
  target_put_account(TARGET_BUCKET_ACCOUNT, target_plain_account(TARGET_BUCKET_ACCOUNT));
  target_put_instrument(TARGET_BUCKET_INSTRUMENT, target_plain_instrument());
  foreach (target_plan[number]) begin
    int account = int'(target_plan[number].upper[11:0]);
    int instrument = int'(target_plan[number].lower);
    if (!accounts_done.exists(account)) begin
      target_put_account(account, target_plain_account(account));
      accounts_done[account] = 1'b1;
    end
    if (!instruments_done.exists(instrument)) begin
      target_put_instrument(instrument, target_plain_instrument());
      instruments_done[instrument] = 1'b1;
    end
  end
  target_commit();
  foreach (instruments_done[instrument]) u_feed.update(16'(instrument), REFERENCE);
  target_answering(1'b0);
  set_answering(TARGET_BUCKET_VENUE, 1'b1);
  target_quick_acks(TARGET_BUCKET_VENUE);
  wait_cycles(100);
  target_clear_monitors();

  foreach (target_plan[number]) begin
    orders.push_back(target_order(
                     3'(TARGET_BUCKET_VENUE),
                     target_plan[number].lower,
                     target_plan[number].upper[11:0],
                     1'b0,
                     REFERENCE,
                     40'd1,
                     target_client_id()
                     ));
    if (release_number < 0 && target_plan[number].table_index == 0 &&
        target_plan[number].bucket == target_plan_bucket(
            target_plan_hash(48'(TARGET_BUCKET_ACCOUNT), 16'(TARGET_BUCKET_INSTRUMENT)), 0
        )) begin
      release_number = number;
    end
  end
  target_send_plan(TARGET_BUCKET_PORT, orders);
  wait_cycles(50);

  target_decide(TARGET_BUCKET_PORT, target_order(
                3'(TARGET_BUCKET_VENUE),
                16'(TARGET_BUCKET_INSTRUMENT),
                12'(TARGET_BUCKET_ACCOUNT),
                1'b0,
                REFERENCE,
                40'd1,
                target_client_id()
                ), REASON_POSITION_FULL,
                "bucket_full_release: order with both position buckets full", latency);

  // Cancel one order of the table-0 bucket and let the venue end it
  released = orders[release_number];
  from_sequence = target_next_sequence();
  target_decide(TARGET_BUCKET_PORT, target_follow(TYPE_CANCEL, released, '0, '0), REASON_ACCEPTED,
                "bucket_full_release: cancel of an order in the full bucket", latency);
  target_wait_canceled(3'(TARGET_BUCKET_VENUE), from_sequence, found);
  if (!found) target_fail("bucket_full_release: the venue never ended the cancelled order");
  wait_cycles(50);
  target_decide(TARGET_BUCKET_PORT, target_order(
                3'(TARGET_BUCKET_VENUE),
                16'(TARGET_BUCKET_INSTRUMENT),
                12'(TARGET_BUCKET_ACCOUNT),
                1'b1,
                REFERENCE,
                40'd1,
                target_client_id()
                ), REASON_ACCEPTED, "bucket_full_release: order after the release", latency);
  wait_cycles(50);
  exposure_query(12'(TARGET_BUCKET_ACCOUNT), 16'(TARGET_BUCKET_INSTRUMENT));

  // Client-ID index: 8 ways in each of two buckets, on one session
  target_plan_index = 1'b1;
  target_plan_session = 3'(TARGET_INDEX_PORT);
  target_plan_bits = INDEX_BUCKET_BITS;
  target_plan_ways = INDEX_WAYS;
  target_plan_upper_first = TARGET_INDEX_UPPER;
  target_plan_upper_last = TARGET_INDEX_UPPER + 48'd1_000_000;
  target_plan_lower_first = 0;
  target_plan_setup();
  if (!target_plan_fill_both(TARGET_INDEX_UPPER - 48'd1, 16'd0)) begin
    target_fail("bucket_full_release: no plan fills both index buckets");
    return;
  end
  $display("bucket_full_release: %0d client IDs fill both index buckets of client ID %h",
           target_plan.size(), {TARGET_INDEX_UPPER - 48'd1, 16'd0});
  set_answering(TARGET_INDEX_VENUE, 1'b1);
  target_quick_acks(TARGET_INDEX_VENUE);
  orders.delete();
  release_number = -1;
  foreach (target_plan[number]) begin
    orders.push_back(target_order(
                     3'(TARGET_INDEX_VENUE),
                     16'd0,
                     12'd0,
                     1'b0,
                     REFERENCE,
                     40'd1,
                     {
                       target_plan[number].upper, target_plan[number].lower
                     }
                     ));
    if (release_number < 0 && target_plan[number].table_index == 1 &&
        target_plan[number].bucket == target_plan_bucket(
            target_plan_hash(TARGET_INDEX_UPPER - 48'd1, 16'd0), 1
        )) begin
      release_number = number;
    end
  end
  target_send_plan(TARGET_INDEX_PORT, orders);
  wait_cycles(50);
  target_decide(TARGET_INDEX_PORT, target_order(
                3'(TARGET_INDEX_VENUE),
                16'd0,
                12'd0,
                1'b0,
                REFERENCE,
                40'd1,
                {
                  TARGET_INDEX_UPPER - 48'd1, 16'd0
                }
                ), REASON_INDEX_FULL, "bucket_full_release: order with both index buckets full",
                latency);
  released = orders[release_number];
  from_sequence = target_next_sequence();
  target_decide(TARGET_INDEX_PORT, target_follow(TYPE_CANCEL, released, '0, '0), REASON_ACCEPTED,
                "bucket_full_release: cancel of an order in the full index bucket", latency);
  target_wait_canceled(3'(TARGET_INDEX_VENUE), from_sequence, found);
  if (!found) target_fail("bucket_full_release: the venue never ended the cancelled index order");
  wait_cycles(50);
  target_decide(TARGET_INDEX_PORT, target_order(
                3'(TARGET_INDEX_VENUE),
                16'd0,
                12'd0,
                1'b0,
                REFERENCE,
                40'd1,
                {
                  TARGET_INDEX_UPPER - 48'd1, 16'd0
                }
                ), REASON_ACCEPTED, "bucket_full_release: index order after the release", latency);
  target_answering(1'b1);
endtask

// STALENESS AND COLLAR EDGES
localparam int unsigned TARGET_STALE_FIRST = 360;  // positive and negative reference
localparam int unsigned TARGET_COLLAR_FIRST = 362;  // 1% collar, then a minimum width of 7
localparam logic [31:0] TARGET_STALE_THRESHOLD = 32'd588;  // ages 588 and 589 both occur
localparam logic [15:0] TARGET_COLLAR_BP = 16'd100;
localparam logic [63:0] TARGET_COLLAR_WIDTH = 64'd7;
localparam int TARGET_EDGE_PORT = 7;

// PTP time during a cycle that starts some edges from now, as the testbench drives it
function automatic logic [63:0] target_ptp_ahead(input int unsigned cycles);
  return PTP_START + (ptp_picoseconds + 64'(cycles) * 64'd2604) / 64'd1000;
endfunction

// Cycles by which the order is stamped later than aimed, learnt from each case
longint target_stale_lag = 0;

// A reference exactly at the threshold, or one ns past it, when the order is stamped.
// At 2.604 ns a cycle the age steps by 2 or 3 ns, so an exact age is met only
// for some phases of the feed update, and each attempt starts one to four
// cycles later than the one before to move the phase.
task automatic target_stale_case(input logic [15:0] instrument, input logic [63:0] ref_price,
                                 input int unsigned past, output bit covered);
  /*verilator no_inline_task*/
  covered = 1'b0;
  for (int attempt = 0; attempt < 24 && !covered; attempt++) begin
    longint now;
    longint target_cycle = -1;
    logic [63:0] arrival;
    audit_record_t record;
    bit found;
    int unsigned number;
    logic [63:0] age;
    logic [7:0] want;
    repeat (1 + attempt % 4) @(negedge clk);
    u_feed.update(instrument, ref_price);
    @(negedge clk);
    arrival = target_feed_ptp;
    now = longint'(cycle_now);
    for (int unsigned ahead = 16; ahead < 400 && target_cycle < 0; ahead++) begin
      if (target_ptp_ahead(ahead) - arrival == 64'(TARGET_STALE_THRESHOLD) + 64'(past)) begin
        target_cycle = now + longint'(ahead);
      end
    end
    if (target_cycle < 0) continue;

    // Beat 0 goes out in cycle t - 9, so the last beat is taken in t - 2
    while (longint'(cycle_now) < target_cycle - 10 - target_stale_lag) @(negedge clk);
    @(posedge clk);
    number = target_sent[TARGET_EDGE_PORT].size();
    target_strategy_send(TARGET_EDGE_PORT, target_order(
                         3'd5, instrument, 12'd0, 1'b0, ref_price, 40'd1, target_client_id()));
    target_outcome_of(TARGET_EDGE_PORT, number, record, found);
    if (!found) begin
      target_fail("stale_edge: order never decided");
      return;
    end
    target_stale_lag += longint'(record.cycle) - target_cycle;
    age  = record.ptp - arrival;
    want = (age > 64'(TARGET_STALE_THRESHOLD)) ? REASON_STALE : REASON_ACCEPTED;
    $display("stale_edge: reference %0d, age %0d ns at threshold %0d, reason %0d",
             $signed(ref_price), age, TARGET_STALE_THRESHOLD, record.info.outcome);
    if (record.info.outcome != want) begin
      target_fail(
          $sformatf(
          "stale_edge: age %0d ns gave reason %0d, expected %0d", age, record.info.outcome, want));
    end
    covered = age == 64'(TARGET_STALE_THRESHOLD) + 64'(past);
    wait_cycles(30);
  end
  if (!covered) target_fail($sformatf("stale_edge: age of threshold + %0d ns never reached", past));
endtask

function automatic void target_collar_case(
    input logic [15:0] instrument, input logic [63:0] reference, input logic [63:0] price,
    input logic [15:0] collar_bp, input logic [63:0] min_width);
  logic [7:0] want = target_collar_outside(
      price, reference, collar_bp, min_width
  ) ? REASON_COLLAR : REASON_ACCEPTED;
  target_add(target_order(3'd5, instrument, 12'd0, price[63], price, 40'd1, target_client_id()),
             want, $sformatf(
             "stale_edge: collar, reference %0d, price %0d", $signed(reference), $signed(price)));
endfunction

task automatic test_stale_edge();
  /*verilator no_inline_task*/
  target_instrument_t setting;
  logic [63:0] references[2] = '{TARGET_WIDE_REFERENCE, -TARGET_WIDE_REFERENCE};
  logic [63:0] narrow[2] = '{REFERENCE, -REFERENCE};
  logic [63:0] distance;
  bit covered;

  target_base_tables();
  setting = target_plain_instrument();
  setting.stale_threshold = TARGET_STALE_THRESHOLD;
  setting.collar_bp = 16'd0;
  setting.collar_min_width = '1;
  target_put_instrument(TARGET_STALE_FIRST, setting);
  target_put_instrument(TARGET_STALE_FIRST + 1, setting);
  setting = target_plain_instrument();
  setting.collar_bp = TARGET_COLLAR_BP;
  target_put_instrument(TARGET_COLLAR_FIRST, setting);
  target_put_instrument(TARGET_COLLAR_FIRST + 1, setting);
  setting.collar_bp = 16'd0;
  setting.collar_min_width = TARGET_COLLAR_WIDTH;
  target_put_instrument(TARGET_COLLAR_FIRST + 2, setting);
  target_put_instrument(TARGET_COLLAR_FIRST + 3, setting);
  target_commit();
  u_feed.update(16'(TARGET_COLLAR_FIRST), references[0]);
  u_feed.update(16'(TARGET_COLLAR_FIRST + 1), references[1]);
  u_feed.update(16'(TARGET_COLLAR_FIRST + 2), narrow[0]);
  u_feed.update(16'(TARGET_COLLAR_FIRST + 3), narrow[1]);
  target_answering(1'b0);
  wait_cycles(100);
  target_clear_monitors();

  // Staleness: equal to the threshold is not stale, one ns more is
  for (int sign = 0; sign < 2; sign++) begin
    target_stale_case(16'(TARGET_STALE_FIRST + sign), narrow[sign], 0, covered);
    target_stale_case(16'(TARGET_STALE_FIRST + sign), narrow[sign], 1, covered);
  end

  // Collar: distance x 10^4 against |reference| x bp, and the minimum width
  distance = magnitude(references[0]) * 64'(TARGET_COLLAR_BP) / 64'd10000;
  for (int sign = 0; sign < 2; sign++) begin
    for (int step = 0; step < 2; step++) begin
      target_collar_case(16'(TARGET_COLLAR_FIRST + sign), references[sign],
                         references[sign] + distance + 64'(step), TARGET_COLLAR_BP, 64'd0);
      target_collar_case(16'(TARGET_COLLAR_FIRST + sign), references[sign],
                         references[sign] - distance - 64'(step), TARGET_COLLAR_BP, 64'd0);
      target_collar_case(16'(TARGET_COLLAR_FIRST + 2 + sign), narrow[sign],
                         narrow[sign] + TARGET_COLLAR_WIDTH + 64'(step), 16'd0,
                         TARGET_COLLAR_WIDTH);
      target_collar_case(16'(TARGET_COLLAR_FIRST + 2 + sign), narrow[sign],
                         narrow[sign] - TARGET_COLLAR_WIDTH - 64'(step), 16'd0,
                         TARGET_COLLAR_WIDTH);
    end
  end
  target_run_cases(TARGET_EDGE_PORT);
  target_answering(1'b1);
endtask

// RESET IN MID-TRAFFIC
localparam int TARGET_ACCESS_PORTS = 21;  // 8 strategy, 8 report, feed, two AXI4-Lite, two load
localparam int TARGET_FEED_ACCESS = 16;
localparam int TARGET_HOST_WRITE_ACCESS = 17;
localparam int TARGET_HOST_READ_ACCESS = 18;
localparam int TARGET_LOAD_WRITE_ACCESS = 19;
localparam int TARGET_LOAD_READ_ACCESS = 20;

bit target_ready_watch = 1'b0;
int unsigned target_ready_violations;
string target_ready_first;
longint target_first_access[TARGET_ACCESS_PORTS];
bit target_audit_in_burst;
bit target_load_in_burst;

always @(posedge clk) begin
  logic [TARGET_ACCESS_PORTS-1:0] transfers;
  automatic bit counting = rst_n && edges_high == 2'd2;
  transfers = {
    s_axi_load_arvalid && s_axi_load_arready,
    s_axi_load_awvalid && s_axi_load_awready,
    s_axil_arvalid && s_axil_arready,
    s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready,
    feed_valid && feed_ready,
    s_report_tvalid & s_report_tready,
    s_strategy_tvalid & s_strategy_tready
  };

  // Nothing may be ready from_sequence the cycle with count 4,096
  if (target_ready_watch && (!counting || cycle_now < 64'(INIT_CYCLES))) begin
    automatic
    logic [22:0]
    readies = {
      s_axi_load_arready,
      s_axi_load_wready,
      s_axi_load_awready,
      s_axil_arready,
      s_axil_wready,
      s_axil_awready,
      feed_ready,
      s_report_tready,
      s_strategy_tready
    };
    if (readies != '0) begin
      if (target_ready_violations == 0) begin
        target_ready_first = $sformatf("ready bits %06h in cycle %0d (rst_n %0b)", readies,
                                       $signed(cycle_now), rst_n);
      end
      target_ready_violations++;
    end
  end
  if (counting && cycle_now >= 64'(INIT_CYCLES)) target_ready_watch = 1'b0;
  if (counting) begin
    for (int access = 0; access < TARGET_ACCESS_PORTS; access ++) begin
      if (transfers[access] && target_first_access[access] < 0) begin
        target_first_access[access] = longint'(cycle_now);
      end
    end
  end

  // Bursts in flight on the audit master and the load slave
  if (!rst_n) begin
    target_audit_in_burst = 1'b0;
    target_load_in_burst  = 1'b0;
  end else begin
    if (m_axi_audit_awvalid && m_axi_audit_awready) target_audit_in_burst = 1'b1;
    if (m_axi_audit_wvalid && m_axi_audit_wready && m_axi_audit_wlast) target_audit_in_burst = 1'b0;
    if (s_axi_load_awvalid && s_axi_load_awready) target_load_in_burst = 1'b1;
    if (s_axi_load_wvalid && s_axi_load_wready && s_axi_load_wlast) target_load_in_burst = 1'b0;
  end
end

// New orders and cancels of earlier ones, queued on every port
task automatic target_port_traffic(input int unsigned per_port);
  /*verilator no_inline_task*/
  for (int port = 0; port < PORTS; port++) begin
    ingress_record_t orders[$];
    for (int unsigned number = 0; number < per_port; number++) begin
      if (orders.size() > 2 && target_random(100) < 25) begin
        target_strategy_queue(port, target_follow(
                              TYPE_CANCEL, orders[target_random(orders.size())], '0, '0));
      end else begin
        ingress_record_t order = target_order(
            3'(target_random(
                VENUES
            )),
            16'(target_random(
                8
            )),
            12'(target_random(
                8
            )),
            1'(target_random(
                2
            )),
            REFERENCE + 64'(target_random(
                5
            )),
            40'(1 + target_random(
                20
            )),
            target_client_id()
        );
        orders.push_back(order);
        target_strategy_queue(port, order);
      end
    end
  end
endtask

// Queued records are dropped. A record that is half sent goes on after the
// sweep, and its remaining beats are the first transfer of its port.
task automatic target_drop_queued();
  /*verilator no_inline_task*/
  for (int source = 0; source < TARGET_SOURCES; source++) begin
    bit busy = (source < PORTS) ? target_strategy_busy(source) : target_report_busy(source - PORTS);
    target_send_queue[source].delete();
    target_send_posted[source] = target_send_finished[source] + ((busy && source < PORTS) ? 1 : 0);
  end
endtask

task automatic target_feed_traffic();
  /*verilator no_inline_task*/
  forever u_feed.update(16'(target_random(8)), REFERENCE + 64'(target_random(3)));
endtask

task automatic target_host_traffic();
  /*verilator no_inline_task*/
  logic [31:0] value;
  forever begin
    u_host.read_ok(REG_STATUS, value);
    u_host.read_ok(REG_RING_PRODUCER, value);
    u_host.write_ok(REG_IRQ_ENABLE, 32'd0);
  end
endtask

task automatic target_load_traffic();
  /*verilator no_inline_task*/
  logic [63:0] words[$];
  words = '{64'd1_000_000, '1, 64'hFFFF_FFFF, '1, 64'hFFFF_FFFF, 64'd0, 64'd0, 64'd0};
  forever begin
    u_load.load_entry(shadow_bank, LOAD_GROUPS, 1 + target_random(8), 8, words);
    wait_cycles(target_random(3));
  end
endtask

// Every master of the testbench drops its valid
task automatic target_idle_masters();
  /*verilator no_inline_task*/
  u_feed.feed_valid <= 1'b0;
  u_host.awvalid <= 1'b0;
  u_host.wvalid <= 1'b0;
  u_host.bready <= 1'b0;
  u_host.arvalid <= 1'b0;
  u_host.rready <= 1'b0;
  u_load.awvalid <= 1'b0;
  u_load.wvalid <= 1'b0;
  u_load.wlast <= 1'b0;
  u_load.bready <= 1'b0;
  u_load.arvalid <= 1'b0;
  u_load.rready <= 1'b0;
  u_load.write_busy = 1'b0;
endtask

task automatic target_first_order_if_idle(input int port);
  /*verilator no_inline_task*/
  if (!target_strategy_busy(port)) begin
    target_strategy_send(port, target_order(
                         3'(port), 16'd1, 12'd1, 1'b0, REFERENCE, 40'd1, target_client_id()));
  end
endtask

task automatic target_report_if_idle(input int venue);
  /*verilator no_inline_task*/
  ingress_record_t record = report_record(
      TYPE_ACK, 16'd1, 12'd1, handle_word(17'(100 + venue), 16'd0, 16'd0), '0, '0, 64'(venue)
  );
  if (!target_report_busy(venue)) target_report_send(venue, record);
endtask

// The host and load models serve one access at a time, so a read queued
// behind a write would present late. These reads drive the read channels
// themselves, alongside the write the model is serving.
task automatic target_host_read_now(input logic [11:0] address, output logic [31:0] data,
                                    output logic [1:0] response);
  /*verilator no_inline_task*/
  @(negedge clk);
  u_host.araddr  = address;
  u_host.arvalid = 1'b1;
  u_host.rready  = 1'b1;
  do @(posedge clk); while (!s_axil_arready);
  @(negedge clk);
  u_host.arvalid = 1'b0;
  while (!s_axil_rvalid) @(posedge clk);
  data = s_axil_rdata;
  response = s_axil_rresp;
  @(negedge clk);
  u_host.rready = 1'b0;
endtask

task automatic target_load_read_now(input logic [31:0] address, input int unsigned beats,
                                    output logic [63:0] words[$], output logic [1:0] response);
  /*verilator no_inline_task*/
  logic [3:0] id = u_load.next_id++;
  words.delete();
  response = 2'b00;
  @(negedge clk);
  u_load.arid = id;
  u_load.araddr = address;
  u_load.arlen = 8'(beats - 1);
  u_load.arsize = 3'd3;
  u_load.arburst = 2'd1;
  u_load.arvalid = 1'b1;
  do @(posedge clk); while (!s_axi_load_arready);
  @(negedge clk);
  u_load.arvalid = 1'b0;
  u_load.rready  = 1'b1;
  while (words.size() < beats) begin
    @(posedge clk);
    if (s_axi_load_rvalid) begin
      words.push_back(s_axi_load_rdata);
      if (s_axi_load_rresp != 2'b00) response = s_axi_load_rresp;
      if (s_axi_load_rid != id) response = 2'b11;
    end
  end
  @(negedge clk);
  u_load.rready = 1'b0;
endtask

typedef struct {
  logic [11:0] address;
  logic [31:0] want;
  string name;
} target_register_t;

function automatic target_register_t target_register(input logic [11:0] address,
                                                     input logic [31:0] want, input string name);
  target_register_t item;
  item.address = address;
  item.want = want;
  item.name = name;
  return item;
endfunction

task automatic target_check_registers(input target_register_t registers[$]);
  /*verilator no_inline_task*/
  foreach (registers[number]) begin
    logic [31:0] value;
    u_host.read_ok(registers[number].address, value);
    if (value != registers[number].want) begin
      target_fail($sformatf(
                  "reset_ports: %s reads %08h after reset, expected %08h",
                  registers[number].name,
                  value,
                  registers[number].want
                  ));
    end
  end
endtask

task automatic target_reset_round(input int round);
  /*verilator no_inline_task*/
  target_register_t registers[$];
  logic [31:0] value;
  bit all_mid = 1'b0;
  bit strategy_mid;
  bit report_mid;
  bit host_mid;
  bit feed_mid;

  // Traffic on every port
  u_audit.stall_percent = 30;
  target_port_traffic(300);
  fork
    begin
      fork
        target_feed_traffic();
        target_host_traffic();
        target_load_traffic();
      join
    end
  join_none
  wait_cycles(300 + target_random(200));

  // Reset in a cycle in which every port is in the middle of a transfer
  for (int waited = 0; waited < 20_000 && !all_mid; waited++) begin
    @(negedge clk);
    strategy_mid = 1'b0;
    report_mid   = 1'b0;
    for (int source = 0; source < PORTS; source++) begin
      if (target_ingress_beats[source] != 0) strategy_mid = 1'b1;
      if (target_ingress_beats[PORTS+source] != 0) report_mid = 1'b1;
    end
    host_mid = s_axil_arvalid || s_axil_awvalid || s_axil_rready || s_axil_bready;
    feed_mid = feed_valid;
    all_mid = target_audit_in_burst && strategy_mid && report_mid && host_mid && feed_mid &&
        target_load_in_burst;
  end
  $display(
      "reset_ports: round %0d reset in cycle %0d, in flight: audit burst %0b, strategy record %0b, report record %0b, AXI4-Lite %0b, feed %0b, load burst %0b",
      round, cycle_now, target_audit_in_burst, strategy_mid, report_mid, host_mid, feed_mid,
      target_load_in_burst);
  if (!all_mid) target_fail("reset_ports: not every port was in the middle of a transfer at reset");

  // Reset, with every ready watched until the cycle with count 4,096
  disable fork;
  rst_n <= 1'b0;
  target_idle_masters();
  target_drop_queued();
  target_ready_watch = 1'b1;
  target_ready_violations = 0;
  for (int access = 0; access < TARGET_ACCESS_PORTS; access ++) target_first_access[access] = -1;
  reset_gate();
  u_audit.stall_percent = 0;
  u_audit.ring_base = '0;
  u_audit.ring_records = 128;
  target_clear_monitors();

  // An access on every port, waiting from from_sequence the sweep ends
  while (cycle_now < 64'(INIT_CYCLES) - 64'd6) @(negedge clk);
  fork
    target_first_order_if_idle(0);
    target_first_order_if_idle(1);
    target_first_order_if_idle(2);
    target_first_order_if_idle(3);
    target_first_order_if_idle(4);
    target_first_order_if_idle(5);
    target_first_order_if_idle(6);
    target_first_order_if_idle(7);
    target_report_if_idle(0);
    target_report_if_idle(1);
    target_report_if_idle(2);
    target_report_if_idle(3);
    target_report_if_idle(4);
    target_report_if_idle(5);
    target_report_if_idle(6);
    target_report_if_idle(7);
    u_feed.update(16'd2, REFERENCE);
    u_host.write_ok(REG_RING_LOW_WATER, 32'd0);
    begin
      logic [1:0] response;
      target_host_read_now(REG_ID, value, response);
      if (response != 2'b00 || value != 32'h5750_5452) begin
        target_fail($sformatf("reset_ports: ID %08h, response %0d", value, response));
      end
    end
    begin
      target_load(LOAD_GROUPS, 0, 8, words16_t'(target_level_words(40'd1_000_000, '1, '1)));
      target_flush_loads();
    end
    begin
      logic [63:0] words[$];
      logic [1:0] response;
      target_load_read_now(LOAD_FIRMS, 8, words, response);
      if (response != 2'b00)
        target_fail($sformatf("reset_ports: first load read answered %0d", response));
    end
  join

  if (target_ready_violations != 0) begin
    target_fail($sformatf(
                "reset_ports: %0d cycles with a ready high from_sequence cycle %0d, first %s",
                target_ready_violations,
                INIT_CYCLES,
                target_ready_first
                ));
  end
  for (int access = 0; access < TARGET_ACCESS_PORTS; access ++) begin
    if (target_first_access[access] != longint'(INIT_CYCLES)) begin
      target_fail(
          $sformatf(
          "reset_ports: port %0d first transfer in cycle %0d", access, target_first_access[access]
          ));
    end
  end
  begin
    longint earliest = target_first_access[0];
    longint latest = target_first_access[0];
    foreach (target_first_access[access]) begin
      if (target_first_access[access] < earliest) earliest = target_first_access[access];
      if (target_first_access[access] > latest) latest = target_first_access[access];
    end
    $display(
        "reset_ports: round %0d, %0d cycles with a ready high from_sequence the sweep ended, first transfers in cycles %0d to %0d",
        round, target_ready_violations, earliest, latest);
  end

  // Registers at their reset values
  wait_cycles(100);
  registers.delete();
  registers.push_back(target_register(REG_CONTROL, 32'd0, "CONTROL"));
  registers.push_back(target_register(REG_STATUS, 32'd1 << STATUS_INIT_DONE, "STATUS"));
  registers.push_back(target_register(REG_EPOCH, 32'd0, "EPOCH"));
  registers.push_back(target_register(REG_COMMIT_SEQ, 32'd0, "COMMIT_SEQ low"));
  registers.push_back(target_register(REG_COMMIT_SEQ + 12'd4, 32'd0, "COMMIT_SEQ high"));
  registers.push_back(target_register(REG_ARB_REPORT_RUN, 32'd8, "ARB_REPORT_RUN"));
  registers.push_back(target_register(REG_RING_BASE, 32'd0, "RING_BASE low"));
  registers.push_back(target_register(REG_RING_BASE + 12'd4, 32'd0, "RING_BASE high"));
  registers.push_back(target_register(REG_RING_SIZE_LOG2, 32'd7, "RING_SIZE_LOG2"));
  registers.push_back(target_register(REG_RING_PRODUCER, 32'(u_audit.ring_index), "RING_PRODUCER"));
  registers.push_back(target_register(REG_RING_CONSUMER, 32'd0, "RING_CONSUMER"));
  registers.push_back(target_register(REG_RING_DROPPED, 32'd0, "RING_DROPPED"));
  registers.push_back(target_register(REG_FAIL_CLOSED, 32'd0, "FAIL_CLOSED"));
  registers.push_back(target_register(REG_IRQ_ENABLE, 32'd0, "IRQ_ENABLE"));
  registers.push_back(target_register(REG_QUERY_KEY, 32'd0, "QUERY_KEY"));
  for (int session = 0; session < PORTS; session++) begin
    registers.push_back(target_register(
                        REG_SESSION_RATE + 12'(8 * session), 32'd0, "SESSION_RATE_INTERVAL"));
    registers.push_back(target_register(
                        REG_SESSION_RATE + 12'(8 * session + 4), 32'd0, "SESSION_RATE_BURST"));
  end
  target_check_registers(registers);

  // Up again, and random traffic against the freshly reset model
  bring_up();
  target_port_traffic(40);
  target_wait_sent();
  target_settle(100_000);
  for (int account = 0; account < 4; account++) exposure_query(12'(account), 16'(account));
  $display("reset_ports: round %0d traffic after reset done, %0d mismatches so far", round,
           scoreboard.failures);
endtask

task automatic test_reset_ports();
  /*verilator no_inline_task*/
  for (int round = 0; round < 2; round++) target_reset_round(round);
endtask
