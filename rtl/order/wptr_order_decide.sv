// Stage D-1: base flags for both outcomes of the transaction ahead, votes and report deltas.
module wptr_order_decide
  import wptr_pkg::*;
  import wptr_order_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  order_late_t     track_s20,
    input  order_late_t     track_s21,
    input  order_history_t  history_s22,
    input  order_history_t  history                         [HISTORY_FIRST:HISTORY_LAST],
    // verilator lint_on UNUSEDSIGNAL
    input  extra_notional_t extra_notional_s21,
    input  live_count_t     live_count,
    input  logic            live_increment_s22,
    input  logic            live_decrement_s22,
    input  logic            index_full_if_ahead_commits_s20,
    input  logic            index_full_if_ahead_rejected_s20,
    output order_late_t     track_d1,
    output position_apply_t apply_s20
);

  localparam int unsigned HISTORY_SEEN = STAGE_D1 + 2;
  localparam int unsigned HISTORY_SCAN_LAST = STAGE_D1 + STORE_SEEN - 1;

  function automatic reason_mask_t reason_bit(input reason_e reason);
    reason_mask_t mask;
    mask = '0;
    mask[int'(reason)] = 1'b1;
    return mask;
  endfunction

  // TARGET ORDER
  logic lookup;
  logic young_base;
  // verilator lint_off UNUSEDSIGNAL
  order_history_t young_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic target_valid;
  slot_t target_slot;
  logic base_mismatch;

  assign lookup = track_s20.kind == CLASS_NEW || track_s20.kind == CLASS_CANCEL
      || track_s20.kind == CLASS_REPLACE;
  assign young_base = lookup && !track_s20.base_live && track_s20.young_found;
  assign young_entry = history[STAGE_D1+int'(track_s20.young_distance)];

  always_comb begin
    case (track_s20.kind)
      CLASS_CANCEL, CLASS_REPLACE: target_valid = track_s20.base_live || young_base;
      CLASS_STEP: target_valid = track_s20.base_live;
      CLASS_REPORT: target_valid = track_s20.report_applied;
      default: target_valid = 1'b0;
    endcase
  end

  assign target_slot   = young_base ? young_entry.slot : track_s20.slot;
  assign base_mismatch = young_base ? !track_s20.young_header_match : track_s20.base_mismatch;

  // FLAGS AS OF THE TRANSACTION AHEAD
  order_flags_t flags_if_rejected;
  order_flags_t flags_if_commits;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    order_history_t entry;
    // verilator lint_on UNUSEDSIGNAL
    flags_if_rejected.cancel_pending  = track_s20.base_flags.cancel_pending && !young_base;
    flags_if_rejected.replace_pending = track_s20.base_flags.replace_pending && !young_base;
    flags_if_rejected.pending_price   = track_s20.base_flags.pending_price;
    flags_if_rejected.pending_total   = track_s20.base_flags.pending_total;
    flags_if_rejected.extra_notional  = track_s20.base_flags.extra_notional;

    // Decided cancels and replaces not yet in the storage read; a young base
    // only takes those younger than itself.
    for (int stage = HISTORY_SCAN_LAST; stage >= HISTORY_SEEN; stage--) begin
      entry = stage == HISTORY_SEEN ? history_s22 : history[stage];
      if (entry.slot == target_slot
          && !(young_base && stage - STAGE_D1 >= int'(track_s20.young_distance))) begin
        if (entry.set_cancel) begin
          flags_if_rejected.cancel_pending = 1'b1;
        end
        if (entry.set_replace) begin
          flags_if_rejected.replace_pending = 1'b1;
          flags_if_rejected.pending_price   = entry.pending_price;
          flags_if_rejected.pending_total   = entry.pending_total;
          flags_if_rejected.extra_notional  = entry.extra_notional;
        end
      end
    end

    flags_if_commits = flags_if_rejected;
    if (track_s21.valid && track_s21.target_valid && track_s21.setter.slot == target_slot) begin
      if (track_s21.setter.set_cancel) begin
        flags_if_commits.cancel_pending = 1'b1;
      end
      if (track_s21.setter.set_replace) begin
        flags_if_commits.replace_pending = 1'b1;
        flags_if_commits.pending_price   = track_s21.setter.pending_price;
        flags_if_commits.pending_total   = track_s21.setter.pending_total;
        flags_if_commits.extra_notional  = extra_notional_s21;
      end
    end
  end

  // LIVE ORDERS
  logic table_full_if_commits;
  logic table_full_if_rejected;

  always_comb begin
    live_count_t count;
    logic ahead_ends;
    ahead_ends = track_s21.valid && track_s21.report_applied && track_s21.report_ends;
    count = live_count + live_count_t'(live_increment_s22) - live_count_t'(live_decrement_s22)
        - live_count_t'(ahead_ends);
    table_full_if_rejected = count >= live_count_t'(ORDER_SLOTS);
    table_full_if_commits = count + live_count_t'(track_s21.valid && track_s21.kind == CLASS_NEW)
        >= live_count_t'(ORDER_SLOTS);
  end

  // VOTES
  vote_t vote;

  always_comb begin
    reason_mask_t common;
    vote   = '0;
    common = '0;
    case (track_s20.kind)
      CLASS_NEW: begin
        if (track_s20.base_live || track_s20.young_found) begin
          common |= reason_bit(REASON_DUPLICATE_ID);
        end
        vote.if_ahead_commits  = common;
        vote.if_ahead_rejected = common;
        if (index_full_if_ahead_commits_s20) begin
          vote.if_ahead_commits |= reason_bit(REASON_ORDER_INDEX_FULL);
        end
        if (index_full_if_ahead_rejected_s20) begin
          vote.if_ahead_rejected |= reason_bit(REASON_ORDER_INDEX_FULL);
        end
        if (table_full_if_commits) begin
          vote.if_ahead_commits |= reason_bit(REASON_ORDER_TABLE_FULL);
        end
        if (table_full_if_rejected) begin
          vote.if_ahead_rejected |= reason_bit(REASON_ORDER_TABLE_FULL);
        end
      end
      CLASS_CANCEL, CLASS_REPLACE, CLASS_STEP: begin
        if (!target_valid || base_mismatch) begin
          common |= reason_bit(REASON_UNKNOWN_ORDER);
        end
        vote.if_ahead_commits  = common;
        vote.if_ahead_rejected = common;
        if (target_valid && flags_if_commits.cancel_pending) begin
          vote.if_ahead_commits |= reason_bit(REASON_CANCEL_PENDING);
        end
        if (target_valid && flags_if_rejected.cancel_pending) begin
          vote.if_ahead_rejected |= reason_bit(REASON_CANCEL_PENDING);
        end
        if (track_s20.kind == CLASS_REPLACE) begin
          if (target_valid && flags_if_commits.replace_pending) begin
            vote.if_ahead_commits |= reason_bit(REASON_REPLACE_PENDING);
          end
          if (target_valid && flags_if_rejected.replace_pending) begin
            vote.if_ahead_rejected |= reason_bit(REASON_REPLACE_PENDING);
          end
        end
      end
      default: begin
      end
    endcase
  end

  // WHAT THIS TRANSACTION SETS IF ACCEPTED
  order_setter_t setter;

  always_comb begin
    setter = '0;
    setter.slot = target_slot;
    setter.pending_price = track_s20.price;
    setter.pending_total = track_s20.quantity;
    if (target_valid) begin
      setter.set_cancel  = track_s20.kind == CLASS_CANCEL || track_s20.kind == CLASS_STEP;
      setter.set_replace = track_s20.kind == CLASS_REPLACE;
    end
  end

  // REPORT DELTAS FOR THE POSITION STORE
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [POSITION_W:0] quantity_change(input order_late_t track,
                                                                 input order_flags_t flags);
    quantity_t ceiling;  // T, or a larger pending T'
    quantity_t start;
    logic signed [POSITION_W:0] change;
    ceiling = flags.replace_pending && flags.pending_total > track.base_total ?
        flags.pending_total : track.base_total;
    if (track.report_ends) begin
      start = track.base_filled;
    end else if (track.report.replace_ack) begin
      start = flags.pending_total;
    end else begin
      start = track.base_total;
    end
    change = '0;
    if (track.report_ends || track.report.replace_ack || track.report.replace_reject) begin
      change = (POSITION_W + 1)'(start) - (POSITION_W + 1)'(ceiling);
    end else if (track.report.fill) begin
      change = -(POSITION_W + 1)'(track.quantity);
    end
    return change;
  endfunction

  function automatic extra_notional_t extra_release(input order_late_t track,
                                                    input order_flags_t flags);
    logic releases;
    releases = track.report_ends || track.report.replace_ack || track.report.replace_reject;
    return releases && flags.replace_pending ? flags.extra_notional : '0;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    apply_s20 = '0;
    if (track_s20.valid && track_s20.report_applied) begin
      apply_s20.quantity_change_if_ahead_commits = quantity_change(track_s20, flags_if_commits);
      apply_s20.quantity_change_if_ahead_rejected = quantity_change(track_s20, flags_if_rejected);
      apply_s20.extra_release_if_ahead_commits = extra_release(track_s20, flags_if_commits);
      apply_s20.extra_release_if_ahead_rejected = extra_release(track_s20, flags_if_rejected);
    end
  end

  // RESULT
  always_comb begin
    track_d1 = track_s20;
    track_d1.target_valid = target_valid;
    track_d1.setter = setter;
    track_d1.vote = track_s20.valid ? vote : '0;
    track_d1.flags_if_ahead_commits = flags_if_commits;
    track_d1.flags_if_ahead_rejected = flags_if_rejected;
    track_d1.young_base = young_base;
    track_d1.base_handle = '0;
    if (young_base) begin
      track_d1.base_handle.epoch = young_entry.epoch;
      track_d1.base_handle.generation = young_entry.generation;
      track_d1.base_handle.slot = young_entry.slot;
    end else if (track_s20.base_live) begin
      track_d1.base_handle = track_s20.view_handle;
    end
  end

endmodule
