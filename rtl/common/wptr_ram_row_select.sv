// One slice of a tiled RAM's read data, picked from its macro rows.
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

  // Rows are picked in groups of GROUP_ROWS by kept modules of one shape, so
  // that synthesis maps one small multiplexer instead of a deep one per
  // slice. ABC took minutes for each 1,024-row slice.
  localparam int unsigned GROUP_ROWS = 32;
  localparam int unsigned GROUP_W = $clog2(GROUP_ROWS);

  (* keep *)
  logic [BANK_W-1:0] read_bank_s1;

  (* keep *)
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_bank_s1 <= read_bank;
    end
  end

  if (ROWS <= GROUP_ROWS) begin : g_one_group
    wptr_ram_row_mux #(
        .ROWS (ROWS),
        .WIDTH(WIDTH)
    ) u_row_mux (
        .select(read_bank_s1),
        .row_data(row_read_data),
        .data(read_data)
    );
  end else begin : g_groups
    localparam int unsigned GROUPS = wptr_pkg::ram_ceiling(ROWS, GROUP_ROWS);

    logic [GROUPS-1:0][WIDTH-1:0] group_read_data;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int unsigned LOW = group * GROUP_ROWS;
      localparam int unsigned COUNT = (ROWS - LOW < GROUP_ROWS) ? ROWS - LOW : GROUP_ROWS;

      // The last group is padded with zero rows to keep every group one shape
      logic [GROUP_ROWS-1:0][WIDTH-1:0] group_row_data;

      always_comb begin
        group_row_data = '0;
        group_row_data[COUNT-1:0] = row_read_data[LOW+:COUNT];
      end

      wptr_ram_row_mux #(
          .ROWS (GROUP_ROWS),
          .WIDTH(WIDTH)
      ) u_row_mux (
          .select(read_bank_s1[GROUP_W-1:0]),
          .row_data(group_row_data),
          .data(group_read_data[group])
      );
    end

    assign read_data = group_read_data[read_bank_s1[BANK_W-1:GROUP_W]];
  end

endmodule
