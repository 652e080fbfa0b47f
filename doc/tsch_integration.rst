Clarity-TSCH integration guide
==============================

Clarity-TSCH is placed between Clarity-TSU and the radio's digital
interface, and all three run on the same 80 MHz clock. The TSU gives the
block its network time, and the block owns the radio's TX port and its
channel and receiver controls. Both see the radio's RX port. No signal
crosses a clock domain.

Files
-----

The design is listed in ``rtl/cty_tsch.f`` in compile order, with the
packages first. This list carries the behavioral model of the packet RAM
wrapper cty_tsch_ram and is the one to simulate, lint and prove. Synthesis
takes ``rtl/cty_tsch_syn.f`` instead, whose wrapper views instantiate the
PDK's RM_IHPSG13_1P_512x32_c2_bm_bist SRAM macro (BIST port tied inactive)
and the library clock gate. The flow platform does not list that macro, so
your configuration must name its LEF, liberty files and GDS from the PDK's
sg13g2_sram library, and give it a power grid. Software includes
``include/cty_tsch_regs.h``.

Wiring
------

.. list-table::
   :header-rows: 1

   * - from
     - to
     - signals
   * - clock and reset
     - cty_tsu, cty_tsch and the radio
     - ``clk``, ``rst_n`` (one net each)
   * - radio RX
     - cty_tsu
     - SFD strobe, phase word, byte strobe, PHR flag, byte
   * - radio RX
     - cty_tsch
     - SFD strobe, byte strobe, PHR flag, byte (the same nets)
   * - cty_tsu time port
     - cty_tsch
     - ``tsu_tsch_network_time``, ``tsu_tsch_sync``, ``tsu_tsch_step``,
       ``tsu_tsch_sync_frame``
   * - cty_tsu radio TX
     - cty_tsch
     - ``tsu_radio_tx_valid`` to ``tsu_tsch_tx_valid``,
       ``tsu_radio_tx_data`` to ``tsu_tsch_tx_data``
   * - cty_tsch
     - cty_tsu radio TX
     - ``tsch_tsu_tx_ready`` to ``radio_tsu_tx_ready``,
       ``tsch_tsu_tx_start`` to ``radio_tsu_tx_start``,
       ``tsch_tsu_cca_abort`` to ``radio_tsu_cca_abort``
   * - cty_tsch
     - radio
     - ``tsch_radio_tx_valid``, ``tsch_radio_tx_data``,
       ``tsch_radio_tx_cca``, ``tsch_radio_channel``, ``tsch_radio_rx_on``
   * - radio
     - cty_tsch
     - ``radio_tsch_tx_ready``, ``radio_tsch_tx_start``,
       ``radio_tsch_cca_abort``
   * - host bus
     - cty_tsu and cty_tsch
     - one APB3 slave select each, one interrupt line each

The TSU's TX port must not reach the radio by any other path. The block
passes the TSU's bytes and the radio's ready, tx_start and cca_abort through
without a flop while the TSU owns the radio, so the TSU's TX latency keeps
its calibration. The radio must give tx_start or cca_abort for every frame
whose valid it has seen, and it must not abort a frame after its SFD has
gone on air.

Port timing
~~~~~~~~~~~

The clock period is 12.5 ns. The radio's and the host's ports are budgeted
at 30 % of the period (3.75 ns) outside the blocks, so an input arrives at
most 3.75 ns after the clock edge and an output must be valid 3.75 ns before
the next edge, with 0.5 ns of hold on both. The pass-through of the TSU's TX
port takes at most 1.0 ns in each direction, from ``radio_tsch_tx_ready``,
``radio_tsch_tx_start`` and ``radio_tsch_cca_abort`` to
``tsch_tsu_tx_ready``, ``tsch_tsu_tx_start`` and ``tsch_tsu_cca_abort``,
and from ``tsu_tsch_tx_valid`` and ``tsu_tsch_tx_data`` to
``tsch_radio_tx_valid`` and ``tsch_radio_tx_data``. Every net between the
two blocks keeps 0.25 ns for wire and clock skew, and its driver holds it at
least 0.5 ns after the edge. The block's ports toward the TSU have these
budgets, counted from the clock edge at the block:

.. list-table::
   :header-rows: 1

   * - ports
     - latest
     - earliest
   * - ``tsch_tsu_tx_ready``, ``tsch_tsu_tx_start``, ``tsch_tsu_cca_abort``
     - valid 4.75 ns after the edge
     - change 0.5 ns after the edge
   * - ``tsu_tsch_tx_valid``, ``tsu_tsch_tx_data``
     - arrive 7.75 ns after the edge
     - change 0.25 ns after the edge
   * - ``tsu_tsch_network_time``, ``tsu_tsch_sync``, ``tsu_tsch_step``,
       ``tsu_tsch_sync_frame``
     - arrive 3.75 ns after the edge
     - change 0.25 ns after the edge

The wire between the blocks and the skew between their clock pins must stay
within 0.25 ns. ``syn/constraint.sdc`` states these delays, and ``make pnr``
lays the block out with them.

Reset
-----

``rst_n`` of cty_tsu, of cty_tsch and of the radio's digital interface must
be one signal. The block owns the radio TX port for the TSU's frames. If
cty_tsch were reset alone while a TSU frame is past tx_start, the TSU could
no longer abort it, and after reset the block would take the rest of that
frame as a new offer and give the radio a PHR taken from the middle of a
frame. If the radio were reset alone, the block could wait for a tx_start or
cca_abort that never comes. With one reset, no unit is left in the middle of
a frame that another has forgotten. During reset ``pready`` is low, so a
bridge that waits for ``pready`` simply stalls.

Bring-up
--------

1. Bring up the TSU as its integration guide describes, with the same
   calibrations of the radio.
2. Program PAN_ID, SHORT_ADDR, EXT_ADDR, the calibrations below, and
   CSMA. Leave the template, US_TICKS and BYTE_TICKS at their defaults
   unless your network uses another template.
3. Write LFSR_SEED with a nonzero value that is unique to the node, for
   example bits 15:0 of its EUI-64 XOR bits 31:16, before you set RUN. The
   LFSR resets to the same value on every node. Without a seed, sibling
   relays that hear one sync draw the same windows and collide in the same
   SYNC TX cell on every sequence, and two nodes that collide on a shared
   cell draw the same backoffs and collide again on every retry.
4. Write the hopping list and HOP_LEN, the link lists of bank 0 of each
   slotframe, SFn_SIZE, SFn_LINKS and SFn_CTRL.ENABLE.
5. Write the neighbor table with the short addresses of the neighbors that
   you exchange unicast frames with, and set VALID.
6. Join as described below. Once STARTED is raised, queue frames by writing
   a TX buffer and DESCd_QUEUE, free each descriptor after TX_DONE, and
   release each RX buffer after RX_READY.

Joining
-------

A node can only start its schedule on a network time that is already the
mesh's, so it first waits for its TSU to lock as a follower, and only then
takes the ASN. The TSU must not become root in the meantime. An unsynced
root-eligible TSU elects itself root after ROOT_TIMEOUT and then sets the
sync flag on its own time, and a root stays root until it hears a lower ID.
With L = 16 and K = 2 (see below), hearing two sequences takes 16.5 s on
average against the default ROOT_TIMEOUT of 5 s, so this would be the usual
case. The node would then start its schedule on its own time, and if its ID
is below the mesh root's, the mesh would adopt it as root, every node would
step, and every schedule would stop with TIME_LOST. Only a node that
founds the network, and so starts as root, keeps ROOT_ELIGIBLE set while it
starts.

1. Clear the TSU's CTRL.ROOT_ELIGIBLE, and keep it clear until STARTED.
2. Set CTRL.SCAN with the schedule stopped. The receiver listens on
   SCAN_CHANNEL, and every good frame that passes the filter is delivered
   with SCAN set in its metadata. If the TSU accepts no sync frame for
   2 × L sync periods, step SCAN_CHANNEL to the next entry of the hopping
   list. This also helps when some channels are jammed.
3. Wait for the TSU's LOCK interrupt with its STATUS.ROLE reading follower,
   and for STATUS.SYNC of this block. The TSU locks on the second sync
   sequence that it accepts. Its relays are refused while the schedule is
   stopped, and its TX_FAIL interrupts can be ignored then. Release every
   RX buffer delivered before the lock, because their SFD times are not yet
   network time.
4. Take the first Enhanced Beacon delivered after the lock. Its TSCH
   Synchronization IE gives the ASN a of the slot in which it was sent, and
   its metadata gives its SFD time t. The sender's slot a started at
   s = t − US_TICKS × TS_TX_OFFSET.
5. Read the TSU's network time NT and pick the smallest k for which
   s + k × US_TICKS × TS_LENGTH − NT is at least START_LEAD (1,024 ticks)
   plus the time your software needs until its CTRL write, then write
   START_ASN = a + k and START_TIME = s + k × US_TICKS × TS_LENGTH.
6. For each enabled slotframe, write START_INDEX as the index of the first
   link of the active bank whose timeslot offset is at least
   (a + k) mod SIZE, or the link count if there is none.
7. Write CTRL with RUN set and SCAN clear. STARTED follows at START_TIME.
   START_LATE means that START_TIME had already come too close, and you
   repeat from step 5. After STARTED, set ROOT_ELIGIBLE again if the node
   may become root.

Expected join time
~~~~~~~~~~~~~~~~~~

The estimate below holds when the size of the slotframe that holds the SYNC
TX links and the beacon links, and L, are coprime. A link then visits every
channel of the hopping list in turn, so a node scanning one channel hears
each sync frame and beacon with probability 1/L. When they share a factor, a
link visits only some of the channels, a node that scans another channel
never hears it, and the estimate does not apply (step 2 of the join then
moves the scan on). Let K be the number of synced neighbors in range, each
relaying every sync sequence once per SYNC_PERIOD P\ :sub:`s` and sending
one beacon per beacon period P\ :sub:`b`. Copies of one sequence count once,
so a sequence is heard with probability q = 1 − (1 − 1/L)\ :sup:`K`, while
any beacon serves. The expected join time is::

   E[T_join] = 2 P_s / q  +  L P_b / K  +  T_slot  +  t_sw

where T_slot = US_TICKS × TS_LENGTH and t_sw is your software's time to
compute and write the start. The TSU's fit after the second sync (4,003
cycles) and START_LEAD are below a millisecond and are left out.

For example, with L = 4, K = 2, P\ :sub:`s` = 1 s, P\ :sub:`b` = 2 s,
T_slot = 10 ms and t_sw = 1 ms, q = 0.4375 and the expected join time is
4.57 s + 4 s + 11 ms, about 8.6 s. With all 16 channels in the list it grows
to about 32.5 s.

Calibration
-----------

The three calibrations describe the radio, not the block, and are measured
once per radio design.

* TX_LEAD: on the bench, trigger on the rise of ``tsch_radio_tx_valid`` and
  on the SFD at the antenna, in a cell without CCA. Program the measured
  time in ticks plus 2, because the block raises valid two cycles after
  its instant is reached.
* TX_LEAD_CCA: the same in a shared cell with CCA_EN set, on a free
  channel. It covers the radio's CCA and its turnaround.
* RX_LATENCY: the delay from the SFD on air to the SFD strobe, which the
  TSU also uses. Program the TSU's RX_LATENCY divided by 64, rounded to the
  nearest tick.

Then check the pair on two synced nodes A and B with unicast frames from A
to B. Every ACK's time correction (DESCd_STATUS.TIME_CORRECTION on A) is
B's expected − actual SFD time in microseconds. Its mean should be within
±1 us. A negative mean of −m us says that A's frames arrive late, and is
corrected by raising A's TX_LEAD (or TX_LEAD_CCA) by 80 × m ticks.

Sync cells and the TSU's timing
-------------------------------

The TSU commits one sync frame at a time and sends nothing else until it
ends, so its frames must not wait in this block longer than the flood
allows. The block draws a window w in [0, 2\ :sup:`SYNC_BE` − 1] at the
offer and counts it down in every slot that has a link with the TX and SYNC
options among its candidates, whichever cell is chosen. It grants the frame
at the first prefetch after that whose chosen cell is a SYNC TX cell, and
refuses it after SYNC_HOLD_MAX slots without a grant. The TSU then retries
after its own backoff, up to its own MAX_RETRIES (the TSU's BACKOFF
register, not CSMA). The bounds below use:

* T\ :sub:`slot` = US_TICKS × TS_LENGTH ticks,
* g, the largest number of slots from any slot to the next slot in which a
  link with the TX and SYNC options comes before every other TX link among
  the candidates, in the order of the interface specification's "Cell
  choice" (1 if every slot has one),
* P = SYNC_PERIOD × 256 ticks and R = ROOT_TIMEOUT × 256 ticks,
* B = (2\ :sup:`BACKOFF_EXP` − 1) × max(1, BACKOFF_UNIT) ticks, the TSU's
  longest backoff,
* N\ :sub:`r` = the TSU's MAX_RETRIES.

A waiting frame with w = 0 makes such a link the chosen cell of its slot, so
g depends only on the schedule. The k-th prefetch after an offer comes
within k × T\ :sub:`slot`. The slots that count w down and the slots that
can grant the frame are both at most g apart, so w reaches 0 by prefetch
(2\ :sup:`SYNC_BE` − 1) × g and the grant comes at the latest at prefetch
2\ :sup:`SYNC_BE` × g. The hold count is then one less, so the frame is
never refused by the hold while

::

   2^SYNC_BE × g ≤ SYNC_HOLD_MAX                  (1)

The granted slot starts PREFETCH after its prefetch, and the SFD follows at
TS_TX_OFFSET, so one attempt leaves within
W = (2\ :sup:`SYNC_BE` × g + 1) × T\ :sub:`slot`. A root sync that finds the
channel free should leave before the next one is requested:

::

   W < P                                          (2)

A CCA failure in a shared SYNC cell costs one more attempt after the TSU's
backoff, so a relay is sent or dropped within
A = (N\ :sub:`r` + 1) × W + N\ :sub:`r` × B. A hop adds between the TSU's
fit delay and that delay + B + A to a sequence, so at a follower D hops
from the root two accepted sequences are at most (m + 1) × P + D × (A + B)
apart when m sequences in a row are lost. The follower keeps its root while

::

   R > (m + 1) × P + D × (A + B)                  (3)

At the defaults (T\ :sub:`slot` = 10 ms, SYNC_BE = 2, SYNC_HOLD_MAX = 64,
P = 1 s, R = 5 s, N\ :sub:`r` = 3, B = 15 × 80 ticks = 15 us) and a TX and
SYNC link ahead of every other TX link in every fourth slot (g = 4), bound
(1) reads 16 ≤ 64, W is 170 ms, so bound (2) holds, and A + B is about
0.68 s. Bound (3) with m = 1 gives 2 s + D × 0.68 s < 5 s, so the mesh may
be four hops deep. The largest g that bound (1) allows at the defaults is
16, and then A + B is about 2.6 s, which leaves one hop. Keep such links
dense, so that g is small.

When a schedule has no link with the TX and SYNC options at all, each
attempt is refused after SYNC_HOLD_MAX slots, so the TSU is held for at most
(N\ :sub:`r` + 1) × SYNC_HOLD_MAX × T\ :sub:`slot` + N\ :sub:`r` × B (2.56 s
at the defaults) before it drops the frame with TX_FAIL. While the schedule
is stopped the refusals come at once, and the TSU drops the frame within its
backoffs.

Host constraints
----------------

The block computes every instant from the registers below, and its own
work needs the time that these constraints give. Tick figures equal cycle
figures to within 0.5 %.

.. list-table::
   :header-rows: 1

   * - constraint
     - reason
   * - US_TICKS ≥ 1 and BYTE_TICKS ≥ 1
     - the smallest values that the arithmetic supports, 0 makes instants
       coincide and the time correction divide by zero
   * - US_TICKS × PREFETCH ≥ 64 ticks
     - the plan must be ready before the slot starts
   * - US_TICKS × (TS_LENGTH − PREFETCH) ≥ 512 ticks
     - the walk of the next slot reads its first link 192 cycles after the
       slot start and must end by the prefetch
   * - START_TIME − NT ≥ START_LEAD = 1,024 ticks when the start reaches the
       block, and below 2\ :sup:`31`
     - the moduli, index checks and the first walk take up to 512 cycles
   * - US_TICKS × TS_TX_OFFSET ≥ max(TX_LEAD, TX_LEAD_CCA) + 64 ticks
     - the TX valid instant is computed after the slot start
   * - US_TICKS × TS_RX_OFFSET ≥ 64 ticks
     - the same for the RX instant
   * - US_TICKS × TS_TX_ACK_DELAY ≥ TX_LEAD + 64 + d ticks, d being the
       radio's delay from the nominal end of a frame to its last byte
     - the Enhanced ACK is ready at most 28 cycles after the last byte (3 to
       see the frame's end and 25 to prepare the ACK) when that byte comes
       at least 23 cycles after the expected SFD instant is first reached
       and 44 cycles after the SFD strobe, and by the bound in the
       interface specification's "ACK decision" otherwise
   * - US_TICKS × TS_RX_ACK_DELAY ≥ 64 ticks
     - the ACK window instant is computed after the frame ends
   * - US_TICKS × (TS_TX_OFFSET + TS_RX_ACK_DELAY + TS_ACK_WAIT + TS_MAX_ACK)
       + 128 × BYTE_TICKS ≤ US_TICKS × TS_LENGTH
     - a maximum frame and its ACK window end within the slot
   * - US_TICKS × (TS_RX_OFFSET + TS_RX_WAIT + TS_TX_ACK_DELAY)
       + 146 × BYTE_TICKS ≤ US_TICKS × TS_LENGTH
     - the ACK of the latest maximum frame ends within the slot
   * - US_TICKS × TS_MAX_TX ≥ 128 × BYTE_TICKS + d ticks
     - the RX limit must not cut a maximum frame (PHR length 127) before
       its last byte
   * - US_TICKS × TS_MAX_ACK ≥ 18 × BYTE_TICKS + d ticks
     - the ACK limit must not cut an Enhanced ACK with an extended
       destination (PHR length 17) before its last byte
   * - BYTE_TICKS at least the radio's byte interval in ticks
     - the nominal frame end must not come before the last byte by more
       than d allows

The default template meets every line at US_TICKS = 80 and BYTE_TICKS =
2,560 with the leads up to 30,000 ticks and d up to 12,800 ticks, and at
US_TICKS = 1 and BYTE_TICKS up to 8 with the leads and d up to 400 ticks
each. For short test slots keep the template and set US_TICKS = 1, which
gives slots of 10,000 ticks.

Changing a running schedule
---------------------------

Write new links into the inactive bank of a slotframe, set its link count
in SFn_LINKS, then request SWAP. The walker changes bank at the next wrap to
timeslot 0, and SWAP reads 0 again once it has.

An enable, a resize or a change of L takes effect two slots after the slot
in which the write arrives, and an enable or resize checks START_INDEX
against the counter of that slot. Read ASN_LO as a, and write START_INDEX
for the counter (a + 2) mod SIZE. A write lands a slot later only if a slot
boundary passes between your read and your write. The same index also
serves the counter of slot a + 3 when no link of the bank has the timeslot
offset (a + 2) mod SIZE and (a + 2) mod SIZE is not SIZE − 1, because at
the wrap the counter of slot a + 3 is 0 and needs index 0. Choose such a
moment, or check for SCHED_ERROR after the change. A wrong START_INDEX
raises it with the walk for the slot at which the change takes effect, and
that walk runs in the slot before, so look for it once ASN_LO reads a + 3.
On SCHED_ERROR, write START_INDEX again and enable the slotframe again.

SCHED_ERROR leaves SFn_CTRL.ENABLE set, so after it any SFn_CTRL write with
ENABLE = 1, a read-modify-write of SWAP included, restarts the slotframe
two slots later with the START_INDEX then written. An enable is also
repeated by such a write before SF_ACTIVE has risen, so request SWAP only
once SF_ACTIVE reads 1.
