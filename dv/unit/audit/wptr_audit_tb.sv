// Audit testbench against a ring claim model and an AXI4 memory model.
module wptr_audit_tb;
  import wptr_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BUFFER_RECORDS = 64;
  localparam int HISTORY = 64;
  localparam int RECORD_BYTES = 32;
  localparam int PAGE_BYTES = 4096;
  localparam int NEVER = -1000;
  localparam int BURSTS_OUTSTANDING = 16;

  // A record at an even index waits this long for the next one to share its
  // beat. Alone, it reaches W within three more cycles (buffer, plan and the
  // W register) when the writer is idle at its arrival.
  localparam int PAIR_WAIT_CYCLES = 4;
  localparam int LONE_WRITE_CYCLES = PAIR_WAIT_CYCLES + 3;

  typedef struct {
    int cycles;
    int load;             // percent of cycles that offer a transaction
    int size_log2;
    int low_water;
    int consume_every;    // mean cycles between consumer writes, 0 for none
    int consume_percent;  // share of the written records consumed per write
    int clear_every;      // mean cycles between fail-closed clears, 0 for none
    int aw_ready;         // percent
    int w_ready;          // percent
    int b_delay_max;
    int error_percent;
    bit w_waits_for_aw;
    int reset_at;         // cycle of the phase to reset in, or -1
    int gap_percent;      // chance per cycle that traffic pauses
    int gap_max;          // longest pause in cycles
  } profile_t;

  typedef struct {
    logic [63:0] address;
    int          beats;
  } burst_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strobe;
    logic         last;
  } beat_t;

  typedef struct {
    int         ready_cycle;
    int         records;
    logic [1:0] response;
  } response_t;

  typedef struct {
    int           index;
    int           push_cycle;  // stage 22
    logic [255:0] record;
  } ring_write_t;

  typedef struct {
    int cycle;
    bit clear;
    logic [31:0] consumer;
  } host_event_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic init_active;
  txn_t txn_s1;
  logic fail_closed_s2;
  decided_t decided_s22;
  logic credit_return;
  logic [3:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic awvalid;
  logic awready;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [63:0] ring_base;
  logic [4:0] ring_size_log2;
  logic [31:0] ring_low_water;
  logic [31:0] consumer;
  logic consumer_write;
  logic fail_closed_clear;
  logic [31:0] producer;
  logic [31:0] dropped;
  logic fail_closed;
  logic error;
  logic irq_fail_closed;
  logic irq_error;

  always #5 clk = !clk;

  wptr_audit #(
      .AUDIT_BUFFER_RECORDS(BUFFER_RECORDS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .sequencer_audit_txn_s1(txn_s1),
      .audit_decision_fail_closed_s2(fail_closed_s2),
      .decision_audit_decided_s22(decided_s22),
      .audit_sequencer_credit_return(credit_return),
      .m_axi_audit_awid(awid),
      .m_axi_audit_awaddr(awaddr),
      .m_axi_audit_awlen(awlen),
      .m_axi_audit_awsize(awsize),
      .m_axi_audit_awburst(awburst),
      .m_axi_audit_awcache(awcache),
      .m_axi_audit_awvalid(awvalid),
      .m_axi_audit_awready(awready),
      .m_axi_audit_wdata(wdata),
      .m_axi_audit_wstrb(wstrb),
      .m_axi_audit_wlast(wlast),
      .m_axi_audit_wvalid(wvalid),
      .m_axi_audit_wready(wready),
      .m_axi_audit_bid(bid),
      .m_axi_audit_bresp(bresp),
      .m_axi_audit_bvalid(bvalid),
      .m_axi_audit_bready(bready),
      .csr_audit_ring_base(ring_base),
      .csr_audit_ring_size_log2(ring_size_log2),
      .csr_audit_ring_low_water(ring_low_water),
      .csr_audit_consumer(consumer),
      .csr_audit_consumer_write(consumer_write),
      .csr_audit_fail_closed_clear(fail_closed_clear),
      .audit_csr_producer(producer),
      .audit_csr_dropped(dropped),
      .audit_csr_fail_closed(fail_closed),
      .audit_csr_error(error),
      .audit_csr_irq_fail_closed(irq_fail_closed),
      .audit_csr_irq_error(irq_error)
  );

  // STATE
  int cycle;
  sequence_t next_sequence;
  int credits;
  txn_t sequenced[HISTORY];
  decided_t decisions[HISTORY];
  bit dropped_at[HISTORY];

  // Ring model, serial in sequence order
  longint ring_size;
  logic [31:0] model_claimed;
  logic [31:0] model_consumer;
  logic [31:0] model_dropped;
  bit model_fail_closed;
  host_event_t host_events[$];
  bit expected_flag[HISTORY];
  bit expected_state[HISTORY];
  logic [31:0] expected_dropped[HISTORY];
  bit expected_irq[HISTORY];
  int clear_cycle;
  int consumer_write_cycle;
  logic [31:0] consumer_register;
  logic [31:0] consumer_pending;
  bit consumer_pending_valid;
  logic [31:0] host_consumer;
  int last_host_write;

  // Memory model
  burst_t bursts[$];
  beat_t beats[$];
  response_t responses[$];
  ring_write_t ring_writes[$];
  logic [255:0] memory[logic [63:0]];
  int burst_beat;
  int burst_records;
  bit response_active;
  logic [31:0] acked;
  bit error_seen;
  bit error_last_cycle;
  int outstanding_aw;

  // Record timing, by ring index since reset
  int push_cycle_of[int];
  bit idle_at_push[int];
  int present_cycle_of[int];
  int next_push_index;
  int next_present_index;
  int records_accepted;
  bit w_held;
  int gap_left;
  int burst_first_halves;
  bit burst_has_pair;
  int beats_accepted;

  // COVERAGE
  int cover_drop;
  int cover_low_water_equal;
  int cover_low_water_below;
  int cover_clear_edge;
  int cover_consumer_edge;
  int cover_page_end;
  int cover_ring_end;
  int cover_start_odd;
  int cover_end_half;
  int cover_full_burst;
  int cover_error;
  int cover_w_before_aw;
  int cover_reset_outstanding;
  int cover_pair;
  int cover_pair_at_wait;
  int cover_lone_after_wait;
  int cover_lone_bound;
  int cover_lone_to_pairs;
  int records_written;
  int stall_cycles;
  int offered_cycles;

  // HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Audit record bytes as the specification table lays them out
  function automatic logic [255:0] audit_record(decided_t d);
    logic [63:0] info;
    info = 64'(d.txn.record_type) | (64'(d.outcome) << 8) | (64'(d.txn.source) << 16) |
        (64'(d.txn.bank) << 21) | (64'(d.handle.slot) << 22) | (64'(d.handle.generation) << 39);
    return {info, d.txn.ptp, d.txn.cycle, d.txn.sequence_number};
  endfunction

  function automatic logic [63:0] ring_address(int index);
    logic [63:0] base;
    base = {ring_base[63:12], 12'h0};
    return base + 64'((longint'(index) % ring_size) * RECORD_BYTES);
  endfunction

  // CLAIM MODEL
  // Host events of cycle c reach the transaction sequenced in c + 2.
  task automatic model_cycle(bit offer, decided_t d);
    int free;
    bit closed_before;
    bit latch;
    ring_write_t w;
    while (host_events.size() != 0 && host_events[0].cycle + 2 <= cycle) begin
      if (host_events[0].clear) model_fail_closed = 1'b0;
      else model_consumer = host_events[0].consumer;
      void'(host_events.pop_front());
    end

    closed_before = model_fail_closed;
    latch = 1'b0;
    dropped_at[cycle%HISTORY] = 1'b0;
    if (offer) begin
      free = int'(ring_size) - int'(model_claimed - model_consumer);
      if (free <= 0) begin
        model_dropped++;
        latch = 1'b1;
        cover_drop++;
        dropped_at[cycle%HISTORY] = 1'b1;
      end else begin
        if (consumer_write_cycle == cycle - 2 && dropped_at[(cycle-1)%HISTORY]) begin
          cover_consumer_edge++;
        end
        w.index = int'(model_claimed);
        w.push_cycle = cycle + int'(STAGE_F1);
        w.record = audit_record(d);
        push_cycle_of[w.index] = w.push_cycle;
        ring_writes.push_back(w);
        model_claimed++;
        if (free - 1 < ring_low_water) latch = 1'b1;
        if (free - 1 == int'(ring_low_water)) cover_low_water_equal++;
        if (free - 1 == int'(ring_low_water) - 1) cover_low_water_below++;
      end
      if (clear_cycle == cycle - 2 && sequenced[(cycle-1)%HISTORY].valid &&
          expected_flag[(cycle-1)%HISTORY] && !closed_before) begin
        cover_clear_edge++;
      end
    end
    model_fail_closed = closed_before || latch;
    expected_flag[cycle%HISTORY] = closed_before;
    expected_state[cycle%HISTORY] = model_fail_closed;
    expected_dropped[cycle%HISTORY] = model_dropped;
    expected_irq[cycle%HISTORY] = latch && !closed_before;
  endtask

  // HOST
  task automatic host_cycle(profile_t profile);
    host_event_t e;
    logic [31:0] target;
    bit may_write;
    bit write_consumer;
    bit clear;
    may_write = cycle - last_host_write >= 3;
    write_consumer = may_write && profile.consume_every != 0 &&
        $urandom_range(profile.consume_every - 1, 0) == 0;
    clear = may_write && !write_consumer && profile.clear_every != 0 &&
        $urandom_range(profile.clear_every - 1, 0) == 0;
    consumer_write = 1'b0;
    fail_closed_clear = 1'b0;

    // The register takes a written value one cycle after the write
    if (consumer_pending_valid) begin
      consumer = consumer_pending;
      consumer_pending_valid = 1'b0;
    end

    if (write_consumer) begin
      target = host_consumer + (producer - host_consumer) * profile.consume_percent / 100;
      host_consumer = target;
      consumer_write = 1'b1;
      consumer_pending = target;
      consumer_pending_valid = 1'b1;
      // Some writes show the value in the strobe cycle already, which must not matter
      if (chance(30)) consumer = target;
      last_host_write = cycle;
      consumer_write_cycle = cycle;
      e.cycle = cycle;
      e.clear = 1'b0;
      e.consumer = target;
      host_events.push_back(e);
    end else if (clear) begin
      fail_closed_clear = 1'b1;
      last_host_write = cycle;
      clear_cycle = cycle;
      e.cycle = cycle;
      e.clear = 1'b1;
      e.consumer = '0;
      host_events.push_back(e);
    end
  endtask

  // SEQUENCER
  task automatic sequencer_cycle(profile_t profile, bit generate_traffic);
    txn_t txn;
    decided_t d;
    bit offer;
    if (credit_return) begin
      credits++;
      if (credits > BUFFER_RECORDS) $fatal(1, "cycle %0d: %0d audit credits", cycle, credits);
    end

    if (gap_left != 0) begin
      gap_left--;
      offer = 1'b0;
    end else begin
      if (chance(profile.gap_percent)) gap_left = $urandom_range(profile.gap_max, 1);
      offer = generate_traffic && chance(profile.load);
    end
    if (offer) offered_cycles++;
    if (offer && credits == 0) begin
      stall_cycles++;
      offer = 1'b0;
    end

    txn = '0;
    d   = '0;
    if (offer) begin
      credits--;
      txn.valid = 1'b1;
      txn.source = source_t'($urandom_range(17, 0));
      txn.record_type = 8'($urandom);
      txn.sequence_number = next_sequence;
      txn.cycle = cycle_t'(cycle);
      txn.ptp = random_word();
      txn.bank = 1'($urandom);
      txn.client_order_id = random_word();
      txn.tag = random_word();
      next_sequence++;
      d.txn = txn;
      d.accept = 1'($urandom);
      d.outcome = 8'($urandom);
      d.handle.slot = slot_t'($urandom);
      d.handle.generation = generation_t'($urandom);
      d.handle.epoch = epoch_t'($urandom);
    end
    sequenced[cycle%HISTORY] = txn;
    decisions[cycle%HISTORY] = d;
    model_cycle(offer, d);
  endtask

  // STATUS CHECKS
  task automatic check_status();
    int at;
    at = cycle - 2;
    if (sequenced[at%HISTORY].valid && fail_closed_s2 !== expected_flag[at%HISTORY]) begin
      $fatal(1, "cycle %0d: sequence %0d fail-closed %b, expected %b", cycle,
             sequenced[at%HISTORY].sequence_number, fail_closed_s2, expected_flag[at%HISTORY]);
    end
    if (fail_closed !== expected_state[at%HISTORY] || dropped !== expected_dropped[at%HISTORY] ||
        irq_fail_closed !== expected_irq[at%HISTORY]) begin
      $fatal(1, "cycle %0d: fail-closed %b dropped %0d irq %b, expected %b %0d %b", cycle,
             fail_closed, dropped, irq_fail_closed, expected_state[at%HISTORY],
             expected_dropped[at%HISTORY], expected_irq[at%HISTORY]);
    end
    if (producer !== acked || error !== error_seen || irq_error !== error_last_cycle) begin
      $fatal(1, "cycle %0d: producer %0d error %b irq %b, expected %0d %b %b", cycle, producer,
             error, irq_error, acked, error_seen, error_last_cycle);
    end
  endtask

  // MEMORY
  task automatic check_beat(burst_t burst, beat_t beat);
    logic [63:0] beat_address;
    bit half_valid;
    ring_write_t w;
    beat_address = burst.address + 64'(burst_beat * 64);
    if (beat.last !== (burst_beat == burst.beats - 1)) begin
      $fatal(1, "cycle %0d: WLAST %b on beat %0d of %0d", cycle, beat.last, burst_beat,
             burst.beats);
    end
    if (!(beat.strobe inside {64'h0000_0000_FFFF_FFFF, 64'hFFFF_FFFF_0000_0000, '1})) begin
      $fatal(1, "cycle %0d: WSTRB %h", cycle, beat.strobe);
    end
    if (burst_beat == 0 && beat.strobe == 64'hFFFF_FFFF_0000_0000) cover_start_odd++;
    if (beat.last && beat.strobe == 64'h0000_0000_FFFF_FFFF) cover_end_half++;
    if (burst_beat == 0) begin
      burst_first_halves = beat.strobe == '1 ? 2 : 1;
      burst_has_pair = 1'b0;
    end
    if (beat.strobe == '1) begin
      cover_pair++;
      if (burst_beat != 0) burst_has_pair = 1'b1;
      if (ring_writes.size() > 1) note_pair(ring_writes[0], ring_writes[1]);
    end
    if (beat.last && burst_first_halves == 1 && burst_has_pair) cover_lone_to_pairs++;
    if (beat.strobe == 64'h0000_0000_FFFF_FFFF && ring_writes.size() != 0) begin
      check_lone(ring_writes[0]);
    end
    for (int half = 0; half < 2; half++) begin
      half_valid = beat.strobe[32*half];
      if (!half_valid) continue;
      if (ring_writes.size() == 0) $fatal(1, "cycle %0d: write with no record claimed", cycle);
      w = ring_writes.pop_front();
      if (beat_address + 64'(32 * half) != ring_address(w.index)) begin
        $fatal(1, "cycle %0d: record %0d written at %h, expected %h", cycle, w.index,
               beat_address + 64'(32 * half), ring_address(w.index));
      end
      if (beat.data[256*half+:256] !== w.record) begin
        $fatal(1, "cycle %0d: record %0d data %h, expected %h", cycle, w.index,
               beat.data[256*half+:256], w.record);
      end
      memory[ring_address(w.index)] = w.record;
      burst_records++;
      records_written++;
    end
  endtask

  // An even record written alone: its partner must have come too late, and
  // an idle writer must have shown the record on W within the bound.
  task automatic check_lone(ring_write_t w);
    int partner_delay;
    if (w.index % 2 != 0)
      $fatal(1, "cycle %0d: record %0d alone in the lower half", cycle, w.index);
    if (ring_writes.size() > 1) begin
      partner_delay = ring_writes[1].push_cycle - w.push_cycle;
      if (partner_delay <= PAIR_WAIT_CYCLES) begin
        $fatal(1, "cycle %0d: record %0d written alone, record %0d came %0d cycles later", cycle,
               w.index, ring_writes[1].index, partner_delay);
      end
      if (partner_delay == PAIR_WAIT_CYCLES + 1) cover_lone_after_wait++;
    end
    if (!present_cycle_of.exists(w.index)) begin
      $fatal(1, "cycle %0d: record %0d accepted but never shown on W", cycle, w.index);
    end
    if (idle_at_push[w.index]) begin
      cover_lone_bound++;
      if (present_cycle_of[w.index] - w.push_cycle > LONE_WRITE_CYCLES) begin
        $fatal(1, "cycle %0d: lone record %0d arrived in cycle %0d, on W in cycle %0d", cycle,
               w.index, w.push_cycle, present_cycle_of[w.index]);
      end
    end
  endtask

  // A pair in one beat whose odd record came exactly at the end of the wait
  task automatic note_pair(ring_write_t even, ring_write_t odd);
    if (odd.push_cycle - even.push_cycle == PAIR_WAIT_CYCLES) cover_pair_at_wait++;
  endtask

  task automatic accept_burst();
    burst_t burst;
    logic [63:0] base;
    longint offset;
    base = {ring_base[63:12], 12'h0};
    burst.address = awaddr;
    burst.beats = int'(awlen) + 1;
    if (awsize != 3'd6 || awburst != 2'b01 || awcache != 4'b0011 || awid != 4'h0) begin
      $fatal(1, "cycle %0d: AW size %0d burst %0d cache %h id %0d", cycle, awsize, awburst,
             awcache, awid);
    end
    if (burst.beats > 16 || awaddr[5:0] != 0) begin
      $fatal(1, "cycle %0d: AW %h of %0d beats", cycle, awaddr, burst.beats);
    end
    offset = longint'(awaddr - base);
    if (awaddr < base || offset + 64 * burst.beats > ring_size * RECORD_BYTES) begin
      $fatal(1, "cycle %0d: burst %h of %0d beats leaves the ring", cycle, awaddr, burst.beats);
    end
    if (int'(awaddr[11:0]) + 64 * burst.beats > PAGE_BYTES) begin
      $fatal(1, "cycle %0d: burst %h of %0d beats crosses 4 KiB", cycle, awaddr, burst.beats);
    end
    if (int'(awaddr[11:0]) + 64 * burst.beats == PAGE_BYTES) cover_page_end++;
    if (offset + 64 * burst.beats == ring_size * RECORD_BYTES) cover_ring_end++;
    if (burst.beats == 16) cover_full_burst++;
    bursts.push_back(burst);
    outstanding_aw++;
  endtask

  // Beats wait for their burst address, then complete it
  task automatic process_beats(profile_t profile);
    response_t response;
    while (bursts.size() != 0 && beats.size() != 0) begin
      check_beat(bursts[0], beats[0]);
      burst_beat++;
      if (beats[0].last) begin
        response.ready_cycle = cycle + $urandom_range(profile.b_delay_max, 1);
        response.records = burst_records;
        response.response = chance(profile.error_percent) ? 2'($urandom_range(3, 2)) : 2'b00;
        responses.push_back(response);
        void'(bursts.pop_front());
        burst_beat = 0;
        burst_records = 0;
      end
      void'(beats.pop_front());
    end
  endtask

  task automatic memory_drive(profile_t profile);
    awready = chance(profile.aw_ready);
    wready  = chance(profile.w_ready);
    if (profile.w_waits_for_aw && bursts.size() == 0) wready = 1'b0;
    if (!response_active && responses.size() != 0 && responses[0].ready_cycle <= cycle) begin
      response_active = 1'b1;
    end
    bvalid = response_active;
    bresp = response_active ? responses[0].response : 2'b00;
    bid = 4'h0;
  endtask

  task automatic memory_sample(profile_t profile);
    beat_t beat;
    error_last_cycle = 1'b0;
    if (awvalid && awready) accept_burst();

    // Records in a newly shown beat, in ring order
    if (wvalid && !w_held) begin
      for (int half = 0; half < 2; half++) begin
        if (wstrb[32*half]) begin
          present_cycle_of[next_present_index] = cycle;
          next_present_index++;
        end
      end
    end
    w_held = wvalid && !wready;

    if (wvalid && wready) begin
      records_accepted += int'(wstrb[0]) + int'(wstrb[32]);
      beats_accepted++;
      if (bursts.size() == 0) cover_w_before_aw++;
      beat.data   = wdata;
      beat.strobe = wstrb;
      beat.last   = wlast;
      beats.push_back(beat);
    end
    process_beats(profile);
    note_push();
    if (bvalid && bready) begin
      acked += 32'(responses[0].records);
      if (responses[0].response[1]) begin
        error_seen = 1'b1;
        error_last_cycle = 1'b1;
        cover_error++;
      end
      void'(responses.pop_front());
      response_active = 1'b0;
      outstanding_aw--;
    end
  endtask

  // The writer is idle at a record's arrival when every earlier record has
  // been accepted on W with its address, and a burst can still be tracked.
  task automatic note_push();
    if (push_cycle_of.exists(next_push_index) && push_cycle_of[next_push_index] == cycle) begin
      idle_at_push[next_push_index] = records_accepted == next_push_index && beats.size() == 0 &&
          !(awvalid && !awready) && outstanding_aw < BURSTS_OUTSTANDING;
      next_push_index++;
    end
  endtask

  // RESET
  task automatic clear_model();
    for (int h = 0; h < HISTORY; h++) begin
      sequenced[h] = '0;
      decisions[h] = '0;
      expected_flag[h] = 1'b0;
      expected_state[h] = 1'b0;
      expected_dropped[h] = '0;
      expected_irq[h] = 1'b0;
      dropped_at[h] = 1'b0;
    end
    next_sequence = '0;
    credits = BUFFER_RECORDS;
    model_claimed = '0;
    model_consumer = '0;
    model_dropped = '0;
    model_fail_closed = 1'b0;
    host_events.delete();
    clear_cycle = NEVER;
    consumer_write_cycle = NEVER;
    consumer_pending_valid = 1'b0;
    host_consumer = '0;
    consumer = '0;
    last_host_write = NEVER;
    bursts.delete();
    beats.delete();
    responses.delete();
    ring_writes.delete();
    memory.delete();
    burst_beat = 0;
    burst_records = 0;
    response_active = 1'b0;
    acked = '0;
    error_seen = 1'b0;
    error_last_cycle = 1'b0;
    outstanding_aw = 0;
    push_cycle_of.delete();
    idle_at_push.delete();
    present_cycle_of.delete();
    next_push_index = 0;
    next_present_index = 0;
    records_accepted = 0;
    w_held = 1'b0;
    gap_left = 0;
    burst_first_halves = 0;
    burst_has_pair = 1'b0;
  endtask

  task automatic idle_inputs();
    txn_s1 = '0;
    decided_s22 = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    bid = 4'h0;
    consumer_write = 1'b0;
    fail_closed_clear = 1'b0;
  endtask

  task automatic apply_reset(profile_t profile);
    @(negedge clk);
    rst_n = 1'b0;
    init_active = 1'b1;
    idle_inputs();
    clear_model();
    ring_base = {52'(random_word() >> $urandom_range(40, 0)), 12'($urandom)};
    ring_size_log2 = 5'(profile.size_log2);
    ring_size = longint'(1) << profile.size_log2;
    ring_low_water = 32'(profile.low_water);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (16) begin
      @(negedge clk);
      cycle++;
      bvalid  = 1'b0;
      awready = 1'b1;
      wready  = 1'b1;
      #1;
      if (awvalid || wvalid || bready || credit_return) begin
        $fatal(1, "cycle %0d: audit master active during init", cycle);
      end
    end
    @(negedge clk);
    cycle++;
    init_active = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
  endtask

  // ONE CYCLE
  task automatic run_cycle(profile_t profile, bit generate_traffic);
    @(negedge clk);
    cycle++;
    check_status();
    host_cycle(profile);
    sequencer_cycle(profile, generate_traffic);
    txn_s1 = sequenced[(cycle-1)%HISTORY];
    decided_s22 = decisions[(cycle-22)%HISTORY];
    memory_drive(profile);
    #1;
    memory_sample(profile);
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
  endtask

  task automatic run_phase(string name, profile_t profile);
    int written_before;
    written_before = records_written;
    apply_reset(profile);
    for (int c = 0; c < profile.cycles; c++) begin
      if (c == profile.reset_at) begin
        if (outstanding_aw != 0 || bursts.size() != 0) cover_reset_outstanding++;
        $display("phase %s: reset at cycle %0d with %0d bursts outstanding", name, cycle,
                 outstanding_aw);
        apply_reset(profile);
      end
      run_cycle(profile, 1'b1);
    end
    drain(profile);
    $display("phase %s: %0d records written, %0d dropped, producer %0d, cycle %0d", name,
             records_written - written_before, model_dropped, producer, cycle);
  endtask

  // Drain with the memory ready and the host consuming, then check rest state
  task automatic drain(profile_t profile);
    profile_t quiet;
    int waited;
    quiet = profile;
    quiet.aw_ready = 100;
    quiet.w_ready = 100;
    quiet.w_waits_for_aw = 1'b0;
    quiet.clear_every = 0;
    quiet.consume_every = 0;
    waited = 0;
    do begin
      run_cycle(quiet, 1'b0);
      waited++;
      if (waited > 5000) $fatal(1, "drain stuck: %0d records unwritten", ring_writes.size());
    end while (ring_writes.size() != 0 || responses.size() != 0 || response_active ||
               bursts.size() != 0 || credits != BUFFER_RECORDS);
    repeat (4) run_cycle(quiet, 1'b0);
    if (producer != model_claimed) begin
      $fatal(1, "producer %0d after drain, %0d claimed", producer, model_claimed);
    end
    if (credits != BUFFER_RECORDS) $fatal(1, "%0d audit credits after drain", credits);
    for (int back = 1; back <= int'(ring_size) && back <= int'(model_claimed); back++) begin
      int index;
      index = int'(model_claimed) - back;
      if (!memory.exists(ring_address(index))) begin
        $fatal(1, "record %0d missing at %h", index, ring_address(index));
      end
    end
  endtask

  // PHASES
  initial begin
    profile_t basic;
    profile_t full_ring;
    profile_t pages;
    profile_t with_reset;
    profile_t full_rate;
    profile_t gaps;
    profile_t slow_gaps;
    int rate_records;
    int rate_beats;
    int rate_offered;
    int rate_stalls;
    int targets[$];

    basic = '{
        cycles: 6000,
        load: 80,
        size_log2: 7,
        low_water: 8,
        consume_every: 20,
        consume_percent: 100,
        clear_every: 400,
        aw_ready: 70,
        w_ready: 70,
        b_delay_max: 12,
        error_percent: 3,
        w_waits_for_aw: 1'b0,
        reset_at: -1,
        gap_percent: 0,
        gap_max: 1
    };
    full_ring = '{
        cycles: 10000,
        load: 70,
        size_log2: 7,
        low_water: 16,
        consume_every: 150,
        consume_percent: 60,
        clear_every: 60,
        aw_ready: 60,
        w_ready: 80,
        b_delay_max: 20,
        error_percent: 2,
        w_waits_for_aw: 1'b1,
        reset_at: -1,
        gap_percent: 0,
        gap_max: 1
    };
    pages = '{
        cycles: 10000,
        load: 90,
        size_log2: 9,
        low_water: 3,
        consume_every: 15,
        consume_percent: 100,
        clear_every: 300,
        aw_ready: 30,
        w_ready: 40,
        b_delay_max: 60,
        error_percent: 5,
        w_waits_for_aw: 1'b0,
        reset_at: -1,
        gap_percent: 0,
        gap_max: 1
    };
    with_reset = pages;
    with_reset.size_log2 = 8;
    with_reset.cycles = 5000;
    with_reset.reset_at = 2500;
    with_reset.w_waits_for_aw = 1'b1;
    with_reset.gap_percent = 5;
    with_reset.gap_max = 8;
    gaps = '{
        cycles: 12000,
        load: 85,
        size_log2: 10,
        low_water: 8,
        consume_every: 10,
        consume_percent: 100,
        clear_every: 500,
        aw_ready: 60,
        w_ready: 70,
        b_delay_max: 10,
        error_percent: 2,
        w_waits_for_aw: 1'b0,
        reset_at: -1,
        gap_percent: 12,
        gap_max: 12
    };
    // A held W channel keeps the next plan waiting, so the odd record after a
    // lone one starts a burst together with the pairs behind it.
    slow_gaps = gaps;
    slow_gaps.cycles = 8000;
    slow_gaps.aw_ready = 40;
    slow_gaps.w_ready = 35;
    slow_gaps.gap_percent = 10;
    slow_gaps.gap_max = 10;
    full_rate = '{
        cycles: 8000,
        load: 100,
        size_log2: 12,
        low_water: 64,
        consume_every: 8,
        consume_percent: 100,
        clear_every: 0,
        aw_ready: 100,
        w_ready: 100,
        b_delay_max: 30,
        error_percent: 1,
        w_waits_for_aw: 1'b0,
        reset_at: -1,
        gap_percent: 0,
        gap_max: 1
    };

    cycle = 0;
    rst_n = 1'b0;
    init_active = 1'b1;
    idle_inputs();
    clear_model();

    run_phase("basic", basic);
    run_phase("full ring", full_ring);
    run_phase("pages", pages);
    run_phase("reset", with_reset);
    run_phase("gaps", gaps);
    run_phase("slow gaps", slow_gaps);
    rate_offered = offered_cycles;
    rate_stalls  = stall_cycles;
    rate_records = records_written;
    rate_beats   = beats_accepted;
    run_phase("full rate", full_rate);
    rate_offered = offered_cycles - rate_offered;
    rate_stalls  = stall_cycles - rate_stalls;
    rate_records = records_written - rate_records;
    rate_beats   = beats_accepted - rate_beats;

    $display("full rate: %0d of %0d offered cycles stalled for an audit credit", rate_stalls,
             rate_offered);
    if (rate_stalls * 100 > rate_offered) $fatal(1, "audit writes fall behind at full rate");

    // Back-to-back records pair up, so the ring needs half a beat per record
    $display("full rate: %0d records in %0d beats", rate_records, rate_beats);
    if (rate_beats * 100 > rate_records * 51) $fatal(1, "records not packed two to a beat");

    $display("coverage: drops %0d, low water equal %0d below %0d, clear edge %0d", cover_drop,
             cover_low_water_equal, cover_low_water_below, cover_clear_edge);
    $display("coverage: consumer write reaches a full ring at c+2 %0d", cover_consumer_edge);
    $display("coverage: page end %0d, ring end %0d, 16 beats %0d, odd start %0d, half end %0d",
             cover_page_end, cover_ring_end, cover_full_burst, cover_start_odd, cover_end_half);
    $display("coverage: errors %0d, W before AW %0d, resets with bursts out %0d", cover_error,
             cover_w_before_aw, cover_reset_outstanding);
    $display("coverage: pairs %0d, pair at the wait %0d, alone after the wait %0d", cover_pair,
             cover_pair_at_wait, cover_lone_after_wait);
    $display("coverage: lone records timed %0d, bursts from a lone record to pairs %0d",
             cover_lone_bound, cover_lone_to_pairs);
    targets = '{
        cover_drop,
        cover_low_water_equal,
        cover_low_water_below,
        cover_clear_edge,
        cover_consumer_edge,
        cover_page_end,
        cover_ring_end,
        cover_full_burst,
        cover_start_odd,
        cover_end_half,
        cover_error,
        cover_w_before_aw,
        cover_reset_outstanding,
        cover_pair,
        cover_pair_at_wait,
        cover_lone_after_wait,
        cover_lone_bound,
        cover_lone_to_pairs
    };
    foreach (targets[target]) begin
      if (targets[target] == 0) $fatal(1, "coverage target %0d was not reached", target);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
