// Doubly linked list of live orders for each session, read by the mass-cancel walker.
module wptr_order_links
  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  links_op_t                          order_links_op_l0,
    input  walker_read_t                       walker_links_read_l0,
    output logic                               links_walker_read_ready,
    output links_result_t                      links_walker_result_l4,
    output links_remove_t                      links_walker_remove_l4,
    output links_heads_t                       links_walker_head,
    output links_count_t  [STRATEGY_PORTS-1:0] links_csr_session_count
);

  localparam int unsigned READ_LATENCY = 2;  // after the input register of the RAMs
  localparam int unsigned FORWARD_DEPTH = 3;  // writes still invisible to a read, stages l4 to l6

  if (LINKS_RESULT_LATENCY != READ_LATENCY + 2) begin : g_bad_latency
    $error("wptr_order_links: result stage does not match LINKS_RESULT_LATENCY");
  end

  typedef struct packed {
    slot_t      address;
    next_word_t word;
  } next_write_t;

  typedef struct packed {
    slot_t      address;
    prev_word_t word;
  } prev_write_t;

  // OPERATION PIPELINE
  // A walker read uses the next memory only in cycles without a remove. The
  // fields of an operation or a read are loaded only under its valid bit.
  logic op_valid_l1;
  logic op_valid_l2;
  logic op_valid_l3;
  links_op_t op_fields_l1;
  links_op_t op_fields_l2;
  links_op_t op_fields_l3;
  links_op_t links_op_l3;
  logic walker_valid_l1;
  logic walker_valid_l2;
  logic walker_valid_l3;
  slot_t walker_slot_l1;
  slot_t walker_slot_l2;
  slot_t walker_slot_l3;
  walker_read_t walker_read_l3;
  logic remove_l0;
  logic walker_read_l0;

  assign remove_l0 = order_links_op_l0.valid && order_links_op_l0.kind == LINKS_REMOVE;
  assign walker_read_l0 = walker_links_read_l0.valid && !remove_l0;
  assign links_walker_read_ready = !remove_l0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_l1 <= 1'b0;
      op_valid_l2 <= 1'b0;
      op_valid_l3 <= 1'b0;
      walker_valid_l1 <= 1'b0;
      walker_valid_l2 <= 1'b0;
      walker_valid_l3 <= 1'b0;
    end else begin
      op_valid_l1 <= order_links_op_l0.valid;
      op_valid_l2 <= op_valid_l1;
      op_valid_l3 <= op_valid_l2;
      walker_valid_l1 <= walker_read_l0;
      walker_valid_l2 <= walker_valid_l1;
      walker_valid_l3 <= walker_valid_l2;
    end
  end

  always_ff @(posedge clk) begin
    if (order_links_op_l0.valid) begin
      op_fields_l1 <= order_links_op_l0;
    end
    if (op_valid_l1) begin
      op_fields_l2 <= op_fields_l1;
    end
    if (op_valid_l2) begin
      op_fields_l3 <= op_fields_l2;
    end
    if (walker_read_l0) begin
      walker_slot_l1 <= walker_links_read_l0.slot;
    end
    if (walker_valid_l1) begin
      walker_slot_l2 <= walker_slot_l1;
    end
    if (walker_valid_l2) begin
      walker_slot_l3 <= walker_slot_l2;
    end
  end

  always_comb begin
    links_op_l3 = op_fields_l3;
    links_op_l3.valid = op_valid_l3;
  end

  assign walker_read_l3 = '{valid: walker_valid_l3, slot: walker_slot_l3};

  // LINK RAMS
  // Reads are presented in l0 so that the input register of the RAMs adds no
  // stage. Writes are presented in l3, which keeps them visible to the same
  // reads as before, so the forwarding window is unchanged.
  logic next_read_enable_l0;
  slot_t next_read_address_l0;
  next_word_t next_read_l3;
  prev_word_t prev_read_l3;
  logic next_write_l3;
  next_write_t next_write_data_l3;
  logic prev_write_l3;
  prev_write_t prev_write_data_l3;

  logic [FORWARD_DEPTH-1:0] next_write_valid_q;  // index 0 is stage l4
  next_write_t next_write_q[FORWARD_DEPTH];
  logic [FORWARD_DEPTH-1:0] prev_write_valid_q;
  prev_write_t prev_write_q[FORWARD_DEPTH];

  assign next_read_enable_l0  = remove_l0 || walker_read_l0;
  assign next_read_address_l0 = remove_l0 ? order_links_op_l0.slot : walker_links_read_l0.slot;

  wptr_ram_1r1w #(
      .DEPTH(ORDER_SLOTS),
      .WIDTH($bits(next_word_t)),
      .READ_LATENCY(READ_LATENCY),
      .INPUT_REGISTER(1'b1)
  ) u_next_ram (
      .clk(clk),
      .read_enable(next_read_enable_l0),
      .read_address(next_read_address_l0),
      .read_data(next_read_l3),
      .write_enable(next_write_l3),
      .write_address(next_write_data_l3.address),
      .write_data(next_write_data_l3.word)
  );

  wptr_ram_1r1w #(
      .DEPTH(ORDER_SLOTS),
      .WIDTH($bits(prev_word_t)),
      .READ_LATENCY(READ_LATENCY),
      .INPUT_REGISTER(1'b1)
  ) u_prev_ram (
      .clk(clk),
      .read_enable(remove_l0),
      .read_address(order_links_op_l0.slot),
      .read_data(prev_read_l3),
      .write_enable(prev_write_l3),
      .write_address(prev_write_data_l3.address),
      .write_data(prev_write_data_l3.word)
  );

  // FORWARDING
  // A read presented in l0 misses the writes of the three operations directly
  // ahead, so those are taken from the write history, the youngest winning.
  logic remove_l3;
  slot_t read_slot_l3;
  next_word_t next_word_l3;
  prev_word_t prev_word_l3;

  assign remove_l3 = links_op_l3.valid && links_op_l3.kind == LINKS_REMOVE;
  assign read_slot_l3 = remove_l3 ? links_op_l3.slot : walker_read_l3.slot;

  always_comb begin
    next_word_l3 = next_read_l3;
    prev_word_l3 = prev_read_l3;
    for (int age = FORWARD_DEPTH - 1; age >= 0; age--) begin
      if (next_write_valid_q[age] && next_write_q[age].address == read_slot_l3) begin
        next_word_l3 = next_write_q[age].word;
      end
      if (prev_write_valid_q[age] && prev_write_q[age].address == links_op_l3.slot) begin
        prev_word_l3 = prev_write_q[age].word;
      end
    end
  end

  // LIST UPDATE
  next_link_t head_q[STRATEGY_PORTS];
  links_count_t count_q[STRATEGY_PORTS];

  next_link_t head_l3;
  logic remove_head_l3;
  logic head_write_l3;
  next_link_t head_new_l3;
  logic count_up_l3;
  logic count_down_l3;

  assign head_l3 = head_q[links_op_l3.session];
  assign remove_head_l3 = !head_l3.list_end && head_l3.slot == links_op_l3.slot;

  always_comb begin
    next_write_l3 = 1'b0;
    next_write_data_l3.address = links_op_l3.slot;
    next_write_data_l3.word.own_generation = links_op_l3.generation;
    next_write_data_l3.word.link = head_l3;
    prev_write_l3 = 1'b0;
    prev_write_data_l3.address = head_l3.slot;
    prev_write_data_l3.word.slot = links_op_l3.slot;
    prev_write_data_l3.word.generation = links_op_l3.generation;
    head_write_l3 = 1'b0;
    head_new_l3.list_end = 1'b0;
    head_new_l3.slot = links_op_l3.slot;
    head_new_l3.generation = links_op_l3.generation;
    head_new_l3.venue = links_op_l3.venue;
    head_new_l3.account = links_op_l3.account;
    count_up_l3 = 1'b0;
    count_down_l3 = 1'b0;

    if (links_op_l3.valid) begin
      case (links_op_l3.kind)
        LINKS_INSERT: begin
          next_write_l3 = 1'b1;
          prev_write_l3 = !head_l3.list_end;
          head_write_l3 = 1'b1;
          count_up_l3   = 1'b1;
        end

        // The removed node keeps its own words so that a walker on it can step off.
        default: begin
          count_down_l3 = 1'b1;
          if (remove_head_l3) begin
            head_write_l3 = 1'b1;
            head_new_l3   = next_word_l3.link;
          end else begin
            next_write_l3 = 1'b1;
            next_write_data_l3.address = prev_word_l3.slot;
            next_write_data_l3.word.own_generation = prev_word_l3.generation;
            next_write_data_l3.word.link = next_word_l3.link;
            prev_write_l3 = !next_word_l3.link.list_end;
            prev_write_data_l3.address = next_word_l3.link.slot;
            prev_write_data_l3.word = prev_word_l3;
          end
        end
      endcase
    end
  end

  // HEADS AND COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int session = 0; session < STRATEGY_PORTS; session++) begin
        head_q[session]  <= '{list_end: 1'b1, default: '0};
        count_q[session] <= '0;
      end
    end else begin
      if (head_write_l3) begin
        head_q[links_op_l3.session] <= head_new_l3;
      end
      if (count_up_l3) begin
        count_q[links_op_l3.session] <= count_q[links_op_l3.session] + 1'b1;
      end else if (count_down_l3) begin
        count_q[links_op_l3.session] <= count_q[links_op_l3.session] - 1'b1;
      end
    end
  end

  for (genvar session = 0; session < STRATEGY_PORTS; session++) begin : g_session
    assign links_csr_session_count[session] = count_q[session];
    assign links_walker_head[session] = head_q[session];
  end

  // WRITE HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_write_valid_q <= '0;
      prev_write_valid_q <= '0;
    end else begin
      next_write_valid_q <= {next_write_valid_q[FORWARD_DEPTH-2:0], next_write_l3};
      prev_write_valid_q <= {prev_write_valid_q[FORWARD_DEPTH-2:0], prev_write_l3};
    end
  end

  always_ff @(posedge clk) begin
    if (next_write_l3) begin
      next_write_q[0] <= next_write_data_l3;
    end
    if (prev_write_l3) begin
      prev_write_q[0] <= prev_write_data_l3;
    end
    for (int age = 1; age < FORWARD_DEPTH; age++) begin
      if (next_write_valid_q[age-1]) begin
        next_write_q[age] <= next_write_q[age-1];
      end
      if (prev_write_valid_q[age-1]) begin
        prev_write_q[age] <= prev_write_q[age-1];
      end
    end
  end

  // RESULTS
  logic result_valid_l4;
  next_word_t result_word_l4;
  logic remove_valid_l4;
  links_remove_t remove_notice_l4;
  links_remove_t remove_notice_l3;

  assign remove_notice_l3.valid = remove_l3;
  assign remove_notice_l3.session = links_op_l3.session;
  assign remove_notice_l3.slot = links_op_l3.slot;
  assign remove_notice_l3.generation = next_word_l3.own_generation;
  assign remove_notice_l3.link = next_word_l3.link;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_l4 <= 1'b0;
      remove_valid_l4 <= 1'b0;
    end else begin
      result_valid_l4 <= walker_read_l3.valid;
      remove_valid_l4 <= remove_l3;
    end
  end

  always_ff @(posedge clk) begin
    if (walker_read_l3.valid) begin
      result_word_l4 <= next_word_l3;
    end
    if (remove_l3) begin
      remove_notice_l4 <= remove_notice_l3;
    end
  end

  assign links_walker_result_l4 = '{valid: result_valid_l4, word: result_word_l4};

  always_comb begin
    links_walker_remove_l4 = remove_notice_l4;
    links_walker_remove_l4.valid = remove_valid_l4;
  end

endmodule
