-- Message-level model of the write buffer ordering rules for one line of
-- two bytes, two write entries, two forward slots and two read entries.
-- Every event is atomic. Bytes carry the number of the host write that
-- produced them, so data and order are checked against a reference line
-- updated in the order requests pass the ordering point. Uncorrectable
-- fills are chosen when the partial write passes (the fault bit of its read
-- entry), so the reference can poison the fill bytes in order.
-- Left out: timing of the RAM ports and picks (see the cycle model), a second
-- line, scrub reads, and core reset.

const
  NUM_ENTRIES: 2;
  NUM_FWD: 2;
  NUM_RQ: 2;
  NUM_BYTES: 2;
  MAX_REQ: 4;

type
  entry_t: 0..NUM_ENTRIES-1;
  fwd_t: 0..NUM_FWD-1;
  rq_t: 0..NUM_RQ-1;
  byte_t: 0..NUM_BYTES-1;
  ver_t: 0..MAX_REQ;
  strb_t: 1..3;
  bytes_t: array [byte_t] of ver_t;
  flags_t: array [byte_t] of boolean;

  entry_rec: record
    valid: boolean;
    youngest: boolean;
    wb: boolean;
    strb: flags_t;
    data: bytes_t;
    complete: boolean;
    fill_bad: boolean;
    picked: boolean;
    fetched: boolean;
    fwd_count: 0..NUM_FWD;
    after: array [entry_t] of boolean;
    dep: array [rq_t] of boolean;
  end;

  rq_kind_t: enum { RQ_HOST, RQ_FILL };
  rq_rec: record
    valid: boolean;
    kind: rq_kind_t;
    dst: entry_t;
    fault: boolean;
    exp_data: bytes_t;
    exp_poison: boolean;
    clean: boolean;
    issued: boolean;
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

  wb_rec: record
    valid: boolean;
    clean: boolean;
    data: bytes_t;
  end;

var
  ent: array [entry_t] of entry_rec;
  rq: array [rq_t] of rq_rec;
  fwd: array [fwd_t] of fwd_rec;
  wb: wb_rec;
  dram_data: bytes_t;
  dram_poison: boolean;
  ref_data: bytes_t;
  ref_poison: flags_t;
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

procedure clear_entry(e: entry_t);
begin
  undefine ent[e];
  ent[e].valid := false;
end;

procedure clear_rq(r: rq_t);
begin
  undefine rq[r];
  rq[r].valid := false;
end;

procedure clear_fwd(f: fwd_t);
begin
  undefine fwd[f];
  fwd[f].valid := false;
end;

procedure write_passed();
begin
  for r: rq_t do
    if rq[r].valid & rq[r].kind = RQ_HOST then rq[r].clean := false; endif;
  endfor;
  if wb.valid then wb.clean := false; endif;
end;

procedure alloc_entry(n: entry_t);
begin
  ent[n].valid := true;
  ent[n].youngest := true;
  ent[n].wb := false;
  ent[n].fill_bad := false;
  ent[n].picked := false;
  ent[n].fetched := false;
  ent[n].fwd_count := 0;
  for e: entry_t do
    ent[n].after[e] := e != n & ent[e].valid & !ent[e].picked;
  endfor;
  for r: rq_t do
    ent[n].dep[r] := rq[r].valid & !rq[r].issued;
  endfor;
end;

function find_match(): 0..NUM_ENTRIES;
begin
  for e: entry_t do
    if ent[e].valid & ent[e].youngest then return e; endif;
  endfor;
  return NUM_ENTRIES;
end;

function any_entry(): boolean;
begin
  for e: entry_t do
    if ent[e].valid then return true; endif;
  endfor;
  return false;
end;

function free_entry(): 0..NUM_ENTRIES;
begin
  for e: entry_t do
    if !ent[e].valid then return e; endif;
  endfor;
  return NUM_ENTRIES;
end;

function free_rq(): 0..NUM_RQ;
begin
  for r: rq_t do
    if !rq[r].valid then return r; endif;
  endfor;
  return NUM_RQ;
end;

function free_fwd(): 0..NUM_FWD;
begin
  for f: fwd_t do
    if !fwd[f].valid then return f; endif;
  endfor;
  return NUM_FWD;
end;

function idle(): boolean;
begin
  if wb.valid then return false; endif;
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

function is_full(s: strb_t): boolean;
begin
  for b: byte_t do
    if !strobe(s, b) then return false; endif;
  endfor;
  return true;
end;

function can_read(): boolean;
begin
  if find_match() != NUM_ENTRIES then
    return free_fwd() != NUM_FWD;
  endif;
  return free_rq() != NUM_RQ;
end;

function mergeable(y: 0..NUM_ENTRIES): boolean;
begin
  return y != NUM_ENTRIES & !ent[y].picked & ent[y].fwd_count = 0 & !ent[y].wb;
end;

-- a fault is only chosen for a fill that goes to DRAM
function can_write(s: strb_t; fault: boolean): boolean;
var y: 0..NUM_ENTRIES;
begin
  y := find_match();
  if mergeable(y) then
    return !fault;
  endif;
  if free_entry() = NUM_ENTRIES then
    return false;
  endif;
  if is_full(s) then
    return !fault;
  endif;
  if y != NUM_ENTRIES then
    return !fault & free_fwd() != NUM_FWD;
  endif;
  return free_rq() != NUM_RQ;
end;

function can_pick(e: entry_t): boolean;
begin
  if !(ent[e].valid & !ent[e].picked & ent[e].complete) then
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

function fwd_waiting(e: entry_t): 0..NUM_FWD;
var c: 0..NUM_FWD;
begin
  c := 0;
  for f: fwd_t do
    if fwd[f].valid & fwd[f].src = e then c := c + 1; endif;
  endfor;
  return c;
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

startstate
begin
  for e: entry_t do clear_entry(e); endfor;
  for r: rq_t do clear_rq(r); endfor;
  for f: fwd_t do clear_fwd(f); endfor;
  undefine wb;
  wb.valid := false;
  for b: byte_t do
    dram_data[b] := 0;
    ref_data[b] := 0;
    ref_poison[b] := false;
  endfor;
  dram_poison := false;
  num_req := 0;
end;

-- host read at the ordering point
rule "host read"
  num_req < MAX_REQ & can_read()
==>
var y: 0..NUM_ENTRIES; f: 0..NUM_FWD; r: 0..NUM_RQ;
begin
  y := find_match();
  if y != NUM_ENTRIES then
    f := free_fwd();
    if f != NUM_FWD then
      num_req := num_req + 1;
      fwd[f].valid := true;
      fwd[f].kind := FWD_HOST;
      fwd[f].src := y;
      fwd[f].exp_data := ref_data;
      fwd[f].exp_poison := any_set(ref_poison);
      ent[y].fwd_count := ent[y].fwd_count + 1;
    endif;
  else
    r := free_rq();
    if r != NUM_RQ then
      num_req := num_req + 1;
      rq[r].valid := true;
      rq[r].kind := RQ_HOST;
      rq[r].exp_data := ref_data;
      rq[r].exp_poison := any_set(ref_poison);
      rq[r].clean := true;
      rq[r].issued := false;
    endif;
  endif;
end;

-- host write with strobes s; fault chooses an uncorrectable fill
ruleset s: strb_t; fault: boolean do
rule "host write"
  num_req < MAX_REQ & can_write(s, fault)
==>
var y: 0..NUM_ENTRIES; n: 0..NUM_ENTRIES; f: 0..NUM_FWD; r: 0..NUM_RQ;
    ver: ver_t; full: boolean; spread: boolean;
begin
  ver := num_req + 1;
  full := true;
  for b: byte_t do
    if !strobe(s, b) then full := false; endif;
  endfor;
  spread := any_set(ref_poison);
  y := find_match();
  if y != NUM_ENTRIES & !ent[y].picked & ent[y].fwd_count = 0 & !ent[y].wb then
    if !fault then
      num_req := num_req + 1;
      write_passed();
      for b: byte_t do
        if strobe(s, b) then
          ent[y].data[b] := ver;
          ent[y].strb[b] := true;
          ref_data[b] := ver;
          ref_poison[b] := false;
        endif;
      endfor;
    endif;
  else
    n := free_entry();
    f := free_fwd();
    r := free_rq();
    if n != NUM_ENTRIES & (full & !fault | !full & (y != NUM_ENTRIES & f != NUM_FWD & !fault | y = NUM_ENTRIES & r != NUM_RQ)) then
      num_req := num_req + 1;
      write_passed();
      alloc_entry(n);
      if y != NUM_ENTRIES then ent[y].youngest := false; endif;
      for b: byte_t do
        ent[n].strb[b] := strobe(s, b);
        if strobe(s, b) then
          ent[n].data[b] := ver;
          ref_data[b] := ver;
          ref_poison[b] := false;
        else
          ref_poison[b] := spread | fault;
        endif;
      endfor;
      ent[n].complete := full;
      if !full & y != NUM_ENTRIES then
        fwd[f].valid := true;
        fwd[f].kind := FWD_FILL;
        fwd[f].src := y;
        fwd[f].dst := n;
        ent[y].fwd_count := ent[y].fwd_count + 1;
      elsif !full then
        rq[r].valid := true;
        rq[r].kind := RQ_FILL;
        rq[r].dst := n;
        rq[r].fault := fault;
        rq[r].issued := false;
      endif;
    endif;
  endif;
end;
endruleset;

-- scheduler picks a write: same-line order and WAR hold, data complete
ruleset e: entry_t do
rule "write pick"
  can_pick(e)
==>
begin
  ent[e].picked := true;
  for o: entry_t do
    if ent[o].valid then ent[o].after[e] := false; endif;
  endfor;
  dram_data := ent[e].data;
  dram_poison := poisoned(e);
end;

rule "write fetch"
  ent[e].valid & ent[e].picked & !ent[e].fetched
==>
begin
  assert ent[e].complete "fetch of an incomplete entry";
  ent[e].fetched := true;
end;

rule "entry release"
  ent[e].valid & ent[e].fetched & ent[e].fwd_count = 0
==>
begin
  clear_entry(e);
end;
endruleset;

-- read CAS takes the DRAM line
ruleset r: rq_t do
rule "read issue"
  rq[r].valid & !rq[r].issued
==>
begin
  rq[r].issued := true;
  rq[r].rd_data := dram_data;
  rq[r].rd_poison := dram_poison;
  for e: entry_t do
    if ent[e].valid then ent[e].dep[r] := false; endif;
  endfor;
end;

ruleset corrected: boolean do
rule "read return"
  rq[r].valid & rq[r].issued & (rq[r].kind = RQ_HOST | !corrected)
==>
var n: entry_t; bad: boolean;
begin
  if rq[r].kind = RQ_HOST then
    check_read(rq[r].rd_data, rq[r].rd_poison, rq[r].exp_data, rq[r].exp_poison);
    if corrected & !rq[r].rd_poison & !wb.valid then
      wb.valid := true;
      wb.clean := rq[r].clean;
      wb.data := rq[r].rd_data;
    endif;
    clear_rq(r);
  elsif !corrected then
    n := rq[r].dst;
    assert ent[n].valid & !ent[n].complete "fill for an entry that is not waiting";
    bad := rq[r].rd_poison | rq[r].fault;
    for b: byte_t do
      if !ent[n].strb[b] then ent[n].data[b] := rq[r].rd_data[b]; endif;
    endfor;
    ent[n].fill_bad := bad;
    ent[n].complete := true;
    clear_rq(r);
  endif;
end;
endruleset;
endruleset;

-- a waiting forward reads its entry once the entry is complete
ruleset f: fwd_t do
rule "forward read"
  fwd[f].valid & ent[fwd[f].src].complete
==>
var y: entry_t; n: entry_t;
begin
  y := fwd[f].src;
  assert ent[y].valid "forward from a released entry";
  if fwd[f].kind = FWD_HOST then
    check_read(ent[y].data, poisoned(y), fwd[f].exp_data, fwd[f].exp_poison);
  else
    n := fwd[f].dst;
    assert ent[n].valid & !ent[n].complete "forwarded fill for an entry that is not waiting";
    for b: byte_t do
      if !ent[n].strb[b] then ent[n].data[b] := ent[y].data[b]; endif;
    endfor;
    ent[n].fill_bad := poisoned(y);
    ent[n].complete := true;
  endif;
  ent[y].fwd_count := ent[y].fwd_count - 1;
  clear_fwd(f);
end;
endruleset;

-- correction write-back at the ordering point
rule "write-back"
  wb.valid & (!wb.clean | any_entry() | free_entry() != NUM_ENTRIES)
==>
var n: 0..NUM_ENTRIES;
begin
  n := free_entry();
  if !wb.clean | any_entry() then
    undefine wb;
    wb.valid := false;
  elsif n != NUM_ENTRIES then
    write_passed();
    alloc_entry(n);
    ent[n].wb := true;
    for b: byte_t do
      ent[n].strb[b] := true;
    endfor;
    ent[n].data := wb.data;
    ent[n].complete := true;
    undefine wb;
    wb.valid := false;
  endif;
end;

rule "drained"
  num_req = MAX_REQ & idle()
==>
begin
  assert dram_poison = any_set(ref_poison) "final line poison differs";
  if !dram_poison then
    for b: byte_t do
      assert dram_data[b] = ref_data[b] "final line differs from the order";
    endfor;
  endif;
end;

invariant "one youngest entry per line"
  forall a: entry_t do forall b: entry_t do
    a = b | !(ent[a].valid & ent[a].youngest & ent[b].valid & ent[b].youngest)
  endforall endforall;

invariant "forward count matches the waiting forwards"
  forall e: entry_t do
    !ent[e].valid | ent[e].fwd_count = fwd_waiting(e)
  endforall;
