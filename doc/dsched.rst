Die scheduler
=============

``anf_dsched`` decides what every die does next and drives the command port of
each channel sequencer. It holds the queued work of all dies in one op pool,
runs one bus scheduler per channel and one context per die, and reports program
and erase results to ``anf_alloc``.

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
     chan_cmd    stg_alloc     start, job_done, erase_done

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
     - Op pool, read groups, per-die queues, program readiness, ages
   * - ``anf_dsched_chan.sv``
     - Per-channel command choice, data-in owner, request merging
   * - ``anf_dsched_die.sv``
     - Die context state machine and timers
   * - ``anf_dsched_die_cmd.sv``
     - Channel command and service request of each die context state
   * - ``anf_dsched_arb.sv``
     - Round-robin valid/ready arbiter that holds an offer until it is taken
   * - ``anf_dsched_pkg.sv``
     - Internal messages between the files above

Op pool and queues
------------------

Every request that enters the block takes one op from a pool of
``CFG.die_ops`` entries. The payload (the read request or the job) is kept in
an ``anf_ram_1r1w`` and the list links in flops. Freed ops go on a free list,
and entries that were never used are handed out from a counter, so the pool
needs no walk after reset. Each die has four queues: reads (host and
recovery), GC reads, programs and erases.

Reads are kept in read groups. A group is one die, one read class, one block
and one page, with a mask of the planes that are wanted and a list of its ops.
An arriving read is compared with every open group (a CAM of
``CFG.die_ops / 4`` entries) and joins a group of the same page that has not
yet been issued, otherwise it opens a new group at the tail of its die's
queue. The compare is registered and the update follows in the next cycle. A
read behind one of the same page joins the group that read lands in. GC and
recovery groups are capped at 8 ops because they reserve their staging slots
before the array read. A group that is issued takes no further reads.

Program and erase queues are plain lists in arrival order. A program job with
``ready = 0`` (a parity placeholder) stays at the head of its die's program
queue and blocks the jobs behind it until ``parity_go`` names it. A
``parity_go`` that arrives before its job has entered the pool is held (not
ready) until it has.

Choice of the next operation
----------------------------

A die that is idle starts the next operation in this order:

1. a GC read, program or erase that has aged (in that order),
2. reads,
3. GC reads,
4. programs,
5. erases.

An operation has aged when its queue head has waited more than
``policy.age_limit`` cycles. The age of a head counts from the arrival of that
op in the queue, so a second program behind a running one is already aged
when the first finishes. A parity program counts from the cycle it becomes
ready. A program also needs the data-in owner of its channel, which is given
round robin to one die at a time, so the die can fall back to another class
while it waits.

Reads
-----

The die issues its head group, reads the page with one ``CH_READ`` (multi-plane
when both planes are wanted) and takes the completion from R/B#. It then moves
one slot per ``CH_DATA_OUT``. For a host read the staging slot is reserved
(``SC_HOST_READ``, owner = command slot) just before its data out, and the page
waits in the page register until the grant arrives. GC and recovery groups
reserve one slot per op (``SC_GC`` or ``SC_RECOV``, owner of the first read of
the group) before the array read. The descriptor carries the op number,
staging slot, class, owner, LPN and PPA, and ``anf_chan`` fills in the codeword
index. The die takes its next op while a data out runs and may have two data
outs queued in ``anf_chan``, so a page streams without a gap. An op is freed
when ``chan_done`` of its data out returns. Each channel keeps at most three
commands outstanding.

When the page of a host group is in the register and the next queued group of
the die is the next page of the same block and planes, the die takes that
group at once and sends a cache read (``cache = 1``, ``cw_index[0] = 0``, 31h)
before the data outs, so the next array read overlaps them. The last page of a
chain is moved with ``cw_index[0] = 1`` (3Fh). A chain is started only while no
GC read, program or erase waits on the die, so it does not stretch the age
bound.

Programs
--------

A program starts with ``start {job}`` to ``anf_alloc`` and then sends
``CH_PROG_CW`` for ``cw_index`` 0 to 95, one command per codeword, with
``ppa.page`` set to the lower page of the wordline. After a codeword that ends a
page (``cw_index mod 16 = 15``) the die waits for R/B# before its next codeword.
Only one die of a channel is in data in at a time. Between codewords the
channel may send other dies' commands. While a read waits on the die that owns
data in, other dies may send only short commands (status, reset, array read,
erase, suspend, resume), so the remaining codewords go back to back. After the
last codeword the die waits for the program, reads the status and reports
``job_done {job, pass}``. Status bit 0 set gives ``pass = 0`` and a
``prog_fail`` pulse.

A job of kind ``JOB_XOROUT`` is not queued on its die. It is held per channel
and takes the channel's next data-in turn, when no die of the channel is in
data in. The scheduler sends ``start {job}`` and then ``job_done {job, pass =
1}``, with no channel command, because ``anf_enc`` consumes those slots
itself. This keeps the XOR-out pass from waiting behind a parity placeholder
on the failed die.

Erases use one multi-plane ``CH_ERASE`` and finish the same way with
``erase_done`` and ``erase_fail``.

Suspend and resume
------------------

With ``policy.suspend_enable`` set, a read that waits on a die whose program
(after its last codeword) or erase is busy in the array causes a suspend when
the operation has been suspended fewer than ``policy.suspend_budget`` times
and ``policy.resume_window`` cycles have passed since its last resume, or since
its first codeword or erase command. The die sends ``CH_SUSPEND``
(``suspend_erase`` for an erase), waits for R/B#, serves the read groups that
were queued when the suspend was sent, and sends ``CH_RESUME``. The busy timer
of the operation is saved over the suspension and restored after the resume.
A die that gets a suspend after its operation has just finished stays ready,
and the status read after the resume gives the result.

Timers and resets
-----------------

Each die context has one busy timer. It starts when ``chan_done`` of the
command returns and is compared with ``policy.timeout_read``,
``timeout_prog``, ``timeout_erase`` or ``timeout_reset``. R/B# is ignored for
``policy.onfi.t_wb`` cycles after the completion, so ``t_wb`` must also cover
the R/B# synchronizer. A die that stays busy past its timeout gets
``CH_RESET`` and a ``die_timeout`` pulse, and its operation fails:

* a read moves no data and its ops are freed,
* a program reports ``pass = 0``,
* an erase reports ``pass = 0``,
* a suspended program or erase fails with the read that timed out.

After ``rst_n`` every die receives ``CH_RESET`` before anything else, in chip
enable order on each channel. ``init_done`` rises when every die has reported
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

* A timeout during program data in (after an intermediate confirm) abandons
  the remaining codewords of the job, which ``anf_chan`` would still expect
  from the encoder.
* A failed read frees its ops without a completion message, and the staging
  slots reserved for a failed GC or recovery group are not given back.
* A host page that waits for its staging slot keeps its die, so it is not
  displaced by a recovery or GC read.
* Grouping happens only while a group waits in its queue. A read that arrives
  after its page was issued reads the page again.

Unit tests
----------

The testbench in ``dv/unit/dsched`` runs ``anf_dsched`` at the CI size under
cocotb and Verilator with assertions on. A Python model answers every channel
command after a bus time, drives R/B# low for scaled array times (read 300,
program 900, erase 1,500, reset 80, suspend 40 cycles) and tracks the page and
cache registers. Its channels queue up to three commands. A staging model
grants slots in order after 6 cycles. The suite runs under pytest with the rest
of ``dv`` (``make test``), or alone:

.. code-block:: sh

    ANF_BUILD_DIR=<build folder> python3 -m pytest -v dv/unit/dsched
    make -C dv/unit/dsched SIM_BUILD=<build folder>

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
   * - ``test_age_rule``
     - Under a steady read stream a program starts within the age limit plus
       one read, a second program follows at once, an erase ages the same way
   * - ``test_parity_placeholder``
     - A placeholder holds the later job of its die until ``parity_go``, jobs
       on other dies run, failed status gives ``pass = 0`` and ``prog_fail``
   * - ``test_die_timeout``
     - An erase and a read that never finish are reset and fail, and the die
       serves the next read
   * - ``test_rush_data_in``
     - Other dies' data outs share the bus during data in until a read waits
       on the programming die, and none follow after that
   * - ``test_suspend_program``
     - A read suspends a program, a read arriving during the suspension waits
       for the resume window and the next suspend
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
