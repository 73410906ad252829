// RAM wrapper test over flop-mapped and macro-tiled sizes.
module wptr_ram_tb;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // 1R1W maps: 0 flops, 1 fakeregfile_128x64, 2 fakeregfile_64x64, 3 fakeregfile_32x46
  // 1RW maps: 0 flops, 1 fakeram7_2048x39, 2 fakeram7_256x256, 3 fakeram7_128x64
  localparam int unsigned HARNESSES = 11;

  logic clk = 1'b0;
  logic [HARNESSES-1:0] done;

  always #5 clk = !clk;

  // 1R1W
  wptr_ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(16),
      .READ_LATENCY(1),
      .EXPECTED_MAP(0)
  ) u_1r1w_flops_latency_1 (
      .clk (clk),
      .done(done[0])
  );

  wptr_ram_1r1w_harness #(
      .DEPTH(48),
      .WIDTH(20),
      .READ_LATENCY(2),
      .EXPECTED_MAP(0)
  ) u_1r1w_flops_latency_2 (
      .clk (clk),
      .done(done[1])
  );

  wptr_ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .READ_LATENCY(1),
      .EXPECTED_MAP(1)
  ) u_1r1w_rf_128x64_latency_1 (
      .clk (clk),
      .done(done[2])
  );

  wptr_ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .READ_LATENCY(2),
      .EXPECTED_MAP(1)
  ) u_1r1w_rf_128x64_latency_2 (
      .clk (clk),
      .done(done[3])
  );

  wptr_ram_1r1w_harness #(
      .DEPTH(64),
      .WIDTH(100),
      .READ_LATENCY(2),
      .EXPECTED_MAP(2)
  ) u_1r1w_rf_64x64_latency_2 (
      .clk (clk),
      .done(done[4])
  );

  wptr_ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(138),
      .READ_LATENCY(1),
      .EXPECTED_MAP(3)
  ) u_1r1w_rf_32x46_latency_1 (
      .clk (clk),
      .done(done[5])
  );

  // 1RW
  wptr_ram_1rw_harness #(
      .DEPTH(16),
      .WIDTH(32),
      .READ_LATENCY(1),
      .EXPECTED_MAP(0)
  ) u_1rw_flops_latency_1 (
      .clk (clk),
      .done(done[6])
  );

  wptr_ram_1rw_harness #(
      .DEPTH(24),
      .WIDTH(40),
      .READ_LATENCY(2),
      .EXPECTED_MAP(0)
  ) u_1rw_flops_latency_2 (
      .clk (clk),
      .done(done[7])
  );

  wptr_ram_1rw_harness #(
      .DEPTH(4096),
      .WIDTH(39),
      .READ_LATENCY(1),
      .EXPECTED_MAP(1)
  ) u_1rw_ram_2048x39_latency_1 (
      .clk (clk),
      .done(done[8])
  );

  wptr_ram_1rw_harness #(
      .DEPTH(300),
      .WIDTH(40),
      .READ_LATENCY(2),
      .EXPECTED_MAP(2)
  ) u_1rw_ram_256x256_latency_2 (
      .clk (clk),
      .done(done[9])
  );

  wptr_ram_1rw_harness #(
      .DEPTH(100),
      .WIDTH(64),
      .READ_LATENCY(2),
      .EXPECTED_MAP(3)
  ) u_1rw_ram_128x64_latency_2 (
      .clk (clk),
      .done(done[10])
  );

  initial begin
    int unsigned cycle;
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
