// Single-port RAM built from flops or single-port RAM macros.
module wptr_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] address,
    input  logic [    WIDTH-1:0] write_data,
    output logic [    WIDTH-1:0] read_data
);

  // MAPPING
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Simulation builds of large units define WPTR_SIM_FLAT_RAM to keep every
  // array behavioural, because thousands of macro models take long to build.
  // The macro tiling itself is covered by the RAM wrapper tests.
`ifdef WPTR_SIM_FLAT_RAM
  localparam bit FLAT = 1'b1;
`else
  localparam bit FLAT = 1'b0;
`endif

  localparam int unsigned MAP_FLOPS = 0;
  localparam int unsigned MAP_RAM_2048X39 = 1;
  localparam int unsigned MAP_RAM_256X256 = 2;
  localparam int unsigned MAP_RAM_128X64 = 3;

  function automatic int unsigned tile_count(int unsigned tile_depth, int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  function automatic int unsigned tile_waste(int unsigned tile_depth, int unsigned tile_width);
    return tile_count(tile_depth, tile_width) * tile_depth * tile_width - DEPTH * WIDTH;
  endfunction

  function automatic bit beats(int unsigned tile_depth, int unsigned tile_width,
                               int unsigned best_count, int unsigned best_waste);
    int unsigned candidate_count = tile_count(tile_depth, tile_width);
    int unsigned candidate_waste = tile_waste(tile_depth, tile_width);
    return candidate_count < best_count ||
        (candidate_count == best_count && candidate_waste < best_waste);
  endfunction

  // Fewest macros wins, then fewest unused bits, then the larger macro.
  function automatic int unsigned choose_map();
    int unsigned best_map = MAP_RAM_2048X39;
    int unsigned best_count = tile_count(2048, 39);
    int unsigned best_waste = tile_waste(2048, 39);
    if (FLAT || DEPTH * WIDTH <= FLOP_LIMIT_BITS) return MAP_FLOPS;
    if (beats(256, 256, best_count, best_waste)) begin
      best_map   = MAP_RAM_256X256;
      best_count = tile_count(256, 256);
      best_waste = tile_waste(256, 256);
    end
    if (beats(128, 64, best_count, best_waste)) begin
      best_map = MAP_RAM_128X64;
    end
    return best_map;
  endfunction

  localparam int unsigned MAP = choose_map();

  // ELABORATION CHECKS
  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("wptr_ram_1rw: READ_LATENCY must be 1 or 2");
  end
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("wptr_ram_1rw: DEPTH must be at least 2 and WIDTH at least 1");
  end

  // A write cycle returns no data. read_data is not valid after a write until
  // the next read completes.
  logic read_enable;
  logic [WIDTH-1:0] read_data_s1;

  assign read_enable = enable && !write_enable;

  if (MAP == MAP_FLOPS) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        memory_q[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_s1 <= memory_q[address];
      end
    end

  end else begin : g_macros

    localparam int unsigned TILE_DEPTH = (MAP == MAP_RAM_2048X39) ? 2048 :
        (MAP == MAP_RAM_256X256) ? 256 : 128;
    localparam int unsigned TILE_WIDTH = (MAP == MAP_RAM_2048X39) ? 39 :
        (MAP == MAP_RAM_256X256) ? 256 : 64;
    localparam int unsigned TILE_ADDRESS_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;
    localparam int unsigned BANK_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_ADDRESS_W = BANK_W + TILE_ADDRESS_W;

    // ADDRESS SPLIT
    logic [WIDE_ADDRESS_W-1:0] address_wide;
    logic [TILE_ADDRESS_W-1:0] tile_address;
    logic [BANK_W-1:0] bank;
    logic [PADDED_WIDTH-1:0] write_data_padded;

    always_comb begin
      address_wide = '0;
      write_data_padded = '0;
      address_wide[ADDRESS_W-1:0] = address;
      write_data_padded[WIDTH-1:0] = write_data;
    end

    assign tile_address = address_wide[TILE_ADDRESS_W-1:0];
    assign bank = address_wide[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];

    // MACRO ARRAY
    logic [PADDED_WIDTH-1:0] row_read_data[ROWS];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && bank == BANK_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MAP == MAP_RAM_2048X39) begin : g_ram_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write_enable),
              .addr_in(tile_address),
              .wd_in(write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MAP == MAP_RAM_256X256) begin : g_ram_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write_enable),
              .addr_in(tile_address),
              .wd_in(write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_ram_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write_enable),
              .addr_in(tile_address),
              .wd_in(write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // BANK SELECT
    logic [BANK_W-1:0] read_bank_s1;
    logic [PADDED_WIDTH-1:0] bank_read_data;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_bank_s1 <= bank;
      end
    end

    assign bank_read_data = row_read_data[read_bank_s1];
    assign read_data_s1   = bank_read_data[WIDTH-1:0];

    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_read_padding;
      assign unused_read_padding = ^bank_read_data[PADDED_WIDTH-1:WIDTH];
    end

  end

  // OUTPUT STAGE
  if (READ_LATENCY == 2) begin : g_latency_2
    logic read_valid_s1;
    logic [WIDTH-1:0] read_data_s2;

    always_ff @(posedge clk) begin
      read_valid_s1 <= read_enable;
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        read_data_s2 <= read_data_s1;
      end
    end

    assign read_data = read_data_s2;
  end else begin : g_latency_1
    assign read_data = read_data_s1;
  end

endmodule
