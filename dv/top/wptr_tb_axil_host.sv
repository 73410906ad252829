// Host register access over AXI4-Lite, with the register events it causes.
module wptr_tb_axil_host (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] cycle_now,
    output logic [11:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  import wptr_tb_pkg::*;

  logic [31:0] query_key;

  initial begin
    awaddr = '0;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wvalid = 1'b0;
    bready = 1'b0;
    araddr = '0;
    arvalid = 1'b0;
    rready = 1'b0;
    query_key = '0;
  end

  // ACCESS SERVER
  wptr_tb_register_request requests[$];
  event request_posted;
  int unsigned requests_posted;
  int unsigned requests_done;

  task automatic post(input wptr_tb_register_request request);
    /*verilator no_inline_task*/
    int unsigned ticket = requests_posted++;
    requests.push_back(request);
    ->request_posted;
    wait (requests_done > ticket);
  endtask

  // An access cut by a reset ends with SLVERR and its valid signals low. The
  // reset watcher also ends with the access, because a disabled process that
  // still waits on the reset edge stays with the simulator until a reset,
  // and every later access then costs more.
  event access_ended;

  initial begin
    forever begin
      wptr_tb_register_request request;
      if (requests.size() == 0) @(request_posted);
      request = requests.pop_front();
      request.response = 2'b10;
      fork
        begin
          if (request.write) run_write(request.address, request.data, request.response);
          else run_read(request.address, request.data, request.response);
          ->access_ended;
        end
        @(negedge rst_n or access_ended);
      join_any
      disable fork;
      if (!rst_n) begin
        awvalid = 1'b0;
        wvalid  = 1'b0;
        arvalid = 1'b0;
      end
      requests_done++;
    end
  end

  // A handshake that never comes ends the run
  localparam int unsigned TIMEOUT_CYCLES = 20_000;

  task automatic timeout_check(inout int unsigned waited, input string what,
                               input logic [11:0] address);
    /*verilator no_inline_task*/
    waited++;
    if (waited == TIMEOUT_CYCLES) begin
      $fatal(
          1,
          "AXI4-Lite access to %03h: no %s for %0d cycles (AR %b/%b R %b/%b AW %b/%b W %b/%b B %b/%b)",
          address, what, waited, arvalid, arready, rvalid, rready, awvalid, awready, wvalid,
          wready, bvalid, bready);
    end
  endtask

  // ACCESS TASKS
  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       output logic [1:0] response);
    /*verilator no_inline_task*/
    wptr_tb_register_request request = new();
    request.write = 1'b1;
    request.address = address;
    request.data = data;
    post(request);
    response = request.response;
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      output logic [1:0] response);
    /*verilator no_inline_task*/
    wptr_tb_register_request request = new();
    request.write = 1'b0;
    request.address = address;
    request.data = '0;
    post(request);
    data = request.data;
    response = request.response;
  endtask

  // Outputs change on the falling edge and inputs are sampled on the rising
  // edge. Verilator commits non-blocking writes from different statements in
  // a fixed order, so a drop and a raise in one time step could lose the raise.
  task automatic run_write(input logic [11:0] address, input logic [31:0] data,
                           output logic [1:0] response);
    /*verilator no_inline_task*/
    int unsigned waited = 0;
    @(negedge clk);
    awaddr  = address;
    wdata   = data;
    wstrb   = 4'hF;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    bready  = 1'b1;
    do begin
      @(posedge clk);
      timeout_check(waited, "AWREADY and WREADY", address);
    end while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    do begin
      @(posedge clk);
      timeout_check(waited, "BVALID", address);
    end while (!bvalid);
    response = bresp;
  endtask

  task automatic run_read(input logic [11:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    /*verilator no_inline_task*/
    int unsigned waited = 0;
    @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    rready  = 1'b1;
    do begin
      @(posedge clk);
      timeout_check(waited, "ARREADY", address);
    end while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    do begin
      @(posedge clk);
      timeout_check(waited, "RVALID", address);
    end while (!rvalid);
    data = rdata;
    response = rresp;
  endtask

  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic [1:0] response;
    write(address, data, response);
    if (response != 2'b00) begin
      $error("AXI4-Lite write %03h answered %0d", address, response);
      scoreboard.failures++;
    end
  endtask

  task automatic read_ok(input logic [11:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic [1:0] response;
    read(address, data, response);
    if (response != 2'b00) begin
      $error("AXI4-Lite read %03h answered %0d", address, response);
      scoreboard.failures++;
    end
  endtask

  // Low word first, the read of it latches the high word
  task automatic read64(input logic [11:0] address, output logic [63:0] data);
    /*verilator no_inline_task*/
    logic [31:0] low;
    logic [31:0] high;
    read_ok(address, low);
    read_ok(address + 12'd4, high);
    data = {high, low};
  endtask

  task automatic read128(input logic [11:0] address, output logic [127:0] data);
    /*verilator no_inline_task*/
    for (int word = 0; word < 4; word++) read_ok(address + 12'(4 * word), data[32*word+:32]);
  endtask

  // Cycle trace of the port, with +axil_trace
  bit trace;
  initial trace = $test$plusargs("axil_trace");

  always @(posedge clk) begin
    if (trace && rst_n && (arvalid || rvalid || awvalid || wvalid || bvalid)) begin
      $display("axil %0d: AR %b/%b %03h R %b/%b %08h %0d AW %b/%b %03h W %b/%b B %b/%b %0d",
               cycle_now, arvalid, arready, araddr, rvalid, rready, rdata, rresp, awvalid, awready,
               awaddr, wvalid, wready, bvalid, bready, bresp);
    end
  end

  // QUERIES TAKEN
  // A start while a query is busy is ignored. The specification bounds the
  // busy time by no figure, so a query counts as running from its start
  // until the host reads busy clear in QUERY_STATUS or STATUS, and a start
  // in that time is taken as ignored.
  bit query_running;
  int unsigned queries_taken;  // since the last reset
  logic [11:0] read_address;  // of the read in progress
  longint read_accept_cycle;  // cycle of the latest AR handshake

  always @(posedge clk) begin
    if (arvalid && arready) begin
      read_address <= araddr;
      read_accept_cycle <= longint'(cycle_now);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      query_running = 1'b0;
      queries_taken = 0;
    end else if (rvalid && rready && rresp == 2'b00) begin
      if (read_address == REG_QUERY_STATUS && !rdata[0]) query_running = 1'b0;
      if (read_address == REG_STATUS && !rdata[STATUS_QUERY_BUSY]) query_running = 1'b0;
    end
  end

  // REGISTER EVENTS
  // An event belongs to the cycle in which AW and W are accepted together.
  always @(posedge clk) begin
    if (rst_n && (awvalid && awready) != (wvalid && wready)) begin
      $error("AXI4-Lite AW and W accepted in different cycles");
      scoreboard.failures++;
    end
    if (rst_n && awvalid && awready && wvalid && wready) begin
      automatic longint cycle = longint'(cycle_now);
      case (awaddr)
        REG_CONTROL: scoreboard.model.control_write(cycle, wdata);
        REG_EPOCH: scoreboard.model.epoch_write(cycle, wdata);
        REG_COMMIT: if (wdata[0]) scoreboard.model.commit_taken(cycle);
        REG_KILL: scoreboard.model.kill_write(cycle, wdata);
        REG_RING_SIZE_LOG2: scoreboard.model.ring_size_write(cycle, wdata);
        REG_RING_CONSUMER: scoreboard.model.ring_consumer_write(cycle, wdata);
        REG_RING_LOW_WATER: scoreboard.model.ring_low_water_write(cycle, wdata);
        REG_FAIL_CLOSED: if (wdata[0]) scoreboard.model.fail_closed_clear(cycle);
        REG_MASS_CANCEL: scoreboard.model.mass_cancel_write(cycle, wdata);
        REG_QUERY_KEY: query_key <= wdata;
        REG_QUERY_START: begin
          if (wdata[0] && !query_running) begin
            scoreboard.query_started(query_key[11:0], query_key[31:16]);
            query_running = 1'b1;
            queries_taken++;
          end
        end
        default: begin
          if (awaddr >= REG_SESSION_RATE && awaddr < REG_SESSION_RATE + 12'h40) begin
            automatic logic [2:0] session = 3'((awaddr - REG_SESSION_RATE) >> 3);
            if (awaddr[2]) scoreboard.model.session_burst_write(cycle, session, wdata);
            else scoreboard.model.session_interval_write(cycle, session, wdata);
          end
        end
      endcase
    end
  end

endmodule
