// Formal harness for wptr_mass_cancel: one host request on one session ends within a bound.
module wptr_mass_cancel_formal
  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
  import wptr_mass_cancel_pkg::*;
#(
    parameter  int unsigned GRANT_WAIT = 2,         // cycles a step request may wait for its grant
    parameter  int unsigned END_BOUND  = 34,        // request to the fall of busy
    localparam int unsigned STEP_DELAY = STAGE_F1,
    localparam int unsigned WAIT_W     = 4,
    localparam int unsigned ELAPSED_W  = 7
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               csr_mass_cancel_request,
    input wptr_csr_pkg::mass_cancel_command_t csr_mass_cancel_command,
    input logic                               arbiter_mass_cancel_grant,
    input links_heads_t                       links_walker_head,
    input logic                               links_walker_read_ready
);

  logic mass_cancel_csr_ready;
  logic mass_cancel_csr_busy;
  logic mass_cancel_csr_done;
  logic mass_cancel_arbiter_request;
  session_t mass_cancel_arbiter_session;
  slot_t mass_cancel_arbiter_slot;
  generation_t mass_cancel_arbiter_generation;
  venue_t mass_cancel_arbiter_venue;
  logic mass_cancel_arbiter_hold;
  walker_read_t walker_links_read_l0;
  links_result_t links_walker_result_l4;
  header_t step_header_s0;
  decided_t decided_s22;
  credit_count_t [VENUE_PORTS-1:0] credit_free;

  // ENVIRONMENT
  // Every venue has all its credits. Each session list holds at most one
  // order, so a read returns the end of the list after the links latency.
  // A granted step is sequenced at once and leaves stage 22 after the
  // pipeline delay.
  logic [LINKS_RESULT_LATENCY-1:0] read_line_q;
  logic [STEP_DELAY-1:0] step_line_q;

  always_comb begin
    step_header_s0 = '0;
    step_header_s0.venue = mass_cancel_arbiter_venue;
    decided_s22 = '0;
    decided_s22.txn.valid = step_line_q[STEP_DELAY-1];
    decided_s22.txn.source = SOURCE_MASS_CANCEL;
    links_walker_result_l4 = '0;
    links_walker_result_l4.valid = read_line_q[LINKS_RESULT_LATENCY-1];
    links_walker_result_l4.word.link.list_end = 1'b1;
    for (int venue = 0; venue < VENUE_PORTS; venue++) begin
      credit_free[venue] = CREDIT_W'(EGRESS_RECORDS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_line_q <= '0;
      step_line_q <= '0;
    end else begin
      read_line_q <= {
        read_line_q[LINKS_RESULT_LATENCY-2:0], walker_links_read_l0.valid && links_walker_read_ready
      };
      step_line_q <= {step_line_q[STEP_DELAY-2:0], arbiter_mass_cancel_grant};
    end
  end

  wptr_mass_cancel u_mass_cancel (
      .clk(clk),
      .rst_n(rst_n),
      .strategy_link_up('1),
      .csr_mass_cancel_request(csr_mass_cancel_request),
      .csr_mass_cancel_command(csr_mass_cancel_command),
      .mass_cancel_csr_ready(mass_cancel_csr_ready),
      .mass_cancel_csr_busy(mass_cancel_csr_busy),
      .mass_cancel_csr_done(mass_cancel_csr_done),
      .mass_cancel_arbiter_request(mass_cancel_arbiter_request),
      .mass_cancel_arbiter_session(mass_cancel_arbiter_session),
      .mass_cancel_arbiter_slot(mass_cancel_arbiter_slot),
      .mass_cancel_arbiter_generation(mass_cancel_arbiter_generation),
      .mass_cancel_arbiter_venue(mass_cancel_arbiter_venue),
      .arbiter_mass_cancel_grant(arbiter_mass_cancel_grant),
      .mass_cancel_arbiter_hold(mass_cancel_arbiter_hold),
      .arbiter_sequencer_valid_s0(arbiter_mass_cancel_grant),
      .arbiter_sequencer_source_s0(SOURCE_MASS_CANCEL),
      .arbiter_sequencer_header_s0(step_header_s0),
      .sequencer_mass_cancel_bank(1'b0),
      .egress_mass_cancel_credit_free(credit_free),
      .decision_mass_cancel_decided_s22(decided_s22),
      .bank_load_write('0),
      .walker_links_read_l0(walker_links_read_l0),
      .links_walker_read_ready(links_walker_read_ready),
      .links_walker_result_l4(links_walker_result_l4),
      .links_walker_head(links_walker_head),
      .links_walker_remove_l4('0)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // HOST AND ARBITER
  // One command for one session, sent when the unit is ready. A step
  // request is granted within GRANT_WAIT cycles and a list read is taken at
  // once, which bounds the walk.
  logic request_seen_q;
  logic [WAIT_W-1:0] grant_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen_q <= 1'b0;
      grant_wait_q   <= '0;
    end else begin
      request_seen_q <= request_seen_q || csr_mass_cancel_request;
      grant_wait_q <= mass_cancel_arbiter_request && !arbiter_mass_cancel_grant ?
          grant_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!csr_mass_cancel_request || (!request_seen_q && mass_cancel_csr_ready &&
                                           !csr_mass_cancel_command.all_sessions));
      assume (!arbiter_mass_cancel_grant || mass_cancel_arbiter_request);
      assume (!mass_cancel_arbiter_request || grant_wait_q < WAIT_W'(GRANT_WAIT) ||
              arbiter_mass_cancel_grant);
      assume (links_walker_read_ready);
    end
  end

  // The list heads do not change during the walk
  links_heads_t head_q;

  always_ff @(posedge clk) begin
    head_q <= links_walker_head;
  end

  always_comb begin
    if (started_q) begin
      assume (links_walker_head == head_q);
    end
  end

  // BOUND
  // The unit holds still from reset until the one request, so a request in
  // the first cycles stands for a request at any time, and a bounded check
  // a few cycles deeper than END_BOUND covers it.
  logic [ELAPSED_W-1:0] elapsed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
    end else if ((request_seen_q || csr_mass_cancel_request) && elapsed_q != '1) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  assert property (@(posedge clk) !rst_n || !(mass_cancel_csr_busy &&
                   elapsed_q >= ELAPSED_W'(END_BOUND)));

  // REACHABILITY
  logic step_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen_q <= 1'b0;
    end else if (arbiter_mass_cancel_grant) begin
      step_seen_q <= 1'b1;
    end
  end

  cover property (@(posedge clk) rst_n && mass_cancel_csr_done && request_seen_q && !step_seen_q);

  cover property (@(posedge clk) rst_n && mass_cancel_csr_done && step_seen_q);

endmodule
