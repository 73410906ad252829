// Exposure query request, result capture and query registers.
module wptr_csr_query
  import wptr_pkg::*;
  import wptr_csr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   query_start,
    input  account_t               query_account,
    input  instrument_t            query_instrument,
    output logic                   query_busy,
    output logic                   csr_arbiter_query_request,
    output account_t               csr_arbiter_query_account,
    output instrument_t            csr_arbiter_query_instrument,
    input  logic                   arbiter_csr_query_grant,
    input  position_query_t        position_csr_query,
    input  logic                   position_csr_query_valid,
    input  logic                   query_sequenced_s22,
    input  sequence_t              query_sequence_s22,
    input  logic                   read_fire,
    input  address_t               read_address,
    output logic            [31:0] query_read_value
);

  // REQUEST
  // The key is copied at the start, so a later QUERY_KEY write cannot move a
  // request that waits for its grant.
  logic busy_q;
  logic request_q;
  account_t request_account_q;
  instrument_t request_instrument_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      request_q <= 1'b0;
      request_account_q <= '0;
      request_instrument_q <= '0;
    end else begin
      if (query_start) begin
        busy_q <= 1'b1;
      end else if (position_csr_query_valid) begin
        busy_q <= 1'b0;
      end
      if (query_start) begin
        request_q <= 1'b1;
      end else if (arbiter_csr_query_grant) begin
        request_q <= 1'b0;
      end
      if (query_start) begin
        request_account_q <= query_account;
        request_instrument_q <= query_instrument;
      end
    end
  end

  assign query_busy = busy_q;
  assign csr_arbiter_query_request = request_q;
  assign csr_arbiter_query_account = request_account_q;
  assign csr_arbiter_query_instrument = request_instrument_q;

  // RESULT
  position_query_t result_q;
  sequence_t sequence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q   <= '0;
      sequence_q <= '0;
    end else begin
      if (position_csr_query_valid) begin
        result_q <= position_csr_query;
      end
      if (query_sequenced_s22) begin
        sequence_q <= query_sequence_s22;
      end
    end
  end

  // HIGH WORD LATCHES
  // Reading a low word latches every word above it.
  logic [31:0] sequence_high_q;
  logic [31:0] open_buy_high_q;
  logic [31:0] open_sell_high_q;
  logic [31:0] net_high_q;
  logic [OPEN_NOTIONAL_W-1:32] account_open_high_q;
  logic [OPEN_NOTIONAL_W-1:32] group_open_high_q;
  logic [OPEN_NOTIONAL_W-1:32] firm_open_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_high_q <= '0;
      open_buy_high_q <= '0;
      open_sell_high_q <= '0;
      net_high_q <= '0;
      account_open_high_q <= '0;
      group_open_high_q <= '0;
      firm_open_high_q <= '0;
    end else if (read_fire) begin
      case (read_address)
        ADDRESS_QUERY_SEQ_LO: sequence_high_q <= sequence_q[63:32];
        ADDRESS_QUERY_OPEN_BUY_LO: open_buy_high_q <= result_q.open_buy[63:32];
        ADDRESS_QUERY_OPEN_SELL_LO: open_sell_high_q <= result_q.open_sell[63:32];
        ADDRESS_QUERY_NET_LO: net_high_q <= result_q.net[63:32];
        ADDRESS_QUERY_ACCOUNT_OPEN: begin
          account_open_high_q <= result_q.account_open[OPEN_NOTIONAL_W-1:32];
        end
        ADDRESS_QUERY_GROUP_OPEN: begin
          group_open_high_q <= result_q.group_open[OPEN_NOTIONAL_W-1:32];
        end
        ADDRESS_QUERY_FIRM_OPEN: begin
          firm_open_high_q <= result_q.firm_open[OPEN_NOTIONAL_W-1:32];
        end
        default: begin
        end
      endcase
    end
  end

  // READ DATA
  function automatic logic [31:0] open_word(logic [1:0] word, logic [31:0] low,
                                            logic [OPEN_NOTIONAL_W-1:32] high);
    return word == 2'd0 ? low : high[32*word+:32];
  endfunction

  always_comb begin
    query_read_value = '0;
    case (read_address)
      ADDRESS_QUERY_STATUS: query_read_value[1:0] = {result_q.found, busy_q};
      ADDRESS_QUERY_SEQ_LO: query_read_value = sequence_q[31:0];
      ADDRESS_QUERY_SEQ_HI: query_read_value = sequence_high_q;
      ADDRESS_QUERY_OPEN_BUY_LO: query_read_value = result_q.open_buy[31:0];
      ADDRESS_QUERY_OPEN_BUY_HI: query_read_value = open_buy_high_q;
      ADDRESS_QUERY_OPEN_SELL_LO: query_read_value = result_q.open_sell[31:0];
      ADDRESS_QUERY_OPEN_SELL_HI: query_read_value = open_sell_high_q;
      ADDRESS_QUERY_NET_LO: query_read_value = result_q.net[31:0];
      ADDRESS_QUERY_NET_HI: query_read_value = net_high_q;
      default: begin
        if (read_address >= ADDRESS_QUERY_FIRM_OPEN && read_address < ADDRESS_SESSION_RATE) begin
          query_read_value =
              open_word(read_address[3:2], result_q.firm_open[31:0], firm_open_high_q);
        end else if (read_address >= ADDRESS_QUERY_GROUP_OPEN) begin
          query_read_value =
              open_word(read_address[3:2], result_q.group_open[31:0], group_open_high_q);
        end else if (read_address >= ADDRESS_QUERY_ACCOUNT_OPEN) begin
          query_read_value =
              open_word(read_address[3:2], result_q.account_open[31:0], account_open_high_q);
        end
      end
    endcase
  end

endmodule
