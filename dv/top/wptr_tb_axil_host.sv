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

  // ACCESS TASKS
  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       output logic [1:0] response);
    awaddr  <= address;
    wdata   <= data;
    wstrb   <= 4'hF;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    bready  <= 1'b1;
    @(posedge clk);
    while (!(awready && wready)) @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    while (!bvalid) @(posedge clk);
    response = bresp;
    @(posedge clk);
    bready <= 1'b0;
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      output logic [1:0] response);
    araddr  <= address;
    arvalid <= 1'b1;
    rready  <= 1'b1;
    @(posedge clk);
    while (!arready) @(posedge clk);
    arvalid <= 1'b0;
    while (!rvalid) @(posedge clk);
    data = rdata;
    response = rresp;
    @(posedge clk);
    rready <= 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] response;
    write(address, data, response);
    if (response != 2'b00) begin
      $error("AXI4-Lite write %03h answered %0d", address, response);
      scoreboard.failures++;
    end
  endtask

  task automatic read_ok(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] response;
    read(address, data, response);
    if (response != 2'b00) begin
      $error("AXI4-Lite read %03h answered %0d", address, response);
      scoreboard.failures++;
    end
  endtask

  // Low word first, the read of it latches the high word
  task automatic read64(input logic [11:0] address, output logic [63:0] data);
    logic [31:0] low;
    logic [31:0] high;
    read_ok(address, low);
    read_ok(address + 12'd4, high);
    data = {high, low};
  endtask

  task automatic read128(input logic [11:0] address, output logic [127:0] data);
    for (int word = 0; word < 4; word++) read_ok(address + 12'(4 * word), data[32*word+:32]);
  endtask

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
        REG_QUERY_START: if (wdata[0]) scoreboard.query_started(query_key[11:0], query_key[31:16]);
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
