// Brings a view up to date with one decided view of an older transaction.
module wptr_position_merge
  import wptr_pkg::*;
  import wptr_position_pkg::*;
(
    input  position_place_t  place,
    input  position_view_t   view_in,
    input  position_commit_t commit,
    output position_view_t   view_out
);

  always_comb begin
    view_out = view_in;

    if (commit.valid && commit.place.key == place.key) begin
      view_out.entry = commit.view.entry;
    end

    for (int choice = 0; choice < CHOICES; choice++) begin
      if (commit.valid && word_address(
              commit.place.buckets[choice]
          ) == word_address(
              place.buckets[choice]
          )) begin
        view_out.valid_words[choice] = commit.view.valid_words[choice];
      end
    end

    if (commit.valid && commit.place.key.account == place.key.account) begin
      view_out.account_open = commit.view.account_open;
    end
    if (commit.valid && commit.place.group == place.group) begin
      view_out.group_open = commit.view.group_open;
    end
    if (commit.valid && commit.place.firm == place.firm) begin
      view_out.firm_open = commit.view.firm_open;
    end
  end

endmodule
