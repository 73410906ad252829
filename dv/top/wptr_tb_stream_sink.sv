// Output port monitor with random TREADY backpressure.
module wptr_tb_stream_sink #(
    parameter bit IS_RESPONSE = 1'b0,
    parameter int unsigned INDEX = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle_now,
    input  logic [63:0] tdata,
    input  logic        tvalid,
    output logic        tready,
    input  logic        tlast
);

  import wptr_model_types_pkg::*;
  import wptr_tb_pkg::*;

  int unsigned stall_percent = 0;
  record_t records[$];  // every record that left, for the venue engine
  longint first_cycles[$];
  longint last_start = -1;  // first-beat cycle of the latest record
  int unsigned records_seen;

  record_t assembled;
  int unsigned assembled_count;
  longint first_cycle;
  bit waiting;
  logic [63:0] held_data;
  logic held_last;

  initial tready = 1'b0;

  always @(posedge clk) begin
    tready <= rst_n && !(stall_percent != 0 && ($urandom % 100) < stall_percent);
  end

  // Data stays put while TREADY is low
  always @(posedge clk) begin
    if (!rst_n) waiting = 1'b0;
    if (waiting && tvalid && (tdata !== held_data || tlast !== held_last)) begin
      $error("%s %0d: TDATA or TLAST changed while TREADY was low",
             IS_RESPONSE ? "response" : "venue", INDEX);
      scoreboard.failures++;
    end
    if (waiting && !tvalid) begin
      $error("%s %0d: TVALID dropped before its handshake", IS_RESPONSE ? "response" : "venue",
             INDEX);
      scoreboard.failures++;
    end
    waiting   <= rst_n && tvalid && !tready;
    held_data <= tdata;
    held_last <= tlast;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembled <= '0;
      assembled_count <= 0;
      first_cycle <= -1;
    end else begin
      if (tvalid && assembled_count == 0 && first_cycle < 0) first_cycle <= longint'(cycle_now);
      if (tvalid && tready) begin
        automatic record_t beats = assembled;
        beats[assembled_count] = tdata;
        if (tlast != (assembled_count == 7)) begin
          $error("%s %0d: TLAST on beat %0d", IS_RESPONSE ? "response" : "venue", INDEX,
                 assembled_count);
          scoreboard.failures++;
        end
        if (assembled_count == 7) begin
          automatic longint start = (first_cycle < 0) ? longint'(cycle_now) : first_cycle;
          records.push_back(beats);
          first_cycles.push_back(start);
          last_start   <= start;
          records_seen <= records_seen + 1;
          if (IS_RESPONSE) scoreboard.response_departed(INDEX, beats, start, longint'(cycle_now));
          else scoreboard.venue_departed(INDEX, beats, start, longint'(cycle_now));
          assembled <= '0;
          assembled_count <= 0;
          first_cycle <= -1;
        end else begin
          assembled <= beats;
          assembled_count <= assembled_count + 1;
        end
      end
    end
  end

endmodule
