# Olinda-MIMO

Olinda-MIMO is a 64-antenna, 16-layer massive-MIMO uplink MMSE detector for one 100 MHz NR
carrier at 30 kHz subcarrier spacing (273 PRBs), written in SystemVerilog for one clock at
368.64 MHz in ASAP7. It recomputes the weights of every 4-PRB group within each DMRS symbol and
detects every subcarrier with a constant latency. The downlink regularized zero-forcing precoder
has its ports in place but is not built in this release.

```
 s_ul_ant ──┐                                                      ┌─ olm_ulapply ─ FIFO ─ m_ul_layer
 s_ce ──────┼─ olm_ingress ─ olm_hbuf ─ olm_gram ─ olm_inv ─ olm_wform ─ olm_wstore ┤
 s_dl_layer ┘       │             \______________ olm_seq ______________/           └─ (downlink, not built)
 APB ─ olm_regs ─ olm_alloc
```

## Features

- Uplink antenna, channel-estimate and downlink layer streams on AXI4-Stream without backpressure,
  tagged from `tuser`, with framing checks, resynchronization after a reset or a lone beat, and
  group boundaries for any N_PRB from 1 to 273 including the partial last group.
- Job sequencer after the sequencing model of the FPGA coprocessor framework paper (Section III):
  microcode for uplink MMSE and downlink RZF jobs, dispatch to three units, out-of-order finish,
  retirement in issue order, uplink priority at issue.
- Gram engine with 64 complex MACs and 48-bit accumulators, block exponent per group.
- LDL^H inversion in complex floating point with 24-bit mantissas, reciprocals from a seed table
  and two Newton-Raphson steps, four groups interleaved, pivot threshold with clamp and flag.
- Weight formation with 128 complex MACs, per-layer row exponents, unbiasing gain and
  post-detection noise variance.
- Versioned weight store (75 slots for 69 groups) with atomic publication and a hazard tracker
  that holds a publication until the reader of the old version has passed.
- Detection array with 512 three-multiplier complex products, pipelined adder trees, unbiasing,
  rounding and saturation, and a 512-entry elastic output FIFO in SRAM with drop capture.
- APB4 registers with allocation shadow tables swapped at the slot boundary, W1C status with
  interrupt enables, event counters and a weight-latency monitor. The C register header is
  `sw/olm_regs.h`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL by unit, `.f` file lists (`rtl/olm_top.f` is the whole block) and lint waivers |
| `doc/` | specification: interface, microarchitecture, one document per unit, reference model, verification plan, design review, timing |
| `dv/` | reference model (`dv/model/olm_model`), cocotb testbench components (`dv/tb`), tests (`dv/tests`), mutant table (`dv/mutants`) |
| `formal/` | SymbiYosys proofs of the sequencer's retire order and the weight store's hazard tracker |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7, elaboration script |
| `scripts/` | constant-table generators and the mutant runner |
| `sw/` | register header |

## Build and test

The test command is `make lint test elab formal mutants`, and `.ci/run` runs it from a clean clone
after installing what it needs. It needs Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys and Python 3.11; `make venv` installs cocotb 2.1, cocotbext-axi, cocotbext-apb,
NumPy, SciPy and pytest into `.venv`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole block |
| `make test` | unit testbenches, the reference model's own tests and accuracy measurement, and the top-level tests |
| `make elab` | Yosys elaboration of the whole block, failing on latches, loops, undriven or multiply driven nets |
| `make mutants` | the one-line RTL mutants of `dv/mutants/table.tsv` against their tests |
| `make formal` | the SymbiYosys proofs |
| `make synth DESIGN_TOP=<module>` | synthesis and slow-corner timing of one module in the OpenROAD flow |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detection latency, last beat of a subcarrier to its output, `tready` high | constant, at most 48 cycles | 22 cycles on every output | `make test` (top-level tests) |
| uplink weight latency, job posting to retirement, one group per 190 cycles | at most 2,000 cycles | 962 cycles worst (`WLAT_MAX`, 273 PRBs) | `make test` (`weight_latency`, `full_carrier`) |
| missing-weights events when data follow DMRS by one symbol | none | none at 48 and 273 PRBs | `make test` |
| groups within -40 dB of the float64 MMSE, Rayleigh, line of sight, 20 dB spread, SNR 0 to 30 dB | at least 99% per class | 100.0%, 99.1%, 100.0%, 99.1% of 320 groups each | `make test` (`dv/tests/model/test_accuracy.py`, bit-accurate model) |
| top-level spot check of the same error vector on RTL outputs | -40 dB | -67.6 to -67.1 dB on 8 groups | `make test` (`accuracy_spot`) |
| olm_inv occupancy and latency | 160 and 640 cycles | 139 and at most 572 cycles | `make test` (`test_inv_rate`) |

Timing results per unit are in `doc/timing.rst`.

## Known issues

- The downlink path (olm_dlapply, the downlink programs of olm_gram and olm_wform, the downlink
  weight bank) is not built. `m_dl_ant` never offers a beat, `s_dl_layer` beats are counted and
  discarded, and downlink CE groups are dropped with cause `DIR`.
- The accuracy margin is thin on line-of-sight channels: 3 of 320 groups in both the `los` and
  `los_spread` classes miss -40 dB (worst -9.3 dB), all with two users less than 0.3 degrees
  apart and condition numbers of 3e4 to 7e4. The inversion rounds by truncation. A trial of
  round-to-nearest in the model cut the worst case to -22.9 dB, but it is not adopted.
- Nearly colocated users (outside the accuracy target's classes) reach -40 dB in 97.8% of groups,
  and rank-deficient groups in 75.0%. At the reset value of the pivot threshold no pivot is
  flagged for a regularized rank-deficient Gram.
- Timing is measured only on synthesized netlists of single units or submodules, with ideal
  clocks and no wires (`doc/timing.rst`). `olm_top`, `olm_ulapply` at 16 layers, and `olm_inv`,
  `olm_gram` and `olm_wform` as whole units were not synthesized (so the control and operand
  selection paths of `olm_inv` are not timed), and `make pnr`, the gate-level
  test and the start-from-X check have not been run. The PDK's Verilog models of the macros are
  not usable for gate-level simulation, so the project must write its own.
- The eight H slots reserved for uplink groups cannot be reached at the ports in this release,
  because downlink CE groups are dropped as they arrive.
- Beats that arrive while the soft reset is active are dropped without being counted, because
  ingress is itself in reset.
- The top-level model starts a new group occurrence at a repeated first subcarrier of a group in
  the same symbol, which the interface specification does not, and the testbench does not check
  `UL_SAT_CNT` after drops at a full output FIFO. Neither case is driven by a current test.
- Two of the 30 mutants survive and are waived in `dv/mutants/table.tsv` with their reasons
  (a reset value that is never observed, and an interlock that the fixed inversion program does
  not appear to need). Neither is proved equivalent by eqy or mcy.
- Line and branch coverage have not been measured.
