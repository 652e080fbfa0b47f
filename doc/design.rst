Clarity-TSU design
==================

This document describes the units and the transfers between them. The
behaviour at the ports is specified in the interface specification; this
document adds what the units agree on internally.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - cty_timebase
     - local counter, network time with rate and slew, pending fit, lock,
       compare channels, pulse output, TSCH time port
   * - cty_stamp
     - RX and TX SFD capture, TX time capture, frame tags, four-entry stamp
       queue, hand-over of the stamp of a good frame
   * - cty_rxparse
     - RX byte parsing, CRC-16, header template filter, sync field
       extraction, frame verdict
   * - cty_flood
     - roles, root election, sequence acceptance, parent choice, epoch,
       relay and root sync scheduling, LFSR backoff, retries
   * - cty_txins
     - TX frame build from the template, time and correction insertion,
       FCS, end on completion or cca_abort
   * - cty_regress
     - eight-point table, age-out, serial least squares, outlier rejection,
       fit with apply instant and target
   * - cty_regs
     - APB3 slave, configuration, status, snapshot, interrupt

cty_tsu instantiates the seven units and the reset synchronizer
(cty_sync_rst) and contains only wiring. cty_pkg holds the widths, the time
formats and one packed struct per transfer. cty_rf is the flop register
file used by the regression table.

The TSCH time port is wired from existing flops wherever one carries the
value. The network time output is the integer part of nt_q, and the step
strobe is the registered step event of cty_timebase, which is high in the
first cycle of the stepped nt_q. The sync-frame strobe is the registered
good-sync event that cty_stamp hands to cty_flood in cycle t + 2. Only the
sync flag has a flop of its own in cty_timebase, loaded in every cycle with
IN_SYNC or the root role of cty_flood.

.. code-block:: text

    radio RX ──► cty_stamp ◄── tx_start / cca_abort ── radio TX
       │   start   │  ▲ TX time, abort
       ▼   ▲tag    ▼  │
    cty_rxparse ─► cty_flood ──► cty_regress ──► cty_timebase ──► pulse
      verdict        │  point        fit             ▲ local, NT
                     ▼ TX request                    │
                  cty_txins ──► radio TX bytes       │
    APB ◄──► cty_regs ◄──── configuration, status and events of every unit

Transfers
---------

Every transfer is a packed struct from cty_pkg. All are one-cycle events
that the receiver always takes, except the TX request, which uses
valid/ready.

.. list-table::
   :header-rows: 1

   * - transfer
     - struct
     - from, to
     - why the receiver always takes it
   * - frame start
     - rx_start_t
     - stamp, rxparse
     - rxparse holds one frame in progress and truncates it on a new start
   * - verdict
     - verdict_t
     - rxparse, stamp
     - a verdict only changes the state of its own entry
   * - good sync with stamp
     - sync_rx_t
     - stamp, flood
     - flood decides one frame per cycle
   * - point
     - point_t
     - flood, regress
     - a point is written at once and restarts the fit
   * - fit
     - fit_t
     - regress, timebase
     - the timebase replaces its pending fit
   * - fit outcome
     - fit_event_t
     - timebase and regress, flood and regs
     - flood only compares epoch and point id
   * - epoch and its step
     - epoch, one-cycle step
     - flood, timebase and regress
     - a level, and a step registered in the cycle the epoch changes
   * - TX request
     - tx_req_t
     - flood, txins
     - valid/ready, txins takes it only when idle
   * - TX progress
     - tx_state_t
     - txins, stamp and flood
     - level and events
   * - TX stamp and abort
     - tx_stamp_t
     - stamp, txins
     - txins waits at the time field for it

Fixed latencies
~~~~~~~~~~~~~~~

A frame's last byte (or the SFD that truncates it) is in cycle t, with local
time L.

* cty_rxparse presents the verdict in cycle t + 1.
* cty_stamp presents the sync with its stamp to cty_flood in cycle t + 2,
  and updates the queue entry in the same cycle.
* cty_flood presents the point in cycle t + 3. The point's arrival time is
  the local time of that cycle, L + 3.
* cty_regress delivers the fit with the apply instant L + 3 + APPLY_DELAY
  (4,000 cycles) at least FIT_MARGIN (200) cycles before it.
* cty_timebase applies the fit in the cycle in which the local counter
  reads the apply instant, and reports the outcome to cty_flood in the next
  cycle.

Frame tags and point ids
~~~~~~~~~~~~~~~~~~~~~~~~

cty_stamp owns the 4-bit RX tag counter. An RX SFD taken in cycle s gives a
frame start with the tag in cycle s + 1, together with the first byte that
may follow. cty_flood numbers its points with an 8-bit id. A sync frame
takes at least 24 cycles, so at most 167 points fit in the 4,003 cycles
from a point to its fit, and an id cannot come round while an older fit of
the same id is still pending. A 3-bit id could, with eight points sent back
to back. The fit and the
fit outcome carry the id of the newest point, so cty_flood releases a relay
only when the fit of its own point has been applied.

Every point yields exactly one fit outcome: applied by the timebase, or
dropped by the regression (rate outside the field or point rejected). A fit
replaced in the timebase before its apply instant, or dropped there for a
stale epoch, yields none, because a newer point or a new epoch has already
replaced the relay that waited for it.

TX frame
~~~~~~~~

cty_stamp offers the TX time in the capture cycle and cty_txins latches it
there, so the time bytes can go out from the next cycle. RX and TX stamps
share one adder, and the RX stamp is written in the cycle after the SFD. An
RX SFD in the cycle before the capture delays the TX stamp write by
a cycle, with the tick corrected.

cty_txins takes a request only when idle and raises its valid in the next
cycle, so the frame is committed from the request handshake. tx_state_t
``active`` is high from the handshake until the frame ends, ``done`` is a
one-cycle event when the last FCS byte is taken, and ``aborted`` is a
one-cycle event in the cycle after an accepted cca_abort. cty_stamp accepts
tx_start only while ``active`` and before the first tx_start of the
attempt, and accepts cca_abort only while ``active`` up to and including the
capture cycle. While TMPL_LEN is outside 3 to 16, cty_txins takes a request
and ends it at once with the one-cycle ``rejected`` event, without raising
valid, and cty_flood treats the frame as ended without a retry or a count.

Register groups
---------------

A register group of about eight or more bits that loads under one enable
is an instance of cty_gated_reg. Its simulation model, used by lint, elab,
the tests and the formal proofs, is an enable flop with the asynchronous
active-low reset. Its synthesis view, picked by rtl/cty_tsu_syn.f, is the
library clock gate sg13g2_lgcp_1 driving flops without enables, so a group
costs one gate cell instead of a multiplexer per bit. ``make gates``
simulates the two views side by side in Icarus with the library cell model
(widths from 1 to 64 bits, random enable, data and asynchronous reset,
three seeds of 20,000 cycles) and fails on the first difference.
``make gatesim`` runs the whole synthesized netlist, with its clock gates,
in Icarus from X through a reset and a top-level relay scenario.

Flops with per-bit or mixed enables, counters that load in every cycle and
groups of a few bits stay plain flops. The groups of each unit are listed
below with the unit.

Regression datapath
-------------------

cty_regress computes every fit on one 64-bit adder. A product is formed by
shift and add over the multiplier register, one bit per cycle, and both
divisions (the rate by D and the intercept by n) take one quotient bit per
cycle. The fit works on differences from the newest point, so the table
keeps only the low bits of each point and the newest point is kept in full.

The adder result only ever reaches flops. Its range tests and the quotient
bits are registered before any decision or clock-gate enable uses them, as
described under "Range checks" below.

Widths
~~~~~~

The stamp x enters the fit in units of 2\ :sup:`7` ticks and the offset
o = T − x in 1/64 tick. Both the table entries and the newest point are
truncated the same way, so the newest point has dx = 0 exactly. The
truncation adds an error of less than b × 2\ :sup:`7` ticks to the line at
the newest point, which is 0.005 tick at 40 ppm and 0.06 tick at 480 ppm.

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - unit
     - reason
   * - x in the table
     - 28 bits
     - 2\ :sup:`7` ticks
     - x modulo 2\ :sup:`35` ticks, one bit above the dx range
   * - o in the table
     - 33 bits
     - 1/64 tick
     - o modulo 2\ :sup:`33`, one bit above the dy range
   * - o of the newest point
     - 54 bits
     - 1/64 tick
     - o modulo 2\ :sup:`54`, for the offset jump check
   * - dx
     - 27 bits signed
     - 2\ :sup:`7` ticks
     - ±2\ :sup:`33` ticks, which is AGE_LIMIT 0x2_0000
   * - dy
     - 32 bits signed
     - 1/64 tick
     - ±2\ :sup:`31`/64 ticks, wider points are dropped
   * - Σdx, Σdy
     - 30 and 35 bits
     -
     - eight values of dx and dy
   * - Σdx², Σdx·dy, D = nΣdx² − (Σdx)², N = nΣdx·dy − ΣdxΣdy
     - 64 bits
     -
     - D < 2\ :sup:`58`, and \|N\| ≤ √(D·(nΣdy² − (Σdy)²)) < 2\ :sup:`63`
   * - multiplier register
     - 31 bits
     -
     - the rate with its sign, Σdx, and the quotient with its rounding bit
   * - rate quotient
     - 31 bits
     - 2\ :sup:`-41` per tick
     - \|N\| · 2\ :sup:`31` / (8D), rounded to the 30-bit field
   * - intercept a
     - 64 bits, kept to 2\ :sup:`-16` tick
     - 2\ :sup:`-33` tick
     - Σdy · 2\ :sup:`27` − b · Σdx, divided by n
   * - residual
     - 64 bits, compared in 1/64 tick
     - 2\ :sup:`-33` tick
     - saturated to 32 bits for the worst-point search
   * - target
     - 64 bits
     - 2\ :sup:`-16` tick
     - the 48.16 target of the fit

The table widths hold because a point never stays long or far from the
newest. A completed sum pass removes every point whose 28-bit difference
does not fit dx, or is older than AGE_LIMIT, so every point that is left is
at most 2\ :sup:`33` ticks older than the newest. The first of these tests
is what makes every AGE_LIMIT above 0x2_0000 act as 0x2_0000, so the limit
needs no clamp of its own. The next point of the same epoch follows within
ROOT_TIMEOUT, at most 2\ :sup:`32` ticks plus one frame, because a root
timeout changes the epoch and flushes the table. The oldest point is then less than 2\ :sup:`34` ticks old, which the
signed 28-bit difference still holds, so x cannot alias.

The offsets follow the same pattern. After a sum pass every point is within
2\ :sup:`31` of the newest offset, and a new point 2\ :sup:`32` or more away
from the previous newest flushes the table, so the true difference from any
older point stays below 2\ :sup:`32` + 2\ :sup:`31`. Taken modulo
2\ :sup:`33`, a difference of 2\ :sup:`32` or more lands at 2\ :sup:`31`
or more in magnitude, where the point is dropped. The jump check is made in
the cycle after the write (the START step), on the one adder, as the new
full offset, parked in the x accumulator by the write, minus the previous
newest offset. The 54-bit register of the newest offset then takes the new
offset over. A second point written in that very cycle is compared with the
first, but the first is not compared with its own predecessor, and a sum
pass cut short by a new point leaves its older points untested. Points come
from sync frames tens of thousands of cycles apart, so neither can happen in
the block.

Range checks
~~~~~~~~~~~~

Six tests are made on the adder result: dx out of range (SUM_DX), older
than AGE_LIMIT (SUM_AGE), dy out of range (SUM_DY), the offset jump
(START), the divisor check (DIV_CHECK) and the rate field (DIV_ROUND). A
failing test sets one flop, check_failed_q, and the sequencer acts on it in
the next step, so no path runs from the adder through the sequencer or the
table bookkeeping. The step that follows a failed test runs no test of its
own and keeps none of its results.

.. list-table::
   :header-rows: 1

   * - failed test
     - next step
     - action in that step
   * - dx, age or dy
     - SUM_AGE, SUM_DY or SUM_ADD_Y
     - the entry's valid bit is cleared and the pass moves to the next
       slot. SUM_ADD_Y then adds nothing to Σdy and does not count the point.
   * - offset jump
     - SUM_DX
     - the table is flushed to the newest point and SUM_DX is held one
       cycle, so slot 0 is read after the flush
   * - divisor or rate
     - DIV_SHIFT or DIV_SIGN
     - the fit goes to DROP

A dropped entry therefore takes one cycle more than the test that failed,
and a flush or a dropped fit one cycle more. The flush and the entry drop
are applied before an epoch change or a point write of the same cycle, in
the order in which they were decided. A fit in which every test passes
takes no extra cycle.

The rate division does not restore. In each step y is loaded with
2r − D′ when the previous remainder r is positive or zero and with 2r + D′
when it is negative (D′ is D × 2\ :sup:`3`), and the quotient bit is the
inverted sign of the result. The quotient bits are those of a restoring
division, and every remainder lies in [−D′, D′), below 2\ :sup:`61` in
magnitude, so 64 bits hold it. The load of y then does not depend on the
adder, and the gate enable of y sees only the sequencer. The final
remainder is not used.

The adder's operand selects are registered. The sequencer decodes them
from its next state, so they are ready at the start of each step, and a
written point overrides them with its own operands. Decoded from the state
in the same step, the select lines with their fanout of 65 bits took about
3 ns at the slow corner after placement, and the global route of the next
layout run, with the range checks registered, still failed setup by
0.22 ns into check_failed_q.

In the netlist of ``make synth`` for cty_regress alone, timed at the slow
corner without wires, no path leads from the multiplicand or the sums Σdx
and Σdy to a clock-gate enable or to the valid bits, the suspect flag or
the sequencer state and counters. The longest path between flops is 4.6 ns,
from the sequencer state through the add or subtract control and the adder
into the multiplicand.

The number of dropped x bits and the offset unit were chosen by applying
the truncations in NumPy to the scenarios of the numerics test
(test_numerics: eight points 10 s apart, 20 ns RMS noise, 40 seeds) and to
20 seeds of the same scenario at ±480 ppm. The table gives the worst error
of the offset predicted 10 s ahead over all fits with n ≥ 2. Seven dropped
bits is the least for which N stays within 64 bits with offsets in 1/64 tick,
and it keeps the error at ±40 ppm where it was with whole ticks. Offsets in
1/32 or 1/16 tick would narrow dy and the table by one or two bits but
raise the two-point error several times.

.. list-table::
   :header-rows: 1

   * - dropped x bits
     - offset unit
     - ±40 ppm
     - ±480 ppm
   * - 0
     - 1/64 tick
     - 0.184 ns
     - 0.18 ns
   * - 6
     - 1/64 tick
     - 0.184 ns
     - 0.37 ns
   * - 7
     - 1/64 tick
     - 0.184 ns
     - 0.66 ns
   * - 8
     - 1/64 tick
     - 0.184 ns
     - 1.13 ns
   * - 10
     - 1/64 tick
     - 0.320 ns
     - 5.03 ns
   * - 7
     - 1/32 tick
     - 0.488 ns
     - 0.67 ns
   * - 6
     - 1/16 tick
     - 0.864 ns
     - 1.06 ns

Register groups
~~~~~~~~~~~~~~~

Every group below is an instance of cty_gated_reg, so in the netlist it is
one clock gate driving flops without enables. The table rows are built from
the same wrapper inside cty_rf. The remaining 40 flops (the table valid
bits, the suspect flag and slot, the sequencer state, its refit and check
flags and counters, the spread flag, three sign flags and the remainder of
the divider by n) have per-bit or mixed enables or load every cycle, and
stay plain flops.

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - loads on
   * - table row (eight groups)
     - 61 each
     - a point written to that slot
   * - newest point x and T
     - 118
     - a point written
   * - newest point offset
     - 54
     - the START step of a new point
   * - newest point epoch, id and slot, next write slot
     - 22
     - a point written
   * - current epoch
     - 8
     - an epoch change
   * - arrival time, then apply instant
     - 48
     - a point written, the apply step
   * - accumulators x and y
     - 64 each
     - a clear, load, shift or multiply step
   * - multiplicand and multiplier
     - 64 and 31
     - a load or multiply step
   * - Σdx and Σdy
     - 30 and 35
     - a clear or sum step
   * - rate of the fit, rate of the last delivered fit
     - 30 each
     - the rounding, sign or keep step, a delivered fit with n ≥ 2
   * - worst residual with its slot
     - 36
     - the start of a residual pass, a worse residual

Fit latency
~~~~~~~~~~~

The longest fit in the regression unit tests takes 1,990 cycles from the
point to the fit: eight points and a refit of seven after the newest point
was held as a suspect (test_outlier_full_table and
test_outlier_step_full_table). The fit then leads its apply instant by
2,010 cycles, against the required 200 and the budget of 3,800 cycles for
the fit. No range test fails in that fit. A failed test costs one cycle
(see "Range checks"), which leaves a dropped entry shorter than a summed
one, and an offset jump leaves a single point, so a fit with a failed test
is never the longest. The formal harness of ``make formal`` bounds every
sequencer path at 2,051 cycles.

Timebase and stamp
------------------

Register groups
~~~~~~~~~~~~~~~

Every group of eight or more bits that loads under one enable is an
instance of cty_gated_reg, so the synthesized group has one clock gate
instead of a multiplexer per bit.

.. list-table::
   :header-rows: 1

   * - unit
     - group
     - bits
     - enable
   * - cty_timebase
     - pending fit (epoch, point id, lock flag, rate, target)
     - 111
     - fit from cty_regress
   * - cty_timebase
     - rate
     - 30
     - apply
   * - cty_timebase
     - phase error (PHASE_ERR) with its saturation flag
     - 33
     - apply
   * - cty_timebase
     - slew term and its carry
     - 34
     - capture, window end or apply (the last two load zero)
   * - cty_timebase
     - epoch and point id of the applied fit
     - 16
     - apply
   * - cty_timebase_cmp, per channel
     - compare value, low word
     - 32
     - fire or CMPn_LO write
   * - cty_timebase_cmp, per channel
     - compare value, high word
     - 16
     - CMPn_HI write, or a fire whose low word carries
   * - cty_timebase_cmp, per channel
     - period
     - 32
     - CMPn_PERIOD write
   * - cty_stamp
     - stamp of each of the four queue entries
     - 54
     - RX write after allocation, TX write at capture
   * - cty_stamp
     - RX offset L\ :sub:`rx` + 64 + p
     - 25
     - RX SFD taken
   * - cty_stamp
     - TX latency count
     - 18
     - tx_start taken, waiting for the capture, or TX write held back

The local counter, the network time with the flag of its low bits, the
pending-fit countdown, the window and pulse counters and the stamp handed to
cty_flood load every cycle. The
phase error shift register loads at an apply and shifts otherwise. Entry
states, tags and direction bits (five bits per entry), lock, the armed bits
and the events are small or have mixed enables. All of these stay plain
flops.

Arithmetic
~~~~~~~~~~

Every adder, incrementer and magnitude comparator in both units but two is
a ripple chain built with cty_pkg::ripple_add, because the synthesis flow maps the
``+``, ``-`` and ``<`` operators to a parallel-prefix adder that costs about
twice the cells. In cty_timebase this alone removed about 700 cells. These
paths needed care to stay inside the 12.5 ns cycle:

* The network-time sum reduces its three fraction terms with one
  carry-save row and adds them with the lookahead adder of synthesis,
  because the tick update follows the fraction carry. It replaced a
  carry-select of two ripple halves, which the area mapping folded back
  into one 42-bit chain. In make synth the lookahead form also gave the
  smaller block (17,384 cells against 17,561).
* The phase-error subtraction is left to the lookahead adder of
  synthesis, because an 88-bit ripple from the network time did not fit
  the cycle in the flat block (−0.65 ns at the slow corner). The target
  has no bits below 2\ :sup:`-16` tick, so the low 24 bits of e are the
  negated low bits of NT, and their borrow into the rest is whether any of
  them is set. That flag is registered from the next network time, so the
  lookahead subtraction covers the upper 64 bits only and starts from
  flops. Its sign comes out last, so the alarm and saturation tests use
  all-ones and all-zeros flags of the upper bits and two alarm comparisons
  (one per sign) instead of a magnitude that depends on the sign.
* PHASE_ERR is stored as e with its true sign and a saturation flag, and
  is saturated where it is read, so the range test at the end of the
  subtraction drives one flop instead of 32.
* Each compare channel subtracts its value from the whole ticks of NT and
  adds the rounding bit (NT bit 2\ :sup:`-1`) after the chain. The bit
  flips the sign of the difference only when its lower 47 bits are all
  ones, and that is tested without the chain: the lowest bit does not
  propagate, and every bit generates exactly when the bit above it does
  not propagate. This replaced a shared incrementer for NT + ½, which put
  the rounding bit at the head of a 48-stage chain in front of each
  channel's own chain.
* The pulse flop takes the fire last. With a fire it loads whether
  PULSE_WIDTH is nonzero, otherwise whether the count is above one.

The countdown to the apply instant registers its due flag a cycle ahead,
together with the valid bit. The epoch of a fit is compared with the
current epoch when the fit arrives. A fit of an old epoch clears the valid
bit as it loads, and a registered epoch step from cty_flood clears it
later, so the apply decision is made from flops alone. The epoch
comparison in the apply cycle had put the epoch register of cty_flood in
front of the network-time adder (−0.43 ns).

The area mapping of the flow relaxes every path that has slack in its own
delay model until it is as long as the longest path of the whole block,
and it folds carry-select and lookahead structures back into ripple chains
to do so. A faster structure therefore shows only when the rest of the
block is faster too. Synthesized alone, where its own paths are the
longest, cty_timebase keeps at least 6.1 ns of setup slack without wires
on every endpoint below (3.6 ns before these changes). In the flat block
the regression unit sets the longest path (0.27 ns after placement), and
the network-time update and the phase-error tests stay under the 2.5 ns
that clock skew through the clock gates and hold buffers need.

The table gives the worst setup slack of each endpoint group after the
placement stage of the flow (``place`` target of the OpenROAD flow with
syn/config.mk), at the slow corner with wire estimates and ideal clocks,
before and after these changes. Routing, clock tree and hold repair were
not run for these figures.

.. list-table::
   :header-rows: 1

   * - endpoints
     - path
     - before (ns)
     - after (ns)
   * - prdata (32)
     - paddr to the read multiplexer
     - 0.64
     - 3.35
   * - network time (64)
     - apply decision, fraction sum, tick select
     - 0.91
     - 1.18
   * - PHASE_ERR (33)
     - phase-error subtraction, saturation
     - 0.94
     - 1.63
   * - IN_SYNC flag, events, slew range flag
     - phase-error subtraction, range and alarm tests
     - 1.31, 1.46, 1.60
     - 1.18, 1.14, 1.30
   * - phase error shift register (64)
     - phase-error subtraction
     - 2.46
     - 2.19
   * - pulse output, pulse counter
     - compare fire
     - 1.17, 1.82
     - 4.58, 4.52
   * - armed bits, compare value gates
     - compare fire
     - 1.99, 2.26
     - 4.63, 3.45

cty_stamp sums L\ :sub:`rx` + 64 + p in the SFD cycle into the RX offset
group. The stamp adder then takes two operands: the local time and either
the inverted offset with a carry in (RX) or the signed latency count and the
latency fraction (TX). Stamps stay on this one parallel adder, so every
stamp is complete in the cycle after its SFD or at its capture, well before
a verdict can read it.

Register block
--------------

cty_regs decodes the word index from PADDR[7:2] and checks PADDR[11:8]
once. Every word up to LAST_CORR (index 39) is mapped, so the error flag is
a single compare. The decode is registered in every cycle. APB3 holds
PADDR and PWRITE from the setup phase through the access phase, so the
access phase finds its word index, the mapped flag and a read flag in
flops, and prdata depends on flops only. A read stays flagged while its
access phase waits for PREADY, which happens only in the first cycle after
reset. The read value itself is taken in the access phase, as before. The
timebase commands and the stamp pop come from the same write decode. The
read select includes the read flag, so prdata is zero outside a read
without a separate output gate. The stamp queue head
is read as cty_stamp presents it, because cty_stamp drives the whole head
to zero while no entry is ready. The checker asserts this.

Every configuration word, template word and the snapshot is one
cty_gated_reg group, loaded by the write of its word or by the NT_LO read.

.. list-table::
   :header-rows: 1

   * - group
     - bits
     - loaded by
   * - CTRL (ENABLE, ROOT_ELIGIBLE, NODE_ID)
     - 18
     - CTRL write
   * - PRESET_LO
     - 32
     - PRESET_LO write
   * - TX_LATENCY, RX_LATENCY
     - 24 each
     - write of the word
   * - HOP_COMP, PULSE_WIDTH
     - 16 each
     - write of the word
   * - SYNC_PERIOD, ROOT_TIMEOUT
     - TIMER_W each
     - write of the word
   * - BACKOFF, LIMITS
     - 32 each
     - write of the word
   * - AGE_LIMIT
     - 20
     - AGE_LIMIT write
   * - SLEW
     - 21
     - SLEW write
   * - TMPL0 to TMPL3
     - 32 each
     - write of the word
   * - TMPL_CFG
     - 25
     - TMPL_CFG write
   * - snapshot (NT 63:32, local time)
     - 80
     - NT_LO read

IRQ_STATUS (set and clear per bit), IRQ_ENABLE, the interrupt output and
PREADY stay plain flops. PRESET_HI is not stored, because its write only
issues the preset. The interrupt output is loaded from the next status and
enable. Driving it from the status and enable flops instead saves one flop
but mapped to about 400 more cells in make synth, so it was left
registered.

Flood, RX and TX units
----------------------

Flood timers
~~~~~~~~~~~~

cty_flood keeps its own 8-bit prescaler, reset with the block and never
preset, so it runs in step with the low byte of the local counter until the
host presets that counter. One 24-bit timer counts its unit boundaries and
is compared with SYNC_PERIOD at the root and ROOT_TIMEOUT elsewhere. The
parent-stale test compares bits 23:1 of the same timer with SYNC_PERIOD, so
no second timer is needed. The relay backoff and the election stagger run on
their own slot counter (15 bits) and tick counter (16 bits), loaded at the
draw, and never wait for a prescaler boundary.

A 6-bit counter runs the start-up after enable. The LFSR steps in every
start-up cycle and the sync input is ignored while the counter is not zero,
so no relay draw can meet a start-up step.

Relay memory
~~~~~~~~~~~~

The relay memory is the root and sequence of the last committed relay (one
gated group, loaded at the commit), a known flag and a 2-bit refusal count.
A committed relay and a taken sync that the memory allows clear the count.
So does every epoch step, which is the enable of the epoch register, and a
refused sync in that cycle (an adoption) loads the count with one. The
known flag is cleared by a refused take while the count holds three and
the epoch does not step, so only refusals within one epoch add up.

Register groups
~~~~~~~~~~~~~~~

Register groups that load under one enable are instances of cty_gated_reg.
Counters that load in every cycle, and flops with their own enables, stay
in plain always_ff.

.. list-table::
   :header-rows: 1

   * - unit
     - gated groups (bits)
     - plain flops
   * - cty_flood
     - root ID (16), sequence (16), own root sequence (16), parent and its
       hop (24), epoch (8), point id (8), last hop and correction (40),
       timer (24), backoff slots (15), LFSR (16), last committed relay (32)
     - role, enable, prescaler, start-up counter, backoff tick counter,
       point register (loaded every cycle), send slot state, relay memory
       flag and its refusal count (2), events
   * - cty_rxparse
     - CRC (16), payload shift register (136), source address (16)
     - state, byte count, header index, tag, length and match flags,
       verdict
   * - cty_txins
     - request fields with the header length (76), TX time (64), CRC (16)
     - phase, byte count, carry, handshake and end events

The magnitude and serial comparisons of cty_flood go through two small
functions (below and newer) that form a ripple borrow. Written as
relational operators they are mapped to carry lookahead, and the unit
synthesized to 2,436 cells with the gating alone. The ripple chains are at
most 24 stages long, and each unit alone keeps more than 3.5 ns of setup
slack at the slow corner (syn/slack.sh on the netlist of make synth).

Area
----

The figures below are from one ``make synth`` run on the release RTL, each
unit synthesized alone and the whole block flat. Unit figures include the
buffers that drive their ports and do not add up to the block. The block
has 17,566 cells, of which 3,447 are flops, 74 are clock gates and 1,306
are buffers, against the limit of under 20,000 and the design target of
18,500. Its worst setup slack at the slow corner, without wires and with
ideal clocks, is +3.57 ns at 80 MHz. Before the timing changes for layout
(registered range checks, operand selects decoded a step ahead, the
registered register decode and the compare and phase-error changes) the
block had 17,251 cells and +2.93 ns.

.. list-table::
   :header-rows: 1

   * - design
     - guide
     - cells before
     - cells
     - flops
     - clock gates
   * - cty_regress
     - 6,500
     - 9,135
     - 5,715
     - 1,169
     - 22
   * - cty_timebase
     - 4,300
     - 5,604
     - 5,313
     - 665
     - 11
   * - cty_regs
     - 2,700
     - 5,215
     - 2,302
     - 558
     - 18
   * - cty_flood
     - 2,200
     - 2,872
     - 2,113
     - 324
     - 11
   * - cty_stamp
     - 2,000
     - 2,544
     - 1,920
     - 370
     - 6
   * - cty_rxparse
     - 1,050
     - 1,172
     - 757
     - 191
     - 3
   * - cty_txins
     - 950
     - 1,048
     - 828
     - 168
     - 3
   * - cty_tsu
     - 18,500 (target)
     - 25,447
     - 17,566
     - 3,447
     - 74

The count of one unit moves by a few hundred cells between small RTL
changes, because the area mapping is sensitive to the netlist structure
(cty_regress gave 6,327 cells alone in an earlier run of the same RTL, and 6,500 cells with the range checks registered but the operand selects still decoded in their own step).
Paths that start or end at a unit port carry the port budgets of the SDC
when a unit is timed alone, so cty_stamp shows −2.32 ns alone from the
network-time input to the TX time output. In the flat block these paths
run between flops of two units and meet the cycle.

cty_timebase misses its guide by about 1,000 cells. These parts were measured on
the unit's netlist by removing one part at a time:

* The slew (the 64-bit shift register of e, the clamp, the slew term, the
  window counter and the third operand of the network-time sum) costs
  1,003 cells. It must hold e at the edge that ends the apply cycle,
  because the slew starts 2 + SLEW_SHIFT cycles after the apply for every
  SLEW_SHIFT from 0.
* The two compare channels cost 1,207 cells, measured with the shared
  nearest-tick incrementer that has since given way to the all-ones test
  of each channel. Each channel keeps its own 48-bit test every cycle and
  a one-cycle reload, which the CMPn_LO and CMPn_HI writes in a fire cycle
  rely on.
* The lookahead subtraction of the phase error cost about 600 cells more
  than a ripple chain at 88 bits, and is needed for the slack of the flat
  block. It now covers 64 bits.
* 183 buffers only drive output ports. Local time, network time, lock and
  in-sync leave the unit on two ports each, which costs a buffer per bit
  when the unit is synthesized alone and nothing in the flat block.

The phase error is not formed serially. A serial form would add 88 flops
to hold the network time of the apply cycle and a multiplexer per bit to
feed them to a narrow adder, and it would move PHASE_ALARM, IN_SYNC and the
slew start. The other units are under their guides and cover the
difference.

cty_regs spends about 590 of its cells on flops and clock gates, and most
of the rest on the read multiplexer over about 950 readable bits.
