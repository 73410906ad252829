// Key match over both candidate buckets as read from the RAMs.
module wptr_position_lookup
  import wptr_pkg::*;
  import wptr_position_pkg::*;
(
    input  position_place_t                                  place,
    input  position_way_t   [CHOICES-1:0][POSITION_WAYS-1:0] ways,
    input  logic            [CHOICES-1:0][ VALID_WORD_W-1:0] valid_words,
    input  open_notional_t                                   account_open,
    input  open_notional_t                                   group_open,
    input  open_notional_t                                   firm_open,
    output logic            [CHOICES-1:0][POSITION_WAYS-1:0] way_matches,
    output position_view_t                                   view
);

  logic unused_levels;

  assign unused_levels = ^{place.group, place.firm};

  always_comb begin
    logic [POSITION_WAYS-1:0] slots;

    view = '0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      slots = bucket_slots(valid_words[choice], place.buckets[choice]);
      for (int way = 0; way < POSITION_WAYS; way++) begin
        way_matches[choice][way] = slots[way] && ways[choice][way].key == place.key;
        if (way_matches[choice][way]) begin
          view.entry.found = 1'b1;
          view.entry.choice = 1'(choice);
          view.entry.way = WAY_W'(way);
        end
      end
    end

    // One-hot select, so a missing entry reads as zero
    for (int choice = 0; choice < CHOICES; choice++) begin
      for (int way = 0; way < POSITION_WAYS; way++) begin
        view.entry.amounts |= way_matches[choice][way] ? ways[choice][way].amounts : '0;
      end
    end

    view.valid_words  = valid_words;
    view.account_open = account_open;
    view.group_open   = group_open;
    view.firm_open    = firm_open;
  end

endmodule
