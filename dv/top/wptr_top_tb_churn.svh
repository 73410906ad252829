// Client-ID churn with the order table full.

localparam int unsigned CHURN_NEW_WINDOW = 128;  // new orders posted and not yet logged
localparam int unsigned CHURN_CANCEL_WINDOW = 64;  // cancels posted and not yet ended
localparam int unsigned CHURN_QUEUE_DEPTH = 2;
localparam longint CHURN_CYCLES = 16_384;
localparam longint CHURN_STALL_CYCLES = 20_000;
localparam int unsigned CHURN_RING_PERIOD = 1024;
localparam int unsigned CHURN_PROGRESS_PERIOD = 8192;
localparam int unsigned CHURN_FULL_PROBE = 16;  // every 16th churn post is a new order sent while full
localparam int unsigned CHURN_MIN_REUSED = 1000;

typedef struct {
  logic [63:0] client_id;
  logic [2:0]  venue;
  logic [15:0] instrument;
  logic [11:0] account;
  logic        side;
} churn_order_t;

ingress_record_t churn_queue[PORTS][$];
churn_order_t churn_orders[PORTS][$];  // posted new orders of each session, oldest first
logic [47:0] churn_client_next[PORTS];
bit churn_venues_quiet = '0;
bit churn_tracking = '0;

// Posting counts
int unsigned churn_new_posted = '0;
int unsigned churn_cancel_posted = '0;
int unsigned churn_posts = '0;
int unsigned churn_cancel_skipped = '0;

// Counts taken from the audit trail of the gate
bit churn_first_seen = '0;
logic [63:0] churn_next_sequence = '0;
bit churn_slot_live[int unsigned];
logic [15:0] churn_slot_generation[int unsigned];
int unsigned churn_live = '0;
int unsigned churn_new_decided = '0;
int unsigned churn_new_accepted = '0;
int unsigned churn_new_reused = '0;
int unsigned churn_index_full = '0;
int unsigned churn_table_full = '0;
int unsigned churn_new_other = '0;
int unsigned churn_cancel_accepted = '0;
int unsigned churn_cancel_other = '0;
int unsigned churn_canceled = '0;
int unsigned churn_acks = '0;
logic [7:0] churn_last_new_outcome = '0;
longint churn_progress_cycle = '0;

initial begin
  for (int port = 0; port < PORTS; port++) churn_client_next[port] = '0;
end

// VENUES
// Venues ack every new order and answer every cancel with canceled
for (genvar venue = 0; venue < VENUES; venue++) begin : g_churn_venue
  initial begin
    wait (churn_venues_quiet);
    g_venue[venue].u_venue.delay_max = 2;
    g_venue[venue].u_venue.reject_percent = 0;
    g_venue[venue].u_venue.fill_percent = 0;
    g_venue[venue].u_venue.second_fill_percent = 0;
    g_venue[venue].u_venue.venue_cancel_percent = 0;
    g_venue[venue].u_venue.cancel_reject_percent = 0;
    g_venue[venue].u_venue.replace_reject_percent = 0;
    g_venue[venue].u_venue.overfill_percent = 0;
    g_venue[venue].u_venue.bad_report_percent = 0;
  end
end

// RECORD SENDERS
for (genvar port = 0; port < PORTS; port++) begin : g_churn_sender
  initial begin
    forever begin
      if (churn_queue[port].size() == 0) begin
        @(negedge clk);
      end else begin
        g_strategy[port].u_strategy.u_source.send_record(churn_queue[port][0].beats);
        void'(churn_queue[port].pop_front());
      end
    end
  end
end

// RING CONSUMER
initial begin : churn_ring_keeper
  forever begin
    repeat (CHURN_RING_PERIOD) @(posedge clk);
    if (churn_tracking) consume_ring();
  end
end

// AUDIT TRAIL
// The gate's own records are followed here, apart from the model, to count
// live orders and to follow the generation of every slot.
function automatic void churn_fail(input string text);
  scoreboard.fail(text);
endfunction

function automatic void churn_take_audit(input audit_record_t seen);
  int unsigned slot = int'(seen.info.slot);
  logic [15:0] generation = churn_slot_generation.exists(slot) ? churn_slot_generation[slot] : '0;
  bit live = churn_slot_live.exists(slot) && churn_slot_live[slot];
  bit from_strategy = seen.info.source < SOURCE_REPORT_BASE;
  bit from_report = seen.info.source >= SOURCE_REPORT_BASE && seen.info.source < SOURCE_MASS_CANCEL;

  if (from_strategy && seen.info.kind == TYPE_NEW) begin
    churn_new_decided++;
    churn_last_new_outcome = seen.info.outcome;
    churn_progress_cycle = longint'(cycle_now);
    case (seen.info.outcome)
      8'd0: begin
        if (live) begin
          churn_fail($sformatf("seq %0d: new order placed in live slot %0d", seen.sequence_number,
                               slot));
        end
        if (seen.info.generation != generation) begin
          churn_fail($sformatf(
                     "seq %0d: new order in slot %0d has generation %0d, %0d expected",
                     seen.sequence_number,
                     slot,
                     seen.info.generation,
                     generation
                     ));
        end
        if (generation != 0) churn_new_reused++;
        churn_slot_live[slot] = 1'b1;
        churn_slot_generation[slot] = seen.info.generation;
        churn_live++;
        churn_new_accepted++;
      end
      REASON_INDEX_FULL: begin
        churn_index_full++;
        churn_fail($sformatf("seq %0d: new order rejected as order index full with %0d live",
                             seen.sequence_number, churn_live));
      end
      REASON_TABLE_FULL: begin
        churn_table_full++;
        if (churn_live != SLOTS) begin
          churn_fail($sformatf("seq %0d: order table full with %0d live", seen.sequence_number,
                               churn_live));
        end
      end
      default: churn_new_other++;
    endcase
  end else if (from_strategy && seen.info.kind == TYPE_CANCEL) begin
    if (seen.info.outcome == 8'd0) churn_cancel_accepted++;
    else churn_cancel_other++;
  end else if (from_report && seen.info.outcome == 8'd0 &&
               (seen.info.kind == TYPE_ACK || seen.info.kind == TYPE_CANCELED)) begin
    if (!live || seen.info.generation != generation) begin
      churn_fail($sformatf(
                 "seq %0d: report type %02h applied to slot %0d generation %0d, which is %s",
                 seen.sequence_number,
                 seen.info.kind,
                 slot,
                 seen.info.generation,
                 live ? $sformatf("live at generation %0d", generation) : "free"
                 ));
    end
    if (seen.info.kind == TYPE_ACK) begin
      churn_acks++;
    end else begin
      churn_slot_live[slot] = 1'b0;
      churn_slot_generation[slot] = seen.info.generation + 16'd1;
      churn_live--;
      churn_canceled++;
    end
  end else if (from_report && seen.info.outcome == 8'd0) begin
    churn_fail($sformatf("seq %0d: report type %02h applied, the venues send none",
                         seen.sequence_number, seen.info.kind));
  end
endfunction

// Records wait in the scoreboard queue for the event horizon, so each is seen here first
always @(posedge clk) begin
  if (churn_tracking) begin
    foreach (scoreboard.audit_seen[index]) begin
      automatic audit_record_t seen = scoreboard.audit_seen[index];
      if (churn_first_seen && seen.sequence_number < churn_next_sequence) continue;
      if (churn_first_seen && seen.sequence_number != churn_next_sequence) begin
        churn_fail($sformatf("audit records %0d to %0d missing", churn_next_sequence,
                             seen.sequence_number - 64'd1));
      end
      churn_first_seen = 1'b1;
      churn_next_sequence = seen.sequence_number + 64'd1;
      churn_take_audit(seen);
    end
  end
end

// POSTING
function automatic void churn_post_new(input int port);
  churn_order_t order;
  logic [47:0] number = churn_client_next[port];
  churn_client_next[port] = number + 48'd1;
  order.client_id = {8'(port), 8'hC5, number};
  order.venue = 3'(churn_new_posted % VENUES);
  order.instrument = 16'((churn_new_posted / VENUES) % 8);
  order.account = 12'(churn_new_posted % TABLE_ENTRIES);
  order.side = 1'(churn_new_posted / 64);
  churn_queue[port].push_back(strategy_record(
                              TYPE_NEW,
                              order.side,
                              order.venue,
                              order.instrument,
                              order.account,
                              order.client_id,
                              REFERENCE,
                              40'd1,
                              {8'(port), TYPE_NEW, 16'(churn_new_posted), 32'(number)}
                              ));
  churn_orders[port].push_back(order);
  churn_new_posted++;
endfunction

// Cancels the oldest order of the session that the model holds live
function automatic bit churn_post_cancel(input int port);
  int unsigned slot;
  while (churn_orders[port].size() > 0) begin
    churn_order_t order = churn_orders[port].pop_front();
    if (!scoreboard.model.find_order(3'(port), order.client_id, slot)) begin
      churn_cancel_skipped++;
      continue;
    end
    churn_queue[port].push_back(strategy_record(
                                TYPE_CANCEL,
                                order.side,
                                order.venue,
                                order.instrument,
                                order.account,
                                order.client_id,
                                '0,
                                '0,
                                {8'(port), TYPE_CANCEL, 16'(churn_cancel_posted), 32'(slot)}
                                ));
    churn_cancel_posted++;
    return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void churn_progress(input string phase);
  note($sformatf(
       "%s: %0d live, %0d new orders posted, %0d accepted, %0d table full, %0d canceled, %0d reused slots",
       phase,
       churn_live,
       churn_new_posted,
       churn_new_accepted,
       churn_table_full,
       churn_canceled,
       churn_new_reused
       ));
endfunction

function automatic void churn_check_stall();
  if (longint'(cycle_now) - churn_progress_cycle > CHURN_STALL_CYCLES) begin
    churn_progress("stalled");
    $fatal(1, "no new order decided for %0d cycles", CHURN_STALL_CYCLES);
  end
  if (cycle_now % 64'(CHURN_PROGRESS_PERIOD) == 0) churn_progress("progress");
endfunction

function automatic bit churn_idle();
  for (int port = 0; port < PORTS; port++) begin
    if (churn_queue[port].size() != 0) return 1'b0;
  end
  return churn_new_decided == churn_new_posted &&
      churn_cancel_accepted + churn_cancel_other == churn_cancel_posted &&
      churn_canceled == churn_cancel_accepted && churn_acks == churn_new_accepted;
endfunction

function automatic void churn_check_model();
  if (scoreboard.model.check_invariants() != 0) begin
    scoreboard.drain_model_errors(scoreboard.model.next_sequence);
  end
  if (scoreboard.model.live_count != churn_live) begin
    churn_fail($sformatf("model holds %0d live orders, the audit trail %0d",
                         scoreboard.model.live_count, churn_live));
  end
endfunction

task automatic test_client_id_churn();
  /*verilator no_inline_task*/
  longint churn_end;
  int unsigned turn = 0;
  churn_venues_quiet = 1'b1;
  churn_tracking = 1'b1;
  churn_progress_cycle = longint'(cycle_now);

  // FILL
  note("filling the order table");
  while (churn_new_accepted < SLOTS) begin
    int unsigned in_flight = churn_new_posted - churn_new_decided;
    int unsigned port = churn_new_posted % PORTS;
    if (in_flight < CHURN_NEW_WINDOW && churn_new_accepted + in_flight < SLOTS &&
        churn_queue[port].size() < CHURN_QUEUE_DEPTH) begin
      churn_post_new(port);
    end else begin
      @(posedge clk);
      churn_check_stall();
    end
  end
  churn_progress("table filled");
  if (churn_index_full != 0) churn_fail($sformatf("%0d index-full rejects in the fill",
                                                  churn_index_full));

  // One more new order
  wait_cycles(2 * EVENT_HORIZON);
  churn_check_model();
  if (churn_table_full != 0) begin
    churn_fail($sformatf("%0d table-full rejects before the table was full", churn_table_full));
  end
  churn_post_new(int'(churn_new_posted % PORTS));
  while (churn_new_decided != churn_new_posted) begin
    @(posedge clk);
    churn_check_stall();
  end
  if (churn_last_new_outcome != REASON_TABLE_FULL || churn_table_full != 1) begin
    churn_fail($sformatf("new order %0d with the table full: outcome %0d", SLOTS + 1,
                         churn_last_new_outcome));
  end
  note("new order rejected with the table full");

  // CHURN
  // A new order goes out while the gate has a free slot, counting the new
  // orders in flight, and otherwise a cancel. A few new orders are sent
  // while the table is full to keep reason 26 in the mix.
  churn_end = longint'(cycle_now) + CHURN_CYCLES;
  while (longint'(cycle_now) < churn_end) begin
    for (int index = 0; index < PORTS; index++) begin
      int port = (turn + index) % PORTS;
      int unsigned in_flight = churn_new_posted - churn_new_decided;
      int unsigned ending = churn_cancel_posted - churn_cancel_other - churn_canceled;
      if (churn_queue[port].size() >= CHURN_QUEUE_DEPTH) continue;
      if (churn_posts % CHURN_FULL_PROBE == CHURN_FULL_PROBE - 1 ||
          (churn_live + in_flight < SLOTS && in_flight < CHURN_NEW_WINDOW)) begin
        churn_post_new(port);
        churn_posts++;
      end else if (ending < CHURN_CANCEL_WINDOW) begin
        if (churn_post_cancel(port)) churn_posts++;
      end
    end
    turn++;
    @(posedge clk);
    churn_check_stall();
  end

  // Wait for every posted record to end
  while (!churn_idle()) begin
    @(posedge clk);
    churn_check_stall();
  end
  wait_cycles(2 * EVENT_HORIZON);
  churn_progress("churn done");
  churn_tracking = 1'b0;

  // FINAL CHECKS
  churn_check_model();
  if (churn_index_full != 0) churn_fail($sformatf("%0d index-full rejects", churn_index_full));
  if (churn_new_reused < CHURN_MIN_REUSED) begin
    churn_fail($sformatf("only %0d new orders took a used slot", churn_new_reused));
  end
  if (churn_acks != churn_new_accepted) begin
    churn_fail($sformatf("%0d new orders accepted, %0d acked", churn_new_accepted, churn_acks));
  end
  note($sformatf("%0d table-full rejects, %0d other new-order and %0d cancel rejects, %0d cancels skipped",
                 churn_table_full, churn_new_other, churn_cancel_other, churn_cancel_skipped));
endtask
