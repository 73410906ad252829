// Record sender and ingress monitor for one strategy or report port.
module wptr_tb_stream_source #(
    parameter bit IS_REPORT = 1'b0,
    parameter int unsigned INDEX = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle_now,
    output logic [63:0] tdata,
    output logic        tvalid,
    input  logic        tready,
    output logic        tlast
);

  import wptr_model_types_pkg::*;
  import wptr_tb_pkg::*;

  int unsigned gap_percent = 0;  // chance of an idle cycle before each beat
  logic [63:0] last_beat_cycle;  // cycle of the last accepted TLAST beat
  int unsigned beats_taken = 0;
  bit presented = 1'b0;  // a beat is up and not yet taken
  int unsigned records_assembled;  // since the last reset
  bit unchecked = 1'b0;  // records no longer compared with those sent

  initial begin
    tdata  = '0;
    tvalid = 1'b0;
    tlast  = 1'b0;
  end

  // SEND SERVER
  wptr_tb_send_request requests[$];
  event request_posted;
  int unsigned requests_posted;
  int unsigned requests_done;
  bit abandon;  // set by idle(), drops the record in progress and those queued
  bit sending;

  task automatic post(input wptr_tb_send_request request);
    /*verilator no_inline_task*/
    int unsigned ticket = requests_posted++;
    requests.push_back(request);
    ->request_posted;
    wait (requests_done > ticket);
  endtask

  initial begin
    abandon = 1'b0;
    sending = 1'b0;
    forever begin
      wptr_tb_send_request request;
      if (requests.size() == 0) @(request_posted);
      request = requests.pop_front();
      sending = 1'b1;
      if (!abandon) run_send(request.beats, request.count, request.marked, request.trailing);
      if (abandon && requests.size() == 0) abandon = 1'b0;
      sending = 1'b0;
      requests_done++;
    end
  end

  // SENDER
  // Beats 0 to count-1 of the record, TLAST on the last of them when
  // marked, then trailing beats with TLAST on the final one.
  task automatic send(input record_t beats, input int unsigned count, input bit marked,
                      input int unsigned trailing);
    /*verilator no_inline_task*/
    wptr_tb_send_request request = new();
    request.beats = beats;
    request.count = count;
    request.marked = marked;
    request.trailing = trailing;
    post(request);
  endtask

  // Beats change on the falling edge. TVALID drops on a falling edge only
  // when no record follows, so records go back to back.
  task automatic run_send(input record_t beats, input int unsigned count, input bit marked,
                          input int unsigned trailing);
    /*verilator no_inline_task*/
    int unsigned total = count + trailing;
    expect_record(beats, count);
    for (int unsigned beat = 0; beat < total && !abandon; beat++) begin
      int unsigned taken_before;
      @(negedge clk);
      while (gap_percent != 0 && ($urandom % 100) < gap_percent) begin
        tvalid = 1'b0;
        @(negedge clk);
      end
      tdata = (beat < count) ? beats[beat] : 64'hDEAD_0000_0000_0000 | 64'(beat);
      tlast = (beat == count - 1 && marked) || (trailing != 0 && beat == total - 1);
      tvalid = 1'b1;
      presented = 1'b1;
      taken_before = beats_taken;
      wait (beats_taken != taken_before || abandon);
    end
    if (abandon) presented = 1'b0;
  endtask

  // HANDSHAKE
  // A process resumed by the clock edge can see TREADY after the edge, so
  // the sender waits for beats_taken, which samples TREADY with the monitor.
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beats_taken++;
      presented = 1'b0;
    end
  end

  // A beat taken and not followed by the next one is withdrawn. This does
  // not look at the send server, because a call made at a falling edge can
  // mark the next record as sending before this block runs, which would
  // leave the last beat up to be taken twice.
  always @(negedge clk) begin
    if (!presented) begin
      tvalid = 1'b0;
      tlast  = 1'b0;
    end
  end

  task automatic idle();
    /*verilator no_inline_task*/
    if (requests.size() != 0 || requests_done != requests_posted) begin
      abandon   = 1'b1;
      unchecked = 1'b1;
    end
  endtask

  task automatic send_record(input record_t beats);
    /*verilator no_inline_task*/
    send(beats, 8, 1'b1, 0);
  endtask

  // SENT RECORDS
  // Every send makes exactly one record at the port, its first count beats
  // (at most eight). An abandoned record leaves the framing unknown, so
  // records are no longer compared until the next reset.
  typedef struct {
    record_t beats;
    int unsigned count;
  } expected_record_t;

  expected_record_t expected[$];

  function automatic void expect_record(input record_t beats, input int unsigned count);
    expected_record_t item;
    item.beats = '0;
    item.count = (count > 8) ? 8 : count;
    for (int beat = 0; beat < 8; beat++) if (beat < item.count) item.beats[beat] = beats[beat];
    expected.push_back(item);
  endfunction

  function automatic void compare_record(input record_t beats, input int unsigned count);
    expected_record_t want;
    if (unchecked) return;
    if (expected.size() == 0) begin
      $error("%s %0d: record assembled that was never sent", IS_REPORT ? "report" : "strategy",
             INDEX);
      scoreboard.failures++;
      return;
    end
    want = expected.pop_front();
    if (count != want.count || beats !== want.beats) begin
      $error("%s %0d: record broken at the port\n  sent %0d beats %s\n  took %0d beats %s",
             IS_REPORT ? "report" : "strategy", INDEX, want.count, record_string(want.beats),
             count, record_string(beats));
      scoreboard.failures++;
    end
  endfunction

  // A record cut by the reset is finished after it as a broken one
  always @(negedge rst_n) begin
    expected.delete();
    unchecked = sending;
    records_assembled = 0;
  end

  // MONITOR
  // A record ends at TLAST or at its eighth beat. After eight beats without
  // TLAST the beats up to and including the next TLAST are discarded.
  record_t assembled;
  int unsigned assembled_count;
  bit discarding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembled <= '0;
      assembled_count <= 0;
      discarding <= 1'b0;
    end else if (tvalid && tready) begin
      if (discarding) begin
        if (tlast) discarding <= 1'b0;
      end else begin
        automatic record_t beats = assembled;
        beats[assembled_count] = tdata;
        if (tlast || assembled_count == 7) begin
          ingress_record_t record;
          record.beats = beats;
          record.count = assembled_count + 1;
          record.tlast_on_last = tlast;
          last_beat_cycle <= cycle_now;
          records_assembled++;
          compare_record(beats, assembled_count + 1);
          if (IS_REPORT) scoreboard.report_accepted(INDEX, record, longint'(cycle_now));
          else scoreboard.strategy_accepted(INDEX, record, longint'(cycle_now));
          discarding <= !tlast;
          assembled <= '0;
          assembled_count <= 0;
        end else begin
          assembled <= beats;
          assembled_count <= assembled_count + 1;
        end
      end
    end
  end

endmodule
