// Latency, known-value and reason-gating assertions for wptr_arith.
module wptr_arith_checker
  import wptr_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input arith_in_t     decision_arith_operands_s7,
    // verilator lint_on UNUSEDSIGNAL
    input arith_limits_t account_arith_limits_s10,
    input arith_out_t    arith_decision_result_s19
);

  // Mask bit n is code n, one place above its integer weight
  localparam reason_mask_t ARITH_REASONS = reason_mask_t'((
      (1 << REASON_LOT) | (1 << REASON_QUANTITY_LIMIT) | (1 << REASON_TICK) |
      (1 << REASON_COLLAR) | (1 << REASON_STALE_REFERENCE) |
      (1 << REASON_NOTIONAL_OVERFLOW) | (1 << REASON_ORDER_NOTIONAL_LIMIT)) >> 1);

  // INPUT HISTORY
  logic [ARITH_LATENCY:1] valid_history;
  logic [ARITH_LATENCY:1] check_order_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history       <= '0;
      check_order_history <= '0;
    end else begin
      valid_history <= {valid_history[ARITH_LATENCY-1:1], decision_arith_operands_s7.valid};
      check_order_history <= {
        check_order_history[ARITH_LATENCY-1:1],
        decision_arith_operands_s7.valid && decision_arith_operands_s7.check_order
      };
    end
  end

  // LATENCY
  assert property (@(posedge clk) disable iff (!rst_n)
      arith_decision_result_s19.valid == valid_history[ARITH_LATENCY])
  else
    $error(
        "result valid %0b, operands valid %0b twelve cycles earlier",
        arith_decision_result_s19.valid,
        valid_history[ARITH_LATENCY]
    );

  // KNOWN VALUES
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(arith_decision_result_s19.valid))
  else $error("result valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      arith_decision_result_s19.valid |-> !$isunknown(
      arith_decision_result_s19
  ))
  else $error("result unknown while valid");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_history[ARITH_LIMITS_DELAY] |->
      !$isunknown(
      account_arith_limits_s10
  ))
  else $error("limits unknown in their cycle");

  // REASONS
  assert property (@(posedge clk) disable iff (!rst_n)
      arith_decision_result_s19.valid && !check_order_history[ARITH_LATENCY] |->
      arith_decision_result_s19.reasons == '0)
  else $error("reasons %h without check_order", arith_decision_result_s19.reasons);

  assert property (@(posedge clk) disable iff (!rst_n)
      arith_decision_result_s19.valid |->
      (arith_decision_result_s19.reasons & ~ARITH_REASONS) == '0)
  else $error("reasons %h outside the arithmetic set", arith_decision_result_s19.reasons);

endmodule

bind wptr_arith wptr_arith_checker arith_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .decision_arith_operands_s7(decision_arith_operands_s7),
    .account_arith_limits_s10  (account_arith_limits_s10),
    .arith_decision_result_s19 (arith_decision_result_s19)
);
