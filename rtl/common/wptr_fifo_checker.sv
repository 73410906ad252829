// Assertions and an ordering scoreboard for wptr_fifo.
module wptr_fifo_checker #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned COUNT_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] free
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !in_ready)
  else $error("push accepted while full");

  assert property (@(posedge clk) disable iff (!rst_n) count < COUNT_W'(DEPTH) |-> in_ready)
  else $error("in_ready low while not full");

  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("out_valid while empty");

  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid)
  else $error("out_valid low while holding data");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("out_data changed while stalled");

  // COUNT
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("count %0d above depth", count);

  assert property (@(posedge clk) disable iff (!rst_n) count + free == COUNT_W'(DEPTH))
  else $error("count %0d and free %0d disagree", count, free);

  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> count == $past(
      count
  ) + 1'b1)
  else $error("count missed a push");

  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |=> count == $past(
      count
  ) - 1'b1)
  else $error("count missed a pop");

  assert property (@(posedge clk) disable iff (!rst_n) push == pop |=> $stable(count))
  else $error("count moved without a transfer");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> count != COUNT_W'(DEPTH))
  else $error("push accepted at count %0d", count);

  // TRACKED WORD
  // A push while no word is tracked starts the next one, which must leave
  // after exactly the words that were ahead of it and with its own data.
  logic               tracked_start;
  logic               tracked_held_q;
  logic [  WIDTH-1:0] tracked_data_q;
  logic [COUNT_W-1:0] tracked_ahead_q;

  assign tracked_start = push && !tracked_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_held_q  <= 1'b0;
      tracked_ahead_q <= '0;
    end else if (tracked_start) begin
      tracked_held_q  <= 1'b1;
      tracked_ahead_q <= count - COUNT_W'(pop);
    end else if (tracked_held_q && pop) begin
      if (tracked_ahead_q == '0) begin
        tracked_held_q <= 1'b0;
      end else begin
        tracked_ahead_q <= tracked_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_start) begin
      tracked_data_q <= in_data;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_held_q && pop && tracked_ahead_q == '0 |-> out_data == tracked_data_q)
  else $error("tracked word %h left as %h", tracked_data_q, out_data);

  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_held_q |-> tracked_ahead_q < count && out_valid)
  else $error("tracked word lost with %0d ahead and count %0d", tracked_ahead_q, count);

  // SCOREBOARD
  logic [WIDTH-1:0] expected_queue[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_queue.delete();
    end else begin
      if (pop) begin
        assert (expected_queue.size() != 0 && out_data == expected_queue[0])
        else $error("pop of %h out of order", out_data);
        if (expected_queue.size() != 0) begin
          void'(expected_queue.pop_front());
        end
      end
      if (push) begin
        expected_queue.push_back(in_data);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (expected_queue.size() == int'(count))
      else $error("count %0d but %0d entries held", count, expected_queue.size());
    end
  end

endmodule

bind wptr_fifo wptr_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_wptr_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count),
    .free(free)
);
