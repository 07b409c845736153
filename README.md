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

`make coverage` runs the same tests as `make test` on a build with line and branch coverage and is meant to replace `test` in this command, so that CI runs the suite once. It is outside CI for now, because it has not yet run over the whole suite (see the known issues). Its line and branch shares are held to 90% unless you set `COVERAGE_ENFORCE=0`, and cover points are held in every case: an unhit point fails unless `dv/coverage/exclusions.tsv` waives it with a reason.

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
| `make mutants` | Every planted fault of `dv/mutants/mutants.tsv`, each run against its test, and eqy proofs of the faults listed as equivalent |
| `make long` | Every test marked long (the targets below and the long unit runs), outside CI |
| `make bf-stream` | Level-1 streaming run, eight channels at full size, 1,000 codewords at 0.3%, outside CI |
| `make ms-long` | Min-sum decoder against its bit-exact model on 2,000 codewords, outside CI |
| `make stream-full` | Streaming reads on the full-size top level, outside CI |
| `make fer` | Frame error rates of the fixed-point and floating-point min-sum models on 10,000 codewords, outside CI |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make release` | The full-size release runs, one instance with GC and a pair of instances behind the page router, the pair once from zeros and once from random start values, outside CI |
| `make synth` | ASAP7 synthesis of the full-size design unit by unit (each unit with a buffered netlist and a timing model), then OpenSTA timing of the assembled block in hierarchical form (glue against the unit models) and flat form, each report checked by `syn/sta_check.py` (`syn/synth_top.sh`), outside CI |
| `make pnr` | ASAP7 layout of the units in `PNR_UNITS` (anf_read_arb and anf_chan) at CI size from the one config and SDC, one at a time behind a memory check, with the report check of `syn/pnr_check.py`, outside CI |
| `make netlist-rw`, `make netlist-xreset` | `test_rw_basic` with the channel netlist of the layout build in place of channel 0, and the X-start reset check of the synthesized and routed netlists of `PNR_UNITS` in Icarus, outside CI |

## Features

Each line names what was run. Unit tests run in `make test` with assertions on.

| Unit | What works | Shown by |
|---|---|---|
| anf_cmdq | READ, WRITE, TRIM, FLUSH with 1,024 slots, the 1,024-entry hazard CAM with per-LPN commit order, INVALID for out-of-range LPNs and unknown opcodes, per-epoch read counts | top-level tests |
| anf_map | 4-way write-back cache, 32 merging MSHRs with arrival-order replay, write-back buffer, compare-and-swap with valid-count pairs, epoch stamping, clean walk, fatal AXI errors | `dv/unit/map`, `make model` |
| anf_alloc | Host and GC streams, stripes with recorded members and parity die, parity placeholders, padding at fill timeout and FLUSH, free pool and watermarks, frozen bad-die rows with a pending row (program and read timeouts included), grown defects and XOR-out jobs, failed parity programs recorded as grown defects, dropped parity jobs and no-parity events, superblock state, WRITTEN and uncommitted counts for GC, victim erases, stripe record queries with the programmed members and accumulator of an open stripe, an erase forwarded into a pending-row update that reads the row in the same cycle, dies marked during an erase placed in the new frozen row, the superblock of a failed XOR-out refetch flagged for refresh and its stripe marked without parity in the stripe record, queued programs of a failed die in the failed block discarded and written again elsewhere, stripes sealed by a full grown-defect table kept marked without parity after they close (16 entries) with the `GROWN_FULL` interrupt | top-level tests (`test_stripe_order_two_streams`, `test_bad_die_table`, `test_stripe_frozen_bad_row`, `test_gc_read_timeout`), `dv/unit/recov` (`test_alloc_stripe_ci`), `dv/unit/alloc`, `test_xor_out_refetch_fail`, `test_parity_die_fail_open_stripe`, `test_no_parity_rebuild`, `test_program_fail_queued_jobs`, `test_rebuild_refetch_no_parity`, `test_rebuild_grown_full_no_parity` |
| anf_gc | Valid, erase and read count tables with their windows, valid counts changed only by the map's swap pairs, a pipelined victim tree, GC start and stop at the watermarks, a refresh queue served first that holds each superblock once (read counts of every read, corrected bits unless `REFRESH_ERRORS` is 0, escalations, stripes without parity), refresh flags still queued at their superblock's erase dropped, the erase guard over map epochs, erases through anf_alloc overlapped with the next relocation, parking of victims with undecodable live slots, and relocation of live slots (GC reads, tag LPN lookups, moves through the GC stream, compare-and-swap commits, failed programs allocated again), host and recovery reads held back while the read-count merge queue is full, a GC stream that pads its own open die-wordline once every slot it holds waits for its program | `dv/unit/gc`, `dv/unit/gcmove`, `test_gc_top.py`, `test_gc_flow.py`, `test_map_ownership`, `test_gc_steady_writes` and `test_gc_steady_writes_long` (`make long`) |
| anf_dsched | Per-die queues with links and group fields in RAM, an intake of one read per cycle that compares a read only with its die's candidates (the open tail group of its class and the issued group), the read setting in the group key and recovery reads kept out of groups, joins of a host read into an issued group while its slot has not been popped, queue heads aged by a stamp scan, reads first with the age rule, multi-plane and cache reads, host-read staging slots asked for one at a time when the channel can take the data out, recovery reads of one codeword with a queue of their own, a host data out that waits for staging handing its unsent reads back to the head of its queue (through the pool's requeue port) for a recovery read at once and for a GC read after 127 cycles, whether or not its staging request was taken, with a host grant that arrives meanwhile kept for the read it was asked for, a cache-read chain ended with 3Fh before it gives way, timers and timeouts (failed reads go to recovery, failed programs to the program-failure path), start-up die resets, program and erase suspend with resume window and budget, short commands ahead of queued transfers, a data out stopped once for a suspend, a per-channel share of the host-read staging slots, read timeouts marked in the pending row, dropped parity jobs | `dv/unit/dsched`, `test_gc_top.py`, `test_sched_blackbox.py`, `test_staging.py` |
| anf_chan | ONFI NV-DDR3 command set with gaps from the timing registers, TLC program sequence, firmware opcode and feature table, read offsets, data out on the 288-cycle frame with slots of one page streamed without column changes, single-codeword recovery data outs, separate lanes for suspends and short commands ahead of queued transfers, a data out stopped between codewords for a suspend and continued with a column change | `dv/unit/chan`, `test_suspend_reach`, `test_read_command_reach` |
| anf_enc | Tag and CRC-32, randomizer, QC-LDPC encoding at 32 cycles per codeword, stripe accumulators with their member dies and a read port for the rebuild, parity codewords, XOR-out pass | `dv/unit/enc` against the Python encoder and zlib |
| anf_bf | Raw pool, two bit-flipping decoders with two banks each, a per-iteration flip threshold table, fixed rotations, yield after iteration 8, delivery at the iteration limit on a passing CRC and tag, level-1 failures handed to recovery with their raw rows | `dv/unit/bf`, bit-exact against `dv/models/ldpc_bf.py` on 300 codewords |
| anf_ms | Layered offset min-sum for levels 2 and 3, 6-bit messages, two circulants per cycle, 238 cycles per iteration, at most 20 iterations | `dv/unit/ms`, bit-exact against `dv/models/ldpc_ms.py` on 300 codewords |
| anf_recov | Recovery contexts, level 2 on the hard bits, read-level sweep, soft re-read with level 3, stripe rebuild of closed stripes (peers decoded at level 1, and at level 2 inside the owning context) and of open stripes from the encoder's accumulator, fresh reads when every context is busy, reads failed by a die timeout, every offset read of a sweep queued at once and folded in as it arrives, GC codewords rebuilt on their CRC and index, failed GC slots counted as uncorrectable events, LLR table, step counters, refresh flags, the rebuild wait limit (`REBUILD_WAIT`) on open-stripe rebuilds, an accumulator entry held until the rebuild has copied it, an LLR table that resets to the level-3 table | `dv/unit/recov`, `test_recovery.py`, `test_rebuild_wait_limit`, `test_rebuild_open_member_fails`, `test_rebuild_open_stripe_closes`, `test_soft_reread_page`, `test_gc_recovery.py`, `test_sched_blackbox.py` |
| anf_stage | 2,048 x 1,024-bit staging array with a round robin of four ports, whole-row decoder writes, slot classes with minimums, each class answered on its own with grants routed back by a tag and their class, codeword bursts on AXI, pipelined exit CRC with two output buffers in RAM, GC codeword results to the relocation, GC slots kept until their program passes, one CRC-32 module (`anf_crc`) of parameter width shared with anf_bf, anf_enc and anf_recov | top-level tests, `dv/unit/stage` (slot allocator), `dv/unit/crc` against zlib, `make formal` (slot allocator, exit CRC gate) |
| anf_regs | APB4 registers, policy, table windows, event counters, error log, interrupt (with `GROWN_FULL`) | `test_reset_values`, `test_register_header.py` |


## Measured results

The limits are the requirements' figures. Top-level figures come from the CI-size build (2 channels of 4 dies).

| Figure | Limit | Measured | Measured by |
|---|---|---|---|
| Command with a map hit to the READ command byte, idle die | 40 cycles | 24 cycles | `make test` (`test_clean_read_latency`) |
| Last channel beat to the codeword's AXI write, idle block, level 1 within 8 iterations | 200 cycles | 65 cycles (max over 64 codewords) | `make test` (`test_clean_read_latency`) |
| The same inside the streaming run, 0.3% raw bit error rate | 200 cycles | 193 cycles max, 97.1 mean | `make test` (`test_read_stream_throughput`) |
| Data-bus busy share per channel, streaming reads at 0.3% | at least 90% | 91.9% and 91.0% | `make test` (`test_read_stream_throughput`) |
| Reads returned UNCORRECTABLE in the streaming run | | 0 of 336 | `make test` (`test_read_stream_throughput`) |
| Array reads per page moved, streaming run | | 0.500 | `make test` (`test_read_stream_throughput`) |
| Average level-1 iterations, streaming run | about 6.8 | 4.12 | `make test` (`test_read_stream_throughput`) |
| Level-1 decoder load, eight channels at 0.3%, 1,000 codewords | at most 85% | 52.1%, 4.63 iterations on average | `make bf-stream` |
| Level-1 failures to recovery at 0.3% | | 0 of 1,000 | `make bf-stream` |
| Last beat to staging write, eight channels, within 8 iterations | | 205 cycles max, 69.0 mean over 951 codewords | `make bf-stream` |
| Encoder rate, back-to-back codewords | about 33 cycles | 32.0 cycles per codeword | `make test` (`dv/unit/enc`, `full_rate`) |
| Level-1 decoder RTL against the bit-exact model | 300 codewords | 300 matched | `make test` (`dv/unit/bf`) |
| Min-sum decoder RTL against the bit-exact model, levels 2 and 3 | 300 codewords | 300 matched (2,000 in `make ms-long`) | `make test` (`dv/unit/ms`) |
| Min-sum decode of a failing codeword at 20 iterations, first beat in to last beat out | | 4,878 cycles | `make test` (`dv/unit/ms`, `schedule_and_worst_case`) |
| Level-3 frame error rate, fixed point against floating point, 10,000 codewords at the float model's 1% point (sigma 0.444, hard bit error rate 1.22%) | 1.5 times | 1.10% against 1.01%, ratio 1.089 | `make fer` |
| Level-2 frame error rate, the same at crossover 0.00143 | | 0.68% against 0.68%, ratio 1.000 | `make fer` |
| Read wait at a die, saturating 70/30 mix with GC active, every host read of the run, `RESUME_WINDOW` at its specified minimum (50,624 cycles at CI size) | suspend latency + `RESUME_WINDOW` + one earlier read | every read of 208 within its bound, the closest 36,642 cycles against 50,684 | `make test` (`test_read_wait`) |
| The same over 3,000 commands | suspend latency + `RESUME_WINDOW` + one earlier read | every read of 2,109 within its bound, the closest 45,671 cycles against 50,684, the longest wait 71,304 cycles (its bound 86,621) | `make long` (`test_read_wait_long`) |
| Suspend reach, read for a programming die while three other dies of its channel stream data outs | 380 cycles (288 + T_RHW + 32) from the read's arrival in its die queue to the suspend opcode | 221, 72 and 76 cycles | `make test` (`test_suspend_reach`) |
| Page read command reach, idle die while other dies of its channel stream | 9,800 cycles | 1,232 to 1,474 cycles | `make test` (`test_read_command_reach`) |
| Data-bus busy share per channel in 100,000-cycle windows, streaming reads at CI size (4 stripes), until the last read is queued | at least 90% in every window | lowest window 94.0% and 91.3%, drain after the last read queued 165,403 and 211,295 cycles, 0 of 2,688 codewords over 200 cycles from last beat to AXI among those decoded at level 1 within 8 iterations (measured before this landing's die scheduler and channel changes) | `make long` (`test_stream_windows_ci_size`) |
| Data-bus busy share per channel, streaming reads at full size, 0.3%, in 100,000-cycle windows until the last read is queued | at least 90% in every window | lowest window per channel 81.9, 81.3, 82.8, 79.2, 77.8, 83.3, 83.9 and 81.9% (3 windows each), drain 1,286,992 to 1,287,601 cycles, 25.9% to 28.2% over the whole run, 0 of 3,024 reads UNCORRECTABLE, 1.233 array reads per page; measured on the RTL before this landing's staging changes | `make stream-full` (fails, known issue) |
| Last channel beat to AXI inside the full-size streaming run, level 1 within 8 iterations | 200 cycles | 95 codewords over 200 cycles (492 of 12,285 in all) | `make stream-full` (fails, known issue) |
| Longest recovery of a read, first level-1 failure to response, per deciding step (CI size) | bound from the reads and decodes of the steps | sweep 75,251 against 113,680; soft re-read 95,752 against 154,320; rebuild 57,092 against 233,040; out of steps 31,666 against 58,260 cycles | `make test` (`test_read_level_sweep`, `test_soft_reread`, `test_rebuild_closed_stripe`, `test_out_of_steps`) |
| Soft re-read of a shifted page at 1.00% raw bit error rate (sigma 0.43), 24 codewords, reset LLR table and strobe offsets | at least 95% recovered by level 3 | level 2 0 of 24, sweep 0 of 24, soft re-read 24 of 24, rebuild 0 of 0, floating-point model 24 of 24, longest read 605,309 cycles | `make test` (`test_soft_reread_page`) |
| Open-stripe rebuild whose peer program is held 80,000 cycles, `REBUILD_WAIT` 20,000 | 4 x 5,080 + 20,000 + 1,024 = 41,344 cycles | UNCORRECTABLE after 30,089 cycles of recovery, then 4 of 4 codewords rebuilt after the program | `make test` (`test_rebuild_wait_limit`) |
| Peer level-2 re-read that times out | | UNCORRECTABLE after 31,627 cycles, then 4 of 4 rebuilt | `make test` (`test_rebuild_peer_level2_timeout`) |
| Three anf_ms decoders under a burst that fills all 8 recovery contexts at full size, 20 iterations each | level-2 bound of one read, 19,040 cycles | last result 14,711 cycles after the burst | `make long` (`dv/unit/recov/test_recov.py::test_recov_full`) |
| Two anf_ms decoders under a burst of 4 recovery contexts at CI size, 20 iterations each | 19,040 cycles | last result 9,829 cycles after the burst | `make test` (`dv/unit/recov`, `test_decoder_load`) |
| Steady writes over three turns of a four-superblock pool, throttle checked on every cycle of the free count | free count never below the reserve | 1,584 writes in 8,177,198 cycles, 9 host and 4 GC takes, 11 victims erased, free count never below 1 | `make long` (`test_gc_steady_writes_long`) |
| Release run, one full-size instance, 70/30 mix with trims, flushes, GC and corrupt codewords, invariants after every phase | every invariant holds, no victim parked | 1,803 mix commands (2,324 in all), 2,591,288 cycles, 4,849 s on a loaded machine; every invariant held, 4,284 AXI chunks checked against their CRC, recovery level 2, sweep and soft 32 each, rebuild 26 of 32; 1 victim erased and 3 parked | `make release` (`test_release_mix`, fails, known issue) |
| Release run, pair of full-size instances behind the page router | every invariant holds on both | 404 mix commands plus 336 fill writes (851 in all), 562,722 cycles, 773 s; passed, 4 of 4 corrupt codewords rebuilt on each side | `make release` (`test_release_pair`) |
| Formal proofs at small sizes | proved | staging slots (anf_stage_slots, 4 slots, two waiting requests per class, a grantable class always served) k-induction depth 8; exit CRC gate (anf_stage_outbuf) k-induction depth 16; map compare-and-swap (anf_map_set, 2 sets of 2 ways, 32 LPNs) bounded depth 5; hazard CAM search (anf_cmdq_cam, 64 entries) bounded depth 6; commit-stage release order (anf_cmdq_commit, 4 slots) k-induction depth 4; age scan of the die queues (anf_dsched_queues, 2 dies of 8 ops) k-induction depth 6; 36 to 75 s of processor time | `make formal` (the commit proof at 8 slots in 113 to 125 s by `make formal-deep`) |
| Murphi message model | 5 minutes | 2,510,468 states in 146 s on a loaded machine | `make model` |
| Murphi pipeline model | 5 minutes | 251,158 states in 192 s on a loaded machine | `make model` |
| Worst setup slack at 1,667 ps, slow corner, before placement, per unit | 0 ps | anf_dsched as a whole -54.8 ps with the requeue port and before the parity release register (known issue), +59.2 ps on the previous landing (568,403 cells, 88,182.8 um2, 82,505 flops, 46 fakeregfile_128x64), anf_dsched_pool -11.0, anf_dsched_die +773.7 (before its last GC give-way change), anf_stage +205.7 (87,395 cells, 10,909 flops), anf_dsched_chan +27.6, anf_chan (channel 0) +522.6, anf_recov with one anf_ms +342.6 (before its last one-flop change and before the three decoders), anf_recov_merge +874.8, anf_recov_feed +781.8, anf_alloc_sb +309.8 (with the free count register), anf_gc_move +477.4, anf_recov_rebuild +566.6, With the port budgets of `syn/constraint.sdc`: anf_regs +631.1, anf_gc_move +452.9, anf_chan (channel 7) +532.6 ps. From earlier landings, not run again: anf_map +19.6, anf_stage +258.0, anf_bf +222.5, anf_cmdq +269.5, anf_alloc +271.7, anf_enc +299.4, anf_ms +420.4 ps | `bash syn/synth.sh DIR UNIT` (the per-unit form of `make synth`) |
| Unit netlists of the whole-design run (full size, anf_dsched as an empty shell there and taken from its own run) | | glue 340,574 cells, 75,458.5 um2, 68,231 flops, 88 fakeregfile_128x64; anf_bf 409,892 cells, 78,574.8 um2, 38,430 flops, 32 fakeregfile_128x64 and 207 fakeregfile_32x46; anf_recov 279,241 cells, 73,625.9 um2, 29,344 flops, 76 fakeregfile_128x64, 119 fakeregfile_32x46 and 36 fakeregfile_64x64; anf_enc 220,322 cells, 145,427.1 um2, 24,012 flops, 404 fakeregfile_128x64 and 32 fakeregfile_64x64; anf_map 215,003 cells, 200,265.0 um2, 18,934 flops, 640 fakeregfile_128x64; anf_gc 167,241 cells, 91,441.4 um2, 24,252 flops, 255 fakeregfile_128x64; anf_alloc 133,109 cells, 92,811.5 um2, 16,730 flops, 276 fakeregfile_128x64; anf_stage 78,452 cells, 102,132.6 um2, 9,188 flops, 32 fakeram7_256x256, 8 fakeregfile_128x64 and 23 fakeregfile_32x46; anf_recov_rebuild 53,987 cells, 11,370.5 um2, 7,491 flops, 16 fakeregfile_64x64; anf_gc_move 31,403 cells, 4,143.1 um2, 4,600 flops; anf_regs 21,028 cells, 2,902.4 um2, 3,681 flops; each anf_chan 11,188 to 11,908 cells, 1,668.5 to 1,687.2 um2, 2,199 flops. With anf_dsched (568,403 cells) the block comes to about 2.61 million cells, 0.98 mm2 and 345,000 flops. The runs took up to 4,503 s each (anf_bf) at a machine load of 20 to 35 | `ANF_STUB_UNITS=anf_dsched make synth`, figures by `syn/synth_report.py` |
| Layout of anf_read_arb at 1,667 ps | every net routed, no DRC violation, no negative slack at WC and BC | 1,115 instances, 0 unrouted nets, 0 DRC violations; WC setup +719.8, WC hold +11.0, BC setup +874.6, BC hold +34.1 ps; `syn/pnr_check.py` passes, and both netlists leave reset from X with every control output known | `make pnr PNR_UNITS=anf_read_arb`, `make netlist-xreset PNR_UNITS=anf_read_arb` |

`make fer` uses an LLR table of 4 units per natural-log unit with `MS_OFFSET` at 2. A first definition that scaled the table to the full 6-bit range saturated the decoder's messages and failed the level-2 ratio (9.85), so firmware must keep table entries below 31.

## Known issues

These do not fail CI. Each failing test is marked xfail (or `expect_fail` in a cocotb unit test) with its reason in its test file.

Die scheduling and channel:
- A host data out that waits for staging gives way to a queued recovery read at once, and hands its unsent reads back to the head of its queue to be read again. It gives way to a GC read only while its own staging request has not been taken by anf_stage, and only after 127 cycles, because a die tells its grants apart by the order of its requests. Before that rule a die that gave way while holding the only host slot stalled every GC request (`test_gc_under_host_read_minimum`). A queued host read never takes the die, because it needs the same class of slot and the handed-back reads would go ahead of it. A grant already asked for stays in the die for its read. A host group whose page read timed out does not give way. `test_stream_shifted_host_read_minimum` completes (168 reads in 1,494,607 cycles, against 272,962 for the same stream without shifted pages), and no test bounds that time.
- `test_chain_gives_way_to_gc` (`test_staging.py`, xfail): a cache-read chain whose data out waits for staging, with GC reads of a victim on its die and AXI held, does not let the victim finish within its bound (24 of 48 GC reads taken), because the chain's host request is already taken when the GC reads arrive.
- `make stream-full` (full size) misses 90% (lowest windows 77.8% to 83.9%, drain about 1.29 million cycles) and the 200-cycle last-beat bound, on the RTL before this landing's staging changes. It takes about 1 hour 46 minutes on a loaded machine and was not run on the landed RTL. At CI size, `test_stream_windows_ci_size` (`make long`) now fails: lowest windows 91.4% and 88.6%, drain 160,070 and 195,530 cycles, and 37 codewords over 200 cycles from last beat to AXI (none of them level 1 within 8 iterations), measured on the die side before its last GC give-way change. The figures were the same with the one-slot-at-a-time request taken out. Its die model is binary-symmetric, so the soft re-read gains nothing there.
- The reset value of `RESUME_WINDOW` (60,000 cycles) covers the specified minimum with the reset timing values (55,252 cycles at full size, 50,624 at CI size). It does not cover the full-size minimum with offset reads (69,805 cycles), so firmware that reads with offsets or raises the `ONFI_TIMING` gaps must raise it. The read-wait tests run at the minimum. The suspend tests of `test_sched_blackbox.py` run at 34,000 and 8,000 and check no read wait.
- The age scan marks a queue head as aged up to 3 x dies + 2 cycles after `AGE_LIMIT` (194 cycles at full size), plus one cycle for each program pop in that time, because the stamp RAM has one read port and the ready lookup after a pop borrows it.
- A read waits in the pool's intake while a service request of its die is in flight. No test showed it holding a read up.
- anf_dsched as a whole missed 1,667 ps by 54.8 ps on one path (the `parity_go` port through the pool's job lookup into its intake stage) on the die side and requeue port of this landing, before the parity release was registered ahead of the pool. That register was added after the run, and anf_dsched was not synthesized again before landing (about 70 minutes). anf_dsched_pool on its own misses by 11.0 ps on the same path from its own port budget. The +59.2 ps figure is for the previous landing.
- With random start-up values of every flop, `test_release_pair` has not been run since the pool's assertions were made to wait for a reset, so it still starts from zeros.

Recovery:
- anf_recov has one anf_ms for every three recovery contexts (3 at full size, 2 at CI size), and results of different contexts reach staging in the order their decodes finish. anf_recov_merge (+874.8 ps) and anf_recov_feed (+781.8 ps) were synthesized on their own, but anf_recov as a whole was not synthesized again with three decoders: its full-size run was still in Yosys technology mapping after two hours, so the +342.6 ps figure is for the single-decoder unit.
- Queuing every offset read of a sweep at once did not shorten recovery at the top level: 15 reads of 12 codewords on one die took 254,909 cycles against 249,717 before, because the reads wait on the one die.
- A 16-step window wider than the cell distributions can put the valley at its edge, so firmware should centre `SWEEP_OFFSETS` steps on the expected shift.
- An open-stripe rebuild waits at most `REBUILD_WAIT` for its peers' programs, counted in 512-cycle retries, so it fails up to 1,024 cycles later. At the top level a stripe cannot close within one retry period, so `test_rebuild_open_stripe_closes` holds the rebuild's retry timer at zero through a writable testbench signal.
- Level 2 on hard reads corrects little on this code: the floating-point min-sum model reaches a 1% frame error rate at a crossover of only 0.14%. Delivery at the level-1 iteration limit on a passing CRC and tag keeps level 2 rare at 0.3%, and the soft re-read carries higher error rates (24 of 24 in `test_soft_reread_page`).
- `test_soft_reread_page` takes about 20 minutes of wall time (1,185 s for 643,781 cycles). About 224 s pass before its first read, and the read phase runs at about 620 cycles per second. Its 236 array reads are all on one die, about 2,560 cycles each, so the die and not the decoders sets the longest read.

Allocation and GC:
- `test_release_mix` (`make release`, xfail) was not run again. Its parked victims came from the rebuild's check of a GC codeword's tag LPN against the GC read's LPN, which is always 0, and its missing uncorrectable events from failed GC slots. Both are fixed and shown at CI size by `test_gc_crc_only_codeword` and `test_gc_rebuild_fails`.
- `STATUS.FREE_COUNT` is now kept in a register updated at every state write (`anf_alloc_free`), so it holds right after a restore (`test_free_count_after_restore` passes). anf_alloc_sb meets 1,667 ps at +309.8 ps with it, but anf_alloc as a whole was not synthesized again, because its run did not finish in the session.
- A stripe left without parity by a failed XOR-out refetch is flagged for refresh, but its stripe record does not show no parity, so a rebuild through it ends UNCORRECTABLE. Data jobs already queued on a die that just failed are programmed and then XORed out. With the grown-defect table full, a stripe reports no parity only while it is open.
- anf_gc: GC selects victims only while `CTRL.INTAKE_ENABLE` is 1. `GC_STATUS` shows the newer victim while the older one is still erasing. A refresh flag still queued when its superblock is erased sets the flag on the erased superblock, which costs an extra refresh. `REFRESH_ERRORS` at 0 flags every delivered codeword, because the register table gives 0 no special meaning.
- The release runs are sized for a loaded machine (about 1,000 to 1,500 cycles per second), use the short die timing profile and narrow superblocks to one die per channel. During a phase only the superblocks used so far have their `VALID_CNT` checked, and all 4,096 are checked at the end.

Synthesis and layout:
- The whole block has not been timed as one netlist, after two attempts. `make synth` synthesizes each unit (each channel on its own) and the rest of `anf_top` with those units as blackboxes, then joins and times the netlists. In the first attempt anf_bf was stopped after 1 hour 28 minutes at a machine load of about 35. In the second (`ANF_STUB_UNITS=anf_dsched`, started on the RTL before the op pool rework, with anf_dsched synthesized in its own run) every unit finished (table above), but the glue failed after its Yosys netlist (340,574 cells in 72 minutes) in the flow's database step, which cannot read the parameters Yosys writes on blackbox instances. The glue now stops at the Yosys netlist, and `SYNTH_RESUME=1` keeps finished runs, but the assembly and its timing were not run. No slack between units has been measured. The timing step before placement took 1,466 s for 31,000 cells at that load, so timing the assembled 2.6 million cells will take hours.
- Only anf_read_arb has a finished layout. anf_chan detailed routing did not finish in two attempts: the first was stopped by the out-of-memory killer at 70% of its first pass while other jobs held 18 GB, and the second, with setup +277.7 ps and hold +14.9 ps after global routing (14,515 instances), stopped in its second repair pass (190 violations after the first repair pass, 171 at 30% of the second), when the session that ran it ended. Each pass takes about 40 minutes on 2 threads. So the routed-netlist step of the default `make netlist-xreset` (which includes anf_chan) fails. The block is far past 40,000 cells even at CI size (the 1,024-entry command queue and its CAM stay full size), so the layout runs unit by unit at CI size from the one config and SDC.
- The port budgets of `syn/constraint.sdc` take the neighbours' clock as 55 ps after the `clk` port, just below the earliest flop clock of the anf_read_arb layout (57.6 ps at the fast corner). Skew between the neighbours' clock and the block's own clock tree is not modelled.
- `make netlist-rw` runs `test_rw_basic` on the CI-size top in Verilator with channel 0 replaced by the synthesized anf_chan netlist (Icarus cannot run the DPI-C testbench), and passes.
- anf_map meets timing by only 19.6 ps. Synthesis uses `SYNTH_ARGS = -noabc -noshare`, because resource sharing stalled anf_bf for over 40 minutes.

Verification and CI:
- The test command does not fit its aim of 40 minutes on 2 cores. On this machine's 8 cores a clean-clone `.ci/run` with an empty HOME took 26 minutes 45 seconds (11,670 s of processor time): 174 tests passed and `test_chain_gives_way_to_gc` was xfail, 28 planted faults were killed, fault 17 was proved equivalent and fault 41 survived as the waived survivor, and the 6 formal proofs passed in 69 s. A clean-clone `.ci/run` on 2 cores (`taskset -c 0,1`, `JOBS=2`, empty HOME) was stopped after 60 minutes: the planted faults had taken 2,629 s and about 20.8 million of the suite's 45 million simulated nanoseconds had run, so the whole run should take about 85 to 90 minutes, inside CI's limit of 120. Every planted fault now runs only the test that killed it, six GC tests restore 2 or 3 written wordlines instead of 8, `test_gc_random_mix` runs two phases in CI, and the three-phase form (`test_gc_random_mix_long`) and `test_gc_steady_writes` moved to `make long`. Meeting 40 minutes would need about half of the remaining top-level simulated time moved to `make long`, led by `test_stream_shifted_host_read_minimum`, `test_parity_die_fail_open_stripe`, `test_gc_victim_pending_commits`, `test_gc_basic`, `test_stripe_frozen_bad_row`, `test_join_around_last_slot` and `test_soft_reread_page`.
- `make coverage` is not in CI and has not run over the whole suite. A whole-suite run on the loaded machine finished 11 of 160 tests in two hours and was stopped. Over 18 simulations it gave 91.8% of lines and 89.4% of branches, with 33 of the plan's 60 cover points hit. The 27 unhit points are those whose named tests did not run, not points shown to be unreachable. Top-level simulations take 2.0 to 2.3 times their plain processor time under coverage, so coverage in place of `make test` would take CI past its 120 minutes on 2 cores. Every test the verification plan names now exists, and every coverage exclusion is listed with its reason in `dv/coverage/exclusions.tsv`.
- The formal proofs of the hazard CAM search (depth 6) and the map compare-and-swap (depth 5) are bounded. Runs at depths 8 and 6 did not finish within 5 minutes, and a k-induction of the CAM search with state invariants did not finish within 15 minutes.
- The age proof covers the scan of the die queues: every GC head is read within one pass, a head past its limit is flagged two cycles after its read, and the flag stays until the head leaves. That a group's stamp holds its opening time is not proved, so the full bound is checked only in simulation (`aged_in_time` in `dv/tb/anf_tb_props.sv`), as is `aged_read_first`. Runs with 4 dies did not finish within 8 minutes.
- The ownership check of `anf_tb_props_cas` follows only pages mapped by swaps, so a map table that a test loads before intake is not checked until its entries are swapped.
- Planted faults: the table has 30 rows (16 in control logic, 14 in data). Fault 17 is proved equivalent with eqy, and fault 41 is waived with its reason (equivalent by reading, not proved, because eqy compares the write enables, which differ). Fault 3 is now killed by `test_alloc_count_ci`, a unit testbench of the count order that lands decrements on queued increments. Each fault runs only the test that killed it in the previous CI run.
- anf_top and the generated anf_ldpc_pkg are not split. No other file is past about 600 lines of logic.
- Only the slot allocator of anf_stage has a unit testbench (`dv/unit/stage`). Its encoder port rate of 32 cycles per codeword was measured with a probe that is not in the repository.
- The latency probe of `test_read_stream_throughput` matches only codewords of data outs that start with a column change, 336 of the run's codewords. The design-state lines of the stream-full log read signals inside the design, and are skipped with the reason in the log when a signal is missing. No figure or check reads them.
- The Murphi models leave out several ways and sets, AXI errors, reset and backpressure, and the message model was cut to 3 host commands and 1 GC victim to finish within five minutes (`dv/murphi`). The clean walk's share of pipeline slots is not in the message model.
- `make fer` uses an LLR scale chosen after a first run with a saturating table failed its level-2 ratio.
