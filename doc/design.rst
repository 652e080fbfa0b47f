Clarity-TSU design
=================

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
       compare channels, pulse output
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
     - APB3 slave, configuration, status, snapshot, counters, interrupt

cty_tsu instantiates the seven units and the reset synchronizer
(cty_sync_rst) and contains only wiring. cty_pkg holds the widths, the time
formats and one packed struct per transfer. cty_rf is the flop register
file used by the regression table.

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

Register groups and area
------------------------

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
       point register (loaded every cycle), send slot state, events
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

.. list-table::
   :header-rows: 1

   * - unit
     - guide
     - before (cells, flops)
     - after (cells, flops)
   * - cty_flood
     - 2,200
     - 2,872, 317
     - 2,105, 322
   * - cty_rxparse
     - 1,050
     - 1,172, 191
     - 757, 191
   * - cty_txins
     - 950
     - 1,048, 168
     - 828, 168

The figures are from ``make synth DESIGNS="cty_flood cty_rxparse
cty_txins"``, with each unit synthesized alone. All three units meet their
guides.
