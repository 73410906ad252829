// Two-stage registered carry-select adder for wide operands.
module wptr_arith_adder #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned CHUNK_W = 32
) (
    input  logic             clk,
    input  logic [      1:0] stage_valid,  // [0] operands, [1] chunk sums
    input  logic [WIDTH-1:0] first,
    input  logic [WIDTH-1:0] second,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

  logic              carry_in_held;
  logic [CHUNKS-1:0] chunk_select;  // carry into each chunk
  logic [ WIDTH-1:0] sum_next;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      carry_in_held <= carry_in;
    end
  end

  assign chunk_select[0] = carry_in_held;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int unsigned LOW = chunk * CHUNK_W;
    localparam int unsigned SIZE = (WIDTH - LOW < CHUNK_W) ? WIDTH - LOW : CHUNK_W;

    logic [SIZE-1:0] sum_zero_held;
    logic [SIZE-1:0] sum_one_held;

    // CHUNK SUMS, BOTH CARRY-INS
    if (chunk == CHUNKS - 1) begin : g_top
      always_ff @(posedge clk) begin
        if (stage_valid[0]) begin
          sum_zero_held <= first[LOW+:SIZE] + second[LOW+:SIZE];
          sum_one_held  <= first[LOW+:SIZE] + second[LOW+:SIZE] + 1;
        end
      end
    end else begin : g_lower
      logic carry_zero_held;
      logic carry_one_held;

      always_ff @(posedge clk) begin
        if (stage_valid[0]) begin
          {carry_zero_held, sum_zero_held} <= {1'b0, first[LOW+:SIZE]} + {1'b0, second[LOW+:SIZE]};
          {carry_one_held, sum_one_held} <= {1'b0, first[LOW+:SIZE]} +
              {1'b0, second[LOW+:SIZE]} + 1;
        end
      end

      assign chunk_select[chunk+1] = chunk_select[chunk] ? carry_one_held : carry_zero_held;
    end

    // CARRY SELECT
    assign sum_next[LOW+:SIZE] = chunk_select[chunk] ? sum_one_held : sum_zero_held;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      sum <= sum_next;
    end
  end

endmodule
