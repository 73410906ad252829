// Assertions for wptr_arbiter.
module wptr_arbiter_checker
  import wptr_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic        [   VENUE_PORTS-1:0] report_arbiter_request,
    input logic        [   VENUE_PORTS-1:0] arbiter_report_grant,
    input logic        [STRATEGY_PORTS-1:0] strategy_arbiter_request,
    input logic        [STRATEGY_PORTS-1:0] arbiter_strategy_grant,
    input logic                             mass_cancel_arbiter_request,
    input session_t                         mass_cancel_arbiter_session,
    input slot_t                            mass_cancel_arbiter_slot,
    input generation_t                      mass_cancel_arbiter_generation,
    input logic                             arbiter_mass_cancel_grant,
    input logic                             csr_arbiter_query_request,
    input account_t                         csr_arbiter_query_account,
    input instrument_t                      csr_arbiter_query_instrument,
    input logic                             arbiter_csr_query_grant,
    input logic        [               7:0] csr_arbiter_report_run,
    input logic                             sequencer_arbiter_ready,
    input logic                             arbiter_sequencer_valid_s0
);

  logic [VENUE_PORTS+STRATEGY_PORTS+1:0] grant_all;
  logic report_granted;
  logic nonreport_granted;
  logic nonreport_waiting;
  logic strategy_blocked;

  assign grant_all = {
    arbiter_report_grant, arbiter_strategy_grant, arbiter_mass_cancel_grant, arbiter_csr_query_grant
  };
  assign report_granted = arbiter_report_grant != '0;
  assign nonreport_granted = arbiter_strategy_grant != '0 || arbiter_mass_cancel_grant ||
      arbiter_csr_query_grant;
  assign nonreport_waiting = strategy_arbiter_request != '0 || mass_cancel_arbiter_request ||
      csr_arbiter_query_request;

  // GRANT SHAPE
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_all))
  else $error("more than one grant %b", grant_all);

  assert property (@(posedge clk) disable iff (!rst_n)
      (arbiter_report_grant & ~report_arbiter_request) == '0 &&
      (arbiter_strategy_grant & ~strategy_arbiter_request) == '0 &&
      (!arbiter_mass_cancel_grant || mass_cancel_arbiter_request) &&
      (!arbiter_csr_query_grant || csr_arbiter_query_request))
  else $error("grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n) !sequencer_arbiter_ready |-> grant_all == '0)
  else $error("grant while the sequencer has no credit");

  assert property (@(posedge clk) disable iff (!rst_n) arbiter_sequencer_valid_s0 == $past(
      grant_all != '0
  ))
  else $error("sequencer valid does not follow the grant");

  // CLASS ORDER
  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_csr_query_grant |-> !mass_cancel_arbiter_request)
  else $error("query granted over a mass-cancel step");

  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_strategy_grant != '0 |-> !mass_cancel_arbiter_request && !csr_arbiter_query_request)
  else $error("strategy granted over an internal request");


  // COOLDOWN
  for (genvar port = 0; port < STRATEGY_PORTS; port++) begin : g_cooldown
    assert property (@(posedge clk) disable iff (!rst_n)
        arbiter_strategy_grant[port] |=> !arbiter_strategy_grant[port] ##1
        !arbiter_strategy_grant[port])
    else $error("strategy port %0d granted within two cycles of its last grant", port);
  end

  // WORK CONSERVING
  logic [STRATEGY_PORTS-1:0] strategy_granted_q1;
  logic [STRATEGY_PORTS-1:0] strategy_granted_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strategy_granted_q1 <= '0;
      strategy_granted_q2 <= '0;
    end else begin
      strategy_granted_q1 <= arbiter_strategy_grant;
      strategy_granted_q2 <= strategy_granted_q1;
    end
  end

  assign strategy_blocked = (strategy_arbiter_request & ~strategy_granted_q1 &
      ~strategy_granted_q2) == '0;

  assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_arbiter_ready && (report_arbiter_request != '0 || mass_cancel_arbiter_request ||
      csr_arbiter_query_request || !strategy_blocked) |-> grant_all != '0)
  else $error("eligible request left without a grant");

  // REPORT RUN
  // Report grants in a row while a non-report waits, counted here on its own.
  logic [8:0] report_streak_q;
  logic [8:0] report_run_limit;

  assign report_run_limit = csr_arbiter_report_run == '0 ? 9'd1 : 9'(csr_arbiter_report_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_streak_q <= '0;
    end else if (!nonreport_waiting || nonreport_granted) begin
      report_streak_q <= '0;
    end else if (report_granted && report_streak_q != '1) begin
      report_streak_q <= report_streak_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      report_granted && (mass_cancel_arbiter_request || csr_arbiter_query_request ||
      !strategy_blocked) |-> report_streak_q < report_run_limit)
  else $error("report run of %0d passed the bound", report_streak_q + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
      nonreport_granted && report_arbiter_request != '0 |-> report_streak_q >= report_run_limit)
  else $error("non-report granted over a report after a run of %0d", report_streak_q);

  // INTERNAL REQUESTERS
  assert property (@(posedge clk) disable iff (!rst_n)
      mass_cancel_arbiter_request && !arbiter_mass_cancel_grant |=> mass_cancel_arbiter_request &&
      $stable(
      mass_cancel_arbiter_session
  ) && $stable(
      mass_cancel_arbiter_slot
  ) && $stable(
      mass_cancel_arbiter_generation
  ))
  else $error("mass-cancel step changed before its grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      csr_arbiter_query_request && !arbiter_csr_query_grant |=> csr_arbiter_query_request &&
      $stable(
      csr_arbiter_query_account
  ) && $stable(
      csr_arbiter_query_instrument
  ))
  else $error("query changed before its grant");

endmodule

bind wptr_arbiter wptr_arbiter_checker u_wptr_arbiter_checker (
    .clk(clk),
    .rst_n(rst_n),
    .report_arbiter_request(report_arbiter_request),
    .arbiter_report_grant(arbiter_report_grant),
    .strategy_arbiter_request(strategy_arbiter_request),
    .arbiter_strategy_grant(arbiter_strategy_grant),
    .mass_cancel_arbiter_request(mass_cancel_arbiter_request),
    .mass_cancel_arbiter_session(mass_cancel_arbiter_session),
    .mass_cancel_arbiter_slot(mass_cancel_arbiter_slot),
    .mass_cancel_arbiter_generation(mass_cancel_arbiter_generation),
    .arbiter_mass_cancel_grant(arbiter_mass_cancel_grant),
    .csr_arbiter_query_request(csr_arbiter_query_request),
    .csr_arbiter_query_account(csr_arbiter_query_account),
    .csr_arbiter_query_instrument(csr_arbiter_query_instrument),
    .arbiter_csr_query_grant(arbiter_csr_query_grant),
    .csr_arbiter_report_run(csr_arbiter_report_run),
    .sequencer_arbiter_ready(sequencer_arbiter_ready),
    .arbiter_sequencer_valid_s0(arbiter_sequencer_valid_s0)
);
