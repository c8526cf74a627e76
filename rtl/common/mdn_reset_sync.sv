module mdn_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-2:0] chain_q;
  logic              out_q;

  // assertion is asynchronous, release follows the clock
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain_q <= '0;
      out_q   <= 1'b0;
    end else begin
      chain_q <= (STAGES - 1)'({chain_q, 1'b1});
      out_q   <= chain_q[STAGES-2];
    end
  end

  assign rst_n_out = out_q;

endmodule
