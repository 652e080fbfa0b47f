Design review
=============

The plan was reviewed before any RTL was written, by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. A second review added cases C1 to
C5, and model checking of the flood protocol and the fit pipeline added M1
to M5. Each row gives the failing case as it stood in the plan, its severity,
the fix taken in the specification or the reason for none, and the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Two root-eligible nodes come out of reset unsynced. Only followers
       time out and only roots and relays send, so nothing is ever sent.
     - high
     - An unsynced root-eligible node elects itself root after ROOT_TIMEOUT
       plus an LFSR stagger. Two roots settle by the lower-ID rule. A root
       that never locked sets lock.
     - test_network: cold start with two and three nodes; model/flood_msgs.m
   * - R2
     - A gateway root reboots, or two meshes merge. Locked followers see a
       phase error of hours and may only slew, so they stay off and relay
       the error.
     - high
     - A locked fit with \|e\| above PHASE_ALARM raises the alarm and takes
       the node out of sync. Software relocks, and the next fit steps.
     - test_network: root reboot and partition merge with a relocking host
   * - R3
     - A point of root A waits while a fit runs, root B (lower ID) is
       adopted and flushes the table, then the old point is written beside
       B's points. A finished fit of A can also wait in the timebase and
       apply after B was adopted.
     - high
     - No holding register. A point during a fit is written at once and
       restarts the fit. The epoch is checked at the table write, and the
       timebase drops a pending fit of a stale epoch.
     - test_network: lower-ID root during a fit and a pending fit;
       test_regress: flush during a fit; stale-point assertion;
       model/fit_pipeline.m
   * - R4
     - A point that waits for a running fit gets its fit after its apply
       instant, so an equality test never fires and a late apply adds an
       error equal to the lateness.
     - medium
     - The restart makes the newest point's fit the only one. The apply
       instant is the newest arrival plus 4,000 cycles, and an assertion
       checks that the fit arrives 200 cycles early.
     - test_regress: back-to-back points and latency print; test_network:
       short sync period
   * - R5
     - Enable is cleared while the radio holds part of a frame. The frame
       is cancelled and later bytes and stamps pair with the wrong frames.
     - medium
     - A frame is committed and ends only by completion or cca_abort, with
       its TX time capture intact.
     - test_radio: test_enable_cleared_tx, enable cleared before tx_start,
       at the time field and mid-payload
   * - R6
     - An unlocked node relays its first sequence before its own fit is
       applied and inserts its reset-relative time.
     - medium
     - A relay request waits for the expired backoff, the applied fit of
       its own point and in-sync status.
     - test_network: zero-backoff relay from power-up; four-hop chain
   * - R7
     - The pulse of a synced follower lags a whole-tick root by 0 to 1
       tick, a +6.25 ns mean bias from rounding alone. At 1 ps simulator
       precision most ppm offsets give equal periods.
     - medium
     - Compare channels fire at the nearest edge. Accuracy is measured from
       interpolated snapshots at 1 fs with random clock phases.
     - test_network: single-hop accuracy and pulse alignment
   * - R8
     - The area estimate with full-width points and a holding register
       leaves no margin under 20,000 cells.
     - medium
     - Narrow table storage, no holding register, one shared adder, and
       synthesis of cty_regress and cty_timebase first.
     - make synth
   * - R9
     - With the outlier limit at three sigma, about 0.5 % of numerics seeds
       drop a good point and miss the prediction target.
     - low
     - OUTLIER_LIMIT defaults to 100 ns and the numerics test runs at the
       default. Rejection has its own directed test.
     - test_regress: numerics and outlier tests
   * - R10
     - A first-hop error can give a fitted rate beyond the 30-bit field,
       and saturating it applies a wrong rate.
     - low
     - Such a fit is dropped and counted.
     - test_regress: out-of-range rate
   * - C1
     - A node locks on its first point with rate zero. With syncs 10 s
       apart and a 40 ppm crystal, the second fit finds 400 us of error
       that a locked node may only slew.
     - high
     - A fit sets lock only when it used at least two points. A one-point
       fit steps and leaves the node unlocked, so it does not relay.
     - test_network: lock from the second point
   * - C2
     - After a small frequency change every new point is the worst
       outlier and is removed, so the fit keeps following the old line with
       no alarm.
     - high
     - A rejected newest point is kept as a suspect. If the next newest
       point is also the outlier, the older points are dropped and the two
       newest are fitted.
     - test_regress: frequency step
   * - C3
     - Enable is toggled and the counter preset while a frame is received.
       The frame's verdict later pairs with a freed or stale stamp and the
       node steps to a wrong time.
     - high
     - Clearing enable abandons the frame in reception, with no verdict,
       and bytes are ignored until a new SFD with enable set.
     - test_radio: enable toggled during reception
   * - C4
     - Enable is cleared after the TSU offered the PHR but before the radio
       took a byte. The frame is withdrawn although the radio already gave
       tx_start, and both sides hang.
     - high
     - A frame is committed from the first cycle its valid is high.
     - test_radio: test_enable_cleared_tx, enable cleared before tx_start;
       test_corners: test_enable_cleared_before_first_byte
   * - C5
     - A relock step moves network time by an hour. Periodic compare
       channels then stay silent for an hour or fire thousands of times in
       a row.
     - medium
     - Every step disarms both compare channels and raises TIME_STEP, so
       software re-arms them in the new time.
     - test_network: step disarms compare channels
   * - M1
     - A node is root, loses the role to a lower ID, and is elected again.
       Its first sync repeats a sequence its followers already accepted,
       so they drop it as old until they time out.
     - medium
     - A new root continues from the newer of the newest accepted
       sequence and the last one it sent itself.
     - model/flood_msgs.m; test_network: test_retry_waits_for_sync
   * - M2
     - A follower's fit applies with a phase error above PHASE_ALARM.
       Its relay waits for in-sync status that only a newer point brings,
       and hangs when none comes.
     - medium
     - A relay whose fit applies while the node is out of sync is
       dropped.
     - test_network: test_alarm_drops_relay
   * - M3
     - A node times out while copies of an older sequence are still on
       the air, readopts the root from a late copy and relays a sequence
       a second time.
     - high
     - The node remembers the root and sequence of its last committed
       relay across epochs, and the timeout rule for ROOT_TIMEOUT is part
       of the specification.
     - test_network: test_no_repeat_after_timeout; flood checker
   * - M4
     - Eight points arrive within the fit delay and the 3-bit point id
       comes round. An older pending fit with the same id applies and
       releases the newest relay before its own fit.
     - medium
     - The point id is 8 bits, more than the frames that fit in the fit
       delay.
     - model/fit_pipeline.m
   * - M5
     - The relay backoff runs from the frame, but every relay also waits
       for its fit a fixed 4,003 cycles later, so sibling relays leave in
       the same cycle and collide at a shared neighbour.
     - medium
     - The backoff starts when the fit of the relay's point is applied.
     - test_network: sibling relays

Area rework
-----------

The first complete RTL synthesized to 25,447 cells against the limit of
under 20,000. The area plan (clock-gated register groups, narrower
regression operands, a minimal register map, prescaled flood timers) was
reviewed before the RTL changed, and its specification changes were
reviewed again once written. Rows A1 to A5 come from the first review, S1
to S13 from the second, and V1 to V6 from verification, timing and layout
of the reworked block.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - A bit-serial stamp correction takes 54 cycles. Back-to-back frames
       with a three-byte template reach their verdict about 30 cycles
       after the SFD, before the stamp is complete, and a second SFD finds
       the adder busy.
     - high
     - The stamp arithmetic stays on one shared parallel adder, and only
       the queue entries are gated.
     - test_corners: test_back_to_back_shortest_template; stamp checker
       a_head_corrected, a_verdict_corrected, a_flood_corrected
   * - A2
     - A clock gate written as a latch and an AND in the RTL gives formal
       and simulation derived clocks, so proofs see every gated register
       load at every step and an enable missing one load condition is
       never caught.
     - high
     - Register groups are instances of cty_gated_reg. Its simulation
       model is an enable flop on the one clock, and only its synthesis
       view holds the library clock gate.
     - make gates (both views side by side in Icarus with the library
       cell model, three seeds), and make gatesim (the whole synthesized
       netlist in Icarus, reset from X and a follower relay)
   * - A3
     - A backoff counted in prescaler units starts at a random point of
       its first unit, so siblings drawing 2 and 3 can leave 2 cycles
       apart and both pass CCA.
     - medium
     - Only the sync-period and root-timeout timers are prescaled. The
       backoff keeps its own tick counter started at its load.
     - test_network: test_sibling_draw_pairs, test_sibling_relays_apart
   * - A4
     - A serial compare reload after a forward step of seconds leaves a
       channel thousands of periods behind, so it fires back to back, and
       a backward step silences it.
     - high
     - Every step disarms both channels and raises TIME_STEP. The reload
       stays a one-cycle add, so no minimum period is needed.
     - test_corners: test_relock_step_with_periodic_compare
   * - A5
     - The unit budgets summed to more than the block target, and unit
       figures are not additive.
     - medium
     - The target applies to the whole block, and the unit figures are
       guides for each unit alone.
     - make synth: cells, flops, clock gates, buffers and slack for every
       unit and the whole block
   * - S1
     - Chain R, A, B with R the only eligible root. A last relayed
       (R, 32,769), then R restarts from reset at sequence 1. A readopts R
       but relays nothing until R's sequence is newer than 32,769, which
       takes 32,769 sync periods (9.1 hours at 1 s), and B has no sync for
       that time.
     - high
     - The memory counts the syncs it refuses, and the fourth refusal in
       a row clears it, so A relays again from the fifth sync of R that it
       takes. A late copy is relayed twice only after four refusals in a
       row within one epoch, which late copies alone reach only against the
       lateness bound (see L4).
     - test_network: test_root_restart_chain,
       test_restart_fifth_sync_relayed, test_three_refusals_then_newer;
       flood checker a_relay_memory and c_memory_cleared; make formal
       (cty_flood, memory against its rule); model/flood_msgs.m with late
       copies
   * - S2
     - AGE_LIMIT 0x3_0000 with points 20 s apart puts the oldest dx
       outside its 27 bits. It wraps, and the rate comes out as −10.4 ppm
       instead of 40 ppm.
     - high
     - The sum pass already drops every point whose x difference does not
       fit dx, so every AGE_LIMIT above 0x2_0000 acts as 0x2_0000. The
       specification now says so.
     - test_regress: test_age_limit_max, test_age_limit_over,
       test_age_limit_top
   * - S3
     - Offsets are kept modulo 2\ :sup:`33`, so a point 2\ :sup:`33` + 5
       (1/64 tick) off the newest looks 5 off and is kept. A root that
       restarts while followers hold a sequence of 32,770 or more does
       this in one epoch.
     - medium
     - A new point whose offset differs from the previous newest by
       2\ :sup:`32` or more flushes the older points, and a difference of
       2\ :sup:`31` or more drops a point.
     - test_regress: test_offset_drop_positive, test_offset_drop_negative,
       test_offset_jump_alias, test_offset_jump_wrap
   * - S4
     - A relock written as CTRL with ENABLE still set could count as
       setting enable, which restarts the start-up, flushes the table and
       raises ROOT_CHANGE.
     - medium
     - Enable is set or cleared only by a CTRL write that changes it.
     - test_corners: test_ctrl_write_keeps_enable
   * - S5
     - cca_abort in the cycle in which a root adopts a lower-ID root: the
       adoption and the retry both draw from the LFSR, and a demoted node
       could resend its root sync.
     - medium
     - A committed frame gets no retry once its slot is replaced or
       dropped, also in the abort cycle and the cycle after it, in which
       the retry is decided.
     - test_corners: test_abort_meets_slot_end, test_abort_before_slot_end
   * - S6
     - SYNC_PERIOD lowered below the running count: an equality test never
       fires again. An unsynced node made eligible late has an election
       instant in the past.
     - medium
     - The timer expires while its count is at least its limit, and a late
       eligibility elects in the cycle after the write.
     - test_corners: test_lowered_limit_expires_at_once
   * - S7
     - A sync whose SFD falls in the start-up and whose classification
       falls after it: model and RTL may disagree.
     - medium
     - The start-up window applies to the classification cycle.
     - test_corners: test_start_up_window_sweep
   * - S8
     - The host reads CMP_CTRL as 0b11, one-shot channel 0 fires, and the
       host writes 0b01 to disarm channel 1. Channel 0 is armed again past
       its value and fires a second time.
     - medium
     - None in this change. The README lists it as a known issue.
     - not covered
   * - S9
     - The prescaled timer can expire up to 254 ticks short of its limit,
       and a SYNC_PERIOD of 0 replaces every root sync before it is sent.
     - low
     - The late-copy bound is ROOT_TIMEOUT − 1 units, and SYNC_PERIOD must
       be at least 1.
     - test_network: test_stale_parent_boundary, test_acceptance_table;
       model self-checks of the timer at every prescaler phase
   * - S10
     - Two SYNC_DROP events 24 cycles apart set the interrupt bit once, so
       a handler that counts them counts one.
     - low
     - The specification says that the bits give a lower bound.
     - test_radio: test_event_bits
   * - S11
     - Points 125 us apart give a rate 0.14 ppm off float64, because x
       is truncated to 128 ticks.
     - low
     - The accuracy statement is limited to points at least 1 s apart.
     - test_regress: test_numerics (points 10 s apart)
   * - S12
     - SFD strobes in four consecutive cycles each truncate the previous
       frame. If a failed entry is freed up to three cycles later, four RX
       entries and one TX entry can be pending at once.
     - low
     - RX SFDs must be at least two cycles apart, as any demodulator
       gives them, and a truncated frame's entry is freed in its verdict
       cycle. Formal found that SFDs in every cycle during a TX frame can
       also starve the TX stamp write, and the same rule removes that case.
     - test_corners: test_stamp_queue_sfd_burst; stamp checker
       a_sfd_spacing; make formal (cty_stamp)
   * - S13
     - The area plan's serial phase error would move PHASE_ALARM and the
       slew start, and a step shows its e in PHASE_ERR.
     - low
     - The phase error stays a parallel subtraction.
     - test_corners: test_slew_clamp_exact_powers,
       test_phase_error_saturation
   * - V1
     - A node relays (A, S) and (A, S+1), times out, and a late copy of
       (A, S) is adopted and relayed again, because the relay memory
       compared for equality.
     - high
     - The memory refuses every sequence of the remembered root that is
       not newer, and is cleared only by reset. The bound on late copies
       of another root is stated for the integrator.
     - test_network: test_late_copy_after_timeout; flood checker
       a_relay_seq_newer; the air model's relay check in every network
       test; model/flood_msgs.m with late copies
   * - V2
     - Nodes numbered in sequence agree in the low bits that the first
       LFSR draw exposes, so they elect in the same slot at a cold start.
     - medium
     - The LFSR steps 34 times after it is seeded, so the stagger depends
       on every bit of the node ID.
     - test_network: test_cold_start_shared_low_bits; model self-checks of
       the stagger spread
   * - V3
     - The specification started the flood timer in the third cycle after
       a frame's last byte and gave root syncs the relay's three-cycle
       latency. The RTL classifies in the second cycle and raises a root
       sync's valid two cycles after its request, so the stale parent and
       root sync instants differed by one cycle.
     - low
     - The specification was corrected to the second cycle and to two
       cycles for a root sync, because no requirement depends on the cycle.
     - test_network: test_stale_parent_boundary, test_acceptance_table,
       test_cold_start_shared_low_bits
   * - V4
     - The flat block missed 80 MHz at the slow corner by 0.43 ns through
       the epoch compare into the network-time adder, and then by 0.65 ns
       through the 88-bit ripple phase error.
     - medium
     - cty_flood hands the timebase a registered epoch step, so the apply
       cycle sees flops only, and the phase error uses the lookahead
       subtractor of synthesis.
     - make synth (slack of cty_tsu); timebase checker
       a_apply_current_epoch, a_stale_dropped
   * - V5
     - The register checker required an interrupt bit that was already set
       to clear when its event came again, and fired on two good frames.
     - low
     - The checker holds every bit and adds new events.
     - test_radio: test_rx_phase_extremes
   * - V6
     - Layout at the slow corner failed setup by 0.89 ns before repair and
       0.55 ns after it, from the regression sequencer state through the
       adder operand selects, the 65-bit adder and its range tests into
       the table valid bits, the suspect flag, the slot counter and the
       state. The netlist without wires had 2.9 ns of slack, which wires,
       select buffering and about 0.5 ns of clock-gate skew used up. The
       divide step also drove the clock-gate enable of y from the adder.
     - medium
     - The range tests set one flop and act in the next step, and an
       offset jump holds the first sum step one cycle. The rate division
       no longer restores, so y loads in every divide step. Fits are
       unchanged to the bit.
     - test_regress (every case, with its fits once compared bit for bit
       with the previous RTL); make formal (cty_regress); make synth with
       the worst paths of the cty_regress netlist. The global route of the
       next layout run still failed by 0.22 ns into check_failed_q through
       the operand select decode, so the selects are now registered a
       step ahead
       (test_regress, make formal and make synth rerun).
   * - V7
     - The placement stage of the layout run left 0.64 to 2.46 ns of setup
       slack on the APB read path, the network-time update, the phase
       error and the compare fire, less than the 2.5 ns that clock skew
       through the clock gates and hold buffers need.
     - medium
     - The register decode is registered in every cycle, so prdata comes
       from flops. The compare adds its rounding bit after the chain with
       a chain-free all-ones test, the pulse takes the fire last, the low
       borrow of the phase error is registered, PHASE_ERR saturates where
       it is read, and the network-time fraction uses the lookahead adder.
       The read, the compare and the pulse now keep 3.35 ns or more. The
       network-time update and the phase-error tests keep 1.14 to 2.19 ns,
       because the area mapping relaxes them to the longest path of the
       block, which lies in the regression unit. Alone they keep 6.1 ns
       without wires.
     - placement stage of make pnr (slow corner, wire estimates); make
       synth; formal cty_regs and cty_timebase; test_radio, test_corners,
       test_collisions
   * - V8
     - Layout of the release RTL passed global routing with +0.21 ns of
       setup slack, but detailed routing did not converge: 25,692
       violations after the first iteration, 13,999 after the second and
       no real reduction in the third, nearly all Metal2 spacing and
       shorts. Global routing had used Metal2 and Metal3 for almost every
       wire and Metal4 and Metal5 for a few percent.
     - high
     - syn/fastroute.tcl reserves half of Metal2, 30% of Metal3 and 10% of
       Metal4 and Metal5 in global routing instead of the platform's 5%.
     - make pnr, not finished: global routing spread the wire onto Metal4
       and Metal5, and detailed routing went from 12,789 to 5,431 to 4,978
       violations in its first three iterations


Release review
--------------

Before release 1.0 two specification changes were reviewed by working cases
through the text: the relay memory's restart rule, which ends the long relay
stall after a root restarts (S1), and the CMP_CTRL SELECT bits, which let
software change one compare channel without a read-modify-write.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - A node relays (R, 1) to (R, 100), R restarts from reset and the node
       relays (R, 5) of the new run, so one root and number is relayed
       twice although both integrator conditions hold.
     - medium
     - A sequence is a root ID and a number within one run of that root
       since its reset, and one relay per sequence holds for each run. The
       air model counts relays per run.
     - test_network: test_root_restart_chain (air model relay check per
       run)
   * - L2
     - In a chain R, A, B, C that relayed (R, 100) before R restarted, A
       relays from sync 5 but B refuses 5 to 8 and relays from 9, so the
       five-period bound holds only for the first hop. A locked follower
       also raises PHASE_ALARM on the restarted root's time and relays only
       after a relock.
     - medium
     - The specification gives the bound per hop (sync 4k + 1 at hop k)
       and notes the relock.
     - test_network: test_root_restart_chain (A relays from sync 5, B from
       sync 9, both relocked on PHASE_ALARM)
   * - L3
     - A CMP_CTRL write that selects channel 0 in the cycle in which
       channel 1 fires: the bullet says channel 1 is left alone, while the
       table of requests that meet said its armed bit takes the written
       value.
     - medium
     - The row now says that only the channels a write applies to take the
       written value, as the RTL does.
     - test_collisions: test_cmp_ctrl_select (a SELECT1 write in channel
       0's fire cycle), test_cmp_ctrl_meets_fire
   * - L4
     - The refusal count is not restarted by an epoch, so refusals of a
       restarted root and two late copies after a second restart add up to
       four and clear the memory, and a third late copy is relayed again.
       The text claimed that four late copies in a row were needed.
     - low
     - Every epoch step now starts the count again, and the refusal of a
       sync that adopts a root is the first of its epoch, so only four
       refusals within one adoption clear the memory. In the case the count
       stands at two when the second timeout starts a new epoch, the three
       late copies reach three, and none is relayed again.
     - test_network: test_refusal_count_restarts_at_epoch (failed on the
       earlier RTL with sequence 40 relayed twice); flood checker
       a_refusal_count and c_count_restarted; make formal (cty_flood, count
       against its rule); model/flood_msgs.m; dv/model/test_model.py:
       test_refusal_count_restarts_at_epochs
   * - L5
     - Software that wrote CMP_CTRL = 0x5 (ARM0 and a reserved bit)
       disarmed channel 1 before the change and leaves it alone after it.
     - low
     - The specification asks for reserved bits written as zero, and the
       register header defines the SELECT bits.
     - test_collisions: test_cmp_ctrl_select; dv/model/test_model.py:
       test_header_agrees


TSCH plan review
----------------

The architecture plan of Clarity-TSCH was reviewed against the requirements
and the TSU's architecture by working concrete cases through it, in
ordinary operation, at limits and mode changes, and against its budgets.
The plan was fixed for every finding. The fix column gives each rule as the
interface specification, or the integration guide where it is named, now
states it, by section title. Tests are named as pytest collects them.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - id
     - severity
     - failing case
     - fix
     - test or run
   * - T1
     - high
     - The prefetch locks a frame for the next slot, and a time step, a
       stop, a falling sync flag or an overrun slot then keeps it off the
       air. No outcome ever unlocks it, so every later frame to that
       neighbor waits behind it for good.
     - Every planned frame that does not go on air gets NOT_SENT and is
       QUEUED again with its retries, backoff and queue place unchanged. A
       frame on air whose ACK window is cut gets NO_ACK ("Outcomes",
       "Stop", "Time loss", "Sync loss" and "Slot end").
     - test_tsch_queue[test_not_sent_paths],
       test_tsch_queue[test_slot_cut_not_sent],
       test_tsch_sched[test_run_cleared_each_phase],
       test_tsch_sched[test_sync_low_while_running],
       test_tsch_txq[test_queue_order]; model/tsch_prefetch.m
   * - T2
     - high
     - The TSU commits a sync frame and sends nothing else until it ends.
       While the schedule is stopped or scanning, after SCHED_ERROR, without
       a SYNC TX link, or with the sync flag low, no cell grants the frame,
       so a root stops flooding and its followers time out.
     - The block refuses a TSU frame with ``tsch_tsu_cca_abort`` before any
       tx_start: in the cycle after an offer made while stopped or pending,
       when the schedule stops, when its granted slot cannot send it, and
       after SYNC_HOLD_MAX slots without a grant. The TSU then retries with
       its own backoff ("TSU frames in SYNC cells"). Bounds (1) to (3) of
       the integration guide relate the SYNC cell spacing, SYNC_BE and
       SYNC_HOLD_MAX to SYNC_PERIOD and ROOT_TIMEOUT ("Sync cells and the
       TSU's timing").
     - test_tsch_sched[test_tsu_frames_refused],
       test_tsch_sched[test_tsu_flood_after_restart],
       test_tsch[test_reset_first_cycle], test_tsch_txq[test_tsu_frames],
       test_net_tsch[test_cold_start_chain] (a root floods through SYNC
       cells with the TSU in the loop); none yet for a granted TSU frame
       whose TX valid instant finds the sync flag low
   * - T3
     - high
     - A relayed sync frame carries the low byte of the TSU's sequence as
       its DSN. The receiver records it, then acknowledges and silently
       drops the sender's next data frame that has the same DSN. A reset or
       a rewritten neighbor entry leaves a stale record in the same way.
       And when a delivery took the last RX buffer and its ACK was lost,
       the retry is NACKed for want of a buffer, so the sender reports
       NO_ACK for a delivered frame and its host sends it again.
     - The duplicate test applies only to frames that need an ACK and comes
       before the buffer test. The record is written only when such a frame
       is delivered, and its valid bit is cleared by reset and by every host
       write of the entry. TSU sync frames, broadcasts, beacons and frames
       without AR never touch it ("ACK decision").
     - test_tsch_queue[test_duplicate_rules] (a sync frame and a broadcast
       with the next data frame's DSN, a rewritten entry, DSN 255 to 0),
       test_tsch_queue[test_duplicate_ack_lost_full],
       test_tsch_rx[duplicate_record], test_tsch_txq[test_duplicate_test],
       test_tsch_txq[test_reset_mid_traffic]; model/tsch_ack.m
   * - T4
     - high
     - cty_tsch is reset while the TSU's frame is past tx_start. The TSU can
       no longer abort it, and after reset the block takes the rest of the
       frame as a new offer, so the radio gets a PHR from the middle of a
       frame.
     - cty_tsu, cty_tsch and the radio's digital interface share one reset
       ("Ports", and "Reset" of the integration guide). In the radio
       contract valid falling before the last byte ends a transmission
       ("Radio interface").
     - test_tsch_sched[test_reset_mid_traffic],
       test_tsch_sched_reset_random_init[21],
       test_tsch_sched_reset_random_init[22],
       test_tsch_sched_reset_random_init[23]
   * - T5
     - high
     - RUN is written at network time 1.000 s with START_TIME 1.050 s, and
       the TSU's first fit then steps network time by +3 s. The start fires
       at once with every instant already reached, and frames leave at
       arbitrary times. A START_TIME only 100 ticks ahead also passes and
       leaves no time for the moduli and the first plan.
     - A step while the start is pending raises TIME_LOST and nothing
       starts. A START_TIME less than START_LEAD (1,024 ticks) ahead raises
       START_LATE. A slot that starts when the start of the following slot
       is already reached stops the schedule with TIME_LOST ("Start" and
       "Time loss"). The step strobe comes with the first stepped value
       ("Time port").
     - test_tsch[test_start_late_boundary],
       test_tsch_sched[test_steps_and_late_slots],
       test_tsch_sched_unit[test_start_and_stop],
       test_time_port[test_time_port_steps_and_sync] (the TSU's strobe)
   * - T6
     - high
     - A node starts at ASN 1,000,051 in a slotframe of 101 slots with links
       at offsets 0, 10, 40 and 70. Its counter is 50 but its pointer is at
       link 0, so the first walk raises SCHED_ERROR, and finding the place
       by skipping links would be a search of the RAM.
     - You give the pointer in SFn_LINKS.START_INDEX. Before the first walk
       the walker checks the link before the index and the link at it, and
       raises SCHED_ERROR if the index is wrong ("Start index").
     - test_tsch_sched[test_start_index_and_range_errors],
       test_tsch_sched_unit[test_start_index_middle],
       test_tsch_sched_unit[test_start_index_wrong],
       test_tsch_sched_unit[test_start_index_ends],
       dv/model/test_tsch_model.py: test_start_in_the_middle_of_a_list
   * - T7
     - high
     - Slotframe 1 is enabled, or resized to 101, at ASN 1,000,050 while
       running. It takes counter 0 at its next wrap while its neighbors
       count 50, so every dedicated cell lands 50 slots off. A write of L
       while running breaks the hopping index in the same way.
     - An enable, a resize or an L change takes effect at slot A + 2. The
       serial modulo runs for the ASN of that slot, and the start index is
       checked first ("Schedule changes while running").
     - test_tsch_sched[test_changes_while_running] (against a node started
       with the new values), test_tsch_sched_unit[test_change_running]
   * - T8
     - high
     - An unlocked node joins from a beacon and writes RUN. The TSU's first
       two fits each step network time and stop the schedule, and before
       them its time drifts 1 ms in 10 s at 100 ppm, past the RX guard.
     - A start with the sync flag low is refused with RUN_REFUSED
       ("Start"). The join scans until the TSU locks as a follower, then
       takes the ASN and the time from a beacon received after the lock, and
       the integration guide gives the expected join time ("Joining" and
       "Expected join time").
     - test_tsch[test_run_refused_without_sync],
       test_tsch_sched[test_scan_and_join],
       test_tsch_sched_unit[test_start_and_stop],
       test_net_tsch[test_cold_start_chain]
   * - T9
     - high
     - With bytes on consecutive cycles a 127-byte frame needs 63 writes of
       a 16-bit RAM within 127 cycles, against one access in four cycles,
       and a 32-bit host word took two accesses.
     - The packet RAM is one RM_IHPSG13_1P_512x32. The RX writer stores one
       word per four bytes, and every engine holds its request until it is
       granted and makes none in the three cycles after its grant, with
       priority RX, TX, scheduler, host, so a host access waits at most four
       cycles ("Packet RAM" and "Buffers and metadata").
     - test_tsch_queue[test_rx_back_to_back_host_wait] (seven 127-byte
       frames at one byte per cycle while the host reads the RAM window back
       to back), test_tsch[test_ram_window]; mem checker a_regs_wait,
       regs checker a_ram_wait
   * - T10
     - high
     - The radio counts its lead on its own clock, so with clocks 400 ppm
       apart a 38,400-tick lead puts the SFD 15 ticks off, against the
       plan's first target of ±2 ticks.
     - The TX and ACK SFD instants are held to ±1 us with clocks up to
       400 ppm apart ("Targets"), which a guard time of about 1 ms meets
       with a wide margin.
     - test_tsch_queue[test_unicast_ack_timing] (nodes at +200 and
       −200 ppm), test_tsch_queue[test_unicast_long_lead] (the 38,400-tick
       lead), test_tsch[test_tx_cell_sends],
       test_tsch_sched[test_default_template_tx_instant]
   * - T11
     - high
     - A slot at the default template is 800,000 cycles and frame ends
       follow air time, so a three-node network test of about 200 slots
       runs for 30 to 80 minutes.
     - US_TICKS and BYTE_TICKS let tests run the template arithmetic in
       slots of a few thousand cycles ("Timeslot template and instants").
       Most tests start their schedules directly, on a time port modelled
       in the SystemVerilog harness, and the default template runs for a
       few slots only.
     - none yet (the run time of the TSCH tests in CI has not been
       recorded)
   * - T12
     - medium
     - With L = 1 a link with channel offset 1 indexes past the hopping
       list and takes a stale channel, and neighbor indices 8 to 14 alias
       onto entries 0 to 7.
     - A channel offset at or above L and a neighbor index from 8 to 14
       stop the slotframe with SCHED_ERROR, like a bad timeslot offset
       ("Walker").
     - test_tsch_sched[test_start_index_and_range_errors],
       test_tsch_sched_unit[test_range_errors],
       dv/model/test_tsch_model.py: test_walker_errors
   * - T13
     - medium
     - A secured unicast frame with AR is delivered but never acknowledged,
       so its sender uses up its retries and reports NO_ACK, and a resend
       is a duplicate.
     - The block has no link-layer security. A secured frame is filtered,
       delivered and acknowledged like an unsecured one, with the unsecured
       Enhanced ACK ("Frames").
     - test_tsch_queue[test_secured_frame_acked]


TSCH model-checking findings
----------------------------

The ACK, retry and duplicate protocol and the prefetch pipeline were
model-checked before the RTL, with model/tsch_ack.m and
model/tsch_prefetch.m (see "TSCH models" in the test plan). Rows TM1 to TM8
are the counterexamples that a model gave with one of its rules switched
back to a rejected choice. The default run of ``make model`` checks each of
these rules. Rows TM9 to TM17 are choices that the models had to make where
the plan was silent.

.. list-table::
   :header-rows: 1
   :widths: 6 38 32 24

   * - id
     - case
     - rule
     - test or run
   * - TM1
     - ACK model without the host's DSN limit. The receiver's host keeps its
       only RX buffer full, so frames 2 to 4 are NACKed at every attempt and
       end NO_ACK, and the host queues them again as new frames. With the
       model's 2-bit DSN, frame 5 carries the DSN of the delivered frame 1,
       matches the record, and is acknowledged, dropped and reported OK.
     - The host must not queue a frame to a neighbor once 255 frames to it
       have been queued since the newest one reported OK, counting from
       reset as if the frame before the first had been OK. The interface
       specification does not state this rule yet. Clearing the record at a
       NACK only narrows the case to 255 frames lost on air, and is not part
       of the specification.
     - model/tsch_ack.m; none yet in simulation
   * - TM2
     - ACK model with the buffer test ahead of the duplicate test. Frame 0
       takes the only buffer, its ACK is lost, and its retry is NACKed for
       want of a buffer, so a delivered frame ends NO_ACK.
     - The duplicate test comes before the buffer test ("ACK decision"),
       as for T3.
     - test_tsch_queue[test_duplicate_ack_lost_full],
       dv/model/test_tsch_model.py: test_rx_buffers_and_duplicates;
       model/tsch_ack.m
   * - TM3
     - ACK model in which a neighbor offers its next frame while an earlier
       one is LOCKED. Frames 0 and 1 go to one neighbor, and the prefetch of
       slot N + 1 comes before the outcome of slot N and locks frame 1.
       Frame 0 is delivered but its ACK is lost, frame 1 is delivered and
       becomes the record, and the retry of frame 0 is then delivered a
       second time, after frame 1, or NACKed. The prefetch comes first when
       an overlapping frame holds rx_on in the ACK window until the slot is
       cut, or when PREFETCH is above about 2,000 us.
     - A neighbor whose head is LOCKED offers nothing until the head's
       outcome, the broadcast queue included ("Cell choice"). At the default
       template an Enhanced ACK to a maximum frame ends before the prefetch,
       so the rule costs no throughput.
     - test_tsch_txq[test_queue_order] (prefetch before the outcome); txq
       checker a_locked_head; model/tsch_ack.m; none yet at the top level
       with PREFETCH set so that the prefetch precedes a lost ACK
   * - TM4
     - ACK model in which sync frames write the record. A broadcast sync
       frame of the sender carries DSN 0, the DSN of its next data frame,
       which is then acknowledged, dropped as a duplicate and reported OK.
     - TSU sync frames, broadcasts, beacons and frames without AR never
       touch the record ("ACK decision"), as for T3.
     - test_tsch_queue[test_duplicate_rules],
       test_tsch_rx[duplicate_record], test_tsch_rx[sync_frame_report],
       dv/model/test_tsch_model.py: test_beacons_never_touch_the_record;
       model/tsch_ack.m
   * - TM5
     - Pipeline model in which the sequencer drops its held plan at a time
       step. Descriptor 0, locked at P and held for the next slot, stays
       LOCKED with no owner.
     - At a step the held plan, and the frame of the current slot if it is
       not yet on air, get NOT_SENT, and a frame on air finishes with its
       outcome ("Time loss"). This is the fix of T1.
     - test_tsch_queue[test_not_sent_paths]; seq checker
       a_outcome_planned, txq checker a_locked_owed;
       model/tsch_prefetch.m
   * - TM6
     - Pipeline model in which the sequencer takes a plan only while the
       schedule runs. The prefetch locks descriptor 0 in P, network time
       steps in P + 1, the cycle in which the plan is shown, and the plan is
       ignored, so the descriptor stays LOCKED for good.
     - The sequencer takes every plan shown in P + 1, also after a step in
       P or P + 1, and gives it NOT_SENT ("Outcomes" and "Requests that
       meet").
     - test_tsch_sched_unit[test_prefetch_cycle] (a step in P, scheduler
       alone); model/tsch_prefetch.m; none yet for a step in P + 1 or
       P + 2 with a frame planned, followed by a FREE of it
   * - TM7
     - Pipeline model in which a FREE in P is applied after the lock. The
       FREE of descriptor 0 reaches the queue in the prefetch cycle that
       locks it, and the plan names a FREE descriptor.
     - The lock wins, and the FREE is refused with DESC_REFUSED ("Requests
       that meet").
     - test_tsch_queue[test_prefetch_host_commands],
       test_tsch_txq[test_requests_that_meet]; model/tsch_prefetch.m
   * - TM8
     - Pipeline model in which an outcome's backoff wins over a neighbor
       write. A frame to neighbor 1 on a shared cell ends CCA_BUSY in the
       cycle in which a host write of neighbor 1 reaches the queue, and the
       write's reset of BE and window is lost.
     - The write wins over the outcome's backoff and the countdown, while
       the descriptor follows the outcome and the LFSR still steps for its
       draw ("Requests that meet").
     - test_tsch_txq[test_requests_that_meet]; model/tsch_prefetch.m
   * - TM9
     - What "delivered at most once" means. A frame is one queued
       descriptor with one DSN, with all its hardware retries, and a retry
       sends the same buffer, so the same DSN. A host that resends a
       payload after NO_ACK queues a new frame with the next DSN, so a
       payload whose frame was delivered but whose ACKs were all lost is
       delivered twice.
     - The block delivers a frame at most once, apart from TM10, and an
       upper layer that needs each payload exactly once numbers its
       payloads. The host gives every new frame to a neighbor the next DSN.
       The interface specification does not state this yet.
     - test_tsch_queue[test_ack_lost_retries] (three attempts whose ACKs
       are all lost, one delivery); model/tsch_ack.m
   * - TM10
     - A host write of the sender's neighbor entry, or a reset of the
       receiver, between the delivery of a frame and its retry after a lost
       ACK.
     - The write or the reset clears the record, so the retry is delivered
       a second time ("ACK decision" and "Requests that meet").
     - test_tsch_queue[test_duplicate_rules],
       test_tsch_rx[duplicate_record], test_tsch_txq[test_duplicate_test];
       model/tsch_ack.m
   * - TM11
     - Frames to one receiver queued under two neighbor indices (unicast
       frames queued to 15, for example), or two senders whose 16-bit keys
       are equal. Two frames to one receiver can then be in flight one
       after the other, or two senders share one record, and the duplicate
       test can take a new frame for a repeat. The ACK model leaves both
       out.
     - Queue every frame to one receiver under one neighbor index ("ACK
       decision"). The lowest matching index answers the duplicate test, so
       senders with equal keys share one record, which the specification
       does not yet spell out.
     - test_tsch_txq[test_duplicate_test] (the lowest index answers); none
       yet for the host rule, which the block cannot check
   * - TM12
     - RUN cleared, or the sync flag low, while a plan is held.
     - After a stop no further prefetch comes, and the plan already made
       gets NOT_SENT at the end of the slot in progress. A frame whose TX
       valid instant finds the sync flag low is not started and gets
       NOT_SENT ("Stop" and "Sync loss").
     - test_tsch_sched[test_run_cleared_each_phase],
       test_tsch_queue[test_not_sent_paths],
       test_tsch_sched[test_sync_low_while_running];
       model/tsch_prefetch.m
   * - TM13
     - A slot starts while the frame of the slot before it is still on air.
     - The new slot idles and its plan gets NOT_SENT, and a frame whose
       valid instant is not reached before its slot ends gets NOT_SENT
       ("Slot end" and "Outcomes").
     - test_tsch_queue[test_slot_cut_not_sent]; model/tsch_prefetch.m
   * - TM14
     - Several outcomes fall due in one cycle, for example at a step with
       the frame of the current slot unsent and a plan held.
     - At most one outcome is given per cycle, and none is merged or
       dropped. A dropped plan waits one cycle when the outcome of the slot
       in progress takes the first ("Outcomes").
     - test_tsch_queue[test_slot_cut_not_sent] (NO_ACK and NOT_SENT in
       successive cycles); seq checker a_outcome_bound, txq checker
       a_locked_owed; model/tsch_prefetch.m; none yet for two NOT_SENT
       outcomes at one step
   * - TM15
     - RUN is set again while outcomes are still owed or a frame of the
       block is still on air. The pipeline model allows it, with those
       descriptors still LOCKED.
     - A start while STATUS.RUNNING or PENDING is set is refused with
       RUN_REFUSED, and RUNNING falls only once no slot runs and no frame
       of the block is on air ("Start" and "Stop"). A descriptor that
       waits for its outcome stays LOCKED, and its neighbor offers nothing
       until the outcome comes.
     - none yet
   * - TM16
     - A FREE of a FREE descriptor, and a FREE that meets the outcome that
       unlocks its descriptor.
     - A FREE of a FREE descriptor is taken and does nothing. A FREE of a
       descriptor that is LOCKED at the start of the cycle is refused with
       DESC_REFUSED, also in the cycle of its outcome ("Descriptors" and
       "Requests that meet").
     - test_tsch_txq[test_queue_commands],
       test_tsch_txq[test_requests_that_meet]; model/tsch_prefetch.m
   * - TM17
     - A neighbor on a shared cell has its head LOCKED and a second frame
       QUEUED. The pipeline model counts down only a neighbor that offers
       its head, so there the window is kept.
     - Every served index that has a QUEUED descriptor and a nonzero window
       at the start of P counts down ("Prefetch"), so this neighbor counts
       down. model/tsch_prefetch.m now counts down the same way and passes
       (104,560 states, `make model`).
     - test_tsch_txq[test_countdown]; txq checker a_countdown_asked


Review of the TSCH specification
--------------------------------

The interface specification, the integration guide and the register header
of Clarity-TSCH were reviewed against the requirements and the architecture
before its RTL, by working cases through the text. LFSR values below follow
the specification's LFSR from its reset value with no other draw in between.
The budgets that hold were recomputed and need no row: a 127-byte frame
ends 6,216 us into the slot, its ACK window closes at 7,416 us and the
longest ACK ends by 7,992 us, and in an RX cell the ACK of the latest
maximum frame ends at 8,892 us, all before the prefetch at 9,800 us. The
bounds (1) to (3), the hold time of 2.56 s and both expected join times
(8.6 s and 32.5 s) agree with their formulas, and the specification's
targets equal the architecture's budget table. Rows TR19 to TR21 are
departures from the architecture.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - id
     - severity
     - failing case
     - fix
     - test or run
   * - TR1
     - high
     - A backoff window counts down only when the chosen cell has TX and
       SHARED. Slotframe 0 (SIZE 2) has an RX link at timeslot 0 and
       slotframe 1 (SIZE 2) a TX and SHARED link to 15 at timeslot 0, with
       CCA_EN set. A broadcast descriptor gets CCA_BUSY three times (BE 2,
       3, 4, draws 0, 0 and 12) and is queued again with window 12. From
       then on the shared link has no frame, ranks below the RX link, is
       never the chosen cell, and the window stays 12. The descriptor
       waits forever, with no timeout.
     - At the prefetch of slot N every candidate link of slot N + 1 with the
       TX and SHARED options, in either slotframe, decrements the nonzero
       window of each served index that has a QUEUED descriptor, once per
       index and slot, whichever cell is chosen.
     - test_tsch_txq[test_countdown_candidates],
       test_tsch_sched_unit[test_countdown_candidates],
       test_tsch_txq[test_countdown]; txq checker a_countdown_asked
   * - TR2
     - medium
     - The same holds for the TSU frame's window, which counts only chosen
       SYNC TX cells. Slotframe 0 (SIZE 4) has an RX link at timeslot 0 and
       slotframe 1 (SIZE 4) a TX and SYNC link at timeslot 0. The first
       three offers after reset draw 0 and are granted. The fourth draws 2
       and its three retries draw 3, 3 and 1, so w never reaches 0, every
       attempt is refused after 64 slots and the sequence is dropped. The
       integration guide defines g on chosen cells, which depend on w, so
       bound (1) cannot be evaluated from the schedule.
     - w counts down at the prefetch of every slot whose candidates include a
       TX and SYNC link, whichever cell is chosen, and the frame is granted
       when w is 0 at the start of P and the chosen cell is a SYNC TX cell.
       The guide defines g from the schedule alone, and bound (1) stands.
     - test_tsch_txq[test_tsu_window_candidates],
       test_tsch_sched[test_tsu_frames_granted]; txq checkers
       a_tsu_window_held and a_tsu_window_count
   * - TR3
     - high
     - The LFSR resets to 0xACE1 on every node and steps only on draws.
       Two sibling relays B and C, both without host failures, hear one
       sync of their parent and offer within the TSU's 15 us backoff, in
       one slot. Both draw w = 0 (state 0xE270) and are granted in the
       same SYNC TX cell on the same channel, and with CCA both find the
       channel free at the same instant. Their next three draws are also
       equal (0, 0, 2), so they collide on every sequence. Two nodes that
       collide on a shared cell likewise draw the same windows and collide
       again on every retry.
     - LFSR_SEED at 0x168 loads the LFSR on a write (0 loads 0xACE1) and
       reads its state, and the write wins over a draw in its cycle. The
       guide has you write a node-unique nonzero seed before RUN.
     - test_tsch_txq[test_lfsr_seed]; txq checkers a_lfsr_seed and
       a_lfsr_steady; none yet for sibling relays on seeded nodes
   * - TR4
     - medium
     - The duplicate test and the record apply only to frames that get an
       ACK, and a frame that needs one but gets none is delivered. With
       B's sync flag low, A's frame with AR and DSN 5 is delivered by B
       without an ACK and B's record stays 4. A retries DSN 5 after the
       flag returns, the test sees 4, and B delivers the frame a second
       time. The same happens to a frame with AR that arrives in B's ACK
       window or after rx_on fell. The architecture applies the test to
       every frame that needs an ACK, so this is a departure, and it
       breaks the architecture's duplicate rejection.
     - The ACK decision, with the duplicate test, the delivery and the
       record, is taken for every frame that needs an ACK, whether or not
       the ACK goes on air.
     - test_tsch_sched[test_sync_low_while_running] (receiver's sync
       flag low), test_tsch_rx[duplicate_record]; none yet for a frame
       that arrives in an ACK window or after rx_on fell
   * - TR5
     - medium
     - START_INDEX is 5 bits (20:16, header mask 0x001F0000) but must hold
       the link count, up to 32. Bank 0 holds 32 links at offsets 0 to 31,
       SIZE is 100 and the start counter is 50. The index must be 32, the
       field takes 0, and the check fails on link 0 (offset 0 below 50),
       so the slotframe cannot start, be enabled or be resized at any
       counter above 31.
     - START_INDEX is SFn_LINKS[21:16], 0 to 32, in the specification and the
       header.
     - test_tsch[test_register_resets_and_access] (field width),
       test_tsch_sched_unit[test_start_index_ends] (index 32 of a full
       bank)
   * - TR6
     - medium
     - The join waits for STATUS.SYNC, which a root also sets. By row R1
       an unsynced root-eligible node elects itself root after
       ROOT_TIMEOUT. With L = 16 and K = 2 the guide's own expected time
       to hear two sequences is 16.5 s against R = 5 s, so a scanning node
       usually becomes root, passes step 2, and starts its schedule on its
       own time. If its ID is below the mesh root's, the mesh adopts it
       once its syncs are heard, every node steps, and every schedule stops
       with TIME_LOST.
     - The join clears the TSU's ROOT_ELIGIBLE until STARTED and waits for a
       lock with ROLE follower. Waiting for the lock alone is not enough,
       because a node that has become root stays root unless it hears a
       lower ID.
     - test_net_tsch[test_cold_start_chain] (every follower joins with
       ROOT_ELIGIBLE clear)
   * - TR7
     - medium
     - Outcomes are applied "within 8 cycles" and frames delivered
       "within 16 cycles", so their order against P and host commands is
       not determined. After a 127-byte frame a long non-ACK frame has its
       SFD at 7,400 us minus 4 ticks, and its ACK limit falls 4 ticks
       before the prefetch instant. NO_ACK may apply before P (the frame is
       retried in the next slot) or after it (its neighbor offers
       nothing). A FREE reaching the queue 3 cycles after an ACK_OK event
       may be accepted or refused. The model cannot predict either.
     - Each outcome, the delivery (E + 19), RX_DROP and RX_OVERFLOW
       (E + 3), the Enhanced ACK's valid and the IRQ bits now have an exact
       cycle rule, so their order against P and host commands is fixed.
     - test_tsch_rx[random_traffic] and the other RX unit tests
       (delivery, RX_DROP and RX_OVERFLOW in their cycles),
       test_tsch_txq[test_requests_that_meet],
       test_tsch_queue[test_prefetch_host_commands]; none yet for the
       outcome cycles of the sequencer
   * - TR8
     - medium
     - The host wait bound (at most four cycles) follows from no stated
       rule. Frame X ends at cycle t and frame Y follows at one byte per
       cycle from t + 2. In t + 1 to t + 16 RX alone may write X's last
       word, its four metadata words and four words of Y, and the walker
       may read six links in the same window, which leaves one free cycle
       in 16. With fixed priority a host read can then wait well over four
       cycles. With a TX frame taken at one byte per cycle at the same time
       (a frame cut at the slot end is still delivered), TX can miss its
       next word, although valid may never fall before the last byte.
     - The packet RAM section states the rule: each engine holds its request
       until granted and makes none in the three cycles after its grant,
       with priority RX, TX, scheduler, host, so a host access waits at most
       four cycles.
     - test_tsch_queue[test_rx_back_to_back_host_wait],
       test_tsch_queue[test_tx_backpressure]; mem checkers a_grant_one to
       a_regs_wait, tx checker a_word_present; none yet for a TX frame
       taken at one byte per cycle during back-to-back RX frames
   * - TR9
     - medium
     - "The first free buffer" is not defined for a buffer reserved by a
       frame whose decision is pending. All buffers are empty and NEXT is
       0. Frame X reserves buffer 0, its last byte comes at t, and Y's PHR
       comes at t + 2, before X is delivered (up to t + 16). Buffer 0's
       RX_FULL bit is still clear and NEXT is still 0, so Y can reserve
       buffer 0 and overwrite X, which is then delivered with Y's bytes.
     - A buffer is free when its RX_FULL bit is clear and no frame still
       being written or decided holds it, and a PHR while the writer is busy
       gets no buffer, so a reserved buffer never goes to a second frame.
     - test_tsch_rx[truncation_and_spacing] (a PHR one cycle too early
       after a delivered frame), test_tsch_rx[buffers_full],
       test_tsch_rx[random_traffic]
   * - TR10
     - low
     - No host constraint relates TS_MAX_TX to a maximum frame, and the
       guide claims the default template holds for d up to 30,000 ticks.
       With d = 30,000 the last byte of a 127-byte frame comes at SFD +
       357,680 ticks, but the RX limit drops rx_on at SFD + 340,480, so the
       frame is cut and gets no ACK.
     - The guide adds US_TICKS × TS_MAX_TX ≥ 128 × BYTE_TICKS + d and
       US_TICKS × TS_MAX_ACK ≥ 18 × BYTE_TICKS + d, and gives the default
       template's d as at most 12,800 ticks.
     - none yet
   * - TR11
     - low
     - The expected join time assumes that sync cells rotate over the
       channels. With SIZE 8, L = 4 and the SYNC link at timeslot 0 and
       channel offset 0, every sync and beacon of that cell goes on
       HOP_LIST[0]. A node that scans another channel never hears one, and
       one that scans HOP_LIST[0] hears every copy.
     - The join-time estimate is stated for a slotframe size and L that are
       coprime, and the join steps SCAN_CHANNEL after 2 × L sync periods
       without a sync.
     - test_net_tsch[test_cold_start_chain] (a slotframe of 3 with
       L = 2, and the join steps SCAN_CHANNEL as the guide asks)
   * - TR12
     - low
     - The guide says that the index for counter (a + 2) mod SIZE also
       serves slot a + 3 when no link has that offset, which fails at the
       wrap. SIZE is 10, the links have offsets 0 and 5, and (a + 2) mod 10
       is 9, so the index is 2 (the count). If the write lands in slot
       a + 1, counter 0 needs index 0, link 1 (offset 5) is not below 0,
       and SCHED_ERROR follows.
     - The guide's slot a + 3 rule now also needs (a + 2) mod SIZE to differ
       from SIZE − 1.
     - none yet
   * - TR13
     - low
     - An enable or a disable is detected by comparing ENABLE with
       SF_ACTIVE, and the specification says neither when SF_ACTIVE rises
       after an enable nor whether SCHED_ERROR clears ENABLE. After
       SCHED_ERROR, ENABLE reads 1 and SF_ACTIVE 0, so a read-modify-write
       that sets SWAP restarts the walker with a stale START_INDEX,
       against "never restarts a walker". If SF_ACTIVE rises only at
       A + 2, a SWAP read-modify-write in slot A + 1 is a second enable,
       and its check for counter A + 3 fails when a link has offset A + 2.
     - After SCHED_ERROR, which leaves ENABLE set, any SFn_CTRL write with
       ENABLE = 1, a SWAP read-modify-write included, restarts the walker at
       A + 2, as intended. SF_ACTIVE follows at the walk for A + 2, and a
       later change before then replaces the earlier one.
     - none yet
   * - TR14
     - low
     - The outcome of a CTRL write that meets the block's clear of RUN is
       not stated. Software reads CTRL (RUN 1) to set CCA_EN, TIME_LOST
       clears RUN in the cycle of the write's access phase, and the write
       sets RUN back to 1 although nothing runs. A later RUN = 1 write is
       then no start command.
     - When the block clears RUN in the access phase cycle of a CTRL write,
       the clear wins, the write's RUN bit is lost and its other bits are
       written.
     - none yet
   * - TR15
     - low
     - Cases with no stated outcome, against the requirement for an
       outcome or a free order: SYNC_HOLD_MAX = 0 (h is 1 at the first
       check, so "has reached" is never true), whether an offer refused at
       once (stopped or pending) steps the LFSR, which changes every later
       draw after a join during which the TSU offered relays, what a write
       of NBR_ANY does, and writes of SFn_SIZE, ENABLE or HOP_LEN while the
       start is pending ("not specified").
     - SYNC_HOLD_MAX = 0 refuses a frame at the first prefetch after its
       offer that does not grant it, every offer steps the LFSR, an NBR_ANY
       write is ignored, and writes of SFn_SIZE, ENABLE or HOP_LEN while
       pending are forbidden to you, with an unspecified result.
     - test_tsch_txq[test_tsu_frames],
       test_tsch_sched[test_tsu_frames_refused] (refused offers step the
       LFSR); none yet for SYNC_HOLD_MAX = 0 and a write of NBR_ANY
   * - TR16
     - low
     - The ACK decision does not require the filter. With SHORT_ADDR at its
       reset value 0xFFFE, a data frame with AR to short address 0xFFFE in
       an RX cell needs an ACK, gets one, and is delivered by step 4,
       although the filter rejects it. A frame to extended address 0 does
       the same while EXT_ADDR is at reset.
     - The ACK decision uses the filter's destination rule, so SHORT_ADDR
       0xFFFE and 0xFFFF never make a frame unicast to this node.
     - none yet (dv/model/test_tsch_model.py:
       test_filter_and_ack_need checks the model alone)
   * - TR17
     - low
     - ASN_OFFSET 1 or 2 is accepted and replaces the DSN (byte 2) on air,
       and the specification does not say whether the ACK is matched
       against the byte in the buffer or the byte sent. With ASN_OFFSET 1
       and AR set, the receiver echoes ASN byte 1, and a match against the
       buffer gives NO_ACK on every attempt.
     - A QUEUE with ASN_OFFSET 1 or 2 is refused with DESC_REFUSED, because
       bytes 0 to 2 hold the frame control and the DSN.
     - test_tsch_txq[test_queue_commands]; txq checker
       a_queue_asn_offset
   * - TR18
     - low
     - In the header CTY_TSCH_TS_CCA_OFFSET is the address of TS_CCA
       (0x068), while TS_CCA_OFFSET is at CTY_TSCH_TS_CCA_OFFSET_OFFSET
       (0x064). Software that writes the CCA offset through the first name
       writes TS_CCA. Neither register has an effect on the block.
     - Template addresses end in _REG in the header (CTY_TSCH_TS_CCA_OFFSET_REG
       and CTY_TSCH_TS_CCA_REG), and the interface specification states the
       naming.
     - dv/model/test_tsch_model.py:
       test_header_agrees_with_the_specification
   * - TR19
     - low
     - Departure: SYNC_HOLD_MAX counts slots, where the architecture counts
       SYNC TX cells. It keeps every requirement, and it bounds the wait of
       a TSU frame in a schedule without SYNC TX cells, which the
       architecture's rule does not.
     - Departure kept: it keeps every requirement, and it also bounds the
       wait of a TSU frame when the schedule has no SYNC TX cell.
     - test_tsch_sched[test_tsu_frames_refused] (no SYNC TX link,
       refused after SYNC_HOLD_MAX slots), test_tsch_txq[test_tsu_frames]
   * - TR20
     - low
     - Departure: a third link with one offset in a slotframe is a
       SCHED_ERROR, where the architecture takes every link of the offset.
       It keeps every requirement, but three links at one timeslot (TX to
       two neighbors and RX) must be split over both slotframes.
     - Departure kept: it keeps every requirement, because two links per
       slotframe and timeslot still allow three or four cells in one slot
       over both slotframes.
     - test_tsch_sched[test_start_index_and_range_errors] (third link on
       one offset), test_tsch_sched_unit[test_range_errors]
   * - TR21
     - low
     - Departure: after RUN is cleared the slot in progress runs to its
       end, so a frame whose valid has not risen is still sent with its
       ACK window, where the architecture only lets a frame on air finish.
       It keeps every requirement.
     - Departure kept: it keeps every requirement, because a frame planned
       before the stop finishes its slot as planned and no later slot
       starts.
     - test_tsch_sched[test_run_cleared_each_phase] (RUN cleared
       before the prefetch and before the TX valid instant)

Review of the inter-block timing and the RX-window mends
--------------------------------------------------------

Four changes were reviewed before they were laid out or merged: the timing
budget of the nets between the two blocks, the frame of an RX cell and its
Enhanced ACK, the walk error's effect on pending schedule changes, and the
start check after a stop. The review worked cases through the plan,
recomputed the budget across both blocks for setup and hold, and checked
frames arriving in every cycle around the events.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - id
     - severity
     - failing case
     - fix
     - test or run
   * - R1
     - high
     - The ACK fields of the cell frame were to be kept from its end, which
       the sequencer sees in E + 3. A next frame whose SFD comes in E + 1
       and PHR in E + 2 has by then replaced the SFD time and PHR length,
       so the ACK instant moves by the other frame's length and the sender
       misses the ACK.
     - The sequencer's copy of the SFD time trails the parser by a cycle
       and freezes at the cell frame's SFD event, and the parser holds the
       PHR length, address mode and upper source bits while the cell
       frame's ACK is pending ("Frame of an RX cell" in the design
       description).
     - test_tsch_queue[test_ack_with_frame_after],
       test_tsch_queue[test_ack_kept_unicast_overflow],
       test_tsch_queue[test_ack_kept_unicast_delivered]
   * - R2
     - high
     - Every port had a minimum delay of 0.5 ns at both ends of a net
       between the blocks. The receiver counts on 0.5 ns while the driver
       only proves −0.5 ns, so a flop-to-flop path between the blocks can
       fail hold with any clock skew while both layouts pass.
     - A driver between the blocks holds its output 0.5 ns after the edge
       (output minimum delay −0.5 ns), and a receiver counts on 0.25 ns,
       keeping 0.25 ns for skew (both integration guides, "Port timing").
     - ``make pnr`` of both blocks with syn/constraint.sdc
   * - R3
     - medium
     - The kept fields left out the cell frame's NACK. A unicast frame
       with AR right after a delivered cell frame finds no buffer and is
       decided NACK while the cell frame's ACK is being prepared, so that
       ACK would carry NACK.
     - The DSN, the low destination bits and NACK are copied at the cell
       frame's end.
     - test_tsch_queue[test_ack_kept_unicast_overflow]
   * - R4
     - medium
     - The setup budget met exactly at each crossing between the blocks
       (5.0 ns out against 5.0 ns in), so any wire or skew between them
       fails a path that closes at zero slack in its own block.
     - Each crossing keeps 0.25 ns for wire and skew, and the TSCH
       pass-through gets 1.0 ns each way.
     - ``make pnr`` of both blocks with syn/constraint.sdc
   * - R5
     - medium
     - A TX cell's ACK wait ended on any frame end would end on a foreign
       frame that began before the window opened.
     - No change. The specification takes the first frame whose SFD comes
       while the window is open, and the block does.
     - test_tsch_queue[test_ack_wait_frames_around]
   * - R6
     - medium
     - A start cancelled while pending did not say whether its setup is
       abandoned, so a restart at the minimum lead could find the old setup
       still running.
     - The setup is abandoned, and a later start runs its own ("Start").
     - test_tsch_sched[test_restart_after_stop_in_setup],
       test_tsch_sched[test_restart_after_step_in_setup]
   * - R7
     - medium
     - An SFn_CTRL or SFn_SIZE write in the cycles around a walk error had
       no stated outcome. A read-modify-write of SWAP one cycle after the
       error was judged on SF_ACTIVE as it read in the write's access phase.
     - An SFn_CTRL write is a change only when its ENABLE differs from
       SF_ACTIVE both in its access phase and when it reaches the
       scheduler, SF_ACTIVE falls in the cycle of the error, and a walk
       error keeps the slotframe stopped through a pending change ("Schedule
       changes while running").
     - test_tsch_sched[test_walk_error_meets_ctrl_write],
       test_tsch_sched[test_walk_error_meets_size_write]
   * - R8
     - low
     - After a run of more than 2\ :sup:`31` ticks (26.8 s), a start with
       the old START_TIME is judged on the low 32 bits of START_TIME − NT
       and can go pending instead of START_LATE.
     - No change. The specification requires START_TIME within
       2\ :sup:`31` ticks of NT ("Start"), and the join procedure writes a
       new START_TIME before every start.
     - none
   * - R9
     - low
     - The cell frame was defined by rx_on in the SFD strobe's cycle, while
       the block judges the strobe two cycles later. A strobe one or two
       cycles before rx_on rises was taken by the block and not by the text.
     - One rule serves both edges of an RX cell and of an ACK window: a
       strobe in S comes while rx_on is high when rx_on is high in S + 2
       ("Slot sequence").
     - test_tsch_queue[test_rx_cell_frame_window_edges],
       test_tsch_queue[test_ack_wait_open_edge]
   * - R10
     - low
     - One SDC serves both blocks, so a misspelt port name in a per-port
       override matches nothing and leaves that port at the default budget
       without a warning that fails the run.
     - The SDC names every inter-block port of the block it is read for
       and stops on a missing one.
     - ``make synth`` and ``make pnr`` of both blocks
