// Assertions for wptr_ram_1rw.
module wptr_ram_1rw_checker #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned ADDRESS_W = 6
) (
    input logic                 clk,
    input logic                 enable,
    input logic                 write_enable,
    input logic [ADDRESS_W-1:0] address
);

  // The wrapper has no reset, so these properties hold from the first edge.
  assert property (@(posedge clk) !$isunknown(enable))
  else $error("enable unknown");

  assert property (@(posedge clk) enable |-> !$isunknown({write_enable, address}))
  else $error("write_enable or address unknown");

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_range
    assert property (@(posedge clk) enable |-> address < ADDRESS_W'(DEPTH))
    else $error("address %0d out of range", address);
  end

endmodule

bind wptr_ram_1rw wptr_ram_1rw_checker #(
    .DEPTH(DEPTH),
    .ADDRESS_W(ADDRESS_W)
) u_wptr_ram_1rw_checker (
    .clk(clk),
    .enable(enable),
    .write_enable(write_enable),
    .address(address)
);
