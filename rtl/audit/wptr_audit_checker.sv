// Assertions for wptr_audit.
module wptr_audit_checker
  import wptr_pkg::*;
#(
    parameter int unsigned AUDIT_BUFFER_RECORDS = 64,
    parameter int unsigned BUFFER_COUNT_W       = 7,
    parameter int unsigned CREDIT_OWED_W        = 7,
    parameter int unsigned CLAIM_STAGE          = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init_active,
    input txn_t                            txn_s1,
    input decided_t                        decided_s22,
    input logic                            claim_taken_s1,
    input logic     [                31:0] claimed,
    input logic     [STAGE_F1:CLAIM_STAGE] claim_valid_q,
    input logic                            record_taken_s22,
    input logic                            buffer_push_ready,
    input logic     [  BUFFER_COUNT_W-1:0] buffer_count,
    input logic     [   CREDIT_OWED_W-1:0] credit_owed_q,
    input logic     [                 3:0] m_axi_audit_awid,
    input logic     [                63:0] m_axi_audit_awaddr,
    input logic     [                 7:0] m_axi_audit_awlen,
    input logic     [                 2:0] m_axi_audit_awsize,
    input logic     [                 1:0] m_axi_audit_awburst,
    input logic     [                 3:0] m_axi_audit_awcache,
    input logic                            m_axi_audit_awvalid,
    input logic                            m_axi_audit_awready,
    input logic     [               511:0] m_axi_audit_wdata,
    input logic     [                63:0] m_axi_audit_wstrb,
    input logic                            m_axi_audit_wlast,
    input logic                            m_axi_audit_wvalid,
    input logic                            m_axi_audit_wready,
    input logic                            m_axi_audit_bvalid,
    input logic                            m_axi_audit_bready,
    input logic     [                31:0] audit_csr_producer,
    input logic     [                31:0] audit_csr_dropped
);

  localparam logic [63:0] STROBE_EVEN = {32'h0, 32'hFFFF_FFFF};
  localparam logic [63:0] STROBE_ODD = {32'hFFFF_FFFF, 32'h0};
  localparam int unsigned BURST_RECORDS = 32;
  localparam int unsigned BURSTS_OUTSTANDING = 16;
  localparam int unsigned WRITER_HELD_RECORDS = 5;  // held lower half and two W beats

  // HANDSHAKE SIGNALS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axi_audit_awvalid, m_axi_audit_wvalid, m_axi_audit_bready}
  ))
  else $error("audit master valid or ready unknown");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_audit_awvalid |-> !$isunknown(
      {m_axi_audit_awaddr, m_axi_audit_awlen}
  ))
  else $error("AW payload unknown");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_audit_wvalid |-> !$isunknown(
      {m_axi_audit_wstrb, m_axi_audit_wlast}
  ))
  else $error("W strobe or last unknown");

  // ADDRESS CHANNEL
  logic [84:0] address_payload;
  logic [84:0] address_payload_q;
  logic address_stalled_q;

  assign address_payload = {
    m_axi_audit_awid,
    m_axi_audit_awaddr,
    m_axi_audit_awlen,
    m_axi_audit_awsize,
    m_axi_audit_awburst,
    m_axi_audit_awcache
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_stalled_q <= 1'b0;
    end else begin
      address_stalled_q <= m_axi_audit_awvalid && !m_axi_audit_awready;
    end
  end

  always_ff @(posedge clk) begin
    address_payload_q <= address_payload;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      address_stalled_q |-> m_axi_audit_awvalid && address_payload == address_payload_q)
  else $error("AW changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_audit_awvalid |-> m_axi_audit_awsize == 3'd6 && m_axi_audit_awburst == 2'b01 &&
      m_axi_audit_awcache == 4'b0011 && m_axi_audit_awid == '0 && m_axi_audit_awlen < 8'd16 &&
      m_axi_audit_awaddr[5:0] == '0)
  else $error("AW fields: len %0d address %h", m_axi_audit_awlen, m_axi_audit_awaddr);

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_audit_awvalid |->
      13'(m_axi_audit_awaddr[11:0]) + (13'(m_axi_audit_awlen) + 13'd1) * 13'd64 <= 13'd4096)
  else $error("burst at %h of %0d beats crosses 4 KiB", m_axi_audit_awaddr, m_axi_audit_awlen + 1);

  // DATA CHANNEL
  logic [576:0] data_payload;
  logic [576:0] data_payload_q;
  logic data_stalled_q;

  assign data_payload = {m_axi_audit_wdata, m_axi_audit_wstrb, m_axi_audit_wlast};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_stalled_q <= 1'b0;
    end else begin
      data_stalled_q <= m_axi_audit_wvalid && !m_axi_audit_wready;
    end
  end

  always_ff @(posedge clk) begin
    data_payload_q <= data_payload;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      data_stalled_q |-> m_axi_audit_wvalid && data_payload == data_payload_q)
  else $error("W changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_audit_wvalid |-> m_axi_audit_wstrb == STROBE_EVEN ||
      m_axi_audit_wstrb == STROBE_ODD || m_axi_audit_wstrb == '1)
  else $error("WSTRB %h covers part of a record", m_axi_audit_wstrb);

  // A burst can start in the upper half and end in the lower half, and
  // every other beat carries both records.
  logic w_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_first_q <= 1'b1;
    end else if (m_axi_audit_wvalid && m_axi_audit_wready) begin
      w_first_q <= m_axi_audit_wlast;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_audit_wvalid && m_axi_audit_wstrb == STROBE_ODD |-> w_first_q)
  else $error("upper half alone after the first beat of a burst");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_audit_wvalid && m_axi_audit_wstrb == STROBE_EVEN |-> m_axi_audit_wlast)
  else $error("lower half alone before the last beat of a burst");

  assert property (@(posedge clk) disable iff (!rst_n)
      init_active |-> !m_axi_audit_awvalid && !m_axi_audit_wvalid && !m_axi_audit_bready)
  else $error("audit master active during the init sweep");

  // BURST LENGTHS
  // W may run ahead of AW, so lengths are matched in order once both are seen
  int unsigned address_lengths[$];
  int unsigned data_lengths[$];
  int unsigned data_beats;
  int unsigned responses_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_lengths.delete();
      data_lengths.delete();
      data_beats <= 0;
      responses_owed <= 0;
    end else begin
      if (m_axi_audit_awvalid && m_axi_audit_awready) begin
        address_lengths.push_back(int'(m_axi_audit_awlen) + 1);
      end
      if (m_axi_audit_wvalid && m_axi_audit_wready) begin
        if (m_axi_audit_wlast) begin
          data_lengths.push_back(data_beats + 1);
          data_beats <= 0;
        end else begin
          data_beats <= data_beats + 1;
          assert (data_beats + 1 < 16)
          else $error("W burst of more than 16 beats");
        end
      end
      if (address_lengths.size() != 0 && data_lengths.size() != 0) begin
        assert (address_lengths[0] == data_lengths[0])
        else $error("WLAST after %0d beats, AWLEN gives %0d", data_lengths[0], address_lengths[0]);
        void'(address_lengths.pop_front());
        void'(data_lengths.pop_front());
      end
      responses_owed <= responses_owed + int'(m_axi_audit_awvalid && m_axi_audit_awready) -
          int'(m_axi_audit_bvalid && m_axi_audit_bready);
      if (m_axi_audit_bvalid && m_axi_audit_bready) begin
        assert (responses_owed != 0 || (m_axi_audit_awvalid && m_axi_audit_awready))
        else $error("B response with no burst outstanding");
      end
    end
  end

  // RECORD COUNTS
  // Records are written after they are buffered and acknowledged after they
  // are written, so both differences stay small and never wrap.
  logic [31:0] records_pushed_q;
  logic [31:0] records_written_q;
  logic [31:0] records_unwritten;
  logic [31:0] records_unacknowledged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_pushed_q  <= '0;
      records_written_q <= '0;
    end else begin
      records_pushed_q <= records_pushed_q + 32'(record_taken_s22);
      if (m_axi_audit_wvalid && m_axi_audit_wready) begin
        records_written_q <= records_written_q + 32'(m_axi_audit_wstrb[0]) +
            32'(m_axi_audit_wstrb[32]);
      end
    end
  end

  assign records_unwritten = records_pushed_q - records_written_q;
  assign records_unacknowledged = records_written_q - audit_csr_producer;

  assert property (@(posedge clk) disable iff (!rst_n)
      records_unwritten <= AUDIT_BUFFER_RECORDS + WRITER_HELD_RECORDS)
  else $error("%0d records written after %0d buffered", records_written_q, records_pushed_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      records_unacknowledged <= BURSTS_OUTSTANDING * BURST_RECORDS)
  else $error("producer %0d with %0d records written", audit_csr_producer, records_written_q);

  // BUFFER
  assert property (@(posedge clk) disable iff (!rst_n) record_taken_s22 |-> buffer_push_ready)
  else $error("audit buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_count <= BUFFER_COUNT_W'(AUDIT_BUFFER_RECORDS))
  else $error("%0d records buffered", buffer_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      credit_owed_q <= CREDIT_OWED_W'(AUDIT_BUFFER_RECORDS))
  else $error("%0d sequencer credits owed", credit_owed_q);

  // CLAIMS
  logic [31:0] claims_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claims_q <= '0;
    end else begin
      claims_q <= claims_q + 32'(claim_taken_s1);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) claimed == claims_q)
  else $error("claim counter %0d after %0d claims", claimed, claims_q);

  assert property (@(posedge clk) disable iff (!rst_n) claim_taken_s1 |-> txn_s1.valid)
  else $error("claim without a transaction");

  // The claim of stage 1 and the record of stage 22 belong to one transaction
  sequence_t sequence_q[STAGE_F1:CLAIM_STAGE];
  sequence_t last_sequence_q;
  logic seen_sequence_q;

  always_ff @(posedge clk) begin
    sequence_q[CLAIM_STAGE] <= txn_s1.sequence_number;
    for (int stage = CLAIM_STAGE + 1; stage <= STAGE_F1; stage++) begin
      sequence_q[stage] <= sequence_q[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_sequence_q <= 1'b0;
      last_sequence_q <= '0;
    end else if (txn_s1.valid) begin
      assert (!seen_sequence_q || txn_s1.sequence_number == last_sequence_q + 1'b1)
      else $error("claim for sequence %0d after %0d", txn_s1.sequence_number, last_sequence_q);
      seen_sequence_q <= 1'b1;
      last_sequence_q <= txn_s1.sequence_number;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      decided_s22.txn.valid == claim_valid_q[STAGE_F1])
  else $error("stage 22 valid %b, claim valid %b", decided_s22.txn.valid, claim_valid_q[STAGE_F1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid_q[STAGE_F1] |-> decided_s22.txn.sequence_number == sequence_q[STAGE_F1])
  else
    $error(
        "record of sequence %0d meets the claim of %0d",
        decided_s22.txn.sequence_number,
        sequence_q[STAGE_F1]
    );

  // DROPS
  assert property (@(posedge clk) disable iff (!rst_n)
      txn_s1.valid && !claim_taken_s1 |=> audit_csr_dropped == $past(
      audit_csr_dropped
  ) + 1'b1)
  else $error("drop of sequence %0d not counted", $past(txn_s1.sequence_number));

  assert property (@(posedge clk) disable iff (!rst_n)
      !(txn_s1.valid && !claim_taken_s1) |=> audit_csr_dropped == $past(
      audit_csr_dropped
  ))
  else $error("drop counted with no dropped transaction");

  // WATCHED TRANSACTION
  // A transaction sequenced while none is watched is followed to stage 22.
  // Its record, if its claim was taken, must be the next one written after
  // the records buffered ahead of it, lower half first within a beat.
  logic [STAGE_F1:CLAIM_STAGE] watch_pipe_q;
  logic watch_taken_q;
  sequence_t watch_sequence_q;
  logic watch_start;
  logic watch_push;
  logic watch_held_q;
  logic [31:0] watch_ahead_q;
  logic lower_written;
  logic upper_written;
  logic [31:0] written;
  logic watch_in_lower;
  logic watch_in_upper;

  assign watch_start = txn_s1.valid && watch_pipe_q == '0 && !watch_held_q;
  assign watch_push = watch_pipe_q[STAGE_F1] && watch_taken_q;
  assign lower_written = m_axi_audit_wvalid && m_axi_audit_wready && m_axi_audit_wstrb[0];
  assign upper_written = m_axi_audit_wvalid && m_axi_audit_wready && m_axi_audit_wstrb[32];
  assign written = 32'(lower_written) + 32'(upper_written);
  assign watch_in_lower = watch_held_q && lower_written && watch_ahead_q == 0;
  assign watch_in_upper = watch_held_q && upper_written && watch_ahead_q == 32'(lower_written);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_pipe_q  <= '0;
      watch_taken_q <= 1'b0;
      watch_held_q  <= 1'b0;
      watch_ahead_q <= '0;
    end else begin
      watch_pipe_q <= {watch_pipe_q[STAGE_F1-1:CLAIM_STAGE], watch_start};
      if (watch_start) begin
        watch_taken_q <= claim_taken_s1;
      end
      if (watch_push) begin
        watch_held_q  <= 1'b1;
        watch_ahead_q <= records_unwritten - written;
      end else if (watch_in_lower || watch_in_upper) begin
        watch_held_q <= 1'b0;
      end else if (watch_held_q) begin
        watch_ahead_q <= watch_ahead_q - written;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_sequence_q <= txn_s1.sequence_number;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      watch_pipe_q[STAGE_F1] |-> record_taken_s22 == watch_taken_q &&
      decided_s22.txn.sequence_number == watch_sequence_q)
  else $error("stage 22 of watched sequence %0d: record %b", watch_sequence_q, record_taken_s22);

  assert property (@(posedge clk) disable iff (!rst_n)
      watch_in_lower |-> m_axi_audit_wdata[SEQUENCE_W-1:0] == watch_sequence_q)
  else
    $error(
        "record of sequence %0d written for %0d",
        m_axi_audit_wdata[SEQUENCE_W-1:0],
        watch_sequence_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      watch_in_upper |-> m_axi_audit_wdata[256+:SEQUENCE_W] == watch_sequence_q)
  else
    $error(
        "record of sequence %0d written for %0d",
        m_axi_audit_wdata[256+:SEQUENCE_W],
        watch_sequence_q
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      watch_held_q |-> watch_ahead_q < records_unwritten)
  else $error("watched sequence %0d lost with %0d ahead", watch_sequence_q, watch_ahead_q);

endmodule

bind wptr_audit wptr_audit_checker #(
    .AUDIT_BUFFER_RECORDS(AUDIT_BUFFER_RECORDS),
    .BUFFER_COUNT_W(BUFFER_COUNT_W),
    .CREDIT_OWED_W(CREDIT_OWED_W),
    .CLAIM_STAGE(CLAIM_STAGE)
) u_wptr_audit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .txn_s1(txn_s1),
    .decided_s22(decided_s22),
    .claim_taken_s1(claim_taken_s1),
    .claimed(claimed),
    .claim_valid_q(claim_valid_q),
    .record_taken_s22(record_taken_s22),
    .buffer_push_ready(buffer_push_ready),
    .buffer_count(buffer_count),
    .credit_owed_q(credit_owed_q),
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
    .m_axi_audit_bvalid(m_axi_audit_bvalid),
    .m_axi_audit_bready(m_axi_audit_bready),
    .audit_csr_producer(audit_csr_producer),
    .audit_csr_dropped(audit_csr_dropped)
);
