Reference model
===============

The reference model is a Python package, ``olm_model`` in ``dv/model``, that computes every
number the weight pipeline and the detection unit produce, bit for bit, from the arithmetic
sections of the unit documents. It works on Python integers and on NumPy ``int64`` arrays where the
values are known to fit, and never on floating point in a bit-accurate step. Beside it sit a
float64 NumPy and SciPy computation of the same MMSE and RZF weights, which serves as the accuracy
reference, and seeded generators of channel-estimate groups and antenna samples. Testbenches take
their expected values from this package.

The package reads its sizes once, at import, from the configuration of ``olm_pkg`` that the
environment variable ``OLM_CFG`` names (``CFG_DEFAULT`` or ``CFG_REDUCED``, ``CFG_DEFAULT`` when it
is not set). The sizes given in this document are those of ``CFG_DEFAULT``.

Modules
-------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``formats``
     - two's complement helpers, round-half-up shift, ``ufloat16_t`` and ``pfloat16_t`` decode and
       encode, packing of 16-bit and 24-bit complex vectors into wide integers
   * - ``structs``
     - the packed structs of ``olm_pkg`` as field lists, with ``pack`` and ``unpack``
   * - ``gram``
     - ``gram(h_re, h_im, layers, reg_val)`` returns the 16 x 16 mantissas of A and ``bexp``
       (Gram engine, Arithmetic)
   * - ``inv``
     - ``invert(a_re, a_im, layers, pivot_thr)`` returns the mantissas of A^-1, the 16 row
       exponents and ``pivot_mask``, and ``recip`` and ``rsqrt`` follow the reciprocal units
       (Inversion unit, Arithmetic and Reciprocal and reciprocal square root).
       ``invert_with_factors`` also returns the pivots and coefficients of the leading block, and
       ``ldl_word`` packs them as ``ainv_ldl`` (Factors of the leading block)
   * - ``wform``
     - ``wform(...)`` returns the 16 x 64 weights, the row exponents, scale, shift, gain and noise
       variance per layer and the 17 weight rows as 2,048-bit integers (Weight formation,
       Arithmetic and Sideband row). With ``det`` and the factors it forms a K-best job, whose
       ``record`` is the ``kbest_rec_t`` word and whose ``store_rows`` are the rows of an uplink
       weight-store slot with the record in place (K-best groups)
   * - ``detect``
     - ``detect(y_re, y_im, rows)`` returns the detected layers and the per-layer saturation of a
       set of subcarriers (Microarchitecture, Weight rows, and Uplink detection, Detection
       arithmetic)
   * - ``kbest``
     - ``detect(est_re, est_im, record, mods, layers, llr_clip)`` returns the LLRs of a set of
       subcarriers of one K-best group occurrence, ``search`` and ``llrs`` its two steps, and
       ``Record``, ``pack_llrs`` and ``pack_estimates`` the record and port layouts (K-best
       detection, Factor record, Constellation grid, Search and LLRs)
   * - ``chain``
     - ``weights_for_group(h_re, h_im, layers, nvar, pivot_thr, pivot_skip, group, det)`` chains
       ``gram``, ``invert`` and ``wform`` and returns every intermediate result, with ``kbest``
       set for a K-best job
   * - ``dl``
     - the downlink weight formation, its chain and the precoding, listed below
   * - ``reference``
     - float64 MMSE weights, unbiasing gains and post-detection noise variance, the RZF precoder
       and the error-vector measure
   * - ``channels``
     - seeded channel classes, 16-bit channel estimates, noise variance codes, antenna samples and
       stream beats
   * - ``accuracy``
     - the accuracy measurement below, also run as ``python -m olm_model.accuracy``
   * - ``kbest_float``
     - the float64 K-best search, exhaustive max-log ML and sliced MMSE of section K-best
       evaluation, with the constellations of TS 38.211
   * - ``kbest_eval``
     - the K-best evaluation, run as ``python -m olm_model.kbest_eval``
   * - ``kbest_accuracy``
     - the accuracy and BER of the bit-exact K-best chain, run as
       ``python -m olm_model.kbest_accuracy``

Struct fields are given in declaration order, so the first field is the most significant. A test
reads ``olm_pkg`` and fails when a field list differs from the package in name or width. Signed
fields (``bexp``, ``rexp``) are returned unsigned by ``unpack`` and read with ``to_signed``.

The downlink model follows the Gram engine and weight formation documents, sections Arithmetic
and Downlink arithmetic, and the precoding formula of the microarchitecture document, section
Downlink path. ``gram(..., direction="dl")`` forms ``S S^H + alpha I`` of the layers x antennas
channel ``S``, whose row ``k`` is given as column ``k`` of ``h_re`` and ``h_im``. The ``pivot_thr``
argument of both chains defaults to the reset value of ``PIVOT.THR``.

.. list-table::
   :header-rows: 1

   * - function (module ``dl``)
     - result
   * - ``dl_weights_for_group(h_re, h_im, layers, dl_reg, dl_power, pivot_thr, pivot_skip, group)``
     - the Gram, inversion and downlink weight results and the 17 stored rows, as
       ``weights_for_group``
   * - ``dl_wform(ainv_re, ainv_im, rexp, h_re, h_im, layers, dl_reg, bexp, dl_power, group,
       pivot_flag, pivot_mask)``
     - ``DlWeights`` with the 16-bit precoder rows, group exponent, the number of components that
       ``sat16`` clamped, ``Pmax``, scale, shift and rows
   * - ``group_exponent(ainv_re, ainv_im, rexp, layers, dl_reg, bexp)``,
       ``column_bound(m_re, m_im, k, rexp, layers, dl_reg, bexp)``
     - ``T`` and ``Y_k`` of the Group exponent rule
   * - ``precode(s_re, s_im, rows)``
     - the 64 antenna samples and their saturation for n x 16 layer symbols
   * - ``power_scale(pmax, dl_power)``
     - scale and shift of the Power scale rule

Port-level model
----------------

``olm_model.top`` holds ``TopModel``, the transaction-level model of ``olm_top`` at its ports that
the top-level testbench replays (verification document, section Transaction-level model). Its
slot and version rules are written from the interface specification, sections Slot boundary and
Downlink versions, and rest on the helpers below.

.. list-table::
   :header-rows: 1

   * - name (module ``top``)
     - result
   * - ``newer(slot, than)``
     - true when ``slot`` is 1 to 32,767 slots ahead of ``than`` modulo 65,536
   * - ``symbol_time(slot, symbol)``
     - ``(14 slot + symbol) mod 917,504``
   * - ``at_or_after(t, u)``
     - true when ``(t - u) mod 917,504`` is below 458,752
   * - ``Allocation``
     - the shadow and the tables of the three newest slots, newest first; ``active`` is the
       newest valid one, ``table(slot)`` the valid one with that slot number
   * - ``TopModel.data_cycle(cycle, ul, dl)``
     - the beats of both data streams in one cycle: the boundary to the newest slot among the
       accepted beats that would cause one, then each beat with the tables after it
   * - ``TopModel.dl_version_states(group)``
     - the (current, pending) pairs that the group can be in, as ``DlVersion`` objects or None
   * - ``TopModel.register_range(name)``
     - the lowest and highest value of a counter that the model can only bound, and of
       ``WLAT_MAX`` and ``WLAT_DL_MAX``
   * - ``TopModel.register_choices(name)``
     - the values that ``PIVOT_INFO`` or ``TIMEOUT_INFO`` can hold
   * - ``TopModel.ce_drop_range(direction, cause)``
     - the lowest and highest ``CE_DROP_CNT`` (direction 0) or ``DL_CE_DROP_CNT`` (direction 1)
       of a cause, the top of ``NO_SLOT`` raised by every group that may have found no H slot
   * - ``TopModel.missing_range(resolved)``
     - the lowest and highest ``MISSING_CNT``, with the outcomes of open occurrences that the
       scoreboard has resolved
   * - ``TopModel.plan_switch_writes(writes)``
     - the run's ``DL_SWITCH`` writes, so that a promotion can take a write that completes up to
       7 cycles after the occurrence's first beat
   * - ``TopModel.status_bits()``
     - ``STATUS`` as far as the model can tell it, and the mask of the bits it cannot
   * - ``Retirement``
     - one retirement or discard, placed between two cycles, with the cycle of the datapath
       reset that ends its epoch

A ``DlVersion`` is one counted SRS group. It keeps its job, whose ``tag`` is the SRS slot and
symbol and whose ``ver`` is the value of ``m_dl_ant_tuser.ver`` (slot above symbol). A downlink
CE group that may have been dropped for ``NO_SLOT`` is counted in one branch and not in the
other, so a group can be in more than one state, and ``DL_PROMOTE_CNT`` and ``DL_CANCEL_CNT``
become ranges. States with the same current and pending version are merged after every count and
promotion, because the model reads a state only through these two versions. A run of SRS groups
that may be dropped then adds one state per possible current version with every group instead of
doubling the list, and ``TopModel(merge_states=False)`` keeps every branch for comparison. Two
SRS groups with the same tag are two versions to the model. Because the bank knows a version by
its tag, an open occurrence may also use an earlier job of the same tag.

Retirements and discards are kept as ``Retirement`` records. The records of a datapath epoch are
fixed when a soft reset ends it, because the jobs in flight are then forgotten, and the records of
the running epoch are formed again at every read. A counter of retirements or discards is the
number of records that fall at or after its last clear and, for a closed epoch, at or before the
reset. ``register`` gives such a counter only when its range holds one value. A CE drop waits
for its report 4 cycles after the group's last beat, and a soft reset before then discards it.

Uplink occurrences
~~~~~~~~~~~~~~~~~~

An uplink occurrence is given ``weights`` when the rule of the interface specification (section
Uplink output) loads its required version. The publication counts at the model's latest bound
for it, so it must fall at least 31 cycles (``PUB_LEAD``) before the first beat, and the
occurrence before it must be of the preceding group. At ``CFG_REDUCED`` that occurrence must
have begun at least 24 cycles earlier (``OCC_SPACING``). At ``CFG_DEFAULT`` the occurrence must
have started clear.

An occurrence is ``missing`` only where the specification makes it so: there is no valid
version (section Weight versions), no accepted CE group gave the required version, that group
had not ended by the first beat, or its publication was discarded at ``HOLD_TIMEOUT``. Every
other occurrence that the rule does not load is ``either``, as the specification's "in any other
case" sentence says. This includes an occurrence after one of another group than the preceding
one (a short symbol, a jump, or a beat of its own group from another slot or symbol with a layer
count of 0), because olm_ulapply can still hold the group's weights in its next buffer. The
design detects such an occurrence when it comes 1 or 2 cycles after a zero-layer beat of its
group, at both configurations (``zero_layer_beat_before_own_group``). An occurrence whose group may have been published with another version by 3 cycles after
its first beat is open as well, however early that publication came. A run of short
occurrences of other groups can keep the old version in the next buffer, because each of them
moves the awaited group on before the rows of the prefetch before it arrive. A commit that the
first beat itself releases does not count when its hold kept the version that the occurrence
needs (``Job.kept``), as for the held group's own occurrence in the DMRS symbol, because the
specification places that publication after the check. Every later commit waits behind it. A
commit whose hold would keep another version still counts when the first beat releases it,
because the weight store holds a commit only while the group's published version is the one
that the data of its DMRS symbol need, so such a commit may never have been held.

Every occurrence records whether it started clear (``Occurrence.clear``). With P the occurrence
before it, it did when P began at least as many cycles earlier as one of these rows gives:

.. list-table::
   :header-rows: 1

   * - constant
     - cycles
     - condition
   * - ``CLEAR_QUIET_SPACING``
     - 51
     - no publication of the group after P's group while P ran
   * - ``CLEAR_SPACING``
     - 24
     - P started clear, and no publication of the group after P's group while P ran
   * - ``CLEAR_PUBLISHED_SPACING``
     - 72
     - one publication of the group after P's group while P ran, at least ``CLEAR_PUB_LEAD``
       (31) cycles before the occurrence's first beat

With one such publication the occurrence also started clear, at any spacing, when P started
clear. Beats reach olm_ulapply 5 cycles (``INGRESS_LATENCY``) after they are accepted at
``s_ul_ant``, and a publication reaches it in its own cycle, so 31 cycles at the ports are 36 at
the unit. A publication in the cycle in which P's request for the next group is accepted, the
cycle after P's first beat reaches the unit, queues a second read that ends 36 cycles after that
beat, so the occurrence's first beat must reach the unit 37 cycles after P's, which is 36 cycles
after the publication. A later publication needs no more than 36 cycles after it, and one no
later than P's first beat at the unit is read by P's own request.

Two publications of that group while P ran leave the occurrence not clear. P ran from its first
beat up to and including the first beat of the occurrence after it. The group after the last
group of N_PRB is group 0. Wherever the rule asks for a clear P, P counts as not clear when its
own group may have been published in the ``CLEAR_OWN_PUB_CYCLES`` (4) cycles after its first
beat, because such a publication reaches olm_ulapply before that beat does and queues a read
ahead of P's request. The first occurrence after either reset started clear when it began at
least ``CLEAR_RESET_SPACING`` (24) cycles after the first cycle out of reset, which is the cycle
that starts at the second rising edge after ``rst_n`` rises, or the 19th cycle after the
completion cycle of the write that starts a soft reset, and group 0, the group prefetched after
a reset, may not have been published from 31 cycles before its first beat to 4 cycles after it.

The model knows a publication only as a window, from the job's last CE beat, or from the cycle
after the releasing beat for a held commit, to its latest publication bound. A window that
overlaps P's run counts as a publication while P ran, two such windows count as two
publications, and only a window's latest bound is compared with the 31 cycles. An occurrence
that may not have started clear is taken as not clear, so the occurrence after it stays
``either`` unless its own spacing suffices. A commit that timed out, or whose release has not
been seen, has published nothing. Because the windows of a job are as wide as the weight
latency, a stream places only the latest bound of a publication. Publications at given cycles,
of the group after P's group, of P's own group just after its first beat and of group 0 around a
reset, are therefore tested on the rule alone (``test_clear_rule_with_publications_while_p_ran``,
``test_clear_rule_with_a_publication_of_p_own_group`` and
``test_clear_rule_after_a_reset_with_a_publication_of_group_0``).

H slots and uplink jobs
~~~~~~~~~~~~~~~~~~~~~~~

The model keeps, for each direction, the CE groups that took an H slot, each with the cycles
between which its slot comes free: the drop report of a dropped group, or the retirement bounds
of its job. A group whose first beat finds eight groups of its own direction holding a slot for
certain is dropped as ``NO_SLOT``. One that finds eight that may still hold one is open, and its
job and every outcome that depends on it are open too. The retirement of a job has the lower
bound of the sequencer document (section Retire time) and, as upper bound, the model's bound on
its publication plus 8 cycles. At one uplink group per 190 cycles this upper bound would leave
open every uplink group after the eighth of a DMRS symbol. The model gives an uplink group a
slot for certain when the uplink CE groups in the 2,064 cycles before its first beat started at
least 190 cycles apart, with any downlink groups between them, and every uplink job that may
still hold a slot publishes within 2,000 cycles of its own last CE beat, so that none was held.
This is wider than the rule of the interface specification (section Channel-estimate groups),
which gives the slot at one CE group per 190 cycles counting both directions. With downlink
groups between the uplink ones the certain slot is therefore an assumption of the testbench,
which the design does not always meet (``test_top_slots``).

Uplink jobs are issued only while fewer than six (``WF_UL_BUFFERS``) uplink jobs are in flight,
and each issued job has a result buffer of its own in olm_wform, so its weights are formed
whatever the commits before it do. An uplink commit publishes no later than the latest of these:

* 2,000 cycles after its CE group's last beat (the specification's weight latency),
* 64 cycles after the previous uplink commit has been published or discarded, the model's own
  bound for a commit of formed weights (19 cycles without interference, two prefetches of 17
  cycles that take the RAM port from it, and the sequencer's hand-over),
* 64 cycles after the release of its own hold, or its latest release (below),
* 2,000 cycles after the latest retirement of the uplink job six places ahead of it in post
  order, when that job may have been delayed by a hold beyond its own latency bound, or when an
  uplink group started less than 190 cycles before another in the 2,064 cycles up to the job's
  own. The job may then have waited posted for the credit, and the model bounds it as if it had
  been posted at that retirement. At one uplink group per 190 cycles without a hold the weight
  latency covers the wait.

Commits that had been issued when a held commit is released therefore publish one after another,
64 cycles apart, and the jobs that were still posted follow within 2,000 cycles of the
retirement that lets them issue. In a burst of more than six uplink groups the same holds for
the groups after the sixth. The interface specification bounds only the released
publication itself (8 cycles after the releasing beat), so both figures behind it are the
model's. The downlink fallback bound takes an uplink job that waited for the credit at any
cycle in which it can be issued, from the earliest retirement of the job six places ahead among
those that certainly took a slot to the latest retirement of the job six places ahead, instead
of at its last CE beat.

Held uplink commits
~~~~~~~~~~~~~~~~~~~

The model follows the hold rule of the interface specification (section Channel-estimate
groups) with the reader position that it keeps from the accepted ``s_ul_ant`` beats since the
last reset: the slot, symbol and group of the last occurrence that began. The position moves only
at the first beat of an occurrence, and the last occurrence counts, not the highest group that the
symbol has reached. A job of group g from DMRS symbol d of slot n is guarded when the data of
symbol d need a version (``Job.kept``) that an accepted job of the group carries
(``Job.guarded``). Any other job is released at its last CE beat, because the version it
replaces is of no use to the reader.

A guarded job is released at its last CE beat when the position is then in a later symbol of
slot n, in a newer slot, or in symbol d of slot n at group g or a higher group. Otherwise it is
released at the first beat of the first occurrence that puts the position there. An occurrence of
a higher group releases it in the same way as one of group g, so a stream that jumps over group
g in symbol d releases the hold at the jump. An occurrence of a lower group releases nothing, and
a stream that has gone back to a lower group of symbol d before the CE group ends leaves the job
held.

The specification takes the position at the time the commit reaches the weight store, which is
bounded only by the weight latency and the commits before it. When the position falls back from
a released job, to a lower group of symbol d or to an earlier symbol, no later than the latest
cycle in which the job's hold can start (``Job.hold_high``), the commit may have been decided on
either side of the fall. The job then keeps its release as the earliest one and takes the next
first beat that puts the position back as its latest release (``Job.release_latest``, never
until that beat). The window of its publication starts at the earliest release, its bound is
taken from the latest one, and its discard at ``HOLD_TIMEOUT`` is certain only when even the
earliest release comes after the last cycle of the time-out. A fall after ``Job.hold_high``
changes nothing.

K-best groups
~~~~~~~~~~~~~

An accepted uplink CE group whose entry has ``det`` at 1 becomes a K-best job when it has at most
4 layers, and the model counts it in ``KBEST_CNT``, or in ``KBEST_LINEAR_CNT`` with
``STATUS.KBEST_LINEAR`` otherwise, with the CE drop reports 4 cycles after its last beat. The job
carries the detector with its weights, so an occurrence is detected by K-best exactly when the
sideband of the version it uses has ``det`` set. Its modulation orders are taken when the
occurrence starts, from the table of its first beat's slot. The expected beat of such an
occurrence holds the tdata word that ``kbest`` gives for the equalized estimates of its first
``kbest_layers`` layers, with flag bit 3 set and zero gains and noise variances. The interface
does not fix the cycle in which ``LLR_CLIP`` is read, so the model forms the word for every value
the register held from the half-1 input to the output, and the scoreboard takes any of them.
Window word 3 is written only by a plan that gives ``det`` or ``mods``, which keeps the
allocation writes, and so the timing, of the linear tests.

Accuracy reference
------------------

For an antennas x layers channel ``H`` and noise variance ``s``, the reference forms
``A = H^H H + s I``, ``W = A^-1 H^H``, ``mu_k = 1 - s [A^-1]_kk``, the unbiasing gain ``1 / mu_k`` and
the post-detection noise variance ``1 / mu_k - 1``. The unbiased estimate of a received vector
``y`` is ``x_k = (W y)_k / mu_k``. The downlink reference is ``P = H^H (H H^H + alpha I)^-1`` for a
layers x antennas ``H``, with an optional real scale that brings the largest antenna row power to
a given limit.

Channel classes
---------------

Every group is drawn from a NumPy generator seeded with the class, the group's seed and a stream
number, so a group is reproduced from ``(class, seed, layers)`` alone. Column ``k`` of ``H`` is
user ``k`` over the 64 antennas.

.. list-table::
   :header-rows: 1

   * - class
     - channel
     - user powers
   * - ``rayleigh``
     - independent CN(0, 1) entries
     - equal
   * - ``los``
     - uniform linear array, half-wavelength spacing, angles uniform in -60 to 60 degrees, random
       phase per user
     - equal
   * - ``rayleigh_spread``, ``los_spread``
     - as above
     - uniform in -20 to 0 dB, with one user at 0 dB and one at -20 dB
   * - ``rank_deficient``
     - Rayleigh, two users with the same column
     - equal
   * - ``colocated``
     - line of sight, two users within 0.2 degrees of each other
     - equal
   * - ``colocated_spread``
     - as ``colocated``
     - as ``los_spread``

The SNR is that of the strongest user per antenna, drawn uniformly from 0 to 30 dB. The group is
then scaled so that the mean received power per antenna, all users and noise together, lies 15 dB
below a full-scale 16-bit complex sample, and the channel is rounded to 16-bit integers (the
channel estimate). The noise variance in units of the H LSB squared is rounded to the nearest
``ufloat16_t`` code, which is the group's ``ul_nvar``. Antenna samples are ``y = H x + n`` with
unit-power QPSK or 16QAM symbols ``x`` and complex Gaussian noise of the unrounded variance,
rounded to 16-bit integers. No estimation error is added to the channel.

Accuracy measure
----------------

A group is measured on 48 subcarriers. The model detects them with the weight rows of
``weights_for_group`` at the reset values of the ``PIVOT`` register (threshold 2^16, no skip). The
reference is the float64 unbiased MMSE estimate computed from the same 16-bit channel estimate,
the decoded ``ul_nvar`` and the same 16-bit antenna samples. For each layer ``k`` below the group's
layer count, the error of the layer is

.. code-block:: text

   e_k = sum over subcarriers of |x_model,k / 2^10 - x_ref,k|^2
         / sum over subcarriers of |x_ref,k|^2

and the group's error vector is the largest ``e_k``, in dB. A group meets the target when this is
at most -40 dB, and a class meets it when at least 99% of its groups do. The reference is not
saturated, so an output that saturates counts as error.

A class holds 320 groups with layer counts 1 to 16 in turn (20 groups each), and 1 and 2 at
``CFG_REDUCED`` (160 groups each). Groups 0 to 15 of every 32 use QPSK and groups 16 to 31 use
16QAM.

The downlink is measured on the same groups, whose channel columns are taken as the rows of the
downlink channel and whose ``ul_nvar`` code serves as ``dl_reg``. The layer symbols are unit-power
QPSK or 16QAM at 2^10, rounded to integers, and ``DL_POWER`` is at its reset value (0x8400). The
reference is ``P = S^H (S S^H + alpha I)^-1`` in float64 from the same 16-bit channel and the
decoded ``alpha``, scaled so that its strongest antenna has the power ``DL_POWER``. The error of
antenna ``a`` is the error vector of ``x_a`` over the subcarriers against the reference, and the
group's error is the largest over the 64 antennas. The uplink target applies.

The weight formation document leaves one point open for the model. It does not say whether
``DL_POWER`` refers to the quantized weights or to the exact precoder. The model follows the code
block, which uses ``Pmax`` of the stored 16-bit weights, and the reference uses its own exact
row powers.

Results
-------

``make accuracy`` runs ``python -m olm_model.accuracy --groups 1000 --check`` and the same with
``--direction dl`` (seed 0), and exits with an error when one of the six target classes misses
99% or a downlink weight is clamped in any class. The target covers ``rayleigh``, ``los``,
``rayleigh_spread``, ``los_spread``, ``colocated`` and ``colocated_spread``. Only
``rank_deficient`` lies outside it, because two users on one channel have no unique MMSE
solution, and the requirement there is the pivot flag. The worst group is given by its seed,
layer count and SNR. No output saturates and no downlink weight is clamped in any class.

.. list-table:: Uplink, 1,000 groups per class
   :header-rows: 1

   * - class
     - groups within -40 dB
     - median
     - 99th percentile
     - worst
     - worst group
     - groups with a pivot flag
   * - ``rayleigh``
     - 100.0%
     - -67.4 dB
     - -66.5 dB
     - -65.9 dB
     - 477, 14 layers, 4.1 dB
     - 0
   * - ``los``
     - 99.8%
     - -67.4 dB
     - -56.6 dB
     - -19.8 dB
     - 206, 15 layers, 24.5 dB
     - 60
   * - ``rayleigh_spread``
     - 100.0%
     - -67.4 dB
     - -66.5 dB
     - -66.0 dB
     - 530, 3 layers, 28.0 dB
     - 0
   * - ``los_spread``
     - 99.8%
     - -67.5 dB
     - -54.6 dB
     - -35.4 dB
     - 671, 16 layers, 29.4 dB
     - 37
   * - ``colocated``
     - 99.3%
     - -67.3 dB
     - -42.8 dB
     - -29.4 dB
     - 93, 14 layers, 27.0 dB
     - 468
   * - ``colocated_spread``
     - 100.0%
     - -67.4 dB
     - -49.3 dB
     - -40.5 dB
     - 907, 12 layers, 24.6 dB
     - 196
   * - ``rank_deficient``
     - 96.0%
     - -67.1 dB
     - -34.6 dB
     - -29.6 dB
     - 684, 13 layers, 28.6 dB
     - 740

The median of about -67 dB is the rounding of the outputs to 2^-10 of the unit amplitude.

.. list-table:: Downlink, 1,000 groups per class
   :header-rows: 1

   * - class
     - groups within -40 dB
     - median
     - 99th percentile
     - worst
     - worst group
   * - ``rayleigh``
     - 99.9%
     - -70.1 dB
     - -49.0 dB
     - -39.7 dB
     - 528, 1 layer, 18.2 dB
   * - ``los``
     - 100.0%
     - -70.4 dB
     - -47.5 dB
     - -40.1 dB
     - 206, 15 layers, 24.5 dB
   * - ``rayleigh_spread``
     - 99.8%
     - -63.5 dB
     - -47.5 dB
     - -38.6 dB
     - 288, 1 layer, 3.0 dB
   * - ``los_spread``
     - 100.0%
     - -67.2 dB
     - -52.7 dB
     - -47.7 dB
     - 799, 16 layers, 27.9 dB
   * - ``colocated``
     - 99.7%
     - -56.9 dB
     - -42.5 dB
     - -37.8 dB
     - 34, 3 layers, 29.4 dB
   * - ``colocated_spread``
     - 99.9%
     - -63.3 dB
     - -43.6 dB
     - -39.2 dB
     - 193, 2 layers, 25.1 dB
   * - ``rank_deficient``
     - 94.0%
     - -59.0 dB
     - -28.5 dB
     - 0.0 dB
     - 993, 2 layers, 22.8 dB

``make accuracy`` also runs 10,000 uplink groups of the two classes with the least margin,
``python -m olm_model.accuracy --groups 10000 --kinds los_spread colocated_spread``. It reports
the rate and sets no target of its own.

.. list-table:: Uplink, 10,000 groups per class
   :header-rows: 1

   * - class
     - groups within -40 dB
     - groups above -40 dB
     - 99th percentile
     - worst
     - worst group
   * - ``los_spread``
     - 99.97%
     - 3
     - -59.2 dB
     - -35.4 dB
     - 671, 16 layers, 29.4 dB
   * - ``colocated_spread``
     - 99.92%
     - 8
     - -48.3 dB
     - -28.3 dB
     - 5451, 12 layers, 29.6 dB

``python -m pytest dv/tests/model/test_accuracy.py`` runs the first 320 groups of each of the six
target classes in both directions with seed 0 and fails when a class has more than three groups
above -40 dB or a clamped downlink weight (about 60 s on four cores). ``colocated`` on the uplink
is the closest, with three such groups.

The requirement's figure is the one measured at ``CFG_DEFAULT``. At ``CFG_REDUCED`` the same test
holds the groups of 8 antennas and 1 or 2 layers to the same bound, as a check of the model. The
requirement states the bound on a group's outputs without reference to the number of antennas or
layers, and ``CFG_REDUCED`` keeps the sample, accumulator and mantissa widths, so the bound
carries over. Every group of the six classes
is within -40 dB there in both directions, with no saturated output and no clamped weight. The
worst uplink group is ``colocated`` 157 (2 layers, 28.7 dB) at -55.7 dB, and the worst downlink
group is ``rayleigh_spread`` 274 (1 layer, 28.9 dB) at -44.6 dB.

Downlink group exponent
~~~~~~~~~~~~~~~~~~~~~~~

The downlink errors come from the group exponent, which sets how many bits the 16-bit weights
keep, and from the rounding of weak antenna outputs to integers (section Error budget). The
column power bound of the weight formation document is loose by about ``|h|^2 / alpha`` when two
users are nearly dependent, and its margin of ``2^-7 [A^-1]_kk`` covers the error of the stored
inverse. The largest weight of a Rayleigh group still lies two to four bits below 2^15, because a
column's power is spread over the 64 antennas, and the weakest antenna of a single-user group
shows this first (``rayleigh`` 528 and ``rayleigh_spread`` 288).

In ``rank_deficient`` group 993 the two users share one channel. The precoder's column power is
``2^-14.6 [A^-1]_kk``, because ``S^H`` removes the inverse along the common direction of the two
users. ``e_k`` formed from the stored rows is ``-2^-9.3 [A^-1]_kk``, so the bound is the margin
alone, and the largest weight is 462. Antenna 12 lies in a fade whose largest precoder component
is 2^-10.9 of the largest one, and all its weights round to zero, which gives 0.0 dB. Two changes
of the bound were tried on this group in the model. A margin of 2^-8 or 2^-9 still gives 0.0 dB,
because the error of ``e_k`` is larger than the margin. With a float64 inverse and the specified
margin (the budget's weights stage alone) the group also gives 0.0 dB, so wider rows into the
bound cannot help either. The weights need an exponent taken from the formed precoder sums, which
olm_wform cannot know before it rounds the first row. The README lists the group as a known
issue.

Error budget
------------

``python -m olm_model.accuracy --budget CLASS:INDEX ...`` (add ``--direction dl`` for the
downlink) runs single groups through a float64 copy of the weight path. The copy performs the
same operations in the same order as the bit-accurate model, and each rounding stage can be
switched on or off:

.. list-table::
   :header-rows: 1

   * - stage
     - rounding
   * - gram
     - the Gram mantissas under the block exponent (``--gram-width``, 32 bits) and olm_inv's
       conversion of each entry to 24 bits
   * - pivot
     - the 24-bit pivot and its reciprocal from the seed table and two Newton-Raphson steps
   * - elimination
     - every product and sum of the elimination, 24-bit mantissas
   * - substitution
     - every product and sum of ``X^H D^-1 X``, 24-bit mantissas
   * - rows
     - the stored rows of ``A^-1`` under the row exponent (``--row-width``, 32 bits, and 24 bits
       on the downlink)
   * - weights
     - the 16-bit weights under the row exponent (uplink) or the group exponent (downlink)
   * - output
     - the 16-bit gain or power scale and the rounding of the outputs

For each group the tool prints the bit-accurate error, the copy's error with every stage on
(all), the error with one stage on alone, and the error with every stage on but one. At the
specified widths the copy with every stage on gives the bit-accurate error within 0.1 dB on
every group below.

With the widths specified before (24-bit Gram mantissas and 24-bit rows), run with
``--gram-width 24 --row-width 24``, the worst groups of the four line-of-sight classes were as
follows. The model column is the bit-accurate error of the model at those widths, and the copy
differs from it by up to 5 dB in two groups.

.. list-table:: Uplink, 24-bit Gram and rows
   :header-rows: 1

   * - group
     - layers
     - gram
     - pivot
     - elimination
     - substitution
     - rows
     - weights
     - output
     - all
     - model
   * - ``los`` 206
     - 15
     - -43.2
     - -72.1
     - -27.2
     - -46.4
     - -45.2
     - -69.7
     - -67.6
     - -27.9
     - -22.9
   * - ``los_spread`` 94
     - 15
     - -19.2
     - -82.6
     - -49.0
     - -43.9
     - -29.8
     - -73.7
     - -67.1
     - -17.9
     - -20.1
   * - ``los_spread`` 671
     - 16
     - -22.0
     - -51.7
     - -39.9
     - -45.2
     - -33.3
     - -73.9
     - -67.3
     - -21.7
     - -22.3
   * - ``colocated`` 108
     - 13
     - -35.0
     - -51.3
     - -41.4
     - -46.0
     - -35.6
     - -63.3
     - -67.3
     - -28.6
     - -28.6
   * - ``colocated`` 654
     - 15
     - -33.4
     - -61.1
     - -30.3
     - -40.9
     - -34.1
     - -56.3
     - -67.3
     - -31.3
     - -31.3
   * - ``colocated_spread`` 729
     - 10
     - -13.2
     - -64.9
     - -49.9
     - -52.0
     - -37.2
     - -67.8
     - -67.7
     - -13.0
     - -13.0
   * - ``colocated_spread`` 687
     - 16
     - -22.0
     - -83.1
     - -50.6
     - -59.3
     - -35.9
     - -58.6
     - -67.2
     - -21.7
     - -21.7

Two stages dominated wherever users differ in power. The Gram mantissas kept 24 bits under one
block exponent, so the entries of a user 20 dB below the strongest kept about 17 significant
bits, and the inverse of a nearly singular pair magnified that. The stored rows of ``A^-1``
shared one exponent per row, so the entries for strong users, which are small in the row of a
weak user but meet large channel samples in ``W = A^-1 H^H``, lost bits in the same way. The
pivots, the reciprocals, the 16-bit weights and the output rounding stayed 10 dB or more below
the target in every group. The elimination alone limited ``los`` 206, and its 24-bit mantissas
are set by the requirements.

Both interfaces are now eight bits wider. olm_gram rounds to 32-bit mantissas of
``2^(bexp - 8)``, so that olm_inv converts every entry to 24 bits relative to its own magnitude,
and olm_inv stores its rows with 32-bit mantissas of ``2^(E - 8)``, so that olm_wform sees every
element within eight bits of the row's largest one at full 24-bit precision. The accumulators,
the block exponent, the 24-bit inversion with its seed table and two Newton-Raphson steps are
unchanged. The downlink rounds the rows back to 24 bits, because its errors come from the
group exponent. Measured on the same 1,000 uplink groups, the Gram width alone raised
``los_spread`` from 99.0% to 99.5%, ``colocated`` from 98.8% to 99.2% and ``colocated_spread``
from 96.5% to 99.0%, and the wider rows gave the figures of the Results section. A power-of-two
diagonal scaling of ``A`` before the factorization was not pursued, because every value inside
olm_inv already carries its own exponent, so a scaling by powers of two changes no rounding there.
It would not reach the Gram rounding or the row exponent.

With the widths now specified, the worst groups are:

.. list-table:: Uplink, 32-bit Gram and rows
   :header-rows: 1

   * - group
     - layers
     - gram
     - pivot
     - elimination
     - substitution
     - rows
     - weights
     - output
     - all
   * - ``los`` 206
     - 15
     - -52.8
     - -72.1
     - -27.2
     - -46.4
     - -89.6
     - -69.7
     - -67.6
     - -19.8
   * - ``los_spread`` 671
     - 16
     - -47.6
     - -51.7
     - -39.9
     - -45.2
     - -79.7
     - -73.9
     - -67.3
     - -35.4
   * - ``colocated`` 93
     - 14
     - -49.2
     - -52.5
     - -34.0
     - -41.8
     - -89.0
     - -65.1
     - -67.4
     - -29.4
   * - ``colocated`` 654
     - 15
     - -47.6
     - -61.1
     - -30.3
     - -40.9
     - -81.5
     - -56.3
     - -67.3
     - -33.6
   * - ``colocated_spread`` 907
     - 12
     - -55.8
     - -73.7
     - -43.2
     - -59.6
     - -96.5
     - -70.4
     - -67.3
     - -40.5
   * - ``rank_deficient`` 684
     - 13
     - -48.3
     - -50.2
     - -47.2
     - -31.4
     - -86.8
     - -92.7
     - -67.2
     - -29.6

Every group above -40 dB in the four line-of-sight classes is now limited by the elimination,
with the substitution next, that is by the 24-bit mantissas of the inversion. Rounding errors of
the elimination add up in the small pivot of a close pair, and in ``los`` 206 the stages combine
to more than each one alone. The Rayleigh classes stay at the
output rounding (-66 dB).

.. list-table:: Downlink
   :header-rows: 1

   * - group
     - layers
     - gram
     - pivot
     - elimination
     - substitution
     - rows
     - weights
     - output
     - all
   * - ``rank_deficient`` 993
     - 2
     - -229.6
     - -63.6
     - -76.7
     - -230.7
     - -230.7
     - 0.0
     - -33.1
     - 0.0
   * - ``colocated`` 34
     - 3
     - -67.2
     - -74.2
     - -72.7
     - -65.8
     - -64.5
     - -38.3
     - -45.4
     - -37.8
   * - ``rayleigh`` 528
     - 1
     - -310.6
     - -313.5
     - exact
     - -309.4
     - -309.4
     - -41.2
     - -46.5
     - -39.7

On the downlink every group above -40 dB is limited by the weights under the group exponent and
by the integer rounding of weak antennas, and the inversion stays 25 dB or more below them.

K-best evaluation
-----------------

``kbest_float`` is a float64 K-best detector written apart from the bit-accurate model, with an
exhaustive max-log ML detector and sliced linear MMSE beside it. ``kbest_eval`` compares them on
the channel classes above, and its figures set the search of olm_kbest. The evaluation works on
the float64 channel of each group and its unrounded noise variance, and the antenna samples are
not rounded.

Constellation and metric
~~~~~~~~~~~~~~~~~~~~~~~~

The constellations are the unit-power QPSK, 16-, 64- and 256-QAM of 3GPP TS 38.211, NR; Physical
channels and modulation, Section 5.1, formed from the modulation formulas of that section. The
even bits of a symbol set the real part and the odd bits the imaginary part. A point is held in
grid units, odd integers from ``-(M - 1)`` to ``M - 1`` per dimension for ``M x M`` points, and
its unit-power value is the grid value over ``sqrt(2 (M^2 - 1) / 3)``.

For the group's ``L`` layers (1 to 4), ``A = H^H H + σ² I = L D L^H`` with ``L`` unit lower
triangular, and ``ŝ = A^-1 H^H y`` is the biased MMSE estimate. A path ``s`` has the metric

.. code-block:: text

   sum over i of [ (d_i / σ²) |s_i - z_i|² - |s_i|² ]
   z_i = ŝ_i - sum over j > i of conj(L_ji) (s_j - ŝ_j)

which is ``||y - H s||² / σ²`` up to a constant. The increment of layer ``i`` is smallest at
``c_i = b_i z_i`` with ``b_i = d_i / (d_i - σ²)``. ``b_i`` is limited to 8, which it reaches when
``d_i / σ² <= 8 / 7``, and each part of ``c_i`` is clamped to the constellation's square. The
centre only selects the points to try. Every candidate is ranked by its exact increment, and its
partial metric is its parent's plus that increment.

Search
~~~~~~

The layers are permuted before the factorization. Of all pairs of layers, the pair with the
largest ``|A_ij|² / (A_ii A_jj)`` takes the search positions ``L - 1`` (the root) and ``L - 2``,
with the larger ``A_ii`` at the root. The other layers take the positions below in order of
``A_ii``, the largest next to the pair. With two layers the larger ``A_ii`` is at the root. Equal
diagonals put the lower layer index further from the root, and equal pair ratios go to the
first pair in the order (0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3). The LLRs are returned in
the group's layer order.

The search runs from position ``L - 1`` down to 0 and keeps K = 8 survivors.

.. list-table::
   :header-rows: 1

   * - position
     - candidates
     - kept
   * - ``L - 1`` (root)
     - the 6 x 6 box around ``c``: every point of QPSK and 16-QAM, 36 points of 64- and 256-QAM
     - every candidate when ``L`` is 2 or more, the K best in a one-layer group
   * - ``L - 2``
     - one child per root point, the grid point nearest to its ``c``, or the 2 x 2 box when the
       root has QPSK
     - the K best
   * - ``L - 3`` to 0
     - the 2 x 2 box around each survivor's ``c`` (C = 4)
     - the K best of K x C

A box of width ``w`` takes, in each of I and Q, the grid level at or below the centre, the level
above it and ``w / 2 - 1`` more levels on each side, and is shifted inside the grid at its edge.
Candidates are numbered with the parent's rank as the major index and the box slot as the minor
one, where slot ``w q + i`` holds the ``i``-th level in I and the ``q``-th level in Q, both
counted from the lowest. Of two candidates with equal partial metrics the lower number ranks
first.

After position 0, the LLR of a bit is the smallest metric of the survivors with the bit at 1
minus the smallest with it at 0, so a positive LLR favours 0. A bit whose survivors all agree
gets the clip with the sign of their value, and every LLR is limited to the clip (32 in natural
log units in this evaluation).

Exhaustive ML enumerates every point of layers 1 to ``L - 1`` and solves layer 0 per dimension
in closed form, which gives the minimum over all points for each bit value. It evaluates
``||y - H s||² / σ²`` from ``H^H H`` and ``H^H y`` and so does not share the factorization. It is
limited to 2^18 points of the enumerated layers, which excludes four layers of 256-QAM. Linear
MMSE slices ``ŝ_k / mu_k`` (section Accuracy reference) per dimension.

Measurement
~~~~~~~~~~~

Each group's bits and noise come from its own generator, stream 1000 (section Channel classes),
and all detectors see the same samples. For each of 4 x QPSK, 4 x 16-QAM and 2 x 64-QAM and each
class, the SNR at which ML reaches a BER of 1% is found on 30 groups of 25 subcarriers, in 4 dB
steps from -24 dB, three bisections of the last step and an interpolation of the log BER. The
detectors are then compared at that SNR on 200 other groups of 32 subcarriers, so the ML BER
of these groups lies near 1% rather than at it. Against MMSE,
each class and modulation has 300 groups of 32 subcarriers with layer counts 1 to 4 in turn and
the SNR of the class, 0 to 30 dB.

Each configuration below changes one thing from the plan (K = 8, 2 x 2 box at every level
below a 4 x 4 root that keeps 8, index order) or from the chosen search. 3 x 3/4 takes the four
best points of a 3 x 3 box around ``c`` and 3 x 3/9 the whole box. The figures come from
``make kbest-eval``, which runs ``python -m olm_model.kbest_eval`` and prints every
configuration.

.. list-table:: BER over ML BER at the SNR where ML reaches 1%
   :header-rows: 1

   * - case
     - class
     - SNR (dB)
     - ML BER
     - MMSE
     - plan
     - plan, K = 16
     - plan, 3 x 3/9
     - plan, A_ii order
     - plan, pair order
     - chosen
     - chosen, K = 4
     - chosen, 4 x 4 root
     - chosen, A_ii order
   * - 4 x QPSK
     - ``rayleigh``
     - -10.6
     - 0.96%
     - 1.12
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 4 x QPSK
     - ``los``
     - -10.5
     - 1.24%
     - 1.18
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 4 x QPSK
     - ``rayleigh_spread``
     - 7.3
     - 0.98%
     - 1.09
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 4 x QPSK
     - ``los_spread``
     - 7.3
     - 0.98%
     - 1.46
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 4 x QPSK
     - ``colocated``
     - 2.4
     - 0.66%
     - 8.76
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.03
     - 1.00
     - 1.00
   * - 4 x QPSK
     - ``colocated_spread``
     - 7.7
     - 1.43%
     - 6.56
     - 1.01
     - 1.00
     - 1.01
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 4 x 16-QAM
     - ``rayleigh``
     - -3.9
     - 0.98%
     - 1.10
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.01
     - 1.01
     - 1.01
     - 1.02
   * - 4 x 16-QAM
     - ``los``
     - -3.2
     - 1.01%
     - 1.21
     - 1.01
     - 1.01
     - 1.01
     - 1.03
     - 1.01
     - 1.00
     - 1.00
     - 1.00
     - 1.05
   * - 4 x 16-QAM
     - ``rayleigh_spread``
     - 13.2
     - 1.27%
     - 1.06
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 4 x 16-QAM
     - ``los_spread``
     - 13.2
     - 1.26%
     - 1.37
     - 1.03
     - 1.03
     - 1.01
     - 1.00
     - 1.00
     - 1.01
     - 1.01
     - 1.01
     - 1.02
   * - 4 x 16-QAM
     - ``colocated``
     - 9.9
     - 0.86%
     - 8.46
     - 2.56
     - 2.53
     - 1.44
     - 2.31
     - 1.37
     - 1.01
     - 1.09
     - 1.01
     - 3.86
   * - 4 x 16-QAM
     - ``colocated_spread``
     - 19.9
     - 0.84%
     - 9.55
     - 2.70
     - 2.71
     - 2.02
     - 1.30
     - 1.04
     - 1.09
     - 1.09
     - 1.09
     - 2.08
   * - 2 x 64-QAM
     - ``rayleigh``
     - 1.8
     - 1.01%
     - 1.02
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 2 x 64-QAM
     - ``los``
     - 1.8
     - 1.36%
     - 1.06
     - 1.03
     - 1.03
     - 1.03
     - 1.02
     - 1.02
     - 1.00
     - 1.00
     - 1.01
     - 1.00
   * - 2 x 64-QAM
     - ``rayleigh_spread``
     - 20.6
     - 1.04%
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 2 x 64-QAM
     - ``los_spread``
     - 20.5
     - 0.93%
     - 1.06
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
   * - 2 x 64-QAM
     - ``colocated``
     - 18.1
     - 1.55%
     - 7.44
     - 3.09
     - 3.09
     - 3.09
     - 3.09
     - 3.09
     - 1.17
     - 1.17
     - 2.09
     - 1.17
   * - 2 x 64-QAM
     - ``colocated_spread``
     - 20.4
     - 1.08%
     - 18.95
     - 6.27
     - 6.27
     - 6.27
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00
     - 1.00

.. list-table:: BER over MMSE BER, SNR 0 to 30 dB, 1 to 4 layers
   :header-rows: 1

   * - class
     - modulation
     - MMSE BER
     - plan
     - chosen
     - chosen around ``z``
   * - ``rayleigh``
     - QPSK
     - 0.00e+00
     - 0.00
     - 0.00
     - 0.00
   * - ``rayleigh``
     - 16-QAM
     - 0.00e+00
     - 0.00
     - 0.00
     - 0.00
   * - ``rayleigh``
     - 64-QAM
     - 1.77e-03
     - 1.00
     - 1.00
     - 0.99
   * - ``rayleigh``
     - 256-QAM
     - 1.38e-02
     - 1.00
     - 1.00
     - 1.00
   * - ``los``
     - QPSK
     - 3.13e-04
     - 0.00
     - 0.00
     - 0.00
   * - ``los``
     - 16-QAM
     - 1.18e-03
     - 0.91
     - 0.50
     - 0.50
   * - ``los``
     - 64-QAM
     - 3.67e-03
     - 0.84
     - 0.76
     - 0.77
   * - ``los``
     - 256-QAM
     - 1.40e-02
     - 0.98
     - 0.96
     - 0.98
   * - ``rayleigh_spread``
     - QPSK
     - 8.83e-03
     - 0.97
     - 0.97
     - 0.97
   * - ``rayleigh_spread``
     - 16-QAM
     - 2.72e-02
     - 0.99
     - 0.99
     - 1.03
   * - ``rayleigh_spread``
     - 64-QAM
     - 5.29e-02
     - 0.99
     - 0.99
     - 1.02
   * - ``rayleigh_spread``
     - 256-QAM
     - 8.53e-02
     - 1.00
     - 1.00
     - 1.00
   * - ``los_spread``
     - QPSK
     - 1.28e-02
     - 0.93
     - 0.93
     - 0.93
   * - ``los_spread``
     - 16-QAM
     - 3.22e-02
     - 0.96
     - 0.96
     - 1.01
   * - ``los_spread``
     - 64-QAM
     - 5.75e-02
     - 0.98
     - 0.98
     - 1.00
   * - ``los_spread``
     - 256-QAM
     - 8.82e-02
     - 0.98
     - 0.98
     - 1.00
   * - ``colocated``
     - QPSK
     - 2.53e-02
     - 0.05
     - 0.05
     - 0.05
   * - ``colocated``
     - 16-QAM
     - 6.12e-02
     - 0.30
     - 0.19
     - 0.19
   * - ``colocated``
     - 64-QAM
     - 9.83e-02
     - 0.69
     - 0.56
     - 0.57
   * - ``colocated``
     - 256-QAM
     - 1.33e-01
     - 0.88
     - 0.81
     - 0.81
   * - ``colocated_spread``
     - QPSK
     - 8.26e-02
     - 0.14
     - 0.13
     - 0.13
   * - ``colocated_spread``
     - 16-QAM
     - 1.17e-01
     - 0.45
     - 0.34
     - 0.36
   * - ``colocated_spread``
     - 64-QAM
     - 1.49e-01
     - 0.73
     - 0.57
     - 0.58
   * - ``colocated_spread``
     - 256-QAM
     - 1.87e-01
     - 0.92
     - 0.86
     - 0.85

The plan's search loses to ML wherever two users are nearly colocated. The first layer of a
close pair that the tree reaches has almost no SINR of its own, so its ``c`` is far from the
sent point, and neither more survivors nor a wider child box recovers it. Putting the pair at
the top of the tree fixes the four-layer case, because the root box holds every 16-QAM point.
Two layers of 64-QAM also need a wider root, and a whole 6 x 6 box with one child per root
point is the smallest that meets the target (1.17, against 2.09 with a 4 x 4 box and 1.00 with
the whole 8 x 8 constellation). Ordering by the diagonal of ``A`` alone helps the 20 dB classes
but not users of equal power (3.86 on 4 x 16-QAM ``colocated``). Enumerating around ``z``
instead of ``c`` exceeds MMSE on ``rayleigh_spread`` with 16- and 64-QAM, which is the loss of
weak outer points that the bias factor avoids. The limit of ``b_i`` at 4, at 8 or none gives the
same BER to two decimals.

K = 4 meets the BER targets with the chosen boxes as well. The LLRs are not a target of the
evaluation, but they are what the demapper receives, and with K = 4 more bits are left without
a counter-hypothesis. The error of the LLRs against the ML LLRs, both clipped at 32, is given
below for the same points. K = 8 is kept for this reason.

.. list-table:: LLR error against ML (dB)
   :header-rows: 1

   * - case
     - class
     - plan
     - chosen
     - chosen, K = 4
     - chosen, K = 16
   * - 4 x QPSK
     - ``rayleigh``
     - -2.3
     - -2.3
     - 1.9
     - -9.6
   * - 4 x QPSK
     - ``los``
     - -2.3
     - -2.3
     - 1.9
     - -9.9
   * - 4 x QPSK
     - ``rayleigh_spread``
     - -19.6
     - -19.6
     - -11.8
     - -29.6
   * - 4 x QPSK
     - ``los_spread``
     - -21.4
     - -21.4
     - -13.0
     - -32.5
   * - 4 x QPSK
     - ``colocated``
     - -39.9
     - -40.0
     - -30.7
     - -286.8
   * - 4 x QPSK
     - ``colocated_spread``
     - -16.7
     - -23.3
     - -13.7
     - -34.7
   * - 4 x 16-QAM
     - ``rayleigh``
     - -3.4
     - -2.8
     - -1.3
     - -3.9
   * - 4 x 16-QAM
     - ``los``
     - -4.9
     - -4.4
     - -2.5
     - -5.4
   * - 4 x 16-QAM
     - ``rayleigh_spread``
     - -10.3
     - -7.5
     - -7.0
     - -7.6
   * - 4 x 16-QAM
     - ``los_spread``
     - -10.5
     - -7.6
     - -7.2
     - -7.7
   * - 4 x 16-QAM
     - ``colocated``
     - -11.6
     - -25.0
     - -17.6
     - -26.1
   * - 4 x 16-QAM
     - ``colocated_spread``
     - -12.1
     - -19.8
     - -18.2
     - -19.9
   * - 2 x 64-QAM
     - ``rayleigh``
     - -7.6
     - -4.7
     - -3.9
     - -4.7
   * - 2 x 64-QAM
     - ``los``
     - -7.6
     - -4.8
     - -3.9
     - -4.8
   * - 2 x 64-QAM
     - ``rayleigh_spread``
     - -12.5
     - -5.6
     - -5.6
     - -5.6
   * - 2 x 64-QAM
     - ``los_spread``
     - -13.0
     - -5.6
     - -5.6
     - -5.6
   * - 2 x 64-QAM
     - ``colocated``
     - -7.5
     - -18.0
     - -13.3
     - -19.7
   * - 2 x 64-QAM
     - ``colocated_spread``
     - -5.7
     - -5.5
     - -5.5
     - -5.5

The chosen search is ``kbest_float.DEFAULT`` and the plan's is ``kbest_float.PLAN``. Note that
the LLRs of every configuration lie well away from ML on the Rayleigh and line-of-sight classes,
where most bits of a subcarrier have no counter-hypothesis among 8 survivors and take the clip.

K-best accuracy
---------------

``make accuracy`` also runs ``python -m olm_model.kbest_accuracy --check``, which measures the
bit-exact K-best chain against the float64 search of section K-best evaluation. A group's
channel estimate goes through ``weights_for_group`` as a K-best job, its 16-bit antenna samples
through ``detect`` with the job's rows, and the estimates and the record through
``kbest.detect`` at the reset value of ``LLR_CLIP`` (0x7FFF). The reference is
``kbest_accuracy.SPECIFIED``, the float64 search with the boxes and order of the K-best document
(a 4 x 4 root keeping 8, 2 x 2 boxes below it, index order), ``b_i`` limited to the largest
``bias`` code, ``(2^24 - 1) / 2^20``, and the clip at ``LLR_CLIP`` LLR units of 2^-6. It is
computed from the same 16-bit channel estimate, the decoded ``ul_nvar`` and the same samples.
The symbols are those of ``kbest_float``, and every layer of a group has the same modulation.

Each class holds 320 groups of 48 subcarriers at the SNR of the class, with layer counts 1 to 4
in turn and the modulation changing every four groups. For each group,

.. code-block:: text

   e = sum of (LLR_model / 64 - LLR_ref)^2 / sum of LLR_ref^2

over its subcarriers, layers and the bits of each layer's modulation, in dB. A class meets the
target when at least 99% of its groups are at or below -30 dB. The BER of the model's LLR signs
(a negative word is a 1) is compared with float64 MMSE on the same samples, and with exhaustive
ML on 200 groups of 32 subcarriers at the SNR where float64 ML reaches 1%, found as in section
K-best evaluation. The ML groups use the seeds of that section, so the float64 column of the
second table is close to its plan column, here on rounded data.

.. list-table:: LLRs against the float64 search, 320 groups per class
   :header-rows: 1

   * - class
     - groups within -30 dB
     - median (dB)
     - 99th percentile (dB)
     - worst (dB)
     - worst group
     - BER over MMSE BER
   * - ``rayleigh``
     - 80.0%
     - -76.2
     - -21.3
     - -20.3
     - 53, 2 layers, 16-QAM, 5.0 dB
     - 1.00
   * - ``los``
     - 84.4%
     - -89.6
     - -21.0
     - -19.4
     - 245, 2 layers, 16-QAM, 2.5 dB
     - 0.95
   * - ``rayleigh_spread``
     - 72.8%
     - -64.4
     - -19.9
     - -16.0
     - 222, 3 layers, 256-QAM, 0.0 dB
     - 1.00
   * - ``los_spread``
     - 78.8%
     - -70.3
     - -15.4
     - -13.8
     - 222, 3 layers, 256-QAM, 0.7 dB
     - 0.98
   * - ``colocated``
     - 76.6%
     - -61.1
     - -11.7
     - -7.0
     - 97, 2 layers, QPSK, 29.5 dB
     - 0.71
   * - ``colocated_spread``
     - 55.9%
     - -53.7
     - -6.8
     - -3.8
     - 65, 2 layers, QPSK, 28.9 dB
     - 0.79

.. list-table:: BER over ML BER at the SNR where ML reaches 1%, 200 groups
   :header-rows: 1

   * - case
     - class
     - SNR (dB)
     - model
     - float64 search
     - MMSE
   * - 4 x QPSK
     - ``rayleigh``
     - -10.6
     - 1.00
     - 1.00
     - 1.12
   * - 4 x QPSK
     - ``los``
     - -10.5
     - 1.00
     - 1.00
     - 1.18
   * - 4 x QPSK
     - ``rayleigh_spread``
     - 7.3
     - 1.01
     - 1.00
     - 1.09
   * - 4 x QPSK
     - ``los_spread``
     - 7.3
     - 1.00
     - 1.00
     - 1.46
   * - 4 x QPSK
     - ``colocated``
     - 2.4
     - 1.01
     - 1.00
     - 8.76
   * - 4 x QPSK
     - ``colocated_spread``
     - 7.7
     - 1.01
     - 1.01
     - 6.56
   * - 4 x 16-QAM
     - ``rayleigh``
     - -3.9
     - 1.01
     - 1.00
     - 1.10
   * - 4 x 16-QAM
     - ``los``
     - -3.2
     - 1.02
     - 1.01
     - 1.21
   * - 4 x 16-QAM
     - ``rayleigh_spread``
     - 13.2
     - 1.00
     - 1.00
     - 1.06
   * - 4 x 16-QAM
     - ``los_spread``
     - 13.2
     - 1.04
     - 1.03
     - 1.37
   * - 4 x 16-QAM
     - ``colocated``
     - 9.9
     - 2.55
     - 2.55
     - 8.46
   * - 4 x 16-QAM
     - ``colocated_spread``
     - 19.9
     - 2.71
     - 2.69
     - 9.54
   * - 2 x 64-QAM
     - ``rayleigh``
     - 1.8
     - 1.00
     - 1.00
     - 1.02
   * - 2 x 64-QAM
     - ``los``
     - 1.8
     - 1.04
     - 1.03
     - 1.06
   * - 2 x 64-QAM
     - ``rayleigh_spread``
     - 20.6
     - 1.01
     - 1.00
     - 1.00
   * - 2 x 64-QAM
     - ``los_spread``
     - 20.5
     - 1.00
     - 1.00
     - 1.06
   * - 2 x 64-QAM
     - ``colocated``
     - 18.1
     - 3.08
     - 3.09
     - 7.44
   * - 2 x 64-QAM
     - ``colocated_spread``
     - 20.4
     - 6.21
     - 6.33
     - 18.95

The model's BER follows the float64 search within the noise of the count, and is at most
MMSE's on every class. It misses the ML target on ``colocated`` and ``colocated_spread`` for
4 x 16-QAM and 2 x 64-QAM, as the plan's search does in section K-best evaluation, because the
specified search is the plan's.

No class meets the LLR target. In a typical failing group most LLRs agree to about 0.3 LLR
units, and one or two subcarriers keep a different survivor set. A centre that lies within a
few LSBs of a grid level moves the 2 x 2 box by one level, and two candidates near the K-th
rank swap, so a bit has a counter-hypothesis in one search and none in the other. The bit then
reads ``LLR_CLIP`` (512) on one side and a finite value on the other (87 in ``rayleigh`` group
53), which alone exceeds -30 dB. Weak layers of 64- and 256-QAM at low SNR (``d_i / σ²`` below 2) add a second cause.
Their candidates differ in metric by less than one LLR unit, so their LLRs are either near 0 or
at the clip, and rounding moves them between the two. A smaller clip lowers the first cause
only. With ``--llr-clip 0x800`` (32) the first 160 groups of each class give 95.0% for
``rayleigh``, 96.2% for ``los``, 81.2% and 85.6% for the two spread classes, 86.2% for
``colocated`` and 61.9% for ``colocated_spread``, and with ``0x200`` (8) 99.4%, 99.4%, 86.9%,
91.2%, 88.1% and 68.1%. Both causes come from discontinuous choices of the search (the box
position, the K-th rank and the clip), which a fixed-point search makes at slightly different
inputs than float64. The specified search misses the target at each of the three clips
measured.

Model tests
-----------

``python -m pytest dv/tests/model`` runs the model's own tests at the configuration that
``OLM_CFG`` names. ``make test`` and ``make coverage`` run them at ``CFG_DEFAULT`` with the other
tests and then again at ``CFG_REDUCED`` (``make model-reduced``). Every test applies at both
configurations and takes its sizes, layer counts and row widths from the model's configuration.
Parametrized layer counts are limited to the configuration's layer count, so the three layer
counts of ``test_reset_threshold_flags_duplicate_user`` are one at ``CFG_REDUCED``, and the
five-layer case of ``test_invert_against_float`` has one layer there, so that the identity rows
are checked at both configurations. No test is skipped at either configuration.

.. list-table::
   :header-rows: 1

   * - file
     - checks
   * - ``test_formats.py``
     - every ``ufloat16_t`` and ``pfloat16_t`` code round trip, rounding of both encoders, complex
       packing layout, struct field lists against ``olm_pkg``, struct bit positions
   * - ``test_model_gram.py``
     - A and ``bexp`` against Gram sums formed one element at a time with Python integers, for
       channel classes, full-scale random data, left-shifted small values, the saturated top
       mantissa, ties and zero layers
   * - ``test_model_inv.py``
     - every reciprocal and reciprocal square root operand against the stated error bound,
       normalization against a search over exponents and against the shifter form, the fused
       multiply-add against its window definition with fractions, A^-1 against the float64 inverse
       within a bound scaled by the condition number, reciprocal-only diagonal inverses, pivot
       flags, clamping and masking, the reset threshold against ``olm_pkg`` and on duplicated users,
       non-positive inputs
   * - ``test_model_wform.py``
     - weights, gains and noise variances against float64 MMSE, the row quantization rule
       element by element, exact weight sums, sideband bit positions, pivot fields and the skip
       policy, the bias factor limit, zero layers
   * - ``test_model_detect.py``
     - detection against the formula evaluated with Python integers, rounding and saturation
       cases, layers above the count
   * - ``test_model_kbest_top.py``
     - the factors of the leading block against the Gram matrix and a float64 LDL^H, the
       ``ainv_ldl`` layout, the factor record against float64 factors within a few LSBs, the
       record without noise and at rank deficiency, the gain-free sideband and the record row of
       a K-best job, K-best jobs only for 1 to ``kbest_layers`` layers, the search input against
       the float64 biased MMSE estimate, and at the top level the LLR beats, the counters, the
       orders of data before a new slot's DMRS, ``LLR_CLIP`` written in flight and through
       ``rst_n``, and window word 3. The check of a weak layer of a 20 dB spread against the
       float64 K-best (-30 dB and no confident sign error) is marked as an expected failure,
       because ``kbest_float`` is not yet part of the package
   * - ``test_model_kbest.py``
     - constellations and labels against the mapping of 3GPP TS 38.211 Section 5.1, the search
       constants, the record layout, the search and LLRs against the rules evaluated one at a
       time with Python integers (random and saturated records, full-scale estimates), the LLRs
       against the float64 K-best of ``kbest_float`` in the plan's configuration (95% of the LLRs
       within 0.2 plus 5%, users up to 20 dB apart), the sign of every bit of every
       modulation and layer count, mixed modulations with noise in the unread inputs, the clip
       and bits with one side only, the QPSK root, the weak 64-QAM layer with the outer point,
       the word layout
   * - ``test_reference.py``, ``test_channels.py``
     - the float64 reference (unbiasedness and noise variance by simulation, RZF) and the
       generators (seeding, ranges, SNR, power spread, corner classes, beat layout)
   * - ``test_model_dl.py``
     - the downlink precoder against float64 RZF, the group exponent against the bound evaluated
       with fractions (random inverses and channel groups, ``alpha = 0``), the margin condition
       and the formed row power on groups with close users, the power scale against
       ``DL_POWER``, precoding against the formula evaluated with Python integers, sideband bit
       positions, zero layers, the conjugated row, the downlink Gram, and the downlink accuracy
       target and clamped weights on 160 groups per class
   * - ``test_kbest_float.py``
     - the constellations against points of the TS 38.211 formulas, Gray neighbours and
       slicing; boxes at the grid edges; the limit of ``b_i``; ties; the full search against ML
       at up to 4 layers (2 at ``CFG_REDUCED``) and mixed modulations in index and pair order; one layer against ML and
       MMSE for each modulation; the clip; the pair order; the 2 x 2 box under a QPSK root; the
       weak 64-QAM point 7+7j of two orthogonal layers with ``d_0 / σ² = 2``, found around ``c``
       and missed around ``z``
   * - ``test_accuracy.py``
     - the accuracy target for the six target classes in both directions, 320 groups each, and
       no clamped downlink weight
   * - ``test_model_tdd.py``
     - the newer-slot rule and the symbol time with its half-range rule; boundaries from a layer
       beat after ``rst_n``, from either stream and from both in one cycle, none from older,
       active or unaccepted beats, the slot wrap; the three slot tables for CE groups, uplink
       versions and downlink layer counts, ``LATE`` three slots behind; tables through both
       resets; ``DL_SWITCH`` reset value and write rule; activation ``DL_SWITCH`` symbols after
       the SRS at 1, 4 and 14, symbol-exact switching, cancellation, promotion after a gap and
       across the wrap, promotion at zero-layer occurrences, an SRS group counted in the cycle of
       a first beat; the loaded rule at 1,999 and 2,000 cycles, discarded and dropped versions;
       the spacing rule and zero-layer occurrences that do not fetch; the soft reset clearing the
       versions; the switch counters; the latency of 46 and 45 cycles, the ``ver`` bit positions
       and ``VERSION`` 1.1.0; the register header against the register map; an earlier job of
       the same SRS open as a candidate; a downlink version loaded 2,000 cycles after its CE
       group while an uplink publication stays held; an uplink version left open by a later publication of an
       earlier DMRS symbol; held commits released together that publish one after another; a same-tag job
       committed before the count that is no candidate; the merged version states against every
       branch over 30 SRS groups that may be dropped for ``NO_SLOT``, and the states over 120 such
       groups; an SRS group counted between two occurrences of its group in one symbol;
       ``DL_SWITCH`` written with versions pending, and written 3 cycles before to 8 cycles after
       a first beat
   * - ``test_model_occurrence_edges.py``
     - uplink occurrences that the loaded rule leaves open: one 1, 2, 3 and 40 cycles after a
       zero-layer beat of its own group from a slot without a table, and the loaded occurrence
       after it; a jump into a group that was not prefetched; the same occurrence missing
       without a valid version or without a CE group; a version published again with another
       version 31, 200 and 3,000 cycles before the first beat, and a commit of another version
       released by the first beat
   * - ``test_model_releasing_occurrence.py``
     - the occurrence whose first beat releases the held commit of its own group in the DMRS
       symbol, 24 cycles and a whole group after the occurrence before it, loaded with the old
       version and the next symbol with the new one; a second occurrence of the group in that
       symbol after the release left open; a release by group 0 of the next symbol of a
       commit of group 1 leaving group 0 loaded; the group's own occurrence in a later symbol
       releasing its commit and left open; a release before the hold could have started
   * - ``test_model_slots.py``
     - eight uplink groups of a burst accepted and the others dropped as ``NO_SLOT``, eight
       downlink groups accepted beside eight uplink ones, an uplink slot freed by a drop report
       1 to 5 cycles before the next group, a group left open while a job may have retired,
       uplink groups at one per 190 cycles all with a slot, also with downlink groups between
       them, and open when faster, four held commits released at once that publish 64 cycles
       apart, jobs behind the credit bounded from the retirement six places ahead, in a burst
       and behind held commits, a ninth uplink group dropped while eight commits are held, and a
       downlink job beside jobs that wait for the credit keeping its own bound
   * - ``test_model_hold_release.py``
     - the hold rule on one guarded commit: no release by lower groups of the DMRS symbol, also
       after the stream went back to one, release at the first beat of the group, of a higher
       group after a jump over it, and of any group of a later symbol, release at once with the
       reader at a higher group or in a later symbol when the CE group ends, the release window
       after a fall back to a lower group or an earlier symbol inside the hold window and none
       after it, the next symbol open after a
       fall back and loaded without one, and a jump release inside ``HOLD_TIMEOUT`` giving the
       next symbol its weights where a release at the next symbol would have timed out
   * - ``test_model_retire.py``
     - retirements of both directions counted once each, none of the jobs cut off by a soft reset
       before their lower bound, all of those retired before it, a range between, a clear before
       the retirements and one after a soft reset, a held publication cut off before its
       time-out and one timed out before the reset, ``STATUS.TIMEOUT`` cleared, a downlink job
       that cannot issue, a soft reset 1 to 6 cycles after the last beat of a dropped CE group,
       and a ``STATUS.CE_DROP`` clear before and after the report; ``PIVOT_INFO`` in both
       directions, in post order, under ``PIVOT.SKIP``, open between directions and untouched by
       jobs lost in a soft reset; ``TIMEOUT_INFO`` after time-outs, through the soft reset and
       after ``rst_n``; ``MISSING_CNT`` around soft resets 8 and 6 cycles after a first beat,
       after a clear and with zero-layer groups
   * - ``test_model_loaded.py``
     - the uplink loaded rule: whole symbols at one beat per cycle at 1, 2, 5, 6 and 273 PRBs
       with every occurrence loaded, group 0 24 cycles after the partial last group included;
       a symbol cut after one subcarrier and a lone beat breaking the chain, and the chain
       whole again after an occurrence of 51 cycles and not after one of 50; a publication of
       the group after P's while P ran, P not clear, at 71 and 72 cycles and at 30 and 31
       cycles before the next occurrence, also for the group after the last, and P clear at
       31, 35 and 39 cycles and 30 and 31 cycles before it; the clear rule on its own at 24,
       31, 35, 39, 50, 51, 71 and 72 cycles with none, one or two publications, the one
       publication 30 or 31 cycles before the occurrence; a publication of P's own group up to
       4 cycles after P's first beat, and of group 0 around the first occurrence after a reset;
       the first occurrence 23 and 24 cycles after a soft reset and after ``rst_n``
