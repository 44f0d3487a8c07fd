-- one hot line of a draining bucket beside the power-down walk, cycle by cycle

const
  REQUESTS: 4;
  TARGETS: 2;
  WORDS: 2;
  WBB_ENTRIES: 2;
  WALK_SLOTS: 2;
  SLOT_NEED: 2;

  -- each fix can be turned off to reproduce its counterexample
  FIX_DR13: true;
  FIX_DR28: true;
  FIX_DP4: true;

type
  ReqId: 1..REQUESTS;
  ReqCount: 0..REQUESTS;
  -- a waiter for a write-back entry: 0 is the miss entry, the others are requests
  WaiterId: 0..REQUESTS;
  TargetPos: 0..TARGETS-1;
  TargetCount: 0..TARGETS;
  Word: 0..WORDS-1;
  WbbId: 0..WBB_ENTRIES-1;
  WbbCount: 0..WBB_ENTRIES;
  SlotCount: 0..WALK_SLOTS;

  -- 0 is the memory image at the start, a write stores its own id
  Value: 0..REQUESTS;
  Words: array [Word] of Value;

  Opcode: enum { READ, PART_WRITE, FULL_WRITE };
  ReqState: enum { R_NEW, R_WAIT, R_TARGET, R_DONE };
  MshrState: enum { M_FREE, M_WAIT_MEM, M_FILL_READY, M_ROUNDS, M_WRITE_THROUGH };
  WbbState: enum { E_FREE, E_TO_WALKER, E_TO_WAITER, E_LINE, E_OTHER };
  WalkState: enum { WALK_SLOT, WALK_COLLECT, WALK_DONE };

  Request: record
    state: ReqState;
    op: Opcode;
    expect: Words;
    -- replays for want of a write-back entry
    wants: boolean;
    -- waited in the replay table when the fill of its line passed stage 4
    at_fill: boolean;
    -- reached stage 4 while the miss entry of its line answered its rounds
    met_rounds: boolean;
  end;

  Mshr: record
    state: MshrState;
    count: TargetCount;
    target: array [TargetPos] of ReqId;
    buffer: Words;
    wrote: boolean;
    wants: boolean;
  end;

  WbbEntry: record
    state: WbbState;
    waiter: WaiterId;
    data: Words;
  end;

var
  req: array [ReqId] of Request;
  issued: ReqCount;
  mshr: Mshr;
  wbb: array [WbbId] of WbbEntry;
  walk: WalkState;
  slots_left: SlotCount;
  collected: WbbCount;
  last_to_walker: boolean;
  -- freed entries taken by the walker in a row while a waiter waits
  walker_streak: 0..1;
  memory: Words;
  latest: Words;

procedure mshr_free();
begin
  undefine mshr;
  mshr.state := M_FREE;
  mshr.wants := false;
end;

-- write-back buffer

function wbb_count(s: WbbState): WbbCount;
var n: WbbCount;
begin
  n := 0;
  for i: WbbId do
    if wbb[i].state = s then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function line_in_wbb(): boolean;
begin
  return wbb_count(E_LINE) > 0;
end;

function reserved_for(w: WaiterId): boolean;
begin
  return exists i: WbbId do
    wbb[i].state = E_TO_WAITER & wbb[i].waiter = w
  endexists;
end;

function waiting(w: WaiterId): boolean;
begin
  if w = 0 then
    return mshr.wants;
  endif;
  return req[w].state = R_WAIT & req[w].wants;
end;

-- a waiter that has no entry kept for it yet
function unserved(w: WaiterId): boolean;
begin
  return waiting(w) & !reserved_for(w);
end;

-- a waiter takes the entry kept for it, or a free one when no older waiter
-- still needs one
function entry_for(w: WaiterId): boolean;
begin
  if reserved_for(w) then
    return true;
  endif;
  if FIX_DR13 & exists k: WaiterId do k < w & unserved(k) endexists then
    return false;
  endif;
  return wbb_count(E_FREE) > 0;
end;

procedure wbb_take(w: WaiterId; d: Words);
var done: boolean;
begin
  done := false;
  for i: WbbId do
    if !done & wbb[i].state = E_TO_WAITER then
      if wbb[i].waiter = w then
        wbb[i].state := E_LINE;
        undefine wbb[i].waiter;
        wbb[i].data := d;
        done := true;
      endif;
    endif;
  endfor;
  for i: WbbId do
    if !done & wbb[i].state = E_FREE then
      wbb[i].state := E_LINE;
      wbb[i].data := d;
      done := true;
    endif;
  endfor;
  if !done then
    error "write-through without a write-back entry";
  endif;
  walker_streak := 0;
end;

function any_waiter(): boolean;
begin
  return exists w: WaiterId do unserved(w) endexists;
end;

function oldest_waiter(): WaiterId;
begin
  for w: WaiterId do
    if unserved(w) then
      return w;
    endif;
  endfor;
  error "no waiter";
end;

-- a freed entry goes to the waiting walker slot or to the oldest waiter
procedure grant_to_walker(i: WbbId);
begin
  wbb[i].state := E_TO_WALKER;
  collected := collected + 1;
  last_to_walker := true;
  if any_waiter() then
    if walker_streak = 1 then
      error "the walker took two freed entries in a row while a request waited for one";
    endif;
    walker_streak := 1;
  endif;
end;

procedure grant_to_waiter(i: WbbId);
var w: WaiterId;
begin
  w := oldest_waiter();
  wbb[i].state := E_TO_WAITER;
  wbb[i].waiter := w;
  last_to_walker := false;
  walker_streak := 0;
end;

procedure wbb_freed(i: WbbId);
begin
  undefine wbb[i];
  wbb[i].state := E_FREE;
  if !any_waiter() then
    walker_streak := 0;
  endif;
  if walk = WALK_COLLECT & collected < SLOT_NEED then
    if FIX_DR13 & any_waiter() & last_to_walker then
      grant_to_waiter(i);
    else
      grant_to_walker(i);
    endif;
  elsif FIX_DR13 & any_waiter() then
    grant_to_waiter(i);
  endif;
end;

-- a waiter served another way passes its kept entry on
procedure release_for(w: WaiterId);
begin
  for i: WbbId do
    if wbb[i].state = E_TO_WAITER then
      if wbb[i].waiter = w then
        wbb_freed(i);
      endif;
    endif;
  endfor;
end;

-- requests

procedure replay(r: ReqId; for_wbb: boolean);
begin
  req[r].state := R_WAIT;
  if for_wbb then
    req[r].wants := true;
  endif;
end;

procedure done(r: ReqId);
begin
  req[r].state := R_DONE;
  undefine req[r].op;
  undefine req[r].expect;
  req[r].wants := false;
  req[r].at_fill := false;
  req[r].met_rounds := false;
end;

procedure apply(r: ReqId; var d: Words);
begin
  if req[r].op = PART_WRITE then
    d[0] := r;
  elsif req[r].op = FULL_WRITE then
    d[0] := r;
    d[1] := r;
  endif;
end;

-- the ordering point: a read takes its expected data, a write becomes the
-- latest one
procedure accept(r: ReqId);
begin
  if req[r].op = READ then
    req[r].expect := latest;
  else
    apply(r, latest);
  endif;
end;

procedure join(r: ReqId);
begin
  accept(r);
  mshr.target[mshr.count] := r;
  mshr.count := mshr.count + 1;
  req[r].state := R_TARGET;
  if req[r].wants then
    req[r].wants := false;
    release_for(r);
  endif;
end;

function round_has_read(): boolean;
begin
  return exists t: TargetPos do
    t < mshr.count & req[mshr.target[t]].op = READ
  endexists;
end;

-- a write cannot join behind a read of the same round
function may_join_round(r: ReqId): boolean;
begin
  return req[r].at_fill & mshr.count < TARGETS
    & (req[r].op = READ | !round_has_read());
end;

function older_waits(r: ReqId): boolean;
begin
  return exists k: ReqId do k < r & req[k].state = R_WAIT endexists;
end;

-- stage 4 for a new or replayed request
procedure do_request(r: ReqId);
var d: Words;
begin
  if older_waits(r) then
    replay(r, false);
    return;
  endif;
  if mshr.state = M_WAIT_MEM | mshr.state = M_FILL_READY then
    if mshr.count < TARGETS then
      join(r);
    else
      replay(r, false);
    endif;
    return;
  endif;
  if mshr.state = M_ROUNDS then
    req[r].met_rounds := true;
    -- a request that reaches the answering entry waits for its next round
    if FIX_DP4 & !req[r].at_fill then
      cover "request arriving after the fill joins a later round" true;
      req[r].at_fill := true;
    endif;
    if FIX_DR28 & may_join_round(r) then
      join(r);
    else
      replay(r, false);
    endif;
    return;
  endif;
  if mshr.state = M_WRITE_THROUGH then
    replay(r, false);
    return;
  endif;
  -- the bucket drains, so a full write goes through, merging into a waiting
  -- write-through of its line, and a fetch does not install
  if req[r].op = FULL_WRITE & line_in_wbb() then
    accept(r);
    for i: WbbId do
      if wbb[i].state = E_LINE then
        apply(r, wbb[i].data);
      endif;
    endfor;
    if req[r].wants then
      req[r].wants := false;
      release_for(r);
    endif;
    done(r);
    return;
  endif;
  if req[r].op = FULL_WRITE then
    if !entry_for(r) then
      cover "draining write waits for a write-back entry" walk = WALK_COLLECT;
      replay(r, true);
      return;
    endif;
    accept(r);
    d[0] := r;
    d[1] := r;
    wbb_take(r, d);
    done(r);
    return;
  endif;
  if line_in_wbb() then
    replay(r, false);
    return;
  endif;
  if req[r].met_rounds then
    error "a request that met the rounds of its line's miss entry fetched the line again";
  endif;
  undefine mshr;
  mshr.state := M_WAIT_MEM;
  mshr.count := 0;
  mshr.wrote := false;
  mshr.wants := false;
  join(r);
end;

-- the miss entry answers its targets from the buffer
function eligible_waits(): boolean;
begin
  return exists r: ReqId do req[r].state = R_WAIT & req[r].at_fill endexists;
end;

function writes_in_round(): boolean;
begin
  return exists t: TargetPos do
    t < mshr.count & req[mshr.target[t]].op != READ
  endexists;
end;

procedure do_round(first: boolean);
var last: boolean;
var r: ReqId;
begin
  if first then
    for k: ReqId do
      if req[k].state = R_WAIT then
        req[k].at_fill := true;
      endif;
    endfor;
  endif;
  last := !FIX_DR28 | !eligible_waits();
  -- the last round reserves the write-through entry, or replays whole
  if last & (mshr.wrote | writes_in_round()) & !entry_for(0) then
    cover "non-installing fill waits for a write-back entry" walk = WALK_COLLECT;
    mshr.wants := true;
    mshr.state := M_ROUNDS;
    return;
  endif;
  cover "round of a reopened miss entry" !first;
  cover "write behind a read closes the round"
    !first & mshr.count < TARGETS & eligible_waits();
  cover "fill with requests waiting in the replay table" first & eligible_waits();
  for t: TargetPos do
    if t < mshr.count then
      r := mshr.target[t];
      if req[r].op = READ then
        if mshr.buffer != req[r].expect then
          error "read returned data other than the latest accepted write";
        endif;
      else
        apply(r, mshr.buffer);
        mshr.wrote := true;
      endif;
      done(r);
    endif;
  endfor;
  undefine mshr.target;
  mshr.count := 0;
  if !last then
    mshr.state := M_ROUNDS;
    return;
  endif;
  if eligible_waits() then
    error "a fill left requests of its line in the replay table for another round trip";
  endif;
  for k: ReqId do
    req[k].at_fill := false;
  endfor;
  if mshr.wrote then
    wbb_take(0, mshr.buffer);
    mshr.wants := false;
    undefine mshr.buffer;
    mshr.state := M_WRITE_THROUGH;
  else
    mshr_free();
  endif;
end;

-- the round closes when it is full, or when the next request to come back
-- cannot join it
function round_closed(): boolean;
var r: ReqId;
begin
  if mshr.count = TARGETS then
    return true;
  endif;
  for k: ReqId do
    if req[k].state = R_WAIT then
      return !may_join_round(k);
    endif;
  endfor;
  return true;
end;

-- a round that waits for its write-back entry stays in the miss file until
-- the entry is kept for it
function mshr_source(): boolean;
begin
  if mshr.state = M_FILL_READY then
    return true;
  endif;
  return mshr.state = M_ROUNDS & mshr.count > 0 & round_closed()
    & (!mshr.wants | entry_for(0));
end;

-- the walker: a slot that finds too few free entries collects freed ones
procedure do_walk_slot();
var taken: WbbCount;
begin
  if walk = WALK_SLOT then
    for i: WbbId do
      if collected < SLOT_NEED & wbb[i].state = E_FREE then
        wbb[i].state := E_TO_WALKER;
        collected := collected + 1;
      endif;
    endfor;
  endif;
  if collected < SLOT_NEED then
    walk := WALK_COLLECT;
    return;
  endif;
  taken := 0;
  for i: WbbId do
    if wbb[i].state = E_TO_WALKER then
      wbb[i].state := E_OTHER;
      taken := taken + 1;
    endif;
  endfor;
  if taken != SLOT_NEED then
    error "walker slot passed without its entries";
  endif;
  collected := 0;
  slots_left := slots_left - 1;
  if slots_left = 0 then
    walk := WALK_DONE;
    last_to_walker := false;
  else
    walk := WALK_SLOT;
  endif;
end;

function busy(): boolean;
begin
  return mshr.state != M_FREE | walk != WALK_DONE
    | wbb_count(E_FREE) < WBB_ENTRIES
    | exists r: ReqId do req[r].state = R_WAIT | req[r].state = R_TARGET endexists;
end;

-- start states: the write-back buffer may hold write-backs of other sets

ruleset held: 0..WBB_ENTRIES do
  startstate
  begin
    for r: ReqId do
      undefine req[r];
      req[r].state := R_NEW;
      req[r].wants := false;
      req[r].at_fill := false;
      req[r].met_rounds := false;
    endfor;
    issued := 0;
    mshr_free();
    for i: WbbId do
      undefine wbb[i];
      if i < held then
        wbb[i].state := E_OTHER;
      else
        wbb[i].state := E_FREE;
      endif;
    endfor;
    walk := WALK_SLOT;
    slots_left := WALK_SLOTS;
    collected := 0;
    last_to_walker := false;
    walker_streak := 0;
    for w: Word do
      memory[w] := 0;
      latest[w] := 0;
    endfor;
  end;
end;

-- one operation reaches stage 4 per cycle, the miss file first

rule "cycle, miss file"
  mshr_source()
==>
begin
  do_round(mshr.state = M_FILL_READY);
end;

rule "cycle, replay"
  !mshr_source() & exists r: ReqId do req[r].state = R_WAIT endexists
==>
var found: boolean;
begin
  found := false;
  for r: ReqId do
    if !found & req[r].state = R_WAIT then
      found := true;
      do_request(r);
    endif;
  endfor;
end;

rule "cycle, walker slot"
  !mshr_source()
  & (walk = WALK_SLOT | (walk = WALK_COLLECT & collected = SLOT_NEED))
==>
begin
  do_walk_slot();
end;

ruleset o: Opcode do
  rule "cycle, new request"
    !mshr_source() & issued < REQUESTS
  ==>
  var r: ReqId;
  begin
    issued := issued + 1;
    r := issued;
    req[r].op := o;
    do_request(r);
  end;
end;

-- memory port

ruleset i: WbbId do
  rule "memory port takes write"
    wbb[i].state = E_LINE | wbb[i].state = E_OTHER
  ==>
  begin
    if wbb[i].state = E_LINE then
      memory := wbb[i].data;
      if mshr.state = M_WRITE_THROUGH then
        mshr_free();
      endif;
    endif;
    wbb_freed(i);
  end;
end;

rule "memory read returns"
  mshr.state = M_WAIT_MEM
==>
begin
  mshr.buffer := memory;
  mshr.state := M_FILL_READY;
end;

-- properties

invariant "final image holds every accepted write"
  busy() | issued < REQUESTS | memory = latest;

liveness "every request completes and the walk ends"
  issued = REQUESTS & !busy();
