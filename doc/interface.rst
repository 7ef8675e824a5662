Interface specification
=======================

Olinda-MIMO is one synchronous block on ``clk`` (368.64 MHz). Antenna data, channel estimates
and downlink layers enter on three AXI4-Stream inputs that have no ``tready``, detected uplink
layers and precoded downlink antennas leave on two AXI4-Stream outputs with ``tready``, and
software controls the block through an APB4 slave. This document specifies what is seen at those
ports and registers. The numerics of the Gram matrix, the inversion, the weight formation and the
detection are specified in the Gram engine, inversion, weight formation and uplink detection
documents, and the rules of the weight store in the weight store document.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 12 58

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, every port is sampled on its rising edge
   * - ``rst_n``
     - in
     - 1
     - system reset, active low, asserted asynchronously, released through a two-stage
       synchronizer
   * - ``s_ul_ant_tvalid``
     - in
     - 1
     - uplink antenna beat valid
   * - ``s_ul_ant_tdata``
     - in
     - 1,024
     - 32 antennas of 16-bit I and Q
   * - ``s_ul_ant_tuser``
     - in
     - 33
     - ``ul_ant_user_t``
   * - ``s_ul_ant_tlast``
     - in
     - 1
     - last beat of the symbol
   * - ``s_ce_tvalid``
     - in
     - 1
     - channel-estimate beat valid
   * - ``s_ce_tdata``
     - in
     - 1,024
     - 32 antennas of one layer, 16-bit I and Q
   * - ``s_ce_tuser``
     - in
     - 28
     - ``ce_user_t``
   * - ``s_ce_tlast``
     - in
     - 1
     - last beat of the group
   * - ``s_dl_layer_tvalid``
     - in
     - 1
     - downlink layer beat valid
   * - ``s_dl_layer_tdata``
     - in
     - 512
     - 16 layers of 16-bit I and Q
   * - ``s_dl_layer_tuser``
     - in
     - 32
     - ``dl_layer_user_t``
   * - ``s_dl_layer_tlast``
     - in
     - 1
     - last beat of the symbol
   * - ``m_ul_layer_tvalid``
     - out
     - 1
     - detected subcarrier valid
   * - ``m_ul_layer_tready``
     - in
     - 1
     - detected subcarrier accepted
   * - ``m_ul_layer_tdata``
     - out
     - 512
     - 16 layers of 16-bit I and Q, or the LLRs of a K-best group
   * - ``m_ul_layer_tuser``
     - out
     - 570
     - ``ul_layer_user_t``
   * - ``m_ul_layer_tlast``
     - out
     - 1
     - last subcarrier of the symbol
   * - ``m_dl_ant_tvalid``
     - out
     - 1
     - precoded antenna beat valid
   * - ``m_dl_ant_tready``
     - in
     - 1
     - precoded antenna beat accepted
   * - ``m_dl_ant_tdata``
     - out
     - 1,024
     - 32 antennas of 16-bit I and Q
   * - ``m_dl_ant_tuser``
     - out
     - 61
     - ``dl_ant_user_t``
   * - ``m_dl_ant_tlast``
     - out
     - 1
     - last beat of the symbol
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits [1:0] are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - byte strobes of a write
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, valid while ``s_apb_pready`` is high
   * - ``s_apb_pready``
     - out
     - 1
     - transfer complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - unmapped address, valid while ``s_apb_pready`` is high
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

Configuration
-------------

The block is built for one configuration, the ``cfg_t`` parameter ``CFG`` of ``olm_top``. The
figures in this document are those of ``CFG_DEFAULT``. ``CFG_REDUCED`` keeps every unit and the
two beats per subcarrier at a small size, for simulation and layout runs of the whole block. The
rules are the same at every configuration, with the sizes below in place of the default figures.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - size
     - ``CFG_DEFAULT``
     - ``CFG_REDUCED``
     - field of ``cfg_t``
   * - antennas, two beats of ``ant_per_beat`` each
     - 64
     - 8
     - ``num_ant``, ``ant_per_beat``
   * - layers, the largest layer count
     - 16
     - 2
     - ``num_layer``
   * - ``s_ul_ant_tdata``, ``s_ce_tdata``, ``m_dl_ant_tdata`` (32 bits per antenna)
     - 1,024
     - 128
     - ``ant_per_beat``
   * - ``s_dl_layer_tdata`` (32 bits per layer)
     - 512
     - 64
     - ``num_layer``
   * - ``m_ul_layer_tdata``, the larger of 32 ``num_layer`` and 128 K-best layers
     - 512
     - 256
     - ``num_layer``, ``kbest_layers``
   * - K-best layers, at most min(``kbest_layers``, ``num_layer``)
     - 4
     - 2
     - ``kbest_layers``
   * - K-best survivors K and children C of each survivor
     - 8, 4
     - 8, 4
     - ``kbest_survivors``, ``kbest_children``
   * - ``m_ul_layer_tuser`` (58 bits and 32 per layer)
     - 570
     - 122
     - ``num_layer``
   * - H slots
     - 16
     - 16
     - ``num_job``
   * - groups, ceil(``max_prb``/4)
     - 69
     - 69
     - ``max_prb``

``HWCFG`` reports the antennas, layers, groups and H slots of the build (0x10451040 at
``CFG_DEFAULT``, 0x10450208 at ``CFG_REDUCED``). A layer count above the
build's layers cannot be stored. A write of ``ul_layers`` or ``dl_layers`` above ``num_layer``
through the allocation window stores ``num_layer``, and it reads back as stored, so a
channel-estimate group never needs more than 2 ``num_layer`` beats. In the same way a write of
``DL_INFLIGHT`` above ``num_job`` stores ``num_job``. Each direction can hold at most half of the
H slots, ``num_job``/2.

Streams
-------

Sample layout
~~~~~~~~~~~~~

A complex sample is 32 bits with I in the lower 16 bits and Q in the upper 16 bits, both two's
complement. An antenna beat of 1,024 bits holds 32 antennas, antenna ``a`` of the beat in bits
``[32a+31:32a]``. The first beat of a subcarrier (half 0) holds antennas 0 to 31 and the second
(half 1) holds antennas 32 to 63. A layer beat of 512 bits holds 16 layers, layer ``k`` in bits
``[32k+31:32k]``.

User fields
~~~~~~~~~~~

Each ``tuser`` is a packed struct of ``olm_pkg`` whose first field is the most significant.

.. list-table:: ``s_ul_ant_tuser`` (``ul_ant_user_t``)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [32]
     - ``half``
     - 0 for antennas 0 to 31, 1 for antennas 32 to 63
   * - [31:20]
     - ``subc``
     - subcarrier, 0 to 12 N_PRB - 1
   * - [19:16]
     - ``symbol``
     - symbol in the slot, 0 to 13
   * - [15:0]
     - ``slot``
     - slot number, any value, wraps at 65,536

.. list-table:: ``s_ce_tuser`` (``ce_user_t``)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [27:21]
     - ``group``
     - group number, 0 to ceil(N_PRB/4) - 1
   * - [20:17]
     - ``symbol``
     - symbol of the DMRS (uplink) or SRS (downlink) the estimate comes from
   * - [16:1]
     - ``slot``
     - slot of that symbol
   * - [0]
     - ``dir``
     - 0 uplink, 1 downlink

.. list-table:: ``s_dl_layer_tuser`` (``dl_layer_user_t``)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [31:20]
     - ``subc``
     - subcarrier, 0 to 12 N_PRB - 1
   * - [19:16]
     - ``symbol``
     - symbol in the slot, 0 to 13
   * - [15:0]
     - ``slot``
     - slot number, any value, wraps at 65,536

.. list-table:: ``m_ul_layer_tuser`` (``ul_layer_user_t``)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [58+32k+31:58+32k+16]
     - ``side[k].gain``
     - unbiasing gain of layer ``k`` (``pfloat16_t``), k = 0 to 15
   * - [58+32k+15:58+32k]
     - ``side[k].nvar``
     - post-detection noise variance of layer ``k`` (``pfloat16_t``)
   * - [57]
     - ``ver.valid``
     - set when weights were used
   * - [56:41]
     - ``ver.slot``
     - slot of the version of the weights used
   * - [40]
     - ``ver.idx``
     - DMRS index of the version of the weights used
   * - [39:32]
     - ``flags``
     - bit 0 missing weights, bit 1 pivot, bit 2 saturation, bit 3 LLR (K-best), bits 7 to 4
       zero
   * - [31:20]
     - ``subc``
     - subcarrier, copied from the input
   * - [19:16]
     - ``symbol``
     - symbol, copied from the input
   * - [15:0]
     - ``slot``
     - slot, copied from the input

.. list-table:: ``m_dl_ant_tuser`` (``dl_ant_user_t``)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [60:45]
     - ``ver.slot``
     - slot of the SRS of the weights used, 0 when none were used
   * - [44:41]
     - ``ver.symbol``
     - symbol of the SRS of the weights used, 0 when none were used
   * - [40:33]
     - ``flags``
     - bit 0 missing weights, bit 1 pivot, bit 2 saturation, bits 7 to 3 zero
   * - [32]
     - ``half``
     - 0 for antennas 0 to 31, 1 for antennas 32 to 63
   * - [31:20]
     - ``subc``
     - subcarrier, copied from the layer beat
   * - [19:16]
     - ``symbol``
     - symbol, copied from the layer beat
   * - [15:0]
     - ``slot``
     - slot, copied from the layer beat

A ``pfloat16_t`` value is ``(1 + frac/1024) * 2^(exp - 32)`` with ``exp`` in bits [15:10] and
``frac`` in bits [9:0], and it is zero when ``exp`` is 0.

Symbols, subcarriers and groups
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

N_PRB is the value of ``CTRL.N_PRB`` (1 to 273). A symbol has 12 N_PRB subcarriers, sent as
24 N_PRB beats on ``s_ul_ant`` in the order subcarrier 0 half 0, subcarrier 0 half 1,
subcarrier 1 half 0, and so on, with ``tlast`` on the last beat. A downlink symbol is sent as
12 N_PRB beats on ``s_dl_layer``, one per subcarrier in increasing order, with ``tlast`` on the
beat of subcarrier 12 N_PRB - 1. Subcarrier ``c`` belongs to group ``floor(c/48)`` in both
directions. There are ceil(N_PRB/4) groups, and the last one holds 12, 24 or 36 subcarriers
when N_PRB is not a multiple of 4 (at 273 PRBs, 69 groups and 12 subcarriers in group 68).

Input rates
~~~~~~~~~~~

None of the inputs can be stopped. A source must keep to these rates, and a source that breaks
them loses data as described under Errors and events.

.. list-table::
   :header-rows: 1

   * - stream
     - beats
     - rate
   * - ``s_ul_ant``
     - two per subcarrier, 24 N_PRB per symbol
     - up to one beat per cycle
   * - ``s_ce``
     - 2L per group (L is the group's layer count), layer-major, beat ``b`` is layer
       ``floor(b/2)``, half ``b mod 2``
     - up to one beat per cycle, one group per 190 cycles sustained, counting the groups of
       both directions
   * - ``s_dl_layer``
     - one per subcarrier
     - at most one beat every two cycles

The ``tuser`` of a channel-estimate group is taken from its first beat. The first beat of a group
is the first beat after a beat with ``tlast``, or the first beat after either reset.

Uplink output
~~~~~~~~~~~~~

Every subcarrier whose two beats arrive as a pair (half 0, then half 1 of the same slot, symbol
and subcarrier in the next accepted beat) gives exactly one ``m_ul_layer`` beat, in input order.
``m_ul_layer_tlast`` is set on the output of a subcarrier whose half-1 beat carried
``s_ul_ant_tlast``. With ``m_ul_layer_tready`` held high, the output follows the half-1 beat by
a fixed number of cycles, whatever the layer count, detector, load or weight state. The latency is
``19 + ceil(log2(ant_per_beat) / 2) + KBEST_DEPTH`` cycles, 46 at ``CFG_DEFAULT`` and 44 at
``CFG_REDUCED``, because the adder tree of the detection array has one stage for every two
levels, and every beat passes the ``KBEST_DEPTH`` (24) cycles of the K-best search or of the
delay beside it. Outputs go through a 512-entry FIFO, so ``tready`` may be low for a while
without loss. The output of a subcarrier reaches the FIFO
``15 + ceil(log2(ant_per_beat) / 2) + KBEST_DEPTH`` cycles after its half-1 beat at ``s_ul_ant``,
42 at ``CFG_DEFAULT`` and 40 at ``CFG_REDUCED``, which is 4 cycles before it is offered with
``tready`` high. When 512 beats are held in that cycle, the beat is dropped and reported. A beat
accepted at ``m_ul_layer`` is held until the end of that cycle, so a beat that reaches a full FIFO
in the same cycle is dropped, and one that reaches it in the cycle after is kept.

While ``m_ul_layer_tready`` is high, ``m_ul_layer_tvalid`` is high in every cycle in which a beat
is held past the cycle that the latency above gives it, so the beats held after a stall leave at
one per cycle. A subcarrier takes two ``s_ul_ant`` beats, so output beats come at most one every
two cycles. With ``s_ul_ant`` at its full rate a backlog therefore shrinks by one beat every two
cycles, and the beats held by a stall have left about as many cycles after the stall as it lasted.

A group occurrence on the uplink is a run of accepted beats with the same slot, symbol and
group. Its first beat is the first accepted beat after either reset, or an accepted beat whose
slot, symbol or group differs from those of the accepted beat before it. A period with
``CTRL.ENABLE`` at 0 inside an occurrence does not start a new one. The weights of a group are
checked once per occurrence, at its first beat, and the result holds for every subcarrier of the
occurrence. The outcome of the check:

.. list-table::
   :header-rows: 1

   * - condition at the first beat
     - output
   * - uplink layer count of the group in the beat's slot is 0
     - zeros, no flag, ``ver`` 0
   * - weights of the required version (next section) are loaded
     - detected layers
   * - otherwise (missing weights)
     - zeros, flag bit 0, ``ver`` 0, zero gains and noise variances

The required version is loaded when it was published at least 31 cycles before the
occurrence's first beat, the group was not published again until 3 cycles after that beat, and
the occurrence before it was of the preceding group (the last group before group 0). At
``CFG_REDUCED`` that occurrence must also have begun at least 24 cycles before it, and at
``CFG_DEFAULT`` the occurrence must start clear. The check at the first beat comes before any
publication that this beat releases from a hold (section Channel-estimate groups), so such a
publication does not count here. An occurrence whose first beat releases a held publication of
its own group or of another group therefore uses the version loaded before the release when that
is its required version and meets these conditions. This is the case of the held group's own
occurrence in the DMRS symbol, which needs the version that the hold keeps. In any other case
the occurrence can be detected or missing.

An occurrence runs from its first beat to the first beat of the occurrence after it, and the
group after its own is the one the block fetches weights for while it runs. At ``CFG_DEFAULT`` an
occurrence starts clear when the occurrence before it, P, began at least 51 cycles before it, or
at least 24 cycles with P itself starting clear, and the group after P's group was not published
while P ran. When that group was published once while P ran, at least 31 cycles before the
occurrence's first beat, the occurrence still starts clear if P started clear, or if P began at
least 72 cycles before it. A second publication of that group while P ran leaves the occurrence
not clear. P counts as not starting clear when its own group was published in the 4 cycles after
its first beat. The first occurrence after either reset starts clear when
its first beat comes at least 24 cycles after the first cycle after the reset (section Resets),
and group 0 was not published from 31 cycles before that beat to 4 cycles after it. An
occurrence can thus lose its clear start through a lone beat or a short occurrence before it,
and regains it after an occurrence that ran for 51 cycles without such a publication.

A stream whose symbols are accepted whole and in order, whose first beat comes at least 24 cycles
after either reset, and whose required versions were each published at least 31 cycles before their
occurrences and not again until 4 cycles after their first beats, with no group published twice
during one occurrence, meets these conditions at every occurrence after the first, group 0 after
the partial last group included.

With weights in use, ``ver`` is their version, flag bit 1 (pivot) is set when they were formed
with a pivot below ``PIVOT.THR``, and flag bit 2 (saturation) is set when any layer below the
layer count saturated. Layers at or above the layer count with which the weights were formed are
output as zero with zero gain and noise variance. On missing-weights and zero-layer beats, flag
bits 1, 2 and 3 are 0.

K-best groups
~~~~~~~~~~~~~

A group is detected by a K-best tree search when the version of its weights in use was formed
for the K-best detector (``det`` of the allocation entry at CE acceptance, below) with 1 to 4
layers. Its beats carry log-likelihood ratios (LLRs) instead of equalized symbols, with flag bit 3
set, zero gains and noise variances, and ``ver``, flag bits 0 to 2 and the tags as for a linear
group. Every other group, and every missing-weights or zero-layer beat, is output as in the
previous section. The latency is the same for both detectors.

The LLRs of a subcarrier are 16-bit two's complement words, 8 per layer, word ``8k + b`` in bits
``[16w+15:16w]`` with ``w = 8k + b`` holding bit ``b`` of the label of layer ``k``. Bit ``b`` is
b(b) of the modulation mapping of 3GPP TS 38.211 (Section 5.1), so bits 0 to Qm - 1 of a layer of
modulation order Qm are used. Words of unused bits and of layers at or above the layer count are
0. At ``CFG_DEFAULT`` the 32 words fill the 512-bit beat. At ``CFG_REDUCED`` the 16 words fill
the 256-bit beat, whose low 64 bits hold the two layers of a linear group.

The LLR of a bit is the smallest metric of the search's survivors whose label has the bit at 1
minus the smallest metric of those with the bit at 0, so a positive LLR favours 0. The metric is
the max-log metric ``||y - H s||^2 / sigma^2`` up to a constant, with ``sigma^2`` the group's
``ul_nvar``, and the K-best document fixes its format, the search and every rounding. A bit with
no survivor on one side gets ``LLR_CLIP`` with the sign of the side that has one, and every LLR
is clamped to [-``LLR_CLIP``, ``LLR_CLIP``].

The modulation orders of a group occurrence are taken from the ``mods`` field of the group's
allocation entry in the table of the slot of the occurrence's first beat, the table in which that
beat's required version is looked up (section Weight versions). They are not bound to the weight
version, so data before a slot's first DMRS symbol use the previous slot's weights with the new
slot's modulation orders. When that slot has no table, the layer count is 0 and the beats are
zeros. Flag bit 2 of a K-best beat is set when the equalized estimate of a layer below the layer
count saturated at the input of the search.

A missing occurrence raises one uplink missing event (``STATUS.MISSING`` and one count of
``MISSING_CNT``), whether or not any of its subcarriers is complete or leaves the FIFO, and an
occurrence whose layer count is 0 raises none. A soft reset ends the occurrence in progress, and
the occurrence that starts at the first accepted beat after it, even in the same slot, symbol and
group, is checked and counted on its own. It is missing unless its layer count is 0, because the
soft reset clears the weights, so an occurrence split by a soft reset can count twice. The event
reaches ``STATUS`` and ``MISSING_CNT`` 1 to 7 cycles after the first beat was presented. A soft
reset whose write completes 1 to 7 cycles after the first beat of a missing occurrence can
therefore drop the event with the beat, and one that completes 8 or more cycles after it leaves
the event counted.

Weight versions
~~~~~~~~~~~~~~~

An uplink weight version is a pair (slot, index): the slot of a DMRS symbol and the index of that
symbol among the group's DMRS symbols in that slot's allocation (0 for the first set bit of the
DMRS mask, 1 for the second). A channel-estimate group of slot ``n``, DMRS symbol ``d``, produces
version (n, index of d).

The data of slot ``n``, symbol ``s``, group ``g`` require the version from the latest DMRS symbol
of ``g`` before ``s``:

1. If slot ``n``'s allocation has a DMRS symbol of ``g`` strictly before ``s``, the version is
   (n, i), where ``i`` is the index of the latest such symbol.
2. Otherwise, if slot ``n - 1`` (modulo 65,536) has a table (section Slot boundary) and it has
   a DMRS symbol of ``g``, the version is (n - 1, i) for the last DMRS symbol of ``g`` in it.
3. Otherwise there is no valid version. The group is output as missing, unless its uplink layer
   count is 0.

The data of a DMRS symbol therefore use the version from before it, and the next symbol switches.
Weights older than the slot before the beat's own are never used. Only the two lowest set bits of a DMRS mask
count, and higher set bits are ignored everywhere.

Downlink input
~~~~~~~~~~~~~~

An ``s_dl_layer`` beat is accepted when it arrives while the datapath is out of reset and
``CTRL.ENABLE`` is 1, its subcarrier is below 12 N_PRB, and no beat was accepted in the cycle
before. Every accepted beat is tagged from its own ``tuser`` with its slot, symbol, subcarrier
and group, and ``s_dl_layer_tlast`` is kept with it. The checks that decide acceptance are
described under Downlink framing. A source that keeps to one beat every two cycles therefore has
every beat in range accepted.

A group occurrence on the downlink is a run of accepted beats with the same slot, symbol and
group. Its first beat is the first accepted beat after either reset, or an accepted beat whose
slot, symbol or group differs from those of the accepted beat before it. A period with
``CTRL.ENABLE`` at 0 does not start a new occurrence by itself. The layer count L of an
occurrence is read at its first beat. It is ``dl_layers`` of the group in the table of the beat's
slot (section Slot boundary), or 0 when that slot has no table, and it holds for every beat of
the occurrence.

An ``s_dl_layer`` beat presented in the same cycle as a beat that causes a slot boundary, or
later, is looked up in the tables after the boundary. One presented earlier is looked up in the
tables before it.

Downlink output
~~~~~~~~~~~~~~~

Each accepted ``s_dl_layer`` beat gives exactly two ``m_dl_ant`` beats, in input order: half 0
(antennas 0 to 31), then half 1 (antennas 32 to 63). Both carry the slot, symbol and subcarrier of
the layer beat and its ``half``. ``m_dl_ant_tlast`` is set on half 1 of an accepted beat that
carried ``s_dl_layer_tlast``.

The weights of a group are checked once per group occurrence, at its first beat, and the result
holds for every beat of the occurrence:

.. list-table::
   :header-rows: 1

   * - condition at the first beat
     - output
     - ``flags``
     - ``ver``
   * - L is 0
     - zeros
     - 0
     - 0
   * - the required version of the group (section Downlink versions) is loaded, and the
       occurrence is not too close to the one before it (below)
     - precoded antennas
     - bit 1 pivot flag of the weights, bit 2 saturation in this beat
     - SRS slot and symbol of the version
   * - otherwise (missing weights)
     - zeros
     - bit 0
     - 0

A missing occurrence raises one downlink missing event, and an occurrence with L of 0 raises
none. The event is raised when the occurrence's first beat leaves the input delay, about 30 cycles
after it was presented, so a soft reset whose write completes fewer than 32 cycles after that
first beat can drop the event with the beat, and one that completes later leaves it counted.
Antenna ``a`` of a precoded beat is computed from the stored weights of the group as given
in the weight formation document, with the layers of the beat as ``s_k``. Flag bit 2 is set on
an output beat when the I or Q value of any of its 32 antennas saturated.

The precoder fetches a group's weights after the first beat of its occurrence has shown the
group, slot and symbol, and every layer beat waits in a fixed input delay of 24 cycles while the
fetch runs. One fetch runs at a time. An occurrence with L above 0 whose first beat is accepted
fewer than 24 cycles after the first beat of the last fetching occurrence is output as missing,
and it fetches nothing. A fetching occurrence is one with L above 0 that this rule did not make
missing, whether or not its version turned out to be loaded. A source that keeps to one beat every two cycles and to whole
groups of 12 or more subcarriers never meets this rule, and a jump or a short symbol can.

With ``m_dl_ant_tready`` held high, half 1 of an accepted layer beat is presented at ``m_dl_ant``
a fixed number of cycles after the layer beat was presented at ``s_dl_layer``, and half 0 in the
cycle before, whatever the layer count, weight state or load. The latency of half 1 is
``44 + ceil(log2(num_layer) / 2)`` cycles, 46 at ``CFG_DEFAULT`` and 45 at ``CFG_REDUCED``, of
which 24 are the input delay.
Outputs go through an elastic FIFO of 256 subcarriers (512 output beats), so ``tready`` may be
low for a while without loss. A subcarrier reaches the FIFO ``39 + ceil(log2(num_layer) / 2)``
cycles after its layer beat at ``s_dl_layer``, 41 at ``CFG_DEFAULT`` and 40 at ``CFG_REDUCED``,
which is 5 cycles before its half-1 beat is offered with ``tready`` high. A subcarrier is held
from its entry into the FIFO until its half-1 beat is accepted. A subcarrier that finds 256 held
in the cycle in which it reaches the FIFO is dropped whole (both of its output beats), and its
position is reported as described under Output overflow capture. A subcarrier whose half-1 beat
is accepted is held until the end of that cycle, so a subcarrier that reaches a full FIFO in the
same cycle is dropped, and one that reaches it in the cycle after is kept. With ``tready`` held
low, the first 256 subcarriers are therefore kept and every later one is dropped.

While ``m_dl_ant_tready`` is high, ``m_dl_ant_tvalid`` is high in every cycle in which a beat is
held past the cycle that the latency above gives it, so the beats held after a stall leave at one
per cycle. A layer stream at its full rate of one beat every two cycles brings one output beat per
cycle, so a backlog does not shrink while the stream keeps that rate. It shrinks by one beat for
every cycle by which the spacing of accepted layer beats exceeds two cycles, as in a pause between
symbols.

Downlink versions
~~~~~~~~~~~~~~~~~

A downlink version is tagged with the slot and symbol of the SRS that its channel estimate comes
from (``slot`` and ``symbol`` of the CE group's first beat). Symbols are counted as
t = 14 slot + symbol, modulo 917,504 (14 x 2^16), and a version with SRS symbol t_s activates at
t_s + ``DL_SWITCH``. Symbol t is at or after symbol u when (t - u) mod 917,504 is below 458,752.

Each group has a current version and a pending version, each of which may be absent, and both
are absent after either reset. They change only at these points, in the order in which the beats
are presented at the ports:

#. An SRS group is counted at the last beat of a downlink CE group that passes every check
   (section Channel-estimate groups) and so becomes a job. Its version becomes the group's pending
   version, not yet loaded, even when the pending version it replaces has the same tag. A pending
   version that it replaces is cancelled (counted in ``DL_CANCEL_CNT``) and never becomes
   current. A dropped CE group is not counted, so the versions before it stay in
   force.
#. At the first beat of an occurrence of the group in symbol t, a pending version whose
   activation is at or before t is promoted: it becomes the current version, and the group has
   no pending version (counted in ``DL_PROMOTE_CNT``). This happens at every occurrence, whatever
   its layer count and whether it is missing.
#. The occurrence then requires the current version. With no current version it is missing.

The required version of an occurrence therefore depends only on the order of the CE groups and
layer beats at the ports. An SRS group whose last CE beat is presented in the same cycle as the
first beat of an occurrence, or before it, counts before that occurrence. With the downlink stream
in symbol order, each group occurring once in a symbol, and SRS groups counted in the order of
their symbols, the switch is exact to the symbol: an SRS in symbol d is used from symbol d +
``DL_SWITCH`` on, while the version before it stays in use until then. When a newer SRS group of
the same group is counted before the stream reaches the activation of a pending one, the older one
is cancelled, so two SRS groups of one group fewer than ``DL_SWITCH`` symbols apart are used only
as the newer one. A version whose activation was reached during a gap in the downlink stream (a
guard, uplink slots, a pause of many slots) is promoted at the group's next occurrence.

A group that occurs more than once in one symbol (after a jump back in the subcarrier index, which
is a framing error, or in a repeated symbol) is promoted at each of its occurrences by the same
rule. An SRS group that is counted between two occurrences of its group in symbol t, and whose
activation is at or before t, is therefore used from the second occurrence on, while the first
occurrence used the version before it.

The activation is computed with the value that ``DL_SWITCH`` holds at the first beat of the
occurrence, for every pending version, whenever it was counted. A write of ``DL_SWITCH`` while
versions are pending therefore moves their activation as well, and a version that was promoted
before the write stays current. An occurrence whose first beat is presented in the completion
cycle of the write or later uses the new value, and one whose first beat is presented 8 or more
cycles before the completion cycle uses the old value. An occurrence in between can use either.

The required version is loaded when its weights have been committed to the downlink bank before
the fetch at the occurrence's first beat. A downlink job commits within 2,000 cycles of its CE
group's last beat at the sustained rate (section Latency), so an occurrence whose first beat comes
2,000 cycles or more after the last CE beat of its required version finds it loaded. An
occurrence that comes earlier can find it loaded or missing. A job whose weights are discarded
under ``PIVOT.SKIP`` never loads its version, so the group is missing from that version's
activation until a later version is promoted. Commits never wait for the precoder. A commit of the group's pending version loads the
pending version, a commit of its current version (and not its pending one) loads the current
version, and a commit of any other version is discarded.

Allocation
----------

The allocation holds, for each of the 69 groups, the entry below. Four tables exist: the shadow,
which software writes through the allocation window, and the tables of the three newest slots.
Each slot table carries a slot number and a valid bit, and the newest valid one is the active
table.

.. list-table:: allocation entry
   :header-rows: 1

   * - field
     - range
     - meaning
   * - ``ul_layers``
     - 0 to ``num_layer`` (16)
     - uplink layer count L of the group, also the CE group length 2L
   * - ``dl_layers``
     - 0 to ``num_layer`` (16)
     - downlink layer count of the group
   * - ``ul_nvar``
     - ``ufloat16_t``
     - uplink noise variance added to the Gram diagonal
   * - ``dl_reg``
     - ``ufloat16_t``
     - downlink regularization
   * - ``dmrs_mask``
     - 14 bits
     - bit ``s`` set when symbol ``s`` carries uplink DMRS for the group, at most two bits count
   * - ``srs_mask``
     - 14 bits
     - bit ``s`` set when symbol ``s`` carries SRS for the group
   * - ``det``
     - 0 or 1
     - uplink detector, 0 linear, 1 K-best (groups of 1 to 4 layers)
   * - ``mods[k]``
     - 0 to 3
     - modulation order of uplink layer ``k`` (0 to 3) of a K-best group: 0 QPSK, 1 16-QAM,
       2 64-QAM, 3 256-QAM

A ``ufloat16_t`` value is ``mant * 2^exp`` in units of the channel-estimate LSB squared, with
``exp`` in bits [15:11] and ``mant`` in bits [10:0].

Slot boundary
~~~~~~~~~~~~~

Slot ``m`` is newer than slot ``n`` when (m - n) mod 65,536 lies between 1 and 32,767. A slot
boundary occurs at an accepted ``s_ul_ant`` or ``s_dl_layer`` beat whose slot is newer than the
active table's slot, and at any accepted beat while no table is valid. A beat of an older slot, or
of the active slot, never causes one. At the boundary each slot table moves one place older, and
the third newest is dropped. If the shadow is armed, its contents become the new active table and
the shadow is disarmed (a swap, counted in ``SWAP_CNT``). Otherwise the contents of the active
table are carried over to the new slot (a carry, counted in ``CARRY_CNT`` and reported in
``STATUS.CARRY``). In both cases the new active table takes the beat's slot number and becomes
valid, and ``STATUS.SLOT`` is set. After a swap or a carry the shadow holds the same contents as
before it.

When beats of both streams are accepted in one cycle and both would cause a boundary, one boundary
occurs, to the newer of the two slots (to that slot when both carry it, and to the ``s_ul_ant``
beat's slot when neither is newer, which happens only while no table is valid and the two slots
are 32,768 apart). The other beat is then a
beat of an older slot.

Accepted means received while the datapath is out of reset and ``CTRL.ENABLE`` is 1, with a
subcarrier below 12 N_PRB. On ``s_dl_layer`` a beat dropped for its spacing (section Downlink
framing) is not accepted. The slot numbers and valid bits of the tables are kept through the soft
reset, so a stream resumed in the same slot after a soft reset causes no boundary. After ``rst_n``
every table is zero and every valid bit is clear, so the first accepted beat of either stream
causes a boundary, whatever its slot, and the block runs with the downlink stream alone.

A beat of slot ``n`` is processed with the tables as they are after any boundary that the beat
itself causes. A beat of either data stream presented in the same cycle as a beat of the other
stream that causes a boundary is also processed with the tables after that boundary. The table of a slot is the slot table whose valid bit is set and whose slot number
equals it. A stream or a CE group can therefore run up to two slots behind the newest slot of
either stream and still find its tables: an ``s_ul_ant`` beat needs the tables of its own slot and
of the slot before it (section Weight versions), and an ``s_dl_layer`` beat or a CE group needs the
table of its own slot.

Channel-estimate groups
~~~~~~~~~~~~~~~~~~~~~~~

A channel-estimate group of slot ``m`` uses the table of slot ``m``, whichever of the three slot
tables holds it. The CE of a DMRS or SRS in the last symbols of a slot, which arrives after the
next slot has started on either stream, therefore still finds its allocation. A group that passes every check becomes a
weight job of its direction (``dir`` of its first beat).

An uplink job uses the group's ``ul_layers``, ``ul_nvar`` and ``det``, and its weights are published in the
uplink bank within 2,000 cycles of the group's last beat, or later when the weight store holds the
publication under its hazard rule (weight store document, section Uplink hazard rule).

The weight store holds a publication while the data of its DMRS symbol may still need the version
that it replaces. The publication of group g from DMRS symbol d of slot n is held until the last
accepted ``s_ul_ant`` beat is from a later symbol of slot n or from a newer slot (section Slot
boundary), or is from symbol d of slot n and the last group occurrence that began in that symbol is
of group g or a higher group. That beat may have come before the CE group, so the publication of a
group that the stream has already passed is not held. Nor is a publication held when the group's
published version is not the version that the data of symbol d require (section Weight versions),
for example when the group has no published version.

A downlink group comes from an SRS symbol and carries the L rows of the downlink channel, beat
``b`` being row ``floor(b/2)``, half ``b mod 2``, with L the group's ``dl_layers``. Its job uses L
and ``dl_reg`` as the regularization. Downlink jobs wait while uplink jobs are posted, unless
six uplink jobs are already in flight and the oldest of them, with its weights formed, has waited
64 cycles for their publication, as it does while the weight store holds that publication. At
most ``DL_INFLIGHT`` downlink jobs are in flight. A downlink group that passes every check is
counted as an SRS group of its group at its last beat (section Downlink versions), and its job's
weights are committed to the downlink bank with no hold.

A group is dropped, its beats discarded, when one of these causes applies. Only the first cause
that applies in the order of the table is reported.

.. list-table::
   :header-rows: 1

   * - code
     - cause
     - condition
   * - 4
     - ``DISABLED``
     - a beat of the group arrived while ``CTRL.ENABLE`` was 0
   * - 0
     - ``NO_SLOT``
     - no H slot left to the group's direction at the first beat (see below)
   * - 5
     - ``GROUP``
     - ``group`` at or above ceil(N_PRB/4)
   * - 3
     - ``LATE``
     - no table for the group's slot (older than the three newest slots, or newer than the active
       one)
   * - 2
     - ``SYMBOL``
     - ``symbol`` is not one of the group's DMRS symbols (uplink) or SRS symbols (downlink) in that
       table
   * - 1
     - ``LENGTH``
     - the group's beat count is not 2L, with L the uplink (or downlink) layer count in that
       table, and L = 0 always counts as wrong

Cause codes 6 and 7 are not used. Every dropped group is reported once, 4 cycles after its last
beat, and a dropped group that held an H slot frees it when the drop is reported. The report sets
``STATUS.CE_DROP`` and loads ``CE_DROP_INFO`` with the cause, the group and the direction, which
is ``dir`` of the group's first beat (0 uplink, 1 downlink) whatever the cause. It also increments
exactly one counter, ``CE_DROP_CNT[c]`` for an uplink group or ``DL_CE_DROP_CNT[c]`` for a
downlink group, with ``c`` the reported cause. A downlink group dropped as ``NO_SLOT`` because
eight downlink groups hold slots is therefore counted in ``DL_CE_DROP_CNT[0]``.

The block holds 16 H slots. A group takes one at its first beat and frees it when its job retires
or when it is dropped. Each direction can hold at most eight, so a group finds a slot while fewer
than eight groups of its direction hold one, whatever the other direction holds. At one CE group
per 190 cycles every uplink group finds a slot while no uplink publication is held. A group that
finds eight groups of its direction holding slots is dropped as ``NO_SLOT``, even while other slots
are free. A burst of 16 uplink groups followed by a downlink group therefore has its first eight
uplink groups accepted, the other eight dropped as ``NO_SLOT``, and the downlink group accepted,
provided no earlier group holds a slot. The same holds with the directions exchanged. An uplink job
keeps its slot while the weight store holds its publication, and so do the uplink jobs behind it,
which publish after it. CE groups of a DMRS symbol that arrive while ``s_ul_ant`` has not reached
that symbol, because the antenna stream pauses or lags, have their publications held (see above).
The first of them and the next seven uplink groups take the eight uplink slots, and every later
uplink group that starts during the hold is dropped as ``NO_SLOT``, while downlink groups still
find slots.

Required-version lookups of ``s_ul_ant`` beats use the table of the beat's own slot and the table
before it, as described under Weight versions.

The detector of an uplink group is taken with its layer count from the same table, and it stays
bound to the weight version that the job publishes. An accepted uplink group with ``det`` at 1 and
1 to 4 layers is a K-best job and increments ``KBEST_CNT`` when it is accepted (4 cycles after its
last beat, with the CE drop reports). One with ``det`` at 1 and more than 4 layers is a linear job
instead, and sets ``STATUS.KBEST_LINEAR`` and increments ``KBEST_LINEAR_CNT`` at the same point.
Dropped groups count in neither. ``det`` of a downlink group is ignored.

Registers
---------

APB transfers
~~~~~~~~~~~~~

Every transfer has one wait state, except as given under Shadow copy. ``s_apb_pready`` is low in
the first cycle of the access phase and high in the second, so a transfer takes three cycles
(setup, wait, completion).
Read data are sampled in the wait cycle, so a read returns the register contents of that cycle
and an event in that same cycle is not in the value read, but is not lost. A write takes effect at
the clock edge that ends the completion cycle. Bytes whose ``s_apb_pstrb`` bit is 0 are not
written. ``s_apb_pslverr`` is set for an address that no register decodes, and such a read returns
0 and such a write does nothing. A write to a read-only register is ignored without error.
``s_apb_pprot`` is ignored.

Access types:

* RO: read only.
* RW: read and write.
* W1C: read, and writing 1 to a bit clears it.
* W1S: writing 1 starts an action, the read value shows its state.
* WC: read, and a write with any strobe set clears the whole register.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 14 48

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000
     - ``ID``
     - RO
     - 0x4F4C4D49
     - block identifier ("OLMI")
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010100
     - release: [23:16] major, [15:8] minor, [7:0] patch (1.1.0)
   * - 0x008
     - ``HWCFG``
     - RO
     - 0x10451040
     - [7:0] antennas (64), [15:8] layers (16), [23:16] groups (69), [31:24] H slots (16)
   * - 0x010
     - ``CTRL``
     - RW
     - 0x01110000
     - control, see below
   * - 0x014
     - ``PIVOT``
     - RW
     - 0x00010000
     - [23:0] ``THR`` pivot flag threshold as a fraction of the pivot's diagonal entry in units
       of 2^-23 (reset 2^-7), [31] ``SKIP`` pivot policy
   * - 0x018
     - ``HOLD_TIMEOUT``
     - RW
     - 0x00008000
     - [23:0] publication hold timeout in cycles
   * - 0x01C
     - ``DL_INFLIGHT``
     - RW
     - 0x00000008
     - [4:0] downlink jobs in flight at most
   * - 0x020
     - ``DL_POWER``
     - RW
     - 0x00008400
     - [15:0] per-antenna power limit (``ufloat16_t``)
   * - 0x024
     - ``DL_SWITCH``
     - RW
     - 0x00000004
     - [3:0] activation delay of a downlink version in symbols, 1 to 14, a write of 0 or of more
       than 14 leaves the field unchanged
   * - 0x028
     - ``LLR_CLIP``
     - RW
     - 0x00007FFF
     - [14:0] largest LLR magnitude of a K-best group, in LLR units
   * - 0x030
     - ``STATUS``
     - W1C
     - 0x00000000
     - event status, see below
   * - 0x034
     - ``IRQ_EN``
     - RW
     - 0x00000000
     - interrupt enable, one bit per ``STATUS`` bit
   * - 0x038
     - ``IRQ_PENDING``
     - RO
     - 0x00000000
     - ``STATUS & IRQ_EN``
   * - 0x040
     - ``ALLOC_CTRL``
     - W1S
     - 0x00000000
     - [0] ``ARM``, writing 1 arms the shadow, reads 1 while armed
   * - 0x050
     - ``CE_DROP_INFO``
     - RO
     - 0x00000000
     - last dropped CE group: [2:0] cause code, [14:8] group, [15] direction
   * - 0x054
     - ``PIVOT_INFO``
     - RO
     - 0x00000000
     - last retired job with a pivot below threshold: [6:0] group, [15] direction
   * - 0x058
     - ``TIMEOUT_INFO``
     - RO
     - 0x00000000
     - last discarded uplink publication: [6:0] group
   * - 0x060
     - ``FIFO_FIRST``
     - RO
     - 0x00000000
     - first dropped uplink output: [15:0] slot, [19:16] symbol, [31:20] subcarrier
   * - 0x064
     - ``FIFO_LAST``
     - RO
     - 0x00000000
     - last dropped uplink output, same layout
   * - 0x068
     - ``WLAT_MAX``
     - WC
     - 0x00000000
     - [15:0] largest uplink weight latency in cycles
   * - 0x06C
     - ``WLAT_DL_MAX``
     - WC
     - 0x00000000
     - [15:0] largest downlink weight latency in cycles
   * - 0x070
     - ``DL_OV_INFO``
     - RO
     - 0x00000000
     - last ``s_dl_layer`` beat lost to overflow, same layout as ``FIFO_FIRST``
   * - 0x074
     - ``DL_FIFO_FIRST``
     - RO
     - 0x00000000
     - first dropped downlink subcarrier, same layout as ``FIFO_FIRST``
   * - 0x078
     - ``DL_FIFO_LAST``
     - RO
     - 0x00000000
     - last dropped downlink subcarrier, same layout
   * - 0x100 to 0x134
     - event counters
     - WC
     - 0x00000000
     - see below
   * - 0x140 to 0x154
     - ``CE_DROP_CNT[c]``
     - WC
     - 0x00000000
     - dropped uplink CE groups of cause code ``c`` at 0x140 + 4c
   * - 0x160 to 0x174
     - ``DL_CE_DROP_CNT[c]``
     - WC
     - 0x00000000
     - dropped downlink CE groups of cause code ``c`` at 0x160 + 4c
   * - 0x180 to 0x1A0
     - downlink event counters
     - WC
     - 0x00000000
     - see below
   * - 0x400 to 0x84F
     - allocation window
     - RW
     - 0x00000000
     - shadow entry of group ``g``, word ``w`` at 0x400 + 16g + 4w

Unlisted offsets, including 0x850 and above, are unmapped. Fields not listed read 0 and ignore
writes.

.. list-table:: ``CTRL``
   :header-rows: 1

   * - bits
     - field
     - access
     - reset
     - description
   * - [0]
     - ``ENABLE``
     - RW
     - 0
     - inputs are processed while 1 and dropped while 0
   * - [1]
     - ``SOFT_RST``
     - W1S
     - 0
     - writing 1 resets the datapath, reads 1 until the datapath has left reset
   * - [24:16]
     - ``N_PRB``
     - RW
     - 273
     - PRBs per symbol, a write of 0 or of more than 273 leaves the field unchanged

``N_PRB``, ``PIVOT``, ``HOLD_TIMEOUT``, ``DL_INFLIGHT`` and ``DL_POWER`` are meant to be set
while no traffic runs. A write while traffic runs applies from a point that is not specified: a
job or group occurrence in progress can use the old value or the new one, and the symbol in
progress at a change of ``N_PRB`` can end with framing and length reports. Every job whose CE group
starts after the write, and every symbol that starts after the write, uses the new value, and the
block does not stop. ``ENABLE`` may change at any time and applies to every beat from the cycle after
the write. The threshold format of ``PIVOT.THR`` is given in the inversion document, section
Arithmetic. The threshold sets the pivot flags only, and a pivot is clamped at 2^-23 of its
diagonal entry whatever its value. With ``PIVOT.SKIP`` at 0 a group with a pivot below the
threshold publishes its weights and the group's outputs carry the pivot flag. With ``PIVOT.SKIP`` at 1 the job's
weights are discarded. An uplink group then keeps its published version, and a downlink group is
missing from that version's activation (section Downlink versions). A write of more than ``num_job``
(16) to ``DL_INFLIGHT`` stores ``num_job``. A full-rate SRS symbol (69 groups, one every 190 cycles) is tested to
keep up at 7 or more, and a value of 0 stops downlink issue, so that downlink jobs stay posted and hold their
H slots. ``DL_POWER`` is the power to which the strongest antenna of a downlink group is
normalized, as given in the weight formation document.

``DL_SWITCH`` sets how many symbols after its SRS a downlink version is used (section Downlink
versions). Its reset value of 4 leaves three symbols between the end of the SRS symbol and the
first use of its version. With the CE groups sent at one per 190 cycles in the symbol after the
SRS and a weight latency of 2,000 cycles, the downlink stream can then run up to about 2.8
symbols ahead of the air interface. A downlink stream that leads by more needs a larger value, or
its first occurrences after an SRS find the new version not yet loaded. ``DL_SWITCH`` can be written while traffic
runs, and the write applies as given in section Downlink versions.

An uplink publication that the weight store has held for ``HOLD_TIMEOUT`` cycles without a
release is discarded (weight store document, section Hold timeout). A ``HOLD_TIMEOUT`` of 0
disables the discard. It is meant for tests only, because a stopped antenna stream then stops the
uplink weight pipeline.

Status and interrupts
~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``STATUS``, ``IRQ_EN`` and ``IRQ_PENDING`` bits
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - ``UL_DROP``
     - an ``s_ul_ant`` beat is dropped because ``CTRL.ENABLE`` is 0
   * - 1
     - ``UL_FRAMING``
     - an ``s_ul_ant`` beat breaks the subcarrier sequence or has a subcarrier out of range
   * - 2
     - ``UL_LENGTH``
     - an uplink symbol ends with ``tlast`` after other than 24 N_PRB beats
   * - 3
     - ``UL_LONE``
     - an ``s_ul_ant`` beat is left without the other half of its subcarrier
   * - 4
     - ``CE_DROP``
     - a channel-estimate group is dropped
   * - 5
     - ``DL_DROP``
     - an ``s_dl_layer`` beat is dropped because ``CTRL.ENABLE`` is 0
   * - 6
     - ``MISSING``
     - an uplink group starts without its required weights
   * - 7
     - ``PIVOT``
     - a job retires with a pivot below threshold
   * - 8
     - ``TIMEOUT``
     - an uplink publication is discarded after the hold timeout
   * - 9
     - ``FIFO_DROP``
     - an output beat is dropped because the uplink output FIFO is full
   * - 10
     - ``UL_SAT``
     - an uplink output value saturates
   * - 11
     - ``CARRY``
     - a slot boundary finds no armed shadow
   * - 12
     - ``SLOT``
     - a slot boundary occurs
   * - 13
     - ``DL_FRAMING``
     - an ``s_dl_layer`` beat breaks the subcarrier sequence, has a subcarrier out of range, or
       carries ``tlast`` at another subcarrier than 12 N_PRB - 1
   * - 14
     - ``DL_OVERFLOW``
     - an ``s_dl_layer`` beat is lost because it came less than two cycles after an accepted one
   * - 15
     - ``DL_MISSING``
     - a downlink group occurrence starts without loaded weights
   * - 16
     - ``DL_FIFO_DROP``
     - a downlink subcarrier is dropped because the downlink output FIFO is full
   * - 17
     - ``DL_SAT``
     - a downlink output value saturates
   * - 18
     - ``KBEST_LINEAR``
     - an uplink CE group marked K-best with more than 4 layers is accepted as a linear job

``irq`` is high while ``IRQ_PENDING`` is not zero, one cycle after the ``STATUS`` or ``IRQ_EN``
change that causes it.

Event counters
~~~~~~~~~~~~~~

Counters are 32 bits wide and stop at 0xFFFFFFFF.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x100
     - ``UL_DROP_CNT``
     - ``s_ul_ant`` beats dropped while ``CTRL.ENABLE`` is 0
   * - 0x104
     - ``UL_FRAMING_CNT``
     - uplink framing errors
   * - 0x108
     - ``UL_LENGTH_CNT``
     - uplink symbols of wrong length
   * - 0x10C
     - ``UL_LONE_CNT``
     - cycles in which a lone uplink beat is found
   * - 0x110
     - ``DL_DROP_CNT``
     - ``s_dl_layer`` beats dropped while ``CTRL.ENABLE`` is 0
   * - 0x114
     - ``MISSING_CNT``
     - uplink group occurrences output as missing (section Uplink output)
   * - 0x118
     - ``UL_SAT_CNT``
     - saturated uplink output layers, summed over beats, including beats dropped at a full
       FIFO
   * - 0x11C
     - ``FIFO_DROP_CNT``
     - uplink output beats dropped at a full FIFO
   * - 0x120
     - ``PIVOT_CNT``
     - retired jobs with a pivot below threshold
   * - 0x124
     - ``TIMEOUT_CNT``
     - discarded uplink publications
   * - 0x128
     - ``SWAP_CNT``
     - slot boundaries with an armed shadow
   * - 0x12C
     - ``CARRY_CNT``
     - slot boundaries without an armed shadow
   * - 0x130
     - ``RETIRE_UL_CNT``
     - retired uplink jobs
   * - 0x134
     - ``RETIRE_DL_CNT``
     - retired downlink jobs
   * - 0x140 + 4c
     - ``CE_DROP_CNT[c]``
     - uplink CE groups dropped with cause code ``c`` (0 to 5)
   * - 0x160 + 4c
     - ``DL_CE_DROP_CNT[c]``
     - downlink CE groups dropped with cause code ``c`` (0 to 5)
   * - 0x180
     - ``DL_FRAMING_CNT``
     - ``s_dl_layer`` beats with a framing error, one count per beat
   * - 0x184
     - ``DL_OVERFLOW_CNT``
     - ``s_dl_layer`` beats lost to overflow
   * - 0x188
     - ``DL_MISSING_CNT``
     - downlink group occurrences output as missing
   * - 0x18C
     - ``DL_SAT_CNT``
     - saturated downlink antenna samples (an antenna whose I or Q saturates counts once per
       output beat), summed over output beats, including subcarriers dropped at a full FIFO
   * - 0x190
     - ``DL_FIFO_DROP_CNT``
     - downlink subcarriers dropped at a full FIFO, each counted once for its two output beats
   * - 0x194
     - ``DL_PROMOTE_CNT``
     - downlink versions promoted from pending to current
   * - 0x198
     - ``DL_CANCEL_CNT``
     - pending downlink versions cancelled by a newer SRS group of the same group
   * - 0x19C
     - ``KBEST_CNT``
     - accepted uplink CE groups marked K-best with 1 to 4 layers
   * - 0x1A0
     - ``KBEST_LINEAR_CNT``
     - accepted uplink CE groups marked K-best with more than 4 layers

``WLAT_MAX`` holds the largest latency of a retired uplink job since it was last cleared, and
``WLAT_DL_MAX`` that of a retired downlink job. The latency is counted by the sequencer in cycles,
from the cycle in which it takes the job from ingress to the cycle in which the job retires, both
included. A latency of 65,535 cycles or more counts as 0xFFFF, which the register then holds
until it is cleared. Ingress offers a job 4 cycles after the group's last beat.

Output overflow capture
~~~~~~~~~~~~~~~~~~~~~~~

While ``STATUS.FIFO_DROP`` is 0, the next dropped output beat loads both ``FIFO_FIRST`` and
``FIFO_LAST``. While it is 1, each further drop loads ``FIFO_LAST`` only. Clearing the bit
therefore starts a new range. Both registers keep their values after the bit is cleared.
``DL_FIFO_FIRST`` and ``DL_FIFO_LAST`` follow the same rule with ``STATUS.DL_FIFO_DROP`` and the
position of each dropped downlink subcarrier. ``DL_OV_INFO`` is loaded with the position of
every ``s_dl_layer`` beat lost to overflow.

Pivot and timeout capture
~~~~~~~~~~~~~~~~~~~~~~~~~

``PIVOT_INFO`` is loaded with the group and direction of every job that retires with a pivot
below ``PIVOT.THR``, at the edge at which ``PIVOT_CNT`` counts it, whether the job's weights were
published or discarded under ``PIVOT.SKIP``. ``TIMEOUT_INFO`` is loaded with the group of every
uplink publication discarded after the hold timeout, at the edge at which ``TIMEOUT_CNT`` counts
it. Each register therefore holds the last such event. Neither is cleared by a write or by the
soft reset, and ``rst_n`` sets both to 0. A job lost in a soft reset neither retires nor is
discarded, so it loads neither register. The jobs of each direction retire in issue order, so
uplink jobs retire in the order of their CE groups, while a downlink job can retire before or
after an uplink job whose CE group ended earlier or later.

Allocation window
~~~~~~~~~~~~~~~~~

The window reads and writes the shadow table. Word ``w`` of group ``g`` (0 to 68) is at
0x400 + 16g + 4w.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [4:0]
     - ``ul_layers``, a write above ``num_layer`` (16) stores ``num_layer``
   * - 0
     - [12:8]
     - ``dl_layers``, a write above ``num_layer`` (16) stores ``num_layer``
   * - 1
     - [15:0]
     - ``ul_nvar``
   * - 1
     - [31:16]
     - ``dl_reg``
   * - 2
     - [13:0]
     - ``dmrs_mask``
   * - 2
     - [29:16]
     - ``srs_mask``
   * - 3
     - [0]
     - ``det``
   * - 3
     - [9:8], [11:10], [13:12], [15:14]
     - ``mods[0]`` to ``mods[3]``

Software writes the entries of the next slot into the shadow and then writes 1 to
``ALLOC_CTRL.ARM``. The next slot boundary makes them active. Writing 0 to ``ARM`` does nothing,
and an armed shadow cannot be disarmed except by ``rst_n``.

Shadow copy
~~~~~~~~~~~

A swap hands the shadow's storage to the new active table, and the block then copies the table
back into the shadow. The copy starts at the edge at which the swap takes effect (section Reads at
a slot boundary) and ends at most 80 cycles later. A transfer to the allocation window, or a
write to ``ALLOC_CTRL``, whose access phase overlaps the copy has wait states until the copy has
ended, and then completes as any other transfer. Every other transfer keeps its one wait state.
The window reads and writes the shadow as described above whatever the copy's progress, and a
write whose completion cycle is the boundary cycle of the swap lands in the shadow after the copy
(section Concurrent requests).

Reads at a slot boundary
~~~~~~~~~~~~~~~~~~~~~~~~

The boundary cycle is the cycle in which the ``s_ul_ant`` or ``s_dl_layer`` beat that causes a
slot boundary is presented. Ingress registers and tags the beat before the allocation sees it, so the tables,
``ALLOC_CTRL.ARM``, ``STATUS.SLOT``, ``STATUS.CARRY``, ``SWAP_CNT`` and ``CARRY_CNT`` all change
at the clock edge that ends the second cycle after the boundary cycle. A read returns the
contents of its wait cycle (section APB transfers), which gives the outcome below.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - wait cycle of the read
     - ``ALLOC_CTRL.ARM``
     - ``STATUS`` and ``IRQ_PENDING``
     - ``SWAP_CNT`` and ``CARRY_CNT``
   * - boundary cycle
     - value before the boundary
     - value before the boundary
     - value before the boundary
   * - boundary cycle + 1
     - value before the boundary
     - value before the boundary
     - value before the boundary
   * - boundary cycle + 2
     - value before the boundary
     - value before the boundary
     - value before the boundary
   * - boundary cycle + 3 and later
     - 0, or 1 when a write of 1 to ``ARM`` completed after the boundary cycle
     - ``SLOT`` set, and ``CARRY`` set when the shadow was not armed
     - ``SWAP_CNT`` one higher after a swap, ``CARRY_CNT`` one higher after a carry

A read in any of these cycles of the allocation window returns the shadow, which the boundary
does not change. The ``irq`` output follows the ``STATUS`` change one cycle later, so it can
first rise in the fourth cycle after the boundary cycle. The other counters and status bits are
set by their own events and do not depend on the boundary.

Writes meet the boundary in two different cycles. A write to the allocation window or to
``ARM`` whose completion cycle is the boundary cycle meets the boundary as given in section
Concurrent requests, and one that completes later applies to the next boundary. A write that
clears ``STATUS.SLOT``, ``STATUS.CARRY``, ``SWAP_CNT`` or ``CARRY_CNT`` meets the boundary when
its completion cycle is the second cycle after the boundary cycle, so the bit stays set and the
counter reads 1 afterwards. Such a clear that completes earlier is followed by the boundary's
update, and one that completes later clears it.

Start-up
~~~~~~~~

After ``rst_n``, software sets ``CTRL.N_PRB``, writes the shadow entries of the first slot, arms
the shadow and sets ``CTRL.ENABLE``. The first accepted beat of either data stream then makes the
shadow active. The channel estimates of a slot must follow the first data beat of that slot on
either stream, because a group whose slot has no table yet is dropped as ``LATE``. In a TDD frame
the downlink stream carries the downlink slots and symbols and the uplink stream the uplink ones,
and either one causes the boundaries of the slots it carries.

Errors and events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - condition
     - action
     - report
   * - ``s_ul_ant`` beat while ``ENABLE`` is 0
     - dropped, framing restarts as after a reset, and the group occurrence carries on
     - ``UL_DROP``, ``UL_DROP_CNT``
   * - any input beat while the datapath is in reset
     - ignored
     - none
   * - ``s_ul_ant`` beat out of sequence
     - processed with the tags of its own ``tuser``
     - ``UL_FRAMING``, ``UL_FRAMING_CNT``
   * - ``s_ul_ant`` beat with subcarrier at or above 12 N_PRB
     - dropped
     - ``UL_FRAMING``, ``UL_FRAMING_CNT``
   * - uplink symbol of other than 24 N_PRB beats
     - one output per complete subcarrier
     - ``UL_LENGTH``, ``UL_LENGTH_CNT``
   * - half-1 beat without its half 0, or half-0 beat without its half 1
     - no output for that subcarrier
     - ``UL_LONE``, ``UL_LONE_CNT``
   * - CE group dropped
     - beats discarded, H slot freed
     - ``CE_DROP``, ``CE_DROP_INFO``, ``CE_DROP_CNT[c]`` (uplink) or ``DL_CE_DROP_CNT[c]``
       (downlink)
   * - ``s_dl_layer`` beat while ``ENABLE`` is 0
     - dropped, framing restarts as after a reset, and the group occurrence carries on
     - ``DL_DROP``, ``DL_DROP_CNT``
   * - ``s_dl_layer`` beat out of sequence, or with ``tlast`` at another subcarrier than
       12 N_PRB - 1
     - processed with the tags of its own ``tuser``
     - ``DL_FRAMING``, ``DL_FRAMING_CNT``
   * - ``s_dl_layer`` beat with subcarrier at or above 12 N_PRB
     - dropped
     - ``DL_FRAMING``, ``DL_FRAMING_CNT``
   * - ``s_dl_layer`` beat less than two cycles after an accepted beat
     - dropped
     - ``DL_OVERFLOW``, ``DL_OV_INFO``, ``DL_OVERFLOW_CNT``
   * - weights missing at an occurrence's first beat
     - zeros with the missing flag on every subcarrier of the occurrence
     - ``MISSING``, ``MISSING_CNT`` (uplink) or ``DL_MISSING``, ``DL_MISSING_CNT`` (downlink)
   * - pivot below threshold
     - flag, or discard with ``PIVOT.SKIP``
     - ``PIVOT``, ``PIVOT_INFO``, ``PIVOT_CNT``
   * - uplink publication held past ``HOLD_TIMEOUT``
     - rows discarded, version unchanged
     - ``TIMEOUT``, ``TIMEOUT_INFO``, ``TIMEOUT_CNT``
   * - uplink output FIFO full
     - beat dropped
     - ``FIFO_DROP``, ``FIFO_FIRST``, ``FIFO_LAST``, ``FIFO_DROP_CNT``
   * - downlink output FIFO full
     - subcarrier dropped, both output beats
     - ``DL_FIFO_DROP``, ``DL_FIFO_FIRST``, ``DL_FIFO_LAST``, ``DL_FIFO_DROP_CNT``
   * - uplink output saturation, or a saturated search input of a K-best layer
     - saturated to [-32768, 32767]
     - ``UL_SAT``, ``UL_SAT_CNT``, flag bit 2
   * - uplink CE group marked K-best with more than 4 layers
     - detected linearly
     - ``KBEST_LINEAR``, ``KBEST_LINEAR_CNT``
   * - downlink output saturation
     - saturated to [-32768, 32767]
     - ``DL_SAT``, ``DL_SAT_CNT``, flag bit 2
   * - slot boundary without an armed shadow
     - active contents carried over
     - ``CARRY``, ``CARRY_CNT``

Uplink framing
~~~~~~~~~~~~~~

Ingress tags every accepted beat from its own ``tuser`` and checks it against the accepted beat
before it. After a beat with ``tlast`` the next beat is expected at subcarrier 0, half 0, in any
slot and symbol. Otherwise it is expected in the same slot and symbol, at the same subcarrier with
half 1 after a half-0 beat, and at the next subcarrier with half 0 after a half-1 beat. A beat that
differs is a framing error, and tagging continues from its ``tuser``.

A beat with a subcarrier at or above 12 N_PRB is reported as a framing error and dropped before
these checks. It changes neither the expected position nor the pairing, so the halves around it
still form a pair.

After either reset, after a beat dropped while ``ENABLE`` is 0, and after a lone half-1 beat that
arrives while ingress is not already waiting, ingress waits for a half-0 beat. The first accepted
beat after entering that state is not checked, and half-1 beats are dropped as lone until a
half-0 beat arrives, so the halves of two subcarriers are never paired. A half-0 beat that is not
followed by its own half 1 is reported as lone when the next accepted beat arrives. A beat dropped
while ``ENABLE`` is 0 discards a waiting half 0 without a report. Two lone beats found at one beat
count once.

The length of a symbol is counted from a beat at subcarrier 0, half 0, to the next beat with
``tlast``. Lone beats and beats out of range count. A beat dropped while ``ENABLE`` is 0 ends the
count, and that symbol is not checked. A symbol whose start was not seen (after a reset, for
example) is not checked either.

Downlink framing
~~~~~~~~~~~~~~~~

The checks apply in this order to every ``s_dl_layer`` beat that arrives while the datapath is out
of reset:

#. While ``CTRL.ENABLE`` is 0 the beat is dropped and reported as ``DL_DROP``.
#. A beat with a subcarrier at or above 12 N_PRB is dropped and reported as a framing error. It
   changes neither the expected position nor the spacing check.
#. The beat is checked against the expected position (below), and a beat that differs, or that
   carries ``tlast`` at another subcarrier than 12 N_PRB - 1, is reported as a framing error. It
   keeps its own tags, and the expected position continues from it.
#. If a beat was accepted in the cycle before, the beat is dropped and reported as an overflow
   with its slot, symbol and subcarrier. Otherwise it is accepted.

After a beat with ``tlast`` the next beat is expected at subcarrier 0 in any slot and symbol.
Otherwise it is expected in the same slot and symbol at the next subcarrier. A beat lost to
overflow sets the expected position like any other, so a source running at one beat per cycle
loses every second beat to overflow without framing errors. A jump (a subcarrier other than the
expected one) and a short symbol (``tlast`` before subcarrier 12 N_PRB - 1) each give one framing
error, and a symbol without ``tlast`` gives one at the first beat of the next symbol. A beat
counts once however many of these it breaks.

After either reset and after a beat dropped while ``ENABLE`` is 0, the next beat that reaches
step 3 is not checked against the expected position, but a ``tlast`` at another subcarrier than
12 N_PRB - 1 is still reported. The first accepted beat after either reset has no spacing
constraint and starts a new group occurrence. Because every beat is tagged from its own
``tuser``, the stream resynchronizes at once after a reset in mid-symbol, from whichever
subcarrier comes first.

At 273 PRBs a downlink symbol has 3,276 beats, and its last group, group 68, holds the 12
subcarriers 3,264 to 3,275. Its occurrence ends at ``tlast`` like any other.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests in one cycle
     - outcome
   * - slot boundary and a write to the allocation window
     - the new active table takes the shadow as it was before the write, and the write lands in
       the shadow only, after a swap's copy
   * - slot boundary and a write of 1 to ``ALLOC_CTRL.ARM``
     - the arm applies to this boundary, which swaps and leaves the shadow disarmed
   * - a ``STATUS`` bit set by an event and cleared by a write
     - the bit stays set, and for ``FIFO_DROP`` the drop loads both ``FIFO_FIRST`` and
       ``FIFO_LAST``
   * - a counter incremented and cleared by a write
     - the counter holds the increment of that cycle
   * - a counter incremented in the wait cycle of a read
     - the read returns the value before the increment
   * - ``WLAT_MAX`` updated and cleared by a write
     - ``WLAT_MAX`` holds the new latency
   * - a commit and a prefetch of one group in the weight store
     - as in the weight store document, section Requests that meet
   * - a freed H slot and a new CE group
     - the freed slot can be taken in the next cycle, not in the same one
   * - the first beat of a CE group at ``s_ce`` and a data beat that causes a slot boundary
     - the CE group uses the tables before the boundary. A CE group whose first beat comes one
       cycle or more after that data beat uses the tables after it.
   * - the first beat of a downlink group occurrence at ``s_dl_layer`` and an ``s_ul_ant`` beat
       that causes a slot boundary
     - the layer beat is looked up in the tables after the boundary
   * - beats of both data streams that would each cause a slot boundary
     - one boundary, to the newer slot
   * - an ``s_ul_ant`` beat and an ``s_dl_layer`` beat that causes a slot boundary
     - the ``s_ul_ant`` beat is processed with the tables after the boundary, as it would be with
       a boundary of its own stream
   * - CE acceptance, the uplink version lookup and the downlink layer-count lookup on one slot's
       table
     - each is answered as if it were alone
   * - a freed H slot of one direction and a new CE group of that direction that finds eight
       groups of the direction holding slots
     - the new group is dropped as ``NO_SLOT``, the freed slot counts from the next cycle
   * - the last beat of a counted SRS group at ``s_ce`` and the first beat of an occurrence of the
       same group at ``s_dl_layer``
     - the SRS group counts first, so it can cancel the pending version before that occurrence
       could promote it
   * - a commit of a group's version to the downlink bank and the first beat of an occurrence of
       that group
     - the commit is used or the occurrence is missing, free within 2,000 cycles of the version's
       last CE beat (section Downlink versions)
   * - a promotion and a commit of the same group
     - the promotion takes effect first, and the commit is then loaded as current, as pending or
       discarded by the rule of section Downlink versions
   * - ``DL_FIFO_DROP`` set by a drop and cleared by a write
     - the bit stays set, and the drop loads both ``DL_FIFO_FIRST`` and ``DL_FIFO_LAST``
   * - ``WLAT_DL_MAX`` updated and cleared by a write
     - ``WLAT_DL_MAX`` holds the new latency

Resets
------

``rst_n`` resets the whole block. The reset is released at the second rising edge of ``clk``
after ``rst_n`` rises. Until then no input beat is accepted, ``m_ul_layer_tvalid``,
``m_dl_ant_tvalid``, ``irq`` and ``s_apb_pready`` are low, and the ``tdata``, ``tuser`` and ``tlast``
of both output streams are 0. Afterwards every
register holds its reset value, the allocation tables are zero and not valid, and the shadow is
not armed.

The soft reset, started by writing 1 to ``CTRL.SOFT_RST``, resets the datapath alone: ingress,
the H buffer control, the sequencer, the weight units, the pointer and version tables of both
weight banks, the detection and precoding units and their output FIFOs. The registers, counters, status, allocation tables
(with their slot numbers) and the armed state are kept. The datapath reset is asserted at the edge
that ends the write and released 18 cycles later (a 16-cycle pulse, then the two-stage
synchronizer), and ``CTRL.SOFT_RST`` reads 1 for those 18 cycles. Input beats presented in the
completion cycle of the write or in the 18 cycles after it are ignored and not counted, and no
event is reported from the datapath. Beats from the 19th cycle on are accepted. A beat presented
before the completion cycle, even in the cycle just before it, is still checked at the input. Its
``UL_DROP``, ``UL_FRAMING``, ``UL_LENGTH``, ``UL_LONE``, ``DL_DROP``, ``DL_FRAMING`` or
``DL_OVERFLOW`` report is counted, and an accepted beat that causes a slot boundary causes it. After the soft reset every group is missing until new weights are published. Writing 1 to
``CTRL.SOFT_RST`` while it reads 1 starts the 18 cycles again. APB transfers complete normally
during the soft reset, and the allocation window stays writable.

Each output stream ends in an output register that only ``rst_n`` resets. A beat that it offers
when the soft reset starts stays offered, unchanged, until ``tready`` accepts it, and no further
beat follows until new input has passed through the datapath. Beats inside the datapath or the
output FIFO, CE groups being received and jobs in flight are lost without an event.

The first cycle after a reset is the cycle that starts at the releasing edge (for the soft reset,
the 19th cycle after the completion cycle of the write). An input beat in that cycle is accepted
and processed as the first beat after a reset.

On the downlink, either reset returns ingress to its state after reset (the next beat in range
is not checked against the expected position, is accepted whatever the spacing and starts a
group occurrence), clears every group's current and pending version in the downlink bank (every
group is missing until an SRS group counted after the reset is promoted and loaded), drops the
layer beats in the input delay and empties the downlink output FIFO. A CE group being received
and downlink jobs in flight are lost, so their SRS groups never count, and a commit that was
under way is not loaded. The slot tables and the shadow are kept through the soft reset, and
``rst_n`` clears them, also in the middle of a shadow copy, after which the shadow reads 0. ``m_dl_ant`` behaves as
``m_ul_layer`` through a soft reset, with its own output register. When the beat held there is a
half 0, its half 1 is lost with the FIFO contents, without an event. An APB transfer whose access phase starts there
completes normally after its wait state and returns the reset values, or the kept values after
the soft reset.

Latency
-------

.. list-table::
   :header-rows: 1

   * - path
     - cycles
   * - half-1 beat at ``s_ul_ant`` to its output at ``m_ul_layer`` (``tready`` high)
     - 46
   * - accepted beat at ``s_dl_layer`` to its half-1 output at ``m_dl_ant`` (``tready`` high)
     - 46
   * - last beat of a CE group at ``s_ce`` to its job posting at the sequencer, when the
       sequencer takes it at once
     - 4
   * - last beat of an uplink CE group to its weights' publication
     - at most 2,000 at one group per 190 cycles
   * - ``s_ul_ant`` beat that releases a held uplink publication, to that publication (the first
       cycle in which a prefetch of the group gets the new version)
     - at most 8. The commits behind it do not share this bound, because each one waits for the
       commit before it and for its own weights.
   * - last beat of a downlink CE group to its weights' publication, with ``DL_INFLIGHT`` at 7
       or more
     - at most 2,000 at one group per 190 cycles over both directions
   * - write to ``CTRL.ENABLE`` to the first beat it applies to
     - 1 (the cycle after the completion cycle)
