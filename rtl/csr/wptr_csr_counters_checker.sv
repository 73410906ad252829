// Assertions for wptr_csr_counters.
module wptr_csr_counters_checker
  import wptr_csr_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     counter_clear,
    input logic [EVENT_COUNTERS-1:0]                counter_clear_select,
    input logic [EVENT_COUNTERS-1:0]                events_s23,
    input logic [      COUNTERS-1:0][COUNTER_W-1:0] counter_value
);

  // CLASSES
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        events_s23[COUNTER_NEW_ACCEPTED],
        events_s23[COUNTER_REPLACE_ACCEPTED],
        events_s23[COUNTER_CANCEL_ACCEPTED],
        events_s23[COUNTER_STRATEGY_REJECTED],
        events_s23[COUNTER_REPORT_APPLIED],
        events_s23[COUNTER_REPORT_DISCARDED],
        events_s23[COUNTER_MASS_CANCEL_STEP]
      }
  ))
  else $error("one transaction counted in two classes");

  assert property (@(posedge clk) disable iff (!rst_n)
      |events_s23 |-> events_s23[COUNTER_SEQUENCED])
  else $error("transaction counted but not as sequenced");

  assert property (@(posedge clk) disable iff (!rst_n)
      events_s23[COUNTER_OVERFILL] |-> events_s23[COUNTER_REPORT_APPLIED])
  else $error("overfill not counted as an applied report");

  assert property (@(posedge clk) disable iff (!rst_n)
      events_s23[COUNTER_VENUE_BUSY] |-> events_s23[COUNTER_STRATEGY_REJECTED])
  else $error("venue busy not counted as a rejected strategy record");

  // STEPS
  for (genvar counter = 0; counter < EVENT_COUNTERS; counter++) begin : g_step
    assert property (@(posedge clk) disable iff (!rst_n) ##1 counter_value[counter] == ($past(
        counter_clear && counter_clear_select[counter]
    ) ? '0 : $past(
        counter_value[counter]
    )) + COUNTER_W'($past(
        events_s23[counter]
    )))
    else $error("counter %0d moved by other than its event or a clear", counter);
  end

endmodule

bind wptr_csr_counters wptr_csr_counters_checker u_wptr_csr_counters_checker (
    .clk(clk),
    .rst_n(rst_n),
    .counter_clear(counter_clear),
    .counter_clear_select(counter_clear_select),
    .events_s23(events_s23),
    .counter_value(counter_value)
);
