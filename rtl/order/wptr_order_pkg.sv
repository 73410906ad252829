// Types shared by the live-order table modules.
package wptr_order_pkg;

  import wptr_pkg::*;

  // SIZES
  localparam int unsigned INDEX_TABLES = 2;
  localparam int unsigned INDEX_WAY_W = $clog2(INDEX_WAYS);
  localparam int unsigned BITMAP_BUCKETS = 8;  // buckets per bitmap word
  localparam int unsigned BITMAP_WORD_W = BITMAP_BUCKETS * INDEX_WAYS;
  localparam int unsigned BITMAP_WORDS = INDEX_BUCKETS / BITMAP_BUCKETS;
  localparam int unsigned BITMAP_ADDRESS_W = $clog2(BITMAP_WORDS);
  localparam int unsigned BITMAP_SELECT_W = $clog2(BITMAP_BUCKETS);
  localparam int unsigned LIVE_COUNT_W = SLOT_W + 1;

  // PIPELINE
  // Stage numbers are cycles after sequencing, as everywhere in the gate.
  localparam int unsigned STAGE_STORE_READ = 3;
  localparam int unsigned STAGE_STORE_DATA = 6;  // E logic, result registered into stage 7
  localparam int unsigned STAGE_OCCUPANCY_READ = 18;
  localparam int unsigned STAGE_YOUNG_PICK = 18;
  localparam int unsigned STAGE_OP = 19;
  localparam int unsigned STAGE_COMMIT = 22;
  localparam int unsigned TRACK_LAST = 22;

  // A new order is young for a later transaction of its session while its
  // key is not yet in that transaction's index read.
  localparam int unsigned YOUNG_SPAN = 21;
  localparam int unsigned YOUNG_LAST = STAGE_YOUNG_PICK + YOUNG_SPAN;

  // The storage read sees writes of transactions at least STORE_READ_SEEN
  // ahead. E adds the flags of the setter one closer from the history, so
  // the state at E is as of every transaction at least STORE_SEEN ahead.
  // Reports closer than the read are forwarded.
  localparam int unsigned STORE_READ_SEEN = STAGE_COMMIT - STAGE_STORE_READ + 1;
  localparam int unsigned STORE_SEEN = STORE_READ_SEEN - 1;
  localparam int unsigned FORWARD_FIRST = STAGE_STORE_DATA + 1;
  localparam int unsigned FORWARD_LAST = STAGE_STORE_DATA + STORE_READ_SEEN - 1;

  // Reports must be this many cycles younger than the new order they name
  // and than the cancel or replace that set the flag they answer.
  localparam int unsigned REPORT_MIN_AGE = 24;
  localparam int unsigned HISTORY_FIRST = STAGE_COMMIT + 1;
  localparam int unsigned HISTORY_LAST = 41;

  typedef logic [EXTRA_NOTIONAL_W-1:0] extra_notional_t;
  typedef logic [LIVE_COUNT_W-1:0] live_count_t;
  typedef logic [INDEX_WAY_W-1:0] index_way_t;
  typedef logic [BITMAP_ADDRESS_W-1:0] bitmap_address_t;
  typedef logic [BITMAP_WORD_W-1:0] bitmap_word_t;
  typedef logic [INDEX_WAYS-1:0] bucket_ways_t;

  // TRANSACTION CLASSES
  typedef enum logic [2:0] {
    CLASS_IDLE    = 3'd0,
    CLASS_NEW     = 3'd1,
    CLASS_CANCEL  = 3'd2,
    CLASS_REPLACE = 3'd3,
    CLASS_REPORT  = 3'd4,
    CLASS_STEP    = 3'd5,
    CLASS_QUERY   = 3'd6,
    CLASS_OTHER   = 3'd7   // malformed strategy record
  } txn_class_e;

  // INDEX
  typedef struct packed {
    logic          table_id;
    index_bucket_t bucket;
    index_way_t    way;
  } index_location_t;

  typedef struct packed {
    session_t    session;
    client_id_t  client_order_id;
    slot_t       slot;
    generation_t generation;
  } index_entry_t;

  typedef enum logic [1:0] {
    INDEX_KEEP   = 2'd0,
    INDEX_INSERT = 2'd1,  // new order, placed if accepted
    INDEX_REMOVE = 2'd2   // report that ends its order
  } index_update_e;

  // ORDER STORAGE
  // Fields set once by the new order.
  typedef struct packed {
    session_t        session;
    client_id_t      client_order_id;
    account_t        account;
    instrument_t     instrument;
    side_e           side;
    venue_t          venue;
    group_t          group;
    firm_t           firm;
    m9_t             m9;
    epoch_t          epoch;
    index_location_t location;
  } order_creation_t;

  // Fields every committing transaction rewrites as a whole word.
  typedef struct packed {
    logic            live;
    generation_t     generation;
    price_t          price;
    quantity_t       total;
    quantity_t       filled;
    logic            cancel_pending;
    logic            replace_pending;
    price_t          pending_price;
    quantity_t       pending_total;
    extra_notional_t extra_notional;
  } order_state_t;

  typedef struct packed {
    logic            replace_pending;
    logic            cancel_pending;
    price_t          pending_price;
    quantity_t       pending_total;
    extra_notional_t extra_notional;
  } order_flags_t;

  // Effect of an applied report on its slot.
  typedef struct packed {
    logic        live;
    generation_t generation;
    price_t      price;
    quantity_t   total;
    quantity_t   filled;
    logic        clear_cancel;
    logic        clear_replace;
  } order_effect_t;

  // Report effect forwarded at E.
  typedef struct packed {
    logic          valid;
    slot_t         slot;
    order_effect_t effect;
  } order_forward_t;

  // Decided effects of a committed transaction, kept for younger ones.
  typedef struct packed {
    logic            created;
    logic            set_cancel;
    logic            set_replace;
    slot_t           slot;
    generation_t     generation;
    epoch_t          epoch;
    price_t          pending_price;
    quantity_t       pending_total;
    extra_notional_t extra_notional;
  } order_history_t;

  // New order fields kept for the young-order window.
  typedef struct packed {
    logic        new_order;
    session_t    session;
    client_id_t  client_order_id;
    account_t    account;
    instrument_t instrument;
    side_e       side;
    venue_t      venue;
    price_t      price;
    quantity_t   quantity;
    group_t      group;
    firm_t       firm;
    m9_t         m9;
  } order_young_t;

  // What a transaction sets if it is accepted.
  typedef struct packed {
    logic      set_cancel;
    logic      set_replace;
    slot_t     slot;
    price_t    pending_price;
    quantity_t pending_total;
  } order_setter_t;

  // Report kinds after decode.
  typedef struct packed {
    logic new_ack;
    logic replace_ack;
    logic replace_reject;
    logic fill;
    logic canceled;
    logic rejected;
    logic cancel_reject;
  } report_kind_t;

  // Transaction from sequencing to E.
  typedef struct packed {
    // sequencer
    logic                valid;
    txn_class_e          kind;
    report_kind_t        report;
    logic                malformed;
    session_t            session;
    side_e               side;
    venue_t              venue;
    venue_t              report_venue;
    instrument_t         instrument;
    account_t            account;
    client_id_t          client_order_id;
    price_t              price;
    quantity_t           quantity;
    handle_t             handle;
    epoch_t              epoch;
    index_bucket_t       bucket0;
    index_bucket_t       bucket1;
    // stage 1: young-order window
    logic [YOUNG_SPAN:1] young_match;
    logic [YOUNG_SPAN:1] young_header;
    // stage 3: index and storage read
    logic                index_hit;
    generation_t         index_generation;
    slot_t               slot;
  } order_track_t;

  // Transaction from E to commit, with only the fields read after E.
  typedef struct packed {
    // sequencer
    logic                valid;
    txn_class_e          kind;
    report_kind_t        report;
    session_t            session;
    side_e               side;
    venue_t              venue;
    instrument_t         instrument;
    account_t            account;
    client_id_t          client_order_id;
    price_t              price;
    quantity_t           quantity;
    handle_t             handle;
    epoch_t              epoch;
    index_bucket_t       bucket0;
    index_bucket_t       bucket1;
    logic [YOUNG_SPAN:1] young_match;
    logic [YOUNG_SPAN:1] young_header;
    slot_t               slot;
    // stage 6: E
    logic                report_applied;
    logic                report_ends;
    handle_t             view_handle;              // base handle in the view
    logic                base_live;                // index or handle base live at E
    logic                base_mismatch;            // header or session differs from the base
    index_location_t     location;                 // of the base
    side_e               base_side;
    session_t            base_session;
    price_t              base_price;
    quantity_t           base_total;
    quantity_t           base_filled;
    order_flags_t        base_flags;               // own effect not applied
    order_effect_t       effect;                   // own report effect
    // stage 7: attributes of a new order
    group_t              group;
    firm_t               firm;
    m9_t                 m9;
    // stages 18 and 19: young base
    logic                young_certain;
    logic [4:0]          young_distance;
    logic                young_header_match;
    price_t              young_price;
    quantity_t           young_quantity;
    quantity_t           extra_quantity;           // Xq of a replace
    logic                young_found;
    // stage 20: D-1
    logic                target_valid;
    order_setter_t       setter;
    vote_t               vote;
    order_flags_t        flags_if_ahead_commits;
    order_flags_t        flags_if_ahead_rejected;
    logic                young_base;
    handle_t             base_handle;
    // stage 21: ahead resolved
    order_flags_t        flags;
  } order_late_t;

endpackage
