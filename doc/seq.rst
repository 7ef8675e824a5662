Job sequencer
=============

olm_seq runs the weight jobs of the weight pipeline. It follows the sequencing model of the paper
on an FPGA coprocessor framework with a pipelined register transfer machine (Section III,
Register Transfer Machine). Microinstructions are dispatched to functional units, the units
finish out of order, and the results retire in issue order. Each unit holds its result until the
sequencer acknowledges it. The functional units here are olm_gram, olm_inv and olm_wform. In
olm_seq the order is kept per direction: uplink jobs retire in their issue order, downlink jobs
in theirs, and a job of one direction never waits for a job of the other to retire.

A job is one CE group, posted by olm_ingress when the group's last CE beat has been written to the
H buffer. The sequencer has five stages:

#. Issue picks the next posted job and appends its H slot to the issue-order queue and to the
   order queue of its direction.
#. Fetch reads the job's next microinstruction from the microcode ROM.
#. Dispatch waits for the instruction's operands, reads them from the descriptor and the job
   table and sends the command to its unit.
#. The write arbiter accepts the units' responses, one per cycle, into the descriptor.
#. Retire takes the oldest job of a direction once its COMMIT or DISCARD has been answered,
   releases the H slot and reports the job.

The job table, the descriptor file, the three order queues and the posted queues have
``CFG.num_job`` (16) entries, one per H slot, so a job that has been posted always finds an entry.

.. code-block:: text

   job ──> job table, posted queues ──> issue ──> order queues, descriptor file
                                                      │          ▲
                                                      ▼          │ write arbiter
                   GRAM lane ────────> gram_cmd       │          ├──── gram_rsp
                   INV lane  ────────> inv_cmd        │          ├──── inv_rsp
                   FORM lanes (UL, DL) ──┐            │          └──── wf_rsp
                   head lanes (UL, DL) ──┴─> wf_cmd   ▼
                                                   retire ──> free_hslot, evt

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
     - run-time control, of which ``dl_inflight`` and ``pivot_skip`` are used
   * - ``job_valid``, ``job_ready``, ``job``
     - in, out, in
     - ``job_t``
     - job posted by olm_ingress, ``job.hslot`` is the H slot and the job's identity
   * - ``free_valid``, ``free_hslot``
     - out, out
     - 1, log2(``CFG.num_job``)
     - H slot released to olm_ingress when its job retires, one cycle
   * - ``gram_cmd_valid``, ``gram_cmd_ready``, ``gram_cmd``
     - out, in, out
     - ``gram_cmd_t``
     - GRAM commands in issue order
   * - ``gram_rsp_valid``, ``gram_rsp_ready``, ``gram_rsp``
     - in, out, in
     - ``gram_rsp_t``
     - Gram results (block exponent)
   * - ``inv_cmd_valid``, ``inv_cmd_ready``, ``inv_cmd``
     - out, in, out
     - ``inv_cmd_t``
     - INV commands in issue order
   * - ``inv_rsp_valid``, ``inv_rsp_ready``, ``inv_rsp``
     - in, out, in
     - ``inv_rsp_t``
     - inversion results (pivot flag and mask)
   * - ``wf_cmd_valid``, ``wf_cmd_ready``, ``wf_cmd``
     - out, in, out
     - ``wform_cmd_t``
     - FORM commands in issue order within each direction, COMMIT and DISCARD commands for the
       oldest job of their direction
   * - ``wf_rsp_valid``, ``wf_rsp_ready``, ``wf_rsp``
     - in, out, in
     - ``wform_rsp_t``
     - FORM, COMMIT and DISCARD results
   * - ``evt``
     - out
     - ``seq_evt_t``
     - retire event, one cycle per job

Every handshake follows the AXI4-Stream rule: valid and data are held until ready. The commands
are registered outputs. ``job_ready`` and the three ``rsp_ready`` are low while ``rst_n`` is
asserted and in the first cycle after it is released.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - description
   * - ``CFG``
     - ``CFG_DEFAULT``
     - configuration, ``num_job`` sets the size of every table (a power of two)
   * - ``JOB_T``, ``GRAM_CMD_T``, ``GRAM_RSP_T``, ``INV_CMD_T``, ``INV_RSP_T``, ``WF_CMD_T``,
       ``WF_RSP_T``, ``EVT_T``
     - the layouts of ``CFG_DEFAULT`` in ``olm_seq_pkg``, and ``seq_evt_t``
     - port types; the latency counter is as wide as ``EVT_T``'s ``latency`` field
   * - ``WF_FORM_DEPTH``
     - 4
     - FORM commands that may be outstanding at olm_wform (sent, response not yet accepted)
   * - ``UL_CREDIT``
     - ``WF_UL_BUFFERS`` (6)
     - uplink jobs that may be in flight, 1 to ``WF_UL_BUFFERS`` (see `Posting and issue`_)
   * - ``HELD_CYCLES``
     - ``COMMIT_HELD_CYCLES`` (64)
     - cycles after which an outstanding uplink COMMIT counts as held (see `Posting and issue`_)

The port types of another configuration are the members of ``olm_cfg#(CFG)``, which ``olm_top``
passes. Verilator cannot take a member of a class as the default of a type parameter, so the
defaults repeat the layouts of ``CFG_DEFAULT``. At time zero of a simulation ``olm_seq`` stops
with ``$error`` when the width of a port type differs from its ``olm_cfg#(CFG)`` member. The
proof passes cut-down types with one-bit data fields and skips this check (it defines
``FORMAL``).

Posting and issue
-----------------

``job_ready`` is high while fewer than ``CFG.num_job`` jobs are posted or in flight. A posted job
waits in the posted queue of its direction.

At most one job is issued per cycle, and a job posted in cycle t can be issued in cycle t + 1 at
the earliest. The issue rule is:

#. If an uplink job is posted and fewer than ``UL_CREDIT`` uplink jobs are in flight (issued and
   not retired), the oldest posted uplink job is issued.
#. Otherwise the oldest posted downlink job is issued if all three conditions hold:

   * The Gram queue is empty, which means that every issued job's GRAM command has been accepted
     by olm_gram before this cycle.
   * The downlink jobs in flight are fewer than ``ctrl.dl_inflight``.
   * No uplink job is posted, or the posted uplink jobs wait for the credit while an uplink
     COMMIT has been outstanding at olm_wform (handshake done, response not yet accepted) for at
     least ``HELD_CYCLES`` cycles.

A retiring job stops counting in the cycle in which its ``free_valid`` is asserted, in both
directions. Jobs of one direction are therefore issued in post order. Priority is applied at issue
only. olm_gram and olm_inv take their commands in issue order, whatever the direction, and olm_wform
takes the FORM commands of each direction in their issue order. The result buffers of olm_wform are
shared out by the rule of `Dispatch`_, so a FORM that is sent never waits for a buffer, and the jobs
of one direction can never take the buffer that the oldest job of the other direction needs.

The uplink credit equals the number of uplink result buffers of olm_wform, so every uplink job
that enters the GRAM and INV lanes has a buffer for its FORM, even when the weight store holds
every uplink commit ahead of it. Uplink jobs beyond the credit wait posted in their H slots.

A posted uplink job blocks downlink issue, because a downlink job issued ahead of it would delay
it at olm_inv. The exception is an uplink commit that the weight store holds. The uplink jobs
behind it fill the credit and stay in flight until the hold ends, which would otherwise stop the
downlink for as long. olm_wstore takes the 17 rows of a commit that it does not hold in 17
cycles, or 34 while both commit ports stream, and pulses done two cycles after the last row. An
uplink COMMIT outstanding for ``HELD_CYCLES`` (64) cycles is therefore taken as held, and only
then are downlink jobs issued past the uplink jobs that wait for the credit. Prefetch reads of olm_ulapply win the
store's RAM port for up to 17 of every 24 cycles, so they can stretch a commit that is not held
beyond that. A downlink job issued then delays the waiting uplink jobs at olm_inv, and
nothing is lost.

The admission conditions bound what the issue order costs the uplink. An uplink job is never held
at issue by a downlink job. At most one downlink job is ahead of it in the Gram queue, because a
downlink job is issued only behind an empty Gram queue. This counts from its post, or from the
last cycle in which it waited for the credit beside a held uplink COMMIT. The in-flight limit
bounds the downlink jobs ahead of it at olm_inv.

``ctrl.dl_inflight`` defaults to 8. A full-rate SRS symbol (69 groups, one every 190 cycles, about
1,100 cycles per job) keeps up at a limit of 7 or more (``full_rate_srs_limit_7``). Lower limits are
not part of the test set. In single runs outside it, 6 kept up and 5 did not in this unit's
testbench, and 5 kept up in the top-level ``dl_full_carrier`` with the job times of the RTL. A value
of 0 stops downlink issue, and downlink jobs then stay posted and hold their H slots.

When ``ctrl.dl_inflight`` is lowered below the number of downlink jobs in flight, no downlink job
is issued until enough of them have retired. Jobs already issued are not affected.

Downlink jobs
-------------

A downlink job is posted by olm_ingress for a CE group of an SRS symbol and runs the downlink RZF
program of the ROM (see `Microcode`_). It goes through issue, the GRAM and INV lanes and retire as
an uplink job does, and has a FORM lane, a head lane and an order queue of its own. The table
below gives each downlink rule and the logic that implements it.

.. list-table::
   :header-rows: 1

   * - rule
     - implementation
   * - the program is GRAM, INV, WFORM, then COMMIT or DISCARD by the pivot branch of
       ``ctrl.pivot_skip``
     - ROM words ``{1, pc}`` in ``olm_seq_ucode``, the same shape as the uplink program. The
       downlink head lane takes the branch from the job's inversion result.
   * - every command carries the job's direction
     - ``gram_cmd.dir`` and ``wf_cmd.dir`` are copied from the job table. ``inv_cmd`` has no
       ``dir`` field, because the inversion is the same for both directions. olm_wform sends a
       COMMIT with ``dir`` 1 to the downlink bank through its second commit port, so the
       sequencer's COMMIT is the same command for both directions.
   * - uplink priority applies at issue only
     - ``olm_seq_issue`` keeps one posted queue per direction and issues a downlink job only when
       the uplink queue is empty or both ``ul_room`` is clear and ``ul_held`` is set, and when
       ``gram_idle`` and ``dl_room`` are set. ``ul_commit_cycles`` counts the cycles of the
       outstanding uplink COMMIT, starting at its handshake and saturating at ``HELD_CYCLES``, and
       is cleared when its response is accepted. ``ul_held`` is a register, set while the count
       is at ``HELD_CYCLES``.
   * - the in-flight limit is ``ctrl.dl_inflight`` (reset value 8)
     - ``dl_count`` counts issued downlink jobs and drops when a downlink job retires. The reset
       value comes from ``CFG.dl_inflight_default`` in olm_regs.
   * - GRAM and INV commands in issue order, FORM commands in issue order within the direction
     - the INV lane follows the GRAM lane in the issue-order queue, and the downlink FORM lane
       follows the downlink INV commands in the downlink order queue
   * - downlink jobs retire in their issue order, whatever the uplink jobs do
     - the downlink head lane sends COMMIT or DISCARD only for the head of the downlink order
       queue, and retire takes only that head
   * - the retire event carries the direction and the latency for both directions
     - ``evt.dir`` and ``evt.latency`` are set for every retired job, so a separate maximum can
       be kept per direction from these two fields

The posted queues, the order queues of the two directions with their FORM and head lanes, the
buffer counts, the uplink credit, the uplink COMMIT wait, ``dl_count`` and the ROM address depend
on the direction. The rest of the sequencer does not.

Job table, order queues and descriptor file
-------------------------------------------

A posted job is written into the job table at its H slot, together with the value of a
free-running cycle counter, and stays there until it retires. The H slot is the job's identity,
and olm_ingress does not reuse it before ``free_valid`` releases it. It is the ``rob`` field of
every command and response, and it selects the job's operands in the job table (``hslot``,
``dir``, ``group``, ``slot``, ``symbol``, ``ver``, ``prev_ver``, ``layers``, ``reg_val``, ``det``)
and its results in the descriptor file. The posted queues hold H slot numbers only.

Three order queues (``olm_seq_rob``) hold H slots in issue order. Each is a ring of
``CFG.num_job`` entries with a head and a tail pointer, written at issue.

.. list-table::
   :header-rows: 1

   * - queue
     - holds
     - entry freed
     - read by
   * - issue order
     - every issued job
     - when the job's INV command is accepted
     - GRAM lane, INV lane
   * - uplink order
     - issued uplink jobs
     - at retire
     - uplink FORM lane, uplink head lane
   * - downlink order
     - issued downlink jobs
     - at retire
     - downlink FORM lane, downlink head lane

A job waiting for its COMMIT response therefore holds an entry only in the queue of its own
direction, and no queue can fill while fewer than ``CFG.num_job`` jobs are in flight. The
descriptor file holds, per H slot:

.. list-table::
   :header-rows: 1

   * - field
     - written by
     - contents
   * - Gram result
     - write arbiter
     - ``gram_rsp`` (``bexp``)
   * - inversion result
     - write arbiter
     - ``inv_rsp`` (``pivot_flag``, ``pivot_mask``)
   * - timeout
     - write arbiter
     - the COMMIT response was ``WF_TIMEOUT``
   * - ``gram_done``, ``inv_done``, ``form_done``, ``end_done``
     - cleared at issue, set by the write arbiter
     - the response of that step has been accepted

Microcode
---------

Each microinstruction is 13 bits:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``unit``
     - 2
     - ``UNIT_NONE`` (branch only), ``UNIT_GRAM``, ``UNIT_INV``, ``UNIT_WFORM``
   * - ``op``
     - 2
     - ``wf_op_e`` of a wform command
   * - ``need``
     - 4
     - operands to wait for: Gram result, inversion result, FORM result, job at the head of its
       direction
   * - ``branch``
     - 1
     - branch to ``target`` when ``ctrl.pivot_skip`` is set and the job's pivot flag is raised
   * - ``target``
     - 3
     - branch target
   * - ``last``
     - 1
     - last instruction of the program

The ROM is addressed by direction and step (``{dir, pc}``). Both programs have the same shape:

.. list-table::
   :header-rows: 1

   * - pc
     - uplink MMSE (``dir`` 0)
     - downlink RZF (``dir`` 1)
   * - 0
     - GRAM
     - GRAM
   * - 1
     - INV
     - INV
   * - 2
     - WFORM ``WF_FORM``, needs the Gram and inversion results
     - same
   * - 3
     - branch on the pivot flag to 5, needs the inversion result
     - same
   * - 4
     - WFORM ``WF_COMMIT``, needs the FORM result and the head, last
     - same
   * - 5
     - WFORM ``WF_DISCARD``, needs the FORM result and the head, last
     - same

With ``ctrl.pivot_skip`` clear every job commits. With it set, a job whose inversion raised the
pivot flag is discarded, and the weight store keeps the group's previous weights.

Dispatch
--------

Each program step has its own lane, so several jobs are dispatched at once and no table is searched.
The lanes, the two head lanes and the three command registers are placed in ``olm_seq_dispatch``.
A lane (``olm_seq_lane``, placed four times) is a fetch pointer and a dispatch pointer into an order
queue, a fetch register and the valid bit of the unit's command register. The command fields are
loaded by ``olm_seq_dispatch`` when the lane's ``go`` is asserted.

.. list-table::
   :header-rows: 1

   * - lane
     - queue
     - fetches up to
   * - GRAM
     - issue order
     - the tail
   * - INV
     - issue order
     - the GRAM lane's dispatch pointer
   * - uplink FORM
     - uplink order
     - the uplink jobs whose INV command has been accepted
   * - downlink FORM
     - downlink order
     - the downlink jobs whose INV command has been accepted

A lane therefore never passes the lane before it. olm_wform pairs the ``A^-1`` rows, which olm_inv
delivers in INV order, with the FORM commands in the order in which they arrive, so the FORM
commands of both directions are sent in the order of their INV commands. A one-bit queue
(``form_order_q``) takes the direction of every INV command at its handshake, and only the FORM
lane of the direction at its head may send. A lane fetches the instruction of its step for the job at its fetch pointer,
waits in the fetch register until the instruction's operands are present, then loads the command
register, which holds the command until the unit accepts it. The dispatch pointer advances at the
command handshake. The two FORM lanes share the valid bit of ``wf_cmd``, and each keeps its own
copy of it.

Each direction has a head lane, which serves the head of its order queue only. It starts once the
head's FORM command has been accepted, takes the head's H slot, evaluates the branch at pc 3 when
the inversion result is present, fetches the COMMIT or DISCARD instruction, and sends it when the
FORM result is present. It then waits for the response and the retire. A head lane serves one job
at a time, so two retires of one direction are at least the COMMIT latency (handshake to response)
plus six cycles apart, well below the 190 cycles of a group. A head lane that waits for a held
COMMIT holds back only the later jobs of its own direction.

The two FORM lanes and the two head lanes share ``wf_cmd``. When several are ready in the same
cycle, the uplink head lane goes first, then the downlink head lane, the uplink FORM lane and the
downlink FORM lane. A head lane claims the port through the ``claim`` input of both FORM lanes,
which holds the FORM back and sets the shared valid bit, and the uplink FORM lane claims it from
the downlink FORM lane in the same way.

olm_wform has ``WF_UL_BUFFERS`` (6) uplink and ``WF_DL_BUFFERS`` (2) downlink result buffers,
both given in olm_pkg. The sequencer counts the buffers of each direction, from the cycle in which
a FORM is loaded into ``wf_cmd`` to the handshake of the response to that job's COMMIT or DISCARD.
A FORM is offered only while fewer than ``WF_FORM_DEPTH`` FORM commands are outstanding, so
olm_wform can always accept it, and a buffer of its direction is free.

A FORM accepted by olm_wform thus always finds a free buffer without waiting for a commit, and a
FORM waiting on the port never holds back the COMMIT that frees a buffer. An uplink FORM always
finds an uplink buffer (see `Posting and issue`_), so the FORM commands in INV order are never
stopped by held uplink commits. A downlink FORM can wait for one
of the two downlink buffers, but downlink commits are never held. One buffer turns over in about
227 cycles with the planned unit timing, so two buffers keep up with one group per 190 cycles.

.. list-table::
   :header-rows: 1

   * - command
     - field
     - source
   * - ``gram_cmd``
     - ``rob``, ``hslot``, ``dir``, ``layers``, ``reg_val``
     - entry number, job
   * - ``inv_cmd``
     - ``rob``, ``layers``
     - entry number, job
   * - ``wf_cmd``
     - ``rob``, ``op``
     - entry number, microinstruction
   * - ``wf_cmd``
     - ``hslot``, ``dir``, ``group``, ``layers``, ``reg_val``, ``slot``, ``symbol``, ``ver``,
       ``prev_ver``, ``det``
     - job
   * - ``wf_cmd``
     - ``bexp``
     - Gram result
   * - ``wf_cmd``
     - ``pivot_flag``, ``pivot_mask``
     - inversion result

``det`` is set by olm_ingress on an uplink job of 1 to 4 layers whose allocation entry asks for
the K-best detector. The sequencer does not act on it. It is copied into the FORM, COMMIT and
DISCARD commands of the job, so that olm_wform forms the rows for the search and the detector is
committed with the weights.

Write arbiter
-------------

The write arbiter accepts one response per cycle, with olm_wform first, then olm_inv, then
olm_gram. ``rsp_ready`` of a unit is high in the cycle its valid response is granted. An accepted
response is registered and written into the descriptor at the next clock edge, so a result
accepted in cycle r can be used by dispatch and retire in cycle r + 2.

Retire
------

Retire takes the head of a direction's order queue once its COMMIT or DISCARD response has been
accepted, one job per cycle at most over both directions. When both heads are ready in the same
cycle, the uplink job retires first and the downlink job in the next cycle. In the cycle after a
retire ``free_valid`` is asserted with the job's ``hslot`` and ``evt.retire`` is asserted with the
fields below. The queue entry and the H slot are then free. The jobs of each direction retire
strictly in their issue order, and since COMMIT is sent only for the head of its direction, the
weights of each direction are published in issue order. Between the two directions the order is
free.

.. list-table::
   :header-rows: 1

   * - ``seq_evt_t`` field
     - value
   * - ``retire``
     - 1 for one cycle per job, with ``free_valid``
   * - ``dir``, ``group``
     - the job's direction and group
   * - ``latency``
     - cycles from the post handshake to ``evt.retire``, or 0xFFFF for 65,535 cycles or more
   * - ``pivot``
     - the inversion's pivot flag
   * - ``timeout``
     - the COMMIT response was ``WF_TIMEOUT`` (the publication was dropped by olm_wstore)

Because COMMIT and DISCARD are sent only for the head of a direction, and the next job of that
direction becomes its head only after this one has retired, the commits of a direction reach
olm_wstore one at a time in issue order. The hold of an uplink commit in the weight store
therefore starts only after the previous uplink commit has been published or discarded, and the
hold timeout applies to each uplink commit in turn (weight store document, section Hold timeout).
A downlink commit never waits for an uplink one.

Retire time
-----------

The cycle in which a job retires, and so the cycle in which its H slot is free again, is not fixed
at the ports. It depends on the unit latencies, on the other jobs in flight and on the hold of
the job's own publication and of the publications before it. The following rules hold.

Lower bound
   Let ``G``, ``F`` and ``C`` be the cycles from the handshake of the job's GRAM, FORM and COMMIT
   (or DISCARD) command to the handshake of its response. From the step rules of the table in
   `Timing of one job`_, which hold as minima under any stall, ``free_valid`` comes at least
   ``13 + G + F + C`` cycles after the post handshake. With the fixed latencies of olm_gram (185
   cycles) and olm_wform (196 cycles for a FORM) given in their own documents, and at least 19
   cycles from a commit's header to its publication in the weight store, a committed job frees
   its H slot no earlier than 413 cycles after its post, which is 417 cycles after its group's
   last CE beat (395 cycles after the post for a discarded job). The bound leaves out the
   inversion, so the real figure is larger.

Upper bound
   When the load is within the specification's (one CE group per 190 cycles over both
   directions) and neither the job's own publication nor that of an earlier job is held by the
   hazard rule of the weight store, the job retires at most 2,000 cycles after its post, the
   weight latency that ``WLAT_MAX`` is checked against. Ingress posts a job 4 cycles after its
   group's last CE beat, so the H slot is free again at most 2,004 cycles after that beat. A held
   uplink publication delays the job and every later uplink job until the hold is released or
   times out. Downlink jobs keep the bound beside a held uplink publication. Outside the specified
   load no upper bound is given.

Order
   The H slots of each direction are freed in issue order. Jobs of one direction are issued in
   post order, so among uplink jobs the slots come free in the order in which their groups ended.

In a CE burst, an earlier group that took an H slot holds it for certain until its last beat and,
once its job is posted, for at least 406 more cycles (388 when ``ctrl.pivot_skip`` is set and jobs
can be discarded). It may hold the slot until its upper bound has passed. A group therefore finds
a free slot for certain when fewer than eight earlier groups of its direction may still hold one,
and finds none when eight hold one for certain. In every other case either outcome is correct.

Timing of one job
-----------------

With every ready high and no other job in the way, the steps of one job follow each other as
below (cycle 0 is the post handshake).

.. list-table::
   :header-rows: 1

   * - step
     - cycle
   * - issue
     - 1
   * - GRAM command offered
     - 4
   * - INV command offered
     - GRAM handshake + 3
   * - FORM command offered
     - 3 after the last of the INV handshake, the Gram response and the inversion response
   * - COMMIT or DISCARD offered
     - the later of FORM handshake + 4 and FORM response + 3
   * - ``free_valid``, ``evt.retire``
     - COMMIT or DISCARD response + 3

When every unit answers in the cycle after its command, a job retires 19 cycles after its post. The
planned unit latencies (Gram 200, inversion 640, weight formation about 200, commit about 20
cycles) give about 1,100 cycles, so about six uplink jobs are in flight at one group per 190
cycles. With unit models of that timing, the testbench measures 1,075 cycles from post to retire
for a full-rate uplink symbol, and at most 1,386 cycles when a downlink job is posted after every
fourth uplink group.

Reset
-----

``rst_n`` clears the posted queues, the order queues, the lanes, the head lanes and every counter,
``dl_count`` and the buffer counts among them. Jobs posted or in flight are then forgotten without
a retire event or ``free_valid``, so olm_ingress must be reset with the sequencer. The job table,
the descriptor results, the order queue entries, the H slots taken by the head lanes and the
command registers are not reset, because control state qualifies them. No command is offered and
no job or response is accepted while ``rst_n`` is asserted and in the first cycle after it is
released.

At the top ``rst_n`` is the datapath reset, which the system reset and the soft reset both
assert. ``ctrl`` comes from olm_regs, which takes the system reset only, so a soft reset keeps
``ctrl.dl_inflight`` and ``ctrl.pivot_skip``. The units take the same datapath reset, so no
response to a forgotten command arrives after it.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - uplink and downlink jobs posted, both could be issued
     - the uplink job is issued
   * - a downlink job posted while the GRAM command of an earlier job waits
     - it waits until that command has been accepted, so an uplink job posted later still goes
       ahead of it
   * - a downlink job retires in the cycle another is issued
     - ``dl_count`` is unchanged, the issued job was checked against the count before the retire
   * - a job posted in the cycle another retires
     - both take effect, ``job_ready`` uses the count before the retire
   * - head lanes and FORM lanes ready for ``wf_cmd`` in the same cycle
     - the first of uplink head lane, downlink head lane, uplink FORM lane and downlink FORM lane
       is loaded, the others wait
   * - responses of two or three units in the same cycle
     - olm_wform, then olm_inv, then olm_gram is accepted, the others wait
   * - an uplink and a downlink job ready to retire in the same cycle
     - the uplink job retires, the downlink job in the next cycle
   * - a FORM of one direction while a commit of the other is held
     - the FORM is sent when its own direction has a buffer left, and the held commit does not
       delay it
   * - a COMMIT response in the cycle a FORM of the same direction waits for a buffer
     - the buffer counts as free from the next cycle, and the FORM is loaded then
   * - ``ctrl.pivot_skip`` changed while a job is at the head
     - the branch uses the value in the cycle the branch is taken (the job's head lane in
       ``END_BRANCH`` with the inversion result present)

Requirements on the units
-------------------------

* A unit sends exactly one response per command, holds it until accepted, and does not make the
  acceptance of a command depend on a later command.
* olm_gram raises ``cmd_ready`` only when it can start the command. The downlink admission rule
  counts the Gram queue on the sequencer side, so a command queue inside olm_gram would let more
  downlink jobs ahead of an uplink job.
* olm_wform accepts FORM commands and COMMIT or DISCARD commands into separate queues, and its FORM
  queue holds at least ``WF_FORM_DEPTH`` commands.
* olm_wform has ``WF_UL_BUFFERS`` uplink and ``WF_DL_BUFFERS`` downlink result buffers and frees
  a buffer no later than the response to the job's COMMIT or DISCARD. A COMMIT or DISCARD applies
  to the oldest formed group of its own direction, the commits of the two directions run
  independently, and their responses may come in either order.
* FORM commands reach olm_wform in the order in which their INV commands reached olm_inv, and
  olm_wform pairs them with the ``A^-1`` rows in that order.

Verification
------------

The RTL carries concurrent assertions for Verilator: command and response handshake stability,
each command being its job's next program step and matching its job, GRAM and INV commands in
issue order and FORM commands in issue order within each direction, the lanes never passing each
other, responses only for outstanding commands, COMMIT and DISCARD only for the head of their
direction, retire in issue order within each direction, at most one retire and one ``wf_cmd``
load per cycle, retire only after the COMMIT or DISCARD response, the buffer limits, unique H
slots among live jobs, each H slot freed once, the downlink admission rule, and the structural
invariants. These tie the lanes, the program steps, the results and the buffer counts to the
order queues, place every issued job once in the queue of its direction, and keep the jobs of
each direction in the issue-order queue in the order of that direction's queue. Each lane also
asserts that it never fetches past its limit, that its dispatch pointer advances only at a
handshake of its port, and that a claim or load of its port by another lane comes only when the
port can be loaded.

The retire-order properties and the invariants are written a second time as one-expression clocked
assertions under ``FORMAL``. There the unit and ingress rules they rely on become assumptions: one
held response per outstanding command, held job offers, and a fresh H slot for each posted job.
``formal/seq/olm_seq.sby`` has five tasks, all with 1-bit stand-ins for the data fields of the
port types:

.. list-table::
   :header-rows: 1

   * - task
     - size
     - method
     - properties
   * - ``prove``
     - 4 entries
     - k-induction, depth 3 (unbounded), Bitwuzla
     - retire in issue order within each direction and one retire per cycle, queue entries
       allocated only when free, GRAM and INV commands in issue order and FORM commands in issue
       order within each direction, each command its job's next step, COMMIT and DISCARD only for
       the head of their direction, retire only after their response, the buffer limits, each H
       slot held once and freed only while live, the job count, the uplink credit, the downlink
       admission rule, the invariants
   * - ``port_prove``
     - 2 entries
     - k-induction, depth 3 (unbounded), Bitwuzla
     - the above, and at the ports: per direction, H slots freed in GRAM command order and in post
       order, COMMIT or DISCARD naming the oldest job of its direction, every freed H slot live
   * - ``cover``
     - 4 entries
     - cover, 40 cycles
     - a job retires, a downlink job retires after an uplink job
   * - ``dl_prove``
     - 4 entries
     - k-induction, depth 3 (unbounded), Bitwuzla
     - the ``port_prove`` properties, and at the ports: no uplink job sees more than one downlink
       GRAM command before its own, counted from its post or from the last cycle in which it
       waited for the credit beside an uplink COMMIT outstanding for ``HELD_CYCLES`` cycles,
       uplink and downlink jobs between their GRAM command and their ``free_valid`` never exceed
       the credit and ``ctrl.dl_inflight``, and COMMIT or DISCARD follows ``ctrl.pivot_skip`` and
       the pivot flag of the job's inversion response
   * - ``dl_cover``
     - 4 entries
     - cover, 30 cycles, Bitwuzla
     - an uplink GRAM command behind one downlink GRAM command, a downlink DISCARD, four downlink
       jobs in flight at a limit of four, a downlink job retiring while an uplink job whose GRAM
       command came first is in flight, a downlink GRAM command while an uplink job waits for the
       credit beside a held uplink COMMIT

The checks at the ports keep their own queues of H slots and counts of jobs. Invariants of the
harness (``i_port``, ``i_dl``) tie these to the job queues, the posted queues and the counts of the
sequencer, so that the port checks are proved by k-induction as well. The ``dl_prove`` task needs
4 entries, because an uplink job behind two downlink jobs takes three H slots. With the Gram queue
condition removed from issue on a copy of the RTL, it fails.
``ctrl`` is held constant after reset in every task. The harness sets ``UL_CREDIT`` to 2, so
that at 4 entries an uplink job can wait for the credit while a downlink job passes it, and
``HELD_CYCLES`` to 3, so that the covers reach a held COMMIT within their depth. At the 2 entries
of ``port_prove`` the credit does not bind.

The testbench ``dv/tests/seq`` drives olm_seq alone, with models of olm_ingress and the three units.
The models stall the command ports at random, answer after random latencies and in any order within
a unit. olm_wform's model has the result buffers of each direction, a FORM queue and a COMMIT and
DISCARD queue per direction, each served on its own, and can hold the COMMIT response of a chosen
job until a given cycle, as the weight store does under its hazard rule. A checker models the rules
of this manual: it predicts every issue cycle by cycle and checks the order of every unit's
commands, the operands of each command, COMMIT only for the head of its direction, the buffer rule
at every FORM handshake, the branch on the pivot flag, the write arbiter's priority, retire order
within each direction, the retire event and its latency, the lower bound of every job's retire time,
the uplink credit and the downlink in-flight limit, the bound of one downlink job ahead of an uplink
job counted as in ``dl_prove``, the maximum of result buffers in use in all and per direction, and
that every H slot is freed exactly once. It runs with ``python -m pytest -q dv/tests/seq``.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``uplink_random``
     - 300 uplink jobs with random unit latencies, stalls and finish order
   * - ``mixed_random``
     - 400 jobs, about half of them downlink, in-flight limit 3, pivot skip on
   * - ``downlink_burst``
     - 12 downlink jobs posted at once with uplink jobs among them, limit 1
   * - ``downlink_limit_zero``
     - a limit of 0 holds 4 posted downlink jobs while 29 uplink jobs pass, a limit of 2 then
       releases them
   * - ``downlink_issue_rule``
     - bursts of 3 downlink jobs meet uplink jobs behind a slow Gram engine, limit 2. Downlink
       issue is held by a posted uplink job, by the Gram queue and by the limit, and uplink jobs
       wait behind exactly one downlink job.
   * - ``uplink_credit``
     - eight uplink jobs, the COMMIT responses of the first two held, and 10 downlink jobs. The
       seventh and eighth uplink jobs are issued in the cycles in which the first and second free
       their H slots, and every downlink job is issued and retires meanwhile.
   * - ``downlink_retire_order``
     - 200 mixed jobs with inversion latencies up to 200 cycles, so younger uplink jobs finish
       their inversion before older downlink jobs, and the jobs of each direction still retire in
       their issue order
   * - ``downlink_pivot_branch``
     - downlink jobs with the pivot flag are discarded under pivot skip and committed without it
   * - ``pivot_commit``
     - every job raises the pivot flag and commits with pivot skip clear
   * - ``full_rate_uplink``
     - a DMRS symbol of 69 groups, one per 190 cycles, with the planned unit timing
   * - ``full_rate_uplink_with_downlink``
     - the same symbol with a downlink job after every fourth uplink group
   * - ``full_rate_srs``
     - an SRS symbol of 69 downlink jobs at the default limit keeps up
   * - ``full_rate_srs_limit_7``
     - the same symbol keeps up at a limit of 7
   * - ``reset_mid_traffic``
     - reset with jobs at every stage, then a clean run
   * - ``single_job_timing``
     - the table of `Timing of one job`_
   * - ``downlink_beside_held_commit``
     - 72 groups at one per 190 cycles: an uplink job whose COMMIT response is held until cycle
       16,000, 69 downlink jobs at a limit of 7 and two more uplink jobs in places 20 and 21.
       Every downlink job is committed and retires within 2,000 cycles of its post, the uplink
       jobs retire after the release in their issue order, and the buffers of the three uplink
       jobs and both downlink buffers are in use at once.
   * - ``downlink_beside_held_commit_one_behind``
     - the same with one later uplink job, in place 20, and the buffers of both uplink jobs and
       both downlink buffers in use at once
   * - ``downlink_beside_two_formed_uplink_jobs``
     - the same with the two later uplink jobs in places 1 and 2
   * - ``downlink_beside_six_held_uplink_buffers``
     - the same with seven later uplink jobs, in places 8, 16, 24, 32, 40, 48 and 52. Every
       result buffer is in use at once, the seventh and eighth uplink jobs wait posted for the
       credit until the release while downlink jobs pass them, and every downlink job keeps its
       bound. This test, ``downlink_beside_held_commit`` and
       ``downlink_beside_two_formed_uplink_jobs`` run apart, in ``test_olm_seq_behind_formed``
       and ``test_olm_seq_reduced_behind_formed``.
