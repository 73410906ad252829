// Assertions for wptr_top.
module wptr_top_checker
  import wptr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // OUTPUT STREAMS
    input logic [STRATEGY_PORTS-1:0][BEAT_W-1:0] m_response_tdata,
    input logic [STRATEGY_PORTS-1:0]             m_response_tvalid,
    input logic [STRATEGY_PORTS-1:0]             m_response_tready,
    input logic [STRATEGY_PORTS-1:0]             m_response_tlast,
    input logic [   VENUE_PORTS-1:0][BEAT_W-1:0] m_venue_tdata,
    input logic [   VENUE_PORTS-1:0]             m_venue_tvalid,
    input logic [   VENUE_PORTS-1:0]             m_venue_tready,
    input logic [   VENUE_PORTS-1:0]             m_venue_tlast,

    // READY OUTPUTS
    input logic [STRATEGY_PORTS-1:0] s_strategy_tready,
    input logic [   VENUE_PORTS-1:0] s_report_tready,
    input logic                      feed_ready,
    input logic                      s_axil_awready,
    input logic                      s_axil_wready,
    input logic                      s_axil_arready,
    input logic                      s_axi_load_awready,
    input logic                      s_axi_load_wready,
    input logic                      s_axi_load_arready,
    input logic                      m_axi_audit_bready,

    // SEQUENCING
    input logic [   VENUE_PORTS-1:0] arbiter_report_grant,
    input logic [STRATEGY_PORTS-1:0] arbiter_strategy_grant,
    input logic                      arbiter_mass_cancel_grant,
    input logic                      arbiter_csr_query_grant,
    input logic                      arbiter_sequencer_valid_s0,
    input logic                      sequencer_issue,
    // verilator lint_off UNUSEDSIGNAL
    input txn_t                      sequencer_pipeline_txn_s1
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned INIT_COUNT_W = $clog2(INIT_SWEEP_CYCLES + 1);

  // CYCLE COUNT FROM RESET RELEASE
  // Saturates at the end of the sweep, which is all the checks need.
  logic [INIT_COUNT_W-1:0] cycle_q;
  logic sweep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (cycle_q != INIT_COUNT_W'(INIT_SWEEP_CYCLES)) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign sweep = cycle_q != INIT_COUNT_W'(INIT_SWEEP_CYCLES);

  // NOTHING ACCEPTED DURING THE SWEEP
  logic any_ready;

  assign any_ready = s_strategy_tready != '0 || s_report_tready != '0 || feed_ready
      || s_axil_awready || s_axil_wready || s_axil_arready
      || s_axi_load_awready || s_axi_load_wready || s_axi_load_arready || m_axi_audit_bready;

  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !any_ready)
  else
    $error(
        "ready in sweep cycle %0d: strategy %b report %b feed %b axil %b%b%b load %b%b%b b %b",
        cycle_q,
        s_strategy_tready,
        s_report_tready,
        feed_ready,
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axi_load_awready,
        s_axi_load_wready,
        s_axi_load_arready,
        m_axi_audit_bready
    );

  assert property (@(posedge clk) disable iff (!rst_n) init_done == !sweep)
  else $error("init_done %b in cycle %0d", init_done, cycle_q);

  // OUTPUT STREAMS HOLD WHILE STALLED
  for (genvar port = 0; port < STRATEGY_PORTS; port++) begin : g_response
    assert property (@(posedge clk) disable iff (!rst_n)
        m_response_tvalid[port] && !m_response_tready[port] |=>
        m_response_tvalid[port] && $stable(
        m_response_tdata[port]
    ) && $stable(
        m_response_tlast[port]
    ))
    else $error("response port %0d: beat changed or withdrawn while stalled", port);
  end

  for (genvar venue = 0; venue < VENUE_PORTS; venue++) begin : g_venue
    assert property (@(posedge clk) disable iff (!rst_n)
        m_venue_tvalid[venue] && !m_venue_tready[venue] |=>
        m_venue_tvalid[venue] && $stable(
        m_venue_tdata[venue]
    ) && $stable(
        m_venue_tlast[venue]
    ))
    else $error("venue port %0d: beat changed or withdrawn while stalled", venue);
  end

  // ONE TRANSACTION A CYCLE
  logic grant_any;
  sequence_t issued_q;

  assign grant_any = arbiter_report_grant != '0 || arbiter_strategy_grant != '0
      || arbiter_mass_cancel_grant || arbiter_csr_query_grant;

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        arbiter_report_grant,
        arbiter_strategy_grant,
        arbiter_mass_cancel_grant,
        arbiter_csr_query_grant
      }
  ))
  else
    $error(
        "several grants in one cycle: report %b strategy %b step %b query %b",
        arbiter_report_grant,
        arbiter_strategy_grant,
        arbiter_mass_cancel_grant,
        arbiter_csr_query_grant
    );

  assert property (@(posedge clk) disable iff (!rst_n) ##1 arbiter_sequencer_valid_s0 == $past(
      grant_any
  ))
  else $error("stage 0 valid %b without a matching grant", arbiter_sequencer_valid_s0);

  assert property (@(posedge clk) disable iff (!rst_n) ##1 sequencer_issue == $past(
      arbiter_sequencer_valid_s0
  ))
  else $error("stage 1 issue %b without stage 0 valid", sequencer_issue);

  // Sequence numbers count the transactions issued since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (sequencer_issue) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_issue |-> sequencer_pipeline_txn_s1.sequence_number == issued_q)
  else
    $error(
        "sequence number %0d issued as transaction %0d",
        sequencer_pipeline_txn_s1.sequence_number,
        issued_q
    );

  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !grant_any)
  else $error("grant in cycle %0d of the sweep", cycle_q);

endmodule

bind wptr_top wptr_top_checker u_wptr_top_checker (
    .clk(clk),
    .rst_n(sync_rst_n),
    .init_done(init_done),
    .m_response_tdata(m_response_tdata),
    .m_response_tvalid(m_response_tvalid),
    .m_response_tready(m_response_tready),
    .m_response_tlast(m_response_tlast),
    .m_venue_tdata(m_venue_tdata),
    .m_venue_tvalid(m_venue_tvalid),
    .m_venue_tready(m_venue_tready),
    .m_venue_tlast(m_venue_tlast),
    .s_strategy_tready(s_strategy_tready),
    .s_report_tready(s_report_tready),
    .feed_ready(feed_ready),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axi_load_awready(s_axi_load_awready),
    .s_axi_load_wready(s_axi_load_wready),
    .s_axi_load_arready(s_axi_load_arready),
    .m_axi_audit_bready(m_axi_audit_bready),
    .arbiter_report_grant(arbiter_report_grant),
    .arbiter_strategy_grant(arbiter_strategy_grant),
    .arbiter_mass_cancel_grant(arbiter_mass_cancel_grant),
    .arbiter_csr_query_grant(arbiter_csr_query_grant),
    .arbiter_sequencer_valid_s0(arbiter_sequencer_valid_s0),
    .sequencer_issue(sequencer_issue),
    .sequencer_pipeline_txn_s1(sequencer_pipeline_txn_s1)
);
