// Record generator and reference rules for the ingress, arbiter and sequencer tests.
package wptr_ingress_model_pkg;
  import wptr_pkg::*;

  localparam int unsigned BURST_BEATS = 16;

  // RECORD CLASSES
  typedef enum logic [7:0] {
    KIND_GOOD,
    KIND_BAD_TYPE,
    KIND_HEADER_RESERVED,
    KIND_HEADER_SESSION,
    KIND_HEADER_SIDE,
    KIND_HEADER_VENUE,
    KIND_HANDLE_RESERVED,
    KIND_ZERO_BEAT,
    KIND_ZERO_QUANTITY,
    KIND_QUANTITY_RESERVED,
    KIND_CANCEL_NONZERO,
    KIND_REPORT_QUANTITY,
    KIND_EARLY_LAST,
    KIND_MISSING_LAST,
    KINDS
  } kind_e;

  // Beats as sent, with the discarded tail after a missing TLAST
  typedef struct packed {
    logic [BURST_BEATS-1:0][BEAT_W-1:0] data;
    logic [BURST_BEATS-1:0]             last;
    logic [4:0]                         beats;         // beats sent
    logic [3:0]                         record_beats;  // beats that form the record
    kind_e                              kind;
  } burst_t;

  typedef struct packed {
    logic [RECORD_W-1:0] record;
    logic                malformed;
    kind_e               kind;
  } expected_t;

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [63:0] random_quantity();
    logic [63:0] quantity;
    case ($urandom_range(
        3
    ))
      0: quantity = 64'd1;
      1: quantity = 64'hFF_FFFF_FFFF;
      default: quantity = {24'h0, 8'($urandom), $urandom};
    endcase
    if (quantity == 0) quantity = 64'd7;
    return quantity;
  endfunction

  // Header with type, side, venue, instrument and account set, all else zero
  function automatic logic [63:0] header_word(logic [7:0] record_type, bit side, logic [2:0] venue,
                                              logic [15:0] instrument, logic [11:0] account);
    logic [63:0] word = '0;
    word[7:0] = record_type;
    word[8] = side;
    word[26:24] = venue;
    word[47:32] = instrument;
    word[59:48] = account;
    return word;
  endfunction

  // A bit that must be zero in every header: [15:9], [23:19], [31:27], [63:60]
  function automatic int unsigned header_reserved_bit();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(15, 9);
      1: return $urandom_range(23, 19);
      2: return $urandom_range(31, 27);
      default: return $urandom_range(63, 60);
    endcase
  endfunction

  function automatic logic [63:0] nonzero64();
    logic [63:0] word;
    word = '0;
    word[$urandom_range(63)] = 1'b1;
    if ($urandom_range(1) == 1) word = word | random64();
    return word;
  endfunction

  // GENERATOR
  // A good record of the port's kind, then one fault of the class asked for.
  function automatic burst_t make_burst(bit report, kind_e kind);
    burst_t burst;
    logic [BEATS_PER_RECORD-1:0][BEAT_W-1:0] beats;
    logic [7:0] record_type;
    int unsigned length;

    beats = '0;
    if (report) begin
      record_type = 8'($urandom_range(int'(TYPE_CANCEL_REJECT), int'(TYPE_NEW_ACK)));
      if (kind == KIND_REPORT_QUANTITY && $urandom_range(1) == 0) record_type = TYPE_FILL;
      beats[0] = header_word(record_type, 1'b0, 3'd0, 16'($urandom), 12'($urandom));
      beats[1] = {16'($urandom), 16'($urandom), 15'd0, 17'($urandom)};
      beats[2] = random64();
      beats[3] = record_type == TYPE_FILL ? random_quantity() : 64'd0;
      beats[4] = random64();
    end else begin
      record_type = 8'($urandom_range(3, 1));
      if (kind == KIND_CANCEL_NONZERO) record_type = TYPE_CANCEL;
      if (kind == KIND_ZERO_QUANTITY)
        record_type = $urandom_range(1) == 0 ? TYPE_NEW_ORDER : TYPE_REPLACE;
      beats[0] = header_word(record_type, 1'($urandom), 3'($urandom), 16'($urandom), 12'($urandom));
      beats[1] = random64();
      beats[2] = record_type == TYPE_CANCEL ? 64'd0 : random64();
      beats[3] = record_type == TYPE_CANCEL ? 64'd0 : random_quantity();
      beats[4] = random64();
    end

    case (kind)
      KIND_BAD_TYPE: begin
        do begin
          beats[0][7:0] = 8'($urandom);
        end while (report ? (beats[0][7:0] >= 8'h21 && beats[0][7:0] <= 8'h27) :
                   (beats[0][7:0] >= 8'h01 && beats[0][7:0] <= 8'h03));
      end
      KIND_HEADER_RESERVED: beats[0][header_reserved_bit()] = 1'b1;
      KIND_HEADER_SESSION: beats[0][18:16] = 3'($urandom_range(7, 1));
      KIND_HEADER_SIDE: beats[0][8] = 1'b1;
      KIND_HEADER_VENUE: beats[0][26:24] = 3'($urandom_range(7, 1));
      KIND_HANDLE_RESERVED: beats[1][$urandom_range(31, 17)] = 1'b1;
      KIND_ZERO_BEAT: beats[$urandom_range(7, 5)] = nonzero64();
      KIND_ZERO_QUANTITY: beats[3] = {24'($urandom_range(1) == 0 ? 0 : $urandom), 40'd0};
      KIND_QUANTITY_RESERVED: beats[3][$urandom_range(63, 40)] = 1'b1;
      KIND_CANCEL_NONZERO: beats[$urandom_range(3, 2)] = nonzero64();
      KIND_REPORT_QUANTITY: begin
        if (record_type == TYPE_FILL) beats[3] = '0;
        else beats[3][$urandom_range(39, 0)] = 1'b1;
      end
      default: ;
    endcase

    burst = '0;
    burst.kind = kind;
    for (int unsigned beat = 0; beat < BEATS_PER_RECORD; beat++) begin
      burst.data[beat] = beats[beat];
    end
    if (kind == KIND_EARLY_LAST) begin
      length = $urandom_range(7, 1);
      burst.beats = 5'(length);
      burst.record_beats = 4'(length);
      burst.last[length-1] = 1'b1;
      // beats past the end are not sent
      for (int unsigned beat = length; beat < BEATS_PER_RECORD; beat++) begin
        burst.data[beat] = '0;
      end
    end else if (kind == KIND_MISSING_LAST) begin
      length = BEATS_PER_RECORD + $urandom_range(BURST_BEATS - BEATS_PER_RECORD, 1);
      burst.beats = 5'(length);
      burst.record_beats = 4'(BEATS_PER_RECORD);
      for (int unsigned beat = BEATS_PER_RECORD; beat < length; beat++) begin
        burst.data[beat] = random64();
        // a TLAST inside the tail would end the discard early
        burst.last[beat] = 1'b0;
      end
      burst.last[length-1] = 1'b1;
    end else begin
      burst.beats = 5'(BEATS_PER_RECORD);
      burst.record_beats = 4'(BEATS_PER_RECORD);
      burst.last[BEATS_PER_RECORD-1] = 1'b1;
    end
    return burst;
  endfunction

  // MALFORMED RULES
  // Written from the record tables: bit positions are those of the tables.
  function automatic bit strategy_malformed(logic [RECORD_W-1:0] record, int unsigned length,
                                            bit last_on_eighth);
    logic [63:0] header;
    logic [63:0] price;
    logic [63:0] quantity;
    logic [ 7:0] record_type;
    header = record[63:0];
    price = record[191:128];
    quantity = record[255:192];
    record_type = header[7:0];
    if (length != 8 || !last_on_eighth) return 1'b1;
    if (record_type != 8'h01 && record_type != 8'h02 && record_type != 8'h03) return 1'b1;
    if (header[15:9] != 0 || header[18:16] != 0 || header[23:19] != 0 || header[31:27] != 0 ||
        header[63:60] != 0)
      return 1'b1;
    if (quantity[63:40] != 0) return 1'b1;
    if (record_type == 8'h02 && (price != 0 || quantity != 0)) return 1'b1;
    if (record_type != 8'h02 && quantity[39:0] == 0) return 1'b1;
    if (record[511:320] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit report_malformed(logic [RECORD_W-1:0] record, int unsigned length,
                                          bit last_on_eighth);
    logic [63:0] header;
    logic [63:0] handle;
    logic [63:0] quantity;
    logic [ 7:0] record_type;
    header = record[63:0];
    handle = record[127:64];
    quantity = record[255:192];
    record_type = header[7:0];
    if (length != 8 || !last_on_eighth) return 1'b1;
    if (record_type < 8'h21 || record_type > 8'h27) return 1'b1;
    // side, session and venue are zero in a report
    if (header[31:8] != 0 || header[63:60] != 0) return 1'b1;
    if (handle[31:17] != 0) return 1'b1;
    if (quantity[63:40] != 0) return 1'b1;
    if (record_type == 8'h24 && quantity[39:0] == 0) return 1'b1;
    if (record_type != 8'h24 && quantity[39:0] != 0) return 1'b1;
    if (record[511:320] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // The record as the gate holds it: beats after the end read as zero.
  function automatic expected_t expect_record(bit report, burst_t burst);
    expected_t expected;
    bit last_on_eighth;
    expected = '0;
    expected.kind = burst.kind;
    for (int unsigned beat = 0; beat < int'(burst.record_beats); beat++) begin
      expected.record[beat*BEAT_W+:BEAT_W] = burst.data[beat];
    end
    last_on_eighth = burst.record_beats == 8 && burst.last[7];
    expected.malformed = report ?
        report_malformed(expected.record, int'(burst.record_beats), last_on_eighth) :
        strategy_malformed(expected.record, int'(burst.record_beats), last_on_eighth);
    return expected;
  endfunction

  // CRC-32C
  // MSB-first register with the plain polynomial; bytes and result are bit
  // reversed to give the reflected CRC.
  localparam logic [31:0] CASTAGNOLI = 32'h1EDC_6F41;

  function automatic logic [31:0] crc32c(logic [127:0] bytes, int unsigned count);
    logic [31:0] state;
    logic [ 7:0] byte_value;
    logic [31:0] result;
    state = 32'hFFFF_FFFF;
    for (int unsigned index = 0; index < count; index++) begin
      byte_value = bytes[index*8+:8];
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (state[31] ^ byte_value[bit_index]) state = (state << 1) ^ CASTAGNOLI;
        else state = state << 1;
      end
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      result[bit_index] = state[31-bit_index];
    end
    return result ^ 32'hFFFF_FFFF;
  endfunction

  // DECODE
  // Fields by table position. Sources 0 to 7 are strategy ports, 8 to 15
  // report ports, 16 a mass-cancel step and 17 a query.
  function automatic txn_t expect_txn(int unsigned source, logic [RECORD_W-1:0] record,
                                      bit malformed, logic [63:0] sequence_number,
                                      logic [63:0] cycle, logic [63:0] ptp, bit bank);
    txn_t txn;
    logic [127:0] key;
    logic [31:0] hash;
    txn = '0;
    txn.valid = 1'b1;
    txn.source = 5'(source);
    txn.record_type = record[7:0];
    txn.malformed = malformed;
    txn.side = side_e'(record[8]);
    txn.venue = record[26:24];
    txn.instrument = record[47:32];
    txn.account = record[59:48];
    txn.price = record[191:128];
    txn.quantity = record[231:192];
    txn.tag = record[319:256];
    if (source < 8) begin
      txn.session = 3'(source);
      txn.client_order_id = record[127:64];
    end else if (source < 16) begin
      txn.report_venue = 3'(source - 8);
      txn.venue = 3'(source - 8);
      txn.handle = record[127:64];
    end else begin
      txn.session = record[18:16];
      txn.handle  = record[127:64];
    end
    txn.sequence_number = sequence_number;
    txn.cycle = cycle;
    txn.ptp = ptp;
    txn.bank = bank;

    key = '0;
    key[7:0] = 8'(txn.session);
    key[71:8] = txn.client_order_id;
    hash = crc32c(key, 9);
    txn.index_bucket0 = hash[13:0];
    txn.index_bucket1 = hash[27:14];
    key = '0;
    key[7:0] = txn.account[7:0];
    key[15:8] = 8'(txn.account[11:8]);
    key[23:16] = txn.instrument[7:0];
    key[31:24] = txn.instrument[15:8];
    hash = crc32c(key, 4);
    txn.position_bucket0 = hash[14:0];
    txn.position_bucket1 = hash[29:15];
    return txn;
  endfunction

  // Mass-cancel step and query requests in record form for the decode above
  function automatic logic [RECORD_W-1:0] step_record(logic [2:0] session, logic [16:0] slot,
                                                      logic [15:0] generation);
    logic [RECORD_W-1:0] record = '0;
    record[7:0] = 8'h61;
    record[18:16] = session;
    record[80:64] = slot;
    record[111:96] = generation;
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] query_record(logic [11:0] account,
                                                       logic [15:0] instrument);
    logic [RECORD_W-1:0] record = '0;
    record[7:0]   = 8'h62;
    record[47:32] = instrument;
    record[59:48] = account;
    return record;
  endfunction

endpackage
