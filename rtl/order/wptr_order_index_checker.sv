// Assertions for wptr_order_index.
module wptr_order_index_checker
  import wptr_pkg::*;
  import wptr_order_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            lookup_valid_s1,
    input index_entry_t    way_entry_s3             [INDEX_TABLES][INDEX_WAYS],
    input bitmap_word_t    lookup_word_s3           [INDEX_TABLES],
    input index_bucket_t   lookup_bucket0_s3,
    input index_bucket_t   lookup_bucket1_s3,
    input session_t        lookup_session_s3,
    input client_id_t      lookup_client_order_id_s3,
    input logic            commit_s22,
    input index_update_e   update_s22,
    input index_location_t location_s22,
    input index_location_t placement_s22,
    input logic            placement_valid_s22,
    input bitmap_word_t    word_s22                 [INDEX_TABLES]
);

  logic [2:1] lookup_valid_q;
  int matches_s3;
  logic insert_way_used;
  logic remove_way_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= '0;
    end else begin
      lookup_valid_q <= {lookup_valid_q[1], lookup_valid_s1};
    end
  end

  always_comb begin
    index_bucket_t bucket;
    matches_s3 = 0;
    for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
      bucket = table_index == 0 ? lookup_bucket0_s3 : lookup_bucket1_s3;
      for (int way = 0; way < INDEX_WAYS; way++) begin
        if (lookup_word_s3[table_index][bucket[BITMAP_SELECT_W-1:0]*INDEX_WAYS+way]
            && way_entry_s3[table_index][way].session == lookup_session_s3
            && way_entry_s3[table_index][way].client_order_id == lookup_client_order_id_s3) begin
          matches_s3++;
        end
      end
    end
    insert_way_used = word_s22[placement_s22.table_id][placement_s22.bucket[BITMAP_SELECT_W-1:0]
        *INDEX_WAYS+int'(placement_s22.way)];
    remove_way_used = word_s22[location_s22.table_id][location_s22.bucket[BITMAP_SELECT_W-1:0]
        *INDEX_WAYS+int'(location_s22.way)];
  end

  // KEYS
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_q[2] |-> matches_s3 <= 1)
  else $error("key found in %0d ways", matches_s3);

  // UPDATES
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_s22 && update_s22 == INDEX_INSERT |-> placement_valid_s22 && !insert_way_used)
  else $error("insert into a used way");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_s22 && update_s22 == INDEX_REMOVE |-> remove_way_used)
  else $error("removal of a free way");

  assert property (@(posedge clk) disable iff (!rst_n) commit_s22 |-> update_s22 != INDEX_KEEP)
  else $error("index commit without an update");

endmodule

bind wptr_order_index wptr_order_index_checker u_wptr_order_index_checker (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid_s1(lookup_valid_s1),
    .way_entry_s3(way_entry_s3),
    .lookup_word_s3(lookup_word_s3),
    .lookup_bucket0_s3(lookup_key_s3.bucket0),
    .lookup_bucket1_s3(lookup_key_s3.bucket1),
    .lookup_session_s3(lookup_key_s3.session),
    .lookup_client_order_id_s3(lookup_key_s3.client_order_id),
    .commit_s22(commit_s22),
    .update_s22(request_s22.update),
    .location_s22(request_s22.location),
    .placement_s22(placement_s22),
    .placement_valid_s22(placement_valid_s22),
    .word_s22(word_s22)
);
