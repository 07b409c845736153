"""Top-level tests of the design review cases"""

import cocotb

from dv.env import onfi, refmodel
from dv.env.refmodel import OK
from top_helpers import (SLOTS_PER_DIE_WORDLINE, OpRecorder, bring_up, expected_place, located, parity_mismatches,
                         slot_of, stripe_members, write_and_flush)

# Map commit and response after the program's status read
RESPONSE_ALLOWANCE = 2_000
AGE_LIMIT = 20_000


async def stripe_frozen_bad_row(dut, reread_first, reread_second=True):
    """A BAD_DIE window write to a superblock that holds data moves no stripe member
    or parity, and the earlier data still reads back."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    members = stripe_members(env)
    per_stripe = (len(members) - 1) * SLOTS_PER_DIE_WORDLINE
    first = list(range(per_stripe))
    await write_and_flush(env, first)
    before = {lpn: located(env, lpn, members) for lpn in first}
    block = before[first[0]][1]
    marked = members[2]

    dut._log.info("marking die %d bad in the frozen row of superblock %d, which holds data", marked, block)
    table = env.defs["ANF_TBL_BAD_DIE"]
    await env.write_table(table, [1 << marked], start_index=block)

    dut._log.info("reading back stripe 0 and writing stripe 1 of the same superblock")
    reads = [await env.read(lpn) for lpn in first]
    second = list(range(per_stripe, 2 * per_stripe))
    writes = await write_and_flush(env, second)
    await env.wait_done(reads)
    for read in reads:
        assert read.status == OK, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
    moved = [lpn for lpn in first if slot_of(env, lpn, members) != before[lpn]]
    assert not moved, f"{len(moved)} LPNs of stripe 0 moved, first {moved[:4]}"

    # Check that stripe 1 kept the members the superblock was opened with
    errors = []
    for index, command in enumerate(sorted(writes[:-1], key=lambda item: item.seq)):
        die, page, plane, slot, parity = expected_place(env, index, members, wordline_base=1)
        place = slot_of(env, command.lpn, members)
        if place != (die, block, page, plane, slot):
            errors.append(f"lpn {command.lpn} at {place}, expected {(die, block, page, plane, slot)}")
    assert not errors, f"{len(errors)} writes of stripe 1 off the frozen membership, first: {errors[0]}"
    await env.wait_quiet(30_000, 2_000_000)
    for wordline in range(2):
        _, mismatches = parity_mismatches(env, block, wordline, members)
        assert not mismatches, f"stripe {wordline}: parity differs at {mismatches[:4]}"

    final = (first if reread_first else []) + (second if reread_second else [])
    dut._log.info("reading back %d LPNs after the parity programs", len(final))
    reads = [await env.read(lpn) for lpn in final]
    await env.wait_done(reads)
    env.finish()


# Stripe 0 was read back once after the BAD_DIE write
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_stripe_frozen_bad_row(dut):
    """The frozen row without a final read-back. The reference model still checks the reads of
    stripe 0 after the BAD_DIE write, and the membership and parity of stripe 1 are checked."""
    await stripe_frozen_bad_row(dut, reread_first=False, reread_second=False)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_stripe_frozen_bad_row_long(dut):
    """The frozen row with a final read-back of stripes 0 and 1."""
    await stripe_frozen_bad_row(dut, reread_first=True)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_read_flood_write_progress(dut):
    """A steady read stream on one die does not hold back that die's program: every
    write to the die responds within the age limit plus one program time."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    await env.regs.write("AGE_LIMIT", AGE_LIMIT)

    # Turn suspend off so that flood reads cannot stretch the program itself
    await env.regs.write("CTRL", env.defs["ANF_CTRL_INTAKE_ENABLE_MASK"])
    recorder = OpRecorder(env)
    members = stripe_members(env)
    per_stripe = (len(members) - 1) * SLOTS_PER_DIE_WORDLINE
    await write_and_flush(env, list(range(per_stripe)))
    await env.wait_quiet(1000)

    # Stripe 1 fills die 0 and then die 2, so die 2 is flooded
    flooded = members[2]
    targets = [lpn for lpn in range(per_stripe) if located(env, lpn)[0] == flooded]
    assert len(targets) == SLOTS_PER_DIE_WORDLINE, f"die {flooded} holds {len(targets)} slots"
    stop = []
    flood = []

    async def read_flood():
        index = 0
        while not stop:
            waiting = [read for read in flood if not read.done.is_set()]
            if len(waiting) < 12:
                flood.append(await env.read(targets[index % len(targets)]))
                index += 1
            else:
                await env.cycles(50)

    cocotb.start_soon(read_flood())
    await env.cycles(20_000)
    dut._log.info("%d flood reads issued before the writes", len(flood))

    writes = [await env.write(lpn) for lpn in range(per_stripe, per_stripe + 2 * SLOTS_PER_DIE_WORDLINE)]
    await env.wait_done(writes, 3_000_000)
    stop.append(True)
    await env.wait_done(flood)

    # Bound: age limit, one read already running, two wordline data ins and the program
    timing = env.onfi_timing()
    die_timing = env.flash.timing
    read_service = die_timing.t_r + 4 * onfi.CW_WORDS + timing["t_ccs"] + timing["t_rhw"]
    data_in = onfi.LEVELS * 2 * (onfi.PAGE_TRANSFER_CYCLES + timing["t_adl"] + 16 + timing["t_wb"])
    # The aged program can first wait for a data in that another die of its channel has started
    bound = AGE_LIMIT + read_service + 2 * data_in + die_timing.t_prog + RESPONSE_ALLOWANCE
    on_die = [command for command in writes if located(env, command.lpn)[0] == flooded]
    latencies = [command.response_cycle - command.accept_cycle for command in on_die]
    reads_on_die = len([entry for entry in recorder.of_kind("read", "read_queue") if entry[1] == flooded])
    dut._log.info("die %d: %d page reads during the run, %d flood reads", flooded, reads_on_die, len(flood))
    dut._log.info("writes to die %d: worst response %d cycles over %d writes (bound %d)", flooded,
                  max(latencies) if latencies else -1, len(latencies), bound)
    env.finish()
    assert len(on_die) == SLOTS_PER_DIE_WORDLINE, f"{len(on_die)} of the writes reached die {flooded}"
    assert max(latencies) <= bound, f"write to die {flooded} took {max(latencies)} cycles, bound {bound}"
