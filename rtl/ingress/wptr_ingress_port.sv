// AXI4-Stream ingress port that assembles and checks 8-beat records.
module wptr_ingress_port
  import wptr_pkg::*;
#(
    parameter bit REPORT = 1'b0  // report rules and no response slots
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                init_active,
    input  logic [  BEAT_W-1:0] s_tdata,
    input  logic                s_tvalid,
    output logic                s_tready,
    input  logic                s_tlast,
    input  logic                egress_ingress_slot_return,
    output logic                ingress_arbiter_request,
    output logic [RECORD_W-1:0] ingress_arbiter_record,
    output logic                ingress_arbiter_malformed,
    input  logic                arbiter_ingress_grant
);

  localparam int unsigned BEAT_INDEX_W = $clog2(BEATS_PER_RECORD);
  localparam int unsigned SLOT_COUNT_W = $clog2(RESPONSE_RECORDS + 1);
  localparam logic [BEAT_INDEX_W-1:0] BEAT_HEADER = 3'd0;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_HANDLE = 3'd1;  // report handle
  localparam logic [BEAT_INDEX_W-1:0] BEAT_PRICE = 3'd2;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_QUANTITY = 3'd3;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_FIRST_ZERO = 3'd5;
  localparam logic [BEAT_INDEX_W-1:0] BEAT_LAST = BEAT_INDEX_W'(BEATS_PER_RECORD - 1);

  typedef struct packed {
    logic                malformed;
    logic [RECORD_W-1:0] record;
  } queue_entry_t;

  logic [BEAT_INDEX_W-1:0] beat_index_q;
  logic discard_q;
  logic malformed_q;
  logic [7:0] record_type_q;
  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic [BEATS_PER_RECORD-2:0][BEAT_W-1:0] beat_held_q;

  logic queue_in_ready;
  logic beat_accept;
  logic beat_keep;
  logic first_beat;
  logic last_position;
  logic record_end;
  logic slot_free;
  logic slot_take;
  logic slot_return;

  // HANDSHAKE
  assign first_beat = beat_index_q == BEAT_HEADER;
  assign last_position = beat_index_q == BEAT_LAST;
  assign slot_free = REPORT || slot_count_q != '0;
  assign s_tready = !init_active && (discard_q || (queue_in_ready && (!first_beat || slot_free)));
  assign beat_accept = s_tvalid && s_tready;
  assign beat_keep = beat_accept && !discard_q;
  assign record_end = beat_keep && (s_tlast || last_position);

  // BEAT CHECKS
  // Fields that must be zero, as masks over the beat
  localparam header_t HEADER_ZERO = '{
      reserved_63: '1,
      reserved_31: '1,
      reserved_23: '1,
      session: '1,
      reserved_15: '1,
      venue: REPORT ? '1 : '0,
      side: REPORT ? SIDE_SELL : SIDE_BUY,
      default: '0
  };
  localparam handle_t HANDLE_ZERO = '{reserved: '1, default: '0};
  localparam quantity_word_t QUANTITY_ZERO = '{reserved: '1, default: '0};

  logic [7:0] beat_type;
  logic quantity_zero;
  logic type_bad;
  logic quantity_bad;
  logic beat_bad;

  assign beat_type = first_beat ? s_tdata[7:0] : record_type_q;
  assign quantity_zero = s_tdata[QUANTITY_W-1:0] == '0;

  if (REPORT) begin : g_report_rules
    assign type_bad = beat_type < TYPE_NEW_ACK || beat_type > TYPE_CANCEL_REJECT;
    assign quantity_bad = (beat_type == TYPE_FILL) == quantity_zero;
  end else begin : g_strategy_rules
    assign type_bad = beat_type != TYPE_NEW_ORDER && beat_type != TYPE_CANCEL &&
        beat_type != TYPE_REPLACE;
    assign quantity_bad = (beat_type == TYPE_CANCEL) != quantity_zero;
  end

  always_comb begin
    beat_bad = 1'b0;
    if (beat_index_q == BEAT_HEADER) begin
      beat_bad = type_bad || (s_tdata & BEAT_W'(HEADER_ZERO)) != '0;
    end else if (beat_index_q == BEAT_HANDLE) begin
      beat_bad = REPORT && (s_tdata & BEAT_W'(HANDLE_ZERO)) != '0;
    end else if (beat_index_q == BEAT_PRICE) begin
      beat_bad = !REPORT && beat_type == TYPE_CANCEL && s_tdata != '0;
    end else if (beat_index_q == BEAT_QUANTITY) begin
      beat_bad = (s_tdata & BEAT_W'(QUANTITY_ZERO)) != '0 || quantity_bad;
    end else if (beat_index_q >= BEAT_FIRST_ZERO) begin
      beat_bad = s_tdata != '0;
    end
  end

  // A record is also malformed when TLAST comes early or is missing on the
  // eighth beat.
  logic malformed_before;
  logic record_malformed;

  assign malformed_before = !first_beat && malformed_q;
  assign record_malformed = malformed_before || beat_bad || (s_tlast != last_position);

  // RECORD STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= BEAT_HEADER;
      discard_q <= 1'b0;
      malformed_q <= 1'b0;
    end else begin
      if (beat_keep) begin
        beat_index_q <= record_end ? BEAT_HEADER : beat_index_q + 1'b1;
        malformed_q  <= malformed_before || beat_bad;
      end
      if (beat_keep && last_position && !s_tlast) begin
        discard_q <= 1'b1;
      end else if (beat_accept && discard_q && s_tlast) begin
        discard_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_keep && first_beat) begin
      record_type_q <= s_tdata[7:0];
    end
  end

  // ASSEMBLY
  // Beats after an early TLAST read as zero.
  logic [RECORD_W-1:0] record_beats;

  for (genvar beat = 0; beat < BEATS_PER_RECORD - 1; beat++) begin : g_beat
    localparam logic [BEAT_INDEX_W-1:0] BEAT_NUMBER = BEAT_INDEX_W'(beat);

    always_ff @(posedge clk) begin
      if (beat_keep && beat_index_q == BEAT_NUMBER) begin
        beat_held_q[beat] <= s_tdata;
      end
    end

    always_comb begin
      if (beat_index_q == BEAT_NUMBER) begin
        record_beats[beat*BEAT_W+:BEAT_W] = s_tdata;
      end else if (beat_index_q > BEAT_NUMBER) begin
        record_beats[beat*BEAT_W+:BEAT_W] = beat_held_q[beat];
      end else begin
        record_beats[beat*BEAT_W+:BEAT_W] = '0;
      end
    end
  end

  assign record_beats[RECORD_W-1-:BEAT_W] = last_position ? s_tdata : '0;

  // RESPONSE SLOTS
  assign slot_take = !REPORT && beat_keep && first_beat;
  assign slot_return = !REPORT && egress_ingress_slot_return;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= SLOT_COUNT_W'(RESPONSE_RECORDS);
    end else if (slot_take != slot_return) begin
      slot_count_q <= slot_take ? slot_count_q - 1'b1 : slot_count_q + 1'b1;
    end
  end

  // RECORD QUEUE
  queue_entry_t queue_in;
  queue_entry_t queue_out;

  assign queue_in.malformed = record_malformed;
  assign queue_in.record = record_beats;

  wptr_skid #(
      .WIDTH($bits(queue_entry_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_end),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(ingress_arbiter_request),
      .out_ready(arbiter_ingress_grant),
      .out_data(queue_out)
  );

  assign ingress_arbiter_record = queue_out.record;
  assign ingress_arbiter_malformed = queue_out.malformed;

endmodule
