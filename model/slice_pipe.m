-- one slice pipeline, cycle by cycle

const
  LINES: 3;
  WAYS: 2;
  WORDS: 2;
  MSHRS: 2;
  TARGETS: 2;
  WBB_ENTRIES: 2;
  REQUESTS: 2;
  DA_STAGES: 2;

  -- each fix can be turned off to reproduce its counterexample
  FIX_DR1: true;
  FIX_REPLAY_KEEP: true;
  FIX_DR2: true;
  FIX_DR3: true;
  FIX_DR4: true;
  FIX_ECC_LOCK: true;
  FIX_FILL_MASK: true;
  FIX_LOCK_GIVE_UP: true;

type
  Line: 0..LINES-1;
  Way: 0..WAYS-1;
  Word: 0..WORDS-1;
  MshrId: 0..MSHRS-1;
  TargetPos: 0..TARGETS-1;
  TargetCount: 0..TARGETS;
  WbbId: 0..WBB_ENTRIES-1;
  WbbCount: 0..WBB_ENTRIES;
  ReqId: 1..REQUESTS;
  ReqCount: 0..REQUESTS;
  ReplayPos: 0..REQUESTS-1;
  DaStage: 0..DA_STAGES-1;

  -- 0 is the reset memory image, a write stores its own id, and the
  -- largest value stands for dirty data present at the start
  Value: 0..REQUESTS+1;

  Opcode: enum { READ, PART_WRITE, FULL_WRITE };
  MshrState: enum { M_FREE, M_BACKGROUND, M_WAIT_MEM, M_FILL_READY,
                    M_FILL_PIPE, M_REPLAYING, M_WRITE_THROUGH };
  StageKind: enum { S_NONE, S_REQUEST, S_REPLAY, S_TARGET, S_FILL, S_WALK };
  DaKind: enum { DA_NONE, DA_READ, DA_WRITE, DA_FILL, DA_THROUGH, DA_WALK };
  WalkState: enum { WALK_OFF, WALK_PENDING, WALK_PIPE, WALK_FENCE, WALK_DONE };
  WalkDest: enum { KEEP, TO_WBB, TO_OVERFLOW };
  StartWay: enum { EMPTY, CLEAN, DIRTY, CLEAN_UE };

  Words: array [Word] of Value;

  Request: record
    id: ReqId;
    op: Opcode;
    line: Line;
    expect: Words;
    accepted: boolean;
  end;

  Tag: record
    valid: boolean;
    line: Line;
    dirty: boolean;
  end;

  Mshr: record
    state: MshrState;
    line: Line;
    install_at_alloc: boolean;
    fill: Words;
    count: TargetCount;
    target: array [TargetPos] of Request;
    pending: TargetCount;
  end;

  WbbEntry: record
    valid: boolean;
    line: Line;
    ready: boolean;
    strobe: array [Word] of boolean;
    data: Words;
    fence: boolean;
    from_mshr: boolean;
  end;

  ReplayEntry: record
    valid: boolean;
    in_pipe: boolean;
    req: Request;
  end;

  Stage: record
    kind: StageKind;
    req: Request;
    mshr: MshrId;
  end;

  DaCommand: record
    kind: DaKind;
    way: Way;
    req: Request;
    clean_before: boolean;
    victim: boolean;
    victim_line: Line;
    fill: Words;
    walk: array [Way] of WalkDest;
    walk_line: array [Way] of Line;
  end;

  Overflow: record
    valid: boolean;
    ready: boolean;
    line: Line;
    data: Words;
  end;

var
  tag: array [Way] of Tag;
  data: array [Way] of Words;
  ue: array [Way] of boolean;
  lru: Way;
  mshr: array [MshrId] of Mshr;
  wbb: array [WbbId] of WbbEntry;
  replay: array [ReplayPos] of ReplayEntry;
  stage: Stage;
  da: array [DaStage] of DaCommand;
  overflow: Overflow;
  mask: boolean;
  walk: WalkState;
  memory: array [Line] of Words;
  latest: array [Line] of Words;
  issued: ReqCount;
  -- a partition mask that allows way 0 only
  one_way: boolean;
  -- a way emptied by an ecc result stays locked until its write runs again
  rerun: array [Way] of boolean;
  rerun_line: array [Way] of Line;

-- lookups

function hit_way(l: Line): Way;
begin
  for w: Way do
    if tag[w].valid then
      if tag[w].line = l then
        return w;
      endif;
    endif;
  endfor;
  error "hit_way on a miss";
end;

function hits(l: Line): boolean;
begin
  return exists w: Way do tag[w].valid & tag[w].line = l endexists;
end;

function mshr_busy(m: MshrId): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].state != M_BACKGROUND;
end;

function has_mshr(l: Line): boolean;
begin
  return exists m: MshrId do mshr_busy(m) & mshr[m].line = l endexists;
end;

function mshr_of(l: Line): MshrId;
begin
  for m: MshrId do
    if mshr_busy(m) then
      if mshr[m].line = l then
        return m;
      endif;
    endif;
  endfor;
  error "mshr_of without an entry";
end;

function free_mshr(): boolean;
begin
  return exists m: MshrId do mshr[m].state = M_FREE endexists;
end;

function wbb_free(): WbbCount;
var n: WbbCount;
begin
  n := 0;
  for i: WbbId do
    if !wbb[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function in_wbb(l: Line): boolean;
begin
  return exists i: WbbId do wbb[i].valid & wbb[i].line = l endexists;
end;

-- an older request to the line waits in the replay table
function replay_older(l: Line; id: ReqId): boolean;
begin
  return exists r: ReplayPos do
    replay[r].valid & replay[r].req.line = l & replay[r].req.id < id
  endexists;
end;

-- a partial write to a clean line holds the line until its ecc result
function ecc_locked(l: Line): boolean;
begin
  return exists d: DaStage do
    da[d].kind = DA_WRITE & da[d].clean_before & da[d].req.line = l
    & da[d].req.op = PART_WRITE
  endexists;
end;

function mshr_locked(l: Line): boolean;
begin
  return exists m: MshrId do
    (mshr[m].state = M_REPLAYING | mshr[m].state = M_WRITE_THROUGH
     | mshr[m].state = M_FILL_PIPE)
    & mshr[m].line = l
  endexists;
end;

function replay_count(): ReqCount;
var n: ReqCount;
begin
  n := 0;
  for r: ReplayPos do
    if replay[r].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- table updates

procedure replay_insert(q: Request);
var placed: boolean;
var carry: ReplayEntry;
var next: ReplayEntry;
begin
  placed := false;
  carry.valid := true;
  carry.in_pipe := false;
  carry.req := q;
  for r: ReplayPos do
    if carry.valid then
      if !replay[r].valid then
        replay[r] := carry;
        undefine carry;
        carry.valid := false;
      elsif replay[r].req.id > carry.req.id then
        next := replay[r];
        replay[r] := carry;
        carry := next;
      endif;
    endif;
  endfor;
  if carry.valid then
    error "replay table overflow";
  endif;
end;

function replay_find(id: ReqId): ReplayPos;
begin
  for r: ReplayPos do
    if replay[r].valid then
      if replay[r].req.id = id then
        return r;
      endif;
    endif;
  endfor;
  error "replay entry not found";
end;

procedure replay_remove(k: ReplayPos);
begin
  for r: ReplayPos do
    if r >= k & r < REQUESTS - 1 then
      replay[r] := replay[r + 1];
    endif;
  endfor;
  undefine replay[REQUESTS - 1];
  replay[REQUESTS - 1].valid := false;
end;

function wbb_reserve(l: Line; ready: boolean; s0: boolean; s1: boolean;
                     d: Words; from_mshr: boolean): WbbId;
begin
  for i: WbbId do
    if !wbb[i].valid then
      wbb[i].valid := true;
      wbb[i].line := l;
      wbb[i].ready := ready;
      wbb[i].strobe[0] := s0;
      wbb[i].strobe[1] := s1;
      if ready then
        wbb[i].data := d;
      endif;
      wbb[i].fence := false;
      wbb[i].from_mshr := from_mshr;
      return i;
    endif;
  endfor;
  error "write-back buffer overflow";
end;

procedure wbb_fill(l: Line; d: Words);
var done: boolean;
begin
  done := false;
  for i: WbbId do
    if !done & wbb[i].valid then
      if wbb[i].line = l & !wbb[i].ready then
        for w: Word do
          if wbb[i].strobe[w] then
            wbb[i].data[w] := d[w];
          endif;
        endfor;
        wbb[i].ready := true;
        done := true;
      endif;
    endif;
  endfor;
  if !done then
    error "data for a write-back entry that was not reserved";
  endif;
end;

procedure wbb_remove(k: WbbId);
begin
  for i: WbbId do
    if i >= k & i < WBB_ENTRIES - 1 then
      wbb[i] := wbb[i + 1];
    endif;
  endfor;
  undefine wbb[WBB_ENTRIES - 1];
  wbb[WBB_ENTRIES - 1].valid := false;
end;

procedure free_entry(m: MshrId);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

procedure da_push(c: DaCommand);
begin
  if da[0].kind != DA_NONE then
    error "two data array commands in one cycle";
  endif;
  da[0] := c;
end;

procedure apply(q: Request; var d: Words);
begin
  if q.op = PART_WRITE then
    d[0] := q.id;
  elsif q.op = FULL_WRITE then
    d[0] := q.id;
    d[1] := q.id;
  endif;
end;

-- the ordering point: a read takes its expected data, a write becomes the
-- latest one; a write replayed after its ecc result was accepted already
procedure accept(var q: Request);
begin
  if q.op = READ then
    q.expect := latest[q.line];
  elsif !q.accepted then
    apply(q, latest[q.line]);
    q.accepted := true;
  endif;
end;

procedure check_read(q: Request; d: Words);
begin
  if q.op = READ & d != q.expect then
    error "read returned data other than the latest accepted write";
  endif;
end;

-- victim choice among the allowed ways that no lock holds: lowest invalid
-- way, else the lru way, else the other one
function allowed(w: Way): boolean;
begin
  return !one_way | w = 0;
end;

function way_locked(w: Way): boolean;
begin
  return rerun[w] | (tag[w].valid & ecc_locked(tag[w].line));
end;

function victim_exists(): boolean;
begin
  return exists w: Way do allowed(w) & !way_locked(w) endexists;
end;

-- every allowed way is locked, and one of the locks still waits for its
-- ecc result, which ends it without help
function victim_waits(): boolean;
begin
  return !victim_exists()
    & (!FIX_LOCK_GIVE_UP
       | exists w: Way do allowed(w) & !rerun[w] & way_locked(w) endexists);
end;

function victim_way(): Way;
begin
  for w: Way do
    if allowed(w) & !way_locked(w) & !tag[w].valid then
      return w;
    endif;
  endfor;
  if allowed(lru) & !way_locked(lru) then
    return lru;
  endif;
  for w: Way do
    if allowed(w) & !way_locked(w) then
      return w;
    endif;
  endfor;
  error "victim_way without an unlocked allowed way";
end;

procedure rerun_done(l: Line);
begin
  for w: Way do
    if rerun[w] then
      if rerun_line[w] = l then
        rerun[w] := false;
        undefine rerun_line[w];
      endif;
    endif;
  endfor;
end;

function victim_needs_wbb(): boolean;
var v: Way;
begin
  if !victim_exists() then
    return false;
  endif;
  v := victim_way();
  return tag[v].valid & tag[v].dirty;
end;

procedure touch(w: Way);
begin
  lru := (w + 1) % WAYS;
end;

-- install with the data write and the victim read in one array command
procedure install(l: Line; dirty: boolean; d: Words);
var v: Way;
var c: DaCommand;
var unused: WbbId;
begin
  v := victim_way();
  undefine c;
  c.kind := DA_FILL;
  c.way := v;
  c.fill := d;
  c.victim := tag[v].valid & tag[v].dirty;
  if c.victim then
    c.victim_line := tag[v].line;
    unused := wbb_reserve(tag[v].line, false, true, true, d, false);
  endif;
  tag[v].valid := true;
  tag[v].line := l;
  tag[v].dirty := dirty;
  touch(v);
  da_push(c);
end;

-- hit processing, shared by new requests, replays and miss-entry targets;
-- returns false when the request must replay
function do_hit(var q: Request): boolean;
var w: Way;
var c: DaCommand;
var unused: WbbId;
begin
  w := hit_way(q.line);
  undefine c;
  c.way := w;
  if q.op = READ then
    accept(q);
    c.kind := DA_READ;
    c.req := q;
    touch(w);
    da_push(c);
    return true;
  endif;
  if mask then
    -- a draining write merges, goes through and invalidates the line
    if wbb_free() = 0 then
      return false;
    endif;
    accept(q);
    c.kind := DA_THROUGH;
    c.req := q;
    c.clean_before := !tag[w].dirty;
    unused := wbb_reserve(q.line, false,
                          tag[w].dirty | q.op != READ,
                          tag[w].dirty | q.op = FULL_WRITE,
                          latest[q.line], false);
    undefine tag[w];
    tag[w].valid := false;
    da_push(c);
    return true;
  endif;
  accept(q);
  c.kind := DA_WRITE;
  c.req := q;
  c.clean_before := !tag[w].dirty;
  tag[w].dirty := true;
  touch(w);
  da_push(c);
  return true;
end;

-- new requests and replays; returns false when the request must replay
function do_request(var q: Request; from_replay: boolean): boolean;
var l: Line;
var m: MshrId;
var unused: WbbId;
var d: Words;
begin
  l := q.line;
  if FIX_DR1 & (!from_replay | FIX_REPLAY_KEEP) & replay_older(l, q.id) then
    return false;
  endif;
  if FIX_ECC_LOCK & ecc_locked(l) then
    cover "younger request held by the ecc lock" q.op != READ;
    return false;
  endif;
  if has_mshr(l) then
    m := mshr_of(l);
    if (mshr[m].state = M_WAIT_MEM | mshr[m].state = M_FILL_READY)
       & mshr[m].count < TARGETS then
      accept(q);
      mshr[m].target[mshr[m].count] := q;
      mshr[m].count := mshr[m].count + 1;
      return true;
    endif;
    return false;
  endif;
  if hits(l) then
    return do_hit(q);
  endif;
  if q.op = FULL_WRITE then
    if mask then
      if wbb_free() = 0 then
        return false;
      endif;
      accept(q);
      d[0] := q.id;
      d[1] := q.id;
      unused := wbb_reserve(l, true, true, true, d, false);
      return true;
    endif;
    if !victim_exists() then
      cover "full write waits for a locked victim" true;
      return false;
    endif;
    if victim_needs_wbb() & wbb_free() = 0 then
      return false;
    endif;
    accept(q);
    d[0] := q.id;
    d[1] := q.id;
    install(l, true, d);
    return true;
  endif;
  -- a fetching miss waits while its line sits in the write-back buffer
  if FIX_DR2 & in_wbb(l) then
    cover "fetch waits behind a write-back" true;
    return false;
  endif;
  if !free_mshr() then
    cover "request replays for want of a miss entry" true;
    return false;
  endif;
  for n: MshrId do
    if mshr[n].state = M_FREE then
      accept(q);
      mshr[n].state := M_WAIT_MEM;
      mshr[n].line := l;
      if !FIX_FILL_MASK then
        mshr[n].install_at_alloc := !mask;
      endif;
      mshr[n].count := 1;
      mshr[n].target[0] := q;
      mshr[n].pending := 0;
      return true;
    endif;
  endfor;
  error "no free miss entry after the check";
end;

function fill_installs(m: MshrId): boolean;
begin
  return (FIX_FILL_MASK & !mask) | (!FIX_FILL_MASK & mshr[m].install_at_alloc);
end;

-- fill at stage 4; returns false when it must replay
function do_fill(m: MshrId): boolean;
var l: Line;
var q: Request;
var buffer: Words;
var wrote: boolean;
var installs: boolean;
var unused: WbbId;
begin
  l := mshr[m].line;
  buffer := mshr[m].fill;
  installs := fill_installs(m);
  if installs & !victim_exists() then
    if victim_waits() then
      return false;
    endif;
    -- the lock waits for a write that needs a miss entry, so give up
    cover "fill gives up on a locked victim" true;
    installs := false;
  endif;
  if installs then
    if victim_needs_wbb() & wbb_free() = 0 then
      return false;
    endif;
    q := mshr[m].target[0];
    check_read(q, buffer);
    apply(q, buffer);
    install(l, q.op != READ, buffer);
    for t: TargetPos do
      if t < TARGETS - 1 then
        mshr[m].target[t] := mshr[m].target[t + 1];
      endif;
    endfor;
    undefine mshr[m].target[TARGETS - 1];
    mshr[m].count := mshr[m].count - 1;
    if mshr[m].count = 0 then
      free_entry(m);
    else
      mshr[m].state := M_REPLAYING;
      mshr[m].pending := 0;
    endif;
    return true;
  endif;

  -- no install: targets are answered from the fill buffer in order
  wrote := exists t: TargetPos do
    t < mshr[m].count & mshr[m].target[t].op != READ
  endexists;
  cover "non-installing fill with merged targets" mshr[m].count = TARGETS;
  cover "fill meets the mask after the walker passed"
    walk = WALK_FENCE | walk = WALK_DONE;
  if FIX_DR3 then
    if wrote & wbb_free() = 0 then
      return false;
    endif;
    for t: TargetPos do
      if t < mshr[m].count then
        check_read(mshr[m].target[t], buffer);
        apply(mshr[m].target[t], buffer);
      endif;
    endfor;
    if wrote then
      unused := wbb_reserve(l, true, true, true, buffer, true);
      undefine mshr[m];
      mshr[m].state := M_WRITE_THROUGH;
      mshr[m].line := l;
    else
      free_entry(m);
    endif;
    return true;
  endif;

  -- without the fix the first target is answered and the rest replay
  q := mshr[m].target[0];
  if q.op != READ & wbb_free() = 0 then
    return false;
  endif;
  check_read(q, buffer);
  apply(q, buffer);
  if q.op != READ then
    unused := wbb_reserve(l, true, true, true, buffer, false);
  endif;
  for t: TargetPos do
    if t < TARGETS - 1 then
      mshr[m].target[t] := mshr[m].target[t + 1];
    endif;
  endfor;
  undefine mshr[m].target[TARGETS - 1];
  mshr[m].count := mshr[m].count - 1;
  if mshr[m].count = 0 then
    free_entry(m);
  else
    mshr[m].state := M_REPLAYING;
    mshr[m].pending := 0;
  endif;
  return true;
end;

-- walker slot over the whole set
function do_walk(): boolean;
var c: DaCommand;
var dirty: WbbCount;
var room: WbbCount;
var unused: WbbId;
var d: Words;
begin
  if exists w: Way do
       rerun[w]
       | (tag[w].valid & (mshr_locked(tag[w].line) | ecc_locked(tag[w].line)))
     endexists then
    return false;
  endif;
  dirty := 0;
  for w: Way do
    if tag[w].valid & tag[w].dirty then
      dirty := dirty + 1;
    endif;
  endfor;
  room := wbb_free();
  if FIX_DR4 & room < dirty then
    cover "walker slot waits for write-back space" true;
    return false;
  endif;
  if !FIX_DR4 & dirty > room + 1 then
    return false;
  endif;
  if !FIX_DR4 & dirty > room & overflow.valid then
    return false;
  endif;
  undefine c;
  c.kind := DA_WALK;
  for w: Way do
    c.walk[w] := KEEP;
    if tag[w].valid & tag[w].dirty then
      c.walk_line[w] := tag[w].line;
      if room > 0 then
        c.walk[w] := TO_WBB;
        unused := wbb_reserve(tag[w].line, false, true, true, d, false);
        room := room - 1;
      else
        -- held outside every hazard check
        c.walk[w] := TO_OVERFLOW;
        overflow.valid := true;
        overflow.ready := false;
        overflow.line := tag[w].line;
      endif;
    endif;
    undefine tag[w];
    tag[w].valid := false;
  endfor;
  for i: WbbId do
    if wbb[i].valid then
      wbb[i].fence := true;
    endif;
  endfor;
  da_push(c);
  return true;
end;

-- data array command at the end of its latency
procedure da_execute(c: DaCommand);
var w: Way;
var q: Request;
begin
  if c.kind != DA_WALK then
    w := c.way;
  endif;
  if c.kind = DA_READ then
    if !ue[w] then
      check_read(c.req, data[w]);
    endif;
  elsif c.kind = DA_WRITE then
    q := c.req;
    if q.op = PART_WRITE & ue[w] & c.clean_before then
      -- memory holds a good copy, so drop the line and replay as a miss
      if tag[w].valid then
        if tag[w].line = q.line then
          undefine tag[w];
          tag[w].valid := false;
          rerun[w] := true;
          rerun_line[w] := q.line;
        endif;
      endif;
      cover "ecc replay with a younger request waiting" replay_count() > 0;
      replay_insert(q);
    else
      apply(q, data[w]);
      if q.op = FULL_WRITE then
        ue[w] := false;
      endif;
    endif;
  elsif c.kind = DA_FILL then
    if c.victim then
      wbb_fill(c.victim_line, data[w]);
    endif;
    data[w] := c.fill;
    ue[w] := false;
  elsif c.kind = DA_THROUGH then
    apply(c.req, data[w]);
    wbb_fill(c.req.line, data[w]);
  elsif c.kind = DA_WALK then
    for v: Way do
      if c.walk[v] = TO_WBB then
        wbb_fill(c.walk_line[v], data[v]);
      elsif c.walk[v] = TO_OVERFLOW then
        overflow.data := data[v];
        overflow.ready := true;
      endif;
    endfor;
  endif;
end;

-- stage 4 of the operation loaded in the previous cycle
procedure stage_execute();
var k: ReplayPos;
var q: Request;
var m: MshrId;
var done: boolean;
begin
  if stage.kind = S_REQUEST then
    q := stage.req;
    if !do_request(q, false) then
      replay_insert(q);
    endif;
  elsif stage.kind = S_REPLAY then
    -- the entry stays visible to younger requests until this point
    q := stage.req;
    if FIX_REPLAY_KEEP then
      k := replay_find(q.id);
      if do_request(q, true) then
        replay_remove(k);
        if q.accepted then
          rerun_done(q.line);
        endif;
      else
        replay[k].in_pipe := false;
      endif;
    elsif !do_request(q, true) then
      replay_insert(q);
    elsif q.accepted then
      rerun_done(q.line);
    endif;
  elsif stage.kind = S_FILL then
    m := stage.mshr;
    if !do_fill(m) then
      mshr[m].state := M_FILL_READY;
    endif;
  elsif stage.kind = S_TARGET then
    m := stage.mshr;
    q := stage.req;
    if !hits(q.line) then
      -- only reachable without the non-installing fill fix, and the entry
      -- then keeps its line locked for a target that never completes
      if !do_request(q, false) then
        replay_insert(q);
      endif;
      mshr[m].pending := mshr[m].pending - 1;
      return;
    endif;
    done := do_hit(q);
    mshr[m].pending := mshr[m].pending - 1;
    if done then
      if mshr[m].count = 0 & mshr[m].pending = 0 then
        free_entry(m);
      endif;
    else
      for t: TargetPos do
        if TARGETS - 1 - t > 0 then
          mshr[m].target[TARGETS - 1 - t] := mshr[m].target[TARGETS - 2 - t];
        endif;
      endfor;
      mshr[m].target[0] := q;
      mshr[m].count := mshr[m].count + 1;
    endif;
  elsif stage.kind = S_WALK then
    if do_walk() then
      walk := WALK_FENCE;
    else
      walk := WALK_PENDING;
    endif;
  endif;
end;

procedure clock_front();
var c: DaCommand;
begin
  c := da[DA_STAGES - 1];
  for d: DaStage do
    if DA_STAGES - 1 - d > 0 then
      da[DA_STAGES - 1 - d] := da[DA_STAGES - 2 - d];
    endif;
  endfor;
  undefine da[0];
  da[0].kind := DA_NONE;
  if c.kind != DA_NONE then
    da_execute(c);
  endif;
  stage_execute();
  undefine stage;
  stage.kind := S_NONE;
end;

-- the miss file has the highest arbitration priority
-- a fill whose install waits for a lock stays in its entry until the lock
-- changes
function fill_presented(m: MshrId): boolean;
begin
  return mshr[m].state = M_FILL_READY
    & !(fill_installs(m) & victim_waits());
end;

function mshr_source(): boolean;
begin
  return exists m: MshrId do
    fill_presented(m)
    | (mshr[m].state = M_REPLAYING & mshr[m].count > 0 & mshr[m].pending = 0)
  endexists;
end;

function replay_eligible(r: ReplayPos): boolean;
begin
  if !replay[r].valid then
    return false;
  endif;
  if replay[r].in_pipe then
    return false;
  endif;
  if !FIX_DR1 then
    return true;
  endif;
  return forall k: ReplayPos do
    k >= r | !replay[k].valid | replay[k].req.line != replay[r].req.line
  endforall;
end;

function busy(): boolean;
begin
  return stage.kind != S_NONE
    | exists d: DaStage do da[d].kind != DA_NONE endexists
    | exists m: MshrId do mshr[m].state != M_FREE endexists
    | wbb_free() < WBB_ENTRIES | replay_count() > 0 | overflow.valid
    | walk = WALK_PENDING | walk = WALK_PIPE | walk = WALK_FENCE
    | exists w: Way do rerun[w] endexists;
end;

-- start states: way 0 may hold line 0 and way 1 line 1, clean, dirty or
-- clean with an uncorrectable word 1; line 2 may wait in the write-back
-- buffer; up to two miss entries may serve lines outside the model; every
-- install may be limited to way 0

ruleset s0: StartWay; s1: StartWay; held: boolean; background: 0..MSHRS;
        narrow: boolean do
  startstate
  var s1_used: StartWay;
  var held_used: boolean;
  begin
    for l: Line do
      for w: Word do
        memory[l][w] := 0;
        latest[l][w] := 0;
      endfor;
    endfor;
    for w: Way do
      undefine tag[w];
      tag[w].valid := false;
      ue[w] := false;
      for x: Word do
        data[w][x] := 0;
      endfor;
    endfor;
    -- the one-way mask starts with way 1 empty and nothing written back,
    -- which keeps the state count down
    if narrow then
      s1_used := EMPTY;
      held_used := false;
    else
      s1_used := s1;
      held_used := held;
    endif;
    for w: Way do
      if (w = 0 & s0 != EMPTY) | (w = 1 & s1_used != EMPTY) then
        tag[w].valid := true;
        tag[w].line := w;
        tag[w].dirty := (w = 0 & s0 = DIRTY) | (w = 1 & s1_used = DIRTY);
        ue[w] := (w = 0 & s0 = CLEAN_UE) | (w = 1 & s1_used = CLEAN_UE);
        if tag[w].dirty then
          for x: Word do
            data[w][x] := REQUESTS + 1;
            latest[w][x] := REQUESTS + 1;
          endfor;
        endif;
      endif;
    endfor;
    lru := 0;
    one_way := narrow;
    for w: Way do
      rerun[w] := false;
      undefine rerun_line[w];
    endfor;
    for m: MshrId do
      undefine mshr[m];
      if m < background then
        mshr[m].state := M_BACKGROUND;
      else
        mshr[m].state := M_FREE;
      endif;
    endfor;
    for i: WbbId do
      undefine wbb[i];
      wbb[i].valid := false;
    endfor;
    if held_used then
      wbb[0].valid := true;
      wbb[0].line := 2;
      wbb[0].ready := true;
      wbb[0].fence := false;
      wbb[0].from_mshr := false;
      for x: Word do
        wbb[0].strobe[x] := true;
        wbb[0].data[x] := REQUESTS + 1;
        latest[2][x] := REQUESTS + 1;
      endfor;
    endif;
    for r: ReplayPos do
      undefine replay[r];
      replay[r].valid := false;
    endfor;
    undefine stage;
    stage.kind := S_NONE;
    for d: DaStage do
      undefine da[d];
      da[d].kind := DA_NONE;
    endfor;
    undefine overflow;
    overflow.valid := false;
    mask := false;
    walk := WALK_OFF;
    issued := 0;
  end;
end;

-- clock: the data array and stage 4 act, then arbitration loads stage 4

rule "cycle, miss file"
  mshr_source()
==>
var m: MshrId;
var found: boolean;
var next: Stage;
begin
  found := false;
  undefine next;
  for n: MshrId do
    if !found & fill_presented(n) then
      found := true;
      next.kind := S_FILL;
      next.mshr := n;
      mshr[n].state := M_FILL_PIPE;
    endif;
  endfor;
  for n: MshrId do
    if !found & mshr[n].state = M_REPLAYING & mshr[n].count > 0
       & mshr[n].pending = 0 then
      found := true;
      next.kind := S_TARGET;
      next.mshr := n;
      next.req := mshr[n].target[0];
      for t: TargetPos do
        if t < TARGETS - 1 then
          mshr[n].target[t] := mshr[n].target[t + 1];
        endif;
      endfor;
      undefine mshr[n].target[TARGETS - 1];
      mshr[n].count := mshr[n].count - 1;
      mshr[n].pending := mshr[n].pending + 1;
    endif;
  endfor;
  clock_front();
  stage := next;
end;

ruleset r: ReplayPos do
  rule "cycle, replay"
    !mshr_source() & replay_eligible(r)
  ==>
  var next: Stage;
  begin
    undefine next;
    next.kind := S_REPLAY;
    next.req := replay[r].req;
    if FIX_REPLAY_KEEP then
      replay[r].in_pipe := true;
    else
      replay_remove(r);
    endif;
    clock_front();
    stage := next;
  end;
end;

rule "cycle, walker slot"
  !mshr_source() & walk = WALK_PENDING
==>
begin
  walk := WALK_PIPE;
  clock_front();
  undefine stage;
  stage.kind := S_WALK;
end;

ruleset o: Opcode; l: Line do
  rule "cycle, new request"
    !mshr_source() & issued < REQUESTS
  ==>
  var next: Stage;
  begin
    issued := issued + 1;
    undefine next;
    next.kind := S_REQUEST;
    next.req.id := issued;
    next.req.op := o;
    next.req.line := l;
    next.req.accepted := false;
    clock_front();
    stage := next;
  end;
end;

rule "cycle, nothing new"
  busy()
==>
begin
  clock_front();
end;

-- memory port, background misses and the drain

-- With the one-way mask a background miss is a line of this set outside the
-- model, which needs way 0 like any fill. It reads its victim at once, so it
-- waits for an idle data array, and the way then counts as empty.
function background_may_fill(): boolean;
var v: Way;
begin
  if !one_way | mask then
    return true;
  endif;
  if victim_waits() then
    return false;
  endif;
  if !victim_exists() then
    return true;
  endif;
  v := victim_way();
  if !tag[v].valid then
    return true;
  endif;
  if mshr_locked(tag[v].line) then
    return false;
  endif;
  if exists d: DaStage do da[d].kind != DA_NONE endexists then
    return false;
  endif;
  return !tag[v].dirty | wbb_free() > 0;
end;

procedure background_install();
var v: Way;
var unused: WbbId;
begin
  v := victim_way();
  if tag[v].valid & tag[v].dirty then
    unused := wbb_reserve(tag[v].line, true, true, true, data[v], false);
  endif;
  undefine tag[v];
  tag[v].valid := false;
  ue[v] := false;
  touch(v);
end;

ruleset k: WbbId do
  rule "memory port takes write"
    wbb[k].valid & wbb[k].ready
    & forall j: WbbId do
        j >= k | !wbb[j].valid | wbb[j].line != wbb[k].line
      endforall
  ==>
  var l: Line;
  begin
    l := wbb[k].line;
    for w: Word do
      if wbb[k].strobe[w] then
        memory[l][w] := wbb[k].data[w];
      endif;
    endfor;
    if wbb[k].from_mshr then
      for m: MshrId do
        if mshr[m].state = M_WRITE_THROUGH then
          if mshr[m].line = l then
            free_entry(m);
          endif;
        endif;
      endfor;
    endif;
    wbb_remove(k);
  end;
end;

ruleset m: MshrId do
  rule "memory read returns"
    mshr[m].state = M_WAIT_MEM
  ==>
  begin
    mshr[m].fill := memory[mshr[m].line];
    mshr[m].state := M_FILL_READY;
  end;

  rule "background miss completes"
    mshr[m].state = M_BACKGROUND & background_may_fill()
  ==>
  begin
    if one_way & !mask & victim_exists() then
      background_install();
    endif;
    free_entry(m);
  end;
end;

rule "overflow drains"
  overflow.valid & overflow.ready & wbb_free() > 0
==>
var unused: WbbId;
begin
  unused := wbb_reserve(overflow.line, true, true, true, overflow.data, false);
  undefine overflow;
  overflow.valid := false;
end;

rule "walk fence clears"
  walk = WALK_FENCE & !overflow.valid
  & forall i: WbbId do !wbb[i].valid | !wbb[i].fence endforall
==>
begin
  walk := WALK_DONE;
end;

-- the one-way start states leave the drain out, because a drain frees every
-- fill from its victim and would hide a hang of the lock
rule "drain starts"
  !mask & !one_way
==>
begin
  mask := true;
  walk := WALK_PENDING;
end;

-- properties

invariant "no line installed behind the walker"
  (walk = WALK_FENCE | walk = WALK_DONE)
  -> forall w: Way do !tag[w].valid endforall;

invariant "final image holds every accepted write"
  busy()
  | forall l: Line do
      forall x: Word do
        latest[l][x]
        = (exists w: Way do
             tag[w].valid & tag[w].line = l & !(ue[w] & x = 1)
           endexists
           ? data[hit_way(l)][x] : memory[l][x])
      endforall
    endforall;

liveness "every request completes"
  issued = REQUESTS & !busy();
