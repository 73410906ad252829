// Client-ID index: two hashed tables of eight-way buckets with per-way valid bits.
module wptr_order_index
  import wptr_pkg::*;
  import wptr_order_pkg::*;
#(
    parameter int unsigned BUCKETS = INDEX_BUCKETS  // RAM depth, smaller only for timing runs
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   init_active,
    // verilator lint_off UNUSEDSIGNAL
    input  logic            [11:0] init_address,                      // the bitmap has 2,048 words
    // verilator lint_on UNUSEDSIGNAL
    // key lookup
    input  logic                   lookup_valid_s1,
    input  session_t               lookup_session_s1,
    input  client_id_t             lookup_client_order_id_s1,
    input  index_bucket_t          lookup_bucket0_s1,
    input  index_bucket_t          lookup_bucket1_s1,
    output logic                   index_hit_s3,
    output slot_t                  index_slot_s3,
    output generation_t            index_generation_s3,
    // occupancy and updates
    input  index_update_e          update_s18,
    input  index_bucket_t          update_bucket0_s18,
    input  index_bucket_t          update_bucket1_s18,
    input  index_location_t        update_location_s18,
    output logic                   index_full_if_ahead_commits_s20,
    output logic                   index_full_if_ahead_rejected_s20,
    input  logic                   decision_order_accept_s22,
    input  logic                   commit_s22,
    input  index_entry_t           insert_entry_s22,
    output index_location_t        placement_s22,
    output logic                   placement_valid_s22
);

  localparam int unsigned ENTRY_W = $bits(index_entry_t);
  localparam int unsigned KEY_ADDRESS_W = $clog2(BUCKETS);
  localparam int unsigned WORDS = BUCKETS / BITMAP_BUCKETS;
  localparam int unsigned WORD_ADDRESS_W = $clog2(WORDS);

  typedef struct packed {
    logic            valid;
    bitmap_address_t address;
    bitmap_word_t    data;
  } bitmap_write_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic bitmap_address_t word_of(input index_bucket_t bucket);
    return bucket[INDEX_BUCKET_W-1:BITMAP_SELECT_W];
  endfunction

  function automatic bucket_ways_t ways_of(input bitmap_word_t word, input index_bucket_t bucket);
    return word[bucket[BITMAP_SELECT_W-1:0]*INDEX_WAYS+:INDEX_WAYS];
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [3:0] ways_used(input bucket_ways_t ways);
    logic [3:0] count;
    count = '0;
    for (int way = 0; way < INDEX_WAYS; way++) begin
      count += {3'b0, ways[way]};
    end
    return count;
  endfunction

  function automatic index_way_t lowest_free(input bucket_ways_t ways);
    index_way_t way_found;
    way_found = '0;
    for (int way = INDEX_WAYS - 1; way >= 0; way--) begin
      if (!ways[way]) way_found = index_way_t'(way);
    end
    return way_found;
  endfunction

  // Fewer used ways wins, table 0 on a tie, then the lowest free way.
  function automatic index_location_t place(input bucket_ways_t ways0, input bucket_ways_t ways1,
                                            input index_bucket_t bucket0,
                                            input index_bucket_t bucket1);
    index_location_t location;
    if (ways_used(ways0) <= ways_used(ways1)) begin
      location.table_id = 1'b0;
      location.bucket   = bucket0;
      location.way      = lowest_free(ways0);
    end else begin
      location.table_id = 1'b1;
      location.bucket   = bucket1;
      location.way      = lowest_free(ways1);
    end
    return location;
  endfunction

  // WRITES OF THE COMMITTING TRANSACTION
  bitmap_write_t bitmap_write[INDEX_TABLES];
  bitmap_write_t bitmap_write_q[INDEX_TABLES];
  bitmap_write_t bitmap_write_q2[INDEX_TABLES];
  logic [INDEX_TABLES-1:0] write_valid_q;
  logic [INDEX_TABLES-1:0] write_valid_q2;
  // verilator lint_off UNUSEDSIGNAL
  bitmap_write_t [INDEX_TABLES-1:0] write_data_q;  // valid bit unused, packed to stay registers
  bitmap_write_t [INDEX_TABLES-1:0] write_data_q2;
  // verilator lint_on UNUSEDSIGNAL
  logic key_write;
  index_location_t key_write_location;

  // KEY LOOKUP
  bitmap_address_t update_read_address_s18[INDEX_TABLES];
  bitmap_word_t update_word_s20[INDEX_TABLES];
  index_bucket_t lookup_bucket_s1[INDEX_TABLES];
  index_entry_t way_entry_s3[INDEX_TABLES][INDEX_WAYS];
  bitmap_word_t lookup_word_s3[INDEX_TABLES];

  assign lookup_bucket_s1[0] = lookup_bucket0_s1;
  assign lookup_bucket_s1[1] = lookup_bucket1_s1;

  for (genvar table_index = 0; table_index < INDEX_TABLES; table_index++) begin : g_table
    bitmap_write_t table_write;

    always_comb begin
      table_write = bitmap_write[table_index];
      if (init_active) begin
        table_write.valid   = 1'b1;
        table_write.address = init_address[BITMAP_ADDRESS_W-1:0];
        table_write.data    = '0;
      end
    end

    for (genvar way = 0; way < INDEX_WAYS; way++) begin : g_way
      wptr_ram_1r1w #(
          .DEPTH(BUCKETS),
          .WIDTH(ENTRY_W),
          .READ_LATENCY(1),
          .INPUT_REGISTER(1'b1)
      ) u_key_ram (
          .clk(clk),
          .read_enable(lookup_valid_s1),
          .read_address(lookup_bucket_s1[table_index][KEY_ADDRESS_W-1:0]),
          .read_data(way_entry_s3[table_index][way]),
          .write_enable(key_write && key_write_location.table_id == table_index
                        && key_write_location.way == index_way_t'(way)),
          .write_address(key_write_location.bucket[KEY_ADDRESS_W-1:0]),
          .write_data(insert_entry_s22)
      );
    end

    // Two copies of the valid bits: one for the key lookup and one for the
    // occupancy read at stage 18, because both are read in every cycle.
    wptr_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(BITMAP_WORD_W),
        .READ_LATENCY(1),
        .INPUT_REGISTER(1'b1)
    ) u_lookup_bitmap_ram (
        .clk(clk),
        .read_enable(lookup_valid_s1),
        .read_address(WORD_ADDRESS_W'(word_of(lookup_bucket_s1[table_index]))),
        .read_data(lookup_word_s3[table_index]),
        .write_enable(table_write.valid),
        .write_address(table_write.address[WORD_ADDRESS_W-1:0]),
        .write_data(table_write.data)
    );

    wptr_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(BITMAP_WORD_W),
        .READ_LATENCY(1),
        .INPUT_REGISTER(1'b1)
    ) u_update_bitmap_ram (
        .clk(clk),
        .read_enable(update_s18 != INDEX_KEEP),
        .read_address(update_read_address_s18[table_index][WORD_ADDRESS_W-1:0]),
        .read_data(update_word_s20[table_index]),
        .write_enable(table_write.valid),
        .write_address(table_write.address[WORD_ADDRESS_W-1:0]),
        .write_data(table_write.data)
    );
  end

  // KEY COMPARE
  typedef struct packed {
    session_t      session;
    client_id_t    client_order_id;
    index_bucket_t bucket0;
    index_bucket_t bucket1;
  } lookup_key_t;

  lookup_key_t lookup_key_s2;
  lookup_key_t lookup_key_s3;

  always_ff @(posedge clk) begin
    lookup_key_s2 <= {
      lookup_session_s1, lookup_client_order_id_s1, lookup_bucket0_s1, lookup_bucket1_s1
    };
    lookup_key_s3 <= lookup_key_s2;
  end

  logic hit_s3;
  slot_t hit_slot_s3;
  generation_t hit_generation_s3;

  always_comb begin
    bucket_ways_t valid_ways;
    hit_s3 = 1'b0;
    hit_slot_s3 = '0;
    hit_generation_s3 = '0;
    for (int table_index = INDEX_TABLES - 1; table_index >= 0; table_index--) begin
      valid_ways = ways_of(
        lookup_word_s3[table_index],
        table_index == 0 ? lookup_key_s3.bucket0 : lookup_key_s3.bucket1
      );
      for (int way = INDEX_WAYS - 1; way >= 0; way--) begin
        if (valid_ways[way] && way_entry_s3[table_index][way].session == lookup_key_s3.session
            && way_entry_s3[table_index][way].client_order_id == lookup_key_s3.client_order_id)
        begin
          hit_s3 = 1'b1;
          hit_slot_s3 = way_entry_s3[table_index][way].slot;
          hit_generation_s3 = way_entry_s3[table_index][way].generation;
        end
      end
    end
  end

  assign index_hit_s3 = hit_s3;
  assign index_slot_s3 = hit_slot_s3;
  assign index_generation_s3 = hit_generation_s3;

  // OCCUPANCY READ
  typedef struct packed {
    index_update_e   update;
    index_bucket_t   bucket0;
    index_bucket_t   bucket1;
    index_location_t location;
  } update_request_t;

  typedef struct packed {
    index_bucket_t   bucket0;
    index_bucket_t   bucket1;
    index_location_t location;
  } update_target_t;

  update_request_t request_s20;
  update_request_t request_s21;
  // verilator lint_off UNUSEDSIGNAL
  update_request_t request_s22;  // buckets unused
  // verilator lint_on UNUSEDSIGNAL
  index_update_e   update_s19;
  index_update_e   update_s20;
  index_update_e   update_s21;
  index_update_e   update_s22;
  update_target_t  target_s19;
  update_target_t  target_s20;
  update_target_t  target_s21;
  update_target_t  target_s22;

  always_comb begin
    update_read_address_s18[0] = word_of(update_bucket0_s18);
    update_read_address_s18[1] = word_of(update_bucket1_s18);
    if (update_s18 == INDEX_REMOVE) begin
      update_read_address_s18[update_location_s18.table_id] = word_of(update_location_s18.bucket);
    end
  end

  // Only the update kind is reset. The rest loads with a kind other than keep.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s19 <= INDEX_KEEP;
      update_s20 <= INDEX_KEEP;
      update_s21 <= INDEX_KEEP;
      update_s22 <= INDEX_KEEP;
    end else begin
      update_s19 <= update_s18;
      update_s20 <= update_s19;
      update_s21 <= update_s20;
      update_s22 <= update_s21;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s18 != INDEX_KEEP) begin
      target_s19 <= '{
          bucket0: update_bucket0_s18,
          bucket1: update_bucket1_s18,
          location: update_location_s18
      };
    end
    if (update_s19 != INDEX_KEEP) begin
      target_s20 <= target_s19;
    end
    if (update_s20 != INDEX_KEEP) begin
      target_s21 <= target_s20;
    end
    if (update_s21 != INDEX_KEEP) begin
      target_s22 <= target_s21;
    end
  end

  function automatic update_request_t request_of(input index_update_e update,
                                                 input update_target_t target);
    return
    '{
        update: update,
        bucket0: target.bucket0,
        bucket1: target.bucket1,
        location: target.location
    }
    ;
  endfunction

  assign request_s20 = request_of(update_s20, target_s20);
  assign request_s21 = request_of(update_s21, target_s21);
  assign request_s22 = request_of(update_s22, target_s22);

  // Address of each table word a request touches
  function automatic bitmap_address_t request_word(input update_request_t request,
                                                   input int table_index);
    if (request.update == INDEX_REMOVE && request.location.table_id == 1'(table_index)) begin
      return word_of(request.location.bucket);
    end
    return word_of(table_index == 0 ? request.bucket0 : request.bucket1);
  endfunction

  function automatic bitmap_word_t merge_write(
      input bitmap_word_t word, input bitmap_address_t address, input bitmap_write_t write);
    return (write.valid && write.address == address) ? write.data : word;
  endfunction

  // STAGE 20: WORDS AS OF THE TRANSACTION AHEAD, AND ITS TWO OUTCOMES
  index_location_t placement_s21;
  logic placement_valid_s21;
  bitmap_word_t word_s20[INDEX_TABLES];
  bucket_ways_t ways_if_commits[INDEX_TABLES];
  bucket_ways_t ways_if_rejected[INDEX_TABLES];
  index_location_t placement_if_commits_s20;
  index_location_t placement_if_rejected_s20;
  logic full_if_commits_s20;
  logic full_if_rejected_s20;

  always_comb begin
    index_bucket_t   bucket;
    bitmap_address_t address;
    for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
      bucket = table_index == 0 ? request_s20.bucket0 : request_s20.bucket1;
      address = request_word(request_s20, table_index);
      // The read was presented at stage 18, so it misses the writes of the
      // last three cycles. They are merged oldest first.
      word_s20[table_index] = update_word_s20[table_index];
      word_s20[table_index] =
          merge_write(word_s20[table_index], address, bitmap_write_q2[table_index]);
      word_s20[table_index] =
          merge_write(word_s20[table_index], address, bitmap_write_q[table_index]);
      word_s20[table_index] =
          merge_write(word_s20[table_index], address, bitmap_write[table_index]);
      ways_if_rejected[table_index] = ways_of(word_s20[table_index], bucket);

      // A removal ahead is a report and happens in both outcomes.
      if (request_s21.update == INDEX_REMOVE && request_s21.location.table_id == 1'(table_index)
          && request_s21.location.bucket == bucket) begin
        ways_if_rejected[table_index][request_s21.location.way] = 1'b0;
      end
      ways_if_commits[table_index] = ways_if_rejected[table_index];
      if (request_s21.update == INDEX_INSERT && placement_valid_s21
          && placement_s21.table_id == 1'(table_index) && placement_s21.bucket == bucket) begin
        ways_if_commits[table_index][placement_s21.way] = 1'b1;
      end
    end

    full_if_commits_s20 = &ways_if_commits[0] && &ways_if_commits[1];
    full_if_rejected_s20 = &ways_if_rejected[0] && &ways_if_rejected[1];
    placement_if_commits_s20 =
        place(ways_if_commits[0], ways_if_commits[1], request_s20.bucket0, request_s20.bucket1);
    placement_if_rejected_s20 =
        place(ways_if_rejected[0], ways_if_rejected[1], request_s20.bucket0, request_s20.bucket1);
  end

  assign index_full_if_ahead_commits_s20  = full_if_commits_s20;
  assign index_full_if_ahead_rejected_s20 = full_if_rejected_s20;

  // STAGE 21
  index_location_t placement_if_commits_s21;
  index_location_t placement_if_rejected_s21;
  logic full_if_commits_s21;
  logic full_if_rejected_s21;
  bitmap_word_t word_s21_q[INDEX_TABLES];
  bitmap_word_t word_s21[INDEX_TABLES];


  always_ff @(posedge clk) begin
    placement_if_commits_s21 <= placement_if_commits_s20;
    placement_if_rejected_s21 <= placement_if_rejected_s20;
    full_if_commits_s21 <= full_if_commits_s20;
    full_if_rejected_s21 <= full_if_rejected_s20;
    word_s21_q <= word_s20;
  end

  assign placement_s21 = decision_order_accept_s22 ? placement_if_commits_s21 :
      placement_if_rejected_s21;
  assign placement_valid_s21 = decision_order_accept_s22 ? !full_if_commits_s21 :
      !full_if_rejected_s21;

  always_comb begin
    bitmap_address_t address;
    for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
      address = request_word(request_s21, table_index);
      word_s21[table_index] =
          merge_write(word_s21_q[table_index], address, bitmap_write[table_index]);
    end
  end

  // STAGE 22: COMMIT
  bitmap_word_t word_s22[INDEX_TABLES];

  always_ff @(posedge clk) begin
    placement_s22 <= placement_s21;
    placement_valid_s22 <= placement_valid_s21;
    word_s22 <= word_s21;
  end

  assign key_write = commit_s22 && request_s22.update == INDEX_INSERT;
  assign key_write_location = placement_s22;

  always_comb begin
    index_location_t location;
    location = request_s22.update == INDEX_REMOVE ? request_s22.location : placement_s22;
    for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
      bitmap_write[table_index].valid = commit_s22 && request_s22.update != INDEX_KEEP
          && location.table_id == 1'(table_index);
      bitmap_write[table_index].address = word_of(location.bucket);
      bitmap_write[table_index].data = word_s22[table_index];
      bitmap_write[table_index].data[int'(location.bucket[BITMAP_SELECT_W-1:0])*INDEX_WAYS
          +int'(location.way)] = request_s22.update == INDEX_INSERT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= '0;
      write_valid_q2 <= '0;
    end else begin
      for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
        write_valid_q[table_index] <= bitmap_write[table_index].valid;
      end
      write_valid_q2 <= write_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
      if (bitmap_write[table_index].valid) begin
        write_data_q[table_index] <= bitmap_write[table_index];
      end
      if (write_valid_q[table_index]) begin
        write_data_q2[table_index] <= write_data_q[table_index];
      end
    end
  end

  always_comb begin
    for (int table_index = 0; table_index < INDEX_TABLES; table_index++) begin
      bitmap_write_q[table_index] = write_data_q[table_index];
      bitmap_write_q[table_index].valid = write_valid_q[table_index];
      bitmap_write_q2[table_index] = write_data_q2[table_index];
      bitmap_write_q2[table_index].valid = write_valid_q2[table_index];
    end
  end

endmodule
