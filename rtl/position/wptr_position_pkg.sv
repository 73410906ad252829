// Internal types of the position and exposure store.
package wptr_position_pkg;
  import wptr_pkg::*;

  // SIZES
  localparam int unsigned CHOICES = 2;
  localparam int unsigned WAY_W = $clog2(POSITION_WAYS);
  localparam int unsigned WORD_BUCKETS = 16;  // buckets per valid word
  localparam int unsigned VALID_WORD_W = WORD_BUCKETS * POSITION_WAYS;
  localparam int unsigned VALID_WORDS = POSITION_BUCKETS / WORD_BUCKETS;  // per choice
  localparam int unsigned WORD_ADDRESS_W = $clog2(VALID_WORDS);
  localparam int unsigned WORD_OFFSET_W = $clog2(WORD_BUCKETS);
  localparam int unsigned YOUNG_HISTORY = 24;
  localparam int unsigned YOUNG_DISTANCE_MIN = 3;

  // Signed widths wide enough that no sum below can overflow
  localparam int unsigned LEVEL_DELTA_W = NOTIONAL_W + 2;  // headroom and level changes
  localparam int unsigned LEVEL_COMPARE_W = LEVEL_DELTA_W + 2;
  localparam int unsigned QUANTITY_SUM_W = POSITION_W + 8;  // position measures

  localparam open_notional_t OPEN_NOTIONAL_MAX = '1;

  // STAGES
  localparam int unsigned STAGE_ADDRESS = 15;  // RAM read presented, registered in the wrapper
  localparam int unsigned STAGE_READ = 16;
  localparam int unsigned STAGE_LOOKUP = 18;
  localparam int unsigned STAGE_HEADROOM = 19;
  localparam int unsigned STAGE_VOTE = 20;
  localparam int unsigned STAGE_UPDATE = 21;
  localparam int unsigned STAGE_COMMIT = 22;
  localparam int unsigned READ_LATENCY = STAGE_LOOKUP - STAGE_READ;  // after the input register

  typedef logic [POSITION_W-1:0] position_limit_t;  // long or short limit
  typedef logic [POSITION_W-1:0] open_quantity_t;

  typedef struct packed {
    account_t    account;
    instrument_t instrument;
  } position_key_t;

  // Key, candidate buckets and levels of one transaction
  typedef struct packed {
    position_key_t                  key;
    position_bucket_t [CHOICES-1:0] buckets;
    group_t                         group;
    firm_t                          firm;
  } position_place_t;

  typedef struct packed {
    open_quantity_t open_buy;
    open_quantity_t open_sell;
    position_t net;
  } position_amounts_t;

  // One way as stored
  typedef struct packed {
    position_key_t     key;
    position_amounts_t amounts;
  } position_way_t;

  typedef struct packed {
    logic              found;
    logic              choice;
    logic [WAY_W-1:0]  way;
    position_amounts_t amounts;  // zero when not found
  } position_entry_t;

  // Everything a transaction reads, as of a point in the sequence
  typedef struct packed {
    position_entry_t                      entry;
    logic [CHOICES-1:0][VALID_WORD_W-1:0] valid_words;
    open_notional_t                       account_open;
    open_notional_t                       group_open;
    open_notional_t                       firm_open;
  } position_view_t;

  // A decided view, forwarded to younger transactions until readable in the RAMs
  typedef struct packed {
    logic            valid;
    position_place_t place;
    position_view_t  view;
  } position_commit_t;

  // Effect of a report for one outcome of the transaction ahead
  typedef struct packed {
    logic signed [POSITION_W:0]      quantity_change;
    logic signed [LEVEL_DELTA_W-1:0] notional_change;
  } position_report_delta_t;

  // Headroom for the vote and the commit, formed in stages 19 and 20
  typedef struct packed {
    logic                                notional_increase;  // dn > 0
    notional_t                           notional_delta;     // dn, or zero
    logic [EXTRA_NOTIONAL_W-1:0]         extra_notional;
    logic signed [LEVEL_DELTA_W-1:0]     report_change;      // notional mode term
    logic signed [LEVEL_DELTA_W-1:0]     account_headroom;
    logic signed [LEVEL_DELTA_W-1:0]     group_headroom;
    logic signed [LEVEL_DELTA_W-1:0]     firm_headroom;
    // [ahead commits][transaction two ahead commits]
    logic [1:0][1:0][QUANTITY_SUM_W-1:0] position_headroom;
  } position_headroom_t;

  // Each helper reads only its part of the bucket number.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [WORD_ADDRESS_W-1:0] word_address(position_bucket_t bucket);
    return bucket[POSITION_BUCKET_W-1:WORD_OFFSET_W];
  endfunction

  function automatic logic [POSITION_WAYS-1:0] bucket_slots(logic [VALID_WORD_W-1:0] word,
                                                            position_bucket_t bucket);
    return word[bucket[WORD_OFFSET_W-1:0]*POSITION_WAYS+:POSITION_WAYS];
  endfunction

  function automatic logic [VALID_WORD_W-1:0] set_slot(
      logic [VALID_WORD_W-1:0] word, position_bucket_t bucket, logic [WAY_W-1:0] way, logic value);
    logic [VALID_WORD_W-1:0] result;
    result = word;
    result[{bucket[WORD_OFFSET_W-1:0], way}] = value;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
