// Wallace reduction of equal-width rows to a sum and carry pair.
module wptr_arith_csa_tree #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] rows [ROWS],
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // LEVEL SIZES
  function automatic int unsigned rows_after(int unsigned count);
    return 2 * (count / 3) + count % 3;
  endfunction

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned count = ROWS;
    for (int unsigned index = 0; index < level; index++) begin
      count = rows_after(count);
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned count = ROWS;
    int unsigned levels = 0;
    while (count > 2) begin
      count = rows_after(count);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // LEVELS
  // Each level compresses its rows in groups of three, and the one or two
  // rows left over pass to the next level unchanged.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_at(level);

    logic [WIDTH-1:0] row[COUNT];

    if (level == 0) begin : g_input
      assign row = rows;
    end else begin : g_reduce
      localparam int unsigned PREVIOUS = rows_at(level - 1);
      localparam int unsigned GROUPS = PREVIOUS / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        wptr_arith_csa #(
            .WIDTH(WIDTH)
        ) compress (
            .first (g_level[level-1].row[3*group]),
            .second(g_level[level-1].row[3*group+1]),
            .third (g_level[level-1].row[3*group+2]),
            .sum   (row[2*group]),
            .carry (row[2*group+1])
        );
      end

      for (genvar rest = 3 * GROUPS; rest < PREVIOUS; rest++) begin : g_rest
        assign row[rest-GROUPS] = g_level[level-1].row[rest];
      end
    end
  end

  assign sum   = g_level[LEVELS].row[0];
  assign carry = g_level[LEVELS].row[1];

endmodule
