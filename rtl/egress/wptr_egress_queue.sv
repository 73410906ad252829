// Record queues of several output ports in one shared store, read in turn.
module wptr_egress_queue
  import wptr_pkg::*;
#(
    parameter  int unsigned PORTS     = 8,
    parameter  int unsigned DEPTH     = 8,
    parameter  int unsigned ENTRY_W   = 64,
    localparam int unsigned PORT_W    = $clog2(PORTS),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned POINTER_W = $clog2(DEPTH)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            push_valid,
    input  logic [ PORT_W-1:0]              push_port,
    input  logic [ENTRY_W-1:0]              push_entry,
    output logic [  PORTS-1:0]              push_ready,
    input  logic [  PORTS-1:0]              pop,
    output logic [  PORTS-1:0]              head_valid,
    output logic [  PORTS-1:0][ENTRY_W-1:0] head_entry,
    output logic [  PORTS-1:0][COUNT_W-1:0] count
);

  localparam int unsigned STORE_DEPTH = PORTS * DEPTH;
  localparam int unsigned STORE_ADDRESS_W = PORT_W + POINTER_W;

  // ELABORATION CHECKS
  if (PORTS < 2 || (PORTS & (PORTS - 1)) != 0) begin : g_bad_ports
    $error("wptr_egress_queue: PORTS must be a power of two and at least 2");
  end
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("wptr_egress_queue: DEPTH must be a power of two and at least 2");
  end
  if (PORTS > BEATS_PER_RECORD) begin : g_bad_slots
    $error("wptr_egress_queue: a port must get a read slot at least once per record");
  end

  // Every entry is written to the store, and the head and tail registers of
  // a port hold copies of its two oldest. A port pops at most once per
  // record, so one read slot every PORTS cycles refills the tail in time.
  // The read ignores the port's room to keep TREADY away from the macro
  // pins, and a fetch that finds no room is dropped and read again in the
  // port's next slot.

  logic [PORT_W-1:0] read_slot_q;
  logic store_read;
  logic [STORE_ADDRESS_W-1:0] store_read_address;
  logic store_write;
  logic [STORE_ADDRESS_W-1:0] store_write_address;
  logic store_read_valid_s1;
  logic [PORT_W-1:0] store_read_port_s1;
  logic [ENTRY_W-1:0] store_read_data_s1;

  logic [PORTS-1:0] push;
  logic [PORTS-1:0] push_direct;
  logic [PORTS-1:0] fetch_taken;
  logic [PORTS-1:0] head_valid_q;
  logic [PORTS-1:0] tail_valid_q;
  logic [PORTS-1:0][ENTRY_W-1:0] head_entry_q;
  logic [PORTS-1:0][ENTRY_W-1:0] tail_entry_q;
  logic [PORTS-1:0][COUNT_W-1:0] count_q;
  logic [PORTS-1:0] full_q;
  logic [PORTS-1:0][POINTER_W-1:0] write_pointer_q;
  logic [PORTS-1:0][POINTER_W-1:0] fetch_pointer_q;
  logic [PORTS-1:0][COUNT_W-1:0] waiting_q;  // in the store, not fetched

  // STORE
  // No delayed write is needed. A read meets a write of the same word only
  // when all DEPTH entries of a port wait in the store, and the head always
  // holds one of them.
  assign store_read = waiting_q[read_slot_q] != '0;
  assign store_read_address = {read_slot_q, fetch_pointer_q[read_slot_q]};
  assign store_write = push_valid && push_ready[push_port];
  assign store_write_address = {push_port, write_pointer_q[push_port]};

  wptr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(ENTRY_W),
      .READ_LATENCY(1),
      .DELAYED_WRITE(1'b0)
  ) u_store (
      .clk(clk),
      .read_enable(store_read),
      .read_address(store_read_address),
      .read_data(store_read_data_s1),
      .write_enable(store_write),
      .write_address(store_write_address),
      .write_data(push_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= '0;
      store_read_valid_s1 <= 1'b0;
    end else begin
      read_slot_q <= read_slot_q + 1'b1;
      store_read_valid_s1 <= store_read;
    end
  end

  always_ff @(posedge clk) begin
    if (store_read) begin
      store_read_port_s1 <= read_slot_q;
    end
  end

  // PORTS
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic arrival;
    logic [1:0] room_used;
    logic push_store;
    logic head_kept;
    logic tail_kept;
    logic head_load_tail;
    logic head_load_store;
    logic head_load_input;
    logic tail_load_store;
    logic tail_load_input;

    assign push[port] = store_write && push_port == PORT_W'(port);
    assign push_ready[port] = !full_q[port];

    // Routing
    assign arrival = store_read_valid_s1 && store_read_port_s1 == PORT_W'(port);
    assign room_used = {1'b0, head_valid_q[port]} + {1'b0, tail_valid_q[port]} - {1'b0, pop[port]};
    assign fetch_taken[port] = arrival && room_used < 2'd2;
    assign push_direct[port] = push[port] && waiting_q[port] == '0 && room_used < 2'd2;
    assign push_store = push[port] && !push_direct[port];

    // Pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q[port] <= '0;
        fetch_pointer_q[port] <= '0;
        waiting_q[port] <= '0;
      end else begin
        if (push[port]) begin
          write_pointer_q[port] <= write_pointer_q[port] + 1'b1;
        end
        if (push_direct[port] || fetch_taken[port]) begin
          fetch_pointer_q[port] <= fetch_pointer_q[port] + 1'b1;
        end
        if (push_store != fetch_taken[port]) begin
          waiting_q[port] <= push_store ? waiting_q[port] + 1'b1 : waiting_q[port] - 1'b1;
        end
      end
    end

    // Output registers
    // A fetch and a direct push never meet, because a direct push needs an
    // empty store.
    assign head_kept = head_valid_q[port] && !pop[port];
    assign tail_kept = tail_valid_q[port] && !pop[port];
    assign head_load_tail = pop[port] && tail_valid_q[port];
    assign head_load_store = !head_kept && !head_load_tail && fetch_taken[port];
    assign head_load_input = !head_kept && !head_load_tail && push_direct[port];
    assign tail_load_store = (head_kept || head_load_tail) && fetch_taken[port];
    assign tail_load_input = (head_kept || head_load_tail) && push_direct[port];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[port] <= 1'b0;
        tail_valid_q[port] <= 1'b0;
      end else begin
        head_valid_q[port] <= head_kept || head_load_tail || head_load_store || head_load_input;
        tail_valid_q[port] <= tail_kept || tail_load_store || tail_load_input;
      end
    end

    always_ff @(posedge clk) begin
      if (head_load_tail) begin
        head_entry_q[port] <= tail_entry_q[port];
      end else if (head_load_store) begin
        head_entry_q[port] <= store_read_data_s1;
      end else if (head_load_input) begin
        head_entry_q[port] <= push_entry;
      end
      if (tail_load_store) begin
        tail_entry_q[port] <= store_read_data_s1;
      end else if (tail_load_input) begin
        tail_entry_q[port] <= push_entry;
      end
    end

    // Count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[port] <= '0;
        full_q[port]  <= 1'b0;
      end else if (push[port] != pop[port]) begin
        count_q[port] <= push[port] ? count_q[port] + 1'b1 : count_q[port] - 1'b1;
        full_q[port]  <= push[port] && count_q[port] == COUNT_W'(DEPTH - 1);
      end
    end
  end

  assign head_valid = head_valid_q;
  assign head_entry = head_entry_q;
  assign count = count_q;

endmodule
