// Beat counter that sends the head record of one output port a beat at a time.
module wptr_egress_stream
  import wptr_pkg::*;
#(
    localparam int unsigned BEAT_INDEX_W = $clog2(BEATS_PER_RECORD)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    hold,
    input  logic                    head_valid,
    output logic [BEAT_INDEX_W-1:0] head_beat,
    output logic                    tvalid,
    input  logic                    tready,
    output logic                    tlast,
    output logic                    record_done
);

  logic beat_accepted;
  logic [BEAT_INDEX_W-1:0] beat_q;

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

endmodule
