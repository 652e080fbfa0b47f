# Clarity-TSU

Clarity-TSU is a flooding time-synchronization unit for an IEEE 802.15.4
O-QPSK sensor-mesh radio. It sits beside the demodulator on one 80 MHz
clock, stamps the SFD of every received and transmitted frame on a 48-bit
timebase with 1/64-tick phase, floods sync messages through the mesh, fits
an eight-point least-squares line to the root's time, and steers network
time without ever stepping it backward once locked.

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
  parent choice by hop count, one relay per sequence after an LFSR backoff
  that starts at the node's own fit, hop limit and CCA retries
- TX frame build with the node's own network time inserted at its own TX
  SFD and the FCS computed on the fly
- Eight-point least squares on one shared multiplier and a serial divider,
  with age-out and outlier rejection, applied 4,003 cycles after the frame
- Two compare channels firing at the nearest edge, a pulse output, APB3
  registers and one interrupt line

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, time conventions, radio protocol, frames, registers, interrupts, requests that meet |
| doc/design.rst | units, transfers between them, fixed latencies |
| doc/integration.rst | clock, reset, bring-up, calibration, phase alarm |
| doc/design_review.rst | review and model-checking findings and the tests that cover them |
| doc/test_plan.rst | tests, assertions and cover points |
| include/cty_tsu_regs.h | register header for software |

## Building and testing

You need Verilator 5.052, slang, Yosys with read_slang, eqy, and Python 3.
`.ci/run` installs the Python packages (cocotb 2.1.0, cocotb-coverage 2.0,
cocotbext-apb 1.1.0, pytest, pytest-xdist, NumPy). `make model` needs the
Debian package rumur, and `make synth` and `make pnr` need the OpenROAD
flow with the IHP SG13G2 PDK (`FLOW_HOME`, `PDK_ROOT`).

The test command is `make ci`, which runs `.ci/run`.

| command | what it does |
|---|---|
| `make ci` | installs the Python packages, runs lint, elab, test and mutants, and prints `N passed, N failed` |
| `make lint` | Verilator -Wall and slang on the design and on the design with its checkers |
| `make elab` | Yosys elaboration with no latch, loop, undriven or multiply driven net |
| `make test` | cocotb unit and top-level tests on Verilator with every checker on |
| `make mutants` | runs the mutant table against copies of the RTL |
| `make model` | Murphi models of the flood protocol and the fit pipeline |
| `make synth` | synthesis of cty_regress, cty_timebase, the other units and the whole block |
| `make pnr` | layout of the whole block through the stock flow |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| cells, whole block | under 20,000 | 25,447 (3,607 flops) | `make synth` |
| cells per unit | | regress 9,135, timebase 5,604, regs 5,215, flood 2,872, stamp 2,544, rxparse 1,172, txins 1,048 | `make synth` |
| setup slack at 80 MHz, slow corner, synthesized netlist without wires | no negative slack | +1.27 ns | `make synth` |
| rate against numpy.polyfit, 8 points 10 s apart, ±40 ppm, 20 ns noise, 40 seeds | within 0.01 ppm | 0.000002 ppm | `make test` (test_numerics) |
| offset predicted 10 s ahead, same points | within 2 ns | 0.083 ns | `make test` (test_numerics) |
| point to fit, worst case (8 points and a refit) | under 4,000 cycles | about 2,600 cycles | `make test` (regression unit tests) |
| single hop, mean absolute error over 64 instants | under 15 ns | 0.008 ns | `make test` (test_single_hop_accuracy) |
| single hop, mean signed error | under 3 ns in magnitude | 0.008 ns | `make test` (test_single_hop_accuracy) |
| four-hop chain, error at hop four | under 60 ns | 0.49 ns | `make test` (test_four_hop_chain) |
| pulse outputs of root and follower | within one tick | 4.8 ns | `make test` (test_single_hop_accuracy) |
| mutants | every one killed, proved equivalent, or at most two waived | 25 killed, 3 proved equivalent (1 with eqy, 2 with sby), 2 waived, no survivor | `make mutants` |
| tests | all pass | 98 passed | `make test` |

The accuracy runs use an air model that reports the exact SFD phase and
latencies that match their calibration, so the top-level figures measure
the arithmetic of stamping, fitting and steering, not radio noise. The
20 ns stamp noise of the requirements is applied in the regression unit
tests. The per-unit cell counts come from synthesizing each unit alone and
add up to more than the whole block.

## Known issues

| issue | reason |
|---|---|
| The block has 25,447 cells against the limit of under 20,000 (`make synth`). | Two attempts were made: mapping for area with flat synthesis (31,676 to 27,124 cells), then an area pass over every unit (to 25,447). The regression unit, the timebase and the registers are each well above their planned share, and the write-enable multiplexers of about 3,600 flops cost two cells each on a library without enable flops. |
| `make pnr` has not been run. | Layout runs outside CI and was not started, so routing, DRC, hold and slack with wires are not known. |
| Line and branch coverage and SymbiYosys proofs have no make target yet. | Only functional cover points and the Murphi models exist. |
| Nodes whose IDs agree in the low bits get the same election stagger. | The LFSR is seeded with the node ID, and the first draws expose its low bits. Two such nodes elect together and the lower-ID rule then settles them, so a cold start can take one more ROOT_TIMEOUT. |
| At most one relay per sequence relies on the ROOT_TIMEOUT rule of the interface specification. | A node that times out while older copies of a sequence are still on the air could relay it twice. The relay memory covers the common case. |
| The air model does not model collisions. | The network tests drop the later of two frames that reach one receiver in the same cycle. |
| The Murphi message model is checked with one frame in flight per receiver. | With two frames and four syncs it does not finish in five minutes. |
| No test clears enable while a frame is offered and before the radio takes its first byte. | The TX tests clear enable before tx_start, at the time field and mid-payload, but always after the first byte was taken. |
| `make model` is outside CI. | The Murphi models take about 90 s and need rumur; the last run passed. |
