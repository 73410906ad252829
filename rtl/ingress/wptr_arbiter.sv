// Transaction arbiter over report ports, internal requests and strategy ports.
module wptr_arbiter
  import wptr_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [   VENUE_PORTS-1:0]               report_arbiter_request,
    input  logic        [   VENUE_PORTS-1:0][RECORD_W-1:0] report_arbiter_record,
    input  logic        [   VENUE_PORTS-1:0]               report_arbiter_malformed,
    output logic        [   VENUE_PORTS-1:0]               arbiter_report_grant,
    input  logic        [STRATEGY_PORTS-1:0]               strategy_arbiter_request,
    input  logic        [STRATEGY_PORTS-1:0][RECORD_W-1:0] strategy_arbiter_record,
    input  logic        [STRATEGY_PORTS-1:0]               strategy_arbiter_malformed,
    output logic        [STRATEGY_PORTS-1:0]               arbiter_strategy_grant,
    input  logic                                           mass_cancel_arbiter_request,
    input  session_t                                       mass_cancel_arbiter_session,
    input  slot_t                                          mass_cancel_arbiter_slot,
    input  generation_t                                    mass_cancel_arbiter_generation,
    input  venue_t                                         mass_cancel_arbiter_venue,
    input  logic                                           mass_cancel_arbiter_hold,
    output logic                                           arbiter_mass_cancel_grant,
    input  logic                                           csr_arbiter_query_request,
    input  account_t                                       csr_arbiter_query_account,
    input  instrument_t                                    csr_arbiter_query_instrument,
    output logic                                           arbiter_csr_query_grant,
    input  logic        [               7:0]               csr_arbiter_report_run,
    input  logic        [               7:0]               csr_arbiter_step_run,
    input  logic                                           sequencer_arbiter_ready,
    output logic                                           arbiter_sequencer_valid_s0,
    output source_t                                        arbiter_sequencer_source_s0,
    output logic        [      RECORD_W-1:0]               arbiter_sequencer_record_s0,
    output logic                                           arbiter_sequencer_malformed_s0
);

  localparam int unsigned RUN_W = 8;
  localparam int unsigned PORT_W = $clog2(STRATEGY_PORTS);

  // ELIGIBILITY
  // A strategy port sits out the two cycles after its own grant.
  logic [STRATEGY_PORTS-1:0] strategy_granted_q1;
  logic [STRATEGY_PORTS-1:0] strategy_granted_q2;
  logic [STRATEGY_PORTS-1:0] strategy_eligible;
  logic strategy_waiting;
  logic strategy_ready;
  logic nonreport_waiting;
  logic nonreport_eligible;

  assign strategy_eligible = strategy_arbiter_request & ~strategy_granted_q1 & ~strategy_granted_q2;
  assign strategy_waiting = strategy_arbiter_request != '0;
  assign strategy_ready = strategy_eligible != '0;
  assign nonreport_waiting = mass_cancel_arbiter_request || csr_arbiter_query_request ||
      strategy_waiting;
  assign nonreport_eligible = mass_cancel_arbiter_request || csr_arbiter_query_request ||
      strategy_ready;

  // REPORT RUN BOUND
  // Report grants are counted while any non-report waits. A strategy port in
  // its cooldown still counts as waiting, so it takes the cut as soon as it is
  // eligible again.
  logic [RUN_W-1:0] report_run_q;
  logic [RUN_W-1:0] report_run_limit;
  logic report_run_spent;

  assign report_run_limit = csr_arbiter_report_run == '0 ? RUN_W'(1) : csr_arbiter_report_run;
  assign report_run_spent = report_run_q >= report_run_limit;

  // STEP RUN BOUND
  // Step grants are counted while a strategy record waits, paused or not. A
  // spent run gives way only to an eligible port, so a step still fills the
  // cycles that a paused port cannot use.
  logic [RUN_W-1:0] step_run_q;
  logic [RUN_W-1:0] step_run_limit;
  logic step_run_spent;
  logic step_allowed;

  assign step_run_limit = csr_arbiter_step_run == '0 ? RUN_W'(1) : csr_arbiter_step_run;
  assign step_run_spent = step_run_q >= step_run_limit;
  assign step_allowed   = mass_cancel_arbiter_request && !(step_run_spent && strategy_ready);

  // CLASS SELECT
  // A held cycle grants no report, and the report run keeps its count.
  logic report_select;
  logic query_select;
  logic step_select;
  logic strategy_select;

  assign report_select = sequencer_arbiter_ready && !mass_cancel_arbiter_hold &&
      report_arbiter_request != '0 && !(nonreport_eligible && report_run_spent);
  assign query_select = sequencer_arbiter_ready && !report_select && csr_arbiter_query_request;
  assign step_select = sequencer_arbiter_ready && !report_select && !csr_arbiter_query_request &&
      step_allowed;
  assign strategy_select = sequencer_arbiter_ready && !report_select &&
      !csr_arbiter_query_request && !step_allowed && strategy_ready;

  // ROUND ROBIN
  logic [VENUE_PORTS-1:0] report_pick;
  logic [STRATEGY_PORTS-1:0] strategy_pick;

  wptr_rr_arbiter #(
      .N(VENUE_PORTS)
  ) u_report_rr (
      .clk(clk),
      .rst_n(rst_n),
      .request(report_arbiter_request),
      .advance(report_select),
      .grant(report_pick)
  );

  wptr_rr_arbiter #(
      .N(STRATEGY_PORTS)
  ) u_strategy_rr (
      .clk(clk),
      .rst_n(rst_n),
      .request(strategy_eligible),
      .advance(strategy_select),
      .grant(strategy_pick)
  );

  assign arbiter_report_grant = report_select ? report_pick : '0;
  assign arbiter_strategy_grant = strategy_select ? strategy_pick : '0;
  assign arbiter_mass_cancel_grant = step_select;
  assign arbiter_csr_query_grant = query_select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strategy_granted_q1 <= '0;
      strategy_granted_q2 <= '0;
      report_run_q <= '0;
      step_run_q <= '0;
    end else begin
      strategy_granted_q1 <= arbiter_strategy_grant;
      strategy_granted_q2 <= strategy_granted_q1;
      if (!nonreport_waiting || step_select || query_select || strategy_select) begin
        report_run_q <= '0;
      end else if (report_select && report_run_q != '1) begin
        report_run_q <= report_run_q + 1'b1;
      end
      if (!strategy_waiting || strategy_select) begin
        step_run_q <= '0;
      end else if (step_select && step_run_q != '1) begin
        step_run_q <= step_run_q + 1'b1;
      end
    end
  end

  // INTERNAL REQUEST RECORDS
  // Steps and queries are put in record form so that the sequencer decodes a
  // single layout. A step carries its session and venue in the header and its
  // slot and generation in beat 1, where a report has its handle.
  report_record_t step_record;
  report_record_t query_record;

  always_comb begin
    step_record = '0;
    step_record.header.record_type = TYPE_MASS_CANCEL;
    step_record.header.session = mass_cancel_arbiter_session;
    step_record.header.venue = mass_cancel_arbiter_venue;
    step_record.handle.slot = mass_cancel_arbiter_slot;
    step_record.handle.generation = mass_cancel_arbiter_generation;

    query_record = '0;
    query_record.header.record_type = TYPE_EXPOSURE_QUERY;
    query_record.header.account = csr_arbiter_query_account;
    query_record.header.instrument = csr_arbiter_query_instrument;
  end

  // GRANTED RECORD
  logic [RECORD_W-1:0] granted_record;
  logic granted_malformed;
  logic [PORT_W-1:0] granted_port;
  source_t granted_source;
  logic grant_any;

  always_comb begin
    granted_record = '0;
    granted_malformed = 1'b0;
    granted_port = '0;
    for (int unsigned port = 0; port < VENUE_PORTS; port++) begin
      if (arbiter_report_grant[port]) begin
        granted_record = granted_record | report_arbiter_record[port];
        granted_malformed = granted_malformed | report_arbiter_malformed[port];
        granted_port = granted_port | PORT_W'(port);
      end
    end
    for (int unsigned port = 0; port < STRATEGY_PORTS; port++) begin
      if (arbiter_strategy_grant[port]) begin
        granted_record = granted_record | strategy_arbiter_record[port];
        granted_malformed = granted_malformed | strategy_arbiter_malformed[port];
        granted_port = granted_port | PORT_W'(port);
      end
    end
    if (step_select) begin
      granted_record = granted_record | RECORD_W'(step_record);
    end
    if (query_select) begin
      granted_record = granted_record | RECORD_W'(query_record);
    end
  end

  always_comb begin
    if (query_select) begin
      granted_source = SOURCE_HOST_QUERY;
    end else if (step_select) begin
      granted_source = SOURCE_MASS_CANCEL;
    end else if (report_select) begin
      granted_source = SOURCE_REPORT_BASE | source_t'(granted_port);
    end else begin
      granted_source = source_t'(granted_port);
    end
  end

  assign grant_any = report_select || step_select || query_select || strategy_select;

  // SEQUENCER REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arbiter_sequencer_valid_s0 <= 1'b0;
    end else begin
      arbiter_sequencer_valid_s0 <= grant_any;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      arbiter_sequencer_source_s0 <= granted_source;
      arbiter_sequencer_record_s0 <= granted_record;
      arbiter_sequencer_malformed_s0 <= granted_malformed;
    end
  end

endmodule
