// Init sweep counter that walks every structure address once after reset.
module wptr_init
  import wptr_pkg::*;
#(
    localparam int unsigned ADDRESS_W = $clog2(INIT_SWEEP_CYCLES)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 init_active,
    output logic [ADDRESS_W-1:0] init_address,
    output logic                 init_done
);

  localparam logic [ADDRESS_W-1:0] LAST_ADDRESS = ADDRESS_W'(INIT_SWEEP_CYCLES - 1);

  logic [ADDRESS_W-1:0] address_q;
  logic active_q;

  // The active flag resets high so that the sweep already covers the first
  // cycle after release. It is also high while reset is asserted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b1;
      address_q <= '0;
    end else if (active_q) begin
      address_q <= address_q + 1'b1;
      if (address_q == LAST_ADDRESS) begin
        active_q <= 1'b0;
      end
    end
  end

  assign init_active  = active_q;
  assign init_address = address_q;
  assign init_done    = !active_q;

endmodule
