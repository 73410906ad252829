// CRC-32C hash test over several key lengths.
module wptr_hash_tb;

  localparam int unsigned HARNESSES = 5;

  logic start = 1'b0;
  logic [HARNESSES-1:0] done;

  wptr_hash_harness #(
      .KEY_BYTES(1)
  ) u_hash_1 (
      .start(start),
      .done (done[0])
  );

  wptr_hash_harness #(
      .KEY_BYTES(4)
  ) u_hash_4 (
      .start(start),
      .done (done[1])
  );

  wptr_hash_harness #(
      .KEY_BYTES(9)
  ) u_hash_9 (
      .start(start),
      .done (done[2])
  );

  wptr_hash_harness #(
      .KEY_BYTES(13)
  ) u_hash_13 (
      .start(start),
      .done (done[3])
  );

  wptr_hash_harness #(
      .KEY_BYTES(32)
  ) u_hash_32 (
      .start(start),
      .done (done[4])
  );

  initial begin
    #1 start = 1'b1;
    wait (&done);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "watchdog: harnesses done %b", done);
  end

endmodule
