// Assertions for wptr_egress.
module wptr_egress_checker
  import wptr_pkg::*;
#(
    parameter int unsigned CREDIT_W      = 6,
    parameter int unsigned VENUE_COUNT_W = 6,
    parameter int unsigned SLOT_OWED_W   = 4
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    init_active,
    input credit_request_t                                         decision_egress_credit_s20,
    input vote_t                                                   egress_decision_vote_s21,
    input logic                                                    decision_egress_accept_s22,
    input decided_t                                                decision_egress_decided_s22,
    input logic            [   VENUE_PORTS-1:0][       BEAT_W-1:0] m_venue_tdata,
    input logic            [   VENUE_PORTS-1:0]                    m_venue_tvalid,
    input logic            [   VENUE_PORTS-1:0]                    m_venue_tready,
    input logic            [   VENUE_PORTS-1:0]                    m_venue_tlast,
    input logic            [STRATEGY_PORTS-1:0][       BEAT_W-1:0] m_response_tdata,
    input logic            [STRATEGY_PORTS-1:0]                    m_response_tvalid,
    input logic            [STRATEGY_PORTS-1:0]                    m_response_tready,
    input logic            [STRATEGY_PORTS-1:0]                    m_response_tlast,
    input logic            [   VENUE_PORTS-1:0][     CREDIT_W-1:0] credit_free,
    input logic            [   VENUE_PORTS-1:0]                    credit_take_s22,
    input logic            [   VENUE_PORTS-1:0]                    venue_record_done,
    input logic                                                    venue_push_s23,
    input logic            [   VENUE_PORTS-1:0]                    venue_push,
    input logic            [   VENUE_PORTS-1:0]                    venue_push_ready,
    input logic            [   VENUE_PORTS-1:0][VENUE_COUNT_W-1:0] venue_count,
    input logic            [STRATEGY_PORTS-1:0]                    response_push,
    input logic            [STRATEGY_PORTS-1:0]                    response_push_ready,
    input logic            [STRATEGY_PORTS-1:0][  SLOT_OWED_W-1:0] slot_owed_q,
    input logic            [   VENUE_PORTS-1:0][     CREDIT_W-1:0] egress_mass_cancel_credit_free
);

  localparam reason_mask_t VENUE_BUSY_MASK = reason_mask_t'(1) << (REASON_VENUE_BUSY - 1);

  // STREAMS
  for (genvar venue = 0; venue < VENUE_PORTS; venue++) begin : g_venue_stream
    logic [2:0] beat_count_q;
    logic stalled_q;
    logic [BEAT_W:0] beat;
    logic [BEAT_W:0] beat_q;

    assign beat = {m_venue_tlast[venue], m_venue_tdata[venue]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= m_venue_tvalid[venue] && !m_venue_tready[venue];
      end
    end

    always_ff @(posedge clk) begin
      beat_q <= beat;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        stalled_q |-> m_venue_tvalid[venue] && beat == beat_q)
    else $error("venue %0d: beat changed while stalled", venue);

    assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !m_venue_tvalid[venue])
    else $error("venue %0d: TVALID during the init sweep", venue);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_count_q <= '0;
      end else if (m_venue_tvalid[venue] && m_venue_tready[venue]) begin
        assert (m_venue_tlast[venue] == (beat_count_q == 3'd7))
        else $error("venue %0d: TLAST %b on beat %0d", venue, m_venue_tlast[venue], beat_count_q);
        beat_count_q <= beat_count_q + 1'b1;
      end
    end
  end

  for (genvar port = 0; port < STRATEGY_PORTS; port++) begin : g_response_stream
    logic [2:0] beat_count_q;
    logic stalled_q;
    logic [BEAT_W:0] beat;
    logic [BEAT_W:0] beat_q;

    assign beat = {m_response_tlast[port], m_response_tdata[port]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= m_response_tvalid[port] && !m_response_tready[port];
      end
    end

    always_ff @(posedge clk) begin
      beat_q <= beat;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        stalled_q |-> m_response_tvalid[port] && beat == beat_q)
    else $error("response %0d: beat changed while stalled", port);

    assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !m_response_tvalid[port])
    else $error("response %0d: TVALID during the init sweep", port);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_count_q <= '0;
      end else if (m_response_tvalid[port] && m_response_tready[port]) begin
        assert (m_response_tlast[port] == (beat_count_q == 3'd7))
        else
          $error("response %0d: TLAST %b on beat %0d", port, m_response_tlast[port], beat_count_q);
        beat_count_q <= beat_count_q + 1'b1;
      end
    end
  end

  // CREDITS AND FIFOS
  for (genvar venue = 0; venue < VENUE_PORTS; venue++) begin : g_credit
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_free[venue] <= CREDIT_W'(EGRESS_RECORDS))
    else $error("venue %0d: %0d free credits", venue, credit_free[venue]);

    assert property (@(posedge clk) disable iff (!rst_n)
        !(credit_take_s22[venue] && !venue_record_done[venue] && credit_free[venue] == '0))
    else $error("venue %0d: credit taken below zero", venue);

    // Every credit out is a record in stage 23 or in the FIFO
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(credit_free[venue]) + 32'(venue_count[venue]) + 32'(venue_push[venue]) ==
        EGRESS_RECORDS)
    else
      $error(
          "venue %0d: %0d free, %0d queued, push %b",
          venue,
          credit_free[venue],
          venue_count[venue],
          venue_push[venue]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        venue_push[venue] |-> venue_push_ready[venue])
    else $error("venue %0d: FIFO overflow", venue);

    // The walker sees the credits left once stage 22 has taken its own
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(egress_mass_cancel_credit_free[venue]) + 32'(credit_take_s22[venue]) +
        32'(venue_count[venue]) + 32'(venue_push[venue]) == EGRESS_RECORDS)
    else
      $error(
          "venue %0d: %0d free for steps, take %b, %0d queued",
          venue,
          egress_mass_cancel_credit_free[venue],
          credit_take_s22[venue],
          venue_count[venue]
      );
  end

  for (genvar port = 0; port < STRATEGY_PORTS; port++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        response_push[port] |-> response_push_ready[port])
    else $error("response %0d: FIFO overflow", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        slot_owed_q[port] <= SLOT_OWED_W'(RESPONSE_RECORDS))
    else $error("response %0d: %0d slot returns owed", port, slot_owed_q[port]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(venue_push))
  else $error("two venue pushes in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) venue_push_s23 |-> venue_push != '0)
  else $error("venue record lost in stage 23");

  // VOTE
  assert property (@(posedge clk) disable iff (!rst_n)
      (egress_decision_vote_s21.if_ahead_commits & ~VENUE_BUSY_MASK) == '0 &&
      (egress_decision_vote_s21.if_ahead_rejected & ~VENUE_BUSY_MASK) == '0)
  else $error("vote raises a reason other than venue busy");

  // Taking a credit ahead can only make the venue busier
  assert property (@(posedge clk) disable iff (!rst_n)
      (egress_decision_vote_s21.if_ahead_rejected & ~egress_decision_vote_s21.if_ahead_commits) ==
      '0)
  else $error("venue busy only if the transaction ahead is rejected");

  // A step has its credit reserved at grant
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_egress_credit_s20.valid && decision_egress_credit_s20.kind == CREDIT_STEP |=>
      egress_decision_vote_s21 == '0)
  else $error("step voted venue busy");

  // DECISION INTERFACE
  logic   venue_record_s22;
  venue_t record_venue_s22;

  assign venue_record_s22 = decision_egress_decided_s22.txn.valid &&
      decision_egress_decided_s22.send_venue;
  assign record_venue_s22 = decision_egress_decided_s22.venue_type == TYPE_VENUE_NEW ?
      decision_egress_decided_s22.txn.venue : decision_egress_decided_s22.order_venue;

  // The queue keeps only the low type bits and no reserved handle bits
  assert property (@(posedge clk) disable iff (!rst_n)
      venue_record_s22 |-> decision_egress_decided_s22.venue_type == TYPE_VENUE_NEW ||
      decision_egress_decided_s22.venue_type == TYPE_VENUE_CANCEL ||
      decision_egress_decided_s22.venue_type == TYPE_VENUE_REPLACE)
  else $error("venue record of type %h", decision_egress_decided_s22.venue_type);

  assert property (@(posedge clk) disable iff (!rst_n)
      venue_record_s22 |-> decision_egress_decided_s22.handle.reserved == '0)
  else $error("venue record with reserved handle bits %h", decision_egress_decided_s22.handle);

  assert property (@(posedge clk) disable iff (!rst_n)
      decision_egress_accept_s22 |-> decision_egress_decided_s22.txn.valid &&
      decision_egress_decided_s22.accept)
  else $error("accept_s22 disagrees with decided_t");

  assert property (@(posedge clk) disable iff (!rst_n)
      venue_record_s22 |-> credit_take_s22 == (VENUE_PORTS'(1) << record_venue_s22))
  else $error("venue record without its credit");

  assert property (@(posedge clk) disable iff (!rst_n) credit_take_s22 != '0 |-> venue_record_s22)
  else $error("credit taken without a venue record");

  // An order or replace leaves the cancel reserve in place
  assert property (@(posedge clk) disable iff (!rst_n)
      venue_record_s22 && (decision_egress_decided_s22.venue_type == TYPE_VENUE_NEW ||
      decision_egress_decided_s22.venue_type == TYPE_VENUE_REPLACE) |->
      credit_free[record_venue_s22] > CREDIT_W'(EGRESS_CANCEL_RESERVE))
  else
    $error(
        "venue %0d: order record took one of the last %0d credits",
        record_venue_s22,
        credit_free[record_venue_s22]
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      decision_egress_decided_s22.txn.valid && decision_egress_decided_s22.send_response |->
      !decision_egress_accept_s22 &&
      decision_egress_decided_s22.txn.source < SOURCE_REPORT_BASE)
  else $error("response for an accepted or non-strategy transaction");

endmodule

bind wptr_egress wptr_egress_checker #(
    .CREDIT_W(CREDIT_W),
    .VENUE_COUNT_W(VENUE_COUNT_W),
    .SLOT_OWED_W(SLOT_OWED_W)
) u_wptr_egress_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .decision_egress_credit_s20(decision_egress_credit_s20),
    .egress_decision_vote_s21(egress_decision_vote_s21),
    .decision_egress_accept_s22(decision_egress_accept_s22),
    .decision_egress_decided_s22(decision_egress_decided_s22),
    .m_venue_tdata(m_venue_tdata),
    .m_venue_tvalid(m_venue_tvalid),
    .m_venue_tready(m_venue_tready),
    .m_venue_tlast(m_venue_tlast),
    .m_response_tdata(m_response_tdata),
    .m_response_tvalid(m_response_tvalid),
    .m_response_tready(m_response_tready),
    .m_response_tlast(m_response_tlast),
    .credit_free(credit_free),
    .credit_take_s22(credit_take_s22),
    .venue_record_done(venue_record_done),
    .venue_push_s23(venue_push_s23),
    .venue_push(venue_push),
    .venue_push_ready(venue_push_ready),
    .venue_count(venue_count),
    .response_push(response_push),
    .response_push_ready(response_push_ready),
    .slot_owed_q(slot_owed_q),
    .egress_mass_cancel_credit_free(egress_mass_cancel_credit_free)
);
