// Optional register on a RAM input bus, kept apart from any identical copy.
module wptr_ram_input_register #(
    parameter int unsigned WIDTH = 1,
    parameter bit REGISTER = 1'b1
) (
    input  logic             clk,
    input  logic             load,
    input  logic [WIDTH-1:0] data_in,
    output logic [WIDTH-1:0] data_out
);

  if (REGISTER) begin : g_register
    // Copies that load the same bus would be merged by synthesis without keep
    (* keep *)
    logic [WIDTH-1:0] data_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (load) begin
        data_q <= data_in;
      end
    end

    assign data_out = data_q;
  end else begin : g_direct
    logic unused_clk;
    logic unused_load;

    assign unused_clk = clk;
    assign unused_load = load;
    assign data_out = data_in;
  end

endmodule
