"""Die resets that time out"""

import cocotb

from dv.env import refmodel
from dv.env.refmodel import OK
from gc_flow_tests import set_register
from gc_tests import table_entry, wait_commands
from top_helpers import DIE_TIMEOUT_EVENT, OpRecorder, bring_up, event_count, located, write_and_flush

NO_FILL_TIMEOUT = 0xFFFFFF
TIMEOUT_READ = 6_000
TIMEOUT_RESET = 4_000
PENDING_ROW = 1 << 12
# Ready/busy stays low for 2.5 reset timeouts from the first FFh, so that two resets time out
# and the third completes well before its own timeout
RESET_HOLD = 10_000
EXPECTED_RESETS = 3
# Timer start, synchronizer and sequencer latency on an idle channel
TIMER_SLACK = 500
# Fresh read, data out, decode and AXI write of one slot after the die is ready again
READ_AFTER_RELEASE = 15_000
WRITES = 4


class ResetHold:
    """Keeps ready/busy of one die low after each FFh until RESET_HOLD cycles after the first
    one, and lets the die reset as usual from then on."""

    def __init__(self, env, die):
        self.die = die
        self.release = None
        flash = env.flash
        original = flash.do_reset

        def reset(state, op, now):
            actions = original(state, op, now)
            if state.number != self.die:
                return actions
            if self.release is None:
                self.release = now + RESET_HOLD
                env.log.info("die %d: first FFh at cycle %d, ready/busy held low until cycle %d", self.die, now,
                             self.release)
            if now < self.release:
                for action in actions:
                    action.cycles = self.release - now
                env.log.info("die %d: FFh at cycle %d, still busy for %d cycles", self.die, now, self.release - now)
            return actions

        flash.do_reset = reset


def operations_of(recorder, die, since):
    return [(kind, op) for kind, number, _, op in recorder.ops if number == die and op.start >= since]


def check_resets(errors, resets, stuck_at, release):
    """The read times out once, then each FFh that finds the die still busy times out in turn."""
    if not resets:
        errors.append(f"no FFh after the read that stayed busy from cycle {stuck_at}")
        return
    first = resets[0].end - stuck_at
    if not TIMEOUT_READ <= first <= TIMEOUT_READ + TIMER_SLACK:
        errors.append(f"first FFh {first} cycles after the read's 30h, expected {TIMEOUT_READ} to "
                      f"{TIMEOUT_READ + TIMER_SLACK} (TIMEOUT_READ)")
    for earlier, later in zip(resets, resets[1:]):
        gap = later.end - earlier.end
        if not TIMEOUT_RESET <= gap <= TIMEOUT_RESET + TIMER_SLACK:
            errors.append(f"FFh at cycle {later.end} follows the FFh at {earlier.end} by {gap} cycles, expected "
                          f"{TIMEOUT_RESET} to {TIMEOUT_RESET + TIMER_SLACK} (TIMEOUT_RESET)")
    last = resets[-1].end
    if last + TIMEOUT_RESET + TIMER_SLACK < release:
        errors.append(f"no FFh after the one at cycle {last}, although the die stayed busy until cycle {release}, "
                      f"{release - last} cycles later (TIMEOUT_RESET {TIMEOUT_RESET})")
    if len(resets) != EXPECTED_RESETS:
        errors.append(f"{len(resets)} FFh sent while the die was busy, expected {EXPECTED_RESETS} (a read timeout and "
                      f"two reset timeouts)")


# Reset that keeps timing out
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_reset_timeout_repeats(dut):
    """A host read of die 1 holds ready/busy low, and so does every FFh for RESET_HOLD cycles
    from the first one. Each FFh that times out must be followed by another FFh with the
    die-timeout event, no other command may reach the die before a reset has completed, and
    the read must then return its data from a fresh read."""
    env = await bring_up(dut, fill_timeout=NO_FILL_TIMEOUT, backpressure=False)
    await set_register(env, "TIMEOUT_READ", TIMEOUT_READ)
    await set_register(env, "TIMEOUT_RESET", TIMEOUT_RESET)

    # Write a few LPNs to the first data die of superblock 0
    lpns = env.fresh_lpns(WRITES)
    commands = await write_and_flush(env, lpns)
    for command in commands:
        assert command.status == OK, f"{command.name()} returned {refmodel.STATUS_NAMES[command.status]}"
    await env.wait_quiet(2000)
    die, block, page, plane, slot = located(env, lpns[0])
    dut._log.info("lpn %d at die %d block %d page %d plane %d slot %d, TIMEOUT_READ %d, TIMEOUT_RESET %d",
                  lpns[0], die, block, page, plane, slot, TIMEOUT_READ, TIMEOUT_RESET)

    # Make the read and the resets after it stay busy
    env.flash.inject("stuck_read", die, block, page)
    hold = ResetHold(env, die)
    recorder = OpRecorder(env)
    events = await event_count(env, DIE_TIMEOUT_EVENT)
    read = await env.read(lpns[0])
    dut._log.info("read of lpn %d queued at cycle %d", lpns[0], env.cycle())
    limit = TIMEOUT_READ + RESET_HOLD + READ_AFTER_RELEASE + 20_000
    unanswered = None
    try:
        await wait_commands(env, [read], limit)
    except AssertionError as error:
        unanswered = str(error)
    await env.cycles(2000)

    # Collect what reached the die
    stuck = [entry[4] for entry in env.flash.log if entry[0] == "stuck_read" and entry[1] == die]
    assert stuck, f"the read of die {die} block {block} page {page} was never sent"
    stuck_at = stuck[0]
    release = hold.release
    operations = operations_of(recorder, die, stuck_at)
    held = [(kind, op) for kind, op in operations if release is not None and op.start < release]
    resets = [op for kind, op in held if kind == "reset"]
    others = [(kind, op) for kind, op in held if kind != "reset" and op.end > stuck_at]
    after = [(kind, op) for kind, op in operations if release is not None and op.start >= release]
    for kind, op in operations:
        dut._log.info("die %d: %s from cycle %d to %d, %s", die, kind, op.start, op.end, op.describe())
    timeouts = await event_count(env, DIE_TIMEOUT_EVENT) - events
    pending = await table_entry(env, "BAD_DIE", block | PENDING_ROW)
    dut._log.info("read's 30h at cycle %d, die released at %s, %d FFh while busy, %d die-timeout events, "
                  "pending row of superblock %d %#x", stuck_at, release, len(resets), timeouts, block, pending)

    errors = []
    if release is None:
        errors.append(f"die {die} was never reset after its read stayed busy")
    check_resets(errors, resets, stuck_at, release or 0)
    for kind, op in others[:4]:
        errors.append(f"{kind} sent to die {die} at cycle {op.start}, {op.start - stuck_at} cycles after the busy "
                      f"read, while ready/busy was low until cycle {release} and no reset had completed: "
                      f"{op.describe()}")
    if timeouts != len(resets) or timeouts != EXPECTED_RESETS:
        errors.append(f"{timeouts} die-timeout events for {len(resets)} FFh, expected one per timeout "
                      f"({EXPECTED_RESETS})")
    late_resets = [op for kind, op in after if kind == "reset"]
    if late_resets:
        errors.append(f"{len(late_resets)} FFh sent to die {die} after it was ready at cycle {release}, first at "
                      f"{late_resets[0].end}")
    if not pending >> die & 1:
        errors.append(f"die {die} not set in the pending row of superblock {block} after its timeout")
    if unanswered is not None:
        errors.append(f"read not answered: {unanswered}")
    elif read.status != OK:
        errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected OK from a fresh read")
    elif release is not None and read.response_cycle - release > READ_AFTER_RELEASE:
        errors.append(f"{read.name()} answered {read.response_cycle - release} cycles after the die was ready, "
                      f"bound {READ_AFTER_RELEASE}")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    env.finish()
