module mdn_addr_map
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input  mdn_map_cfg_t                    cfg_map,
    input  logic          [LINE_ADDR_W-1:0] port_map_line_addr,
    output mdn_map_line_t                   map_port_line
);

  function automatic logic select_bit(logic [LINE_ADDR_W-1:0] line_addr,
                                      logic [LINE_ADDR_SEL_W-1:0] sel);
    return (32'(sel) < LINE_ADDR_W) ? line_addr[sel] : 1'b0;
  endfunction

  logic [RANK_W-1:0] rank;
  logic [  BG_W-1:0] bg;
  logic [  BA_W-1:0] bank;
  logic [ ROW_W-1:0] row;
  logic [ COL_W-1:0] col;

  // coordinate bit selection
  always_comb begin
    for (int unsigned i = 0; i < RANK_W; i++) begin
      rank[i] = cfg_map.two_ranks && select_bit(port_map_line_addr, cfg_map.rank_sel[i]);
    end
    for (int unsigned i = 0; i < BG_W; i++) begin
      bg[i] = select_bit(port_map_line_addr, cfg_map.bg_sel[i]);
    end
    for (int unsigned i = 0; i < BA_W; i++) begin
      bank[i] = select_bit(port_map_line_addr, cfg_map.bank_sel[i]);
    end
    for (int unsigned i = 0; i < ROW_W; i++) begin
      row[i] = select_bit(port_map_line_addr, cfg_map.row_sel[i]);
    end
    for (int unsigned i = 0; i < COL_W; i++) begin
      col[i] = select_bit(port_map_line_addr, cfg_map.col_sel[i]);
    end
  end

  // bank swizzle and capacity check
  always_comb begin
    map_port_line.subch = select_bit(port_map_line_addr, cfg_map.subch_sel);
    map_port_line.coord.rank = rank;
    map_port_line.coord.bg = cfg_map.xor_en ? bg ^ row[BG_W-1:0] : bg;
    map_port_line.coord.bank = cfg_map.xor_en ? bank ^ row[BG_W+BA_W-1:BG_W] : bank;
    map_port_line.coord.row = row;
    map_port_line.coord.col = col;
    map_port_line.decerr = (port_map_line_addr >> CAP_SHIFT) >= LINE_ADDR_W'(cfg_map.capacity);
  end

endmodule
