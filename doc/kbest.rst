K-best detection (olm_kbest)
============================

olm_kbest detects the subcarriers of a K-best group by a soft-output K-best tree search over the
group's 1 to 4 layers and forms 8 max-log LLRs per layer. It sits in olm_ulapply after the scale
stage and takes the biased MMSE estimate ``ŝ`` of every subcarrier from the detection array. The
search uses the group's factor record, which olm_wform computes from the LDL^H factors of the
Gram matrix and the noise variance, and the modulation orders of the group occurrence. It keeps
K = 8 survivors and expands each into C = 4 children per layer.

.. code-block:: text

   record, mods ─ record scaling ─ record queue (16) ──────────────┐ (queue index)
                                                                  │
   ŝ ─ products ─ root (4 x 4 box) ─ level ─ level ─ level ─ LLRs ─ output select ─ beat
        │                                                            │
        └──── linear beat, delayed by KBEST_DEPTH ───────────────────┘

olm_kbest accepts one subcarrier every two cycles at most, has a fixed latency of
``KBEST_DEPTH`` (24) cycles and never stalls. Each level of the tree takes five cycles: the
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

The tree always has ``KL`` levels. Elaboration stops with ``$error`` when K is not 8 or C is not
4, because the child box and the root box below are fixed for these values.

Factor record
-------------

With ``A = H^H H + σ² I = L D L^H`` (``L`` unit lower triangular, ``D`` real) for the group's
``L_g`` layers (1 to 4), the search needs, for each layer ``i`` below ``L_g``:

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
     - ``b_i = d_i / (d_i - σ²)``
     - unsigned 24 bits, 20 fraction bits
   * - ``coupling`` (pair ``p(j, i)``, each ``j`` from ``i + 1`` to ``L_g - 1``)
     - ``m_ji = b_i conj(L_ji)``
     - signed 24-bit I and Q, 16 fraction bits

``σ²`` is the group's ``ul_nvar``, in the units in which the Gram engine added it to the diagonal
of ``A``, and ``d_i`` is pivot ``i`` of ``D``. Each field holds its value times 2 to the power of
its fraction bits, rounded as the weight formation document states, and saturated to the range of
its format: ``dist_scale``, ``energy_scale`` and ``bias`` to ``0xFFFFFF``, each part of
``coupling`` to [-2^23, 2^23 - 1]. A pivot with ``d_i <= σ²`` gives ``dist_scale`` and
``energy_scale`` 0 and ``bias`` ``0xFFFFFF``. ``bias`` saturates at a value just below 16, which
is reached when ``d_i < 16 σ² / 15`` (a nearly rank-deficient group). ``m_ji`` is formed with the
saturated ``b_i``, that is ``bias / 2^20``, so that the search's centre ``c_i = b_i z_i`` uses one
value of ``b_i`` throughout.

The record is the packed struct ``olm_cfg#(CFG)::kbest_rec_t``. It holds ``kbest_layers`` entries
of ``kbest_rec_layer_t`` (layer ``i`` at index ``i``, fields ``bias``, ``energy_scale``,
``dist_scale`` from the most significant end) and ``kbest_layers (kbest_layers - 1) / 2``
couplings of ``kbest_rec_coupling_t`` (``im`` above ``re``). The coupling of layers ``j > i`` is
at index ``p(j, i) = i (2 kbest_layers - i - 1) / 2 + j - i - 1``, so at ``CFG_DEFAULT`` the order
is ``m_10``, ``m_20``, ``m_30``, ``m_21``, ``m_31``, ``m_32`` from index 0. Entries of layers at or
above ``L_g``, and couplings that name such a layer, are not read.

.. list-table::
   :header-rows: 1

   * - configuration
     - record
     - place
   * - ``CFG_DEFAULT`` (4 K-best layers, 6 couplings)
     - 576 bits
     - sideband row (row 16), bits [1663:1088], directly above the group word
   * - ``CFG_REDUCED`` (2 K-best layers, 1 coupling)
     - 192 bits
     - extra row (row 3, ``num_layer + 1``), bits [191:0]

The record goes into the free bits of the sideband row when they hold it, and otherwise into one
more row per uplink weight-store slot, which ``olm_sizes`` adds. The other bits of the row are
zero. The detector of the group is ``det`` of the sideband group word, which the record does not
repeat. olm_ulapply reads the record only from a group that was formed for the K-best detector.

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
     - capture of a record, at the first output beat of a group occurrence
   * - ``rec``, ``rec_mods``, ``rec_layers``
     - in
     - ``kbest_rec_t``, ``mods_t``, ``logic [4:0]``
     - the record of the occurrence's weights, the modulation orders of its first beat and the
       layer count of its weights
   * - ``rec_index``
     - out
     - ``logic [3:0]``
     - queue entry that a capture in this cycle writes
   * - ``in_valid``
     - in
     - logic
     - a subcarrier at the output of the scale stage
   * - ``in_index``
     - in
     - ``logic [3:0]``
     - queue entry of the subcarrier's occurrence
   * - ``in_est``
     - in
     - ``logic [KL-1:0][31:0]``
     - ``ŝ`` of layers 0 to ``KL - 1``, 16-bit I in the low half and Q in the high half
   * - ``out_valid``, ``out_llr``
     - out
     - logic, ``ul_out_beat_t``
     - the LLRs of the subcarrier, ``KBEST_DEPTH`` cycles after ``in_valid``

The output select and the linear delay are in olm_ulapply (uplink detection document, section
K-best groups). ``out_llr`` is formed for every subcarrier and is only used for one whose
occurrence has weights of the K-best detector with 1 to ``KL`` layers.

Record queue
------------

Group occurrences overlap in the pipeline, because the weight buffers move on at the first beat
of every occurrence while the last subcarriers of the previous one are still searched. The record,
the modulation orders and the layer count are therefore captured once per occurrence into a
queue of 16 entries, and every subcarrier carries the index of its entry to each level.

olm_ulapply raises ``rec_valid`` with the first output beat (half 1 with ``pair_ok``) of every
occurrence, in the cycle in which that beat is presented, and takes the index from
``rec_index``. It reads the record and the layer count from the buffer that the beat selects and
the modulation orders from the beat's tag, which carries those of the occurrence's first beat.
Every later subcarrier of the occurrence carries the same index. The capture is made for every
occurrence, whatever its outcome and detector. The queue is written in a ring from entry 0 after
either reset.

A capture in cycle ``t`` is scaled to the modulation orders in cycles ``t + 1`` to ``t + 3``, and
its entry can be read from cycle ``t + 4``. A subcarrier reads its entry from its arrival (cycle 0
below) up to cycle 18. Captures are at least two cycles apart, and an entry is written again 16
captures later, so a subcarrier must arrive 4 to 17 cycles after the capture of its occurrence,
counted from the capture that the subcarrier itself would have made. Within that range 16 entries
hold every occurrence that a subcarrier in the pipeline can belong to, even when every subcarrier
starts an occurrence of its own. olm_ulapply presents a subcarrier ``STAGE_OUT`` cycles after its
capture (12 at ``CFG_DEFAULT``, 10 at ``CFG_REDUCED``).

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

Layers are searched from ``L_g - 1`` down to 0, with ``L_g`` the layer count of the
occurrence's weights (1 to ``KL``). With ``e = s - ŝ`` and ``A = L D L^H``, the max-log metric
``||y - H s||^2 / σ^2`` is, up to a constant, the sum over the layers of

.. code-block:: text

   a_i |s_i - c_i|^2 - r_i |c_i|^2,   c_i = b_i ŝ_i - sum over j > i of m_ji (s_j - ŝ_j)

in unit-power units, which equals ``(d_i / σ^2) |s_i - z_i|^2 - |s_i|^2`` with
``z_i = c_i / b_i``. The search evaluates it in grid units, where it reads
``α_i |x_i - c̃_i|^2 - ρ_i |c̃_i|^2`` with ``c̃_i = κ_i c_i``. All arithmetic below is on
integers, exact unless a floor (``>>``, an arithmetic shift right) or a saturation is named.
``sat_n(v)`` limits ``v`` to [-2^(n-1), 2^(n-1) - 1]. ``mod_i`` is the modulation order of layer
``i`` and ``x_j``, ``y_j`` the coordinates of the point chosen for layer ``j`` on the path.

Scaled record
   For every layer ``i < L_g``, from the record of the occurrence:

   .. code-block:: text

      B_i   = (bias_i * KAPPA[mod_i]) >> 20                              u20, 12 fraction bits
      α_i   = min((dist_scale_i * INV_NORM[mod_i]) >> 12, 2^26 - 1)      u26, 16 fraction bits
      ρ_i   = (energy_scale_i * INV_NORM[mod_i]) >> 26                   u17, 18 fraction bits
      Q_ji  = (m_ji * RATIO[mod_i][mod_j]) >> 16, I and Q apart           s24, 12 fraction bits

Products of the subcarrier
   ``ŝ_i`` is the 16-bit input of layer ``i`` (a unit-power symbol at 2^10). For every layer
   below ``L_g``:

   .. code-block:: text

      g_j = (ŝ_j * KAPPA[mod_j]) >> 10                                   grid units, 12 fraction bits
      q_i = sat32((4 B_i ŝ_i + sum over i < j < L_g of Q_ji g_j) >> 12)   grid units, 12 fraction bits

   ``Q_ji g_j`` is the complex product ``(Qr gr - Qi gi) + j (Qr gi + Qi gr)``, and each of the
   I and Q parts of ``q_i`` is summed exactly, then floored and saturated.

Centre
   For a path with the points ``x_j + j y_j`` chosen for the layers above ``i``:

   .. code-block:: text

      c̃_i = sat18(q_i - sum over i < j < L_g of Q_ji (x_j + j y_j))        grid units, 12 fraction bits

   The sum is exact, and I and Q are saturated apart, so ``c̃_i`` lies in [-32, 32) grid units.
   For the top layer ``L_g - 1`` the sum is empty.

Box
   In each of I and Q, ``lo = 2 ((c - 4096) >> 13) + 1`` is the largest odd grid coordinate at or
   below the centre component ``c``. The children of a survivor are the 2 x 2 box of the points
   ``base`` and ``base + 2`` in I and in Q, with ``base = lo`` limited to
   [-(M - 1), M - 3]. The root takes a 4 x 4 box, ``base + 2t`` for ``t`` from 0 to 3 with
   ``base = lo - 2`` limited to [-(M - 1), max(M - 7, -(M - 1))]. For QPSK, the root's points
   with ``t`` of 2 or 3 lie outside the constellation and are invalid candidates.

Increment
   For a point coordinate ``v`` and centre component ``c`` (I or Q):

   .. code-block:: text

      D(v) = ((4096 v - c)^2) >> 16                                       u20, 8 fraction bits
      T(v) = (α_i D(v)) >> 18                                             metric LSBs
      E    = (c^2) >> 16                                                  u19, 8 fraction bits
      R    = (ρ_i E) >> 20                                                metric LSBs

   The increment of the point ``(x, y)`` is ``T(x) + T(y) - R_I - R_Q``, with ``R_I`` and ``R_Q``
   from the I and Q parts of the centre. ``E`` reaches 2^18 at ``c = -2^17``. A metric LSB is 2^-6 (the LLR unit).

Partial metrics
   A root candidate has ``PM = sat24(T(x) + T(y))``. The term ``R`` of the root is left out, because
   it is the same for every path. A child of survivor ``p`` has
   ``PM = sat24(PM_p + T(x) + T(y) - R_I - R_Q)``, the sum exact before the saturation. Partial
   metrics are never below -2^18, so only the upper limit 2^23 - 1 is ever reached.

Candidate order
   The root candidate ``t_I``, ``t_Q`` (the box positions in I and Q) has index ``4 t_Q + t_I``.
   The child of survivor ``p`` (0 to 7) at box position ``t_I``, ``t_Q`` (0 or 1) has index
   ``4 p + 2 t_Q + t_I``.

Selection
   Candidate ``a`` ranks before candidate ``b`` when ``a`` is valid and ``b`` is not, or both have
   the same validity and ``PM_a < PM_b``, or the same validity and partial metric and ``a`` has
   the lower index. Survivor ``k`` (0 to 7) of a level is the candidate with exactly ``k``
   candidates ranked before it. Survivors are thus sorted, survivor 0 has the smallest partial
   metric, and ties go to the lower index. A child is valid when its survivor is, and every
   candidate of the root box is valid except the outer QPSK points above. The root takes 8 of its
   16 candidates and every later level 8 of its 32.

Groups below ``KL`` layers and small constellations need no further rule. A one-layer group is
the root alone. A QPSK root has four valid candidates, so survivors 4 to 7 are invalid, and the
next level has 16 valid candidates again. Invalid survivors take no part in the LLRs.

LLRs
----

After layer 0, the LLR of bit ``b`` of layer ``i`` is the smallest partial metric of the valid
survivors whose point has bit ``b`` at 1, minus the smallest of those with bit ``b`` at 0, so a
positive LLR favours 0. A bit whose value is the same in every valid survivor gets ``llr_clip``
with the sign of that value (positive for 0). Every LLR is then limited to
[-``llr_clip``, ``llr_clip``]. ``llr_clip`` is read in cycle 22 of the subcarrier, and only
then.

The LLR is a 16-bit two's complement word in metric LSBs, so one LSB is 2^-6 in the natural-log
likelihood ratio, and the largest ``LLR_CLIP`` (0x7FFF) is just below 512. Layer ``i`` bit ``b``
is word ``8 i + b`` of ``out_llr``, in bits ``[16w+15:16w]`` with ``w = 8 i + b``. Words of bits
at or above ``2 (mod_i + 1)`` and of layers at or above ``L_g`` are 0.

Pipeline and latency
--------------------

Cycle 0 is the cycle in which ``in_valid`` is high. The table gives the cycle in which the logic
of each step runs, and its result is registered at the end of that cycle. Level ``l`` (0 for the
root, the layer ``L_g - 1 - l``) runs in cycles ``5l + 2`` to ``5l + 6``.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 0
     - queue read, ``B ŝ`` of every layer, ``g_j`` of every layer
   * - 1
     - root centre and box, ``Q_ji g_j``
   * - 2
     - ``q_i`` of the layers below the root, root distances ``D``
   * - 3 to 6
     - root: products with ``α`` and the centres below for every candidate (3), partial metrics
       and the box of the next layer (4), comparison (5), selection (6)
   * - 7 to 11
     - level 1: distances and ``E`` (7), products with ``α`` and ``ρ`` and the centres below (8),
       partial metrics and the box of the next layer (9), comparison (10), selection (11)
   * - 12 to 16
     - level 2
   * - 17 to 21
     - level 3
   * - 22
     - labels of the survivors, metric differences to survivor 0 limited by ``llr_clip``
   * - 23
     - LLR per bit, placed in its word
   * - 24
     - ``out_valid`` with the LLRs

A level's coefficients are read from the queue in the cycles where they are used, the last ones
(``α`` and ``ρ`` of level 3) in cycle 18.

Levels at or above ``L_g`` pass their survivors on unchanged, and a search of two levels
(``CFG_REDUCED``) holds its survivors for ten cycles before the LLR stage, so the latency is the
same for every layer count and configuration. ``KBEST_DEPTH`` is 24, and the uplink latency at ``m_ul_layer`` is
``19 + ceil(log2(ant_per_beat) / 2) + KBEST_DEPTH`` cycles (46 at ``CFG_DEFAULT``), whatever the
detector.

Resets
------

``rst_n`` clears the valid flags of the pipeline and the queue's write pointer. Subcarriers in the
pipeline are lost, as are the queue entries, which are not read before they are written again.
The first capture after the reset ends uses entry 0.

Assertions
----------

The unit checks in simulation that ``in_valid`` and ``rec_valid`` are never high in two
consecutive cycles, that no queue entry is written while a subcarrier in the pipeline still reads
it, that survivors leave every level sorted by rank with the valid ones first, that survivor 0 of
the last level is valid, and that ``out_valid`` follows ``in_valid`` by exactly ``KBEST_DEPTH``
cycles. The selection checks in every cycle that each of the K survivors ranks before every
candidate not selected, under the rule above, and that no candidate is selected twice.
SymbiYosys proves the same property of the selection at 8 candidates, K = 4 and 4-bit metrics
(``formal/kbest/kbest.sby``, unbounded by k-induction at depth 6): every survivor carries the
metric and validity of the candidate it names, no candidate is selected twice, and survivor ``k``
ranks before every candidate that is not survivor 0 to ``k``.
