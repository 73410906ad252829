// Audit logger: ring claims at sequencing, records at stage 22, AXI4 ring writes.
module wptr_audit
  import wptr_pkg::*;
#(
    parameter int unsigned AUDIT_BUFFER_RECORDS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic init_active,

    // PIPELINE
    input  txn_t     sequencer_audit_txn_s1,
    output logic     audit_decision_fail_closed_s2,
    input  decided_t decision_audit_decided_s22,
    output logic     audit_sequencer_credit_return,

    // AUDIT MASTER
    output logic [  3:0] m_axi_audit_awid,
    output logic [ 63:0] m_axi_audit_awaddr,
    output logic [  7:0] m_axi_audit_awlen,
    output logic [  2:0] m_axi_audit_awsize,
    output logic [  1:0] m_axi_audit_awburst,
    output logic [  3:0] m_axi_audit_awcache,
    output logic         m_axi_audit_awvalid,
    input  logic         m_axi_audit_awready,
    output logic [511:0] m_axi_audit_wdata,
    output logic [ 63:0] m_axi_audit_wstrb,
    output logic         m_axi_audit_wlast,
    output logic         m_axi_audit_wvalid,
    input  logic         m_axi_audit_wready,
    input  logic [  3:0] m_axi_audit_bid,
    input  logic [  1:0] m_axi_audit_bresp,
    input  logic         m_axi_audit_bvalid,
    output logic         m_axi_audit_bready,

    // REGISTERS
    input  logic [63:0] csr_audit_ring_base,
    input  logic [ 4:0] csr_audit_ring_size_log2,
    input  logic [31:0] csr_audit_ring_low_water,
    input  logic [31:0] csr_audit_consumer,
    input  logic        csr_audit_consumer_write,
    input  logic        csr_audit_fail_closed_clear,
    output logic [31:0] audit_csr_producer,
    output logic [31:0] audit_csr_dropped,
    output logic        audit_csr_fail_closed,
    output logic        audit_csr_error,
    output logic        audit_csr_irq_fail_closed,
    output logic        audit_csr_irq_error
);

  localparam int unsigned RING_COUNT_W = 32;
  localparam int unsigned BUFFER_COUNT_W = $clog2(AUDIT_BUFFER_RECORDS + 1);
  localparam int unsigned CREDIT_OWED_W = $clog2(AUDIT_BUFFER_RECORDS + 3);
  localparam logic [4:0] RING_SIZE_LOG2_MIN = 5'd7;
  localparam logic [4:0] RING_SIZE_LOG2_MAX = 5'd24;
  localparam int unsigned CLAIM_STAGE = STAGE_TXN + 1;

  // RING SIZE
  logic [4:0] ring_size_log2;
  logic [RING_COUNT_W-1:0] ring_size_q;
  logic [RING_COUNT_W-1:0] ring_mask_q;

  always_comb begin
    ring_size_log2 = csr_audit_ring_size_log2;
    if (ring_size_log2 < RING_SIZE_LOG2_MIN) begin
      ring_size_log2 = RING_SIZE_LOG2_MIN;
    end else if (ring_size_log2 > RING_SIZE_LOG2_MAX) begin
      ring_size_log2 = RING_SIZE_LOG2_MAX;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_size_q <= RING_COUNT_W'(1'b1) << RING_SIZE_LOG2_MIN;
      ring_mask_q <= (RING_COUNT_W'(1'b1) << RING_SIZE_LOG2_MIN) - 1'b1;
    end else begin
      ring_size_q <= RING_COUNT_W'(1'b1) << ring_size_log2;
      ring_mask_q <= (RING_COUNT_W'(1'b1) << ring_size_log2) - 1'b1;
    end
  end

  // CLAIMS, STAGE 1
  // verilator lint_off UNUSEDSIGNAL
  txn_t txn_s1;  // the checker follows the sequence number
  // verilator lint_on UNUSEDSIGNAL
  logic claim_taken_s1;
  // verilator lint_off UNUSEDSIGNAL
  logic [RING_COUNT_W-1:0] claimed;  // checker
  // verilator lint_on UNUSEDSIGNAL

  assign txn_s1 = sequencer_audit_txn_s1;

  wptr_audit_claim u_claim (
      .clk(clk),
      .rst_n(rst_n),
      .claim_valid_s1(txn_s1.valid),
      .ring_size(ring_size_q),
      .csr_audit_ring_low_water(csr_audit_ring_low_water),
      .csr_audit_consumer(csr_audit_consumer),
      .csr_audit_consumer_write(csr_audit_consumer_write),
      .csr_audit_fail_closed_clear(csr_audit_fail_closed_clear),
      .claim_taken_s1(claim_taken_s1),
      .audit_decision_fail_closed_s2(audit_decision_fail_closed_s2),
      .audit_csr_fail_closed(audit_csr_fail_closed),
      .audit_csr_irq_fail_closed(audit_csr_irq_fail_closed),
      .audit_csr_dropped(audit_csr_dropped),
      .claimed(claimed)
  );

  // Claim results travel with the transaction to stage 22
  logic [STAGE_F1:CLAIM_STAGE] claim_valid_q;
  logic [STAGE_F1:CLAIM_STAGE] claim_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid_q <= '0;
      claim_taken_q <= '0;
    end else begin
      claim_valid_q <= {claim_valid_q[STAGE_F1-1:CLAIM_STAGE], txn_s1.valid};
      claim_taken_q <= {claim_taken_q[STAGE_F1-1:CLAIM_STAGE], claim_taken_s1};
    end
  end

  // RECORD, STAGE 22
  logic record_taken_s22;
  logic record_dropped_s22;
  // verilator lint_off UNUSEDSIGNAL
  decided_t decided_s22;
  // verilator lint_on UNUSEDSIGNAL
  audit_record_t record_s22;

  assign decided_s22 = decision_audit_decided_s22;
  assign record_taken_s22 = claim_taken_q[STAGE_F1];
  assign record_dropped_s22 = claim_valid_q[STAGE_F1] && !claim_taken_q[STAGE_F1];

  always_comb begin
    record_s22 = '0;
    record_s22.sequence_number = decided_s22.txn.sequence_number;
    record_s22.cycle = decided_s22.txn.cycle;
    record_s22.ptp = decided_s22.txn.ptp;
    record_s22.info.record_type = decided_s22.txn.record_type;
    record_s22.info.outcome = decided_s22.outcome;
    record_s22.info.source = decided_s22.txn.source;
    record_s22.info.bank = decided_s22.txn.bank;
    record_s22.info.slot = decided_s22.handle.slot;
    record_s22.info.generation = decided_s22.handle.generation;
  end

  // BUFFER AND RING WRITES
  logic record_sent;
  // verilator lint_off UNUSEDSIGNAL
  logic buffer_push_ready;  // checker
  logic [BUFFER_COUNT_W-1:0] buffer_count;  // checker
  // verilator lint_on UNUSEDSIGNAL

  wptr_audit_writer #(
      .AUDIT_BUFFER_RECORDS(AUDIT_BUFFER_RECORDS)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .push_valid(record_taken_s22),
      .push_ready(buffer_push_ready),
      .push_record(record_s22),
      .record_sent(record_sent),
      .buffer_count(buffer_count),
      .ring_base(csr_audit_ring_base),
      .ring_mask(ring_mask_q),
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
      .m_axi_audit_bid(m_axi_audit_bid),
      .m_axi_audit_bresp(m_axi_audit_bresp),
      .m_axi_audit_bvalid(m_axi_audit_bvalid),
      .m_axi_audit_bready(m_axi_audit_bready),
      .audit_csr_producer(audit_csr_producer),
      .audit_csr_error(audit_csr_error),
      .audit_csr_irq_error(audit_csr_irq_error)
  );

  // SEQUENCER CREDITS
  // A drop in stage 22 and a record leaving the buffer can meet in one cycle.
  // The strobe returns one credit, so the other is owed.
  logic [CREDIT_OWED_W-1:0] credit_owed_q;
  logic [CREDIT_OWED_W-1:0] credit_owed_total;
  logic credit_return_next;

  assign credit_owed_total = credit_owed_q + CREDIT_OWED_W'(record_dropped_s22) +
      CREDIT_OWED_W'(record_sent);
  assign credit_return_next = credit_owed_total != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_owed_q <= '0;
      audit_sequencer_credit_return <= 1'b0;
    end else begin
      credit_owed_q <= credit_owed_total - CREDIT_OWED_W'(credit_return_next);
      audit_sequencer_credit_return <= credit_return_next;
    end
  end

endmodule
