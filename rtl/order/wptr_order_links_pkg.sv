// Operation and result types of the per-session order lists.
package wptr_order_links_pkg;

  import wptr_pkg::*;

  // Link stage n is n cycles after the operation is presented.
  localparam int unsigned LINKS_RESULT_LATENCY = 4;
  localparam int unsigned LINKS_COUNT_W = SLOT_W + 1;

  typedef logic [LINKS_COUNT_W-1:0] links_count_t;

  typedef enum logic [1:0] {
    LINKS_INSERT    = 2'd0,
    LINKS_REMOVE    = 2'd1,
    LINKS_READ_HEAD = 2'd2,
    LINKS_READ_NEXT = 2'd3
  } links_kind_e;

  typedef struct packed {
    logic        valid;
    links_kind_e kind;
    session_t    session;     // insert, remove, read head
    slot_t       slot;        // insert, remove, read next
    generation_t generation;  // insert
  } links_op_t;

  // Next-RAM word, head register and read result
  typedef struct packed {
    logic        list_end;    // no next order, or an empty list
    slot_t       slot;
    generation_t generation;
  } next_link_t;

  typedef struct packed {
    logic       valid;
    next_link_t link;
  } links_result_t;

endpackage
