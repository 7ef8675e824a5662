Uplink detection (olm_ulapply)
==============================

olm_ulapply multiplies every uplink antenna beat by the weights of its group and writes one
detected layer beat per subcarrier to ``m_ul_layer``. It contains two weight buffers in flops, the
prefetch control that fills them from the uplink weight store, an array of complex multipliers
(``num_layer`` by ``ant_per_beat``, 512 at the default configuration) with one pipelined adder tree
per layer, the scale, rounding and saturation stage, the K-best search (olm_kbest, K-best
detection document) with the delay of the linear beats beside it, and an elastic output FIFO in
SRAM.

.. code-block:: text

   ul_beat ─ input ─ 512 x olm_cmul3 ─ adder trees ─ two-beat sum ─ scale ─┬─ olm_kbest ──┬─ FIFO ─ m_ul_layer
               │          │                                       │     └─ delay ring ─┘
   pf_row ─ weight buffers (current, next) ─────── sideband ──────┘
   pub ──── prefetch control ─ pf_req            record ─ olm_kbest queue

The pipeline up to the FIFO write has a fixed length and never stalls. Its timing depends neither
on the data, nor on the layer count, the detector, the weight state or the FIFO fill.

Seven pieces sit in ``rtl/apply``. ``olm_apply_wbuf`` holds the two weight buffers and the prefetch
control. It keeps with each buffer the sideband that the unit decodes from the sideband row, whose
type (``side_t``) is a parameter. ``olm_apply_track`` finds the first beat of a group occurrence,
chooses its outcome and names the group to prefetch next. These two serve the uplink alone, because
the precoder fetches each group after its first beat (downlink precoding document).
``olm_apply_wbuf_store`` is the flop storage of the two buffers and their row read, which
``olm_apply_wbuf`` and the precoder's weight buffers both instantiate. It writes a row or the
sideband into the buffer being filled and has no control state of its own. ``olm_apply_tree`` is the
pipelined adder tree, ``olm_apply_scale`` the scale, rounding and saturation stage,
``olm_apply_tag`` forms the position, flags and version of an output beat and counts its saturated
lanes, and ``olm_apply_fifo_out`` is the read register stage and output register of the FIFO. These
four are shared with olm_dlapply as well. The scale stage instantiates one ``olm_apply_scale_lane``
per layer, a module with integer parameters only, so that it can be hardened alone. olm_ulapply
decides whether the loaded weights can be used at the first beat and passes the result to the
tracker.

Configuration
-------------

Every size of the unit comes from the configuration struct ``cfg_t`` in the parameter ``CFG``.
Its stream, row and sideband types are those of ``olm_cfg#(CFG)`` and its sizes those of
``olm_sizes(CFG)``. The figures in the rest of this document are those of ``CFG_DEFAULT``.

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
   * - rows per prefetch
     - ``ul_ws_rows_per_slot``
     - 17
     - 4
   * - output beat
     - ``ul_out_w``
     - 512 bits
     - 256 bits
   * - output FIFO
     - ``out_fifo_depth`` beats
     - 512
     - 512
   * - adder tree stages
     - ``ceil(log2(ant_per_beat) / 2)``
     - 3
     - 1
   * - latency
     - 14 cycles, the adder tree stages and ``KBEST_DEPTH``
     - 41
     - 39

Elaboration stops with ``$error`` when ``num_ant`` is not two beats of ``ant_per_beat``, when
``ant_per_beat`` is not a power of two, when the sideband row of ``num_layer + 1`` words of 64
bits does not fit one weight row, or when ``out_fifo_depth`` is not a power of two of at least 4.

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
     - system reset of the ``m_ul_layer`` output register, asynchronous, active low
   * - ``ctrl``
     - in
     - ``ctrl_t``
     - run-time control, only ``n_prb`` and ``llr_clip`` are used, and ``n_prb`` must not change
       while traffic runs
   * - ``ul_valid``, ``ul_beat``
     - in
     - ``olm_cfg#(CFG)::ul_beat_t``
     - tagged uplink beats from olm_ingress, no ready, at most one per cycle
   * - ``pf_req_valid``, ``pf_req_ready``, ``pf_req``
     - out, in, out
     - ``pf_req_t``
     - prefetch request to the uplink weight store
   * - ``pf_row_valid``, ``pf_row``
     - in
     - ``olm_cfg#(CFG)::pf_row_t``
     - ``ul_ws_rows_per_slot`` rows per accepted request, no ready
   * - ``pub_valid``, ``pub``
     - in
     - ``pub_t``
     - publication of a new version of a group
   * - ``m_ul_layer_tvalid``, ``m_ul_layer_tready``, ``m_ul_layer_tdata``, ``m_ul_layer_tuser``,
       ``m_ul_layer_tlast``
     - out, in, out, out, out
     - ``olm_cfg#(CFG)::ul_out_beat_t`` in ``tdata``, ``olm_cfg#(CFG)::ul_layer_user_t`` in
       ``tuser``
     - detected layers, AXI4-Stream
   * - ``evt``
     - out
     - ``ulap_evt_t``
     - single-cycle events for the register block

Pipeline and latency
--------------------

Every input beat enters the pipeline in the cycle after it is presented on ``ul_beat``. Cycle 0
below is the cycle in which the second beat of a subcarrier (half 1) is presented.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 0
     - group occurrence check, weight buffer selection, record capture for the search
   * - 1
     - input register, weights read from the selected buffer
   * - 2 to 5
     - 512 three-multiplier complex products (operand register, two multiplier stages, output
       adders)
   * - 6 to 8
     - adder tree over 32 antennas, two levels per stage
   * - 9
     - sum of the two beats of the subcarrier
   * - 10 to 12
     - scale multiply, rounding term, shift and saturation
   * - 12
     - estimates presented to olm_kbest (its cycle 0), linear beat and sideband assembled and
       written to the delay ring
   * - 13 to 36
     - K-best search (olm_kbest cycles 1 to 24), linear beat read from the ring in cycle 35
   * - 37
     - output beat selected by the carried detector, written to the FIFO
   * - 38 to 40
     - FIFO read, read register, output register
   * - 41
     - ``m_ul_layer_tvalid`` is high with the beat

The latency from the half-1 beat on ``ul_beat`` to its beat on ``m_ul_layer`` is exactly 41 cycles
(17 plus ``KBEST_DEPTH``) when ``m_ul_layer_tready`` is high, whatever the detector. With ``tready`` high the FIFO is drained faster than it is
filled (at most one output beat every two cycles), so every output beat finds the FIFO empty.
After a stall the held beats leave at one per cycle, and a beat written behind them waits for
them.

Detection arithmetic
--------------------

The detected value of layer ``k`` follows the formula of the weight rows in the microarchitecture
document:

.. code-block:: text

   acc_k = sum over a = 0..63 of W[k][a] * y[a]
   x_k   = sat16((acc_k * scale_k + 2^(shift_k - 1)) >> shift_k)

The product is an exact complex product without conjugate, so ``Re = Wr yr - Wi yi`` and
``Im = Wr yi + Wi yr``. The half-0 beat (antennas 0 to 31) and the half-1 beat (antennas 32 to 63)
are reduced separately by the adder tree, and the two sums are added to form ``acc_k``. All of
this is exact integer arithmetic: a product needs 33 bits, the tree sum of one beat 38 bits and
``acc_k`` 39 bits, so nothing is rounded or wrapped before the scale stage.

``scale_k`` (16 bits, unsigned) and ``shift_k`` (6 bits, 0 to 63) come from the sideband row of
the weights. ``acc_k * scale_k`` is formed exactly, the rounding term is added (0 when ``shift_k``
is 0), and the sum is shifted right arithmetically. Rounding happens once, here. ``sat16`` clamps
the result to [-32768, 32767]. I and Q are treated alike and independently. A layer is saturated
when its I or Q value, or both, was clamped.

Weight buffers and prefetch
---------------------------

The unit keeps two buffers of 17 rows. One is current and is used by the beats of the running
group occurrence. The other is the next buffer, which the prefetch fills. Rows 0 to 15 hold the
weights of the 16 layers and row 16 the sideband (``ul_side_row_t``), of which only the scale,
shift, gain and noise variance of each layer, the layer count, pivot flag and detector (``det``)
of the group word, and the K-best record are kept. The record is in the sideband row at
``CFG_DEFAULT`` and in row 3, after the sideband row, at ``CFG_REDUCED`` (K-best detection
document, section Factor record). Each buffer also holds the group number and version of the rows
that were loaded into it. The next buffer is complete when all rows of one response have been
written.

The prefetch reads one group from the weight store. A request is offered on ``pf_req`` with the
group and is held until ``pf_req_ready``. For every accepted request the store returns rows 0 to 16
on consecutive cycles, starting at least one cycle after the handshake, each with the group,
version, row number and ``last`` on row 16. A new request can be offered as soon as the previous
one is accepted, and the store holds ``pf_req_ready`` low until it can take it.

Rows are written into the next buffer only when their group is the awaited group (below) and they
continue a run that began with row 0. Rows of another group, left over from a request made
before the awaited group changed, are ignored. Row 0 of a run clears the complete state of the
next buffer, and row 16 sets it and records the group and version of the run.

The group to prefetch (the awaited group) is set as follows:

* After either reset the awaited group is group 0, and its request is offered in the second cycle
  after the reset ends.
* At the first beat of a group occurrence of group ``g`` (see below) the awaited group becomes
  the group after ``g`` and a request for it is made. The group after ``g`` is ``g + 1`` when
  ``g`` is below the last group and group 0 otherwise. The last group is
  ``(ctrl.n_prb - 1) / 4`` rounded down, which covers the partial last group when ``n_prb`` is not
  a multiple of 4. An ``n_prb`` of 0 counts as 1.
* A ``pub_valid`` pulse for the awaited group makes a new request for it, except when a request
  for that group is offered and not yet accepted, because the store reads the version at the
  handshake. A pulse in the cycle of a first beat is ignored, because that beat makes a request
  anyway.

The sideband of a buffer is read up to the output stage (cycle 12), so the last beats of an
occurrence still read it after the first beat of the next occurrence has given their buffer to
the prefetch. The buffer's sideband is written with the last row of the run, the sideband row
or, where the record has a row of its own, the record row, whose sideband fields are taken from
the sideband row of the run before it. That last row arrives ``ul_ws_rows_per_slot`` cycles after
the first beat at the earliest, which is late enough at 16 layers. Where it is not
(``CFG_REDUCED``), the buffers hold the sideband in a register until no output beat before the
output stage reads the next buffer, and write it then. The next buffer is complete from the cycle
after its sideband is written.

For a group to be used, the last row of its prefetch must have arrived at least one cycle before
the group's first beat is presented. A row that arrives in the same cycle as the first beat also
prevents the switch, because it is still written into the next buffer. The request is offered in
the cycle after the previous group's first beat, so a group of 24 back-to-back beats leaves the
store 22 cycles for the handshake and 17 rows.

Group occurrences
-----------------

A beat starts a new group occurrence when it has ``grp_first`` set, when its slot, symbol or group
differs from that of the running occurrence, or when it is the first beat after a reset. olm_ingress
sets ``grp_first`` on its first beat after a reset and on a beat whose slot, symbol or group
differs from those of the beat before it, so a period with ``ctrl.enable`` at 0 does not end an
occurrence. The check is made once, at the first beat, and holds for every beat of the
occurrence:

.. list-table::
   :header-rows: 1

   * - condition at the first beat
     - occurrence
     - output beats
   * - ``tag.layers`` is 0
     - zero layers
     - zeros, no flag, no event
   * - the next buffer is complete, its group is ``tag.group``, its version equals
       ``tag.req_ver`` and ``tag.req_ver.valid`` is set
     - weights used, the next buffer becomes current
     - detected layers
   * - any other case
     - missing weights
     - zeros with ``FLAG_MISSING``, one ``evt.missing`` pulse

The group number is compared because after a short symbol or a jump the next buffer can hold
another group whose version matches. A missing or zero-layer occurrence leaves the current buffer
unchanged. The prefetch of the group after ``g`` is made in every case.

Layers at or above the layer count of the weights (``layers`` of the sideband group word) are
output as zero and carry zero gain and noise variance.

Output beats
------------

Exactly one output beat is produced for every half-1 beat with ``pair_ok`` set. Half-0 beats and
half-1 beats without ``pair_ok`` produce none. A half-0 beat that is not followed by its half 1 is
discarded. Beats leave in input order.

``m_ul_layer_tdata`` is ``ul_out_w`` bits wide. A linear beat holds its layers of 16-bit I and Q,
layer ``k`` with I in bits ``[32k+15:32k]`` and Q in ``[32k+31:32k+16]``, and zero above them. A
K-best beat holds the LLR words of olm_kbest. ``m_ul_layer_tlast`` is the ``sym_last`` tag of the
half-1 beat. ``m_ul_layer_tuser`` is ``ul_layer_user_t``:

.. list-table::
   :header-rows: 1

   * - field
     - weights used, linear
     - weights used, K-best
     - missing weights
     - zero layers
   * - ``slot``, ``symbol``, ``subc``
     - from the tag of the half-1 beat
     - same
     - same
     - same
   * - ``flags[FLAG_MISSING]``
     - 0
     - 0
     - 1
     - 0
   * - ``flags[FLAG_PIVOT]``
     - ``pivot_flag`` of the sideband group word
     - same
     - 0
     - 0
   * - ``flags[FLAG_SAT]``
     - 1 when a layer below the layer count saturated
     - same, at the input of the search
     - 0
     - 0
   * - ``flags[FLAG_LLR]``
     - 0
     - 1
     - 0
     - 0
   * - other flag bits
     - 0
     - 0
     - 0
     - 0
   * - ``ver``
     - version of the loaded weights
     - same
     - 0
     - 0
   * - ``side[k].gain``, ``side[k].nvar``
     - from the sideband for ``k`` below the layer count, else 0
     - 0
     - 0
     - 0

K-best groups
-------------

An occurrence whose weights are used is K-best when its sideband group word has ``det`` set and a
layer count of 1 to ``KL`` (4 at ``CFG_DEFAULT``, 2 at ``CFG_REDUCED``). Every other occurrence is
linear. Both kinds have the same latency, because every scaled beat enters olm_kbest and is also
written into a delay ring, and the output stage takes the LLRs or the linear beat by the detector
that the beat carried from its output stage.

The record of an occurrence is captured into the search queue (``rec_valid``) with its first output
beat, the first half-1 beat with ``pair_ok``, in the cycle in which that beat is presented. The
capture reads the record and layer count of the buffer that the beat selects and the modulation
orders of the beat's tag, which are those of the occurrence's first beat because the slot does
not change within an occurrence. Every output beat of the occurrence carries the queue index to
the search input. The capture is made for every occurrence, also a missing, zero-layer or linear
one, whose search output is then not used.

The delay ring holds 16 beats in ``olm_ram_1r1w``. A beat is written in the cycle in which it
reaches the output stage and read ``KBEST_DEPTH - 1`` cycles later, and output beats are at least
two cycles apart, so a slot is written again only after its beat has left.

Output FIFO
-----------

The FIFO holds 512 beats. It is built from two one-port RAMs of 256 entries (``olm_ram_sp``),
written alternately, because a one-port RAM cannot be written and read in the same cycle. A read
has priority, and a write to the other bank goes ahead in the same cycle. A beat whose bank is
being read is placed in a one-entry register and written in the next cycle, when the read has
moved to the other bank. Output beats are at least two cycles apart, so the register is free
again before the next beat arrives. Read data pass through a three-entry register stage
(``olm_apply_fifo_out``) to the output register, so the FIFO can be drained at one beat per cycle
while beats are written.

A beat is written when fewer than 512 beats are held, counting every beat between the FIFO write
and the output handshake, including the beat offered on ``m_ul_layer``. Otherwise the beat is
dropped and ``evt.fifo_drop`` pulses with its slot, symbol and subcarrier. With ``tready`` held
low, the first 512 beats are therefore kept and the rest are dropped.

Events
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``missing``
     - one pulse at the first beat of a missing-weights occurrence, in cycle 1 of that beat
   * - ``sat_count``
     - number of saturated layers (I or Q, below the layer count) of an output beat, in cycle 38
       of its half-1 beat, also when the beat is dropped, and 0 in every other cycle
   * - ``fifo_drop``, ``drop_slot``, ``drop_symbol``, ``drop_subc``
     - one pulse per dropped beat with its position, in cycle 38 of its half-1 beat

Cycle numbers are those of the pipeline table.

Resets
------

``rst_n`` clears the pipeline, the weight buffer state, the prefetch control, the search and its
record queue (K-best detection document, section Resets), the delay ring's pointers and the FIFO. The
output register of ``m_ul_layer`` (``tvalid`` and its payload) is reset by ``out_rst_n`` only. A
beat that is offered on ``m_ul_layer`` when ``rst_n`` is asserted alone is held until it is
accepted, because AXI4-Stream forbids withdrawing ``tvalid``. No other beat is offered until the
datapath reset ends. Beats in the pipeline or the FIFO are lost without an event.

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
     - a beat presented on ``ul_beat`` in this cycle is accepted and starts a group occurrence,
       which is missing unless its layer count is 0, because no weights are loaded yet

Assertions
----------

The RTL checks in simulation that ``m_ul_layer`` and ``pf_req`` hold valid and payload until ready,
that every half-1 beat with ``pair_ok`` and no other beat reaches the FIFO write exactly 37 cycles
after it was presented (a delay line of input markers, independent of the pipeline's own), that
the search output and the delay ring deliver the same beat, that prefetch rows arrive
contiguously from row 0 with ``last`` on the last row only, that every publication carries a
valid version, that the switch to the next buffer happens only when it is
complete, and that no row is written into a buffer while a beat in the pipeline still has to read
it.

The occurrence tracker checks its contract against its own record of the beat before: a beat
starts an occurrence exactly when it has ``grp_first`` set, follows a reset, or changes slot,
symbol or group, and every later beat of the occurrence gets the outcome and buffer of its first
beat. At the first beat the outcome is zero layers exactly when the layer count is 0, and otherwise
weights used exactly when the unit found them usable. Only a used occurrence takes the next buffer,
the missing event pulses once for each missing occurrence, and the group to prefetch is the next
group of the carrier, or group 0 after the last. The output tag checks in every cycle that it
passes the position through, that the flags are exactly the missing flag of a missing occurrence
or the pivot and saturation flags of a used one, that the version is zero unless the weights are
used, and that the saturation count is the number of saturated lanes of a used beat and 0
otherwise.

The FIFO keeps its own record of occupied RAM addresses, apart from its pointers and counts, and
checks that no beat is written into an occupied address, that none is read from a free one, and
that it never holds more than 512 beats. It checks that input beats are at least two cycles
apart, that a RAM bank is never read and written in the same cycle, and that a deferred beat is
written in the next cycle. It also queues a copy of every written beat, and each
beat accepted on ``m_ul_layer`` must be the oldest copy, with the same payload. A beat held on
the output through a datapath reset is exempt from this check. The read register stage checks its
count against its own record of entries, and that no entry is overwritten or loaded while empty.

Unit testbench
--------------

The testbench in ``dv/tests/ulapply`` runs every case twice, on ``olm_ulapply`` at
``CFG_DEFAULT`` and on a harness that builds it at ``CFG_REDUCED``, with ``OLM_CFG`` naming the
configuration to the reference model. Expected beats come from ``detect`` of the reference model
on the test's own weight rows, which the testbench also checks against a direct evaluation of the
formula above. Every output beat is compared bit for bit. The store is a model that returns the
rows of a request after a random delay, except in ``occurrence_spacing`` and the ``prefetch_``
cases, where it follows the prefetch timing of the weight store document.

.. list-table::
   :header-rows: 1

   * - case
     - checks
   * - ``detection_and_prefetch``
     - weights used, missing and zero layers, a layer count below the full one, a publication while
       a group is awaited, a short symbol, the fixed latency and saturation
   * - ``backpressure_and_drop``
     - random ``tready`` keeps the order, ``tready`` held low keeps ``out_fifo_depth`` beats and
       reports every later one
   * - ``soft_reset_holds_offered_beat``
     - the offered beat is held through a datapath reset, a beat after it
   * - ``random_prefetch_timing``
     - random store delays, stalls, publications, gaps and ``tready``, each beat detected with
       the version it asks for or flagged missing
   * - ``occurrence_spacing``
     - an occurrence after one of the preceding group, with the store at its busiest, detected
       51 cycles after it, and 68 cycles after it when its group was published while that
       occurrence ran (the interface specification gives 72), and with the sideband of its
       buffer still read, detected at 51 cycles, with either outcome one cycle closer
   * - ``prefetch_least_spacing``
     - group 1 after group 0 with the store idle, with the detected beats before still in the
       pipeline and with a prefetch read and a waiting request at group 0's first beat, missing
       when its last row arrives in the cycle of its first beat (19, 19 and 50 cycles after
       group 0, 6, 6 and 11 at ``CFG_REDUCED``) and detected one cycle later, except with beats
       in flight at ``CFG_REDUCED``, where it is detected at 13 and the spacings between are
       logged
   * - ``prefetch_backlog_chain``
     - 24-beat occurrences at one beat per cycle, all detected alone, and after one or two
       one-beat occurrences just before them the count of missing ones that the queued
       prefetches give (3 or 5, 1 at ``CFG_REDUCED``)
   * - ``prefetch_publication_window``
     - at ``CFG_DEFAULT`` a publication of the last group 11 cycles or 1 cycle before its first
       beat makes the next group 0 missing and one in the cycle of that beat does not, with 12
       and 13 cycles before logged, and at ``CFG_REDUCED`` group 0 detected at every offset
   * - ``prefetch_publication_during_previous``
     - a newer version of group 1 published in the cycle after group 0's own request of it is
       accepted, with group 0 starting clear or behind a read and a waiting request, so that
       group 1 is missing 36 or 67 cycles after group 0 (10 or 38 at ``CFG_REDUCED``), detected
       one cycle later, and detected at the specified 38 or 72 (the publication 36 cycles before
       group 1 at this unit's input, 31 at the ports, with group 0 starting clear)
   * - ``resets_in_traffic``
     - system and datapath resets in mid-symbol and a beat in the first cycle after each
   * - ``drain_after_stall``
     - subcarriers back to back while ``tready`` is low for 600 cycles, then no idle output cycle
       while beats wait, the nominal latency again once the backlog has left, and no drop in a
       second stall of 600 cycles
