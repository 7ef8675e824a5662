Verification
============

Olinda-MIMO is checked against a transaction-level model written from the interface
specification, without reference to the RTL. The top-level testbench drives ``olm_top`` at its
ports only, replays the same port activity in the model and compares every output beat bit for
bit. The numbers inside each group (Gram matrix, inversion, weight formation, detection) come from
the bit-accurate reference model (reference model document), and the accuracy of that model
against a float64 MMSE computation is measured there. Unit testbenches check the harder units on
their own.

Top-level testbench
-------------------

The testbench is written in Python on cocotb and runs on Verilator with assertions on and a
random initial state. Its components are listed below.

.. list-table::
   :header-rows: 1

   * - component
     - file
     - function
   * - stream drivers
     - ``dv/tb/drivers.py``
     - ``s_ul_ant``, ``s_ce`` and ``s_dl_layer`` (no ``tready``); each beat carries the cycle
       from which it may be sent, beats leave in that order, one per cycle at most
   * - reset driver
     - ``dv/tb/drivers.py``
     - ``rst_n`` changes at chosen cycles
   * - register master
     - ``dv/tb/apb.py``
     - the APB master of cocotbext-apb, with a bus monitor that logs the completion cycle of
       every transfer
   * - output monitor
     - ``dv/tb/monitor.py``
     - ``m_ul_layer`` sink with a ``tready`` pattern generator (always high, random, bursts,
       forced stalls); it fails the test when an offered beat changes or disappears before it
       is accepted, and a second monitor fails the test on any ``m_dl_ant_tvalid``
   * - traffic
     - ``dv/tb/traffic.py``, ``dv/tb/scenario.py``
     - allocation tables, channel-estimate groups and antenna data of a run, built from the
       seeded channel classes of the reference model
   * - transaction-level model
     - ``dv/model/olm_model/top.py``
     - the block at its ports (next section)
   * - scoreboard
     - ``dv/tb/scoreboard.py``
     - matches output beats with the model's expected outputs
   * - environment
     - ``dv/tb/env.py``
     - clock, one falling-edge loop that steps every component, cycle watchdog, register
       helpers, model replay

All components are stepped once per cycle at the falling edge of ``clk``. An input driven in the
tick of cycle ``c`` is sampled at the next rising edge, and an output accepted in the tick of
cycle ``c'`` is transferred at the rising edge after it, so the two are ``c' - c`` cycles apart.
The uplink latency is measured that way, from the half-1 beat of a subcarrier to its output beat.

A run is scored after it ends. The drivers, the reset driver and the APB monitor log every beat,
reset edge and completed write with its cycle. The model replays this log in cycle order, with
the orders that the interface specification gives for requests in one cycle: a soft reset and an
arm before the beats of their completion cycle, a CE group's first beat before an ``s_ul_ant``
beat that causes a slot boundary, and every other register write after the beats.

Transaction-level model
-----------------------

``TopModel`` holds the registers, counters and status, the three allocation tables with the slot
boundary rule, the ingress framing and pairing rules, the CE drop rules, the jobs with their
weights, the required-version rule and the group occurrences of the detection unit with its
prefetch order. It gives one expected output per complete input subcarrier, in input order, with
its tags, ``tlast``, the occurrence it belongs to and, where weights are used, the detected
layers, flags and sideband from ``olm_model.chain`` and ``olm_model.detect``.

Timing inside the block is not modelled. For each occurrence the model decides from the cycle
log whether the weights of the required version must be loaded, cannot be loaded, or may be
either:

* Missing for certain: no valid required version, no accepted CE group for it, the group was
  not the one prefetched (after a short symbol or a jump), the CE group had not ended at the
  occurrence's first beat, or its publication was held past ``HOLD_TIMEOUT`` for certain.
* Weights for certain: the publication happened, at the latest, 2,000 cycles after the CE
  group's last beat (the specification's weight latency), after the end of the hold of the
  previous commit, and after the release of its own hold (the reader reaching the group in the
  DMRS symbol or moving past it), and this was at least 24 cycles before the occurrence's first
  beat and after its prefetch request.
* Either: every other case, and every group whose CE may have found no free H slot. The
  scoreboard accepts both outcomes, but all subcarriers of the occurrence must agree.

Commits publish in issue order and only the oldest can be held, so the model chains the hold
bounds from one job to the next.

Checks in every run
-------------------

* Each input subcarrier yields exactly one output, in order. An expected output may be missing
  only as part of the outputs in flight at a reset, or, where a test allows it, as one run of
  outputs dropped at a full FIFO.
* Output data, flags, version, gains and noise variances equal the model bit for bit. Outputs
  flagged missing and zero-layer outputs are all zero apart from the missing flag.
* No group's weights are read after a newer version has overwritten them: an output that uses
  weights must carry the version that the model says its symbol requires.
* With ``tready`` held high, every output follows its half-1 beat by the same number of cycles,
  which is at most 48 and equal to the specified 22.
* An offered output beat stays unchanged until accepted, and ``m_dl_ant_tvalid`` stays low.
* A cycle watchdog (400,000 cycles by default), a budget on every wait and a simulated-time
  limit on every test fail a run that hangs.

Tests
-----

Unless stated otherwise, tests run at reduced N_PRB with ``tready`` high and ``HOLD_TIMEOUT`` at
its maximum, on fixed seeds. A symbol that follows a DMRS symbol is placed at least 2,600 cycles
after the CE group, which is the weight latency target plus the CE of a reduced carrier.

.. list-table::
   :header-rows: 1
   :widths: 18 10 34 38

   * - test
     - entry
     - stimulus
     - checks and cover points
   * - ``smoke``
     - basic
     - 8 PRBs, 16 layers, DMRS in symbol 2, symbols 0 to 4
     - symbols 0 to 2 missing, 3 and 4 with weights, latency, counters, ``WLAT_MAX``
   * - ``layer_counts``
     - basic
     - 32 PRBs, two slots, layer counts changing between adjacent groups
     - every layer count 1 to 16 used with weights, data of the second slot's DMRS symbol use
       the first slot's version
   * - ``second_dmrs``
     - basic
     - DMRS in symbols 2 and 7, the CE of symbol 7 complete before symbol 7's data, then a slot
       without an armed table
     - symbols 3 to 7 use index 0 and symbols 8 and 9 index 1, so the held publication is not
       read early; the carried table gives the next slot index 1; ``CARRY_CNT``, ``SWAP_CNT``
   * - ``review_r2_late_ce``
     - basic
     - CE of DMRS symbol 13 arrives after the next slot's first beat
     - no CE drop, the next slot uses version (n, 0) with the previous slot's layer count
   * - ``slot_wrap``
     - basic
     - DMRS in symbol 11 of slot 65,535, then slot 0 with DMRS in symbol 5
     - symbols 0 to 5 of slot 0 use version (65535, 0) across the wrap, symbol 6 uses (0, 0)
   * - ``register_access``
     - basic
     - reads and writes without traffic
     - reset values, ``N_PRB`` and ``DL_INFLIGHT`` limits, byte strobes, layer-count limits,
       ``pslverr`` on unmapped addresses, W1C status, WC counters, ``irq``
   * - ``partial_groups``
     - stream
     - N_PRB 5, 6, 7, 1 and 13 in turn
     - last groups of 12, 24 and 36 subcarriers and a single group, with weights; group 0 of
       the next symbol is prefetched after the partial group
   * - ``tagging_273``
     - stream
     - two data symbols at 273 PRBs without weights
     - 69 occurrences per symbol, 12 subcarriers in group 68, ``tlast`` on subcarrier 3,275,
       ``MISSING_CNT``, no length or framing error
   * - ``short_symbol_and_jump``
     - stream
     - a symbol cut inside group 1, a jump from group 0 into group 2
     - group 0 of the next symbol and group 2 after the jump are missing, not detected with
       another group's weights; framing, length and lone counters
   * - ``downlink_burst``
     - stream
     - 16 downlink CE groups back to back, then an uplink group; ``s_dl_layer`` beats
     - 16 drops of cause ``DIR``, the uplink group is used, ``DL_DROP_CNT``
   * - ``ce_drops``
     - stream
     - CE groups of wrong length, wrong symbol, group above N_PRB, an old slot, and one sent
       while ``ENABLE`` is 0
     - ``CE_DROP_CNT`` per cause, ``CE_DROP_INFO``, valid groups after them are used
   * - ``enable_mid_symbol``
     - stream
     - ``ENABLE`` at 0 for 20 beats inside group 0 of a symbol
     - dropped beats counted, framing restarts without an error, the occurrence keeps its
       weights, the symbol's length is not checked
   * - ``out_of_range``
     - stream
     - beats of a subcarrier above 12 N_PRB between two subcarriers and between two halves
     - each is a framing error and changes neither the expected position nor the pairing, the
       symbol's length counts them
   * - ``saturation``
     - stream
     - channel estimates 64 times weaker than the data's channel
     - saturated layers and flag bit 2 as in the model, ``UL_SAT_CNT``, ``STATUS.UL_SAT``
   * - ``output_stall``
     - stall
     - ``tready`` low for 8,000 cycles while seven symbols stream, then traffic again
     - exactly 512 outputs kept, one run of drops, ``FIFO_FIRST``, ``FIFO_LAST``,
       ``FIFO_DROP_CNT``, ``STATUS.FIFO_DROP``
   * - ``random_traffic``
     - stall
     - 20 PRBs, three slots, random layer counts (0 included) and one or two DMRS symbols per
       group, random beat spacing, random ``tready``
     - occurrences with weights, missing and zero layers, beats held by ``tready``
   * - ``random_traffic_partial``
     - stall
     - as ``random_traffic`` at 7 PRBs (last group of 36 subcarriers), ``tready`` in bursts
     - as ``random_traffic``
   * - ``random_soft_reset``
     - random
     - as ``random_traffic`` at 33 PRBs over four slots, with a soft reset at a random cycle of
       the second slot
     - as ``random_traffic``, outputs in flight at the reset lost only as a tail, CE drop counts
       as in the model
   * - ``random_long``
     - random
     - as ``random_traffic`` at 12 PRBs over five slots
     - as ``random_traffic``
   * - ``rank_deficient``
     - stall
     - two users on the same channel, colocated users, pivot threshold at 1/100 of the
       diagonal, then ``PIVOT.SKIP``
     - pivot flag on the outputs as in the model, ``PIVOT_CNT``, ``PIVOT_INFO``; with the skip
       policy the flagged groups keep no new version and go missing
   * - ``accuracy_spot``
     - stall
     - eight groups of the four target channel classes
     - error vector of the detected layers against the float64 MMSE reference, at most -40 dB
       for every group
   * - ``rst_n_mid_traffic``
     - reset
     - ``rst_n`` for six cycles in mid-symbol while the stream goes on, an APB read whose access
       phase starts in the first cycle after the reset
     - the read completes after one wait state with the reset value, beats from that cycle on
       are accepted and dropped (``ENABLE`` is 0), outputs after reconfiguration
   * - ``soft_reset_mid_traffic``
     - reset
     - soft reset in mid-symbol, an APB read and a half-0 beat in the first cycle after it
     - the read returns the kept counter, the beat pairs and gives an output, occurrences after
       the reset are missing until new weights are published
   * - ``soft_reset_offered_beat``
     - reset
     - soft reset while a beat is offered and ``tready`` is low
     - the beat stays offered, unchanged, and is the only beat before new input
   * - ``soft_reset_armed``
     - reset
     - soft reset in mid-slot with the next slot's table armed
     - no early swap, ``ALLOC_CTRL.ARM`` stays set, the slot's second DMRS is accepted with its
       own table
   * - ``review_r6_second_half_first``
     - reset
     - a soft reset and then ``rst_n`` ending so that the first accepted beat is a half 1
     - no output pairs halves of two subcarriers, ``UL_LONE_CNT``
   * - ``weight_latency``
     - review
     - 48 PRBs, two slots, CE at one group per 190 cycles for the whole DMRS symbol, data at
       half load, the next symbol one symbol later
     - no missing-weights occurrence after the first DMRS, ``WLAT_MAX`` at most 2,000
   * - ``review_r4_first_slot``
     - review
     - 96 PRBs (24 groups), first slot after reset, DMRS in symbol 2
     - no CE drop, every job retires, ``WLAT_MAX`` at most 2,000, symbol 3 with weights
   * - ``review_r5_type_b``
     - review
     - DMRS in symbol 0 of slot n, DMRS in symbols 2 and 11 of slot n + 1
     - symbols 0 to 2 of slot n + 1 use version (n, 0), symbol 3 uses (n + 1, 0)
   * - ``hold_timeout``
     - review
     - ``HOLD_TIMEOUT`` of 4,000, the CE of a second DMRS long before the reader reaches it
     - the first group's publication is discarded and its data go missing, ``TIMEOUT_CNT``
       within the model's bounds, ``STATUS.TIMEOUT``, ``TIMEOUT_INFO``
   * - ``no_slot_burst``
     - review
     - 96 PRBs, 24 CE groups of one layer back to back (48 cycles)
     - ``NO_SLOT`` drops plus retired jobs equal the groups sent, at least one drop, no more than
       the model allows, outputs of the dropped groups missing and of the others with weights
   * - ``full_carrier``
     - full
     - 273 PRBs, random layer counts, CE at one group per 190 cycles, data at half load, the
       data symbol 13,166 cycles after the DMRS symbol
     - every group of the data symbol with weights, ``WLAT_MAX`` at most 2,000

The entries are the pytest functions in ``dv/tests/top`` (``test_top_basic`` and so on), one file
each so that ``make test`` can spread them over its workers. They share one Verilator build in
``build/top_build``, made once under a file lock, and keep their results in ``build/top_<entry>``.
The full-carrier entry is marked ``slow`` and can be left out with ``-m "not slow"``. The basic
entry is marked ``mutant`` and is the top-level subset of the mutant runs. A chosen set of tests
runs with ``python dv/tests/top/top_run.py smoke,output_stall``. A failing test leaves its run in
``build/top_<entry>/<test>.run.pkl.gz`` for an offline replay of the model.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - target
     - required
     - measured
     - test
   * - uplink latency, half-1 beat to output beat, ``tready`` high
     - constant, at most 48 cycles
     - 22 cycles in every test with ``tready`` high, the same for every output
     - every test except ``output_stall``, the random tests and ``soft_reset_offered_beat``
   * - uplink weight latency, ``WLAT_MAX`` (job posting to retirement)
     - at most 2,000 cycles
     - 953 cycles at 48 PRBs, 962 cycles at 96 PRBs and at 273 PRBs
     - ``weight_latency``, ``review_r4_first_slot``, ``full_carrier``
   * - missing weights with data one symbol after DMRS
     - none
     - none at 48 and 273 PRBs
     - ``weight_latency``, ``full_carrier``
   * - outputs kept during a stall
     - 512
     - 512
     - ``output_stall``
   * - error vector against the float64 reference
     - -40 dB for 99% of groups
     - -67.6 to -67.1 dB for the eight groups of the spot check
     - ``accuracy_spot``

The figures were measured by the top-level entries of ``make test``, run as
``pytest -n 8 --dist loadfile dv/tests/top``. ``WLAT_MAX`` counts from the job's posting, which follows the CE group's last beat by
4 cycles. The spot check covers eight groups. The 99% figure over the channel classes is measured
by the model's accuracy test.

Unit and model tests
--------------------

The harder units have testbenches of their own in ``dv/tests``: ``gram``, ``inv`` (with the
reciprocal units), ``wform``, ``wstore``, ``seq``, ``ingress`` (with the H buffer), ``ulapply``
and ``regs``. The reference model has its own tests in ``dv/tests/model``, including the accuracy
measurement over the channel classes. This plan covers the top-level tests only.

Open points
-----------

* The specification gives no lower bound on the time to retire a job, so the model cannot say
  which CE groups of a burst find no H slot. A group that starts while 16 jobs may still hold a
  slot is left open (accepted or ``NO_SLOT``), and its outputs may use weights or be missing.
* The downlink path is not built in this release. The tests check only that downlink CE groups
  are dropped with cause ``DIR``, that ``s_dl_layer`` beats are counted and that ``m_dl_ant``
  stays idle.
* Line and branch coverage of the RTL is not measured by these runs.
