// Stage E: order state with reports ahead applied, report validation and the order view.
module wptr_order_resolve
  import wptr_pkg::*;
  import wptr_order_pkg::*;
(
    input  order_track_t    track_s6,
    input  order_creation_t creation_s6,
    input  order_state_t    state_s6,
    input  order_forward_t  forward    [              FORWARD_FIRST:FORWARD_LAST],
    input  order_young_t    young      [FORWARD_FIRST:FORWARD_FIRST+YOUNG_SPAN-1],
    input  order_history_t  history    [              HISTORY_FIRST:HISTORY_LAST],
    input  live_count_t     untouched,
    output order_view_t     view_e,
    output order_late_t     late_e
);

  // Distances from a transaction at E to the entries it checks. An order
  // created 16 cycles ahead is not yet below the untouched mark or in the
  // storage read, so it is already seen as free.
  localparam int unsigned YOUNG_SLOT_LAST = STAGE_STORE_DATA + REPORT_MIN_AGE - 1;
  localparam int unsigned YOUNG_FLAG_FIRST = STAGE_STORE_DATA + STORE_SEEN;
  localparam int unsigned LATE_SETTER = STAGE_STORE_DATA + STORE_SEEN;

  // STORED FLAGS
  // The commit just behind the storage read is not in the read data. Only a
  // setter changes the flags, and reports are forwarded, so its flags are
  // taken from the history.
  order_flags_t stored;

  always_comb begin
    stored.cancel_pending  = state_s6.cancel_pending;
    stored.replace_pending = state_s6.replace_pending;
    stored.pending_price   = state_s6.pending_price;
    stored.pending_total   = state_s6.pending_total;
    stored.extra_notional  = state_s6.extra_notional;
    if (history[LATE_SETTER].slot == track_s6.slot) begin
      if (history[LATE_SETTER].set_cancel) begin
        stored.cancel_pending = 1'b1;
      end
      if (history[LATE_SETTER].set_replace) begin
        stored.replace_pending = 1'b1;
        stored.pending_price   = history[LATE_SETTER].pending_price;
        stored.pending_total   = history[LATE_SETTER].pending_total;
        stored.extra_notional  = history[LATE_SETTER].extra_notional;
      end
    end
  end

  // STATE AS OF THIS TRANSACTION
  order_effect_t current;
  logic clear_cancel;
  logic clear_replace;
  logic touched;
  logic live;
  logic cancel_pending;
  logic replace_pending;
  logic young_slot;
  logic young_cancel;
  logic young_replace;

  always_comb begin
    current.live = state_s6.live;
    current.generation = state_s6.generation;
    current.price = state_s6.price;
    current.total = state_s6.total;
    current.filled = state_s6.filled;
    current.clear_cancel = 1'b0;
    current.clear_replace = 1'b0;
    clear_cancel = 1'b0;
    clear_replace = 1'b0;

    // Oldest first, so the youngest report ahead wins
    for (int stage = FORWARD_LAST; stage >= FORWARD_FIRST; stage--) begin
      if (forward[stage].valid && forward[stage].slot == track_s6.slot) begin
        current = forward[stage].effect;
        clear_cancel = clear_cancel || forward[stage].effect.clear_cancel;
        clear_replace = clear_replace || forward[stage].effect.clear_replace;
      end
    end

    touched = {1'b0, track_s6.slot} < untouched;
    live = touched && current.live;
    cancel_pending = stored.cancel_pending && !clear_cancel;
    replace_pending = stored.replace_pending && !clear_replace;

    young_slot = 1'b0;
    young_cancel = 1'b0;
    young_replace = 1'b0;
    for (int stage = HISTORY_FIRST; stage <= YOUNG_SLOT_LAST; stage++) begin
      if (history[stage].slot == track_s6.slot) begin
        young_slot = young_slot || history[stage].created;
        if (stage >= YOUNG_FLAG_FIRST) begin
          young_cancel  = young_cancel || history[stage].set_cancel;
          young_replace = young_replace || history[stage].set_replace;
        end
      end
    end
  end

  // YOUNG BASE CANDIDATE
  // The youngest window match with the same header, else the youngest match.
  logic young_any;
  // verilator lint_off UNUSEDSIGNAL
  order_young_t young_pick;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    young_any  = |track_s6.young_match;
    young_pick = '0;
    for (int distance = YOUNG_SPAN; distance >= 1; distance--) begin
      if (track_s6.young_match[distance]) begin
        young_pick = young[STAGE_STORE_DATA+distance];
      end
    end
    for (int distance = YOUNG_SPAN; distance >= 1; distance--) begin
      if (track_s6.young_match[distance] && track_s6.young_header[distance]) begin
        young_pick = young[STAGE_STORE_DATA+distance];
      end
    end
  end

  // REPORT VALIDATION
  quantity_t remaining;
  logic handle_base;
  logic echo_mismatch;
  logic [7:0] report_outcome;
  logic report_applied;
  logic report_ends;
  logic report_overfill;

  assign remaining = current.total - current.filled;
  assign handle_base = live && current.generation == track_s6.handle.generation && !young_slot;
  assign echo_mismatch = track_s6.account != creation_s6.account
      || track_s6.instrument != creation_s6.instrument
      || track_s6.report_venue != creation_s6.venue;

  always_comb begin
    report_applied  = 1'b0;
    report_overfill = 1'b0;
    if (track_s6.malformed) begin
      report_outcome = 8'(REASON_MALFORMED);
    end else if (track_s6.handle.epoch != track_s6.epoch) begin
      report_outcome = 8'(OUTCOME_EPOCH_MISMATCH);
    end else if (!handle_base) begin
      report_outcome = 8'(OUTCOME_STALE_HANDLE);
    end else if (echo_mismatch) begin
      report_outcome = 8'(OUTCOME_ECHO_MISMATCH);
    end else if ((track_s6.report.replace_ack || track_s6.report.replace_reject)
                 && !(replace_pending && !young_replace)) begin
      report_outcome = 8'(OUTCOME_UNEXPECTED);
    end else if (track_s6.report.cancel_reject && !(cancel_pending && !young_cancel)) begin
      report_outcome = 8'(OUTCOME_UNEXPECTED);
    end else begin
      report_applied  = 1'b1;
      report_overfill = track_s6.report.fill && track_s6.quantity > remaining;
      report_outcome  = report_overfill ? 8'(OUTCOME_OVERFILL) : 8'(REASON_NONE);
    end

    report_ends = report_applied && (track_s6.report.fill && track_s6.quantity >= remaining
        || track_s6.report.replace_ack && stored.pending_total <= current.filled
        || track_s6.report.canceled || track_s6.report.rejected);
  end

  // Effect forwarded to younger transactions
  order_effect_t report_effect;

  always_comb begin
    logic switch_price;
    switch_price = track_s6.report.replace_ack && !report_ends;
    report_effect = current;
    report_effect.live = !report_ends;
    report_effect.generation = report_ends ? current.generation + 1'b1 : current.generation;
    report_effect.price = switch_price ? stored.pending_price : current.price;
    report_effect.total = switch_price ? stored.pending_total : current.total;
    report_effect.filled = track_s6.report.fill ? current.filled + track_s6.quantity :
        current.filled;
    report_effect.clear_cancel = report_ends || track_s6.report.cancel_reject;
    report_effect.clear_replace = report_ends || track_s6.report.replace_ack
        || track_s6.report.replace_reject;
  end

  // VIEW
  logic lookup;
  logic index_base;
  logic base_from_handle;

  assign lookup = track_s6.kind == CLASS_NEW || track_s6.kind == CLASS_CANCEL
      || track_s6.kind == CLASS_REPLACE;
  assign index_base = lookup && track_s6.index_hit && live
      && current.generation == track_s6.index_generation;
  assign base_from_handle = track_s6.kind == CLASS_STEP && handle_base
      || track_s6.kind == CLASS_REPORT && !track_s6.malformed && handle_base;

  always_comb begin
    view_e = '0;
    if (index_base || base_from_handle) begin
      view_e.base_kind = BASE_INDEX;
      view_e.handle.epoch = creation_s6.epoch;
      view_e.handle.generation = current.generation;
      view_e.handle.slot = track_s6.slot;
      view_e.session = creation_s6.session;
      view_e.side = creation_s6.side;
      view_e.venue = creation_s6.venue;
      view_e.instrument = creation_s6.instrument;
      view_e.account = creation_s6.account;
      view_e.group = creation_s6.group;
      view_e.firm = creation_s6.firm;
      view_e.m9 = creation_s6.m9;
      view_e.client_order_id = creation_s6.client_order_id;
      view_e.price = current.price;
      view_e.total = current.total;
      view_e.filled = current.filled;
      if (replace_pending) begin
        view_e.pending_price = stored.pending_price;
        view_e.pending_total = stored.pending_total;
      end
    end else if (lookup && young_any) begin
      view_e.base_kind = BASE_YOUNG;
      view_e.session = young_pick.session;
      view_e.side = young_pick.side;
      view_e.venue = young_pick.venue;
      view_e.instrument = young_pick.instrument;
      view_e.account = young_pick.account;
      view_e.group = young_pick.group;
      view_e.firm = young_pick.firm;
      view_e.m9 = young_pick.m9;
      view_e.client_order_id = young_pick.client_order_id;
      view_e.price = young_pick.price;
      view_e.total = young_pick.quantity;
    end

    if (track_s6.kind == CLASS_REPORT) begin
      view_e.report_outcome = report_outcome;
      view_e.report_ends = report_ends;
      view_e.report_overfill = report_overfill;
    end
  end

  // FIELDS FOR LATER STAGES
  always_comb begin
    late_e = '0;
    late_e.valid = track_s6.valid;
    late_e.kind = track_s6.kind;
    late_e.report = track_s6.report;
    late_e.session = track_s6.session;
    late_e.side = track_s6.side;
    late_e.venue = track_s6.venue;
    late_e.instrument = track_s6.instrument;
    late_e.account = track_s6.account;
    late_e.client_order_id = track_s6.client_order_id;
    late_e.price = track_s6.price;
    late_e.quantity = track_s6.quantity;
    late_e.handle = track_s6.handle;
    late_e.epoch = track_s6.epoch;
    late_e.bucket0 = track_s6.bucket0;
    late_e.bucket1 = track_s6.bucket1;
    late_e.young_match = track_s6.young_match;
    late_e.young_header = track_s6.young_header;
    late_e.slot = track_s6.slot;

    late_e.report_applied = track_s6.kind == CLASS_REPORT && report_applied;
    late_e.report_ends = view_e.report_ends;
    late_e.view_handle = view_e.handle;
    late_e.base_live = index_base || base_from_handle;
    late_e.base_mismatch = track_s6.kind == CLASS_STEP ?
        creation_s6.session != track_s6.session :
        creation_s6.account != track_s6.account || creation_s6.instrument != track_s6.instrument
        || creation_s6.side != track_s6.side || creation_s6.venue != track_s6.venue;
    late_e.location = creation_s6.location;
    late_e.base_side = creation_s6.side;
    late_e.base_session = creation_s6.session;
    late_e.base_price = current.price;
    late_e.base_total = current.total;
    late_e.base_filled = current.filled;
    late_e.base_flags = stored;
    late_e.base_flags.cancel_pending = cancel_pending;
    late_e.base_flags.replace_pending = replace_pending;
    late_e.effect = report_effect;
  end

endmodule
