Die scheduler
=============

``anf_dsched`` decides what every die does next and drives the command port of
each channel sequencer. It holds the queued work of all dies in one op pool,
runs one bus scheduler per channel and one context per die, reports program
and erase results to ``anf_alloc`` and sends the codewords of reads that failed
by a die timeout to recovery.

.. code-block:: text

    read_req, job, parity_go, erase
                 |
         +-------v--------+   queue state per die
         | anf_dsched_pool +-------------------------+
         |  op pool, read  |                          |
         |  groups, queues |<--- service requests ---+|
         +-------+---------+                         ||
                 | service answers                   ||
    +------------v------------------------------+    ||
    | anf_dsched_chan (one per channel)         |----+|
    |   anf_dsched_die x CFG.ces                |-----+
    |   command choice, data-in owner           |
    +----+------------+--------------+----------+
         |            |              |
     chan_cmd    stg_alloc     start, job_done, erase_done, read_fail

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``anf_dsched.sv``
     - Top: pool, channel schedulers, arbitration of the shared ports, staging
       grant routing, start-up and event pulses
   * - ``anf_dsched_pool.sv``
     - Op pool, read group RAMs, placement of new requests, service
       answers and requeues
   * - ``anf_dsched_pool_intake.sv``
     - Intake arbiter and the look and apply stages of new requests
   * - ``anf_dsched_join.sv``
     - Join candidates of every die: the tail group of its read and GC
       queues and the host group it issued last
   * - ``anf_dsched_free.sv``
     - Free list of ops or groups
   * - ``anf_dsched_queues.sv``
     - Per-die queues, program readiness, parity release, arrival stamps and
       the age scan
   * - ``anf_dsched_chan.sv``
     - Per-channel command choice, data-in owner, request merging
   * - ``anf_dsched_share.sv``
     - Host read staging share of a channel
   * - ``anf_dsched_die.sv``
     - Die context: choice of the next operation and the state machine
   * - ``anf_dsched_die_read.sv``
     - Read side of a die context: cache-read chain and its states, GC
       reservations, staging slot of each data out, give-way, suspend read
       set
   * - ``anf_dsched_die_prog.sv``
     - Program, erase and status states of a die context, with the job and
       its results
   * - ``anf_dsched_die_timer.sv``
     - Busy timer, resume window and suspend count of a die context
   * - ``anf_dsched_die_group.sv``
     - Read group, current op and next group of a die context
   * - ``anf_dsched_die_held.sv``
     - Ops held by a die context until they are freed, and the staging grant
       kept for a host op
   * - ``anf_dsched_die_cmd.sv``
     - Channel command and service request of each die context state
   * - ``anf_dsched_arb.sv``
     - Round-robin valid/ready arbiter that holds an offer until it is taken
   * - ``anf_dsched_pkg.sv``
     - Internal messages between the files above

Op pool and queues
------------------

Every request that enters the block (host and GC reads on ``read_req``,
recovery reads on ``recov_read``, program jobs and erases) takes one op from a
pool of ``CFG.die_ops`` entries. The payload (the read request or the job), the
arrival stamp and the list links are kept in ``anf_ram_1r1w`` instances. Freed
ops and groups wait in FIFO RAMs whose heads are read ahead, and entries that
were never used are handed out from a counter, so the pool needs no walk after
reset. The last ``CFG.recov_contexts`` ops and read groups are kept for
recovery reads. A host read whose codeword failed level 1 keeps its staging
slot until its recovery read is served, so a pool that host reads could fill
completely would stall when the staging slots run out. Each die has five
queues: recovery reads, host reads, GC reads, programs and erases.

Reads are kept in read groups of ``CFG.die_ops / 4`` entries. A group is one
die, one read class, one block, one page and one read setting (default,
offset step or strobe), with a mask of the planes that are wanted and a list
of its ops. The group fields (die, class, block, page, setting, owner, planes,
head, tail, count and the link to the next group of its queue) are kept in
``anf_ram_1r1w`` instances indexed by group id. Nothing compares or selects
across the whole group table.

An arriving read is compared only with two candidates of its own die, which
``anf_dsched_join`` keeps in flops per die:

* the group at the tail of the read's class queue, which has not been issued.
  The read joins it when block, page and setting match. GC groups are capped
  at 8 ops, because they reserve their staging slots before the array read.
* the host group that the die issued last. A host read joins it when block and
  page match, its plane was read, and no op of its plane with the same or a
  later slot has been popped, so its slot is still ahead of the data out. The
  group stops taking joins when its last op is popped.

Otherwise the read opens a new group at the tail of its die's queue. A
recovery read never joins and always opens a group of its own, so each offset
read and strobe of a sweep reaches the die with its own setting.

Requests enter through two stages and take one cycle each when nothing
stalls them. In the look stage a read is compared with its die's candidates,
and in the apply stage (``s1``) it is placed and the group RAMs and
candidates are written. The request that is placed in a cycle is forwarded to
the look of the one behind it, so the reads of one page that arrive back to
back join one group before the die can issue it. A request is held in the
apply stage while a service request of its die is in the service pipeline,
and it is compared again once the pipeline has no request of that die. A join
and the pop that closes the group are therefore never decided apart.

Service requests of the die contexts pass three stages. The first reads the
group state, head and queue link at the group id (the head of the die's queue
for an issue, the named group for a pop). The second reads the link and
payload of the op at the head and releases a group whose last op leaves. The
third answers and writes the group's new head and count. An answer comes three
cycles after its request, and the same list is never popped twice in that
time, because a die waits for the answer to its pop.

Requeue
~~~~~~~

A die context whose data out gives way to another read hands its unsent ops
back on the requeue port, one group per transfer. The pool places the group at
the head of its class queue, so it is the next group of that class that the
die issues. The requeue takes the service pipeline like a service request and
is answered on ``svc_rsp`` with the kind ``SVC_REQUEUE``. It has priority over
the service requests, which see ``svc_ready`` low in the cycle a requeue is
taken.

.. list-table:: Fields of ``anf_dsched_requeue_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``die``
     - Die of the group
   * - ``group``
     - Group id from the issue answer
   * - ``live``
     - The group still holds ops that were not popped
   * - ``op_valid``, ``op``
     - The popped op whose data out has not started, or none
   * - ``rclass``, ``owner``, ``block``, ``page``, ``offset``
     - Key of the group, as given in the issue answer
   * - ``planes``
     - Plane of the handed-back op

A live group keeps its id, its remaining ops and its plane mask, and the
handed-back op is linked in front of its remaining ops. A group whose last op
was popped has been released already and its id may belong to another group,
so the pool opens a new group from the key, with the handed-back op as its
only op and ``planes`` as its mask. The answer gives the group id, count and
plane mask that the group now has. ``requeue_ready`` is low while a new group
is needed and none is free.

A requeued group is an unissued group like any other. If it lands in an empty
queue it is also the open tail of that queue and takes joins. A live group
that was the die's issued group stops being the join candidate of its die,
because its list has changed under the candidate's record. Note that the
placement happens when the requeue is answered. If the read that displaced the
data out is in the same class queue, you must issue that read first and
requeue after its answer, or the requeued group is issued again at once. For a
cache-read chain, requeue the next group first and the current group second,
so that the current group ends up in front.

A requeue writes the group RAMs, the link RAM and the queue link of the die in
its third stage. A request in the apply stage does not fire in that cycle,
and a parity release waits for one cycle when the requeue stamps a new group.

Program and erase queues are plain lists in arrival order. A program job with
``ready = 0`` (a parity placeholder) stays at the head of its die's program
queue and blocks the jobs behind it until ``parity_go`` names it. A
``parity_go`` that arrives before its job has entered the pool is held (not
ready) until it has. The ready bit of a program is kept with its arrival
stamp, and after a pop the bit of the next head is read from that RAM, so the
program queue of a die shows ready one cycle after the pop's answer at the
earliest.

Choice of the next operation
----------------------------

A die that is idle starts the next operation in this order:

1. a GC read, program or erase that has aged (in that order),
2. recovery reads,
3. host reads,
4. GC reads,
5. programs,
6. erases.

A die that has just given way to a GC read (see Give-way) takes that GC read
ahead of host reads.

An operation has aged when its queue head has waited more than
``policy.age_limit`` cycles. Every op and read group gets an arrival stamp in
a RAM, and a scan reads the stamp of one queue head per cycle (GC, program and
erase heads of each die in turn). A head is therefore marked aged at most
``3 * dies + 2`` cycles after its limit (194 cycles at full size), plus one
cycle for each program pop in that time, because the lookup after a pop
borrows the stamp RAM's read port. A die whose aged program waits for the
data-in turn of its channel starts no read or erase in the meantime. The age of a head
counts from the arrival of that op in the queue, so a second program behind a
running one is already aged when the first finishes. A parity program counts
from the cycle it becomes ready. A program also needs the data-in owner of its
channel, which is given round robin to one die at a time, among the dies with
an aged program first. Before its program has aged, the die can fall back to
another class while it waits.

Reads
-----

The die issues its head group, reads the page with one ``CH_READ`` (multi-plane
when both planes are wanted) and takes the completion from R/B#. It then moves
one slot per ``CH_DATA_OUT``. The count of ops still to move comes back with
every pop, so host reads that join the issued group are moved as well. GC
groups reserve one slot per op (``SC_GC``, owner of the first read of the
group) before the array read. The descriptor carries the op number, staging
slot, class, owner, LPN and PPA, and ``anf_chan`` fills in the codeword index.
An op is freed when ``chan_done`` of its data out returns.

Host read staging slots are reserved just in time, one 4 KiB slot at a time
(``SC_HOST_READ``, owner = command slot). The die pops the op of the next slot
while a data out runs, and asks for its slot only when ``anf_chan`` can take
that data out at once, that is while fewer than two of the die's data outs are
in flight. A die therefore holds at most the slot being moved and the next
one. A data out starts with its first slot granted, and at each slot boundary
it waits, with the page in the page register, until the next grant arrives.
Two data outs in ``anf_chan`` are enough for a page to stream without a gap,
because the next grant comes long before the running slot ends. The grant of
a host slot is kept in the die context until its op takes it, so it can
arrive after a give-way.

``anf_dsched_share`` limits the host read slots of each channel to its share
(Die scheduling in the interface specification). It counts a slot from the
cycle the channel takes its request to the end of its data out, or to the last
codeword sent to recovery when the page read timed out. A die that keeps a
grant across a give-way raises ``stage_parked`` until it pops the host op that
the grant belongs to, and the share leaves parked grants out of its count. The
die can serve a whole sweep before it reads its page again, and its parked
grant must not keep the other dies of its channel from streaming meanwhile.

While the next data out of a die is the next slot of the page register that its
last data out read, or the first slot of plane 1 after the last slot of plane 0
of a multi-plane group, the channel takes transfers from that die only. The
slots of one plane then reach ``anf_chan`` in a row, and ``anf_chan`` moves
them as one stream of DOUT words without a new column change (the die reads on
from its column pointer). Other dies' short commands go ahead of these slots,
and their transfers go between groups. A slot behind such a short command
waits for the frame phase but still needs no column change. A data out that
was already queued in ``anf_chan`` when the last one ended also continues the
codeword stream, after ``T_RHW``, its seven column change words and
``max(T_CCS, T_RR)``, so only a wait for any other command makes the next
codeword wait for its frame phase.

The 31h of the die whose page has just ended usually reaches ``anf_chan`` after
the next die's data out has sent its column change. ``anf_chan`` sends it
inside that data out's ``max(T_CCS, T_RR)`` gap, before the first DOUT. The
same applies to every other die's short command that has no data phase and no
set features (a page or cache read, erase, resume or reset), but not to a
suspend, which keeps its own lane. A suspend that arrives meanwhile is sent
right after the short command, ahead of the data out. The data out keeps its
column and counts ``T_CCS`` from its own E0h. Its first codeword waits for the
frame phase, because another command went between the two codewords. The short
command's ``T_WB`` runs inside ``T_CCS``, so the slots that follow on the die's
page register stream without a break.

When the page of a host group is in the register and the next queued group of
the die is the next page of the same block and planes, the die takes that
group at once and sends a cache read (``cache = 1``, ``cw_index[0] = 0``, 31h)
before the data outs, so the next array read overlaps them. The last page of a
chain is moved with ``cw_index[0] = 1`` (3Fh). A chain is started only while no
GC read, program or erase waits on the die, so it does not stretch the age
bound.

Recovery reads
--------------

``anf_recov`` asks for a fresh read of one codeword on ``recov_read``
(``anf_recov_read_t``). The read waits in the recovery queue of its die, which
goes ahead of the host reads.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Use
   * - ``desc.ppa``, ``desc.cw_index``
     - Page, plane and slot of the page read, and the codeword of the slot
       that is moved
   * - ``desc.owner``, ``desc.stg_slot``, ``desc.raw_only``, ``desc.parity``,
       ``desc.peer``
     - Passed to the codeword's descriptor unchanged, with class ``RC_RECOV``
   * - ``offset_valid``, ``offset``
     - Read-offset step of the page's level for this read

The page is read single-plane with ``CH_READ``, and ``feat_addr`` carries the
offset request (bit 7 set, step in bits 3:0), so ``anf_chan`` sets the level's
feature before the read and restores it before the next plain read of the die.
No staging slot is reserved, because the codeword goes to the staging slot
that its host read still holds. The ``CH_DATA_OUT`` of a recovery read moves
that one codeword: ``anf_chan`` sends the column change to
``4608 * slot + 1152 * cw_index`` and 288 DOUT words, and keeps the
descriptor's codeword index. A recovery group never chains cache reads. A peer
read of a stripe rebuild is an ordinary recovery read, and a program busy on
the peer die is suspended for it like for any read.

Give-way
--------

A host data out that waits for staging (in ``DIE_OUT_STAGE`` with room in
``anf_chan``, or in ``DIE_OUT_GRANT``) gives way to another read queued on its
die. The host slots may all be held by codewords whose recovery needs a read
of this die, so a paused data out must never keep the die from that read.

.. list-table::
   :header-rows: 1
   :widths: 20 50

   * - Queued read
     - Gives way
   * - Recovery
     - At once
   * - GC
     - After the data out has waited 127 cycles for its slot
       (``STAGE_WAIT_MAX``), counted from its request, whether or not the
       channel has taken that request. The wait keeps an ordinary grant
       latency from costing a page read. A suspended die never gives way to
       a GC read, because it serves none.
   * - Host
     - Never. The group handed back would go ahead of it in the same queue,
       and it needs the same class of slot.

The die waits for the data outs it has already sent and then hands its unsent
ops back to the pool on the requeue port (``anf_dsched_requeue_t``). The op it
popped but did not send goes in front of the rest of its group, and the group
goes to the head of the host read queue as an unissued group, to be read again
from the array. When that op was the last of its group, the pool opens a new
group for it. The pool answers with a service response of kind
``SVC_REQUEUE``. The group is then no longer the die's issued join candidate,
and later host reads of the page join it only while it is the tail of its
queue. After the give-way the die starts the read it gave way to.

A staging request that the channel has already taken stays in flight, and its
grant is kept in the die context (``anf_dsched_die_held``) when it arrives,
also while the die reserves and moves the slots of the GC read. Every grant
carries its class as well as its die, so the die counts only GC grants as
reservations of the GC read and keeps the host grant aside. The kept grant
belongs to the op that it was asked for, which is the first host op the die
pops when it reads the group again, because the group is at the head of the
host read queue. No slot goes back to ``anf_stage``, and the slot is held
until that op has moved it. The channel's share leaves the slot out until the
op is popped. When the grant has not arrived by then, the op
waits for it in ``DIE_OUT_GRANT`` and can give way again to the next GC read.
The channel arbiter of staging requests does not hold an offer, so a die in
``DIE_OUT_STAGE`` can withdraw its request.

A die in a cache-read chain gives way the same way. When it has already sent
the 31h of the next group, it first ends the chain with ``CH_READ``
(``cache = 1``, ``cw_index[0] = 1``, 3Fh), because the array may still be
reading the next page. It then hands back the next group and after it the
current one, so the current group is at the head of the queue and the next
one behind it. A chain is not started while a recovery read waits.

Programs
--------

A program starts with ``start {job}`` to ``anf_alloc`` and then sends
``CH_PROG_CW`` for ``cw_index`` 0 to 95, one command per codeword, with
``ppa.page`` set to the lower page of the wordline. After a codeword that ends a
page (``cw_index mod 16 = 15``) the die waits for R/B# before its next codeword.
Only one die of a channel is in data in at a time. Between codewords the
channel may send other dies' commands. While a read waits on the die that owns
data in, or an aged program of another die of the channel waits for the data-in
turn, other dies may send only short commands (status, reset, array read,
erase, suspend, resume), so the remaining codewords go back to back. The one
exception is the die whose data out the channel took last. It finishes the
read group whose first data out has gone (``out_rest``), because the reads
queued behind that group on its die would otherwise wait for the whole data
in. After the
last codeword the die waits for the program, reads the status and reports
``job_done {job, pass}``. Status bit 0 set gives ``pass = 0`` and a
``prog_fail`` pulse.

A job of kind ``JOB_XOROUT`` is not queued on its die. It is held per channel
and takes the channel's next data-in turn, when no die of the channel is in
data in. The scheduler sends ``start {job}`` with no channel command, because
``anf_enc`` consumes those slots itself. This keeps the XOR-out pass from
waiting behind a parity placeholder on the failed die. Data ins of the channel
may start again once the start is sent. ``job_done {job, pass = 1}`` waits for
the channel's ``xor_folded`` pulse from ``anf_enc``, which comes after the tag
of the pass's last codeword (slot 23, codeword 3) is written to the
accumulator. That report counts the member as done for its stripe, and a
parity job released earlier would read positions the pass has not reached.
The slots of one channel reach ``anf_enc`` in start order, so the pulse
always belongs to the pass in flight, and the next XOR-out job of the channel
waits for it.

Erases use one multi-plane ``CH_ERASE`` and finish the same way with
``erase_done`` and ``erase_fail``.

Suspend and resume
------------------

With ``policy.suspend_enable`` set, a read that waits on a die whose program
(after its last codeword) or erase is busy in the array causes a suspend when
the operation has been suspended fewer than ``policy.suspend_budget`` times
and ``policy.resume_window`` cycles have passed since its last resume. The die
sends ``CH_SUSPEND`` (``suspend_erase`` for an erase), waits for R/B#, serves
the host read groups that were queued when the suspend was sent and every
recovery read that comes meanwhile, and sends ``CH_RESUME``. The busy timer of
the operation is saved over the suspension and restored after the resume. A
die that gets a suspend after its operation has just finished stays ready, and
the status read after the resume gives the result. Once the budget is spent,
the operation runs to its end and the queued reads start after its status.

Before the first suspend, the window of a program runs from the cycle the die
takes the program from its queue, and that of an erase from the completion of
its erase command. A program can wait thousands of cycles for its first
codeword from the encoder, and a read that arrives in that time must not wait
for a window that starts only with the data in.

``anf_chan`` sends a suspend ahead of every queued transfer and may stop a
running data out for it, so the suspend waits at most one codeword or one
running short command (also one sent inside a column change gap). The die
asserts ``rush`` from the suspend command until R/B# returns, and again while
each page read of the suspension waits to be sent. Other dies of the channel
then start no program codeword or data out, so the page reads wait at most for
the rest of a stopped slot.

Each channel scheduler keeps at most one suspend, two other short commands and
two transfers in ``anf_chan``, which queues them in separate lanes of that
size. It picks suspends first, then other short commands, then transfers. The
queue state, ``rush``, ``out_more`` and the aged programs are registered ahead
of the choice, and the chosen command leaves through a register slice. The
grant reaches the chosen die context one cycle after the choice, so that no die
context's next state depends on the requests of the other dies of its channel.
The die still offers that command in the grant cycle and is left out of that
cycle's choice, so each die context sends at most one command every two cycles.

Timers and resets
-----------------

Each die context has one busy timer. It starts when ``chan_done`` of the
command returns and is compared with ``policy.timeout_read``,
``timeout_prog``, ``timeout_erase`` or ``timeout_reset``. R/B# is ignored for
``policy.onfi.t_wb`` cycles after the completion, so ``t_wb`` must also cover
the R/B# synchronizer. A die that stays busy past its timeout gets
``CH_RESET`` and a ``die_timeout`` pulse, and its operation fails:

* a read moves no data. Every op of the group sends its codewords on
  ``read_fail`` (``anf_cw_desc_t``), four per slot for host and GC reads and
  the one codeword of a recovery read. A host op first reserves its staging
  slot (``SC_HOST_READ``), GC ops use the slots they reserved, and a recovery
  read keeps the slot it brought. Each op is freed when it is popped.
* a program reports ``pass = 0`` and ``timeout = 1``. When the timeout comes
  after an intermediate confirm, the die keeps the data-in turn of its channel
  and sends ``CH_PROG_DROP`` for every codeword it has not sent, so
  ``anf_chan`` takes them from the encoder without a bus word.
* an erase reports ``pass = 0``.
* a suspended program or erase fails with the read that timed out.

The ``read_fail`` stream passes a register slice per channel and one at the
output.

After ``rst_n`` every die receives ``CH_RESET`` before anything else, in chip
enable order on each channel. ``anf_chan`` keeps its bus quiet for 2,295
cycles after reset (``T_WB + 8 * T_FEAT`` at their largest register values),
because a word sent just before the reset may still be inside its gap at the
die. ``init_done`` rises when every die has reported
ready, and the input ports stay not ready until then. The top level does not
wait for ``init_done`` before it raises ``STATUS.READY``, because the start-up
resets take longer than the map and superblock walks. Commands accepted in
that time wait at the scheduler's input ports.

Events
------

``die_timeout``, ``prog_fail`` and ``erase_fail`` are one-cycle pulses. Events
of the same kind from two dies in the same cycle give one pulse.

Limits
------

* A host group whose page read timed out does not give way while it waits
  for staging, because its ops go to recovery and there is no page to hand
  back.
* Only one die of a channel is in program data in, because ``anf_enc`` feeds
  the codewords of one job per channel. An aged program therefore also waits
  for a data in of another die of its channel that started before it, and for
  the data ins of other aged programs of its channel ahead of it in the round
  robin.
* A host read that arrives after its page was issued reads the page again
  when its plane was not read, when an op of its plane with the same or a
  later slot has been popped, when the last op of the group has been popped,
  or when the die has issued another host group since (the next group of a
  cache-read chain). GC reads join only the group at the tail of their queue.
* A read that arrives behind an unissued group of the same page which is no
  longer the tail of its queue opens a group of its own.
* Recovery reads of one page are not grouped, and a recovery read always
  reads a single plane.
* A data out is stopped for a suspend once per slot, so a second suspend in
  the same slot waits for the end of the slot.

Unit tests
----------

The testbench in ``dv/unit/dsched`` runs ``anf_dsched`` at the CI size under
cocotb and Verilator with assertions on. A Python model answers every channel
command after a bus time, drives R/B# low for scaled array times (read 300,
program 900, erase 1,500, reset 80, suspend 40 cycles) and tracks the page and
cache registers. Its channels queue up to three commands. A staging model
grants the requests of each class in order after 6 cycles, and a test can
hold the grants of one class so that the other classes overtake it. The suite
runs under pytest with the rest of ``dv`` (``make test``), or alone:

.. code-block:: sh

    ANF_BUILD_DIR=<build folder> python3 -m pytest -v dv/unit/dsched
    make -C dv/unit/dsched SIM_BUILD=<build folder>

The requeue tests run the op pool alone in ``tb_dsched_pool.sv``, where the
test plays the die contexts and sends the service requests and requeues
itself.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``test_startup_resets``
     - Every die is reset before any other command, also after a block reset in
       mid-erase, and a read offered in the first cycle waits for ``init_done``
   * - ``test_reads_first``
     - Queued reads go ahead of a program and an erase of the same die
   * - ``test_multi_plane``
     - Eight reads of one page on both planes share one multi-plane read, host
       slots are reserved after the array read, GC slots before it, and the
       data outs of one die follow each other without a gap
   * - ``test_late_join``
     - Host reads that arrive after the page read was sent join its group and
       are moved without a second page read, and a read of a plane that was
       not read gets a page read of its own
   * - ``test_join_last_slot``
     - Host reads that land in the cycles around the pop of the last slot of
       an issued group join it only while it is open and their slot is ahead
       of the data out, a read of the plane that was not read never joins,
       and every read is served once from its page
   * - ``test_join_last_slot_other_plane``
     - The same sweep on plane 1, whose slots are moved first, with plane 0
       read last or not at all
   * - ``test_requeue_live_group``
     - A group with ops left goes back with its popped op in front of them,
       behind the host read that displaced it, and keeps its id
   * - ``test_requeue_released_group``
     - A group whose last op was popped comes back as a new group, which as
       the open tail of an empty queue takes a join of the other plane
   * - ``test_requeue_cache_chain``
     - Both groups of a cache-read chain go back in their order behind a GC
       read, the next group still takes joins as the tail, and a read of the
       first page queues behind
   * - ``test_requeue_ends_issued_join``
     - A read that would join the issued group opens its own group once that
       group has been requeued behind a GC read
   * - ``test_requeue_random``
     - 1,200 random host and GC reads on all eight dies, with a give-way on
       about one pop in five: every read is served exactly once from a group
       of its page, and every op and group is freed
   * - ``test_recovery_settings``
     - Twenty recovery reads of one codeword queued at once (16 offset steps,
       a repeated step, no offset and two strobes) each read the page with
       their own setting, and host reads of that page do not join them
   * - ``test_recovery_read``
     - Recovery reads read their page with and without an offset, reserve no
       staging slot and move one codeword each with the descriptor as given,
       ``peer`` included
   * - ``test_age_rule``
     - Under a steady read stream a program starts within the age limit plus
       one read, a second program follows at once, an erase ages the same way
   * - ``test_parity_placeholder``
     - A placeholder holds the later job of its die until ``parity_go``, jobs
       on other dies run, failed status gives ``pass = 0`` and ``prog_fail``
   * - ``test_die_timeout``
     - An erase and a read that never finish are reset and fail, the die
       serves the next read, and host, GC and recovery reads that time out
       send every codeword to recovery with their staging slots
   * - ``test_program_timeout``
     - A program that times out after its first page drops the other 80
       codewords, reports ``pass = 0``, and the next data in of the channel
       follows
   * - ``test_displacement``
     - With staging held, a waiting host page gives way to a recovery read,
       and the host read reads its page again and moves with its own grant
   * - ``test_displacement_chain``
     - A host page in a cache-read chain gives way to a recovery read, the
       chain ends with 3Fh before the recovery read, and both pages are read
       again and moved in order
   * - ``test_rush_data_in``
     - Other dies' data outs share the bus during data in until a read waits
       on the programming die, and none follow after that
   * - ``test_suspend_program``
     - A read suspends a program, a read arriving during the suspension waits
       for the resume window and the next suspend
   * - ``test_suspend_window_start``
     - The window of a program whose start is held back runs from the cycle the
       die took it, so a read queued meanwhile is served within the window
   * - ``test_suspend_budget``
     - An erase with a budget of one is suspended once and a later read waits
       for the erase
   * - ``test_cache_read``
     - Single-plane and multi-plane page walks use one plain read and cache
       reads after it
   * - ``test_timeout_while_suspended``
     - A read that times out during a suspension also fails the program
   * - ``test_random_traffic``
     - 400 random steps of reads, GC reads, programs with parity placeholders
       and erases on all dies with suspends enabled: every read moves its slot
       once, every job and erase passes, and every op and group is freed
       (seed from ``DSCHED_SEED``, default 7)

The staging slot and give-way cases are in ``dsched_slots_tests.py``, run by
``test_dsched_slots.py`` in a build of their own.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``test_slots_just_in_time``
     - A die asks for the slot of a data out only while at most one of its
       data outs is in flight, and every data out moves with its own grant
   * - ``test_slot_boundary_wait``
     - With staging held after the first grant, the first slot moves and the
       data out waits at the slot boundary, then the page moves without a
       second page read
   * - ``test_gc_waits_for_short_grant``
     - A queued GC read does not take a die whose data outs wait only for
       ordinary grants, so the host page is read once
   * - ``test_give_way_gc``
     - With staging held and two other dies' requests in the channel's
       staging path, a host page whose request is not taken gives way to a GC
       read, the GC read is served first, and the host page is read again
   * - ``test_give_way_gc_chain``
     - The same for a die in a cache-read chain, which ends the chain with 3Fh
       and reads both pages again in their order
   * - ``test_give_way_gc_taken``
     - With host grants held, a host page whose request was taken gives way
       to a GC read, whose slot is granted first. The host grant arrives
       during the GC read and moves the op it was asked for, and the page is
       read again
   * - ``test_give_way_gc_chain_taken``
     - A cache-read chain whose request was taken gives way to two GC reads in
       turn, and the grant that arrives after them moves the first op of the
       chain without a second request
