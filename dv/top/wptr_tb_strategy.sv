// Strategy engine: new orders, cancels and replaces on one session.
module wptr_tb_strategy #(
    parameter int unsigned PORT = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle_now,
    output logic [63:0] strategy_tdata,
    output logic        strategy_tvalid,
    input  logic        strategy_tready,
    output logic        strategy_tlast,
    input  logic [63:0] response_tdata,
    input  logic        response_tvalid,
    output logic        response_tready,
    input  logic        response_tlast
);

  import wptr_model_types_pkg::*;
  import wptr_tb_pkg::*;

  typedef struct {
    logic [63:0] client_id;
    logic [2:0]  venue;
    logic [15:0] instrument;
    logic [11:0] account;
    logic        side;
    logic [63:0] price;
    logic [39:0] quantity;
  } sent_order_t;

  // TRAFFIC KNOBS
  int unsigned cancel_percent = 20;
  int unsigned replace_percent = 20;
  int unsigned idle_max = 4;
  int unsigned instruments = 8;
  int unsigned accounts = 8;
  logic [63:0] reference_price = 64'd1000;
  logic [63:0] client_next = 64'd1;

  sent_order_t sent[$];

  wptr_tb_stream_source #(
      .IS_REPORT(1'b0),
      .INDEX    (PORT)
  ) u_source (
      .clk      (clk),
      .rst_n    (rst_n),
      .cycle_now(cycle_now),
      .tdata    (strategy_tdata),
      .tvalid   (strategy_tvalid),
      .tready   (strategy_tready),
      .tlast    (strategy_tlast)
  );

  wptr_tb_stream_sink #(
      .IS_RESPONSE(1'b1),
      .INDEX      (PORT)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .cycle_now(cycle_now),
      .tdata    (response_tdata),
      .tvalid   (response_tvalid),
      .tready   (response_tready),
      .tlast    (response_tlast)
  );

  // Client IDs are unique per session, tagged with the port in the top byte
  function automatic logic [63:0] next_client_id();
    logic [63:0] value = {8'(PORT), 56'(client_next)};
    client_next++;
    return value;
  endfunction

  task automatic new_order(input logic [2:0] venue, input logic [15:0] instrument,
                           input logic [11:0] account, input logic side, input logic [63:0] price,
                           input logic [39:0] quantity);
    sent_order_t order;
    ingress_record_t record;
    order.client_id = next_client_id();
    order.venue = venue;
    order.instrument = instrument;
    order.account = account;
    order.side = side;
    order.price = price;
    order.quantity = quantity;
    record = strategy_record(
        TYPE_NEW,
        side,
        venue,
        instrument,
        account,
        order.client_id,
        price,
        quantity,
        {
          32'(PORT), 32'(order.client_id)
        }
    );
    sent.push_back(order);
    u_source.send_record(record.beats);
  endtask

  task automatic cancel(input sent_order_t order);
    ingress_record_t record = strategy_record(
        TYPE_CANCEL,
        order.side,
        order.venue,
        order.instrument,
        order.account,
        order.client_id,
        '0,
        '0,
        64'hC000 | 64'(PORT)
    );
    u_source.send_record(record.beats);
  endtask

  task automatic replace(input sent_order_t order, input logic [63:0] price,
                         input logic [39:0] total);
    ingress_record_t record = strategy_record(
        TYPE_REPLACE,
        order.side,
        order.venue,
        order.instrument,
        order.account,
        order.client_id,
        price,
        total,
        64'hE000 | 64'(PORT)
    );
    u_source.send_record(record.beats);
  endtask

  // New orders back to back, spread over venues, instruments and accounts
  task automatic traffic_new(input int unsigned records);
    for (int unsigned number = 0; number < records; number++) begin
      new_order(3'((number + PORT) % VENUES), 16'(number % instruments),
                12'((number + PORT) % accounts), 1'(number % 2), reference_price, 40'd1);
      if (sent.size() > 64) void'(sent.pop_front());
    end
  endtask

  // Random mix over recently sent orders
  task automatic traffic(input int unsigned records);
    for (int unsigned number = 0; number < records; number++) begin
      int unsigned pick = $urandom % 100;
      repeat ($urandom % (idle_max + 1)) @(posedge clk);
      if (sent.size() > 0 && pick < cancel_percent) begin
        cancel(sent[$urandom%sent.size()]);
      end else if (sent.size() > 0 && pick < cancel_percent + replace_percent) begin
        sent_order_t order = sent[$urandom%sent.size()];
        replace(order, reference_price + 64'($urandom % 5), 40'(1 + $urandom % 20));
      end else begin
        new_order(3'($urandom % VENUES), 16'($urandom % instruments), 12'($urandom % accounts),
                  1'($urandom % 2), reference_price + 64'($urandom % 5), 40'(1 + $urandom % 20));
      end
      if (sent.size() > 64) void'(sent.pop_front());
    end
  endtask

endmodule
