"""Release runs of the full-size design"""

import collections
import logging
import time

import cocotb
from cocotb.triggers import Timer

from dv.env import onfi
from dv.env.env import CLOCK_NS
from dv.env.env import AnfEnv
from dv.env.refmodel import FLUSH, OK, READ, TRIM, WRITE
from gc_flow_tests import read_back, wait_gc_idle
from gc_tests import (PARKED_BIT, Drive, MediaWatch, check_map, free_count, gc_counts, gc_status, table_entry,
                      wait_commands)
from stream_full_tests import FULL_GEOMETRY, READY_LIMIT_FULL
from top_helpers import SLOTS_PER_DIE_WORDLINE, clean_walk, map_entries, split_ppa

CAPACITY = 1 << 16
FILL_TIMEOUT = 8000
IN_FLIGHT_LIMIT = 256
RESTORED_WORDLINES = 2
READ_SHARE = 0.70
WRITE_SHARE = 0.24
TRIM_SHARE = 0.05
RECOVERY_COUNTERS = ("LEVEL2_ATTEMPTS", "SWEEP_ATTEMPTS", "SOFT_ATTEMPTS", "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
UNCORRECTABLE_EVENT = 2
EXIT_CRC_EVENT = 1
UNMAPPED = 0xFFFFFFFF
# The clean walk visits 32,768 map lines at full size
WALK_POLLS = 40_000

# Single instance with GC
MIX_PHASES = 3
MIX_COMMANDS = 600
MIX_FRESH_LPNS = 1500
MIX_RESTORED = 8
# GC runs while the free count is at or below GC_START when GC_STOP is not above it
GC_ALWAYS = 0xFFF
MIX_CORRUPT_PER_PHASE = 4

# Pair of instances
PAIR_PHASES = 2
PAIR_COMMANDS = 200
PAIR_HOST_LPNS = 2000
PAIR_CORRUPT_PER_PHASE = 2


# Narrow superblocks
def superblock_members(geometry, block):
    """One die on every channel, on the chip enable of the superblock number, so that a
    padded stripe costs one die wordline per channel."""
    ce = block % geometry.ces
    return [geometry.die_number(channel, ce) for channel in range(geometry.channels)]


async def release_bring_up(dut, seed=1, clock=True, restored_blocks=0):
    """Full-size bring-up with narrow superblocks, and closed superblocks restored for GC."""
    geometry = FULL_GEOMETRY
    env = AnfEnv(dut, seed=seed, geometry=geometry, capacity=CAPACITY, fill_timeout=FILL_TIMEOUT)
    await env.start(clock=clock)
    await env.reset_dut(8)
    await env.wait_ready(limit=READY_LIMIT_FULL)
    everything = (1 << geometry.dies) - 1
    env.members = {block: superblock_members(geometry, block) for block in range(geometry.blocks)}
    bad_rows = [everything & ~sum(1 << die for die in env.members[block]) for block in range(geometry.blocks)]
    env.erase_counts = {}
    drive = Drive(env)
    env.restored_live = []
    for block in range(restored_blocks):
        size = RESTORED_WORDLINES * (geometry.channels - 1) * SLOTS_PER_DIE_WORDLINE
        lpns = env.fresh_lpns(size)
        live = lpns[::2]
        drive.superblock(block, lpns, set(live), wordlines=RESTORED_WORDLINES)
        env.restored_live += live

    async def load(env):
        env.log.info("loading %d bad-die rows and %d restored superblocks", len(bad_rows), restored_blocks)
        await drive.load_tables(env, bad_rows)

    values = {"GC_WATERMARK": env.compose("GC_WATERMARK", GC_START=0, GC_STOP=1)}
    await env.configure(extra=values, restore=load)

    # Watch erases without keeping every die operation, which would hold every page of data in
    env.watch = MediaWatch(env, [])
    for phy in env.phys:
        phy.listeners.remove(env.watch.recorder.record)
    env.corrupted = {}
    env.phase_reads = []
    env.restored_blocks = list(range(restored_blocks))
    return env


def used_blocks(env):
    """Superblocks restored, programmed or erased so far."""
    blocks = set(env.restored_blocks)
    for entry in env.flash.log:
        if entry[0] == "program":
            blocks.add(entry[2])
        elif entry[0] == "erase":
            blocks.update(block for block, _ in entry[2])
    return blocks


def parity_die(env, block, page):
    members = env.members[block]
    return members[page // onfi.LEVELS % len(members)]


# Corrupt codewords
def corrupt_lpns(env, candidates, count):
    """Replace codeword 0 or 3 of count LPNs by a valid codeword that fails its CRC. Only LPNs
    whose latest copy sits in a stripe with its parity programmed, and at most one damaged
    codeword per stripe position, so that the stripe rebuild can recover each of them."""
    chosen = []
    order = env.rng.permutation(len(candidates))
    for position in order:
        if len(chosen) == count:
            break
        lpn = candidates[int(position)]
        content = env.model.expected_content(lpn)
        updates = env.model.updates.get(lpn, [])
        if content is None or any(update.status is None and not update.lost for update in updates):
            continue
        index = 3 * int(env.rng.integers(2))
        keys = [key for key in env.flash.find_codewords(lpn, index)
                if key[0] != parity_die(env, key[1], key[2]) and env.flash.tags[key].user ==
                content.data[1024 * index:1024 * (index + 1)]]
        if not keys:
            continue
        key = max(keys, key=lambda key: env.flash.tags[key].sequence)
        die, block, page, plane, slot_position = key
        parity = parity_die(env, block, page)
        stripe = (block, page, plane, slot_position)
        if env.flash.pages.get((parity, block, page, plane)) is None or stripe in env.corrupted:
            continue
        env.flash.corrupt_codeword(key)
        env.corrupted[stripe] = lpn
        chosen.append(lpn)
        env.log.info("corrupted codeword %d of lpn %d at die %d block %d page %d plane %d position %d", index, lpn,
                     die, block, page, plane, slot_position)
    return chosen


async def counters(env):
    values = {name: await env.regs.read(name) for name in RECOVERY_COUNTERS}
    for index, name in ((UNCORRECTABLE_EVENT, "uncorrectable events"), (EXIT_CRC_EVENT, "exit CRC events")):
        values[name] = await env.regs.read(env.regs.element("EVENT_COUNT", index))
    return values


# Invariants
def collected_errors(env):
    errors = list(env.errors) + env.frontend.errors + env.model.errors + env.flash.errors + env.watch.errors
    for phy in env.phys:
        errors += phy.errors
    if env.failure:
        errors.append(env.failure)
    return errors


async def log_parked(env, population, label):
    """The LPNs left in superblocks that GC parked, and which of them had a codeword corrupted."""
    corrupted = set(env.corrupted.values())
    entries = map_entries(env)
    for block in sorted(population):
        if not await table_entry(env, "READ_CNT", block) >> PARKED_BIT & 1:
            continue
        left = [lpn for lpn, ppa in enumerate(entries) if ppa != UNMAPPED and split_ppa(ppa)[0] == block]
        env.log.info("%s: superblock %d is parked with LPNs %s, of them corrupted %s", label, block, left[:16],
                     sorted(corrupted & set(left)))


async def check_phase(env, pool, touched, label):
    """The three invariants: reads return the latest acknowledged update, every physical page
    has at most one owner with the valid counts equal to the map's population, and no 1 KiB
    that fails its CRC has reached AXI."""
    started = time.time()
    reads = [command for command in env.phase_reads if command.status == OK and command.read_data is not None]
    for read in reads:
        env.model.check_read(read)
    env.phase_reads = []
    await wait_gc_idle(env, f"GC idle, {label}")
    population = await check_map(env, pool, label, blocks=used_blocks(env), walk_limit=WALK_POLLS)
    await log_parked(env, population, label)
    await read_back(env, sorted(touched), label)
    errors = collected_errors(env)
    for text in errors[:10]:
        env.log.error("%s: %s", label, text)
    assert not errors, f"{label}: {len(errors)} errors, first: {errors[0]}"
    env.log.info("%s: %d reads of the phase checked against the model, %d chunks on AXI checked against their "
                 "media CRC so far, %d zero chunks, invariants held (%.0f s)", label, len(reads),
                 env.chunk_stats["checked"], env.chunk_stats["zeros"], time.time() - started)


class Mix:
    """Random commands over a pool of logical pages, each sent through route(lpn) to an
    instance's environment and its own LPN."""

    def __init__(self, envs, route, rng, log):
        self.envs = envs
        self.route = route
        self.rng = rng
        self.log = log
        self.counts = collections.Counter()
        self.commands = 0

    async def run(self, pool, total, label):
        """total commands, then a flush on every instance. Returns the LPNs written or
        trimmed, per environment."""
        issued = []
        touched = collections.defaultdict(set)
        started = time.time()
        for index in range(total):
            while sum(1 for command in issued[-2 * IN_FLIGHT_LIMIT:] if not command.done.is_set()) \
                    >= IN_FLIGHT_LIMIT:
                await self.envs[0].cycles(200)
            choice = self.rng.random()
            env, lpn = self.route(pool[int(self.rng.integers(len(pool)))])
            if choice < READ_SHARE:
                command = await env.read(lpn)
                env.phase_reads.append(command)
            elif choice < READ_SHARE + WRITE_SHARE:
                command = await env.write(lpn)
                touched[env].add(lpn)
            elif choice < READ_SHARE + WRITE_SHARE + TRIM_SHARE:
                command = await env.trim(lpn)
                touched[env].add(lpn)
            else:
                command = await env.flush()
            issued.append(command)
            self.counts[command.op] += 1
            if index % 250 == 249:
                self.log.info("%s: %d of %d commands queued, %d responded, cycle %d (%.0f s)", label, index + 1,
                              total, sum(1 for command in issued if command.done.is_set()),
                              self.envs[0].cycle(), time.time() - started)
        for env in self.envs:
            issued.append(await env.flush())
        self.commands += len(issued)
        await wait_commands(self.envs[0], issued, limit_cycles=20_000_000)
        self.log.info("%s: %d commands answered at cycle %d, so far %d reads, %d writes, %d trims, %d flushes "
                      "(%.0f s)", label, len(issued), self.envs[0].cycle(), self.counts[READ], self.counts[WRITE],
                      self.counts[TRIM], self.counts[FLUSH], time.time() - started)
        return touched


async def read_corrupted(env, lpns, label):
    """Read each LPN whose codeword was just corrupted, and expect the written data back."""
    if lpns:
        await read_back(env, lpns, f"{label}, corrupted codewords")


async def check_every_valid_count(env, label):
    """VALID_CNT of every superblock against the map's population, with intake stopped and
    GC idle. The window's index steps by itself, so each entry costs three APB accesses."""
    await wait_gc_idle(env, f"GC idle, {label}")
    await clean_walk(env, WALK_POLLS)
    population = collections.Counter(split_ppa(ppa)[0] for ppa in map_entries(env) if ppa != UNMAPPED)
    defs = env.defs
    await env.regs.write("TBL_CTRL", defs["ANF_TBL_VALID_CNT"] | defs["ANF_TBL_CTRL_AUTO_INC_MASK"])
    await env.regs.write("TBL_INDEX", 0)
    errors = []
    for block in range(env.geometry.blocks):
        await env.regs.write("TBL_CMD", defs["ANF_TBL_CMD_READ_MASK"])
        while True:
            status = await env.regs.read("TBL_STATUS")
            if not status & defs["ANF_TBL_STATUS_BUSY_MASK"]:
                break
        if status & defs["ANF_TBL_STATUS_TIMEOUT_MASK"]:
            errors.append(f"superblock {block}: VALID_CNT window read timed out")
            await env.regs.write("TBL_STATUS", defs["ANF_TBL_STATUS_TIMEOUT_MASK"])
            await env.regs.write("TBL_INDEX", block + 1)
            continue
        count = await env.regs.read("TBL_DATA_LO") & 0xFFFFFF
        if count != population[block]:
            errors.append(f"superblock {block}: VALID_CNT {count}, map holds {population[block]}")
    for text in errors[:10]:
        env.log.error("%s: %s", label, text)
    assert not errors, f"{label}: {len(errors)} errors, first: {errors[0]}"
    env.log.info("%s: VALID_CNT of all %d superblocks equals the map population (%d LPNs mapped)", label,
                 env.geometry.blocks, sum(population.values()))
    await env.regs.write("CTRL", defs["ANF_CTRL_INTAKE_ENABLE_MASK"] | defs["ANF_CTRL_SUSPEND_ENABLE_MASK"])


def log_counters(env, before, after, label):
    env.log.info("%s: %s", label, ", ".join(f"{name} +{after[name] - before[name]}" for name in before))


# Single instance
@cocotb.test(timeout_time=400_000, timeout_unit="ms")
async def test_release_mix(dut):
    """A 70/30 read/write mix with trims and flushes on one full-size instance, with GC
    moving and erasing restored superblocks during every phase and codewords that fail their
    CRC on the media. The invariants are checked after every phase."""
    started = time.time()
    env = await release_bring_up(dut, restored_blocks=MIX_RESTORED)
    pool = env.restored_live + env.fresh_lpns(MIX_FRESH_LPNS)
    env.watch.lpns = pool
    before = await counters(env)
    start_cycle = env.cycle()
    mix = Mix([env], lambda lpn: (env, lpn), env.rng, env.log)

    for phase in range(MIX_PHASES):
        label = f"phase {phase}"

        # Keep GC running, so that it takes every closed superblock
        free = await free_count(env)
        await env.regs.write("CTRL", 0)
        await env.regs.write("GC_WATERMARK", env.compose("GC_WATERMARK", GC_START=GC_ALWAYS, GC_STOP=GC_ALWAYS))
        corrupted = corrupt_lpns(env, pool, MIX_CORRUPT_PER_PHASE)
        await env.regs.write("CTRL", env.defs["ANF_CTRL_INTAKE_ENABLE_MASK"] | env.defs["ANF_CTRL_SUSPEND_ENABLE_MASK"])
        env.log.info("%s: free count %d before, %s", label, free, await gc_status(env))

        await read_corrupted(env, corrupted, label)
        touched = await mix.run(pool, MIX_COMMANDS, label)
        await check_phase(env, pool, touched[env] | set(corrupted), label)
        erased, parked = await gc_counts(env)
        env.log.info("%s done at cycle %d: %d victims erased, %d parked, %s", label, env.cycle(), erased, parked,
                     await gc_status(env))

    # Run figures
    await check_every_valid_count(env, "end of run")
    after = await counters(env)
    erased, parked = await gc_counts(env)
    cycles = env.cycle() - start_cycle
    log_counters(env, before, after, "recovery and events over the run")
    env.log.info("run: %d mix commands (%d reads, %d writes, %d trims, %d flushes) and %d commands in all, %d "
                 "cycles from the first phase, %d from reset, %d victims erased, %d parked, %d corrupt codeword "
                 "reads on the dies, %.0f s", mix.commands, mix.counts[READ], mix.counts[WRITE], mix.counts[TRIM],
                 mix.counts[FLUSH], env.frontend.accepted, cycles, env.cycle(), erased, parked,
                 env.flash.stats["corrupt_codeword_reads"], time.time() - started)
    assert erased, "GC erased no victim"
    assert not parked, f"{parked} victims parked, although the stripe rebuild recovers every corrupted codeword"
    assert env.flash.stats["corrupt_codeword_reads"], "no corrupt codeword was read"
    env.errors += env.watch.errors
    env.finish()


# Pair of instances
class InstanceScope:
    """One anf_tb of anf_tb_pair, seen by AnfEnv as a top level: the clock and the testbench
    reset are shared, the block reset, APB and interrupt are the pair's ports of that side."""

    OWN = ("rst_n", "irq", "s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
           "s_apb_pstrb", "s_apb_pprot", "s_apb_prdata", "s_apb_pready", "s_apb_pslverr")
    SHARED = ("clk", "tb_rst_n")

    def __init__(self, top, side):
        self._top = top
        self._side = side
        self._inner = getattr(top, f"u_{side}")
        self._log = logging.getLogger(f"cocotb.{side}")
        self._name = f"{top._name}.u_{side}"

    def __getattr__(self, name):
        if name in self.SHARED:
            return getattr(self._top, name)
        if name in self.OWN:
            return getattr(self._top, f"{name}_{self._side}")
        return getattr(self._inner, name)

    def __getitem__(self, key):
        return self._inner[key]

    def __dir__(self):
        return list(self.OWN) + list(self.SHARED) + dir(self._inner)


async def reset_edge(dut, sides):
    """Take every reset input high and then low before the clock starts."""
    for level in (1, 0):
        dut.tb_rst_n.value = level
        for side in sides:
            getattr(dut, f"rst_n_{side}").value = level
        await Timer(CLOCK_NS, unit="ns")


async def run_pair(dut):
    """Two full-size instances behind a front end that sends logical page n to the instance
    n mod 2 as its page n div 2. A 70/30 mix with trims and flushes over both, with codewords
    that fail their CRC on both media. The invariants are checked on both after every phase."""
    started = time.time()
    sides = ("even", "odd")

    # Give every reset a falling edge before the first clock edge. A flop whose reset input starts
    # at 0 from random values sees no edge and keeps its random state until the first clock edge,
    # where the assertions would sample it with the reset synchronizer still random.
    await reset_edge(dut, sides)
    dut._log.info("both resets taken high and then low before the clock starts")

    # Bring both up at once, the even side first because it starts the clock
    tasks = []
    for number, side in enumerate(sides):
        tasks.append(cocotb.start_soon(release_bring_up(InstanceScope(dut, side), seed=1 + number,
                                                        clock=number == 0)))
        await Timer(10 * CLOCK_NS, unit="ns")
    envs = [await task for task in tasks]

    def route(lpn):
        return envs[lpn & 1], lpn >> 1

    pool = [int(lpn) for lpn in envs[0].rng.choice(2 * CAPACITY, PAIR_HOST_LPNS, replace=False)]
    pools = {env: sorted({local for host in pool for target, local in [route(host)] if target is env})
             for env in envs}
    for env, side in zip(envs, sides):
        env.watch.lpns = pools[env]
        env.log.info("%s instance: %d of the %d host LPNs", side, len(pools[env]), len(pool))
    before = {env: await counters(env) for env in envs}
    start_cycle = envs[0].cycle()
    mix = Mix(envs, route, envs[0].rng, dut._log)

    # Fill one stripe wordline on each side through the router, so that closed stripes hold data to corrupt
    stripe = (FULL_GEOMETRY.channels - 1) * SLOTS_PER_DIE_WORDLINE
    filled = collections.Counter()
    writes = []
    for host in pool:
        env, lpn = route(host)
        if filled[env] < stripe:
            filled[env] += 1
            writes.append(await env.write(lpn))
    for env in envs:
        writes.append(await env.flush())
    await wait_commands(envs[0], writes, limit_cycles=4_000_000)
    dut._log.info("%d writes through the router filled one stripe wordline on each side by cycle %d",
                  len(writes) - len(envs), envs[0].cycle())

    for phase in range(PAIR_PHASES):
        label = f"phase {phase}"
        corrupted = {env: corrupt_lpns(env, pools[env], PAIR_CORRUPT_PER_PHASE) for env in envs}
        for env in envs:
            await read_corrupted(env, corrupted[env], label)
        touched = await mix.run(pool, PAIR_COMMANDS, label)
        checks = [cocotb.start_soon(check_phase(env, pools[env], touched[env] | set(corrupted[env]),
                                                f"{label}, {side} instance")) for env, side in zip(envs, sides)]
        for check in checks:
            await check
        dut._log.info("%s done at cycle %d", label, envs[0].cycle())

    # Run figures
    checks = [cocotb.start_soon(check_every_valid_count(env, f"end of run, {side} instance"))
              for env, side in zip(envs, sides)]
    for check in checks:
        await check
    cycles = envs[0].cycle() - start_cycle
    for env, side in zip(envs, sides):
        log_counters(env, before[env], await counters(env), f"{side} instance, recovery and events over the run")
        env.log.info("%s instance: %d commands accepted, %d corrupt codeword reads on the dies", side,
                     env.frontend.accepted, env.flash.stats["corrupt_codeword_reads"])
    dut._log.info("run: %d mix commands (%d reads, %d writes, %d trims, %d flushes) and %d commands in all, %d "
                  "cycles from the first phase, %d from reset, %.0f s", mix.commands, mix.counts[READ],
                  mix.counts[WRITE], mix.counts[TRIM], mix.counts[FLUSH], sum(env.frontend.accepted for env in envs),
                  cycles, envs[0].cycle(), time.time() - started)
    for env in envs:
        assert env.flash.stats["corrupt_codeword_reads"], "no corrupt codeword was read"
        env.errors += env.watch.errors
        env.finish()


@cocotb.test(timeout_time=400_000, timeout_unit="ms")
async def test_release_pair(dut):
    """The pair, run from zeros."""
    await run_pair(dut)


@cocotb.test(timeout_time=400_000, timeout_unit="ms")
async def test_release_pair_random(dut):
    """The pair, run from random start values of every flop."""
    await run_pair(dut)
