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
(``olm_cmul3``, ``olm_ulapply_tree`` and ``olm_inv_lane``) are first timed alone, register to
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
     - ``olm_wstore``
     - top module of ``make pnr``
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
   * - ``olm_wstore`` (uplink bank)
     - 1,275 x 2,048
     - 5 x 8 ``fakeram7_256x256``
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

``olm_top`` contains 292 macros: 58 ``fakeram7_256x256`` and 234 ``fakeregfile_32x46``.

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
   * - input delay, every input but ``clk``
     - maximum 542.6 ps (20% of the period), minimum 54.3 ps (2%)
   * - output delay, every output
     - maximum 542.6 ps, minimum 54.3 ps
   * - asynchronous reset and set pins of every register
     - false path

The exception on the asynchronous pins has one reason. The reset nets reach every control flop
without buffers until placement, so recovery and removal checks on them are meaningless before
the flow has built a reset tree, and only data pins are timed. Reset release is synchronous in
the block (``olm_rst_sync``). The exception stays in force through ``make pnr``, because the flow
writes the constraints once after synthesis, so recovery and removal are not signed off by the
flow.

A modelled module is timed alone with the same constraints, and only its register-to-register
paths are reported there. Its port paths are timed in the top through its model.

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
     - 4,484,187
     - 601,161
     - 10 ``fakeram7_256x256``
     - 903.9
     - 0.0
     - 1.3
     - 40 min 2 s
     - 2.04 GB
     - 2 min
     - 2.77 GB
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

The ``olm_top`` row was measured by ``make synth`` on a top that did not yet instantiate the
downlink bank and ``olm_dlapply``, with ``olm_gram`` and ``olm_wform`` before their downlink
programs. That run and the row ``olm_wform`` (before register copies) read ``olm_wform`` before
its control and coefficient registers were copied near their loads. The netlist of that
``olm_wform`` run was made before ``syn/module_names.tcl`` and the OpenSTA report were added to
the flow, with the same synthesis settings otherwise. Its modules were then renamed by the same
script and the netlist timed by the current ``syn/report.tcl``, and its row gives that timing. The
``olm_ulapply`` row has not been repeated on the final RTL.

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
     - ``u_scale.g_layer[11].part_hi_im[45]`` (scale multiply)
     - 38
     - 83.2
     - 903.9
   * - ``olm_ulapply``
     - ``u_array.g_layer[3].u_tree_im.g_level[1].g_node[5].sum[1]``
     - ``u_array.g_layer[3].u_tree_im.g_level[3].g_node[1].sum[35]``
     - 31
     - 106.3
     - 1,143.0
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
63.6. In ``olm_ulapply`` at 16 layers the scale multiply is the worst path, and the adder tree
stages have over 1,100 ps of slack.

The final ``olm_wform`` has no failing path. Its worst path runs from the input ``ctrl``
(``dl_power``, static while jobs run) into the power scale product of ``olm_wform_power``. The
ready inputs of the commit ports no longer reach the weight row macros. The read address register
``read_row`` of ``olm_wform_result`` drives the 45 macros from a small driver, a stage of about
1,465 ps that placement must buffer, and keeps over 750 ps of slack. Every stage of the exponent
bound pipeline (``olm_wform_bound``) has over 830 ps of slack. The bound pipeline and the skid
register add about 149,000 cells and 18,000 um^2 to the earlier run with register copies
(see Failing paths). The timing peak memory of this run was not separated from that of Yosys.

In ``olm_top`` every path with negative setup slack lies in ``olm_wform`` and is one of the
``olm_wform`` paths listed below, with the same depth and long stage. The worst path outside
``olm_wform`` starts at ``load_ptr`` of ``olm_gram`` and ends in the Gram dispatch lane of
``olm_seq`` (``gram_fetch_ptr``), depth 9, slack 286.6, again a small driver on a net that leaves
its module.

Failing paths
-------------

These paths had negative setup slack at ``WC`` in the run of ``olm_wform`` before register
copies, and the same paths fail in the ``olm_top`` row. Each is the worst path to its register bus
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
   * - ``make synth`` on the final ``olm_top`` with the downlink bank and ``olm_dlapply``
     - not run. The one full-size ``olm_top`` run took 1 h 31 min in Yosys (peak 4.66 GB) on a
       top without the downlink units, and the downlink units add about 4.6 million cells
       (``olm_dlapply``) and a second weight bank. The final top is expected to need over two
       hours of Yosys, which did not fit the time left after the RTL changes.
   * - ``make pnr``, and timing after placement, clock tree synthesis and routing
     - not run for any unit, so ``syn/config.mk`` has not been tried beyond synthesis
       (floorplan utilization, macro placement and the power grid around the macros are
       untested)

``olm_ulapply_tree`` is named in ``OLM_TIMING_MODELS`` but is below the size at which Yosys keeps
a module, so it is flattened into ``olm_ulapply_array`` and ``olm_dlapply_array`` and mapped once
for each of its instances there. ABC spends about 15 minutes on ``olm_ulapply_array`` for that
reason. Keeping it (``SYNTH_KEEP_MODULES``) would map it once, but that setting has not been
tried.

