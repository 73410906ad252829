// FIFO test over flop and macro storage.
module wptr_fifo_tb;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned HARNESSES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [HARNESSES-1:0] done;

  always #5 clk = !clk;

  wptr_fifo_harness #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_fifo_2x8 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  wptr_fifo_harness #(
      .WIDTH(24),
      .DEPTH(16)
  ) u_fifo_16x24 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  wptr_fifo_harness #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_fifo_128x64 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  wptr_fifo_harness #(
      .WIDTH(100),
      .DEPTH(64)
  ) u_fifo_64x100 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  initial begin
    int unsigned cycle;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    if (u_fifo_128x64.u_fifo.u_store.MAP == 0 || u_fifo_16x24.u_fifo.u_store.MAP != 0) begin
      $fatal(1, "fifo storage not mapped as intended");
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
