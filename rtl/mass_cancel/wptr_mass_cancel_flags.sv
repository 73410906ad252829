// Cancel-on-disconnect bit of every account in both banks, kept from bulk-load writes.
module wptr_mass_cancel_flags
  import wptr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  load_write_t bank_load_write,
    input  logic        read_bank,
    input  account_t    read_account,
    output logic        read_cancel_on_disconnect
);

  logic [ACCOUNTS-1:0] flag_q[2];
  account_entry_t entry;
  logic write;

  assign entry = account_entry_t'(bank_load_write.data);
  assign write = bank_load_write.valid && bank_load_write.table_id == TABLE_ACCOUNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_q[0] <= '0;
      flag_q[1] <= '0;
    end else if (write) begin
      flag_q[bank_load_write.bank][bank_load_write.index[ACCOUNT_W-1:0]] <=
          entry.cancel_on_disconnect;
    end
  end

  assign read_cancel_on_disconnect = flag_q[read_bank][read_account];

  logic unused_write_bits;
  assign unused_write_bits = ^{
    bank_load_write.index[15:ACCOUNT_W],
    entry.reserved_hi,
    entry.reserved_8,
    entry.rate_burst,
    entry.rate_interval,
    entry.short_limit,
    entry.long_limit,
    entry.reserved_5,
    entry.open_limit,
    entry.reserved_3,
    entry.max_order_notional,
    entry.reserved_1,
    entry.max_order_quantity,
    entry.reserved_0b,
    entry.session_mask,
    entry.firm,
    entry.reserved_0a,
    entry.group
  };

endmodule
