K-best detection (olm_kbest)
============================

olm_kbest detects the subcarriers of a K-best group by a soft-output K-best tree search over the
group's 1 to 4 layers and forms 8 max-log LLRs per layer. It sits in olm_ulapply after the scale
stage, takes the biased MMSE estimate ``ŝ`` of every subcarrier from the detection array, and
searches it with the factor record of the group, which olm_wform computes from the LDL^H factors
of the group's Gram matrix and its noise variance. The search keeps K = 8 survivors and expands
each into C = 4 children per layer.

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
