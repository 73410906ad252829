// Transaction counters, the cycle count and their high-word latches.
module wptr_csr_counters
  import wptr_pkg::*;
  import wptr_csr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          decided_valid_s22,
    input  source_t                       decided_source_s22,
    input  logic     [               7:0] decided_type_s22,
    input  logic     [               7:0] decided_outcome_s22,
    input  cycle_t                        sequencer_csr_cycle_count,
    input  logic                          counter_clear,
    input  logic     [EVENT_COUNTERS-1:0] counter_clear_select,
    input  logic                          read_fire,
    input  address_t                      read_address,
    output logic     [              31:0] counter_read_value
);

  // EVENTS
  // The counted fields are those of the audit record, so the counters agree
  // with the ring.
  logic strategy_s22;
  logic report_s22;
  logic step_s22;
  logic accepted_s22;
  logic overfill_s22;
  logic [EVENT_COUNTERS-1:0] events_s22;
  logic [EVENT_COUNTERS-1:0] events_s23;

  assign strategy_s22 = decided_valid_s22 && decided_source_s22 < SOURCE_REPORT_BASE;
  assign report_s22 = decided_valid_s22 && decided_source_s22 >= SOURCE_REPORT_BASE
      && decided_source_s22 < SOURCE_MASS_CANCEL;
  assign step_s22 = decided_valid_s22 && decided_source_s22 == SOURCE_MASS_CANCEL;
  assign accepted_s22 = decided_outcome_s22 == 8'(REASON_NONE);
  assign overfill_s22 = decided_outcome_s22 == 8'(OUTCOME_OVERFILL);

  always_comb begin
    events_s22 = '0;
    events_s22[COUNTER_SEQUENCED] = decided_valid_s22;
    events_s22[COUNTER_NEW_ACCEPTED] = strategy_s22 && accepted_s22
        && decided_type_s22 == 8'(TYPE_NEW_ORDER);
    events_s22[COUNTER_REPLACE_ACCEPTED] = strategy_s22 && accepted_s22
        && decided_type_s22 == 8'(TYPE_REPLACE);
    events_s22[COUNTER_CANCEL_ACCEPTED] = strategy_s22 && accepted_s22
        && decided_type_s22 == 8'(TYPE_CANCEL);
    events_s22[COUNTER_STRATEGY_REJECTED] = strategy_s22 && !accepted_s22;
    events_s22[COUNTER_REPORT_APPLIED] = report_s22 && (accepted_s22 || overfill_s22);
    events_s22[COUNTER_REPORT_DISCARDED] = report_s22 && !accepted_s22 && !overfill_s22;
    events_s22[COUNTER_OVERFILL] = report_s22 && overfill_s22;
    events_s22[COUNTER_VENUE_BUSY] = strategy_s22 && decided_outcome_s22 == 8'(REASON_VENUE_BUSY);
    events_s22[COUNTER_MASS_CANCEL_STEP] = step_s22;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_s23 <= '0;
    end else begin
      events_s23 <= events_s22;
    end
  end

  // COUNTS
  // An event in the cycle of a clear is counted after it
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_value;

  for (genvar counter = 0; counter < EVENT_COUNTERS; counter++) begin : g_counter
    logic clear_here;
    logic [COUNTER_W-1:0] count_q;

    assign clear_here = counter_clear && counter_clear_select[counter];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (clear_here || events_s23[counter]) begin
        count_q <= (clear_here ? '0 : count_q) + COUNTER_W'(events_s23[counter]);
      end
    end

    assign counter_value[counter] = count_q;
  end

  assign counter_value[COUNTER_CYCLE] = sequencer_csr_cycle_count;

  // HIGH WORD LATCHES
  logic [3:0] read_counter;
  logic [COUNTERS-1:0][31:0] high_q;

  assign read_counter = read_address[6:3];

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_latch
    logic latch_here;

    assign latch_here = read_fire && read_address == ADDRESS_COUNTER + address_t'(8 * counter);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_q[counter] <= '0;
      end else if (latch_here) begin
        high_q[counter] <= counter_value[counter][COUNTER_W-1:32];
      end
    end
  end

  // READ DATA
  always_comb begin
    counter_read_value = '0;
    if (read_counter < 4'(COUNTERS)) begin
      counter_read_value = read_address[2] ? high_q[read_counter] :
          counter_value[read_counter][31:0];
    end
  end

endmodule
