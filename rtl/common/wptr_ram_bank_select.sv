// Read data of a tiled RAM, taken from its rows in slices with their own row selects.
module wptr_ram_bank_select #(
    parameter int unsigned ROWS = 2,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned SOURCES = 1,
    localparam int unsigned BANK_W = wptr_pkg::ram_index_width(ROWS)
) (
    input  logic                           clk,
    input  logic [SOURCES-1:0]             read_enable,
    input  logic [SOURCES-1:0][BANK_W-1:0] read_bank,
    input  logic [   ROWS-1:0][ WIDTH-1:0] row_read_data,
    output logic [  WIDTH-1:0]             read_data
);

  // Every slice has its own copy of the row select, with or without the
  // input register, to keep the select fanout small.
  localparam int unsigned SELECT_BITS = wptr_pkg::RAM_PIN_LIMIT;
  localparam int unsigned SELECTS = wptr_pkg::ram_ceiling(WIDTH, SELECT_BITS);

  if (ROWS == 1) begin : g_single_row
    logic unused_clk;
    logic [SOURCES-1:0] unused_read_enable;
    logic [SOURCES-1:0][BANK_W-1:0] unused_read_bank;

    assign unused_clk = clk;
    assign unused_read_enable = read_enable;
    assign unused_read_bank = read_bank;
    assign read_data = row_read_data[0];
  end else begin : g_rows
    // Each slice loads its row select from the sources in turn
    for (genvar select = 0; select < SELECTS; select++) begin : g_select
      localparam int unsigned SOURCE = select % SOURCES;
      localparam int unsigned LOW = select * SELECT_BITS;
      localparam int unsigned SLICE_W = (WIDTH - LOW < SELECT_BITS) ? WIDTH - LOW : SELECT_BITS;

      logic [ROWS-1:0][SLICE_W-1:0] slice_read_data;

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign slice_read_data[row] = row_read_data[row][LOW+:SLICE_W];
      end

      wptr_ram_row_select #(
          .ROWS (ROWS),
          .WIDTH(SLICE_W)
      ) u_row_select (
          .clk(clk),
          .read_enable(read_enable[SOURCE]),
          .read_bank(read_bank[SOURCE]),
          .row_read_data(slice_read_data),
          .read_data(read_data[LOW+:SLICE_W])
      );
    end

    if (SOURCES > SELECTS) begin : g_spare_sources
      logic [SOURCES-1:SELECTS] unused_read_enable;
      logic [SOURCES-1:SELECTS][BANK_W-1:0] unused_read_bank;

      assign unused_read_enable = read_enable[SOURCES-1:SELECTS];
      assign unused_read_bank   = read_bank[SOURCES-1:SELECTS];
    end
  end

endmodule
