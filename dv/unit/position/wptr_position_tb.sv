// Unit testbench for wptr_position, driven as the pipeline drives it.
module wptr_position_tb;
  import wptr_pkg::*;
  import wptr_position_model_pkg::*;

  localparam int PIPE_LAST = 24;
  localparam int REPORT_MIN_AGE = 24;
  localparam int YOUNG_MIN = 3;
  localparam int YOUNG_MAX = 24;
  localparam int RANDOM_TRANSACTIONS = 22_000;
  localparam int RANDOM_RESET_AT = 9_000;
  localparam int DRAIN_CYCLES = 30;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int KEY_SEARCH_TRIES = 4_000_000;
  localparam logic [EXTRA_NOTIONAL_W-1:0] EXTRA_MAX = '1;
  localparam bit [63:0] POSITION_LIMIT_HIGH = 64'h0000_0FFF_FFFF_FFFF;
  localparam limit_t OPEN_LIMIT_HIGH = '1;

  // CASES
  localparam int CASE_SAME_KEY = 0;
  localparam int CASE_BUCKET_FULL = 1;
  localparam int CASE_BUCKET_BACK_TO_BACK = 2;
  localparam int CASE_LIMIT_EDGES = 3;
  localparam int CASE_SATURATION = 4;
  localparam int CASE_REPLACE_BASE = 5;
  localparam int CASE_APPLY_BEHIND_REPLACE = 6;
  localparam int CASE_RANDOM = 7;
  localparam int CASE_FINAL_STATE = 8;
  localparam int CASES = 9;

  function automatic string case_label(int index);
    case (index)
      CASE_SAME_KEY: return "same_key_back_to_back";
      CASE_BUCKET_FULL: return "both_buckets_full_release_insert";
      CASE_BUCKET_BACK_TO_BACK: return "inserts_one_bucket_back_to_back";
      CASE_LIMIT_EDGES: return "limits_at_over_under_headroom";
      CASE_SATURATION: return "level_saturation_and_clamp";
      CASE_REPLACE_BASE: return "replace_young_and_index_base";
      CASE_APPLY_BEHIND_REPLACE: return "apply_behind_replace_same_order";
      CASE_RANDOM: return "random_with_reset";
      CASE_FINAL_STATE: return "final_state_queries";
      default: return "unknown";
    endcase
  endfunction

  // CLOCK AND UNIT
  logic clk;
  logic rst_n = 1'b0;
  logic init_active;
  logic [11:0] init_address;
  txn_t txn_s1;
  level_select_t levels_s7;
  account_attr_t attr_s7;
  level_limits_t group_limits_s10;
  level_limits_t firm_limits_s10;
  arith_out_t arith_s19;
  position_op_t op_s19;
  position_apply_t apply_s20;
  vote_t vote_s21;
  logic accept_s22;
  logic [EXTRA_NOTIONAL_W-1:0] extra_notional_s21;
  logic [EXTRA_NOTIONAL_W-1:0] extra_notional_s22;
  position_query_t query_result;
  logic query_valid;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  wptr_position dut (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .init_active                      (init_active),
      .init_address                     (init_address),
      .sequencer_position_txn_s1        (txn_s1),
      .decision_position_levels_s7      (levels_s7),
      .account_decision_attr_s7         (attr_s7),
      .account_decision_group_limits_s10(group_limits_s10),
      .account_decision_firm_limits_s10 (firm_limits_s10),
      .arith_decision_result_s19        (arith_s19),
      .order_position_op_s19            (op_s19),
      .order_position_apply_s20         (apply_s20),
      .position_decision_vote_s21       (vote_s21),
      .decision_position_accept_s22     (accept_s22),
      .position_order_extra_notional_s21(extra_notional_s21),
      .position_order_extra_notional_s22(extra_notional_s22),
      .position_csr_query               (query_result),
      .position_csr_query_valid         (query_valid)
  );

  // CONFIGURATION
  bit [9:0] account_group[ACCOUNTS];
  bit [7:0] account_firm[ACCOUNTS];
  bit [63:0] long_limit[ACCOUNTS];
  bit [63:0] short_limit[ACCOUNTS];
  limit_t account_open_limit[ACCOUNTS];
  limit_t group_open_limit[GROUPS];
  limit_t firm_open_limit[FIRMS];
  m9_t instrument_m9[INSTRUMENTS];
  int other_pass_percent;

  function automatic void set_account(bit [11:0] account, bit [9:0] group, bit [7:0] firm,
                                      bit [63:0] long_value, bit [63:0] short_value,
                                      limit_t open_value);
    account_group[account] = group;
    account_firm[account] = firm;
    long_limit[account] = long_value;
    short_limit[account] = short_value;
    account_open_limit[account] = open_value;
  endfunction

  // ORDERS
  localparam int ORDER_UNDECIDED = 0;
  localparam int ORDER_ACCEPTED = 1;
  localparam int ORDER_REJECTED = 2;

  typedef struct {
    longint new_cycle;
    bit [11:0] account;
    bit [15:0] instrument;
    bit [9:0] group;
    bit [7:0] firm;
    side_e side;
    m9_t m9;
    price_t price;
    quantity_t total;
    quantity_t filled;
    notional_t own_notional;
    int decided;
    bit live;  // no report sequenced so far ends it
    bit ended;  // an ending report has passed stage 20
    bit pending;
    price_t pending_price;
    quantity_t pending_total;
    quantity_t extra_quantity;
    notional_t extra_notional;
    longint pending_cycle;
    bit pending_answered;
    bit replace_in_flight;
  } tb_order_t;

  tb_order_t orders[int];
  int live_ids[$];
  int next_order;

  // TRANSACTIONS
  typedef enum int {
    CATEGORY_BUBBLE,
    CATEGORY_NEW,
    CATEGORY_REPLACE,
    CATEGORY_REPORT,
    CATEGORY_QUERY,
    CATEGORY_OTHER,
    CATEGORY_SYNTHETIC
  } category_e;

  typedef enum int {
    REPORT_PARTIAL,
    REPORT_FILL_END,
    REPORT_CANCELED,
    REPORT_ACK_SETTLE,
    REPORT_ACK_END,
    REPORT_REJECT,
    REPORT_NOTHING
  } report_e;

  typedef struct {
    bit valid;
    longint cycle;
    category_e category;
    report_e report;
    int order;
    model_txn_t model;
    bit [14:0] bucket0;
    bit [14:0] bucket1;
    bit op_valid;
    bit young_base;
    int young_distance;
    quantity_t fill;
    quantity_t remaining_before;
    quantity_t remaining_after;
    price_t new_price;
    quantity_t new_total;
    quantity_t extra_quantity;
    notional_t extra_notional;
    bit force_reject;
    bit force_accept;
    reason_mask_t expect_commits;
    reason_mask_t expect_rejected;
    bit mask_position_commits;
    reason_mask_t reasons;
    bit accept;
    position_query_t expect_query;
  } tb_txn_t;

  tb_txn_t pipe[PIPE_LAST+1];
  longint stage0_cycle;
  int current_case;
  int case_transactions[CASES];
  int case_votes[CASES];
  int case_queries[CASES];

  // COVERAGE
  int same_key_count;
  int random_count;
  int bucket_full_votes;
  int bucket_full_hypothesis_split;
  int hypotheses_split;
  int apply_hypotheses_split;
  int young_replaces;
  int index_replaces;
  int saturations;
  int clamps;
  int freed_entries;
  int inserts_behind_free;
  int back_to_back_bucket_inserts;
  int accepted_checks;
  int rejected_by_vote;
  int resets;

  function automatic bit touches(tb_txn_t txn);
    return txn.valid && txn.op_valid &&
        (txn.model.kind == EXPOSURE_CHECK || txn.model.kind == EXPOSURE_APPLY);
  endfunction

  function automatic bit is_check(tb_txn_t txn);
    return txn.valid && txn.op_valid && txn.model.kind == EXPOSURE_CHECK;
  endfunction

  function automatic bit is_apply(tb_txn_t txn);
    return txn.valid && txn.op_valid && txn.model.kind == EXPOSURE_APPLY;
  endfunction

  // Accepted, or a report, as the unit reads the decision
  function automatic bit outcome_commits(tb_txn_t txn);
    return txn.valid && (txn.accept || is_apply(txn));
  endfunction

  function automatic bit same_key(tb_txn_t first, tb_txn_t second);
    return first.model.account == second.model.account &&
        first.model.instrument == second.model.instrument;
  endfunction

  // GENERATION
  function automatic tb_txn_t bubble();
    tb_txn_t txn;
    txn.valid = 1'b0;
    txn.cycle = 0;
    txn.category = CATEGORY_BUBBLE;
    txn.report = REPORT_NOTHING;
    txn.order = -1;
    txn.model = empty_txn();
    txn.bucket0 = '0;
    txn.bucket1 = '0;
    txn.op_valid = 1'b0;
    txn.young_base = 1'b0;
    txn.young_distance = 0;
    txn.fill = '0;
    txn.remaining_before = '0;
    txn.remaining_after = '0;
    txn.new_price = '0;
    txn.new_total = '0;
    txn.extra_quantity = '0;
    txn.extra_notional = '0;
    txn.force_reject = 1'b0;
    txn.force_accept = 1'b0;
    txn.expect_commits = '0;
    txn.expect_rejected = '0;
    txn.mask_position_commits = 1'b0;
    txn.reasons = '0;
    txn.accept = 1'b0;
    txn.expect_query = '0;
    return txn;
  endfunction

  function automatic tb_txn_t keyed(category_e category, bit [11:0] account, bit [15:0] instrument,
                                    bit [9:0] group, bit [7:0] firm);
    tb_txn_t txn = bubble();
    txn.valid = 1'b1;
    txn.category = category;
    txn.order = -1;
    txn.op_valid = 1'b1;
    txn.model.account = account;
    txn.model.instrument = instrument;
    txn.model.group = group;
    txn.model.firm = firm;
    txn.model.side = SIDE_BUY;
    txn.model.long_limit = long_limit[account];
    txn.model.short_limit = short_limit[account];
    txn.model.account_limit = account_open_limit[account];
    txn.model.group_limit = group_open_limit[group];
    txn.model.firm_limit = firm_open_limit[firm];
    txn.model.notional_a = NOTIONAL_W'({$urandom(), $urandom()});
    txn.model.notional_b = NOTIONAL_W'({$urandom(), $urandom(), $urandom()});
    txn.bucket0 = key_bucket(account, instrument, 0);
    txn.bucket1 = key_bucket(account, instrument, 1);
    return txn;
  endfunction

  function automatic tb_txn_t new_order(bit [11:0] account, bit [15:0] instrument, side_e side,
                                        price_t price, quantity_t quantity);
    tb_txn_t txn = keyed(
        CATEGORY_NEW, account, instrument, account_group[account], account_firm[account]
    );
    tb_order_t order;
    txn.model.kind = EXPOSURE_CHECK;
    txn.model.side = side;
    txn.model.insert = 1'b1;
    txn.model.increase = quantity;
    txn.model.notional_a = notional(price, quantity, instrument_m9[instrument]);
    order.new_cycle = stage0_cycle;
    order.account = account;
    order.instrument = instrument;
    order.group = account_group[account];
    order.firm = account_firm[account];
    order.side = side;
    order.m9 = instrument_m9[instrument];
    order.price = price;
    order.total = quantity;
    order.filled = '0;
    order.own_notional = txn.model.notional_a;
    order.decided = ORDER_UNDECIDED;
    order.live = 1'b1;
    order.ended = 1'b0;
    order.pending = 1'b0;
    order.pending_answered = 1'b0;
    order.replace_in_flight = 1'b0;
    txn.order = next_order;
    orders[next_order] = order;
    live_ids.push_back(next_order);
    next_order++;
    return txn;
  endfunction

  function automatic bit young(int id);
    longint age = stage0_cycle - orders[id].new_cycle;
    return age >= longint'(YOUNG_MIN) && age <= longint'(YOUNG_MAX);
  endfunction

  function automatic bit can_replace(int id);
    if (!orders.exists(id) || !orders[id].live || orders[id].decided == ORDER_REJECTED) return 1'b0;
    if (young(id)) return 1'b1;
    return stage0_cycle - orders[id].new_cycle > longint'(YOUNG_MAX) &&
        orders[id].decided == ORDER_ACCEPTED;
  endfunction

  function automatic tb_txn_t replace(int id, price_t price, quantity_t total);
    tb_order_t order = orders[id];
    tb_txn_t txn = keyed(
        CATEGORY_REPLACE, order.account, order.instrument, order.group, order.firm
    );
    quantity_t remaining = order.total - order.filled;
    quantity_t new_remaining = total - order.filled;
    txn.order = id;
    txn.model.kind = EXPOSURE_CHECK;
    txn.model.side = order.side;
    txn.model.replace = 1'b1;
    txn.new_price = price;
    txn.new_total = total;
    txn.extra_quantity = new_remaining > remaining ? new_remaining - remaining : '0;
    txn.model.increase = txn.extra_quantity;
    txn.model.notional_a = notional(price, new_remaining, instrument_m9[order.instrument]);
    if (young(id)) begin
      txn.young_base = 1'b1;
      txn.young_distance = 32'(stage0_cycle - order.new_cycle);
      txn.model.base = order.own_notional;
      young_replaces++;
    end else begin
      txn.model.notional_b = notional(order.price, remaining, order.m9);
      txn.model.base = txn.model.notional_b;
      index_replaces++;
    end
    txn.extra_notional = notional_increase(txn.model);
    txn.force_reject = order.pending || order.replace_in_flight;
    orders[id].replace_in_flight = 1'b1;
    return txn;
  endfunction

  function automatic bit can_report(int id);
    return orders.exists(id) && orders[id].live && orders[id].decided == ORDER_ACCEPTED &&
        stage0_cycle - orders[id].new_cycle >= longint'(REPORT_MIN_AGE);
  endfunction

  function automatic bit can_answer(int id);
    return can_report(id) && orders[id].pending && !orders[id].pending_answered &&
        stage0_cycle - orders[id].pending_cycle >= longint'(REPORT_MIN_AGE);
  endfunction

  // Report effects known when it is sequenced. The extra reserve follows at stage 20.
  function automatic tb_txn_t report(int id, report_e kind, quantity_t fill);
    tb_order_t order = orders[id];
    tb_txn_t txn = keyed(CATEGORY_REPORT, order.account, order.instrument, order.group, order.firm);
    quantity_t remaining = order.total - order.filled;
    txn.order = id;
    txn.model.kind = EXPOSURE_APPLY;
    txn.model.side = order.side;
    txn.model.mode = NOTIONAL_KEEP;
    txn.model.net_change = '0;
    txn.remaining_before = remaining;
    txn.fill = fill;
    if (kind == REPORT_PARTIAL && fill >= remaining) kind = REPORT_FILL_END;
    if (kind == REPORT_ACK_SETTLE && order.pending_total <= order.filled) kind = REPORT_ACK_END;
    txn.report = kind;

    case (kind)
      REPORT_PARTIAL: begin
        txn.model.mode = NOTIONAL_RELEASE_A;
        txn.model.notional_a = notional(order.price, fill, order.m9);
        orders[id].filled += fill;
      end
      REPORT_FILL_END, REPORT_CANCELED, REPORT_ACK_END: begin
        txn.model.mode = NOTIONAL_RELEASE_B;
        txn.model.notional_b = notional(order.price, remaining, order.m9);
        orders[id].live = 1'b0;
        if (kind == REPORT_FILL_END) orders[id].filled += fill;
      end
      REPORT_ACK_SETTLE: begin
        txn.remaining_after = order.pending_total - order.filled;
        txn.model.mode = NOTIONAL_SETTLE;
        txn.model.notional_a = notional(order.pending_price, txn.remaining_after, order.m9);
        txn.model.notional_b = notional(order.price, remaining, order.m9);
        orders[id].price = order.pending_price;
        orders[id].total = order.pending_total;
        orders[id].pending_answered = 1'b1;
      end
      REPORT_REJECT: orders[id].pending_answered = 1'b1;
      default: ;
    endcase
    if (kind == REPORT_ACK_END) orders[id].pending_answered = 1'b1;
    if (kind == REPORT_PARTIAL || kind == REPORT_FILL_END) begin
      txn.model.net_change = order.side == SIDE_BUY ? 65'(fill) : -65'(fill);
    end
    return txn;
  endfunction

  function automatic tb_txn_t query(bit [11:0] account, bit [15:0] instrument);
    tb_txn_t txn = keyed(
        CATEGORY_QUERY, account, instrument, account_group[account], account_firm[account]
    );
    txn.model.kind = EXPOSURE_QUERY;
    return txn;
  endfunction

  function automatic tb_txn_t other(bit [11:0] account, bit [15:0] instrument);
    tb_txn_t txn = keyed(
        CATEGORY_OTHER, account, instrument, account_group[account], account_firm[account]
    );
    txn.model.kind = EXPOSURE_NONE;
    txn.op_valid   = 1'($urandom_range(1));
    return txn;
  endfunction

  // A report built by hand on an existing entry, outside the order records.
  function automatic tb_txn_t synthetic(bit [11:0] account, bit [15:0] instrument,
                                        notional_mode_e mode, notional_t notional_a,
                                        notional_t notional_b);
    tb_txn_t txn = keyed(
        CATEGORY_SYNTHETIC, account, instrument, account_group[account], account_firm[account]
    );
    txn.model.kind = EXPOSURE_APPLY;
    txn.model.mode = mode;
    txn.model.notional_a = notional_a;
    txn.model.notional_b = notional_b;
    return txn;
  endfunction

  // STAGE 22, THE DECISION TAKES EFFECT
  task automatic commit_stage22();
    tb_txn_t txn = pipe[22];
    if (!txn.valid) return;

    if (txn.model.kind == EXPOSURE_QUERY && txn.op_valid) begin
      txn.expect_query = wptr_position_model_pkg::query(txn.model.account, txn.model.instrument,
                                                        txn.model.group, txn.model.firm);
    end

    if (is_check(txn) && txn.accept) begin
      if (!commit(txn.model, 1'b0)) $fatal(1, "accepted check without room for its entry");
      accepted_checks++;
    end

    if (is_apply(txn)) begin
      bit existed = entries.exists(key_of(txn.model.account, txn.model.instrument));
      open_notional_t account_before = account_sum[txn.model.account];
      wide_t change = report_change(txn.model, outcome_commits(pipe[23]));
      if (!existed) $fatal(1, "testbench sent a report for a missing entry");
      void'(commit(txn.model, outcome_commits(pipe[23])));
      if (!entries.exists(key_of(txn.model.account, txn.model.instrument))) freed_entries++;
      if (change > 0 && wide_t'(account_before) + change > wide_t'(SUM_MAX)) saturations++;
      if (change < 0 && wide_t'(account_before) + change < 0) clamps++;
    end

    if (touches(txn) && entries.exists(key_of(txn.model.account, txn.model.instrument))) begin
      model_entry_t entry = entries[key_of(txn.model.account, txn.model.instrument)];
      if (entry.open_buy[63:62] != 0 || entry.open_sell[63:62] != 0)
        $fatal(1, "testbench bookkeeping drove an open quantity out of range");
    end

    if (txn.category == CATEGORY_NEW) begin
      orders[txn.order].decided = txn.accept ? ORDER_ACCEPTED : ORDER_REJECTED;
      if (!txn.accept) orders[txn.order].live = 1'b0;
    end
    if (txn.category == CATEGORY_REPLACE) begin
      orders[txn.order].replace_in_flight = 1'b0;
      if (txn.accept && !orders[txn.order].ended) begin
        orders[txn.order].pending = 1'b1;
        orders[txn.order].pending_price = txn.new_price;
        orders[txn.order].pending_total = txn.new_total;
        orders[txn.order].extra_quantity = txn.extra_quantity;
        orders[txn.order].extra_notional = txn.extra_notional;
        orders[txn.order].pending_cycle = txn.cycle;
        orders[txn.order].pending_answered = 1'b0;
      end
    end
    pipe[22] = txn;
  endtask

  // STAGE 21, DECISION
  task automatic decide_stage21();
    tb_txn_t txn = pipe[21];
    bit other_pass = $urandom_range(99) < other_pass_percent;
    if (!txn.valid) begin
      pipe[21].accept = 1'b0;
      return;
    end
    txn.reasons = '0;
    if (is_check(txn)) begin
      reason_mask_t selected;
      txn.reasons = vote(txn.model);
      selected = outcome_commits(pipe[22]) ? txn.expect_commits : txn.expect_rejected;
      if (selected != txn.reasons && !(outcome_commits(pipe[22]) && txn.mask_position_commits))
        $fatal(
            1, "testbench hypotheses disagree with the serial model: %h %h", selected, txn.reasons
        );
      if (txn.reasons != 0) rejected_by_vote++;
      if (txn.reasons[REASON_POSITION_BUCKET_FULL]) bucket_full_votes++;
      other_pass = (other_pass || txn.force_accept) && !txn.force_reject;
      txn.accept = txn.reasons == 0 && other_pass;
    end else begin
      txn.accept = other_pass;
    end
    pipe[21] = txn;
  endtask

  // STAGE 20, BOTH HYPOTHESES
  function automatic tb_txn_t report_effects(tb_txn_t txn, tb_txn_t ahead);
    tb_order_t order = orders[txn.order];
    bit ahead_same = ahead.valid && ahead.category == CATEGORY_REPLACE && ahead.order == txn.order;
    for (int outcome = 0; outcome < 2; outcome++) begin
      quantity_t extra_quantity = order.pending ? order.extra_quantity : '0;
      notional_t extra_notional = order.pending ? order.extra_notional : '0;
      logic signed [64:0] quantity;
      if (outcome == 1 && ahead_same) begin
        extra_quantity = ahead.extra_quantity;
        extra_notional = ahead.extra_notional;
      end
      case (txn.report)
        REPORT_PARTIAL: quantity = -65'(txn.fill);
        REPORT_FILL_END, REPORT_CANCELED, REPORT_ACK_END:
        quantity = -65'(txn.remaining_before) - 65'(extra_quantity);
        REPORT_ACK_SETTLE:
        quantity = 65'(txn.remaining_after) - 65'(txn.remaining_before) - 65'(extra_quantity);
        REPORT_REJECT: quantity = -65'(extra_quantity);
        default: quantity = '0;
      endcase
      txn.model.quantity_change[outcome] = quantity;
      txn.model.extra_release[outcome] = txn.report == REPORT_PARTIAL ||
          txn.report == REPORT_NOTHING ? '0 :
          extra_notional > notional_t'(EXTRA_MAX) ? EXTRA_MAX :
          extra_notional[EXTRA_NOTIONAL_W-1:0];
    end
    if (txn.model.quantity_change[0] != txn.model.quantity_change[1] ||
        txn.model.extra_release[0] != txn.model.extra_release[1])
      apply_hypotheses_split++;
    if (txn.report != REPORT_PARTIAL && txn.report != REPORT_NOTHING) begin
      orders[txn.order].pending = 1'b0;
    end
    if (txn.report == REPORT_FILL_END || txn.report == REPORT_CANCELED ||
        txn.report == REPORT_ACK_END)
      orders[txn.order].ended = 1'b1;
    return txn;
  endfunction

  task automatic prepare_stage20();
    tb_txn_t txn = pipe[20];
    tb_txn_t ahead = pipe[21];
    if (!txn.valid) return;
    if (txn.category == CATEGORY_REPORT) txn = report_effects(txn, ahead);
    txn.mask_position_commits = 1'b0;
    if (is_check(txn)) begin
      if (touches(ahead)) begin
        snapshot_t snapshot = save(ahead.model);
        void'(commit(ahead.model, outcome_commits(pipe[22])));
        txn.expect_commits = vote(txn.model);
        restore(snapshot);
        txn.expect_rejected = is_apply(ahead) ? txn.expect_commits : vote(txn.model);
        // An ahead check that cannot place its entry never commits, so the
        // position bit of that outcome is left unchecked.
        txn.mask_position_commits = is_check(ahead) && same_key(txn, ahead) &&
            ahead.reasons[REASON_POSITION_BUCKET_FULL];
      end else begin
        txn.expect_commits  = vote(txn.model);
        txn.expect_rejected = txn.expect_commits;
      end
      if (txn.expect_commits != txn.expect_rejected) hypotheses_split++;
      if (txn.expect_commits[REASON_POSITION_BUCKET_FULL] !=
          txn.expect_rejected[REASON_POSITION_BUCKET_FULL])
        bucket_full_hypothesis_split++;
    end else begin
      txn.expect_commits  = '0;
      txn.expect_rejected = '0;
    end
    pipe[20] = txn;
  endtask

  // STAGE 19, A YOUNG BASE IS DECIDED BY NOW
  task automatic prepare_stage19();
    tb_txn_t txn = pipe[19];
    if (txn.valid && txn.category == CATEGORY_REPLACE && txn.young_base &&
        orders[txn.order].decided != ORDER_ACCEPTED)
      pipe[19].force_reject = 1'b1;
  endtask

  // DRIVE
  function automatic logic [1023:0] noise();
    logic [1023:0] bits;
    for (int word = 0; word < 32; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  task automatic drive();
    logic [1023:0] bits;

    bits = noise();
    txn_s1 = txn_t'(bits[$bits(txn_t)-1:0]);
    txn_s1.valid = pipe[1].valid;
    if (pipe[1].valid) begin
      txn_s1.account = pipe[1].model.account;
      txn_s1.instrument = pipe[1].model.instrument;
      txn_s1.position_bucket0 = pipe[1].bucket0;
      txn_s1.position_bucket1 = pipe[1].bucket1;
    end

    bits = noise();
    levels_s7 = level_select_t'(bits[$bits(level_select_t)-1:0]);
    bits = noise();
    attr_s7 = account_attr_t'(bits[$bits(account_attr_t)-1:0]);
    if (pipe[7].valid) begin
      levels_s7.valid = 1'b1;
      levels_s7.group = pipe[7].model.group;
      levels_s7.firm = pipe[7].model.firm;
      attr_s7.long_limit = pipe[7].model.long_limit;
      attr_s7.short_limit = pipe[7].model.short_limit;
      attr_s7.open_limit = pipe[7].model.account_limit;
    end

    bits = noise();
    group_limits_s10 = level_limits_t'(bits[$bits(level_limits_t)-1:0]);
    bits = noise();
    firm_limits_s10 = level_limits_t'(bits[$bits(level_limits_t)-1:0]);
    if (pipe[10].valid) begin
      group_limits_s10.open_limit = pipe[10].model.group_limit;
      firm_limits_s10.open_limit  = pipe[10].model.firm_limit;
    end

    bits = noise();
    arith_s19 = arith_out_t'(bits[$bits(arith_out_t)-1:0]);
    bits = noise();
    op_s19 = position_op_t'(bits[$bits(position_op_t)-1:0]);
    op_s19.valid = 1'b0;
    if (pipe[19].valid) begin
      tb_txn_t txn = pipe[19];
      arith_s19.valid = 1'b1;
      arith_s19.notional_a = txn.model.notional_a;
      arith_s19.notional_b = txn.model.notional_b;
      op_s19.valid = txn.op_valid;
      op_s19.kind = txn.model.kind;
      op_s19.insert = txn.model.insert;
      op_s19.replace = txn.model.replace;
      op_s19.young_base = txn.young_base;
      op_s19.young_distance = 5'(txn.young_distance);
      op_s19.side = txn.model.side;
      op_s19.increase_quantity = txn.model.increase;
      op_s19.notional_mode = txn.model.mode;
      op_s19.net_change = txn.model.net_change;
      if (txn.model.kind != EXPOSURE_CHECK) begin
        op_s19.insert = 1'b0;
        op_s19.replace = 1'b0;
        op_s19.young_base = 1'b0;
        op_s19.increase_quantity = '0;
      end
    end

    bits = noise();
    apply_s20 = position_apply_t'(bits[$bits(position_apply_t)-1:0]);
    if (pipe[20].valid && pipe[20].model.kind == EXPOSURE_APPLY) begin
      apply_s20.quantity_change_if_ahead_commits = pipe[20].model.quantity_change[1];
      apply_s20.quantity_change_if_ahead_rejected = pipe[20].model.quantity_change[0];
      apply_s20.extra_release_if_ahead_commits = pipe[20].model.extra_release[1];
      apply_s20.extra_release_if_ahead_rejected = pipe[20].model.extra_release[0];
    end

    accept_s22 = pipe[22].valid && pipe[22].accept;
  endtask

  // COMPARE
  task automatic compare();
    tb_txn_t voted = pipe[21];
    tb_txn_t decided = pipe[22];
    bit expect_query = decided.valid && decided.op_valid && decided.model.kind == EXPOSURE_QUERY;

    if (voted.valid) begin
      reason_mask_t commits_seen = vote_s21.if_ahead_commits;
      reason_mask_t commits_expected = voted.expect_commits;
      if (voted.mask_position_commits) begin
        commits_seen[REASON_POSITION_LIMIT] = 1'b0;
        commits_expected[REASON_POSITION_LIMIT] = 1'b0;
      end
      if (commits_seen !== commits_expected ||
          vote_s21.if_ahead_rejected !== voted.expect_rejected) begin
        $fatal(1, "vote mismatch, case %s cycle %0d category %0d: seen %h/%h expected %h/%h",
               case_label(current_case), voted.cycle, voted.category, vote_s21.if_ahead_commits,
               vote_s21.if_ahead_rejected, voted.expect_commits, voted.expect_rejected);
      end
      case_votes[current_case]++;
    end

    if (query_valid !== expect_query)
      $fatal(
          1, "query strobe %b, expected %b at cycle %0d", query_valid, expect_query, decided.cycle
      );
    if (expect_query) begin
      if (query_result !== decided.expect_query)
        $fatal(
            1,
            "query mismatch, case %s cycle %0d key %h/%h:\n seen %p\n expected %p",
            case_label(
                current_case
            ),
            decided.cycle,
            decided.model.account,
            decided.model.instrument,
            query_result,
            decided.expect_query
        );
      case_queries[current_case]++;
    end

    // Placement is not visible at the ports, so the committed way is read inside.
    if (touches(
            decided
        ) && outcome_commits(
            decided
        ) && entries.exists(
            key_of(decided.model.account, decided.model.instrument)
        )) begin
      model_entry_t entry = entries[key_of(decided.model.account, decided.model.instrument)];
      if (!dut.commit_s22.view.entry.found || dut.commit_s22.view.entry.choice != entry.choice ||
          32'(dut.commit_s22.view.entry.way) != entry.way)
        $fatal(
            1,
            "entry placed in table %0d way %0d, expected table %0d way %0d at cycle %0d",
            dut.commit_s22.view.entry.choice,
            dut.commit_s22.view.entry.way,
            entry.choice,
            entry.way,
            decided.cycle
        );
    end

    if (is_check(
            decided
        ) && decided.model.replace && decided.extra_notional < notional_t'(EXTRA_MAX)) begin
      if (extra_notional_s22 !== decided.extra_notional[EXTRA_NOTIONAL_W-1:0])
        $fatal(
            1,
            "extra notional %h, expected %h at cycle %0d",
            extra_notional_s22,
            decided.extra_notional,
            decided.cycle
        );
    end
  endtask

  // REQUESTS
  // Cases ask for transactions through requests. One driver turns each into
  // a transaction when it takes stage 0, so every generator sees the state
  // of that cycle.
  typedef enum int {
    ASK_BUBBLE,
    ASK_NEW,
    ASK_REPLACE,
    ASK_REPORT,
    ASK_QUERY,
    ASK_OTHER,
    ASK_SYNTHETIC,
    ASK_RANDOM,
    ASK_RESET
  } ask_e;

  typedef struct {
    ask_e ask;
    bit [11:0] account;
    bit [15:0] instrument;
    side_e side;
    price_t price;
    quantity_t quantity;
    int order;
    report_e report;
    notional_mode_e mode;
    notional_t notional_a;
    notional_t notional_b;
    bit force_reject;
  } request_t;

  request_t requests[$];
  event request_taken;

  function automatic request_t ask(ask_e kind);
    request_t request;
    request.ask = kind;
    request.account = '0;
    request.instrument = '0;
    request.side = SIDE_BUY;
    request.price = '0;
    request.quantity = '0;
    request.order = -1;
    request.report = REPORT_NOTHING;
    request.mode = NOTIONAL_KEEP;
    request.notional_a = '0;
    request.notional_b = '0;
    request.force_reject = 1'b0;
    return request;
  endfunction

  function automatic request_t ask_new(bit [11:0] account, bit [15:0] instrument, side_e side,
                                       price_t price, quantity_t quantity);
    request_t request = ask(ASK_NEW);
    request.account = account;
    request.instrument = instrument;
    request.side = side;
    request.price = price;
    request.quantity = quantity;
    return request;
  endfunction

  function automatic request_t ask_replace(int id, price_t price, quantity_t total);
    request_t request = ask(ASK_REPLACE);
    request.order = id;
    request.price = price;
    request.quantity = total;
    return request;
  endfunction

  function automatic request_t ask_report(int id, report_e kind, quantity_t fill);
    request_t request = ask(ASK_REPORT);
    request.order = id;
    request.report = kind;
    request.quantity = fill;
    return request;
  endfunction

  function automatic request_t ask_key(ask_e kind, bit [11:0] account, bit [15:0] instrument);
    request_t request = ask(kind);
    request.account = account;
    request.instrument = instrument;
    return request;
  endfunction

  function automatic request_t ask_synthetic(bit [11:0] account, bit [15:0] instrument,
                                             notional_mode_e mode, notional_t notional_a,
                                             notional_t notional_b);
    request_t request = ask_key(ASK_SYNTHETIC, account, instrument);
    request.mode = mode;
    request.notional_a = notional_a;
    request.notional_b = notional_b;
    return request;
  endfunction

  function automatic request_t rejected(request_t request);
    request_t result = request;
    result.force_reject = 1'b1;
    return result;
  endfunction

  task automatic issue(request_t request);
    requests.push_back(request);
    @(request_taken);
  endtask

  task automatic drain();
    repeat (DRAIN_CYCLES) issue(ask(ASK_BUBBLE));
  endtask

  function automatic tb_txn_t transaction_for(request_t request);
    tb_txn_t txn;
    case (request.ask)
      ASK_NEW:
      txn = new_order(request.account, request.instrument, request.side, request.price,
                      request.quantity);
      ASK_REPLACE: txn = replace(request.order, request.price, request.quantity);
      ASK_REPORT: txn = report(request.order, request.report, request.quantity);
      ASK_QUERY: txn = query(request.account, request.instrument);
      ASK_OTHER: txn = other(request.account, request.instrument);
      ASK_SYNTHETIC:
      txn = synthetic(request.account, request.instrument, request.mode, request.notional_a,
                      request.notional_b);
      ASK_RANDOM: txn = random_txn();
      default: txn = bubble();
    endcase
    txn.force_reject |= request.force_reject;
    return txn;
  endfunction

  // RESET AND INIT
  task automatic clear_state();
    for (int stage = 0; stage <= PIPE_LAST; stage++) pipe[stage] = bubble();
    wptr_position_model_pkg::clear();
    orders.delete();
    live_ids.delete();
  endtask

  // Called just after a clock edge, so reset falls inside a cycle.
  task automatic reset_and_init(int hold_cycles);
    #2 rst_n = 1'b0;
    init_active  = 1'b1;
    init_address = '0;
    clear_state();
    drive();
    repeat (hold_cycles) @(posedge clk);
    #2 rst_n = 1'b1;
    for (int address = 0; address < INIT_SWEEP_CYCLES; address++) begin
      @(posedge clk);
      #1 init_address = 12'(address + 1);
      if (address == INIT_SWEEP_CYCLES - 1) init_active = 1'b0;
    end
    init_address = '0;
    @(negedge clk);
  endtask

  // DRIVER
  // The new transaction takes stage 0. Every stage hook then runs in
  // pipeline order, oldest first.
  initial begin : driver
    forever begin
      automatic request_t request;
      automatic bit taken;
      @(posedge clk);
      #1;
      taken   = requests.size() != 0;
      request = taken ? requests.pop_front() : ask(ASK_BUBBLE);
      if (request.ask == ASK_RESET) begin
        reset_and_init(4);
        resets++;
      end else begin
        automatic tb_txn_t incoming = transaction_for(request);
        for (int stage = PIPE_LAST; stage > 0; stage--) pipe[stage] = pipe[stage-1];
        incoming.cycle = stage0_cycle;
        pipe[0] = incoming;
        stage0_cycle++;
        if (incoming.valid) case_transactions[current_case]++;
        if (request.ask == ASK_RANDOM && incoming.valid) random_count++;

        commit_stage22();
        decide_stage21();
        prepare_stage20();
        prepare_stage19();
        drive();

        @(negedge clk);
        compare();
      end
      if (taken)->request_taken;
    end
  end

  // KEY SEARCH
  bit [15:0] reserved_slots[$];
  int search_account;
  int search_accounts;
  model_key_t fill_plan[$];

  function automatic bit slot_free(bit choice, bit [14:0] bucket);
    model_slot_t slot = {choice, bucket};
    if (used_count(choice, bucket) != 0) return 1'b0;
    foreach (reserved_slots[index]) if (reserved_slots[index] == slot) return 1'b0;
    return 1'b1;
  endfunction

  // A fresh key whose bucket in the given table is the given one
  function automatic model_key_t key_in_bucket(bit choice, bit [14:0] bucket);
    for (int tries = 0; tries < KEY_SEARCH_TRIES; tries++) begin
      bit [15:0] instrument = 16'($urandom());
      bit [11:0] account = 12'(search_account + $urandom_range(search_accounts - 1));
      if (key_bucket(account, instrument, choice) != bucket) continue;
      if (entries.exists(key_of(account, instrument))) continue;
      if (!slot_free(!choice, key_bucket(account, instrument, !choice))) continue;
      return key_of(account, instrument);
    end
    $fatal(1, "no key found for bucket %0d of table %0d", bucket, choice);
    return '0;
  endfunction

  // Keys that, inserted in order, bring a bucket to the target count. Each
  // key's other bucket is filled far enough first that the key lands here
  // (table 0 wins a tie, table 1 needs strictly fewer). Work items on a
  // stack, and expanding a bucket pushes its keys, then the fills they need.
  typedef struct {
    bit emit;
    bit choice;
    bit [14:0] bucket;
    int target;
    model_key_t key;
  } fill_work_t;

  function automatic fill_work_t fill_work(bit emit, bit choice, bit [14:0] bucket, int target,
                                           model_key_t key);
    fill_work_t item;
    item.emit = emit;
    item.choice = choice;
    item.bucket = bucket;
    item.target = target;
    item.key = key;
    return item;
  endfunction

  function automatic void plan_fill(bit root_choice, bit [14:0] root_bucket, int root_target);
    fill_work_t stack[$];
    stack.push_back(fill_work(1'b0, root_choice, root_bucket, root_target, '0));
    while (stack.size() != 0) begin
      fill_work_t item = stack.pop_back();
      model_key_t keys[$];
      bit [14:0] others[$];
      int start;
      if (item.emit) begin
        fill_plan.push_back(item.key);
        continue;
      end
      start = used_count(item.choice, item.bucket);
      for (int count = start; count < item.target; count++) begin
        model_key_t key = key_in_bucket(item.choice, item.bucket);
        bit [14:0] other_bucket = key_bucket(key[27:16], key[15:0], !item.choice);
        reserved_slots.push_back({!item.choice, other_bucket});
        keys.push_back(key);
        others.push_back(other_bucket);
      end
      // Popped in reverse, so every fill comes before this bucket's keys
      for (int index = keys.size() - 1; index >= 0; index--)
      stack.push_back(fill_work(1'b1, item.choice, item.bucket, 0, keys[index]));
      for (int index = keys.size() - 1; index >= 0; index--)
      stack.push_back(
          fill_work(
          1'b0, !item.choice, others[index], item.choice ? start + index + 1 : start + index, '0));
    end
  endfunction

  // DIRECTED CASES
  task automatic run_same_key();
    bit [11:0] account = 12'd200;
    bit [15:0] instrument = 16'd77;
    int first;
    current_case = CASE_SAME_KEY;
    set_account(account, 10'd200, 8'd200, 64'd5000, 64'd5000, limit_t'(20_000));
    group_open_limit[200] = limit_t'(40_000);
    firm_open_limit[200] = limit_t'(80_000);
    instrument_m9[instrument] = m9_t'(1000);

    first = next_order;
    repeat (6) issue(ask_new(account, instrument, SIDE_BUY, 64'sd500, 40'd300));
    issue(ask_key(ASK_QUERY, account, instrument));
    issue(ask_new(account, instrument, SIDE_SELL, -64'sd20, 40'd900));
    issue(ask_new(account, instrument, SIDE_SELL, 64'sd700, 40'd900));
    issue(ask_key(ASK_QUERY, account, instrument));
    issue(ask_replace(first + 1, 64'sd900, 40'd500));
    issue(ask_replace(first + 2, 64'sd100, 40'd100));
    issue(ask_key(ASK_OTHER, account, instrument));
    issue(ask_key(ASK_QUERY, account, instrument));
    repeat (REPORT_MIN_AGE) issue(ask(ASK_BUBBLE));
    for (int id = first; id < first + 8; id++) begin
      if (can_report(id)) issue(ask_report(id, REPORT_PARTIAL, 40'd100));
      issue(ask_key(ASK_QUERY, account, instrument));
    end
    for (int id = first; id < first + 8; id++) begin
      if (can_report(id)) issue(ask_report(id, REPORT_CANCELED, 40'd0));
    end
    issue(ask_key(ASK_QUERY, account, instrument));
    drain();
    issue(ask_key(ASK_QUERY, account, instrument));
    drain();
  endtask

  task automatic run_bucket_full();
    bit [11:0] target_account = 12'd300;
    bit [15:0] target_instrument = 16'd4242;
    bit [14:0] target_bucket0;
    bit [14:0] target_bucket1;
    int ids[$];
    int release_id;
    int target_id;
    bit released;

    current_case = CASE_BUCKET_FULL;
    search_account = 300;
    search_accounts = 64;
    for (int account = 300; account < 300 + search_accounts; account++) begin
      set_account(12'(account), 10'd300, 8'd30, POSITION_LIMIT_HIGH, POSITION_LIMIT_HIGH,
                  OPEN_LIMIT_HIGH);
    end
    group_open_limit[300] = OPEN_LIMIT_HIGH;
    firm_open_limit[30] = OPEN_LIMIT_HIGH;
    other_pass_percent = 100;

    target_bucket0 = key_bucket(target_account, target_instrument, 0);
    target_bucket1 = key_bucket(target_account, target_instrument, 1);
    reserved_slots.push_back({1'b0, target_bucket0});
    reserved_slots.push_back({1'b1, target_bucket1});
    fill_plan.delete();
    plan_fill(1'b0, target_bucket0, 4);
    plan_fill(1'b1, target_bucket1, 4);
    $display("bucket-full plan: %0d inserts", fill_plan.size());

    // The last inserts of every fill land in one bucket back to back.
    current_case = CASE_BUCKET_BACK_TO_BACK;
    foreach (fill_plan[index]) begin
      model_key_t key = fill_plan[index];
      if (index > 0 && (key_bucket(
              key[27:16], key[15:0], 0
          ) == key_bucket(
              fill_plan[index-1][27:16], fill_plan[index-1][15:0], 0
          ) || key_bucket(
              key[27:16], key[15:0], 1
          ) == key_bucket(
              fill_plan[index-1][27:16], fill_plan[index-1][15:0], 1
          )))
        back_to_back_bucket_inserts++;
      ids.push_back(next_order);
      issue(ask_new(key[27:16], key[15:0], SIDE_BUY, 64'sd10, 40'd5));
    end

    // Rejected while both buckets are full, directly behind the last insert,
    // and again directly behind the first rejection
    current_case = CASE_BUCKET_FULL;
    issue(ask_new(target_account, target_instrument, SIDE_SELL, 64'sd10, 40'd5));
    issue(ask_new(target_account, target_instrument, SIDE_SELL, 64'sd10, 40'd5));
    issue(ask_key(ASK_QUERY, target_account, target_instrument));
    drain();
    if (used_count(0, target_bucket0) != 4 || used_count(1, target_bucket1) != 4)
      $fatal(
          1,
          "bucket-full setup did not fill both buckets: %0d %0d",
          used_count(
              0, target_bucket0
          ),
          used_count(
              1, target_bucket1
          )
      );
    if (entries.exists(key_of(target_account, target_instrument)))
      $fatal(1, "target key was inserted into full buckets");

    // Free one way of table 0 and insert in the very next cycle
    released = 1'b0;
    foreach (ids[index]) begin
      tb_order_t  order = orders[ids[index]];
      model_key_t key = key_of(order.account, order.instrument);
      if (!released && entries.exists(
              key
          ) && entries[key].choice == 1'b0 && entries[key].bucket == target_bucket0 && can_report(
              ids[index]
          )) begin
        release_id = ids[index];
        released   = 1'b1;
      end
    end
    if (!released) $fatal(1, "no order to release in the target bucket");
    // The first insert takes the last free way. The second, right behind it,
    // finds the entry and needs none.
    issue(ask_report(release_id, REPORT_CANCELED, 40'd0));
    issue(ask_new(target_account, target_instrument, SIDE_SELL, 64'sd10, 40'd5));
    issue(ask_new(target_account, target_instrument, SIDE_SELL, 64'sd10, 40'd5));
    issue(ask_key(ASK_QUERY, target_account, target_instrument));
    drain();
    if (!entries.exists(key_of(target_account, target_instrument)))
      $fatal(1, "insert after the release did not succeed");
    inserts_behind_free++;

    // Free the target again, refill its table-0 bucket with one new key and
    // insert the target right behind that key, so both are full once more.
    target_id = next_order - 1;
    while (orders[target_id].account != target_account) target_id--;
    issue(ask_report(target_id, REPORT_CANCELED, 40'd0));
    issue(ask_report(target_id - 1, REPORT_CANCELED, 40'd0));
    drain();
    if (entries.exists(key_of(target_account, target_instrument)))
      $fatal(1, "target entry not freed by its cancel");
    fill_plan.delete();
    plan_fill(1'b0, target_bucket0, 4);
    foreach (fill_plan[index]) begin
      model_key_t key = fill_plan[index];
      issue(ask_new(key[27:16], key[15:0], SIDE_BUY, 64'sd10, 40'd5));
    end
    issue(ask_new(target_account, target_instrument, SIDE_BUY, 64'sd10, 40'd5));
    issue(ask_key(ASK_QUERY, target_account, target_instrument));
    drain();
    if (entries.exists(key_of(target_account, target_instrument)))
      $fatal(1, "target key was inserted into full buckets on the second round");
    other_pass_percent = 90;
  endtask

  task automatic run_limit_edges();
    bit [11:0] account = 12'd400;
    bit [15:0] instrument = 16'd400;
    int id;
    current_case = CASE_LIMIT_EDGES;
    other_pass_percent = 100;
    instrument_m9[instrument] = m9_t'(1);
    instrument_m9[instrument+1] = m9_t'(1);

    // Position limits, long then short, with a net position in place
    set_account(account, 10'd400, 8'd40, 64'd1000, 64'd800, OPEN_LIMIT_HIGH);
    group_open_limit[400] = OPEN_LIMIT_HIGH;
    firm_open_limit[40] = OPEN_LIMIT_HIGH;
    id = next_order;
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd5, 40'd300));
    repeat (REPORT_MIN_AGE) issue(ask(ASK_BUBBLE));
    issue(ask_report(id, REPORT_PARTIAL, 40'd100));  // net 100, open buy 200
    drain();
    for (int delta = -1; delta <= 1; delta++)
      issue(rejected(ask_new(account, instrument, SIDE_BUY, 64'sd5, 40'(700 + delta))));
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd5, 40'd700));  // at headroom
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd5, 40'd1));  // over, right behind
    for (int delta = -1; delta <= 1; delta++)
      issue(rejected(ask_new(account, instrument, SIDE_SELL, 64'sd5, 40'(900 + delta))));
    issue(ask_new(account, instrument, SIDE_SELL, 64'sd5, 40'd900));
    issue(ask_new(account, instrument, SIDE_SELL, 64'sd5, 40'd1));
    drain();

    // Open-notional limits, one level binding at a time, first with new orders
    // and then with a replace whose increase meets the limit
    for (int level = 0; level < 3; level++) begin
      bit [11:0] level_account = 12'(410 + level);
      bit [9:0] group = 10'(410 + level);
      bit [7:0] firm = 8'(41 + level);
      limit_t tight = limit_t'(10);  // 10^6 in 10^-9 units
      int first_id;
      int second_id;
      set_account(level_account, group, firm, POSITION_LIMIT_HIGH, POSITION_LIMIT_HIGH,
                  level == 0 ? tight : OPEN_LIMIT_HIGH);
      group_open_limit[group] = level == 1 ? tight : OPEN_LIMIT_HIGH;
      firm_open_limit[firm] = level == 2 ? tight : OPEN_LIMIT_HIGH;

      first_id = next_order;
      issue(ask_new(level_account, instrument, SIDE_BUY, 64'sd400_000, 40'd1));
      for (int delta = -1; delta <= 1; delta++)
      issue(rejected(ask_new(level_account, instrument + 1, SIDE_SELL, 64'(600_000 + delta), 40'd1)
            ));
      second_id = next_order;
      issue(ask_new(level_account, instrument + 1, SIDE_SELL, 64'sd600_000, 40'd1));
      issue(ask_new(level_account, instrument, SIDE_BUY, 64'sd1, 40'd1));
      issue(ask_key(ASK_QUERY, level_account, instrument));
      repeat (REPORT_MIN_AGE) issue(ask(ASK_BUBBLE));

      issue(ask_report(first_id, REPORT_CANCELED, 40'd0));  // leaves 600000
      for (int delta = -1; delta <= 1; delta++)
      issue(rejected(ask_replace(second_id, 64'(1_000_000 + delta), 40'd1)));
      drain();
      issue(ask_replace(second_id, 64'sd1_000_000, 40'd1));
      issue(ask_new(level_account, instrument, SIDE_BUY, 64'sd1, 40'd1));
      issue(ask_key(ASK_QUERY, level_account, instrument));
      drain();
    end
    other_pass_percent = 90;
  endtask

  task automatic run_saturation();
    bit [11:0] account = 12'd500;
    bit [15:0] instrument = 16'd500;
    notional_t half = notional_t'(1) << 127;
    current_case = CASE_SATURATION;
    other_pass_percent = 100;
    set_account(account, 10'd500, 8'd50, POSITION_LIMIT_HIGH, POSITION_LIMIT_HIGH, OPEN_LIMIT_HIGH);
    group_open_limit[500] = OPEN_LIMIT_HIGH;
    firm_open_limit[50] = OPEN_LIMIT_HIGH;
    instrument_m9[instrument] = m9_t'(7);

    issue(ask_new(account, instrument, SIDE_BUY, 64'sd123, 40'd10));
    drain();
    // Two settles back to back, the second saturating
    issue(ask_synthetic(account, instrument, NOTIONAL_SETTLE, half, '0));
    issue(ask_synthetic(account, instrument, NOTIONAL_SETTLE, half, '0));
    issue(ask_key(ASK_QUERY, account, instrument));
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd1, 40'd1));  // every level over
    issue(ask_synthetic(account, instrument, NOTIONAL_SETTLE, notional_t'(1) << 160, '0));
    issue(ask_key(ASK_QUERY, account, instrument));
    issue(ask_synthetic(account, instrument, NOTIONAL_RELEASE_A, half, '0));
    issue(ask_key(ASK_QUERY, account, instrument));
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd1, 40'd1));
    // Releases past zero stop there, also back to back
    issue(ask_synthetic(account, instrument, NOTIONAL_RELEASE_B, '0, half));
    issue(ask_synthetic(account, instrument, NOTIONAL_RELEASE_B, '0, half));
    issue(ask_key(ASK_QUERY, account, instrument));
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd2, 40'd3));
    issue(ask_synthetic(account, instrument, NOTIONAL_RELEASE_A, notional_t'(1000), '0));
    issue(ask_key(ASK_QUERY, account, instrument));
    // A settle that nets negative by far
    issue(ask_synthetic(account, instrument, NOTIONAL_SETTLE, notional_t'(5), notional_t'(1) << 150
          ));
    issue(ask_key(ASK_QUERY, account, instrument));
    drain();
    other_pass_percent = 90;
  endtask

  task automatic run_replace_base();
    bit [11:0] account = 12'd600;
    bit [15:0] instrument = 16'd600;
    int ids[4];
    current_case = CASE_REPLACE_BASE;
    other_pass_percent = 100;
    set_account(account, 10'd600, 8'd60, 64'd100_000, 64'd100_000, limit_t'(5_000_000));
    group_open_limit[600] = OPEN_LIMIT_HIGH;
    firm_open_limit[60] = OPEN_LIMIT_HIGH;
    instrument_m9[instrument] = m9_t'(1000);

    // Young bases at the shortest and the longest distance, and just past it
    ids[0] = next_order;
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd100, 40'd100));
    ids[1] = next_order;
    issue(ask_new(account, instrument, SIDE_SELL, 64'sd200, 40'd50));
    issue(ask(ASK_BUBBLE));
    issue(ask_replace(ids[0], 64'sd150, 40'd120));  // distance 3, increase
    issue(ask_replace(ids[1], 64'sd100, 40'd40));  // distance 3, decrease
    ids[2] = next_order;
    issue(ask_new(account, instrument, SIDE_BUY, 64'sd50, 40'd10));
    repeat (YOUNG_MAX - 1) issue(ask(ASK_BUBBLE));
    issue(ask_replace(ids[2], 64'sd60, 40'd10));  // distance 24
    ids[3] = next_order;
    issue(ask_new(account, instrument, SIDE_SELL, 64'sd70, 40'd10));
    repeat (YOUNG_MAX) issue(ask(ASK_BUBBLE));
    // Index base with a new multiplier in the replace's bank
    instrument_m9[instrument] = m9_t'(3000);
    issue(ask_replace(ids[3], 64'sd70, 40'd10));
    // A replace whose young base was rejected finds no order
    ids[0] = next_order;
    issue(rejected(ask_new(account, instrument + 1, SIDE_BUY, 64'sd10, 40'd10)));
    repeat (4) issue(ask(ASK_BUBBLE));
    issue(ask_replace(ids[0], 64'sd20, 40'd20));
    issue(ask_key(ASK_QUERY, account, instrument));
    issue(ask_key(ASK_QUERY, account, instrument + 1));
    drain();
    other_pass_percent = 90;
  endtask

  task automatic run_apply_behind_replace();
    bit [11:0] account = 12'd700;
    bit [15:0] instrument = 16'd700;
    int ids[6];
    current_case = CASE_APPLY_BEHIND_REPLACE;
    other_pass_percent = 100;
    set_account(account, 10'd700, 8'd70, 64'd100_000, 64'd100_000, OPEN_LIMIT_HIGH);
    group_open_limit[700] = OPEN_LIMIT_HIGH;
    firm_open_limit[70] = OPEN_LIMIT_HIGH;
    instrument_m9[instrument] = m9_t'(10);

    foreach (ids[index]) begin
      ids[index] = next_order;
      issue(ask_new(account, instrument, side_e'(index % 2), 64'sd100, 40'd50));
    end
    repeat (REPORT_MIN_AGE) issue(ask(ASK_BUBBLE));

    // Replace accepted, then the order ends directly behind it
    issue(ask_replace(ids[0], 64'sd200, 40'd80));
    issue(ask_report(ids[0], REPORT_CANCELED, 40'd0));
    // Replace rejected elsewhere, same report behind it
    issue(rejected(ask_replace(ids[1], 64'sd300, 40'd90)));
    issue(ask_report(ids[1], REPORT_FILL_END, 40'd50));
    // Fill that leaves the order live, behind an accepted replace
    issue(ask_replace(ids[2], 64'sd120, 40'd70));
    issue(ask_report(ids[2], REPORT_PARTIAL, 40'd10));
    issue(ask_key(ASK_QUERY, account, instrument));
    repeat (REPORT_MIN_AGE) issue(ask(ASK_BUBBLE));
    // Replace ack and replace reject of the pending replaces
    issue(ask_report(ids[2], REPORT_ACK_SETTLE, 40'd0));
    issue(ask_replace(ids[3], 64'sd90, 40'd30));
    issue(ask_report(ids[3], REPORT_CANCELED, 40'd0));
    issue(ask_replace(ids[4], 64'sd100, 40'd60));
    repeat (REPORT_MIN_AGE) issue(ask(ASK_BUBBLE));
    issue(ask_report(ids[4], REPORT_REJECT, 40'd0));
    issue(ask_report(ids[4], REPORT_PARTIAL, 40'd5));
    issue(ask_report(ids[2], REPORT_CANCELED, 40'd0));
    issue(ask_report(ids[4], REPORT_CANCELED, 40'd0));
    issue(ask_report(ids[5], REPORT_CANCELED, 40'd0));
    issue(ask_key(ASK_QUERY, account, instrument));
    drain();

    // Three in a row on one key are a rejected replace, the report that ends its
    // order (releasing R, not R + Xq) and a buy checked against that release.
    // Long limit 100. After the report open buy is 10 and net 50.
    account = 12'd710;
    set_account(account, 10'd700, 8'd70, 64'd100, 64'd100_000, OPEN_LIMIT_HIGH);
    for (int headroom = 40; headroom <= 41; headroom++) begin
      instrument = 16'(710 + headroom);
      instrument_m9[instrument] = m9_t'(10);
      ids[0] = next_order;
      issue(ask_new(account, instrument, SIDE_BUY, 64'sd100, 40'd50));
      issue(ask_new(account, instrument, SIDE_BUY, 64'sd100, 40'd10));
      repeat (REPORT_MIN_AGE) issue(ask(ASK_BUBBLE));
      issue(rejected(ask_replace(ids[0], 64'sd100, 40'd80)));
      issue(ask_report(ids[0], REPORT_FILL_END, 40'd50));
      issue(rejected(ask_new(account, instrument, SIDE_BUY, 64'sd100, 40'(headroom))));
      drain();
      issue(ask_report(ids[0] + 1, REPORT_CANCELED, 40'd0));
      issue(ask_key(ASK_QUERY, account, instrument));
      drain();
    end
    other_pass_percent = 90;
  endtask

  // RANDOM TRAFFIC
  localparam int RANDOM_ACCOUNTS = 6;
  localparam int RANDOM_INSTRUMENTS = 12;
  localparam int COLLISION_KEYS = 8;
  model_key_t random_keys[$];

  task automatic configure_random();
    for (int account = 0; account < RANDOM_ACCOUNTS; account++) begin
      set_account(12'(account), 10'(10 + account % 3), 8'(20 + account % 2), 64'($urandom_range(
                  800, 3000)), 64'($urandom_range(800, 3000)), limit_t'($urandom_range(5_000, 40_000
                  )));
    end
    for (int group = 10; group < 13; group++)
      group_open_limit[group] = limit_t'($urandom_range(10_000, 60_000));
    for (int firm = 20; firm < 22; firm++)
      firm_open_limit[firm] = limit_t'($urandom_range(20_000, 90_000));
    for (int instrument = 0; instrument < RANDOM_INSTRUMENTS; instrument++)
      instrument_m9[instrument] = m9_t'($urandom_range(1, 100));
    random_keys.delete();
    for (int account = 0; account < RANDOM_ACCOUNTS; account++)
      for (int instrument = 0; instrument < RANDOM_INSTRUMENTS; instrument++)
        random_keys.push_back(key_of(12'(account), 16'(instrument)));
    // Keys sharing a table-0 bucket with a pool key
    search_account  = 0;
    search_accounts = RANDOM_ACCOUNTS;
    for (int index = 0; index < COLLISION_KEYS; index++) begin
      model_key_t anchor = random_keys[index];
      model_key_t key = key_in_bucket(1'b0, key_bucket(anchor[27:16], anchor[15:0], 0));
      instrument_m9[key[15:0]] = m9_t'($urandom_range(1, 100));
      random_keys.push_back(key);
    end
  endtask

  function automatic int pick_order(model_key_t key, bit any_key, bit for_replace);
    int candidates[$];
    foreach (live_ids[index]) begin
      int id = live_ids[index];
      if (!orders.exists(id)) continue;
      if (!any_key && key_of(orders[id].account, orders[id].instrument) != key) continue;
      if (for_replace ? can_replace(id) : can_report(id)) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic void prune_orders();
    int kept[$];
    foreach (live_ids[index]) begin
      int id = live_ids[index];
      if (orders.exists(id) && orders[id].live) kept.push_back(id);
    end
    live_ids = kept;
  endfunction

  function automatic tb_txn_t random_txn();
    model_key_t key;
    bit repeat_key;
    bit any_key;
    int roll;
    int id;
    side_e side = side_e'($urandom_range(1));
    price_t price = 64'($signed($urandom_range(4000)) - 2000);

    repeat_key = $urandom_range(99) < 12 && pipe[0].valid;
    if (repeat_key) key = key_of(pipe[0].model.account, pipe[0].model.instrument);
    else key = random_keys[$urandom_range(random_keys.size()-1)];
    any_key = !repeat_key && $urandom_range(1) == 1;
    if (repeat_key) same_key_count++;

    roll = $urandom_range(99);
    if (roll < 8 && !repeat_key) return bubble();
    if (roll < 38) begin
      id = pick_order(key, any_key, 1'b0);
      if (id >= 0) begin
        tb_order_t order = orders[id];
        quantity_t remaining = order.total - order.filled;
        int kind = $urandom_range(99);
        if (kind < 40) return report(id, REPORT_PARTIAL, 40'($urandom_range(1, remaining)));
        if (kind < 50) return report(id, REPORT_FILL_END, remaining + 40'($urandom_range(3)));
        if (kind < 70) return report(id, REPORT_CANCELED, '0);
        if (kind < 85 && can_answer(id))
          return report(id, $urandom_range(1) == 1 ? REPORT_ACK_SETTLE : REPORT_REJECT, '0);
        return report(id, REPORT_NOTHING, '0);
      end
    end
    if (roll < 50) begin
      id = pick_order(key, any_key, 1'b1);
      if (id >= 0) begin
        tb_order_t order = orders[id];
        return replace(
            id,
            $urandom_range(
                3
            ) == 0 ? order.price : price,
            order.filled + 40'($urandom_range(
                1, 400))
        );
      end
    end
    if (roll < 58) return query(key[27:16], key[15:0]);
    if (roll < 62) return other(key[27:16], key[15:0]);
    return new_order(key[27:16], key[15:0], side, price, 40'($urandom_range(1, 300)));
  endfunction

  task automatic run_random();
    current_case = CASE_RANDOM;
    other_pass_percent = 90;
    configure_random();
    for (int count = 0; count < RANDOM_TRANSACTIONS; count++) begin
      if (count == RANDOM_RESET_AT) begin
        // Reset lands with the pipeline full of traffic
        issue(ask(ASK_RESET));
        configure_random();
      end
      if (count % 64 == 0) prune_orders();
      if ($urandom_range(999) < 5) begin
        int instrument = $urandom_range(RANDOM_INSTRUMENTS - 1);
        instrument_m9[instrument] = m9_t'($urandom_range(1, 100));
      end
      issue(ask(ASK_RANDOM));
    end
    drain();
  endtask

  task automatic run_final_state();
    model_key_t keys[$];
    current_case = CASE_FINAL_STATE;
    foreach (entries[key]) keys.push_back(key);
    foreach (random_keys[index]) keys.push_back(random_keys[index]);
    foreach (keys[index]) issue(ask_key(ASK_QUERY, keys[index][27:16], keys[index][15:0]));
    drain();
  endtask

  // MAIN
  initial begin : main
    automatic byte unsigned check_bytes[] = new[9];
    foreach (check_bytes[index]) check_bytes[index] = 8'h31 + 8'(index);
    if (crc32c(check_bytes) != 32'hE306_9283) $fatal(1, "testbench CRC-32C check value wrong");

    init_active = 1'b1;
    init_address = '0;
    stage0_cycle = 0;
    next_order = 0;
    other_pass_percent = 90;
    current_case = CASE_SAME_KEY;
    foreach (instrument_m9[index]) instrument_m9[index] = m9_t'(1);
    foreach (account_group[index]) set_account(12'(index), '0, '0, '0, '0, '0);
    foreach (group_open_limit[index]) group_open_limit[index] = '0;
    foreach (firm_open_limit[index]) firm_open_limit[index] = '0;

    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog after %0d cycles", WATCHDOG_CYCLES);
      end
    join_none

    issue(ask(ASK_RESET));
    run_same_key();
    run_bucket_full();
    run_limit_edges();
    run_saturation();
    run_replace_base();
    run_apply_behind_replace();
    run_random();
    run_final_state();

    $display("cases:");
    for (int index = 0; index < CASES; index++) begin
      $display("  %-36s transactions %6d votes %6d queries %5d", case_label(index),
               case_transactions[index], case_votes[index], case_queries[index]);
      if (case_transactions[index] == 0 || case_votes[index] + case_queries[index] == 0)
        $fatal(1, "case %s compared nothing", case_label(index));
    end
    $display("same key %0d of %0d, bucket-full votes %0d, split hypotheses %0d", same_key_count,
             random_count, bucket_full_votes, hypotheses_split);
    $display("split bucket hypotheses %0d, split report hypotheses %0d",
             bucket_full_hypothesis_split, apply_hypotheses_split);
    $display("young %0d, index %0d, saturations %0d, clamps %0d, freed %0d, resets %0d",
             young_replaces, index_replaces, saturations, clamps, freed_entries, resets);
    $display("accepted checks %0d, rejected by vote %0d, back-to-back bucket inserts %0d",
             accepted_checks, rejected_by_vote, back_to_back_bucket_inserts);

    if (same_key_count * 100 < random_count * 10) $fatal(1, "too few same-key transactions");
    if (bucket_full_votes < 2 || inserts_behind_free < 1) $fatal(1, "bucket-full case missed");
    if (saturations < 2 || clamps < 2) $fatal(1, "saturation or clamp missed");
    if (young_replaces < 3 || index_replaces < 2) $fatal(1, "replace bases missed");
    if (apply_hypotheses_split < 2) $fatal(1, "report hypotheses never differed");
    if (hypotheses_split < 10) $fatal(1, "vote hypotheses rarely differed");
    if (resets < 2 || random_count < 20_000) $fatal(1, "random phase incomplete");
    $display("TEST PASSED");
    $finish;
  end

endmodule
