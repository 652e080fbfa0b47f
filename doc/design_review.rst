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
       no test clears enable before the radio takes the first byte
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
