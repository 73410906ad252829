// Random and directed traffic for one wptr_ram_1r1w against a reference array.
module wptr_ram_1r1w_harness #(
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

  logic read_enable;
  logic [ADDRESS_W-1:0] read_address;
  logic [WIDTH-1:0] read_data;
  logic write_enable;
  logic [ADDRESS_W-1:0] write_address;
  logic [WIDTH-1:0] write_data;

  wptr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_ram (
      .clk(clk),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_data(read_data),
      .write_enable(write_enable),
      .write_address(write_address),
      .write_data(write_data)
  );

  // REFERENCE
  logic [WIDTH-1:0] reference[DEPTH];
  bit written[DEPTH];
  read_t issued[$];
  read_t last_read;
  int unsigned reads_checked;
  int unsigned collisions_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDRESS_W-1:0] random_address(int unsigned window);
    return ADDRESS_W'($urandom_range(window - 1, 0));
  endfunction

  // Checks the output after an edge, then queues the next inputs.
  task automatic step(input bit do_read, input logic [ADDRESS_W-1:0] raddr, input bit do_write,
                      input logic [ADDRESS_W-1:0] waddr, input logic [WIDTH-1:0] wdata);
    read_t request;
    @(posedge clk);
    #1;

    if (issued.size() == READ_LATENCY) begin
      read_t completed;
      completed = issued.pop_front();
      if (completed.valid) begin
        last_read = completed;
        if (completed.defined) reads_checked++;
      end
    end
    if (last_read.valid && last_read.defined && read_data !== last_read.data) begin
      $fatal(1, "1r1w %0dx%0d latency %0d: read_data %h, expected %h", DEPTH, WIDTH, READ_LATENCY,
             read_data, last_read.data);
    end

    request.valid = do_read;
    request.defined = do_read && written[raddr];
    request.data = reference[raddr];
    if (do_read && do_write && raddr == waddr && written[raddr]) collisions_checked++;
    issued.push_back(request);
    if (do_write) begin
      reference[waddr] = wdata;
      written[waddr]   = 1'b1;
    end

    read_enable = do_read;
    read_address = raddr;
    write_enable = do_write;
    write_address = waddr;
    write_data = wdata;
  endtask

  initial begin
    logic [ADDRESS_W-1:0] address;
    logic [WIDTH-1:0] first;
    logic [WIDTH-1:0] second;

    done = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    last_read.valid = 1'b0;
    reads_checked = 0;
    collisions_checked = 0;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    for (int index = 0; index < int'(READ_LATENCY) - 1; index++) issued.push_back(last_read);

    if (u_ram.MAP != EXPECTED_MAP) begin
      $fatal(1, "1r1w %0dx%0d mapped as %0d, expected %0d", DEPTH, WIDTH, u_ram.MAP, EXPECTED_MAP);
    end

    // DIRECTED READ DURING WRITE
    address = random_address(DEPTH);
    first   = random_word();
    second  = random_word();
    step(1'b0, '0, 1'b1, address, first);
    step(1'b1, address, 1'b1, address, second);
    step(1'b1, address, 1'b0, '0, '0);
    step(1'b0, '0, 1'b1, address, first);
    step(1'b1, address, 1'b0, '0, '0);
    for (int index = 0; index < 4; index++) step(1'b0, '0, 1'b0, '0, '0);

    // RANDOM TRAFFIC
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int unsigned window;
      bit do_read;
      bit do_write;
      logic [ADDRESS_W-1:0] raddr;
      logic [ADDRESS_W-1:0] waddr;

      window = ($urandom_range(1, 0) == 0) ? ((DEPTH < 4) ? DEPTH : 4) : DEPTH;
      do_read = $urandom_range(99, 0) < 60;
      do_write = $urandom_range(99, 0) < 60;
      waddr = random_address(window);
      raddr = ($urandom_range(3, 0) == 0) ? waddr : random_address(window);
      step(do_read, raddr, do_write, waddr, random_word());
    end

    for (int index = 0; index < 4; index++) step(1'b0, '0, 1'b0, '0, '0);

    if (reads_checked < CYCLES / 4 || collisions_checked < CYCLES / 100) begin
      $fatal(1, "1r1w %0dx%0d: only %0d reads and %0d collisions checked", DEPTH, WIDTH,
             reads_checked, collisions_checked);
    end
    $display("1r1w %0dx%0d latency %0d map %0d: %0d reads, %0d collisions checked", DEPTH, WIDTH,
             READ_LATENCY, EXPECTED_MAP, reads_checked, collisions_checked);
    done = 1'b1;
  end

endmodule
