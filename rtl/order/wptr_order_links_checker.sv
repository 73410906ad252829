// Assertions and a membership shadow for wptr_order_links.
module wptr_order_links_checker
  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input links_op_t    order_links_op_l0,
    input links_op_t    links_op_l3,
    input next_link_t   head_l3,
    input logic         remove_head_l3,
    input next_link_t   next_link_l3,
    input slot_t        prev_link_l3,
    input logic         links_walker_result_valid_l4,
    input next_link_t   head_q                      [STRATEGY_PORTS],
    input links_count_t count_q                     [STRATEGY_PORTS]
);

  // INPUT
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(order_links_op_l0.valid))
  else $error("operation valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) order_links_op_l0.valid |-> !$isunknown(
      order_links_op_l0
  ))
  else $error("operation fields unknown");

  // RESULTS
  logic read_l3;

  assign read_l3 = links_op_l3.valid &&
      (links_op_l3.kind == LINKS_READ_HEAD || links_op_l3.kind == LINKS_READ_NEXT);

  assert property (@(posedge clk) disable iff (!rst_n) read_l3 |=> links_walker_result_valid_l4)
  else $error("read operation without a result");

  assert property (@(posedge clk) disable iff (!rst_n) !read_l3 |=> !links_walker_result_valid_l4)
  else $error("result without a read operation");

  // HEADS AND COUNTS
  for (genvar session = 0; session < STRATEGY_PORTS; session++) begin : g_session
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[session] == '0) == head_q[session].list_end)
    else $error("session %0d count %0d disagrees with its head", session, count_q[session]);
  end

  // MEMBERSHIP SHADOW
  // Tracked in l3 beside the design, so every link that l3 reads or forwards
  // can be checked against the list the design claims to hold.
  logic member[ORDER_SLOTS];
  logic inserted[ORDER_SLOTS];
  session_t owner[ORDER_SLOTS];
  generation_t member_generation[ORDER_SLOTS];
  links_count_t shadow_count[STRATEGY_PORTS];

  function automatic logic in_session(input slot_t slot, input session_t session);
    return member[slot] && owner[slot] == session;
  endfunction

  function automatic logic link_in_session(input next_link_t link, input session_t session);
    return link.list_end ||
        (in_session(link.slot, session) && member_generation[link.slot] == link.generation);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ORDER_SLOTS; slot++) begin
        member[slot]   <= 1'b0;
        inserted[slot] <= 1'b0;
      end
      for (int session = 0; session < STRATEGY_PORTS; session++) begin
        shadow_count[session] <= '0;
      end
    end else begin
      for (int session = 0; session < STRATEGY_PORTS; session++) begin
        assert (count_q[session] == shadow_count[session])
        else
          $error(
              "session %0d count %0d, shadow %0d", session, count_q[session], shadow_count[session]
          );
      end

      if (links_op_l3.valid) begin
        case (links_op_l3.kind)
          LINKS_INSERT: begin
            assert (!member[links_op_l3.slot])
            else $error("slot %0d inserted while in a list", links_op_l3.slot);
            assert (link_in_session(head_l3, links_op_l3.session))
            else
              $error("session %0d head %0d is not in its list", links_op_l3.session, head_l3.slot);
            member[links_op_l3.slot] <= 1'b1;
            inserted[links_op_l3.slot] <= 1'b1;
            owner[links_op_l3.slot] <= links_op_l3.session;
            member_generation[links_op_l3.slot] <= links_op_l3.generation;
            shadow_count[links_op_l3.session] <= shadow_count[links_op_l3.session] + 1'b1;
          end

          LINKS_REMOVE: begin
            assert (in_session(links_op_l3.slot, links_op_l3.session))
            else
              $error(
                  "slot %0d removed while not in session %0d", links_op_l3.slot, links_op_l3.session
              );
            assert (link_in_session(next_link_l3, links_op_l3.session))
            else
              $error(
                  "removed slot %0d has next %0d outside its list",
                  links_op_l3.slot,
                  next_link_l3.slot
              );
            assert (remove_head_l3 || (in_session(
                prev_link_l3, links_op_l3.session
            ) && prev_link_l3 != links_op_l3.slot))
            else
              $error(
                  "removed slot %0d has prev %0d outside its list", links_op_l3.slot, prev_link_l3
              );
            member[links_op_l3.slot] <= 1'b0;
            shadow_count[links_op_l3.session] <= shadow_count[links_op_l3.session] - 1'b1;
          end

          LINKS_READ_HEAD: begin
            assert (link_in_session(head_l3, links_op_l3.session))
            else
              $error("session %0d head %0d is not in its list", links_op_l3.session, head_l3.slot);
          end

          LINKS_READ_NEXT: begin
            assert (inserted[links_op_l3.slot])
            else $error("next of slot %0d read before it was ever inserted", links_op_l3.slot);
            assert (!member[links_op_l3.slot] || link_in_session(
                next_link_l3, owner[links_op_l3.slot]
            ))
            else
              $error("slot %0d has next %0d outside its list", links_op_l3.slot, next_link_l3.slot);
          end

          default: begin
          end
        endcase
      end
    end
  end

endmodule

bind wptr_order_links wptr_order_links_checker u_wptr_order_links_checker (
    .clk(clk),
    .rst_n(rst_n),
    .order_links_op_l0(order_links_op_l0),
    .links_op_l3(links_op_l3),
    .head_l3(head_l3),
    .remove_head_l3(remove_head_l3),
    .next_link_l3(next_link_l3),
    .prev_link_l3(prev_link_l3),
    .links_walker_result_valid_l4(links_walker_result_l4.valid),
    .head_q(head_q),
    .count_q(count_q)
);
