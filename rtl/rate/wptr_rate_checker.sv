// Assertions for wptr_rate.
module wptr_rate_checker
  import wptr_pkg::*;
  import wptr_rate_pkg::*;
#(
    localparam int unsigned INIT_ADDRESS_W = $clog2(INIT_SWEEP_CYCLES)
) (
    input logic clk,
    input logic rst_n,
    input logic init_active,
    input logic [INIT_ADDRESS_W-1:0] init_address,
    input logic [STAGE_COMMIT:STAGE_TXN] stage_checked,
    input session_params_t session_params_csr,
    input session_params_t session_params_applied,
    input vote_t rate_decision_vote_s21,
    input logic session_commit_s22,
    input session_t session_key_s22,
    input tat_t session_tat_s22,
    input tat_t session_tat_stored,  // entry of session_key_s22
    input cycle_t session_cycle_s20,
    input interval_t session_interval_s20,
    input logic account_commit_s22,
    input account_t account_key_s22,
    input tat_t account_tat_s22,
    input cycle_t account_cycle_s20,
    input interval_t account_interval_s20
);

  localparam int unsigned COMMIT_DISTANCE = STAGE_COMMIT - STAGE_D1;
  localparam int unsigned SETTLE_CYCLES = SESSION_WRITE_DELAY + 1;

  function automatic tat_t advanced(tat_t tat, cycle_t cycle, interval_t interval);
    return ((tat >= cycle) ? tat : cycle) + tat_t'(interval);
  endfunction

  // SERIAL COPY OF THE ACCOUNT BUCKETS
  // Every commit must equal one serial step from the previous commit.
  tat_t account_shadow[ACCOUNTS];

  always_ff @(posedge clk) begin
    if (init_active) begin
      account_shadow[init_address] <= '0;
    end else if (account_commit_s22) begin
      account_shadow[account_key_s22] <= account_tat_s22;
    end
  end

  // CYCLES SINCE RESET
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic [SETTLE_W-1:0] settle_count_q;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (!settled) begin
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  assign settled = settle_count_q == SETTLE_W'(SETTLE_CYCLES);

  // VOTE
  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_checked[STAGE_D] |-> rate_decision_vote_s21 == '0)
  else $error("rate vote for a slot that is not a new order or replace");

  assert property (@(posedge clk) disable iff (!rst_n)
      rate_decision_vote_s21.if_ahead_rejected[REASON_RATE_LIMIT] |->
      rate_decision_vote_s21.if_ahead_commits[REASON_RATE_LIMIT])
  else $error("rate vote passes only if the slot ahead commits");

  // INIT SWEEP
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active |-> !stage_checked[STAGE_TXN] && !session_commit_s22 && !account_commit_s22)
  else $error("transaction or commit during the init sweep");

  // COMMITS
  assert property (@(posedge clk) disable iff (!rst_n)
      session_commit_s22 |-> session_tat_s22 == advanced(
      session_tat_stored,
      $past(
          session_cycle_s20, COMMIT_DISTANCE
      ),
      $past(
          session_interval_s20, COMMIT_DISTANCE)
  ))
  else
    $error(
        "session %0d TAT %0d is not one step from %0d",
        session_key_s22,
        session_tat_s22,
        session_tat_stored
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      account_commit_s22 |-> account_tat_s22 == advanced(
      account_shadow[account_key_s22],
      $past(
          account_cycle_s20, COMMIT_DISTANCE
      ),
      $past(
          account_interval_s20, COMMIT_DISTANCE)
  ))
  else
    $error(
        "account %0d TAT %0d is not one step from %0d",
        account_key_s22,
        account_tat_s22,
        account_shadow[account_key_s22]
    );

  // SEQUENCE POINT
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> session_params_applied == $past(
      session_params_csr, SESSION_WRITE_DELAY
  ))
  else $error("session rate parameters at stage 1 are not those of three cycles before");

endmodule

bind wptr_rate wptr_rate_checker u_wptr_rate_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .init_address(init_address),
    .stage_checked(stage_checked),
    .session_params_csr(session_params_csr),
    .session_params_applied(session_params_applied),
    .rate_decision_vote_s21(rate_decision_vote_s21),
    .session_commit_s22(session_commit_s22),
    .session_key_s22(session_key_s22),
    .session_tat_s22(session_tat_s22),
    .session_tat_stored(session_tat_q[session_key_s22]),
    .session_cycle_s20(u_session_bucket.cycle_s20),
    .session_interval_s20(u_session_bucket.interval_s20),
    .account_commit_s22(account_commit_s22),
    .account_key_s22(account_key_s22),
    .account_tat_s22(account_tat_s22),
    .account_cycle_s20(u_account_bucket.cycle_s20),
    .account_interval_s20(u_account_bucket.interval_s20)
);
