// Assertions for wptr_ingress_port.
module wptr_ingress_port_checker
  import wptr_pkg::*;
#(
    parameter  bit          REPORT       = 1'b0,
    localparam int unsigned SLOT_COUNT_W = $clog2(RESPONSE_RECORDS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_active,
    input logic [      BEAT_W-1:0] s_tdata,
    input logic                    s_tvalid,
    input logic                    s_tready,
    input logic                    s_tlast,
    input logic                    egress_ingress_slot_return,
    input logic                    ingress_arbiter_request,
    input logic [    RECORD_W-1:0] ingress_arbiter_record,
    input logic                    ingress_arbiter_malformed,
    input logic                    arbiter_ingress_grant,
    input logic [SLOT_COUNT_W-1:0] slot_count_q,
    input logic                    slot_take,
    input logic                    slot_return,
    input logic                    first_beat,
    input logic                    beat_keep,
    input logic                    discard_q,
    input logic                    record_end,
    input logic                    queue_in_ready
);

  // STREAM
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !s_tready)
  else $error("TREADY high during the init sweep");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_tvalid && !s_tready |=> s_tvalid && $stable(
      s_tdata
  ) && $stable(
      s_tlast
  ))
  else $error("stream source changed a beat that was not taken");

  // RECORD QUEUE
  assert property (@(posedge clk) disable iff (!rst_n) record_end |-> queue_in_ready)
  else $error("record completed without queue room");

  assert property (@(posedge clk) disable iff (!rst_n) discard_q |-> first_beat)
  else $error("discard while a record is open");

  assert property (@(posedge clk) disable iff (!rst_n)
      arbiter_ingress_grant |-> ingress_arbiter_request)
  else $error("grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_arbiter_request && !arbiter_ingress_grant |=> ingress_arbiter_request && $stable(
      ingress_arbiter_record
  ) && $stable(
      ingress_arbiter_malformed
  ))
  else $error("waiting record changed before its grant");

  // RESPONSE SLOTS
  if (!REPORT) begin : g_slots
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_count_q <= SLOT_COUNT_W'(RESPONSE_RECORDS))
    else $error("%0d response slots free", slot_count_q);

    assert property (@(posedge clk) disable iff (!rst_n)
        slot_return && !slot_take |-> slot_count_q < SLOT_COUNT_W'(RESPONSE_RECORDS))
    else $error("slot returned with every slot free");

    assert property (@(posedge clk) disable iff (!rst_n)
        beat_keep && first_beat |-> slot_count_q != '0)
    else $error("first beat taken without a free slot");
  end

endmodule

bind wptr_ingress_port wptr_ingress_port_checker #(
    .REPORT(REPORT)
) u_wptr_ingress_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .s_tdata(s_tdata),
    .s_tvalid(s_tvalid),
    .s_tready(s_tready),
    .s_tlast(s_tlast),
    .egress_ingress_slot_return(egress_ingress_slot_return),
    .ingress_arbiter_request(ingress_arbiter_request),
    .ingress_arbiter_record(ingress_arbiter_record),
    .ingress_arbiter_malformed(ingress_arbiter_malformed),
    .arbiter_ingress_grant(arbiter_ingress_grant),
    .slot_count_q(slot_count_q),
    .slot_take(slot_take),
    .slot_return(slot_return),
    .first_beat(first_beat),
    .beat_keep(beat_keep),
    .discard_q(discard_q),
    .record_end(record_end),
    .queue_in_ready(queue_in_ready)
);
