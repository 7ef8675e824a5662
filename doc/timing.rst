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

The RTL is read by the slang frontend with ``SYNTHESIS`` and ``OLM_ASAP7`` defined. Yosys runs its
generic synthesis with ``-noabc`` and no adder map, and ABC then maps the logic to the RVT cells
with the flow's speed script and the clock period as its delay target. Optimization uses the
slow corner libraries (``CORNER = WC``), and both corners are loaded for timing.

Timing after ``make synth`` is measured on the synthesized netlist, before floorplan and
placement. Clocks are ideal and nets carry no wire load, so the slack reported here is an upper
bound. Placement adds wire and buffer delay, and high-fanout nets are only buffered there.

.. list-table::
   :header-rows: 1

   * - output
     - location under ``build/syn/<top>/``
   * - netlist
     - ``results/asap7/<top>/<variant>/1_2_yosys.v``
   * - cell and area statistics
     - ``reports/asap7/<top>/<variant>/synth_stat.txt``
   * - the flow's post-synthesis report (both corners)
     - ``reports/asap7/<top>/<variant>/1_Post_synthesis.rpt``
   * - worst setup slack at ``WC``, worst hold slack at ``BC``, 20 worst endpoints, 3 worst paths
     - ``reports/asap7/<top>/<variant>/olm_timing_wc.rpt``

``<variant>`` is ``base`` unless ``FLOW_VARIANT`` is given.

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

Reduced configurations for unit runs are kept in ``syn/olm_syn_pkg.sv``. ``CFG_ONE_LAYER`` is the
default configuration with one layer, which keeps every per-layer path of the detection array and
removes 15 of its 16 copies. It is selected with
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
halo around every macro.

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
   * - ``olm_inv_dp`` (48 row stores)
     - 4 x 912 each
     - flops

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

Unit results
------------

A unit whose netlist is too large to synthesize in about ten minutes is measured through its
submodules, each synthesized alone as its own top. A submodule's ports then carry the constraint
budgets above in place of the registers or logic that drive them in the unit. ``olm_inv`` is
measured through one lane (``olm_inv_lane``), the pivot step with its reciprocal
(``olm_inv_pivot``) and the output stage (``olm_inv_out``). ``olm_gram`` is measured through its
normalization (``olm_gram_norm``) and output buffers (``olm_gram_out``), and ``olm_wform``
through its sideband (``olm_wform_side``) and packing (``olm_wform_pack``) stages.
``olm_ulapply`` is measured whole with one layer, and ``olm_seq`` and ``olm_wstore`` whole at
full size.

.. list-table::
   :header-rows: 1

   * - top
     - configuration
     - cells
     - area (um^2)
     - setup slack at ``WC``
     - hold slack at ``BC``
     - synthesis wall time
   * - ``olm_ulapply``
     - ``CFG_ONE_LAYER``
     - 254,922
     - 62,169
     - 540.4
     - 1.4
     - 24 min
   * - ``olm_seq``
     - default
     - 15,291
     - 2,126
     - 1,421.1
     - 36.1
     - 2 min
   * - ``olm_wstore``
     - default
     - 30,900
     - 113,487
     - 902.3
     - 4.3
     - 2 min
   * - ``olm_inv_lane``
     - default
     - 22,911
     - 2,920
     - 189.6
     - 36.7
     - 3 min
   * - ``olm_inv_pivot``
     - default
     - 14,084
     - 1,789
     - 1,180.6
     - 30.8
     - 2 min
   * - ``olm_gram_norm``
     - default
     - 9,336
     - 1,228
     - 1,199.3
     - 30.8
     - 1 min
   * - ``olm_wform_side``
     - default
     - 23,325
     - 3,020
     - 592.2
     - 30.8
     - 3 min
   * - ``olm_wform_pack``
     - default
     - 80,235
     - 8,795
     - 1,408.5
     - 30.8
     - 18 min
   * - ``olm_inv_out``
     - default
     - 41,498
     - 7,956
     - 596.0
     - -2.3
     - 6 min
   * - ``olm_gram_out``
     - default
     - 143,787
     - 20,154
     - 1,643.6
     - 49.8
     - 9 min

Cells and area are those of ``synth_stat.txt`` and include the macros (40 ``fakeram7_256x256``
in ``olm_wstore``, 10 in ``olm_ulapply``, 34 ``fakeregfile_32x46`` in ``olm_inv_out``). The
hold figure of ``olm_inv_out`` is a register driving the write data of a register file macro
directly, 50 ps of macro hold time against an ideal clock. The flow repairs hold after clock tree
synthesis, so it is not a case for the RTL. The wall times were taken with ``NUM_CORES=4``.

Each row was measured by ``make synth DESIGN_TOP=<top>``, and the ``olm_ulapply`` row by
``make synth DESIGN_TOP=olm_ulapply FLOW_VARIANT=one_layer
VERILOG_TOP_PARAMS="CFG olm_syn_pkg::CFG_ONE_LAYER"``. The figures are those of the RTL as it
was read by each run. The units are still changing, so the same commands must be run again
before the figures are quoted for a release.

Critical paths
--------------

Logic depth counts the cells between the start and end registers or ports.

.. list-table::
   :header-rows: 1

   * - top
     - start
     - end
     - depth
     - slack at ``WC``
   * - ``olm_ulapply``
     - ``stage_q[188]`` (pipeline control register)
     - ``u_scale.g_layer[0].part_hi_re[45]``
     - 41
     - 540.4
   * - ``olm_ulapply``
     - ``u_array.g_layer[0].g_ant[30].u_cmul.p_im[1]``
     - ``u_array.g_layer[0].u_tree_im.g_level[1].g_node[7].sum[33]``
     - 42
     - 542.5
   * - ``olm_seq``
     - input ``wf_cmd_ready``
     - ``wf_cmd[101]``
     - 19
     - 1,421.1
   * - ``olm_wstore``
     - input ``cm_row_valid``
     - ``u_ram`` macro enables (row 1)
     - 5
     - 902.3
   * - ``olm_inv_lane``
     - input ``b[25]``
     - ``ii1[47]`` (24 x 24 product)
     - 46
     - 189.6
   * - ``olm_inv_pivot``
     - ``u_recip.seed4[0]``
     - ``u_recip.r1_5[25]``
     - 32
     - 1,180.6
   * - ``olm_gram_norm``
     - input ``in_tag[22]``
     - ``cand_value[39]``
     - 21
     - 1,199.3
   * - ``olm_wform_side``
     - input ``in_tag[2]``
     - ``s1_prod[32]``
     - 37
     - 592.2
   * - ``olm_wform_pack``
     - input ``row_im[1300]``
     - ``mag_or_q[43]``
     - 14
     - 1,408.5
   * - ``olm_inv_out``
     - input ``in_rows[1461]``
     - ``s1_exp[0][1]``
     - 29
     - 596.0
   * - ``olm_gram_out``
     - input ``wr_data[24]``
     - ``g_col[13].u_col.g_flop.mem[1][31]`` (column store in flops)
     - 12
     - 1,643.6

No path fails at synthesis. The two paths of ``olm_ulapply`` are the scale multiply and the
4-input adder tree stage over 33-bit products, about 2,150 ps each. The flow does not retime
(``SYNTH_RETIME_MODULES`` is not set), so every stage is timed as written. No register of
``olm_cmul3`` is among the 20 worst endpoints of the ``olm_ulapply`` run, and the 20th has a
slack of 596.6.

Cases for the unit designers
----------------------------

No measured path fails. These items need a change in the RTL or a check before the units are
synthesized whole.

.. list-table::
   :header-rows: 1

   * - unit
     - finding
     - suggested change
   * - ``olm_inv``
     - ``a_pipe`` in ``olm_inv_dp`` (``cf_row_t`` of 2 x 4 entries) is inferred as a memory of
       2 words of 3,648 bits, which is over the flow's 4,096-bit memory limit, so the flow will
       refuse ``olm_inv`` and ``olm_top``. This was found by elaborating ``olm_top`` in Yosys with
       ``memory_collect``, not by a synthesis run.
     - declare it as a packed array so that it stays in flops, as ``stage_q`` of
       ``olm_ulapply_fifo`` does
   * - ``olm_inv``
     - ``olm_inv_lane`` has the smallest margin, 189.6 at ``WC`` over 46 cells. Its first stage
       multiplies the 24-bit mantissas of ``c`` and ``b`` straight from the lane inputs, 1,962 ps
       after the input budget. In ``olm_inv_dp`` the coefficient ``c`` of a row unit drives 16
       lanes, so each of its bits reaches about 768 partial-product gates, and the buffer tree
       that placement builds there is not in this figure.
     - register ``c`` in each lane, or let the first stage form only the partial products
   * - ``olm_gram``
     - the 64-input adder tree in ``olm_gram_array`` (three stages of 4-input sums, the last over
       39-bit sums with a fifth operand for the negation) was not measured
     - none yet. The 4-input stage of ``olm_ulapply`` over 33-bit inputs takes about 2,150 ps,
       so the wider last stage should be checked when ``olm_gram_array`` is synthesized

Not measured
------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - ``olm_top``, and ``olm_ulapply``, ``olm_inv``, ``olm_gram`` and ``olm_wform`` at full size
     - ``olm_ulapply`` with 16 layers was stopped after 8 minutes in Yosys at 12 GB, and with one
       layer it already takes 24 minutes, so the others were measured through their submodules
   * - ``olm_gram_array`` (64 products and the 64-input adder tree over 39-bit sums)
     - its 192 multipliers would take about an hour, judged from the ``olm_ulapply`` run with 96,
       and the tree is not a module of its own. The tree stage of ``olm_ulapply`` has the same
       form over 33-bit inputs.
   * - ``olm_wform_mac`` (128 products and the 48-bit accumulators) and ``olm_inv_dp`` (32 lanes
       and the row stores)
     - size, for the same reason
   * - ``make synth`` on ``olm_top``
     - not run, for the size reasons above
   * - ``make pnr``, and timing after placement, clock tree synthesis and routing
     - not run for any unit. A ``make pnr`` on ``olm_wstore`` was stopped during its synthesis
       step to leave the machine to the ``olm_ulapply`` run, so ``syn/config.mk`` has not been
       tried beyond synthesis (floorplan utilization, macro placement and the power grid around
       the macros are untested)
