// Bulk-load master: table entry writes and readback over AXI4.
module wptr_tb_load_host (
    input  logic        clk,
    input  logic        rst_n,
    output logic [ 3:0] awid,
    output logic [31:0] awaddr,
    output logic [ 7:0] awlen,
    output logic [ 2:0] awsize,
    output logic [ 1:0] awburst,
    output logic        awvalid,
    input  logic        awready,
    output logic [63:0] wdata,
    output logic [ 7:0] wstrb,
    output logic        wlast,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 3:0] bid,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [ 3:0] arid,
    output logic [31:0] araddr,
    output logic [ 7:0] arlen,
    output logic [ 2:0] arsize,
    output logic [ 1:0] arburst,
    output logic        arvalid,
    input  logic        arready,
    input  logic [ 3:0] rid,
    input  logic [63:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rlast,
    input  logic        rvalid,
    output logic        rready
);

  import wptr_model_types_pkg::*;
  import wptr_tb_pkg::*;

  localparam logic [2:0] SIZE_8_BYTES = 3'd3;
  localparam logic [1:0] BURST_INCR = 2'd1;

  bit write_busy;  // from AW until B, a commit waits for it
  logic [3:0] next_id;

  initial begin
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = SIZE_8_BYTES;
    awburst = BURST_INCR;
    awvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = SIZE_8_BYTES;
    arburst = BURST_INCR;
    arvalid = 1'b0;
    rready = 1'b0;
    write_busy = 1'b0;
    next_id = '0;
  end

  // REQUEST SERVER
  wptr_tb_load_request requests[$];
  event request_posted;
  int unsigned requests_posted;
  int unsigned requests_done;

  task automatic post(input wptr_tb_load_request request);
    /*verilator no_inline_task*/
    int unsigned ticket = requests_posted++;
    requests.push_back(request);
    ->request_posted;
    wait (requests_done > ticket);
  endtask

  // A request cut by a reset ends with SLVERR and its valid signals low. The
  // reset watcher ends with the request, because a disabled process that
  // still waits on the reset edge stays with the simulator until a reset.
  event access_ended;

  initial begin
    forever begin
      wptr_tb_load_request request;
      if (requests.size() == 0) @(request_posted);
      request = requests.pop_front();
      request.response = 2'b10;
      fork
        begin
          case (request.kind)
            LOAD_WRITE_BURST:
            run_write_burst(request.address, request.words, request.strobe, request.response);
            LOAD_READ_BURST:
            run_read_burst(request.address, request.beats, request.words, request.response);
            LOAD_ENTRY:
            run_load_entry(request.bank, request.address, request.index, request.entry_words,
                           request.words);
            default:
            run_check_entry(request.bank, request.address, request.index, request.entry_words);
          endcase
          ->access_ended;
        end
        @(negedge rst_n or access_ended);
      join_any
      disable fork;
      if (!rst_n) begin
        awvalid = 1'b0;
        wvalid = 1'b0;
        wlast = 1'b0;
        bready = 1'b0;
        arvalid = 1'b0;
        rready = 1'b0;
        write_busy = 1'b0;
      end
      requests_done++;
    end
  end

  // CALLS
  task automatic write_burst(input logic [31:0] address, input logic [63:0] words[$],
                             input logic [7:0] strobe, output logic [1:0] response);
    /*verilator no_inline_task*/
    wptr_tb_load_request request = new();
    request.kind = LOAD_WRITE_BURST;
    request.address = address;
    request.words = words;
    request.strobe = strobe;
    post(request);
    response = request.response;
  endtask

  task automatic read_burst(input logic [31:0] address, input int unsigned beats,
                            output logic [63:0] words[$], output logic [1:0] response);
    /*verilator no_inline_task*/
    wptr_tb_load_request request = new();
    request.kind = LOAD_READ_BURST;
    request.address = address;
    request.beats = beats;
    post(request);
    words = request.words;
    response = request.response;
  endtask

  task automatic load_entry(input bit bank, input logic [31:0] base, input int unsigned index,
                            input int unsigned entry_words, input logic [63:0] words[$]);
    /*verilator no_inline_task*/
    wptr_tb_load_request request = new();
    request.kind = LOAD_ENTRY;
    request.bank = bank;
    request.address = base;
    request.index = index;
    request.entry_words = entry_words;
    request.words = words;
    post(request);
  endtask

  task automatic check_entry(input bit bank, input logic [31:0] base, input int unsigned index,
                             input int unsigned entry_words);
    /*verilator no_inline_task*/
    wptr_tb_load_request request = new();
    request.kind = LOAD_CHECK;
    request.bank = bank;
    request.address = base;
    request.index = index;
    request.entry_words = entry_words;
    post(request);
  endtask

  // A handshake that never comes ends the run
  localparam int unsigned TIMEOUT_CYCLES = 20_000;

  task automatic timeout_check(inout int unsigned waited, input string what,
                               input logic [31:0] address);
    /*verilator no_inline_task*/
    waited++;
    if (waited == TIMEOUT_CYCLES) begin
      $fatal(1, "bulk load burst at %08h: no %s for %0d cycles", address, what, waited);
    end
  endtask

  // BURSTS
  // Outputs change on the falling edge and inputs are sampled on the rising edge
  task automatic run_write_burst(input logic [31:0] address, input logic [63:0] words[$],
                                 input logic [7:0] strobe, output logic [1:0] response);
    /*verilator no_inline_task*/
    logic [3:0] id = next_id++;
    int unsigned waited = 0;
    write_busy = 1'b1;
    @(negedge clk);
    awid = id;
    awaddr = address;
    awlen = 8'(words.size() - 1);
    awsize = SIZE_8_BYTES;
    awburst = BURST_INCR;
    awvalid = 1'b1;
    do begin
      @(posedge clk);
      timeout_check(waited, "AWREADY", address);
    end while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    foreach (words[beat]) begin
      wdata  = words[beat];
      wstrb  = strobe;
      wlast  = (beat == words.size() - 1);
      wvalid = 1'b1;
      do begin
        @(posedge clk);
        timeout_check(waited, "WREADY", address);
      end while (!wready);
      @(negedge clk);
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
    bready = 1'b1;
    do begin
      @(posedge clk);
      timeout_check(waited, "BVALID", address);
    end while (!bvalid);
    response = bresp;
    if (bid != id) begin
      $error("bulk load BID %0d for AWID %0d", bid, id);
      scoreboard.failures++;
    end
    @(negedge clk);
    bready = 1'b0;
    write_busy = 1'b0;
  endtask

  task automatic run_read_burst(input logic [31:0] address, input int unsigned beats,
                                output logic [63:0] words[$], output logic [1:0] response);
    /*verilator no_inline_task*/
    logic [3:0] id = next_id++;
    int unsigned waited = 0;
    words.delete();
    response = 2'b00;
    @(negedge clk);
    arid = id;
    araddr = address;
    arlen = 8'(beats - 1);
    arsize = SIZE_8_BYTES;
    arburst = BURST_INCR;
    arvalid = 1'b1;
    do begin
      @(posedge clk);
      timeout_check(waited, "ARREADY", address);
    end while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (words.size() < beats) begin
      @(posedge clk);
      timeout_check(waited, "RVALID", address);
      if (rvalid) begin
        words.push_back(rdata);
        if (rresp != 2'b00) response = rresp;
        if (rid != id) begin
          $error("bulk load RID %0d for ARID %0d", rid, id);
          scoreboard.failures++;
        end
        if (rlast != (words.size() == beats)) begin
          $error("bulk load RLAST on beat %0d of %0d", words.size(), beats);
          scoreboard.failures++;
        end
      end
    end
    @(negedge clk);
    rready = 1'b0;
  endtask

  // TABLE ENTRIES
  // The model is told of an entry only once its burst answered OKAY.
  task automatic run_load_entry(input bit bank, input logic [31:0] base, input int unsigned index,
                                input int unsigned entry_words, input logic [63:0] words[$]);
    /*verilator no_inline_task*/
    logic [1:0] response;
    run_write_burst(base + 32'(index * entry_words * 8), words, 8'hFF, response);
    if (response != 2'b00) begin
      if (!(base == LOAD_INSTRUMENTS && !exponent_valid(words[0][28:24]))) begin
        $error("bulk load of %08h entry %0d answered %0d", base, index, response);
        scoreboard.failures++;
      end
      return;
    end
    case (base)
      LOAD_INSTRUMENTS: begin
        if (!scoreboard.model.config_banks.load_instrument(
                bank, index, words8_t'(pack8(words))
            )) begin
          $error("instrument %0d with a bad exponent answered OKAY", index);
          scoreboard.failures++;
        end
      end
      LOAD_TICK_BANDS: scoreboard.model.config_banks.load_tick_band(bank, index, pack8(words));
      LOAD_ACCOUNTS: scoreboard.model.config_banks.load_account(bank, index, pack16(words));
      LOAD_GROUPS: scoreboard.model.config_banks.load_group(bank, index, pack8(words));
      default: scoreboard.model.config_banks.load_firm(bank, index, pack8(words));
    endcase
  endtask

  function automatic words8_t pack8(input logic [63:0] words[$]);
    words8_t value = '0;
    foreach (words[i]) if (i < 8) value[i] = words[i];
    return value;
  endfunction

  function automatic words16_t pack16(input logic [63:0] words[$]);
    words16_t value = '0;
    foreach (words[i]) if (i < 16) value[i] = words[i];
    return value;
  endfunction

  // Readback of the shadow bank, reserved fields as zero
  task automatic run_check_entry(input bit bank, input logic [31:0] base, input int unsigned index,
                                 input int unsigned entry_words);
    /*verilator no_inline_task*/
    logic [63:0] words[$];
    logic [1:0] response;
    words8_t expected8;
    words16_t expected16;
    bit known;
    run_read_burst(base + 32'(index * entry_words * 8), entry_words, words, response);
    case (base)
      LOAD_INSTRUMENTS:
      known = scoreboard.model.config_banks.readback_instrument(bank, index, expected8);
      LOAD_TICK_BANDS:
      known = scoreboard.model.config_banks.readback_tick_band(bank, index, expected8);
      LOAD_ACCOUNTS:
      known = scoreboard.model.config_banks.readback_account(bank, index, expected16);
      LOAD_GROUPS: known = scoreboard.model.config_banks.readback_group(bank, index, expected8);
      default: known = scoreboard.model.config_banks.readback_firm(bank, index, expected8);
    endcase
    if (!known) return;
    for (int word = 0; word < entry_words; word++) begin
      logic [63:0] want = (entry_words == 16) ? expected16[word] : expected8[word];
      if (response != 2'b00 || words[word] !== want) begin
        $error("readback %08h entry %0d word %0d: %016h, expected %016h", base, index, word,
               words[word], want);
        scoreboard.failures++;
      end
    end
  endtask

endmodule
