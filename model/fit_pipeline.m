-- Fit pipeline model
--
-- One node, one rule per clock cycle. The flood state registers the point
-- and the epoch, the regression writes the table and runs the fit, the
-- timebase holds one pending fit and applies it, and the fit outcome comes
-- back to the flood state, which releases the relay of its own point.
-- Every input of a cycle is a free choice: an accepted newer sequence, an
-- adopted root (new epoch with a point), a timeout (new epoch, no point),
-- and whether a finished fit is dropped for its rate.
--
-- Left out to keep the run under five minutes: the numbers of the fit, the
-- fit takes FIT_CYCLES instead of up to 3,800 cycles and the apply delay is
-- APPLY_DELAY instead of 4,000, the table holds TABLE_DEPTH points, and at
-- most MAX_POINTS points and MAX_EPOCHS epoch changes happen in one run.
-- Backoff and in-sync status are in flood_msgs.m.

const
  FIT_CYCLES: 3;
  APPLY_DELAY: 9;
  FIT_MARGIN: 1;
  TABLE_DEPTH: 8;
  MAX_POINTS: 10;
  MAX_EPOCHS: 3;
  EPOCH_MOD: 4;
  ID_MOD: 8;                   -- point ids, 3 bits in hardware
  -- Drop the pending fit in the timebase when a newer point is written.
  -- Without it, an older fit still applies while the newer one runs, and
  -- after ID_MOD points its outcome carries the id of the waiting relay.
  NEW_POINT_CANCELS_PENDING: true;

type
  epoch_t: 0..EPOCH_MOD-1;
  id_t: 0..ID_MOD-1;
  serial_t: 0..MAX_POINTS;     -- true point order, not in hardware
  count_t: 0..TABLE_DEPTH;
  delay_t: 0..APPLY_DELAY;

  point_t: record
    valid: boolean;
    epoch: epoch_t;
    id: id_t;
    serial: serial_t;
  end;

  fit_t: record
    valid: boolean;
    dropped: boolean;
    epoch: epoch_t;
    id: id_t;
    serial: serial_t;
    remaining: delay_t;        -- cycles until the apply instant
  end;

var
  -- flood
  epoch: epoch_t;
  epochs_used: 0..MAX_EPOCHS;
  points_used: serial_t;
  next_id: id_t;
  point: point_t;
  relay_wait: boolean;
  relay_epoch: epoch_t;
  relay_id: id_t;
  relay_serial: serial_t;

  -- regression
  table_epoch: epoch_t;
  table_count: count_t;
  table_serial: array [0..TABLE_DEPTH-1] of serial_t;
  table_point_epoch: array [0..TABLE_DEPTH-1] of epoch_t;
  fit_busy: 0..FIT_CYCLES;
  fit_epoch: epoch_t;
  fit_id: id_t;
  fit_serial: serial_t;
  fit_remaining: delay_t;
  fit_out: fit_t;

  -- timebase
  pending: fit_t;
  outcome: fit_t;              -- applied event, flood sees it next cycle
  applied_serial: serial_t;

procedure clear_fit(var f: fit_t);
begin
  undefine f;
  f.valid := false;
  f.dropped := false;
end;

startstate "reset"
  epoch := 0;
  epochs_used := 0;
  points_used := 0;
  next_id := 0;
  undefine point;
  point.valid := false;
  relay_wait := false;
  undefine relay_epoch;
  undefine relay_id;
  undefine relay_serial;
  table_epoch := 0;
  table_count := 0;
  undefine table_serial;
  undefine table_point_epoch;
  fit_busy := 0;
  undefine fit_epoch;
  undefine fit_id;
  undefine fit_serial;
  undefine fit_remaining;
  clear_fit(fit_out);
  clear_fit(pending);
  clear_fit(outcome);
  applied_serial := 0;
endstartstate;

ruleset accept: boolean; adopt: boolean; timeout: boolean; rate_bad: boolean do
  rule "clock"
    !(accept & adopt) & !(accept & timeout) & !(adopt & timeout) &
    ((!accept & !adopt) | points_used < MAX_POINTS) &
    ((!adopt & !timeout) | epochs_used < MAX_EPOCHS) &
    (!rate_bad | fit_busy = 1)
  ==>
  var
    epoch_d: epoch_t;
    point_d: point_t;
    fit_out_d: fit_t;
    pending_d: fit_t;
    outcome_d: fit_t;
    slot: 0..TABLE_DEPTH-1;
    written: boolean;
  begin
    ---------------------------------------------------------------- flood
    epoch_d := epoch;
    undefine point_d;
    point_d.valid := false;

    -- Act on the fit outcomes of the previous cycle
    if relay_wait & outcome.valid & outcome.epoch = relay_epoch & outcome.id = relay_id then
      assert outcome.serial = relay_serial "relay released by the fit of another point";
      assert outcome.dropped | applied_serial = relay_serial "relay released before its fit applied";
      relay_wait := false;
      undefine relay_epoch;
      undefine relay_id;
      undefine relay_serial;
    endif;
    if relay_wait & fit_out.valid & fit_out.dropped & fit_out.epoch = relay_epoch & fit_out.id = relay_id then
      assert fit_out.serial = relay_serial "relay dropped by the fit of another point";
      relay_wait := false;
      undefine relay_epoch;
      undefine relay_id;
      undefine relay_serial;
    endif;

    -- Take this cycle's decision
    if timeout | adopt then
      epoch_d := (epoch + 1) % EPOCH_MOD;
      epochs_used := epochs_used + 1;
      relay_wait := false;
      undefine relay_epoch;
      undefine relay_id;
      undefine relay_serial;
    endif;
    if accept | adopt then
      points_used := points_used + 1;
      point_d.valid := true;
      point_d.epoch := epoch_d;
      point_d.id := next_id;
      point_d.serial := points_used;
      next_id := (next_id + 1) % ID_MOD;
      relay_wait := true;
      relay_epoch := epoch_d;
      relay_id := point_d.id;
      relay_serial := points_used;
    endif;

    ----------------------------------------------------------- regression
    clear_fit(fit_out_d);

    -- Flush on an epoch change, before this cycle's point
    if epoch != table_epoch then
      table_epoch := epoch;
      table_count := 0;
      undefine table_serial;
      undefine table_point_epoch;
      fit_busy := 0;
      undefine fit_epoch;
      undefine fit_id;
      undefine fit_serial;
      undefine fit_remaining;
    endif;

    -- Write a point of the current epoch and restart the fit
    written := point.valid & point.epoch = epoch;
    if written then
      if table_count < TABLE_DEPTH then
        slot := table_count;
        table_count := table_count + 1;
      else
        slot := (point.serial) % TABLE_DEPTH;
      endif;
      table_serial[slot] := point.serial;
      table_point_epoch[slot] := point.epoch;
      fit_busy := FIT_CYCLES;
      fit_epoch := point.epoch;
      fit_id := point.id;
      fit_serial := point.serial;
      fit_remaining := APPLY_DELAY;
    elsif fit_busy > 0 then
      fit_busy := fit_busy - 1;
      fit_remaining := fit_remaining - 1;
      if fit_busy = 0 then
        assert fit_remaining >= FIT_MARGIN "fit finished inside the margin";
        fit_out_d.valid := true;
        fit_out_d.dropped := rate_bad;
        fit_out_d.epoch := fit_epoch;
        fit_out_d.id := fit_id;
        fit_out_d.serial := fit_serial;
        fit_out_d.remaining := fit_remaining - 1;
        undefine fit_epoch;
        undefine fit_id;
        undefine fit_serial;
        undefine fit_remaining;
      endif;
    endif;

    ------------------------------------------------------------- timebase
    pending_d := pending;
    clear_fit(outcome_d);

    -- Drop a pending fit of an ended epoch, or apply it at its instant
    if pending.valid then
      if pending.epoch != epoch then
        clear_fit(pending_d);
      elsif pending.remaining = 0 then
        assert pending.epoch = epoch "stale fit applied";
        outcome_d := pending;
        applied_serial := pending.serial;
        clear_fit(pending_d);
      elsif NEW_POINT_CANCELS_PENDING & written then
        clear_fit(pending_d);
      else
        pending_d.remaining := pending.remaining - 1;
      endif;
    endif;

    -- A new fit replaces the pending one, also in its apply cycle
    if fit_out.valid & !fit_out.dropped then
      pending_d := fit_out;
      pending_d.remaining := fit_out.remaining;
    endif;

    epoch := epoch_d;
    point := point_d;
    fit_out := fit_out_d;
    pending := pending_d;
    outcome := outcome_d;
  endrule;
endruleset;

-- Quiet pipeline
rule "idle"
  points_used = MAX_POINTS & epochs_used = MAX_EPOCHS & !relay_wait &
  !point.valid & fit_busy = 0 & !fit_out.valid & !pending.valid & !outcome.valid
==>
begin
endrule;

invariant "no stale-root point in the table"
  forall i: 0..TABLE_DEPTH-1 do
    i < table_count -> table_point_epoch[i] = table_epoch
  endforall;

invariant "table points are in fit order"
  forall i: 0..TABLE_DEPTH-1 do
    (i < table_count & fit_busy > 0) -> table_serial[i] <= fit_serial
  endforall;

-- A waiting relay always has its point somewhere in the pipeline.
invariant "relay has a fit on the way"
  relay_wait ->
    ((point.valid & point.serial = relay_serial) |
     (fit_busy > 0 & fit_serial = relay_serial) |
     (fit_out.valid & fit_out.serial = relay_serial) |
     (pending.valid & pending.serial = relay_serial) |
     (outcome.valid & outcome.serial = relay_serial));

liveness "pipeline drains"
  !relay_wait & fit_busy = 0 & !pending.valid;
