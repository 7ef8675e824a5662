Design review
=============

The architecture plan was worked through with concrete cases before design work started, and a
second set of cases was found later by reading the plan against the requirements. Each case below
held for the plan as it then stood. The table gives the fix that the design carries and the tests
or runs that show the fixed behaviour. Test names are cocotb tests, or the pytest tests that run
a whole testbench, in the folder given (``dv/tests/<folder>``), and proofs are SymbiYosys tasks in
``formal/``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A downlink job issued between uplink jobs is overtaken at every unit by younger uplink jobs,
       which fill both held weight-formation buffers while the downlink job is the reorder head.
       Nothing moves again, the H slots fill and every later CE group is dropped.
     - high (deadlock)
     - Priority is applied only at issue. olm_gram and olm_inv take commands in issue order,
       olm_wform takes the FORMs of each direction in issue order, and a FORM is sent only while
       a result buffer is free for it. A downlink job is issued only when no uplink job is
       posted (or the posted ones wait for the uplink credit beside an uplink COMMIT held for 64
       cycles or more, P9), olm_gram has no queued command, and fewer downlink jobs are in flight
       than ``DL_INFLIGHT`` allows.
     - ``seq``: ``mixed_random``, ``downlink_burst``, ``downlink_issue_rule``,
       ``full_rate_uplink_with_downlink``; ``formal/seq`` tasks ``prove`` (retire order) and
       ``dl_prove`` (downlink issue rule)
   * - R2
     - The CE of a DMRS or SRS in the last symbols of a slot arrives after the next slot's first
       beat has swapped the allocation, and was dropped as late in every slot.
     - high (missed target)
     - olm_alloc keeps the outgoing active table as the previous table. A CE group reads the table
       of its own slot and is late only when older than the previous table.
     - ``ingress``: ``ce_lookup_at_boundary``; ``top``: ``review_r2_late_ce``
   * - R3
     - A downlink prefetch reads part of a group while a commit of the same group rewrites its
       rows, and precodes with a mixed matrix and the old scale, unflagged.
     - high (silent corruption)
     - 75 physical slots for 69 groups. A commit writes a free slot and publishes pointer and
       version in one cycle, a prefetch latches the pointer at its start, and an old slot is
       freed only when no prefetch holds it.
     - ``wstore``: ``commit_meets_prefetch`` (48 relative timings, both directions),
       ``free_list_pressure``; ``formal/wstore`` tasks ``prove`` and ``data`` (uplink), and
       ``formal/wstore/wstore_dl.sby`` task ``prove`` (downlink, row T1)
   * - R4
     - First slot after reset, DMRS in symbol 2. The hold on each uplink commit ended only with a
       successful prefetch for that symbol, which cannot succeed with nothing stored, so the head
       job was held for a whole symbol and 53 CE groups were dropped.
     - high (self-sustaining loss)
     - The hold ends when an occurrence of the group or of a higher group begins in the DMRS
       symbol, when the reader has moved past that symbol, or at once when the published version
       is not the one the symbol's data need.
       Only the publication waits, the rows are written.
     - ``wstore``: ``hold_first_beat``, ``hold_moved_past``, ``hold_stale``, ``hold_history``,
       ``hold_timeout``; ``formal/wstore`` task ``prove``; ``top``: ``review_r4_first_slot``,
       ``test_top_hold``
   * - R5
     - The prefetch for symbol 0 of slot n+1 read slot n's DMRS mask, so with type-B DMRS in
       symbol 0 of slot n and DMRS {2, 11} in slot n+1 group 0 of symbols 1 and 2 was output as
       missing although its weights were stored.
     - medium
     - The required version of a beat is computed from the table of the beat's own slot and the
       table of the slot before it, and checked again at the group's first beat.
     - ``ingress``: ``ul_versions_across_slots``; ``top``: ``review_r5_type_b``
   * - R6
     - A reset ending in mid-symbol made ingress count the next beat (second half of subcarrier
       1,000) as subcarrier 0, first half, and pair halves of two subcarriers for the rest of the
       symbol, unflagged.
     - high (unflagged wrong outputs)
     - ``s_ul_ant`` tuser carries subcarrier and half. Ingress tags from tuser, checks the
       sequence, and after a reset or a lone second half waits for the next first-half beat.
     - ``ingress``: ``reset_in_mid_symbol``, ``ul_framing_errors``; ``top``:
       ``review_r6_second_half_first``, ``rst_n_mid_traffic``
   * - R7
     - The olm_inv column recurrence is about 13 ns of logic, more than the four cycles that a
       four-way interleave gives one group per step.
     - medium (wrong figure, target kept)
     - A column step spans five program slots (20 cycles) on the pivot chain. The fixed program
       of 139 slots gives one group per 139 cycles with four in flight and at most 572 cycles of
       latency.
     - ``inv``: ``test_inv_rate`` (occupancy and latency measured)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - After a short symbol or a jump, the prefetched buffer holds another group's weights whose
       version also matches the next group's requirement, and that group is detected with them.
     - high (unflagged wrong outputs)
     - Each loaded weight buffer carries its group number. At a group's first beat the weights
       are used only when the number matches the beat's group. The downlink rule is fixed in the
       microarchitecture document.
     - ``ulapply``: ``detection_and_prefetch``; ``top``: ``short_symbol_and_jump``
   * - S2
     - Sixteen downlink CE groups back to back take every H slot, and the next uplink DMRS group
       is dropped.
     - high (missed target)
     - Each direction can hold at most eight of the 16 H slots. A downlink group takes a slot
       only while fewer than eight downlink groups hold one.
     - ``ingress``: ``dl_ce_reservation``; ``top``: ``dl_burst``
   * - S3
     - A limit of four downlink jobs in flight cannot keep up with a full SRS symbol, and about
       nine groups per SRS occasion are dropped.
     - medium
     - ``DL_INFLIGHT`` resets to 8, and a full-rate SRS symbol keeps up at 7.
     - ``seq``: ``full_rate_srs``, ``full_rate_srs_limit_7``; ``regs``:
       ``reset_values_and_first_access``
   * - S4
     - Two uplink jobs in consecutive groups are formed before the hold of the first COMMIT is
       seen, and a third reaches its FORM. With FORM commands in INV order (S7), the third waits
       for an uplink buffer and every later FORM waits with it, so the downlink stops until the
       hold is decided.
     - high (missed target)
     - olm_seq issues an uplink job only while fewer than six uplink jobs are in flight, and
       olm_wform keeps six result buffers for the uplink and two for the downlink. Every uplink
       job that reaches its FORM then finds a buffer while the commits ahead of it are held, so
       the FORM commands, which follow the INV order, never wait for the uplink. Later uplink
       jobs wait at issue in their H slots (P8, P9).
     - ``seq``: ``downlink_beside_held_commit_one_behind``, ``downlink_beside_held_commit``,
       ``downlink_beside_two_formed_uplink_jobs``, ``downlink_beside_six_held_uplink_buffers``,
       ``uplink_credit``; ``top``: ``dl_mixed_beside_held_ul``; ``formal/seq`` tasks
       ``port_prove`` and ``prove`` (credit and buffer limits)
   * - S5
     - An uplink job posted during the hold takes the second uplink buffer in the same way.
     - high (missed target)
     - Fixed as S4.
     - ``seq``: ``downlink_beside_held_commit``, ``downlink_beside_six_held_uplink_buffers``
   * - S6
     - A soft reset withdraws ``tvalid`` from an output beat that the receiver has not accepted.
     - high (protocol violation)
     - The final output register of each stream is under the system reset only and holds an
       offered beat until it is accepted.
     - ``ulapply`` and ``dlapply``: ``soft_reset_holds_offered_beat``; ``top``:
       ``soft_reset_offered_beat``, ``dl_soft_reset_offered_beat``

Downlink RTL read-through
-------------------------

The downlink RTL (olm_dlapply, the downlink framing in olm_ingress and the new register and
allocation ports) was read against the interface specification before integration, with each
case worked cycle by cycle or reproduced in a scratch testbench.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - Downlink CE groups were posted as jobs before olm_top had a downlink bank, so they ran
       through the uplink chain and replaced uplink weights.
     - high (silent corruption)
     - The downlink bank and olm_dlapply are wired in the same change that lets downlink groups
       become jobs, and olm_wstore asserts the direction of every commit header.
     - ``top``: ``dl_burst``, ``mixed_full_carrier``
   * - D2
     - With four layers, the last half-1 beat of a group read the pivot flag and version from a
       weight buffer whose sideband row the next prefetch had already rewritten.
     - medium (wrong flags in reduced builds)
     - Scale, shift, pivot flag and version are captured at the group's first beat and travel
       with every beat. The unit testbench's store follows the documented row timing at every
       layer count.
     - ``dlapply``: ``buffers_at_full_rate`` (4 and 16 layers)
   * - D3
     - The selected power scale drove 64 multipliers straight from a multiplexer.
     - medium (timing risk)
     - The scale and shift are registered one stage earlier in four copies, one per 8 antennas.
     - ``make synth DESIGN_TOP=olm_dlapply`` (``doc/timing.rst``)
   * - D4
     - Five assertions of the downlink FIFO and framing restated their own definitions and could
       not fail.
     - low
     - Replaced by checks of FIFO occupancy, half order at the ``m_dl_ant`` handshake and the
       spacing of accepted layer beats, each shown to fire on a planted fault in a copy.
     - ``dlapply``: ``test_dlapply``, ``test_dlapply_reduced``; ``ingress``:
       ``test_olm_ingress``, ``test_olm_ingress_reduced``; all with assertions on. Mutants M35 and
       M38 of ``make mutants`` fail the FIFO occupancy checks
   * - D5
     - A group's commit count wraps to 0 after 65,536 commits and could have been read as
       missing weights.
     - low
     - Missing weights are decided from the version's valid bit and the buffer state only. Since
       release 1.1 the downlink version is the SRS slot and symbol, and a version of slot 0 symbol
       0 is told from no version by the bank's hit.
     - ``dlapply``: ``version_on_output``


Release read-through
--------------------

Before the release the RTL and the testbench were read again, and the build at the reduced
configuration was brought up unit by unit. The cases below were found that way. Those marked as
found at the reduced configuration could not occur at the default configuration.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - olm_dlapply built the uplink weight buffer, scale stage and adder tree, and a lint waiver
       covered the uplink sideband outputs that it left unused.
     - low
     - The three modules are in ``rtl/apply`` under direction-neutral names, with the kept
       sideband as a type parameter, so each direction builds only its own fields.
     - ``make lint`` with no waiver on an unused port; ``ulapply``: ``test_ulapply``;
       ``dlapply``: ``test_dlapply``
   * - C2
     - olm_wform held about 700 lines of logic.
     - low
     - Split into an input stage and a compute stage, each with its own assertions.
     - ``wform``: ``test_wform_model`` and ``test_wform_downlink`` (bit for bit),
       ``test_wform_rate`` (latency 196 cycles)
   * - C3
     - olm_ingress_ce and olm_ingress_stream wrote their own copies of the same input register.
     - low
     - One input stage, ``olm_ingress_input``, with its assertions.
     - ``ingress``: ``test_olm_ingress``
   * - C4
     - The register testbench converted the CE lookup response to an integer in the first cycle,
       so it relied on the simulator's initial values.
     - low (testbench)
     - The response is converted only where one is due.
     - ``regs``: ``test_olm_regs_initial_values`` (zeros, ones and two seeds)
   * - C5
     - No rule stated what a register read returns within two cycles of a slot boundary, and the
       armed bit changed one cycle before ``STATUS`` and the counters.
     - medium
     - The rule is in the interface specification, and olm_alloc raises swap and carry in the
       boundary cycle so that the tables, the status bits and the counters change together.
     - ``regs``: ``reads_at_slot_boundary``; ``top``: ``spec_reads_at_slot_boundary``,
       ``test_top_boundary_reads``, ``test_top_reduced_boundary_reads``
   * - C6
     - The direction of a CE drop and several downlink cases of the test plan had no cover point,
       and a declared point missing from the coverage data was not reported.
     - low
     - Ten cover points added, and the coverage summary fails on a declared point that is not hit.
     - ``make coverage``
   * - C7
     - CI failed at random with an internal fault of Verilator's multithreaded verilation in one
       of eight parallel builds.
     - medium (CI)
     - Every testbench is verilated on one thread; the C++ compile stays parallel.
     - ``.ci/run``
   * - C8
     - The occurrence tracker and tag stage of the apply units carried no assertions.
     - low
     - Assertions of their contract at the boundary, each shown to fire on a fault planted in a
       scratch copy.
     - ``ulapply``: ``test_ulapply``, ``test_ulapply_reduced``; ``dlapply``: ``test_dlapply``,
       ``test_dlapply_reduced``; all with assertions on. Mutant M41 of ``make mutants`` fails the
       tracker's ``a_swap_use``
   * - C9
     - Found at the reduced configuration: with three-row weight prefetches the sideband row of the
       next group arrived before the previous group's beats had left the output stage.
     - high (wrong sideband in reduced builds)
     - The weight buffer holds that row in a register until the beats have passed.
     - ``ulapply``: ``test_ulapply_reduced``
   * - C10
     - Found at the reduced configuration: at two layers the Gram diagonal pass outlasted the
       off-diagonal entries, and two read counters of olm_gram and olm_inv relied on a 4-bit wrap.
     - high (wrong A in reduced builds)
     - ``done`` waits for the diagonal pass below three layers, and the counters reset explicitly.
     - ``gram``: ``test_olm_gram_reduced``, ``test_olm_gram_layers`` (4 and 8 layers);
       ``inv``: ``test_olm_inv_reduced``, ``test_olm_inv_layers`` (4 and 8 layers)
   * - C11
     - Found at the reduced configuration: at two layers a new group's ``A^-1`` rows could
       overwrite a half whose exponent bound was still being computed.
     - high (wrong downlink exponent in reduced builds)
     - A half stays taken until its compute ends.
     - ``wform``: ``test_olm_wform_reduced``, with the assertion ``a_bound_apart`` of
       olm_wform_input
   * - C12
     - The RAM wrappers have no reset and checked their address from the first clock edge, when the
       sliced address registers of olm_wstore could still hold power-up values.
     - low (simulation)
     - The address checks start at the second clock edge. No logic was added to the enables.
     - every top-level test, started from random initial values
   * - C13
     - A CE group drop or an output FIFO drop reported in the completion cycle of a
       ``CTRL.SOFT_RST`` write was counted, and set its status bit, although the datapath is
       reset from the edge that ends that cycle and reports no event from it on.
     - low (one event counted)
     - olm_regs drops the datapath's events of that cycle. The input checks of earlier beats are
       still reported, as specified.
     - ``top``: ``spec_soft_reset_meets_ce_report``, ``spec_soft_reset_meets_fifo_drop``
   * - C14
     - With ``PIVOT.THR`` at 2^23 or more (a threshold of the diagonal entry or above), groups
       whose pivots all lie below the threshold came out without the pivot flag. The product of
       the threshold and the 24-bit diagonal mantissa was kept in 47 bits and lost its top bit.
     - medium (missing pivot flag)
     - The product is kept in 48 bits, as the inversion document's threshold requires.
     - ``top``: ``spec_pivot_threshold_range``

Review of the TDD and downlink refresh change
---------------------------------------------

The change that lets the block run a TDD frame and refresh downlink weights within a slot was
worked through with concrete cases before its RTL was written. Each case held for the plan of the
change as it then stood.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - SRS A in symbol 12 and SRS B in symbol 13 of one slot for one group, ``DL_SWITCH`` 4. When
       B's commit replaced A's pending version before the stream reached A's activation, symbol 2
       of the next slot used the old version, and with B's commit delayed by uplink jobs it used
       A, so the output depended on commit time. A commit of B meeting the promotion of A left A
       current and on the free list.
     - high (rule broken, timing-dependent output, live slot overwritten)
     - Supersession is decided in port order: B counted before the stream reaches A's activation
       cancels A, otherwise A is promoted first. The downlink bank keeps each group's current and
       pending version, a promotion takes effect before a commit of the same cycle, and a current
       or pending slot is never freed.
     - ``top``: ``tdd_close_srs_cancel``, ``tdd_close_srs_cancel_loaded``,
       ``tdd_close_srs_promote``, ``tdd_close_srs_promote_loaded``,
       ``tdd_commit_meets_promotion``; ``wstore``: ``cancel_before_activation``,
       ``cancel_after_activation``, ``acc_and_occ_same_cycle``, ``promote_meets_commit``,
       ``commit_routes``, ``fetch_holds_replaced``;
       ``formal/wstore/wstore_dl.sby`` task ``prove``
   * - T2
     - DDDSU frame, SRS of every group in symbol 13 of the special slot, ``DL_SWITCH`` 4. Group 0
       of the next downlink symbol was prefetched before the gap for the expected next symbol,
       kept the old version across the gap and came out missing in every frame. Loading the
       newest version instead breaks a running stream whose next symbol still needs the old one.
     - high (missed target every frame)
     - olm_dlapply delays every layer beat by 24 cycles and fetches a group's rows after its first
       beat has shown the slot and symbol. The downlink latency stays constant at 46 cycles.
     - ``top``: ``tdd_frame``, ``tdd_gap_switch``, ``tdd_frame_273``; ``dlapply``:
       ``spacing_rule``, ``fetch_any_group``, ``acc_occ_order``, ``buffers_at_full_rate``,
       ``bank_hit_and_miss``
   * - T3
     - A full SRS symbol at 273 PRBs with a downlink in-flight limit of 4 retires one job per 275
       cycles, fills the H slots by group 40 and drops 9 groups, with commits 4,340 cycles late.
     - high (missed target)
     - ``DL_INFLIGHT`` keeps its reset value of 8, at which a full SRS symbol drops nothing.
     - ``top``: ``tdd_srs_symbol_273``
   * - T4
     - The downlink stream leads by 13 symbols and SRS is in symbol 13 of uplink slot 4. When the
       downlink enters slot 6, slot 4's table is gone, and the CE groups of that SRS still to come
       (and any DMRS CE of symbol 13) are dropped as late.
     - high (lost groups)
     - olm_alloc keeps the tables of the three newest slots and the shadow, renamed at the
       boundary, so a stream or CE group up to two slots behind the leading stream finds its
       table.
     - ``top``: ``tdd_lead_one_slot``; ``alloc``: ``swap_and_carry_chains``, ``random_traffic``
   * - T5
     - Uplink data in slot 3 symbol 13 while the CE of DMRS symbol 12 streams in: the uplink
       reader's DMRS lookup and the CE lookup hit one table bank in the same cycle, with the
       downlink layer-count lookup when the streams share a slot. One 1R1W read port cannot serve
       them at a fixed latency.
     - medium-high (wrong or missing weights)
     - Every reader has its own replica of each bank, written together, so each keeps its fixed
       latency.
     - ``top``: ``tdd_three_lookups``; ``alloc``: ``four_readers_one_cycle``
   * - T6
     - After ``rst_n`` no table is valid, and the newer-slot rule alone gives no boundary for a
       first beat of slot 0.
     - low
     - Any accepted beat while no table is valid causes a boundary.
     - ``top``: ``tdd_first_slot_zero``, ``tdd_slot_wrap``; ``alloc``: ``first_beat_and_streams``,
       ``first_beat_of_each_stream``, ``slot_wrap``

Review of the per-direction retire change
-----------------------------------------

The cases below meet on the structures of the change that lets the jobs of each direction retire
in their own issue order (job sequencer document, sections Posting and issue, Dispatch and
Retire).

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - The weight store holds an uplink COMMIT under its hazard rule. The single head lane served
       only the reorder-table head, so every later downlink job waited for the release or for
       ``HOLD_TIMEOUT`` and its version came out as missing. With the unit models, the first
       downlink job of an SRS symbol retired 15,840 cycles after its post.
     - high (missed target)
     - One order queue and one head lane per direction. The jobs of each direction retire in
       their issue order, and the order between directions is free.
     - ``seq``: ``downlink_beside_held_commit``; ``formal/seq`` tasks ``prove`` (retire order per
       direction) and ``port_prove`` (per-direction order at the ports)
   * - P2
     - Downlink jobs keep retiring while the uplink head waits. A reorder table freed only at its
       head fills behind the held job, H slots run out and later CE groups are dropped.
     - high (lost groups)
     - The descriptor file is indexed by H slot. The issue-order queue of the GRAM and INV lanes
       frees an entry when the INV command is accepted, and each direction queue at the retire of
       its own jobs.
     - ``seq``: ``downlink_beside_held_commit`` (``job_ready`` never low); ``formal/seq`` task
       ``prove`` (invariants)
   * - P3
     - A downlink FORM is queued behind an uplink FORM that waits for a result buffer, which only
       the held commit can free.
     - high (missed target)
     - One FORM lane per direction, and a FORM is offered only while one of the two buffers of
       its direction is free, counted from the FORM load to the response of the COMMIT or
       DISCARD.
     - ``seq``: buffer check of the testbench at every FORM, ``downlink_beside_held_commit``;
       ``formal/seq`` task ``prove`` (buffer limits)
   * - P4
     - Two uplink jobs in consecutive groups are formed before the hold of the first COMMIT is
       seen.
       Both uplink buffers stay taken, the downlink keeps one, which turns over in about 227
       cycles, and a full SRS symbol falls behind. Downlink job 29 retires 2,037 cycles after its
       post.
     - high (missed target)
     - Result buffers of each direction, six uplink and two downlink, so uplink jobs never hold
       a downlink buffer.
     - ``seq``: ``downlink_beside_two_formed_uplink_jobs``
   * - P5
     - An uplink job posted during the hold takes the second uplink buffer in the same way, and
       the downlink falls behind from then on. Downlink job 48 retired 2,037 cycles after its
       post.
     - high (missed target)
     - Fixed as P4.
     - ``seq``: ``downlink_beside_held_commit``
   * - P6
     - Both head lanes, or a head lane and a FORM lane, are ready for ``wf_cmd`` in one cycle, and
       both heads can be ready to retire in one cycle.
     - low
     - Fixed priority at ``wf_cmd`` (head lanes first, uplink first) and one retire per cycle,
       uplink first.
     - ``seq``: ``mixed_random``, ``downlink_retire_order``; assertions ``a_wf_one_load``,
       ``a_one_retire``; ``formal/seq`` task ``prove``
   * - P7
     - A downlink FORM passes an uplink FORM that waits for a result buffer, so olm_wform receives
       FORM commands in another order than olm_inv delivers the ``A^-1`` rows, which olm_wform
       pairs with FORM commands in order, and forms the downlink weights from the uplink job's
       rows.
     - high (wrong weights)
     - FORM commands are sent in INV order across both directions, from a one-bit queue of the
       directions of the INV commands.
     - ``seq``: assertion ``a_form_in_inv_order`` in every test; ``wform``: assertion
       ``a_ainv_matches`` (the rows of a started group belong to its FORM), also in every
       top-level test
   * - P8
     - CE groups of both directions keep arriving at one group per 190 cycles while an uplink
       COMMIT is held for ``HOLD_TIMEOUT`` cycles. Uplink jobs behind the credit wait posted and
       keep their H slots, and an uplink group could take any free slot, so the 16 slots fill
       with uplink groups and later downlink CE groups are dropped as ``NO_SLOT``.
     - high (lost groups)
     - Each direction can hold at most eight H slots. An uplink group that finds eight uplink
       groups holding slots is dropped as ``NO_SLOT``, as a downlink group already was.
     - ``ingress``: ``ul_ce_share``, ``ce_slot_exhaustion``; ``top``: ``dl_mixed_beside_held_ul``
   * - P9
     - With the credit alone, a downlink job is issued whenever six uplink jobs are in flight and
       the next uplink job waits, and it goes ahead of that job at olm_inv. At one uplink group
       per 190 cycles with downlink jobs pending, the uplink latency in the sequencer testbench
       reached 2,006 cycles (1,386 before the credit), and at the top level 9 of 69 uplink groups
       found no H slot.
     - high (missed target)
     - A downlink job passes a posted uplink job only while that job waits for the credit and an
       uplink COMMIT has been outstanding at olm_wform for 64 cycles or more, which a commit held
       by the weight store reaches, and one slowed by prefetch reads can. Otherwise a posted
       uplink job blocks downlink issue, as before the credit.
     - ``seq``: ``full_rate_uplink_with_downlink``, ``uplink_credit``; ``top``:
       ``mixed_full_carrier``; ``formal/seq`` task ``dl_prove`` (downlink jobs ahead of an uplink
       job)

Review of the K-best change
---------------------------

The K-best plan was worked through with concrete cases before its design work started. Tests
named ``kbest_*`` in ``top`` run at ``CFG_REDUCED`` in ``test_top_kbest_reduced_*`` and at the
default configuration in the other entries of ``dv/tests/top/test_top_kbest.py``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - K1
     - Group g's last beat at cycle t, group g+1's first at t+1. The apply unit switches
       buffers and starts the prefetch of g+2 into g's old buffer while g's last subcarriers are
       still in the search, so a record, detector or modulation read from a weight buffer
       belongs to g+1 or g+2. With one-PRB groups several groups are in the search at once.
     - high (wrong LLRs at every group boundary)
     - The record, modulation orders and layer count are captured at each occurrence's first
       beat into a 16-entry record queue, every subcarrier carries its entry's index, and
       nothing after the input of olm_kbest reads a weight buffer.
     - ``top``: ``kbest_group_changes``; ``kbest``: ``one_prb_groups``, ``longest_arrival``
   * - K2
     - Slot n+1 moves a K-best group from 16-QAM to 64-QAM, with DMRS in symbol 2. The data of
       symbols 0 and 1 use slot n's version, and a modulation committed with the weights would
       search the wrong grid.
     - high (silent corruption after a modulation change)
     - The modulation orders are not bound to the version. They are taken at the occurrence's
       first beat from the table of that beat's slot and travel with its subcarriers, and the
       search's inputs are in unit-power units.
     - ``top``: ``kbest_slot_modulation_change``; ``alloc``: ``detector_and_modulation_word``
   * - K3
     - ``m_ul_layer`` was 32 ``num_layer`` bits wide, 64 at ``CFG_REDUCED``, while two layers of
       256-QAM need 256 bits of LLRs.
     - high (a stated configuration loses LLRs)
     - ``olm_sizes`` gives ``m_ul_layer`` and its FIFO max(32 ``num_layer``, 128 min(``num_layer``,
       4)) bits, 512 at the default and 256 at ``CFG_REDUCED``.
     - ``top``: ``kbest_layers_modulations`` and every ``test_top_kbest_reduced_*`` entry
   * - K4
     - Two orthogonal layers, layer 0 with d_0/σ² = 2, 64-QAM point 7+7j without noise: the
       increment is smallest at c = z d/(d - σ²), not at z, so a box around the sliced z misses
       the sent and ML point and its bits get ``LLR_CLIP`` with the wrong sign.
     - high (confident wrong LLRs on weak layers)
     - Children are enumerated around c_i = b_i z_i with b_i = d_i/(d_i - σ²), saturated below
       16, clamped to the constellation, and ranked by the exact increment. olm_wform stores b_i
       and b_i conj(L_ji).
     - ``model``: ``test_model_kbest.py::test_weak_layer_outer_point``; ``top``:
       ``kbest_weak_layer``

Review of the independent commit ports
--------------------------------------

Downlink jobs commit beside an uplink commit that olm_wstore holds. The cases below meet on the
structures of olm_wform that this change added.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - An uplink COMMIT whose publication olm_wstore holds for ``HOLD_TIMEOUT`` cycles kept the
       one retire engine of olm_wform in its done wait, and the downlink COMMIT queued behind it
       was sent to ``dl_cm_*`` only after the release, far past the 2,000-cycle downlink bound.
     - high (missed target, downlink data missing)
     - One commit engine per direction on its own port, a two-entry COMMIT and DISCARD queue per
       direction chosen by ``dir``, and a per-direction order queue whose head is the group that
       the next command of that direction names. Responses keep the order of each direction.
     - ``wform``: ``test_wform_held_commit``, with the assertions ``a_start_free``,
       ``a_end_order`` and ``a_commit_order``
   * - W2
     - With two result buffers, an uplink job waiting on a held commit and a formed uplink job
       after it hold both, and a downlink FORM waits for a buffer behind them.
     - high (downlink jobs stop)
     - Four result buffers. olm_seq offers a FORM of a direction only while fewer than two FORMs
       of it hold a buffer, from the FORM handshake to the handshake of the COMMIT or DISCARD
       response, and olm_wform frees a buffer when that response is queued, so every group that
       can start finds a free buffer and each direction keeps two.
     - ``wform``: ``test_wform_held_commit``, with the assertions ``a_form_accounting`` and
       ``a_buffer_found``
   * - W3
     - Buffers are freed out of order once the directions retire apart. An allocation that
       alternates between buffers would hand the buffer of a held uplink group to a new group.
     - high (silent corruption of a held group)
     - The buffer of the next start is the lowest one that is neither busy nor being marked busy.
     - ``wform``: ``test_wform_held_commit``, with the assertion ``a_alloc_free``
   * - W4
     - Both engines stream rows from the one read port of the weight row RAM. An engine whose
       port refuses its rows and reads its next row again in every cycle would keep the port and
       stop the rows of the other direction.
     - medium (one port blocks the other)
     - The read port is granted to the two engines in turn, and each engine has its own skid
       register, so a refused row never takes the port from the other engine for more than one
       cycle.
     - ``wform``: ``test_wform_both_ports``, with the assertions ``a_read_turn`` and
       ``a_read_direct``
   * - W5
     - A downlink done pulse and an uplink DISCARD in the same cycle each free a buffer and queue
       a response, which one response queue cannot take.
     - medium (lost response)
     - One response queue per direction and one for FORM responses, and a response that is offered
       is held until it is accepted.
     - ``wform``: ``test_wform_both_ports``, with the assertions ``a_end_order`` and
       ``a_rsp_hold``

Review of the uplink loaded rule and the H slot rule
----------------------------------------------------

The rules of the interface specification for a loaded uplink occurrence and for H slots were
read against the requirements and against the prefetch timing of the weight store. The cases
below held for the specification as it then stood. The design was not changed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - At ``CFG_DEFAULT`` the rule asked for 51 cycles since the occurrence before. Group 0 after
       a partial last group of 12 or 24 subcarriers can come 24 to 50 cycles after it, so the rule
       let group 0 of every data symbol at such an ``N_PRB`` be missing, which the requirements
       forbid. A rule of 24 cycles when no framing error was reported does not hold either: at
       ``N_PRB`` 1 a lone beat before an occurrence can leave the second occurrence after it
       missing.
     - medium (the specification allowed a missed target)
     - An occurrence is loaded at ``CFG_DEFAULT`` only when it starts clear, which takes 51
       cycles since the occurrence before, or 24 when that one started clear, and 24 cycles
       after a reset. A stream accepted whole and in order starts clear at every occurrence.
     - ``top``: ``test_top_partial``, ``test_top_prefetch`` and their ``_reduced`` entries;
       ``ulapply``: ``prefetch_backlog_chain``, ``prefetch_least_spacing``; ``model``:
       ``test_model_loaded``
   * - L2
     - A publication of the next group while the occurrence before ran, after that occurrence's
       prefetch read had started, queues a second read. The backlog then needs up to 68 cycles
       (37 after a clear start), so the 51 cycles of the rule did not suffice.
     - medium (the specification promised an outcome the design does not give)
     - With one such publication, at least 31 cycles before the occurrence, a clear start takes
       72 cycles, or none beyond the 31 after a clear start (L5). Two publications leave it open.
     - ``ulapply``: ``prefetch_publication_during_previous`` (the worst cycle, 36 and 67
       missing, 37 and 68 detected); ``top``: ``test_top_prefetch_publication`` (72 and 40);
       ``model``: ``test_clear_rule_with_publications_while_p_ran`` and
       ``test_publication_of_the_next_group_while_p_ran``
   * - L3
     - An uplink group holds its H slot until its job retires, which the specification bounds
       only at 2,000 cycles, so at one group per 190 cycles it allowed ``NO_SLOT`` drops of uplink
       groups, which the requirements forbid.
     - medium (the specification allowed a missed target)
     - At one CE group per 190 cycles, over both directions, every uplink group finds a slot
       while no uplink publication is held.
     - ``top``: ``test_top_slots``, whose runs at that rate at ``CFG_DEFAULT`` are in
       ``make release-tests`` (at twice that rate some runs drop uplink groups, listed as known
       failures)
   * - L4
     - A publication of P's own group in the 4 cycles after P's first beat reaches olm_ulapply
       before that beat and queues a read of P's group ahead of P's request for the next group.
       The clear-start rule counted only publications of the next group, so it promised the
       next occurrence 24 cycles after a clear P, which can be missing. The first occurrence
       after a reset has the same case with group 0, the group prefetched after a reset.
     - medium (the specification promised an outcome the design does not give)
     - P counts as not starting clear after such a publication, and the first occurrence after a
       reset starts clear only when group 0 was not published from 31 cycles before its first
       beat to 4 cycles after it. A stream whose versions are not published again until 4 cycles
       after their occurrences' first beats meets both.
     - ``ulapply``: ``prefetch_publication_window`` (next group missing after a publication 1 to
       11 cycles before the beat reaches the unit); ``model``:
       ``test_clear_rule_with_a_publication_of_p_own_group``,
       ``test_clear_rule_after_a_reset_with_a_publication_of_group_0`` and
       ``test_publication_of_p_own_group_while_p_ran``
   * - L5
     - The clear-start rule asked for 40 cycles after a clear P when the next group was published
       while P ran, and a well-formed stream needed no occurrence of 31 to 39 cycles with such a
       publication. Those figures were counted at the input of olm_ulapply. At the ports a
       publication 31 cycles before the occurrence already lies 36 cycles before it at the unit,
       which the second prefetch read after P's request needs, so the specification promised
       less than the design gives and listed group 0 after a last group of 31 to 39 cycles as a
       possible miss.
     - low (the specification promised less than the design gives)
     - After a clear P, one publication of the next group at least 31 cycles before the
       occurrence gives a clear start at any spacing. The condition on occurrences of 31 to 39
       cycles is gone.
     - ``top``: ``test_top_prefetch_publication`` (``prefetch_publication_lead``, the publication
       read at ``pub_valid`` 2 to 8 cycles after P's first beat and the occurrence 31 cycles
       after it, at both configurations, with 30 cycles logged); ``ulapply``:
       ``prefetch_publication_during_previous`` (detected at the specified 38); ``model``:
       ``test_clear_rule_with_publications_while_p_ran`` and
       ``test_publication_of_the_next_group_while_a_clear_p_ran``
   * - L6
     - The specification let downlink jobs pass posted uplink jobs only while the weight store
       held an uplink publication. olm_seq lets them pass once six uplink jobs are in flight and
       the oldest one's COMMIT has been outstanding for 64 cycles, which a commit slowed by
       prefetch reads can reach without a hold, so the specification and the design disagreed.
     - low (the specification did not give the design's order)
     - The specification states the rule as olm_seq applies it: six uplink jobs in flight and
       the oldest one, with its weights formed, waiting 64 cycles for its publication.
     - ``seq``: every test, whose issue check applies the rule cycle by cycle, and
       ``downlink_beside_held_commit``; ``formal/seq`` task ``dl_prove``
