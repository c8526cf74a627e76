module mdn_rbuf_arb
  import mdn_pkg::*;
#(
    parameter int unsigned SLOTS = RB_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // allocation order
    input logic [NUM_PORTS-1:0]                rbuf_arb_alloc_valid,
    input logic [NUM_PORTS-1:0][RB_SLOT_W-1:0] rbuf_arb_alloc_slot,

    // oldest eligible slot per port
    input  logic [NUM_PORTS-1:0][    SLOTS-1:0] rbuf_arb_eligible,
    output logic [NUM_PORTS-1:0]                arb_rbuf_pick_valid,
    output logic [NUM_PORTS-1:0][    SLOTS-1:0] arb_rbuf_pick_onehot,
    output logic [NUM_PORTS-1:0][RB_SLOT_W-1:0] arb_rbuf_pick_slot
);

  // older_q[i][j] is set when slot i was allocated before slot j
  logic [    SLOTS-1:0][SLOTS-1:0] older_q;
  logic [    SLOTS-1:0][SLOTS-1:0] older_d;
  logic                            older_en;
  logic [NUM_PORTS-1:0][SLOTS-1:0] alloc_onehot;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      alloc_onehot[p] = '0;
      if (rbuf_arb_alloc_valid[p]) alloc_onehot[p][rbuf_arb_alloc_slot[p]] = 1'b1;
    end
  end

  // age matrix update
  always_comb begin
    older_d = older_q;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      for (int unsigned j = 0; j < SLOTS; j++) begin
        if (alloc_onehot[0][i] || alloc_onehot[1][i]) older_d[i][j] = 1'b0;
      end
    end
    for (int unsigned i = 0; i < SLOTS; i++) begin
      for (int unsigned j = 0; j < SLOTS; j++) begin
        if ((alloc_onehot[0][j] || alloc_onehot[1][j]) && i != j
            && !(alloc_onehot[1][i] && alloc_onehot[0][j])) begin
          older_d[i][j] = 1'b1;
        end
      end
    end
  end

  assign older_en = |rbuf_arb_alloc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (older_en) begin
      older_q <= older_d;
    end
  end

  // oldest pick
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      arb_rbuf_pick_slot[p] = '0;
      for (int unsigned i = 0; i < SLOTS; i++) begin
        logic blocked;
        blocked = 1'b0;
        for (int unsigned j = 0; j < SLOTS; j++) begin
          if (rbuf_arb_eligible[p][j] && older_q[j][i]) blocked = 1'b1;
        end
        arb_rbuf_pick_onehot[p][i] = rbuf_arb_eligible[p][i] && !blocked;
      end
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (arb_rbuf_pick_onehot[p][i]) arb_rbuf_pick_slot[p] |= RB_SLOT_W'(i);
      end
      arb_rbuf_pick_valid[p] = |rbuf_arb_eligible[p];
    end
  end

endmodule
