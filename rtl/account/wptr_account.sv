// Banked account, group and firm tables, and the kill bits.
module wptr_account
  import wptr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  txn_t                             sequencer_account_txn_s1,
    output account_attr_t                    account_decision_attr_s7,
    input  level_select_t                    decision_account_level_select_s7,
    output level_limits_t                    account_decision_group_limits_s10,
    output level_limits_t                    account_decision_firm_limits_s10,
    input  kill_command_t                    csr_account_kill,
    input  logic                             decision_account_kill_lookup_valid_s20,
    input  account_t                         decision_account_kill_lookup_account_s20,
    input  group_t                           decision_account_kill_lookup_group_s20,
    input  firm_t                            decision_account_kill_lookup_firm_s20,
    output logic                             account_decision_kill_s21,
    input  load_write_t                      bank_load_write,
    input  load_read_t                       bank_load_read,
    output logic          [LOAD_ENTRY_W-1:0] account_bank_read_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned LOADER_DELAY = 2;  // same path as the instrument tables
  localparam int unsigned ACCOUNT_ENTRY_W = $bits(account_entry_t);
  localparam int unsigned LEVEL_ENTRY_W = $bits(level_entry_t);

  typedef struct packed {
    logic        write;
    load_table_e table_id;
    logic        bank;
    logic [15:0] index;
  } loader_op_t;

  typedef struct packed {
    logic     bank;
    account_t account;
  } account_read_t;

  typedef struct packed {
    logic   bank;
    group_t group;
    firm_t  firm;
  } level_read_t;

  // ELABORATION CHECKS
  if (LOAD_READ_LATENCY != LOADER_DELAY + 2) begin : g_bad_latency
    $error("wptr_account: readback is built for LOAD_READ_LATENCY %0d", LOADER_DELAY + 2);
  end

  // STAGE VALIDS
  logic [6:2] stage_valid;
  logic [9:8] level_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      level_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[5:2], sequencer_account_txn_s1.valid};
      level_valid <= {level_valid[8], decision_account_level_select_s7.valid};
    end
  end

  // LOADER PIPELINE
  logic write_table_here_l0;
  logic read_table_here_l0;
  logic loader_write_l0;
  logic loader_read_l0;
  logic loader_valid_l1;
  logic loader_valid_l2;
  logic loader_valid_l3;
  loader_op_t loader_op_l0;
  loader_op_t loader_op_l1;
  loader_op_t loader_op_l2;
  loader_op_t loader_op_l3;
  account_entry_t loader_account_entry_l0;
  level_entry_t loader_level_entry_l0;
  account_attr_t loader_account_l0;
  level_limits_t loader_level_l0;
  account_attr_t loader_account_l1;
  account_attr_t loader_account_l2;
  level_limits_t loader_level_l1;
  level_limits_t loader_level_l2;

  assign write_table_here_l0 = bank_load_write.table_id == TABLE_ACCOUNT ||
      bank_load_write.table_id == TABLE_GROUP || bank_load_write.table_id == TABLE_FIRM;
  assign read_table_here_l0 = bank_load_read.table_id == TABLE_ACCOUNT ||
      bank_load_read.table_id == TABLE_GROUP || bank_load_read.table_id == TABLE_FIRM;
  assign loader_write_l0 = bank_load_write.valid && write_table_here_l0;
  assign loader_read_l0 = bank_load_read.valid && read_table_here_l0;
  assign loader_account_entry_l0 = account_entry_t'(bank_load_write.data[ACCOUNT_ENTRY_W-1:0]);
  assign loader_level_entry_l0 = level_entry_t'(bank_load_write.data[LEVEL_ENTRY_W-1:0]);

  always_comb begin
    loader_account_l0.group = loader_account_entry_l0.group;
    loader_account_l0.firm = loader_account_entry_l0.firm;
    loader_account_l0.session_mask = loader_account_entry_l0.session_mask;
    loader_account_l0.cancel_on_disconnect = loader_account_entry_l0.cancel_on_disconnect;
    loader_account_l0.max_order_quantity = loader_account_entry_l0.max_order_quantity;
    loader_account_l0.max_order_notional = loader_account_entry_l0.max_order_notional;
    loader_account_l0.open_limit = loader_account_entry_l0.open_limit;
    loader_account_l0.long_limit = loader_account_entry_l0.long_limit;
    loader_account_l0.short_limit = loader_account_entry_l0.short_limit;
    loader_account_l0.rate_interval = loader_account_entry_l0.rate_interval;
    loader_account_l0.rate_burst = loader_account_entry_l0.rate_burst;
  end

  always_comb begin
    loader_level_l0.max_order_quantity = loader_level_entry_l0.max_order_quantity;
    loader_level_l0.max_order_notional = loader_level_entry_l0.max_order_notional;
    loader_level_l0.open_limit = loader_level_entry_l0.open_limit;
  end

  always_comb begin
    if (loader_write_l0) begin
      loader_op_l0 = '{
          write: 1'b1,
          table_id: bank_load_write.table_id,
          bank: bank_load_write.bank,
          index: bank_load_write.index
      };
    end else begin
      loader_op_l0 = '{
          write: 1'b0,
          table_id: bank_load_read.table_id,
          bank: bank_load_read.bank,
          index: bank_load_read.index
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loader_valid_l1 <= 1'b0;
      loader_valid_l2 <= 1'b0;
      loader_valid_l3 <= 1'b0;
    end else begin
      loader_valid_l1 <= loader_write_l0 || loader_read_l0;
      loader_valid_l2 <= loader_valid_l1;
      loader_valid_l3 <= loader_valid_l2;
    end
  end

  always_ff @(posedge clk) begin
    if (loader_write_l0 || loader_read_l0) begin
      loader_op_l1 <= loader_op_l0;
    end
    if (loader_write_l0) begin
      loader_account_l1 <= loader_account_l0;
      loader_level_l1   <= loader_level_l0;
    end
    if (loader_valid_l1) begin
      loader_op_l2 <= loader_op_l1;
    end
    if (loader_valid_l1 && loader_op_l1.write) begin
      loader_account_l2 <= loader_account_l1;
      loader_level_l2   <= loader_level_l1;
    end
    if (loader_valid_l2) begin
      loader_op_l3 <= loader_op_l2;
    end
  end

  // PIPELINE READ REQUESTS
  account_read_t account_read_s2;
  level_read_t level_read_s8;
  logic bank_s3;
  logic bank_s9;

  always_ff @(posedge clk) begin
    if (sequencer_account_txn_s1.valid) begin
      account_read_s2 <= '{
          bank: sequencer_account_txn_s1.bank,
          account: sequencer_account_txn_s1.account
      };
    end
    if (stage_valid[2]) begin
      bank_s3 <= account_read_s2.bank;
    end
    if (decision_account_level_select_s7.valid) begin
      level_read_s8 <= '{
          bank: decision_account_level_select_s7.bank,
          group: decision_account_level_select_s7.group,
          firm: decision_account_level_select_s7.firm
      };
    end
    if (level_valid[8]) begin
      bank_s9 <= level_read_s8.bank;
    end
  end

  // TABLE RAMS
  account_attr_t account_ram_read_data[BANKS];
  level_limits_t group_ram_read_data[BANKS];
  level_limits_t firm_ram_read_data[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic account_pipeline_read;
    logic level_pipeline_read;
    logic loader_bank;
    logic account_loader_access;
    logic group_loader_access;
    logic firm_loader_access;

    assign account_pipeline_read = stage_valid[2] && account_read_s2.bank == 1'(bank);
    assign level_pipeline_read = level_valid[8] && level_read_s8.bank == 1'(bank);
    assign loader_bank = loader_valid_l2 && loader_op_l2.bank == 1'(bank);
    assign account_loader_access = loader_bank && loader_op_l2.table_id == TABLE_ACCOUNT;
    assign group_loader_access = loader_bank && loader_op_l2.table_id == TABLE_GROUP;
    assign firm_loader_access = loader_bank && loader_op_l2.table_id == TABLE_FIRM;

    wptr_ram_1rw #(
        .DEPTH(ACCOUNTS),
        .WIDTH($bits(account_attr_t)),
        .READ_LATENCY(1)
    ) u_account_ram (
        .clk(clk),
        .enable(account_pipeline_read || account_loader_access),
        .write_enable(!account_pipeline_read && loader_op_l2.write),
        .address(account_pipeline_read ? account_read_s2.account :
                                         loader_op_l2.index[ACCOUNT_W-1:0]),
        .write_data(loader_account_l2),
        .read_data(account_ram_read_data[bank])
    );

    wptr_ram_1rw #(
        .DEPTH(GROUPS),
        .WIDTH($bits(level_limits_t)),
        .READ_LATENCY(1)
    ) u_group_ram (
        .clk(clk),
        .enable(level_pipeline_read || group_loader_access),
        .write_enable(!level_pipeline_read && loader_op_l2.write),
        .address(level_pipeline_read ? level_read_s8.group : loader_op_l2.index[GROUP_W-1:0]),
        .write_data(loader_level_l2),
        .read_data(group_ram_read_data[bank])
    );

    wptr_ram_1rw #(
        .DEPTH(FIRMS),
        .WIDTH($bits(level_limits_t)),
        .READ_LATENCY(1)
    ) u_firm_ram (
        .clk(clk),
        .enable(level_pipeline_read || firm_loader_access),
        .write_enable(!level_pipeline_read && loader_op_l2.write),
        .address(level_pipeline_read ? level_read_s8.firm : loader_op_l2.index[FIRM_W-1:0]),
        .write_data(loader_level_l2),
        .read_data(firm_ram_read_data[bank])
    );
  end

  // PIPELINE OUTPUTS
  account_attr_t account_s4;
  account_attr_t account_s5;
  account_attr_t account_s6;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      account_s4 <= account_ram_read_data[bank_s3];
    end
    if (stage_valid[4]) begin
      account_s5 <= account_s4;
    end
    if (stage_valid[5]) begin
      account_s6 <= account_s5;
    end
    if (stage_valid[6]) begin
      account_decision_attr_s7 <= account_s6;
    end
    if (level_valid[9]) begin
      account_decision_group_limits_s10 <= group_ram_read_data[bank_s9];
      account_decision_firm_limits_s10  <= firm_ram_read_data[bank_s9];
    end
  end

  // KILL BITS
  // An index beyond the level's table changes nothing.
  logic kill_global_q;
  logic [FIRMS-1:0] kill_firm_q;
  logic [GROUPS-1:0] kill_group_q;
  logic [ACCOUNTS-1:0] kill_account_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_global_q  <= 1'b0;
      kill_firm_q    <= '0;
      kill_group_q   <= '0;
      kill_account_q <= '0;
    end else if (csr_account_kill.valid) begin
      case (csr_account_kill.level)
        KILL_GLOBAL: kill_global_q <= csr_account_kill.value;
        KILL_FIRM: begin
          if (csr_account_kill.index < 12'(FIRMS)) begin
            kill_firm_q[csr_account_kill.index[FIRM_W-1:0]] <= csr_account_kill.value;
          end
        end
        KILL_GROUP: begin
          if (csr_account_kill.index < 12'(GROUPS)) begin
            kill_group_q[csr_account_kill.index[GROUP_W-1:0]] <= csr_account_kill.value;
          end
        end
        default: kill_account_q[csr_account_kill.index[ACCOUNT_W-1:0]] <= csr_account_kill.value;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      account_decision_kill_s21 <= 1'b0;
    end else begin
      account_decision_kill_s21 <= decision_account_kill_lookup_valid_s20 && (kill_global_q ||
          kill_account_q[decision_account_kill_lookup_account_s20] ||
          kill_group_q[decision_account_kill_lookup_group_s20] ||
          kill_firm_q[decision_account_kill_lookup_firm_s20]);
    end
  end

  // READBACK
  // Reserved fields return zero.
  account_attr_t readback_account_l3;
  level_limits_t readback_level_l3;
  account_entry_t readback_account_entry_l3;
  level_entry_t readback_level_entry_l3;
  logic [LOAD_ENTRY_W-1:0] readback_l4;

  assign readback_account_l3 = account_ram_read_data[loader_op_l3.bank];
  assign readback_level_l3 = (loader_op_l3.table_id == TABLE_GROUP) ?
      group_ram_read_data[loader_op_l3.bank] : firm_ram_read_data[loader_op_l3.bank];

  always_comb begin
    readback_account_entry_l3 = '0;
    readback_account_entry_l3.group = readback_account_l3.group;
    readback_account_entry_l3.firm = readback_account_l3.firm;
    readback_account_entry_l3.session_mask = readback_account_l3.session_mask;
    readback_account_entry_l3.cancel_on_disconnect = readback_account_l3.cancel_on_disconnect;
    readback_account_entry_l3.max_order_quantity = readback_account_l3.max_order_quantity;
    readback_account_entry_l3.max_order_notional = readback_account_l3.max_order_notional;
    readback_account_entry_l3.open_limit = readback_account_l3.open_limit;
    readback_account_entry_l3.long_limit = readback_account_l3.long_limit;
    readback_account_entry_l3.short_limit = readback_account_l3.short_limit;
    readback_account_entry_l3.rate_interval = readback_account_l3.rate_interval;
    readback_account_entry_l3.rate_burst = readback_account_l3.rate_burst;
  end

  always_comb begin
    readback_level_entry_l3 = '0;
    readback_level_entry_l3.max_order_quantity = readback_level_l3.max_order_quantity;
    readback_level_entry_l3.max_order_notional = readback_level_l3.max_order_notional;
    readback_level_entry_l3.open_limit = readback_level_l3.open_limit;
  end

  always_ff @(posedge clk) begin
    if (loader_valid_l3 && !loader_op_l3.write) begin
      readback_l4 <= (loader_op_l3.table_id == TABLE_ACCOUNT) ?
          LOAD_ENTRY_W'(readback_account_entry_l3) : LOAD_ENTRY_W'(readback_level_entry_l3);
    end
  end

  assign account_bank_read_data = readback_l4;

  // UNUSED
  logic unused_inputs;

  assign unused_inputs = ^{
    sequencer_account_txn_s1,
    loader_account_entry_l0.reserved_hi,
    loader_account_entry_l0.reserved_8,
    loader_account_entry_l0.reserved_5,
    loader_account_entry_l0.reserved_3,
    loader_account_entry_l0.reserved_1,
    loader_account_entry_l0.reserved_0b,
    loader_account_entry_l0.reserved_0a,
    loader_level_entry_l0.reserved_hi,
    loader_level_entry_l0.reserved_4,
    loader_level_entry_l0.reserved_2,
    loader_level_entry_l0.reserved_0,
    loader_op_l3.index
  };

endmodule
