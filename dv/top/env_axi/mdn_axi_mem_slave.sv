package mdn_axi_mem_pkg;
  logic [511:0] memory[longint];

  function automatic void apply(longint line_address, logic [63:0] strobes, logic [511:0] data);
    logic [511:0] line = memory.exists(line_address) ? memory[line_address] : '0;
    for (int i = 0; i < 64; i++) if (strobes[i]) line[8*i+:8] = data[8*i+:8];
    memory[line_address] = line;
  endfunction
endpackage

// behavioural slave used only to check the bus models and the reference model
module mdn_axi_mem_slave
  import mdn_pkg::*;
#(
  parameter longint CAPACITY_LINES = 64'd1 << 20
) (
  input logic clk,
  mdn_axi_if  axi
);

  int unsigned          ready_percent = 70;
  int unsigned          read_delay_max = 12;
  bit                   corrupt_next_read;
  bit                   wrong_bresp_next;

  function automatic longint beat_address(longint start, int unsigned size, int unsigned len, int unsigned burst,
                                          int unsigned beat);
    longint bytes = longint'(1) << size;
    longint total = bytes * (len + 1);
    longint base_addr = start - (start % bytes);
    if (beat == 0 || burst == 0) return start;
    if (burst == 2) return (start - (start % total)) + ((base_addr + beat * bytes) % total);
    return base_addr + beat * bytes;
  endfunction

  initial begin
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    axi.bid = '0;
    axi.bresp = '0;
    axi.arready = 1'b0;
    axi.rvalid = 1'b0;
    axi.rid = '0;
    axi.rdata = '0;
    axi.rresp = '0;
    axi.rlast = 1'b0;
    axi.ruser = '0;
  end

  // write channel: one burst at a time, applied line by line before the B
  initial begin
    forever begin
      logic [AXI_ID_W-1:0] id;
      longint start;
      int unsigned size;
      int unsigned len;
      int unsigned burst;
      bit out_of_range;
      longint current;
      logic [LINE_BITS-1:0] line;
      logic [63:0] strobes;
      @(negedge clk);
      axi.awready = ($urandom % 100) < ready_percent;
      @(posedge clk);
      if (!(axi.awvalid === 1'b1 && axi.awready === 1'b1)) continue;
      id = axi.awid;
      start = longint'(axi.awaddr);
      size = axi.awsize;
      len = axi.awlen;
      burst = axi.awburst;
      @(negedge clk);
      axi.awready = 1'b0;
      out_of_range = 0;
      current = -1;
      for (int unsigned beat = 0; beat <= len; beat++) begin
        longint line_address;
        line_address = beat_address(start, size, len, burst, beat) >> 6;
        do begin
          @(negedge clk);
          axi.wready = ($urandom % 100) < ready_percent;
          @(posedge clk);
        end while (!(axi.wvalid === 1'b1 && axi.wready === 1'b1));
        if (line_address != current) begin
          if (current >= 0 && current < CAPACITY_LINES) mdn_axi_mem_pkg::apply(current, strobes, line);
          current = line_address;
          strobes = '0;
        end
        if (current >= CAPACITY_LINES) out_of_range = 1;
        for (int i = 0; i < 64; i++) begin
          if (axi.wstrb[i]) begin
            line[8*i+:8] = axi.wdata[8*i+:8];
            strobes[i] = 1'b1;
          end
        end
      end
      if (current >= 0 && current < CAPACITY_LINES) mdn_axi_mem_pkg::apply(current, strobes, line);
      @(negedge clk);
      axi.wready = 1'b0;
      axi.bvalid = 1'b1;
      axi.bid = id;
      axi.bresp = out_of_range ? 2'b11 : 2'b00;
      if (wrong_bresp_next) begin
        axi.bresp = 2'b10;
        wrong_bresp_next = 0;
      end
      do @(posedge clk); while (axi.bready !== 1'b1);
      @(negedge clk);
      axi.bvalid = 1'b0;
    end
  end

  // read channel: the burst is sampled after a random delay, then returned in order
  initial begin
    forever begin
      logic [AXI_ID_W-1:0] id;
      longint start;
      int unsigned size;
      int unsigned len;
      int unsigned burst;
      logic [LINE_BITS-1:0] lines[$];
      bit outside[$];
      @(negedge clk);
      axi.arready = ($urandom % 100) < ready_percent;
      @(posedge clk);
      if (!(axi.arvalid === 1'b1 && axi.arready === 1'b1)) continue;
      id = axi.arid;
      start = longint'(axi.araddr);
      size = axi.arsize;
      len = axi.arlen;
      burst = axi.arburst;
      @(negedge clk);
      axi.arready = 1'b0;
      repeat ($urandom % (read_delay_max + 1)) @(negedge clk);
      lines.delete();
      outside.delete();
      for (int unsigned beat = 0; beat <= len; beat++) begin
        longint line_address;
        line_address = beat_address(start, size, len, burst, beat) >> 6;
        outside.push_back(line_address >= CAPACITY_LINES);
        lines.push_back(line_address < CAPACITY_LINES && mdn_axi_mem_pkg::memory.exists(line_address) ?
                        mdn_axi_mem_pkg::memory[line_address] : '0);
      end
      for (int unsigned beat = 0; beat <= len; beat++) begin
        @(negedge clk);
        axi.rvalid = 1'b1;
        axi.rid = id;
        axi.rdata = lines[beat];
        if (corrupt_next_read) begin
          axi.rdata[7:0] = ~axi.rdata[7:0];
          corrupt_next_read = 0;
        end
        axi.rresp = outside[beat] ? 2'b11 : 2'b00;
        axi.rlast = beat == len;
        axi.ruser = '0;
        do @(posedge clk); while (axi.rready !== 1'b1);
      end
      @(negedge clk);
      axi.rvalid = 1'b0;
      axi.rlast = 1'b0;
    end
  end

endmodule
