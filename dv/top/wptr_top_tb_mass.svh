// Mass cancel and cancel-on-disconnect at the top level.

localparam int unsigned MASS_IDLE_TIMEOUT = 200_000;
localparam longint MASS_WALK_ORDER_CYCLES = 12;  // per covered order, about 7 measured
localparam longint MASS_PROGRESS_CYCLES = 65_536;
localparam int unsigned MASS_QUEUE_DEPTH = 2;
localparam int unsigned MASS_SETTLE_CYCLES = 400;
localparam int unsigned MASS_REPORT_RUN = 8;
localparam int unsigned MASS_ADJACENT_ROUNDS = 80;
localparam int unsigned MASS_FULL_WINDOW = 128;  // new orders posted and not yet logged
localparam int unsigned MASS_RING_PERIOD = 1024;
localparam int unsigned MASS_RUN_ORDERS = 400;
localparam logic [11:0] MASS_HOST_ACCOUNT = 12'd2;  // cancel-on-disconnect set
localparam logic [11:0] REG_ARB_STEP_RUN = 12'h02C;
localparam logic [31:0] MASS_DONE_IRQ = 32'h4;  // IRQ_STATUS[2]

typedef struct {
  logic [63:0] client_id;
  logic [2:0]  venue;
  logic [15:0] instrument;
  logic [11:0] account;
  logic        side;
} mass_order_t;

typedef struct packed {
  logic [63:0] cycle;
  logic [7:0]  kind;
  logic [4:0]  source;
  logic [7:0]  outcome;
  logic [15:0] generation;
} mass_seen_t;

ingress_record_t mass_queue[PORTS][$];
mass_order_t mass_orders[PORTS][$];
logic [47:0] mass_client_next[PORTS];
bit mass_saturate[PORTS];
bit mass_harass[PORTS];

// Register events seen on the AXI4-Lite port
longint mass_write_cycle = -1;
longint mass_status_read_cycle = -1;
longint mass_irq_clear_cycle = 0;

// Audit trail as the scoreboard receives it
bit mass_tracking = 1'b0;
bit mass_first_seen = 1'b0;
logic [63:0] mass_next_sequence = '0;
bit mass_links_low = 1'b0;
bit mass_run_window = 1'b0;
mass_seen_t mass_last[int unsigned];  // latest record naming each slot
logic [15:0] mass_replace_pending[int unsigned];
int unsigned mass_slot_steps[logic [32:0]];  // accepted steps per slot and generation
int unsigned mass_pairs[string];
longint mass_strategy_grants[$];
longint mass_step_grants[$];
longint mass_port_grants[PORTS][$];
longint mass_port_ends[PORTS][$];
longint mass_window_first = 0;
longint mass_window_last = -1;
int unsigned mass_sequence_gaps = 0;
bit mass_flood = 1'b0;
int unsigned mass_new_decided = 0;
int unsigned mass_new_accepted = 0;

initial begin
  for (int port = 0; port < PORTS; port++) begin
    mass_client_next[port] = '0;
    mass_saturate[port] = 1'b0;
    mass_harass[port] = 1'b0;
  end
end

// RECORD SENDERS
for (genvar port = 0; port < PORTS; port++) begin : g_mass_sender
  initial begin
    forever begin
      if (mass_queue[port].size() == 0) begin
        @(negedge clk);
      end else begin
        g_strategy[port].u_strategy.u_source.send_record(mass_queue[port][0].beats);
        void'(mass_queue[port].pop_front());
      end
    end
  end
end

// REGISTER MONITOR
// The model needs the answer of every MASS_CANCEL write to know whether it
// raised a request, and the cycles of status reads and interrupt clears.
always @(posedge clk) begin
  if (!rst_n) begin
    mass_write_cycle = -1;
  end else begin
    if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
      if (s_axil_awaddr == REG_MASS_CANCEL) mass_write_cycle = longint'(cycle_now);
      if (s_axil_awaddr == REG_IRQ_STATUS && s_axil_wdata[2]) begin
        mass_irq_clear_cycle = longint'(cycle_now);
      end
    end
    if (s_axil_bvalid && s_axil_bready && mass_write_cycle >= 0) begin
      scoreboard.model.mass_cancel_answer(mass_write_cycle, s_axil_bresp == 2'b00);
      mass_write_cycle = -1;
    end
    if (s_axil_arvalid && s_axil_arready && s_axil_araddr == REG_MASS_CANCEL_STATUS) begin
      mass_status_read_cycle = longint'(cycle_now);
    end
  end
end

// AUDIT TRAIL
function automatic void mass_count(input string name);
  if (!mass_pairs.exists(name)) mass_pairs[name] = 0;
  mass_pairs[name]++;
endfunction

function automatic int unsigned mass_pair_count(input string name);
  return mass_pairs.exists(name) ? mass_pairs[name] : 0;
endfunction

// Two transactions on one order in consecutive cycles
function automatic void mass_classify(input mass_seen_t first, input mass_seen_t second);
  bit first_step = first.source == SOURCE_MASS_CANCEL;
  bit second_step = second.source == SOURCE_MASS_CANCEL;
  bit first_strategy = first.source < SOURCE_REPORT_BASE;
  bit second_strategy = second.source < SOURCE_REPORT_BASE;
  if (!first_step && !second_step) return;
  if (first_step && second_strategy && second.kind == TYPE_CANCEL) mass_count("step, cancel");
  else if (first_strategy && first.kind == TYPE_CANCEL && second_step) mass_count("cancel, step");
  else if (first_step && second_strategy && second.kind == TYPE_REPLACE) begin
    mass_count("step, replace");
  end else if (first_strategy && first.kind == TYPE_REPLACE && second_step) begin
    mass_count("replace, step");
  end else if (!first_strategy && !first_step && first.kind == TYPE_FILL && second_step) begin
    mass_count(second.outcome == OUTCOME_STEP_IGNORED ? "fill ending, step" : "fill, step");
  end else if (first_step && !second_strategy && !second_step && second.kind == TYPE_FILL) begin
    mass_count("step, fill");
  end else if (first_step && second_step) begin
    mass_count("step, step");
  end else begin
    mass_count("step, other");
  end
endfunction

function automatic void mass_take_audit(input audit_record_t seen);
  int unsigned slot = int'(seen.info.slot);
  bit is_step = seen.info.source == SOURCE_MASS_CANCEL;
  bit is_strategy = seen.info.source < SOURCE_REPORT_BASE;
  bit is_report = seen.info.source >= SOURCE_REPORT_BASE && seen.info.source < SOURCE_MASS_CANCEL;
  bit names_order;
  logic [32:0] order_key = {seen.info.generation, seen.info.slot};
  mass_seen_t item;
  item.cycle = seen.cycle;
  item.kind = seen.info.kind;
  item.source = seen.info.source;
  item.outcome = seen.info.outcome;
  item.generation = seen.info.generation;

  if (mass_run_window && longint'(seen.cycle) >= mass_window_first &&
      (mass_window_last < 0 || longint'(seen.cycle) <= mass_window_last)) begin
    if (is_strategy) begin
      mass_strategy_grants.push_back(longint'(seen.cycle));
      mass_port_grants[seen.info.source[2:0]].push_back(longint'(seen.cycle));
    end
    if (is_step) mass_step_grants.push_back(longint'(seen.cycle));
  end
  if (is_strategy && seen.info.kind == TYPE_NEW) begin
    mass_new_decided++;
    if (seen.info.outcome == REASON_ACCEPTED) mass_new_accepted++;
  end

  // Replace pending and repeated steps, whatever the timing
  if (is_strategy && seen.info.kind == TYPE_REPLACE && seen.info.outcome == REASON_ACCEPTED) begin
    mass_replace_pending[slot] = seen.info.generation;
  end
  if (is_report && seen.info.outcome == OUTCOME_APPLIED &&
    seen.info.kind inside {TYPE_REPLACE_ACK, TYPE_REPLACE_REJECT}) begin
    mass_replace_pending.delete(slot);
  end
  if (is_step && seen.info.outcome == OUTCOME_APPLIED) begin
    if (mass_replace_pending.exists(
            slot
        ) && mass_replace_pending[slot] == seen.info.generation) begin
      mass_count("step on replace pending");
    end
    if (mass_slot_steps.exists(order_key)) mass_count("step again");
    else mass_slot_steps[order_key] = 0;
    mass_slot_steps[order_key]++;
  end
  if (is_report && seen.info.outcome == OUTCOME_APPLIED && seen.info.kind == TYPE_CANCEL_REJECT &&
    mass_slot_steps.exists(
          order_key
      ) && mass_links_low) begin
    mass_count("cancel reject of a walked order, link low");
  end

  names_order = is_step ||
    is_report && seen.info.outcome inside {OUTCOME_APPLIED, OUTCOME_OVERFILL} ||
    is_strategy && seen.info.kind inside {TYPE_CANCEL, TYPE_REPLACE} &&
    !(seen.info.outcome inside {REASON_MALFORMED, REASON_UNKNOWN});
  if (!names_order) return;
  if (mass_last.exists(
          slot
      ) && mass_last[slot].generation == seen.info.generation &&
          seen.cycle == mass_last[slot].cycle + 64'd1) begin
    mass_classify(mass_last[slot], item);
  end
  mass_last[slot] = item;
endfunction

// Records wait in the scoreboard queue for the event horizon, so each is seen here first.
// The queue is searched from its tail, because new records only ever join there and a
// scan from the head costs a copy of every waiting record in every cycle.
always @(posedge clk) begin
  if (mass_tracking) begin
    automatic int first = scoreboard.audit_seen.size();
    while (first > 0 && !(mass_first_seen &&
                          scoreboard.audit_seen[first-1].sequence_number < mass_next_sequence)) begin
      first--;
    end
    for (int index = first; index < scoreboard.audit_seen.size(); index++) begin
      automatic audit_record_t seen = scoreboard.audit_seen[index];
      if (mass_first_seen && seen.sequence_number != mass_next_sequence) mass_sequence_gaps++;
      mass_first_seen = 1'b1;
      mass_next_sequence = seen.sequence_number + 64'd1;
      mass_take_audit(seen);
    end
  end
end

function automatic void mass_tracking_clear();
  mass_tracking   = 1'b0;
  mass_first_seen = 1'b0;
  mass_last.delete();
  mass_replace_pending.delete();
  mass_slot_steps.delete();
  mass_strategy_grants.delete();
  mass_step_grants.delete();
  for (int port = 0; port < PORTS; port++) begin
    mass_port_grants[port].delete();
    mass_port_ends[port].delete();
  end
endfunction

function automatic void mass_print_pairs(input string test);
  foreach (mass_pairs[name]) note($sformatf("%s: %0d x %s", test, mass_pairs[name], name));
  note($sformatf(
       "%s: %0d requests raised, %0d checked, %0d steps accepted, %0d logged with 0x45, %0d repeated",
       test,
       scoreboard.model.mass_requests_raised,
       scoreboard.model.mass_requests_checked,
       scoreboard.model.mass_steps_accepted,
       scoreboard.model.mass_steps_ignored,
       scoreboard.model.mass_steps_repeated
       ));
endfunction

function automatic void mass_require(input bit condition, input string text);
  if (!condition) scoreboard.fail(text);
endfunction

// SATURATION AND HARASSMENT
// A port in either mode keeps its queue topped up: saturation sends cancels
// of client IDs never used, harassment cancels and replaces its own orders.
function automatic bit mass_pressure_post(input int port, input int unsigned turn);
  mass_order_t order;
  if (mass_queue[port].size() >= MASS_QUEUE_DEPTH) return 1'b0;
  if (mass_saturate[port]) begin
    order.client_id = {8'(port), 8'h5A, 48'(turn)};
    order.venue = 3'(turn % VENUES);
    order.instrument = 16'(turn % 8);
    order.account = 12'(turn % TABLE_ENTRIES);
    order.side = 1'b0;
    mass_post_cancel(port, order);
    return 1'b1;
  end
  if (!mass_harass[port] || mass_orders[port].size() == 0) return 1'b0;
  order = mass_orders[port][turn%mass_orders[port].size()];
  if ($urandom % 100 < 70) mass_post_cancel(port, order);
  else mass_post_replace(port, order, REFERENCE + 64'($urandom % 3), 40'(2 + int'($urandom % 6)));
  return 1'b1;
endfunction

for (genvar port = 0; port < PORTS; port++) begin : g_mass_pressure
  int unsigned turn = 0;
  initial begin
    forever begin
      @(negedge clk);
      if (mass_pressure_post(port, turn)) turn++;
    end
  end
end

// RING CONSUMER
initial begin : mass_ring_keeper
  forever begin
    repeat (MASS_RING_PERIOD) @(posedge clk);
    if (mass_tracking && rst_n) consume_ring();
  end
end

// POSTING
function automatic void mass_post_new(input int port, input logic [2:0] venue,
                                      input logic [15:0] instrument, input logic [11:0] account,
                                      input logic side, input logic [39:0] quantity);
  mass_order_t order;
  logic [47:0] number = mass_client_next[port];
  mass_client_next[port] = number + 48'd1;
  order.client_id = {8'(port), 8'hA5, number};
  order.venue = venue;
  order.instrument = instrument;
  order.account = account;
  order.side = side;
  mass_queue[port].push_back(strategy_record(
                             TYPE_NEW,
                             side,
                             venue,
                             instrument,
                             account,
                             order.client_id,
                             REFERENCE,
                             quantity,
                             {
                               8'(port), TYPE_NEW, number
                             }
                             ));
  mass_orders[port].push_back(order);
endfunction

function automatic void mass_post_cancel(input int port, input mass_order_t order);
  mass_queue[port].push_back(strategy_record(
                             TYPE_CANCEL,
                             order.side,
                             order.venue,
                             order.instrument,
                             order.account,
                             order.client_id,
                             '0,
                             '0,
                             {
                               8'(port), TYPE_CANCEL, order.client_id[47:0]
                             }
                             ));
endfunction

function automatic void mass_post_replace(input int port, input mass_order_t order,
                                          input logic [63:0] price, input logic [39:0] total);
  mass_queue[port].push_back(strategy_record(
                             TYPE_REPLACE,
                             order.side,
                             order.venue,
                             order.instrument,
                             order.account,
                             order.client_id,
                             price,
                             total,
                             {
                               8'(port), TYPE_REPLACE, order.client_id[47:0]
                             }
                             ));
endfunction

// Orders of one session spread over every venue and the given accounts
function automatic void mass_post_orders(input int port, input int unsigned count,
                                         input int unsigned account_first,
                                         input int unsigned account_count);
  for (int unsigned number = 0; number < count; number++) begin
    mass_post_new(port, 3'((number + port) % VENUES), 16'(number % 8),
                  12'(account_first + number % account_count), 1'(number % 2),
                  40'(1 + int'(number % 5)));
  end
endfunction

function automatic bit mass_queues_empty();
  for (int port = 0; port < PORTS; port++) if (mass_queue[port].size() != 0) return 1'b0;
  return 1'b1;
endfunction

task automatic mass_wait_sent();
  /*verilator no_inline_task*/
  while (!mass_queues_empty()) @(posedge clk);
  wait_cycles(60);
endtask

// Venues answer everything, and the backlog has left
task automatic mass_wait_venues();
  /*verilator no_inline_task*/
  int unsigned waited = 0;
  while (venue_backlog() != 0 && waited < MASS_IDLE_TIMEOUT) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(100);
endtask

// VENUE BEHAVIOUR
function automatic void mass_venue_set(input int venue, input int unsigned delay,
                                       input int unsigned fill, input int unsigned cancel_reject,
                                       input int unsigned other);
  case (venue)
    0: begin
      g_venue[0].u_venue.delay_max = delay;
      g_venue[0].u_venue.fill_percent = fill;
      g_venue[0].u_venue.second_fill_percent = fill;
      g_venue[0].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[0].u_venue.reject_percent = other;
      g_venue[0].u_venue.venue_cancel_percent = other;
      g_venue[0].u_venue.replace_reject_percent = 4 * other;
    end
    1: begin
      g_venue[1].u_venue.delay_max = delay;
      g_venue[1].u_venue.fill_percent = fill;
      g_venue[1].u_venue.second_fill_percent = fill;
      g_venue[1].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[1].u_venue.reject_percent = other;
      g_venue[1].u_venue.venue_cancel_percent = other;
      g_venue[1].u_venue.replace_reject_percent = 4 * other;
    end
    2: begin
      g_venue[2].u_venue.delay_max = delay;
      g_venue[2].u_venue.fill_percent = fill;
      g_venue[2].u_venue.second_fill_percent = fill;
      g_venue[2].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[2].u_venue.reject_percent = other;
      g_venue[2].u_venue.venue_cancel_percent = other;
      g_venue[2].u_venue.replace_reject_percent = 4 * other;
    end
    3: begin
      g_venue[3].u_venue.delay_max = delay;
      g_venue[3].u_venue.fill_percent = fill;
      g_venue[3].u_venue.second_fill_percent = fill;
      g_venue[3].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[3].u_venue.reject_percent = other;
      g_venue[3].u_venue.venue_cancel_percent = other;
      g_venue[3].u_venue.replace_reject_percent = 4 * other;
    end
    4: begin
      g_venue[4].u_venue.delay_max = delay;
      g_venue[4].u_venue.fill_percent = fill;
      g_venue[4].u_venue.second_fill_percent = fill;
      g_venue[4].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[4].u_venue.reject_percent = other;
      g_venue[4].u_venue.venue_cancel_percent = other;
      g_venue[4].u_venue.replace_reject_percent = 4 * other;
    end
    5: begin
      g_venue[5].u_venue.delay_max = delay;
      g_venue[5].u_venue.fill_percent = fill;
      g_venue[5].u_venue.second_fill_percent = fill;
      g_venue[5].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[5].u_venue.reject_percent = other;
      g_venue[5].u_venue.venue_cancel_percent = other;
      g_venue[5].u_venue.replace_reject_percent = 4 * other;
    end
    6: begin
      g_venue[6].u_venue.delay_max = delay;
      g_venue[6].u_venue.fill_percent = fill;
      g_venue[6].u_venue.second_fill_percent = fill;
      g_venue[6].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[6].u_venue.reject_percent = other;
      g_venue[6].u_venue.venue_cancel_percent = other;
      g_venue[6].u_venue.replace_reject_percent = 4 * other;
    end
    default: begin
      g_venue[7].u_venue.delay_max = delay;
      g_venue[7].u_venue.fill_percent = fill;
      g_venue[7].u_venue.second_fill_percent = fill;
      g_venue[7].u_venue.cancel_reject_percent = cancel_reject;
      g_venue[7].u_venue.reject_percent = other;
      g_venue[7].u_venue.venue_cancel_percent = other;
      g_venue[7].u_venue.replace_reject_percent = 4 * other;
    end
  endcase
endfunction

function automatic void mass_venues(input int unsigned delay, input int unsigned fill,
                                    input int unsigned cancel_reject, input int unsigned other);
  for (int venue = 0; venue < VENUES; venue++)
  mass_venue_set(venue, delay, fill, cancel_reject, other);
endfunction

// A venue that holds TREADY low fills its FIFO
function automatic void mass_venue_stall(input int venue, input bit stalled);
  int unsigned percent = stalled ? 100 : 0;
  case (venue)
    0: g_venue[0].u_venue.u_sink.stall_percent = percent;
    1: g_venue[1].u_venue.u_sink.stall_percent = percent;
    2: g_venue[2].u_venue.u_sink.stall_percent = percent;
    3: g_venue[3].u_venue.u_sink.stall_percent = percent;
    4: g_venue[4].u_venue.u_sink.stall_percent = percent;
    5: g_venue[5].u_venue.u_sink.stall_percent = percent;
    6: g_venue[6].u_venue.u_sink.stall_percent = percent;
    default: g_venue[7].u_venue.u_sink.stall_percent = percent;
  endcase
endfunction

// SET-UP
// Accounts 0 to 15 as load_tables writes them, with cancel-on-disconnect
// set on the even ones
task automatic mass_load_accounts(input bit bank);
  /*verilator no_inline_task*/
  logic [63:0] words[$];
  for (int index = 0; index < TABLE_ENTRIES; index++) begin
    words = '{
        64'(
        index % GROUPS
        ) | (
        64'(index % FIRMS) << 16
        ) | (
        64'hFF << 24
        ) | (
        64'(index % 2 == 0) << 32
        ),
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
  end
endtask

task automatic mass_setup();
  /*verilator no_inline_task*/
  load_tables(shadow_bank);
  mass_load_accounts(shadow_bank);
  commit();
  u_host.write_ok(REG_ARB_REPORT_RUN, 32'(MASS_REPORT_RUN));
  u_host.write_ok(REG_IRQ_STATUS, 32'h4);
  mass_pairs.delete();
  mass_tracking = 1'b1;
  mass_venues(40, 20, 0, 0);
  note("mass cancel set-up done");
endtask

// HOST COMMANDS AND STATUS
function automatic logic [31:0] mass_command(input logic [2:0] session, input bit account_filter,
                                             input bit all_sessions, input logic [11:0] account);
  return {4'd0, account, 6'd0, all_sessions, account_filter, 5'd0, session};
endfunction

task automatic mass_write(input logic [31:0] command, input logic [1:0] expected);
  /*verilator no_inline_task*/
  logic [1:0] response;
  u_host.write(REG_MASS_CANCEL, command, response);
  note($sformatf("MASS_CANCEL %08h answered %0d", command, response));
  if (response != expected) begin
    scoreboard.fail($sformatf(
                    "MASS_CANCEL %08h answered %0d, %0d expected", command, response, expected));
  end
endtask

task automatic mass_read_status(output logic [31:0] value);
  /*verilator no_inline_task*/
  u_host.read_ok(REG_MASS_CANCEL_STATUS, value);
endtask

// Busy low: every request raised before has finished (checked by the
// model at the read's cycle), and the done interrupt was raised
task automatic mass_wait_idle(input string what,
                              input longint limit = longint'(MASS_IDLE_TIMEOUT));
  /*verilator no_inline_task*/
  logic [31:0] value;
  longint read_cycle;
  longint clear_cycle;
  longint start = longint'(cycle_now);
  bit irq_set;
  do begin
    mass_read_status(value);
    read_cycle = mass_status_read_cycle;
    if (longint'(cycle_now) - start > limit) begin
      scoreboard.fail($sformatf("%s: mass cancel still busy after %0d cycles", what, limit));
      return;
    end
  end while (value[0]);
  u_host.read_ok(REG_IRQ_STATUS, value);
  irq_set = value[2];
  clear_cycle = mass_irq_clear_cycle;
  if (irq_set) u_host.write_ok(REG_IRQ_STATUS, 32'h4);
  scoreboard.model.mass_cancel_idle(read_cycle, clear_cycle, irq_set);
  note($sformatf(
       "%s: busy low, read in cycle %0d after %0d cycles, done interrupt %0d",
       what,
       read_cycle,
       read_cycle - start,
       irq_set
       ));
endtask

// A walk of many orders is waited for on the done interrupt and only then
// polled, to keep about 150,000 status reads out of the run.
task automatic mass_wait_done_irq(input string what, input longint limit);
  /*verilator no_inline_task*/
  longint start = longint'(cycle_now);
  while (!irq) begin
    if (longint'(cycle_now) - start > limit) begin
      scoreboard.fail($sformatf("%s: no done interrupt after %0d cycles", what, limit));
      return;
    end
    @(posedge clk);
    if ((longint'(cycle_now) - start) % MASS_PROGRESS_CYCLES == 0) begin
      note($sformatf("%s: %0d steps accepted", what, scoreboard.model.mass_steps_accepted));
    end
  end
endtask

// Busy and a host command in progress, and a second write refused
task automatic mass_expect_held(input string what);
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] status;
  mass_read_status(value);
  u_host.read_ok(REG_STATUS, status);
  if (value[1:0] != 2'b11 || !status[STATUS_MASS_CANCEL_BUSY]) begin
    scoreboard.fail(
        $sformatf(
        "%s: MASS_CANCEL_STATUS %0h, STATUS %02h while a venue is held", what, value, status));
  end
  if (value[1]) mass_write(mass_command(3'd7, 1'b0, 1'b0, '0), 2'b10);
endtask

// Requests raised late by cancel rejects are waited for as well
task automatic mass_finish(input string test);
  /*verilator no_inline_task*/
  logic [31:0] value;
  logic [31:0] status;
  mass_wait_idle(test);
  mass_wait_venues();
  wait_cycles(MASS_SETTLE_CYCLES);
  mass_wait_idle(test);
  mass_read_status(value);
  u_host.read_ok(REG_STATUS, status);
  if (value[1:0] != 0 || status[STATUS_MASS_CANCEL_BUSY]) begin
    scoreboard.fail($sformatf(
                    "%s: MASS_CANCEL_STATUS %0h, STATUS %02h at the end", test, value, status));
  end
  for (int port = 0; port < PORTS; port++) begin
    mass_saturate[port] = 1'b0;
    mass_harass[port]   = 1'b0;
  end
  mass_wait_sent();
  mass_wait_venues();

  // A query behind the last read lets the model reach it
  exposure_query(12'd0, 16'd0);
  mass_print_pairs(test);
  mass_require(scoreboard.model.mass_requests_checked == scoreboard.model.mass_requests_raised,
               $sformatf(
               "%0d requests raised, %0d seen finished",
               scoreboard.model.mass_requests_raised,
               scoreboard.model.mass_requests_checked
               ));
endtask

// TESTS
// Session 2 streams new orders, cancels and replaces, with one record in
// flight every few cycles, when its link falls. Orders on even accounts
// are cancelled, those on odd accounts are left alone.
task automatic test_mass_disconnect_pipeline();
  /*verilator no_inline_task*/
  mass_setup();
  for (int port = 0; port < PORTS; port++) mass_post_orders(port, 24, 0, 8);
  mass_wait_sent();
  fork
    begin
      for (int number = 0; number < 160; number++) begin
        int unsigned pick = $urandom % 100;
        while (mass_queue[2].size() >= MASS_QUEUE_DEPTH) @(negedge clk);
        if (pick < 50 || mass_orders[2].size() == 0) begin
          mass_post_new(2, 3'(number % VENUES), 16'(number % 8), 12'(number % 8), 1'(number % 2),
                        40'd3);
        end else if (pick < 75) begin
          mass_post_cancel(2, mass_orders[2][$urandom%mass_orders[2].size()]);
        end else begin
          mass_post_replace(2, mass_orders[2][$urandom%mass_orders[2].size()], REFERENCE, 40'd4);
        end
      end
    end
    begin
      wait_cycles(600);
      note("session 2 link falls");
      strategy_link_up[2] <= 1'b0;
    end
  join
  mass_wait_sent();
  mass_wait_idle("disconnect of session 2");
  strategy_link_up[2] <= 1'b1;
  mass_finish("mass_disconnect_pipeline");
  mass_require(scoreboard.model.mass_steps_accepted > 0, "no step accepted");
endtask

// Venue 3 holds TREADY low, so its orders are skipped and busy stays high
// until it drains, for each kind of host command
task automatic mass_held_command(input logic [31:0] command, input string what);
  /*verilator no_inline_task*/
  mass_venue_stall(3, 1'b1);
  for (int number = 0; number < 36; number++) begin
    int port = command[9] ? number % PORTS : int'(command[2:0]);
    logic [11:0] account = command[8] ? command[27:16] : 12'(number % 4);
    mass_post_new(port, 3'd3, 16'(number % 8), account, 1'b0, 40'd2);
  end
  mass_wait_sent();
  mass_write(command, 2'b00);
  wait_cycles(1500);
  mass_expect_held(what);
  wait_cycles(500);
  mass_expect_held(what);
  mass_venue_stall(3, 1'b0);
  mass_wait_idle(what);
  mass_wait_venues();
endtask

task automatic test_mass_cancel_down();
  /*verilator no_inline_task*/
  mass_setup();
  for (int port = 0; port < PORTS; port++) mass_post_orders(port, 16, 0, 4);
  mass_wait_sent();
  mass_write(mass_command(3'd1, 1'b0, 1'b1, '0), 2'b10);
  mass_held_command(mass_command(3'd1, 1'b0, 1'b0, '0), "session 1");
  mass_held_command(mass_command(3'd4, 1'b1, 1'b0, 12'd2), "session 4, account 2");
  mass_held_command(mass_command(3'd0, 1'b1, 1'b1, 12'd1), "account 1 on every session");
  mass_finish("mass_cancel_down");
  mass_require(scoreboard.model.mass_steps_accepted > 0, "no step accepted");
  mass_require(scoreboard.model.mass_requests_raised == 10, $sformatf(
               "%0d requests raised, 10 expected", scoreboard.model.mass_requests_raised));
endtask

task automatic test_mass_all_links();
  /*verilator no_inline_task*/
  mass_setup();
  for (int port = 0; port < PORTS; port++) mass_post_orders(port, 20, 0, 8);
  mass_wait_sent();
  strategy_link_up <= 8'h00;
  wait_cycles(50);
  mass_wait_idle("eight disconnects");
  strategy_link_up <= 8'hFF;
  mass_finish("mass_all_links");
  mass_require(scoreboard.model.mass_requests_raised == 8, $sformatf(
               "%0d requests raised, 8 expected", scoreboard.model.mass_requests_raised));
endtask

// Venues answer late, so the disconnect's cancels are still pending when the
// host walk reaches them
task automatic test_mass_host_during_disconnect();
  /*verilator no_inline_task*/
  mass_setup();
  mass_venues(300, 0, 0, 0);
  mass_post_orders(4, 120, 0, 8);
  mass_wait_sent();
  strategy_link_up[4] <= 1'b0;
  wait_cycles(40);
  mass_write(mass_command(3'd4, 1'b0, 1'b0, '0), 2'b00);
  mass_wait_idle("disconnect and host command of session 4");
  strategy_link_up[4] <= 1'b1;
  mass_finish("mass_host_during_disconnect");
  mass_require(scoreboard.model.mass_steps_ignored > 0, "no second step logged with 0x45");
endtask

task automatic test_mass_second_disconnect();
  /*verilator no_inline_task*/
  mass_setup();
  mass_venues(200, 0, 0, 0);
  mass_post_orders(5, 150, 0, 8);
  mass_wait_sent();
  strategy_link_up[5] <= 1'b0;
  wait_cycles(30);
  strategy_link_up[5] <= 1'b1;
  mass_post_orders(5, 4, 0, 8);
  wait_cycles(40);
  strategy_link_up[5] <= 1'b0;
  wait_cycles(50);
  mass_wait_idle("two disconnects of session 5");
  strategy_link_up[5] <= 1'b1;
  mass_finish("mass_second_disconnect");
  mass_require(scoreboard.model.mass_requests_raised == 2, $sformatf(
               "%0d requests raised, 2 expected", scoreboard.model.mass_requests_raised));
endtask

// Orders sent after the link came back are newer than the boundary and stay live
task automatic test_mass_reconnect_trading();
  /*verilator no_inline_task*/
  int unsigned first_new;
  int unsigned slot;
  int unsigned live = 0;
  mass_setup();
  mass_venues(100, 0, 0, 0);
  mass_post_orders(6, 100, 0, 8);
  mass_wait_sent();
  strategy_link_up[6] <= 1'b0;
  wait_cycles(25);
  strategy_link_up[6] <= 1'b1;
  wait_cycles(2);
  first_new = mass_orders[6].size();
  mass_post_orders(6, 60, 0, 2);
  mass_wait_sent();
  mass_wait_idle("disconnect of session 6");
  mass_finish("mass_reconnect_trading");
  wait_cycles(2 * EVENT_HORIZON);
  for (int index = first_new; index < mass_orders[6].size(); index++) begin
    if (scoreboard.model.find_order(
            3'd6, mass_orders[6][index].client_id, slot
        ) && !scoreboard.model.orders[slot].cancel_pending) begin
      live++;
    end
  end
  note($sformatf(
       "%0d of %0d orders sent after the reconnect are live",
       live,
       mass_orders[6].size() - first_new
       ));
  mass_require(live == mass_orders[6].size() - first_new,
               "an order sent after the reconnect was cancelled");
endtask

// Steps meeting strategy traffic and fills on the same orders. Each round
// places six orders of quantity 1 of one account on every session, and the
// host cancels the account on every session while each port sends cancels
// and replaces of its own orders back to back and the venues ack and fill
// within a few cycles. With six orders a session, a port record lands next
// to a step of its order often enough, and every fill ends its order, so
// that each pair shows up within the rounds. Rounds stop once every pair
// has been seen.
task automatic test_mass_step_meets_strategy();
  /*verilator no_inline_task*/
  string wanted[$] = '{
      "step, cancel",
      "cancel, step",
      "fill ending, step",
      "step on replace pending",
      "step, replace"
  };
  int unsigned round = 0;
  bit missing = 1'b1;
  mass_setup();
  mass_venues(3, 60, 0, 0);
  while (missing && round < MASS_ADJACENT_ROUNDS) begin
    for (int port = 0; port < PORTS; port++) begin
      mass_orders[port].delete();
      for (int number = 0; number < 6; number++) begin
        mass_post_new(port, 3'((number + port) % VENUES), 16'(number), MASS_HOST_ACCOUNT,
                      1'(number % 2), 40'd1);
      end
    end
    while (!mass_queues_empty()) @(posedge clk);
    for (int port = 0; port < PORTS; port++) mass_harass[port] = 1'b1;
    wait_cycles(24);
    mass_write(mass_command(3'd0, 1'b1, 1'b1, MASS_HOST_ACCOUNT), 2'b00);
    mass_wait_idle($sformatf("round %0d", round));
    for (int port = 0; port < PORTS; port++) mass_harass[port] = 1'b0;
    mass_wait_sent();
    mass_wait_venues();
    round++;
    wait_cycles(2 * EVENT_HORIZON + 40);
    missing = 1'b0;
    foreach (wanted[index]) if (mass_pair_count(wanted[index]) == 0) missing = 1'b1;
  end
  mass_finish("mass_step_meets_strategy");
  note($sformatf("%0d rounds", round));
  foreach (wanted[index]) begin
    mass_require(mass_pair_count(wanted[index]) > 0, $sformatf(
                 "no \"%s\" in %0d rounds", wanted[index], round));
  end
endtask

// Venues reject half the cancels while four links are low, so every reject
// raises a disconnect again and the order is stepped once more
task automatic test_mass_cancel_reject_relink();
  /*verilator no_inline_task*/
  mass_setup();
  mass_venues(20, 0, 50, 0);
  for (int port = 0; port < 4; port++) mass_post_orders(port, 30, 0, 8);
  mass_wait_sent();
  mass_wait_venues();
  mass_links_low = 1'b1;
  strategy_link_up[3:0] <= 4'h0;
  wait_cycles(50);
  mass_wait_idle("four disconnects");
  mass_venues(20, 0, 0, 0);
  mass_wait_venues();
  wait_cycles(MASS_SETTLE_CYCLES);
  mass_wait_idle("four disconnects, rejects answered");
  mass_links_low = 1'b0;
  strategy_link_up[3:0] <= 4'hF;
  mass_finish("mass_cancel_reject_relink");
  mass_require(mass_pair_count("cancel reject of a walked order, link low") > 0,
               "no cancel reject of a walked order");
  mass_require(mass_pair_count("step again") > 0, "no order stepped again after a reject");
  mass_require(scoreboard.model.mass_rejects_raising > 0, "no cancel reject raised a request");
endtask

// STEP RUN BOUND
// Malformed reports keep every report port busy, so that reports take 8 of
// every 9 cycles and the walker always has a step waiting at the ninth.
function automatic record_t mass_flood_report(input int venue, input int unsigned number);
  ingress_record_t record = report_record(
      TYPE_ACK, '0, '0, '0, 64'd0, 40'd0, {32'(venue), 32'h8000_0000 | 32'(number)}
  );
  record.beats[0][8] = 1'b1;  // side must be zero in a report
  return record.beats;
endfunction

for (genvar venue = 0; venue < VENUES; venue++) begin : g_mass_flood
  int unsigned number = 0;
  initial begin
    forever begin
      if (!mass_flood) begin
        @(negedge clk);
      end else begin
        g_venue[venue].u_venue.u_source.send_record(mass_flood_report(venue, number));
        number++;
      end
    end
  end
end

// Strategy records as the ports take them
always @(posedge clk) begin
  if (rst_n && mass_run_window) begin
    for (int port = 0; port < PORTS; port++) begin
      if (s_strategy_tvalid[port] && s_strategy_tready[port] && s_strategy_tlast[port]) begin
        mass_port_ends[port].push_back(longint'(cycle_now));
      end
    end
  end
end

function automatic int unsigned mass_ends_upto(input int port, input longint limit);
  int unsigned low = 0;
  int unsigned high = mass_port_ends[port].size();
  while (low < high) begin
    int unsigned middle = (low + high) / 2;
    if (mass_port_ends[port][middle] <= limit) low = middle + 1;
    else high = middle;
  end
  return low;
endfunction

function automatic int unsigned mass_grants_before(input int port, input longint limit);
  int unsigned low = 0;
  int unsigned high = mass_port_grants[port].size();
  while (low < high) begin
    int unsigned middle = (low + high) / 2;
    if (mass_port_grants[port][middle] < limit) low = middle + 1;
    else high = middle;
  end
  return low;
endfunction

// A record whose last beat is taken in cycle t can be sequenced from t + 2
function automatic bit mass_waiting(input int port, input longint cycle);
  return mass_ends_upto(port, cycle - 2) > mass_grants_before(port, cycle);
endfunction

// Waiting and outside the two-cycle pause after its own grant
function automatic bit mass_eligible(input int port, input longint cycle);
  return mass_waiting(port, cycle) &&
      mass_grants_before(port, cycle) == mass_grants_before(port, cycle - 2);
endfunction

function automatic bit mass_any_waiting(input longint cycle);
  for (int port = 0; port < PORTS; port++) if (mass_waiting(port, cycle)) return 1'b1;
  return 1'b0;
endfunction

function automatic bit mass_any_eligible(input longint cycle);
  for (int port = 0; port < PORTS; port++) if (mass_eligible(port, cycle)) return 1'b1;
  return 1'b0;
endfunction

// Every pair of consecutive strategy grants with a record waiting in
// between may hold at most the run of steps, and a step beyond the run only
// in a cycle in which no strategy port is eligible. Strategy records leave
// only at strategy grants, so a record waiting in the cycle after the first
// grant waits until the second.
task automatic mass_run_check(input int unsigned step_run, input int unsigned steps_wanted);
  /*verilator no_inline_task*/
  int unsigned allowed = (step_run == 0) ? 1 : step_run;
  longint gap_bound = (longint'(allowed) + 1) * (longint'(MASS_REPORT_RUN) + 1);
  int unsigned step_index = 0;
  int unsigned checked = 0;
  int unsigned most_steps = 0;
  int unsigned at_bound = 0;
  int unsigned unwaited = 0;
  int unsigned over = 0;
  int unsigned long_gaps = 0;
  longint longest = 0;

  for (int port = 0; port < PORTS; port++) begin
    for (int index = 0; index < mass_port_grants[port].size(); index++) begin
      if (!mass_waiting(port, mass_port_grants[port][index])) unwaited++;
    end
  end

  for (int index = 1; index < mass_strategy_grants.size(); index++) begin
    longint first = mass_strategy_grants[index-1];
    longint second = mass_strategy_grants[index];
    int unsigned steps = 0;
    while (step_index < mass_step_grants.size() && mass_step_grants[step_index] <= first) begin
      step_index++;
    end
    if (!mass_any_waiting(first + 1)) continue;
    for (
        int unsigned next = step_index;
        next < mass_step_grants.size() && mass_step_grants[next] < second;
        next++
    ) begin
      if (steps >= allowed && mass_any_eligible(mass_step_grants[next])) begin
        if (over < 10) begin
          note($sformatf(
               "ARB_STEP_RUN %0d: step %0d after the strategy grant in cycle %0d granted in cycle %0d",
               step_run,
               steps + 1,
               first,
               mass_step_grants[next]
               ));
        end
        over++;
      end
      steps++;
    end
    checked++;
    if (steps > most_steps) most_steps = steps;
    if (steps >= allowed) at_bound++;
    if (second - first > longest) longest = second - first;
    if (second - first > gap_bound) long_gaps++;
  end

  note($sformatf(
       "ARB_STEP_RUN %0d: %0d steps, %0d strategy grants, %0d gaps with a record waiting, %0d of them at %0d steps, at most %0d steps, longest gap %0d cycles (bound %0d)",
       step_run,
       mass_step_grants.size(),
       mass_strategy_grants.size(),
       checked,
       at_bound,
       allowed,
       most_steps,
       longest,
       gap_bound
       ));
  mass_require(mass_sequence_gaps == 0, $sformatf(
               "ARB_STEP_RUN %0d: %0d gaps in the audit sequence, grants lost",
               step_run,
               mass_sequence_gaps
               ));
  mass_require(unwaited == 0, $sformatf(
               "ARB_STEP_RUN %0d: %0d strategy grants with no record waiting at the port",
               step_run,
               unwaited
               ));
  mass_require(mass_step_grants.size() >= steps_wanted, $sformatf(
               "ARB_STEP_RUN %0d: %0d steps in the window, %0d expected",
               step_run,
               mass_step_grants.size(),
               steps_wanted
               ));
  mass_require(checked >= 10, $sformatf(
               "ARB_STEP_RUN %0d: only %0d gaps checked", step_run, checked));
  mass_require(
      over == 0, $sformatf(
      "ARB_STEP_RUN %0d: %0d steps beyond the run with a strategy port eligible", step_run, over
      ));
  mass_require(long_gaps == 0, $sformatf(
               "ARB_STEP_RUN %0d: %0d gaps over %0d cycles, longest %0d",
               step_run,
               long_gaps,
               gap_bound,
               longest
               ));
  mass_require(most_steps == allowed, $sformatf(
               "ARB_STEP_RUN %0d: at most %0d steps between strategy grants, the run is %0d",
               step_run,
               most_steps,
               allowed
               ));
endtask

// One walk of session 0 over MASS_RUN_ORDERS orders while every strategy
// and report port is saturated
task automatic mass_run_bound(input int unsigned step_run);
  /*verilator no_inline_task*/
  logic [11:0] account = 12'd4;
  u_host.write_ok(REG_ARB_STEP_RUN, 32'(step_run));
  mass_orders[0].delete();
  mass_post_orders(0, MASS_RUN_ORDERS, int'(account), 1);
  mass_wait_sent();
  mass_wait_venues();

  for (int port = 0; port < PORTS; port++) begin
    mass_port_ends[port].delete();
    mass_port_grants[port].delete();
  end
  mass_strategy_grants.delete();
  mass_step_grants.delete();
  mass_sequence_gaps = 0;
  mass_window_first = longint'(cycle_now);
  mass_window_last = -1;
  mass_run_window = 1'b1;
  for (int port = 0; port < PORTS; port++) mass_saturate[port] = 1'b1;
  mass_flood = 1'b1;
  wait_cycles(200);

  mass_write(mass_command(3'd0, 1'b1, 1'b0, account), 2'b00);
  mass_wait_idle($sformatf("ARB_STEP_RUN %0d", step_run));
  mass_window_last = longint'(cycle_now);
  mass_flood = 1'b0;
  for (int port = 0; port < PORTS; port++) mass_saturate[port] = 1'b0;
  mass_wait_sent();
  wait_cycles(2 * EVENT_HORIZON + MASS_RING_PERIOD + 60);
  mass_run_window = 1'b0;

  mass_run_check(step_run, MASS_RUN_ORDERS);
  mass_wait_venues();
endtask

task automatic test_mass_step_run_bound();
  /*verilator no_inline_task*/
  mass_setup();
  mass_venues(2, 0, 0, 0);
  mass_run_bound(0);
  mass_run_bound(1);
  mass_run_bound(255);
  mass_finish("mass_step_run_bound");
endtask

// Reset while a walk waits on a held venue
task automatic test_mass_reset_walk();
  /*verilator no_inline_task*/
  logic [31:0] value;
  mass_order_t old_orders[$];
  mass_setup();
  mass_post_orders(2, 64, 0, 8);
  mass_wait_sent();
  mass_venue_stall(2, 1'b1);
  for (int number = 0; number < 40; number++) begin
    mass_post_new(2, 3'd2, 16'(number % 8), 12'd0, 1'b1, 40'd2);
  end
  mass_wait_sent();
  strategy_link_up[2] <= 1'b0;
  wait_cycles(300);
  mass_read_status(value);
  mass_require(value[0], "no walk running before the reset");
  old_orders = mass_orders[2];
  for (int port = 0; port < PORTS; port++) begin
    idle_strategy(port);
    mass_orders[port].delete();
  end
  mass_tracking_clear();
  note("reset during the walk");
  reset_gate();
  mass_venue_stall(2, 1'b0);
  bring_up();
  u_host.read_ok(REG_IRQ_STATUS, value);
  mass_require(!value[2], "mass cancel done interrupt after a reset");
  mass_read_status(value);
  mass_require(value == 0, $sformatf("MASS_CANCEL_STATUS %0h after a reset", value));
  mass_setup();
  wait_cycles(1000);
  u_host.read_ok(REG_IRQ_STATUS, value);
  mass_require(!value[2], "mass cancel done interrupt after a reset");

  // Orders from before the reset are unknown, new ones trade
  for (int index = 0; index < 16; index++) mass_post_cancel(2, old_orders[index]);
  mass_post_orders(2, 16, 0, 8);
  mass_wait_sent();
  mass_write(mass_command(3'd2, 1'b0, 1'b0, '0), 2'b00);
  mass_finish("mass_reset_walk");
  mass_require(scoreboard.model.mass_steps_accepted > 0, "no step accepted after the reset");
endtask

// Every slot taken by orders on every venue and session, then every link falls
task automatic test_mass_walk_full();
  /*verilator no_inline_task*/
  int unsigned posted = 0;
  int unsigned remaining = 0;
  longint walk_limit = longint'(SLOTS) * MASS_WALK_ORDER_CYCLES;
  mass_setup();
  mass_venues(2, 0, 0, 0);
  note("filling the order table");
  while (mass_new_accepted < SLOTS) begin
    int port = int'(posted % PORTS);
    int unsigned in_flight = posted - mass_new_decided;
    if (in_flight < MASS_FULL_WINDOW && mass_new_accepted + in_flight < SLOTS &&
      mass_queue[port].size() < MASS_QUEUE_DEPTH) begin
      mass_post_new(port, 3'((posted / PORTS) % VENUES), 16'(posted % 8),
                    12'(2 * ((posted / 64) % 8)), 1'(posted % 2), 40'd1);
      if (mass_orders[port].size() > 64) void'(mass_orders[port].pop_front());
      posted++;
    end else begin
      @(posedge clk);
      if (cycle_now % 64'd16384 == 0) begin
        note($sformatf("%0d new orders accepted of %0d posted", mass_new_accepted, posted));
      end
    end
  end
  mass_wait_sent();
  mass_wait_venues();
  wait_cycles(2 * EVENT_HORIZON);
  note($sformatf("%0d live orders in the model", scoreboard.model.live_count));
  mass_require(scoreboard.model.live_count == SLOTS, "order table not full");
  u_host.write_ok(REG_IRQ_ENABLE, MASS_DONE_IRQ);
  strategy_link_up <= 8'h00;
  wait_cycles(50);
  mass_wait_done_irq("eight disconnects over a full table", walk_limit);
  mass_wait_idle("eight disconnects over a full table", walk_limit);
  u_host.write_ok(REG_IRQ_ENABLE, 32'h0);
  strategy_link_up <= 8'hFF;
  mass_finish("mass_walk_full");
  wait_cycles(2 * EVENT_HORIZON);
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (scoreboard.model.orders[slot].live) remaining++;
  end
  note($sformatf("%0d orders live after the walk", remaining));
  mass_require(remaining == 0, $sformatf("%0d orders live after the walk", remaining));
  mass_require(scoreboard.model.mass_steps_accepted >= SLOTS, $sformatf(
               "%0d steps accepted", scoreboard.model.mass_steps_accepted));
endtask
