// Stage 22: what the committing transaction writes to storage, the index, the free slots and the lists.
module wptr_order_commit
  import wptr_pkg::*;
  import wptr_order_pkg::*;
  import wptr_order_links_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  order_late_t     track_s22,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            decision_order_accept_s22,
    input  extra_notional_t extra_notional_s22,
    input  logic            free_head_valid,
    input  slot_t           free_head_slot,
    input  generation_t     free_head_generation,
    input  index_location_t placement_s22,
    output logic            new_commit_s22,
    output logic            setter_commit_s22,
    output logic            end_commit_s22,
    output logic            store_write_s22,
    output slot_t           store_slot_s22,
    output order_state_t    state_write_s22,
    output logic            creation_write_s22,
    output order_creation_t creation_write_data_s22,
    output index_entry_t    index_entry_s22,
    output order_history_t  history_s22,
    output handle_t         handle_s22,
    output links_op_t       links_op_s22
);

  logic report_commit_s22;

  assign new_commit_s22 = track_s22.valid && track_s22.kind == CLASS_NEW
      && decision_order_accept_s22;
  assign setter_commit_s22 = track_s22.valid && decision_order_accept_s22
      && track_s22.target_valid && (track_s22.setter.set_cancel || track_s22.setter.set_replace);
  assign report_commit_s22 = track_s22.valid && track_s22.report_applied;
  assign end_commit_s22 = report_commit_s22 && track_s22.report_ends;
  assign store_write_s22 = new_commit_s22 || setter_commit_s22 || report_commit_s22;

  // STATE WORD
  always_comb begin
    state_write_s22 = '0;
    store_slot_s22  = track_s22.slot;
    if (new_commit_s22) begin
      store_slot_s22 = free_head_slot;
      state_write_s22.live = 1'b1;
      state_write_s22.generation = free_head_generation;
      state_write_s22.price = track_s22.price;
      state_write_s22.total = track_s22.quantity;
    end else if (setter_commit_s22) begin
      store_slot_s22 = track_s22.setter.slot;
      state_write_s22.live = 1'b1;
      state_write_s22.generation = track_s22.base_handle.generation;
      state_write_s22.price = track_s22.young_base ? track_s22.young_price : track_s22.base_price;
      state_write_s22.total = track_s22.young_base ? track_s22.young_quantity :
          track_s22.base_total;
      state_write_s22.filled = track_s22.young_base ? '0 : track_s22.base_filled;
      state_write_s22.cancel_pending = track_s22.flags.cancel_pending
          || track_s22.setter.set_cancel;
      state_write_s22.replace_pending = track_s22.flags.replace_pending
          || track_s22.setter.set_replace;
      state_write_s22.pending_price = track_s22.flags.pending_price;
      state_write_s22.pending_total = track_s22.flags.pending_total;
      state_write_s22.extra_notional = track_s22.flags.extra_notional;
      if (track_s22.setter.set_replace) begin
        state_write_s22.pending_price  = track_s22.setter.pending_price;
        state_write_s22.pending_total  = track_s22.setter.pending_total;
        state_write_s22.extra_notional = extra_notional_s22;
      end
    end else begin
      state_write_s22.live = track_s22.effect.live;
      state_write_s22.generation = track_s22.effect.generation;
      state_write_s22.price = track_s22.effect.price;
      state_write_s22.total = track_s22.effect.total;
      state_write_s22.filled = track_s22.effect.filled;
      state_write_s22.cancel_pending = track_s22.flags.cancel_pending
          && !track_s22.effect.clear_cancel;
      state_write_s22.replace_pending = track_s22.flags.replace_pending
          && !track_s22.effect.clear_replace;
      state_write_s22.pending_price = track_s22.flags.pending_price;
      state_write_s22.pending_total = track_s22.flags.pending_total;
      state_write_s22.extra_notional = track_s22.flags.extra_notional;
    end
  end

  // CREATION WORD AND INDEX ENTRY
  assign creation_write_s22 = new_commit_s22;

  always_comb begin
    creation_write_data_s22.session = track_s22.session;
    creation_write_data_s22.client_order_id = track_s22.client_order_id;
    creation_write_data_s22.account = track_s22.account;
    creation_write_data_s22.instrument = track_s22.instrument;
    creation_write_data_s22.side = track_s22.side;
    creation_write_data_s22.venue = track_s22.venue;
    creation_write_data_s22.group = track_s22.group;
    creation_write_data_s22.firm = track_s22.firm;
    creation_write_data_s22.m9 = track_s22.m9;
    creation_write_data_s22.epoch = track_s22.epoch;
    creation_write_data_s22.location = placement_s22;
  end

  always_comb begin
    index_entry_s22.session = track_s22.session;
    index_entry_s22.client_order_id = track_s22.client_order_id;
    index_entry_s22.slot = free_head_slot;
    index_entry_s22.generation = free_head_generation;
  end

  // DECIDED EFFECTS FOR YOUNGER TRANSACTIONS
  always_comb begin
    history_s22 = '0;
    history_s22.created = new_commit_s22;
    history_s22.set_cancel = setter_commit_s22 && track_s22.setter.set_cancel;
    history_s22.set_replace = setter_commit_s22 && track_s22.setter.set_replace;
    history_s22.slot = new_commit_s22 ? free_head_slot : track_s22.setter.slot;
    history_s22.generation = free_head_generation;
    history_s22.epoch = track_s22.epoch;
    history_s22.pending_price = track_s22.setter.pending_price;
    history_s22.pending_total = track_s22.setter.pending_total;
    history_s22.extra_notional = extra_notional_s22;
  end

  // HANDLE
  // A new order shows the head of the free-slot queue, which it takes if accepted.
  always_comb begin
    handle_s22 = '0;
    if (track_s22.valid) begin
      case (track_s22.kind)
        CLASS_NEW: begin
          if (free_head_valid) begin
            handle_s22.epoch = track_s22.epoch;
            handle_s22.generation = free_head_generation;
            handle_s22.slot = free_head_slot;
          end
        end
        CLASS_CANCEL, CLASS_REPLACE: handle_s22 = track_s22.base_handle;
        CLASS_REPORT, CLASS_STEP: handle_s22 = track_s22.handle;
        default: begin
        end
      endcase
    end
  end

  // SESSION LISTS
  always_comb begin
    links_op_s22 = '0;
    if (new_commit_s22) begin
      links_op_s22.valid = 1'b1;
      links_op_s22.kind = LINKS_INSERT;
      links_op_s22.session = track_s22.session;
      links_op_s22.slot = free_head_slot;
      links_op_s22.generation = free_head_generation;
      links_op_s22.venue = track_s22.venue;
      links_op_s22.account = track_s22.account;
    end else if (end_commit_s22) begin
      links_op_s22.valid = 1'b1;
      links_op_s22.kind = LINKS_REMOVE;
      links_op_s22.session = track_s22.base_session;
      links_op_s22.slot = track_s22.slot;
      links_op_s22.generation = track_s22.effect.generation;
    end
  end

endmodule
