// Live-order table: client-ID index, order storage, free slots, stage E and order votes.
module wptr_order
  import wptr_pkg::*;
  import wptr_order_pkg::*;
  import wptr_order_links_pkg::*;
#(
    // Smaller RAM depths alias slots and buckets, and serve timing runs only
    parameter int unsigned STORE_DEPTH = ORDER_SLOTS,
    parameter int unsigned INDEX_DEPTH = INDEX_BUCKETS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    init_active,
    input  logic             [11:0] init_address,
    input  txn_t                    sequencer_order_txn_s1,
    input  epoch_t                  csr_order_epoch,
    input  logic                    csr_order_epoch_write,
    // verilator lint_off UNUSEDSIGNAL
    input  instrument_attr_t        instrument_decision_attr_s7,
    input  account_attr_t           account_decision_attr_s7,
    // verilator lint_on UNUSEDSIGNAL
    output order_view_t             order_decision_view_s7,
    output position_op_t            order_position_op_s19,
    output position_apply_t         order_position_apply_s20,
    input  extra_notional_t         position_order_extra_notional_s21,
    input  extra_notional_t         position_order_extra_notional_s22,
    output vote_t                   order_decision_vote_s21,
    input  logic                    decision_order_accept_s22,
    output handle_t                 order_decision_handle_s22,
    output live_count_t             order_csr_live_count,
    output links_op_t               order_links_op_s22
);

  localparam int unsigned CREATION_W = $bits(order_creation_t);
  localparam int unsigned STATE_W = $bits(order_state_t);
  localparam int unsigned STORE_ADDRESS_W = $clog2(STORE_DEPTH);
  localparam int unsigned FREE_COUNT_W = STORE_ADDRESS_W + 1;

  // EPOCH
  // A write in cycle c applies from the transaction sequenced in c + 2, which
  // is in stage 1 in c + 3.
  epoch_t epoch_q;
  epoch_t epoch_d1_q;
  epoch_t epoch_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      epoch_d1_q <= '0;
      epoch_s1 <= '0;
    end else begin
      if (csr_order_epoch_write) begin
        epoch_q <= csr_order_epoch;
      end
      epoch_d1_q <= epoch_q;
      epoch_s1   <= epoch_d1_q;
    end
  end

  // PIPELINE STATE
  order_track_t track_q[2:STAGE_STORE_DATA];
  order_late_t late_q[STAGE_E:TRACK_LAST];
  logic [STAGE_STORE_DATA:2] track_valid_q;
  logic [TRACK_LAST:STAGE_E] late_valid_q;
  // The data arrays are packed. Unpacked arrays with enables and no reset
  // are collected by Yosys into one wide memory.
  // verilator lint_off UNUSEDSIGNAL
  order_track_t [STAGE_STORE_DATA:2] track_data_q;  // valid bit unused
  order_late_t [TRACK_LAST:STAGE_E] late_data_q;  // valid bit unused
  // verilator lint_on UNUSEDSIGNAL
  order_late_t late_next[STAGE_STORE_DATA:TRACK_LAST-1];
  order_view_t view_q;  // stage 7
  order_young_t young_q[2:YOUNG_LAST];
  order_forward_t forward_q[FORWARD_FIRST:FORWARD_LAST];
  order_history_t history_q[HISTORY_FIRST:HISTORY_LAST];
  logic [YOUNG_LAST:TRACK_LAST+1] young_new_q;
  logic [FORWARD_LAST:TRACK_LAST+1] forward_valid_q;
  logic [HISTORY_LAST:HISTORY_FIRST] history_created_q;
  logic [HISTORY_LAST:HISTORY_FIRST] history_set_cancel_q;
  logic [HISTORY_LAST:HISTORY_FIRST] history_set_replace_q;
  // verilator lint_off UNUSEDSIGNAL
  order_young_t [YOUNG_LAST:TRACK_LAST+1] young_data_q;  // new-order bit unused
  order_forward_t [FORWARD_LAST:TRACK_LAST+1] forward_data_q;  // valid bit unused
  order_history_t [HISTORY_LAST:HISTORY_FIRST] history_data_q;  // effect bits unused
  // verilator lint_on UNUSEDSIGNAL
  order_history_t history_s22;

  // STAGE 1: DECODE AND YOUNG-ORDER MATCH
  order_track_t track_s1;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    txn_t txn;
    order_young_t candidate;
    // verilator lint_on UNUSEDSIGNAL
    txn = sequencer_order_txn_s1;
    candidate = '0;
    track_s1 = '0;
    track_s1.valid = txn.valid;
    track_s1.malformed = txn.malformed;
    track_s1.session = txn.session;
    track_s1.side = txn.side;
    track_s1.venue = txn.venue;
    track_s1.report_venue = txn.report_venue;
    track_s1.instrument = txn.instrument;
    track_s1.account = txn.account;
    track_s1.client_order_id = txn.client_order_id;
    track_s1.price = txn.price;
    track_s1.quantity = txn.quantity;
    track_s1.handle = txn.handle;
    track_s1.epoch = epoch_s1;
    track_s1.bucket0 = txn.index_bucket0;
    track_s1.bucket1 = txn.index_bucket1;

    track_s1.kind = CLASS_IDLE;
    if (txn.valid) begin
      if (txn.source < SOURCE_REPORT_BASE) begin
        track_s1.kind = CLASS_OTHER;
        if (!txn.malformed) begin
          case (txn.record_type)
            TYPE_NEW_ORDER: track_s1.kind = CLASS_NEW;
            TYPE_CANCEL: track_s1.kind = CLASS_CANCEL;
            TYPE_REPLACE: track_s1.kind = CLASS_REPLACE;
            default: track_s1.kind = CLASS_OTHER;
          endcase
        end
      end else if (txn.source < SOURCE_MASS_CANCEL) begin
        track_s1.kind = CLASS_REPORT;
      end else if (txn.source == SOURCE_MASS_CANCEL) begin
        track_s1.kind = CLASS_STEP;
      end else if (txn.source == SOURCE_HOST_QUERY) begin
        track_s1.kind = CLASS_QUERY;
      end
    end

    track_s1.report.new_ack = txn.record_type == TYPE_NEW_ACK;
    track_s1.report.replace_ack = txn.record_type == TYPE_REPLACE_ACK;
    track_s1.report.replace_reject = txn.record_type == TYPE_REPLACE_REJECT;
    track_s1.report.fill = txn.record_type == TYPE_FILL;
    track_s1.report.canceled = txn.record_type == TYPE_CANCELED;
    track_s1.report.rejected = txn.record_type == TYPE_REJECTED;
    track_s1.report.cancel_reject = txn.record_type == TYPE_CANCEL_REJECT;

    if (track_s1.kind == CLASS_NEW || track_s1.kind == CLASS_CANCEL
        || track_s1.kind == CLASS_REPLACE) begin
      for (int distance = 1; distance <= YOUNG_SPAN; distance++) begin
        candidate = young_q[1+distance];
        track_s1.young_match[distance] = candidate.new_order && candidate.session == txn.session
            && candidate.client_order_id == txn.client_order_id;
        track_s1.young_header[distance] = candidate.account == txn.account
            && candidate.instrument == txn.instrument && candidate.side == txn.side
            && candidate.venue == txn.venue;
      end
    end
  end

  // INDEX
  logic index_hit_s3;
  slot_t index_slot_s3;
  generation_t index_generation_s3;
  index_update_e index_update_s18;
  logic index_full_if_ahead_commits_s20;
  logic index_full_if_ahead_rejected_s20;
  logic index_commit_s22;
  index_entry_t index_entry_s22;
  index_location_t placement_s22;
  // verilator lint_off UNUSEDSIGNAL
  logic placement_valid_s22;  // checked by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  wptr_order_index #(
      .BUCKETS(INDEX_DEPTH)
  ) u_index (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .init_address(init_address),
      .lookup_valid_s1(track_s1.kind == CLASS_NEW || track_s1.kind == CLASS_CANCEL
                       || track_s1.kind == CLASS_REPLACE),
      .lookup_session_s1(track_s1.session),
      .lookup_client_order_id_s1(track_s1.client_order_id),
      .lookup_bucket0_s1(track_s1.bucket0),
      .lookup_bucket1_s1(track_s1.bucket1),
      .index_hit_s3(index_hit_s3),
      .index_slot_s3(index_slot_s3),
      .index_generation_s3(index_generation_s3),
      .update_s18(index_update_s18),
      .update_bucket0_s18(late_q[STAGE_OCCUPANCY_READ].bucket0),
      .update_bucket1_s18(late_q[STAGE_OCCUPANCY_READ].bucket1),
      .update_location_s18(late_q[STAGE_OCCUPANCY_READ].location),
      .index_full_if_ahead_commits_s20(index_full_if_ahead_commits_s20),
      .index_full_if_ahead_rejected_s20(index_full_if_ahead_rejected_s20),
      .decision_order_accept_s22(decision_order_accept_s22),
      .commit_s22(index_commit_s22),
      .insert_entry_s22(index_entry_s22),
      .placement_s22(placement_s22),
      .placement_valid_s22(placement_valid_s22)
  );

  always_comb begin
    index_update_s18 = INDEX_KEEP;
    if (late_q[STAGE_OCCUPANCY_READ].valid) begin
      if (late_q[STAGE_OCCUPANCY_READ].kind == CLASS_NEW) begin
        index_update_s18 = INDEX_INSERT;
      end else if (late_q[STAGE_OCCUPANCY_READ].report_applied
                   && late_q[STAGE_OCCUPANCY_READ].report_ends) begin
        index_update_s18 = INDEX_REMOVE;
      end
    end
  end

  // STAGE 3: STORAGE READ
  // The storage RAMs register their inputs, so the slot goes to them straight
  // from the index compare.
  order_track_t track_s3;

  always_comb begin
    track_s3 = track_q[STAGE_STORE_READ];
    track_s3.index_hit = index_hit_s3;
    track_s3.index_generation = index_generation_s3;
    if (track_s3.kind == CLASS_REPORT || track_s3.kind == CLASS_STEP) begin
      track_s3.slot = track_s3.handle.slot;
    end else if (index_hit_s3) begin
      track_s3.slot = index_slot_s3;
    end else begin
      track_s3.slot = '0;
    end
  end

  order_creation_t creation_s6;
  order_state_t state_s6;
  logic store_write_s22;
  slot_t store_slot_s22;
  order_state_t state_write_s22;
  logic creation_write_s22;
  order_creation_t creation_write_data_s22;

  wptr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(CREATION_W),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1)
  ) u_creation_ram (
      .clk(clk),
      .read_enable(track_s3.valid),
      .read_address(track_s3.slot[STORE_ADDRESS_W-1:0]),
      .read_data(creation_s6),
      .write_enable(creation_write_s22),
      .write_address(store_slot_s22[STORE_ADDRESS_W-1:0]),
      .write_data(creation_write_data_s22)
  );

  wptr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STATE_W),
      .READ_LATENCY(2),
      .INPUT_REGISTER(1'b1)
  ) u_state_ram (
      .clk(clk),
      .read_enable(track_s3.valid),
      .read_address(track_s3.slot[STORE_ADDRESS_W-1:0]),
      .read_data(state_s6),
      .write_enable(store_write_s22),
      .write_address(store_slot_s22[STORE_ADDRESS_W-1:0]),
      .write_data(state_write_s22)
  );

  // STAGE 6: E
  order_view_t view_e;
  order_late_t late_e;
  logic free_head_valid;
  slot_t free_head_slot;
  generation_t free_head_generation;
  live_count_t free_untouched;

  wptr_order_resolve u_resolve (
      .track_s6(track_q[STAGE_STORE_DATA]),
      .creation_s6(creation_s6),
      .state_s6(state_s6),
      .forward(forward_q),
      .young(young_q[FORWARD_FIRST:FORWARD_FIRST+YOUNG_SPAN-1]),
      .history(history_q),
      .untouched(free_untouched),
      .view_e(view_e),
      .late_e(late_e)
  );

  assign order_decision_view_s7 = view_q;

  // STAGE 7: ATTRIBUTES OF A NEW ORDER
  order_late_t late_s7;

  always_comb begin
    late_s7 = late_q[STAGE_E];
    late_s7.group = account_decision_attr_s7.group;
    late_s7.firm = account_decision_attr_s7.firm;
    late_s7.m9 = instrument_decision_attr_s7.m9;
  end

  // STAGE 18: YOUNG BASE CANDIDATE
  // A young base is the accepted new order among the window matches. All of
  // them are decided by stage 19. The one three cycles ahead is decided only
  // in stage 19, so it is kept as the fallback candidate.
  order_late_t late_s18;

  always_comb begin
    order_late_t track;
    logic certain;
    logic [4:0] distance_found;
    quantity_t base_total;
    // verilator lint_off UNUSEDSIGNAL
    order_young_t candidate;
    // verilator lint_on UNUSEDSIGNAL
    track = late_q[STAGE_YOUNG_PICK];
    certain = 1'b0;
    distance_found = '0;
    for (int distance = YOUNG_SPAN; distance >= 4; distance--) begin
      if (track.young_match[distance] && (distance == 4 ? history_s22.created :
                                          history_q[STAGE_YOUNG_PICK+distance].created)) begin
        certain = 1'b1;
        distance_found = 5'(distance);
      end
    end
    if (!certain && track.young_match[3]) begin
      distance_found = 5'd3;
    end
    candidate = young_q[STAGE_YOUNG_PICK+int'(distance_found)];
    track.young_certain = certain;
    track.young_distance = distance_found;
    track.young_header_match = distance_found != '0 && track.young_header[distance_found];
    track.young_price = candidate.price;
    track.young_quantity = candidate.quantity;
    base_total = track.base_live ? track.base_total : candidate.quantity;
    track.extra_quantity = track.quantity > base_total ? track.quantity - base_total : '0;
    late_s18 = track;
  end

  // STAGE 19: EXPOSURE OPERATION
  order_late_t late_s19;

  always_comb begin
    late_s19 = late_q[STAGE_OP];
    late_s19.young_found = late_s19.young_certain
        || late_s19.young_distance == 5'd3 && history_s22.created;
  end

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    order_late_t track;
    // verilator lint_on UNUSEDSIGNAL
    track = late_s19;
    order_position_op_s19 = '0;
    if (track.valid) begin
      case (track.kind)
        CLASS_NEW: begin
          order_position_op_s19.valid = 1'b1;
          order_position_op_s19.kind = EXPOSURE_CHECK;
          order_position_op_s19.insert = 1'b1;
          order_position_op_s19.side = track.side;
          order_position_op_s19.increase_quantity = track.quantity;
        end
        CLASS_REPLACE: begin
          order_position_op_s19.valid = 1'b1;
          order_position_op_s19.kind = EXPOSURE_CHECK;
          order_position_op_s19.replace = 1'b1;
          order_position_op_s19.side = track.side;
          if (track.base_live) begin
            order_position_op_s19.increase_quantity = track.extra_quantity;
          end else if (track.young_found) begin
            order_position_op_s19.young_base = 1'b1;
            order_position_op_s19.young_distance = track.young_distance;
            order_position_op_s19.increase_quantity = track.extra_quantity;
          end
        end
        CLASS_REPORT: begin
          if (track.report_applied) begin
            order_position_op_s19.valid = 1'b1;
            order_position_op_s19.kind  = EXPOSURE_APPLY;
            order_position_op_s19.side  = track.base_side;
            if (track.report.fill) begin
              order_position_op_s19.notional_mode = track.report_ends ? NOTIONAL_RELEASE_B :
                  NOTIONAL_RELEASE_A;
              order_position_op_s19.net_change = track.base_side == SIDE_BUY ?
                  (POSITION_W + 1)'(track.quantity) : -(POSITION_W + 1)'(track.quantity);
            end else if (track.report.replace_ack) begin
              order_position_op_s19.notional_mode = track.report_ends ? NOTIONAL_RELEASE_B :
                  NOTIONAL_SETTLE;
            end else if (track.report.canceled || track.report.rejected) begin
              order_position_op_s19.notional_mode = NOTIONAL_RELEASE_B;
            end else begin
              order_position_op_s19.notional_mode = NOTIONAL_KEEP;
            end
          end
        end
        CLASS_QUERY: begin
          order_position_op_s19.valid = 1'b1;
          order_position_op_s19.kind  = EXPOSURE_QUERY;
        end
        default: begin
        end
      endcase
    end
  end

  // STAGE 20: D-1
  order_late_t late_d1;
  live_count_t live_count_q;
  logic new_commit_s22;
  logic end_commit_s22;

  wptr_order_decide u_decide (
      .track_s20(late_q[STAGE_D1]),
      .track_s21(late_q[STAGE_D]),
      .history_s22(history_s22),
      .history(history_q),
      .extra_notional_s21(position_order_extra_notional_s21),
      .live_count(live_count_q),
      .live_increment_s22(new_commit_s22),
      .live_decrement_s22(end_commit_s22),
      .index_full_if_ahead_commits_s20(index_full_if_ahead_commits_s20),
      .index_full_if_ahead_rejected_s20(index_full_if_ahead_rejected_s20),
      .track_d1(late_d1),
      .apply_s20(order_position_apply_s20)
  );

  // STAGE 21: OUTCOME OF THE TRANSACTION AHEAD
  order_late_t late_s21;

  assign order_decision_vote_s21 = late_q[STAGE_D].vote;

  always_comb begin
    late_s21 = late_q[STAGE_D];
    late_s21.flags = decision_order_accept_s22 ? late_s21.flags_if_ahead_commits :
        late_s21.flags_if_ahead_rejected;
  end

  // STAGE 22: COMMIT
  order_late_t track_s22;
  // verilator lint_off UNUSEDSIGNAL
  logic setter_commit_s22;  // checked by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  assign track_s22 = late_q[STAGE_COMMIT];
  assign index_commit_s22 = new_commit_s22 || end_commit_s22;

  wptr_order_commit u_commit (
      .track_s22(track_s22),
      .decision_order_accept_s22(decision_order_accept_s22),
      .extra_notional_s22(position_order_extra_notional_s22),
      .free_head_valid(free_head_valid),
      .free_head_slot(free_head_slot),
      .free_head_generation(free_head_generation),
      .placement_s22(placement_s22),
      .new_commit_s22(new_commit_s22),
      .setter_commit_s22(setter_commit_s22),
      .end_commit_s22(end_commit_s22),
      .store_write_s22(store_write_s22),
      .store_slot_s22(store_slot_s22),
      .state_write_s22(state_write_s22),
      .creation_write_s22(creation_write_s22),
      .creation_write_data_s22(creation_write_data_s22),
      .index_entry_s22(index_entry_s22),
      .history_s22(history_s22),
      .handle_s22(order_decision_handle_s22),
      .links_op_s22(order_links_op_s22)
  );

  // FREE SLOTS AND LIVE COUNT
  logic [STORE_ADDRESS_W-1:0] free_head_address;
  logic [FREE_COUNT_W-1:0] free_untouched_count;

  wptr_order_free #(
      .SLOTS(STORE_DEPTH)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .pop_s22(new_commit_s22),
      .push_s22(end_commit_s22),
      .push_slot_s22(track_s22.slot[STORE_ADDRESS_W-1:0]),
      .push_generation_s22(track_s22.effect.generation),
      .head_valid(free_head_valid),
      .head_slot(free_head_address),
      .head_generation(free_head_generation),
      .untouched(free_untouched_count)
  );

  assign free_head_slot = slot_t'(free_head_address);
  assign free_untouched = live_count_t'(free_untouched_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_count_q <= '0;
    end else if (new_commit_s22 != end_commit_s22) begin
      live_count_q <= new_commit_s22 ? live_count_q + 1'b1 : live_count_q - 1'b1;
    end
  end

  assign order_csr_live_count = live_count_q;

  // TRACK REGISTERS
  // Only the valid bits are reset. The rest of a stage loads when a valid
  // transaction enters it.
  order_track_t track_next[1:STAGE_STORE_DATA-1];

  always_comb begin
    for (int stage = 1; stage < STAGE_STORE_DATA; stage++) begin
      track_next[stage] = stage == 1 ? track_s1 : track_q[stage];
    end
    track_next[STAGE_STORE_READ] = track_s3;
  end

  always_comb begin
    for (int stage = STAGE_STORE_DATA; stage < TRACK_LAST; stage++) begin
      late_next[stage] = stage == STAGE_STORE_DATA ? late_e : late_q[stage];
    end
    late_next[STAGE_E] = late_s7;
    late_next[STAGE_YOUNG_PICK] = late_s18;
    late_next[STAGE_OP] = late_s19;
    late_next[STAGE_D1] = late_d1;
    late_next[STAGE_D] = late_s21;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
      late_valid_q  <= '0;
    end else begin
      for (int stage = 2; stage <= STAGE_STORE_DATA; stage++) begin
        track_valid_q[stage] <= track_next[stage-1].valid;
      end
      for (int stage = STAGE_E; stage <= TRACK_LAST; stage++) begin
        late_valid_q[stage] <= late_next[stage-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = 2; stage <= STAGE_STORE_DATA; stage++) begin
      if (track_next[stage-1].valid) begin
        track_data_q[stage] <= track_next[stage-1];
      end
    end
    for (int stage = STAGE_E; stage <= TRACK_LAST; stage++) begin
      if (late_next[stage-1].valid) begin
        late_data_q[stage] <= late_next[stage-1];
      end
    end
    if (late_e.valid) begin
      view_q <= view_e;
    end
  end

  always_comb begin
    for (int stage = 2; stage <= STAGE_STORE_DATA; stage++) begin
      track_q[stage] = track_data_q[stage];
      track_q[stage].valid = track_valid_q[stage];
    end
    for (int stage = STAGE_E; stage <= TRACK_LAST; stage++) begin
      late_q[stage] = late_data_q[stage];
      late_q[stage].valid = late_valid_q[stage];
    end
  end

  // YOUNG-ORDER WINDOW
  // Up to the commit stage a window entry is the track of the same
  // transaction. Only older entries have registers of their own, and they
  // hold data only while their new-order bit is set.
  localparam int unsigned YOUNG_OWN_FIRST = TRACK_LAST + 1;

  always_comb begin
    for (int stage = 2; stage <= TRACK_LAST; stage++) begin
      young_q[stage] = '0;
      if (stage <= STAGE_STORE_DATA) begin
        young_q[stage].new_order = track_q[stage].valid && track_q[stage].kind == CLASS_NEW;
        young_q[stage].session = track_q[stage].session;
        young_q[stage].client_order_id = track_q[stage].client_order_id;
        young_q[stage].account = track_q[stage].account;
        young_q[stage].instrument = track_q[stage].instrument;
        young_q[stage].side = track_q[stage].side;
        young_q[stage].venue = track_q[stage].venue;
        young_q[stage].price = track_q[stage].price;
        young_q[stage].quantity = track_q[stage].quantity;
      end else begin
        young_q[stage].new_order = late_q[stage].valid && late_q[stage].kind == CLASS_NEW;
        young_q[stage].session = late_q[stage].session;
        young_q[stage].client_order_id = late_q[stage].client_order_id;
        young_q[stage].account = late_q[stage].account;
        young_q[stage].instrument = late_q[stage].instrument;
        young_q[stage].side = late_q[stage].side;
        young_q[stage].venue = late_q[stage].venue;
        young_q[stage].price = late_q[stage].price;
        young_q[stage].quantity = late_q[stage].quantity;
        young_q[stage].group = late_q[stage].group;
        young_q[stage].firm = late_q[stage].firm;
        young_q[stage].m9 = late_q[stage].m9;
      end
    end
    for (int stage = YOUNG_OWN_FIRST; stage <= YOUNG_LAST; stage++) begin
      young_q[stage] = young_data_q[stage];
      young_q[stage].new_order = young_new_q[stage];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      young_new_q <= '0;
    end else begin
      young_new_q <= {young_new_q[YOUNG_LAST-1:YOUNG_OWN_FIRST], young_q[TRACK_LAST].new_order};
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = YOUNG_OWN_FIRST; stage <= YOUNG_LAST; stage++) begin
      if (young_q[stage-1].new_order) begin
        young_data_q[stage] <= young_q[stage-1];
      end
    end
  end

  // REPORT EFFECTS AND DECIDED EFFECTS
  // Up to the commit stage a forward entry is the track of the same
  // transaction. Only the valid and effect bits of the older entries are
  // reset, and their data loads with them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= '0;
      history_created_q <= '0;
      history_set_cancel_q <= '0;
      history_set_replace_q <= '0;
    end else begin
      forward_valid_q <= {
        forward_valid_q[FORWARD_LAST-1:TRACK_LAST+1], forward_q[TRACK_LAST].valid
      };
      history_created_q <= {history_created_q[HISTORY_LAST-1:HISTORY_FIRST], history_s22.created};
      history_set_cancel_q <= {
        history_set_cancel_q[HISTORY_LAST-1:HISTORY_FIRST], history_s22.set_cancel
      };
      history_set_replace_q <= {
        history_set_replace_q[HISTORY_LAST-1:HISTORY_FIRST], history_s22.set_replace
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = TRACK_LAST + 1; stage <= FORWARD_LAST; stage++) begin
      if (forward_q[stage-1].valid) begin
        forward_data_q[stage] <= forward_q[stage-1];
      end
    end
    if (history_s22.created || history_s22.set_cancel || history_s22.set_replace) begin
      history_data_q[HISTORY_FIRST] <= history_s22;
    end
    for (int stage = HISTORY_FIRST + 1; stage <= HISTORY_LAST; stage++) begin
      if (history_created_q[stage-1] || history_set_cancel_q[stage-1]
          || history_set_replace_q[stage-1]) begin
        history_data_q[stage] <= history_data_q[stage-1];
      end
    end
  end

  always_comb begin
    for (int stage = FORWARD_FIRST; stage <= TRACK_LAST; stage++) begin
      forward_q[stage].valid = late_q[stage].valid && late_q[stage].report_applied
          && !late_q[stage].report.new_ack;
      forward_q[stage].slot = late_q[stage].slot;
      forward_q[stage].effect = late_q[stage].effect;
    end
    for (int stage = TRACK_LAST + 1; stage <= FORWARD_LAST; stage++) begin
      forward_q[stage] = forward_data_q[stage];
      forward_q[stage].valid = forward_valid_q[stage];
    end
    for (int stage = HISTORY_FIRST; stage <= HISTORY_LAST; stage++) begin
      history_q[stage] = history_data_q[stage];
      history_q[stage].created = history_created_q[stage];
      history_q[stage].set_cancel = history_set_cancel_q[stage];
      history_q[stage].set_replace = history_set_replace_q[stage];
    end
  end

endmodule
