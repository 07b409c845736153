"""Testbench plumbing against the stand-in design"""

import cocotb

from dv.env.env import AnfEnv
from dv.env.refmodel import BUS_ERROR


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_write_statuses(dut):
    """Writes, some with SLVERR on their fetch, and trims under backpressure on every port."""
    env = AnfEnv(dut)
    await env.start()
    await env.init()
    env.set_backpressure(80, 100, 0.3)
    commands = []
    for index, lpn in enumerate(env.fresh_lpns(20)):
        if index % 3 == 0:
            command = await env.write(lpn, allowed={BUS_ERROR})
            env.data_ram.read_errors.add(command.addr + 1024 * (index % 4), 32, 1)
        else:
            command = await env.write(lpn)
        commands.append(command)
        commands.append(await env.trim(lpn))
    commands.append(await env.flush())
    await env.wait_done(commands)
    dut._log.info("%d commands responded, %d fetch errors injected", len(commands),
                  env.data_ram.read_errors.hits)
    assert env.data_ram.read_errors.hits == 7
    env.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_watchdog_fires(dut):
    """A response held back forever ends the wait as a failure, not a hang."""
    env = AnfEnv(dut)
    await env.start()
    await env.init()
    env.watchdog_window = 5000
    env.frontend.set_backpressure(0, 255)
    read = await env.read(env.fresh_lpns(1)[0])
    try:
        await env.wait_done([read], 40_000)
    except AssertionError as error:
        dut._log.info("wait ended with: %s", error)
    else:
        raise AssertionError("a response came back while the response port was stalled")
