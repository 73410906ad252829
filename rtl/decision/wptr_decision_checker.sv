// Assertions for wptr_decision.
module wptr_decision_checker
  import wptr_pkg::*;
  import wptr_decision_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            valid_s22,
    input kind_e           kind_s22,
    input reason_mask_t    mask_s22,
    input logic            accept_s22,
    input decided_t        decided_s22,
    input logic            kill_lookup_valid_s20,
    input kind_e           kind_s20,
    input credit_request_t credit_s20
);

  logic strategy_s22;
  logic cancel_like_s22;

  assign strategy_s22 = kind_s22 == KIND_NEW || kind_s22 == KIND_CANCEL
      || kind_s22 == KIND_REPLACE || kind_s22 == KIND_MALFORMED;
  assign cancel_like_s22 = kind_s22 == KIND_CANCEL || kind_s22 == KIND_STEP;

  // ACCEPT
  assert property (@(posedge clk) disable iff (!rst_n) accept_s22 |-> valid_s22)
  else $error("accept without a transaction in stage 22");

  assert property (@(posedge clk) disable iff (!rst_n) decided_s22.accept == accept_s22)
  else $error("decided accept differs from the accept register");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && accept_s22 && (strategy_s22 || kind_s22 == KIND_STEP) |->
      mask_s22 == '0 && decided_s22.outcome == 8'(REASON_NONE))
  else $error("accepted with reasons %h", mask_s22);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && !accept_s22 && strategy_s22 |->
      decided_s22.outcome >= 8'(REASON_MALFORMED) && decided_s22.outcome <= 8'(REASONS))
  else $error("rejected strategy record without a reason");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && kind_s22 == KIND_QUERY |-> accept_s22)
  else $error("exposure query rejected");

  // OUTPUTS
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && strategy_s22 |-> decided_s22.send_venue != decided_s22.send_response)
  else
    $error("strategy record with %0d outputs", decided_s22.send_venue + decided_s22.send_response);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && !strategy_s22 |-> !decided_s22.send_response)
  else $error("response for a record that is not a strategy record");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && (kind_s22 == KIND_REPORT || kind_s22 == KIND_QUERY) |->
      !decided_s22.send_venue)
  else $error("venue record for a report or query");

  assert property (@(posedge clk) disable iff (!rst_n)
      decided_s22.send_venue |-> accept_s22 && decided_s22.venue_type != TYPE_NONE)
  else $error("venue record without accept or type");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && !decided_s22.send_venue |-> decided_s22.venue_type == TYPE_NONE)
  else $error("venue type without a venue record");

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && kind_s22 == KIND_NEW && !accept_s22 |-> decided_s22.handle == '0)
  else $error("rejected new order carries a handle");

  // CANCELS
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && cancel_like_s22 && !accept_s22 |->
      decided_s22.outcome != 8'(REASON_GATE_CLOSED)
      && decided_s22.outcome != 8'(REASON_SESSION_NOT_PERMITTED)
      && decided_s22.outcome != 8'(REASON_KILL)
      && decided_s22.outcome != 8'(REASON_INSTRUMENT_STATE)
      && decided_s22.outcome != 8'(REASON_VENUE_NOT_ALLOWED)
      && decided_s22.outcome != 8'(REASON_AUDIT_FAIL_CLOSED))
  else $error("cancel rejected with reason %0d", decided_s22.outcome);

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s22 && kind_s22 == KIND_STEP && !accept_s22 |->
      decided_s22.outcome == 8'(OUTCOME_WALK_SKIP))
  else $error("mass-cancel step rejected with outcome %h", decided_s22.outcome);

  // D-1 LOOKUPS
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_lookup_valid_s20 |-> kind_s20 == KIND_NEW || kind_s20 == KIND_REPLACE)
  else $error("kill lookup for kind %0d", kind_s20);

  assert property (@(posedge clk) disable iff (!rst_n)
      credit_s20.valid |-> credit_s20.kind != CREDIT_NONE
      && (kind_s20 == KIND_NEW || kind_s20 == KIND_CANCEL || kind_s20 == KIND_REPLACE
          || kind_s20 == KIND_STEP))
  else $error("credit request for kind %0d", kind_s20);

  assert property (@(posedge clk) disable iff (!rst_n) valid_s22 |-> !$isunknown(
      {decided_s22.accept, decided_s22.outcome, decided_s22.send_venue, decided_s22.send_response}
  ))
  else $error("decided transaction unknown");

endmodule

bind wptr_decision wptr_decision_checker u_wptr_decision_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid_s22(stage_valid[STAGE_F1]),
    .kind_s22(late_s22.kind),
    .mask_s22(mask_s22),
    .accept_s22(accept_q),
    .decided_s22(decision_egress_decided_s22),
    .kill_lookup_valid_s20(decision_account_kill_lookup_valid_s20),
    .kind_s20(late_s20.kind),
    .credit_s20(decision_egress_credit_s20)
);
