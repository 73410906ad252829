// Random traffic for one wptr_ram_1rw against a reference array.
module wptr_ram_1rw_harness #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned READ_LATENCY = 1,
    parameter int unsigned EXPECTED_MAP = 0,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned ADDRESS_W = $clog2(DEPTH);

  typedef struct {
    bit valid;
    bit defined;
    logic [WIDTH-1:0] data;
  } read_t;

  logic enable;
  logic write_enable;
  logic [ADDRESS_W-1:0] address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  wptr_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_ram (
      .clk(clk),
      .enable(enable),
      .write_enable(write_enable),
      .address(address),
      .write_data(write_data),
      .read_data(read_data)
  );

  // REFERENCE
  logic [WIDTH-1:0] reference[DEPTH];
  bit written[DEPTH];
  read_t issued[$];
  read_t last_read;
  int unsigned reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Checks the output after an edge, then queues the next inputs. read_data
  // is only promised until the next write, so a write ends the hold check.
  // A read already in flight still completes with good data.
  task automatic step(input bit do_enable, input bit do_write, input logic [ADDRESS_W-1:0] addr,
                      input logic [WIDTH-1:0] wdata);
    read_t request;
    @(posedge clk);
    #1;

    if (enable && write_enable) last_read.valid = 1'b0;
    if (issued.size() == READ_LATENCY) begin
      read_t completed;
      completed = issued.pop_front();
      if (completed.valid) begin
        last_read = completed;
        if (completed.defined) reads_checked++;
      end
    end
    if (last_read.valid && last_read.defined && read_data !== last_read.data) begin
      $fatal(1, "1rw %0dx%0d latency %0d: read_data %h, expected %h", DEPTH, WIDTH, READ_LATENCY,
             read_data, last_read.data);
    end

    request.valid = do_enable && !do_write;
    request.defined = request.valid && written[addr];
    request.data = reference[addr];
    issued.push_back(request);
    if (do_enable && do_write) begin
      reference[addr] = wdata;
      written[addr]   = 1'b1;
    end

    enable = do_enable;
    write_enable = do_write;
    address = addr;
    write_data = wdata;
  endtask

  initial begin
    done = 1'b0;
    enable = 1'b0;
    write_enable = 1'b0;
    address = '0;
    write_data = '0;
    last_read.valid = 1'b0;
    reads_checked = 0;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    for (int index = 0; index < int'(READ_LATENCY) - 1; index++) issued.push_back(last_read);

    if (u_ram.MAP != EXPECTED_MAP) begin
      $fatal(1, "1rw %0dx%0d mapped as %0d, expected %0d", DEPTH, WIDTH, u_ram.MAP, EXPECTED_MAP);
    end

    // RANDOM TRAFFIC
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned window;
      int unsigned operation;
      window = ($urandom_range(1, 0) == 0) ? ((DEPTH < 8) ? DEPTH : 8) : DEPTH;
      operation = $urandom_range(9, 0);
      step(operation < 8, operation < 3, ADDRESS_W'($urandom_range(window - 1, 0)), random_word());
    end

    for (int index = 0; index < 4; index++) step(1'b0, 1'b0, '0, '0);

    if (reads_checked < CYCLES / 4) begin
      $fatal(1, "1rw %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
    end
    $display("1rw %0dx%0d latency %0d map %0d: %0d reads checked", DEPTH, WIDTH, READ_LATENCY,
             EXPECTED_MAP, reads_checked);
    done = 1'b1;
  end

endmodule
