// Formal harness for wptr_arbiter: grant shape, hold, pause, step run and strategy progress.
module wptr_arbiter_formal
  import wptr_pkg::*;
#(
    parameter int unsigned MAX_REPORT_RUN = 3,
    parameter int unsigned MAX_STEP_RUN   = 2,
    parameter int unsigned FREE_STEPS     = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [   VENUE_PORTS-1:0]               report_arbiter_request,
    input logic [   VENUE_PORTS-1:0][RECORD_W-1:0] report_arbiter_record,
    input logic [   VENUE_PORTS-1:0]               report_arbiter_malformed,
    input logic [STRATEGY_PORTS-1:0]               strategy_arbiter_request,
    input logic [STRATEGY_PORTS-1:0][RECORD_W-1:0] strategy_arbiter_record,
    input logic [STRATEGY_PORTS-1:0]               strategy_arbiter_malformed,
    input logic                                    mass_cancel_arbiter_request,
    input logic                                    mass_cancel_arbiter_hold,
    input logic [               7:0]               csr_arbiter_report_run,
    input logic [               7:0]               csr_arbiter_step_run
);

  localparam int unsigned PAUSE = 2;
  localparam int unsigned RUN_LIMIT = (MAX_REPORT_RUN == 0) ? 1 : MAX_REPORT_RUN;
  localparam int unsigned STEP_LIMIT = (MAX_STEP_RUN == 0) ? 1 : MAX_STEP_RUN;
  localparam int unsigned WAIT_W = $clog2(STRATEGY_PORTS * (RUN_LIMIT + 1) + PAUSE + 1);
  localparam int unsigned STARVED_W = $clog2((STEP_LIMIT + 1) * (RUN_LIMIT + 1) + 1);
  localparam int unsigned STREAK_W = 4;

  logic    [   VENUE_PORTS-1:0] arbiter_report_grant;
  logic    [STRATEGY_PORTS-1:0] arbiter_strategy_grant;
  logic                         arbiter_mass_cancel_grant;
  logic                         arbiter_csr_query_grant;
  logic                         arbiter_sequencer_valid_s0;
  source_t                      arbiter_sequencer_source_s0;
  logic    [      RECORD_W-1:0] arbiter_sequencer_record_s0;
  logic                         arbiter_sequencer_malformed_s0;

  wptr_arbiter u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .report_arbiter_request(report_arbiter_request),
      .report_arbiter_record(report_arbiter_record),
      .report_arbiter_malformed(report_arbiter_malformed),
      .arbiter_report_grant(arbiter_report_grant),
      .strategy_arbiter_request(strategy_arbiter_request),
      .strategy_arbiter_record(strategy_arbiter_record),
      .strategy_arbiter_malformed(strategy_arbiter_malformed),
      .arbiter_strategy_grant(arbiter_strategy_grant),
      .mass_cancel_arbiter_request(mass_cancel_arbiter_request),
      .mass_cancel_arbiter_session('0),
      .mass_cancel_arbiter_slot('0),
      .mass_cancel_arbiter_generation('0),
      .mass_cancel_arbiter_venue('0),
      .mass_cancel_arbiter_hold(mass_cancel_arbiter_hold),
      .arbiter_mass_cancel_grant(arbiter_mass_cancel_grant),
      .csr_arbiter_query_request(1'b0),
      .csr_arbiter_query_account('0),
      .csr_arbiter_query_instrument('0),
      .arbiter_csr_query_grant(arbiter_csr_query_grant),
      .csr_arbiter_report_run(csr_arbiter_report_run),
      .csr_arbiter_step_run(csr_arbiter_step_run),
      .sequencer_arbiter_ready(1'b1),
      .arbiter_sequencer_valid_s0(arbiter_sequencer_valid_s0),
      .arbiter_sequencer_source_s0(arbiter_sequencer_source_s0),
      .arbiter_sequencer_record_s0(arbiter_sequencer_record_s0),
      .arbiter_sequencer_malformed_s0(arbiter_sequencer_malformed_s0)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ENVIRONMENT
  // Both runs are free values up to their limits and never change. Strategy
  // requests and the step request are held until their grants, reports and
  // the hold are free. Queries are tied off and the sequencer is always
  // ready, because the bounds below count report and step grants only.
  // Without FREE_STEPS the step request stays low, so the proof of every
  // port's progress stays within reach of the engine.
  logic [7:0] report_run_q;
  logic [7:0] step_run_q;
  logic [STRATEGY_PORTS-1:0] strategy_waiting_q;
  logic step_waiting_q;

  always_ff @(posedge clk) begin
    report_run_q <= csr_arbiter_report_run;
    step_run_q   <= csr_arbiter_step_run;
  end

  always_comb begin
    if (started_q) begin
      assume (csr_arbiter_report_run == report_run_q);
      assume (csr_arbiter_step_run == step_run_q);
    end
    assume (csr_arbiter_report_run <= 8'(MAX_REPORT_RUN));
    assume (csr_arbiter_step_run <= 8'(MAX_STEP_RUN));
    assume ((strategy_waiting_q & ~strategy_arbiter_request) == '0);
    assume (!step_waiting_q || mass_cancel_arbiter_request);
    if (FREE_STEPS == 0) begin
      assume (!mass_cancel_arbiter_request);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strategy_waiting_q <= '0;
      step_waiting_q <= 1'b0;
    end else begin
      strategy_waiting_q <= strategy_arbiter_request & ~arbiter_strategy_grant;
      step_waiting_q <= mass_cancel_arbiter_request && !arbiter_mass_cancel_grant;
    end
  end

  // GRANT SHAPE
  logic [VENUE_PORTS+STRATEGY_PORTS+1:0] grant_all;

  assign grant_all = {
    arbiter_report_grant, arbiter_strategy_grant, arbiter_mass_cancel_grant, arbiter_csr_query_grant
  };

  assert property (@(posedge clk) !rst_n || (grant_all & (grant_all - 1'b1)) == '0);

  assert property (@(posedge clk) !rst_n || ((arbiter_report_grant & ~report_arbiter_request) == '0
                   && (arbiter_strategy_grant & ~strategy_arbiter_request) == '0));

  // HOLD
  assert property (@(posedge clk) !rst_n || !mass_cancel_arbiter_hold ||
                   arbiter_report_grant == '0);

  // STRATEGY PAUSE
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

  assert property (@(posedge clk) !rst_n ||
                   (arbiter_strategy_grant & (strategy_granted_q1 | strategy_granted_q2)) == '0);

  // STEP RUN
  // Steps since the last strategy grant while a strategy record waits. A step
  // goes past the run only when every waiting port is in its pause, and a
  // strategy port overtakes a waiting step only once the run is spent.
  logic [STREAK_W-1:0] step_streak_q;
  logic [7:0] step_limit;
  logic strategy_eligible;

  assign step_limit = csr_arbiter_step_run == '0 ? 8'd1 : csr_arbiter_step_run;
  assign strategy_eligible = (strategy_arbiter_request & ~strategy_granted_q1 &
      ~strategy_granted_q2) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_streak_q <= '0;
    end else if (strategy_arbiter_request == '0 || arbiter_strategy_grant != '0) begin
      step_streak_q <= '0;
    end else if (arbiter_mass_cancel_grant && step_streak_q != '1) begin
      step_streak_q <= step_streak_q + 1'b1;
    end
  end

  assert property (@(posedge clk) !rst_n || !(arbiter_mass_cancel_grant && strategy_eligible) ||
                   8'(step_streak_q) < step_limit);

  assert property (@(posedge clk) !rst_n || !(arbiter_strategy_grant != '0 &&
                   mass_cancel_arbiter_request) || 8'(step_streak_q) >= step_limit);

  // STRATEGY PROGRESS
  logic [7:0] run_limit;

  assign run_limit = csr_arbiter_report_run == '0 ? 8'd1 : csr_arbiter_report_run;

  if (FREE_STEPS == 0) begin : g_ports
    // A port that asks again right after its grant first sits out its pause.
    // It then sees at most the other ports of the rotation granted ahead of
    // it, and every strategy grant, its own included, comes within one report
    // run and one cycle.
    logic [WAIT_W-1:0] wait_bound;

    assign wait_bound = WAIT_W'(STRATEGY_PORTS) * (WAIT_W'(run_limit) + 1'b1) + WAIT_W'(PAUSE);

    for (genvar port = 0; port < STRATEGY_PORTS; port++) begin : g_progress
      logic [WAIT_W-1:0] wait_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else if (strategy_arbiter_request[port] && !arbiter_strategy_grant[port]) begin
          wait_q <= wait_q + 1'b1;
        end else begin
          wait_q <= '0;
        end
      end

      assert property (@(posedge clk) !rst_n || wait_q < wait_bound);
    end

    cover property (@(posedge clk) rst_n && csr_arbiter_report_run == 8'(MAX_REPORT_RUN) &&
                    g_progress[0].wait_q == wait_bound - 1'b1);
  end else begin : g_class
    // While a strategy port is eligible, the class is granted within
    // (step run + 1) x (report run + 1) cycles. An eligible port stays
    // eligible until its grant, because its request is held.
    logic [STARVED_W-1:0] starved_q;
    logic [STARVED_W-1:0] starved_bound;

    assign starved_bound = (STARVED_W'(step_limit) + 1'b1) * (STARVED_W'(run_limit) + 1'b1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        starved_q <= '0;
      end else if (!strategy_eligible || arbiter_strategy_grant != '0) begin
        starved_q <= '0;
      end else begin
        starved_q <= starved_q + 1'b1;
      end
    end

    assert property (@(posedge clk) !rst_n || !strategy_eligible || starved_q < starved_bound);

    cover property (@(posedge clk) rst_n && csr_arbiter_report_run == 8'(MAX_REPORT_RUN) &&
                    csr_arbiter_step_run == 8'(MAX_STEP_RUN) && arbiter_strategy_grant != '0 &&
                    starved_q == starved_bound - 1'b1);

    cover property (@(posedge clk) rst_n && csr_arbiter_step_run == 8'(MAX_STEP_RUN) &&
                    arbiter_strategy_grant != '0 && mass_cancel_arbiter_request &&
                    8'(step_streak_q) == step_limit);
  end

endmodule
