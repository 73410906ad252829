// Record layouts, codes and exact arithmetic of the reference model.
package wptr_model_types_pkg;

  // SIZES
  localparam int unsigned PORTS = 8;
  localparam int unsigned VENUES = 8;
  localparam int unsigned INSTRUMENTS = 65536;
  localparam int unsigned TICK_ENTRIES = 2048;
  localparam int unsigned ACCOUNTS = 4096;
  localparam int unsigned GROUPS = 1024;
  localparam int unsigned FIRMS = 256;
  localparam int unsigned SLOTS = 131072;
  localparam int unsigned VENUE_CREDITS = 32;
  localparam int unsigned CANCEL_RESERVE = 4;
  localparam int unsigned REPORT_MIN_AGE = 24;
  localparam int unsigned INDEX_BUCKET_BITS = 14;
  localparam int unsigned INDEX_WAYS = 8;
  localparam int unsigned POSITION_BUCKET_BITS = 15;
  localparam int unsigned POSITION_WAYS = 4;

  // RECORD TYPES
  localparam logic [7:0] TYPE_NEW = 8'h01;
  localparam logic [7:0] TYPE_CANCEL = 8'h02;
  localparam logic [7:0] TYPE_REPLACE = 8'h03;
  localparam logic [7:0] TYPE_ACK = 8'h21;
  localparam logic [7:0] TYPE_REPLACE_ACK = 8'h22;
  localparam logic [7:0] TYPE_REPLACE_REJECT = 8'h23;
  localparam logic [7:0] TYPE_FILL = 8'h24;
  localparam logic [7:0] TYPE_CANCELED = 8'h25;
  localparam logic [7:0] TYPE_REJECTED = 8'h26;
  localparam logic [7:0] TYPE_CANCEL_REJECT = 8'h27;
  localparam logic [7:0] TYPE_VENUE_NEW = 8'h41;
  localparam logic [7:0] TYPE_VENUE_CANCEL = 8'h42;
  localparam logic [7:0] TYPE_VENUE_REPLACE = 8'h43;
  localparam logic [7:0] TYPE_MASS_CANCEL = 8'h61;
  localparam logic [7:0] TYPE_QUERY = 8'h62;
  localparam logic [7:0] TYPE_RESPONSE = 8'h81;

  // REJECT REASONS
  localparam logic [7:0] REASON_ACCEPTED = 8'd0;
  localparam logic [7:0] REASON_MALFORMED = 8'd1;
  localparam logic [7:0] REASON_GATE_CLOSED = 8'd2;
  localparam logic [7:0] REASON_SESSION = 8'd3;
  localparam logic [7:0] REASON_KILL = 8'd4;
  localparam logic [7:0] REASON_INSTRUMENT_STATE = 8'd5;
  localparam logic [7:0] REASON_VENUE_NOT_ALLOWED = 8'd6;
  localparam logic [7:0] REASON_VENUE_DOWN = 8'd7;
  localparam logic [7:0] REASON_DUPLICATE = 8'd8;
  localparam logic [7:0] REASON_UNKNOWN = 8'd9;
  localparam logic [7:0] REASON_CANCEL_PENDING = 8'd10;
  localparam logic [7:0] REASON_REPLACE_PENDING = 8'd11;
  localparam logic [7:0] REASON_LOT = 8'd12;
  localparam logic [7:0] REASON_QUANTITY = 8'd13;
  localparam logic [7:0] REASON_TICK = 8'd14;
  localparam logic [7:0] REASON_COLLAR = 8'd15;
  localparam logic [7:0] REASON_STALE = 8'd16;
  localparam logic [7:0] REASON_OVERFLOW = 8'd17;
  localparam logic [7:0] REASON_ORDER_NOTIONAL = 8'd18;
  localparam logic [7:0] REASON_RATE = 8'd19;
  localparam logic [7:0] REASON_POSITION = 8'd20;
  localparam logic [7:0] REASON_ACCOUNT_OPEN = 8'd21;
  localparam logic [7:0] REASON_GROUP_OPEN = 8'd22;
  localparam logic [7:0] REASON_FIRM_OPEN = 8'd23;
  localparam logic [7:0] REASON_POSITION_FULL = 8'd24;
  localparam logic [7:0] REASON_INDEX_FULL = 8'd25;
  localparam logic [7:0] REASON_TABLE_FULL = 8'd26;
  localparam logic [7:0] REASON_VENUE_BUSY = 8'd27;
  localparam logic [7:0] REASON_FAIL_CLOSED = 8'd28;
  localparam int unsigned REASON_LAST = 28;

  // REPORT AND STEP OUTCOMES
  localparam logic [7:0] OUTCOME_APPLIED = 8'h00;
  localparam logic [7:0] OUTCOME_MALFORMED = 8'h01;
  localparam logic [7:0] OUTCOME_NO_ORDER = 8'h40;
  localparam logic [7:0] OUTCOME_OLD_EPOCH = 8'h41;
  localparam logic [7:0] OUTCOME_MISMATCH = 8'h42;
  localparam logic [7:0] OUTCOME_NOT_PENDING = 8'h43;
  localparam logic [7:0] OUTCOME_OVERFILL = 8'h44;
  localparam logic [7:0] OUTCOME_STEP_IGNORED = 8'h45;

  // AUDIT SOURCES
  localparam logic [4:0] SOURCE_REPORT_BASE = 5'd8;
  localparam logic [4:0] SOURCE_MASS_CANCEL = 5'd16;
  localparam logic [4:0] SOURCE_QUERY = 5'd17;

  // TRADING STATES
  localparam logic [1:0] STATE_CLOSED = 2'd0;
  localparam logic [1:0] STATE_OPEN = 2'd1;
  localparam logic [1:0] STATE_HALTED = 2'd2;

  // KILL LEVELS
  localparam logic [1:0] KILL_GLOBAL = 2'd0;
  localparam logic [1:0] KILL_FIRM = 2'd1;
  localparam logic [1:0] KILL_GROUP = 2'd2;
  localparam logic [1:0] KILL_ACCOUNT = 2'd3;

  // ARITHMETIC BOUNDS
  localparam int unsigned WIDE = 192;
  typedef logic [WIDE-1:0] wide_t;
  localparam wide_t LIMIT_SCALE = wide_t'(100000);
  localparam wide_t OVERFLOW_BOUND = {64'd0, {128{1'b1}}} * LIMIT_SCALE;
  localparam logic [127:0] OPEN_MAX = {128{1'b1}};

  // WIRE LAYOUTS
  typedef struct packed {
    logic [3:0]  reserved_63;
    logic [11:0] account;
    logic [15:0] instrument;
    logic [4:0]  reserved_31;
    logic [2:0]  venue;
    logic [4:0]  reserved_23;
    logic [2:0]  session;
    logic [6:0]  reserved_15;
    logic        side;
    logic [7:0]  kind;
  } header_t;

  typedef struct packed {
    logic [15:0] epoch;
    logic [15:0] generation;
    logic [14:0] zero;
    logic [16:0] slot;
  } handle_t;

  typedef struct packed {
    logic [8:0]  zero;
    logic [15:0] generation;
    logic [16:0] slot;
    logic        bank;
    logic [4:0]  source;
    logic [7:0]  outcome;
    logic [7:0]  kind;
  } audit_info_t;

  typedef struct packed {
    audit_info_t info;
    logic [63:0] ptp;
    logic [63:0] cycle;
    logic [63:0] sequence_number;
  } audit_record_t;

  typedef logic [7:0][63:0] record_t;

  // Beats as assembled at an ingress port. A record that ended early has
  // zeros in its missing beats.
  typedef struct {
    record_t beats;
    int unsigned count;
    bit tlast_on_last;
  } ingress_record_t;

  // CONFIGURATION ENTRIES
  typedef struct packed {
    logic [7:0]        tick_table;
    logic [1:0]        trading_state;
    logic [7:0]        venue_mask;
    logic signed [4:0] exponent;
    logic [31:0]       multiplier;
    logic [39:0]       max_quantity;
    logic [63:0]       lot_inverse;
    logic [63:0]       lot_bound;
    logic [5:0]        lot_shift;
    logic [15:0]       collar_bp;
    logic [31:0]       stale_threshold;
    logic [63:0]       collar_min_width;
    logic [63:0]       m9;
  } instrument_t;

  typedef struct packed {
    logic signed [63:0] floor;
    logic [63:0]        inverse;
    logic [63:0]        bound;
    logic [5:0]         shift;
  } tick_band_t;

  typedef struct packed {
    logic [9:0]  group;
    logic [7:0]  firm;
    logic [7:0]  session_mask;
    logic        cancel_on_disconnect;
    logic [39:0] max_quantity;
    logic [95:0] max_notional;
    logic [95:0] open_limit;
    logic [63:0] long_limit;
    logic [63:0] short_limit;
    logic [31:0] rate_interval;
    logic [15:0] rate_burst;
  } account_t;

  typedef struct packed {
    logic [39:0] max_quantity;
    logic [95:0] max_notional;
    logic [95:0] open_limit;
  } level_t;

  typedef logic [7:0][63:0] words8_t;
  typedef logic [15:0][63:0] words16_t;

  // ENTRY DECODE
  function automatic logic [63:0] power_of_ten(input int unsigned exponent);
    logic [63:0] value = 64'd1;
    for (int unsigned i = 0; i < exponent; i++) value = value * 64'd10;
    return value;
  endfunction

  function automatic bit exponent_valid(input logic [4:0] exponent);
    return $signed(exponent) >= -9 && $signed(exponent) <= 0;
  endfunction

  function automatic instrument_t instrument_decode(input words8_t words);
    instrument_t entry;
    entry.tick_table = words[0][7:0];
    entry.trading_state = words[0][9:8];
    entry.venue_mask = words[0][23:16];
    entry.exponent = words[0][28:24];
    entry.multiplier = words[0][63:32];
    entry.max_quantity = words[1][39:0];
    entry.lot_inverse = words[2];
    entry.lot_bound = words[3];
    entry.lot_shift = words[4][5:0];
    entry.collar_bp = words[4][31:16];
    entry.stale_threshold = words[4][63:32];
    entry.collar_min_width = words[5];
    entry.m9 = 64'd0;
    if (exponent_valid(words[0][28:24])) begin
      entry.m9 = 64'(entry.multiplier) * power_of_ten(32'($signed(entry.exponent) + 9));
    end
    return entry;
  endfunction

  function automatic tick_band_t tick_band_decode(input words8_t words);
    tick_band_t entry;
    entry.floor   = words[0];
    entry.inverse = words[1];
    entry.bound   = words[2];
    entry.shift   = words[3][5:0];
    return entry;
  endfunction

  function automatic account_t account_decode(input words16_t words);
    account_t entry;
    entry.group = words[0][9:0];
    entry.firm = words[0][23:16];
    entry.session_mask = words[0][31:24];
    entry.cancel_on_disconnect = words[0][32];
    entry.max_quantity = words[1][39:0];
    entry.max_notional = {words[3][31:0], words[2]};
    entry.open_limit = {words[5][31:0], words[4]};
    entry.long_limit = words[6];
    entry.short_limit = words[7];
    entry.rate_interval = words[8][31:0];
    entry.rate_burst = words[8][47:32];
    return entry;
  endfunction

  function automatic level_t level_decode(input words8_t words);
    level_t entry;
    entry.max_quantity = words[0][39:0];
    entry.max_notional = {words[2][31:0], words[1]};
    entry.open_limit   = {words[4][31:0], words[3]};
    return entry;
  endfunction

  // READBACK MASKS
  function automatic words8_t instrument_readback(input words8_t words);
    words8_t value = '0;
    value[0] = words[0] & 64'hFFFF_FFFF_1FFF_03FF;
    value[1] = words[1] & 64'h0000_00FF_FFFF_FFFF;
    value[2] = words[2];
    value[3] = words[3];
    value[4] = words[4] & 64'hFFFF_FFFF_FFFF_003F;
    value[5] = words[5];
    return value;
  endfunction

  function automatic words8_t tick_band_readback(input words8_t words);
    words8_t value = '0;
    value[0] = words[0];
    value[1] = words[1];
    value[2] = words[2];
    value[3] = words[3] & 64'h3F;
    return value;
  endfunction

  function automatic words16_t account_readback(input words16_t words);
    words16_t value = '0;
    value[0] = words[0] & 64'h0000_0001_FFFF_03FF;
    value[1] = words[1] & 64'h0000_00FF_FFFF_FFFF;
    value[2] = words[2];
    value[3] = words[3] & 64'hFFFF_FFFF;
    value[4] = words[4];
    value[5] = words[5] & 64'hFFFF_FFFF;
    value[6] = words[6];
    value[7] = words[7];
    value[8] = words[8] & 64'h0000_FFFF_FFFF_FFFF;
    return value;
  endfunction

  function automatic words8_t level_readback(input words8_t words);
    words8_t value = '0;
    value[0] = words[0] & 64'h0000_00FF_FFFF_FFFF;
    value[1] = words[1];
    value[2] = words[2] & 64'hFFFF_FFFF;
    value[3] = words[3];
    value[4] = words[4] & 64'hFFFF_FFFF;
    return value;
  endfunction

  // EXACT ARITHMETIC
  function automatic logic [63:0] magnitude(input logic [63:0] value);
    return value[63] ? (~value + 64'd1) : value;
  endfunction

  function automatic wide_t notional(input logic [63:0] price, input logic [63:0] quantity,
                                     input logic [63:0] m9);
    return wide_t'(magnitude(price)) * wide_t'(quantity) * wide_t'(m9);
  endfunction

  function automatic wide_t limit_scaled(input logic [95:0] limit);
    return wide_t'(limit) * LIMIT_SCALE;
  endfunction

  function automatic bit divisible(input logic [63:0] value, input logic [5:0] shift,
                                   input logic [63:0] inverse, input logic [63:0] bound);
    logic [63:0] low_mask;
    logic [63:0] product;
    low_mask = (64'd1 << shift) - 64'd1;
    if ((value & low_mask) != 64'd0) return 1'b0;
    product = (value >> shift) * inverse;
    return product <= bound;
  endfunction

  function automatic logic [127:0] open_add(input logic [127:0] open, input wide_t amount);
    wide_t sum = wide_t'(open) + amount;
    return (sum > wide_t'(OPEN_MAX)) ? OPEN_MAX : sum[127:0];
  endfunction

  function automatic logic [127:0] open_sub(input logic [127:0] open, input wide_t amount);
    return (amount >= wide_t'(open)) ? 128'd0 : (open - amount[127:0]);
  endfunction

  // CRC-32C, reflected
  function automatic logic [31:0] crc32c(input logic [7:0] bytes[], input int unsigned length);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < length; i++) begin
      crc = crc ^ {24'd0, bytes[i]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  function automatic logic [31:0] index_hash(input logic [2:0] session,
                                             input logic [63:0] client_id);
    logic [7:0] bytes[] = new[9];
    bytes[0] = {5'd0, session};
    for (int i = 0; i < 8; i++) bytes[i+1] = client_id[8*i+:8];
    return crc32c(bytes, 9);
  endfunction

  function automatic logic [31:0] position_hash(input logic [11:0] account,
                                                input logic [15:0] instrument);
    logic [7:0] bytes[] = new[4];
    bytes[0] = account[7:0];
    bytes[1] = {4'd0, account[11:8]};
    bytes[2] = instrument[7:0];
    bytes[3] = instrument[15:8];
    return crc32c(bytes, 4);
  endfunction

  // RECORD BUILDERS
  function automatic logic [63:0] header_word(
      input logic [7:0] kind, input logic side, input logic [2:0] session, input logic [2:0] venue,
      input logic [15:0] instrument, input logic [11:0] account);
    header_t header = '0;
    header.kind = kind;
    header.side = side;
    header.session = session;
    header.venue = venue;
    header.instrument = instrument;
    header.account = account;
    return header;
  endfunction

  function automatic logic [63:0] handle_word(
      input logic [16:0] slot, input logic [15:0] generation, input logic [15:0] epoch);
    handle_t handle = '0;
    handle.slot = slot;
    handle.generation = generation;
    handle.epoch = epoch;
    return handle;
  endfunction

  function automatic ingress_record_t full_record(input record_t beats);
    ingress_record_t record;
    record.beats = beats;
    record.count = 8;
    record.tlast_on_last = 1'b1;
    return record;
  endfunction

  function automatic ingress_record_t strategy_record(
      input logic [7:0] kind, input logic side, input logic [2:0] venue,
      input logic [15:0] instrument, input logic [11:0] account, input logic [63:0] client_id,
      input logic [63:0] price, input logic [39:0] quantity, input logic [63:0] tag);
    record_t beats = '0;
    beats[0] = header_word(kind, side, 3'd0, venue, instrument, account);
    beats[1] = client_id;
    beats[2] = price;
    beats[3] = {24'd0, quantity};
    beats[4] = tag;
    return full_record(beats);
  endfunction

  function automatic ingress_record_t report_record(
      input logic [7:0] kind, input logic [15:0] instrument, input logic [11:0] account,
      input logic [63:0] handle, input logic [63:0] fill_price, input logic [39:0] fill_quantity,
      input logic [63:0] execution_id);
    record_t beats = '0;
    beats[0] = header_word(kind, 1'b0, 3'd0, 3'd0, instrument, account);
    beats[1] = handle;
    beats[2] = fill_price;
    beats[3] = {24'd0, fill_quantity};
    beats[4] = execution_id;
    return full_record(beats);
  endfunction

  function automatic string record_string(input record_t beats);
    string text = "";
    for (int i = 0; i < 8; i++) text = {text, $sformatf(" %016h", beats[i])};
    return text;
  endfunction

endpackage
