# Olinda-MIMO

Olinda-MIMO is a 64-antenna, 16-layer massive-MIMO uplink MMSE detector and downlink regularized
zero-forcing precoder for one 100 MHz NR carrier at 30 kHz subcarrier spacing (273 PRBs), written
in SystemVerilog for one clock at 368.64 MHz in ASAP7. It recomputes the weights of every 4-PRB
group within each DMRS or SRS symbol, and detects or precodes every subcarrier with a constant
latency. This is release 1.0.0, which the `VERSION` register reads as 0x00010000.

```
 s_ul_ant ──┐                                                      ┌─ olm_ulapply ─ FIFO ─ m_ul_layer
 s_ce ──────┼─ olm_ingress ─ olm_hbuf ─ olm_gram ─ olm_inv ─ olm_wform ─ olm_wstore ┤   (uplink bank)
 s_dl_layer ┘       │             \______________ olm_seq ______________/    olm_wstore ┴─ olm_dlapply ─ FIFO ─ m_dl_ant
 APB ─ olm_regs ─ olm_alloc                                                (downlink bank)
```

## Features

- Uplink antenna, channel-estimate and downlink layer streams on AXI4-Stream without backpressure,
  tagged from `tuser`, with framing checks, resynchronization after a reset or a lone beat, and
  group boundaries for any N_PRB from 1 to 273 including the partial last group. Downlink layer
  beats closer than two cycles are dropped and reported with their position.
- Uplink (DMRS) and downlink (SRS) channel-estimate groups share 16 H slots, of which eight are
  always left for uplink groups.
- Job sequencer after the sequencing model of the FPGA coprocessor framework paper (Section III):
  microcode for uplink MMSE and downlink RZF jobs, one dispatch lane module for each of the three
  units, out-of-order finish, retirement in issue order, uplink priority at issue and a downlink
  in-flight limit.
- Gram engine with 64 complex MACs and 48-bit accumulators, block exponent per group, `H^H H + σ²I`
  for the uplink and `H H^H + αI` for the downlink on one datapath, with rows of 32-bit mantissas
  into the inversion.
- LDL^H inversion in complex floating point with 24-bit mantissas rounded half up, reciprocals
  from a seed table and two Newton-Raphson steps, four groups interleaved, a pivot flag against
  `PIVOT.THR` and a clamp below 2^-23 of the diagonal. Each input entry is rounded to 24 bits at
  its own exponent, and the rows of `A^-1` leave with 32-bit mantissas.
- Weight formation with 128 complex MACs: uplink weights with per-layer row exponents, unbiasing
  gain and post-detection noise variance; downlink precoder with one group exponent and a power
  scale that brings the strongest antenna to `DL_POWER`.
- Two versioned weight banks (75 slots for 69 groups each) with publication in one cycle. The
  uplink bank holds a publication until the reader of the old version has passed; the downlink
  bank publishes at once with a per-group commit count.
- Detection array and precoding array, each of 512 three-multiplier complex products with
  pipelined adder trees, rounding, saturation and saturation counters, and 512-entry elastic
  output FIFOs in SRAM with drop capture.
- APB4 registers with allocation shadow tables swapped at the slot boundary, W1C status with
  interrupt enables, event counters and weight-latency monitors per direction, and CE group drops
  reported with their direction and counted per direction and cause. The C register
  header is `sw/olm_regs.h`.

## Configuration

One configuration struct, `cfg_t` in `rtl/common/olm_pkg.sv`, sizes the block. olm_top takes it
as its parameter `CFG`, and every port width, stream and command type, array and memory follows
from it (`olm_sizes` and the `olm_cfg` class in the same package). An unsupported combination stops
elaboration with a message from `olm_cfg_check`. The reference model and the testbench read the
same literals by name (`OLM_CFG`).

| field | `CFG_DEFAULT` | `CFG_REDUCED` |
| --- | --- | --- |
| antennas, antennas per beat | 64, 32 | 8, 4 |
| layers | 16 | 2 |
| complex MACs of the Gram, weight formation, detection and precoding arrays | 64, 128, 512, 512 | 8, 16, 8, 8 |
| sample width, Gram accumulator, inversion mantissa | 16, 48, 24 bits | 16, 48, 24 bits |
| PRBs, PRBs per group, groups | 273, 4, 69 | 273, 4, 69 |
| job slots, weight-store slots, output FIFO depth | 16, 75, 512 | 16, 75, 512 |

`CFG_DEFAULT` is the product. `CFG_REDUCED` is the smallest build that keeps every unit and the
two-beat subcarrier, because the uplink sideband row of `num_layer + 1` words of 64 bits must fit
one weight row of `num_ant` samples. It serves the layout and gate-level runs, and it is built and
tested at the top level in CI. The accuracy targets apply to the default configuration. The
reference model's own tests run at both, and at `CFG_REDUCED` they hold the accuracy subset to the
same bound as a check of the model (see `doc/model.rst`).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL by unit, `.f` file lists (`rtl/olm_top.f` is the whole block) and lint waivers |
| `doc/` | specification: interface, microarchitecture, one document per unit, reference model, verification plan, design review, timing |
| `dv/` | reference model (`dv/model/olm_model`), cocotb testbench components (`dv/tb`), tests (`dv/tests`), mutant table (`dv/mutants`), coverage exclusions (`dv/coverage`) |
| `formal/` | SymbiYosys proofs of the sequencer's retire order, the weight banks' hazard rules, the inversion's pivot-0 interlock and the Gram unit's reset values |
| `syn/` | OpenROAD flow configuration, constraints and reports for ASAP7, elaboration script |
| `scripts/` | constant-table generators, the mutant runner, the coverage summary and the gate-level runner |
| `sw/` | register header |

## Build and test

The test command is `make lint elab formal coverage mutants`, and `.ci/run` runs it from a clean
clone after installing what it needs. It needs Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys, eqy and Python 3.11. `make venv` installs cocotb 2.1, cocotbext-axi, cocotbext-apb,
NumPy, SciPy and pytest into `.venv`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole block |
| `make test` | unit testbenches, the reference model's own tests and accuracy subsets, and the top-level tests, then the model's own tests again at `CFG_REDUCED` |
| `make model-reduced` | the reference model's own tests at `CFG_REDUCED` alone |
| `make elab` | Yosys elaboration of the whole block, failing on latches, loops, undriven or multiply driven nets |
| `make formal` | the SymbiYosys proofs, and eqy on every mutant that the table gives as equivalent |
| `make coverage` | the tests of `make test` on builds with line and user coverage, then the line and branch coverage of the RTL and the test plan's cover points |
| `make mutants` | the one-line RTL mutants of `dv/mutants/table.tsv` against their tests |
| `make accuracy` | the accuracy measurement on 1,000 groups per class, both directions (outside CI) |
| `make synth DESIGN_TOP=<module>` | hierarchical synthesis and slow-corner timing of one module in the OpenROAD flow (outside CI) |
| `make pnr PNR_TOP=<module>` | the OpenROAD flow to the end on one unit, with a layout report (outside CI) |
| `make gate`, `make gate-regs` | reset from X on a routed netlist in Icarus, and the register tests on the routed `olm_regs` (outside CI) |

### Continuous integration

`.ci/run` installs what it uses, runs the targets of the test command in order and counts each
target as passed or failed. The test set runs once, on the coverage builds, and every test of
that run counts on its own, with a skipped test counted as failed. A missing tool is a failure.
The last line is `N passed, N failed`. How the builds, the proofs and the mutants are run is
described in `doc/verification.rst` (Continuous integration).

`.ci/run` was timed on clean clones with an empty HOME on a machine with 24 GiB, on all eight
cores (commit `0623cab`) and on two (`taskset -c 6,7`, commit `4b86706`). Both runs ended with
`325 passed, 0 failed`: the four steps, the 197 tests of the coverage run, the 122 model tests at
`CFG_REDUCED`, the coverage verdict (97.9% of lines, 98.7% of branches, no cover point missed)
and the mutants (38 killed, 2 waived, M36 and M42 proved equivalent). The commits between the
two change only documents and the layout and gate-level scripts, which CI does not run. The
two-core run shared the machine with a timing run of the whole block (three cores for 8 minutes)
and took 3,896 s of CPU time. The eight-core run had the machine to itself. The earlier rows are
runs on older trees, kept for comparison. The two-core time is over the half hour that the
requirements set (Known issues).

| cores | tree | venv | lint | elab | formal | coverage | mutants (42) | whole run |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 8 | `0623cab` | 21 s | 15 s | 73 s | 138 s | 618 s (197 + 122 tests) | 123 s | 16 min 31 s |
| 2 | `4b86706` | 27 s | 15 s | 97 s | 260 s | 1,243 s (197 + 122 tests) | 439 s | 34 min 45 s |
| 8 | `d6561ac`, idle machine | 22 s | 13 s | 79 s | 247 s | 412 s (189 tests) | 143 s | 15 min 19 s |
| 2 | `795edd6`, loaded by other work | 25 s | 15 s | 77 s | 260 s | 1,146 s (189 tests) | 366 s | 31 min 32 s |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detection latency, last beat of a subcarrier to its output, `tready` high | constant, at most 48 cycles | 22 cycles on every output | `make test` (top-level tests) |
| precoding latency, layer beat to its last antenna beat, `tready` high | constant, at most 48 cycles | 22 cycles on every output | `make test` (top-level downlink tests) |
| detection and precoding latency at `CFG_REDUCED` | constant, at most 48 cycles | 20 and 21 cycles on every output | `make test` (`test_top_reduced_*`) |
| uplink weight latency, one group per 190 cycles | at most 2,000 cycles | 978 cycles worst at 273 PRBs, 978 cycles with downlink CE groups interleaved at the same total rate | `make test` (`full_carrier`, `spec_mixed_weight_latency_190`) |
| uplink weight latency with CE groups of both directions at twice that rate | none set | 1,443 cycles worst, with 36 of 69 downlink groups dropped as `NO_SLOT` | `make test` (`mixed_full_carrier`, `spec_mixed_weight_latency`) |
| missing-weights events when data follow DMRS by one symbol | none | none at 48 and 273 PRBs, also with downlink jobs interleaved | `make test` |
| full SRS symbol at 273 PRBs, 69 downlink groups | none dropped | none dropped, downlink weight latency at most 978 cycles, and 962 cycles with uplink CE groups interleaved | `make test` (`dl_full_carrier`, `spec_mixed_weight_latency_190`) |
| uplink groups within -40 dB of the float64 MMSE, 1,000 groups per class | at least 99% per class | Rayleigh 100.0%, line of sight 99.8%, Rayleigh with 20 dB spread 100.0%, line of sight with spread 99.8%, nearly colocated 99.3%, nearly colocated with spread 100.0% | `make accuracy` |
| downlink groups within -40 dB of the float64 RZF, 1,000 groups per class | at least 99% per class | Rayleigh 99.9%, line of sight 100.0%, Rayleigh with spread 99.8%, line of sight with spread 100.0%, nearly colocated 99.7%, nearly colocated with spread 99.9% | `make accuracy` |
| uplink groups within -40 dB, 10,000 groups per class | none set | line of sight with spread 99.97% (3 above), nearly colocated with spread 99.92% (8 above) | `make accuracy` |
| top-level spot check of the uplink error vector on RTL outputs | -40 dB | -67.6 to -67.0 dB on 8 groups | `make test` (`accuracy_spot`) |
| error vector of RTL outputs against the float64 references, nearly colocated and 20 dB spread groups | -40 dB | uplink -68.8 to -47.3 dB, downlink -69.4 to -54.6 dB, 16 groups each | `make test` (`test_top_accuracy_hard_classes`) |
| olm_inv occupancy and latency | 160 and 640 cycles | 139 and at most 572 cycles | `make test` (`test_inv_rate`) |
| olm_gram and olm_wform latency | 200 cycles each | 185 and 196 cycles | `make test` (unit tests) |
| setup slack of the whole block at 368.64 MHz, slow corner (`WC`), before placement | 0 or more | +639.8 ps (commit `b65585e`) | `make synth DESIGN_TOP=olm_top` |
| line and branch coverage of `rtl/`, test plan cover points | 90%, every point hit | 97.9% of lines, 98.7% of branches, 50 of 50 points | `make coverage` |

Worst groups, the error budget of each rounding stage and the rank-deficient class, which lies
outside the target, are listed in `doc/model.rst`. Timing results per unit are in
`doc/timing.rst`.

### Layout

A unit of 40,000 cells or fewer is laid out at full size (`make pnr PNR_TOP=<module>`), and a
larger one at `CFG_REDUCED`. Cells are those of the routed block, or of `make synth` where the
unit was not routed. Every figure and run is in `doc/timing.rst`.

| unit | size | cells | macros | `make pnr` | `make gate` |
| --- | --- | --- | --- | --- | --- |
| `olm_regs` | full | 10,308 | none | routed, 0 DRC, no negative slack (worst +37.2 ps, hold at `BC`) | every output known after reset; the 9 register tests that run pass (`make gate-regs`) |
| `olm_seq` | full | 14,865 | none | routed, 0 DRC, no negative setup, hold, recovery or removal slack at `WC` or `BC` (worst +30.6 ps, hold at `WC`) | every control output known after reset |
| `olm_hbuf` | reduced | 871 | 1 `fakeram7_64x256` | routed, 0 DRC, no negative slack (worst +22.3 ps, hold at `BC`) | every control output known after reset |
| `olm_wstore` (one bank) | full | 29,440 | 40 `fakeram7_256x256` | not finished: passes placement, clock tree synthesis and global routing with no overflow, stopped in detailed routing when memory ran out | not run |
| `olm_ingress` | reduced | 16,705 | none | routed, 0 DRC, no negative slack (worst +27.6 ps, hold at `BC`) | every control output known after reset |
| `olm_alloc` | reduced | 112,549 | none | not run, over 40,000 cells at either size | not run |
| `olm_gram`, `olm_inv`, `olm_wform`, `olm_ulapply`, `olm_dlapply` | reduced | 81,622 to 385,535 | up to 2 | not run, over 40,000 cells | not run |
| `olm_top` (synthesized netlist, `make synth`) | reduced | 1,064,779 | 6 `fakeram7_256x256`, 1 `fakeram7_64x256` | not run; setup +1,024.0 ps (`WC`), hold -1.9 ps (`BC`) before placement | every output known after reset; the mixed top-level test passes (`make gate-top`) |

## Known issues

None of the issues below corrupts data or stops the block: every one is an accuracy margin, a
figure that misses its target or a run that was not made. VERSION reads 1.0.0.

- Nearly colocated users have the least accuracy margin on the uplink: 99.3% of 1,000 groups
  within -40 dB (worst -29.4 dB), and the CI subset of 320 groups has three groups above
  -40 dB, the most it allows. What remains is the rounding of the 24-bit inversion, which the
  requirements fix. Rank-deficient groups reach 96.0% (uplink) and 94.0% (downlink).
- One rank-deficient downlink group of 1,000 (group 993, two users on one channel, 2 layers,
  22.8 dB) loses the weights of one antenna: all its weights round to zero (0.0 dB). The group
  exponent is bounded from `A^-1` alone, whose error along the users' common direction is larger
  than the precoder's column power there, so the weights keep about nine bits, and the antenna
  lies 2^-10.9 below the strongest one. A smaller margin (2^-8, 2^-9) and a float64 inverse in
  the bound were tried in the model and leave the group at 0.0 dB. The fix is an exponent taken
  from the formed precoder sums, which olm_wform cannot know before it rounds the first row.
- At the reset value of `PIVOT.THR` (2^16), 6.0% of line-of-sight groups and 3.7% of
  line-of-sight groups with spread are flagged, all with condition numbers of 500 or more. No
  Rayleigh group is flagged, and the flag does not change the weights.
- Full-size timing is known only before placement (`make synth`, `doc/timing.rst`). The whole
  block at `CFG_DEFAULT` (about 14.3 million cells, 107 `fakeram7_256x256` and 264
  `fakeregfile_32x46`) meets the clock with +639.8 ps at `WC` on commit `b65585e`, its worst
  path the scale multiply of `olm_dlapply`, and its hold slack is -2.3 ps at `BC` with ideal
  clocks at a macro's write data, a path that is left to hold repair after clock tree synthesis
  (`doc/timing.rst`, Hold). Three later RTL changes (a one-bit wider pivot threshold product in `olm_inv`,
  the events dropped by `olm_regs` in the completion cycle of a soft reset write, and H reads in
  `olm_wform_compute` that are constant at full size) were not synthesized at full size.
- Layout (`make pnr`, `doc/timing.rst`) has been run on small units only. `olm_seq` and
  `olm_regs` at full size and `olm_hbuf` and `olm_ingress` at `CFG_REDUCED` route with no DRC
  violation and no negative setup, hold, recovery or removal slack at `WC` or `BC`, on the
  RTL of `b65585e` with their ports timed from one of their registers. Their routed netlists leave
  reset with every control output known in Icarus (`make gate`), and the routed `olm_regs`
  passes 9 of the 10 register tests (`make gate-regs`, the tenth forces an RTL counter by name).
- `olm_hbuf` and `olm_ingress` together exceed 40,000 cells at full size, so both are laid out at
  `CFG_REDUCED`. The four full-size `olm_hbuf` runs did not finish: the last passed clock tree
  synthesis and global routing, and its detailed router needed about 14 GB.
- The `olm_wstore` layout is not finished. With the macro placer it failed in detailed
  placement, because a repeater over the packed macros had no row within reach. With its 40
  macros in eight columns it passes placement, clock tree synthesis (7,327 hold buffers) and
  global routing with no overflow, on 56,812 cells. Its detailed router held 10.3 GiB early in
  its first iteration and was stopped twice for lack of memory beside a synthesis of `olm_top`.
  Its DRC and timing after routing are unknown.
- No datapath unit, no `olm_alloc` and no `olm_top` has been laid out. At `CFG_REDUCED` the
  datapath units still synthesize to 81,622 (`olm_gram`) to 385,535 cells (`olm_wform`), and
  `olm_alloc` to 112,549 cells at either size, all over the 40,000 cells that a layout may have
  here.
- The synthesized netlist of `olm_top` at `CFG_REDUCED` passes the one top-level test run on it
  (`make gate-top`, `gate_mixed` in Icarus with every flop and macro starting at X, 29 minutes).
  It failed before at cycle 3,349 with an unknown `m_ul_layer` beat. The X came from the local H
  copy of `olm_wform_compute`, whose words past the last column pair are never written below 16
  layers but were read in the padding steps of every row. Their coefficient is zero, so the
  weights did not depend on them, but the cell models of the multipliers carry an unknown times
  zero as unknown. Those steps now read the word of the last column pair. Only this test has been
  run on the netlist. Three more reduced top-level tests (`smoke`, `dl_smoke`, `random_mixed`)
  pass in an RTL simulation in Icarus in which every register and RAM word starts at X. The reset
  check from X (`make gate`) passes on the same netlist with every output bit known.
- The register copies that keep small drivers away from the RAM macros rely on `(* keep *)`
  on each copy and on the register it copies, because Yosys otherwise merges them. This was seen
  and checked in `olm_gram`, `olm_inv_out`, `olm_wform` and `olm_wstore` only.
- The slot boundary events of olm_alloc (swap and carry) are raised in the boundary cycle, so
  they reach the status bits and counters of olm_regs combinationally from the slot compare of
  the ingress register. That path has been timed only before placement, in the reduced
  `olm_top` (`make synth`), where no path of the block has less than +1,024.0 ps at `WC`.
- The ports of a unit are timed from the clock at one of its own registers after clock tree
  synthesis, which stands for a neighbouring unit with a tree of the same depth. The boundary
  between two units has not been timed on a layout of both.
- `.ci/run` takes 34 min 45 s on two cores (commit `4b86706`), against about half an hour.
  Two rounds of cuts were made: ccache with one verilation thread, then sources named relative
  to the tree, grouped compiles, one job pool for the proofs and the mutants ordered by their
  test times (36 min 25 s before the second round, 31 min 32 s after it on 189 tests). The test
  set then grew by 8 top-level tests and the 122 model tests at `CFG_REDUCED`, and the run needs
  3,896 s of CPU time, so it cannot end under about 33 minutes on two cores. The C++ compile of
  the coverage models is the largest part (about 1,050 s of CPU time). On eight cores it takes
  16 min 31 s.
- Two mutants survive and are waived in `dv/mutants/table.tsv`, each a reset value of
  `olm_gram` (M02, M31). `formal/gram` in `make formal` proves that neither value is read before
  it is loaded after reset; eqy did not finish on them. M36 and M42 are proved equivalent by eqy
  in `make formal`.
- Mutant M36 was once reported as not run in CI. Its test failed before any check fired, while
  four mutants ran beside other work on the machine, and its log was not kept. The cause is not
  known. The four wform mutants M36, M39, M40 and M42 were run twice with the scripts of that
  time, two at a time on two cores (`taskset -c 0,1`), beside other work that kept the load
  average between 35 and 48 and left 12 GiB available. M36 survived both times, as its proof
  says it must, and the four mutants together never held more than 2.6 GiB. The Verilator fault
  described under Continuous integration could have stopped its build, but that was not shown
  for M36. A mutant that does not run now counts as a failure and keeps its log, whose tail is
  printed.
- The interface specification bounds the downlink publication (2,000 cycles) only at the
  sustained CE rate. The test plan's chained upper bound for faster bursts is a testbench
  assumption. Its lower bound on a downlink job's retirement is the sequencer document's.
