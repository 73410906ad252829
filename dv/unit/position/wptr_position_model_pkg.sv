// Serial reference model of the position store, written from the specification.
package wptr_position_model_pkg;
  import wptr_pkg::*;

  typedef logic signed [199:0] wide_t;  // exact for every sum below
  typedef logic [27:0] model_key_t;  // {account, instrument}
  typedef logic [15:0] model_slot_t;  // {table, bucket}

  localparam int unsigned WAYS = 4;
  localparam open_notional_t SUM_MAX = '1;

  // CRC-32C
  // Reflected Castagnoli, table driven, one byte at a time.
  bit [31:0] crc_table[256];
  bit crc_table_ready = 1'b0;

  function automatic void crc_build();
    for (int value = 0; value < 256; value++) begin
      bit [31:0] entry = 32'(value);
      repeat (8) entry = entry[0] ? (entry >> 1) ^ 32'h82F6_3B78 : entry >> 1;
      crc_table[value] = entry;
    end
    crc_table_ready = 1'b1;
  endfunction

  function automatic bit [31:0] crc32c(byte unsigned data[]);
    bit [31:0] state = 32'hFFFF_FFFF;
    if (!crc_table_ready) crc_build();
    foreach (data[index]) state = crc_table[state[7:0]^data[index]] ^ (state >> 8);
    return ~state;
  endfunction

  function automatic bit [31:0] key_hash(bit [11:0] account, bit [15:0] instrument);
    byte unsigned data[] = new[4];
    data[0] = account[7:0];
    data[1] = 8'(account >> 8);
    data[2] = instrument[7:0];
    data[3] = instrument[15:8];
    return crc32c(data);
  endfunction

  function automatic bit [14:0] key_bucket(bit [11:0] account, bit [15:0] instrument, bit choice);
    bit [31:0] hash = key_hash(account, instrument);
    return choice ? hash[29:15] : hash[14:0];
  endfunction

  // NOTIONAL
  function automatic notional_t notional(price_t price, quantity_t quantity, m9_t m9);
    bit [63:0] magnitude = price < 0 ? 64'(-price) : 64'(price);
    return NOTIONAL_W'(magnitude) * NOTIONAL_W'(quantity) * NOTIONAL_W'(m9);
  endfunction

  function automatic wide_t scaled_limit(limit_t limit);
    return wide_t'(limit) * 100000;
  endfunction

  // ONE TRANSACTION, AS THE MODEL NEEDS IT
  typedef struct {
    exposure_kind_e kind;
    bit [11:0] account;
    bit [15:0] instrument;
    bit [9:0] group;
    bit [7:0] firm;
    side_e side;
    bit insert;
    bit replace;
    quantity_t increase;
    notional_t notional_a;
    notional_t notional_b;
    notional_t base;  // reservation a replace compares against
    notional_mode_e mode;
    logic signed [64:0] net_change;
    logic [1:0][64:0] quantity_change;  // [ahead committed], signed
    logic [1:0][EXTRA_NOTIONAL_W-1:0] extra_release;
    bit [63:0] long_limit;
    bit [63:0] short_limit;
    limit_t account_limit;
    limit_t group_limit;
    limit_t firm_limit;
  } model_txn_t;

  function automatic model_txn_t empty_txn();
    model_txn_t txn;
    txn.kind = EXPOSURE_NONE;
    txn.account = '0;
    txn.instrument = '0;
    txn.group = '0;
    txn.firm = '0;
    txn.side = SIDE_BUY;
    txn.insert = 1'b0;
    txn.replace = 1'b0;
    txn.increase = '0;
    txn.notional_a = '0;
    txn.notional_b = '0;
    txn.base = '0;
    txn.mode = NOTIONAL_KEEP;
    txn.net_change = '0;
    txn.quantity_change = '0;
    txn.extra_release = '0;
    txn.long_limit = '0;
    txn.short_limit = '0;
    txn.account_limit = '0;
    txn.group_limit = '0;
    txn.firm_limit = '0;
    return txn;
  endfunction

  // STATE
  typedef struct {
    bit choice;
    bit [14:0] bucket;
    int way;
    bit [63:0] open_buy;
    bit [63:0] open_sell;
    bit signed [63:0] net;
  } model_entry_t;

  model_entry_t entries[model_key_t];
  bit [WAYS-1:0] slots_used[model_slot_t];
  open_notional_t account_sum[ACCOUNTS];
  open_notional_t group_sum[GROUPS];
  open_notional_t firm_sum[FIRMS];

  function automatic void clear();
    entries.delete();
    slots_used.delete();
    foreach (account_sum[index]) account_sum[index] = '0;
    foreach (group_sum[index]) group_sum[index] = '0;
    foreach (firm_sum[index]) firm_sum[index] = '0;
  endfunction

  function automatic model_key_t key_of(bit [11:0] account, bit [15:0] instrument);
    return {account, instrument};
  endfunction

  function automatic bit [WAYS-1:0] used(bit choice, bit [14:0] bucket);
    model_slot_t slot = {choice, bucket};
    return slots_used.exists(slot) ? slots_used[slot] : '0;
  endfunction

  function automatic int used_count(bit choice, bit [14:0] bucket);
    return $countones(used(choice, bucket));
  endfunction

  function automatic notional_t notional_increase(model_txn_t txn);
    if (!txn.replace) return txn.notional_a;
    return txn.notional_a > txn.base ? txn.notional_a - txn.base : '0;
  endfunction

  function automatic wide_t report_change(model_txn_t txn, bit ahead_committed);
    wide_t change;
    case (txn.mode)
      NOTIONAL_RELEASE_A: change = -wide_t'(txn.notional_a);
      NOTIONAL_RELEASE_B: change = -wide_t'(txn.notional_b);
      NOTIONAL_SETTLE: change = wide_t'(txn.notional_a) - wide_t'(txn.notional_b);
      default: change = '0;
    endcase
    return change - wide_t'(txn.extra_release[ahead_committed]);
  endfunction

  function automatic open_notional_t clamp(open_notional_t sum, wide_t change);
    wide_t exact = wide_t'(sum) + change;
    if (exact < 0) return '0;
    if (exact > wide_t'(SUM_MAX)) return SUM_MAX;
    return exact[127:0];
  endfunction

  // VOTE
  function automatic reason_mask_t vote(model_txn_t txn);
    reason_mask_t reasons = '0;
    model_key_t key = key_of(txn.account, txn.instrument);
    bit found = entries.exists(key);
    wide_t open_buy = found ? wide_t'(entries[key].open_buy) : '0;
    wide_t open_sell = found ? wide_t'(entries[key].open_sell) : '0;
    wide_t net = found ? wide_t'(entries[key].net) : '0;
    wide_t increase = wide_t'(txn.increase);
    notional_t delta = notional_increase(txn);

    if (txn.kind != EXPOSURE_CHECK) return '0;

    if (txn.increase != 0) begin
      if (txn.side == SIDE_BUY && net + open_buy + increase > wide_t'(txn.long_limit))
        reasons[REASON_POSITION_LIMIT] = 1'b1;
      if (txn.side == SIDE_SELL && open_sell + increase - net > wide_t'(txn.short_limit))
        reasons[REASON_POSITION_LIMIT] = 1'b1;
    end

    if (delta != 0) begin
      if (wide_t'(account_sum[txn.account]) + wide_t'(delta) > scaled_limit(txn.account_limit))
        reasons[REASON_ACCOUNT_OPEN_LIMIT] = 1'b1;
      if (wide_t'(group_sum[txn.group]) + wide_t'(delta) > scaled_limit(txn.group_limit))
        reasons[REASON_GROUP_OPEN_LIMIT] = 1'b1;
      if (wide_t'(firm_sum[txn.firm]) + wide_t'(delta) > scaled_limit(txn.firm_limit))
        reasons[REASON_FIRM_OPEN_LIMIT] = 1'b1;
    end

    if (txn.insert && !found && used_count(
            0, key_bucket(txn.account, txn.instrument, 0)
        ) == WAYS && used_count(
            1, key_bucket(txn.account, txn.instrument, 1)
        ) == WAYS)
      reasons[REASON_POSITION_BUCKET_FULL] = 1'b1;

    return reasons;
  endfunction

  // COMMIT
  // Returns 0 when the transaction needs an entry that cannot be placed.
  function automatic bit commit(model_txn_t txn, bit ahead_committed);
    model_key_t key = key_of(txn.account, txn.instrument);
    wide_t level_change;
    logic signed [64:0] quantity;
    bit placed = 1'b1;

    if (txn.kind == EXPOSURE_CHECK) begin
      level_change = wide_t'(notional_increase(txn));
      quantity = 65'(txn.increase);
    end else if (txn.kind == EXPOSURE_APPLY) begin
      level_change = report_change(txn, ahead_committed);
      quantity = $signed(txn.quantity_change[ahead_committed]);
    end else begin
      return 1'b1;
    end

    if (!entries.exists(key)) begin
      bit [14:0] bucket0 = key_bucket(txn.account, txn.instrument, 0);
      bit [14:0] bucket1 = key_bucket(txn.account, txn.instrument, 1);
      int count0 = used_count(0, bucket0);
      int count1 = used_count(1, bucket1);
      if (count0 == WAYS && count1 == WAYS) begin
        placed = 1'b0;
      end else begin
        model_entry_t entry;
        bit [WAYS-1:0] taken;
        entry.choice = count1 < count0;
        entry.bucket = entry.choice ? bucket1 : bucket0;
        taken = used(entry.choice, entry.bucket);
        entry.way = 0;
        while (taken[entry.way]) entry.way++;
        taken[entry.way] = 1'b1;
        slots_used[{entry.choice, entry.bucket}] = taken;
        entry.open_buy = '0;
        entry.open_sell = '0;
        entry.net = '0;
        entries[key] = entry;
      end
    end

    if (placed) begin
      model_entry_t entry = entries[key];
      if (txn.side == SIDE_BUY) entry.open_buy += quantity[63:0];
      else entry.open_sell += quantity[63:0];
      if (txn.kind == EXPOSURE_APPLY) entry.net += txn.net_change[63:0];
      entries[key] = entry;
      if (txn.kind == EXPOSURE_APPLY && entry.open_buy == 0 && entry.open_sell == 0 &&
          entry.net == 0) begin
        bit [WAYS-1:0] taken = used(entry.choice, entry.bucket);
        taken[entry.way] = 1'b0;
        slots_used[{entry.choice, entry.bucket}] = taken;
        entries.delete(key);
      end
    end

    account_sum[txn.account] = clamp(account_sum[txn.account], level_change);
    group_sum[txn.group] = clamp(group_sum[txn.group], level_change);
    firm_sum[txn.firm] = clamp(firm_sum[txn.firm], level_change);
    return placed;
  endfunction

  // HYPOTHESES
  // The state a transaction can touch, saved around a trial commit.
  typedef struct {
    model_key_t key;
    bit found;
    model_entry_t entry;
    bit [WAYS-1:0] used0;
    bit [WAYS-1:0] used1;
    bit [14:0] bucket0;
    bit [14:0] bucket1;
    bit [11:0] account;
    bit [9:0] group;
    bit [7:0] firm;
    open_notional_t account_value;
    open_notional_t group_value;
    open_notional_t firm_value;
  } snapshot_t;

  function automatic snapshot_t save(model_txn_t txn);
    snapshot_t snapshot;
    snapshot.key   = key_of(txn.account, txn.instrument);
    snapshot.found = entries.exists(snapshot.key);
    if (snapshot.found) snapshot.entry = entries[snapshot.key];
    snapshot.bucket0 = key_bucket(txn.account, txn.instrument, 0);
    snapshot.bucket1 = key_bucket(txn.account, txn.instrument, 1);
    snapshot.used0 = used(0, snapshot.bucket0);
    snapshot.used1 = used(1, snapshot.bucket1);
    snapshot.account = txn.account;
    snapshot.group = txn.group;
    snapshot.firm = txn.firm;
    snapshot.account_value = account_sum[txn.account];
    snapshot.group_value = group_sum[txn.group];
    snapshot.firm_value = firm_sum[txn.firm];
    return snapshot;
  endfunction

  function automatic void restore(snapshot_t snapshot);
    if (snapshot.found) entries[snapshot.key] = snapshot.entry;
    else if (entries.exists(snapshot.key)) entries.delete(snapshot.key);
    slots_used[{1'b0, snapshot.bucket0}] = snapshot.used0;
    slots_used[{1'b1, snapshot.bucket1}] = snapshot.used1;
    account_sum[snapshot.account] = snapshot.account_value;
    group_sum[snapshot.group] = snapshot.group_value;
    firm_sum[snapshot.firm] = snapshot.firm_value;
  endfunction

  // QUERY
  function automatic position_query_t query(bit [11:0] account, bit [15:0] instrument,
                                            bit [9:0] group, bit [7:0] firm);
    position_query_t result = '0;
    model_key_t key = key_of(account, instrument);
    if (entries.exists(key)) begin
      result.found = 1'b1;
      result.open_buy = entries[key].open_buy;
      result.open_sell = entries[key].open_sell;
      result.net = entries[key].net;
    end
    result.account_open = account_sum[account];
    result.group_open = group_sum[group];
    result.firm_open = firm_sum[firm];
    return result;
  endfunction

endpackage
