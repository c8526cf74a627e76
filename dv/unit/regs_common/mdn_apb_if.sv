interface mdn_apb_if (
    input logic clk
);
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic               pready;
  logic        [31:0] prdata;
  logic               pslverr;

  int unsigned        max_wait = 16;
  int unsigned        last_wait;

  task automatic idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endtask

  // one transfer, driven one time unit after the rising edge
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'h0;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(posedge clk);
    #1;
    penable   = 1'b1;
    last_wait = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      last_wait++;
      if (last_wait > max_wait)
        $fatal(1, "apb: no pready for %0h after %0d cycles", addr, last_wait);
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    idle();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] wdata, output bit err);
    logic [31:0] rdata;
    transfer(1'b1, addr, wdata, 4'hf, rdata, err);
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output bit err);
    logic [31:0] rdata;
    transfer(1'b1, addr, wdata, strb, rdata, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, rdata, err);
  endtask

endinterface
