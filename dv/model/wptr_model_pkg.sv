// Transaction-level reference model of the gate.
package wptr_model_pkg;

  import wptr_model_types_pkg::*;

  // MODEL STATE RECORDS
  typedef struct packed {
    logic        live;
    logic [2:0]  session;
    logic [63:0] client_id;
    logic [11:0] account;
    logic [9:0]  group;
    logic [7:0]  firm;
    logic [15:0] instrument;
    logic        side;
    logic [2:0]  venue;
    logic [63:0] m9;
    logic [63:0] price;
    logic [39:0] total;
    logic [39:0] filled;
    logic        cancel_pending;
    logic        replace_pending;
    logic [63:0] new_price;
    logic [39:0] new_total;
    logic [39:0] extra_quantity;
    wide_t       extra_notional;
    logic [63:0] handle;
    logic [63:0] created_cycle;
    logic        index_table;
    logic [13:0] index_bucket;
    logic [2:0]  index_way;
  } order_t;

  typedef struct packed {
    logic [63:0] open_buy;
    logic [63:0] open_sell;
    logic [63:0] net;
    logic        table_index;
    logic [14:0] bucket;
    logic [1:0]  way;
  } position_t;

  typedef enum int {
    EVENT_FEED,
    EVENT_KILL,
    EVENT_STRATEGY_LINK,
    EVENT_VENUE_LINK,
    EVENT_CONTROL,
    EVENT_DEPARTURE,
    EVENT_RING_CONSUMER,
    EVENT_FAIL_CLOSED_CLEAR,
    EVENT_COMMIT,
    EVENT_EPOCH,
    EVENT_SESSION_INTERVAL,
    EVENT_SESSION_BURST,
    EVENT_RING_SIZE,
    EVENT_RING_LOW_WATER,
    EVENT_MASS_CANCEL,
    EVENT_REJECT_RAISE
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    longint cycle;
    longint effective;
    logic [63:0] arg0;
    logic [63:0] arg1;
    logic [63:0] arg2;
    int unsigned order;
  } event_t;

  // Sequence point offsets
  function automatic longint event_delay(input event_kind_e kind);
    case (kind)
      EVENT_KILL, EVENT_STRATEGY_LINK, EVENT_VENUE_LINK, EVENT_CONTROL, EVENT_DEPARTURE,
      EVENT_MASS_CANCEL, EVENT_REJECT_RAISE:
      return -19;
      default: return 2;
    endcase
  endfunction

  // MASS-CANCEL REQUESTS
  typedef struct {
    int unsigned id;
    bit disconnect;
    logic [2:0] session;
    bit account_filter;
    logic [11:0] account;
    longint raised_cycle;  // cycle of the link fall, write or cancel reject
    logic [63:0] point_sequence;  // first transaction the request does not cover
    bit active_bank;
    int unsigned covered;
  } mass_request_t;

  // An order a request covers
  typedef struct packed {
    logic [15:0] generation;
    logic [11:0] account;
    logic required;  // its end-of-request property is checked
    logic [7:0] steps;  // steps of this request that named it
    logic signed [63:0] settled;  // cycle of the cancel, step or end that settled it
  } mass_covered_t;

  // Busy seen low in read_cycle, or a host write accepted there (host_only)
  typedef struct {
    longint read_cycle;
    longint clear_cycle;  // IRQ_STATUS[2] last cleared
    bit irq_set;
    bit host_only;
  } mass_end_check_t;

  // TRANSACTION INPUT AND RESULT
  typedef struct {
    logic [63:0] sequence_number;
    logic [63:0] cycle;
    logic [63:0] ptp;
    logic [4:0] source;
    ingress_record_t record;
    logic [16:0] slot;  // gate's choice for a new order, or the step's order
    logic [15:0] generation;
    logic [11:0] query_account;
    logic [15:0] query_instrument;
  } txn_t;

  typedef struct packed {
    logic         found;
    logic [63:0]  open_buy;
    logic [63:0]  open_sell;
    logic [63:0]  net;
    logic [127:0] account_open;
    logic [127:0] group_open;
    logic [127:0] firm_open;
  } query_result_t;

  typedef struct {
    logic [7:0] outcome;
    logic [16:0] slot;
    logic [15:0] generation;
    audit_record_t audit;
    bit audit_dropped;
    bit venue_valid;
    logic [2:0] venue;
    record_t venue_beats;
    bit response_valid;
    logic [2:0] port;
    record_t response_beats;
    bit query_valid;
    query_result_t query;
  } result_t;

  `include "wptr_model_hash.svh"
  `include "wptr_model_config.svh"
  `include "wptr_model.svh"

endpackage
