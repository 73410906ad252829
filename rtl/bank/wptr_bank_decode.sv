// Bulk-load address decode and burst shape check.
module wptr_bank_decode
  import wptr_pkg::*;
(
    input  logic        [31:0] address,
    input  logic        [ 7:0] length,
    input  logic        [ 2:0] size,
    input  logic        [ 1:0] burst,
    output logic               mapped,
    output logic               shape_ok,
    output load_table_e        table_id,
    output logic        [15:0] first_index,
    output logic        [ 2:0] beats_log2
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam int unsigned BEAT_BYTES_LOG2 = 3;
  localparam int unsigned TABLES = 5;

  // ADDRESS MAP
  // Each table occupies a power-of-two span at a base aligned to it.
  typedef struct packed {
    logic [31:0] base;
    logic [4:0]  span_log2;
    logic [2:0]  entry_bytes_log2;
    logic [4:0]  entries_log2;
  } table_map_t;

  localparam table_map_t MAP[TABLES] = '{
      '{base: 32'h0000_0000, span_log2: 5'd22, entry_bytes_log2: 3'd6, entries_log2: 5'd16},
      '{base: 32'h0040_0000, span_log2: 5'd16, entry_bytes_log2: 3'd5, entries_log2: 5'd11},
      '{base: 32'h0050_0000, span_log2: 5'd19, entry_bytes_log2: 3'd7, entries_log2: 5'd12},
      '{base: 32'h0060_0000, span_log2: 5'd16, entry_bytes_log2: 3'd6, entries_log2: 5'd10},
      '{base: 32'h0070_0000, span_log2: 5'd14, entry_bytes_log2: 3'd6, entries_log2: 5'd8}
  };

  logic [TABLES-1:0] table_hit;
  logic [TABLES-1:0] table_aligned;
  logic [TABLES-1:0] table_fits;
  logic [15:0] table_index[TABLES];

  // BURST LENGTH AND TABLE FIT
  logic [8:0] burst_beats;

  assign burst_beats = {1'b0, length} + 9'd1;

  for (genvar table_number = 0; table_number < TABLES; table_number++) begin : g_table
    localparam int unsigned SPAN_LOG2 = 32'(MAP[table_number].span_log2);
    localparam int unsigned ENTRY_LOG2 = 32'(MAP[table_number].entry_bytes_log2);
    localparam int unsigned ENTRIES_LOG2 = 32'(MAP[table_number].entries_log2);
    localparam int unsigned BEATS_LOG2 = ENTRY_LOG2 - BEAT_BYTES_LOG2;

    logic [16:0] burst_entries;
    logic [16:0] end_index;

    assign table_hit[table_number] = address[31:SPAN_LOG2] == MAP[table_number].base[31:SPAN_LOG2];
    assign table_aligned[table_number] = address[ENTRY_LOG2-1:0] == '0 &&
        length[BEATS_LOG2-1:0] == '1;
    assign table_index[table_number] = 16'(address[SPAN_LOG2-1:ENTRY_LOG2]);
    assign burst_entries = 17'(burst_beats >> BEATS_LOG2);
    assign end_index = 17'(table_index[table_number]) + burst_entries;
    assign table_fits[table_number] = end_index <= 17'(1 << ENTRIES_LOG2);
  end

  always_comb begin
    mapped = 1'b0;
    table_id = TABLE_INSTRUMENT;
    first_index = '0;
    beats_log2 = '0;
    shape_ok = 1'b0;
    for (int table_number = 0; table_number < TABLES; table_number++) begin
      if (table_hit[table_number]) begin
        mapped = 1'b1;
        table_id = load_table_e'(table_number);
        first_index = table_index[table_number];
        beats_log2 = MAP[table_number].entry_bytes_log2 - 3'(BEAT_BYTES_LOG2);
        shape_ok = burst == BURST_INCR && size == SIZE_8_BYTES &&
            table_aligned[table_number] && table_fits[table_number];
      end
    end
  end

endmodule
