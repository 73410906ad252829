// Audit record buffer and the AXI4 master that writes it into the ring.
module wptr_audit_writer
  import wptr_pkg::*;
#(
    parameter  int unsigned AUDIT_BUFFER_RECORDS = 64,
    parameter  int unsigned BURSTS_OUTSTANDING   = 16,
    localparam int unsigned BUFFER_COUNT_W       = $clog2(AUDIT_BUFFER_RECORDS + 1),
    localparam int unsigned RING_COUNT_W         = 32
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               init_active,
    input  logic                               push_valid,
    output logic                               push_ready,
    input  audit_record_t                      push_record,
    output logic                               record_sent,
    output logic          [BUFFER_COUNT_W-1:0] buffer_count,
    input  logic          [              63:0] ring_base,
    input  logic          [  RING_COUNT_W-1:0] ring_mask,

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

    // STATUS
    output logic [RING_COUNT_W-1:0] audit_csr_producer,
    output logic                    audit_csr_error,
    output logic                    audit_csr_irq_error
);

  localparam int unsigned BEAT_BYTES_LOG2 = 6;
  localparam int unsigned PAGE_BYTES_LOG2 = 12;
  localparam int unsigned PAGE_BEATS = 1 << (PAGE_BYTES_LOG2 - BEAT_BYTES_LOG2);
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_RECORDS = 2 * BURST_BEATS;
  localparam int unsigned BURST_RECORDS_W = $clog2(BURST_RECORDS + 1);
  localparam int unsigned SPAN_W = PAGE_BEAT_W + 2;
  localparam int unsigned HALF_W = AUDIT_RECORD_W;
  localparam int unsigned BEAT_W_AXI = 2 * HALF_W;
  localparam int unsigned TRACK_COUNT_W = $clog2(BURSTS_OUTSTANDING + 1);
  localparam int unsigned PAIR_WAIT_CYCLES = 4;
  localparam int unsigned PAIR_WAIT_W = $clog2(PAIR_WAIT_CYCLES + 1);

  localparam logic [2:0] AWSIZE_64_BYTES = 3'd6;
  localparam logic [1:0] AWBURST_INCR = 2'b01;
  localparam logic [3:0] AWCACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  typedef struct packed {
    logic [63:0] address;
    logic [7:0]  length;
  } address_beat_t;

  typedef struct packed {
    logic                  last;
    logic [1:0]            halves;  // [1] odd record, [0] even record
    logic [BEAT_W_AXI-1:0] data;
  } write_beat_t;

  // BUFFER
  logic buffer_valid;
  logic buffer_pop;
  audit_record_t buffer_record;
  logic [BUFFER_COUNT_W-1:0] buffer_free;

  wptr_fifo #(
      .WIDTH(AUDIT_RECORD_W),
      .DEPTH(AUDIT_BUFFER_RECORDS)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(push_ready),
      .in_data(push_record),
      .out_valid(buffer_valid),
      .out_ready(buffer_pop),
      .out_data(buffer_record),
      .count(buffer_count),
      .free(buffer_free)
  );

  assign record_sent = buffer_pop;

  // PAIR WAIT
  // Cycles since the newest record arrived, which is always the last one
  // not yet planned
  logic [PAIR_WAIT_W-1:0] quiet_cycles_q;
  logic pair_wait_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_cycles_q <= '0;
    end else if (push_valid && push_ready) begin
      quiet_cycles_q <= '0;
    end else if (!pair_wait_over) begin
      quiet_cycles_q <= quiet_cycles_q + 1'b1;
    end
  end

  assign pair_wait_over = quiet_cycles_q == PAIR_WAIT_W'(PAIR_WAIT_CYCLES);

  // BURST PLAN
  // A burst takes the buffered records that are not yet planned, up to 16
  // beats and never past a 4 KiB page. The ring is page aligned and at least
  // one page long, so the page end also covers the ring end. The next burst
  // is planned when the current one pops its last record, so records pile
  // up while the W channel is held and later bursts grow.
  // A burst that would end on an even record alone leaves that record for
  // the next burst until its partner has had PAIR_WAIT_CYCLES to arrive.
  // Only the newest record can end a burst alone, because the 16-beat and
  // page limits always end on an odd index.
  logic [BUFFER_COUNT_W-1:0] available_q;
  logic [RING_COUNT_W-1:0] plan_index_q;
  logic [BURST_RECORDS_W-1:0] burst_left_q;
  logic [PAGE_BEAT_W-1:0] page_beat;
  logic start_odd;
  logic [SPAN_W-1:0] page_beats_left;
  logic [SPAN_W-1:0] burst_beats_limit;
  logic [BURST_RECORDS_W-1:0] burst_records_limit;
  logic [BURST_RECORDS_W-1:0] records_ready;
  logic last_alone;
  logic [BURST_RECORDS_W-1:0] burst_records;
  logic [BURST_RECORDS_W-1:0] burst_beats;
  logic [RING_COUNT_W-2:0] ring_beat_offset;
  logic aw_in_ready;
  logic track_in_ready;
  logic plan;

  assign page_beat = plan_index_q[PAGE_BEAT_W:1];
  assign start_odd = plan_index_q[0];
  assign page_beats_left = SPAN_W'(PAGE_BEATS) - SPAN_W'(page_beat);
  assign burst_beats_limit = page_beats_left < SPAN_W'(BURST_BEATS) ? page_beats_left :
      SPAN_W'(BURST_BEATS);
  assign burst_records_limit = BURST_RECORDS_W'((burst_beats_limit << 1) - SPAN_W'(start_odd));
  assign records_ready = available_q < BUFFER_COUNT_W'(burst_records_limit) ?
      BURST_RECORDS_W'(available_q) : burst_records_limit;
  assign last_alone = records_ready != '0 && start_odd != records_ready[0];
  assign burst_records = records_ready - BURST_RECORDS_W'(last_alone && !pair_wait_over);
  assign burst_beats = (burst_records + BURST_RECORDS_W'(start_odd) + 1'b1) >> 1;
  assign ring_beat_offset = plan_index_q[RING_COUNT_W-1:1] & ring_mask[RING_COUNT_W-1:1];

  assign plan = burst_records != '0 && !init_active && aw_in_ready && track_in_ready &&
      (burst_left_q == '0 || (burst_left_q == BURST_RECORDS_W'(1) && buffer_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available_q  <= '0;
      plan_index_q <= '0;
      burst_left_q <= '0;
    end else begin
      available_q <= available_q + BUFFER_COUNT_W'(push_valid && push_ready) -
          (plan ? BUFFER_COUNT_W'(burst_records) : '0);
      if (plan) begin
        plan_index_q <= plan_index_q + RING_COUNT_W'(burst_records);
        burst_left_q <= burst_records;
      end else if (buffer_pop) begin
        burst_left_q <= burst_left_q - 1'b1;
      end
    end
  end

  // ADDRESS CHANNEL
  address_beat_t address_in;
  address_beat_t address_out;

  assign address_in.address = {ring_base[63:PAGE_BYTES_LOG2], PAGE_BYTES_LOG2'(0)} +
      (64'(ring_beat_offset) << BEAT_BYTES_LOG2);
  assign address_in.length = 8'(burst_beats - 1'b1);

  wptr_skid #(
      .WIDTH($bits(address_beat_t))
  ) u_address (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(plan),
      .in_ready(aw_in_ready),
      .in_data(address_in),
      .out_valid(m_axi_audit_awvalid),
      .out_ready(m_axi_audit_awready),
      .out_data(address_out)
  );

  assign m_axi_audit_awid = '0;
  assign m_axi_audit_awaddr = address_out.address;
  assign m_axi_audit_awlen = address_out.length;
  assign m_axi_audit_awsize = AWSIZE_64_BYTES;
  assign m_axi_audit_awburst = AWBURST_INCR;
  assign m_axi_audit_awcache = AWCACHE_MODIFIABLE_BUFFERABLE;

  // DATA CHANNEL
  // Records leave the buffer one per cycle. An even record waits for its odd
  // neighbour unless it ends the burst, and a burst that starts odd sends its
  // first record in the upper half alone.
  logic pop_odd_q;
  logic low_held_q;
  audit_record_t low_record_q;
  logic burst_last_record;
  logic pop_sends_beat;
  logic w_in_ready;
  write_beat_t beat_in;
  write_beat_t beat_out;

  assign burst_last_record = burst_left_q == BURST_RECORDS_W'(1);
  assign pop_sends_beat = pop_odd_q || burst_last_record;
  assign buffer_pop = buffer_valid && burst_left_q != '0 && (!pop_sends_beat || w_in_ready);

  always_comb begin
    beat_in.last = burst_last_record;
    if (pop_odd_q) begin
      beat_in.halves = {1'b1, low_held_q};
      beat_in.data   = {buffer_record, low_held_q ? low_record_q : '0};
    end else begin
      beat_in.halves = 2'b01;
      beat_in.data   = {HALF_W'(0), buffer_record};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_odd_q  <= 1'b0;
      low_held_q <= 1'b0;
    end else if (buffer_pop) begin
      pop_odd_q  <= !pop_odd_q;
      low_held_q <= !pop_sends_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_pop && !pop_sends_beat) begin
      low_record_q <= buffer_record;
    end
  end

  wptr_skid #(
      .WIDTH($bits(write_beat_t))
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(buffer_pop && pop_sends_beat),
      .in_ready(w_in_ready),
      .in_data(beat_in),
      .out_valid(m_axi_audit_wvalid),
      .out_ready(m_axi_audit_wready),
      .out_data(beat_out)
  );

  assign m_axi_audit_wdata = beat_out.data;
  assign m_axi_audit_wstrb = {
    {(HALF_W / 8) {beat_out.halves[1]}}, {(HALF_W / 8) {beat_out.halves[0]}}
  };
  assign m_axi_audit_wlast = beat_out.last;

  // WRITE RESPONSES
  // B returns in burst order because every burst uses ID 0
  logic response_accepted;
  logic track_valid;
  logic [BURST_RECORDS_W-1:0] track_records;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic [TRACK_COUNT_W-1:0] track_free;

  assign m_axi_audit_bready = !init_active;
  assign response_accepted  = m_axi_audit_bvalid && m_axi_audit_bready;

  wptr_fifo #(
      .WIDTH(BURST_RECORDS_W),
      .DEPTH(BURSTS_OUTSTANDING)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(plan),
      .in_ready(track_in_ready),
      .in_data(burst_records),
      .out_valid(track_valid),
      .out_ready(response_accepted),
      .out_data(track_records),
      .count(track_count),
      .free(track_free)
  );

  logic [RING_COUNT_W-1:0] producer_q;
  logic error_q;
  logic irq_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      producer_q <= '0;
      error_q <= 1'b0;
      irq_error_q <= 1'b0;
    end else begin
      if (response_accepted && track_valid) begin
        producer_q <= producer_q + RING_COUNT_W'(track_records);
      end
      if (response_accepted && m_axi_audit_bresp[1]) begin
        error_q <= 1'b1;
      end
      irq_error_q <= response_accepted && m_axi_audit_bresp[1];
    end
  end

  assign audit_csr_producer = producer_q;
  assign audit_csr_error = error_q;
  assign audit_csr_irq_error = irq_error_q;

  logic unused_inputs;
  assign unused_inputs = ^{
    m_axi_audit_bid,
    m_axi_audit_bresp[0],
    ring_base[PAGE_BYTES_LOG2-1:0],
    ring_mask[0],
    buffer_free,
    track_count,
    track_free
  };

endmodule
