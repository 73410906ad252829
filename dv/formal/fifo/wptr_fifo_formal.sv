// Formal harness for wptr_fifo with one tracked word.
module wptr_fifo_formal #(
    parameter  int unsigned WIDTH   = 3,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic [WIDTH-1:0] tag
);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] free;

  wptr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count),
      .free(free)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // MODEL COUNT
  logic push;
  logic pop;
  logic [COUNT_W-1:0] model_count_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (push != pop) begin
      model_count_q <= push ? model_count_q + 1'b1 : model_count_q - 1'b1;
    end
  end

  // TRACKED WORD
  // The tag is a free input held for the whole run, so the solver picks its
  // value. Only one push ever carries it, so its pop identifies that push.
  logic [WIDTH-1:0] tag_q;
  logic tracked_push;
  logic tracked_held_q;
  logic tracked_gone_q;
  logic [COUNT_W-1:0] ahead_q;  // words in front of the tracked word

  always_ff @(posedge clk) begin
    tag_q <= tag;
  end

  always_comb begin
    if (started_q) begin
      assume (tag == tag_q);
    end
  end

  assign tracked_push = push && in_data == tag;

  always_comb begin
    assume (!(tracked_push && (tracked_held_q || tracked_gone_q)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_held_q <= 1'b0;
      tracked_gone_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      if (tracked_push) begin
        tracked_held_q <= 1'b1;
        ahead_q <= model_count_q - COUNT_W'(pop);
      end else if (tracked_held_q && pop) begin
        if (ahead_q == '0) begin
          tracked_held_q <= 1'b0;
          tracked_gone_q <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // ORDER
  assert property (@(posedge clk) !rst_n || !(pop && out_data == tag) ||
                   (tracked_held_q && ahead_q == '0));

  assert property (@(posedge clk) !rst_n || !(pop && tracked_held_q && ahead_q == '0) ||
                   out_data == tag);

  assert property (@(posedge clk) !rst_n || !tracked_held_q || ahead_q < model_count_q);

  // FULL AND EMPTY
  assert property (@(posedge clk) !rst_n || count == model_count_q);

  assert property (@(posedge clk) !rst_n || free == COUNT_W'(DEPTH) - model_count_q);

  assert property (@(posedge clk) !rst_n || in_ready == (model_count_q != COUNT_W'(DEPTH)));

  assert property (@(posedge clk) !rst_n || out_valid == (model_count_q != '0));

  assert property (@(posedge clk) !rst_n || !(in_valid && in_ready &&
                   model_count_q == COUNT_W'(DEPTH)));

  // REACHABILITY
  // The tracked word enters behind a full store and still leaves in place.
  logic tracked_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_last_q <= 1'b0;
    end else if (tracked_push) begin
      tracked_last_q <= model_count_q - COUNT_W'(pop) == COUNT_W'(DEPTH - 1);
    end
  end

  cover property (@(posedge clk) rst_n && pop && tracked_held_q && ahead_q == '0 && tracked_last_q);

  cover property (@(posedge clk) rst_n && push && pop && model_count_q == COUNT_W'(DEPTH - 1));

endmodule
