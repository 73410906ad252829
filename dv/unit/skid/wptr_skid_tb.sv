// Skid buffer test: sustained rate, random backpressure, ordering.
module wptr_skid_tb;

  localparam int unsigned WIDTH = 40;
  localparam int unsigned STREAM_CYCLES = 500;
  localparam int unsigned RANDOM_CYCLES = 50000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  always #5 clk = !clk;

  wptr_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog");
  end

  // MODEL
  // Data is a running sequence number, so loss or duplication shows as a gap.
  logic [WIDTH-1:0] next_sent;
  logic [WIDTH-1:0] next_expected;
  int unsigned sent;
  int unsigned received;
  bit stalled_valid;
  logic [WIDTH-1:0] stalled_data;

  task automatic step(input bit want_push, input bit want_pop);
    @(posedge clk);
    #1;

    if (stalled_valid && (!out_valid || out_data !== stalled_data)) begin
      $fatal(1, "out_data changed while stalled: %h, held %h", out_data, stalled_data);
    end

    in_valid  = want_push;
    in_data   = next_sent;
    out_ready = want_pop;
    if (in_valid && in_ready) begin
      next_sent++;
      sent++;
    end
    if (out_valid && out_ready) begin
      if (out_data !== next_expected) begin
        $fatal(1, "out_data %h, expected %h", out_data, next_expected);
      end
      next_expected++;
      received++;
    end
    stalled_valid = out_valid && !out_ready;
    stalled_data  = out_data;
  endtask

  initial begin
    int unsigned received_before;
    int unsigned push_percent;
    int unsigned pop_percent;

    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    next_sent = WIDTH'($urandom);
    next_expected = next_sent;
    sent = 0;
    received = 0;
    stalled_valid = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    if (u_skid.u_wptr_skid_checker.expected_queue.size() != 0) $fatal(1, "checker not reset");

    // SUSTAINED RATE
    for (int cycle = 0; cycle < 4; cycle++) step(1'b1, 1'b1);
    received_before = received;
    for (int cycle = 0; cycle < STREAM_CYCLES; cycle++) begin
      step(1'b1, 1'b1);
      if (!in_ready || !out_valid) $fatal(1, "bubble in stream at cycle %0d", cycle);
    end
    if (received - received_before != STREAM_CYCLES) begin
      $fatal(1, "%0d beats in %0d cycles", received - received_before, STREAM_CYCLES);
    end

    // FILL AND RESTART
    for (int cycle = 0; cycle < 4; cycle++) step(1'b1, 1'b0);
    if (in_ready || !out_valid) $fatal(1, "not full after a stall");
    received_before = received;
    for (int cycle = 0; cycle < 20; cycle++) step(1'b1, 1'b1);
    if (received - received_before != 20) $fatal(1, "slow restart after a stall");

    // RANDOM BACKPRESSURE
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if (cycle % 64 == 0) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 10);
      end
      step($urandom_range(99, 0) < push_percent, $urandom_range(99, 0) < pop_percent);
    end

    // DRAIN
    for (int cycle = 0; cycle < 4; cycle++) step(1'b0, 1'b1);
    if (out_valid || received != sent || received < RANDOM_CYCLES / 4) begin
      $fatal(1, "%0d sent, %0d received", sent, received);
    end

    $display("skid: %0d beats checked", received);
    $display("TEST PASSED");
    $finish;
  end

endmodule
