Clarity-TSU interface specification
===================================

Clarity-TSU keeps the network time of one node of an IEEE 802.15.4 O-QPSK
mesh aligned with the root of the mesh. It stamps the SFD of every received
and transmitted frame against a free-running 48-bit local counter, fits the
times carried by sync messages with an eight-point least-squares line, and
steers a network-time accumulator so that network time follows the root.
Each sync message is relayed once, with the node's own network time inserted
at its own TX SFD.

This document describes what you see at the ports and in the registers. It
is complete enough to build a reference model from. Internal structure is
described only where it has a visible effect.

Ports
-----

All ports are synchronous to ``clk``. There is one clock domain.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - 80 MHz clock, one tick is 12.5 ns
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released through a two-flop synchronizer
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB3 control
   * - ``paddr``
     - in
     - 12
     - APB3 byte address, bits 1:0 are ignored
   * - ``pwdata``
     - in
     - 32
     - APB3 write data
   * - ``prdata``
     - out
     - 32
     - APB3 read data, zero when not reading
   * - ``pready``
     - out
     - 1
     - low in reset and in the first cycle after it, high otherwise, zero
       wait states
   * - ``pslverr``
     - out
     - 1
     - error response for an unmapped address
   * - ``tsu_host_irq``
     - out
     - 1
     - interrupt, active high, level
   * - ``radio_tsu_sfd``
     - in
     - 1
     - RX SFD strobe, one cycle
   * - ``radio_tsu_sfd_phase``
     - in
     - 6
     - SFD phase word, valid with ``radio_tsu_sfd``
   * - ``radio_tsu_rx_valid``
     - in
     - 1
     - RX byte strobe, one cycle per byte
   * - ``radio_tsu_rx_phr``
     - in
     - 1
     - marks the byte as the PHR
   * - ``radio_tsu_rx_data``
     - in
     - 8
     - RX byte
   * - ``tsu_radio_tx_valid``
     - out
     - 1
     - TX byte offered
   * - ``tsu_radio_tx_data``
     - out
     - 8
     - TX byte
   * - ``radio_tsu_tx_ready``
     - in
     - 1
     - the radio takes the byte in a cycle where valid and ready are high
   * - ``radio_tsu_tx_start``
     - in
     - 1
     - strobe, the radio begins the transmit sequence of the offered frame
   * - ``radio_tsu_cca_abort``
     - in
     - 1
     - strobe, the offered frame will not be sent in this attempt
   * - ``tsu_pin_pulse``
     - out
     - 1
     - pulse output of compare channel 0
   * - ``tsu_tsch_network_time``
     - out
     - 48
     - whole ticks of network time, see "TSCH time port"
   * - ``tsu_tsch_sync``
     - out
     - 1
     - in sync or root, see "TSCH time port"
   * - ``tsu_tsch_step``
     - out
     - 1
     - strobe, first cycle of a stepped network time
   * - ``tsu_tsch_sync_frame``
     - out
     - 1
     - strobe, a sync frame was received

Clock, reset and time conventions
---------------------------------

The local counter increments by one on every rising edge of ``clk``. The
network time advances by 1 + rate + slew per tick and is kept with 40
fractional bits.

A register value belongs to the rising edge that ends the cycle in which the
value is present. If a strobe is high in a cycle in which the local counter
reads N, the strobe is sampled at the edge whose local time is N. The
network time of that edge is the value the network-time register holds in
the same cycle. Every time comparison is a modular difference over 48 bits,
so the counter wrap is invisible.

Time formats
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - unit
   * - local time
     - 48-bit unsigned, wraps
     - tick
   * - stamp
     - 48.6 fixed point, 54 bits, wraps at 2\ :sup:`48` ticks
     - 1/64 tick (195.3125 ps)
   * - network time, internal
     - 48.40 fixed point
     - tick
   * - network time in registers and on air
     - 48.16 fixed point, little-endian on air
     - tick
   * - path correction on air
     - signed 16.16, little-endian
     - tick
   * - rate
     - signed 30 bits
     - 2\ :sup:`-40` per tick (range about ±488 ppm)
   * - TX and RX latency
     - unsigned 24 bits
     - 1/64 tick
   * - hop compensation
     - unsigned 16 bits
     - 1/64 tick

RX stamp
~~~~~~~~

The phase word p says that the SFD instant preceded the sampling edge by
p/64 tick. The RX latency L\ :sub:`rx` is the delay from the SFD on air to
the instant the demodulator reports it. An SFD strobe in the cycle in which
the local counter reads N gives the stamp::

   rx_stamp = N * 64 - p - L_rx          (mod 2^54, in 1/64 tick)

L\ :sub:`rx` is the RX_LATENCY value in effect in the cycle of the SFD
strobe.

TX stamps
~~~~~~~~~

The SFD of a transmitted frame goes on air L\ :sub:`tx`/64 ticks after the
edge at which ``radio_tsu_tx_start`` is sampled. With tx_start in the cycle
in which the local counter reads N, the local TX stamp is::

   tx_stamp = N * 64 + L_tx              (mod 2^54, in 1/64 tick)

The TX network-time stamp is taken without extrapolation. In the cycle in
which the local counter reads N + floor(L\ :sub:`tx`/64) the network time R
is captured, truncated to 48.16, and the latency fraction is added::

   tx_time = R + (L_tx mod 64) * 2^10    (48.16, in 2^-16 tick)

Worked example
~~~~~~~~~~~~~~

Take L\ :sub:`rx` = 130 and L\ :sub:`tx` = 200. An SFD strobe with p = 17
arrives in the cycle in which the local counter reads 0x0000_0001_0000. The
stamp is 0x10000 * 64 - 17 - 130 = 0x3F_FF6D, which is tick 0xFFFF plus
45/64 tick. The SFD was on air 2.296875 ticks (28.71 ns) before the edge
with local time 0x10000.

For a transmission, tx_start arrives when the counter reads 5000. The local
TX stamp is 5000 * 64 + 200 = 320200. The network time is captured in the
cycle in which the counter reads 5003. If the network time then reads
0x0000_1234_5678.8000 (48.16), the TX time is 0x0000_1234_5678.8000 +
8 * 1024 = 0x0000_1234_5678.A000.

Reset
~~~~~

``rst_n`` resets the whole block. It is asserted asynchronously and released
synchronously after two clock edges. While the synchronized reset is
asserted, ``pready``, ``tsu_radio_tx_valid``, ``tsu_host_irq`` and
``tsu_pin_pulse`` are low and every RX input is ignored. An APB access
whose setup phase is in the first cycle after the synchronized reset is
released is served normally, and so is an SFD in that cycle. After reset
the local counter and network time are zero, the node is unlocked,
disabled and unsynced, and every register holds its reset value.

Radio interface
---------------

RX
~~

The RX side of a frame is an SFD strobe with its phase word, then the PHR
byte (``radio_tsu_rx_valid`` and ``radio_tsu_rx_phr`` high), then the PSDU
bytes (``radio_tsu_rx_valid`` high, ``radio_tsu_rx_phr`` low). The PHR
length is bits 6:0 of the PHR byte, and bit 7 is ignored. The PSDU ends with
its two FCS bytes.

* The PHR can come at the earliest in the cycle after the SFD, and bytes may
  arrive on consecutive cycles.
* The next SFD can come in the cycle after the last PSDU byte.
* Two SFDs are at least two cycles apart, because the RX stamp of an SFD is
  written in the cycle after it and shares one adder with the TX stamp. A
  demodulator needs a preamble before every SFD, so real SFDs are thousands
  of cycles apart.
* An SFD before the previous frame's byte count is complete truncates that
  frame, and it ends as an FCS failure. A byte in the same cycle as an SFD
  still belongs to the previous frame, so an SFD that arrives with a
  frame's last byte leaves that frame complete.
* Bytes that do not follow an SFD are ignored. Bytes after the SFD and
  before a PHR-flagged byte are ignored. After the PHR, ``radio_tsu_rx_phr``
  is not looked at.
* A PHR length below 2 ends the frame at the PHR as an FCS failure.
* SFDs and bytes are ignored while the block is disabled. Clearing enable
  abandons a frame being received: it gets no verdict, and bytes are ignored
  until an SFD arrives with enable set.

The verdict of a frame is formed in the cycle after its last byte (or after
the truncating SFD). Its stamp entry becomes ready for the host, or is
freed, within three cycles after that byte.

TX
~~

The TSU offers a frame as a valid/ready byte stream: the PHR first, then the
PSDU including the FCS. A byte is taken in a cycle in which
``tsu_radio_tx_valid`` and ``radio_tsu_tx_ready`` are both high. Data is
stable while valid is high and ready is low.

* A frame is committed in the cycle in which ``tsu_radio_tx_valid`` first
  rises for it. From then on it ends only by completion (the last FCS byte
  is taken) or by ``radio_tsu_cca_abort``. Disable, a root change or a newer
  sequence never withdraw it.
* The radio gives one ``radio_tsu_tx_start`` per attempt, in a cycle in
  which the frame is committed, when it begins the transmit sequence. The
  SFD goes on air L\ :sub:`tx`/64 ticks after that edge.
* ``radio_tsu_cca_abort`` can arrive from the first cycle of the frame up to
  and including the cycle in which the TX time is captured (local time
  N + floor(L\ :sub:`tx`/64)). In the cycle after it, ``tsu_radio_tx_valid``
  is low, and it stays low until a new attempt. The radio discards every
  byte it took. A cca_abort in the same cycle as tx_start wins, and the
  tx_start is ignored and not counted.
* The TSU holds ``tsu_radio_tx_valid`` low at the first byte of the time
  field until the TX time exists, that is from the cycle after the capture.
  The radio must therefore decide between tx_start and cca_abort without
  taking any byte at or beyond the time field.
* A tx_start or cca_abort with no committed frame, a second tx_start in one
  attempt, and a cca_abort after the capture cycle are ignored and counted
  as radio errors.

Frames
------

A sync frame is a standard 802.15.4 data frame whose MAC header matches the
header template. The template holds up to 16 bytes, a per-byte compare mask,
its length TMPL_LEN and the offset SRC_OFFSET of the 2-byte source address.
Its last byte is the dispatch byte that marks the payload as a sync message.
The payload follows the header.

.. list-table::
   :header-rows: 1

   * - field
     - payload offset
     - bytes
     - content
   * - root ID
     - 0
     - 2
     - node ID of the root, little-endian
   * - sequence
     - 2
     - 2
     - sync sequence number, little-endian
   * - hop
     - 4
     - 1
     - hop count of the sender, 0 at the root
   * - time
     - 5
     - 8
     - network time at the sender's TX SFD, 48.16
   * - correction
     - 13
     - 4
     - accumulated path correction, signed 16.16
   * - FCS
     - 17
     - 2
     - CRC-16, polynomial x\ :sup:`16` + x\ :sup:`12` + x\ :sup:`5` + 1,
       initial value 0, LSB first

The PHR length of a sync frame is TMPL_LEN + 19. A received frame is a sync
frame when its FCS is good, its PHR length is TMPL_LEN + 19, TMPL_LEN is
between 3 and 16, and every header byte i with mask bit i set equals
template byte i. The source address is read from header bytes SRC_OFFSET
and SRC_OFFSET + 1, little-endian.

On TX the template is sent verbatim, except byte 2 (the MAC sequence number)
which carries bits 7:0 of the sync sequence. The time field is the TX time
plus HOP_COMP * 2\ :sup:`10` (48.16, modulo 2\ :sup:`64`) and the correction
field is the incoming correction plus HOP_COMP * 2\ :sup:`10` (modulo
2\ :sup:`32`). A root sends correction HOP_COMP * 2\ :sup:`10`. The FCS is
computed over the bytes as sent. While TMPL_LEN is outside 3 to 16, no
frame is sent and none is accepted as a sync frame. The template bytes,
HOP_COMP and the TX and RX latencies are read while a frame is handled, so
change them only while the block is disabled.

Stamp queue
-----------

The stamp queue has four entries. Each entry holds the direction, a 4-bit
frame tag (RX frames are tagged by a counter that increments at every RX SFD
taken) and the 54-bit stamp. An entry is free, pending or ready.

* An RX SFD taken while enabled allocates a pending RX entry in the SFD
  cycle.
* A tx_start of a committed frame allocates a pending TX entry while
  enabled.
* A good FCS makes the RX entry ready. An FCS failure or truncation frees
  it. Completion makes the TX entry ready, and a cca_abort frees it.
* At most two RX entries and one TX entry are pending, so an allocation
  always succeeds. If no entry is free, the oldest ready entry is
  overwritten and the STAMP_OVERFLOW interrupt bit is set.
* The host reads the oldest ready entry (the head) in STAMP_LO and STAMP_HI
  and removes it by writing STAMP_POP. Entries are ordered by allocation.
  TX entries carry tag 0. STAMP_LO and STAMP_HI read zero while there is
  no head.
* Within one cycle the pop is applied first, then verdicts, completions
  and aborts, then allocations. An entry freed in that cycle is reused
  without an overflow, and an entry made ready in that cycle can be the one
  overwritten.
* Two allocations in one cycle (an RX SFD and a tx_start) are both taken,
  and the RX entry is the older one.
* A pop is applied before an allocation in the same cycle, so an
  allocation that finds the popped entry free does not overflow.
* A pop removes the head as it is visible in that cycle. An entry that
  becomes ready in the same cycle is not popped. A pop with an empty head
  does nothing.
* Clearing enable frees every entry. A committed frame's TX time is still
  captured while disabled, but no entry is allocated for it.

Network time
------------

Fits and lock
~~~~~~~~~~~~~

A fit carries a root epoch, the number of points n it used, a rate, an apply
instant A in local time and the target network time at that instant. The
timebase holds one pending fit. A newer fit replaces it, and a pending fit
whose epoch is no longer the current epoch is dropped. A fit that arrives
in the cycle in which the pending fit applies becomes the new pending fit.
A fit whose apply instant comes before a newer fit arrives is applied, so
points closer together than the fit delay but more than the fit time apart
are applied one after the other.

In the cycle in which the local counter reads A, the rate is loaded and the
phase error e = target − NT is taken, with NT the network time of that
cycle.

* Unlocked, the fit steps network time onto the line through the target.
  The apply cycle itself still shows the old value, and the next cycle
  (local time A + 1) shows the target + 1 + the new rate, exactly as if
  the edge with local time A had carried the target. Lock is set when n is
  at least 2. A fit
  with n = 1 steps but leaves the node unlocked, because its rate is not yet
  known. Every step raises TIME_STEP and disarms both compare channels.
* Locked, e is slewed. For 2\ :sup:`SLEW_SHIFT` ticks the slew term
  e >> SLEW_SHIFT (arithmetic), clamped to ±SLEW_MAX * 2\ :sup:`-24`, is added
  to the rate. What the clamp leaves is corrected by the next fit. A locked
  node never steps, and its network time never decreases.
* LOCK is raised when lock is set.
* PHASE_ERR holds e of the last applied fit, in 1/64 tick, saturated to 32
  bits.

STATUS.IN_SYNC belongs to the timebase and STATUS.ROLE to the flood
protocol, so a node that was just disabled reads ROLE unsynced while
IN_SYNC can still be set. The node is in sync when it is locked and the last |e| was at most
PHASE_ALARM ticks. A step counts as a phase error of zero for this test,
because the network time then equals the target, while PHASE_ERR still
shows the e that was stepped out. A slew starts 2 + SLEW_SHIFT cycles after
the apply and runs for 2\ :sup:`SLEW_SHIFT` ticks. The cycle of the apply
advances the network time by 1 + the new rate, and a new apply ends a slew
in progress. A step and a CMP_CTRL arm write in the same cycle leave both
channels disarmed. A fit with |e| above PHASE_ALARM while locked raises
PHASE_ALARM, keeps slewing, and takes the node out of sync, so it stops
relaying and cannot promote itself. It stays out of sync until a later fit
is within the limit or the host relocks.

Relock and the phase alarm
~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing CTRL.RELOCK clears lock. The next fit then steps. Your software
should answer PHASE_ALARM with a relock: this is how a node follows a new
root whose time is far from its own (a rebooted gateway, or two meshes that
merge) without ever stepping while locked. If the relock is written in the
cycle in which a fit applies, the fit is applied with the lock state from
before the write, and the node is unlocked afterwards.

A node that becomes root sets lock without a step if it is not locked, since
its own time is then network time. A relock written while the node is root
clears lock for one cycle only.

Local counter preset
~~~~~~~~~~~~~~~~~~~~

Writing PRESET_HI loads the local counter with {PRESET_HI[15:0],
PRESET_LO} if the block is disabled. The counter reads the new value in the
cycle after the write's access phase. A write while enabled is ignored.

Compare channels and pulse
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of the two compare channels holds a 48-bit value C in whole ticks of
network time, a period and an armed bit. An armed channel fires in the
first cycle in which the network time plus ½ tick has reached C, tested as
the modular difference (NT + ½ − C) mod 2\ :sup:`48` being below
2\ :sup:`47`. This is the edge nearest to the instant at which the network
time reaches C, within half a tick. Because the network time can advance by
two ticks in one cycle, the test never misses C.

* At a fire, C is reloaded with C + period. A period of zero disarms the
  channel instead.
* A fire raises CMP0 or CMP1.
* A fire of channel 0 drives ``tsu_pin_pulse`` high from the edge of the
  fire for PULSE_WIDTH cycles. A fire while the pulse is high restarts it. A
  width of zero gives no pulse.
* A CMP_CTRL write with SELECT0 and SELECT1 both clear sets both armed
  bits to the written ARM bits. A write with either SELECT bit set changes
  only the selected channels, so one channel can be armed or disarmed
  without a read-modify-write that would arm the other again.
* A one-shot channel that is armed again by a CMP_CTRL write in its fire
  cycle fires again in the next cycle, because its value has already been
  reached.
* A write of CMPn_LO or CMPn_HI in the cycle in which channel n fires is
  applied after the reload, so the written word replaces that word of the
  reloaded value. A CMP_CTRL write that applies to channel n (SELECTn set,
  or both SELECT bits clear) in its fire cycle sets the armed bit to the
  written value. A channel that the write does not apply to fires as if
  there were no write.
* A step disarms both channels, so re-arm them after TIME_STEP.

TSCH time port
--------------

Four outputs give a TSCH scheduler the network time and the sync state of
the node. Each is driven from a flop and is zero while the synchronized
reset is asserted. The table gives the value of each output in a cycle c.

.. list-table::
   :header-rows: 1

   * - output
     - value in cycle c
   * - ``tsu_tsch_network_time``
     - the whole ticks of the network time of cycle c, that is bits 47:0 of
       the integer part of the network-time register in the same cycle
       (the value a read of NT_LO and NT_HI would show)
   * - ``tsu_tsch_step``
     - high when cycle c is the first cycle of a stepped network time
   * - ``tsu_tsch_sync``
     - STATUS.IN_SYNC, or STATUS.ROLE equal to root, as they read in cycle
       c − 1
   * - ``tsu_tsch_sync_frame``
     - high when cycle c is the second cycle after the last byte of a
       received sync frame

The network time output advances by 0, 1 or 2 ticks from one cycle to the
next, except into a cycle in which ``tsu_tsch_step`` is high. After reset
it equals the local time, because both are zero in the first cycle out of
reset and advance by one tick per cycle until the first fit applies.

A fit that applies while the node is unlocked, in the cycle with local time
A, steps the network time (see "Fits and lock"). ``tsu_tsch_step`` is high
for one cycle, in the cycle with local time A + 1, which is the first cycle
that shows the stepped value. Every fit that raises TIME_STEP gives the
strobe, also when the step leaves the network time on the line it was on,
and the TIME_STEP bit is set one cycle after the strobe. A step happens
before the first lock and after a relock, so the strobe never follows a
cycle in which LOCKED was set.

``tsu_tsch_sync`` follows the status bits one cycle later. A fit that locks
in the cycle with local time A sets LOCKED and IN_SYNC from A + 1, and the
flag rises at A + 2, one cycle after the step strobe. A relock whose access
phase is in cycle R clears the flag from R + 2, and a fit with a phase
alarm in cycle A from A + 2. At the root the flag stays high, also while a
phase alarm from before keeps IN_SYNC low and in the one cycle in which a
relock clears lock. Note that the flag can stay high while the block is
disabled, because the timebase keeps its lock.

For a frame whose last PSDU byte (the second FCS byte) is on the RX port in
cycle t, ``tsu_tsch_sync_frame`` is high for one cycle, in cycle t + 2, when
the frame is a sync frame as defined in "Frames" and enable is set in
cycles t and t + 1. Cycle t + 2 is the cycle in which the flood protocol
classifies the frame. The hop field, the acceptance table, the start-up
and the stamp queue play no part, so a sync frame at or above HOP_LIMIT,
one that carries the node's own ID as root, and one that the flood rules
drop or ignore all give the strobe. A frame that fails its FCS, is
truncated, has another length or does not match the template gives none.

Flood protocol
--------------

Roles and state
~~~~~~~~~~~~~~~

The node is unsynced, a follower or the root. It keeps the root ID, the
newest accepted sequence, the parent's address and hop count, and a root
epoch. Every change of root, and every return to unsynced, increments the
epoch, flushes the regression table, abandons a fit in progress, drops a
pending fit in the timebase, cancels a pending relay and raises
ROOT_CHANGE. The node's own hop count is the parent's hop plus one, and 0
at the root.

Accepting sync frames
~~~~~~~~~~~~~~~~~~~~~

A received sync frame whose hop is below HOP_LIMIT is handled by the first
matching row below. Sequences are compared as 16-bit serial numbers: s is
newer than the current sequence c when (s − c) mod 2\ :sup:`16` is between
1 and 32767. A frame with hop at or above HOP_LIMIT is treated as a non-sync
frame.

.. list-table::
   :header-rows: 1

   * - condition
     - action
   * - root ID equals own node ID
     - drop and count
   * - unsynced, or root ID lower than the current root ID
     - adopt the root, new epoch, new parent, take the point, schedule a
       relay; a root demotes itself to follower
   * - root ID higher than the current root ID
     - drop and count
   * - same root, newer sequence, and the sender is the parent, or its hop
       is at most the parent's hop, or the parent is stale
     - accept: new parent, take the point, schedule a relay
   * - same root, newer sequence, other sender
     - drop
   * - same root, same sequence
     - no point and no relay; a sender with a hop lower than the parent's
       becomes the parent
   * - same root, older sequence
     - drop and count

The parent is stale once the flood timer, started at the last accepted or
adopted sync, has counted 2 × SYNC_PERIOD unit boundaries (see Flood
timers). A received sync is classified in the second cycle after its last
byte, and the parent-stale test uses the timer of that cycle. A parent never becomes stale while SYNC_PERIOD is 2\ :sup:`23` or
more, because the timer saturates at 2\ :sup:`24` − 1. An accepted or
adopted sync raises SYNC_ACCEPT, updates LAST_HOP and LAST_CORR, and starts
the timer. Frames dropped and counted increment SYNC_DROP, and so does a
good sync frame whose stamp was no longer in the queue. A frame from
another sender with a newer sequence is dropped without a count, and a
frame with hop at or above HOP_LIMIT is ignored without a count. A sync
frame whose classification cycle falls within the start-up after enable
is set is ignored without a count. ROOT_ID keeps the last root while the node is unsynced.

Flood timers
~~~~~~~~~~~~

SYNC_PERIOD and ROOT_TIMEOUT count units of 256 ticks (3.2 us at 80 MHz).
The units come from an 8-bit prescaler that is zero in the first cycle
after reset and increments in every cycle, whether the block is enabled or
not. A preset of the local counter does not change it, so it equals bits
7:0 of the local counter until the first preset. A cycle in which the
prescaler reads 255 is a unit boundary.

The flood timer is started in a cycle c and counts the unit boundaries in
the cycles after c. It is expired in every cycle in which its count is at
least its limit, so with a limit of N units it expires in the cycle after
the Nth of these boundaries, or in cycle c + 1 when N is 0, and it stays
expired until it is started again. A limit lowered below the count by a
register write makes the timer expire in the cycle after the write's
access phase. Its limit is SYNC_PERIOD at the root and
ROOT_TIMEOUT otherwise. It saturates at 2\ :sup:`24` − 1 units. The timer
is started in these cycles:

* the last cycle of the start-up after enable is set;
* the cycle in which a sync is accepted or adopted, which is the second
  cycle after the last byte of its frame;
* the cycle of a role change by timeout, election or promotion;
* the cycle of every root sync request.

Start-up takes the 35 cycles E to E + 34, where E is the cycle in which
enable is set. In cycle E the LFSR is loaded with NODE_ID (1 if NODE_ID is
0). It advances by one step in each of the cycles E + 1 to E + 34, and the
step in cycle E + 34 is the first election stagger draw. The timer is
started in cycle E + 34. Clearing enable during the start-up ends it, and
setting enable again starts a new one.

The relay backoff and the election stagger are not counted in units. They
keep their own tick counter, which starts at the cycle given for each below
and counts max(1, BACKOFF_UNIT) ticks per drawn slot.

Timeouts, election and promotion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A follower whose timer expires, because it accepted nothing for
  ROOT_TIMEOUT units, becomes root if CTRL.ROOT_ELIGIBLE is set. Otherwise
  it becomes unsynced and draws a new stagger in that cycle.
* An unsynced root-eligible node becomes root in cycle d + k ×
  max(1, BACKOFF_UNIT), where d is the cycle in which its timer expires and
  k is its latest stagger draw masked to BACKOFF_EXP bits. The timer was
  started at the end of the start-up or in the cycle in which the node
  timed out to unsynced. A node that is made root-eligible after cycle
  d + k × max(1, BACKOFF_UNIT) becomes root in the cycle after the CTRL
  write's access phase, and one made eligible between d and that cycle
  becomes root at d + k × max(1, BACKOFF_UNIT). Two nodes that elect
  themselves at once are settled by the lower-ID rule.
* A root-eligible follower whose node ID is lower than the root's promotes
  itself to root once it is in sync and has accepted eight points from that
  root, counting the point with which the root was adopted.
* A new root continues the sequence: its first sync carries the newer of
  the newest accepted sequence and the last sequence it sent itself as root,
  plus one, and is requested in the first cycle in which it is root. A node
  that was root before and is elected again therefore never repeats a
  sequence that its followers have already accepted from it.

Sending
~~~~~~~

The root requests a sync in the cycle in which it becomes root and then in
every cycle in which its timer expires, with the next sequence, hop 0 and
no backoff. Each request starts the timer, and expiry follows a unit
boundary, so every request after the first comes exactly SYNC_PERIOD × 256
ticks after the one before. Program SYNC_PERIOD to at least 1. A sync not yet
sent when the next one is requested is replaced by it. Whether a waiting sync
that the TX builder takes in the cycle of the next request, or in the cycle
before it, is replaced or sent first is not specified; if it is sent, the new
sync follows it.

An accepted or adopted sync schedules a relay with the frame's hop + 1 and
its correction, if hop + 1 is below HOP_LIMIT. A later parent switch does
not change a pending relay. The relay waits until the timebase has applied
the fit of its own point, and then for a backoff of (LFSR draw masked to
BACKOFF_EXP bits) × max(1, BACKOFF_UNIT) ticks counted from that cycle. The
backoff starts at the fit because every node applies its fit a fixed time
after the frame, so a backoff counted from the frame would end before the
fit and sibling relays would leave in the same cycle. The request is
released when the backoff has expired and the node is in sync, tested from
two cycles after the expiry on; valid rises in the cycle after the first
such cycle in sync. A relay whose fit is dropped, or whose epoch ends, is
dropped with it. A newer accepted sequence replaces a pending relay. If the
older relay is already committed, it completes or aborts without retry, and
the new one is requested after it ends.

An accepted sequence that gets no relay, because of the hop limit or
because the relay memory refuses it, still cancels the pending relay of the
older sequence. A relay whose fit applies while the node is not in sync (a
one-point step, or a phase alarm) is dropped, because no later event would
release it.

The node remembers the root and sequence of the last relay it committed,
from the cycle in which the relay is committed. A retry writes the same
values again, and a root sync is never remembered. The memory refuses an
accepted or adopted sync of the remembered root whose sequence is not newer
than the remembered one in the serial sense above, and a refused sync
schedules no relay. The test is made in the classification cycle against
the memory of that cycle, and it does not depend on the hop limit. A reset
clears the memory, and so does the fourth refusal in a row within one
epoch (see below).
Epochs, role changes and enable do not touch it. Within one root a node
therefore never relays a sequence twice, however late a copy of it arrives,
provided that the root's sequence has advanced by less than 32,768 since
the node relayed it, because serial comparison only orders sequences within
half of the sequence space, and provided that refusals have not cleared the
memory since. A copy can only be relayed again if the node has since
committed a relay of another root and become unsynced (by a timeout or by
clearing enable), if refusals have cleared its memory, or if it has been
reset. To keep at most one relay per sequence in these cases, you must
ensure both of the following:

* every copy of a sync frame that reaches a node ends within ROOT_TIMEOUT
  − 1 units after the end of the first copy of the same root and sequence
  that reached it;
* a node is kept disabled for at least ROOT_TIMEOUT units after its enable
  is cleared and after a reset.

A timeout to unsynced comes more than ROOT_TIMEOUT − 1 units after the
node's last accepted sync, because the timer counts whole unit boundaries,
so the first condition covers it.

A root that restarts from reset begins again at sequence 1, and its new
sequences are refused by the memory of every node that relayed a newer one.
A sequence is therefore a root ID and a number within one run of that root
since its reset, and one relay per sequence holds for each run. The two
conditions above concern late copies within a run.
A node tells such a restart from late copies by the number of refusals in a
row. It counts the syncs that the memory refuses, and the fourth refusal in
a row within one epoch clears the memory, so the next sync of that root
that the node accepts or adopts is not refused. The fourth refused sync
itself gets no relay. An accepted or adopted sync that the memory does not
refuse, a committed relay, every new epoch and a reset start the count
again. A sync that adopts a root starts a new epoch, and its refusal is the
first of that epoch. Setting enable does not touch the count, and neither
does a sync that is ignored, dropped or only changes the parent. A sync
classified in the cycle before a relay is committed is tested against the
memory before that relay, and the commit starts the count again, so a
refusal in that cycle neither counts nor clears the memory.

Within one adoption of a root every accepted sequence is newer than the one
before. A sync of the remembered root is therefore refused only in a later
adoption of that root than the one in which the node committed the
remembered relay (after a timeout, with enable cleared, or through another
root), or when the root's sequence has advanced by 32,768 or more since
that relay. A node that adopts a restarted root relays again at the latest
from the fifth sync of that root that it accepts or adopts in one epoch,
that is with no timeout, disable or sync of another root in between. A
node k hops from the root first hears the restarted root's sync
4(k − 1) + 1 and relays from sync 4k + 1, so a mesh of depth D is relaying again after 4D + 1 sync periods
when none is lost. Note that a locked follower takes the restarted root's
network time, which starts again near zero, as a phase error, and that it
relays only after your software has answered PHASE_ALARM with a relock (see
"Relock and the phase alarm"). Because every epoch starts the count
again, only four refusals within one adoption of the remembered root clear
the memory. Under the two conditions above no copy is taken in a later
adoption than the relay it repeats, so late copies are never refused, and
the refusals that clear the memory come from a restarted root or from a
sequence that has advanced by 32,768 or more.

A CCA abort retries the same frame after a new backoff. The retry is
decided, and its backoff drawn, in the cycle after the one in which
``radio_tsu_cca_abort`` is sampled, and its backoff is counted from the
cycle of the abort. A committed frame gets no retry once its send slot has
been replaced or dropped, that is after a newer accepted sync, a new epoch
(an adopted root, a timeout, a demotion or enable cleared) or a dropped fit,
and this holds when that event falls in the cycle of the abort or in the
cycle after it. A node that stops being root therefore never retries its own
root sync, and at most one LFSR draw is taken in any cycle. A relay retry is released like a relay, and a
root sync retry waits only for its backoff. After MAX_RETRIES retries the
frame is dropped and TX_FAIL is raised. At most one relay per sequence
completes. A root sync raises ``tsu_radio_tx_valid`` two cycles after its
request, and a root sync retry three cycles after its backoff expires.

The LFSR is 16 bits with the polynomial x\ :sup:`16` + x\ :sup:`14` +
x\ :sup:`13` + x\ :sup:`11` + 1. One step shifts it left and feeds bits 15,
13, 12 and 10, XORed, into bit 0. Outside the start-up, every draw advances
it by one step and uses the new state, masked to its low BACKOFF_EXP bits.
There is at most one draw per cycle. Draws are taken for:

* the election stagger, at the end of every start-up, whether the node is
  root-eligible or not, and when a follower times out to unsynced;
* a relay backoff, when the relay is scheduled at the accepted frame, even
  if the relay is dropped later;
* a retry backoff, in the cycle after the abort.

Because of the 34 steps of the start-up, a stagger of two or more bits
depends on every bit of NODE_ID. For every BACKOFF_EXP e from 1 to 5 the
first staggers of node IDs 1 to 64 take all 2\ :sup:`e` values, and among
the 256 node IDs that share any one low byte no first stagger is drawn by
more than 256/2\ :sup:`e` + 1 of them. Two nodes that draw the same stagger
and are enabled together can still elect themselves in the same cycle, in
which case a cold start takes one more ROOT_TIMEOUT.

Regression and fit timing
-------------------------

Every accepted point is the RX stamp x of the sync frame and its time field
T. The regression keeps up to eight points of the current epoch and fits a
line T − x = a + b·(x − x\ :sub:`new`) relative to the newest point. The
rate is b and the target is A + o\ :sub:`new` + a + b·(A − x\ :sub:`new`),
with o = T − x.

* A point's fit is applied at local time L + 4003, where L is the local time
  of the frame's last PSDU byte. A newer point restarts the fit, so only the
  newest fit is applied.
* Points older than AGE_LIMIT × 2\ :sup:`16` ticks relative to the newest
  are dropped first. The test is made on x truncated to units of 2\ :sup:`7`
  ticks, so a point is dropped when ⌊x\ :sub:`new`/2\ :sup:`7`⌋ − ⌊x/2\ :sup:`7`⌋
  exceeds AGE_LIMIT × 2\ :sup:`9`, which keeps the limit to within
  128 ticks. Every AGE_LIMIT above 0x2_0000 acts as 0x2_0000
  (2\ :sup:`33` ticks, about 107 s), the largest age that the fit's x
  differences hold. An AGE_LIMIT write takes effect at the next age test of
  a running fit. If the refit after a suspect newest point then finds no
  point left, the fit is dropped (FIT_DROP) and the suspect is let go at the
  next point.
* Offsets are compared in 1/64 tick, as ⌊T × 64⌋ − x × 64 modulo
  2\ :sup:`54`, with differences taken as signed. A point whose offset
  differs from the newest by 2\ :sup:`31`/64 ticks (about 0.42 s) or more
  is dropped.
* When a new point's offset differs from the offset of the point written
  before it by 2\ :sup:`32`/64 ticks (about 0.84 s) or more, the older
  points are flushed from the table before its fit and the new point is
  kept, as after an
  epoch change but without one. This happens when a root restarts with its
  network time near zero while its sequence still counts as newer, so that
  its syncs are accepted in the same epoch.
* The fit uses x in the same units of 2\ :sup:`7` ticks and the offsets in
  1/64 tick. For points at least 1 s apart, the rate and the target then
  agree with a float64 least-squares fit of the exact points to within the
  numerics targets (rate within 0.01 ppm, offset 10 s ahead within 2 ns, at
  ±40 ppm). Closer points lose accuracy to the 128-tick unit of x, for
  example about 0.14 ppm of rate for points 125 us apart.
* With n = 1 the rate of the last delivered fit is kept (zero after reset,
  and kept across an epoch change) and only the offset is fitted. The same
  holds for n ≥ 2 points whose ⌊x/2\ :sup:`7`⌋ are all equal, because they
  have no spread at the resolution of the fit.
* The table is a circular buffer of eight slots. A point removed as an
  outlier or by age leaves its slot empty until the circular write reaches
  it again, so a fit can use fewer than eight points although eight were
  received.
* With n ≥ 4, the point with the largest residual is examined, with
  residuals taken in units of 1/64 tick. If its residual exceeds
  OUTLIER_LIMIT (1/64 tick), it is removed and the line is refitted once.
  If that point is the newest, it is kept aside as a suspect and the fit
  uses the older points. If the next newest point is also the worst
  outlier while a suspect is kept, the older points are dropped and the
  line is fitted to the suspect and the newest point. Otherwise the
  suspect is discarded. A fit made without a suspect newest point is
  delivered normally and carries that point's id, so the point's relay is
  released by it.
* A fit whose rate does not fit the 30-bit field is dropped, counted in
  FIT_DROP and raises FIT_DROP. Its relay is dropped. A point that is
  rejected so that no fit results (its offset out of range) is handled
  the same way.

Registers
---------

Registers are 32 bits wide and are decoded by word index, from PADDR[7:2].
An access with any of PADDR[11:8] set, or to a word not listed below, gives
PSLVERR, reads zero and changes nothing. PADDR[1:0] are ignored. Reserved
bits read as zero and ignore writes, and writes to read-only fields are
ignored. Write reserved bits as zero, because a later field may take them
over (CMP_CTRL's SELECT bits were reserved before). A write to a
word sets all of its writable fields at once, so to change one field you
write back the others as you read them.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - reset
     - contents
   * - 0x000
     - ID
     - 0x4354_0200
     - identification and version
   * - 0x004
     - CTRL
     - 0
     - enable, root eligibility, relock, node ID
   * - 0x008
     - STATUS
     - 0
     - lock, role, table, hop and root of the node
   * - 0x00C
     - IRQ_STATUS
     - 0
     - interrupt status bits, write one to clear
   * - 0x010
     - IRQ_ENABLE
     - 0
     - interrupt enable bits
   * - 0x014
     - NT_LO
     - 0
     - live network time 31:0, reading takes the snapshot
   * - 0x018
     - NT_HI
     - 0
     - snapshot network time 63:32
   * - 0x01C
     - LOCAL_LO
     - 0
     - snapshot local time 31:0
   * - 0x020
     - LOCAL_HI
     - 0
     - snapshot local time 47:32
   * - 0x024
     - PRESET_LO
     - 0
     - local counter preset 31:0
   * - 0x028
     - PRESET_HI
     - 0
     - local counter preset 47:32, a write loads the counter
   * - 0x02C
     - RATE
     - 0
     - current rate
   * - 0x030
     - PHASE_ERR
     - 0
     - phase error of the last fit
   * - 0x034
     - TX_LATENCY
     - 0
     - TX latency
   * - 0x038
     - RX_LATENCY
     - 0
     - RX latency
   * - 0x03C
     - HOP_COMP
     - 0
     - hop compensation
   * - 0x040
     - SYNC_PERIOD
     - 0x0004_C4B4
     - root sync period
   * - 0x044
     - ROOT_TIMEOUT
     - 0x0017_D784
     - root timeout
   * - 0x048
     - BACKOFF
     - 0x0834_0050
     - backoff, retries and hop limit
   * - 0x04C
     - AGE_LIMIT
     - 0x0001_DCD6
     - age limit of table points
   * - 0x050
     - LIMITS
     - 0x0050_0200
     - outlier limit and phase alarm
   * - 0x054
     - SLEW
     - 0xFFFF_000C
     - slew shift and maximum
   * - 0x058 to 0x064
     - TMPL0 to TMPL3
     - 0
     - header template bytes
   * - 0x068
     - TMPL_CFG
     - 0
     - template mask, length and source offset
   * - 0x06C
     - STAMP_LO
     - 0
     - stamp queue head 31:0
   * - 0x070
     - STAMP_HI
     - 0
     - stamp queue head 53:32, tag, direction, valid
   * - 0x074
     - STAMP_POP
     - 0
     - a write removes the head
   * - 0x078
     - CMP0_LO
     - 0
     - compare channel 0 value 31:0
   * - 0x07C
     - CMP0_HI
     - 0
     - compare channel 0 value 47:32
   * - 0x080
     - CMP0_PERIOD
     - 0
     - compare channel 0 reload period
   * - 0x084
     - CMP1_LO
     - 0
     - compare channel 1 value 31:0
   * - 0x088
     - CMP1_HI
     - 0
     - compare channel 1 value 47:32
   * - 0x08C
     - CMP1_PERIOD
     - 0
     - compare channel 1 reload period
   * - 0x090
     - CMP_CTRL
     - 0
     - compare channel arm bits
   * - 0x094
     - PULSE_WIDTH
     - 0
     - pulse width
   * - 0x098
     - LAST_HOP
     - 0
     - hop count of the last accepted sync
   * - 0x09C
     - LAST_CORR
     - 0
     - path correction of the last accepted sync

The fields are listed below. Access is RO (read only), RW (read and
write), W1C (read, and a one written clears the bit) or WO (write only,
reads zero).

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - access
     - reset
     - meaning
   * - ID
     - 31:16
     - DEVICE
     - RO
     - 0x4354
     - block identification
   * - ID
     - 15:8
     - MAJOR
     - RO
     - 2
     - major version of the register map
   * - ID
     - 7:0
     - MINOR
     - RO
     - 0
     - minor version
   * - CTRL
     - 0
     - ENABLE
     - RW
     - 0
     - block enable, see "Enable"
   * - CTRL
     - 1
     - ROOT_ELIGIBLE
     - RW
     - 0
     - the node may become root
   * - CTRL
     - 2
     - RELOCK
     - WO
     - 0
     - writing 1 clears lock, see "Relock and the phase alarm"
   * - CTRL
     - 31:16
     - NODE_ID
     - RW
     - 0
     - node ID, also the source address of sent frames
   * - STATUS
     - 0
     - LOCKED
     - RO
     - 0
     - the timebase is locked
   * - STATUS
     - 1
     - IN_SYNC
     - RO
     - 0
     - locked and the last \|e\| within PHASE_ALARM
   * - STATUS
     - 3:2
     - ROLE
     - RO
     - 0
     - 0 unsynced, 1 follower, 2 root
   * - STATUS
     - 7:4
     - TABLE_POINTS
     - RO
     - 0
     - points in the regression table
   * - STATUS
     - 15:8
     - HOP
     - RO
     - 0
     - parent's hop + 1 as follower, 0 otherwise
   * - STATUS
     - 31:16
     - ROOT_ID
     - RO
     - 0
     - ID of the current root
   * - IRQ_STATUS
     - 15:0
     - (bits)
     - W1C
     - 0
     - interrupt status, see "Interrupts"
   * - IRQ_ENABLE
     - 15:0
     - (bits)
     - RW
     - 0
     - interrupt enable, same bit positions
   * - NT_LO
     - 31:0
     - NT_LO
     - RO
     - 0
     - live network time 31:0 (16 fraction bits)
   * - NT_HI
     - 31:0
     - NT_HI
     - RO
     - 0
     - snapshot network time 63:32 (whole ticks 47:16)
   * - LOCAL_LO
     - 31:0
     - LOCAL_LO
     - RO
     - 0
     - snapshot local time 31:0, ticks
   * - LOCAL_HI
     - 15:0
     - LOCAL_HI
     - RO
     - 0
     - snapshot local time 47:32
   * - PRESET_LO
     - 31:0
     - PRESET_LO
     - RW
     - 0
     - local counter preset 31:0
   * - PRESET_HI
     - 15:0
     - PRESET_HI
     - WO
     - 0
     - local counter preset 47:32, see "Local counter preset"
   * - RATE
     - 31:0
     - RATE
     - RO
     - 0
     - current rate, signed, 2\ :sup:`-40` per tick, sign-extended from
       30 bits
   * - PHASE_ERR
     - 31:0
     - PHASE_ERR
     - RO
     - 0
     - e of the last fit, signed, 1/64 tick, saturated
   * - TX_LATENCY
     - 23:0
     - TX_LATENCY
     - RW
     - 0
     - TX latency, 1/64 tick
   * - RX_LATENCY
     - 23:0
     - RX_LATENCY
     - RW
     - 0
     - RX latency, 1/64 tick
   * - HOP_COMP
     - 15:0
     - HOP_COMP
     - RW
     - 0
     - hop compensation, 1/64 tick
   * - SYNC_PERIOD
     - 23:0
     - SYNC_PERIOD
     - RW
     - 312,500
     - period of the root's syncs, a count of 256-tick units (3.2 us),
       default 1 s
   * - ROOT_TIMEOUT
     - 23:0
     - ROOT_TIMEOUT
     - RW
     - 1,562,500
     - root timeout, a count of 256-tick units (3.2 us), default 5 s
   * - BACKOFF
     - 15:0
     - BACKOFF_UNIT
     - RW
     - 0x50
     - backoff unit, ticks
   * - BACKOFF
     - 19:16
     - BACKOFF_EXP
     - RW
     - 4
     - backoff window exponent
   * - BACKOFF
     - 23:20
     - MAX_RETRIES
     - RW
     - 3
     - retries after a CCA abort
   * - BACKOFF
     - 31:24
     - HOP_LIMIT
     - RW
     - 8
     - hop limit
   * - AGE_LIMIT
     - 19:0
     - AGE_LIMIT
     - RW
     - 0x1_DCD6
     - units of 2\ :sup:`16` ticks (default about 100 s), and values
       above 0x2_0000 act as 0x2_0000
   * - LIMITS
     - 15:0
     - OUTLIER_LIMIT
     - RW
     - 512
     - 1/64 tick (default 100 ns)
   * - LIMITS
     - 31:16
     - PHASE_ALARM
     - RW
     - 80
     - ticks
   * - SLEW
     - 4:0
     - SLEW_SHIFT
     - RW
     - 12
     - the slew lasts 2\ :sup:`SLEW_SHIFT` ticks
   * - SLEW
     - 31:16
     - SLEW_MAX
     - RW
     - 0xFFFF
     - slew clamp, 2\ :sup:`-24` per tick
   * - TMPL0 to TMPL3
     - 31:0
     - template bytes
     - RW
     - 0
     - byte 4k+j in bits 8j+7:8j of TMPLk
   * - TMPL_CFG
     - 15:0
     - TMPL_MASK
     - RW
     - 0
     - bit i set compares template byte i
   * - TMPL_CFG
     - 20:16
     - TMPL_LEN
     - RW
     - 0
     - template length in bytes
   * - TMPL_CFG
     - 27:24
     - SRC_OFFSET
     - RW
     - 0
     - header offset of the 2-byte source address
   * - STAMP_LO
     - 31:0
     - STAMP_LO
     - RO
     - 0
     - head stamp 31:0
   * - STAMP_HI
     - 21:0
     - STAMP_HI
     - RO
     - 0
     - head stamp 53:32
   * - STAMP_HI
     - 27:24
     - TAG
     - RO
     - 0
     - frame tag of the head, 0 for TX
   * - STAMP_HI
     - 28
     - TX
     - RO
     - 0
     - the head is a TX stamp
   * - STAMP_HI
     - 31
     - VALID
     - RO
     - 0
     - a head is present
   * - STAMP_POP
     - 31:0
     - STAMP_POP
     - WO
     - 0
     - any write removes the head
   * - CMP0_LO, CMP1_LO
     - 31:0
     - value 31:0
     - RW
     - 0
     - compare value, ticks
   * - CMP0_HI, CMP1_HI
     - 15:0
     - value 47:32
     - RW
     - 0
     - compare value, ticks
   * - CMP0_PERIOD, CMP1_PERIOD
     - 31:0
     - period
     - RW
     - 0
     - reload period, ticks, 0 for one shot
   * - CMP_CTRL
     - 0
     - ARM0
     - RW
     - 0
     - channel 0 armed, cleared by a one-shot fire or a step
   * - CMP_CTRL
     - 1
     - ARM1
     - RW
     - 0
     - channel 1 armed, cleared by a one-shot fire or a step
   * - CMP_CTRL
     - 2
     - SELECT0
     - WO
     - 0
     - with SELECT1, the channels that a write changes (none set: both)
   * - CMP_CTRL
     - 3
     - SELECT1
     - WO
     - 0
     - see SELECT0
   * - PULSE_WIDTH
     - 15:0
     - PULSE_WIDTH
     - RW
     - 0
     - pulse width, cycles
   * - LAST_HOP
     - 7:0
     - LAST_HOP
     - RO
     - 0
     - hop field of the last accepted sync
   * - LAST_CORR
     - 31:0
     - LAST_CORR
     - RO
     - 0
     - correction field of the last accepted sync, signed 16.16 ticks

The template bytes, TMPL_CFG, HOP_COMP and the TX and RX latencies are read
while a frame is handled, so change them only while the block is disabled.
The other configuration fields take effect in the cycle after the write.
A CTRL write that sets ENABLE seeds the LFSR with the NODE_ID of the same
write. To relock, write CTRL with RELOCK set and the other fields as read.

Reading NT_LO returns the live network time and, in the same cycle, copies
the network time and the local time into the snapshot that NT_HI,
LOCAL_LO and LOCAL_HI return. The snapshot belongs to the edge that ends
the access phase of the NT_LO read.

Interrupts
~~~~~~~~~~

``tsu_host_irq`` is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. Each unit reports its events from a register, and the status
bit is set in the cycle after the report. For the timebase events (LOCK,
PHASE_ALARM, TIME_STEP, CMP0, CMP1) the bit is therefore set two cycles
after the apply or fire cycle, and the step is visible in NT_LO one cycle
before its interrupt. A write-one-to-clear in the cycle in which the bit is
set again leaves it set. An IRQ_ENABLE write takes effect on
``tsu_host_irq`` in the cycle after its access phase.

The block keeps no event counters. Every event that this specification
says is counted sets its bit below instead. A bit records that at least
one such event happened since it was last cleared, so two events that
come before your handler clears the bit are seen as one. Back-to-back
frames can raise FCS_ERROR or SYNC_DROP about 24 cycles apart, so a
handler that counts these bits gives a lower bound.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - LOCK
     - lock is set
   * - 1
     - PHASE_ALARM
     - a locked fit had \|e\| above PHASE_ALARM
   * - 2
     - TIME_STEP
     - a fit stepped the network time
   * - 3
     - CMP0
     - compare channel 0 fired
   * - 4
     - CMP1
     - compare channel 1 fired
   * - 5
     - ROOT_CHANGE
     - the epoch changed
   * - 6
     - TX_FAIL
     - a frame was dropped after MAX_RETRIES retries
   * - 7
     - STAMP_READY
     - a stamp entry became ready
   * - 8
     - STAMP_OVERFLOW
     - a ready entry was overwritten
   * - 9
     - FIT_DROP
     - a fit was dropped (rate outside the field, or point rejected)
   * - 10
     - SYNC_ACCEPT
     - a sync frame was accepted
   * - 11
     - FCS_ERROR
     - a frame failed its FCS or was truncated
   * - 12
     - TX_DONE
     - a frame was sent completely
   * - 13
     - CCA_ABORT
     - a TX attempt ended by cca_abort
   * - 14
     - SYNC_DROP
     - a sync frame was dropped and counted by the flood rules
   * - 15
     - RADIO_ERROR
     - a radio strobe was ignored and counted (see "Radio interface")

Enable
------

Enable is set, or cleared, only by a CTRL write that changes
CTRL.ENABLE. A CTRL write that leaves it as it was, such as a relock or a
change of ROOT_ELIGIBLE while enabled, starts no start-up and ends no
epoch. Setting CTRL.ENABLE starts the node unsynced and seeds the LFSR.
Clearing it (which increments the epoch even if the node was already
unsynced):

* makes the node unsynced with a new epoch, which flushes the table, drops
  any pending fit and cancels a pending relay or sync;
* frees every stamp entry and abandons a frame being received;
* leaves the timebase running with its lock, rate and compare channels;
* lets a committed TX frame finish by completion or cca_abort, with its TX
  time capture intact. No retry follows.

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - result
   * - FCS failure or truncated frame
     - stamp freed, no point, no relay, FCS_ERROR
   * - sync frame with a bad length or hop at or above HOP_LIMIT
     - treated as a non-sync frame, stamp kept for the host
   * - CCA abort
     - TX stamp freed, CCA_ABORT, retry after a new backoff, TX_FAIL
       after MAX_RETRIES
   * - tx_start or cca_abort with no committed frame, second tx_start, late
       cca_abort
     - ignored, RADIO_ERROR
   * - point during a fit
     - fit restarted with the new point
   * - fit with a rate outside the field
     - dropped, FIT_DROP
   * - phase error above PHASE_ALARM while locked
     - PHASE_ALARM, slewing continues, out of sync until a fit within the
       limit or a relock
   * - stamp queue full
     - oldest ready entry overwritten, STAMP_OVERFLOW
   * - root change
     - new epoch, table flushed, fit abandoned, relay cancelled, ROOT_CHANGE

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests in one cycle
     - outcome
   * - relock write and a fit applying
     - fit applied with the old lock state, unlocked afterwards
   * - stamp pop and an entry becoming ready
     - the old head is popped, the new entry stays
   * - stamp pop and an allocation with no free entry
     - the pop frees the head first, no overflow
   * - W1C of an interrupt bit and its event
     - the bit stays set
   * - PRESET_HI write while enabled
     - ignored, counter not loaded
   * - compare value write and a fire of that channel
     - fire with the old value, the written word replaces its half of the
       reloaded value
   * - CMP_CTRL write and a fire
     - the armed bit of each channel the write applies to takes the written
       value, and an unselected channel fires as if there were no write
   * - new point and a fit in progress
     - the point is written, the fit restarts
   * - new fit and the pending fit applying
     - the pending fit applies, the new fit becomes pending
   * - newer sequence and a relay in backoff
     - the pending relay is replaced
   * - newer sequence and a committed relay
     - the committed frame ends normally, the new relay follows
   * - sync refused by the relay memory in the cycle before a relay is
       committed
     - the sync is tested against the memory before that relay, the memory
       takes the relay, and the refusal is not counted
   * - enable cleared and a request taken by the TX builder
     - the frame is committed and ends by completion or cca_abort, with no
       retry
   * - cca_abort and the time field reached
     - the abort wins, the frame ends
   * - cca_abort and tx_start
     - the abort wins, the tx_start is ignored
   * - SFD in the cycle after a frame's last byte
     - both frames are handled normally
   * - SFD and a byte
     - the byte belongs to the previous frame
   * - IRQ_ENABLE write and an event
     - the bit is set, and the interrupt follows the written enable
