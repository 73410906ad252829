// RAM wrapper test over flop-mapped and macro-tiled shapes.
module wptr_ram_tb;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned HARNESSES = 21;

  logic clk = 1'b0;
  logic [HARNESSES-1:0] done;

  always #5 clk = !clk;

  // Each harness covers the branch named above it. Between them they take
  // both wrappers through INPUT_REGISTER off and on and READ_LATENCY 1 and 2,
  // every macro shape and the flop branch. Maps of 1r1w are 0 flops,
  // 1 fakeregfile_128x64, 2 fakeregfile_64x64 and 3 fakeregfile_32x46, and
  // maps of 1rw are 0 flops, 1 fakeram7_2048x39, 2 fakeram7_256x256 and
  // 3 fakeram7_128x64.

  // 1R1W

  // Flop branch without the input register
  wptr_ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(16),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(0),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b0),
      .STREAM(0)
  ) u_harness_0 (
      .clk (clk),
      .done(done[0])
  );

  // Flop branch with the input register
  wptr_ram_1r1w_harness #(
      .DEPTH(48),
      .WIDTH(20),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(0),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1),
      .STREAM(1)
  ) u_harness_1 (
      .clk (clk),
      .done(done[1])
  );

  // Three rows of two columns with padding, bypass, row selects from one source
  wptr_ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(1),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b0),
      .STREAM(2)
  ) u_harness_2 (
      .clk (clk),
      .done(done[2])
  );

  // Registered write request ahead of the copies, five 16-bit row selects
  wptr_ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(1),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1),
      .STREAM(3)
  ) u_harness_3 (
      .clk (clk),
      .done(done[3])
  );

  // Writes straight to the macros, no bypass
  wptr_ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .DELAYED_WRITE(1'b0),
      .EXPECTED_MAP(1),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b0),
      .STREAM(4)
  ) u_harness_4 (
      .clk (clk),
      .done(done[4])
  );

  // Input register without the delayed write
  wptr_ram_1r1w_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .DELAYED_WRITE(1'b0),
      .EXPECTED_MAP(1),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1),
      .STREAM(5)
  ) u_harness_5 (
      .clk (clk),
      .done(done[5])
  );

  // 64 rows in two row groups and in four access and data groups, spare
  // select sources, compared with a flop twin
  wptr_ram_1r1w_harness #(
      .DEPTH(8192),
      .WIDTH(1),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(1),
      .TWIN_DEPTH(4096),
      .TWIN_MAP(0),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b1),
      .STREAM(6)
  ) u_harness_6 (
      .clk (clk),
      .done(done[6])
  );

  // 64 rows without copies or delayed write, compared with a flop twin
  wptr_ram_1r1w_harness #(
      .DEPTH(8192),
      .WIDTH(1),
      .DELAYED_WRITE(1'b0),
      .EXPECTED_MAP(1),
      .TWIN_DEPTH(4096),
      .TWIN_MAP(0),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b0),
      .STREAM(7)
  ) u_harness_7 (
      .clk (clk),
      .done(done[7])
  );

  // fakeregfile_64x64, one row of two columns
  wptr_ram_1r1w_harness #(
      .DEPTH(64),
      .WIDTH(100),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(2),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b0),
      .STREAM(8)
  ) u_harness_8 (
      .clk (clk),
      .done(done[8])
  );

  // fakeregfile_32x46, one row of three columns with the input register
  wptr_ram_1r1w_harness #(
      .DEPTH(32),
      .WIDTH(138),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(3),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b1),
      .STREAM(9)
  ) u_harness_9 (
      .clk (clk),
      .done(done[9])
  );

  // 512 rows in 16 row groups and 32 access groups, the deepest row select
  wptr_ram_1r1w_harness #(
      .DEPTH(65536),
      .WIDTH(16),
      .DELAYED_WRITE(1'b1),
      .EXPECTED_MAP(1),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b1),
      .STREAM(10)
  ) u_harness_10 (
      .clk (clk),
      .done(done[10])
  );

  // 1RW

  // Flop branch without the input register
  wptr_ram_1rw_harness #(
      .DEPTH(16),
      .WIDTH(32),
      .EXPECTED_MAP(0),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b0),
      .STREAM(11)
  ) u_harness_11 (
      .clk (clk),
      .done(done[11])
  );

  // Flop branch with the input register
  wptr_ram_1rw_harness #(
      .DEPTH(24),
      .WIDTH(40),
      .EXPECTED_MAP(0),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1),
      .STREAM(12)
  ) u_harness_12 (
      .clk (clk),
      .done(done[12])
  );

  // fakeram7_2048x39, two rows of one column
  wptr_ram_1rw_harness #(
      .DEPTH(4096),
      .WIDTH(39),
      .EXPECTED_MAP(1),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b0),
      .STREAM(13)
  ) u_harness_13 (
      .clk (clk),
      .done(done[13])
  );

  // Twelve columns, so one access group per row and 28 row selects
  // that load from the two groups in turn, the last 3 bits wide
  wptr_ram_1rw_harness #(
      .DEPTH(4096),
      .WIDTH(435),
      .EXPECTED_MAP(1),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b1),
      .STREAM(14)
  ) u_harness_14 (
      .clk (clk),
      .done(done[14])
  );

  // Four rows of one column with the input register, compared with a flop twin
  wptr_ram_1rw_harness #(
      .DEPTH(8192),
      .WIDTH(1),
      .EXPECTED_MAP(1),
      .TWIN_DEPTH(4096),
      .TWIN_MAP(0),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1),
      .STREAM(15)
  ) u_harness_15 (
      .clk (clk),
      .done(done[15])
  );

  // fakeram7_256x256, two rows with 216 padding bits, three row selects
  wptr_ram_1rw_harness #(
      .DEPTH(300),
      .WIDTH(40),
      .EXPECTED_MAP(2),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b1),
      .STREAM(16)
  ) u_harness_16 (
      .clk (clk),
      .done(done[16])
  );

  // fakeram7_256x256, four rows in one group
  wptr_ram_1rw_harness #(
      .DEPTH(1024),
      .WIDTH(232),
      .EXPECTED_MAP(2),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b0),
      .STREAM(17)
  ) u_harness_17 (
      .clk (clk),
      .done(done[17])
  );

  // fakeram7_256x256, one row with the input register
  wptr_ram_1rw_harness #(
      .DEPTH(256),
      .WIDTH(198),
      .EXPECTED_MAP(2),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b1),
      .STREAM(18)
  ) u_harness_18 (
      .clk (clk),
      .done(done[18])
  );

  // fakeram7_128x64, one row with the input register
  wptr_ram_1rw_harness #(
      .DEPTH(100),
      .WIDTH(64),
      .EXPECTED_MAP(3),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1),
      .STREAM(19)
  ) u_harness_19 (
      .clk (clk),
      .done(done[19])
  );

  // fakeram7_128x64 compared with a flop twin
  wptr_ram_1rw_harness #(
      .DEPTH(100),
      .WIDTH(64),
      .EXPECTED_MAP(3),
      .TWIN_DEPTH(64),
      .TWIN_MAP(0),
      .READ_LATENCY(1),
      .INPUT_REGISTER(1'b0),
      .STREAM(20)
  ) u_harness_20 (
      .clk (clk),
      .done(done[20])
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
