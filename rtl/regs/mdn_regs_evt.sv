module mdn_regs_evt
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [EVT_NUM-1:0]                core_evt_pulse,
    output logic [EVT_NUM-1:0][EVT_CNT_W-1:0] evt_core_count_q
);

  // wrapping counters, one per event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_core_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < EVT_NUM; i++) begin
        if (core_evt_pulse[i]) evt_core_count_q[i] <= evt_core_count_q[i] + 1'b1;
      end
    end
  end

endmodule
