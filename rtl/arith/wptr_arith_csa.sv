// Row-wide 3:2 carry-save compressor.
module wptr_arith_csa #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] first,
    input  logic [WIDTH-1:0] second,
    input  logic [WIDTH-1:0] third,
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  logic [WIDTH-2:0] majority;

  assign sum = first ^ second ^ third;

  // The carry out of the top bit is dropped, every sum here fits in WIDTH
  assign majority = (first[WIDTH-2:0] & second[WIDTH-2:0]) |
      (first[WIDTH-2:0] & third[WIDTH-2:0]) | (second[WIDTH-2:0] & third[WIDTH-2:0]);
  assign carry = {majority, 1'b0};

endmodule
