// Venues that can take a step now, from free credits and cancels in stages 0 to 21.
module wptr_mass_cancel_credit
  import wptr_pkg::*;
  import wptr_mass_cancel_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            arbiter_sequencer_valid_s0,
    input  source_t                         arbiter_sequencer_source_s0,
    input  header_t                         arbiter_sequencer_header_s0,
    input  credit_count_t [VENUE_PORTS-1:0] egress_mass_cancel_credit_free,
    output venue_set_t                      credit_step_ok,
    output venue_set_t                      credit_empty
);

  typedef logic [CANCEL_COUNT_W-1:0] cancel_count_t;

  typedef struct packed {
    logic   valid;
    venue_t venue;
  } cancel_entry_t;

  // STAGE 0
  cancel_entry_t cancel_s0;
  logic strategy_s0;

  assign strategy_s0 = arbiter_sequencer_source_s0 < SOURCE_REPORT_BASE;
  assign cancel_s0.valid = arbiter_sequencer_valid_s0 &&
      ((strategy_s0 && arbiter_sequencer_header_s0.record_type == TYPE_CANCEL) ||
       arbiter_sequencer_source_s0 == SOURCE_MASS_CANCEL);
  assign cancel_s0.venue = arbiter_sequencer_header_s0.venue;

  // STAGES 1 TO 21
  logic [CANCEL_LINE_DEPTH-1:0] line_valid_q;
  venue_t line_venue_q[CANCEL_LINE_DEPTH];
  cancel_count_t count_q[VENUE_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      for (int venue = 0; venue < VENUE_PORTS; venue++) begin
        count_q[venue] <= '0;
      end
    end else begin
      line_valid_q <= {line_valid_q[CANCEL_LINE_DEPTH-2:0], cancel_s0.valid};
      for (int venue = 0; venue < VENUE_PORTS; venue++) begin
        count_q[venue] <= count_q[venue]
            + cancel_count_t'(cancel_s0.valid && cancel_s0.venue == venue_t'(venue))
            - cancel_count_t'(line_valid_q[CANCEL_LINE_DEPTH-1] &&
                              line_venue_q[CANCEL_LINE_DEPTH-1] == venue_t'(venue));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_s0.valid) begin
      line_venue_q[0] <= cancel_s0.venue;
    end
    for (int stage = 1; stage < CANCEL_LINE_DEPTH; stage++) begin
      if (line_valid_q[stage-1]) begin
        line_venue_q[stage] <= line_venue_q[stage-1];
      end
    end
  end

  // RESERVATION
  // A step may ask while min(F, 4) - A >= 1.
  for (genvar venue = 0; venue < VENUE_PORTS; venue++) begin : g_venue
    cancel_count_t ahead;
    assign ahead = count_q[venue] + cancel_count_t'(cancel_s0.valid &&
                                                    cancel_s0.venue == venue_t'(venue));
    assign credit_step_ok[venue] = ahead < cancel_count_t'(EGRESS_CANCEL_RESERVE) &&
        egress_mass_cancel_credit_free[venue] > CREDIT_W'(ahead);
    assign credit_empty[venue] = egress_mass_cancel_credit_free[venue] == '0;
  end

  logic unused_header_bits;
  assign unused_header_bits = ^{
    arbiter_sequencer_header_s0.reserved_63,
    arbiter_sequencer_header_s0.account,
    arbiter_sequencer_header_s0.instrument,
    arbiter_sequencer_header_s0.reserved_31,
    arbiter_sequencer_header_s0.reserved_23,
    arbiter_sequencer_header_s0.session,
    arbiter_sequencer_header_s0.reserved_15,
    arbiter_sequencer_header_s0.side
  };

endmodule
