Clarity-TSCH design
===================

cty_tsch_mem
------------

cty_tsch_mem holds the packet RAM and grants it to one of four requesters in
each cycle. A request is a ram_req_t (valid, write, word address, data). The
grant is combinational, by fixed priority RX > TX > scheduler > host, and
comes in the cycle in which the access is made. The granted request goes
straight to the RAM, so the arbiter has no flops. Read data leaves the RAM on
``mem_all_rdata`` in the cycle after the grant and goes to every port. Each
engine knows its own reads, and the word stays on ``mem_all_rdata`` until the
next read.

.. list-table::
   :header-rows: 1

   * - rule
     - cycles
   * - grant of a request
     - same cycle, no grant in reset
   * - read data after a read grant
     - 1
   * - engine request after its own grant
     - not in the next three cycles
   * - host request waiting for its grant
     - at most 3, granted at the latest in its fourth cycle

A request that is not granted must be held unchanged until it is. Every
engine (RX, TX, scheduler) requests at most once in any four cycles, counted
from its grant, so the three engines take at most three of any four
consecutive cycles, and the host is granted within four. The checker asserts
the spacing of each engine, the hold of a waiting request, the priority, the
host bound, and the read data of every word written since reset.

Every port writes whole words, so the bit mask of the RAM is tied to ones.
The RAM wrapper, cty_tsch_ram, has two views. The behavioral model in
rtl/cty_tsch_ram.sv serves simulation, lint, elab and formal. It has no reset,
its contents start undefined, and its read register is loaded only by a
read, as in the macro. The synthesis view in rtl/syn/cty_tsch_ram.sv is
picked by the synthesis file list and instantiates
RM_IHPSG13_1P_512x32_c2_bm_bist with its BIST port held off and A_DLY at 1,
as the datasheet recommends.

The macro's clock-to-output delay is 6.45 ns at the slow corner, which
leaves about 6 ns of the 12.5 ns cycle for the logic behind
``mem_all_rdata``. Every reader must therefore register the word after at
most a few gates.

cty_tsch_regs
-------------

cty_tsch_regs is the APB3 slave. The word index (PADDR[8:2]) and the RAM
window bit (PADDR[11]) are registered in every cycle, so the access phase of
a register finds its own decode in flops and completes without wait states.
The flop that holds pready high after reset makes an access whose setup
phase fell in reset wait one cycle.

Configuration is kept in one group per word, described by a table of stored
bits and reset values. A group of eight bits or more is a cty_gated_reg,
narrower groups are enable flops, and the reserved bits of a group are
masked, so synthesis removes their flops. The configuration outputs are
wired from these groups.

A read decodes the registered word index in its access phase, with the same
decode as the writes, and ORs the selected word into ``prdata``. A flag
registered from the setup phase of a read enables the decode, so ``prdata``
is zero outside reads. The data is taken in the access phase, so a read
that follows a command sees its effect.

Commands
~~~~~~~~

A command is a one-cycle strobe, registered from the access phase of the
write that carries it. The payload of every descriptor, neighbor, LFSR seed
and RX release command comes from one 20-bit register loaded by the write,
and the descriptor or neighbor index from three bits of the word index.

.. list-table::
   :header-rows: 1

   * - command
     - write that sends it
   * - regs_slot_cmd.run
     - CTRL with RUN = 1 while the schedule neither runs nor is pending
   * - regs_slot_cmd.stop
     - CTRL with RUN = 0 while the schedule runs or is pending
   * - regs_sched_cmd.enable_write[f]
     - SFf_CTRL whose ENABLE differs from the stored one
   * - regs_sched_cmd.size_write[f]
     - SFf_SIZE
   * - regs_sched_cmd.swap[f]
     - SFf_CTRL with SWAP = 1
   * - regs_sched_cmd.hop_len_write
     - HOP_LEN
   * - regs_txq_desc_cmd.queue
     - DESCd_QUEUE
   * - regs_txq_desc_cmd.free
     - DESCd_STATUS with bit 31 = 1
   * - regs_txq_nbr_cmd.write
     - NBRn
   * - regs_rx_release
     - RX_FULL, the ones written
   * - regs_txq_seed.write
     - LFSR_SEED, with bits 15:0 in regs_txq_seed.value

CTRL.RUN reads as last written. The configuration word that a command
refers to (for example SFf_SIZE) is loaded at the end of the access phase,
so the unit sees the new value together with the strobe.

RAM window
~~~~~~~~~~

An access to 0x800 to 0xFFF is a RAM access. A small state machine (idle,
request, read) raises the host request in the first cycle of the access
phase. The word address and write data are taken from PADDR and PWDATA,
which APB holds through the access phase, so the request has no data flops.

.. list-table::
   :header-rows: 1

   * - access
     - pready low in the access phase
   * - write
     - 0 to 3 cycles, pready high in the cycle of the grant
   * - read
     - 1 to 4 cycles, pready high in the cycle after the grant, with the
       RAM word on ``prdata``

Interrupts
~~~~~~~~~~

Each event input sets its IRQ_STATUS bit at the end of the cycle in which it
is high. A write of ones to IRQ_STATUS clears those bits, except a bit whose
event is high in the same cycle, which stays set. ``tsch_host_irq`` is the
OR of the status and enable flops ANDed bit by bit. Both change at the end
of the cycle of their event or write, so the line follows in the next
cycle. TX_DONE is the OR of the four descriptor strobes and SCHED_ERROR the
OR of the two slotframe errors.

Reading ASN_LO copies ASN[39:32] into an 8-bit snapshot, which ASN_HI
returns, so the two halves belong together.

Area
~~~~

Synthesized alone, the unit takes 3,590 cells with 710 flops and 36 clock
gates, and 4.3 ns of setup slack at the slow corner. Most of its logic is
the read selection of about 1,120 readable bits, at about one cell per bit.
The read decode from the word index saves the 62 select flops of a one-hot
select and shares its decode with the writes. Alone, the flow maps the read
path, which is then the unit's longest, for speed, so the unit count is
higher than with one-hot select flops (3,006 cells). Inside cty_tsch the
longest path lies elsewhere and the read path is mapped for area, and the
block is 509 cells smaller with the decode than with the select flops.

cty_tsch_seq
------------

cty_tsch_seq runs one slot at a time from the plan that the queue presents
at P + 1, and it owns the radio control lines and the radio TX port. It has
no timer of its own. Every instant it needs goes through the instant service
of the slot clock, one request at a time, and a new request cancels the one
before it. A request is a one-cycle strobe whose base is the slot start, the
instant that fired last (``slot_seq_instant``) or the SFD time of the frame
being received, which the sequencer keeps itself (see "Frame of an RX
cell").

.. list-table::
   :header-rows: 1

   * - instant
     - base
     - template field
     - bytes
     - lead
   * - TX valid
     - slot start
     - TS_TX_OFFSET
     - 0
     - TX_LEAD, or TX_LEAD_CCA on a shared cell with CCA_EN
   * - TX end
     - slot start
     - TS_TX_OFFSET
     - LENGTH + 3
     - none
   * - ACK window open
     - TX end
     - TS_RX_ACK_DELAY
     - 0
     - none
   * - ACK window close
     - ACK window open
     - TS_ACK_WAIT
     - 0
     - none
   * - ACK limit
     - SFD time
     - TS_MAX_ACK
     - 0
     - none
   * - RX open
     - slot start
     - TS_RX_OFFSET
     - 0
     - none
   * - RX close
     - RX open
     - TS_RX_END (RX wait)
     - 0
     - none
   * - expected SFD
     - slot start
     - TS_TX_OFFSET
     - 0
     - none
   * - RX limit
     - SFD time
     - TS_MAX_TX
     - 0
     - none
   * - ACK valid
     - SFD time
     - TS_TX_ACK_DELAY
     - PHR length + 1
     - TX_LEAD

The plan of the next slot waits in a 12-bit register. At the slot start it
becomes the plan of the current slot, unless a frame of the block is still
on air, in which case the new slot idles and its plan is dropped. A plan is
also dropped when the schedule stops or loses time. A dropped host frame
gets NOT_SENT, and a dropped TSU frame is refused on ``tsch_tsu_cca_abort``.

State machine
~~~~~~~~~~~~~

The sequencer has 17 states. A slot begins in START, one cycle after the
slot start event, when the slot clock shows the new slot start. A TX cell
prepares the frame in the TX source and waits for the TX valid instant
(TX_WAIT). It then sends the frame (TX_SEND), and a host frame with AR goes
on through TX_END, ACK_OPEN, ACK_WINDOW and ACK_RX. An RX cell waits for the
RX open instant (RX_OPEN) and listens (RX_WINDOW). An SFD strobe in the
window moves it to RX_FRAME, which asks for the expected SFD instant. When
that fires, RX_CORR forms the time correction, RX_ARM asks for the RX limit
or, if the frame has ended and needs an ACK, prepares the ACK and asks for
its valid instant (ACK_WAIT, ACK_SEND). TAIL lets a frame finish after the
slot that sent it has ended.

A frame is done when the radio has given tx_start and the TX source has
seen its last byte taken, in either order, or when the radio gives
cca_abort before tx_start. Only the first frame whose SFD strobe comes while
rx_on is high is handled in a window, and the first frame in an ACK window
ends the wait. In an RX cell only the first frame end after the cell
frame's sfd event moves the sequence. A later frame, even one whose SFD
comes in the cycle after the cell frame's last byte, is left to the RX
parser like any frame outside a cell.

The sequencer acts on a fire of the instant service in the next cycle
(``fire_q``). The slot clock withholds a fire in the cycle of a new request,
and the sequencer makes some requests from the fire itself, so acting on the
registered fire avoids a combinational loop between the two units.

Time correction
~~~~~~~~~~~~~~~

The correction is expected SFD minus the SFD time of the received frame.
It is formed by a bit-serial subtractor, one bit a cycle, from the instant
that fired and the SFD time that the sequencer keeps. The kept SFD time
rotates once around while the subtractor reads its lowest bit, so it is
whole again for the ACK instant. Both lie within
US_TICKS × (2\ :sup:`17` − 2) + RX_LATENCY ticks of the slot start, which is
below 2\ :sup:`26`, so 27 bits give the exact difference and the subtractor
takes 27 cycles. Only bits 19:0 are kept. A difference outside
[−2\ :sup:`19`, 2\ :sup:`19` − 1] is clamped to that range, which saturates
the correction in microseconds for every US_TICKS, and goes to the TX
source sign-extended in ``ack_req_t.corr_ticks``.

Frame of an RX cell
~~~~~~~~~~~~~~~~~~~

The RX parser overwrites its frame fields at the next SFD or PHR, which can
come in the cycle after the last byte, while the Enhanced ACK of the cell's
frame goes on air about TS_TX_ACK_DELAY later. The sequencer therefore keeps
what the correction and the ACK read:

.. list-table::
   :header-rows: 1

   * - field
     - kept in
     - from
     - until
   * - SFD time, bits 26:0
     - the sequencer (27 flops)
     - the sfd event of the cell's frame
     - the request of the ACK valid instant, or the end of the cell
   * - DSN, destination bits 15:0, NACK
     - the sequencer (25 flops)
     - the end event of the cell's frame
     - the next end event of a cell's frame
   * - PHR length, address mode, destination bits 63:16
     - the RX parser, held by ``seq_rx_hold``
     - the end event of the cell's frame
     - the ACK is sent, cut or withheld

Outside the RX cell's frame, the SFD time register loads the parser's
``sfd_time`` in every cycle, so at an sfd event it holds the SFD time of
that frame even when the next SFD has already come. An instant based on an
SFD carries these 27 bits over the high bits of the slot start, because the
instant service compares no more. ``seq_rx_hold`` is high from the end event
of a cell frame that needs an ACK until the ACK is done or dropped. The
parser needs its own DSN and the low 16 source bits for the duplicate test
of the frames that follow, so those are copied rather than held.

The checker asserts that the DSN, destination, NACK and PHR length of the
ACK are those of the cell's frame from its end until the ACK is sent or
dropped, that the SFD time is held from the sfd event, and that the
correction turns it once around and keeps the instant it reads.

Radio TX port
~~~~~~~~~~~~~

The owner of the TX port (none, host frame, ACK or TSU frame) is set when
the sequencer starts a frame and cleared when the frame is done. The radio's
tx_start and cca_abort reach the TSU only while it owns the port, through
gates without flops, so the TSU's TX latency calibration is unchanged. The
sequencer's own refusals and ``txq_seq_tsu_abort`` are ORed into
``tsch_tsu_cca_abort``. tx_cca is loaded when a frame is prepared, so it is
stable while valid is high.

Slot end
~~~~~~~~

A slot start, stop or time loss ends the slot in progress. rx_on falls, an
ACK window that has not ended gives NO_ACK, and a frame or ACK that is
prepared but not yet started is dropped with ``seq_tx_abort`` (NOT_SENT or a
TSU refusal). A frame whose valid has risen goes to TAIL and ends by its
last byte or by cca_abort, and a host frame with AR then gets NO_ACK.
SLOT_CUT is raised whenever the slot's sequence had not finished.

Latencies
~~~~~~~~~

Here c is the first cycle in which network time has reached an instant, S
the cycle of the slot start event, and e the cycle of an RX event strobe.

.. list-table::
   :header-rows: 1

   * - event
     - result
   * - plan on ``txq_seq_plan_valid``
     - used at the next slot start event
   * - slot start S
     - channel and RX context from S + 1, TX prepare and first instant
       request in S + 1, SLOT_CUT in S + 1
   * - instant reached in c
     - ``slot_seq_fire`` in c, send and the next request in c + 1, valid,
       rx_on and outcome change in c + 2
   * - SFD strobe or frame end in e
     - next request in e, rx_on falls and outcome in e + 1
   * - ``radio_tsch_cca_abort`` in a
     - ``seq_tx_abort`` in a, valid low in a + 1, CCA_BUSY in a + 1
   * - frame done in d
     - SENT in d + 1
   * - stop or time loss in S
     - NOT_SENT of the dropped plan in S + 1 (S + 2 if a host outcome of
       the current slot takes S + 1), TSU refusal in S + 1
   * - radio tx_start and cca_abort
     - on the TSU strobes in the same cycle

While the schedule is stopped and CTRL.SCAN is set, rx_on, the channel and
the scan bit of the RX context follow the configuration and the slot state
without a flop, so they change in the cycle after the access phase. A frame
of the block still on air after a stop keeps rx_on low and the channel of its
slot until it is done. The RX context takes the channel from the radio
channel output, so a frame received in scan records SCAN_CHANNEL. Its
slotframe is that of the cell of the slot in progress, and 0 in a slot
without a cell, in a slot that idles behind a frame still on air, and while
the schedule is stopped.

Area
~~~~

Synthesized alone, the unit takes 1,063 cells with 146 flops, and 3.4 ns of
setup slack at the slow corner. Of the flops, 52 keep the frame of an RX
cell. Most of its logic is the multiplexer on the 48-bit request base (3:1
on the low 27 bits, 2:1 above them) and the 27:1 bit select of the expected
instant in the serial subtractor, which replaces a 48-bit subtractor that
would not meet the cycle at the slow corner as a ripple chain.

cty_tsch_tx
-----------

cty_tsch_tx is the TX byte source. The sequencer prepares a frame with
``seq_tx_req.valid`` (source and descriptor) and starts it with
``seq_tx_req.send``. Preparation fetches the first word of a host frame or
divides the time correction of an ACK, so valid can rise in the cycle after
send whatever the RAM is doing. If send comes before preparation has
finished, valid rises in the cycle after it finishes.

.. list-table::
   :header-rows: 1

   * - source
     - prepared, counted from the prepare strobe in p
   * - host frame
     - p + 4, one cycle more per cycle of grant wait
   * - Enhanced ACK
     - p + 21
   * - TSU frame
     - p + 1

Host frames
~~~~~~~~~~~

The PHR is LENGTH + 2, followed by the frame bytes from TX buffer d and the
FCS. Bytes come from two buffers: the next word (32 bits) and bytes 1 to 3
of the current word (24 bits). Byte 0 of a word is sent straight from the
next-word buffer. When it is taken, the rest of the word moves over and the
next word is requested in the following cycle. The fetch reads only the
words that hold frame bytes and keeps three idle cycles after every grant.
At one byte per cycle a word is needed every four cycles, so the stream
never waits for the RAM as long as a request is granted in its first or
second cycle, which the arbiter's priorities ensure. The checker asserts
that a word is present whenever its first byte is offered.

The ASN is latched when the frame starts, so a frame still on air after its
slot ends carries the ASN of the slot in which it went on air. Bytes
ASN_OFFSET to ASN_OFFSET + 4 are replaced by it, least significant byte
first, when ASN_OFFSET is not 0. The first of them is found by comparing the
byte count with ASN_OFFSET, and a flag per later byte moves along as the
bytes are taken, so the ASN bytes are picked without a subtractor. The FCS runs over the bytes as sent. The
two FCS bytes run through the same CRC update, which shifts the high byte
down, so both are sent from the low byte of the CRC register. AR (bit 5 of
byte 0) and the DSN (byte 2) are captured as sent for the sequencer.

Enhanced ACK
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bytes
     - content
   * - PHR
     - 11 (short destination) or 17 (extended)
   * - 0, 1
     - frame control 0x2A42 or 0x2E42
   * - 2
     - DSN
   * - 3 to 4, or 3 to 10
     - destination, the sender's source address
   * - next 2
     - header IE descriptor 0x0F02 (time correction, length 2)
   * - next 2
     - correction [11:0] in microseconds, bit 15 NACK
   * - last 2
     - FCS

The divider works on the magnitude of bits 19:0 of the correction. It is a
restoring divider by US_TICKS with one quotient bit a cycle, 20 cycles in
all, on a 20-bit dividend register that becomes the quotient and an 8-bit
remainder. A quotient of 2,048 or more, or a correction outside the 20-bit
range, saturates to 2,047 or −2,048. The quotient is rounded toward zero
and negated for a negative correction. The two negations and the trial
subtraction use ripple carries, which fit the cycle at these widths.

TSU frames
~~~~~~~~~~

A TSU frame passes the TSU's valid and data to the radio and the radio's
ready back to the TSU without flops. The pass ends after the PHR and the
number of bytes that the PHR gives, so a gap in the TSU's valid inside the
frame does not end it.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - result
   * - send in s, frame prepared
     - valid high from s + 1
   * - ``seq_tx_abort`` in a
     - valid and the TSU ready low from a + 1
   * - last FCS byte taken in b
     - valid low and ``tx_seq_status.done`` high in b + 1
   * - word granted in g
     - word in the buffer from g + 2, no TX request in g + 1 to g + 3

Area
~~~~

Synthesized alone, the unit takes 1,374 cells with 188 flops and 6 clock
gates, and 3.4 ns of setup slack at the slow corner. The flops are the two
word buffers (56), the latched ASN (40), the divider (35), the CRC (16),
the DSN (8) and the ASN position flags (4), most of them in gated groups.
Each byte of the ACK and each byte of a host frame is picked by an AND-OR
over decoded positions. The outgoing byte, with its 27 byte sources and the
CRC behind it, is the largest logic.

cty_tsch_rx
-----------

cty_tsch_rx takes every frame on the radio's RX port, walks its MAC header
as the bytes arrive, checks the FCS and decides about the frame two cycles
after its last byte. Its buffer writer, cty_tsch_rx_buf, reserves an RX
buffer at the PHR, writes the frame without its FCS one word per four bytes,
and writes the four metadata words after the decision. The unit has no
state that depends on the schedule, so it listens in the same way whether
the schedule runs, scans or is stopped.

Header walk
~~~~~~~~~~~

A field pointer names the header field that the next PSDU byte belongs to:
frame control, DSN, destination PAN ID, destination address, source PAN ID,
source address, header IE descriptor, header IE content and payload. At
the last byte of a field the pointer moves to the next field that the frame
control asks for, so absent fields cost no cycle. The presence of the PAN
IDs follows the frame version.

.. list-table::
   :header-rows: 1

   * - version
     - destination PAN ID present
     - source PAN ID present
   * - 0 and 1
     - with a destination address
     - with a source address and PAN ID compression clear
   * - 2
     - table 7-2 of IEEE 802.15.4-2015: with neither address and compression
       set, with a destination address alone and compression clear, with two
       extended addresses and compression clear, and with both addresses of
       which one is short
     - with a source address alone and compression clear, or with both
       addresses, one of them short, and compression clear

Sequence number suppression and IE present are read in version 2 frames
only. A frame whose PSDU ends before its addressing fields are complete,
a reserved addressing mode and version 3 leave the header incomplete, and
such a frame is filtered out.

The destination is not stored. Each byte of the destination PAN ID and
address is compared, as it arrives, with the matching byte of PAN_ID,
SHORT_ADDR or EXT_ADDR and with 0xFF, and four flags keep the results. The
matching byte is an AND-OR of the configured bytes over the decoded byte
position. The
source address goes into eight byte lanes, because it becomes the ACK
destination and its low 16 bits the duplicate key.

Header IEs are walked only in an unsecured ACK frame of version 2 with IE
present set. The walk stops at a descriptor with type 1, at element ID 0x7E
or 0x7F, or at the FCS. The first Time Correction IE with a length of 2 is
kept. Every other IE is skipped by its length.

Decision
~~~~~~~~

A frame ends in cycle E: the cycle of its last PSDU byte, of a PHR with a
length below 2, or of the SFD that cuts it. The FCS result is registered at
the end of E, and the end pipeline runs in fixed cycles from there.

.. list-table::
   :header-rows: 1

   * - cycle
     - action
   * - S + 2 (S is the SFD cycle)
     - ``rx_seq_event.sfd`` with ``sfd_time``
   * - E + 1
     - filter and ACK rules applied, duplicate query for a frame that needs
       an ACK, decision registered
   * - E + 2
     - ``end_frame`` with every end field, the TSU's sync report sampled,
       the query made again and the record written, the last partial data
       word written
   * - E + 3
     - RX_DROP or RX_OVERFLOW strobe
   * - E + 6, E + 10, E + 14, E + 18
     - metadata words 0 to 3 of a delivered frame
   * - E + 19
     - the RX_FULL bit set and RX_READY strobe

The SFD time is network time minus RX_LATENCY in the SFD cycle. The low
12 bits take a ripple subtractor, and its borrow runs through the upper
36 bits in blocks of six, each passing it on when all its bits are zero.

The SFD strobe trails the radio's SFD by the same two cycles as end_frame
trails the end, because the next SFD can come in the cycle of the last
byte. The events of consecutive frames therefore come in air order. In a
cycle with both sfd and end_frame, the end belongs to the earlier frame.

A frame needs an ACK when its FCS is good, its header is complete, it is a
data or MAC command frame whose destination PAN ID passes the filter, its
destination address is SHORT_ADDR (below 0xFFFE) or EXT_ADDR, AR is set, it
carries a DSN and a source address, and the block is not scanning. The
security bit plays no part. The query at E + 1 gives the duplicate test.
The query is repeated at E + 2, so that the record is written against the
neighbor state that answers it, and a neighbor write that the queue takes
at E + 1 is seen.

.. list-table::
   :header-rows: 1

   * - end field
     - valid
   * - ``sfd_time``
     - from the sfd strobe until the next SFD on the radio port
   * - ``ack_dsn``, ``ack_nack``, ``ack_corr``, ``ack.dsn``, ``ack.dst``
       bits 15:0
     - from end_frame until the next PHR on the radio port
   * - ``phr_len``, ``ack.dst_ext``, ``ack.dst`` bits 63:16
     - from end_frame until the next PHR on the radio port, and for as long
       after it as ``seq_rx_hold`` is high
   * - ``good``, ``ack_frame``, ``ack_needed``, ``ack.nack``
     - in the end_frame cycle only
   * - ``ack.corr_ticks``
     - always 0, filled by the sequencer

``ack.nack`` is cleared by the TSU's sync report in its cycle, so a sync
frame that needs an ACK is acknowledged with NACK clear. The sequencer
raises ``seq_rx_hold`` while the Enhanced ACK of an RX cell's frame is
pending. It stops only the PHR length, the address mode and the upper six
source address bytes, which nothing else reads, so the frames that follow
are decided, delivered and recorded as usual.

Buffer writer
~~~~~~~~~~~~~

The writer has four states: IDLE, FRAME, END and META. A PHR with a length
of 2 or more, in a cycle without an SFD, reserves the lowest buffer that is
not full in that cycle, if the writer is IDLE. The reservation stands for
the whole frame. A buffer released during the frame is not taken, and a
frame that found no buffer is not written and counts as an overflow.

Four byte lanes gather the payload. A full word is written in the cycle
after its fourth byte, before the next byte can overwrite lane 0. The last
partial word is written at E + 2, which is at least four cycles after the
last full word even when the bytes are consecutive. The metadata fields
are loaded at the PHR into one 105-bit gated register (SFD time, running
flag, ASN, slot context, length and buffer index), and the ACK bits at
E + 2. The words are formed from it as they are written, so no queue of
words is kept. The ASN is kept as it is, and its bits are left out of the
RAM word when the running flag is clear, so no masking sits in front of the
register.

The writer is busy from the PHR until E + 18 for a delivered frame, until
E + 2 for a frame that is not delivered, and until the cutting SFD for a
cut frame. A PHR that comes while it is busy finds no buffer. At the air
rate a preamble and SFD take 12,800 cycles, so only a test with compressed
byte times can send a PHR within 19 cycles of the last byte before it.

Area
~~~~

Synthesis gives 1,769 cells, of which 398 are flops and 21 clock gates,
with 4.2 ns of setup slack at the slow corner. The metadata register (107
flops), the source address (64) and the SFD time (48) are the largest
groups, followed by the byte lanes (32), the CRC and the frame control. Of
the logic, the RAM word selection, the SFD subtractor, the destination
compare and the header walk are the largest parts. Writing metadata words
at the PHR instead of holding them would save one 32-bit word only, because
the writer may request the RAM once in four cycles and the first data word
can follow the PHR by five, so the register stays.

cty_tsch_txq
------------

cty_tsch_txq holds the four TX descriptors, the eight neighbor entries, the
backoff state of broadcast frames, the backoff LFSR and the TSU frame that
waits for a SYNC cell. All of it is in flops, and the unit never reads the
packet RAM. It offers the scheduler, per queue, whether the queue's head
can be sent and whether its backoff window is 0, chooses the frame of the
cell that the scheduler picks in the prefetch cycle P, and applies the
outcomes that the sequencer reports.

Queues
~~~~~~

There is a queue for each neighbor index 0 to 7 and one for broadcast
frames (index 15), nine in all, but no FIFO. A 6-bit age register records,
for each pair of descriptors, which one was queued first, and an accepted
QUEUE makes its descriptor the youngest. The head of a queue is its
QUEUED or LOCKED descriptor that no other one of the same neighbor index
predates. A queue is offered when its head is QUEUED, so a LOCKED head hides
the rest of its queue until its outcome, and a retry keeps its place
because a LOCKED descriptor never leaves the order. With four descriptors
this takes six flops and a few comparators, where nine FIFOs would need a
pointer pair each.

A QUEUE command is judged on the state at the start of its cycle. It is
accepted for a FREE descriptor with LENGTH from 1 to 125, NEIGHBOR 0 to 7 or
15, and ASN_OFFSET either 0 or from 3 to LENGTH − 5, and refused with
``txq_regs_desc_refused`` otherwise. An ASN_OFFSET of 1 or 2 is refused
because the ASN would replace the frame control or the DSN.

Each descriptor keeps its state, result and retry count in three small
gated groups. A QUEUE needs FREE, a FREE needs QUEUED or DONE without a lock
in the same cycle, a lock needs QUEUED and an outcome needs LOCKED, so at
most one of them meets a descriptor in a cycle and each group loads its new
value without a hold path.

In P the eligible heads are those that the cell serves (a head whose
neighbor index equals the cell's, or every head for a cell to 15), and on a
shared cell only those whose queue's window is 0. The oldest eligible head
is locked at the end of P. A TSU frame whose window is 0 takes a SYNC TX
cell instead, and then no descriptor is locked.

Backoff and LFSR
~~~~~~~~~~~~~~~~

Each queue keeps BE (three bits, since values above 7 act as 7) and its
window (seven bits) in two gated groups. They load, in this order of
priority, the reset values on a neighbor write, MIN_BE and 0 after SENT or
ACK_OK, the raised BE and a fresh draw after a failure on a shared cell, and
the window minus one in the countdown of P. The countdown loads only the
window group, so BE needs no hold path, and the window's value is an AND-OR
of the draw and the decrement, with 0 for a reset. The scheduler names the
queues to count down in ``sched_txq_cell.countdown``, from every candidate
of the next slot with the TX and SHARED options, whichever cell it chooses.
A named queue counts down when it has a QUEUED descriptor and a nonzero
window at the start of P, so a LOCKED head alone keeps its window. The
countdown needs one decrementer per queue, because a shared link to 15
counts down every queue at once, and a queue named by two candidates counts
down once.

The LFSR can take two steps in one cycle: the first for an outcome draw and
the second for a TSU offer. A draw masks the low seven bits of the new state
with 2\ :sup:`e` − 1. An LFSR_SEED command replaces the state at the start
of the step logic, so the draws of its cycle step from the seed, and a seed
of 0 loads 0xACE1. The state goes to the registers on ``txq_regs_lfsr``,
which LFSR_SEED reads.

TSU frame
~~~~~~~~~

A rising ``tsu_tsch_tx_valid`` is an offer. It always draws the window from
the LFSR. While the schedule runs, the frame then waits with its window and
a hold count. Otherwise it is refused at once. A waiting frame with window 0
is granted in a P whose chosen cell is a SYNC TX cell. Every other prefetch
increments its hold count, and one whose slot has a candidate with the TX
and SYNC options (``sched_txq_cell.sync_candidate``) also decrements a
nonzero window, whichever cell is chosen.
The frame is refused when the hold count reaches SYNC_HOLD_MAX or when the
schedule stops. Once granted, the frame belongs to the sequencer, which
refuses it if its slot does not send it. A frame whose valid falls while it
waits is dropped without a refusal.

Duplicate test
~~~~~~~~~~~~~~

The answer is combinational: eight 16-bit key comparators over the valid
entries, the lowest matching index, and a DSN comparison per entry of
which the lowest match's is taken. It uses the entries as they are at the
start of the cycle, so a neighbor write or a record write in the same cycle
is not seen. The comparators are the largest logic of the unit, but a
serial search cannot serve the RX parser, which reads the answer in the
cycle after a frame's last byte and may get that byte two cycles after the
source address.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - event in cycle c
     - result
   * - prefetch (c = P)
     - descriptor LOCKED, countdown and TSU window and hold updated at the
       end of P, ``txq_seq_plan_valid`` and the plan in P + 1, at every
       prefetch, with the cell's valid bit 0 when there is no candidate
   * - descriptor command
     - ``txq_regs_desc_refused`` in c, state changes at the end of c
   * - neighbor command, record write
     - entry changes at the end of c
   * - LFSR seed command
     - from c + 1 the LFSR holds the seed, stepped once for each draw of c
   * - outcome
     - ``txq_regs_tx_done`` in c, state and backoff change at the end of c
   * - TSU offer while the schedule does not run
     - ``txq_seq_tsu_abort`` in c + 1
   * - stop strobe while a TSU frame waits
     - ``txq_seq_tsu_abort`` in c + 1
   * - hold count reaching SYNC_HOLD_MAX in P
     - ``txq_seq_tsu_abort`` in P + 1
   * - duplicate query
     - answer in c

The offer to the scheduler depends only on flops, so the cell that the
scheduler derives from it in P does not loop back through the unit.

Area
~~~~

Synthesized alone, the unit takes 2,551 cells with 509 flops and 57 clock
gates, and 3.2 ns of setup slack at the slow corner. The flops hold state
that the registers show: the neighbor keys (128 flops), the backoff groups
(90), the descriptor fields (72), the DSN records (64) and the time
corrections (48) are the largest groups. Of the logic, the duplicate test
takes about 300 cells, most of them in the eight key comparators, and the
outcome draw with the backoff loads about 250. About 45 cells are buffers
on constant outputs (the unused fields of NBR_ANY and the countdowns that
the plan leaves out), which the block does not have.

cty_tsch_slot
-------------

cty_tsch_slot turns network time into slots. It holds the ASN and the start
of the slot in progress, raises the prefetch and slot start strobes, starts
and stops the schedule, and serves two computations for other units: the
instants of the sequencer and the moduli of the scheduler. It has no timer
of its own. Every instant is compared with ``tsu_tsch_network_time``.

Comparators
~~~~~~~~~~~

Two instants are watched at any time: the next slot event (a prefetch
instant or a slot start) and the instant of the sequencer. Each comparator
subtracts the instant from network time and registers three flags of the
difference: at or above zero, −1 and −2. In the next cycle the instant is
reached when the first flag is set, or when network time has advanced by at
least one or two ticks from the −1 or −2 case. A slot start therefore fires
in the first cycle c in which its instant is reached, and the subtraction
stays off the event path. The prefetch strobe is registered once
more and comes in P = c + 1. The flags describe the instant of the previous
cycle, so an instant is watched from the second cycle after it is written,
and one that is already reached then fires in that cycle. No strobe is
raised in a cycle in which ``tsu_tsch_step`` is high.

Both comparators use only the low bits of the difference. The slot event
comparator takes 32 bits, which is exact for instants less than 2\ :sup:`31`
ticks (26.8 s) away. The slot events lie within a slot of network time, and
START_TIME is held within that range by a host constraint. The sequencer's
comparator takes 27 bits, because a template product is below 2\ :sup:`24`
ticks and the base of every request is a slot start, an SFD or an earlier
instant of the slot, so its instants lie within 2\ :sup:`26` ticks. The
event comparator also gives the lead check of a start command, from flags of
START_TIME − NT at −1,023, −1,024 and −1,025 ticks. The event register
follows START_TIME for this check while the schedule is stopped and in the
cycle of a stop, whatever the adder computes for the sequencer, so the flags
describe START_TIME from the second cycle after a stop. A start command in
the first cycle after a stop was written while the schedule ran and is
refused, so it never sees the flags of the last slot event. An exact check
in that cycle would need the subtraction on the start path, which misses
the clock by about 0.4 ns.

Each subtraction ripples its borrow over the bit propagates, which are kept
as nets. Synthesis then maps each propagate to one XNOR cell, where its area
mapper otherwise spreads the XOR terms of a subtractor over about twice the
cells. The same holds for the low bits of the adder and for the modulo's
subtractor, and the ripple fits the cycle with about 3 ns to spare.

Adder
~~~~~

One 48-bit adder serves every product of the unit by shift and add, with
the multiplier taken eight bits at a time, one bit per cycle:

.. list-table::
   :header-rows: 1

   * - job
     - stages
     - cycles
   * - prefetch instant of slot N
     - S(N) − U × PREFETCH, then + U × TS_LENGTH
     - 17
   * - start of slot N + 1, after the prefetch
     - prefetch instant + U × PREFETCH
     - 9
   * - instant of the sequencer
     - base + U × template, + B × bytes, − lead
     - 18

A slot job has the adder first and runs to its end. An instant request that
finds the adder busy waits, and its base, select, byte count and lead are
held. A newer request restarts a computation of the sequencer. Both slot
jobs add to the event register in place, which holds S(N) when the prefetch
job begins and the prefetch instant when the next start job begins, so the
event register needs no load from the slot start. The start of slot N + 1
is computed after the prefetch, so the unit keeps no register for it.
PREFETCH × US_TICKS of at least 64 ticks leaves that job and a waiting
instant job room before the slot starts. In the first slot the length term
is multiplied by zero, so the prefetch instant is START_TIME − U × PREFETCH
and the slot start is START_TIME.

Every operand of a stage (the template lengths, PREFETCH, BYTE_TICKS and
the two leads) comes through one selection into the multiplicand register.
TS_CCA_OFFSET selects 0, like TS_NONE, because the CCA offset has no
instant.

TS_RX_END selects TS_RX_WAIT, so the sequencer asks for the close of an RX
window with the RX open instant as its base.

Modulo
~~~~~~

The scheduler's moduli use a restoring remainder of their own, so they never
wait for the adder. A request latches the unit's own ASN, or that ASN + 1
from the ASN incrementer when the request asks for the next slot, and the
16-bit divisor. One quotient bit is formed per cycle over 40 cycles. A new
request restarts the computation.

Modes and strobes
~~~~~~~~~~~~~~~~~

The unit is stopped, pending or running. A start command reaches it in
cycle R and is checked in this order: RUN_REFUSED while running or pending,
in the first cycle after a stop, or with the sync flag low, TIME_LOST (as an
event only) with a step strobe in R, START_LATE when START_TIME − NT of
cycle R is below START_LEAD as a signed 32-bit value. Otherwise the start is
pending from R + 1, with the ASN at START_ASN and the slot start at
START_TIME.

.. list-table::
   :header-rows: 1

   * - rule
     - cycle
   * - slot start strobe
     - the first cycle c in which the instant is reached, from the second
       cycle after the instant is computed
   * - prefetch strobe
     - P = c + 1, with c found as for a slot start, and none when a step
       strobe is high in P
   * - first prefetch
     - the cycle after the first cycle in which its instant is reached and
       ``sched_slot_ready`` is high
   * - new ASN and slot start on ``slot_all_state``
     - c + 1
   * - STARTED
     - with the first slot start strobe
   * - instant value on ``slot_seq_instant``
     - R + 18 for a request in R with the adder free, later by the wait for a
       slot job (at most 17 cycles)
   * - ``slot_seq_fire``
     - the first cycle, from R + 19, in which the instant is reached, once,
       never in the cycle of a new request or of a step
   * - modulo answer
     - exactly R + 41, for one cycle, remainder held until the next request
   * - TIME_LOST on a step while running or pending
     - the cycle of the step, with the stop strobe, stopped from the next
       cycle, any instant of the sequencer cancelled
   * - TIME_LOST when the next slot has already begun
     - the first cycle in which its start is watched, with the stop strobe
   * - SYNC_LOST
     - the first cycle in which the sync flag is low while running or
       pending

A stop command while running suppresses later prefetch strobes and ends the
schedule in the cycle in which the next slot start is reached, with the stop
strobe and without a slot start strobe. A stop command in a slot start cycle
applies to the slot that starts. A stop command in c or earlier withdraws the
prefetch of P, and one in P lets it through. A stop command while pending
stops the schedule in its own cycle.

Area
~~~~

Synthesized alone, the unit takes 2,361 cells with 345 flops and 9 clock
gates, and 2.9 ns of setup slack at the slow corner. The five wide registers
(ASN, slot start, slot event, sequencer instant and the modulo's dividend)
hold 224 of the flops. Of the logic, the two comparators take about 500
cells, the modulo and the operand selection about 250 each and the adder
about 200. The two instants keep a comparator each, because a shared one
needs a 32-bit operand multiplexer that costs as much as the subtractor it
saves.

cty_tsch_sched
--------------

cty_tsch_sched walks the two slotframes, applies the schedule changes and
picks the cell of the next slot in the prefetch cycle. Each slotframe has a
walker with its counter, its pointer, its active bank and a copy of its size,
and the hopping index and a copy of L are shared. The candidates of one slot
are held in flops, CAND_MAX per slotframe, each with its options, neighbor
and hopping index.

Walk
~~~~

The walk of slot N + 1 starts 192 cycles after the slot start strobe of
slot N. It takes slotframe 0 and then slotframe 1. For each, it reads the
link at the pointer and takes it as a candidate while its offset equals the
counter, and stops at the first link with a higher offset or at the end of
the list. Link reads go through ``sched_mem_req``. A read is held until it is
granted, the next one is raised no earlier than the fourth cycle after the
grant, and the word is registered in the cycle after the grant and checked
in the cycle after that, because the RAM's output arrives late in the cycle.
Every read is at the pointer as it stands after the cycle that raises it, so
the read address needs no selection of its own. After a slotframe's walk its
counter increments, on one incrementer shared by both slotframes, and at the
wrap to 0 the pointer returns to the head.

Every link read is checked: an offset at or above the size, a channel offset
at or above L, or a neighbor index from 8 to 14 is an error. A link that is
taken or that ends the walk must not be below the counter, and a link of the
counter after CAND_MAX candidates is an error. An error raises
``sched_regs_error`` of that slotframe for one cycle and stops that
slotframe at once, with its candidates of the walk dropped. The other
slotframe and the schedule go on. A size of 0, an L of 0 or above 16, or a
link count above 32 stops the slotframe at its next walk in the same way. A
slotframe stopped by an error starts again only with an ENABLE write of 1
or a new start. The error clears the enable that the slotframe's change
record asks for, so a resize or disable still pending then takes effect on a
stopped slotframe and leaves it stopped.

A slotframe whose active bank has a link count of 0 keeps running: its
counter increments and wraps, a pending bank swap takes effect at counter 0,
and it gives no candidates.

Start index
~~~~~~~~~~~

When a slotframe starts, with counter c0, link count n and START_INDEX i
(six bits, 0 to 32), the walk first sets the pointer to i − 1 and reads that
link when i is above 0, and then steps the pointer to i and walks from
there. The rules are:

.. list-table::
   :header-rows: 1

   * - case
     - rule
   * - i > n
     - error
   * - i = 0
     - nothing is read before the walk, whose first read of link 0 (when
       n > 0) must not be below c0
   * - 1 ≤ i ≤ n
     - link i − 1 must have an offset below c0, and the walk's first read of
       link i (when i < n) must not be below c0

An index equal to n starts the pointer at the end of the list, where it
waits for the wrap, so a bank of 32 links whose offsets are all below c0
takes index 32.

Changes and moduli
~~~~~~~~~~~~~~~~~~

The start and every change use the same records, one per slotframe and one
for L. A record holds the slots left until its target slot, the remainder of
its modulo and the enable that it asks for. The moduli of the records run
one at a time on the slot clock, sf0 first. At the start a modulo is taken
of the ASN of the request cycle, which is START_ASN. A change waits for the
slot before its target and then asks the slot clock for the modulo of the
next ASN, so that the remainder is the counter of the target slot without an
adjustment. The first cycle of a walk applies the records whose target is
the slot walked: the slotframe takes its counter, enable and size, and
restarts at START_INDEX, and L and the hopping index are replaced. A walk
waits while a record of its own slot is still being computed.

At the start the records target START_ASN, and the first walk runs when
their moduli are done. ``sched_slot_ready`` rises at the end of that walk,
within 155 cycles in the unit tests with 30 % of the grants stalled, and
stays high until the schedule stops.

While running, an ENABLE write that differs from SF_ACTIVE, a size write and
an L write target slot A + 2, where A is ``slot_all_state.asn`` in the cycle
in which the write reaches the unit, or that ASN + 1 in a slot start cycle.
A newer change of the same record replaces the older one. Writes while the
start is pending are ignored.

A swap request waits for the first walk for counter 0 that begins after it
(a request in that walk's first cycle counts). While the slotframe is not
running, the swap takes effect at once.

If a walk has not ended when the next one is due, every running slotframe
stops with SCHED_ERROR.

Cell choice
~~~~~~~~~~~

In the prefetch cycle ``sched_txq_cell`` is formed without a flop from the
candidates of the slotframes whose walk of the next slot has ended, and from
``txq_sched_offer``. The first candidate of the highest rank wins: a TX link
with a frame (a served queue whose head is offered, with a zero window on a
shared link, or the TSU frame on a SYNC link), then an RX link, then any
link, slotframe 0 first and list order within a slotframe. The channel is
HOP_LIST at the candidate's hopping index, read in the prefetch cycle. The
cell's valid bit is high only in the prefetch cycle and only with a
candidate.

In the same cycle, ``sched_txq_cell.countdown`` has a bit for each queue
(neighbor index 0 to 7, and bit 8 for broadcast) that a candidate with the
TX and SHARED options serves, from all candidates of both slotframes. A link
to 15 sets all nine bits. The queue unit decides which of them count down.
``sched_txq_cell.sync_candidate`` is high when a candidate has the TX and
SYNC options, and it counts down the window of a waiting TSU frame.

Area
~~~~

Synthesized alone, the unit takes 2,185 cells with 258 flops and 12 clock
gates, and 2.5 ns of setup slack at the slow corner. The counters, sizes and
pending remainders of the two slotframes (96 flops), the candidates and the
registered link word are the largest groups. About 35 cells are buffers on
the constant write and data fields of the link read port, which the block
does not have.

Unit tests
~~~~~~~~~~

dv/unit/tsch_sched runs the scheduler with cty_tsch_slot, a network time
model and a RAM model whose grant stalls at random, and compares every
prefetch cell and countdowns, slot start and error with a Python model of
the walker and cell rules. It checks every prefetch in the cycle after the
first one in which network time has reached the instant. Its tests cover the
walk and its read timing, the prefetch cycle against a stop or a step, the
start index in the middle and at the list ends, a wrong index, the range
errors, cell priority, the countdown of a shared link that is not chosen, a
bank swap, enable, resize and L changes while running, random schedules,
start and stop, and the instants of the sequencer.
