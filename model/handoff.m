-- bucket handoff at two slices, two buckets, three lines and two ports

const
  SLICES: 2;
  BUCKETS: 2;
  LINES: 3;
  WRITTEN_LINES: 2;
  PORTS: 2;
  WBB_ENTRIES: 1;
  HOLD_QUEUES: 1;

  -- each fix can be turned off to reproduce its counterexample
  FIX_DR5: true;
  FIX_DR6: true;
  FIX_DR8: true;
  FIX_MASK_HELD: true;
  FIX_HOLD_BOUND: true;
  FIX_WALK_UNIT: true;
  FIX_DR14: true;
  FIX_INV_PASS: true;

type
  Slice: 0..SLICES-1;
  Bucket: 0..BUCKETS-1;
  Line: 0..LINES-1;
  Port: scalarset(PORTS);
  WbbIndex: 0..WBB_ENTRIES-1;
  WbbCount: 0..WBB_ENTRIES;
  HoldId: 0..HOLD_QUEUES-1;
  HoldPos: 0..PORTS-1;
  HoldLen: 0..PORTS;
  Count: 0..PORTS + WBB_ENTRIES;

  BucketState: enum { NORMAL, DRAINING, HELD };
  Place: enum { ABSENT, IN_NORMAL, IN_RESERVE };
  Opcode: enum { READ, WRITE };
  ReqState: enum { IDLE, LOOKUP_WAIT, TO_SLICE, TO_HOLD, IN_HOLD, MEM_QUEUED,
                   FILL_BACK };
  WalkState: enum { WALK_IDLE, WALK_NORMAL, WALK_RESERVE, WALK_FENCE, WALK_INIT };
  SeqState: enum { SEQ_IDLE, SEQ_DOWN, SEQ_QREQ, SEQ_INIT, SEQ_RETURN };

  BucketEntry: record
    state: BucketState;
    slice: Slice;
    target: Slice;
    count: Count;
    hold_bound: Count;
    mask: boolean;
    in_walk: boolean;
    walked: boolean;
    flipped: boolean;
    -- requests that may still leave the hold queue after the flip
    drain_left: HoldLen;
  end;

  Copy: record
    place: Place;
    dirty: boolean;
    fresh: boolean;
  end;

  WbbEntry: record
    valid: boolean;
    line: Line;
    fresh: boolean;
    counted: boolean;
    fence: boolean;
  end;

  SliceEntry: record
    powered: boolean;
    in_service: boolean;
    copy: array [Line] of Copy;
    wbb: array [WbbIndex] of WbbEntry;
    walk: WalkState;
    whole: boolean;
    -- the second pass of a drain invalidates, the first only cleans
    invalidate: boolean;
  end;

  Request: record
    state: ReqState;
    op: Opcode;
    line: Line;
    fresh: boolean;
    slice: Slice;
    from_hold: boolean;
  end;

  HoldQueue: record
    used: boolean;
    owner: Bucket;
    len: HoldLen;
    slot: array [HoldPos] of Port;
  end;

var
  bucket: array [Bucket] of BucketEntry;
  slice: array [Slice] of SliceEntry;
  port: array [Port] of Request;
  hold: array [HoldId] of HoldQueue;
  memory: array [Line] of boolean;
  seq_state: SeqState;
  seq_slice: Slice;
  quiesce: boolean;

-- every line sits in the one set of a slice, with one normal way and one
-- reserve entry, so a third line is needed before a fill can push a line
-- out of the reserve row; it is only read, to keep the state count down
function bucket_of(l: Line): Bucket;
begin
  return l % BUCKETS;
end;

function home_of(b: Bucket): Slice;
begin
  return b % SLICES;
end;

function other_slice(s: Slice): Slice;
begin
  return (s + 1) % SLICES;
end;

function occupant(s: Slice; p: Place): Line;
begin
  for l: Line do
    if slice[s].copy[l].place = p then
      return l;
    endif;
  endfor;
  error "occupant of an empty place";
end;

function occupied(s: Slice; p: Place): boolean;
begin
  return exists l: Line do slice[s].copy[l].place = p endexists;
end;

function wbb_free(s: Slice): WbbCount;
var n: WbbCount;
begin
  n := 0;
  for i: WbbIndex do
    if !slice[s].wbb[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function in_wbb(s: Slice; l: Line): boolean;
begin
  return exists i: WbbIndex do
    slice[s].wbb[i].valid & slice[s].wbb[i].line = l
  endexists;
end;

-- a miss entry of the slice holds the line locked until its fill completes
function locked(s: Slice; l: Line): boolean;
begin
  return exists q: Port do
    (port[q].state = MEM_QUEUED | port[q].state = FILL_BACK)
    & port[q].slice = s & port[q].line = l
  endexists;
end;

-- moves between normal and reserve storage replay inside a walk unit
function moves_blocked(s: Slice): boolean;
begin
  return FIX_WALK_UNIT & slice[s].walk = WALK_RESERVE;
end;

function can_install(s: Slice; l: Line): boolean;
var z: Line;
begin
  if !occupied(s, IN_NORMAL) then
    return true;
  endif;
  if moves_blocked(s) then
    return false;
  endif;
  if occupied(s, IN_RESERVE) then
    z := occupant(s, IN_RESERVE);
    if slice[s].copy[z].dirty & wbb_free(s) = 0 then
      return false;
    endif;
  endif;
  return true;
end;

procedure wbb_push(s: Slice; l: Line; d: boolean; counted: boolean);
var done: boolean;
begin
  done := false;
  for i: WbbIndex do
    if !done & !slice[s].wbb[i].valid then
      slice[s].wbb[i].valid := true;
      slice[s].wbb[i].line := l;
      slice[s].wbb[i].fresh := d;
      slice[s].wbb[i].counted := counted;
      slice[s].wbb[i].fence := false;
      done := true;
    endif;
  endfor;
  if !done then
    error "write-back buffer overflow";
  endif;
end;

procedure wbb_remove(s: Slice; k: WbbIndex);
begin
  for i: WbbIndex do
    if i >= k & i < WBB_ENTRIES - 1 then
      slice[s].wbb[i] := slice[s].wbb[i + 1];
    endif;
  endfor;
  undefine slice[s].wbb[WBB_ENTRIES - 1];
  slice[s].wbb[WBB_ENTRIES - 1].valid := false;
end;

procedure drop_copy(s: Slice; l: Line);
begin
  undefine slice[s].copy[l];
  slice[s].copy[l].place := ABSENT;
  slice[s].copy[l].dirty := false;
end;

-- the victim moves to reserve storage and the reserve occupant leaves
procedure install(s: Slice; l: Line; dirty: boolean; d: boolean);
var v: Line;
var z: Line;
begin
  if occupied(s, IN_NORMAL) then
    v := occupant(s, IN_NORMAL);
    if occupied(s, IN_RESERVE) then
      z := occupant(s, IN_RESERVE);
      cover "install evicts a dirty line of a draining bucket"
        slice[s].copy[z].dirty & bucket[bucket_of(z)].mask
        & bucket_of(z) != bucket_of(l);
      if slice[s].copy[z].dirty then
        wbb_push(s, z, slice[s].copy[z].fresh, false);
      endif;
      drop_copy(s, z);
    endif;
    slice[s].copy[v].place := IN_RESERVE;
  endif;
  slice[s].copy[l].place := IN_NORMAL;
  slice[s].copy[l].dirty := dirty;
  slice[s].copy[l].fresh := d;
end;

-- indirect hit swap into the normal set
procedure swap_in(s: Slice; l: Line);
var v: Line;
begin
  if occupied(s, IN_NORMAL) then
    v := occupant(s, IN_NORMAL);
    slice[s].copy[v].place := IN_RESERVE;
  endif;
  slice[s].copy[l].place := IN_NORMAL;
end;

procedure count_up(b: Bucket);
begin
  if bucket[b].count = PORTS + WBB_ENTRIES then
    error "in-flight counter overflow";
  endif;
  bucket[b].count := bucket[b].count + 1;
end;

procedure retire(b: Bucket);
begin
  if bucket[b].count = 0 then
    error "in-flight counter underflow";
  endif;
  bucket[b].count := bucket[b].count - 1;
end;

procedure port_idle(p: Port);
begin
  undefine port[p];
  port[p].state := IDLE;
end;

-- data is tracked as freshness: a copy is fresh when it holds the latest
-- accepted write, so accepting a write makes every other copy stale
procedure accept_write(l: Line);
begin
  memory[l] := false;
  for s: Slice do
    if slice[s].copy[l].place != ABSENT then
      slice[s].copy[l].fresh := false;
    endif;
    for i: WbbIndex do
      if slice[s].wbb[i].valid then
        if slice[s].wbb[i].line = l then
          slice[s].wbb[i].fresh := false;
        endif;
      endif;
    endfor;
  endfor;
  for q: Port do
    if port[q].state = FILL_BACK then
      if port[q].line = l then
        port[q].fresh := false;
      endif;
    endif;
  endfor;
end;

procedure check_read(fresh: boolean);
begin
  if !fresh then
    error "read returned data other than the latest accepted write";
  endif;
end;

-- the slice input takes the request, ending its hold-bound count
procedure input_accept(p: Port);
var b: Bucket;
begin
  b := bucket_of(port[p].line);
  if port[p].from_hold & FIX_HOLD_BOUND then
    if bucket[b].hold_bound = 0 then
      error "hold-bound counter underflow";
    endif;
    bucket[b].hold_bound := bucket[b].hold_bound - 1;
  endif;
end;

function slice_idle(s: Slice): boolean;
begin
  return wbb_free(s) = WBB_ENTRIES & slice[s].walk = WALK_IDLE
    & forall q: Port do
        !((port[q].state = TO_SLICE | port[q].state = MEM_QUEUED
           | port[q].state = FILL_BACK) & port[q].slice = s)
      endforall;
end;

-- a move in progress toward slice s, before or after its flip
function moving_to(b: Bucket; s: Slice): boolean;
begin
  if bucket[b].state = NORMAL then
    return false;
  endif;
  if bucket[b].flipped then
    return bucket[b].slice = s;
  endif;
  return bucket[b].target = s;
end;

function move_touches(s: Slice): boolean;
begin
  return exists b: Bucket do
    bucket[b].state != NORMAL & (bucket[b].slice = s | moving_to(b, s))
  endexists;
end;

function in_service_target(s: Slice): boolean;
begin
  return exists t: Slice do t != s & slice[t].in_service endexists;
end;

function in_flight(b: Bucket): Count;
var n: Count;
begin
  n := 0;
  for q: Port do
    if (port[q].state = TO_SLICE | port[q].state = MEM_QUEUED
        | port[q].state = FILL_BACK) & bucket_of(port[q].line) = b then
      n := n + 1;
    endif;
  endfor;
  for s: Slice do
    for i: WbbIndex do
      if slice[s].wbb[i].valid then
        if slice[s].wbb[i].counted & bucket_of(slice[s].wbb[i].line) = b then
          n := n + 1;
        endif;
      endif;
    endfor;
  endfor;
  return n;
end;

startstate
begin
  for b: Bucket do
    undefine bucket[b];
    bucket[b].state := NORMAL;
    bucket[b].slice := home_of(b);
    bucket[b].count := 0;
    bucket[b].hold_bound := 0;
    bucket[b].mask := false;
    bucket[b].in_walk := false;
    bucket[b].walked := false;
    bucket[b].flipped := false;
  endfor;
  for s: Slice do
    undefine slice[s];
    slice[s].powered := true;
    slice[s].in_service := true;
    slice[s].walk := WALK_IDLE;
    slice[s].whole := false;
    slice[s].invalidate := false;
    for l: Line do
      drop_copy(s, l);
    endfor;
    for i: WbbIndex do
      slice[s].wbb[i].valid := false;
    endfor;
  endfor;
  for p: Port do
    port_idle(p);
  endfor;
  for h: HoldId do
    undefine hold[h];
    hold[h].used := false;
    hold[h].len := 0;
  endfor;
  for l: Line do
    memory[l] := true;
  endfor;
  seq_state := SEQ_IDLE;
  undefine seq_slice;
  quiesce := false;
end;

-- ports and bucket lookup

-- a lookup that finds its bucket flipped but not yet NORMAL waits there
procedure lookup(p: Port);
var b: Bucket;
begin
  b := bucket_of(port[p].line);
  if FIX_DR14 & bucket[b].state = HELD & bucket[b].flipped then
    port[p].state := LOOKUP_WAIT;
  elsif bucket[b].state = HELD then
    port[p].state := TO_HOLD;
    if FIX_HOLD_BOUND then
      if bucket[b].hold_bound = PORTS then
        error "hold-bound counter overflow";
      endif;
      bucket[b].hold_bound := bucket[b].hold_bound + 1;
    endif;
  else
    port[p].state := TO_SLICE;
    port[p].slice := bucket[b].slice;
    count_up(b);
  endif;
end;

ruleset p: Port; l: Line; o: Opcode do
  rule "issue"
    !quiesce & port[p].state = IDLE & (o = READ | l < WRITTEN_LINES)
  ==>
  begin
    port[p].op := o;
    port[p].line := l;
    port[p].from_hold := false;
    lookup(p);
  end;
end;

ruleset p: Port do
  rule "lookup wait ends"
    port[p].state = LOOKUP_WAIT
    & !(bucket[bucket_of(port[p].line)].state = HELD
        & bucket[bucket_of(port[p].line)].flipped)
  ==>
  begin
    lookup(p);
  end;
end;

-- hold queues

ruleset p: Port do
  rule "hold queue takes request"
    port[p].state = TO_HOLD
  ==>
  var b: Bucket;
  var found: boolean;
  begin
    b := bucket_of(port[p].line);
    found := false;
    for h: HoldId do
      if !found & hold[h].used then
        if hold[h].owner = b then
          found := true;
          hold[h].slot[hold[h].len] := p;
          hold[h].len := hold[h].len + 1;
        endif;
      endif;
    endfor;
    if !found then
      error "request reached a hold queue not held for its bucket";
    endif;
    port[p].state := IN_HOLD;
  end;
end;

ruleset h: HoldId do
  rule "hold queue departure"
    hold[h].used & hold[h].len > 0
    & bucket[hold[h].owner].flipped
  ==>
  var p: Port;
  var b: Bucket;
  begin
    b := hold[h].owner;
    p := hold[h].slot[0];
    for i: HoldPos do
      if i + 1 < hold[h].len then
        hold[h].slot[i] := hold[h].slot[i + 1];
      endif;
    endfor;
    hold[h].len := hold[h].len - 1;
    undefine hold[h].slot[hold[h].len];
    if bucket[b].drain_left = 0 then
      error "hold queue still takes requests after the flip, so its return is unbounded";
    endif;
    bucket[b].drain_left := bucket[b].drain_left - 1;
    port[p].state := TO_SLICE;
    port[p].slice := bucket[b].slice;
    port[p].from_hold := true;
    if FIX_DR6 then
      count_up(b);
    endif;
  end;
end;

-- slice operations, one ordering point per request

ruleset p: Port do
  rule "request at a powered-off slice"
    port[p].state = TO_SLICE & !slice[port[p].slice].powered
  ==>
  begin
    error "request reached a powered-off slice";
  end;

  rule "read hit"
    port[p].state = TO_SLICE & port[p].op = READ
    & slice[port[p].slice].powered
    & !locked(port[p].slice, port[p].line)
    & (slice[port[p].slice].copy[port[p].line].place = IN_NORMAL
       | (slice[port[p].slice].copy[port[p].line].place = IN_RESERVE
          & !moves_blocked(port[p].slice)))
  ==>
  var s: Slice;
  var l: Line;
  begin
    s := port[p].slice;
    l := port[p].line;
    input_accept(p);
    check_read(slice[s].copy[l].fresh);
    if slice[s].copy[l].place = IN_RESERVE then
      cover "indirect hit of a draining line swaps it in"
        bucket[bucket_of(l)].mask;
      swap_in(s, l);
    endif;
    retire(bucket_of(l));
    port_idle(p);
  end;

  rule "read miss"
    port[p].state = TO_SLICE & port[p].op = READ
    & slice[port[p].slice].powered
    & !locked(port[p].slice, port[p].line)
    & slice[port[p].slice].copy[port[p].line].place = ABSENT
    & !in_wbb(port[p].slice, port[p].line)
  ==>
  begin
    input_accept(p);
    port[p].state := MEM_QUEUED;
  end;

  rule "write to a normal bucket"
    port[p].state = TO_SLICE & port[p].op = WRITE
    & slice[port[p].slice].powered
    & !bucket[bucket_of(port[p].line)].mask
    & !locked(port[p].slice, port[p].line)
    & (slice[port[p].slice].copy[port[p].line].place = IN_NORMAL
       | (slice[port[p].slice].copy[port[p].line].place = IN_RESERVE
          & !moves_blocked(port[p].slice))
       | (slice[port[p].slice].copy[port[p].line].place = ABSENT
          & can_install(port[p].slice, port[p].line)))
  ==>
  var s: Slice;
  var l: Line;
  begin
    s := port[p].slice;
    l := port[p].line;
    input_accept(p);
    accept_write(l);
    if slice[s].copy[l].place = ABSENT then
      install(s, l, true, true);
    else
      if slice[s].copy[l].place = IN_RESERVE then
        swap_in(s, l);
      endif;
      slice[s].copy[l].dirty := true;
      slice[s].copy[l].fresh := true;
    endif;
    retire(bucket_of(l));
    port_idle(p);
  end;

  -- the write retires when the memory port takes its write-through
  rule "write to a draining bucket"
    port[p].state = TO_SLICE & port[p].op = WRITE
    & slice[port[p].slice].powered
    & bucket[bucket_of(port[p].line)].mask
    & !locked(port[p].slice, port[p].line)
    & wbb_free(port[p].slice) > 0
  ==>
  var s: Slice;
  var l: Line;
  begin
    s := port[p].slice;
    l := port[p].line;
    input_accept(p);
    cover "write routed while draining arrives while held"
      bucket[bucket_of(l)].state = HELD & !bucket[bucket_of(l)].flipped;
    accept_write(l);
    wbb_push(s, l, true, true);
    if slice[s].copy[l].place = IN_NORMAL then
      cover "draining write updates a line that stays valid"
        slice[s].walk != WALK_IDLE;
      slice[s].copy[l].dirty := false;
      slice[s].copy[l].fresh := true;
    elsif slice[s].copy[l].place = IN_RESERVE then
      cover "draining write updates a reserve line that stays valid"
        slice[s].walk != WALK_IDLE;
      slice[s].copy[l].dirty := false;
      slice[s].copy[l].fresh := true;
    endif;
    port_idle(p);
  end;
end;

-- memory port

ruleset p: Port do
  rule "memory read"
    port[p].state = MEM_QUEUED
  ==>
  begin
    port[p].fresh := memory[port[p].line];
    port[p].state := FILL_BACK;
  end;

  -- the fill checks the draining mask at install
  rule "fill"
    port[p].state = FILL_BACK
    & (bucket[bucket_of(port[p].line)].mask
       | can_install(port[p].slice, port[p].line))
  ==>
  var s: Slice;
  var l: Line;
  begin
    s := port[p].slice;
    l := port[p].line;
    if !slice[s].powered then
      error "fill reached a powered-off slice";
    endif;
    check_read(port[p].fresh);
    if !bucket[bucket_of(l)].mask then
      cover "fill moves a line of a moving bucket to reserve"
        exists v: Line do
          v != l & slice[s].copy[v].place = IN_NORMAL
          & bucket[bucket_of(v)].state != NORMAL
        endexists;
      install(s, l, false, port[p].fresh);
    endif;
    retire(bucket_of(l));
    port_idle(p);
  end;
end;

ruleset s: Slice; k: WbbIndex do
  rule "memory port takes write"
    slice[s].wbb[k].valid
    & forall j: WbbIndex do
        j >= k | !slice[s].wbb[j].valid
        | slice[s].wbb[j].line != slice[s].wbb[k].line
      endforall
  ==>
  begin
    memory[slice[s].wbb[k].line] := slice[s].wbb[k].fresh;
    if slice[s].wbb[k].counted then
      retire(bucket_of(slice[s].wbb[k].line));
    endif;
    wbb_remove(s, k);
  end;
end;

-- walker

function walk_match(s: Slice; l: Line): boolean;
begin
  return slice[s].whole
    | (bucket[bucket_of(l)].in_walk & bucket[bucket_of(l)].slice = s);
end;

procedure walk_place(s: Slice; p: Place);
begin
  for l: Line do
    if slice[s].copy[l].place = p & walk_match(s, l) then
      if slice[s].copy[l].dirty then
        wbb_push(s, l, slice[s].copy[l].fresh, false);
      endif;
      if slice[s].invalidate then
        drop_copy(s, l);
      else
        slice[s].copy[l].dirty := false;
      endif;
    endif;
  endfor;
end;

function walk_needs(s: Slice; p: Place): WbbCount;
var n: WbbCount;
begin
  n := 0;
  for l: Line do
    if slice[s].copy[l].place = p & walk_match(s, l)
       & slice[s].copy[l].dirty then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure walk_done(s: Slice);
begin
  if !slice[s].invalidate & FIX_INV_PASS then
    slice[s].invalidate := true;
    slice[s].walk := WALK_NORMAL;
    return;
  endif;
  for b: Bucket do
    if bucket[b].in_walk & bucket[b].slice = s then
      bucket[b].in_walk := false;
      bucket[b].walked := true;
    endif;
  endfor;
  slice[s].walk := WALK_IDLE;
  slice[s].whole := false;
  slice[s].invalidate := false;
end;

ruleset s: Slice do
  rule "walk start"
    slice[s].powered & slice[s].walk = WALK_IDLE
    & exists b: Bucket do
        bucket[b].slice = s & bucket[b].state = DRAINING
        & !bucket[b].walked & !bucket[b].in_walk
      endexists
  ==>
  begin
    slice[s].whole := seq_state = SEQ_DOWN & seq_slice = s;
    for b: Bucket do
      if bucket[b].slice = s & bucket[b].state = DRAINING
         & !bucket[b].walked then
        bucket[b].in_walk := true;
      endif;
    endfor;
    slice[s].walk := WALK_NORMAL;
  end;

  rule "walk normal slot"
    slice[s].walk = WALK_NORMAL & wbb_free(s) >= walk_needs(s, IN_NORMAL)
  ==>
  begin
    walk_place(s, IN_NORMAL);
    slice[s].walk := WALK_RESERVE;
  end;

  rule "walk reserve slot"
    slice[s].walk = WALK_RESERVE & wbb_free(s) >= walk_needs(s, IN_RESERVE)
  ==>
  begin
    walk_place(s, IN_RESERVE);
    if FIX_DR5 then
      for i: WbbIndex do
        if slice[s].wbb[i].valid then
          slice[s].wbb[i].fence := true;
        endif;
      endfor;
      slice[s].walk := WALK_FENCE;
    else
      walk_done(s);
    endif;
  end;

  rule "walk fence clears"
    slice[s].walk = WALK_FENCE
    & forall i: WbbIndex do
        !slice[s].wbb[i].valid | !slice[s].wbb[i].fence
      endforall
  ==>
  begin
    walk_done(s);
  end;

  -- tag initialization drops whatever the array holds
  rule "tag initialization"
    slice[s].walk = WALK_INIT
  ==>
  begin
    for l: Line do
      drop_copy(s, l);
    endfor;
    slice[s].walk := WALK_IDLE;
  end;
end;

-- bucket moves

ruleset b: Bucket do
  rule "hold"
    bucket[b].state = DRAINING & bucket[b].walked
    & exists h: HoldId do !hold[h].used endexists
  ==>
  var done: boolean;
  begin
    done := false;
    for h: HoldId do
      if !done & !hold[h].used then
        hold[h].used := true;
        hold[h].owner := b;
        hold[h].len := 0;
        done := true;
      endif;
    endfor;
    bucket[b].state := HELD;
    bucket[b].walked := false;
    if !FIX_MASK_HELD then
      bucket[b].mask := false;
    endif;
  end;

  rule "flip"
    bucket[b].state = HELD & !bucket[b].flipped & bucket[b].count = 0
  ==>
  var s: Slice;
  begin
    s := bucket[b].slice;
    for q: Port do
      if (port[q].state = TO_SLICE | port[q].state = MEM_QUEUED
          | port[q].state = FILL_BACK)
         & port[q].slice = s & bucket_of(port[q].line) = b then
        error "bucket flipped with a request in flight in the old slice";
      endif;
    endfor;
    for i: WbbIndex do
      if slice[s].wbb[i].valid then
        if slice[s].wbb[i].counted & bucket_of(slice[s].wbb[i].line) = b then
          error "bucket flipped with a write-through in the old slice";
        endif;
      endif;
    endfor;
    cover "flip with requests waiting in the hold queue"
      exists h: HoldId do
        hold[h].used & hold[h].owner = b & hold[h].len > 0
      endexists;
    bucket[b].slice := bucket[b].target;
    undefine bucket[b].target;
    bucket[b].mask := false;
    bucket[b].flipped := true;
    bucket[b].drain_left := 0;
    for q: Port do
      if (port[q].state = TO_HOLD | port[q].state = IN_HOLD)
         & bucket_of(port[q].line) = b then
        bucket[b].drain_left := bucket[b].drain_left + 1;
      endif;
    endfor;
  end;

  rule "return to normal"
    bucket[b].state = HELD & bucket[b].flipped
    & (!FIX_HOLD_BOUND | bucket[b].hold_bound = 0)
    & forall h: HoldId do
        !hold[h].used | hold[h].owner != b | hold[h].len = 0
      endforall
  ==>
  begin
    for h: HoldId do
      if hold[h].used then
        if hold[h].owner = b then
          undefine hold[h];
          hold[h].used := false;
          hold[h].len := 0;
        endif;
      endif;
    endfor;
    bucket[b].state := NORMAL;
    bucket[b].flipped := false;
    undefine bucket[b].drain_left;
  end;
end;

procedure start_move(b: Bucket; t: Slice);
begin
  bucket[b].state := DRAINING;
  bucket[b].mask := true;
  bucket[b].target := t;
end;

-- firmware moves, rejected moves leave every state alone

ruleset b: Bucket; t: Slice do
  rule "firmware move"
    !quiesce & bucket[b].state = NORMAL & bucket[b].slice != t
    & (FIX_DR8 -> (slice[t].in_service & slice[bucket[b].slice].in_service))
    & (!FIX_DR8 -> slice[t].powered)
  ==>
  begin
    cover "firmware move beside another move" move_touches(t);
    start_move(b, t);
  end;
end;

-- sequencer

ruleset s: Slice do
  rule "power-down start"
    !quiesce & seq_state = SEQ_IDLE & slice[s].in_service & in_service_target(s)
    & (FIX_DR8 -> !move_touches(s))
  ==>
  begin
    for b: Bucket do
      if bucket[b].slice = s & bucket[b].state = NORMAL then
        start_move(b, other_slice(s));
      endif;
    endfor;
    slice[s].in_service := false;
    seq_state := SEQ_DOWN;
    seq_slice := s;
  end;

  rule "power-up start"
    !quiesce & seq_state = SEQ_IDLE & !slice[s].powered
  ==>
  begin
    slice[s].powered := true;
    slice[s].walk := WALK_INIT;
    seq_state := SEQ_INIT;
    seq_slice := s;
  end;
end;

rule "q-channel request"
  seq_state = SEQ_DOWN & slice_idle(seq_slice)
  & (FIX_DR8 -> forall b: Bucket do bucket[b].slice != seq_slice endforall)
  & (!FIX_DR8 -> forall b: Bucket do
       bucket[b].slice != seq_slice | bucket[b].state = NORMAL
     endforall)
==>
begin
  seq_state := SEQ_QREQ;
end;

rule "q-channel accept"
  seq_state = SEQ_QREQ
==>
begin
  for l: Line do
    if slice[seq_slice].copy[l].place != ABSENT then
      error "slice powered off while holding a line";
    endif;
  endfor;
  for b: Bucket do
    if bucket[b].slice = seq_slice then
      error "slice powered off while a bucket maps to it";
    endif;
  endfor;
  if !slice_idle(seq_slice) then
    error "slice powered off while busy";
  endif;
  slice[seq_slice].powered := false;
  seq_state := SEQ_IDLE;
  undefine seq_slice;
end;

rule "q-channel deny"
  seq_state = SEQ_QREQ
==>
begin
  cover "q-channel denied" true;
  seq_state := SEQ_RETURN;
end;

rule "tag initialization done"
  seq_state = SEQ_INIT & slice[seq_slice].walk = WALK_IDLE
==>
begin
  seq_state := SEQ_RETURN;
end;

-- home buckets come back one at a time
rule "return next bucket"
  seq_state = SEQ_RETURN
  & forall b: Bucket do !moving_to(b, seq_slice) endforall
==>
var started: boolean;
begin
  started := false;
  for b: Bucket do
    if !started & home_of(b) = seq_slice & bucket[b].slice != seq_slice
       & bucket[b].state = NORMAL then
      start_move(b, seq_slice);
      started := true;
    endif;
  endfor;
  if !started
     & forall b: Bucket do
         home_of(b) != seq_slice
         | (bucket[b].slice = seq_slice & bucket[b].state = NORMAL)
       endforall then
    slice[seq_slice].in_service := true;
    seq_state := SEQ_IDLE;
    undefine seq_slice;
  endif;
end;

-- invariants

invariant "single placement"
  forall l: Line do
    forall s: Slice do
      forall t: Slice do
        s = t | slice[s].copy[l].place = ABSENT
        | slice[t].copy[l].place = ABSENT
      endforall
    endforall
  endforall;

invariant "exact in-flight counters"
  forall b: Bucket do bucket[b].count = in_flight(b) endforall;

invariant "lines only in the slice of their bucket or its old slice"
  forall l: Line do
    forall s: Slice do
      slice[s].copy[l].place = ABSENT
      | bucket[bucket_of(l)].slice = s
    endforall
  endforall;

cover "walk unit holds back an indirect hit"
  exists s: Slice do
    slice[s].walk = WALK_RESERVE
    & exists p: Port do
        port[p].state = TO_SLICE & port[p].slice = s
        & slice[s].copy[port[p].line].place = IN_RESERVE
      endexists
  endexists;

cover "walk fence waits for a write-back"
  exists s: Slice do
    slice[s].walk = WALK_FENCE
    & exists i: WbbIndex do
        slice[s].wbb[i].valid & slice[s].wbb[i].fence
      endexists
  endexists;

cover "return held off by a request bound for the hold queue"
  exists b: Bucket do
    bucket[b].state = HELD & bucket[b].flipped & bucket[b].hold_bound > 0
    & forall h: HoldId do
        !hold[h].used | hold[h].owner != b | hold[h].len = 0
      endforall
  endexists;

cover "lookup waits for a flipped bucket"
  exists p: Port do port[p].state = LOOKUP_WAIT endexists;

cover "slice off while traffic runs"
  exists s: Slice do !slice[s].powered endexists
  & exists p: Port do port[p].state != IDLE endexists;

cover "home bucket returned after power-up"
  seq_state = SEQ_RETURN & slice[seq_slice].walk = WALK_IDLE
  & exists b: Bucket do
      bucket[b].state = HELD & bucket[b].flipped & bucket[b].slice = seq_slice
    endexists;

-- once stimulus stops, the moves in progress must finish and every
-- request must complete, so the only state without a successor is idle

function quiescent(): boolean;
begin
  return seq_state = SEQ_IDLE
    & forall p: Port do port[p].state = IDLE endforall
    & forall b: Bucket do bucket[b].state = NORMAL endforall
    & forall s: Slice do wbb_free(s) = WBB_ENTRIES endforall;
end;

rule "stimulus stops"
  !quiesce
==>
begin
  quiesce := true;
end;

cover "read hit of a draining line after the cleaning pass"
  exists s: Slice do
    slice[s].invalidate & slice[s].walk = WALK_NORMAL
    & exists p: Port do
        port[p].state = TO_SLICE & port[p].slice = s & port[p].op = READ
        & slice[s].copy[port[p].line].place = IN_NORMAL
        & bucket[bucket_of(port[p].line)].mask
      endexists
  endexists;

rule "idle"
  quiesce & quiescent()
==>
begin
end;
