// Gate netlist from unknown state through reset and the init sweep, every control output checked for X.
`timescale 1ns / 1ps

module wptr_gate_reset_tb;

  localparam int unsigned PORTS = 8;
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned SWEEP_CYCLES = 4096;
  localparam int unsigned CHECK_CYCLES = 512;
  localparam int unsigned RESET_CYCLES = 8;
  localparam real HALF_PERIOD = 1.302;  // ns

  logic clk = 1'b0;
  logic rst_n;

  // STREAM PORTS
  logic [PORTS*BEAT_W-1:0] s_strategy_tdata;
  logic [PORTS-1:0] s_strategy_tvalid;
  logic [PORTS-1:0] s_strategy_tready;
  logic [PORTS-1:0] s_strategy_tlast;
  logic [PORTS*BEAT_W-1:0] m_response_tdata;
  logic [PORTS-1:0] m_response_tvalid;
  logic [PORTS-1:0] m_response_tready;
  logic [PORTS-1:0] m_response_tlast;
  logic [PORTS*BEAT_W-1:0] m_venue_tdata;
  logic [PORTS-1:0] m_venue_tvalid;
  logic [PORTS-1:0] m_venue_tready;
  logic [PORTS-1:0] m_venue_tlast;
  logic [PORTS*BEAT_W-1:0] s_report_tdata;
  logic [PORTS-1:0] s_report_tvalid;
  logic [PORTS-1:0] s_report_tready;
  logic [PORTS-1:0] s_report_tlast;

  // LINKS, FEED AND TIME
  logic [PORTS-1:0] strategy_link_up;
  logic [PORTS-1:0] venue_link_up;
  logic feed_valid;
  logic feed_ready;
  logic [15:0] feed_instrument;
  logic [63:0] feed_price;
  logic [63:0] ptp_time;

  // CONTROL PORT
  logic [11:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  // BULK-LOAD PORT
  logic [3:0] s_axi_load_awid;
  logic [31:0] s_axi_load_awaddr;
  logic [7:0] s_axi_load_awlen;
  logic [2:0] s_axi_load_awsize;
  logic [1:0] s_axi_load_awburst;
  logic s_axi_load_awvalid;
  logic s_axi_load_awready;
  logic [63:0] s_axi_load_wdata;
  logic [7:0] s_axi_load_wstrb;
  logic s_axi_load_wlast;
  logic s_axi_load_wvalid;
  logic s_axi_load_wready;
  logic [3:0] s_axi_load_bid;
  logic [1:0] s_axi_load_bresp;
  logic s_axi_load_bvalid;
  logic s_axi_load_bready;
  logic [3:0] s_axi_load_arid;
  logic [31:0] s_axi_load_araddr;
  logic [7:0] s_axi_load_arlen;
  logic [2:0] s_axi_load_arsize;
  logic [1:0] s_axi_load_arburst;
  logic s_axi_load_arvalid;
  logic s_axi_load_arready;
  logic [3:0] s_axi_load_rid;
  logic [63:0] s_axi_load_rdata;
  logic [1:0] s_axi_load_rresp;
  logic s_axi_load_rlast;
  logic s_axi_load_rvalid;
  logic s_axi_load_rready;

  // AUDIT MASTER
  logic [3:0] m_axi_audit_awid;
  logic [63:0] m_axi_audit_awaddr;
  logic [7:0] m_axi_audit_awlen;
  logic [2:0] m_axi_audit_awsize;
  logic [1:0] m_axi_audit_awburst;
  logic [3:0] m_axi_audit_awcache;
  logic m_axi_audit_awvalid;
  logic m_axi_audit_awready;
  logic [511:0] m_axi_audit_wdata;
  logic [63:0] m_axi_audit_wstrb;
  logic m_axi_audit_wlast;
  logic m_axi_audit_wvalid;
  logic m_axi_audit_wready;
  logic [3:0] m_axi_audit_bid;
  logic [1:0] m_axi_audit_bresp;
  logic m_axi_audit_bvalid;
  logic m_axi_audit_bready;

  logic irq;

  wptr_top u_gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_strategy_tdata   (s_strategy_tdata),
      .s_strategy_tvalid  (s_strategy_tvalid),
      .s_strategy_tready  (s_strategy_tready),
      .s_strategy_tlast   (s_strategy_tlast),
      .m_response_tdata   (m_response_tdata),
      .m_response_tvalid  (m_response_tvalid),
      .m_response_tready  (m_response_tready),
      .m_response_tlast   (m_response_tlast),
      .m_venue_tdata      (m_venue_tdata),
      .m_venue_tvalid     (m_venue_tvalid),
      .m_venue_tready     (m_venue_tready),
      .m_venue_tlast      (m_venue_tlast),
      .s_report_tdata     (s_report_tdata),
      .s_report_tvalid    (s_report_tvalid),
      .s_report_tready    (s_report_tready),
      .s_report_tlast     (s_report_tlast),
      .strategy_link_up   (strategy_link_up),
      .venue_link_up      (venue_link_up),
      .feed_valid         (feed_valid),
      .feed_ready         (feed_ready),
      .feed_instrument    (feed_instrument),
      .feed_price         (feed_price),
      .ptp_time           (ptp_time),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axi_load_awid    (s_axi_load_awid),
      .s_axi_load_awaddr  (s_axi_load_awaddr),
      .s_axi_load_awlen   (s_axi_load_awlen),
      .s_axi_load_awsize  (s_axi_load_awsize),
      .s_axi_load_awburst (s_axi_load_awburst),
      .s_axi_load_awvalid (s_axi_load_awvalid),
      .s_axi_load_awready (s_axi_load_awready),
      .s_axi_load_wdata   (s_axi_load_wdata),
      .s_axi_load_wstrb   (s_axi_load_wstrb),
      .s_axi_load_wlast   (s_axi_load_wlast),
      .s_axi_load_wvalid  (s_axi_load_wvalid),
      .s_axi_load_wready  (s_axi_load_wready),
      .s_axi_load_bid     (s_axi_load_bid),
      .s_axi_load_bresp   (s_axi_load_bresp),
      .s_axi_load_bvalid  (s_axi_load_bvalid),
      .s_axi_load_bready  (s_axi_load_bready),
      .s_axi_load_arid    (s_axi_load_arid),
      .s_axi_load_araddr  (s_axi_load_araddr),
      .s_axi_load_arlen   (s_axi_load_arlen),
      .s_axi_load_arsize  (s_axi_load_arsize),
      .s_axi_load_arburst (s_axi_load_arburst),
      .s_axi_load_arvalid (s_axi_load_arvalid),
      .s_axi_load_arready (s_axi_load_arready),
      .s_axi_load_rid     (s_axi_load_rid),
      .s_axi_load_rdata   (s_axi_load_rdata),
      .s_axi_load_rresp   (s_axi_load_rresp),
      .s_axi_load_rlast   (s_axi_load_rlast),
      .s_axi_load_rvalid  (s_axi_load_rvalid),
      .s_axi_load_rready  (s_axi_load_rready),
      .m_axi_audit_awid   (m_axi_audit_awid),
      .m_axi_audit_awaddr (m_axi_audit_awaddr),
      .m_axi_audit_awlen  (m_axi_audit_awlen),
      .m_axi_audit_awsize (m_axi_audit_awsize),
      .m_axi_audit_awburst(m_axi_audit_awburst),
      .m_axi_audit_awcache(m_axi_audit_awcache),
      .m_axi_audit_awvalid(m_axi_audit_awvalid),
      .m_axi_audit_awready(m_axi_audit_awready),
      .m_axi_audit_wdata  (m_axi_audit_wdata),
      .m_axi_audit_wstrb  (m_axi_audit_wstrb),
      .m_axi_audit_wlast  (m_axi_audit_wlast),
      .m_axi_audit_wvalid (m_axi_audit_wvalid),
      .m_axi_audit_wready (m_axi_audit_wready),
      .m_axi_audit_bid    (m_axi_audit_bid),
      .m_axi_audit_bresp  (m_axi_audit_bresp),
      .m_axi_audit_bvalid (m_axi_audit_bvalid),
      .m_axi_audit_bready (m_axi_audit_bready),
      .irq                (irq)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // CONTROL OUTPUTS
  logic [PORTS-1:0] stream_readies;
  logic [5:0] port_readies;
  logic [7:0] axi_responses;
  logic [9:0] other_controls;

  assign stream_readies = s_strategy_tready | s_report_tready;
  assign port_readies = {
    feed_ready, s_axil_awready, s_axil_wready, s_axil_arready, s_axi_load_awready, s_axi_load_wready
  };
  assign axi_responses = {s_axil_bresp, s_axil_rresp, s_axi_load_bresp, s_axi_load_rresp};
  assign other_controls = {
    s_axil_bvalid,
    s_axil_rvalid,
    s_axi_load_bvalid,
    s_axi_load_rvalid,
    s_axi_load_rlast,
    s_axi_load_arready,
    m_axi_audit_awvalid,
    m_axi_audit_wvalid,
    m_axi_audit_wlast,
    m_axi_audit_bready
  };

  function automatic bit controls_known();
    return !$isunknown(
        {
          s_strategy_tready,
          s_report_tready,
          m_response_tvalid,
          m_response_tlast,
          m_venue_tvalid,
          m_venue_tlast,
          port_readies,
          axi_responses,
          other_controls,
          irq
        }
    );
  endfunction

  task automatic show_controls(input longint count);
    $display("cycle %0d: strategy tready %b report tready %b", count, s_strategy_tready,
             s_report_tready);
    $display("  response tvalid %b tlast %b venue tvalid %b tlast %b", m_response_tvalid,
             m_response_tlast, m_venue_tvalid, m_venue_tlast);
    $display("  port readies %b responses %b others %b irq %b", port_readies, axi_responses,
             other_controls, irq);
  endtask

  // STIMULUS
  // Inputs change on the falling edge only, and every source stays idle with
  // its links up and every output ready.
  initial begin
    longint count;
    int unsigned errors;
    errors = 0;
    rst_n = 1'b0;
    s_strategy_tdata = '0;
    s_strategy_tvalid = '0;
    s_strategy_tlast = '0;
    m_response_tready = '1;
    m_venue_tready = '1;
    s_report_tdata = '0;
    s_report_tvalid = '0;
    s_report_tlast = '0;
    strategy_link_up = '1;
    venue_link_up = '1;
    feed_valid = 1'b0;
    feed_instrument = '0;
    feed_price = '0;
    ptp_time = '0;
    s_axil_awaddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    s_axi_load_awid = '0;
    s_axi_load_awaddr = '0;
    s_axi_load_awlen = '0;
    s_axi_load_awsize = '0;
    s_axi_load_awburst = '0;
    s_axi_load_awvalid = 1'b0;
    s_axi_load_wdata = '0;
    s_axi_load_wstrb = '0;
    s_axi_load_wlast = 1'b0;
    s_axi_load_wvalid = 1'b0;
    s_axi_load_bready = 1'b1;
    s_axi_load_arid = '0;
    s_axi_load_araddr = '0;
    s_axi_load_arlen = '0;
    s_axi_load_arsize = '0;
    s_axi_load_arburst = '0;
    s_axi_load_arvalid = 1'b0;
    s_axi_load_rready = 1'b1;
    m_axi_audit_awready = 1'b1;
    m_axi_audit_wready = 1'b1;
    m_axi_audit_bid = '0;
    m_axi_audit_bresp = '0;
    m_axi_audit_bvalid = 1'b0;

    // RESET
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // INIT SWEEP
    // rst_n is sampled high at the next edge, the cycle after it has count 0,
    // and every ready must be low up to count 4,095.
    @(posedge clk);
    for (count = -1; count < longint'(SWEEP_CYCLES); count++) begin
      @(negedge clk);
      ptp_time = ptp_time + 64'd1;
      if (count >= 0 && (stream_readies !== '0 || port_readies !== '0
          || s_axi_load_arready !== 1'b0)) begin
        if (errors < 10) begin
          $display("FAIL: a ready is not low in the init sweep");
          show_controls(count);
        end
        errors++;
      end
    end

    // AFTER THE SWEEP
    for (
        count = longint'(SWEEP_CYCLES); count < longint'(SWEEP_CYCLES + CHECK_CYCLES); count++
    ) begin
      @(negedge clk);
      ptp_time = ptp_time + 64'd1;
      if (!controls_known()) begin
        if (errors < 10) begin
          $display("FAIL: unknown control output");
          show_controls(count);
        end
        errors++;
      end
      if (count == longint'(SWEEP_CYCLES) && s_strategy_tready !== '1) begin
        $display("FAIL: strategy ports not ready in the first cycle after the sweep");
        show_controls(count);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("PASS: every control output known for %0d cycles after the init sweep",
               CHECK_CYCLES);
    end else begin
      $display("FAIL: %0d checks failed", errors);
    end
    $finish;
  end

endmodule
