// Reset synchronizer with asynchronous assertion and synchronous release.
module wptr_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic stage_q;
  logic release_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage_q   <= 1'b0;
      release_q <= 1'b0;
    end else begin
      stage_q   <= 1'b1;
      release_q <= stage_q;
    end
  end

  assign rst_n_out = release_q;

endmodule
