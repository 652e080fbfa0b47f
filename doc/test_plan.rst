Test plan
=========

The block is verified with cocotb on Verilator, with every bound checker
compiled in and the simulator started from random initial state. Expected
values come from one transaction-level Python model written from the
interface specification (``dv/model``) and, for the fit, from NumPy's
``polyfit``. ``make test`` runs every test listed here. Each test is a
pytest case that runs one cocotb test in its own simulator process.

Benches
-------

.. list-table::
   :header-rows: 1

   * - bench
     - top
     - what it drives
   * - ``dv/test_radio.py``
     - ``dv/tb/cty_tb_top.sv``, one or two nodes
     - APB host model, radio RX and TX models, air model
   * - ``dv/test_collisions.py``
     - ``dv/tb/cty_tb_top.sv``, two nodes
     - as above, with a sync sender that sets exact time fields
   * - ``dv/test_corners.py``
     - ``dv/tb/cty_tb_top.sv``, one node
     - as above
   * - ``dv/test_time_port.py``
     - ``dv/tb/cty_tb_top.sv``, one node
     - as ``dv/test_collisions.py``, with every cycle of the TSCH time
       port compared with the model
   * - ``dv/test_network.py``
     - ``dv/tb/cty_tb_top.sv``, up to five nodes
     - as above, with a connectivity matrix, CCA busy, loss and a host
       that relocks on PHASE_ALARM
   * - ``dv/unit/regress/test_regress.py``
     - ``dv/unit/regress/cty_regress_tb.sv`` around cty_regress
     - points and epochs directly, with a local counter that can jump
       between points
   * - ``dv/model/test_model.py``
     - none
     - self-checks of the reference model (CRC, frames, queue, flood
       timer boundaries, the classification cycle and the TX request
       latencies, start-up staggers against the spread that the
       specification states, relay memory and its clearing at the fourth
       refusal in a row, the late-copy bound against the earliest timeout,
       CMP_CTRL writes with and without SELECT bits)

Every node runs on its own cocotb clock, offset by up to 200 ppm and
started at a random phase, at 1 fs resolution. The air model turns a TX SFD
into receiver SFD strobes with the exact phase word and sends bytes back to
back. A cycle watchdog fails a test that stops making progress.

The air model can also add Gaussian noise to every received SFD. The noise
moves the instant that the receiver reports, and the strobe edge and the
phase word are both taken from the moved instant by the stamp convention of
the specification. You turn it on with the environment variable
``CTY_SFD_NOISE_NS`` (RMS in ns) and seed it with ``CTY_SFD_NOISE_SEED``.

The air model checks two flood rules in every test. Each copy of a sync
frame that reaches an enabled node must end within ROOT_TIMEOUT − 1 units
after the first copy of the same root and sequence that reached it, which
is the bound the specification asks you to keep. A late copy between nodes
fails the test, because the test then runs outside the specification. No
node may complete two relays of one root and sequence in a whole test,
counted separately for each restart of the root from reset. A second relay
fails the test unless the test broke one of the conditions of the
specification at that node in between (a late injected copy, or an enable
within ROOT_TIMEOUT of a disable or reset), which the log then names.

The block has no event counters. Tests that count events start a host
model on the node (``node.count_events()``) that reads IRQ_STATUS every
8 cycles, counts the event bits it finds and clears them. It counts
exactly when events of one kind are more than about 14 cycles apart, as
one event per frame is. Where events come closer, the test checks the bit
and the testbench's own record of the events instead.

Simulation settings
-------------------

The network tests shorten every flood time so that a run takes seconds.
The values are constants at the top of ``dv/tests/test_network_cases.py``:
SYNC_PERIOD 20 units (5,120 ticks), ROOT_TIMEOUT 47 units (12,032 ticks),
BACKOFF_UNIT 32 ticks with BACKOFF_EXP 3, MAX_RETRIES 2, HOP_LIMIT 8,
AGE_LIMIT 4 (262,144 ticks), TX latency 200 and RX latency 130 (1/64
tick). Both timers are whole units, so the model places every timeout,
election and root sync in its exact cycle. The sync period is longer than
the 4,003-cycle fit delay plus a frame, so every fit applies before the
next point, and ROOT_TIMEOUT covers the copies that come back two relays
later, as the late-copy condition of the specification asks.

Radio and registers
-------------------

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_reset_values
     - every register's reset value and RW field width, the register
       header against the map, CTRL fields with RELOCK reading zero,
       read-only and write-only registers
   * - test_unmapped_pslverr
     - PSLVERR and zero data on the 24 unlisted words and on listed words
       with PADDR[11:8] set, no register or counter changed by them,
       PADDR[1:0] ignored
   * - test_w1c_collision
     - W1C, a W1C in the cycle its bit is set again, interrupt enable
   * - test_rx_stamp_phase, test_rx_phase_extremes
     - RX stamp = N·64 − p − RX latency against the physical SFD instant,
       phase words 0 and 63
   * - test_rx_filter_and_fcs
     - template filter, wrong length, bad FCS, short PHR, hop limit, with
       exactly the expected event bits (SYNC_ACCEPT, FCS_ERROR) per frame
   * - test_fcs_failure_after_stamp
     - a stamped frame that fails its FCS leaves no stamp, point or relay,
       FCS_ERROR for each
   * - test_rx_truncation_and_back_to_back
     - truncation by an early SFD, an SFD in the cycle after a last byte,
       FCS_ERROR only for the truncated frame
   * - test_rx_random_traffic
     - random good, corrupted, truncated and short frames against the
       queue model, FCS_ERROR set after each burst with a failed frame
   * - test_enable_toggled_during_rx
     - clearing enable abandons a frame in reception (case C3), no
       FCS_ERROR
   * - test_queue_overflow_and_pop, test_pop_meets_ready
     - allocation order, overflow of the oldest ready entry, a pop meeting
       an entry that becomes ready
   * - test_tx_root_frames
     - template, sequence byte, inserted time equal to the network time at
       the sender's own TX SFD plus HOP_COMP, correction, FCS, TX_DONE
       counted once per frame by the host
   * - test_tx_to_receiver
     - the receiver stamps the root's SFD instant and counts one
       SYNC_ACCEPT
   * - test_cca_abort_phases
     - CCA abort at the first byte, mid-header, at the time field and in
       the capture cycle, each retried and restamped, CCA_ABORT counted
       once per abort, a late abort counted as RADIO_ERROR
   * - test_tx_fail_after_retries
     - TX_FAIL after MAX_RETRIES aborts, CCA_ABORT set
   * - test_tx_ready_toggling
     - random tx_ready with data held while not taken
   * - test_radio_errors
     - tx_start and cca_abort with no frame, each setting RADIO_ERROR, and
       a second tx_start
   * - test_enable_cleared_tx
     - enable cleared before tx_start, at the time field and mid-payload,
       the frame completes (R5, C4)
   * - test_reset_first_cycle
     - APB access (a CTRL write of NODE_ID), SFD and tx_ready in the first
       cycle after reset, no event bit
   * - test_radio_random_init
     - test_reset_first_cycle from several random initial states
   * - test_reset_mid_traffic
     - reset with an RX frame in flight, a TX frame at the time field and
       mid-payload
   * - test_local_preset
     - preset while disabled, counter wrap, a PRESET_HI write while
       enabled ignored, PRESET_HI reading zero
   * - test_event_bits
     - FCS_ERROR and RADIO_ERROR set by their events, host counts of
       spaced events, a W1C swept around an event, an IRQ_ENABLE write
       reaching the interrupt in the next cycle and meeting an event,
       65,540 events leaving the bit set until one W1C

Network and accuracy
--------------------

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_cold_start_two, test_cold_start_three
     - eligible nodes enabled in the same cycle elect one root, the lowest
       ID in the end (R1)
   * - test_relay_after_lock
     - zero backoff and short latency from power-up: the first relay leaves
       only after the node locked on its second point (R6, C1)
   * - test_two_parents
     - one sequence from two senders gives one point and one relay, and
       the parent moves to the lower hop
   * - test_acceptance_table
     - election of a lone node, its first sync offered exactly two cycles
       after the model's election and the next two cycles after the model's
       timer expiry, then every row of the acceptance table, with a worse
       sender dropped before and accepted after the model's stale instant
   * - test_no_repeat_after_timeout
     - a node that loses and regains its root never relays one sequence
       twice
   * - test_alarm_drops_relay
     - a fit above PHASE_ALARM takes the node out of sync and drops its
       relay
   * - test_lower_root_mid_flood
     - a lower-ID root during a fit and while a fit is pending: new
       epoch, table flushed, relay cancelled, ROOT_CHANGE (R3)
   * - test_hop_limit_and_retries
     - hop limit, retries after CCA aborts, TX_FAIL
   * - test_timeout_promotion_demotion
     - root timeout, promotion of a lower-ID follower after eight points,
       demotion
   * - test_single_hop_accuracy
     - mean absolute error under 15 ns and mean signed error under 3 ns
       over 64 interpolated instants, pulses within one tick, each fire
       checked against snapshots about 30 cycles around it (R7)
   * - test_four_hop_chain
     - error at hop four under 60 ns
   * - test_network_noisy[test_single_hop_accuracy]
     - test_single_hop_accuracy with 20 ns RMS noise on every received
       SFD (seed 2026), same targets
   * - test_network_noisy[test_four_hop_chain]
     - test_four_hop_chain with 20 ns RMS noise on every received SFD
       (seed 2026), same target
   * - test_counter_wrap
     - local counters preset near 2\ :sup:`48` before enabling
   * - test_root_reboot_and_merge
     - root reboot and partition merge with a relocking host, network
       time monotonic while locked (R2)
   * - test_back_to_back_syncs
     - syncs closer than the fit delay: only the newest fit applies (R4)
   * - test_lock_from_second_point
     - the first fit steps without lock and shows the old time in its
       apply cycle, the second locks, a step disarms both compare channels
       (C1, C5)
   * - test_retry_waits_for_sync
     - a relay retry waits for in-sync status again, a root sync retry
       only for its backoff, and a re-elected root continues its sequence
       (M1). Every released relay and retry is offered exactly three cycles
       after its model release, and the root sync two cycles after its
       request
   * - test_faults_in_network
     - FCS corruption and loss on the air, every counter against the model
   * - test_sibling_relays_apart
     - sibling relays leave at different instants because the backoff
       starts at the applied fit (M5)
   * - test_newer_sequence_during_relay
     - a newer sequence during a relay's backoff replaces it, during its
       transmission it follows the committed frame. Relays released while
       no frame is committed are offered exactly three cycles after their
       model release
   * - test_late_copy_after_timeout
     - a node relays sequences 2 and 3, times out to unsynced at the
       model's cycle, then adopts late copies of 2 and 3 without relaying
       them and relays 4 once, each relay offered exactly three cycles after
       its model release
   * - test_restart_fifth_sync_relayed
     - a node relays sequences 39 and 40 and times out, then the root
       restarts at sequence 1: the node relays none of sequences 1 to 4
       and relays 5 and 6, each offered exactly three cycles after its
       model release
   * - test_three_refusals_then_newer
     - after three refused late copies a newer sequence is relayed and
       starts the refusal count again, so three more late copies after a
       second timeout are refused and no sequence is relayed twice
   * - test_refusal_count_restarts_at_epoch
     - a node relays sequences 39 and 40 and times out, refuses sequences
       1 and 2 of the restarted root and times out again, then refuses late
       copies of 38 to 40 in the new epoch: the two earlier refusals do
       not count, so 40 is not relayed a second time, and 41 is relayed
       once (review item L4)
   * - test_root_restart_chain
     - a chain in which only the root is root-eligible: the root is reset
       after the first follower relayed 16 or more sequences and kept
       disabled for ROOT_TIMEOUT after the reset. The restarted root begins
       at sequence 1, the first follower relays from sequence 5 within the
       period of the fifth sync, the second follower is back in sync with a
       growing table and relays from its own fifth accepted sync
       (sequence 9), and the air model counts relays of one sequence
       before and after the restart apart
   * - test_cold_start_shared_low_bits
     - IDs 0x0101, 0x0201 and 0x0301 draw different start-up staggers, the
       first sync is offered exactly two cycles after the model's election,
       and one root results with no collided sync
   * - test_stale_parent_boundary
     - a worse sender classified one cycle before the model's stale
       instant is dropped, with the timer started on a unit boundary, and
       one classified in the first stale cycle is accepted. Every sync is
       classified, and the timer of an accepted one started, in the second
       cycle after its last byte
   * - test_sibling_draw_pairs
     - two siblings relay 46 sequences whose backoff draws take every pair
       of different values at BACKOFF_EXP 3: each relay is offered exactly
       three cycles after its model release, and no pair leaves in one cycle
   * - test_node_id_zero_seed
     - a root-eligible node with NODE_ID 0 elects itself at the model's
       instant for an LFSR seeded with 1, and a follower with NODE_ID 0
       relays sequences 2 to 6, each offered exactly three cycles after its
       model release

Requests that meet, interrupts and resets
-----------------------------------------

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_relock_meets_apply
     - relock one cycle before, in and after the apply cycle
   * - test_compare_write_meets_fire, test_cmp_ctrl_meets_fire
     - compare value and CMP_CTRL writes in the fire cycle
   * - test_cmp_ctrl_select
     - a SELECT0 write after a one-shot channel 1 fired leaves it
       disarmed, SELECT1 writes arm and disarm channel 1 while channel 0
       fires on time, both SELECT bits disarm both, a SELECT1 write in
       channel 0's one-shot fire cycle leaves the fire to disarm it, and
       writes without SELECT set both ARM bits as before
   * - test_pop_meets_full_allocation
     - a pop around an allocation into a full queue
   * - test_point_during_fit, test_fit_meets_apply
     - a point during a fit, and a new fit in the apply cycle of the
       pending one
   * - test_abort_meets_start, test_sfd_meets_byte
     - cca_abort with tx_start, an SFD with the last byte of a frame and with
       the first PSDU byte two cycles after the previous SFD
   * - test_sfd_meets_tx_start
     - an RX SFD in the tx_start cycle of a root sync, after zero to four
       ready entries, with the TX capture in the cycle of the RX stamp
       write: queue order (RX older), exact stamps, STAMP_OVERFLOW and
       the inserted time against the models
   * - test_step_meets_arm
     - a step and an arm write in one cycle
   * - test_every_interrupt
     - all eleven interrupt sources, with and without their enable
   * - test_reset_during_fit, test_reset_during_relay_backoff
     - reset while a fit runs, while a fit is pending, while a relay is in
       backoff
   * - test_enable_toggle_mid_traffic, test_relock_during_fit
     - enable cleared and set mid-traffic, relock during a fit
   * - test_compare_nearest_edge, test_compare_period_and_pulse
     - nearest-edge firing, reload, one-shot, pulse width and restart

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_template_length_limits
     - no frame sent and none accepted while TMPL_LEN is outside 3 to 16,
       both ends of the range
   * - test_phase_error_saturation
     - PHASE_ERR exact in range, at the limits and saturated in both signs,
       with the clamped slew and no step while locked
   * - test_long_idle_after_transmission
     - a root idle for more than 2\ :sup:`18` cycles after a frame keeps
       exact RX stamps and inserts the right time in its next frame
   * - test_slew_clamp_exact_powers
     - phase errors of exactly ±2\ :sup:`24` and 2\ :sup:`30` ticks slew by
       exactly the clamp over the window, at two slew settings
   * - test_tx_ready_long_stall
     - the radio holds tx_ready low for more than 2\ :sup:`18` cycles after
       the capture, and the inserted time and TX stamp stay exact
   * - test_transmit_near_counter_span
     - sync periods of 2\ :sup:`18` and 2\ :sup:`18` ± 256 ticks, with
       tx_start delays and tx_ready toggling: inserted times and TX stamps
       stay exact
   * - test_enable_cleared_before_first_byte
     - enable cleared while a frame is offered and tx_ready is still low,
       before and after tx_start, with the write ending one cycle before,
       in and one cycle after the first valid cycle, and followed by a
       cca_abort: the frame completes with its exact time or ends by the
       abort, with no retry, stamp or radio error (C4)
   * - test_back_to_back_shortest_template
     - TMPL_LEN 3, frames of 2 to 22 bytes with every SFD in the cycle
       after the previous last byte, sync frames among them: queue stamps
       and overflow against the queue model, and the fitted points exactly
       on their line (rate zero, network time exact, PHASE_ERR zero) (A1)
   * - test_relock_step_with_periodic_compare
     - relock steps of +3 s and −2 s while both compare channels run with a
       period: fires exact up to the step and none after it, TIME_STEP,
       both channels disarmed, exact fires after re-arming in the new time,
       and the locking second point disarms them again (A4, C5)
   * - test_reset_both_directions_first_cycle
     - reset while a TX frame waits at the time field or is mid-payload and
       an RX frame is mid-reception, then an APB write and an SFD in the
       first cycle after it: reset values, no stamp, and an exact RX stamp
       and TX frame afterwards
   * - test_ctrl_write_keeps_enable
     - CTRL writes that leave ENABLE set (ROOT_ELIGIBLE set and cleared, a
       relock written with the other fields as read), each with a sync
       classified 22 cycles after the write: the sync is taken, no
       ROOT_CHANGE, the table and the root are kept, and the fit after the
       relock steps and locks. A NODE_ID write while disabled sets no
       interrupt bit
   * - test_shared_bus_other_slave
     - 300 register accesses, each after zero to three transfers to another
       slave on the same bus (psel low, penable high for one to three
       cycles, random address, direction and data): every read as written
       or at reset, the NT_LO snapshot and the local counter kept, and
       prdata and pslverr zero and pready high in the other slave's access
       phases
   * - test_lowered_limit_expires_at_once
     - SYNC_PERIOD lowered from 1,000 to 4 units about 11 units into a
       root's period: the next sync is requested in the cycle after the
       write's access phase and then at the timer expiries of the new
       period. An unsynced node made root-eligible long after its election
       time becomes root and requests its sync in the cycle after the CTRL
       write, continuing its sequence
   * - test_start_up_window_sweep
     - one sync frame per enable, classified 32 to 37 cycles after the
       cycle E in which enable is set: ignored without a count up to
       E + 34, adopted from E + 35
   * - test_abort_meets_slot_end
     - a relay committed and held before tx_start, aborted in the cycle in
       which a lower-ID root is adopted, a newer sequence is accepted or
       the node times out, and a root sync aborted in the cycle in which
       the root adopts a lower-ID root: no retry, no TX_FAIL, only the new
       relay follows, and its backoff is the next LFSR draw
   * - test_abort_before_slot_end
     - the same four cases with the cca_abort one cycle before the slot
       ends: the abort takes its retry draw, the slot end cancels the
       retry, and the new relay's backoff is the draw after it
   * - test_stamp_queue_sfd_burst
     - four or five SFD strobes two cycles apart (the closest the radio may
       send) after zero to four ready entries, then a good frame: head,
       entries, tags, STAMP_OVERFLOW and FCS_ERROR against the queue model
       with each truncated entry freed in the cycle after the truncating SFD

TSCH time port
--------------

Both tests sample the four outputs in every cycle, including the cycles
in reset, and compare each cycle with ``dv/model/timeport.py``, which
drives the flood model and follows the network-time line of each fit at
rate zero with SLEW_MAX 0.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_time_port_steps_and_sync
     - network time equal to local time until the first fit, the step
       strobe of a one-point fit and of the locking fit, a locked fit
       without a strobe, a relock of a follower and the step of the next
       fit onto a jumped line, a phase alarm, the root role by timeout
       while out of sync, a relock of the root, and a reset
   * - test_time_port_sync_frames
     - the sync-frame strobe for a data frame, a bad FCS, a wrong length, a
       header mismatch, a short PHR, a truncated frame, the hop limit, the
       node's own ID as root, an adopted root, a higher root, an older
       sequence, enable cleared two, one and zero cycles before the last
       byte and one cycle after it, a frame while disabled and a frame
       classified in the start-up

Regression unit
---------------

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_numerics
     - eight points 10 s apart, ±40 ppm, 20 ns RMS noise, 40 seeds of which
       8 cross the counter wrap: rate within 0.01 ppm of polyfit, offset
       10 s ahead within 2 ns, at the default OUTLIER_LIMIT (R9)
   * - test_every_n
     - fits for every n from 1 to 8, n = 1 keeping the previous rate
   * - test_age_out
     - AGE_LIMIT drops old points
   * - test_offset_saturation
     - points whose offset leaves the range are dropped
   * - test_offset_drop_last_slot
     - a point in the last table slot whose offset is out of range is
       dropped at the next point's fit
   * - test_outlier_old_point, test_outlier_newest_point, test_outlier_step
     - outlier removal and refit, the suspect newest point, a frequency
       step confirmed by the next point (C2)
   * - test_rate_beyond_positive, test_rate_beyond_negative,
       test_rate_inside
     - a rate outside the 30-bit field is dropped, not saturated (R10)
   * - test_point_during_fit
     - a point during a fit restarts it, only the newest fit is delivered
       (R4)
   * - test_flush_during_fit, test_flush_after_fit
     - an epoch change abandons a fit and empties the table (R3)
   * - test_stale_epoch_point
     - a point of an old epoch never enters the table
   * - test_refit_all_aged
     - AGE_LIMIT lowered to 1 while a fit runs, after the newest of seven
       points was held as a suspect: the refit finds every older point too
       old and the fit is dropped with the point's epoch and id, and the
       next point gives a one-point fit with the last delivered rate

Every regression test prints the point-to-fit latency of each fit and fails
above 4,000 cycles or when a fit arrives less than 200 cycles before its
apply instant.

Assertions
----------

The bound checkers in ``rtl/chk`` run in every test. They cover the
handshakes (payload stable while stalled, nothing valid in reset), the
stamp queue (at most two pending RX and one pending TX entry, no pending
entry lost), network time monotonic while locked, no stale-root point in
the regression table, at most one committed relay per root and sequence,
the relay memory against its own model in the checker (cleared by the
fourth refusal in a row within one epoch, with cover points
c_memory_cleared and c_count_restarted, and the count itself in
a_refusal_count), the fit arriving at least 200 cycles before its apply
instant, the APB protocol, and the TSCH time port in cty_tsu_chk (network
time equal to the register of the same cycle and advancing by at most two
ticks except after a step strobe, the step only after an unlocked cycle and
one cycle long, the sync flag one cycle behind IN_SYNC or the root role,
the sync-frame strobe one cycle after a good sync verdict, all four quiet
in reset).

Formal
------

``make formal`` runs SymbiYosys on every ``dv/formal/*.sby`` file and
prints one line per proof with its result, its depth and its run time. A
result other than PASS fails the target. Each proof reads one unit with a
small harness (``dv/formal/<unit>_formal.sv``) that leaves every input free
except for the assumptions listed below, and states each property as an
immediate assertion. Register groups are read through the enable-flop model
of cty_gated_reg, so every proof has one global clock. The same properties
are concurrent assertions in the unit's bound checker, so they also run in
every simulation.

.. list-table::
   :header-rows: 1

   * - proof
     - properties
     - engine
     - depth
     - run time
   * - cty_regs
     - PREADY low in reset and high in every cycle after the first one out
       of reset, so every access phase is answered at once; PSLVERR only in
       an access phase; no command to another unit except from a write
       access without PSLVERR; PRDATA zero outside a read and on an error;
       an error access leaves the configuration unchanged
     - abc pdr
     - unbounded
     - 7 s
   * - cty_regress
     - a point enters the table only with the current epoch, and every valid
       slot holds a point of the current epoch; every point gets at most one
       outcome (fit or drop), and gets it within 3,800 cycles unless a newer
       point or an epoch change replaces it, so a fit leads its apply
       instant by at least 200 cycles
     - smtbmc yices
     - unbounded (k-induction, 4 steps)
     - 3 s
   * - cty_stamp
     - the queue equals a reference queue built from the rules of the
       interface specification: every entry keeps its state, direction and
       tag, a verdict finds exactly one pending entry by its tag, an FCS
       failure frees that entry alone, a ready entry has its stamp written,
       stamps are written only into pending entries, the head is the oldest
       ready entry, and an allocation takes a free entry or else the oldest
       ready one
     - smtbmc yices
     - unbounded (k-induction, 4 steps)
     - 3 s
   * - cty_timebase
     - network time advances by more than zero and at most two ticks in
       every cycle without a step; a step only while unlocked; lock is kept
       until a relock
     - smtbmc bitwuzla
     - unbounded (k-induction, 2 steps)
     - 2 s
   * - cty_flood
     - a relay of a root and sequence is committed at most once, apart from
       retries of that frame after a CCA abort; the relay memory and its
       refusal count equal a model of the rule of the interface
       specification, so the memory is cleared exactly at the fourth
       refusal in a row within one epoch; a point follows a taken sync in
       the next cycle and carries the epoch of that sync and the current
       epoch
     - smtbmc yices
     - unbounded (k-induction, 4 steps)
     - 2 s

The run times are those printed by ``make formal`` on the shared build
machine. The concurrent forms are, in cty_regs_chk, a_pready_reset,
a_pready_after_reset, a_one_response, a_pslverr_access, a_command_write,
a_error_no_command, a_prdata_idle, a_error_reads_zero and
a_error_keeps_config; in cty_regress_chk, stale_write_a, stale_entry_a,
one_outcome_a, outcome_pending_a, outcome_bound_a and fit_margin_a; in
cty_stamp_chk, a_verdict_found, a_pending_kept, a_fcs_fail_frees,
a_ready_kept, a_ready_written, a_head_oldest, a_rx_allocated and
a_tx_allocated; in cty_timebase_chk, a_no_step_locked, a_nt_forward and
a_lock_kept; and in cty_flood_chk, a_one_relay_commit, a_relay_memory,
a_relay_seq_newer, a_refusal_count, a_point_epoch and a_point_take_epoch.

The harnesses assume only what the interface specification guarantees at
the unit's inputs, with these exceptions and reductions:

* cty_regs: the host follows APB3 (an access phase after every setup
  phase and held until PREADY, address and data stable through it) and
  starts an access only after reset. PENABLE is free while PSEL is low, as
  in the access phase of another slave on the same bus. The checker
  asserts the held access as a_access_held.
* cty_regress: cty_regress_alu is cut, so its test results (range checks,
  outlier, signs, worst slot) are free in every cycle. The proof covers
  every path the sequencer can take, but not the values of the rate, the
  target or the apply instant. The apply instant is checked against the
  local time by the checker in simulation. The harness bounds the elapsed
  cycles at each sequencer step by the longest path to that step (2,051
  cycles to the fit), and proves that bound as part of the proof. Points
  and epoch changes may arrive in any cycle.
* cty_stamp: cty_rxparse is included as the source of frame starts and
  verdicts, with cty_crc16 cut so that any FCS result is possible. The TX
  unit is modelled by assumptions: a frame ends only by completion, by an
  accepted cca_abort, or without a tx_start, and completion comes no
  earlier than 14 cycles after the TX time (time field, correction and
  FCS). RX SFDs are assumed never to come in two consecutive cycles. The
  interface specification does not state this, and without it a TX stamp
  can be lost (see the known issues in the README).
* cty_timebase: all inputs are free.
* cty_flood: the TX unit takes every request offered while no frame is in
  flight, as in cty_tsu, and ends every frame once. The configuration is
  stable while the node is enabled. For one root and sequence, chosen
  freely, no copy arrives once the node has timed out or been disabled
  after relaying it, which is what the ROOT_TIMEOUT rule of the interface
  specification guarantees, and the syncs of that root carry sequences
  within 16,384 of it while the node remembers the relay. Without this
  last assumption a root whose sequence advances by more than 32,768
  between copies defeats the relay memory, because serial comparison is
  not transitive.

Every harness also holds the invariants that make its proof inductive (for
example that the stamp queue order is a strict order, or that the relay
memory never falls behind the watched sequence). They are asserted and
proved together with the properties.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
   * - radio.abort_phase
     - CCA abort at each phase of the abort window
   * - radio.frame_kind
     - sync, other header, wrong length, bad FCS, short, truncated
   * - radio.queue_occupancy
     - 0 to 4 entries in use
   * - network.role_transition
     - every role change that the flood rules allow
   * - network.acceptance_row
     - every row of the acceptance table
   * - network.fit_outcome
     - applied, dropped

Each bench prints its coverage at the end of the run.

Coverage
--------

``make coverage`` runs the whole suite with Verilator's line and user
coverage compiled in (``CTY_COVERAGE`` set) and every checker bound, and
then runs ``scripts/coverage.py``. Every bench is built afresh in
``build/coverage``, so a normal test build is never reused. The run also
writes its test results to ``build/coverage/test-results.xml`` and the
pytest status to ``build/coverage/test-status``, and ``.ci/run`` counts the
tests and the known issues from them, so CI runs the suite once. The
script merges the ``coverage.dat`` of every run with ``verilator_coverage``,
keeps the points of the files in ``rtl/cty_tsu.f``, and has
``verilator_coverage --report summary`` count the points of each unit and
of the whole block. The
checkers in ``rtl/chk`` and the testbench are not counted. It also sums the
cover point bins of every bench from ``build/coverage/<bench>/sim/coverage.yml``.
A failing test fails the target after the report is printed. To report on
an existing build again, run ``python3 scripts/coverage.py build/coverage``.

Verilator 5.052 has no separate branch option. ``--coverage-line`` creates
both kinds of point, and the report counts them apart:

.. list-table::
   :header-rows: 1

   * - kind
     - Verilator's points
   * - line
     - each statement block of a process (``block``), each case item,
       default included (``case``), and each arm of an ``else if`` chain
       (``elsif``, and ``if`` and ``else`` for the last test of a chain
       that ends in an ``else``)
   * - branch
     - the taken and the not-taken side of every other ``if``, with or
       without an ``else`` (``if``, ``else``), and both results of a
       conditional operator that drives an assignment (``cond_then``,
       ``cond_else``)

A point is covered when any run hits it at least once. Its count is summed
over every instance, every parameter set and every bench, so a line of
``cty_regress_seq.sv`` reached only by the regression unit bench is
covered. A file belongs to the unit its name starts with
(``cty_timebase_cmp.sv`` counts for timebase), and the files of no unit
(package, reset synchronizer, register group, register file, CRC and top
level) count as shared.

The target fails when the block is under 90% of its line points or under
90% of its branch points, when a cover point in the table above misses a
bin or was never sampled, and when a run left no ``coverage.dat``, a line of
the merged data cannot be parsed or ``verilator_coverage`` fails. The unit
figures are printed but not checked. The script then lists every point that
no run hit, as file, line, column, kind and point name, and
``build/coverage/annotate`` holds the annotated sources, in which a line
starting with ``%`` has no covered point and a line starting with ``~`` has
covered and uncovered points.

Exclusions
~~~~~~~~~~

Only code that no stimulus can reach is excluded, such as the default arm of
a case whose items cover every value. Reachable code that no test reaches
stays in the figures, and a test is written for it. Every exclusion is one
line of ``dv/coverage_exclusions.txt`` with four fields separated by ``|``:

.. list-table::
   :header-rows: 1

   * - field
     - contents
   * - file
     - path from the repository root, for example ``rtl/cty_regs.sv``
   * - line text
     - the whole source line without its indentation
   * - point
     - Verilator's name of the point on that line (``block``, ``case``,
       ``if``, ``else``, ``elsif``, ``cond_then``, ``cond_else``)
   * - reason
     - why no stimulus can reach it

The line text must match exactly one line of the file, so an exclusion
follows its line when code around it moves. An exclusion whose line is gone
or ambiguous, or whose line no longer carries the named point, fails the
target, and so does an excluded point that a run hits. Coverage pragmas
(``coverage_off``) are not used in the RTL, and the target fails on one.

Mutants
-------

``make mutants`` checks that the tests find deliberate faults.
``dv/mutants/mutants.csv`` holds 30 one-line faults in the TSU's RTL and 29
in the TSCH's, drawn as 30 with half of each in control logic. Each block is
drawn on its own seed, so a draw for one leaves the other's rows alone. Each
row gives the line, its old and new text, and the test that must catch the
fault. Every fault is applied to a copy of ``rtl/``
under ``build/mutants`` and run against its own test, so the product RTL is
never changed. A fault is killed when its test fails, and a stop by the
testbench's cycle watchdog counts as a failure. A build error or the
wall-clock limit of 900 s is not a kill.

The table is committed before it is run. A row leaves it only when the
mutated line no longer builds or no longer exists, and later draws only add
rows. After an RTL change, ``mutants.py relocate`` finds each row's line
again by its text. You can run single rows with
``python3 dv/mutants/mutants.py run M31 M32``. ``MUTANT_TEST_JOBS`` sets the
pytest workers of one row and ``MUTANT_WORKERS`` caps the rows run at once.

A fault that no test catches gets a new directed test or a proof that it
cannot change a port. The test column then names the proof:

.. list-table::
   :header-rows: 1

   * - prefix
     - used for
     - method
   * - ``eqy:``
     - combinational logic
     - eqy with the SAT strategy on the smallest unit that contains the line
   * - ``sby:``
     - reset values and other state
     - ``miter -equiv`` of the flattened original and mutated unit, started
       in reset, proved for every depth with abc pdr, or by k-induction with
       the unit's registers exposed as outputs

Note that eqy must not be used for a reset value. It passed a fault that
sets the reset value of ``verdict_q`` in cty_rxparse to one, which the
unit's ports do show, so its result says nothing about reset values. An
undecided proof counts as a survivor. At most two rows can be waived in
``dv/mutants/waived.txt``, each with its reason.

The last ``make mutants`` run, inside ``.ci/run`` on the release RTL,
printed the outcome below. Rows M16 and M29 left the table when the timing
changes of cty_timebase removed their lines, and M38 and M39 (cty_regs)
were drawn after them.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed
     - 25
   * - proved equivalent
     - 3: M12 (eqy on cty_regress_alu), M35 (sby on cty_rxparse) and M34
       (sby on cty_stamp)
   * - waived
     - 2: M06 and M20, both reset values in cty_rxparse
   * - survivors
     - none

M34 sets the reset value of the stamp unit's found flag to one, which the
unit's port does show in the first cycle after reset. Its proof therefore
masks the flag with the sync valid flag, because cty_flood reads it only
under ``sync_in``, which requires valid.

The TSCH rows M40 to M69 were drawn from the committed RTL and first run
on three workers, which took 13 minutes. Four rows that their first tests
missed are now killed by new directed tests: M46 by test_step_during_cca,
M62 by test_ack_past_slot_end, M65 by test_ext_source_acked and M68 by
test_ram_kept_by_register_writes. Row M42 (cty_tsch_sched) left the table
because the area work removed its line, and no row was drawn in its place.
Each row whose line moved was run again after the move, and the table below
counts the 29 rows.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
   * - killed
     - 26
   * - proved equivalent
     - 3: M41 (reset value in cty_tsch_slot), M43 and M59 (cty_tsch_sched
       while the schedule is not live)
   * - survivors
     - none

M52 lets the RAM load its read register in cycles without a read, which no
requester samples. The memory checker's a_rdata_held requires the read data
to hold between reads, as the PDK macro holds A_DOUT, so test_ram_window
fails at the first idle cycle whose address points at another word.

M41, M43 and M59 are proved by k-induction over four steps. abc pdr had not
finished M41 and M59 after six minutes or M43 after ten. Each proof exposes
every register of the flattened design as an output except the mutated one,
so the miter also requires the registers to agree. M41 needs no more,
because ``event_written_q`` is loaded on every clock and read only outside
the idle phase. M43 and M59 are proved on the slot clock and the scheduler
together. The slot clock raises RUNNING only after a pending start, which
clears ``have_q`` and whose setup walk reloads ``hop_q``, and a miter of
cty_tsch_sched alone, which does not model that, fails for M43. M59
compares ``have_q`` only when the schedule was live in the previous cycle.
M43 compares ``hop_q`` except from a stop to the apply of the setup walk,
and asserts in both copies the invariants of the setup walk: no running
slot and no ready flag, change records counted down to zero, and every
record stored before the walk starts. Both also assert that the modulo
source stays in range. The source indexes the change records, and the
induction step would otherwise start from a source past the last record,
whose undefined read lets the two copies ask the divider for different
ASNs.

Model checking
--------------

``make model`` runs the Murphi models with rumur, outside CI, on two
threads (set ``MODEL_THREADS`` to change it). Each run must finish within
five minutes.

The message model (``model/flood_msgs.m``) has three nodes, 3-bit
sequences, two syncs in a run, one frame in flight per receiver, one retry
and HOP_LIMIT 3. Its air keeps the lateness bound of the interface
specification: a node cannot time out while a copy of a sync that it heard
at or before its last accepted sync is still in flight or waits to be sent
at any node. It checks at most one relay per root and sequence at every
node, strictly newer accepted sequences, a total acceptance table, deadlock
freedom and that the network drains. ``make model`` runs it a second time
with copies of the remembered root allowed to arrive however late while
that root is remembered, and with one timeout, which checks the claim that
the relay memory alone protects one root. The model clears the memory at
the second refusal in a row within one epoch instead of the fourth,
because two syncs in a run give at most two refusals in a row, and every
new epoch starts the count again. Its cover point "memory cleared by
refusals" must be hit in the run with late copies. A root that restarts
from reset does not fit the model, since it would need reset and at least
five syncs after the restart, so the four refusals and the relay that
follows them are checked by the flood proof and the bound checker instead.
The pipeline model
(``model/fit_pipeline.m``) follows one node cycle by cycle from point to
applied fit and relay release, and checks that no stale point or fit is
used.

.. list-table::
   :header-rows: 1

   * - run
     - relay memory
     - air
     - states
     - time
     - result
   * - flood_msgs
     - newer only, cleared at two refusals in one epoch
     - lateness bound, any number of timeouts
     - 717,483
     - 54 s
     - pass
   * - flood_msgs_late
     - newer only, cleared at two refusals in one epoch
     - late copies of the remembered root, one timeout
     - 1,165,126
     - 108 s
     - pass
   * - fit_pipeline
     -
     -
     - 64,667
     - 1 s
     - pass
   * - flood_msgs, by hand
     - equality, cleared at two refusals in one epoch
     - late copies of the remembered root, one timeout
     - 274,299
     - 13 s
     - second relay of one root and sequence
   * - flood_msgs, by hand
     - equality, cleared at two refusals in one epoch
     - lateness bound, any number of timeouts
     - 761,026
     - 58 s
     - pass

The two runs by hand set RELAY_MEMORY_NEWER to false. The first fails with
the case that led to the newer-only relay memory: node 1 follows root 0,
relays sequence 1 and then sequence 2, and times out (it is root-eligible,
so it becomes root). A late copy of sequence 1, relayed by node 2, makes it
adopt root 0 again and relay sequence 1 a second time. Node 2, which is not
root-eligible, gives a trace of the same kind through a timeout to
unsynced, and the current model finds such a trace first. The second shows
that the lateness bound alone already excludes that case, so the
newer-only memory is what keeps one root safe when a copy is later than the
bound.

The message model leaves out three syncs in a run (that run passed 16
million states in four minutes without finishing), two frames in flight per
receiver, enable and reset, and the root sync period, stagger and backoff
times, which are free choices. The flood timer can expire up to one unit
before ROOT_TIMEOUT units after the last accepted sync, while the model
takes the timeout as at least ROOT_TIMEOUT. That difference is covered by
the fit delay, because a relay is committed at least 4,003 cycles after
its sync was first heard.

The counterexamples of these models led to the sequence continuation of a
re-elected root, the relay drop on an out-of-sync fit, the relay memory and
its newer-only rule, the timing conditions of the interface specification,
and to the 8-bit point id.

TSCH models
~~~~~~~~~~~

The ACK model (``model/tsch_ack.m``) has one sender and one receiver that
knows it as a neighbor, three payloads, at most eight frames with a 2-bit
DSN (so the run wraps), two descriptors, two retries and one RX buffer.
Any frame or ACK can be lost, the receiver's host frees its buffer and
rewrites the sender's neighbor entry at any time, and the prefetch of a
slot can come before or after the outcome of the slot before it. A resend
after NO_ACK is a new frame with the next DSN, and the sender's host keeps
the DSN rule of the interface specification. The model checks that a frame
reported OK was delivered, that a frame is delivered a second time only
after its record was cleared, that frames are delivered in queue order,
that a delivered frame is never NACKed, that the record names the newest
delivered frame, deadlock freedom, and that the sender drains. It leaves
out CCA failures (a lost frame stands for them), NOT_SENT, backoff, other
neighbors and colliding keys, and reset of the sender.

The pipeline model (``model/tsch_prefetch.m``) follows the TX queue, the
plan and the sequencer cycle by cycle with two descriptors and two
neighbors. In every cycle a host command, the prefetch with its cell, a slot
start, a sequencer event and a schedule change (time step, RUN cleared or
set, sync flag falling or rising) are free choices. It checks that every
locked descriptor has exactly one owner (the plan, the held plan, the
current frame or an owed NOT_SENT) and can always be unlocked, that
outcomes come only for locked descriptors, that no plan is overwritten,
that every host command is taken or refused with DESC_REFUSED, and that a
neighbor has at most its oldest frame locked. It leaves out the broadcast
queue, TSU frames and SYNC cells, the LFSR (a draw gives the largest
window), BE above 1, more than one retry, the pending state before the
first slot, and the walker. A schedule change does not share a cycle with
a host command or an ACK, because it reaches the queue only through later
outcomes.

.. list-table::
   :header-rows: 1

   * - run
     - changed constant
     - states
     - time
     - result
   * - tsch_ack
     -
     - 337,322
     - 4 s
     - pass
   * - tsch_prefetch
     -
     - 104,560
     - 106 s
     - pass
   * - tsch_ack, by hand
     - HOST_DSN_LIMIT false
     - 113,268
     - under 1 s
     - frame reported OK was never delivered
   * - tsch_ack, by hand
     - DUP_TEST_FIRST false
     - 197
     - under 1 s
     - delivered frame NACKed
   * - tsch_ack, by hand
     - LOCK_BLOCKS_NEIGHBOR false
     - 2,370
     - under 1 s
     - delivered frame NACKed
   * - tsch_ack, by hand
     - SYNC_TOUCHES_RECORD true
     - 478
     - under 1 s
     - frame reported OK was never delivered
   * - tsch_prefetch, by hand
     - NOT_SENT_ON_STOP false
     - 154
     - under 1 s
     - invariant "every locked descriptor has exactly one owner" fails
   * - tsch_prefetch, by hand
     - PLAN_AFTER_STOP_TAKEN false
     - 63
     - under 1 s
     - invariant "every locked descriptor has exactly one owner" fails
   * - tsch_prefetch, by hand
     - LOCK_WINS_OVER_FREE false
     - 45
     - under 1 s
     - invariant "every locked descriptor has exactly one owner" fails
   * - tsch_prefetch, by hand
     - NBR_WRITE_WINS false
     - 635
     - under 1 s
     - neighbor write lost

Each run by hand changes one constant back to a rule that was considered
and rejected. Without the host's DSN rule, frames NACKed at every attempt
while the receiver's buffer stays full let the DSN come round to the
record, and the next frame is acknowledged and dropped. Testing the buffer
before the record NACKs the retry of a delivered frame whose ACK was lost.
If a neighbor could offer its next frame while an earlier one is locked,
a prefetch made before the outcome sends the next frame first, and the
retry of the earlier one then misses the record. A sync frame that wrote
the record would make the next data frame a duplicate. In the pipeline, a
plan held or shown in the cycle of a time step must get NOT_SENT, a FREE
in the prefetch cycle must lose to the lock, and a neighbor write must win
over the backoff change of an outcome in the same cycle.

Gate-level tests
----------------

``make gatesim`` checks the synthesized netlist of the whole block in
Icarus Verilog. It synthesizes cty_tsu with ``syn/run.sh synth cty_tsu``
into ``build/gatesim/syn`` and tests the netlist ``1_2_yosys.v`` that
the flow writes. To check another netlist, such as the routed
``6_final.v`` of a ``make pnr`` run, you name it and no synthesis is run::

   make gatesim NETLIST=<layout build>/cty_tsu/results/ihp-sg13g2/cty_tsu/base/6_final.v

The netlist is compiled with the library cell models
(``sg13g2_stdcell.v`` and ``sg13g2_udp.v`` under ``PDK_ROOT``) and
``-gno-specify``, so every cell has zero delay and no timing check runs.
Every flop starts at X. The tests are cocotb tests in
``dv/gates/gate_cases.py``, and each runs in its own simulator process.
They drive and sample the ports of cty_tsu alone, because the netlist keeps
no internal signal. A missing netlist, a failed synthesis or a failed
compile fails the target. It prints one line per test with PASS or FAIL
and its run time, then ``N passed, N failed``, and exits nonzero on any
failure.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_reset_from_x
     - rst_n is held low for 9 clock edges, with every input at 0
       (``radio_tsu_tx_ready`` at 1). From the first cycle with
       rst_n high, ``pready``, ``pslverr``, ``tsu_host_irq``,
       ``tsu_radio_tx_valid`` and ``tsu_pin_pulse`` must be 0 or 1 in every
       cycle. After 300 idle cycles every register is read once. A data
       output (``prdata``, ``tsu_radio_tx_data``) or a register bit at X is
       reported by name and does not fail the test.
   * - test_follower_relay
     - A node (NODE_ID 0x40, not root-eligible) is configured over APB and
       receives two sync frames (sequences 7 and 8, hop 0) of a root with
       ID 0x05, 5,120 ticks apart. The frames are built with ``dv/model``
       and driven on the RX ports back to back after the SFD strobe. The
       root's time fields follow a line through the RX stamps of the
       frames with a rate 30 ppm above the node's clock. After each fit the
       test checks STATUS (role, root, hop, points, lock), the exact
       IRQ_STATUS bits, and the network time against the root's line.
       It then takes the one relayed frame with ``radio_tsu_tx_ready``
       high and tx_start in the cycle after the first byte, and checks its
       bytes against the model (template, sequence 8, hop 1, correction
       and FCS), with its time field within 15 ns of the root's time at
       the TX SFD plus HOP_COMP. Last it checks lock and in-sync status,
       TX_DONE on ``tsu_host_irq``, LAST_HOP, LAST_CORR, RATE, and the two
       RX stamps and the TX stamp in the queue. The control outputs are
       checked for X in every cycle as above.

The 15 ns limit is the single-hop accuracy target. RATE must lie within
30 ppm × 2 × 128 / 5,120 (1.5 ppm) of the root's rate, because the fit
takes x in units of 128 ticks. The settings are constants at the top of
``dv/gates/gate_cases.py``: SYNC_PERIOD 20 units, ROOT_TIMEOUT 64 units,
BACKOFF_UNIT 8 with BACKOFF_EXP 2, TX latency 200, RX latency 130 and
HOP_COMP 77 (1/64 tick). The run takes about 9,500 cycles.

Run the same tests on the RTL first, because a failure that also shows
there is a fault of the testbench::

   python3 scripts/gatesim.py --rtl

This builds cty_tsu with its bound checkers in Verilator through
``dv/tb/runner.py``, in ``build/gatesim/rtl``. Verilator has no X, so the
X checks pass there trivially.

The target is not part of CI, because it needs the OpenROAD flow and the
PDK. It checks function and reset at zero delay. It does not check timing
(no SDF is read), and it runs no assertion and collects no coverage. The
physical cells that the flow places (``sg13g2_fill_1``, ``sg13g2_fill_2``,
``sg13g2_decap_4``, ``sg13g2_decap_8``, ``sg13g2_antennanp``, the tie
cells) all have models in the library, and the platform has no tap cell,
so a routed netlist needs no stub. Note that after clock-tree synthesis the
clock reaches the flops through buffer trees of different depth. At zero
delay a flop at a deep leaf could then take the new value of a flop that
was clocked a few delta cycles earlier, so a failure that shows only after
clock-tree synthesis must be checked for such a race before it is taken as
a design fault. The netlist after clock-tree synthesis below showed none.

.. list-table::
   :header-rows: 1

   * - netlist
     - test
     - result
   * - ``1_2_yosys.v`` of the release RTL, 17,566 cells
     - test_reset_from_x
     - pass, no X on any output or register
   * - ``1_2_yosys.v`` of the release RTL, 17,566 cells
     - test_follower_relay
     - pass, relayed time 0.026 ns from the root, RATE 30.518 ppm
   * - ``4_cts.v`` of the release RTL, after clock-tree synthesis
     - test_reset_from_x
     - pass, no X on any output or register
   * - ``4_cts.v`` of the release RTL, after clock-tree synthesis
     - test_follower_relay
     - pass, same relayed time and RATE as above
   * - RTL in Verilator
     - both
     - pass

Most of a ``make gatesim`` run is synthesis. The netlist ``4_cts.v`` was
written with OpenROAD's ``write_verilog`` from ``4_cts.odb`` of the
``make pnr`` run of the release RTL while it was still routing. Besides
the synthesized logic it holds 885 ``sg13g2_buf_16`` cells, most of them
the clock tree, and 571 hold delay cells (``sg13g2_dlygate4sd3_1``), and it
was run with ``NETLIST`` set to it. The routed netlist
``6_final.v`` has not been tested, because no ``make pnr`` run has
finished on this RTL.

Clarity-TSCH
------------

Most tests of the TSCH scheduler run on a harness of its own, without the
TSU. ``dv/tb/cty_tsch_tb_top.sv`` holds two cty_tsch instances with every
checker of ``rtl/chk/cty_tsch_chk.f`` bound, and models the TSU's time port
in SystemVerilog. Network time is the simulation time in whole ticks of
12.5 ns plus an offset for each node, sampled at the node's own clock edge,
so every node sees the same time as TSU-synced nodes do. A change of the
offset is a step, with its strobe in the cycle of the first stepped value,
and the test drives the sync flag and the sync-frame strobe. Each node runs
on its own cocotb clock, up to 200 ppm off. The Python environment
(``dv/tb/tsch_env.py`` and ``dv/tb/tsch_radio.py``) gives every node an APB
host, a radio that keeps the TX contract of the interface specification and
counts its lead on the node's clock, an RX driver, the TSU's TX port, and
an air model with channels, loss, corruption and CCA busy. The host can
put an APB access phase or a step strobe in a given cycle, and a frame can
be delivered whatever rx_on, as by a radio that is still receiving.
Expected values come from ``dv/model/tsch``, which is written from the
interface specification. At its end every top-level test fails on any contract error
that the radio model saw (rx_on and valid high together, the channel or
tx_cca changing under valid, valid falling inside a frame or staying high
after its end) and on any output high in reset.

Most tests use the template of the integration guide at US_TICKS 1 and
BYTE_TICKS 8, which gives slots of 10,000 ticks, and start their schedules
directly on the shared network time. On that harness only the scan join
starts from an unlocked node.

.. list-table::
   :header-rows: 1

   * - bench
     - top
     - what it drives
   * - ``dv/test_tsch.py``, ``dv/test_tsch_queue.py``,
       ``dv/test_tsch_sched.py``
     - ``dv/tb/cty_tsch_tb_top.sv``, two nodes
     - as above
   * - ``dv/unit/tsch_rx/test_tsch_rx.py``
     - ``cty_tsch_rx_tb`` around cty_tsch_rx
     - RX bytes, a neighbor table that answers the duplicate test, buffer
       releases and a RAM that grants every request. Every cycle of events
       and RAM writes is compared with a model of the unit's cycle rules.
   * - ``dv/unit/tsch_sched/test_tsch_sched_unit.py``
     - ``cty_tsch_sched_tb`` around cty_tsch_sched and cty_tsch_slot
     - network time that advances by 0 to 2 ticks a cycle, a RAM whose
       grant stalls at random, queue offers and schedule commands. Every
       prefetch cell, countdown, slot start and error is compared with a
       model of the walker and the cell rules.
   * - ``dv/unit/tsch_txq/test_tsch_txq.py``
     - ``cty_tsch_txq_tb`` around cty_tsch_txq
     - host commands, prefetch cells, outcomes, TSU offers and the duplicate
       interface. The whole state is compared with a model in every cycle.
   * - ``dv/model/test_tsch_model.py``
     - none
     - self-checks of the reference model
   * - ``dv/test_net_tsch.py``
     - ``dv/tb/cty_net_tb_top.sv``, one cty_tsu and one cty_tsch per node
     - hosts that found or join the network as the integration guide
       describes, with the air model between the nodes

Top-level tests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_tsch[test_reset_first_cycle]
     - outputs low in reset, then a register read, a register write and a
       RAM window write in the first cycle after reset, and a TSU frame
       held across reset refused in that cycle
   * - test_tsch_random_init[2], test_tsch_random_init[3],
       test_tsch_random_init[4], test_tsch_random_init[5]
     - test_tsch[test_reset_first_cycle] from four other random initial
       states
   * - test_tsch[test_register_resets_and_access]
     - every reset value, PSLVERR on unlisted addresses, read-back of every
       plain register with its field widths, read-only registers, a
       neighbor write, and a refused QUEUE raising DESC_REFUSED
   * - test_tsch[test_ram_window]
     - all 512 words written and read in random order, unaligned addresses,
       and the write and read waits of the RAM window
   * - test_tsch[test_shared_bus_other_slave]
     - 400 register and RAM window accesses, each after zero to three
       transfers to another slave on the same bus (psel low, penable high
       for one to three cycles, random address, direction and data): every
       register and RAM word as written or at reset, and prdata and pslverr
       zero in the other slave's access phases
   * - test_tsch[test_run_refused_without_sync]
     - RUN with the sync flag low gives RUN_REFUSED, CTRL.RUN back at 0,
       and nothing at START_TIME
   * - test_tsch[test_start_late_boundary]
     - START_TIME at START_LEAD − 1 ahead gives START_LATE, at START_LEAD
       the start is pending and STARTED follows
   * - test_tsch[test_schedule_slot_starts]
     - rx_on rising and falling in the model's cycles of seven RX cells, on
       the model's channels, and the ASN registers
   * - test_tsch[test_rx_cell_delivers]
     - a frame in an RX cell delivered with its bytes and metadata (ASN,
       channel, slotframe, SFD time)
   * - test_tsch[test_tx_cell_sends]
     - a broadcast from a TX cell with its SFD within 1 us of slot start +
       TS_TX_OFFSET at ±200 ppm, its bytes, DONE and its delivery
   * - test_tsch_queue[test_unicast_ack_timing]
     - frames with AR both ways at +200 and −200 ppm: TX and ACK SFD within
       1 us, the Enhanced ACK bytes, TIME_CORRECTION, and the delivery
       metadata
   * - test_tsch_queue[test_unicast_long_lead]
     - the same with a radio lead of 38,400 ticks and US_TICKS 40
   * - test_tsch_queue[test_no_ar_and_broadcast]
     - a unicast frame without AR on a dedicated cell and a broadcast on a
       shared cell end SENT with no ACK window and no ACK
   * - test_tsch_queue[test_ack_lost_retries]
     - every ACK lost on a dedicated cell: MAX_RETRIES + 1 attempts, NO_ACK,
       backoff unchanged, one delivery
   * - test_tsch_queue[test_nack_rx_overflow]
     - a receiver with all seven buffers full NACKs and raises RX_OVERFLOW,
       then delivers the retry once the host releases a buffer
   * - test_tsch_queue[test_cca_busy_shared]
     - CCA busy at every attempt on a shared cell: BE, window and status
       against the model in every slot, then CCA_FAIL
   * - test_tsch_queue[test_cca_abort_with_start]
     - tx_start and cca_abort in one cycle on a shared cell with CCA_EN:
       the abort wins with CCA_BUSY (BE, window and status against the
       model in every slot), and the retry is sent and ends DONE with
       RETRIES 1
   * - test_tsch_queue[test_csma_two_neighbors]
     - TSCH CSMA-CA with four frames to two neighbors on one shared cell,
       every attempt, BE and window against the model
   * - test_tsch_queue[test_duplicate_rules]
     - a TSU sync frame and a broadcast carrying the next data frame's DSN
       leave the record alone, a repeat is a duplicate until the entry is
       rewritten, DSN 254, 255, 0 and 0 again
   * - test_tsch_queue[test_duplicate_ack_lost_full]
     - the ACK of a frame that took the last buffer is lost, and the retry
       is acknowledged from the record without NACK or RX_OVERFLOW
   * - test_tsch_queue[test_secured_frame_acked]
     - a secured frame with AR gets the unsecured Enhanced ACK and is
       delivered
   * - test_tsch_queue[test_ack_with_frame_after]
     - a frame with AR in an RX cell, followed by a broadcast whose SFD
       comes 1 to 24 cycles after its last byte: the cell's frame gets its
       Enhanced ACK in the cycle of its own nominal end with its own DSN,
       source and time correction and is delivered once, and the broadcast
       is delivered or raises RX_OVERFLOW by the buffer writer's busy time
   * - test_tsch_queue[test_ack_kept_unicast_overflow]
     - a delivered frame with AR in an RX cell, followed by a unicast frame
       with AR from another known sender, with another DSN, length and SFD
       time, whose SFD comes 1 to 4 cycles after the cell frame's last
       byte: the cell's frame gets its Enhanced ACK in the cycle of its own
       instant with its own DSN, destination, NACK clear and time
       correction, and the follower, which finds the buffer writer busy,
       gets no ACK on air, is decided with NACK, raises RX_OVERFLOW and
       leaves its sender's record invalid
   * - test_tsch_queue[test_ack_kept_unicast_delivered]
     - the same follower 1 to 4 cycles after a duplicate of the cell's
       frame, and 20 cycles after a delivered one: the cell's frame keeps
       its Enhanced ACK, and the follower gets no ACK on air and is
       delivered with ACK set in its metadata and its sender's record
       written wherever the buffer writer is free at its PHR
   * - test_tsch_queue[test_ack_wait_frames_around]
     - an ACK wait with a broadcast whose SFD strobe comes 6 cycles before
       rx_on rises and whose last byte comes 21 cycles after it, and with
       an ACK with NACK set or a broadcast whose SFD strobe comes in the
       cycle after the ACK's last byte: ACK_OK with the ACK's time
       correction in cycle E + 3 of the ACK (TX_DONE on the interrupt line
       one cycle later), rx_on low from then, and the broadcasts delivered
   * - test_tsch_queue[test_ack_wait_open_edge]
     - a broadcast whose SFD strobe comes from 3 cycles before to 1 cycle
       after the rise of rx_on for an ACK window: a strobe with rx_on low
       two cycles later is not taken and the ACK that follows gives ACK_OK,
       and a strobe with rx_on high two cycles later ends the wait with
       NO_ACK in cycle E + 3 of the broadcast
   * - test_tsch_queue[test_rx_cell_frame_window_edges]
     - a frame with AR whose SFD strobe comes from 3 cycles before to 3
       cycles after the rise and the fall of rx_on in an RX cell: it is the
       cell's frame, with its Enhanced ACK and rx_on kept high to E + 3,
       only when rx_on is high two cycles after its strobe,
       and it is delivered with ACK set in its metadata in every case
   * - test_tsch_queue[test_not_sent_paths]
     - a frame locked by the prefetch, then a stop, a step or a sync loss:
       NOT_SENT, both descriptors QUEUED, the right interrupt, and both
       frames sent in queue order after the restart
   * - test_tsch_queue[test_slot_cut_not_sent]
     - a frame held on air past its slot end gets NO_ACK with SLOT_CUT, the
       plan of the overrun slot gets NOT_SENT, the retry is a duplicate
   * - test_tsch_queue[test_prefetch_host_commands]
     - QUEUE and FREE reaching the queue in P − 1 and P, and a FREE of
       another descriptor in P
   * - test_tsch_queue[test_prefetch_neighbor_write]
     - a neighbor write in P − 1 and in P on a shared cell, against the
       model's BE, window and attempts
   * - test_tsch_queue[test_prefetch_tsu_offer]
     - a TSU offer in P − 1 is granted for the next slot, one in P for the
       slot after
   * - test_tsch_queue[test_tsu_frames_repeated]
     - five TSU frames in a row, each granted in the next SYNC TX cell with
       its bytes intact
   * - test_tsch_queue[test_rx_back_to_back_host_wait]
     - seven 127-byte frames at one byte per cycle while the host reads the
       RAM window back to back: no wrong word, every wait 1 to 4 cycles,
       every frame delivered
   * - test_tsch_queue[test_tx_backpressure]
     - maximum frames sent with tx_ready low in random bursts, each sent
       and acknowledged in its slot
   * - test_tsch_queue[test_fcs_failure]
     - a corrupted frame is dropped with RX_DROP and no ACK, and its retry
       is delivered
   * - test_tsch_queue[test_random_lossy_traffic]
     - 24 random frames over a dedicated and a shared cell with loss both
       ways: every slot, status word, backoff and delivery against the model
   * - test_tsch_queue_random[2], test_tsch_queue_random[3]
     - test_tsch_queue[test_random_lossy_traffic] with two other seeds
   * - test_tsch_sched[test_cells_hop_len_1],
       test_tsch_sched[test_cells_hop_len_3],
       test_tsch_sched[test_cells_hop_len_16]
     - two slotframes of random links and random frames at L = 1, 3 and
       16: every rx_on window, TX attempt and channel against the model
   * - test_tsch_sched[test_start_index_and_range_errors]
     - a start in the middle of a list, start indices too low, too high and
       above the count, and every range error of a link, each with
       SCHED_ERROR in the model's slot and the other slotframe running on
   * - test_tsch_sched[test_size_zero_at_start]
     - SF1_SIZE 0 with SF1_CTRL.ENABLE set beside a valid slotframe 0:
       SCHED_ERROR within 512 cycles of the start command, SF_ACTIVE 0b01
       with SF1_CTRL.ENABLE still set, and slotframe 0's rx_on windows
       against the model for eight slots
   * - test_tsch_sched[test_changes_while_running]
     - an enable, a resize and an L change while running, against a node
       started with the new values
   * - test_tsch_sched[test_bank_swap_and_active_write]
     - a swap at the next counter 0, and a write of the active bank used
       from the next walk
   * - test_tsch_sched[test_walk_error_drops_resize],
       test_tsch_sched[test_walk_error_drops_resize_disabled]
     - links, count and a resize written in one slot so that the next walk
       fails on the old SIZE: the slotframe stays stopped, also after a
       write of ENABLE 0, until ENABLE 1 is written, and then runs at the
       new SIZE against the model
   * - test_tsch_sched[test_walk_error_meets_ctrl_write],
       test_tsch_sched[test_walk_error_meets_size_write]
     - a link broken in slot A so that the walk for A + 1 fails, with
       SF0_CTRL (ENABLE and SWAP, as a read-modify-write gives) or SF0_SIZE
       reaching the scheduler from the cycle before the error to two cycles
       after it, the error cycle taken from a first run without the write:
       one SCHED_ERROR, SF_ACTIVE in every slot, one bank change per SWAP,
       and the cells against the model with slotframe 0 stopped until an
       enable at slot B, or back from A + 2 after an SF0_CTRL write whose
       access phase follows the error
   * - test_tsch_sched[test_steps_and_late_slots]
     - a step while pending and while running, START_LEAD − 1 and
       START_LEAD, and slots whose successor has begun
   * - test_tsch_sched[test_start_after_time_loss]
     - a start command in each of the four cycles after a step that stops
       a running schedule: the RUN bit lost to the block's clear, then
       START_LATE with CTRL.RUN back at 0 and nothing started later, and a
       normal start when the step puts START_TIME ahead
   * - test_tsch_sched[test_start_after_stop_or_cancel]
     - the same around a start cancelled by a step or a stop, and around
       a stop at a slot end, where a command written before the slot clock
       stops or in its last cycle is refused with RUN_REFUSED
   * - test_tsch_sched[test_restart_after_stop_in_setup],
       test_tsch_sched[test_restart_after_step_in_setup]
     - a pending start cancelled by a stop or a step 1 (a stop 2), 40, 200
       and 511 cycles after its command, and 24 cycles later a start with
       another START_ASN and start indices, at a lead of START_LEAD and of
       4,000 ticks: PENDING with the new ASN, the frame of the first slot
       LOCKED within 514 cycles of the command or in the prefetch cycle,
       four slots against the model, and STARTED and TX_DONE only
   * - test_tsch_sched[test_run_cleared_each_phase]
     - RUN cleared before the prefetch, between it and the slot start,
       during TX and in the ACK window: the slot completes, the next plan
       gets NOT_SENT
   * - test_tsch_sched[test_sync_low_while_running]
     - with the sender's flag low nothing is sent and RX still listens, and
       with the receiver's flag low the frame is delivered once without an
       ACK and its retry is acknowledged from the record
   * - test_tsch_sched[test_scan_and_join]
     - scan delivery without ACK, RUN refused before lock, and a join from a
       beacon received after the lock, checked by a frame in the joined cell
   * - test_tsch_sched[test_tsu_frames_refused]
     - TSU frames refused at once while stopped and while scanning, and
       after SYNC_HOLD_MAX slots with no SYNC TX link
   * - test_tsch_sched[test_tsu_frames_granted]
     - TSU frames granted in SYNC TX cells after their windows, ahead of a
       waiting host broadcast
   * - test_tsch_sched[test_tsu_flood_after_restart]
     - a TSU frame granted, one refused after a stop, and one granted after
       the restart
   * - test_tsch_sched[test_reset_mid_traffic]
     - reset during the node's own frame, its ACK and a TSU frame, a read
       in the first cycle after each, and traffic resuming
   * - test_tsch_sched_reset_random_init[21],
       test_tsch_sched_reset_random_init[22],
       test_tsch_sched_reset_random_init[23]
     - test_tsch_sched[test_reset_mid_traffic] from three other random
       initial states
   * - test_tsch_sched[test_default_template_tx_instant]
     - three slots at the default template with US_TICKS 8: TX SFD within
       1 us at ±180 ppm, and the hopping channels

Tests with the TSU
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_net_tsch[test_cold_start_chain]
     - a four-node chain whose founder floods through SYNC cells while every
       other node scans, locks and joins once: roles, hops, one STARTED
       each, beacons in the receiver's own slot, TSU frames from every node
   * - test_net_tsch[test_sync_accuracy]
     - a five-node chain joined by scan: single-hop mean error under 15 ns
       and hop-four error under 60 ns with syncs in SYNC cells
   * - test_net_tsch[test_unicast_forwarding]
     - frames forwarded hop by hop over dedicated cells with loss and
       corruption, every hop against the queue model, and every time
       correction within 1 us
   * - test_net_tsch[test_shared_cell_contention]
     - two hidden leaves sending to the root in one shared cell with random
       CCA busy

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_tsch_rx[header_variants]
     - every addressing mode, PAN ID compression and frame version
   * - test_tsch_rx[address_filter]
     - own, broadcast and foreign PAN IDs and addresses, beacons, ACKs,
       reserved types, modes and versions, FCS failures and short frames
   * - test_tsch_rx[promiscuous_and_scan]
     - PROMISCUOUS keeps every good frame, scan mode delivers with no ACK
   * - test_tsch_rx[enhanced_ack]
     - DSN, NACK and time correction of received Enhanced ACKs, other IEs
       before the Time Correction IE, and secured ACKs
   * - test_tsch_rx[duplicate_record]
     - record written on delivery, repeats ACKed and not delivered, short
       and extended keys, rewrite, DSN 255 to 0, sync frames
   * - test_tsch_rx[neighbor_write_in_decision]
     - a write of the sender's entry in each cycle from two before to three
       after the decision
   * - test_tsch_rx[buffers_full]
     - seven buffers filled in order, the eighth frame NACKed, and
       releases before and during a frame
   * - test_tsch_rx[truncation_and_spacing]
     - frames cut by an SFD, short PHRs, and PHRs closer than the busy
       writer allows
   * - test_tsch_rx[sync_frame_report]
     - a frame that the TSU reports as its sync frame is not delivered and
       raises nothing
   * - test_tsch_rx[random_traffic]
     - 150 random frames with random pacing, truncation and releases
   * - test_tsch_rx[reset_mid_frame]
     - reset in a frame and a buffer write, then a frame in the first
       cycles after it
   * - test_tsch_sched_unit[test_walk_basic]
     - two slotframes with shared offsets, random offers, RAM stalls and
       time advance, and the setup within its limit
   * - test_tsch_sched_unit[test_walk_timing]
     - the first walk read 192 cycles after the slot start, reads at least
       four cycles apart
   * - test_tsch_sched_unit[test_prefetch_cycle]
     - the prefetch in c + 1, withdrawn by a stop in c and a step in P, kept
       by a stop in P
   * - test_tsch_sched_unit[test_start_index_middle]
     - a start at counter 50 of 101 with links at 0, 10, 40 and 70
   * - test_tsch_sched_unit[test_start_index_wrong]
     - a wrong index stops its own slotframe only
   * - test_tsch_sched_unit[test_start_index_ends]
     - index 0, the count up to 32, an index above the count, an empty bank
   * - test_tsch_sched_unit[test_range_errors]
     - an offset at SIZE, a channel offset at L, neighbor 9, an unsorted
       list and a third link on one offset
   * - test_tsch_sched_unit[test_priority]
     - TX with a frame over RX, slotframe 0 over 1, the TSU frame on SYNC
       TX links
   * - test_tsch_sched_unit[test_countdown_candidates]
     - every shared TX candidate asks for its countdown, whichever cell is
       chosen
   * - test_tsch_sched_unit[test_bank_swap]
     - a swap at the walk for counter 0, with the new bank's count
   * - test_tsch_sched_unit[test_change_running]
     - an enable, a resize, an L change in a slot start cycle, and a
       disable, each at slot A + 2
   * - test_tsch_sched_unit[test_error_drops_change]
     - a walk error with a resize pending, then ENABLE 0 and ENABLE 1 writes
   * - test_tsch_sched_unit[test_random_schedules]
     - random lists, sizes and starts
   * - test_tsch_sched_unit[test_start_and_stop]
     - START_LEAD − 1 and START_LEAD, a step while pending, a refusal with
       the sync flag low, SYNC_LOST, and a stop at the slot end
   * - test_tsch_sched_unit[test_start_after_stop]
     - start commands one cycle after a step or a stop at a slot end are
       refused, and two cycles after a step, a stop at a slot end or a
       cancelled start they are checked against START_TIME
   * - test_tsch_sched_unit[test_instants]
     - the value and fire cycle of 40 random instants of the sequencer's
       instant service
   * - test_tsch_txq[test_reset_state]
     - reset values, a TSU offer and a QUEUE in the first cycle after reset
   * - test_tsch_txq[test_queue_commands]
     - QUEUE field checks (ASN_OFFSET 1 and 2 refused), FREE in every
       state, the read-back fields
   * - test_tsch_txq[test_queue_order]
     - frames to one neighbor in QUEUE order, a LOCKED head hiding its
       queue when the next prefetch comes before the outcome
   * - test_tsch_txq[test_oldest_eligible_head]
     - a link to any neighbor takes the oldest eligible head, a shared link
       only heads with window 0
   * - test_tsch_txq[test_retries_and_results]
     - retry counts, NO_ACK and CCA_FAIL after MAX_RETRIES, saturation at
       15, the correction of ACK_OK
   * - test_tsch_txq[test_shared_backoff]
     - BE and window after failures on shared cells with the LFSR draws,
       dedicated cells, exponents above 7 and MAX_BE below BE
   * - test_tsch_txq[test_countdown]
     - shared TX cells count down the windows of the queues they serve, a
       queue whose only frame is LOCKED does not count
   * - test_tsch_txq[test_countdown_candidates]
     - the countdown follows every shared TX candidate, not the chosen cell
   * - test_tsch_txq[test_requests_that_meet]
     - the same-cycle rows of "Requests that meet" in the interface
       specification that reach the queue
   * - test_tsch_txq[test_duplicate_test]
     - known sender by key, the lowest index, DSN equality, the wrap from
       255 to 0, and a write clearing the record
   * - test_tsch_txq[test_tsu_frames]
     - TSU offer, window, grant, hold count and every refusal
   * - test_tsch_txq[test_lfsr_seed]
     - LFSR_SEED loads the LFSR, 0 loads 0xACE1, a seed write meets an
       outcome draw and a TSU offer
   * - test_tsch_txq[test_tsu_window_candidates]
     - the TSU window counts slots with a SYNC TX candidate, a grant needs a
       SYNC TX cell
   * - test_tsch_txq[test_random_traffic]
     - 30,000 cycles of random traffic, which must reach locks, refusals,
       countdowns, draws, retry limits, grants and each kind of TSU refusal
   * - test_tsch_txq[test_reset_mid_traffic]
     - random traffic with a reset every 1,500 cycles and an access right
       after each

Model self-checks
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - test_header_agrees_with_the_specification
     - offsets, reset values, interrupt bits and START_LEAD of
       ``include/cty_tsch_regs.h`` against the model's register map
   * - test_register_space
     - listed and unlisted addresses, the CSMA reset value
   * - test_lfsr_first_draw, test_lfsr_period
     - the first draw gives 0xE270, the period is 65,535
   * - test_pan_presence_version2_table
     - the PAN ID table of frame version 2
   * - test_header_round_trip
     - a built header parses back to its fields
   * - test_filter_and_ack_need
     - filter and ACK need for unicast, broadcast, foreign, extended and
       unnamed destinations, ACK frames, short frames and FCS failures
   * - test_enhanced_ack_layout
     - the Enhanced ACK bytes with short and extended destinations
   * - test_time_correction_rounding
     - rounding toward zero, saturation and the wrap of 48-bit time
   * - test_host_frame_asn_insertion
     - ASN bytes and FCS of a host frame with ASN_OFFSET
   * - test_instants_and_reached
     - slot starts across the 48-bit wrap, the reached test, and the host
       constraints of the default and short templates
   * - test_start_in_the_middle_of_a_list
     - the walker of a start at counter 50 of 101, and a wrong index
   * - test_walker_errors
     - each walk error of a link and a SIZE of 0
   * - test_schedule_channels_and_priority
     - candidates, channels and cell choice of two slotframes
   * - test_retries_and_backoff
     - retries and backoff on shared and dedicated cells
   * - test_queue_order_and_commands
     - queue order, command checks and outcomes
   * - test_tsu_frame_window_and_hold, test_tsu_frame_wins_a_sync_cell
     - TSU window, hold count and refusal, and a TSU frame ahead of a host
       frame in a SYNC cell
   * - test_rx_buffers_and_duplicates
     - buffers, the duplicate test ahead of the buffer test, and a rewrite
   * - test_beacons_never_touch_the_record
     - a beacon is delivered without touching the record
   * - test_random_filter_against_parser
     - 300 random headers, every frame that needs an ACK is kept and has
       AR and a source

Assertions
~~~~~~~~~~

The checkers of ``rtl/chk/cty_tsch_chk.f`` are bound in the TSCH harness
and the network harness, and each unit bench binds its own. Every property
is disabled in reset except those that check the outputs in reset.

cty_tsch_mem:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_grant_reset
     - no grant in reset
   * - a_grant_one
     - at most one grant in a cycle
   * - a_grant_rx, a_grant_tx, a_grant_sched, a_grant_regs
     - each requester granted exactly when it requests and no requester
       ahead of it in the order RX, TX, scheduler, host does
   * - a_ram_granted
     - the RAM is accessed exactly for a grant
   * - a_tx_held, a_sched_held, a_regs_held
     - a waiting request held unchanged until it is granted
   * - a_rx_spacing, a_tx_spacing, a_sched_spacing
     - no request in the three cycles after a grant
   * - a_regs_wait
     - a host request granted within four cycles
   * - a_read_data
     - a read returns the last word written to its address
   * - a_rdata_held
     - the read data changes only in the cycle after a read

cty_tsch_regs:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_access_after_setup, a_setup_then_access, a_access_held,
       a_access_stable
     - the host follows APB3 (these check the testbench)
   * - a_pready_reset, a_request_reset, a_irq_reset
     - pready, the RAM request and the interrupt low in reset
   * - a_register_ready
     - a register access answered without wait states
   * - a_ram_wait
     - pready low for at most four cycles of a RAM window access
   * - a_request_access, a_request_bus, a_request_once
     - a RAM request only for the access on the bus, with its address and
       data, and once
   * - a_ram_write_done, a_ram_read_done
     - a RAM write ends with its grant, a read with the RAM's data
   * - a_pslverr_access, a_pslverr_ram
     - PSLVERR only at the end of an access and never for the RAM window
   * - a_prdata_idle, a_error_reads_zero
     - PRDATA zero outside a read and on an error
   * - a_command_write, a_command_one_cycle
     - a command only in the cycle after a register write, for one cycle
   * - a_run_stop, a_run_cleared, a_stop_running
     - never start and stop together, start only while CTRL.RUN reads 0,
       stop only while running or pending
   * - a_queue_free
     - never QUEUE and FREE together
   * - a_irq_status
     - the interrupt equals the OR of status and enable
   * - a_event_sets_status
     - every event sets its status bit
   * - a_status_clear, a_status_hold
     - a W1C clears only the written bits without an event, and bits are
       held otherwise

cty_tsch_rx:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_reset_quiet, a_reset_free
     - no request, event or strobe in reset, and every buffer free
   * - a_sfd_spacing
     - no SFD in two consecutive cycles, as the radio contract gives
   * - a_ram_write, a_ram_area
     - writes only, granted in their cycle, within the RX buffers and
       metadata
   * - a_ram_gap_1, a_ram_gap_2, a_ram_gap_3
     - three idle cycles after every request
   * - a_end_after_sfd, a_sfd_after_end
     - every frame end follows an SFD, and no SFD opens a second frame
   * - a_ack_needed_end, a_ack_frame_end, a_nack_needed, a_good_end
     - the ACK fields only at the end of a good frame, NACK only when an
       ACK is needed
   * - a_corr_empty
     - the correction field of the RX event always zero
   * - a_query_pair
     - at most two duplicate queries per frame
   * - a_record_query, a_record_not_duplicate
     - a record only for a known sender that is not a duplicate, never for
       a TSU sync frame
   * - a_ready_fills, a_fill_ready
     - RX_READY exactly when one buffer fills
   * - a_release_frees
     - a buffer freed only by its release
   * - a_drop_overflow
     - never RX_DROP and RX_OVERFLOW for one frame

cty_tsch_sched:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_reset_quiet
     - no read, modulo request, ready, cell or error in reset
   * - a_read_hold, a_read_space, a_read_links
     - a link read held until granted, reads four cycles apart, reads of
       the link area only
   * - a_mod_single
     - one modulo request at a time, only while the schedule is live
   * - a_cell_prefetch, a_countdown_prefetch, a_sync_candidate_prefetch
     - a cell, countdowns and the SYNC candidate flag only in a prefetch
       cycle
   * - a_sync_candidate_chosen
     - a chosen SYNC TX cell is a SYNC candidate
   * - a_countdown_chosen
     - a chosen shared TX cell counts down the queues it serves
   * - a_prefetch_ready, a_ready_stop
     - a prefetch only when ready, and nothing ready or active after a stop
   * - a_error_running, a_error_stops, a_error_held
     - SCHED_ERROR only for an active slotframe, which it stops until a
       write of ENABLE 1 or a stop of the schedule, whatever change was
       pending
   * - a_counter_range, a_pointer_range, a_candidates
     - the counter below a nonzero SIZE, the pointer at most 32, at most
       the allowed candidates

cty_tsch_slot:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_reset_events
     - no slot start, prefetch, fire or modulo result in reset, neither
       running nor pending
   * - a_mode_exclusive, a_events_live, a_events_apart
     - never running and pending together, events only while live, no slot
       start with a prefetch or a stop
   * - a_lost_stops, a_stopped, a_step_stops
     - TIME_LOST stops the schedule, a stop ends running and pending, a step
       while live is a time loss with no slot start or prefetch
   * - a_start_reached, a_start_time, a_start_next
     - a slot starts in the first cycle that reaches its instant, and the
       next slot is ASN + 1 at start + slot length
   * - a_prefetch_reached, a_prefetch_next
     - the prefetch in the cycle after the first one that reaches its
       instant
   * - a_started
     - STARTED only at the first slot start of a pending start
   * - a_start_refused, a_start_lead, a_start_late_idle
     - a start command refused when the schedule ran or was pending in its
       cycle or the one before, START_LATE exactly when START_TIME − NT of
       its cycle is below START_LEAD, and nothing pending after START_LATE
   * - a_fire_reached, a_fire_value, a_fire_once
     - the instant service fires once, when its instant is reached in the
       comparator's 27-bit window and not in a step cycle, with the value
       computed from the template
   * - a_mod_latency, a_mod_value
     - a modulo result 41 cycles after its request, equal to the remainder

cty_tsch_seq:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_reset_quiet
     - rx_on, outcomes, instant and TX requests low in reset
   * - a_outcome_planned, a_outcome_bound, a_outcome_host
     - one outcome per planned host frame, at most two owed, none for a TSU
       frame
   * - a_plan_free
     - a plan arrives only when the previous one has been taken
   * - a_send_fire
     - a frame started only in the cycle after a fired instant
   * - a_abort_not_on_air
     - a frame withdrawn at the latest in the cycle of its tx_start
   * - a_cca_stable, a_rx_off_tx
     - tx_cca stable and rx_on low while the TX port is owned
   * - a_scan_rx
     - rx_on high while scanning and the TX port is free
   * - a_tsu_start_routed, a_tsu_abort_routed
     - tx_start reaches the TSU only while it owns the port, and every
       radio abort or refusal of its frame reaches it
   * - a_ack_fields_taken, a_ack_fields_held
     - the DSN, destination, NACK and PHR length of an Enhanced ACK are
       those of the RX cell's frame from its end until the ACK is sent or
       dropped, whatever frames follow
   * - a_sfd_held, a_correction_inputs_held, a_correction_restored
     - the SFD time of the RX cell's frame held from its sfd event, turned
       once around by the correction, which keeps the instant it reads

cty_tsch_tx:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_tx_reset, a_mem_reset
     - no valid, TSU ready or RAM request in reset
   * - a_tx_stable, a_tx_no_gap
     - a stalled byte held, and valid kept up to the last byte of the
       block's own frame
   * - a_tx_abort_drop
     - valid and TSU ready low after an abort
   * - a_tx_valid_source, a_tsu_ready_pass
     - valid only from the block's frame or the passed TSU frame, TSU ready
       only as the radio's ready while passing
   * - a_word_present
     - the next frame word always read in time
   * - a_mem_read_only, a_mem_hold, a_mem_spacing
     - reads only, held until granted, four cycles apart
   * - a_prepare_idle, a_prepare_source, a_send_waiting, a_done_idle
     - a frame prepared only while idle and from a source, sent only when
       prepared, done only when idle

cty_tsch_txq:

.. list-table::
   :header-rows: 1

   * - assertion
     - checks
   * - a_reset_quiet
     - no plan, TSU refusal, TX_DONE or DESC_REFUSED in reset
   * - a_plan_after_prefetch
     - the plan in the cycle after every prefetch and only then
   * - a_lock_single, a_lock_prefetch, a_plan_locked
     - at most one lock, only in a prefetch of a TX cell, and the plan names
       the locked descriptor
   * - a_outcome_locked, a_locked_owed
     - outcomes only for LOCKED descriptors, and every LOCKED descriptor
       owed exactly one
   * - a_tsu_grant, a_tsu_offer, a_tsu_waits_running, a_tsu_hold
     - a TSU grant or offer only from a waiting frame with window 0, a
       frame waiting only while running, and its hold count below
       SYNC_HOLD_MAX when it changes
   * - a_tsu_window_held, a_tsu_window_count, a_tsu_window
     - the TSU window counts down only in a prefetch with a SYNC TX
       candidate, and is drawn within 2\ :sup:`SYNC_BE`
   * - a_lfsr_nonzero, a_lfsr_seed, a_lfsr_steady
     - the LFSR never 0, loaded by a seed write (0xACE1 for 0), steady
       without a draw
   * - a_queue_asn_offset
     - no accepted QUEUE with ASN_OFFSET 1 or 2
   * - a_refused_command
     - DESC_REFUSED only for a QUEUE or FREE command
   * - a_free_to_queued, a_queued_moves, a_locked_leaves_by_outcome,
       a_outcome_unlocks, a_done_by_free, a_done_strobe, a_lock_head
     - every descriptor moves only by the state table, TX_DONE with each
       move to DONE, and a lock only of a QUEUED head
   * - a_member, a_member_neighbor, a_member_fields
     - queue membership, a valid neighbor index, and the index held while
       queued
   * - a_order, a_age_order
     - each queue kept in QUEUE command order, as a strict order
   * - a_locked_head
     - only the head locked, never two frames to one neighbor
   * - a_window_range, a_be_range
     - window within 2\ :sup:`BE` − 1, BE within MIN_BE and MAX_BE
   * - a_offer_head, a_window_zero
     - a queue offers exactly when its head is QUEUED, with its window-zero
       flag
   * - a_countdown_asked
     - a countdown only in a prefetch that asks for it, of a nonzero window
       of a queue with a QUEUED descriptor
   * - a_write_resets
     - a neighbor write sets BE to MIN_BE, window 0 and clears the record
   * - a_dup_known, a_dup_known_only
     - the duplicate answer from a valid entry with the key, a duplicate
       only from a valid record

The TSCH checkers have no cover points yet.

Not covered yet
~~~~~~~~~~~~~~~

* Line, branch and cover-point coverage. ``scripts/coverage.py`` counts the
  files of ``rtl/cty_tsu.f`` only, and the TSCH checkers hold no cover
  statements.
* Formal proofs and a gate-level test of cty_tsch.
* cty_tsch_seq, cty_tsch_tx, cty_tsch_mem and cty_tsch_regs have no bench
  of their own and are tested at the top level only. Only the ACK wait
  tests check the cycle of an outcome against the rules of "Outcomes".
* The host's DSN limit (TM1 in the design review), the step in P + 1 and
  P + 2 with a frame planned (TM6), two frames to one neighbor with the
  prefetch ahead of a lost ACK (TM3), two NOT_SENT outcomes at one step
  (TM14) and a start while a frame of the block is still on air (TM15).
* A TSU frame whose TX valid instant finds the sync flag low, a frame with
  AR that arrives in an ACK window, SFD strobes at the close of an ACK
  window, and a TX frame taken at one byte per cycle during back-to-back
  RX frames.
* Rows TR10 and TR12 to TR14 of the design review, SYNC_HOLD_MAX = 0, a
  write of NBR_ANY, and SHORT_ADDR 0xFFFE in the RTL (TR15, TR16). The
  model's template check does not yet hold the guide's TS_MAX_TX and
  TS_MAX_ACK lines.
* The run time of the TSCH tests in CI (T11).
