-- Cycle model of the load transfer buffer and the load port's tag ready.
--
-- Covered: two loads to register v and a reader of v in every program
-- order, with NINSTR 4 a further load of u or v, all in flight from the
-- first cycle. The buffer holds NBUF returns, one or two per (tag, group)
-- with the closing one last, and the load unit offers any return of a tag
-- whose m_ld_tag_ready bit is high. Each entry's WAW and WAR flag is
-- registered a cycle before the bank's nominee is picked from it, and the
-- nominee leaves in the cycle after the pick, so an entry leaves two cycles
-- after its hazards clear at the earliest. A bank takes at most one return
-- per cycle, oldest tag first and in arrival order within a (tag, group),
-- and with NBANK 1 either group of that tag. Only loads keep entries, and
-- the reader is an open instruction that never uses the load port. Registers u and v put
-- group 0 in different banks, so they meet in every bank. A bank can be
-- lost to a write port or a full queue in any cycle. The reader reads its
-- groups in order, each from the cycle after its closing write is accepted.
--
-- Left out: kills, faults and tag reuse, write ports other than as lost
-- bank cycles, the write queues and the bank (an accepted write is seen by
-- every later read, as the bypass merge makes it, see pipeline.m), byte
-- enables, more than one lane, and cross-lane reads.
--
-- Every move but a refused offer or a lost bank changes the state for good,
-- so a state in which no rule changes anything is a deadlock, which the
-- verifier reports. A finished program starts again.

const
  NBUF: 4;                              -- transfer buffer entries
  NINSTR: 3;                            -- 3, or 4 for a further load
  NGROUP: 2;                            -- groups per register
  NBANK: 2;
  NPART: 2;                             -- returns per (tag, group)
  NCHOICE: 9;                           -- 3 to the power NBANK

  -- Design rules. Set one to false to see the check that needs it fail.
  RESERVE_OLDER: true;                  -- entries kept for older open loads
  KEEP_OLDEST: 3;                       -- of them for the oldest
  GROUP_ORDER: true;                    -- a (tag, group) leaves in arrival order
  WAW_FLAG: true;                       -- flag waits for older writers
  WAR_FLAG: true;                       -- flag waits for older readers

  -- The rule this one replaced: the last free entry is kept for the oldest
  -- open instruction, and one candidate, the earliest arrival of the oldest
  -- tag held, leaves when its hazards clear in the same cycle.
  OLD_RULE: false;

type
  instr_t: 0..NINSTR-1;                 -- program order, 0 oldest
  kind_t: enum {LOAD, READ};
  reg_t: 0..1;                          -- v and u
  group_t: 0..NGROUP-1;
  pointer_t: 0..NGROUP;
  bank_t: 0..NBANK-1;
  part_t: 0..NPART;
  index_t: 0..NBUF-1;
  count_t: 0..NBUF;
  choice_t: 0..NCHOICE-1;               -- a base-3 digit per bank
  pick_t: enum {EARLY, LATE, LOST};
  writer_t: 0..NINSTR;                  -- NINSTR means none

  entry_t: record
    instr: instr_t;
    group: group_t;
    last: boolean;
    part: part_t;                       -- ghost, returns of the group before it
    flag: boolean;                      -- hazard flag from the last cycle
    picked: boolean;                    -- eligible in the last cycle
  end;

  dest_t: record
    sent: part_t;                       -- returns taken by the load port
    last_sent: boolean;
    accepted: part_t;                   -- returns that left for the bank queue
    closed: boolean;
  end;

var
  kind: array[instr_t] of kind_t;
  reg: array[instr_t] of reg_t;
  dest: array[instr_t] of array[group_t] of dest_t;
  next_read: array[instr_t] of pointer_t;
  count: count_t;
  buffer: array[index_t] of entry_t;    -- in arrival order
  writer: array[reg_t] of array[group_t] of writer_t; -- ghost, last load accepted

-- INSTRUCTIONS

function bank_of(r: reg_t; g: group_t): bank_t;
begin
  return (r + g) % NBANK;
end;

function is_open(i: instr_t): boolean;
begin
  return kind[i] = LOAD & exists g: group_t do !dest[i][g].closed end;
end;

function open_older(i: instr_t): count_t;
var n: count_t;
begin
  n := 0;
  for j: instr_t do
    if j < i & is_open(j) then n := n + 1; endif;
  end;
  return n;
end;

function free(): count_t;
begin
  return NBUF - count;
end;

-- Entries kept for the open loads older than i.
function kept_for(i: instr_t): 0..NINSTR+KEEP_OLDEST;
begin
  if open_older(i) = 0 then return 0; endif;
  return open_older(i) + KEEP_OLDEST - 1;
end;

function tag_ready(i: instr_t): boolean;
begin
  if kind[i] != LOAD then return false; endif;
  if OLD_RULE then
    return free() >= 2 | (free() = 1 & is_open(i) & open_older(i) = 0);
  elsif RESERVE_OLDER then
    return free() > kept_for(i);
  else
    return free() > 0;
  endif;
end;

function reader(): instr_t;
var r: instr_t;
begin
  for i: instr_t do
    if kind[i] = READ then r := i; endif;
  end;
  return r;
end;

function read_ok(): boolean;
var r: instr_t;
var g: group_t;
begin
  r := reader();
  if next_read[r] = NGROUP then return false; endif;
  g := next_read[r];
  return forall j: instr_t do
           (j < r & kind[j] = LOAD & reg[j] = reg[r]) -> dest[j][g].closed
         end;
end;

function done(): boolean;
begin
  return count = 0
         & forall i: instr_t do
             kind[i] = LOAD -> forall g: group_t do dest[i][g].closed end
           end
         & next_read[reader()] = NGROUP;
end;

-- BUFFER

function hazard_clear(e: entry_t): boolean;
var waw: boolean;
var war: boolean;
begin
  waw := exists j: instr_t do
           j < e.instr & kind[j] = LOAD & reg[j] = reg[e.instr]
           & !dest[j][e.group].closed
         end;
  war := exists j: instr_t do
           j < e.instr & kind[j] = READ & reg[j] = reg[e.instr]
           & next_read[j] <= e.group
         end;
  return (WAW_FLAG -> !waw) & (WAR_FLAG -> !war);
end;

function entry_bank(k: index_t): bank_t;
begin
  return bank_of(reg[buffer[k].instr], buffer[k].group);
end;

function first_of_group(k: index_t): boolean;
begin
  return forall m: index_t do
           m < k -> !(buffer[m].instr = buffer[k].instr & buffer[m].group = buffer[k].group)
         end;
end;

function eligible(k: index_t): boolean;
begin
  return k < count & buffer[k].flag & (GROUP_ORDER -> first_of_group(k));
end;

-- The nominee is picked from the eligible entries of the last cycle, and
-- under the old rule from this cycle's hazards.
function nominable(k: index_t): boolean;
begin
  return k < count & buffer[k].picked;
end;

-- Oldest instruction with a nominable entry in bank b, or NINSTR.
function oldest_eligible(b: bank_t): writer_t;
var oldest: writer_t;
begin
  oldest := NINSTR;
  for k: index_t do
    if nominable(k) & entry_bank(k) = b & buffer[k].instr < oldest then
      oldest := buffer[k].instr;
    endif;
  end;
  return oldest;
end;

-- Entry that leaves through bank b, or NBUF for none. With late set the
-- latest eligible arrival of the oldest tag leaves, else the earliest.
function nominee(b: bank_t; late: boolean): count_t;
var pick: count_t;
var oldest: writer_t;
begin
  pick := NBUF;
  if OLD_RULE then
    for k: index_t do
      if k < count & (pick = NBUF | buffer[k].instr < buffer[pick].instr) then
        pick := k;
      endif;
    end;
    if pick < NBUF then
      if entry_bank(pick) != b | !hazard_clear(buffer[pick]) then
        pick := NBUF;
      endif;
    endif;
  else
    oldest := oldest_eligible(b);
    for k: index_t do
      if nominable(k) & entry_bank(k) = b & buffer[k].instr = oldest
         & (pick = NBUF | late) then
        pick := k;
      endif;
    end;
  endif;
  return pick;
end;

-- Bank b either takes the earliest or the latest eligible arrival of the
-- oldest tag, or is lost to a write port or a full queue.
function bank_choice(c: choice_t; b: bank_t): pick_t;
var d: choice_t;
begin
  d := c;
  for k: bank_t do
    if k < b then d := d / 3; endif;
  end;
  switch d % 3
    case 0: return EARLY;
    case 1: return LATE;
    else return LOST;
  endswitch;
end;

-- A lost bank has a nominee, and a late pick differs from the early one.
function choice_ok(c: choice_t): boolean;
begin
  return forall b: bank_t do
           (bank_choice(c, b) = LOST -> nominee(b, false) < NBUF)
           & (bank_choice(c, b) = LATE -> nominee(b, true) != nominee(b, false))
         end;
end;

function held(i: instr_t; g: group_t): count_t;
var n: count_t;
begin
  n := 0;
  for k: index_t do
    if k < count & buffer[k].instr = i & buffer[k].group = g then n := n + 1; endif;
  end;
  return n;
end;

function held_after(i: instr_t): count_t;
var n: count_t;
begin
  n := 0;
  for k: index_t do
    if k < count & buffer[k].instr > i then n := n + 1; endif;
  end;
  return n;
end;

-- Younger loads hold no entry that an open load or an older open one needs:
-- KEEP_OLDEST for the oldest open load and one for every other.
function room_kept(): boolean;
begin
  return forall i: instr_t do
           is_open(i) -> (held_after(i) = 0
                          | held_after(i) + open_older(i) + KEEP_OLDEST <= NBUF)
         end;
end;

-- CHECKS

-- The youngest load older than r to r's register, or NINSTR.
function expected_writer(r: instr_t): writer_t;
var w: writer_t;
begin
  w := NINSTR;
  for j: instr_t do
    if j < r & kind[j] = LOAD & reg[j] = reg[r] then w := j; endif;
  end;
  return w;
end;

procedure check_read(r: instr_t; g: group_t);
var seen: writer_t;
begin
  seen := writer[reg[r]][g];
  assert seen = NINSTR | seen < r "read sees a younger write";
  assert forall j: instr_t do
           (j < r & kind[j] = LOAD & reg[j] = reg[r])
           -> (dest[j][g].last_sent & dest[j][g].accepted = dest[j][g].sent)
         end "read misses an older write";
  assert seen = expected_writer(r) "read sees an older write over a younger one";
end;

procedure check_leave(e: entry_t);
var r: reg_t;
begin
  r := reg[e.instr];
  assert e.part = dest[e.instr][e.group].accepted "returns of a group leave out of order";
  assert forall j: instr_t do
           (j < e.instr & kind[j] = LOAD & reg[j] = r) -> dest[j][e.group].closed
         end "write ahead of an older write to its group";
  assert forall j: instr_t do
           (j > e.instr & kind[j] = LOAD & reg[j] = r) -> dest[j][e.group].accepted = 0
         end "write after a younger write to its group";
end;

-- CYCLE
--
-- One cycle with at most one load return and one read. Every decision uses
-- the state at the start of the cycle.

procedure cycle(load: boolean; li: instr_t; lg: group_t; ll: boolean;
                reading: boolean; choice: choice_t);
var pick: array[bank_t] of count_t;
var leaves: array[index_t] of boolean;
var flags: array[index_t] of boolean;
var picks: array[index_t] of boolean;
var take: boolean;
var r: instr_t;
var kept: array[index_t] of entry_t;
var n: count_t;
var e: entry_t;
begin
  -- decisions on the state at the start of the cycle
  take := load & tag_ready(li);
  for b: bank_t do
    if bank_choice(choice, b) = LOST then
      pick[b] := NBUF;
    else
      pick[b] := nominee(b, bank_choice(choice, b) = LATE);
    endif;
  end;
  for k: index_t do
    leaves[k] := exists b: bank_t do pick[b] = k end;
    flags[k] := k < count & hazard_clear(buffer[k]);
    picks[k] := eligible(k);
  end;

  -- READ
  if reading then
    r := reader();
    check_read(r, next_read[r]);
    next_read[r] := next_read[r] + 1;
  endif;

  -- LEAVE
  undefine kept;
  n := 0;
  for k: index_t do
    if k < count then
      e := buffer[k];
      if leaves[k] then
        cover "a return leaves past an earlier one"
          exists m: index_t do m < k & !leaves[m] end;
        check_leave(e);
        dest[e.instr][e.group].accepted := dest[e.instr][e.group].accepted + 1;
        writer[reg[e.instr]][e.group] := e.instr;
        if e.last then dest[e.instr][e.group].closed := true; endif;
      else
        e.flag := flags[k];
        e.picked := picks[k];
        kept[n] := e;
        n := n + 1;
      endif;
    endif;
  end;

  -- LOAD PORT
  -- A return that finds the buffer full is dropped.
  if take then
    if n < NBUF then
      e.instr := li;
      e.group := lg;
      e.last := ll;
      e.part := dest[li][lg].sent;
      e.flag := false;
      e.picked := false;
      kept[n] := e;
      n := n + 1;
    endif;
    dest[li][lg].sent := dest[li][lg].sent + 1;
    if ll then dest[li][lg].last_sent := true; endif;
  endif;

  buffer := kept;
  count := n;
end;

-- Clears everything but the program.
procedure restart();
begin
  undefine dest;
  undefine next_read;
  for i: instr_t do
    if kind[i] = READ then
      next_read[i] := 0;
    else
      for g: group_t do
        dest[i][g].sent := 0;
        dest[i][g].last_sent := false;
        dest[i][g].accepted := 0;
        dest[i][g].closed := false;
      end;
    endif;
  end;
  count := 0;
  undefine buffer;
  for r: reg_t do
    for g: group_t do writer[r][g] := NINSTR; end;
  end;
end;

-- RULES

ruleset choice: choice_t do
  rule "no return"
    choice_ok(choice)
  ==>
  begin
    cycle(false, 0, 0, false, false, choice);
  end;

  rule "read"
    read_ok() & choice_ok(choice)
  ==>
  begin
    cycle(false, 0, 0, false, true, choice);
  end;
end;

ruleset i: instr_t; g: group_t; last: boolean; reading: boolean; choice: choice_t do
  rule "return"
    kind[i] = LOAD & tag_ready(i) & !dest[i][g].last_sent
    & (dest[i][g].sent = NPART - 1 -> last)
    & (reading -> read_ok())
    & choice_ok(choice)
  ==>
  begin
    cycle(true, i, g, last, reading, choice);
  end;
end;

rule "start again"
  done()
==>
begin
  restart();
end;

-- The reader sits at p. With NINSTR 4 the load at q writes u, and every
-- load writes v when q is p.
ruleset p: instr_t; q: instr_t do
  startstate
  begin
    for i: instr_t do
      if i = p then
        kind[i] := READ;
        reg[i] := 0;
      else
        kind[i] := LOAD;
        reg[i] := (i = q & NINSTR > 3) ? 1 : 0;
      endif;
    end;
    restart();
  end;
end;

-- PROPERTIES

invariant "a return is neither lost nor repeated"
  forall i: instr_t do
    kind[i] = LOAD
    -> forall g: group_t do dest[i][g].sent = dest[i][g].accepted + held(i, g) end
  end;

invariant "a closed group has nothing held"
  forall i: instr_t do
    kind[i] = LOAD -> forall g: group_t do dest[i][g].closed -> held(i, g) = 0 end
  end;

invariant "younger loads leave an entry to each open load"
  !OLD_RULE -> room_kept();

-- Under the old rule an open load that is not the oldest can find every
-- entry taken, the last by the oldest and the rest by younger loads, and
-- then waits until the oldest closes. Two loads see the same reservation
-- under both rules, so this needs NINSTR 4.
cover "younger loads take the entry an open load needs"
  OLD_RULE -> (NINSTR = 3 | !room_kept());

cover "the buffer is full"
  count = NBUF;

cover "a return waits a cycle for its flag"
  exists k: index_t do k < count & !buffer[k].flag & hazard_clear(buffer[k]) end;

cover "the load port refuses a tag with returns to send"
  exists i: instr_t do
    kind[i] = LOAD & !tag_ready(i) & exists g: group_t do !dest[i][g].last_sent end
  end;

liveness "every instruction completes"
  done();
