module tb;
  import mdn_pkg::*;
  import mdn_reg_pkg::*;

  import "DPI-C" function int mdn_header_count();
  import "DPI-C" function string mdn_header_name(input int i);
  import "DPI-C" function int unsigned mdn_header_offset(input int i);
  import "DPI-C" function int unsigned mdn_header_reset(input int i);

  typedef struct {
    logic [31:0] offset;
    logic [31:0] reset;
  } entry_t;

  entry_t package_regs[string];
  int unsigned errors = 0;

  function automatic void add(input string name, input logic [REG_ADDR_W-1:0] offset,
                              input logic [REG_DATA_W-1:0] reset);
    entry_t e;
    e.offset = 32'(offset);
    e.reset  = reset;
    if (package_regs.exists(name)) $fatal(1, "register %s listed twice", name);
    package_regs[name] = e;
  endfunction

  function automatic void add_cfg(input string name, input int unsigned index);
    add(name, CFG_OFFSET[index], CFG_RESET[index]);
  endfunction

  // every register of the SystemVerilog package under the header's name
  function automatic void build();
    string subch_names[13] = '{"0", "1", "2", "3", "4", "5", "6", "7", "8", "9", "10", "11", "12"};
    add("ID", REG_ID_OFFSET, REG_ID_RESET);
    add("VERSION", REG_VERSION_OFFSET, REG_VERSION_RESET);
    add("BUILD", REG_BUILD_OFFSET, REG_BUILD_RESET);
    add("INIT_CTRL", REG_INIT_CTRL_OFFSET, REG_INIT_CTRL_RESET);
    add("INIT_STATUS", REG_INIT_STATUS_OFFSET, REG_INIT_STATUS_RESET);
    add("STATUS", REG_STATUS_OFFSET, REG_STATUS_RESET);
    add("PWR_STATUS", REG_PWR_STATUS_OFFSET, REG_PWR_STATUS_RESET);
    add("MARK", REG_MARK_OFFSET, REG_MARK_RESET);
    add("INT_RAW", REG_INT_RAW_OFFSET, REG_INT_RAW_RESET);
    add("INT_ENABLE", REG_INT_ENABLE_OFFSET, REG_INT_ENABLE_RESET);
    add("INT_STATUS", REG_INT_STATUS_OFFSET, REG_INT_STATUS_RESET);
    if (CFG_OFFSET[CFG_INT_ENABLE] != REG_INT_ENABLE_OFFSET ||
        CFG_RESET[CFG_INT_ENABLE] != REG_INT_ENABLE_RESET) begin
      $fatal(1, "INT_ENABLE differs between its two package entries");
    end
    add_cfg("TIM_ROW", CFG_TIM_ROW);
    add_cfg("TIM_ACT", CFG_TIM_ACT);
    add_cfg("TIM_CCD", CFG_TIM_CCD);
    add_cfg("TIM_RECOV", CFG_TIM_RECOV);
    add_cfg("TIM_BUS", CFG_TIM_BUS);
    add_cfg("TIM_PWR", CFG_TIM_PWR);
    add_cfg("TIM_LAT", CFG_TIM_LAT);
    add_cfg("TIM_RFC", CFG_TIM_RFC);
    add_cfg("TIM_RFM", CFG_TIM_RFM);
    add_cfg("TIM_LONG", CFG_TIM_LONG);
    add_cfg("TIM_REFI", CFG_TIM_REFI);
    add_cfg("MAP_BG", CFG_MAP_BG);
    add_cfg("MAP_BA", CFG_MAP_BA);
    add_cfg("MAP_COL0", CFG_MAP_COL0);
    add_cfg("MAP_COL1", CFG_MAP_COL1);
    add_cfg("MAP_ROW0", CFG_MAP_ROW0);
    add_cfg("MAP_ROW1", CFG_MAP_ROW1);
    add_cfg("MAP_ROW2", CFG_MAP_ROW2);
    add_cfg("MAP_ROW3", CFG_MAP_ROW3);
    add_cfg("MAP_ROW4", CFG_MAP_ROW4);
    add_cfg("MAP_CTRL", CFG_MAP_CTRL);
    add_cfg("MAP_CAP", CFG_MAP_CAP);
    add_cfg("ECC_MODE", CFG_ECC_MODE);
    add_cfg("REF_CTRL", CFG_REF_CTRL);
    add_cfg("INIT_CFG", CFG_INIT_CFG);
    add_cfg("INIT_HOLD", CFG_INIT_HOLD);
    add_cfg("INIT_WAIT", CFG_INIT_WAIT);
    add_cfg("SCHED_PAGE", CFG_SCHED_PAGE);
    add_cfg("SCHED_WM", CFG_SCHED_WM);
    add_cfg("SCHED_AGE", CFG_SCHED_AGE);
    add_cfg("SCHED_QOS", CFG_SCHED_QOS);
    add_cfg("RH_CTRL", CFG_RH_CTRL);
    add_cfg("RH_RAA", CFG_RH_RAA);
    add_cfg("SCRUB_CTRL", CFG_SCRUB_CTRL);
    add_cfg("SCRUB_INT", CFG_SCRUB_INT);
    add_cfg("DEV_THR", CFG_DEV_THR);
    add_cfg("PWR_CTRL", CFG_PWR_CTRL);
    add_cfg("PWR_SR_IDLE", CFG_PWR_SR_IDLE);
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        for (int unsigned w = 0; w < DEV_CNT_WORDS; w++) begin
          add($sformatf("DEV_CNT_%0d_%0d_%0d", s, r, w),
              REG_DEV_CNT_OFFSET + REG_ADDR_W'(DEV_CNT_GROUP_STRIDE * (s * NUM_RANKS + r) + 4 * w),
              REG_DEV_CNT_RESET);
        end
      end
    end
    add("ERRLOG_HEAD0", REG_ERRLOG_HEAD0_OFFSET, REG_ERRLOG_RESET);
    add("ERRLOG_HEAD1", REG_ERRLOG_HEAD1_OFFSET, REG_ERRLOG_RESET);
    add("ERRLOG_HEAD2", REG_ERRLOG_HEAD2_OFFSET, REG_ERRLOG_RESET);
    add("ERRLOG_POP", REG_ERRLOG_POP_OFFSET, REG_ERRLOG_RESET);
    add("ERRLOG_STATUS", REG_ERRLOG_STATUS_OFFSET, REG_ERRLOG_RESET);
    add("ERRLOG_OVF", REG_ERRLOG_OVF_OFFSET, REG_ERRLOG_RESET);
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      for (int unsigned f = 0; f < EVT_SUBCH_NUM; f++) begin
        add($sformatf("EVT_S%0d_%0d", s, f),
            REG_EVT_SUBCH_OFFSET + REG_ADDR_W'(EVT_SUBCH_STRIDE * s + 4 * f), REG_EVT_RESET);
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned f = 0; f < EVT_PORT_NUM; f++) begin
        add($sformatf("EVT_P%0d_%0d", p, f),
            REG_EVT_PORT_OFFSET + REG_ADDR_W'(EVT_PORT_STRIDE * p + 4 * f), REG_EVT_RESET);
      end
    end
    for (int unsigned i = 0; i < MRW_LIST_DEPTH; i++) begin
      add($sformatf("MRW_LIST_%0d", i), REG_MRW_LIST_OFFSET + REG_ADDR_W'(4 * i),
          REG_MRW_LIST_RESET);
    end
  endfunction

  initial begin
    int count;
    bit seen  [string];
    build();
    count = mdn_header_count();
    if (count > 200) $fatal(1, "header table overflow: %0d registers", count);
    for (int i = 0; i < count; i++) begin
      string name;
      int unsigned offset;
      int unsigned reset;
      name   = mdn_header_name(i);
      offset = mdn_header_offset(i);
      reset  = mdn_header_reset(i);
      if (!package_regs.exists(name)) begin
        errors++;
        $display("header register %s is not in the package", name);
        continue;
      end
      if (seen.exists(name)) begin
        errors++;
        $display("header register %s listed twice", name);
      end
      seen[name] = 1'b1;
      if (package_regs[name].offset != offset || package_regs[name].reset != reset) begin
        errors++;
        $display("%s: header offset %03h reset %08h, package offset %03h reset %08h", name, offset,
                 reset, package_regs[name].offset, package_regs[name].reset);
      end
    end
    foreach (package_regs[name]) begin
      if (!seen.exists(name)) begin
        errors++;
        $display("package register %s is not in the header", name);
      end
    end
    $display("%0d header registers compared with %0d package registers", count,
             package_regs.size());
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
