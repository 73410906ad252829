// Operation, word and result types of the per-session order lists.
package wptr_order_links_pkg;

  import wptr_pkg::*;

  // Link stage n is n cycles after the operation is presented.
  localparam int unsigned LINKS_RESULT_LATENCY = 4;
  localparam int unsigned LINKS_COUNT_W = SLOT_W + 1;

  typedef logic [LINKS_COUNT_W-1:0] links_count_t;

  typedef enum logic {
    LINKS_INSERT = 1'b0,
    LINKS_REMOVE = 1'b1
  } links_kind_e;

  typedef struct packed {
    logic        valid;
    links_kind_e kind;
    session_t    session;
    slot_t       slot;
    generation_t generation;  // insert
    venue_t      venue;       // insert
    account_t    account;     // insert
  } links_op_t;

  // Link to an order, as the head registers and the next memory hold it
  typedef struct packed {
    logic        list_end;    // no next order, or an empty list
    slot_t       slot;
    generation_t generation;
    venue_t      venue;
    account_t    account;
  } next_link_t;

  typedef struct packed {
    generation_t own_generation;
    next_link_t  link;
  } next_word_t;

  typedef struct packed {
    slot_t       slot;
    generation_t generation;
  } prev_word_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } walker_read_t;

  typedef struct packed {
    logic       valid;
    next_word_t word;
  } links_result_t;

  // A removed order with its own generation and its link to the next older order
  typedef struct packed {
    logic        valid;
    session_t    session;
    slot_t       slot;
    generation_t generation;
    next_link_t  link;
  } links_remove_t;

  typedef next_link_t [STRATEGY_PORTS-1:0] links_heads_t;

endpackage
