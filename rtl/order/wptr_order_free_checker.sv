// Assertions and a slot-pool shadow for wptr_order_free.
module wptr_order_free_checker
  import wptr_pkg::*;
  import wptr_order_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              pop_s22,
    input logic              push_s22,
    input slot_t             push_slot_s22,
    input logic              head_valid,
    input slot_t             head_slot,
    input logic        [3:0] prefetch_count_q,
    input logic        [1:0] inflight_q,
    input live_count_t       fresh_next_q,
    input live_count_t       stack_count_q,
    input logic              refill_fresh,
    input logic              refill_stack,
    input logic              push_to_stack,
    input logic              arrival
);

  // BOUNDS
  assert property (@(posedge clk) disable iff (!rst_n) pop_s22 |-> head_valid)
  else $error("pop from an empty prefetch queue");

  assert property (@(posedge clk) disable iff (!rst_n) prefetch_count_q <= 4'd8)
  else $error("prefetch count %0d", prefetch_count_q);

  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 2'd2)
  else $error("more than two stack reads in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      fresh_next_q <= live_count_t'(ORDER_SLOTS) && stack_count_q <= live_count_t'(ORDER_SLOTS))
  else $error("free counters out of range");

  assert property (@(posedge clk) disable iff (!rst_n) !(refill_fresh && arrival))
  else $error("fresh refill and stack data in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(refill_stack && push_to_stack))
  else $error("stack read and write in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n) refill_stack |-> stack_count_q != '0)
  else $error("stack read while empty");

  // POOL SHADOW
  // A slot enters the pool when it is first counted out or when it is freed,
  // and leaves it when it is allocated.
  logic in_pool[ORDER_SLOTS];
  logic seen[ORDER_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ORDER_SLOTS; slot++) begin
        in_pool[slot] <= 1'b0;
        seen[slot] <= 1'b0;
      end
    end else begin
      if (refill_fresh) begin
        assert (!seen[fresh_next_q[SLOT_W-1:0]])
        else $error("fresh slot %0d counted out twice", fresh_next_q);
        seen[fresh_next_q[SLOT_W-1:0]] <= 1'b1;
        in_pool[fresh_next_q[SLOT_W-1:0]] <= 1'b1;
      end
      if (pop_s22) begin
        assert (in_pool[head_slot])
        else $error("slot %0d allocated while not free", head_slot);
        in_pool[head_slot] <= 1'b0;
      end
      if (push_s22) begin
        assert (!in_pool[push_slot_s22] && seen[push_slot_s22])
        else $error("slot %0d freed twice or never allocated", push_slot_s22);
        in_pool[push_slot_s22] <= 1'b1;
      end
    end
  end

endmodule

bind wptr_order_free wptr_order_free_checker u_wptr_order_free_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pop_s22(pop_s22),
    .push_s22(push_s22),
    .push_slot_s22(push_slot_s22),
    .head_valid(head_valid),
    .head_slot(head_slot),
    .prefetch_count_q(prefetch_count_q),
    .inflight_q(inflight_q),
    .fresh_next_q(fresh_next_q),
    .stack_count_q(stack_count_q),
    .refill_fresh(refill_fresh),
    .refill_stack(refill_stack),
    .push_to_stack(push_to_stack),
    .arrival(arrival)
);
