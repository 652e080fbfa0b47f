-- TSCH prefetch pipeline model
--
-- One rule per clock cycle. Every input of a cycle is a free choice: one
-- host command reaching the TX queue (QUEUE or FREE of a descriptor, or a
-- write of a neighbor entry), the prefetch strobe with the cell that the
-- scheduler chose, a slot start, one event of the sequencer (a frame goes
-- on air, the slot is cut before the frame started, CCA busy, the outcome
-- of a frame on air, or a NOT_SENT that it owes), and one change of the
-- schedule (network time step, RUN cleared or set, sync flag falling or
-- rising). Every unit reads the registered state at the start of the cycle
-- and writes at its end. A schedule change never comes in the cycle of a
-- host command or of an outcome other than CCA busy or a cut, because it
-- acts on the slot clock and the sequencer only, which reach the queue
-- through outcomes in later cycles.
--
-- The TX queue offers its frames from the state at the start of the
-- prefetch cycle P, locks the chosen descriptor at the end of P and shows
-- the plan in P+1, when the sequencer takes it. The sequencer holds it until
-- the slot start, which is at least 64 cycles after P, so a plan is always
-- held by then. The sequencer sends one outcome per cycle, so NOT_SENT
-- outcomes that fall due together wait in its owed flags.
--
-- Two descriptors and two neighbors are the smallest size at which a
-- frame to one neighbor can be on air while the plan of the next slot
-- holds a frame to the other, so that a stop leaves two locked descriptors.
--
-- Left out to keep the run under five minutes: the broadcast queue (a
-- shared cell to any neighbor is kept), TSU frames and SYNC cells, RX-only
-- cells (a TX cell without a ready frame plans the same empty slot), the
-- result codes of DONE, the LFSR (a draw gives the largest window of the
-- new BE), BE from MIN_BE 0 to MAX_BE 1, one retry, the pending state and
-- START_LEAD before the first slot (RUN starts at once), the walker and
-- link lists (the cell is a free choice), and the numbers of the time base.

const
  NUM_DESC: 2;
  NEIGHBORS: 2;
  MAX_RETRIES: 1;
  MIN_BE: 0;
  MAX_BE: 1;
  WINDOW_MAX: 1;               -- 2^MAX_BE - 1
  -- A neighbor whose oldest unfinished frame is locked offers no frame.
  LOCK_BLOCKS_NEIGHBOR: true;
  -- The sequencer owes NOT_SENT for a plan that it holds, and for a frame
  -- not yet on air, when network time steps. False drops them.
  NOT_SENT_ON_STOP: true;
  -- The sequencer takes a plan that reaches it in or after the stop cycle
  -- and owes NOT_SENT for it. False ignores a plan while stopped.
  PLAN_AFTER_STOP_TAKEN: true;
  -- A FREE that reaches the queue in the cycle that locks the descriptor is
  -- refused. False applies the FREE after the lock.
  LOCK_WINS_OVER_FREE: true;
  -- A neighbor write overrides the countdown and the outcome of its cycle.
  -- False applies them after it.
  NBR_WRITE_WINS: true;

  -- host commands: none, QUEUE of a descriptor to a neighbor, FREE of a
  -- descriptor, write of a neighbor entry
  CMD_QUEUE_BASE: 1;
  CMD_FREE_BASE: CMD_QUEUE_BASE + NUM_DESC * NEIGHBORS;
  CMD_NBR_BASE: CMD_FREE_BASE + NUM_DESC;
  CMD_COUNT: CMD_NBR_BASE + NEIGHBORS;

  -- prefetch cells: none, dedicated TX to a neighbor, shared TX to a
  -- neighbor, shared TX to any neighbor
  CELL_DEDICATED_BASE: 1;
  CELL_SHARED_BASE: CELL_DEDICATED_BASE + NEIGHBORS;
  CELL_ANY: CELL_SHARED_BASE + NEIGHBORS;
  CELL_COUNT: CELL_ANY + 1;

  -- sequencer events: none, frame on air, cut before the frame started,
  -- ACK, failure (CCA busy before the frame, no ACK after it), NOT_SENT
  -- owed for a descriptor
  EV_NONE: 0;
  EV_TX_START: 1;
  EV_CUT: 2;
  EV_ACK_OK: 3;
  EV_FAIL: 4;
  EV_OWED_BASE: 5;
  EV_COUNT: EV_OWED_BASE + NUM_DESC;

type
  desc_idx_t: 0..NUM_DESC-1;
  nbr_t: 0..NEIGHBORS-1;
  rank_t: 0..NUM_DESC-1;
  retry_t: 0..MAX_RETRIES;
  be_t: MIN_BE..MAX_BE;
  window_t: 0..WINDOW_MAX;
  command_t: 0..CMD_COUNT-1;
  cell_t: 0..CELL_COUNT-1;
  event_t: 0..EV_COUNT-1;

  desc_state_t: enum { FREE, QUEUED, LOCKED, DONE };
  mode_t: enum { STOPPED, RUNNING, FINISHING };
  phase_t: enum { IDLE, WAITING, ON_AIR };
  outcome_kind_t: enum { NOT_SENT, ACK_OK, NO_ACK, CCA_BUSY };
  control_t: enum { CTL_NONE, CTL_STEP, CTL_RUN_CLEAR, CTL_RUN_SET,
                    CTL_SYNC_FALL, CTL_SYNC_RISE };

  desc_t: record
    state: desc_state_t;
    neighbor: nbr_t;
    rank: rank_t;              -- queue place among unfinished descriptors
    retries: retry_t;
  end;

  nbr_state_t: record
    be: be_t;
    window: window_t;
  end;

  plan_t: record
    valid: boolean;
    frame: boolean;
    desc: desc_idx_t;
    shared: boolean;
  end;

var
  -- TX queue
  desc: array [desc_idx_t] of desc_t;
  nbr: array [nbr_t] of nbr_state_t;
  plan: plan_t;                -- txq_seq_plan, shown in the cycle after P

  -- sequencer
  held: plan_t;                -- plan of the next slot
  phase: phase_t;              -- frame of the current slot
  active: desc_idx_t;
  active_shared: boolean;
  owed: array [desc_idx_t] of boolean;

  -- slot clock
  mode: mode_t;
  prefetched: boolean;         -- the prefetch of the next slot has fired
  sync: boolean;

procedure clear_plan(var p: plan_t);
begin
  undefine p;
  p.valid := false;
end;

procedure clear_active();
begin
  phase := IDLE;
  undefine active;
  undefine active_shared;
end;

function unfinished(s: desc_state_t): boolean;
begin
  return s = QUEUED | s = LOCKED;
end;

-- Oldest unfinished frame to n if it is queued, or NUM_DESC for none
function offered(n: nbr_t): 0..NUM_DESC;
var best: 0..NUM_DESC;
begin
  best := NUM_DESC;
  for d: desc_idx_t do
    if desc[d].state = QUEUED & desc[d].neighbor = n then
      if best = NUM_DESC then
        best := d;
      elsif desc[d].rank < desc[best].rank then
        best := d;
      endif;
    endif;
  endfor;
  if LOCK_BLOCKS_NEIGHBOR & best != NUM_DESC then
    for d: desc_idx_t do
      if desc[d].state = LOCKED & desc[d].neighbor = n &
         desc[d].rank < desc[best].rank then
        best := NUM_DESC;
      endif;
    endfor;
  endif;
  return best;
end;

-- A QUEUED frame to n, locked head or not, which is what the countdown needs
function has_queued(n: nbr_t): boolean;
begin
  for d: desc_idx_t do
    if desc[d].state = QUEUED & desc[d].neighbor = n then
      return true;
    endif;
  endfor;
  return false;
end;

function serves(cell: cell_t; n: nbr_t): boolean;
begin
  return cell = CELL_DEDICATED_BASE + n | cell = CELL_SHARED_BASE + n | cell = CELL_ANY;
end;

function owners(d: desc_idx_t): 0..4;
var n: 0..4;
begin
  n := 0;
  if plan.valid & plan.frame & plan.desc = d then n := n + 1; endif;
  if held.valid & held.frame & held.desc = d then n := n + 1; endif;
  if phase != IDLE & active = d then n := n + 1; endif;
  if owed[d] then n := n + 1; endif;
  return n;
end;

-- Inputs that the state allows in this cycle
function enabled(command: command_t; cell: cell_t; start: boolean;
                 event: event_t; control: control_t): boolean;
begin
  -- slot clock
  if cell != 0 then
    if start | mode != RUNNING | prefetched then return false; endif;
  endif;
  if start then
    if plan.valid then return false; endif;
    if !((mode = RUNNING & prefetched) | mode = FINISHING) then return false; endif;
  endif;
  switch control
  case CTL_STEP: if mode = STOPPED then return false; endif;
  case CTL_RUN_CLEAR: if mode != RUNNING then return false; endif;
  case CTL_RUN_SET: if mode != STOPPED | !sync then return false; endif;
  case CTL_SYNC_FALL: if !sync then return false; endif;
  case CTL_SYNC_RISE: if sync then return false; endif;
  endswitch;

  -- sequencer
  switch event
  case EV_NONE:
    return true;
  case EV_TX_START:
    return !start & control != CTL_STEP & phase = WAITING & sync & mode != STOPPED;
  case EV_CUT:
    return !start & phase = WAITING;
  case EV_ACK_OK:
    return phase = ON_AIR;
  case EV_FAIL:
    return (!start & phase = WAITING) | phase = ON_AIR;
  else
    return owed[event - EV_OWED_BASE];
  endswitch;
end;

procedure cycle(command: command_t; cell: cell_t; start: boolean;
                event: event_t; control: control_t);
var
  desc_d: array [desc_idx_t] of desc_t;
  nbr_d: array [nbr_t] of nbr_state_t;
  plan_d: plan_t;
  mode_d: mode_t;
  stopping: boolean;
  chosen: 0..NUM_DESC;
  candidate: 0..NUM_DESC;
  outcome_valid: boolean;
  outcome_desc: desc_idx_t;
  outcome_kind: outcome_kind_t;
  outcome_shared: boolean;
  written: 0..NEIGHBORS;       -- neighbor entry written by the host, or none
  target: desc_idx_t;
  is_queue: boolean;
  is_free: boolean;
  accepted: boolean;
  refused: boolean;
  next_rank: 0..NUM_DESC;
  n: nbr_t;
begin
  desc_d := desc;
  nbr_d := nbr;
  clear_plan(plan_d);
  mode_d := mode;
  outcome_valid := false;
  undefine outcome_desc;
  undefine outcome_kind;
  undefine outcome_shared;
  stopping := control = CTL_STEP;
  is_queue := command >= CMD_QUEUE_BASE & command < CMD_FREE_BASE;
  is_free := command >= CMD_FREE_BASE & command < CMD_NBR_BASE;
  written := NEIGHBORS;
  if command >= CMD_NBR_BASE then written := command - CMD_NBR_BASE; endif;

  ------------------------------------------------------------ sequencer

  -- Take the plan shown this cycle
  if plan.valid then
    if held.valid then error "plan overwrites a held plan"; endif;
    if mode = STOPPED | stopping then
      if plan.frame & PLAN_AFTER_STOP_TAKEN then
        owed[plan.desc] := true;
      endif;
    else
      held := plan;
    endif;
  endif;

  -- Load the held plan at the slot start, or stop at the end of the last slot
  if start then
    if phase = WAITING then
      -- the frame of the ending slot never started
      owed[active] := true;
      clear_active();
    endif;
    if held.valid & held.frame then
      if mode = FINISHING | stopping | phase = ON_AIR | !sync then
        owed[held.desc] := true;
      else
        phase := WAITING;
        active := held.desc;
        active_shared := held.shared;
      endif;
    endif;
    clear_plan(held);
    prefetched := false;
    if mode = FINISHING then mode_d := STOPPED; endif;
  endif;

  -- Give up what a step leaves behind
  if stopping then
    if held.valid & held.frame & NOT_SENT_ON_STOP then
      owed[held.desc] := true;
    endif;
    clear_plan(held);
    if phase = WAITING & event != EV_FAIL & event != EV_CUT then
      if NOT_SENT_ON_STOP then owed[active] := true; endif;
      clear_active();
    endif;
  endif;

  -- Send one outcome
  switch event
  case EV_TX_START:
    phase := ON_AIR;
  case EV_CUT, EV_ACK_OK, EV_FAIL:
    outcome_valid := true;
    outcome_desc := active;
    outcome_shared := active_shared;
    if event = EV_CUT then
      outcome_kind := NOT_SENT;
    elsif event = EV_ACK_OK then
      outcome_kind := ACK_OK;
    elsif phase = WAITING then
      outcome_kind := CCA_BUSY;
    else
      outcome_kind := NO_ACK;
    endif;
    clear_active();
  case EV_NONE:
  else
    outcome_valid := true;
    outcome_desc := event - EV_OWED_BASE;
    outcome_kind := NOT_SENT;
    outcome_shared := false;
    owed[outcome_desc] := false;
  endswitch;

  ------------------------------------------------------------- TX queue

  -- Host command, against the state at the start of the cycle
  accepted := false;
  refused := false;
  undefine target;
  if is_queue then
    target := (command - CMD_QUEUE_BASE) / NEIGHBORS;
    if desc[target].state = FREE then
      accepted := true;
      desc_d[target].state := QUEUED;
      desc_d[target].neighbor := (command - CMD_QUEUE_BASE) % NEIGHBORS;
      desc_d[target].retries := 0;
    else
      refused := true;
    endif;
  elsif is_free then
    target := command - CMD_FREE_BASE;
    -- a FREE of a free descriptor changes nothing and is not refused
    if desc[target].state != LOCKED then
      accepted := true;
      undefine desc_d[target];
      desc_d[target].state := FREE;
    else
      refused := true;
    endif;
  elsif written != NEIGHBORS then
    accepted := true;
    nbr_d[written].be := MIN_BE;
    nbr_d[written].window := 0;
  endif;

  -- Decide the plan on the offer at the start of P
  if cell != 0 then
    chosen := NUM_DESC;
    for m: nbr_t do
      if serves(cell, m) then
        candidate := offered(m);
        if cell >= CELL_SHARED_BASE & nbr[m].window != 0 then
          if has_queued(m) & !(written = m & NBR_WRITE_WINS) then
            nbr_d[m].window := nbr[m].window - 1;
          endif;
        elsif candidate != NUM_DESC then
          if chosen = NUM_DESC then
            chosen := candidate;
          elsif desc[candidate].rank < desc[chosen].rank then
            chosen := candidate;
          endif;
        endif;
      endif;
    endfor;
    plan_d.valid := true;
    plan_d.frame := chosen != NUM_DESC;
    if chosen != NUM_DESC then
      if is_free & target = chosen then
        if LOCK_WINS_OVER_FREE then
          accepted := false;
          refused := true;
          desc_d[chosen] := desc[chosen];
          desc_d[chosen].state := LOCKED;
        endif;
        -- otherwise the FREE lands after the decision
      else
        desc_d[chosen].state := LOCKED;
      endif;
      plan_d.desc := chosen;
      plan_d.shared := cell >= CELL_SHARED_BASE;
    endif;
    prefetched := true;
  endif;

  -- Apply the outcome
  if outcome_valid then
    if desc[outcome_desc].state != LOCKED then
      error "outcome for a descriptor that is not locked";
    endif;
    n := desc[outcome_desc].neighbor;
    switch outcome_kind
    case NOT_SENT:
      desc_d[outcome_desc].state := QUEUED;
    case ACK_OK:
      desc_d[outcome_desc].state := DONE;
      if !(written = n & NBR_WRITE_WINS) then
        nbr_d[n].be := MIN_BE;
        nbr_d[n].window := 0;
      endif;
    else
      if desc[outcome_desc].retries = MAX_RETRIES then
        desc_d[outcome_desc].state := DONE;
      else
        desc_d[outcome_desc].state := QUEUED;
        desc_d[outcome_desc].retries := desc[outcome_desc].retries + 1;
      endif;
      if outcome_shared & !(written = n & NBR_WRITE_WINS) then
        if nbr[n].be < MAX_BE then nbr_d[n].be := nbr[n].be + 1; endif;
        nbr_d[n].window := (1 << nbr_d[n].be) - 1;
      endif;
    endswitch;
  endif;

  -- Keep the queue places of unfinished frames and put a new one last
  next_rank := 0;
  for d: desc_idx_t do
    if unfinished(desc_d[d].state) & unfinished(desc[d].state) then
      next_rank := next_rank + 1;
    endif;
  endfor;
  for d: desc_idx_t do
    if unfinished(desc_d[d].state) then
      if unfinished(desc[d].state) then
        desc_d[d].rank := 0;
        for e: desc_idx_t do
          if unfinished(desc_d[e].state) & unfinished(desc[e].state) then
            if desc[e].rank < desc[d].rank then
              desc_d[d].rank := desc_d[d].rank + 1;
            endif;
          endif;
        endfor;
      else
        desc_d[d].rank := next_rank;
      endif;
    else
      undefine desc_d[d].rank;
    endif;
  endfor;

  -- Check that no host command is lost
  if command != 0 then
    assert accepted != refused "host command neither taken nor refused";
  endif;
  if is_queue then
    if accepted then
      assert desc_d[target].state = QUEUED "accepted QUEUE lost";
    else
      assert desc[target].state != FREE "QUEUE of a free descriptor refused";
    endif;
  elsif is_free then
    if accepted then
      assert desc_d[target].state = FREE "accepted FREE lost";
    else
      assert desc_d[target].state != FREE "refused FREE taken";
    endif;
  elsif written != NEIGHBORS then
    assert nbr_d[written].be = MIN_BE & nbr_d[written].window = 0 "neighbor write lost";
  endif;

  ----------------------------------------------------------- slot clock

  switch control
  case CTL_STEP:
    mode_d := STOPPED;
    prefetched := false;
  case CTL_RUN_CLEAR:
    mode_d := FINISHING;
  case CTL_RUN_SET:
    mode_d := RUNNING;
    prefetched := false;
  case CTL_SYNC_FALL:
    sync := false;
  case CTL_SYNC_RISE:
    sync := true;
  endswitch;

  desc := desc_d;
  nbr := nbr_d;
  plan := plan_d;
  mode := mode_d;
end;

startstate "reset"
  for d: desc_idx_t do
    undefine desc[d];
    desc[d].state := FREE;
    owed[d] := false;
  endfor;
  for n: nbr_t do
    nbr[n].be := MIN_BE;
    nbr[n].window := 0;
  endfor;
  clear_plan(plan);
  clear_plan(held);
  phase := IDLE;
  undefine active;
  undefine active_shared;
  mode := STOPPED;
  prefetched := false;
  sync := true;
endstartstate;

-- A cycle without a schedule change
ruleset command: command_t; cell: cell_t; start: boolean; event: event_t do
  rule "clock"
    enabled(command, cell, start, event, CTL_NONE)
  ==>
  begin
    cycle(command, cell, start, event, CTL_NONE);
  endrule;
endruleset;

-- A cycle with a schedule change
ruleset control: control_t; cell: cell_t; start: boolean; event: event_t do
  rule "clock with a schedule change"
    control != CTL_NONE &
    (event = EV_NONE | event = EV_CUT | event = EV_FAIL) &
    enabled(0, cell, start, event, control)
  ==>
  begin
    cycle(0, cell, start, event, control);
  endrule;
endruleset;

invariant "every locked descriptor has exactly one owner"
  forall d: desc_idx_t do
    (desc[d].state = LOCKED -> owners(d) = 1) &
    (desc[d].state != LOCKED -> owners(d) = 0)
  endforall;

invariant "one locked frame per neighbor, its oldest"
  LOCK_BLOCKS_NEIGHBOR ->
    forall d: desc_idx_t do forall e: desc_idx_t do
      (d != e & desc[d].state = LOCKED & unfinished(desc[e].state) &
       desc[e].neighbor = desc[d].neighbor) -> desc[d].rank < desc[e].rank
    endforall endforall;

invariant "stopped schedule holds no plan"
  mode = STOPPED -> !held.valid;

invariant "queue places are distinct"
  forall d: desc_idx_t do forall e: desc_idx_t do
    (d != e & unfinished(desc[d].state) & unfinished(desc[e].state)) ->
      desc[d].rank != desc[e].rank
  endforall endforall;

cover "two descriptors locked while the schedule is stopped"
  mode = STOPPED & forall d: desc_idx_t do desc[d].state = LOCKED endforall;

cover "plan shown after a stop"
  mode = STOPPED & plan.valid & plan.frame;

cover "frame on air while the plan of the next slot holds another"
  phase = ON_AIR & held.valid & held.frame;

liveness "nothing stays locked"
  forall d: desc_idx_t do desc[d].state != LOCKED endforall;
