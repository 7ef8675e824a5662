Weight formation
================

olm_wform turns the inverse from olm_inv and the group's channel into the 17 weight rows that
olm_wstore publishes. For the uplink it forms ``W = A^-1 H^H`` (16 x 64), gives each layer row its
own exponent and packs it into 16-bit weights, and computes per layer the MMSE unbiasing gain, the
post-detection noise variance and the scale and shift that olm_ulapply applies. It has 128
complex multipliers, arranged as 64 antennas by two layers of H. A weight row takes eight cycles
and a group 128 cycles, whatever the data and the layer count.

A group moves through four stages:

#. Input. A FORM command waits in a four-entry queue until one half of the double-buffered local
   copy of H is free, and the group's 32 H rows are then read from olm_hbuf into it (four 1R1W
   RAMs of 16 x 1,024 bits, split by layer parity and antenna half). The 16 rows of ``A^-1`` are
   taken from olm_inv into one half of a double-buffered row store (a 1R1W RAM of 32 x 768 bits,
   with the row exponents in flops). Both halves are filled in issue order.
#. Compute. In cycle ``p`` (0 to 7) of row ``k`` the multipliers form
   ``A^-1[k][c] * conj(H[a][c])`` for ``c = 2p`` and ``c = 2p + 1`` and all 64 antennas, and 64
   48-bit accumulators sum them.
#. Packing. Each finished row is held in a row register for eight cycles. Its exponent is chosen
   from the OR of all component magnitudes, and 16 weights per cycle are rounded into a row that
   is written to the result buffer. A serial pipeline computes the row's gain, noise variance,
   scale and shift with one olm_recip.
#. Result. Two result buffers hold formed groups until COMMIT or DISCARD. The weight rows are in
   one 1R1W RAM of 32 x 2,048 bits, and the sideband entries and the FORM command in flops. A
   COMMIT streams one buffer to olm_wstore. A row that ``cm_row_ready`` holds back is read again
   in every cycle, because the macro output is valid only in the cycle after a read.

The H loader is the one of olm_gram (``olm_gram_load``), so the file list of olm_gram must be
read before that of olm_wform.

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
   * - ``ctrl``
     - in
     - ``ctrl_t``
     - run-time control (not used by the uplink)
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``wform_cmd_t``
     - FORM, COMMIT and DISCARD commands in issue order
   * - ``rsp_valid``, ``rsp_ready``, ``rsp``
     - out, in, out
     - ``wform_rsp_t``
     - one response per command, held until accepted
   * - ``ainv_valid``, ``ainv_ready``, ``ainv``
     - in, out, in
     - ``ainv_row_t``
     - rows of ``A^-1``, 16 per group, groups in issue order
   * - ``hb_req_valid``, ``hb_req_ready``, ``hb_req_addr``
     - out, in, out
     - ``HBUF_AW``
     - H buffer read request
   * - ``hb_rsp_valid``, ``hb_rsp_data``
     - in, in
     - 1, ``ANT_BEAT_W``
     - read data, ``HBUF_RD_LAT`` cycles after the request handshake
   * - ``cm_hdr_valid``, ``cm_hdr_ready``, ``cm_hdr``
     - out, in, out
     - ``commit_hdr_t``
     - commit header
   * - ``cm_row_valid``, ``cm_row_ready``, ``cm_row``
     - out, in, out
     - ``commit_row_t``
     - the 17 rows of a commit
   * - ``cm_done_valid``, ``cm_done_status``
     - in, in
     - 1, ``commit_status_e``
     - end of a commit, published or timed out

The command and response types are the type parameters ``cmd_t`` and ``rsp_t`` (defaults
``wform_cmd_t`` and ``wform_rsp_t``).

Commands and responses
----------------------

.. list-table::
   :header-rows: 1

   * - op
     - action
     - response ``status``
     - response time
   * - ``WF_FORM``
     - form the weights of the group from the next ``A^-1`` and the H slot ``hslot``, using
       ``layers``, ``reg_val``, ``bexp``, ``group``, ``pivot_flag`` and ``pivot_mask``; keep the
       header fields ``group``, ``ver``, ``prev_ver``, ``slot`` and ``symbol`` with the result
     - ``WF_OK``
     - when the 17 rows are in a result buffer
   * - ``WF_COMMIT``
     - write the oldest result buffer to olm_wstore and free it
     - ``WF_PUBLISHED`` or ``WF_TIMEOUT`` (``cm_done_status`` ``CM_PUBLISHED`` or ``CM_TIMEOUT``)
     - after ``cm_done_valid``
   * - ``WF_DISCARD``
     - free the oldest result buffer without writing it
     - ``WF_DROPPED``
     - at once

The response carries the command's ``rob`` and ``op``. FORM responses come in FORM order, and
COMMIT and DISCARD responses in their own order. Between the two kinds the order is free. A
COMMIT or DISCARD must name the oldest formed group (its ``rob`` is checked by an assertion), and
the header fields of a COMMIT are taken from the FORM command, not from the COMMIT.

FORM commands enter a four-entry queue, and COMMIT and DISCARD commands a separate two-entry
queue, so a FORM that waits for a result buffer never blocks the COMMIT that frees one.
``cmd_ready`` is high while the queue of the offered command has room. olm_seq must keep at most
four FORM commands outstanding (sent and not answered); then a FORM is always accepted at once.

Normal operation
----------------

A FORM leaves its queue when a half of the local H copy is free, and its 32 H rows are requested
in order, repeated while refused. Rows of ``A^-1`` are accepted whenever a half of the row store
is free, and are matched to FORM commands in order. The compute stage starts a group when its H
and all 16 rows of its ``A^-1`` are present, the previous group has finished its 128 compute
cycles and a result buffer is free. It then runs for 128 cycles without a stall. The FORM
response is queued when the sideband entry of the last layer has been written. The FORM response
queue has one entry per result buffer, so it never refuses a response.

A COMMIT offers the header first. After the header handshake the 17 rows of the oldest result
buffer are offered in order (``row`` 0 to 16, ``last`` on row 16), one per cycle while
``cm_row_ready`` is high. The unit then waits for ``cm_done_valid``, frees the buffer and queues
the response. A DISCARD frees the oldest result buffer and queues its response in the next cycle.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - compute cycles per group
     - 128
   * - occupancy (start to start, inputs present, a result buffer free)
     - 128 cycles
   * - latency, FORM handshake to FORM response, ``A^-1`` present and no refused H request
     - 190 cycles (load 34, compute 128, packing and sideband 28)
   * - COMMIT, header handshake to the last row with ``cm_row_ready`` high
     - 17 cycles

Arithmetic
----------

Every rule below fixes output bits. All sums are exact integers, so the results do not depend on
the schedule.

Inputs
   ``L`` is the command's ``layers`` (0 to 16), ``r = mant * 2^exp`` its ``reg_val`` (the uplink
   noise variance in units of the H LSB squared), and ``bexp`` its block exponent from olm_gram.
   ``h_c[a]`` is the 16-bit complex sample of layer ``c`` at antenna ``a`` (layer ``c`` is column
   ``c`` of H), used for ``c < L`` and taken as zero for ``c >= L``. Row ``k`` of ``A^-1`` carries
   24-bit complex mantissas ``m_k[c]`` and the exponent ``rexp_k``. Since
   ``A^-1 = Ã^-1 * 2^-(bexp + 23)``, the true element is
   ``A^-1[k][c] = m_k[c] * 2^(rexp_k - 46 - bexp)``.

Weight sums
   For ``k < L`` and every antenna ``a``,
   ``g_k[a] = sum over c = 0..15 of m_k[c] * conj(h_c[a])``, formed exactly. Each component is
   at most 2^43 in magnitude and is held in 48 bits.

Row exponent
   ``M_k`` is the largest magnitude of any real or imaginary part of ``g_k[a]`` over the 64
   antennas, ``n_k`` the bit length of ``max(M_k, 1)``, and ``t_k = n_k - 15`` (-14 to 29).

Weights
   Each component ``x`` of ``g_k[a]`` becomes ``q = sat16((x + 2^(t_k-1)) >> t_k)`` when
   ``t_k > 0`` and ``q = x * 2^-t_k`` when ``t_k <= 0``, with an arithmetic shift (round half
   up). ``sat16`` clamps to -32768 to 32767 and can only act on a component that rounds up to
   2^15. Then ``W[k][a] = q_k[a] * 2^E_k`` with ``E_k = t_k + rexp_k - 46 - bexp``. Row ``k``
   holds ``q_k[a]`` for ``a`` = 0 to 63, element ``a`` with I in ``data[32a+15:32a]`` and Q in
   ``data[32a+31:32a+16]``. Rows ``k >= L`` are zero.

Residual
   ``d_k = max(Re m_k[k], 0)`` and ``P_k = mant * d_k`` (below 2^34). With
   ``s_k = exp + rexp_k - 14 - bexp``, the fixed-point value of ``nu_k = r * [A^-1]_kk`` with 32
   fraction bits is ``v_k = P_k * 2^s_k`` when ``s_k >= 0`` and ``v_k = (P_k + 2^(-s_k-1)) >> -s_k``
   (round half up) when ``s_k < 0``, limited to at most 2^32.

Bias factor
   ``u_k = max(2^32 - v_k, 2^16)`` is ``mu_k = 1 - nu_k`` with 32 fraction bits. The lower limit
   guards a clamped pivot: ``mu_k`` never falls below 2^-16, so the gain never exceeds 2^16.
   ``w_k = 2^32 - u_k`` is ``1 - mu_k`` after that limit.

Reciprocal
   ``z_k`` is the bit length of ``u_k`` minus one (16 to 32), and the 24-bit normalized mantissa
   is ``f_k = floor(u_k * 2^(23 - z_k))``, in 2^23 to 2^24 - 1. ``y_k = RECIP(f_k)`` is the
   mantissa that olm_recip returns for ``f_k`` (its shift is 0), as defined in the inversion
   document, section Reciprocal and reciprocal square root. It lies in 2^23 to 2^24 - 1 and
   approximates ``2^47 / f_k``, so the gain is ``G_k = 1 / mu_k = y_k * 2^(8 - z_k)``.

Gain and noise variance
   ``gain_k`` is the pfloat16 code of ``y_k * 2^(8 - z_k)``, and ``nvar_k`` is the pfloat16 code
   of ``w_k * y_k * 2^(-24 - z_k)``, which is ``(1 - mu_k) / mu_k = 1/mu_k - 1``. The product
   ``w_k * y_k`` is exact (57 bits). Both are encoded from their exact values by the pfloat16
   rule below.

Scale and shift
   ``scale_k = (y_k + 2^8) >> 9``, in 2^14 to 2^15 (16 bits, unsigned), and
   ``shift_k = z_k - 27 - E_k``, limited to 0 to 63. Then ``scale_k * 2^-shift_k`` approximates
   ``2^(E_k + 10) * G_k``, so olm_ulapply outputs the unbiased estimate of layer ``k`` with a
   unit-power symbol at 2^10. The limit on ``shift_k`` only acts for weights far outside the range
   of 16-bit antenna data.

pfloat16 encoding
   A value ``V > 0`` is encoded as the nearest ``(1 + frac/1024) * 2^(exp - 32)``, ties rounded
   up (away from zero). A mantissa that rounds to 2 becomes 1 with the exponent one higher. A
   result with ``exp`` below 1 is encoded as zero (all bits 0), and one with ``exp`` above 63 as
   the largest code (``exp`` 63, ``frac`` 1023). ``V = 0`` is encoded as zero.

Layers at or above ``L`` get zero weights and a zero sideband entry (scale, shift, gain and noise
variance 0).

Sideband row
------------

Row 16 of a group is ``ul_side_row_t``. Bits not listed are zero.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - value
   * - ``64k+15 : 64k``
     - ``layer[k].nvar``
     - ``nvar_k`` (pfloat16)
   * - ``64k+31 : 64k+16``
     - ``layer[k].gain``
     - ``gain_k`` (pfloat16)
   * - ``64k+47 : 64k+32``
     - ``layer[k].scale``
     - ``scale_k``
   * - ``64k+53 : 64k+48``
     - ``layer[k].shift``
     - ``shift_k``
   * - ``1039 : 1024``
     - ``grp.pivot_mask``
     - ``pivot_mask`` of the FORM command
   * - ``1046 : 1040``
     - ``grp.group``
     - ``group`` of the FORM command
   * - ``1051 : 1047``
     - ``grp.layers``
     - ``L``
   * - ``1052``
     - ``grp.pivot_flag``
     - ``pivot_flag`` of the FORM command

The commit header is ``dir``, ``group``, ``ver``, ``prev_ver``, ``slot`` and ``symbol`` of the FORM
command.

Reset
-----

``rst_n`` clears every queue, stage and result buffer, and groups in flight are lost. The unit
accepts no command and no ``A^-1`` row while ``rst_n`` is asserted or in the first cycle after it
is released. ``hb_req_valid``, ``rsp_valid``, ``cm_hdr_valid`` and ``cm_row_valid`` are low during
reset. A commit cut by a reset leaves olm_wstore with a header and part of the rows, which is why
olm_wstore is reset with the unit.

Downlink
--------

The downlink precoder ``P = H^H A^-1`` with its per-antenna power scale is not built in this
release. An assertion checks that every FORM command is an uplink command, and ``ctrl`` is
unused.

Assertions
----------

The module checks that its outputs are held while valid and not ready, that every FORM is an
uplink command, that a COMMIT or DISCARD arrives only with a formed group and names the oldest
one, that ``A^-1`` rows arrive in row order with the ``rob`` of their FORM command, that
``cm_done_valid`` comes only during a commit, and that no queue or buffer overflows.
