Clarity-TSCH interface specification
====================================

Clarity-TSCH runs the TSCH mode of IEEE 802.15.4-2015 for one node in
hardware, on the same O-QPSK radio and the same 80 MHz clock as Clarity-TSU.
It takes its slot boundaries from the TSU's network time, walks two
slotframes of host-written links, hops channels, sends queued frames at the
slot's TX offset with ASN insertion, waits for the Enhanced ACK, retries with
TSCH CSMA-CA on shared cells, receives with address filtering and duplicate
rejection, and answers with an Enhanced ACK that carries a time correction.
The TSU's sync frames go on air through this block, in the cells of the
schedule that have the SYNC option. Your software queues frames, collects
received ones and joins the network. It is not in the loop of any slot.

This document describes what you see at the ports, in the registers and in
the packet RAM. It is complete enough to build a reference model from.
Internal structure is described only where it has a visible effect.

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
     - 80 MHz clock, the TSU's clock, one tick is 12.5 ns
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released through a two-flop
       synchronizer, shared with the TSU and the radio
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
     - low in reset and in the first cycle after it; in an access phase,
       low while a RAM window access waits and high otherwise; not
       specified outside access phases
   * - ``pslverr``
     - out
     - 1
     - error response for an unmapped address
   * - ``tsch_host_irq``
     - out
     - 1
     - interrupt, active high, level
   * - ``tsu_tsch_network_time``
     - in
     - 48
     - network time of the TSU, whole ticks
   * - ``tsu_tsch_sync``
     - in
     - 1
     - the TSU is locked and in sync, or root
   * - ``tsu_tsch_step``
     - in
     - 1
     - strobe with the first value of network time after a step
   * - ``tsu_tsch_sync_frame``
     - in
     - 1
     - strobe, the frame just received was a TSU sync frame
   * - ``tsu_tsch_tx_valid``
     - in
     - 1
     - the TSU offers a frame byte
   * - ``tsu_tsch_tx_data``
     - in
     - 8
     - TSU frame byte
   * - ``tsch_tsu_tx_ready``
     - out
     - 1
     - the radio takes the TSU's byte
   * - ``tsch_tsu_tx_start``
     - out
     - 1
     - the radio's tx_start, passed to the TSU while it owns the radio
   * - ``tsch_tsu_cca_abort``
     - out
     - 1
     - the radio's cca_abort while the TSU owns the radio, or the block's
       refusal of a TSU frame
   * - ``radio_tsch_sfd``
     - in
     - 1
     - RX SFD strobe, one cycle
   * - ``radio_tsch_rx_valid``
     - in
     - 1
     - RX byte strobe, one cycle per byte
   * - ``radio_tsch_rx_phr``
     - in
     - 1
     - marks the byte as the PHR
   * - ``radio_tsch_rx_data``
     - in
     - 8
     - RX byte
   * - ``tsch_radio_channel``
     - out
     - 4
     - channel index, 802.15.4 channel 11 + index
   * - ``tsch_radio_rx_on``
     - out
     - 1
     - the radio receives while high
   * - ``tsch_radio_tx_cca``
     - out
     - 1
     - the radio performs CCA before the frame whose valid rises
   * - ``tsch_radio_tx_valid``
     - out
     - 1
     - TX byte offered
   * - ``tsch_radio_tx_data``
     - out
     - 8
     - TX byte
   * - ``radio_tsch_tx_ready``
     - in
     - 1
     - the radio takes the byte in a cycle where valid and ready are high
   * - ``radio_tsch_tx_start``
     - in
     - 1
     - strobe, the radio begins sending the offered frame
   * - ``radio_tsch_cca_abort``
     - in
     - 1
     - strobe, CCA found the channel busy and the frame is not sent

Clock, reset and time conventions
---------------------------------

The block has no timer of its own. Every instant is a 48-bit value of
network time in ticks, and every comparison is a modular difference: an
instant I is reached in a cycle in which (NT − I) mod 2\ :sup:`48` is below
2\ :sup:`47`, where NT is ``tsu_tsch_network_time`` in that cycle. Network
time advances by 0, 1 or 2 ticks per cycle, so equality is never relied on.
Tick figures in this document are also cycle figures to within 0.5 %,
because network time runs at the clock rate plus the TSU's rate and slew.

The block acts on an instant two cycles after the first cycle in which it is
reached, and no instant is taken as reached in a cycle in which
``tsu_tsch_step`` is high. If c is the first cycle in which the instant is
reached, an output that the instant controls has its new value from cycle
c + 2. A condition that an instant tests, such as the sync flag at a TX or
ACK valid instant, is taken in the cycle before the block acts on the instant
(c + 1). An instant that is already reached when the block computes it is
acted on as soon as it is computed. The prefetch cycle P of a slot is
c + 1, where c is the first cycle in which its prefetch instant is reached.
A slot start is the exception to the two-cycle rule: if S is the first cycle
in which a slot's start instant is reached, the channel, the ASN, the slot's
RX context and the cut of the slot that ends there all take effect from
S + 1.

A host command (a register write that asks for an action, such as RUN,
QUEUE, FREE, a neighbor write, an LFSR_SEED write or a schedule change)
reaches the unit that carries it out in the cycle after the APB access phase
that carries it, and takes effect at the end of that cycle. Configuration
fields take effect in the cycle after the access phase. Where this document
says that two things happen "in one cycle", a host command means the cycle
in which it reaches its unit.

Time port
---------

The TSU drives four outputs for this block from flops.

* ``tsu_tsch_network_time`` is the integer part of the TSU's network time.
  Once the TSU is locked it never decreases.
* ``tsu_tsch_sync`` is high while the TSU is locked and in sync, or root.
  The block sends no frame while it is low.
* ``tsu_tsch_step`` is high for one cycle, in the same cycle as the first
  value of network time after a step (a fit applied while unlocked, before
  lock or after a relock). No comparator of this block acts on a stepped
  time before it sees the strobe.
* ``tsu_tsch_sync_frame`` is high for one cycle exactly SYNC_FRAME_DELAY = 2
  cycles after the cycle of the last byte (the last FCS byte) of a received
  frame that the TSU took as a well-formed sync frame with a good FCS,
  whether or not its flood rules accept it.

Radio interface
---------------

RX
~~

The block listens to the radio's RX port at all times, in parallel with the
TSU. The RX side of a frame is an SFD strobe, then the PHR byte
(``radio_tsch_rx_valid`` and ``radio_tsch_rx_phr`` high), then the PSDU bytes
with their two FCS bytes. The PHR length is bits 6:0 of the PHR byte, and
bit 7 is ignored. The rules are those of the TSU's RX port:

* The PHR can come at the earliest in the cycle after the SFD, and bytes may
  come on consecutive cycles.
* An SFD before the previous frame's byte count is complete truncates that
  frame, and it ends as an FCS failure. A byte in the same cycle as an SFD
  belongs to the previous frame.
* Bytes that do not follow an SFD, and bytes after the SFD and before a
  PHR-flagged byte, are ignored. A PHR length below 2 ends the frame at the
  PHR as an FCS failure.
* The handling of a frame never depends on ``tsch_radio_rx_on``. A frame
  that the radio delivers after rx_on has fallen is handled like any other.

The SFD time of a received frame is NT − RX_LATENCY (modulo
2\ :sup:`48`), with NT the network time in the cycle of the SFD strobe. The
phase word of the demodulator is not used. The nominal end of a received
frame with PHR length n is SFD time + BYTE_TICKS × (n + 1). It is used for
the ACK instant, so a radio model that sends bytes faster than the air rate
does not shorten slots.

Channel and receiver
~~~~~~~~~~~~~~~~~~~~

``tsch_radio_channel`` selects 802.15.4 channel 11 + index. It is valid
whenever ``tsch_radio_rx_on`` or ``tsch_radio_tx_valid`` is high, and it does
not change while either is high. Its value at other times is not specified.
The radio receives only while ``tsch_radio_rx_on`` is high and only on the
current channel. The block never raises rx_on and tx_valid together.

TX
~~

The block offers a frame on ``tsch_radio_tx_valid`` and
``tsch_radio_tx_data``: the PHR first, then the PSDU including the FCS. A byte
is taken in a cycle in which valid and ``radio_tsch_tx_ready`` are both high.
Data is stable while valid is high and ready is low.

* The radio begins its transmit sequence when valid rises. If
  ``tsch_radio_tx_cca`` is high in the cycle in which valid rises, it first
  performs CCA. tx_cca is stable while valid is high.
* The radio gives exactly one of two strobes per frame. It gives
  ``radio_tsch_tx_start`` when it begins sending, and the SFD goes on air
  TX_LEAD ticks after valid rose (TX_LEAD_CCA ticks with CCA). It gives
  ``radio_tsch_cca_abort`` instead if CCA found the channel busy. It then
  takes no byte or discards the bytes it took, and the frame is not sent.
  A cca_abort in the same cycle as tx_start wins.
* The radio takes bytes at its own pace, as a radio does that keeps at
  most one byte ahead of the air: it takes byte k of the frame (the PHR is
  byte 0) no earlier than BYTE_TICKS × (k − 1) ticks after the frame's SFD
  goes on air, and it may take the PHR before tx_start. Valid falls in the
  cycle after the last FCS byte is taken, or in the cycle after cca_abort.
  Valid falling before the last byte ends the transmission.
* Once valid has risen, the block never lowers it before the frame ends by
  its last byte or by cca_abort. A stop, a time step or the end of the slot
  never withdraws a frame whose valid has risen.
* A tx_start or cca_abort while the block offers no frame is ignored.

The block sets tx_cca for a host frame or a TSU frame when the cell has the
SHARED option and CTRL.CCA_EN is set. It never sets tx_cca for an Enhanced
ACK.

TSU frames
~~~~~~~~~~

The TSU's TX port is connected to this block, not to the radio. The TSU
offers a frame by raising ``tsu_tsch_tx_valid`` with the PHR first. An offer
is the first cycle of tsu_tsch_tx_valid high after a cycle in which it was
low, or the first cycle after reset in which it is high. Until the block
grants the frame in a SYNC TX cell, ``tsch_tsu_tx_ready`` is low and the TSU
sees no tx_start. From the cycle in which valid would rise for a frame of
that cell, the block passes the TSU's valid and data to the radio and the
radio's ready, tx_start and cca_abort back to the TSU in the same cycle, with
no flop in between, until the radio has taken the PHR and the number of
bytes it gives, or cca_abort ends the frame. The TSU therefore sees the
radio as if it were connected directly, and its TX latency calibration is
unchanged. The TSU holds its valid low at the first byte of its time field
until its TX time exists, a few cycles after tx_start. A radio that keeps
the byte rule above never asks for that byte so early, so the TSU's valid
does not fall inside its frame.

The block refuses a TSU frame by raising ``tsch_tsu_cca_abort`` for one
cycle, always before any tx_start of that frame. The TSU then lowers its
valid, retries after its own backoff, and drops the frame after its own
MAX_RETRIES. The radio's tx_start and cca_abort go only to the owner of the
radio TX port in the slot (a host frame, an Enhanced ACK or the TSU frame).

Frames
------

The block parses the MAC header of every received frame with frame version
0, 1 or 2. The fields it uses are listed below. Multi-byte fields are
little-endian on air, and the FCS is the CRC-16 of the TSU's frames
(polynomial x\ :sup:`16` + x\ :sup:`12` + x\ :sup:`5` + 1, initial value 0),
sent low byte first.

.. list-table::
   :header-rows: 1

   * - frame control bits
     - field
     - use
   * - 2:0
     - frame type
     - 0 beacon, 1 data, 2 ACK, 3 MAC command, others are filtered out
   * - 3
     - security enabled
     - not interpreted, see below
   * - 5
     - AR
     - the sender waits for an ACK
   * - 6
     - PAN ID compression
     - presence of the PAN IDs
   * - 8
     - sequence number suppression
     - version 2 only, the DSN byte is absent
   * - 9
     - IE present
     - version 2 only, header IEs follow the addressing fields
   * - 11:10
     - destination addressing mode
     - 0 none, 2 short (2 bytes), 3 extended (8 bytes), 1 is filtered out
   * - 13:12
     - frame version
     - 0, 1 or 2, version 3 is filtered out
   * - 15:14
     - source addressing mode
     - as the destination mode

The header is the frame control, the DSN (absent when version 2 has
sequence number suppression set), the destination PAN ID, the destination
address, the source PAN ID and the source address, each present or absent
as follows. For versions 0 and 1 the destination PAN ID is present when the
destination address is, and the source PAN ID is present when the source
address is and PAN ID compression is clear. For version 2 the PAN IDs follow
the standard's table of PAN ID compression:

.. list-table::
   :header-rows: 1

   * - destination
     - source
     - compression
     - destination PAN ID
     - source PAN ID
   * - none
     - none
     - 0
     - absent
     - absent
   * - none
     - none
     - 1
     - present
     - absent
   * - present
     - none
     - 0
     - present
     - absent
   * - present
     - none
     - 1
     - absent
     - absent
   * - none
     - present
     - 0
     - absent
     - present
   * - none
     - present
     - 1
     - absent
     - absent
   * - extended
     - extended
     - 0
     - present
     - absent
   * - extended
     - extended
     - 1
     - absent
     - absent
   * - short and short, short and extended, or extended and short
     -
     - 0
     - present
     - present
   * - short and short, short and extended, or extended and short
     -
     - 1
     - present
     - absent

A frame with a good FCS whose PSDU is too short for the header that its
frame control describes is filtered out.

The block has no link-layer security. A frame with the security bit set is
filtered, delivered and acknowledged exactly like an unsecured one, and its
ACK is the unsecured Enhanced ACK below. Header IEs are parsed only in a
received ACK frame whose security bit is clear.

Header IEs of a received ACK
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In an ACK frame of version 2 with IE present set, header IEs start after the
addressing fields. Each has a 2-byte descriptor, little-endian, with the
content length in bits 6:0, the element ID in bits 14:7 and the type in bit
15 (0 for a header IE), followed by its content. The block walks the IEs in
order and stops at a descriptor with type 1, at a header termination IE
(element ID 0x7E or 0x7F), or at the FCS. The first Time Correction IE
(element ID 0x1E) with length 2 gives the 16-bit content: bits 11:0 are the
time correction in microseconds, signed, and bit 15 is the NACK bit. Without
such an IE the correction is 0 and NACK is clear.

Enhanced ACK
~~~~~~~~~~~~

The block builds every ACK itself. The frame control is 0x2A42 for a short
destination address and 0x2E42 for an extended one: type 2, security 0,
frame pending 0, AR 0, PAN ID compression 1, sequence number suppression 0,
IE present 1, destination addressing mode 2 or 3 as the source address of
the acknowledged frame, frame version 2 and no source address. The standard
table above then gives no PAN ID.

.. list-table::
   :header-rows: 1

   * - field
     - bytes
     - content
   * - frame control
     - 2
     - 0x42 0x2A, or 0x42 0x2E
   * - DSN
     - 1
     - DSN of the acknowledged frame
   * - destination address
     - 2 or 8
     - source address of the acknowledged frame, bytes as received
   * - IE descriptor
     - 2
     - 0x02 0x0F (Time Correction IE, length 2, type 0)
   * - IE content
     - 2
     - bits 11:0 time correction, bits 14:12 zero, bit 15 NACK
   * - FCS
     - 2
     - CRC-16 over the bytes above

The PHR length is 11 with a short destination and 17 with an extended one.
The time correction is expected − actual, where expected is the slot start
+ US_TICKS × TS_TX_OFFSET of the slot in which the frame was received and
actual is its SFD time. The difference, taken as a signed 48-bit value, is
divided by US_TICKS with the quotient rounded toward zero, and saturated to
the range −2048 to 2047. A positive value says that the frame arrived early.

Host frames
~~~~~~~~~~~

A host frame is sent from its TX buffer as written: the PHR (LENGTH + 2,
bit 7 zero), the LENGTH bytes of the buffer, and the FCS computed over the
bytes as sent. The block reads two fields of the frame as it sends it: AR is
bit 5 of byte 0, and the DSN is byte 2. A frame with AR set must therefore
carry its sequence number (sequence number suppression clear). With
ASN_OFFSET k nonzero, bytes k to k + 4 are replaced on air by the ASN of the
slot in which the frame is sent, least significant byte first, which is the
ASN field of a TSCH Synchronization IE when k points at it. The TX buffer
itself is not changed.

Timeslot template and instants
------------------------------

The timeslot template is written in microseconds. US_TICKS is the number of
ticks per template microsecond and BYTE_TICKS the air time of one byte in
ticks. A product keeps the defaults (80 and 2,560). Tests may set them small
to run short slots with the same arithmetic.

Slot N has its start S(N). The first slot has ASN = START_ASN and
S = START_TIME. Every later slot starts at S(N + 1) = S(N) + US_TICKS ×
TS_LENGTH. The instants of slot N, with U = US_TICKS and B = BYTE_TICKS, are:

.. list-table::
   :header-rows: 1

   * - instant
     - value
     - action
   * - prefetch
     - S(N + 1) − U × PREFETCH
     - the plan of slot N + 1 is fixed (see "Plan")
   * - TX valid
     - S(N) + U × TS_TX_OFFSET − TX_LEAD, or − TX_LEAD_CCA with tx_cca
     - valid rises for a host or TSU frame
   * - TX SFD
     - T = S(N) + U × TS_TX_OFFSET
     - nominal SFD of the frame
   * - TX end
     - E = T + B × (n + 1), n the PHR length sent
     - nominal end of the frame
   * - ACK window open
     - E + U × TS_RX_ACK_DELAY
     - rx_on rises, frame with AR only
   * - ACK window close
     - E + U × (TS_RX_ACK_DELAY + TS_ACK_WAIT)
     - rx_on falls if no SFD came
   * - ACK limit
     - ACK SFD time + U × TS_MAX_ACK
     - rx_on falls if the ACK has not ended
   * - RX open
     - S(N) + U × TS_RX_OFFSET
     - rx_on rises
   * - RX close
     - S(N) + U × (TS_RX_OFFSET + TS_RX_WAIT)
     - rx_on falls if no SFD came
   * - RX limit
     - SFD time + U × TS_MAX_TX
     - rx_on falls if the frame has not ended, at the earliest 50 cycles
       after the expected SFD instant is first reached
   * - ACK valid
     - nominal end of the received frame + U × TS_TX_ACK_DELAY − TX_LEAD
     - valid rises for the Enhanced ACK
   * - slot end
     - S(N + 1)
     - see "Slot end"

TS_CCA_OFFSET, TS_CCA and TS_RX_TX are kept for your software and have no
effect. The radio's CCA takes place between the rise of valid and the SFD,
and TX_LEAD_CCA covers it.

Schedule
--------

Slotframes and links
~~~~~~~~~~~~~~~~~~~~

There are two slotframes, 0 and 1. Each has a size SIZE (1 to 65,535
slots), an enable, and two banks of up to 32 links in the packet RAM, with a
link count for each bank and one active bank. A link is one 32-bit word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - TIMESLOT
     - timeslot offset, 0 to SIZE − 1
   * - 19:16
     - CHANNEL_OFFSET
     - channel offset, 0 to L − 1
   * - 20
     - TX
     - TX option
   * - 21
     - RX
     - RX option
   * - 22
     - SHARED
     - shared cell, TSCH CSMA-CA applies
   * - 23
     - SYNC
     - the cell may carry the TSU's sync frames
   * - 27:24
     - NEIGHBOR
     - neighbor index 0 to 7, or 15 for any neighbor
   * - 31:28
     - reserved
     - write zero, ignored

The links of a bank are sorted by timeslot offset, and links with equal
offsets are allowed, at most two of them in one slotframe.

Walker
~~~~~~

Each slotframe has a walker with a counter c and a link pointer p into the
active bank. The counter of slot N is N mod SIZE. A walk begins in cycle
S + 190, S being the first cycle in which the start instant of slot N is
reached: that cycle takes a SWAP request and applies the changes whose
target is slot N + 1, and the walk reads its first link in S + 192. Until
the prefetch cycle of slot N, the walker reads the links of slot N + 1.
Starting at p, it reads link p and advances p while p is below the count of
the active bank and link p has the timeslot offset c of slot N + 1. Every link whose offset equals c is a candidate of slot
N + 1. The walk also reads the first link whose offset differs from c, if
p is still below the count, so the link at the pointer is read in every
slot. After the walk for a slot whose counter is SIZE − 1, the pointer
returns to 0.

A walk stops its slotframe with SCHED_ERROR when a link that it reads has:

* a timeslot offset below c (the list is not sorted, or the start index is
  wrong),
* a timeslot offset at or above SIZE,
* a channel offset at or above L,
* a neighbor index from 8 to 14,
* or it is the third link of the slotframe with offset c.

The slotframe then gives no candidates for the slot being walked or any
later slot, and STATUS.SF_ACTIVE of it falls. It stays stopped until it is
enabled again (see "Schedule changes while running") or the schedule
restarts. A SIZE of 0 at the start or at a resize stops the slotframe with
SCHED_ERROR in the same way.

A walk reads link words from the packet RAM at the time given above. A link
written by the host into the active bank is therefore used from the first
read after the write, and the plan of a slot whose walk has read the link
uses the old word. Write the inactive bank and request a swap instead.

Banks
~~~~~

Writing SFn_CTRL.SWAP = 1 requests a bank swap. The swap takes effect at the
first walk for a slot whose counter is 0 that begins after the request: that
walk and every later one use the other bank, its link count, and a pointer
that starts at 0. While the slotframe does not run, the swap takes effect at
once. SWAP reads 1 while the request is pending. A written 0 does not cancel
it. BANK shows the active bank.

Start index
~~~~~~~~~~~

The walker never searches for its place in the list. When a slotframe
starts, you give its pointer in SFn_LINKS.START_INDEX: the index i of the
first link in the active bank whose timeslot offset is not below the counter
c0 of the first slot, or the link count if there is none. Before the first
walk the walker reads link i − 1 (if i > 0) and link i (if i is below the
count) and raises SCHED_ERROR, with the slotframe stopped, unless
link i − 1 has an offset below c0 and link i has an offset at or above c0.
An index above the link count is also an error. The links read by the check
are subject to the range checks of the walk.

Moduli and the hopping list
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hopping list holds up to 16 channel indices, and its length L is
HOP_LEN (1 to 16). The channel of a candidate of the slot with ASN A is
HOP_LIST[(A mod L + CHANNEL_OFFSET) mod L]. The counters and A mod L are
computed once, by a serial modulo, for the ASN of the slot at which they take
effect, and then only increment and wrap, also across the wrap of the ASN
from 2\ :sup:`40` − 1 to 0. An L of 0 or above 16 at the start or at an L
change stops both slotframes with SCHED_ERROR. HOP_LIST is read at each
prefetch, so a write of it is used from the next prefetch.

At the start, the walker of every enabled slotframe takes c0 = START_ASN mod
SIZE, checks its start index, and walks the candidates of the first slot,
while the hopping index is set to START_ASN mod L. This setup ends within
512 cycles of the start command.

Schedule changes while running
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three writes change a running schedule: a write of SFn_CTRL whose ENABLE
differs from STATUS.SF_ACTIVE of that slotframe both in the write's access
phase and in the cycle in which the write reaches the scheduler, a write of
SFn_SIZE whether or not that slotframe runs, and a write of HOP_LEN. Let A be the ASN
of the slot in progress in the cycle in which the write reaches the
scheduler (the slot that starts in that cycle, if one does). The change takes effect at slot A + 2: the modulo of A + 2
runs in slot A + 1, and the walk for slot A + 2 checks START_INDEX as it
reads then and uses the new values, while the plans of slots up to A + 1
use the old ones.

* Enable: the slotframe starts at slot A + 2 with counter (A + 2) mod SIZE
  and its pointer at START_INDEX, which the check tests.
* Disable: the slotframe gives no candidates from slot A + 2 on.
* Resize: the counter restarts at (A + 2) mod SIZE with the pointer at
  START_INDEX, which the check tests.
* L: the hopping index restarts at (A + 2) mod L, and every link read from
  then on is checked against the new L.

A write of SFn_CTRL whose ENABLE equals SF_ACTIVE in either of those
cycles changes nothing but the SWAP request. SF_ACTIVE follows an enable or a disable when the walk for
slot A + 2 begins. A later change of the same slotframe before the walk for
the earlier one's A + 2 moves them to its own A + 2. There the slotframe
takes the ENABLE of its last SFn_CTRL change, or, if there was none, the
state it had when the first change was written, and the SIZE of then. A
walk error in between stops it all the same, so it stays stopped at that
A + 2 and only takes the SIZE. SCHED_ERROR clears SF_ACTIVE in the cycle in
which it is raised and leaves ENABLE set. After SCHED_ERROR, a
write of SFn_CTRL with ENABLE = 1, including a read-modify-write that only
sets SWAP, is therefore an enable and restarts the walker at slot A + 2 with the START_INDEX in
SFn_LINKS at that time. This is intended, and it is how you restart a
slotframe after an error, so write START_INDEX for the counter of slot
A + 2 first.

You must not write SFn_SIZE, SFn_CTRL.ENABLE or HOP_LEN while the start is
pending, because the result of such a write is not specified.

Plan
----

Cell choice
~~~~~~~~~~~

The candidates of a slot are at most two links of slotframe 0 and at most
two of slotframe 1. They are ranked in this order:

1. a link with the TX option that has a frame (below),
2. a link with the RX option,
3. any other link.

Within a rank, slotframe 0 comes before slotframe 1, and list order decides
within a slotframe. The first candidate of the highest rank is the cell of
the slot. A TX link that has a frame is used for TX. A cell with the RX
option and no frame is used for RX. Any other cell, and a slot without
candidates, idles.

A TX link to neighbor n has a frame when, from the state at the start of the
prefetch cycle P:

* it has the SYNC option and the waiting TSU frame's window is 0, or
* a host frame is eligible for it. Each neighbor index (0 to 7, and 15 for
  broadcast frames) has a queue of its descriptors in the order of their
  QUEUE commands. Its head is its oldest QUEUED or LOCKED descriptor, and
  the neighbor offers its head when the head is QUEUED. A link to n (0 to 7)
  serves neighbor n, and a link to 15 serves every neighbor index. On a
  dedicated link (SHARED clear) every served neighbor that offers its head
  is eligible. On a shared link only those whose backoff window is 0 are
  eligible. The frame of the link is the oldest eligible head.

A DONE or FREE descriptor is not in any queue. A neighbor whose head is
LOCKED offers nothing, so frames to one neighbor always go in queue order.

Prefetch
~~~~~~~~

In the prefetch cycle P of slot N the plan of slot N + 1 is fixed. It holds
the cell (slotframe, options, neighbor and channel) and, for a TX cell,
either the TSU frame or one descriptor.

* A TX cell that has the SYNC option and a TSU frame with window 0 carries
  the TSU frame, ahead of any host frame for that link.
* Otherwise a TX cell carries its frame. Its descriptor becomes LOCKED at
  the end of P.
* Every candidate link of slot N + 1 (of either slotframe) that has the TX
  and SHARED options counts down the backoff of the neighbor indices that it
  serves, whichever cell is chosen. A link to n (0 to 7) serves n, and a
  link to 15 serves every index from 0 to 7 and 15. Each served index that
  has a QUEUED descriptor and a nonzero window at the start of P decrements
  its window by one at the end of P. An index is decremented at most once
  per slot, however many links serve it.
* The TSU frame's window and hold count change at P as given in "TSU frames
  in SYNC cells".

A LOCKED descriptor stays locked until its outcome. The plan is made while
the sync flag is low as well, and the rules of "Sync loss" then apply.

TX queue
--------

Descriptors
~~~~~~~~~~~

There are four descriptors, and descriptor d uses TX buffer d. You write the
frame (MAC header and payload, without FCS, 1 to 125 bytes) into the buffer,
then queue the descriptor with LENGTH, ASN_OFFSET and NEIGHBOR in
DESCd_QUEUE. Write a TX buffer only while its descriptor is FREE or DONE.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
     - leaves by
   * - FREE
     - unused, after reset or a FREE command
     - QUEUE command, to QUEUED
   * - QUEUED
     - waits in its neighbor's queue
     - prefetch, to LOCKED, or FREE command, to FREE
   * - LOCKED
     - planned for a slot, or in flight
     - outcome, to QUEUED or DONE
   * - DONE
     - finished, holds RESULT, RETRIES and TIME_CORRECTION
     - FREE command, to FREE

A QUEUE command is accepted only for a FREE descriptor with LENGTH from 1
to 125, NEIGHBOR from 0 to 7 or 15, and ASN_OFFSET either 0 or from 3 to
LENGTH − 5. Otherwise it is refused with DESC_REFUSED and changes nothing.
ASN_OFFSET 1 and 2 are refused because bytes 0 to 2 hold the frame control
and the DSN.
An accepted QUEUE puts the descriptor at the tail of the queue of its
neighbor and clears RESULT, RETRIES and TIME_CORRECTION. A FREE command is
accepted for a QUEUED or DONE descriptor, does nothing for a FREE one, and is
refused with DESC_REFUSED for a LOCKED one.

Outcomes
~~~~~~~~

Every planned descriptor gets exactly one outcome. An outcome is given in
one cycle and applied at the end of that cycle, and at most one outcome is
given per cycle. The cycle is fixed by the event that decides it:

.. list-table::
   :header-rows: 1

   * - event
     - outcome given in
   * - the radio's cca_abort in cycle A
     - A + 1 (CCA_BUSY)
   * - tx_start in cycle X, with the last byte already taken
     - X + 1 (SENT, or NO_ACK for a frame with AR whose ACK window is not
       opened)
   * - the last byte taken in cycle X, after tx_start
     - X + 2 (SENT, or NO_ACK as above)
   * - end of the frame received in the ACK window, last byte in cycle E
     - E + 3 (ACK_OK or NO_ACK)
   * - ACK window close or ACK limit first reached in cycle c
     - c + 2 (NO_ACK)
   * - sync flag low at the TX valid instant, first reached in cycle c
     - c + 2 (NOT_SENT)
   * - slot end in cycle S, with the frame not yet on air or the ACK window
       still open
     - S + 1 (NOT_SENT or NO_ACK)
   * - a plan of the next slot dropped in cycle S (below)
     - S + 1, or S + 2 when the outcome of the slot that ends in S takes
       S + 1 (NOT_SENT)

A stop drops the plan of the next slot in the slot-start cycle S that ends
the slot in progress. A time loss drops it in the cycle S in which
TIME_LOST is raised, which is a slot-start cycle when the start of the
following slot is already reached. A slot that idles because a frame is
still on air drops its plan in the cycle S in which it starts.

.. list-table::
   :header-rows: 1

   * - outcome
     - when
     - effect
   * - SENT
     - a frame without AR has had its last byte taken
     - DONE, RESULT OK
   * - ACK_OK
     - a matching ACK with NACK clear has ended
     - DONE, RESULT OK, TIME_CORRECTION from the ACK
   * - NO_ACK
     - the ACK window closed without a matching ACK, a matching ACK had
       NACK set, or the window was cut
     - retry or DONE with NO_ACK
   * - CCA_BUSY
     - the radio gave cca_abort
     - retry or DONE with CCA_FAIL
   * - NOT_SENT
     - the frame did not go on air (see below)
     - QUEUED, nothing else changes

After SENT or ACK_OK, on any cell, the backoff of the frame's neighbor index
(NBR_ANY for 15) returns to BE = MIN_BE and window 0. After NO_ACK or
CCA_BUSY, if RETRIES before this failure is at least MAX_RETRIES, the
descriptor becomes DONE with RESULT NO_ACK or CCA_FAIL, after the kind of
this failure. Otherwise it is QUEUED again at its old place in the queue. In
both cases RETRIES increments, saturating at 15, and, if the cell had the
SHARED option, the neighbor's BE becomes min(BE + 1, MAX_BE) and its window
a draw in [0, 2\ :sup:`BE` − 1] with the new BE. A dedicated cell leaves the
backoff unchanged. A frame is thus attempted at most MAX_RETRIES + 1 times.
MIN_BE, MAX_BE and SYNC_BE values above 7 act as 7.

A planned transmission gets NOT_SENT when its slot idles because the frame
before it is still on air, when the sync flag is low at its TX valid
instant, when the schedule stops before its valid rises, or when its valid
instant is not reached before the slot ends. A frame that went on air is
never NOT_SENT. Its ACK window, if cut, counts as NO_ACK.

Every descriptor that becomes DONE raises TX_DONE. A DONE descriptor keeps
its status until you free it.

Matching ACK
~~~~~~~~~~~~

After a frame with AR, the first frame whose SFD comes while the ACK window
is open is taken. It is a matching ACK when its FCS is good, it has frame
type 2, frame version 2 and a DSN, and its DSN equals the DSN of the sent
frame. A matching ACK gives ACK_OK with its time correction when its NACK bit
is clear, and NO_ACK when it is set. Any other frame gives NO_ACK, and it is
delivered if the RX filter keeps it.

LFSR
~~~~

Backoff draws come from a 16-bit Galois LFSR with the polynomial
x\ :sup:`16` + x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11` + 1. Reset loads
0xACE1. A write of LFSR_SEED loads bits 15:0 of the written value, or 0xACE1
when they are 0, and a read returns the current state. Otherwise it steps
only on a draw. A draw shifts the state right by
one and, if the bit shifted out was 1, XORs 0xB400 into it. The draw is the
new state masked to its low e bits, e being BE for a neighbor and SYNC_BE
for a TSU frame. Draws are taken at outcomes (NO_ACK or CCA_BUSY on a shared
cell) and at TSU offers. When both fall in one cycle, the outcome takes the
first step and the TSU offer the second. For example the first draw after
reset gives state 0xE270, so a draw with e = 2 is 0.

A write of LFSR_SEED is a host command, so it loads the LFSR at the end of
the cycle after its access phase. The write wins over a draw in that cycle.
The draws of that cycle step from the loaded value instead of the old
state, in the order above, so the first of them takes the first step of
the new sequence.

TSU frames in SYNC cells
------------------------

A SYNC TX cell is a slot whose cell, as chosen in "Cell choice", has the TX
and SYNC options. The TSU's sync frames go only in such cells. At each offer
the block draws a window w in [0, 2\ :sup:`SYNC_BE` − 1] and sets a hold
count h to 0. Every offer draws and steps the LFSR, including an offer that
is refused at once. At every prefetch cycle P while the frame waits and the
schedule runs:

* if w is 0 at the start of P and the chosen cell of the next slot is a
  SYNC TX cell, the frame is granted for that slot (a waiting frame with
  w = 0 makes a link with the TX and SYNC options rank as a link that has a
  frame),
* otherwise h increments,
* if the candidates of the next slot include a link with the TX and SYNC
  options and w is not 0, w decrements by one, whichever cell is chosen,
* if the frame is not granted and h is then at least SYNC_HOLD_MAX, the
  block refuses the frame with ``tsch_tsu_cca_abort`` in the cycle after P.

The window thus counts the slots that have a TX and SYNC candidate, and
once w such slots have passed, the frame is granted at the first prefetch
whose chosen cell is a SYNC TX cell. The hold count h counts every slot without a grant, so
the frame is refused after SYNC_HOLD_MAX slots without a grant even when the
schedule has no SYNC TX link at all. With SYNC_HOLD_MAX = 0 a frame that the
first prefetch after its offer does not grant is refused there. An offer in
a prefetch cycle is not part of that prefetch. A granted frame goes on air
at the TX valid instant of its slot, with tx_cca set when the cell is shared
and CCA_EN is set. It opens no ACK window and gets no outcome of its own,
because the TSU's frames carry no AR and the TSU handles its own retries.

The block also refuses a TSU frame:

* in the cycle after an offer made while the schedule is stopped or the
  start is pending, scanning or not,
* in the cycle after the schedule stops (by a stop command or a time loss)
  while the frame waits or is granted but its valid has not risen,
* when the slot for which it was granted idles or cannot send it, in the
  cycle in which a host frame would get NOT_SENT.

Reception
---------

RX filter
~~~~~~~~~

A frame is kept when its FCS is good and it passes the filter:

* frame type beacon, data or MAC command, version 0, 1 or 2, and addressing
  modes 0, 2 or 3,
* a destination PAN ID equal to PAN_ID or 0xFFFF, or absent,
* a destination address equal to SHORT_ADDR, to EXT_ADDR, or to the short
  broadcast address 0xFFFF, or absent. SHORT_ADDR values 0xFFFE and 0xFFFF
  match no destination other than broadcast.

With CTRL.PROMISCUOUS set every frame with a good FCS is kept. A frame with
an FCS failure, a truncated frame, and a frame that the filter rejects are
dropped and raise RX_DROP. An ACK frame (type 2) with a good FCS and a
complete header is left to the sequencer, is not delivered unless
PROMISCUOUS is set, and raises nothing. A frame that the TSU reports as its
sync frame is never delivered and raises nothing.

ACK decision
~~~~~~~~~~~~

A frame needs an ACK when all of these hold: its FCS is good, it is a data
or MAC command frame of version 0 to 2, its destination PAN ID passes the
filter, its destination address is this node's own address by the filter's
rule (equal to SHORT_ADDR, or equal to EXT_ADDR), AR is set, it has a DSN,
it has a source address, and the block is not in scan mode. The broadcast
address is never this node's own address, and SHORT_ADDR values 0xFFFE and
0xFFFF match no short destination, so they never make a frame unicast to
this node. PROMISCUOUS does not change the decision.

The decision below is taken for every frame that needs an ACK, whether or
not the ACK goes on air. The sequencer sends the Enhanced ACK only for the
frame of an RX cell (its SFD came while rx_on was high for that cell), and
only when the sync flag is high at the ACK's valid instant and the slot has
not ended. The duplicate test, the delivery and the record follow the
decision in every case. A frame that arrives while the sync flag is low,
in an ACK window, after rx_on fell or outside any cell is therefore tested
and recorded like the frame of an RX cell, and a sender that misses the ACK
retries and is caught by the duplicate test without a second delivery. The
decisions are taken in this order:

1. A frame that the TSU reports as its sync frame: ACK with NACK clear, not
   delivered, the record is not touched.
2. Duplicate test: the key is the source short address, or bits 15:0 of
   the source extended address. The sender is known when a neighbor entry
   has VALID set and KEY equal to the key (the lowest index if several do).
   If it is known, its record is valid and the DSN equals the record: ACK
   with NACK clear, not delivered, nothing raised.
3. No RX buffer was reserved for the frame: ACK with NACK set, dropped,
   RX_OVERFLOW, the record unchanged.
4. Otherwise: ACK with NACK clear, delivered, and the record of a known
   sender becomes valid with the frame's DSN.

A frame that needs no ACK never touches a record. It is delivered if it is
kept and a buffer was reserved for it, and raises RX_OVERFLOW if it is kept
and none was. Beacons, broadcasts, frames without AR and TSU sync frames
therefore never change a record. The duplicate test compares DSNs for
equality only, so the wrap from 255 to 0 is an ordinary new DSN. A sender
whose DSN returns to the recorded value after 256 frames to other nodes,
with none delivered here in between, is taken as a duplicate. The record
valid bit is cleared by reset and by every host write of the entry. The
record holds one DSN per sender, so queue every frame to one receiver under
one neighbor index. A frame retried after a lost ACK, with another frame of
the same sender delivered in between, is delivered again.

The Enhanced ACK of a received frame is sent with its SFD at the frame's
nominal end + US_TICKS × TS_TX_ACK_DELAY, if the slot has not ended before
its valid instant. The block prepares the ACK once it has seen the end of
the frame (see "Slot sequence") and has formed the time correction. It forms
the correction after the slot's expected SFD instant (slot start + US_TICKS
× TS_TX_OFFSET) is reached, and it computes that instant only from the
frame's SFD strobe on. The preparation ends by the latest of 27 cycles after
the end is seen, 51 cycles after the expected SFD instant is first reached
and 72 cycles after the SFD strobe. Valid rises at the later of cycle c + 2,
c being the first cycle in which the ACK valid instant is reached, and the
cycle in which the preparation ends.

Buffers and metadata
~~~~~~~~~~~~~~~~~~~~

There are seven RX buffers of 128 bytes. A buffer is free when its RX_FULL
bit is clear and it is not reserved by a frame that is still being written
or decided. One buffer writer serves every frame. It is busy from the PHR
of a frame that got a buffer until 18 cycles after that frame's last byte
if the frame is delivered, and until 2 cycles after it otherwise, or until
the SFD that cuts it. In the cycle of a frame's PHR, if the writer is not
busy, the lowest-numbered free buffer is reserved for the frame, or none if
all seven hold frames. A PHR that comes while the writer is busy gets no
buffer, so a reserved buffer is never given to a second frame. A release that reaches the block in the PHR
cycle is not seen by the choice, and a release during the frame does not
change it. Frames on air are thousands of cycles apart, so the busy writer
matters only to a radio model that sends frames back to back.

The frame is written without its FCS into the reserved buffer as it
arrives, byte k in bits 8(k mod 4) + 7 to 8(k mod 4) of word k/4. Bytes
beyond the length in its last word are not specified. A frame that is not
delivered frees its buffer again.

A frame is delivered by writing its metadata and then setting its bit in
RX_FULL and raising RX_READY. With E the cycle of the frame's last byte,
the bit reads 1 and RX_READY is raised in cycle E + 19, after the TSU's
report cycle E + 2. RX_DROP and RX_OVERFLOW of a frame are raised in cycle
E + 3. You release a buffer by writing a 1 to its bit in RX_FULL.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - content
   * - 0
     - 6:0
     - LENGTH, PSDU length − 2
   * - 0
     - 7
     - ACK, an ACK was decided for the frame
   * - 0
     - 8
     - NACK, the NACK bit of that ACK
   * - 0
     - 9
     - SLOTFRAME of the cell of the slot in the cycle of the PHR, 0 in a slot
       without a cell, in a slot that idles behind a frame still on air, and
       while stopped
   * - 0
     - 13:10
     - CHANNEL, the radio channel index in the cycle of the PHR (SCAN_CHANNEL
       in scan, the last cell's channel while stopped without scan)
   * - 0
     - 14
     - SCAN, received in scan mode
   * - 1
     - 31:0
     - ASN[31:0] of the slot in the cycle of the PHR, 0 while the schedule is not running
   * - 2
     - 7:0
     - ASN[39:32]
   * - 2
     - 31:16
     - SFD_TIME[47:32]
   * - 3
     - 31:0
     - SFD_TIME[31:0]

Other bits read 0. ACK says that the block decided to send an ACK. That ACK
can still be cut by the end of the slot or by a stop, or withheld because the
sync flag is low at its valid instant, and the bit is set all the same. An
Enhanced ACK whose decision is ready only after its slot has ended is not
sent.

Slot sequence
-------------

At the start of slot N the sequencer loads the plan and sets the channel.

* TX cell: at the TX valid instant, if the sync flag is high, valid rises
  with tx_cca as described above and the frame is sent. For a host frame
  with AR, rx_on is high from the ACK window open instant to the ACK window
  close instant. An SFD strobe while rx_on is high keeps it high until that
  frame's last byte is received or the ACK limit is reached. Then rx_on
  falls and the outcome is decided.
* RX cell: rx_on is high from the RX open instant to the RX close instant.
  An SFD strobe while rx_on is high keeps it high until that frame's last
  byte, a PHR length below 2, or the RX limit. Then rx_on falls. Only this
  first frame is handled as the frame of the cell. If it gets an ACK, the
  Enhanced ACK follows at its instant.
* Idle cell: nothing.

The block sees an SFD two cycles after its strobe and judges it by rx_on in
that cycle. An SFD strobe in cycle S comes while rx_on is high, for an RX
cell and for an ACK window alike, exactly when rx_on is high in cycle S + 2,
whatever rx_on was in S. It sees the
end of a frame three cycles after the frame's last byte. With E the cycle of
the last byte, rx_on is low from cycle E + 3, and the outcome of a TX cell's
ACK wait (ACK_OK, or NO_ACK for a frame that is not a matching ACK) is given
in E + 3.

Slot end
~~~~~~~~

Everything of a slot ends by its end, S(N + 1). In the cycle after the one
in which that instant is first reached, rx_on is lowered if it is still
high, and SLOT_CUT is raised. A frame or ACK whose
valid has not risen is not sent, which raises SLOT_CUT. A frame whose valid
has risen is let finish, and then the slot that has begun meanwhile idles
and raises SLOT_CUT, and its plan gets NOT_SENT. A host frame with AR that
finishes after the end of its slot gets NO_ACK.

Scan, start and stop
--------------------

Scan
~~~~

While the schedule is stopped (not running and not pending) and CTRL.SCAN
is set, rx_on is high and the channel is SCAN_CHANNEL. A write of
SCAN_CHANNEL changes the channel in the cycle after its access phase. Good
frames that pass the filter are delivered with SCAN set, and no ACK is sent.

Start
~~~~~

A CTRL write with RUN = 1 while CTRL.RUN reads 0 is a start command. When it
reaches the slot clock:

1. If STATUS.RUNNING or STATUS.PENDING is set, or was set in the access
   phase of the write, or the sync flag is low, the start is refused with
   RUN_REFUSED and CTRL.RUN returns to 0. A start command written in the
   cycle in which the schedule stops is therefore refused.
2. If a step strobe is high in that cycle, TIME_LOST is raised and nothing
   starts.
3. If (START_TIME − NT) as a signed value is below START_LEAD = 1,024
   ticks, START_LATE is raised, CTRL.RUN returns to 0 and nothing starts.
4. Otherwise the start is pending (STATUS.PENDING). Scan ends, and the
   setup of the schedule runs. A stop or a time loss while the start is
   pending abandons that setup, and a later start command runs its own.

START_TIME must lie less than 2\ :sup:`31` ticks (26.8 s) from NT, ahead or
behind, when the start command reaches the block. The block compares the
low 32 bits of START_TIME − NT, so a START_TIME further away gives a result
that is not specified. The join procedure of the integration guide keeps
START_TIME within one slot and your software's delay of NT.

The first prefetch comes in cycle r + 1, where r is the first cycle in which
START_TIME − US_TICKS × PREFETCH is reached and the setup has ended. The first slot starts when network time reaches
START_TIME, with ASN = START_ASN. STATUS.RUNNING rises and PENDING falls
then, and STARTED is raised.

Stop
~~~~

A CTRL write with RUN = 0 while CTRL.RUN reads 1 is a stop command. While
the start is pending, it cancels the start at once and a plan already made
gets NOT_SENT. While running, the slot in progress runs to its end, and no
later slot starts. The plan already made for the next slot gets NOT_SENT at
the end of the slot in progress. A stop command that reaches the slot clock
in the cycle in which a slot starts applies to that slot, which runs to its
end. A stop that reaches the slot clock in or before the first cycle c in
which a prefetch instant is reached withdraws that prefetch, so P brings no
lock, no countdown and no change of the TSU frame's window or hold count. A
stop that reaches it in P lets that prefetch happen, and its plan then gets
NOT_SENT. STATUS.RUNNING falls at the end of the last slot, together with
the slot clock, even when a frame of the block is still on air, which then
finishes.

Time loss
~~~~~~~~~

The schedule stops at once with TIME_LOST, and CTRL.RUN returns to 0, when
``tsu_tsch_step`` is high while it runs or while the start is pending, or
when a slot starts and the start of the following slot is already reached.
rx_on falls, a frame whose valid has risen finishes (with NO_ACK if it has
AR), an ACK whose valid has not risen is not sent, every planned descriptor
gets NOT_SENT, and queued descriptors keep their places. A time loss that
finds the slot's sequence unfinished (rx_on high, an RX window not yet
opened, a frame or ACK not yet sent or still on air, an ACK wait open) also
raises SLOT_CUT, as a stop at the slot end does.

Sync loss
~~~~~~~~~

When the sync flag falls while the schedule runs or the start is pending,
SYNC_LOST is raised and the schedule goes on. While the flag is low, RX
cells receive and deliver frames without ACK, and no host frame, TSU frame or
ACK is sent. A descriptor planned for a slot whose TX valid instant finds
the flag low gets NOT_SENT, and a TSU frame granted for it is refused.

Packet RAM
----------

The packet RAM holds 512 words of 32 bits. Byte n of a buffer is bits
8(n mod 4) + 7 to 8(n mod 4) of word n/4 of that buffer.

.. list-table::
   :header-rows: 1

   * - words
     - contents
   * - 0 to 127
     - TX buffers 0 to 3, 32 words each, buffer d at word 32d
   * - 128 to 255
     - link lists, link i of bank k of slotframe f at word 128 + 64f +
       32k + i
   * - 256 to 479
     - RX buffers 0 to 6, 32 words each, buffer b at word 256 + 32b
   * - 480 to 507
     - RX metadata, 4 words per buffer, buffer b at word 480 + 4b
   * - 508 to 511
     - not used by the block

You reach word w at APB byte address 0x800 + 4w. The RAM contents after
reset are undefined, and the block reads no word that you have not written.

The RAM has one port, shared by three engines (the RX buffer writer, the TX
frame source and the scheduler's walker) and the host window. Every engine
holds its request until it is granted and makes no request in the three
cycles after its own grant. Requests are granted in the priority order RX,
TX, scheduler, host, so a host access waits at most four cycles.

Registers
---------

Registers are 32 bits wide. An access to an address below 0x800 that is not
listed gives PSLVERR, reads zero and changes nothing. PADDR[1:0] are
ignored. A RAM window access waits for the packet RAM (see "Packet
RAM"): pready is low for up to three cycles of the access phase of a write
and for one to four cycles of a read. Reserved bits read as zero and ignore
writes, and writes to read-only fields and read-only registers are ignored.
A write sets all writable fields of the word at once.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - reset
     - contents
   * - 0x000
     - CTRL
     - 0
     - run, scan, promiscuous, CCA enable
   * - 0x004
     - STATUS
     - 0
     - schedule and slotframe state
   * - 0x008
     - IRQ_STATUS
     - 0
     - interrupt status bits, write one to clear
   * - 0x00C
     - IRQ_ENABLE
     - 0
     - interrupt enable bits
   * - 0x010
     - START_ASN_LO
     - 0
     - ASN of the first slot 31:0
   * - 0x014
     - START_ASN_HI
     - 0
     - ASN of the first slot 39:32
   * - 0x018
     - START_TIME_LO
     - 0
     - start of the first slot 31:0
   * - 0x01C
     - START_TIME_HI
     - 0
     - start of the first slot 47:32
   * - 0x020
     - ASN_LO
     - 0
     - ASN of the current slot 31:0, reading takes the snapshot
   * - 0x024
     - ASN_HI
     - 0
     - snapshot ASN 39:32
   * - 0x028
     - PAN_ID
     - 0
     - PAN ID
   * - 0x02C
     - SHORT_ADDR
     - 0x0000_FFFE
     - short address
   * - 0x030
     - EXT_ADDR_LO
     - 0
     - extended address 31:0
   * - 0x034
     - EXT_ADDR_HI
     - 0
     - extended address 63:32
   * - 0x038
     - SCAN_CHANNEL
     - 0
     - channel index while scanning
   * - 0x03C
     - HOP_LEN
     - 1
     - length of the hopping list
   * - 0x040
     - HOP_LIST_LO
     - 0
     - hopping list entries 0 to 7
   * - 0x044
     - HOP_LIST_HI
     - 0
     - hopping list entries 8 to 15
   * - 0x048
     - CSMA
     - 0x0040_2371
     - backoff, retries and TSU frame limits
   * - 0x04C
     - US_TICKS
     - 80
     - ticks per template microsecond
   * - 0x050
     - BYTE_TICKS
     - 2,560
     - ticks per byte on air
   * - 0x054
     - TX_LEAD
     - 0
     - valid to SFD without CCA, ticks
   * - 0x058
     - TX_LEAD_CCA
     - 0
     - valid to SFD with CCA, ticks
   * - 0x05C
     - RX_LATENCY
     - 0
     - SFD on air to strobe, ticks
   * - 0x060
     - PREFETCH
     - 200
     - prefetch before the slot end, us
   * - 0x064
     - TS_CCA_OFFSET
     - 1,800
     - template, us
   * - 0x068
     - TS_CCA
     - 128
     - template, us
   * - 0x06C
     - TS_TX_OFFSET
     - 2,120
     - template, us
   * - 0x070
     - TS_RX_OFFSET
     - 1,020
     - template, us
   * - 0x074
     - TS_RX_ACK_DELAY
     - 800
     - template, us
   * - 0x078
     - TS_TX_ACK_DELAY
     - 1,000
     - template, us
   * - 0x07C
     - TS_RX_WAIT
     - 2,200
     - template, us
   * - 0x080
     - TS_ACK_WAIT
     - 400
     - template, us
   * - 0x084
     - TS_RX_TX
     - 192
     - template, us
   * - 0x088
     - TS_MAX_ACK
     - 2,400
     - template, us
   * - 0x08C
     - TS_MAX_TX
     - 4,256
     - template, us
   * - 0x090
     - TS_LENGTH
     - 10,000
     - template, us
   * - 0x0A0, 0x0B0
     - SF0_SIZE, SF1_SIZE
     - 1
     - slotframe size
   * - 0x0A4, 0x0B4
     - SF0_CTRL, SF1_CTRL
     - 0
     - enable, swap request, active bank
   * - 0x0A8, 0x0B8
     - SF0_LINKS, SF1_LINKS
     - 0
     - link counts and start index
   * - 0x100 + 8d
     - DESCd_QUEUE
     - 0
     - queue descriptor d (d = 0 to 3)
   * - 0x104 + 8d
     - DESCd_STATUS
     - 0
     - state of descriptor d, write to free it
   * - 0x140 + 4n
     - NBRn
     - 0x0002_0000
     - neighbor n (n = 0 to 7)
   * - 0x160
     - NBR_ANY
     - 0x0002_0000
     - backoff of broadcast frames
   * - 0x164
     - RX_FULL
     - 0
     - RX buffers holding a frame, write ones to release
   * - 0x168
     - LFSR_SEED
     - 0x0000_ACE1
     - backoff LFSR, write to seed it
   * - 0x800 to 0xFFC
     - RAM
     - undefined
     - packet RAM window

The register header names the address of each register ``CTY_TSCH_``,
the register name and ``_OFFSET`` (a macro of the index for SFn, DESCd and
NBRn, named without the index). The template registers TS_CCA_OFFSET to
TS_LENGTH are the exception, and their addresses end in ``_REG``
(``CTY_TSCH_TS_CCA_OFFSET_REG`` is 0x064 and ``CTY_TSCH_TS_CCA_REG`` is
0x068).

Access is RO (read only), RW (read and write), W1C (read, and a one written
clears the bit), W1S (a one written sets a request, read shows it) or WO
(write only, reads zero).

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - access
     - reset
     - meaning
   * - CTRL
     - 0
     - RUN
     - RW
     - 0
     - start or stop, see "Start" and "Stop", cleared by the block at a
       refusal, START_LATE or TIME_LOST
   * - CTRL
     - 1
     - SCAN
     - RW
     - 0
     - listen on SCAN_CHANNEL while stopped
   * - CTRL
     - 2
     - PROMISCUOUS
     - RW
     - 0
     - keep every frame with a good FCS
   * - CTRL
     - 3
     - CCA_EN
     - RW
     - 0
     - CCA before host and TSU frames in shared cells
   * - STATUS
     - 0
     - RUNNING
     - RO
     - 0
     - the schedule runs
   * - STATUS
     - 1
     - PENDING
     - RO
     - 0
     - the start is pending
   * - STATUS
     - 2
     - SYNC
     - RO
     - 0
     - ``tsu_tsch_sync``
   * - STATUS
     - 4:3
     - SF_ACTIVE
     - RO
     - 0
     - walker of slotframe 0 (bit 3) and 1 (bit 4) running
   * - STATUS
     - 6:5
     - BANK
     - RO
     - 0
     - active bank of slotframe 0 and 1
   * - STATUS
     - 8:7
     - SWAP_PENDING
     - RO
     - 0
     - swap requested for slotframe 0 and 1
   * - IRQ_STATUS
     - 11:0
     - (bits)
     - W1C
     - 0
     - see "Interrupts"
   * - IRQ_ENABLE
     - 11:0
     - (bits)
     - RW
     - 0
     - same bit positions
   * - START_ASN_LO
     - 31:0
     - START_ASN_LO
     - RW
     - 0
     - START_ASN[31:0]
   * - START_ASN_HI
     - 7:0
     - START_ASN_HI
     - RW
     - 0
     - START_ASN[39:32]
   * - START_TIME_LO
     - 31:0
     - START_TIME_LO
     - RW
     - 0
     - START_TIME[31:0], ticks of network time
   * - START_TIME_HI
     - 15:0
     - START_TIME_HI
     - RW
     - 0
     - START_TIME[47:32]
   * - ASN_LO
     - 31:0
     - ASN_LO
     - RO
     - 0
     - ASN[31:0] of the current slot, START_ASN while the start is
       pending, or of the last slot after a stop
   * - ASN_HI
     - 7:0
     - ASN_HI
     - RO
     - 0
     - ASN[39:32] as of the last ASN_LO read
   * - PAN_ID
     - 15:0
     - PAN_ID
     - RW
     - 0
     - PAN ID for the filter
   * - SHORT_ADDR
     - 15:0
     - SHORT_ADDR
     - RW
     - 0xFFFE
     - short address, 0xFFFE for none
   * - EXT_ADDR_LO
     - 31:0
     - EXT_ADDR_LO
     - RW
     - 0
     - extended address 31:0, byte 0 is the first byte on air
   * - EXT_ADDR_HI
     - 31:0
     - EXT_ADDR_HI
     - RW
     - 0
     - extended address 63:32
   * - SCAN_CHANNEL
     - 3:0
     - SCAN_CHANNEL
     - RW
     - 0
     - channel index while scanning
   * - HOP_LEN
     - 4:0
     - L
     - RW
     - 1
     - 1 to 16, other values are a schedule error at use
   * - HOP_LIST_LO
     - 31:0
     - entries 0 to 7
     - RW
     - 0
     - entry i in bits 4i + 3 to 4i
   * - HOP_LIST_HI
     - 31:0
     - entries 8 to 15
     - RW
     - 0
     - entry i in bits 4(i − 8) + 3 to 4(i − 8)
   * - CSMA
     - 3:0
     - MIN_BE
     - RW
     - 1
     - minimum backoff exponent
   * - CSMA
     - 7:4
     - MAX_BE
     - RW
     - 7
     - maximum backoff exponent
   * - CSMA
     - 11:8
     - MAX_RETRIES
     - RW
     - 3
     - retries of a host frame
   * - CSMA
     - 15:12
     - SYNC_BE
     - RW
     - 2
     - exponent of the TSU frame's window
   * - CSMA
     - 23:16
     - SYNC_HOLD_MAX
     - RW
     - 64
     - slots that a TSU frame may wait
   * - US_TICKS
     - 7:0
     - US_TICKS
     - RW
     - 80
     - ticks per template microsecond, at least 1
   * - BYTE_TICKS
     - 11:0
     - BYTE_TICKS
     - RW
     - 2,560
     - ticks per byte, at least 1
   * - TX_LEAD
     - 15:0
     - TX_LEAD
     - RW
     - 0
     - ticks
   * - TX_LEAD_CCA
     - 15:0
     - TX_LEAD_CCA
     - RW
     - 0
     - ticks
   * - RX_LATENCY
     - 11:0
     - RX_LATENCY
     - RW
     - 0
     - ticks
   * - PREFETCH
     - 15:0
     - PREFETCH
     - RW
     - 200
     - us before the end of the slot
   * - TS_CCA_OFFSET to TS_LENGTH
     - 15:0
     - (template)
     - RW
     - see above
     - us
   * - SFn_SIZE
     - 15:0
     - SIZE
     - RW
     - 1
     - slotframe size, a write while running is a resize
   * - SFn_CTRL
     - 0
     - ENABLE
     - RW
     - 0
     - slotframe enable
   * - SFn_CTRL
     - 1
     - SWAP
     - W1S
     - 0
     - bank swap request at the next wrap, reads 1 while pending
   * - SFn_CTRL
     - 2
     - BANK
     - RO
     - 0
     - active bank
   * - SFn_LINKS
     - 5:0
     - COUNT0
     - RW
     - 0
     - links in bank 0, 0 to 32
   * - SFn_LINKS
     - 13:8
     - COUNT1
     - RW
     - 0
     - links in bank 1, 0 to 32
   * - SFn_LINKS
     - 21:16
     - START_INDEX
     - RW
     - 0
     - pointer at the start, enable or resize, 0 to 32
   * - DESCd_QUEUE
     - 6:0
     - LENGTH
     - RW
     - 0
     - frame bytes without FCS, 1 to 125
   * - DESCd_QUEUE
     - 14:8
     - ASN_OFFSET
     - RW
     - 0
     - byte offset of the 5-byte ASN field, 0 for none
   * - DESCd_QUEUE
     - 19:16
     - NEIGHBOR
     - RW
     - 0
     - neighbor index 0 to 7, or 15
   * - DESCd_STATUS
     - 1:0
     - STATE
     - RO
     - 0
     - 0 FREE, 1 QUEUED, 2 LOCKED, 3 DONE
   * - DESCd_STATUS
     - 3:2
     - RESULT
     - RO
     - 0
     - 0 OK, 1 NO_ACK, 2 CCA_FAIL
   * - DESCd_STATUS
     - 7:4
     - RETRIES
     - RO
     - 0
     - failed attempts, saturating at 15
   * - DESCd_STATUS
     - 27:16
     - TIME_CORRECTION
     - RO
     - 0
     - from the ACK, signed us
   * - DESCd_STATUS
     - 31
     - FREE
     - WO
     - 0
     - writing 1 is a FREE command
   * - NBRn
     - 15:0
     - KEY
     - RW
     - 0
     - short address, or bits 15:0 of the extended address
   * - NBRn
     - 16
     - VALID
     - RW
     - 0
     - the entry takes part in the duplicate test
   * - NBRn, NBR_ANY
     - 20:17
     - BE
     - RO
     - 1
     - backoff exponent
   * - NBRn, NBR_ANY
     - 27:21
     - WINDOW
     - RO
     - 0
     - backoff window, shared cells
   * - NBRn
     - 28
     - RECORD_VALID
     - RO
     - 0
     - a DSN is recorded
   * - RX_FULL
     - 6:0
     - FULL
     - W1C
     - 0
     - buffer b holds a delivered frame, a 1 written releases it
   * - LFSR_SEED
     - 15:0
     - SEED
     - RW
     - 0xACE1
     - a write loads the LFSR (0 loads 0xACE1), a read returns its state

A write of DESCd_QUEUE is a QUEUE command. A read returns the fields of the
last accepted QUEUE. A write of NBRn sets KEY and VALID, clears
RECORD_VALID, and sets BE to MIN_BE and WINDOW to 0. NBR_ANY is read-only,
and a write of it is ignored. A write of LFSR_SEED loads the LFSR as
described in "LFSR". A write of CTRL that leaves RUN as it reads is neither
a start nor a stop. When the block clears RUN (on RUN_REFUSED, START_LATE or
TIME_LOST) in the cycle of the access phase of a CTRL write, the clear wins.
The RUN bit of the write is lost and its other bits are written. Reading
ASN_LO copies ASN[39:32] into the snapshot that ASN_HI returns.

The template, US_TICKS, BYTE_TICKS, TX_LEAD, TX_LEAD_CCA, RX_LATENCY and
PREFETCH are read whenever the block uses them, so change them only while
the schedule is stopped. SFn_LINKS, HOP_LIST, PAN_ID, the addresses and
CSMA may be changed at any time.

Interrupts
----------

``tsch_host_irq`` is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. An event sets its IRQ_STATUS bit at the end of the cycle in
which it is raised, so the bit reads 1 from the next cycle, and
``tsch_host_irq`` follows one cycle after the event. A write-one-to-clear in
the cycle in which the bit is set again leaves it set. An IRQ_ENABLE write
takes effect on the interrupt in the cycle after its access phase. A bit
records that at least one such event happened since it was last cleared.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - TX_DONE
     - a descriptor became DONE
   * - 1
     - RX_READY
     - a frame was delivered
   * - 2
     - SCHED_ERROR
     - a slotframe stopped on a link, start index, size or L error
   * - 3
     - START_LATE
     - a start found START_TIME less than START_LEAD ahead
   * - 4
     - RUN_REFUSED
     - a start was refused
   * - 5
     - TIME_LOST
     - the schedule or the pending start stopped on a time step or a late
       slot
   * - 6
     - SYNC_LOST
     - the sync flag fell while running or pending
   * - 7
     - RX_OVERFLOW
     - a kept frame found no RX buffer
   * - 8
     - RX_DROP
     - a frame failed its FCS, was truncated or was filtered out
   * - 9
     - SLOT_CUT
     - an activity was cut at the end of a slot
   * - 10
     - STARTED
     - the first slot started
   * - 11
     - DESC_REFUSED
     - a QUEUE or FREE command was refused

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - result
   * - no ACK, NACK or CCA busy
     - retry, with TSCH CSMA-CA on shared cells, NO_ACK or CCA_FAIL after
       MAX_RETRIES retries
   * - FCS failure, truncation, or frame filtered out
     - dropped, no ACK, RX_DROP
   * - no free RX buffer
     - NACK if the frame gets an ACK, dropped, RX_OVERFLOW
   * - unsorted or out-of-range link, wrong start index, bad SIZE
     - that slotframe stops, SCHED_ERROR
   * - bad L
     - both slotframes stop, SCHED_ERROR
   * - START_TIME less than START_LEAD ahead at the start
     - nothing starts, START_LATE
   * - start with the sync flag low, or while running or pending
     - refused, RUN_REFUSED
   * - time step while running or pending, or a slot whose successor has
       begun
     - the schedule stops at once, TIME_LOST
   * - sync flag low while running
     - no frame sent, planned frames NOT_SENT, SYNC_LOST
   * - activity at the end of its slot
     - cut, SLOT_CUT
   * - TSU frame without a grant for SYNC_HOLD_MAX slots, or offered while
       stopped
     - cca_abort to the TSU
   * - QUEUE or FREE not allowed in the descriptor's state, or bad QUEUE
       fields
     - refused, DESC_REFUSED

Reset
-----

``rst_n`` resets the whole block. It is asserted asynchronously and released
synchronously after two clock edges. While the synchronized reset is
asserted, ``pready``, ``tsch_radio_tx_valid``, ``tsch_radio_rx_on``,
``tsch_radio_tx_cca``, ``tsch_host_irq``, ``tsch_tsu_tx_ready``,
``tsch_tsu_tx_start`` and ``tsch_tsu_cca_abort`` are low, and the RX inputs,
the TSU's TX inputs and the radio's TX strobes are ignored. An APB access
whose setup phase is in the first cycle after the synchronized reset is
released is served normally, and so is an SFD in that cycle.

After reset every register holds its reset value, the schedule is stopped,
every descriptor is FREE, every RX buffer is free, every
neighbor entry and NBR_ANY has BE = 1, window 0, VALID and RECORD_VALID
clear, and the LFSR holds 0xACE1. The packet RAM keeps whatever it held, and
nothing reads it before you write it. A TSU valid that is high in the first
cycle after reset is an offer, and is refused because the schedule is
stopped.

Requests that meet
------------------

P is the prefetch cycle that fixes the plan of the next slot, and D a
descriptor that P locks. Host commands are placed by the cycle in which they
reach their unit, which is the cycle after their access phase.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - QUEUE of any descriptor reaching the queue in P − 1 or earlier
     - queued before P, eligible in P
   * - QUEUE reaching the queue in P
     - not seen by the plan of P, queued at the end of P, eligible from the
       next prefetch
   * - FREE of D reaching the queue in P − 1 or earlier
     - D is freed and P does not choose it
   * - FREE of D reaching the queue in P or later, while D is LOCKED
     - refused, DESC_REFUSED, the lock wins
   * - FREE of another descriptor in P
     - applied, the plan is unchanged
   * - neighbor write reaching the queue in P − 1 or earlier
     - P uses the new entry, so the window is 0
   * - neighbor write reaching the queue in P
     - P decides on the old window, then the write applies and overrides
       the countdown of P for that entry
   * - neighbor write, an outcome and a countdown on one entry in one cycle
     - the write wins, then the outcome's backoff, then the countdown (the
       LFSR still steps for the outcome's draw)
   * - outcome of a descriptor in P
     - P sees it still LOCKED, so its neighbor offers nothing in P
   * - QUEUE or FREE and an outcome for one descriptor in one cycle
     - the command is judged on the state at the start of the cycle, LOCKED,
       so it is refused and the outcome applies
   * - host write of a link in the active bank
     - used by the first walk read after the write, see "Walker"
   * - host write of a link in the active bank and a walk read of it in one
       cycle
     - the walk reads the old word
   * - SWAP request reaching the scheduler in the first cycle of a walk for
       counter 0
     - taken by that walk
   * - SFn_CTRL, SFn_SIZE or HOP_LEN write reaching the scheduler in the
       cycle in which a slot starts
     - A is the ASN of the slot that starts
   * - TSU offer in P
     - not part of P, its window is drawn at the end of P, and its first
       possible grant is at the next prefetch
   * - TSU offer and an outcome draw in one cycle
     - the outcome takes the first LFSR step
   * - TSU offer while stopped or pending
     - refused in the next cycle, its window is still drawn
   * - LFSR_SEED write and a draw in one cycle
     - the write wins, and the draw steps from the written value
   * - CTRL write whose access phase meets the block's clear of RUN
     - the clear wins, the other fields of the write are written
   * - stop command while pending
     - start cancelled, plan NOT_SENT, TSU frame refused
   * - stop command before the TX valid instant of the slot
     - the frame of the slot is sent, with its ACK window
   * - stop command during CCA, TX, the ACK window, RX or an ACK
     - the slot completes as if no stop had come
   * - stop command after P
     - the current slot completes, the plan of the next slot gets NOT_SENT
       at the slot end, a TSU frame granted for it is refused then
   * - stop command in P
     - P makes its plan, which gets NOT_SENT at the slot end
   * - stop command in the cycle in which a slot starts
     - that slot runs to its end
   * - step while pending
     - start cancelled, TIME_LOST, plan NOT_SENT
   * - step before the TX valid instant or the RX open instant
     - nothing more is sent or received, the plan of the slot gets NOT_SENT
   * - step while valid is high (CCA or TX)
     - the frame finishes by its last byte or cca_abort, with outcome SENT,
       NO_ACK (AR set, no ACK window) or CCA_BUSY
   * - step in the ACK window
     - rx_on falls, NO_ACK
   * - step during RX
     - rx_on falls, the frame is delivered if the radio completes it, with
       no ACK
   * - step between a received frame and its ACK
     - the ACK is not sent (the metadata still says ACK), the record is
       written if the frame was delivered
   * - step during an ACK on air
     - the ACK finishes
   * - step in the cycle of a prefetch
     - no prefetch, no countdown, no lock
   * - step after P
     - the plan of the next slot gets NOT_SENT at once
   * - start command and a step in one cycle
     - TIME_LOST, nothing starts
   * - two frames with the same DSN from one known sender, the first
       delivered
     - the second gets an ACK with NACK clear and is not delivered
   * - DSN 255 delivered, then DSN 0
     - DSN 0 is new, delivered, the record becomes 0
   * - DSN equal to the record after a neighbor write of the entry
     - delivered, the write cleared the record
   * - duplicate test and a neighbor write of that entry in one cycle
     - the test uses the entry as it was at the start of the cycle
   * - record update and a neighbor write of that entry in one cycle
     - the write wins, the record stays invalid
   * - RX_FULL release and a buffer reservation in one cycle
     - the reservation sees the buffer as it was at the start of the cycle
   * - W1C of an interrupt bit and its event
     - the bit stays set
   * - IRQ_ENABLE write and an event
     - the bit is set, and the interrupt follows the written enable

Targets
-------

These figures are this specification's targets for the block.

.. list-table::
   :header-rows: 1

   * - item
     - target
   * - cells (make synth, IHP SG13G2)
     - under 12,000 standard cells, plus one RM_IHPSG13_1P_512x32 macro
   * - clock
     - 80 MHz at the slow corner with no negative slack, make pnr clean
   * - TX SFD instant
     - slot start + TS_TX_OFFSET within ±1 us, with TX_LEAD calibrated and
       clocks up to 400 ppm apart
   * - ACK SFD instant
     - nominal end of the received frame + TS_TX_ACK_DELAY within ±1 us
   * - time correction
     - within ±1 us in every Enhanced ACK between two TSU-synced nodes
   * - slot throughput
     - every slot of a slotframe can carry a maximum-size frame and its ACK,
       back to back, at the default template
   * - RX bytes
     - one byte per cycle sustained
   * - host access
     - a RAM window access waits at most four cycles
