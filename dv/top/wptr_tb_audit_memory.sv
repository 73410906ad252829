// Audit memory: 512-bit AXI4 write slave that hands records to the scoreboard.
module wptr_tb_audit_memory (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);

  import wptr_model_types_pkg::*;
  import wptr_tb_pkg::*;

  localparam logic [63:0] BOUNDARY_4K = 64'h1000;

  typedef struct {
    logic [63:0] address;
    int unsigned beats;
  } burst_t;

  int unsigned stall_percent = 0;
  int unsigned response_delay_max = 8;
  logic [1:0] response_code = 2'b00;
  logic [63:0] ring_base = '0;
  int unsigned ring_records = 128;

  logic [255:0] memory[logic [63:0]];
  burst_t bursts[$];
  int unsigned beat_in_burst;
  longint responses_due[$];
  int unsigned records_written;

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bid = '0;
    bresp = '0;
    bvalid = 1'b0;
  end

  always @(posedge clk) begin
    awready <= rst_n && !(stall_percent != 0 && ($urandom % 100) < stall_percent);
    wready <= rst_n && bursts.size() > 0 && !(stall_percent != 0 && ($urandom % 100) < stall_percent);
  end

  function automatic void protocol_error(input string text);
    $error("audit master: %s", text);
    scoreboard.failures++;
  endfunction

  // ADDRESS CHANNEL
  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      burst_t burst;
      automatic logic [63:0] last_byte = awaddr + 64'(awlen) * 64 + 63;
      if (awid != 4'd0) protocol_error($sformatf("AWID %0d", awid));
      if (awsize != 3'd6) protocol_error($sformatf("AWSIZE %0d", awsize));
      if (awburst != 2'd1) protocol_error($sformatf("AWBURST %0d", awburst));
      if (awcache != 4'b0011) protocol_error($sformatf("AWCACHE %04b", awcache));
      if (awaddr[5:0] != 0) protocol_error($sformatf("AWADDR %h not beat aligned", awaddr));
      if ((awaddr & ~(BOUNDARY_4K - 1)) != (last_byte & ~(BOUNDARY_4K - 1))) begin
        protocol_error($sformatf("burst at %h crosses 4 KiB", awaddr));
      end
      if (awaddr < ring_base || last_byte >= ring_base + 64'(ring_records) * 32) begin
        protocol_error($sformatf("burst at %h leaves the ring", awaddr));
      end
      burst.address = awaddr;
      burst.beats   = int'(awlen) + 1;
      bursts.push_back(burst);
    end
  end

  // DATA CHANNEL
  // Records are handed over in the order they are written, which is ring order.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_in_burst <= 0;
    end else if (wvalid && wready) begin
      automatic logic [63:0] address = bursts[0].address + 64'(beat_in_burst) * 64;
      for (int half = 0; half < 2; half++) begin
        automatic logic [31:0] strobe = wstrb[32*half+:32];
        if (strobe == '1) begin
          automatic audit_record_t record = wdata[256*half+:256];
          memory[address+64'(32*half)] = record;
          scoreboard.audit_written(record);
          records_written++;
        end else if (strobe != '0) begin
          protocol_error($sformatf("partial record strobe %h", strobe));
        end
      end
      if (wlast != (beat_in_burst == bursts[0].beats - 1)) protocol_error("WLAST misplaced");
      if (wlast) begin
        void'(bursts.pop_front());
        beat_in_burst <= 0;
        responses_due.push_back(0);
      end else begin
        beat_in_burst <= beat_in_burst + 1;
      end
    end
  end

  // WRITE RESPONSES
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && responses_due.size() > 0) begin
        void'(responses_due.pop_front());
        repeat ($urandom % (response_delay_max + 1)) @(posedge clk);
        bid <= '0;
        bresp <= response_code;
        bvalid <= 1'b1;
        @(posedge clk);
        while (!bready) @(posedge clk);
        bvalid <= 1'b0;
      end
    end
  end

endmodule
