// Record FIFO that feeds one AXI4-Stream output a beat at a time.
module wptr_egress_stream
  import wptr_pkg::*;
#(
    parameter  int unsigned ENTRY_W      = 64,
    parameter  int unsigned DEPTH        = 8,
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned BEAT_INDEX_W = $clog2(BEATS_PER_RECORD)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    hold,
    input  logic                    push_valid,
    output logic                    push_ready,
    input  logic [     ENTRY_W-1:0] push_entry,
    output logic [     ENTRY_W-1:0] head_entry,
    output logic [BEAT_INDEX_W-1:0] head_beat,
    output logic [     COUNT_W-1:0] count,
    output logic                    tvalid,
    input  logic                    tready,
    output logic                    tlast,
    output logic                    record_done
);

  logic head_valid;
  logic beat_accepted;
  logic [BEAT_INDEX_W-1:0] beat_q;
  logic [COUNT_W-1:0] free;

  wptr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(push_ready),
      .in_data(push_entry),
      .out_valid(head_valid),
      .out_ready(record_done),
      .out_data(head_entry),
      .count(count),
      .free(free)
  );

  // BEATS
  assign tvalid = head_valid && !hold;
  assign tlast = beat_q == BEAT_INDEX_W'(BEATS_PER_RECORD - 1);
  assign beat_accepted = tvalid && tready;
  assign record_done = beat_accepted && tlast;
  assign head_beat = beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_accepted) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  logic unused_free;
  assign unused_free = ^free;

endmodule
