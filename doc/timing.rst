Synthesis and timing
====================

Olinda-MIMO is synthesized with the stock OpenROAD flow scripts on the ASAP7 PDK. The block has
one clock, ``clk``, at 368.64 MHz, a period of 2,713 ps. Setup is checked at the slow corner
(``WC``: SS cells, 0.63 V, 100 C) and hold at the fast corner (``BC``: FF cells, 0.77 V, 25 C).
Every figure in this document is in picoseconds or square micrometres, and each was measured by
the make target named beside it.

Flow
----

``make synth`` runs the flow's synthesis on one top module and then times the synthesized
netlist. The top is chosen with ``DESIGN_TOP`` (default ``olm_top``), and every top is read from
the full file list ``rtl/olm_top.f``, so a unit or one of its submodules can be synthesized alone.
The flow is configured by ``syn/config.mk`` and constrained by ``syn/constraint.sdc``.

The RTL is read by the slang frontend with ``SYNTHESIS`` and ``OLM_ASAP7`` defined. Instance
caching is enabled in slang (``SYNTH_SLANG_ARGS``), so a module is elaborated once for each set of
parameters and not once for each instance. The flow then synthesizes hierarchically
(``SYNTH_HIERARCHICAL``). Yosys keeps every module whose estimated size is over 1,000 NAND2
equivalents, the flow's ASAP7 default of ``SYNTH_MINIMUM_KEEP_SIZE``, and flattens smaller ones
into their parent. A kept module is mapped once and instantiated wherever it is used. The 512
complex multipliers of the detection array, for example, are one ``olm_cmul3`` module.
``syn/module_names.tcl`` gives every module its source name, with a number when a source module
has more than one set of parameters (``olm_ram_1r1w``, ``olm_ram_1r1w_1``).

Yosys runs its generic synthesis with ``-noabc`` and no adder map, and ABC then maps the logic to
the RVT cells with the flow's speed script and the clock period as its delay target. ABC maps each
kept module alone, so it sees each output port of a module as one load of 3.9 fF and never sizes
or buffers a net for the loads it reaches in other modules. Such a net keeps a small driver until
placement, and this accounts for most of the long stages in the results below.

The netlist is timed by OpenSTA alone. OpenROAD builds a flat database of the design, which took
5.2 GB for ``olm_wform`` alone (1.6 million cells), and the flat block would not fit in memory
that way. The modules named in ``OLM_TIMING_MODELS``
(``olm_cmul3``, ``olm_apply_tree`` and ``olm_inv_lane``) are first timed alone, register to
register. A timing model of each is then written for both corners, and the models stand in for
the modules when the top is timed. A model holds the setup and hold constraint of every input and
the clock-to-output delay of every output, so every path that crosses the boundary of a modelled
module is timed in the top.

Timing after ``make synth`` is measured on the synthesized netlist, before floorplan and
placement. Clocks are ideal and nets carry no wire load, so the slack reported here is an upper
bound for logic depth. Placement adds wire and buffer delay, and it also buffers the high-fanout
nets that synthesis leaves with small drivers.

.. list-table::
   :header-rows: 1

   * - output
     - location under ``build/syn/<top>/``
   * - netlist
     - ``results/asap7/<top>/<variant>/1_2_yosys.v``
   * - cell and area statistics
     - ``reports/asap7/<top>/<variant>/synth_stat.txt``
   * - timing report
     - ``reports/asap7/<top>/<variant>/olm_timing_wc.rpt``
   * - timing models of the modelled modules
     - ``objects/asap7/<top>/<variant>/models/``
   * - synthesis log, with wall time and peak memory on its last line
     - ``logs/asap7/<top>/<variant>/1_2_yosys.log``

``<variant>`` is ``base`` unless ``FLOW_VARIANT`` is given.

The timing report has one section for each modelled module and one for the top. Each section
gives the worst setup slack at ``WC``, the worst hold slack at ``BC`` and the total negative
slack. It then lists the worst path to each register bus, macro pin or output port, for every bus
that fails and for at least 20 buses. Each line gives the slack, the logic depth (the cells
between the start and end registers or ports) and the longest stage (the largest delay of one
cell into its load). The three worst setup paths and the worst hold path follow in full.

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - use
   * - ``DESIGN_TOP``
     - ``olm_top``
     - top module of ``make synth``
   * - ``VERILOG_TOP_PARAMS``
     - empty
     - parameter overrides of the top, as name and value pairs
   * - ``FLOW_VARIANT``
     - ``base``
     - subfolder of a run with other parameters
   * - ``NUM_CORES``
     - 4
     - threads of the flow's tools
   * - ``PNR_TOP``
     - ``olm_regs``
     - top module of ``make pnr``
   * - ``GATE_TOP``, ``GATE_NETLIST``
     - ``olm_regs``, its routed netlist
     - module and netlist of ``make gate``
   * - ``GATE_DATA``
     - empty
     - outputs of ``make gate`` read only with a valid, left out of its check
   * - ``GATE_BLOCKS``
     - ``GATE_BLOCKS_<module>`` in the Makefile
     - hardened blocks of ``GATE_TOP`` as ``block:variant``, whose routed netlists ``make gate``
       reads
   * - ``OLM_BLOCKS``
     - ``OLM_BLOCKS_<top>-<variant>`` in ``syn/blocks.mk``
     - hardened blocks placed as macros in ``make pnr``, as ``block:variant``
   * - ``TOP_NETLIST``
     - the synthesized ``olm_top`` of variant ``reduced``
     - netlist of ``make gate-top``
   * - ``OLM_TIMING_MODELS``
     - set in ``syn/config.mk``
     - modules timed alone and replaced by timing models in the top

Reduced configurations for unit runs are kept in ``syn/olm_syn_pkg.sv``. ``CFG_ONE_LAYER`` is the
default configuration with one layer. It is selected with
``VERILOG_TOP_PARAMS="CFG olm_syn_pkg::CFG_ONE_LAYER"``.

``make pnr`` runs the whole flow, to ``finish``, on ``PNR_TOP`` in ``build/pnr/<top>/``. It runs
outside CI.

RAM macros
----------

With ``OLM_ASAP7`` defined, the two RAM wrappers map every array over 4,096 bits onto the PDK's
macros. Only the flow defines it. Simulation, ``make lint`` and ``make elab`` use the behavioural
models. Arrays of 4,096 bits or less stay behavioural and become flops. Both wrappers tile depth
and width: the address bits above the macro's own select a row of macros by their enables, and
the read data of the row read in the previous cycle is selected by a registered row index. Data
bits above ``WIDTH`` are written as zero and not read.

For each array the wrapper picks the macro with the smallest total footprint, counting a 2 um
halo around every macro. The macros, their footprints and the choice are in
``rtl/common/olm_ram_pkg.sv``, which both wrappers use.

.. list-table::
   :header-rows: 1

   * - wrapper
     - macros considered (words x bits)
     - ports
   * - ``olm_ram_sp``
     - ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram7_2048x39``, ``fakeram7_256x32``
     - one read or write port, no write mask
   * - ``olm_ram_1r1w``
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``
     - one read and one write port on the same clock, write mask tied high

A macro does not hold its read data, so ``rdata`` is valid only in the cycle after the read, and
after a write or an idle cycle it is undefined. The behavioural model of each wrapper drives
``rdata`` to X in every cycle after one without a read, so a user that relies on a hold fails in
simulation. Every current user takes read data in that cycle. The Liberty views
of the register files do not specify a read of the address written in the same cycle. The
macro build assumes the old word, as the behavioural model returns.

The arrays of the current RTL map as follows.

.. list-table::
   :header-rows: 1

   * - instance
     - words x bits
     - mapping
   * - ``olm_hbuf`` (H buffer)
     - 512 x 1,024
     - 2 x 4 ``fakeram7_256x256``
   * - ``olm_wstore`` (uplink bank and downlink bank)
     - 1,275 x 2,048 each
     - 5 x 8 ``fakeram7_256x256`` each
   * - ``olm_ulapply_fifo`` (two banks)
     - 256 x 1,083 each
     - 1 x 5 ``fakeram7_256x256`` each
   * - ``olm_dlapply_fifo``
     - 256 words of two output beats
     - 1 x 9 ``fakeram7_256x256``
   * - ``olm_gram`` (H copy, two)
     - 32 x 1,024 each
     - 23 ``fakeregfile_32x46`` each
   * - ``olm_inv_out`` (row pairs)
     - 32 x 1,559
     - 34 ``fakeregfile_32x46``
   * - ``olm_wform`` (H copy, four)
     - 16 x 1,024 each
     - 23 ``fakeregfile_32x46`` each
   * - ``olm_wform`` (``A^-1``)
     - 32 x 768
     - 17 ``fakeregfile_32x46``
   * - ``olm_wform_result`` (weight rows)
     - 32 x 2,048
     - 45 ``fakeregfile_32x46``
   * - ``olm_gram_out`` (16 columns)
     - 32 x 48 each
     - flops
   * - ``olm_inv_dp`` (47 row stores)
     - 4 x 912 each
     - flops

These arrays account for 341 macros, 107 ``fakeram7_256x256`` and 234 ``fakeregfile_32x46``. The
synthesized ``olm_top`` of commit ``0a288fa``, the latest run (see Results), contains 448: 147
``fakeram7_256x256``, 277 ``fakeregfile_32x46`` and 24 ``fakeregfile_128x64``. The table does not
yet list every array of that RTL.

A macro's read data leave 218 ps after the clock edge, and its inputs need 50 ps of setup and
hold, at both corners.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock ``clk`` on port ``clk``
     - period 2,713 ps, ideal before clock tree synthesis
   * - reference of every port delay
     - virtual clock ``clk_io`` of 2,713 ps in phase with ``clk`` before clock tree synthesis, and
       from then on the clock ``clk`` at the clock pin of one register of the block
   * - input delay, every input but ``clk``
     - maximum 542.6 ps (20% of the period), minimum 54.3 ps (2%)
   * - output delay, every output
     - maximum 542.6 ps, minimum 54.3 ps
   * - asynchronous reset and set pins of every register
     - false path in synthesis, floorplan and placement, lifted before clock tree synthesis
   * - paths from ``rst_n`` through the clear and preset arcs, in ``olm_top`` only
     - false path (see Reset assertion)

The exception on the asynchronous pins has one reason. The reset nets reach every control flop
without buffers until placement, so recovery and removal checks on them are meaningless before
placement has buffered them, and only data pins are timed. Reset release is synchronous in
the block (``olm_rst_sync``). ``make pnr`` removes the exception before clock tree synthesis
(``syn/cts_timing.tcl``, run by the flow's ``PRE_CTS_TCL`` hook). From then on recovery is
checked with setup and removal with hold, and the flow repairs both with the data paths.

The port delays stand for a register of the neighbouring unit, whose clock tree is about as deep
as that of this block. Timed against the ideal edge, an input is taken to change 54.3 ps after
the edge at the clock port, while the registers and macros of the block see that edge several
hundred picoseconds later, so every input that reaches a register or a macro directly fails hold
by the insertion delay. The same hook therefore sets every port delay again, with the same
budgets, against ``clk`` at the clock pin of one register of the block (the first by name, for
example ``last_rd1`` in ``olm_hbuf``), through ``-reference_pin``. The port budgets then follow
the tree that the flow builds for the unit, at both corners. Synthesis and placement time the
ports against the ideal edge of ``clk_io``.

A modelled module is timed alone with the same constraints, and only its register-to-register
paths are reported there. Its port paths are timed in the top through its model.

Reset assertion
~~~~~~~~~~~~~~~

The soft reset asserts the datapath reset asynchronously. The soft reset register of
``olm_regs`` clears the synchronizer ``u_dp_rst`` of ``olm_top``, and its output ``dp_rst_n``
clears the datapath flops. Some registers that only the system reset clears sample those flops
in the next cycle: the event and slot boundary registers of ``olm_ingress``, the output register
of ``olm_apply_fifo_out`` and the event inputs of ``olm_regs``. This crossing is timed, and the
RTL keeps it. The path from the clock pin of the soft reset register through the clear arc of
the synchronizer, the reset tree and the clear arcs of the datapath flops to the data pins of
those registers is checked for setup and hold at both corners, as a register-to-register path
with no exception. Setup makes a system reset register take the cleared value at the edge after
the one that sets the soft reset, and hold keeps the clear from reaching it before that first
edge has passed, which is the order in which the RTL simulates.

OpenSTA leaves clear and preset arcs out unless ``sta::set_preset_clr_arcs_enabled`` is set.
``syn/platform.tcl`` sets it, and the flow sources that script (``PLATFORM_TCL``) in every
OpenROAD step before the design is read, so placement, clock tree synthesis, repair, the hook
``syn/cts_timing.tcl`` and the layout report all time these paths. ``syn/report.tcl`` sets it for
the timing after synthesis. There the reset nets have no buffers yet, and one cell drives every
clear pin of a reset (20,620 pins of ``dp_rst_n`` in the reduced ``olm_top``), which would put
tens of nanoseconds on every path through a clear arc. The timing after synthesis therefore
takes each cell that drives an asynchronous pin as ideal, with no delay and no transition, as
it takes the clock, and its report lists those cells. Placement buffers the reset nets, and
from then on they are timed with their buffers.

In ``olm_top`` the port ``rst_n`` is the external reset, and paths from it through the clear
and preset arcs are false paths in the SDC. Its assertion clears the registers of both resets
at once and asynchronously, so no input budget describes it, and no state taken while it is low
is used. Its release reaches only the two synchronizers. The exception leaves the soft reset's
path timed, and a unit laid out alone is not affected, as its ``rst_n`` stands for
``dp_rst_n``.

Paths from the soft reset through clear arcs into datapath registers and into registers without
a reset are timed as well. Those registers are held in reset, or their contents are not read
after a reset, when such a path arrives, so the check is pessimistic there.

A unit laid out alone with a second reset input takes the datapath reset at ``rst_n``, which
stands for ``dp_rst_n``, and the system reset at ``sys_rst_n`` (``olm_ingress``) or
``out_rst_n`` (``olm_ulapply``, ``olm_dlapply``). Its path starts at ``rst_n`` with the port
budgets above. The timing report of ``make synth`` ends with the worst setup and hold path of
this crossing at each corner, and the layout report gives their slacks (``reset crossing``
lines) and the paths in full. Both reports stop with an error when the asynchronous pins are
driven from two or more ports or registers and neither pair of resets is found.
``syn/layout_summary.py`` fails a run whose report does not show the arcs enabled, or whose
crossing has a negative slack.

Results
-------

Every run below used the default configuration, 16 layers and 64 antennas. Cells and area are
those of ``synth_stat.txt`` for the whole hierarchy and include the macros. Wall times and Yosys
memory are those of the flow's logs.

The rows of ``olm_gram``, ``olm_inv``, ``olm_dlapply`` and ``olm_wform`` read the final RTL of this
branch. Each was run by ``make synth DESIGN_TOP=<top> NUM_CORES=2``, one top at a time, while a
full-size run of ``olm_top`` shared the 8 cores, so their wall times are longer than on an idle
machine. Their timing peak memory is the largest resident size of one process, as
``/usr/bin/time`` reports it. The other rows are earlier runs, whose peak memory was sampled every
5 s over all processes of the run. The runs of ``olm_top`` and ``olm_ulapply`` overlapped with
other runs, two or three at a time.

.. list-table::
   :header-rows: 1

   * - top
     - cells
     - area (um^2)
     - macros
     - setup slack at ``WC``
     - total negative slack at ``WC``
     - hold slack at ``BC``
     - Yosys wall time
     - Yosys peak memory
     - timing wall time
     - timing peak memory
   * - ``olm_gram``
     - 676,274
     - 91,238
     - 46 ``fakeregfile_32x46``
     - 33.4
     - 0.0
     - 4.3
     - 4 min 20 s
     - 0.32 GB
     - 52 s
     - 0.97 GB
   * - ``olm_inv``
     - 1,922,348
     - 274,635
     - 34 ``fakeregfile_32x46``
     - 730.5
     - 0.0
     - -2.3
     - 29 min 2 s
     - 0.99 GB
     - 2 min 33 s
     - 4.81 GB
   * - ``olm_dlapply``
     - 4,637,524
     - 615,579
     - 9 ``fakeram7_256x256``
     - 878.9
     - 0.0
     - -1.9
     - 40 min 18 s
     - 1.92 GB
     - 2 min 28 s
     - 3.28 GB
   * - ``olm_wform``
     - 1,834,571
     - 240,054
     - 154 ``fakeregfile_32x46``
     - 487.3
     - 0.0
     - -1.9
     - 42 min 37 s
     - 3.00 GB
     - 1 min 31 s
     - below 3.00 GB
   * - ``olm_wform`` (before register copies)
     - 1,606,805
     - 211,571
     - 154 ``fakeregfile_32x46``
     - -1,407.1
     - -302,880.4
     - -2.0
     - 25 min 41 s
     - 2.32 GB
     - 59 s
     - 1.22 GB
   * - ``olm_ulapply``
     - 4,469,212
     - 599,572
     - 10 ``fakeram7_256x256``
     - 680.5
     - 0.0
     - 1.3
     - 53 min 4 s
     - 2.06 GB
     - about 1 min 40 s
     - 2.84 GB
   * - ``olm_top`` (full block, commit ``0a288fa``)
     - about 14.3 million
     - 2,279,548
     - 147 ``fakeram7_256x256``, 277 ``fakeregfile_32x46``, 24 ``fakeregfile_128x64``
     - 895.4
     - 0.0
     - -2.3
     - 2 h 54 min 41 s
     - 6.04 GB
     - about 9 min
     - not measured, 9.6 GB resident after 5 min
   * - ``olm_top`` (full block, commit ``b65585e``)
     - about 14.3 million
     - 2,164,562
     - 107 ``fakeram7_256x256``, 264 ``fakeregfile_32x46``
     - 639.8
     - 0.0
     - -2.3
     - 2 h 46 min 4 s
     - 7.48 GB
     - 8 min 9 s
     - 14.4 GB
   * - ``olm_top`` (full block, earlier RTL, see below)
     - about 13.7 million
     - 2,079,689
     - 107 ``fakeram7_256x256``, 234 ``fakeregfile_32x46``
     - 308.5
     - 0.0
     - -2.3
     - 2 h 9 min 53 s
     - 6.16 GB
     - about 2 min
     - 13.5 GB
   * - ``olm_top`` (uplink units only, see below)
     - 8,842,599
     - 1,332,350
     - 58 ``fakeram7_256x256``, 234 ``fakeregfile_32x46``
     - -1,403.8
     - -309,848.1
     - -2.3
     - 1 h 31 min 3 s
     - 4.66 GB
     - about 6 min
     - 6.7 GB

The ``olm_top`` (full block, commit ``0a288fa``) row was measured by ``make synth
DESIGN_TOP=olm_top NUM_CORES=3`` on the RTL of that commit, which is the RTL of release 1.1 with
the four modules split out after it (``olm_seq_dispatch``, ``olm_wstore_port``,
``olm_wstore_dl_switch`` and ``olm_apply_scale_lane``), and includes the three changes that the
``b65585e`` row below leaves out. It ran beside two layouts and the proofs and tests of other
work. Because the scale stage is now one module per layer, ABC maps one lane per parameter set
instead of the whole stage, and the run reached the end of ABC in about 2 h 45 min where the run
of ``cd188fb`` had not passed ``olm_dlapply_array`` after 4 h 28 min. The worst setup path is in
the exponent bound of ``olm_wform`` (from ``u_input/u_bound/x_im[1][25]`` to
``u_input/u_bound/im_lo[9][35]``, depth 39, longest stage 99.5 ps), and the scale multiply of
``olm_dlapply`` is no longer among the 20 worst paths. The ports (``clk_io``) have +1,601.1 ps.
The hold slack is the register that drives the write data of an ``olm_inv_out`` pair macro with
ideal clocks (``u_inv/u_out/s2_entry[0]`` to ``wdata_in[0]``), the case described under Hold.
The timing step was not run under ``/usr/bin/time``, so its wall time is taken from the process
list and its peak memory was not measured.

``make synth DESIGN_TOP=olm_top NUM_CORES=2`` was started twice on the RTL of commit ``8d297a7``,
which has the K-best search and the per-direction retire change, and neither run finished. The
first was stopped after 51 minutes, in the optimisation after technology mapping at 11.7 GB, to
leave memory to tests. The second ran for 2 h 57 min beside tests and a CI run, at about 11.3 GiB,
and was stopped while ABC mapped its 76th module (``olm_ulapply_array``), after the modules of
``olm_kbest`` had taken about an hour of it, so that the final CI run had the machine. The
full-size timing of ``olm_top`` is therefore still that of ``0a288fa``.

The ``olm_top`` (full block, commit ``b65585e``) row was measured by ``make synth
DESIGN_TOP=olm_top NUM_CORES=3`` on the whole block at 16 layers and 64 antennas, on the RTL
after the configuration struct, the register copies near the RAM macros and the 32-bit Gram and
inverse rows, beside layout runs, a reduced synthesis of ``olm_top`` and test runs. Three RTL
changes came after it, which the ``0a288fa`` row includes: the pivot threshold product of
``olm_inv`` one bit wider (48 bits), the events that ``olm_regs`` drops in the completion cycle of
a soft reset write, and the H reads of the padding steps of ``olm_wform_compute``, which are
constant at full size. The worst path is the scale multiply of ``olm_dlapply`` (from
``acc_scale[262]`` to ``u_scale.g_layer[19].part_lo_im[43]``, depth 43, longest stage 124.7 ps),
and no stage of 300 ps or more remains among the 20 worst paths. The hold slack is a register
that drives the write data of an ``olm_inv_out`` pair macro, with ideal clocks, the case described
under Hold. The timing peak memory is the largest resident size of the run's processes (OpenSTA).

The ``olm_top`` (full block, earlier RTL) row was measured by ``make synth NUM_CORES=2`` on the whole block
with both weight banks and ``olm_dlapply``, at 16 layers and 64 antennas. It read the RTL after
the register copies of ``olm_wform`` and before the changes that the rows of ``olm_gram``,
``olm_inv``, ``olm_dlapply`` and ``olm_wform`` include: the read-ahead of the weight rows and the
exponent bound pipeline of ``olm_wform``, the shared modules of the two apply units and of the
two ingress streams, the direction of CE drops and the two-cycle delay of allocation writes. Yosys
reports the cell count in rounded form for the whole hierarchy. Its timing peak memory is the
largest resident size of one process of the run (OpenSTA), as ``/usr/bin/time`` reports it.

The ``olm_top`` (uplink units only) row was measured by ``make synth`` on a top that did not yet instantiate the
downlink bank and ``olm_dlapply``, with ``olm_gram`` and ``olm_wform`` before their downlink
programs. That run and the row ``olm_wform`` (before register copies) read ``olm_wform`` before
its control and coefficient registers were copied near their loads. The netlist of that
``olm_wform`` run was made before ``syn/module_names.tcl`` and the OpenSTA report were added to
the flow, with the same synthesis settings otherwise. Its modules were then renamed by the same
script and the netlist timed by the current ``syn/report.tcl``, and its row gives that timing. The
``olm_ulapply`` row was measured by ``make synth DESIGN_TOP=olm_ulapply NUM_CORES=2`` on the RTL
sized from the configuration struct, with the weight buffer, scale stage and adder tree shared
with olm_dlapply in ``rtl/apply`` (commit ``1498218``), beside a layout run and other builds. Its
timing peak memory is the largest resident size of the whole run, as ``/usr/bin/time`` reports
it, and its timing wall time is the run's total less the Yosys time.

The worst setup slack of ``olm_wform`` before register copies is the same with and without the
model of ``olm_cmul3``, but its total negative slack is -340,653.8 when the netlist is timed flat.
The model's input constraints do not depend on the input slew, and a few multiplier inputs of
``olm_wform_mac`` are driven with a slew of over 1 ns in that netlist.

Worst paths
-----------

Logic depth counts the cells between the start and end registers or ports. The longest stage is
the largest delay of one cell into its load, and a stage over about 300 ps is a net that
synthesis left with a small driver (see Flow).

.. list-table::
   :header-rows: 1

   * - top
     - start
     - end
     - depth
     - longest stage
     - slack at ``WC``
   * - ``olm_gram``
     - ``load_ptr``
     - output ``cmd_ready``
     - 4
     - 1,499.4
     - 33.4
   * - ``olm_gram``
     - ``run``
     - ``run_tag[10]``
     - 7
     - 1,497.0
     - 226.5
   * - ``olm_gram``, ``olm_cmul3`` alone
     - ``b_dif[16]``
     - ``k2_hi[22]``
     - 23
     - 89.0
     - 1,561.8
   * - ``olm_inv``
     - input ``ainv_ready``
     - ``u_out.head_pair[2]``
     - 4
     - 1,095.9
     - 730.5
   * - ``olm_inv``
     - ``phase[0]``
     - ``u_dp.g_row[10].g_work.u_work_ram.rdata[231]``
     - 18
     - 857.5
     - 783.2
   * - ``olm_inv``
     - input ``ainv_ready``
     - ``u_out.u_pair_ram`` macro ``ren_in``
     - 5
     - 1,109.3
     - 842.4
   * - ``olm_inv``
     - input ``pivot_thr[16]``
     - ``u_dp.in2_tnum[43]``
     - 29
     - 542.6
     - 860.0
   * - ``olm_inv``
     - ``u_dp.g_re2[2]``
     - ``u_dp.g_coef[0].u_coef.p_re1[47]``
     - 35
     - 113.8
     - 992.3
   * - ``olm_inv``, ``olm_inv_lane`` alone
     - ``x_re4[77]``
     - ``scale5[4]``
     - 37
     - 100.8
     - 802.9
   * - ``olm_dlapply``
     - ``acc_scale[10]``
     - ``g_scale[0].u_scale.g_layer[2].part_hi_re[43]`` (scale multiply)
     - 35
     - 130.4
     - 878.9
   * - ``olm_dlapply``
     - ``u_array.g_ant[31].u_tree_re.g_level[1].g_node[2].sum[1]``
     - ``u_array.g_ant[31].u_tree_re.out_data[35]``
     - 29
     - 102.9
     - 1,283.5
   * - ``olm_dlapply``, ``olm_cmul3`` alone
     - ``b_dif[16]``
     - ``k2_hi[22]``
     - 23
     - 89.0
     - 1,561.8
   * - ``olm_wform``
     - input ``ctrl[3]`` (``dl_power``)
     - ``u_power.product[45]`` (power scale product)
     - 38
     - 542.6
     - 487.3
   * - ``olm_wform``
     - ``u_result.read_row[2]``
     - ``u_result.read_row[2]``
     - 2
     - 1,466.7
     - 760.0
   * - ``olm_wform``
     - ``u_bound.x_im[0][98]``
     - ``u_bound.im_lo[0][182]`` (partial product of a square)
     - 39
     - 100.8
     - 831.5
   * - ``olm_wform``
     - ``u_result.head``
     - output ``dl_cm_hdr[11]``
     - 7
     - 769.0
     - 883.1
   * - ``olm_wform``
     - ``u_result.read_row[1]``
     - ``u_result.u_rows`` macro ``raddr_in[1]``
     - 1
     - 1,465.1
     - 1,084.1
   * - ``olm_ulapply``
     - ``stage_q[188]``
     - ``u_scale.g_layer[0].part_lo_re[45]`` (scale multiply)
     - 41
     - 87.9
     - 680.5
   * - ``olm_ulapply``
     - ``u_array.g_layer[14].u_tree_re.g_level[1].g_node[5].sum[2]``
     - ``u_array.g_layer[14].u_tree_re.g_level[3].g_node[1].sum[31]``
     - 33
     - 92.8
     - 1,075.5
   * - ``olm_ulapply``, ``olm_cmul3`` alone
     - ``b_dif[16]``
     - ``k2_hi[22]``
     - 23
     - 89.0
     - 1,561.8

The first paths of ``olm_gram`` are control registers whose nets reach the RAM wrappers and
other modules (``load_ptr`` drives 48 loads from an ``INVx1``). In ``olm_inv`` the worst paths
start at the input ``ainv_ready``, which selects the next row pair of ``olm_inv_out`` and the read
of its macros. The input delay of 542.6 ps stands in for ``olm_wform``, which drives
``ainv_ready`` from registers. The program counter phase into the row store read registers and the
coefficient multiply follow, all with over 730 ps of slack. In ``olm_dlapply`` the scale multiply
of ``olm_ulapply_scale`` is the worst path, now without a long stage, and the adder trees have over
1,280 ps of slack. An earlier run of ``olm_dlapply``, before its power scale and shift were
registered in four copies of 8 antennas each, had its worst path from the lane register that
selects the group's power scale into the scale multiply, depth 37, longest stage 655.4, slack
63.6. In ``olm_ulapply`` at 16 layers the scale multiply of ``olm_apply_scale`` is the worst
path, and the adder tree stages have over 1,070 ps of slack.

The final ``olm_wform`` has no failing path. Its worst path runs from the input ``ctrl``
(``dl_power``, static while jobs run) into the power scale product of ``olm_wform_power``. The
ready inputs of the commit ports no longer reach the weight row macros. The read address register
``read_row`` of ``olm_wform_result`` drives the 45 macros from a small driver, a stage of about
1,465 ps that placement must buffer, and keeps over 750 ps of slack. Every stage of the exponent
bound pipeline (``olm_wform_bound``) has over 830 ps of slack. The bound pipeline and the skid
register add about 149,000 cells and 18,000 um^2 to the earlier run with register copies
(see Failing paths). The timing peak memory of this run was not separated from that of Yosys.

The full ``olm_top`` has no failing path. Its worst path starts at ``load_ptr`` of ``olm_gram``
and ends in the Gram dispatch lane of ``olm_seq`` (``fetch_ptr``), depth 10, slack 308.5, with
one stage of 1,504.7 ps, an ``INVx1`` that drives 50 loads across the module boundary. The next
paths start at the same register and end in ``olm_gram`` and ``olm_seq``, and the first path of
another start runs from ``ainv_ptr`` of ``olm_wform`` into the output pair register of
``olm_inv`` (slack 393.7) and into the read enable of its macros (slack 505.3). In the
uplink-only ``olm_top`` every path with negative setup slack lies in ``olm_wform`` and is one of
the ``olm_wform`` paths listed below, with the same depth and long stage. The worst path outside
``olm_wform`` was the same ``load_ptr`` path, slack 286.6.

Failing paths
-------------

These paths had negative setup slack at ``WC`` in the run of ``olm_wform`` before register
copies, and the same paths fail in the ``olm_top`` (uplink units only) row. Each is the worst path to its register bus
or macro pin, and every failing bus of that run is listed. The other runs have none. The clock is
not relaxed and no exception covers them.

.. list-table::
   :header-rows: 1

   * - unit
     - start
     - end
     - depth
     - longest stage
     - slack at ``WC``
   * - ``olm_wform``
     - ``run_half``
     - ``half_state[2]``
     - 4
     - 2,960.8
     - -1,407.1
   * - ``olm_wform``
     - ``u_load.wr_row[2]``
     - ``u_load.wr_row[2]``
     - 2
     - 2,964.3
     - -1,247.2
   * - ``olm_wform``
     - ``run_step[2]``
     - ``run_step[2]``
     - 3
     - 2,965.1
     - -1,191.6
   * - ``olm_wform``
     - ``run_step[0]``
     - ``op_step[0]``
     - 1
     - 2,968.4
     - -954.8
   * - ``olm_wform``
     - ``run_step[0]``
     - H copy macros ``raddr_in`` (``g_parity[0].g_half[0].u_hram``)
     - 1
     - 2,968.4
     - -408.1
   * - ``olm_wform``
     - ``u_load.wr_row[2]``
     - H copy macros ``waddr_in`` (``g_parity[0].g_half[0].u_hram``)
     - 1
     - 2,964.3
     - -391.1
   * - ``olm_wform``
     - ``run``
     - ``u_result.buf_cmd[0][104]``
     - 11
     - 1,767.5
     - -218.2
   * - ``olm_wform``
     - ``run``
     - ``u_result.busy[0]``
     - 11
     - 1,767.5
     - -196.3
   * - ``olm_wform``
     - ``run``
     - ``u_result.alloc_rbuf``
     - 10
     - 1,767.5
     - -180.3
   * - ``olm_wform``
     - ``run``
     - ``run_tag[48]``
     - 7
     - 1,767.5
     - -67.5
   * - ``olm_wform``
     - ``run``
     - ``run_abuf``
     - 8
     - 1,767.5
     - -66.4
   * - ``olm_wform``
     - ``run``
     - ``run_layers[0]``
     - 7
     - 1,767.5
     - -64.7
   * - ``olm_wform``
     - ``run``
     - ``run_row[3]``
     - 8
     - 1,767.5
     - -63.6
   * - ``olm_wform``
     - ``run``
     - ``compute_abuf``
     - 7
     - 1,767.5
     - -53.5
   * - ``olm_wform``
     - ``run``
     - ``compute_ptr``
     - 7
     - 1,767.5
     - -53.2
   * - ``olm_wform``
     - ``run``
     - ``run_half``
     - 7
     - 1,767.5
     - -30.3


Every failing path of ``olm_wform`` has a short depth and one long stage. ``run_half``,
``run_step`` and ``u_load.wr_row`` each drive the addresses of the four H copies, 92 macro pins,
from an ``INVx1``, and ``run`` drives 115 loads in ``olm_wform`` and ``olm_wform_result`` from
an ``INVx2``.
A buffer tree at placement would remove most of this delay. It was tried on the same netlist with
OpenROAD's ``repair_design`` before placement, outside ``make synth``. That sized 54 cells and
added no buffers, and the worst setup slack became -114.0 (total -16,695.0). The path left is
``op_step[0]`` through one ``AOI21x1`` that drives 384 loads, the coefficient fanned out to the
64 multipliers of ``olm_wform_mac``, into ``u_mac.g_layer[1].g_ant[*].u_cmul.a_sum[24]``.

The RTL of ``olm_wform`` was changed after these runs. The H copy read and write addresses, the
``A^-1`` read address and the coefficients are registered in local copies near their loads, each
multiplier group has its own accumulator control registers, and the result buffer allocation is
registered in ``olm_wform_result``. Synthesized again by ``make synth DESIGN_TOP=olm_wform
NUM_CORES=2``, that RTL had no failing path (1,685,317 cells, 221,902 um^2, worst setup slack
484.3, hold -2.0). Its worst path ran from the input ``cm_row_ready`` to the read enable of the
weight row macros in ``olm_wform_result``, depth 5, a net that placement must buffer because it
reaches 45 macros. The weight row read is now started from registers one row ahead of the commit
port, and the row ``olm_wform`` above reads that RTL.

Hold
----

The negative hold slack of ``olm_inv`` (-2.3), ``olm_dlapply`` (-1.9) and ``olm_wform`` (-2.0)
is a register driving the write data of a RAM macro directly, with 50 ps of macro hold time
against an ideal clock. The flow repairs hold after clock tree synthesis, so it is not a case for
the RTL.

Not measured
------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - ``make pnr`` on ``olm_top``
     - not run. It is over 40,000 cells at full size and at ``CFG_REDUCED`` (see Layout).
   * - layout of ``olm_wstore_dl``
     - not run. It is 95,691 cells at full size and 60,746 at ``CFG_REDUCED``, most of them its
       switch table of 69 groups, which the carrier sizes.
   * - ``make pnr`` on ``olm_inv``, ``olm_wform``, ``olm_ulapply`` and ``olm_dlapply`` at
       ``CFG_REDUCED``
     - not run. ``olm_inv``, ``olm_dlapply`` and ``olm_wform`` stay over 40,000 cells with their
       blocks as macros. Of their submodules, ``olm_inv_out``, ``olm_inv_pivot`` and the downlink
       ``olm_apply_scale_lane`` are laid out alone (Runs on the RTL of ``0a288fa``), and
       ``olm_inv_dp``, ``olm_inv_coef`` and ``olm_wform_compute`` are not. ``olm_ulapply`` was
       started twice and not finished (see Layouts one level down).
   * - ``make pnr`` on ``olm_apply_tree`` (``ul`` and ``dl``) and on ``olm_cmul3`` (``coef``)
     - not run. The detailed routers of the units needed the memory of the machine (see Runs
       with hardened blocks). ``olm_inv_lane`` and ``olm_apply_tree`` (``ul_reduced``) are laid
       out (see Layouts one level down).
   * - detailed routing, extracted timing and ``make gate`` of ``olm_gram`` at ``CFG_REDUCED``
     - not finished. The detailed router peaked at 12.0 GiB and was stopped after its first
       iteration (see Runs with hardened blocks).
   * - detailed routing, extracted timing and ``make gate`` of the full-size ``olm_wstore``
     - not finished. The detailed router needs over 10 GB, more than the machine had free beside
       other work (see Runs). The bank is laid out at ``CFG_REDUCED`` instead.
   * - slot boundary paths from ``olm_ingress`` through ``olm_alloc`` into ``olm_regs``
     - timed only before placement, in the synthesized ``olm_top``. The swap and carry events of
       ``olm_alloc`` are raised in the boundary cycle, so they reach the status bits and counters of
       ``olm_regs`` combinationally from the slot compare of the ingress register. A swap also
       holds a window transfer of ``olm_regs`` in its wait state, a second combinational path into
       the APB ready and the window read. Neither path has been timed on a layout.
   * - a boundary between two units on a layout
     - not run. The ports of a unit are timed from the clock at one of its own registers (see
       Constraints), which stands for a neighbouring unit with a tree of the same depth.
   * - register copies near the RAM macros after synthesis
     - checked in ``olm_gram``, ``olm_inv_out``, ``olm_wform`` and ``olm_wstore`` only. Each copy and
       the register it copies carry ``(* keep *)``, because Yosys merges them otherwise.

``olm_apply_tree`` is named in ``OLM_TIMING_MODELS`` but is below the size at which Yosys keeps
a module, so it is flattened into ``olm_ulapply_array`` and ``olm_dlapply_array`` and mapped once
for each of its instances there. ABC spends about 15 minutes on ``olm_ulapply_array`` for that
reason. Keeping it (``SYNTH_KEEP_MODULES``) would map it once, but that setting has not been
tried.

Layout
------

``make pnr PNR_TOP=<module>`` runs the flow from synthesis to ``finish`` on one module, with the
configuration and constraints of ``make synth``, in ``build/pnr/<module>/``. The core is sized
for 40% utilization (``CORE_UTILIZATION``) at an aspect ratio of 1, and global placement aims at
a density of 0.60. Macros are placed by the flow's macro placer with a 2 um halo, except in
the full-size ``olm_hbuf``, in ``olm_wstore`` and in the two output FIFOs, which have floorplans
of their own (see below). The power grid has M1 and M2 rails and M5 and M6 stripes, and every macro is connected from its M4 pins to M5 inside its halo. The false path on the asynchronous
pins is lifted before clock tree synthesis (see Constraints). After the flow's final report,
``syn/layout_report.tcl`` writes ``reports/asap7/<module>/<variant>/olm_layout.rpt``.

``make pnr`` ends with ``syn/layout_summary.py``, which reads that report and the logs of the
flow's steps and prints the figures below. It fails when the report lacks a line that it needs
or a line holds no number, when the log of floorplan, global placement, clock tree synthesis,
global routing, detailed routing or the final report is missing, when a step log has no wall
time (the step did not end) or records that the step exited with an error or was killed, and
when a net is left unrouted, a router DRC violation is left, a port lacks a minimum or a maximum
delay or any slack is negative, a slack printed as -0.0 included. Recovery and removal may be
reported as none only in a block without asynchronous pins.

.. list-table::
   :header-rows: 1

   * - figure
     - definition
   * - cells
     - logic cells of the routed block, without fill, tap and decap cells
   * - area, utilization
     - area of the logic cells and macros, and its share of the core area
   * - routed nets
     - signal nets with two or more pins that have a routed wire, of all such nets
   * - DRC
     - violations left in the detailed router's last report (``5_route_drc.rpt``)
   * - port delays
     - input ports other than the clock and output ports without a minimum or a maximum delay
       in the constraints at the end of the flow, as ``write_sdc`` gives them
   * - setup, recovery
     - worst slack of the setup checks (output ports included) and of the recovery checks, at
       ``WC`` and at ``BC``, with the extracted parasitics
   * - hold, removal
     - worst slack of the hold checks (output ports included) and of the removal checks, at
       ``WC`` and at ``BC``, with the extracted parasitics
   * - run time, memory
     - the sum of the wall times that the flow's steps log, and the largest peak memory of one
       step (runs before the summary script: wall time of ``make pnr`` and peak resident memory
       of its largest process)

Layout takes about an hour for 30,000 cells, and 60,000 cells need about 18 GB on ASAP7. A unit
of 40,000 cells or fewer is laid out at full size, and a larger one at the reduced configuration
``CFG_REDUCED`` (8 antennas, 4 per beat, 2 layers), selected with
``VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" FLOW_VARIANT=reduced``. The full-size figures
below are those of ``make synth DESIGN_TOP=<unit>``, taken before placement, on the
RTL of commit ``919db91``, except the last five rows, which are those of Results.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um^2)
     - macros
     - setup slack at ``WC``
     - hold slack at ``BC``
     - laid out at
   * - ``olm_hbuf``
     - 6,770
     - 22,885.0
     - 8 ``fakeram7_256x256``
     - 1,524.8
     - 4.3
     - reduced configuration, with ``olm_ingress``
   * - ``olm_regs``
     - 8,960
     - 1,258.2
     - none
     - 1,103.1
     - 36.3
     - full size
   * - ``olm_seq``
     - 15,711
     - 2,229.1
     - none
     - 1,410.9
     - 36.4
     - full size
   * - ``olm_wstore`` (one bank)
     - 27,924
     - 113,289.5
     - 40 ``fakeram7_256x256``
     - 894.2
     - 4.3
     - full size
   * - ``olm_ingress``
     - 44,097
     - 7,275.0
     - none
     - 1,274.7
     - 30.8
     - reduced configuration
   * - ``olm_alloc``
     - 113,814
     - 14,662.8
     - none
     - 1,480.1
     - 33.6
     - reduced configuration
   * - ``olm_gram``
     - 676,274
     - 91,238
     - 46 ``fakeregfile_32x46``
     - 33.4
     - 4.3
     - reduced configuration
   * - ``olm_wform``
     - 1,834,571
     - 240,054
     - 154 ``fakeregfile_32x46``
     - 487.3
     - -1.9
     - reduced configuration
   * - ``olm_inv``
     - 1,922,348
     - 274,635
     - 34 ``fakeregfile_32x46``
     - 730.5
     - -2.3
     - reduced configuration
   * - ``olm_ulapply``
     - 4,484,187
     - 601,161
     - 10 ``fakeram7_256x256``
     - 903.9
     - 1.3
     - reduced configuration
   * - ``olm_dlapply``
     - 4,637,524
     - 615,579
     - 9 ``fakeram7_256x256``
     - 878.9
     - -1.9
     - reduced configuration

The units were then synthesized at ``CFG_REDUCED`` by ``make synth DESIGN_TOP=<unit>
NUM_CORES=2 VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" FLOW_VARIANT=reduced``, each on this
branch merged with the branch that sizes it from the configuration: ``h-front`` at ``ef79a72``
(``olm_hbuf``, ``olm_ingress``, ``olm_alloc``), ``h-wform`` at ``6359d83`` (``olm_wstore``,
``olm_wform``), ``h-graminv`` at ``5978332`` (``olm_gram``, ``olm_inv``) and ``h-apply`` at
``8063dde`` (``olm_ulapply``, ``olm_dlapply``). Arrays of 4,096 bits or less become flops at this
size.

.. list-table::
   :header-rows: 1

   * - unit at ``CFG_REDUCED``
     - cells
     - area (um^2)
     - macros
     - setup slack at ``WC``
     - hold slack at ``BC``
   * - ``olm_hbuf``
     - 591
     - 1,607.2
     - 1 ``fakeram7_64x256``
     - 1,487.9
     - 4.3
   * - ``olm_wstore``
     - 14,210
     - 4,658.3
     - 1 ``fakeram7_256x256``
     - 1,358.1
     - 4.3
   * - ``olm_ingress``
     - 16,592
     - 2,534.7
     - none
     - 1,321.6
     - 30.8
   * - ``olm_gram``
     - 81,622
     - 10,660.2
     - none
     - 1,673.6
     - 30.8
   * - ``olm_ulapply``
     - 97,586
     - 17,973.6
     - 1 ``fakeram7_256x256``
     - 1,212.1
     - 1.4
   * - ``olm_alloc``
     - 112,549
     - 14,690.9
     - none
     - 1,192.9
     - 33.6
   * - ``olm_dlapply``
     - 115,440
     - 20,153.3
     - 2 ``fakeram7_256x256``
     - 1,270.5
     - -1.9
   * - ``olm_inv``
     - 187,690
     - 24,409.6
     - none
     - 856.9
     - 30.8
   * - ``olm_wform``
     - 385,535
     - 49,846.1
     - none
     - 800.5
     - 30.8

Of the units over 40,000 cells at full size, only ``olm_ingress`` (with ``olm_hbuf``) comes under
that count at ``CFG_REDUCED``. The datapath units stay between 81,622 and 385,535 cells
(``olm_gram``, for example, still holds 8 ``olm_cmul3`` multipliers of 7,396 cells each), and
``olm_alloc`` does not shrink, as its tables are sized by the carrier (its groups and PRBs) and
not by antennas or layers (release 1.0; release 1.1 keeps them in register files, at 7,623
cells). None of these six can be laid out under the rule of 40,000 cells, and
at about 18 GB for 60,000 cells none of them fits the memory of this machine. The datapath units
are therefore laid out one level down, with their repeated modules hardened as blocks (see
Hardened blocks).

``olm_ingress`` and ``olm_hbuf`` are separate modules in ``olm_top`` and are laid out apart.
Together they hold 50,867 cells at full size, so the pair is laid out at ``CFG_REDUCED``. The
four full-size runs of ``olm_hbuf`` are kept below as they were run. The synthesis runs above
took under a minute each for ``olm_hbuf``, ``olm_regs``, ``olm_seq`` and ``olm_ingress``,
2 min 9 s for ``olm_wstore`` and 5 min 38 s for ``olm_alloc``, with at most 0.8 GB.

H buffer floorplan
~~~~~~~~~~~~~~~~~~

``olm_hbuf`` is eight macros and little logic, and each macro has its 523 signal pins on one
edge, on M4. Of its 3,100 ports, 1,024 write data inputs reach macro pins through no logic, and
2,048 read data outputs leave 1,024 registers that are loaded from the macros through a row mux.
Its floorplan is set in ``syn/config.mk`` for that top alone:

- a die of 164.16 x 371.52 um with the core 1.08 um inside it (``DIE_AREA``, ``CORE_AREA``),
- the macros placed by ``syn/hbuf_macros.tcl`` in two columns of four, the left column in R0 and
  the right one mirrored (MY), so that every pin faces a die edge across a channel of 40 um,
- the two macros of one column slice, which hold the same data bits for both halves of the
  address range, stacked next to each other, because they share write data and a read mux,
- the ports kept to the left and right edges (``PLACE_PINS_ARGS``), next to the macro pins,
- rows ending 5 um from the macros (``MACRO_ROWS_HALO_X``), so that the pins can escape on M4
  before they meet cells, and 2 um above and below them,
- macro origins on the M4 track grid, so that every pin lies on a track.

Its ports are timed like those of every unit, from the clock at one of its registers.

At ``CFG_REDUCED`` the H buffer is one ``fakeram7_64x256`` and 591 cells. That variant
(``FLOW_VARIANT=reduced``) takes the floorplan of the other units: 40% utilization, the macro
placer and ports on every edge.

Weight bank floorplan
~~~~~~~~~~~~~~~~~~~~~

One ``olm_wstore`` bank is 40 ``fakeram7_256x256`` in eight slices of 256 bits, each slice five
macros deep. The five macros of a slice share 256 write data bits and feed one read mux into
256 output registers, and each has its 523 signal pins on one edge, on M4. Its floorplan is set
in ``syn/config.mk``:

- a die of 532.224 x 481.68 um with the core 1.08 um inside it,
- the macros placed by ``syn/wstore_macros.tcl`` in eight columns, one slice each, stacked at a
  pitch of 88.56 um from 21.6 um,
- the columns in pairs, the left one in R0 and the right one mirrored (MY), so that the pins of
  a pair face away from each other, with channels of 45 um between pairs and about 30 um at the
  left and right die edges,
- 17.3 um between the backs of a pair, which leaves rows for the repeaters that placement puts
  over the macros,
- rows ending 5 um from the macros at their sides, and macro origins on the M4 track grid.

The ports are placed by the flow on every edge. The first run used the macro placer at 40%
utilization, which packed the macros into rows and columns 4 um apart with many pins facing a
neighbour across that gap, and it failed in detailed placement (see Runs).

At ``CFG_REDUCED`` a bank is one ``fakeram7_256x256``, which ``syn/wstore_reduced_macros.tcl``
places at the left core edge, mirrored (MY) so that its pins face the logic, with rows ending
5 um from it. Placed by the macro placer in the corner with its pins toward the die edge, every
net of the macro crossed it on M6, the one horizontal layer free above it, and global routing
did not converge (see Runs with hardened blocks).

Output FIFO floorplans
~~~~~~~~~~~~~~~~~~~~~~

The output FIFOs of the two apply units are laid out alone, each through a wrapper in ``syn/``
that sets its entry type as its parent does (``olm_ulapply_fifo_wrapper`` and
``olm_dlapply_fifo_wrapper``). ``syn/config.mk`` reads a wrapper only when it is the top. Their
RAMs are ``fakeram7_256x256`` with every pin on one edge, and the macro placer packed them about
4 um apart with pins facing a neighbour (see Layouts of the output FIFOs), so both have
floorplans of their own at both sizes:

.. list-table::
   :header-rows: 1

   * - FIFO
     - die at full size (um)
     - die at ``CFG_REDUCED`` (um)
     - placement
   * - uplink
     - 336.96 x 216.0, 10 macros
     - 144.288 x 216.0, 4 macros
     - one column for each 256 bits of an entry, holding the two banks, which share write data
       and a read mux (``syn/ulapply_fifo_macros.tcl``)
   * - downlink
     - 207.792 x 304.56, 9 macros
     - 80.352 x 216.0, 2 macros
     - columns of up to three, each macro 256 bits of the two halves of a subcarrier
       (``syn/dlapply_fifo_macros.tcl``)

The first column stands in R0 with its pins toward the left die edge, and the other columns are
mirrored in turn, so that their pin edges face each other in pairs across channels of about
45 um and their backs stand 17.3 um apart. The core is 1.08 um inside the die, rows end 5 um from
the macros, macro origins lie on the M4 track grid, and the flow places the ports on every edge.

Hardened blocks
~~~~~~~~~~~~~~~

The datapath units are laid out one level down, as blocks inside blocks. Their repeated
arithmetic modules are hardened with the flow's hierarchical mode: each is laid out alone, and
an abstract of the routed block then stands in for it as a macro in its parent. The abstract is
written by the flow's ``generate_abstract`` step and holds a LEF view and a Liberty timing model
at each corner, with the setup and hold of every input and the clock-to-output delay of every
output from the block's clock pin, its own clock tree included.

.. code-block:: sh

   make pnr PNR_TOP=olm_cmul3 NUM_CORES=2
   make abstract PNR_TOP=olm_cmul3 NUM_CORES=2
   make pnr PNR_TOP=olm_gram VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

Blocks and parents use the same ``syn/config.mk`` and ``syn/constraint.sdc``. The settings of
the blocks are kept in ``syn/blocks.mk``. A block has one parameter set for each flow variant,
and its views are ``<block>.lef``, ``<block>_WC.lib`` and ``<block>_BC.lib`` in
``build/pnr/<block>/results/asap7/<block>/<variant>/``.

.. list-table::
   :header-rows: 1

   * - block
     - ``FLOW_VARIANT``
     - parameters
     - parents
   * - ``olm_cmul3``
     - ``base``
     - ``AW`` 16, ``BW`` 16
     - ``olm_gram``, ``olm_ulapply``, ``olm_dlapply``, at both sizes
   * - ``olm_cmul3``
     - ``coef``
     - ``AW`` 32, ``BW`` 16
     - ``olm_wform``, at both sizes
   * - ``olm_inv_lane``
     - ``base``
     - none
     - ``olm_inv``, at both sizes
   * - ``olm_apply_tree``
     - ``ul``
     - ``N`` 32, ``IW`` 33
     - ``olm_ulapply`` at full size
   * - ``olm_apply_tree``
     - ``dl``
     - ``N`` 16, ``IW`` 33
     - ``olm_dlapply`` at full size
   * - ``olm_apply_tree``
     - ``ul_reduced``
     - ``N`` 4, ``IW`` 33
     - ``olm_ulapply`` at ``CFG_REDUCED``
   * - ``olm_apply_scale_lane``
     - ``dl``
     - ``IN_W`` 37
     - ``olm_dlapply`` at full size

The full-size parents use the ``base`` and ``coef`` multipliers and ``olm_inv_lane`` with the
same parameters as the reduced ones, while ``olm_apply_tree`` and ``olm_apply_scale_lane`` have a
set of parameters for each size. The scale lane takes ``IN_W`` from the accumulator width of its
parent: 37 in ``olm_dlapply`` and 39 in ``olm_ulapply`` at full size, 34 and 36 at
``CFG_REDUCED``. The ``dl`` lane is the only one with a variant. Only the parents at
``CFG_REDUCED`` name their blocks in ``syn/blocks.mk``, none of them an ``olm_apply_tree`` or a
scale lane.
``olm_cmul3`` (``base``), ``olm_inv_lane``, ``olm_apply_tree`` (``ul_reduced``) and
``olm_apply_scale_lane`` (``dl``) are laid out, with their abstracts (see Runs with hardened
blocks and Layouts one level down). ``make synth`` empties ``OLM_BLOCKS``, so that a unit is
synthesized and timed with the logic of its blocks, as in Results.

A block routes on M2 to M5 and has a power grid of its own with M5 stripes, the platform's
``BLOCK_grid_strategy.tcl``, so that M6 and M7 stay free above it. A parent names its blocks in
``OLM_BLOCKS_<parent>-<variant>`` of ``syn/blocks.mk``, reads their LEF views and their Liberty
views at each corner, and takes the power grid of ``syn/pdn_blocks.tcl``. That grid is the
platform's M1, M2, M5 and M6 grid, and it connects the M5 stripes of a block from M6 and the M4
pins of a RAM macro from M5, as before.

The flow's own ``BLOCKS`` variable is not used, for two reasons. It lays out each block inside
the work folder of every parent, and it expects Liberty views named after typical, fast and slow
corners, while ``generate_abstract`` writes one view for each corner of ``CORNERS``. A block's
Liberty view is also kept out of ``ADDITIONAL_LIBS``, because the flow then has slang black-box
every instance of that cell with the instance's parameters, which Yosys rejects for a cell whose
view declares none. The parent elaborates the block's RTL instead, and ``syn/module_names.tcl``
turns the renamed module into an empty black box (``OLM_BLOCK_NAMES``) before synthesis. Only
the layout steps read the block's views. ``make gate`` reads the routed netlist of every block
of its top (``GATE_BLOCKS_<module>`` in the Makefile) with the parent's netlist. A block has no
reset and only data outputs, so it has no reset check of its own and is simulated inside its
parents.

Runs
~~~~

The first runs below came before the summary script and give setup at ``WC`` and hold at ``BC``
only. Every later run gives each check at both corners.

.. list-table::
   :header-rows: 1

   * - command
     - cells
     - area (um^2)
     - utilization
     - routed nets
     - DRC
     - setup at ``WC``
     - hold at ``BC``
     - run time
     - memory
   * - ``make pnr PNR_TOP=olm_regs NUM_CORES=2`` (exception kept)
     - 8,330
     - 1,161.2
     - 43.1%
     - 9,727 of 9,727
     - 0
     - 963.5
     - 21.5
     - 51 min 47 s
     - 3.42 GB
   * - ``make pnr PNR_TOP=olm_regs NUM_CORES=2``
     - 8,334
     - 1,161.6
     - 43.1%
     - 9,731 of 9,731
     - 0
     - 962.7 (recovery 1,393.1)
     - 21.0 (removal 33.6)
     - 27 min 26 s
     - 3.59 GB
   * - ``make pnr PNR_TOP=olm_hbuf NUM_CORES=2``
     - 6,770 at synthesis, 8 ``fakeram7_256x256``
     - 22,885.0 at synthesis
     - 40.1% at floorplan
     - failed in clock tree synthesis
     - not reached
     - not reached
     - not reached
     - 8 min 1 s
     - 0.92 GB
   * - ``make pnr PNR_TOP=olm_hbuf NUM_CORES=2 OLM_IO_LATENCY=400``
     - 6,770 at synthesis, 8 ``fakeram7_256x256``
     - 22,885.0 at synthesis
     - 40.1% at floorplan
     - stopped in global routing
     - not reached
     - not reached
     - not reached
     - 1 h 5 min 57 s, stopped
     - 1.22 GB

The first ``olm_regs`` run started before the reset exception was lifted at clock tree
synthesis, so it timed data pins only through routing, and its hold figure leaves out removal.
Timed afterwards on the same routed block without the exception, its worst recovery slack at
``WC`` is 1,385.3 and its worst removal slack at ``BC`` is -17.4, from the input ``rst_n`` to
``dl_fifo_first[3]``. The input arrives 54.3 ps after the clock edge and the clock tree adds more
latency than that at the register. The second run lifted the exception, and clock tree synthesis
repaired hold and removal together (330 failing endpoints, 591 hold buffers). Both ``olm_regs``
runs timed the ports against ``clk`` itself, before ``clk_io`` was added, which is the same as the
ideal edge.

Runs overlapped with synthesis and test runs of other work on the same 8 cores, with a load
average of up to 28, so the run times are upper bounds.

The first ``olm_hbuf`` run placed its eight macros with their halos and built the power grid around
them, then failed in clock tree synthesis. Hold repair stopped at the resizer's buffer limit after
3,147 hold buffers (``RSZ-0060``), with 2,125 endpoints failing hold and a worst slack of -522.5.
The clock tree reaches the registers 311 ps and the macros 504 ps after the clock port at ``BC``
(575 ps to the macros at ``WC``), while an input port was taken to change 54.3 ps after the edge at
the clock port, as the ports were timed against ``clk`` itself. Every input that reaches a register
or a macro pin directly, 1,024 bits of ``wr_data`` among them, therefore fails hold by about the
insertion delay, and so does removal from ``rst_n``. This is a fault of the port constraints at
unit level, because the registers of a neighbouring unit see a clock tree of the same depth, and
not a fault of the unit.

The same placed block was timed after clock tree synthesis, before any repair, with the ports
against a virtual clock of the same period and a latency standing for the neighbouring tree.

.. list-table::
   :header-rows: 1

   * - port clock latency
     - endpoints failing hold at ``BC``
     - worst hold slack at ``BC``
     - endpoints failing hold at ``WC``
     - worst hold slack at ``WC``
   * - 0 (the ports of the first run)
     - 1,918
     - -434.3
     - 1,881
     - -465.4
   * - 300
     - 606
     - -134.3
     - 550
     - -165.4
   * - 400
     - 313
     - -52.5
     - 236
     - -65.4
   * - 450
     - 1,205
     - -59.2
     - 16
     - -15.4

No setup path failed at either corner for any of these latencies. The remaining hold failures
at 400 ps lie between the registers (311 ps) and the macros (504 ps), whose insertion delays
differ by more than one latency can cover. The insertion delay follows the tree that the flow
builds for each block, so one value does not fit every unit. From the second ``olm_hbuf`` run to
the third, ``clk_io`` took a source latency from clock tree synthesis on (``OLM_IO_LATENCY``, now
removed), 400 ps in the ``olm_hbuf`` runs and 0 in the ``olm_seq`` run. The fourth ``olm_hbuf``
run times the ports from the clock at one register of the block (see Constraints).

The second ``olm_hbuf`` run, with ``OLM_IO_LATENCY=400``, passed clock tree synthesis. There 500
endpoints failed hold and all were repaired with 828 hold buffers. Global routing then found
overflow and started its 30 extra iterations, with horizontal congestion where the macro read data
and the 2,048 read response outputs leave the macros. The congested grid cells numbered 8,761 after
5 iterations, 3,166 after 10, 2,129 after 15, 1,987 after 20 and 4,661 after 25. The run was
stopped in the 25th iteration, 1 h 5 min 57 s after it started, so the ``olm_hbuf`` layout is
unfinished and its routing, DRC and timing after routing are unknown. Routing had not converged at
40% utilization with a 2 um macro halo, and a lower utilization or a wider halo has not been tried.

The later runs read the RTL of commit ``919db91`` at full size, and each ran alone among the
layout runs, while synthesis and Verilator builds of other work kept the load average of the
8 cores near 30.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_seq``
   * - command
     - ``make pnr PNR_TOP=olm_seq NUM_CORES=3``
   * - cells
     - 15,532
   * - area (um^2), utilization
     - 2,228.1, 41.5%
   * - macros
     - none
   * - routed nets
     - 15,712 of 15,712
   * - DRC
     - 0
   * - setup, recovery at ``WC``
     - 938.3, 1,801.8
   * - hold, removal at ``WC``
     - 42.3, 49.1
   * - setup, recovery at ``BC``
     - 1,530.5, 1,999.0
   * - hold, removal at ``BC``
     - 26.9, 37.3
   * - run time, memory
     - 1 h 10 min 31 s, 5.45 GiB

``olm_seq`` routed with no DRC violation and no negative slack. Clock tree synthesis found 1,573
endpoints failing hold, with the ports timed at a latency of 0, and repaired them with 667 hold
buffers. Detailed routing took 51 min of the run time, and left 165,
10 and then 0 violations in its last three iterations.

The third ``olm_hbuf`` run (``make pnr PNR_TOP=olm_hbuf NUM_CORES=3``, with the floorplan above
and ``OLM_IO_LATENCY`` at 400 ps) placed the macros and the ports as intended and failed in clock
tree synthesis after 8 min 48 s, at 0.77 GiB. There 1,547 endpoints failed hold, and hold repair
stopped at the resizer's buffer limit after 3,823 hold buffers (``RSZ-0060``). In this floorplan
the tree reaches the macros before the registers, unlike in the first run.

.. list-table::
   :header-rows: 1

   * - clock arrival after clock tree synthesis
     - ``BC``
     - ``WC``
   * - macro clock pins
     - 367 to 440
     - 515 to 591
   * - register clock pins
     - 442 to 495
     - 593 to 654

A latency of 400 ps left the inputs short at both corners, and no single latency fits both,
because the tree is about 150 ps slower at ``WC``. The same tree was timed again before repair,
with the port delays taken from the clock pin of the register ``last_rd1``, and no check failed at
either corner: worst hold 30.5 at ``BC`` and 49.5 at ``WC``, worst removal 40.9 and 40.4, worst
setup 1,355.7 and 1,138.9, with parasitics estimated from placement. The port timing was changed
to that form for every unit (see Constraints) before the fourth run.

The fourth ``olm_hbuf`` run (``make pnr PNR_TOP=olm_hbuf NUM_CORES=3``, the same floorplan, the
ports timed from ``last_rd1``) read the RTL of commit ``919db91``. It is not finished.

.. list-table::
   :header-rows: 1

   * - stage
     - result
     - wall time, peak memory
   * - synthesis to detailed placement
     - 1,055 input and 2,052 output buffers, 23,764 um^2 at 40% utilization after clock tree
       synthesis
     - 7 min 3 s, 0.77 GiB
   * - clock tree synthesis
     - no failing setup or hold endpoint, no repair
     - 23 s, 0.54 GiB
   * - global routing
     - no overflow after one extra iteration, 331,595 um of wire, 8% of the routing resource;
       then 549 endpoints failing hold (worst -35.9, a macro ``wd_in`` pin) were repaired with
       882 hold buffers, leaving one endpoint at -2.1 and a worst setup slack of 1,083.1, with
       parasitics from global routing, on 10,498 cells
     - 3 min 50 s, 1.11 GiB
   * - detailed routing
     - stopped at 90% of the first iteration with 1,231 violations, when the available memory of
       the machine fell under 3 GB. Started again from the global routing result, the first
       iteration ended with 2,298 violations, and the run was stopped at 50% of the second
       iteration, with 1,601 violations, at the end of the session
     - 13 min 12 s to the first stop; 23 min 36 s to the second, of which 13 min 43 s in the
       first iteration; 13.9 GB

The H buffer therefore passes clock tree synthesis and global routing with this floorplan and port
timing, which neither earlier floorplan did, and its layout is open from detailed routing on. The
detailed router needed about 14 GB for its 10,498 cells and 8 macros, far more than the cell count
suggests, and it cannot run here beside other work. Its best figures are those of global routing
in the table above. A finished run needs the router's later iterations to bring 1,601
violations to 0, then the extracted timing and ``make gate`` on the routed netlist.

The runs below read the RTL of commit ``b65585e``, with the floorplans above and the ports timed
from the clock at one register of each block. ``olm_hbuf`` and ``olm_ingress`` ran at
``CFG_REDUCED``, the others at full size. Two of them ran at a time, beside a full-size and a
reduced synthesis of ``olm_top`` and test builds of other work, with a load average of up to 23
on the 8 cores, so their run times are upper bounds. Cells at synthesis are those of
``synth_stat.txt``. The routed count adds the repeaters, hold buffers and tie cells of the flow.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_hbuf``
     - ``olm_ingress``
     - ``olm_seq``
     - ``olm_regs``
   * - command
     - ``make pnr PNR_TOP=olm_hbuf VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=2``
     - ``make pnr PNR_TOP=olm_ingress VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=2``
     - ``make pnr PNR_TOP=olm_seq NUM_CORES=2``
     - ``make pnr PNR_TOP=olm_regs NUM_CORES=2``
   * - configuration
     - ``CFG_REDUCED``
     - ``CFG_REDUCED``
     - ``CFG_DEFAULT``
     - ``CFG_DEFAULT``
   * - cells at synthesis, routed
     - 591, 871
     - 16,592, 16,705
     - 15,711, 14,865
     - 10,109, 10,070
   * - cell area, macro area (um^2)
     - 117.6, 1,556.1
     - 2,610.2, 0
     - 2,179.2, 0
     - 1,351.2, 0
   * - macros
     - 1 ``fakeram7_64x256``
     - none
     - none
     - none
   * - utilization
     - 40.8%
     - 42.1%
     - 40.6%
     - 41.2%
   * - routed nets
     - 1,275 of 1,275
     - 17,378 of 17,378
     - 15,045 of 15,045
     - 11,650 of 11,650
   * - DRC
     - 0
     - 0
     - 0
     - 0
   * - setup, recovery at ``WC``
     - 1,432.6, 2,143.4
     - 837.0, 1,580.1
     - 885.4, 1,686.0
     - 818.4, 1,111.0
   * - hold, removal at ``WC``
     - 36.3, 44.4
     - 54.8, 45.2
     - 30.6, 56.0
     - 72.3, 52.5
   * - setup, recovery at ``BC``
     - 1,541.8, 2,158.0
     - 1,529.4, 1,886.7
     - 1,562.7, 1,927.2
     - 1,418.9, 1,664.4
   * - hold, removal at ``BC``
     - 22.3, 47.5
     - 27.6, 46.5
     - 37.0, 54.4
     - 37.2, 50.0
   * - run time, memory
     - 6 min 27 s, 1.73 GiB
     - 57 min 35 s, 5.85 GiB
     - 39 min 6 s, 5.26 GiB
     - 30 min 51 s, 3.71 GiB

Each of the four routed with no DRC violation and no negative slack of any check at either
corner, and none needed hold repair, at clock tree synthesis or after global routing. Their
ports were timed from ``last_rd1`` (``olm_hbuf``), ``u_ce.ctx[0]`` (``olm_ingress``),
``dl_count[0]`` (``olm_seq``) and ``dl_inflight[0]`` (``olm_regs``). The detailed router took
4 iterations on ``olm_hbuf`` (230 violations after the first), 5 on ``olm_ingress`` (3,851 after
the first, 39 min), 5 on ``olm_seq`` (3,237 after the first) and 5 on ``olm_regs`` (2,549 after
the first). Against their earlier runs, on older RTL with the ports timed against the ideal
edge, ``olm_seq`` lost 53 ps of setup slack at ``WC`` and gained 10 ps of hold slack at ``BC``,
and ``olm_regs`` lost 144 ps of setup slack and gained 16 ps of hold slack. The earlier runs
repaired hold at clock tree synthesis on 1,573 (``olm_seq``) and 330 (``olm_regs``) endpoints,
and these runs on none.

The register map then changed (``VERSION`` 1.0.0, and the datapath's events dropped in the
completion cycle of a soft reset write), so ``olm_regs`` was laid out again on commit ``b0a5f70``
by ``make pnr PNR_TOP=olm_regs NUM_CORES=2``, beside the synthesis of ``olm_top`` and another
layout run. This fourth run is the one that the README gives.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_regs`` (fourth run)
   * - cells at synthesis, routed
     - 10,348, 10,308
   * - cell area (um^2), utilization
     - 1,384.2, 41.3%
   * - routed nets
     - 11,886 of 11,886
   * - DRC
     - 0
   * - setup, recovery at ``WC``
     - 722.9, 1,260.4
   * - hold, removal at ``WC``
     - 79.0, 54.6
   * - setup, recovery at ``BC``
     - 1,434.9, 1,726.1
   * - hold, removal at ``BC``
     - 37.2, 49.8
   * - run time, memory
     - 31 min 17 s, 4.01 GiB

``olm_wstore`` (one bank, ``make pnr PNR_TOP=olm_wstore NUM_CORES=2``, 29,440 cells and
113,478.4 um^2 at synthesis with 40 ``fakeram7_256x256``) is not finished. The first run took
the macro placer at 40% utilization, on a core of 287,619 um^2. The placer packed the macros
into rows and columns with 4 um between them, and many macros faced a neighbour's pins across
that gap. Placement then inserted 9,762 repeaters, and detailed placement failed
(``DPL-0036``) after 27 min 53 s at 2.28 GiB. One repeater
(``g_slice[5].u_ram/wire45702``) lay over a macro at (50.0, 156.1), where no row lay within the
legalizer's reach of 500 sites and 100 rows. The second run took the floorplan described under
Weight bank floorplan.

.. list-table::
   :header-rows: 1

   * - stage of the second run
     - result
     - wall time, peak memory
   * - floorplan to detailed placement
     - macros in eight columns as intended, no placement failure
     - 31 min 11 s, 2.12 GiB
   * - clock tree synthesis
     - 3,101 endpoints failing hold (worst -244.8 at the hold counter ``hold_count_q``, and
       later in the repair at macro ``wd_in`` pins), repaired with 7,327 hold buffers
     - 3 min 17 s, 1.44 GiB
   * - global routing
     - no overflow after one extra iteration, 2,689,041 um of wire, 16.7% of the routing
       resource, 67,789 nets; then a recovery path at ``WC`` (worst -150.3, into
       ``hold_count_q[20]``) was repaired by resizing 3 cells, and 706 endpoints failing hold by
       1,307 hold buffers, leaving 56,812 cells
     - 28 min 24 s, 3.83 GiB
   * - detailed routing
     - stopped by the kernel when the machine ran out of memory, early in the first iteration,
       while a synthesis of ``olm_top`` (7.3 GB) and two layout runs of ``olm_regs`` (about
       3.5 GB each, one of them from another branch) shared the machine. Started again from the
       global routing result beside the same synthesis, and stopped by hand early in the first
       iteration, before its first progress report, when the available memory of the machine
       fell under 4 GB
     - 8 min 17 s, 8.72 GiB; then 7 min 51 s, 10.33 GiB

The weight bank therefore passes placement, clock tree synthesis and global routing with the
column floorplan, and its best figures are those of global routing above. Its detailed router
held 10.3 GiB before it had routed the first tenth of its first iteration and was still growing,
so it needs a machine with well over 10 GB free, which this one did not have beside the
synthesis of ``olm_top``. Its DRC, extracted timing and ``make gate`` are not known.

Runs with hardened blocks
~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below read the RTL of commit ``095ef26`` with the block flow described under Hardened
blocks, two at a time with 2 threads each, beside simulations of other work on the 8 cores.
``olm_dlapply`` is that of this commit, before its longer input delay and new fetch path.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_cmul3`` (``base``)
     - ``olm_wstore`` (uplink bank)
   * - command
     - ``make pnr PNR_TOP=olm_cmul3 NUM_CORES=2``, then ``make abstract PNR_TOP=olm_cmul3
       NUM_CORES=2``
     - ``make pnr PNR_TOP=olm_wstore VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=2``
   * - configuration
     - full size, ``AW`` 16 and ``BW`` 16
     - ``CFG_REDUCED``, ``DIR_UL``
   * - cells at synthesis, routed
     - 7,396, 7,241
     - 14,210, 14,183
   * - cell area, macro area (um^2)
     - 925.9, 0
     - 1,966.3, 2,793.0
   * - macros
     - none
     - 1 ``fakeram7_256x256``
   * - die, utilization
     - 50.1 x 50.1 um, 40.3%
     - 11,681 um^2 core, 40.7%
   * - routed nets
     - 7,283 of 7,283
     - 16,783 of 16,783
   * - DRC
     - 0
     - 0
   * - setup, recovery at ``WC``
     - 1,303.4, none
     - 1,074.9, 1,019.6
   * - hold, removal at ``WC``
     - 101.9, none
     - 53.6, 65.5
   * - setup, recovery at ``BC``
     - 1,769.5, none
     - 1,617.8, 1,570.2
   * - hold, removal at ``BC``
     - 50.0, none
     - 22.8, 64.8
   * - run time, memory
     - 30 min 7 s, 2.64 GiB; abstract 20 s, 0.39 GiB
     - 1 h 52 min 8 s, 6.18 GiB
   * - ``make gate``
     - not applicable, no reset and only data outputs (simulated inside its parents)
     - every output known after reset but ``pf_row`` (``GATE_DATA_olm_wstore``), 6.5 s,
       0.22 GB

``olm_cmul3`` has no asynchronous pins, so it has no recovery or removal check, and
``syn/layout_summary.py`` reports those checks as none. Its first run stopped in clock tree
synthesis, because ``syn/cts_timing.tcl`` lifted the false path on an empty set of
asynchronous pins, which OpenSTA refuses. The hook now lifts it only where such pins exist, and
the run was continued from placement. Neither block needed hold repair, at clock tree synthesis
or after global routing. Their ports were timed from ``a_im_q[0]`` (``olm_cmul3``) and
``cm_done_status[0]`` (``olm_wstore``). The detailed router took 4 iterations on ``olm_cmul3``
(1,110, 68, 13 and 0 violations) and 5 on ``olm_wstore`` (4,249, 461, 437, 10 and 0), the latter
1 h 31 min of its run time at 6.2 GiB.

The first run of the reduced weight bank used the macro placer, which put the macro in the
lower left corner at (3.0, 3.1), mirrored (MX), with its pins 2 um from the die edge. Every net
of the macro then crossed it on M6, global routing had overflow after 30 extra iterations, and
it started 30 more with the clock's non-default rule removed. The run was stopped by hand after
16 min in global routing, at 0.8 GiB. The second run, above, places the macro with
``syn/wstore_reduced_macros.tcl`` (see Weight bank floorplan), and global routing needed one
extra iteration. The full-size bank was not laid out again, because its detailed router needs
over 10 GB and the machine was shared.

``olm_gram`` at ``CFG_REDUCED`` (``make pnr PNR_TOP=olm_gram VERILOG_TOP_PARAMS="CFG
olm_pkg::CFG_REDUCED" FLOW_VARIANT=reduced NUM_CORES=2``) is 24,228 cells and 3,497.0 um^2 at
synthesis, with its 8 ``olm_cmul3`` as macros of the ``base`` block, so the unit is laid out
whole. Its core is 58,852 um^2 at 40% utilization, most of it the eight blocks of 2,510 um^2
each and their halos. Clock tree synthesis and global routing found no setup or hold violation,
with the blocks timed by their models. Global routing had no overflow after 5 extra iterations, with
226,722 um of wire and 5% of the routing resource, and with its parasitics the worst setup slack
was 1,031.7 at ``WC`` and the worst hold slack 17.0 at ``BC`` (35.8 at ``WC``). The first
detailed routing held 9.1 GiB at 20% of its first iteration, beside the router of the weight
bank at 6 GiB, and was stopped by hand when the available memory of the machine fell to 1.5 GB.

The same command then continued the run from the global routing result. Its first iteration of
detailed routing ended after 53 min 22 s with 6,197 violations, most of them end-of-line
keep-out, recheck and short violations on M2 and M3, at a peak of 12.0 GiB. That is more than
this work could take on the shared machine, and there was no time left for the later
iterations, so the run was stopped at the start of the second iteration. The ``olm_gram``
layout is therefore not finished, and its best figures are those of global routing above. Its
DRC, extracted timing and ``make gate`` on the routed netlist are not known. The same command
continues it from detailed routing, which needs about 12 GB.

``olm_inv_lane`` (``make pnr PNR_TOP=olm_inv_lane NUM_CORES=2``) is 24,127 cells and
3,067.9 um^2 at synthesis. It was placed at 40% utilization and passed clock tree synthesis with
no repair (setup 509.9 at ``WC`` and hold 12.4 at ``BC``, with parasitics estimated from
placement, ports timed from ``a0[0]``). It was stopped in global routing to leave the memory of
the machine to the detailed router of ``olm_gram``. The two blocks are of the same size, the
router of ``olm_gram`` held 9.1 GiB early in its first iteration, and only one such router fits
beside other work. Its abstract does not
exist, so ``olm_inv`` could not be laid out with it.

The other reduced units were synthesized with their blocks as black boxes, to find what is left
of each once its blocks are macros. Each run was the synthesis step of ``make synth``, by
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk DESIGN_TOP=<unit>
WORK_HOME=build/syn/<unit> VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" FLOW_VARIANT=reduced
NUM_CORES=2`` with the netlist as target. The timing step of ``make synth`` needs the Liberty
view of every block, and ``olm_inv_lane`` has none. Cells are those of ``synth_stat.txt``, each
module counted without its submodules and multiplied by its instances.

.. list-table::
   :header-rows: 1

   * - unit at ``CFG_REDUCED``
     - blocks as macros
     - cells left
     - largest parts (cells)
     - Yosys wall time, memory
   * - ``olm_gram``
     - 8 ``olm_cmul3`` (``base``)
     - 24,228
     - ``olm_gram_norm`` 5,953, ``olm_gram_out`` 5,300, ``olm_gram_array`` 2,982
     - see the ``olm_gram`` run
   * - ``olm_inv``
     - 4 ``olm_inv_lane``
     - 98,488
     - ``olm_inv_dp`` 28,958 of its own, 2 ``olm_inv_pivot`` with ``olm_recip`` 27,708,
       2 ``olm_inv_coef`` 20,882, ``olm_inv_out`` 19,883
     - 6 min 55 s, 0.29 GB
   * - ``olm_dlapply``
     - 8 ``olm_cmul3`` (``base``)
     - 55,706
     - ``olm_apply_scale`` 41,327, ``olm_apply_wbuf`` 5,228, ``olm_apply_fifo_out`` 4,190,
       ``olm_dlapply`` 3,202 of its own
     - 4 min 54 s, 0.29 GB
   * - ``olm_wform``
     - 16 ``olm_cmul3`` (``coef``)
     - 172,205
     - ``olm_wform_compute`` 47,930 with its 4 H copies of 10,903 (flops),
       ``olm_wform_power`` 34,966 with ``olm_rsqrt``, ``olm_wform_input`` 27,659 with
       ``olm_wform_bound``, ``olm_wform_side`` 24,191 with ``olm_recip``, ``olm_wform_mac``
       16,984, ``olm_wform_result`` 10,291, ``olm_wform_pack`` 10,183
     - 14 min 21 s, 0.54 GB

``olm_gram`` is under 40,000 cells with its multipliers as macros and is laid out whole.
``olm_inv`` is not, even with its lanes as macros. With ``olm_inv_coef`` and ``olm_inv_pivot``
hardened as well, ``olm_inv_dp`` keeps 28,958 cells of its own and ``olm_inv_out`` 19,883, so
the two are the submodules to lay out alone. ``olm_dlapply`` is not under 40,000 cells either.
Its scale stage ``olm_apply_scale`` alone is 41,327 cells at the downlink's reduced parameters,
one module whose repeated products are written inline, and the rest of the unit is 14,379.
The stage is now written as one ``olm_apply_scale_lane`` per antenna, a module with integer
parameters only that can be hardened like ``olm_cmul3``. No lane has been laid out yet. ``olm_wform`` keeps 172,205 cells with its 16 multipliers as macros. Every one of its
submodules is under 40,000 cells but ``olm_wform_compute``, whose four H copies stay flops at
this size. With those copies hardened as well, ``olm_wform_compute``, ``olm_wform_power``,
``olm_wform_input``, ``olm_wform_side``, ``olm_wform_mac`` (with its multipliers as macros),
``olm_wform_result`` and ``olm_wform_pack`` are the submodules to lay out alone.
``olm_ulapply`` was not synthesized in this form. At
``CFG_REDUCED`` it is 97,586 cells with its 8 ``olm_cmul3`` of 7,396 each (see Layout), which
leaves about 38,400 and would bring it under 40,000 with ``olm_cmul3`` alone.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``scripts/gate_sim.py`` simulates a netlist in Icarus Verilog 13 with the flow's ASAP7 cell
models (``platforms/asap7/verilog/stdcell``), whose flops are primitives that start at X. Icarus
does not use their specify blocks, so the simulation has zero delay. Each macro is simulated
with a model that ``scripts/gate_sim.py`` writes from the pins of the macro's Liberty view. The
platform's own models cannot be used, because the register files have the port list of a
one-port RAM, ``fakeregfile_32x46`` has one ``end`` too many, ``fakeram7_64x256`` has only a port
list, and a write ORs the data into the old word, which would leave every word that starts at X
unknown. A model is a one-port RAM or a register file, told by its pins. A read of the address
written in the same cycle returns the old word, as the RAM wrappers expect. A write with an
unknown enable, or with an unknown address while enabled, makes every word unknown, and the read
data are unknown after a cycle without a read.

``make gate GATE_TOP=<module>`` reads the routed netlist of that module (``GATE_NETLIST`` can
name another). Every reset input of the module (``rst_n`` and every other one-bit input named
``*_rst_n``) is asserted from time 0 for 8 cycles and then released in the same cycle, every
other input but ``clk`` is held at 0, and the check fails if any output bit is X at the end of
reset or in the 4 cycles after it. Outputs that are only read with a valid (``--data``) are
left out of the check. ``make gate`` takes that list for each unit from ``GATE_DATA_<module>``
in the Makefile, and ``GATE_DATA`` can replace it.

A payload inside a struct output is named by its field (``evt.ce_group``), never by bit
numbers. ``scripts/gate_sim.py`` elaborates the module from ``rtl/olm_top.f`` in slang, with the
parameters of ``VERILOG_TOP_PARAMS``, and takes the bits of each field from the port's type, so
the list follows the package. The check fails when a field or port does not exist or when the
port's width in the netlist differs from the RTL, which shows a netlist of other RTL.

``make gate-regs`` runs the register testbench (``dv/tests/regs``) on the routed ``olm_regs``.
The testbench wrapper and ``olm_alloc`` stay RTL, written out as Verilog by Yosys because Icarus
does not read the package, and their registers start at 0. ``counter_saturates`` is left out,
because it forces an RTL counter by its hierarchical name, which the netlist does not have.

.. list-table::
   :header-rows: 1

   * - command
     - netlist
     - result
     - run time
     - memory
   * - ``make gate``
     - routed ``olm_regs`` (second run)
     - every output known after reset
     - 3.1 s
     - 0.14 GB
   * - ``make gate-regs``
     - routed ``olm_regs`` (second run)
     - 8 of 8 tests pass
     - 44 s
     - 0.20 GB
   * - ``make gate GATE_TOP=olm_seq``
     - routed ``olm_seq``
     - every output known after reset but those of ``GATE_DATA_olm_seq``
     - 5.1 s
     - 0.17 GB
   * - ``scripts/gate_sim.py reset`` with ``--data free_hslot gram_cmd inv_cmd wf_cmd evt[25:0]``
     - synthesized ``olm_seq``
     - every other output known after reset
     - 6.6 s
     - 0.18 GB
   * - ``scripts/gate_sim.py reset`` with ``--data ce_rsp ul_rsp dl_rsp``
     - synthesized ``olm_alloc``
     - every other output known after reset
     - 46 s
     - 1.48 GB
   * - ``scripts/gate_sim.py reset`` with ``--data rd0_rsp_data rd1_rsp_data``
     - synthesized ``olm_hbuf``
     - every other output known after reset
     - 3.9 s
     - 0.09 GB
   * - ``make gate GATE_TOP=olm_hbuf GATE_NETLIST=<routed netlist>``
     - routed ``olm_hbuf`` at ``CFG_REDUCED``
     - every output known after reset but those of ``GATE_DATA_olm_hbuf``
     - 1.8 s
     - 0.03 GB
   * - ``make gate GATE_TOP=olm_ingress GATE_NETLIST=<routed netlist>``
     - routed ``olm_ingress`` at ``CFG_REDUCED``
     - every output known after reset but those of ``GATE_DATA_olm_ingress``
     - 2.8 s
     - 0.19 GB
   * - ``make gate GATE_TOP=olm_seq GATE_NETLIST=<routed netlist>``
     - routed ``olm_seq`` (second run)
     - every output known after reset but those of ``GATE_DATA_olm_seq``
     - 3.6 s
     - 0.17 GB
   * - ``make gate GATE_TOP=olm_regs GATE_NETLIST=<routed netlist>``
     - routed ``olm_regs`` (third run)
     - every output known after reset
     - 2.4 s
     - 0.16 GB
   * - ``make gate-regs``
     - routed ``olm_regs`` (third run)
     - the 9 tests other than ``counter_saturates`` pass
     - 55 s
     - 0.22 GB
   * - ``make gate GATE_TOP=olm_regs``
     - routed ``olm_regs`` (fourth run)
     - every output known after reset
     - not timed
     - not measured
   * - ``make gate-regs``
     - routed ``olm_regs`` (fourth run)
     - the 9 tests other than ``counter_saturates`` pass, ``VERSION`` reads 1.0.0
     - not timed
     - not measured
   * - ``make gate GATE_TOP=olm_wstore FLOW_VARIANT=reduced``
     - routed ``olm_wstore`` at ``CFG_REDUCED``
     - every output known after reset but ``pf_row``
     - 6.5 s
     - 0.22 GB
   * - ``make gate GATE_TOP=olm_gram FLOW_VARIANT=reduced GATE_NETLIST=<synthesized netlist>``
     - synthesized ``olm_gram`` at ``CFG_REDUCED``, with the routed ``olm_cmul3``
     - every output known after reset but ``a``
     - 27 s
     - 0.79 GB

The outputs left out are payloads read with a valid (``free_valid``, the command valids,
``evt.retire`` and the read response valids) or lookup results read at a fixed latency after a
request, and each of them is X after reset, as expected of data registers without reset. The same
tests passed on the routed netlist of the first ``olm_regs`` run and on its synthesized netlist.
The routed netlists of the runs on the RTL of ``b65585e`` are those of the table of Runs on
that RTL, ``results/asap7/<module>/<variant>/6_final.v`` under ``build/pnr/<module>/``. Their run
times and memory are those of ``/usr/bin/time`` around ``make gate`` or ``make gate-regs``. The
register testbench now sets the configuration of ``olm_regs`` through a parameter, which the
routed module does not have, so ``scripts/gate_sim.py`` reads the testbench with that override
dropped (``-Wno-undefined-param-override``). The testbench runs at its default configuration,
the full size of the netlist.

In the weight bank the prefetch row ``pf_row`` is left out, read with ``pf_row_valid``, and in
``olm_gram`` the row ``a`` for the inversion, read with ``a_valid``. Without them the check fails
on the same netlists with only that output unknown. The netlist of ``olm_gram`` instantiates
its eight multipliers as cells, and ``make gate`` reads the routed netlist of ``olm_cmul3``
(``GATE_BLOCKS_olm_gram``) for them.

In ``olm_ingress`` the payloads left out are the beats, slot and job outputs, the three
allocation requests, the H buffer write address and data, and the fields of ``evt`` that go with
a CE drop (``ce_cause``, ``ce_group`` and ``ce_dir``) and a downlink overflow (``dl_ov_slot``,
``dl_ov_symbol`` and ``dl_ov_subc``). Its valids and the event flags themselves are checked,
the K-best strobes ``kbest_accept`` and ``kbest_linear`` among them. Without that list the check
fails on the same netlist with those 10 outputs unknown after reset.

Units with two resets
"""""""""""""""""""""

Three units have a second reset input: ``olm_ingress`` (``sys_rst_n``), ``olm_ulapply`` and
``olm_dlapply`` (``out_rst_n``). Until the check released every reset input, it held the second
one low, so the logic on that reset stayed in reset and its start from X was not checked. Their netlists were synthesized again at ``CFG_REDUCED`` on the RTL of commit
``38cf785``, one at a time with ``NUM_CORES=2`` beside a layout and other work, by

.. code-block:: sh

   make synth DESIGN_TOP=<unit> VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

and checked by

.. code-block:: sh

   make gate GATE_TOP=<unit> GATE_BLOCKS= \
     GATE_NETLIST=build/syn/<unit>/results/asap7/<unit>/reduced/1_2_yosys.v

``GATE_BLOCKS`` is empty because ``make synth`` keeps ``olm_cmul3`` in the netlist. Slacks are
those of the ``clk`` group in ``olm_timing_wc.rpt``, and run time and memory are those of
``/usr/bin/time`` around each command.

.. list-table::
   :header-rows: 1

   * - unit at ``CFG_REDUCED``
     - cells
     - setup slack at ``WC``
     - hold slack at ``BC``
     - ``make synth``
     - ``make gate`` result
     - ``make gate``
   * - ``olm_ingress``
     - 16,804
     - 1,342.7
     - 30.8
     - 1 min 37 s, 0.31 GB
     - every output known after reset but those of ``GATE_DATA_olm_ingress``
     - 14.7 s, 0.20 GB
   * - ``olm_ulapply``
     - 97,241
     - 1,204.7
     - 1.4
     - 1 min 27 s, 0.39 GB
     - every output known after reset but ``evt[31:0]``
     - 31.3 s, 0.95 GB
   * - ``olm_dlapply``
     - 127,417
     - 1,510.3
     - -1.9
     - 3 min 25 s, 0.50 GB
     - every output known after reset but ``occ``
     - 89.6 s, 1.21 GB

The hold slack of ``olm_dlapply`` is a register that drives the write data of a FIFO macro, the
case described under Hold. Two payloads had no entry in the data lists, because their ports
were added after the lists were written: ``dl_slot`` and ``srs`` of ``olm_ingress``, read with
``dl_slot_valid`` and ``srs_valid``, and ``occ`` of ``olm_dlapply``, read with ``occ_valid``.
They are X after reset with the second reset held low as well, and they are now in
``GATE_DATA_olm_ingress`` and ``GATE_DATA_olm_dlapply``. With ``out_rst_n`` held low, as before,
the ``olm_ulapply`` netlist also passes. The routed netlists of these units were not checked
again: the reduced ``olm_ulapply`` layout has no routed netlist, ``olm_dlapply`` has not been laid
out, and no routed ``olm_ingress`` was on the machine.

Reduced ``olm_top``
"""""""""""""""""""

The full-size ``olm_top`` has had no gate-level simulation, as its synthesized netlist of about
14 million cells is beyond Icarus. The top is simulated at the reduced configuration
(``CFG_REDUCED``: 8 antennas, 4 per beat, 2 layers), whose netlist is made by

.. code-block:: sh

   make synth DESIGN_TOP=olm_top VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

The flow hands the pair to slang as ``-G CFG=olm_pkg::CFG_REDUCED``, and slang accepts a package
constant of the struct type there, so no wrapper module is needed. The netlist's ``olm_top`` has
the ports of the reduced harness (``dv/tests/top/olm_top_reduced.sv``), each struct flattened to
a vector of the same name. Its figures are these.

.. list-table::
   :header-rows: 1

   * - cells
     - area (um^2)
     - macros
     - setup slack at ``WC``
     - total negative slack at ``WC``
     - hold slack at ``BC``
     - Yosys wall time
     - Yosys peak memory
     - timing wall time
     - timing peak memory
   * - 1,064,779
     - 155,940
     - 6 ``fakeram7_256x256``, 1 ``fakeram7_64x256``
     - 1,024.0
     - 0.0
     - -1.9
     - 29 min 45 s
     - 1.48 GB
     - about 3 min
     - not measured

The macros are the H buffer (``fakeram7_64x256``), the ``olm_dlapply`` FIFO (two), the two
``olm_ulapply_fifo`` banks and the two weight banks. Every other array behind the RAM wrappers has
4,096 bits or less and stays flops. The hold slack is a register that drives the write data of
an ``olm_dlapply`` FIFO macro, the case described under Hold. The figures are those of the RTL
with the H read change described below. The netlist of the RTL before it (commit ``b65585e``)
had 1,064,497 cells and the same slacks. Both runs shared the machine with a layout run and other
synthesis runs.

``make gate-top`` runs ``gate_mixed`` (``dv/tests/top/top_gate_cocotb.py``) on that netlist. The
netlist's ``olm_top`` is the testbench top, and the run compares against the model with
``OLM_CFG=CFG_REDUCED``. The test configures 4 PRBs, one group, with 2 layers in both
directions. Symbol 0 of both streams comes before any estimate, the DMRS and SRS estimates of
symbol 1 follow, and symbols 2 and 3 of both streams use the new weights. Every beat of
``m_ul_layer`` and ``m_dl_ant`` is compared bit for bit with the model, with the output latencies
of both directions, the occurrence and retirement counters, the CE drop counts and
``WLAT_DL_MAX``. The same test passes on the RTL at the reduced configuration in 3,956 cycles.

On an earlier netlist (1,005,869 cells) the test failed. At 9,083.49 ns, in cycle 3,349 of the
3,956 that the RTL run takes, the first ``m_ul_layer`` beat of symbol 2 was offered with all 64
bits of ``tdata`` unknown, so it could not be compared with the model. The X was traced in Icarus
on the RTL itself, written out by Yosys after ``proc`` and ``memory -nomap`` with ``OLM_ASAP7``
defined and with the macro models of ``scripts/gate_sim.py``, so that every register and RAM word
starts at X as in the netlist. That run failed at the same beat and time, in 20 s instead of 26
minutes.

Followed back unit by unit, the weight rows that ``olm_ulapply`` used were unknown in full, and
so were the rows that ``olm_wstore`` had read from its macro and the COMMIT rows of ``olm_wform``
(``cm_row`` rows 0 and 1, and the shift fields of the sideband row). The downlink rows
(``dl_cm_row``) were unknown in the same way. Inside ``olm_wform`` the rows of ``A^-1``, the H
rows from the H buffer and the coefficients were known, while the H operands of
``olm_wform_mac`` (``h_even``, ``h_odd``) were unknown from the second step of every row. They
come from the local H copy in ``olm_wform_compute``, which was read in all eight steps of a row.
At 2 layers a row has one column pair, so only the words of step 0 are ever written.

In the steps past the last column pair no coefficient is selected, so the coefficient operand of
the multipliers is zero and the product is zero for any H. The cell models do not resolve this.
The module ``olm_cmul3_1`` of the netlist of ``b65585e`` (the multipliers of ``olm_wform_mac``)
was simulated alone with a zero coefficient. With H unknown, the partial products of the signed upper halves of H
(``k1_hi``, ``k2_hi`` and ``k3_hi``) and both outputs are unknown in their upper 33 or 34 bits,
while 200 random known values of H give a zero product every time. In that module 114 cells have
an output that is the same for every known H but X in the model. The ``XNOR2x2`` cell
``_15263_``, for example, receives on one input the sign of ``b_re_q[15:8]`` and on the other
its complement, so it gives 0 in any circuit. The RTL result does not depend on the unwritten
words. The RTL run in Icarus passes bit for bit with those words set to 0 or to all ones, and
``gate_mixed`` passes in Verilator from zero, one and random initial values
(``+verilator+rand+reset`` 0, 1 and 2).

``olm_wform_compute`` now reads the H word of the last column pair in those steps (see the weight
formation document). This adds 2 cells to the unit at ``CFG_REDUCED`` and none at the default
configuration, where every step has a column pair. The assertion ``a_hram_loaded`` checks that
every H read addresses a loaded word, and it fails in ``test_olm_wform_reduced`` on the old RTL.
With the change the RTL run in Icarus from X passes, as do ``smoke``, ``dl_smoke`` and
``random_mixed`` in the same kind of run, and ``gate_mixed`` passes on the netlist made from it.

``make gate`` (``GATE_TOP=olm_top`` and ``GATE_NETLIST`` set to the netlist) passes on both
netlists. Every output bit of the reduced ``olm_top``, data included, is known at the end of reset
from X and in the 4 cycles after it.

.. list-table::
   :header-rows: 1

   * - command
     - result
     - wall time
     - peak memory
   * - ``make gate-top``, earlier netlist
     - ``gate_mixed`` fails at cycle 3,349 with X in an output ``tdata``
     - 25 min 45 s, of which about 2 min compile in Icarus
     - 10.1 GB (the Icarus compile), 4.0 GB the simulation
   * - ``make gate-top``, netlist with the H read change
     - ``gate_mixed`` passes, every beat of both streams equal to the model
     - 29 min 0 s, of which 26 min 33 s simulation
     - 10.6 GB
   * - ``make gate GATE_TOP=olm_top``, earlier netlist
     - every output bit known after reset, with no output left out
     - 2 min 55 s
     - 10.1 GB (the Icarus compile)
   * - ``make gate GATE_TOP=olm_top``, netlist with the H read change
     - every output bit known after reset, with no output left out
     - 2 min 48 s
     - 10.6 GB (the Icarus compile)

Synthesis of the units changed in release 1.1
---------------------------------------------

The units that release 1.1 rebuilt were synthesized at ``CFG_DEFAULT`` with ``make synth
DESIGN_TOP=<module>`` (``TMPDIR=/tmp``) on the release RTL. Slack is before placement, as in
Results.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - macros
     - setup slack at ``WC``
     - hold slack at ``BC``
   * - ``olm_alloc``
     - 7,623
     - 24 ``fakeregfile_128x64``
     - 799
     - 31
   * - ``olm_wstore_dl``
     - 95,691
     - 80 ``fakeram7_256x256``
     - 1,389.9
     - 4.3
   * - ``olm_dlapply``
     - 4,691,894
     - 9 ``fakeram7_256x256``, 13 ``fakeregfile_32x46``
     - 663.7
     - -1.9

``olm_alloc`` holds the tables of the three newest slots and the shadow in four banks with one
replica per reader, every replica over the 4,096 bits that the RAM wrapper keeps in flops, so the
112,549 cells of release 1.0 become 7,623 cells and 24 register-file macros. Its worst setup path
runs from ``dl_slot`` through the boundary decision to a replica's read enable. The worst path of
``olm_wstore_dl`` outside its RAM port is the cycle that decides a promotion and a landing commit
(1,403.1 ps of slack). The worst path of ``olm_dlapply`` is in the scale stage that release 1.0
already had, and its 24-cycle input delay adds 13 register-file macros and no path among the 20
worst. Its hold slack of -1.9 ps is the input-to-register case of the Hold section, which hold
repair after clock tree synthesis is left to fix. ``olm_dlapply`` took 1 h 4 min.

Layouts of the units changed in release 1.1
-------------------------------------------

Release 1.1 rebuilt three units that had been laid out or sized for layout before. ``olm_regs``
gained the ``DL_SWITCH`` register, the promotion and cancellation counters of the downlink bank
and wait states for shadow transfers during the copy. ``olm_alloc`` now keeps its three newest
slot tables and the shadow in register files, with one replica for each reader, and the downlink
weight bank is the new module ``olm_wstore_dl``. Release 1.1 also changed ``olm_seq``,
``olm_ingress`` and the uplink ``olm_wstore``, whose layouts (see Runs and Runs with hardened
blocks) read earlier RTL and were not made again. The runs below read the RTL of commit
``37f63d0``, the first two at the default configuration, with the floorplan of the small units (40%
utilization, the macro placer, ports on every edge) and the ports timed from the clock at one
register of each block (see Constraints). No setting was added to ``syn/config.mk`` for them.
Each ran alone among the layout runs of this section, beside one layout run of other units and
the synthesis and test runs of other work, so their run times are upper bounds.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_regs``
     - ``olm_alloc``
   * - command
     - ``make pnr PNR_TOP=olm_regs NUM_CORES=2``
     - ``make pnr PNR_TOP=olm_alloc NUM_CORES=2``
   * - cells at synthesis, routed
     - 11,079, 11,036
     - 7,623, 10,916 at global routing
   * - cell area, macro area (um^2)
     - 1,464.5, 0
     - 1,213.0, 6,741.5 at global routing, tap and end cells included
   * - macros
     - none
     - 24 ``fakeregfile_128x64``
   * - utilization
     - 41.1%
     - 41.3%
   * - routed nets
     - 12,687 of 12,687
     - not reached, 11,728 nets globally routed with no overflow
   * - DRC
     - 0
     - not reached, 2,703 violations after the first iteration
   * - setup, recovery at ``WC``
     - 759.2, 997.9
     - 418.8, 1,378.8 at global routing
   * - hold, removal at ``WC``
     - 82.5, 46.1
     - not reported at global routing
   * - setup, recovery at ``BC``
     - 1,407.9, 1,630.0
     - not reported at global routing
   * - hold, removal at ``BC``
     - 37.3, 50.5
     - 0.5, 43.9 at global routing
   * - run time, memory
     - 54 min 7 s, 4.05 GiB
     - 44 min 7 s to the stop, 6.10 GiB (the detailed router)

``olm_regs`` routed with no DRC violation and no negative slack of any check at either corner.
Its ports were timed from ``dl_inflight[0]``. No endpoint failed hold at clock tree synthesis or
after global routing, so no hold buffer was added. The worst setup path runs from the input
``paddr[8]`` through the address decode into the event counter ``u_events.count[592]``, and the
worst recovery path from ``rst_n`` through nine buffers into ``u_events.count[987]``. The detailed
router took 7 iterations (2,969 violations after the first, 322 after the second) and 42 min 55 s
of the run time. Against the fourth run on the release 1.0 RTL (see Runs), the block has 728 more
routed cells and gained 36.3 ps of setup slack at ``WC``, and its hold slack at ``BC`` is within
0.1 ps of that run.

The ``olm_alloc`` layout is not finished. Its 24 macros were placed by the macro placer on a core
of 19,267 um^2, and placement, clock tree synthesis and global routing passed. Its ports were
timed from ``arm_lag[0]``. Clock tree synthesis found 24 endpoints failing removal (worst -15.4,
from ``rst_n`` into the response register ``u_ce_reader.rsp[1]``) and repaired them with one hold
buffer. Global routing needed 3 extra iterations to clear its overflow and used 12.3% of the
routing resource, with 179,540 um of wire. After it one endpoint failed hold and was repaired
with 2 hold buffers. The slacks in the table are those after that repair, with parasitics
estimated from global routing. The worst setup path runs from the input ``dl_slot[5]`` through the
slot boundary into the read enable of a replica macro of the CE reader
(``u_ce_reader.g_full.u_cur``), the path that synthesis named with 799 ps. The worst hold path,
0.5 ps at ``BC``, is the register ``write_entry[21]`` into the write data of a macro of the same
replica. The first iteration of the detailed router took 22 min 40 s and left 2,703 violations.
The run was stopped at 20% of the second iteration, at 6.1 GiB, when the available memory of the
machine stayed under 3 GB beside another layout run whose detailed router held 11.7 GB. No second
run was started for release 1.1. The layout was finished later (see Layouts one level down).

The downlink bank ``olm_wstore_dl`` was not laid out. At the default configuration it has 95,691
cells and 80 ``fakeram7_256x256`` at synthesis, over the 40,000 cells that a layout may have
here, so it was started at ``CFG_REDUCED`` (144 slots of 3 rows of 256 bits) by

.. code-block:: sh

   make pnr PNR_TOP=olm_wstore_dl VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

That variant takes the floorplan of the small units, as ``syn/config.mk`` gives a floorplan of
its own only to ``olm_hbuf`` and ``olm_wstore``. At ``CFG_REDUCED`` the bank still has 60,746
cells and 12,926.1 um^2 at synthesis, with 2 ``fakeram7_256x256``. The RAM is 579 cells and the
free list 1,592, and the remaining 58,575 are the bank's own logic, chiefly the switch table of
69 groups and its decision multiplexer, which are sized by the carrier and not by antennas or
layers. The run was therefore stopped by hand in the floorplan step, 13 min 27 s after it
started, as the bank is over 40,000 cells at either size. Yosys took 10 min 2 s and 0.28 GB.
Timed at the floorplan with ideal clocks, the worst setup slack at ``WC`` is 1,365.8, from the
input ``occ`` into ``occ_rel_q``, and the worst hold slack is 4.3, from the input ``cm_row`` into
the write data of a macro.

Gate-level runs
~~~~~~~~~~~~~~~

Run times and memory are those of ``/usr/bin/time`` around each command.

.. list-table::
   :header-rows: 1

   * - command
     - netlist
     - result
     - run time
     - memory
   * - ``make gate-regs REGS_NETLIST=<synthesized netlist>``
     - synthesized ``olm_regs`` of the run above
     - the 13 tests other than ``counter_saturates`` pass
     - 12 min 2 s
     - not measured
   * - ``make gate GATE_TOP=olm_regs``
     - routed ``olm_regs``
     - every output known after reset, with no output left out
     - 5.0 s
     - 0.17 GB
   * - ``make gate-regs``
     - routed ``olm_regs``
     - the 13 tests other than ``counter_saturates`` pass, ``VERSION`` reads 1.1.0
     - 13 min 18 s
     - 0.76 GB
   * - ``make gate GATE_TOP=olm_alloc GATE_NETLIST=<synthesized netlist>``
     - synthesized ``olm_alloc`` of the run above
     - fails to compile in Icarus, 216 port errors at the 24 ``fakeregfile_128x64``
     - 1.3 s
     - 0.08 GB
   * - ``scripts/gate_sim.py reset`` with ``--data ce_rsp ul_rsp dl_rsp``, and a corrected
       ``fakeregfile_128x64`` model
     - synthesized ``olm_alloc`` of the run above
     - every other output known after reset
     - 3.1 s
     - 0.11 GB

At the time of these runs ``scripts/gate_sim.py`` took the platform's Verilog model of a macro
whenever one existed. The models of ``fakeregfile_128x64`` and ``fakeregfile_64x64`` have the ports of a one-port RAM
(``addr_in``, ``we_in``, ``wd_in``, ``ce_in``, ``clk``), while their LEF and Liberty views and the
wrapper ``olm_ram_1r1w`` have a read and a write port, so no netlist with these macros compiles.
The model of ``fakeregfile_32x46`` has the right ports but one ``end`` too many in its read
process, so it does not compile either. The corrected model of the second row was made outside
the repository, from that of ``fakeregfile_32x46`` resized to 128 x 64 with the read process
mended. With it, a write address that is unknown during reset marks the whole array unknown, as
the model's rule for unknown addresses has it. Only the responses, which are left out of the
check, are read from the arrays, so the reset check still passes. ``scripts/gate_sim.py`` now
writes every macro model itself (see Gate-level simulation), and the reset check compiles and
passes on the same netlist with those models (see Layouts one level down).

``make gate-regs`` reads ``olm_alloc`` as RTL, from its four sources and ``olm_ram_1r1w``, and
built and ran on both netlists with the source list of the Makefile. The register testbench now
has 14 tests, of which ``counter_saturates`` is left out as before.

Layouts one level down
----------------------

The runs below continue the hardened blocks of the datapath units (see Hardened blocks) and the
allocation layout of release 1.1. Every run read the RTL of commit ``37f63d0``, the RTL of release
1.1, and ran with 3 threads, except the third start of ``olm_alloc``, which ran with 6 from
detailed routing on. At most two layout runs ran at a time, beside a full-size ``make
synth`` of ``olm_top`` (Yosys at about 7 GB) and the builds, tests and proofs of other work, with
a load average of 11 to 26 on the 8 cores, so their run times are upper bounds. Cells at synthesis are those of
``synth_stat.txt``, with a hardened block counted as one cell, and the other figures are those of
``syn/layout_summary.py``. These layouts ended before the layout report counted the ports without
a minimum or a maximum delay. The final report step of ``olm_cmul3``, ``olm_inv_lane``,
``olm_apply_tree`` and ``olm_alloc`` was later run again on copies of their work folders, through
the flow's ``run`` target with a script that loads ``6_final.odb`` and its parasitics and sources
``syn/layout_report.tcl``. The summary passes each of them with every port given both delays and
with the figures below.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_cmul3`` (``base``)
     - ``olm_inv_lane``
     - ``olm_apply_tree`` (``ul_reduced``)
     - ``olm_alloc``
     - ``olm_ulapply`` (first attempt)
   * - command
     - ``make pnr PNR_TOP=olm_cmul3 NUM_CORES=3``, then ``make abstract PNR_TOP=olm_cmul3``
     - ``make pnr PNR_TOP=olm_inv_lane NUM_CORES=3``, then ``make abstract
       PNR_TOP=olm_inv_lane NUM_CORES=3``
     - ``make pnr PNR_TOP=olm_apply_tree FLOW_VARIANT=ul_reduced NUM_CORES=3``, then ``make
       abstract`` with the same variables
     - ``make pnr PNR_TOP=olm_alloc NUM_CORES=3``, resumed from detailed routing with
       ``NUM_CORES=6``
     - ``make pnr PNR_TOP=olm_ulapply VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=3``
   * - configuration
     - ``AW`` 16, ``BW`` 16
     - full size
     - ``N`` 4, ``IW`` 33
     - ``CFG_DEFAULT``
     - ``CFG_REDUCED``
   * - cells at synthesis, routed
     - 7,396, 7,241
     - 24,127, 23,465
     - 609, 780
     - 7,623, 7,844
     - 38,441, not reached
   * - macros
     - none
     - none
     - none
     - 24 ``fakeregfile_128x64``
     - 8 ``olm_cmul3`` (``base``), 2 ``fakeram7_256x256``
   * - cell area (um^2), utilization
     - 925.9, 40.3%
     - 3,071.9, 40.1%
     - 97.6, 47.0%
     - 1,033.4 and 6,741.5 of macros, 40.4%
     - core of 76,770 um^2 at 40%
   * - routed nets
     - 7,283 of 7,283
     - 23,553 of 23,553
     - 910 of 910
     - 11,732 of 11,732
     - not reached
   * - DRC
     - 0
     - 0
     - 0
     - 0 on the third start
     - not reached
   * - setup, recovery at ``WC``
     - 1,303.4, none
     - 493.3, none
     - 1,530.1, none
     - 491.3, 1,458.5
     - 777.3 after detailed placement
   * - hold, removal at ``WC``
     - 101.9, none
     - 34.0, none
     - 90.1, none
     - 51.4, 53.3
     - not reached
   * - setup, recovery at ``BC``
     - 1,769.5, none
     - 1,668.7, none
     - 1,872.2, none
     - 1,234.2, 1,826.8
     - not reached
   * - hold, removal at ``BC``
     - 50.0, none
     - 23.9, none
     - 71.7, none
     - 4.8, 47.3
     - not reached
   * - run time, memory
     - 1 h 22 min 24 s, 2.87 GiB; abstract 48 s, 0.39 GiB
     - 1 h 33 min 1 s, 7.07 GiB; abstract 43 s, 0.62 GiB
     - 5 min 26 s, 1.33 GiB; abstract 16 s, 0.29 GiB
     - 2 h 5 min 38 s to the first stop, 6.52 GiB; resumed detailed router 26 min 32 s, 6.54 GiB;
       third start 27 min 31 s, 7.73 GiB
     - 43 min 39 s to clock tree synthesis, 1.14 GiB
   * - result
     - routed, no DRC violation, no negative slack; abstract written
     - routed, no DRC violation, no negative slack; abstract written
     - routed, no DRC violation, no negative slack; abstract written
     - routed on the third start, no DRC violation, no negative slack; the first two stopped at
       20% of the second detailed routing iteration
     - not finished, stopped in clock tree synthesis to leave the machine to the CI run

A block has no asynchronous pins, so it has no recovery or removal check, which the summary
reports as none.

``olm_cmul3`` gave the same figures as its run on the RTL of ``095ef26`` (see Runs with hardened
blocks), with its ports timed from ``a_im_q[0]`` and four detailed routing iterations (1,110,
68, 13 and 0 violations). The detailed router took 1 h 0 min 16 s of its run time. Its abstract is the one that ``olm_gram``, ``olm_ulapply`` and
``olm_dlapply`` place at ``CFG_REDUCED``.

``olm_inv_lane`` routed on this second attempt, with no DRC violation and no negative slack at
either corner, and its abstract exists, so ``olm_inv`` can now place its four lanes as macros.
Its ports were timed from ``a0[0]``, and no endpoint failed hold at clock tree synthesis or after
global routing, so no hold buffer was added. Global routing had no overflow, with 117,168 um of
wire and 16.4% of the routing resource, and a worst setup slack of 437.1 at ``WC`` with its
parasitics. The detailed router took six iterations (4,621, 471, 282, 25, 3 and 0 violations) in
1 h 5 min 36 s, and its peak of 7.07 GiB is the peak of the run. The worst setup path runs from
``c0[2]`` to ``rr1[0][72]`` at both corners, and the worst hold endpoint is ``a0[13]`` at ``WC``
and ``a5[0]`` at ``BC``. Synthesis timed the same lane alone with 802.9 before placement (see
Worst paths).

``olm_apply_tree`` at ``ul_reduced`` is the adder tree of four products of ``olm_ulapply`` at
``CFG_REDUCED``. It routed clean, with its ports timed from ``out_data[0]``, no hold repair and
four detailed routing iterations (87, 5, 4 and 0 violations). Its core was sized for 40% of the
85.0 um^2 of synthesis, and the 132 input and 35 output buffers that placement adds bring the
routed cell area to 97.6 um^2 and the utilization to 47.0%. ``syn/blocks.mk`` does not yet name
it as a block of ``olm_ulapply``, so its abstract has no parent.

The first two starts of the ``olm_alloc`` layout did not finish. Synthesis, floorplan, placement, clock tree synthesis
and global routing gave the figures of the earlier attempt (see Layouts of the units changed in
release 1.1), with the ports timed from ``arm_lag[0]``, 24 endpoints failing removal at clock
tree synthesis repaired with one hold buffer, 179,540 um of wire and 2 hold buffers after global
routing. The first iteration of the detailed router again ended with 2,703 violations, after
1 h 8 min 45 s, three times its time on the earlier attempt. The router was stopped at 20% of
the second iteration, 1 h 33 min 54 s after it started, when the available memory of the
machine fell under 1.2 GB. The same command then resumed the run from the global routing
result, with nothing in the design or settings changed, on a less loaded machine. The first
iteration ended with the same 2,703 violations after 18 min 25 s, and the router was stopped
again at 20% of the second iteration, 26 min 32 s after it started, at 6.54 GiB, when the
available memory fell under 1.2 GB beside the full-size synthesis and the work of others. Both
stops came at the same point, early in the second iteration, with the router at about 6.5 GiB.
A third start, the same command with ``NUM_CORES=6`` on a machine with less load, resumed from
the same global routing result with nothing in the design or settings changed. Its detailed
router ended the first iteration with the same 2,703 violations, and its six later iterations
left 199, 123, 4, 1, 1 and 0. The layout meets the release criteria: every net routed, no DRC
violation and no negative setup, hold, recovery or removal slack at ``WC`` or ``BC``. The worst
slack is the hold slack of +4.8 ps at ``BC``. The whole flow reported 58 min 55 s over its steps
and a peak of 7.73 GiB, and the resumed part took 27 min 31 s.

``olm_ulapply`` at ``CFG_REDUCED`` is 38,441 cells with its 8 multipliers as ``olm_cmul3``
macros, under the 40,000 cells of a unit layout, and this is its first run. The macro placer put
the 8 blocks and the two FIFO macros on a core of 76,770 um^2, and placement ended with a worst
setup slack of 777.3 at ``WC``, with parasitics estimated from placement. The run was held in
clock tree synthesis after 43 min 39 s of steps, at 0.8 GB, to leave the machine to other work, and it had
not gone further by the end of this work. Its routing, DRC, timing after routing and ``make
gate`` are not known. The reduced ``olm_gram`` of 24,228 cells needed 12.0 GiB in its first
detailed routing iteration (see Runs with hardened blocks), so ``olm_ulapply`` can be expected to
need more than that.

Second ``olm_ulapply`` layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced ``olm_ulapply`` was laid out again on the RTL of commit ``0a288fa``, in which
``olm_apply_scale`` is one ``olm_apply_scale_lane`` per layer (proved equivalent to the code it
replaces by eqy). The command and settings are those of the first attempt. The 8 multipliers are
the routed ``base`` block of the table above, whose work folder was copied instead of being laid
out again, because ``git diff 67c06bf 0a288fa -- rtl/common/olm_cmul3.sv`` is empty. The run
shared the machine with the full-size synthesis of ``olm_top`` (Yosys at 5.7 GB), the layout of
another unit, and the proofs and tests of other work. Figures marked as after global routing
come from the flow's global routing report and from the same checks as ``syn/layout_report.tcl``
run on ``5_1_grt.odb`` with global routing parasitics.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_ulapply`` (second attempt)
   * - command
     - ``make pnr PNR_TOP=olm_ulapply VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=3``, run twice
   * - RTL
     - ``0a288fa``
   * - cells at synthesis, routed
     - 38,076, not reached
   * - macros
     - 8 ``olm_cmul3`` (``base``), 2 ``fakeram7_256x256``
   * - core, utilization
     - 76,650 um^2, 40%
   * - routed nets
     - not reached (40,004 nets globally routed, no overflow)
   * - DRC
     - not reached (1,454 violations at 40% of the first detailed routing iteration)
   * - setup, recovery at ``WC``
     - 683.2, 1,118.1 after global routing
   * - hold, removal at ``WC``
     - 35.8, 40.1 after global routing
   * - setup, recovery at ``BC``
     - 1,527.7, 1,582.1 after global routing
   * - hold, removal at ``BC``
     - 10.2, 42.2 after global routing
   * - ``make gate``
     - not run, no routed netlist (the synthesized netlist passes the same reset check)
   * - result
     - not finished, stopped twice in the first detailed routing iteration for lack of memory

The wall time and peak memory of each stage are those that the flow logs for its steps.

.. list-table::
   :header-rows: 1

   * - stage
     - wall time
     - peak memory
   * - synthesis
     - 2 min 22 s
     - 0.40 GiB
   * - floorplan and macro placement
     - 2 min 55 s
     - 0.48 GiB
   * - placement
     - 26 min 43 s
     - 1.14 GiB
   * - clock tree synthesis
     - 2 min 33 s
     - 0.93 GiB
   * - global routing
     - 15 min 24 s
     - 1.75 GiB
   * - detailed routing, first start
     - 21 min 49 s, stopped at 40% of the first iteration
     - 15.77 GiB
   * - detailed routing, second start
     - 18 min 5 s, stopped at 10% of the first iteration
     - 9.69 GiB

Placement ended with a worst setup slack of 773.8 at ``WC``, with parasitics estimated from
placement. The ports were timed from ``entry[186]``. Clock tree synthesis built a tree of 293
buffers, 5 to 6 levels deep to the 4,143 registers and 2 levels to the 10 macros. The macro clock pins
are reached earlier than the registers (a setup skew of 159.5 ps from a register to a FIFO
macro), which the setup slack absorbs. Repair after clock tree synthesis found no setup
violation and 9 hold endpoints, fixed with 9 hold buffers. Global routing had no overflow after
2 extra iterations, with 376,401 um of wire and 6.5% of the routing resource, and needed no
repair. After global routing the worst setup path runs from ``stage_q[188]`` to
``u_scale.g_layer[0].u_lane/part_hi_re[41]`` at ``WC``, and the worst hold path from
``stage_q[136]`` to ``stage_q[97]`` at ``BC``.

The detailed router did not fit beside the other work on the machine. In the first start it grew
from 1.7 GiB after track assignment to 8.4 GiB at 10% of the first iteration and 14.8 GiB at
20%, and held about that up to 40%, where it had 1,454 violations. The memory watchdog of the
machine stopped it there, 21 min 49 s after the step began, when the available memory fell to
1.0 GB. The same command then resumed the run from the global routing result with nothing
changed, beside the detailed router of another layout at 5 GB. It was stopped by hand at 10% of
the first iteration, at 9.7 GiB, when the available memory fell to 2.5 GB, to avoid having the
watchdog stop the proofs and tests of other work before it. The layout therefore has no routed
netlist, DRC count or timing after routing. The same command resumes it from global routing and
needs about 17 GB of free memory, more than the machine has beside the full-size synthesis.

The reset check from X was run on the synthesized netlist of this run with the routed
``olm_cmul3`` netlist, by ``make gate GATE_TOP=olm_ulapply FLOW_VARIANT=reduced
GATE_NETLIST=build/pnr/olm_ulapply/results/asap7/olm_ulapply/reduced/1_2_yosys.v``. Every checked
output is known after reset (26 s, 0.9 GB). The drop position of ``evt`` (``evt[31:0]``) is
not checked, because ``olm_regs`` reads it only with ``evt.fifo_drop``, and it is the only
output that stays unknown when every bit is checked. Note that the check holds ``out_rst_n`` low
throughout, so the output FIFO stays in reset.

Gate-level runs one level down
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``scripts/gate_sim.py`` now writes each macro model from the pins of the macro's Liberty view
(see Gate-level simulation), so a netlist with register files compiles in Icarus. Run times and
memory are those of ``/usr/bin/time`` around each command.

.. list-table::
   :header-rows: 1

   * - command
     - netlist
     - result
     - run time
     - memory
   * - ``scripts/gate_sim.py reset <netlist> olm_alloc --data ce_rsp ul_rsp dl_rsp``
     - synthesized ``olm_alloc`` of the run above (``1_2_yosys.v``), 24 ``fakeregfile_128x64``
     - every checked output known after reset; the same without ``--data``
     - 3.0 s
     - 0.11 GB
   * - ``make gate GATE_TOP=olm_alloc``
     - routed ``olm_alloc`` of the third start, 24 ``fakeregfile_128x64``
     - every checked output known after reset
     - 3.4 s
     - not measured
   * - ``make gate GATE_TOP=olm_ulapply FLOW_VARIANT=reduced``
     - routed ``olm_ulapply`` at ``CFG_REDUCED``
     - not run, the layout is not finished
     -
     -

``olm_cmul3``, ``olm_inv_lane`` and ``olm_apply_tree`` have no reset and only data outputs, so
they have no reset check of their own and are simulated inside their parents.

Runs on the RTL of ``0a288fa``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below read the RTL of commit ``0a288fa``, which moves the switch table of
``olm_wstore_dl`` into ``olm_wstore_dl_switch`` and the scale of one lane of ``olm_apply_scale``
into ``olm_apply_scale_lane``. The layouts ran one at a time with 2 threads, beside a full-size
``make synth`` of ``olm_top``, a layout run of other work and its tests and proofs, so their run
times are upper bounds. Cells at synthesis are those of ``synth_stat.txt``. The layout figures
are those of ``syn/layout_summary.py``, and the run times and memory of ``make synth``,
``make abstract`` and ``make gate`` are those of ``/usr/bin/time``. The three layouts ended
before the layout report counted ports without a minimum or a maximum delay, so their final
report step was run again with the same ``make pnr`` command after its log was moved aside. The
summary then passes each of them with every port given both delays, and with the same figures.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_wstore_dl_switch``
     - ``olm_apply_scale_lane`` (``dl``)
     - ``olm_inv_out``
     - ``olm_inv_pivot``
   * - command
     - ``make synth DESIGN_TOP=olm_wstore_dl_switch NUM_CORES=2``, and the same with
       ``VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" FLOW_VARIANT=reduced``
     - ``make pnr PNR_TOP=olm_apply_scale_lane FLOW_VARIANT=dl NUM_CORES=2``, then ``make
       abstract`` with the same variables
     - ``make pnr PNR_TOP=olm_inv_out VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=2``
     - ``make pnr PNR_TOP=olm_inv_pivot VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=2``
   * - RTL commit
     - ``0a288fa``
     - ``0a288fa``
     - ``0a288fa``
     - ``0a288fa``
   * - configuration
     - ``CFG_DEFAULT`` and ``CFG_REDUCED``, one netlist
     - ``IN_W`` 37, full size
     - ``CFG_REDUCED``
     - ``CFG_REDUCED``
   * - cells at synthesis, routed
     - 58,352, not laid out
     - 11,171, 10,800
     - 19,844, 19,383
     - 13,924, 13,635
   * - macros
     - none
     - none
     - none
     - none
   * - cell area (um^2), utilization
     - 7,016.2 at synthesis
     - 1,293.2, 39.7%
     - 2,755.3, 40.8%
     - 1,799.0, 40.1%
   * - routed nets
     - not laid out
     - 10,876 of 10,876
     - 19,534 of 19,534
     - 13,788 of 13,788
   * - DRC
     - not laid out
     - 0
     - 0
     - 0
   * - setup, recovery at ``WC``
     - 562.9 at synthesis with ideal clocks, recovery not timed
     - 751.8, none
     - 1,199.1, 1,954.4
     - 1,124.3, 2,129.4
   * - hold, removal at ``WC``
     - not timed
     - 42.4, none
     - 38.3, 55.5
     - 37.3, 46.9
   * - setup, recovery at ``BC``
     - not timed
     - 1,514.4, none
     - 1,728.9, 2,064.0
     - 1,865.7, 2,145.7
   * - hold, removal at ``BC``
     - 36.9 at synthesis with ideal clocks, removal not timed
     - 43.0, none
     - 29.6, 47.1
     - 25.2, 47.7
   * - run time, memory
     - 17 min 45 s and 7 min 34 s, 0.51 GiB each
     - 46 min 55 s, 3.57 GiB; abstract 45 s, 0.43 GiB
     - 1 h 23 min 4 s, 6.53 GiB
     - 31 min 21 s, 4.31 GiB
   * - ``make gate``
     - synthesized netlist at full size: every output known after reset, no output left out
     - not run, no reset and only data outputs
     - routed netlist: every checked output known after reset
     - routed netlist: every checked output known after reset
   * - result
     - not laid out, over 40,000 cells at either size
     - routed, no DRC violation, no negative slack; abstract written
     - routed, no DRC violation, no negative slack
     - routed, no DRC violation, no negative slack

``olm_wstore_dl_switch`` reads the configuration only through its group count (69) and its
slot count (144), which ``CFG_REDUCED`` keeps, and both syntheses gave the same cells, area and
slacks. Its 58,352 cells are mostly the 69 table entries (5,597 flops in all) and the read
multiplexers of the counted, occurring and landing groups. The switch is over the 40,000 cells
of a layout at either size and was not laid out. At synthesis its worst setup path runs from
the input ``land_group[0]`` through the landing read multiplexer to the output
``free_slot[21]`` (depth 23), and its worst path into a register also starts at
``land_group[0]`` and ends in the table (1,016.7). The synthesized full-size netlist leaves reset
with every output known in Icarus, with no output left out, in 36 s and 0.70 GiB (``make gate
GATE_TOP=olm_wstore_dl_switch GATE_NETLIST=<its 1_2_yosys.v>``). The Makefile therefore has no
``GATE_DATA`` line for it.

The ``dl`` scale lane is the lane that ``olm_dlapply`` places 32 times at full size. Its ports
were timed from ``biased_im[0]``. No endpoint failed hold at clock tree synthesis or after global
routing, and global routing had no overflow with 45,120 um of wire. The detailed router took four
iterations (2,004, 135, 73 and 0 violations) in 30 min 38 s, and its 3.57 GiB is the peak of the
run. The worst setup path runs from the input ``scale[12]`` to ``part_hi_im[45]``. No parent
names the lane in ``syn/blocks.mk`` yet.

``olm_inv`` at ``CFG_REDUCED`` was synthesized with its lanes by ``make synth DESIGN_TOP=olm_inv
VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" FLOW_VARIANT=reduced NUM_CORES=2`` in 16 min 34 s
and 0.58 GiB, to 194,089 cells. The cells of one instance of each module are given below.

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - cells of one instance
   * - ``olm_inv``, outside its submodules
     - 1
     - 1,105
   * - ``olm_inv_dp``, outside its submodules
     - 1
     - 29,023
   * - ``olm_inv_lane``, in ``olm_inv_dp``
     - 4
     - 23,851
   * - ``olm_inv_pivot`` with its ``olm_recip``, in ``olm_inv_dp``
     - 2
     - 13,854
   * - ``olm_inv_coef``, in ``olm_inv_dp``
     - 2
     - 10,441
   * - ``olm_inv_out``
     - 1
     - 19,967

With its four lanes as blocks, ``olm_inv_dp`` still has 77,613 cells, over the 40,000 cells of a
layout. It would come under that only with its two ``olm_inv_coef`` and two ``olm_inv_pivot``
hardened as well, which leaves 29,023 cells and eight blocks, and this was not done. The largest
submodules under 40,000 cells are therefore ``olm_inv_out`` and ``olm_inv_pivot``, which were
laid out alone. Neither contains a lane. The Yosys step of each ran just ahead of ``make pnr``
through the flow's ``synth`` target, in the same work folder and with the same variables, and
the run time above counts it.

``olm_inv_out`` routed clean, with its ports timed from ``ainv_valid``. No endpoint failed hold
at clock tree synthesis or after global routing, so no hold buffer was added, and global routing
had no overflow with 113,769 um of wire. The detailed router took five iterations (4,801, 508,
253, 1 and 0 violations) in 1 h 4 min 57 s, and its 6.53 GiB is the peak of the run.
The worst setup path runs from the input ``in_rows[184]`` to ``s1_exp[0][6]``, and the worst
hold path at ``BC`` from ``s1_rob[3]`` to ``s2_entry[276]``. Its ``ainv`` output is the read
data of its row buffer, read only with ``ainv_valid``, and is left out of the reset check
(``GATE_DATA_olm_inv_out``). Without that, the synthesized netlist fails the check on ``ainv``
alone, as the buffer starts at X.

``olm_inv_pivot`` routed clean, with its ports timed from ``a_ctx[0]``, no hold buffer and no
overflow in global routing (50,491 um of wire). The detailed router took four iterations (1,392,
114, 29 and 0 violations) in 21 min 9 s, and its 4.31 GiB is the peak of the run. The worst setup
path at ``WC`` runs inside ``olm_recip``, from ``r1_5[0]`` to ``p6[49]``, and the worst hold path
at ``BC`` from ``stage_f[2]`` into the seed of the reciprocal. The outputs ``r``, ``r_ctx`` and
``r_row`` leave the reciprocal pipeline, which has no reset, and are read only with ``r_valid``,
so they are left out of the reset check (``GATE_DATA_olm_inv_pivot``). Without that, the
synthesized netlist shows them at X in the last cycle of reset and the first after it, and every
other output known. The flag outputs stay in the check.

Reduced ``olm_top`` on the RTL of release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist that ``make gate-top`` reads was made again on the RTL of commit ``37f63d0`` by the
command of Reduced ``olm_top`` above, with ``NUM_CORES=2``, beside the layout runs of this
section and the full-size synthesis.

.. list-table::
   :header-rows: 1

   * - cells
     - area (um^2)
     - macros
     - setup slack at ``WC``
     - total negative slack at ``WC``
     - hold slack at ``BC``
     - Yosys wall time
     - Yosys peak memory
     - ``make synth`` wall time
     - ``make synth`` peak memory
   * - 1,010,924
     - 158,193.8
     - 7 ``fakeram7_256x256``, 1 ``fakeram7_64x256``, 24 ``fakeregfile_128x64``
     - 1,072.3
     - 0.0
     - -1.9
     - 1 h 6 min 19 s
     - 1.51 GB
     - 1 h 10 min 27 s
     - 2.29 GB

Against the netlist of release 1.0 (1,064,779 cells), the allocation tables have moved into the
24 register files, and the downlink bank and its switch table have been added. The worst setup
path runs from ``u_wform.u_side/u_recip/tag[1][363]`` to ``u_wform.u_side/s5_nv_high[42]``,
depth 33. The hold slack is a register that drives the write data of an ``olm_dlapply`` FIFO
macro, the case described under Hold. The peak memory of ``make synth`` is the largest resident
size of one process of the run, as ``/usr/bin/time`` reports it.

.. list-table::
   :header-rows: 1

   * - command
     - design
     - result
     - run time
     - memory
   * - ``scripts/gate_sim.py test <netlist> --toplevel olm_top --test-module top_gate_cocotb
       --test-dir dv/tests/top --env OLM_CFG=CFG_REDUCED --exclude gate_mixed --work
       build/gate/top``
     - the netlist above
     - ``gate_tdd`` passes, every output beat of both streams equal to the model, with the
       version of every downlink beat, the switch counters and the other registers it checks
     - 52 min 8 s, of which 46 min 55 s simulation
     - 10.1 GB (the Icarus compile)
   * - ``make gate-top``
     - the netlist above
     - not run
     -
     -
   * - ``scripts/gate_sim.py test`` with the same arguments and no ``--exclude``
     - the RTL written out by Yosys, every register and RAM word starting at X
     - ``gate_mixed`` and ``gate_tdd`` pass
     - 6 min 17 s
     - 0.23 GB
   * - ``gate_mixed`` and ``gate_tdd`` in Verilator, through the harness of the reduced top-level
       tests, ``+verilator+rand+reset+2``
     - the RTL
     - both pass, in 10.8 us and 14.7 us of simulated time
     - 3 min 4 s with the build
     - 0.42 GB

The first row is the command of ``make gate-top`` with ``gate_mixed`` left out. ``make gate-top``
runs both tests in one simulation, about an hour on this netlist, and its Icarus compile needs
about 10.6 GB. That much memory was free only late in these runs, which left time for one
test, so ``gate_tdd``, which had never run on a netlist, was run alone.
``gate_tdd`` therefore passes on a netlist from X, with the SRS of the S slot promoted at symbol
0 of the D slot and the SRS of the U slot at symbol 3. ``gate_mixed`` has not been run on this
netlist. It passed on the netlist of release 1.0 (see Reduced ``olm_top``).

The RTL of the third row was written out by Yosys after ``read_slang`` with ``SYNTHESIS`` and
``OLM_ASAP7`` defined and ``CFG`` set to ``CFG_REDUCED``, then ``proc``, ``memory -nomap`` and
``bwmuxmap``, with the initial values dropped as the flow drops them. The macros are the models
of ``scripts/gate_sim.py``. This run uses the same testbench and the same start from X as the
netlist run, in a few minutes instead of about an hour, but it does not replace the netlist run.

Detailed routing with two router threads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reduced ``olm_ulapply`` and ``olm_gram`` were laid out once more with the router's threads at
two, because the detailed router's memory was thought to grow with its thread count. Both read
the RTL of ``38cf785`` (the same units as ``0a288fa``), with the ``base`` ``olm_cmul3`` laid out
again first (``make pnr PNR_TOP=olm_cmul3 NUM_CORES=4``, then ``make abstract``, 8 min 2 s, the
figures of the table in Layouts one level down). ``olm_gram`` was given a lower core utilization
as well. The machine was shared with simulation and proof jobs of other work (load average
about 24 to 46, 7 to 10 GB in use), and a watchdog stopped a detailed router when the available
memory fell under 1.5 GB.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_ulapply`` (third attempt)
     - ``olm_gram`` (second attempt)
   * - command
     - ``make pnr PNR_TOP=olm_ulapply VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=2``
     - ``make pnr PNR_TOP=olm_gram VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED"
       FLOW_VARIANT=reduced NUM_CORES=2 CORE_UTILIZATION=30``
   * - core, utilization after global routing
     - 76,650 um^2, 40%
     - 78,561 um^2, 30%
   * - global routing
     - no overflow, 376,401 um, 6.5% of the resource
     - no overflow, 252,112 um, 4.0% of the resource
   * - setup at ``WC`` after clock tree synthesis, after global routing
     - 778.5, 683.2
     - 974.3, 922.7
   * - detailed routing
     - stopped at 20% of the first iteration, 0 violations so far, at 15.5 GiB after 22 min 16 s
     - stopped at 10% of the first iteration, 0 violations so far, at 13.8 GiB after 10 min 59 s
   * - result
     - not finished, no routed netlist
     - not finished, no routed netlist

Placement, clock tree synthesis and global routing of ``olm_ulapply`` gave the figures of the
second attempt. Two threads did not lower the detailed router's memory: it reached 15.5 GiB at
20% of the first iteration, against 14.8 GiB at 20% with three threads in the second attempt,
and ``olm_gram`` at 30% utilization reached 13.8 GiB at 10%, against 12.0 GiB at the end of the
first iteration at 40% in release 1.1. Neither router had reported a violation when it was
stopped. Each needs at least the memory it reached, more than the machine has free beside other
work, so neither layout finishes here whatever the thread count, and neither was run on an idle
machine. The routers were run one after the other, each beside the other work of the machine but
not beside the other layout.

Synthesis of ``olm_kbest``
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth DESIGN_TOP=olm_kbest NUM_CORES=2`` was started on the RTL of kbest-rtl ``c31b0cc``
(before the scaled distance ``α_i`` was widened to 26 bits) and stopped after 1 h 44 min, still in
the ABC mapping of Yosys: the four tree levels, the LLR stage and the record scaling had been
mapped and ``olm_kbest_select`` had started, at about 6 GB. It was stopped to leave the machine
to the CI run of this work, so ``olm_kbest`` has no cell count and no slack, and its timing at
368.64 MHz is not known. ``make synth DESIGN_TOP=olm_ulapply`` at ``CFG_REDUCED`` with the search
inside was not run. The paths most likely to be long are the queue read, layer select and
20 x 16 product of the first cycle, the subtract and square at the start of each level, the rank
count and 32-way survivor select of each selection, and the 26 x 20 product of ``α_i``.

The same command was started again on commit ``8d297a7`` with 2 threads. After about four hours
it was still in the ABC mapping of the first ``olm_kbest_select`` instance, at about 6 GB, when
the machine was stopped, and its log was lost with it. The unit therefore still has no
synthesis result.

The same command ran to the end on commit ``f286ba0``, whose RTL is that of ``8d297a7``, in
2 h 13 min 51 s with a peak of 7.6 GiB, pinned to four cores beside tests and a CI run. ABC
mapped ``olm_kbest_select`` in about 20 minutes and ``olm_kbest_select_1`` in about 35. The
full-size unit has 1,963,022 cells and 247,233 µm² after synthesis.

.. list-table::
   :header-rows: 1

   * - check
     - slack (ps)
     - path
   * - setup at ``WC``, ``clk``
     - -231.0 (TNS -10,232.9)
     - ``in_index[0]`` to ``bprod_re1[143]``, depth 54, with the 542.6 ps input delay of the
       SDC as its longest stage. The paths from ``in_index`` into ``bprod_*1``, ``grid_*1`` and
       ``mod_q`` are the only ones that fail.
   * - setup at ``WC``, register to register
     - +193.8
     - ``index_q[4]`` to ``qprod2[797]``, depth 55, longest stage 102.2 ps
   * - setup at ``WC``, ``clk_io`` (outputs)
     - +1,503.2
     -
   * - hold at ``BC``
     - +30.6 (``clk``), +92.1 (``clk_io``)
     -

``in_index`` selects the record queue entry and the layer in the first cycle of the search, and
the SDC gives every unit input 20% of the period (``syn/constraint.sdc``). olm_ulapply drives
``in_index`` from its stage register (``stage_q[STAGE_OUT].rec_index``), so inside olm_ulapply
the path has that budget free, but ``make synth DESIGN_TOP=olm_ulapply`` with the search inside
was not run to show it.

``make synth DESIGN_TOP=olm_top NUM_CORES=2`` was started on ``f286ba0`` beside it and was killed
by the kernel's out-of-memory killer after 11 min 32 s, at 10.8 GiB, in the optimisation after
the technology mapping, while the simulation builds of other work took the rest of the memory.
It was not started again, because a whole run needs over three hours and the CI run of this
work needed the memory. The full-size timing of ``olm_top`` is therefore still that of
``0a288fa``.

Runs with the reset assertion timed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below time the clear and preset arcs (see Reset assertion). They read the RTL of
commit ``dc26242``, which the flow changes of this section leave as it is. ``olm_ingress`` at
``CFG_REDUCED`` has registers on both resets, and it was synthesized and laid out by

.. code-block:: sh

   make synth DESIGN_TOP=olm_ingress VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2
   make pnr PNR_TOP=olm_ingress VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

The layout started on commit ``f8b64be``, which enables the arcs in every step, and its final
report step ran on ``96418f5``, which adds the crossing to the reports. The two differ in no file
that the earlier steps read. It ran with 2 threads beside a reduced ``make synth`` of
``olm_top`` and the simulations of other work. The layout figures are those of
``syn/layout_summary.py``. The crossing is the path from ``rst_n`` through the clear arcs of the
datapath registers to the data pins of the registers on ``sys_rst_n``.

.. list-table::
   :header-rows: 1

   * - figure
     - synthesis
     - layout
   * - cells
     - 17,091
     - 17,179
   * - cell area (um^2), utilization
     - 2,606.9
     - 2,661.6, 41.9%
   * - routed nets, DRC
     - not laid out
     - 17,861 of 17,861, 0
   * - setup, recovery at ``WC``
     - 1,215.4 (ideal clocks), not timed
     - 439.3, 1,824.7
   * - hold, removal at ``WC``
     - not timed
     - 53.2, 47.3
   * - setup, recovery at ``BC``
     - not timed
     - 1,145.6, 2,005.5
   * - hold, removal at ``BC``
     - 30.6 (ideal clocks), not timed
     - 30.5, 47.6
   * - crossing, setup and hold at ``WC``
     - 1,634.2, 134.1
     - 1,289.5, 357.8
   * - crossing, setup and hold at ``BC``
     - 1,920.2, 90.4
     - 1,758.6, 201.5
   * - run time, memory
     - Yosys 14 s, 0.18 GB
     - 42 min 29 s, 5.98 GiB
   * - ``make gate``
     - every output known after reset but those of ``GATE_DATA_olm_ingress``, 3.2 s, 0.20 GB
     - the same, 2.9 s, 0.19 GB
   * - result
     - no negative slack
     - routed, no DRC violation, no negative slack

The worst setup path of the layout now starts at ``rst_n``. It runs through the clear arc of
``u_ce/pipe_first[0]`` and the write enables of the CE job FIFO into its storage
``u_ce/u_job_fifo/mem[9][76]``, which has no reset. On the routed block of ``b65585e``, without
the arcs, the worst setup slack at ``WC`` was 837.0. The worst crossing path for setup runs from
``rst_n`` through the clear arc of ``u_ul/len_count[0]`` to the length event register
``u_ul/evt_length``, and for hold through the preset arc of ``u_ul/unchecked`` to
``u_ul/evt_framing``. Clock tree synthesis and global routing found no hold violation, so no
hold buffer was added. The detailed router took four iterations (3,869, 299, 123 and 0
violations) in 32 min 58 s, and its 5.98 GiB is the peak of the run. Global routing laid
94,321 um of wire.

``make gate`` ran on both netlists with ``GATE_BLOCKS=`` and ``VERILOG_TOP_PARAMS="CFG
olm_pkg::CFG_REDUCED"``. The fields left out of ``evt`` are bits 47:37 and 31:0, so the strobes
``kbest_linear`` and ``kbest_accept`` (bits 35 and 36) are checked.

The other units that the reset timing and the current RTL changes touch were not laid out in
these runs. ``olm_seq`` (full size) and the reduced ``olm_ulapply`` wait for RTL that was still
being changed, and the detailed router of the reduced ``olm_ulapply`` needs more than 15 GiB
(see Detailed routing with two router threads). ``olm_dlapply`` is over 40,000 cells at
``CFG_REDUCED`` and is not laid out, as before. The parents of ``olm_apply_fifo_out`` are
``olm_ulapply_fifo`` and ``olm_dlapply_fifo``, inside those two units.

The reduced ``olm_top`` was synthesized on the same RTL by

.. code-block:: sh

   make synth DESIGN_TOP=olm_top VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

beside the ``olm_ingress`` layout, the synthesis of another unit and simulations of other work.
Its Yosys step took 1 h 23 min 53 s and 3.98 GB, most of it in the ABC mapping of the K-best
modules. The first timing step stopped on a fault of the report script. The timing was then
run again on the same netlist with the report script and SDC of this branch, through the flow's
``run`` target as ``make synth`` runs it, with the SDC copied into the results folder, because
``make synth`` synthesizes again when the SDC changes. That step took 4 min 32 s and 5.19 GB
(``/usr/bin/time``).

.. list-table::
   :header-rows: 1

   * - cells
     - area (um^2)
     - macros
     - setup slack at ``WC``
     - total negative slack at ``WC``
     - hold slack at ``BC``
   * - 1,670,090
     - 253,819.2
     - 10 ``fakeram7_256x256``, 1 ``fakeram7_64x256``, 24 ``fakeregfile_128x64``, 9
       ``fakeregfile_32x46``
     - 336.9
     - 0.0
     - -1.9

Clocks and reset drivers are ideal here. The crossing starts at ``u_regs/soft_rst``, runs
through the clear arcs of ``u_dp_rst.chain[1]`` and of 20,620 datapath clear pins, and ends at
the data pins of 7,731 registers on ``sys_rst_n``.

.. list-table::
   :header-rows: 1

   * - crossing in the reduced ``olm_top``
     - ``WC``
     - ``BC``
   * - setup slack
     - 1,776.6, into ``u_regs/u_events/count[460]``
     - 2,274.2
   * - hold slack
     - 259.5, into ``u_ingress.u_dl.evt_framing``
     - 119.4

The worst setup path of the block lies in the K-best search, from
``u_ulapply/u_kbest/index_q[32]`` to ``g_level[1].u_level/term_x2[266]`` (depth 53). Paths
from the soft reset through the clear arcs into the unreset pipeline registers of the K-best
search follow at 400.7 and above. The hold slack is a register that drives the write data of an
``olm_dlapply`` FIFO macro, the case described under Hold. Without the exception on ``rst_n``
the same netlist reported -28.6 at ``WC`` (total -46.6), on paths from ``rst_n`` through the
clear arcs of the synchronizer into the K-best registers ``grid_im1``, ``bprod_im1`` and
``bprod_re1``, with the port's input budget of 542.6 at their start.

Runs after the per-direction commits and the output FIFO changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output FIFO changes touched ``olm_ulapply`` and ``olm_dlapply``, and the per-direction commits
touched ``olm_seq`` and ``olm_wform``. Neither apply unit has a layout of its present RTL, and
their output FIFOs were laid out alone (see Layouts of the output FIFOs).

``make pnr PNR_TOP=olm_ulapply VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" FLOW_VARIANT=reduced
NUM_CORES=2`` was started on commit ``cea71aa`` (the uplink FIFO change). Yosys took 55 min 10 s
and 2.6 GB, 2,780 s of it in ABC. With the K-best search inside, the unit at ``CFG_REDUCED`` has
631,314 cells, far above the 40,000 cells that ``make pnr`` takes whole, where the last layout
attempts (before the search) had 38,076. The floorplan then stopped because the work folder had
no abstract of the ``olm_cmul3`` block. The block was laid out again for it on commit
``89091d3`` by ``make pnr PNR_TOP=olm_cmul3 NUM_CORES=2`` and ``make abstract PNR_TOP=olm_cmul3``:
7,241 cells, every net routed, 0 DRC, worst setup +1,303.4 ps at ``WC``, worst hold +50.0 ps at
``BC``, no reset crossing (the block has no reset), 12 min 43 s and 2.64 GiB, the same figures as
its row in the README. Its first report step stopped OpenSTA with a segmentation fault in
``get_fanin`` on a design without asynchronous pins, which commit ``2ff2b76`` avoids. The
``olm_ulapply`` run was not resumed, because the unit is not laid out whole at its size and its
submodules were not laid out alone. ``olm_seq`` (full size) and ``olm_dlapply`` were not run.

``make synth DESIGN_TOP=olm_wform_result`` was started on the four result buffers and stopped in
its timing step by the report script of that time (``get_pins -leaf``), which commit ``19331fd``
replaced. ``make synth DESIGN_TOP=olm_wform_result NUM_CORES=2`` was run again on the eight result
buffers (commit ``7da5ed1``, the ``olm_wform`` RTL of main): 79,515 cells with 32
``fakeregfile_128x64``, worst setup +1,052.2 ps at ``WC`` (from ``rst_n`` through the clear arc of
an order queue pointer to ``retire_ready``), worst hold +4.3 ps at ``BC`` (from ``wr_row`` to the
macros), longest stage into the macros 143.5 ps, 2 min 5 s and 0.64 GB. The weight formation
document gives these figures.

Layouts of the output FIFOs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two output FIFOs were laid out alone through their wrappers (see Output FIFO floorplans),
on the RTL of commit ``a3085d0``, which the wrappers of ``c6be50f`` and the floorplans of
``88ff780`` leave as it is. At synthesis the uplink wrapper has 26,316 cells with 10
``fakeram7_256x256`` (31,384.5 um^2) and the downlink wrapper 33,423 cells with 9
(29,876.3 um^2), so both were started at full size by

.. code-block:: sh

   make pnr PNR_TOP=olm_ulapply_fifo_wrapper NUM_CORES=2
   make pnr PNR_TOP=olm_dlapply_fifo_wrapper NUM_CORES=2

two at a time, beside the layouts, proofs and simulations of other work. Neither full-size layout
finished. Run times and memory are those of ``/usr/bin/time`` around each command.

.. list-table::
   :header-rows: 1

   * - start
     - uplink FIFO
     - downlink FIFO
   * - macro placer (``c6be50f``)
     - no endpoint failing hold at clock tree synthesis, with the ports timed from a macro's
       clock pin; global routing without overflow after 18 extra iterations, 922,342 um of wire,
       20 hold buffers; detailed routing stopped by hand at 20% of the first iteration with
       2,037 violations, at 18.0 GB, when the available memory fell to 3 GB; 47 min 48 s
     - stopped in clock tree synthesis: 1,532 endpoints failing hold (worst -135.5, a macro
       ``wd_in`` pin), and hold repair stopped at the resizer's buffer limit after 8,624 hold
       buffers (``RSZ-0060``); 12 min 37 s, 1.30 GB
   * - floorplan of ``88ff780``
     - clock tree synthesis: 1,509 endpoints failing hold (worst -203.1, into ``late_data``),
       repaired with 4,470 hold buffers; global routing without overflow after one extra
       iteration, 573,448 um of wire, 272 hold buffers; detailed routing stopped at 10% of the
       first iteration, at 14.3 GB, by a memory watch of this work when the available memory fell
       to 2.3 GB beside the downlink router; 36 min 23 s
     - clock tree synthesis: 797 endpoints failing hold (worst -102.0, a macro ``wd_in`` pin),
       repaired with 3,051 hold buffers; global routing without overflow after 10 extra
       iterations, 634,117 um of wire, 5,267 hold buffers in 42 min 50 s; detailed routing
       stopped by hand at 70% of the first iteration with 5,235 violations, at 19.8 GB, when the
       available memory fell to 3.3 GB; 1 h 24 min 54 s

Clock tree synthesis builds the macros a tree of their own, in which one buffer drives a group
of macros over long wires. Timed again with that tree, the placed block of the first downlink
start reaches the macros 614 ps after the clock port at ``BC`` and the registers 360 ps after it.
Every port or register that drives a macro pin directly therefore fails hold when the ports are
timed from a register, and every port that drives a register fails hold when they are timed
from a macro, as in the second uplink start. In its first iteration the detailed router of
either FIFO reached 18 to 20 GB at full size, more than the machine has beside other work, so
the full-size layouts stop there.

Both FIFOs were then laid out at ``CFG_REDUCED`` by

.. code-block:: sh

   make pnr PNR_TOP=olm_ulapply_fifo_wrapper VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2
   make pnr PNR_TOP=olm_dlapply_fifo_wrapper VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

two at a time, with the files of ``88ff780``. The Yosys step of each ran just ahead of
``make pnr`` through the flow's ``synth`` target, in the same work folder and with the same
variables. The layout figures are those of ``syn/layout_summary.py``. The crossing is the path
from ``rst_n`` through the clear arcs of the datapath registers to the data pins of the
registers on ``out_rst_n``. ``make gate`` ran with the same ``VERILOG_TOP_PARAMS`` and
``FLOW_VARIANT`` on the routed netlists.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_ulapply_fifo_wrapper``
     - ``olm_dlapply_fifo_wrapper``
   * - cells at synthesis, routed
     - 9,389, 10,895
     - 6,073, 6,394
   * - macros
     - 4 ``fakeram7_256x256``
     - 2 ``fakeram7_256x256``
   * - cell area (um^2), utilization
     - 1,580.2, 42.0%
     - 1,013.1, 39.5%
   * - routed nets, DRC
     - 12,631 of 12,631, 0
     - 7,470 of 7,470, 0
   * - setup, recovery at ``WC``
     - 851.4, 1,722.4
     - 1,073.1, 1,907.6
   * - hold, removal at ``WC``
     - 74.1, 50.2
     - 19.3, 33.0
   * - setup, recovery at ``BC``
     - 1,309.8, 1,934.8
     - 1,373.9, 2,033.5
   * - hold, removal at ``BC``
     - 6.4, 73.4
     - 10.4, 38.7
   * - crossing, setup and hold at ``WC``
     - 1,169.9, 392.2
     - 1,223.7, 237.7
   * - crossing, setup and hold at ``BC``
     - 1,638.9, 245.0
     - 1,676.3, 135.5
   * - run time, memory
     - 42 min 38 s, 8.08 GiB
     - 23 min 9 s, 4.03 GiB
   * - ``make gate``
     - every output known after reset, 2.6 s, 0.13 GB
     - the same, 1.6 s, 0.09 GB
   * - result
     - routed, no DRC violation, no negative slack
     - routed, no DRC violation, no negative slack

The uplink ports were timed from a macro's clock pin. Clock tree synthesis repaired 108
endpoints failing hold with 112 hold buffers, and after global routing (one extra iteration,
154,200 um of wire) 338 endpoints with 558. The detailed router took seven iterations (2,430,
356, 197, 13, 2, 2 and 0 violations), and its 8.08 GiB is the peak of the run. The worst setup
path runs from ``rst_n`` through the clear arc of ``held[6]`` into ``late_data[253]``,
and the worst hold path at ``BC`` from ``late_data[284]`` to a macro of bank 1.

The downlink ports were timed from the register ``held[0]``, and no endpoint failed hold at
clock tree synthesis or after global routing (63,727 um of wire). The detailed router took seven
iterations (1,739, 283, 173, 14, 1, 1 and 0 violations). The worst setup path runs from
``rst_n`` to the output ``in_drop``, and the worst hold path at ``BC`` from ``rd_ptr[5]`` to the
address of a macro.

In both FIFOs the crossing is the path of the output register of ``olm_apply_fifo_out``. For
setup it runs through the clear arc of the read pointer ``stage_rd[1]`` into ``m_data``, and for
hold through the clear arc of the stage count into ``m_valid``. The output register is cleared by
``out_rst_n``, so the reset check takes every output, data included, and the Makefile has no
``GATE_DATA`` list for the wrappers. The figures above are those of ``make gate`` with that
Makefile.

Runs on the RTL of ``4e33c7c``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Commit ``4e33c7c`` gives ``olm_seq`` the uplink credit, the H slots of each direction and the
downlink issue rule beside a held commit, and changes ``olm_wform`` and ``olm_ingress``. The
later commits up to ``00a8380`` change no RTL. ``olm_seq`` was laid out at full size by
``make pnr PNR_TOP=olm_seq NUM_CORES=2``, beside the reduced layout of the uplink FIFO, the
synthesis of the reduced ``olm_top`` below and the simulations of other work. Its figures are
those of ``syn/layout_summary.py``.

.. list-table::
   :header-rows: 1

   * - figure
     - ``olm_seq``
   * - cells at synthesis, routed
     - 18,222, 17,079
   * - macros
     - none
   * - cell area (um^2), utilization
     - 2,479.6, 40.7%
   * - routed nets, DRC
     - 17,391 of 17,391, 0
   * - setup, recovery at ``WC``
     - 503.7, 1,841.9
   * - hold, removal at ``WC``
     - 34.6, 56.5
   * - setup, recovery at ``BC``
     - 1,317.7, 2,025.2
   * - hold, removal at ``BC``
     - 36.8, 59.5
   * - crossing
     - none, the block has one reset
   * - run time, memory
     - 36 min 10 s, 6.03 GiB
   * - ``make gate GATE_TOP=olm_seq``
     - every output known after reset but those of ``GATE_DATA_olm_seq``, 2.9 s, 0.19 GB
   * - result
     - routed, no DRC violation, no negative slack

The ports were timed from ``dl_count[0]``. No endpoint failed hold at clock tree synthesis or
after global routing (97,721 um of wire), so no hold buffer was added. The detailed router took
five iterations (4,522, 470, 253, 10 and 0 violations). The worst setup path runs from ``rst_n``
through the clear arc of ``u_desc/end_done[9]`` into ``retire_cycles[15]``, and the worst hold
path at ``WC`` from the input ``gram_rsp[6]`` to ``wr_gram[6]``. Yosys took 23 s and 0.18 GB.

The reduced ``olm_top`` was synthesized on the same RTL by

.. code-block:: sh

   make synth DESIGN_TOP=olm_top VERILOG_TOP_PARAMS="CFG olm_pkg::CFG_REDUCED" \
     FLOW_VARIANT=reduced NUM_CORES=2

beside the ``olm_seq`` layout, the reduced layout of the uplink FIFO for its first minutes and
the layouts and simulations of other work. Its Yosys step took 1 h 17 min 30 s and 4.01 GB,
and its timing step about 5 min, with 5.54 GB as the largest resident size of the run
(``/usr/bin/time``, 1 h 22 min 40 s in all).

.. list-table::
   :header-rows: 1

   * - cells
     - area (um^2)
     - macros
     - setup slack at ``WC``
     - total negative slack at ``WC``
     - hold slack at ``BC``
   * - 1,722,328
     - 260,770.2
     - 10 ``fakeram7_256x256``, 1 ``fakeram7_64x256``, 24 ``fakeregfile_128x64``, 9
       ``fakeregfile_32x46``
     - 374.0
     - 0.0
     - -1.9

.. list-table::
   :header-rows: 1

   * - crossing in the reduced ``olm_top``
     - ``WC``
     - ``BC``
   * - setup slack
     - 1,776.6, into ``u_regs/u_events/count[460]``
     - 2,274.2
   * - hold slack
     - 259.5, into ``u_ingress.u_dl.evt_framing``
     - 119.4

Clocks and reset drivers are ideal here, and the crossing starts at ``u_regs/soft_rst`` as in the
run on ``dc26242``, with the same slacks. The worst setup path lies in the K-best search, from
``u_ulapply/u_kbest/index_q[32]`` to ``g_level[1].u_level/term_y2[144]`` (depth 50), and the
paths from the soft reset through the clear arcs into the K-best registers follow at 400.7. The
hold slack is the register ``u_dlapply/entry_q[160]`` into the write data of an ``olm_dlapply``
FIFO macro, the case described under Hold.
