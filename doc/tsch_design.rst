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

A read selects its word with a one-hot flag registered from the setup
phase, and ORs the selected word into ``prdata``. This costs a flop per
readable word but maps to fewer cells than a multiplexer on the word index.
The data itself is taken in the access phase, so a read that follows a
command sees its effect.

Commands
~~~~~~~~

A command is a one-cycle strobe, registered from the access phase of the
write that carries it. The payload of every descriptor, neighbor and RX
release command comes from one 20-bit register loaded by the write, and the
descriptor or neighbor index from three bits of the word index.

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
event is high in the same cycle, which stays set. ``tsch_host_irq`` is
registered from the next status and enable, so it follows both in the cycle
after they change. TX_DONE is the OR of the four descriptor strobes and
SCHED_ERROR the OR of the two slotframe errors.

Reading ASN_LO copies ASN[39:32] into an 8-bit snapshot, which ASN_HI
returns, so the two halves belong together.

Area
~~~~

Synthesized alone, the unit takes 3,603 cells with 768 flops and 36 clock
gates. 687 of its buffers only drive its own output ports, and disappear
inside cty_tsch. Most of the remaining logic is the read selection of about
1,100 readable bits.
