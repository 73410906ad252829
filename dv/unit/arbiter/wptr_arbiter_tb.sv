// Round-robin arbiter at several requester counts and the transaction arbiter.
module wptr_arbiter_tb;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned HARNESSES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [HARNESSES-1:0] done;

  always #5 clk = !clk;

  wptr_arbiter_harness #(
      .N(2)
  ) u_arbiter_2 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  wptr_arbiter_harness #(
      .N(5)
  ) u_arbiter_5 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  wptr_arbiter_harness #(
      .N(8)
  ) u_arbiter_8 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  wptr_arbiter_harness #(
      .N(13)
  ) u_arbiter_13 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  wptr_arbiter_class_harness u_arbiter_class (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  initial begin
    int unsigned cycle;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    if (u_arbiter_8.u_arbiter.u_wptr_rr_arbiter_checker.N != 8) $fatal(1, "checker not bound");
    if ($bits(u_arbiter_class.u_arbiter.u_wptr_arbiter_checker.step_streak_q) != 9) begin
      $fatal(1, "arbiter checker not bound");
    end

    cycle = 0;
    while (!(&done) && cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    if (!(&done)) $fatal(1, "watchdog: harnesses done %b", done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
