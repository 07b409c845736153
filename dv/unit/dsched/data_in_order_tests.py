# Data-in order among the dies of a channel

import cocotb

from test_dsched_unit import CH_PROG_CW, CHANNELS, WATCHDOG_US, check_program, check_ready_dies, setup


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_data_in_round_robin(dut):
    """Two dies that wait behind a third's data in get the bus in round-robin order after it."""
    bench = await setup(dut)
    channel = 0
    holder, first, second = (channel + CHANNELS * ce for ce in (3, 0, 1))

    # Start the data in of the last die of the channel
    bench.job(60, holder, 8, 0)
    await bench.wait_for(lambda: bench.commands(holder, CH_PROG_CW), 20000, "first data in")
    dut._log.info("die %d holds the data in, queueing programs for dies %d and %d", holder, second, first)

    # Queue the later die first, so that only the turn order can put the other ahead
    bench.job(61, second, 8, 0)
    bench.job(62, first, 8, 0)
    await bench.wait_for(lambda: bench.commands(first, CH_PROG_CW) and bench.commands(second, CH_PROG_CW),
                         20000, "both data ins")
    held_end = bench.commands(holder, CH_PROG_CW)[-1]["cycle"]
    starts = {die: bench.commands(die, CH_PROG_CW)[0]["cycle"] for die in (first, second)}
    dut._log.info("die %d data in ended at cycle %d, then die %d started at %d and die %d at %d",
                  holder, held_end, first, starts[first], second, starts[second])
    assert starts[first] > held_end and starts[second] > held_end, "a data in split the held one"
    assert starts[first] < starts[second], (
        f"die {second} got the bus before die {first}, which follows die {holder} in the round robin")

    await bench.wait_for(lambda: len(bench.job_dones) == 3, 20000, "program dones")
    for job, die in ((60, holder), (61, second), (62, first)):
        check_program(bench, die, job, 8, 0)
    check_ready_dies(bench)
