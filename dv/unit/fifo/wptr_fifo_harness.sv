// Directed and random traffic for one wptr_fifo against a queue model.
module wptr_fifo_harness #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned STREAM_CYCLES = 200;

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] free;

  wptr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  // MODEL
  logic [WIDTH-1:0] model[$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned both;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // One cycle: check the outputs after the edge, then drive the next inputs.
  // in_ready and out_valid are registered, so the transfer is known here.
  task automatic step(input bit want_push, input bit want_pop);
    bit push;
    bit pop;
    @(posedge clk);
    #1;

    if (count !== COUNT_W'(model.size()) || free !== COUNT_W'(DEPTH - model.size())) begin
      $fatal(1, "fifo %0dx%0d: count %0d free %0d, model holds %0d", DEPTH, WIDTH, count, free,
             model.size());
    end
    if (in_ready !== (model.size() < DEPTH)) begin
      $fatal(1, "fifo %0dx%0d: in_ready %b with %0d held", DEPTH, WIDTH, in_ready, model.size());
    end
    if (out_valid !== (model.size() != 0)) begin
      $fatal(1, "fifo %0dx%0d: out_valid %b with %0d held", DEPTH, WIDTH, out_valid, model.size());
    end
    if (out_valid && out_data !== model[0]) begin
      $fatal(1, "fifo %0dx%0d: out_data %h, expected %h", DEPTH, WIDTH, out_data, model[0]);
    end
    if (u_fifo.u_wptr_fifo_checker.expected_queue.size() != model.size()) begin
      $fatal(1, "fifo %0dx%0d: checker scoreboard out of step", DEPTH, WIDTH);
    end

    in_valid = want_push;
    in_data = random_word();
    out_ready = want_pop;
    push = want_push && in_ready;
    pop = want_pop && out_valid;
    if (pop) begin
      void'(model.pop_front());
      pops++;
    end
    if (push) begin
      model.push_back(in_data);
      pushes++;
    end
    if (push && pop) both++;
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;

    done = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    pushes = 0;
    pops = 0;
    both = 0;
    wait (rst_n);

    // FILL
    for (int cycle = 0; cycle < DEPTH + 3; cycle++) step(1'b1, 1'b0);
    step(1'b1, 1'b0);
    if (count != COUNT_W'(DEPTH) || free != '0 || in_ready) begin
      $fatal(1, "fifo %0dx%0d: not full after fill", DEPTH, WIDTH);
    end

    // POP WHILE FULL
    // A push offered in the same cycle as a pop from full is refused.
    step(1'b1, 1'b1);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    if (count != COUNT_W'(DEPTH)) $fatal(1, "fifo %0dx%0d: not refilled", DEPTH, WIDTH);

    // DRAIN
    for (int cycle = 0; cycle < DEPTH + 3; cycle++) step(1'b0, 1'b1);
    step(1'b0, 1'b0);
    if (count != '0 || free != COUNT_W'(DEPTH) || out_valid) begin
      $fatal(1, "fifo %0dx%0d: not empty after drain", DEPTH, WIDTH);
    end

    // STREAM
    both = 0;
    for (int cycle = 0; cycle < STREAM_CYCLES; cycle++) step(1'b1, 1'b1);
    if (both < STREAM_CYCLES - 2) begin
      $fatal(1, "fifo %0dx%0d: %0d of %0d cycles moved a beat each way", DEPTH, WIDTH, both,
             STREAM_CYCLES);
    end
    for (int cycle = 0; cycle < DEPTH + 3; cycle++) step(1'b0, 1'b1);

    // STREAM THROUGH A HALF-FULL FIFO
    for (int cycle = 0; cycle < DEPTH / 2; cycle++) step(1'b1, 1'b0);
    both = 0;
    for (int cycle = 0; cycle < STREAM_CYCLES; cycle++) step(1'b1, 1'b1);
    if (both != STREAM_CYCLES) begin
      $fatal(1, "fifo %0dx%0d: half full, %0d of %0d cycles moved a beat each way", DEPTH, WIDTH,
             both, STREAM_CYCLES);
    end

    // RANDOM TRAFFIC
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 100 == 0) begin
        push_percent = ($urandom_range(3, 0) == 0) ? 100 : $urandom_range(100, 5);
        pop_percent  = ($urandom_range(3, 0) == 0) ? 100 : $urandom_range(100, 5);
      end
      step($urandom_range(99, 0) < push_percent, $urandom_range(99, 0) < pop_percent);
    end

    for (int cycle = 0; cycle < DEPTH + 3; cycle++) step(1'b0, 1'b1);
    step(1'b0, 1'b0);
    if (model.size() != 0 || pops != pushes || pops < CYCLES / 4) begin
      $fatal(1, "fifo %0dx%0d: %0d pushes, %0d pops, %0d left", DEPTH, WIDTH, pushes, pops,
             model.size());
    end
    $display("fifo %0dx%0d: %0d beats checked", DEPTH, WIDTH, pops);
    done = 1'b1;
  end

endmodule
