Downlink precoding (olm_dlapply)
================================

olm_dlapply multiplies every downlink layer beat by the precoder of its group and writes two
antenna beats per subcarrier to ``m_dl_ant``, antennas 0 to 31 (half 0) and then antennas 32 to 63
(half 1). Every layer beat first waits in a fixed input delay of ``DL_IN_DELAY`` (24) cycles. At
the first beat of a group occurrence the unit sends the occurrence to the downlink bank, and the
bank's answer and the group's rows arrive in one of two weight buffers while the beat waits. The
beats then pass an array of complex multipliers (``num_layer`` by ``ant_per_beat``, 512 at the
default configuration) with one pipelined adder tree over the layers per antenna, the power
scale, rounding and saturation stage, and an elastic output FIFO in SRAM.

.. code-block:: text

   dl_beat ─ occurrence control ─ input delay (RAM) ─ layer register ─ 512 x olm_cmul3 ─ adder trees
   srs ───── (acc, occ) ──▶ bank       │                     │ weights        ─ scale ─ entry ─ FIFO ─ m_dl_ant
             occ_rsp, pf_row ─ weight buffers (two) ─────────┘

A layer beat arrives at most once every two cycles, so the array computes half 0 in the cycle
after the beat leaves the delay and half 1 in the cycle after that, from the same registered
layers. The pipeline from ``dl_beat`` to the FIFO write has a fixed length and never stalls. Its
timing depends neither on the data, nor on the layer count, the weight state or the FIFO fill.

The adder tree (``olm_apply_tree``), the scale stage (``olm_apply_scale``), the output tag
(``olm_apply_tag``) and the FIFO read register stage with the output register
(``olm_apply_fifo_out``) are shared with olm_ulapply and sit in ``rtl/apply``. The occurrence
control (``olm_dlapply_occ``), the input delay (``olm_dlapply_delay``), the weight buffers
(``olm_dlapply_wbuf``), the array (``olm_dlapply_array``) and the FIFO (``olm_dlapply_fifo``) are
the unit's own. The weight buffers keep their rows and sideband in ``olm_apply_wbuf_store``, the
storage and row read of the uplink buffers, and add the fill from the bank's answer and rows.

Configuration
-------------

Every size of the unit comes from the configuration struct ``cfg_t`` in the parameter ``CFG``.
Its stream, row, sideband and event types are those of ``olm_cfg#(CFG)`` and its sizes those of
``olm_sizes(CFG)``. The timing constants come from ``olm_pkg``. The figures in the rest of this
document are those of ``CFG_DEFAULT``.

.. list-table::
   :header-rows: 1

   * - size
     - rule
     - ``CFG_DEFAULT``
     - ``CFG_REDUCED``
   * - antennas per beat
     - ``ant_per_beat``
     - 32
     - 4
   * - layers
     - ``num_layer``
     - 16
     - 2
   * - complex multipliers
     - ``num_layer * ant_per_beat``
     - 512
     - 8
   * - rows per fetch
     - ``num_layer + 1``
     - 17
     - 3
   * - input delay RAM
     - 16 words of a held beat (``dl_beat_t`` and 3 bits)
     - 16 x 561 bits
     - 16 x 113 bits
   * - output FIFO
     - ``out_fifo_depth / 2`` subcarriers
     - 256
     - 256
   * - copies of scale and shift
     - one per 8 antennas, at least one
     - 4
     - 1
   * - adder tree stages
     - ``ceil(log2(num_layer) / 2)``
     - 2
     - 1
   * - latency of half 1 from ``dl_beat``
     - ``DL_IN_DELAY`` + 15 cycles and the adder tree stages
     - 41
     - 40

Elaboration stops with ``$error`` when ``num_ant`` is not two beats of ``ant_per_beat``, when
``ant_per_beat`` or ``num_layer`` is not a power of two, when ``out_fifo_depth`` is not a power of
two of at least 4, when ``SRS_ACC_LAT`` exceeds ``DL_BEAT_LAT``, when the last row of a fetch
cannot be written before the first beat leaves the delay (``1 + DL_FETCH_LAT + num_layer`` must
be below ``DL_IN_DELAY``), when the rows of one fetch would overlap the next fetch
(``DL_FETCH_LAT + num_layer`` must be below ``DL_OCC_SPACING``), or when the bank's answer would
not come ahead of the rows.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk``
     - in
     - logic
     - the single clock
   * - ``rst_n``
     - in
     - logic
     - datapath reset, asynchronous, active low, also asserted by the soft reset
   * - ``out_rst_n``
     - in
     - logic
     - system reset of the ``m_dl_ant`` output register, asynchronous, active low
   * - ``dl_valid``, ``dl_beat``
     - in
     - ``olm_cfg#(CFG)::dl_beat_t``
     - tagged layer beats from olm_ingress, no ready, at least two cycles apart,
       ``DL_BEAT_LAT`` (5) cycles after the port cycle
   * - ``srs_valid``, ``srs``
     - in
     - ``srs_acc_t``
     - counted SRS groups from olm_ingress, ``SRS_ACC_LAT`` (4) cycles after the last CE beat
   * - ``acc_valid``, ``acc``
     - out
     - ``srs_acc_t``
     - counted SRS groups to the downlink bank
   * - ``occ_valid``, ``occ``
     - out
     - ``dl_occ_t``
     - first beat of every occurrence to the downlink bank, with its fetch flag
   * - ``occ_rsp_valid``, ``occ_rsp``
     - in
     - ``dl_occ_rsp_t``
     - the bank's answer, ``DL_OCC_RSP_LAT`` (2) cycles after every ``occ``
   * - ``pf_row_valid``, ``pf_row``
     - in
     - ``olm_cfg#(CFG)::pf_row_t``
     - ``num_layer + 1`` rows after a fetching ``occ`` that hit, in consecutive cycles from
       ``DL_FETCH_LAT`` (4) cycles after it, row 0 first and the sideband row last
   * - ``m_dl_ant_tvalid``, ``m_dl_ant_tready``, ``m_dl_ant_tdata``, ``m_dl_ant_tuser``,
       ``m_dl_ant_tlast``
     - out, in, out, out, out
     - ``olm_cfg#(CFG)::ant_beat_t`` in ``tdata``, ``dl_ant_user_t`` in ``tuser``
     - precoded antennas, AXI4-Stream
   * - ``evt``
     - out
     - ``olm_cfg#(CFG)::dlap_evt_t``
     - single-cycle events for the register block

Of ``pf_row``, the unit uses the row number and data. The group is compared with the fetched
group in simulation, and the version is not read, because the answer carries it.

Pipeline and latency
--------------------

Cycle 0 below is the cycle in which a layer beat is presented on ``dl_beat``. Each row names the
cycle in which the result of the step is held. Half 1 runs one cycle behind half 0 up to the entry
register. The rows for ``occ`` and the bank apply to the first beat of an occurrence.

.. list-table::
   :header-rows: 1

   * - cycle (half 0)
     - cycle (half 1)
     - step
   * - 0
     - 0
     - occurrence boundary and spacing check, beat written into the input delay
   * - 1
     - 1
     - ``occ`` presented to the bank
   * - 3
     - 3
     - the bank's answer, hit and version kept with the buffer of a fetching occurrence
   * - 5 to 21
     - 5 to 21
     - rows 0 to 16 written into that buffer, the sideband row last
   * - 23
     - 23
     - input delay read
   * - 24
     - 24
     - beat leaves the delay, outcome and sideband of the occurrence at its first beat
   * - 25
     - 26
     - layer register, lane marker and sideband, weights of the half read from the buffer
   * - 26 to 29
     - 27 to 30
     - 512 three-multiplier complex products (operand register, two multiplier stages, output
       adders)
   * - 30 to 31
     - 31 to 32
     - adder tree over 16 layers, two levels per stage, and in cycle 31 (32) scale and shift of
       the beat in one register per 8 antennas
   * - 32 to 34
     - 33 to 35
     - power scale multiply, rounding term, shift and saturation
   * - 35
     - 36
     - output beat with its ``tuser`` and ``tlast`` in the entry register
   * - 36
     - 36
     - both beats written to the FIFO as one word
   * - 37
     - 37
     - FIFO read
   * - 39
     - 39
     - word in the read stage
   * - 40
     - 41
     - ``m_dl_ant_tvalid`` is high with the beat

The latency from the layer beat on ``dl_beat`` to its half-1 beat on ``m_dl_ant`` is exactly 41
cycles when ``m_dl_ant_tready`` is high, and half 0 is offered in the cycle before. With the 5
cycles of olm_ingress in front, the half-1 latency at the ports is 46 cycles at ``CFG_DEFAULT``
and 45 at ``CFG_REDUCED`` (one tree stage less), as the interface specification requires. Words
are written at most once every two cycles and each leaves in two cycles with ``tready`` high, so
every word finds the FIFO empty apart from the half-1 beat of the word before.

Input delay
-----------

The delay holds the beats themselves rather than the cycles. Beats are at least two cycles apart,
so at most 12 are inside the delay at a time. They are written into ``olm_ram_1r1w`` of 16 words
in arrival order, and a shift register of 23 bits marks the age of every beat in flight. The word
is read one cycle before the beat is due, because RAM data follow the read by a cycle. A word
holds the tagged beat (``dl_beat_t``, 558 bits) and three bits decided at the first beat: the
occurrence start, the fetch flag and the buffer of the fetch.

A shift of 24 stages of the whole beat would take about 13,400 flops that toggle every cycle. A
ring of 12 registers would still take about 6,700 flops with a 12-way read multiplexer on 561
bits. The RAM wrapper keeps the flops to the pointers and the age bits, writes and reads every
beat once, and maps to register-file macros in the ASAP7 build (13 macros of 32 x 46 bits). Its
read data drive only the layer register and the occurrence logic of the first beat.

Occurrences and fetches
-----------------------

A beat starts a new group occurrence when it has ``grp_first`` set, when its slot, symbol or group
differs from that of the beat before, or when it is the first beat after a reset. Every first beat
is sent to the bank as ``occ`` with its group, slot and symbol in the next cycle, whatever its
layer count and whether it fetches, because the bank promotes a pending version at every
occurrence. ``occ.fetch`` is set, and the occurrence is a fetching one, when both of these hold:

* its layer count (``tag.layers``) is above 0,
* no fetching occurrence started in the 23 cycles before it (``DL_OCC_SPACING`` is 24).

A counter of the cycles since the last fetching first beat makes the second check. It saturates at
24 and is set to 24 by either reset, so the first beat after a reset is never too close. A first
beat that is too close, or that has zero layers, does not move the counter. Fetching occurrences
alternate between the two weight buffers, and the held beat carries the buffer of its fetch.

The bank applies the switch events in the order in which it receives them, an ``acc`` before an
``occ`` of the same cycle. ``occ`` leaves one cycle after ``dl_valid``, which is
``DL_BEAT_LAT + 1`` (6) cycles after the port cycle of the first beat. An SRS group is delayed by
``DL_BEAT_LAT + 1 - SRS_ACC_LAT`` (2) cycles from ``srs_valid`` to ``acc_valid``, so it also
reaches the bank 6 cycles after its port cycle. The bank therefore sees both in port order:

.. list-table::
   :header-rows: 1

   * - last CE beat of the SRS group at ``s_ce``
     - at the bank
   * - before the occurrence's first beat at ``s_dl_layer``
     - ``acc`` in an earlier cycle than ``occ``
   * - in the same cycle
     - ``acc`` and ``occ`` in one cycle, ``acc`` applied first
   * - after it
     - ``acc`` in a later cycle

Weight buffers
--------------

The unit keeps two buffers of 16 weight rows in flops, each with its answer and sideband. Row
``k`` holds ``P[a][k]`` for the 64 antennas, of which a half reads antennas 0 to 31 or 32 to 63.
The answer to a fetching occurrence (cycle 3) stores ``hit`` and the version's slot and symbol with
the buffer of the fetch. Of the sideband row (row 16) only ``scale``, ``shift`` and
``pivot_flag`` are kept. The answers to other occurrences are not used.

A fetch refills the buffer of the fetch two before it. The beats of that earlier occurrence all
came before the first beat of the occurrence in between, so they have left the delay and read
their weights by the time the refill starts at cycle 5 of the new fetch. The first beat of the
new occurrence leaves the delay at cycle 24, after its last row (cycle 21), so no weight is read
while it is written. The sideband and version are read only at the first beat. They are copied
into the occurrence register and travel with every beat of the occurrence through the pipeline to
the entry register.

The outcome of an occurrence is decided when its first beat leaves the delay and holds for every
beat of the occurrence:

.. list-table::
   :header-rows: 1

   * - condition at the first beat
     - occurrence
     - output beats
   * - ``tag.layers`` is 0
     - zero layers
     - zeros, no flag, no event
   * - the occurrence fetched and the bank answered with a hit
     - weights used
     - precoded antennas
   * - any other case (too close to the last fetch, or no hit)
     - missing weights
     - zeros with flag bit 0, one ``evt.missing`` pulse

Output beats
------------

Each layer beat yields exactly two output beats, half 0 and then half 1, in input order.
``m_dl_ant_tdata`` holds 32 antennas of 16-bit I and Q, antenna ``32h + e`` of half ``h`` with I in
bits ``[32e+15:32e]`` and Q in ``[32e+31:32e+16]``. ``m_dl_ant_tlast`` is set on half 1 of a beat
whose ``sym_last`` tag is set. ``m_dl_ant_tuser`` is ``dl_ant_user_t``:

.. list-table::
   :header-rows: 1

   * - field
     - weights used
     - missing weights
     - zero layers
   * - ``slot``, ``symbol``, ``subc``
     - from the tag of the layer beat
     - same
     - same
   * - ``half``
     - 0 for antennas 0 to 31, 1 for antennas 32 to 63
     - same
     - same
   * - ``flags[0]`` (missing)
     - 0
     - 1
     - 0
   * - ``flags[1]`` (pivot)
     - ``pivot_flag`` of the sideband group word
     - 0
     - 0
   * - ``flags[2]`` (saturation)
     - 1 when an antenna of this beat saturated
     - 0
     - 0
   * - other flag bits
     - 0
     - 0
     - 0
   * - ``ver``
     - slot and symbol of ``occ_rsp.ver``
     - 0
     - 0

A version of SRS slot 0, symbol 0 gives ``ver`` 0 on beats that use it. Missing weights are told
apart from such beats by ``flags[0]`` only.

Precoding arithmetic
--------------------

The precoded value of antenna ``a`` follows the downlink formula of the microarchitecture
document:

.. code-block:: text

   acc_a = sum over k = 0..15 of P[a][k] * s_k
   x_a   = sat16((acc_a * scale + 2^(shift - 1)) >> shift)

``P[a][k]`` is antenna ``a`` of weight row ``k`` and ``s_k`` is layer ``k`` of the beat
(bits ``[32k+31:32k]``). The product is an exact complex product without conjugate. A product
needs 33 bits and the sum over 16 layers 37 bits, so nothing is rounded or wrapped before the
scale stage. All 16 layer lanes are multiplied, whatever the layer count. Weight rows at or above
the layer count of the group are zero, so those lanes add nothing.

``scale`` (16 bits, unsigned) and ``shift`` (6 bits) come from the group word of the sideband row
(``dl_side_group_t``) and apply to every antenna. The multiply, rounding and saturation are those
of the uplink detection: ``acc_a * scale`` is formed exactly, the rounding term is added (0 when
``shift`` is 0), the sum is shifted right arithmetically and clamped to [-32768, 32767]. I and Q
are treated alike and independently. An antenna is saturated when its I or Q value, or both, was
clamped. One ``olm_apply_scale`` instance covers the antennas of a half, with one
``olm_apply_scale_lane`` per antenna.

Scale and shift are registered in four copies, one per 8 antennas, in the last adder tree stage
(one copy when a beat has fewer than 8 antennas). Each bit then drives 16 multipliers of the first
scale stage instead of 64. The copies carry the ``keep`` attribute, because synthesis would
otherwise merge them into one register.

Output FIFO
-----------

The FIFO holds 256 subcarriers, one per word of a one-port RAM (``olm_ram_sp``, 256 words of two
beats with their ``tuser`` and ``tlast``, 2,172 bits). A write has priority and a read takes a cycle
without a write. Writes are at least two cycles apart, so reads are never starved. Read data pass
through a three-word register stage to the output register (``olm_apply_fifo_out`` with two parts
per entry), which takes half 0 and then half 1 of the oldest word, so the FIFO can be drained at one
beat per cycle. The third word lets a read go ahead in the idle cycle of a gap in the input, because
the next write then takes the cycle that the read would otherwise have used. ``m_dl_ant_tvalid``
is low only while every held subcarrier was written in the last three cycles.

A subcarrier is written when fewer than 256 are held, counting every subcarrier from its FIFO
write to the handshake of its half-1 beat. Otherwise both of its beats are dropped and
``evt.fifo_drop`` pulses with its slot, symbol and subcarrier. With ``tready`` held low, the first
256 subcarriers (512 beats) are kept and the rest are dropped. The register block captures the
first and last dropped position from these pulses.

Events
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``missing``
     - one pulse at the first beat of a missing-weights occurrence, in cycle 25 of that beat
   * - ``sat_count``
     - number of saturated antennas (0 to 32) of an output beat, in cycle 35 for half 0 and cycle
       36 for half 1, also when the subcarrier is dropped, and 0 in every other cycle
   * - ``fifo_drop``, ``drop_slot``, ``drop_symbol``, ``drop_subc``
     - one pulse per dropped subcarrier with its position, in cycle 37, and 0 in every other
       cycle

Cycle numbers are those of the pipeline table.

Resets
------

``rst_n`` clears the occurrence control and the spacing counter, the ``acc`` delay, the age bits
and pointers of the input delay (so the beats inside it are dropped), the answers of both weight
buffers, the pipeline and the FIFO. The output register of ``m_dl_ant`` (``tvalid`` and its
payload) is reset by ``out_rst_n`` only. A beat that is offered on ``m_dl_ant`` when ``rst_n`` is
asserted alone is held until it is accepted, because AXI4-Stream forbids withdrawing ``tvalid``. No
other beat is offered until a new beat has passed the delay and the pipeline. When the held beat
is a half 0, its half 1 is lost with the rest of the FIFO, without an event.

.. list-table::
   :header-rows: 1

   * - reset
     - stream in the first cycle after the reset ends
   * - ``out_rst_n`` and ``rst_n`` (system reset)
     - ``tvalid``, ``tdata``, ``tuser`` and ``tlast`` are 0
   * - ``rst_n`` alone (soft reset)
     - ``tvalid`` is 0, or the beat that was offered when the reset began is still offered if it
       has not been accepted
   * - either
     - a beat presented on ``dl_beat`` in this cycle is accepted, starts a group occurrence and
       fetches when its layer count is above 0. The bank was reset with the unit and holds no
       version, so the occurrence is missing.

Assertions
----------

The RTL checks in simulation:

* that layer beats are at least two cycles apart, that every beat and no other leaves the input
  delay exactly 24 cycles after it entered and reaches the FIFO write exactly 36 cycles after it
  was presented, with half 0 and half 1 of its own subcarrier (a delay line of input markers,
  independent of the RAM and the lane markers), and that the delay's pointers agree with its own
  count of beats in flight;
* that every first beat and no other beat is sent as ``occ`` in the next cycle with its group,
  slot, symbol and fetch flag, that a first beat with layers fetches exactly when no fetch started
  in the 23 cycles before it (a history of fetches kept apart from the counter), and that every
  ``srs_valid`` and no other event gives ``acc_valid`` with the same group, slot and symbol a fixed
  two cycles later, which keeps port order;
* that every ``occ`` is answered exactly ``DL_OCC_RSP_LAT`` cycles later and no answer comes
  otherwise, that rows come exactly after a fetching ``occ`` with a hit and never otherwise, in row
  order from ``DL_FETCH_LAT`` cycles on with ``last`` on the sideband row and the fetched group,
  that one fetch runs at a time, and that a hit carries a valid version;
* that a used beat reads, in both halves, a buffer whose rows were all written by its own
  occurrence's fetch (every fetch is numbered and the number travels with the beats through the
  delay);
* at the ``m_dl_ant`` handshake, that a half-1 beat follows the half-0 beat of the same slot,
  symbol and subcarrier and a half-0 beat follows a half-1 beat, except for a beat held through a
  datapath reset.

The FIFO keeps its own record of occupied RAM addresses and read stage entries, apart from its
pointers and counts, and checks that no word is written into an occupied address or entry, that
none is read from an empty one, and that it never holds more than 256 words. It also checks that the output is never idle while
a word written more than three cycles before is held. The output tag
carries the checks described in the uplink detection document.

Unit testbench
--------------

The testbench in ``dv/tests/dlapply`` runs every case three times: on the full array, on an array
of 4 layers by 32 antennas through a harness that sets the layer count of ``CFG_DEFAULT`` and keeps
the full-size ports, and on ``CFG_REDUCED`` through a harness that builds the unit at that
configuration, with ``OLM_CFG`` naming it to the reference model.

The test presents layer beats and SRS groups at port cycles and a driver hands them to the unit
``DL_BEAT_LAT`` and ``SRS_ACC_LAT`` cycles later, as olm_ingress does. The bank is a stand-in
written from the interface specification (section Downlink versions): it keeps the current and
pending version of every group, applies ``acc`` before ``occ`` in a cycle, and answers with the
timing of the port table above. A reference copy of the same version rule is updated in port
order, with the SRS group first at equal port cycles, and computes the spacing rule from the port
cycles of the first beats. Every case checks that the bank saw the SRS groups and occurrences in
port order with the expected fetch flags, that every answer carries the version the reference
requires, and that the bank's hit agrees with the reference's loaded state. Expected beats come
from ``dl.precode`` of the reference model on the test's own weight rows, which the testbench also
checks against a direct NumPy evaluation of the formula above. Every output beat is compared bit
for bit. In the cases that keep ``tready`` high the latency of every beat from its port cycle is
checked against ``44 + ceil(log2(num_layer) / 2)`` cycles (46, and 45 with 4 layers and at
``CFG_REDUCED``).

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - ``precoding_layer_counts``
     - layer counts 16, 8, 3 and 1 (4, 3, 2 and 1), shift 0, saturation counts, pivot flag and
       version, beats two to five cycles apart
   * - ``missing_and_zero_layers``
     - a group without a version is missing with one event per occurrence, zero layers give
       zeros without a flag, and a zero-layer occurrence promotes its pending version
   * - ``fetch_any_group``
     - group 2 first after reset, group 0 after a gap, jumps forwards and backwards and a symbol
       cut short, all fetched at their own first beat and used
   * - ``spacing_rule``
     - first beats 22 (missing, fetch 0), 24 and 26 cycles after the last fetching one, a spaced
       occurrence that does not move the reference point, zero layers that do not fetch, a first
       beat at 23, and a fetch without a version that still counts
   * - ``bank_hit_and_miss``
     - a promoted version not yet loaded is missing with its version in the answer, it is used
       after its commit, and a commit of another version is discarded
   * - ``acc_occ_order``
     - an SRS group one cycle before, in the same cycle as, one and two cycles after an
       occurrence's first beat, where counting first cancels a pending version that the
       occurrence would otherwise promote
   * - ``version_on_output``
     - ``ver`` of a version of slot 65,535 symbol 13 used in slot 0, and of slot 0 symbol 0
       without the missing flag
   * - ``buffers_at_full_rate``
     - occurrences of 12 beats, two cycles apart, so that fetches come every 24 cycles and each
       refills the buffer of the occurrence two before it
   * - ``stall_while_streaming``
     - random ``tready`` while beats stream at full rate
   * - ``fifo_full_drops``
     - 256 subcarriers kept with ``tready`` low, every later one reported, then drained
   * - ``drain_through_gaps``
     - ``tready`` low for 200 cycles, then beats every two cycles with an extra idle cycle after
       every 50th, no idle output cycle while a subcarrier waits, and the latency shorter by one
       cycle at each gap
   * - ``soft_reset_holds_offered_beat``
     - the offered beat is held through a datapath reset, a beat in the first cycle after it is
       missing
   * - ``resets_in_traffic``
     - a system reset with an occurrence in the input delay, a datapath reset in mid-occurrence
       with beats in the pipeline and in the delay while a half 0 is offered, and a beat in the
       first cycle after each
   * - ``model_weights``
     - weights from the model's downlink chain for Rayleigh and line-of-sight channels, QPSK and
       16QAM layer symbols
   * - ``random_traffic``
     - random SRS groups and commits, layer counts, jumps, gaps and ``tready`` over 10 PRBs (a
       partial last group), with the bank's hit deciding each fetching occurrence
