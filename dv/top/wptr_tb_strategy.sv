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
  int unsigned malformed_percent = 0;
  int unsigned odd_percent = 0;  // duplicates, unknown orders, wild prices and sizes
  int unsigned idle_max = 4;
  int unsigned instruments = 8;
  int unsigned accounts = 8;
  int unsigned mixed_percent = 0;  // instrument or account from the mixed entries
  int unsigned mixed_first = 16;
  int unsigned mixed_entries = 8;
  int unsigned quantity_max = 20;
  int unsigned price_spread = 5;
  logic [63:0] reference_price = 64'd1000;
  logic [63:0] client_next = 64'd1;

  sent_order_t sent[$];
  int unsigned records_sent;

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

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Client IDs are unique per session, tagged with the port in the top byte
  function automatic logic [63:0] next_client_id();
    logic [63:0] value = {8'(PORT), 56'(client_next)};
    client_next++;
    return value;
  endfunction

  function automatic logic [63:0] tag_of(input logic [7:0] kind, input logic [63:0] client_id);
    return {8'(PORT), kind, 16'(records_sent), 32'(client_id)};
  endfunction

  task automatic send_strategy(input ingress_record_t record);
    /*verilator no_inline_task*/
    records_sent++;
    u_source.send_record(record.beats);
  endtask

  task automatic new_order(input logic [2:0] venue, input logic [15:0] instrument,
                           input logic [11:0] account, input logic side, input logic [63:0] price,
                           input logic [39:0] quantity);
    /*verilator no_inline_task*/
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
        tag_of(
            TYPE_NEW, order.client_id)
    );
    sent.push_back(order);
    send_strategy(record);
  endtask

  task automatic cancel(input sent_order_t order);
    /*verilator no_inline_task*/
    ingress_record_t record = strategy_record(
        TYPE_CANCEL,
        order.side,
        order.venue,
        order.instrument,
        order.account,
        order.client_id,
        '0,
        '0,
        tag_of(
            TYPE_CANCEL, order.client_id)
    );
    send_strategy(record);
  endtask

  task automatic replace(input sent_order_t order, input logic [63:0] price,
                         input logic [39:0] total);
    /*verilator no_inline_task*/
    ingress_record_t record = strategy_record(
        TYPE_REPLACE,
        order.side,
        order.venue,
        order.instrument,
        order.account,
        order.client_id,
        price,
        total,
        tag_of(
            TYPE_REPLACE, order.client_id)
    );
    send_strategy(record);
  endtask

  // Malformed in one of several ways, sent as the gate will see it
  task automatic malformed();
    /*verilator no_inline_task*/
    ingress_record_t record = strategy_record(
        TYPE_NEW,
        1'($urandom % 2),
        3'($urandom % VENUES),
        16'($urandom % instruments),
        12'($urandom % accounts),
        next_client_id(),
        reference_price,
        40'd1,
        tag_of(
            8'hFF, 64'(records_sent))
    );
    int unsigned pick = $urandom % 7;
    records_sent++;
    case (pick)
      0: record.beats[0][7:0] = 8'h05;
      1: record.beats[0][16+$urandom%3] = 1'b1;
      2: record.beats[5+$urandom%3] = 64'd1;
      3: record.beats[3] = '0;
      4: record.beats[3][40+$urandom%24] = 1'b1;
      default: ;
    endcase
    if (pick == 5) u_source.send(record.beats, 1 + $urandom % 7, 1'b1, 0);
    else if (pick == 6) u_source.send(record.beats, 8, 1'b0, 1 + $urandom % 3);
    else u_source.send_record(record.beats);
  endtask

  function automatic logic [63:0] random_price();
    logic [63:0] offset = 64'(int'($urandom % (price_spread + 1)));
    if (chance(odd_percent)) begin
      case ($urandom % 3)
        0: return reference_price * 64'd3;
        1: return -reference_price;
        default: return 64'h7FFF_FFFF_FFFF_FFFF;
      endcase
    end
    return reference_price + offset;
  endfunction

  function automatic logic [39:0] random_quantity();
    if (chance(odd_percent)) return 40'd2_000_000;
    return 40'(int'(1 + $urandom % quantity_max));
  endfunction

  // New orders back to back, spread over venues, instruments and accounts
  task automatic traffic_new(input int unsigned records);
    /*verilator no_inline_task*/
    for (int unsigned number = 0; number < records; number++) begin
      new_order(3'((number + PORT) % VENUES), 16'(number % instruments),
                12'((number + PORT) % accounts), 1'(number % 2), reference_price, 40'd1);
      if (sent.size() > 64) void'(sent.pop_front());
    end
  endtask

  // Random mix over recently sent orders
  task automatic traffic(input int unsigned records);
    /*verilator no_inline_task*/
    for (int unsigned number = 0; number < records; number++) begin
      int unsigned pick = $urandom % 100;
      repeat ($urandom % (idle_max + 1)) @(posedge clk);
      if (chance(malformed_percent)) begin
        malformed();
      end else if (sent.size() > 0 && pick < cancel_percent) begin
        sent_order_t order = sent[$urandom%sent.size()];
        if (chance(odd_percent)) order.client_id = order.client_id ^ 64'h0080_0000_0000_0000;
        if (chance(odd_percent)) order.side = !order.side;
        cancel(order);
      end else if (sent.size() > 0 && pick < cancel_percent + replace_percent) begin
        sent_order_t order = sent[$urandom%sent.size()];
        if (chance(odd_percent)) order.venue = order.venue + 3'd1;
        replace(order, random_price(), random_quantity());
      end else if (sent.size() > 0 && chance(odd_percent)) begin
        sent_order_t order = sent[$urandom%sent.size()];
        ingress_record_t record = strategy_record(
            TYPE_NEW,
            order.side,
            order.venue,
            order.instrument,
            order.account,
            order.client_id,
            order.price,
            order.quantity,
            tag_of(
                TYPE_NEW, order.client_id)
        );
        send_strategy(record);
      end else begin
        int unsigned instrument = $urandom % instruments;
        int unsigned account = $urandom % accounts;
        if (chance(mixed_percent)) instrument = mixed_first + $urandom % mixed_entries;
        if (chance(mixed_percent)) account = mixed_first + $urandom % mixed_entries;
        new_order(3'($urandom % VENUES), 16'(instrument), 12'(account), 1'($urandom % 2),
                  random_price(), random_quantity());
      end
      if (sent.size() > 64) void'(sent.pop_front());
    end
  endtask

endmodule
