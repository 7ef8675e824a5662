Gram engine
===========

olm_gram forms the regularized Gram matrix of one group, normalizes it to 32-bit mantissas with
one block exponent, and passes it to olm_inv as 16 full Hermitian rows. An uplink job forms
``A = H^H H + r I`` from the 64 x L channel, and a downlink job forms ``A = S S^H + alpha I`` from
the L x 64 downlink channel. Both use the same datapath, because in the stored layout the
downlink matrix is the element-wise conjugate of the uplink one. The unit has 64 complex
multipliers. Every cycle of the compute phase they form one entry of the upper triangle over all
64 antennas, and a pipelined adder tree reduces the 64 products exactly. The 136 entries of a
group therefore take 136 cycles, whatever the direction, the data and the layer count.

A group moves through three stages, each of which can hold a different group:

#. Load. The group's 32 H rows are read from olm_hbuf into one half of a double-buffered local
   copy of H (eight 1R1W RAMs of 32 x 256 bits, four per antenna half).
#. Compute. The 16 diagonal entries are formed first, then the off-diagonal entries row by row.
   The block exponent is chosen as soon as the last diagonal leaves the adder tree, and every
   entry is normalized as it leaves the tree and written to a result buffer. The tree adds four
   operands per stage in its first two stages and two in its last two. It delivers the imaginary
   part negated, and the normalizer negates it back for an uplink entry only, which forms the
   downlink conjugate at no cost.
#. Output. Each of the two result buffers holds one group's A with its block exponent. The
   off-diagonal mantissas are kept in 16 column RAMs of 32 x 64 bits (1R1W), each entry written
   at its own position and at its conjugate position in the same cycle, and the diagonal in flops.
   A row is read from all 16 column RAMs at once. The rows are sent to olm_inv in order, and the
   response goes to olm_seq.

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
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - ``olm_cfg#(CFG)::gram_cmd_t``
     - one command per group, in issue order
   * - ``rsp_valid``, ``rsp_ready``, ``rsp``
     - out, in, out
     - ``olm_cfg#(CFG)::gram_rsp_t``
     - job number and block exponent, one per command, held until accepted
   * - ``hb_req_valid``, ``hb_req_ready``, ``hb_req_addr``
     - out, in, out
     - ``hbuf_aw``
     - H buffer read request
   * - ``hb_rsp_valid``, ``hb_rsp_data``
     - in, in
     - 1, ``ant_beat_w``
     - read data, two cycles after the request handshake
   * - ``a_valid``, ``a_ready``, ``a``
     - out, in, out
     - ``olm_cfg#(CFG)::arow_t``
     - rows of the normalized A, 16 per group, groups in issue order

The parameter ``CFG`` (``cfg_t``) sets every size, and the widths in the table are fields of
``olm_sizes(CFG)``. This document describes the default configuration. Other configurations are
covered under Configuration.

Normal operation
----------------

A command is accepted when its group can enter the load stage, that is while one half of the
local H copy is free and no other group is loading. The load stage requests rows
``hslot * 32 + 0`` to ``hslot * 32 + 31`` in order. Row ``2j + h`` holds antennas ``32h`` to
``32h + 31`` of layer ``j``, which for the uplink is column ``j`` of the 64 x L channel and for
the downlink row ``j`` of the L x 64 channel. A refused request is repeated in the next cycle, so
olm_ingress writes can delay the load but never reorder it.

Each of the eight H RAMs has its own write enable, write address, read enable and read address
registers, and the write data register is shared. The write registers take a read response one
cycle after it arrives, and the read registers are loaded from the next state of the compute
sequence. A row written in this way still lands before the first read of its half, which comes
two cycles after ``load_done`` at the earliest. Every column RAM of the result buffers has its own
read address register, and the pointers ``load_ptr`` and ``compute_ptr`` have a copy each for the
field registers of the two halves. Synthesis keeps every copy and every original, because it would
otherwise merge a register into its copy and leave one small driver for all the loads.

The compute stage starts a group when its H is loaded, the previous group has finished its 136
compute cycles, and a result buffer is free. It then runs for 136 cycles without a stall. The
output stage offers row 0 of a result buffer once all 136 entries are written, and offers the
response at the same time. A result buffer is released when its 16 rows and its response have both
been accepted.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - compute cycles per group
     - 136
   * - occupancy (start to start, H loaded in time, both consumers ready)
     - 136 cycles
   * - latency, command handshake to response with no refused H request
     - 185 cycles (load 34, compute and normalization 151)

Arithmetic
----------

Every rule below fixes output bits. The results do not depend on the schedule, because all sums
are exact integers.

Let ``L`` be the command's ``layers`` (0 to 16) and ``h_c[a]`` the 16-bit complex sample of layer
``c`` at antenna ``a`` as read from the H buffer, for ``c < L``. Samples of layers ``c >= L`` are
stale and are never used. The rules are the same for both directions except for the sign of the
imaginary part of the sums.

Gram sums
   For ``0 <= i <= j < L``, an uplink command (``dir`` 0) forms
   ``S[i][j] = sum over a = 0..63 of conj(h_i[a]) * h_j[a]`` and a downlink command (``dir`` 1)
   forms ``S[i][j] = sum over a = 0..63 of h_i[a] * conj(h_j[a])``, both exactly. The two differ
   only in the sign of the imaginary part. Each component of ``S`` is at most 2^37 in magnitude,
   and the diagonal is real and non-negative.

Regularization
   ``r = mant * 2^exp`` from ``reg_val`` (``ufloat16_t``), an integer below 2^42. For the uplink
   it is the noise variance, and for the downlink it is ``alpha`` (``dl_reg`` of the allocation).
   It is added to each diagonal entry ``S[k][k]`` with ``k < L``. The sums are held in 48-bit
   signed registers, which never overflow.

Block exponent
   ``D`` is the largest regularized diagonal entry ``S[k][k] + r`` over ``k < L``, and 0 when ``L``
   is 0. With ``n`` the bit length of ``D`` (the smallest ``n`` with ``D < 2^n``), the block
   exponent is ``bexp = max(n, 1) - 23``, which lies in -22 to 20. Because ``A`` is Hermitian and
   positive semi-definite, no component of any entry exceeds ``D`` in magnitude.

Normalization
   The mantissa LSB is ``2^(bexp - 8)``, so that the normalized matrix keeps eight bits below the
   24-bit precision of the inversion. This keeps the entries of users 20 dB below the strongest
   one at full 24-bit precision when olm_inv converts them to floating point. With
   ``f = bexp - 8``, each component ``x`` (real and imaginary part) of each entry with
   ``i <= j < L`` becomes the mantissa ``sat32((x + 2^(f-1)) >> f)`` when ``f > 0`` and
   ``x * 2^-f`` when ``f <= 0``. The shift is arithmetic, so the rounding is round half up (ties
   towards plus infinity). ``sat32`` clamps to the symmetric range -(2^31 - 1) to 2^31 - 1. It can
   only act on a component that rounds up to 2^31. The largest diagonal mantissa therefore lies in
   2^30 to 2^31 - 1.

Identity block
   For ``k >= L`` the diagonal mantissa is 2^30, which is 0.5 in the normalized matrix. Every
   other entry in a row or column at or above ``L`` is zero. The identity block does not take part
   in the choice of ``bexp``.

Lower triangle
   The entry ``(j, i)`` with ``i < j`` is the complex conjugate of the normalized entry ``(i, j)``
   (real part equal, imaginary part negated). The output is therefore exactly Hermitian, and every
   diagonal mantissa has a zero imaginary part.

Output format
   Row ``k`` of ``arow_t`` carries the 16 mantissas of row ``k`` of the normalized matrix, element
   ``c`` with its real part in ``data[64c+31:64c]`` and its imaginary part in
   ``data[64c+63:64c+32]`` (1,024 bits). The true matrix is ``A = mant * 2^(bexp - 8)`` in units
   of the H LSB squared, and ``bexp`` is returned in the response. The normalized matrix
   ``mant * 2^-31`` is ``A * 2^-(bexp + 23)`` and lies below 1.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``rsp.rob``
     - ``cmd.rob``
   * - ``rsp.bexp``
     - block exponent, -22 to 20
   * - ``a.rob``
     - ``cmd.rob``
   * - ``a.row``
     - 0 to 15 in order
   * - ``a.last``
     - 1 on row 15
   * - ``a.data``
     - row of normalized mantissas as above

Configuration
-------------

With ``N`` antennas (``num_ant``) and ``M`` layers (``num_layer``), a group has ``2M`` H rows of
``N/2`` antennas each, ``M (M + 1) / 2`` entries and as many compute cycles, and ``M`` rows of
``arow_t``. The local H copy holds ``2 x 2M`` rows in eight RAMs, four per antenna half, each
``N/8`` samples wide, and the result buffers hold ``2M`` entries in each of ``M`` column RAMs. The adder tree keeps its four stages
for every antenna count, with fan-ins of at most 4, 4, 2 and 2, and a stage whose inputs are
already summed only registers them. ``N`` must be a power of two from 4 to 64 and ``M`` one of 2,
4, 8 and 16, and any other value stops elaboration with an error. The identity block, the layer
count check and the row numbers follow ``M`` in place of 16.

With two layers the diagonal pass takes longer than the single off-diagonal entry, so the result
buffer is marked full one cycle later, once its last diagonal mantissa is written. With four or
more layers the off-diagonal entries always finish last.

The testbench in ``dv/tests/gram`` runs its tests at the default configuration
(``test_olm_gram``), at ``CFG_REDUCED`` (8 antennas, 2 layers) through the harness
``olm_gram_harness`` with the model at the same configuration (``test_olm_gram_reduced``), and at
4 and 8 layers of 64 antennas through the same harness with ``REDUCED`` at 0
(``test_olm_gram_layers``). The runs at 4 and 8 layers compare the leading rows and columns of the model's result at the default
configuration, which are the same bits, because the model pads a smaller layer count with the
identity block.
Every run is bit for bit. ``test_gram_rate`` measured these figures:

.. list-table::
   :header-rows: 1

   * - configuration
     - compute cycles per group
     - response interval, back to back
     - latency, command to response
   * - 8 antennas, 2 layers
     - 3
     - 7 and 14 cycles alternately
     - 25 cycles
   * - 64 antennas, 4 layers
     - 10
     - 11 and 19 cycles alternately
     - 35 cycles
   * - 64 antennas, 8 layers
     - 36
     - 36 cycles
     - 69 cycles
   * - 64 antennas, 16 layers
     - 136
     - 136 cycles
     - 185 cycles

Reset
-----

``rst_n`` clears every stage, result buffer and queue, and a group in flight is lost. The unit
accepts no command while ``rst_n`` is asserted or in the first cycle after it is released, and
``hb_req_valid``, ``rsp_valid`` and ``a_valid`` are low during reset. H read data that arrive after
a reset for a request made before it are not allowed (olm_hbuf is reset with the unit).

Assertions
----------

The module checks that ``cmd``, ``rsp`` and ``a`` are held while valid and not ready, that the
layer count is at most ``num_layer``, that H read data arrive only for an outstanding request, that the
result buffers never overflow, and that every copy of a pointer or read address equals the
register it copies.

The reset values of ``half_dir`` and ``run_half`` are never read. A start reads ``half_dir`` of a
half that a command has loaded since reset, and ``run_half`` is read only while ``run`` is set,
which a start loads. ``formal/gram`` proves both by k-induction at depth 4 on the default
configuration, assuming that the H buffer answers only during a load, and the same properties run
as assertions in simulation. The assumption is needed for ``half_dir`` alone. The loader counts
answers that arrive while no load runs, so enough of them mark a free half loaded, and the next
start reads the reset value of its ``half_dir``.
