// Assertions for wptr_sequencer.
module wptr_sequencer_checker
  import wptr_pkg::*;
#(
    parameter  int unsigned AUDIT_BUFFER_RECORDS = 64,
    localparam int unsigned CREDIT_W             = $clog2(AUDIT_BUFFER_RECORDS + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     arbiter_sequencer_valid_s0,
    input logic                     sequencer_arbiter_ready,
    input logic                     bank_sequencer_commit,
    input logic                     audit_sequencer_credit_return,
    input txn_t                     sequencer_pipeline_txn_s1,
    input logic                     sequencer_issue,
    input cycle_t                   sequencer_cycle_count,
    input sequence_t                sequencer_csr_commit_sequence,
    input logic                     sequencer_csr_active_bank,
    input logic                     sequencer_mass_cancel_bank,
    input logic      [CREDIT_W-1:0] credit_count_q,
    input sequence_t                sequence_q
);

  // AUDIT CREDIT
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_count_q <= CREDIT_W'(AUDIT_BUFFER_RECORDS))
  else $error("%0d audit credits held", credit_count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_sequencer_valid_s0 |-> credit_count_q != '0)
  else $error("issue without an audit credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      audit_sequencer_credit_return && !arbiter_sequencer_valid_s0 |->
      credit_count_q < CREDIT_W'(AUDIT_BUFFER_RECORDS))
  else $error("audit credit returned while every credit is free");

  // NUMBERING AND STAMPS
  assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_issue == sequencer_pipeline_txn_s1.valid)
  else $error("issue strobe and stage 1 valid disagree");

  assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_pipeline_txn_s1.valid |-> sequence_q == sequencer_pipeline_txn_s1.sequence_number +
      1'b1)
  else $error("sequence number %0d issued out of turn", sequencer_pipeline_txn_s1.sequence_number);

  assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_pipeline_txn_s1.valid |-> sequencer_pipeline_txn_s1.cycle + 1'b1 ==
      sequencer_cycle_count)
  else $error("cycle stamp %0d not from the sequencing cycle", sequencer_pipeline_txn_s1.cycle);

  assert property (@(posedge clk) disable iff (!rst_n) ##1 sequencer_cycle_count == $past(
      sequencer_cycle_count
  ) + 1'b1)
  else $error("cycle count skipped");

  // COMMIT
  assert property (@(posedge clk) disable iff (!rst_n) ##2 $changed(
      sequencer_csr_active_bank
  ) |-> $past(
      bank_sequencer_commit, 2
  ))
  else $error("bank switched without a commit two cycles before");

  assert property (@(posedge clk) disable iff (!rst_n) ##2 $changed(
      sequencer_csr_commit_sequence
  ) |-> $past(
      bank_sequencer_commit, 2
  ))
  else $error("commit sequence moved without a commit");

  // NEXT-CYCLE BANK
  assert property (@(posedge clk) disable iff (!rst_n) ##2 sequencer_pipeline_txn_s1.valid |->
      sequencer_pipeline_txn_s1.bank == $past(
      sequencer_mass_cancel_bank, 2
  ))
  else $error("bank of a transaction differs from the bank announced for it");

endmodule

bind wptr_sequencer wptr_sequencer_checker #(
    .AUDIT_BUFFER_RECORDS(AUDIT_BUFFER_RECORDS)
) u_wptr_sequencer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .arbiter_sequencer_valid_s0(arbiter_sequencer_valid_s0),
    .sequencer_arbiter_ready(sequencer_arbiter_ready),
    .bank_sequencer_commit(bank_sequencer_commit),
    .audit_sequencer_credit_return(audit_sequencer_credit_return),
    .sequencer_pipeline_txn_s1(sequencer_pipeline_txn_s1),
    .sequencer_issue(sequencer_issue),
    .sequencer_cycle_count(sequencer_cycle_count),
    .sequencer_csr_commit_sequence(sequencer_csr_commit_sequence),
    .sequencer_csr_active_bank(sequencer_csr_active_bank),
    .sequencer_mass_cancel_bank(sequencer_mass_cancel_bank),
    .credit_count_q(credit_count_q),
    .sequence_q(sequence_q)
);
