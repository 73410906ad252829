// One kind of token bucket from the comparison with the slot ahead to the commit.
module wptr_rate_bucket
  import wptr_pkg::*;
  import wptr_rate_pkg::*;
#(
    parameter int unsigned KEY_W = ACCOUNT_W
) (
    input logic clk,
    input logic [STAGE_COMMIT:STAGE_PAIR] stage_checked,
    input logic [KEY_W-1:0] key_s18,
    input cycle_t cycle_s18,
    input interval_t interval_s18,
    input late_t bound_s18,
    input late_t after_s18,
    input tat_t base_tat_s19,  // decisions up to stage 22
    input logic accept_s22,
    output logic blocked_if_ahead_commits_s20,
    output logic blocked_if_ahead_rejected_s20,
    output logic commit_s22,
    output logic [KEY_W-1:0] key_s22,
    output tat_t tat_s22
);

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [RATE_INTERVAL_W:0] interval_pair_t;

  // FIRST PAIR STEP
  // The slot ahead sits one stage further on, so stage 19 holds it while
  // this slot is in stage 18.
  key_t key_s19;
  cycle_t cycle_s19;
  interval_t interval_s19;
  late_t bound_s19;
  late_t after_s19;
  logic same_key_s19;
  logic ahead_fits_s19;  // ahead's cycle + interval within this bound
  wide_t bound_less_ahead_s19;
  wide_t cycle_less_ahead_s19;
  tat_t after_pair_s19;  // ahead's cycle + both intervals
  interval_pair_t interval_pair_s19;

  always_ff @(posedge clk) begin
    if (stage_checked[18]) begin
      key_s19 <= key_s18;
      cycle_s19 <= cycle_s18;
      interval_s19 <= interval_s18;
      bound_s19 <= bound_s18;
      after_s19 <= after_s18;
      same_key_s19 <= stage_checked[19] && key_s19 == key_s18;
      ahead_fits_s19 <= (after_s19 <= bound_s18);
      bound_less_ahead_s19 <= wide_t'(bound_s18) - wide_t'(interval_s19);
      cycle_less_ahead_s19 <= wide_t'(cycle_s18) - wide_t'(interval_s19);
      after_pair_s19 <= tat_t'(after_s19) + tat_t'(interval_s18);
      interval_pair_s19 <= interval_pair_t'(interval_s19) + interval_pair_t'(interval_s18);
    end
  end

  // SECOND PAIR STEP
  // If the slot ahead commits first, this slot's new TAT is TAT plus both
  // intervals when TAT reaches max(t ahead, t - I ahead), and otherwise
  // max(t ahead + I ahead, t) + I. Both values are formed here so that D-1
  // has one add and one compare after the forwarded TAT.
  key_t key_s20;
  key_t key_s21;
  cycle_t cycle_s20;
  interval_t interval_s20;
  late_t bound_s20;
  tat_t after_s20;
  logic same_key_s20;
  logic ahead_fits_s20;
  wide_t bound_less_ahead_s20;
  tat_t threshold_s20;
  tat_t after_pair_s20;
  interval_pair_t interval_pair_s20;
  logic near_key_s20;  // slot two ahead, now in stage 22, has this key
  tat_t base_tat_s20;
  logic ahead_first;

  assign ahead_first = wide_t'(cycle_s20) >= cycle_less_ahead_s19;

  always_ff @(posedge clk) begin
    if (stage_checked[19]) begin
      key_s20 <= key_s19;
      cycle_s20 <= cycle_s19;
      interval_s20 <= interval_s19;
      bound_s20 <= bound_s19;
      after_s20 <= tat_t'(after_s19);
      same_key_s20 <= same_key_s19;
      ahead_fits_s20 <= ahead_fits_s19;
      bound_less_ahead_s20 <= bound_less_ahead_s19;
      threshold_s20 <= ahead_first ? cycle_s20 : tat_t'(cycle_less_ahead_s19);
      after_pair_s20 <= ahead_first ? after_pair_s19 : tat_t'(after_s19);
      interval_pair_s20 <= interval_pair_s19;
      near_key_s20 <= stage_checked[21] && key_s21 == key_s19;
      base_tat_s20 <= base_tat_s19;
    end
  end

  // D-1
  // The slot two ahead was decided last cycle and its accept arrives now.
  tat_t  tat_s20;
  wide_t tat_wide_s20;
  logic  conforms_if_ahead_rejected;
  logic  conforms_if_ahead_commits;
  tat_t  tat_if_ahead_rejected;
  tat_t  tat_if_ahead_commits;

  assign tat_s20 = (stage_checked[22] && accept_s22 && near_key_s20) ? tat_s22 : base_tat_s20;
  assign tat_wide_s20 = wide_t'(tat_s20);

  assign conforms_if_ahead_rejected = interval_s20 == '0 || late_t'(tat_s20) <= bound_s20;
  assign conforms_if_ahead_commits = same_key_s20 ?
      (interval_s20 == '0 || (tat_wide_s20 <= bound_less_ahead_s20 && ahead_fits_s20)) :
      conforms_if_ahead_rejected;

  assign tat_if_ahead_rejected = (tat_s20 >= cycle_s20) ? tat_s20 + tat_t'(interval_s20) :
      after_s20;
  assign tat_if_ahead_commits = !same_key_s20 ? tat_if_ahead_rejected :
      (tat_s20 >= threshold_s20) ? tat_s20 + tat_t'(interval_pair_s20) : after_pair_s20;

  assign blocked_if_ahead_commits_s20 = !conforms_if_ahead_commits;
  assign blocked_if_ahead_rejected_s20 = !conforms_if_ahead_rejected;

  tat_t tat_if_ahead_commits_s21;
  tat_t tat_if_ahead_rejected_s21;

  always_ff @(posedge clk) begin
    if (stage_checked[20]) begin
      key_s21 <= key_s20;
      tat_if_ahead_commits_s21 <= tat_if_ahead_commits;
      tat_if_ahead_rejected_s21 <= tat_if_ahead_rejected;
    end
  end

  // D
  always_ff @(posedge clk) begin
    if (stage_checked[21]) begin
      key_s22 <= key_s21;
      tat_s22 <= accept_s22 ? tat_if_ahead_commits_s21 : tat_if_ahead_rejected_s21;
    end
  end

  // COMMIT
  assign commit_s22 = stage_checked[22] && accept_s22;

endmodule
