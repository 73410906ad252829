// Assertions for wptr_csr.
module wptr_csr_checker
  import wptr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_done,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic          [ 1:0] s_axil_bresp,
    input logic                 s_axil_bvalid,
    input logic                 s_axil_bready,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic          [31:0] s_axil_rdata,
    input logic          [ 1:0] s_axil_rresp,
    input logic                 s_axil_rvalid,
    input logic                 s_axil_rready,
    input logic                 csr_order_epoch_write,
    input logic                 csr_bank_commit_request,
    input kill_command_t        csr_account_kill,
    input logic                 csr_audit_consumer_write,
    input logic                 csr_audit_fail_closed_clear,
    input logic                 csr_rate_write,
    input logic                 csr_arbiter_query_request,
    input account_t             csr_arbiter_query_account,
    input instrument_t          csr_arbiter_query_instrument,
    input logic                 arbiter_csr_query_grant,
    input logic                 position_csr_query_valid,
    input logic                 query_busy,
    input logic          [ 6:0] irq_status,
    input logic          [ 6:0] irq_enable,
    input logic                 irq
);

  logic write_handshake;
  logic read_handshake;

  assign write_handshake = s_axil_awvalid && s_axil_awready;
  assign read_handshake  = s_axil_arvalid && s_axil_arready;

  // AXI4-LITE
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_awvalid && s_axil_awready) == (s_axil_wvalid && s_axil_wready))
  else $error("AW and W not accepted together");

  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("ready during init");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready)
  else $error("second write accepted before the response");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("second read accepted before the data");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read data dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) write_handshake |=> s_axil_bvalid)
  else $error("write without a response");

  assert property (@(posedge clk) disable iff (!rst_n) read_handshake |=> s_axil_rvalid)
  else $error("read without data");

  // STROBES
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_order_epoch_write || csr_bank_commit_request || csr_account_kill.valid
      || csr_audit_consumer_write || csr_audit_fail_closed_clear || csr_rate_write |->
      write_handshake)
  else $error("register strobe outside a write handshake");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        csr_order_epoch_write,
        csr_bank_commit_request,
        csr_account_kill.valid,
        csr_audit_consumer_write,
        csr_audit_fail_closed_clear,
        csr_rate_write
      }
  ))
  else $error("one write raised two strobes");

  // EXPOSURE QUERY
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_arbiter_query_request && !arbiter_csr_query_grant |=> csr_arbiter_query_request
      && $stable(
      csr_arbiter_query_account
  ) && $stable(
      csr_arbiter_query_instrument
  ))
  else $error("query request dropped or changed before its grant");

  assert property (@(posedge clk) disable iff (!rst_n) csr_arbiter_query_request |-> query_busy)
  else $error("query request while not busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      query_busy && !position_csr_query_valid |=> query_busy)
  else $error("query busy cleared without a result");

  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_csr_query_grant |-> csr_arbiter_query_request)
  else $error("query grant without a request");

  // INTERRUPT
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  assert property (@(posedge clk) disable iff (!rst_n) !irq_status[2])
  else $error("mass cancel done raised although mass cancel is not built");

endmodule

bind wptr_csr wptr_csr_checker u_wptr_csr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .csr_order_epoch_write(csr_order_epoch_write),
    .csr_bank_commit_request(csr_bank_commit_request),
    .csr_account_kill(csr_account_kill),
    .csr_audit_consumer_write(csr_audit_consumer_write),
    .csr_audit_fail_closed_clear(csr_audit_fail_closed_clear),
    .csr_rate_write(csr_rate_write),
    .csr_arbiter_query_request(csr_arbiter_query_request),
    .csr_arbiter_query_account(csr_arbiter_query_account),
    .csr_arbiter_query_instrument(csr_arbiter_query_instrument),
    .arbiter_csr_query_grant(arbiter_csr_query_grant),
    .position_csr_query_valid(position_csr_query_valid),
    .query_busy(query_busy),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .irq(irq)
);
