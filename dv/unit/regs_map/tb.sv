module tb;
  import mdn_pkg::*;
  import mdn_regs_tb_map_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic preset_n;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  reg_desc_t regmap[$];
  logic [31:0] model[int];
  bit known[int];

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  mdn_apb_if apb (.clk(clk));

  mdn_regs_tb_harness h (
      .clk     (clk),
      .rst_n   (rst_n),
      .preset_n(preset_n),
      .apb     (apb)
  );

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("check failed at cycle %0d: %s", cycle, what);
      if (errors > 30) $fatal(1, "too many errors");
    end
  endtask

  task automatic reset_model();
    model.delete();
    known.delete();
    foreach (regmap[i]) begin
      model[int'(regmap[i].offset)] = regmap[i].reset;
      known[int'(regmap[i].offset)] = 1'b1;
    end
  endtask

  task automatic reset_all();
    apb.idle();
    rst_n = 1'b0;
    preset_n = 1'b0;
    h.clear_inputs();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    preset_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    reset_model();
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit err;
    apb.read(addr, rdata, err);
    check(!err && (rdata === value), $sformatf(
          "%s: read %03h gave %08h err %0d, expected %08h", what, addr, rdata, err, value));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value, input bit exp_err,
                              input string what);
    bit err;
    apb.write(addr, value, err);
    check(err == exp_err, $sformatf(
          "%s: write %03h = %08h gave err %0d, expected %0d", what, addr, value, err, exp_err));
  endtask

  function automatic logic [31:0] legal_value(input logic [11:0] offset, input logic [31:0] mask);
    logic [31:0] v;
    v = $urandom & mask;
    case (offset)
      12'h180: if (v[1:0] == 2'd3) v[1:0] = 2'd1;
      12'h1C0: if (v[1:0] == 2'd3) v[1:0] = 2'd0;
      12'h188: v[6:0] = 7'($urandom % 65);
      12'h030: begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (v[8*b+:4] > 4'd9) v[8*b+:4] = 4'(v[8*b+:4] % 10);
        end
      end
      default: ;
    endcase
    return v;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] m;
    for (int unsigned b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
    return m;
  endfunction

  task automatic check_all_regs(input string what);
    foreach (regmap[i]) begin
      if (regmap[i].access == ACC_RW)
        expect_read(regmap[i].offset, model[int'(regmap[i].offset)], what);
    end
    check(h.regs_cfg == expected_cfg(model), {what, ": decoded fields differ"});
  endtask

  task automatic run_init();
    logic [31:0] rdata;
    bit err;
    expect_write(12'h18C, 32'd3, 1'b0, "init hold");
    model['h18C] = 32'd3;
    expect_write(12'h190, 32'd3, 1'b0, "init wait");
    model['h190] = 32'd3;
    expect_write(12'h800, 32'h0000_1234, 1'b0, "list entry 0");
    model['h800] = 32'h0000_1234;
    expect_write(12'h804, 32'h4000_0005, 1'b0, "list entry 1");
    model['h804] = 32'h4000_0005;
    expect_write(12'h188, 32'd2, 1'b0, "init cfg");
    model['h188] = 32'd2;
    expect_write(12'h010, 32'd1, 1'b0, "init start");
    for (int i = 0; i < 50; i++) begin
      apb.read(12'h014, rdata, err);
      if (rdata == 32'd2) break;
    end
    check(rdata == 32'd2, "init did not reach DONE");
  endtask

  initial begin
    logic [31:0] rdata;
    logic [31:0] value;
    logic [3:0] strb;
    bit err;
    int unsigned count;

    build_map(regmap);
    reset_all();

    // reset values
    foreach (regmap[i]) begin
      expect_read(regmap[i].offset, regmap[i].reset, {"reset value of ", regmap[i].name});
    end
    check(h.regs_cfg == expected_cfg(model), "decoded reset fields differ");
    check(h.regs_mark == '0, "marks not clear after reset");
    $display("reset values checked: %0d registers", regmap.size());

    // every undefined word address errors, and reads return zero
    count = 0;
    for (int unsigned a = 0; a < 4096; a += 4) begin
      if (!known.exists(int'(a))) begin
        apb.read(12'(a), rdata, err);
        check(err && rdata == 0, $sformatf("undefined read %03h: err %0d data %08h", a, err, rdata
              ));
        apb.write(12'(a), 32'hffff_ffff, err);
        check(err, $sformatf("undefined write %03h accepted", a));
        count++;
      end
    end
    $display("undefined addresses checked: %0d", count);

    // unaligned addresses
    foreach (regmap[i]) begin
      if (($urandom % 4) == 0) begin
        logic [11:0] a;
        a = regmap[i].offset | 12'(1 + $urandom % 3);
        apb.read(a, rdata, err);
        check(err && rdata == 0, $sformatf("unaligned read %03h: err %0d data %08h", a, err, rdata
              ));
        apb.write(a, 32'h0000_0001, err);
        check(err, $sformatf("unaligned write %03h accepted", a));
      end
    end

    // read-only registers refuse writes and keep their value
    foreach (regmap[i]) begin
      if (regmap[i].access == ACC_RO) begin
        expect_write(regmap[i].offset, ~regmap[i].reset, 1'b1, {"read-only ", regmap[i].name});
        expect_read(regmap[i].offset, regmap[i].reset, {"read-only kept ", regmap[i].name});
      end
    end

    // every writable field in the configuration state, with full and partial strobes
    for (int pass = 0; pass < 3; pass++) begin
      foreach (regmap[i]) begin
        if (regmap[i].access == ACC_RW) begin
          value = legal_value(regmap[i].offset, regmap[i].mask);
          strb  = (pass == 0) ? 4'hf : 4'($urandom);
          apb.write_strb(regmap[i].offset, value, strb, err);
          check(!err, {"config write of ", regmap[i].name});
          model[int'(regmap[i].offset)] = (model[int'(regmap[i].offset)] & ~strobe_mask(strb)) |
              (value & strobe_mask(strb) & regmap[i].mask);
        end
      end
      check_all_regs($sformatf("configuration pass %0d", pass));
    end

    // reserved encodings
    expect_write(12'h180, 32'd3, 1'b1, "ecc mode 3");
    expect_write(12'h1C0, 32'h0000_1003, 1'b1, "page policy 3");
    expect_write(12'h188, 32'd65, 1'b1, "mrw count 65");
    expect_write(12'h188, 32'd127, 1'b1, "mrw count 127");
    expect_write(12'h030, 32'h0000_8A00, 1'b1, "mark device 10");
    expect_write(12'h030, 32'h8F00_0000, 1'b1, "mark device 15");
    check_all_regs("after reserved encodings");
    expect_write(12'h030, 32'h0000_0A00, 1'b0, "mark device 10 without valid");
    model['h030] = 32'h0000_0A00;
    expect_write(12'h188, 32'd64, 1'b0, "mrw count 64");
    model['h188] = 32'd64;
    check_all_regs("after legal edge encodings");

    // init start, then the static rule
    expect_write(12'h010, 32'd0, 1'b0, "init ctrl zero in config");
    expect_read(12'h014, 32'd0, "still in config");
    run_init();
    count = model['h164][0] ? 4 : 2;
    check(h.issued[0].size() == count && h.issued[1].size() == count, $sformatf(
          "init issued %0d commands, expected %0d", h.issued[0].size(), count));
    foreach (regmap[i]) begin
      if (regmap[i].access == ACC_RW && regmap[i].static_field) begin
        apb.write(regmap[i].offset, legal_value(regmap[i].offset, regmap[i].mask), err);
        check(err, {"static write after init accepted: ", regmap[i].name});
      end
    end
    expect_write(12'h010, 32'd1, 1'b1, "init start after done");
    expect_write(12'h010, 32'd0, 1'b0, "init ctrl zero after done");
    foreach (regmap[i]) begin
      if (regmap[i].access == ACC_RW && !regmap[i].static_field) begin
        value = legal_value(regmap[i].offset, regmap[i].mask);
        apb.write(regmap[i].offset, value, err);
        check(!err, {"dynamic write after init refused: ", regmap[i].name});
        model[int'(regmap[i].offset)] = value & regmap[i].mask;
      end
    end
    check_all_regs("after init");
    expect_read(12'h014, 32'd2, "init state done");

    // status inputs
    h.subch_regs_fatal = 2'b10;
    h.pwr_regs_status.qactive = 1'b1;
    h.pwr_regs_status.power_down = 4'b1001;
    h.pwr_regs_status.self_refresh = 4'b0110;
    h.pwr_regs_status.phy_lp = 2'b10;
    h.pwr_regs_status.q_state = 3'd5;
    h.pwr_regs_status.qreqn = 1'b0;
    h.pwr_regs_status.qacceptn = 1'b0;
    h.pwr_regs_status.qdeny = 1'b1;
    expect_read(12'h020, 32'h0000_0006, "status");
    expect_read(12'h024,
                (32'd1 << 19) | (32'd1 << 18) | (32'd5 << 12) | (32'd2 << 8) | (32'h6 << 4) | 32'h9,
                "power status");
    h.clear_inputs();

    // core reset alone returns every register to its reset value
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    reset_model();
    foreach (regmap[i]) begin
      expect_read(regmap[i].offset, regmap[i].reset, {"after core reset ", regmap[i].name});
    end

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
