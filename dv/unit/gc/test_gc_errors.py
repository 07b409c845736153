"""Refresh flags from level-1 corrected-bit counts (cocotb)."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from test_gc_unit import BLOCKS, COUNT_MASK, FLAGGED_BIT, TBL_READS, WATCHDOG_US, finish, ppa_of, start

ERRORS_MAX = (1 << 14) - 1


class ResultDriver:
    """Level-1 results offered as anf_bf does: held until taken, flagged in the model when taken. A limit of
    zero flags nothing."""

    def __init__(self, env):
        self.env = env
        self.offer = None
        self.offered = 0
        self.taken = 0
        self.stalls = 0
        self.limit = 0

    def set_limit(self, limit):
        self.limit = limit
        self.env.dut.refresh_errors.value = limit

    def drive(self):
        dut = self.env.dut
        dut.l1_result_valid.value = int(self.offer is not None)
        if self.offer is not None:
            dut.l1_result_ppa.value = ppa_of(self.offer[0], self.offer[2])
            dut.l1_result_errors.value = self.offer[1]

    async def step(self):
        """One edge: sample the handshakes, check window answers, then apply what was taken."""
        env = self.env
        dut = env.dut
        await ReadOnly()
        taken = self.offer is not None and bool(dut.l1_result_ready.value)
        if self.offer is not None and not taken:
            self.stalls += 1
        if dut.tbl_rsp_valid.value:
            env.check_response(int(dut.tbl_rsp_data.value))
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        env.cycle += 1
        if taken:
            block, errors, _ = self.offer
            if self.limit and errors >= self.limit:
                env.model.flagged[block] = True
            self.taken += 1
            self.offer = None


def pick_errors(rng, limit):
    """Mostly one bit short of the limit, so that a lost flag is not hidden by a later one."""
    choice = rng.random()
    if choice < 0.5:
        return max(0, limit - 1)
    if choice < 0.8:
        return rng.randrange(0, limit + 1)
    if choice < 0.9:
        return limit
    return rng.randrange(limit, ERRORS_MAX + 1)


async def run_traffic(env, results, cycles, result_rate, read_rate, recov_rate, hot, bursts=False):
    """Results beside host and recovery reads, which take the read-count table ahead of flags. With bursts,
    host reads come every cycle for 40 cycles in 80, as in the read count test."""
    dut = env.dut
    rng = env.rng
    for cycle in range(cycles):
        if results.offer is None and rng.random() < result_rate:
            results.offer = (env.hot_block(hot), pick_errors(rng, results.limit), rng.randrange(1 << 19))
            results.offered += 1
        results.drive()
        read = (cycle % 80 < 40 if bursts else rng.random() < read_rate) and bool(dut.read_ready.value)
        dut.read_valid.value = int(read)
        if read:
            block = env.hot_block(hot)
            dut.read_ppa.value = ppa_of(block, rng.randrange(1 << 19))
            env.model.read(block)
        recov = rng.random() < recov_rate and bool(dut.recov_read_ready.value)
        dut.recov_read_valid.value = int(recov)
        if recov:
            block = env.hot_block(hot)
            dut.recov_read_ppa.value = ppa_of(block, rng.randrange(1 << 19))
            env.model.read(block)
        await results.step()
    dut.read_valid.value = 0
    dut.recov_read_valid.value = 0
    while results.offer is not None:
        results.drive()
        await results.step()
    dut.l1_result_valid.value = 0
    for _ in range(24):
        await results.step()


async def check_entries(env, results, label):
    for block in range(BLOCKS) if BLOCKS <= 64 else range(64):
        await env.window_read(TBL_READS, block)
    for _ in range(8):
        await results.step()
    for item in env.pending_reads:
        env.errors.append(f"{label}: read count entry {item[2]} got no answer")
    env.pending_reads.clear()
    flagged = [block for block in range(BLOCKS) if env.model.flagged[block]]
    env.dut._log.info("%s: %d results taken of %d offered, %d stalled cycles, flagged %s", label, results.taken,
                      results.offered, results.stalls, flagged)


async def clear_flags(env, blocks):
    for block in blocks:
        await env.window_write(TBL_READS, block, env.model.reads[block] & COUNT_MASK)
        env.model.flagged[block] = False


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def corrected_bits_flag_refresh(dut):
    """Results at or above REFRESH_ERRORS flag their superblock and none is lost, also while reads hold the
    table and results come every cycle. Flags cleared through the window are set again by the next result."""
    env = await start(dut, 11)
    rng = env.rng
    results = ResultDriver(env)
    results.set_limit(40)
    dut.l1_result_valid.value = 0
    await env.quiet(4)
    hot = rng.sample(range(BLOCKS), min(BLOCKS, 8))

    # Sparse results as eight channels deliver them
    for round_index in range(6):
        await clear_flags(env, [b for b in range(BLOCKS) if env.model.flagged[b]])
        await run_traffic(env, results, 250, 0.12, 0.3, 0.1, hot)
        await check_entries(env, results, f"sparse results, round {round_index}")

    # Results every cycle while bursts of host reads hold the table
    stalls = results.stalls
    for round_index in range(6):
        await clear_flags(env, [b for b in range(BLOCKS) if env.model.flagged[b]])
        await run_traffic(env, results, 160, 1.0, 0.0, 0.0, hot, bursts=True)
        await check_entries(env, results, f"results every cycle, round {round_index}")
    if results.stalls == stalls:
        env.errors.append("the result port was never held, so the queue was not filled")

    # A cleared flag is set again by the same superblock
    for round_index in range(6):
        again = [b for b in range(BLOCKS) if env.model.flagged[b]][:3] or hot[:3]
        await clear_flags(env, again)
        await run_traffic(env, results, 200, 0.3, 0.5, 0.1, again)
        await check_entries(env, results, f"flags set again, round {round_index}")

    # Zero flags no result, the largest value only results at it
    for limit in (0, ERRORS_MAX):
        await clear_flags(env, [b for b in range(BLOCKS) if env.model.flagged[b]])
        results.set_limit(limit)
        await env.quiet(2)
        await run_traffic(env, results, 400, 0.25, 0.3, 0.0, hot)
        await check_entries(env, results, f"limit {limit}")
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def zero_limit_turns_off_corrected_bits(dut):
    """REFRESH_ERRORS at 0 flags no superblock for its corrected bits, whatever the count, while the read-count,
    escalation and no-parity flags still set. A limit written back above zero flags again at once."""
    env = await start(dut, 17)
    rng = env.rng
    results = ResultDriver(env)
    results.set_limit(0)
    dut.l1_result_valid.value = 0
    dut.refresh_flag_valid.value = 0
    await env.quiet(4)
    hot = rng.sample(range(BLOCKS), min(BLOCKS, 6))

    # Results with any count, up to the largest, at a limit of zero
    for round_index in range(3):
        await run_traffic(env, results, 300, 0.5, 0.3, 0.1, hot)
        await check_entries(env, results, f"limit 0, round {round_index}")
    dut._log.info("limit 0: %d results taken, none may flag", results.taken)

    # The other triggers still flag at a limit of zero
    escalated, no_parity, disturbed = hot[0], hot[1], hot[2]
    dut.refresh_flag_valid.value = 1
    dut.refresh_flag.value = escalated
    await env.step()
    dut.refresh_flag_valid.value = 0
    env.model.flagged[escalated] = True
    dut.no_parity_valid.value = 1
    dut.no_parity_block.value = no_parity
    while True:
        await ReadOnly()
        taken = bool(dut.no_parity_ready.value)
        await FallingEdge(dut.clk)
        if taken:
            break
    dut.no_parity_valid.value = 0
    env.model.flagged[no_parity] = True
    limit = env.model.reads[disturbed] + 3
    dut.read_disturb_limit.value = limit
    env.model.limit = limit
    await env.quiet(2)
    for _ in range(3):
        dut.read_valid.value = 1
        dut.read_ppa.value = ppa_of(disturbed, rng.randrange(1 << 19))
        env.model.read(disturbed)
        await env.step()
        dut.read_valid.value = 0
    await env.quiet(8)
    await check_entries(env, results, "escalation, no parity and read count at limit 0")
    for block in (escalated, no_parity, disturbed):
        if not env.model.flagged[block]:
            env.errors.append(f"superblock {block} not flagged in the model")
    env.model.limit = 1_000_000
    dut.read_disturb_limit.value = env.model.limit

    # A limit above zero flags at once
    await clear_flags(env, [b for b in range(BLOCKS) if env.model.flagged[b]])
    results.set_limit(1)
    await env.quiet(2)
    await run_traffic(env, results, 300, 0.3, 0.3, 0.0, hot)
    await check_entries(env, results, "limit 1 after 0")
    if not any(env.model.flagged):
        env.errors.append("no result flagged at a limit of 1")
    finish(env)
