// RAM with one read and one write port, built from flops or register-file macros.
module wptr_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_LATENCY = 1,
    parameter bit DELAYED_WRITE = 1'b1,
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
  localparam int unsigned MAP_RF_128X64 = 1;
  localparam int unsigned MAP_RF_64X64 = 2;
  localparam int unsigned MAP_RF_32X46 = 3;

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
    int unsigned best_map = MAP_RF_128X64;
    int unsigned best_count = tile_count(128, 64);
    int unsigned best_waste = tile_waste(128, 64);
    if (FLAT || DEPTH * WIDTH <= FLOP_LIMIT_BITS) return MAP_FLOPS;
    if (beats(64, 64, best_count, best_waste)) begin
      best_map   = MAP_RF_64X64;
      best_count = tile_count(64, 64);
      best_waste = tile_waste(64, 64);
    end
    if (beats(32, 46, best_count, best_waste)) begin
      best_map = MAP_RF_32X46;
    end
    return best_map;
  endfunction

  localparam int unsigned MAP = choose_map();

  // ELABORATION CHECKS
  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("wptr_ram_1r1w: READ_LATENCY must be 1 or 2");
  end
  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("wptr_ram_1r1w: DEPTH must be at least 2 and WIDTH at least 1");
  end

  logic [WIDTH-1:0] read_data_s1;

  if (MAP == MAP_FLOPS) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory_q[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_s1 <= memory_q[read_address];
      end
    end

  end else begin : g_macros

    localparam int unsigned TILE_DEPTH = (MAP == MAP_RF_128X64) ? 128 :
        (MAP == MAP_RF_64X64) ? 64 : 32;
    localparam int unsigned TILE_WIDTH = (MAP == MAP_RF_32X46) ? 46 : 64;
    localparam int unsigned TILE_ADDRESS_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;
    localparam int unsigned BANK_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_ADDRESS_W = BANK_W + TILE_ADDRESS_W;

    // WRITE PATH
    logic macro_write_enable;
    logic [ADDRESS_W-1:0] macro_write_address;
    logic [WIDTH-1:0] macro_write_data;

    if (DELAYED_WRITE) begin : g_delayed_write
      typedef struct packed {
        logic                 valid;
        logic [ADDRESS_W-1:0] address;
        logic [WIDTH-1:0]     data;
      } pending_write_t;

      // Writes reach the macros one cycle late so that the pending register
      // can supply old data when a read hits the word being written, because
      // the macro returns an unknown value for a same-word read and write.
      // The register has no reset, so power-up may write one random word,
      // which only touches contents that are undefined anyway.
      pending_write_t pending_q;

      always_ff @(posedge clk) begin
        pending_q.valid <= write_enable;
        if (write_enable) begin
          pending_q.address <= write_address;
          pending_q.data <= write_data;
        end
      end

      assign macro_write_enable  = pending_q.valid;
      assign macro_write_address = pending_q.address;
      assign macro_write_data    = pending_q.data;
    end else begin : g_direct_write
      // The caller must never read the word written on the same edge
      assign macro_write_enable  = write_enable;
      assign macro_write_address = write_address;
      assign macro_write_data    = write_data;
    end

    // ADDRESS SPLIT
    logic [WIDE_ADDRESS_W-1:0] read_address_wide;
    logic [WIDE_ADDRESS_W-1:0] write_address_wide;
    logic [TILE_ADDRESS_W-1:0] read_tile_address;
    logic [TILE_ADDRESS_W-1:0] write_tile_address;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_W-1:0] write_bank;
    logic [PADDED_WIDTH-1:0] write_data_padded;

    always_comb begin
      read_address_wide = '0;
      write_address_wide = '0;
      write_data_padded = '0;
      read_address_wide[ADDRESS_W-1:0] = read_address;
      write_address_wide[ADDRESS_W-1:0] = macro_write_address;
      write_data_padded[WIDTH-1:0] = macro_write_data;
    end

    assign read_tile_address = read_address_wide[TILE_ADDRESS_W-1:0];
    assign write_tile_address = write_address_wide[TILE_ADDRESS_W-1:0];
    assign read_bank = read_address_wide[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];
    assign write_bank = write_address_wide[WIDE_ADDRESS_W-1:TILE_ADDRESS_W];

    // MACRO ARRAY
    logic [PADDED_WIDTH-1:0] row_read_data[ROWS];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read_enable;
      logic row_write_enable;

      assign row_read_enable  = read_enable && read_bank == BANK_W'(row);
      assign row_write_enable = macro_write_enable && write_bank == BANK_W'(row);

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
              .wdata_in(write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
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
              .wdata_in(write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in('1)
          );
        end else begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(row_read_enable),
              .raddr_in(read_tile_address),
              .rdata_out(row_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in(row_write_enable),
              .waddr_in(write_tile_address),
              .wdata_in(write_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in('1)
          );
        end
      end
    end

    // BANK SELECT AND BYPASS
    logic [BANK_W-1:0] read_bank_s1;
    logic [PADDED_WIDTH-1:0] bank_read_data;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_bank_s1 <= read_bank;
      end
    end

    assign bank_read_data = row_read_data[read_bank_s1];

    if (DELAYED_WRITE) begin : g_bypass
      logic bypass_hit_s1;
      logic [WIDTH-1:0] bypass_data_s1;

      always_ff @(posedge clk) begin
        if (read_enable) begin
          bypass_hit_s1 <= macro_write_enable && macro_write_address == read_address;
        end
        if (read_enable && macro_write_enable) begin
          bypass_data_s1 <= macro_write_data;
        end
      end

      assign read_data_s1 = bypass_hit_s1 ? bypass_data_s1 : bank_read_data[WIDTH-1:0];
    end else begin : g_no_bypass
      assign read_data_s1 = bank_read_data[WIDTH-1:0];
    end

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
