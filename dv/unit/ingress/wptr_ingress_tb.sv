// Ingress port and init sweep test against the record rules.
module wptr_ingress_tb;
  import wptr_pkg::*;
  import wptr_ingress_model_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned STRATEGY_PORT = 0;
  localparam int unsigned REPORT_PORT = 1;
  localparam int unsigned QUEUE_RECORDS = 2;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned PENDING_BURSTS = 4;
  localparam longint unsigned SWEEP_CYCLES = longint'(INIT_SWEEP_CYCLES);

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
  logic slot_return;
  logic [PORTS-1:0] request;
  logic [PORTS-1:0][RECORD_W-1:0] record;
  logic [PORTS-1:0] malformed;
  logic [PORTS-1:0] grant;
  logic [PORTS-1:0] grant_willing;

  wptr_init u_init (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_address(init_address),
      .init_done(init_done)
  );

  wptr_ingress_port #(
      .REPORT(1'b0)
  ) u_strategy_port (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .s_tdata(tdata[STRATEGY_PORT]),
      .s_tvalid(tvalid[STRATEGY_PORT]),
      .s_tready(tready[STRATEGY_PORT]),
      .s_tlast(tlast[STRATEGY_PORT]),
      .egress_ingress_slot_return(slot_return),
      .ingress_arbiter_request(request[STRATEGY_PORT]),
      .ingress_arbiter_record(record[STRATEGY_PORT]),
      .ingress_arbiter_malformed(malformed[STRATEGY_PORT]),
      .arbiter_ingress_grant(grant[STRATEGY_PORT])
  );

  wptr_ingress_port #(
      .REPORT(1'b1)
  ) u_report_port (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .s_tdata(tdata[REPORT_PORT]),
      .s_tvalid(tvalid[REPORT_PORT]),
      .s_tready(tready[REPORT_PORT]),
      .s_tlast(tlast[REPORT_PORT]),
      .egress_ingress_slot_return(1'b0),
      .ingress_arbiter_request(request[REPORT_PORT]),
      .ingress_arbiter_record(record[REPORT_PORT]),
      .ingress_arbiter_malformed(malformed[REPORT_PORT]),
      .arbiter_ingress_grant(grant[REPORT_PORT])
  );

  assign grant = request & grant_willing;

  // STIMULUS STATE
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic last;
    logic first;    // first beat of a record
    logic ends;     // beat that completes a record
    logic discard;  // beat after a missing TLAST
  } beat_entry_t;

  beat_entry_t pending[PORTS][$];
  expected_t expected[PORTS][$];
  int unsigned outstanding[PORTS];  // records ended and not yet granted
  int unsigned generated[PORTS];
  int unsigned idle_percent[PORTS];
  int unsigned grant_percent;
  int unsigned return_delay_min;
  int unsigned return_delay_max;
  longint unsigned return_due[$];
  int unsigned slots_free;
  longint unsigned cycle;
  bit traffic_reset;

  // COVERAGE
  int unsigned kind_seen[PORTS][int'(KINDS)];
  int unsigned slot_blocked_cycles;
  int unsigned queue_blocked_cycles;
  int unsigned discard_beats;
  int unsigned first_cycle_accepts;
  int unsigned mid_record_resets;
  int unsigned records_checked;

  function automatic kind_e pick_kind(int unsigned port, int unsigned malformed_percent);
    if ($urandom_range(99) >= malformed_percent) return KIND_GOOD;
    if (port == STRATEGY_PORT) begin
      case ($urandom_range(
          8
      ))
        0: return KIND_BAD_TYPE;
        1: return KIND_HEADER_RESERVED;
        2: return KIND_HEADER_SESSION;
        3: return KIND_ZERO_BEAT;
        4: return KIND_ZERO_QUANTITY;
        5: return KIND_QUANTITY_RESERVED;
        6: return KIND_CANCEL_NONZERO;
        7: return KIND_EARLY_LAST;
        default: return KIND_MISSING_LAST;
      endcase
    end
    case ($urandom_range(
        10
    ))
      0: return KIND_BAD_TYPE;
      1: return KIND_HEADER_RESERVED;
      2: return KIND_HEADER_SESSION;
      3: return KIND_HEADER_SIDE;
      4: return KIND_HEADER_VENUE;
      5: return KIND_HANDLE_RESERVED;
      6: return KIND_ZERO_BEAT;
      7: return KIND_QUANTITY_RESERVED;
      8: return KIND_REPORT_QUANTITY;
      9: return KIND_EARLY_LAST;
      default: return KIND_MISSING_LAST;
    endcase
  endfunction

  // Queues one burst and its expected record. Runs between clock edges.
  task automatic send_record(int unsigned port, kind_e kind);
    burst_t burst;
    expected_t expected_record;
    beat_entry_t entry;
    bit report;
    report = port == REPORT_PORT;
    burst = make_burst(report, kind);
    expected_record = expect_record(report, burst);
    if (expected_record.malformed != (kind != KIND_GOOD)) begin
      $fatal(1, "generator: port %0d kind %s gives malformed %0b", port, kind.name(),
             expected_record.malformed);
    end
    for (int unsigned beat = 0; beat < int'(burst.beats); beat++) begin
      entry.data = burst.data[beat];
      entry.last = burst.last[beat];
      entry.first = beat == 0;
      entry.ends = beat == int'(burst.record_beats) - 1;
      entry.discard = beat >= int'(burst.record_beats);
      pending[port].push_back(entry);
    end
    expected[port].push_back(expected_record);
    generated[port]++;
  endtask

  // CYCLE MODEL, CHECKS AND DRIVE
  // Everything sampled here is the value before the edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        pending[port].delete();
        expected[port].delete();
        outstanding[port] = 0;
      end
      return_due.delete();
      slots_free = RESPONSE_RECORDS;
      cycle <= 0;
      tvalid <= '0;
      tdata <= '0;
      tlast <= '0;
      slot_return <= 1'b0;
      grant_willing <= '0;
    end else begin
      // INIT SWEEP
      if (cycle < SWEEP_CYCLES) begin
        if (!init_active || init_done || init_address != 12'(cycle)) begin
          $fatal(1, "cycle %0d: init_active %0b init_done %0b address %0d", cycle, init_active,
                 init_done, init_address);
        end
      end else if (init_active || !init_done) begin
        $fatal(1, "cycle %0d: init still active", cycle);
      end

      for (int unsigned port = 0; port < PORTS; port++) begin
        bit expect_ready;
        beat_entry_t head;

        // REQUEST
        if (request[port] != (outstanding[port] != 0)) begin
          $fatal(1, "cycle %0d port %0d: request %0b with %0d records waiting", cycle, port,
                 request[port], outstanding[port]);
        end

        // TREADY
        if (tvalid[port]) begin
          head = pending[port][0];
          expect_ready = cycle >= SWEEP_CYCLES && (head.discard ||
              (outstanding[port] < QUEUE_RECORDS &&
              (!head.first || port == REPORT_PORT || slots_free != 0)));
          if (tready[port] != expect_ready) begin
            $fatal(1, "cycle %0d port %0d: TREADY %0b, expected %0b (%0d waiting, %0d slots)",
                   cycle, port, tready[port], expect_ready, outstanding[port], slots_free);
          end
          if (cycle == SWEEP_CYCLES && tready[port]) first_cycle_accepts++;
          if (!tready[port] && cycle >= SWEEP_CYCLES) begin
            if (outstanding[port] >= QUEUE_RECORDS) queue_blocked_cycles++;
            else slot_blocked_cycles++;
          end
        end else if (cycle < SWEEP_CYCLES && tready[port]) begin
          $fatal(1, "cycle %0d port %0d: TREADY during the init sweep", cycle, port);
        end

        // GRANT
        if (grant[port]) begin
          expected_t want;
          if (expected[port].size() == 0) begin
            $fatal(1, "cycle %0d port %0d: record granted with none expected", cycle, port);
          end
          want = expected[port].pop_front();
          if (record[port] !== want.record || malformed[port] !== want.malformed) begin
            $fatal(1, "cycle %0d port %0d kind %s: record %h malformed %0b, expected %h %0b",
                   cycle, port, want.kind.name(), record[port], malformed[port], want.record,
                   want.malformed);
          end
          kind_seen[port][int'(want.kind)]++;
          records_checked++;
          outstanding[port]--;
          if (port == STRATEGY_PORT) begin
            return_due.push_back(cycle + longint'($urandom_range(return_delay_max, return_delay_min
                                 )));
          end
        end

        // BEAT TAKEN
        if (tvalid[port] && tready[port]) begin
          head = pending[port].pop_front();
          if (head.data !== tdata[port] || head.last !== tlast[port]) begin
            $fatal(1, "testbench: port %0d beat out of step", port);
          end
          if (head.first && port == STRATEGY_PORT) slots_free--;
          if (head.ends) outstanding[port]++;
          if (head.discard) discard_beats++;
        end
      end

      // SLOT RETURNS
      if (slot_return) slots_free++;
      if (slots_free > RESPONSE_RECORDS) begin
        $fatal(1, "testbench: %0d slots returned", slots_free);
      end
      begin
        bit fire;
        fire = 1'b0;
        for (int index = 0; index < return_due.size(); index++) begin
          if (!fire && return_due[index] <= cycle) begin
            return_due.delete(index);
            fire = 1'b1;
          end
        end
        slot_return <= fire;
      end

      // NEXT BEATS
      // A beat stays on the bus until it is taken.
      for (int unsigned port = 0; port < PORTS; port++) begin
        bit hold;
        hold = tvalid[port] && !tready[port];
        if (!hold) begin
          if (pending[port].size() != 0 && $urandom_range(99) >= idle_percent[port]) begin
            tvalid[port] <= 1'b1;
            tdata[port]  <= pending[port][0].data;
            tlast[port]  <= pending[port][0].last;
          end else begin
            tvalid[port] <= 1'b0;
            tdata[port]  <= random64();
            tlast[port]  <= 1'($urandom);
          end
        end
        grant_willing[port] <= $urandom_range(99) < grant_percent;
      end

      cycle <= cycle + 1;
    end
  end

  // PHASES
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  // Keeps a few bursts queued on each port until the count is sent, then
  // waits until every record has been granted.
  task automatic run_traffic(int unsigned records, int unsigned malformed_percent);
    int unsigned sent[PORTS];
    bit busy;
    for (int unsigned port = 0; port < PORTS; port++) sent[port] = 0;
    do begin
      busy = 1'b0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        while (sent[port] < records && pending[port].size() < PENDING_BURSTS * BEATS_PER_RECORD) begin
          send_record(port, pick_kind(port, malformed_percent));
          sent[port]++;
        end
        if (sent[port] < records || expected[port].size() != 0) busy = 1'b1;
      end
      wait_cycles(1);
      if (traffic_reset) return;
    end while (busy);
  endtask

  task automatic start_reset();
    rst_n = 1'b0;
    wait_cycles(3);
    @(posedge clk);
    #1 rst_n = 1'b1;
    #1;
  endtask

  initial begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      idle_percent[port] = 0;
      generated[port] = 0;
    end
    grant_percent = 100;
    return_delay_min = 1;
    return_delay_max = 4;
    traffic_reset = 1'b0;

    wait_cycles(4);
    @(posedge clk);
    #1 rst_n = 1'b1;
    #1;

    // Records wait on the bus through the sweep and the first beat goes in
    // the first cycle after it.
    for (int unsigned port = 0; port < PORTS; port++) begin
      send_record(port, KIND_GOOD);
      send_record(port, KIND_GOOD);
    end
    run_traffic(0, 0);
    if (first_cycle_accepts != PORTS) begin
      $fatal(1, "first cycle after the sweep took %0d beats", first_cycle_accepts);
    end

    // Random gaps, mixed records
    for (int unsigned port = 0; port < PORTS; port++) idle_percent[port] = 30;
    grant_percent = 60;
    return_delay_max = 40;
    run_traffic(1500, 30);

    // Slow slot returns block the strategy port
    idle_percent[STRATEGY_PORT] = 0;
    return_delay_min = 100;
    return_delay_max = 400;
    run_traffic(200, 20);
    if (slot_blocked_cycles == 0) $fatal(1, "no cycle was blocked by response slots");

    // Malformed records with slow grants, queue back-pressure
    return_delay_min = 1;
    return_delay_max = 10;
    grant_percent = 8;
    for (int unsigned port = 0; port < PORTS; port++) idle_percent[port] = 5;
    run_traffic(800, 90);
    if (queue_blocked_cycles == 0) $fatal(1, "no cycle was blocked by a full record queue");

    // Reset in the middle of records
    grant_percent = 50;
    for (int unsigned port = 0; port < PORTS; port++) idle_percent[port] = 20;
    fork
      run_traffic(400, 40);
      begin
        wait_cycles($urandom_range(900, 300));
        for (int unsigned port = 0; port < PORTS; port++) begin
          if (pending[port].size() != 0 && !pending[port][0].first) mid_record_resets++;
        end
        traffic_reset = 1'b1;
        start_reset();
      end
    join
    traffic_reset = 1'b0;
    first_cycle_accepts = 0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      send_record(port, KIND_GOOD);
    end
    run_traffic(0, 0);
    if (first_cycle_accepts != PORTS) begin
      $fatal(1, "first cycle after the second sweep took %0d beats", first_cycle_accepts);
    end
    run_traffic(600, 40);

    // COVERAGE
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int kind = 0; kind < int'(KINDS); kind++) begin
        bit applies;
        applies = port == REPORT_PORT ? kind != int'(KIND_ZERO_QUANTITY) &&
            kind != int'(KIND_CANCEL_NONZERO) : kind != int'(KIND_HEADER_SIDE) &&
            kind != int'(KIND_HEADER_VENUE) && kind != int'(KIND_HANDLE_RESERVED) &&
            kind != int'(KIND_REPORT_QUANTITY);
        if (applies && kind_seen[port][kind] == 0) begin
          $fatal(1, "port %0d never saw record class %0d", port, kind);
        end
      end
    end
    if (discard_beats == 0) $fatal(1, "no beat was discarded");
    if (mid_record_resets == 0) $fatal(1, "reset did not land inside a record");
    $display("records %0d, discarded beats %0d, slot-blocked cycles %0d, queue-blocked %0d",
             records_checked, discard_beats, slot_blocked_cycles, queue_blocked_cycles);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
