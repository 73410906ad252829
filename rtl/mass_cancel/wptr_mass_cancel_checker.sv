// Assertions on the requests, walks, reads and steps of wptr_mass_cancel.
module wptr_mass_cancel_checker
  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
  import wptr_mass_cancel_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                               [      PLACES-1:0] place_event,
    input logic                               [      PLACES-1:0] load,
    input logic                               [      PLACES-1:0] place_valid_q,
    input logic                                                  walk_active_q,
    input logic                                                  walk_start,
    input logic                                                  walk_end,
    input place_t                                                walk_place_q,
    input logic                                                  walk_list_done_q,
    input logic                               [STEP_COUNT_W-1:0] step_count_q,
    input logic                                                  step_leaves_s22,
    input logic                                                  visit_active_q,
    input logic                                                  visit_end,
    input logic                                                  read_pending_q,
    input logic                               [  READ_AGE_W-1:0] read_age_q,
    input logic                                                  visit_removed,
    input next_link_t                                            visit_link_q,
    input logic                                                  result_wanted,
    input links_result_t                                         links_walker_result_l4,
    input walker_read_t                                          walker_links_read_l0,
    input logic                                                  links_walker_read_ready,
    input logic                                                  mass_cancel_arbiter_request,
    input logic                                                  arbiter_mass_cancel_grant,
    input logic                                                  mass_cancel_arbiter_hold,
    input logic                                                  mass_cancel_csr_busy,
    input logic                                                  mass_cancel_csr_done,
    input logic                                                  mass_cancel_csr_ready,
    input logic                                                  csr_mass_cancel_request,
    input wptr_csr_pkg::mass_cancel_command_t                    csr_mass_cancel_command,
    input venue_set_t                                            credit_step_ok,
    input links_remove_t                                         links_walker_remove_l4
);

  localparam int unsigned READ_BOUND = 32;
  localparam int unsigned DRAIN_BOUND = STAGE_F1 + 2;

  // NO X
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mass_cancel_arbiter_request,
        mass_cancel_arbiter_hold,
        walker_links_read_l0.valid,
        mass_cancel_csr_busy,
        mass_cancel_csr_done,
        mass_cancel_csr_ready
      }
  ))
  else $error("control output unknown");

  assert property (@(posedge clk) disable iff (!rst_n) mass_cancel_arbiter_request |-> !$isunknown(
      visit_link_q
  ))
  else $error("step fields unknown");

  // HOST HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_mass_cancel_request |-> mass_cancel_csr_ready)
  else $error("command accepted while not ready");

  assert property (@(posedge clk) disable iff (!rst_n) csr_mass_cancel_request |->
      !csr_mass_cancel_command.all_sessions || csr_mass_cancel_command.account_filter)
  else $error("all-sessions command without the account filter");

  assert property (@(posedge clk) disable iff (!rst_n) csr_mass_cancel_request |=> !mass_cancel_csr_ready)
  else $error("ready after an accepted command");

  // REQUESTS NEVER LOST
  for (genvar place = 0; place < PLACES; place++) begin : g_place
    assert property (@(posedge clk) disable iff (!rst_n)
        place_event[place] |-> ##(CAPTURE_DEPTH) load[place])
    else $error("request of place %0d did not reach its boundary load", place);

    assert property (@(posedge clk) disable iff (!rst_n) load[place] |=> place_valid_q[place])
    else $error("place %0d not waiting after its load", place);

    assert property (@(posedge clk) disable iff (!rst_n)
        place_valid_q[place] |-> mass_cancel_csr_busy)
    else $error("place %0d waits while not busy", place);

    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        place_valid_q[place]
    ) |-> $past(
        walk_end && walk_place_q == place_t'(place)
    ))
    else $error("place %0d dropped without a walk", place);
  end

  assert property (@(posedge clk) disable iff (!rst_n) place_event != '0 |=> mass_cancel_csr_busy)
  else $error("busy low after a request");

  // BUSY AND DONE
  assert property (@(posedge clk) disable iff (!rst_n)
      mass_cancel_csr_done |-> mass_cancel_csr_busy ##1 !mass_cancel_csr_busy)
  else $error("done without busy falling");

  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_active_q || load != '0) |-> mass_cancel_csr_busy)
  else $error("walk or load while not busy");

  // WALKS
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !walk_active_q)
  else $error("walk started over a walk");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active_q |-> place_valid_q[walk_place_q])
  else $error("walked place not waiting");

  assert property (@(posedge clk) disable iff (!rst_n) visit_active_q |-> walk_active_q)
  else $error("visit outside a walk");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active_q && walk_list_done_q |-> !visit_active_q)
  else $error("visit after the end of the list");

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_list_done_q && walk_active_q |-> ##[0:DRAIN_BOUND] walk_end)
  else $error("walk did not end after its last step");

  // STEPS
  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_mass_cancel_grant |-> mass_cancel_arbiter_request)
  else $error("grant without a step request");

  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_mass_cancel_grant && !visit_end |=> !mass_cancel_arbiter_request)
  else $error("second step of one visit");

  assert property (@(posedge clk) disable iff (!rst_n) step_leaves_s22 |-> step_count_q != '0)
  else $error("step left stage 22 that was never granted");

  // READS
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_links_read_l0.valid && !links_walker_read_ready && !visit_removed && !visit_end |=>
      walker_links_read_l0.valid)
  else $error("read withdrawn before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      visit_active_q && read_pending_q |-> read_age_q < READ_AGE_W'(READ_BOUND))
  else $error("read not taken within %0d cycles", READ_BOUND);

  assert property (@(posedge clk) disable iff (!rst_n)
      mass_cancel_arbiter_hold |=> !mass_cancel_arbiter_hold)
  else $error("hold for more than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      result_wanted |-> links_walker_result_l4.word.own_generation == visit_link_q.generation)
  else $error("walk followed the link of a freed slot %0d", visit_link_q.slot);

  assert property (@(posedge clk) disable iff (!rst_n) visit_end |-> visit_active_q)
  else $error("visit ended while idle");

  // HOST REQUEST BOUND
  // A host request for one session, made while the unit is idle, must end
  // within HOST_END_BOUND cycles when every venue keeps its step credit, no
  // other request arrives, the list holds at most one order, every read is
  // taken at once, every step is granted within STEP_GRANT_WAIT cycles and
  // leaves stage 22 STAGE_F1 cycles after its grant. The bound is checked
  // only while all of these hold.
  localparam int unsigned HOST_END_BOUND = 34;
  localparam int unsigned STEP_GRANT_WAIT = 2;

  logic bound_start;
  logic bound_fair;
  logic bound_active_q;
  logic [STAGE_F1-1:0] grant_line_q;
  int unsigned bound_elapsed_q;
  int unsigned grant_wait_q;

  assign bound_start = csr_mass_cancel_request && !csr_mass_cancel_command.all_sessions &&
      !mass_cancel_csr_busy && step_count_q == '0 &&
      place_event == PLACES'(1) << (2 * int'(csr_mass_cancel_command.session) + 1);
  assign bound_fair = credit_step_ok == '1 && !links_walker_remove_l4.valid &&
      (!walker_links_read_l0.valid || links_walker_read_ready) &&
      (!result_wanted || links_walker_result_l4.word.link.list_end) &&
      step_leaves_s22 == grant_line_q[STAGE_F1-1] &&
      (!mass_cancel_arbiter_request || arbiter_mass_cancel_grant ||
       grant_wait_q < STEP_GRANT_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_active_q <= 1'b0;
      grant_line_q <= '0;
      bound_elapsed_q <= 0;
      grant_wait_q <= 0;
    end else begin
      grant_line_q <= {grant_line_q[STAGE_F1-2:0], arbiter_mass_cancel_grant};
      grant_wait_q <= mass_cancel_arbiter_request && !arbiter_mass_cancel_grant ?
          grant_wait_q + 1 : 0;
      if (bound_start && grant_line_q == '0) begin
        bound_active_q  <= 1'b1;
        bound_elapsed_q <= 1;
      end else if (bound_active_q) begin
        bound_active_q  <= mass_cancel_csr_busy && bound_fair && place_event == '0;
        bound_elapsed_q <= bound_elapsed_q + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      bound_active_q && bound_fair |-> !mass_cancel_csr_busy ||
      bound_elapsed_q < HOST_END_BOUND)
  else $error("host request busy for %0d cycles", bound_elapsed_q);

endmodule

bind wptr_mass_cancel wptr_mass_cancel_checker u_wptr_mass_cancel_checker (
    .clk(clk),
    .rst_n(rst_n),
    .place_event(place_event),
    .load(load),
    .place_valid_q(place_valid_q),
    .walk_active_q(walk_active_q),
    .walk_start(walk_start),
    .walk_end(walk_end),
    .walk_place_q(walk_place_q),
    .walk_list_done_q(walk_list_done_q),
    .step_count_q(step_count_q),
    .step_leaves_s22(step_leaves_s22),
    .visit_active_q(visit_active_q),
    .visit_end(visit_end),
    .read_pending_q(read_pending_q),
    .read_age_q(read_age_q),
    .visit_removed(visit_removed),
    .visit_link_q(visit_link_q),
    .result_wanted(result_wanted),
    .links_walker_result_l4(links_walker_result_l4),
    .walker_links_read_l0(walker_links_read_l0),
    .links_walker_read_ready(links_walker_read_ready),
    .mass_cancel_arbiter_request(mass_cancel_arbiter_request),
    .arbiter_mass_cancel_grant(arbiter_mass_cancel_grant),
    .mass_cancel_arbiter_hold(mass_cancel_arbiter_hold),
    .mass_cancel_csr_busy(mass_cancel_csr_busy),
    .mass_cancel_csr_done(mass_cancel_csr_done),
    .mass_cancel_csr_ready(mass_cancel_csr_ready),
    .csr_mass_cancel_request(csr_mass_cancel_request),
    .csr_mass_cancel_command(csr_mass_cancel_command),
    .credit_step_ok(credit_step_ok),
    .links_walker_remove_l4(links_walker_remove_l4)
);
