// Single-port RAM built from flops or single-port RAM macros.
module wptr_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_LATENCY = 1,
    parameter bit INPUT_REGISTER = 1'b0,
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
  localparam wptr_pkg::ram_tile_t TILE_RAM_2048X39 = '{depth: 2048, width: 39};
  localparam wptr_pkg::ram_tile_t TILE_RAM_256X256 = '{depth: 256, width: 256};
  localparam wptr_pkg::ram_tile_t TILE_RAM_128X64 = '{depth: 128, width: 64};
  localparam wptr_pkg::ram_tiles_t TILES = {TILE_RAM_128X64, TILE_RAM_256X256, TILE_RAM_2048X39};

  localparam int unsigned MAP = wptr_pkg::ram_choose_map(DEPTH, WIDTH, FLAT, TILES);

  // ELABORATION CHECKS
  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("wptr_ram_1rw: READ_LATENCY must be 1 or 2");
  end
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("wptr_ram_1rw: DEPTH must be at least 2 and WIDTH at least 1");
  end

  // A write cycle returns no data. read_data is not valid after a write until
  // the next read completes.
  logic array_read_enable;
  logic [WIDTH-1:0] read_data_s1;

  typedef struct packed {
    logic                 enable;
    logic                 write_enable;
    logic [ADDRESS_W-1:0] address;
    logic [WIDTH-1:0]     write_data;
  } request_t;

  if (MAP == MAP_FLOPS) begin : g_flops

    request_t request_in;
    request_t array_request;

    assign request_in = '{
            enable: enable,
            write_enable: write_enable,
            address: address,
            write_data: write_data
        };

    wptr_ram_input_register #(
        .WIDTH($bits(request_t)),
        .REGISTER(INPUT_REGISTER)
    ) u_input_register (
        .clk(clk),
        .load(1'b1),
        .data_in(request_in),
        .data_out(array_request)
    );

    assign array_read_enable = array_request.enable && !array_request.write_enable;

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (array_request.enable && array_request.write_enable) begin
        memory_q[array_request.address] <= array_request.write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (array_read_enable) begin
        read_data_s1 <= memory_q[array_request.address];
      end
    end

  end else begin : g_macros

    localparam int unsigned TILE_DEPTH = TILES[MAP].depth;
    localparam int unsigned TILE_WIDTH = TILES[MAP].width;
    localparam int unsigned TILE_ADDRESS_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = wptr_pkg::ram_ceiling(DEPTH, TILE_DEPTH);
    localparam int unsigned COLUMNS = wptr_pkg::ram_ceiling(WIDTH, TILE_WIDTH);
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;
    localparam int unsigned BANK_W = wptr_pkg::ram_index_width(ROWS);
    localparam int unsigned WIDE_ADDRESS_W = BANK_W + TILE_ADDRESS_W;

    // COPY GROUPS
    localparam int unsigned ACCESS_ROWS = wptr_pkg::ram_access_rows(ROWS, COLUMNS, INPUT_REGISTER);
    localparam int unsigned ACCESS_GROUPS = wptr_pkg::ram_ceiling(ROWS, ACCESS_ROWS);
    localparam int unsigned DATA_ROWS = wptr_pkg::ram_data_rows(ROWS, INPUT_REGISTER);
    localparam int unsigned DATA_GROUPS = wptr_pkg::ram_ceiling(ROWS, DATA_ROWS);

    typedef struct packed {
      logic                      enable;
      logic                      write_enable;
      logic [WIDE_ADDRESS_W-1:0] address;
    } access_t;

    access_t access_in;
    logic [PADDED_WIDTH-1:0] write_data_in;

    always_comb begin
      access_in = '0;
      write_data_in = '0;
      access_in.enable = enable;
      access_in.write_enable = write_enable;
      access_in.address[ADDRESS_W-1:0] = address;
      write_data_in[WIDTH-1:0] = write_data;
    end

    // INPUT COPIES
    access_t [ACCESS_GROUPS-1:0] access_copy;
    logic [DATA_GROUPS-1:0][PADDED_WIDTH-1:0] write_data_copy;

    for (genvar group = 0; group < ACCESS_GROUPS; group++) begin : g_access
      wptr_ram_input_register #(
          .WIDTH($bits(access_t)),
          .REGISTER(INPUT_REGISTER)
      ) u_copy (
          .clk(clk),
          .load(1'b1),
          .data_in(access_in),
          .data_out(access_copy[group])
      );
    end

    for (genvar group = 0; group < DATA_GROUPS; group++) begin : g_data
      wptr_ram_input_register #(
          .WIDTH(PADDED_WIDTH),
          .REGISTER(INPUT_REGISTER)
      ) u_copy (
          .clk(clk),
          .load(1'b1),
          .data_in(write_data_in),
          .data_out(write_data_copy[group])
      );
    end

    assign array_read_enable = access_copy[0].enable && !access_copy[0].write_enable;

    // MACRO ARRAY
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int unsigned ACCESS_GROUP = row / ACCESS_ROWS;
      localparam int unsigned DATA_GROUP = row / DATA_ROWS;

      logic row_enable;
      logic [TILE_ADDRESS_W-1:0] tile_address;
      logic [BANK_W-1:0] bank;

      assign tile_address = access_copy[ACCESS_GROUP].address[TILE_ADDRESS_W-1:0];
      assign bank = access_copy[ACCESS_GROUP].address[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];
      assign row_enable = access_copy[ACCESS_GROUP].enable && bank == BANK_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MAP == MAP_RAM_2048X39) begin : g_ram_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(access_copy[ACCESS_GROUP].write_enable),
              .addr_in(tile_address),
              .wd_in(write_data_copy[DATA_GROUP][column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MAP == MAP_RAM_256X256) begin : g_ram_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(access_copy[ACCESS_GROUP].write_enable),
              .addr_in(tile_address),
              .wd_in(write_data_copy[DATA_GROUP][column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (MAP == MAP_RAM_128X64) begin : g_ram_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(access_copy[ACCESS_GROUP].write_enable),
              .addr_in(tile_address),
              .wd_in(write_data_copy[DATA_GROUP][column*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // BANK SELECT
    logic [ACCESS_GROUPS-1:0] select_read_enable;
    logic [ACCESS_GROUPS-1:0][BANK_W-1:0] select_read_bank;
    logic [ROWS-1:0][WIDTH-1:0] row_used_data;

    for (genvar group = 0; group < ACCESS_GROUPS; group++) begin : g_select_source
      assign select_read_enable[group] =
          access_copy[group].enable && !access_copy[group].write_enable;
      assign select_read_bank[group] = access_copy[group].address[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row_used
      assign row_used_data[row] = row_read_data[row][WIDTH-1:0];
    end

    wptr_ram_bank_select #(
        .ROWS(ROWS),
        .WIDTH(WIDTH),
        .SOURCES(ACCESS_GROUPS)
    ) u_bank_select (
        .clk(clk),
        .read_enable(select_read_enable),
        .read_bank(select_read_bank),
        .row_read_data(row_used_data),
        .read_data(read_data_s1)
    );

    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic [ROWS-1:0][PADDED_WIDTH-WIDTH-1:0] unused_read_padding;

      for (genvar row = 0; row < ROWS; row++) begin : g_padding_row
        assign unused_read_padding[row] = row_read_data[row][PADDED_WIDTH-1:WIDTH];
      end
    end

  end

  // OUTPUT STAGE
  if (READ_LATENCY == 2) begin : g_latency_2
    logic read_valid_s1;
    logic [WIDTH-1:0] read_data_s2;

    always_ff @(posedge clk) begin
      read_valid_s1 <= array_read_enable;
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        read_data_s2 <= read_data_s1;
      end
    end

    assign read_data = read_data_s2;
  end else begin : g_latency_1
    logic unused_read_enable;
    assign unused_read_enable = array_read_enable;
    assign read_data = read_data_s1;
  end

endmodule
