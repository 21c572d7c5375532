-- Cycle model of the bank write queues, save reads and undo sub-logs.
--
-- Covered: three tags over three slots, registers of two groups in two
-- banks (v0 in banks 0 and 1, v1 in banks 1 and 0, one row each), one undo
-- entry per sub-log with reservations at issue, flow-through bank write
-- queues, and saves in three cycles. A queue head that needs a save asks
-- for its bank's read slot in cycle s - 1, where it loses to an older port
-- read and beats a younger one, the bank reads the row and the head writes
-- it in s, and the old word lands in s + 1. With one entry per queue the
-- head is also the entry that will be the head in the next cycle, for
-- which the save is asked. A save may be granted while the drain writes its
-- bank, and the drain skips the bank in the granted head's write cycle. The
-- scoreboard takes commit, kill and fault at the handshake (the killed
-- slots are freed and the next tag is set back), records them, and the
-- lanes register them again, so the queues and sub-logs act on them two
-- cycles later. In between, a head of a killed tag still writes and a save
-- of it is still granted; a save whose head the lanes drop or trim as it
-- reads the bank is dropped. No write is accepted from the kill handshake
-- to rollback done, one cycle after the lanes' kill, and issue and the next
-- kill wait for the drain. From the cycle after rollback done the drain
-- writes one restore or skip per sub-log per cycle, youngest first, ahead
-- of every head without a grant. Also covered: the reissue of
-- a faulted tag, and the read path's bypass merge of queued writes with the
-- bank read a cycle after the grant. Reads are not held by pending
-- restores, and every read asserts that its row has none.
--
-- run.sh checks this file, the three-tag part, and a second part
-- (pipeline_two) with two tags, two entries per sub-log, non-speculative
-- instructions and writes with the element disabled.
--
-- Left out to stay within five minutes: non-speculative instructions and
-- disabled writes at three tags, two entries per sub-log at three tags (so
-- a drain of two restores in one sub-log never runs beside an older
-- instruction that survived the kill), two outside requests in one cycle,
-- refused requests, urgent reads, the load transfer buffer, cross-lane
-- reads, partial element masks inside a group (see message.m), more than
-- one write per (tag, group), instructions with both a source and a
-- destination, a fault at element 0 of a speculative tag, and writes of
-- zeros (NVALUE 1).
--
-- The lanes drop the queued writes of killed tags before the save
-- arbitration of the cycle in which they take the kill, so no save of a
-- killed tag is granted from that cycle on.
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
  RB_LATENCY: 1;                        -- cycles from the lanes' kill to rollback done
  NVALUE: 1;                            -- 1 writes only ones, 2 adds zeros
  NONSPEC: false;                       -- non-speculative instructions
  DISABLED_WRITES: false;               -- writes with the element disabled

  -- Corrected rules. Set one to false to replay its counterexample.
  -- A read finds the bank a cycle after its grant, and a reader waits for
  -- the older writer's save to win the read slot, so the read sees the
  -- write even without the merge. The merge switch only matters once two
  -- restores hold one bank while an older writer and a reader are in
  -- flight, which takes four tags and LOGCAP 2 (message.m shows the race).
  READ_MERGES_QUEUE: true;              -- read merges the queued writes of its row
  -- The last killed save lands in the cycle the lanes take the kill,
  -- before rollback done, and the drain starts after rollback done, so this
  -- switch finds nothing here (message.m shows the race).
  DRAIN_WAITS_SAVES: true;              -- drain waits for killed saves in flight
  FREE_KEPT_AT_FAULT: true;             -- a fault frees the kept groups' entries
  -- Off, a reader is issued right after the kill handshake and can read a
  -- row before its restore is written.
  ISSUE_WAITS_ROLLBACK: true;           -- a reader waits for rollback and drain too

  -- Set to true, a read of a row restored since its last write fails, which
  -- shows that the read checks reach such reads. The ghost costs too many
  -- states to track in the clean runs.
  RESTORED_READ_WITNESS: false;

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
  used_t: 0..NTAG*NGROUP+LOGCAP+2;
  delay_t: 0..RB_LATENCY;
  kill_t: 0..2;                         -- none, kill, fault
  class_t: 0..2;                        -- none, restore, roll back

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

  pick_t: record                        -- save granted, bank read next cycle
    valid: boolean;
    tag: tag_t;
    word: word_t;
    killed: boolean;                    -- rolled back, the head does not write
    drop: boolean;                      -- the head writes, the old word is dropped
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

  kill_flop_t: record                   -- scoreboard or lane register of a kill
    valid: boolean;
    fault: boolean;
    low: index_t;
    set: array[tag_t] of boolean;
  end;

  commit_flop_t: record
    valid: boolean;
    tag: tag_t;
  end;

  picks_t: array[bank_t] of pick_t;
  saves_t: array[bank_t] of save_t;

var
  slot: array[tag_t] of slot_t;
  next_tag: tag_t;
  kill_tag: tag_t;
  kill_wait: kill_flop_t;               -- the scoreboard's flop
  kill_flop: kill_flop_t;               -- the lanes' register, acted on
  commit_wait: commit_flop_t;
  commit_flop: commit_flop_t;
  rollback_count: delay_t;              -- rb_busy while not 0
  bank: array[word_t] of bit_t;
  queue: array[bank_t] of queue_t;
  pick: array[bank_t] of pick_t;
  save: array[bank_t] of save_t;
  undo: array[bank_t] of array[entry_t] of undo_t;
  reference: array[word_t] of bit_t;
  restored: array[word_t] of boolean;   -- ghost, restored since the last write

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
var b: bank_t;
begin
  b := bank_of(w);
  return (exists i: entry_t do undo[b][i].state = PENDING & undo[b][i].word = w end)
         | (save[b].valid & save[b].killed & save[b].word = w);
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

function rolling_back(): boolean;
begin
  return kill_wait.valid | kill_flop.valid | rollback_count > 0;
end;

-- The kill the lanes have still to act on, in either register
function kill_ahead(): kill_flop_t;
begin
  if kill_flop.valid then return kill_flop; endif;
  return kill_wait;
end;

function commit_ahead(t: tag_t): boolean;
begin
  return (commit_flop.valid & commit_flop.tag = t) | (commit_wait.valid & commit_wait.tag = t);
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

-- A save between its grant and its landing
function saving(t: tag_t): boolean;
begin
  return exists b: bank_t do
           (pick[b].valid & pick[b].tag = t) | (save[b].valid & save[b].tag = t)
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
  if pick[b].valid then n := n + 1; endif;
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

-- A live entry or save whose tag the lanes have not yet seen committed or
-- rolled back
function owned(t: tag_t): boolean;
var k: kill_flop_t;
begin
  k := kill_ahead();
  return (slot[t].state = INFLIGHT & !permanent(t)) | commit_ahead(t) | (k.valid & k.set[t]);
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
  if slot[t].closed[g] | rolling_back() then return false; endif;
  w := word_of(slot[t].dst, g);
  return queue[bank_of(w)].count < QDEPTH
         & forall x: tag_t do
             (x != t & older(x, t)) -> (!writer_open(x, w) & !reader_open(x, w))
           end;
end;

function read_ok(t: tag_t): boolean;
var w: word_t;
begin
  if !(slot[t].state = INFLIGHT & slot[t].has_src) then return false; endif;
  if slot[t].next_read = NGROUP then return false; endif;
  w := word_of(slot[t].src, slot[t].next_read);
  return forall x: tag_t do (x != t & older(x, t)) -> !writer_open(x, w) end;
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
           & !queued_of(t) & !saving(t);
  elsif slot[t].state = FAULTED then
    return !kill_wait.valid & !kill_flop.valid & !queued_of(t) & !saving(t)
           & forall w: word_t do entries_of(t, w) = 0 end;
  else
    return false;
  endif;
end;

function issue_ok(spec: boolean; dst: operand_t): boolean;
begin
  if slot[next_tag].state != VACANT then return false; endif;
  if (rolling_back() | draining()) & (ISSUE_WAITS_ROLLBACK | dst < NREG) then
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

-- Restores start in the cycle after rollback done.
function drain_ok(b: bank_t): boolean;
begin
  return bank_pending(b) & !rolling_back() & (DRAIN_WAITS_SAVES -> !killed_save(b));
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

-- What the lanes will do with a live entry or a save of t at w: nothing
-- (commit or a kept group), restore it (kill), or roll it back if t is
-- killed later. An entry without an owner is left to its own invariant.
function live_class(t: tag_t; w: word_t): class_t;
var k: kill_flop_t;
begin
  k := kill_ahead();
  if k.valid & k.set[t] then
    if k.fault & t = kill_tag & w % NGROUP < k.low then return 0; endif;
    return 1;
  endif;
  if !owned(t) | commit_ahead(t) then return 0; endif;
  return 2;
end;

function undo_class(b: bank_t; i: entry_t): class_t;
begin
  if undo[b][i].state = PENDING then return 1; endif;
  if undo[b][i].state = FREE then return 0; endif;
  return live_class(undo[b][i].tag, undo[b][i].word);
end;

function save_class(b: bank_t): class_t;
begin
  if !save[b].valid then return 0; endif;
  if save[b].killed then return 1; endif;
  return live_class(save[b].tag, save[b].word);
end;

-- Value of word w once every restore is written and every uncommitted
-- speculative write is rolled back, youngest first.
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
        if undo_class(b, i) = 1 & undo[b][i].tag = x & undo[b][i].word = w then
          v := undo[b][i].data;
        endif;
      end;
      if save_class(b) = 1 & save[b].tag = x & save[b].word = w then v := save[b].data; endif;
    end;
  endif;
  for a := NTAG-1 to 0 by -1 do
    x := (next_tag + a) % NTAG;
    for i: entry_t do
      if undo_class(b, i) = 2 & undo[b][i].tag = x & undo[b][i].word = w then
        v := undo[b][i].data;
      endif;
    end;
    if save_class(b) = 2 & save[b].tag = x & save[b].word = w then v := save[b].data; endif;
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

procedure clear_pick(b: bank_t);
begin
  undefine pick[b];
  pick[b].valid := false;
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

-- Commit as the lanes see it, two cycles after the handshake.
procedure lane_commit(t: tag_t; var landing: saves_t; var granted: picks_t);
begin
  if slot[t].state = INFLIGHT & slot[t].has_dst then
    for g: group_t do slot[t].held[g] := false; end;
  endif;
  for b: bank_t do
    for i: entry_t do
      if undo[b][i].state = LIVE & undo[b][i].tag = t then free_entry(b, i); endif;
    end;
    if landing[b].valid & landing[b].tag = t then
      assert !landing[b].killed "commit of a killed save";
      undefine landing[b];
      landing[b].valid := false;
    endif;
    if granted[b].valid & granted[b].tag = t then granted[b].drop := true; endif;
    for q: qindex_t do
      if q < queue[b].count & queue[b].entry[q].tag = t then
        queue[b].entry[q].save := false;
      endif;
    end;
  end;
end;

-- Marks the entries and saves of t at groups from low for restore, and
-- frees or drops those of kept groups.
procedure mark_restore(t: tag_t; low: index_t; var landing: saves_t; var granted: picks_t);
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
    if landing[b].valid & landing[b].tag = t then
      if landing[b].word % NGROUP >= low then
        landing[b].killed := true;
      else
        undefine landing[b];
        landing[b].valid := false;
      endif;
    endif;
    -- The save reading its bank now belongs to a head that is dropped or
    -- trimmed now, so it has nothing to restore.
    if granted[b].valid & granted[b].tag = t then
      if granted[b].word % NGROUP >= low then granted[b].killed := true; endif;
      granted[b].drop := true;
    endif;
  end;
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
  if !covered then
    bank[undo[b][y].word] := undo[b][y].data;
    if RESTORED_READ_WITNESS then restored[undo[b][y].word] := true; endif;
  endif;
  free_entry(b, y);
end;

procedure bank_write(b: bank_t);
var entry: write_t;
begin
  entry := queue[b].entry[0];
  if entry.enable then
    bank[entry.word] := entry.value;
    if RESTORED_READ_WITNESS then restored[entry.word] := false; endif;
    if slot[entry.tag].state = INFLIGHT & !permanent(entry.tag) then
      slot[entry.tag].bank_written[entry.word % NGROUP] := true;
    endif;
  endif;
  queue_pop(b);
end;

-- CYCLE
--
-- One clock cycle with at most one request from outside (an issue, a
-- commit, a kill or fault, a write or a read), while the queues, saves,
-- drain and the lanes' side of commit and kill run every cycle. A write
-- accepted in the cycle reaches its bank in it when the queue is empty. A
-- read is checked against the bank and queue at the end of its grant
-- cycle, where the bank read and the merge find them.

procedure cycle(
  issue: boolean; spec: boolean; dst: operand_t; src: operand_t; value: bit_t;
  commit_req: boolean;
  kill_req: kill_t; kill_target: tag_t; fault_index: index_t;
  write_req: boolean; write_tag: tag_t; write_group: group_t; write_enable: boolean;
  read_req: boolean; read_tag: tag_t);
  var w: word_t;
  var b: bank_t;
  var x: tag_t;
  var low: index_t;
  var entry: write_t;
  var retiring: array[tag_t] of boolean;
  var granted: picks_t;
  var landing: saves_t;
  var free_at_start: array[bank_t] of array[entry_t] of boolean;
  var busy: array[bank_t] of boolean;   -- bank write taken this cycle
  var asking: array[bank_t] of boolean;
  var commit_tag: tag_t;
  var found: boolean;
  var pending_at_start: array[word_t] of boolean;
  var reading: boolean;
  var read_word: word_t;
  var read_expect: bit_t;
  var first: age_t;
  var set_rollback: boolean;
  begin
    -- state at the start of the cycle
    for t: tag_t do retiring[t] := retire_ok(t); end;
    for c: bank_t do
      granted[c] := pick[c];
      clear_pick(c);
      landing[c] := save[c];
      clear_save(c);
      busy[c] := false;
      for i: entry_t do free_at_start[c][i] := undo[c][i].state = FREE; end;
    end;
    for v: word_t do pending_at_start[v] := word_pending(v); end;

    -- LANE COMMIT AND KILL
    if commit_flop.valid then
      lane_commit(commit_flop.tag, landing, granted);
      undefine commit_flop;
      commit_flop.valid := false;
    endif;
    set_rollback := false;
    if kill_flop.valid then
      for t: tag_t do
        if kill_flop.set[t] then
          low := (kill_flop.fault & t = kill_tag) ? kill_flop.low : 0;
          queue_trim(t, low);
          mark_restore(t, low, landing, granted);
        endif;
      end;
      undefine kill_flop;
      kill_flop.valid := false;
      rollback_count := RB_LATENCY;
      set_rollback := true;
    endif;

    -- The lanes register the scoreboard's commit and kill
    if commit_wait.valid then
      commit_flop := commit_wait;
      undefine commit_wait;
      commit_wait.valid := false;
    endif;
    if kill_wait.valid then
      kill_flop := kill_wait;
      undefine kill_wait;
      kill_wait.valid := false;
    endif;

    -- SAVE READS AND GRANTED WRITES
    -- A rolled-back head was dropped from its queue and writes nothing. Its
    -- old word still lands, restore-pending.
    for c: bank_t do
      if granted[c].valid then
        if !granted[c].drop then
          save[c].valid := true;
          save[c].tag := granted[c].tag;
          save[c].word := granted[c].word;
          save[c].data := bank[granted[c].word];
          save[c].killed := granted[c].killed;
        endif;
        if !granted[c].killed then
          assert queue[c].count > 0 & queue[c].entry[0].tag = granted[c].tag
                 & queue[c].entry[0].word = granted[c].word "granted head left its queue";
          bank_write(c);
          busy[c] := true;
        endif;
      endif;
    end;

    -- DRAIN
    for c: bank_t do
      if !busy[c] & drain_ok(c) then
        drain(c);
        busy[c] := true;
      endif;
    end;

    -- SAVES LAND
    -- An entry freed in this cycle is not free for a landing until the next.
    for c: bank_t do
      if landing[c].valid then
        found := false;
        for i: entry_t do
          if !found & free_at_start[c][i] & undo[c][i].state = FREE then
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
    endif;

    -- HEAD WRITES
    -- A head without a save writes whenever its bank is free. An empty
    -- queue passes the write accepted in this cycle through.
    for c: bank_t do
      if !busy[c] & queue[c].count > 0 & !granted[c].valid then
        if !queue[c].entry[0].save then
          bank_write(c);
          busy[c] := true;
        endif;
      endif;
    end;

    -- READ SLOT ARBITRATION
    -- A save asks for the read slot of its bank in the cycle before it
    -- writes, also while the drain writes the bank. It loses to an older
    -- port read and wins over a younger one. The log checks pending rows
    -- from its flops, so a restore written now still holds its row.
    for c: bank_t do
      asking[c] := !granted[c].valid & queue[c].count > 0
                   & queue[c].entry[0].save & !pending_at_start[queue[c].entry[0].word];
    end;
    reading := false;
    if read_req then
      w := word_of(slot[read_tag].src, slot[read_tag].next_read);
      b := bank_of(w);
      if asking[b] & older(queue[b].entry[0].tag, read_tag) then
        reading := false;
      else
        asking[b] := false;
        reading := true;
        read_word := w;
        read_expect := expected(read_tag, w);
        assert !word_pending(w) "read of a row with a restore pending";
        assert !(RESTORED_READ_WITNESS & restored[w]) "witness: a read of a restored row";
        assert forall y: tag_t do
                 (slot[y].state = INFLIGHT & older(read_tag, y) & slot[y].has_dst
                  & w / NGROUP = slot[y].dst) -> !slot[y].wrote[w % NGROUP]
               end "read after a younger write";
        slot[read_tag].next_read := slot[read_tag].next_read + 1;
      endif;
    endif;

    -- SAVE GRANTS
    -- Until the lanes take a kill or commit, a save of its tag is still
    -- granted. It is dropped or lands restore-pending later.
    for c: bank_t do
      if asking[c] then
        entry := queue[c].entry[0];
        assert (slot[entry.tag].state = INFLIGHT & slot[entry.tag].spec
                & (!slot[entry.tag].committed | commit_ahead(entry.tag)))
               | (kill_wait.valid & kill_wait.set[entry.tag]) "save of a settled tag";
        assert entries_of(entry.tag, entry.word) = 0
               & !(landing[c].valid & landing[c].tag = entry.tag & landing[c].word = entry.word)
               "second save of one (tag, group)";
        if slot[entry.tag].state = INFLIGHT then
          assert slot[entry.tag].held[entry.word % NGROUP] "save without a reservation";
          slot[entry.tag].held[entry.word % NGROUP] := false;
        endif;
        pick[c].valid := true;
        pick[c].tag := entry.tag;
        pick[c].word := entry.word;
        pick[c].killed := false;
        pick[c].drop := false;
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
      slot[commit_tag].committed := true;
      if slot[commit_tag].has_dst & slot[commit_tag].spec then
        for g: group_t do
          if slot[commit_tag].wrote[g] then
            reference[word_of(slot[commit_tag].dst, g)] := slot[commit_tag].value;
          endif;
        end;
      endif;
      commit_wait.valid := true;
      commit_wait.tag := commit_tag;
    endif;

    -- KILL AND FAULT
    -- The scoreboard frees the slots at the handshake. The queues and logs
    -- act on the recorded kill two cycles later.
    if kill_req != 0 then
      first := age(kill_target);
      kill_wait.valid := true;
      kill_wait.fault := kill_req = 2;
      kill_wait.low := (kill_req = 2) ? fault_index : 0;
      for a: age_t do
        x := (next_tag + a) % NTAG;
        kill_wait.set[x] := a >= first & slot[x].state = INFLIGHT;
        if kill_wait.set[x] then
          if x = kill_target & kill_req = 2 then
            if slot[x].has_dst & slot[x].spec then
              for g: group_t do
                if g < fault_index & slot[x].wrote[g] then
                  reference[word_of(slot[x].dst, g)] := slot[x].value;
                endif;
              end;
            endif;
            undefine slot[x];
            slot[x].state := FAULTED;
          else
            vacate(x);
          endif;
        endif;
      end;
      next_tag := kill_target;
      kill_tag := kill_target;
    endif;
    if rollback_count > 0 & !set_rollback then
      rollback_count := rollback_count - 1;
    endif;
    if !rolling_back() & !draining() then undefine kill_tag; endif;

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
      if retiring[t] then vacate(t); endif;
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
    ((dst = NREG) != (src = NREG)) & value + NVALUE >= 2 & (spec | NONSPEC)
    & issue_ok(spec, dst)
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
    & !rolling_back() & !draining()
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
    oldest_uncommitted(t) & !rolling_back() & !draining() & (slot[t].spec -> i > 0)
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
    (enable | DISABLED_WRITES) & write_ok(t, g)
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
  undefine kill_wait;
  kill_wait.valid := false;
  undefine kill_flop;
  kill_flop.valid := false;
  undefine commit_wait;
  commit_wait.valid := false;
  undefine commit_flop;
  commit_flop.valid := false;
  rollback_count := 0;
  for w: word_t do
    bank[w] := 0;
    reference[w] := 0;
    restored[w] := false;
  end;
  for b: bank_t do
    undefine queue[b];
    queue[b].count := 0;
    clear_pick(b);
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
  (forall t: tag_t do slot[t].state = VACANT end & !draining() & !rolling_back()
   & forall b: bank_t do queue[b].count = 0 & !save[b].valid end)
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
    (forall i: entry_t do
       (undo[b][i].state = LIVE -> owned(undo[b][i].tag))
       & (undo[b][i].state != FREE -> bank_of(undo[b][i].word) = b)
     end)
    & ((save[b].valid & !save[b].killed) -> owned(save[b].tag))
  end;

invariant "reservations fit the sub-log"
  forall b: bank_t do used(b) <= LOGCAP end;

-- Every other move of the oldest instruction is a request that the cycle
-- rule offers whenever this holds, and the block's own work (queues,
-- saves, lanes' commit and kill, drain, rollback done) ends by itself.
invariant "oldest instruction can move"
  forall t: tag_t do
    (slot[t].state = INFLIGHT
     & forall x: tag_t do slot[x].state = INFLIGHT -> !older(x, t) end)
    -> (oldest_uncommitted(t) | retire_ok(t) | read_ok(t)
        | exists g: group_t do write_ok(t, g) end
        | exists b: bank_t do queue[b].count > 0 | pick[b].valid | save[b].valid end
        | draining() | rolling_back() | commit_flop.valid | commit_wait.valid)
  end;

invariant "issue can resume"
  (forall t: tag_t do slot[t].state != INFLIGHT end & !draining() & !rolling_back()
   & forall b: bank_t do queue[b].count = 0 & !pick[b].valid & !save[b].valid end)
  -> (issue_ok(false, NREG) | exists t: tag_t do retire_ok(t) end);
