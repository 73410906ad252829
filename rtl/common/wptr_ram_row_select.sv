// One slice of a tiled RAM's read data, picked from its macro rows.
(* keep_hierarchy *)
module wptr_ram_row_select #(
    parameter  int unsigned ROWS   = 2,
    parameter  int unsigned WIDTH  = 16,
    localparam int unsigned BANK_W = wptr_pkg::ram_index_width(ROWS)
) (
    input  logic                         clk,
    input  logic                         read_enable,
    input  logic [BANK_W-1:0]            read_bank,
    input  logic [  ROWS-1:0][WIDTH-1:0] row_read_data,
    output logic [ WIDTH-1:0]            read_data
);

  // Synthesis keeps this module whole so that each slice shape is mapped
  // once, where a flat netlist of every slice takes hours in ABC.
  (* keep *)
  logic [BANK_W-1:0] read_bank_s1;

  (* keep *)
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_bank_s1 <= read_bank;
    end
  end

  assign read_data = row_read_data[read_bank_s1];

endmodule
