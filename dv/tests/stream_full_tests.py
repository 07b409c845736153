"""Streaming read run of the full-size design (eight channels of eight dies)"""

import cocotb

from dv.env import die_model, onfi
from dv.env.env import AnfEnv
from dv.env.refmodel import OK
from nand_tests import ARRAY_READ_CYCLES, CHANNEL_BUSY_LIMIT, STREAM_BER, StreamProbe
from top_helpers import SLOTS_PER_DIE_WORDLINE, stripe_members, write_and_flush

FULL_GEOMETRY = onfi.Geometry(channels=8, ces=8, blocks=4096, wordlines=512)
# The superblock walk covers 4,096 blocks at this size
READY_LIMIT_FULL = 8 * 4096
STRIPES = 2


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def test_read_stream_full(dut):
    """Every die of eight channels reads its pages at the full-size array read time with
    0.3% raw bit errors: channel busy on every channel and array reads per page."""
    errors = die_model.ErrorModel(base_ber=STREAM_BER)
    env = AnfEnv(dut, fill_timeout=0xFFFFFF, backpressure=False, errors=errors, geometry=FULL_GEOMETRY,
                 capacity=1 << 14)
    await env.start()
    await env.reset_dut(8)
    await env.wait_ready(limit=READY_LIMIT_FULL)
    await env.configure()
    members = stripe_members(env)
    lpns = list(range(STRIPES * (len(members) - 1) * SLOTS_PER_DIE_WORDLINE))
    dut._log.info("writing %d LPNs over %d dies, %d stripes", len(lpns), len(members), STRIPES)
    await write_and_flush(env, lpns)
    await env.wait_quiet(1000)

    dut._log.info("array read set to %d cycles for the read stream", ARRAY_READ_CYCLES)
    timing = die_model.DieTiming.realistic()
    env.flash.timing.t_r = ARRAY_READ_CYCLES
    env.flash.timing.t_rcbsy = timing.t_rcbsy
    await env.regs.write("TIMEOUT_READ", 20 * ARRAY_READ_CYCLES)
    stats_before = dict(env.flash.stats)
    reads_by_lpn = {}
    probe = StreamProbe(env, reads_by_lpn)

    start = env.cycle()
    reads = []
    for lpn in lpns:
        read = await env.read(lpn)
        reads_by_lpn[lpn] = read
        reads.append(read)
        if len(reads) % 500 == 0:
            dut._log.info("%d reads queued at cycle %d", len(reads), env.cycle())
    await env.wait_done(reads, 40_000_000)
    dut._log.info("%d reads in %d cycles", len(reads), env.cycle() - start)

    shares = {}
    for channel in range(env.geometry.channels):
        share, window = probe.busy_share(channel)
        shares[channel] = share
        dut._log.info("channel %d: data bus busy %.1f%% of %d cycles (limit %.0f%%)", channel, 100 * share, window,
                      100 * CHANNEL_BUSY_LIMIT)
    codewords = sum(len(spans) for spans in probe.spans.values())
    array_ops = (env.flash.stats["array_reads"] - stats_before.get("array_reads", 0)
                 + env.flash.stats["cache_reads"] - stats_before.get("cache_reads", 0))
    pages = codewords / onfi.CW_PER_PAGE
    dut._log.info("array reads per page moved: %.3f (%d array reads, %.1f pages)",
                  array_ops / pages if pages else float("nan"), array_ops, pages)
    failed = [read for read in reads if read.status != OK]
    dut._log.info("%d of %d reads returned a status other than OK", len(failed), len(reads))
    env.finish()
    for channel, share in shares.items():
        assert share >= CHANNEL_BUSY_LIMIT, f"channel {channel} busy {100 * share:.1f}% < 90%"
    assert not failed, f"{failed[0].name()} returned a status other than OK"
