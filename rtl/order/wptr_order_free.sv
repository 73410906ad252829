// Free order slots: a stack RAM, a counter of never-used slots and a prefetch queue in flops.
module wptr_order_free
  import wptr_pkg::*;
  import wptr_order_pkg::*;
#(
    parameter  int unsigned SLOTS      = ORDER_SLOTS,
    localparam int unsigned SLOT_BITS  = $clog2(SLOTS),
    localparam int unsigned COUNT_BITS = SLOT_BITS + 1
) (
    input logic clk,
    input logic rst_n,
    input logic pop_s22,
    input logic push_s22,
    input logic [SLOT_BITS-1:0] push_slot_s22,
    input generation_t push_generation_s22,  // generation after the free
    output logic head_valid,
    output logic [SLOT_BITS-1:0] head_slot,
    output generation_t head_generation,
    output logic [COUNT_BITS-1:0] untouched  // slots at or above this were never written
);

  typedef logic [SLOT_BITS-1:0] pool_slot_t;
  typedef logic [COUNT_BITS-1:0] pool_count_t;

  localparam int unsigned PREFETCH = 8;
  localparam int unsigned REFILL_BELOW = PREFETCH - 2;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH + 1);
  localparam int unsigned STACK_READ_LATENCY = 2;

  typedef struct packed {
    pool_slot_t  slot;
    generation_t generation;
  } free_slot_t;

  typedef struct packed {
    logic       fresh;  // from the never-used counter
    free_slot_t entry;
  } prefetch_entry_t;

  prefetch_entry_t prefetch_q[PREFETCH];
  logic [PREFETCH_COUNT_W-1:0] prefetch_count_q;
  logic [1:0] inflight_q;
  logic [STACK_READ_LATENCY-1:0] read_valid_q;
  pool_count_t fresh_next_q;
  pool_count_t stack_count_q;
  pool_count_t untouched_q;

  // CHOICES
  logic [PREFETCH_COUNT_W:0] occupancy_after_pop;
  logic push_to_prefetch;
  logic push_to_stack;
  logic want_refill;
  logic refill_fresh;
  logic refill_stack;
  logic arrival;
  free_slot_t arrival_entry;

  assign occupancy_after_pop = (PREFETCH_COUNT_W + 1)'(prefetch_count_q) + (PREFETCH_COUNT_W + 1)'(
      inflight_q) - (PREFETCH_COUNT_W + 1)'(pop_s22);
  assign push_to_prefetch = push_s22 && occupancy_after_pop < (PREFETCH_COUNT_W + 1)'(PREFETCH);
  assign push_to_stack = push_s22 && !push_to_prefetch;
  assign want_refill = occupancy_after_pop + (PREFETCH_COUNT_W + 1)'(push_to_prefetch) <
      (PREFETCH_COUNT_W + 1)'(REFILL_BELOW);
  assign refill_fresh = want_refill && fresh_next_q < pool_count_t'(SLOTS);
  assign refill_stack = want_refill && !refill_fresh && stack_count_q != '0 && !push_to_stack;
  assign arrival = read_valid_q[STACK_READ_LATENCY-1];

  // STACK
  pool_slot_t stack_address;

  assign stack_address = refill_stack ? pool_slot_t'(stack_count_q - 1'b1) :
      pool_slot_t'(stack_count_q);

  // The input register takes one of the two read cycles, so the wrapper's
  // own latency is one.
  wptr_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(free_slot_t)),
      .READ_LATENCY(STACK_READ_LATENCY - 1),
      .INPUT_REGISTER(1'b1)
  ) u_stack_ram (
      .clk(clk),
      .read_enable(refill_stack),
      .read_address(stack_address),
      .read_data(arrival_entry),
      .write_enable(push_to_stack),
      .write_address(stack_address),
      .write_data({push_slot_s22, push_generation_s22})
  );

  // PREFETCH QUEUE
  localparam int unsigned PREFETCH_INDEX_W = $clog2(PREFETCH);

  prefetch_entry_t prefetch_next[PREFETCH];
  logic [PREFETCH_COUNT_W-1:0] prefetch_count_next;

  always_comb begin
    prefetch_next = prefetch_q;
    prefetch_count_next = prefetch_count_q;

    if (pop_s22) begin
      for (int index = 0; index < PREFETCH - 1; index++) begin
        prefetch_next[index] = prefetch_q[index+1];
      end
      prefetch_count_next = prefetch_count_next - 1'b1;
    end

    if (refill_fresh || arrival) begin
      prefetch_next[PREFETCH_INDEX_W'(prefetch_count_next)].fresh = refill_fresh;
      prefetch_next[PREFETCH_INDEX_W'(prefetch_count_next)].entry = refill_fresh ?
          {pool_slot_t'(fresh_next_q), generation_t'(0)} : arrival_entry;
      prefetch_count_next = prefetch_count_next + 1'b1;
    end

    if (push_to_prefetch) begin
      prefetch_next[PREFETCH_INDEX_W'(prefetch_count_next)].fresh = 1'b0;
      prefetch_next[PREFETCH_INDEX_W'(prefetch_count_next)].entry = {
        push_slot_s22, push_generation_s22
      };
      prefetch_count_next = prefetch_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    prefetch_q <= prefetch_next;
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count_q <= '0;
      inflight_q <= '0;
      read_valid_q <= '0;
      fresh_next_q <= '0;
      stack_count_q <= '0;
      untouched_q <= '0;
    end else begin
      prefetch_count_q <= prefetch_count_next;
      inflight_q <= inflight_q + {1'b0, refill_stack} - {1'b0, arrival};
      read_valid_q <= {read_valid_q[STACK_READ_LATENCY-2:0], refill_stack};
      if (refill_fresh) begin
        fresh_next_q <= fresh_next_q + 1'b1;
      end
      if (push_to_stack) begin
        stack_count_q <= stack_count_q + 1'b1;
      end else if (refill_stack) begin
        stack_count_q <= stack_count_q - 1'b1;
      end
      if (pop_s22 && prefetch_q[0].fresh) begin
        untouched_q <= untouched_q + 1'b1;
      end
    end
  end

  assign head_valid = prefetch_count_q != '0;
  assign head_slot = prefetch_q[0].entry.slot;
  assign head_generation = prefetch_q[0].entry.generation;
  assign untouched = untouched_q;

endmodule
