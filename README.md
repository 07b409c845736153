# Arezzo-NFC

Arezzo-NFC is an eight-channel NAND flash back end for enterprise NVMe SSDs. One instance drives 64 TLC dies on ONFI NV-DDR3 channels at 2,400 MT/s and runs the read and write path in hardware: command queue with a hazard CAM, a DRAM-backed map cache with compare-and-swap, striped allocation with XOR parity, die scheduling, ONFI sequencers, QC-LDPC encoding, a recovery ladder of level-1 bit-flipping, level-2 min-sum, read-level sweep, soft re-read with level-3 min-sum and stripe rebuild, garbage collection, and a staging buffer with an end-to-end CRC check. Firmware sets policy through APB registers. The design is SystemVerilog on one 600 MHz clock.

The specification of everything at the ports and registers is `doc/interface.rst`. `doc/overview.rst` is the user guide, `doc/verification_plan.rst` the test plan and `doc/design_review.rst` the review table. Software sees the block through `sw/anf_regs.h`.

## Block diagram

```
 command req/rsp    APB4         AXI4 map (128)            AXI4 data (256)
       |             |                |                          |
  +----v-----+  +----v-----+    +-----v-----+              +-----v-----+
  | anf_cmdq |  | anf_regs |    |  anf_map  +--> anf_gc    | anf_stage |
  +--+----+--+  +----------+    +--^--------+    counts    +--^-----+--+
     |    +--- lookup, update -----+                          |     |
  +--v--------+     +------------+                  +---------+--+  |
  | anf_alloc +---->| anf_dsched |<-------------+   | anf_dec_arb|  |
  +-----------+     +-----+------+  recovery    |   +--^------^--+  |
                          |         reads       |      |      |     |
                          |              +------+------+-+    |     |
                          |              |   anf_recov   |    |     |
                          |              |   anf_ms      |    |     |
                          |              +------^--------+    |     |
                          |                     | failures    |     |
                    +-----v-----+   raw   +-----+-------------+-+   |
                    | anf_chan  +-------->|        anf_bf       |   |
                    | x channels|         +---------------------+   |
                    +--^--+-----+                              +----v----+
                       |  +-------- codewords to program <-----+ anf_enc |
                       |                                       +---------+
                   PHY, one per channel
```

## Repository

| Folder | Content |
|---|---|
| `rtl/` | The design, one module per file, with `anf_top.f` (full size) and `anf_top_ci.f` (CI size, top `anf_top_ci`) |
| `dv/tb`, `dv/env`, `dv/tests` | Top-level cocotb testbench (one instance, and a pair for the release runs), die model, reference model, tests, cover points |
| `dv/unit` | Unit testbenches of anf_map, anf_dsched, anf_chan, anf_enc, anf_bf, anf_ms, anf_recov (with the rebuild and the stripe query), anf_gc and the GC relocation, the superblock tables of anf_alloc, the CRC module, and the LDPC model checks |
| `dv/models` | Bit-exact Python models of the CRC, randomizer, encoder and both decoders, the floating-point min-sum model, the read channels and the accuracy run |
| `dv/formal` | SymbiYosys harnesses and their `.sby` files |
| `dv/coverage` | Coverage exclusions and cover-point waivers, each with its reason |
| `dv/netlist` | Runs of a synthesized unit netlist in the top-level test and from X in Icarus |
| `dv/murphi` | Murphi models of the map protocol and the map pipeline |
| `dv/mutants` | The table of planted faults (deliberate test bugs, applied only to copies of `rtl/`) and the list of survivors |
| `doc/` | Specification and user documentation |
| `syn/` | ASAP7 synthesis, timing and layout with the OpenROAD flow scripts, OpenSTA timing of unit and assembled netlists with its report check, and the layout report check (`doc/synthesis.rst`) |
| `scripts/` | LDPC table generator, Yosys elaboration check, planted-fault runner, coverage report |

## Building and testing

The test command is

    make -k -j2 --output-sync=target test mutants lint elab formal

`make coverage` runs the same tests as `make test` on a build with line and branch coverage. It stays outside CI, because a coverage build takes about one and a half to twice the processor time of a plain one. The report counts the files of `rtl/anf_top.f` and `rtl/anf_top_ci.f`. Its line and branch shares are held to 90% unless you set `COVERAGE_ENFORCE=0`, and cover points are held in every case: a point fails when it is unhit, or when its named test did not run, unless `dv/coverage/exclusions.tsv` waives it with a reason. An exclusion also needs a reason, and the report fails on an exclusion that no longer matches its source line or that covers a line the suite hits.

`.ci/run` installs make, g++, ccache, perl and the Python packages of `dv/requirements.txt` (cocotb 2.1, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, pytest, pytest-xdist, numpy) and runs exactly this command. It needs Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with yices and eqy on the path. Tests run in parallel with pytest-xdist, one worker per core unless you set `JOBS`, and one Verilator build of the top-level testbench serves every worker. The slowest tests are listed first in `dv/conftest.py`, so that they start early and the workers finish together. At the end, `make test` prints the processor time of its slowest tests.

When ccache is installed, every Verilator build compiles its C++ through it, with the cache in `build/ccache`, so the Verilator runtime library is compiled once and reused by the other testbenches. The planted-fault run copies `rtl/` once and puts every fault behind a run-time selector (`+anf_mutant=ID`) in that copy, so each testbench is built once for all of its faults. The product files are never changed. Each simulation stops at its first failing test, because one failure already kills the fault.

The top-level testbench keeps Python off the clock. Its map and data memories are SystemVerilog models (`dv/tb/anf_tb_axi_mem.sv`) whose bytes live in C (`anf_tb_axi_mem.cpp`), and `dv/env/axi_mem.py` reads and writes the same bytes directly, so no AXI beat runs Python. Write observers are called at the end of each burst, and fault plans (SLVERR on chosen addresses) are checked in C. Python waits on value changes, never on every edge. Only the testbench signals that Python writes are writable through VPI (`dv/tb/anf_tb.vlt`), and only flops read them, because Verilator evaluates all logic behind a writable signal on every half cycle. Keep it that way when you add a testbench signal.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the full-size and CI-size builds |
| `make elab` | Yosys elaboration of both builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | Every unit and top-level test not marked long, through pytest |
| `make coverage` | The tests of `make test` on a coverage build, with the line and branch report of `rtl/` and the cover points (`scripts/coverage.py`) |
| `make formal` | SymbiYosys proofs at small sizes (`dv/formal/`) |
| `make formal-deep` | The commit-stage proof at 8 slots, outside CI |
| `make mutants` | Every planted fault of `dv/mutants/mutants.tsv` except the waived survivors of `dv/mutants/survivors.tsv`, each run against its test, and eqy proofs of the faults listed as equivalent |
| `make mutants-all` | The same with the waived survivors, outside CI |
| `make long` | Every test marked long (the targets below and the long unit runs), outside CI |
| `make bf-stream` | Level-1 streaming run, eight channels at full size, 1,000 codewords at 0.3%, outside CI |
| `make ms-long` | Min-sum decoder against its bit-exact model on 2,000 codewords, outside CI |
| `make stream-full` | Streaming reads on the full-size top level, outside CI |
| `make fer` | Frame error rates of the fixed-point and floating-point min-sum models on 10,000 codewords, outside CI |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make release` | The full-size release runs, one instance with GC and a pair of instances behind the page router, the pair once from zeros and once from random start values, outside CI |
| `make synth` | ASAP7 synthesis of the full-size design unit by unit (each unit with a buffered netlist and a timing model), then OpenSTA timing of the assembled block in hierarchical form (glue against the unit models) and flat form, each report checked by `syn/sta_check.py` (`syn/synth_top.sh`), outside CI |
| `make pnr` | ASAP7 layout of every unit instance of `anf_top_ci` on its own (`PNR_UNITS`; the glue of slices and synchronizers is not laid out) from the one config and SDC, unit by unit because the block is past 40,000 cells. anf_dsched, anf_map, anf_alloc and anf_cmdq, past 40,000 cells at CI size, are laid out at the reduced size `ANF_CFG_LAYOUT`, the others at CI size (`doc/synthesis.rst` gives the sizes). Units run `PNR_JOBS` at a time on `PNR_CORES` threads each, each step waits for free memory, and `syn/pnr_check.py` checks setup, hold, recovery and removal slack at WC and BC, unrouted nets and router DRC. The run fails when any unit fails, outside CI |
| `make netlist-rw`, `make netlist-xreset` | `test_rw_basic` with the channel netlist of the layout build in place of channel 0, and the X-start reset check of the synthesized and routed netlists of `PNR_UNITS` in Icarus, outside CI |

## Features

Each line names what was run. Unit tests run in `make test` with assertions on.

| Unit | What works | Shown by |
|---|---|---|
| anf_cmdq | READ, WRITE, TRIM, FLUSH with 1,024 slots, the 1,024-entry hazard CAM with per-LPN commit order, INVALID for out-of-range LPNs and unknown opcodes, per-epoch read counts | top-level tests |
| anf_map | 4-way write-back cache, 32 merging MSHRs with arrival-order replay, write-back buffer, compare-and-swap with valid-count pairs, epoch stamping, clean walk, fatal AXI errors | `dv/unit/map`, `make model` |
| anf_alloc | Host and GC streams, stripes with recorded members and parity die, parity placeholders, padding at fill timeout and FLUSH, free pool and watermarks, frozen bad-die rows with a pending row (program and read timeouts included), grown defects and XOR-out jobs, failed parity programs recorded as grown defects, dropped parity jobs and no-parity events, superblock state, WRITTEN and uncommitted counts for GC, victim erases, stripe record queries with the programmed members and accumulator of an open stripe, an erase forwarded into a pending-row update that reads the row in the same cycle, dies marked during an erase placed in the new frozen row, the superblock of a failed XOR-out refetch flagged for refresh and its stripe marked without parity in the stripe record, queued programs of a failed die in the failed block discarded and written again elsewhere, stripes sealed by a full grown-defect table kept marked without parity after they close (16 entries) with the `GROWN_FULL` interrupt, the members and parity die of a stripe fixed when its first slot is allocated, so that a grown defect recorded before that slot excludes the die, a FLUSH taken once every write accepted before it has its slot | top-level tests (`test_stripe_order_two_streams`, `test_bad_die_table`, `test_stripe_frozen_bad_row`, `test_gc_read_timeout`), `dv/unit/recov` (`test_alloc_stripe_ci`), `dv/unit/alloc`, `test_xor_out_refetch_fail`, `test_parity_die_fail_open_stripe`, `test_no_parity_rebuild`, `test_program_fail_queued_jobs`, `test_rebuild_refetch_no_parity`, `test_rebuild_grown_full_no_parity`, `test_next_stripe_excludes_failed_die`, `test_flush_opens_superblock`, `test_flush_opens_stripe` |
| anf_gc | Valid, erase and read count tables with their windows, valid counts changed only by the map's swap pairs, a pipelined victim tree, GC start and stop at the watermarks, a refresh queue served first that holds each superblock once (read counts of every read, corrected bits unless `REFRESH_ERRORS` is 0, escalations, stripes without parity), refresh flags still queued at their superblock's erase dropped, the erase guard over map epochs, erases through anf_alloc overlapped with the next relocation, parking of victims with undecodable live slots, and relocation of live slots (GC reads, tag LPN lookups, moves through the GC stream, compare-and-swap commits, failed programs allocated again), host and recovery reads held back while the read-count merge queue is full, a GC stream that pads its own open die-wordline once every slot it holds waits for its program, the GC stream padded again after anf_alloc has allocated failed moves again | `dv/unit/gc`, `dv/unit/gcmove`, `test_gc_top.py`, `test_gc_flow.py`, `test_map_ownership`, `test_gc_steady_writes` and `test_gc_steady_writes_long` (`make long`), `test_gc_pad_after_program_fail` |
| anf_dsched | Per-die queues with links and group fields in RAM, an intake of one read per cycle that compares a read only with its die's candidates (the open tail group of its class and the issued group), the read setting in the group key and recovery reads kept out of groups, joins of a host read into an issued group while its slot has not been popped, queue heads aged by a stamp scan, reads first with the age rule, multi-plane and cache reads, host-read staging slots asked for one at a time when the channel can take the data out, recovery reads of one codeword with a queue of their own, a host data out that waits for staging handing its unsent reads back to the head of its queue (through the pool's requeue port) for a recovery read at once and for a GC read after 127 cycles, whether or not its staging request was taken, with a host grant that arrives meanwhile kept for the read it was asked for, a cache-read chain ended with 3Fh before it gives way, timers and timeouts (failed reads go to recovery, failed programs to the program-failure path), start-up die resets, program and erase suspend with resume window and budget, short commands ahead of queued transfers, a data out stopped once for a suspend, a per-channel share of the host-read staging slots, read timeouts marked in the pending row, dropped parity jobs, queued programs of a die in the block where it failed a program discarded without a program and reported failed, a die whose reset times out sent FFh again with the die-timeout event and kept out of service, failing every operation it takes, until one of its resets completes, an XOR-out job reported done once anf_enc has folded its pass into the accumulator | `dv/unit/dsched`, `test_gc_top.py`, `test_sched_blackbox.py`, `test_staging.py`, `test_program_fail_queued_jobs`, `test_reset_timeout_repeats`, `test_reset_timeout_read_bounded`, `test_late_failure_parity`, `test_late_timeout_parity` |
| anf_chan | ONFI NV-DDR3 command set with gaps from the timing registers, TLC program sequence, firmware opcode and feature table, read offsets, data out on the 288-cycle frame with slots of one page streamed without column changes, single-codeword recovery data outs, separate lanes for suspends and short commands ahead of queued transfers, a data out stopped between codewords for a suspend and continued with a column change, another die's short command without a data phase sent inside a data out's column change gap with the data out's first codeword on the frame | `dv/unit/chan` (`short_inside_column_gap`), `test_suspend_reach`, `test_read_command_reach` |
| anf_enc | Tag and CRC-32, randomizer, QC-LDPC encoding at 32 cycles per codeword, stripe accumulators with their member dies and a read port for the rebuild, parity codewords, XOR-out pass, a report of each XOR-out pass once its last codeword is in the accumulator | `dv/unit/enc` against the Python encoder and zlib, `test_late_failure_parity` |
| anf_bf | Raw pool, two bit-flipping decoders with two banks each, a per-iteration flip threshold table, fixed rotations, yield after iteration 8, delivery at the iteration limit on a passing CRC and tag, level-1 failures handed to recovery with their raw rows | `dv/unit/bf`, bit-exact against `dv/models/ldpc_bf.py` on 300 codewords |
| anf_ms | Layered offset min-sum for levels 2 and 3, 6-bit messages, two circulants per cycle, 238 cycles per iteration, at most 20 iterations | `dv/unit/ms`, bit-exact against `dv/models/ldpc_ms.py` on 300 codewords |
| anf_recov | Recovery contexts, level 2 on the hard bits, read-level sweep, soft re-read with level 3, stripe rebuild of closed stripes (peers decoded at level 1, and at level 2 inside the owning context) and of open stripes from the encoder's accumulator, fresh reads when every context is busy, reads failed by a die timeout, every offset read of a sweep queued at once and folded in as it arrives, GC codewords rebuilt on their CRC and index, failed GC slots counted as uncorrectable events, LLR table, step counters, refresh flags, the rebuild wait limit (`REBUILD_WAIT`) on open-stripe rebuilds, an accumulator entry held until the rebuild has copied it, an LLR table that resets to the level-3 table | `dv/unit/recov`, `test_recovery.py`, `test_rebuild_wait_limit`, `test_rebuild_open_member_fails`, `test_rebuild_open_stripe_closes`, `test_soft_reread_page`, `test_gc_recovery.py`, `test_sched_blackbox.py` |
| anf_stage | 2,048 x 1,024-bit staging array with a round robin of four ports, whole-row decoder writes, slot classes with minimums, each class answered on its own with grants routed back by a tag and their class, codeword bursts on AXI, pipelined exit CRC with two output buffers in RAM, GC codeword results to the relocation, GC slots kept until their program passes, one CRC-32 module (`anf_crc`) of parameter width shared with anf_bf, anf_enc and anf_recov, host-read slots whose codewords go to recovery moved to the recovery class, oldest first while that class is full | top-level tests, `test_recovery_slots.py`, `test_chain_gives_way_to_recovery`, `dv/unit/stage` (slot allocator and moves), `dv/unit/crc` against zlib, `make formal` (slot allocator with class counts and move order, exit CRC gate) |
| anf_regs | APB4 registers, policy, table windows, event counters, error log, interrupt (with `GROWN_FULL`) | `test_reset_values`, `test_register_header.py` |


## Measured results

The limits are the requirements' figures. Top-level figures come from the CI-size build (2 channels of 4 dies).

| Figure | Limit | Measured | Measured by |
|---|---|---|---|
| Command with a map hit to the READ command byte, idle die | 40 cycles | 28 cycles | `make test` (`test_clean_read_latency`) |
| Last channel beat to the codeword's AXI write, idle block, level 1 within 8 iterations | 200 cycles | 65 cycles (max over 64 codewords) | `make test` (`test_clean_read_latency`) |
| The same inside the streaming run, 0.3% raw bit error rate | 200 cycles | 193 cycles max, 98.6 mean over 335 codewords | `make test` (`test_read_stream_throughput`) |
| Data-bus busy share per channel, streaming reads at 0.3% | at least 90% | 94.2% and 93.1% | `make test` (`test_read_stream_throughput`) |
| Reads returned UNCORRECTABLE in the streaming run | | 0 of 336 | `make test` (`test_read_stream_throughput`) |
| Array reads per page moved, streaming run | | 0.500 | `make test` (`test_read_stream_throughput`) |
| Average level-1 iterations, streaming run | about 6.8 | 4.08 (bit-exact model on the run's 24 captured raw codewords) | `make test` (`test_read_stream_throughput`) |
| Level-1 decoder load, eight channels at 0.3%, 1,000 codewords | at most 85% | 52.1%, 4.63 iterations on average | `make bf-stream` |
| Level-1 failures to recovery at 0.3% | | 0 of 1,000 | `make bf-stream` |
| Last beat to staging write, eight channels, within 8 iterations | | 205 cycles max, 69.0 mean over 951 codewords | `make bf-stream` |
| Encoder rate, back-to-back codewords | about 33 cycles | 32.0 cycles per codeword | `make test` (`dv/unit/enc`, `full_rate`) |
| Level-1 decoder RTL against the bit-exact model | 300 codewords | 300 matched | `make test` (`dv/unit/bf`) |
| Min-sum decoder RTL against the bit-exact model, levels 2 and 3 | 300 codewords | 300 matched (2,000 in `make ms-long`) | `make test` (`dv/unit/ms`) |
| Min-sum decode of a failing codeword at 20 iterations, first beat in to last beat out | | 4,878 cycles | `make test` (`dv/unit/ms`, `schedule_and_worst_case`) |
| Level-3 frame error rate, fixed point against floating point, 10,000 codewords at the float model's 1% point (sigma 0.444, hard bit error rate 1.22%) | 1.5 times | 1.10% against 1.01%, ratio 1.089 | `make fer` |
| Level-2 frame error rate, the same at crossover 0.00143 | | 0.68% against 0.68%, ratio 1.000 | `make fer` |
| Read wait at a die, saturating 70/30 mix with GC active, every host read of the run, `RESUME_WINDOW` at its specified minimum (50,624 cycles at CI size) | suspend latency + `RESUME_WINDOW` + one earlier read | every read within its bound, the closest 36,833 cycles against 50,684, the longest wait 39,393 cycles | `make test` (`test_read_wait`) |
| The same over 3,000 commands | suspend latency + `RESUME_WINDOW` + one earlier read | every read of 2,109 within its bound, the closest 45,671 cycles against 50,684, the longest wait 71,304 cycles (its bound 86,621) | `make long` (`test_read_wait_long`) |
| Suspend reach, read for a programming die while three other dies of its channel stream data outs | 380 cycles (288 + T_RHW + 32) from the read's arrival in its die queue to the suspend opcode | 16, 100 and 100 cycles | `make test` (`test_suspend_reach`) |
| Page read command reach, idle die while other dies of its channel stream | 9,800 cycles | 368 to 840 cycles (another die's page read may now go inside a data out's column change gap) | `make test` (`test_read_command_reach`) |
| Data-bus busy share per channel in 100,000-cycle windows, streaming reads at CI size (4 stripes), until the last read is queued | at least 90% in every window | threshold-voltage die model at 0.30% raw bit error rate, with the test's firmware policy for unshifted pages (a 2-step sweep at offsets -1 and 0, `STAGE_MIN` 16/1/1/1, `RESUME_WINDOW` 69,805): lowest window 90.5% and 91.4% (2 windows per channel), drain 390,751 and 139,939 cycles, 0 of 672 reads UNCORRECTABLE, 0 codewords over 200 cycles from last beat to AXI among those decoded at level 1 within 8 iterations, 0.558 array reads per page; the same before the column-gap change 90.2% and 89.7%. Binary-symmetric model (`ANF_STREAM_ERRORS=bsc`) with the column-gap change: lowest window 94.0% and 91.4% (91.4% and 89.7% before it) | `make long` (`test_stream_windows_ci_size`) |
| Data-bus busy share per channel, streaming reads at full size, 0.3%, in 100,000-cycle windows until the last read is queued | at least 90% in every window | threshold-voltage die model, 4 stripes (6,048 reads), the test's firmware policy for unshifted pages, the previous landing's RTL (commit 27a4a0b): 8 windows per channel, lowest 78.1%, 75.5%, 76.6%, 79.3%, 75.3%, 70.6%, 81.0% and 78.8% (channels 0 to 7), the first three windows 85.5% to 94.2% and the last (from about cycle 1,748,000) 75.3% to 81.0%, drain 354,055 to 865,219 cycles, 0 of 6,048 reads UNCORRECTABLE, 0.694 array reads per page. The same run on an earlier landing's RTL: lowest 62.6% to 79.8%. Earlier runs with the reset `SWEEP_OFFSETS` and `STAGE_MIN` stopped on the cycle watchdog | `make stream-full` (fails, known issue) |
| Last channel beat to AXI inside the full-size streaming run, level 1 within 8 iterations | 200 cycles | 202 codewords over 200 cycles (17 to 30 per channel; 1,026 of 24,393 over 200 in all, mean 1,914.1 cycles); 166 on an earlier landing's RTL | `make stream-full` (fails, known issue) |
| Level-1 failures in the full-size streaming run at 0.3% | | 50 of 24,192 codewords, 17 delivered by level 2 and 33 by the soft re-read, no rebuild, sweep 0 of 33; raw bit errors of the failed codewords 24 to 48 against a mean of 27.67 (the bit-exact level-1 model fails on each) | `make stream-full` |
| Longest recovery of a read, first level-1 failure to response, per deciding step (CI size) | bound from the reads and decodes of the steps | sweep 75,251 against 113,680; soft re-read 95,752 against 154,320; rebuild 56,808 against 233,040; out of steps 31,666 against 58,260 cycles | `make test` (`test_read_level_sweep`, `test_soft_reread`, `test_rebuild_closed_stripe`, `test_out_of_steps`) |
| Soft re-read of a shifted page at 1.00% raw bit error rate (sigma 0.43), reset LLR table and strobe offsets | at least 95% recovered by level 3 | 24 codewords: level 2 0 of 24, sweep 0 of 24, soft re-read 24 of 24, floating-point model 24 of 24, longest read 605,309 cycles (`make long`, `test_soft_reread_page_long`); 8 codewords: soft re-read 8 of 8, longest read 198,696 cycles (`make test`, `test_soft_reread_page`) | `make long`, `make test` |
| Open-stripe rebuild whose peer program is held 80,000 cycles, `REBUILD_WAIT` 20,000 | 4 x 5,080 + 20,000 + 1,024 = 41,344 cycles | UNCORRECTABLE after 30,089 cycles of recovery, then 4 of 4 codewords rebuilt after the program | `make test` (`test_rebuild_wait_limit`) |
| Peer level-2 re-read that times out | | UNCORRECTABLE after 31,633 cycles, then 4 of 4 rebuilt | `make test` (`test_rebuild_peer_level2_timeout`) |
| GC victim of 48 slots on a die whose cache-read chain waits for staging, AXI write held | relocation within the give-way waits, group reads and allowances of the test | relocated 40,057 cycles after GC start (bound 128,260), erased 50,521 cycles after AW was released (bound 63,105) | `make test` (`test_chain_gives_way_to_gc`) |
| Reads of a channel's other dies while one die serves a 17-read sweep after giving way with a host grant kept, AXI held at first | 286,903 cycles for the 48 reads of dies 0, 4 and 6 (their page reads and data outs without overlap, the sweep's single-codeword data outs and 200 cycles) | 48 of 48 answered, the last after 133,030 cycles; 0 of 48 within the bound on the RTL before the share change | `make test` (`test_channel_streams_around_sweep`) |
| Reads of a channel's other dies while one die's codeword fails every decode, 2 host-read slots per channel, that die's array reads at 10,000 cycles | 71,851 cycles (both page groups, 12 recovery reads and 3 rebuild peer reads with their re-reads, without overlap, and 1,000 cycles for the last AXI write) | 23,164 cycles; the failing read returned OK after 146,518 cycles | `make test` (`test_share_other_dies_during_sweep`) |
| Recovery reads of one die served first and in queue order, sweep of 6 steps | offsets 0, then steps 0 to 5, then the calibrated step; another die's page read on `phy_tx` within 3,995 cycles | offsets as expected (calibrated step 5), no host page read inside the sweep; the other die's page reads reached `phy_tx` after 571, 665 and 15 cycles | `make test` (`test_recovery_reads_first_in_order`) |
| A host data out waiting for its one staging slot gives way to a recovery read | 6,747 cycles from the failed codeword to the first sweep command | 2,098 cycles; the page read again once, after the last recovery read, and all 8 reads returned their data | `make test` (`test_give_way_reread_one_page`) |
| Reads of a channel's other dies while both host-read slots (2, no shared slots) hold codewords in recovery, 8 recovery slots | 56,935 cycles for the 16 reads of dies 4 and 6 (their page reads and data outs, the 11 recovery reads of channel 0, without overlap, and 1,000 cycles) | 23,178 cycles, both failing reads still in recovery (UNCORRECTABLE after about 141,000 cycles, as the test sets up); 147,594 cycles on the RTL before the move to the recovery class | `make test` (`test_recovery_slots_leave_host_class`) |
| Reads of other dies behind failed slots that wait for the one recovery slot (`STAGE_MIN.RECOV` 1) | none before the recovery slot is released, then 35,088 cycles (both groups through one host-read slot, 200 cycles per slot and 1,000 cycles) | none early, 27,621 cycles, no watchdog; 112,581 cycles on the RTL before the move | `make test` (`test_recovery_slots_wait_for_room`) |
| Cache-read chain with one host-read slot while a slowed failing read of another die holds the one recovery slot, middle page's codeword failing level 2 | the chain gives way to the sweep and reads a page again, both failed reads UNCORRECTABLE, the other 23 reads correct | passed; chain reads answered in 66,672 cycles, the other die's read returned 20,611 cycles after the last of them | `make test` (`test_chain_gives_way_to_recovery`) |
| Three anf_ms decoders under a burst that fills all 8 recovery contexts at full size, 20 iterations each | level-2 bound of one read, 19,040 cycles | last result 14,711 cycles after the burst | `make long` (`dv/unit/recov/test_recov.py::test_recov_full`) |
| Two anf_ms decoders under a burst of 4 recovery contexts at CI size, 20 iterations each | 19,040 cycles | last result 9,829 cycles after the burst | `make test` (`dv/unit/recov`, `test_decoder_load`) |
| Steady writes over three turns of a four-superblock pool, throttle checked on every cycle of the free count | free count never below the reserve | 1,584 writes in 8,177,198 cycles, 9 host and 4 GC takes, 11 victims erased, free count never below 1 | `make long` (`test_gc_steady_writes_long`) |
| Release run, one full-size instance, 70/30 mix with trims, flushes, GC and corrupt codewords, invariants after every phase | every invariant holds, no victim parked | 1,803 mix commands (1,256 reads, 435 writes, 86 trims, 23 flushes), 2,331 commands in all, 2,564,064 cycles from reset, 1,619 s; every invariant held after every phase, 3,040 reads checked against the model, 4,340 AXI chunks checked against their media CRC, level 2, sweep, soft re-read and rebuild 32 attempts each, 32 of 32 rebuilt, 0 uncorrectable events, 4 victims erased and 0 parked | `make release` (`test_release_mix`) |
| Release run, pair of full-size instances behind the page router, from zeros and from random start values | every invariant holds on both | each run 404 mix commands (293 reads, 94 writes, 8 trims, 5 flushes), 851 commands in all, 584,722 cycles from reset; from zeros 1,320 s and from random start values 1,173 s, both passed; on each instance level 2, sweep, soft re-read and rebuild 4 attempts each, 4 of 4 rebuilt, 0 uncorrectable events, `VALID_CNT` of all 4,096 superblocks equal to the map population; no GC victim in this run | `make release` (`test_release_pair`, `test_release_pair_random`) |
| Line and branch coverage of the shipped RTL over the whole suite, and the plan's 60 cover points | 90% of lines and of branches, every point hit | whole suite on an earlier landing's starting tree (commit bd84805, 193 tests passed, 154 simulations), with the exclusions of `dv/coverage/exclusions.tsv`: 99.7% of lines (3,542 of 3,552), 98.0% of branches (2,933 of 2,993), 60 of 60 points hit. The RTL and tests changed since that tree were not run under coverage | `make coverage` (87 min with 2 workers, 10,253 s of processor time in the tests) |
| CI (`.ci/run`) on 2 cores, clean clone, empty HOME, `taskset -c 0,1`, `JOBS=2` | 30 minutes | 65.6 minutes (3,935 s) on commit 5e71bd5, every target passing: 197 tests (6,037 s of processor time), 28 planted faults killed and 1 proved equivalent (1,306 s of processor time), lint, elab and 6 proofs. The other six cores ran layouts and a synthesis meanwhile | `.ci/run` (known issue) |
| Formal proofs at small sizes | proved | staging slots (anf_stage_slots, 4 slots, two waiting requests per class, a grantable class always served, class counts and the order of moves to the recovery class) k-induction depth 8; exit CRC gate (anf_stage_outbuf) k-induction depth 16; map compare-and-swap (anf_map_set, 2 sets of 2 ways, 32 LPNs) bounded depth 5; hazard CAM search (anf_cmdq_cam, 64 entries) bounded depth 6; commit-stage release order (anf_cmdq_commit, 4 slots) k-induction depth 4; age scan of the die queues (anf_dsched_queues, 2 dies of 8 ops) k-induction depth 6; 102 s of processor time in all, 39 s for the slot proof | `make formal` (the commit proof at 8 slots in 113 to 125 s by `make formal-deep`) |
| Murphi message model | 5 minutes | 2,510,468 states in 146 s on a loaded machine | `make model` |
| Murphi pipeline model | 5 minutes | 251,158 states in 192 s on a loaded machine | `make model` |
| Worst setup slack at 1,667 ps, slow corner, before placement, per unit | 0 ps | units synthesized alone on their current RTL, full size, ports buffered: anf_dsched +92.1 (566,545 cells, worst hold +36.9), anf_enc +120.5 (222,135 cells), anf_alloc +163.2 (160,021 cells), anf_gc_move +330.0 (31,235 cells). Units whose RTL has not changed since the last `make synth`: anf_stage +23.7, anf_map +34.6, anf_gc +137.4, anf_bf +216.9, anf_recov against the anf_ms model +257.3, anf_ms +420.4, anf_chan +422.6 to +552.6 over the eight channels, anf_recov_rebuild +566.6, anf_regs +590.6 | `bash syn/synth.sh BUILD UNIT` for the changed units, `make synth` for the others |
| Whole block, worst setup slack at 1,667 ps, slow corner, before placement | 0 ps | not timed on this landing's RTL, whose glue has two new nets between units (anf_alloc to anf_gc_move, anf_enc to anf_dsched). The previous landing's RTL gave +179.6 ps in the hierarchical form (glue against the unit timing models), 0 failing endpoints, worst hold +34.6 ps; its flat form was not timed. No wires before placement, setup only | `make synth` (`sta_hier.txt`), known issue |
| Worst setup slack between connected units, hierarchical form (134 pairs; a pair above +567.9 ps may be unlisted) | 0 ps | previous landing's RTL, not timed again: no negative pair, lowest anf_map to anf_gc_move +179.6 (2 cells, `gc_rsp` into `map_rsp`), anf_dsched to the glue +189.7, anf_stage to anf_gc_move +235.0 | `make synth` (`sta_hier.txt`) |
| Layout of anf_read_arb at 1,667 ps, CI size | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | 1,115 instances, 0 unrouted nets, 0 DRC violations; WC setup +719.8, hold +11.0, recovery +1,147.8, removal +20.0; BC setup +874.6, hold +34.1, recovery +1,125.2, removal +53.9 ps (8 reset pins); 839 s on 2 threads; both netlists leave reset from X with every control output known | `PNR_CORES=2 make pnr PNR_UNITS=anf_read_arb`, `make netlist-xreset PNR_UNITS=anf_read_arb` |
| Layout of anf_regs at 1,667 ps, CI size | the same | 24,645 instances, 0 unrouted nets, 0 DRC violations; WC setup +490.9, hold +37.2, recovery +718.6, removal +37.2; BC setup +913.7, hold +33.0, recovery +940.9, removal +50.4 ps (3,824 reset pins); 4,804 s on 2 threads (detailed routing 3,740 s); both netlists leave reset from X with every control output known | `PNR_CORES=2 make pnr PNR_UNITS=anf_regs`, `make netlist-xreset PNR_UNITS=anf_regs` |
| Layout of anf_gc at 1,667 ps, CI size | the same | 27,368 instances, 0 unrouted nets, 0 DRC violations; WC setup +269.1, hold +10.0, recovery +585.5, removal +43.8; BC setup +698.0, hold +10.0, recovery +869.5, removal +45.5 ps (2,712 reset pins); 4,813 s on 2 threads (detailed routing 4,000 s); both netlists leave reset from X with every control output known | `PNR_CORES=2 make pnr PNR_UNITS=anf_gc`, `make netlist-xreset PNR_UNITS=anf_gc` |
| Layout of anf_chan at 1,667 ps, CI size, `CORE_UTILIZATION` 25 and `PLACE_DENSITY` 0.40 | the same | from a `make pnr` run of commit 657a658 on 8 cores, whose output gave only these anf_chan figures: WC setup +282.8, hold +69.3, recovery +700.4, removal +96.6; BC setup +726.9, hold +24.9, recovery +915.8, removal +65.4 ps; 0 unrouted nets, 0 DRC violations. That flow kept the platform's cells not to use (before the HB hold buffers were allowed), and this layout was not run again | `make pnr PNR_UNITS=anf_chan` |
| Layout of anf_dec_arb at 1,667 ps, CI size, 98 um die with pins on M4 to M7 | the same | 12,031 instances, 0 unrouted nets, 0 DRC violations; WC setup +140.9, hold +30.2, recovery +1,106.3, removal +30.2; BC setup +552.8, hold +40.7, recovery +1,117.4, removal +49.7 ps (26 reset pins); 3,287 s on 2 threads; both netlists leave reset from X with every control output known. Made before the HB hold buffers were allowed and before routes took turns, so not a run of the current `syn/pnr.sh` | `make pnr PNR_UNITS=anf_dec_arb`, `make netlist-xreset PNR_UNITS=anf_dec_arb` |
| Layout of anf_gc_move at 1,667 ps, CI size | the same | 34,083 instances, 0 unrouted nets, 0 DRC violations; WC setup +208.7, hold +65.3, recovery +628.8, removal +123.5; BC setup +742.1, hold +37.9, recovery +888.9, removal +66.4 ps (5,536 reset pins); 6,896 s on 2 threads (detailed routing 5,244 s, 9.3 GB); both netlists leave reset from X with every control output known. Made with the `syn/pnr.sh` of commit 657a658, so not a run of the current one | `make pnr PNR_UNITS=anf_gc_move`, `make netlist-xreset PNR_UNITS=anf_gc_move` |
| Layout of anf_dsched at 1,667 ps, `ANF_CFG_LAYOUT` | the same | 46,840 instances, 0 unrouted nets, 0 DRC violations; WC setup +71.1, hold +48.0, recovery +615.6, removal +135.0; BC setup +587.4, hold +22.5, recovery +900.0, removal +78.1 ps (1,742 reset pins); 16,669 s on 2 threads (detailed routing 13,805 s, about 11 GB, beside three other routes at first); both netlists leave reset from X with every control output known. Current flow except that routes did not yet take turns | `make pnr PNR_UNITS=anf_dsched`, `make netlist-xreset PNR_UNITS=anf_dsched` |

`make fer` uses an LLR table of 4 units per natural-log unit with `MS_OFFSET` at 2. A first definition that scaled the table to the full 6-bit range saturated the decoder's messages and failed the level-2 ratio (9.85), so firmware must keep table entries below 31.

### Streaming bus time and array reads by cause

The streaming runs sort every bus cycle of a channel, from its first page data word, into one cause, from the testbench's view of the PHY words, the dies' ready/busy lines, the die model's page loads and the AXI data write handshake (`dv/tb/anf_tb_phy_meter.sv`). Array reads are sorted from the die model's log. The tables below come from the previous landing's RTL on the threshold-voltage die model with the tests' firmware policy, over the whole windows up to the last read queued: `test_stream_windows_ci_size` (`make long`, CI size, 4 stripes) and `make stream-full` (full size, 4 stripes).

| Bus cycles, CI size | Channel 0 | Channel 1 |
|---|---|---|
| Data words | 183,327 (91.7%) | 185,024 (92.5%) |
| Command and address words | 648 (0.3%) | 335 (0.2%) |
| Timing gaps | 10,369 (5.2%) | 7,957 (4.0%) |
| Suspend stops | 0 | 0 |
| Page ready, AXI write held | 0 | 0 |
| Page ready, data out not started (staging slot, raw pool or decoder credit) | 4,909 (2.5%) | 5,551 (2.8%) |
| Page ready, data out paused | 126 (0.1%) | 16 (0.0%) |
| No page ready, a die busy | 621 (0.3%) | 1,117 (0.6%) |
| No page ready, no die busy | 0 | 0 |

| Array reads, CI size | Channel 0 | Channel 1 |
|---|---|---|
| Host page read, one plane | 4 | 0 |
| Host page read, two planes | 6 | 5 |
| Cache read | 35 | 37 |
| Host page read again after a give-way | 2 | 0 |
| Sweep offset read | 3 | 0 |
| Soft strobe | 2 | 0 |
| Rebuild peer read | 0 | 0 |
| GC read | 0 | 0 |

| Bus cycles, full size (8 windows) | ch0 | ch1 | ch2 | ch3 | ch4 | ch5 | ch6 | ch7 |
|---|---|---|---|---|---|---|---|---|
| Data words | 88.2% | 87.8% | 85.0% | 88.1% | 88.7% | 85.7% | 88.2% | 89.7% |
| Command and address words | 0.3% | 0.4% | 0.5% | 0.4% | 0.4% | 0.5% | 0.4% | 0.3% |
| Timing gaps | 6.7% | 7.0% | 8.1% | 7.1% | 7.1% | 7.6% | 6.8% | 6.3% |
| Page ready, data out not started | 4.7% | 4.3% | 3.7% | 4.1% | 3.5% | 3.9% | 4.4% | 3.4% |
| Page ready, data out paused | 0.1% | 0.5% | 0.3% | 0.3% | 0.4% | 0.5% | 0.2% | 0.4% |
| No page ready, a die busy | 0 | 0 | 2.3% | 0 | 0.0% | 1.8% | 0 | 0 |

Suspend stops, AXI write held and "no page ready, no die busy" were 0 on every channel.

| Array reads, full size | ch0 | ch1 | ch2 | ch3 | ch4 | ch5 | ch6 | ch7 |
|---|---|---|---|---|---|---|---|---|
| Host, one plane | 2 | 10 | 24 | 4 | 16 | 18 | 8 | 6 |
| Host, two planes | 45 | 40 | 29 | 36 | 24 | 34 | 41 | 30 |
| Cache read | 47 | 48 | 54 | 56 | 65 | 53 | 52 | 64 |
| Host page read again after a give-way | 3 | 7 | 14 | 5 | 8 | 8 | 3 | 3 |
| Sweep offset read | 10 | 10 | 25 | 10 | 21 | 9 | 10 | 6 |
| Soft strobe | 9 | 5 | 21 | 8 | 21 | 7 | 8 | 3 |
| Rebuild peer read | 0 | 0 | 12 | 0 | 0 | 6 | 0 | 0 |
| GC read | 0 | 0 | 0 | 0 | 0 | 0 | 0 | 0 |

At full size the first three windows of every channel reach 85.5% to 94.2%. From about cycle 1,550,000 the timing gaps grow, and in the last window before the last read is queued they take 13.6% to 17.3% of every channel, with data outs not started at 3.5% to 6.3%, so every channel falls to 75.3% to 81.0% there. Channels 2 and 5 also lose up to 14.3% of a window to a die busy with recovery reads. The "rebuild peer read" row counts the reads of a second codeword that failed at the same position on another die, because no rebuild ran.

## Known issues

These do not fail CI. Each failing test is marked xfail (or `expect_fail` in a cocotb unit test) with its reason in its test file.

Die scheduling and channel:
- A die whose reset times out is sent its next FFh only once the operation it is failing has ended, so for a program the FFh can come as late as the drop of its 96 codewords, which the encoder paces. When ready/busy rises in the cycle in which the reset timer lapses, the die can get one more FFh and event, sent to a die that is already ready.
- The die-timeout, program-failure and erase-failure events of all dies are ORed into one pulse each, so two dies that time out or fail in the same cycle are counted once.
- A second XOR-out job for a channel waits at the die scheduler's job input until the first job's pass has been folded into the accumulator, so other jobs of that channel wait behind it for the length of a pass.
- A host data out that waits for staging gives way to a queued recovery read at once, and to a queued GC read after it has waited 127 cycles for its slot, whether or not anf_stage has taken its request. Its unsent reads go back to the head of their queue. Grants carry their class, so a host grant that arrives during the GC read is kept for the op it was asked for, which is the first host op popped when the page is read again. No slot is returned to anf_stage. A queued host read never takes the die, because it needs the same class of slot and the handed-back reads would go ahead of it. A host group whose page read timed out does not give way.
- A grant kept across a give-way is left out of its channel's host-read share until the die pops the host op it belongs to, so the other dies of the channel keep streaming while that die serves a whole sweep (without this a channel fell to about 2% busy for over a million cycles at full size). A channel can therefore hold one slot above its share for each such die. This changes the share rule of the specification, which now says so.
- A failed codeword's host-read slot now moves to the recovery class when that class has room (`STAGE_MIN.RECOV`, or a shared slot), and otherwise waits and moves oldest first, which changes the specification's staging rule (it says so now). A die in recovery still keeps a host grant that it received before a give-way for the whole recovery (over 500,000 cycles per sweep at full size), and with the reset `STAGE_MIN` values only 8 slots can be in the recovery class at once, so further codewords in recovery hold host-read slots. `test_recovery_slots_leave_host_class` and `test_recovery_slots_wait_for_room` failed on the RTL before the move (147,594 and 112,581 cycles against bounds of 56,935 and 35,088) and pass after it. `test_chain_gives_way_to_recovery` now fills the one recovery slot with a slowed failing read on another die, because otherwise the failed slot moves and the chain never waits for staging. The move into a shared slot and the rule that GC slots do not move are checked only by the stage unit test and the slot proof, not at the top level.
- A die's host group gives way to each recovery read of the same die at a slot boundary, also when host-read staging is far from full. In `test_recovery_reads_first_in_order` (16 host-read slots) page 2 of die 2 was read from the array three times for its eight slots. The specification states the give-way only for a data out that waits for staging, and does not say whether a grant in flight counts as waiting.
- Recovery reads enter anf_dsched through a port that the testbench's arrival probe does not tap, so the share tests time recovery reads from their first set features on `phy_tx`, and bound the give-way from the failed codeword's last word. `test_share_other_dies_during_sweep` catches neighbours that stall until the recovery ends, not a smaller slowdown (bound 71,851 cycles, measured 23,164).
- anf_bf_pool takes a channel's next descriptor only after the previous codeword's fill has finished, so once the receive credits run out a streaming channel sends one codeword per 289 cycles, one idle bus cycle per codeword (about 0.35%).
- The bit-exact level-1 model run alone on 1,000 codewords with independent 0.3% errors left 21 unconverged at 16 iterations (4.61 iterations on average), against 0 of 1,000 level-1 failures in `make bf-stream`. Whether that model run applied delivery at the iteration limit on a passing CRC and tag was not checked, so the difference is unexplained.
- Between GC groups, a die whose host data out waits for staging reads the handed-back host page again and waits 127 cycles before the next GC group, because host reads go before GC reads. `test_chain_gives_way_to_gc` relocates its 48-slot victim 40,057 cycles after GC start (bound 128,260) and erases it 50,521 cycles after AW is released (bound 63,105). While AW is held, the victim is relocated but not erased, because host reads that looked up their PPAs before the epoch advance wait for staging and the erase guard waits for their data outs. Both bounds of that test and of `test_gc_under_host_read_minimum` include allowances of 2,000 cycles per GC group and 10,000 per victim for decode, lookup, victim selection and epoch steps, which the specification does not bound.
- `make stream-full` fails at full size on its busy share and last-beat latency. With the test's firmware policy for unshifted pages, a 4-stripe run reads 8 windows per channel with 0 UNCORRECTABLE reads and no stall. The first three windows reach 85.5% to 94.2%, but from about cycle 1,550,000 the timing gaps grow on every channel, to 13.6% to 17.3% of the last window, and the lowest windows are 70.6% to 81.0%. The cause of that growth was not found (a guess is that the dies of a channel fall out of step as the page order per die spreads, so more transfers change die). The largest causes after it are data outs not started for staging (3.4% to 4.7%) and dies busy with recovery reads (up to 14.3% of a window on channels 2 and 5). 202 codewords decoded at level 1 within 8 iterations took over 200 cycles from last beat to AXI, which was not investigated. Two earlier landings' attempts and this one are listed in Measured results.
- `test_stream_windows_ci_size` (`make long`) passes with the channel's column-gap change and the test's firmware policy, by a small margin (90.5% and 91.4%) and with only two whole windows per channel at CI size. The policy sets `STAGE_MIN` to 16 host read and 1 for each other class and a 2-step sweep centred on the expected shift of 0, for a read-only stream of unshifted pages. With the reset `STAGE_MIN` values each channel's host-read share is 2 slots, and the windows were not measured that way.
- At CI size the bus, not the dies, sets the pace. The 31h of the die whose page has just ended now goes inside the next die's T_CCS gap, and that die's first codeword waits for its frame phase. Each page then pays its two column changes and one frame alignment, about 576 idle cycles, which the specification's ONFI timing rules require. On the binary-symmetric model the 4-stripe timing gaps fell from 5.9% and 6.0% to 3.7% and 4.0% of the windows. A page read, erase, resume or reset of another die may also go inside that gap, so `test_read_command_reach` fell to 368 to 840 cycles.
- At full size the op pool (1,016 ops) and the command queue (1,024 slots) hold about 16 reads per die, which is two pages, so the next page of a die is often only partly queued when the die reads it, and its other plane's reads then need an array read of their own. Opening every host group with both planes in its mask was built and run: at full size with one stripe it brought host reads to 0.53 array reads per page of one plane, but recovery (sweep and rebuild peer reads, 318 of 515 array reads) kept the total at 1.295 per page, and every host page read would then hold its channel for the multi-plane `DBSY` gap (660 cycles at reset values), about 45% more bus time for random 4 KiB reads (estimated, not measured). It was not landed, so the design reads a page on both planes only when reads of both are queued.
- The streaming runs' meter cannot tell a staging slot from raw-pool space or a decoder credit, and the runs leave the AXI stall model off. A host data out that pauses after its first codeword is counted as no page ready, as a recovery read is. The array-read split is a heuristic: a fresh level-2 read counts as a sweep read, and reads with no data out count as host reads by plane count. The window end (last read queued) comes from the die scheduler's intake handshake inside the design, and is used only to choose which whole windows are added up.
- The reset `SWEEP_OFFSETS` (steps 0 to 15 upward, 0.3 per step against levels at plus and minus 1) cannot find the valley of an unshifted page on the threshold-voltage die model, so a sweep of such a page costs 17 array reads for nothing.
- About 0.2% of codewords fail level 1 at 0.3% on the threshold-voltage die model (50 of 24,192 in the full-size run, with 24 to 48 raw bit errors), and the bit-exact level-1 model fails on each of them, so this is the decoder's failure floor and not a test artefact. `make bf-stream`'s 1,000 codewords hold only about two such failures. With a 2-step sweep at the expected shift the sweep delivers none of them (0 of 33) and the soft re-read delivers all 33, so the sweep's array reads are spent for nothing on unshifted pages.
- The die model draws each cell's noise once per program, so a read again at the same level returns the same bits and never changes a decode outcome.
- The reset value of `RESUME_WINDOW` (60,000 cycles) covers the specified minimum with the reset timing values (55,252 cycles at full size, 50,624 at CI size). It does not cover the full-size minimum with offset reads (69,805 cycles), so firmware that reads with offsets or raises the `ONFI_TIMING` gaps must raise it. The read-wait tests run at the minimum. The suspend tests of `test_sched_blackbox.py` run at 34,000 and 8,000 and check no read wait.
- A read waits in the pool's intake while a service request of its die is in flight. No test showed it holding a read up.
- anf_stage meets 1,667 ps by only 23.7 ps with buffered ports, on a path from the `dec_result` port into the fetch engine. The move of failed host-read slots added a path from a release through the waiting slots' age ranks (+105.7 ps in the per-unit run before the port buffers).
- A die forgets the block in which it failed a program only when the same stream pops a job of another block. If firmware unfreezes the die and the block is opened again, its first jobs there are discarded and written again, and each adds an unneeded grown defect.
- The single-instance top-level testbench drives `rst_n` low at time zero without an edge, so a flop whose reset input starts at 0 keeps its random start value until the first clock edge, and a random-start run can sample random state once. The release pair avoids this with a reset edge driven before the clock starts.

Recovery:
- anf_recov has one anf_ms for every three recovery contexts (3 at full size, 2 at CI size), and results of different contexts reach staging in the order their decodes finish.
- The anf_ms timing model was about 58 ps optimistic on its inputs before the unit ports were buffered, because `in_valid` fanned out to 772 pins inside anf_ms. It now drives its port buffer, and the difference was not measured again.
- Queuing every offset read of a sweep at once did not shorten recovery at the top level: 15 reads of 12 codewords on one die took 254,909 cycles against 249,717 before, because the reads wait on the one die.
- A 16-step window wider than the cell distributions can put the valley at its edge, so firmware should centre `SWEEP_OFFSETS` steps on the expected shift.
- An open-stripe rebuild waits at most `REBUILD_WAIT` for its peers' programs, counted in 512-cycle retries, so it fails up to 1,024 cycles later. At the top level a stripe cannot close within one retry period, so `test_rebuild_open_stripe_closes` holds the rebuild's retry timer at zero through a writable testbench signal.
- Level 2 on hard reads corrects little on this code: the floating-point min-sum model reaches a 1% frame error rate at a crossover of only 0.14%. Delivery at the level-1 iteration limit on a passing CRC and tag keeps level 2 rare at 0.3%, and the soft re-read carries higher error rates.
- The 24 codewords of `test_soft_reread_page_long` (`make long`) take 158 s of processor time for 643,781 cycles, and the 8 of the CI form 59 s. Their array reads are all on one die, about 2,560 cycles each, so the die and not the decoders sets the longest read.

Allocation and GC:
- A FLUSH is taken only when no host write waits in the stream's request path, so under a continuous write stream it waits for the first gap. The wordlines fill meanwhile, so no write waits longer for it.
- The first slot of a stripe waits a few cycles while a grown defect of its superblock is being recorded, and a grown defect accepted while the next stripe holds no slot makes the stream pick that stripe's members again (one mod step, about one cycle per wordline address bit).
- When two data members of a stripe fail, whether the stripe that the rewritten slots open excludes the second die depends on whether its grown defect is recorded before that stripe's first slot. If it is recorded later, the second die can be that stripe's parity die, and the stripe then has no parity, as the specification allows. No top-level test covers two failing members; the designer's own run of that case passed. The failed-member tests estimate the order of the two program reports from the die model's busy times, because the testbench does not decode status reads.
- `BUS_ERROR` counts the OR of write-fetch and read-return errors of the data port, so two in the same cycle count once, and a write-fetch error counts once for each 4 KiB slot.
- The specification gives no rate for the XOR-out pass and no bound for status reads, job release, map updates and the erase guard. The bounds of `test_gc_pad_after_program_fail` (36 cycles per codeword of the pass and 6,000 cycles before the erase) and of the FLUSH tests (2,000 cycles per program and 2,000 for the response) are the tests' own allowances, with margins of about 1,100 cycles (`test_flush_opens_superblock`) and 3,400 cycles (`test_flush_opens_stripe`).
- A failed XOR-out refetch marks its whole stripe without parity, although the parity is wrong only at the four codeword positions of the failed slot, so a rebuild at any other position of that stripe now fails where it could have succeeded.
- Only 16 closed stripes without parity are kept. Beyond that, a rebuild through such a stripe reads its peers and fails its CRC (the read still returns UNCORRECTABLE). The marks are not in a table window, so a restore after reset loses them.
- While the grown-defect table is full, each discarded queued job of the failed die counts as a further failure, so the no-parity event and `GROWN_FULL` repeat, although the specification reports each program failure that leaves a stripe without parity once. Firmware has no control that forces a superblock's erase, so the `GROWN_FULL` guidance can only be to keep GC running.
- No-parity events waiting in anf_alloc and read counts waiting in the GC tallies are not dropped at an erase. Neither can cross an erase, because completions wait on the no-parity event and the erase guard finishes every read first.
- `test_refresh_flag_dropped_at_erase` passes on the RTL before the fix as well, because from the ports alone the victim's own GC reads set its flag long before its erase. A flag still queued at the erase is reached only by the GC unit test `queued_flags_dropped_at_erase`.
- Once, without a 1,000-cycle pause after two `SB_STATE` writes through the table window, GC took superblock 0 (score 1) ahead of superblock 15 (score 0) about 40 cycles after the second write, although a table write is complete when its access ends. The cause was not found, and the test keeps the pause.
- anf_gc: GC selects victims only while `CTRL.INTAKE_ENABLE` is 1. `GC_STATUS` shows the newer victim while the older one is still erasing.
- The release runs are sized for a loaded machine (about 1,000 to 1,500 cycles per second), use the short die timing profile and narrow superblocks to one die per channel. During a phase only the superblocks used so far have their `VALID_CNT` checked, and all 4,096 are checked at the end. The pair runs no GC victim.

Synthesis and layout:
- The unit runs now buffer every unit port (`buffer_ports` with BUFx2, before `repair_design`), so each unit model's input pins carry one buffer (at most 0.51 fF) and the glue can time a net between units whole. Before, the anf_regs outputs drove up to 983 fF of unbuffered unit pins and the hierarchical form missed by 17,984 ps. The 23-cell anf_map to anf_gc_move path of the old flat form was the same wire load (785 fF on `map_rsp[36]`), not logic depth, and needed no register stage. The anf_dsched to anf_gc path was logic depth on both sides: host and GC reads now wait one cycle in a register ahead of the GC read tally. The hierarchical form met 1,667 ps (+179.6 ps) on the previous landing's RTL. Neither form was timed on this landing's RTL, whose glue has two new nets between units, and the flat form (about 45 minutes and 9 GB) has never been timed since the port buffers, so there is no whole-block figure for this RTL.
- A unit pair is listed in the OpenSTA report only when it shows up among the worst 5,000 endpoints of each clock group or among the paths through a unit's pins. The report gives the slack above which a pair may be missing.
- anf_recov is synthesized with anf_ms as a blackbox and timed against the anf_ms model, in `make synth` as in a unit run, because anf_recov as one Yosys run does not finish. The flat form reads the anf_ms netlist in its place.
- `make pnr` does not pass, and it was not run whole on the final `syn/pnr.sh`. Each unit was laid out or tried on its own, with these results:
  - Passing on earlier flows: anf_dec_arb and anf_gc_move in this landing, anf_chan in a run of commit 657a658, and anf_read_arb, anf_regs and anf_gc in the previous landing (Measured results). Each of those runs kept the platform's list of cells not to use, so none is a run of the current flow, which allows the HB hold buffers. None was run again after that change.
  - anf_recov_rebuild (37,585 cells, CI size): with the platform's list, its hold repair after clock tree synthesis stopped at the buffer limit with -239.6 ps left (RSZ-0060). With the HB cells it passed clock tree synthesis (281 hold buffers, +0.003 ps) and global routing, and its detailed routing was killed for memory at 9.4 GB while three other units routed. It was not routed again.
  - anf_map (37,798 cells at `ANF_CFG_LAYOUT`): through global routing, then detailed routing killed for memory at 11.2 GB in the same run. Not routed again.
  - anf_alloc (45,570 cells at `ANF_CFG_LAYOUT`): through global routing, then detailed routing killed for memory at 14.4 GB in the first pass (7,768 violations open at 90%). Not routed again.
  - anf_dsched (47,229 cells at `ANF_CFG_LAYOUT`) passes on the current flow with the HB hold buffers, from a run before routes took turns (Measured results).
  - anf_cmdq (94,276 cells at `ANF_CFG_LAYOUT`, 242,290 at CI size), anf_stage (85,174 at CI size), anf_enc (158,944 at CI size), anf_bf and anf_recov (not counted): not run. At two threads a layout of 40,000 cells took two to three hours here, so these would take far longer, and none has a smaller configuration below 40,000 cells (anf_stage, anf_enc, anf_bf and anf_recov are sized by their datapaths).
  - The glue of slices and synchronizers is not laid out on its own.
- Detailed routing needs 9 to 14 GB per unit, so on a machine of 24 GB `syn/pnr.sh` routes one unit at a time. The routes were killed before that change, and the route slots have not yet carried a whole run.
- `ANF_CFG_LAYOUT` is used only by the layouts. No test or netlist run simulates a unit at that size.
- `make netlist-xreset` cannot check a unit whose netlist holds RAM tiles: the platform's models of the tiles do not parse in Icarus (a specify path on a vector output), and they drive X on the read data while the read enable is low, where the RAM wrappers expect the data to hold.
- The release of reset is timed only in the layouts, from each unit's `rst_n` port (500 ps maximum and 30 ps minimum input delay for the synchronizer flop and the top-level reset tree) to every reset pin of the unit. It is not timed for any unit that was not laid out, nor before placement (`syn/timing.tcl`, `syn/sta.tcl`), and the wire from `anf_rst_sync` to each unit is covered only by that port budget. Removal margins are thin (+20.0 ps at WC on anf_read_arb).
- anf_chan routes only at `CORE_UTILIZATION` 25 and `PLACE_DENSITY` 0.40.
- The port budgets of `syn/constraint.sdc` take the neighbours' clock as 55 ps after the `clk` port, just below the earliest flop clock of the anf_read_arb layout (57.6 ps at the fast corner). Skew between the neighbours' clock and the block's own clock tree is not modelled.
- `make netlist-rw` runs `test_rw_basic` on the CI-size top in Verilator with channel 0 replaced by the synthesized anf_chan netlist (Icarus cannot run the DPI-C testbench), and passes.
- anf_map meets timing by only 19.6 ps. Synthesis uses `SYNTH_ARGS = -noabc -noshare`, because resource sharing stalled anf_bf for over 40 minutes.
- The 16 lost-stripe entries of anf_alloc_stripe add about 370 flops, and the failed-block record of every die about 30 flops (about 1,900 at full size).

Verification and CI:
- `make stream-full`, `make release`, `make coverage` and the long tests were not run on this landing's RTL. Their figures in Measured results come from earlier landings, as each row says.
- The test command misses the requirements' aim of half an hour for CI. On 2 cores (`taskset -c 0,1`, `JOBS=2`, clean clone, empty HOME) `.ci/run` of commit 5e71bd5 took 65.6 minutes, with the tests at 6,037 s of processor time, the planted faults at 1,306 s and lint, elab and the proofs in parallel with them. On 6 of the 8 cores (`taskset -c 2-7`, clean clone, empty HOME), beside a layout on the other two, `.ci/run` of commit c0636b6 (the current RTL and tests) passed every target in about 20 minutes (the tests 1,194 s, the planted faults 443 s); that run was not repeated on 2 cores. About 80% of a top-level test's processor time is spent in the Verilator model, a third of it in the two anf_ms and two anf_bf_dec instances, which are evaluated every cycle even when idle, and one GC victim of 18 live slots takes about 250,000 cycles, so the remaining cuts would need a smaller CI-size decoder set or shorter GC cases. Tests marked long run only in `make long`.
- The whole-suite `make coverage` ran on this landing's starting tree, not on its final tree, so the staging move to the recovery class, the channel's short commands inside the column change gap and the register ahead of the GC read tally are not in its figures. 10 lines and 60 branches stay unhit (`build/coverage/report/missed.txt` lists them), among them level-1 preemption after iteration 8, a full confirm iteration of anf_ms (line 251), lines of anf_chan_seq and anf_dsched_die, and table-port handshake arms of anf_alloc (about 20) and anf_gc (9). No new test was written for them in this landing.
- Verilator 5.052 never counts a case item or `if` arm whose statement is a `return`, so five exclusion rows (in anf_alloc_window, anf_chan_seq and anf_stage_out) stand for a gap in the measurement, not for unreachable code.
- `cov_mshr_merge` could not be hit before, because anf_map_set defines `miss` without `mshr_hit`. It now covers the MSHR join list. `test_random_mix` never hit `cov_cam_full` and `cov_slots_full`; `test_slots_full` reaches both with trims queued behind a write held at the fill timeout.
- The `anf_crc_pkg` functions `crc32_step256` and `crc32_step96` have no caller in `rtl/`, and are excluded from coverage.
- A grown defect that leaves an open superblock with one good die closes it (anf_alloc_stream needs two members), which `test_superblock_below_minimum` checks. The specification does not state it.
- `test_superblock_below_minimum` simulates for about 36 s, above the 30 s aim for a new CI test, because it waits about 36,000 cycles for the failed program.
- `test_program_fail_queued_jobs` (about 128 s of processor time, two wordlines being the least for its case) is the heaviest CI test without a shorter form. The CI form of `test_stripe_frozen_bad_row` reads stripe 0 back once after the `BAD_DIE` write and leaves out the final read-back, which the long form keeps.
- The verification plan and review rows of `test_stripe_frozen_bad_row` describe a die timeout followed by rebuilds, GC, erase and reuse, but the test writes `BAD_DIE` through the table window, reads stripe 0 back, writes stripe 1 and checks its members and parity, with no die timeout, rebuild, GC or erase. The plan says `test_gc_basic` overwrites until GC runs, but the test restores closed superblocks and starts GC through the watermark.
- The formal proofs of the hazard CAM search (depth 6) and the map compare-and-swap (depth 5) are bounded. Runs at depths 8 and 6 did not finish within 5 minutes, and a k-induction of the CAM search with state invariants did not finish within 15 minutes.
- The age proof covers the scan of the die queues: every GC head is read within one pass, a head past its limit is flagged two cycles after its read, and the flag stays until the head leaves. That a group's stamp holds its opening time is not proved, so the full bound is checked only in simulation (`aged_in_time` in `dv/tb/anf_tb_props.sv`), as is `aged_read_first`. Runs with 4 dies did not finish within 8 minutes.
- The ownership check of `anf_tb_props_cas` follows only pages mapped by swaps, so a map table that a test loads before intake is not checked until its entries are swapped.
- Planted faults: the table has 30 rows (16 in control logic, 14 in data). Fault 17 is proved equivalent with eqy, and fault 41 is waived with its reason (equivalent by reading, not proved, because eqy compares the write enables, which differ). CI does not run fault 41, and says so in its log, because a waived survivor cannot fail the run; `make mutants-all` still runs it against the whole of `test_ms`. Each fault runs only the test that killed it. Faults 40 and 43 now run `test_level2_directed` (each killed in about 50 s of simulation), so CI no longer builds the recovery testbench from the fault copy. No faster killer was found for faults 2 (`test_gc_restored_written`, about 220 s), 9 (about 100 s, killed by the cycle watchdog) and 13 (the CI form of `test_parity_die_fail_open_stripe`, about 250 s), among `test_alloc_sb_ci`, `test_refresh_errors_zero`, `test_cmdq_ports`, `test_invalid_command`, `test_unmapped_read`, `test_rebuild_grown_full_no_parity` and `test_program_fail_mid_stripe`.
- anf_top and the generated anf_ldpc_pkg are not split. No other file is past about 600 lines of logic.
- Only the slot allocator of anf_stage has a unit testbench (`dv/unit/stage`). Its encoder port rate of 32 cycles per codeword was measured with a probe that is not in the repository.
- The latency probe of `test_read_stream_throughput` matches only codewords of data outs that start with a column change, 335 of the run's codewords. The design-state lines of the streaming runs read signals inside the design, and are skipped with the reason in the log when a signal is missing (at CI size they are skipped unless the build includes the probe's control file). No figure or check reads them.
- The Murphi models leave out several ways and sets, AXI errors, reset and backpressure, and the message model was cut to 3 host commands and 1 GC victim to finish within five minutes (`dv/murphi`). The clean walk's share of pipeline slots is not in the message model.
- `make fer` uses an LLR scale chosen after a first run with a saturating table failed its level-2 ratio.
