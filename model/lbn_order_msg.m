const
  LINES: 2;
  BYTES: 2;
  WB_LINES: 3;
  SCRUB_WB: 2;
  RQ_DEPTH: 2;
  BQ_DEPTH: 2;
  TAGS: 3;
  PIN_MAX: 2;
  WRITES: 3;
  READS: 3;
  SCRUBS: 1;
  DBES: 1;
  POISON: WRITES + 1;

  -- setting one of these to false restores the earlier rule
  COMPARE_COLUMN: true;
  NEWEST_QUALIFIES: true;
  FILL_PENDING: true;

  -- scrub correction merge mask: 0 unwritten mask word, 1 forced zero, 2 zeroed at allocation
  SCRUB_RULE: 2;

type
  line_t: scalarset(LINES);
  byte_t: scalarset(BYTES);
  wb_t: 0..WB_LINES - 1;
  wb_ref_t: 0..WB_LINES;
  tag_t: scalarset(TAGS);
  value_t: 0..POISON;
  pins_t: 0..PIN_MAX;
  data_t: array [byte_t] of value_t;
  mask_t: array [byte_t] of boolean;

  wb_state_t: enum { WB_FREE, WB_QUEUED, WB_BANK, WB_WRITTEN };
  wb_entry_t: record
    state: wb_state_t;
    line: line_t;
    newest: boolean;
    fill: boolean;
    full: boolean;
    dep: wb_t;
    pins: pins_t;
    data: data_t;
    mask: mask_t;
  end;

  tag_state_t: enum { TAG_FREE, TAG_QUEUED, TAG_BANK, TAG_FORWARD };
  tag_entry_t: record
    state: tag_state_t;
    line: line_t;
    link: wb_t;
    dep: wb_t;
    expect: data_t;
  end;

  op_t: enum { OP_READ, OP_WRITE, OP_SCRUB };
  request_t: record
    op: op_t;
    line: line_t;
    mask: mask_t;
    id: value_t;
    tag: tag_t;
  end;

  fill_t: record
    wb: wb_t;
    mask: mask_t;
    id: value_t;
    fresh: boolean;
  end;

  bq_kind_t: enum { BQ_READ, BQ_WRITE, BQ_RMW };
  bq_entry_t: record
    kind: bq_kind_t;
    tag: tag_t;
    wb: wb_t;
  end;

var
  wb: array [wb_t] of wb_entry_t;
  tags: array [tag_t] of tag_entry_t;
  bq: array [0..BQ_DEPTH - 1] of bq_entry_t;
  bq_count: 0..BQ_DEPTH;
  ingress_valid: boolean;
  ingress: request_t;
  fill_valid: boolean;
  fill: fill_t;
  dram: array [line_t] of data_t;
  write_credits: 0..WB_LINES - 1;
  read_credits: 0..RQ_DEPTH;
  next_write: 1..WRITES + 1;
  next_response: 1..WRITES + 1;
  reads_left: 0..READS;
  reads_returned: 0..READS;
  scrubs_left: 0..SCRUBS;
  dbes_left: 0..DBES;
  ghost: array [line_t] of data_t;
  lost: array [line_t] of array [byte_t] of array [value_t] of boolean;

-- hazard compare

function same_line(a: line_t; b: line_t): boolean;
begin
  -- both lines share row and bank, so only the column tells them apart
  if COMPARE_COLUMN then
    return a = b;
  else
    return true;
  end;
end;

function matches(w: wb_t; l: line_t): boolean;
begin
  if wb[w].state != WB_QUEUED then
    return false;
  end;
  if !same_line(wb[w].line, l) then
    return false;
  end;
  if NEWEST_QUALIFIES then
    return wb[w].newest;
  end;
  return true;
end;

-- without the newest bit the lowest matching index wins
function match(l: line_t): wb_ref_t;
begin
  for w: wb_t do
    if matches(w, l) then
      return w;
    end;
  end;
  return WB_LINES;
end;

function read_in_queue(l: line_t): boolean;
begin
  return exists t: tag_t do tags[t].state = TAG_QUEUED & same_line(tags[t].line, l) end;
end;

function mask_full(m: mask_t): boolean;
begin
  return forall b: byte_t do m[b] end;
end;

function free_wb(): wb_t;
begin
  for w: wb_t do
    if w != SCRUB_WB & wb[w].state = WB_FREE then
      return w;
    end;
  end;
  error "credited write finds no free write-buffer line";
end;

function quiescent(): boolean;
begin
  return !ingress_valid & !fill_valid & bq_count = 0
    & (forall w: wb_t do wb[w].state = WB_FREE end)
    & (forall t: tag_t do tags[t].state = TAG_FREE end);
end;

function read_ok(got: value_t; l: line_t; b: byte_t; want: value_t): boolean;
begin
  return got = want | (got = POISON & lost[l][b][want]);
end;

-- line and dependency bookkeeping

procedure free_line(w: wb_t);
begin
  if !(wb[w].state = WB_BANK | wb[w].state = WB_WRITTEN) | wb[w].pins != 0 then
    error "write-buffer line freed while in use";
  end;
  if w != SCRUB_WB then
    if write_credits = WB_LINES - 1 then
      error "write credit returned twice";
    end;
    write_credits := write_credits + 1;
  end;
  undefine wb[w];
  wb[w].state := WB_FREE;
end;

procedure line_written(w: wb_t);
begin
  if wb[w].pins = 0 then
    free_line(w);
  else
    wb[w].state := WB_WRITTEN;
  end;
end;

procedure release_pin(w: wb_t);
begin
  if wb[w].state = WB_FREE | wb[w].pins = 0 then
    error "pin release on an unpinned line";
  end;
  wb[w].pins := wb[w].pins - 1;
  if wb[w].pins = 0 & wb[w].state = WB_WRITTEN then
    free_line(w);
  end;
end;

procedure clear_deps(g: wb_t);
begin
  for w: wb_t do
    if wb[w].state = WB_QUEUED & !isundefined(wb[w].dep) then
      if wb[w].dep = g then
        undefine wb[w].dep;
      end;
    end;
  end;
  for t: tag_t do
    if tags[t].state = TAG_QUEUED & !isundefined(tags[t].dep) then
      if tags[t].dep = g then
        undefine tags[t].dep;
      end;
    end;
  end;
end;

procedure push_bank(e: bq_entry_t);
begin
  if bq_count = BQ_DEPTH then
    error "bank queue overflow";
  end;
  bq[bq_count] := e;
  bq_count := bq_count + 1;
end;

procedure pop_bank();
begin
  for i: 0..BQ_DEPTH - 2 do
    bq[i] := bq[i + 1];
  end;
  undefine bq[BQ_DEPTH - 1];
  bq_count := bq_count - 1;
end;

-- hazard decisions

procedure decide_read(r: request_t; w: wb_ref_t);
var t: tag_t;
begin
  t := r.tag;
  if tags[t].state != TAG_FREE then
    error "read accepted on a busy tag";
  end;
  tags[t].line := r.line;
  tags[t].expect := ghost[r.line];

  if w = WB_LINES then
    tags[t].state := TAG_QUEUED;
    undefine tags[t].link;
    undefine tags[t].dep;
  else
    if wb[w].fill then
      error "read decided against a write whose beats are outstanding";
    end;
    tags[t].link := w;
    wb[w].pins := wb[w].pins + 1;
    if wb[w].full then
      tags[t].state := TAG_FORWARD;
      undefine tags[t].dep;
      read_credits := read_credits + 1;
    else
      tags[t].state := TAG_QUEUED;
      if isundefined(wb[w].dep) then
        undefine tags[t].dep;
      else
        tags[t].dep := wb[w].dep;
      end;
    end;
  end;
end;

procedure insert_write(e: wb_t; w: wb_ref_t; l: line_t);
begin
  wb[e].state := WB_QUEUED;
  wb[e].line := l;
  wb[e].newest := true;
  wb[e].full := false;
  wb[e].pins := 0;
  if w = WB_LINES then
    undefine wb[e].dep;
  else
    wb[e].dep := w;
    wb[w].newest := false;
  end;
end;

procedure decide_write(r: request_t; w: wb_ref_t);
var e: wb_t;
begin
  for b: byte_t do
    if r.mask[b] then
      ghost[r.line][b] := r.id;
    end;
  end;

  fill_valid := true;
  fill.mask := r.mask;
  fill.id := r.id;

  if w != WB_LINES & wb[w].pins = 0 then
    fill.wb := w;
    fill.fresh := false;
    wb[w].fill := true;
    write_credits := write_credits + 1;
  else
    e := free_wb();
    insert_write(e, w, r.line);
    wb[e].fill := true;
    fill.wb := e;
    fill.fresh := true;
  end;
end;

procedure decide_scrub(r: request_t; w: wb_ref_t);
begin
  -- an unpinned write to the line rewrites it anyway, so the correction is dropped
  if w != WB_LINES & wb[w].pins = 0 then
    return;
  end;

  insert_write(SCRUB_WB, w, r.line);
  wb[SCRUB_WB].fill := false;
  if SCRUB_RULE = 2 then
    for b: byte_t do
      wb[SCRUB_WB].mask[b] := false;
    end;
  end;
end;

function held(r: request_t; w: wb_ref_t): boolean;
begin
  if r.op = OP_READ then
    return w != WB_LINES & wb[w].pins = PIN_MAX;
  end;
  return read_in_queue(r.line);
end;

procedure decide(r: request_t; w: wb_ref_t);
begin
  switch r.op
  case OP_READ:
    decide_read(r, w);
  case OP_WRITE:
    decide_write(r, w);
  case OP_SCRUB:
    decide_scrub(r, w);
  end;
end;

procedure accept(r: request_t; w: wb_ref_t);
begin
  if held(r, w) then
    ingress_valid := true;
    ingress := r;
  else
    decide(r, w);
  end;
end;

-- upstream requests

ruleset l: line_t; t: tag_t do
  rule "read request"
    !ingress_valid & !fill_valid & reads_left > 0 & read_credits > 0
    & tags[t].state = TAG_FREE
  ==>
  var r: request_t;
  begin
    undefine r;
    r.op := OP_READ;
    r.line := l;
    r.tag := t;
    reads_left := reads_left - 1;
    read_credits := read_credits - 1;
    accept(r, match(l));
  end;
end;

procedure request_write(l: line_t; m: mask_t);
var r: request_t;
begin
  undefine r;
  r.op := OP_WRITE;
  r.line := l;
  r.mask := m;
  r.id := next_write;
  next_write := next_write + 1;
  write_credits := write_credits - 1;
  accept(r, match(l));
end;

ruleset l: line_t; p: byte_t do
  rule "partial write request"
    !ingress_valid & !fill_valid & next_write <= WRITES & write_credits > 0
  ==>
  var m: mask_t;
  begin
    for b: byte_t do
      m[b] := b = p;
    end;
    request_write(l, m);
  end;
end;

ruleset l: line_t do
  rule "full write request"
    !ingress_valid & !fill_valid & next_write <= WRITES & write_credits > 0
  ==>
  var m: mask_t;
  begin
    for b: byte_t do
      m[b] := true;
    end;
    request_write(l, m);
  end;
end;

ruleset l: line_t do
  rule "scrub correction request"
    !ingress_valid & !fill_valid & scrubs_left > 0 & wb[SCRUB_WB].state = WB_FREE
  ==>
  var r: request_t;
  begin
    undefine r;
    r.op := OP_SCRUB;
    r.line := l;
    scrubs_left := scrubs_left - 1;
    accept(r, match(l));
  end;
end;

rule "held request"
  ingress_valid & !held(ingress, match(ingress.line))
==>
var r: request_t;
begin
  r := ingress;
  ingress_valid := false;
  undefine ingress;
  decide(r, match(r.line));
end;

-- write data

rule "write data"
  fill_valid
==>
var w: wb_t;
begin
  w := fill.wb;
  if wb[w].state != WB_QUEUED then
    error "write data for a line that left the write queue";
  end;

  for b: byte_t do
    if fill.mask[b] then
      wb[w].data[b] := fill.id;
    end;
    if fill.fresh then
      wb[w].mask[b] := fill.mask[b];
    elsif fill.mask[b] then
      wb[w].mask[b] := true;
    end;
  end;

  if fill.id != next_response then
    error "write response out of order";
  end;
  next_response := next_response + 1;
  if mask_full(fill.mask) then
    wb[w].full := true;
  end;
  wb[w].fill := false;
  fill_valid := false;
  undefine fill;
end;

-- scan and grant

ruleset w: wb_t do
  rule "grant write"
    wb[w].state = WB_QUEUED & (!FILL_PENDING | !wb[w].fill)
    & isundefined(wb[w].dep) & bq_count < BQ_DEPTH
  ==>
  var e: bq_entry_t;
  begin
    undefine e;
    e.wb := w;
    if wb[w].full then
      e.kind := BQ_WRITE;
    else
      e.kind := BQ_RMW;
    end;
    push_bank(e);
    wb[w].state := WB_BANK;
    undefine wb[w].newest;
    undefine wb[w].dep;
    clear_deps(w);
  end;
end;

ruleset t: tag_t do
  rule "grant read"
    tags[t].state = TAG_QUEUED & isundefined(tags[t].dep) & bq_count < BQ_DEPTH
  ==>
  var e: bq_entry_t;
  begin
    undefine e;
    e.kind := BQ_READ;
    e.tag := t;
    push_bank(e);
    tags[t].state := TAG_BANK;
    undefine tags[t].dep;
    if read_credits = RQ_DEPTH then
      error "read credit returned twice";
    end;
    read_credits := read_credits + 1;
  end;
end;

-- read return

procedure return_read(t: tag_t; fetched: data_t);
var out: data_t; w: wb_t; l: line_t;
begin
  l := tags[t].line;
  if tags[t].state = TAG_FORWARD then
    w := tags[t].link;
    out := wb[w].data;
  elsif isundefined(tags[t].link) then
    out := fetched;
  else
    w := tags[t].link;
    for b: byte_t do
      if wb[w].mask[b] then
        out[b] := wb[w].data[b];
      else
        out[b] := fetched[b];
      end;
    end;
  end;

  for b: byte_t do
    if !read_ok(out[b], l, b, tags[t].expect[b]) then
      error "read returns data other than the newest prior write";
    end;
  end;

  if !isundefined(tags[t].link) then
    release_pin(tags[t].link);
  end;
  undefine tags[t];
  tags[t].state := TAG_FREE;
  reads_returned := reads_returned + 1;
end;

ruleset t: tag_t do
  rule "forwarded return"
    tags[t].state = TAG_FORWARD
  ==>
  var none: data_t;
  begin
    undefine none;
    return_read(t, none);
  end;
end;

-- bank queue head

rule "dram read and return"
  bq_count > 0 & bq[0].kind = BQ_READ
==>
var t: tag_t;
begin
  t := bq[0].tag;
  if tags[t].state != TAG_BANK then
    error "dram read for a tag not in the bank queue";
  end;
  pop_bank();
  return_read(t, dram[tags[t].line]);
end;

rule "drain"
  bq_count > 0 & bq[0].kind = BQ_WRITE
==>
var w: wb_t;
begin
  w := bq[0].wb;
  if wb[w].state != WB_BANK then
    error "drain of a line not in the bank queue";
  end;
  dram[wb[w].line] := wb[w].data;
  pop_bank();
  line_written(w);
end;

procedure rmw(w: wb_t);
var l: line_t; keep: boolean;
begin
  l := wb[w].line;
  if wb[w].state != WB_BANK then
    error "rmw of a line not in the bank queue";
  end;

  for b: byte_t do
    if w = SCRUB_WB & SCRUB_RULE = 1 then
      keep := false;
    else
      keep := wb[w].mask[b];
    end;
    if !keep then
      wb[w].data[b] := dram[l][b];
    end;
  end;

  dram[l] := wb[w].data;
  pop_bank();
  line_written(w);
end;

rule "rmw"
  bq_count > 0 & bq[0].kind = BQ_RMW
==>
begin
  rmw(bq[0].wb);
end;

-- the word decodes as uncorrectable and is merged as poison
ruleset e: byte_t do
  rule "rmw with double-bit error"
    bq_count > 0 & bq[0].kind = BQ_RMW & dbes_left > 0
  ==>
  var l: line_t;
  begin
    l := wb[bq[0].wb].line;
    lost[l][e][dram[l][e]] := true;
    dram[l][e] := POISON;
    dbes_left := dbes_left - 1;
    rmw(bq[0].wb);
  end;
end;

procedure reset();
begin
  for w: wb_t do
    undefine wb[w];
    wb[w].state := WB_FREE;
  end;
  for t: tag_t do
    undefine tags[t];
    tags[t].state := TAG_FREE;
  end;
  undefine bq;
  bq_count := 0;
  ingress_valid := false;
  undefine ingress;
  fill_valid := false;
  undefine fill;
  for l: line_t do
    for b: byte_t do
      dram[l][b] := 0;
      ghost[l][b] := 0;
      for v: value_t do
        lost[l][b][v] := false;
      end;
    end;
  end;
  write_credits := WB_LINES - 1;
  read_credits := RQ_DEPTH;
  next_write := 1;
  next_response := 1;
  reads_left := READS;
  reads_returned := 0;
  scrubs_left := SCRUBS;
  dbes_left := DBES;
end;

startstate
begin
  reset();
end;

-- once every request has completed the workload starts again from reset
rule "restart"
  quiescent() & reads_left = 0 & next_write = WRITES + 1 & scrubs_left = 0
==>
begin
  reset();
end;

-- properties

-- the checks raise their own errors, so the invariant names the broken rule
function tables_consistent(): boolean;
var
  links: array [wb_t] of 0..TAGS;
  newest: array [line_t] of 0..WB_LINES;
  queued: array [line_t] of 0..WB_LINES;
  reads: 0..TAGS;
  lines: 0..WB_LINES;
  d: wb_t;
begin
  reads := 0;
  lines := 0;
  for w: wb_t do
    links[w] := 0;
  end;
  for l: line_t do
    newest[l] := 0;
    queued[l] := 0;
  end;

  for t: tag_t do
    if tags[t].state != TAG_FREE then
      if !isundefined(tags[t].link) then
        links[tags[t].link] := links[tags[t].link] + 1;
      end;
      if tags[t].state = TAG_QUEUED then
        reads := reads + 1;
        if !isundefined(tags[t].dep) then
          d := tags[t].dep;
          if wb[d].state != WB_QUEUED | !same_line(wb[d].line, tags[t].line) then
            error "read depends on a write that left the write queue";
          end;
        end;
      end;
    end;
  end;

  for w: wb_t do
    if wb[w].state = WB_FREE then
      if links[w] != 0 then
        error "read linked to a free write-buffer line";
      end;
    else
      if wb[w].pins != links[w] then
        error "pin count differs from linked reads";
      end;
      if w != SCRUB_WB then
        lines := lines + 1;
      end;
      if wb[w].state = WB_QUEUED then
        for l: line_t do
          if same_line(wb[w].line, l) then
            queued[l] := queued[l] + 1;
            if wb[w].newest then
              newest[l] := newest[l] + 1;
            end;
          end;
        end;
        if !isundefined(wb[w].dep) then
          d := wb[w].dep;
          if wb[d].state != WB_QUEUED | !same_line(wb[d].line, wb[w].line) then
            error "write depends on a write that left the write queue";
          end;
        end;
      end;
    end;
  end;

  if NEWEST_QUALIFIES then
    for l: line_t do
      if newest[l] != (queued[l] > 0 ? 1 : 0) then
        error "a line in the write queue has no newest entry or two";
      end;
    end;
  end;

  if ingress_valid then
    if ingress.op = OP_WRITE then
      lines := lines + 1;
    elsif ingress.op = OP_READ then
      reads := reads + 1;
    end;
  end;
  if write_credits + lines != WB_LINES - 1 then
    error "write credits not conserved";
  end;
  if read_credits + reads != RQ_DEPTH then
    error "read credits not conserved";
  end;
  return true;
end;

invariant "tables consistent"
  tables_consistent();

invariant "data after quiescence"
  quiescent()
  -> (forall l: line_t do forall b: byte_t do read_ok(dram[l][b], l, b, ghost[l][b]) end end)
     & next_response = next_write
     & reads_returned = READS - reads_left
     & write_credits = WB_LINES - 1
     & read_credits = RQ_DEPTH;
