// Assertions and per-port ordering scoreboards for wptr_egress_queue.
module wptr_egress_queue_checker #(
    parameter int unsigned PORTS     = 8,
    parameter int unsigned DEPTH     = 8,
    parameter int unsigned ENTRY_W   = 64,
    parameter int unsigned PORT_W    = 3,
    parameter int unsigned COUNT_W   = 4,
    parameter int unsigned ADDRESS_W = 6
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              push_valid,
    input logic [   PORT_W-1:0]              push_port,
    input logic [  ENTRY_W-1:0]              push_entry,
    input logic [    PORTS-1:0]              push_ready,
    input logic [    PORTS-1:0]              pop,
    input logic [    PORTS-1:0]              head_valid,
    input logic [    PORTS-1:0][ENTRY_W-1:0] head_entry,
    input logic [    PORTS-1:0][COUNT_W-1:0] count,
    input logic [    PORTS-1:0]              tail_valid_q,
    input logic [    PORTS-1:0][COUNT_W-1:0] waiting_q,
    input logic [    PORTS-1:0]              push_direct,
    input logic [    PORTS-1:0]              fetch_taken,
    input logic                              store_read,
    input logic [ADDRESS_W-1:0]              store_read_address,
    input logic                              store_write,
    input logic [ADDRESS_W-1:0]              store_write_address
);

  // STORE
  // The store is built without the delayed write, so a same-word read and
  // write would return an unknown value.
  assert property (@(posedge clk) disable iff (!rst_n)
      store_read && store_write |-> store_read_address != store_write_address)
  else $error("store read and write of word %0d on one edge", store_read_address);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(push_direct))
  else $error("two direct pushes in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_taken))
  else $error("two fetches taken in one cycle");

  // PORTS
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic push;
    logic [ENTRY_W-1:0] expected_queue[$];

    assign push = push_valid && push_port == PORT_W'(port) && push_ready[port];

    // Occupancy
    assert property (@(posedge clk) disable iff (!rst_n) count[port] <= COUNT_W'(DEPTH))
    else $error("port %0d: count %0d above depth", port, count[port]);

    assert property (@(posedge clk) disable iff (!rst_n)
        push_valid && push_port == PORT_W'(port) |-> push_ready[port])
    else $error("port %0d: push while full", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        push_ready[port] == (count[port] < COUNT_W'(DEPTH)))
    else $error("port %0d: push_ready %b at count %0d", port, push_ready[port], count[port]);

    assert property (@(posedge clk) disable iff (!rst_n) pop[port] |-> head_valid[port])
    else $error("port %0d: pop while empty", port);

    // Gaps at the port would move first beats, so the head must be filled
    // whenever the port holds an entry.
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[port] == (count[port] != '0))
    else $error("port %0d: head valid %b at count %0d", port, head_valid[port], count[port]);

    assert property (@(posedge clk) disable iff (!rst_n) tail_valid_q[port] |-> head_valid[port])
    else $error("port %0d: tail valid without a head", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        32'(head_valid[port]) + 32'(tail_valid_q[port]) + 32'(waiting_q[port]) == 32'(count[port]))
    else
      $error(
          "port %0d: head %b, tail %b and %0d waiting for count %0d",
          port,
          head_valid[port],
          tail_valid_q[port],
          waiting_q[port],
          count[port]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        push && !pop[port] |=> count[port] == $past(
        count[port]
    ) + 1'b1)
    else $error("port %0d: count missed a push", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        pop[port] && !push |=> count[port] == $past(
        count[port]
    ) - 1'b1)
    else $error("port %0d: count missed a pop", port);

    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[port] && !pop[port] |=> head_valid[port] && $stable(
        head_entry[port]
    ))
    else $error("port %0d: head changed before its pop", port);

    // Watched record
    // The first push that finds no record watched becomes the watched one,
    // and the pushes ahead of it on the port are counted down by its pops.
    logic watch_held_q;
    logic [ENTRY_W-1:0] watch_entry_q;
    logic [COUNT_W-1:0] watch_ahead_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watch_held_q  <= 1'b0;
        watch_ahead_q <= '0;
      end else if (watch_held_q && pop[port]) begin
        if (watch_ahead_q == '0) begin
          watch_held_q <= 1'b0;
        end else begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
      end else if (!watch_held_q && push) begin
        watch_held_q  <= 1'b1;
        watch_ahead_q <= count[port] - COUNT_W'(pop[port]);
      end
    end

    always_ff @(posedge clk) begin
      if (!watch_held_q && push) begin
        watch_entry_q <= push_entry;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        watch_held_q && pop[port] && watch_ahead_q == '0 |-> head_entry[port] == watch_entry_q)
    else $error("port %0d: watched record %h left as %h", port, watch_entry_q, head_entry[port]);

    assert property (@(posedge clk) disable iff (!rst_n)
        watch_held_q |-> watch_ahead_q < count[port])
    else $error("port %0d: watched record lost with %0d ahead", port, watch_ahead_q);

    // Ordering
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_queue.delete();
      end else begin
        if (pop[port]) begin
          assert (expected_queue.size() != 0 && head_entry[port] == expected_queue[0])
          else $error("port %0d: pop of %h out of order", port, head_entry[port]);
          if (expected_queue.size() != 0) begin
            void'(expected_queue.pop_front());
          end
        end
        if (push) begin
          expected_queue.push_back(push_entry);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert (expected_queue.size() == int'(count[port]))
        else
          $error(
              "port %0d: count %0d but %0d entries held", port, count[port], expected_queue.size()
          );
      end
    end
  end

endmodule

bind wptr_egress_queue wptr_egress_queue_checker #(
    .PORTS(PORTS),
    .DEPTH(DEPTH),
    .ENTRY_W(ENTRY_W),
    .PORT_W(PORT_W),
    .COUNT_W(COUNT_W),
    .ADDRESS_W(STORE_ADDRESS_W)
) u_wptr_egress_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_port(push_port),
    .push_entry(push_entry),
    .push_ready(push_ready),
    .pop(pop),
    .head_valid(head_valid),
    .head_entry(head_entry),
    .count(count),
    .tail_valid_q(tail_valid_q),
    .waiting_q(waiting_q),
    .push_direct(push_direct),
    .fetch_taken(fetch_taken),
    .store_read(store_read),
    .store_read_address(store_read_address),
    .store_write(store_write),
    .store_write_address(store_write_address)
);
