// Assertions and shadow state for wptr_order.
module wptr_order_checker
  import wptr_pkg::*;
  import wptr_order_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input order_track_t    track_s1,
    input order_late_t     track_c,
    input logic            decision_order_accept_s22,
    input logic            new_commit_s22,
    input logic            end_commit_s22,
    input logic            setter_commit_s22,
    input logic            free_head_valid,
    input slot_t           free_head_slot,
    input generation_t     free_head_generation,
    input logic            placement_valid_s22,
    input index_location_t placement_s22,
    input logic            store_write_s22,
    input slot_t           store_slot_s22,
    input order_state_t    state_write_s22,
    input live_count_t     live_count_q
);

  // PIPELINE RULES
  assert property (@(posedge clk) disable iff (!rst_n)
      !track_s1.young_match[1] && !track_s1.young_match[2])
  else $error("same-session transactions closer than three cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      track_c.valid && track_c.kind == CLASS_REPORT
      |-> decision_order_accept_s22 == track_c.report_applied)
  else $error("report accept bit disagrees with the report outcome");

  assert property (@(posedge clk) disable iff (!rst_n)
      new_commit_s22 |-> free_head_valid && placement_valid_s22)
  else $error("new order accepted without a free slot or index way");

  assert property (@(posedge clk) disable iff (!rst_n) live_count_q <= live_count_t'(ORDER_SLOTS))
  else $error("live count %0d above the table size", live_count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(new_commit_s22 && end_commit_s22) && !(new_commit_s22 && setter_commit_s22))
  else $error("two commits in one cycle");

  // SHADOW OF SLOTS AND INDEX WAYS
  // A live slot has exactly one index way, a slot is never allocated while
  // live, and its generation changes only when it is freed.
  logic shadow_live[ORDER_SLOTS];
  logic shadow_known[ORDER_SLOTS];
  generation_t shadow_generation[ORDER_SLOTS];
  int way_owner[INDEX_TABLES][INDEX_BUCKETS][INDEX_WAYS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ORDER_SLOTS; slot++) begin
        shadow_live[slot]  <= 1'b0;
        shadow_known[slot] <= 1'b0;
      end
      for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
        for (int bucket = 0; bucket < INDEX_BUCKETS; bucket++) begin
          for (int way = 0; way < INDEX_WAYS; way++) begin
            way_owner[table_index][bucket][way] <= -1;
          end
        end
      end
    end else begin
      if (new_commit_s22) begin
        assert (!shadow_live[free_head_slot])
        else $error("slot %0d allocated while live", free_head_slot);
        assert (!shadow_known[free_head_slot]
                || shadow_generation[free_head_slot] == free_head_generation)
        else
          $error(
              "slot %0d allocated with generation %0d, freed as %0d",
              free_head_slot,
              free_head_generation,
              shadow_generation[free_head_slot]
          );
        assert (way_owner[placement_s22.table_id][placement_s22.bucket][placement_s22.way] < 0)
        else $error("index way taken twice");
        shadow_live[free_head_slot] <= 1'b1;
        shadow_known[free_head_slot] <= 1'b1;
        shadow_generation[free_head_slot] <= free_head_generation;
        way_owner[placement_s22.table_id][placement_s22.bucket][placement_s22.way]
            <= int'(free_head_slot);
      end
      if (end_commit_s22) begin
        assert (shadow_live[track_c.slot])
        else $error("slot %0d ended while free", track_c.slot);
        assert (way_owner[track_c.location.table_id][track_c.location.bucket]
                [track_c.location.way] == int'(track_c.slot))
        else $error("slot %0d removed from a way it does not own", track_c.slot);
        shadow_live[track_c.slot] <= 1'b0;
        shadow_generation[track_c.slot] <= shadow_generation[track_c.slot] + 1'b1;
        way_owner[track_c.location.table_id][track_c.location.bucket][track_c.location.way] <= -1;
      end
      if (store_write_s22 && !new_commit_s22) begin
        assert (shadow_live[store_slot_s22])
        else $error("state written for free slot %0d", store_slot_s22);
        assert (state_write_s22.generation == (end_commit_s22 ?
            shadow_generation[store_slot_s22] + 1'b1 : shadow_generation[store_slot_s22]))
        else $error("generation of slot %0d changed without a free", store_slot_s22);
      end
    end
  end

endmodule

bind wptr_order wptr_order_checker u_wptr_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .track_s1(track_s1),
    .track_c(track_s22),
    .decision_order_accept_s22(decision_order_accept_s22),
    .new_commit_s22(new_commit_s22),
    .end_commit_s22(end_commit_s22),
    .setter_commit_s22(setter_commit_s22),
    .free_head_valid(free_head_valid),
    .free_head_slot(free_head_slot),
    .free_head_generation(free_head_generation),
    .placement_valid_s22(placement_valid_s22),
    .placement_s22(placement_s22),
    .store_write_s22(store_write_s22),
    .store_slot_s22(store_slot_s22),
    .state_write_s22(state_write_s22),
    .live_count_q(live_count_q)
);
