// RAM with one read and one write port, built from flops or register-file macros.
module wptr_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_LATENCY = 1,
    parameter bit DELAYED_WRITE = 1'b1,
    parameter bit INPUT_REGISTER = 1'b0,
    localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 read_enable,
    input  logic [ADDRESS_W-1:0] read_address,
    output logic [    WIDTH-1:0] read_data,
    input  logic                 write_enable,
    input  logic [ADDRESS_W-1:0] write_address,
    input  logic [    WIDTH-1:0] write_data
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
  localparam int unsigned MAP_RF_128X64 = 1;
  localparam int unsigned MAP_RF_64X64 = 2;
  localparam int unsigned MAP_RF_32X46 = 3;
  localparam wptr_pkg::ram_tile_t TILE_RF_128X64 = '{depth: 128, width: 64};
  localparam wptr_pkg::ram_tile_t TILE_RF_64X64 = '{depth: 64, width: 64};
  localparam wptr_pkg::ram_tile_t TILE_RF_32X46 = '{depth: 32, width: 46};
  localparam wptr_pkg::ram_tiles_t TILES = {TILE_RF_32X46, TILE_RF_64X64, TILE_RF_128X64};

  localparam int unsigned MAP = wptr_pkg::ram_choose_map(DEPTH, WIDTH, FLAT, TILES);

  // ELABORATION CHECKS
  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("wptr_ram_1r1w: READ_LATENCY must be 1 or 2");
  end
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("wptr_ram_1r1w: DEPTH must be at least 2 and WIDTH at least 1");
  end

  logic array_read_enable;
  logic [WIDTH-1:0] read_data_s1;

  typedef struct packed {
    logic                 valid;
    logic [ADDRESS_W-1:0] address;
    logic [WIDTH-1:0]     data;
  } write_request_t;

  write_request_t write_in;

  assign write_in = '{valid: write_enable, address: write_address, data: write_data};

  if (MAP == MAP_FLOPS) begin : g_flops

    typedef struct packed {
      logic                 enable;
      logic [ADDRESS_W-1:0] address;
    } read_request_t;

    read_request_t  read_in;
    read_request_t  array_read;
    write_request_t array_write;

    assign read_in = '{enable: read_enable, address: read_address};

    wptr_ram_input_register #(
        .WIDTH($bits(read_request_t)),
        .REGISTER(INPUT_REGISTER)
    ) u_read_register (
        .clk(clk),
        .load(1'b1),
        .data_in(read_in),
        .data_out(array_read)
    );

    wptr_ram_input_register #(
        .WIDTH($bits(write_request_t)),
        .REGISTER(INPUT_REGISTER)
    ) u_write_register (
        .clk(clk),
        .load(1'b1),
        .data_in(write_in),
        .data_out(array_write)
    );

    assign array_read_enable = array_read.enable;

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (array_write.valid) begin
        memory_q[array_write.address] <= array_write.data;
      end
    end

    always_ff @(posedge clk) begin
      if (array_read_enable) begin
        read_data_s1 <= memory_q[array_read.address];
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
      logic [WIDE_ADDRESS_W-1:0] address;
    } access_t;

    // READ COPIES
    access_t read_in;
    access_t [ACCESS_GROUPS-1:0] read_copy;

    always_comb begin
      read_in = '0;
      read_in.enable = read_enable;
      read_in.address[ADDRESS_W-1:0] = read_address;
    end

    for (genvar group = 0; group < ACCESS_GROUPS; group++) begin : g_read_access
      wptr_ram_input_register #(
          .WIDTH($bits(access_t)),
          .REGISTER(INPUT_REGISTER)
      ) u_copy (
          .clk(clk),
          .load(1'b1),
          .data_in(read_in),
          .data_out(read_copy[group])
      );
    end

    assign array_read_enable = read_copy[0].enable;

    // WRITE PATH
    // With DELAYED_WRITE, writes reach the macros one cycle late so that the
    // pending copies can supply old data when a read hits the word being
    // written, because the macro returns an unknown value for a same-word read
    // and write. With the input register as well, the request is registered
    // once before the copies.
    write_request_t write_source;

    wptr_ram_input_register #(
        .WIDTH($bits(write_request_t)),
        .REGISTER(INPUT_REGISTER && DELAYED_WRITE)
    ) u_write_request (
        .clk(clk),
        .load(1'b1),
        .data_in(write_in),
        .data_out(write_source)
    );

    access_t write_source_access;
    logic [PADDED_WIDTH-1:0] write_source_data;

    always_comb begin
      write_source_access = '0;
      write_source_data = '0;
      write_source_access.enable = write_source.valid;
      write_source_access.address[ADDRESS_W-1:0] = write_source.address;
      write_source_data[WIDTH-1:0] = write_source.data;
    end

    // WRITE COPIES
    // The copies of the input register load every cycle, so the write enable
    // does not fan out to their inputs. Without the input register, the
    // pending register loads its address and data on a write only. It has
    // no reset, so power-up may write one random word, which only touches
    // contents that are undefined anyway. With neither option the caller must
    // never read the word written on the same edge.
    localparam bit WRITE_REGISTER = INPUT_REGISTER || DELAYED_WRITE;

    logic write_load;
    access_t [ACCESS_GROUPS-1:0] write_copy;
    logic [DATA_GROUPS-1:0][PADDED_WIDTH-1:0] write_data_copy;

    assign write_load = INPUT_REGISTER || write_source_access.enable;

    for (genvar group = 0; group < ACCESS_GROUPS; group++) begin : g_write_access
      wptr_ram_input_register #(
          .WIDTH(1),
          .REGISTER(WRITE_REGISTER)
      ) u_enable_copy (
          .clk(clk),
          .load(1'b1),
          .data_in(write_source_access.enable),
          .data_out(write_copy[group].enable)
      );

      wptr_ram_input_register #(
          .WIDTH(WIDE_ADDRESS_W),
          .REGISTER(WRITE_REGISTER)
      ) u_address_copy (
          .clk(clk),
          .load(write_load),
          .data_in(write_source_access.address),
          .data_out(write_copy[group].address)
      );
    end

    for (genvar group = 0; group < DATA_GROUPS; group++) begin : g_write_data
      wptr_ram_input_register #(
          .WIDTH(PADDED_WIDTH),
          .REGISTER(WRITE_REGISTER)
      ) u_copy (
          .clk(clk),
          .load(write_load),
          .data_in(write_source_data),
          .data_out(write_data_copy[group])
      );
    end

    // MACRO ARRAY
    logic [ROWS-1:0][PADDED_WIDTH-1:0] row_read_data;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int unsigned ACCESS_GROUP = row / ACCESS_ROWS;
      localparam int unsigned DATA_GROUP = row / DATA_ROWS;

      logic row_read_enable;
      logic row_write_enable;
      logic [TILE_ADDRESS_W-1:0] read_tile_address;
      logic [TILE_ADDRESS_W-1:0] write_tile_address;
      logic [BANK_W-1:0] read_bank;
      logic [BANK_W-1:0] write_bank;

      assign read_tile_address = read_copy[ACCESS_GROUP].address[TILE_ADDRESS_W-1:0];
      assign write_tile_address = write_copy[ACCESS_GROUP].address[TILE_ADDRESS_W-1:0];
      assign read_bank = read_copy[ACCESS_GROUP].address[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];
      assign write_bank = write_copy[ACCESS_GROUP].address[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];
      assign row_read_enable = read_copy[ACCESS_GROUP].enable && read_bank == BANK_W'(row);
      assign row_write_enable = write_copy[ACCESS_GROUP].enable && write_bank == BANK_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MAP == MAP_RF_128X64) begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_read_enable),
              .raddr_in(read_tile_address),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in(row_write_enable),
              .waddr_in(write_tile_address),
              .wdata_in(write_data_copy[DATA_GROUP][column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in('1)
          );
        end else if (MAP == MAP_RF_64X64) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_read_enable),
              .raddr_in(read_tile_address),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in(row_write_enable),
              .waddr_in(write_tile_address),
              .wdata_in(write_data_copy[DATA_GROUP][column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in('1)
          );
        end else if (MAP == MAP_RF_32X46) begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_read_enable),
              .raddr_in(read_tile_address),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in(row_write_enable),
              .waddr_in(write_tile_address),
              .wdata_in(write_data_copy[DATA_GROUP][column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in('1)
          );
        end
      end
    end

    // BANK SELECT
    logic [ACCESS_GROUPS-1:0] select_read_enable;
    logic [ACCESS_GROUPS-1:0][BANK_W-1:0] select_read_bank;
    logic [ROWS-1:0][WIDTH-1:0] row_used_data;
    logic [WIDTH-1:0] bank_read_data;

    for (genvar group = 0; group < ACCESS_GROUPS; group++) begin : g_select_source
      assign select_read_enable[group] = read_copy[group].enable;
      assign select_read_bank[group]   = read_copy[group].address[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];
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
        .read_data(bank_read_data)
    );

    // BYPASS
    if (DELAYED_WRITE) begin : g_bypass
      logic bypass_hit_s1;
      logic [WIDTH-1:0] bypass_data_s1;

      always_ff @(posedge clk) begin
        if (read_copy[0].enable) begin
          bypass_hit_s1 <= write_copy[0].enable && write_copy[0].address == read_copy[0].address;
        end
        if (read_copy[0].enable && write_copy[0].enable) begin
          bypass_data_s1 <= write_data_copy[0][WIDTH-1:0];
        end
      end

      assign read_data_s1 = bypass_hit_s1 ? bypass_data_s1 : bank_read_data;
    end else begin : g_no_bypass
      assign read_data_s1 = bank_read_data;
    end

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
