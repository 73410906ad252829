// Enabled delay line that carries a field from one pipeline stage to a later one.
module wptr_position_delay #(
    parameter int unsigned WIDTH       = 1,
    parameter int unsigned FIRST_STAGE = 1,
    parameter int unsigned LAST_STAGE  = 2
) (
    input  logic                            clk,
    input  logic [LAST_STAGE-1:FIRST_STAGE] stage_valid,
    input  logic [               WIDTH-1:0] data_first,
    output logic [               WIDTH-1:0] data_last
);

  logic [WIDTH-1:0] data_stage[FIRST_STAGE:LAST_STAGE];

  assign data_stage[FIRST_STAGE] = data_first;

  for (genvar stage = FIRST_STAGE; stage < LAST_STAGE; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        data_stage[stage+1] <= data_stage[stage];
      end
    end
  end

  assign data_last = data_stage[LAST_STAGE];

endmodule
