package mdn_ref_pkg;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  typedef enum int {
    POISON_CLEAN,
    POISON_SET,
    POISON_MAYBE
  } mdn_poison_e;

  typedef struct {
    int         index;
    logic [7:0] value;
  } mdn_byte_alt_t;

  // one line request of a write burst
  class mdn_line_write;
    mdn_axi_txn            txn;
    line_addr_t            line;
    int unsigned           index;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_BITS-1:0]  data;

    function longint aw_cycle();
      return txn.addr_cycle;
    endfunction

    function longint b_cycle();
      return txn.done ? txn.done_cycle : -1;
    endfunction
  endclass

  typedef struct {
    line_addr_t            line;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_BITS-1:0]  data;
    int unsigned           first_beat;
    int unsigned           last_beat;
  } mdn_line_part_t;

  class mdn_ref_model extends mdn_axi_listener;
    mdn_map_cfg_t  map;
    mdn_ecc_mode_e ecc_mode;

    // committed contents: bytes known, values, and writes whose order is not settled yet
    logic [LINE_BITS-1:0]  base[line_addr_t];
    logic [LINE_BYTES-1:0] unknown[line_addr_t];
    mdn_line_write         history[line_addr_t][$];
    mdn_byte_alt_t         extra[line_addr_t][$];
    longint                last_write_done[line_addr_t];
    mdn_poison_e           poison[line_addr_t];
    mdn_axi_txn            open_reads[line_addr_t][$];
    longint                drained_at;

    // faults and marks per subchannel and rank
    bit faulty[NUM_SUBCH][NUM_RANKS][NUM_DEV];
    bit mark_valid[NUM_SUBCH][NUM_RANKS];
    int mark_dev[NUM_SUBCH][NUM_RANKS];

    // statistics
    int unsigned lines_checked;
    int unsigned beats_checked;
    int unsigned writes_checked;
    int unsigned ambiguous_bytes;
    int unsigned slverr_seen;
    int unsigned decerr_seen;
    int unsigned latency_samples[$];

    function new();
      ecc_mode = ECC_CORRECT;
      map = reset_map();
      drained_at = 0;
    endfunction

    // the reset values of the MAP registers
    static function mdn_map_cfg_t reset_map();
      mdn_map_cfg_t m;
      m.subch_sel = 12;
      m.rank_sel[0] = 13;
      for (int i = 0; i < NUM_BG_BITS; i++) m.bg_sel[i] = LINE_ADDR_SEL_W'(i);
      m.bank_sel[0] = 3;
      m.bank_sel[1] = 4;
      for (int i = 0; i < COL_W; i++) m.col_sel[i] = LINE_ADDR_SEL_W'(5 + i);
      for (int i = 0; i < 16; i++) m.row_sel[i] = LINE_ADDR_SEL_W'(14 + i);
      m.row_sel[16] = 63;
      m.row_sel[17] = 63;
      m.xor_en = 0;
      m.two_ranks = 1;
      m.capacity = 1024;
      return m;
    endfunction

    localparam int NUM_BG_BITS = BG_W;

    function bit take_bit(line_addr_t line, logic [LINE_ADDR_SEL_W-1:0] sel);
      if (sel >= LINE_ADDR_W) return 0;
      return line[sel];
    endfunction

    function bit in_range(line_addr_t line);
      return (longint'(line) >> 20) < longint'(map.capacity);
    endfunction

    function void decode(line_addr_t line, output int unsigned subch, output mdn_coord_t coord);
      coord = '0;
      subch = take_bit(line, map.subch_sel);
      coord.rank = map.two_ranks ? take_bit(line, map.rank_sel[0]) : 1'b0;
      for (int i = 0; i < BG_W; i++) coord.bg[i] = take_bit(line, map.bg_sel[i]);
      for (int i = 0; i < BA_W; i++) coord.bank[i] = take_bit(line, map.bank_sel[i]);
      for (int i = 0; i < COL_W; i++) coord.col[i] = take_bit(line, map.col_sel[i]);
      for (int i = 0; i < ROW_W; i++) coord.row[i] = take_bit(line, map.row_sel[i]);
      if (map.xor_en) begin
        for (int i = 0; i < BG_W; i++) coord.bg[i] ^= coord.row[i];
        for (int j = 0; j < BA_W; j++) coord.bank[j] ^= coord.row[BG_W+j];
      end
    endfunction

    // inverse of decode for the line address bits that the map uses
    function line_addr_t encode(int unsigned subch, mdn_coord_t coord);
      line_addr_t line = '0;
      mdn_coord_t raw = coord;
      if (map.xor_en) begin
        for (int i = 0; i < BG_W; i++) raw.bg[i] ^= coord.row[i];
        for (int j = 0; j < BA_W; j++) raw.bank[j] ^= coord.row[BG_W+j];
      end
      if (map.subch_sel < LINE_ADDR_W) line[map.subch_sel] = subch[0];
      if (map.two_ranks && map.rank_sel[0] < LINE_ADDR_W) line[map.rank_sel[0]] = raw.rank[0];
      for (int i = 0; i < BG_W; i++) if (map.bg_sel[i] < LINE_ADDR_W) line[map.bg_sel[i]] = raw.bg[i];
      for (int i = 0; i < BA_W; i++) if (map.bank_sel[i] < LINE_ADDR_W) line[map.bank_sel[i]] = raw.bank[i];
      for (int i = 0; i < COL_W; i++) if (map.col_sel[i] < LINE_ADDR_W) line[map.col_sel[i]] = raw.col[i];
      for (int i = 0; i < ROW_W; i++) if (map.row_sel[i] < LINE_ADDR_W) line[map.row_sel[i]] = raw.row[i];
      return line;
    endfunction

    // line requests of a burst: consecutive beats in one line coalesce, a later beat wins
    static function void split(mdn_axi_txn txn, ref mdn_line_part_t parts[$]);
      parts.delete();
      for (int unsigned beat = 0; beat <= txn.len; beat++) begin
        line_addr_t line = line_addr_t'(txn.beat_addr(beat) >> LINE_OFS_W);
        if (parts.size() == 0 || parts[$].line != line) begin
          mdn_line_part_t part;
          part.line = line;
          part.strb = '0;
          part.data = '0;
          part.first_beat = beat;
          parts.push_back(part);
        end
        parts[$].last_beat = beat;
        if (txn.write) begin
          for (int i = 0; i < LINE_BYTES; i++) begin
            if (txn.wstrb[beat][i]) begin
              parts[$].strb[i] = 1'b1;
              parts[$].data[8*i+:8] = txn.wdata[beat][8*i+:8];
            end
          end
        end
      end
    endfunction

    function void set_fault(int unsigned subch, int unsigned rank, int unsigned dev, bit active);
      faulty[subch][rank][dev] = active;
    endfunction

    function void set_mark(int unsigned subch, int unsigned rank, bit valid, int unsigned dev);
      mark_valid[subch][rank] = valid;
      mark_dev[subch][rank] = dev;
    endfunction

    // the testbench saw the controller idle, so every completed write has reached the DRAM
    function void drained(longint cycle);
      drained_at = cycle;
    endfunction

    function bit uncorrectable(line_addr_t line);
      int unsigned subch;
      mdn_coord_t coord;
      int count = 0;
      bit other = 0;
      decode(line, subch, coord);
      for (int d = 0; d < NUM_DEV; d++) begin
        if (faulty[subch][coord.rank][d]) begin
          count++;
          if (!mark_valid[subch][coord.rank] || mark_dev[subch][coord.rank] != d) other = 1;
        end
      end
      if (ecc_mode == ECC_OFF) return 0;
      if (ecc_mode == ECC_DETECT) return count != 0;
      if (mark_valid[subch][coord.rank]) return other;
      return count >= 2;
    endfunction

    function bit possibly_buffered(line_addr_t line);
      if (history.exists(line)) begin
        foreach (history[line][i]) if (history[line][i].b_cycle() < 0) return 1;
      end
      return last_write_done.exists(line) && last_write_done[line] >= drained_at;
    endfunction

    // order rules of the ordering point
    function bit write_before_write(mdn_line_write first, mdn_line_write second);
      if (first.txn.port == second.txn.port) begin
        return first.txn.seq < second.txn.seq || first.txn == second.txn && first.index < second.index;
      end
      return first.b_cycle() >= 0 && first.b_cycle() <= second.aw_cycle();
    endfunction

    function bit write_before_read(mdn_line_write w, mdn_axi_txn r);
      return w.b_cycle() >= 0 && w.b_cycle() <= r.addr_cycle;
    endfunction

    function bit write_after_read(mdn_line_write w, longint read_data_cycle);
      return w.aw_cycle() >= read_data_cycle;
    endfunction

    virtual function void address_done(mdn_axi_txn txn);
      mdn_line_part_t parts[$];
      split(txn, parts);
      if (!txn.write) begin
        foreach (parts[i]) open_reads[parts[i].line].push_back(txn);
        return;
      end
      foreach (parts[i]) begin
        mdn_line_write w;
        if (!in_range(parts[i].line)) continue;
        w = new();
        w.txn = txn;
        w.line = parts[i].line;
        w.index = i;
        w.strb = parts[i].strb;
        w.data = parts[i].data;
        history[w.line].push_back(w);
      end
    endfunction

    virtual function void read_beat(mdn_axi_txn txn, int unsigned beat);
      check_beat(txn, beat);
    endfunction

    virtual function void response_done(mdn_axi_txn txn);
      mdn_line_part_t parts[$];
      split(txn, parts);
      if (!txn.write) begin
        forget_read(txn, parts);
        foreach (parts[i]) fold(parts[i].line);
        return;
      end
      begin
        bit any_out = 0;
        foreach (parts[i]) if (!in_range(parts[i].line)) any_out = 1;
        writes_checked++;
        if (txn.bresp !== (any_out ? AXI_DECERR : AXI_OKAY)) begin
          fail($sformatf("ref: BRESP %0d for %s, expected %s", txn.bresp, txn.describe(),
                         any_out ? "DECERR" : "OKAY"));
        end
      end
      foreach (parts[i]) begin
        if (!in_range(parts[i].line)) continue;
        update_poison(parts[i].line, parts[i].strb, txn);
        last_write_done[parts[i].line] = txn.done_cycle;
        fold(parts[i].line);
      end
    endfunction

    virtual function void aborted(mdn_axi_txn txn);
      mdn_line_part_t parts[$];
      if (!txn.write && txn.addr_cycle >= 0) begin
        split(txn, parts);
        forget_read(txn, parts);
      end
    endfunction

    function void forget_read(mdn_axi_txn txn, ref mdn_line_part_t parts[$]);
      foreach (parts[i]) begin
        line_addr_t line = parts[i].line;
        if (!open_reads.exists(line)) continue;
        foreach (open_reads[line][k]) begin
          if (open_reads[line][k] == txn) begin
            open_reads[line].delete(k);
            break;
          end
        end
        if (open_reads[line].size() == 0) open_reads.delete(line);
      end
    endfunction

    // a core reset loses every write that might still be in a write buffer
    function void core_reset(longint cycle);
      line_addr_t lines[$];
      foreach (history[line]) lines.push_back(line);
      foreach (last_write_done[line]) if (last_write_done[line] >= drained_at) lines.push_back(line);
      foreach (lines[i]) begin
        line_addr_t line = lines[i];
        if (!base.exists(line)) base[line] = '0;
        unknown[line] = '1;
        poison[line] = POISON_MAYBE;
        history.delete(line);
        extra.delete(line);
        last_write_done.delete(line);
      end
      open_reads.delete();
      foreach (mark_valid[s, r]) mark_valid[s][r] = 0;
      drained_at = cycle;
    endfunction

    function void update_poison(line_addr_t line, logic [LINE_BYTES-1:0] strb, mdn_axi_txn txn);
      mdn_poison_e now_state = poison.exists(line) ? poison[line] : POISON_CLEAN;
      bit others = 0;
      logic [LINE_BYTES-1:0] covered = strb;
      if (history.exists(line)) begin
        foreach (history[line][i]) begin
          if (history[line][i].txn != txn) begin
            others = 1;
            covered |= history[line][i].strb;
          end
        end
      end
      if (last_write_done.exists(line) && last_write_done[line] >= drained_at) others = 1;
      if (&strb) begin
        poison[line] = others && now_state != POISON_CLEAN ? POISON_MAYBE : POISON_CLEAN;
      end else if (!others) begin
        if (now_state == POISON_CLEAN && uncorrectable(line)) poison[line] = POISON_SET;
        else poison[line] = now_state;
      end else begin
        if (now_state == POISON_CLEAN && !uncorrectable(line)) poison[line] = POISON_CLEAN;
        else if (now_state == POISON_SET && !(&covered)) poison[line] = POISON_SET;
        else poison[line] = POISON_MAYBE;
      end
    endfunction

    // writes join the base contents once their place in the order is settled against every open and later
    // request of the line; writes that stay unordered among themselves leave several allowed values per byte
    function void fold(line_addr_t line);
      mdn_line_write group[$];
      mdn_line_write rest[$];
      bit changed = 1;
      if (!history.exists(line)) return;
      foreach (history[line][i]) begin
        mdn_line_write w = history[line][i];
        bit ready = w.b_cycle() >= 0;
        if (ready && open_reads.exists(line)) begin
          foreach (open_reads[line][k]) if (!write_before_read(w, open_reads[line][k])) ready = 0;
        end
        if (ready) group.push_back(w);
        else rest.push_back(w);
      end
      while (changed) begin
        changed = 0;
        foreach (group[i]) begin
          bit blocked = 0;
          foreach (rest[k]) if (!write_before_write(group[i], rest[k])) blocked = 1;
          if (blocked) begin
            rest.push_back(group[i]);
            group.delete(i);
            changed = 1;
            break;
          end
        end
      end
      if (group.size() == 0) return;
      if (!base.exists(line)) base[line] = '0;
      for (int b = 0; b < LINE_BYTES; b++) begin
        logic [7:0] values[$];
        foreach (group[k]) begin
          if (group[k].strb[b] && !superseded(group[k], group, b)) values.push_back(group[k].data[8*b+:8]);
        end
        if (values.size() == 0) continue;
        base[line][8*b+:8] = values[0];
        if (unknown.exists(line)) unknown[line][b] = 1'b0;
        drop_extra(line, b);
        for (int k = 1; k < values.size(); k++) begin
          bit repeated = 0;
          for (int m = 0; m < k; m++) if (values[m] == values[k]) repeated = 1;
          if (!repeated) extra[line].push_back('{index: b, value: values[k]});
        end
      end
      history[line] = rest;
      if (rest.size() == 0) history.delete(line);
    endfunction

    function void drop_extra(line_addr_t line, int b);
      mdn_byte_alt_t kept[$];
      if (!extra.exists(line)) return;
      foreach (extra[line][k]) if (extra[line][k].index != b) kept.push_back(extra[line][k]);
      extra[line] = kept;
    endfunction

    function void fold_all();
      line_addr_t lines[$];
      foreach (history[line]) lines.push_back(line);
      foreach (lines[i]) fold(lines[i]);
    endfunction

    function void check_beat(mdn_axi_txn txn, int unsigned beat);
      line_addr_t line = line_addr_t'(txn.beat_addr(beat) >> LINE_OFS_W);
      logic [LINE_BITS-1:0] data = txn.rdata[beat];
      logic [1:0] resp = txn.rresp[beat];
      logic user = txn.ruser[beat];
      longint seen = txn.rbeat_cycle[beat];
      string what = $sformatf("%s beat %0d (line %0h) at cycle %0d", txn.describe(), beat, line, seen);
      bit okay_allowed;
      bit slverr_allowed;
      mdn_poison_e state;

      beats_checked++;
      if (!in_range(line)) begin
        decerr_seen++;
        if (resp !== AXI_DECERR || user !== 1'b0 || data !== '0) begin
          fail($sformatf("ref: %s: out of range, got RRESP %0d RUSER %0b data %s, expected DECERR with zero data",
                         what, resp, user, data === '0 ? "zero" : "nonzero"));
        end
        return;
      end

      state = poison.exists(line) ? poison[line] : POISON_CLEAN;
      okay_allowed = state != POISON_SET;
      slverr_allowed = state != POISON_CLEAN;
      if (state == POISON_CLEAN && uncorrectable(line)) begin
        slverr_allowed = 1;
        okay_allowed = possibly_buffered(line);
      end

      if (resp === AXI_SLVERR && slverr_allowed) begin
        slverr_seen++;
        if (user !== 1'b1) fail($sformatf("ref: %s: SLVERR without the poison bit", what));
        return;
      end
      if (resp !== AXI_OKAY || !okay_allowed) begin
        fail($sformatf("ref: %s: RRESP %0d RUSER %0b, expected %s", what, resp, user,
                       okay_allowed && slverr_allowed ? "OKAY or SLVERR" : okay_allowed ? "OKAY" : "SLVERR"));
        return;
      end
      if (user !== 1'b0) fail($sformatf("ref: %s: OKAY with the poison bit", what));
      check_data(txn, line, data, seen, what);
    endfunction

    function void check_data(mdn_axi_txn txn, line_addr_t line, logic [LINE_BITS-1:0] data, longint seen,
                             string what);
      logic [LINE_BITS-1:0] start = base.exists(line) ? base[line] : '0;
      logic [LINE_BYTES-1:0] unknown_bytes = unknown.exists(line) ? unknown[line] : '0;
      mdn_line_write earlier[$];
      mdn_line_write unsettled[$];
      lines_checked++;
      if (history.exists(line)) begin
        foreach (history[line][i]) begin
          mdn_line_write w = history[line][i];
          if (write_before_read(w, txn)) earlier.push_back(w);
          else if (!write_after_read(w, seen)) unsettled.push_back(w);
        end
      end
      for (int i = 0; i < LINE_BYTES; i++) begin
        logic [7:0] got = data[8*i+:8];
        logic [7:0] allowed[$];
        bit settled = 0;
        if (unknown_bytes[i]) continue;
        foreach (earlier[k]) if (earlier[k].strb[i]) settled = 1;
        if (!settled) begin
          allowed.push_back(start[8*i+:8]);
          if (extra.exists(line)) foreach (extra[line][k]) if (extra[line][k].index == i) allowed.push_back(
              extra[line][k].value);
        end
        foreach (earlier[k]) if (earlier[k].strb[i] && !superseded(earlier[k], earlier, i)) allowed.push_back(
            earlier[k].data[8*i+:8]);
        foreach (unsettled[k]) if (unsettled[k].strb[i] && !superseded(unsettled[k], earlier, i)) allowed.push_back(
            unsettled[k].data[8*i+:8]);
        if (allowed.size() > 1) ambiguous_bytes++;
        if (!(got inside {allowed})) begin
          string list = "";
          foreach (allowed[k]) list = {list, $sformatf(" %02h", allowed[k])};
          fail($sformatf("ref: %s: byte %0d is %02h, allowed:%s", what, i, got, list));
          return;
        end
      end
    endfunction

    function bit superseded(mdn_line_write w, ref mdn_line_write earlier[$], input int byte_index);
      foreach (earlier[k]) begin
        if (earlier[k] != w && earlier[k].strb[byte_index] && write_before_write(w, earlier[k])) return 1;
      end
      return 0;
    endfunction

    // the contents a read would see once every write has settled
    function logic [LINE_BITS-1:0] settled_line(line_addr_t line);
      logic [LINE_BITS-1:0] value = base.exists(line) ? base[line] : '0;
      if (history.exists(line)) begin
        foreach (history[line][i]) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (history[line][i].strb[b]) value[8*b+:8] = history[line][i].data[8*b+:8];
          end
        end
      end
      return value;
    endfunction

    function void report();
      $display("ref: %0d read beats checked (%0d lines with data, %0d SLVERR, %0d DECERR), %0d writes, %0d ambiguous bytes",
               beats_checked, lines_checked, slverr_seen, decerr_seen, writes_checked, ambiguous_bytes);
    endfunction

  endclass

endpackage
