// Records owed and sequence order on one output stream of the gate.
module wptr_top_port_checker
  import wptr_pkg::*;
#(
    parameter string       PORT_KIND     = "venue",
    parameter int unsigned PORT          = 0,
    parameter int unsigned SEQUENCE_BEAT = 5,
    parameter int unsigned OWED_W        = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              pushed,  // a record for this port decided at stage 22
    input logic [BEAT_W-1:0] tdata,
    input logic              tvalid,
    input logic              tready,
    input logic              tlast
);

  logic [OWED_W-1:0] owed_q;
  logic [2:0] beat_q;
  logic pushed_q;
  logic left;
  logic seen_q;
  sequence_t last_q;

  assign left = tvalid && tready && tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q   <= '0;
      pushed_q <= 1'b0;
      beat_q   <= '0;
      seen_q   <= 1'b0;
      last_q   <= '0;
    end else begin
      pushed_q <= pushed;
      owed_q   <= owed_q + OWED_W'(pushed_q) - OWED_W'(left);
      if (tvalid && tready) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == 3'(SEQUENCE_BEAT)) begin
          seen_q <= 1'b1;
          last_q <= tdata;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) left |-> owed_q != '0)
  else $error("%s port %0d: record left with none owed", PORT_KIND, PORT);

  assert property (@(posedge clk) disable iff (!rst_n) owed_q != '0 |-> tvalid)
  else $error("%s port %0d: %0d records owed and none presented", PORT_KIND, PORT, owed_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && beat_q == 3'(SEQUENCE_BEAT) && seen_q |-> tdata > last_q)
  else $error("%s port %0d: sequence %0d after %0d", PORT_KIND, PORT, tdata, last_q);

endmodule
