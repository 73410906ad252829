// Venue engine: takes venue records and answers with execution reports.
module wptr_tb_venue #(
    parameter int unsigned VENUE = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle_now,
    input  logic [63:0] venue_tdata,
    input  logic        venue_tvalid,
    output logic        venue_tready,
    input  logic        venue_tlast,
    output logic [63:0] report_tdata,
    output logic        report_tvalid,
    input  logic        report_tready,
    output logic        report_tlast
);

  import wptr_model_types_pkg::*;
  import wptr_tb_pkg::*;

  typedef struct {
    logic [63:0] handle;
    logic [11:0] account;
    logic [15:0] instrument;
    logic [39:0] remaining;
  } book_entry_t;

  typedef struct {
    longint  due;
    record_t beats;
  } scheduled_t;

  // BEHAVIOUR KNOBS
  bit answering = 1'b0;
  int unsigned ack_delay_max = 40;
  int unsigned fill_percent = 50;
  int unsigned reject_percent = 5;
  int unsigned cancel_reject_percent = 10;
  int unsigned replace_reject_percent = 20;
  int unsigned overfill_percent = 0;

  book_entry_t book[logic [16:0]];
  scheduled_t schedule[$];
  int unsigned records_taken;

  wptr_tb_stream_sink #(
      .IS_RESPONSE(1'b0),
      .INDEX      (VENUE)
  ) u_sink (
      .clk      (clk),
      .rst_n    (rst_n),
      .cycle_now(cycle_now),
      .tdata    (venue_tdata),
      .tvalid   (venue_tvalid),
      .tready   (venue_tready),
      .tlast    (venue_tlast)
  );

  wptr_tb_stream_source #(
      .IS_REPORT(1'b1),
      .INDEX    (VENUE)
  ) u_source (
      .clk      (clk),
      .rst_n    (rst_n),
      .cycle_now(cycle_now),
      .tdata    (report_tdata),
      .tvalid   (report_tvalid),
      .tready   (report_tready),
      .tlast    (report_tlast)
  );

  function automatic record_t report_beats(input logic [7:0] kind, input book_entry_t entry,
                                           input logic [39:0] quantity);
    ingress_record_t record = report_record(
        kind, entry.instrument, entry.account, entry.handle, 64'd0, quantity, 64'(records_taken)
    );
    return record.beats;
  endfunction

  // Reports leave in due order, a later one never overtakes
  function automatic void plan(input logic [7:0] kind, input book_entry_t entry,
                               input logic [39:0] quantity);
    scheduled_t item;
    longint after = (schedule.size() > 0) ? schedule[$].due : longint'(cycle_now);
    item.due   = after + 1 + longint'($urandom % ack_delay_max);
    item.beats = report_beats(kind, entry, quantity);
    schedule.push_back(item);
  endfunction

  // VENUE RECORDS IN
  always @(posedge clk) begin
    if (!rst_n) begin
      book.delete();
      schedule.delete();
      u_sink.records.delete();
      u_sink.first_cycles.delete();
    end else begin
      while (u_sink.records.size() > 0) begin
        automatic record_t beats = u_sink.records.pop_front();
        automatic header_t header = beats[0];
        automatic handle_t handle = beats[1];
        book_entry_t entry;
        void'(u_sink.first_cycles.pop_front());
        records_taken++;
        if (!answering) continue;
        case (header.kind)
          TYPE_VENUE_NEW: begin
            entry.handle = beats[1];
            entry.account = header.account;
            entry.instrument = header.instrument;
            entry.remaining = beats[3][39:0];
            book[handle.slot] = entry;
            if (($urandom % 100) < reject_percent) begin
              plan(TYPE_REJECTED, entry, '0);
              book.delete(handle.slot);
            end else begin
              plan(TYPE_ACK, entry, '0);
              if (($urandom % 100) < fill_percent) begin
                automatic logic [39:0] fill = 40'(1 + $urandom % int'(entry.remaining));
                if (($urandom % 100) < overfill_percent) fill = entry.remaining + 40'd1;
                plan(TYPE_FILL, entry, fill);
                if (fill >= entry.remaining) book.delete(handle.slot);
                else book[handle.slot].remaining = entry.remaining - fill;
              end
            end
          end
          TYPE_VENUE_CANCEL: begin
            if (book.exists(handle.slot)) begin
              entry = book[handle.slot];
              if (($urandom % 100) < cancel_reject_percent) begin
                plan(TYPE_CANCEL_REJECT, entry, '0);
              end else begin
                plan(TYPE_CANCELED, entry, '0);
                book.delete(handle.slot);
              end
            end
          end
          TYPE_VENUE_REPLACE: begin
            if (book.exists(handle.slot)) begin
              entry = book[handle.slot];
              if (($urandom % 100) < replace_reject_percent) begin
                plan(TYPE_REPLACE_REJECT, entry, '0);
              end else begin
                plan(TYPE_REPLACE_ACK, entry, '0);
                book[handle.slot].remaining = beats[3][39:0];
              end
            end
          end
          default: begin
            $error("venue %0d: record type %02h", VENUE, header.kind);
            scoreboard.failures++;
          end
        endcase
      end
    end
  end

  // REPORTS OUT
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && schedule.size() > 0 && longint'(cycle_now) >= schedule[0].due) begin
        automatic scheduled_t item = schedule.pop_front();
        u_source.send_record(item.beats);
      end
    end
  end

endmodule
