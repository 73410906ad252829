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
  int unsigned responses_due;
  int unsigned response_wait;
  int unsigned records_written;
  int unsigned bursts_seen;
  longint ring_index;  // ring position of the next record, counted from reset

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bid = '0;
    bresp = '0;
    bvalid = 1'b0;
  end

  function automatic bit stall();
    return stall_percent != 0 && ($urandom % 100) < stall_percent;
  endfunction

  function automatic void protocol_error(input string text);
    $error("audit master: %s", text);
    scoreboard.failures++;
  endfunction

  // ADDRESS AND DATA CHANNELS
  // Records are handed over in the order they are written, which is ring order.
  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      beat_in_burst <= 0;
      ring_index = 0;
    end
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
      bursts_seen++;
    end
    if (rst_n && wvalid && wready) begin
      automatic logic [63:0] address = bursts[0].address + 64'(beat_in_burst) * 64;
      for (int half = 0; half < 2; half++) begin
        automatic logic [31:0] strobe = wstrb[32*half+:32];
        if (strobe == '1) begin
          automatic audit_record_t record = wdata[256*half+:256];
          automatic
          logic [63:0]
          slot_address = ring_base + 64'(ring_index % longint'(ring_records)) * 64'd32;
          if (address + 64'(32 * half) != slot_address) begin
            protocol_error($sformatf(
                           "record %0d written at %h, its ring slot is at %h",
                           ring_index,
                           address + 64'(32 * half),
                           slot_address
                           ));
          end
          ring_index++;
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
      end else begin
        beat_in_burst <= beat_in_burst + 1;
      end
    end
    awready <= rst_n && !stall();
    wready  <= rst_n && bursts.size() > 0 && !stall();
  end

  // WRITE RESPONSES
  // One response per burst whose last beat has arrived, each after a random delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bresp <= '0;
      responses_due <= 0;
      response_wait <= 0;
    end else begin
      automatic int unsigned due = responses_due;
      if (wvalid && wready && wlast) due++;
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        response_wait <= $urandom % (response_delay_max + 1);
      end else if (!bvalid && due > 0) begin
        if (response_wait == 0) begin
          bvalid <= 1'b1;
          bresp  <= response_code;
          due--;
        end else begin
          response_wait <= response_wait - 1;
        end
      end
      responses_due <= due;
    end
  end

endmodule
