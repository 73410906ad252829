// HOST MASS CANCEL
task automatic wait_mass_cancel_idle(input int unsigned limit);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int unsigned polls = 0;
  do begin
    u_host.read_ok(REG_MASS_CANCEL_STATUS, status);
    polls++;
    if (polls > limit) $fatal(1, "mass cancel still busy at cycle %0d", cycle_now);
  end while (status[1:0] != 2'b00);
endtask

// Venues accept every cancel, so a walk leaves nothing live
task automatic accept_all_cancels();
  /*verilator no_inline_task*/
  g_venue[0].u_venue.cancel_reject_percent = 0;
  g_venue[1].u_venue.cancel_reject_percent = 0;
  g_venue[2].u_venue.cancel_reject_percent = 0;
  g_venue[3].u_venue.cancel_reject_percent = 0;
  g_venue[4].u_venue.cancel_reject_percent = 0;
  g_venue[5].u_venue.cancel_reject_percent = 0;
  g_venue[6].u_venue.cancel_reject_percent = 0;
  g_venue[7].u_venue.cancel_reject_percent = 0;
endtask

// Host commands on a loaded session, one refused while the first runs
task automatic test_mass_cancel_host();
  /*verilator no_inline_task*/
  logic [31:0] status;
  logic [1:0] response;
  int unsigned remaining;

  accept_all_cancels();
  u_host.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  fork
    g_strategy[0].u_strategy.traffic_new(40);
    g_strategy[2].u_strategy.traffic_new(40);
  join
  wait_cycles(400);

  // Session 0, every account
  u_host.write_ok(REG_MASS_CANCEL, 32'd0);
  u_host.read_ok(REG_MASS_CANCEL_STATUS, status);
  if (status[1:0] != 2'b11) $fatal(1, "MASS_CANCEL_STATUS %08h right after the write", status);
  u_host.read_ok(REG_STATUS, status);
  if (!status[STATUS_MASS_CANCEL_BUSY]) $fatal(1, "STATUS %08h without busy", status);
  u_host.write(REG_MASS_CANCEL, 32'd0, response);
  if (response != 2'b10) $fatal(1, "second MASS_CANCEL answered %0d", response);
  wait_mass_cancel_idle(2000);
  u_host.read_ok(REG_IRQ_STATUS, status);
  if (!status[2]) $fatal(1, "IRQ_STATUS %08h without mass cancel done", status);
  wait_cycles(200);
  remaining = scoreboard.model.walk_remaining();
  if (remaining != 0) $fatal(1, "%0d orders of session 0 left uncancelled", remaining);

  // Session 2, one account
  u_host.write_ok(REG_MASS_CANCEL, {4'd0, 12'd3, 6'd0, 1'b0, 1'b1, 5'd0, 3'd2});
  wait_mass_cancel_idle(2000);
  wait_cycles(200);
  remaining = scoreboard.model.walk_remaining();
  if (remaining != 0) $fatal(1, "%0d orders of session 2, account 3 left uncancelled", remaining);
  note("host mass cancels done");
endtask

// DISCONNECT
// Odd accounts get cancel_on_disconnect in the bank that the commit activates.
task automatic load_disconnect_flags();
  /*verilator no_inline_task*/
  logic [63:0] words[$];
  load_tables(shadow_bank);
  for (int index = 1; index < TABLE_ENTRIES; index += 2) begin
    words = '{
        64'(index % GROUPS) | (64'(index % FIRMS) << 16) | (64'hFF << 24) | (64'd1 << 32),
        64'd1_000_000,
        '1,
        64'hFFFF_FFFF,
        '1,
        64'hFFFF_FFFF,
        64'd1_000_000_000_000,
        64'd1_000_000_000_000,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0,
        64'd0
    };
    u_load.load_entry(shadow_bank, LOAD_ACCOUNTS, index, 16, words);
  end
  commit();
endtask

task automatic wait_mass_cancel_busy(input int unsigned limit);
  /*verilator no_inline_task*/
  logic [31:0] status;
  int unsigned polls = 0;
  do begin
    u_host.read_ok(REG_STATUS, status);
    polls++;
    if (polls > limit) $fatal(1, "mass cancel never busy by cycle %0d", cycle_now);
  end while (!status[STATUS_MASS_CANCEL_BUSY]);
endtask

// Two sessions drop one after the other, each with orders of flagged and
// unflagged accounts on every venue
task automatic test_mass_disconnect_flags();
  /*verilator no_inline_task*/
  int unsigned remaining;
  load_disconnect_flags();
  accept_all_cancels();
  fork
    g_strategy[1].u_strategy.traffic_new(48);
    g_strategy[4].u_strategy.traffic_new(48);
  join
  wait_cycles(400);

  strategy_link_up[1] <= 1'b0;
  wait_mass_cancel_busy(20);
  wait_mass_cancel_idle(2000);
  wait_cycles(200);
  remaining = scoreboard.model.walk_remaining();
  if (remaining != 0) $fatal(1, "%0d flagged orders of session 1 left live", remaining);

  strategy_link_up[4] <= 1'b0;
  wait_mass_cancel_busy(20);
  wait_mass_cancel_idle(2000);
  wait_cycles(200);
  remaining = scoreboard.model.walk_remaining();
  if (remaining != 0) $fatal(1, "%0d flagged orders of session 4 left live", remaining);
  strategy_link_up[1] <= 1'b1;
  strategy_link_up[4] <= 1'b1;
  note("disconnect walks done");
endtask
