module mdn_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1,
    localparam int unsigned BE_W = (WIDTH + 7) / 8
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [  BE_W-1:0] wr_be,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = unsigned'($clog2(MACRO_DEPTH));
  localparam int unsigned TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_W = TILES * MACRO_WIDTH;

  logic [WIDTH-1:0] wr_mask;

  // byte enables to bit mask
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      wr_mask[bit_index] = wr_be[bit_index/8];
    end
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= (mem_q[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;
  end else begin : g_macros
    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] wr_mask_pad;
    // the padding bits of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] rd_data_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MACRO_ADDR_W-1:0] wr_addr_macro;
    logic [MACRO_ADDR_W-1:0] rd_addr_macro;

    // zero extension to whole tiles and macro addresses
    always_comb begin
      wr_data_pad = '0;
      wr_mask_pad = '0;
      wr_addr_macro = '0;
      rd_addr_macro = '0;
      wr_data_pad[WIDTH-1:0] = wr_data;
      wr_mask_pad[WIDTH-1:0] = wr_mask;
      wr_addr_macro[ADDR_W-1:0] = wr_addr;
      rd_addr_macro[ADDR_W-1:0] = rd_addr;
    end

    assign rd_data = rd_data_pad[WIDTH-1:0];

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (MACRO_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_macro),
            .rdata_out(rd_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_macro),
            .wdata_in (wr_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wr_mask_pad[tile*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_macro),
            .rdata_out(rd_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_macro),
            .wdata_in (wr_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wr_mask_pad[tile*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr_macro),
            .rdata_out(rd_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr_macro),
            .wdata_in (wr_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wr_mask_pad[tile*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
