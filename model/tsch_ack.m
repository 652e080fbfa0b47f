-- TSCH ACK, retry and duplicate model
--
-- One sender and one receiver, which knows the sender as a neighbor. The
-- sender's host queues PAYLOADS payloads, each as a frame with the next DSN,
-- and queues a payload again as a new frame (next DSN) after it ends with
-- NO_ACK. The TX queue holds NUM_DESC descriptors to the receiver and sends
-- one per slot, oldest first, with up to MAX_RETRIES retries. The plan of the
-- next slot is made at the prefetch, which can come before or after the
-- current slot's outcome. The air loses any frame or ACK. The receiver has
-- one RX buffer, which its host frees at any time, and its host may rewrite
-- the sender's neighbor entry at any time, which clears the record.
--
-- Frames carry a frame number that is never on air. It gives the queue
-- order, and the DSN is the frame number modulo DSN_MOD. Payloads are
-- counted rather than named, because every check is made per frame: a
-- payload is delivered once per frame that carries it at most, and only a
-- resend after NO_ACK makes a second frame of one payload.
--
-- Left out to keep the run under five minutes: CCA and NOT_SENT outcomes
-- (a CCA failure acts as a frame lost on air, and NOT_SENT changes no
-- state of this protocol), backoff and shared cells, other neighbors and
-- key collisions, and a reset of the sender. At most MAX_FRAMES frames are
-- queued in one run.

const
  PAYLOADS: 3;
  NUM_DESC: 2;
  MAX_FRAMES: 8;
  DSN_MOD: 4;                  -- 2-bit DSN, so the run wraps
  MAX_RETRIES: 2;
  RX_BUFFERS: 1;
  -- Test the record before the free buffers. False gives the earlier order,
  -- which NACKs the retry of a delivered frame whose ACK was lost.
  DUP_TEST_FIRST: true;
  -- A neighbor whose oldest frame is locked offers no frame. False lets the
  -- prefetch lock the next frame to the neighbor while the outcome of the
  -- previous one is still to come.
  LOCK_BLOCKS_NEIGHBOR: true;
  -- The host queues a frame only if it is fewer than DSN_MOD frames after
  -- the newest frame reported OK (or after the start). False lets it queue
  -- frames however many have failed.
  HOST_DSN_LIMIT: true;
  -- Clear the record when a frame from the neighbor is NACKed for want of a
  -- buffer. The sender has then finished the recorded frame.
  NACK_CLEARS_RECORD: false;
  -- Let a sync frame from the sender (broadcast, with any DSN) write the
  -- record. The rule keeps it away from the record.
  SYNC_TOUCHES_RECORD: false;

type
  payload_count_t: 0..PAYLOADS;
  desc_idx_t: 0..NUM_DESC-1;
  frame_num_t: 0..MAX_FRAMES-1;
  frame_count_t: 0..MAX_FRAMES;
  dsn_t: 0..DSN_MOD-1;
  retry_t: 0..MAX_RETRIES;
  buffer_count_t: 0..RX_BUFFERS;

  desc_state_t: enum { FREE, QUEUED, LOCKED, DONE };
  result_t: enum { RESULT_OK, RESULT_NO_ACK };
  phase_t: enum { SLOT_IDLE, SLOT_AIR, SLOT_OUTCOME };

  desc_t: record
    state: desc_state_t;
    frame: frame_num_t;
    retries: retry_t;
    result: result_t;
    delivered: boolean;        -- ghost
    duplicate: boolean;        -- ghost, acknowledged from the record
  end;

var
  -- sender host
  new_payloads: payload_count_t;
  failed_payloads: payload_count_t;
  frames: frame_count_t;       -- frames queued so far, next frame number
  ok_mark: frame_count_t;      -- newest frame reported OK, plus one

  -- sender TX queue and slot
  desc: array [desc_idx_t] of desc_t;
  plan_valid: boolean;
  plan: desc_idx_t;
  prefetched: boolean;
  phase: phase_t;
  current: desc_idx_t;
  outcome_ok: boolean;

  -- receiver
  full_buffers: buffer_count_t;
  record_valid: boolean;
  record_dsn: dsn_t;

  -- ghost: newest delivered frame, plus one, and whether the record was
  -- cleared since
  newest_mark: frame_count_t;
  newest_cleared: boolean;
  redelivered: boolean;        -- a frame was delivered twice

function dsn_of(f: frame_num_t): dsn_t;
begin
  return f % DSN_MOD;
end;

-- Oldest queued frame that the prefetch may lock, or NUM_DESC for none
function choose(): 0..NUM_DESC;
var best: 0..NUM_DESC;
begin
  best := NUM_DESC;
  for d: desc_idx_t do
    if desc[d].state = QUEUED then
      if best = NUM_DESC then
        best := d;
      elsif desc[d].frame < desc[best].frame then
        best := d;
      endif;
    endif;
  endfor;
  if LOCK_BLOCKS_NEIGHBOR & best != NUM_DESC then
    for d: desc_idx_t do
      if desc[d].state = LOCKED & desc[d].frame < desc[best].frame then
        best := NUM_DESC;
      endif;
    endfor;
  endif;
  return best;
end;

procedure clear_record();
begin
  record_valid := false;
  undefine record_dsn;
  if newest_mark > 0 then newest_cleared := true; endif;
end;

procedure free_desc(d: desc_idx_t);
begin
  desc[d].state := FREE;
  undefine desc[d].frame;
  undefine desc[d].retries;
  undefine desc[d].result;
  desc[d].delivered := false;
  desc[d].duplicate := false;
end;

startstate "reset"
  new_payloads := PAYLOADS;
  failed_payloads := 0;
  frames := 0;
  ok_mark := 0;
  for d: desc_idx_t do free_desc(d); endfor;
  plan_valid := false;
  undefine plan;
  prefetched := false;
  phase := SLOT_IDLE;
  undefine current;
  undefine outcome_ok;
  full_buffers := 0;
  record_valid := false;
  undefine record_dsn;
  newest_mark := 0;
  newest_cleared := false;
  redelivered := false;
endstartstate;

------------------------------------------------------------- sender host

-- Queue a payload, new or after NO_ACK, as a new frame with the next DSN
ruleset d: desc_idx_t; resend: boolean do
  rule "host queues a frame"
    desc[d].state = FREE & frames < MAX_FRAMES &
    (resend -> failed_payloads > 0) & (!resend -> new_payloads > 0) &
    (!HOST_DSN_LIMIT | frames < ok_mark + DSN_MOD - 1)
  ==>
  begin
    if resend then
      failed_payloads := failed_payloads - 1;
    else
      new_payloads := new_payloads - 1;
    endif;
    desc[d].state := QUEUED;
    desc[d].frame := frames;
    desc[d].retries := 0;
    frames := frames + 1;
  endrule;
endruleset;

-- Read a done descriptor and free it
ruleset d: desc_idx_t do
  rule "host frees a done frame"
    desc[d].state = DONE
  ==>
  begin
    if desc[d].result = RESULT_OK then
      -- a second delivery is checked where it happens
      assert desc[d].delivered "frame reported OK was never delivered";
      if desc[d].frame + 1 > ok_mark then ok_mark := desc[d].frame + 1; endif;
    else
      failed_payloads := failed_payloads + 1;
    endif;
    free_desc(d);
  endrule;
endruleset;

------------------------------------------------------- sender TX queue

-- Fix the plan of the next slot
rule "prefetch"
  !prefetched
==>
var best: 0..NUM_DESC;
begin
  best := choose();
  if best != NUM_DESC then
    desc[best].state := LOCKED;
    plan_valid := true;
    plan := best;
  endif;
  prefetched := true;
endrule;

-- Start the next slot with its plan
rule "slot start"
  prefetched & phase = SLOT_IDLE
==>
begin
  if plan_valid then
    if desc[plan].state != LOCKED then error "planned descriptor is not locked"; endif;
    current := plan;
    phase := SLOT_AIR;
  endif;
  plan_valid := false;
  undefine plan;
  prefetched := false;
endrule;

-- Send the frame, receive it or not, and ACK it or not
ruleset frame_lost: boolean; ack_lost: boolean do
  rule "frame and ACK"
    phase = SLOT_AIR & (!frame_lost | !ack_lost)
  ==>
  var f: frame_num_t; dsn: dsn_t; acked: boolean; nack: boolean;
  begin
    if desc[current].state != LOCKED then error "frame sent from an unlocked descriptor"; endif;
    f := desc[current].frame;
    dsn := dsn_of(f);
    acked := false;
    nack := false;

    if !frame_lost then
      acked := true;
      if DUP_TEST_FIRST & record_valid & record_dsn = dsn then
        desc[current].duplicate := true;
      elsif full_buffers = RX_BUFFERS then
        assert !desc[current].delivered | newest_cleared "delivered frame NACKed";
        nack := true;
        if NACK_CLEARS_RECORD then clear_record(); endif;
      elsif !DUP_TEST_FIRST & record_valid & record_dsn = dsn then
        desc[current].duplicate := true;
      else
        assert !desc[current].delivered | newest_cleared "frame delivered twice";
        assert f + 1 >= newest_mark "frame delivered after a later one";
        if desc[current].delivered then redelivered := true; endif;
        full_buffers := full_buffers + 1;
        desc[current].delivered := true;
        newest_mark := f + 1;
        newest_cleared := false;
        record_valid := true;
        record_dsn := dsn;
      endif;
    endif;

    outcome_ok := acked & !nack & !ack_lost;
    phase := SLOT_OUTCOME;
  endrule;
endruleset;

-- Apply the slot's outcome to its descriptor
rule "outcome"
  phase = SLOT_OUTCOME
==>
begin
  if desc[current].state != LOCKED then error "outcome for an unlocked descriptor"; endif;
  if outcome_ok then
    desc[current].state := DONE;
    desc[current].result := RESULT_OK;
  elsif desc[current].retries = MAX_RETRIES then
    desc[current].state := DONE;
    desc[current].result := RESULT_NO_ACK;
  else
    desc[current].state := QUEUED;
    desc[current].retries := desc[current].retries + 1;
  endif;
  phase := SLOT_IDLE;
  undefine current;
  undefine outcome_ok;
endrule;

---------------------------------------------------------------- receiver

rule "receiver host reads a buffer"
  full_buffers > 0
==>
begin
  full_buffers := full_buffers - 1;
endrule;

rule "receiver host rewrites the neighbor entry"
  record_valid
==>
begin
  clear_record();
endrule;

-- Broadcast sync frame from the sender with any DSN
ruleset dsn: dsn_t do
  rule "sync frame"
    SYNC_TOUCHES_RECORD & !(record_valid & record_dsn = dsn)
  ==>
  begin
    record_valid := true;
    record_dsn := dsn;
  endrule;
endruleset;

--------------------------------------------------------------- properties

invariant "one frame in flight to the neighbor"
  LOCK_BLOCKS_NEIGHBOR ->
    forall d: desc_idx_t do forall e: desc_idx_t do
      (d != e & desc[d].state = LOCKED) -> desc[e].state != LOCKED
    endforall endforall;

invariant "record names the newest delivered frame"
  (!SYNC_TOUCHES_RECORD & newest_mark > 0 & !newest_cleared) ->
    (record_valid & record_dsn = dsn_of(newest_mark - 1));

cover "frame delivered after the DSN wrapped"
  newest_mark > DSN_MOD;

cover "retry of a delivered frame acknowledged from the record"
  exists d: desc_idx_t do
    desc[d].state = DONE & desc[d].result = RESULT_OK & desc[d].duplicate
  endexists;

-- The record clear is what lets a retry through as a second delivery
cover "frame delivered twice after a rewrite"
  redelivered;

liveness "sender drains"
  forall d: desc_idx_t do desc[d].state = FREE endforall;
