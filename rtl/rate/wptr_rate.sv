// Session and account token buckets in virtual-scheduling form, voting on the rate limit.
module wptr_rate
  import wptr_pkg::*;
  import wptr_rate_pkg::*;
#(
    localparam int unsigned INIT_ADDRESS_W = $clog2(INIT_SWEEP_CYCLES)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    init_active,
    input  logic          [INIT_ADDRESS_W-1:0]                      init_address,
    input  txn_t                                                    sequencer_rate_txn_s1,
    input  account_attr_t                                           account_decision_attr_s7,
    input  logic          [STRATEGY_PORTS-1:0][RATE_INTERVAL_W-1:0] csr_rate_session_interval,
    input  logic          [STRATEGY_PORTS-1:0][   RATE_BURST_W-1:0] csr_rate_session_burst,
    input  logic                                                    csr_rate_write,
    output vote_t                                                   rate_decision_vote_s21,
    input  logic                                                    decision_rate_accept_s22
);

  // CHECKED SLOTS
  logic [STAGE_COMMIT:STAGE_TXN] stage_checked;
  logic [STAGE_COMMIT:STAGE_TXN+1] stage_checked_q;
  logic checked_s1;

  assign checked_s1 = sequencer_rate_txn_s1.valid && !sequencer_rate_txn_s1.malformed &&
      (sequencer_rate_txn_s1.record_type == TYPE_NEW_ORDER ||
       sequencer_rate_txn_s1.record_type == TYPE_REPLACE);

  assign stage_checked = {stage_checked_q, checked_s1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_checked_q <= '0;
    end else begin
      stage_checked_q <= stage_checked[STAGE_COMMIT-1:STAGE_TXN];
    end
  end

  // SESSION PARAMETERS
  // The CSR shows a written value in its write cycle c, and slots sequenced
  // from c + 2 on must see it. Stage 1 is one cycle after sequencing, so the
  // values pass three registers, each loaded one cycle after the one before.
  session_params_t session_params_csr;
  session_params_t session_params_q[SESSION_WRITE_DELAY];
  logic [SESSION_WRITE_DELAY-2:0] session_write_q;
  session_params_t session_params_applied;

  for (genvar session = 0; session < STRATEGY_PORTS; session++) begin : g_session_csr
    assign session_params_csr[session] = '{
            interval: csr_rate_session_interval[session],
            burst: csr_rate_session_burst[session]
        };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_write_q <= '0;
      for (int step = 0; step < SESSION_WRITE_DELAY; step++) begin
        session_params_q[step] <= '0;
      end
    end else begin
      session_write_q[0] <= csr_rate_write;
      for (int step = 1; step < SESSION_WRITE_DELAY - 1; step++) begin
        session_write_q[step] <= session_write_q[step-1];
      end
      if (csr_rate_write) begin
        session_params_q[0] <= session_params_csr;
      end
      for (int step = 1; step < SESSION_WRITE_DELAY; step++) begin
        if (session_write_q[step-1]) begin
          session_params_q[step] <= session_params_q[step-1];
        end
      end
    end
  end

  assign session_params_applied = session_params_q[SESSION_WRITE_DELAY-1];

  // SLOT FIELDS
  rate_slot_t slot_stage[STAGE_TXN:STAGE_BASE];

  assign slot_stage[STAGE_TXN] = '{
          session: sequencer_rate_txn_s1.session,
          account: sequencer_rate_txn_s1.account,
          cycle: sequencer_rate_txn_s1.cycle,
          session_params: session_params_applied[sequencer_rate_txn_s1.session],
          account_params: '0
      };

  for (genvar stage = STAGE_TXN; stage < STAGE_BASE; stage++) begin : g_slot
    rate_slot_t slot_next;

    always_comb begin
      slot_next = slot_stage[stage];
      if (stage == STAGE_ATTR) begin
        slot_next.account_params = '{
            interval: account_decision_attr_s7.rate_interval,
            burst: account_decision_attr_s7.rate_burst
        };
      end
    end

    always_ff @(posedge clk) begin
      if (stage_checked[stage]) begin
        slot_stage[stage+1] <= slot_next;
      end
    end
  end

  // TOLERANCES AND BOUNDS
  interval_t session_interval_s18;
  late_t session_bound_s18;
  late_t session_after_s18;
  interval_t account_interval_s18;
  late_t account_bound_s18;
  late_t account_after_s18;

  wptr_rate_prepare u_session_prepare (
      .clk          (clk),
      .stage_checked(stage_checked[STAGE_PAIR-1:STAGE_PREPARE]),
      .interval_s14 (slot_stage[STAGE_PREPARE].session_params.interval),
      .burst_s14    (slot_stage[STAGE_PREPARE].session_params.burst),
      .cycle_s17    (slot_stage[STAGE_PAIR-1].cycle),
      .interval_s18 (session_interval_s18),
      .bound_s18    (session_bound_s18),
      .after_s18    (session_after_s18)
  );

  wptr_rate_prepare u_account_prepare (
      .clk          (clk),
      .stage_checked(stage_checked[STAGE_PAIR-1:STAGE_PREPARE]),
      .interval_s14 (slot_stage[STAGE_PREPARE].account_params.interval),
      .burst_s14    (slot_stage[STAGE_PREPARE].account_params.burst),
      .cycle_s17    (slot_stage[STAGE_PAIR-1].cycle),
      .interval_s18 (account_interval_s18),
      .bound_s18    (account_bound_s18),
      .after_s18    (account_after_s18)
  );

  // SESSION STATE
  logic session_commit_s22;
  session_t session_key_s22;
  tat_t session_tat_s22;
  tat_t session_tat_q[STRATEGY_PORTS];
  tat_t session_base_tat_s19;
  session_t session_s19;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int session = 0; session < STRATEGY_PORTS; session++) begin
        session_tat_q[session] <= '0;
      end
    end else if (session_commit_s22) begin
      session_tat_q[session_key_s22] <= session_tat_s22;
    end
  end

  assign session_s19 = slot_stage[STAGE_BASE].session;
  assign session_base_tat_s19 = (session_commit_s22 && session_key_s22 == session_s19) ?
      session_tat_s22 : session_tat_q[session_s19];

  // ACCOUNT STATE
  // The init sweep clears every TAT. A read presented in stage 16 misses the
  // commits of the six slots ahead. The two nearest are left to the buckets,
  // the commit in stage 22 is taken directly, and the three before it are
  // held in a buffer, all merged with the read data in stage 19.
  logic account_commit_s22;
  account_t account_key_s22;
  tat_t account_tat_s22;
  logic account_write_enable;
  account_t account_write_address;
  tat_t account_write_tat;
  tat_t account_read_tat_s19;
  logic [WRITE_BUFFER_DEPTH-1:0] account_write_valid_q;
  account_write_t account_write_buffer_q[WRITE_BUFFER_DEPTH];
  account_t account_s19;
  tat_t account_base_tat_s19;

  assign account_write_enable = init_active || account_commit_s22;
  assign account_write_address = init_active ? account_t'(init_address) : account_key_s22;
  assign account_write_tat = init_active ? '0 : account_tat_s22;

  wptr_ram_1r1w #(
      .DEPTH         (ACCOUNTS),
      .WIDTH         (TAT_W),
      .READ_LATENCY  (READ_LATENCY),
      .INPUT_REGISTER(1'b1)
  ) u_account_tat (
      .clk          (clk),
      .read_enable  (stage_checked[STAGE_READ]),
      .read_address (slot_stage[STAGE_READ].account),
      .read_data    (account_read_tat_s19),
      .write_enable (account_write_enable),
      .write_address(account_write_address),
      .write_data   (account_write_tat)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      account_write_valid_q <= '0;
    end else begin
      account_write_valid_q <= {account_write_valid_q[WRITE_BUFFER_DEPTH-2:0], account_commit_s22};
    end
  end

  always_ff @(posedge clk) begin
    if (account_commit_s22) begin
      account_write_buffer_q[0] <= '{account: account_key_s22, tat: account_tat_s22};
    end
    for (int entry = 1; entry < WRITE_BUFFER_DEPTH; entry++) begin
      if (account_write_valid_q[entry-1]) begin
        account_write_buffer_q[entry] <= account_write_buffer_q[entry-1];
      end
    end
  end

  assign account_s19 = slot_stage[STAGE_BASE].account;

  // Oldest first, so the newest write to the account wins
  always_comb begin
    account_base_tat_s19 = account_read_tat_s19;
    for (int entry = WRITE_BUFFER_DEPTH - 1; entry >= 0; entry--) begin
      if (account_write_valid_q[entry] &&
          account_write_buffer_q[entry].account == account_s19) begin
        account_base_tat_s19 = account_write_buffer_q[entry].tat;
      end
    end
    if (account_commit_s22 && account_key_s22 == account_s19) begin
      account_base_tat_s19 = account_tat_s22;
    end
  end

  // BUCKETS
  logic session_blocked_if_ahead_commits_s20;
  logic session_blocked_if_ahead_rejected_s20;
  logic account_blocked_if_ahead_commits_s20;
  logic account_blocked_if_ahead_rejected_s20;

  wptr_rate_bucket #(
      .KEY_W(SESSION_W)
  ) u_session_bucket (
      .clk                          (clk),
      .stage_checked                (stage_checked[STAGE_COMMIT:STAGE_PAIR]),
      .key_s18                      (slot_stage[STAGE_PAIR].session),
      .cycle_s18                    (slot_stage[STAGE_PAIR].cycle),
      .interval_s18                 (session_interval_s18),
      .bound_s18                    (session_bound_s18),
      .after_s18                    (session_after_s18),
      .base_tat_s19                 (session_base_tat_s19),
      .accept_s22                   (decision_rate_accept_s22),
      .blocked_if_ahead_commits_s20 (session_blocked_if_ahead_commits_s20),
      .blocked_if_ahead_rejected_s20(session_blocked_if_ahead_rejected_s20),
      .commit_s22                   (session_commit_s22),
      .key_s22                      (session_key_s22),
      .tat_s22                      (session_tat_s22)
  );

  wptr_rate_bucket #(
      .KEY_W(ACCOUNT_W)
  ) u_account_bucket (
      .clk                          (clk),
      .stage_checked                (stage_checked[STAGE_COMMIT:STAGE_PAIR]),
      .key_s18                      (slot_stage[STAGE_PAIR].account),
      .cycle_s18                    (slot_stage[STAGE_PAIR].cycle),
      .interval_s18                 (account_interval_s18),
      .bound_s18                    (account_bound_s18),
      .after_s18                    (account_after_s18),
      .base_tat_s19                 (account_base_tat_s19),
      .accept_s22                   (decision_rate_accept_s22),
      .blocked_if_ahead_commits_s20 (account_blocked_if_ahead_commits_s20),
      .blocked_if_ahead_rejected_s20(account_blocked_if_ahead_rejected_s20),
      .commit_s22                   (account_commit_s22),
      .key_s22                      (account_key_s22),
      .tat_s22                      (account_tat_s22)
  );

  // VOTE
  logic blocked_if_ahead_commits_s21;
  logic blocked_if_ahead_rejected_s21;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_if_ahead_commits_s21  <= 1'b0;
      blocked_if_ahead_rejected_s21 <= 1'b0;
    end else begin
      blocked_if_ahead_commits_s21 <= stage_checked[STAGE_D1] &&
          (session_blocked_if_ahead_commits_s20 || account_blocked_if_ahead_commits_s20);
      blocked_if_ahead_rejected_s21 <= stage_checked[STAGE_D1] &&
          (session_blocked_if_ahead_rejected_s20 || account_blocked_if_ahead_rejected_s20);
    end
  end

  always_comb begin
    rate_decision_vote_s21 = '0;
    rate_decision_vote_s21.if_ahead_commits[REASON_RATE_LIMIT] = blocked_if_ahead_commits_s21;
    rate_decision_vote_s21.if_ahead_rejected[REASON_RATE_LIMIT] = blocked_if_ahead_rejected_s21;
  end

  logic unused_inputs;

  assign unused_inputs = ^{sequencer_rate_txn_s1, account_decision_attr_s7};

  // STAGE MAP CHECKS
  if (STAGE_PAIR != STAGE_D1 - 2 || STAGE_BASE != STAGE_D1 - 1 || STAGE_READ >= STAGE_BASE ||
      STAGE_PREPARE <= STAGE_ATTR) begin : g_bad_stages
    $error("wptr_rate: stage map does not fit the bucket pipeline");
  end

endmodule
