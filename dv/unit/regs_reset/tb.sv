module tb;
  import mdn_pkg::*;
  import mdn_regs_tb_map_pkg::*;

  localparam int unsigned MAX_RESP = 12;

  logic clk = 1'b0;
  logic rst_n;
  logic preset_n;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  reg_desc_t regmap[$];
  logic [31:0] model[int];
  logic [11:0] tracked[$];
  int unsigned evt_model = 0;
  int unsigned outcome_old = 0;
  int unsigned outcome_new = 0;
  int unsigned outcome_err = 0;
  int unsigned outcome_ok = 0;
  bit evt_on = 1'b0;

  int unsigned preset_events = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;
  always @(negedge preset_n) preset_events++;

  mdn_apb_if apb (.clk(clk));

  mdn_regs_tb_harness h (
      .clk     (clk),
      .rst_n   (rst_n),
      .preset_n(preset_n),
      .apb     (apb)
  );

  initial begin
    repeat (300000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  // a steady event stream that must keep counting through an APB reset
  always @(posedge clk) begin
    if (rst_n && h.subch_regs_evt[0].act) evt_model++;
    #1;
    h.subch_regs_evt[0].act = evt_on && (($urandom % 3) == 0);
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("check failed at cycle %0d: %s", cycle, what);
      if (errors > 30) $fatal(1, "too many errors");
    end
  endtask

  // a transfer that the master abandons when its own reset is asserted
  int unsigned last_waits;

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output bit done, output logic [31:0] rdata,
                          output bit err);
    int unsigned waits;
    int unsigned events;
    events = preset_events;
    done = 1'b0;
    rdata = '0;
    err = 1'b0;
    waits = 0;
    if (!preset_n) return;
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = wdata;
    apb.pstrb = write ? strb : 4'h0;
    @(posedge clk);
    if (!preset_n || events != preset_events) begin
      apb.idle();
      return;
    end
    #1;
    if (!preset_n || events != preset_events) begin
      apb.idle();
      return;
    end
    apb.penable = 1'b1;
    forever begin
      @(negedge clk);
      if (!preset_n || events != preset_events) begin
        apb.idle();
        return;
      end
      if (apb.pready) break;
      waits++;
      check(waits < MAX_RESP, $sformatf("no pready for %03h", addr));
      if (waits >= MAX_RESP) $fatal(1, "transfer hung");
    end
    rdata = apb.prdata;
    err = apb.pslverr;
    last_waits = waits;
    @(posedge clk);
    done = preset_n && (events == preset_events);
    #1;
    apb.idle();
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata, output bit err);
    bit done;
    transfer(1'b0, addr, 32'h0, 4'h0, done, rdata, err);
    check(done, "read abandoned without a reset");
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit err;
    read(addr, rdata, err);
    check(!err && rdata === value, $sformatf(
          "%s: read %03h gave %08h err %0d, expected %08h", what, addr, rdata, err, value));
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit err;
    bit done;
    transfer(1'b1, addr, value, 4'hf, done, rdata, err);
    check(done && !err, {what, ": write failed"});
  endtask

  function automatic reg_desc_t find(input logic [11:0] offset);
    foreach (regmap[i]) if (regmap[i].offset == offset) return regmap[i];
    $fatal(1, "offset %03h not in map", offset);
  endfunction

  task automatic reset_model();
    model.delete();
    foreach (regmap[i]) model[int'(regmap[i].offset)] = regmap[i].reset;
  endtask

  // every tracked register and the decoded fields hold the model
  task automatic check_state(input string what, input logic [11:0] skip);
    foreach (tracked[i]) begin
      if (tracked[i] != skip) expect_read(tracked[i], model[int'(tracked[i])], what);
    end
    check(h.regs_cfg == expected_cfg(model), {what, ": decoded fields differ"});
  endtask

  // with present set, the master starts a read in the last reset cycle, so its access phase
  // falls in the first cycle out of reset
  task automatic pulse_preset(input int unsigned cycles_low, input bit present,
                              input logic [11:0] addr);
    preset_n = 1'b0;
    #1;
    apb.idle();
    repeat (cycles_low - 1) @(posedge clk);
    if (present) begin
      #1;
      apb.psel = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite = 1'b0;
      apb.paddr = addr;
    end
    @(posedge clk);
    // release follows the clock, as behind the reset synchronizer
    #1;
    preset_n = 1'b1;
    if (present) apb.penable = 1'b1;
  endtask

  function automatic logic [31:0] new_value(input logic [11:0] offset, input logic [31:0] old);
    reg_desc_t d;
    logic [31:0] v;
    d = find(offset);
    v = ~old & d.mask;
    if (offset == 12'h188) v[6:0] = (old[6:0] == 7'd33) ? 7'd20 : 7'd33;
    if (offset == 12'h030) begin
      // keep every mark device legal while all bits still change where they can
      for (int unsigned b = 0; b < 4; b++) v[8*b+:4] = (old[8*b+:4] == 4'd5) ? 4'd2 : 4'd5;
    end
    return v;
  endfunction

  // APB reset alone at one point of a write
  task automatic apb_reset_case(input logic [11:0] target, input logic [3:0] strb,
                                input int unsigned offset, input int unsigned delay,
                                input int unsigned cycles_low, input bit access_first);
    logic [31:0] old;
    logic [31:0] value;
    logic [31:0] expected_new;
    logic [31:0] smask;
    logic [31:0] rdata;
    bit done;
    bit err;
    string what;
    reg_desc_t d;

    d = find(target);
    old = model[int'(target)];
    value = new_value(target, old);
    for (int unsigned b = 0; b < 4; b++) smask[8*b+:8] = {8{strb[b]}};
    expected_new = (old & ~(smask & d.mask)) | (value & smask & d.mask);
    what = $sformatf("apb reset on %s offset %0d delay %0d", d.name, offset, delay);
    if ($test$plusargs("trace")) $display("%0d: %s", cycle, what);

    @(posedge clk);
    #1;
    fork
      transfer(1'b1, target, value, strb, done, rdata, err);
      begin
        repeat (offset) @(posedge clk);
        #(delay);
        pulse_preset(access_first ? cycles_low + 2 : cycles_low, access_first, target);
      end
    join

    if (access_first) begin
      for (int unsigned w = 0; w < MAX_RESP; w++) begin
        @(negedge clk);
        if (apb.pready) break;
      end
      check(apb.pready && !apb.pslverr, {what, ": access phase after reset not served"});
      rdata = apb.prdata;
      @(posedge clk);
      #1;
      apb.idle();
    end else begin
      read(target, rdata, err);
      check(!err, {what, ": first read after reset errored"});
    end

    check(rdata === old || rdata === expected_new, $sformatf(
          "%s: target reads %08h, old %08h new %08h", what, rdata, old, expected_new));
    if (done && !err) begin
      check(rdata === expected_new, {what, ": completed write lost"});
    end
    if (rdata === expected_new) outcome_new++;
    else outcome_old++;
    model[int'(target)] = rdata;
    check_state(what, target);
    expect_read(12'h014, 32'd0, {what, ": init state"});
  endtask

  // core reset alone at one point of a transfer
  task automatic core_reset_case(input bit write, input logic [11:0] target,
                                 input int unsigned offset, input int unsigned delay,
                                 input int unsigned cycles_low);
    logic [31:0] old;
    logic [31:0] rdata;
    bit done;
    bit err;
    string what;

    old = model[int'(target)];
    what = $sformatf(
        "core reset on %s %03h offset %0d delay %0d",
        write ? "write" : "read",
        target,
        offset,
        delay
    );
    @(posedge clk);
    #1;
    fork
      transfer(write, target, new_value(target, old), 4'hf, done, rdata, err);
      begin
        repeat (offset) @(posedge clk);
        #(delay);
        rst_n = 1'b0;
        repeat (cycles_low) @(posedge clk);
        #1;
        rst_n = 1'b1;
      end
    join
    check(done, {what, ": transfer abandoned"});
    if (err) outcome_err++;
    else outcome_ok++;
    if (!write) begin
      check(err ? (rdata == 0) : (rdata === old), $sformatf(
            "%s: read gave %08h err %0d, old %08h", what, rdata, err, old));
    end

    // the first cycle after the reset is served in the configuration state
    reset_model();
    evt_model = 0;
    while (!rst_n) @(posedge clk);
    expect_read(target, model[int'(target)], {what, ": first access after reset"});
    expect_read(12'h014, 32'd0, {what, ": init state"});
    check_state(what, 12'hfff);
  endtask

  initial begin
    logic [31:0] rdata;
    bit err;
    logic [11:0] targets[5] = '{12'h18C, 12'h1C8, 12'h808, 12'h030, 12'h044};

    build_map(regmap);
    tracked = '{12'h18C, 12'h1C8, 12'h808, 12'h030, 12'h044, 12'h100, 12'h1E4, 12'h80C, 12'h188};
    apb.idle();
    h.clear_inputs();
    rst_n = 1'b0;
    preset_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    preset_n = 1'b1;
    reset_model();

    foreach (tracked[i]) begin
      write(tracked[i], new_value(tracked[i], model[int'(tracked[i])]), "setup");
      model[int'(tracked[i])] = new_value(tracked[i], model[int'(tracked[i])]);
    end
    check_state("setup", 12'hfff);

    // APB reset alone at every point of a write, with events running
    evt_on = 1'b1;
    for (int unsigned offset = 0; offset < 10; offset++) begin
      foreach (targets[t]) begin
        int unsigned delays[4] = '{1, 4, 6, 8};
        foreach (delays[k]) begin
          apb_reset_case(targets[t], (targets[t] == 12'h030) ? 4'b0101 : 4'hf, offset, delays[k],
                         1 + $urandom % 3, (k == 3));
        end
      end
    end
    evt_on = 1'b0;
    repeat (2) @(posedge clk);
    expect_read(12'h408, evt_model, "events counted through APB resets");
    $display("APB reset cases: %0d writes kept the old value, %0d took the new one", outcome_old,
             outcome_new);

    // core reset alone at every point of a read and a write
    for (int unsigned offset = 0; offset < 10; offset++) begin
      int unsigned delays[3] = '{1, 5, 8};
      foreach (delays[k]) begin
        foreach (tracked[i]) begin
          write(tracked[i], new_value(tracked[i], model[int'(tracked[i])]), "before core reset");
          model[int'(tracked[i])] = new_value(tracked[i], model[int'(tracked[i])]);
        end
        core_reset_case(1'b0, targets[offset%5], offset, delays[k], 2 + $urandom % 3);
        write(12'h1C8, 32'h0000_1234, "before core reset");
        model['h1C8] = 32'h0000_1234;
        core_reset_case(1'b1, targets[(offset+k)%5], offset, delays[k], 2 + $urandom % 3);
      end
    end
    $display("core reset cases: %0d transfers errored, %0d completed", outcome_err, outcome_ok);

    // a transfer during a long core reset errors and changes nothing
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    for (int unsigned i = 0; i < 3; i++) begin
      bit done;
      transfer(1'b1, 12'h1C8, 32'h0000_4321, 4'hf, done, rdata, err);
      check(done && err, "write during core reset not refused");
      check(last_waits <= 3, $sformatf("write during core reset took %0d wait states", last_waits));
      read(12'h000, rdata, err);
      check(err && rdata == 0, "read during core reset not refused");
    end
    rst_n = 1'b1;
    expect_read(12'h1C8, 32'd1024, "first access after a long core reset");

    $display("%0d checks", checks);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
