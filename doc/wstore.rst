Weight store (olm_wstore, olm_wstore_dl)
========================================

The weights of each direction are kept in a bank of their own. The uplink bank, olm_wstore, holds
one published version per group and delays a publication until the detection has passed the
version it replaces. The downlink bank, olm_wstore_dl, holds a current and a pending version per
group and switches between them in port order, as the interface specification requires. Both
banks take their commits from olm_wform in the same header and row format, keep their rows in
single-port RAM behind ``olm_ram_sp`` and allocate physical slots from a free list, so a group's
rows never move once written.

Uplink bank (olm_wstore)
------------------------

olm_wstore keeps the published uplink weights of every group and hands them to olm_ulapply. It
takes its commits from olm_wform's ``cm_*`` port and its prefetches from olm_ulapply, and it
holds a publication under the hazard rule below until the reader has passed the old version.

.. code-block:: text

   cm_hdr, cm_row ─ commit control ─┬─ free list (bitmap, held slot)
                                    │
   pf_req ─ prefetch ─ pointer and version tables ─ one-port RAM (1,275 x 2,048) ─ pf_row
                                    │
   rd_valid, rd_tag ─ hazard tracker ─ publication ─ pub, cm_done, timeout

The bank holds 75 physical slots of 17 rows of 2,048 bits (1,275 rows, 2,611,200 bits) in eight
``olm_ram_sp`` slices of 8 antennas (256 bits). Row ``r`` of slot ``s`` is at address ``17 s + r``
in every slice. Each slice has its own read and write address counters and its own copies of
``rd_busy_q``, of the read enable and of the row state of the commit, loaded with the same next
state as the registers they copy, so that no register or gate of the port reaches more than the five
macros of one slice. The bank keeps no address counter of its own. The slices and their copies are
the RAM port ``olm_wstore_port``, which the downlink bank uses as well. An assertion in
``olm_wstore`` checks in simulation and in the proof that every copy equals its register, and that
the address of every slice is that of the commit's or the prefetch's current row. Rows 0 to 15 are
the weight rows and row 16 is the sideband row, as described in the microarchitecture chapter.
The sideband row also holds the factor record of a
K-best group (weight formation document, section K-best groups). Beside the RAM there are three
small tables in flops:

* the pointer table, which maps each of the 69 groups to its physical slot,
* the version table, which holds the published version (``ver_t``) of each group,
* the free list, a bitmap of the 75 slots, and one register for an old slot that a prefetch still
  reads (the held slot).

After reset every version is invalid, every pointer is 0 and every slot is free.

A commit writes its rows into a free slot and then publishes the group, which changes the
group's pointer and version in the same cycle. A prefetch latches the pointer and version when it
is accepted and reads from that slot, so it never sees a half-written group. The slot that a
publication replaces is returned to the free list as soon as no prefetch reads it.

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - description
   * - ``CFG``
     - ``CFG_DEFAULT``
     - ``max_group`` (groups, 69), ``ws_slots`` (physical slots, 75), ``ul_ws_rows_per_slot``
       (rows per slot, 17) and ``ws_row_w`` (bits per row, 2,048) are used, all taken from
       ``olm_sizes(CFG)``
   * - ``DIR``
     - ``DIR_UL``
     - direction of the commits, which ``cm_hdr.dir`` must equal. Elaboration stops with
       ``$error`` at ``DIR_DL``, because the downlink bank is olm_wstore_dl.
   * - ``hdr_t``, ``req_t``, ``pub_msg_t``, ``tag_t``
     - ``commit_hdr_t``, ``pf_req_t``, ``pub_t``, ``ul_tag_t``
     - port structures

Where the factor record does not fit the free bits of the sideband row, ``olm_sizes`` gives every
uplink slot one more row, ``ul_ws_rows_per_slot = num_layer + 2``, and the record is placed in row
``num_layer + 1``. This is the case at ``CFG_REDUCED`` (two layers, 4 rows per slot). Every
commit then writes that many rows and every prefetch reads that many, the record row last with
``last`` set, and each figure in this chapter that counts the 17 rows of a slot counts
``ul_ws_rows_per_slot`` rows instead. Row ``r`` of slot ``s`` is at address
``ul_ws_rows_per_slot * s + r``. The downlink bank keeps ``num_layer + 1`` rows per slot
(``ws_rows_per_slot``) at every configuration.

The row ports ``cm_row`` and ``pf_row`` have the types ``commit_row_t`` and ``pf_row_t`` of
``olm_cfg#(CFG)``, because their width follows from the configuration. The figures in this
chapter are those of ``CFG_DEFAULT``. ``CFG_REDUCED`` has 3 rows of 256 bits per slot.

``ws_slots`` must be at least ``max_group + 1``, and elaboration stops with ``$error`` otherwise. With ``max_group + 2`` or more slots a header
never waits for a slot (see `Free list`_).

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk``
     - in
     - logic
     - the single clock
   * - ``rst_n``
     - in
     - logic
     - datapath reset, asynchronous, active low
   * - ``hold_timeout``
     - in
     - 24 bits
     - hold limit in cycles (``ctrl.hold_timeout``), 0 holds until released
   * - ``cm_hdr_valid``, ``cm_hdr_ready``, ``cm_hdr``
     - in, out, in
     - ``commit_hdr_t``
     - commit header: direction, group, version, previous version, slot and symbol of the
       DMRS that the weights come from
   * - ``cm_row_valid``, ``cm_row_ready``, ``cm_row``
     - in, out, in
     - ``commit_row_t``
     - 17 rows per commit, in order 0 to 16, ``last`` on row 16
   * - ``cm_done_valid``, ``cm_done_status``
     - out
     - ``commit_status_e``
     - one pulse per commit, ``CM_PUBLISHED`` or ``CM_TIMEOUT``
   * - ``pf_req_valid``, ``pf_req_ready``, ``pf_req``
     - in, out, in
     - ``pf_req_t``
     - prefetch request for one group
   * - ``pf_row_valid``, ``pf_row``
     - out
     - ``pf_row_t``
     - 17 rows per accepted request, no ready
   * - ``pub_valid``, ``pub``
     - out
     - ``pub_t``
     - one pulse per publication with the group and its new version
   * - ``rd_valid``, ``rd_tag``
     - in
     - ``ul_tag_t``
     - tag of every uplink beat from olm_ingress, only ``slot``, ``symbol``, ``group`` and
       ``grp_first`` are used
   * - ``timeout_valid``, ``timeout_group``
     - out
     - logic, 7 bits
     - one pulse per discarded publication with its group

Every handshake follows the valid and ready rules of the microarchitecture chapter. The group
numbers in ``cm_hdr`` and ``pf_req`` must be below ``max_group``, ``cm_hdr.dir`` must equal
``DIR``, and rows must arrive in order. Assertions check each of these.

Cycle numbering
~~~~~~~~~~~~~~~

In the timing rules below, a handshake in cycle ``c`` has valid and ready high in cycle ``c`` and
takes effect at the clock edge that ends it. Cycle 0 is the first cycle after ``rst_n`` is
released.

Commit
~~~~~~

A commit is a header, then 17 rows, then a publication or a discard. The store takes one commit
at a time.

``cm_hdr_ready`` is high in cycle ``c`` when all of these hold:

* ``c`` is 1 or later,
* no commit is in progress, which is the case from the cycle of the previous commit's
  ``cm_done_valid`` on,
* at least one slot was free in cycle ``c - 1``.

At the header handshake the store takes the lowest-numbered free slot. The slot choice is not
visible at the ports. ``cm_row_ready`` is high while the commit has rows to take and no prefetch
reads the RAM in that cycle (see `Port priority`_). Each row handshake writes one row.

The hold begins in cycle ``h``, the cycle after the handshake of row 16. The store decides in
every cycle from ``h`` on whether to publish. In the decision cycle ``x`` the pointer and version
of the group change together at the end of the cycle, and in cycle ``x + 1`` ``pub_valid`` pulses
with the group and the new version and ``cm_done_valid`` pulses with ``CM_PUBLISHED``. The next
header can be accepted in cycle ``x + 1``.

The new version is ``cm_hdr.ver``. The pointer and the version are visible in the tables from
the ``pub_valid`` cycle on, so a prefetch accepted in that cycle gets the new version. A commit
publishes in cycle ``h`` when the hold rule below already allows it. Without interference the
header is then accepted in cycle ``H``, rows in ``H + 1`` to ``H + 17``, and ``pub_valid`` comes
in cycle ``H + 19``.

Prefetch
~~~~~~~~

``pf_req_ready`` is high in cycle ``c`` when ``c`` is 1 or later and no prefetch is reading, or the
running prefetch reads its last row in that cycle. A request accepted in cycle ``t`` latches the
group's pointer and version as they are in cycle ``t``, reads rows 0 to 16 in cycles ``t + 1`` to
``t + 17`` and presents them on ``pf_row`` in cycles ``t + 2`` to ``t + 18``, one per cycle without
gaps. Every row carries the group, the latched version, the row number and ``last`` on row 16.
Prefetches can follow each other without a gap, a new request being accepted in cycle ``t + 17``.

A group that has never been published since reset returns 17 rows whose version is all zero
(``valid`` clear). Their data are undefined, and the RAM is not read for them.

Port priority
~~~~~~~~~~~~~

Prefetch reads win the RAM port. ``cm_row_ready`` is low in cycles ``t + 1`` to ``t + 17`` of
every accepted prefetch, whether or not its group is published, so the shortest group (24 beats)
is always served in time. A commit row waits for the reads to finish. The uplink apply unit makes
one request per group occurrence, so at least 7 of every 24 cycles are left for row writes. A
requester that offered prefetches back to back without end would stop the commit.

Uplink hazard rule
~~~~~~~~~~~~~~~~~~

An uplink commit of group ``g`` with version ``(n, k)`` from DMRS symbol ``d`` (``cm_hdr.slot``
is ``n``, ``cm_hdr.symbol`` is ``d``) publishes only when one of these conditions holds:

a. The reader has reached group ``g`` in symbol ``d`` of slot ``n``. The last beat seen is from
   slot ``n`` and symbol ``d``, and the last beat of that symbol with ``grp_first`` set had group
   ``g`` or higher.
b. The reader has moved past ``(n, d)``. The last beat seen is from a later slot, or from slot
   ``n`` and a later symbol. Slot ``m`` is later than ``n`` when ``(m - n) mod 2^16`` is between
   1 and 2^15 - 1.
c. The group's published version is not ``cm_hdr.prev_ver``, the version that the data of
   symbol ``d`` need. An invalid ``prev_ver`` or an invalid published version counts as not
   equal. The old version is then of no use to the reader.

Under (a) and (b) the old version is either in the apply unit's own buffer or was never used. The
conditions are evaluated on the reader position, which the tracker keeps from every
``rd_valid`` beat since reset: the slot and symbol of the last beat, and the group of the last
beat with ``grp_first`` set in that symbol. A beat of another slot or symbol without
``grp_first`` clears the group. A beat that arrived before the commit therefore counts, so a
commit that comes after its group has passed publishes at once.

The position is registered and the result of the rule is registered again, so a beat in cycle
``b`` is seen by the decision in cycle ``b + 2``. A held commit released by a beat in cycle ``b``
publishes with ``pub_valid`` in cycle ``b + 3``. Condition (c) cannot change while a commit is in
progress, because only that commit can publish.

Hold timeout
~~~~~~~~~~~~

Cycle ``h`` is the first hold cycle. When ``hold_timeout`` is not 0 and the publication has not
been released in hold cycle ``hold_timeout``, which is cycle ``h + hold_timeout - 1``, the
commit is discarded in that cycle. A release in the same cycle wins. A discard leaves the group's
pointer and version unchanged and returns the commit's slot to the free list at the end of the
cycle. In the next cycle ``cm_done_valid`` pulses with ``CM_TIMEOUT`` and ``timeout_valid`` with
the group. No ``pub_valid`` is sent.

Commits are published one at a time in issue order. The store accepts the next header only from
the ``cm_done_valid`` cycle of the previous commit, and olm_seq sends the next uplink COMMIT only
after the previous uplink job has retired. The hold of a commit therefore starts only when the commit before it
has been published or discarded, and the timeout is counted for each commit in turn from its own
cycle ``h``. When several commits would each be held, the first is decided at the latest in its
hold cycle ``hold_timeout``, and the second starts its hold only after that, so it can still be
released by the reader and published. For example, with ``hold_timeout`` at 4,000 and two held
commits of groups 0 and 1, the commit of group 0 is discarded after 4,000 hold cycles, and the
commit of group 1 is published if the reader reaches group 1 of its DMRS symbol, or moves past
that symbol, before its own 4,000 hold cycles have passed. When n commits in a row are each held
until the timeout, the last of them is discarded no earlier than ``n * hold_timeout`` cycles after
the first hold began. A job keeps its H slot until its commit has been decided, so a held
publication also delays the release of the H slots of the uplink jobs behind it (job sequencer
document, section Retire time). Downlink commits go to the downlink bank and never wait for it.

A ``hold_timeout`` of 0 holds the publication until it is released. With a stopped antenna stream
this stops the uplink weight pipeline, so a value of 0 is meant for tests only.

Free list
~~~~~~~~~

A slot is in exactly one of these states: free, taken by the commit in progress, mapped to a
group, or held (replaced by a publication and still read by a prefetch). The transitions are:

.. list-table::
   :header-rows: 1

   * - event
     - slot
     - change, at the end of the cycle
   * - header handshake
     - lowest free slot
     - free to taken
   * - publication in cycle ``x``
     - the commit's slot
     - taken to mapped
   * - publication in cycle ``x`` of a group that had a version
     - the group's old slot
     - mapped to free, or mapped to held when a prefetch of the group with a valid version was
       accepted in a cycle ``t`` with ``t <= x <= t + 16``
   * - last read of that prefetch, cycle ``t + 17``
     - the held slot
     - held to free
   * - discard in cycle ``x``
     - the commit's slot
     - taken to free

The free list is the module ``olm_wstore_free``, which the downlink bank uses as well with its
own slot count and three free ports. The bank hands it the slots set free in a cycle, at most one
slot to hold and the end of the read that holds it. It keeps the bitmap and the held slot, and
offers the lowest free slot one cycle after the bitmap shows it.

Because there is one prefetch at a time and one commit at a time, at most one slot is held. At
full size at most 69 slots are mapped, one is taken and one is held, which leaves 4 of the 75
free, so ``cm_hdr_ready`` never waits for a slot. At a reduced size with ``ws_slots`` equal to
``max_group + 1`` and every group published, a header waits while a slot is held. A slot freed at
the end of cycle ``c`` makes ``cm_hdr_ready`` high from cycle ``c + 2``. ``cm_row_ready`` never
waits for a slot, because the slot is taken at the header.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - prefetch of group ``g`` accepted before the header of a commit of ``g``, or during its
       rows
     - old version. The commit's remaining rows wait while the prefetch reads.
   * - prefetch of ``g`` accepted while the publication of ``g`` is held
     - old version
   * - prefetch of ``g`` accepted in the decision cycle ``x``
     - old version, the old slot is held until the prefetch has read row 16
   * - prefetch of ``g`` accepted in cycle ``x + 1`` (with ``pub_valid``) or later
     - new version
   * - prefetch of another group during a commit
     - that group's published version, the rows of the commit wait for the reads
   * - a second header while a commit is in progress
     - ``cm_hdr_ready`` stays low until the ``cm_done_valid`` cycle
   * - a header when no slot is free
     - ``cm_hdr_ready`` stays low, see `Free list`_
   * - prefetch request while a prefetch reads
     - accepted in the last read cycle of the running prefetch
   * - release and timeout in the same hold cycle
     - the commit is published
   * - reader beat in the decision cycle
     - the beat is seen two cycles later

Reset
~~~~~

``rst_n`` returns the store to its reset state: every group unpublished, every slot free, no
reader position. A commit in progress is lost without ``cm_done_valid``, and the rows of a running
prefetch stop. The RAM keeps its contents, which are never read before they are written again.
``cm_hdr_ready`` and ``pf_req_ready`` are low while ``rst_n`` is asserted and in cycle 0, so a
header or request offered in cycle 0 is accepted in cycle 1.

The store has no other reset. At the top both banks take the datapath reset, which the system
reset and the soft reset both assert, so a soft reset unpublishes every group of both directions
(section `Downlink reset`_).
olm_wform and the apply units take the same reset, so no row of a lost commit and no request from
before the reset arrives after it. ``hold_timeout`` comes from olm_regs under the system reset and
keeps its value through a soft reset.

Assertions
~~~~~~~~~~

Assertions at the end of ``olm_wstore`` check the handshakes of the senders (valid and data held
until ready, group in range, header direction, row order) and these invariants:

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - publication atomicity
     - a group's pointer and version change only in its publication and always together
   * - slot ownership
     - no slot is both free and mapped, taken or read, no two groups share a slot, the taken
       slot is neither mapped nor read, the held slot is unmapped and read by the running
       prefetch
   * - read from a live slot
     - a prefetch reads only a slot that is mapped to its group with the latched version, or the
       held slot, and never a free one
   * - write to the taken slot
     - a row write goes to the commit's slot, which is neither free nor mapped, and never in a
       read cycle
   * - hold rule
     - an uplink publication happens only when the rule held one cycle earlier, a discard only at
       the timeout
   * - prefetch rows
     - rows start two cycles after the handshake, count 0 to 16 without gaps, and keep their
       group and version
   * - result pulses
     - ``cm_done_valid`` follows a hold cycle and comes with exactly one of ``pub_valid`` (status
       ``CM_PUBLISHED``) and ``timeout_valid`` (status ``CM_TIMEOUT``)

Each invariant but the result pulses is written twice, as concurrent SVA for Verilator and as a
clocked one-expression ``assert property`` for the Yosys proof (under ``FORMAL``). The hazard
tracker asserts that its group position belongs to a known reader position and that its release
is the hold rule of the previous cycle.

Formal proof
~~~~~~~~~~~~

``formal/wstore/wstore.sby`` proves the bank at 3 groups, 4 slots and 2 rows per slot, run from
the repository root as ``sby -f formal/wstore/wstore.sby``. The RAM is replaced by a model that
keeps the low 8 bits of each word. The harness lets ``rst_n`` fall at any time and constrains the
senders to hold valid and data until ready. A checker (``olm_wstore_hazard_check``), written
from the rule above and independent of the tracker, records for one solver-chosen group, slot and
symbol the events since reset and the published version, and asserts that no publication of a
commit from that DMRS happens before (a), (b) or (c).

.. list-table::
   :header-rows: 1

   * - task
     - method
     - properties
   * - ``prove``
     - k-induction, depth 12, unbounded
     - hazard checker, every invariant of the store and of the free list
   * - ``data``
     - k-induction, depth 12, unbounded
     - as ``prove``, and every prefetch row of a valid version carries the row of the commit that
       published that version (commits numbered in the data tag), so no prefetch reads a slot
       after it was freed and reused
   * - ``cover``
     - cover, depth 24
     - release by (a) and by (b) after a hold, a timeout, a header offered while a slot is held, a
       prefetch of an unpublished group

The three tasks together take about 25 seconds of CPU time.

Testbench
~~~~~~~~~

``dv/tests/wstore`` drives ``olm_wstore`` through a wrapper (``olm_wstore_tb``) that also
instantiates the hazard checker. There are three builds: full size at ``CFG_DEFAULT`` and at
``CFG_REDUCED``, and 6 groups in 7 slots. A cycle model (``wstore_model.py``), written from this chapter, predicts in
every cycle the three ready signals, every ``pf_row`` beat with its version and data, every
``pub_valid``, ``cm_done_valid`` and ``timeout_valid``. Run both banks' tests with
``python -m pytest -q dv/tests/wstore``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - what it shows
   * - ``publish_and_prefetch``
     - full size
     - publication, prefetch of published and unpublished groups
   * - ``commit_meets_prefetch``
     - full size
     - prefetch of the committed group at 48 offsets from 4 cycles before the header to after
       ``pub_valid``, including the decision cycle and the ``pub_valid`` cycle
   * - ``reads_beat_writes``
     - full size
     - prefetches every 24 cycles while commits write, rows wait for reads
   * - ``hold_first_beat``, ``hold_history``
     - full size
     - release by (a), not by beats of lower groups or without ``grp_first``, and by a beat
       that came before the commit
   * - ``hold_moved_past``
     - full size
     - release by (b) across the slot wrap, no release by a slot 2^15 away
   * - ``hold_stale``
     - full size
     - release by (c) with a different and with an invalid previous version
   * - ``hold_timeout``
     - full size
     - discards at ``hold_timeout`` 40, 1 and 2, hold of 1,500 cycles at 0
   * - ``hold_timeout_in_turn``
     - full size
     - two held commits in a row, the first discarded at its timeout, the second timed from its
       own hold and published by a reader beat
   * - ``free_list_pressure``
     - 6 groups, 7 slots
     - a held slot makes the next header wait
   * - ``reset_mid_commit``
     - full size
     - reset during rows, during a hold and during prefetch rows, requests in cycle 0
   * - ``random_traffic``
     - all three
     - 8,000 cycles of random commits, prefetches and reader beats on a fixed seed

Timing
~~~~~~

The prefetch handshake reads the pointer table (a 69-to-1 multiplexer of 7 bits) and multiplies
the slot by 17 (a shift and an 11-bit add) into the address register. The hold rule (a 16-bit
serial compare) is registered before it enables the table write.

``make synth DESIGN_TOP=olm_wstore NUM_CORES=2`` was run on the bank at the default
configuration before and after the RAM was split into slices. Before, the worst setup slack at the
slow corner was 894.2 ps, and ``rd_busy_q`` drove the address pins of all 40 macros through one
gate, a stage of 1,279.4 ps. After, the worst setup slack is 1,223.0 ps on a path from the input
``pf_req`` into the free list, and no stage from a register or gate into the macros is longer
than 127.4 ps. Both figures are taken before placement, with ideal clocks and no wire load (see
the synthesis and timing document, section Flow).

Downlink bank (olm_wstore_dl)
-----------------------------

olm_wstore_dl keeps two versions of the weights of every downlink group, a current and a pending
one, and applies the downlink switch rule of the interface specification (section Downlink
versions) to them. Each version is tagged with the slot and symbol of its SRS. The bank takes its
commits from olm_wform's ``dl_cm_*`` port, and the counted SRS groups (``acc``) and the first beat
of every occurrence (``occ``) from olm_dlapply, in the order in which they were presented at the
block's ports. It answers every occurrence with the required version and whether it is loaded,
and streams the rows of a loaded version to olm_dlapply when the occurrence fetches. A commit
never waits for the precoder.

.. code-block:: text

   acc, occ ─ event registers ─ switch table (current and pending per group) ─ occ_rsp, sw_evt
                                         │                     │
   cm_hdr, cm_row ─ commit control ─ landing ─ free list (bitmap, held slot, frees in flight)
                                         │
                                 fetch ─ one-port RAM (2,448 x 2,048) ─ pf_row

The bank holds 144 physical slots of 17 rows of 2,048 bits (2,448 rows, 5,013,504 bits) in eight
``olm_ram_sp`` slices of 8 antennas (256 bits), which the RAM wrapper builds from ten macros of
256 x 256 each. Row ``r`` of slot ``s`` is at address ``17 s + r``. The slices have their own
copies of the address and row-state registers in an ``olm_wstore_port``, as in the uplink bank.
The event registers, the switch table and the decisions of the switch are a module of their own,
``olm_wstore_dl_switch``, so that the switch can be laid out alone. The switch table is kept in
flops. It holds for every group:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``cur_ver``
     - ``dl_ver_t``
     - current version (valid, SRS slot and symbol), all zero when there is none
   * - ``cur_load``, ``cur_slot``
     - 1, 8
     - the current version's rows have landed, and the slot holding them
   * - ``pend_ver``
     - ``dl_ver_t``
     - pending version, all zero when there is none
   * - ``pend_time``
     - 20
     - symbol time 14 slot + symbol of the pending SRS, kept to shorten the promotion compare
   * - ``pend_load``, ``pend_slot``
     - 1, 8
     - the pending version's rows have landed, and the slot holding them

A version is counted and promoted through ``acc`` and ``occ`` whether or not its rows have
landed, and its commit loads it whenever the commit comes. After reset no group has a version and
every slot is free.

Downlink parameters
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - description
   * - ``CFG``
     - ``CFG_DEFAULT``
     - ``max_group`` (69), ``dl_ws_slots`` (144), ``ws_rows_per_slot`` (17) and ``ws_row_w``
       (2,048) are used, taken from ``olm_sizes(CFG)``
   * - ``hdr_t``, ``acc_t``, ``occ_t``, ``rsp_t``, ``evt_t``
     - ``commit_hdr_t``, ``srs_acc_t``, ``dl_occ_t``, ``dl_occ_rsp_t``, ``dl_sw_evt_t``
     - port structures

``dl_ws_slots`` must be at least ``2 max_group + 3`` (see `Downlink free list`_), and
elaboration stops with ``$error`` otherwise, in the bank and in ``olm_cfg_check``. ``CFG_REDUCED``
has 144 slots of 3 rows of 256 bits.

Downlink ports
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk``, ``rst_n``
     - in
     - logic
     - clock, and the datapath reset (asynchronous, active low)
   * - ``dl_switch``
     - in
     - 4 bits
     - activation delay in symbols (``ctrl.dl_switch``)
   * - ``cm_hdr_valid``, ``cm_hdr_ready``, ``cm_hdr``
     - in, out, in
     - ``commit_hdr_t``
     - commit header. ``group``, ``slot`` and ``symbol`` are used, the latter two being the
       version tag. ``dir`` must be 1, ``ver`` and ``prev_ver`` are ignored.
   * - ``cm_row_valid``, ``cm_row_ready``, ``cm_row``
     - in, out, in
     - ``commit_row_t``
     - 17 rows per commit, in order 0 to 16, ``last`` on row 16
   * - ``cm_done_valid``, ``cm_done_status``
     - out
     - ``commit_status_e``
     - one pulse per commit, always ``CM_PUBLISHED``, whether the commit was loaded or discarded
   * - ``acc_valid``, ``acc``
     - in
     - ``srs_acc_t``
     - a counted SRS group, no ready
   * - ``occ_valid``, ``occ``
     - in
     - ``dl_occ_t``
     - the first beat of an occurrence, and whether it fetches, no ready
   * - ``occ_rsp_valid``, ``occ_rsp``
     - out
     - ``dl_occ_rsp_t``
     - the answer to every ``occ``, two cycles after it
   * - ``pf_row_valid``, ``pf_row``
     - out
     - ``pf_row_t``
     - 17 rows per fetch, no ready. ``group`` is the occurrence's group, ``ver`` holds ``valid``
       set and the SRS slot of the version, and its symbol is in ``occ_rsp``.
   * - ``sw_evt``
     - out
     - ``dl_sw_evt_t``
     - ``promote`` and ``cancel`` pulses, two cycles after the ``occ`` or ``acc`` that caused
       them

Downlink timing
~~~~~~~~~~~~~~~

An ``acc`` or ``occ`` presented in cycle ``c`` is decided in cycle ``c + 1``, its decision cycle.
A commit is decided in its landing cycle, the cycle after the handshake of row 16. Within one
cycle the decisions are taken in this order:

#. The ``acc`` makes its tag the group's pending version, unloaded. When the group had a pending
   version, ``sw_evt.cancel`` pulses and a loaded pending slot is freed.
#. The ``occ`` promotes the group's pending version when its activation is at or before the
   occurrence (below). The pending version becomes current, loaded or not, the group has no
   pending version, ``sw_evt.promote`` pulses and a loaded current slot is freed.
#. The ``occ`` is answered from the state after the promotion: ``hit`` when the current version
   exists and is loaded, and ``ver`` the current version, or all zero when there is none.
#. The landing commit is loaded as pending when its tag equals the pending version's, else as
   current when it equals the current version's, else it is discarded. A loaded version that it
   replaces has its slot freed, and a discarded commit frees its own slot.

The ``acc`` and ``occ`` of one cycle may be of the same group, and a landing commit may be of
either one's group. An occurrence decided in a landing cycle does not see that commit in its
answer. ``occ_rsp_valid`` and ``sw_evt`` come in ``c + 2``, and ``cm_done_valid`` in the cycle
after the landing cycle.

For the promotion the bank forms, in cycle ``c``, the symbol time of the occurrence less
``dl_switch``, as a signed value ``u = 14 slot + symbol - dl_switch``. In the decision cycle it
takes ``d = u - pend_time`` and promotes when ``0 <= d < 458,752`` or
``-917,504 <= d < -458,752``. This is the rule that the activation ``pend_time + dl_switch``,
modulo 917,504, is at or before the occurrence, for every ``d`` from -917,517 to 917,503.
``dl_switch`` is sampled with the ``occ``, so a change of ``DL_SWITCH`` applies from the next
occurrence on, also to versions counted before it.

A hit of an ``occ`` with ``fetch`` set starts a fetch. The bank latches the current slot in the
decision cycle ``c + 1``, forms its address in ``c + 2``, reads rows 0 to 16 in ``c + 3`` to
``c + 19`` and presents them on ``pf_row`` in ``c + 4`` to ``c + 20``, one per cycle without gaps.
The fetch holds its slot from ``c + 2`` to ``c + 19``. One fetch runs at a time. olm_dlapply keeps
fetching occurrences ``DL_OCC_SPACING`` (24) cycles apart, so a fetch is never refused, and an
assertion checks both. A missing answer or ``fetch`` at 0 returns no rows.

Commits take one slot each and run one at a time. ``cm_hdr_ready`` is high in cycle ``c`` when
``c`` is 1 or later and no commit is in progress, which is the case from the ``cm_done_valid``
cycle of the previous commit on. The header takes the lowest-numbered free slot.
``cm_row_ready`` is high while the commit has rows to take and no fetch reads the RAM in that
cycle, because fetch reads win the port. Without interference a header accepted in cycle ``H``
has its rows in ``H + 1`` to ``H + 17``, lands in ``H + 18`` and gives ``cm_done_valid`` in
``H + 19``. A fetch leaves at least 7 of every 24 cycles to row writes.

Downlink free list
~~~~~~~~~~~~~~~~~~

A slot is free, taken by the commit in progress, holding a current or a pending version, in
flight to the free list, or held. The slots freed in a decision cycle are in flight for one cycle,
and are then set free, or held when the running fetch reads that slot and its last read is still
to come. A held slot is set free at the end of the fetch's last read. Up to three slots are freed
in one decision cycle: a cancelled pending slot, a current slot replaced by a promotion, and the
slot that the landing commit replaces or discards. The bank compares the slots in flight with the
slot of the running fetch, and ``olm_wstore_free`` keeps the bitmap and the held slot as in the
uplink bank.

Every decision moves as many slots from the table to the frees in flight as it takes from them,
except the landing, which adds the commit's slot. The table and the frees in flight therefore hold
at most 138 slots, or 139 in the cycle after a landing, and with the commit's slot and one held
slot at most 141 slots are not free when a header arrives. 144 slots leave three to spare, and
``cm_hdr_ready`` never waits for a slot. Because the pick of the lowest free slot is registered,
a slot set free at the end of cycle ``c`` can be taken from cycle ``c + 2``.

Downlink requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - ``acc`` and ``occ`` of one group in one cycle
     - the ``acc`` counts first. It cancels the pending version that the occurrence would have
       promoted, and it is promoted at once, unloaded, when the occurrence is at or after its own
       activation.
   * - ``occ`` decided in the landing cycle of a commit of the pending version that it promotes
     - the promotion takes effect first, the occurrence is missing, and the commit is loaded as
       current
   * - ``occ`` decided in the landing cycle of a commit of the loaded current version
     - hit with the old rows, whose slot the fetch holds until its last read
   * - ``occ`` with ``fetch`` at 0 promoting while the group's rows are fetched
     - the fetch completes with the old rows, and their slot is held
   * - ``acc`` decided in the landing cycle of a commit of the pending version that it cancels
     - the commit is discarded
   * - a second commit of a loaded version
     - it replaces the rows, and the first commit's slot is freed
   * - a commit before its SRS group is counted
     - discarded, so the group is missing from that version's activation until a later version
       is promoted
   * - an ``acc`` whose tag is already the group's pending version
     - it cancels the pending version and becomes the new pending version, unloaded, so only a
       later commit of that tag loads it

Downlink reset
~~~~~~~~~~~~~~

``rst_n`` clears every current and pending version, sets every slot free, loses a commit in
progress without ``cm_done_valid`` and stops the rows of a running fetch. An ``acc`` or ``occ``
presented in cycle 0, the first cycle after reset, is decided in cycle 1 like any other, and a
header offered in cycle 0 is accepted in cycle 1. At the top the bank takes the datapath reset, so
the system reset and the soft reset both clear the versions.

Downlink assertions
~~~~~~~~~~~~~~~~~~~

Assertions at the end of ``olm_wstore_dl``, ``olm_wstore_dl_switch`` and ``olm_wstore_free``
check the senders (header and row held until ready, groups in range, header direction, row order,
fetch spacing) and these invariants, each written as concurrent SVA for Verilator and, except the
sender checks, as a clocked one-expression ``assert property`` for the Yosys proof:

.. list-table::
   :header-rows: 1

   * - property
     - meaning
   * - fetch reads the current slot
     - while a fetch holds its slot, the slot is its group's loaded current slot, a slot in flight
       to the free list or the held slot, and never a pending slot
   * - no current or pending slot is free
     - no loaded slot of the table, the commit's slot, a slot in flight or the held slot is free,
       and no two of them share a slot
   * - no slot is freed while a fetch holds it
     - the fetch's slot is not free from its decision cycle to its last read
   * - every slot accounted for
     - every slot is free or in exactly one use, and the table and the frees in flight hold at
       most ``2 max_group`` slots, plus one in the cycle after a landing
   * - a commit finds a slot
     - a free slot is offered in every idle cycle from cycle 1 on
   * - one fetch at a time
     - no fetch starts while one holds its slot
   * - table entries
     - a version without ``valid`` is all zero and unloaded, and ``pend_time`` is the symbol time
       of the pending tag
   * - answers and rows
     - ``occ_rsp_valid`` two cycles after every ``occ``, rows from ``DL_FETCH_LAT`` cycles after a
       fetching hit, in order without gaps, ``last`` on row 16, a promotion leaves the group with
       a current and no pending version
   * - write and addresses
     - a row write goes to the commit's slot, never in a read cycle, the slice copies equal
       their registers, and every slice addresses the current row of the commit or fetch

Downlink formal proof
~~~~~~~~~~~~~~~~~~~~~

``formal/wstore/wstore_dl.sby`` proves the bank at 3 groups, 9 slots and 2 rows per slot, run from
the repository root as ``sby -f formal/wstore/wstore_dl.sby``. The RAM keeps the low 8 bits of
each word, and every commit writes its number (counted at the header) and the row index there.
The harness holds a reference of the switch rule, written from the interface specification and
the timing above: it decides the ``acc`` and ``occ`` of the cycle before in port order and then
the landing commit, and records which commit loaded each version. It asserts that every answer
and event equals the reference, and that every fetched row carries the row of the commit that
loaded the group's current version at the occurrence, so a pending version is never read before
its activation. The bank's own invariants above prove that no current or pending slot is on the
free list and that no slot is freed while a fetch holds it.

The harness keeps ``dl_switch`` constant (1 to 14) and the slot numbers of ``acc``, ``occ`` and
the headers to 0 to 3 and 65,532 to 65,535, which still cross the symbol-time wrap. With free
16-bit slots yices did not get past step 5 of the base case in ten minutes. The half-range
boundary and the other slot numbers are covered by the unit tests.

.. list-table::
   :header-rows: 1

   * - task
     - method
     - properties
   * - ``prove``
     - k-induction, depth 8, unbounded (bitwuzla)
     - the reference checks above, every invariant of the bank and of its free list
   * - ``cover``
     - cover, depth 24
     - a promotion meeting the commit of its version, a fetch whose slot is replaced and held, a
       loaded pending version cancelled, a held slot taken by the next header after its release,
       an ``acc`` promoted by an ``occ`` of the same cycle

``prove`` takes about 55 seconds and ``cover`` about 30 seconds of CPU time.

Downlink testbench
~~~~~~~~~~~~~~~~~~

``dv/tests/wstore`` drives ``olm_wstore_dl`` through ``olm_wstore_dl_tb`` in three builds: full
size at ``CFG_DEFAULT`` and at ``CFG_REDUCED``, and 4 groups in 11 slots. ``wstore_dl_model.py``
holds a reference of the switch rule written from the interface specification, which knows
nothing of slots or cycles, and a cycle model from this chapter that predicts both ready signals,
every answer, row, event and ``cm_done_valid``, and compares the fetched rows with the commit that
the rule says was loaded.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - what it shows
   * - ``promote_at_activation``
     - full size
     - no promotion before the activation symbol, promotion and fetch at it
   * - ``cancel_before_activation``
     - full size
     - SRS A in symbol 12 and B in symbol 13 of slot 4 with ``DL_SWITCH`` 4, B counted before
       the stream reaches slot 5 symbol 2, A cancelled with its rows loaded and its later commit
       discarded
   * - ``cancel_after_activation``
     - full size
     - as above with the stream at slot 5 symbol 2 first, A promoted and B pending
   * - ``acc_and_occ_same_cycle``
     - full size
     - an ``acc`` cancelling what the ``occ`` of its cycle would promote, and an ``acc`` promoted
       by it
   * - ``promote_meets_commit``
     - full size
     - an occurrence at 7 offsets around the landing of its pending version's commit
   * - ``commit_routes``
     - full size
     - commits of the current, the pending, a cancelled and an uncounted version, twice loaded
   * - ``symbol_time_wrap``
     - full size
     - activation across slot 65,535 to 0, no promotion half the range away, promotion one symbol
       closer
   * - ``long_gap``
     - full size
     - promotion after 1,000 slots, and after 32,767 but not 32,768 slots
   * - ``fetch_holds_replaced``
     - full size, 4 groups
     - a fetched slot replaced by a promotion and by a commit, while other commits take slots
   * - ``peak_slots``
     - full size, 4 groups
     - every group with a loaded current and pending version, then replacements, discards and
       fetches, with no header waiting
   * - ``reset_mid_commit``
     - full size
     - reset during rows and during a fetch, ``acc``, ``occ`` and header in cycle 0
   * - ``random_traffic``
     - all three
     - 25,000 cycles of a downlink stream, SRS groups and their commits on a fixed seed

Downlink timing notes
~~~~~~~~~~~~~~~~~~~~~

The decision cycle holds the longest internal path of the bank: a 69-to-1 multiplexer of the
pending entry, a 22-bit subtraction and two constant compares, and the write enables of the
group's entry and of the answer. The symbol times are formed in the cycle before, and the frees
are applied one cycle later, so that neither the multiplication by 14 nor the slot decoders of the
free list sit on that path.

``make synth DESIGN_TOP=olm_wstore_dl NUM_CORES=1`` was run on the bank at the default
configuration. It has 95,691 cells and 80 macros (fakeram7_256x256), and an area of
230,707 um^2, nearly all of it macros. The worst setup slack at the slow corner is 1,389.9 ps, on
the path from the input ``occ`` into ``occ_rel_q``, and the decision cycle from ``occ_group_q``
into the switch table has 1,403.1 ps. The worst hold slack at the fast corner is 4.3 ps. The
figures are taken before placement, with ideal clocks and no wire load (see the synthesis and
timing document, section Flow).
