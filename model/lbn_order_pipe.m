const
  LINES: 2;
  BYTES: 2;
  WB_LINES: 3;
  SCRUB_WB: 2;
  RQ_DEPTH: 2;
  BQ_DEPTH: 2;
  TAGS: 2;
  PIN_MAX: 2;
  WRITES: 2;
  READS: 2;
  SCRUBS: 1;
  READ_RETURN_MAX: 2;
  WRITE_RETURN_MAX: 3;

  -- setting one of these to false restores the earlier rule
  COMPARE_COLUMN: true;
  INSERT_SEES_GRANT: true;
  NEWEST_CLEARED_ON_INSERT: true;
  FILL_PENDING: true;
  SCRUB_MASK_ZEROED: true;
  PUSH_FOLLOWS_ACCEPT: true;
  PICK_COALESCE_CANCELS: true;

type
  line_t: scalarset(LINES);
  byte_t: 0..BYTES - 1;
  wb_t: 0..WB_LINES - 1;
  wb_ref_t: 0..WB_LINES;
  tag_t: scalarset(TAGS);
  value_t: 0..WRITES;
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

  tag_state_t: enum { TAG_FREE, TAG_INGRESS, TAG_QUEUED, TAG_BANK, TAG_FORWARD };
  tag_entry_t: record
    state: tag_state_t;
    line: line_t;
    link: wb_t;
    dep: wb_t;
    expect: data_t;
    same_signature: boolean;
  end;

  op_t: enum { OP_READ, OP_WRITE, OP_SCRUB };
  request_t: record
    op: op_t;
    line: line_t;
    mask: mask_t;
    id: value_t;
    tag: tag_t;
  end;

  grant_kind_t: enum { GRANT_NONE, GRANT_READ, GRANT_WRITE };
  grant_t: record
    kind: grant_kind_t;
    tag: tag_t;
    wb: wb_t;
  end;

  fill_t: record
    wb: wb_t;
    beat: byte_t;
    mask: mask_t;
    id: value_t;
    fresh: boolean;
    scrub: boolean;
  end;

  bq_kind_t: enum { BQ_READ, BQ_WRITE, BQ_RMW };
  bq_entry_t: record
    kind: bq_kind_t;
    tag: tag_t;
    wb: wb_t;
  end;

var
  port_valid: boolean;
  port: request_t;
  s0_valid: boolean;
  s0: request_t;
  s1_valid: boolean;
  s1: request_t;
  s3_grant: grant_t;
  fill_valid: boolean;
  fill: fill_t;

  wb: array [wb_t] of wb_entry_t;
  tags: array [tag_t] of tag_entry_t;
  bq: array [0..BQ_DEPTH - 1] of bq_entry_t;
  bq_count: 0..BQ_DEPTH;
  head_busy: boolean;
  output_busy: boolean;
  lines_freed: 0..2;

  dram: array [line_t] of data_t;
  write_credits: 0..WB_LINES - 1;
  read_credits: 0..RQ_DEPTH;
  next_write: 1..WRITES + 1;
  next_response: 1..WRITES + 1;
  reads_left: 0..READS;
  reads_returned: 0..READS;
  scrubs_left: 0..SCRUBS;
  ghost: array [line_t] of data_t;

-- hazard compare

function same_line(a: line_t; b: line_t): boolean;
begin
  if COMPARE_COLUMN then
    return a = b;
  else
    return true;
  end;
end;

function matches(w: wb_t; l: line_t): boolean;
begin
  return wb[w].state = WB_QUEUED & same_line(wb[w].line, l) & wb[w].newest;
end;

function match(l: line_t): wb_ref_t;
begin
  for w: wb_t do
    if matches(w, l) then
      return w;
    end;
  end;
  return WB_LINES;
end;

-- A write is compared with the queued reads by bank, column and row
-- signature. A read with same_signature set shares all three with the other
-- line's row, so it also holds writes to that line.
function read_in_queue(l: line_t): boolean;
begin
  return exists t: tag_t do
    tags[t].state = TAG_QUEUED & (same_line(tags[t].line, l) | tags[t].same_signature)
  end;
end;

-- A push refused by the guard leaves its entry queued, and the insert path
-- sees only the push that is accepted in this cycle.
function pushing_write(cancel: boolean; w: wb_t): boolean;
begin
  return s3_grant.kind = GRANT_WRITE & s3_grant.wb = w & !cancel;
end;

function granting_write(g: grant_t; cancel: boolean; w: wb_t): boolean;
begin
  if PUSH_FOLLOWS_ACCEPT then
    return pushing_write(cancel, w);
  end;
  return (g.kind = GRANT_WRITE & g.wb = w) | (s3_grant.kind = GRANT_WRITE & s3_grant.wb = w);
end;

-- stage 3 clears the dependency flops as they stand, so a dependency written
-- on its entry in the same cycle would never clear
function usable_dep(g: grant_t; cancel: boolean; w: wb_ref_t): boolean;
begin
  if w = WB_LINES then
    return false;
  end;
  if INSERT_SEES_GRANT then
    return !granting_write(g, cancel, w);
  end;
  return true;
end;

-- The compare sees the entries as they stand before the edge, so a request
-- that finds the write in stage 3 waits for that cycle.
function held(r: request_t): boolean;
var w: wb_ref_t;
begin
  w := match(r.line);
  if w != WB_LINES & s3_grant.kind = GRANT_WRITE then
    if s3_grant.wb = w then
      return true;
    end;
  end;
  if r.op = OP_READ then
    return w != WB_LINES & wb[w].pins = PIN_MAX;
  end;
  return read_in_queue(r.line);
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
  return !port_valid & !s0_valid & !s1_valid & s3_grant.kind = GRANT_NONE & !fill_valid
    & bq_count = 0 & !head_busy & !output_busy & lines_freed = 0
    & (forall w: wb_t do wb[w].state = WB_FREE end)
    & (forall t: tag_t do tags[t].state = TAG_FREE end);
end;

-- write-buffer lines

procedure free_line(w: wb_t);
begin
  if !(wb[w].state = WB_BANK | wb[w].state = WB_WRITTEN) | wb[w].pins != 0 then
    error "write-buffer line freed while in use";
  end;
  if w != SCRUB_WB then
    lines_freed := lines_freed + 1;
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

procedure clear_dependencies(e: wb_t);
begin
  for v: wb_t do
    if wb[v].state = WB_QUEUED & !isundefined(wb[v].dep) then
      if wb[v].dep = e then
        undefine wb[v].dep;
      end;
    end;
  end;
  for u: tag_t do
    if tags[u].state = TAG_QUEUED & !isundefined(tags[u].dep) then
      if tags[u].dep = e then
        undefine tags[u].dep;
      end;
    end;
  end;
end;

-- scan eligibility

function grant_none(): grant_t;
var g: grant_t;
begin
  undefine g;
  g.kind := GRANT_NONE;
  return g;
end;

function bank_accepts(): boolean;
begin
  return bq_count < BQ_DEPTH & s3_grant.kind = GRANT_NONE;
end;

function read_eligible(t: tag_t): boolean;
begin
  return tags[t].state = TAG_QUEUED & isundefined(tags[t].dep) & bank_accepts();
end;

function write_eligible(w: wb_t): boolean;
begin
  return wb[w].state = WB_QUEUED & (!FILL_PENDING | !wb[w].fill)
    & isundefined(wb[w].dep) & bank_accepts();
end;

-- one clock edge

procedure clock(g: grant_t; beat: boolean; refused: boolean);
var
  cancel: boolean;
  go: boolean;
  w: wb_ref_t;
  e: wb_t;
  t: tag_t;
  d: wb_ref_t;
  forward: boolean;
  coalesce: boolean;
  allocate: boolean;
  absorbed: boolean;
  r: request_t;
  entry: bq_entry_t;
  read_returns: 0..2;
  write_returns: 0..3;
  move: boolean;
begin
  read_returns := 0;
  write_returns := lines_freed;
  forward := false;
  coalesce := false;
  allocate := false;
  absorbed := false;
  undefine d;
  undefine e;

  -- a write that took a coalescing write in its pick cycle is fill-pending
  -- and loses its push
  cancel := false;
  if s3_grant.kind != GRANT_NONE then
    cancel := refused;
    if s3_grant.kind = GRANT_WRITE & PICK_COALESCE_CANCELS then
      if wb[s3_grant.wb].fill then
        cancel := true;
      end;
    end;
  end;

  -- stage 1 decision, from the state before this edge
  go := s1_valid & !held(s1);
  if go then
    r := s1;
    w := match(r.line);
    switch r.op
    case OP_READ:
      if w != WB_LINES then
        if wb[w].fill then
          error "read decided against a write whose data is outstanding";
        end;
        if wb[w].full then
          forward := true;
        elsif !isundefined(wb[w].dep) then
          if usable_dep(g, cancel, wb[w].dep) then
            d := wb[w].dep;
          end;
        end;
      end;
    case OP_WRITE:
      if w != WB_LINES & wb[w].pins = 0 & !granting_write(g, cancel, w) then
        coalesce := true;
      else
        allocate := true;
        if usable_dep(g, cancel, w) then
          d := w;
        end;
      end;
    case OP_SCRUB:
      if w != WB_LINES & wb[w].pins = 0 & !granting_write(g, cancel, w) then
        absorbed := true;
      else
        allocate := true;
        if usable_dep(g, cancel, w) then
          d := w;
        end;
      end;
    end;
  end;

  move := s0_valid & !fill_valid & (!s1_valid | (go & s1.op = OP_READ));

  -- stage 3, registered grant
  if cancel then
    if !PUSH_FOLLOWS_ACCEPT & s3_grant.kind = GRANT_WRITE then
      clear_dependencies(s3_grant.wb);
    end;
  elsif s3_grant.kind = GRANT_READ then
    t := s3_grant.tag;
    undefine entry;
    entry.kind := BQ_READ;
    entry.tag := t;
    push_bank(entry);
    tags[t].state := TAG_BANK;
    undefine tags[t].dep;
    read_returns := read_returns + 1;
  elsif s3_grant.kind = GRANT_WRITE then
    e := s3_grant.wb;
    undefine entry;
    entry.wb := e;
    if wb[e].full then
      entry.kind := BQ_WRITE;
    else
      entry.kind := BQ_RMW;
    end;
    push_bank(entry);
    wb[e].state := WB_BANK;
    undefine wb[e].newest;
    undefine wb[e].dep;
    clear_dependencies(e);
    undefine e;
  end;

  -- write data beat
  if beat then
    e := fill.wb;
    if wb[e].state != WB_QUEUED then
      error "write beat for a line that left the write queue";
    end;
    if fill.mask[fill.beat] then
      wb[e].data[fill.beat] := fill.id;
    end;
    if fill.fresh then
      wb[e].mask[fill.beat] := fill.mask[fill.beat];
    elsif fill.mask[fill.beat] then
      wb[e].mask[fill.beat] := true;
    end;
    if fill.beat = BYTES - 1 then
      if !fill.scrub then
        if fill.id != next_response then
          error "write response out of order";
        end;
        next_response := next_response + 1;
        if mask_full(fill.mask) then
          wb[e].full := true;
        end;
      end;
      wb[e].fill := false;
      fill_valid := false;
      undefine fill;
    else
      fill.beat := fill.beat + 1;
    end;
    undefine e;
  end;

  -- stage 1 writes
  if go then
    switch r.op
    case OP_READ:
      t := r.tag;
      tags[t].line := r.line;
      tags[t].expect := ghost[r.line];
      if w = WB_LINES then
        undefine tags[t].link;
      else
        tags[t].link := w;
        wb[w].pins := wb[w].pins + 1;
      end;
      if forward then
        tags[t].state := TAG_FORWARD;
        undefine tags[t].dep;
        read_returns := read_returns + 1;
      else
        tags[t].state := TAG_QUEUED;
        if isundefined(d) then
          undefine tags[t].dep;
        else
          tags[t].dep := d;
        end;
      end;

    case OP_WRITE, OP_SCRUB:
      if r.op = OP_WRITE then
        for b: byte_t do
          if r.mask[b] then
            ghost[r.line][b] := r.id;
          end;
        end;
      end;

      if coalesce then
        e := w;
        write_returns := write_returns + 1;
      elsif allocate then
        if r.op = OP_SCRUB then
          e := SCRUB_WB;
        else
          e := free_wb();
        end;
        wb[e].state := WB_QUEUED;
        wb[e].line := r.line;
        wb[e].newest := true;
        wb[e].full := false;
        wb[e].pins := 0;
        if isundefined(d) then
          undefine wb[e].dep;
        else
          wb[e].dep := d;
        end;
        if w != WB_LINES & wb[w].state = WB_QUEUED then
          if NEWEST_CLEARED_ON_INSERT | !isundefined(d) then
            wb[w].newest := false;
          end;
        end;
      end;

      if !absorbed & (r.op = OP_WRITE | SCRUB_MASK_ZEROED) then
        wb[e].fill := true;
        fill_valid := true;
        fill.wb := e;
        fill.beat := 0;
        fill.mask := r.mask;
        fill.fresh := allocate;
        fill.scrub := r.op = OP_SCRUB;
        if r.op = OP_WRITE then
          fill.id := r.id;
        else
          undefine fill.id;
        end;
      elsif !absorbed then
        wb[e].fill := false;
      end;
    end;
  end;

  -- stage 2 grant is registered
  s3_grant := g;

  -- ingress registers
  if go then
    s1_valid := false;
    undefine s1;
  end;
  if move then
    s1_valid := true;
    s1 := s0;
    s0_valid := false;
    undefine s0;
  end;
  if port_valid & !s0_valid then
    s0_valid := true;
    s0 := port;
    port_valid := false;
    undefine port;
  end;

  -- credits come back as a count per cycle
  if read_returns > READ_RETURN_MAX then
    read_returns := READ_RETURN_MAX;
  end;
  if write_returns > WRITE_RETURN_MAX then
    write_returns := WRITE_RETURN_MAX;
  end;
  read_credits := read_credits + read_returns;
  write_credits := write_credits + write_returns;
  lines_freed := 0;
  head_busy := false;
  output_busy := false;
end;

function clock_active(g: grant_t; beat: boolean): boolean;
begin
  return g.kind != GRANT_NONE | s3_grant.kind != GRANT_NONE | beat
    | (s1_valid & !held(s1))
    | (s0_valid & !fill_valid & !s1_valid)
    | (port_valid & !s0_valid)
    | head_busy | output_busy | lines_freed > 0;
end;

-- The guard may refuse a write's push whatever the bank queue holds,
-- because a signature hit can be false and is refused into an empty queue too.
function may_refuse(refused: boolean): boolean;
begin
  return !refused | s3_grant.kind = GRANT_WRITE;
end;

ruleset beat: boolean; refused: boolean do
  rule "clock"
    (beat -> fill_valid) & may_refuse(refused) & clock_active(grant_none(), beat)
  ==>
  begin
    clock(grant_none(), beat, refused);
  end;

  ruleset t: tag_t do
    rule "clock, read granted"
      (beat -> fill_valid) & may_refuse(refused) & read_eligible(t)
    ==>
    var g: grant_t;
    begin
      undefine g;
      g.kind := GRANT_READ;
      g.tag := t;
      clock(g, beat, refused);
    end;
  end;

  ruleset w: wb_t do
    rule "clock, write granted"
      (beat -> fill_valid) & may_refuse(refused) & write_eligible(w)
    ==>
    var g: grant_t;
    begin
      undefine g;
      g.kind := GRANT_WRITE;
      g.wb := w;
      clock(g, beat, refused);
    end;
  end;
end;

-- requests offered at the port

ruleset l: line_t; t: tag_t; same_signature: boolean do
  rule "read offered"
    !port_valid & reads_left > 0 & read_credits > 0 & tags[t].state = TAG_FREE
  ==>
  begin
    undefine port;
    port_valid := true;
    port.op := OP_READ;
    port.line := l;
    port.tag := t;
    tags[t].state := TAG_INGRESS;
    tags[t].same_signature := same_signature;
    reads_left := reads_left - 1;
    read_credits := read_credits - 1;
  end;
end;

ruleset l: line_t; m: 1..3 do
  rule "write offered"
    !port_valid & next_write <= WRITES & write_credits > 0
  ==>
  begin
    undefine port;
    port_valid := true;
    port.op := OP_WRITE;
    port.line := l;
    port.mask[0] := (m & 1) != 0;
    port.mask[1] := (m & 2) != 0;
    port.id := next_write;
    next_write := next_write + 1;
    write_credits := write_credits - 1;
  end;
end;

ruleset l: line_t do
  rule "scrub correction offered"
    !port_valid & scrubs_left > 0 & wb[SCRUB_WB].state = WB_FREE
    & !((s0_valid & s0.op = OP_SCRUB) | (s1_valid & s1.op = OP_SCRUB))
  ==>
  begin
    undefine port;
    port_valid := true;
    port.op := OP_SCRUB;
    port.line := l;
    for b: byte_t do
      port.mask[b] := false;
    end;
    scrubs_left := scrubs_left - 1;
  end;
end;

-- read return

procedure return_read(t: tag_t; fetched: data_t);
var out: data_t; w: wb_t;
begin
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
    if out[b] != tags[t].expect[b] then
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

-- bank queue head, one operation per cycle

rule "dram read"
  !head_busy & bq_count > 0 & bq[0].kind = BQ_READ
==>
var t: tag_t;
begin
  t := bq[0].tag;
  if tags[t].state != TAG_BANK then
    error "dram read for a tag not in the bank queue";
  end;
  pop_bank();
  head_busy := true;
  return_read(t, dram[tags[t].line]);
end;

rule "drain"
  !head_busy & bq_count > 0 & bq[0].kind = BQ_WRITE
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
  head_busy := true;
end;

rule "rmw"
  !head_busy & bq_count > 0 & bq[0].kind = BQ_RMW
==>
var w: wb_t; l: line_t; keep: boolean;
begin
  w := bq[0].wb;
  l := wb[w].line;
  if wb[w].state != WB_BANK then
    error "rmw of a line not in the bank queue";
  end;
  for b: byte_t do
    if w = SCRUB_WB & !SCRUB_MASK_ZEROED then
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
  head_busy := true;
end;

-- forwarded lines leave the output one per cycle

ruleset t: tag_t do
  rule "forwarded return"
    !output_busy & tags[t].state = TAG_FORWARD
  ==>
  var none: data_t;
  begin
    undefine none;
    return_read(t, none);
    output_busy := true;
  end;
end;

procedure reset();
begin
  port_valid := false;
  undefine port;
  s0_valid := false;
  undefine s0;
  s1_valid := false;
  undefine s1;
  undefine s3_grant;
  s3_grant.kind := GRANT_NONE;
  fill_valid := false;
  undefine fill;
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
  head_busy := false;
  output_busy := false;
  lines_freed := 0;
  for l: line_t do
    for b: byte_t do
      dram[l][b] := 0;
      ghost[l][b] := 0;
    end;
  end;
  write_credits := WB_LINES - 1;
  read_credits := RQ_DEPTH;
  next_write := 1;
  next_response := 1;
  reads_left := READS;
  reads_returned := 0;
  scrubs_left := SCRUBS;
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
  lines: 0..WB_LINES + 3;
  d: wb_t;
begin
  reads := 0;
  lines := lines_freed;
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
      if tags[t].state = TAG_INGRESS then
        reads := reads + 1;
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

  for l: line_t do
    if newest[l] != (queued[l] > 0 ? 1 : 0) then
      error "a line in the write queue has no newest entry or two";
    end;
  end;

  if port_valid & port.op = OP_WRITE then
    lines := lines + 1;
  end;
  if s0_valid & s0.op = OP_WRITE then
    lines := lines + 1;
  end;
  if s1_valid & s1.op = OP_WRITE then
    lines := lines + 1;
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
  -> (forall l: line_t do forall b: byte_t do dram[l][b] = ghost[l][b] end end)
     & next_response = next_write
     & reads_returned = READS - reads_left
     & write_credits = WB_LINES - 1
     & read_credits = RQ_DEPTH;
