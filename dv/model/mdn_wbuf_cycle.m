-- Cycle-level model of the write buffer pipeline with two lines of two bytes,
-- three write entries, two forward slots, two read entries and three host
-- requests. make model runs it a second time with one line, two entries and
-- four requests. One rule is one clock: the environment chooses the host
-- request, the WR pick, a read CAS, a decoded line and the return-buffer
-- ready, and the rule computes the cycle as the RTL does.
--   s1: CAM lookup on youngest entries, merge, allocation, forward slot or
--       read insertion, all table updates registered at the end of s1
--   s2: host or write-back line written to the RAM write port
--   write port priority: s2 line held for a cycle, decoded fill (two-line
--   queue), s2 line, forwarded fill
--   read port priority: fetch (pick + FETCH_DELAY), then one forward
--   host write ready drops while a fill or a forwarded fill waits
-- Left out: the read-queue reserve and index masking (every read entry is
-- free for every request), scrub reads, core reset, fetch delays other than
-- the shortest, and a write-back waiting for a free entry. Decoded lines
-- may come in every cycle. The read queue and scheduler may issue
-- earlier than the real pipeline allows, which only adds orders.

const
  NUM_LINES: 2;
  NUM_ENTRIES: 3;
  NUM_FWD: 2;
  NUM_RQ: 2;
  NUM_BYTES: 2;
  MAX_REQ: 3;
  FETCH_DELAY: 2;
  FIFO_DEPTH: 2;
  FILL_DEPTH: 2;

type
  line_t: 0..NUM_LINES-1;
  entry_t: 0..NUM_ENTRIES-1;
  entry_opt_t: 0..NUM_ENTRIES;
  fwd_t: 0..NUM_FWD-1;
  rq_t: 0..NUM_RQ-1;
  rq_opt_t: 0..NUM_RQ;
  byte_t: 0..NUM_BYTES-1;
  ver_t: 0..MAX_REQ;
  strb_t: 1..3;
  req_t: 0..4;
  bytes_t: array [byte_t] of ver_t;
  flags_t: array [byte_t] of boolean;

  entry_rec: record
    valid: boolean;
    line: line_t;
    youngest: boolean;
    wb: boolean;
    strb: flags_t;
    complete: boolean;
    fill_bad: boolean;
    picked: boolean;
    fetch_timer: 0..FETCH_DELAY;
    sent: bytes_t;
    sent_poison: boolean;
    fetched: boolean;
    fwd_count: 0..NUM_FWD;
    wr_ready: boolean;
    wr_ready_prev: boolean;
    after: array [entry_t] of boolean;
    dep: array [rq_t] of boolean;
  end;

  rq_kind_t: enum { RQ_HOST, RQ_FILL };
  rd_rec: record
    valid: boolean;
    line: line_t;
    kind: rq_kind_t;
    dst: entry_t;
    fault: boolean;
    exp_data: bytes_t;
    exp_poison: boolean;
    clean: boolean;
    rd_data: bytes_t;
    rd_poison: boolean;
  end;

  fwd_kind_t: enum { FWD_HOST, FWD_FILL };
  fwd_rec: record
    valid: boolean;
    kind: fwd_kind_t;
    src: entry_t;
    dst: entry_t;
    exp_data: bytes_t;
    exp_poison: boolean;
  end;

  line_rec: record
    valid: boolean;
    line: line_t;
    dst: entry_t;
    bad: boolean;
    data: bytes_t;
  end;

  s2_rec: record
    valid: boolean;
    entry: entry_t;
    strb: flags_t;
    data: bytes_t;
  end;

  out_rec: record
    data: bytes_t;
    poison: boolean;
    exp_data: bytes_t;
    exp_poison: boolean;
  end;

  port_kind_t: enum { PORT_IDLE, PORT_FETCH, PORT_HOST, PORT_FILL };

var
  ent: array [entry_t] of entry_rec;
  ram: array [entry_t] of bytes_t;
  rq: array [rq_t] of rd_rec;
  flight: array [0..NUM_RQ-1] of rd_rec;
  flight_count: 0..NUM_RQ;
  fwd: array [fwd_t] of fwd_rec;
  s2: s2_rec;
  fill: array [0..FILL_DEPTH-1] of line_rec;
  fill_count: 0..FILL_DEPTH;
  s2_wait: boolean;
  fwd_fill: line_rec;
  rd_kind: port_kind_t;
  rd_meta: fwd_rec;
  rd_poison: boolean;
  rd_data: bytes_t;
  fifo: array [0..FIFO_DEPTH-1] of out_rec;
  fifo_count: 0..FIFO_DEPTH;
  host_rd_ready: boolean;
  host_wr_ready: boolean;
  wb: line_rec;
  wb_clean: boolean;
  wb_slot: boolean;
  dram_data: array [line_t] of bytes_t;
  dram_poison: array [line_t] of boolean;
  ref_data: array [line_t] of bytes_t;
  ref_poison: array [line_t] of flags_t;
  num_req: 0..MAX_REQ;

function strobe(s: strb_t; b: byte_t): boolean;
begin
  if b = 0 then
    return s % 2 = 1;
  endif;
  return s / 2 = 1;
end;

function all_set(f: flags_t): boolean;
begin
  for b: byte_t do
    if !f[b] then return false; endif;
  endfor;
  return true;
end;

function any_set(f: flags_t): boolean;
begin
  for b: byte_t do
    if f[b] then return true; endif;
  endfor;
  return false;
end;

function poisoned(e: entry_t): boolean;
begin
  return ent[e].fill_bad & !all_set(ent[e].strb);
end;

function count_free_entries(): 0..NUM_ENTRIES;
var c: 0..NUM_ENTRIES;
begin
  c := 0;
  for e: entry_t do
    if !ent[e].valid then c := c + 1; endif;
  endfor;
  return c;
end;

function count_free_fwd(): 0..NUM_FWD;
var c: 0..NUM_FWD;
begin
  c := 0;
  for f: fwd_t do
    if !fwd[f].valid then c := c + 1; endif;
  endfor;
  return c;
end;

function count_free_rq(): 0..NUM_RQ;
var c: 0..NUM_RQ;
begin
  c := 0;
  for r: rq_t do
    if !rq[r].valid then c := c + 1; endif;
  endfor;
  return c;
end;

function first_free_entry(): entry_opt_t;
begin
  for e: entry_t do
    if !ent[e].valid then return e; endif;
  endfor;
  return NUM_ENTRIES;
end;

function first_free_fwd(): 0..NUM_FWD;
begin
  for f: fwd_t do
    if !fwd[f].valid then return f; endif;
  endfor;
  return NUM_FWD;
end;

function first_free_rq(): rq_opt_t;
begin
  for r: rq_t do
    if !rq[r].valid then return r; endif;
  endfor;
  return NUM_RQ;
end;

function can_pick(e: entry_t): boolean;
begin
  if !(ent[e].valid & !ent[e].picked & ent[e].wr_ready & ent[e].wr_ready_prev) then
    return false;
  endif;
  for o: entry_t do
    if ent[e].after[o] then return false; endif;
  endfor;
  for r: rq_t do
    if ent[e].dep[r] then return false; endif;
  endfor;
  return true;
end;

function idle(): boolean;
begin
  if wb.valid | s2.valid | fill_count != 0 | fwd_fill.valid | rd_kind != PORT_IDLE
     | fifo_count != 0 | flight_count != 0 then
    return false;
  endif;
  for e: entry_t do
    if ent[e].valid then return false; endif;
  endfor;
  for r: rq_t do
    if rq[r].valid then return false; endif;
  endfor;
  for f: fwd_t do
    if fwd[f].valid then return false; endif;
  endfor;
  return true;
end;

procedure check_read(data: bytes_t; poison: boolean; exp_data: bytes_t; exp_poison: boolean);
begin
  assert poison = exp_poison "read poison differs from the order";
  if !poison then
    for b: byte_t do
      assert data[b] = exp_data[b] "read data differs from the order";
    endfor;
  endif;
end;

procedure write_passed();
begin
  for r: rq_t do
    if rq[r].valid & rq[r].kind = RQ_HOST then rq[r].clean := false; endif;
  endfor;
  for i: 0..NUM_RQ-1 do
    if i < flight_count then
      if flight[i].kind = RQ_HOST then flight[i].clean := false; endif;
    endif;
  endfor;
  wb_clean := false;
end;

procedure alloc_entry(n: entry_t; ln: line_t);
begin
  ent[n].valid := true;
  ent[n].line := ln;
  ent[n].youngest := true;
  ent[n].wb := false;
  ent[n].fill_bad := false;
  ent[n].picked := false;
  ent[n].fetched := false;
  ent[n].fwd_count := 0;
  ent[n].wr_ready := false;
  ent[n].wr_ready_prev := false;
  for e: entry_t do
    ent[n].after[e] := e != n & ent[e].valid & !ent[e].picked;
    if ent[n].after[e] then ent[n].after[e] := ent[e].line = ln; endif;
  endfor;
  for r: rq_t do
    ent[n].dep[r] := rq[r].valid;
    if rq[r].valid then ent[n].dep[r] := rq[r].line = ln; endif;
  endfor;
end;

procedure clear_rq(r: rq_t);
begin
  undefine rq[r];
  rq[r].valid := false;
end;

startstate
begin
  for e: entry_t do
    undefine ent[e];
    ent[e].valid := false;
    undefine ram[e];
  endfor;
  for r: rq_t do
    clear_rq(r);
    undefine flight[r];
  endfor;
  flight_count := 0;
  for f: fwd_t do
    undefine fwd[f];
    fwd[f].valid := false;
  endfor;
  undefine s2;
  s2.valid := false;
  undefine fill;
  fill_count := 0;
  s2_wait := false;
  undefine fwd_fill;
  fwd_fill.valid := false;
  rd_kind := PORT_IDLE;
  undefine rd_meta;
  undefine rd_poison;
  undefine rd_data;
  undefine fifo;
  fifo_count := 0;
  host_rd_ready := true;
  host_wr_ready := true;
  undefine wb;
  wb.valid := false;
  wb_clean := false;
  wb_slot := false;
  for l: line_t do
    for b: byte_t do
      dram_data[l][b] := 0;
      ref_data[l][b] := 0;
      ref_poison[l][b] := false;
    endfor;
    dram_poison[l] := false;
  endfor;
  num_req := 0;
end;

ruleset ln: line_t; req: req_t; fault: boolean; pick: entry_opt_t; cas: rq_opt_t;
        dec: boolean; corrected: boolean; sink_ready: boolean do
rule "cycle"
  (req != 0 | ln = 0)
  & (req = 0 | num_req < MAX_REQ & (req = 1 & host_rd_ready | req >= 2 & host_wr_ready))
  & (!fault | req >= 2 & req < 4)
  & (pick = NUM_ENTRIES | can_pick(pick))
  & (cas = NUM_RQ | rq[cas].valid & flight_count < NUM_RQ)
  & (!dec | flight_count > 0)
  & (!corrected | dec & flight[0].kind = RQ_HOST & !flight[0].rd_poison)
==>
var
  wl: line_t; y: entry_opt_t; n: entry_opt_t; f: 0..NUM_FWD; r: rq_opt_t;
  s: strb_t; full: boolean; spread: boolean; ver: ver_t; open: boolean;
  wr_acc: boolean; wb_go: boolean; s2_next: s2_rec;
  fill_write: boolean; s2_write: boolean; fwd_fill_write: boolean;
  port_data: bytes_t; dest: entry_t;
  fetch_e: entry_opt_t; fwd_pick: 0..NUM_FWD; fwd_ok: boolean;
  read_value: bytes_t; new_kind: port_kind_t; new_meta: fwd_rec; new_poison: boolean;
  dec_line: rd_rec; release: array [entry_t] of boolean;
  out: out_rec; fifo_pop: boolean;
  old_fwd_fill_valid: boolean; any_line_entry: boolean;
begin
  -- return buffer sink
  fifo_pop := sink_ready & fifo_count > 0;
  if fifo_pop then
    check_read(fifo[0].data, fifo[0].poison, fifo[0].exp_data, fifo[0].exp_poison);
    if fifo_count = 2 then
      fifo[0] := fifo[1];
    endif;
    undefine fifo[fifo_count - 1];
    fifo_count := fifo_count - 1;
  endif;

  -- read port result of the previous cycle
  if rd_kind = PORT_HOST then
    out.data := rd_data;
    out.poison := rd_poison;
    out.exp_data := rd_meta.exp_data;
    out.exp_poison := rd_meta.exp_poison;
    assert fifo_count < FIFO_DEPTH "forward output overflow";
    fifo[fifo_count] := out;
    fifo_count := fifo_count + 1;
  elsif rd_kind = PORT_FILL then
    assert !fwd_fill.valid "forwarded fill register overwritten";
    fwd_fill.valid := true;
    fwd_fill.dst := rd_meta.dst;
    fwd_fill.bad := rd_poison;
    fwd_fill.data := rd_data;
  endif;

  -- entries released this cycle
  for e: entry_t do
    release[e] := ent[e].valid & ent[e].fetched & ent[e].fwd_count = 0;
  endfor;

  -- write port: decoded fill, then s2, then forwarded fill
  s2_write := s2.valid & (s2_wait | fill_count = 0);
  fill_write := fill_count > 0 & !s2_write;
  fwd_fill_write := fill_count = 0 & !s2.valid & fwd_fill.valid;

  -- read port: fetch, then one forward
  fetch_e := NUM_ENTRIES;
  for e: entry_t do
    if ent[e].valid & ent[e].picked & !ent[e].fetched & ent[e].fetch_timer = 0 then
      fetch_e := e;
    endif;
  endfor;
  fwd_pick := NUM_FWD;
  new_kind := PORT_IDLE;
  undefine new_meta;
  undefine new_poison;
  undefine read_value;
  if fetch_e != NUM_ENTRIES then
    assert !(s2.valid & s2.entry = fetch_e) "fetch before a merge reached the RAM";
    read_value := ram[fetch_e];
    new_kind := PORT_FETCH;
    new_poison := poisoned(fetch_e);
    ent[fetch_e].fetched := true;
    -- the encoder takes the line the pick wrote to DRAM
    assert new_poison = ent[fetch_e].sent_poison "fetched poison differs from the picked line";
    for b: byte_t do
      assert read_value[b] = ent[fetch_e].sent[b] "fetched line differs from the picked line";
    endfor;
  else
    for g: fwd_t do
      if fwd_pick = NUM_FWD & fwd[g].valid then
        fwd_ok := ent[fwd[g].src].complete & !(s2.valid & s2.entry = fwd[g].src);
        if fwd[g].kind = FWD_HOST then
          fwd_ok := fwd_ok & fifo_count + (rd_kind = PORT_HOST ? 1 : 0) < FIFO_DEPTH;
        else
          fwd_ok := fwd_ok & !fwd_fill.valid & rd_kind != PORT_FILL;
        endif;
        if fwd_ok then fwd_pick := g; endif;
      endif;
    endfor;
    if fwd_pick != NUM_FWD then
      assert ent[fwd[fwd_pick].src].valid & !release[fwd[fwd_pick].src] "forward from a released entry";
      read_value := ram[fwd[fwd_pick].src];
      new_kind := fwd[fwd_pick].kind = FWD_HOST ? PORT_HOST : PORT_FILL;
      new_meta := fwd[fwd_pick];
      new_poison := poisoned(fwd[fwd_pick].src);
      ent[fwd[fwd_pick].src].fwd_count := ent[fwd[fwd_pick].src].fwd_count - 1;
      undefine fwd[fwd_pick];
      fwd[fwd_pick].valid := false;
    endif;
  endif;
  rd_kind := new_kind;
  if new_kind = PORT_HOST | new_kind = PORT_FILL then
    rd_meta := new_meta;
    rd_poison := new_poison;
    rd_data := read_value;
  else
    rd_kind := PORT_IDLE;
    undefine rd_meta;
    undefine rd_poison;
    undefine rd_data;
  endif;

  -- write port update, after the read so a same-cycle read sees old data
  if fill_write then
    dest := fill[0].dst;
    for b: byte_t do
      if !ent[dest].strb[b] then ram[dest][b] := fill[0].data[b]; endif;
    endfor;
    ent[dest].fill_bad := fill[0].bad;
    ent[dest].complete := true;
    if fill_count = 2 then
      fill[0] := fill[1];
    endif;
    undefine fill[fill_count - 1];
    fill_count := fill_count - 1;
  elsif s2_write then
    for b: byte_t do
      if s2.strb[b] then ram[s2.entry][b] := s2.data[b]; endif;
    endfor;
  elsif fwd_fill_write then
    dest := fwd_fill.dst;
    for b: byte_t do
      if !ent[dest].strb[b] then ram[dest][b] := fwd_fill.data[b]; endif;
    endfor;
    ent[dest].fill_bad := fwd_fill.bad;
    ent[dest].complete := true;
    undefine fwd_fill;
    fwd_fill.valid := false;
  endif;

  -- decoded line, registered for the write port
  if dec then
    dec_line := flight[0];
    if flight_count = 2 then
      flight[0] := flight[1];
    endif;
    undefine flight[flight_count - 1];
    flight_count := flight_count - 1;
    if dec_line.kind = RQ_HOST then
      check_read(dec_line.rd_data, dec_line.rd_poison, dec_line.exp_data, dec_line.exp_poison);
      if corrected & !wb.valid & dec_line.clean then
        wb.valid := true;
        wb.line := dec_line.line;
        wb.data := dec_line.rd_data;
        wb_clean := true;
      endif;
    else
      assert ent[dec_line.dst].valid & !ent[dec_line.dst].complete "fill for an entry that is not waiting";
      assert fill_count < FILL_DEPTH "fill queue overflow";
      fill[fill_count].valid := true;
      fill[fill_count].dst := dec_line.dst;
      fill[fill_count].bad := dec_line.rd_poison | dec_line.fault;
      fill[fill_count].data := dec_line.rd_data;
      fill_count := fill_count + 1;
    endif;
  endif;

  -- s1: ordering point
  undefine s2_next;
  s2_next.valid := false;
  if s2.valid & !s2_write then
    s2_next := s2;
  endif;
  wr_acc := req >= 2;
  wb_go := wb_slot;
  y := NUM_ENTRIES;
  any_line_entry := false;
  wl := ln;
  if wb_go then wl := wb.line; endif;
  for e: entry_t do
    if ent[e].valid & !release[e] & ent[e].line = wl then
      any_line_entry := true;
      if ent[e].youngest then y := e; endif;
    endif;
  endfor;
  spread := any_set(ref_poison[ln]);
  if req = 1 then
    num_req := num_req + 1;
    if y != NUM_ENTRIES then
      f := first_free_fwd();
      assert f != NUM_FWD "host read accepted with no forward slot";
      fwd[f].valid := true;
      fwd[f].kind := FWD_HOST;
      fwd[f].src := y;
      fwd[f].exp_data := ref_data[ln];
      fwd[f].exp_poison := spread;
      ent[y].fwd_count := ent[y].fwd_count + 1;
    else
      r := first_free_rq();
      assert r != NUM_RQ "host read accepted with no read entry";
      rq[r].valid := true;
      rq[r].line := ln;
      rq[r].kind := RQ_HOST;
      rq[r].exp_data := ref_data[ln];
      rq[r].exp_poison := spread;
      rq[r].clean := true;
    endif;
  elsif wr_acc then
    assert !s2_next.valid "s2 overrun";
    s := req - 1;
    ver := num_req + 1;
    num_req := num_req + 1;
    write_passed();
    full := s = 3;
    open := y != NUM_ENTRIES;
    if open then
      open := !ent[y].picked & !(pick = y) & ent[y].fwd_count = 0 & !ent[y].wb;
    endif;
    if open then
      for b: byte_t do
        if strobe(s, b) then ent[y].strb[b] := true; endif;
      endfor;
      n := y;
    else
      n := first_free_entry();
      assert n != NUM_ENTRIES "host write accepted with no free entry";
      alloc_entry(n, ln);
      if y != NUM_ENTRIES then ent[y].youngest := false; endif;
      for b: byte_t do
        ent[n].strb[b] := strobe(s, b);
        if !strobe(s, b) then ref_poison[ln][b] := spread | fault & y = NUM_ENTRIES; endif;
      endfor;
      ent[n].complete := full;
      if !full & y != NUM_ENTRIES then
        f := first_free_fwd();
        assert f != NUM_FWD "partial write accepted with no forward slot";
        fwd[f].valid := true;
        fwd[f].kind := FWD_FILL;
        fwd[f].src := y;
        fwd[f].dst := n;
        ent[y].fwd_count := ent[y].fwd_count + 1;
      elsif !full then
        r := first_free_rq();
        assert r != NUM_RQ "partial write accepted with no read entry";
        rq[r].valid := true;
        rq[r].line := ln;
        rq[r].kind := RQ_FILL;
        rq[r].dst := n;
        rq[r].fault := fault;
      endif;
    endif;
    for b: byte_t do
      if strobe(s, b) then
        ref_data[ln][b] := ver;
        ref_poison[ln][b] := false;
      endif;
    endfor;
    s2_next.valid := true;
    s2_next.entry := n;
    for b: byte_t do
      s2_next.strb[b] := strobe(s, b);
      s2_next.data[b] := strobe(s, b) ? ver : 0;
    endfor;
  elsif wb_go then
    if wb_clean & !any_line_entry then
      assert !s2_next.valid "s2 overrun by a write-back";
      write_passed();
      n := first_free_entry();
      assert n != NUM_ENTRIES "write-back slot with no free entry";
      alloc_entry(n, wb.line);
      ent[n].wb := true;
      for b: byte_t do
        ent[n].strb[b] := true;
      endfor;
      ent[n].complete := true;
      s2_next.valid := true;
      s2_next.entry := n;
      s2_next.strb := ent[n].strb;
      s2_next.data := wb.data;
    endif;
    undefine wb;
    wb.valid := false;
    wb_clean := false;
  endif;
  if !wb_clean & wb.valid then
    undefine wb;
    wb.valid := false;
  endif;

  -- scheduler: pick, read CAS
  if pick != NUM_ENTRIES then
    ent[pick].picked := true;
    ent[pick].fetch_timer := FETCH_DELAY - 1;
    for o: entry_t do
      if ent[o].valid then ent[o].after[pick] := false; endif;
    endfor;
    -- DRAM order is the pick order; pending merges must land before the fetch
    wl := ent[pick].line;
    dram_poison[wl] := poisoned(pick);
    for b: byte_t do
      dram_data[wl][b] := ram[pick][b];
      if s2.valid & s2.entry = pick & s2.strb[b] then dram_data[wl][b] := s2.data[b]; endif;
      if s2_next.valid & s2_next.entry = pick & s2_next.strb[b] then dram_data[wl][b] := s2_next.data[b]; endif;
    endfor;
    ent[pick].sent := dram_data[wl];
    ent[pick].sent_poison := dram_poison[wl];
  endif;
  for e: entry_t do
    if ent[e].valid & ent[e].picked & !ent[e].fetched & e != pick & ent[e].fetch_timer > 0 then
      ent[e].fetch_timer := ent[e].fetch_timer - 1;
    endif;
  endfor;
  if cas != NUM_RQ then
    flight[flight_count] := rq[cas];
    flight[flight_count].rd_data := dram_data[rq[cas].line];
    flight[flight_count].rd_poison := dram_poison[rq[cas].line];
    flight_count := flight_count + 1;
    for e: entry_t do
      if ent[e].valid then ent[e].dep[cas] := false; endif;
    endfor;
    clear_rq(cas);
  endif;

  -- release
  for e: entry_t do
    if release[e] then
      undefine ent[e];
      ent[e].valid := false;
      undefine ram[e];
    endif;
  endfor;

  -- registered readies and write-ready bits
  old_fwd_fill_valid := fwd_fill.valid | rd_kind = PORT_FILL;
  s2_wait := s2.valid & !s2_write;
  s2 := s2_next;
  for e: entry_t do
    if ent[e].valid then
      ent[e].wr_ready_prev := ent[e].wr_ready;
      ent[e].wr_ready := ent[e].complete & !ent[e].picked & !(s2.valid & s2.entry = e);
    endif;
  endfor;
  wb_slot := wb.valid & !wb_slot & count_free_entries() >= 1 & !old_fwd_fill_valid
             & fill_count = 0;
  host_rd_ready := !wb_slot & count_free_fwd() >= 1 & count_free_rq() >= 1;
  host_wr_ready := !wb_slot & count_free_entries() >= 1 & count_free_fwd() >= 1
                   & count_free_rq() >= 1 & !old_fwd_fill_valid & fill_count = 0;
end;
endruleset;

rule "drained"
  num_req = MAX_REQ & idle()
==>
begin
  for l: line_t do
    assert dram_poison[l] = any_set(ref_poison[l]) "final line poison differs";
    if !dram_poison[l] then
      for b: byte_t do
        assert dram_data[l][b] = ref_data[l][b] "final line differs from the order";
      endfor;
    endif;
  endfor;
end;

invariant "one youngest entry per line"
  forall a: entry_t do forall b: entry_t do
    a = b | !(ent[a].valid & ent[a].youngest & ent[b].valid & ent[b].youngest
              & ent[a].line = ent[b].line)
  endforall endforall;
