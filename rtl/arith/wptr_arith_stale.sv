// Reference age against the instrument's staleness threshold.
module wptr_arith_stale
  import wptr_pkg::*;
(
    input  logic               clk,
    input  logic [        3:1] stage_valid,
    input  ptp_t               ptp_x1,
    input  logic               reference_valid_x1,
    input  ptp_t               reference_arrival_x1,
    input  logic [STALE_W-1:0] stale_threshold_x1,
    output logic               stale_x4
);

  // AGE MOD 2^64
  ptp_t age_x3;

  wptr_arith_adder #(
      .WIDTH(PTP_W)
  ) age_adder (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .first      (ptp_x1),
      .second     (~reference_arrival_x1),
      .carry_in   (1'b1),
      .sum        (age_x3)
  );

  logic               reference_valid_x3;
  logic [STALE_W-1:0] stale_threshold_x3;

  wptr_arith_delay #(
      .WIDTH      (1 + STALE_W),
      .FIRST_STAGE(1),
      .LAST_STAGE (3)
  ) setting_delay (
      .clk        (clk),
      .stage_valid(stage_valid[2:1]),
      .data_first ({reference_valid_x1, stale_threshold_x1}),
      .data_last  ({reference_valid_x3, stale_threshold_x3})
  );

  // THRESHOLD
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      stale_x4 <= !reference_valid_x3 || (age_x3[PTP_W-1:STALE_W] != '0) ||
          (age_x3[STALE_W-1:0] > stale_threshold_x3);
    end
  end

endmodule
