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

The downlink Gram matrix is not yet specified. ``gram(..., direction="dl")`` forms ``H H^H`` of
a layers x antennas channel given in the same column layout, with the uplink rounding rules.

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
``weights_for_group`` at the reset values of the ``PIVOT`` register (threshold 0, no skip). The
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

Results
-------

Measured with ``PYTHONPATH=dv/model python -m olm_model.accuracy`` (320 groups per class, seed 0).
The four classes of the target are asserted by
``python -m pytest dv/tests/model/test_accuracy.py``, which fails while any of them misses it.

.. list-table::
   :header-rows: 1

   * - class
     - groups within -40 dB
     - median
     - 99th percentile
     - worst
     - groups with saturated outputs
   * - ``rayleigh``
     - 100.0%
     - -67.4 dB
     - -66.4 dB
     - -66.2 dB
     - 0
   * - ``los``
     - 99.1%
     - -67.4 dB
     - -43.1 dB
     - -9.3 dB
     - 0
   * - ``rayleigh_spread``
     - 100.0%
     - -67.4 dB
     - -66.5 dB
     - -66.4 dB
     - 0
   * - ``los_spread``
     - 99.1%
     - -67.5 dB
     - -40.5 dB
     - -16.0 dB
     - 0
   * - ``rank_deficient``
     - 75.0%
     - -56.2 dB
     - -19.2 dB
     - -15.5 dB
     - 0
   * - ``colocated``
     - 97.8%
     - -66.9 dB
     - -26.5 dB
     - -20.3 dB
     - 0

The target is met for the four target classes, each with three or fewer of its 320 groups above
-40 dB, so the margin is small: a fourth such group in ``los`` or ``los_spread`` would miss it.
The last two classes are corner cases outside the target and are given for information. The
median of about -67 dB is the rounding of the outputs to 2^-10 of the unit amplitude.

Every group that misses the target has two users less than 0.3 degrees apart, which gives a Gram
matrix with a condition number between 3 x 10^4 and 7 x 10^4. The inversion keeps 24-bit mantissas and rounds every
normalization towards minus infinity, so its own error grows with the condition number and
exceeds the error that the 24-bit input matrix already carries. In ``los`` group 206 (15 layers,
two pairs of users 0.04 and 0.02 degrees apart) the rows of the model's A^-1 are up to
6.8 x 10^-2 away from the float64 inverse of the same 24-bit matrix, and the worst layer's error
vector is -9.3 dB. The ``rank_deficient`` class is the limit of this effect. No pivot falls below
the reset threshold in any of these groups, and no output saturates.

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
       normalization against a search over exponents, the fused multiply-add against its window
       definition with fractions, A^-1 against the float64 inverse within a
       bound scaled by the condition number, reciprocal-only diagonal inverses, pivot flags,
       clamping and masking, non-positive inputs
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
   * - ``test_accuracy.py``
     - the accuracy target for the four target classes
