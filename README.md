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
| anf_alloc | Host and GC streams, stripes with recorded members and parity die, parity placeholders, padding at fill timeout and FLUSH, free pool and watermarks, frozen bad-die rows with a pending row (die timeouts included), grown defects and XOR-out jobs, superblock state and uncommitted counts for GC, victim erases, stripe record queries | top-level tests (`test_stripe_order_two_streams`, `test_bad_die_table`, `test_stripe_frozen_bad_row`), `dv/unit/recov` (`test_alloc_stripe_ci`) |
| anf_gc | Valid, erase and read count tables with their windows, valid counts changed only by the map's swap pairs, a pipelined victim tree, GC start and stop at the watermarks, a refresh queue served first, the erase guard over map epochs, erases through anf_alloc, parking of victims with undecodable live slots, and relocation of live slots (GC reads, tag LPN lookups, moves through the GC stream, compare-and-swap commits) | `dv/unit/gc`, `dv/unit/gcmove`, `test_gc_top.py`, `test_map_ownership` |
| anf_dsched | Per-die queues in one op pool with links in RAM, reads first with the age rule, multi-plane and cache reads with late joins to an issued page read, staging reservations, recovery reads of one codeword with a queue of their own, displacement of a host page that waits for staging slots, timers and timeouts (failed reads go to recovery, failed programs to the program-failure path), start-up die resets, program and erase suspend with resume window and budget | `dv/unit/dsched` |
| anf_chan | ONFI NV-DDR3 command set with gaps from the timing registers, TLC program sequence, firmware opcode and feature table, read offsets, data out on the 288-cycle frame with slots of one page streamed without column changes, single-codeword recovery data outs | `dv/unit/chan` |
| anf_enc | Tag and CRC-32, randomizer, QC-LDPC encoding at 32 cycles per codeword, stripe accumulators, parity codewords, XOR-out pass | `dv/unit/enc` against the Python encoder and zlib |
| anf_bf | Raw pool, two bit-flipping decoders with two banks each, a per-iteration flip threshold table, fixed rotations, yield after iteration 8, delivery at the iteration limit on a passing CRC and tag, level-1 failures handed to recovery with their raw rows | `dv/unit/bf`, bit-exact against `dv/models/ldpc_bf.py` on 300 codewords |
| anf_ms | Layered offset min-sum for levels 2 and 3, 6-bit messages, two circulants per cycle, 238 cycles per iteration, at most 20 iterations | `dv/unit/ms`, bit-exact against `dv/models/ldpc_ms.py` on 300 codewords |
| anf_recov | Recovery contexts, level 2 on the hard bits, read-level sweep, soft re-read with level 3, stripe rebuild of closed stripes (peers decoded at level 1, and at level 2 inside the owning context), fresh reads when every context is busy, reads failed by a die timeout, LLR table, step counters, refresh flags | `dv/unit/recov`, `test_recovery.py` |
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
| Read wait at a die, saturating 70/30 mix with GC active, every host read of the run | suspend latency + `RESUME_WINDOW` + one earlier read | 2 of 208 reads over their bound, closest 35,633 cycles against 34,060; longest wait 42,541 cycles | `make test` (`test_read_wait`, fails, known issue) |
| Longest recovery of a read, first level-1 failure to response, per deciding step (CI size) | bound from the reads and decodes of the steps | sweep 74,960 against 113,680; soft re-read 96,899 against 154,320; rebuild 57,964 against 233,040; out of steps 22,004 against 58,260 cycles | `make test` (`test_read_level_sweep`, `test_soft_reread`, `test_rebuild_closed_stripe`, `test_out_of_steps`) |
| Murphi message model | 5 minutes | 2,510,468 states in 146 s on a loaded machine | `make model` |
| Murphi pipeline model | 5 minutes | 251,158 states in 192 s on a loaded machine | `make model` |
| Worst setup slack at 1,667 ps, slow corner, before placement, per unit | 0 ps | anf_map +19.6, anf_gc +90.1, anf_alloc +158.1, anf_stage +210.4, anf_bf +222.5, anf_enc +241.6, anf_cmdq +269.5, anf_recov with anf_ms +414.3, anf_ms +426.8, anf_recov_rebuild +524.9, anf_gc_move +560.3 ps. anf_chan (+565) and anf_regs (+727) are from an earlier landing and were not run again. anf_dsched did not finish | `bash syn/synth.sh DIR UNIT` (the per-unit form of `make synth`) |

`make fer` uses an LLR table of 4 units per natural-log unit with `MS_OFFSET` at 2. A first definition that scaled the table to the full 6-bit range saturated the decoder's messages and failed the level-2 ratio (9.85), so firmware must keep table entries below 31.

## Known issues

These do not fail CI. Each failing test is marked xfail with its reason in its test file.

- `test_erase_suspend_budget`: with a suspend budget of 2, two of the nine reads sent to erasing dies never respond, the first of them included, and no die operation follows for 1,900,000 cycles. This is a hang. The test runs into its watchdog, so it takes about ten minutes of processor time in CI.
- `test_read_wait`: the read-wait target is missed. Two of 208 host reads wait longer than their bound, the worst 35,633 cycles against 34,060 (a read on die 1 that arrived during a program). The probe sees only the read port of anf_dsched, so recovery reads are not measured, and GC reads count among the earlier reads but are not held to the bound.
- `test_read_flood_write_progress`: a write to a die under a steady read flood takes 85,107 cycles against the test's bound of 58,036. The bound leaves no room for the wordline data in of the other die of the same channel, which comes first because only one die per channel can be in program data in. With that data in added the bound would be 86,680 cycles, but the test is unchanged.
- `test_reset_mid_erase`: no erase reaches a die in its 168 writes, because GC erases only closed superblocks and runs only at `GC_START`, and the test neither closes a superblock nor sets `GC_START`.
- `test_rebuild_just_closed`: a read of a failed die shortly after its stripe's parity program fails its rebuild as if the stripe were open and returns UNCORRECTABLE. The same read 50,000 cycles later is rebuilt, so the other rebuild tests wait that long.
- The rebuild of an open stripe is not built (it needs a read port on the encoder's stripe accumulator), so such a read returns UNCORRECTABLE. The stripe record query answers from copies of the frozen rows and grown defects kept in `anf_alloc_stripe`: a table-window write to an OPEN or CLOSED superblock changes the copy only, and `written` is exact only for the streams' current superblocks. A rebuild peer read lost to a die timeout leaves its context waiting.
- Displacement covers recovery reads only. GC reads do not displace a waiting host page, and a die in a cache-read chain is not displaced.
- `test_stream_full` (`make stream-full`, full size, run before the last anf_dsched changes): the run no longer hangs and every read returns OK, but channel busy is only 22.3% to 24.2% against 90%, with 1.439 array reads per page. The last 1,024 reads take about 1.6 million cycles, which fits the latency of the recovery ladder, but the cause was not traced.
- anf_gc waits for each erase before it selects the next victim. A refresh flag that firmware clears and sets again through the table window can overflow the refresh queue and is then dropped. Stripes left without parity do not flag their superblock. GC selects victims only while `CTRL.INTAKE_ENABLE` is 1. At the default `STAGE_MIN.GC` of 8, GC die wordlines fill only by padding at the fill timeout. Read counts cover host reads only. A GC move whose program fails (slot done with ok = 0) is ignored, and a die timeout on a GC read was not tested.
- A superblock written for one wordline reads WRITTEN = 2 in `SB_STATE` (seen in a recovery test, not checked), where the specification defines WRITTEN as the number of wordlines that hold data.
- The read-level sweep issues its reads one at a time, and a 16-step window wider than the cell distributions can put the valley at its edge, so firmware should centre `SWEEP_OFFSETS` steps on the expected shift.
- `anf_dsched_die.sv` (832 lines) and `anf_recov.sv` (838 lines) are past the 600-line split.
- Timing: anf_dsched synthesis did not finish. A flat run stopped in ABC after 36 minutes on 496,377 gates. With the die contexts kept as separate modules (7,720 cells each, 64 of them), the rest was still a flat 277,246-gate netlist on which ABC ran 38 minutes before it was stopped. Most of it is the 256-entry group table in flops, compared with every arriving read, with about 12 read and 4 write ports, and 192 free-running 24-bit age counters. anf_map meets timing by only 19.6 ps. The whole design was not synthesized in one run: a first `make synth` stopped after 21 minutes at the flow's memory check on the hazard CAM's LPN array, which is flops by design, and a second with that limit raised was stopped in Yosys's optimization after 33 minutes. `make pnr` does not exist yet.
- The test command does not fit its aim of 20 minutes on 2 cores. `.ci/run` on a clean clone took 21 minutes 18 seconds on this machine's 8 cores and 117 minutes of processor time, so on 2 cores it would take about an hour. The GC tests take about 35 minutes of processor time and `test_erase_suspend_budget`, which runs into its watchdog, about 10. The planted-fault run takes about 8 minutes of processor time. The top-level tests spend most of their time in Python: in `test_random_mix` the cocotbext-axi memory models take about half of it, and the wait for space in the command FIFO, which wakes every cycle, about a sixth. Coverage, formal proofs and the full planted-fault run are not in CI yet.
- Level 2 on hard reads corrects little on this code: the floating-point min-sum model reaches a 1% frame error rate at a crossover of only 0.14%, and at 0.3% it corrected 7 of 18 level-1 failures in a sample. Delivery at the level-1 iteration limit on a passing CRC and tag keeps level 2 rare at 0.3%, but higher raw error rates need the soft re-read.
- One anf_ms serves every recovery context at about 238 cycles per iteration. Its load under a burst of level-1 failures at full size was not measured.
- anf_alloc: stripes left without parity are not flagged, because there is no output or event for them yet. A parity job still goes to a die that got a grown defect while its stripe was open, and a failed parity program records no grown defect.
- anf_ms rotates with a general rotator whose amount comes from the schedule table, because each of its two circulant slots sees about 100 different shifts.
- anf_stage has no unit testbench. Its encoder port rate of 32 cycles per codeword was measured with a probe that is not in the repository.
- The latency probe of `test_read_stream_throughput` matches only codewords of data outs that start with a column change, 336 of the run's codewords.
- Synthesis uses `SYNTH_ARGS = -noabc -noshare`, because resource sharing stalled anf_bf for over 40 minutes.
- `anf_bf_crc` repeats the logic of `anf_ldpc_crc` at a width of 1,024 bits, and `anf_stage_crc` a third time over whole rows. They should become one module with a width parameter.
- Planted faults 7, 17 and 22 survive their tests (`dv/mutants/survivors.tsv` gives each reason). Fault 17 is probably equivalent but not proved with eqy. Nine rows whose lines were rewritten left the table, and nine more were drawn. The faults of anf_alloc, anf_cmdq and anf_stage, whose tests are top-level tests, are not run in CI.
- The Murphi models leave out several ways and sets, AXI errors, reset and backpressure, and the message model was cut to 3 host commands and 1 GC victim to finish within five minutes (`dv/murphi`). The clean walk's share of pipeline slots is not in the message model.
- `make fer` uses an LLR scale chosen after a first run with a saturating table failed its level-2 ratio.
