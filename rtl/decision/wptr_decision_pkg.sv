// Transaction kinds, reason applicability and stage records of the decision unit.
package wptr_decision_pkg;

  // Lint of any other top elaborates this package too
  // verilator lint_off UNUSEDPARAM

  import wptr_pkg::*;

  // STAGES
  localparam int unsigned STAGE_FAIL_CLOSED = 2;
  localparam int unsigned STAGE_LIMITS = STAGE_E + ARITH_LIMITS_DELAY;
  localparam int unsigned PAYLOAD_DELAY = STAGE_F1 - STAGE_TXN;
  localparam int unsigned ORDER_FIELDS_DELAY = STAGE_F1 - STAGE_E;

  typedef enum logic [2:0] {
    KIND_NONE      = 3'd0,
    KIND_NEW       = 3'd1,
    KIND_CANCEL    = 3'd2,
    KIND_REPLACE   = 3'd3,
    KIND_MALFORMED = 3'd4,  // strategy record
    KIND_REPORT    = 3'd5,
    KIND_STEP      = 3'd6,
    KIND_QUERY     = 3'd7
  } kind_e;

  // REASON APPLICABILITY
  typedef struct packed {
    logic new_order;
    logic replace;
    logic cancel;
  } reason_types_t;

  function automatic reason_types_t reason_types(int unsigned code);
    case (code)
      1, 7, 27: return '{new_order: 1'b1, replace: 1'b1, cancel: 1'b1};
      2, 3, 4, 5, 6, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 28: begin
        return '{new_order: 1'b1, replace: 1'b1, cancel: 1'b0};
      end
      8, 24, 25, 26: return '{new_order: 1'b1, replace: 1'b0, cancel: 1'b0};
      9, 10: return '{new_order: 1'b0, replace: 1'b1, cancel: 1'b1};
      11: return '{new_order: 1'b0, replace: 1'b1, cancel: 1'b0};
      default: return '0;
    endcase
  endfunction

  function automatic reason_mask_t reason_bit(reason_e reason);
    reason_mask_t mask;
    mask = '0;
    mask[int'(reason)] = 1'b1;
    return mask;
  endfunction

  function automatic reason_mask_t applies_to(kind_e kind);
    reason_mask_t  mask;
    reason_types_t types;
    mask = '0;
    for (int unsigned code = 1; code <= REASONS; code++) begin
      types = reason_types(code);
      case (kind)
        KIND_NEW: mask[code] = types.new_order;
        KIND_REPLACE: mask[code] = types.replace;
        KIND_CANCEL: mask[code] = types.cancel;
        default: mask[code] = 1'b0;
      endcase
    end
    return mask;
  endfunction

  localparam reason_mask_t APPLIES_NEW = applies_to(KIND_NEW);
  localparam reason_mask_t APPLIES_REPLACE = applies_to(KIND_REPLACE);
  localparam reason_mask_t APPLIES_CANCEL = applies_to(KIND_CANCEL);
  localparam reason_mask_t APPLIES_MALFORMED = reason_bit(REASON_MALFORMED);
  // A mass-cancel step goes out whatever the links, kills and gate say
  localparam reason_mask_t APPLIES_STEP = reason_bit(
      REASON_UNKNOWN_ORDER
  ) | reason_bit(
      REASON_CANCEL_PENDING
  );
  localparam reason_mask_t ARITH_REASONS = reason_bit(
      REASON_LOT
  ) | reason_bit(
      REASON_QUANTITY_LIMIT
  ) | reason_bit(
      REASON_TICK
  ) | reason_bit(
      REASON_COLLAR
  ) | reason_bit(
      REASON_STALE_REFERENCE
  ) | reason_bit(
      REASON_NOTIONAL_OVERFLOW
  ) | reason_bit(
      REASON_ORDER_NOTIONAL_LIMIT
  );

  // STAGE RECORDS
  // Stages 1 to 7
  typedef struct packed {
    kind_e       kind;
    logic        malformed;
    logic        fill;
    logic        replace_ack;
    session_t    session;
    side_e       side;
    venue_t      venue;
    instrument_t instrument;
    account_t    account;
    price_t      price;
    quantity_t   quantity;
    ptp_t        ptp;
    logic        bank;
    logic        fail_closed;  // from stage 2
  } early_t;

  // Stages 7 to 22
  typedef struct packed {
    kind_e        kind;
    session_t     session;
    venue_t       venue;
    account_t     account;
    group_t       group;              // levels of the kill lookup
    firm_t        firm;
    credit_kind_e credit_kind;
    venue_t       credit_venue;
    logic         fail_closed;
    logic         session_blocked;
    logic         instrument_closed;
    logic         venue_not_allowed;
    logic         report_applied;
    logic [7:0]   report_outcome;
  } late_t;

  // Transaction fields only egress, audit and registers read, stage 1 to 22
  typedef struct packed {
    source_t     source;
    logic [7:0]  record_type;
    logic        malformed;
    side_e       side;
    instrument_t instrument;
    client_id_t  client_order_id;
    price_t      price;
    quantity_t   quantity;
    logic [63:0] tag;
    sequence_t   sequence_number;
    cycle_t      cycle;
    ptp_t        ptp;
    logic        bank;
  } payload_t;

  // Fields of the order a cancel, replace or step names, stage 7 to 22
  typedef struct packed {
    session_t    session;
    side_e       side;
    venue_t      venue;
    instrument_t instrument;
    account_t    account;
    client_id_t  client_order_id;
  } order_fields_t;

  // verilator lint_on UNUSEDPARAM

endpackage
