// Chunked unsigned greater-than, chunk results registered, merged one cycle later.
module wptr_arith_compare #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned CHUNK_W = 32
) (
    input  logic             clk,
    input  logic             stage_valid,
    input  logic [WIDTH-1:0] first,
    input  logic [WIDTH-1:0] second,
    output logic             first_greater  // one cycle after the operands
);

  localparam int unsigned CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

  logic [CHUNKS-1:0] greater_from;  // decided by this chunk and those below

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int unsigned LOW = chunk * CHUNK_W;
    localparam int unsigned SIZE = (WIDTH - LOW < CHUNK_W) ? WIDTH - LOW : CHUNK_W;

    logic greater_held;

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        greater_held <= first[LOW+:SIZE] > second[LOW+:SIZE];
      end
    end

    // MERGE
    if (chunk == 0) begin : g_lowest
      assign greater_from[chunk] = greater_held;
    end else begin : g_upper
      logic equal_held;

      always_ff @(posedge clk) begin
        if (stage_valid) begin
          equal_held <= first[LOW+:SIZE] == second[LOW+:SIZE];
        end
      end

      assign greater_from[chunk] = greater_held | (equal_held & greater_from[chunk-1]);
    end
  end

  assign first_greater = greater_from[CHUNKS-1];

endmodule
