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
    input venue_t                           mass_cancel_arbiter_venue,
    input logic                             mass_cancel_arbiter_hold,
    input logic                             arbiter_mass_cancel_grant,
    input logic                             csr_arbiter_query_request,
    input account_t                         csr_arbiter_query_account,
    input instrument_t                      csr_arbiter_query_instrument,
    input logic                             arbiter_csr_query_grant,
    input logic        [               7:0] csr_arbiter_report_run,
    input logic        [               7:0] csr_arbiter_step_run,
    input logic                             sequencer_arbiter_ready,
    input logic                             arbiter_sequencer_valid_s0
);

  logic [VENUE_PORTS+STRATEGY_PORTS+1:0] grant_all;
  logic report_granted;
  logic nonreport_granted;
  logic nonreport_waiting;
  logic strategy_blocked;
  logic strategy_granted;

  assign grant_all = {
    arbiter_report_grant, arbiter_strategy_grant, arbiter_mass_cancel_grant, arbiter_csr_query_grant
  };
  assign report_granted = arbiter_report_grant != '0;
  assign nonreport_granted = arbiter_strategy_grant != '0 || arbiter_mass_cancel_grant ||
      arbiter_csr_query_grant;
  assign strategy_granted = arbiter_strategy_grant != '0;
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
      arbiter_mass_cancel_grant |-> !csr_arbiter_query_request)
  else $error("mass-cancel step granted over a query");

  assert property (@(posedge clk) disable iff (!rst_n)
      strategy_granted |-> !csr_arbiter_query_request)
  else $error("strategy granted over a query");

  // HOLD
  assert property (@(posedge clk) disable iff (!rst_n) mass_cancel_arbiter_hold |-> !report_granted)
  else $error("report granted in a held cycle");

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
      sequencer_arbiter_ready && ((report_arbiter_request != '0 && !mass_cancel_arbiter_hold) ||
      mass_cancel_arbiter_request || csr_arbiter_query_request || !strategy_blocked) |->
      grant_all != '0)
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
      nonreport_granted && report_arbiter_request != '0 && !mass_cancel_arbiter_hold |->
      report_streak_q >= report_run_limit)
  else $error("non-report granted over a report after a run of %0d", report_streak_q);

  // STEP RUN
  // Steps since the last strategy grant, over the span in which a strategy
  // record waits. A step may pass the bound only while every waiting port is
  // paused.
  logic [8:0] step_streak_q;
  logic [8:0] step_run_limit;

  assign step_run_limit = csr_arbiter_step_run == '0 ? 9'd1 : 9'(csr_arbiter_step_run);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_streak_q <= '0;
    end else if (strategy_arbiter_request == '0 || strategy_granted) begin
      step_streak_q <= '0;
    end else if (arbiter_mass_cancel_grant && step_streak_q != '1) begin
      step_streak_q <= step_streak_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_mass_cancel_grant && !strategy_blocked |-> step_streak_q < step_run_limit)
  else $error("step run of %0d passed the bound", step_streak_q + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
      strategy_granted && mass_cancel_arbiter_request |-> step_streak_q >= step_run_limit)
  else $error("strategy granted over a step after a step run of %0d", step_streak_q);

  // STRATEGY PROGRESS
  // With reports, steps and strategy records always waiting and no query, the
  // strategy class is granted within (step run + 1) x (report run + 1) cycles.
  // A change of either run starts the window again.
  logic saturated;
  logic runs_changed;
  logic [7:0] report_run_q;
  logic [7:0] step_run_q;
  logic [16:0] strategy_starved_q;
  logic [16:0] strategy_window;

  assign saturated = sequencer_arbiter_ready && report_arbiter_request != '0 &&
      mass_cancel_arbiter_request && strategy_arbiter_request != '0 && !csr_arbiter_query_request;
  assign runs_changed = csr_arbiter_report_run != report_run_q ||
      csr_arbiter_step_run != step_run_q;
  assign strategy_window = 17'(step_run_limit + 1'b1) * 17'(report_run_limit + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_run_q <= '0;
      step_run_q <= '0;
      strategy_starved_q <= '0;
    end else begin
      report_run_q <= csr_arbiter_report_run;
      step_run_q   <= csr_arbiter_step_run;
      if (!saturated || strategy_granted || runs_changed) begin
        strategy_starved_q <= '0;
      end else begin
        strategy_starved_q <= strategy_starved_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      saturated && strategy_starved_q + 1'b1 >= strategy_window |-> strategy_granted)
  else $error("no strategy grant in %0d saturated cycles", strategy_window);

  // INTERNAL REQUESTERS
  assert property (@(posedge clk) disable iff (!rst_n)
      mass_cancel_arbiter_request && !arbiter_mass_cancel_grant |=> mass_cancel_arbiter_request &&
      $stable(
      mass_cancel_arbiter_session
  ) && $stable(
      mass_cancel_arbiter_slot
  ) && $stable(
      mass_cancel_arbiter_generation
  ) && $stable(
      mass_cancel_arbiter_venue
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
    .mass_cancel_arbiter_venue(mass_cancel_arbiter_venue),
    .mass_cancel_arbiter_hold(mass_cancel_arbiter_hold),
    .arbiter_mass_cancel_grant(arbiter_mass_cancel_grant),
    .csr_arbiter_query_request(csr_arbiter_query_request),
    .csr_arbiter_query_account(csr_arbiter_query_account),
    .csr_arbiter_query_instrument(csr_arbiter_query_instrument),
    .arbiter_csr_query_grant(arbiter_csr_query_grant),
    .csr_arbiter_report_run(csr_arbiter_report_run),
    .csr_arbiter_step_run(csr_arbiter_step_run),
    .sequencer_arbiter_ready(sequencer_arbiter_ready),
    .arbiter_sequencer_valid_s0(arbiter_sequencer_valid_s0)
);
