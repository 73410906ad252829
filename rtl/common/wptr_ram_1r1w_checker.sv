// Assertions for wptr_ram_1r1w.
module wptr_ram_1r1w_checker #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned ADDRESS_W = 6
) (
    input logic                 clk,
    input logic                 read_enable,
    input logic [ADDRESS_W-1:0] read_address,
    input logic                 write_enable,
    input logic [ADDRESS_W-1:0] write_address
);

  // The wrapper has no reset, so these properties hold from the first edge.
  assert property (@(posedge clk) !$isunknown(read_enable))
  else $error("read_enable unknown");

  assert property (@(posedge clk) !$isunknown(write_enable))
  else $error("write_enable unknown");

  assert property (@(posedge clk) read_enable |-> !$isunknown(read_address))
  else $error("read_address unknown");

  assert property (@(posedge clk) write_enable |-> !$isunknown(write_address))
  else $error("write_address unknown");

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_range
    assert property (@(posedge clk) read_enable |-> read_address < ADDRESS_W'(DEPTH))
    else $error("read_address %0d out of range", read_address);

    assert property (@(posedge clk) write_enable |-> write_address < ADDRESS_W'(DEPTH))
    else $error("write_address %0d out of range", write_address);
  end

endmodule

bind wptr_ram_1r1w wptr_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .ADDRESS_W(ADDRESS_W)
) u_wptr_ram_1r1w_checker (
    .clk(clk),
    .read_enable(read_enable),
    .read_address(read_address),
    .write_enable(write_enable),
    .write_address(write_address)
);
