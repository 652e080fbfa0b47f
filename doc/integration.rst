Integration guide
=================

Clarity-TSU is placed beside the O-QPSK demodulator and the host bus bridge,
and all three run on the same 80 MHz clock. No signal crosses a clock
domain, so the block contains no synchronizer other than the one on its
reset.

Files
-----

The design is listed in ``rtl/cty_tsu.f`` in compile order, with
``cty_pkg.sv`` first. This list carries the enable-flop model of the
register-group wrapper cty_gated_reg, and is the one to simulate, lint and
prove. Synthesis takes ``rtl/cty_tsu_syn.f`` instead, which differs only in
the synthesis view of that wrapper: an sg13g2_lgcp_1 clock gate in front of
each register group. Your clock-tree step must build through these gates,
and your timing must check their enables, which the cell's liberty
describes. The bound assertion checkers are listed in
``rtl/chk/cty_chk.f``. Add them to simulation builds, and leave them out of
synthesis. Software includes ``include/cty_tsu_regs.h``.

Clock and reset
---------------

``clk`` must be the same 80 MHz clock that drives the demodulator, because
the SFD phase word is measured in its ticks. ``rst_n`` can be asserted
asynchronously at any time. The block releases its internal reset two edges
after ``rst_n`` rises. During reset ``pready`` is low, so a bridge that
waits for ``pready`` simply stalls.

Connecting the radio
--------------------

Connect the demodulator's SFD strobe, its phase word and its byte strobes
directly. The phase word must follow the sign convention of the interface
specification, where a larger value means an earlier SFD. Two SFD strobes
must be at least two cycles apart, which every demodulator gives because it
needs a preamble before each SFD.

On the TX side, the radio must not take any byte at or beyond the time field
before it has given tx_start, and it must give either tx_start or
cca_abort for every frame whose valid it has seen. A radio that can abort
after the SFD has gone on air is not supported.

Port timing
-----------

The clock period is 12.5 ns. The radio's and the host's ports are budgeted
at 30 % of the period (3.75 ns) outside the block, so an input arrives at
most 3.75 ns after the clock edge and an output must be valid 3.75 ns before
the next edge, with 0.5 ns of hold on both. When Clarity-TSCH sits between
the TSU and the radio, it passes the radio's tx_ready, tx_start and
cca_abort to the TSU, and the TSU's TX valid and byte to the radio, through
gates in at most 1.0 ns each way. Every net between the two blocks keeps
0.25 ns for wire and clock skew, and its driver holds it at least 0.5 ns
after the edge. The TSU's ports toward the TSCH block have these budgets,
counted from the clock edge at the block:

.. list-table::
   :header-rows: 1

   * - ports
     - latest
     - earliest
   * - ``radio_tsu_tx_ready``, ``radio_tsu_tx_start``,
       ``radio_tsu_cca_abort``
     - arrive 5.0 ns after the edge
     - change 0.25 ns after the edge
   * - ``tsu_radio_tx_valid``, ``tsu_radio_tx_data``
     - valid 7.5 ns after the edge
     - change 0.5 ns after the edge
   * - ``tsu_tsch_network_time``, ``tsu_tsch_sync``, ``tsu_tsch_step``,
       ``tsu_tsch_sync_frame``
     - valid 3.5 ns after the edge
     - change 0.5 ns after the edge

The wire between the blocks and the skew between their clock pins must stay
within 0.25 ns. ``syn/constraint.sdc`` states these delays, and ``make pnr``
lays the block out with them.

Bring-up
--------

1. Program the header template (TMPL0 to TMPL3, TMPL_MASK, TMPL_CFG) with
   the MAC header of your sync frames. Write the node's short address into
   the source address bytes of the template and mask those bytes out.
2. Program NODE_ID, TX_LATENCY, RX_LATENCY and HOP_COMP.
3. Adjust the flood timing (SYNC_PERIOD, ROOT_TIMEOUT, BACKOFF, HOP_LIMIT)
   to your mesh. Every node of a mesh should use the same values.
   SYNC_PERIOD and ROOT_TIMEOUT count units of 256 ticks, and SYNC_PERIOD
   must be at least 1. Choose ROOT_TIMEOUT long enough that every copy of a
   sync reaches a node within ROOT_TIMEOUT − 1 units of the first copy,
   counting the relay backoffs and retries of every hop, and keep a node
   disabled for ROOT_TIMEOUT units after you clear its enable or reset it.
   These two rules keep one relay per sequence when a node changes root.
4. Set CTRL.ROOT_ELIGIBLE on nodes that may become root, then set
   CTRL.ENABLE.
5. Wait for LOCK, then arm the compare channels. To arm or disarm one
   channel, write CMP_CTRL with its SELECT bit set and the other SELECT bit
   clear, because a write with no SELECT bit sets both ARM bits, and
   writing back a one-shot's ARM bit as read after it fired would arm it
   again.

Calibration
-----------

TX_LATENCY and RX_LATENCY describe the radio, not the TSU, and are
measured once per radio design.

1. Build two nodes on a cable with a known delay.
2. Make node A root and node B a follower, with HOP_COMP at zero.
3. Program compare channel 0 on both nodes to the same network time with a
   period and a pulse width, and measure the time from A's pulse to B's
   pulse over many periods.
4. The mean of that difference, less the cable delay, is the remaining
   latency error of the pair. Correct RX_LATENCY by it, in 1/64 tick, and
   repeat until the mean is within your budget.
5. Set HOP_COMP to the propagation delay you expect over the air in your
   plant, in 1/64 tick (about 0.27 units per metre).

The TX latency is set so that TX_LATENCY/64 ticks after tx_start the SFD is
on air. Measure it once on the bench by triggering on tx_start and on the
SFD at the antenna.

Phase alarm
-----------

A locked node never steps its network time. If a fit finds a phase error
above PHASE_ALARM, the node raises PHASE_ALARM, keeps slewing and stops
relaying. Your software should answer the alarm by writing CTRL.RELOCK,
after which the next fit steps the network time. This is the expected path
when the root reboots or when two meshes merge. After the step, TIME_STEP
is raised and both compare channels are disarmed, so re-arm them in the new
time.

Stamps for software
-------------------

Every frame with a good FCS leaves a stamp in the queue, and so does every
completed transmission. Read STAMP_LO and STAMP_HI, check STAMP_HI.VALID,
and write STAMP_POP. The RX tag counts SFDs and lets you match a stamp to a
frame delivered by your MAC. If you do not read stamps, the queue keeps the
four newest and sets STAMP_OVERFLOW, which you can leave masked.
