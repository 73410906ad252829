// Bulk-load write bursts assembled into whole shadow-bank entries.
module wptr_bank_write
  import wptr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               write_allowed,
    input  logic               shadow_bank,
    input  logic        [ 3:0] s_axi_load_awid,
    input  logic        [31:0] s_axi_load_awaddr,
    input  logic        [ 7:0] s_axi_load_awlen,
    input  logic        [ 2:0] s_axi_load_awsize,
    input  logic        [ 1:0] s_axi_load_awburst,
    input  logic               s_axi_load_awvalid,
    output logic               s_axi_load_awready,
    input  logic        [63:0] s_axi_load_wdata,
    input  logic        [ 7:0] s_axi_load_wstrb,
    input  logic               s_axi_load_wvalid,
    output logic               s_axi_load_wready,
    output logic        [ 3:0] s_axi_load_bid,
    output logic        [ 1:0] s_axi_load_bresp,
    output logic               s_axi_load_bvalid,
    input  logic               s_axi_load_bready,
    output load_write_t        bank_load_write,
    output logic               write_active,
    output logic               write_may_issue
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [7:0] FULL_STROBE = 8'hFF;
  localparam int unsigned ENTRY_BEATS_MAX = LOAD_ENTRY_W / BEAT_W;
  localparam int unsigned ENTRY_BEAT_W = $clog2(ENTRY_BEATS_MAX);
  localparam int unsigned EXPONENT_LSB = 24;

  typedef struct packed {
    logic [3:0]  id;
    logic [7:0]  length;
    load_table_e table_id;
    logic        mapped;
    logic        shape_ok;
    logic [2:0]  beats_log2;
  } write_burst_t;

  // ADDRESS DECODE
  logic decode_mapped;
  logic decode_shape_ok;
  load_table_e decode_table;
  logic [15:0] decode_index;
  logic [2:0] decode_beats_log2;

  wptr_bank_decode u_decode (
      .address(s_axi_load_awaddr),
      .length(s_axi_load_awlen),
      .size(s_axi_load_awsize),
      .burst(s_axi_load_awburst),
      .mapped(decode_mapped),
      .shape_ok(decode_shape_ok),
      .table_id(decode_table),
      .first_index(decode_index),
      .beats_log2(decode_beats_log2)
  );

  // BURST STATE
  logic write_active_q;
  logic data_phase_q;
  logic bvalid_q;
  logic slverr_q;
  logic strobes_ok_q;
  write_burst_t burst_q;
  logic [7:0] beat_count_q;
  logic [ENTRY_BEAT_W-1:0] entry_beat_q;
  logic [15:0] entry_index_q;
  logic load_write_valid_q;
  load_table_e load_write_table_q;
  logic load_write_bank_q;
  logic [15:0] load_write_index_q;
  logic [LOAD_ENTRY_W-1:0] load_write_data_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic burst_good;
  logic last_beat;
  logic entry_last_beat;
  logic strobes_ok_next;
  exponent_t entry_exponent;
  logic exponent_ok;
  logic entry_ok;

  assign s_axi_load_awready = write_allowed && !write_active_q;
  assign s_axi_load_wready = data_phase_q;
  assign s_axi_load_bvalid = bvalid_q;
  assign s_axi_load_bid = burst_q.id;
  assign s_axi_load_bresp = !burst_q.mapped ? RESP_DECERR :
      (!burst_q.shape_ok || slverr_q) ? RESP_SLVERR : RESP_OKAY;

  assign aw_fire = s_axi_load_awvalid && s_axi_load_awready;
  assign w_fire = s_axi_load_wvalid && s_axi_load_wready;
  assign b_fire = s_axi_load_bvalid && s_axi_load_bready;
  assign burst_good = burst_q.mapped && burst_q.shape_ok;
  assign last_beat = beat_count_q == burst_q.length;
  assign entry_last_beat = entry_beat_q == ENTRY_BEAT_W'((1 << burst_q.beats_log2) - 1);
  assign strobes_ok_next = strobes_ok_q && s_axi_load_wstrb == FULL_STROBE;

  // Beat 0 of an instrument entry is already held when its last beat arrives.
  assign entry_exponent = load_write_data_q[EXPONENT_LSB+:EXPONENT_W];
  assign exponent_ok = burst_q.table_id != TABLE_INSTRUMENT ||
      (int'(entry_exponent) >= -9 && int'(entry_exponent) <= 0);
  assign entry_ok = strobes_ok_next && exponent_ok;

  assign write_active = write_active_q;
  assign write_may_issue = data_phase_q && burst_good && entry_last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_active_q <= 1'b0;
      data_phase_q <= 1'b0;
      bvalid_q <= 1'b0;
      slverr_q <= 1'b0;
      strobes_ok_q <= 1'b1;
      beat_count_q <= '0;
      entry_beat_q <= '0;
      load_write_valid_q <= 1'b0;
    end else begin
      load_write_valid_q <= 1'b0;

      if (aw_fire) begin
        write_active_q <= 1'b1;
        data_phase_q <= 1'b1;
        slverr_q <= 1'b0;
        strobes_ok_q <= 1'b1;
        beat_count_q <= '0;
        entry_beat_q <= '0;
      end

      if (w_fire) begin
        beat_count_q <= beat_count_q + 1'b1;
        if (last_beat) begin
          data_phase_q <= 1'b0;
          bvalid_q <= 1'b1;
        end
        if (burst_good) begin
          if (entry_last_beat) begin
            entry_beat_q <= '0;
            strobes_ok_q <= 1'b1;
            load_write_valid_q <= entry_ok;
            if (!entry_ok) begin
              slverr_q <= 1'b1;
            end
          end else begin
            entry_beat_q <= entry_beat_q + 1'b1;
            strobes_ok_q <= strobes_ok_next;
          end
        end
      end

      if (b_fire) begin
        bvalid_q <= 1'b0;
        write_active_q <= 1'b0;
      end
    end
  end

  // ENTRY ASSEMBLY
  // The load bus register collects the beats. The next entry's first beat
  // lands at the end of the cycle in which the entry is on the bus.
  always_ff @(posedge clk) begin
    if (aw_fire) begin
      burst_q <= '{
          id: s_axi_load_awid,
          length: s_axi_load_awlen,
          table_id: decode_table,
          mapped: decode_mapped,
          shape_ok: decode_shape_ok,
          beats_log2: decode_beats_log2
      };
      entry_index_q <= decode_index;
    end
    if (w_fire && burst_good) begin
      load_write_data_q[BEAT_W*entry_beat_q+:BEAT_W] <= s_axi_load_wdata;
      if (entry_last_beat) begin
        load_write_table_q <= burst_q.table_id;
        load_write_bank_q <= shadow_bank;
        load_write_index_q <= entry_index_q;
        entry_index_q <= entry_index_q + 1'b1;
      end
    end
  end

  assign bank_load_write = '{
          valid: load_write_valid_q,
          table_id: load_write_table_q,
          bank: load_write_bank_q,
          index: load_write_index_q,
          data: load_write_data_q
      };

endmodule
