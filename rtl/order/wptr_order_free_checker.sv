// Assertions and a slot-pool shadow for wptr_order_free.
module wptr_order_free_checker
  import wptr_pkg::*;
  import wptr_order_pkg::*;
#(
    parameter  int unsigned SLOTS      = ORDER_SLOTS,
    localparam int unsigned SLOT_BITS  = $clog2(SLOTS),
    localparam int unsigned COUNT_BITS = SLOT_BITS + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pop_s22,
    input logic                  push_s22,
    input logic [ SLOT_BITS-1:0] push_slot_s22,
    input logic                  head_valid,
    input logic [ SLOT_BITS-1:0] head_slot,
    input logic [COUNT_BITS-1:0] untouched,
    input logic [           3:0] prefetch_count_q,
    input logic [           1:0] inflight_q,
    input logic [COUNT_BITS-1:0] fresh_next_q,
    input logic [COUNT_BITS-1:0] stack_count_q,
    input logic                  refill_fresh,
    input logic                  refill_stack,
    input logic                  push_to_stack,
    input logic                  arrival
);

  // BOUNDS
  assert property (@(posedge clk) disable iff (!rst_n) pop_s22 |-> head_valid)
  else $error("pop from an empty prefetch queue");

  assert property (@(posedge clk) disable iff (!rst_n) prefetch_count_q <= 4'd8)
  else $error("prefetch count %0d", prefetch_count_q);

  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= 2'd2)
  else $error("more than two stack reads in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      fresh_next_q <= COUNT_BITS'(SLOTS) && stack_count_q <= COUNT_BITS'(SLOTS))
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
  logic in_pool[SLOTS];
  logic seen[SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        in_pool[slot] <= 1'b0;
        seen[slot] <= 1'b0;
      end
    end else begin
      if (refill_fresh) begin
        assert (!seen[fresh_next_q[SLOT_BITS-1:0]])
        else $error("fresh slot %0d counted out twice", fresh_next_q);
        seen[fresh_next_q[SLOT_BITS-1:0]] <= 1'b1;
        in_pool[fresh_next_q[SLOT_BITS-1:0]] <= 1'b1;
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

  // OWNERSHIP
  // Slots at or above the never-used count must not have been handed out.
  logic handed_out[SLOTS];
  logic [COUNT_BITS-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        handed_out[slot] <= 1'b0;
      end
      live_q <= '0;
    end else begin
      if (pop_s22) begin
        handed_out[head_slot] <= 1'b1;
      end
      if (pop_s22 != push_s22) begin
        live_q <= pop_s22 ? live_q + 1'b1 : live_q - 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) pop_s22 |-> in_pool[head_slot])
  else $error("slot %0d handed out while allocated", head_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      pop_s22 && COUNT_BITS'(head_slot) >= untouched |-> !handed_out[head_slot])
  else $error("slot %0d at or above the never-used count %0d was used", head_slot, untouched);

  assert property (@(posedge clk) disable iff (!rst_n)
      push_s22 |-> COUNT_BITS'(push_slot_s22) < untouched)
  else $error("slot %0d freed but at or above the never-used count %0d", push_slot_s22, untouched);

  // CONSERVATION
  // Every free slot is never used, queued, in flight from the stack or on it.
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(SLOTS) - 32'(fresh_next_q) + 32'(prefetch_count_q) + 32'(inflight_q) +
      32'(stack_count_q) + 32'(live_q) == 32'(SLOTS))
  else
    $error(
        "free pool of %0d slots with %0d live",
        32'(SLOTS) - 32'(fresh_next_q) +
              32'(prefetch_count_q) + 32'(inflight_q) + 32'(stack_count_q),
        live_q
    );

  // PROGRESS
  // The head refills from the stack with a read latency of two, so it is
  // empty for at most three cycles in a row while a slot is free.
  localparam int unsigned REFILL_WAIT = 3;

  logic [2:0] empty_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_wait_q <= '0;
    end else if (!head_valid && live_q != COUNT_BITS'(SLOTS)) begin
      empty_wait_q <= empty_wait_q + 1'b1;
    end else begin
      empty_wait_q <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(empty_wait_q) <= REFILL_WAIT)
  else $error("head empty for %0d cycles with free slots", empty_wait_q);

  // DRAIN
  // In a run of cycles that free nothing and take every valid head, the slot
  // freed last must come out within the free slots of the run plus the refill
  // wait.
  logic                  drain_cycle;
  logic                  last_free_valid_q;
  logic [ SLOT_BITS-1:0] last_free_slot_q;
  logic                  drain_tracked_q;
  logic [COUNT_BITS-1:0] drain_slot_bound_q;
  logic [COUNT_BITS+1:0] drain_wait_q;

  assign drain_cycle = !push_s22 && pop_s22 == head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_free_valid_q <= 1'b0;
      last_free_slot_q <= '0;
      drain_tracked_q <= 1'b0;
      drain_slot_bound_q <= '0;
      drain_wait_q <= '0;
    end else begin
      if (push_s22) begin
        last_free_valid_q <= 1'b1;
        last_free_slot_q  <= push_slot_s22;
      end
      if (!drain_cycle || (pop_s22 && head_slot == last_free_slot_q)) begin
        drain_tracked_q <= 1'b0;
        drain_wait_q <= '0;
      end else if (drain_tracked_q) begin
        drain_wait_q <= drain_wait_q + 1'b1;
      end else if (last_free_valid_q && in_pool[last_free_slot_q]) begin
        drain_tracked_q <= 1'b1;
        drain_slot_bound_q <= COUNT_BITS'(SLOTS) - live_q;
        drain_wait_q <= '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_tracked_q |-> drain_wait_q < (COUNT_BITS + 2)'(drain_slot_bound_q) +
      (COUNT_BITS + 2)'(REFILL_WAIT))
  else $error("slot %0d not handed out after %0d drain cycles", last_free_slot_q, drain_wait_q);

endmodule

bind wptr_order_free wptr_order_free_checker #(
    .SLOTS(SLOTS)
) u_wptr_order_free_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pop_s22(pop_s22),
    .push_s22(push_s22),
    .push_slot_s22(push_slot_s22),
    .head_valid(head_valid),
    .head_slot(head_slot),
    .untouched(untouched),
    .prefetch_count_q(prefetch_count_q),
    .inflight_q(inflight_q),
    .fresh_next_q(fresh_next_q),
    .stack_count_q(stack_count_q),
    .refill_fresh(refill_fresh),
    .refill_stack(refill_stack),
    .push_to_stack(push_to_stack),
    .arrival(arrival)
);
