Allocation tables (olm_alloc)
=============================

olm_alloc holds the shadow table, which software writes through the allocation window, and the
tables of the three newest slots. The contents of the tables are kept in four banks of 69 groups,
and a table is a small descriptor that names its bank. A slot boundary renames the descriptors
and never copies a table in the cycle of the boundary. Each reader has its own replica of the
four banks in a 1R1W register file, and every write goes to all replicas in the same cycle, so
every reader is answered at a fixed latency and none is ever stalled.

.. code-block:: text

   wr, rd ─ merge and lag ─┬─ held writes ─┐
                           │               ├─ one write port ─┬─ window replica ─ rd_data
   copy after a swap ──────┼───────────────┘                  ├─ CE replicas ───── ce_rsp
                           │                                  ├─ uplink replicas ─ ul_rsp
   ul_slot, dl_slot, arm ─ descriptors (olm_alloc_slots) ─────┴─ downlink replica  dl_rsp

The unit is split into ``olm_alloc`` (window, lag, copy and write port), ``olm_alloc_slots``
(descriptors, boundary and bank choice) and ``olm_alloc_reader`` (one lookup port and its
replicas), with the shared types and functions in ``olm_alloc_pkg``.

Banks and descriptors
---------------------

Group ``g`` of bank ``b`` is at address ``69 b + g`` of every replica (276 words), formed by
``bank_addr`` in ``olm_alloc_pkg`` for the window and for every replica. A slot table
descriptor has the fields below, and the shadow is described by one bank number.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     - the table holds a slot
   * - ``blank``
     - 1
     - the contents are all zero and no bank is held (a carry from no table after ``rst_n``)
   * - ``slot``
     - 16
     - slot number
   * - ``bank``
     - 2
     - bank of the contents when not blank

Descriptor 0 is the active table, and descriptors 1 and 2 are the two slots before it. At a slot
boundary the descriptors move one place older and descriptor 2 is dropped. The new descriptor 0
takes the beat's slot and its contents as follows.

.. list-table::
   :header-rows: 1

   * - boundary
     - new active table
     - shadow
   * - swap, no copy running
     - the shadow's bank
     - the lowest bank that is neither the old shadow's nor held by old descriptor 0 or 1
   * - swap while a copy runs
     - the bank of descriptor 0, which is the copy's source
     - unchanged, the copy goes on
   * - carry
     - the bank of descriptor 0 (shared), or blank when descriptor 0 is blank or not valid
     - unchanged

Tables are read-only while they hold a slot, so two descriptors can share a bank. Four banks
suffice because a swap needs a free bank while only three can be held: the old shadow's (now
active) and those of old descriptors 0 and 1 (now 1 and 2). The bank of old descriptor 2 is free
when no other descriptor names it. The copy writes it from the third cycle after the boundary, and
every lookup from the boundary cycle on reads with the new descriptors.

A swap during a copy can only meet a shadow that still equals the copy's source, because olm_regs
holds window transfers and writes of ``ALLOC_CTRL`` from the swap pulse until ``busy`` falls. A
second arm can therefore only come from a write of ``ARM`` that reached the unit in the swap
cycle or the one before, and the new active table shares the source bank as it would after a
carry.

Slot boundary
-------------

A boundary happens in the cycle in which ``ul_slot_valid`` or ``dl_slot_valid`` brings a slot
newer than descriptor 0's, or any slot while descriptor 0 is not valid. When both strobes would
cause one, the boundary goes to the newer of the two slots. ``swap`` or ``carry`` is high in that
cycle, and the descriptors and the armed bit change at its closing edge. A swap happens when the
shadow is armed or a write of 1 to ``ARM`` leaves the lag in that cycle.

When both strobes carry slots 32,768 apart and no table is valid, neither slot is newer than the
other, and the uplink slot is taken.

Lookups
-------

The replicas are read in the cycle of the request, at the banks that the descriptors name after
any boundary of that cycle (``olm_alloc_slots`` gives them as ``next_tables`` beside the
registered ones). The read data are masked to zero for a missing table, a blank table, a group
at or above 69 and an unwritten group of the first bank, and registered, so the response leaves a
register two cycles after the request. In every other cycle the response is zero. A table is
never written in the cycle in which a lookup can read it, because writes go only to the shadow's
bank and a boundary that hands the shadow's bank to a table holds the write that meets it.

.. list-table::
   :header-rows: 1

   * - reader
     - replicas (fields)
     - response
   * - CE acceptance (``ce_*``)
     - current table, every field (79 bits), and previous table, view
     - ``cur`` complete, ``prev`` with the view fields
   * - uplink DMRS lookup (``ul_*``)
     - current table, view and ``mods`` (32 bits), and previous table, view
     - ``cur`` with the view fields and ``mods``, ``prev`` with the view fields
   * - downlink layer count (``dl_*``)
     - current table, view
     - ``cur`` with the view fields, ``prev_hit`` and ``prev`` zero
   * - window and copy
     - every field (79 bits)
     - ``rd_data``, copy data

The view is ``ul_layers``, ``dl_layers`` and ``dmrs_mask`` (24 bits). The uplink reader's current
replica also keeps the four modulation orders (parameter ``MODS``), because the orders of a beat
come from the table of its own slot, the one in which its required version is looked up, and not
from the version. The fields left out of a response read 0. When the current and the previous
table share a bank, both replicas read the same address.

Allocation window
-----------------

The window replica is read at the shadow's bank in the cycle of ``rd_valid``, and ``rd_data`` is
the word in the next cycle and holds until the next read. A window write of olm_regs follows its
merge read by one cycle, so the group read in the cycle before is complete, and the write merges
its word into it (with the layer counts limited to ``num_layer``) and enters a two-cycle lag as a
whole group. A read also takes the newest group still in the lag, because a group is written to
the replicas only as it leaves the lag. Every word is merged in the same way, word 3 with ``det``
in bit 0 and ``mods[k]`` in bits [2k+9:2k+8], and the other bits of word 3 read 0.

A write leaving the lag goes to the shadow's bank in all replicas, unless a swap happens in that
cycle or ``busy`` is high. It is then held (two places) and written after the copy, so the new
active table never sees it and the copy does not overwrite it.

Shadow copy
-----------

A swap that takes the shadow's bank starts the copy at its closing edge. The copy reads group
``k`` of the source bank through the window replica in cycle ``k + 1`` after the swap cycle, keeps
it in a register, and writes it to the shadow's new bank in all replicas two cycles later. The
last group is written 71 cycles after the swap cycle, and the held writes follow, one per cycle.
``busy`` is high from the cycle after the swap until the last of these writes, 73 cycles at
most. Window reads and writes and arms cannot come while ``busy`` is high, which an assertion
checks.

Reset
-----

``rst_n`` clears every descriptor, the armed bit, the lag, the held writes and the copy, and the
shadow returns to bank 0. The banks are not cleared. Instead bank 0 is marked fresh after
``rst_n``, with one written bit per group, and a read of bank 0 returns zero for a group not yet
written while it is fresh. A window write into the shadow sets the group's bit. Bank 0 stops
being fresh when a swap gives it to the shadow again, because the copy then writes every group of
it before it is read. A read in the first cycle after ``rst_n``, also after a reset in the middle
of a copy, therefore returns zero.

The reset values of ``rd_answer`` and ``capture_live`` are never observed, because both are loaded
at every edge. In the first cycle after ``rst_n`` the read path gives zero whichever source
``rd_answer`` selects, since ``rd_entry_held``, ``rd_forward`` and ``rd_live`` still hold their
reset values. ``capture_live`` is read only while ``copy_capture`` is set, which it is not in that
cycle. ``formal/alloc`` proves both conditions by k-induction at depth 2 on the default
configuration, and the same properties run as assertions in simulation.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width or type
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and the system reset, asynchronous, active low
   * - ``wr_valid``, ``wr``
     - in
     - ``wr_t``
     - window write, one cycle after the merge read of the same group, never while ``busy``
   * - ``arm``, ``armed``
     - in, out
     - 1
     - write of 1 to ``ARM`` (never while ``busy``), and the armed bit with the arms in the lag
   * - ``rd_valid``, ``rd``, ``rd_data``
     - in, in, out
     - ``wr_t``, 32
     - window read, answered in the next cycle, never while ``busy``
   * - ``ul_slot_valid``, ``ul_slot``
     - in
     - 1, 16
     - slot of an accepted ``s_ul_ant`` beat, two cycles after the beat
   * - ``dl_slot_valid``, ``dl_slot``
     - in
     - 1, 16
     - slot of an accepted ``s_dl_layer`` beat, two cycles after the beat
   * - ``swap``, ``carry``
     - out
     - 1
     - boundary with and without the shadow, in the cycle that updates the descriptors
   * - ``busy``
     - out
     - 1
     - the copy after a swap or a held write is running
   * - ``ce_req_valid``, ``ce_req``, ``ce_rsp``
     - in, in, out
     - ``req_t``, ``rsp_t``
     - CE acceptance lookup, answered two cycles later
   * - ``ul_req_valid``, ``ul_req``, ``ul_rsp``
     - in, in, out
     - ``req_t``, ``rsp_t``
     - uplink DMRS lookup, answered two cycles later
   * - ``dl_req_valid``, ``dl_req``, ``dl_rsp``
     - in, in, out
     - ``req_t``, ``rsp_t``
     - downlink layer-count lookup, answered two cycles later

Assertions
----------

The assertions at the end of the modules check that valid tables have distinct slots in newer
to older order, that a boundary only goes to a newer slot and is either a swap or a carry, that
the shadow's bank is never a table's bank and a newly chosen bank is held by no table, that the
replicas are never written at a table's bank or at an address read in the same cycle, that every
request is answered two cycles later and the response is zero in other cycles, that window
transfers and arms never come while ``busy`` is high, that a window write follows its merge
read, that the copy writes every group and ends within 80 cycles, and that a swap during a copy
meets no held write.

Synthesis
---------

Measured with ``make synth DESIGN_TOP=olm_alloc`` (``TMPDIR=/tmp``) at ``CFG_DEFAULT``.

.. list-table::
   :header-rows: 1

   * - result
     - value
   * - standard cells, including the wrappers' glue
     - 7,850
   * - macros
     - 24 ``fakeregfile_128x64`` (window and CE current replicas 6 each, four view replicas 3
       each, the uplink current replica with the modulation orders among them)
   * - area
     - 7,616 um², of which about 6,600 um² macros
   * - worst setup slack at the slow corner
     - 799 ps, from ``dl_slot`` through the boundary to a replica's read address
   * - worst hold slack at the fast corner
     - 31 ps

Every replica is over the 4,096 bits that the RAM wrapper keeps in flops (276 x 79, 276 x 32 and
276 x 24 bits), so each becomes register-file macros. The sizes are the same at ``CFG_REDUCED``,
whose 69 groups are those of the default configuration.

Verification
------------

``dv/tests/alloc`` runs olm_alloc at both configurations against a reference of the table rules
written from the interface specification. The bench drives window transfers as olm_regs does,
stalled in the swap cycle and while ``busy`` is high, and compares ``swap``, ``carry``,
``armed``, ``rd_data`` and the three responses in every cycle.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``first_beat_and_streams``
     - the first beat after ``rst_n`` from the downlink stream alone, older and equal slots, both
       streams in one cycle, slots 32,767 and 32,768 ahead
   * - ``first_beat_of_each_stream``
     - a swap at the first uplink beat, and after a reset a boundary from both streams at once
   * - ``slot_wrap``
     - slots 65,534, 65,535, 0 and 1, with the previous table across the wrap
   * - ``swap_and_carry_chains``
     - chains of swaps and carries, every table and its neighbours looked up, the fourth table
       dropped, a carry sharing its bank
   * - ``four_readers_one_cycle``
     - the three lookups and a window read in one cycle, on one table and on different tables,
       and in the cycle of a boundary
   * - ``detector_and_modulation_word``
     - word 3 written whole, in part and after another word, read back, and looked up through
       all three readers across a swap and a carry, with the orders in the uplink response only
   * - ``window_at_the_boundary``
     - writes completing two, one and zero cycles before a swap reaches the unit, an arm during
       the copy and the swap it causes, a write meeting a carry
   * - ``reset_in_copy``
     - ``rst_n`` in the middle of a copy, with reads, lookups and a boundary in the first cycle
       after it
   * - ``random_traffic``
     - 21,000 cycles of random beats of both streams, lookups and window transfers with resets
