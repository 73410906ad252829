// Fixed delay line in a RAM that returns each word DELAY cycles after its write.
module wptr_decision_ring #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DELAY = 8,
    localparam int unsigned DEPTH = 1 << $clog2(DELAY),
    localparam int unsigned ADDRESS_W = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             write_enable,
    input  logic [WIDTH-1:0] write_data,
    input  logic             read_enable,   // the word written DELAY - 1 cycles ago
    output logic [WIDTH-1:0] read_data
);

  // The read is issued a cycle before its data is due, so it must come at
  // least one cycle after the write.
  if (DELAY < 2) begin : g_bad_delay
    $error("wptr_decision_ring: DELAY must be at least 2");
  end

  logic [ADDRESS_W-1:0] pointer_q;
  logic [ADDRESS_W-1:0] read_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else begin
      pointer_q <= pointer_q + 1'b1;
    end
  end

  assign read_address = pointer_q - ADDRESS_W'(DELAY - 1);

  wptr_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .READ_LATENCY(1)
  ) u_ram (
      .clk          (clk),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(pointer_q),
      .write_data   (write_data)
  );

endmodule
