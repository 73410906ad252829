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
    input logic     [   VENUE_PORTS-1:0] arbiter_report_grant,
    input logic     [STRATEGY_PORTS-1:0] arbiter_strategy_grant,
    input logic                          arbiter_mass_cancel_grant,
    input logic                          arbiter_csr_query_grant,
    input logic                          arbiter_sequencer_valid_s0,
    input logic                          sequencer_issue,
    // verilator lint_off UNUSEDSIGNAL
    input txn_t                          sequencer_pipeline_txn_s1,
    input decided_t                      decision_egress_decided_s22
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

  // Also in the reset itself, which the property above leaves out
  assert property (@(posedge clk) !rst_n |-> !any_ready)
  else $error("ready while the reset is asserted");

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

  // EVERY TRANSACTION DECIDED ONCE
  // Stage 22 carries exactly the transactions issued 21 cycles before, in order.
  txn_t decided_txn;
  logic strategy_decided;
  logic [2:0] decided_source_class;

  assign decided_txn = decision_egress_decided_s22.txn;
  assign strategy_decided = decided_txn.valid && decided_txn.source < SOURCE_REPORT_BASE;

  typedef struct packed {
    logic      valid;
    source_t   source;
    sequence_t sequence_number;
  } issued_t;

  issued_t issued_stage[STAGE_TXN:STAGE_F1];
  logic [STAGE_F1:STAGE_TXN] issued_known;

  assign issued_stage[STAGE_TXN] = '{
          valid: sequencer_issue,
          source: sequencer_pipeline_txn_s1.source,
          sequence_number: sequencer_pipeline_txn_s1.sequence_number
      };
  assign issued_known[STAGE_TXN] = 1'b1;

  for (genvar stage = STAGE_TXN + 1; stage <= STAGE_F1; stage++) begin : g_issued
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_stage[stage] <= '0;
        issued_known[stage] <= 1'b0;
      end else begin
        issued_stage[stage] <= issued_stage[stage-1];
        issued_known[stage] <= issued_known[stage-1];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      issued_known[STAGE_F1] |-> decided_txn.valid == issued_stage[STAGE_F1].valid)
  else
    $error("stage 22 valid %b against issue %b", decided_txn.valid, issued_stage[STAGE_F1].valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      issued_known[STAGE_F1] && decided_txn.valid |->
      decided_txn.sequence_number == issued_stage[STAGE_F1].sequence_number
      && decided_txn.source == issued_stage[STAGE_F1].source)
  else
    $error(
        "stage 22 holds sequence %0d source %0d, issued sequence %0d source %0d",
        decided_txn.sequence_number,
        decided_txn.source,
        issued_stage[STAGE_F1].sequence_number,
        issued_stage[STAGE_F1].source
    );

  // A strategy record leaves as one venue record or one response, never both
  assert property (@(posedge clk) disable iff (!rst_n)
      strategy_decided |->
      decision_egress_decided_s22.send_venue != decision_egress_decided_s22.send_response)
  else
    $error(
        "strategy sequence %0d: venue %b response %b",
        decided_txn.sequence_number,
        decision_egress_decided_s22.send_venue,
        decision_egress_decided_s22.send_response
    );

  // Reports and queries send nothing
  assign decided_source_class = {
    decided_txn.source == SOURCE_HOST_QUERY,
    decided_txn.source == SOURCE_MASS_CANCEL,
    decided_txn.source >= SOURCE_REPORT_BASE && decided_txn.source < SOURCE_MASS_CANCEL
  };

  assert property (@(posedge clk) disable iff (!rst_n)
      decided_txn.valid && (decided_source_class[0] || decided_source_class[2]) |->
      !decision_egress_decided_s22.send_venue && !decision_egress_decided_s22.send_response)
  else
    $error(
        "sequence %0d from source %0d sends a record",
        decided_txn.sequence_number,
        decided_txn.source
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      decided_txn.valid && decided_source_class[1] |-> !decision_egress_decided_s22.send_response)
  else $error("mass-cancel step %0d sends a response", decided_txn.sequence_number);

  // EVERY DECIDED RECORD LEAVES ONCE, IN ORDER
  // A count per output port of records decided and not yet gone. A record
  // counts from stage 24, when its first beat is due, so it may leave only
  // while one is owed, and a port that owes one presents it. Sequence numbers
  // rise along each port.
  localparam int unsigned OWED_W = 8;
  localparam int unsigned RESPONSE_SEQUENCE_BEAT = 2;
  localparam int unsigned VENUE_SEQUENCE_BEAT = 5;

  venue_t decided_venue;

  assign decided_venue = decision_egress_decided_s22.venue_type == TYPE_VENUE_NEW ?
      decided_txn.venue : decision_egress_decided_s22.order_venue;

  for (genvar port = 0; port < STRATEGY_PORTS; port++) begin : g_response_owed
    wptr_top_port_checker #(
        .PORT_KIND("response"),
        .PORT(port),
        .SEQUENCE_BEAT(RESPONSE_SEQUENCE_BEAT),
        .OWED_W(OWED_W)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .pushed(decided_txn.valid && decision_egress_decided_s22.send_response
            && decided_txn.session == session_t'(port)),
        .tdata(m_response_tdata[port]),
        .tvalid(m_response_tvalid[port]),
        .tready(m_response_tready[port]),
        .tlast(m_response_tlast[port])
    );
  end

  for (genvar venue = 0; venue < VENUE_PORTS; venue++) begin : g_venue_owed
    wptr_top_port_checker #(
        .PORT_KIND("venue"),
        .PORT(venue),
        .SEQUENCE_BEAT(VENUE_SEQUENCE_BEAT),
        .OWED_W(OWED_W)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .pushed(decided_txn.valid && decision_egress_decided_s22.send_venue
            && decided_venue == venue_t'(venue)),
        .tdata(m_venue_tdata[venue]),
        .tvalid(m_venue_tvalid[venue]),
        .tready(m_venue_tready[venue]),
        .tlast(m_venue_tlast[venue])
    );
  end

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
    .sequencer_pipeline_txn_s1(sequencer_pipeline_txn_s1),
    .decision_egress_decided_s22(decision_egress_decided_s22)
);
