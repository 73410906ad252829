// Assertions for wptr_account.
module wptr_account_checker
  import wptr_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input txn_t          sequencer_account_txn_s1,
    input level_select_t decision_account_level_select_s7,
    input kill_command_t csr_account_kill,
    input logic          decision_account_kill_lookup_valid_s20,
    input logic          account_decision_kill_s21,
    input load_write_t   bank_load_write,
    input load_read_t    bank_load_read,
    input logic          account_read_valid_s2,
    input logic          account_read_bank_s2,
    input logic          level_read_valid_s8,
    input logic          level_read_bank_s8,
    input logic          loader_valid_l2,
    input logic          loader_bank_l2,
    input load_table_e   loader_table_l2,
    input logic          kill_global_q
);

  logic load_write_here;
  logic load_read_here;

  assign load_write_here = bank_load_write.valid &&
      (bank_load_write.table_id == TABLE_ACCOUNT || bank_load_write.table_id == TABLE_GROUP ||
       bank_load_write.table_id == TABLE_FIRM);
  assign load_read_here = bank_load_read.valid &&
      (bank_load_read.table_id == TABLE_ACCOUNT || bank_load_read.table_id == TABLE_GROUP ||
       bank_load_read.table_id == TABLE_FIRM);

  // LOADER AND PIPELINE BANKS
  assert property (@(posedge clk) disable iff (!rst_n)
      load_write_here && sequencer_account_txn_s1.valid |->
      bank_load_write.bank != sequencer_account_txn_s1.bank)
  else $error("load write to bank %0d read in stage 1", bank_load_write.bank);

  assert property (@(posedge clk) disable iff (!rst_n)
      load_write_here && decision_account_level_select_s7.valid |->
      bank_load_write.bank != decision_account_level_select_s7.bank)
  else $error("load write to bank %0d read in stage 7", bank_load_write.bank);

  assert property (@(posedge clk) disable iff (!rst_n)
      load_read_here && sequencer_account_txn_s1.valid |->
      bank_load_read.bank != sequencer_account_txn_s1.bank)
  else $error("load read of bank %0d read in stage 1", bank_load_read.bank);

  assert property (@(posedge clk) disable iff (!rst_n) !(load_write_here && load_read_here))
  else $error("load write and load read in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      account_read_valid_s2 && loader_valid_l2 && loader_table_l2 == TABLE_ACCOUNT |->
      account_read_bank_s2 != loader_bank_l2)
  else $error("loader and pipeline meet on account bank %0d", loader_bank_l2);

  assert property (@(posedge clk) disable iff (!rst_n)
      level_read_valid_s8 && loader_valid_l2 &&
      (loader_table_l2 == TABLE_GROUP || loader_table_l2 == TABLE_FIRM) |->
      level_read_bank_s8 != loader_bank_l2)
  else $error("loader and pipeline meet on level bank %0d", loader_bank_l2);

  // LOADED INDICES
  assert property (@(posedge clk) disable iff (!rst_n)
      load_write_here && bank_load_write.table_id == TABLE_ACCOUNT |->
      bank_load_write.index < 16'(ACCOUNTS))
  else $error("account index %0d out of range", bank_load_write.index);

  assert property (@(posedge clk) disable iff (!rst_n)
      load_write_here && bank_load_write.table_id == TABLE_GROUP |->
      bank_load_write.index < 16'(GROUPS))
  else $error("group index %0d out of range", bank_load_write.index);

  assert property (@(posedge clk) disable iff (!rst_n)
      load_write_here && bank_load_write.table_id == TABLE_FIRM |->
      bank_load_write.index < 16'(FIRMS))
  else $error("firm index %0d out of range", bank_load_write.index);

  // KILL
  assert property (@(posedge clk) disable iff (!rst_n) csr_account_kill.valid |-> !$isunknown(
      {csr_account_kill.level, csr_account_kill.index, csr_account_kill.value}
  ))
  else $error("kill command unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      csr_account_kill.valid && csr_account_kill.level == KILL_GLOBAL |=>
      kill_global_q == $past(
      csr_account_kill.value
  ))
  else $error("global kill not applied in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      decision_account_kill_lookup_valid_s20 && kill_global_q |=> account_decision_kill_s21)
  else $error("global kill missed by a lookup");

  assert property (@(posedge clk) disable iff (!rst_n)
      !decision_account_kill_lookup_valid_s20 |=> !account_decision_kill_s21)
  else $error("kill result without a lookup");

endmodule

bind wptr_account wptr_account_checker u_wptr_account_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sequencer_account_txn_s1(sequencer_account_txn_s1),
    .decision_account_level_select_s7(decision_account_level_select_s7),
    .csr_account_kill(csr_account_kill),
    .decision_account_kill_lookup_valid_s20(decision_account_kill_lookup_valid_s20),
    .account_decision_kill_s21(account_decision_kill_s21),
    .bank_load_write(bank_load_write),
    .bank_load_read(bank_load_read),
    .account_read_valid_s2(stage_valid[2]),
    .account_read_bank_s2(account_read_s2.bank),
    .level_read_valid_s8(level_valid[8]),
    .level_read_bank_s8(level_read_s8.bank),
    .loader_valid_l2(loader_valid_l2),
    .loader_bank_l2(loader_op_l2.bank),
    .loader_table_l2(loader_op_l2.table_id),
    .kill_global_q(kill_global_q)
);
