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
    wptr_tb_send_request request = new();
    request.beats = beats;
    request.count = count;
    request.marked = marked;
    request.trailing = trailing;
    post(request);
  endtask

  // Beats change on the falling edge and TREADY is sampled on the rising
  // edge. TVALID drops on a falling edge only when no record follows, so
  // records go back to back.
  task automatic run_send(input record_t beats, input int unsigned count, input bit marked,
                          input int unsigned trailing);
    int unsigned total = count + trailing;
    for (int unsigned beat = 0; beat < total && !abandon; beat++) begin
      @(negedge clk);
      while (gap_percent != 0 && ($urandom % 100) < gap_percent) begin
        tvalid = 1'b0;
        @(negedge clk);
      end
      tdata  = (beat < count) ? beats[beat] : 64'hDEAD_0000_0000_0000 | 64'(beat);
      tlast  = (beat == count - 1 && marked) || (trailing != 0 && beat == total - 1);
      tvalid = 1'b1;
      do @(posedge clk); while (!tready && !abandon);
    end
  endtask

  always @(negedge clk) begin
    if (!sending) begin
      tvalid = 1'b0;
      tlast  = 1'b0;
    end
  end

  task automatic idle();
    if (requests.size() != 0 || requests_done != requests_posted) abandon = 1'b1;
  endtask

  task automatic send_record(input record_t beats);
    send(beats, 8, 1'b1, 0);
  endtask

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
