// Two-choice bucketed hash table occupancy.
class wptr_model_hash #(
    int unsigned BUCKET_BITS = 14,
    int unsigned WAYS = 8
);

  localparam int unsigned BUCKETS = 1 << BUCKET_BITS;

  bit [WAYS-1:0] used[2][BUCKETS];

  function new();
    clear();
  endfunction

  function void clear();
    for (int table_index = 0; table_index < 2; table_index++) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) used[table_index][bucket] = '0;
    end
  endfunction

  function int unsigned bucket_of(input logic [31:0] hash, input int table_index);
    return (table_index == 0) ? int'(hash[BUCKET_BITS-1:0]) : int'(hash[2*BUCKET_BITS-1:BUCKET_BITS]);
  endfunction

  function int unsigned fill(input int table_index, input int unsigned bucket);
    return $countones(used[table_index][bucket]);
  endfunction

  function bit both_full(input logic [31:0] hash);
    return fill(0, bucket_of(hash, 0)) == WAYS && fill(1, bucket_of(hash, 1)) == WAYS;
  endfunction

  // Fewer used ways wins, table 0 on a tie, then the lowest free way.
  function bit insert(input logic [31:0] hash, output int table_index, output int unsigned bucket,
                      output int unsigned way);
    int unsigned fill_0 = fill(0, bucket_of(hash, 0));
    int unsigned fill_1 = fill(1, bucket_of(hash, 1));
    table_index = 0;
    bucket = 0;
    way = 0;
    if (fill_0 == WAYS && fill_1 == WAYS) return 1'b0;
    table_index = (fill_1 < fill_0) ? 1 : 0;
    bucket = bucket_of(hash, table_index);
    for (int candidate = WAYS - 1; candidate >= 0; candidate--) begin
      if (!used[table_index][bucket][candidate]) way = candidate;
    end
    used[table_index][bucket][way] = 1'b1;
    return 1'b1;
  endfunction

  function bit remove(input int table_index, input int unsigned bucket, input int unsigned way);
    if (!used[table_index][bucket][way]) return 1'b0;
    used[table_index][bucket][way] = 1'b0;
    return 1'b1;
  endfunction

endclass
