// Formal harness for wptr_audit_writer with one watched record from the buffer to the W channel.
module wptr_audit_writer_formal
  import wptr_pkg::*;
#(
    parameter  int unsigned AUDIT_BUFFER_RECORDS = 32,
    localparam int unsigned BUFFER_COUNT_W       = $clog2(AUDIT_BUFFER_RECORDS + 1),
    localparam int unsigned AHEAD_W              = 6
) (
    input logic        clk,
    input logic        rst_n,
    input logic        init_active,
    input logic        push_valid,
    input logic        m_axi_audit_awready,
    input logic        m_axi_audit_wready,
    input logic [ 1:0] m_axi_audit_bresp,
    input logic        m_axi_audit_bvalid,
    input logic [63:0] ring_base,
    input logic [31:0] ring_mask,
    input logic        watch
);

  localparam int unsigned HALF_W = $bits(audit_record_t);

  logic                               push_ready;
  audit_record_t                      push_record;
  logic                               record_sent;
  logic          [BUFFER_COUNT_W-1:0] buffer_count;
  logic          [               3:0] m_axi_audit_awid;
  logic          [              63:0] m_axi_audit_awaddr;
  logic          [               7:0] m_axi_audit_awlen;
  logic          [               2:0] m_axi_audit_awsize;
  logic          [               1:0] m_axi_audit_awburst;
  logic          [               3:0] m_axi_audit_awcache;
  logic                               m_axi_audit_awvalid;
  logic          [             511:0] m_axi_audit_wdata;
  logic          [              63:0] m_axi_audit_wstrb;
  logic                               m_axi_audit_wlast;
  logic                               m_axi_audit_wvalid;
  logic                               m_axi_audit_bready;
  logic          [              31:0] audit_csr_producer;
  logic                               audit_csr_error;
  logic                               audit_csr_irq_error;

  // Only the watched record carries a set bit, in its sequence number
  logic                               watch_push;

  always_comb begin
    push_record = '0;
    push_record.sequence_number[0] = watch_push;
  end

  wptr_audit_writer #(
      .AUDIT_BUFFER_RECORDS(AUDIT_BUFFER_RECORDS)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_record(push_record),
      .record_sent(record_sent),
      .buffer_count(buffer_count),
      .ring_base(ring_base),
      .ring_mask(ring_mask),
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
      .audit_csr_producer(audit_csr_producer),
      .audit_csr_error(audit_csr_error),
      .audit_csr_irq_error(audit_csr_irq_error)
  );

  // The burst plan compares the buffered records with a burst of up to 32
  // records at the width of the buffer count, so the buffer is never made
  // smaller than 32 records.
  if (AUDIT_BUFFER_RECORDS < 32) begin : g_bad_buffer
    $error("wptr_audit_writer_formal: AUDIT_BUFFER_RECORDS must be at least 32");
  end

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // The sequencer credits keep a full buffer from being pushed
  always_comb begin
    if (rst_n) begin
      assume (!push_valid || push_ready);
    end
  end

  // RING WRITES
  // Every record pushed is owed to the ring until a W beat carries it.
  logic [AHEAD_W-1:0] owed_q;
  logic beat_accepted;
  logic lower_written;
  logic upper_written;
  logic [1:0] written;
  logic lower_tag;
  logic upper_tag;

  assign beat_accepted = m_axi_audit_wvalid && m_axi_audit_wready;
  assign lower_written = beat_accepted && m_axi_audit_wstrb[0];
  assign upper_written = beat_accepted && m_axi_audit_wstrb[HALF_W/8];
  assign written = {1'b0, lower_written} + {1'b0, upper_written};
  assign lower_tag = m_axi_audit_wdata[0];
  assign upper_tag = m_axi_audit_wdata[HALF_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + AHEAD_W'(push_valid) - AHEAD_W'(written);
    end
  end

  assert property (@(posedge clk) !rst_n || AHEAD_W'(written) <= owed_q);

  // A record owed is buffered, held as the lower half of a beat, or in a
  // beat of the W skid buffer.
  localparam int unsigned HALVES_AT = 2 * HALF_W;
  logic [AHEAD_W-1:0] records_held;

  assign records_held = AHEAD_W'(buffer_count) + AHEAD_W'(u_writer.low_held_q) +
      (u_writer.u_data.main_valid_q ? AHEAD_W'(u_writer.u_data.main_data_q[HALVES_AT]) +
       AHEAD_W'(u_writer.u_data.main_data_q[HALVES_AT+1]) : '0) +
      (u_writer.u_data.skid_valid_q ? AHEAD_W'(u_writer.u_data.skid_data_q[HALVES_AT]) +
       AHEAD_W'(u_writer.u_data.skid_data_q[HALVES_AT+1]) : '0);

  assert property (@(posedge clk) !rst_n || owed_q == records_held);

  // WATCHED RECORD
  // The solver picks one push, the only record with a set bit. The records
  // pushed before it are counted down as W beats carry them. Its record
  // must be the next one written, in the lower half when that half is
  // written and else in the upper half, and no other record may carry the
  // bit.
  logic watch_held_q;
  logic watch_gone_q;
  logic [AHEAD_W-1:0] watch_ahead_q;
  logic watch_in_lower;
  logic watch_in_upper;

  assign watch_push = watch && push_valid && !watch_held_q && !watch_gone_q;
  assign watch_in_lower = watch_held_q && lower_written && watch_ahead_q == '0;
  assign watch_in_upper = watch_held_q && upper_written && watch_ahead_q == AHEAD_W'(lower_written);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_held_q  <= 1'b0;
      watch_gone_q  <= 1'b0;
      watch_ahead_q <= '0;
    end else if (watch_push) begin
      watch_held_q  <= 1'b1;
      watch_ahead_q <= owed_q - AHEAD_W'(written);
    end else if (watch_held_q && written != '0) begin
      if (watch_in_lower || watch_in_upper) begin
        watch_held_q <= 1'b0;
        watch_gone_q <= 1'b1;
      end else begin
        watch_ahead_q <= watch_ahead_q - AHEAD_W'(written);
      end
    end
  end

  // ORDER
  assert property (@(posedge clk) !rst_n || !lower_written || lower_tag == watch_in_lower);

  assert property (@(posedge clk) !rst_n || !upper_written || upper_tag == watch_in_upper);

  assert property (@(posedge clk) !rst_n || !watch_held_q || watch_ahead_q < owed_q);

  // REACHABILITY
  cover property (@(posedge clk) rst_n && watch_in_upper && lower_written);

  cover property (@(posedge clk) rst_n && watch_in_upper && !lower_written);

  cover property (@(posedge clk) rst_n && watch_in_lower && !upper_written);

endmodule
