// Assertions and a membership shadow for wptr_order_links.
module wptr_order_links_checker
  import wptr_pkg::*;
  import wptr_order_links_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input links_op_t     order_links_op_l0,
    input walker_read_t  walker_links_read_l0,
    input logic          links_walker_read_ready,
    input links_op_t     links_op_l3,
    input walker_read_t  walker_read_l3,
    input next_link_t    head_l3,
    input logic          remove_head_l3,
    input next_word_t    next_word_l3,
    input prev_word_t    prev_word_l3,
    input links_result_t links_walker_result_l4,
    input links_remove_t links_walker_remove_l4,
    input next_link_t    head_q                 [STRATEGY_PORTS],
    input links_count_t  count_q                [STRATEGY_PORTS]
);

  // INPUT
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(order_links_op_l0.valid))
  else $error("operation valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) order_links_op_l0.valid |-> !$isunknown(
      order_links_op_l0
  ))
  else $error("operation fields unknown");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(walker_links_read_l0.valid))
  else $error("walker read valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) walker_links_read_l0.valid |-> !$isunknown(
      walker_links_read_l0.slot
  ))
  else $error("walker read slot unknown");

  // READ PORT
  assert property (@(posedge clk) disable iff (!rst_n)
      links_walker_read_ready == !(order_links_op_l0.valid && order_links_op_l0.kind == LINKS_REMOVE))
  else $error("walker read refused outside a remove");

  assert property (@(posedge clk) disable iff (!rst_n)
      walker_links_read_l0.valid && links_walker_read_ready |-> ##3 walker_read_l3.valid ##1
      links_walker_result_l4.valid)
  else $error("taken walker read without a result");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(walker_links_read_l0.valid && links_walker_read_ready) |-> ##4 !links_walker_result_l4.valid)
  else $error("result without a taken walker read");

  assert property (@(posedge clk) disable iff (!rst_n)
      (links_op_l3.valid && links_op_l3.kind == LINKS_REMOVE) |=> links_walker_remove_l4.valid)
  else $error("remove without a notice");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(links_op_l3.valid && links_op_l3.kind == LINKS_REMOVE) |=> !links_walker_remove_l4.valid)
  else $error("notice without a remove");

  // HEADS AND COUNTS
  for (genvar session = 0; session < STRATEGY_PORTS; session++) begin : g_session
    assert property (@(posedge clk) disable iff (!rst_n)
        (count_q[session] == '0) == head_q[session].list_end)
    else $error("session %0d count %0d disagrees with its head", session, count_q[session]);
  end

  // MEMBERSHIP SHADOW
  // Tracked in l3 beside the design, so every word that l3 reads or forwards
  // can be checked against the list the design claims to hold.
  logic member[ORDER_SLOTS];
  logic inserted[ORDER_SLOTS];
  session_t owner[ORDER_SLOTS];
  generation_t member_generation[ORDER_SLOTS];
  venue_t member_venue[ORDER_SLOTS];
  account_t member_account[ORDER_SLOTS];
  links_count_t shadow_count[STRATEGY_PORTS];

  function automatic logic in_session(input slot_t slot, input session_t session);
    return member[slot] && owner[slot] == session;
  endfunction

  function automatic logic link_in_session(input next_link_t link, input session_t session);
    return link.list_end ||
        (in_session(link.slot, session) && member_generation[link.slot] == link.generation &&
         member_venue[link.slot] == link.venue && member_account[link.slot] == link.account);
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

      // The walker read in l3 sees nothing of the operation beside it.
      if (walker_read_l3.valid) begin
        assert (inserted[walker_read_l3.slot])
        else $error("next of slot %0d read before it was ever inserted", walker_read_l3.slot);
        assert (!member[walker_read_l3.slot] ||
                (next_word_l3.own_generation == member_generation[walker_read_l3.slot] &&
                 link_in_session(
            next_word_l3.link, owner[walker_read_l3.slot]
        )))
        else
          $error(
              "slot %0d has next %0d outside its list", walker_read_l3.slot, next_word_l3.link.slot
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
            member_venue[links_op_l3.slot] <= links_op_l3.venue;
            member_account[links_op_l3.slot] <= links_op_l3.account;
            shadow_count[links_op_l3.session] <= shadow_count[links_op_l3.session] + 1'b1;
          end

          default: begin
            assert (in_session(links_op_l3.slot, links_op_l3.session))
            else
              $error(
                  "slot %0d removed while not in session %0d", links_op_l3.slot, links_op_l3.session
              );
            assert (next_word_l3.own_generation == member_generation[links_op_l3.slot])
            else $error("removed slot %0d has a stale own generation", links_op_l3.slot);
            assert (link_in_session(next_word_l3.link, links_op_l3.session))
            else
              $error(
                  "removed slot %0d has next %0d outside its list",
                  links_op_l3.slot,
                  next_word_l3.link.slot
              );
            assert (remove_head_l3 || (in_session(
                prev_word_l3.slot, links_op_l3.session
            ) && prev_word_l3.slot != links_op_l3.slot &&
                member_generation[prev_word_l3.slot] == prev_word_l3.generation))
            else
              $error(
                  "removed slot %0d has prev %0d outside its list",
                  links_op_l3.slot,
                  prev_word_l3.slot
              );
            member[links_op_l3.slot] <= 1'b0;
            shadow_count[links_op_l3.session] <= shadow_count[links_op_l3.session] - 1'b1;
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
    .walker_links_read_l0(walker_links_read_l0),
    .links_walker_read_ready(links_walker_read_ready),
    .links_op_l3(links_op_l3),
    .walker_read_l3(walker_read_l3),
    .head_l3(head_l3),
    .remove_head_l3(remove_head_l3),
    .next_word_l3(next_word_l3),
    .prev_word_l3(prev_word_l3),
    .links_walker_result_l4(links_walker_result_l4),
    .links_walker_remove_l4(links_walker_remove_l4),
    .head_q(head_q),
    .count_q(count_q)
);
