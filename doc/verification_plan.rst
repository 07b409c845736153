Verification plan
=================

Arezzo-NFC is verified in simulation against one Python transaction-level
reference model, written from the interface specification without reference
to the RTL. Where the model and the RTL disagree, the interface
specification decides which one is fixed. Expected values always come from
the model or from an independent implementation (zlib for the CRC, a NumPy
encoder and decoders for the LDPC code), never from the design.

Testbench structure
-------------------

The top-level testbench runs cocotb 2.1 on Verilator 5.052 with assertions
enabled. It is made of the following parts.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Function
   * - ``anf_tb`` (SystemVerilog)
     - Instantiates ``anf_top_ci`` and one ``anf_tb_phy`` per channel, and
       brings the command, AXI and APB ports out to cocotb.
   * - ``anf_tb_phy`` (SystemVerilog)
     - Does all per-cycle PHY work of one channel: decodes command, address
       and data words, checks the ONFI gaps against the timing registers,
       keeps the page registers of each die, drives ready/busy, and returns
       data-out words after a fixed latency. It closes every operation into
       one record (commands, addresses, data in, data-out count, cycle span
       and a flag for each rule broken) for Python, and takes whole pages
       from Python into a page register.
   * - Die model (Python)
     - Stores raw pages per die, block and page, checks TLC program order and
       erase-before-program, and takes its array times from a profile. The
       realistic profile keeps the full-size ratio of array read time to page
       transfer and is used by the target runs, and shorter profiles speed up
       the functional tests. It injects raw bit
       errors at a set rate and shifts the threshold levels of each block, so
       that a read at the default offset sees more errors than one at the
       calibrated offset. Program failure, erase failure and stuck busy are
       injected per die and operation.
   * - Reference model (Python)
     - Predicts the response status and read data of every command from the
       commands, the injected errors and the register settings. Where the
       interface specification leaves an order free, the model keeps the set
       of allowed outcomes and the scoreboard accepts any member.
   * - Map DRAM and data buffer
     - Two ``anf_tb_axi_mem`` AXI4 subordinates inside ``anf_tb``, whose
       bytes live in C and are read and written directly from Python. They
       pause any channel for backpressure and return SLVERR on chosen address
       ranges for a chosen number of beats.
   * - Register driver
     - ``ApbMaster`` from cocotbext-apb. Register offsets and fields are read
       from ``sw/anf_regs.h`` at start-up.
   * - Front end
     - Drives the command port with random valid gaps and the response port
       with random ready gaps, and keeps the 4 KiB of every write in the data
       buffer until its response.
   * - Invariant scoreboards
     - Three checkers, listed below, run in every top-level test.
   * - Watchdog
     - Fails the test when no command responds and no PHY, AXI or APB
       transfer happens for a set number of cycles, or when any command has
       been outstanding for longer than its bound.

The testbench writes its own inputs to ``dv/tests/cases/`` and keeps files
taken from elsewhere in ``dv/tests/fixtures/``. The Python models of the code
(CRC and tag, randomizer, LDPC encoder, bit-exact decoders) are placed in
``dv/models/``, and the testbench environment (die model, reference model,
AXI memories, front end, register access) in ``dv/env/``.

Invariant scoreboards
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Invariant
     - How it is checked
   * - Latest write or trim
     - Every read response with status OK is compared with the model's set of
       allowed contents for its LPN. After a TRIM the allowed content is 4 KiB
       of zeros.
   * - One owner per page, counts equal population
     - The die model records every programmed slot with its tag. At the end of
       a test, and at quiet points, firmware runs the map clean walk, and the
       checker reads the map from DRAM, finds no PPA mapped twice and no mapped
       PPA that is erased, and compares the valid-count table window with the
       population of each superblock.
   * - No failing byte on AXI
     - Every AXI write of read data is compared with the model. An injected
       staging fault must produce no AXI write for the affected codeword and a
       DATA_INTEGRITY response.

Cover points
~~~~~~~~~~~~

Cover points are SystemVerilog ``cover property`` statements in
``dv/tb/anf_tb_cover.sv``. The file is bound into ``anf_top`` in the coverage
build of the top-level testbench and reads the design through hierarchical
references, so the RTL carries no cover points. Verilator collects them with
``--coverage-user``. Each test below names the cover points it is written to
hit. ``make coverage`` adds up the hits of every cover point over the whole
suite and fails when a cover point of this plan is missing or has no hit,
unless ``dv/coverage/exclusions.tsv`` waives it with a reason. A waiver holds
only when every test that names the point has run. A point left unhit because
one of its tests did not run fails even when it is waived, and the report
names the test.

Note that the hierarchical references follow the instance and signal names of
the RTL. When you rename or move a signal that a cover point reads, update
``anf_tb_cover.sv`` in the same change, or the coverage build fails.

Code coverage
~~~~~~~~~~~~~

``make coverage`` builds every testbench with Verilator's ``--coverage-line``
and runs the suite once. ``scripts/coverage.py`` merges the data of all
simulations with ``verilator_coverage`` and reports, per unit and overall,
over the files of ``rtl/anf_top.f`` and ``rtl/anf_top_ci.f`` only:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - Counted
   * - Line coverage
     - Source lines of every statement block and case item (Verilator
       ``v_line`` points), a line being hit when any instance of it runs
   * - Branch coverage
     - Both arms of every ``if`` and every conditional operator (Verilator
       ``v_branch`` points), merged over instances

The coverage build leaves out the generated tables of ``anf_ldpc_pkg`` and
the testbench modules other than ``anf_tb_cover`` (``dv/coverage/anf_cover.vlt``),
splits the generated C++ into small functions and compiles it at ``-O1``. CI
runs ``make coverage`` in place of ``make test``, so every test runs once, with
coverage. Tests marked ``long`` are not part of the run.

The target is at least 90% of lines and of branches. Code that is not shipped
logic is excluded: generated tables, testbench files, and the
``ifndef SYNTHESIS`` regions of ``rtl/`` that hold assertions and the shadow
state they read. Shipped code that cannot be reached at the ports of its unit
is excluded too, line by line. Such a row names the line by a piece of its
source text, so it follows the line when the file changes. Every exclusion and
every waived cover point is listed with its reason in
``dv/coverage/exclusions.tsv``.

The script fails in these cases, because each means that the figures cannot
be trusted:

- A file that ``anf_cover.vlt`` leaves out of the build has no row in
  ``exclusions.tsv``.
- An exclusion has no reason, or its source text is on no line or on
  several, or it covers no coverage point.
- A line excluded as unreachable was hit.
- A shipped file with code has no coverage point, so no simulation built it.

The report is written to ``build/coverage/report``:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Content
   * - ``report.txt``
     - Lines and branches per unit and overall, and the hit count of every
       cover point of this plan
   * - ``missed.txt``
     - Every line and branch of ``rtl/`` with no hit
   * - ``cover_tests.txt``
     - The tests that hit each cover point
   * - ``annotated/``
     - Sources annotated by ``verilator_coverage``

A missing or unparsable coverage file fails the target. ``COVERAGE_ENFORCE=0``
prints a line or branch figure below the target without failing, and an
unhit cover point still fails.

Top-level tests
---------------

The CI configuration (two channels of four dies, ``ANF_CFG_CI``) runs every
test below on fixed seeds. The release run adds the full-size configuration
and a pair of instances for the tests marked ``release``.

Commands, ordering and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Test
     - Stimulus and check
     - Cover points
   * - ``test_reset_values``
     - Reads every register after reset and compares with the header. Issues
       an APB access and a command in the first cycle after reset ends and in
       the first cycle after ready rises.
     - ``cov_apb_first_cycle``
   * - ``test_rw_basic``
     - Writes and reads back random LPNs.
     - ``cov_read_hit``
   * - ``test_unmapped_read``
     - Reads of LPNs never written and of trimmed LPNs return zeros.
     - ``cov_read_unmapped``
   * - ``test_invalid_command``
     - LPN at and above the capacity register, unknown opcodes.
     - ``cov_status_invalid``
   * - ``test_rw_order_same_lpn``
     - W1, R, W2 to one LPN with W2's program forced to finish first.
     - ``cov_cam_commit_wait``
   * - ``test_rw_order_fetch_error``
     - The same, with W2's data fetch answered with SLVERR.
     - ``cov_fetch_error``
   * - ``test_trim_after_write``
     - Trims that meet writes and reads of one LPN in every arrival order.
     - ``cov_cam_trim_hit``
   * - ``test_flush_inflight``
     - FLUSH with writes in flight and with partly filled die wordlines.
     - ``cov_flush_pad``
   * - ``test_flush_opens_superblock``
     - One WRITE and a FLUSH in the next command cycles on an idle block, so
       the host stream opens a superblock for the write, with
       ``FILL_TIMEOUT`` at 0xFFFFFF. Both must respond within 37,596 cycles
       of the FLUSH: one die wordline program (96 codewords of data in, the
       commands of six pages, the plane and level busy times and the program
       time) and 4,000 cycles for the status read, data fetch, map update and
       response.
     - ``cov_flush_pad``
   * - ``test_flush_opens_stripe``
     - Superblocks of dies 0 and 1, so every stripe has one data die, and 25
       WRITEs and a FLUSH back to back, with ``FILL_TIMEOUT`` at 0xFFFFFF.
       The 25th write opens stripe 1 on die 0, which programs the parity of
       stripe 0 first. Every command must respond within 108,788 cycles of
       the FLUSH: three die wordline programs in turn, each with 2,000 cycles
       for its status read and the release of the next job, and 2,000 cycles
       for the response.
     - ``cov_flush_pad``
   * - ``test_random_mix``
     - Random reads, writes, trims and flushes over a small LPN range, with
       backpressure on every port.
     - ``cov_cam_full``, ``cov_slots_full``
   * - ``test_slots_full``
     - A write waits for its program at the fill timeout, and 1,031 trims of
       its LPN queue behind it in the hazard CAM. The block takes the write
       and 1,023 trims, one per command slot and CAM entry, and refuses the
       rest at the request port for 1,000 cycles. Every command returns OK
       once the write is programmed, and the LPN reads zeros.
     - ``cov_cam_full``, ``cov_slots_full``
   * - ``test_reset_mid_traffic``
     - Reset with level-3 decodes and MSHRs outstanding, then the same traffic
       again after firmware restores the tables.
     - ``cov_reset_busy``
   * - ``test_reset_mid_erase``
     - Reset in mid-erase, then a read in the first cycle after ready rises.
     - ``cov_die_reset_init``

Map
~~~

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Test
     - Stimulus and check
     - Cover points
   * - ``test_map_miss_merge``
     - Many requests to one map line and to lines of one set with the DRAM
       read slowed.
     - ``cov_mshr_merge``, ``cov_mshr_full``
   * - ``test_map_writeback_hit``
     - A dirty line evicted by clean fills of its set while map writes are
       held, then a read of its LPN. The read must take the buffered copy
       with no DRAM read of the line, and the line must reach DRAM once
       writes resume.
     - ``cov_wb_hit``
   * - ``test_map_writeback_eviction``
     - Writes to more lines than the map cache holds, then a clean walk, and
       every DRAM entry compared with the slot on the media.
     - ``cov_clean_walk``
   * - ``test_map_bus_error``
     - SLVERR on a map read and on a write-back.
     - ``cov_map_fatal``
   * - ``test_map_ownership``
     - Overwrites of a small LPN range, then a clean walk and the ownership
       and valid-count checks against DRAM.
     - ``cov_clean_walk``

Allocation, programs and scheduling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Test
     - Stimulus and check
     - Cover points
   * - ``test_stripe_order_two_streams``
     - Sequential writes over at least three stripes with the host and GC
       streams active.
     - ``cov_parity_placeholder``
   * - ``test_stripe_frozen_bad_row``
     - A die timeout in a superblock that holds data, then reads, rebuilds and
       GC of that superblock, then its erase and reuse. The CI run ends with a
       read-back of stripe 1, and ``test_stripe_frozen_bad_row_long``
       (``make long``) reads back stripes 0 and 1.
     - ``cov_pending_bad``
   * - ``test_fill_timeout_pad``
     - Single writes that leave die wordlines partly filled.
     - ``cov_fill_timeout``
   * - ``test_free_count_after_restore``
     - Firmware restores half the superblocks as CLOSED, one as RETIRED and
       frees one again, with intake disabled. ``STATUS.FREE_COUNT`` is read
       after every state write and must equal the FREE entries of
       ``SB_STATE`` while the free pool is rebuilt, and GC must select no
       victim while the count is above ``GC_START``.
     - None
   * - ``test_gc_epoch_cam_wait``
     - ``HOST_STALL`` set to the free count, so host writes wait for a
       superblock while the free pool still holds some, until GC erases a
       victim.
     - ``cov_host_stall``
   * - ``test_program_fail_mid_stripe``
     - Program failure of a data member in mid-stripe, then reads and rebuilds
       of the stripes before, at and after the failure.
     - ``cov_xor_out``
   * - ``test_xor_out_refetch_fail``
     - Program failure with SLVERR on one refetch of the XOR-out pass.
     - ``cov_stripe_no_parity``
   * - ``test_no_parity_rebuild``, ``test_rebuild_refetch_no_parity``
     - A stripe left without parity by a failed XOR-out refetch. Its record
       shows ``no_parity``, and a host read through it that fails every
       earlier step returns UNCORRECTABLE without a peer read on the PHY.
     - ``cov_stripe_no_parity``
   * - ``test_superblock_below_minimum``
     - Every superblock has two good dies, and the data member of wordline 0
       fails its program. The grown defect names the die at wordline 0, the
       die gets no further program in that superblock, the superblock is
       CLOSED, and every write returns OK and reads back.
     - None
   * - ``test_rebuild_grown_full_no_parity``
     - A program failure that finds the grown-defect table full.
       ``INT_STATUS.GROWN_FULL`` is set, the sealed stripe keeps its
       no-parity mark after it closes, and a rebuild through it fails without
       a peer read.
     - None
   * - ``test_program_fail_queued_jobs``
     - A data member fails its wordline-0 program while its wordline-1 job
       waits in its die queue. No program of that block reaches the die after
       the failure, every write reads back, and a rebuild through the stripe
       returns the data. ``test_failed_die_queued_jobs`` (``make long``)
       writes three wordlines and also checks the parity of every stripe that
       kept the die.
     - ``cov_xor_out``
   * - ``test_late_failure_parity``
     - Superblock 0 on dies 0, 1 and 2 and 48 writes. Die 1 fails its
       wordline-0 program about 30,000 cycles after die 2 has passed. All 96
       parity codewords of stripe 0 on die 0 must equal die 2's information,
       and a codeword of die 2 at position 0 that fails every decode must be
       rebuilt from the parity die alone, with die 1 never read.
     - ``cov_xor_out``
   * - ``test_late_timeout_parity``
     - The same with die 1 stuck busy in the program and ``TIMEOUT_PROG``
       set 30,000 cycles above the program time.
     - ``cov_die_timeout``
   * - ``test_next_stripe_excludes_failed_die``
     - Superblock 0 on dies 0, 1 and 2 and 48 writes. Die 1 fails its
       wordline-0 program and die 2 passes 10,000 cycles later. The grown
       defect must give wordline 0 as the first XORed out and wordline 1 as
       the first without die 1, and die 1 gets no further program. The
       parity of stripe 0 must be die 2's information and that of stripe 1
       on die 2 must be die 0's, where the 24 slots of die 1 are written
       again. A rewritten codeword that fails every decode must be rebuilt
       from die 2.
     - ``cov_xor_out``
   * - ``test_die_timeout``
     - A die that stays busy during a read, a program and a suspended erase.
     - ``cov_die_timeout``
   * - ``test_reset_timeout_repeats``
     - ``TIMEOUT_READ`` 6,000 and ``TIMEOUT_RESET`` 4,000. A host read of die
       1 stays busy, and every FFh to die 1 keeps ready/busy low until
       10,000 cycles after the first. The first FFh must follow the read's
       30h by 6,000 to 6,500 cycles and each further FFh the one before by
       4,000 to 4,500 cycles, so exactly three FFh are sent, with one
       die-timeout event each. No other operation may reach die 1 before
       ready/busy rises, no FFh follows, die 1 is set in the pending row, and
       the read must return OK with its data no later than 15,000 cycles
       after the die becomes ready.
     - ``cov_die_timeout``
   * - ``test_reset_timeout_read_bounded``
     - The same, with every FFh keeping ready/busy low until the test ends
       the hold after the fourth FFh. The read must return OK within 21,000
       cycles of its 30h while die 1 is out of service: both timeouts, 500
       cycles of latency for each, and 10,000 cycles for the recovery ladder,
       whose reads of die 1 fail at once and whose rebuild of the open stripe
       has no peer. The FFh and the events follow the same rules as above,
       the FFh after the hold completes, and a second read of the LPN then
       returns OK from die 1.
     - ``cov_die_timeout``
   * - ``test_multiplane_cache_read``
     - Reads of both planes of one page and reads walking one plane.
     - ``cov_multi_plane``, ``cov_cache_read``
   * - ``test_erase_suspend_budget``
     - Reads during an erase until its suspend budget is spent.
     - ``cov_budget_spent``
   * - ``test_read_flood_write_progress``
     - A steady read stream on one die while writes and GC need that die.
       Every write must respond within the age limit plus one program time.
     - ``cov_age_promote``
   * - ``test_suspend_reach``
     - Three dies of channel 0 keep host reads outstanding while die 2
       programs, and reads for die 2 arrive once the resume window has
       passed. The suspend opcode must reach ``phy_tx`` within
       ``288 + T_RHW + 32`` cycles (380 at the reset timing values) of the
       read entering its die queue, the bound of the interface
       specification's channel order. A data out of another die may stop
       for the suspend only between codewords, at most once per slot, and
       must continue with a column change at the codeword where it stopped.
     - None
   * - ``test_read_command_reach``
     - Three dies of channel 0 keep host reads outstanding, and reads arrive
       for the idle fourth die. Each page read command must reach
       ``phy_tx`` within 9,800 cycles of the read entering its die queue: 40
       cycles for the block's own stages, the longest data out in progress
       (both planes of a page, each with its command and ``T_CCS``, 32
       codewords and ``T_RHW``) and one status read.
     - None
   * - ``test_suspend_window_budget``
     - Reads for a programming die every 300 cycles while the other dies of
       its channel keep data outs queued, with ``SUSPEND_BUDGET`` 3. The
       program is suspended exactly three times, never in data in, each
       suspend at least ``RESUME_WINDOW`` after the last resume, each
       suspension serves reads, and no page read reaches the die after the
       budget is spent until the program ends.
     - ``cov_budget_spent``
   * - ``test_join_around_last_slot``
     - A read group of slots 0 to 2 of one page, and one more host read that
       lands while the group's array read runs, or before, during or after
       the data out of slot 2: for slot 0
       (passed), slot 2, slot 3 and slot 2 of the other plane. Both page
       registers hold another page before each trial, so a read that joins
       without its plane being read returns the wrong data. Every read
       returns its own data. The CI run lands the read after codewords 0, 8,
       11 and 12 with no added delay, and ``test_join_around_last_slot_long``
       (``make long``) adds codeword 6 and a delay of 150 cycles.
     - ``cov_multi_plane``
   * - ``test_free_count_after_restore``,
       ``test_free_count_after_restore_narrow``
     - Six superblocks restored CLOSED, out of order and side by side, while
       intake is disabled, on every die and with every superblock narrowed
       by its bad-die row to one die per channel. ``STATUS.FREE_COUNT``
       equals the FREE entries of ``SB_STATE`` after reset, after the
       restore, after intake is enabled and after each stripe of writes.
     - None
   * - ``test_share_other_dies_during_sweep``
     - Four host-read staging slots in all, so channel 0 holds a share of
       two. Codeword 0 of a slot of die 2 fails every decode and each array
       read of die 2 is slowed to 10,000 cycles, so its sweep of 8 steps,
       soft re-read and rebuild outlast the run. Once the codeword is in
       recovery, dies 4 and 6 read a page group each, and every one of their
       reads must return within 71,851 cycles: both groups, the 12 recovery
       reads and the 3 rebuild peer reads of channel 0 with the page that
       each peer read makes a die read again, nothing overlapped, and 1,000
       cycles for the last AXI write and response. The failed slot must not
       count against the share once its last codeword went to recovery.
     - None
   * - ``test_give_way_reread_one_page``
     - One host-read staging slot in all. Die 2 reads both planes of one page
       (eight slots, no cache read), and codeword 0 of its first slot fails
       until the rebuild, so that slot keeps the staging slot while the
       sweep of 4 steps reads die 2. The waiting data out must give way at
       once, so the first sweep command reaches ``phy_tx`` within 6,747
       cycles of the failed codeword's last word (200 cycles for the level-1
       result, a level-2 decode of 20 iterations, 40 cycles of the block's
       own stages and the rest of one running slot). Each host data out after
       a recovery read of die 2 must follow a plain array read of its page
       and plane in the die model's log, the page is read again only after a
       read that the group gave way to, and all eight reads return their
       data.
     - None
   * - ``test_chain_gives_way_to_recovery``
     - One host-read staging slot, one recovery slot and no shared slots,
       with level 2 and a sweep of 4 steps enabled. Codeword 0 of a slot of
       die 2 fails every decode and each array read of die 2 is slowed to
       15,200 cycles. Once its sweep has started, its slot holds the
       recovery slot, and die 1 on the other channel reads a cache-read
       chain over three pages. Codeword 0 of the middle page fails level 2,
       so its slot stays in the host-read class and the chain waits for
       staging. The chain must give way to the sweep on die 1 and read a
       page of the chain from the array again for a data out. The read of
       die 2 must return after the last chain read, both failed reads
       return UNCORRECTABLE and the other 23 reads return their data.
     - None
   * - ``test_recovery_slots_leave_host_class``
     - Two host-read staging slots, eight recovery slots and no shared
       slots. Codeword 0 of a slot of die 2 and of a slot of die 3 fails
       every decode, with level 2, a sweep of 8 steps and the soft re-read
       enabled, and each array read of both dies is slowed to 10,000
       cycles. Once both sweeps have started, dies 4 and 6 read a page group
       each. Every one of their reads must return within 56,935 cycles of
       queuing while both failed reads are still in recovery: both groups
       and the 11 recovery reads of channel 0, nothing overlapped, and 1,000
       cycles for the last AXI write and response. Both failed reads return
       UNCORRECTABLE.
     - None
   * - ``test_recovery_slots_wait_for_room``
     - Two host-read staging slots, one recovery slot and no shared slots.
       Codewords 0 and 1 of a slot of die 3 fail every decode, and once its
       sweep has started, codeword 0 of a slot of die 5 and of die 7 fails
       too, with the array reads of dies 5 and 7 slowed to 10,000 cycles.
       Dies 4 and 6 then read a page group each. No codeword of theirs may
       leave the die before the read of die 3 returns, and every one of
       their reads must return within 35,088 cycles after it: both groups
       through one host-read slot, 200 cycles per slot for the AXI write of
       the slot before, and 1,000 cycles for the last response. Every read
       returns without the cycle watchdog, the failed ones UNCORRECTABLE.
     - None

Data path errors
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Test
     - Stimulus and check
     - Cover points
   * - ``test_fetch_bus_error``
     - SLVERR on write data fetches.
     - ``cov_fetch_error``
   * - ``test_return_bus_error``
     - SLVERR on read data writes.
     - ``cov_return_error``
   * - ``test_exit_crc_error``
     - Bit 0 of the first row that a decoder writes to the staging SRAM is
       flipped in the next cycle (``dv/tb/anf_tb_inject.sv``, armed by
       ``+anf_flip_staging``). The read must return DATA_INTEGRITY with no
       AXI write of the failing 1 KiB and one exit CRC event, and the next
       read of the LPN must return its data.
     - ``cov_exit_crc``

Recovery
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Test
     - Stimulus and check
     - Cover points
   * - ``test_level2_directed``
     - Codewords with chosen errors that the level-1 model fails on and the
       level-2 model corrects, then the same with level 2 disabled.
     - ``cov_recov_step_level2``
   * - ``test_recovery_contexts_busy``
     - More level-1 failures in flight than recovery contexts, so fresh reads
       start the ladder. Every read returns its data or the declared status.
     - ``cov_fresh_read``
   * - ``test_level2_uncorrectable``
     - Errors beyond level 2 with only level 2 enabled: UNCORRECTABLE, the
       event, the error log entry and the interrupt.
     - ``cov_uncorrectable``
   * - ``test_reset_mid_level2``
     - Reset a third of the way into a level-2 decode, then a read in the first
       cycle after reset.
     - ``cov_reset_recov``
   * - ``test_read_level_sweep``, ``test_soft_reread``,
       ``test_rebuild_closed_stripe``
     - Codewords that need each later step of the ladder in turn: a shifted
       page that the sweep recovers, a page at the level-3 point of the
       threshold-voltage channel, and a failed die that only the stripe
       rebuild recovers.
     - ``cov_recov_step``, ``cov_recov_step_sweep``,
       ``cov_recov_step_soft``, ``cov_recov_step_rebuild``
   * - ``test_out_of_steps``
     - A codeword that fails every step, the rebuild included:
       UNCORRECTABLE without its 1 KiB, the event, the log entry and irq.
     - ``cov_uncorrectable``
   * - ``test_rebuild_peer_level2``
     - A failed die with every recovery context in rebuild and peers that fail
       level 1.
     - ``cov_peer_level2``
   * - ``test_rebuild_peer_programming``
     - The parity peer of a rebuild is programming the next wordline, so the
       program is suspended for the peer read.
     - ``cov_rebuild_suspend``
   * - ``test_rebuild_open_stripe``, ``test_rebuild_open_no_peer``
     - A failed die in an open stripe, rebuilt from the stream accumulator and
       the members that hold data, with and without another member.
     - ``cov_rebuild_open``
   * - ``test_rebuild_open_peer_programming``,
       ``test_rebuild_open_parity_programming``
     - An open-stripe rebuild whose peer is still programming the wordline,
       and one whose parity is encoded but not yet programmed.
     - ``cov_rebuild_open_wait``
   * - ``test_rebuild_peer_timeout``
     - A rebuild peer held busy past the read timeout: UNCORRECTABLE, and the
       context is free for the next read.
     - ``cov_peer_timeout``
   * - ``test_rebuild_peer_level2_timeout``
     - A rebuild peer that fails level 1 and whose level-2 re-read times
       out: UNCORRECTABLE, then the slot rebuilds once the die answers.
     - ``cov_peer_level2``
   * - ``test_rebuild_open_parity_data_in``, ``test_rebuild_just_closed``
     - A read of the failed die while the parity program is still in its
       data in (open-stripe path), and one after the parity program has
       passed (closed-stripe path with the newest stripe record).
     - ``cov_recov_step_rebuild``
   * - ``test_rebuild_wait_limit``
     - An open-stripe rebuild whose peer program is held past
       ``REBUILD_WAIT``: UNCORRECTABLE within the bound, and the context serves
       the next failure.
     - ``cov_rebuild_open_wait``
   * - ``test_rebuild_open_member_fails``, ``test_rebuild_open_stripe_closes``
     - An open-stripe rebuild whose waited-for member fails its program
       during the wait, and one whose stripe closes during the wait. Both
       rebuild correctly.
     - ``cov_rebuild_open``
   * - ``test_soft_reread_page``
     - A shifted page at 1% raw bit error rate where levels 1 and 2 fail
       after the sweep, 8 codewords in the CI run and 24 in
       ``test_soft_reread_page_long`` (``make long``): level 3 recovers at
       least 95%, checked against the floating-point model with the same LLR
       table.
     - ``cov_recov_step_soft``
   * - ``test_xor_out_refetch_fail``, ``test_parity_die_fail_open_stripe``
     - A data fetch error during an XOR-out pass (bus error counted, error
       log entry, refresh flag), and a parity die that fails inside an open
       stripe (dropped parity job, grown defect, refresh flag). The CI run
       writes two wordlines before the read-back, and
       ``test_parity_die_fail_open_stripe_long`` (``make long``) writes three.
     - ``cov_xor_out``
   * - ``test_displacement``
     - Every host-read slot held by a codeword in recovery while the dies hold
       host pages in their page registers.
     - ``cov_host_displaced``
   * - ``test_stream_shifted_host_read_minimum``
     - Every LPN of a stripe wordline read at once, with one level shifted on
       two data dies (never two members of one stripe position) and
       ``STAGE_MIN.HOST_READ`` at 1 with no shared slots. Every read returns
       its data and the sweep runs. The CI run reads 4 of the 16 LPNs on
       shifted pages, and ``test_stream_shifted_host_read_minimum_long``
       (``make long``) reads all of them.
     - ``cov_host_displaced``
   * - ``test_sweep_reads_own_setting``, ``test_soft_reads_own_setting``
     - A slot whose codewords need the sweep, and one with a codeword that
       needs level 3. The array reads of the page, counted by the offset that
       the die's last set features gave, equal the reads that the steps need,
       one array read each.
     - ``cov_recov_step`` (sweep, soft)
   * - ``test_sweep_overlap_own_setting``
     - Several LPNs of shifted lower pages of one die that need the sweep,
       read together with host reads of the unshifted pages of that die.
       The array reads of each shifted page by offset equal the sweeps'
       reads, one array read each, and every read of an unshifted page finds
       every level of the die at its default.
     - ``cov_recov_step`` (sweep)
   * - ``test_sweep_during_program_suspend``
     - The same sweep and plain reads on a restored page of a die whose
       program is busy, with a short ``RESUME_WINDOW``. Every page read of
       the die lies inside a suspension, the offset reads are counted as
       above, and every read returns its data.
     - ``cov_recov_step`` (sweep)
   * - ``test_recovery_reads_first_in_order``
     - Codeword 0 of a slot of die 2 fails every decode, with level 2, a
       sweep of 6 steps and the soft re-read enabled, and two host page
       groups of die 2 are queued with it. The die model's log of the page
       must show the host read, the sweep steps 0 to 5 in order, the re-read
       at the step that the filtered histogram of those reads gives, and the
       lower and upper strobes around it. No host page read of die 2 starts
       between the first and the last sweep read on ``phy_tx``, and each page
       read of idle die 4 reaches ``phy_tx`` within
       3,995 cycles of its arrival (40 cycles, one slot with ``T_RHW`` and
       one short sequence of each other die of the channel). The read
       returns UNCORRECTABLE with one event.
     - ``cov_recov_step`` (sweep, soft)
   * - ``test_sweep_read_timeout``
     - The same failing codeword with a sweep of 6 steps, and the sweep read
       at step 2 held busy past ``TIMEOUT_READ``. The die is reset and set in
       the superblock's pending row, the die-timeout event counts once, steps
       3 to 5 are still read, and the soft re-read follows at calibrated step
       0 with its own hard read, so the page is read at steps 0, 0 and 1.
       Every array read finds the die at the offset of its step, and the read
       returns UNCORRECTABLE.
     - ``cov_die_timeout``

Garbage collection
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Test
     - Stimulus and check
     - Cover points
   * - ``test_gc_basic``
     - Overwrites until GC runs, with wear-bias weights of zero and nonzero.
       The CI run restores two written wordlines in each of the three
       superblocks, and ``test_gc_basic_long`` (``make long``) restores three.
     - ``cov_gc_erase``
   * - ``test_gc_cas_loses``
     - Host writes to the LPNs of a victim while their moves are in flight.
     - ``cov_cas_lost``
   * - ``test_gc_victim_pending_commits``
     - Victim selection while commits of a superblock wait on map misses.
       Its commits wait on held map reads, so no valid-count update reaches
       GC during the selection, and ``cov_pending_commits`` is reached by the
       next test.
     - None
   * - ``test_gc_epoch_cam_wait``
     - Reads behind writes of one LPN while GC runs at the host-stall
       watermark.
     - ``cov_epoch_wait``
   * - ``test_gc_even_members``
     - GC of a superblock with an even number of data members.
     - ``cov_parity_skip``
   * - ``test_gc_undecodable_victim``
     - A victim with a live slot that fails every recovery step, then trims of
       its live LPNs, whose valid-count updates arrive while GC selects.
     - ``cov_victim_parked``, ``cov_pending_commits``
   * - ``test_gc_crc_only_codeword``
     - A live slot of the victim holds a codeword that decodes cleanly and
       fails only its CRC. The stripe rebuild recovers it, GC moves the slot
       with its data and erases the victim, and no victim is parked.
     - ``cov_gc_erase``
   * - ``test_gc_rebuild_fails``
     - The same codeword with its parity peer damaged past level 2. The
       victim is parked and the uncorrectable event counter rises by one for
       the failed GC slot.
     - ``cov_victim_parked``
   * - ``test_gc_erase_guard_stale_slot``
     - Reads of unmapped LPNs with the response port stalled in 224 of 256
       cycles while GC guards and erases a victim whose slots are all stale,
       so lookup results wait between the map and the command queue when GC
       advances the epoch, and the guard must count them. Every read returns
       zeros, and the victim is erased. A lookup of a victim slot is not
       needed to reach the point, and reads of live slots slowed the moves
       so much that the test ran past 300,000 cycles without an erase.
     - ``cov_guard_stale``
   * - ``test_gc_refresh``
     - Read-disturb count, a level-1 decode with many corrected bits and an
       escalated read each flag their superblock, which GC takes first.
     - ``cov_refresh``
   * - ``test_refresh_errors_zero``
     - ``REFRESH_ERRORS`` at 0. A level-1 decode with corrected bits flags
       nothing, while the read-count and escalation triggers still flag.
     - None
   * - ``test_refresh_flag_dropped_at_erase``
     - An erased victim that firmware makes a candidate again through
       ``SB_STATE`` has a clear refresh flag after its erase. A flag still
       queued at the erase is reached only by the GC unit test
       ``queued_flags_dropped_at_erase``.
     - None
   * - ``test_gc_erase_fail``
     - Erase status fails on one die of a victim: the die is bad in the new
       frozen row, and a superblock left with one good die is RETIRED.
     - ``cov_erase_fail``
   * - ``test_gc_steady_writes``
     - Steady host writes with GC through a turn of the free pool, the free
       count above zero and host takes above ``HOST_STALL``.
     - ``cov_host_stall``
   * - ``test_gc_pool_turn``
     - A pool of four superblocks, three restored closed with only stale
       slots, and ``GC_START`` 2 with ``GC_STOP`` 4. GC erases all three, so
       its erase count reaches ``GC_START``, and the whole pool is free
       again. The turn of ``test_gc_steady_writes`` erases only two victims.
     - ``cov_gc_turn``
   * - ``test_gc_random_mix``
     - Reads, writes, trims and flushes with GC active, with valid counts,
       read data and erases checked after every phase. GC erases both
       restored superblocks in the two phases of the CI run, which issue 40
       commands each over superblocks restored with 2 written wordlines.
       ``test_gc_random_mix_long`` (``make long``) runs three phases of 80
       commands over 4 written wordlines, and in the third GC also erases a
       host superblock.
     - ``cov_gc_mix``
   * - ``test_gc_restored_written``
     - Superblocks restored with only some wordlines written: GC reads none
       beyond ``WRITTEN``.
     - ``cov_gc_written``
   * - ``test_gc_read_timeout``
     - A GC read that runs into the read timeout: recovery, the die in the
       pending row, and the die bad after the erase.
     - ``cov_gc_read_timeout``
   * - ``test_gc_pad_after_program_fail``
     - A restored victim on dies 0 and 1 with 4 live slots in two wordlines,
       the GC stream on dies 2, 3 and 4, and ``FILL_TIMEOUT`` at 0xFFFFFF.
       GC moves the slots into one padded die wordline of die 3, whose
       program fails. The victim must be FREE within 50,982 cycles of the
       failed program's ready/busy rising: the XOR-out pass of 96 codewords
       at 36 cycles each, one die wordline program, the erase of both planes
       and 6,000 cycles for the map updates, the epoch advance and the erase
       guard. The live LPNs then read back.
     - None

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Test
     - Stimulus and check
     - Cover points
   * - ``test_regs_access``
     - Random values written to every RW register and read back, writes with
       two byte strobes, writes to read-only registers, and ``pslverr`` with
       read data zero on every unlisted address below ``0x420``.
     - ``cov_pslverr``
   * - ``test_table_windows``
     - Entries of every table written and read back, back at their reset
       values after a reset (zero, and the LLR table's own reset values) and
       restored again, a table command before ``STATUS.READY`` (``pslverr``)
       and a read of table 15, which has no owner (``TIMEOUT``).
     - ``cov_window_busy``
   * - ``test_error_log_interrupt``
     - 42 data fetches that meet SLVERR: 42 counted events, 32 log entries in
       order, ``OVERFLOW`` until cleared, and ``irq`` following
       ``INT_ENABLE`` and ``INT_STATUS``.
     - ``cov_log_overflow``
   * - ``test_register_counters``
     - ``LOG_TIME_LO`` and ``LOG_TIME_HI`` read zero with the log empty, and
       ``CYCLE_HI`` holds the upper bits of the last ``CYCLE_LO`` read. A
       write clears every event and recovery counter, one of them after a
       counted bus error. A table write without ``AUTO_INC`` leaves
       ``TBL_INDEX`` where it was.
     - None

Release runs
~~~~~~~~~~~~

``make release`` runs these at full size. The superblocks are narrowed by
their bad-die rows to one die per channel, so that a padded stripe costs one
die wordline on each channel. Codewords that decode cleanly but fail their
CRC are placed on the media through the die model, at most one per stripe
position, so the stripe rebuild must recover them. After every phase the
three invariants above are checked: reads of the LPNs the phase updated,
the map against the media and ``VALID_CNT`` of every superblock used so far
(of all 4,096 at the end of the run), and every 1 KiB written on AXI against
its CRC on the media.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``test_release_mix``
     - One instance with eight restored superblocks, which GC relocates and
       erases while a 70/30 mix of reads against writes, trims and flushes
       runs in phases.
   * - ``test_release_pair``
     - Two instances in ``anf_tb_pair`` behind the router of the interface
       specification (logical page ``n`` to instance ``n mod 2``), with the
       same mix over both, from zeros.
   * - ``test_release_pair_random``
     - The same pair from random start values of every flop, with a reset
       edge driven before the clock starts.

Targets
-------

Each target is measured where the interface specification defines its
measurement points. A target test fails when the figure misses the limit,
and the figure is printed in every run.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Conditions
     - Figures reported
   * - ``test_clean_read_latency``
     - Idle block, map hit, idle die, 100 reads.
     - Command to READ command byte (limit 40 cycles), last beat to AXI write
       (limit 200 cycles)
   * - ``test_read_stream_throughput`` (release)
     - Reads queued on every die of every channel, raw bit error rate 0.3%,
       die array read time in full-size proportion to the page transfer.
     - Channel busy (limit 90%), last beat to AXI write under load, array
       reads per page, average level-1 iterations, bus cycles and array
       reads by cause
   * - ``test_read_wait`` (release)
     - Saturating 70/30 read and write mix with GC active, suspend budgets
       that do not run out, reads arriving during program data in, and
       ``RESUME_WINDOW`` at the minimum that the interface specification
       gives for the build and the timing registers.
     - Worst read wait against its bound
   * - ``test_read_stream_full`` (``make stream-full``)
     - Eight channels of eight dies, four stripes (``ANF_STREAM_STRIPES``),
       reads queued on every die, array read of 30,000 cycles. The die model
       reads through the threshold-voltage channel with the noise that gives
       a raw bit error rate of 0.3% at the default read levels
       (``test_stream_error_model`` checks the rate on the die model alone).
       ``ANF_STREAM_ERRORS=bsc`` reads with independent bit errors at 0.3%
       instead, and ``ANF_STREAM_SIZE=ci`` runs the same measurement on the
       CI build. The pages are freshly written and unshifted, and the test
       sets the firmware policy for them before intake: a sweep of two steps
       at offsets -1 and 0 (so the calibrated step is 0 and the soft strobes
       are at -1 and +1), every recovery step enabled, ``STAGE_MIN`` of 16
       host-read slots and 1 for each other class, ``RESUME_WINDOW`` at the
       full-size minimum with offset reads (69,805 cycles) and
       ``TIMEOUT_READ`` at its reset value.
     - Channel busy in every 100,000-cycle window from the channel's first
       data beat until the last read is queued (limit 90%, at least six
       windows per channel at full size), the lowest window per channel, the
       drain after the last read is queued, last beat to AXI write inside the
       run (limit 200 cycles), UNCORRECTABLE reads (limit 0), bus cycles and
       array reads by cause. The raw bit errors at the default levels of every
       codeword and the level-1 model outcome of those with 40 or more errors
       and of those that took recovery reads are logged as the run goes.

Bus time and array reads by cause
---------------------------------

The streaming runs show you where each channel's bus time goes. Every cycle
from the channel's first page data word is counted once in
``anf_tb_phy_meter``, from the words on the PHY, the die busy times, the
pages loaded by the die model and the design's AXI data write handshakes. No
signal inside the design is read. The cycles are printed per window and in
two tables, one over the whole windows of the busy check and one from the
first to the last page data word of each channel. The streaming runs leave
the AXI stall model off.

A cycle takes the first cause in this list that applies:

#. Data: a page data word is on the bus.
#. Command and address: another word is on the bus (status reads
   included), or an operation is open between its words.
#. Timing gap: the cycle lies inside t_CCS after E0h, t_WHR after a status
   command, t_WB after a command that makes a die busy, or 8 x t_FEAT after a
   set features. The idle cycles within t_RHW after a page data word count
   here when the next word on the bus is not page data.
#. Suspend stop: a suspend opcode was sent while a die of the channel held
   page data, and no page data word has followed yet.
#. Page ready, AXI write held: a ready die holds page data that has not been
   moved, and the design's AXI data write address or data is valid and not
   ready.
#. Page ready, data out not started: a ready die holds a page of which no
   codeword has been moved since it was loaded.
#. Page ready, data out paused: a ready die holds part of a page.
#. No page ready, a die busy: some die of the channel is busy.
#. No page ready, no die busy.

A die holds page data from the die model's page load until every codeword of
the loaded planes has been moved or the die takes a command other than a
status read, 00h or a column change. The testbench cannot tell whether a
ready page waits for a staging slot, raw-pool space or a decoder, because all
three hold the data out in the same way at the PHY. A die whose last data out
has moved exactly one codeword holds no page data, because that is how a
recovery read ends. A host data out that pauses after its first codeword is
therefore counted under the no-page-ready causes.

Each array read is given one cause from the decoded operations, the die
model's tags and the host reads in flight:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Rule
   * - Cache read
     - A 31h read.
   * - Sweep offset read, soft strobe, rebuild peer read
     - Every data out of the read moves one codeword. The die with the most
       such reads of a codeword position (block, page, plane and codeword)
       owns the recovery, and the reads of other dies at that position are
       rebuild peer reads. The owner's first ``SWEEP_OFFSETS`` + 1 reads are
       the sweep and the later ones the soft re-read, so a fresh level-2 read
       is counted with the sweep.
   * - GC read
     - The read moves data of no LPN with a host read in flight.
   * - Host page read again
     - A page already read in the run is read again.
   * - Host read of two planes, of one plane
     - Every other read, by its plane count.

Unit testbenches
----------------

The hardest units get their own cocotb testbench under ``dv/unit/``, because
their corner cases are hard to reach from the top. Each runs at the CI and
the full size, and its expected values come from the Python models.

.. list-table::
   :header-rows: 1
   :widths: 12 34 54

   * - Unit
     - Tests
     - Check
   * - anf_map
     - ``first_cycle_after_reset``, ``hits_misses_and_eviction``,
       ``mshr_merge_in_order``, ``mshr_exhaustion``,
       ``compare_and_swap_loss``, ``write_back_buffer_hit``,
       ``read_error_is_fatal``, ``write_error_is_fatal``,
       ``hit_rate_and_latency``, ``random_seed_1``, ``random_seed_2``,
       ``random_reset_in_traffic``
     - Results against a dictionary model applied in arrival order, DRAM
       contents, MSHR and write-back behaviour, fatal errors, hit latency
   * - 
     - ``advance_waits_for_older_results``, ``replay_meets_newer_request``,
       ``back_to_back_set_updates``, ``waiting_pool_fills``
     - Murphi counterexamples 1 to 4 (interface specification, map ordering
       rules)
   * - anf_enc
     - ``stripe_parity_and_xor_out``, ``random_stream``, ``full_rate``
     - Codewords against the NumPy encoder and randomizer, stripe parity and
       XOR-out, cycles per codeword
   * - anf_bf
     - ``bit_exact`` (decoder alone), ``bit_exact_with_backpressure``,
       ``idle_latency``, ``streaming``
     - 300 codewords bit-exact with the model (iterations, error count and
       bits), last beat to result, preemption and average iterations under
       load
   * - anf_dsched
     - ``test_startup_resets``, ``test_reads_first``, ``test_multi_plane``,
       ``test_age_rule``, ``test_parity_placeholder``, ``test_die_timeout``,
       ``test_rush_data_in``, ``test_suspend_program``,
       ``test_suspend_budget``, ``test_cache_read``,
       ``test_timeout_while_suspended``, ``test_reset_timeout``,
       ``test_random_traffic``
     - Die scheduling, suspend and timeout rules of the interface
       specification. The CI run places a late read every sixth cycle in
       ``test_join_last_slot`` and ``test_join_last_slot_other_plane`` and
       runs 200 steps of ``test_random_traffic``, and ``test_dsched_long``
       (``make long``) places one every third cycle and runs 400 steps.
   * - anf_chan
     - ``reset_first``, ``basic_ops``, ``read_offsets``,
       ``program_wordline``, ``data_out_stream``,
       ``data_out_backpressure``, ``random_commands`` (three gap settings)
     - Every PHY sequence and gap, checked by ``anf_tb_phy``, and data out
       under a full raw pool

   * - anf_cmdq
     - ``test_cmdq_stall`` (``bind_backpressure_stall``,
       ``alloc_backpressure_stall``)
     - Writes offered while the address bind or the allocation request is
       held fill the pipeline and then wait at the request port. No
       allocation request goes ahead of its bind, and every write reaches
       the allocator in acceptance order once the port opens.
   * - anf_recov
     - ``test_rebuild_start_ci`` (``open_stripe_start_fails``)
     - Open-stripe rebuilds without parity, of the parity die and of an
       XORed-out die end with ``DEC_FAIL`` without a peer or accumulator
       read, and the context then rebuilds a qualifying open stripe.

   * - anf_ms
     - ``bit_exact``, ``reset_mid_decode``, ``heavy_backpressure``,
       ``schedule_and_worst_case``
     - 300 codewords of levels 2 and 3 bit-exact with ``dv/models/ldpc_ms.py``
       (bits, iterations, error count), cycles per iteration and the longest
       decode
   * - anf_recov
     - ``test_recov_ci``, ``test_dec_arb``, ``test_level2_limit``
     - Results and rows against the encoder, randomizer and min-sum models,
       fresh reads in arrival order, the decoder-port merge
   * - anf_stage
     - ``test_stage_slots`` (``class_waits_alone``, ``minimums_reserved``,
       ``every_slot_returns``, ``random_classes``, ``move_at_once``,
       ``move_waits``, ``move_shared``, ``random_moves``)
     - Grants and moves of the slot allocator against a model of the classes
       and their minimums. A failed host-read slot moves to the recovery
       class within 8 cycles when that class has room, and the host-read
       class grants the slot it gave up. Slots that find no room wait and
       move oldest first as recovery slots are released. A released moved
       slot leaves the recovery class, and a waiting slot released before
       its move leaves the queue.
   * - anf_gc
     - ``test_gc_ci``, ``test_gc_full``
     - Count tables, windows and the victim against a Python model, with
       back-to-back updates of one superblock, refresh flags queued across
       their superblock's erase, and ``REFRESH_ERRORS`` at 0
   * - 
     - ``test_gc_coverage_ci`` (``read_count_edges``)
     - A read count that saturates at its maximum, and host and recovery reads
       of one superblock counted together in the same cycles

The accuracy target is measured by ``make fer``. The bit-exact min-sum model
matches the RTL on 300 codewords in the anf_ms unit test, and the fer run then
decodes 10,000 codewords through it and through the floating-point model at
the channel point where the floating-point model reaches a frame error rate of
1%. The fixed-point figure must stay within 1.5 times it.

Model checking, formal and mutants
----------------------------------

``make model`` runs the two Murphi models of the map outside CI with rumur,
compiled with ``-O2 -mcx16``: the message model (about 2.5 million states,
under a minute on two threads) and the pipeline model (about 0.7 million
states, under three minutes). Their sizes, what they leave out and the rules
they produced are in the interface specification. Each counterexample is a
test: counterexamples 1 to 4 are the anf_map unit tests above, and 5 (a GC
victim without an erased destination) is covered by
``test_gc_steady_writes``, in which host writes hold the free count at
``HOST_STALL`` while GC moves live slots into the reserved superblocks. ``make mutants`` applies the
mutant table and runs each mutant against the test named in its row.

Formal proofs
~~~~~~~~~~~~~

``make formal`` runs SymbiYosys with smtbmc and yices on the harnesses in
``dv/formal/``. Each harness instantiates one unit, or the smallest piece
that carries the property, at a small size, drives its inputs freely under
the assumptions its neighbours guarantee, and checks the property with
immediate assertions. A proof passes only when sby reports PASS, so a
failed, undecided or timed-out proof fails the target.

.. list-table::
   :header-rows: 1

   * - Harness
     - Unit and size
     - Property
     - Proof
   * - ``slots``
     - anf_stage_slots, 4 slots, 3 releasers, recovery notices left free
     - No staging slot is handed out twice or lost, and a free slot is
       granted when no class minimum holds it back. The count of each class
       equals its held slots, a host-read slot moves to the recovery class
       only when that class can take it and then without delay, and waiting
       slots move in the order of their notices.
     - k-induction, depth 8
   * - ``gate``
     - anf_stage_outbuf, exit CRC result left free
     - No codeword burst or beat leaves without a passed exit check of its
       own fill
     - k-induction, depth 16
   * - ``cas``
     - anf_map_set, 2 sets of 2 ways, 32 LPNs
     - A GC move that lost to a host write is dropped, a swap happens
       exactly when the entry holds the expected PPA, and no two LPNs map
       to one physical page
     - bounded, depth 5
   * - ``cam``
     - anf_cmdq_cam, 64 entries
     - A search reports exactly the youngest live entry of its LPN, which
       links a read or trim behind the older entries of its LPN that have
       already applied
     - bounded, depth 6
   * - ``commit``
     - anf_cmdq_commit, 4 slots
     - Each retirement releases exactly the next younger entry of its LPN
       in the following cycle, no entry retires or sends its map update
       while an older entry of its LPN is live, and no other entry is
       released
     - k-induction, depth 4
   * - ``age``
     - anf_dsched_queues, 2 dies of 8 ops
     - The age scan reaches the GC read at the head of every die queue
       within one pass (3 steps a die), a head whose stamp is past
       ``age_limit`` is flagged aged two cycles after the scan reads it, and
       the flag stays until the head leaves
     - k-induction, depth 6

The CAM cannot be built below 64 entries, because it reduces groups of 32
entries and needs at least two groups. Its depth of 6 covers an insert, a
search that sees it and the three search stages, and the depth of 5 of the
compare-and-swap covers a fill, a GC read, a host write and the GC move
that follows it. Deeper runs of these two did not finish within minutes, so
both stay bounded.

The ``commit`` harness links each inserted entry to the youngest live entry
of its LPN, which is what the ``cam`` proof shows the CAM reports, and lets
program results, fetch errors and map answers arrive in any order the
neighbouring units allow. The ``age`` harness registers the service stage as
the op pool does, opens read groups from a free list and hands a queue head
on only to a group of the same queue. Both proofs are closed by invariants
that tie the unit's state to the harness's shadow (the blocked flags, the
link RAM, the groups of each queue and the scan position), which are
asserted with the properties.

Note that ``age`` takes the stamp RAM as it is. That a group's stamp holds
the cycle it opened is not proved, so the whole bound, from reaching the
head to the aged flag, is checked in simulation only (``aged_in_time``
below, ``age_limit`` + 3 × dies + 2 cycles plus one for each ready lookup
that holds the scan). That an idle die starts an aged GC read first is also
checked in simulation only (``aged_read_first``).

The whole run took 75 s of processor time on a loaded machine, 28 s of it
in ``slots``.
``make formal-deep`` runs ``commit`` with 8 slots at the same depth outside
CI (125 s). Runs of ``age`` with 4 dies did not finish within 3 minutes at 8
ops or 8 minutes at 16 ops, so it has no larger run.

Every proof property is also written as concurrent SVA in
``dv/tb/anf_tb_props.sv``, which is bound into each instance of its unit in
every Verilator build of the top, so the properties are checked in every
top-level test. The shadows there keep every LPN, slot and die at full size.
The class counts and the ranks of the slots waiting to move are checked by
assertions in anf_stage_slots itself, and the order of the moves by the
``slots`` proof and the unit test only.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Assertions
   * - ``anf_tb_props_cam``
     - anf_cmdq_cam
     - ``search_hit``, ``search_index``
   * - ``anf_tb_props_commit``
     - anf_cmdq_commit
     - ``release_next``, ``release_slot_next``, ``retire_in_order``,
       ``update_in_order``, ``link_to_live``
   * - ``anf_tb_props_cas``
     - anf_map (its anf_map_set)
     - ``swap_on_match``, ``swap_only_applied``, ``gc_move_dropped``,
       ``one_owner``
   * - ``anf_tb_props_slots``
     - anf_stage_slots
     - ``slot_not_twice_fetch``, ``slot_not_twice_grant``,
       ``slot_not_lost``, ``release_held``
   * - ``anf_tb_props_gate``
     - anf_stage_outbuf
     - ``burst_has_pass``, ``beat_has_pass``
   * - ``anf_tb_props_age``
     - anf_dsched_queues
     - ``aged_in_time``
   * - ``anf_tb_props_die``
     - anf_dsched_die
     - ``aged_read_first``

The ownership check of ``anf_tb_props_cas`` follows only the pages that
swaps have mapped, so a map table loaded by a test before intake is not
checked until its entries are swapped.

Planted faults
~~~~~~~~~~~~~~

``dv/mutants/mutants.tsv`` lists one-line faults drawn at random by
``scripts/mutants.py draw`` from the lines of ``rtl/``, about half of them in
control logic (lines that name a valid, ready, state, count, pointer or
branch). Later draws only add rows, and you can restrict a draw to some units
(``--units``) or to one kind (``--kind``) to fill a unit that has no row. A
row leaves the table only when its line is gone or its fault does not build.
Each row names the test that runs it: the unit test of its unit, or a
top-level test for the units without a unit testbench.

``make mutants`` never changes ``rtl/``. It copies ``rtl/`` once and puts
every fault behind a run-time selector in that copy, so each faulty line reads
``(anf_mutant_pkg::selected == ID ? (faulty) : (original))`` for the smallest
subexpression that holds the change. ``anf_mutant_pkg``, placed at the top of
the copied ``anf_pkg.sv``, reads the fault number from the ``+anf_mutant=ID``
plusarg, so each testbench is built once for all of its faults. A fault whose
line does not fit this form (a constant expression, or a change that runs
into the next line) gets a copy of its own with the plain one-line change.
Each simulation stops at its first failing test. A build error, a crash or a
wall-clock time-out is no kill, and the testbench watchdog is one.

A fault that no test catches is listed in ``dv/mutants/survivors.tsv`` with
its reason. A survivor whose reason starts with "Equivalent" is not simulated:
``make mutants`` proves the faulty module equivalent to the product module
with eqy instead, and fails when the proof does not pass.

Some faults change a case that no functional test times, so their rows run a
directed test instead:

.. list-table::
   :header-rows: 1

   * - Fault
     - Test
     - Case it sets up
   * - 7
     - ``test_data_in_round_robin`` (``dv/unit/dsched``)
     - Two dies wait behind the data in of a third die of their channel, and
       the bus must pass on in round-robin order after it
   * - 8
     - ``test_ports_closed_until_running`` (``dv/unit/cmdq``)
     - Completions offered while reset is held wait for the first cycle after
       reset, and a fetch error is taken in the cycle after that
   * - 9
     - ``test_invalid_among_completions`` (``dv/tests``)
     - Trims, unmapped reads and out-of-range commands alternate, so INVALID
       answers meet completions at the response queue
   * - 37
     - ``test_data_out_backpressure`` (``dv/tests/test_nand.py``)
     - The data port is held while reads complete, so both exit buffers fill

At most two survivors may be waived, and a waived row gives its reason.

Status
------

Every part of the testbench above exists, and every test that this plan
names is written, the top-level tests in ``dv/tests/`` and the unit tests in
``dv/unit/``. A test that fails because of a design fault is marked xfail in
its runner with the failure it shows, and the README lists these. Results
come from the test runs and are not recorded in this plan.
