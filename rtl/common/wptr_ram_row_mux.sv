// Pick of one macro row for a RAM row select.
(* keep_hierarchy *)
module wptr_ram_row_mux #(
    parameter int unsigned ROWS = 32,
    parameter int unsigned WIDTH = 16,
    localparam int unsigned SELECT_W = wptr_pkg::ram_index_width(ROWS)
) (
    input  logic [SELECT_W-1:0]            select,
    input  logic [    ROWS-1:0][WIDTH-1:0] row_data,
    output logic [   WIDTH-1:0]            data
);

  assign data = row_data[select];

endmodule
