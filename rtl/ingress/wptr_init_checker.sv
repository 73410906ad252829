// Assertions for wptr_init.
module wptr_init_checker
  import wptr_pkg::*;
#(
    parameter int unsigned ADDRESS_W = 12
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_active,
    input logic [ADDRESS_W-1:0] init_address,
    input logic                 init_done
);

  localparam logic [ADDRESS_W-1:0] LAST_ADDRESS = ADDRESS_W'(INIT_SWEEP_CYCLES - 1);

  assert property (@(posedge clk) disable iff (!rst_n) init_done == !init_active)
  else $error("init_done and init_active disagree");

  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell without a reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      init_active && init_address != LAST_ADDRESS |=> init_active && init_address == $past(
      init_address
  ) + 1'b1)
  else $error("sweep address skipped from %0d", $past(init_address));

  assert property (@(posedge clk) disable iff (!rst_n)
      init_active && init_address == LAST_ADDRESS |=> !init_active)
  else $error("sweep ran past the last address");

endmodule

bind wptr_init wptr_init_checker #(
    .ADDRESS_W(ADDRESS_W)
) u_wptr_init_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .init_address(init_address),
    .init_done(init_done)
);
