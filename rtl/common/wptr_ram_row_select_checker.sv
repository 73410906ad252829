// Assertions for wptr_ram_row_select.
module wptr_ram_row_select_checker #(
    parameter int unsigned ROWS   = 2,
    parameter int unsigned BANK_W = 1
) (
    input logic              clk,
    input logic              read_enable,
    input logic [BANK_W-1:0] read_bank
);

  // The input copies that drive this module have no reset, so the first edge
  // sees power-up values and is not checked.
  logic armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  assert property (@(posedge clk) armed |-> !$isunknown(read_enable))
  else $error("read_enable unknown");

  if ((ROWS & (ROWS - 1)) != 0) begin : g_range
    assert property (@(posedge clk) armed && read_enable |-> read_bank < BANK_W'(ROWS))
    else $error("read_bank %0d past the last of %0d rows", read_bank, ROWS);
  end

endmodule

bind wptr_ram_row_select wptr_ram_row_select_checker #(
    .ROWS  (ROWS),
    .BANK_W(BANK_W)
) u_wptr_ram_row_select_checker (
    .clk(clk),
    .read_enable(read_enable),
    .read_bank(read_bank)
);
