// Open-notional limit times 10^5, one adder level per stage over three stages.
module wptr_position_scale
  import wptr_pkg::*;
(
    input  logic          clk,
    input  logic    [2:0] stage_valid,  // stages of limit, first sums, second sums
    input  limit_t        limit,
    output limit9_t       limit_scaled
);

  // 100000 = 2^16 + 2^15 + 2^10 + 2^9 + 2^7 + 2^5
  limit9_t limit_wide;
  limit9_t high_pair_x1;
  limit9_t middle_pair_x1;
  limit9_t low_pair_x1;
  limit9_t upper_sum_x2;
  limit9_t low_pair_x2;

  assign limit_wide = LIMIT9_W'(limit);

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      high_pair_x1   <= (limit_wide << 16) + (limit_wide << 15);
      middle_pair_x1 <= (limit_wide << 10) + (limit_wide << 9);
      low_pair_x1    <= (limit_wide << 7) + (limit_wide << 5);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      upper_sum_x2 <= high_pair_x1 + middle_pair_x1;
      low_pair_x2  <= low_pair_x1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      limit_scaled <= upper_sum_x2 + low_pair_x2;
    end
  end

endmodule
