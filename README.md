# Arezzo-NFC

Arezzo-NFC is an eight-channel NAND flash back end for enterprise NVMe SSDs. One instance drives 64 TLC dies on ONFI NV-DDR3 channels at 2,400 MT/s and runs the read and write path in hardware: command queue with a hazard CAM, a DRAM-backed map cache with compare-and-swap, striped allocation with XOR parity, die scheduling, ONFI sequencers, QC-LDPC encoding and level-1 bit-flipping decoding, and a staging buffer with an end-to-end CRC check. Firmware sets policy through APB registers. The design is SystemVerilog on one 600 MHz clock.

The specification of everything at the ports and registers is `doc/interface.rst`. `doc/overview.rst` is the user guide, `doc/verification_plan.rst` the test plan and `doc/design_review.rst` the review table. Software sees the block through `sw/anf_regs.h`.

## Block diagram

```
 command req/rsp    APB4         AXI4 map (128)          AXI4 data (256)
       |             |                |                        |
  +----v-----+  +----v-----+    +-----v-----+           +------v------+
  | anf_cmdq |  | anf_regs |    |  anf_map  |           |  anf_stage  |
  +--+----+--+  +----------+    +--^--------+           +--^-------+--+
     |    +--- lookup, update -----+                       |       |
  +--v--------+     +------------+                 +------+-+  +--v------+
  | anf_alloc +---->| anf_dsched |                 | anf_bf |  | anf_enc |
  +-----------+     +-----+------+                 +---^----+  +--+------+
                          |          raw codewords     |          |
                    +-----v-----+----------------------+          |
                    | anf_chan  |<--------------------------------+
                    | x channels|      codewords to program
                    +-----+-----+
                          |
                   PHY, one per channel
```

## Repository

| Folder | Content |
|---|---|
| `rtl/` | The design, one module per file, with `anf_top.f` (full size) and `anf_top_ci.f` (CI size, top `anf_top_ci`) |
| `dv/tb`, `dv/env`, `dv/tests` | Top-level cocotb testbench, die model, reference model, tests |
| `dv/unit` | Unit testbenches of anf_map, anf_dsched, anf_chan, anf_enc and anf_bf, and the LDPC model checks |
| `dv/models` | Bit-exact Python models of the CRC, randomizer, encoder and decoder |
| `dv/murphi` | Murphi models of the map protocol and the map pipeline |
| `dv/mutants` | The table of planted faults (deliberate test bugs, applied only to copies of `rtl/`) and the list of survivors |
| `doc/` | Specification and user documentation |
| `syn/` | ASAP7 synthesis with the OpenROAD flow scripts |
| `scripts/` | LDPC table generator, Yosys elaboration check, planted-fault runner |

## Building and testing

The test command is

    make lint elab test mutants

`.ci/run` installs the Python packages (cocotb 2.1, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, pytest, numpy) and runs exactly this command. It needs Verilator 5.052, slang and Yosys with `read_slang` on the path.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Werror` on the full-size and CI-size builds |
| `make elab` | Yosys elaboration of both builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | Every unit and top-level test through pytest |
| `make mutants` | Planted faults of the units whose own tests pass, each run against its test |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make synth` | ASAP7 synthesis and timing of the full-size design, outside CI |

## Features

Each line names what was run. Unit tests run in `make test` with assertions on.

| Unit | What works | Shown by |
|---|---|---|
| anf_cmdq | READ, WRITE, TRIM, FLUSH with 1,024 slots, the 1,024-entry hazard CAM with per-LPN commit order, INVALID for out-of-range LPNs and unknown opcodes, per-epoch read counts | top-level tests (14 of the 17 in `test_top.py` pass) |
| anf_map | 4-way write-back cache, 32 merging MSHRs with arrival-order replay, write-back buffer, compare-and-swap with valid-count pairs, epoch stamping, clean walk, fatal AXI errors | `dv/unit/map` (20 tests), `make model` |
| anf_alloc | Host and GC streams, stripes with recorded members and parity die, parity placeholders, padding at fill timeout and FLUSH, free pool and watermarks, frozen bad-die rows with a pending row, grown defects and XOR-out jobs | top-level tests |
| anf_dsched | Per-die queues in one op pool, reads first with the age rule, multi-plane and cache reads, one data in per channel, staging reservations, timers and timeouts, start-up die resets, program and erase suspend with resume window and budget | `dv/unit/dsched` (12 tests) |
| anf_chan | ONFI NV-DDR3 command set with gaps from the timing registers, TLC program sequence, firmware opcode and feature table, read offsets, data out aligned to the 288-cycle frame | `dv/unit/chan` (9 tests) |
| anf_enc | Tag and CRC-32, randomizer, QC-LDPC encoding at 256 information bits per cycle, stripe accumulators, parity codewords, XOR-out pass | `dv/unit/enc` against the Python encoder and zlib |
| anf_bf | Raw pool, two bit-flipping decoders with the three-stage update loop, yield after iteration 8, de-randomize and CRC and tag check, parity on zero syndrome | `dv/unit/bf`, bit-exact against `dv/models/ldpc_bf.py` on 300 codewords |
| anf_stage | 2,048 x 1,024-bit staging array with a round robin of four ports, slot classes with minimums, codeword bursts on AXI, exit CRC check with two output buffers | top-level tests |
| anf_regs | APB4 registers, policy, table windows, event counters, error log, interrupt | `test_reset_values`, `test_register_header.py` |

anf_gc, anf_ms and anf_recov are not built. A codeword that fails level 1 makes its read return UNCORRECTABLE.

## Measured results

The limits are the requirements' figures. Top-level figures come from the CI-size build (2 channels of 4 dies).

| Figure | Limit | Measured | Measured by |
|---|---|---|---|
| Command with a map hit to the READ command byte, idle die | 40 cycles | 23 cycles | `make test` (`test_clean_read_latency`) |
| Last channel beat to the codeword's AXI write, idle block, level 1 within 8 iterations | 200 cycles | 103 cycles (max over 64 codewords) | `make test` (`test_clean_read_latency`) |
| The same inside the streaming run, 0.3% raw bit error rate | 200 cycles | 219 cycles max, 140 mean over 1,168 codewords | `make test` (`test_read_stream_throughput`) |
| Data-bus busy share per channel, streaming reads at 0.3% | at least 90% | 58.1% and 61.0% | `make test` (`test_read_stream_throughput`) |
| Array reads per page moved, streaming run | | 0.583 | `make test` (`test_read_stream_throughput`) |
| Average level-1 iterations on raw codewords of the streaming run (bit-exact model, 24 codewords) | about 6.8 | 6.83 | `make test` (`test_read_stream_throughput`) |
| Decoder RTL against the bit-exact model | 300 codewords | 300 matched | `make test` (`dv/unit/bf`) |
| Murphi message model | 5 minutes | 2,510,468 states in 54 s | `make model` |
| Murphi pipeline model | 5 minutes | 250,550 states in 40 s | `make model` |
| Worst setup slack at 1,667 ps, slow corner, before placement, per unit | 0 ps | anf_stage -2,942, anf_map -49, anf_cmdq +323, anf_alloc +265, anf_enc +248, anf_chan +565, anf_regs +727 ps | `bash syn/synth.sh DIR UNIT` (the per-unit form of `make synth`) |

The read wait at a die and the soft decoder's frame error rate were not measured: the read-wait run needs GC traffic and the soft decoder is not built.

## Known issues

These do not fail CI. Each failing test is marked xfail with its reason in its test file.

- `test_map_ownership`: the VALID_CNT table has no owner until anf_gc is built, so the check of valid counts against the map cannot run.
- `test_die_timeout`, `test_die_timeout_program`: a read that fails on a die timeout should go to recovery, which is not built, and a program timeout does not set the die in the pending bad-die row.
- `test_multiplane_read`: both planes were not read by one multi-plane read. The cause is not confirmed; the test may take parity codewords for data.
- `test_stripe_order_two_streams`, `test_bad_die_table`, `test_stripe_frozen_bad_row`: writes land outside the expected stripe order when bad dies are loaded or when stripes pass their parity dies. The frozen bad-die row is therefore not shown to work at the top level.
- `test_read_flood_write_progress`: a write to a die under a steady read flood took 201,576 cycles against the test's bound of 58,036, although the anf_dsched unit test of the age rule passes.
- `test_data_out_backpressure`: assertion `hold_result` in anf_bf_out fails while the data port holds AW.
- `test_reset_mid_program`: after a reset in mid-program the die model sees a T_WB violation on channel 1.
- `test_reset_mid_erase`: no erase happens without anf_gc, so the test cannot reach its stimulus.
- `test_read_stream_throughput`: 122 of 336 reads return UNCORRECTABLE at 0.3% raw bit errors, because level 1 fails about 11% of codewords there and recovery is not built. Channel busy (58.1%, 61.0%) and last beat to AXI (219 cycles) miss their limits.
- `test_map_writeback_eviction`, `test_map_mshr_exhaustion`, `test_map_bus_error`: 8 DRAM entries are wrong after a clean walk with evictions, intake stops with MSHRs exhausted while command slots remain, and one map SLVERR counts thousands of fatal events.
- Level 1 at 0.3% raw bit error rate: the unit streaming run with eight channels gets 10 of 167 codewords within 200 cycles, the encoder sustains 47 cycles per codeword against 36, and the 256-bit staging port makes the decoder unload take 32 cycles against 12 in the budget.
- Timing: anf_stage misses by 2,942 ps (exit CRC over 256 bits in one cycle, the slot allocator's popcount, the output buffer in flops) and anf_map by 49 ps. anf_bf ran out of memory in synthesis and anf_dsched did not finish. The whole design was not synthesized in one run, and `make pnr` does not exist yet.
- Synthesis uses `SYNTH_ARGS = -noabc -noshare`, because resource sharing stalled anf_bf for over 40 minutes.
- Planted faults 7, 17, 18, 22 and 29 survive their tests (`dv/mutants/survivors.tsv` gives each reason). Three are probably equivalent but not proved with eqy.
- anf_dsched: a read failed by a die timeout frees its ops with no message, staging slots reserved for a failed GC or recovery group are not returned, and the displacement of a waiting host page by a recovery read is not built.
- anf_alloc: erases are never started, because their trigger comes from anf_gc. Stripes left without parity are not flagged.
- anf_chan: every ONFI gap holds the whole channel, and data out moves whole slots only.
- The map clean walk has the lowest priority, so continuous traffic delays it. Stop intake before persisting the map.
- The Murphi message model was cut to 3 host commands and 1 GC victim to finish within five minutes. Both models leave out several ways and sets, AXI errors, reset and backpressure (`dv/murphi`).
- CI takes far longer than its ten-minute aim, mostly in the decoder unit tests, the top-level tests and the planted-fault runs.
- Coverage, formal proofs and the full planted-fault run are not in CI yet.
