package mdn_apb_pkg;
  import mdn_dv_pkg::*;

  typedef enum int {
    APB_EXPECT_OK,
    APB_EXPECT_ERROR,
    APB_EXPECT_ANY
  } mdn_apb_expect_e;

  typedef struct {
    bit          completed;
    bit          slverr;
    logic [31:0] rdata;
    int unsigned wait_cycles;
    longint      cycle;
  } mdn_apb_result_t;

  // every transfer has exactly this many wait states outside a core reset
  localparam int unsigned APB_WAIT_STATES = 6;

  class mdn_apb_bfm;
    virtual mdn_apb_if vif;
    int unsigned       max_wait;
    bit                exact_wait_states;
    int unsigned       epoch;
    int unsigned       transfers;
    int unsigned       idle_max;

    function new(virtual mdn_apb_if apb);
      vif = apb;
      max_wait = 0;
      exact_wait_states = 1;
      idle_max = 0;
    endfunction

    function void drive_idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // an APB reset abandons the transfer in flight
    function void abandon();
      epoch++;
      drive_idle();
    endfunction

    task automatic transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            mdn_apb_expect_e expect_kind, output mdn_apb_result_t result);
      int unsigned my_epoch = epoch;
      result.completed = 0;
      result.slverr = 0;
      result.rdata = '0;
      result.wait_cycles = 0;
      repeat (random_range(0, idle_max)) @(negedge vif.clk);
      @(negedge vif.clk);
      if (epoch != my_epoch) return;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'(0);
      vif.pstrb = write ? strb : 4'(0);
      vif.pprot = 3'($urandom);
      @(negedge vif.clk);
      if (epoch != my_epoch) return;
      vif.penable = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (epoch != my_epoch) return;
        if (vif.pready === 1'b1) break;
        result.wait_cycles++;
        if (max_wait != 0 && result.wait_cycles > max_wait) begin
          fail($sformatf("apb: no PREADY for %s of %03h after %0d cycles", write ? "write" : "read", addr,
                         result.wait_cycles));
          drive_idle();
          return;
        end
      end
      result.completed = 1;
      result.slverr = vif.pslverr;
      result.rdata = vif.prdata;
      result.cycle = cycle_count;
      transfers++;
      if (exact_wait_states && result.wait_cycles != APB_WAIT_STATES) begin
        fail($sformatf("apb: %s of %03h took %0d wait states, expected %0d", write ? "write" : "read", addr,
                       result.wait_cycles, APB_WAIT_STATES));
      end
      if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata))) begin
        fail($sformatf("apb: unknown PSLVERR or PRDATA on %s of %03h", write ? "write" : "read", addr));
      end
      if (expect_kind == APB_EXPECT_OK && result.slverr) begin
        fail($sformatf("apb: unexpected PSLVERR on %s of %03h", write ? "write" : "read", addr));
      end else if (expect_kind == APB_EXPECT_ERROR && !result.slverr) begin
        fail($sformatf("apb: expected PSLVERR on %s of %03h", write ? "write" : "read", addr));
      end
      @(negedge vif.clk);
      if (epoch == my_epoch) drive_idle();
    endtask

    task automatic write(logic [11:0] addr, logic [31:0] data, mdn_apb_expect_e expect_kind = APB_EXPECT_OK,
                         logic [3:0] strb = 4'hf);
      mdn_apb_result_t result;
      transfer(1, addr, data, strb, expect_kind, result);
    endtask

    task automatic read(logic [11:0] addr, output logic [31:0] data,
                        input mdn_apb_expect_e expect_kind = APB_EXPECT_OK);
      mdn_apb_result_t result;
      transfer(0, addr, '0, '0, expect_kind, result);
      data = result.rdata;
    endtask

    task automatic check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        fail($sformatf("apb: register %03h reads %08h, expected %08h under mask %08h", addr, data, expected, mask));
      end
    endtask

  endclass

endpackage
