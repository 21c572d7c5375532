-- Model of the load-store unit's memory ordering, commit, kill and fault
-- rules, one unit step at a time.
--
-- Covered: four instructions in program order, two loads and two stores in
-- every order, each touching beat 0 or beats 0 and 1 in that element order,
-- with each beat in a page of its own. Every instruction is in the
-- descriptor queue from the start. Loads and stores each go through their
-- own pipe in program order, one instruction at a time, so the store pipe
-- can run ahead of the load pipe. A load starts only when every older store
-- whose range can overlap it has queued all its accesses, and a load access
-- is sent only when no store-queue entry of an older store, no
-- write-combining entry and no write in flight holds its beat. Responses
-- come in any order and are assembled in order. Stores probe the pages of
-- their range at dispatch, walk their beats into the store queue, stop at a
-- faulting page, and move entries in order into the write-combining buffer
-- once committed with a clean page answer. The buffer merges a beat it
-- holds, frees an entry when its write is sent, and keeps one write per
-- beat in flight. It writes a beat when it needs room, when a load waits on
-- it, and at the fence that ends a run. The memory applies writes in flight
-- in any order and acknowledges them afterwards. A page answers every probe
-- and read alike, and at most one page is unmapped in a run.
--
-- The issuer commits a load after its done report and a store when it is
-- the oldest uncommitted instruction, before or after its done report,
-- holds commits while a committed store is pending, sends a reported fault
-- or trim of the oldest uncommitted instruction on the kill port, kills
-- once per run from any uncommitted instruction, and may send a further
-- arithmetic instruction without the speculative flag once all four have
-- committed.
--
-- With INDEXED set, both stores and the first load are indexed and read the
-- index register through one shared requester, the second load writes that
-- register, indexed stores probe each page as the walk reaches it, and an
-- indexed store blocks every younger load until its accesses are queued. A
-- requester reads an operand to its end even after its instruction stopped.
-- A fault-only-first trim goes to the kill port as a fault does, so the
-- load faults stand for trims too.
--
-- Left out to stay within five minutes: a beat alone in the second page,
-- byte enables inside a beat (every access writes or reads a whole beat, so
-- a merge keeps the younger store's data), read IDs and their limit, the
-- load port's tag ready, tag reuse after a kill, the restart of a faulting
-- instruction from vstart, the idle count of the buffer, the mask and store
-- data requesters, and the pipeline stages of the checks, which look at the
-- queue, the buffer and the table in one step.
--
-- A state with nothing left to do is a deadlock, which the verifier
-- reports. A finished program starts again.

const
  NINSTR: 4;
  NBEAT: 2;
  SQ_DEPTH: 2;                          -- store queue entries
  WCB_DEPTH: 1;                         -- write-combining entries
  NWR: 2;                               -- writes in flight
  FAULTS: true;                         -- probes and reads may fault
  INDEXED: false;                       -- indexed stores and first load

  -- Design rules. Set one to false to see the check that needs it fail.
  RANGE_CHECK: true;                    -- a load waits for older overlapping stores to queue
  AGE_CHECK: true;                      -- a load checks only older stores' entries
  TABLE_CHECK: true;                    -- a load checks the writes in flight
  SECOND_WRITE_WAITS: true;             -- one write per beat in flight
  PAGE_GATE: true;                      -- an entry leaves only after a clean answer
  PENDING_RULE: true;                   -- committed store pending holds the issuer
  INDEX_ORDER: true;                    -- index reads in program order
  STOP_AT_ANY_FAULT: true;              -- the walk stops at a fault of a queued beat too

type
  instr_t: 0..NINSTR-1;
  order_t: 0..5;
  data_t: 0..NINSTR;                    -- writer of a beat, NINSTR for the initial data
  position_t: 0..NINSTR+1;              -- NINSTR + 1 for none
  beat_t: 0..NBEAT-1;
  access_t: 0..1;
  count_t: 0..2;
  kind_t: enum {LOAD, STORE};
  pattern_t: enum {LOW, BOTH};
  status_t: enum {COMPLETE, FAULTED};
  read_t: enum {UNSENT, SENT, ANSWERED, BAD, GONE};
  answer_t: enum {UNASKED, ASKED, CLEAN, UNMAPPED};
  page_t: enum {UNKNOWN, MAPPED, NOT_MAPPED};
  sq_index_t: 0..SQ_DEPTH-1;
  sq_count_t: 0..SQ_DEPTH;
  wr_index_t: 0..NWR-1;
  wr_count_t: 0..NWR;

  entry_t: record
    instr: instr_t;
    access: access_t;
  end;

  write_t: record
    beat: beat_t;
    data: data_t;
    applied: boolean;
  end;

var
  kind: array[instr_t] of kind_t;
  pattern: array[instr_t] of pattern_t;
  killed: array[instr_t] of boolean;
  dispatched: array[instr_t] of boolean;
  stopped: array[instr_t] of boolean;
  generated: array[instr_t] of count_t; -- accesses sent or queued
  done: array[instr_t] of boolean;
  status: array[instr_t] of status_t;
  fault_at: array[instr_t] of count_t;  -- first access not kept, once done
  committed: array[instr_t] of boolean;
  read: array[instr_t] of array[access_t] of read_t;
  value: array[instr_t] of array[access_t] of data_t;
  returned: array[instr_t] of count_t;
  probe: array[instr_t] of array[beat_t] of answer_t;
  left: array[instr_t] of array[access_t] of boolean; -- ghost, entry left the queue
  index_read: array[instr_t] of count_t;
  holder: data_t;                       -- index requester, NINSTR when free
  sq: array[sq_index_t] of entry_t;
  sq_count: sq_count_t;
  wcb: array[beat_t] of data_t;         -- NINSTR when the beat has no entry
  table: array[wr_index_t] of write_t;
  table_count: wr_count_t;
  memory: array[beat_t] of data_t;
  page: array[beat_t] of page_t;        -- decided by the first answer
  kill_used: boolean;
  nonspec_at: position_t;               -- ghost, place of the unflagged issue

-- PROGRAM

function accesses(i: instr_t): count_t;
begin
  return pattern[i] = BOTH ? 2 : 1;
end;

-- Access a of every instruction is beat a, on page a.
function beat_of(i: instr_t; a: access_t): beat_t;
begin
  return a;
end;

function touches(i: instr_t; b: beat_t): boolean;
begin
  return exists a: access_t do a < accesses(i) & beat_of(i, a) = b end;
end;

function overlap(i: instr_t; j: instr_t): boolean;
begin
  return exists b: beat_t do touches(i, b) & touches(j, b) end;
end;

function indexed(i: instr_t): boolean;
begin
  return INDEXED & (kind[i] = STORE | forall j: instr_t do j < i -> kind[j] = STORE end);
end;

function writes_index(i: instr_t): boolean;
begin
  return INDEXED & kind[i] = LOAD & !indexed(i);
end;

function walk_over(i: instr_t): boolean;
begin
  return stopped[i] | generated[i] = accesses(i);
end;

function first_fault(s: instr_t): count_t;
var f: count_t;
begin
  f := accesses(s);
  for a: access_t do
    if a < accesses(s) & a < f & probe[s][beat_of(s, a)] = UNMAPPED then f := a; endif;
  end;
  return f;
end;

-- A store access is kept unless a page answer has put the store's fault at
-- or below it.
function kept(i: instr_t; a: access_t): boolean;
begin
  return a < accesses(i) & !killed[i] & a < first_fault(i);
end;

-- ISSUER

function pending(): boolean;
begin
  return exists s: instr_t do
           kind[s] = STORE & committed[s] & !done[s] & !killed[s]
         end;
end;

function oldest_uncommitted(i: instr_t): boolean;
begin
  return !killed[i] & !committed[i]
         & forall j: instr_t do j < i -> committed[j] end;
end;

procedure kill_from(t: position_t);
var keep: array[sq_index_t] of entry_t;
var n: sq_count_t;
begin
  assert nonspec_at = NINSTR + 1 | nonspec_at <= t
    "kill of an instruction issued without the speculative flag";
  for i: instr_t do
    if i >= t then
      assert !committed[i] "kill of a committed instruction";
      killed[i] := true;
      if holder = i then holder := NINSTR; endif;
    endif;
  end;

  undefine keep;
  n := 0;
  for k: sq_index_t do
    if k < sq_count & sq[k].instr < t then
      keep[n] := sq[k];
      n := n + 1;
    endif;
  end;
  sq := keep;
  sq_count := n;
end;

-- Drops a faulting store's entries from its fault on.
procedure trim_store(s: instr_t);
var keep: array[sq_index_t] of entry_t;
var n: sq_count_t;
begin
  undefine keep;
  n := 0;
  for k: sq_index_t do
    if k < sq_count & !(sq[k].instr = s & sq[k].access >= fault_at[s]) then
      keep[n] := sq[k];
      n := n + 1;
    endif;
  end;
  sq := keep;
  sq_count := n;
end;

-- LOAD PIPE

function load_pipe_free(): boolean;
begin
  return forall j: instr_t do
           (kind[j] = LOAD & dispatched[j] & !killed[j]) -> walk_over(j)
         end;
end;

function range_clear(i: instr_t): boolean;
begin
  return forall s: instr_t do
           (s < i & kind[s] = STORE & !killed[s] & !(dispatched[s] & walk_over(s)))
           -> !(indexed(s) | overlap(s, i))
         end;
end;

function queue_holds(i: instr_t; b: beat_t): boolean;
begin
  return exists k: sq_index_t do
           k < sq_count & beat_of(sq[k].instr, sq[k].access) = b
           & (AGE_CHECK -> sq[k].instr < i)
         end;
end;

function in_flight(b: beat_t): boolean;
begin
  return exists k: wr_index_t do k < table_count & table[k].beat = b end;
end;

function access_clear(i: instr_t; b: beat_t): boolean;
begin
  return !queue_holds(i, b) & wcb[b] = NINSTR & (TABLE_CHECK -> !in_flight(b));
end;

function index_ready(i: instr_t): boolean;
begin
  return !indexed(i) | index_read[i] > generated[i];
end;

function load_next(i: instr_t): boolean;
begin
  return kind[i] = LOAD & dispatched[i] & !killed[i] & !walk_over(i) & index_ready(i);
end;

-- The load the assembler works on: the oldest live one not done.
function assembling(i: instr_t): boolean;
begin
  return kind[i] = LOAD & dispatched[i] & !killed[i] & !done[i]
         & forall j: instr_t do
             (j < i & kind[j] = LOAD & !killed[j]) -> done[j]
           end;
end;

-- The youngest older store that writes beat b, or the initial data.
function expected(i: instr_t; b: beat_t): data_t;
var w: data_t;
begin
  w := NINSTR;
  for s: instr_t do
    if s < i & kind[s] = STORE
       & exists a: access_t do kept(s, a) & beat_of(s, a) = b end then
      w := s;
    endif;
  end;
  return w;
end;

-- A return to the index register waits for older index reads of its group.
function war_clear(i: instr_t; g: access_t): boolean;
begin
  return !writes_index(i)
         | forall r: instr_t do
             (r < i & indexed(r) & !killed[r]) -> (index_read[r] > g | accesses(r) <= g)
           end;
end;

-- INDEX REQUESTER

function index_raw_clear(i: instr_t; g: access_t): boolean;
begin
  return forall w: instr_t do
           (w < i & writes_index(w) & !killed[w])
           -> (done[w] | returned[w] > g | accesses(w) <= g)
         end;
end;

function index_turn(i: instr_t): boolean;
begin
  return !INDEX_ORDER
         | forall r: instr_t do
             (r < i & indexed(r) & !killed[r]) -> index_read[r] = accesses(r)
           end;
end;

-- STORE PIPE

function store_pipe_free(): boolean;
begin
  return forall j: instr_t do
           (kind[j] = STORE & dispatched[j] & !killed[j]) -> walk_over(j)
         end;
end;

function head_ready(): boolean;
var e: entry_t;
begin
  if sq_count = 0 then return false; endif;
  e := sq[0];
  return committed[e.instr]
         & (PAGE_GATE -> probe[e.instr][beat_of(e.instr, e.access)] = CLEAN);
end;

-- WRITE-COMBINING BUFFER

function wcb_count(): wr_count_t;
var n: wr_count_t;
begin
  n := 0;
  for b: beat_t do
    if wcb[b] != NINSTR then n := n + 1; endif;
  end;
  return n;
end;

function needs_room(): boolean;
begin
  return head_ready() & wcb[beat_of(sq[0].instr, sq[0].access)] = NINSTR
         & wcb_count() >= WCB_DEPTH;
end;

function load_waits_on(b: beat_t): boolean;
begin
  return exists i: instr_t do
           load_next(i) & beat_of(i, generated[i]) = b
         end;
end;

function finished(i: instr_t): boolean;
begin
  return killed[i] | (committed[i] & done[i]);
end;

function program_over(): boolean;
begin
  return forall i: instr_t do finished(i) end;
end;

function all_clear(): boolean;
begin
  return program_over() & sq_count = 0 & table_count = 0
         & forall b: beat_t do wcb[b] = NINSTR end
         & forall i: instr_t do
             (kind[i] = LOAD -> forall a: access_t do read[i][a] != SENT end)
             & (kind[i] = STORE -> forall b: beat_t do probe[i][b] != ASKED end)
           end;
end;

-- The youngest committed store that keeps a write of beat b.
function final_data(b: beat_t): data_t;
var w: data_t;
begin
  w := NINSTR;
  for s: instr_t do
    if kind[s] = STORE & committed[s]
       & exists a: access_t do kept(s, a) & beat_of(s, a) = b end then
      w := s;
    endif;
  end;
  return w;
end;

-- MEMORY

-- A page answers the same way every time, and at most one page is unmapped
-- in a run.
function answer_ok(b: beat_t; bad: boolean): boolean;
begin
  if bad then
    return FAULTS & page[b] != MAPPED
           & forall c: beat_t do c != b -> page[c] != NOT_MAPPED end;
  else
    return page[b] != NOT_MAPPED;
  endif;
end;

-- START

procedure restart();
begin
  for i: instr_t do
    killed[i] := false;
    dispatched[i] := false;
    stopped[i] := false;
    generated[i] := 0;
    done[i] := false;
    undefine status[i];
    undefine fault_at[i];
    committed[i] := false;
    undefine read[i];
    undefine value[i];
    undefine returned[i];
    undefine probe[i];
    undefine left[i];
    undefine index_read[i];
    if kind[i] = LOAD then
      for a: access_t do read[i][a] := UNSENT; end;
      returned[i] := 0;
    else
      for b: beat_t do probe[i][b] := UNASKED; end;
      for a: access_t do left[i][a] := false; end;
    endif;
    if indexed(i) then index_read[i] := 0; endif;
  end;
  holder := NINSTR;
  undefine sq;
  sq_count := 0;
  for b: beat_t do
    wcb[b] := NINSTR;
    memory[b] := NINSTR;
    page[b] := UNKNOWN;
  end;
  undefine table;
  table_count := 0;
  kill_used := false;
  nonspec_at := NINSTR + 1;
end;

-- Order o puts the two loads at one of the six pairs of places.
function is_load(o: order_t; i: instr_t): boolean;
begin
  switch o
    case 0: return i = 0 | i = 1;
    case 1: return i = 0 | i = 2;
    case 2: return i = 0 | i = 3;
    case 3: return i = 1 | i = 2;
    case 4: return i = 1 | i = 3;
    else return i = 2 | i = 3;
  endswitch;
end;

ruleset o: order_t; p0: pattern_t; p1: pattern_t; p2: pattern_t; p3: pattern_t do
  startstate
  begin
    for i: instr_t do
      kind[i] := is_load(o, i) ? LOAD : STORE;
    end;
    pattern[0] := p0;
    pattern[1] := p1;
    pattern[2] := p2;
    pattern[3] := p3;
    restart();
  end;
end;

-- ISSUER RULES

ruleset i: instr_t do
  rule "commit"
    oldest_uncommitted(i) & (PENDING_RULE -> !pending())
    & ((kind[i] = LOAD & done[i] & status[i] = COMPLETE)
       | (kind[i] = STORE & (!done[i] | status[i] = COMPLETE)))
  ==>
  begin
    cover "a store is committed before it is done" kind[i] = STORE & !done[i];
    assert forall j: instr_t do
             (j < i & kind[j] = LOAD & !killed[j]) -> done[j]
           end "a store commits before an older load is done";
    committed[i] := true;
  end;

  -- The kept part of the faulting instruction becomes permanent, and
  -- every younger one is killed.
  rule "apply a fault"
    oldest_uncommitted(i) & (PENDING_RULE -> !pending()) & done[i] & status[i] = FAULTED
  ==>
  begin
    committed[i] := true;
    if kind[i] = STORE then trim_store(i); endif;
    kill_from(i + 1);
  end;

  rule "kill"
    !kill_used & !committed[i] & !killed[i]
  ==>
  begin
    kill_used := true;
    kill_from(i);
  end;
end;

-- The next instruction, an arithmetic one, is sent without the flag once
-- every instruction before it has committed.
rule "issue without the speculative flag"
  nonspec_at = NINSTR + 1 & (PENDING_RULE -> !pending())
  & forall i: instr_t do committed[i] | killed[i] end
  & exists i: instr_t do committed[i] & !done[i] end
==>
begin
  nonspec_at := NINSTR;
end;

-- LOAD PIPE RULES

ruleset i: instr_t do
  rule "dispatch a load"
    kind[i] = LOAD & !killed[i] & !dispatched[i] & load_pipe_free()
    & forall j: instr_t do (j < i & kind[j] = LOAD & !killed[j]) -> dispatched[j] end
    & (RANGE_CHECK -> range_clear(i))
  ==>
  begin
    dispatched[i] := true;
  end;

  rule "send a read"
    load_next(i) & access_clear(i, beat_of(i, generated[i]))
  ==>
  begin
    read[i][generated[i]] := SENT;
    generated[i] := generated[i] + 1;
  end;

  rule "assemble"
    assembling(i) & returned[i] < generated[i]
    & (read[i][returned[i]] = ANSWERED | read[i][returned[i]] = BAD)
    & war_clear(i, returned[i])
  ==>
  var a: access_t;
  var b: beat_t;
  begin
    a := returned[i];
    b := beat_of(i, a);
    if read[i][a] = ANSWERED then
      assert value[i][a] = NINSTR | value[i][a] < i "a load sees a younger store";
      assert value[i][a] = expected(i, b) "a load misses an older store";
      returned[i] := a + 1;
      if returned[i] = accesses(i) then
        done[i] := true;
        status[i] := COMPLETE;
        fault_at[i] := accesses(i);
      endif;
    else
      stopped[i] := true;
      done[i] := true;
      status[i] := FAULTED;
      fault_at[i] := a;
    endif;
  end;
end;

ruleset i: instr_t; a: access_t; bad: boolean do
  rule "answer a read"
    kind[i] = LOAD & read[i][a] = SENT & (killed[i] ? !bad : answer_ok(beat_of(i, a), bad))
  ==>
  begin
    if !killed[i] then
      page[beat_of(i, a)] := bad ? NOT_MAPPED : MAPPED;
    endif;
    if killed[i] then
      read[i][a] := GONE;
    elsif bad then
      read[i][a] := BAD;
    else
      read[i][a] := ANSWERED;
      value[i][a] := memory[beat_of(i, a)];
    endif;
  end;
end;

-- INDEX REQUESTER RULES

ruleset i: instr_t do
  rule "present an index read"
    INDEXED & holder = NINSTR & indexed(i) & dispatched[i] & !killed[i]
    & index_read[i] < accesses(i) & index_turn(i)
  ==>
  begin
    holder := i;
  end;

  rule "grant an index read"
    INDEXED & holder = i & index_raw_clear(i, index_read[i])
  ==>
  begin
    index_read[i] := index_read[i] + 1;
    holder := NINSTR;
  end;
end;

-- STORE PIPE RULES

ruleset i: instr_t do
  rule "dispatch a store"
    kind[i] = STORE & !killed[i] & !dispatched[i] & store_pipe_free()
    & forall j: instr_t do (j < i & kind[j] = STORE & !killed[j]) -> dispatched[j] end
  ==>
  begin
    dispatched[i] := true;
    if !indexed(i) then
      for b: beat_t do
        if touches(i, b) then probe[i][b] := ASKED; endif;
      end;
    endif;
  end;

  rule "probe as the walk reaches a page"
    kind[i] = STORE & dispatched[i] & !killed[i] & !walk_over(i)
    & probe[i][beat_of(i, generated[i])] = UNASKED
  ==>
  begin
    probe[i][beat_of(i, generated[i])] := ASKED;
  end;

  rule "stop the walk at a fault"
    kind[i] = STORE & dispatched[i] & !killed[i] & !walk_over(i)
    & (STOP_AT_ANY_FAULT ? first_fault(i) <= generated[i]
                         : probe[i][beat_of(i, generated[i])] = UNMAPPED)
  ==>
  begin
    stopped[i] := true;
  end;

  rule "queue a store entry"
    kind[i] = STORE & dispatched[i] & !killed[i] & !walk_over(i) & index_ready(i)
    & (STOP_AT_ANY_FAULT ? first_fault(i) > generated[i]
                         : probe[i][beat_of(i, generated[i])] != UNMAPPED)
    & probe[i][beat_of(i, generated[i])] != UNASKED
    & sq_count < SQ_DEPTH
  ==>
  begin
    sq[sq_count].instr := i;
    sq[sq_count].access := generated[i];
    sq_count := sq_count + 1;
    generated[i] := generated[i] + 1;
  end;

  rule "report a store done"
    kind[i] = STORE & dispatched[i] & !killed[i] & !done[i] & walk_over(i)
    & forall b: beat_t do probe[i][b] != ASKED end
  ==>
  begin
    done[i] := true;
    fault_at[i] := first_fault(i);
    status[i] := (fault_at[i] < accesses(i)) ? FAULTED : COMPLETE;
    assert forall a: access_t do a >= fault_at[i] -> !left[i][a] end
      "a store entry at or above its fault left the queue";

    -- A store committed before its done report keeps its entries below the
    -- fault, and the issuer kills every younger instruction.
    if status[i] = FAULTED & committed[i] then
      cover "a committed store faults" true;
      assert forall j: instr_t do j > i -> !committed[j] end
        "a committed store faults under a younger committed instruction";
      trim_store(i);
      kill_from(i + 1);
    endif;
  end;
end;

ruleset i: instr_t; b: beat_t; bad: boolean do
  rule "answer a probe"
    kind[i] = STORE & probe[i][b] = ASKED & answer_ok(b, bad)
  ==>
  begin
    page[b] := bad ? NOT_MAPPED : MAPPED;
    probe[i][b] := bad ? UNMAPPED : CLEAN;
  end;
end;

rule "move the queue head to the buffer"
  head_ready() & !needs_room()
==>
var e: entry_t;
var b: beat_t;
var keep: array[sq_index_t] of entry_t;
begin
  e := sq[0];
  b := beat_of(e.instr, e.access);
  assert wcb[b] = NINSTR | wcb[b] <= e.instr "an older store merges over a younger one";
  cover "an entry merges into a buffered beat" wcb[b] != NINSTR;
  cover "a beat is buffered again while its write is in flight" in_flight(b);
  wcb[b] := e.instr;
  left[e.instr][e.access] := true;

  undefine keep;
  for k: sq_index_t do
    if k + 1 < sq_count then keep[k] := sq[k + 1]; endif;
  end;
  sq := keep;
  sq_count := sq_count - 1;
end;

-- BUFFER AND MEMORY RULES

ruleset b: beat_t do
  rule "write a buffered beat"
    wcb[b] != NINSTR & table_count < NWR
    & (SECOND_WRITE_WAITS -> !in_flight(b))
    & (needs_room() | load_waits_on(b) | program_over())
  ==>
  begin
    table[table_count].beat := b;
    table[table_count].data := wcb[b];
    table[table_count].applied := false;
    table_count := table_count + 1;
    wcb[b] := NINSTR;
  end;
end;

ruleset k: wr_index_t do
  rule "memory applies a write"
    k < table_count & !table[k].applied
  ==>
  begin
    memory[table[k].beat] := table[k].data;
    table[k].applied := true;
  end;

  rule "acknowledge a write"
    k < table_count & table[k].applied
  ==>
  var keep: array[wr_index_t] of write_t;
  var n: wr_count_t;
  begin
    undefine keep;
    n := 0;
    for m: wr_index_t do
      if m < table_count & m != k then
        keep[n] := table[m];
        n := n + 1;
      endif;
    end;
    table := keep;
    table_count := n;
  end;
end;

rule "start again"
  all_clear()
==>
begin
  for b: beat_t do
    assert memory[b] = final_data(b) "memory ends with other data than the last store";
  end;
  restart();
end;

-- PROPERTIES

invariant "only committed stores are buffered or written"
  (forall b: beat_t do wcb[b] != NINSTR -> committed[wcb[b]] end)
  & forall k: wr_index_t do k < table_count -> committed[table[k].data] end;

invariant "one write per beat in flight"
  SECOND_WRITE_WAITS
  -> forall k: wr_index_t do
       forall m: wr_index_t do
         (k < m & m < table_count) -> table[k].beat != table[m].beat
       end
     end;

invariant "the store queue is in program order"
  forall k: sq_index_t do
    k + 1 < sq_count
    -> (sq[k].instr < sq[k + 1].instr
        | (sq[k].instr = sq[k + 1].instr & sq[k].access < sq[k + 1].access))
  end;

cover "a load waits on a younger store's entry"
  exists i: instr_t do
    load_next(i)
    & exists k: sq_index_t do
        k < sq_count & sq[k].instr > i & beat_of(sq[k].instr, sq[k].access) = beat_of(i, generated[i])
      end
  end;

cover "a load waits on a write in flight"
  exists i: instr_t do load_next(i) & in_flight(beat_of(i, generated[i])) end;

cover "a committed entry waits for its page answer"
  sq_count > 0 & committed[sq[0].instr]
  & probe[sq[0].instr][beat_of(sq[0].instr, sq[0].access)] = ASKED;

cover "a load waits for an older store to queue"
  exists i: instr_t do
    kind[i] = LOAD & !killed[i] & !dispatched[i] & load_pipe_free()
    & !range_clear(i)
  end;

cover "an index read waits on a load that writes its register"
  INDEXED -> (holder != NINSTR & !index_raw_clear(holder, index_read[holder]));

liveness "every program finishes"
  all_clear();
