// Formal harness for wptr_order_free with one tracked slot.
module wptr_order_free_formal
  import wptr_pkg::*;
#(
    parameter  int unsigned SLOTS      = 12,
    localparam int unsigned SLOT_BITS  = $clog2(SLOTS),
    localparam int unsigned COUNT_BITS = SLOT_BITS + 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pop_s22,
    input logic                        push_s22,
    input logic        [SLOT_BITS-1:0] push_slot_s22,
    input generation_t                 push_generation_s22,
    input logic        [SLOT_BITS-1:0] tag
);

  localparam int unsigned REFILL_WAIT = 3;
  localparam int unsigned PREFETCH = 8;
  localparam int unsigned ENTRY_W = SLOT_BITS + GENERATION_W;

  logic                         head_valid;
  logic        [ SLOT_BITS-1:0] head_slot;
  generation_t                  head_generation;
  logic        [COUNT_BITS-1:0] untouched;

  wptr_order_free #(
      .SLOTS(SLOTS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .pop_s22(pop_s22),
      .push_s22(push_s22),
      .push_slot_s22(push_slot_s22),
      .push_generation_s22(push_generation_s22),
      .head_valid(head_valid),
      .head_slot(head_slot),
      .head_generation(head_generation),
      .untouched(untouched)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // OWNER MODEL
  // The user pops only a valid head and frees only slots it holds. The count
  // of held slots is at least one whenever the map holds a slot, so assuming
  // it as well removes no trace from reset.
  logic [SLOTS-1:0] allocated_q;
  logic [COUNT_BITS-1:0] allocated_count_q;

  always_comb begin
    if (rst_n) begin
      assume (!pop_s22 || head_valid);
      assume (!push_s22 || (COUNT_BITS'(push_slot_s22) < COUNT_BITS'(SLOTS) &&
                            allocated_q[push_slot_s22] && allocated_count_q != '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      allocated_count_q <= '0;
    end else begin
      if (pop_s22) begin
        allocated_q[head_slot] <= 1'b1;
      end
      if (push_s22) begin
        allocated_q[push_slot_s22] <= 1'b0;
      end
      if (pop_s22 != push_s22) begin
        allocated_count_q <= pop_s22 ? allocated_count_q + 1'b1 : allocated_count_q - 1'b1;
      end
    end
  end

  // TRACKED SLOT
  // The tag is a free input held for the whole run, so the solver picks the
  // slot.
  logic [SLOT_BITS-1:0] tag_q;
  logic tag_allocated_q;
  logic tag_used_q;
  logic tag_pop;

  always_ff @(posedge clk) begin
    tag_q <= tag;
  end

  always_comb begin
    assume (COUNT_BITS'(tag) < COUNT_BITS'(SLOTS));
    if (started_q) begin
      assume (tag == tag_q);
    end
  end

  assign tag_pop = pop_s22 && head_slot == tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_allocated_q <= 1'b0;
      tag_used_q <= 1'b0;
    end else begin
      if (tag_pop) begin
        tag_allocated_q <= 1'b1;
        tag_used_q <= 1'b1;
      end else if (push_s22 && push_slot_s22 == tag) begin
        tag_allocated_q <= 1'b0;
      end
    end
  end

  // OWNERSHIP
  assert property (@(posedge clk) !rst_n || !(tag_pop && tag_allocated_q));

  assert property (@(posedge clk) !rst_n || !(tag_pop && COUNT_BITS'(tag) >= untouched &&
                   tag_used_q));

  // POOL
  // The pool is read inside the unit. The tracked slot is either allocated or
  // held exactly once, as never used, queued, on the stack or in flight from
  // it, and the pool holds every slot that is not allocated. These also let
  // k-induction start only from reachable states.
  logic [COUNT_BITS:0] tag_copies;
  logic tag_returned;  // held by the pool after a free
  logic [COUNT_BITS-1:0] fresh_held;
  logic fresh_in_order;
  logic [COUNT_BITS:0] pool_size;
  logic [ENTRY_W-1:0] stack_entry;

  always_comb begin
    tag_copies = (COUNT_BITS + 1)'(COUNT_BITS'(tag) >= u_free.fresh_next_q);
    tag_returned = 1'b0;
    fresh_held = '0;
    fresh_in_order = 1'b1;

    for (int index = 0; index < PREFETCH; index++) begin
      if (index < int'(u_free.prefetch_count_q)) begin
        if (u_free.prefetch_q[index].fresh) begin
          fresh_in_order = fresh_in_order &&
              COUNT_BITS'(u_free.prefetch_q[index].entry.slot) == untouched + fresh_held;
          fresh_held = fresh_held + 1'b1;
        end
        if (u_free.prefetch_q[index].entry.slot == tag) begin
          tag_copies   = tag_copies + 1'b1;
          tag_returned = tag_returned || !u_free.prefetch_q[index].fresh;
        end
      end
    end

    // A push waits a cycle in the RAM input register before it is in the
    // array, and a stack read waits there a cycle before it is read out.
    for (int index = 0; index < SLOTS; index++) begin
      stack_entry = u_free.u_stack_ram.g_flops.memory_q[index];
      if (u_free.u_stack_ram.g_flops.array_write.valid &&
          u_free.u_stack_ram.g_flops.array_write.address == SLOT_BITS'(index)) begin
        stack_entry = u_free.u_stack_ram.g_flops.array_write.data;
      end
      if (index < int'(u_free.stack_count_q) && stack_entry[ENTRY_W-1-:SLOT_BITS] == tag) begin
        tag_copies   = tag_copies + 1'b1;
        tag_returned = 1'b1;
      end
    end

    if (u_free.read_valid_q[0] && u_free.u_stack_ram.g_flops.memory_q[
        u_free.u_stack_ram.g_flops.array_read.address][ENTRY_W-1-:SLOT_BITS] == tag) begin
      tag_copies   = tag_copies + 1'b1;
      tag_returned = 1'b1;
    end
    if (u_free.read_valid_q[1] && u_free.u_stack_ram.read_data_s1[ENTRY_W-1-:SLOT_BITS] == tag)
    begin
      tag_copies   = tag_copies + 1'b1;
      tag_returned = 1'b1;
    end
  end

  assign pool_size = (COUNT_BITS + 1)'(SLOTS) - (COUNT_BITS + 1)'(u_free.fresh_next_q) +
      (COUNT_BITS + 1)'(u_free.prefetch_count_q) + (COUNT_BITS + 1)'(u_free.inflight_q) +
      (COUNT_BITS + 1)'(u_free.stack_count_q);

  assert property (@(posedge clk) !rst_n || tag_copies == (COUNT_BITS + 1)'(!tag_allocated_q));

  assert property (@(posedge clk) !rst_n || allocated_q[tag] == tag_allocated_q);

  assert property (@(posedge clk) !rst_n || !(tag_allocated_q || tag_returned) || tag_used_q);

  assert property (@(posedge clk) !rst_n || !tag_used_q || COUNT_BITS'(tag) < untouched);

  assert property (@(posedge clk) !rst_n || (fresh_in_order &&
                   untouched + fresh_held == u_free.fresh_next_q));

  assert property (@(posedge clk) !rst_n ||
                   pool_size + (COUNT_BITS + 1)'(allocated_count_q) == (COUNT_BITS + 1)'(SLOTS));

  assert property (@(posedge clk) !rst_n || (5'(u_free.prefetch_count_q) + 5'(u_free.inflight_q) <=
                   5'(PREFETCH) &&
                   u_free.fresh_next_q <= COUNT_BITS'(SLOTS) &&
                   u_free.stack_count_q <= COUNT_BITS'(SLOTS) &&
                   allocated_count_q <= COUNT_BITS'(SLOTS) &&
                   u_free.inflight_q == 2'(u_free.read_valid_q[0]) + 2'(u_free.read_valid_q[1])));

  // The input register of the stack RAM holds the last cycle's access. A
  // read there has already taken its entry off the stack. A write there is
  // the top entry, except that a pop in the reset cycle can make a free write
  // look like a push to the stack, which then lands on the empty stack.
  assert property (@(posedge clk) !rst_n ||
                   u_free.u_stack_ram.array_read_enable == u_free.read_valid_q[0]);

  assert property (@(posedge clk) !rst_n || !u_free.read_valid_q[0] ||
                   COUNT_BITS'(u_free.u_stack_ram.g_flops.array_read.address) ==
                   u_free.stack_count_q);

  assert property (@(posedge clk) !rst_n || !u_free.u_stack_ram.g_flops.array_write.valid ||
                   (!u_free.read_valid_q[0] && (u_free.stack_count_q == '0 ||
                    COUNT_BITS'(u_free.u_stack_ram.g_flops.array_write.address) ==
                    u_free.stack_count_q - 1'b1)));

  // Stack reads start only once the never-used slots are spent
  assert property (@(posedge clk) !rst_n || u_free.inflight_q == '0 ||
                   u_free.fresh_next_q == COUNT_BITS'(SLOTS));

  // HEAD PROGRESS
  // The head is refilled from the stack with a read latency of two, so it is
  // empty for at most three cycles in a row while a slot is free.
  logic [2:0] empty_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_wait_q <= '0;
    end else if (!head_valid && allocated_count_q != COUNT_BITS'(SLOTS)) begin
      empty_wait_q <= empty_wait_q + 1'b1;
    end else begin
      empty_wait_q <= '0;
    end
  end

  assert property (@(posedge clk) !rst_n || 32'(empty_wait_q) <= REFILL_WAIT);

  // After one empty cycle a stack read is in flight, after two it arrives,
  // and after three the head is valid
  assert property (@(posedge clk) !rst_n || head_valid || empty_wait_q == '0 ||
                   u_free.inflight_q != '0);

  assert property (@(posedge clk) !rst_n || head_valid || empty_wait_q < 3'd2 ||
                   u_free.read_valid_q[1]);

  assert property (@(posedge clk) !rst_n || head_valid || empty_wait_q < 3'd3);

  // REACHABILITY
  cover property (@(posedge clk) rst_n && tag_pop && tag_used_q);

  cover property (@(posedge clk) rst_n && u_free.push_to_stack);

  cover property (@(posedge clk) rst_n && tag_pop && u_free.untouched == COUNT_BITS'(SLOTS));

  cover property (@(posedge clk) rst_n && allocated_count_q == COUNT_BITS'(SLOTS));

endmodule
