// Reference-price feed handler.
module wptr_tb_feed (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle_now,
    input  logic [63:0] ptp_time,
    output logic        feed_valid,
    input  logic        feed_ready,
    output logic [15:0] feed_instrument,
    output logic [63:0] feed_price
);

  import wptr_tb_pkg::*;

  initial begin
    feed_valid = 1'b0;
    feed_instrument = '0;
    feed_price = '0;
  end

  // Driven on the falling edge, sampled on the rising edge
  task automatic update(input logic [15:0] instrument, input logic [63:0] price);
    /*verilator no_inline_task*/
    int unsigned waited = 0;
    @(negedge clk);
    feed_instrument = instrument;
    feed_price = price;
    feed_valid = 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited == 20_000) $fatal(1, "feed update of instrument %0d: no feed_ready", instrument);
    end while (!feed_ready);
    @(negedge clk);
    feed_valid = 1'b0;
  endtask

  // The arrival time is ptp_time of the handshake cycle
  always @(posedge clk) begin
    if (rst_n && feed_valid && feed_ready) begin
      scoreboard.model.feed_update(longint'(cycle_now), feed_instrument, feed_price, ptp_time);
    end
  end

endmodule
