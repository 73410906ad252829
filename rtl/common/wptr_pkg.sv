// Shared sizes, record layouts, reason codes and unit interface types.
package wptr_pkg;

  // SIZES
  // Layout and gate-level runs build the largest tables small, so that the
  // gate fits one netlist. Record fields keep their shipped widths.
`ifdef WPTR_LAYOUT_SIZES
  localparam int unsigned INSTRUMENTS = 1024;
  localparam int unsigned ORDER_SLOTS = 2048;
  localparam int unsigned INDEX_BUCKETS = 256;  // per choice
  localparam int unsigned POSITION_BUCKETS = 512;  // per choice
`else
  localparam int unsigned INSTRUMENTS = 65536;
  localparam int unsigned ORDER_SLOTS = 131072;
  localparam int unsigned INDEX_BUCKETS = 16384;  // per choice
  localparam int unsigned POSITION_BUCKETS = 32768;  // per choice
`endif
  localparam int unsigned STRATEGY_PORTS = 8;
  localparam int unsigned VENUE_PORTS = 8;
  localparam int unsigned ACCOUNTS = 4096;
  localparam int unsigned GROUPS = 1024;
  localparam int unsigned FIRMS = 256;
  localparam int unsigned TICK_TABLES = 256;
  localparam int unsigned TICK_BANDS = 8;
  localparam int unsigned INDEX_WAYS = 8;
  localparam int unsigned POSITION_WAYS = 4;
  localparam int unsigned EGRESS_RECORDS = 32;  // per venue
  localparam int unsigned EGRESS_CANCEL_RESERVE = 4;
  localparam int unsigned RESPONSE_RECORDS = 8;  // per strategy port
  localparam int unsigned INIT_SWEEP_CYCLES = 4096;
  localparam int unsigned BEATS_PER_RECORD = 8;

  // WIDTHS
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned RECORD_W = BEAT_W * BEATS_PER_RECORD;
  localparam int unsigned SESSION_W = $clog2(STRATEGY_PORTS);
  localparam int unsigned VENUE_W = $clog2(VENUE_PORTS);
  localparam int unsigned INSTRUMENT_W = 16;
  localparam int unsigned ACCOUNT_W = $clog2(ACCOUNTS);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned FIRM_W = $clog2(FIRMS);
  localparam int unsigned SLOT_W = 17;
  localparam int unsigned GENERATION_W = 16;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned TICK_TABLE_W = $clog2(TICK_TABLES);
  localparam int unsigned TICK_BAND_W = $clog2(TICK_BANDS);
  localparam int unsigned INDEX_BUCKET_W = $clog2(INDEX_BUCKETS);
  localparam int unsigned POSITION_BUCKET_W = $clog2(POSITION_BUCKETS);
  localparam int unsigned CLIENT_ID_W = 64;
  localparam int unsigned PRICE_W = 64;  // signed
  localparam int unsigned QUANTITY_W = 40;
  localparam int unsigned MULTIPLIER_W = 32;
  localparam int unsigned EXPONENT_W = 5;  // signed, -9 to 0
  localparam int unsigned M9_W = 62;  // multiplier x 10^(exponent + 9)
  localparam int unsigned PRODUCT_W = PRICE_W + QUANTITY_W;  // |price| x quantity
  localparam int unsigned NOTIONAL_W = PRODUCT_W + M9_W;  // 10^-9 units
  localparam int unsigned LIMIT_W = 96;  // 10^-4 units
  localparam int unsigned LIMIT9_W = 113;  // limit x 10^5 in 10^-9 units
  localparam int unsigned OPEN_NOTIONAL_W = 128;  // 10^-9 units, saturating
  localparam int unsigned EXTRA_NOTIONAL_W = LIMIT9_W;
  localparam int unsigned POSITION_W = 64;
  localparam int unsigned SEQUENCE_W = 64;
  localparam int unsigned CYCLE_W = 64;
  localparam int unsigned PTP_W = 64;
  localparam int unsigned STALE_W = 32;  // ns
  localparam int unsigned COLLAR_BP_W = 16;
  localparam int unsigned RATE_INTERVAL_W = 32;  // cycles per token
  localparam int unsigned RATE_BURST_W = 16;
  localparam int unsigned SOURCE_W = 5;
  localparam int unsigned REASON_W = 8;
  localparam int unsigned AUDIT_RECORD_W = 256;

  // PIPELINE STAGES
  // Stage n is the n-th cycle after a transaction's sequencing cycle (stage 0).
  localparam int unsigned STAGE_TXN = 1;  // sequenced transaction registered
  localparam int unsigned STAGE_CONFIG = 7;  // instrument, tick table, account, reference
  localparam int unsigned STAGE_E = 7;  // order state resolution
  localparam int unsigned STAGE_ARITH_IN = 8;
  localparam int unsigned STAGE_ARITH_OUT = 19;
  localparam int unsigned STAGE_D1 = 20;  // two-hypothesis checks
  localparam int unsigned STAGE_D = 21;  // decision
  localparam int unsigned STAGE_F1 = 22;  // reason and record formatting
  localparam int unsigned STAGE_F2 = 23;  // output FIFO write
  localparam int unsigned INGRESS_TO_SEQUENCE = 2;  // last ingress beat to stage 0
  localparam int unsigned GATE_LATENCY = 26;  // last ingress beat to first egress beat

  // Sequence points: an outside event in cycle c applies to transactions
  // sequenced in cycle c + k or later.
  localparam int signed SEQ_POINT_FEED = 2;
  localparam int signed SEQ_POINT_DECISION = 2 - int'(STAGE_D);  // kill, link, gate open
  localparam int signed SEQ_POINT_CREDIT = 2 - int'(STAGE_D);
  localparam int signed SEQ_POINT_RING = 2;  // consumer write, fail-closed clear
  localparam int signed SEQ_POINT_COMMIT = 2;
  localparam int signed SEQ_POINT_EPOCH = 2;
  localparam int signed SEQ_POINT_RATE_CONFIG = 2;

  // SCALAR TYPES
  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [VENUE_W-1:0] venue_t;
  typedef logic [INSTRUMENT_W-1:0] instrument_t;
  typedef logic [ACCOUNT_W-1:0] account_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [FIRM_W-1:0] firm_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [GENERATION_W-1:0] generation_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [CLIENT_ID_W-1:0] client_id_t;
  typedef logic signed [PRICE_W-1:0] price_t;
  typedef logic [QUANTITY_W-1:0] quantity_t;
  typedef logic [MULTIPLIER_W-1:0] multiplier_t;
  typedef logic signed [EXPONENT_W-1:0] exponent_t;
  typedef logic [M9_W-1:0] m9_t;
  typedef logic [NOTIONAL_W-1:0] notional_t;
  typedef logic [LIMIT_W-1:0] limit_t;
  typedef logic [LIMIT9_W-1:0] limit9_t;
  typedef logic [OPEN_NOTIONAL_W-1:0] open_notional_t;
  typedef logic signed [POSITION_W-1:0] position_t;
  typedef logic [SEQUENCE_W-1:0] sequence_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [PTP_W-1:0] ptp_t;
  typedef logic [SOURCE_W-1:0] source_t;
  typedef logic [INDEX_BUCKET_W-1:0] index_bucket_t;
  typedef logic [POSITION_BUCKET_W-1:0] position_bucket_t;

  typedef enum logic {
    SIDE_BUY  = 1'b0,
    SIDE_SELL = 1'b1
  } side_e;

  // RECORD TYPES
  typedef enum logic [7:0] {
    TYPE_NONE            = 8'h00,
    TYPE_NEW_ORDER       = 8'h01,
    TYPE_CANCEL          = 8'h02,
    TYPE_REPLACE         = 8'h03,
    TYPE_NEW_ACK         = 8'h21,
    TYPE_REPLACE_ACK     = 8'h22,
    TYPE_REPLACE_REJECT  = 8'h23,
    TYPE_FILL            = 8'h24,
    TYPE_CANCELED        = 8'h25,
    TYPE_REJECTED        = 8'h26,
    TYPE_CANCEL_REJECT   = 8'h27,
    TYPE_VENUE_NEW       = 8'h41,
    TYPE_VENUE_CANCEL    = 8'h42,
    TYPE_VENUE_REPLACE   = 8'h43,
    TYPE_MASS_CANCEL     = 8'h61,
    TYPE_EXPOSURE_QUERY  = 8'h62,
    TYPE_RESPONSE_REJECT = 8'h81
  } record_type_e;

  // Audit source numbers
  localparam source_t SOURCE_REPORT_BASE = 5'd8;
  localparam source_t SOURCE_MASS_CANCEL = 5'd16;
  localparam source_t SOURCE_HOST_QUERY = 5'd17;

  // REASONS
  // The code is also the priority rank: the lowest code raised wins.
  typedef enum logic [REASON_W-1:0] {
    REASON_NONE                  = 8'd0,
    REASON_MALFORMED             = 8'd1,
    REASON_GATE_CLOSED           = 8'd2,
    REASON_SESSION_NOT_PERMITTED = 8'd3,
    REASON_KILL                  = 8'd4,
    REASON_INSTRUMENT_STATE      = 8'd5,
    REASON_VENUE_NOT_ALLOWED     = 8'd6,
    REASON_VENUE_DOWN            = 8'd7,
    REASON_DUPLICATE_ID          = 8'd8,
    REASON_UNKNOWN_ORDER         = 8'd9,
    REASON_CANCEL_PENDING        = 8'd10,
    REASON_REPLACE_PENDING       = 8'd11,
    REASON_LOT                   = 8'd12,
    REASON_QUANTITY_LIMIT        = 8'd13,
    REASON_TICK                  = 8'd14,
    REASON_COLLAR                = 8'd15,
    REASON_STALE_REFERENCE       = 8'd16,
    REASON_NOTIONAL_OVERFLOW     = 8'd17,
    REASON_ORDER_NOTIONAL_LIMIT  = 8'd18,
    REASON_RATE_LIMIT            = 8'd19,
    REASON_POSITION_LIMIT        = 8'd20,
    REASON_ACCOUNT_OPEN_LIMIT    = 8'd21,
    REASON_GROUP_OPEN_LIMIT      = 8'd22,
    REASON_FIRM_OPEN_LIMIT       = 8'd23,
    REASON_POSITION_BUCKET_FULL  = 8'd24,
    REASON_ORDER_INDEX_FULL      = 8'd25,
    REASON_ORDER_TABLE_FULL      = 8'd26,
    REASON_VENUE_BUSY            = 8'd27,
    REASON_AUDIT_FAIL_CLOSED     = 8'd28,
    // report outcomes, audit only
    OUTCOME_STALE_HANDLE         = 8'h40,
    OUTCOME_EPOCH_MISMATCH       = 8'h41,
    OUTCOME_ECHO_MISMATCH        = 8'h42,
    OUTCOME_UNEXPECTED           = 8'h43,
    OUTCOME_OVERFILL             = 8'h44,
    OUTCOME_WALK_SKIP            = 8'h45
  } reason_e;

  localparam int unsigned REASONS = 28;
  typedef logic [REASONS:1] reason_mask_t;  // bit n raises reason code n

  typedef enum logic [1:0] {
    TRADING_CLOSED = 2'd0,
    TRADING_OPEN   = 2'd1,
    TRADING_HALTED = 2'd2
  } trading_state_e;

  typedef enum logic [1:0] {
    KILL_GLOBAL  = 2'd0,
    KILL_FIRM    = 2'd1,
    KILL_GROUP   = 2'd2,
    KILL_ACCOUNT = 2'd3
  } kill_level_e;

  // ORDER HANDLE
  typedef struct packed {
    epoch_t      epoch;       // [63:48]
    generation_t generation;  // [47:32]
    logic [14:0] reserved;    // [31:17]
    slot_t       slot;        // [16:0]
  } handle_t;

  // RECORD LAYOUTS
  // Beat 0 travels first and sits in bits [63:0] of a record.
  typedef struct packed {
    logic [3:0]  reserved_63;
    account_t    account;      // [59:48]
    instrument_t instrument;   // [47:32]
    logic [4:0]  reserved_31;
    venue_t      venue;        // [26:24]
    logic [4:0]  reserved_23;
    session_t    session;      // [18:16], venue records only
    logic [6:0]  reserved_15;
    side_e       side;         // [8]
    logic [7:0]  record_type;  // [7:0]
  } header_t;

  typedef struct packed {
    logic [63:QUANTITY_W] reserved;
    quantity_t            quantity;
  } quantity_word_t;

  typedef struct packed {
    logic [BEAT_W-1:0] beat7;
    logic [BEAT_W-1:0] beat6;
    logic [BEAT_W-1:0] beat5;
    logic [BEAT_W-1:0] tag;
    quantity_word_t    quantity;
    price_t            price;
    client_id_t        client_order_id;
    header_t           header;
  } strategy_record_t;

  typedef struct packed {
    logic [BEAT_W-1:0] beat7;
    logic [BEAT_W-1:0] beat6;
    logic [BEAT_W-1:0] beat5;
    logic [BEAT_W-1:0] execution_id;
    quantity_word_t    quantity;
    price_t            price;
    handle_t           handle;
    header_t           header;
  } report_record_t;

  typedef struct packed {
    logic [BEAT_W-1:0] beat7;
    logic [BEAT_W-1:0] tag;
    sequence_t         sequence_number;
    client_id_t        client_order_id;
    quantity_word_t    quantity;
    price_t            price;
    handle_t           handle;
    header_t           header;
  } venue_record_t;

  typedef struct packed {
    logic [39:0] reserved;
    logic [7:0]  rejected_type;  // [23:16]
    logic [7:0]  reason;         // [15:8]
    logic [7:0]  record_type;    // [7:0]
  } response_header_t;

  typedef struct packed {
    logic [BEAT_W-1:0] beat7;
    logic [BEAT_W-1:0] beat6;
    logic [BEAT_W-1:0] beat5;
    logic [BEAT_W-1:0] tag;
    ptp_t              ptp;
    sequence_t         sequence_number;
    client_id_t        client_order_id;
    response_header_t  header;
  } response_record_t;

  // AUDIT RECORD
  typedef struct packed {
    logic [8:0]  reserved;     // [63:55]
    generation_t generation;   // [54:39]
    slot_t       slot;         // [38:22]
    logic        bank;         // [21]
    source_t     source;       // [20:16]
    logic [7:0]  outcome;      // [15:8]
    logic [7:0]  record_type;  // [7:0]
  } audit_info_t;

  typedef struct packed {
    audit_info_t info;             // bytes 24-31
    ptp_t        ptp;              // bytes 16-23
    cycle_t      cycle;            // bytes 8-15
    sequence_t   sequence_number;  // bytes 0-7
  } audit_record_t;

  // BULK-LOAD ENTRIES, AS THE HOST WRITES THEM
  typedef struct packed {
    logic [2*64-1:0]      reserved_hi;         // words 6 and 7
    logic [63:0]          collar_min_width;    // word 5, price units
    logic [31:0]          stale_threshold;     // word 4 [63:32], ns
    logic [15:0]          collar_bp;           // word 4 [31:16]
    logic [9:0]           reserved_4;
    logic [5:0]           lot_shift;           // word 4 [5:0]
    logic [63:0]          lot_bound;           // word 3
    logic [63:0]          lot_inverse;         // word 2
    logic [63:QUANTITY_W] reserved_1;
    quantity_t            max_order_quantity;  // word 1
    multiplier_t          multiplier;          // word 0 [63:32]
    logic [2:0]           reserved_0b;
    exponent_t            exponent;            // word 0 [28:24]
    logic [7:0]           venue_mask;          // word 0 [23:16]
    logic [5:0]           reserved_0a;
    trading_state_e       trading_state;       // word 0 [9:8]
    logic [7:0]           tick_table;          // word 0 [7:0]
  } instrument_entry_t;

  typedef struct packed {
    logic [63:6] reserved;
    logic [5:0]  tick_shift;    // word 3
    logic [63:0] tick_bound;    // word 2
    logic [63:0] tick_inverse;  // word 1
    price_t      floor;         // word 0, lowest price of the band
  } tick_band_entry_t;

  typedef struct packed {
    logic [7*64-1:0]      reserved_hi;           // words 9 to 15
    logic [15:0]          reserved_8;
    logic [15:0]          rate_burst;            // word 8 [47:32]
    logic [31:0]          rate_interval;         // word 8 [31:0], cycles
    logic [63:0]          short_limit;           // word 7
    logic [63:0]          long_limit;            // word 6
    logic [31:0]          reserved_5;
    logic [LIMIT_W-1:0]   open_limit;            // words 4 and 5
    logic [31:0]          reserved_3;
    logic [LIMIT_W-1:0]   max_order_notional;    // words 2 and 3
    logic [63:QUANTITY_W] reserved_1;
    quantity_t            max_order_quantity;    // word 1
    logic [30:0]          reserved_0b;
    logic                 cancel_on_disconnect;  // word 0 [32]
    logic [7:0]           session_mask;          // word 0 [31:24]
    firm_t                firm;                  // word 0 [23:16]
    logic [5:0]           reserved_0a;
    group_t               group;                 // word 0 [9:0]
  } account_entry_t;

  typedef struct packed {
    logic [3*64-1:0]      reserved_hi;         // words 5 to 7
    logic [31:0]          reserved_4;
    logic [LIMIT_W-1:0]   open_limit;          // word 3 and word 4 [31:0]
    logic [31:0]          reserved_2;
    logic [LIMIT_W-1:0]   max_order_notional;  // word 1 and word 2 [31:0]
    logic [63:QUANTITY_W] reserved_0;
    quantity_t            max_order_quantity;  // word 0
  } level_entry_t;

  // UNIT INTERFACES
  typedef struct packed {
    logic             valid;
    source_t          source;
    logic [7:0]       record_type;       // record_type_e, raw when malformed
    logic             malformed;
    session_t         session;           // strategy port, or the walked session
    venue_t           report_venue;      // report port
    side_e            side;
    venue_t           venue;
    instrument_t      instrument;
    account_t         account;
    client_id_t       client_order_id;
    price_t           price;
    quantity_t        quantity;
    logic [63:0]      tag;
    handle_t          handle;
    sequence_t        sequence_number;
    cycle_t           cycle;
    ptp_t             ptp;
    logic             bank;
    index_bucket_t    index_bucket0;
    index_bucket_t    index_bucket1;
    position_bucket_t position_bucket0;
    position_bucket_t position_bucket1;
  } txn_t;

  typedef struct packed {
    trading_state_e trading_state;
    logic [7:0]     venue_mask;
    logic [7:0]     tick_table;
    exponent_t      exponent;
    multiplier_t    multiplier;
    m9_t            m9;
    quantity_t      max_order_quantity;
    logic [63:0]    lot_inverse;
    logic [63:0]    lot_bound;
    logic [5:0]     lot_shift;
    logic [15:0]    collar_bp;
    logic [63:0]    collar_min_width;
    logic [31:0]    stale_threshold;
  } instrument_attr_t;

  typedef struct packed {
    price_t      floor;
    logic [63:0] tick_inverse;
    logic [63:0] tick_bound;
    logic [5:0]  tick_shift;
  } tick_band_t;

  typedef tick_band_t [TICK_BANDS-1:0] tick_table_t;

  typedef struct packed {
    logic   valid;    // written since reset
    price_t price;
    ptp_t   arrival;
  } reference_t;

  typedef struct packed {
    group_t                     group;
    firm_t                      firm;
    logic [7:0]                 session_mask;
    logic                       cancel_on_disconnect;
    quantity_t                  max_order_quantity;
    limit_t                     max_order_notional;
    limit_t                     open_limit;
    logic [63:0]                long_limit;
    logic [63:0]                short_limit;
    logic [RATE_INTERVAL_W-1:0] rate_interval;
    logic [RATE_BURST_W-1:0]    rate_burst;
  } account_attr_t;

  typedef struct packed {
    quantity_t max_order_quantity;
    limit_t    max_order_notional;
    limit_t    open_limit;
  } level_limits_t;

  // Per-unit check result for one transaction at D-1: the reasons raised if
  // the transaction directly ahead commits, and if it does not.
  typedef struct packed {
    reason_mask_t if_ahead_commits;
    reason_mask_t if_ahead_rejected;
  } vote_t;

  // Arithmetic unit operands, presented in stage STAGE_E
  typedef struct packed {
    logic        valid;
    logic        check_order;              // new order or replace: run the order checks
    price_t      a_price;                  // notional A = |a_price| x a_quantity x m9
    quantity_t   a_quantity;
    price_t      b_price;                  // notional B = |b_price| x b_quantity x b_m9
    quantity_t   b_quantity;
    m9_t         m9;
    m9_t         b_m9;                     // the base order's stored M9
    quantity_t   order_quantity;           // total quantity for lot and size checks
    quantity_t   quantity_floor;           // order_quantity must exceed this
    quantity_t   instrument_max_quantity;
    tick_table_t tick_table;
    logic [63:0] lot_inverse;
    logic [63:0] lot_bound;
    logic [5:0]  lot_shift;
    logic [15:0] collar_bp;
    logic [63:0] collar_min_width;
    logic [31:0] stale_threshold;
    reference_t  reference_price;
    ptp_t        ptp;
  } arith_in_t;

  // Level limits, presented three cycles after arith_in_t
  typedef struct packed {
    level_limits_t account;
    level_limits_t group;
    level_limits_t firm;
  } arith_limits_t;

  // Arithmetic results, valid in stage STAGE_ARITH_OUT
  typedef struct packed {
    logic         valid;
    notional_t    notional_a;
    notional_t    notional_b;
    reason_mask_t reasons;     // lot, quantity, tick, collar, stale, overflow, order notional
  } arith_out_t;

  localparam int unsigned ARITH_LATENCY = STAGE_ARITH_OUT - STAGE_E;
  localparam int unsigned ARITH_LIMITS_DELAY = 3;

  // BULK-LOAD BUS
  typedef enum logic [2:0] {
    TABLE_INSTRUMENT = 3'd0,
    TABLE_TICK_BAND  = 3'd1,
    TABLE_ACCOUNT    = 3'd2,
    TABLE_GROUP      = 3'd3,
    TABLE_FIRM       = 3'd4
  } load_table_e;

  localparam int unsigned LOAD_ENTRY_W = 1024;  // widest entry, the account
  localparam int unsigned LOAD_READ_LATENCY = 4;

  // One whole entry for the shadow bank; the entry sits in the low bits.
  typedef struct packed {
    logic                    valid;
    load_table_e             table_id;
    logic                    bank;
    logic [15:0]             index;
    logic [LOAD_ENTRY_W-1:0] data;
  } load_write_t;

  // Readback of one shadow entry; data returns LOAD_READ_LATENCY cycles later.
  typedef struct packed {
    logic        valid;
    load_table_e table_id;
    logic        bank;
    logic [15:0] index;
  } load_read_t;

  // Group and firm limit lookup, issued in stage STAGE_E
  typedef struct packed {
    logic   valid;
    logic   bank;
    group_t group;
    firm_t  firm;
  } level_select_t;

  // KILL COMMAND
  typedef struct packed {
    logic        valid;
    kill_level_e level;
    logic [11:0] index;
    logic        value;
  } kill_command_t;

  // DECIDED TRANSACTION, stage STAGE_F1
  typedef struct packed {
    txn_t        txn;
    logic        accept;
    logic [7:0]  outcome;           // reason code or report outcome
    handle_t     handle;            // new, matched or reported order
    logic        send_venue;        // venue record goes out
    logic        send_response;     // response record goes out
    logic [7:0]  venue_type;        // TYPE_VENUE_*
    // order fields for venue records of cancels, replaces and steps
    session_t    order_session;
    side_e       order_side;
    venue_t      order_venue;
    instrument_t order_instrument;
    account_t    order_account;
    client_id_t  order_client_id;
  } decided_t;

  // Egress credit request, stage STAGE_D1
  typedef enum logic [1:0] {
    CREDIT_NONE   = 2'd0,
    CREDIT_ORDER  = 2'd1,  // new order or replace, above the cancel reserve
    CREDIT_CANCEL = 2'd2,  // strategy cancel
    CREDIT_STEP   = 2'd3   // mass-cancel step, reserved at grant
  } credit_kind_e;

  typedef struct packed {
    logic         valid;
    credit_kind_e kind;
    venue_t       venue;
  } credit_request_t;

  // ORDER VIEW AT E
  typedef enum logic [1:0] {
    BASE_NONE  = 2'd0,  // no live order with the key as far as E can see
    BASE_INDEX = 2'd1,  // live order found through the index or the handle
    BASE_YOUNG = 2'd2   // only young new orders match; the base is chosen at stage 19
  } base_kind_e;

  typedef struct packed {
    base_kind_e  base_kind;
    logic [7:0]  report_outcome;   // reports: 0, OUTCOME_* or REASON_MALFORMED
    logic        report_ends;      // reports: the order ends
    logic        report_overfill;
    handle_t     handle;           // slot, generation and epoch of the base
    session_t    session;
    side_e       side;
    venue_t      venue;
    instrument_t instrument;
    account_t    account;
    group_t      group;            // stored at acceptance
    firm_t       firm;
    m9_t         m9;
    client_id_t  client_order_id;
    price_t      price;            // acknowledged price p
    quantity_t   total;            // acknowledged total T
    quantity_t   filled;           // F, reports ahead applied
    price_t      pending_price;    // p' of a pending replace
    quantity_t   pending_total;    // T'
  } order_view_t;

  // POSITION STORE OPERATIONS
  typedef enum logic [1:0] {
    EXPOSURE_NONE  = 2'd0,
    EXPOSURE_CHECK = 2'd1,  // new order or replace, committed only if accepted
    EXPOSURE_APPLY = 2'd2,  // report, always committed
    EXPOSURE_QUERY = 2'd3
  } exposure_kind_e;

  typedef enum logic [1:0] {
    NOTIONAL_KEEP      = 2'd0,
    NOTIONAL_RELEASE_A = 2'd1,  // fill that leaves the order live: -N_A
    NOTIONAL_RELEASE_B = 2'd2,  // order ends: -N_B
    NOTIONAL_SETTLE    = 2'd3   // replace ack: +N_A - N_B
  } notional_mode_e;

  // Stage 19: the transaction's own exposure operation
  typedef struct packed {
    logic valid;
    exposure_kind_e kind;
    logic insert;  // new order: create the entry if absent
    logic replace;  // compare against the base notional
    logic young_base;  // replace on a young order
    logic [4:0] young_distance;  // cycles from this transaction to its young base
    side_e side;
    quantity_t increase_quantity;  // check: quantity, or Xq of a replace
    notional_mode_e notional_mode;  // apply
    logic signed [POSITION_W:0] net_change;  // apply: fills
  } position_op_t;

  // Stage 20: deltas of an applied report for both outcomes of the
  // transaction ahead; every older decision already applied.
  typedef struct packed {
    logic signed [POSITION_W:0] quantity_change_if_ahead_commits;
    logic signed [POSITION_W:0] quantity_change_if_ahead_rejected;
    logic [EXTRA_NOTIONAL_W-1:0] extra_release_if_ahead_commits;  // Xn released
    logic [EXTRA_NOTIONAL_W-1:0] extra_release_if_ahead_rejected;
  } position_apply_t;

  typedef struct packed {
    logic           found;
    logic [63:0]    open_buy;
    logic [63:0]    open_sell;
    position_t      net;
    open_notional_t account_open;
    open_notional_t group_open;
    open_notional_t firm_open;
  } position_query_t;

  // RAM MAPPING
  // Map 0 of a RAM wrapper is flops, and maps 1 to RAM_TILE_KINDS are its
  // macro tiles, largest first. Map 1 sits in the low bits of ram_tiles_t.
  localparam int unsigned RAM_FLOP_LIMIT_BITS = 4096;
  localparam int unsigned RAM_PIN_LIMIT = 16;  // macro pins on one copy
  localparam int unsigned RAM_TILE_KINDS = 3;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } ram_tile_t;

  typedef ram_tile_t [RAM_TILE_KINDS:1] ram_tiles_t;

  function automatic int unsigned ram_ceiling(int unsigned value, int unsigned step);
    return (value + step - 1) / step;
  endfunction

  function automatic int unsigned ram_index_width(int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  function automatic int unsigned ram_tile_count(int unsigned depth, int unsigned width,
                                                 ram_tile_t tile);
    return ram_ceiling(depth, tile.depth) * ram_ceiling(width, tile.width);
  endfunction

  function automatic int unsigned ram_tile_waste(int unsigned depth, int unsigned width,
                                                 ram_tile_t tile);
    return ram_tile_count(depth, width, tile) * tile.depth * tile.width - depth * width;
  endfunction

  // Fewest macros wins, then fewest unused bits, then the larger macro.
  function automatic int unsigned ram_choose_map(int unsigned depth, int unsigned width, bit flat,
                                                 ram_tiles_t tiles);
    int unsigned best_map = 1;
    if (flat || depth * width <= RAM_FLOP_LIMIT_BITS) return 0;
    for (int unsigned map = 2; map <= RAM_TILE_KINDS; map++) begin
      int unsigned count = ram_tile_count(depth, width, tiles[map]);
      int unsigned best_count = ram_tile_count(depth, width, tiles[best_map]);
      if (count < best_count || (count == best_count && ram_tile_waste(
              depth, width, tiles[map]
          ) < ram_tile_waste(
              depth, width, tiles[best_map]
          ))) begin
        best_map = map;
      end
    end
    return best_map;
  endfunction

  // COPY GROUPS
  // With the input register, one copy of the address and enables drives at
  // most RAM_PIN_LIMIT macros and one copy of the write data drives
  // RAM_PIN_LIMIT rows. Without it, one group covers everything. Either way
  // each RAM_PIN_LIMIT bits of read data have their own row select.
  function automatic int unsigned ram_access_rows(int unsigned rows, int unsigned columns,
                                                  bit input_register);
    if (!input_register) return rows;
    return (columns >= RAM_PIN_LIMIT) ? 1 : RAM_PIN_LIMIT / columns;
  endfunction

  function automatic int unsigned ram_data_rows(int unsigned rows, bit input_register);
    return input_register ? RAM_PIN_LIMIT : rows;
  endfunction

endpackage
