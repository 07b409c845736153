"""INVALID answers that meet completions at the response queue"""

import cocotb

from dv.env.refmodel import INVALID, OK, READ, TRIM
from top_helpers import bring_up

ROUNDS = 96


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_invalid_among_completions(dut):
    """Trims, unmapped reads and out-of-range commands back to back: every command answers once."""
    env = await bring_up(dut, backpressure=False)
    await env.wait_quiet(5000)

    # Alternate a command that completes with one the apply stage refuses
    commands = []
    invalid = []
    for index, lpn in enumerate(env.fresh_lpns(ROUNDS)):
        commands.append(await env.read(lpn) if index % 8 == 0 else await env.trim(lpn))
        refused = await env.raw(TRIM if index % 2 else READ, env.capacity + index)
        commands.append(refused)
        invalid.append(refused)
    dut._log.info("queued %d commands, %d of them out of range", len(commands), len(invalid))

    await env.wait_done(commands, 400_000)
    for command in commands:
        expected = INVALID if command in invalid else OK
        assert command.status == expected, f"{command.name()} returned {command.status}"
    dut._log.info("every command answered")
    env.finish()
