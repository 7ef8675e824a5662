# Olinda-MIMO

Olinda-MIMO is a 64-antenna, 16-layer massive-MIMO uplink MMSE detector and downlink regularized
zero-forcing precoder for one 100 MHz NR carrier at 30 kHz subcarrier spacing (273 PRBs), written
in SystemVerilog for one clock at 368.64 MHz in ASAP7. It recomputes the weights of every 4-PRB
group within each DMRS or SRS symbol, and detects or precodes every subcarrier with a constant
latency. It runs a TDD frame, and switches each group's downlink precoder from one SRS to the next
at an exact symbol. This is release 1.1.0, which the `VERSION` register reads as 0x00010100.

```
 s_ul_ant ──┐                                                      ┌─ olm_ulapply ─ FIFO ─ m_ul_layer
 s_ce ──────┼─ olm_ingress ─ olm_hbuf ─ olm_gram ─ olm_inv ─ olm_wform ─ olm_wstore ┤   (uplink bank)
 s_dl_layer ┘       │             \______________ olm_seq ______________/ olm_wstore_dl ┴─ olm_dlapply ─ FIFO ─ m_dl_ant
 APB ─ olm_regs ─ olm_alloc                                                (downlink bank)
```

## Release 1.1

Release 1.1 adds SRS-driven downlink weight refresh within a slot, which also lets the block run a
TDD frame:

- Slot boundaries come from the first beat of a newer slot on either data stream, so the block
  runs downlink-only slots and downlink-only operation after a reset.
- olm_alloc keeps the tables of the three newest slots and the shadow as banks in register files,
  renamed at the boundary, with one replica per reader. A stream or CE group may run up to two
  slots behind the newest slot. It is 7,623 cells instead of 112,549 (`make synth`).
- Downlink versions are tagged with the slot and symbol of their SRS and switch at an exact symbol,
  `DL_SWITCH` (1 to 14, reset 4) symbols after the SRS. A newer SRS counted before an older one's
  activation cancels it, in the order of the beats at the ports and never by commit time.
- The downlink bank (`olm_wstore_dl`, 144 slots) keeps a current and a pending version of every
  group, and a commit never waits for the precoder.
- olm_dlapply delays every layer beat by 24 cycles and fetches a group's weights after its first
  beat, so the first group after a gap in the stream gets the right version. The precoding latency
  is 46 cycles (45 at `CFG_REDUCED`).
- New registers `DL_SWITCH`, `DL_PROMOTE_CNT` and `DL_CANCEL_CNT`. A window transfer during the
  shadow copy after a swap has wait states.

## Changes on main since release 1.1

These change no port, register or cycle of the block, and `VERSION` still reads 1.1.0.

- The mutant proofs are sound. eqy's `sat` strategy was found to pass pairs of designs that
  differ (a register loading `a + b` against one loading `a + ~b`), so every partition of a
  mutant proof now goes to sby, and `make formal` fails unless the same configuration still finds
  the difference in such a pair (`formal/eqy_check`). M36 and M42 are proved again this way.
  M47 and M49, reset values of olm_alloc that no port shows, are proved at the ports of olm_alloc
  with sections of their own (`formal/eqy`), and so is M02 at the ports of olm_gram, which leaves
  one waived mutant. A mutant whose line is gone now fails the run.
- Four modules were split out, with the unit's tests and formal proofs passing:
  `olm_seq_dispatch` (the sequencer's lanes and command registers), `olm_wstore_port` (the sliced
  RAM port of both weight banks), `olm_wstore_dl_switch` (the downlink bank's switch table) and
  `olm_apply_scale_lane` (one lane of the scale stage, which can be hardened alone). eqy with
  every partition given to sby proves the scale lane at the uplink and downlink parameters of both
  configurations, the sequencer split at both configurations and the uplink bank's split at
  `CFG_REDUCED` equivalent to the code they replace. The downlink bank's split is not proved
  (Known issues).
- 20 top-level probes of the TDD frame and the downlink switch at `CFG_REDUCED`
  (`dv/tests/top/test_top_tdd_probe.py`), written from the specification alone. All pass.
- 12 top-level probes of other rules of the interface specification at `CFG_REDUCED`
  (`dv/tests/top/test_top_spec_probe.py`), also written from the specification alone: partial
  last groups and 273 PRBs at one beat per cycle, the output FIFOs near their limit, version
  expiry, a publication landing within an occurrence, soft reset with held and running jobs,
  users 20 dB apart, `tlast` on the first half, register access during traffic, the allocation
  fields of a late CE and an earlier CE published after a later one. All pass.
- The reference model counts job retirements, publication discards and CE drop reports at the
  cycles they happen, so that jobs lost in a soft reset no longer count as retired. The same
  fault was also in `PIVOT_CNT`, `TIMEOUT_CNT` (whose check always expected 0) and the CE drop
  counts. The register check expects `IRQ_PENDING` from the whole expected `STATUS`.
- The top-level tests declare their build with a `build` marker, by which CI orders them, and the
  TDD tests share their set-up.
- The layout summary fails a run with a port that lacks a minimum or a maximum delay, with
  recovery or removal untimed in a block with asynchronous pins, with a step that was killed or
  whose log is missing, and with a slack printed as -0.0.
- The reference model merges equal downlink version states, which grew twofold with every SRS
  group that might still be dropped.
- CI hands out every simulation test on its own (`--dist loadgroup`), makes only the ports of the
  top-level testbenches public in Verilator, and lets the eqy proofs take their jobs from the
  jobserver of `make formal`.
- `olm_alloc` is laid out at full size, `olm_inv_lane` and the uplink `olm_apply_tree` of
  `CFG_REDUCED` as hardened blocks, the gate-level runner writes its macro models from the macros' Liberty pins, so that
  netlists with register files compile, and the reduced `olm_top` netlist of release 1.1 passes
  a gate-level TDD test (Layout, Known issues).
- The full-size `olm_top` is synthesized and timed on the RTL of main (+895.4 ps at `WC` before
  placement), the downlink `olm_apply_scale_lane` is a hardened block, and `olm_inv_out` and
  `olm_inv_pivot` are laid out alone at `CFG_REDUCED` (Layout, Known issues).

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
- Two versioned weight banks with publication in one cycle. The uplink bank (75 slots for 69
  groups) holds a publication until the reader of the old version has passed. The downlink bank
  (144 slots) keeps a current and a pending version of every group, tagged with its SRS slot and
  symbol, and promotes the pending one at its activation symbol.
- Detection array and precoding array, each of 512 three-multiplier complex products with
  pipelined adder trees, rounding, saturation and saturation counters, and 512-entry elastic
  output FIFOs in SRAM with drop capture.
- Allocation tables of the three newest slots and a shadow, swapped or carried at the slot
  boundary that either data stream causes.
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
| job slots, uplink and downlink weight-store slots, output FIFO depth | 16, 75, 144, 512 | 16, 75, 144, 512 |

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
| `make test` | unit testbenches, the reference model's own tests and accuracy subsets, and the top-level tests with one full-carrier sequence, then the model's tests that read the configuration again at `CFG_REDUCED` |
| `make release-tests` | the other top-level tests at 273 PRBs and `CFG_DEFAULT` (full-carrier slots, the mixed weight latency runs, the TDD frame and the partial last group), run at every release (outside CI) |
| `make model-reduced` | the reference model's own tests at `CFG_REDUCED` alone |
| `make elab` | Yosys elaboration of the whole block, failing on latches, loops, undriven or multiply driven nets |
| `make formal` | the SymbiYosys proofs, and eqy on every mutant that the table gives as equivalent |
| `make coverage` | the tests of `make test` on builds with line and user coverage, then the line and branch coverage of the RTL and the test plan's cover points |
| `make mutants` | the one-line RTL mutants of `dv/mutants/table.tsv` against their tests |
| `make accuracy` | the accuracy measurement on 1,000 groups per class, both directions (outside CI) |
| `make synth DESIGN_TOP=<module>` | hierarchical synthesis and slow-corner timing of one module in the OpenROAD flow (outside CI) |
| `make pnr PNR_TOP=<module>` | the OpenROAD flow to the end on one unit, with a layout report (outside CI) |
| `make gate`, `make gate-regs` | reset from X on a routed netlist in Icarus with every reset input released, and the register tests on the routed `olm_regs` (outside CI) |

### Continuous integration

`.ci/run` installs what it uses, runs the targets of the test command in order and counts each
target as passed or failed. The test set runs once, on the coverage builds, and every test of
that run counts on its own, with a skipped test counted as failed. A missing tool is a failure.
The last line is `N passed, N failed`. How the builds, the proofs and the mutants are run is
described in `doc/verification.rst` (Continuous integration).

The tree of this README's RTL and tests (commit `1e3a793`) passed `.ci/run` on a clean clone
with an empty HOME, on eight cores of a machine that ran nothing else of weight: `478 passed, 0
failed` in 27 min 0 s. Formal took 389 s with every eqy proof given to sby (M02, M36, M42, M47
and M49 proved equivalent, and the configuration check failing its known pair with every
strategy a row adds, as it must), coverage 901 s (297 tests on the coverage builds, then 175
model tests at `CFG_REDUCED`, 98.1% of lines, 98.9% of branches, 60 of 60 cover points) and
mutants 165 s (48 killed, 1 waived, 5 proved equivalent, of 54). The commits after it change
only the README, `doc/timing.rst` and `doc/wform.rst`. A two-core run of the README's tree
(`taskset -c 6,7 .ci/run`, commit `ca6d057`, same RTL and tests) had not finished at hand-over:
lint, elab and formal (1,232 s) passed and coverage (1,746 s, 297 and 175 tests, 98.1% of lines,
98.9% of branches, 60 of 60 cover points) passed, and the mutants had run for over 7 minutes,
which puts the whole run past 60 minutes.

Release 1.1 (commit `ccc1653`) passed `.ci/run` in 3,983 s (66 min) on the eight cores of the
machine it was submitted from. That run's step times and coverage figures were not reported back.
A run of the same tests on a clean clone of an earlier tree (commit `4d2095a`) had not finished at
hand-over: lint, elab and formal passed, formal in 1,151 s, most of it the eqy proofs of M47 and
M49 at one job each.

After release 1.1 the test set runs under `--dist loadgroup`, the top-level testbenches make only
their ports public, and the eqy partitions take their jobs from the jobserver of `make formal`
(`doc/verification.rst`, Continuous integration). On a clean clone of those changes alone (commit
`f80c169`, before the mutant proofs were made sound), on eight cores of a machine loaded by
synthesis and layout runs (load average 9 to 37), `.ci/run` ended with `410 passed, 0 failed` in
5,430 s: formal 2,057 s, coverage 2,416 s (247 tests, then 157 model tests at `CFG_REDUCED`,
98.1% of lines, 98.9% of branches, 60 of 60 cover points) and mutants 718 s (48 killed, 2 waived,
4 proved equivalent, of 54). Run alone on two cores, the coverage build of `test_top_tdd_frame`
took 152 s of simulation with only the ports public against 542 s before.

Release 1.0 was timed on clean clones with an empty HOME on a machine with 24 GiB, on all eight
cores (commit `0623cab`) and on two (`taskset -c 6,7`, commit `4b86706`). Both runs ended with
`325 passed, 0 failed`: the four steps, the 197 tests of the coverage run, the 122 model tests at
`CFG_REDUCED`, the coverage verdict (97.9% of lines, 98.7% of branches, no cover point missed)
and the mutants (38 killed, 2 waived, M36 and M42 proved equivalent). The commits between the
two change only documents and the layout and gate-level scripts, which CI does not run. The
two-core run shared the machine with a timing run of the whole block (three cores for 8 minutes)
and took 3,896 s of CPU time. The eight-core run had the machine to itself. The earlier rows are
runs on older trees, kept for comparison. The two-core time is over the half hour that the
requirements set (Known issues).

| cores | tree | venv | lint | elab | formal | coverage | mutants (rows) | whole run |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| 8 | `1e3a793` | 37 s | 19 s | 103 s | 389 s | 901 s (297 + 175 tests) | 165 s (54) | 27 min 0 s |
| 2 | `ca6d057` | 31 s | 19 s | 105 s | 1,232 s | 1,746 s (297 + 175 tests) | not finished at hand-over | over 60 min |
| 8 | `4defed2`, loaded by synthesis and layouts | 52 s | 20 s | 129 s | 892 s | 1,059 s (269 + 159 tests) | 279 s (54) | 40 min 38 s |
| 8 | `f80c169`, loaded (load average 9 to 37) | 45 s | 25 s | 161 s | 2,057 s | 2,416 s (247 + 157 tests) | 718 s (54) | 90 min 30 s |
| 8 | `ccc1653`, release 1.1, on the submitting machine | not reported | not reported | not reported | not reported | not reported | not reported | 66 min 23 s |
| 8 | `4d2095a`, release 1.1 | 45 s | 21 s | 120 s | 1,151 s | not finished (242 of 247 passed after 26 min) | not reached | not finished |
| 8 | `0623cab` | 21 s | 15 s | 73 s | 138 s | 618 s (197 + 122 tests) | 123 s | 16 min 31 s |
| 2 | `4b86706` | 27 s | 15 s | 97 s | 260 s | 1,243 s (197 + 122 tests) | 439 s | 34 min 45 s |
| 8 | `d6561ac`, idle machine | 22 s | 13 s | 79 s | 247 s | 412 s (189 tests) | 143 s | 15 min 19 s |
| 2 | `795edd6`, loaded by other work | 25 s | 15 s | 77 s | 260 s | 1,146 s (189 tests) | 366 s | 31 min 32 s |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detection latency, last beat of a subcarrier to its output, `tready` high | constant, at most 48 cycles | 22 cycles on every output | `make test` (top-level tests) |
| precoding latency, layer beat to its last antenna beat, `tready` high | constant, at most 48 cycles | 46 cycles on every output, of which 24 are the input delay | `make test` (top-level downlink and TDD tests) |
| detection and precoding latency at `CFG_REDUCED` | constant, at most 48 cycles | 20 and 45 cycles on every output | `make test` (`test_top_reduced_*`, `test_top_tdd_*_reduced`) |
| uplink weight latency, one group per 190 cycles | at most 2,000 cycles | 978 cycles worst at 273 PRBs, 978 cycles with downlink CE groups interleaved at the same total rate | `make release-tests` (`full_carrier`, `spec_mixed_weight_latency_190`) |
| uplink weight latency with CE groups of both directions at twice that rate | none set | 1,443 cycles worst, with 36 of 69 downlink groups dropped as `NO_SLOT` | `make test` (`mixed_full_carrier`), `make release-tests` (`spec_mixed_weight_latency`) |
| missing-weights events when data follow DMRS by one symbol | none | none at 48 and 273 PRBs, also with downlink jobs interleaved | `make test` |
| full SRS symbol at 273 PRBs, 69 downlink groups | none dropped | none dropped, downlink weight latency at most 978 cycles, and 962 cycles with uplink CE groups interleaved | `make release-tests` (`dl_full_carrier`, `spec_mixed_weight_latency_190`) |
| full SRS symbol at 273 PRBs, one group per 190 cycles, `DL_INFLIGHT` at its reset value, each group used at its activation | every group committed within 2,000 cycles, none dropped | none dropped, `WLAT_DL_MAX` 978 cycles, no downlink missing event | `make release-tests` (`tdd_srs_symbol_273`) |
| downlink missing events where the data of a group's activation symbol come 2,000 cycles or more after its last SRS CE beat | none | none in DDDSU frames (3 frames at 14 PRBs and one at 273 PRBs), after the guard and uplink slots of each frame, within a slot and across slots | `make test` (`tdd_frame`, `tdd_gap_switch`, `tdd_switch_in_slot_*`), `make release-tests` (`tdd_frame_273`) |
| version of every downlink output beat | the switch rule | bit for bit against the model in every top-level test, at both configurations | `make test` |
| cells of `olm_alloc` (three slot tables and the shadow) | under 40,000 | 7,623 and 24 `fakeregfile_128x64` (release 1.0: 112,549) | `make synth DESIGN_TOP=olm_alloc` |
| uplink groups within -40 dB of the float64 MMSE, 1,000 groups per class | at least 99% per class | Rayleigh 100.0%, line of sight 99.8%, Rayleigh with 20 dB spread 100.0%, line of sight with spread 99.8%, nearly colocated 99.3%, nearly colocated with spread 100.0% | `make accuracy` |
| downlink groups within -40 dB of the float64 RZF, 1,000 groups per class | at least 99% per class | Rayleigh 99.9%, line of sight 100.0%, Rayleigh with spread 99.8%, line of sight with spread 100.0%, nearly colocated 99.7%, nearly colocated with spread 99.9% | `make accuracy` |
| uplink groups within -40 dB, 10,000 groups per class | none set | line of sight with spread 99.97% (3 above), nearly colocated with spread 99.92% (8 above) | `make accuracy` |
| top-level spot check of the uplink error vector on RTL outputs | -40 dB | -67.6 to -67.0 dB on 8 groups | `make test` (`accuracy_spot`) |
| error vector of RTL outputs against the float64 references, nearly colocated and 20 dB spread groups | -40 dB | uplink -68.8 to -47.3 dB, downlink -69.4 to -54.6 dB, 16 groups each | `make test` (`test_top_accuracy_hard_classes`) |
| olm_inv occupancy and latency | 160 and 640 cycles | 139 and at most 572 cycles | `make test` (`test_inv_rate`) |
| olm_gram and olm_wform latency | 200 cycles each | 185 and 196 cycles | `make test` (unit tests) |
| setup slack of the units changed in release 1.1, before placement | 0 or more | `olm_alloc` +799 ps, `olm_wstore_dl` +1,389.9 ps, `olm_dlapply` +663.7 ps | `make synth DESIGN_TOP=<module>` |
| setup slack of the whole block at 368.64 MHz, slow corner (`WC`), before placement | 0 or more | +895.4 ps on the RTL of commit `0a288fa` (release 1.1 with four modules split out, equivalent); hold -2.3 ps at `BC` at a macro's write data with ideal clocks (Known issues) | `make synth DESIGN_TOP=olm_top` |
| line and branch coverage of `rtl/`, test plan cover points | 90%, every point hit | 98.1% of lines, 98.9% of branches, 60 of 60 points (release 1.0: 97.9%, 98.7%, 50 of 50) | `make coverage` |

Worst groups, the error budget of each rounding stage and the rank-deficient class, which lies
outside the target, are listed in `doc/model.rst`. Timing results per unit are in
`doc/timing.rst`.

### Layout

A unit of 40,000 cells or fewer is laid out at full size (`make pnr PNR_TOP=<module>`), and a
larger one at `CFG_REDUCED`. Cells are those of the routed block, or of synthesis where the
unit was not routed. Every figure and run is in `doc/timing.rst`.

| unit | size | cells | macros | `make pnr` | `make gate` |
| --- | --- | --- | --- | --- | --- |
| `olm_regs` (release 1.1) | full | 11,036 | none | routed, 0 DRC, no negative setup, hold, recovery or removal slack at `WC` or `BC` (worst +37.3 ps, hold at `BC`) | every output known after reset; the 13 register tests that run pass (`make gate-regs`) |
| `olm_seq` | full | 14,865 | none | routed, 0 DRC, no negative setup, hold, recovery or removal slack at `WC` or `BC` (worst +30.6 ps, hold at `WC`) | every control output known after reset |
| `olm_hbuf` | reduced | 871 | 1 `fakeram7_64x256` | routed, 0 DRC, no negative slack (worst +22.3 ps, hold at `BC`) | every control output known after reset |
| `olm_ingress` | reduced | 16,705 | none | routed, 0 DRC, no negative slack (worst +27.6 ps, hold at `BC`) | every control output known after reset |
| `olm_wstore` (uplink bank) | reduced | 14,183 | 1 `fakeram7_256x256` | routed, 0 DRC, no negative setup, hold, recovery or removal slack (worst +22.8 ps, hold at `BC`) | every control output known after reset |
| `olm_wstore` (uplink bank) | full | 29,440 | 40 `fakeram7_256x256` | not finished: passes placement, clock tree synthesis and global routing with no overflow, stopped in detailed routing when memory ran out (release 1.0) | not run |
| `olm_cmul3` (hardened block, 16 x 16 bits) | full | 7,241 | none | routed, 0 DRC, no negative slack (worst +50.0 ps, hold at `BC`); abstract (LEF, Liberty at `WC` and `BC`) written; laid out again on the release 1.1 RTL with the same figures | no reset or control output; checked inside its parents |
| `olm_inv_lane` (hardened block) | full | 23,465 | none | routed on the second attempt, 0 DRC, no negative slack (worst +23.9 ps, hold at `BC`); abstract written | no reset or control output; checked inside its parent |
| `olm_apply_tree` (hardened block, 4 products of 33 bits, the uplink tree at `CFG_REDUCED`) | full | 780 | none | routed, 0 DRC, no negative slack (worst +71.7 ps, hold at `BC`); abstract written, not yet named as a block of `olm_ulapply` | no reset or control output |
| `olm_gram` | reduced | 24,228 at synthesis | 8 `olm_cmul3` blocks | not finished: passes global routing (setup +1,031.7 ps `WC`, hold +17.0 ps `BC`), detailed routing stopped after its first iteration with 6,197 violations at 12.0 GiB | synthesized netlist: every control output known after reset |
| `olm_alloc` (release 1.1) | full | 7,844 | 24 `fakeregfile_128x64` | routed on a third start, 0 DRC, no negative setup, hold, recovery or removal slack at `WC` or `BC` (worst +4.8 ps, hold at `BC`) | every control output known after reset (`make gate`, with the macro models written from the Liberty pins) |
| `olm_wstore_dl` | reduced | 60,746 at synthesis | 2 `fakeram7_256x256` | stopped by hand in the floorplan step, over 40,000 cells at either size; its switch table is now a module of its own (`olm_wstore_dl_switch`), not laid out alone | not run |
| `olm_ulapply` | reduced | 38,076 at synthesis (second attempt) | 8 `olm_cmul3` blocks, 2 `fakeram7_256x256` | not finished after two attempts: the first stopped in clock tree synthesis (setup +777.3 ps at `WC` after placement); the second passed clock tree synthesis and global routing with no overflow (setup +683.2 ps `WC`, hold +10.2 ps `BC` after global routing), and its detailed router was stopped twice in the first iteration for lack of memory (15.8 GiB at 40%) | not run on a routed netlist; the synthesized netlist has every control output known after reset |
| `olm_apply_scale_lane` (hardened block, `IN_W` 37, a lane of `olm_dlapply`) | full | 10,800 | none | routed, 0 DRC, no negative slack (worst +42.4 ps, hold at `WC`); abstract written, not yet named as a block of `olm_dlapply` | no reset or control output |
| `olm_inv_out` (submodule of `olm_inv`) | reduced | 19,383 | none | routed, 0 DRC, no negative setup, hold, recovery or removal slack at `WC` or `BC` (worst +29.6 ps, hold at `BC`) | every control output known after reset |
| `olm_inv_pivot` (submodule of `olm_inv`) | reduced | 13,635 | none | routed, 0 DRC, no negative setup, hold, recovery or removal slack at `WC` or `BC` (worst +25.2 ps, hold at `BC`) | every control output known after reset |
| `olm_wstore_dl_switch` (submodule of `olm_wstore_dl`) | full, the same netlist as reduced | 58,352 at synthesis | none | not run, over 40,000 cells at either size | synthesized netlist: every output known after reset |
| `olm_inv`, `olm_dlapply`, `olm_wform` | reduced | 98,488, 55,706 and 172,205 with their blocks | blocks | not run, still over 40,000 cells; `olm_inv_dp` is 77,613 cells with its lanes as blocks | not run |
| `olm_top` (synthesized netlist, `make synth`, commit `0a288fa`) | full | about 14.3 million | 147 `fakeram7_256x256`, 277 `fakeregfile_32x46`, 24 `fakeregfile_128x64` | not run; setup +895.4 ps (`WC`), hold -2.3 ps (`BC`) before placement | not run |
| `olm_top` (synthesized netlist, `make synth`, release 1.0) | reduced | 1,064,779 | 6 `fakeram7_256x256`, 1 `fakeram7_64x256` | not run; setup +1,024.0 ps (`WC`), hold -1.9 ps (`BC`) before placement | every output known after reset; the mixed top-level test passes (`make gate-top`) |
| `olm_top` (synthesized netlist, `make synth`, release 1.1) | reduced | 1,010,924 | 7 `fakeram7_256x256`, 1 `fakeram7_64x256`, 24 `fakeregfile_128x64` | not run; setup +1,072.3 ps (`WC`), hold -1.9 ps (`BC`) before placement | the TDD test `gate_tdd` passes bit for bit against the model (47 min in Icarus); `gate_mixed` not run on this netlist |

The layouts of `olm_regs`, `olm_alloc`, `olm_cmul3` (again), `olm_inv_lane`, `olm_apply_tree`
and `olm_ulapply`, the synthesis of `olm_wstore_dl` and the release 1.1 netlist of the reduced
`olm_top` read the RTL of release 1.1, and the rows of the second `olm_ulapply` attempt, the
scale lane, `olm_inv_out`, `olm_inv_pivot`, the switch table and the full-size `olm_top` read
the RTL of commit `0a288fa`, which is that of main. The other rows read earlier RTL, and
`doc/timing.rst` gives the commit of each run. Release 1.1 changed `olm_seq`, `olm_ingress`, the uplink
`olm_wstore` and `olm_dlapply` after those runs, and their rows were not made again. The modules
split out after release 1.1 are proved equivalent to the code they replace, except in the
downlink bank and the full-size uplink bank (Known issues).

## Known issues

None of the issues below corrupts data or stops the block: every one is an accuracy margin, a
figure that misses its target or a run that was not made. VERSION reads 1.1.0.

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
  block at `CFG_DEFAULT` on the RTL of main (commit `0a288fa`: about 14.3 million cells, 147
  `fakeram7_256x256`, 277 `fakeregfile_32x46` and 24 `fakeregfile_128x64`) meets the clock with
  +895.4 ps at `WC`, its worst path in the exponent bound of `olm_wform`, and its hold slack is
  -2.3 ps at `BC` with ideal clocks at a macro's write data, a path that is left to hold repair
  after clock tree synthesis (`doc/timing.rst`, Hold). The run (`make synth DESIGN_TOP=olm_top
  NUM_CORES=3`) took 2 h 55 min in Yosys at 6.0 GB and about 9 minutes of timing, whose peak
  memory was not measured. An earlier run on the RTL of release 1.1 (commit `cd188fb`) was
  stopped unfinished after 4 h 28 min, before the scale stage was one module per lane.
- Layout (`make pnr`, `doc/timing.rst`) has been finished on small units only. `olm_seq` at
  full size and `olm_hbuf` and `olm_ingress` at `CFG_REDUCED` route with no DRC violation and no
  negative setup, hold, recovery or removal slack at `WC` or `BC`, on the RTL of `b65585e`, and
  so do `olm_regs` at full size on the RTL of release 1.1, the uplink bank at `CFG_REDUCED` and
  the hardened `olm_cmul3`, each with its ports timed from one of its registers. Their routed
  netlists leave reset with every control output known in Icarus (`make gate`), and the routed
  `olm_regs` passes 13 of the 14 register tests (`make gate-regs`, the fourteenth forces an RTL
  counter by name).
- `olm_hbuf` and `olm_ingress` together exceed 40,000 cells at full size, so both are laid out at
  `CFG_REDUCED`. The four full-size `olm_hbuf` runs did not finish: the last passed clock tree
  synthesis and global routing, and its detailed router needed about 14 GB.
- The full-size uplink bank (`olm_wstore`) layout is not finished. With its 40 macros in eight
  columns it passes placement, clock tree synthesis (7,327 hold buffers) and global routing with
  no overflow, on 56,812 cells. Its detailed router needs over 10 GiB and was stopped twice for
  lack of memory in release 1.0. It could not have the machine to itself in release 1.1 or
  after it, beside the full-size synthesis, so the bank is laid out at `CFG_REDUCED` instead,
  where it routes clean.
- Layout one level down has reached four hardened blocks and two submodules of `olm_inv`, and no
  datapath unit. `olm_cmul3`, `olm_inv_lane` (on its second attempt), the uplink
  `olm_apply_tree` of `CFG_REDUCED` and the downlink `olm_apply_scale_lane` route with no DRC
  violation and no negative slack at `WC` or `BC`, and their abstracts stand as macros for their
  parents. `olm_inv_out` and `olm_inv_pivot` at `CFG_REDUCED` route clean too. The tightest is the
  hold slack of `olm_inv_lane`, +23.9 ps at `BC`. These misses stand after two attempts or for
  lack of memory on this machine (24 GB):
  - The reduced `olm_ulapply` (38,076 cells with 8 `olm_cmul3` blocks) has no routed netlist
    after two attempts. The second passed clock tree synthesis and global routing with no
    overflow and no negative slack (setup +683.2 ps at `WC`, hold +10.2 ps at `BC` after global
    routing), and its detailed router reached 15.8 GiB at 40% of its first iteration, with 1,454
    violations, before the memory watchdog stopped it. It resumes from global routing with the
    same command once about 17 GB are free.
  - The reduced `olm_gram` (24,228 cells with its blocks) passes global routing, and its detailed
    router ended its first iteration with 6,197 violations at 12.0 GiB and was stopped, in
    release 1.1. It was not started again.
  - `olm_inv`, `olm_dlapply` and `olm_wform` stay over 40,000 cells at `CFG_REDUCED` with their
    blocks as macros. `olm_inv_dp` is still 77,613 cells with its four lanes as blocks and would
    need its `olm_inv_coef` and `olm_inv_pivot` instances hardened too (29,023 cells left).
    `olm_dlapply` does not yet place the scale lane block, and `olm_wform_compute` and the
    32 x 16-bit `olm_cmul3` of `olm_wform` were not laid out.
  - `olm_wstore_dl_switch`, the switch table of `olm_wstore_dl`, is 58,352 cells at either size,
    because the carrier's 69 groups and 144 slots size it and `CFG_REDUCED` keeps both, so it
    cannot be laid out under 40,000 cells without splitting the RTL.
  - The full-size `olm_apply_tree` variants, the uplink scale lane (`IN_W` 39) and the reduced
    lane widths have no layout.
  - The layouts of `olm_cmul3`, `olm_inv_lane`, `olm_apply_tree` and `olm_alloc` ended before the
    layout report counted port delays. Their final report step was run again on copies of their
    work folders, through the flow's `run` target with the flow's final report script and
    `syn/layout_report.tcl`, outside any make target of the project, and the summary passes each
    with every port given both delays and the same figures.
  No datapath unit and no `olm_top` has a finished layout.
- The `olm_alloc` layout of release 1.1 routes clean only on its third start in this work. The
  release 1.1 attempt and the first two starts here were stopped early in the second detailed
  routing iteration at 6.1 to 6.5 GiB when the machine's memory ran short beside other layout
  runs and a full-size synthesis. The third resumed from the same global routing result with
  nothing changed but the thread count (6 instead of 3) and finished with 0 DRC, but its hold
  slack at `BC` is only +4.8 ps. `scripts/gate_sim.py` now writes every macro model from the
  macro's Liberty pins, because the platform's models of the register files do not compile.
- `olm_wstore_dl` is 95,691 cells at full size and 60,746 at `CFG_REDUCED`, most of them its
  switch table of 69 groups, and has not been laid out.
- The synthesized netlist of `olm_top` at `CFG_REDUCED` of release 1.0 passes the one top-level
  test run on it (`make gate-top`, `gate_mixed` in Icarus with every flop and macro starting at X,
  29 minutes), and the netlist of release 1.1 passes `gate_tdd`, an S, U and D slot with the
  downlink refresh at symbol 3 of the D slot (47 minutes). `gate_mixed` was not run on the
  release 1.1 netlist, because `make gate-top` runs both tests in one simulation of about an hour
  whose Icarus compile needs about 10 GB.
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
  `olm_top` of release 1.0 (`make synth`), where no path of the block has less than +1,024.0 ps
  at `WC`. In release 1.1 the swap also holds a window transfer of olm_regs in its wait state,
  a second combinational path from the slot compare, into the APB ready and the window read; it
  has not been timed across the two units.
- The ports of a unit are timed from the clock at one of its own registers after clock tree
  synthesis, which stands for a neighbouring unit with a tree of the same depth. The boundary
  between two units has not been timed on a layout of both.
- `.ci/run` meets the half hour on eight cores (27 min 0 s on an otherwise idle machine) and
  misses it on two: a two-core run (`taskset -c 6,7`) took 52 min to the end of coverage, formal
  1,232 s and coverage 1,746 s, and its mutants had not finished at hand-over. Release 1.1 passed
  in 66 min and the tree of `4defed2` in 40 min 38 s, both on eight loaded cores.
- One mutant survives and is waived in `dv/mutants/table.tsv`, M31, the reset value of
  `half_dir` in `olm_gram`. A port of olm_gram shows it when the H buffer answers without a
  request, which olm_hbuf never does, so eqy cannot prove it at the unit's ports. `formal/gram` in
  `make formal` proves that the value is not read before it is loaded while the H buffer answers
  only requests. M02, the other reset value of olm_gram that was waived, is proved at the ports of
  olm_gram with sections of its own (`doc/verification.rst`, Continuous integration).
- Until the mutant proofs gave every partition to sby, M36, M42, M47 and M49 counted as proved
  equivalent by a configuration whose `sat` strategy passes designs that differ, so those rows
  were not proved in releases 1.0 and 1.1. M36 and M42 are now proved by sby alone. M47 and M49
  failed there, because eqy compared the mutated register in reset, and are proved at the ports of
  olm_alloc with the sections in `formal/eqy`, which cut the unchanged readers and window RAM
  out as black boxes (about 520 partitions each instead of 3,240).
- The split of `olm_wstore_dl_switch` and `olm_wstore_port` out of the downlink bank is not proved
  equivalent to the code it replaces, and the split of `olm_wstore_port` out of the uplink bank is
  proved at `CFG_REDUCED` only. The four splits after release 1.1 were first claimed equivalent
  while the eqy configuration of the mutant proofs tried yosys `sat` on each partition, which
  passes designs that differ. With every partition given to sby (`formal/eqy_refactor.py`), the
  downlink bank at `CFG_REDUCED`, with its RAM cut out, failed 18 partitions at nets with two
  names, and with those names left out of the match it was stopped after 44 minutes with 1,742 of
  2,099 partitions proved and none failed. The full-size banks were not run
  (`doc/verification.rst`, Refactors proved by eqy). The scale lane and the sequencer split are
  proved at both configurations.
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
- Whether a downlink version is loaded is decided by the specification only from 2,000 cycles
  after its last CE beat. Nearer than that, the scoreboard accepts the occurrence as loaded or
  missing, so a design that commits late but within 2,000 cycles passes. The model also takes
  its own bounds for the commit after a released uplink hold (64 cycles) and for CE groups faster
  than one per 190 cycles (`doc/verification.rst`, open points).
- A planted fault in a copy of the tree (a pending downlink version promoted one symbol after its
  activation, a deliberate test bug) fails all six TDD switch tests at `CFG_REDUCED`. No other
  fault was planted against the top-level TDD tests; the new mutant rows run the unit tests.
- Once, a Verilator build of `olm_top` made by hand in a new build folder stopped with "double
  free or corruption" before its test started, while a build of the same sources in another
  folder ran. The cause was not found.
- The reference model keeps every pair of possible current and pending downlink versions of a
  group. Merging equal pairs keeps the list polynomial, but under a sustained overload of one
  group, where many SRS groups may each still be dropped as `NO_SLOT`, it still reaches about a
  thousand states (1,015 in a model test of 120 such groups). A replay of CE groups a few cycles
  apart used 19.6 GB before the merge.
- The specification promotes a pending downlink version at every occurrence of its group. A
  group that occurs twice in one symbol (a jump back in the subcarrier index) with an SRS counted
  between the two occurrences would use two versions in one symbol, which the rule that a switch
  is exact to the symbol does not allow for. No test drives it, and the specification does not
  say which version wins. Changing `DL_SWITCH` while a version is pending is not specified either.
- The top-level TDD probes run at `CFG_REDUCED` only, and no mutant was run against them.
