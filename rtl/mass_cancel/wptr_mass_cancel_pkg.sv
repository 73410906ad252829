// Sizes and request places of the mass-cancel unit.
package wptr_mass_cancel_pkg;

  import wptr_pkg::*;

  // Places in search order: disconnect of session 0, host request of session 0, ...
  localparam int unsigned PLACES = 2 * STRATEGY_PORTS;
  localparam int unsigned PLACE_W = $clog2(PLACES);

  localparam int unsigned CAPTURE_DEPTH = 6;  // boundary load in cycle c + 6
  localparam int unsigned SHORT_CREDIT_LIMIT = 24;
  localparam int unsigned READ_HOLD_AGE = 8;
  localparam int unsigned READ_AGE_W = 6;
  localparam int unsigned STEP_COUNT_W = 6;  // granted steps not yet past stage 22
  localparam int unsigned CANCEL_LINE_DEPTH = STAGE_D;  // stages 1 to 21
  localparam int unsigned CANCEL_COUNT_W = $clog2(CANCEL_LINE_DEPTH + 2);
  localparam int unsigned CREDIT_W = $clog2(EGRESS_RECORDS + 1);

  typedef logic [PLACE_W-1:0] place_t;
  typedef logic [CREDIT_W-1:0] credit_count_t;
  typedef logic [VENUE_PORTS-1:0] venue_set_t;

  function automatic session_t place_session(input place_t place);
    return session_t'(place >> 1);
  endfunction

endpackage
