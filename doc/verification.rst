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
   * - output monitors
     - ``dv/tb/monitor.py``
     - ``m_ul_layer`` and ``m_dl_ant`` sinks, each with its own ``tready`` pattern generator
       (always high, random, bursts, forced stalls); they fail the test when an offered beat
       changes or disappears before it is accepted, or when ``tvalid`` is high during ``rst_n``
   * - traffic
     - ``dv/tb/traffic.py``, ``dv/tb/scenario.py``
     - allocation tables for both directions, channel-estimate groups of DMRS and SRS symbols,
       antenna data, and layer beats at one beat every two cycles or slower, with chosen beats
       sent one cycle after the beat before them
   * - transaction-level model
     - ``dv/model/olm_model/top.py``
     - the block at its ports (next section)
   * - scoreboards
     - ``dv/tb/scoreboard.py``
     - match the beats of each output stream with the model's expected outputs
   * - environment
     - ``dv/tb/env.py``
     - clock, one falling-edge loop that steps every component, cycle watchdog, register
       helpers, model replay

All components are stepped once per cycle at the falling edge of ``clk``. An input driven in the
tick of cycle ``c`` is sampled at the next rising edge, and an output accepted in the tick of
cycle ``c'`` is transferred at the rising edge after it, so the two are ``c' - c`` cycles apart.
The uplink latency is measured that way, from the half-1 beat of a subcarrier to its output beat,
and the downlink latency from the layer beat to each of its two output beats.

A run is scored after it ends. The drivers, the reset driver and the APB monitor log every beat,
reset edge and completed write with its cycle. The model replays this log in cycle order, with
the orders that the interface specification gives for requests in one cycle: a soft reset and an
arm before the beats of their completion cycle, a CE group's first and last beats before a data
beat that causes a slot boundary and before the first beat of an occurrence, the beats of both
data streams of one cycle together, and every other register write after the beats. The APB
monitor also counts the wait states of every transfer.

Transaction-level model
-----------------------

``TopModel`` holds the registers, counters and status, the shadow and the tables of the three
newest slots with the slot boundary rule, the ingress framing and pairing rules, the CE drop rules, the jobs with their
weights, the required-version rule and the group occurrences of the detection unit with its
prefetch order. It gives one expected output per complete input subcarrier, in input order, with
its tags, ``tlast``, the occurrence it belongs to and, where weights are used, the detected
layers, flags and sideband from ``olm_model.chain`` and ``olm_model.detect``. An occurrence
starts at the first beat after a reset and at a beat whose slot, symbol or group differs from the
running occurrence, so a repeated or jumping subcarrier inside the group carries it on. The
saturated layers that ``UL_SAT_CNT`` counts include those of outputs dropped at a full FIFO.

Timing inside the block is not modelled. For each occurrence the model decides from the cycle
log whether the weights of the required version must be loaded, cannot be loaded, or may be
either:

* Missing for certain: no valid required version, no accepted CE group for it, the CE group had
  not ended at the occurrence's first beat, or its publication was held past ``HOLD_TIMEOUT`` for
  certain.
* Weights for certain: the publication happened, at the latest, 2,000 cycles after the CE
  group's last beat (the specification's weight latency), after the end of the hold of the
  previous commit, and after the release of its own hold (an occurrence of the group or of a
  higher group beginning in the DMRS symbol, as the last one there, or the reader moving past that
  symbol), and this was at least 31 cycles before the occurrence's first beat, and the
  occurrence before it was of the preceding group. At ``CFG_REDUCED`` that occurrence also began
  at least 24 cycles before it, and at ``CFG_DEFAULT`` the occurrence started clear (reference
  model document, section Uplink occurrences).
* Either: every other case, and every group whose CE may have found no free H slot. This
  includes a group that was not the one prefetched (after a short symbol, a jump or a
  zero-layer beat of the group itself), because the specification leaves every case outside its
  rule open. The scoreboard accepts both outcomes, but all subcarriers of the occurrence must
  agree, and weights must be those of the required version.

Uplink commits publish in issue order and only the oldest can be held, so the model chains the hold
bounds from one uplink job to the next. A commit released from its hold, and every uplink commit
that had been issued behind it, takes up to 64 cycles to publish (the model's own bound: a commit of
19 cycles, two prefetches of 17 cycles that take the RAM port from it, and the sequencer's
hand-over). Every issued uplink job has a result buffer of its own, so its weights are formed within
its own latency whatever the held commit does. A job that was still posted, because six uplink jobs
were in flight, publishes within 2,000 cycles of the latest retirement of the job six places ahead
of it (reference model document, section H slots and uplink jobs). Downlink commits do not wait
behind a held uplink commit, and the model gives them no place in this chain. A later publication of
another version of the group, for example when the CE of the second DMRS symbol comes before that of
the first, leaves the occurrence open when it may have come by 3 cycles after its first beat, however
early. A commit still held at the first beat has not published. Neither has one that this beat
releases when its hold kept the version that the occurrence needs, because the check comes before
the release's publication. A commit whose hold would keep another version leaves the occurrence
open when the first beat releases it, because the store may never have held it.

A slot boundary occurs at an accepted beat of either data stream whose slot is newer than the
active table's (modulo 65,536, up to 32,767 ahead) and at any accepted beat while no table is
valid. The accepted beats of one cycle are taken together: when both would cause a boundary, one
boundary goes to the newer slot, and both beats are then looked up in the tables after it. The
table of a slot is any of the three slot tables that is valid and carries its number, so the
uplink version lookup finds slot ``n - 1``, and a CE group or a layer beat finds its slot, up to
two slots behind the newest. The model does not predict the wait states of a window transfer
held by the shadow copy. It applies every write at its completion cycle, and the APB monitor
accepts up to 82 wait states on a window transfer or an ``ALLOC_CTRL`` write and exactly one on
every other transfer.

On the downlink the model keeps the acceptance, framing and overflow rules of ``s_dl_layer``, the
group occurrences with their layer count, and each group's current and pending version. The
numbers of a downlink job and of the precoded antennas come from ``olm_model.dl``
(``dl_weights_for_group`` and ``precode``). A downlink CE group that passes every check is counted
at its last beat, and its version, tagged with the SRS slot and symbol, becomes pending and
cancels a pending one. At the first beat of every occurrence, whatever its layer count, a pending
version whose activation (SRS symbol plus ``DL_SWITCH``, symbols counted modulo 917,504 with the
half-range rule) is at or before the occurrence's symbol becomes current. The occurrence then
requires the current version:

* Zero: the layer count is 0. The occurrence fetches nothing.
* Missing for certain: the first beat comes fewer than 24 cycles after the first beat of the
  last fetching occurrence (the spacing rule), the group has no current version, its job's
  weights were discarded under ``PIVOT.SKIP``, or the job cannot have issued yet because
  ``DL_INFLIGHT`` held it.
* Weights for certain: the first beat comes 2,000 cycles or more after the last CE beat of the
  required version.
* Either: every other case. The output uses the required version, whose SRS slot and symbol it
  must carry in ``ver``, or is missing.

The activation is taken with the ``DL_SWITCH`` value at the occurrence's first beat. Replay hands
the model the run's ``DL_SWITCH`` writes beforehand, so that a write whose completion cycle comes
1 to 7 cycles after a first beat, where either value may apply, splits the version state into the
branch that promotes and the one that does not, as a possible ``NO_SLOT`` drop does. A group that
occurs twice in one symbol promotes at each occurrence.

A counted SRS group starts a pending version that is not loaded, even when it replaces one with
the same tag. A commit of an earlier job with that tag loads it only when it may come after the
count, so such a job is a further candidate of an open occurrence. The missing event of an
occurrence is raised when its first beat leaves the input delay, so ``DL_MISSING_CNT`` may or may
not count a missing occurrence whose first beat came fewer than 32 cycles before the completion
of a soft reset write, and the register check takes both.

The 2,000-cycle bound holds at the sustained rate only. Jobs of each direction retire in issue
order and the order between the directions is free, so an uplink publication held under the hazard
rule delays no downlink job, and the bound stands while it is held. Where the CE groups around the
job start less than 190 cycles apart, or ``DL_INFLIGHT`` is below 7, the model falls back to its
own bound: the job commits no later than 2,000 cycles after the later of its last CE beat and the
last uplink CE group that arrives before then, chained in the issue order of the downlink jobs. A
downlink group that may have found no H slot is counted in one branch of the version state and not
in the other, and the occurrence is open between the versions of the branches. ``DL_PROMOTE_CNT``
and ``DL_CANCEL_CNT`` are then checked against a range.

A job frees its H slot no sooner than the lower bound of the sequencer document, section Retire
time: ``13 + G + F + C`` cycles after it can first issue, with the Gram latency ``G`` and the FORM
latency ``F`` that the Gram engine and weight formation documents give for the build's antennas and
layers, and ``C`` of one cycle, that of a DISCARD. This is 395 cycles at ``CFG_DEFAULT`` (185 and
196) and 99 at ``CFG_REDUCED`` (25 and 60), and it decides the certain ``NO_SLOT`` drops of a burst.
Each direction may hold eight slots, so a group is dropped for certain when eight groups of its own
direction hold one for certain, and it is open when eight may. An uplink group at one uplink group
per 190 cycles with no uplink publication held finds a slot (reference model document, section H
slots and uplink jobs). With downlink groups between the uplink ones this is wider than the
interface specification's rule, which counts the CE groups of both directions. The specification bounds the downlink publication only at the sustained CE
rate, so the upper bound outside it is the model's own, as above. A downlink job posted while
``DL_INFLIGHT`` is 0 cannot issue, so both bounds count from the write that makes ``DL_INFLIGHT``
non-zero, and the job holds its H slot until then.

``RETIRE_UL_CNT``, ``RETIRE_DL_CNT`` and ``PIVOT_CNT`` count jobs when they retire, and
``TIMEOUT_CNT`` counts publications when they are discarded, so the model places each of these
events between two cycles. A job retires no sooner than the lower bound above, counted from its
post 4 cycles after the last CE beat. An uplink job also retires no sooner than the release or the
time-out of its own held publication or the retirement of the uplink job posted before it. A job
retires no later than 8 cycles after the model's publication bound. A discard lies between
``HOLD_TIMEOUT`` cycles after the last CE beat and the end of the hold in the model's chain. A
soft reset forgets the jobs in flight, so an event counts when it comes at or before the completion
cycle of the soft reset write, and at or after the completion cycle of the counter's last clear. A
job that can retire on either side of a reset or a clear makes the counter a range.
``WLAT_MAX`` and ``WLAT_DL_MAX`` are bounded from the same jobs, below by the lower bound of any
job that has certainly retired and above by the upper bound of any job that may have.
``STATUS.PIVOT`` and
``STATUS.TIMEOUT`` follow the counters, and a bit that the model cannot decide is left out of the
``STATUS`` and ``IRQ_PENDING`` checks. ``PIVOT_INFO`` and ``TIMEOUT_INFO`` are checked against a
set of values: the capture of every flagged retirement or discard that may have come last, that
is, one that no certain event of the same kind follows for certain, by its bounds or, for uplink
jobs, by post order, and the reset value while no such event is certain. Each job keeps the
``HOLD_TIMEOUT`` value of its CE group's first beat, so a later write does not change the bounds
of jobs already received. A CE drop is reported 4 cycles after the group's last
beat, so the drop of a group that ended fewer than 4 cycles before the completion cycle of a soft
reset write is not counted, and a ``STATUS.CE_DROP`` clear that completes before the report
leaves the bit set.

``MISSING_CNT`` is a range of the model (``missing_range``). It counts the uplink occurrences
since ``rst_n`` that are missing, from the scoreboard's outcome where an output of the occurrence
was seen and from the model's otherwise. An occurrence that may be missing, one whose first beat
came 1 to 7 cycles before the completion of a soft reset write, and one within 8 cycles before a
clear of the counter leave the count open by one.

The register check of the top-level tests (``registers`` in ``top_cocotb.py``) takes the
saturation and FIFO drop bits of ``STATUS`` and their counters and ``DL_MISSING_CNT`` from the
scoreboards, ``MISSING_CNT`` from the model's range with the outcomes that the scoreboard
resolved, the other bits and counters from the model, and expects ``IRQ_PENDING`` to be that
``STATUS`` masked with ``IRQ_EN``.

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
  which is at most 48 and equal to the specified 46 (44 at ``CFG_REDUCED``).
* Each accepted ``s_dl_layer`` beat yields half 0 and then half 1 on ``m_dl_ant``, in input order,
  with data, ``tlast``, flags and ``ver`` equal to the model's bit for bit. Beats of a missing or
  zero-layer occurrence are all zero apart from the missing flag, and every beat of an
  occurrence uses the same version. A run dropped at a full FIFO holds whole subcarriers.
* With ``m_dl_ant_tready`` held high, half 1 of every layer beat follows it by the specified
  46 cycles (45 at ``CFG_REDUCED``) and half 0 by one cycle less, which keeps both within the 48
  of the requirements.
* Every APB transfer has one wait state, except a window transfer or an ``ALLOC_CTRL`` write held
  by the shadow copy, which has at most 82.
* An offered output beat stays unchanged until accepted.
* A cycle watchdog (400,000 cycles by default), a budget on every wait and a simulated-time
  limit on every test fail a run that hangs.

Tests
-----

Unless stated otherwise, tests run at reduced N_PRB with ``tready`` high and ``HOLD_TIMEOUT`` at
its maximum, on fixed seeds. A symbol that follows a DMRS or SRS symbol is placed at least 2,600
cycles after the CE group, which is the weight latency target plus the CE of a reduced carrier.
Downlink layer beats are sent at one beat every two cycles. The downlink tests of release 1.0
open their slot with a short uplink symbol and, unless stated otherwise, set ``DL_SWITCH`` to 1,
so that an SRS is used from the next symbol on, as the precoder used its latest weights before.
Their expected versions are the SRS slot and symbol.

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
     - partial_273 (release)
     - two data symbols at 273 PRBs without weights
     - 69 occurrences per symbol, 12 subcarriers in group 68, ``tlast`` on subcarrier 3,275,
       ``MISSING_CNT``, no length or framing error
   * - ``short_symbol_and_jump``
     - stream
     - a symbol cut inside group 1, a jump from group 0 into group 2
     - group 0 of the next symbol and group 2 after the jump not the prefetched group in the
       model, and never detected with another group's weights; framing, length and lone counters
   * - ``repeated_subcarrier``
     - stream
     - a symbol that goes back to the first subcarrier of group 1 and later jumps inside group 2
     - neither starts a new occurrence, both groups keep their weights, two framing errors, no
       missing occurrence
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
   * - ``saturation_fifo_drop``
     - stall
     - the weak channel estimates of ``saturation``, then seven symbols into a stalled
       ``m_ul_layer``
     - ``UL_SAT_CNT`` counts the saturated layers of the accepted and of the dropped outputs,
       dropped outputs with saturated layers, ``FIFO_DROP_CNT``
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
     - two users on the same channel, colocated users, pivot threshold at its reset value,
       then ``PIVOT.SKIP``
     - the duplicated-user group is flagged at the reset threshold, with the ``STATUS`` pivot
       bit and ``PIVOT_CNT``; pivot flag on the outputs as in the model, ``PIVOT_INFO``; with the
       skip policy the flagged groups keep no new version and go missing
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
     - ``NO_SLOT`` drops plus retired jobs equal the groups sent, at least one drop, the drops
       within the model's range (16, the groups after the eighth), outputs of the dropped groups
       missing and of the others with weights
   * - ``full_carrier``
     - full (release)
     - 273 PRBs, random layer counts, CE at one group per 190 cycles, data at half load, the
       data symbol 13,166 cycles after the DMRS symbol
     - every group of the data symbol with weights, ``WLAT_MAX`` at most 2,000
   * - ``dl_registers``
     - dl_basic
     - reads and writes of the downlink registers without traffic, one layer beat while
       ``ENABLE`` is 0
     - reset values, ``DL_INFLIGHT`` limit at 16, ``DL_POWER`` width, ``DL_DROP_CNT``,
       ``STATUS.DL_DROP`` and ``irq``, their clearing
   * - ``dl_smoke``
     - dl_basic
     - 8 PRBs, 16 and 4 layers, ``DL_SWITCH`` at its reset value of 4, SRS in symbol 1, downlink
       symbols 0, 2, 5 and 6
     - symbols 0 and 2 missing, 5 and 6 with the version of the SRS, latency, downlink counters,
       ``DL_PROMOTE_CNT``, ``DL_CANCEL_CNT``, ``RETIRE_DL_CNT``, ``WLAT_DL_MAX``
   * - ``dl_layer_counts``
     - dl_basic
     - 32 PRBs, two slots, downlink layer counts changing between adjacent groups, 0 included
     - 14 layer counts with weights, zero occurrences, each slot's groups with the version of
       that slot's SRS, ``LENGTH`` drops of the zero-layer CE groups
   * - ``dl_rank_deficient``
     - dl_basic
     - two rows on the same channel and colocated rows, pivot threshold at 1/100 of the
       diagonal, then a second SRS symbol with ``PIVOT.SKIP``
     - pivot flag on the outputs as in the model, ``PIVOT_CNT``, ``PIVOT_INFO`` with the
       direction bit; with the skip policy the flagged groups are missing from the activation of
       the discarded version and the others use it
   * - ``dl_commit_in_group``
     - dl_basic
     - 4 PRBs, group 0 streamed over about 2,000 cycles while the SRS of symbol 2 is counted and
       committed
     - every beat of that occurrence uses the version of symbol 0, the next symbol that of
       symbol 2; cover: the commit retired before the occurrence ended
   * - ``dl_after_reset_and_pause``
     - dl_basic
     - weights committed before the first downlink symbol after reset, again during a pause,
       and again after a soft reset
     - the first groups after reset and after the pause use the waiting versions (SRS symbols 1
       and 5), and after the soft reset only the SRS counted after it (symbol 9)
   * - ``dl_partial_273``
     - partial_273 (release)
     - 273 PRBs, CE of groups 0, 66, 67 and 68, two downlink symbols without a gap
     - 69 occurrences, 12 subcarriers in group 68, ``tlast`` on half 1 of subcarrier 3,275,
       group 0 of the next symbol 24 cycles after the partial group fetches its weights
   * - ``dl_early_beats``
     - dl_stream
     - a beat inside group 0 and the first beat of group 1 sent one cycle early, then a symbol
       at one beat per cycle
     - 50 beats lost to overflow with no framing error, ``DL_OV_INFO`` on the last one, group 1
       starts at subcarrier 49 with its weights, the symbol at one beat per cycle with weights
   * - ``dl_jump_and_short_symbol``
     - dl_stream
     - a jump from group 0 into group 2 after six beats, a symbol cut three beats into group 1
       and the next symbol at once
     - group 2 after the jump and group 0 of the next symbol missing by the spacing rule,
       ``DL_FRAMING_CNT`` of 2
   * - ``dl_repeated_subcarrier``
     - dl_stream
     - a downlink symbol that goes back to the first subcarrier of group 1 and later jumps inside
       group 2
     - neither starts a new occurrence, both groups keep their version, ``DL_FRAMING_CNT`` of 2
   * - ``dl_burst``
     - dl_stream
     - 64 PRBs, 16 downlink CE groups back to back, then an uplink DMRS group
     - eight downlink groups accepted and eight ``NO_SLOT`` drops, the uplink group takes a
       reserved slot and its weights are used, ``RETIRE_DL_CNT``, ``RETIRE_UL_CNT``
   * - ``dl_output_stall``
     - dl_stream
     - ``m_dl_ant_tready`` low for 6,000 cycles while five symbols stream, then traffic again
     - 512 beats kept, one run of whole dropped subcarriers, ``DL_FIFO_FIRST``,
       ``DL_FIFO_LAST``, ``DL_FIFO_DROP_CNT``, ``DL_SAT_CNT``, ``STATUS.DL_FIFO_DROP``
   * - ``dl_rst_n_mid_traffic``
     - dl_reset
     - ``rst_n`` for six cycles in mid-symbol while layers keep coming, an APB read in the first
       cycle after it
     - the read completes after one wait state with the reset value, the layer beats that
       follow are counted in ``DL_DROP_CNT``, missing and then the new SRS after reconfiguration
   * - ``dl_soft_reset_mid_traffic``
     - dl_reset
     - soft reset in mid-symbol, an APB read and a layer beat in the first cycle after it
     - the read returns the kept ``RETIRE_DL_CNT``, the beat gives its two outputs, groups after
       the reset are missing, the SRS counted after it is used
   * - ``dl_soft_reset_offered_beat``
     - dl_reset
     - soft reset while an ``m_dl_ant`` beat is offered and ``tready`` is low
     - the beat stays offered, unchanged, and is the only beat before new input; a held half 0
       loses its half 1, groups after the reset are missing
   * - ``random_mixed``
     - dl_random
     - 16 PRBs, three slots, random layer counts in both directions, DMRS and SRS symbols, CE
       groups of both directions interleaved at one per 190 cycles, random early layer beats,
       random ``tready`` on both outputs
     - both streams against the model, every downlink outcome covered, counters of both
       directions
   * - ``random_mixed_soft_reset``
     - dl_random
     - as ``random_mixed`` at 9 PRBs with a soft reset at a random cycle of the second slot
     - as ``random_mixed``, outputs in flight at the reset lost only as a tail
   * - ``dl_full_carrier``
     - dl_full (release)
     - 273 PRBs, random downlink layer counts, SRS CE at one group per 190 cycles, the next
       downlink symbol 13,166 cycles later
     - with ``DL_INFLIGHT`` at 7, no CE group dropped, ``RETIRE_DL_CNT`` of 69, every group of
       the next symbol with weights, ``WLAT_DL_MAX``
   * - ``mixed_full_carrier``
     - mixed_full
     - as ``dl_full_carrier`` with a DMRS symbol in the same slot, uplink and downlink CE
       groups alternating so that each direction keeps one group per 190 cycles
     - ``RETIRE_UL_CNT`` of 69, every uplink group of the next symbol with weights,
       ``WLAT_MAX`` at most 2,000 with downlink jobs pending
   * - ``spec_register_map``
     - spec
     - every offset without traffic: writes of all ones, byte strobes on ``CTRL``, counters and
       ``STATUS``, byte address bits [1:0] and ``pprot`` set, the allocation window,
       ``ALLOC_CTRL``, beats while ``ENABLE`` is 0
     - ``pslverr`` and a read of 0 on unmapped offsets, with no effect; reset values of every
       register and counter; field widths; ``N_PRB`` kept when strobes would make it 0; WC only
       with a strobe set; W1C per bit and per byte; ``ARM`` cleared by no write; ``DL_SWITCH``
       kept on a write of 0 or above 14, through byte strobes; ``irq`` two cycles after the
       ``IRQ_EN`` or ``STATUS`` write; one wait state on every transfer, none of which meets a
       shadow copy
   * - ``spec_register_random``
     - spec
     - 600 random reads and writes over the register map and the allocation window, with random
       strobes and byte address bits, seed 6001, without traffic
     - every read equal to the model, ``pslverr`` exactly on unmapped offsets
   * - ``spec_irq_per_bit``
     - spec
     - events that set twelve ``STATUS`` bits, among them two lone beats found at one beat,
       then ``IRQ_EN`` with one bit and with all bits but one, then each bit cleared alone
     - ``STATUS`` and the event counters as in the model (the two lone beats count once),
       ``IRQ_PENDING`` and ``irq`` for every enable pattern, each W1C clear removing its own
       bit and ``irq`` falling with the last one
   * - ``spec_rst_n_quiet``
     - spec
     - ``rst_n`` for six cycles while both outputs hold offered beats, with an enabled
       ``STATUS`` bit, an armed shadow and a CE group in progress
     - ``tvalid``, ``tdata``, ``tuser`` and ``tlast`` of both outputs, ``pready`` and ``irq`` at 0
       until the release; every register, counter and window word at its reset value apart from
       the drops of the beats after the reset; the tail of the CE group dropped as ``DISABLED``
   * - ``spec_soft_reset_window``
     - spec
     - beats on ``s_ul_ant`` and ``s_dl_layer`` in every cycle with ``ENABLE`` at 0 across two
       soft resets 10 cycles apart, single beats and one-beat CE groups from before the
       completion cycle to 19 cycles after it, reads of ``CTRL``, a window write, a CE group cut
       by a soft reset
     - beats of the completion cycle and the 18 cycles after it ignored and every other beat
       counted; ``CTRL.SOFT_RST`` read as 1 up to 18 cycles after the write and 0 at 19; the
       window writable; the cut group lost without an event and the next one used
   * - ``spec_ce_at_slot_boundary``
     - spec_traffic
     - the beat that starts a new slot, the first beat of a CE group of that slot and a layer
       beat of that slot in one cycle, a second CE group after the first; in two later slots, CE
       groups that start one and two cycles after the boundary beat
     - the first group dropped as ``LATE`` and every later one accepted and used; the layer beat
       looked up in the new table, so missing and not zero
   * - ``spec_alloc_at_slot_boundary``
     - spec_traffic
     - writes of ``ALLOC_CTRL.ARM`` completing in the cycle of a boundary beat and one cycle
       later; window writes setting a layer count to 0 that complete 0, 1, 2, 3 and 5 cycles
       after a boundary beat
     - the arm in the boundary cycle swaps and the later one carries and stays armed; every
       window write lands in the shadow only, so no CE group is dropped; the writes at 3 and 5
       cycles are held by the swap's copy and those at 0 to 2 are not; ``SWAP_CNT``,
       ``CARRY_CNT``
   * - ``spec_version_rules``
     - spec_traffic
     - a DMRS mask of three bits, then a slot whose number skips one, then the next slot
     - the CE of the third DMRS symbol dropped as ``SYMBOL`` and its data on index 1; the slot
       after the gap missing although older weights are stored; the previous slot's version
       across adjacent slots
   * - ``spec_unaccepted_beats_no_boundary``
     - spec_traffic
     - beats of the next slot on both data streams that are not accepted (a subcarrier out of
       range, a beat while ``ENABLE`` is 0), with its table armed, then a layer beat of that slot
       one cycle before its first antenna beat
     - no boundary, the shadow still armed and ``SWAP_CNT`` unchanged; the layer beat causes
       the boundary itself and finds the new table (missing, not zero); the boundary swaps
   * - ``spec_fifo_capture_ranges``
     - spec_stream
     - both outputs stalled while twelve symbols stream, the status bits cleared, one more
       symbol, then the stall released
     - ``FIFO_FIRST``, ``FIFO_LAST``, ``DL_FIFO_FIRST`` and ``DL_FIFO_LAST`` keep the first range
       through the clear and then hold the second; both drop counters
   * - ``spec_ul_enable_after_half0``
     - spec_stream
     - ``ENABLE`` at 0 from the beat after the half 0 of subcarrier 20 to the half 0 of
       subcarrier 26
     - the waiting half 0 discarded without a lone report, no output for subcarrier 20, pairing
       again from subcarrier 26, no length error, the occurrence keeps its weights
   * - ``spec_dl_enable_pause``
     - spec_stream
     - ``ENABLE`` at 0 for ten layer beats inside group 0 of a downlink symbol
     - ``DL_DROP_CNT``, no framing error, the occurrence keeps its weights and the next group
       fetches its own
   * - ``spec_dl_out_of_range``
     - spec_stream
     - layer beats of subcarrier 200 one cycle after accepted beats, inside a group and between
       two groups
     - two framing errors and no overflow, the beats after them accepted, both occurrences with
       their weights
   * - ``spec_dl_tlast_framing``
     - spec_stream
     - a downlink symbol with ``tlast`` on subcarrier 50 that goes on to its end, then a
       symbol without ``tlast``
     - ``m_dl_ant_tlast`` on half 1 of subcarrier 50, three framing errors, every beat
       processed with the weights of its occurrence
   * - ``spec_hold_timeout_zero``
     - spec_stream
     - ``HOLD_TIMEOUT`` at 0, the CE of a second DMRS symbol 6,000 cycles before the reader
       reaches it
     - no discard, ``TIMEOUT_CNT`` 0, the held commit published and used after the release
   * - ``spec_skipped_dmrs_symbol``
     - spec_traffic
     - two DMRS symbols, the CE of the second sent and its antenna symbol never sent
     - the reader moving past the skipped symbol releases the held commit, so the symbols after
       it use index 1 with no discard
   * - ``spec_dl_layers_across_boundary``
     - spec_stream
     - the first antenna beat of the next slot, whose table has no downlink layers in group 0,
       in the middle of group 0 of a downlink symbol
     - the occurrence keeps the layer count of its first beat and its weights, group 1 after
       the boundary finds the table of its own slot, and group 0 of the new slot is a zero-layer
       occurrence
   * - ``spec_inflight_zero_slots``
     - spec
     - ``DL_INFLIGHT`` at 0 with seven downlink groups holding H slots, a downlink group dropped
       for its length, one-beat downlink groups 1 to 5 cycles after its last beat, then
       ``DL_INFLIGHT`` at 8
     - ``NO_SLOT`` for the groups that start 1 to 4 cycles after the last beat and a slot for
       the one at 5; no downlink retirement while ``DL_INFLIGHT`` is 0; the posted jobs used
       after the write; an uplink group in a reserved slot
   * - ``spec_soft_reset_frees_slots``
     - spec
     - eight downlink jobs posted and holding H slots while ``DL_INFLIGHT`` is 0, a soft reset,
       nine downlink groups and an uplink group, then ``DL_INFLIGHT`` at 8
     - the soft reset frees the slots, so eight groups are accepted and the ninth is
       ``NO_SLOT``; ``RETIRE_DL_CNT`` of 8; the four SRS groups of each group after the reset
       cancel each other down to the last, which is promoted and used (``DL_CANCEL_CNT``,
       ``DL_PROMOTE_CNT``)
   * - ``spec_ce_drop_priority``
     - spec
     - CE groups that meet two or three drop causes, a group whose later beats carry other tags
     - the first cause in table order in ``CE_DROP_INFO`` after each group, tags from the first
       beat
   * - ``spec_ce_drop_direction``
     - spec
     - uplink and downlink CE groups dropped for every cause, a ninth downlink group while eight
       hold H slots, then one sent while ``ENABLE`` is 0
     - ``CE_DROP_INFO`` with the direction after each drop, ``DISABLED`` reported before
       ``NO_SLOT``, ``CE_DROP_CNT`` and ``DL_CE_DROP_CNT`` per cause, the uplink group after the
       downlink ``NO_SLOT`` accepted
   * - ``spec_drop_report_collisions``
     - spec
     - a ``GROUP`` drop whose report, 4 cycles after its last beat, meets a clear of its
       counter, a clear of ``STATUS.CE_DROP`` or a read, 3 to 5 cycles after the last beat
     - the counter keeps the increment of its clear's cycle, the status bit stays set, and a
       read whose wait cycle is the report cycle returns the value before the report
   * - ``spec_random_rst_n``
     - spec_random
     - as ``random_mixed`` at 9 PRBs over three slots, with ``rst_n`` at a random cycle of the
       second slot for a random number of cycles and the block configured again before the third
     - both streams against the model, outputs in flight at the reset lost only as a tail,
       occurrences with weights in both directions after the reset, counters of both directions
   * - ``spec_mixed_weight_latency``
     - spec_full (release)
     - the slot of ``mixed_full_carrier``, whose CE groups alternate every 95 cycles (two groups
       per 190 cycles), with ``RETIRE_UL_CNT`` and ``RETIRE_DL_CNT`` read back to back
     - the latency from the last CE beat to the retirement of every job, within the 6-cycle
       read period; ``WLAT_MAX`` at most 2,000 and both latency registers equal to the worst job
   * - ``spec_mixed_weight_latency_190``
     - spec_full (release)
     - as ``spec_mixed_weight_latency`` with one CE group every 190 cycles and the next symbol
       two symbols after the DMRS symbol
     - as ``spec_mixed_weight_latency``, no CE group dropped, every downlink group of the next
       symbol with weights
   * - ``spec_clears_at_slot_boundary``
     - reduced_concurrent
     - 1 PRB, clears of ``STATUS.SLOT`` and ``STATUS.CARRY``, ``CARRY_CNT`` and ``SWAP_CNT``
       completing 0 to 4 cycles after a boundary cycle, each after a boundary that set them,
       and reads of ``IRQ_PENDING`` with their wait cycle 0 to 3 cycles after one
     - the bits set and the counter at 1 after a clear completing up to the second cycle after
       the boundary cycle and cleared after a later one, ``irq`` over the seven cycles from the
       boundary cycle, ``IRQ_PENDING`` before and after the change
   * - ``spec_fifo_drop_clear``
     - reduced_concurrent
     - both outputs stalled and their FIFOs full, then single subcarriers, with reads of
       ``FIFO_LAST`` and ``DL_FIFO_LAST`` whose wait cycle moves across the drop, then clears of
       the drop's status bit and counter 2 cycles before to 2 cycles after the drop cycle
     - a clear in the drop cycle leaves the bit set with the drop in both capture registers and
       the counter at 1, an earlier clear gives the same, a later one clears the bit and keeps
       the first capture register
   * - ``spec_soft_reset_meets_boundary``
     - reduced_concurrent
     - an armed shadow and a boundary beat with a pair of layer beats of the slot before, 2 and
       1 cycles before, in, 18 and 19 cycles after the completion cycle of a soft reset write,
       then the same slot again
     - a boundary for the beats before the completion cycle and from the 19th cycle on, none in
       between, and none when the slot resumes after a boundary; the overflow of the second
       layer beat counted only before the completion cycle
   * - ``spec_dl_first_beat_tlast``
     - reduced_concurrent
     - the first layer beat after ``ENABLE`` returns or after a soft reset, at a subcarrier
       other than the expected one, with and without ``tlast``
     - a framing error only for ``tlast`` at another subcarrier than the last
   * - ``spec_soft_reset_held_half0``
     - reduced_concurrent
     - two subcarriers in each direction behind stalled outputs, a soft reset while the outputs
       offer the first uplink output and the first half 0
     - only the offered beats delivered after the stall, the half 1 and the FIFO contents lost,
       new input after the reset delivered
   * - ``spec_old_ce_at_slot_boundary``
     - reduced_concurrent
     - the CE group of slot n starting in the boundary cycle of slot n + 3 and one cycle later,
       in both directions
     - accepted in the boundary cycle from the third slot table, ``LATE`` one cycle later
   * - ``spec_enable_meets_ce``
     - reduced_concurrent
     - ``ENABLE`` written to 0 completing in the cycle of a CE group's last beat or the one
       before, and to 1 completing in the cycle of its first beat or the one before, both
       directions
     - ``DISABLED`` only when a beat falls after the completion cycle of the write to 0 or in or
       before that of the write to 1
   * - ``spec_ul_publication_meets_first_beat``
     - reduced_concurrent
     - runs from ``rst_n`` with the same steps, with the symbol after the DMRS symbol starting
       120 to 260 cycles after the last CE beat
     - missing up to some offset and detected from there on, every subcarrier of an occurrence
       the same way
   * - ``spec_latency_clear``
     - reduced_concurrent_jobs
     - one job per run from ``rst_n``, reads of ``WLAT_MAX`` and ``WLAT_DL_MAX`` whose wait
       cycle moves across the job's retirement, then clears 1 cycle before, in and 1 cycle
       after the cycle that loads the latency
     - the latency kept by a clear in or before that cycle and cleared by a later one
   * - ``spec_freed_slot_uplink``
     - reduced_concurrent_jobs
     - ``DL_INFLIGHT`` at 0 with eight downlink groups holding H slots, seven uplink jobs and a
       one-beat uplink group taking the others, one-beat uplink groups 1 to 5 cycles after its
       last beat
     - ``NO_SLOT`` for the groups that start 1 to 4 cycles after the last beat and a slot for
       the one at 5, no uplink retirement before them
   * - ``spec_dl_publication_meets_first_beat``
     - reduced_concurrent_jobs
     - runs from ``rst_n`` with the same steps, two SRS groups of a downlink group (symbols 0
       and 2, ``DL_SWITCH`` at 1) and symbol 3's first layer beat 100 to 300, 1,995, 2,000 and
       2,040 cycles after the second SRS group's last CE beat
     - the version of symbol 2 or missing, never that of symbol 0, and the version of symbol 2
       from 2,000 cycles on; cover: the commit lands within 300 cycles
   * - ``spec_release_meets_timeout``
     - reduced_concurrent_jobs
     - ``HOLD_TIMEOUT`` at 200, runs from ``rst_n`` with the same steps in which the reader
       reaches a held commit's DMRS symbol 250 to 450 cycles after its CE, every cycle near the
       timeout
     - each run publishes (``TIMEOUT_CNT`` 0, the next symbol detected) or discards
       (``TIMEOUT_CNT`` 1, the next symbol missing), and the outcome changes once
   * - ``spec_soft_reset_meets_ce_report``
     - reduced_soft_reset_report
     - one-beat CE groups of an out-of-range group number ending 1 to 6 cycles before the
       completion cycle of a soft reset write, so that the drop report falls 3 cycles before to
       3 cycles after it
     - the drop counted only when its report comes before the completion cycle
   * - ``spec_soft_reset_meets_fifo_drop``
     - reduced_soft_reset_report
     - the uplink output stalled and its FIFO full, the drop cycle of a single subcarrier found
       as in ``spec_fifo_drop_clear``, then before each soft reset write a full FIFO again and a
       subcarrier whose drop falls 2 cycles before to 2 cycles after the completion cycle
     - the drop counted in ``FIFO_DROP_CNT`` only when it comes before the completion cycle
   * - ``spec_fifo_free_meets_arrival``
     - reduced_fifo_free, fifo_free
     - both outputs stalled and their FIFOs full, then single subcarriers with ``tready`` high in
       exactly one cycle: the last input cycle of the subcarrier and each cycle from two before
       the cycle in which its output reaches the FIFO (interface specification) to two after it,
       on the downlink with a half 1 and, in the two cycles before, with a half 0 offered; then
       eight subcarriers back to back with ``tready`` high for five cycles (ten on the downlink)
       from one cycle before the arrival of the third output, and from that arrival
     - every output kept exactly when an entry is free in its arrival cycle, where a beat (a half
       1 on the downlink) accepted in an earlier cycle frees one and a beat accepted in the same
       cycle does not; the status bit, the drop counter and both capture registers exactly, the
       first and last dropped of the eight included; every kept output delivered, and
       ``FIFO_DROP_CNT`` and ``DL_FIFO_DROP_CNT`` equal to the outputs not delivered
   * - ``spec_quasi_static_weights``
     - reduced_quasi_static_weights
     - runs from ``rst_n`` at 8 PRBs with the CE of DMRS and SRS symbol 1, data symbols 2 and 6
       that use it, the CE of symbol 6 and data symbol 7; ``PIVOT`` (threshold 0, 2^16 and 2^23,
       once with ``SKIP``) and ``DL_POWER`` written inside the second CE group of symbol 1,
       after its last CE group with its jobs in flight, and inside data symbol 2
     - every occurrence that uses a job whose CE group started after the write bit for bit as
       the model with the write as made, with a certain outcome, and some output different from
       a run without the write; every other occurrence as that model, or as one with the write
       moved to the cycle before the first CE group after it (old value) or before the first CE
       group whose job may be in progress (new value); every output once, in order, at the
       specified latency; counters within the range of the models, ``MISSING_CNT`` and
       ``DL_MISSING_CNT`` as the outputs show
   * - ``spec_quasi_static_flow``
     - reduced_quasi_static_flow
     - as ``spec_quasi_static_weights``, with ``HOLD_TIMEOUT`` changed between its maximum and
       600 while the commits of symbol 6 are held for 3,400 cycles, and ``DL_INFLIGHT`` changed
       to 0 (non-zero again after symbol 7, with a downlink symbol 8) and to 1
     - as ``spec_quasi_static_weights``; symbol 7 missing when the held commits time out; no
       downlink job whose CE group started after a write of 0 retires before issue is allowed
       again, and the downlink symbol after it uses their commits
   * - ``spec_quasi_static_n_prb``
     - reduced_quasi_static_n_prb
     - ``N_PRB`` changed from 8 to 4 and from 4 to 8 inside group 0 of a data symbol of both
       directions, and inside the CE group of group 1 or group 0, then two symbols at the new size
     - each output of the symbol in progress present or not, and as the model where present; the
       framing and length counts within the range of the models; the symbols after the write as
       the model with the new size (group 0 of the second one detected, so the awaited group
       wraps at the new last group), and the CE of group 1 accepted or dropped as ``GROUP`` at
       the new size
   * - ``spec_pivot_threshold_range``
     - reduced_pivot_threshold
     - ``PIVOT.THR`` of 2^16, 2^23 - 1, 2^23, 2^23 + 1, 1.5 x 2^23 and 2^24 - 1 written without
       traffic, each in a run from ``rst_n`` with one CE group per group and direction and a data
       symbol
     - pivot flags of both directions as in the model

The entries are the pytest functions in ``dv/tests/top`` (``test_top_basic``,
``test_top_dl_basic`` and so on), one file each so that ``make test`` can spread them over its
workers. The uplink tests are in ``top_cocotb.py`` and the downlink and mixed tests in
``top_dl_cocotb.py``, and the tests written from the interface specification alone in
``top_spec_cocotb.py``, with those of requests that meet at the reduced configuration in
``top_concurrent_cocotb.py``. They share one Verilator build in ``build/top_build``, made once under a
file lock, and keep their results in ``build/top_<entry>``. The entries marked ``release`` in the
tables run at 273 PRBs and only in ``make release-tests``, outside CI. Of the full-carrier tests
at ``CFG_DEFAULT``, CI runs ``mixed_full_carrier`` alone (entry mixed_full, in
``test_top_full.py``). Unlike ``full_carrier`` it shows the uplink weight latency at full rate
with downlink jobs pending, and it covers the partial last group in both directions. A later
full-carrier sequence goes into the same file, marked ``release`` unless it takes the place of
mixed_full as the one that CI runs. The full-carrier entries are marked ``slow`` and can be left out with ``-m "not slow"``. The basic entry is marked ``mutant``
and is the top-level subset of the mutant runs. The downlink entries are selected with
``-k dl``. A chosen set of tests runs with ``python dv/tests/top/top_run.py smoke,dl_smoke``. A
failing test leaves its run in ``build/top_<entry>/<test>.run.pkl.gz`` for an offline replay of
the model.

TDD frame and downlink switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of release 1.1 are in ``dv/tests/top/top_tdd_cocotb.py`` and run through
``test_top_tdd.py``. Each derives the outcomes that the rules of the interface specification
decide for its own stimulus and also scores every output against the model. An occurrence less
than 2,000 cycles after the last CE beat of its version may be missing in both.

.. list-table::
   :header-rows: 1
   :widths: 20 12 34 34

   * - test
     - entry
     - stimulus
     - checks and cover points
   * - ``tdd_frame``
     - tdd_frame
     - three DDDSU frames at 14 PRBs, SRS in symbol 12 or 13 of the special slot, DMRS in the
       special and uplink slots, each slot with its own table, a zero-layer group
     - downlink slots use the SRS of the frame before, promotion at a zero-layer occurrence,
       uplink versions across slots, boundaries from both streams, switch counters
   * - ``tdd_gap_switch``
     - tdd_frame
     - SRS of every group in symbol 13 of the special slot, ``DL_SWITCH`` 4
     - group 0 of the first downlink symbol after the gap uses the new version in every frame
   * - ``tdd_switch_in_slot_4``, ``tdd_switch_in_slot_11``
     - tdd_switch
     - SRS of group 0 in symbol 2 and of group 1 in symbol 5 after an older SRS, ``DL_SWITCH`` 4
       and 11, writes of 0 and 15 to ``DL_SWITCH``
     - each group switches at its SRS symbol plus ``DL_SWITCH`` and the symbol before keeps the
       older version; the register keeps its field
   * - ``tdd_close_srs_cancel``, ``tdd_close_srs_promote`` and their ``_loaded`` twins
     - tdd_switch
     - SRS in symbols 2, 12 and 13 of one slot, the last counted before or after the stream
       reaches the activation of the second; uplink CE groups that delay the downlink jobs
     - cancellation leaves the older version until the newest activates, promotion uses each in
       turn, the outputs do not depend on the commit times, ``DL_CANCEL_CNT``,
       ``DL_PROMOTE_CNT``
   * - ``tdd_srs_meets_occurrence``
     - tdd_switch_order
     - an SRS group whose last CE beat comes a few cycles before, in or after the first beat of
       an occurrence of its group at the activation of an older pending version
     - counted in that cycle or before, it cancels the pending version; counted later, it finds
       it promoted
   * - ``tdd_promote_without_fetch``
     - tdd_switch_order
     - pending versions at an occurrence made missing by the spacing rule and at a zero-layer
       occurrence, each followed by a newer SRS
     - both occurrences promote
   * - ``tdd_pivot_skip_switch``
     - tdd_switch_order
     - an SRS of a rank-deficient channel discarded under ``PIVOT.SKIP``
     - the group missing from its activation until the next version, the other group switching
   * - ``tdd_same_tag_settled``, ``tdd_same_tag_back_to_back``
     - tdd_switch_order
     - one SRS counted twice with different estimates, the first job committed before or after
       the second count
     - the second estimate's weights from the activation on
   * - ``tdd_lead_one_slot``
     - tdd_streams
     - the downlink stream two slots ahead of the CE of an SRS and a DMRS in symbol 13, and a CE
       group three slots behind
     - every CE group of the slot two behind accepted, promotion at each group's next
       occurrence after its activation passed, the uplink uses that slot's DMRS, ``LATE`` three
       slots behind
   * - ``tdd_three_lookups``
     - tdd_streams
     - CE groups, uplink and downlink occurrences that start together, into the next slot
     - every lookup answered as if alone, layer counts per group and slot in the outputs
   * - ``tdd_first_slot_zero``
     - tdd_streams
     - a layer beat of slot 0 as the first beat after ``rst_n``, then the downlink alone
     - a boundary at that beat, the block running on the downlink stream alone
   * - ``tdd_slot_wrap``
     - tdd_streams
     - downlink alone through slots 65,534 to 1, SRS in slot 65,535 symbol 12 and slot 0
       symbol 13
     - activation across the slot wrap, the CE after the next slot started still found
   * - ``tdd_boundary_both_streams``
     - tdd_streams
     - beats of both streams in one cycle of one slot, of two slots, and an uplink beat that
       opens a slot with a layer beat of the slot before
     - one boundary to the newer slot, the other beat on the tables after it
   * - ``tdd_srs_meets_boundary``
     - tdd_streams
     - the first beat of an SRS group of slot n + k a cycle before, in or after the layer beat
       that opens that slot
     - ``LATE`` up to the boundary cycle, counted and used from the cycle after
   * - ``tdd_srs_dropped``
     - tdd_drops_resets
     - a burst of SRS groups with eight ``NO_SLOT`` drops and one ``LENGTH`` drop
     - the dropped groups keep their version, no cancellation
   * - ``tdd_soft_reset_mid_refresh``, ``tdd_rst_n_mid_refresh``
     - tdd_drops_resets
     - either reset with a current and a pending version and jobs in flight, a layer beat and a
       read in the first cycle after it
     - every group missing until an SRS counted after the reset is promoted; ``DL_SWITCH`` kept
       by the soft reset and back to 4 after ``rst_n``
   * - ``tdd_window_after_swap``
     - tdd_drops_resets
     - window writes and reads, a read of ``ID`` and an ``ALLOC_CTRL`` write at offsets around
       several swaps
     - window transfers and the arm held by the copy, ``ID`` with one wait state, the written
       counts taken at the next boundary
   * - ``tdd_soft_reset_mid_copy``, ``tdd_rst_n_mid_copy``
     - tdd_drops_resets
     - either reset 40 cycles after a swap, during the copy
     - the soft reset keeps the shadow, ``rst_n`` clears it, and the next boundary takes the
       shadow as it reads
   * - ``tdd_random_a``, ``tdd_random_b``, ``tdd_random_c``
     - tdd_random
     - random TDD slots (downlink run, guard, uplink run), layer counts, DMRS and SRS symbols,
       ``DL_SWITCH`` drawn once, CE up to three symbols after its data, seeds 8601 to 8603
     - every output against the model
   * - ``tdd_frame_273``, ``tdd_srs_symbol_273``
     - tdd_full (release)
     - one DDDSU frame at 273 PRBs, and a full-rate SRS symbol at one group per 190 cycles with
       ``DL_INFLIGHT`` at its reset value
     - no group dropped, every job within 2,000 cycles, every group of the activation symbol with
       the new version
   * - ``tdd_commit_meets_promotion``
     - tdd_commit_sweep
     - a commit swept across the promotion of its own version in many slots, more commits than
       the bank has slots
     - the version or missing at the promotion, the version 2,000 cycles on, no slot overwritten
       while current
   * - ``tdd_repeat_group_switch``
     - tdd_rules_reduced
     - ``DL_SWITCH`` 1, a symbol over both groups without ``tlast`` and a jump back to
       subcarrier 0, with SRS groups of symbols 3 and 12 counted and loaded between the passes
     - the second occurrence of group 0 on the SRS of symbol 3 and the first on the version
       before, group 1 on its old version until symbol 13, one framing error, switch counters
   * - ``tdd_switch_write_pending``
     - tdd_rules_reduced
     - ``DL_SWITCH`` written from 4 to 1 while an SRS is pending, and from 1 to 4 while another
       is pending
     - the first used from symbol 8 instead of 10 and the second from 13 instead of 10, a
       version promoted before the second write kept
   * - ``tdd_switch_write_meets_first_beat``
     - tdd_rules_reduced
     - a write of 1 to ``DL_SWITCH`` completing 2 cycles before to 9 cycles after the first beat
       of an occurrence at which a pending version is due at 1 and not at 4, one offset per slot
     - the new value from the first beat's cycle back, the old one from 8 cycles on, one version
       per occurrence in between; the value that each offset used is recorded in the run's
       measured values

The reduced configuration runs ``tdd_frame``, ``tdd_gap_switch``, the close-SRS and switch-order
tests, ``tdd_switch_in_slot_4``, ``tdd_commit_meets_promotion``, the stream and reset tests
except ``tdd_three_lookups`` and ``tdd_srs_dropped``, and the three random seeds, through the
``_reduced`` entries of ``test_top_tdd.py``. The three tests of ``tdd_rules_reduced`` run at
``CFG_REDUCED`` only.

The probes in ``dv/tests/top/top_tdd_probe_cocotb.py`` run at ``CFG_REDUCED`` through the
entries ``test_top_tdd_probe[<test>]`` of ``test_top_tdd_probe.py``, one simulation each. They
were written from the interface specification for cases that the tests above leave out, and they
score every output against the model and the outcome that the rules give, with the switch and
drop counters.

.. list-table::
   :header-rows: 1
   :widths: 20 12 34 34

   * - test
     - entry
     - stimulus
     - checks and cover points
   * - ``probe_dl_no_srs``
     - tdd_probe
     - the downlink alone through two slots with no SRS ever, zero-layer groups in each slot
     - missing or zero by the layer count, ``DL_MISSING_CNT`` one per occurrence with layers,
       ``STATUS.DL_MISSING``, no promotion
   * - ``probe_last_uplink_srs_switch_1``, ``probe_last_uplink_srs_switch_14``
     - tdd_probe
     - SRS in symbol 13, the last of an uplink slot, before a downlink slot, ``DL_SWITCH`` 4
       and then 1 or 14, the second across the slot wrap
     - the switch at symbol 0 (first beat after the gap) or 13 of the downlink slot, the symbol
       before on the older version although the new one is loaded
   * - ``probe_switch_per_frame``
     - tdd_probe
     - four frames with ``DL_SWITCH`` 14, 1, 13 and 3 written between them and SRS in symbols
       0, 13, 5 and 2
     - activation at the SRS symbol plus the value written before its SRS, promotion after the
       gap when the activation falls in the uplink slot
   * - ``probe_consecutive_uplink_srs``
     - tdd_probe
     - SRS of a group in symbol 13 of two consecutive uplink slots with the downlink stream
       silent, the promotion of the newer one swept over the commits of both, a round with the
       older one committed first
     - the older one cancelled and never used, the version before kept at symbol 2, the newer
       one from symbol 3, ``DL_CANCEL_CNT``, ``DL_PROMOTE_CNT``
   * - ``probe_dl_lag``
     - tdd_probe
     - the downlink stream two and then three slots behind the uplink stream, SRS CE groups of
       the lagging slot before and after its table is dropped
     - the table of its own slot two behind, L = 0 without a missing event three behind, a
       promotion at that occurrence, ``LATE`` for the CE group, no cancellation
   * - ``probe_ul_lag``
     - tdd_probe
     - the uplink stream one and two slots behind the downlink stream, DMRS in the slot before
     - the DMRS of the slot before used one behind and missing two behind
   * - ``probe_soft_reset_loaded_pending``
     - tdd_probe
     - soft reset with a current and a committed pending version, the first layer beat after it
       in mid-symbol in its first cycle
     - missing from that beat on, also at the pending version's activation, zero-layer groups
       zero, no boundary, counters kept
   * - ``probe_soft_reset_boundary_first_cycle``
     - tdd_probe
     - soft reset with an armed shadow, a layer beat of the next slot in the first cycle after
       it, then an SRS CE group of the slot before
     - a swap at that beat with the armed table, the kept table of the slot before found by the
       CE group and its version used
   * - ``probe_first_beat_older_slot``
     - tdd_probe
     - after ``rst_n`` a CE group first, then a layer beat of slot 40,000
     - ``LATE`` without a boundary, then a boundary at a slot that is not newer than 0
   * - ``probe_first_beats_apart``
     - tdd_probe
     - after ``rst_n`` the first beats of both streams in one cycle, slots 32,768 apart
     - one boundary, to the antenna beat's slot, L = 0 for the other slot
   * - ``probe_srs_out_of_order``
     - tdd_probe
     - the CE of SRS in symbol 9 counted before that of symbol 8
     - port order: symbol 8 cancels symbol 9 and is used from its activation
   * - ``probe_srs_meets_switch_boundary``
     - tdd_probe
     - ``DL_SWITCH`` 1 and SRS in symbol 13, the layer beat that opens the next slot two cycles
       before to two cycles after the last CE beat
     - counted in that cycle or before, promoted at symbol 0 (new version or missing), counted
       later, the older version at symbol 0
   * - ``probe_cancel_churn``
     - tdd_probe
     - 160 SRS groups with no layer beat between them, 158 cancelled versions, more than the
       bank's 144 slots
     - the last version loaded and used 2,000 cycles on, ``DL_CANCEL_CNT``, ``RETIRE_DL_CNT``
   * - ``probe_soft_reset_splits_ce_group``
     - tdd_probe
     - soft reset with two beats of an SRS CE group before the completion cycle and two in the
       first cycles after the reset
     - the two after it dropped as ``LENGTH`` and reported, nothing counted, the group sent
       again used from its activation
   * - ``probe_back_to_back_one_prb``, ``probe_back_to_back_partial``
     - tdd_probe
     - layer symbols back to back at one beat every two cycles, at 1 PRB (one group of 12
       subcarriers) and 9 PRBs (a last group of 12), a switch among them
     - no occurrence missing, each group switching at its own symbol
   * - ``probe_srs_meets_prefetch``
     - tdd_probe
     - the last CE beat of a newer SRS from 60 cycles before to 4 cycles after the first beat of
       group 1 in a running symbol, at the activation of a loaded pending version
     - counted in that cycle or before, the pending version cancelled and the current one
       used; counted later, the pending one promoted and used
   * - ``probe_layer_count_changes``
     - tdd_probe
     - a version formed with 2 and 1 layers used in slots whose tables give 1 and 2, and 0
     - the stored weights applied to every layer of the beat, bit for bit against the model,
       zero with a loaded version when the layer count is 0
   * - ``probe_soft_reset_after_missing_event``
     - tdd_probe
     - at 1 PRB a soft reset completing 33, 40 and 60 cycles after the first beat of a missing
       occurrence, with its beats in the input delay or the precoder
     - the missing event counted every time, the occurrence after each reset missing, no framing
       error

Specification probes
~~~~~~~~~~~~~~~~~~~~

The probes in ``dv/tests/top/top_spec_probe_cocotb.py`` run at ``CFG_REDUCED`` through the
entries ``test_top_spec_probe[<test>]`` of ``test_top_spec_probe.py``, one simulation each. They
were written from the interface specification for the rules outside the TDD frame that the tests
above exercise least. Each scores every output against the model and also checks the outcome
that the rules give for its own stimulus, with the counters that the rule names.

.. list-table::
   :header-rows: 1
   :widths: 20 12 34 34

   * - test
     - entry
     - stimulus
     - checks and cover points
   * - ``probe_ul_back_to_back_partial``
     - spec_probe
     - N_PRB 1, 3, 5, 9 and 13, four symbols back to back at one beat per cycle, at 13 PRBs a
       group without CE and a zero-layer group between groups with weights, a CE group one
       above the last group
     - every group with weights, missing or zero by the rules, so group 0 follows a last group
       of 24 beats with its weights; ``tlast`` on the last subcarrier only; no framing, length
       or lone report; ``GROUP`` drops
   * - ``probe_ul_273_back_to_back``
     - spec_probe
     - 273 PRBs, CE of every group with layers, two symbols back to back at one beat per cycle,
       group 67 with no layers
     - group 68 (12 subcarriers) after a zero-layer occurrence and group 0 after group 68 with
       weights, ``tlast`` on subcarrier 3,275, ``MISSING_CNT`` from the DMRS symbol only
   * - ``probe_full_rate_ready``
     - spec_probe
     - 13 symbols on both data streams at their full rates, ``m_ul_layer_tready`` random with
       800 cycles low and 800 cycles high in every second cycle, ``m_dl_ant_tready`` low for
       300 cycles
     - every output once and in order with no drop while at least 300 uplink and 250
       downlink beats are held, no FIFO drop counted or reported, both directions with weights
   * - ``probe_ul_version_expiry``
     - spec_probe
     - three slots: two DMRS of group 0 and ``ul_layers`` written as 31 in the first, a DMRS
       whose CE never comes, one layer for weights of two and a group with no layers in the
       second, no DMRS in the third
     - the layer count stored as ``num_layer``; the first slot's last version used in the
       second up to its own DMRS and missing after it; both layers of the two-layer weights
       detected; zero although weights are loaded; every group of the third slot missing
   * - ``probe_publish_mid_occurrence``
     - spec_probe
     - one group, a symbol at one beat every 24 cycles during which the CE of its DMRS ends, and
       in the next slot a CE of a later DMRS held through such a symbol and released by the
       next one
     - both slow occurrences on the version before on every subcarrier and the next symbol on
       the new one; ``RETIRE_UL_CNT`` at the end of each slow symbol (retired, and not while
       held); ``WLAT_MAX`` at least the hold
   * - ``probe_soft_reset_held_publication``
     - spec_probe
     - ``HOLD_TIMEOUT`` of 3,000, the CE of a second DMRS held, a soft reset 400 cycles later,
       then that CE again
     - no ``TIMEOUT`` event, ``TIMEOUT_CNT`` or ``TIMEOUT_INFO`` after the time-out would have
       passed; the held jobs never retire (``RETIRE_UL_CNT`` of 2 before and 4 at the end, the
       model giving exactly these counts); ``WLAT_MAX`` within the model's range; missing until
       the CE sent again is published, then its version
   * - ``probe_soft_reset_jobs_in_flight``
     - spec_probe
     - 64 PRBs, 16 one-layer CE groups back to back, the first eight holding the uplink H slots,
       a soft reset 8 cycles after the last, 16 groups with other estimates from the first cycle
       after it
     - 16 ``NO_SLOT`` drops, eight of each burst (the model giving exactly 16),
       ``RETIRE_UL_CNT`` of 0 after the reset and 8 at the end (the model giving exactly 8),
       ``WLAT_MAX`` within the model's range, groups 0 to 7 of the next symbol detected with the
       second estimates and the others missing
   * - ``probe_accuracy_spread``
     - spec_probe
     - 64 PRBs, two users 20 dB apart in every group, Rayleigh and line of sight, the strong
       user at 0 and 30 dB SNR
     - error vector of every group's detected layers at most -40 dB against the float64 MMSE
       reference
   * - ``probe_ul_tlast_on_half0``
     - spec_probe
     - ``s_ul_ant_tlast`` on the half 0 of the last subcarrier, the next symbol from the cycle
       after its half 1
     - every subcarrier detected, no ``m_ul_layer_tlast`` in that symbol, ``UL_FRAMING_CNT`` of
       2, ``UL_LENGTH_CNT`` of 1, no lone beat
   * - ``probe_register_writes_in_traffic``
     - spec_probe
     - four symbols with an out-of-range beat each, and during them writes to ``CTRL`` with
       reserved bits and an ``N_PRB`` of 511, ``DL_SWITCH`` with a field of 0, all ones to
       ``IRQ_EN`` and every read-only register, ``STATUS`` and a counter with no strobe, the
       reserved ``STATUS`` bits, then one W1C bit and one counter byte
     - ``N_PRB`` and ``DL_SWITCH`` kept, the traffic unchanged, read-only registers (``HWCFG``
       0x10450208) unchanged, ``IRQ_EN`` of 18 bits, only the last two writes clear,
       ``STATUS`` and ``IRQ_PENDING`` as in the model with ``irq`` high, framing and length
       counts
   * - ``probe_alloc_fields_per_slot``
     - spec_probe
     - two slots with the same estimates and ``ul_nvar`` and ``dl_reg`` 8 times larger in the
       second, the CE of the first slot's symbol 13 after the second slot has opened
     - the late CE groups formed with their own slot's fields and the second slot's with its
       own, in both directions; a setup check that the fields change the weights
   * - ``probe_ul_ce_out_of_order``
     - spec_probe
     - DMRS in symbols 2 and 7, the CE of symbol 7 before that of symbol 2, which comes for
       group 0 after the reader has passed symbol 8, then the CE of symbol 7 of group 0 again
     - symbol 8 on version (n, 1); the late CE published at once, so group 0 of symbol 9 is
       missing (open in the model) and group 1 keeps (n, 1); (n, 1) again after the CE is sent
       again; ``MISSING_CNT`` of 5, ``RETIRE_UL_CNT`` of 4
   * - ``probe_missing_count_soft_reset``
     - spec_probe
     - no DMRS, a zero-layer group, soft resets completing 60 cycles into an occurrence (which
       resumes after it), and 8, 4 and 0 cycles after the first beat of a short symbol
     - the occurrence split by the reset counted twice, the one 8 cycles before counted, the
       beats of the completion cycle ignored, ``MISSING_CNT`` of 10 or 11 as the model's range,
       the value read recorded in the run's measured values
   * - ``probe_pivot_timeout_capture``
     - spec_probe
     - a flagged uplink job of group 1, a flagged downlink job of group 0, a held second-DMRS
       commit of group 1 timed out, two flagged jobs lost in a soft reset, then ``rst_n``
     - ``PIVOT_INFO`` 0x0001 then 0x8000, ``TIMEOUT_INFO`` 1, both kept by the soft reset and 0
       after ``rst_n``, each also against the model's set of values with ``PIVOT_CNT`` and
       ``TIMEOUT_CNT``

Uplink prefetch
~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/top_prefetch_cocotb.py`` run in one simulation per configuration,
through ``test_top_prefetch`` and ``test_top_prefetch_reduced``, except the three publication
tests, which run alone through ``test_top_prefetch_publication`` and
``test_top_prefetch_publication_reduced``. They place short group occurrences at one beat per
cycle and check the outcome of each occurrence at ``m_ul_layer`` where the model leaves it
open. They also check the input error counters. The ports do not fix the cycle of a publication.
Two of the publication tests hold a commit until a beat releases it, which places the
publication within the 8 cycles that the latency table of the interface specification gives.

``prefetch_publication_lead`` needs the exact cycle, because the uplink rule counts its 31
cycles of lead from the publication and the test places an occurrence exactly that far after
it. It reads ``pub_valid`` and ``pub`` of ``olm_top``, the publication output of the weight
store, in every tick. The weight store document defines that cycle as the first in which a
prefetch of the group gets the new version, which is the publication that the rule counts.
These two nets are the only internal ones that a top-level test reads, and the build makes them
public for reading only (section Continuous integration). The harness of ``CFG_REDUCED``
reaches them through its ``u_top`` instance.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - test
     - stimulus
     - checks
   * - ``prefetch_partial_back_to_back``, ``prefetch_273_back_to_back``
     - seven symbols at N_PRB 1, 2, 5 and 6, and three at 273, back to back after the CE of
       every group
     - every group detected, no input error
   * - ``prefetch_after_short_symbol``
     - N_PRB 1, a symbol of one subcarrier just before a run of nine symbols
     - the first three of the run missing at ``CFG_DEFAULT`` (one at ``CFG_REDUCED``), the rest
       detected, one length error and no framing error
   * - ``prefetch_after_lone_half1``
     - the same with a lone half-1 beat of another symbol
     - the same outcomes, one framing error and one lone beat
   * - ``prefetch_after_two_lone_beats``
     - the same with lone half-0 beats of two other symbols 3 and 1 cycles before the run
     - the first five of the run missing at ``CFG_DEFAULT`` (one at ``CFG_REDUCED``)
   * - ``prefetch_worst_backlog_inside``, ``prefetch_worst_backlog_outside``
     - those two lone beats before a group 0 occurrence of 51 or 50 cycles (12 or 11 at
       ``CFG_REDUCED``)
     - group 1 after it detected at 51 (12) and missing at 50 (11)
   * - ``prefetch_publication_backlog_72``, ``prefetch_publication_clear_40``
     - N_PRB 8, the CE of group 1 for its second DMRS symbol held until group 0 of the next
       symbol (P) releases it, and group 1 (O) 72 cycles after P with lone beats 3 and 1 cycles
       before P, or 40 cycles after P without them
     - O with the new version, P with its weights in the second test, ``MISSING_CNT`` and
       ``TIMEOUT_CNT`` against the model, the placement of the beats and the release at P in
       the model
   * - ``prefetch_publication_lead``
     - N_PRB 5 and one slot per case with DMRS in symbol 2. The CE of group 0 comes before
       symbol 2, placed from the latency measured in the first slot so that group 0 is
       published while group 1 of symbol 2 (P) runs. P starts clear, 96 cycles after group 0 of
       symbol 2, and group 0 of symbol 3 (X) follows the publication seen at ``pub_valid`` by
       31, 32 or 36 cycles, or by 30 in two cases
     - X with the new version wherever it follows the publication by 31 cycles or more, a case
       with the publication 6 cycles after P and X 31 cycles after it, the conditions of the rule
       from the publications seen (group 0 once while P ran and not in X's first 4 cycles, group
       1 neither while group 0 ran nor in P's first 4 cycles), ``MISSING_CNT`` and
       ``TIMEOUT_CNT`` against the model. The cases at 30 cycles are logged.

A publication 6 cycles after P's first beat at the ports reaches olm_ulapply in the cycle in
which P's own request of group 0 is accepted, which is the tightest case for X. The store writes
no commit row while a prefetch reads (weight store document, section Port priority), and P's read
takes the 17 cycles after that request at ``CFG_DEFAULT`` and 4 cycles at ``CFG_REDUCED``. A
publication while P runs therefore falls at most 8 cycles after P's first beat or after the read,
and in these runs the publications 9 to 26 cycles after P (9 to 12 at ``CFG_REDUCED``) are not
reached. The weight latency moves by a few cycles from slot to slot, so each case with a
publication aimed at 2 to 8 cycles after P is tried in up to four slots until it lands there.
The log of the run gives the outcome of X by the publication's cycle after P's first beat and
X's spacing after the publication:

.. list-table::
   :header-rows: 1

   * - publication after P, cycles
     - X after the publication, cycles
     - ``CFG_DEFAULT``
     - ``CFG_REDUCED``
   * - 6
     - 30 (logged)
     - missing
     - new version
   * - 2 to 8 (2 and 4 to 8 at ``CFG_REDUCED``)
     - 31
     - new version
     - new version
   * - 6
     - 32
     - new version
     - new version
   * - 5 and 6 (6, 7 and 13 at ``CFG_REDUCED``)
     - 36
     - new version
     - new version
   * - 27 to 39 (14 to 22 at ``CFG_REDUCED``)
     - 31
     - new version
     - new version
   * - 31 (16 at ``CFG_REDUCED``)
     - 30 (logged)
     - new version
     - new version

The model gives X either outcome in every case, because it places a publication only within
its window. Three runs of each entry took 18 to 33 s (``CFG_DEFAULT``) and 6 s
(``CFG_REDUCED``) on two cores of a loaded machine, with the model already built, and both
entries run in ``make test``.

Uplink occurrence edges
~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/top_edges_cocotb.py`` run in one simulation per configuration, through
``test_top_edges`` and ``test_top_edges_reduced``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - test
     - stimulus
     - checks
   * - ``zero_layer_beat_before_own_group``
     - N_PRB 8, symbols 3 to 6 at one beat per cycle after the CE of both groups, and in
       symbols 4 and 5 a lone half-0 beat of group 1 from a slot without a table between the
       two groups, 1 and 2 cycles before group 1
     - the placement of the beats, group 1 after the lone beat open in the model and scored
       against it (the design detects it at both configurations), every other group with its
       weights, no output of the lone beats, two framing errors, one lone beat and one length
       error for each, ``MISSING_CNT`` against the model

Uplink hold release
~~~~~~~~~~~~~~~~~~~

The test in ``dv/tests/top/top_hold_cocotb.py`` runs at both configurations through
``test_top_hold`` and ``test_top_hold_reduced`` in ``test_top_hold.py``, one simulation each, and
scores every output against the model. It holds a commit of a second DMRS symbol and releases it
by a jump of the antenna stream over its group, inside ``HOLD_TIMEOUT``, so that a model that
waits for the group itself or for the next symbol gives the next symbol missing where the design
detects it.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - test
     - stimulus
     - checks
   * - ``hold_released_by_a_jump``
     - N_PRB 12, ``HOLD_TIMEOUT`` 2,400, group 1 with DMRS in symbols 2 and 7 and groups 0 and
       2 in symbol 2 alone, the CE of group 1 in symbol 7 while the antenna stream is in symbol
       2, then symbol 7 with group 0 and a jump to group 2 2,200 cycles after that CE, and
       symbol 8 2,300 cycles after the jump
     - group 1 of symbol 8 with the new version, group 0 of symbol 7 and groups 0 and 2 of
       symbol 8 with the first, the model's release at the jump with a publication bound that
       gives symbol 8 its weights, ``TIMEOUT_CNT``, ``MISSING_CNT``, ``UL_FRAMING_CNT``,
       ``UL_LENGTH_CNT`` and ``STATUS`` against the model, and the placement of the beats

Releasing occurrence
~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/top_release_cocotb.py`` run in one simulation per configuration,
through ``test_top_release`` and ``test_top_release_reduced`` in ``test_top_release.py``, and
score every output against the model. Each holds a commit of a second DMRS symbol until the
first beat of its own group in that symbol (O) releases it. The interface specification places
the check of O's first beat before that publication, so O uses the version loaded before the
release. The tests read the publication at ``pub_valid`` as the prefetch tests do (section Uplink
prefetch) and record its cycle after O's first beat in ``measured.json``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - test
     - stimulus
     - checks
   * - ``release_own_group_24``, ``release_own_group_whole``
     - N_PRB 8, group 1 with DMRS in symbols 2 and 7 and group 0 in symbol 2 alone, the CE of
       group 1 in symbol 7 while the antenna stream is in symbol 2, then symbol 7 2,600 cycles
       later with group 0 (P) cut to 24 cycles or whole (96 cycles) before O, and symbol 8 2,600
       cycles after symbol 7
     - O with the version of symbol 2 and group 1 of symbol 8 with the new one, group 0 of both
       symbols with its version, one publication of the new version at most 8 cycles after O's
       first beat, the model's release at O and its loaded outcome for O and for group 1 of
       symbol 8, ``MISSING_CNT``, ``TIMEOUT_CNT``, ``UL_FRAMING_CNT`` and ``UL_LENGTH_CNT``
       against the model, and the placement of the beats

In both tests at both configurations the publication came exactly 8 cycles after O's first beat,
which matches the weight store document: the beat reaches the store 5 cycles after it is
accepted, and a held commit released by it publishes with ``pub_valid`` 3 cycles later. O was
checked at olm_ulapply in the cycle in which the beat reached the store. Each entry took about
6 s on two cores, with the model already built.

Output drain, downlink commits and weight latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/top_drain_commit_cocotb.py`` run at both configurations through the
entries ``test_top_drain_commit[<test>-<configuration>]`` of ``test_top_drain_commit.py``, one
simulation each. Each scores every output against the model. The two FIFO tests take the cycle
from which each output could leave (its input cycle plus the specified latency) and count the
cycles in which ``tready`` is high, an output has arrived and is still waiting, and no output is
accepted. There must be none. Where the model leaves a downlink occurrence open because a CE group
may have found no H slot, the tests require the version at the port.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - stimulus
     - checks
   * - ``ul_fifo_drain_after_stall``
     - 273 PRBs (24 at ``CFG_DEFAULT``), symbols back to back at one beat per cycle,
       ``m_ul_layer_tready`` low for 600 cycles, high for 5,000 (1,600) and low for 600 again
     - no idle output cycle while outputs wait, at least 280 outputs held by the first stall and
       all of them gone within 660 cycles of its end, no output lost, ``FIFO_DROP_CNT`` 0 and
       ``STATUS.FIFO_DROP`` clear
   * - ``dl_fifo_no_idle_at_gaps``
     - 60 PRBs (24 at ``CFG_DEFAULT``), two symbols of layer beats every two cycles with one
       more idle cycle after every 50th beat, ``m_dl_ant_tready`` low for the first 200 cycles
       of the stream
     - no idle output cycle while a subcarrier waits, so that the backlog shrinks by one beat at
       each extra idle cycle of the layer stream, at least 100 output beats held by the stall,
       every occurrence with the SRS version, no subcarrier dropped
   * - ``dl_commit_beside_held_ul``
     - 8 PRBs, ``DL_SWITCH`` 1, a single layer beat opening slot 12 and one opening slot 13, each
       followed by an uplink CE group of group 1, the second held by the weight store, the
       downlink CE group of group 0 190 cycles after it, the 48 subcarriers of group 0 in
       symbol 1 2,100 cycles later, then the antenna stream of slot 13
     - the 48 subcarriers precoded with version (13, 0) and equal to the model's bit for bit,
       ``RETIRE_DL_CNT`` 1 and ``RETIRE_UL_CNT`` 1 before symbol 1, ``DL_MISSING_CNT`` 2 (the
       two opening beats)
   * - ``dl_srs_symbol_beside_held_ul``
     - 273 PRBs (64 at ``CFG_DEFAULT``), ``DL_INFLIGHT`` 7, the CE of group 0's second DMRS held
       until it times out after ``HOLD_TIMEOUT`` of 190 (G + 2) + 2,500 cycles for G groups,
       the downlink CE groups of a whole SRS symbol at one per 190 cycles beside the hold, and
       the next symbol's layer beats placed so that every group comes 2,010 cycles or more after
       its CE group
     - no CE group dropped, every group of the next symbol with the new version,
       ``RETIRE_DL_CNT`` equal to G and ``RETIRE_UL_CNT`` 1 at the end of that symbol,
       ``TIMEOUT_CNT`` 1
   * - ``dl_mixed_beside_held_ul``
     - 273 PRBs (168 at ``CFG_DEFAULT``), ``DL_INFLIGHT`` 7, ``PIVOT.THR`` above every pivot,
       the CE of group 0's second DMRS held until it times out after the reset ``HOLD_TIMEOUT``,
       beside the hold the SRS group of every group alternating with the second-DMRS CE group of
       the next group at one group per 190 cycles over both directions, and each group's layer
       beats of the next symbol 2,010 cycles after its SRS group
     - every group of the next symbol with the new version, no downlink CE group dropped,
       ``RETIRE_DL_CNT`` equal to G and ``RETIRE_UL_CNT`` 1 at the end of that symbol,
       ``CE_DROP_CNT[0]`` 0 after each of the first seven uplink groups behind the held one and
       one higher after each later one, no uplink retirement before ``TIMEOUT_CNT`` reads 1, then
       ``RETIRE_UL_CNT`` 9 with ``PIVOT_INFO`` naming groups 0 to 7 in issue order, and groups
       1 to 7 of the symbol after the DMRS with the new version and group 0 missing
   * - ``ul_release_three_held``
     - 24 PRBs, ``HOLD_TIMEOUT`` 0, ``PIVOT.THR`` above every pivot, the CE of the second DMRS
       of groups 5 to 0 in that order while the antenna stream is in symbol 2, then symbols 6
       and 7 back to back, so that the first beat of group 5 in symbol 6 releases all six commits
     - groups 0 to 4 of symbol 6 with the first version, group 5 of symbol 7 with the new one,
       the groups of symbol 7 found loaded forming a run that ends at group 5, ``RETIRE_UL_CNT``
       6 up to the release and 12 within 1,500 cycles after it, ``PIVOT_INFO`` naming the
       released groups in issue order, and the model's outcomes, which bound each commit behind
       the released one at 64 cycles
   * - ``wlat_max_saturates``
     - 4 PRBs, ``HOLD_TIMEOUT`` 0, the CE of the second DMRS held until the antenna stream
       reaches it 70,000 cycles later
     - ``WLAT_MAX`` 0xFFFF, ``TIMEOUT_CNT`` 0, the held version in use from the symbol after its
       DMRS symbol

Partial last group
~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/top_partial_cocotb.py`` run at both configurations through the
entries ``test_top_partial[<test>]`` and ``test_top_partial_reduced[<test>]`` of
``test_top_partial.py``, one simulation each. They send well-formed antenna streams in which
group 0 follows a last group of 12 or 24 subcarriers by 24 to 50 cycles, so that at
``CFG_DEFAULT`` it finds its weights only through a clear start. Each version is published long
before its occurrences (the last CE beat of the group at least 2,031 cycles before the first
beat, which the test checks on the stream it sent). The tests decide from that stream that
every occurrence with layers is detected, and they read the outcome from ``flags`` and ``ver`` at
``m_ul_layer``, whatever the model's outcome for the occurrence. Every output is also scored
against the model. The occurrences that the model leaves open are written to the run's
``measured.json``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - test
     - stimulus
     - checks
   * - ``partial_back_to_back``
     - N_PRB 1, 2, 5, 6 and 9 in turn, the CE groups of DMRS symbol 2, then symbols 3 to 6 back
       to back at one beat per cycle, K-best groups of 1 to ``kbest_layers`` layers and linear
       groups of up to 16 layers, the last group K-best at N_PRB 1, 5 and 9 and linear at 2
       and 6
     - every occurrence of symbols 3 to 6 with the slot's version and flag bit 0 clear on every
       subcarrier, ``MISSING_CNT`` and ``STATUS.MISSING`` 0 after they are cleared behind the
       DMRS symbol, no framing, length, lone or drop report, ``KBEST_CNT``, no CE drop
   * - ``partial_273_one_beat``
     - 273 PRBs at one beat per cycle, the DMRS symbol, its CE groups at one group per 190
       cycles over both directions with eight downlink SRS groups among them, the data symbol
       one symbol after the DMRS and the next symbol right after it, downlink symbols 4 and 5
       at the carrier's rate beside them
     - as above for both data symbols, so group 0 after group 68 (24 cycles) with weights, every
       group of the DMRS symbol missing, the downlink groups with the first SRS's version,
       ``WLAT_MAX`` at most 2,000, no downlink framing or overflow report
   * - ``partial_273_carrier_rate``
     - as above at the carrier's rate (6,552 beats in 13,166 cycles), the data symbol right after
       its DMRS symbol and each CE group after its DMRS data
     - as above, group 0 of the data symbol about 49 cycles after group 68 of the DMRS symbol

Uplink H slots at the sustained rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/top/top_slots_cocotb.py`` run through the entries
``test_top_slots[<test>-<configuration>]`` of ``test_top_slots.py``. Each sends the uplink CE
groups of a DMRS symbol at 273 PRBs (69 groups) at exactly one group per 190 cycles, with the
beats of a group spread at the test's spacing, and a burst of eight downlink CE groups just
before the first uplink group. Unless the table says otherwise, a downlink CE group follows in
the cycles left in every 190-cycle period, so that ``s_ce`` carries two groups per 190 cycles and
a downlink job is left at every uplink group, which the test checks with ``RETIRE_DL_CNT`` and
``DL_CE_DROP_CNT[0]`` read once per period. A period without room for a downlink group, and the
one after it, are not checked. The data symbol after each DMRS symbol runs at one beat per cycle
from the start of its symbol (symbols about 13,166 cycles apart), and the CE groups start as late as
lets every group of it begin 2,039 cycles or more after its last CE beat. Every CE group comes
after the antenna beats of its group in the DMRS symbol, so no publication is held.

Each test checks the following:

* No uplink group is dropped. Every ``CE_DROP_CNT[c]`` reads 0, no ``CE_DROP_INFO`` read after an
  uplink group names direction 0, and ``RETIRE_UL_CNT`` equals the uplink groups.
* ``WLAT_MAX`` is at most 2,000.
* Every occurrence of the data symbol after each DMRS symbol, and of the second DMRS symbol, has
  the version of its DMRS at the port.
* Every output equals the model's bit for bit.
* No downlink group is dropped other than as ``NO_SLOT``.

The ``NO_SLOT`` count, ``WLAT_MAX`` and ``WLAT_DL_MAX`` are recorded in the run's measured
values. The model leaves
an uplink group open when its last CE beat comes a few cycles after the one before it (a wide
group followed by a narrow one), because it bounds each commit also by the commit before it,
so the test checks the version at the port itself. At ``CFG_REDUCED`` two layers and small
units give weight latencies near 300 cycles, far from the H slot limit, so the slot limit is
reached only at ``CFG_DEFAULT``. CI runs the six tests at ``CFG_REDUCED`` and
``slots_widest_two_dmrs`` at ``CFG_DEFAULT``. The other rows at ``CFG_DEFAULT`` are marked
``release``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - test
     - stimulus
     - ``CFG_DEFAULT``
   * - ``slots_full_rate``
     - every group at the most layers, beats back to back, each downlink group right after the
       uplink group, ``DL_INFLIGHT`` 7
     - passes (release)
   * - ``slots_full_rate_dl_before``
     - as ``slots_full_rate`` with each downlink group ending in the cycle before the next
       uplink group, and the DMRS symbol at one beat every two cycles
     - passes (release)
   * - ``slots_spacing_sweep``
     - the most layers, spacings 1, 6, 2, 5, 3, 4 in turn (1 to 63 at ``CFG_REDUCED``), a
       group without room for a downlink group taking a one-layer one from the period before
     - known failure (release)
   * - ``slots_spacing_4``, ``slots_spacing_5``
     - the most layers at spacing 4 and 5 throughout (last beat 124 and 155 cycles after the
       first), a downlink group of up to 16 layers in every period
     - ``slots_spacing_4`` passes, ``slots_spacing_5`` is a known failure (release)
   * - ``slots_widest_two_dmrs``
     - DMRS symbols 3 and 5, the most layers at the widest spacing that leaves room for a
       one-layer downlink group (6, or 62 at ``CFG_REDUCED``), ``DL_INFLIGHT`` 16
     - known failure (CI)
   * - ``slots_mixed_two_dmrs``
     - DMRS symbols 2 and 4, random layer counts and spacings up to the widest for each, random
       downlink layer counts that fit, ``DL_INFLIGHT`` 16
     - known failure (release)
   * - ``slots_kbest``
     - every group K-best with 1 to 4 layers in turn (1 and 2 at ``CFG_REDUCED``), random
       modulation orders and spacings
     - known failure (release)
   * - ``slots_widest_alone``
     - the most layers at spacing 6, no downlink group
     - passes (release)
   * - ``slots_widest_after_downlink``, ``slots_widest_after_downlink_serial``
     - the most layers at spacing 6, 20 downlink groups of 16 layers at one per 190 cycles
       just before the uplink groups and none between them, so that ``s_ce`` keeps to one group
       per 190 cycles, with ``DL_INFLIGHT`` 7 and 1
     - passes (release)

The known failures all drop uplink groups as ``NO_SLOT`` at ``CFG_DEFAULT``. With a downlink
group in every period the uplink weight latency is 1,390 to 1,525 cycles. Groups whose beats span
155 cycles (spacing 5 at 16 layers) or more were dropped, and at a span of 124 cycles none was.
This fits an uplink group that holds its H slot from its first CE beat until its job retires,
past the arrival of the eighth uplink group after it (8 x 190 = 1,520 cycles), but the threshold
was found by the runs, not derived. These runs carry two CE groups per 190 cycles, twice the
``s_ce`` rate of the interface specification, at which the last three rows, all at spacing 6
with 16 layers, drop no group.

Tests changed in release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Release 1.1 replaced the precoder's awaited group, its 64-cycle publication window and the commit
count in ``ver`` with the SRS versions, the switch delay and the spacing rule, let either data
stream cause a slot boundary, kept the tables of three slots and added wait states to window
transfers during the shadow copy. The tests below followed one of those rules and were moved to
the new one. Every other test kept its expectations.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - change
   * - every downlink test of release 1.0 except ``dl_smoke`` and ``random_mixed``
     - ``DL_SWITCH`` set to 1, so that an SRS is used from the next symbol as the latest weights
       were before; the expected version is the SRS slot and symbol instead of a commit count
   * - ``dl_smoke``
     - keeps ``DL_SWITCH`` at 4 and sends its symbols after the SRS in symbols 2, 5 and 6, the
       first of them missing
   * - ``dl_rank_deficient``
     - the groups whose second SRS is discarded under ``PIVOT.SKIP`` are missing instead of
       keeping the first version
   * - ``dl_partial_273``, ``dl_early_beats``
     - group 0 after the partial group and the symbol at one beat per cycle, open under the fetch
       window, are now required with weights
   * - ``dl_jump_and_short_symbol``
     - the jump and the short symbol are made 12 and 6 cycles long, so that the groups after
       them are missing by the spacing rule rather than for not being awaited
   * - ``spec_dl_publication_meets_first_beat``
     - checks the loaded rule (the new version or missing, the new version from 2,000 cycles on)
       instead of a switch from the old version within 64 cycles
   * - ``spec_unaccepted_beats_no_boundary``
     - the layer beats that must cause no boundary are unaccepted ones, and the layer beat one
       cycle before the antenna beat now causes the boundary itself
   * - ``spec_old_ce_at_slot_boundary``
     - the CE group of slot n meets the boundary of slot n + 3 instead of n + 2
   * - ``spec_soft_reset_meets_boundary``
     - the pair of layer beats around the soft reset carries the slot before the new one, because
       a layer beat of the new slot before the completion cycle would now cause the boundary
   * - ``spec_alloc_at_slot_boundary``, ``spec_reads_at_slot_boundary``
     - window transfers whose access phase overlaps the swap's copy complete later, and are
       required to
   * - ``spec_register_map``, ``spec_register_random``, ``register_access``
     - ``VERSION`` 1.1.0, ``DL_SWITCH`` at 0x024, the counters at 0x194 and 0x198 mapped
   * - every test
     - the downlink latency of 46 cycles (45 at ``CFG_REDUCED``), and one wait state on every
       APB transfer that the shadow copy does not hold

Reduced configuration
~~~~~~~~~~~~~~~~~~~~~

The same tests run on ``olm_top`` built at ``CFG_REDUCED`` through the harness
``dv/tests/top/olm_top_reduced.sv``, with the model and the testbench taking their sizes from the
same configuration (``OLM_CFG``). Layer counts above the build's two layers are clamped by the
block and by the model as the interface specification states.

.. list-table::
   :header-rows: 1

   * - entry
     - tests
   * - ``test_top_reduced_uplink``
     - ``smoke``, ``tagging_273`` (the partial last group at 273 PRBs), ``output_stall``
   * - ``test_top_reduced_downlink``
     - ``dl_smoke``, ``dl_partial_273``, ``dl_output_stall``
   * - ``test_top_reduced_reset``
     - ``rst_n_mid_traffic``, ``soft_reset_mid_traffic`` and their downlink twins, each with an
       access in the first cycle after the reset ends
   * - ``test_top_reduced_random``
     - ``random_traffic_partial``, ``random_mixed``
   * - ``test_top_reduced_boundary_reads``
     - ``spec_reads_at_slot_boundary``
   * - ``test_top_reduced_concurrent``
     - the tests of the reduced_concurrent entry above
   * - ``test_top_reduced_concurrent_jobs``
     - the tests of the reduced_concurrent_jobs entry above
   * - ``test_top_reduced_soft_reset_report``
     - ``spec_soft_reset_meets_ce_report``, ``spec_soft_reset_meets_fifo_drop``
   * - ``test_top_reduced_fifo_free_meets_arrival``
     - ``spec_fifo_free_meets_arrival``
   * - ``test_top_reduced_quasi_static_weights``, ``test_top_reduced_quasi_static_flow``,
       ``test_top_reduced_quasi_static_n_prb``
     - ``spec_quasi_static_weights``, ``spec_quasi_static_flow``, ``spec_quasi_static_n_prb``,
       one each
   * - ``test_top_reduced_pivot_threshold_range``
     - ``spec_pivot_threshold_range``

Three more entries run at the default configuration. ``test_top_fifo_free_meets_arrival`` runs
``spec_fifo_free_meets_arrival`` with the FIFO arrival cycles of that configuration.
``test_top_boundary_reads`` runs
``spec_reads_at_slot_boundary``, which reads an allocation entry, ``STATUS``, ``ALLOC_CTRL``,
``SWAP_CNT`` and ``CARRY_CNT`` on the slot boundary cycle and on each of the next three cycles and checks them against the rule of the
interface specification. ``test_top_accuracy_hard_classes`` runs ``accuracy_hard_classes`` and
``dl_accuracy_hard_classes``, which send 16 groups per direction of the nearly colocated classes
and of 20 dB spread and measure the error vector of the RTL's outputs against the float64 MMSE
and RZF references, with the -40 dB limit.

K-best groups
~~~~~~~~~~~~~

The K-best tests are in ``dv/tests/top/top_kbest_cocotb.py`` and run through
``test_top_kbest.py``. Their plans write window word 3 with the detector and the modulation
orders, and their data are QAM symbols of each layer's order through the group's channel, mostly
at -5 to 8 dB, where the LLRs of QPSK and 16-QAM layers seldom reach ``LLR_CLIP``. Every test
scores every output beat against the model, the LLR words and flag bit 3 included, checks the
latency of every beat (46 cycles at ``CFG_DEFAULT``, 44 at ``CFG_REDUCED``), fails when the model
expects no K-best beat or none was scored, and reads ``KBEST_CNT``, ``KBEST_LINEAR_CNT``,
``LLR_CLIP``, ``STATUS``, ``MISSING_CNT`` and ``UL_SAT_CNT`` at the end.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checked beyond the scoreboard
   * - ``kbest_layers_modulations``
     - every layer count from 1 to ``kbest_layers`` at every order, and three groups of mixed
       orders, with ``LLR_CLIP`` at 0x2A0
     - every group detected by K-best, the width of ``m_ul_layer_tdata`` and LLR bits above the
       linear layers
   * - ``kbest_group_changes``
     - detector, orders and layer count changing from group to group, then one-PRB symbols back
       to back across a slot boundary whose new table changes the orders and the detector (K1)
     - the detector of each occurrence, the new orders before the new DMRS
   * - ``kbest_slot_modulation_change``
     - 16-QAM in one slot and 64- and 256-QAM in the next, with data before the new DMRS (K2)
     - the old version with the new orders
   * - ``kbest_weak_layer``
     - two layers 20 dB apart at 4 to 10 dB, 64- and 256-QAM (K4)
     - bit for bit only, the float64 comparison is a model test
   * - ``kbest_more_than_four``
     - K-best groups of 5, 4, 16 and 8 layers (``CFG_DEFAULT`` only)
     - linear detection above 4 layers, ``STATUS.KBEST_LINEAR`` with ``irq``, the counts 1 and 3,
       clears of the bit and the counter
   * - ``kbest_missing_weights``
     - data before the CE, a CE group one beat short, a late CE
     - missing occurrences, ``CE_DROP_CNT``
   * - ``kbest_second_dmrs``
     - DMRS in symbols 2 and 7, the second switching the weights at symbol 8
     - the version of every symbol
   * - ``kbest_rank_deficient``
     - duplicated and colocated users at 20 to 30 dB, then the same with ``PIVOT.SKIP``
     - pivot-flagged K-best beats, ``PIVOT_CNT``
   * - ``kbest_output_stall``
     - 8,000 cycles of ``tready`` low while seven symbols stream
     - 512 beats kept, ``FIFO_DROP_CNT``
   * - ``kbest_rst_n_mid_traffic``, ``kbest_soft_reset_mid_traffic``
     - each reset alone in mid-symbol, with a read of ``LLR_CLIP`` in the first cycle after it
     - ``LLR_CLIP`` reset by ``rst_n`` and kept by the soft reset, ``KBEST_CNT`` kept
   * - ``kbest_llr_clip``
     - ``LLR_CLIP`` written between two symbols and while a symbol is in flight, then 0
     - all LLRs 0 after the write of 0
   * - ``kbest_weight_latency``
     - 96 PRBs, every group K-best with 4 layers of 256-QAM, CE at one group per 190 cycles with
       a downlink group after the first, data one symbol after the DMRS
     - ``WLAT_MAX`` at most 2,000, no missing group
   * - ``kbest_full_carrier``
     - 273 PRBs, every group K-best with 4 layers of 256-QAM (``slow``)
     - 3,276 K-best beats, ``WLAT_MAX`` at most 2,000

.. list-table::
   :header-rows: 1

   * - entry
     - configuration
     - tests
   * - ``test_top_kbest_reduced_layers``
     - ``CFG_REDUCED``
     - ``kbest_layers_modulations``, ``kbest_llr_clip``
   * - ``test_top_kbest_reduced_changes``
     - ``CFG_REDUCED``
     - ``kbest_group_changes``, ``kbest_slot_modulation_change``, ``kbest_second_dmrs``
   * - ``test_top_kbest_reduced_errors``
     - ``CFG_REDUCED``
     - ``kbest_missing_weights``, ``kbest_rank_deficient``, ``kbest_output_stall``,
       ``kbest_weak_layer``
   * - ``test_top_kbest_reduced_reset``
     - ``CFG_REDUCED``
     - ``kbest_rst_n_mid_traffic``, ``kbest_soft_reset_mid_traffic``
   * - ``test_top_kbest_layers``
     - ``CFG_DEFAULT``
     - ``kbest_layers_modulations``, ``kbest_more_than_four``
   * - ``test_top_kbest_weak_layer``
     - ``CFG_DEFAULT``
     - ``kbest_weak_layer``, ``kbest_group_changes``
   * - ``test_top_kbest_weight_latency``
     - ``CFG_DEFAULT``
     - ``kbest_weight_latency``
   * - ``test_top_kbest_full_carrier``
     - ``CFG_DEFAULT``
     - ``kbest_full_carrier``

The K-best change moved these release 1.1 tests to the new interface. Every other test kept its
expectations.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - test
     - change
   * - ``spec_register_map``, ``spec_register_random``
     - ``LLR_CLIP`` at 0x028 (written through byte strobes, 0 included), ``KBEST_CNT`` and
       ``KBEST_LINEAR_CNT`` at 0x19C and 0x1A0 mapped, 0x1A4 and 0x1FC unmapped, window word 3
       reads 0xFF01 after a write of all ones
   * - ``spec_register_map``, ``spec_irq_per_bit``, ``spec_soft_reset_window``
     - ``IRQ_EN`` and ``STATUS`` have 19 bits
   * - every TDD test and probe
     - the uplink latency of 46 cycles (44 at ``CFG_REDUCED``)
   * - ``probe_pivot_timeout_capture``
     - the CE groups lost in the soft reset start after the outputs of symbol 0 have left
   * - ``spec_soft_reset_meets_fifo_drop``
     - the soft reset write starts one drop delay later, so that the subcarrier timed against it
       is not in the past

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
     - 46 cycles (44 at ``CFG_REDUCED``) in every test with ``tready`` high, the same for every
       output
     - every test except ``output_stall``, the random tests and ``soft_reset_offered_beat``
   * - uplink weight latency, ``WLAT_MAX`` (job posting to retirement)
     - at most 2,000 cycles
     - 953 cycles at 48 PRBs, 977 cycles at 273 PRBs (``review_r4_first_slot``), 978 cycles at
       273 PRBs (``full_carrier``)
     - ``weight_latency``, ``review_r4_first_slot``, ``full_carrier``
   * - missing weights with data one symbol after DMRS
     - none
     - none at 48 and 273 PRBs
     - ``weight_latency``, ``full_carrier``
   * - outputs kept during a stall
     - 512
     - 512
     - ``output_stall``
   * - downlink latency, layer beat to half-1 output beat, ``tready`` high
     - constant, at most 48 cycles (specified as 46, 45 at ``CFG_REDUCED``)
     - 46 cycles on every output (45 at ``CFG_REDUCED``), half 0 one cycle earlier
     - every downlink test except ``dl_output_stall``, ``dl_soft_reset_offered_beat`` and the
       random tests
   * - downlink outputs kept during a stall
     - 512 beats (256 subcarriers)
     - 512
     - ``dl_output_stall``
   * - uplink weight latency with downlink jobs pending
     - at most 2,000 cycles
     - 1,434 cycles at 273 PRBs with a full SRS symbol interleaved
     - ``mixed_full_carrier``
   * - uplink groups dropped at one uplink group per 190 cycles with a downlink group in every
       period, 273 PRBs
     - none
     - none with the beats of each group within 124 cycles (``WLAT_MAX`` 1,392 to 1,409), 2 to
       14 dropped as ``NO_SLOT`` with wider groups (``WLAT_MAX`` 1,453 to 1,523), none at the
       widest spacing with 16 layers while ``s_ce`` keeps to one group per 190 cycles
       (``WLAT_MAX`` 984 and 1,131)
     - ``slots_widest_two_dmrs`` (``make test``), the other ``slots_*`` tests at
       ``CFG_DEFAULT`` (``make release-tests``)
   * - downlink weight latency, ``WLAT_DL_MAX``
     - none specified
     - 967 cycles for a full SRS symbol alone, 4,404 cycles with uplink DMRS groups interleaved
     - ``dl_full_carrier``, ``mixed_full_carrier``
   * - weight latency per job, last CE beat to retirement, at 273 PRBs with a DMRS and an SRS
       symbol
     - uplink at most 2,000 cycles to publication, downlink none specified
     - with CE groups every 95 cycles, uplink 1,442 cycles at most (median 1,306) and downlink
       4,412 cycles at most (median 3,624) for the 33 downlink groups accepted, the other 36
       dropped as ``NO_SLOT``; with one CE group every 190 cycles, uplink 982 cycles and
       downlink 971 cycles, no group dropped
     - ``spec_mixed_weight_latency``, ``spec_mixed_weight_latency_190``
   * - error vector against the float64 reference
     - -40 dB for 99% of groups
     - -67.4 to -67.1 dB for the eight groups of the spot check
     - ``accuracy_spot``

The figures were measured by the top-level entries of ``make test``, run as
``pytest -n 8 --dist loadfile dv/tests/top``. The entries marked ``release`` in the test tables
(``full_carrier``, ``dl_full_carrier`` and the ``spec_mixed_weight_latency`` pair among the rows
here) have since moved to ``make release-tests``. The figures of ``full_carrier``,
``mixed_full_carrier``, ``review_r4_first_slot`` and the ``spec_mixed_weight_latency`` pair were
measured again on the RTL with the uplink credit. ``WLAT_MAX`` counts from the job's posting, which follows the CE group's last beat by
4 cycles. The spot check covers eight groups. The 99% figure over the channel classes is measured
by the model's accuracy test.

Unit and model tests
--------------------

The harder units have testbenches of their own in ``dv/tests``: ``gram``, ``inv`` (with the
reciprocal units), ``wform``, ``wstore``, ``seq``, ``ingress`` (with the H buffer), ``ulapply``,
``kbest``, ``dlapply`` and ``regs``. Each runs at the default and at the reduced configuration, and
``gram`` and ``inv`` also at 4 and 8 layers. The register tests run five times, with Verilator's initial values drawn from seeds
1, 7 and 1234, all zeros and all ones, because the CE lookup response of olm_alloc is not reset.
The reference model has its own tests in ``dv/tests/model``, including the accuracy measurement
over the channel classes, and they run at both configurations. This plan covers the top-level tests only.

The olm_kbest testbench drives the record queue as olm_ulapply does, with a capture at the first
beat of every occurrence and each subcarrier at a fixed distance after its own beat, and compares
every LLR word, queue index and latency with the K-best model. Its cases, each a pytest entry of
its own on one build per configuration, cover every layer count and modulation, mixed orders,
record codes over their whole range with full-scale estimates, equal partial metrics, occurrences
of 12 subcarriers and of one subcarrier back to back, layer counts outside the search, an
``llr_clip`` that changes every cycle, a reset with subcarriers in flight and a capture in the
first cycle after it, and the shortest and longest distance between a beat and the search (4
and 17 cycles, and elsewhere 12 at ``CFG_DEFAULT`` and 10 at ``CFG_REDUCED`` as in olm_ulapply).

Continuous integration
----------------------

``.ci/run`` runs the targets of the test command in order. The test set runs once, in
``make coverage``, because the coverage builds run the same checks as the plain builds of
``make test`` and give the same results, and the coverage verdict counts once more. Where ccache is
installed (CI installs it), every Verilator build compiles through it with the cache in ``build/ccache``, so the
runtime library and the unchanged parts of a model are compiled once for all testbenches and
mutants. The sources are given to Verilator relative to the tree, from a file list in the build
folder, so a mutant's copy of the tree generates the same C++ as the first build of its test
except where the mutated line is, and only that part misses in the cache. The small generated
files are compiled in two groups (``--output-groups 2``), which parses the runtime headers fewer
times.

After every simulation the runner reads the results file that cocotb wrote. A run fails when the
file is missing, when no test ran, when a test failed, or when a test named by its wrapper did not
run exactly once, because cocotb alone passes a run whose filter matches no test. Named tests are
matched by their whole name. ``dv/tests/harness/test_names.py`` loads every wrapper of
``dv/tests`` without a simulator and fails when a name it passes is not a cocotb test of the
modules it loads, or a filter matches none.

``make formal`` runs every sby task, the eqy proof of every mutant that the table gives as
equivalent and the eqy check below in one pool of jobs, one per core, through make's jobserver.
eqy is called there without a job count, so the make that runs its partitions takes its jobs from
the same pool. The proofs of one unit run one after another (``eqy-unit/<unit>``), and the proofs
of different units run side by side. The four rows of ``olm_kbest`` take 2 to 7 minutes each and
run side by side, one target each, because one after another they took 18 minutes of the formal
step. Side by side they took 6 min 40 s, and no process held more than 1.3 GB. Before the per-row cuts of M47 and M49, a proof of the whole
``olm_alloc`` held 5.7 GB at eight jobs in the partitions that hold a RAM's read data. The
eqy runs start first and the sequencer's ``dl_cover`` task next. A single proof still runs alone
with ``make eqy/<id>``.

``scripts/mutants.py prove`` compares a mutant's module with the unchanged one and gives every
partition to sby (``smtbmc bitwuzla``, depth 5). eqy's ``sat`` strategy is not used. Its yosys
call (``sat -tempinduct -set-init-undef -set-def-formal``) finds no model at all for the
partition of the pair in ``formal/eqy_check``, so it passes that pair although the gate's register
takes an inverted operand. ``make eqy-check`` runs the configuration of ``prove`` on the same pair,
and again with every strategy that a row's own sections add (below), and fails unless eqy reports
the partition not equivalent each time, so a proof counts only while its configuration still finds
a known difference. The three runs took 3.6 s.

Every surviving row of the mutant table says in its waiver what proves it harmless.

.. list-table::
   :header-rows: 1

   * - row
     - mutated line
     - proof
   * - M02
     - reset value of ``run_half`` in olm_gram
     - eqy in ``make formal`` (``eqy/M02``, with the row's own sections and cut), and
       ``formal/gram/gram.sby`` task ``prove`` as a property
   * - M31
     - reset value of ``half_dir`` in olm_gram
     - waived, ``formal/gram/gram.sby`` task ``prove`` shows that it is not read before it is
       loaded while the H buffer answers only requests
   * - M36
     - comparison that selects the mantissa shift in olm_wform_side
     - eqy in ``make formal`` (``eqy/M36``, with the row's own sections and cut, 89 partitions)
   * - M42
     - comparison that selects saturation in olm_wform_bound
     - eqy in ``make formal`` (``eqy/M42``, with the row's own sections, 145 partitions)
   * - M47, M49
     - reset values of ``rd_answer`` and ``capture_live`` in olm_alloc
     - eqy in ``make formal`` (``eqy/M47`` and ``eqy/M49``, with the row's own sections and cut),
       and ``formal/alloc/alloc.sby`` task ``prove`` as properties
   * - M59
     - comparison that limits the metric gap by ``llr_clip`` in olm_kbest_llr
     - eqy in ``make formal`` (``eqy/M59``, 374 partitions)
   * - M60
     - limit of the distance scale at ``w_i = -21`` in olm_wform_record
     - waived, equivalent while the pivot mantissas lie in 2^23 to 2^24 - 1 (below)
   * - M61
     - comparison that saturates the root centre in olm_kbest
     - eqy in ``make formal`` (``eqy/M61``, with the row's own sections and cut)
   * - M64
     - comparison that saturates the next level's centre in olm_kbest_level
     - eqy in ``make formal`` (``eqy/M64``, with the row's own sections and cut)
   * - M67
     - comparison that chooses the upper edge of the root box in ``box_base`` of olm_kbest_pkg
     - eqy in ``make formal`` (``eqy/M67``, at olm_kbest, with the row's own sections and cut)

With the common configuration eqy cannot prove a mutated reset value. It cuts the design at every
register that both sides name alike, and the partition of the mutated register compares that
register itself, which differs while ``rst_n`` is low even where no port can show it. The rows of
such a value carry sections of their own (below). ``make mutants`` fails when more than two rows
are waived.

The test set runs under ``--dist loadgroup``. Every simulation test is a group of its own, so the
entries of a long file such as ``test_top_tdd.py`` spread over the workers, and the model's tests
stay together by file. ``dv/tests/conftest.py`` hands the tests out in this order: the first test
of each of the two shared top-level builds (the slow one first), then the unit testbenches and the
model, then the other tests of the reduced top level, then those of the full-size top level with
the slow ones first. Both top-level models are therefore built while the other workers run the
short tests. The reduced model is ready long before the full-size one (their coverage builds took
about 4 and 17 minutes on two loaded cores), so its tests go first and do not wait behind tests
that are blocked on the full-size build.

The top-level testbenches (``olm_top`` and the ``olm_top_reduced`` harness) make only the ports of
the toplevel public, through a Verilator control file that ``dv/tb/sim.py`` writes into the build
folder, instead of every signal with the runner's ``--public-flat-rw``. The top-level tests drive
and read the ports, and the cover points of ``olm_top_cover`` are bound into the RTL. The only
internal nets that a test reads are ``pub_valid`` and ``pub`` of ``olm_top`` (sections Uplink
prefetch and Releasing occurrence), and the same file makes them public for reading only
(``public_flat_rd``), so no test can drive them. With every signal public the model evaluates its
combinational logic again after each write from the testbench. Without it the checks and the
simulated times are the same, and line and branch counts in combinational blocks include only
settled evaluations.

.. list-table::
   :header-rows: 1

   * - test, on its coverage build
     - every signal public
     - ports only
   * - ``test_top_tdd_frame_reduced``
     - 181 s
     - 67 s
   * - ``test_top_tdd_frame``
     - 542 s
     - 152 s

Each test was run alone on two cores, once with each build, while the machine was loaded by other
work (load average 16 to 21), and the times are cocotb's for the simulation. Both tests passed with
both builds. Registers that are never reset start from different random values in the two builds,
most likely because Verilator draws the values per variable and the builds keep different
variables. In ``test_top_tdd_frame`` four of the 60 cover points changed between hit and missed
(``c_fifo_drop``, ``c_ce_dl_drop`` and ``c_pivot_event`` hit once with the ports alone,
``c_dl_fifo_drop`` hit once with every signal public), and 18 line and branch points did, most
of them in ``olm_seq``, ``olm_wform_pack`` and ``olm_wform_side``. The coverage verdict counts
the merged data of the whole test set. Six points in the functions of ``olm_alloc_pkg`` and
``olm_ram_pkg`` are not generated in these builds, so those lines are measured by the unit
testbenches that call them. The unit testbenches keep ``--public-flat-rw``, because some of their
tests read internal signals.

A row can be given its own eqy sections in ``formal/eqy/<id>.eqy``, which ``prove`` appends to the
common configuration, and yosys commands in ``formal/eqy/<id>.cut``, which both designs run after
``proc``, read with their hierarchy kept. A row in a package names the module to compare in
``formal/eqy/<id>.top``, because eqy reads a module as its top. Those of M47 and M49 leave the
mutated register out of the match, so that it is compared only through the nets it drives, up to
the ports of olm_alloc.
They merge the register's neighbours into one partition (``rd_*`` for M47, ``copy_*`` and
``write_*`` for M49), so that the registers that decide whether the mutated value is read start
from their own reset values instead of being cut. The cut turns the three readers and the window
RAM into black boxes (``blackbox`` and ``expose -evert``). The mutant does not touch them, so their
outputs are shared by both sides and their inputs are compared. Each reader's response port is
merged into the partition of that reader's nets, which leaves 91 and 102 partitions instead of
3,240 (517 and 529 with the responses split by bit). The partition that
holds the mutated register took 35 s (M47) and 17 s (M49) on a loaded machine.

The cut of M36 makes the reciprocal unit of olm_wform_side (``u_recip``) a black box, because the
mutant changes only the mantissa register in front of it. Its sections merge the nets at the
black box into one partition and the row tags of the pipeline into another. This leaves 89
partitions instead of 695, of which 417 lay inside the reciprocal and 120 were bits of its tag.
The sections of M42 put the two diagonal limits of olm_wform_bound in one partition instead of
one per bit (145 partitions instead of 163). The column pipeline of that module is left split.
With its three stages merged (34 partitions), the stage of the 64 squaring multipliers took
4 min 13 s as one partition, against about 4 s for each of them alone on the same loaded machine,
so merging saves nothing there.

The sections of M02 leave ``run_half``, its next value and the H store read addresses that it feeds
out of the match. Between reset and the first start, ``run_half`` reaches the read address of every
H store while no store is read. The cut therefore keeps each store a black box but forces its read
address to zero while ``re`` is low, in both designs. The read data of a store after a cycle without
a read are undefined in the behavioural model, and olm_gram uses read data only after a read, so the
forced address hides nothing that a port can show. The array, the normalization and the result stage
are black boxes as well. The sequence registers, the halves and the read enables and addresses form
one partition, in which the two values of ``run_half`` stay apart for as long as no command arrives.
No induction depth covers that, so this partition goes to ``abc pdr``, which proved it in 4 s. The
other 38 partitions hold registers that are compared at every step and are proved by an induction of
depth 2 (``smtbmc bitwuzla``). The largest, the 2,048-bit ``hold_row``, took 15 s at depth 2 and 80
s at depth 5. ``scripts/mutants.py prove --only M02 --jobs 2`` took 1 min 54 s on a loaded machine.

M31 cannot be proved at the ports of olm_gram, because a port shows it there. ``olm_hbuf_load``
counts H buffer answers even while no load runs, so answers without a request end a load that was
never started, and the free half is marked loaded. The next start reads the ``half_dir`` of that
half at its reset value, and the direction sets the sign of every imaginary part of the result rows.
With the assumption of ``formal/gram`` that the H buffer answers only during a load removed, a
bounded run of its files at ``CFG_REDUCED`` with ``f_dir_loaded`` as the only assertion (``mode
bmc``, depth 20) fails it at step 6, after four answers and no command. olm_hbuf answers only
requests, so within the block the value is never read. The row stays waived.

``scripts/mutants.py refute`` runs the configuration of M47 on the unchanged design with
``rd_entry_held`` reset to all ones, that of M49 with ``copy_capture`` reset to 1 and that of M02
with ``run`` reset to 1, each with that register (and for M02 its next value and ``run_last``) also
left out of the match, and fails unless eqy reports a partition not equivalent. With the cut and
the merges above, the partition that holds the mutated register failed for all three, for M02 in
``abc pdr``, so the configuration finds a reset value that a port shows. The run of M02 took
1 min 53 s. It is not part of ``make formal``.

The rows M59 to M70 were drawn on the lines added since ``38cf785``, the last revision before K-best
detection, in the units that it changed (``scripts/mutants.py draw --count 12 --since 38cf785
--units kbest ulapply wform inv alloc ingress seq regs``). Four of their survivors move the boundary
of a saturation or a limit to a value at which both branches give the same result, and eqy proves
them. With one partition per bit, olm_kbest_level alone gives 18,135 partitions, so the sections of
M61, M64 and M67 merge like-named signals into one partition each, and their cuts turn the
submodules that the mutant does not reach into black boxes (olm_kbest_select for M64, and
olm_kbest_scale, olm_kbest_level and olm_kbest_llr for M61 and M67). In olm_kbest the record queue
must stay apart from the root stage. Merged with it and the level inputs, it put its 16 entries of
state into the partition of the mutated line, and sby had not finished the second of its five steps
after 6 minutes. M67 changes a function of ``olm_kbest_pkg``, so ``formal/eqy/M67.top`` names
olm_kbest as the module to compare. The levels call the same function with ``root`` at 0, where the
changed comparison is not selected. To show that the merged partitions still find a difference,
M64's configuration was run once on the killed mutant M68, which changes a coordinate in
olm_kbest_level, and eqy reported the partition of the coordinates not equivalent. The same was not
done for the configuration of M61 and M67.

M60 is waived. It moves the limit of the distance scale in olm_wform_record from ``w_i >= -21`` to
``w_i > -21``. olm_inv outputs pivot mantissas in 2^23 to 2^24 - 1, and olm_recip returns ``y_r``
in the same range, so at ``w_i = -21`` the quotient ``Q_i`` is at least 2^46 and its rounded value
reaches the 2^25 limit in both branches. Without noise both force the distance scale to
2^24 - 1. A port of olm_wform shows the row only with a pivot mantissa below 2^22, which olm_inv
never outputs, and eqy at those ports cannot assume the range.

The model's own tests run a second time at ``CFG_REDUCED`` after the main run, in a pytest process
of their own, because the model reads its configuration once at import. Their JUnit file is
merged into the main run's file as a second test suite named ``CFG_REDUCED``
(``scripts/junit_merge.py``), so each of them counts as well, and a missing or unreadable file
fails the target. The second run leaves out the tests marked ``config_free``, which read no
configuration and would repeat the first run: the number format tests of ``test_formats.py``,
the check of the pivot threshold's reset value against the package, and the check of the
struct fields against the package, which covers both configurations in either run. The three
layer counts of the duplicate-user pivot test (2, 9 and 16) are one at ``CFG_REDUCED``, so the
second run holds 163 tests against 177 at ``CFG_DEFAULT``. Each accuracy test starts one worker
process per usable core.

Every testbench is verilated on one thread (``--verilate-jobs 1``), and cocotb's runner compiles
its C++ with ``make -j`` at the smaller of 4 and the core count. The builds used to pass ``-j`` at
the core count, and a coverage run on eight cores once ended with ``160 passed, 1 failed``: the
build of ``build/ulapply_unit_cov`` stopped with ``%Error: Verilator internal fault, sorry`` and
return code 139 (signal 11), and the same build passed when run alone. The fault is a race in
Verilator's own verilation threads. A core dump of the same fault, from the dlapply coverage
build with ``-j 8``, shows a null-pointer write (address 0x50) in Verilator's AST code on one of
its worker threads, 3 KiB deep in that thread's stack, while two other workers ran jobs of the
same pass and the main thread waited for them. Stack size and memory are not the cause. The
wrapper's unlimited stack limit leaves each worker thread 2 MiB, but both models verilate with
every thread held to 2 MiB, and 22 GiB were available at the first fault, against about 130 MB
per verilation. With one verilation job Verilator starts no worker thread.

.. list-table::
   :header-rows: 1

   * - verilation of the ulapply and dlapply coverage models
     - machine
     - builds
     - faults
   * - ``-j 8``, four at a time
     - nearly idle
     - 40
     - 1
   * - ``-j 8``, three or four at a time
     - loaded by other work
     - 455
     - 1
   * - ``-j 32``, four at a time
     - loaded by other work
     - 60
     - 0
   * - ``--verilate-jobs 1``, three or four at a time
     - loaded by other work
     - 195
     - 0

At the rate seen, the clean builds on one thread would not show the cure alone. The core dump places
the fault in a worker thread, which a single verilation job never starts. The change costs no build
time: the generated C++ is identical, and verilation took the same CPU time on one thread as on
eight (ulapply 5.0 s against 5.0 s, dlapply 6.0 s against 5.4 s, olm_top with coverage 22.1 s
against 23.0 s, as Verilator reports it).

``make mutants`` runs one mutant per core that the process may use, and fewer when less than
2 GiB of memory per mutant is available. A mutant does not start while less than 2 GiB is free
and another mutant still runs. Each mutant runs only the test file or test case named in its row.
Its ``test.log`` is kept in ``build/mutants/<id>``, and the rest of its copy is deleted. A mutant
whose test fails before any check fires, or that runs past 15 minutes, is listed with the last
30 lines of its log and counts as a failure. A row whose old text is no longer at its line or
anywhere else in its file exactly once is listed as ``line gone`` with that text and counts as a
failure too, until the row is moved to the new line or leaves the table. It is not run again, because a repeat that passes
would hide a crash of its build. The mutants of the tests that took longest in the last test run (``build/test-results.xml``) start
first, and one mutant of every test starts before the second of any, so that the later mutants of
a test find its unchanged C++ in ccache.

Latest runs
~~~~~~~~~~~

The runs of ``.ci/run`` below were made on clean clones with an empty HOME. Commit ``ca6d057``
changes only documents after ``1e3a793``, so both runs read the same RTL and tests. Commits
``b2bafa3`` and ``7b2a181`` have the RTL and tests of main, the second with one helper of a
top-level test moved into a function. Commits ``3d79221`` and ``ddf456e`` have the RTL of main
and the tests added after ``7b2a181``, and the second orders the tests after ``-m`` has
deselected the release tests, so that the full-size build starts first.

.. list-table::
   :header-rows: 1

   * - cores
     - commit
     - venv
     - lint
     - elab
     - formal
     - coverage
     - mutants
     - whole run
   * - 6 (``taskset -c 2-7``), beside the two-core run below
     - ``6a76a73``
     - 14 s
     - 26 s
     - 145 s
     - 1,023 s, beside lint, elab, coverage and mutants
     - 900 s
     - 231 s
     - 21 min 58 s, ``984 passed, 0 failed``
   * - 2 (``taskset -c 0,1``), the first 22 minutes beside the six-core run above
     - ``68c934e``
     - 14 s
     - 35 s
     - 122 s
     - 2,897 s, beside lint, elab, coverage and mutants
     - 2,233 s
     - 835 s
     - 54 min 2 s, ``894 passed, 0 failed``
   * - 2 (``taskset -c 0,1``), beside synthesis on cores 4 to 7
     - ``5b7d69c``
     - 16 s
     - 16 s
     - 90 s
     - 1,427 s
     - 1,635 s
     - 663 s
     - 64 min 11 s, ``894 passed, 0 failed``
   * - 8, beside two-core timing runs of other work
     - ``ddf456e``
     - 16 s
     - 18 s
     - 94 s
     - 566 s
     - 786 s
     - 300 s
     - 29 min 43 s, ``894 passed, 0 failed``
   * - 8, beside a full-size synthesis run
     - ``3d79221``
     - 16 s
     - 16 s
     - 73 s
     - 466 s
     - 882 s
     - 302 s
     - 29 min 18 s, ``894 passed, 0 failed``
   * - 8, beside the end of a synthesis run
     - ``b2bafa3``
     - 17 s
     - 21 s
     - 73 s
     - 522 s
     - 851 s
     - 275 s
     - 29 min 21 s, ``729 passed, 0 failed``
   * - 2 (``taskset -c 0,1``), otherwise idle machine
     - ``7b2a181``
     - 27 s
     - 18 s
     - 108 s
     - 1,502 s
     - 1,625 s
     - 704 s
     - 66 min 27 s, ``729 passed, 0 failed``
   * - 8, otherwise idle machine
     - ``221c2c0``
     - 17 s
     - 18 s
     - 98 s
     - 1,205 s
     - 751 s
     - 218 s
     - 38 min 30 s, ``703 passed, 0 failed``
   * - 6 (``taskset -c 0-5``), beside a two-core run on cores 6 and 7
     - ``aa0e319``
     - 25 s
     - 26 s
     - 93 s
     - 213 s
     - 912 s
     - 217 s
     - about 25 min, ``693 passed, 2 failed``, the two being the known failure
   * - 2 (``taskset -c 6,7``), beside the six-core run above
     - ``aa0e319``
     - 21 s
     - 22 s
     - 97 s
     - 534 s
     - 1,575 s
     - 495 s
     - 45 min 48 s, ``693 passed, 2 failed``, the two being the known failure
   * - 8, otherwise idle machine
     - ``1e3a793``
     - 37 s
     - 19 s
     - 103 s
     - 389 s
     - 901 s
     - 165 s
     - 27 min 0 s, ``478 passed, 0 failed``
   * - 2 (``taskset -c 6,7``)
     - ``ca6d057``
     - 31 s
     - 19 s
     - 105 s
     - 1,232 s
     - 1,746 s
     - over 7 min, unfinished when the run was reported
     - over 60 min

Commit ``6a76a73`` holds the tests of the uplink clear start, the hold release, the releasing
occurrence, the FIFO arrival cycle and the K-best cover points, and runs ``make formal`` beside
the other steps. Its coverage step ran 625 tests on the coverage builds, two of them strict
expected failures, and 356 model tests at ``CFG_REDUCED``, one a strict expected failure, with
98.2% of lines, 98.0% of branches and 78 of 78 cover points, the cover module now being bound
into the reduced build as well. Its mutants ended with 63 killed and 2 waived of 65 rows run, and
9 rows were proved equivalent in the formal step. The CPU times that this run printed are not
given, because the formal job's time was then counted in the step during which it ended.
Commit ``5b7d69c`` has the RTL and tests of ``ddf456e`` with the CPU times printed, and
``68c934e`` adds the CI changes of this work: the models' fast code at ``-O1``, the formal step
beside the others, the shared eqy partitions of M61 and M67 and one sequencer build for both
sequencer test sets.

The runs of ``b2bafa3`` and ``7b2a181`` hold the uplink credit, the eight result buffers and the
H slots of each direction with their tests. Their coverage steps ran 456 tests on the coverage
builds, one of them a strict expected failure, and 269 model tests at ``CFG_REDUCED``, one of them
a strict expected failure, with 98.2% of lines, 98.0% of branches and 60 of 60 cover points. Their
mutants ended with 63 killed and 2 waived of 65 rows run, and 9 rows were proved equivalent in the
formal step. The sequencer's port proofs are k-induction proofs of under a minute each, and the
longest formal runs on eight cores are the eqy proofs of M61 and M67 and the ``dl_cover`` task (about 9 min, 9 min and 410 s in the run of ``b2bafa3``). The
formal step of the two-core run took 25 minutes.

The run of ``221c2c0`` holds the per-direction commits, the output FIFO changes and their tests.
Its coverage step ran 442 tests on the coverage builds, three of them strict expected failures,
and 259 model tests at ``CFG_REDUCED``, one of them a strict expected failure, with 98.2% of lines,
98.0% of branches and 60 of 60 cover points. Its mutants ended with 59 killed and 2 waived of 61
rows run, and 9 rows were proved equivalent in the formal step. The ``bmc`` and ``dl_bmc`` tasks
of the sequencer proof, on the per-direction order queues, take most of the formal step. No
two-core run was made of it.

The run of ``aa0e319`` holds the K-best RTL and tests without the K-best mutant rows. Its
coverage step ran 430 tests on the coverage builds and 259 model tests at ``CFG_REDUCED``, with
98.1% of lines, 98.0% of branches and 60 of 60 cover points, and the known failure
``test_weak_layer_against_float_kbest`` once at each configuration. ``.ci/run`` counted those two
as failed, because a skipped test failed the run; it now counts a strict expected failure apart
and fails the run when such a test passes. Its mutants ended with 46 killed and 1 waived of 52
rows, the other 5 proved by ``make formal``.

In the runs of ``1e3a793`` and ``ca6d057`` the coverage step ran 297 tests on the coverage builds and 175 model tests at
``CFG_REDUCED`` and passed with 98.1% of lines, 98.9% of branches and 60 of 60 cover points. In
the eight-core run ``make formal`` proved M02, M36, M42, M47 and M49 equivalent, and the
configuration check failed its known pair with every strategy that a row adds, as it must. The
mutants ended with 48 killed, 1 waived and 5 proved equivalent, of 54 rows. The two-core run
passed lint, elab, formal and coverage, and is over the half hour that the requirements aim at.

Step times on two cores
~~~~~~~~~~~~~~~~~~~~~~~

The steps below were timed on two cores (``taskset``) before and after the changes of this
section: the partitions of the mutant proofs, the full-carrier tests left to
``make release-tests``, and the model tests marked ``config_free``. The machine was shared with
layout, synthesis, proof and test runs of other work throughout, so the figures are not those of
a quiet machine, and the two runs of a step did not see the same load. The load average is given
at the start and end of each run. The tree before is commit ``38cf785``, and the tree after is
the same RTL and tests with these changes (commit ``6552769``). The whole ``.ci/run`` was not
timed.

.. list-table::
   :header-rows: 1

   * - step, command
     - cores
     - before
     - after
   * - ``make formal JOBS=2``
     - 6 and 7
     - 48 min 50 s, 1,843 s of CPU time, load average 2 to 30 (up to 54 during the run)
     - 17 min 29 s, 972 s of CPU time, load average 45 to 16
   * - model tests at ``CFG_REDUCED`` (``make model-reduced``)
     - 4 and 5
     - 175 tests, 22.5 s, 36.4 s and 32.5 s in three runs, load average 33 to 40
     - 163 tests, 24.5 s, 25.7 s and 26.7 s, alternating with the runs before
   * - coverage subset, ``pytest -n 2`` with ``OLM_COVERAGE`` set and a cold ccache
     - 4 and 5 (before), 2 and 3 (after), side by side
     - ``test_top_stream``, ``test_top_dl_stream``, ``test_top_full_carrier`` and
       ``test_top_dl_full_carrier``: 1,287 s, of which 182 s is the simulation of the 17 cocotb
       tests, load average 50 to 33
     - ``test_top_stream``, ``test_top_dl_stream`` and ``test_top_mixed_full_carrier``: 1,086 s,
       of which 108 s is the simulation of the 13 cocotb tests, load average 37 to 33
   * - the same coverage subsets again, one after the other
     - 6 and 7
     - 373 s, of which 69 s is simulation, load average 15 to 21
     - 315 s, of which 32 s is simulation, load average 21 to 16

The formal step before ran M42 with its new sections (145 partitions), because they were added
to the tree while that run waited for the row. Its eqy proofs took, from the start to the end of
each row in the shared pool of two jobs, 2 min 40 s (M02), 9 min 55 s (M47), 20 min 13 s (M36),
19 min 6 s (M49) and 11 min 57 s (M42). After the changes the same rows took 6 min 22 s, 3 min
32 s, 2 min 16 s, 3 min 12 s and 6 min 4 s. M02 is unchanged (39 partitions) and shared the
pool with heavier rows the second time. The eqy proofs of ``make formal`` hold 466 partitions
against 1,943 before. The sby tasks are unchanged, and the sequencer's five tasks took 287 to
477 s each in the second run against 723 to 962 s in the first. ``make eqy-check`` passed in
both runs, with the common configuration and both strategies of M02. ``scripts/mutants.py refute
--only M47 M49`` still finds the observable reset value of each row with the new sections.

The model tests at ``CFG_DEFAULT``, which this section does not change, took 128.8 s on cores 4
and 5 in the same period, longer than the second run because their accuracy tests form 64-antenna,
16-layer groups.

The coverage subset is dominated by the Verilator build of the full-size ``olm_top`` with
coverage, which the first test of each run waits for (about 1,000 to 1,200 s in the first pair of
runs and 290 to 340 s in the second). In the first pair the cocotb times of the tests that left
CI were 21.3 s (``full_carrier``), 15.7 s (``dl_full_carrier``), 21.5 s (``tagging_273``) and
23.5 s (``dl_partial_273``), and ``mixed_full_carrier`` took 36.9 s and 42.6 s in the two runs.
In the second pair they were 11.8 s, 7.6 s, 7.0 s and 7.6 s, and 12.6 s and 11.3 s. The simulation of the full-carrier tests is therefore a small part of
the coverage step on two cores, and the full-size build is the larger one. The entries
``test_top_spec_full_carrier`` and ``test_top_tdd_full_carrier``, which left CI as well, were
not timed on the coverage build.

``make release-tests JOBS=2`` on cores 6 and 7 passed its five entries, eight cocotb tests, in
3 min 58 s with the plain build of ``olm_top`` and a cold ccache (load average 11 to 14). The
cocotb times were 14.3 s (``full_carrier``), 9.5 s (``dl_full_carrier``), 16.8 s and 14.1 s (the
``spec_mixed_weight_latency`` pair), 42.2 s and 7.7 s (``tdd_frame_273``,
``tdd_srs_symbol_273``), 4.5 s (``tagging_273``) and 4.9 s (``dl_partial_273``).

Refactors proved by eqy
-----------------------

A module split out of a unit without a change at the unit's ports is proved equivalent to the unit
at the revision before the split. ``formal/eqy_refactor.py`` exports ``rtl/`` at both revisions
into ``build/eqy-refactor/<name>``, reads the unit at the given parameters in both and runs eqy
with the configuration of ``scripts/mutants.py prove``, so every partition goes to sby
(``smtbmc bitwuzla``, depth 5). It stops eqy after 20 minutes, and only a run in which eqy reports
every partition equivalent counts. A cut file for each design and extra eqy sections can be given
as for a mutant row. The uplink scale stage at the default configuration, for example, is run as:

.. code-block:: sh

   formal/eqy_refactor.py cd188fb 7965f44 olm_apply_scale \
       --param CFG=olm_pkg::CFG_DEFAULT --param IN_W=39 --param N=16

The four splits made after release 1.1 were first claimed equivalent while the configuration of
the mutant proofs tried yosys ``sat`` on every partition before sby, which passes pairs that
differ. They were run again at two
jobs each, mostly two proofs at a time, on a machine loaded by synthesis and layout runs, with
these results.

.. list-table::
   :header-rows: 1

   * - split (commit, against its parent)
     - unit and parameters
     - partitions
     - result
   * - ``olm_apply_scale_lane`` (``7965f44``, ``cd188fb``)
     - ``olm_apply_scale``, uplink at ``CFG_DEFAULT`` (``IN_W`` 39, ``N`` 16)
     - 17
     - proved equivalent in 154 s
   * -
     - ``olm_apply_scale``, downlink at ``CFG_DEFAULT`` (``IN_W`` 37, ``N`` 32)
     - 33
     - proved equivalent in 329 s
   * -
     - ``olm_apply_scale``, uplink at ``CFG_REDUCED`` (``IN_W`` 36, ``N`` 2)
     - 3
     - proved equivalent in 10 s
   * -
     - ``olm_apply_scale``, downlink at ``CFG_REDUCED`` (``IN_W`` 34, ``N`` 4)
     - 5
     - proved equivalent in 21 s
   * - ``olm_seq_dispatch`` (``62c29ed``, ``cd188fb``)
     - ``olm_seq`` at ``CFG_DEFAULT``
     - 3,053
     - stopped after 20 min with 1,135 proved and 11 unknown
   * -
     - ``olm_seq`` at ``CFG_REDUCED``
     - 3,053
     - stopped after 20 min with 1,580 proved and 11 unknown
   * -
     - ``olm_seq`` at ``CFG_DEFAULT``, moved names matched
     - 967
     - proved equivalent in 536 s
   * -
     - ``olm_seq`` at ``CFG_REDUCED``, moved names matched
     - 967
     - proved equivalent in 494 s
   * - ``olm_wstore_port`` (``0b26c4b``, ``cd188fb``)
     - ``olm_wstore`` at ``CFG_REDUCED``, RAM cut out
     - 1,556
     - proved equivalent, stopped after 20 min with 1,432 proved and none failed, and the other 124
       proved in 5 min 23 s when eqy continued in the same folder (``eqy -c``)
   * -
     - ``olm_wstore`` at ``CFG_DEFAULT``
     - not run
     - not run
   * - ``olm_wstore_dl_switch`` and ``olm_wstore_port`` (``8391efe``, ``0b26c4b``)
     - ``olm_wstore_dl`` at ``CFG_REDUCED``, RAM cut out
     - 2,199
     - stopped after 6 min with 626 proved and 18 not equivalent
   * -
     - ``olm_wstore_dl`` at ``CFG_REDUCED``, RAM cut out, names of one net left out of the match
     - 2,099
     - stopped after 20 min with 1,268 proved, and again after 24 more min in the same folder
       (``eqy -c``) with 1,742 proved, none failed
   * -
     - ``olm_wstore_dl`` at ``CFG_DEFAULT``
     - not run
     - not run

The 11 unknown partitions of ``olm_seq`` are the GRAM and INV command outputs, their valid bits
and ``retire``. The split moves the lane and command registers into ``u_dispatch`` under their old
names, which eqy does not match by default, so those outputs are compared through the moved state,
and an induction of depth 5 does not close it. The proofs match each old name to its name under
``u_dispatch`` and merge the register file bits into three partitions, with these sections:

.. code-block:: ini

   [match olm_seq]
   final-gold-match *
   final-gold-match /(.*)/ u_dispatch.\1

   [partition olm_seq]
   merge /(slot_job|slot_stamp)/
   merge /u_issue\.(slot_job|slot_stamp|job)/
   merge /(d_inv|d_gram|d_hslot)/

The split of the weight banks also renames the RAM of each slice (``u_port``). Read without a cut,
``olm_wstore`` compared the RAM words of the two designs unmatched, and eqy was stopped in its
partition step after 6 minutes. The runs in the table keep each RAM a black box. Both designs run
``blackbox olm_ram_sp*``, ``flatten`` and ``expose -evert`` on the RAM cells, and the gate renames
``u_port.g_slice[0].u_ram`` to ``g_slice[0].u_ram`` before the expose, so that both designs have the
same ports. The extra section matches every ``g_slice`` name to its ``u_port`` name (``gold-match
/(g_slice\[.*)/ u_port.\1``). For the downlink bank every other name is also matched to its name
under ``u_switch``, after the names that both designs share. The 18 partitions that failed there
(``acc_new``, ``free_slot``, ``free_slot_q`` and ``land_old``) lie at nets that carry two names.
Only the partition of bit 0 of ``acc_new`` was examined. Bit 0 of ``free_slot`` is
``acc_old.pend_slot`` in both designs, and the gate's partition takes that bit from the name
``free_slot`` while the gold's takes it from ``acc_old``, so the two inputs are left free and
differ. The second run leaves ``free_slot``, ``acc_new``, ``acc_old``, ``occ_old`` and ``land_old``
out of the match (``gold-nomatch /(free_slot|acc_new|acc_old|occ_old|land_old)/``), so that no
partition is cut at them. It was stopped with 357 partitions not run, so that split is not proved.
The full-size banks were not run.

The changes that remove duplicated RTL were proved the same way at ``CFG_REDUCED`` (the
allocation unit at ``CFG_DEFAULT``), at two jobs each on a machine loaded by layout and by other
proofs, with these results.

.. list-table::
   :header-rows: 1

   * - change (commit, against its parent)
     - unit and cut
     - partitions
     - result
   * - one free list ``olm_wstore_free`` (``be377ac``, ``38cf785``)
     - ``olm_wstore``, RAM port and hazard tracker cut out
     - 589
     - proved equivalent in 580 s
   * -
     - ``olm_wstore_dl``, RAM port and switch cut out
     - 764
     - proved equivalent in 590 s
   * - shared buffer storage ``olm_apply_wbuf_store`` (``1677ae4``, ``be377ac``)
     - ``olm_ulapply``, every submodule but the weight buffers cut out
     - 3,658
     - proved equivalent, stopped after 20 min with 1,542 proved and none failed, and the other
       2,116 proved when eqy continued in the same folder (``eqy -c``) for 30 and 10 more min
   * -
     - ``olm_dlapply``, every submodule but the occurrence control and weight buffers cut out
     - 1,334
     - proved equivalent in 1,075 s
   * - ``bank_addr`` in ``olm_alloc_pkg`` (``e096e26``, ``1677ae4``)
     - ``olm_alloc_reader`` with ``FULL`` and ``PREV`` at 1 and 1, 0 and 1, 0 and 0, RAMs cut out
     - 391, 299, 231
     - proved equivalent in 325, 231 and 177 s
   * -
     - ``olm_alloc``, readers and window RAM cut out as for M47
     - 517
     - proved equivalent in 462 s
   * - bank address counters removed (``2def961``, ``d46c90e``)
     - ``olm_wstore``, RAM port and hazard tracker cut out
     - 612
     - proved equivalent in 374 s
   * -
     - ``olm_wstore_dl``, RAM port and switch cut out
     - 763
     - proved equivalent in 357 s

Each cut keeps the unchanged submodules as black boxes and flattens the rest. The cut of the
uplink bank is:

.. code-block:: text

   blackbox olm_wstore_port* olm_wstore_hazard*
   expose -evert olm_wstore/u_port olm_wstore/u_hazard
   hierarchy -top olm_wstore -purge_lib
   flatten

Nets that keep their name but change their function are left out of the match (``release_valid``
and ``free_valid`` of ``u_free`` in the two banks), and so are nets that carry a second name in
one design only (the RAM start addresses ``pf_addr``, ``fetch_addr`` and ``pick_addr`` across the
removal of the bank counters). A first run of the free-list
change in ``olm_wstore`` kept ``u_free.release_valid`` in the match and failed the partitions of
that net and of ``u_free.held_done``, because the uplink bank now compares the released slot
before the free list. A first run of the counter removal failed the partitions of the start
addresses, because in the design that keeps the counters each address net also carries the name
of the port input, and the partition takes it from that name on one side only. The buffer storage
keeps its names under ``u_store`` (``gold-match /u_wbuf\.(weight_q|side_q)(.*)/
u_wbuf.u_store.\1\2``). Wide nets that a change does not touch, such as ``pf_row``, the RAM write
data, the group tables and the ports of the cut submodules, are merged into one partition each
(``merge /(ver_q|ptr_q)/``). A merge rule needs two names or more, so a single wide net is merged
together with a neighbour.

Open points
-----------

* The specification gives no bound on the time to retire a job. The model takes the lower bound
  of the sequencer document and its own upper bound, so a group that starts while eight groups
  of its direction may still hold a slot, and not eight for certain, is left open (accepted or
  ``NO_SLOT``), and its outputs may use weights or be missing.
* The specification bounds the downlink publication at 2,000 cycles only at the sustained CE
  rate, which ``spec_mixed_weight_latency_190`` checks. The model's chained upper bound for faster
  bursts remains an assumption of the testbench.
* The interface specification promises an H slot at one CE group per 190 cycles to uplink groups
  only, so the model leaves downlink groups at that rate open for ``NO_SLOT``.
* The uplink detection document does not say in which cycle the prefetch request that follows a
  publication is offered, nor that a buffer that has just become the next one is not yet
  complete. The ``prefetch_`` cases of ``dv/tests/ulapply`` assert only the outcomes that follow
  without these and record the others. Its bound on the sideband read (up to cycle 12 at
  ``CFG_REDUCED``) is looser than the design, which detects from a spacing of 10 cycles.
* The interface specification says when uplink weights are loaded for certain, but not when
  they are missing for certain, apart from a missing version. The model therefore leaves open an
  occurrence of a group that was not prefetched and one whose group was published again with
  another version, and ``spec_ul_publication_meets_first_beat`` checks only that the outcome
  changes once as the first beat moves past the publication. The top-level cases that require
  an occurrence that the rule leaves open to be missing (among them ``prefetch_after_short_symbol``,
  ``prefetch_after_lone_half1``, ``prefetch_after_two_lone_beats``,
  ``prefetch_worst_backlog_outside`` and group 0 of symbol 9 in ``probe_ul_ce_out_of_order``)
  check the behaviour of the uplink detection document, not the specification.
* Writes of ``N_PRB``, ``PIVOT``, ``HOLD_TIMEOUT``, ``DL_INFLIGHT`` and ``DL_POWER`` during
  traffic are checked against the model with the write as made and moved to either end of the
  window in which the old and the new value may apply. A job in progress is taken to use one
  value or the other as a whole. Each occurrence of the window may follow a different model,
  but the occurrences that use one job are not required to follow the same one.
* A downlink occurrence whose first beat comes less than 2,000 cycles after the last CE beat of
  its required version may be detected or missing, so a design that commits late within that
  window passes. ``spec_dl_publication_meets_first_beat`` records where the outcome changes.
* The interface specification knows a downlink version by its SRS slot and symbol. Two counted
  SRS groups of one group with the same tag are two versions to the model, and an open
  occurrence may use the weights of either job.
* Layer counts of linear groups and partial-group sizes have no cover point. The tests that
  drive them require them with their own checks.

Coverage
--------

``make coverage`` builds every testbench with Verilator line and user coverage, runs the whole
test set of ``make test`` (the model tests add no coverage data), merges the data with
``verilator_coverage`` and writes ``build/coverage/summary.txt``: line and branch figures per
file, per unit and in total, the count of every cover point and the largest uncovered areas. The
target fails below 90% of lines or branches, when a cover point is never hit or is missing from
the data, and when the data cannot be read or parsed. Verilator puts no coverage point on a continuous assignment, case items
count as lines, and the instances of one module are summed.

The test plan's cover points that can be seen at the ports and unit events are cover properties
in ``dv/coverage/olm_top_cover.sv``, bound into ``olm_top`` in the coverage builds of both
configurations and in no other build. The module declares 78 cover points. The
occurrence points watch the tagged layer beats at the input of olm_dlapply, where an occurrence
starts as in its tracker. The boundary points follow the slot tables from the accepted beats at
the data ports. ``c_dl_promote`` and ``c_dl_cancel_before_activation`` count the downlink bank's
switch events. For ``c_dl_promote_after_gap`` the cover module follows each group's pending
version from the downlink CE groups at ``s_ce`` (a group counts unless a downlink drop is reported
three to five cycles after its last beat) and from the occurrences, taken two cycles late so that
port order is kept. The uplink occurrence points follow the occurrences from the accepted
antenna beats and find the first output of each among the last eight by slot, symbol and group.

The K-best points read the ports of olm_kbest and of its LLR stage and the detector that
olm_ulapply chose for each subcarrier (``kbest_on``, and the layer count of the buffer in use),
through hierarchical names in the bind. The cover module keeps the modulation
orders of each capture by queue entry and carries every subcarrier, with its detector, layer count
and orders, from the search input to the search output (``KBEST_DEPTH`` cycles). A K-best
subcarrier is one that the output takes from the search. The clip points are taken at the LLR
stage (cycle 22). Survivor 1 is the best survivor on the far side of every label bit in which it
differs from survivor 0, so when its metric distance to survivor 0 exceeds a non-zero
``LLR_CLIP``, the LLR of each such bit is limited rather than one-sided, positive where survivor 0
has the bit at 0. The weights of a group marked K-best with more than 4 layers carry ``det`` at 0,
so for ``c_kbest_linear_output`` the cover module notes the group and slot of the last uplink CE
group at each ``KBEST_LINEAR`` event and finds the outputs whose version has that slot.
``c_kbest_layers_3``, ``c_kbest_layers_4`` and ``c_kbest_linear_output`` are gated by the
configuration and can be hit at ``CFG_DEFAULT`` only, because ``CFG_REDUCED`` has two layers. The
points are summed over both configurations.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - cover points
     - event
   * - ``c_out_weights``, ``c_out_missing``, ``c_out_zero_layers``, ``c_out_pivot``,
       ``c_out_saturation``, ``c_out_second_dmrs``, ``c_out_slot_wrap``, ``c_out_tlast_273``
     - an accepted uplink output with weights, missing, with zero layers, with the pivot or
       saturation flag, with DMRS index 1, with the previous slot's version across the slot
       wrap, and with ``tlast`` on subcarrier 3,275
   * - ``c_out_short_gap_weights``, ``c_out_after_partial_weights``
     - the first output of an uplink occurrence with weights, whose first antenna beat came 24
       to 50 cycles after that of the occurrence before it (at ``CFG_DEFAULT``), and of an
       occurrence of group 0 after an occurrence of the partial last group
   * - ``c_out_held``, ``c_fifo_drop``
     - an uplink output held by ``tready``, an uplink FIFO drop
   * - ``c_ce_no_slot``, ``c_ce_length``, ``c_ce_symbol``, ``c_ce_late``, ``c_ce_disabled``,
       ``c_ce_group``
     - a CE group dropped for each cause
   * - ``c_ce_dl_drop``, ``c_ce_dl_no_slot``, ``c_ce_dl_length``
     - a downlink CE group dropped (direction bit 15 of ``CE_DROP_INFO``), dropped as
       ``NO_SLOT`` and dropped for its length
   * - ``c_ul_drop``, ``c_ul_framing``, ``c_ul_length``, ``c_ul_lone``
     - each uplink stream event
   * - ``c_pivot_event``, ``c_hold_timeout``
     - a pivot report, a hold time-out
   * - ``c_rst_n_in_traffic``, ``c_soft_reset_in_traffic``, ``c_soft_reset_offered_beat``
     - ``rst_n`` or a soft reset while antenna beats arrive, a soft reset while an uplink output
       is held
   * - ``c_dl_out_weights``, ``c_dl_out_srs_slot_before``, ``c_dl_out_missing``,
       ``c_dl_out_zero_layers``, ``c_dl_out_pivot``, ``c_dl_out_tlast_273``
     - an accepted downlink beat with weights, with the version of an SRS of an earlier slot,
       missing, with zero layers, with the pivot flag, and with ``tlast`` on half 1 of
       subcarrier 3,275
   * - ``c_dl_out_held``, ``c_dl_fifo_drop``, ``c_dl_saturation``, ``c_dl_out_tlast_early``
     - a downlink beat held by ``tready``, a downlink FIFO drop, a beat with saturated antennas,
       ``tlast`` on an accepted beat below the last subcarrier of ``N_PRB``
   * - ``c_dl_retire``, ``c_dl_pivot_event``
     - a downlink job retired, a downlink pivot report
   * - ``c_dl_commit_in_occurrence``
     - a beat of an occurrence after a downlink job of its group retired, the occurrence having
       started before the retirement (``dl_commit_in_group``)
   * - ``c_dl_promote``, ``c_dl_promote_after_gap``, ``c_dl_cancel_before_activation``
     - a pending version promoted at an occurrence, promoted at the first occurrence after a
       whole slot without layer beats (a gap in the downlink stream), and a pending version
       cancelled by a newer SRS group of its group
   * - ``c_dl_spacing_missing``
     - an occurrence with layers whose first beat comes fewer than 24 cycles after the last
       fetching occurrence
   * - ``c_boundary_ul``, ``c_boundary_dl``, ``c_boundary_both``, ``c_boundary_slot_wrap``
     - a slot boundary caused by an antenna beat alone, by a layer beat alone, by beats of both
       streams in one cycle, and one from slot 65,535 to a slot across the wrap
   * - ``c_ce_two_slots_behind``, ``c_dl_beat_older_slot``
     - the first beat of a CE group of the slot two behind the newest, while its table is held,
       and an accepted layer beat of a slot older than the active one
   * - ``c_window_held``
     - a window transfer or an ``ALLOC_CTRL`` write in its second wait state or later, held by
       the shadow copy
   * - ``c_dl_drop``, ``c_dl_framing``, ``c_dl_overflow``
     - each downlink stream event
   * - ``c_dl_rst_n_in_traffic``, ``c_dl_soft_reset_in_traffic``,
       ``c_dl_soft_reset_offered_beat``, ``c_dl_soft_reset_offered_half0``
     - ``rst_n`` or a soft reset while layer beats arrive, a soft reset while a downlink beat is
       held, and while that held beat is a half 0
   * - ``c_apb_error``
     - an APB transfer that completes with ``pslverr``
   * - ``c_kbest_llr_clip_positive``, ``c_kbest_llr_clip_negative``
     - a K-best subcarrier with an LLR limited to ``LLR_CLIP`` and to ``-LLR_CLIP`` (survivors
       on both sides of the bit, ``LLR_CLIP`` not 0)
   * - ``c_kbest_queue_wrap``, ``c_kbest_two_records``
     - a capture into entry 15 of the record queue, so that its index passes to entry 0, and a
       subcarrier at the search input whose entry differs from that of a subcarrier that still
       reads the queue (up to cycle ``5 KL - 2``)
   * - ``c_kbest_layers_1``, ``c_kbest_layers_2``, ``c_kbest_layers_3``, ``c_kbest_layers_4``
     - a K-best subcarrier of each layer count at the search output (3 and 4 at
       ``CFG_DEFAULT`` only)
   * - ``c_kbest_qpsk``, ``c_kbest_qam16``, ``c_kbest_qam64``, ``c_kbest_qam256``
     - a K-best subcarrier at the search output with a layer below its layer count of each
       modulation order
   * - ``c_kbest_after_linear``, ``c_linear_after_kbest``
     - the first accepted uplink output of an occurrence with weights, K-best after a linear
       occurrence with weights as the output before it, and linear after K-best
   * - ``c_kbest_linear_job``, ``c_kbest_linear_output``
     - an accepted CE group marked K-best with more than 4 layers (``KBEST_LINEAR``), and the
       first accepted output of an occurrence that uses its weights, detected linearly
       (``CFG_DEFAULT`` only)

The exclusions in ``dv/coverage/exclusions.tsv`` each carry their reason: the assertion and checker
logic under ``ifndef SYNTHESIS`` and the constant functions of the ingress package that run only
at elaboration.

.. list-table::
   :header-rows: 1

   * - measure
     - target
     - measured
   * - lines of ``rtl/``
     - 90%
     - 97.9% (3,278 of 3,350)
   * - branches of ``rtl/``
     - 90%
     - 98.7% (993 of 1,006)
   * - cover points
     - every point hit
     - 50 of 50

The figures were measured by ``make coverage`` in a run of ``.ci/run`` on a clean clone at the
default and reduced configurations together, on release 1.0. On the RTL of release 1.1 only the
coverage builds of the entries ``test_top``, ``test_top_spec``, ``test_top_spec_stream``,
``test_top_spec_traffic``, ``test_top_dl_stream``, ``test_top_tdd_frame`` and
``test_top_tdd_streams`` have been run. Together they hit every cover point of the slot
boundaries, the downlink switch, the spacing rule and the shadow copy. The line and branch
figures of release 1.1 are not measured. The uncovered lines of the unit packages
(``olm_wform_pkg``, ``olm_gram_pkg``, ``olm_inv_pkg``, ``olm_ram_pkg``) are size functions that are
evaluated only during elaboration, so the line coverage of a run never counts them. The largest
gaps in logic are arithmetic corner cases of olm_inv (the saturation and carry of ``half_round``,
the early returns of ``align``), the saturating returns of ``sat16`` in ``olm_apply_scale_lane`` and
the ``END_BRANCH`` arm of the sequencer's end-state case.
