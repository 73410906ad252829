// Audit ring slot claims, drops and the fail-closed latch at the sequence point.
module wptr_audit_claim
  import wptr_pkg::*;
#(
    localparam int unsigned RING_COUNT_W = 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    claim_valid_s1,
    input  logic [RING_COUNT_W-1:0] ring_size,
    input  logic [RING_COUNT_W-1:0] csr_audit_ring_low_water,
    input  logic [RING_COUNT_W-1:0] csr_audit_consumer,
    input  logic                    csr_audit_consumer_write,
    input  logic                    csr_audit_fail_closed_clear,
    output logic                    claim_taken_s1,
    output logic                    audit_decision_fail_closed_s2,
    output logic                    audit_csr_fail_closed,
    output logic                    audit_csr_irq_fail_closed,
    output logic [RING_COUNT_W-1:0] audit_csr_dropped,
    output logic [RING_COUNT_W-1:0] claimed
);

  // Host events in cycle c reach the claim in stage 1 of cycle c + 3
  localparam int unsigned CLEAR_DELAY = 3;
  localparam logic [RING_COUNT_W-1:0] RING_SIZE_RESET = RING_COUNT_W'(1'b1) << 7;

  // CONSUMER
  // The register holds the written value from cycle c + 1. It is copied in
  // c + 1 and enters the free space computed in c + 2, which the claim of
  // c + 3 reads.
  logic consumer_write_d1_q;
  logic [RING_COUNT_W-1:0] consumer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumer_write_d1_q <= 1'b0;
      consumer_q <= '0;
    end else begin
      consumer_write_d1_q <= csr_audit_consumer_write;
      if (consumer_write_d1_q) begin
        consumer_q <= csr_audit_consumer;
      end
    end
  end

  // FAIL-CLOSED CLEAR
  logic [CLEAR_DELAY-1:0] clear_delay_q;
  logic clear_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_delay_q <= '0;
    end else begin
      clear_delay_q <= {clear_delay_q[CLEAR_DELAY-2:0], csr_audit_fail_closed_clear};
    end
  end

  assign clear_now = clear_delay_q[CLEAR_DELAY-1];

  // FREE SPACE
  // free_q is consumer + size - claimed for the claim of this cycle. A value
  // of zero or below, possible only after a bad consumer or size write,
  // drops the record.
  logic [RING_COUNT_W-1:0] claimed_q;
  logic [RING_COUNT_W-1:0] free_q;
  logic free_empty;
  logic free_low;

  assign free_empty = free_q == '0 || free_q[RING_COUNT_W-1];
  assign free_low = free_q <= csr_audit_ring_low_water;
  assign claim_taken_s1 = claim_valid_s1 && !free_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q <= '0;
      free_q <= RING_SIZE_RESET;
    end else begin
      claimed_q <= claimed_q + RING_COUNT_W'(claim_taken_s1);
      free_q <= consumer_q + ring_size - claimed_q - RING_COUNT_W'(claim_taken_s1);
    end
  end

  assign claimed = claimed_q;

  // FAIL-CLOSED
  // The free space after a claim is free_q - 1, so below the low-water mark
  // means free_q at or under it.
  logic fail_closed_q;
  logic fail_closed_before;
  logic fail_closed_latch;

  assign fail_closed_before = fail_closed_q && !clear_now;
  assign fail_closed_latch  = claim_valid_s1 && (free_empty || free_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_closed_q <= 1'b0;
      audit_decision_fail_closed_s2 <= 1'b0;
      audit_csr_irq_fail_closed <= 1'b0;
    end else begin
      fail_closed_q <= fail_closed_before || fail_closed_latch;
      audit_decision_fail_closed_s2 <= fail_closed_before;
      audit_csr_irq_fail_closed <= fail_closed_latch && !fail_closed_before;
    end
  end

  assign audit_csr_fail_closed = fail_closed_q;

  // DROPS
  logic [RING_COUNT_W-1:0] dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (claim_valid_s1 && free_empty) begin
      dropped_q <= dropped_q + 1'b1;
    end
  end

  assign audit_csr_dropped = dropped_q;

endmodule
