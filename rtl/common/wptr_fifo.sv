// First-word fall-through FIFO with a registered output and full throughput.
module wptr_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count,
    output logic [COUNT_W-1:0] free
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned STORE_COUNT_W = $clog2(DEPTH + 1);

  // ELABORATION CHECKS
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("wptr_fifo: DEPTH must be a power of two and at least 2");
  end

  // Entries live in the store, in flight from the store, or in the two output
  // registers. A push bypasses the store while the store is empty and the
  // output registers have room, so the store only fills behind two full
  // output registers and out_valid never drops while entries are held.
  // in_ready comes only from the count, so a push is refused when the FIFO
  // is full even if a pop happens in that cycle.

  logic push;
  logic pop;
  logic head_valid_q;
  logic tail_valid_q;
  logic [WIDTH-1:0] head_data_q;
  logic [WIDTH-1:0] tail_data_q;
  logic store_read_valid_s1;
  logic [STORE_COUNT_W-1:0] store_count_q;
  logic [POINTER_W-1:0] store_write_pointer_q;
  logic [POINTER_W-1:0] store_read_pointer_q;
  logic [WIDTH-1:0] store_read_data_s1;
  logic full_q;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign in_ready = !full_q;
  assign out_valid = head_valid_q;
  assign out_data = head_data_q;

  // ROUTING
  logic [1:0] output_room_used;
  logic push_direct;
  logic push_store;
  logic store_read;

  assign output_room_used = {1'b0, head_valid_q} + {1'b0, tail_valid_q} +
      {1'b0, store_read_valid_s1} - {1'b0, pop};
  assign push_direct = push && store_count_q == '0 && output_room_used < 2'd2;
  assign push_store = push && !push_direct;
  assign store_read = store_count_q != '0 && output_room_used < 2'd2;

  // STORE
  wptr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_LATENCY(1)
  ) u_store (
      .clk(clk),
      .read_enable(store_read),
      .read_address(store_read_pointer_q),
      .read_data(store_read_data_s1),
      .write_enable(push_store),
      .write_address(store_write_pointer_q),
      .write_data(in_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_count_q <= '0;
      store_write_pointer_q <= '0;
      store_read_pointer_q <= '0;
      store_read_valid_s1 <= 1'b0;
    end else begin
      store_read_valid_s1 <= store_read;
      if (push_store != store_read) begin
        store_count_q <= push_store ? store_count_q + 1'b1 : store_count_q - 1'b1;
      end
      if (push_store) begin
        store_write_pointer_q <= store_write_pointer_q + 1'b1;
      end
      if (store_read) begin
        store_read_pointer_q <= store_read_pointer_q + 1'b1;
      end
    end
  end

  // OUTPUT REGISTERS
  // Arrivals from the store are older than a direct push and fill first.
  logic head_kept;
  logic head_load_tail;
  logic head_load_store;
  logic head_load_input;
  logic tail_load_store;
  logic tail_load_input;

  assign head_kept = head_valid_q && !pop;
  assign head_load_tail = pop && tail_valid_q;
  assign head_load_store = !head_kept && !head_load_tail && store_read_valid_s1;
  assign head_load_input = !head_kept && !head_load_tail && !store_read_valid_s1 && push_direct;
  assign tail_load_store = (head_kept || head_load_tail) && store_read_valid_s1;
  assign tail_load_input = push_direct && !head_load_input;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_kept || head_load_tail || head_load_store || head_load_input;
      tail_valid_q <= (tail_valid_q && !pop) || tail_load_store || tail_load_input;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load_tail) begin
      head_data_q <= tail_data_q;
    end else if (head_load_store) begin
      head_data_q <= store_read_data_s1;
    end else if (head_load_input) begin
      head_data_q <= in_data;
    end
    if (tail_load_store) begin
      tail_data_q <= store_read_data_s1;
    end else if (tail_load_input) begin
      tail_data_q <= in_data;
    end
  end

  // COUNT AND FREE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count  <= '0;
      free   <= COUNT_W'(DEPTH);
      full_q <= 1'b0;
    end else if (push != pop) begin
      count  <= push ? count + 1'b1 : count - 1'b1;
      free   <= push ? free - 1'b1 : free + 1'b1;
      full_q <= push && count == COUNT_W'(DEPTH - 1);
    end
  end

endmodule
