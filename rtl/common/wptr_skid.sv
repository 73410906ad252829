// Two-entry skid buffer with registered ready and valid.
module wptr_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic main_valid_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic [WIDTH-1:0] skid_data_q;
  logic push;
  logic pop;
  logic main_load_input;
  logic main_load_skid;
  logic skid_load;

  assign in_ready = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data = main_data_q;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // The skid register fills only when the main register is held, and it
  // empties into the main register on the next pop.
  assign main_load_skid = pop && skid_valid_q;
  assign main_load_input = push && (!main_valid_q || pop);
  assign skid_load = push && main_valid_q && !pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_load_input || main_load_skid) begin
        main_valid_q <= 1'b1;
      end else if (pop) begin
        main_valid_q <= 1'b0;
      end
      if (skid_load) begin
        skid_valid_q <= 1'b1;
      end else if (main_load_skid) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (main_load_skid) begin
      main_data_q <= skid_data_q;
    end else if (main_load_input) begin
      main_data_q <= in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

endmodule
