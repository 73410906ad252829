// Bulk-load read bursts answered from the shadow bank, one entry at a time.
module wptr_bank_read
  import wptr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          read_allowed,
    input  logic                          issue_allowed,
    input  logic                          shadow_bank,
    input  logic       [             3:0] s_axi_load_arid,
    input  logic       [            31:0] s_axi_load_araddr,
    input  logic       [             7:0] s_axi_load_arlen,
    input  logic       [             2:0] s_axi_load_arsize,
    input  logic       [             1:0] s_axi_load_arburst,
    input  logic                          s_axi_load_arvalid,
    output logic                          s_axi_load_arready,
    output logic       [             3:0] s_axi_load_rid,
    output logic       [            63:0] s_axi_load_rdata,
    output logic       [             1:0] s_axi_load_rresp,
    output logic                          s_axi_load_rlast,
    output logic                          s_axi_load_rvalid,
    input  logic                          s_axi_load_rready,
    output load_read_t                    bank_load_read,
    input  logic       [LOAD_ENTRY_W-1:0] instrument_bank_read_data,
    input  logic       [LOAD_ENTRY_W-1:0] account_bank_read_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned ENTRY_BEATS_MAX = LOAD_ENTRY_W / BEAT_W;
  localparam int unsigned ENTRY_BEAT_W = $clog2(ENTRY_BEATS_MAX);
  localparam int unsigned RETURN_STAGES = LOAD_READ_LATENCY;

  typedef struct packed {
    logic [3:0]  id;
    logic [7:0]  length;
    load_table_e table_id;
    logic        good;
    logic [1:0]  resp;
    logic [2:0]  beats_log2;
  } read_burst_t;

  // ADDRESS DECODE
  logic decode_mapped;
  logic decode_shape_ok;
  load_table_e decode_table;
  logic [15:0] decode_index;
  logic [2:0] decode_beats_log2;
  logic [8:0] decode_entries;

  wptr_bank_decode u_decode (
      .address(s_axi_load_araddr),
      .length(s_axi_load_arlen),
      .size(s_axi_load_arsize),
      .burst(s_axi_load_arburst),
      .mapped(decode_mapped),
      .shape_ok(decode_shape_ok),
      .table_id(decode_table),
      .first_index(decode_index),
      .beats_log2(decode_beats_log2)
  );

  assign decode_entries = ({1'b0, s_axi_load_arlen} + 9'd1) >> decode_beats_log2;

  // BURST STATE
  logic read_active_q;
  read_burst_t burst_q;
  logic [7:0] beat_count_q;
  logic [8:0] issue_left_q;
  logic [15:0] issue_index_q;
  logic [RETURN_STAGES-1:0] return_q;
  logic buffer_valid_q;
  logic [ENTRY_BEAT_W-1:0] buffer_beat_q;
  logic [LOAD_ENTRY_W-1:0] buffer_q;
  logic load_read_valid_q;
  load_table_e load_read_table_q;
  logic load_read_bank_q;
  logic [15:0] load_read_index_q;
  logic ar_fire;
  logic r_fire;
  logic issue;
  logic return_valid;
  logic buffer_last_beat;

  assign s_axi_load_arready = read_allowed && !read_active_q;
  assign s_axi_load_rvalid = read_active_q && (!burst_q.good || buffer_valid_q);
  assign s_axi_load_rid = burst_q.id;
  assign s_axi_load_rresp = burst_q.resp;
  assign s_axi_load_rlast = beat_count_q == burst_q.length;
  assign s_axi_load_rdata = burst_q.good ? buffer_q[BEAT_W-1:0] : '0;

  assign ar_fire = s_axi_load_arvalid && s_axi_load_arready;
  assign r_fire = s_axi_load_rvalid && s_axi_load_rready;
  assign return_valid = return_q[RETURN_STAGES-1];
  assign buffer_last_beat = buffer_beat_q == ENTRY_BEAT_W'((1 << burst_q.beats_log2) - 1);

  // One entry is read at a time and only into an empty buffer, so a return
  // always finds room. Issue stops during a commit drain, and a burst that
  // spans a commit reads its remaining entries from the new shadow bank.
  assign issue = read_active_q && issue_left_q != '0 && !buffer_valid_q && !load_read_valid_q &&
      return_q == '0 && issue_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      beat_count_q <= '0;
      issue_left_q <= '0;
      return_q <= '0;
      buffer_valid_q <= 1'b0;
      buffer_beat_q <= '0;
      load_read_valid_q <= 1'b0;
    end else begin
      load_read_valid_q <= issue;
      return_q <= {return_q[RETURN_STAGES-2:0], load_read_valid_q};

      if (ar_fire) begin
        read_active_q <= 1'b1;
        beat_count_q  <= '0;
        issue_left_q  <= (decode_mapped && decode_shape_ok) ? decode_entries : '0;
      end

      if (issue) begin
        issue_left_q <= issue_left_q - 1'b1;
      end

      if (return_valid) begin
        buffer_valid_q <= 1'b1;
        buffer_beat_q  <= '0;
      end

      if (r_fire) begin
        beat_count_q <= beat_count_q + 1'b1;
        if (s_axi_load_rlast) begin
          read_active_q <= 1'b0;
        end
        if (burst_q.good) begin
          buffer_beat_q <= buffer_beat_q + 1'b1;
          if (buffer_last_beat) begin
            buffer_valid_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      burst_q <= '{
          id: s_axi_load_arid,
          length: s_axi_load_arlen,
          table_id: decode_table,
          good: decode_mapped && decode_shape_ok,
          resp: !decode_mapped ? RESP_DECERR : !decode_shape_ok ? RESP_SLVERR : RESP_OKAY,
          beats_log2: decode_beats_log2
      };
      issue_index_q <= decode_index;
    end
    if (issue) begin
      load_read_table_q <= burst_q.table_id;
      load_read_bank_q <= shadow_bank;
      load_read_index_q <= issue_index_q;
      issue_index_q <= issue_index_q + 1'b1;
    end
    if (return_valid) begin
      buffer_q <= (burst_q.table_id == TABLE_INSTRUMENT || burst_q.table_id == TABLE_TICK_BAND) ?
          instrument_bank_read_data : account_bank_read_data;
    end else if (r_fire && burst_q.good) begin
      buffer_q <= buffer_q >> BEAT_W;
    end
  end

  assign bank_load_read = '{
          valid: load_read_valid_q,
          table_id: load_read_table_q,
          bank: load_read_bank_q,
          index: load_read_index_q
      };

endmodule
