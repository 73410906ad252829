// Round-robin arbiter against a pointer model: exact grants, fairness, waiting bound.
module wptr_arbiter_harness #(
    parameter int unsigned N = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

  logic [N-1:0] request;
  logic advance;
  logic [N-1:0] grant;

  wptr_rr_arbiter #(
      .N(N)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(advance),
      .grant(grant)
  );

  // MODEL
  // The pointer names the requester that is looked at first.
  int unsigned pointer;
  int unsigned grant_count[N];
  int unsigned waited[N];
  int unsigned longest_wait;

  function automatic logic [N-1:0] model_grant(input logic [N-1:0] requests);
    for (int offset = 0; offset < N; offset++) begin
      int unsigned index;
      index = (pointer + offset) % N;
      if (requests[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  // Drives one cycle after an edge and checks the combinational grant.
  task automatic step(input logic [N-1:0] requests, input bit do_advance);
    logic [N-1:0] expected;
    @(posedge clk);
    #1;
    request = requests;
    advance = do_advance;
    #1;
    expected = model_grant(requests);
    if (grant !== expected) begin
      $fatal(1, "arbiter %0d: request %b pointer %0d grant %b, expected %b", N, requests, pointer,
             grant, expected);
    end
    if (do_advance) begin
      for (int index = 0; index < N; index++) begin
        if (expected[index]) begin
          pointer = (index + 1) % N;
          grant_count[index]++;
          waited[index] = 0;
        end else if (requests[index]) begin
          waited[index]++;
          if (waited[index] > longest_wait) longest_wait = waited[index];
        end else begin
          waited[index] = 0;
        end
      end
    end
    for (int index = 0; index < N; index++) begin
      if (!requests[index]) waited[index] = 0;
    end
    if (longest_wait > N - 1) begin
      $fatal(1, "arbiter %0d: a request was passed over %0d times", N, longest_wait);
    end
  endtask

  initial begin
    logic [N-1:0] holding;
    int unsigned lowest;
    int unsigned highest;

    done = 1'b0;
    request = '0;
    advance = 1'b0;
    pointer = 0;
    longest_wait = 0;
    for (int index = 0; index < N; index++) begin
      grant_count[index] = 0;
      waited[index] = 0;
    end
    wait (rst_n);

    // FAIRNESS UNDER FULL LOAD
    for (int cycle = 0; cycle < 10 * N + 3; cycle++) step('1, 1'b1);
    lowest  = grant_count[0];
    highest = grant_count[0];
    for (int index = 1; index < N; index++) begin
      if (grant_count[index] < lowest) lowest = grant_count[index];
      if (grant_count[index] > highest) highest = grant_count[index];
    end
    if (highest - lowest > 1) begin
      $fatal(1, "arbiter %0d: grant counts range from %0d to %0d", N, lowest, highest);
    end

    // HELD REQUESTS
    // Each requester holds until it is granted on an advance.
    holding = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [N-1:0] expected;
      bit do_advance;
      for (int index = 0; index < N; index++) begin
        if (!holding[index] && $urandom_range(99, 0) < 40) holding[index] = 1'b1;
      end
      do_advance = $urandom_range(99, 0) < 70;
      expected   = model_grant(holding);
      step(holding, do_advance);
      if (do_advance) holding &= ~expected;
    end
    if (longest_wait != N - 1) begin
      $fatal(1, "arbiter %0d: longest wait %0d never reached the bound", N, longest_wait);
    end

    // RANDOM REQUESTS
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      step(N'($urandom), $urandom_range(99, 0) < 60);
    end

    $display("arbiter %0d: longest wait %0d advances", N, longest_wait);
    done = 1'b1;
  end

endmodule
