-- Epoch pipeline of one node, one rule per clock edge.
--
-- One enclave E with a 2-bit epoch, its current and previous counters, the
-- registered bump broadcast, two L1 ports (port 0 with one miss slot, port 1
-- hits only), one TLB entry of E, one L2 request or walk with the ownership
-- check of its data page, up to five accesses outstanding at the core with
-- three token channels, and the bump requester of the ring node with one
-- shootdown at a time. A waiting bump holds off ownership checks in their
-- first pass and is taken once no checked result is still on its way to the
-- core, the checker's pipeline is empty and no check that was sent again is
-- in progress. A check in progress when a bump takes effect is marked. The
-- walk is E's own or another requester's on a page that E shares, and the
-- entry that its check reads names E or another owner. A marked check of
-- E's own walk is dropped with the stale walk, one whose entry names E is
-- discarded and sent again once, and one whose entry names another owner
-- stands and gives a translation that is not counted under E. Left out: a
-- second enclave's counters (its flops are separate, and a bump of another
-- enclave only adds to the running total), fault responses, invalidations,
-- merged slots, the L2 queue-full path, the ring itself (in the
-- ring-and-epoch model), the ownership cache, table reads and their merges,
-- descriptors, ownership-register writes, and epochs and counters wider than
-- the sizes below.

const
  EPOCHS: 4;          -- epoch modulus, 256 in the design
  LIMIT: 2;           -- total at which the ports stop, 235 in the design
  -- Below the limit at most four more can be counted: two responses being
  -- counted and two requests taken (one may wait in the slot).
  ACCESSES: LIMIT + 3;
  MASKS: 32;          -- 2 ^ ACCESSES
  HALF_WRAP: true;    -- false: only a bump into epoch 0 waits
  FORCE_PREV_ZERO: true;  -- prev-zero reads 0 in a broadcast cycle and with
                          -- a capture into the previous counter
  MARK_CHECKS: true;      -- false: a bump marks no check and none is discarded
  WAIT_FOR_RESENT: true;  -- false: a bump does not wait for a check sent again
  WAIT_FOR_CHECKS: false; -- true: a bump waits for every check in progress
  WAIT_BOUND: 1;          -- cycles a bump may wait for anything else

type
  epoch_t: 0..EPOCHS-1;
  count_t: 0..ACCESSES;
  access_id_t: 0..ACCESSES-1;
  mask_t: 0..MASKS-1;
  port_t: 0..1;

  -- ghost fields: fresh (made under the current epoch, no bump since) and
  -- doomed (made before the running shootdown's bump)
  response_t: record
    valid: boolean;
    read_epoch: epoch_t;
    fresh: boolean;
    doomed: boolean;
  end;

  access_t: record
    valid: boolean;
    tag: epoch_t;
    fresh: boolean;
    doomed: boolean;
  end;

  entry_t: record
    valid: boolean;
    doomed: boolean;
  end;

  -- SLOT_WALK covers the L2 lookup and the walk up to the data page. The
  -- ownership check of that page waits for memory in SLOT_CHECK and passes
  -- the checker's pipeline in SLOT_PIPE, from which it ends or goes back to
  -- SLOT_CHECK for another read.
  slot_state_t: enum { SLOT_FREE, SLOT_SEND, SLOT_WALK, SLOT_CHECK, SLOT_PIPE,
                       SLOT_DONE };

  -- a check is in its first pass, discarded and not yet sent again, or sent
  -- again
  pass_t: enum { PASS_FIRST, PASS_DISCARDED, PASS_RESENT };

  slot_t: record
    state: slot_state_t;
    own_walk: boolean;    -- SLOT_WALK to SLOT_PIPE: the requester is E
    stale: boolean;       -- SLOT_WALK to SLOT_PIPE: a bump of E met E's walk
    names: boolean;       -- SLOT_CHECK, SLOT_PIPE: the entry names E
    pass: pass_t;         -- SLOT_CHECK, SLOT_PIPE
    marked: boolean;      -- SLOT_CHECK, SLOT_PIPE: a bump took effect during it
    fresh: boolean;       -- SLOT_DONE
    doomed: boolean;      -- SLOT_WALK to SLOT_DONE
    checked: boolean;     -- SLOT_DONE: a walk result rather than an L2 hit
  end;

  request_t: enum { NO_BUMP, PLAIN_BUMP, SHOOTDOWN_BUMP };
  shootdown_t: enum { SD_IDLE, SD_REQUEST, SD_WAIT };

var
  -- epoch unit
  epoch: epoch_t;
  current: count_t;
  previous: count_t;
  bump_q: boolean;          -- broadcast in this cycle
  bump_shootdown_q: boolean;
  bumped_q: boolean;        -- broadcast in the previous cycle

  -- L1, L2 and walker
  entry: entry_t;
  response: array [port_t] of response_t;
  slot: slot_t;

  -- core
  access: array [access_id_t] of access_t;

  -- ring node
  bump_request: request_t;
  shootdown: shootdown_t;

  -- cycles that the waiting bump has waited with no check sent again
  waited: 0..WAIT_BOUND;

function next_epoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EPOCHS;
end;

function prior_epoch(e: epoch_t): epoch_t;
begin
  return (e + EPOCHS - 1) % EPOCHS;
end;

-- A bump into epoch 0 waits for an empty previous counter, and with
-- HALF_WRAP a bump into the upper half does too.
function bump_needs_empty(e: epoch_t): boolean;
begin
  if HALF_WRAP then
    return next_epoch(e) = 0 | next_epoch(e) = EPOCHS / 2;
  else
    return next_epoch(e) = 0;
  end;
end;

procedure clear_response(var r: response_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_access(var a: access_t);
begin
  undefine a;
  a.valid := false;
end;

procedure clear_entry(var e: entry_t);
begin
  undefine e;
  e.valid := false;
end;

procedure set_slot(var s: slot_t; state: slot_state_t);
begin
  undefine s;
  s.state := state;
end;

function retired(mask: mask_t; i: access_id_t): boolean;
var m: mask_t;
begin
  m := mask;
  for j: access_id_t do
    if j < i then
      m := m / 2;
    end;
  end;
  return m % 2 = 1;
end;

function retire_count(mask: mask_t): 0..ACCESSES;
var n: 0..ACCESSES;
begin
  n := 0;
  for i: access_id_t do
    if retired(mask, i) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Accesses are interchangeable, so they are kept sorted to fold states that
-- differ only in their order.
function access_key(a: access_t): 0..4 * EPOCHS;
begin
  if !a.valid then
    return 4 * EPOCHS;
  end;
  return a.tag * 4 + (a.fresh ? 2 : 0) + (a.doomed ? 1 : 0);
end;

procedure sort_accesses();
var swap: access_t;
begin
  for pass: access_id_t do
    for i: access_id_t do
      if i + 1 < ACCESSES then
        if access_key(access[i]) > access_key(access[i + 1]) then
          swap := access[i];
          access[i] := access[i + 1];
          access[i + 1] := swap;
        end;
      end;
    end;
  end;
end;

function fresh_count(): count_t;
var n: count_t;
begin
  n := 0;
  for i: access_id_t do
    if access[i].valid & access[i].fresh then
      n := n + 1;
    end;
  end;
  return n;
end;

function outstanding(): count_t;
var n: count_t;
begin
  n := 0;
  for i: access_id_t do
    if access[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

-- A waiting or broadcast bump holds off new ownership checks
function hold(): boolean;
begin
  return bump_request != NO_BUMP | bump_q;
end;

-- A checked result not yet given to the core
function checked_result(): boolean;
begin
  return slot.state = SLOT_DONE & slot.checked;
end;

function in_check(): boolean;
begin
  return slot.state = SLOT_CHECK | slot.state = SLOT_PIPE;
end;

-- A check sent again, for which a bump may wait on memory
function resent_check(): boolean;
begin
  return in_check() & slot.pass = PASS_RESENT;
end;

-- A check that a bump waits for: one sent again, or with WAIT_FOR_CHECKS any
function waited_check(): boolean;
begin
  return in_check() & (WAIT_FOR_CHECKS | (WAIT_FOR_RESENT & resent_check()));
end;

-- A check that may not step while a bump waits
function held_check(): boolean;
begin
  return slot.state = SLOT_CHECK & slot.pass != PASS_RESENT & !WAIT_FOR_CHECKS;
end;

procedure start_check(own_walk: boolean; names: boolean; pass: pass_t);
begin
  set_slot(slot, SLOT_CHECK);
  slot.own_walk := own_walk;
  slot.stale := false;
  slot.names := names;
  slot.pass := pass;
  slot.marked := false;
  slot.doomed := false;
end;

procedure restart_walk(own_walk: boolean);
begin
  set_slot(slot, SLOT_WALK);
  slot.own_walk := own_walk;
  slot.stale := false;
  slot.doomed := false;
end;

-- Install the result and answer now or hold the answer in the slot
procedure install(answer: boolean; checked: boolean; var response0: response_t);
begin
  entry.valid := true;
  entry.doomed := false;
  if answer then
    response0.valid := true;
    response0.read_epoch := epoch;
    response0.fresh := true;
    response0.doomed := false;
    set_slot(slot, SLOT_FREE);
  else
    set_slot(slot, SLOT_DONE);
    slot.fresh := true;
    slot.doomed := false;
    slot.checked := checked;
  end;
end;

function anything_doomed(): boolean;
begin
  if entry.valid & entry.doomed then
    return true;
  end;
  for p: port_t do
    if response[p].valid & response[p].doomed then
      return true;
    end;
  end;
  if slot.state = SLOT_DONE & slot.doomed then
    return true;
  end;
  for i: access_id_t do
    if access[i].valid & access[i].doomed then
      return true;
    end;
  end;
  return false;
end;

startstate
begin
  epoch := 0;
  current := 0;
  previous := 0;
  bump_q := false;
  bump_shootdown_q := false;
  bumped_q := false;
  clear_entry(entry);
  for p: port_t do
    clear_response(response[p]);
  end;
  set_slot(slot, SLOT_FREE);
  for i: access_id_t do
    clear_access(access[i]);
  end;
  bump_request := NO_BUMP;
  shootdown := SD_IDLE;
  waited := 0;
end;

-- One clock cycle. The parameters are this cycle's free choices: requests
-- on the two ports, a new bump request, whether the L2 answer (hit) or the
-- walk reaches the data-page check, or a check enters the checker's
-- pipeline (arrive), whether a check in the pipeline ends (hit), whether a
-- held answer leaves, whose walk starts and what a check's entry names, and
-- which accesses retire.
ruleset request0: boolean; request1: boolean; new_bump: request_t;
        arrive: boolean; hit: boolean; answer: boolean; own_walk: boolean;
        names: boolean; retire_mask: mask_t do
rule "clock"
  (new_bump = NO_BUMP | bump_request = NO_BUMP)
  & (!hit | (arrive & slot.state = SLOT_WALK) | slot.state = SLOT_PIPE)
  & (!arrive | hit | slot.state != SLOT_WALK | !hold())
  -- a check in its first pass takes no step while a bump waits
  & (!arrive | !held_check() | !hold())
  & (new_bump != SHOOTDOWN_BUMP | shootdown = SD_IDLE)
  & (!request0 | (current + previous < LIMIT & slot.state = SLOT_FREE))
  & (!request1 | (current + previous < LIMIT & entry.valid))
  & (!arrive | slot.state = SLOT_WALK | slot.state = SLOT_CHECK)
  & (!answer | slot.state = SLOT_DONE | (slot.state = SLOT_PIPE & hit)
     | (arrive & slot.state = SLOT_WALK & hit))
  -- choices that only matter where they are taken
  & (!own_walk | slot.state = SLOT_SEND)
  & (!names | (slot.state = SLOT_WALK & arrive & !hit) | (slot.state = SLOT_PIPE & hit))
  & (forall i: access_id_t do !retired(retire_mask, i) | access[i].valid end)
  & retire_count(retire_mask) <= 3
==>
var
  new_epoch_value: epoch_t;
  retire: array [access_id_t] of boolean;
  ready: boolean;
  taken: boolean;
  prev_zero: boolean;
  tag: epoch_t;
  tokens: 0..ACCESSES;
  cap_current: 0..2;
  cap_previous: 0..2;
  tok_current: 0..ACCESSES;
  tok_previous: 0..ACCESSES;
  base_current: 0..2 * ACCESSES;
  base_previous: 0..2 * ACCESSES;
  next_response: array [port_t] of response_t;
  next_access: array [access_id_t] of access_t;
  placed: boolean;
  done: boolean;
begin
  -- epoch unit, combinational
  if bump_q then
    new_epoch_value := next_epoch(epoch);
  else
    new_epoch_value := epoch;
  end;
  for i: access_id_t do
    retire[i] := retired(retire_mask, i);
  end;

  -- captures: the epoch as it stood when the entry was read
  cap_current := 0;
  cap_previous := 0;
  for p: port_t do
    if response[p].valid then
      if bumped_q then
        tag := prior_epoch(epoch);
      else
        tag := epoch;
      end;
      assert tag = response[p].read_epoch "response tag is not the epoch at the read";
      if tag = new_epoch_value then
        cap_current := cap_current + 1;
      else
        cap_previous := cap_previous + 1;
      end;
    end;
  end;

  -- tokens, after the bump's counter move
  tokens := 0;
  tok_current := 0;
  tok_previous := 0;
  for i: access_id_t do
    if retire[i] then
      tokens := tokens + 1;
      if access[i].tag = new_epoch_value then
        tok_current := tok_current + 1;
      else
        tok_previous := tok_previous + 1;
      end;
    end;
  end;

  prev_zero := previous = 0;
  if FORCE_PREV_ZERO & (bump_q | cap_previous > 0) then
    prev_zero := false;
  end;
  ready := !bump_q & !(bump_needs_empty(epoch) & previous != 0)
           & !checked_result() & !waited_check() & slot.state != SLOT_PIPE;
  taken := bump_request != NO_BUMP & ready;
  done := shootdown = SD_WAIT & prev_zero;

  -- counters
  if bump_q then
    base_current := 0;
    base_previous := previous + current;
  else
    base_current := current;
    base_previous := previous;
  end;
  assert tok_current <= base_current "token underflows the current counter";
  assert tok_previous <= base_previous "token underflows the previous counter";
  current := base_current - tok_current + cap_current;
  previous := base_previous - tok_previous + cap_previous;

  -- core: retire, then take this cycle's responses
  for i: access_id_t do
    next_access[i] := access[i];
    if retire[i] then
      clear_access(next_access[i]);
    end;
  end;
  for p: port_t do
    if response[p].valid then
      placed := false;
      for i: access_id_t do
        if !placed & !next_access[i].valid then
          next_access[i].valid := true;
          next_access[i].tag := response[p].read_epoch;
          next_access[i].fresh := response[p].fresh;
          next_access[i].doomed := response[p].doomed;
          placed := true;
        end;
      end;
      assert placed "core holds more accesses than the limit allows";
    end;
  end;

  -- L1 ports: a request reads the entry in this cycle
  for p: port_t do
    clear_response(next_response[p]);
  end;
  if request0 & entry.valid then
    next_response[0].valid := true;
    next_response[0].read_epoch := epoch;
    next_response[0].fresh := true;
    next_response[0].doomed := entry.doomed;
  end;
  if request1 then
    next_response[1].valid := true;
    next_response[1].read_epoch := epoch;
    next_response[1].fresh := true;
    next_response[1].doomed := entry.doomed;
  end;

  -- miss slot of port 0
  switch slot.state
  case SLOT_FREE:
    if request0 & !entry.valid then
      set_slot(slot, SLOT_SEND);
    end;
  case SLOT_SEND:
    restart_walk(own_walk);
  case SLOT_WALK:
    if arrive & hit then
      if bump_q | slot.stale then
        -- an L2 answer in or after a bump cycle is dropped and looked up again
        set_slot(slot, SLOT_SEND);
      else
        assert !slot.doomed "an L2 answer from before the bump installs";
        install(answer, false, next_response[0]);
      end;
    elsif arrive then
      if slot.stale then
        -- a stale walk restarts from the root and starts no check
        restart_walk(slot.own_walk);
      else
        assert !slot.doomed "a walk from before the bump starts its check";
        start_check(slot.own_walk, names, PASS_FIRST);
      end;
    end;
  case SLOT_CHECK:
    if arrive then
      slot.state := SLOT_PIPE;
      if slot.pass = PASS_DISCARDED then
        slot.pass := PASS_RESENT;
      end;
    end;
  case SLOT_PIPE:
    if !hit then
      -- another read
      slot.state := SLOT_CHECK;
    elsif slot.stale then
      -- dropped with E's stale walk, which restarts from the root
      restart_walk(slot.own_walk);
    elsif slot.marked & slot.pass = PASS_FIRST & slot.names then
      -- discarded once, to be sent again from the flushed cache
      start_check(slot.own_walk, names, PASS_DISCARDED);
    elsif !slot.names then
      -- stands, with a translation counted under the entry's owner
      set_slot(slot, SLOT_FREE);
    else
      assert !slot.doomed "a check from before the bump is answered";
      install(answer, true, next_response[0]);
    end;
  case SLOT_DONE:
    if answer then
      next_response[0].valid := true;
      next_response[0].read_epoch := epoch;
      next_response[0].fresh := slot.fresh;
      next_response[0].doomed := slot.doomed;
      set_slot(slot, SLOT_FREE);
    elsif bump_q then
      -- a finished L2 answer that has not left by a bump is fetched again
      assert !slot.checked "a bump takes effect before a checked result reaches the core";
      set_slot(slot, SLOT_SEND);
    end;
  end;

  -- bump broadcast: arrays clear at the end of the cycle, everything in
  -- flight becomes old, a walk in flight becomes stale
  if bump_q then
    clear_entry(entry);
    if (slot.state = SLOT_WALK | in_check()) & slot.own_walk then
      slot.stale := true;
    end;
    if in_check() & slot.pass = PASS_FIRST & MARK_CHECKS then
      slot.marked := true;
    end;
    for p: port_t do
      if next_response[p].valid then
        next_response[p].fresh := false;
      end;
    end;
    for i: access_id_t do
      if next_access[i].valid then
        next_access[i].fresh := false;
      end;
    end;
    if slot.state = SLOT_DONE then
      slot.fresh := false;
    end;
    if bump_shootdown_q then
      -- a discarded check holds no data, and another requester's walk has
      -- not read the entry yet
      if (in_check() & slot.pass != PASS_DISCARDED) | slot.state = SLOT_DONE
         | (slot.state = SLOT_WALK & slot.own_walk) then
        slot.doomed := true;
      end;
      for p: port_t do
        if next_response[p].valid then
          next_response[p].doomed := true;
        end;
      end;
      for i: access_id_t do
        if next_access[i].valid then
          next_access[i].doomed := true;
        end;
      end;
    end;
  end;

  -- ring node: the shootdown's own part ends when prev-zero is seen, and
  -- from then on nothing made before its bump may exist
  if done then
    shootdown := SD_IDLE;
  end;
  if taken & bump_request = SHOOTDOWN_BUMP then
    shootdown := SD_WAIT;
  end;

  -- bump wait: no cycle counts while a checked result is on its way to the
  -- core, a check sent again is in progress or the bump waits for its
  -- previous counter
  if bump_request != NO_BUMP & !taken & !checked_result() & !resent_check()
     & !(bump_needs_empty(epoch) & previous != 0) then
    assert waited < WAIT_BOUND "a bump waits for an ownership read";
    waited := waited + 1;
  else
    waited := 0;
  end;

  -- epoch unit, registered
  epoch := new_epoch_value;
  bumped_q := bump_q;
  bump_q := taken;
  bump_shootdown_q := taken & bump_request = SHOOTDOWN_BUMP;
  if taken then
    bump_request := NO_BUMP;
  end;
  if new_bump != NO_BUMP then
    bump_request := new_bump;
    if new_bump = SHOOTDOWN_BUMP then
      shootdown := SD_REQUEST;
    end;
  end;

  response := next_response;
  access := next_access;
  sort_accesses();
  if done then
    assert !anything_doomed() "old-epoch translation or access at shootdown done";
  end;
end;
end;

-- Every access at the core is held by the counter that its tag names, and a
-- tag names the current epoch exactly when no bump has passed since its read.
invariant "tag names the current epoch exactly for fresh accesses"
  forall i: access_id_t do
    access[i].valid -> ((access[i].tag = epoch) = access[i].fresh)
  end;

invariant "current counter holds the fresh accesses"
  current = fresh_count();

invariant "previous counter holds the older accesses"
  current + previous = outstanding();

invariant "no old-epoch entry"
  entry.valid -> !entry.doomed;

liveness "shootdowns complete"
  shootdown = SD_IDLE;
