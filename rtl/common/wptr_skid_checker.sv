// Assertions and an ordering scoreboard for wptr_skid.
module wptr_skid_checker #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic push;
  logic pop;
  logic [WIDTH-1:0] expected_queue[$];

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("out_data changed while stalled");

  // OCCUPANCY AND SCOREBOARD
  // The occupancy checks read the queue in the block that updates it, so
  // they always see the entries held before this edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_queue.delete();
    end else begin
      assert (expected_queue.size() <= 2)
      else $error("%0d entries held", expected_queue.size());
      assert (in_ready == (expected_queue.size() < 2))
      else $error("in_ready %b with %0d entries", in_ready, expected_queue.size());
      assert (out_valid == (expected_queue.size() != 0))
      else $error("out_valid %b with %0d entries", out_valid, expected_queue.size());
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

endmodule

bind wptr_skid wptr_skid_checker #(
    .WIDTH(WIDTH)
) u_wptr_skid_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
