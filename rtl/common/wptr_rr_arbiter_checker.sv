// Assertions for wptr_rr_arbiter.
module wptr_rr_arbiter_checker #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] request,
    input logic         advance,
    input logic [N-1:0] grant
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  // GRANT SHAPE
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant %b not one-hot", grant);

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("grant %b without request %b", grant, request);

  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> grant != '0)
  else $error("request %b left without grant", request);

  // STARVATION
  // Each held request is passed over by at most N-1 advances.
  for (genvar index = 0; index < N; index++) begin : g_wait
    logic [WAIT_W-1:0] passed_over_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over_q <= '0;
      end else if (!request[index] || (advance && grant[index])) begin
        passed_over_q <= '0;
      end else if (advance && passed_over_q != WAIT_W'(N)) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) passed_over_q < WAIT_W'(N))
    else $error("requester %0d passed over %0d times", index, passed_over_q);
  end

endmodule

bind wptr_rr_arbiter wptr_rr_arbiter_checker #(
    .N(N)
) u_wptr_rr_arbiter_checker (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .advance(advance),
    .grant(grant)
);
