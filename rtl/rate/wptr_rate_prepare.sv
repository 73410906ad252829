// Tolerance (B - 1) x I and the conformance bound of one bucket, stages 14 to 18.
module wptr_rate_prepare
  import wptr_pkg::*;
  import wptr_rate_pkg::*;
(
    input  logic                                   clk,
    input  logic      [STAGE_PAIR-1:STAGE_PREPARE] stage_checked,
    input  interval_t                              interval_s14,
    input  burst_t                                 burst_s14,
    input  cycle_t                                 cycle_s17,
    output interval_t                              interval_s18,
    output late_t                                  bound_s18,      // cycle + tolerance
    output late_t                                  after_s18       // cycle + interval
);

  localparam int unsigned HALF_W = RATE_INTERVAL_W / 2;
  localparam int unsigned PARTIAL_W = RATE_BURST_W + HALF_W;

  // BURST LESS ONE
  // A burst of 0 counts as 1.
  interval_t interval_s15;
  burst_t burst_less_one_s15;

  always_ff @(posedge clk) begin
    if (stage_checked[14]) begin
      interval_s15 <= interval_s14;
      burst_less_one_s15 <= (burst_s14 == '0) ? '0 : burst_s14 - burst_t'(1);
    end
  end

  // PARTIAL PRODUCTS
  // Two 16 x 16 products, because the full 16 x 32 product does not fit one stage.
  interval_t interval_s16;
  logic [PARTIAL_W-1:0] product_low_s16;
  logic [PARTIAL_W-1:0] product_high_s16;

  always_ff @(posedge clk) begin
    if (stage_checked[15]) begin
      interval_s16 <= interval_s15;
      product_low_s16 <= PARTIAL_W'(burst_less_one_s15) * PARTIAL_W'(interval_s15[HALF_W-1:0]);
      product_high_s16 <= PARTIAL_W'(burst_less_one_s15)
          * PARTIAL_W'(interval_s15[RATE_INTERVAL_W-1:HALF_W]);
    end
  end

  // TOLERANCE
  interval_t  interval_s17;
  tolerance_t tolerance_s17;

  always_ff @(posedge clk) begin
    if (stage_checked[16]) begin
      interval_s17  <= interval_s16;
      tolerance_s17 <= {product_high_s16, HALF_W'(0)} + TOLERANCE_W'(product_low_s16);
    end
  end

  // BOUNDS
  always_ff @(posedge clk) begin
    if (stage_checked[17]) begin
      interval_s18 <= interval_s17;
      bound_s18 <= LATE_W'(cycle_s17) + LATE_W'(tolerance_s17);
      after_s18 <= LATE_W'(cycle_s17) + LATE_W'(interval_s17);
    end
  end

endmodule
