-- Flood protocol message model
--
-- Three nodes with IDs 0 < 1 < 2, where the lower ID wins. Nodes 0 and 1 are
-- root-eligible and node 2 is not. Air frames go into a queue per receiver,
-- where they can arrive twice through two parents or be lost. Time is
-- abstract: timeouts, parent staleness, backoff expiry, fit outcomes and
-- CCA aborts are free choices, except that the air keeps the lateness bound
-- of the specification. A node hears a sync instance first at some copy,
-- and every later copy ends within ROOT_TIMEOUT of that one, while a timeout
-- comes at least ROOT_TIMEOUT after the node's last accepted sync. So a node
-- cannot time out while a copy of an instance that it heard at or before its
-- last accepted sync is still in flight anywhere, or still waits to be sent
-- by another node.
--
-- Left out to keep the run under five minutes: the root sync period (a root
-- may send at any time, up to MAX_SYNCS syncs in the whole run), the stagger
-- of the election, promotion after PROMOTE_POINTS points instead of eight,
-- one retry instead of MAX_RETRIES, HOP_LIMIT of 3, enable, reset (so no
-- root restarts), and the fit pipeline itself (fit_pipeline.m). Each
-- receiver holds one frame in flight, so two frames never overtake each
-- other at one receiver, and a frame that meets a full receiver is lost.
-- With three syncs the run under the lateness bound does not finish in five
-- minutes.

const
  NODES: 3;
  SEQ_MOD: 8;                  -- 3-bit sequence numbers
  SEQ_HALF: 4;
  MAX_SYNCS: 2;                -- syncs issued by all roots in one run
  MAX_TIMEOUTS: 0;             -- follower timeouts in one run, 0 for any number
  QUEUE_DEPTH: 1;
  HOP_LIMIT: 3;
  PROMOTE_POINTS: 2;
  MAX_RETRIES: 1;
  -- Refuse a relay of the remembered root unless its sequence is newer than
  -- the remembered one. False gives the earlier rule, which refused only the
  -- remembered sequence itself.
  RELAY_MEMORY_NEWER: true;
  -- Clear the relay memory at this many refusals in a row within one epoch.
  -- The RTL clears it at the fourth, but two syncs in a run give at most two
  -- in a row.
  REFUSALS_TO_CLEAR: 2;
  -- Exempt copies of the remembered root from the lateness bound, so they
  -- can arrive however late while that root is remembered, as the
  -- specification claims the memory allows. A copy that was exempt at a
  -- timeout and finds another root remembered is lost, as the bound says.
  LATE_REMEMBERED_ROOT: false;
  -- A new root continues from the newer of its own last sent sequence and
  -- the newest accepted one, so an earlier tenure of the same root ID
  -- never makes its syncs look old or duplicate.
  SEQ_FROM_OWN_TENURE: true;
  -- Drop a relay whose own fit applied while the node is out of sync, as
  -- for a dropped fit. Otherwise it waits for an in-sync state that only a
  -- newer point can bring, and that point replaces it anyway.
  ALARM_DROPS_RELAY: true;

type
  node_t: 0..NODES-1;
  seq_t: 0..SEQ_MOD-1;
  ghost_t: 0..MAX_SYNCS;
  hop_t: 0..HOP_LIMIT;
  slot_t: 0..QUEUE_DEPTH-1;
  role_t: enum { UNSYNCED, FOLLOWER, ROOT };
  relay_t: enum { RELAY_NONE, RELAY_WAIT, RELAY_DEAD };

  frame_t: record
    src: node_t;
    root: node_t;
    seq: seq_t;
    ghost: ghost_t;            -- true issue order, never on air
    hop: hop_t;
  end;

  queue_t: record
    valid: array [slot_t] of boolean;
    frame: array [slot_t] of frame_t;
  end;

  node_state_t: record
    role: role_t;
    root: node_t;
    seq: seq_t;
    ghost: ghost_t;
    parent: node_t;
    parent_hop: hop_t;
    parent_stale: boolean;
    points: 0..PROMOTE_POINTS;
    in_sync: boolean;
    fit_busy: boolean;         -- fit of the newest point not yet out
    fit_ghost: ghost_t;

    -- pending relay or root sync, not yet committed
    relay: relay_t;
    relay_frame: frame_t;
    relay_backoff: boolean;
    relay_fit: boolean;
    relay_retries: 0..MAX_RETRIES;
    relay_is_sync: boolean;

    -- committed TX frame
    tx_busy: boolean;
    tx_frame: frame_t;
    tx_retry_ok: boolean;
    tx_retries: 0..MAX_RETRIES;
    tx_is_sync: boolean;

    last_root: node_t;         -- last committed relay
    last_seq: seq_t;
    refusals: 0..REFUSALS_TO_CLEAR-1;
    sent_seq: seq_t;           -- last sequence sent as root
    has_sent: boolean;
  end;

var
  node: array [node_t] of node_state_t;
  air: array [node_t] of queue_t;
  issued: ghost_t;
  timeouts: 0..MAX_TIMEOUTS;
  relayed: array [node_t] of array [node_t] of array [seq_t] of boolean;
  heard: array [node_t] of array [ghost_t] of boolean;
  bounded: array [node_t] of array [ghost_t] of boolean;
  overdue: array [node_t] of array [ghost_t] of boolean;

function eligible(n: node_t): boolean;
begin
  return n != 2;
end;

function newer(s: seq_t; c: seq_t): boolean;
var d: 0..SEQ_MOD-1;
begin
  d := (s + SEQ_MOD - c) % SEQ_MOD;
  return d >= 1 & d < SEQ_HALF;
end;

-- A copy of f may still reach n only before n's next timeout
function bound_holds(n: node_t; f: frame_t): boolean;
begin
  if !bounded[n][f.ghost] then return false; endif;
  if LATE_REMEMBERED_ROOT & !isundefined(node[n].last_root) then
    if f.root = node[n].last_root then return false; endif;
  endif;
  return true;
end;

-- No copy that the bound keeps ahead of a timeout of n is still to come.
-- A copy in flight to another node counts too, because that node may relay
-- it to n.
function timeout_allowed(n: node_t): boolean;
begin
  for m: node_t do
    for i: slot_t do
      if air[m].valid[i] then
        if bound_holds(n, air[m].frame[i]) then return false; endif;
      endif;
    endfor;
    if m != n then
      if node[m].relay = RELAY_WAIT then
        if bound_holds(n, node[m].relay_frame) then return false; endif;
      endif;
      if node[m].tx_busy then
        if bound_holds(n, node[m].tx_frame) then return false; endif;
      endif;
    endif;
  endfor;
  return true;
end;

-- A sync instance is live while a copy of it is in flight or waits to be sent
function live(g: ghost_t): boolean;
begin
  for m: node_t do
    for i: slot_t do
      if air[m].valid[i] then
        if air[m].frame[i].ghost = g then return true; endif;
      endif;
    endfor;
    if node[m].relay = RELAY_WAIT then
      if node[m].relay_frame.ghost = g then return true; endif;
    endif;
    if node[m].tx_busy then
      if node[m].tx_frame.ghost = g then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Forget what nodes heard of instances that no copy is left of
procedure collect();
begin
  for g: ghost_t do
    if !live(g) then
      for n: node_t do
        heard[n][g] := false;
        bounded[n][g] := false;
        overdue[n][g] := false;
      endfor;
    endif;
  endfor;
end;

-- Mark the live instances that a timeout of n leaves behind under the bound
procedure pass_timeout(n: node_t);
begin
  for g: ghost_t do
    if bounded[n][g] & live(g) then overdue[n][g] := true; endif;
  endfor;
  if MAX_TIMEOUTS > 0 then timeouts := timeouts + 1; endif;
end;

-- Refuse a relay that the relay memory covers
function remembered(n: node_t; f: frame_t): boolean;
begin
  if isundefined(node[n].last_root) then return false; endif;
  if node[n].last_root != f.root then return false; endif;
  if RELAY_MEMORY_NEWER then
    return !newer(f.seq, node[n].last_seq);
  endif;
  return f.seq = node[n].last_seq;
end;

-- Clear the relay and fit state of one node
procedure drop_relay(n: node_t);
begin
  node[n].relay := RELAY_NONE;
  undefine node[n].relay_frame;
  node[n].relay_backoff := false;
  node[n].relay_fit := false;
  node[n].relay_retries := 0;
  node[n].relay_is_sync := false;
end;

-- Start a new epoch, and with it a new count of refusals
procedure new_epoch(n: node_t);
begin
  drop_relay(n);
  node[n].refusals := 0;
  node[n].fit_busy := false;
  undefine node[n].fit_ghost;
  node[n].points := 0;
  -- a committed frame finishes but is never retried
  node[n].tx_retry_ok := false;
end;

procedure become_unsynced(n: node_t);
begin
  new_epoch(n);
  node[n].role := UNSYNCED;
  undefine node[n].root;
  undefine node[n].seq;
  undefine node[n].ghost;
  undefine node[n].parent;
  undefine node[n].parent_hop;
  node[n].parent_stale := false;
end;

-- Request a root sync with the next sequence
procedure request_sync(n: node_t; s: seq_t);
begin
  drop_relay(n);
  node[n].tx_retry_ok := false;
  issued := issued + 1;
  node[n].seq := s;
  node[n].ghost := issued;
  node[n].sent_seq := s;
  node[n].has_sent := true;
  node[n].relay := RELAY_WAIT;
  node[n].relay_frame.src := n;
  node[n].relay_frame.root := n;
  node[n].relay_frame.seq := s;
  node[n].relay_frame.ghost := issued;
  node[n].relay_frame.hop := 0;
  node[n].relay_backoff := true;
  node[n].relay_fit := true;
  node[n].relay_is_sync := true;
end;

procedure become_root(n: node_t; from_unsynced: boolean);
var s: seq_t;
begin
  if from_unsynced then s := 1; else s := (node[n].seq + 1) % SEQ_MOD; endif;
  if SEQ_FROM_OWN_TENURE & node[n].has_sent then
    if from_unsynced | newer(node[n].sent_seq, node[n].seq) then
      s := (node[n].sent_seq + 1) % SEQ_MOD;
    endif;
  endif;
  new_epoch(n);
  node[n].role := ROOT;
  node[n].root := n;
  undefine node[n].parent;
  undefine node[n].parent_hop;
  node[n].parent_stale := false;
  -- a root that never locked takes its own time as network time
  node[n].in_sync := true;
  if issued < MAX_SYNCS then
    request_sync(n, s);
  else
    node[n].seq := s;
    undefine node[n].ghost;
  endif;
end;

-- Count refusals in a row, whatever the hop, and clear the memory at the limit
procedure count_refusal(n: node_t; refused: boolean);
begin
  if !refused then
    node[n].refusals := 0;
  elsif node[n].refusals = REFUSALS_TO_CLEAR - 1 then
    node[n].refusals := 0;
    undefine node[n].last_root;
    undefine node[n].last_seq;
  else
    node[n].refusals := node[n].refusals + 1;
  endif;
end;

-- Take a point and schedule its relay
procedure take_point(n: node_t; f: frame_t);
var refused: boolean;
begin
  assert !isundefined(node[n].root) & f.root = node[n].root "point of another root";
  if node[n].points < PROMOTE_POINTS then
    node[n].points := node[n].points + 1;
  endif;
  node[n].fit_busy := true;
  node[n].fit_ghost := f.ghost;
  drop_relay(n);
  node[n].tx_retry_ok := false;
  refused := remembered(n, f);
  count_refusal(n, refused);
  if f.hop + 1 < HOP_LIMIT & !refused then
    node[n].relay := RELAY_WAIT;
    node[n].relay_frame := f;
    node[n].relay_frame.src := n;
    node[n].relay_frame.hop := f.hop + 1;
  endif;
end;

procedure accept(n: node_t; f: frame_t);
begin
  for g: ghost_t do
    if heard[n][g] then bounded[n][g] := true; endif;
  endfor;
  node[n].seq := f.seq;
  node[n].ghost := f.ghost;
  node[n].parent := f.src;
  node[n].parent_hop := f.hop;
  node[n].parent_stale := false;
  take_point(n, f);
end;

-- Remove a frame and close the gap
procedure remove_frame(n: node_t; i: slot_t);
begin
  for j: slot_t do
    if j >= i & j < QUEUE_DEPTH - 1 then
      air[n].valid[j] := air[n].valid[j + 1];
      air[n].frame[j] := air[n].frame[j + 1];
    endif;
  endfor;
  air[n].valid[QUEUE_DEPTH - 1] := false;
  undefine air[n].frame[QUEUE_DEPTH - 1];
end;

-- Send a frame to every other node
procedure broadcast(n: node_t; f: frame_t);
var placed: boolean;
begin
  for m: node_t do
    if m != n then
      placed := false;
      for i: slot_t do
        if !placed & !air[m].valid[i] then
          air[m].valid[i] := true;
          air[m].frame[i] := f;
          placed := true;
        endif;
      endfor;
    endif;
  endfor;
end;

startstate "cold start"
  for n: node_t do
    undefine node[n];
    node[n].role := UNSYNCED;
    node[n].parent_stale := false;
    node[n].points := 0;
    node[n].in_sync := false;
    node[n].fit_busy := false;
    node[n].relay := RELAY_NONE;
    node[n].relay_backoff := false;
    node[n].relay_fit := false;
    node[n].relay_retries := 0;
    node[n].relay_is_sync := false;
    node[n].tx_busy := false;
    node[n].tx_retry_ok := false;
    node[n].tx_retries := 0;
    node[n].tx_is_sync := false;
    node[n].has_sent := false;
    node[n].refusals := 0;
    for i: slot_t do
      air[n].valid[i] := false;
      undefine air[n].frame[i];
    endfor;
    for r: node_t do
      for s: seq_t do
        relayed[n][r][s] := false;
      endfor;
    endfor;
    for g: ghost_t do
      heard[n][g] := false;
      bounded[n][g] := false;
      overdue[n][g] := false;
    endfor;
  endfor;
  issued := 0;
  timeouts := 0;
endstartstate;

ruleset n: node_t do

  -- Receive one frame, in any order
  ruleset i: slot_t do
    rule "receive"
      air[n].valid[i]
    ==>
    var f: frame_t;
    begin
      f := air[n].frame[i];
      remove_frame(n, i);

      if overdue[n][f.ghost] &
         (isundefined(node[n].last_root) | f.root != node[n].last_root) then
        -- past the bound, so this copy never arrives
      else
        heard[n][f.ghost] := true;
        if f.root = n then
          -- drop and count
        elsif node[n].role = UNSYNCED | f.root < node[n].root then
          if node[n].role != UNSYNCED then new_epoch(n); endif;
          node[n].role := FOLLOWER;
          node[n].root := f.root;
          accept(n, f);
        elsif f.root > node[n].root then
          -- drop and count
        elsif node[n].role = ROOT then
          error "root heard a frame of its own root ID from a follower";
        elsif newer(f.seq, node[n].seq) then
          if f.src = node[n].parent | f.hop <= node[n].parent_hop | node[n].parent_stale then
            assert f.ghost > node[n].ghost "accepted sequence is not newer";
            accept(n, f);
          endif;
        elsif f.seq = node[n].seq then
          assert f.ghost = node[n].ghost "same wire sequence, different sync";
          if f.hop < node[n].parent_hop then
            node[n].parent := f.src;
            node[n].parent_hop := f.hop;
          endif;
        elsif newer(node[n].seq, f.seq) | (f.seq + SEQ_MOD - node[n].seq) % SEQ_MOD = SEQ_HALF then
          -- older, drop and count
        else
          error "frame matches no row";
        endif;
      endif;
      collect();
    endrule;

    rule "lose frame"
      air[n].valid[i]
    ==>
    begin
      remove_frame(n, i);
      collect();
    endrule;
  endruleset;

  -- Root sync period
  rule "sync period"
    node[n].role = ROOT & issued < MAX_SYNCS
  ==>
  begin
    request_sync(n, (node[n].seq + 1) % SEQ_MOD);
    collect();
  endrule;

  -- Parent stale after 1.5 sync periods
  rule "parent stale"
    node[n].role = FOLLOWER & !node[n].parent_stale
  ==>
  begin
    node[n].parent_stale := true;
    collect();
  endrule;

  -- Follower timeout
  rule "root timeout"
    node[n].role = FOLLOWER & (MAX_TIMEOUTS = 0 | timeouts < MAX_TIMEOUTS) &
    timeout_allowed(n)
  ==>
  begin
    pass_timeout(n);
    if eligible(n) then
      become_root(n, false);
    else
      become_unsynced(n);
    endif;
    collect();
  endrule;

  -- Election from unsynced
  rule "election"
    node[n].role = UNSYNCED & eligible(n) & timeout_allowed(n)
  ==>
  begin
    become_root(n, true);
    collect();
  endrule;

  -- Promotion of a lower-ID follower
  rule "promotion"
    node[n].role = FOLLOWER & eligible(n) & n < node[n].root &
    node[n].in_sync & node[n].points = PROMOTE_POINTS
  ==>
  begin
    become_root(n, false);
    collect();
  endrule;

  -- Fit of the newest point applied, in or out of sync
  ruleset alarm: boolean do
    rule "fit applied"
      node[n].fit_busy
    ==>
    begin
      node[n].fit_busy := false;
      node[n].in_sync := !alarm;
      if node[n].relay = RELAY_WAIT & !node[n].relay_is_sync &
         node[n].relay_frame.ghost = node[n].fit_ghost then
        if alarm & ALARM_DROPS_RELAY then
          drop_relay(n);
        else
          node[n].relay_fit := true;
        endif;
      endif;
      undefine node[n].fit_ghost;
      collect();
    endrule;
  endruleset;

  rule "fit dropped"
    node[n].fit_busy
  ==>
  begin
    node[n].fit_busy := false;
    if node[n].relay = RELAY_WAIT & !node[n].relay_is_sync &
       node[n].relay_frame.ghost = node[n].fit_ghost then
      drop_relay(n);
    endif;
    undefine node[n].fit_ghost;
    collect();
  endrule;

  rule "backoff expired"
    node[n].relay = RELAY_WAIT & !node[n].relay_backoff
  ==>
  begin
    node[n].relay_backoff := true;
    collect();
  endrule;

  -- Release a relay or root sync to the transmitter
  rule "commit"
    node[n].relay = RELAY_WAIT & node[n].relay_backoff & node[n].relay_fit &
    node[n].in_sync & !node[n].tx_busy
  ==>
  begin
    assert node[n].role != UNSYNCED & node[n].relay_frame.root = node[n].root
      "relay of an ended epoch released";
    assert node[n].relay_is_sync = (node[n].role = ROOT) "relay kind does not match role";
    node[n].tx_busy := true;
    node[n].tx_frame := node[n].relay_frame;
    node[n].tx_retry_ok := true;
    node[n].tx_retries := node[n].relay_retries;
    node[n].tx_is_sync := node[n].relay_is_sync;
    if !node[n].relay_is_sync then
      node[n].last_root := node[n].relay_frame.root;
      node[n].last_seq := node[n].relay_frame.seq;
      node[n].refusals := 0;
    endif;
    drop_relay(n);
    collect();
  endrule;

  rule "tx done"
    node[n].tx_busy
  ==>
  begin
    if !node[n].tx_is_sync then
      assert !relayed[n][node[n].tx_frame.root][node[n].tx_frame.seq]
        "second relay of one root and sequence";
      relayed[n][node[n].tx_frame.root][node[n].tx_frame.seq] := true;
    endif;
    broadcast(n, node[n].tx_frame);
    node[n].tx_busy := false;
    undefine node[n].tx_frame;
    node[n].tx_retry_ok := false;
    node[n].tx_retries := 0;
    node[n].tx_is_sync := false;
    collect();
  endrule;

  rule "cca abort"
    node[n].tx_busy
  ==>
  begin
    -- retry only if nothing replaced the frame in the meantime
    if node[n].tx_retry_ok & node[n].tx_retries < MAX_RETRIES & node[n].relay = RELAY_NONE then
      node[n].relay := RELAY_WAIT;
      node[n].relay_frame := node[n].tx_frame;
      node[n].relay_backoff := false;
      node[n].relay_fit := true;
      node[n].relay_retries := node[n].tx_retries + 1;
      node[n].relay_is_sync := node[n].tx_is_sync;
    endif;
    node[n].tx_busy := false;
    undefine node[n].tx_frame;
    node[n].tx_retry_ok := false;
    node[n].tx_retries := 0;
    node[n].tx_is_sync := false;
    collect();
  endrule;

endruleset;

-- Quiet network
rule "idle"
  issued = MAX_SYNCS &
  forall n: node_t do
    !node[n].tx_busy & node[n].relay != RELAY_WAIT &
    forall i: slot_t do !air[n].valid[i] endforall
  endforall
==>
begin
  collect();
endrule;

invariant "one root ID per root"
  forall n: node_t do node[n].role = ROOT -> node[n].root = n endforall;

invariant "unsynced node holds no relay"
  forall n: node_t do node[n].role = UNSYNCED -> node[n].relay = RELAY_NONE endforall;

-- Only late copies of the remembered root make refusals in a row, and a node
-- that relayed and has no memory was cleared by them.
cover "memory cleared by refusals"
  !LATE_REMEMBERED_ROOT |
  exists n: node_t do
    isundefined(node[n].last_root) &
    exists r: node_t do exists s: seq_t do relayed[n][r][s] endexists endexists
  endexists;

liveness "network drains"
  forall n: node_t do
    !node[n].tx_busy & node[n].relay != RELAY_WAIT &
    forall i: slot_t do !air[n].valid[i] endforall
  endforall;
