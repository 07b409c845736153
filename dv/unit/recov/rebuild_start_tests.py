"""Open-stripe rebuilds that fail at their start"""

import cocotb

from rebuild_unit_tests import DEC_FAIL, WATCHDOG_US, check_outcome, random_stripe, request_for, start


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def open_stripe_start_fails(dut):
    """An open stripe without parity, a read of its parity die and a read of a die that
    was XORed out each fail without a peer or accumulator read, and the context then
    rebuilds an open stripe that qualifies."""
    bench, rng = await start(dut, 97)
    cases = []

    # Build the three open stripes that do not qualify
    lpn = 0x2345
    no_parity = random_stripe(rng, bench, cw_index=1, failed_lpn=lpn, open_=True, no_parity=True, member_count=bench.dies)
    cases.append(("no parity", no_parity, no_parity.failed))
    parity = random_stripe(rng, bench, cw_index=1, failed_lpn=lpn, open_=True, member_count=bench.dies)
    cases.append(("parity die", parity, parity.parity_die))
    xored = random_stripe(rng, bench, cw_index=1, failed_lpn=lpn, open_=True, member_count=bench.dies)
    xored.xored.add(xored.failed)
    cases.append(("XORed-out die", xored, xored.failed))

    # Run each one alone and check that it ends without a read
    for number, (name, stripe, die) in enumerate(cases):
        context = number % bench.contexts
        desc = request_for(stripe, context, 20 + number, 1, lpn)
        desc["ppa"] = stripe.ppa(die)
        await bench.run([(context, stripe, desc)])
        check_outcome(bench, stripe, desc, DEC_FAIL)
        reads = [d for c, d, _ in bench.reads if c == context]
        accumulator = [s for s, _ in bench.acc_reads if s is stripe]
        dut._log.info("%s: DEC_FAIL, %d peer reads, %d accumulator reads", name, len(reads), len(accumulator))
        assert not reads, f"{name}: peer reads {reads}"
        assert not accumulator, f"{name}: the accumulator entry was read"
        assert int(dut.acc_hold_valid.value) == 0, f"{name}: an entry is held after the rebuild ended"
        bench.reads.clear()

    # Rebuild a qualifying open stripe in the same context
    context = 0
    lpn = 0x3456
    stripe = random_stripe(rng, bench, cw_index=1, failed_lpn=lpn, open_=True, member_count=bench.dies)
    data = [d for d in stripe.members if d != stripe.parity_die and d != stripe.failed]
    stripe.open_data([stripe.failed] + data)
    desc = request_for(stripe, context, 30, 1, lpn)
    await bench.run([(context, stripe, desc)])
    check_outcome(bench, stripe, desc, 0)
    dut._log.info("qualifying open stripe delivered after the failures")
    assert bench.attempts == len(cases) + 1 and bench.successes == 1, \
        f"counters: {bench.attempts} attempts, {bench.successes} successes"
