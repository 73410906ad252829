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
    logic [39:0] total;
    logic [39:0] filled;
  } book_entry_t;

  typedef struct {
    longint  due;
    record_t beats;
  } scheduled_t;

  // BEHAVIOUR KNOBS
  bit answering = 1'b0;
  int unsigned delay_max = 40;
  int unsigned reject_percent = 5;
  int unsigned fill_percent = 50;
  int unsigned second_fill_percent = 30;
  int unsigned venue_cancel_percent = 5;
  int unsigned cancel_reject_percent = 10;
  int unsigned replace_reject_percent = 20;
  int unsigned overfill_percent = 0;
  int unsigned bad_report_percent = 0;

  book_entry_t book[logic [16:0]];
  scheduled_t schedule[$];
  int unsigned records_taken;
  int unsigned reports_planned;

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

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Reports leave in due order, a later one never overtakes
  function automatic void plan(input logic [7:0] kind, input book_entry_t entry,
                               input logic [39:0] quantity);
    scheduled_t item;
    ingress_record_t record;
    longint after = (schedule.size() > 0) ? schedule[$].due : longint'(cycle_now);
    int unsigned delay = $urandom % (delay_max + 1);
    record = report_record(
        kind,
        entry.instrument,
        entry.account,
        entry.handle,
        64'd0,
        quantity,
        {
          32'(VENUE), 32'(reports_planned)
        }
    );
    reports_planned++;
    item.due   = after + 1 + longint'(delay);
    item.beats = record.beats;
    schedule.push_back(item);
  endfunction

  // A report the gate discards: a wrong echo, a set reserved bit or a stale generation
  function automatic void plan_bad(input book_entry_t entry);
    scheduled_t item;
    ingress_record_t record;
    handle_t handle = entry.handle;
    longint after = (schedule.size() > 0) ? schedule[$].due : longint'(cycle_now);
    record = report_record(
        TYPE_ACK,
        entry.instrument,
        entry.account,
        entry.handle,
        64'd0,
        40'd0,
        {
          32'(VENUE), 32'(reports_planned)
        }
    );
    reports_planned++;
    case ($urandom % 4)
      0: record.beats[0][59:48] = record.beats[0][59:48] ^ 12'h800;
      1: record.beats[0][8] = 1'b1;
      2: begin
        handle.generation = handle.generation + 16'd1;
        record.beats[1]   = handle;
      end
      default: record.beats[1][20] = 1'b1;
    endcase
    item.due   = after + 1;
    item.beats = record.beats;
    schedule.push_back(item);
  endfunction

  function automatic logic [39:0] random_part(input logic [39:0] remaining);
    int unsigned pick = 1 + $urandom % int'(remaining);
    return 40'(pick);
  endfunction

  // Fills and an unsolicited cancel of a working order
  function automatic void plan_activity(input logic [16:0] slot);
    book_entry_t entry = book[slot];
    logic [39:0] remaining = entry.total - entry.filled;
    if (chance(fill_percent)) begin
      logic [39:0] fill = random_part(remaining);
      if (chance(overfill_percent)) fill = remaining + 40'd1;
      plan(TYPE_FILL, entry, fill);
      if (fill >= remaining) begin
        book.delete(slot);
        return;
      end
      book[slot].filled = entry.filled + fill;
      entry = book[slot];
      remaining = entry.total - entry.filled;
      if (chance(second_fill_percent)) begin
        fill = random_part(remaining);
        plan(TYPE_FILL, entry, fill);
        if (fill >= remaining) begin
          book.delete(slot);
          return;
        end
        book[slot].filled = entry.filled + fill;
      end
    end
    if (chance(venue_cancel_percent)) begin
      plan(TYPE_CANCELED, book[slot], '0);
      book.delete(slot);
    end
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
        automatic book_entry_t entry;
        void'(u_sink.first_cycles.pop_front());
        records_taken++;
        if (!answering) continue;
        case (header.kind)
          TYPE_VENUE_NEW: begin
            entry.handle = beats[1];
            entry.account = header.account;
            entry.instrument = header.instrument;
            entry.total = beats[3][39:0];
            entry.filled = '0;
            if (chance(bad_report_percent)) plan_bad(entry);
            if (chance(reject_percent)) begin
              plan(TYPE_REJECTED, entry, '0);
            end else begin
              book[handle.slot] = entry;
              plan(TYPE_ACK, entry, '0);
              plan_activity(handle.slot);
            end
          end
          TYPE_VENUE_CANCEL: begin
            if (book.exists(handle.slot)) begin
              entry = book[handle.slot];
              if (chance(cancel_reject_percent)) begin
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
              if (chance(replace_reject_percent)) begin
                plan(TYPE_REPLACE_REJECT, entry, '0);
              end else begin
                plan(TYPE_REPLACE_ACK, entry, '0);
                if (beats[3][39:0] <= entry.filled) begin
                  book.delete(handle.slot);
                end else begin
                  book[handle.slot].total = beats[3][39:0];
                  plan_activity(handle.slot);
                end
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
