-- Cycle model of the bank write queues, save reads and undo sub-logs.
--
-- Covered: three tags over three slots, registers of two groups in two
-- banks (v0 in banks 0 and 1, v1 in banks 1 and 0, one row each), one undo
-- entry per sub-log with reservations at issue, flow-through bank write
-- queues, the save read in the bank's read slot with the old word landing
-- in the sub-log one cycle later, commit, kill and fault marking entries
-- restore-pending in one step, one restore or skip per sub-log per cycle
-- youngest first, restores ahead of queued writes, reads and saves of a row
-- with a restore pending held, rollback done a fixed number of cycles after
-- the kill, the reissue of a faulted tag, and the read path's bypass merge
-- of queued writes with the bank read a cycle after the grant.
--
-- Left out to stay within five minutes: two outside requests in one cycle,
-- refused requests, the load transfer buffer, cross-lane reads, read
-- arbitration between ports, partial element masks inside a group (see
-- message.m), more than one write per (tag, group), instructions with both
-- a source and a destination, a fault at element 0 of a speculative tag,
-- and writes of zeros (NVALUE 1).
--
-- A group holds one element of one bit, so a fault at element 1 keeps group
-- 0. The reference holds what no rollback can undo, as in message.m.

const
  NTAG: 3;                              -- tags and scoreboard slots
  NREG: 2;                              -- v0 and v1
  NGROUP: 2;                            -- groups per register
  NWORD: 4;
  NBANK: 2;
  LOGCAP: 1;                            -- entries per sub-log
  QDEPTH: 1;                            -- write queue entries per bank
  RBDELAY: 1;                           -- cycles from kill to rollback done
  NVALUE: 1;                            -- 1 writes only ones, 2 adds zeros

  -- Corrected rules. Set one to false to replay its counterexample.
  -- At one entry per sub-log a restore holds its bank's queue for a single
  -- cycle, and a read finds the bank a cycle after its grant, so the read
  -- sees the write that waited even without the merge. The merge switch
  -- only matters once two restores hold one bank, which takes four tags and
  -- LOGCAP 2 (message.m shows the race).
  READ_MERGES_QUEUE: true;              -- read merges the queued writes of its row
  -- One entry per sub-log never holds a restore and a save of one bank at
  -- once, so this switch only matters with LOGCAP 2 (message.m shows it).
  DRAIN_WAITS_SAVES: true;              -- drain waits for killed saves in flight
  FREE_KEPT_AT_FAULT: true;             -- a fault frees the kept groups' entries

type
  tag_t: 0..NTAG-1;
  age_t: 0..NTAG-1;
  reg_t: 0..NREG-1;
  operand_t: 0..NREG;                   -- NREG means none
  group_t: 0..NGROUP-1;
  next_group_t: 0..NGROUP;
  index_t: 0..NGROUP-1;
  word_t: 0..NWORD-1;
  bank_t: 0..NBANK-1;
  bit_t: 0..1;
  entry_t: 0..LOGCAP-1;
  qcount_t: 0..QDEPTH;
  qindex_t: 0..QDEPTH-1;
  used_t: 0..NTAG+LOGCAP+2;
  delay_t: 0..RBDELAY;
  kill_t: 0..2;                         -- none, kill, fault

  slot_t: record
    state: enum {VACANT, INFLIGHT, FAULTED};
    spec: boolean;
    committed: boolean;
    value: bit_t;
    has_dst: boolean;
    dst: reg_t;
    closed: array[group_t] of boolean;
    wrote: array[group_t] of boolean;   -- ghost, enabled write accepted
    bank_written: array[group_t] of boolean; -- ghost, it reached the bank
    held: array[group_t] of boolean;    -- reserved undo entry not yet used
    has_src: boolean;
    src: reg_t;
    next_read: next_group_t;
  end;

  write_t: record
    tag: tag_t;
    word: word_t;
    enable: boolean;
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
    word: word_t;
    data: bit_t;
    killed: boolean;
  end;

  undo_t: record
    state: enum {FREE, LIVE, PENDING};
    tag: tag_t;
    word: word_t;
    data: bit_t;
  end;

var
  slot: array[tag_t] of slot_t;
  next_tag: tag_t;
  kill_tag: tag_t;
  rollback_count: delay_t;              -- cycles to rollback done, 0 idle
  bank: array[word_t] of bit_t;
  queue: array[bank_t] of queue_t;
  save: array[bank_t] of save_t;
  undo: array[bank_t] of array[entry_t] of undo_t;
  reference: array[word_t] of bit_t;

-- BANK MAP

function word_of(r: reg_t; g: group_t): word_t;
begin
  return r * NGROUP + g;
end;

function bank_of(w: word_t): bank_t;
begin
  return (w + w / NGROUP) % NBANK;
end;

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

-- LOG AND QUEUE STATE

function word_pending(w: word_t): boolean;
begin
  return exists i: entry_t do
           undo[bank_of(w)][i].state = PENDING & undo[bank_of(w)][i].word = w
         end;
end;

function bank_pending(b: bank_t): boolean;
begin
  return exists i: entry_t do undo[b][i].state = PENDING end;
end;

function killed_save(b: bank_t): boolean;
begin
  return save[b].valid & save[b].killed;
end;

function draining(): boolean;
begin
  return exists b: bank_t do bank_pending(b) | killed_save(b) end;
end;

function word_queued(w: word_t): boolean;
begin
  return exists q: qindex_t do
           q < queue[bank_of(w)].count & queue[bank_of(w)].entry[q].word = w
         end;
end;

function queued_of(t: tag_t): boolean;
begin
  return exists b: bank_t do
           exists q: qindex_t do q < queue[b].count & queue[b].entry[q].tag = t end
         end;
end;

function used(b: bank_t): used_t;
var n: used_t;
begin
  n := 0;
  for t: tag_t do
    if slot[t].state = INFLIGHT & slot[t].has_dst then
      for g: group_t do
        if slot[t].held[g] & bank_of(word_of(slot[t].dst, g)) = b then n := n + 1; endif;
      end;
    endif;
  end;
  if save[b].valid then n := n + 1; endif;
  for i: entry_t do
    if undo[b][i].state != FREE then n := n + 1; endif;
  end;
  return n;
end;

function entries_of(t: tag_t; w: word_t): used_t;
var n: used_t;
var b: bank_t;
begin
  n := 0;
  b := bank_of(w);
  for i: entry_t do
    if undo[b][i].state != FREE & undo[b][i].tag = t & undo[b][i].word = w then
      n := n + 1;
    endif;
  end;
  if save[b].valid & save[b].tag = t & save[b].word = w then n := n + 1; endif;
  return n;
end;

-- HAZARDS

function writer_open(x: tag_t; w: word_t): boolean;
begin
  return slot[x].state = INFLIGHT & slot[x].has_dst & w / NGROUP = slot[x].dst
         & !slot[x].closed[w % NGROUP];
end;

function reader_open(x: tag_t; w: word_t): boolean;
begin
  return slot[x].state = INFLIGHT & slot[x].has_src & w / NGROUP = slot[x].src
         & slot[x].next_read <= w % NGROUP;
end;

function write_ok(t: tag_t; g: group_t): boolean;
var w: word_t;
begin
  if !(slot[t].state = INFLIGHT & slot[t].has_dst) then return false; endif;
  if slot[t].closed[g] then return false; endif;
  w := word_of(slot[t].dst, g);
  return queue[bank_of(w)].count < QDEPTH
         & forall x: tag_t do
             (x != t & older(x, t)) -> (!writer_open(x, w) & !reader_open(x, w))
           end;
end;

-- A save read takes the read slot of its bank in the same cycle.
function head_ok(b: bank_t): boolean;
begin
  if queue[b].count = 0 | bank_pending(b) then return false; endif;
  return !queue[b].entry[0].save | !word_pending(queue[b].entry[0].word);
end;

function read_ok(t: tag_t): boolean;
var w: word_t;
begin
  if !(slot[t].state = INFLIGHT & slot[t].has_src) then return false; endif;
  if slot[t].next_read = NGROUP then return false; endif;
  w := word_of(slot[t].src, slot[t].next_read);
  return !word_pending(w)
         & forall x: tag_t do (x != t & older(x, t)) -> !writer_open(x, w) end;
end;

function oldest_uncommitted(t: tag_t): boolean;
begin
  return slot[t].state = INFLIGHT & !slot[t].committed
         & forall x: tag_t do
             (slot[x].state = INFLIGHT & older(x, t)) -> slot[x].committed
           end;
end;

function retire_ok(t: tag_t): boolean;
begin
  if slot[t].state = INFLIGHT then
    return slot[t].committed
           & (slot[t].has_dst -> forall g: group_t do slot[t].closed[g] end)
           & (slot[t].has_src -> slot[t].next_read = NGROUP)
           & !queued_of(t);
  elsif slot[t].state = FAULTED then
    return !queued_of(t) & forall w: word_t do entries_of(t, w) = 0 end;
  else
    return false;
  endif;
end;

function issue_ok(spec: boolean; dst: operand_t): boolean;
begin
  if !(slot[next_tag].state = VACANT & rollback_count = 0 & !draining()) then
    return false;
  endif;
  if !spec & exists x: tag_t do slot[x].state = INFLIGHT & !slot[x].committed end then
    return false;
  endif;
  if spec & dst < NREG then
    -- v0 and v1 both put one group in each sub-log
    return forall b: bank_t do used(b) < LOGCAP end;
  endif;
  return true;
end;

function drain_ok(b: bank_t): boolean;
begin
  return bank_pending(b) & (DRAIN_WAITS_SAVES -> !killed_save(b));
end;

-- REFERENCE

function expected(t: tag_t; w: word_t): bit_t;
var v: bit_t;
var x: tag_t;
begin
  v := reference[w];
  for a: age_t do
    x := (next_tag + a) % NTAG;
    if slot[x].state = INFLIGHT & older(x, t) & !permanent(x)
       & slot[x].has_dst & w / NGROUP = slot[x].dst & slot[x].wrote[w % NGROUP] then
      v := slot[x].value;
    endif;
  end;
  return v;
end;

-- The bank word with the enabled queued writes to it laid over in queue
-- order, which includes the head written to the bank in the same cycle.
function merged(w: word_t): bit_t;
var v: bit_t;
var b: bank_t;
begin
  v := bank[w];
  b := bank_of(w);
  if READ_MERGES_QUEUE then
    for q: qindex_t do
      if q < queue[b].count & queue[b].entry[q].word = w & queue[b].entry[q].enable then
        v := queue[b].entry[q].value;
      endif;
    end;
  endif;
  return v;
end;

-- Value of word w once every restore is written and every uncommitted
-- speculative write is rolled back.
function settled(w: word_t): bit_t;
var v: bit_t;
var x: tag_t;
var b: bank_t;
begin
  v := bank[w];
  b := bank_of(w);
  if !isundefined(kill_tag) then
    for a := NTAG-1 to 0 by -1 do
      x := (kill_tag + a) % NTAG;
      for i: entry_t do
        if undo[b][i].state = PENDING & undo[b][i].tag = x & undo[b][i].word = w then
          v := undo[b][i].data;
        endif;
      end;
      if killed_save(b) & save[b].tag = x & save[b].word = w then v := save[b].data; endif;
    end;
  endif;
  for a := NTAG-1 to 0 by -1 do
    x := (next_tag + a) % NTAG;
    for i: entry_t do
      if undo[b][i].state = LIVE & undo[b][i].tag = x & undo[b][i].word = w then
        v := undo[b][i].data;
      endif;
    end;
    if save[b].valid & !save[b].killed & save[b].tag = x & save[b].word = w then
      v := save[b].data;
    endif;
  end;
  return v;
end;

-- ACTIONS

procedure free_entry(b: bank_t; i: entry_t);
begin
  undefine undo[b][i];
  undo[b][i].state := FREE;
end;

procedure clear_save(b: bank_t);
begin
  undefine save[b];
  save[b].valid := false;
end;

procedure vacate(t: tag_t);
begin
  undefine slot[t];
  slot[t].state := VACANT;
end;

procedure queue_pop(b: bank_t);
begin
  for q: qindex_t do
    if q + 1 < queue[b].count then queue[b].entry[q] := queue[b].entry[q + 1]; endif;
  end;
  queue[b].count := queue[b].count - 1;
  undefine queue[b].entry[queue[b].count];
end;

-- Drops the queued writes of t to groups at or above low and clears the
-- save requests of the rest.
procedure queue_trim(t: tag_t; low: index_t);
var kept: queue_t;
var entry: write_t;
begin
  for b: bank_t do
    undefine kept;
    kept.count := 0;
    for q: qindex_t do
      if q < queue[b].count then
        entry := queue[b].entry[q];
        if entry.tag != t | entry.word % NGROUP < low then
          if entry.tag = t then entry.save := false; endif;
          kept.entry[kept.count] := entry;
          kept.count := kept.count + 1;
        endif;
      endif;
    end;
    queue[b] := kept;
  end;
end;

procedure commit(t: tag_t);
begin
  slot[t].committed := true;
  if slot[t].has_dst then
    for g: group_t do
      if slot[t].spec & slot[t].wrote[g] then
        reference[word_of(slot[t].dst, g)] := slot[t].value;
      endif;
      slot[t].held[g] := false;
    end;
  endif;
  for b: bank_t do
    for i: entry_t do
      if undo[b][i].state = LIVE & undo[b][i].tag = t then free_entry(b, i); endif;
    end;
    if save[b].valid & save[b].tag = t then
      assert !save[b].killed "commit of a killed save";
      clear_save(b);
    endif;
    for q: qindex_t do
      if q < queue[b].count & queue[b].entry[q].tag = t then
        queue[b].entry[q].save := false;
      endif;
    end;
  end;
end;

-- Marks the entries and saves in flight of t at groups from low for
-- restore, and frees the entries of kept groups.
procedure mark_restore(t: tag_t; low: index_t);
begin
  for b: bank_t do
    for i: entry_t do
      if undo[b][i].state = LIVE & undo[b][i].tag = t then
        if undo[b][i].word % NGROUP >= low then
          undo[b][i].state := PENDING;
        elsif FREE_KEPT_AT_FAULT then
          free_entry(b, i);
        endif;
      endif;
    end;
    if save[b].valid & save[b].tag = t then
      if save[b].word % NGROUP >= low then
        save[b].killed := true;
      else
        clear_save(b);
      endif;
    endif;
  end;
end;

procedure roll_back(t: tag_t; fault: boolean; low: index_t);
var x: tag_t;
var first: age_t;
begin
  first := age(t);
  for a: age_t do
    x := (next_tag + a) % NTAG;
    if a >= first & slot[x].state = INFLIGHT then
      if x = t & fault then
        queue_trim(x, low);
        mark_restore(x, low);
        if slot[x].has_dst & slot[x].spec then
          for g: group_t do
            if g < low & slot[x].wrote[g] then
              reference[word_of(slot[x].dst, g)] := slot[x].value;
            endif;
          end;
        endif;
        undefine slot[x];
        slot[x].state := FAULTED;
      else
        queue_trim(x, 0);
        mark_restore(x, 0);
        vacate(x);
      endif;
    endif;
  end;
  next_tag := t;
  kill_tag := t;
  rollback_count := RBDELAY;
end;

-- Writes or skips the youngest restore of sub-log b.
procedure drain(b: bank_t);
var y: entry_t;
var found: boolean;
var covered: boolean;
begin
  found := false;
  for i: entry_t do
    if undo[b][i].state = PENDING then
      if !found then
        y := i;
        found := true;
      elsif kill_age(undo[b][i].tag) > kill_age(undo[b][y].tag) then
        y := i;
      endif;
    endif;
  end;
  covered := exists i: entry_t do
               i != y & undo[b][i].state = PENDING & undo[b][i].word = undo[b][y].word
             end;
  if !covered then bank[undo[b][y].word] := undo[b][y].data; endif;
  free_entry(b, y);
end;

-- CYCLE
--
-- One clock cycle with at most one request from outside (an issue, a
-- commit, a kill or fault, a write or a read), while the queues, saves and
-- drain run every cycle. Every decision uses the state at the start of the
-- cycle, and a write accepted in the cycle reaches its bank in it when the
-- queue is empty. A read is checked against the bank and queue at the end
-- of its grant cycle, where the bank read and the merge find them.

procedure cycle(
  issue: boolean; spec: boolean; dst: operand_t; src: operand_t; value: bit_t;
  commit_req: boolean;
  kill_req: kill_t; kill_target: tag_t; fault_index: index_t;
  write_req: boolean; write_tag: tag_t; write_group: group_t; write_enable: boolean;
  read_req: boolean; read_tag: tag_t);
  var w: word_t;
  var b: bank_t;
  var entry: write_t;
  var head: array[bank_t] of boolean;
  var restoring: array[bank_t] of boolean;
  var landing: array[bank_t] of save_t;
  var commit_tag: tag_t;
  var found: boolean;
  var reading: boolean;
  var read_word: word_t;
  var read_expect: bit_t;
  begin
    -- decisions on the state at the start of the cycle
    for c: bank_t do
      head[c] := head_ok(c);
      restoring[c] := bank_pending(c);
    end;
    for c: bank_t do landing[c] := save[c]; clear_save(c); end;

    -- READ GRANT
    reading := false;
    if read_req then
      w := word_of(slot[read_tag].src, slot[read_tag].next_read);
      -- a save read in the bank this cycle takes the read slot
      if !(head[bank_of(w)] & queue[bank_of(w)].entry[0].save) then
        reading := true;
        read_word := w;
        read_expect := expected(read_tag, w);
        assert forall x: tag_t do
                 (slot[x].state = INFLIGHT & older(read_tag, x) & slot[x].has_dst
                  & w / NGROUP = slot[x].dst) -> !slot[x].wrote[w % NGROUP]
               end "read after a younger write";
        slot[read_tag].next_read := slot[read_tag].next_read + 1;
      endif;
    endif;

    -- DRAIN
    for c: bank_t do
      if drain_ok(c) then drain(c); endif;
    end;

    -- WRITE PORT
    if write_req then
      w := word_of(slot[write_tag].dst, write_group);
      b := bank_of(w);
      entry.tag := write_tag;
      entry.word := w;
      entry.enable := write_enable;
      entry.value := slot[write_tag].value;
      entry.save := slot[write_tag].spec & !slot[write_tag].committed & write_enable;
      queue[b].entry[queue[b].count] := entry;
      queue[b].count := queue[b].count + 1;
      if write_enable then
        slot[write_tag].wrote[write_group] := true;
        if permanent(write_tag) then reference[w] := slot[write_tag].value; endif;
      endif;
      slot[write_tag].closed[write_group] := true;
      -- an empty queue passes the write to its bank in the same cycle
      if queue[b].count = 1 & !restoring[b]
         & (!entry.save | !word_pending(w)) then
        head[b] := true;
      endif;
    endif;

    -- BANK WRITES AND SAVE READS
    for c: bank_t do
      if head[c] then
        entry := queue[c].entry[0];
        if entry.save then
          assert slot[entry.tag].state = INFLIGHT & slot[entry.tag].spec
                 & !slot[entry.tag].committed "save of a settled tag";
          assert slot[entry.tag].held[entry.word % NGROUP] "save without a reservation";
          assert entries_of(entry.tag, entry.word) = 0
                 & !(landing[c].valid & landing[c].tag = entry.tag & landing[c].word = entry.word)
                 "second save of one (tag, group)";
          slot[entry.tag].held[entry.word % NGROUP] := false;
          save[c].valid := true;
          save[c].tag := entry.tag;
          save[c].word := entry.word;
          save[c].data := bank[entry.word];
          save[c].killed := false;
        endif;
        if entry.enable then
          bank[entry.word] := entry.value;
          if slot[entry.tag].state = INFLIGHT & !permanent(entry.tag) then
            slot[entry.tag].bank_written[entry.word % NGROUP] := true;
          endif;
        endif;
        queue_pop(c);
      endif;
    end;

    -- SAVES LAND
    for c: bank_t do
      if landing[c].valid then
        found := false;
        for i: entry_t do
          if !found & undo[c][i].state = FREE then
            found := true;
            undo[c][i].tag := landing[c].tag;
            undo[c][i].word := landing[c].word;
            undo[c][i].data := landing[c].data;
            undo[c][i].state := landing[c].killed ? PENDING : LIVE;
          endif;
        end;
        assert found "save finds no free undo entry";
      endif;
    end;

    -- BANK READ AND MERGE
    if reading then
      assert merged(read_word) = read_expect "read returns the program-order value";
    endif;

    -- COMMIT
    if commit_req then
      for t: tag_t do
        if oldest_uncommitted(t) then commit_tag := t; endif;
      end;
      commit(commit_tag);
    endif;

    -- KILL AND FAULT
    if kill_req != 0 then
      roll_back(kill_target, kill_req = 2, fault_index);
    elsif rollback_count > 0 then
      rollback_count := rollback_count - 1;
    endif;
    if rollback_count = 0 & !draining() then undefine kill_tag; endif;

    -- ISSUE
    if issue then
      undefine slot[next_tag];
      slot[next_tag].state := INFLIGHT;
      slot[next_tag].spec := spec;
      slot[next_tag].committed := false;
      slot[next_tag].has_dst := dst < NREG;
      slot[next_tag].value := value;
      if dst < NREG then
        slot[next_tag].dst := dst;
        for g: group_t do
          slot[next_tag].closed[g] := false;
          slot[next_tag].wrote[g] := false;
          slot[next_tag].bank_written[g] := false;
          slot[next_tag].held[g] := spec;
        end;
      endif;
      slot[next_tag].has_src := src < NREG;
      if src < NREG then
        slot[next_tag].src := src;
        slot[next_tag].next_read := 0;
      endif;
      next_tag := (next_tag + 1) % NTAG;
    endif;

    -- RETIRE
    for t: tag_t do
      if retire_ok(t) then vacate(t); endif;
    end;
  end;

rule "idle cycle"
  true
==>
begin
  cycle(false, false, NREG, NREG, 0, false, 0, 0, 0, false, 0, 0, false, false, 0);
end;

ruleset spec: boolean; dst: operand_t; src: operand_t; value: bit_t do
  rule "issue"
    ((dst = NREG) != (src = NREG)) & value + NVALUE >= 2 & issue_ok(spec, dst)
  ==>
  begin
    cycle(true, spec, dst, src, value, false, 0, 0, 0, false, 0, 0, false, false, 0);
  end;
end;

rule "commit"
  exists t: tag_t do oldest_uncommitted(t) end
==>
begin
  cycle(false, false, NREG, NREG, 0, true, 0, 0, 0, false, 0, 0, false, false, 0);
end;

ruleset t: tag_t do
  rule "kill"
    slot[t].state = INFLIGHT & !slot[t].committed & slot[t].spec
    & rollback_count = 0 & !draining()
  ==>
  begin
    cycle(false, false, NREG, NREG, 0, false, 1, t, 0, false, 0, 0, false, false, 0);
  end;

  rule "read"
    read_ok(t)
  ==>
  begin
    cycle(false, false, NREG, NREG, 0, false, 0, 0, 0, false, 0, 0, false, true, t);
  end;
end;

-- A fault is taken only for the oldest uncommitted tag, once every group
-- below i is closed. A non-speculative instruction has written nothing at
-- or above i.
ruleset t: tag_t; i: index_t do
  rule "fault"
    oldest_uncommitted(t) & rollback_count = 0 & !draining() & (slot[t].spec -> i > 0)
    & (slot[t].has_dst -> forall g: group_t do g < i -> slot[t].closed[g] end)
    & (!slot[t].spec & slot[t].has_dst
       -> forall g: group_t do g >= i -> !slot[t].wrote[g] end)
  ==>
  begin
    cycle(false, false, NREG, NREG, 0, false, 2, t, i, false, 0, 0, false, false, 0);
  end;
end;

ruleset t: tag_t; g: group_t; enable: boolean do
  rule "write"
    write_ok(t, g)
  ==>
  begin
    cycle(false, false, NREG, NREG, 0, false, 0, 0, 0, true, t, g, enable, false, 0);
  end;
end;

startstate
begin
  for t: tag_t do vacate(t); end;
  next_tag := 0;
  undefine kill_tag;
  rollback_count := 0;
  for w: word_t do
    bank[w] := 0;
    reference[w] := 0;
  end;
  for b: bank_t do
    undefine queue[b];
    queue[b].count := 0;
    clear_save(b);
    for i: entry_t do free_entry(b, i); end;
  end;
end;

-- INVARIANTS

function settled_ok(w: word_t): boolean;
begin
  return settled(w) = reference[w];
end;

invariant "architectural state matches the reference"
  forall w: word_t do !word_queued(w) -> settled_ok(w) end;

invariant "quiet block holds the reference"
  (forall t: tag_t do slot[t].state = VACANT end & !draining()
   & forall b: bank_t do queue[b].count = 0 end)
  -> forall w: word_t do bank[w] = reference[w] end;

invariant "one saved entry per speculative (tag, group)"
  forall t: tag_t do
    (slot[t].state = INFLIGHT & !permanent(t) & slot[t].has_dst)
    -> forall g: group_t do
         entries_of(t, word_of(slot[t].dst, g)) = (slot[t].bank_written[g] ? 1 : 0)
       end
  end;

invariant "an entry belongs to one (tag, group)"
  forall t: tag_t do forall w: word_t do entries_of(t, w) <= 1 end end;

invariant "an entry has an owner"
  forall b: bank_t do
    forall i: entry_t do
      (undo[b][i].state = LIVE
       -> (slot[undo[b][i].tag].state = INFLIGHT & !permanent(undo[b][i].tag)))
      & (undo[b][i].state != FREE -> bank_of(undo[b][i].word) = b)
    end
  end;

invariant "reservations fit the sub-log"
  forall b: bank_t do used(b) <= LOGCAP end;

-- Every other move of the oldest instruction is a request that the cycle
-- rule offers whenever this holds, and the block's own work (queues,
-- saves, drain, rollback done) ends by itself.
invariant "oldest instruction can move"
  forall t: tag_t do
    (slot[t].state = INFLIGHT
     & forall x: tag_t do slot[x].state = INFLIGHT -> !older(x, t) end)
    -> (oldest_uncommitted(t) | retire_ok(t) | read_ok(t)
        | exists g: group_t do write_ok(t, g) end
        | exists b: bank_t do queue[b].count > 0 | save[b].valid end
        | draining() | rollback_count > 0)
  end;

invariant "issue can resume"
  (forall t: tag_t do slot[t].state != INFLIGHT end & !draining() & rollback_count = 0
   & forall b: bank_t do queue[b].count = 0 & !save[b].valid end)
  -> (issue_ok(false, NREG) | exists t: tag_t do retire_ok(t) end);
