// Front-end test from the stream ports to the stage 1 transaction.
module wptr_ingress_chain_tb;
  import wptr_pkg::*;
  import wptr_ingress_model_pkg::*;

  localparam int unsigned PORTS = STRATEGY_PORTS + VENUE_PORTS;
  localparam int unsigned SOURCES = PORTS + 2;
  localparam int unsigned STEP = 16;
  localparam int unsigned QUERY = 17;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned PENDING_BURSTS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam longint unsigned SWEEP_CYCLES = longint'(INIT_SWEEP_CYCLES);
  localparam longint unsigned SEQUENCE_DELAY = longint'(INGRESS_TO_SEQUENCE);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic init_active;
  logic [11:0] init_address;
  logic init_done;
  logic [PORTS-1:0][BEAT_W-1:0] tdata;
  logic [PORTS-1:0] tvalid;
  logic [PORTS-1:0] tready;
  logic [PORTS-1:0] tlast;
  logic [STRATEGY_PORTS-1:0] slot_return;
  logic [PORTS-1:0] port_request;
  logic [PORTS-1:0][RECORD_W-1:0] port_record;
  logic [PORTS-1:0] port_malformed;
  logic [PORTS-1:0] port_grant;
  logic step_request;
  session_t step_session;
  slot_t step_slot;
  generation_t step_generation;
  logic step_grant;
  logic query_request;
  account_t query_account;
  instrument_t query_instrument;
  logic query_grant;
  logic sequencer_ready;
  logic arbiter_valid_s0;
  source_t arbiter_source_s0;
  logic [RECORD_W-1:0] arbiter_record_s0;
  logic arbiter_malformed_s0;
  ptp_t ptp_time;
  logic commit;
  logic credit_return;
  txn_t txn_s1;
  logic issue;
  cycle_t cycle_count;
  sequence_t commit_sequence;
  logic active_bank;

  wptr_init u_init (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_address(init_address),
      .init_done(init_done)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    wptr_ingress_port #(
        .REPORT(port >= STRATEGY_PORTS)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .init_active(init_active),
        .s_tdata(tdata[port]),
        .s_tvalid(tvalid[port]),
        .s_tready(tready[port]),
        .s_tlast(tlast[port]),
        .egress_ingress_slot_return(port < STRATEGY_PORTS ? slot_return[port%STRATEGY_PORTS] : 1'b0),
        .ingress_arbiter_request(port_request[port]),
        .ingress_arbiter_record(port_record[port]),
        .ingress_arbiter_malformed(port_malformed[port]),
        .arbiter_ingress_grant(port_grant[port])
    );
  end

  wptr_arbiter u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .report_arbiter_request(port_request[PORTS-1:STRATEGY_PORTS]),
      .report_arbiter_record(port_record[PORTS-1:STRATEGY_PORTS]),
      .report_arbiter_malformed(port_malformed[PORTS-1:STRATEGY_PORTS]),
      .arbiter_report_grant(port_grant[PORTS-1:STRATEGY_PORTS]),
      .strategy_arbiter_request(port_request[STRATEGY_PORTS-1:0]),
      .strategy_arbiter_record(port_record[STRATEGY_PORTS-1:0]),
      .strategy_arbiter_malformed(port_malformed[STRATEGY_PORTS-1:0]),
      .arbiter_strategy_grant(port_grant[STRATEGY_PORTS-1:0]),
      .mass_cancel_arbiter_request(step_request),
      .mass_cancel_arbiter_session(step_session),
      .mass_cancel_arbiter_slot(step_slot),
      .mass_cancel_arbiter_generation(step_generation),
      .mass_cancel_arbiter_venue('0),
      .mass_cancel_arbiter_hold(1'b0),
      .arbiter_mass_cancel_grant(step_grant),
      .csr_arbiter_query_request(query_request),
      .csr_arbiter_query_account(query_account),
      .csr_arbiter_query_instrument(query_instrument),
      .arbiter_csr_query_grant(query_grant),
      .csr_arbiter_report_run(8'd8),
      .csr_arbiter_step_run(8'd8),
      .sequencer_arbiter_ready(sequencer_ready),
      .arbiter_sequencer_valid_s0(arbiter_valid_s0),
      .arbiter_sequencer_source_s0(arbiter_source_s0),
      .arbiter_sequencer_record_s0(arbiter_record_s0),
      .arbiter_sequencer_malformed_s0(arbiter_malformed_s0)
  );

  wptr_sequencer u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .arbiter_sequencer_valid_s0(arbiter_valid_s0),
      .arbiter_sequencer_source_s0(arbiter_source_s0),
      .arbiter_sequencer_record_s0(arbiter_record_s0),
      .arbiter_sequencer_malformed_s0(arbiter_malformed_s0),
      .sequencer_arbiter_ready(sequencer_ready),
      .ptp_time(ptp_time),
      .bank_sequencer_commit(commit),
      .audit_sequencer_credit_return(credit_return),
      .sequencer_pipeline_txn_s1(txn_s1),
      .sequencer_issue(issue),
      .sequencer_cycle_count(cycle_count),
      .sequencer_csr_commit_sequence(commit_sequence),
      .sequencer_csr_active_bank(active_bank),
      .sequencer_mass_cancel_bank()
  );

  // STIMULUS STATE
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic last;
    logic ends;
  } beat_entry_t;

  beat_entry_t pending[PORTS][$];
  expected_t expected[SOURCES][$];
  longint unsigned end_cycle[PORTS][$];
  longint unsigned slot_due[STRATEGY_PORTS][$];
  longint unsigned credit_due[$];
  int unsigned idle_percent;
  int unsigned malformed_percent;
  int unsigned internal_percent;
  int unsigned commit_percent;
  int unsigned credit_delay_max;
  bit step_waiting;
  bit query_waiting;
  bit exact_latency;
  longint unsigned cycle;
  longint unsigned sequence_count;
  bit bank;
  bit commit_history[2];
  ptp_t ptp_history[HISTORY];
  bit bank_history[HISTORY];
  int unsigned records_waiting;

  // COVERAGE
  int unsigned transactions;
  int unsigned exact_latency_checks;
  int unsigned first_cycle_accepts;
  int unsigned sweeps;

  function automatic int unsigned slot_of(longint unsigned at);
    return int'(at % longint'(HISTORY));
  endfunction

  task automatic send_record(int unsigned port);
    burst_t burst;
    expected_t expected_record;
    beat_entry_t entry;
    bit report;
    kind_e kind;
    report = port >= STRATEGY_PORTS;
    kind   = KIND_GOOD;
    if ($urandom_range(99) < malformed_percent) begin
      case ($urandom_range(
          3
      ))
        0: kind = KIND_EARLY_LAST;
        1: kind = KIND_MISSING_LAST;
        2: kind = KIND_BAD_TYPE;
        default: kind = KIND_ZERO_BEAT;
      endcase
    end
    burst = make_burst(report, kind);
    expected_record = expect_record(report, burst);
    for (int unsigned beat = 0; beat < int'(burst.beats); beat++) begin
      entry.data = burst.data[beat];
      entry.last = burst.last[beat];
      entry.ends = beat == int'(burst.record_beats) - 1;
      pending[port].push_back(entry);
    end
    expected[port].push_back(expected_record);
    records_waiting++;
  endtask

  // CYCLE MODEL, CHECKS AND DRIVE
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned source = 0; source < SOURCES; source++) expected[source].delete();
      for (int unsigned port = 0; port < PORTS; port++) begin
        pending[port].delete();
        end_cycle[port].delete();
      end
      for (int unsigned port = 0; port < STRATEGY_PORTS; port++) slot_due[port].delete();
      credit_due.delete();
      records_waiting = 0;
      cycle = 0;
      sequence_count = 0;
      bank = 1'b0;
      commit_history = '{0, 0};
      step_waiting = 1'b0;
      query_waiting = 1'b0;
      tvalid <= '0;
      slot_return <= '0;
      credit_return <= 1'b0;
      commit <= 1'b0;
      step_request <= 1'b0;
      query_request <= 1'b0;
    end else begin
      // STAMPS
      if (commit_history[1]) bank = !bank;
      ptp_history[slot_of(cycle)]  = ptp_time;
      bank_history[slot_of(cycle)] = bank;
      if (cycle_count != cycle) $fatal(1, "cycle %0d: cycle count %0d", cycle, cycle_count);

      // INIT SWEEP
      if (cycle < SWEEP_CYCLES) begin
        if (tready != '0 || !init_active) begin
          $fatal(1, "cycle %0d: TREADY %b during the sweep", cycle, tready);
        end
      end else if (cycle == SWEEP_CYCLES) begin
        if (tready != '1 || tvalid != '1) begin
          $fatal(1, "first cycle after the sweep: TREADY %b TVALID %b", tready, tvalid);
        end
        first_cycle_accepts++;
      end

      // STAGE 1
      if (txn_s1.valid) begin
        int unsigned source;
        longint unsigned sequenced;
        expected_t want;
        txn_t expected_txn;
        source = int'(txn_s1.source);
        sequenced = cycle - 1;
        if (source >= SOURCES || expected[source].size() == 0 ||
            (source < PORTS && end_cycle[source].size() == 0)) begin
          $fatal(1, "cycle %0d: transaction from source %0d not expected", cycle, source);
        end
        want = expected[source].pop_front();
        expected_txn = expect_txn(
          source,
          want.record,
          want.malformed,
          sequence_count,
          sequenced,
          ptp_history[slot_of(
            sequenced
          )],
          bank_history[slot_of(
            sequenced)]
        );
        if (txn_s1 !== expected_txn) begin
          $display("seen     %p", txn_s1);
          $display("expected %p", expected_txn);
          $fatal(1, "cycle %0d: transaction %0d from source %0d differs", cycle, sequence_count,
                 source);
        end
        if (source < PORTS) begin
          longint unsigned ended;
          ended = end_cycle[source].pop_front();
          if (sequenced < ended + SEQUENCE_DELAY ||
              (exact_latency && sequenced != ended + SEQUENCE_DELAY)) begin
            $fatal(1, "cycle %0d: source %0d ended in cycle %0d, sequenced in %0d", cycle, source,
                   ended, sequenced);
          end
          if (exact_latency) exact_latency_checks++;
        end
        sequence_count++;
        transactions++;
        records_waiting--;
        if (source < STRATEGY_PORTS) begin
          slot_due[source].push_back(cycle + longint'($urandom_range(60, 1)));
        end
        credit_due.push_back(cycle + longint'($urandom_range(credit_delay_max, 1)));
      end

      // STREAMS
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (tvalid[port] && tready[port]) begin
          beat_entry_t head;
          head = pending[port].pop_front();
          if (head.ends) end_cycle[port].push_back(cycle);
        end
        if (!(tvalid[port] && !tready[port])) begin
          if (pending[port].size() != 0 && $urandom_range(99) >= idle_percent) begin
            tvalid[port] <= 1'b1;
            tdata[port]  <= pending[port][0].data;
            tlast[port]  <= pending[port][0].last;
          end else begin
            tvalid[port] <= 1'b0;
          end
        end
      end

      // INTERNAL REQUESTS
      if (step_grant) step_waiting = 1'b0;
      if (query_grant) query_waiting = 1'b0;
      if (!step_waiting && $urandom_range(999) < internal_percent) begin
        expected_t item;
        item = '0;
        item.record = step_record(3'($urandom), 17'($urandom), 16'($urandom));
        expected[STEP].push_back(item);
        step_session <= item.record[18:16];
        step_slot <= item.record[80:64];
        step_generation <= item.record[111:96];
        step_waiting = 1'b1;
        records_waiting++;
      end
      if (!query_waiting && $urandom_range(999) < internal_percent) begin
        expected_t item;
        item = '0;
        item.record = query_record(12'($urandom), 16'($urandom));
        expected[QUERY].push_back(item);
        query_account <= item.record[59:48];
        query_instrument <= item.record[47:32];
        query_waiting = 1'b1;
        records_waiting++;
      end
      step_request  <= step_waiting;
      query_request <= query_waiting;

      // RETURNS
      for (int unsigned port = 0; port < STRATEGY_PORTS; port++) begin
        bit fire;
        fire = 1'b0;
        if (slot_due[port].size() != 0 && slot_due[port][0] <= cycle) begin
          void'(slot_due[port].pop_front());
          fire = 1'b1;
        end
        slot_return[port] <= fire;
      end
      begin
        bit fire;
        fire = 1'b0;
        if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
          void'(credit_due.pop_front());
          fire = 1'b1;
        end
        credit_return <= fire;
      end

      commit <= $urandom_range(999) < commit_percent;
      commit_history[1] = commit_history[0];
      commit_history[0] = commit;
      ptp_time <= {$urandom, $urandom};
      cycle++;
    end
  end

  // PHASES
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic wait_idle();
    int unsigned cycles = 0;
    while (records_waiting != 0) begin
      wait_cycles(1);
      if (++cycles > 50000) $fatal(1, "%0d records never sequenced", records_waiting);
    end
  endtask

  task automatic run_traffic(int unsigned cycles);
    repeat (cycles) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (pending[port].size() < PENDING_BURSTS * BEATS_PER_RECORD) send_record(port);
      end
      wait_cycles(1);
    end
  endtask

  task automatic reset_and_sweep();
    rst_n = 1'b0;
    wait_cycles(3);
    @(posedge clk);
    #1 rst_n = 1'b1;
    #1;
    // Every port has a record waiting when the sweep ends
    for (int unsigned port = 0; port < PORTS; port++) send_record(port);
    wait_cycles(INIT_SWEEP_CYCLES + 2);
    sweeps++;
  endtask

  initial begin
    // The reference CRC must give the published check value
    if (crc32c(128'h39_3837_3635_3433_3231, 9) != 32'hE306_9283) begin
      $fatal(1, "reference CRC-32C fails its check value");
    end

    idle_percent = 0;
    malformed_percent = 0;
    internal_percent = 0;
    commit_percent = 0;
    credit_delay_max = 8;
    exact_latency = 1'b0;

    wait_cycles(2);
    reset_and_sweep();
    wait_idle();

    // One record at a time meets no other: exactly two cycles to stage 0
    exact_latency = 1'b1;
    malformed_percent = 30;
    commit_percent = 50;
    for (int unsigned index = 0; index < 400; index++) begin
      send_record($urandom_range(PORTS - 1));
      wait_idle();
      wait_cycles($urandom_range(3));
    end
    wait_cycles(4);
    exact_latency = 1'b0;

    // Every port busy with random gaps, internal requests and commits
    idle_percent = 20;
    internal_percent = 30;
    commit_percent = 30;
    run_traffic(8000);
    wait_idle();

    // Slow audit credits
    credit_delay_max = 300;
    run_traffic(3000);
    wait_idle();
    credit_delay_max = 8;

    // Reset in the middle of traffic
    fork
      run_traffic(3000);
      begin
        wait_cycles(1500);
        reset_and_sweep();
      end
    join
    wait_idle();
    run_traffic(3000);
    wait_idle();

    if (first_cycle_accepts != sweeps) $fatal(1, "first cycle after a sweep not checked");
    if (exact_latency_checks < 400) $fatal(1, "only %0d latency checks", exact_latency_checks);
    $display("transactions %0d, exact latency checks %0d", transactions, exact_latency_checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
