-- Message-level model of the speculation, kill, fault and undo rules.
--
-- Covered: in-order issue and commit of three tags over three slots (tags
-- wrap, so a slot is reissued), speculative and non-speculative issue, undo
-- reservations at issue, WAW, WAR and RAW, per-bank write queues, the read
-- path's bypass merge of queued writes, save reads in flight to the undo
-- log, commit with late saves dropped, kill and fault with restore-pending
-- marking in one step, youngest-first drain with skipped younger restores,
-- and the reissue of a faulted tag.
--
-- Left out to stay within five minutes: cycle timing and rollback done
-- (see pipeline.m), refused requests, the load transfer buffer, cross-lane
-- reads, a second register and bank (pipeline.m has them), multi-group
-- operands, instructions with both a source and a destination, more than one write per (tag, group), more than one queued
-- write per bank, more than one save read in flight per bank, and writes
-- of zeros (NVALUE 1).
--
-- The register is one group of two elements of one bit, with its own bank
-- and sub-log. An instruction writes one bit, chosen at issue, to
-- every element it enables. The reference holds what no rollback can undo:
-- the writes of committed and non-speculative instructions, applied when
-- they are accepted, and the kept elements of a fault. Shadows hold the
-- accepted writes of every other instruction in flight.

const
  NTAG: 3;                              -- tags and scoreboard slots
  NWORD: 1;                             -- v0, the only register
  NELEM: 2;                             -- elements per group
  LOGCAP: 2;                            -- entries per sub-log
  QDEPTH: 1;                            -- write queue entries per bank
  MAXWRITES: 1;                         -- writes per (tag, group)
  NVALUE: 1;                            -- 1 writes only ones, 2 adds zeros

  -- Corrected rules. Set one to false to replay its counterexample.
  READ_MERGES_QUEUE: true;              -- read merges the queued writes of its row
  SKIP_NEEDS_COVER: true;               -- skip only restores an older one covers
  DRAIN_WAITS_SAVES: true;              -- drain waits for killed saves in flight

type
  tag_t: 0..NTAG-1;
  age_t: 0..NTAG-1;
  word_t: 0..NWORD-1;
  operand_t: 0..NWORD;                  -- NWORD means none
  elem_t: 0..NELEM-1;
  index_t: 0..NELEM-1;
  bit_t: 0..1;
  data_t: array[elem_t] of bit_t;
  mask_t: array[elem_t] of boolean;
  maskcode_t: 0..3;
  writes_t: 0..MAXWRITES;
  qindex_t: 0..QDEPTH-1;
  qcount_t: 0..QDEPTH;
  entry_t: 0..LOGCAP-1;
  used_t: 0..NTAG+LOGCAP+1;

  slot_t: record
    state: enum {VACANT, INFLIGHT, FAULTED};
    spec: boolean;
    committed: boolean;
    has_dst: boolean;
    dst: word_t;
    closed: boolean;
    writes: writes_t;
    save_asked: boolean;                -- a write with bytes was accepted
    bank_written: boolean;              -- ghost, such a write reached the bank
    held: boolean;                      -- reserved undo entry not yet used
    value: bit_t;                       -- bit written to enabled elements
    wrote: mask_t;                      -- ghost, elements accepted
    has_src: boolean;
    src: word_t;
    read: boolean;
  end;

  write_t: record
    tag: tag_t;
    mask: mask_t;
    value: bit_t;
    save: boolean;
  end;

  queue_t: record
    count: qcount_t;
    entry: array[qindex_t] of write_t;
  end;

  save_t: record                        -- old word on its way to the sub-log
    valid: boolean;
    tag: tag_t;
    data: data_t;
    killed: boolean;
    mask: mask_t;
  end;

  undo_t: record
    state: enum {FREE, LIVE, PENDING};
    tag: tag_t;
    data: data_t;
    mask: mask_t;
  end;

var
  slot: array[tag_t] of slot_t;
  next_tag: tag_t;
  kill_tag: tag_t;                      -- oldest tag of the running rollback
  bank: array[word_t] of data_t;
  queue: array[word_t] of queue_t;
  save: array[word_t] of save_t;
  undo: array[word_t] of array[entry_t] of undo_t;
  reference: array[word_t] of data_t;

-- AGES

function age(t: tag_t): age_t;
begin
  return (t + NTAG - next_tag) % NTAG;
end;

function kill_age(t: tag_t): age_t;
begin
  return (t + NTAG - kill_tag) % NTAG;
end;

function older(a: tag_t; b: tag_t): boolean;
begin
  return age(a) < age(b);
end;

function permanent(t: tag_t): boolean;
begin
  return slot[t].committed | !slot[t].spec;
end;

-- MASKS

function mask_of(code: maskcode_t): mask_t;
var m: mask_t;
var c: maskcode_t;
begin
  c := code;
  for e: elem_t do
    m[e] := c % 2 = 1;
    c := c / 2;
  end;
  return m;
end;

function mask_any(m: mask_t): boolean;
begin
  return exists e: elem_t do m[e] end;
end;

function mask_full(): mask_t;
var m: mask_t;
begin
  for e: elem_t do m[e] := true; end;
  return m;
end;

function mask_from(i: index_t): mask_t;
var m: mask_t;
begin
  for e: elem_t do m[e] := e >= i; end;
  return m;
end;

function mask_below(i: index_t): mask_t;
var m: mask_t;
begin
  for e: elem_t do m[e] := e < i; end;
  return m;
end;

function covers(a: mask_t; b: mask_t): boolean;
begin
  return forall e: elem_t do b[e] -> a[e] end;
end;

-- LOG AND QUEUE STATE

function row_pending(w: word_t): boolean;
begin
  return exists i: entry_t do undo[w][i].state = PENDING end;
end;

function killed_save(w: word_t): boolean;
begin
  return save[w].valid & save[w].killed;
end;

function draining(): boolean;
begin
  return exists w: word_t do row_pending(w) | killed_save(w) end;
end;

function used(w: word_t): used_t;
var n: used_t;
begin
  n := 0;
  for t: tag_t do
    if slot[t].state = INFLIGHT & slot[t].has_dst & slot[t].dst = w & slot[t].held then
      n := n + 1;
    endif;
  end;
  if save[w].valid then n := n + 1; endif;
  for i: entry_t do
    if undo[w][i].state != FREE then n := n + 1; endif;
  end;
  return n;
end;

function entries_of(t: tag_t; w: word_t; with_pending: boolean): used_t;
var n: used_t;
begin
  n := 0;
  for i: entry_t do
    if undo[w][i].state = LIVE & undo[w][i].tag = t then n := n + 1; endif;
    if with_pending & undo[w][i].state = PENDING & undo[w][i].tag = t then n := n + 1; endif;
  end;
  if save[w].valid & save[w].tag = t & (with_pending | !save[w].killed) then
    n := n + 1;
  endif;
  return n;
end;

function queued_of(t: tag_t): boolean;
begin
  return exists w: word_t do
           exists q: qindex_t do q < queue[w].count & queue[w].entry[q].tag = t end
         end;
end;

-- HAZARDS

function writer_open(x: tag_t; w: word_t): boolean;
begin
  return slot[x].state = INFLIGHT & slot[x].has_dst & slot[x].dst = w & !slot[x].closed;
end;

function reader_open(x: tag_t; w: word_t): boolean;
begin
  return slot[x].state = INFLIGHT & slot[x].has_src & slot[x].src = w & !slot[x].read;
end;

function write_ok(t: tag_t): boolean;
var w: word_t;
begin
  if !(slot[t].state = INFLIGHT & slot[t].has_dst) then return false; endif;
  if slot[t].closed then return false; endif;
  w := slot[t].dst;
  -- The unit reads its own source group before it overwrites it.
  if slot[t].has_src & slot[t].src = w & !slot[t].read then return false; endif;
  return queue[w].count < QDEPTH
         & forall x: tag_t do
             (x != t & older(x, t)) -> (!writer_open(x, w) & !reader_open(x, w))
           end;
end;

function read_ok(t: tag_t): boolean;
var w: word_t;
begin
  if !(slot[t].state = INFLIGHT & slot[t].has_src) then return false; endif;
  if slot[t].read then return false; endif;
  w := slot[t].src;
  return !row_pending(w)
         & forall x: tag_t do (x != t & older(x, t)) -> !writer_open(x, w) end;
end;

function oldest_uncommitted(t: tag_t): boolean;
begin
  return slot[t].state = INFLIGHT & !slot[t].committed
         & forall x: tag_t do
             (slot[x].state = INFLIGHT & older(x, t)) -> slot[x].committed
           end;
end;

function commit_ok(t: tag_t): boolean;
begin
  return oldest_uncommitted(t);
end;

function retire_ok(t: tag_t): boolean;
begin
  if slot[t].state = INFLIGHT then
    return slot[t].committed
           & (slot[t].has_dst -> slot[t].closed)
           & (slot[t].has_src -> slot[t].read)
           & !queued_of(t);
  elsif slot[t].state = FAULTED then
    return !queued_of(t)
           & forall w: word_t do entries_of(t, w, true) = 0 end;
  else
    return false;
  endif;
end;

function head_ok(w: word_t): boolean;
begin
  if queue[w].count = 0 then return false; endif;
  -- Restores go ahead of queued writes in their bank.
  if row_pending(w) then return false; endif;
  return queue[w].entry[0].save -> !save[w].valid;
end;

function restore_ok(w: word_t): boolean;
begin
  return row_pending(w) & (DRAIN_WAITS_SAVES -> !killed_save(w));
end;

function youngest_pending(w: word_t): entry_t;
var youngest: entry_t;
var found: boolean;
begin
  found := false;
  for i: entry_t do
    if undo[w][i].state = PENDING then
      if !found then
        youngest := i;
        found := true;
      elsif kill_age(undo[w][i].tag) > kill_age(undo[w][youngest].tag) then
        youngest := i;
      endif;
    endif;
  end;
  return youngest;
end;

-- A younger restore may be skipped when an older one of the word follows.
function skip_ok(w: word_t): boolean;
var y: entry_t;
begin
  y := youngest_pending(w);
  return exists i: entry_t do
           undo[w][i].state = PENDING & i != y
           & (SKIP_NEEDS_COVER -> covers(undo[w][i].mask, undo[w][y].mask))
         end;
end;

function issue_room(spec: boolean; dst: operand_t): boolean;
begin
  if spec & dst < NWORD then
    return used(dst) < LOGCAP;
  endif;
  return true;
end;

function issue_ok(spec: boolean; dst: operand_t): boolean;
begin
  return slot[next_tag].state = VACANT & !draining()
         & (!spec -> forall x: tag_t do slot[x].state = INFLIGHT -> slot[x].committed end)
         & issue_room(spec, dst);
end;

function internal_move(): boolean;
begin
  return exists w: word_t do head_ok(w) | save[w].valid | restore_ok(w) end
         | exists t: tag_t do slot[t].state = FAULTED & retire_ok(t) end;
end;

-- REFERENCE

function apply_shadow(v: data_t; t: tag_t; m: mask_t): data_t;
var r: data_t;
begin
  r := v;
  for e: elem_t do
    if m[e] & slot[t].wrote[e] then
      r[e] := slot[t].value;
    endif;
  end;
  return r;
end;

function expected(t: tag_t; w: word_t): data_t;
var v: data_t;
var x: tag_t;
begin
  v := reference[w];
  for a: age_t do
    x := (next_tag + a) % NTAG;
    if slot[x].state = INFLIGHT & older(x, t) & !permanent(x)
       & slot[x].has_dst & slot[x].dst = w then
      v := apply_shadow(v, x, mask_full());
    endif;
  end;
  return v;
end;

-- Value of word w once every restore is written and every uncommitted
-- speculative write is rolled back.
function settled(w: word_t): data_t;
var v: data_t;
var x: tag_t;
begin
  v := bank[w];
  if !isundefined(kill_tag) then
    for a := NTAG-1 to 0 by -1 do
      x := (kill_tag + a) % NTAG;
      for i: entry_t do
        if undo[w][i].state = PENDING & undo[w][i].tag = x then
          for e: elem_t do
            if undo[w][i].mask[e] then v[e] := undo[w][i].data[e]; endif;
          end;
        endif;
      end;
      if killed_save(w) & save[w].tag = x then
        for e: elem_t do
          if save[w].mask[e] then v[e] := save[w].data[e]; endif;
        end;
      endif;
    end;
  endif;
  for a := NTAG-1 to 0 by -1 do
    x := (next_tag + a) % NTAG;
    for i: entry_t do
      if undo[w][i].state = LIVE & undo[w][i].tag = x then v := undo[w][i].data; endif;
    end;
    if save[w].valid & !save[w].killed & save[w].tag = x then v := save[w].data; endif;
  end;
  return v;
end;

-- Complex function results are compared through a local, which the
-- generated verifier needs.
function settled_ok(w: word_t): boolean;
var v: data_t;
begin
  v := settled(w);
  return v = reference[w];
end;

-- The bank word with the queued writes to it laid over in queue order.
function merged(w: word_t): data_t;
var v: data_t;
begin
  v := bank[w];
  if READ_MERGES_QUEUE then
    for q: qindex_t do
      if q < queue[w].count then
        for e: elem_t do
          if queue[w].entry[q].mask[e] then v[e] := queue[w].entry[q].value; endif;
        end;
      endif;
    end;
  endif;
  return v;
end;

function read_value_ok(t: tag_t; w: word_t): boolean;
var v: data_t;
var seen: data_t;
begin
  v := expected(t, w);
  seen := merged(w);
  return v = seen;
end;

-- ACTIONS

procedure queue_pop(w: word_t);
begin
  for q: qindex_t do
    if q + 1 < queue[w].count then
      queue[w].entry[q] := queue[w].entry[q + 1];
    endif;
  end;
  queue[w].count := queue[w].count - 1;
  undefine queue[w].entry[queue[w].count];
end;

-- Trims the queued writes of t to elements below low, dropping empty ones.
procedure queue_trim(t: tag_t; low: index_t);
var kept: queue_t;
var entry: write_t;
begin
  for w: word_t do
    undefine kept;
    kept.count := 0;
    for q: qindex_t do
      if q < queue[w].count then
        entry := queue[w].entry[q];
        if entry.tag = t then
          for e: elem_t do
            if e >= low then entry.mask[e] := false; endif;
          end;
          entry.save := false;
        endif;
        if entry.tag != t | mask_any(entry.mask) then
          kept.entry[kept.count] := entry;
          kept.count := kept.count + 1;
        endif;
      endif;
    end;
    queue[w] := kept;
  end;
end;

procedure free_entry(w: word_t; i: entry_t);
begin
  undefine undo[w][i];
  undo[w][i].state := FREE;
end;

procedure clear_save(w: word_t);
begin
  undefine save[w];
  save[w].valid := false;
end;

procedure vacate(t: tag_t);
begin
  undefine slot[t];
  slot[t].state := VACANT;
end;

-- Marks the entries and saves in flight of t for restore of the masked
-- elements, and frees those with nothing to restore.
procedure mark_restore(t: tag_t; m: mask_t);
begin
  for w: word_t do
    for i: entry_t do
      if undo[w][i].state = LIVE & undo[w][i].tag = t then
        if mask_any(m) then
          undo[w][i].state := PENDING;
          undo[w][i].mask := m;
        else
          free_entry(w, i);
        endif;
      endif;
    end;
    if save[w].valid & save[w].tag = t then
      if mask_any(m) then
        save[w].killed := true;
        save[w].mask := m;
      else
        clear_save(w);
      endif;
    endif;
  end;
end;

procedure end_rollback();
begin
  if !draining() then
    undefine kill_tag;
  endif;
end;

-- Rolls back t and every younger tag, keeping elements below low of t for
-- a fault.
procedure roll_back(t: tag_t; fault: boolean; low: index_t);
var x: tag_t;
var first: age_t;
var w: word_t;
begin
  first := age(t);
  for a: age_t do
    x := (next_tag + a) % NTAG;
    if a >= first & slot[x].state = INFLIGHT then
      if x = t & fault then
        queue_trim(x, low);
        mark_restore(x, mask_from(low));
        if slot[x].has_dst & slot[x].spec then
          w := slot[x].dst;
          reference[w] := apply_shadow(reference[w], x, mask_below(low));
        endif;
        undefine slot[x];
        slot[x].state := FAULTED;
      else
        queue_trim(x, 0);
        mark_restore(x, mask_full());
        vacate(x);
      endif;
    endif;
  end;
  next_tag := t;
  kill_tag := t;
end;

-- RULES

ruleset spec: boolean; dst: operand_t; src: operand_t; value: bit_t do
  rule "issue"
    issue_ok(spec, dst) & ((dst = NWORD) != (src = NWORD)) & value + NVALUE >= 2
  ==>
  begin
    undefine slot[next_tag];
    slot[next_tag].state := INFLIGHT;
    slot[next_tag].spec := spec;
    slot[next_tag].committed := false;
    slot[next_tag].has_dst := dst < NWORD;
    if dst < NWORD then
      slot[next_tag].dst := dst;
      slot[next_tag].closed := false;
      slot[next_tag].writes := 0;
      slot[next_tag].save_asked := false;
      slot[next_tag].bank_written := false;
      slot[next_tag].held := spec;
      slot[next_tag].value := value;
      for e: elem_t do slot[next_tag].wrote[e] := false; end;
    endif;
    slot[next_tag].has_src := src < NWORD;
    if src < NWORD then
      slot[next_tag].src := src;
      slot[next_tag].read := false;
    endif;
    next_tag := (next_tag + 1) % NTAG;
  end;
end;

ruleset t: tag_t; code: maskcode_t; last: boolean do
  rule "write"
    write_ok(t)
    & (slot[t].writes = MAXWRITES - 1 -> last)
  ==>
  var w: word_t;
  var m: mask_t;
  var entry: write_t;
  begin
    w := slot[t].dst;
    m := mask_of(code);
    entry.tag := t;
    entry.mask := m;
    entry.value := slot[t].value;
    entry.save := slot[t].spec & !slot[t].committed & !slot[t].save_asked & mask_any(m);
    if mask_any(m) then slot[t].save_asked := true; endif;
    queue[w].entry[queue[w].count] := entry;
    queue[w].count := queue[w].count + 1;
    for e: elem_t do
      if m[e] then
        slot[t].wrote[e] := true;
        if permanent(t) then reference[w][e] := slot[t].value; endif;
      endif;
    end;
    slot[t].writes := slot[t].writes + 1;
    if last then slot[t].closed := true; endif;
  end;
end;

ruleset t: tag_t do
  rule "read"
    read_ok(t)
  ==>
  var w: word_t;
  begin
    w := slot[t].src;
    assert read_value_ok(t, w) "read returns the program-order value";
    assert forall x: tag_t do
             (slot[x].state = INFLIGHT & older(t, x) & slot[x].has_dst & slot[x].dst = w)
             -> slot[x].writes = 0
           end "read after a younger write";
    slot[t].read := true;
  end;

  rule "commit"
    commit_ok(t)
  ==>
  var w: word_t;
  begin
    slot[t].committed := true;
    if slot[t].has_dst then
      w := slot[t].dst;
      if slot[t].spec then
        reference[w] := apply_shadow(reference[w], t, mask_full());
      endif;
      slot[t].held := false;
    endif;
    for v: word_t do
      for i: entry_t do
        if undo[v][i].state = LIVE & undo[v][i].tag = t then free_entry(v, i); endif;
      end;
      if save[v].valid & save[v].tag = t then
        assert !save[v].killed "commit of a killed save";
        clear_save(v);
      endif;
      for q: qindex_t do
        if q < queue[v].count & queue[v].entry[q].tag = t then
          queue[v].entry[q].save := false;
        endif;
      end;
    end;
  end;

  rule "kill"
    slot[t].state = INFLIGHT & !slot[t].committed & slot[t].spec
    & !draining()
  ==>
  begin
    roll_back(t, false, 0);
  end;

  rule "retire"
    retire_ok(t)
  ==>
  begin
    vacate(t);
  end;
end;

-- A fault is taken only for the oldest uncommitted tag, once every group
-- with elements below i is closed. A non-speculative instruction has
-- written nothing at or above i.
ruleset t: tag_t; i: index_t do
  rule "fault"
    oldest_uncommitted(t) & !draining()
    & (i > 0 & slot[t].has_dst -> slot[t].closed)
    & (!slot[t].spec & slot[t].has_dst
       -> forall e: elem_t do e >= i -> !slot[t].wrote[e] end)
  ==>
  begin
    roll_back(t, true, i);
  end;
end;

ruleset w: word_t do
  rule "bank write"
    head_ok(w)
  ==>
  var entry: write_t;
  var old: data_t;
  begin
    entry := queue[w].entry[0];
    old := bank[w];
    for e: elem_t do
      if entry.mask[e] then bank[w][e] := entry.value; endif;
    end;
    if entry.save then
      assert slot[entry.tag].state = INFLIGHT & slot[entry.tag].spec
             & !slot[entry.tag].committed "save of a settled tag";
      assert slot[entry.tag].held "save without a reservation";
      assert entries_of(entry.tag, w, true) = 0 "second save of one (tag, group)";
      slot[entry.tag].held := false;
      save[w].valid := true;
      save[w].tag := entry.tag;
      save[w].data := old;
      save[w].killed := false;
    endif;
    if slot[entry.tag].state = INFLIGHT & !permanent(entry.tag) & mask_any(entry.mask) then
      slot[entry.tag].bank_written := true;
    endif;
    queue_pop(w);
  end;

  rule "save lands"
    save[w].valid
  ==>
  var slot_found: boolean;
  begin
    slot_found := false;
    for i: entry_t do
      if !slot_found & undo[w][i].state = FREE then
        slot_found := true;
        undo[w][i].tag := save[w].tag;
        undo[w][i].data := save[w].data;
        if save[w].killed then
          undo[w][i].state := PENDING;
          undo[w][i].mask := save[w].mask;
        else
          undo[w][i].state := LIVE;
          undo[w][i].mask := mask_full();
        endif;
      endif;
    end;
    assert slot_found "save finds no free undo entry";
    clear_save(w);
  end;

  rule "restore"
    restore_ok(w)
  ==>
  var youngest: entry_t;
  begin
    youngest := youngest_pending(w);
    for e: elem_t do
      if undo[w][youngest].mask[e] then bank[w][e] := undo[w][youngest].data[e]; endif;
    end;
    free_entry(w, youngest);
    end_rollback();
  end;

  rule "skip restore"
    restore_ok(w) & skip_ok(w)
  ==>
  begin
    free_entry(w, youngest_pending(w));
    end_rollback();
  end;
end;

startstate
begin
  for t: tag_t do vacate(t); end;
  next_tag := 0;
  undefine kill_tag;
  for w: word_t do
    for e: elem_t do
      bank[w][e] := 0;
      reference[w][e] := 0;
    end;
    undefine queue[w];
    queue[w].count := 0;
    clear_save(w);
    for i: entry_t do free_entry(w, i); end;
  end;
end;

-- INVARIANTS

invariant "architectural state matches the reference"
  forall w: word_t do queue[w].count = 0 -> settled_ok(w) end;

invariant "quiet block holds the reference"
  (forall t: tag_t do slot[t].state = VACANT end & !draining()
   & forall w: word_t do queue[w].count = 0 end)
  -> forall w: word_t do bank[w] = reference[w] end;

invariant "one saved entry per speculative (tag, group)"
  forall t: tag_t do
    (slot[t].state = INFLIGHT & !permanent(t) & slot[t].has_dst)
    -> entries_of(t, slot[t].dst, true) = (slot[t].bank_written ? 1 : 0)
  end;

invariant "an entry belongs to one (tag, group)"
  forall t: tag_t do forall w: word_t do entries_of(t, w, true) <= 1 end end;

invariant "reservations fit the sub-log"
  forall w: word_t do used(w) <= LOGCAP end;

invariant "oldest instruction can move"
  forall t: tag_t do
    (slot[t].state = INFLIGHT
     & forall x: tag_t do slot[x].state = INFLIGHT -> !older(x, t) end)
    -> (internal_move() | commit_ok(t) | retire_ok(t) | write_ok(t) | read_ok(t))
  end;

invariant "issue can resume"
  (forall t: tag_t do slot[t].state != INFLIGHT end & !internal_move())
  -> issue_ok(false, NWORD);
