-- Queue, credit and commit pipeline model

const
  NUM_SOURCES: 2;
  -- Source 0 sends posted writes to ports 0 and 1, source 1 every class to
  -- port 0.
  NUM_PORTS: 2;
  -- Header entries of a source. Three is the fewest with which a path's NP
  -- fence count runs past its modulus while an NP entry waits.
  QUEUE_DEPTH: 3;
  NUM_HEADERS: QUEUE_DEPTH;
  -- Three TLPs are held only by source 1 alone, none of them cut-through and
  -- with port 0 up; two at most otherwise
  MAX_HELD: 3;
  SHARED_HELD: 2;
  NUM_IDS: 2;
  ID_SLOTS: 1;
  -- Fence counts need 2^(STAMP_BITS-1) >= QUEUE_DEPTH - 1: a waiting entry
  -- is at most QUEUE_DEPTH - 1 fences ahead of its path's cleared count and
  -- at most QUEUE_DEPTH - 2 behind it.
  STAMP_BITS: 2;
  STAMP_MOD: 1 << STAMP_BITS;
  QUANTUM: 2;
  -- Transfers admitted and not yet ended, per source
  FLIGHT: 2;
  FIFO_MAX: 2;
  -- Cycles allowed to return to idle once new traffic stops
  DRAIN_LIMIT: 40;
  CREDIT_MAX: 3;

type
  source_t: 0..NUM_SOURCES-1;
  port_t: 0..NUM_PORTS-1;
  class_t: enum {CLS_P, CLS_NP, CLS_CPL};
  header_t: scalarset(NUM_HEADERS);
  rid_t: 0..NUM_IDS-1;
  stamp_t: 0..STAMP_MOD-1;
  status_t: enum {ST_PENDING, ST_GOOD, ST_BAD};
  credit_t: 0..CREDIT_MAX;
  count_t: 0..NUM_HEADERS;
  slot_t: 0..FLIGHT-1;
  flight_count_t: 0..FLIGHT;
  fifo_t: 0..FIFO_MAX+1;

  ref_t: record
    valid: boolean;
    h: header_t;
  end;

  entry_t: record
    used: boolean;
    linked: boolean;
    port: port_t;
    cls: class_t;
    rid: rid_t;
    status: status_t;
    next: ref_t;
    moving: boolean;
    -- NP and Cpl
    relaxed: boolean;
    ido: boolean;
    stamp: stamp_t;
    -- P
    unrecorded: boolean;
    fence: array [class_t] of boolean;
    -- ghost: earlier entries of the same path still held
    older: array [header_t] of boolean;
    -- ghost: routed before its port last went down
    pre_down: boolean;
  end;

  queue_t: record
    head: ref_t;
    tail: ref_t;
    before_tail: ref_t;
  end;

  id_slot_t: record
    valid: boolean;
    rid: rid_t;
    count: count_t;
  end;

  path_t: record
    fences_set: array [class_t] of stamp_t;
    fences_cleared: array [class_t] of stamp_t;
    ids: array [0..ID_SLOTS-1] of id_slot_t;
    unrecorded: count_t;
  end;

  transfer_t: record
    h: header_t;
    port: port_t;
    -- the frame has gone to the port's FIFO
    sent: boolean;
    -- admitted before its port went down
    stale: boolean;
  end;

  source_state_t: record
    entries: array [header_t] of entry_t;
    queues: array [port_t] of array [class_t] of queue_t;
    paths: array [port_t] of path_t;
    route: ref_t;
    -- the routed TLP is still in the route pipeline
    route_held: boolean;
    -- registered request of each path, toward the arbiters
    request: array [port_t] of boolean;
    -- transfers in admission order, oldest first
    flight: array [slot_t] of transfer_t;
    in_flight: flight_count_t;
    -- burst register
    bound: boolean;
    burst: port_t;
  end;

  port_state_t: record
    up: boolean;
    flushing: boolean;
    consumed: array [class_t] of credit_t;
    reserved: array [class_t] of credit_t;
    partner_held: array [class_t] of credit_t;
    fifo: fifo_t;
    fifo_reserved: fifo_t;
    holder: source_t;
    deficit: 0..QUANTUM;
    -- ghost: TLPs admitted in the holder's turn
    turn_admits: 0..QUANTUM+1;
  end;

  ports_t: array [port_t] of port_state_t;

var
  src: array [source_t] of source_state_t;
  egress: ports_t;

-- References

function Ref(h: header_t): ref_t;
var r: ref_t;
begin
  r.valid := true;
  r.h := h;
  return r;
end;

function NoRef(): ref_t;
var r: ref_t;
begin
  undefine r;
  r.valid := false;
  return r;
end;

function RefIs(r: ref_t; h: header_t): boolean;
begin
  if !r.valid then
    return false;
  endif;
  return r.h = h;
end;

function SameRef(a: ref_t; b: ref_t): boolean;
begin
  if !a.valid | !b.valid then
    return a.valid = b.valid;
  endif;
  return a.h = b.h;
end;

-- Sizes

function Advertised(p: port_t; c: class_t): credit_t;
begin
  if p = 1 then
    if c = CLS_P then
      return 2;
    endif;
    return 0;
  endif;
  return 1;
end;

function FifoDepth(p: port_t): fifo_t;
begin
  if p = 0 then
    return 1;
  endif;
  return 2;
end;

function IngressCredits(c: class_t): count_t;
begin
  if c = CLS_CPL then
    return 1;
  endif;
  return 2;
end;

function Reaches(s: source_t; p: port_t; c: class_t): boolean;
begin
  if s = 0 then
    return c = CLS_P;
  endif;
  return p = 0;
end;

-- Queries

function HeldOfClass(s: source_t; c: class_t): count_t;
var n: count_t;
begin
  n := 0;
  for h: header_t do
    if src[s].entries[h].used then
      if src[s].entries[h].cls = c then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function PendingEntry(s: source_t): ref_t;
begin
  for h: header_t do
    if src[s].entries[h].used then
      if src[s].entries[h].status = ST_PENDING then
        return Ref(h);
      endif;
    endif;
  endfor;
  return NoRef();
end;

function HasPending(s: source_t): boolean;
var r: ref_t;
begin
  r := PendingEntry(s);
  return r.valid;
end;

function TotalHeld(): count_t;
var n: count_t;
begin
  n := 0;
  for s: source_t do
    for h: header_t do
      if src[s].entries[h].used then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

function HeldBy(s: source_t): count_t;
var n: count_t;
begin
  n := 0;
  for h: header_t do
    if src[s].entries[h].used then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function NextClass(c: class_t): class_t;
begin
  switch c
  case CLS_P: return CLS_NP;
  case CLS_NP: return CLS_CPL;
  else return CLS_P;
  endswitch;
end;

function FencesPassed(var path: path_t; c: class_t; stamp: stamp_t): boolean;
begin
  return (path.fences_cleared[c] + STAMP_MOD - stamp) % STAMP_MOD < STAMP_MOD / 2;
end;

function IdMatch(var path: path_t; rid: rid_t): boolean;
begin
  if path.unrecorded > 0 then
    return true;
  endif;
  for i: 0..ID_SLOTS-1 do
    if path.ids[i].valid then
      if path.ids[i].rid = rid then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function OrderingAllows(var state: source_state_t; h: header_t): boolean;
var e: entry_t;
begin
  e := state.entries[h];
  if e.cls = CLS_P then
    return true;
  endif;
  if FencesPassed(state.paths[e.port], e.cls, e.stamp) then
    return true;
  endif;
  if e.cls = CLS_CPL & e.relaxed then
    return true;
  endif;
  return e.ido & !IdMatch(state.paths[e.port], e.rid);
end;

-- Credits and FIFO space left for one more TLP, less what is consumed and reserved
function Room(var port: port_state_t; p: port_t; c: class_t): boolean;
begin
  return port.consumed[c] + port.reserved[c] < Advertised(p, c) &
         port.fifo + port.fifo_reserved < FifoDepth(p);
end;

-- Admitted and not yet ended
function Issued(var state: source_state_t; h: header_t): boolean;
begin
  return state.entries[h].moving;
end;

-- The first entry of a queue that is not yet admitted
function LaunchHead(var state: source_state_t; p: port_t; c: class_t): ref_t;
var r: ref_t; steps: 0..NUM_HEADERS+1;
begin
  r := state.queues[p][c].head;
  steps := 0;
  while r.valid & steps <= NUM_HEADERS do
    if !Issued(state, r.h) then
      return r;
    endif;
    r := state.entries[r.h].next;
    steps := steps + 1;
  endwhile;
  return NoRef();
end;

-- Every entry ahead of h in its queue is in transfer
function AheadLaunched(var state: source_state_t; h: header_t): boolean;
var r: ref_t; steps: 0..NUM_HEADERS+1;
begin
  r := state.queues[state.entries[h].port][state.entries[h].cls].head;
  steps := 0;
  while r.valid & steps <= NUM_HEADERS do
    if r.h = h then
      return true;
    endif;
    if !state.entries[r.h].moving then
      return false;
    endif;
    r := state.entries[r.h].next;
    steps := steps + 1;
  endwhile;
  return false;
end;

-- What a flush or an error can take away before a TLP is admitted
function Launchable(var state: source_state_t; var port: port_state_t; p: port_t;
                    h: header_t): boolean;
var e: entry_t;
begin
  e := state.entries[h];
  if !e.used then
    return false;
  endif;
  if !e.linked then
    return false;
  endif;
  return !e.moving & e.status != ST_BAD & e.port = p & port.up & !port.flushing;
end;

function PortQueuesEmpty(p: port_t): boolean;
begin
  for s: source_t do
    for c: class_t do
      if src[s].queues[p][c].head.valid then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

function StaleRoute(): boolean;
begin
  for s: source_t do
    if src[s].route.valid then
      if src[s].entries[src[s].route.h].pre_down then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- Open transfers that hold a reservation at a port, of one class or not yet sent
function OpenTransfers(p: port_t; c: class_t; unsent: boolean): count_t;
var n: count_t; e: entry_t;
begin
  n := 0;
  for s: source_t do
    for i: slot_t do
      if i < src[s].in_flight then
        if src[s].flight[i].port = p & !src[s].flight[i].stale then
          e := src[s].entries[src[s].flight[i].h];
          if unsent then
            if !src[s].flight[i].sent & c = CLS_P then
              n := n + 1;
            endif;
          elsif e.cls = c then
            n := n + 1;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  return n;
end;

-- Queue and table updates

procedure Free(s: source_t; h: header_t);
begin
  for k: header_t do
    if src[s].entries[k].used then
      if src[s].entries[k].linked then
        src[s].entries[k].older[h] := false;
      endif;
    endif;
  endfor;
  undefine src[s].entries[h];
  src[s].entries[h].used := false;
end;

procedure RecordPosted(s: source_t; h: header_t);
var p: port_t; rid: rid_t; done: boolean;
begin
  p := src[s].entries[h].port;
  rid := src[s].entries[h].rid;
  done := false;
  for i: 0..ID_SLOTS-1 do
    if !done & src[s].paths[p].ids[i].valid then
      if src[s].paths[p].ids[i].rid = rid then
        src[s].paths[p].ids[i].count := src[s].paths[p].ids[i].count + 1;
        done := true;
      endif;
    endif;
  endfor;
  for i: 0..ID_SLOTS-1 do
    if !done & !src[s].paths[p].ids[i].valid then
      src[s].paths[p].ids[i].valid := true;
      src[s].paths[p].ids[i].rid := rid;
      src[s].paths[p].ids[i].count := 1;
      done := true;
    endif;
  endfor;

  -- flag the entry when the table is full
  src[s].entries[h].unrecorded := !done;
  if !done then
    src[s].paths[p].unrecorded := src[s].paths[p].unrecorded + 1;
  endif;
end;

procedure ReleasePosted(s: source_t; h: header_t);
var p: port_t;
begin
  p := src[s].entries[h].port;
  if src[s].entries[h].unrecorded then
    src[s].paths[p].unrecorded := src[s].paths[p].unrecorded - 1;
  else
    for i: 0..ID_SLOTS-1 do
      if src[s].paths[p].ids[i].valid then
        if src[s].paths[p].ids[i].rid = src[s].entries[h].rid then
          src[s].paths[p].ids[i].count := src[s].paths[p].ids[i].count - 1;
          if src[s].paths[p].ids[i].count = 0 then
            undefine src[s].paths[p].ids[i];
            src[s].paths[p].ids[i].valid := false;
          endif;
        endif;
      endif;
    endfor;
  endif;
end;

procedure Link(s: source_t; h: header_t);
var p: port_t; c: class_t; tail: ref_t; posted_tail: ref_t;
begin
  p := src[s].entries[h].port;
  c := src[s].entries[h].cls;

  -- note the earlier entries of the path
  for k: header_t do
    if src[s].entries[k].used then
      src[s].entries[h].older[k] := src[s].entries[k].linked &
                                    src[s].entries[k].port = p;
    else
      src[s].entries[h].older[k] := false;
    endif;
  endfor;

  -- record a posted write, or fence the last one queued and stamp
  if c = CLS_P then
    src[s].entries[h].fence[CLS_NP] := false;
    src[s].entries[h].fence[CLS_CPL] := false;
    RecordPosted(s, h);
  else
    posted_tail := src[s].queues[p][CLS_P].tail;
    if posted_tail.valid then
      if !src[s].entries[posted_tail.h].fence[c] then
        src[s].entries[posted_tail.h].fence[c] := true;
        src[s].paths[p].fences_set[c] := (src[s].paths[p].fences_set[c] + 1) % STAMP_MOD;
      endif;
    endif;
    src[s].entries[h].stamp := src[s].paths[p].fences_set[c];
  endif;

  -- append at the tail
  tail := src[s].queues[p][c].tail;
  if tail.valid then
    src[s].entries[tail.h].next := Ref(h);
  else
    src[s].queues[p][c].head := Ref(h);
  endif;
  src[s].queues[p][c].before_tail := tail;
  src[s].queues[p][c].tail := Ref(h);
  src[s].entries[h].next := NoRef();
  src[s].entries[h].linked := true;
end;

-- Remove the head of its queue
procedure PopHead(s: source_t; h: header_t);
var p: port_t; c: class_t;
begin
  p := src[s].entries[h].port;
  c := src[s].entries[h].cls;
  assert RefIs(src[s].queues[p][c].head, h) "removed entry is not at the head";
  src[s].queues[p][c].head := src[s].entries[h].next;
  if RefIs(src[s].queues[p][c].tail, h) then
    src[s].queues[p][c].tail := NoRef();
    src[s].queues[p][c].before_tail := NoRef();
  elsif RefIs(src[s].queues[p][c].before_tail, h) then
    src[s].queues[p][c].before_tail := NoRef();
  endif;
  if c = CLS_P then
    for f: class_t do
      if f != CLS_P then
        if src[s].entries[h].fence[f] then
          src[s].paths[p].fences_cleared[f] := (src[s].paths[p].fences_cleared[f] + 1) % STAMP_MOD;
        endif;
      endif;
    endfor;
    ReleasePosted(s, h);
  endif;
  Free(s, h);
end;

-- Remove a tail that ended bad, before its header entry can be reused
procedure UnlinkTail(s: source_t; h: header_t);
var p: port_t; c: class_t; before: ref_t;
begin
  p := src[s].entries[h].port;
  c := src[s].entries[h].cls;
  assert RefIs(src[s].queues[p][c].tail, h) "entry ended bad is not the tail";
  before := src[s].queues[p][c].before_tail;
  if before.valid then
    src[s].entries[before.h].next := NoRef();
  else
    src[s].queues[p][c].head := NoRef();
  endif;
  src[s].queues[p][c].tail := before;
  src[s].queues[p][c].before_tail := NoRef();
  if c = CLS_P then
    assert !src[s].entries[h].fence[CLS_NP] & !src[s].entries[h].fence[CLS_CPL]
      "entry ended bad fences a later entry";
    ReleasePosted(s, h);
  endif;
  Free(s, h);
end;

-- Checks made as a TLP leaves for its port

procedure CheckOrder(s: source_t; h: header_t);
var e: entry_t; j: entry_t;
begin
  e := src[s].entries[h];
  assert e.status = ST_GOOD "TLP sent before it was found good";
  assert !e.pre_down "TLP routed before its port went down is sent after it came back";
  for k: header_t do
    if e.older[k] then
      j := src[s].entries[k];
      if j.status != ST_BAD then
        assert j.cls != e.cls "TLP passes an earlier TLP of its class on its path";
        if j.cls = CLS_P then
          assert (e.cls = CLS_CPL & e.relaxed) | (e.ido & j.rid != e.rid)
            "non-posted request or completion passes an earlier posted write";
        endif;
      endif;
    endif;
  endfor;
end;

-- Transfer list

procedure DropTransfer(s: source_t; i: slot_t);
begin
  src[s].entries[src[s].flight[i].h].moving := false;
  for k: slot_t do
    if k >= i & k + 1 < src[s].in_flight then
      src[s].flight[k] := src[s].flight[k + 1];
    endif;
  endfor;
  src[s].in_flight := src[s].in_flight - 1;
  undefine src[s].flight[src[s].in_flight];
end;

-- Give back the credit of a transfer that is not committed, and its FIFO space if no beat was sent
procedure Release(p: port_t; c: class_t; sent: boolean);
begin
  egress[p].reserved[c] := egress[p].reserved[c] - 1;
  if !sent then
    egress[p].fifo_reserved := egress[p].fifo_reserved - 1;
  endif;
end;

-- Pipeline stages

procedure Commit(s: source_t);
var h: header_t; p: port_t; c: class_t;
begin
  h := src[s].flight[0].h;
  p := src[s].flight[0].port;
  c := src[s].entries[h].cls;
  CheckOrder(s, h);

  -- the reservation becomes consumption, and port 1's partner returns the credit at once
  egress[p].reserved[c] := egress[p].reserved[c] - 1;
  if p = 0 then
    egress[p].consumed[c] := egress[p].consumed[c] + 1;
    egress[p].partner_held[c] := egress[p].partner_held[c] + 1;
  endif;
  DropTransfer(s, 0);
  PopHead(s, h);
end;

-- Nullify the egress copy of a TLP found bad, release its reservation and discard it
procedure Abort(s: source_t);
var h: header_t;
begin
  h := src[s].flight[0].h;
  Release(src[s].flight[0].port, src[s].entries[h].cls, src[s].flight[0].sent);
  DropTransfer(s, 0);
  PopHead(s, h);
end;

-- A transfer admitted before its port went down ends in drop and releases nothing
procedure DropStale(s: source_t);
var h: header_t;
begin
  h := src[s].flight[0].h;
  DropTransfer(s, 0);
  PopHead(s, h);
end;

-- Retry a transfer and every later one of its source, youngest first; their entries stay queued
procedure Retry(s: source_t; i: slot_t);
var h: header_t; last: flight_count_t;
begin
  last := src[s].in_flight;
  while last > i do
    last := last - 1;
    h := src[s].flight[last].h;
    if !src[s].flight[last].stale then
      Release(src[s].flight[last].port, src[s].entries[h].cls, src[s].flight[last].sent);
    endif;
    DropTransfer(s, last);
  endwhile;
end;

-- One queue write per source per cycle: unlink a bad tail, walk a flush or enqueue
procedure QueueStage(s: source_t; flushing: boolean);
var head: ref_t; r: header_t; c: class_t; done: boolean;
begin
  done := false;

  -- unlink a TLP found bad after it was queued
  for k: header_t do
    if !done & src[s].entries[k].used then
      if src[s].entries[k].linked then
        if !src[s].entries[k].moving & src[s].entries[k].status = ST_BAD then
          UnlinkTail(s, k);
          done := true;
        endif;
      endif;
    endif;
  endfor;

  -- walk the queues of a port being flushed
  if !done & flushing then
    c := CLS_P;
    for i: 0..2 do
      head := src[s].queues[0][c].head;
      if !done & head.valid then
        if !src[s].entries[head.h].moving & src[s].entries[head.h].status = ST_GOOD then
          -- P and Cpl are discarded, NP goes to the local port for UR
          PopHead(s, head.h);
          done := true;
        endif;
      endif;
      c := NextClass(c);
    endfor;
  endif;

  -- enqueue the routed TLP
  if !done & src[s].route.valid & !src[s].route_held then
    r := src[s].route.h;
    if src[s].entries[r].status = ST_BAD then
      Free(s, r);
    elsif src[s].entries[r].port = 0 & flushing &
          src[s].entries[r].status = ST_GOOD then
      Free(s, r);
    else
      Link(s, r);
    endif;
    src[s].route := NoRef();
  endif;
end;

-- The head of one queue of a path, when ordering allows it and the port has room for it
function HeadFits(var state: source_state_t; var port: port_state_t; s: source_t;
                  p: port_t; c: class_t): ref_t;
var r: ref_t;
begin
  if !Reaches(s, p, c) then
    return NoRef();
  endif;
  r := LaunchHead(state, p, c);
  if !r.valid then
    return r;
  endif;
  if Launchable(state, port, p, r.h) & Room(port, p, c) & OrderingAllows(state, r.h) then
    return r;
  endif;
  return NoRef();
end;

-- The same head, when its source also has a free transfer slot
function Admissible(var state: source_state_t; var port: port_state_t; s: source_t;
                    p: port_t; c: class_t): ref_t;
begin
  if state.in_flight >= FLIGHT then
    return NoRef();
  endif;
  return HeadFits(state, port, s, p, c);
end;

-- A port belongs to at most one burst
function PortBound(p: port_t): boolean;
begin
  for s: source_t do
    if src[s].bound then
      if src[s].burst = p then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure EndBurst(p: port_t);
begin
  for s: source_t do
    if src[s].bound then
      if src[s].burst = p then
        src[s].bound := false;
        undefine src[s].burst;
      endif;
    endif;
  endfor;
end;

procedure NewTurn(s: source_t);
begin
  egress[0].holder := s;
  egress[0].deficit := QUANTUM;
  egress[0].turn_admits := 0;
end;

-- Port 0 has a deficit round-robin owner, port 1 always offers itself to source 0
function Owner(p: port_t): source_t;
begin
  if p = 0 then
    return egress[0].holder;
  endif;
  return 0;
end;

procedure Clock();
var old_src: array [source_t] of source_state_t;
    old_egress: ports_t;
    r: ref_t; h: header_t; c: class_t; dest: port_t; other: source_t;
    done: boolean; admitted: boolean;
begin
  -- drain port 1, which never stalls
  if egress[1].fifo > 0 then
    egress[1].fifo := egress[1].fifo - 1;
  endif;

  old_src := src;
  old_egress := egress;

  -- end the oldest transfer of each source, in order
  for s: source_t do
    if old_src[s].in_flight > 0 then
      h := old_src[s].flight[0].h;
      if old_src[s].flight[0].stale then
        DropStale(s);
      elsif old_src[s].entries[h].status = ST_BAD then
        Abort(s);
      elsif old_src[s].flight[0].sent & old_src[s].entries[h].status = ST_GOOD then
        Commit(s);
      endif;
    endif;
  endfor;

  -- send the frame of the oldest open TLP not yet sent, after the end above
  for s: source_t do
    done := false;
    for i: slot_t do
      if !done & i < src[s].in_flight then
        if !src[s].flight[i].sent then
          done := true;
          h := src[s].flight[i].h;
          dest := src[s].flight[i].port;
          if !src[s].flight[i].stale & src[s].entries[h].status != ST_BAD then
            src[s].flight[i].sent := true;
            egress[dest].fifo_reserved := egress[dest].fifo_reserved - 1;
            egress[dest].fifo := egress[dest].fifo + 1;
          endif;
        endif;
      endif;
    endfor;
  endfor;

  -- queue writes
  for s: source_t do
    QueueStage(s, old_egress[0].flushing);
  endfor;

  -- each bound burst admits the first class of its path that fits, P before NP before Cpl,
  -- and reserves its credit and FIFO space; a burst that admits nothing ends
  for s: source_t do
    if old_src[s].bound then
      dest := old_src[s].burst;
      admitted := false;
      c := CLS_P;
      for i: 0..2 do
        r := Admissible(old_src[s], old_egress[dest], s, dest, c);
        if !admitted & r.valid then
          assert src[s].entries[r.h].used "admitted entry was freed in the same cycle";
          assert !src[s].entries[r.h].moving "admitted entry is already in transfer";
          admitted := true;
          egress[dest].reserved[c] := egress[dest].reserved[c] + 1;
          egress[dest].fifo_reserved := egress[dest].fifo_reserved + 1;
          if dest = 0 then
            egress[0].deficit := egress[0].deficit - 1;
            egress[0].turn_admits := egress[0].turn_admits + 1;
          endif;
          src[s].entries[r.h].moving := true;
          src[s].flight[src[s].in_flight].h := r.h;
          src[s].flight[src[s].in_flight].port := dest;
          src[s].flight[src[s].in_flight].sent := false;
          src[s].flight[src[s].in_flight].stale := false;
          src[s].in_flight := src[s].in_flight + 1;
        endif;
        c := NextClass(c);
      endfor;
      if !admitted then
        src[s].bound := false;
        undefine src[s].burst;
      endif;
    endif;
  endfor;

  -- end the holder's turn and its burst when its quantum is spent
  if egress[0].deficit = 0 then
    EndBurst(0);
    NewTurn((egress[0].holder + 1) % NUM_SOURCES);
  endif;

  -- pass the turn on when the holder does not request port 0 or is bound to port 1
  -- and the other source requests it
  other := (egress[0].holder + 1) % NUM_SOURCES;
  if !PortBound(0) & old_src[other].request[0] &
     (!old_src[egress[0].holder].request[0] |
      (src[egress[0].holder].bound & src[egress[0].holder].burst = 1)) then
    NewTurn(other);
  endif;

  -- an unbound source takes the offer of a free port whose owner it is, port 0 first
  for s: source_t do
    for q: port_t do
      if !src[s].bound & !PortBound(q) & Owner(q) = s & old_src[s].request[q] then
        src[s].bound := true;
        src[s].burst := q;
      endif;
    endfor;
  endfor;

  -- register the request bit of each path
  for s: source_t do
    for q: port_t do
      src[s].request[q] := false;
      c := CLS_P;
      for i: 0..2 do
        r := HeadFits(old_src[s], old_egress[q], s, q, c);
        if r.valid then
          src[s].request[q] := true;
        endif;
        c := NextClass(c);
      endfor;
    endfor;
  endfor;

  -- renumber the fence counts of a class that holds nothing
  for s: source_t do
    for p: port_t do
      for f: class_t do
        if f != CLS_P & src[s].paths[p].fences_set[f] = src[s].paths[p].fences_cleared[f] &
           !src[s].queues[p][f].head.valid then
          src[s].paths[p].fences_set[f] := 0;
          src[s].paths[p].fences_cleared[f] := 0;
        endif;
      endfor;
    endfor;
  endfor;

  -- leave flush mode once the port is up and nothing routed before is left
  if old_egress[0].flushing & old_egress[0].up & PortQueuesEmpty(0) & !StaleRoute() then
    egress[0].flushing := false;
  endif;
end;

-- Idle and consistency checks

function Idle(): boolean;
begin
  for s: source_t do
    if src[s].route.valid | src[s].in_flight != 0 then
      return false;
    endif;
    for h: header_t do
      if src[s].entries[h].used then
        return false;
      endif;
    endfor;
  endfor;
  for p: port_t do
    if !egress[p].up | egress[p].flushing | egress[p].fifo != 0 | PortBound(p) then
      return false;
    endif;
    for c: class_t do
      if egress[p].partner_held[c] != 0 then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

-- Every held entry sits in exactly the queue of its port and class, or in the route stage
function QueuesWellFormed(): boolean;
var r: ref_t; steps: 0..NUM_HEADERS+1; seen: array [header_t] of boolean;
    last: ref_t; unrecorded: count_t; fenced: array [class_t] of count_t;
begin
  for s: source_t do
    for k: header_t do
      seen[k] := false;
    endfor;
    for p: port_t do
      unrecorded := 0;
      fenced[CLS_NP] := 0;
      fenced[CLS_CPL] := 0;
      for c: class_t do
        r := src[s].queues[p][c].head;
        last := NoRef();
        steps := 0;
        while r.valid & steps <= NUM_HEADERS do
          if !src[s].entries[r.h].used then
            return false;
          endif;
          if seen[r.h] | !src[s].entries[r.h].linked | src[s].entries[r.h].port != p |
             src[s].entries[r.h].cls != c then
            return false;
          endif;
          if c = CLS_P then
            if src[s].entries[r.h].unrecorded then
              unrecorded := unrecorded + 1;
            endif;
            for f: class_t do
              if f != CLS_P then
                if src[s].entries[r.h].fence[f] then
                  fenced[f] := fenced[f] + 1;
                endif;
              endif;
            endfor;
          endif;
          seen[r.h] := true;
          last := r;
          r := src[s].entries[r.h].next;
          steps := steps + 1;
        endwhile;
        if r.valid | !SameRef(src[s].queues[p][c].tail, last) then
          return false;
        endif;
      endfor;
      if src[s].paths[p].unrecorded != unrecorded then
        return false;
      endif;
      for f: class_t do
        if f != CLS_P then
          if (src[s].paths[p].fences_set[f] + STAMP_MOD - src[s].paths[p].fences_cleared[f]) % STAMP_MOD != fenced[f] then
            return false;
          endif;
        endif;
      endfor;
    endfor;
    for k: header_t do
      if src[s].entries[k].used then
        if src[s].entries[k].linked != seen[k] then
          return false;
        endif;
        if !seen[k] & !RefIs(src[s].route, k) then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  return true;
end;

-- Each entry in transfer is listed once, behind only entries in transfer, and the
-- frames sent are the oldest of their source
function TransfersWellFormed(): boolean;
var listed: array [header_t] of boolean; h: header_t; unsent: boolean;
begin
  for s: source_t do
    for k: header_t do
      listed[k] := false;
    endfor;
    unsent := false;
    for i: slot_t do
      if i < src[s].in_flight then
        h := src[s].flight[i].h;
        if listed[h] | !src[s].entries[h].used then
          return false;
        endif;
        if !src[s].entries[h].moving | !src[s].entries[h].linked |
           src[s].entries[h].port != src[s].flight[i].port then
          return false;
        endif;
        if !AheadLaunched(src[s], h) then
          return false;
        endif;
        if src[s].flight[i].sent & unsent then
          return false;
        endif;
        unsent := unsent | !src[s].flight[i].sent;
        listed[h] := true;
      endif;
    endfor;
    for k: header_t do
      if src[s].entries[k].used then
        if src[s].entries[k].moving != listed[k] then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  return true;
end;

-- Port 0's burst belongs to its turn holder
function BurstsWellFormed(): boolean;
begin
  for s: source_t do
    if src[s].bound then
      if !Reaches(s, src[s].burst, CLS_P) then
        return false;
      endif;
      if src[s].burst = 0 & egress[0].holder != s then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- A queue head with no earlier posted write still held is not held back by its stamp
function StampsExact(): boolean;
var r: ref_t; e: entry_t; earlier_posted: boolean;
begin
  for s: source_t do
    for p: port_t do
      for c: class_t do
        r := src[s].queues[p][c].head;
        if c != CLS_P & r.valid then
          e := src[s].entries[r.h];
          earlier_posted := false;
          for k: header_t do
            if e.older[k] then
              if src[s].entries[k].cls = CLS_P & src[s].entries[k].status != ST_BAD then
                earlier_posted := true;
              endif;
            endif;
          endfor;
          if !earlier_posted & !FencesPassed(src[s].paths[p], c, e.stamp) then
            return false;
          endif;
        endif;
      endfor;
    endfor;
  endfor;
  return true;
end;

startstate "every port up, queues empty"
begin
  for s: source_t do
    for h: header_t do
      undefine src[s].entries[h];
      src[s].entries[h].used := false;
    endfor;
    for p: port_t do
      for c: class_t do
        src[s].queues[p][c].head := NoRef();
        src[s].queues[p][c].tail := NoRef();
        src[s].queues[p][c].before_tail := NoRef();
        src[s].paths[p].fences_set[c] := 0;
        src[s].paths[p].fences_cleared[c] := 0;
      endfor;
      undefine src[s].paths[p].fences_set[CLS_P];
      undefine src[s].paths[p].fences_cleared[CLS_P];
      for i: 0..ID_SLOTS-1 do
        undefine src[s].paths[p].ids[i];
        src[s].paths[p].ids[i].valid := false;
      endfor;
      src[s].paths[p].unrecorded := 0;
      src[s].request[p] := false;
    endfor;
    src[s].route := NoRef();
    src[s].route_held := false;
    undefine src[s].flight;
    src[s].in_flight := 0;
    src[s].bound := false;
    undefine src[s].burst;
  endfor;
  for p: port_t do
    egress[p].up := true;
    egress[p].flushing := false;
    for c: class_t do
      egress[p].consumed[c] := 0;
      egress[p].reserved[c] := 0;
      egress[p].partner_held[c] := 0;
    endfor;
    egress[p].fifo := 0;
    egress[p].fifo_reserved := 0;
    egress[p].holder := 0;
    egress[p].deficit := QUANTUM;
    egress[p].turn_admits := 0;
  endfor;
end;

-- Cycles, each with at most one outside event

rule "cycle"
  true
==>
begin
  Clock();
end;

-- A slot's next TLP is routed only after the previous one has ended. Header
-- entries are symmetric, so the TLP takes the first free one. A TLP routed
-- with held set stays in the route pipeline until it is passed on, as a
-- decision does while the stage ahead of the queues is busy.
ruleset s: source_t; p: port_t; c: class_t; rid: rid_t;
        relaxed: boolean; ido: boolean; pending: boolean; held: boolean do
  rule "cycle, ingress routes a TLP"
    Reaches(s, p, c) &
    (held -> s = 1 & p = 0 & c = CLS_P & rid = 0 & !pending & TotalHeld() = 0) &
    (s = 0 -> rid = 0 & (pending -> p = 1)) &
    (c = CLS_P -> !relaxed & !ido & (pending -> rid = 0)) &
    (c = CLS_NP -> !relaxed & !ido & rid = 0 & !pending) &
    (c = CLS_CPL -> relaxed != ido & rid = 0 & !pending) &
    !src[s].route.valid & !HasPending(s) & HeldBy(s) < NUM_HEADERS &
    HeldOfClass(s, c) < IngressCredits(c) & TotalHeld() < MAX_HELD & egress[p].up &
    ((s = 0 | HeldBy(0) > 0 | pending) -> TotalHeld() < SHARED_HELD)
  ==>
  var h: header_t; found: boolean;
  begin
    found := false;
    for k: header_t do
      if !found & !src[s].entries[k].used then
        h := k;
        found := true;
      endif;
    endfor;
    src[s].entries[h].used := true;
    src[s].entries[h].linked := false;
    src[s].entries[h].port := p;
    src[s].entries[h].cls := c;
    src[s].entries[h].rid := rid;
    src[s].entries[h].moving := false;
    src[s].entries[h].pre_down := false;
    if c != CLS_P then
      src[s].entries[h].relaxed := relaxed;
      src[s].entries[h].ido := ido;
    endif;
    if pending then
      src[s].entries[h].status := ST_PENDING;
    else
      src[s].entries[h].status := ST_GOOD;
    endif;
    src[s].route := Ref(h);
    src[s].route_held := held;
    Clock();
  end;
end;

ruleset s: source_t do
  rule "cycle, route pipeline passes on a held TLP"
    src[s].route_held
  ==>
  begin
    src[s].route_held := false;
    Clock();
  end;
end;

ruleset s: source_t; bad: boolean do
  rule "cycle, ingress ends a cut-through TLP"
    HasPending(s)
  ==>
  var r: ref_t;
  begin
    r := PendingEntry(s);
    if bad then
      src[s].entries[r.h].status := ST_BAD;
    else
      src[s].entries[r.h].status := ST_GOOD;
    endif;
    Clock();
  end;
end;

-- A cell that the started frame needs next has not arrived. The frame is
-- nullified and every open transfer of the source goes back to its queue.
ruleset s: source_t do
  rule "cycle, ingress stream falls behind the egress"
    src[s].in_flight > 0 &
    src[s].entries[src[s].flight[0].h].status = ST_PENDING &
    src[s].flight[0].sent & !src[s].flight[0].stale
  ==>
  begin
    Retry(s, 0);
    Clock();
  end;
end;

rule "cycle, port 0 FIFO drains a TLP"
  egress[0].fifo > 0
==>
begin
  egress[0].fifo := egress[0].fifo - 1;
  Clock();
end;

ruleset p: port_t; c: class_t do
  rule "cycle, link partner returns a credit"
    egress[p].partner_held[c] > 0
  ==>
  begin
    egress[p].partner_held[c] := egress[p].partner_held[c] - 1;
    egress[p].consumed[c] := egress[p].consumed[c] - 1;
    Clock();
  end;
end;

-- DL_Down clears the port's credits, reservations and FIFO, ends its burst and
-- leaves its open transfers to end in drop
rule "cycle, port 0 goes down"
  egress[0].up & TotalHeld() <= SHARED_HELD
==>
begin
  egress[0].up := false;
  egress[0].flushing := true;
  for c: class_t do
    egress[0].consumed[c] := 0;
    egress[0].reserved[c] := 0;
    egress[0].partner_held[c] := 0;
  endfor;
  egress[0].fifo := 0;
  egress[0].fifo_reserved := 0;
  EndBurst(0);
  for s: source_t do
    src[s].request[0] := false;
    for i: slot_t do
      if i < src[s].in_flight then
        if src[s].flight[i].port = 0 then
          src[s].flight[i].stale := true;
        endif;
      endif;
    endfor;
    for k: header_t do
      if src[s].entries[k].used then
        if src[s].entries[k].port = 0 then
          src[s].entries[k].pre_down := true;
        endif;
      endif;
    endfor;
  endfor;
  Clock();
end;

rule "cycle, port 0 comes up"
  !egress[0].up
==>
begin
  egress[0].up := true;
  Clock();
end;

-- Run the switch with no new traffic and a cooperative environment (port 0
-- up, every credit returned, FIFOs drained, cut-through TLPs ended good) and
-- check that it is idle within DRAIN_LIMIT cycles. The state is restored, so
-- this rule checks from every reachable state that idle can be reached.
rule "drain check"
  !Idle()
==>
var saved_src: array [source_t] of source_state_t; saved_egress: ports_t;
    cycles: 0..DRAIN_LIMIT; r: ref_t;
begin
  saved_src := src;
  saved_egress := egress;
  cycles := 0;
  while !Idle() & cycles < DRAIN_LIMIT do
    egress[0].up := true;
    for p: port_t do
      for c: class_t do
        egress[p].consumed[c] := egress[p].consumed[c] - egress[p].partner_held[c];
        egress[p].partner_held[c] := 0;
      endfor;
    endfor;
    if egress[0].fifo > 0 then
      egress[0].fifo := egress[0].fifo - 1;
    endif;
    for s: source_t do
      src[s].route_held := false;
      r := PendingEntry(s);
      if r.valid then
        src[s].entries[r.h].status := ST_GOOD;
      endif;
    endfor;
    Clock();
    cycles := cycles + 1;
  endwhile;
  assert Idle() "switch does not return to idle once traffic stops";
  src := saved_src;
  egress := saved_egress;
end;

-- Properties

invariant "credits consumed equal what the partner holds"
  forall p: port_t do
    forall c: class_t do
      egress[p].consumed[c] = egress[p].partner_held[c]
    endforall
  endforall;

invariant "reservations equal the open transfers"
  forall p: port_t do
    (forall c: class_t do
      egress[p].reserved[c] = OpenTransfers(p, c, false)
    endforall) &
    egress[p].fifo_reserved = OpenTransfers(p, CLS_P, true)
  endforall;

invariant "credits never above advertised"
  forall p: port_t do
    forall c: class_t do
      egress[p].consumed[c] + egress[p].reserved[c] <= Advertised(p, c)
    endforall
  endforall;

invariant "FIFO space never overdrawn"
  forall p: port_t do
    egress[p].fifo + egress[p].fifo_reserved <= FifoDepth(p)
  endforall;

invariant "deficit spent only on admitted TLPs"
  egress[0].deficit + egress[0].turn_admits = QUANTUM;

invariant "credits back at their initial values when idle"
  Idle() ->
  forall p: port_t do
    (forall c: class_t do
      egress[p].consumed[c] = 0 & egress[p].reserved[c] = 0
    endforall) &
    egress[p].fifo_reserved = 0
  endforall;

invariant "queues and tables consistent"
  QueuesWellFormed();

invariant "transfers consistent"
  TransfersWellFormed();

invariant "bursts consistent"
  BurstsWellFormed();

invariant "stamps hold back nothing the ordering rules allow"
  StampsExact();


-- Covers

function FenceWrapped(): boolean;
begin
  for s: source_t do
    for h: header_t do
      if src[s].entries[h].used then
        if src[s].entries[h].linked & src[s].entries[h].cls = CLS_NP then
          if src[s].entries[h].stamp > src[s].paths[src[s].entries[h].port].fences_set[CLS_NP] then
            return true;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function IdoBehindUnrecorded(): boolean;
begin
  for s: source_t do
    for h: header_t do
      if src[s].entries[h].used then
        if src[s].entries[h].linked & src[s].entries[h].cls != CLS_P then
          if src[s].entries[h].ido & src[s].paths[src[s].entries[h].port].unrecorded > 0 then
            return true;
          endif;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function PendingInTransfer(): boolean;
begin
  for s: source_t do
    for i: slot_t do
      if i < src[s].in_flight then
        if src[s].entries[src[s].flight[i].h].status = ST_PENDING then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

cover "an NP entry waits while its fence count passes the modulus"
  FenceWrapped();

cover "an IDO entry is queued behind a write the full ID table missed"
  IdoBehindUnrecorded();

cover "two transfers of one source in flight"
  exists s: source_t do src[s].in_flight = FLIGHT endexists;

cover "a cut-through TLP is in transfer before its end is known"
  PendingInTransfer();

cover "both ports admit bursts of different sources"
  src[0].bound & src[1].bound;

cover "a retry rolls back a transfer that sent nothing"
  exists s: source_t do
    src[s].in_flight = FLIGHT & src[s].flight[0].sent & !src[s].flight[1].sent &
    src[s].entries[src[s].flight[0].h].status = ST_PENDING
  endexists;

cover "port 0 flushes queued TLPs"
  egress[0].flushing & !PortQueuesEmpty(0);
