// Serial model of the session and account token buckets.
package wptr_rate_model_pkg;

  typedef struct packed {
    logic [31:0] interval;
    logic [15:0] burst;
  } bucket_params_t;

  // TAT <= t + (B - 1) x I, with B = 0 read as 1, and I = 0 always conforming
  function automatic bit bucket_conforms(logic [63:0] tat, logic [63:0] cycle,
                                         bucket_params_t params);
    logic [127:0] burst;
    logic [127:0] limit;
    if (params.interval == 0) return 1'b1;
    burst = (params.burst == 0) ? 128'd1 : 128'(params.burst);
    limit = 128'(cycle) + (burst - 128'd1) * 128'(params.interval);
    return 128'(tat) <= limit;
  endfunction

  // TAT = max(TAT, t) + I
  function automatic logic [63:0] bucket_take(logic [63:0] tat, logic [63:0] cycle,
                                              logic [31:0] interval);
    logic [127:0] later;
    later = (tat > cycle) ? 128'(tat) : 128'(cycle);
    later = later + 128'(interval);
    if (later[127:64] != 0) $fatal(1, "model TAT beyond 64 bits, the test must stay below");
    return later[63:0];
  endfunction

endpackage
