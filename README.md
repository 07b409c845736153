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
| `dv/tb`, `dv/env`, `dv/tests` | Top-level cocotb testbench, die model, reference model, tests |
| `dv/unit` | Unit testbenches of anf_map, anf_dsched, anf_chan, anf_enc, anf_bf, anf_ms, anf_recov (with the rebuild and the stripe query), anf_gc and the GC relocation, and the LDPC model checks |
| `dv/models` | Bit-exact Python models of the CRC, randomizer, encoder and both decoders, the floating-point min-sum model, the read channels and the accuracy run |
| `dv/murphi` | Murphi models of the map protocol and the map pipeline |
| `dv/mutants` | The table of planted faults (deliberate test bugs, applied only to copies of `rtl/`) and the list of survivors |
| `doc/` | Specification and user documentation |
| `syn/` | ASAP7 synthesis with the OpenROAD flow scripts |
| `scripts/` | LDPC table generator, Yosys elaboration check, planted-fault runner |

## Building and testing

The test command is

    make -j2 --output-sync=target lint elab test mutants

`.ci/run` installs ccache and the Python packages of `dv/requirements.txt` (cocotb 2.1, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, pytest, pytest-xdist, numpy) and runs exactly this command. It needs Verilator 5.052, slang and Yosys with `read_slang` on the path. Tests run in parallel with pytest-xdist, one worker per core unless you set `JOBS`, and one Verilator build of the top-level testbench serves every worker. The slowest tests are listed first in `dv/conftest.py`, so that they start early and the workers finish together. At the end, `make test` prints the processor time of its slowest tests.

When ccache is installed, every Verilator build compiles its C++ through it, with the cache in `build/ccache`, so the Verilator runtime library is compiled once and reused by the other testbenches. A planted-fault run builds `JOBS` faults at a time and stops each simulation at its first failing test, because one failure already kills the fault.

The top-level testbench keeps Python off the clock. Its map and data memories are SystemVerilog models (`dv/tb/anf_tb_axi_mem.sv`) whose bytes live in C (`anf_tb_axi_mem.cpp`), and `dv/env/axi_mem.py` reads and writes the same bytes directly, so no AXI beat runs Python. Write observers are called at the end of each burst, and fault plans (SLVERR on chosen addresses) are checked in C. Python waits on value changes, never on every edge. Only the testbench signals that Python writes are writable through VPI (`dv/tb/anf_tb.vlt`), and only flops read them, because Verilator evaluates all logic behind a writable signal on every half cycle. Keep it that way when you add a testbench signal.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the full-size and CI-size builds |
| `make elab` | Yosys elaboration of both builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | Every unit and top-level test not marked long, through pytest |
| `make mutants` | Planted faults of the units whose own tests pass, each run against its test |
| `make long` | Every test marked long (the targets below and the long unit runs), outside CI |
| `make bf-stream` | Level-1 streaming run, eight channels at full size, 1,000 codewords at 0.3%, outside CI |
| `make ms-long` | Min-sum decoder against its bit-exact model on 2,000 codewords, outside CI |
| `make stream-full` | Streaming reads on the full-size top level, outside CI |
| `make fer` | Frame error rates of the fixed-point and floating-point min-sum models on 10,000 codewords, outside CI |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make synth` | ASAP7 synthesis and timing of the full-size design, outside CI |

## Features

Each line names what was run. Unit tests run in `make test` with assertions on.

| Unit | What works | Shown by |
|---|---|---|
| anf_cmdq | READ, WRITE, TRIM, FLUSH with 1,024 slots, the 1,024-entry hazard CAM with per-LPN commit order, INVALID for out-of-range LPNs and unknown opcodes, per-epoch read counts | top-level tests |
| anf_map | 4-way write-back cache, 32 merging MSHRs with arrival-order replay, write-back buffer, compare-and-swap with valid-count pairs, epoch stamping, clean walk, fatal AXI errors | `dv/unit/map`, `make model` |
| anf_alloc | Host and GC streams, stripes with recorded members and parity die, parity placeholders, padding at fill timeout and FLUSH, free pool and watermarks, frozen bad-die rows with a pending row (program and read timeouts included), grown defects and XOR-out jobs, failed parity programs recorded as grown defects, dropped parity jobs and no-parity events, superblock state, WRITTEN and uncommitted counts for GC, victim erases, stripe record queries with the programmed members and accumulator of an open stripe | top-level tests (`test_stripe_order_two_streams`, `test_bad_die_table`, `test_stripe_frozen_bad_row`, `test_gc_read_timeout`), `dv/unit/recov` (`test_alloc_stripe_ci`) |
| anf_gc | Valid, erase and read count tables with their windows, valid counts changed only by the map's swap pairs, a pipelined victim tree, GC start and stop at the watermarks, a refresh queue served first that holds each superblock once (read counts of every read, corrected bits, escalations, stripes without parity), the erase guard over map epochs, erases through anf_alloc overlapped with the next relocation, parking of victims with undecodable live slots, and relocation of live slots (GC reads, tag LPN lookups, moves through the GC stream, compare-and-swap commits, failed programs allocated again) | `dv/unit/gc`, `dv/unit/gcmove`, `test_gc_top.py`, `test_gc_flow.py`, `test_map_ownership` |
| anf_dsched | Per-die queues in one op pool with links in RAM, reads first with the age rule, multi-plane and cache reads with late joins to an issued page read, staging reservations, recovery reads of one codeword with a queue of their own, displacement of a host page that waits for staging slots, timers and timeouts (failed reads go to recovery, failed programs to the program-failure path), start-up die resets, program and erase suspend with resume window and budget, a rush ahead of a suspend, a per-channel share of the host-read staging slots, read timeouts marked in the pending row, dropped parity jobs | `dv/unit/dsched`, `test_gc_top.py` |
| anf_chan | ONFI NV-DDR3 command set with gaps from the timing registers, TLC program sequence, firmware opcode and feature table, read offsets, data out on the 288-cycle frame with slots of one page streamed without column changes, single-codeword recovery data outs | `dv/unit/chan` |
| anf_enc | Tag and CRC-32, randomizer, QC-LDPC encoding at 32 cycles per codeword, stripe accumulators with their member dies and a read port for the rebuild, parity codewords, XOR-out pass | `dv/unit/enc` against the Python encoder and zlib |
| anf_bf | Raw pool, two bit-flipping decoders with two banks each, a per-iteration flip threshold table, fixed rotations, yield after iteration 8, delivery at the iteration limit on a passing CRC and tag, level-1 failures handed to recovery with their raw rows | `dv/unit/bf`, bit-exact against `dv/models/ldpc_bf.py` on 300 codewords |
| anf_ms | Layered offset min-sum for levels 2 and 3, 6-bit messages, two circulants per cycle, 238 cycles per iteration, at most 20 iterations | `dv/unit/ms`, bit-exact against `dv/models/ldpc_ms.py` on 300 codewords |
| anf_recov | Recovery contexts, level 2 on the hard bits, read-level sweep, soft re-read with level 3, stripe rebuild of closed stripes (peers decoded at level 1, and at level 2 inside the owning context) and of open stripes from the encoder's accumulator, fresh reads when every context is busy, reads failed by a die timeout, LLR table, step counters, refresh flags | `dv/unit/recov`, `test_recovery.py` |
| anf_stage | 2,048 x 1,024-bit staging array with a round robin of four ports, whole-row decoder writes, slot classes with minimums, codeword bursts on AXI, pipelined exit CRC with two output buffers in RAM, GC codeword results to the relocation, GC slots kept until their program passes | top-level tests |
| anf_regs | APB4 registers, policy, table windows, event counters, error log, interrupt | `test_reset_values`, `test_register_header.py` |


## Measured results

The limits are the requirements' figures. Top-level figures come from the CI-size build (2 channels of 4 dies).

| Figure | Limit | Measured | Measured by |
|---|---|---|---|
| Command with a map hit to the READ command byte, idle die | 40 cycles | 24 cycles | `make test` (`test_clean_read_latency`) |
| Last channel beat to the codeword's AXI write, idle block, level 1 within 8 iterations | 200 cycles | 65 cycles (max over 64 codewords) | `make test` (`test_clean_read_latency`) |
| The same inside the streaming run, 0.3% raw bit error rate | 200 cycles | 193 cycles max, 98.6 mean over 336 codewords | `make test` (`test_read_stream_throughput`) |
| Data-bus busy share per channel, streaming reads at 0.3% | at least 90% | 93.9% and 93.1% | `make test` (`test_read_stream_throughput`) |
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
| Read wait at a die, saturating 70/30 mix with GC active, every host read of the run | suspend latency + `RESUME_WINDOW` + one earlier read | every read of 208 within its bound, the closest 32,566 cycles against 34,060 | `make test` (`test_read_wait`) |
| The same over 3,000 commands | suspend latency + `RESUME_WINDOW` + one earlier read | 75 of 2,109 reads over their bound, the worst 64,849 cycles against 36,706 | `make long` (`test_read_wait_long`, fails, known issue) |
| Data-bus busy share per channel, streaming reads at full size, 0.3% | at least 90% | 32.5% to 37.5% over the run, 74% to 89% in the steady 100,000-cycle windows | `make stream-full` (fails, known issue) |
| Longest recovery of a read, first level-1 failure to response, per deciding step (CI size) | bound from the reads and decodes of the steps | sweep 74,960 against 113,680; soft re-read 96,899 against 154,320; rebuild 57,964 against 233,040; out of steps 22,004 against 58,260 cycles | `make test` (`test_read_level_sweep`, `test_soft_reread`, `test_rebuild_closed_stripe`, `test_out_of_steps`) |
| Murphi message model | 5 minutes | 2,510,468 states in 146 s on a loaded machine | `make model` |
| Murphi pipeline model | 5 minutes | 251,158 states in 192 s on a loaded machine | `make model` |
| Worst setup slack at 1,667 ps, slow corner, before placement, per unit | 0 ps | anf_map +19.6, anf_gc +182.9, anf_stage +210.4, anf_bf +222.5, anf_alloc +237.5, anf_cmdq +269.5, anf_enc +275.3, anf_dsched_queues +371.9, anf_recov with anf_ms +388.8, anf_ms +420.4, anf_gc_move +482.1, anf_recov_rebuild +566.9, anf_dsched_die +762.4 ps. anf_dsched_chan fails by 195.2 ps and anf_dsched_pool did not finish (known issue). anf_stage, anf_bf and anf_cmdq are from an earlier landing, and anf_chan (+565) and anf_regs (+727) from one before it; they were not run again | `bash syn/synth.sh DIR UNIT` (the per-unit form of `make synth`) |

`make fer` uses an LLR table of 4 units per natural-log unit with `MS_OFFSET` at 2. A first definition that scaled the table to the full 6-bit range saturated the decoder's messages and failed the level-2 ratio (9.85), so firmware must keep table entries below 31.

## Known issues

These do not fail CI. Each failing test is marked xfail with its reason in its test file.

- `test_stream_full` (`make stream-full`, full size, outside CI, second attempt at this figure): channel busy over the whole run is only 32.5% to 37.5% against 90%. In the 100,000-cycle windows of the steady part (cycles 614,186 to 1,014,186) it is 74% to 89%. A first version of the per-channel share of host-read staging slots, without its registered counters, reached 87% to 92% in such windows on an export of the tree. The whole-run figure is set by about a dozen codewords that fail levels 1 and 2: their sweep and rebuild reads run one at a time, so the last reads take about 900,000 cycles more while the channels idle. The run gave 1.050 array reads per page (427 of 821 array reads were recovery re-reads), 4.35 level-1 iterations on average (bit-exact model on 48 codewords of the run) and 0 of 3,024 reads UNCORRECTABLE (recovery: level 2 11 of 20, sweep 5 of 9, soft 0 of 4, rebuild 4 of 4). The run took 14 minutes.
- `test_read_wait_long` (outside CI): 75 of 2,109 host reads wait longer than their bound, the worst 64,849 cycles against 36,706. The CI-size `test_read_wait` meets its bound on all 208 reads, closest 32,566 cycles against 34,060. This is the second attempt at the read-wait target. A suspend or a page read still queues behind data outs that anf_chan already holds for other dies (a suspend waited 2,814 cycles), and the die asserts a rush 4,096 cycles before its resume window opens to keep other dies from starting data outs, which covers this only in part. With `RESUME_WINDOW` below 4,096, other dies' transfers are held back from the resume on while a read waits.
- `test_rebuild_just_closed` reads the failed die while the parity program is still in its data in, so the stripe is really open and the test shows the open-stripe path, not a stripe that has just closed.
- An open-stripe rebuild that waits for a peer's program has no time limit. It holds its context until the program passes, the peer is XORed out or the stripe closes. Parked rebuilds retry through one start path that new requests use first. A timeout on a peer's level-2 re-read is specified but not tested, and an accumulator entry that no longer holds the stripe cannot be reached from the ports, so that row is tested only in `dv/unit/recov`.
- Displacement covers recovery reads only. GC reads do not displace a waiting host page, and a die in a cache-read chain is not displaced.
- `test_gc_steady_writes` runs one turn of a four-superblock free pool in CI. The three-turn version (`test_gc_steady_writes_long`, `make long`) fails its cycle limit: after 12,000,000 cycles it has seen 11 of its 12 superblock takes (host 8, GC 3), though the free count never fell below 1. Its throttle check samples the free count every 1,500 cycles, so a shorter dip could be missed. With `FILL_TIMEOUT` at 20,000 GC padded its own superblocks and the free count stayed at 1 to 2 while host writes waited, so the test keeps the reset value.
- anf_gc: GC selects victims only while `CTRL.INTAKE_ENABLE` is 1. `GC_STATUS` shows the newer victim while the older one is still erasing. Read counts are merged one superblock update per cycle, and sustained reads of different superblocks from host and recovery at one per cycle would overflow the merge (an assertion catches it). A refresh flag still queued when its superblock is erased sets the flag on the erased superblock, which costs an extra refresh. `REFRESH_ERRORS` at 0 flags every delivered codeword, because the register table gives 0 no special meaning.
- anf_alloc: a refetch that fails during an XOR-out pass raises no event. Data jobs already queued on a die that just failed are programmed and then XORed out. With the grown-defect table full, a stripe reports no parity only while it is open. A pending-row update (read timeout or program timeout) reads and writes the row one cycle apart, and an erase of the same superblock in that cycle would get the old row back (not tested). A dropped parity job is shown only by `dv/unit/dsched`, because no top-level test fails the parity die inside an open stripe.
- The read-level sweep issues its reads one at a time, and a 16-step window wider than the cell distributions can put the valley at its edge, so firmware should centre `SWEEP_OFFSETS` steps on the expected shift.
- Files past about 600 lines of logic (non-blank, non-comment lines): anf_map 787, anf_regs 782, anf_cmdq 655, anf_alloc_sb 645, anf_recov 644, anf_dsched_pool 629, anf_dsched_die 616, anf_recov_rebuild 606, anf_dsched_chan 605. anf_top and the generated anf_ldpc_pkg are not split.
- Timing: anf_dsched_chan fails by 195.2 ps (193 failing endpoints, 246 ps before the slot share) on the unregistered `queues` input through a die's rush and the command choice to `cmd`, and in that run the die contexts failed by 50 to 99 ps on `queues` to `state`. Alone, every die-context module meets timing (anf_dsched_die +762.4 ps). anf_dsched_pool did not finish: ABC ran 40 minutes on a 226,192-gate netlist with about 38,600 flops, most of them the 256-entry group table with its 256-way compare and read multiplexers. anf_dsched as a whole was not run, so the drop-flag lookup by job id (a 256-way multiplexer between the pool and the die contexts) is not timed. anf_map meets timing by only 19.6 ps. The whole design was not synthesized in one run: a first `make synth` stopped after 21 minutes at the flow's memory check on the hazard CAM's LPN array, which is flops by design, and a second with that limit raised was stopped in Yosys's optimization after 33 minutes. `make pnr` does not exist yet.
- The test command does not yet fit its aim of 20 minutes on 2 cores. `.ci/run` on a clean clone took 15 minutes 5 seconds on this machine's 8 cores (130 tests passed, planted faults 16 passed) and 88 minutes of processor time, so on 2 cores it would take about 45 minutes. The top-level tests spend almost all of their processor time in the Verilator model of the design (Python took about 1% in `test_gc_cas_loses`, sampled with `perf`), after the AXI memories moved into SystemVerilog and the min-sum schedule lookup was made direct. The GC tests take about half of the processor time: `test_gc_steady_writes` 333 seconds, `test_gc_epoch_cam_wait` 300 and `test_gc_random_mix` 279, and `test_bf_ci` takes 403. Coverage, formal proofs and the full planted-fault run are not in CI yet.
- Level 2 on hard reads corrects little on this code: the floating-point min-sum model reaches a 1% frame error rate at a crossover of only 0.14%, and at 0.3% it corrected 7 of 18 level-1 failures in a sample. Delivery at the level-1 iteration limit on a passing CRC and tag keeps level 2 rare at 0.3%, but higher raw error rates need the soft re-read. In the full-size streaming run level 2 recovered 13 of 24 codewords and the soft re-read 0 of 4.
- One anf_ms serves every recovery context at about 238 cycles per iteration. Its load under a burst of level-1 failures at full size was not measured.
- anf_ms rotates with a general rotator whose amount comes from the schedule table, because each of its two circulant slots sees about 100 different shifts.
- anf_stage has no unit testbench. Its encoder port rate of 32 cycles per codeword was measured with a probe that is not in the repository.
- The latency probe of `test_read_stream_throughput` matches only codewords of data outs that start with a column change, 336 of the run's codewords.
- The probes of `test_stream_full` reach into the design hierarchy and parse enum names from the RTL, so a renamed state fails that run.
- Synthesis uses `SYNTH_ARGS = -noabc -noshare`, because resource sharing stalled anf_bf for over 40 minutes.
- `anf_bf_crc` repeats the logic of `anf_ldpc_crc` at a width of 1,024 bits, and `anf_stage_crc` a third time over whole rows. They should become one module with a width parameter.
- Planted faults 7, 17 and 22 survive their tests (`dv/mutants/survivors.tsv` gives each reason). Fault 17 is probably equivalent but not proved with eqy. Rows 5, 27 and 32 left the table because their lines were rewritten or moved into a new file, and no new rows were drawn for them. The faults of anf_alloc, anf_cmdq and anf_stage, whose tests are top-level tests, are not run in CI.
- The Murphi models leave out several ways and sets, AXI errors, reset and backpressure, and the message model was cut to 3 host commands and 1 GC victim to finish within five minutes (`dv/murphi`). The clean walk's share of pipeline slots is not in the message model.
- `make fer` uses an LLR scale chosen after a first run with a saturating table failed its level-2 ratio.
