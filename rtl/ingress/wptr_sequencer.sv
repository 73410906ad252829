// Sequencer that numbers, stamps, decodes and hashes each granted record.
module wptr_sequencer
  import wptr_pkg::*;
#(
    parameter int unsigned AUDIT_BUFFER_RECORDS = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     arbiter_sequencer_valid_s0,
    input  source_t                  arbiter_sequencer_source_s0,
    input  logic      [RECORD_W-1:0] arbiter_sequencer_record_s0,
    input  logic                     arbiter_sequencer_malformed_s0,
    output logic                     sequencer_arbiter_ready,
    input  ptp_t                     ptp_time,
    input  logic                     bank_sequencer_commit,
    input  logic                     audit_sequencer_credit_return,
    output txn_t                     sequencer_pipeline_txn_s1,
    output logic                     sequencer_issue,
    output cycle_t                   sequencer_cycle_count,
    output sequence_t                sequencer_csr_commit_sequence,
    output logic                     sequencer_csr_active_bank,
    output logic                     sequencer_mass_cancel_bank
);

  localparam int unsigned CREDIT_W = $clog2(AUDIT_BUFFER_RECORDS + 1);
  localparam int unsigned INDEX_KEY_BYTES = 9;
  localparam int unsigned POSITION_KEY_BYTES = 4;

  logic issue;

  assign issue = arbiter_sequencer_valid_s0;

  // CYCLE COUNT
  cycle_t cycle_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count_q <= '0;
    end else begin
      cycle_count_q <= cycle_count_q + 1'b1;
    end
  end

  assign sequencer_cycle_count = cycle_count_q;

  // SEQUENCE NUMBER
  sequence_t sequence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q <= '0;
    end else if (issue) begin
      sequence_q <= sequence_q + 1'b1;
    end
  end

  // AUDIT BUFFER CREDIT
  // The record granted in the cycle before is issued now, so its credit is
  // held back from the arbiter already.
  logic [CREDIT_W-1:0] credit_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= CREDIT_W'(AUDIT_BUFFER_RECORDS);
    end else if (issue != audit_sequencer_credit_return) begin
      credit_count_q <= issue ? credit_count_q - 1'b1 : credit_count_q + 1'b1;
    end
  end

  assign sequencer_arbiter_ready = credit_count_q > CREDIT_W'(issue);

  // COMMIT
  // A commit in cycle c switches the bank for transactions sequenced in c + 2.
  logic commit_q;
  logic bank_q;
  sequence_t commit_sequence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      bank_q <= 1'b0;
      commit_sequence_q <= '0;
    end else begin
      commit_q <= bank_sequencer_commit;
      if (commit_q) begin
        bank_q <= !bank_q;
        commit_sequence_q <= sequence_q + sequence_t'(issue);
      end
    end
  end

  assign sequencer_csr_commit_sequence = commit_sequence_q;
  assign sequencer_csr_active_bank = bank_q;
  assign sequencer_mass_cancel_bank = bank_q ^ commit_q;

  // DECODE
  // Beats 5 to 7 are zero or checked at ingress
  // verilator lint_off UNUSEDSIGNAL
  strategy_record_t strategy_record;
  report_record_t report_record;
  // verilator lint_on UNUSEDSIGNAL
  logic from_strategy;
  logic from_report;
  txn_t txn;

  assign strategy_record = strategy_record_t'(arbiter_sequencer_record_s0);
  assign report_record = report_record_t'(arbiter_sequencer_record_s0);
  assign from_strategy = arbiter_sequencer_source_s0 < SOURCE_REPORT_BASE;
  assign from_report = !from_strategy && arbiter_sequencer_source_s0 < SOURCE_MASS_CANCEL;

  always_comb begin
    txn = '0;
    txn.valid = 1'b1;
    txn.source = arbiter_sequencer_source_s0;
    txn.record_type = strategy_record.header.record_type;
    txn.malformed = arbiter_sequencer_malformed_s0;
    txn.side = strategy_record.header.side;
    txn.venue = strategy_record.header.venue;
    txn.instrument = strategy_record.header.instrument;
    txn.account = strategy_record.header.account;
    txn.price = strategy_record.price;
    txn.quantity = strategy_record.quantity.quantity;
    txn.tag = strategy_record.tag;
    txn.sequence_number = sequence_q;
    txn.cycle = cycle_count_q;
    txn.ptp = ptp_time;
    txn.bank = bank_q;

    // A report takes its venue from the port, a step its session from the
    // header. Only strategy records carry a client order ID.
    if (from_strategy) begin
      txn.session = session_t'(arbiter_sequencer_source_s0);
      txn.client_order_id = strategy_record.client_order_id;
    end else begin
      txn.session = report_record.header.session;
      txn.handle = report_record.handle;
      txn.tag = report_record.execution_id;
    end
    if (from_report) begin
      txn.session = '0;
      txn.report_venue = venue_t'(arbiter_sequencer_source_s0);
      txn.venue = venue_t'(arbiter_sequencer_source_s0);
    end
  end

  // HASHES
  // The index key is hashed straight from the record for a strategy port and
  // from the header session otherwise, and the source picks a result. This
  // keeps the decode mux out of the XOR trees. A report hashes the zero key.
  logic [INDEX_KEY_BYTES*8-1:0] strategy_index_key;
  logic [INDEX_KEY_BYTES*8-1:0] step_index_key;
  logic [POSITION_KEY_BYTES*8-1:0] position_key;
  logic [31:0] strategy_index_hash;
  logic [31:0] step_index_hash;
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] index_hash;
  logic [31:0] position_hash;
  // verilator lint_on UNUSEDSIGNAL

  assign strategy_index_key = {
    strategy_record.client_order_id, 8'(session_t'(arbiter_sequencer_source_s0))
  };
  assign step_index_key = {
    CLIENT_ID_W'(0), 8'(from_report ? session_t'(0) : report_record.header.session)
  };
  assign position_key = {txn.instrument, 16'(txn.account)};

  wptr_hash_crc32c #(
      .KEY_BYTES(INDEX_KEY_BYTES)
  ) u_strategy_index_hash (
      .key(strategy_index_key),
      .crc(strategy_index_hash)
  );

  wptr_hash_crc32c #(
      .KEY_BYTES(INDEX_KEY_BYTES)
  ) u_step_index_hash (
      .key(step_index_key),
      .crc(step_index_hash)
  );

  assign index_hash = from_strategy ? strategy_index_hash : step_index_hash;

  wptr_hash_crc32c #(
      .KEY_BYTES(POSITION_KEY_BYTES)
  ) u_position_hash (
      .key(position_key),
      .crc(position_hash)
  );

  // STAGE 1 REGISTER
  logic txn_valid_s1;
  txn_t txn_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txn_valid_s1 <= 1'b0;
    end else begin
      txn_valid_s1 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      txn_s1 <= txn;
      txn_s1.index_bucket0 <= index_hash[INDEX_BUCKET_W-1:0];
      txn_s1.index_bucket1 <= index_hash[2*INDEX_BUCKET_W-1:INDEX_BUCKET_W];
      txn_s1.position_bucket0 <= position_hash[POSITION_BUCKET_W-1:0];
      txn_s1.position_bucket1 <= position_hash[2*POSITION_BUCKET_W-1:POSITION_BUCKET_W];
    end
  end

  always_comb begin
    sequencer_pipeline_txn_s1 = txn_s1;
    sequencer_pipeline_txn_s1.valid = txn_valid_s1;
  end

  assign sequencer_issue = txn_valid_s1;

endmodule
