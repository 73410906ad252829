// Stages, widths and types of the rate limiter.
package wptr_rate_pkg;
  import wptr_pkg::*;

  // STAGES
  localparam int unsigned STAGE_SESSION = STAGE_TXN;  // session parameters picked
  localparam int unsigned STAGE_ATTR = STAGE_CONFIG;  // account parameters arrive
  localparam int unsigned STAGE_PREPARE = 14;  // tolerance and bounds, four stages
  localparam int unsigned PREPARE_STAGES = 4;
  localparam int unsigned STAGE_PAIR = STAGE_PREPARE + PREPARE_STAGES;  // meets the slot ahead
  localparam int unsigned STAGE_READ = 16;  // account state read presented
  localparam int unsigned READ_LATENCY = 2;  // after the input register
  localparam int unsigned STAGE_BASE = STAGE_READ + 1 + READ_LATENCY;  // state up to stage 22 merged
  localparam int unsigned STAGE_COMMIT = STAGE_D + 1;
  localparam int unsigned WRITE_BUFFER_DEPTH = STAGE_BASE - STAGE_READ;

  // Session writes reach stage 1 through this many registers
  localparam int unsigned SESSION_WRITE_DELAY = SEQ_POINT_RATE_CONFIG + STAGE_SESSION;

  // WIDTHS
  localparam int unsigned TAT_W = CYCLE_W;
  localparam int unsigned TOLERANCE_W = RATE_BURST_W + RATE_INTERVAL_W;
  localparam int unsigned LATE_W = CYCLE_W + 1;  // a cycle plus an interval or a tolerance
  localparam int unsigned SIGNED_W = CYCLE_W + 2;

  typedef logic [TAT_W-1:0] tat_t;
  typedef logic [RATE_INTERVAL_W-1:0] interval_t;
  typedef logic [RATE_BURST_W-1:0] burst_t;
  typedef logic [TOLERANCE_W-1:0] tolerance_t;
  typedef logic [LATE_W-1:0] late_t;
  typedef logic signed [SIGNED_W-1:0] wide_t;

  typedef struct packed {
    interval_t interval;
    burst_t    burst;
  } rate_params_t;

  typedef rate_params_t [STRATEGY_PORTS-1:0] session_params_t;

  // Fields a slot carries to the buckets
  typedef struct packed {
    session_t     session;
    account_t     account;
    cycle_t       cycle;
    rate_params_t session_params;
    rate_params_t account_params;
  } rate_slot_t;

  // One decided write of an account bucket
  typedef struct packed {
    account_t account;
    tat_t     tat;
  } account_write_t;

endpackage
