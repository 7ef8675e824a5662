# Olinda-MIMO

Olinda-MIMO is a 64-antenna, 16-layer massive-MIMO uplink MMSE detector and downlink regularized
zero-forcing precoder for one 100 MHz NR carrier at 30 kHz subcarrier spacing (273 PRBs). It is
written in SystemVerilog for one clock at 368.64 MHz in ASAP7. The weights of every 4-PRB group
are recomputed within each DMRS or SRS symbol, and every subcarrier is detected or precoded with
a constant latency. The block runs a TDD frame and switches each group's downlink precoder from
one SRS to the next at an exact symbol. Uplink groups of one to four layers that the allocation
marks for it are detected by a K-best tree search with max-log LLRs instead of equalized symbols,
at the same latency. The `VERSION` register reads 0x00010100 (release 1.1.0), because the K-best
detection on main misses its accuracy targets (Known issues).

```
                  ┌─────────────────────────────── uplink beats ────────────────────────────────┐
 s_ul_ant ──┐     │                                                     ┌─ olm_wstore ──── olm_ulapply ─ FIFO ─ m_ul_layer
 s_ce ──────┼─ olm_ingress ─ olm_hbuf ─ olm_gram ─ olm_inv ─ olm_wform ─┤
 s_dl_layer ┘     │   │                 \_________ olm_seq __________/  └─ olm_wstore_dl ─ olm_dlapply ─ FIFO ─ m_dl_ant
                  │   └──────────────────────────── downlink beats ─────────────────────────────┘
 APB ─ olm_regs ─ olm_alloc
```

## Releases

| release | `VERSION` | content |
| --- | --- | --- |
| 1.0 | 0x00010000 | uplink MMSE detection and downlink RZF precoding of one carrier, weights recomputed in each DMRS and SRS symbol |
| 1.1 | 0x00010100 | SRS-driven downlink refresh within a slot, TDD frames, downlink versions switched `DL_SWITCH` symbols after their SRS |
| main | 0x00010100 | K-best detection with soft output for groups of one to four layers (allocation fields `det` and `mods`, `LLR_CLIP`, `KBEST_CNT`, `KBEST_LINEAR_CNT`, `STATUS.KBEST_LINEAR`, `m_ul_layer` of 256 bits at `CFG_REDUCED`, uplink latency 46 cycles), and, with 1.1's downlink, four modules split out, mutants M36, M42, M47 and M49 proved by sby (the eqy `sat` strategy of 1.0 and 1.1 passes designs that differ), and the rules for a repeated downlink group, `DL_SWITCH` writes, `MISSING_CNT` around a soft reset and the pivot and timeout capture specified and tested. Also on main: downlink jobs that keep their bound while the weight store holds an uplink publication (jobs retire in issue order within each direction, at most six uplink jobs in flight, eight result buffers in olm_wform, six uplink and two downlink, and at most eight H slots for each direction), output FIFOs that drain at one beat per cycle after a stall in both directions, `WLAT_MAX` and `WLAT_DL_MAX` that stop at 0xFFFF, the rules for when an uplink occurrence finds its weights (with a clear start that covers group 0 after the partial last group) and for the publication after a hold's release, an H slot for every uplink group at one CE group per 190 cycles while no uplink publication is held, the assertion of the datapath reset timed in every flow step, and the specification of the uplink hold and its release, of the occurrence that releases it, of the downlink pass of posted uplink jobs and of the cycle in which an output reaches its FIFO, with cover points of the K-best search |

## Features

- AXI4-Stream inputs for uplink antennas, channel estimates and downlink layers, without
  backpressure, tagged from `tuser`, with framing checks and group boundaries for any N_PRB from
  1 to 273, including the partial last group.
- Job sequencer after the sequencing model of the FPGA coprocessor framework paper (Section III),
  with microcode for uplink MMSE and downlink RZF jobs, out-of-order finish, retirement in issue
  order within each direction and uplink priority. At most six uplink jobs are in flight, so
  downlink jobs keep going while the weight store holds an uplink publication. Each direction
  holds at most eight of the 16 H slots.
- Gram engine of 64 complex MACs with 48-bit accumulators and a block exponent per group.
- LDL^H inversion with 24-bit mantissas, seed-table reciprocals refined by two Newton-Raphson
  steps, four groups interleaved and a pivot flag against `PIVOT.THR`.
- Weight formation with 128 complex MACs, uplink unbiasing gains and post-detection noise
  variance, and a downlink power scale that brings the strongest antenna to `DL_POWER`. Six
  uplink and two downlink result buffers, and a commit port for each direction.
- Versioned weight banks with publication in one cycle. The uplink bank holds a publication until
  the reader of the old version has passed, and the downlink bank keeps a current and a pending
  version of every group and promotes the pending one at its activation symbol.
- Detection and precoding arrays of 512 three-multiplier complex products each, with saturation
  counters and 512-entry elastic output FIFOs that report dropped ranges and drain at one beat per
  cycle after a stall while the input streams.
- K-best detection (`olm_kbest`) for uplink groups of one to four layers in QPSK to 256-QAM, one
  subcarrier every two cycles: 8 survivors, 4 children each from the 2 x 2 box around the
  bias-corrected centre `c_i = b_i z_i`, the exact max-log metric, pairwise-rank selection, 16-bit
  LLRs clipped to `LLR_CLIP`, a 16-entry record queue for overlapping group occurrences, and the
  linear path delayed beside it, so every uplink beat has the same latency. olm_inv hands the
  LDL^H factors of the leading block to olm_wform, which writes the factor record beside the
  weights.
- Allocation tables of the three newest slots and a shadow, swapped at the slot boundary.
- APB4 registers with W1C status, interrupts, event counters and weight-latency monitors, and the C
  header `sw/olm_regs.h`.

## Configuration

One configuration struct, `cfg_t` in `rtl/common/olm_pkg.sv`, sizes the block. `olm_top` takes it
as its parameter `CFG`, and every width, stream type, array and memory follows from it.
`olm_cfg_check` stops elaboration of an unsupported combination. The reference model and the
testbench select the same literal by name (`OLM_CFG`).

| field | `CFG_DEFAULT` | `CFG_REDUCED` |
| --- | --- | --- |
| antennas, antennas per beat | 64, 32 | 8, 4 |
| layers | 16 | 2 |
| complex MACs of Gram, weight formation, detection, precoding | 64, 128, 512, 512 | 8, 16, 8, 8 |
| sample width, Gram accumulator, inversion mantissa | 16, 48, 24 bits | 16, 48, 24 bits |
| PRBs, PRBs per group | 273, 4 | 273, 4 |
| job slots, uplink and downlink weight-store slots, output FIFO depth | 16, 75, 144, 512 | 16, 75, 144, 512 |
| reset value of `DL_INFLIGHT` | 8 | 8 |
| K-best layers, survivors, children per survivor | 4, 8, 4 | 2, 8, 4 |
| `m_ul_layer_tdata` | 512 bits | 256 bits |

`CFG_DEFAULT` is the product, and the accuracy targets apply to it. `CFG_REDUCED` is the smallest
build that keeps every unit and the two-beat subcarrier, because the uplink sideband row of
`num_layer + 1` words of 64 bits must fit one weight row of `num_ant` samples. It is tested at the
top level in CI and is used for the layout and gate-level runs.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | RTL by unit, `.f` file lists (`rtl/olm_top.f` is the whole block) and lint waivers |
| `doc/` | specification (`doc/interface.rst`), microarchitecture, unit documents, reference model, verification plan, design review, timing |
| `dv/` | reference model, cocotb testbench, tests, mutant table and coverage exclusions |
| `formal/` | SymbiYosys proofs and the eqy configurations of the mutant proofs |
| `syn/` | OpenROAD flow configuration, constraints and report scripts for ASAP7, elaboration script |
| `scripts/` | constant-table generators, mutant runner, coverage summary, gate-level runner |
| `sw/` | register header |

## Build and test

The test command is `make lint elab formal coverage mutants`. It needs Verilator 5.052, slang,
Yosys with `read_slang`, SymbiYosys, eqy and Python 3.11. `make venv` installs cocotb 2.1,
cocotbext-axi, cocotbext-apb, NumPy, SciPy and pytest into `.venv`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole block |
| `make elab` | Yosys elaboration of the whole block, failing on a latch, a loop, or an undriven or multiply driven net |
| `make test` | unit testbenches, top-level tests and the model's own tests, then the model's tests again at `CFG_REDUCED` (alone in `make model-reduced`) |
| `make formal` | the SymbiYosys proofs, the eqy proof of every mutant row given as equivalent, and the check that the eqy configuration still fails a known differing pair |
| `make coverage` | the tests of `make test` on coverage builds, then line, branch and cover-point coverage |
| `make release-tests` | the other top-level tests at 273 PRBs and `CFG_DEFAULT` (full-carrier slots, the mixed weight latency runs, the TDD frame and the partial last group), run at every release (outside CI) |
| `make mutants` | the one-line RTL mutants of `dv/mutants/table.tsv` against their tests |
| `make accuracy` | the accuracy measurement over 1,000 groups per channel class in both directions (outside CI) |
| `make synth DESIGN_TOP=<module>` | synthesis and pre-placement timing of one module (outside CI) |
| `make pnr PNR_TOP=<module>`, `make abstract` | the OpenROAD flow to the end on one module with a layout summary, and the LEF and Liberty views of a routed block (outside CI) |
| `make gate`, `make gate-regs`, `make gate-top` | reset from X on a routed netlist with every reset input released, the register tests on the routed `olm_regs`, and the gate-level top-level tests on the reduced `olm_top` netlist, in Icarus (outside CI) |

`.ci/run` installs what it uses and runs the targets of the test command from a clean clone,
counting every target and every test of the coverage run as passed or failed. A skipped test, a
missing tool or a missing report counts as a failure. A test marked as a strict expected failure
(`xfail`) is a known issue listed below: it is counted apart, and it fails the run once it
passes. The formal step runs beside the other steps. Commit `6a76a73`, whose RTL and tests are
those of main, took 21 min 58 s on six cores of this machine (`taskset -c 2-7`) beside a two-core
CI run: lint 26 s, elab 145 s, formal 1,023 s beside them, coverage 900 s (625 tests, two of
them known failures, and 356 model tests at `CFG_REDUCED`, one a known failure; 98.2% of lines,
98.0% of branches, 78 of 78 cover points) and mutants 231 s (74 rows: 63 killed, 2 waived, and 9
more proved equivalent in the formal step). It ended with `984 passed, 0 failed`. On two cores
(`taskset -c 0,1`) the CI changes of `68c934e` took 54 min 2 s with the test set before this
work's tests, against 64 min 11 s without them, and the first 22 minutes of that run shared the
machine with the six-core run.
Step times and the build details are in `doc/verification.rst` (Continuous
integration).

## Measured results

Targets are those of the requirements. A row whose target the requirements do not state gives
the specification's rule where there is one.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| detection latency, last beat of a subcarrier to its output, both detectors | constant, at most 48 cycles | 46 cycles on every output (44 at `CFG_REDUCED`) | `make test` |
| precoding latency, layer beat to its last antenna beat | constant, at most 48 cycles | 46 cycles on every output (45 at `CFG_REDUCED`) | `make test` |
| uplink weight latency at one group per 190 cycles, with downlink jobs pending | at most 2,000 cycles | 978 cycles at 273 PRBs alone, 982 cycles with one CE group of either direction every 190 cycles, 1,386 cycles in the sequencer testbench with a downlink job always pending | `make release-tests` (`full_carrier`, `spec_mixed_weight_latency_190`), `make test` (`full_rate_uplink_with_downlink`) |
| uplink weight latency with CE groups of both directions at twice that rate | not stated | 1,434 cycles, with 36 of 69 downlink groups dropped as `NO_SLOT` | `make test` (`mixed_full_carrier`) |
| uplink groups dropped at one uplink group per 190 cycles, 273 PRBs, a downlink CE group in every 190 cycles | none | none with each group's beats within 124 cycles (`WLAT_MAX` 1,392 to 1,409), 2 to 14 dropped as `NO_SLOT` with beats spread over 155 cycles or more (`WLAT_MAX` 1,453 to 1,523, Known issues) | `make test` (`slots_widest_two_dmrs`), `make release-tests` (other `slots_*` tests) |
| the same with `s_ce` at one group per 190 cycles over both directions, beats spread over 186 cycles | none | none (`WLAT_MAX` 984, and 1,131 with downlink jobs left from a run before the uplink groups) | `make release-tests` (`slots_widest_alone`, `slots_widest_after_downlink*`) |
| uplink weight latency with every group K-best, one group per 190 cycles, downlink job pending | at most 2,000 cycles | 1,042 cycles (`WLAT_MAX`) | `make test` (`kbest_weight_latency`) |
| missing-weights events with data one symbol after DMRS | none | none at 48 and 273 PRBs, with and without downlink jobs, and with every group K-best | `make test` |
| K-best LLR beats against the model | bit for bit | bit for bit in every top-level and `olm_kbest` unit test, both configurations, and at 273 PRBs with four layers of 256-QAM | `make test`, `make release-tests` (`kbest_full_carrier`) |
| K-best groups with LLRs within -30 dB of the float64 K-best, 320 per class | at least 99% per class | 55.9% (nearly colocated with spread) to 84.4% (line of sight), missed | `make accuracy` |
| uncoded BER of the K-best LLR signs against float64 linear MMSE | at most MMSE's on every class | 0.71 to 1.00 of MMSE's | `make accuracy` |
| the same against float64 exhaustive max-log ML where ML reaches 1% (4 x QPSK, 4 x 16-QAM, 2 x 64-QAM) | at most 1.5 times ML's | 1.00 to 1.04 on four classes, 2.55 to 6.21 on the two nearly colocated classes for 16- and 64-QAM, missed | `make accuracy` |
| downlink missing events 2,000 cycles or more after the SRS CE group | none (specification) | none in DDDSU frames at 14 and 273 PRBs | `make test` |
| the same, a full SRS symbol at one group per 190 cycles beside an uplink commit held for `HOLD_TIMEOUT` | none (specification) | none, and no CE group dropped, at 64 PRBs (`CFG_DEFAULT`) and 273 PRBs (`CFG_REDUCED`) | `make test` (`dl_srs_symbol_beside_held_ul`) |
| the same, CE groups of both directions alternating at one group per 190 cycles beside that hold | none (specification) | none, no downlink CE group dropped, uplink groups dropped as `NO_SLOT` from the eighth behind the held one, at 168 PRBs (`CFG_DEFAULT`) and 273 PRBs (`CFG_REDUCED`) | `make test` (`dl_mixed_beside_held_ul`) |
| output backlog after a 600-cycle stall with input at full rate | drained at one beat per cycle (uplink and downlink apply documents) | uplink backlog gone within 660 cycles and no drop in a second stall, no idle downlink output cycle while a subcarrier waits | `make test` (`ul_fifo_drain_after_stall`, `dl_fifo_no_idle_at_gaps`) |
| uplink groups within -40 dB of float64 MMSE, 1,000 per class | at least 99% | 99.3% (nearly colocated) to 100.0% | `make accuracy` |
| downlink groups within -40 dB of float64 RZF, 1,000 per class | at least 99% | 99.7% (nearly colocated) to 100.0% | `make accuracy` |
| error vector of RTL outputs, nearly colocated and 20 dB spread, 16 groups per direction | -40 dB | uplink -68.8 to -47.3 dB, downlink -69.4 to -54.6 dB | `make test` |
| line and branch coverage of `rtl/`, test plan cover points | 90% of lines and branches, every cover point | 98.2% of lines, 98.0% of branches, 78 of 78 points (commit `6a76a73`) | `make coverage` |
| mutants | 30, at most two waived | 74 rows: 63 killed, 9 proved equivalent by eqy, 2 waived | `make mutants`, `make formal` |
| setup and hold slack of the whole block before placement | no negative slack at `WC` or `BC` | +895.4 ps setup at `WC`, -2.3 ps hold at `BC`, on commit `0a288fa` (Known issues) | `make synth DESIGN_TOP=olm_top` |

Per-class accuracy, worst groups and the error budget are in `doc/model.rst`, and the timing of
each unit is in `doc/timing.rst`.

### Layout

`make pnr` takes every module from one configuration (`syn/config.mk`) and one SDC
(`syn/constraint.sdc`). A module of 40,000 cells or fewer is laid out at full size, and a larger
one at `CFG_REDUCED`. Where a unit is still larger, its repeated submodules are hardened as blocks
and placed as macros, or its submodules are laid out alone. `olm_hbuf` and `olm_ingress` are laid
out at `CFG_REDUCED` because together they exceed 40,000 cells at full size. Each row below is the
latest run of its module. Figures and logs of every run are in `doc/timing.rst`.

| module | size | RTL | cells | macros | `make pnr` | `make gate` |
| --- | --- | --- | --- | --- | --- | --- |
| `olm_regs` | full | `37f63d0` | 11,036 | none | routed, 0 DRC, worst slack +37.3 ps (hold, `BC`) | every output known, and the 13 register tests that apply pass in `make gate-regs` |
| `olm_seq` | full | `4e33c7c` | 17,079 | none | routed, 0 DRC, +34.6 ps (hold, `WC`) | every control output known |
| `olm_hbuf` | reduced | `b65585e` | 871 | 1 `fakeram7_64x256` | routed, 0 DRC, +22.3 ps (hold, `BC`) | every control output known |
| `olm_ingress` | reduced | `e7bce39` | 17,083 | none | routed, 0 DRC, +33.9 ps (hold, `BC`), reset crossing +178.2 ps (hold, `BC`) | every control output known, the K-best event strobes included |
| `olm_wstore` | reduced | `095ef26` | 14,183 | 1 `fakeram7_256x256` | routed, 0 DRC, +22.8 ps (hold, `BC`) | every control output known |
| `olm_alloc` | full | `37f63d0` | 7,844 | 24 `fakeregfile_128x64` | routed, 0 DRC, +4.8 ps (hold, `BC`) | every control output known |
| `olm_gram` | reduced | `095ef26` | 24,228 | 8 `olm_cmul3` | stopped in detailed routing, +1,031.7 ps setup and +17.0 ps hold after global routing | synthesized netlist, every control output known |
| `olm_ulapply` | reduced | `0a288fa` | 38,076 | 8 `olm_cmul3`, 2 `fakeram7_256x256` | stopped in detailed routing, +683.2 ps setup and +10.2 ps hold after global routing | synthesized netlist, every control output known |
| `olm_inv_out` | reduced | `0a288fa` | 19,383 | none | routed, 0 DRC, +29.6 ps (hold, `BC`) | every control output known |
| `olm_inv_pivot` | reduced | `0a288fa` | 13,635 | none | routed, 0 DRC, +25.2 ps (hold, `BC`) | every control output known |
| `olm_cmul3` block | full | `37f63d0` | 7,241 | none | routed, 0 DRC, +50.0 ps (hold, `BC`), abstract written | no reset, simulated in its parents |
| `olm_inv_lane` block | full | `37f63d0` | 23,465 | none | routed, 0 DRC, +23.9 ps (hold, `BC`), abstract written | no reset, simulated in its parent |
| `olm_apply_tree` block (uplink, `CFG_REDUCED`) | full | `37f63d0` | 780 | none | routed, 0 DRC, +71.7 ps (hold, `BC`), abstract written | no reset |
| `olm_apply_scale_lane` block (downlink) | full | `0a288fa` | 10,800 | none | routed, 0 DRC, +42.4 ps (hold, `WC`), abstract written | no reset |
| `olm_wstore_dl` | reduced | `37f63d0` | 60,746 | 2 `fakeram7_256x256` | not run, over 40,000 cells | not run |
| `olm_kbest` | full | `f286ba0` | 1,963,022 | none | not run, over 40,000 cells; -231.0 ps setup (input port budget) and +30.6 ps hold before placement | not run |
| `olm_wstore_dl_switch` | full and reduced | `0a288fa` | 58,352 | none | not run, over 40,000 cells | synthesized netlist, every output known |
| uplink output FIFO (`olm_ulapply_fifo_wrapper`) | reduced | `a3085d0` | 10,895 | 4 `fakeram7_256x256` | routed, 0 DRC, +6.4 ps (hold, `BC`), reset crossing +245.0 ps (hold, `BC`); at full size (26,316 cells, 10 macros) stopped in detailed routing at 14 to 18 GB | every output known |
| downlink output FIFO (`olm_dlapply_fifo_wrapper`) | reduced | `a3085d0` | 6,394 | 2 `fakeram7_256x256` | routed, 0 DRC, +10.4 ps (hold, `BC`), reset crossing +135.5 ps (hold, `BC`); at full size (33,423 cells, 9 macros) stopped in detailed routing at 19.8 GB | every output known |
| `olm_inv`, `olm_dlapply`, `olm_wform` | reduced | `095ef26` | 98,488, 55,706, 172,205 | their blocks | not run, over 40,000 cells | not run |
| `olm_top` | full | `0a288fa` | about 14.3 million | 147 `fakeram7_256x256`, 277 `fakeregfile_32x46`, 24 `fakeregfile_128x64` | not run | not run |
| `olm_top` | reduced | `4e33c7c` | 1,722,328 | 10 `fakeram7_256x256`, 1 `fakeram7_64x256`, 24 `fakeregfile_128x64`, 9 `fakeregfile_32x46` | not run, +374.0 ps setup and -1.9 ps hold before placement, reset crossing +119.4 ps (hold, `BC`) | `gate_tdd` passed on the release 1.1 netlist (`37f63d0`), not run on this one |

Cells are those of the routed module, or of synthesis where it was not routed. Commit `37f63d0`
is release 1.1, and `4e33c7c` has the RTL of main. `a3085d0` has the output FIFOs of main, and
`e7bce39` the `olm_ingress` of main. The output FIFOs are laid out alone, through wrappers in
`syn/` that set their entry types as their parents do, because `olm_ulapply` and `olm_dlapply`
are far over 40,000 cells at `CFG_REDUCED`. Release 1.1 changed the uplink `olm_wstore` and
`olm_dlapply` after their rows were run. Every run from `dc26242` on times the paths through the clear arcs of the registers, including the soft
reset's assertion of the datapath reset into the registers on the system reset
(`doc/timing.rst`, Reset assertion).

## Known issues

None of these corrupts data or stops the block.

- At `CFG_DEFAULT`, uplink CE groups at one per 190 cycles whose beats are spread over 155 cycles
  or more (spacing 5 at 16 layers), with a downlink CE group in every 190-cycle period as well,
  lose uplink groups as `NO_SLOT`, and the data of those groups in the next symbol are output as
  missing. The uplink weight latency is then about 1,450 to 1,525 cycles. This fits a group that
  holds its H slot from its first CE beat until its job retires, past the arrival of the eighth
  uplink group after it, but the threshold between spans of 124 and 155 cycles was found by the
  runs, not derived. The interface specification limits `s_ce` to one group per 190 cycles over
  both directions, at which the three runs at the widest spacing with 16 layers dropped no group,
  but the requirements' "one group per 190 cycles with a downlink job pending" can also be read
  to include this load. `test_top_slots` marks `slots_widest_two_dmrs`, `slots_spacing_sweep`,
  `slots_spacing_5`, `slots_mixed_two_dmrs` and `slots_kbest` at `CFG_DEFAULT` as known
  failures (`doc/verification.rst`, Uplink H slots at the sustained rate).

- K-best LLRs are within -30 dB of the float64 K-best for only 55.9% to 84.4% of the groups of a
  class (target 99%), because a near tie at the eighth survivor, or a centre on a grid level,
  gives one or two subcarriers another survivor set, and a bit then reads `LLR_CLIP` on one side
  and a finite value on the other (`doc/model.rst`, K-best accuracy). The target stands.
- The scaled distance `α_i` of the search is 26 bits with 16 fraction bits, so it saturates at
  1,024 grid units on strong layers of high SNR. Nearly colocated groups went from 82.5% to 76.6%
  within -30 dB when its fraction bits went from 8 to 16, while the spread classes gained (worst
  group -7.7 to -16.0 dB). A wider `α_i` needs wider terms and metric sums in every level.
- The K-best BER is 2.55 to 6.21 times exhaustive ML's on nearly colocated groups of 16- and
  64-QAM (target 1.5), because the plan's 4 x 4 root box and index order lose the first user of a
  close pair. The float64 evaluation's search, with the layers ordered before the factorization
  and a whole 6 x 6 root box, meets it in float64 but changes olm_gram or olm_inv, the sequencer
  and olm_wform and was not built (`doc/model.rst`, K-best evaluation).
- `olm_kbest` synthesized alone at full size (commit `f286ba0`, 1,963,022 cells) has -231.0 ps
  of setup slack at `WC` before placement, on the paths from its `in_index` port through the
  record queue read into the first products, because the SDC gives every unit input 20% of the
  period. olm_ulapply drives `in_index` from a register, so inside it that budget is free, but
  no synthesis of olm_ulapply with the search inside has been run to show it. Register to
  register the worst setup slack is +193.8 ps, and the hold slack is +30.6 ps (`doc/timing.rst`,
  Synthesis of `olm_kbest`).
- A weak layer of a 20 dB spread in 64- or 256-QAM at low SNR misses -30 dB against the float64
  K-best (`test_model_kbest_top.py::test_weak_layer_against_float_kbest`, a known failure), for
  the reasons of the two items above and the 16-bit estimate that enters its centre.

- Nearly colocated uplink groups reach 99.3% within -40 dB, and the CI subset has three of 320
  groups above it, the most it allows, because of the rounding of the 24-bit inversion that the
  requirements fix.
- Rank-deficient downlink group 993 loses the weights of one antenna, because its exponent is
  bounded from `A^-1` before olm_wform sees the formed sums (`doc/model.rst`).
- The reset value of `PIVOT.THR` flags 6.0% of line-of-sight groups, all with condition numbers
  of 500 or more. The flag does not change the weights.
- Full-size timing is known only before placement, with -2.3 ps of hold at a macro's write data,
  because `olm_top` is too large for `make pnr` and hold is repaired after clock tree synthesis.
  That synthesis (commit `0a288fa`) predates the timing of the clear arcs, the K-best search and
  the per-direction retire change. Two runs on the present RTL were stopped unfinished, the
  longer after 2 h 57 min in ABC mapping, and a third was killed for memory after 11 minutes
  (`doc/timing.rst`).
- No datapath unit has a finished layout, nor have the full-size `olm_wstore` and `olm_hbuf`,
  because their detailed routers need more memory than this 24 GB machine has free beside other
  work. With the router at two threads the reduced `olm_ulapply` (third attempt) reached 15.5 GiB
  at 20% of its first iteration and the reduced `olm_gram` at 30% utilization 13.8 GiB at 10%,
  both with no violation so far (`doc/timing.rst`, Detailed routing with two router threads).
- `olm_inv`, `olm_dlapply`, `olm_wform` and `olm_wstore_dl` are not laid out, because they stay
  over 40,000 cells at `CFG_REDUCED` and the downlink switch table is sized by the 69 groups.
- The layout of the uplink `olm_wstore` reads RTL from before release 1.1, which changed it, and
  was not run again. `olm_wform` changed with the result buffers of each direction, and
  `olm_ulapply` and `olm_dlapply` with their output FIFOs. Of these only `olm_wform_result` was
  synthesized again, and only the output FIFOs were laid out, alone and at `CFG_REDUCED`, because
  at full size their detailed routers needed 14 to 20 GB. With the K-best search inside,
  `olm_ulapply` has 631,314 cells at `CFG_REDUCED`, so it is no longer laid out whole and its row
  above predates the search (`doc/timing.rst`, Layouts of the output FIFOs).
- The full-size `olm_apply_tree` variants, the uplink scale lane and the reduced lane widths have
  no layout, and no parent places a tree or a scale lane as a block yet.
- The port delay check of the `olm_cmul3`, `olm_inv_lane`, `olm_apply_tree` and `olm_alloc`
  layouts was run by hand on copies of their work folders, because the runs predate it.
- `gate_mixed` has not run on the release 1.1 netlist of the reduced `olm_top`, because `make
  gate-top` needs about an hour and 10 GB. It passed on the release 1.0 netlist.
- The register copies near the RAM macros survive synthesis only through `(* keep *)`, which was
  checked in four units only (`doc/timing.rst`, Not measured).
- The combinational slot boundary paths from `olm_ingress` through `olm_alloc` into `olm_regs`
  are timed only before placement, because no layout holds those units together.
- No boundary between two units has been timed on a layout of both, because each unit's ports are
  timed from one of its own registers (`doc/timing.rst`, Not measured).
- `.ci/run` takes about 22 minutes on six cores (commit `6a76a73`) but 54 min 2 s on two
  (commit `68c934e`, with the test set before this work's tests), where the coverage step took
  37 minutes and the formal step, beside it, 48 minutes (`doc/verification.rst`, Continuous
  integration). The half hour is met with six cores or more only, and the two-core time of the
  present test set was not measured.
- Every pipeline cycle of `olm_kbest` up to its last level reads the record queue, and the search
  ranks 32 candidates in every cycle although a subcarrier comes at most every second cycle, so
  the unit is larger than it needs to be.
- Mutant M31 (the reset value of `half_dir` in `olm_gram`) is waived, because only an H buffer
  that answers without a request would show it, and `olm_hbuf` never does.
- Mutant M60 (the limit of the K-best distance scale in `olm_wform_record`, one exponent step
  apart) is waived, because only a pivot mantissa below 2^22, which `olm_inv` never outputs, shows
  it, and eqy cannot assume that range at the ports of `olm_wform`. The table allows two waivers.
- The downlink bank's split into `olm_wstore_dl_switch` and `olm_wstore_port` is not proved
  equivalent, and the uplink bank's split only at `CFG_REDUCED`, because those eqy runs were
  stopped or not made (`doc/verification.rst`, Refactors proved by eqy).
- Mutant M36 once failed before any check fired and its log was lost, so the cause is unknown. A
  mutant that does not run now fails the target and keeps its log.
- The model's bound on downlink publication for CE bursts faster than one group per 190 cycles is
  a testbench assumption, because the specification bounds only the sustained rate.
- A downlink occurrence less than 2,000 cycles after its SRS may be loaded or missing, so a design
  that commits late within that window passes (`doc/verification.rst`, Open points).
- The interface bounds a released uplink publication at 8 cycles after the releasing beat, but
  gives no bound for the uplink commits behind it. The model takes its own: 64 cycles after the
  commit before it for every uplink job issued before the release, whose weights are formed in its
  own result buffer, and 2,000 cycles after the retirement that gives the credit to a job that was
  still posted (`doc/model.rst`, H slots and uplink jobs). `ul_release_three_held` meets it with
  six commits at both configurations, but the 64 cycles allow only two prefetches of 17 cycles
  during one commit, which a stream of one-PRB groups back to back (a prefetch every 24 cycles)
  can exceed.
- The interface specification promises an H slot at one CE group per 190 cycles to uplink groups
  only, so the model still leaves downlink groups at that rate open for `NO_SLOT`. The model also
  gives an uplink group a slot for certain when the uplink CE groups alone keep 190 cycles apart
  with downlink groups between them, a load above the specification's `s_ce` rate at which the
  design drops uplink groups at `CFG_DEFAULT` (the `test_top_slots` known failures).
- CE groups of a DMRS symbol that arrive before `s_ul_ant` has reached that symbol have their
  publications held, and from the ninth uplink group on, uplink groups are dropped as `NO_SLOT`
  (interface specification, Channel-estimate groups). The requirements' 2,000-cycle weight
  latency makes no exception for an antenna stream that lags its CE groups.
- A reading of the interface specification against the requirements, with no stimulus run, left
  these points open:
  - "sustained" in the `s_ce` rate is not defined, so a CE source that sends the partial last
    group at 273 PRBs about 48 cycles after group 67 is not told whether the 2,000 cycles and the
    H slot rule still hold. Channel-estimate groups gives the 2,000 cycles with no rate
    condition, the Latency table only at one group per 190 cycles.
  - `WLAT_MAX` runs from the sequencer's take to retirement, and the specification relates
    neither end to the last CE beat or to the publication, so it measures the 2,000-cycle target
    only through the sequencer document. Whether a job discarded after `HOLD_TIMEOUT` enters it
    is not stated.
  - The specification allows downlink groups to be dropped as `NO_SLOT` in a full-rate SRS
    symbol, because a downlink job may take 2,000 cycles and each direction holds eight slots.
- olm_wform_record keeps the job, `noise_recip` and `bias` of every result buffer, although only
  the group being formed reads them, so they grew with the eight buffers.
- The interface specification gives the cases in which an uplink occurrence finds its weights,
  and no case in which they are missing for certain other than a missing version. The model
  therefore leaves open an occurrence of a group that was not prefetched, such as one 1 or 2
  cycles after a zero-layer beat of its own group, which the design detects at both
  configurations (`zero_layer_beat_before_own_group`), and one whose group was published again
  with another version, however long before. Some top-level prefetch tests still require the
  missing outcome that the uplink detection document gives (`doc/verification.rst`, Open
  points), so they test this design beyond the specification.
- The model takes an uplink commit as held when a job of the version that the data of its DMRS
  symbol need was accepted, not when that version was published. After such a job was discarded
  or timed out, the store publishes the commit at once while the model waits for the reader, so
  the model can open its publication window too late or, with `HOLD_TIMEOUT` set, expect a
  discard that the store does not make. No test meets the case.
- Only one planted fault (a promotion one symbol late) has been run against the top-level TDD
  tests, because the mutant rows run the unit tests.
- A Verilator build of `olm_top` made by hand once stopped with "double free or corruption",
  while the same sources built in another folder ran, and the cause was not found.
- The model reaches about a thousand downlink version states (1,015 over 120 groups) under a
  sustained overload of one group, because many SRS groups may each still be dropped.
- The top-level TDD probes run at `CFG_REDUCED` only, and no mutant has been run against them.
