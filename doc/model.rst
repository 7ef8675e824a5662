Reference model
===============

The reference model is a Python package, ``olm_model`` in ``dv/model``, that computes every
number the weight pipeline and the detection unit produce, bit for bit, from the arithmetic
sections of the unit documents. It works on Python integers and on NumPy ``int64`` arrays where the
values are known to fit, and never on floating point in a bit-accurate step. Beside it sit a
float64 NumPy and SciPy computation of the same MMSE and RZF weights, which serves as the accuracy
reference, and seeded generators of channel-estimate groups and antenna samples. Testbenches take
their expected values from this package.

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
       (Inversion unit, Arithmetic and Reciprocal and reciprocal square root)
   * - ``wform``
     - ``wform(...)`` returns the 16 x 64 weights, the row exponents, scale, shift, gain and noise
       variance per layer and the 17 weight rows as 2,048-bit integers (Weight formation,
       Arithmetic and Sideband row)
   * - ``detect``
     - ``detect(y_re, y_im, rows)`` returns the detected layers and the per-layer saturation of a
       set of subcarriers (Microarchitecture, Weight rows, and Uplink detection, Detection
       arithmetic)
   * - ``chain``
     - ``weights_for_group(h_re, h_im, layers, nvar, pivot_thr, pivot_skip, group)`` chains
       ``gram``, ``invert`` and ``wform`` and returns every intermediate result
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

A class holds 320 groups with layer counts 1 to 16 in turn (20 groups each). Groups 0 to 15 of
every 32 use QPSK and groups 16 to 31 use 16QAM.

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

Measured with ``PYTHONPATH=dv/model python -m olm_model.accuracy --groups 1000 --check`` (seed 0),
which exits with an error when a target class misses 99% or a colocated class has a saturated
output. The worst group is given by its seed, layer count and SNR.

.. list-table::
   :header-rows: 1

   * - class
     - groups within -40 dB
     - median
     - 99th percentile
     - worst
     - worst group
     - groups with saturated outputs
     - groups with a pivot flag
   * - ``rayleigh``
     - 100.0%
     - -67.4 dB
     - -66.5 dB
     - -65.9 dB
     - 477, 14 layers, 4.1 dB
     - 0
     - 0
   * - ``los``
     - 99.9%
     - -67.4 dB
     - -51.2 dB
     - -22.9 dB
     - 206, 15 layers, 24.5 dB
     - 0
     - 60
   * - ``rayleigh_spread``
     - 100.0%
     - -67.4 dB
     - -66.4 dB
     - -66.0 dB
     - 530, 3 layers, 28.0 dB
     - 0
     - 0
   * - ``los_spread``
     - 99.0%
     - -67.4 dB
     - -40.1 dB
     - -20.1 dB
     - 94, 15 layers, 24.6 dB
     - 0
     - 37
   * - ``colocated``
     - 98.8%
     - -67.2 dB
     - -39.3 dB
     - -28.6 dB
     - 108, 13 layers, 29.5 dB
     - 0
     - 468
   * - ``colocated_spread``
     - 96.5%
     - -66.2 dB
     - -32.0 dB
     - -13.0 dB
     - 729, 10 layers, 24.6 dB
     - 0
     - 195
   * - ``rank_deficient``
     - 93.9%
     - -66.9 dB
     - -34.2 dB
     - -28.5 dB
     - 684, 13 layers, 28.6 dB
     - 0
     - 740

The four target classes meet the target. The requirements ask that the inversion survive nearly
colocated users, and they set no accuracy figure for them, so for ``colocated`` and
``colocated_spread`` the specification requires only that no output saturates. Their accuracy
and that of ``rank_deficient`` are given for information. The median of about -67 dB is the
rounding of the outputs to 2^-10 of the unit amplitude.

``python -m pytest dv/tests/model/test_accuracy.py`` runs the first 320 groups of every target
and colocated class with seed 0 (about 30 s on eight cores) and asserts the same targets, so it
fails when a target class has more than three groups above -40 dB. The 1,000-group measurement
above is run by ``make accuracy`` and is not part of ``make test``.

The downlink, measured with ``python -m olm_model.accuracy --direction dl --groups 1000 --check``
(seed 0), meets the target in the four target classes. No weight is clamped by ``sat16`` and no
antenna output saturates in any class. The check fails when a weight is clamped in any class.

.. list-table::
   :header-rows: 1

   * - class
     - groups within -40 dB
     - median
     - worst
     - worst group
   * - ``rayleigh``
     - 99.9%
     - -70.1 dB
     - -39.7 dB
     - 528, 1 layer, 18.2 dB
   * - ``los``
     - 100.0%
     - -70.4 dB
     - -42.9 dB
     - 206, 15 layers, 24.5 dB
   * - ``rayleigh_spread``
     - 99.8%
     - -63.5 dB
     - -38.6 dB
     - 288, 1 layer, 3.0 dB
   * - ``los_spread``
     - 100.0%
     - -67.2 dB
     - -41.3 dB
     - 671, 16 layers, 29.4 dB
   * - ``colocated``
     - 99.7%
     - -56.8 dB
     - -37.2 dB
     - 300, 13 layers, 28.7 dB
   * - ``colocated_spread``
     - 99.9%
     - -62.9 dB
     - -39.9 dB
     - 527, 16 layers, 29.1 dB
   * - ``rank_deficient``
     - 94.1%
     - -59.0 dB
     - 0.0 dB
     - 993, 2 layers, 22.8 dB

The remaining downlink errors come from the group exponent, which sets how many bits the 16-bit
weights keep. The table gives the share of groups within -40 dB for the exponent of the
specification (the column power bound) and for two other choices, each measured on the same
groups with a copy of the model changed in that rule only:
the diagonal bound ``|P[a][k]|^2 <= [A^-1]_kk`` alone, and the bit length of the largest exact
precoder sum, which the unit cannot use because it would have to hold every sum of a group before
the first row is rounded.

.. list-table::
   :header-rows: 1

   * - class
     - diagonal bound
     - column power bound
     - largest exact sum
   * - ``rayleigh``
     - 99.9%
     - 99.9%
     - 100.0%
   * - ``los``
     - 99.8%
     - 100.0%
     - 100.0%
   * - ``rayleigh_spread``
     - 99.8%
     - 99.8%
     - 100.0%
   * - ``los_spread``
     - 99.9%
     - 100.0%
     - 100.0%
   * - ``colocated``
     - 98.8%
     - 99.7%
     - 100.0%
   * - ``colocated_spread``
     - 99.0%
     - 99.9%
     - 100.0%
   * - ``rank_deficient``
     - 53.9%
     - 94.1%
     - 99.3%

The diagonal bound is loose by about ``|h|^2 / alpha`` when two users are nearly dependent. The
column power bound removes most of that, and every group within -40 dB with the diagonal bound
stays within it. Its largest weight still lies two to four bits below 2^15, because a column's
power is spread over the 64 antennas, and the error of the weakest antenna of a Rayleigh group
shows this first (``rayleigh`` 528 and ``rayleigh_spread`` 288, both single-user groups). Of the
59 ``rank_deficient`` groups above -40 dB, 56 carry a pivot flag and 37 have two layers. In these
the formed precoder is more accurate than the stored inverse, because ``S^H`` removes the
inverse's error along the common direction of the two users, but ``e_k`` is formed from the
inverse alone and keeps that error. The weights then keep about seven bits, and in group 993 the
weights of the weakest antenna round to zero, which gives 0.0 dB.

The margin condition of the Group exponent rule holds on every row of the 7,000 groups. The
bound exceeds the power of the formed row by at least ``2^-7.96 [A^-1]_kk`` (``colocated_spread``
783) where ``2^-13 [A^-1]_kk`` is required, and the largest weight of any group is 2^13.7.

``dv/tests/model/test_model_dl.py`` asserts the downlink target on the first 160 groups of each
target class, no clamped weight there and in the colocated and rank-deficient classes, and no
saturated output in the colocated classes (about 20 s on eight cores).

Error sources
-------------

Every group above -40 dB has two users less than 0.3 degrees apart, and the Gram matrix has a
condition number of 3 x 10^4 or more. ``python -m olm_model.accuracy --stages CLASS:INDEX`` gives
the error of a group with float64 arithmetic after each bit-accurate stage: the float64 inverse
of the 24-bit Gram matrix (Gram), the model's A^-1 with float64 weights and unbiasing (inverse),
and the detected outputs (full). The table compares the inversion with rounding towards minus
infinity (floor) and with the round-half-up normalization now specified (nearest).

.. list-table::
   :header-rows: 1

   * - group
     - layers
     - condition number
     - Gram
     - inverse, floor
     - inverse, nearest
     - full, nearest
   * - ``los`` 206
     - 15
     - 7.1 x 10^4
     - -43.0 dB
     - -9.3 dB
     - -22.9 dB
     - -22.9 dB
   * - ``los`` 62
     - 15
     - 4.5 x 10^4
     - -44.9 dB
     - -30.2 dB
     - -42.3 dB
     - -42.3 dB
   * - ``los`` 92
     - 13
     - 4.1 x 10^4
     - -46.9 dB
     - -33.8 dB
     - -41.3 dB
     - -41.3 dB
   * - ``los_spread`` 94
     - 15
     - 2.8 x 10^4
     - -19.2 dB
     - -16.0 dB
     - -20.1 dB
     - -20.1 dB
   * - ``los_spread`` 238
     - 15
     - 3.6 x 10^4
     - -32.7 dB
     - -27.5 dB
     - -32.1 dB
     - -32.1 dB
   * - ``colocated`` 93
     - 14
     - 1.2 x 10^5
     - -38.9 dB
     - -24.6 dB
     - -34.8 dB
     - -34.7 dB

The 16-bit weights, the reciprocal and the output rounding add at most 0.2 dB in these groups.
Rounding towards minus infinity biased every normalization of the inversion in one direction, and
the bias accumulated along the elimination into the small pivot of the close pair. Rounding half up
removes most of it. Over the four sets of 1,000 groups with seeds 0 to 3, the groups above -40 dB
fell from 28 to 8 in ``los`` and from 31 to 26 in ``los_spread``.

The remaining groups are limited by the 24-bit Gram matrix itself. With a 20 dB spread the weak
users' entries keep only about 16 significant bits under the group's block exponent, and an exact
inverse of the 24-bit matrix gives -19.2 dB in ``los_spread`` group 94. A trial model of the
inversion with 32-bit internal mantissas brings ``los`` group 206 to -43.0 dB, the Gram limit, so
the inversion's 24-bit mantissas also matter where the condition number passes about 5 x 10^4. Both
widths are set by the requirements.

Model tests
-----------

``python -m pytest dv/tests/model`` runs the model's own tests.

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
   * - ``test_accuracy.py``
     - the accuracy target for the four target classes and no saturation in the colocated classes,
       320 groups each
