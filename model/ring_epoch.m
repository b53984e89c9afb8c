-- Shootdown ring and per-node epochs of one enclave, one rule per clock edge.
--
-- Three nodes on a one-way ring, nodes 0 and 1 able to initiate, one enclave.
-- Nodes 0 and 2 each have one outstanding access at most, and node 2 also has
-- one TLB entry of the enclave and one walk. Writes, translations and resets
-- come from per-run budgets, and a run that has used them all starts again.
-- As committed the model takes one SHOOTDOWN at each initiator, no
-- EPOCH_BUMP and two resets. The larger budgets that finish in five minutes
-- are two SHOOTDOWNs at node 0 with one EPOCH_BUMP and no reset, or with one
-- reset. Left out: a second enclave (a bump clears entries by owner or
-- requester, which only adds entries that are cleared), the cycle order of
-- the epoch unit (in the epoch pipeline model), fences, more than one access
-- per node, and epochs wider than 2 bits. Sequence numbers are not needed
-- here, because the timeout cannot expire while the command is on the ring.

const
  NODES: 3;
  INITIATORS: 2;
  EPOCHS: 4;          -- epoch modulus, 256 in the design
  ACCESSES: 1;        -- outstanding accesses per node
  SEQS: 1;            -- sequence numbers
  SHOOTDOWNS: 1;      -- SHOOTDOWN writes allowed at node 0
  SHOOTDOWNS_1: 1;    -- and at node 1, at most SHOOTDOWNS
  BUMPS: 0;           -- EPOCH_BUMP writes allowed
  TRANSLATIONS: 2;    -- translations allowed over all nodes
  RESEND: 4;          -- ticks between copies of an announcement
  RESETS: 2;          -- node resets allowed per run
  BUMPER: 0;          -- the node whose monitor writes EPOCH_BUMP
  WALKER: 2;          -- the node that runs a walk
  QUIET: 1;           -- the node whose core makes no accesses
  HALF_WRAP: true;    -- false: only a bump into epoch 0 waits
  HOME_FIRST: true;   -- acknowledgments count only once the command is home

type
  node_t: 0..NODES-1;
  initiator_t: 0..INITIATORS-1;
  epoch_t: 0..EPOCHS-1;
  count_t: 0..ACCESSES;
  slot_t: 0..ACCESSES-1;
  seq_t: 0..SEQS-1;
  resend_t: 0..RESEND;

  kind_t: enum { CMD, ACK, ANNOUNCE };

  -- initiator is the announcing node for ANNOUNCE
  message_t: record
    valid: boolean;
    kind: kind_t;
    initiator: node_t;
    responder: node_t;
    seq: seq_t;
  end;

  doomed_t: array [initiator_t] of boolean;

  access_t: record
    valid: boolean;
    tag: epoch_t;
    doomed: doomed_t;
  end;

  entry_t: record
    valid: boolean;
    doomed: doomed_t;
  end;

  walk_t: record
    valid: boolean;
    stale: boolean;
    doomed: doomed_t;
  end;

  phase_t: enum { IDLE, BUMP, WAIT };

  pending_t: record
    phase: phase_t;
    seq: seq_t;
  end;

  ack_slot_t: record
    valid: boolean;
    seq: seq_t;
  end;

  announce_t: enum { UNSENT, TRAVELLING, READY };

  node_state_t: record
    in_reset: boolean;
    epoch: epoch_t;
    current: count_t;
    previous: count_t;
    entry: entry_t;
    walk: walk_t;
    access: array [slot_t] of access_t;
    bump_request: boolean;
    pending: array [initiator_t] of pending_t;
    ack: array [initiator_t] of ack_slot_t;
    announce: announce_t;
    resend_timer: resend_t;
  end;

  own_t: enum { OWN_BUMP, OWN_WAIT, OWN_DONE };
  command_t: enum { DUE, OUT, HOME };

  initiator_state_t: record
    busy: boolean;
    done: boolean;
    timed_out: boolean;
    seq: seq_t;
    command: command_t;
    own: own_t;
    acked: array [node_t] of boolean;
    disturbed: boolean;   -- a reset met this shootdown
    waited: boolean;      -- some part waited on outstanding accesses
    clean: boolean;       -- last one ended in DONE or timed out for a reason
    left: 0..SHOOTDOWNS;  -- writes still allowed
  end;

var
  ring: array [node_t] of message_t;    -- input register of each node
  node: array [node_t] of node_state_t;
  initiator: array [initiator_t] of initiator_state_t;
  resets_left: 0..RESETS;
  bumps_left: 0..BUMPS;
  translations_left: 0..TRANSLATIONS;

-- functions

function is_initiator(n: node_t): boolean;
begin
  return n < INITIATORS;
end;

function next_epoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EPOCHS;
end;

-- A bump into epoch 0 must wait for an empty previous counter. With
-- HALF_WRAP a bump into the upper half does too.
function bump_needs_empty(e: epoch_t): boolean;
begin
  if HALF_WRAP then
    return next_epoch(e) = 0 | next_epoch(e) = EPOCHS / 2;
  else
    return next_epoch(e) = 0;
  end;
end;

procedure clear_doomed(var d: doomed_t);
begin
  for i: initiator_t do
    d[i] := false;
  end;
end;

procedure clear_message(var m: message_t);
begin
  undefine m;
  m.valid := false;
end;

procedure clear_pending(var p: pending_t);
begin
  undefine p;
  p.phase := IDLE;
end;

procedure clear_ack(var a: ack_slot_t);
begin
  undefine a;
  a.valid := false;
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

procedure clear_walk(var w: walk_t);
begin
  undefine w;
  w.valid := false;
end;

procedure clear_initiator(var s: initiator_state_t);
var left: 0..SHOOTDOWNS;
begin
  left := s.left;
  undefine s;
  s.left := left;
  s.busy := false;
  s.done := false;
  s.timed_out := false;
  s.seq := 0;
  s.clean := true;
end;

procedure reset_node(n: node_t);
begin
  node[n].epoch := 0;
  node[n].current := 0;
  node[n].previous := 0;
  clear_entry(node[n].entry);
  clear_walk(node[n].walk);
  for s: slot_t do
    clear_access(node[n].access[s]);
  end;
  node[n].bump_request := false;
  for i: initiator_t do
    clear_pending(node[n].pending[i]);
    clear_ack(node[n].ack[i]);
  end;
  undefine node[n].resend_timer;
end;

-- Mark everything of the enclave that node n holds as belonging to the old
-- epoch of each initiator whose part is being bumped here.
procedure doom(n: node_t; var which: doomed_t);
begin
  for i: initiator_t do
    if which[i] then
      if node[n].entry.valid then
        node[n].entry.doomed[i] := true;
      end;
      if node[n].walk.valid then
        node[n].walk.doomed[i] := true;
      end;
      for s: slot_t do
        if node[n].access[s].valid then
          node[n].access[s].doomed[i] := true;
        end;
      end;
    end;
  end;
end;

procedure bump(n: node_t);
begin
  node[n].epoch := next_epoch(node[n].epoch);
  node[n].previous := node[n].previous + node[n].current;
  node[n].current := 0;
  clear_entry(node[n].entry);
  if node[n].walk.valid then
    node[n].walk.stale := true;
  end;
end;

function command_on_ring(i: node_t): boolean;
begin
  return exists n: node_t do
    ring[n].valid & ring[n].kind = CMD & ring[n].initiator = i
  end;
end;

function nothing_doomed(i: initiator_t): boolean;
begin
  for n: node_t do
    if node[n].entry.valid then
      if node[n].entry.doomed[i] then
        return false;
      end;
    end;
    for s: slot_t do
      if node[n].access[s].valid then
        if node[n].access[s].doomed[i] then
          return false;
        end;
      end;
    end;
    if node[n].walk.valid then
      if node[n].walk.doomed[i] & !node[n].walk.stale then
        return false;
      end;
    end;
  end;
  return true;
end;

function counted(n: node_t; previous: boolean): count_t;
var c: count_t;
begin
  c := 0;
  for s: slot_t do
    if node[n].access[s].valid then
      if (node[n].access[s].tag != node[n].epoch) = previous then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

-- Per-node part of one clock edge. Reads its own input register and
-- writes the next input register of its successor.
procedure node_tick(n: node_t; var output: message_t);
var
  input: message_t;
  previous_zero: boolean;
  want_bump: boolean;
  parts: doomed_t;
  all_acked: boolean;
begin
  input := ring[n];
  clear_message(output);

  if node[n].in_reset then
    return;
  end;

  previous_zero := node[n].previous = 0;

  -- waits on the previous counter, values from before this edge
  for i: initiator_t do
    if node[n].pending[i].phase = WAIT then
      if previous_zero then
        assert !node[n].ack[i].valid "two acknowledgments queued for one initiator";
        node[n].ack[i].valid := true;
        node[n].ack[i].seq := node[n].pending[i].seq;
        clear_pending(node[n].pending[i]);
      elsif initiator[i].busy then
        if node[n].pending[i].seq = initiator[i].seq then
          initiator[i].waited := true;
        end;
      end;
    end;
  end;
  if is_initiator(n) then
    if initiator[n].busy then
      if initiator[n].own = OWN_WAIT then
        if previous_zero then
          initiator[n].own := OWN_DONE;
        else
          initiator[n].waited := true;
        end;
      end;
    end;
  end;

  -- one bump serves every request that is waiting for one
  want_bump := node[n].bump_request;
  for i: initiator_t do
    parts[i] := node[n].pending[i].phase = BUMP;
    if parts[i] then
      want_bump := true;
    end;
  end;
  if is_initiator(n) then
    if initiator[n].busy then
      if initiator[n].own = OWN_BUMP then
        parts[n] := true;
        want_bump := true;
      end;
    end;
  end;
  if want_bump then
    if bump_needs_empty(node[n].epoch) & !previous_zero then
      for i: initiator_t do
        if parts[i] & initiator[i].busy then
          if i = n | node[n].pending[i].phase != BUMP then
            initiator[i].waited := true;
          elsif node[n].pending[i].seq = initiator[i].seq then
            initiator[i].waited := true;
          end;
        end;
      end;
    else
      doom(n, parts);
      bump(n);
      node[n].bump_request := false;
      for i: initiator_t do
        if node[n].pending[i].phase = BUMP then
          node[n].pending[i].phase := WAIT;
        end;
      end;
      if is_initiator(n) then
        if initiator[n].busy then
          if initiator[n].own = OWN_BUMP then
            initiator[n].own := OWN_WAIT;
          end;
        end;
      end;
    end;
  end;

  -- consume or forward
  if input.valid then
    switch input.kind
    case CMD:
      assert is_initiator(input.initiator) "command from a node that cannot initiate";
      if input.initiator != n then
        output := input;
        clear_ack(node[n].ack[input.initiator]);
        node[n].pending[input.initiator].phase := BUMP;
        node[n].pending[input.initiator].seq := input.seq;
      elsif initiator[n].busy & input.seq = initiator[n].seq then
        assert initiator[n].command = OUT "command came home twice";
        initiator[n].command := HOME;
      end;
    case ACK:
      assert input.responder != input.initiator "acknowledgment from its own initiator";
      if input.initiator != n then
        assert input.responder != n "own acknowledgment came home";
        output := input;
      else
        if initiator[n].busy & input.seq = initiator[n].seq
           & (initiator[n].command = HOME | !HOME_FIRST) then
          assert !initiator[n].acked[input.responder] "acknowledgment counted twice";
          initiator[n].acked[input.responder] := true;
        end;
      end;
    case ANNOUNCE:
      if input.initiator != n then
        output := input;
        if is_initiator(input.initiator) then
          clear_pending(node[n].pending[input.initiator]);
          clear_ack(node[n].ack[input.initiator]);
        end;
      else
        -- a second copy can come home after the first; it is ignored
        if node[n].announce = TRAVELLING then
          node[n].announce := READY;
          undefine node[n].resend_timer;
        end;
      end;
    end;
  end;

  -- insert into an empty slot: announcement, then acknowledgments, then own command
  if !output.valid then
    if node[n].announce = UNSENT then
      output.valid := true;
      output.kind := ANNOUNCE;
      output.initiator := n;
      node[n].announce := TRAVELLING;
      node[n].resend_timer := 0;
    else
      for i: initiator_t do
        if !output.valid & node[n].ack[i].valid then
          output.valid := true;
          output.kind := ACK;
          output.initiator := i;
          output.responder := n;
          output.seq := node[n].ack[i].seq;
          clear_ack(node[n].ack[i]);
        end;
      end;
      if !output.valid & is_initiator(n) then
        if initiator[n].busy then
          if initiator[n].command = DUE then
            output.valid := true;
            output.kind := CMD;
            output.initiator := n;
            output.seq := initiator[n].seq;
            initiator[n].command := OUT;
          end;
        end;
      end;
    end;
  end;

  -- announcement resend
  if node[n].announce = TRAVELLING then
    if node[n].resend_timer = RESEND - 1 then
      node[n].announce := UNSENT;
      undefine node[n].resend_timer;
    else
      node[n].resend_timer := node[n].resend_timer + 1;
    end;
  end;

  -- completion and timeout
  if is_initiator(n) then
    if initiator[n].busy then
      all_acked := true;
      for r: node_t do
        if r != n & !initiator[n].acked[r] then
          all_acked := false;
        end;
      end;
      if initiator[n].own = OWN_DONE & all_acked & initiator[n].command = HOME then
        assert nothing_doomed(n) "DONE with an old-epoch translation or access left";
        initiator[n].busy := false;
        initiator[n].done := true;
        initiator[n].clean := true;
        undefine initiator[n].command;
        undefine initiator[n].own;
        undefine initiator[n].acked;
        undefine initiator[n].disturbed;
        undefine initiator[n].waited;
      end;
    end;
  end;
end;

procedure start();
begin
  for n: node_t do
    clear_message(ring[n]);
    node[n].in_reset := false;
    reset_node(n);
    node[n].announce := READY;
  end;
  for i: initiator_t do
    initiator[i].left := (i = 0 ? SHOOTDOWNS : SHOOTDOWNS_1);
    clear_initiator(initiator[i]);
  end;
  resets_left := RESETS;
  bumps_left := BUMPS;
  translations_left := TRANSLATIONS;
end;

startstate
begin
  start();
end;

-- Clock edge

rule "tick"
var
  next_ring: array [node_t] of message_t;
begin
  for n: node_t do
    node_tick(n, next_ring[(n + 1) % NODES]);
    -- With nothing outstanding only the distance to the next bump that
    -- must wait matters, so epochs are kept modulo EPOCHS / 2.
    if HALF_WRAP & node[n].current = 0 & node[n].previous = 0 then
      node[n].epoch := node[n].epoch % (EPOCHS / 2);
    end;
  end;
  ring := next_ring;
end;

-- Core and walker

ruleset n: node_t; s: slot_t do
  -- the walker's node translates from its entry, the others from entries
  -- not modelled
  rule "translate"
    n != QUIET & !node[n].in_reset & !node[n].access[s].valid
    & translations_left > 0 & (n != WALKER | node[n].entry.valid)
    & (s = 0 | node[n].access[(s + ACCESSES - 1) % ACCESSES].valid)
  ==>
  begin
    translations_left := translations_left - 1;
    node[n].access[s].valid := true;
    node[n].access[s].tag := node[n].epoch;
    clear_doomed(node[n].access[s].doomed);
    node[n].current := node[n].current + 1;
  end;

  rule "retire"
    !node[n].in_reset & node[n].access[s].valid
  ==>
  begin
    if node[n].access[s].tag = node[n].epoch then
      assert node[n].current > 0 "current counter underflow";
      node[n].current := node[n].current - 1;
    else
      assert node[n].previous > 0 "previous counter underflow";
      node[n].previous := node[n].previous - 1;
    end;
    -- keep the slots packed
    for t: slot_t do
      if t >= s & t < ACCESSES - 1 then
        node[n].access[t] := node[n].access[(t + 1) % ACCESSES];
      end;
    end;
    clear_access(node[n].access[ACCESSES - 1]);
  end;
end;

ruleset n: node_t do
  rule "walk starts"
    n = WALKER & !node[n].in_reset & !node[n].entry.valid & !node[n].walk.valid
  ==>
  begin
    node[n].walk.valid := true;
    node[n].walk.stale := false;
    clear_doomed(node[n].walk.doomed);
  end;

  -- a stale walk installs nothing and starts again from the root
  rule "walk ends"
    !node[n].in_reset & node[n].walk.valid
  ==>
  begin
    if node[n].walk.stale then
      node[n].walk.stale := false;
      clear_doomed(node[n].walk.doomed);
    else
      node[n].entry.valid := true;
      node[n].entry.doomed := node[n].walk.doomed;
      clear_walk(node[n].walk);
    end;
  end;

  -- Monitor

  rule "EPOCH_BUMP"
    n = BUMPER & !node[n].in_reset & !node[n].bump_request & bumps_left > 0
  ==>
  begin
    bumps_left := bumps_left - 1;
    node[n].bump_request := true;
  end;

  rule "SHOOTDOWN"
    is_initiator(n) & !node[n].in_reset & node[n].announce = READY
    & !initiator[n].busy & initiator[n].left > 0
  ==>
  var any_in_reset: boolean;
  begin
    any_in_reset := false;
    for m: node_t do
      if node[m].in_reset then
        any_in_reset := true;
      end;
    end;
    -- Everything that exists now is from the old epoch at its node. Each
    -- node adds what it translates until its own bump.
    for m: node_t do
      if node[m].entry.valid then
        node[m].entry.doomed[n] := true;
      end;
      if node[m].walk.valid then
        node[m].walk.doomed[n] := !node[m].walk.stale;
      end;
      for s: slot_t do
        if node[m].access[s].valid then
          node[m].access[s].doomed[n] := true;
        end;
      end;
    end;
    initiator[n].left := initiator[n].left - 1;
    initiator[n].busy := true;
    initiator[n].done := false;
    initiator[n].timed_out := false;
    initiator[n].seq := (initiator[n].seq + 1) % SEQS;
    initiator[n].command := DUE;
    initiator[n].own := OWN_BUMP;
    for r: node_t do
      initiator[n].acked[r] := false;
    end;
    initiator[n].disturbed := any_in_reset;
    initiator[n].waited := false;
  end;

  -- The timeout register can hold any value above the time a command needs
  -- to go round the ring. A timeout with no reset and nothing to wait for is
  -- allowed only while another shootdown can follow it and end cleanly.
  rule "timeout"
    is_initiator(n) & !node[n].in_reset & initiator[n].busy
    & (initiator[n].command != OUT | !command_on_ring(n))
    & (initiator[n].disturbed | initiator[n].waited | initiator[n].left > 0)
  ==>
  begin
    initiator[n].clean := initiator[n].disturbed | initiator[n].waited;
    initiator[n].busy := false;
    initiator[n].timed_out := true;
    undefine initiator[n].command;
    undefine initiator[n].own;
    undefine initiator[n].acked;
    undefine initiator[n].disturbed;
    undefine initiator[n].waited;
  end;

  -- Reset of a node and its core

  rule "reset"
    !node[n].in_reset & resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    node[n].in_reset := true;
    reset_node(n);
    undefine node[n].announce;
    if is_initiator(n) then
      clear_initiator(initiator[n]);
    end;
    for i: initiator_t do
      if initiator[i].busy then
        initiator[i].disturbed := true;
      end;
    end;
  end;

  rule "reset release"
    node[n].in_reset
  ==>
  begin
    node[n].in_reset := false;
    node[n].announce := UNSENT;
  end;
end;

-- A run whose writes, translations and resets are all used up ends on a
-- quiet ring and starts again, so that a finished run is not a deadlock.
rule "start again"
  resets_left = 0 & bumps_left = 0 & translations_left = 0
  & forall i: initiator_t do !initiator[i].busy & initiator[i].left = 0 end
  & forall n: node_t do
      !ring[n].valid & !node[n].in_reset & node[n].announce = READY
      & !node[n].bump_request & node[n].current = 0 & node[n].previous = 0
      & forall i: initiator_t do
          node[n].pending[i].phase = IDLE & !node[n].ack[i].valid
        end
    end
==>
begin
  start();
end;

-- Properties

invariant "counters match the accesses they count"
  forall n: node_t do
    node[n].in_reset
    | (node[n].current = counted(n, false) & node[n].previous = counted(n, true))
  end;

invariant "no old-epoch translation or access after DONE"
  forall i: initiator_t do
    !initiator[i].done | nothing_doomed(i)
  end;

-- From every state a quiet ring can be reached, with every node ready and
-- every initiator's last shootdown ended cleanly.
liveness "shootdowns complete"
  forall i: initiator_t do !initiator[i].busy & initiator[i].clean end
  & forall n: node_t do !node[n].in_reset -> node[n].announce = READY end;
