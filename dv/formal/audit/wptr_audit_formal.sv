// Formal harness for wptr_audit with one watched transaction from its claim to stage 22.
module wptr_audit_formal
  import wptr_pkg::*;
#(
    parameter  int unsigned AUDIT_BUFFER_RECORDS = 4,
    parameter  int unsigned TAG_W                = 8,
    localparam int unsigned DECISION_DELAY       = STAGE_F1 - STAGE_TXN,
    localparam int unsigned BUFFER_COUNT_W       = $clog2(AUDIT_BUFFER_RECORDS + 1)
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_active,
    input logic        txn_valid,
    input logic        watch,
    input logic        m_axi_audit_awready,
    input logic        m_axi_audit_wready,
    input logic [ 1:0] m_axi_audit_bresp,
    input logic        m_axi_audit_bvalid,
    input logic [63:0] csr_audit_ring_base,
    input logic [ 4:0] csr_audit_ring_size_log2,
    input logic [31:0] csr_audit_ring_low_water,
    input logic [31:0] csr_audit_consumer,
    input logic        csr_audit_consumer_write,
    input logic        csr_audit_fail_closed_clear
);

  // SEQUENCER AND DECISION MODEL
  // Only the valid bit and the low bits of the sequence number are driven.
  // The decision pipeline hands each transaction to stage 22 after a fixed
  // delay.
  logic [TAG_W-1:0] sequence_q;
  logic [DECISION_DELAY-1:0] pipe_valid_q;
  logic [DECISION_DELAY-1:0][TAG_W-1:0] pipe_sequence_q;
  txn_t txn_s1;
  decided_t decided_s22;

  always_comb begin
    txn_s1 = '0;
    txn_s1.valid = txn_valid;
    txn_s1.sequence_number = SEQUENCE_W'(sequence_q);
    decided_s22 = '0;
    decided_s22.txn.valid = pipe_valid_q[DECISION_DELAY-1];
    decided_s22.txn.sequence_number = SEQUENCE_W'(pipe_sequence_q[DECISION_DELAY-1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q   <= '0;
      pipe_valid_q <= '0;
    end else begin
      if (txn_valid) begin
        sequence_q <= sequence_q + 1'b1;
      end
      pipe_valid_q <= {pipe_valid_q[DECISION_DELAY-2:0], txn_valid};
    end
  end

  always_ff @(posedge clk) begin
    pipe_sequence_q <= {pipe_sequence_q[DECISION_DELAY-2:0], sequence_q};
  end

  // UNIT
  logic         audit_decision_fail_closed_s2;
  logic         audit_sequencer_credit_return;
  logic [  3:0] m_axi_audit_awid;
  logic [ 63:0] m_axi_audit_awaddr;
  logic [  7:0] m_axi_audit_awlen;
  logic [  2:0] m_axi_audit_awsize;
  logic [  1:0] m_axi_audit_awburst;
  logic [  3:0] m_axi_audit_awcache;
  logic         m_axi_audit_awvalid;
  logic [511:0] m_axi_audit_wdata;
  logic [ 63:0] m_axi_audit_wstrb;
  logic         m_axi_audit_wlast;
  logic         m_axi_audit_wvalid;
  logic         m_axi_audit_bready;
  logic [ 31:0] audit_csr_producer;
  logic [ 31:0] audit_csr_dropped;
  logic         audit_csr_fail_closed;
  logic         audit_csr_error;
  logic         audit_csr_irq_fail_closed;
  logic         audit_csr_irq_error;

  wptr_audit #(
      .AUDIT_BUFFER_RECORDS(AUDIT_BUFFER_RECORDS)
  ) u_audit (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .sequencer_audit_txn_s1(txn_s1),
      .audit_decision_fail_closed_s2(audit_decision_fail_closed_s2),
      .decision_audit_decided_s22(decided_s22),
      .audit_sequencer_credit_return(audit_sequencer_credit_return),
      .m_axi_audit_awid(m_axi_audit_awid),
      .m_axi_audit_awaddr(m_axi_audit_awaddr),
      .m_axi_audit_awlen(m_axi_audit_awlen),
      .m_axi_audit_awsize(m_axi_audit_awsize),
      .m_axi_audit_awburst(m_axi_audit_awburst),
      .m_axi_audit_awcache(m_axi_audit_awcache),
      .m_axi_audit_awvalid(m_axi_audit_awvalid),
      .m_axi_audit_awready(m_axi_audit_awready),
      .m_axi_audit_wdata(m_axi_audit_wdata),
      .m_axi_audit_wstrb(m_axi_audit_wstrb),
      .m_axi_audit_wlast(m_axi_audit_wlast),
      .m_axi_audit_wvalid(m_axi_audit_wvalid),
      .m_axi_audit_wready(m_axi_audit_wready),
      .m_axi_audit_bid('0),
      .m_axi_audit_bresp(m_axi_audit_bresp),
      .m_axi_audit_bvalid(m_axi_audit_bvalid),
      .m_axi_audit_bready(m_axi_audit_bready),
      .csr_audit_ring_base(csr_audit_ring_base),
      .csr_audit_ring_size_log2(csr_audit_ring_size_log2),
      .csr_audit_ring_low_water(csr_audit_ring_low_water),
      .csr_audit_consumer(csr_audit_consumer),
      .csr_audit_consumer_write(csr_audit_consumer_write),
      .csr_audit_fail_closed_clear(csr_audit_fail_closed_clear),
      .audit_csr_producer(audit_csr_producer),
      .audit_csr_dropped(audit_csr_dropped),
      .audit_csr_fail_closed(audit_csr_fail_closed),
      .audit_csr_error(audit_csr_error),
      .audit_csr_irq_fail_closed(audit_csr_irq_fail_closed),
      .audit_csr_irq_error(audit_csr_irq_error)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // SEQUENCER CREDITS
  // Every transaction takes one buffer credit at sequencing, and the unit
  // returns it when the record leaves the buffer or is dropped.
  localparam int unsigned CREDIT_W = $clog2(AUDIT_BUFFER_RECORDS + 1);
  logic [CREDIT_W-1:0] credit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(AUDIT_BUFFER_RECORDS);
    end else if (txn_valid != audit_sequencer_credit_return) begin
      credit_q <= txn_valid ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!txn_valid || credit_q != '0);
    end
  end

  // CLAIMS AND DROPS
  // A transaction is dropped when its claim fails, and a taken claim is a
  // record that the unit must push in stage 22 beside the same transaction.
  logic claim_taken;
  logic dropped_now;
  logic [31:0] model_dropped_q;
  logic [DECISION_DELAY-1:0] pipe_taken_q;
  logic record_pushed;

  assign claim_taken   = u_audit.claim_taken_s1;
  assign dropped_now   = txn_valid && !claim_taken;
  assign record_pushed = u_audit.record_taken_s22;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_dropped_q <= '0;
      pipe_taken_q <= '0;
    end else begin
      model_dropped_q <= model_dropped_q + 32'(dropped_now);
      pipe_taken_q <= {pipe_taken_q[DECISION_DELAY-2:0], claim_taken};
    end
  end

  assert property (@(posedge clk) !rst_n || !(claim_taken && !txn_valid));

  assert property (@(posedge clk) !rst_n || audit_csr_dropped == model_dropped_q);

  // The claim results travel beside the transactions of the decision model
  assert property (@(posedge clk) !rst_n || u_audit.claim_valid_q == pipe_valid_q);

  assert property (@(posedge clk) !rst_n || u_audit.claim_taken_q == pipe_taken_q);

  assert property (@(posedge clk) !rst_n || (pipe_taken_q & ~pipe_valid_q) == '0);

  assert property (@(posedge clk) !rst_n || record_pushed == pipe_taken_q[DECISION_DELAY-1]);

  assert property (@(posedge clk) !rst_n || !record_pushed || u_audit.buffer_push_ready);

  assert property (@(posedge clk) !rst_n || credit_q <= CREDIT_W'(AUDIT_BUFFER_RECORDS));

  // Credits are neither lost nor made. Each one is with the sequencer, with
  // a transaction in the pipeline, with a buffered record, or owed back.
  logic [7:0] credits_held;

  always_comb begin
    credits_held = 8'(credit_q) + 8'(u_audit.buffer_count) + 8'(u_audit.credit_owed_q) +
        8'(audit_sequencer_credit_return);
    for (int stage = 0; stage < DECISION_DELAY; stage++) begin
      credits_held += 8'(pipe_valid_q[stage]);
    end
  end

  assert property (@(posedge clk) !rst_n || credits_held == 8'(AUDIT_BUFFER_RECORDS));

  // Buffer occupancy, which makes the credit count inductive
  logic [7:0] buffer_parts;

  assign buffer_parts = 8'(u_audit.u_writer.u_buffer.head_valid_q) +
      8'(u_audit.u_writer.u_buffer.tail_valid_q) +
      8'(u_audit.u_writer.u_buffer.store_read_valid_s1) +
      8'(u_audit.u_writer.u_buffer.store_count_q);

  assert property (@(posedge clk) !rst_n || (8'(u_audit.buffer_count) == buffer_parts &&
                   u_audit.buffer_push_ready ==
                   (u_audit.buffer_count != BUFFER_COUNT_W'(AUDIT_BUFFER_RECORDS)) &&
                   u_audit.buffer_count <= BUFFER_COUNT_W'(AUDIT_BUFFER_RECORDS) &&
                   (u_audit.u_writer.u_buffer.head_valid_q ||
                    !u_audit.u_writer.u_buffer.tail_valid_q)));

  // WATCHED TRANSACTION
  // The solver picks one sequenced transaction, which is followed down the
  // pipeline. In stage 22 its record is pushed exactly when its claim was
  // taken, with its own sequence number.
  logic watch_now;
  logic watch_seen_q;
  logic watch_taken_q;
  logic [DECISION_DELAY-1:0] watch_pipe_q;
  logic [TAG_W-1:0] watch_sequence_q;

  assign watch_now = watch && txn_valid && !watch_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen_q <= 1'b0;
      watch_taken_q <= 1'b0;
      watch_pipe_q <= '0;
      watch_sequence_q <= '0;
    end else begin
      watch_pipe_q <= {watch_pipe_q[DECISION_DELAY-2:0], watch_now};
      if (watch_now) begin
        watch_seen_q <= 1'b1;
        watch_taken_q <= claim_taken;
        watch_sequence_q <= sequence_q;
      end
    end
  end

  // The watched transaction sits in one stage of the model pipeline
  logic watch_consistent;

  always_comb begin
    watch_consistent = 1'b1;
    for (int stage = 0; stage < DECISION_DELAY; stage++) begin
      if (watch_pipe_q[stage] && !(watch_seen_q && pipe_valid_q[stage] &&
                                   pipe_taken_q[stage] == watch_taken_q &&
                                   pipe_sequence_q[stage] == watch_sequence_q)) begin
        watch_consistent = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) !rst_n || ((watch_pipe_q & (watch_pipe_q - 1'b1)) == '0 && watch_consistent));

  // ORDER
  assert property (@(posedge clk) !rst_n || !watch_pipe_q[DECISION_DELAY-1] ||
                   (record_pushed == watch_taken_q &&
                    u_audit.record_s22.sequence_number[TAG_W-1:0] == watch_sequence_q));

  // REACHABILITY
  cover property (@(posedge clk) rst_n && watch_pipe_q[DECISION_DELAY-1] && !watch_taken_q);

  cover property (@(posedge clk) rst_n && watch_pipe_q[DECISION_DELAY-1] && watch_taken_q &&
                  u_audit.buffer_count == BUFFER_COUNT_W'(AUDIT_BUFFER_RECORDS - 1));

endmodule
