// Two-stage adder for wide operands, chunk sums first and chunk carries one cycle later.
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

  logic [CHUNKS-1:0] chunk_carry;  // carry into each chunk
  logic [ WIDTH-1:0] sum_next;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int unsigned LOW = chunk * CHUNK_W;
    localparam int unsigned SIZE = (WIDTH - LOW < CHUNK_W) ? WIDTH - LOW : CHUNK_W;

    logic [SIZE-1:0] sum_held;
    logic [SIZE-1:0] carry_in_row;
    logic [SIZE-1:0] increment;

    // CHUNK SUMS
    // Only the lowest chunk sees the carry in, the others take their carry
    // in the next cycle.
    always_comb begin
      carry_in_row = '0;
      carry_in_row[0] = (chunk == 0) && carry_in;
    end

    if (chunk == 0) begin : g_lowest
      assign chunk_carry[chunk] = 1'b0;
    end

    if (chunk == CHUNKS - 1) begin : g_top
      always_ff @(posedge clk) begin
        if (stage_valid[0]) begin
          sum_held <= first[LOW+:SIZE] + second[LOW+:SIZE] + carry_in_row;
        end
      end
    end else begin : g_lower
      logic carry_held;

      always_ff @(posedge clk) begin
        if (stage_valid[0]) begin
          {carry_held, sum_held} <= {1'b0, first[LOW+:SIZE]} + {1'b0, second[LOW+:SIZE]} +
              {1'b0, carry_in_row};
        end
      end

      // CARRY CHAIN
      assign chunk_carry[chunk+1] = carry_held || (chunk_carry[chunk] && (&sum_held));
    end

    // CARRY INCREMENT
    always_comb begin
      increment = '0;
      increment[0] = chunk_carry[chunk];
    end

    assign sum_next[LOW+:SIZE] = sum_held + increment;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      sum <= sum_next;
    end
  end

endmodule
