// Formal harness for wptr_egress_queue and its port streams with one watched record.
module wptr_egress_queue_formal
  import wptr_pkg::*;
#(
    parameter  int unsigned PORTS        = 4,
    parameter  int unsigned DEPTH        = 4,
    parameter  int unsigned ENTRY_W      = 3,
    localparam int unsigned PORT_W       = $clog2(PORTS),
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned BEAT_INDEX_W = $clog2(BEATS_PER_RECORD)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               hold,
    input logic               push_valid,
    input logic [ PORT_W-1:0] push_port,
    input logic [ENTRY_W-1:0] push_entry,
    input logic [  PORTS-1:0] tready,
    input logic               watch,
    input logic [ENTRY_W-1:0] tag
);

  logic [PORTS-1:0] push_ready;
  logic [PORTS-1:0] pop;
  logic [PORTS-1:0] head_valid;
  logic [PORTS-1:0][ENTRY_W-1:0] head_entry;
  logic [PORTS-1:0][COUNT_W-1:0] count;

  wptr_egress_queue #(
      .PORTS  (PORTS),
      .DEPTH  (DEPTH),
      .ENTRY_W(ENTRY_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_port(push_port),
      .push_entry(push_entry),
      .push_ready(push_ready),
      .pop(pop),
      .head_valid(head_valid),
      .head_entry(head_entry),
      .count(count)
  );

  // Each port pops at the last beat of its record, as in wptr_egress
  for (genvar port = 0; port < PORTS; port++) begin : g_stream
    logic [BEAT_INDEX_W-1:0] head_beat;
    logic tvalid;
    logic tlast;

    wptr_egress_stream u_stream (
        .clk(clk),
        .rst_n(rst_n),
        .hold(hold),
        .head_valid(head_valid[port]),
        .head_beat(head_beat),
        .tvalid(tvalid),
        .tready(tready[port]),
        .tlast(tlast),
        .record_done(pop[port])
    );
  end

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // MODEL COUNTS
  // The egress credits keep a full port from being pushed.
  logic [PORTS-1:0] push;
  logic [PORTS-1:0][COUNT_W-1:0] model_count_q;

  always_comb begin
    if (rst_n) begin
      assume (!push_valid || push_ready[push_port]);
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_model
    assign push[port] = push_valid && push_port == PORT_W'(port);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model_count_q[port] <= '0;
      end else if (push[port] != pop[port]) begin
        model_count_q[port] <= push[port] ? model_count_q[port] + 1'b1 : model_count_q[port] - 1'b1;
      end
    end

    assert property (@(posedge clk) !rst_n || count[port] == model_count_q[port]);

    assert property (@(posedge clk) !rst_n || head_valid[port] == (model_count_q[port] != '0));
  end

  // WATCHED RECORD
  // The solver picks the port, the push and its entry. The records pushed
  // ahead of it on its port are counted down as the port pops.
  logic [ENTRY_W-1:0] tag_q;
  logic watch_push;
  logic watch_held_q;
  logic watch_gone_q;
  logic [PORT_W-1:0] watch_port_q;
  logic [COUNT_W-1:0] watch_ahead_q;
  logic watch_pop;

  always_ff @(posedge clk) begin
    tag_q <= tag;
  end

  always_comb begin
    if (started_q) begin
      assume (tag == tag_q);
    end
  end

  assign watch_push = watch && push_valid && push_entry == tag && !watch_held_q && !watch_gone_q;
  assign watch_pop  = watch_held_q && pop[watch_port_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_held_q  <= 1'b0;
      watch_gone_q  <= 1'b0;
      watch_port_q  <= '0;
      watch_ahead_q <= '0;
    end else if (watch_push) begin
      watch_held_q  <= 1'b1;
      watch_port_q  <= push_port;
      watch_ahead_q <= model_count_q[push_port] - COUNT_W'(pop[push_port]);
    end else if (watch_pop) begin
      if (watch_ahead_q == '0) begin
        watch_held_q <= 1'b0;
        watch_gone_q <= 1'b1;
      end else begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  // ORDER
  assert property (@(posedge clk) !rst_n || !(watch_pop && watch_ahead_q == '0) ||
                   head_entry[watch_port_q] == tag_q);

  assert property (@(posedge clk) !rst_n || !watch_held_q ||
                   watch_ahead_q < model_count_q[watch_port_q]);

  // REACHABILITY
  // The watched record waits behind a full port while the other ports push.
  logic watch_behind_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_behind_full_q <= 1'b0;
    end else if (watch_push) begin
      watch_behind_full_q <= model_count_q[push_port] - COUNT_W'(pop[push_port]) ==
          COUNT_W'(DEPTH - 1);
    end
  end

  cover property (@(posedge clk) rst_n && watch_pop && watch_ahead_q == '0 && watch_behind_full_q);

  cover property (@(posedge clk) rst_n && watch_held_q && push_valid &&
                  push_port != watch_port_q && pop[watch_port_q]);

endmodule
