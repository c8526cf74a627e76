package mdn_host_tb_pkg;
  import mdn_pkg::*;

  localparam int unsigned DATA_BYTES = AXI_DATA_W / 8;

  // one line of a burst as the specification walks it
  class line_rec;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [ LINE_BYTES-1:0] strb;
    logic [  LINE_BITS-1:0] data;
    bit                     decerr;
    bit                     accepted;
    // read return as sent by the subchannel model
    logic [  LINE_BITS-1:0] ret_data;
    logic [            1:0] ret_resp;
    bit                     ret_poison;
  endclass

  class burst_rec;
    bit                       write;
    int                       port;
    logic    [  AXI_ID_W-1:0] id;
    logic    [AXI_ADDR_W-1:0] addr;
    int                       len;
    int                       size;
    int                       burst;
    logic    [ AXI_QOS_W-1:0] qos;
    bit                       lock;
    logic    [AXI_ADDR_W-1:0] beat_addr        [$];
    int                       beat_line        [$];
    logic    [AXI_DATA_W-1:0] wdata            [$];
    logic    [AXI_STRB_W-1:0] wstrb            [$];
    bit                       wlast            [$];
    line_rec                  lines            [$];
    int                       wdone_pending;
    int                       lines_unaccepted;
    bit                       decerr;
    int                       next_beat;
  endclass

  // beat addresses of a burst, AMBA AXI4 section A3.4.1
  function automatic void walk_burst(burst_rec b, logic [LINE_ADDR_W-1:0] capacity_lines);
    longint unsigned start = b.addr;
    longint unsigned number_bytes = 64'd1 << b.size;
    longint unsigned wrap_bytes = number_bytes * (b.len + 1);
    longint unsigned lower_wrap = (start / wrap_bytes) * wrap_bytes;
    longint unsigned address = start;
    b.beat_addr.delete();
    b.beat_line.delete();
    b.lines.delete();
    for (int i = 0; i <= b.len; i++) begin
      longint unsigned line_addr;
      if (i > 0) begin
        if (b.burst == 0) begin
          address = start;
        end else begin
          address = (address / number_bytes) * number_bytes + number_bytes;
          if (b.burst == 2 && address >= lower_wrap + wrap_bytes) address = address - wrap_bytes;
        end
      end
      b.beat_addr.push_back(address);
      line_addr = address / LINE_BYTES;
      if (b.lines.size() == 0 || b.lines[$].line_addr != LINE_ADDR_W'(line_addr)) begin
        line_rec l = new();
        l.line_addr = LINE_ADDR_W'(line_addr);
        l.strb = '0;
        l.data = '0;
        l.decerr = LINE_ADDR_W'(line_addr) >= capacity_lines;
        b.lines.push_back(l);
      end
      b.beat_line.push_back(b.lines.size() - 1);
    end
  endfunction

  // byte lanes of one beat
  function automatic logic [AXI_STRB_W-1:0] beat_lanes(burst_rec b, int beat);
    longint unsigned number_bytes = 64'd1 << b.size;
    longint unsigned address = b.beat_addr[beat];
    longint unsigned aligned = (address / number_bytes) * number_bytes;
    int lower = int'(address % DATA_BYTES);
    int upper = int'((aligned % DATA_BYTES) + number_bytes - 1);
    logic [AXI_STRB_W-1:0] lanes = '0;
    for (int k = lower; k <= upper; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction

  // initial memory pattern
  function automatic logic [LINE_BITS-1:0] line_pattern(logic [LINE_ADDR_W-1:0] line_addr);
    logic [LINE_BITS-1:0] value;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      value[w*32+:32] = 32'(line_addr) * 32'h9e3779b1 + 32'(w) * 32'h85ebca6b;
    end
    return value;
  endfunction

endpackage
