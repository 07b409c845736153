Design review
=============

The architecture was reviewed twice from the requirements and the
architecture alone. The first review worked ordinary traffic, limits and
errors, and the latency and throughput budgets. The second worked the rules
that the first round of fixes introduced, by reading the plan, and ran
nothing. Every finding below comes with a concrete failing case. The first
review's fixes are part of the architecture, and the second review's
decisions are part of the interface specification. The table gives the case, its severity, the fix,
and the test or run that covers it, by the names used in the verification plan.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Writes W1 and W2 and a read R, in the order W1, R, W2, all name one
       LPN. If W2 could mark W1 superseded, W1 would program, skip its map
       update and retire, and R would be released to read the data from before
       W1. If W2's data fetch then failed, no write would update the map and
       the acknowledged W1 would be lost.
     - Serious (wrong data)
     - There is no superseded state. Writes and trims of one LPN commit in
       acceptance order, and each retirement releases the next younger entry.
     - ``test_rw_order_same_lpn`` (W2 programs first),
       ``test_rw_order_fetch_error`` (W2 fetch returns SLVERR)
   * - 2
     - A superblock closes while the commits of its last 24 slots wait behind
       a map miss. The rest of it is trimmed, it is picked as a victim with
       nothing to move and erased, and the late commits then map LPNs into an
       erased superblock.
     - Serious (data loss, two owners)
     - A per-superblock count of slots allocated but not committed or failed.
       Only a closed superblock whose count is zero can be a GC or refresh
       candidate.
     - ``test_gc_victim_pending_commits`` (CI size, map misses forced on the
       commits)
   * - 3
     - A die fails a program at wordline 100. Parity placement recomputed from
       the new member count moves the parity of open stripes onto dies that
       already hold data, and can name a die that has already programmed
       wordline 100 as its parity die.
     - Serious (overwrite, stall, wrong rebuild)
     - Membership and parity die of a stripe never change after it opens. The
       failed member of an open stripe is XORed out, and the grown defect
       applies to stripes opened later (row 18 gives the storage).
     - ``test_program_fail_mid_stripe`` (reads and rebuilds of the stripes
       before, at and after the failure)
   * - 4
     - A die fails, and its reads reach the stripe rebuild and hold every
       recovery context. A rebuild peer that fails level 1 finds no free
       context, so every rebuild waits for ever.
     - Serious (deadlock)
     - A peer that fails level 1 is decoded at level 2 inside the owning
       context, one peer at a time.
     - ``test_rebuild_peer_level2`` (every context in rebuild, a peer that
       fails level 1)
   * - 5
     - A host read that holds its staging slot from issue through the array
       read lets 64 slots cover only about 29% channel busy with a 50 us array
       read, against the 90% target.
     - Serious (throughput target)
     - Host reads reserve slots when data out is granted, and the page waits
       in the page register until then. GC and recovery reads reserve before
       the array read, because their slots are freed by programs and decodes.
     - ``test_read_stream_throughput`` (array read time in full-size proportion
       to the page transfer)
   * - 6
     - One array read per 4 KiB slot gives at most two slots per array read
       per die, about 57% busy, and every slot pays its own data-out command.
     - Serious (throughput target)
     - All queued reads of one page, and of the same page on the other plane,
       share one multi-plane array read and one data out.
     - ``test_read_stream_throughput`` (also reports array reads per page)
   * - 7
     - At CI size the parity job of stripe 0 on die 0 is created only after
       the members report, so it queues behind die 0's wordline-1 data job,
       which needs that parity program first. The die stops, and with it the
       host stream after 192 writes.
     - Serious (deadlock)
     - The parity job is queued, marked not ready, when the last data slot of
       its stripe is allocated. Every die queue stays in wordline order.
     - ``test_stripe_order_two_streams`` (sequential writes over at least three
       stripes, host and GC streams active, CI size), and the anf_dsched unit
       test ``test_parity_placeholder``
   * - 8
     - A read counted in an epoch at acceptance waits in the CAM on a write,
       the write waits for a free superblock, the free superblock waits for a
       victim erase, and the erase waits for that epoch.
     - Serious (deadlock)
     - The epoch is stamped on a lookup result, in pipeline order with the
       commits. A read that waits in the CAM holds no epoch.
     - ``test_gc_epoch_cam_wait`` (reads behind writes of one LPN with GC at
       the host-stall watermark)
   * - 9
     - A read for a die in program data in waits for the whole transfer
       (27,648 cycles at full size), and longer without bound if other dies'
       data out is placed between its codewords.
     - Serious (read-wait target)
     - While a read waits on a die in data in, the remaining codewords of that
       die go back to back. The resume window register must be at least one
       program unit's data in.
     - ``test_read_wait`` (reads arriving during program data in), and the
       anf_dsched unit test ``test_rush_data_in``
   * - 10
     - Eight channels finish codewords together every 288 cycles, one output
       buffer serializes AXI, and a decode past 8 iterations keeps its decoder,
       so most codewords of a streaming run miss the 200-cycle target.
     - Serious (latency target)
     - Data out of each channel starts at its own phase of a 288-cycle frame,
       the exit has two buffers, and a decode past iteration 8 yields once to
       a waiting codeword.
     - ``test_read_stream_throughput`` (last beat to AXI write measured under
       load), ``test_clean_read_latency`` (idle block), and the anf_bf unit
       test ``streaming`` (preemption under load)
   * - 11
     - The bit-flipping update loop is 17 to 25 gate levels (2.4 to 3.5 ns),
       so a 9-cycle iteration on an exact syndrome cannot close at 1,667 ps.
     - Serious (timing)
     - The loop is pipelined over three stages, and a flip decision may use a
       syndrome up to two groups old. The bit-exact model follows the same
       schedule.
     - ``make synth`` timing of anf_bf at 1,667 ps, and the anf_bf unit tests
       ``bit_exact`` and ``bit_exact_with_backpressure`` (300 codewords each)
   * - 12
     - The CRC is affine, so the parity codeword of an even number of members
       fails its CRC, and GC sends every parity page through the recovery
       ladder.
     - Medium
     - A parity codeword is accepted on a zero syndrome alone. GC skips parity
       pages, which it finds from the stripe membership.
     - ``test_gc_even_members`` (a superblock of three dies, so two data
       members). The version with one bad die at CI size,
       ``test_gc_even_members_full``, is marked long and was not run.
   * - 13
     - Dies are never reset at start-up, so a die still busy from before a
       block reset times out on its first read. A die reset after a timeout
       would also abort a suspended program without failing it.
     - Medium
     - anf_chan resets every die after a block reset, before any other
       operation. A die timeout fails a suspended operation too.
     - ``test_reset_mid_erase`` (read in the first cycle after reset), and the
       anf_dsched unit tests ``test_startup_resets`` and
       ``test_timeout_while_suspended``
   * - 14
     - Taking suspend completion from status polling adds up to one poll
       interval to every read wait.
     - Medium
     - Completion is taken from the ready/busy line, and one status read gives
       pass or fail.
     - ``test_read_wait``, and the anf_dsched unit test
       ``test_suspend_program``
   * - 15
     - A data fetch that fails during the XOR-out pass leaves the stripe parity
       wrong.
     - Low
     - The stripe is marked as having no parity, the event is logged, and the
       superblock becomes a refresh candidate. The stripe record shows
       ``no_parity``, so a rebuild through the stripe fails without a peer
       read.
     - ``test_xor_out_refetch_fail``, ``test_no_parity_rebuild``,
       ``test_rebuild_refetch_no_parity``
   * - 16
     - At full streaming rate each decoder can average only about 6.8
       iterations per codeword.
     - Low
     - No design change. The average iteration count at 0.3% raw bit error
       rate is measured early.
     - ``test_read_stream_throughput`` (reports the average), and the anf_bf
       unit test ``streaming``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - Every host-read staging slot is held by a codeword that failed level 1
       and waits in recovery. Each die holds its next host page in the page
       register, waiting for a host-read slot. The recovery re-reads need
       those dies, so no codeword completes and no slot is freed.
     - Serious (deadlock)
     - A recovery or GC read may discard a page that waits in a page register
       for host-read slots. The displaced host read returns to the head of its
       die queue and repeats its array read. A die in a cache-read chain gives
       way as well, and the next page of the chain is read again after it.
     - ``test_displacement``, ``test_displacement_full_staging`` (long),
       ``test_stream_shifted_host_read_minimum`` (chains on every die), and
       the anf_dsched unit test ``test_displacement``
   * - 18
     - A member mask and parity die for each of 4,096 x 512 stripes needs about
       18 MB, so stripe records cannot be stored. Deriving membership from the
       live bad-die bitmap instead moves parity and members whenever a die is
       marked bad in a superblock that still holds data.
     - Serious (wrong rebuild, overwrite)
     - A superblock's bad-die row is frozen from its erase until its next
       erase. Membership and parity die are derived from the frozen row and
       the grown-defect entries. A failure found while the superblock holds
       data is set in a pending bitmap that is applied at the next erase.
     - ``test_stripe_frozen_bad_row`` (die timeout in a superblock that holds
       data, then reads, rebuilds and GC of it)
   * - 19
     - A steady stream of reads to one die is always served first, so a
       program, GC read or erase queued on that die never starts. The stream
       accumulators stay busy waiting for that die, and host writes and FLUSH
       stop.
     - Serious (starvation)
     - A GC read, program or erase that has waited longer than the age limit
       register goes ahead of queued reads. Suspend and the resume window then
       bound the read wait as before.
     - ``test_read_flood_write_progress``, and the anf_dsched unit test
       ``test_age_rule``
   * - 20
     - GC finds a live slot of the victim that fails every recovery step. It
       cannot move the slot, and erasing the victim would leave the map
       pointing at an erased page that a new write can take.
     - Serious (data loss, two owners)
     - A victim is erased only when its valid count is zero. Otherwise it is
       logged and removed from GC and refresh selection until host writes or
       trims bring its count to zero.
     - ``test_gc_undecodable_victim``
   * - 21
     - The victim waits only for the epoch of its last committed move. A host
       read that looked up a later slot of the victim, which GC then found
       stale, is still in flight when the erase starts.
     - Serious (wrong data)
     - The victim waits for every epoch up to the one current when its last
       slot was resolved (moved, dropped or found stale). A victim with no
       live slots uses the epoch current when it was selected.
     - ``test_gc_erase_guard_stale_slot`` (planned, not written). The anf_gc
       unit test checks the guard against a model of epoch holders.

Review of the landed data path
------------------------------

The third review read the RTL of the first landing against its budgets. Its
findings changed units, not the architecture, and each one has a run that
shows the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - A level-1 decoder loads a codeword only when idle, so load, decode and
       unload run in series. At 6.83 iterations two decoders need about 37
       cycles per codeword against one every 36 from eight channels, and
       level 1 fails about 11% of codewords at 0.3%, far more than one
       level-2 decoder can take.
     - Serious (throughput)
     - Two banks per decoder, so the next codeword loads and the last one
       unloads during a decode. A per-iteration flip threshold table lowers
       the average to about 4.6 iterations and the failures to about 1.8%.
       A decode that reaches its limit is delivered when its CRC and tag
       pass, which leaves no failure in the 1,000 codewords of ``make bf-stream``.
     - ``make bf-stream`` (decoder load, iterations, failure rate, last beat
       to staging), bit-exact match in ``dv/unit/bf``
   * - 23
     - The decoder's staging port carries 256 bits per beat, so a codeword
       takes 32 beats where the 1,024-bit array could take 8.
     - Medium (latency)
     - The decoder port writes whole rows, 8 grants per codeword, shared by
       level 1 and recovery through ``anf_dec_arb``.
     - ``test_clean_read_latency``, ``test_read_stream_throughput``
   * - 24
     - The encoder sustains 47 cycles per codeword against about 33 at 256
       information bits per cycle.
     - Medium (throughput)
     - The next codeword is set up during the current one and the parity
       finish overlaps the next codeword.
     - ``dv/unit/enc`` (``full_rate`` asserts the rate)
   * - 25
     - The decoder's rotations take a variable shift, so synthesis builds
       general shifters and runs out of memory.
     - Serious (cannot synthesize)
     - Every circulant position selects among its nine constant rotations.
     - Per-unit synthesis of anf_bf
   * - 26
     - anf_stage misses 1,667 ps by 2,942 ps (exit CRC over 256 bits in one
       cycle, popcount in the slot allocator, output buffers in flops), and
       anf_map by 49 ps.
     - Serious (cannot meet clock)
     - The exit CRC works on whole rows over a pipeline, the allocator keeps
       a free count, and the output buffers sit in RAM.
     - Per-unit synthesis of anf_stage and anf_map
   * - 27
     - A held decoder result changes while the data port holds AW.
     - Serious (protocol)
     - Results and staging writes are driven from stable registers.
     - ``test_data_out_backpressure``
   * - 28
     - The streaming run moves 0.583 array reads per page and its channels
       are busy 58% and 61% of the time.
     - Serious (throughput)
     - A read joins a page read already issued while its group still has
       slots to move, the slots of one page stream without column changes,
       and a channel serves one die while its data outs continue. The run
       now moves 0.500 array reads per page at 93.9% and 93.1% busy.
     - ``test_multiplane_read``, ``test_read_stream_throughput``
   * - 29
     - CI runs well past half an hour.
     - Medium
     - Tests run in parallel with pytest-xdist, one build serves every
       worker, and the long runs have make targets of their own.
     - ``.ci/run``

Review of the scheduling and channel changes
--------------------------------------------

The fourth review worked the changes to the staging reservation, short
commands on the channel, read grouping in the die queues, the open-stripe wait
and overlapping recovery reads, from the plan and the requirements.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - With host-read slots reserved just before their first codeword, four
       dies pause their data outs at a slot boundary while the host-read
       class has no free slot. The slots are held by codewords in recovery,
       whose re-reads need array reads on those paused dies, so nothing
       moves.
     - Serious (deadlock)
     - A die whose data out waits for staging gives way to any other read
       queued on it, for every read class, and its unsent slots go back to
       its read queue as a new group.
     - ``test_stream_shifted_host_read_minimum`` (streaming reads of a block
       with shifted read levels and the host-read class at its minimum, at
       CI size). Host-read slots are reserved one slot at a time. A die whose
       data out waits for staging gives way to a queued recovery read at once
       and to a queued GC read after it has waited 127 cycles for its slot,
       whether or not its staging request has been taken, a cache-read chain
       included, and its unsent slots go back to the head of its host read
       queue. A queued host read does not take the die, because it waits for
       the same class of slot. The anf_dsched unit tests
       ``test_displacement``, ``test_displacement_chain``,
       ``test_give_way_gc``, ``test_give_way_gc_chain``,
       ``test_give_way_gc_taken``, ``test_give_way_gc_chain_taken``,
       ``test_slots_just_in_time`` and ``test_slot_boundary_wait`` cover the
       give-way and the reservation, and ``test_chain_gives_way_to_gc`` the
       relocation of a victim under a waiting chain at the top level.
   * - 31
     - A sweep queues 16 offset reads of one page at once. Compared with the
       tail group of its class queue, each read joins the first, so one array
       read at one setting serves all 16 rows, the histogram is flat and the
       soft strobes carry no soft information.
     - Serious (calibration never works)
     - The read setting is part of the group key, and recovery reads never
       join a group.
     - The anf_dsched unit test ``test_recovery_settings`` (20 settings of one
       codeword queued at once). At the top level ``test_read_level_sweep``,
       ``test_soft_reread`` and ``test_sweep_reads_own_setting`` check the
       setting of every read the die sees, with anf_recov queuing all the
       offset reads of a sweep at once. The anf_recov unit test
       ``test_sweep_overlap`` has every read of four sweeps in flight
       together.
   * - 32
     - A host read joins the issued group of a die after the group's data out
       has passed the read's slot, or for a plane that was never read, so it
       is never served or is served from another page.
     - Serious (hang or false recovery)
     - A host read joins an issued group only if its plane was read and the
       data out has not passed its slot. The join and the group's close are
       decided in one stage per die.
     - The anf_dsched unit tests ``test_join_last_slot`` (joins swept over the
       pops of the last slots, and reads of the other plane) and
       ``test_late_join``, ``test_join_last_slot_other_plane``, and at the
       top level ``test_join_around_last_slot`` (host reads landing before,
       during and after the last slot of a data out, on both planes).
   * - 33
     - Stopping every data out between codewords for any short command costs
       a frame per stop, so a 32-codeword transfer with two stops keeps 88.9%
       of its frames. Resuming off phase lets channels drift and pushes the
       last-beat-to-AXI path past 200 cycles.
     - Serious (throughput or latency)
     - Only a suspend stops a data out, at most once per transfer, and the
       transfer continues at its channel's frame phase. Other short commands
       go ahead of queued transfers but wait for the current one. The
       minimum of the resume window includes the short commands allowed
       between the codewords of a program data in.
     - The channel-busy windows and the 200-cycle figure of
       ``make stream-full``, ``test_read_wait_long`` (3,000 commands),
       ``test_suspend_reach``, ``test_read_command_reach`` and
       ``test_suspend_window_budget``
   * - 34
     - An open-stripe rebuild waits for member E. E's program fails, its
       XOR-out pass starts, and the rebuild reads the accumulator before the
       pass has reached its codeword position, so the rebuilt codeword fails
       its CRC. The stripe can also close during the wait and its
       accumulator be reused.
     - Serious (readable data reported lost)
     - The rebuild copies the accumulator value with the set of members it
       covers at a moment when none of them is in data in, programming or an
       XOR-out pass, and then reads exactly those members. The entry is held
       until the copy is taken.
     - ``test_rebuild_open_member_fails`` (the waited-for member fails its
       program during the wait) and ``test_rebuild_open_stripe_closes`` (the
       stripe closes during the wait), with the anf_enc unit case
       ``held_entry`` and the anf_recov rebuild cases ``failures`` and
       ``open_stripes``. ``test_rebuild_open_peer_programming`` covers a wait
       that ends with a passing program.

The rules of rows 31 and 32 hold in anf_dsched, because host and GC reads
carry the default setting, a recovery read always opens a group of its own,
and the pool decides a join and the pop that closes its group in one stage.
The suspend stop of row 33 is built. Row 30 is built for recovery and GC
reads, and a queued host read does not take a waiting die. The full-size
``make stream-full`` windows of row 33 were not run. Row 34 is built.

Status of the covering tests
----------------------------

The table below gives the state of every covering test named above in the
last run of the test suite (``pytest dv``, which ``make test`` runs). A failing top-level test stays in the suite
as a known issue, with its reason in its test file.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - State
   * - ``test_rw_order_same_lpn``, ``test_rw_order_fetch_error``,
       ``test_clean_read_latency``, ``test_program_fail_mid_stripe``
     - Written, pass
   * - anf_dsched unit tests ``test_age_rule``, ``test_parity_placeholder``,
       ``test_rush_data_in``, ``test_startup_resets``,
       ``test_suspend_program``, ``test_timeout_while_suspended``
     - Written, pass
   * - ``test_stripe_order_two_streams``, ``test_stripe_frozen_bad_row``,
       ``test_read_stream_throughput``, ``test_multiplane_read``,
       ``test_data_out_backpressure``, ``test_recovery_contexts_busy``
     - Written, pass
   * - ``test_gc_victim_pending_commits``, ``test_gc_even_members``,
       ``test_gc_epoch_cam_wait``, ``test_gc_undecodable_victim``,
       ``test_rebuild_peer_level2``, ``test_displacement``,
       ``test_die_timeout``, ``test_die_timeout_program``
     - Written, pass
   * - ``test_read_flood_write_progress``, ``test_reset_mid_erase``,
       ``test_read_wait``, ``test_join_around_last_slot``,
       ``test_suspend_reach``, ``test_suspend_window_budget``
     - Written, pass
   * - ``test_xor_out_refetch_fail``, ``test_no_parity_rebuild``,
       ``test_rebuild_refetch_no_parity``, ``test_gc_erase_guard_stale_slot``
     - Written, pass

The rules of rows 17, 20 and 21 are part of the interface specification, so
the reference model and the tests can be written before the units. Row 19 is
built in anf_dsched, and its top-level test passes. The timing run of
row 11 is the per-unit synthesis of anf_bf, which meets 1,667 ps.
