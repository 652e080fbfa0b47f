# Clarity-TSU and Clarity-TSCH

Clarity-TSU is a flooding time-synchronization unit for an IEEE 802.15.4
O-QPSK sensor-mesh radio. It sits beside the demodulator on one 80 MHz
clock, stamps the SFD of every received and transmitted frame on a 48-bit
timebase with 1/64-tick phase, floods sync messages through the mesh, fits
an eight-point least-squares line to the root's time, and steers network
time without ever stepping it backward once locked. Its companion,
Clarity-TSCH, is a TSCH MAC scheduler on the same clock and radio that takes
its slot timing from the TSU's network time (see below).

```
 radio RX ──► cty_stamp ◄── tx_start / cca_abort ── radio TX
    │   start   │  ▲ TX time, abort
    ▼   ▲tag    ▼  │
 cty_rxparse ─► cty_flood ──► cty_regress ──► cty_timebase ──► pulse
   verdict        │  point        fit             ▲ local, NT
                  ▼ TX request                     │
               cty_txins ──► radio TX bytes        │
 APB ◄──► cty_regs ◄──── configuration, status and events of every unit
```

## Features

- 48-bit local counter and 48.40 network time with a ±488 ppm rate field,
  slew-limited phase correction, lock from the second point, and no step
  while locked
- RX and TX SFD stamps with the demodulator's 6-bit phase and per-direction
  latency calibration, in a four-entry queue tagged by frame, dropped on an
  FCS failure
- RX parsing at one byte per cycle with CRC-16, a host-written header
  template and sync field extraction
- Flooding with root election, lowest-ID root, newest-sequence acceptance,
  parent choice by hop count, hop limit and CCA retries; one relay per
  sequence after an LFSR backoff that starts at the node's own fit, with a
  relay memory that refuses any sequence of the same root that is not newer
  and is cleared by the fourth refusal in a row within one epoch, so a
  restarted root gets its relays back
- Election stagger drawn from an LFSR warmed for 34 steps after enable, so
  nodes numbered in sequence draw different staggers
- Sync period and root timeout counted in units of 256 ticks (3.2 us) on
  24-bit fields
- TX frame build with the node's own network time inserted at its own TX
  SFD and the FCS computed on the fly
- Eight-point least squares on one shared multiplier and a serial divider,
  with age-out, outlier rejection and a table flush on an offset jump,
  applied 4,003 cycles after the frame
- Two compare channels firing at the nearest edge, each armed or disarmed
  on its own through the SELECT bits of CMP_CTRL, a pulse output, a packed
  APB3 register map of 40 words and one interrupt line with 16 event bits
- A time port for a TSCH scheduler, driven from flops: the whole ticks of
  network time, a sync flag, a strobe in the first cycle of a stepped time
  and a strobe two cycles after the last byte of a received sync frame
- Register groups behind one wrapper whose synthesis view is the library
  clock gate, so the block needs no enable multiplexers

## Clarity-TSCH

Clarity-TSCH is the companion MAC scheduler: IEEE 802.15.4 TSCH with
hardware retries, on the same clock and radio as the TSU. It takes slot
boundaries from the TSU's network time, walks the schedule, hops channels,
sends frames and Enhanced ACKs at the timeslot template's instants, retries
with TSCH CSMA-CA, rejects duplicates, and carries the TSU's sync frames in
the schedule's SYNC cells. The host queues frames and collects received
ones through an APB3 window into a 2 KiB packet RAM.

```
 TSU time port ─► cty_tsch_slot ──► instants ──► cty_tsch_seq ──► channel, rx_on, tx_cca
                      │ ASN, slot start             │   ▲   │ owner of the TX port
                      ▼                             ▼   │   ▼
               cty_tsch_sched ── cell ──► cty_tsch_txq ─┘  cty_tsch_tx ──► radio TX ◄── TSU TX
                 │ links, hopping   ▲ offer   ▲ plan, outcome   ▲ frame words
                 ▼                  │         │                 │
 APB ◄──► cty_tsch_regs ◄──► cty_tsch_mem (packet RAM) ◄── cty_tsch_rx ◄── radio RX
                                              ▲ duplicate test  │
                                              └─────────────────┘
```

### Features

- Slot clock on the TSU's network time: ASN, slot start, the twelve
  template instants scaled by US_TICKS and BYTE_TICKS on one shift-and-add
  adder, START_ASN and START_TIME with START_LEAD, START_LATE, RUN_REFUSED,
  TIME_LOST on a step or a late slot, and SYNC_LOST
- Two slotframes with two banks of 32 sorted links each in the packet RAM,
  walked without a search from a host-given start index that is checked,
  bank swap at the wrap, enable, resize and hopping-length changes while
  running through a serial modulo, range checks with SCHED_ERROR, and a
  hopping list of up to 16 channels
- The cell of the next slot fixed at a prefetch instant: TX before RX,
  slotframe 0 before 1, the TSU's sync frame ahead of host broadcasts in
  SYNC cells
- Four TX descriptors in queue order per neighbor, eight neighbors and a
  broadcast entry with keys, TSCH CSMA-CA windows from a seedable 16-bit
  LFSR, MAX_RETRIES, results OK, NO_ACK and CCA_FAIL with the received time
  correction, and a "not sent" outcome that keeps a frame's place when its
  slot does not happen
- Radio TX port owned per slot by a host frame, an Enhanced ACK or the TSU
  frame, with tx_start and cca_abort routed to the owner only; the TSU frame
  granted after a SYNC_BE window and refused after SYNC_HOLD_MAX slots or
  at once while stopped
- TX frames from the packet RAM with the slot's ASN inserted and the FCS on
  the fly, and Enhanced ACKs with the Time Correction IE and the NACK bit
- RX parsing of frame versions 0 to 2 at one byte per cycle, the address
  filter and PROMISCUOUS, the header IEs of received ACKs, CRC-16, seven RX
  buffers with metadata (length, ASN, slotframe, channel, SFD network time,
  ACK and NACK), the duplicate test with a record-valid bit, NACK when no
  buffer is free, and no delivery of the TSU's sync frames
- Scan mode for joining, and a packet RAM wrapper whose synthesis view is
  the PDK's RM_IHPSG13_1P_512x32 macro with a fixed-priority arbiter that
  keeps a host access within four cycles of waiting

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, time conventions, radio protocol, frames, registers, interrupts, requests that meet |
| doc/design.rst | units, transfers, fixed latencies, register groups, unit datapaths and area |
| doc/integration.rst | clock, reset, bring-up, calibration, phase alarm |
| doc/design_review.rst | review and model-checking findings and the tests that cover them |
| doc/test_plan.rst | tests, assertions and cover points |
| include/cty_tsu_regs.h | register header for software |
| doc/tsch_interface.rst | Clarity-TSCH ports, radio contract, time conventions, frames, schedule, queue, registers, interrupts, requests that meet |
| doc/tsch_design.rst | Clarity-TSCH units, datapaths, fixed latencies and area choices |
| doc/tsch_integration.rst | wiring of the TSU, the TSCH block and the radio, shared reset, join procedure, calibrations and the bounds between SYNC cells and the TSU's timers |
| include/cty_tsch_regs.h | Clarity-TSCH register header for software |

## Building and testing

You need Verilator 5.052, slang, Yosys with read_slang, eqy, SymbiYosys,
Icarus Verilog and Python 3. `.ci/run` installs the Python packages (cocotb
2.1.0, cocotb-coverage 2.0, cocotbext-apb 1.1.0, pytest, pytest-xdist,
NumPy). `make gates` and `make gatesim` need the IHP SG13G2 cell models
under `PDK_ROOT` (default /opt/pdk). `make model` needs the Debian package
rumur, and `make synth`, `make pnr` and `make gatesim` need the OpenROAD
flow with the IHP SG13G2 PDK (`FLOW_HOME`, `PDK_ROOT`). Simulation, lint
and proofs read `rtl/cty_tsu.f` and `rtl/cty_tsch.f`, and synthesis reads
`rtl/cty_tsu_syn.f` and `rtl/cty_tsch_syn.f`, which take the clock-gate view
of the register-group wrapper and, for the TSCH block, the PDK's
RM_IHPSG13_1P_512x32 macro behind the packet RAM wrapper.

The test command is `make ci`, which runs `.ci/run`.

| command | what it does |
|---|---|
| `make ci` | installs the Python packages, runs lint, elab and gates, runs the suite once through `make coverage` and counts its test results and its coverage check, then runs mutants and formal, and prints `N passed, N failed` |
| `make lint` | Verilator -Wall and slang on each block and on each block with its checkers |
| `make elab` | Yosys elaboration of each block with no latch, loop, undriven or multiply driven net |
| `make gates` | the two views of the register-group wrapper side by side in Icarus with the library cell model, three seeds |
| `make test` | cocotb unit and top-level tests of both blocks and the network tests of both together, on Verilator with every checker on and no coverage, for development (CI takes its test results from `make coverage`) |
| `make mutants` | runs each row of the mutant table that is not waived on its own copy of the RTL, against the one test or proof that the row names |
| `make formal` | SymbiYosys proofs of the register, regression, stamp, timebase and flood properties, one line per proof, nonzero exit on any proof that does not pass |
| `make coverage` | the whole suite of both blocks with every checker on and Verilator line and branch coverage of the TSU's RTL in build/coverage, with its test results in build/coverage/test-results.xml, figures per unit and for the block, and the cover points; fails on a failing test, under 90% of lines or branches, or on a missed bin |
| `make model` | Murphi models of the flood protocol, the fit pipeline, the TSCH ACK, retry and duplicate protocol and the TSCH prefetch pipeline |
| `make synth` | synthesis of every TSU unit alone and of the whole TSU, with cells, flops, clock gates, buffers and slow-corner slack; `make synth DESIGNS="cty_tsch ..."` does the same for the TSCH block and its units |
| `make pnr` | layout of the whole TSU and then the whole TSCH block through the stock flow (`make pnr DESIGNS=cty_tsch` for one), each followed by its cells without the macro, macro count, area, utilization, worst setup and hold slack at the slow and fast corners, router DRC count, unrouted nets and antenna violations from syn/pnr_report.sh, failing on a missing figure or any violation; `CTY_SYN_BUILD` sets the build folder and `CTY_SYN_CORES` the cores (default all) |
| `make gatesim` | synthesis of the whole block (or the netlist named by `NETLIST`), then a reset from X and a follower relay scenario on the netlist in Icarus, outside CI |
| `make net` | the network tests of both blocks together, one TSU and one TSCH per node, outside CI |

## Measured results

### Clarity-TSU

| figure | target | measured | make target |
|---|---|---|---|
| cells, whole block | under 20,000 | 17,603 (3,448 flops, 74 clock gates, 1,392 buffers) | `make synth` |
| cells per unit, each alone | | regress 5,761, timebase 5,294, regs 2,302, flood 2,132, stamp 1,920, txins 828, rxparse 757 | `make synth` |
| setup slack at 80 MHz, slow corner, synthesized netlist without wires | no negative slack | +3.06 ns | `make synth` |
| rate against numpy.polyfit, 8 points 10 s apart, ±40 ppm, 20 ns noise, 40 seeds | within 0.01 ppm | 0.000002 ppm | `make test` (test_numerics) |
| offset predicted 10 s ahead, same points | within 2 ns | 0.080 ns | `make test` (test_numerics) |
| point to fit, worst case (8 points and a refit) | under 4,000 cycles | 1,990 cycles | `make test` (regression unit tests) |
| single hop, mean absolute error over 64 instants, exact SFD phase | under 15 ns | 0.009 ns | `make test` (test_single_hop_accuracy) |
| single hop, mean absolute error, 20 ns RMS SFD noise | under 15 ns | 4.09 ns | `make test` (test_network_noisy) |
| single hop, mean signed error, exact and noisy | under 3 ns in magnitude | 0.002 ns, −0.38 ns | `make test` |
| four-hop chain, error at hop four, exact and noisy | under 60 ns | 1.79 ns, 7.0 ns (13.2 ns largest) | `make test` (test_four_hop_chain) |
| pulse outputs of root and follower, exact and noisy | within one tick (12.5 ns) | 0.43 ns, 12.9 ns (known issue) | `make test` (test_single_hop_accuracy) |
| line and branch coverage of the RTL | at least 90% each | 100% of lines (423) and of branches (382), every cover point hit | `make coverage` |
| formal proofs | every proof passes | 5 of 5, unbounded (k-induction or PDR) | `make formal` |
| mutants | every one killed, proved equivalent, or at most two waived | 25 killed, 3 proved equivalent (1 with eqy, 2 with sby), 2 waived, no survivor | `make mutants` |
| register-group views | equal | equal over three seeds of 20,000 cycles | `make gates` |
| layout, whole block, 80 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 19,763 cells (33,597 with fill and taps), 53.4% utilization, 0 DRC violations, 0 unrouted nets, 0 antenna violations; setup slack +0.770 ns (slow) and +2.432 ns (fast), hold slack +0.183 ns (slow) and +0.106 ns (fast) | `make pnr` |
| synthesized netlist in Icarus, started from X | control outputs known after reset, relayed time within 15 ns | 2 of 2 pass, no X at any output or register, relayed time 0.026 ns off | `make gatesim` |
| routed netlist of the layout above in Icarus, started from X | the same | 2 of 2 pass, relayed time 0.026 ns off | `make gatesim NETLIST=.../6_final.v` |

The exact runs use an air model that reports the SFD phase exactly, so
they measure the arithmetic of stamping, fitting and steering. The noisy
runs move every received SFD by Gaussian noise of 20 ns RMS, quantized to
the receiver's clock edge and phase word, on a fixed seed. The accuracy
figures come from one run of each test. The per-unit cell counts come from
synthesizing each unit alone and add up to more than the whole block.
The Murphi message model last passed with three nodes, 3-bit sequences
and two syncs per run (717,483 states, and 1,165,126 with late copies).
The layout figures come from one `make pnr` run of the whole block on a
clean clone with the committed syn/config.mk (stock flow on IHP SG13G2,
45% core utilization, place density 0.60, setup and hold margins of 0.2 ns,
syn/fastroute.tcl keeping part of Metal2 and Metal3 free) and
syn/constraint.sdc (80 MHz, separate minimum and maximum delays on every
port, and the budgets between the two blocks that both integration guides
state). It took about two hours on 8 cores of a loaded machine.

### Clarity-TSCH

| figure | target | measured | make target |
|---|---|---|---|
| cells, whole block, plus one RM_IHPSG13_1P_512x32 macro | under 12,000 | 12,779 (2,508 flops, 146 clock gates, 1,007 buffers) (known issue) | `make synth DESIGNS=cty_tsch` |
| cells per unit, each alone | | regs 3,590, txq 2,551, slot 2,361, sched 2,185, rx 1,769, tx 1,374, seq 1,063, mem 251 | `make synth DESIGNS="cty_tsch_slot ..."` |
| setup slack at 80 MHz, slow corner, synthesized netlist without wires | no negative slack | +0.64 ns | `make synth DESIGNS=cty_tsch` |
| layout, whole block with the macro, 80 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 14,762 cells (37,829 with fill and taps) and one macro, 46.8% utilization, 0 DRC violations, 0 unrouted nets, 0 antenna violations; setup slack +0.092 ns (slow) and +0.712 ns (fast), hold slack +0.054 ns (slow) and +0.020 ns (fast) | `make pnr DESIGNS=cty_tsch` |
| TX SFD instant against slot start + TX offset, clocks at +200 and −200 ppm | within ±1 us (80 ticks) | within 0.3 ticks at a 600-tick lead, within 7.9 ticks at a 38,400-tick lead | `make test` (test_unicast_ack_timing, test_unicast_long_lead) |
| Enhanced ACK SFD instant against the frame's end + TX ACK delay, same clocks | within ±1 us | within 0.9 ticks at a 600-tick lead, within 8.1 ticks at a 38,400-tick lead | `make test` (same tests) |
| time correction of every Enhanced ACK between synced nodes | within ±1 us | within 1 tick in the timing tests, and 65 of 65 within 1 tick under loss in the network | `make test` (test_unicast_ack_timing), `make net` (test_unicast_forwarding) |
| RAM window wait of the host | at most four cycles | reads 1 to 2 cycles while seven 127-byte frames arrive at one byte per cycle, writes 0 to 3 and reads 1 to 4 otherwise | `make test` (test_rx_back_to_back_host_wait, test_ram_window) |
| RX bytes | one byte per cycle sustained | seven 127-byte frames at one byte per cycle delivered whole | `make test` (test_rx_back_to_back_host_wait) |
| single hop with the TSU's sync frames in SYNC cells, mean absolute error over 64 instants, exact SFD phase | under 15 ns | 0.003 ns | `make net` (test_sync_accuracy) |
| hop four of a five-node chain, same run | under 60 ns | 0.204 ns mean absolute, 0.26 ns largest | `make net` (test_sync_accuracy) |
| mutants | every one killed or proved equivalent | 29 rows: 26 killed, 3 proved equivalent with sby (M41, M43, M59), none waived | `make mutants` |
| Murphi models of the ACK, retry and duplicate protocol and of the prefetch pipeline | pass | pass, 337,322 and 104,560 states | `make model` |

The TSCH figures come from one run of each test, with short slots (US_TICKS
1 to 40 and BYTE_TICKS 8 to 256) as the integration guide allows, except
the long-lead run, which puts a 38,400-tick lead into a slot at US_TICKS 40.
The TSCH layout figures come from one `make pnr DESIGNS=cty_tsch` run of
the current RTL and syn/constraint.sdc on 4 cores (77 minutes) with the TSCH settings of syn/config.mk (40% core utilization, the
packet RAM placed at the top of the core by syn/cty_tsch_macro.tcl with its
own power grid from syn/cty_tsch_pdn.tcl, no pins on the top edge).
The network figures come from `make net` with an ideal air model and
2,400-tick slots; those tests run outside CI, and they were last run before
the latest changes to the sequencer, the scheduler and the slot clock. Coverage and formal proofs
measure the TSU only, and the TSCH block gets its own with its closure.

## Known issues

| issue | reason |
|---|---|
| The one-tick pulse agreement is missed in the noisy single-hop run (12.9 ns against 12.5 ns). | With 20 ns RMS SFD noise the two nodes' network times differ by up to about 17.5 ns at an instant, while the mean errors meet their targets. The test stays in as a known issue. |
| cty_timebase is 994 cells over its guide of 4,300 when synthesized alone. | The slew, the two compare channels and the lookahead phase-error subtraction that timing needs account for it, as doc/design.rst details. The whole block is under its target of 18,500. |
| The flood proof assumes more than the specification guarantees. | It assumes no copy of a relayed sync after a timeout and a root sequence within ±16,384 of the remembered one (`make formal`, see the test plan). |
| The air model counts a relay under the root's restart count at the moment the relay ends. | A relay of an old sequence that ends just after the root's reset would count under the new run. The root restart test avoids that case and checks that it does. |
| The air model does not model collisions. | The network tests drop the later of two frames that reach one receiver in the same cycle. |
| The Murphi message model is checked at two syncs per run with one frame in flight per receiver. | With three syncs it passed 16 million states in four minutes without finishing. |
| Clarity-TSCH synthesizes to 12,779 cells, above its target of under 12,000. | Two area passes over every unit brought it from 15,135 cells (register reads decoded from the word index, AND-OR byte selection, narrowed slot comparators, split gated groups in the queue). The register block (about 1,100 readable bits), the queue's nine neighbor entries and the slot clock's 48-bit instants hold most of the rest. |
| A former root with ROOT_ELIGIBLE set that follows a lower-ID root never steps after its relock in the network test (test_net_tsch[test_lower_root_appears]). | Every fit after its relock is still taken as locked (PHASE_ALARM at each sync, TABLE_POINTS 1), so the TSCH block sees no step and the node never rejoins. The other nodes relock, step and rejoin. The test stays in as a known issue. |
| The network tests of both blocks run in `make net`, outside CI, and no network test runs at the default template. | Five of them take over an hour of one core at about 700 cycles per second with four nodes; one slot at the default template is 800,000 cycles. |
| The TSCH layout closes with little margin: +0.092 ns setup at the slow corner and +0.020 ns hold at the fast corner. | The worst setup path runs from the packet RAM's read data to prdata, where the macro's 6.46 ns clock-to-output leaves under 1 ns for the read multiplexer and the wire, and it moved by about 0.3 ns between layout runs. Registering the read data before prdata would widen it; the RTL is unchanged. |
| The TSCH block has no coverage figure, formal proof or gate-level run yet. | `make coverage` counts the TSU's RTL only, and `make formal` and `make gatesim` cover the TSU. |
| The TSCH mutant table holds 29 rows, not 30. | Row M42 left the table because the area work removed its line in cty_tsch_sched, and no row was drawn in its place. |
| An Enhanced ACK whose preparation is still running when its slot ends can go on air after the slot's end. | The sequencer commits the ACK when it asks for it, not when valid rises. It happens only when the received frame's SFD is early by more than the frame's length, and no test reaches it. |
| `make model` is outside CI. | The Murphi models take about 7 minutes and need rumur. |
