K-best detection (olm_kbest)
============================

olm_kbest detects the subcarriers of a K-best group by a soft-output K-best tree search over the
group's 1 to 4 layers and forms 8 max-log LLRs per layer. It sits in olm_ulapply after the scale
stage and takes the biased MMSE estimate ``ŝ`` of every subcarrier from the detection array. The
search uses the group's factor record, which olm_wform computes from the LDL^H factors of the
Gram matrix and the noise variance, and the modulation orders of the group occurrence.

The layers are searched in the order that the record gives, from the root down. The root keeps
every point of a 6 x 6 box of the grid around its centre, the level below gives each root point
its nearest child, and every later level expands each of K = 8 survivors into the C = 4 points of
a 2 x 2 box. K, C and the enumeration are those that a float64 evaluation against exhaustive
max-log ML chose (reference model document, section K-best evaluation).

.. code-block:: text

   record, mods ─ record scaling ─ record queue (16) ────────────────────┐ (queue index)
                                                                         │
   ŝ ─ products ─ root (6 x 6) ─ first level ─ level ─ level ─ LLRs ─ output select ─ beat
        │                                                                   │
        └──── linear beat, delayed by KBEST_DEPTH ──────────────────────────┘

olm_kbest accepts one subcarrier every two cycles at most, has a fixed latency of
``KBEST_DEPTH`` (24) cycles and never stalls. A level with a selection takes five cycles: the
squares of the child distances, their products with the layer's scales, the partial metrics, the
pairwise comparison of all candidates and the selection of the K best. The centre of the next
layer is formed for every candidate before the selection, so that a level does not wait for it.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - size
     - rule
     - ``CFG_DEFAULT``
     - ``CFG_REDUCED``
   * - K-best layers ``KL``
     - min(``kbest_layers``, ``num_layer``)
     - 4
     - 2
   * - survivors K
     - ``kbest_survivors``
     - 8
     - 8
   * - children per survivor C
     - ``kbest_children``
     - 4
     - 4
   * - LLR words
     - ``8 KL``
     - 32
     - 16
   * - output beat
     - ``ul_out_w``
     - 512 bits
     - 256 bits
   * - record queue
     - entries
     - 16
     - 16

The tree has ``KL`` levels. Elaboration stops with ``$error`` when K is not 8, C is not 4 or
``KL`` is not 2 to 4, because the boxes below are built for these values.

Factor record
-------------

The record holds the factors of the group's ``L_g`` layers (1 to 4) in search order. Position
``p`` (0 to ``L_g - 1``) is searched after position ``p + 1``, and position ``L_g - 1`` is the
root. ``order[p]`` names the layer at position ``p``. With the layers permuted into search order,
``A' = P (H^H H + σ² I) P^T = L D L^H`` (``L`` unit lower triangular, ``D`` real), and for every
position ``i`` below ``L_g`` the record holds:

.. list-table::
   :header-rows: 1

   * - field
     - value
     - format
   * - ``dist_scale``
     - ``a_i = (d_i - σ²) / σ²``
     - unsigned 24 bits, 8 fraction bits
   * - ``energy_scale``
     - ``r_i = (d_i - σ²) / d_i``
     - unsigned 24 bits, 24 fraction bits
   * - ``bias``
     - ``b_i = d_i / (d_i - σ²)``, at most 8
     - unsigned 24 bits, 20 fraction bits
   * - ``coupling`` (pair ``p(j, i)``, each ``j`` from ``i + 1`` to ``L_g - 1``)
     - ``m_ji = b_i conj(L_ji)``
     - signed 24-bit I and Q, 16 fraction bits
   * - ``order[p]``
     - layer at position ``p``
     - 2 bits

``σ²`` is the group's ``ul_nvar``, in the units in which the Gram engine added it to the diagonal
of ``A``, and ``d_i`` is pivot ``i`` of ``D``. Each field holds its value times 2 to the power of
its fraction bits, rounded as the weight formation document states, and saturated to the range of
its format: ``dist_scale`` and ``energy_scale`` to ``0xFFFFFF``, each part of ``coupling`` to
[-2^23, 2^23 - 1]. ``bias`` is ``0x800000`` (8) when ``d_i <= 8 σ² / 7``, which includes
``d_i <= σ²``, and a pivot with ``d_i <= σ²`` gives ``dist_scale`` and ``energy_scale`` 0.
``m_ji`` is formed with the saturated ``b_i``, that is ``bias / 2^20``, so that the search's
centre ``c_i = b_i z_i`` uses one value of ``b_i`` throughout. Without a permutation ``order`` is
0, 1, 2, 3.

The record is the packed struct ``olm_cfg#(CFG)::kbest_rec_t``. From the most significant end it
holds ``order`` (``kbest_layers`` entries of 2 bits, position ``p`` at index ``p``), the
couplings (``kbest_rec_coupling_t``, ``im`` above ``re``) and ``kbest_layers`` entries of
``kbest_rec_layer_t`` (position ``i`` at index ``i``, fields ``bias``, ``energy_scale``,
``dist_scale`` from the most significant end). The coupling of positions ``j > i`` is at index
``p(j, i) = i (2 kbest_layers - i - 1) / 2 + j - i - 1``, so at ``CFG_DEFAULT`` the order is
``m_10``, ``m_20``, ``m_30``, ``m_21``, ``m_31``, ``m_32`` from index 0. Entries of positions at
or above ``L_g``, and couplings that name such a position, are not read.

.. list-table::
   :header-rows: 1

   * - configuration
     - record
     - place
   * - ``CFG_DEFAULT`` (4 K-best layers, 6 couplings)
     - 584 bits
     - sideband row (row 16), bits [1671:1088], directly above the group word
   * - ``CFG_REDUCED`` (2 K-best layers, 1 coupling)
     - 196 bits
     - extra row (row 3, ``num_layer + 1``), bits [195:0]

The record goes into the free bits of the sideband row when they hold it, and otherwise into one
more row per uplink weight-store slot, which ``olm_sizes`` adds (``ws_rec_row``, ``ws_rec_lsb``).
The detector of the group is ``det`` of the sideband group word, which the record does not
repeat.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk``, ``rst_n``
     - in
     - logic
     - the clock and the datapath reset of olm_ulapply
   * - ``llr_clip``
     - in
     - ``logic [14:0]``
     - ``ctrl.llr_clip``, the register ``LLR_CLIP``
   * - ``rec_valid``
     - in
     - logic
     - capture of a record, at most every second cycle
   * - ``rec``, ``rec_mods``, ``rec_layers``
     - in
     - ``kbest_rec_t``, ``mods_t``, ``logic [4:0]``
     - the record of the occurrence's weights, the modulation orders of its layers and the layer
       count of its weights
   * - ``rec_index``
     - out
     - ``logic [3:0]``
     - queue entry that a capture in this cycle writes
   * - ``in_valid``
     - in
     - logic
     - a subcarrier at the output of the scale stage, at most every second cycle
   * - ``in_index``
     - in
     - ``logic [3:0]``
     - queue entry of the subcarrier's occurrence
   * - ``in_est``
     - in
     - ``logic [KL-1:0][31:0]``
     - ``ŝ`` of layers 0 to ``KL - 1`` in layer order, 16-bit I in the low half and Q in the
       high half
   * - ``out_valid``, ``out_llr``
     - out
     - logic, ``ul_out_beat_t``
     - the LLRs of the subcarrier, ``KBEST_DEPTH`` cycles after ``in_valid``

``out_llr`` is formed for every subcarrier. olm_ulapply uses it for a subcarrier whose occurrence
has weights of the K-best detector with 1 to ``KL`` layers (uplink detection document, section
K-best groups).

Record queue
------------

Group occurrences overlap in the pipeline, because the weight buffers move on at the first beat
of every occurrence while the last subcarriers of the previous one are still searched. The record,
the modulation orders and the layer count are therefore captured once per occurrence into a
queue of 16 entries, and every subcarrier carries the index of its entry to each level.

The queue is written in a ring from entry 0 after either reset. A capture in cycle ``t`` is
scaled in cycles ``t + 1`` to ``t + 3`` and its entry can be read from cycle ``t + 4``. A
subcarrier reads its entry from its arrival (cycle 0 below) up to cycle 17. A subcarrier must
therefore arrive 4 to 18 cycles after the capture of its occurrence, counted from the capture
that the last subcarrier of the occurrence would have made, because captures and subcarriers are
each at least two cycles apart and the entry is written again 16 captures later. olm_ulapply
captures at the half-1 beat and presents the subcarrier ``STAGE_OUT`` cycles later (12 at
``CFG_DEFAULT``, 10 at ``CFG_REDUCED``).

Constellation grid
------------------

The search works in grid units of each layer's modulation. A point of a square QAM of
``M x M`` points (``M`` 2, 4, 8, 16 for QPSK, 16-, 64- and 256-QAM) has odd integer coordinates
``x`` and ``y`` from ``-(M - 1)`` to ``M - 1`` and the unit-power value ``(x + j y) / κ`` with
``κ = sqrt(N)`` and ``N`` 2, 10, 42 or 170. Its label is that of 3GPP TS 38.211, Section 5.1:
bit 0 is 1 when ``x < 0`` and bit 1 when ``y < 0``. For the further bits of ``x``, let ``u = |x|``
and ``h = M / 2``. Bit 2 is 1 when ``u > h``, and then ``u`` becomes ``|u - h|`` and ``h``
becomes ``h / 2`` for bit 4, and again for bit 6. The bits 3, 5 and 7 follow from ``y`` in the
same way.

The search uses these constants of the modulation order ``mod`` (0 to 3):

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - QPSK
     - 16-QAM
     - 64-QAM
     - 256-QAM
   * - ``KAPPA[mod]``
     - round(2^12 sqrt(N))
     - 5793
     - 12953
     - 26545
     - 53405
   * - ``INV_NORM[mod]``
     - round(2^20 / N)
     - 524288
     - 104858
     - 24966
     - 6168
   * - ``RATIO[mod][0]``
     - round(2^12 sqrt(N / 2))
     - 4096
     - 9159
     - 18770
     - 37763
   * - ``RATIO[mod][1]``
     - round(2^12 sqrt(N / 10))
     - 1832
     - 4096
     - 8394
     - 16888
   * - ``RATIO[mod][2]``
     - round(2^12 sqrt(N / 42))
     - 894
     - 1999
     - 4096
     - 8241
   * - ``RATIO[mod][3]``
     - round(2^12 sqrt(N / 170))
     - 444
     - 993
     - 2036
     - 4096

Search
------

Positions are searched from ``L_g - 1`` down to 0, with ``L_g`` the layer count of the
occurrence's weights (1 to ``KL``). Position ``i`` takes the estimate ``ŝ_i`` of layer
``order[i]`` and the modulation order ``mod_i`` of that layer. With ``e = s - ŝ``, the max-log
metric ``||y - H s||^2 / σ^2`` is, up to a constant, the sum over the positions of

.. code-block:: text

   a_i |s_i - c_i|^2 - r_i |c_i|^2,   c_i = b_i ŝ_i - sum over j > i of m_ji (s_j - ŝ_j)

in unit-power units, which equals ``(d_i / σ^2) |s_i - z_i|^2 - |s_i|^2`` with
``z_i = c_i / b_i`` where ``b_i`` is not saturated. The search evaluates it in grid units, where
it reads ``α_i |x_i - c̃_i|^2 - ρ_i |c̃_i|^2`` with ``c̃_i = κ_i c_i``. All arithmetic below is
on integers, exact unless a floor (``>>``, an arithmetic shift right) or a saturation is named.
``sat_n(v)`` limits ``v`` to [-2^(n-1), 2^(n-1) - 1]. ``x_j``, ``y_j`` are the coordinates of the
point chosen for position ``j`` on the path.

Scaled record
   For every position ``i < L_g``, from the record of the occurrence:

   .. code-block:: text

      B_i   = (bias_i * KAPPA[mod_i]) >> 20                              u20, 12 fraction bits
      α_i   = min((dist_scale_i * INV_NORM[mod_i]) >> 20, 2^20 - 1)       u20, 8 fraction bits
      ρ_i   = (energy_scale_i * INV_NORM[mod_i]) >> 26                   u17, 18 fraction bits
      Q_ji  = (m_ji * RATIO[mod_i][mod_j]) >> 16, I and Q apart           s24, 12 fraction bits

Products of the subcarrier
   ``ŝ_i`` is a 16-bit input (a unit-power symbol at 2^10). For every position below ``L_g``:

   .. code-block:: text

      g_j = (ŝ_j * KAPPA[mod_j]) >> 10                                   grid units, 12 fraction bits
      q_i = sat32((4 B_i ŝ_i + sum over i < j < L_g of Q_ji g_j) >> 12)   grid units, 12 fraction bits

   ``Q_ji g_j`` is the complex product ``(Qr gr - Qi gi) + j (Qr gi + Qi gr)``, and each of the
   I and Q parts of ``q_i`` is summed exactly, then floored and saturated.

Centre
   For a path with the points ``x_j + j y_j`` chosen for the positions above ``i``:

   .. code-block:: text

      c̃_i = sat18(q_i - sum over i < j < L_g of Q_ji (x_j + j y_j))        grid units, 12 fraction bits

   The sum is exact, and I and Q are saturated apart, so ``c̃_i`` lies in [-32, 32) grid units.
   For the root the sum is empty.

Points around a centre
   In each of I and Q, with ``c`` the centre component:

   .. code-block:: text

      below(c)   = 2 ((c - 4096) >> 13) + 1      largest odd coordinate at or below c
      nearest(c) = 2 (c >> 13) + 1               nearest odd coordinate, ties to the upper one
      box(c, w)  = base, base + 2, ... base + 2 (w - 1)
                   with base = below(c) - (w - 2), limited to [-(M - 1), max(M + 1 - 2w, -(M - 1))]

   ``nearest(c)`` is limited to [-(M - 1), M - 1]. A box point above ``M - 1`` is outside the
   constellation, which only happens when ``2w > M``.

Increment
   For a point coordinate ``v`` and centre component ``c`` (I or Q) of position ``i``:

   .. code-block:: text

      D(v) = ((4096 v - c)^2) >> 16                                       u20, 8 fraction bits
      T(v) = (α_i D(v)) >> 10                                             metric LSBs
      E    = (c^2) >> 16                                                  u19, 8 fraction bits
      R    = (ρ_i E) >> 20                                                metric LSBs

   The increment of the point ``(x, y)`` is ``T(x) + T(y) - R_I - R_Q``, with ``R_I`` and ``R_Q``
   from the I and Q parts of the centre. ``E`` is 2^18 at ``c = -2^17``. A metric LSB is 2^-6,
   which is also the LLR unit.

Root, position ``L_g - 1``
   The candidates are the points of ``box(c, 6)`` in I times ``box(c, 6)`` in Q, with index
   ``6 t_Q + t_I`` for the box positions ``t_I``, ``t_Q`` (0 to 5). A candidate is valid when
   both coordinates are inside the constellation, so QPSK has 4 valid candidates, 16-QAM 16 and
   the larger orders 36. ``PM = sat24(T(x) + T(y))``. The term ``R`` of the root is left out,
   because it is the same for every path. With ``L_g`` of 2 or more, every valid root candidate
   goes on to the first level. A one-layer group takes the 8 best by the selection rule below.

First level, position ``L_g - 2``
   When the root is QPSK, its four points in index order (``p`` 0 to 3) each get the points of
   ``box(c, 2)`` in I and in Q, with candidate index ``4 p + 2 t_Q + t_I``. Otherwise each valid
   root candidate ``n`` gets one child, ``nearest(c)`` in I and in Q, with candidate index ``n``.
   The candidates carry ``PM = sat24(PM_p + T(x) + T(y) - R_I - R_Q)`` and the level keeps 8 of
   them (of 16, or of up to 36).

Later levels, positions ``L_g - 3`` to 0
   Each survivor ``p`` (0 to 7) gets the points of ``box(c, 2)`` in I and in Q, with candidate
   index ``4 p + 2 t_Q + t_I`` and ``PM = sat24(PM_p + T(x) + T(y) - R_I - R_Q)``. A child is
   valid when its survivor is. The level keeps 8 of 32.

Selection
   Candidate ``a`` ranks before candidate ``b`` when ``a`` is valid and ``b`` is not, or both have
   the same validity and ``PM_a < PM_b``, or the same validity and partial metric and ``a`` has
   the lower index. Survivor ``k`` (0 to 7) is the candidate with exactly ``k`` candidates ranked
   before it, so survivors are sorted and ties go to the lower index.

Every sum in a partial metric is exact before the saturation, and partial metrics are never
below -2^18, so only the upper limit 2^23 - 1 is reached. A one-layer QPSK group has 4 valid
survivors, and every other search ends with 8. Invalid survivors take no part in the LLRs.

LLRs
----

After position 0, the LLR of bit ``b`` of the layer at position ``i`` is the smallest partial
metric of the valid survivors whose point has bit ``b`` at 1, minus the smallest of those with
bit ``b`` at 0, so a positive LLR favours 0. A bit whose value is the same in every valid survivor
gets ``llr_clip`` with the sign of that value (positive for 0). Every LLR is then limited to
[-``llr_clip``, ``llr_clip``]. ``llr_clip`` is read in cycle 22 of the subcarrier.

The LLR is a 16-bit two's complement word in metric LSBs, so one LSB is 2^-6 in the natural-log
likelihood ratio, and the largest ``LLR_CLIP`` (0x7FFF) is just below 512. Bit ``b`` of layer
``k`` is word ``8 k + b`` of ``out_llr``, in bits ``[16w+15:16w]`` with ``w = 8 k + b``. Words of
bits at or above ``2 (mod + 1)`` of their layer and of layers at or above ``L_g`` are 0.

Pipeline and latency
--------------------

Cycle 0 is the cycle in which ``in_valid`` is high. A cycle in the table is the one in which the
register holding the step's result is first read.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 1
     - queue read, ``B ŝ`` of the root position, ``g_j`` of every position
   * - 2
     - root centre and box, ``Q_ji g_j``
   * - 3 to 5
     - root: distances (3), products with ``α`` and ``q_i`` of the lower positions (4), partial
       metrics, and the centre and nearest point or box of the first level for every root
       point (5)
   * - 6 to 11
     - first level: child and its differences to the centre (6), squares (7), products with
       ``α`` and ``ρ`` (8), partial metrics and the next centre (9), comparison (10), selection
       (11)
   * - 12 to 16
     - second level: distances (12), products (13), partial metrics and the next centre (14),
       comparison (15), selection (16)
   * - 17 to 21
     - third level
   * - 22
     - survivors held for one cycle
   * - 23
     - labels of the survivors, metric distances to survivor 0 limited by ``llr_clip``
   * - 24
     - LLR per bit, placed in its word; ``out_valid``

A level at or above ``L_g`` passes its survivors on unchanged, and a search of fewer than four
levels (``CFG_REDUCED``) waits before the LLR stage, so the latency is the same for every layer
count and configuration. ``KBEST_DEPTH`` is 24, and the uplink latency at ``m_ul_layer`` is
``19 + ceil(log2(ant_per_beat) / 2) + KBEST_DEPTH`` cycles (46 at ``CFG_DEFAULT``), whatever the
detector.

Resets
------

``rst_n`` clears the valid flags of the pipeline and the queue's write pointer. Subcarriers in the
pipeline are lost, and the queue entries are not read before they are written again. The first
capture after the reset ends uses entry 0.

Assertions
----------

The unit checks in simulation that ``in_valid`` and ``rec_valid`` are never high in two
consecutive cycles, that no queue entry is written while a subcarrier in the pipeline still reads
it, that the root box has 4, 16 or 36 valid points, that the first level keeps at least four
valid survivors, that survivors leave every level sorted with the valid ones first, and that
``out_valid`` follows ``in_valid`` by exactly ``KBEST_DEPTH`` cycles. Each selection checks in
every cycle that each survivor ranks before every candidate not selected before it, under the
rule above.

SymbiYosys proves the same property of the selection at 8 candidates, K = 4 and 4-bit metrics
(``formal/kbest/kbest.sby``, unbounded by k-induction at depth 6): every survivor's metric and
validity are those of the candidate it names, no candidate is selected twice, and survivor ``k``
ranks before every candidate that is not survivor 0 to ``k``.
