// Mass-cancel and cancel-on-disconnect walker over the session lists.
module wptr_mass_cancel
  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
  import wptr_mass_cancel_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic                               [STRATEGY_PORTS-1:0] strategy_link_up,
    input  logic                                                    csr_mass_cancel_request,
    input  wptr_csr_pkg::mass_cancel_command_t                      csr_mass_cancel_command,
    output logic                                                    mass_cancel_csr_ready,
    output logic                                                    mass_cancel_csr_busy,
    output logic                                                    mass_cancel_csr_done,

    // Steps
    output logic        mass_cancel_arbiter_request,
    output session_t    mass_cancel_arbiter_session,
    output slot_t       mass_cancel_arbiter_slot,
    output generation_t mass_cancel_arbiter_generation,
    output venue_t      mass_cancel_arbiter_venue,
    input  logic        arbiter_mass_cancel_grant,
    output logic        mass_cancel_arbiter_hold,

    // Pipeline views
    input logic                            arbiter_sequencer_valid_s0,
    input source_t                         arbiter_sequencer_source_s0,
    input header_t                         arbiter_sequencer_header_s0,
    input logic                            sequencer_mass_cancel_bank,
    input credit_count_t [VENUE_PORTS-1:0] egress_mass_cancel_credit_free,
    input decided_t                        decision_mass_cancel_decided_s22,
    input load_write_t                     bank_load_write,

    // Session lists
    output walker_read_t  walker_links_read_l0,
    input  logic          links_walker_read_ready,
    input  links_result_t links_walker_result_l4,
    input  links_heads_t  links_walker_head,
    input  links_remove_t links_walker_remove_l4
);

  typedef logic [PLACES-1:0] place_set_t;
  typedef logic [$clog2(SHORT_CREDIT_LIMIT)-1:0] short_count_t;
  typedef logic [READ_AGE_W-1:0] read_age_t;
  typedef logic [STEP_COUNT_W-1:0] step_count_t;

  localparam venue_set_t ALL_VENUES = '1;

  // CREDIT AND FLAGS
  venue_set_t credit_step_ok;
  venue_set_t credit_empty;

  wptr_mass_cancel_credit u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .arbiter_sequencer_valid_s0(arbiter_sequencer_valid_s0),
      .arbiter_sequencer_source_s0(arbiter_sequencer_source_s0),
      .arbiter_sequencer_header_s0(arbiter_sequencer_header_s0),
      .egress_mass_cancel_credit_free(egress_mass_cancel_credit_free),
      .credit_step_ok(credit_step_ok),
      .credit_empty(credit_empty)
  );

  next_link_t visit_link_q;
  logic visit_cancel_on_disconnect;

  wptr_mass_cancel_flags u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .bank_load_write(bank_load_write),
      .read_bank(sequencer_mass_cancel_bank),
      .read_account(visit_link_q.account),
      .read_cancel_on_disconnect(visit_cancel_on_disconnect)
  );

  // NEW REQUESTS
  // A cancel reject applied while its session is down raises the disconnect again.
  logic [STRATEGY_PORTS-1:0] link_q;
  logic [STRATEGY_PORTS-1:0] disconnect_event;
  logic [STRATEGY_PORTS-1:0] host_event;
  place_set_t place_event;
  txn_t decided_txn;
  logic reject_applied;

  assign decided_txn = decision_mass_cancel_decided_s22.txn;
  assign reject_applied = decided_txn.valid && decided_txn.source >= SOURCE_REPORT_BASE &&
      decided_txn.source < SOURCE_MASS_CANCEL && decided_txn.record_type == TYPE_CANCEL_REJECT &&
      decision_mass_cancel_decided_s22.outcome == 8'(REASON_NONE);

  always_comb begin
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      disconnect_event[session] = (link_q[session] && !strategy_link_up[session]) ||
          (reject_applied && !strategy_link_up[session] &&
           decision_mass_cancel_decided_s22.order_session == session_t'(session));
      host_event[session] = csr_mass_cancel_request &&
          ((csr_mass_cancel_command.all_sessions && csr_mass_cancel_command.account_filter) ||
           csr_mass_cancel_command.session == session_t'(session));
      place_event[2*session] = disconnect_event[session];
      place_event[2*session+1] = host_event[session];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
    end else begin
      link_q <= strategy_link_up;
    end
  end

  // CAPTURE LINE
  place_set_t capture_q[CAPTURE_DEPTH];
  place_set_t capture_pending_next;
  place_set_t load;

  assign load = capture_q[CAPTURE_DEPTH-1];

  always_comb begin
    capture_pending_next = place_event;
    for (int stage = 0; stage < CAPTURE_DEPTH - 1; stage++) begin
      capture_pending_next = capture_pending_next | capture_q[stage];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CAPTURE_DEPTH; stage++) begin
        capture_q[stage] <= '0;
      end
    end else begin
      capture_q[0] <= place_event;
      for (int stage = 1; stage < CAPTURE_DEPTH; stage++) begin
        capture_q[stage] <= capture_q[stage-1];
      end
    end
  end

  // HOST COMMAND
  logic host_active_q;
  logic host_filter_q;
  account_t host_account_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_filter_q <= 1'b0;
    end else if (csr_mass_cancel_request) begin
      host_filter_q <= csr_mass_cancel_command.account_filter;
    end
  end

  always_ff @(posedge clk) begin
    if (csr_mass_cancel_request) begin
      host_account_q <= csr_mass_cancel_command.account;
    end
  end

  // PLACES
  place_set_t place_valid_q;
  next_link_t place_boundary_q[PLACES];
  venue_set_t place_venue_set_q[PLACES];
  place_set_t place_retry_q;
  place_set_t place_merged_q;

  next_link_t place_boundary[PLACES];  // with this cycle's remove applied
  place_set_t place_eligible;

  // The order a link names has just been taken out of its list.
  function automatic logic removed(input logic list_end, input slot_t slot,
                                   input generation_t generation);
    return links_walker_remove_l4.valid && !list_end && slot == links_walker_remove_l4.slot &&
        generation == links_walker_remove_l4.generation;
  endfunction

  always_comb begin
    for (int place = 0; place < PLACES; place++) begin
      place_boundary[place] = place_boundary_q[place];
      if (removed(
              place_boundary_q[place].list_end,
              place_boundary_q[place].slot,
              place_boundary_q[place].generation
          )) begin
        place_boundary[place] = links_walker_remove_l4.link;
      end
      place_eligible[place] = place_valid_q[place] &&
          (!place_retry_q[place] || (place_venue_set_q[place] & credit_step_ok) != '0);
    end
  end

  // WALK
  logic walk_active_q;
  place_t walk_place_q;
  venue_set_t walk_venue_set_q;
  venue_set_t walk_retry_set_q;
  logic walk_list_done_q;
  step_count_t step_count_q;
  place_t search_q;

  logic walk_host;
  session_t walk_session;
  logic walk_end;
  logic walk_start;
  place_t walk_start_place;
  logic step_leaves_s22;

  assign walk_host = walk_place_q[0];
  assign walk_session = place_session(walk_place_q);
  assign step_leaves_s22 = decided_txn.valid && decided_txn.source == SOURCE_MASS_CANCEL;
  assign walk_end = walk_active_q && walk_list_done_q && step_count_q == '0;

  always_comb begin
    walk_start = 1'b0;
    walk_start_place = search_q;
    for (int offset = PLACES; offset >= 1; offset--) begin
      place_t place;
      place = search_q + place_t'(offset);
      if (place_eligible[place]) begin
        walk_start = !walk_active_q;
        walk_start_place = place;
      end
    end
  end

  // VISIT
  logic visit_active_q;
  logic visit_step_done_q;
  logic visit_next_known_q;
  next_link_t visit_next_q;
  logic read_pending_q;
  read_age_t read_age_q;
  logic [LINKS_RESULT_LATENCY-1:0] read_line_q;  // bit n: a wanted read taken n + 1 cycles ago
  short_count_t short_count_q;

  logic visit_pass_over;
  logic visit_credit_ok;
  logic visit_skip;
  logic visit_step_done;
  logic read_taken;
  logic result_wanted;
  logic visit_removed;
  logic visit_next_known;
  next_link_t visit_next;
  logic visit_end;

  assign visit_credit_ok = credit_step_ok[visit_link_q.venue];

  always_comb begin
    visit_pass_over = !walk_venue_set_q[visit_link_q.venue] ||
        (walk_host && host_filter_q && visit_link_q.account != host_account_q) ||
        (!walk_host && !visit_cancel_on_disconnect);
    visit_skip = !visit_pass_over && !visit_credit_ok &&
        (credit_empty[visit_link_q.venue] ||
         short_count_q == short_count_t'(SHORT_CREDIT_LIMIT - 1));
  end

  assign mass_cancel_arbiter_request = visit_active_q && !visit_step_done_q && !visit_pass_over &&
      visit_credit_ok;
  assign mass_cancel_arbiter_session = walk_session;
  assign mass_cancel_arbiter_slot = visit_link_q.slot;
  assign mass_cancel_arbiter_generation = visit_link_q.generation;
  assign mass_cancel_arbiter_venue = visit_link_q.venue;

  assign visit_step_done = visit_step_done_q ||
      (visit_active_q && (visit_pass_over || visit_skip || arbiter_mass_cancel_grant));

  // Next link: from the read, from a remove of the visited order, then moved
  // on by a remove of the order it names.
  assign walker_links_read_l0.valid = visit_active_q && read_pending_q;
  assign walker_links_read_l0.slot = visit_link_q.slot;
  assign read_taken = walker_links_read_l0.valid && links_walker_read_ready;
  assign mass_cancel_arbiter_hold = read_pending_q && visit_active_q &&
      read_age_q == read_age_t'(READ_HOLD_AGE);
  assign result_wanted = links_walker_result_l4.valid && read_line_q[LINKS_RESULT_LATENCY-1];
  assign visit_removed = visit_active_q && !visit_next_known_q && removed(
      visit_link_q.list_end, visit_link_q.slot, visit_link_q.generation
  );

  always_comb begin
    visit_next_known = visit_next_known_q;
    visit_next = visit_next_q;
    if (visit_active_q && !visit_next_known_q) begin
      if (visit_removed) begin
        visit_next_known = 1'b1;
        visit_next = links_walker_remove_l4.link;
      end else if (result_wanted) begin
        visit_next_known = 1'b1;
        visit_next = links_walker_result_l4.word.link;
      end
    end else if (removed(visit_next_q.list_end, visit_next_q.slot, visit_next_q.generation)) begin
      visit_next = links_walker_remove_l4.link;
    end
  end

  assign visit_end = visit_active_q && visit_step_done && visit_next_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_active_q <= 1'b0;
      visit_step_done_q <= 1'b0;
      visit_next_known_q <= 1'b0;
      read_pending_q <= 1'b0;
      read_age_q <= '0;
      read_line_q <= '0;
      short_count_q <= '0;
    end else begin
      read_line_q <= {read_line_q[LINKS_RESULT_LATENCY-2:0], read_taken};
      if (visit_removed) begin
        read_line_q <= '0;
      end

      if (walk_start || (visit_end && !visit_next.list_end)) begin
        visit_active_q <= 1'b1;
        visit_step_done_q <= 1'b0;
        visit_next_known_q <= 1'b0;
        read_pending_q <= 1'b1;
        read_age_q <= '0;
        short_count_q <= '0;
      end else begin
        if (visit_end) begin
          visit_active_q <= 1'b0;
        end
        visit_step_done_q  <= visit_step_done;
        visit_next_known_q <= visit_next_known;
        if (read_taken || visit_removed) begin
          read_pending_q <= 1'b0;
        end
        if (read_pending_q && read_age_q != '1) begin
          read_age_q <= read_age_q + 1'b1;
        end
        if (visit_active_q && !visit_step_done_q && !visit_pass_over && !visit_credit_ok) begin
          short_count_q <= short_count_q + 1'b1;
        end
      end

      // A walk from an empty boundary visits nothing.
      if (walk_start && place_boundary[walk_start_place].list_end) begin
        visit_active_q <= 1'b0;
      end
    end
  end

  // The next link is read only while it is known, so it loads only then.
  always_ff @(posedge clk) begin
    if (walk_start || (visit_end && !visit_next.list_end)) begin
      visit_link_q <= walk_start ? place_boundary[walk_start_place] : visit_next;
    end else if (visit_next_known) begin
      visit_next_q <= visit_next;
    end
  end

  // WALK STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_place_q <= '0;
      walk_venue_set_q <= '0;
      walk_retry_set_q <= '0;
      walk_list_done_q <= 1'b0;
      step_count_q <= '0;
      search_q <= place_t'(PLACES - 1);
    end else begin
      step_count_q <= step_count_q + step_count_t'(arbiter_mass_cancel_grant)
          - step_count_t'(step_leaves_s22);

      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_place_q <= walk_start_place;
        walk_venue_set_q <= place_venue_set_q[walk_start_place];
        walk_retry_set_q <= '0;
        walk_list_done_q <= place_boundary[walk_start_place].list_end;
        search_q <= walk_start_place;
      end else begin
        if (walk_end) begin
          walk_active_q <= 1'b0;
        end
        if (visit_active_q && !visit_step_done_q && visit_skip) begin
          walk_retry_set_q[visit_link_q.venue] <= 1'b1;
        end
        if (visit_end && visit_next.list_end) begin
          walk_list_done_q <= 1'b1;
        end
      end
    end
  end

  // PLACE UPDATE
  // A load while the place is walked marks it merged, and the walk goes on.
  place_set_t place_valid_next;

  always_comb begin
    place_valid_next = place_valid_q | load;
    if (walk_end && !load[walk_place_q] && !place_merged_q[walk_place_q] &&
        walk_retry_set_q == '0) begin
      place_valid_next[walk_place_q] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q  <= '0;
      place_retry_q  <= '0;
      place_merged_q <= '0;
      for (int place = 0; place < PLACES; place++) begin
        place_boundary_q[place]  <= '{list_end: 1'b1, default: '0};
        place_venue_set_q[place] <= '0;
      end
    end else begin
      place_valid_q <= place_valid_next;
      for (int place = 0; place < PLACES; place++) begin
        place_boundary_q[place] <= place_boundary[place];
        if (walk_end && walk_place_q == place_t'(place)) begin
          place_merged_q[place] <= 1'b0;
          if (place_merged_q[place] || load[place]) begin
            place_venue_set_q[place] <= ALL_VENUES;
            place_retry_q[place] <= 1'b0;
          end else begin
            place_venue_set_q[place] <= walk_retry_set_q;
            place_retry_q[place] <= 1'b1;
          end
        end else if (load[place]) begin
          if (walk_active_q && walk_place_q == place_t'(place)) begin
            place_merged_q[place] <= 1'b1;
          end else begin
            place_venue_set_q[place] <= ALL_VENUES;
            place_retry_q[place] <= 1'b0;
          end
        end
        if (load[place]) begin
          place_boundary_q[place] <= links_walker_head[place_session(place_t'(place))];
        end
      end
    end
  end

  // STATUS
  // Busy covers requests still in their capture line.
  logic busy_q;
  logic busy_next;
  logic host_pending_next;

  always_comb begin
    busy_next = capture_pending_next != '0 || place_valid_next != '0;
    host_pending_next = 1'b0;
    for (int session = 0; session < STRATEGY_PORTS; session++) begin
      host_pending_next = host_pending_next || capture_pending_next[2*session+1] ||
          place_valid_next[2*session+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      host_active_q <= 1'b0;
    end else begin
      busy_q <= busy_next;
      host_active_q <= host_pending_next;
    end
  end

  assign mass_cancel_csr_busy  = busy_q;
  assign mass_cancel_csr_done  = busy_q && !busy_next;
  assign mass_cancel_csr_ready = !host_active_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    links_walker_remove_l4.session,
    links_walker_result_l4.word.own_generation,
    decision_mass_cancel_decided_s22.accept,
    decision_mass_cancel_decided_s22.handle,
    decision_mass_cancel_decided_s22.send_venue,
    decision_mass_cancel_decided_s22.send_response,
    decision_mass_cancel_decided_s22.venue_type,
    decision_mass_cancel_decided_s22.order_side,
    decision_mass_cancel_decided_s22.order_venue,
    decision_mass_cancel_decided_s22.order_instrument,
    decision_mass_cancel_decided_s22.order_account,
    decision_mass_cancel_decided_s22.order_client_id,
    decided_txn.malformed,
    decided_txn.session,
    decided_txn.report_venue,
    decided_txn.side,
    decided_txn.venue,
    decided_txn.instrument,
    decided_txn.account,
    decided_txn.client_order_id,
    decided_txn.price,
    decided_txn.quantity,
    decided_txn.tag,
    decided_txn.handle,
    decided_txn.sequence_number,
    decided_txn.cycle,
    decided_txn.ptp,
    decided_txn.bank,
    decided_txn.index_bucket0,
    decided_txn.index_bucket1,
    decided_txn.position_bucket0,
    decided_txn.position_bucket1
  };

endmodule
