// Both configuration banks as the host loaded them.
class wptr_model_config;

  instrument_t instruments[2][INSTRUMENTS];
  tick_band_t tick_bands[2][TICK_ENTRIES];
  account_t accounts[2][ACCOUNTS];
  level_t groups[2][GROUPS];
  level_t firms[2][FIRMS];

  // Raw words for readback
  words8_t instrument_words[2][int];
  words8_t tick_band_words[2][int];
  words16_t account_words[2][int];
  words8_t group_words[2][int];
  words8_t firm_words[2][int];

  // An entry with an exponent outside -9 to 0 is not written.
  function bit load_instrument(input bit bank, input int unsigned index, input words8_t words);
    if (!exponent_valid(words[0][28:24])) return 1'b0;
    instruments[bank][index] = instrument_decode(words);
    instrument_words[bank][index] = words;
    return 1'b1;
  endfunction

  function void load_tick_band(input bit bank, input int unsigned index, input words8_t words);
    tick_bands[bank][index] = tick_band_decode(words);
    tick_band_words[bank][index] = words;
  endfunction

  function void load_account(input bit bank, input int unsigned index, input words16_t words);
    accounts[bank][index] = account_decode(words);
    account_words[bank][index] = words;
  endfunction

  function void load_group(input bit bank, input int unsigned index, input words8_t words);
    groups[bank][index] = level_decode(words);
    group_words[bank][index] = words;
  endfunction

  function void load_firm(input bit bank, input int unsigned index, input words8_t words);
    firms[bank][index] = level_decode(words);
    firm_words[bank][index] = words;
  endfunction

  // READBACK
  function bit readback_instrument(input bit bank, input int unsigned index, output words8_t words);
    words = '0;
    if (!instrument_words[bank].exists(index)) return 1'b0;
    words = instrument_readback(instrument_words[bank][index]);
    return 1'b1;
  endfunction

  function bit readback_tick_band(input bit bank, input int unsigned index, output words8_t words);
    words = '0;
    if (!tick_band_words[bank].exists(index)) return 1'b0;
    words = tick_band_readback(tick_band_words[bank][index]);
    return 1'b1;
  endfunction

  function bit readback_account(input bit bank, input int unsigned index, output words16_t words);
    words = '0;
    if (!account_words[bank].exists(index)) return 1'b0;
    words = account_readback(account_words[bank][index]);
    return 1'b1;
  endfunction

  function bit readback_group(input bit bank, input int unsigned index, output words8_t words);
    words = '0;
    if (!group_words[bank].exists(index)) return 1'b0;
    words = level_readback(group_words[bank][index]);
    return 1'b1;
  endfunction

  function bit readback_firm(input bit bank, input int unsigned index, output words8_t words);
    words = '0;
    if (!firm_words[bank].exists(index)) return 1'b0;
    words = level_readback(firm_words[bank][index]);
    return 1'b1;
  endfunction

  // Tick band of a price: the highest band whose floor is at or below it.
  function bit tick_band_of(input bit bank, input logic [7:0] table_index,
                            input logic signed [63:0] price, output tick_band_t band);
    bit found = 1'b0;
    band = '0;
    for (int number = 0; number < 8; number++) begin
      tick_band_t candidate = tick_bands[bank][8*int'(table_index)+number];
      if (candidate.floor <= price) begin
        band  = candidate;
        found = 1'b1;
      end
    end
    return found;
  endfunction

endclass
