// Round-robin arbiter test for several requester counts.
module wptr_arbiter_tb;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned HARNESSES = 4;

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

  initial begin
    int unsigned cycle;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    if (u_arbiter_8.u_arbiter.u_wptr_rr_arbiter_checker.N != 8) $fatal(1, "checker not bound");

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
