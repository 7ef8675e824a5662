Inversion unit
==============

olm_inv inverts the normalized Gram matrix ``Ã`` of one group by an LDL^H factorization and
returns ``Ã^-1`` row by row, each row with its own exponent and 32-bit mantissas. Inside the
unit every complex value
carries 24-bit I and Q mantissas and its own exponent, so the users' power spread and the small
pivots of nearly colocated users cost no precision. The factorization is done by in-place
Gaussian elimination with the multipliers ``l_ij = S_ij / d_j``. The same row operations turn the
strict lower triangle into ``L^-1``, and a second pass accumulates
``Ã^-1 = L^-H D^-1 L^-1`` row by row.

The datapath has 32 complex multiply-add lanes, arranged as two row units of 16 lanes. Unit 0
works on even rows and unit 1 on odd rows, and both take the same source row, so one operation
updates two rows of one group. Four groups (contexts) are in flight and the datapath serves them
in turn, one cycle each. Every context runs the same fixed program of 139 operation slots, so a
group holds a context for 556 cycles plus the pipeline, a new group can start about every 139
cycles, and neither figure depends on the data or the layer count.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width or type
     - description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``pivot_thr``
     - in
     - 24
     - pivot flag threshold from the control register (``PIVOT.THR``), static while jobs run
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``olm_cfg#(CFG)::inv_cmd_t``
     - one command per group (``rob``, ``layers``), in issue order
   * - ``rsp_valid``, ``rsp_ready``, ``rsp``
     - out, in, out
     - ``olm_cfg#(CFG)::inv_rsp_t``
     - ``rob``, ``pivot_flag`` and ``pivot_mask``, one per command, held until accepted
   * - ``a_valid``, ``a_ready``, ``a``
     - in, out, in
     - ``olm_cfg#(CFG)::arow_t``
     - 16 rows of ``Ã`` per group in row order, groups in issue order
   * - ``ainv_valid``, ``ainv_ready``, ``ainv``
     - out, in, out
     - ``olm_cfg#(CFG)::ainv_row_t``
     - 16 rows of ``Ã^-1`` per group in row order, groups in issue order
   * - ``ainv_ldl``
     - out
     - ``olm_cfg#(CFG)::ldl_t``
     - factors of the leading block of the group on ``ainv``, held over its 16 rows

The parameter ``CFG`` (``cfg_t``) sets every size. This document describes the default
configuration of 16 layers, and other layer counts are covered under Configuration.

Normal operation
----------------

A group starts when its row 0 is accepted, which needs a free context. ``a_ready`` is low while
four groups are in flight and in the first cycle after reset. The 16 rows are written into the
context's input store as they arrive, one per cycle at most, already converted to the internal
format, and the first column step reads them from there. An operation of that step waits in place
until its rows have been written, so the rows may arrive with gaps. Commands wait in an eight-entry
queue and are paired with groups in order. A group needs its command only when it reaches the final
part of its program, so a command may arrive before or after the rows. The ``rob`` of the rows is
expected to equal that of the command (a simulation assertion checks it), and ``ainv`` carries the
command's ``rob``.

The last operation of each row pair writes the two finished rows, normalized, into the output
store, which has one region of eight pairs per context and is read in group order. A context enters
the final part of its program (slot 124 onwards) only when it holds the oldest group that has not
entered it, every row of its region has been accepted on ``ainv``, its command is present and the
four-entry response queue has room. It otherwise waits in place. The response is queued when the
context enters, since every pivot is known by then, and the 16 ``ainv`` rows follow from about 15
cycles later. ``ainv`` carries the row number, ``last`` on row 15 and the row exponent ``rexp``.
The wait for rows and this wait are the only stalls of the program. An operation that uses ``r_0``
also checks that ``r_0`` has been written, but the check never holds it, as the formal proof below
shows.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - occupancy, four groups per 556 cycles with every row offered at once
     - 139 cycles per group (target 160)
   * - latency, first ``a`` row accepted to last ``ainv`` row accepted, ``ainv_ready`` high
     - 569 to 572 cycles (target 640)
   * - groups offered every 160 cycles
     - every group accepted at once
   * - complex multiply-add lanes
     - 32, plus two coefficient multipliers and two reciprocal units

The latency does not depend on the data or the layer count. It varies by up to three cycles with
the cycle on which row 0 arrives, because a context issues only on every fourth cycle. The
occupancy and latency were measured by ``test_inv_rate``, which ``make test`` runs (alone, with
``python -m pytest dv/tests/inv``).

Arithmetic
----------

Every rule below fixes output bits. Each value is defined by one operation on stored values
followed by one normalization, and each element is updated in a fixed order that the algorithm
itself sets. The results therefore do not depend on the schedule.

Complex floating-point format
   An internal value is a triple ``(m_re, m_im, e)`` with signed mantissas ``m_re`` and ``m_im``
   in -2^23 to 2^23 - 1 and an exponent ``e`` in ``E_MIN = -151`` to ``E_MAX = 104``. Its value is
   ``(m_re + j m_im) * 2^e``. In hardware the exponent is a 9-bit signed field.

Normalization ``N(x)``
   ``N`` maps an exact complex value ``x`` to the format above, rounding to nearest with ties
   towards plus infinity (round half up). If ``x`` is zero the result is ``(0, 0, E_MIN)``.
   Otherwise the exponent is taken from the unrounded value. Let ``e*`` be the smallest integer
   for which ``floor(Re x / 2^e*)`` and ``floor(Im x / 2^e*)`` both lie in -2^23 to 2^23 - 1, and
   let ``e = max(e*, E_MIN)``. The mantissas are ``floor(Re x / 2^e + 1/2)`` and
   ``floor(Im x / 2^e + 1/2)``. If either of them is 2^23, which is the only overflow the rounding
   can cause, ``e`` is increased by one and both mantissas are rounded again from ``x`` at the new
   exponent. If ``e > E_MAX`` the exponent is ``E_MAX`` and each mantissa is
   ``floor(. / 2^E_MAX + 1/2)`` clamped to -2^23 to 2^23 - 1. A result can hold a mantissa of
   -2^22 at an exponent one above the smallest that would hold its value (``x = -2^22 - 1/4``,
   for example, gives ``(-2^22, 0, 0)``). It is a valid value, and ``N`` of it returns
   ``(-2^23, 0, -1)``.

   Both roundings come from one shifter output that keeps a single bit below the mantissa. With
   ``v = floor(x / 2^(e - 1))`` for each part (25 bits), the mantissa is ``(v + 1) >> 1`` at ``e``
   and ``(v + 2) >> 2`` at ``e + 1``, both exact, and the carry occurs exactly when a part has
   ``v = 2^24 - 1``. No second shift is needed. The second rounding must not be taken from the
   first result, because rounding twice gives different bits when the first result ends in a half.

Fused multiply-add ``F(a, c, b)``
   ``F`` forms ``a + c * b`` for three values of the format above with one normalization. The
   product mantissas ``P_re = c_re b_re - c_im b_im`` and ``P_im = c_re b_im + c_im b_re`` are
   exact, with exponent ``e_p = e_c + e_b``. If ``c`` or ``b`` has both mantissas zero, the result
   is ``a``. Otherwise let ``s = max(e_a + 24, e_p + 49)`` and ``w = s - 76``. The sum, formed
   separately for the real and the imaginary part, is
   ``x = floor(a_m * 2^(e_a - w)) + floor(P * 2^(e_p - w))``, and the result is ``N(x * 2^w)``.
   Each operand is thus truncated to a 76-bit window below the larger of the two magnitude bounds
   before the exact sum. When ``a``, ``c`` and ``b`` are each zero or have a mantissa of magnitude
   at least 2^22, and the result is not clamped at ``E_MAX``, the window never changes the
   result, which is then ``N`` of the exact ``a + c * b``. The window rule above is nevertheless
   the definition, and it gives different bits when an exponent reaches ``E_MAX``. The statement
   holds for the rounding of ``N`` because the discarded bits lie at least one bit below the
   rounding position whenever the operands have full mantissas.

Reciprocal format
   A reciprocal ``r`` is a pair ``(g, q)`` with an unsigned mantissa ``g`` in 2^23 to 2^24 - 1 and
   an integer ``q``. Its value is ``g * 2^q``.

Input
   Let ``a_re[i][k]`` and ``a_im[i][k]`` be the 32-bit mantissas of row ``i`` of ``Ã``. The
   working matrix starts as ``S[i][k] = N((a_re[i][k] + j a_im[i][k]) * 2^-31)``, which rounds
   every entry half up to 24 bits relative to its own magnitude. All 256 entries are used as
   received, and the unit does not force Hermitian symmetry.

Pivot
   Pivot ``j`` (0 to 15) is taken when row ``j`` is final, that is from the loaded matrix for
   ``j = 0`` and after elimination step ``j - 1`` otherwise. Its value is ``p_j = m_re * 2^e`` of
   ``S[j][j]`` (the imaginary part is ignored). Let ``c_j`` be the input diagonal mantissa
   ``max(a_re[j][j], 1)`` with every bit below its 24 leading bits cleared, and
   ``thr = max(pivot_thr, 1)``. The flag threshold is
   ``t_j = thr * c_j * 2^-54`` and the clamp floor is ``u_j = c_j * 2^-54``. If ``p_j < t_j``
   (exact comparison, which includes zero and negative pivots) bit ``j`` of the pivot flags is
   set. If ``p_j < u_j`` the pivot is clamped, ``d_j = u_j``, and otherwise ``d_j = p_j``.

   ``pivot_thr`` is thus an unsigned 24-bit fraction of the diagonal in units of 2^-23. A pivot
   is flagged when it is below ``pivot_thr * 2^-23`` times the input diagonal entry ``Ã[j][j]``,
   and clamped only below 2^-23 times that entry, whatever the threshold. The threshold therefore
   changes the flags and never the output mantissas. The reset value of ``PIVOT.THR`` is
   2^16 (``olm_pkg::PIVOT_THR_RESET``), a pivot of 2^-7 of its diagonal entry.

Reciprocal of a pivot
   ``d_j`` is positive. Let ``k`` be the integer with ``2^23 <= floor(d_j / 2^k) < 2^24`` and
   ``f = floor(d_j / 2^k)``. The reciprocal is ``r_j = (g, -47 - k)`` with ``g = RECIP(f)`` from
   the reciprocal unit below, so ``r_j`` approximates ``1 / d_j``.

Elimination
   For ``j = 0`` to 14 in turn, and for every row ``i = j + 1`` to 15:

   #. ``c = N(-S[i][j] * r_j)``, the exact product of the complex ``S[i][j]`` and the real
      ``r_j``, negated.
   #. For every ``k != j``: ``S[i][k] = F(S[i][k], c, S[j][k])``.
   #. ``S[i][j] = c``.

   All three use the values of row ``j`` and row ``i`` as left by step ``j - 1``. When step 14 is
   done, ``X[i][k] = S[i][k]`` for ``k < i`` is the strict lower triangle of ``X = L^-1``, with
   ``X[i][i] = 1`` and ``X[i][k] = 0`` for ``k > i``. The upper triangle of ``S`` is no longer
   used.

Inverse
   Row ``i`` of ``Z = X^H D^-1 X`` starts at ``Z[i][k] = (0, 0, E_MIN)`` for every ``k`` and is
   accumulated over ``m = i, i + 1, ..., 15`` in that order:

   #. ``c = N(r_m)`` (the exact value ``g * 2^q``) for ``m = i``, and ``c = N(conj(X[m][i]) * r_m)``
      for ``m > i``, the product exact.
   #. For every ``k`` (0 to 15): ``Z[i][k] = F(Z[i][k], c, X[m][k])``, where ``X[m][m] = 1``
      (the value ``(2^22, 0, -22)``) and ``X[m][k] = 0`` for ``k > m``, so the elements with
      ``k > m`` are unchanged.

   The rows of ``Z`` approximate the rows of ``Ã^-1``. No symmetry is imposed on ``Z``.

Output row
   For row ``i``, let ``E`` be the largest exponent among the elements ``Z[i][k]`` whose mantissas
   are not both zero, and ``E = E_MIN`` if there is none. The row is stored with 32-bit mantissas
   of ``2^(E - 8)``, so that an element up to eight bits below the largest one keeps its full 24
   bits. Each mantissa ``m`` of an element with exponent ``e`` becomes ``m * 2^(8 - E + e)`` if
   ``E - e <= 8`` and ``floor(m / 2^(E - e - 8) + 1/2)`` otherwise (round half up, which can never
   leave the 32-bit range). The row exponent is ``rexp = E + 23``, which lies in -128 to 127, so
   row ``i`` of ``Ã^-1`` is ``mant * 2^(rexp - 31)``. Unless ``E`` is ``E_MIN``, the largest
   ``|I|`` or ``|Q|`` of the row lies in 2^30 to 2^31. Element ``c`` is packed with I in
   ``data[64c+31:64c]`` and Q in ``data[64c+63:64c+32]`` (1,024 bits). No saturation occurs at the
   output.

Pivot flags
   ``pivot_mask`` is the pivot flags with the bits at and above the command's ``layers`` cleared
   (all bits kept for ``layers = 16``, none for ``layers = 0``), and ``pivot_flag`` is set when
   ``pivot_mask`` is not zero. The identity block has relative pivots of 1 and is only flagged
   when ``pivot_thr`` exceeds 2^23, in which case the flag is masked anyway.

Layers at or above the layer count arrive as an identity block. The unit processes them like any
other row, so a group costs the same whatever its layer count, and their output rows hold
``1 / Ã[k][k]`` on the diagonal. ``layers`` only masks the pivot flags.

Factors of the leading block
----------------------------

The K-best search of olm_ulapply works on the LDL^H factors of the leading ``B x B`` block of
``Ã``, with ``B = min(kbest_layers, num_layer)`` (4 at ``CFG_DEFAULT``, 2 at ``CFG_REDUCED``).
The elimination above produces them for every group, whatever its layer count and detector, and
the unit outputs them on ``ainv_ldl`` beside the rows of ``Ã^-1``. With ``Ã = L D L^H``, ``L``
unit lower triangular and ``D`` real and diagonal, the leading block of ``Ã`` is
``L_B D_B L_B^H`` from the leading blocks of the factors, so the factors of the leading block do
not depend on the rows below it.

Pivots
   ``pivot[j]`` for ``j < B`` is ``d_j`` of section Pivot, after the clamp, as the pair
   ``(mant, exp)`` with ``d_j = mant * 2^exp``. ``mant`` is ``f`` and ``exp`` is ``k`` of section
   Reciprocal of a pivot, so ``mant`` lies in 2^23 to 2^24 - 1. The pair is exact, because
   ``d_j`` never has more than 24 significant bits.

Coefficients
   ``coef[j (j - 1) / 2 + i]`` for ``i < j < B`` is ``N(c)``, where ``c`` is the coefficient of
   elimination step ``i`` for row ``j`` (step 1 of section Elimination). Its value is ``-L_ji``,
   the entry of ``L`` in row ``j`` and column ``i``, negated. ``N(c)`` has the value of ``c`` and
   differs from it in its bits only when ``c`` holds a mantissa of -2^22 at the higher exponent.
   The order is ``L_10``, ``L_20``, ``L_21``, ``L_30``, ``L_31``, ``L_32``.

Both are packed LSB first, with the pivots at the bottom of ``ldl_t`` and the coefficients above
them. Exponents are two's complement. The coefficient exponent is the 9-bit exponent of the
internal format, sign-extended.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - ``34j + 23 : 34j``
     - ``pivot[j].mant``, unsigned
   * - ``34j + 33 : 34j + 24``
     - ``pivot[j].exp``
   * - ``34B + 58n + 23 : 34B + 58n``
     - ``coef[n].re``
   * - ``34B + 58n + 47 : 34B + 58n + 24``
     - ``coef[n].im``
   * - ``34B + 58n + 57 : 34B + 58n + 48``
     - ``coef[n].exp``

``ldl_t`` is 484 bits wide at ``CFG_DEFAULT`` and 126 bits at ``CFG_REDUCED``.

The pivots are taken from the two pivot units as they pass to the reciprocal unit, and the
coefficients from the write-back of the elimination that stores them in the working rows. They are
held in flops per context. When a context enters the final part of its program, every factor of
its group has been written (a simulation assertion checks it), and the factors are copied into a
queue of four entries. ``ainv_ldl`` is the head of that queue, which advances when the group's
row 15 is accepted. At most one group per context lies between the two points, so the queue never
fills. None of this changes the program, the occupancy or the latency.

Reciprocal and reciprocal square root
-------------------------------------

olm_recip and olm_rsqrt are pipelined units in the common library. Each takes one operand per
cycle, has a fixed latency and no stall, and carries a tag of type parameter ``tag_t`` alongside
the operand. Both use a 128-entry seed table and two Newton-Raphson steps, and every step below
truncates with an arithmetic right shift (floor). The seed tables are constant functions in
``olm_seed_pkg``, generated by ``scripts/olm_seed_tables.py``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``in_valid``, ``in_x``, ``in_tag``
     - in
     - 1, 24, ``tag_t``
     - operand ``x``, 1 to 2^24 - 1 (0 gives an unspecified mantissa)
   * - ``out_valid``, ``out_mant``, ``out_shift``, ``out_tag``
     - out
     - 1, 24, 5, ``tag_t``
     - result mantissa ``g`` in 2^23 to 2^24 - 1 and shift ``s``, ``LATENCY`` cycles later (9 for
       olm_recip, 11 for olm_rsqrt)

olm_recip has a parameter ``NORMALIZED``. When it is set, every operand must have bit 23 set, the
normalizing stage is left out, ``s`` is 0 and ``LATENCY`` is 8. The results are those of the
default unit for the same operand. The pivot units of olm_inv use this form. olm_rsqrt has the
same parameter. When it is set, every operand must lie in 2^22 to 2^24 - 1, the normalizing stage
is left out, ``s`` is 0 and ``LATENCY`` is 10. The power scale of olm_wform uses this form.

Reciprocal (olm_recip)
   ``s`` is the number of leading zeros of ``x`` in 24 bits, and ``f = x * 2^s`` lies in 2^23 to
   2^24 - 1. The result approximates ``1 / x = g * 2^(s - 47)``, and ``g = RECIP(f)`` is:

   .. code-block:: text

      i   = (f >> 16) - 128                            seed index, 0 to 127
      T   = floor((2^24 + 257 + 2i) / (2 (257 + 2i)))   = round(2^23 / (257 + 2i)), 15 bits
      e1  = 2^39 - f * T                                2 - F R0, LSB 2^-38
      r1  = (T * (e1 >> 14)) >> 13                      R1, LSB 2^-26
      e2  = 2^50 - f * r1                               2 - F R1, LSB 2^-49
      r2  = (r1 * (e2 >> 22)) >> 29                     R2, LSB 2^-24
      g   = min(r2, 2^24 - 1)

   Over all ``f`` the result is within 1.13 LSB of ``2^47 / f``.

Reciprocal square root (olm_rsqrt)
   ``u`` is half the number of leading zeros of ``x`` in 24 bits, rounded down, so
   ``f = x * 4^u`` lies in 2^22 to 2^24 - 1, and ``s = u``. The result approximates
   ``x^(-1/2) = g * 2^(s - 35)``, and ``g = RSQRT(f)`` is:

   .. code-block:: text

      i   = f >> 17                                     seed index, 32 to 127
      T   = (isqrt(floor(2^40 / (2i + 1))) + 1) >> 1    = round(2^19 / sqrt(2i + 1)), 16 bits
      e1  = 3 * 2^30 - ((f * T * T) >> 24)              3 - F Y0^2, LSB 2^-30
      y1  = (T * e1) >> 21                              Y1, LSB 2^-26
      q2  = (y1 * y1) >> 26                             Y1^2, LSB 2^-26
      e2  = 3 * 2^26 - ((f * q2) >> 22)                 3 - F Y1^2, LSB 2^-26
      y2  = (y1 * e2) >> 29                             Y2, LSB 2^-24
      g   = min(y2, 2^24 - 1)

   ``isqrt`` is the integer square root (largest integer whose square does not exceed the
   argument). Table entries 0 to 31 are never addressed and hold 0. Over all ``x`` the result is
   within 1.2 LSB of ``2^(35 - s) / sqrt(x)``.

Schedule
--------

The program has two kinds of operation. ``ELIM(j, p)`` applies elimination step ``j`` to the
rows ``2p`` and ``2p + 1`` that lie below row ``j``, and ``ACC(m, p)`` adds term ``m`` to rows
``2p`` and ``2p + 1`` of ``Z`` for the rows with ``i <= m``. There are 64 ELIM and 72 ACC
operations. The program (``olm_inv_prog_pkg``) is a constant table generated by
``scripts/olm_inv_sched.py``, a list scheduler that places one operation per slot by longest
remaining path, subject to the distances below. It fills 136 of 139 slots. The package holds one
program for each supported layer count, and the unit reads the one of ``num_layer``.

.. list-table::
   :header-rows: 1

   * - dependency
     - distance
   * - row written, then read by the same context
     - 3 slots (the write-back is 11 cycles after issue)
   * - row ``j`` final, then ``r_j`` used
     - 5 slots (two pivot stages, then olm_recip with 8 cycles, forwarded to the reader)
   * - row 0 accepted, then ``r_0`` used
     - 3 slots (a second pivot unit on the input path)
   * - last term of output pair ``p - 1``, then of pair ``p``
     - 1 slot

The pipeline of one operation, counted from its issue cycle, is:

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - -1
     - program lookup for the context that issues next
   * - 0
     - stall check, RAM read addresses
   * - 1
     - operand rows and coefficient sources selected, ``r`` read
   * - 2
     - coefficient product ``s * g``
   * - 3
     - coefficient sign, length search
   * - 4
     - coefficient shift, rounding, exponent limits, then ``c``, ``a`` and ``b`` registered in
       every lane
   * - 5
     - lane products of ``c`` with the upper and the lower 12 bits of each mantissa of ``b``
   * - 6
     - the partial products added into ``c * b``
   * - 7
     - alignment into the 76-bit window
   * - 8
     - sum
   * - 9
     - length search
   * - 10
     - shift, rounding, exponent limits
   * - 11
     - RAM write, first pivot stage, output row stage

Column step ``j`` therefore takes five slots (20 cycles) on the path from one pivot to the next,
and the chain of 15 steps ends near slot 114. The elimination rows that are off that path, and
the accumulation terms whose rows of ``X`` are already final, fill the remaining slots. The last
term of every pair waits for ``r_15``, so the output pairs leave from slot 124 onwards.

The program entry of a context is read in the cycle before its issue cycle. Its program counter
changes only in that issue cycle or when a group starts, and a start in the lookup cycle selects
slot 0. One coefficient feeds the 16 lanes of a row unit, so every lane registers its own copy
(with its ``a`` and ``b`` elements) before the multiply, and the coefficient unit ends in its
shift stage without an output register.

The storage is split by row so that one operation never meets a port conflict:

.. list-table::
   :header-rows: 1

   * - store
     - organization
     - use
   * - input rows
     - 16 RAMs (one per row) of 4 contexts x 912 bits
     - written as rows arrive (already in the internal format), read by step 0
   * - working rows
     - 15 RAMs (rows 1 to 15) of 4 contexts x 912 bits
     - ``S`` and then ``X``, read and written by ELIM, read by ACC
   * - inverse rows
     - 16 RAMs of 4 contexts x 912 bits
     - partial rows of ``Z``, read and written by ACC
   * - output pairs
     - eight RAMs of 32 x 259 bits (eight pairs per context), each an eighth of the entry's bits
     - normalized output rows, two per entry, with ``rob``, the pair number and two exponents,
       read again in every cycle that ``ainv`` is held, because the macro output is valid only
       in the cycle after a read
   * - pivots
     - flops
     - ``t_j`` and ``u_j`` (each numerator shifted to its top bit, with its exponent), ``r_j``
       and the pivot flags of every context
   * - operand delay lines (``a_pipe``, ``b_pipe``)
     - packed registers, three stages of three rows, then the input registers of each lane
     - the ``a`` rows and the ``b`` row wait there while the coefficients are formed

The row stores have 3,648 bits each, so the RAM wrapper keeps them in flops, and only the output
pair store is mapped to macros. The pivot stores are plain arrays, and ``t_j`` and ``u_j`` are kept
in separate arrays of 3,840 bits, because one array of both would exceed the flow's memory limit
of 4,096 bits. The operand delay lines are
declared as packed arrays, because Yosys infers a memory from an unpacked array of rows, and
``a_pipe`` alone would then be a memory of 7,296 bits. Elaborating olm_inv in Yosys
(``read_slang`` with ``SYNTHESIS`` and ``OLM_ASAP7``, then ``proc`` and ``memory_collect``)
finds no memory over 4,096 bits.

Every row keeps its own copy of the issuing context (the read address of its three stores) and
of the write-back context, and every eighth of the output pair store keeps its own copy of the
read pointers, the head pair state and the write address. One register would otherwise drive the
address pins of every store from a small cell, because synthesis sizes each module alone. The
copies are updated from the same next values as the registers they copy, and simulation
assertions check that they always agree.

Row 0 of ``X`` is constant, so it has no working RAM. A context is released when its last
operation issues, and its next group may then start at once, because the last operations read
nothing that the new group writes.

The last pair is written about ``1 + 4 * 138 + 11`` cycles after row 0 is accepted. The two
output stages, the output RAM and one cycle for the second row of the pair bring the latency to
the measured 569 to 572 cycles.

Configuration
-------------

The unit supports 2, 4, 8 and 16 layers (``num_layer``). Any other count stops elaboration with
an error, and so does a ``mant_w`` other than 24, the mantissa width of the internal format. With
``M`` layers the row units have ``M`` lanes each, a context holds ``M`` input rows, ``M - 1``
working rows and ``M`` inverse rows, and the output pair store holds ``M / 2`` pairs per context
(one pair in a region of two with two layers). The program schedules the same operations for
``M`` rows under the same slot distances, so its length sets the occupancy and the latency.

.. list-table::
   :header-rows: 1

   * - layers
     - operations
     - program slots
     - occupancy, every row offered at once
     - latency, ``ainv_ready`` high
   * - 2
     - 3
     - 9
     - 9 cycles per group
     - 49 to 52 cycles
   * - 4
     - 10
     - 20
     - 20 cycles per group
     - 93 to 96 cycles
   * - 8
     - 36
     - 42
     - 42 cycles per group
     - 181 to 184 cycles
   * - 16
     - 136
     - 139
     - 139 cycles per group
     - 569 to 572 cycles

The figures at 2 layers are those of ``test_inv_rate`` at ``CFG_REDUCED``, and those at 4 and 8
layers come from ``test_layers_rate`` (see Verification).

Special cases
-------------

A pivot below the threshold is flagged and the job continues. Two users on the same channel give
one pivot near the regularization. At an SNR of 10 dB and with 2 to 16 layers, the bit-accurate
model flags every one of 6,000 such groups at the reset threshold of 2^16, and the small pivot of
these groups is at most 42,383 x 2^-23 of its diagonal entry. The margin grows with the SNR. The
relative pivots of Rayleigh groups stay above 0.59 (4,996,476 x 2^-23 over 1,000 groups of each
Rayleigh class), far above the threshold. A line-of-sight group is flagged when two of its users
are as nearly dependent as a duplicated user at 10 dB, which happens in 60 of 1,000 ``los``
groups (condition numbers from 5 x 10^2). A pivot below 2^-23 of its diagonal entry is clamped to
that value, so the inverse is large in that direction but finite.

An input that is not positive semi-definite (a negative or zero diagonal, for example) is still
processed by the rules above and gives defined output bits. The exponent limits ``E_MIN`` and
``E_MAX`` give every input defined bits. A positive definite ``Ã`` is not expected to reach
them.

A reset (``rst_n``) empties the contexts, the command and response queues, the factor queue and
the output store.
Groups in flight are dropped without a response. ``a_ready`` and ``cmd_ready`` are low during
the reset and in the first cycle after it, and ``ainv_valid`` and ``rsp_valid`` are low until a
new group produces them.

Verification
------------

The testbench in ``dv/tests/inv`` drives olm_inv, one lane, olm_recip and olm_rsqrt with cocotb
on Verilator, with assertions on, and compares every output bit with the reference model
(``olm_model.inv``), which was written from this document. Gram matrices are formed from seeded
channels by the Gram model, so they have the rounding and identity block of olm_gram. It is run
with ``python -m pytest dv/tests/inv``. ``test_olm_inv`` runs the tests of olm_inv below at the
default configuration, and ``test_olm_inv_reduced`` runs them again at ``CFG_REDUCED`` (2 layers)
through the harness ``olm_inv_harness``, with the model at the same configuration
(``OLM_CFG=CFG_REDUCED``). ``test_olm_inv_layers`` builds the unit at 4 and 8 layers of the
default configuration (``olm_inv_harness`` with ``REDUCED`` at 0) and runs ``inv_layers_tb``, which compares the
leading rows and columns of the model's result at 16 layers. The padded rows meet the leading rows
only through coefficients that are exactly zero, which leave a row unchanged, so these are the
same bits. ``test_layers_model`` runs 16 groups of every layer count up to the unit's with gaps
and backpressure, and ``test_layers_rate`` measures occupancy and latency as ``test_inv_rate``
does.

Every test also checks ``ainv_ldl`` on every group. It must be held over the group's 16 rows, and
every pivot mantissa must have bit 23 set. For the channel groups (``equal``, ``spread``, ``los``
and ``colocated``), ``L D L^H`` formed in float64 from the factors must match the leading block of
``Ã`` within a relative Frobenius error of 10^-5. ``test_inv_model`` fails unless at least 12
groups were checked in this way. The bits of the factors are not yet compared with the model,
which does not give them.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``test_inv_model``
     - 24 groups with 20 dB power spread, equal power, nearly colocated users, two users on one
       channel or line of sight, layer counts 1 to 16, gaps between rows, random ``ainv_ready``
       and ``rsp_ready``
     - output mantissas, ``rexp``, ``rob``, ``row``, ``last`` and the response against the model,
       error against a float64 inverse below -60 dB for the spread, equal and line-of-sight
       groups, at least one flagged pivot
   * - ``test_inv_threshold``
     - ``pivot_thr`` of 2^22 and of 0
     - as above
   * - ``test_inv_hermitian``
     - Hermitian inputs that are not positive definite, with zero and negative diagonals and
       exponents that reach ``E_MAX``
     - as above
   * - ``test_inv_stall``
     - ``ainv_ready`` high 3% and ``rsp_ready`` high 1% of cycles
     - as above, four groups in flight
   * - ``test_inv_rate``
     - 16 groups with every row offered at once, then 12 groups offered every 160 cycles
     - occupancy at most 160 cycles per group, latency at most 640 cycles, latency spread at most
       three cycles, no paced group refused
   * - ``test_inv_reset``
     - reset after 300 cycles of traffic (scaled with the layer count), then rows and a command
       from the first cycle after it
     - no ready and no valid output in reset, the next groups as above
   * - ``test_lane_fma``
     - one lane alone, 3,842 operand triples: random values over the whole exponent range, and
       sums whose rounding reaches 2^23 or leaves -2^22 as the largest part, at exponents up to
       ``E_MAX``
     - ``y`` against ``F`` of the model, at least 20 results with a carry into the exponent
   * - ``test_olm_recip``, ``test_olm_rsqrt``
     - about 4,800 operands, including both ends of every seed interval
     - mantissa and shift against the model, fixed latency, tag carried
   * - ``test_olm_recip_normalized``
     - the 1,861 operands of that set with bit 23 set
     - as above, with ``NORMALIZED`` set

The proof in ``formal/inv/inv.sby`` (run by ``make formal``) shows that the check of ``r_0``
never stalls an operation. ``r_0`` is written 12 cycles after row 0 is accepted, and the first
operation that reads it issues 13 to 16 cycles after, at slot 3. The proof reads olm_inv in a
wrapper that leaves every output open, so only the control that the properties depend on is kept
and the datapath is dropped. Its properties are clocked assertions of one expression each, placed
in olm_inv under ``FORMAL``, and ``a_r0_wait`` states the same rule as a concurrent assertion for
the testbench.

.. list-table::
   :header-rows: 1

   * - task
     - method
     - properties
   * - ``prove``
     - k-induction with smtbmc and yices, depth 20
     - ``f_r0_wait``: an operation that needs ``r_0`` finds it written. Helpers ``f_in_row``
       (no row is pending between groups) and ``f_r0_age`` (``r_0`` is written 12 cycles after
       the group starts, counted by a formal-only age per context that saturates at 15)
   * - ``cover``
     - bounded, depth 32
     - an elimination step with pivot 0 issues (reached at step 18)

The induction depth must exceed the saturation age, so that the start of every group younger than
15 cycles lies inside the induction window. The program table is read as logic (``proc -norom``),
because a ROM would hold arbitrary contents in the induction step. With ``r_0`` delayed by two more
cycles (tried on a copy of olm_inv) the proof fails.

The unit is too large to be synthesized whole. Its lane, pivot unit and coefficient unit have
been synthesized alone at the slow corner, and the results are in the synthesis and timing
document, section Unit results.

