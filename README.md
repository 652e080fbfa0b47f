# Clarity-TSU

Clarity-TSU is a flooding time-synchronization unit for an IEEE 802.15.4
O-QPSK sensor-mesh radio. It sits beside the demodulator on one 80 MHz
clock, stamps the SFD of every received and transmitted frame on a 48-bit
timebase with 1/64-tick phase, floods sync messages through the mesh, fits
an eight-point least-squares line to the root's time, and steers network
time without ever stepping it backward once locked.

```
 radio RX ──► cty_stamp ◄── tx_start / cca_abort ── radio TX
    │            │  ▲ RX stamp by tag, TX time
    ▼            ▼  │
 cty_rxparse ─► cty_flood ──► cty_regress ──► cty_timebase ──► pulse
   verdict        │  point        fit             ▲ local, NT
                  ▼ TX request                     │
               cty_txins ──► radio TX bytes        │
 APB ◄──► cty_regs ◄──── configuration, status and events of every unit
```

## Features

- 48-bit local counter and 48.40 network time with a ±488 ppm rate field,
  slew-limited phase correction and lock, never stepping backward once locked
- RX and TX SFD stamps with the demodulator's 6-bit phase and per-direction
  latency calibration, in a four-entry queue tagged by frame
- RX parsing with CRC-16, a host-written header template and sync field
  extraction, one byte per cycle
- Flooding with root election, lowest-ID root, newest-sequence acceptance,
  parent choice by hop count, one relay per sequence after an LFSR backoff,
  hop limit and CCA retries
- TX frame build with the node's own network time inserted at its own TX
  SFD and the FCS computed on the fly
- Eight-point least squares on one shared multiplier and a serial divider,
  with age-out and outlier rejection, applied within 4,000 cycles
- Two compare channels with a pulse output, APB3 registers and one
  interrupt line

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, time conventions, radio protocol, frames, registers, interrupts |
| doc/design.rst | units, transfers between them, fixed latencies |
| doc/integration.rst | clock, reset, bring-up, calibration, phase alarm |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/test_plan.rst | tests and cover points |
| include/cty_tsu_regs.h | register header for software |

## Building and testing

You need Verilator 5.052, slang, Yosys with read_slang, Python 3 with the
packages that `.ci/run` installs, and for `make synth` and `make pnr` the
OpenROAD flow with the IHP SG13G2 PDK (`FLOW_HOME`, `PDK_ROOT`).

| command | what it does |
|---|---|
| `make ci` | the test command: installs the Python packages, runs lint, elab, test and mutants, and prints `N passed, N failed` |
| `make lint` | Verilator -Wall and slang on the design and on the design with its checkers |
| `make elab` | Yosys elaboration with no latch, loop, undriven or multiply driven net |
| `make test` | cocotb unit and top-level tests on Verilator with assertions on |
| `make mutants` | runs the mutant table against copies of the RTL |
| `make model` | Murphi models of the flood protocol and the fit pipeline (needs rumur) |
| `make synth` | synthesis of cty_regress, cty_timebase and the whole block |
| `make pnr` | layout of the whole block through the stock flow |

## Measured results

Filled in from the runs listed with each figure.

## Known issues

See the list below. Each line names the test or target and the reason.
