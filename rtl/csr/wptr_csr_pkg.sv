// Register map of the AXI4-Lite port.
package wptr_csr_pkg;

  // Lint of any other top elaborates this package too
  // verilator lint_off UNUSEDPARAM

  typedef logic [11:0] address_t;

  localparam address_t ADDRESS_ID = 12'h000;
  localparam address_t ADDRESS_VERSION = 12'h004;
  localparam address_t ADDRESS_CONTROL = 12'h008;
  localparam address_t ADDRESS_STATUS = 12'h00C;
  localparam address_t ADDRESS_EPOCH = 12'h010;
  localparam address_t ADDRESS_COMMIT = 12'h014;
  localparam address_t ADDRESS_COMMIT_SEQ_LO = 12'h018;
  localparam address_t ADDRESS_COMMIT_SEQ_HI = 12'h01C;
  localparam address_t ADDRESS_KILL = 12'h020;
  localparam address_t ADDRESS_ARB_REPORT_RUN = 12'h024;
  localparam address_t ADDRESS_LINK_STATUS = 12'h028;
  localparam address_t ADDRESS_ARB_STEP_RUN = 12'h02C;
  localparam address_t ADDRESS_RING_BASE_LO = 12'h030;
  localparam address_t ADDRESS_RING_BASE_HI = 12'h034;
  localparam address_t ADDRESS_RING_SIZE_LOG2 = 12'h038;
  localparam address_t ADDRESS_RING_PRODUCER = 12'h03C;
  localparam address_t ADDRESS_RING_CONSUMER = 12'h040;
  localparam address_t ADDRESS_RING_LOW_WATER = 12'h044;
  localparam address_t ADDRESS_RING_DROPPED = 12'h048;
  localparam address_t ADDRESS_FAIL_CLOSED = 12'h04C;
  localparam address_t ADDRESS_IRQ_STATUS = 12'h050;
  localparam address_t ADDRESS_IRQ_ENABLE = 12'h054;
  localparam address_t ADDRESS_MASS_CANCEL = 12'h058;
  localparam address_t ADDRESS_MASS_CANCEL_STATUS = 12'h05C;
  localparam address_t ADDRESS_QUERY_KEY = 12'h060;
  localparam address_t ADDRESS_QUERY_START = 12'h064;
  localparam address_t ADDRESS_QUERY_STATUS = 12'h068;
  localparam address_t ADDRESS_QUERY_SEQ_LO = 12'h070;
  localparam address_t ADDRESS_QUERY_SEQ_HI = 12'h074;
  localparam address_t ADDRESS_QUERY_OPEN_BUY_LO = 12'h078;
  localparam address_t ADDRESS_QUERY_OPEN_BUY_HI = 12'h07C;
  localparam address_t ADDRESS_QUERY_OPEN_SELL_LO = 12'h080;
  localparam address_t ADDRESS_QUERY_OPEN_SELL_HI = 12'h084;
  localparam address_t ADDRESS_QUERY_NET_LO = 12'h088;
  localparam address_t ADDRESS_QUERY_NET_HI = 12'h08C;
  localparam address_t ADDRESS_QUERY_ACCOUNT_OPEN = 12'h090;  // four words each
  localparam address_t ADDRESS_QUERY_GROUP_OPEN = 12'h0A0;
  localparam address_t ADDRESS_QUERY_FIRM_OPEN = 12'h0B0;
  localparam address_t ADDRESS_SESSION_RATE = 12'h0C0;  // interval and burst per session
  localparam address_t ADDRESS_SESSION_RATE_END = 12'h100;
  localparam address_t ADDRESS_COUNTER = 12'h100;  // two words each
  localparam address_t ADDRESS_COUNTER_END = 12'h158;
  localparam address_t ADDRESS_COUNTER_CLEAR = 12'h158;

  localparam logic [31:0] ID_VALUE = 32'h5750_5452;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [7:0] REPORT_RUN_RESET = 8'd8;
  localparam logic [7:0] STEP_RUN_RESET = 8'd8;
  localparam logic [4:0] RING_SIZE_LOG2_RESET = 5'd7;
  localparam int unsigned RING_BASE_LOW_W = 12;  // 4 KiB aligned

  localparam logic [1:0] RESPONSE_OKAY = 2'b00;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_FAIL_CLOSED = 0;
  localparam int unsigned IRQ_COMMIT_DONE = 1;
  localparam int unsigned IRQ_MASS_CANCEL_DONE = 2;
  localparam int unsigned IRQ_OVERFILL = 3;
  localparam int unsigned IRQ_REPORT_DISCARDED = 4;
  localparam int unsigned IRQ_AUDIT_ERROR = 5;
  localparam int unsigned IRQ_QUERY_DONE = 6;
  localparam int unsigned IRQ_BITS = 7;

  // COUNTERS
  localparam int unsigned COUNTER_SEQUENCED = 0;
  localparam int unsigned COUNTER_NEW_ACCEPTED = 1;
  localparam int unsigned COUNTER_REPLACE_ACCEPTED = 2;
  localparam int unsigned COUNTER_CANCEL_ACCEPTED = 3;
  localparam int unsigned COUNTER_STRATEGY_REJECTED = 4;
  localparam int unsigned COUNTER_REPORT_APPLIED = 5;
  localparam int unsigned COUNTER_REPORT_DISCARDED = 6;
  localparam int unsigned COUNTER_OVERFILL = 7;
  localparam int unsigned COUNTER_VENUE_BUSY = 8;
  localparam int unsigned COUNTER_MASS_CANCEL_STEP = 9;
  localparam int unsigned COUNTER_CYCLE = 10;  // the sequencer's cycle count, never cleared
  localparam int unsigned EVENT_COUNTERS = 10;
  localparam int unsigned COUNTERS = 11;
  localparam int unsigned COUNTER_W = 64;

  // MASS CANCEL COMMAND
  typedef struct packed {
    wptr_pkg::session_t session;         // [2:0]
    logic               account_filter;  // [8]
    logic               all_sessions;    // [9], only with account_filter
    wptr_pkg::account_t account;         // [27:16]
  } mass_cancel_command_t;

  // verilator lint_on UNUSEDPARAM

endpackage
