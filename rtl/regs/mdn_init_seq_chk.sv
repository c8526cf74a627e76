module mdn_init_seq_chk
  import mdn_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        regs_init_start,
    input logic                        init_regs_busy,
    input logic                        init_regs_done,
    input logic        [NUM_SUBCH-1:0] init_sched_req_valid,
    input mdn_rowreq_t [NUM_SUBCH-1:0] init_sched_req,
    input logic        [NUM_SUBCH-1:0] sched_init_gnt,
    input logic        [NUM_SUBCH-1:0] init_phy_dram_rst_n,
    input logic        [NUM_SUBCH-1:0] init_phy_init_start,
    input logic                        init_host_open
);

  // busy and done
  assert property (@(posedge clk) disable iff (!rst_n) !(init_regs_busy && init_regs_done));

  assert property (@(posedge clk) disable iff (!rst_n) init_host_open |-> init_regs_done);

  assert property (@(posedge clk) disable iff (!rst_n) init_regs_done |=> init_regs_done);

  // dram reset released only once the sequence runs
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_phy_dram_rst_n != '0) |-> (init_regs_busy || init_regs_done));

  assert property (@(posedge clk) disable iff (!rst_n)
    (init_phy_dram_rst_n != '0) |=> (init_phy_dram_rst_n != '0));

  assert property (@(posedge clk) disable iff (!rst_n)
    (init_phy_init_start != '0) |-> init_regs_busy);

  // request handshake
  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_init_gnt[s] |-> init_sched_req_valid[s]);

    assert property (@(posedge clk) disable iff (!rst_n)
      (init_sched_req_valid[s] && !sched_init_gnt[s]) |=>
        (init_sched_req_valid[s] && $stable(
        init_sched_req[s]
    )));

    assert property (@(posedge clk) disable iff (!rst_n)
      init_sched_req_valid[s] |->
        ((init_sched_req[s].cmd == CMD_MRW) || (init_sched_req[s].cmd == CMD_MPC)));

    assert property (@(posedge clk) disable iff (!rst_n)
      init_sched_req_valid[s] |-> (init_regs_busy && (init_phy_dram_rst_n[s] == 1'b1)));
  end

  // both subchannels carry the same command
  assert property (@(posedge clk) disable iff (!rst_n)
    (init_sched_req_valid == '1) |-> (init_sched_req[0] == init_sched_req[NUM_SUBCH-1]));

  // a start outside the configuration state is ignored
  assert property (@(posedge clk) disable iff (!rst_n)
    (regs_init_start && init_regs_done) |=> init_regs_done);

endmodule

bind mdn_init_seq mdn_init_seq_chk u_init_seq_chk (.*);
