"""Die resets that time out"""

import cocotb

from dv.env import die_model, refmodel
from dv.env.refmodel import OK
from gc_flow_tests import set_register
from gc_tests import table_entry, wait_commands
from top_helpers import (DIE_TIMEOUT_EVENT, OpRecorder, bring_up, classify, event_count, located, report,
                         write_and_flush)

NO_FILL_TIMEOUT = 0xFFFFFF
TIMEOUT_READ = 6_000
TIMEOUT_RESET = 4_000
PENDING_ROW = 1 << 12
# Ready/busy stays low for 2.5 reset timeouts from the first FFh, so that two resets time out
# and the third completes well before its own timeout
RESET_HOLD = 10_000
EXPECTED_RESETS = 3
# Ready/busy stays low until the test ends the hold after the read's response
LONG_HOLD = 200_000
LONG_HOLD_RESETS = 4
# Timer start, synchronizer and sequencer latency on an idle channel
TIMER_SLACK = 500
# Fresh read, data out, decode and AXI write of one slot after the die is ready again
READ_AFTER_RELEASE = 15_000
# Recovery ladder of the read's codewords while their die is out of service: every read of
# the die fails where its first command would go out, and the open stripe's rebuild has no
# peer, so it delivers the accumulator's sum
LADDER_ALLOWANCE = 10_000
WRITES = 4


class ResetHold:
    """Keeps ready/busy of one die low from its first FFh until release, whatever the die is
    sent, and lets the die work as usual from then on. A die model reply to a command sent
    while busy would otherwise end the hold."""

    def __init__(self, env, die, hold):
        self.env = env
        self.die = die
        self.hold = hold
        self.release = None
        flash = env.flash
        original = flash.handle

        def handle(op):
            actions = original(op)
            if env.geometry.die_number(op.channel, op.ce) != self.die:
                return actions
            if self.release is None and classify(op, env.vendor) == "reset":
                self.release = op.end + self.hold
                env.log.info("die %d: first FFh at cycle %d, ready/busy held low until cycle %d", self.die, op.end,
                             self.release)
            if self.release is not None and op.end < self.release:
                for action in actions:
                    if isinstance(action, die_model.Busy):
                        action.cycles = self.release - op.end
                env.log.info("die %d: %s at cycle %d, still busy for %d cycles", self.die,
                             classify(op, env.vendor), op.end, self.release - op.end)
            return actions

        flash.handle = handle

    def end(self):
        """Let the next FFh complete as usual."""
        self.release = self.env.cycle()
        self.env.log.info("die %d: hold ended at cycle %d", self.die, self.release)


def operations_of(recorder, die, since):
    return [(kind, op) for kind, number, _, op in recorder.ops if number == die and op.start >= since]


class StuckRead:
    """A few LPNs written to the first data die of superblock 0, whose next read of their page
    and every FFh after it keep ready/busy low for hold cycles from the first FFh."""

    async def setup(self, dut, hold):
        env = await bring_up(dut, fill_timeout=NO_FILL_TIMEOUT, backpressure=False)
        await set_register(env, "TIMEOUT_READ", TIMEOUT_READ)
        await set_register(env, "TIMEOUT_RESET", TIMEOUT_RESET)
        self.env = env

        # Write a few LPNs to the first data die of superblock 0
        self.lpns = env.fresh_lpns(WRITES)
        commands = await write_and_flush(env, self.lpns)
        for command in commands:
            assert command.status == OK, f"{command.name()} returned {refmodel.STATUS_NAMES[command.status]}"
        await env.wait_quiet(2000)
        self.die, self.block, page, plane, slot = located(env, self.lpns[0])
        dut._log.info("lpn %d at die %d block %d page %d plane %d slot %d, TIMEOUT_READ %d, TIMEOUT_RESET %d",
                      self.lpns[0], self.die, self.block, page, plane, slot, TIMEOUT_READ, TIMEOUT_RESET)

        # Make the read and the resets after it stay busy
        env.flash.inject("stuck_read", self.die, self.block, page)
        self.hold = ResetHold(env, self.die, hold)
        self.recorder = OpRecorder(env)
        self.events = await event_count(env, DIE_TIMEOUT_EVENT)
        self.read = await env.read(self.lpns[0])
        dut._log.info("read of lpn %d queued at cycle %d", self.lpns[0], env.cycle())
        return env

    async def wait_read(self, limit):
        try:
            await wait_commands(self.env, [self.read], limit)
        except AssertionError as error:
            return str(error)
        return None

    async def collect(self):
        """The die's operations from the busy read on, split at the end of the hold, and the
        die-timeout events and pending row."""
        env = self.env
        die = self.die
        stuck = [entry[4] for entry in env.flash.log if entry[0] == "stuck_read" and entry[1] == die]
        assert stuck, f"the read of die {die} block {self.block} was never sent"
        self.stuck_at = stuck[0]
        release = self.hold.release
        operations = operations_of(self.recorder, die, self.stuck_at)
        held = [(kind, op) for kind, op in operations if release is not None and op.start < release]
        self.resets = [op for kind, op in held if kind == "reset"]
        self.others = [(kind, op) for kind, op in held if kind != "reset"]
        self.after = [(kind, op) for kind, op in operations if release is not None and op.start >= release]
        for kind, op in operations:
            env.log.info("die %d: %s from cycle %d to %d, %s", die, kind, op.start, op.end, op.describe())
        self.timeouts = await event_count(env, DIE_TIMEOUT_EVENT) - self.events
        self.pending = await table_entry(env, "BAD_DIE", self.block | PENDING_ROW)
        env.log.info("read's 30h at cycle %d, die released at %s, %d FFh while busy, %d die-timeout events, "
                     "pending row of superblock %d %#x", self.stuck_at, release, len(self.resets), self.timeouts,
                     self.block, self.pending)

    def check_held(self, errors, expected_resets):
        """The read times out once, each FFh that finds the die still busy times out in turn
        with its event, and nothing else reaches the die meanwhile."""
        die = self.die
        release = self.hold.release
        resets = self.resets
        if release is None or not resets:
            errors.append(f"die {die} was never reset after its read stayed busy from cycle {self.stuck_at}")
            return
        first = resets[0].end - self.stuck_at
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
            errors.append(f"no FFh after the one at cycle {last}, although the die stayed busy until cycle "
                          f"{release}, {release - last} cycles later (TIMEOUT_RESET {TIMEOUT_RESET})")
        if len(resets) != expected_resets:
            errors.append(f"{len(resets)} FFh sent while the die was busy, expected {expected_resets} (a read "
                          f"timeout and {expected_resets - 1} reset timeouts)")
        for kind, op in self.others[:4]:
            errors.append(f"{kind} sent to die {die} at cycle {op.start}, {op.start - self.stuck_at} cycles after "
                          f"the busy read, while ready/busy was low until cycle {release} and no reset had "
                          f"completed: {op.describe()}")
        # Every FFh after the busy read answers a timeout, also the one that completes
        sent = len(resets) + sum(1 for kind, _ in self.after if kind == "reset")
        if self.timeouts != sent:
            errors.append(f"{self.timeouts} die-timeout events for {sent} FFh, expected one per timeout")
        if not self.pending >> die & 1:
            errors.append(f"die {die} not set in the pending row of superblock {self.block} after its timeout")


# Reset that times out twice and then completes
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_reset_timeout_repeats(dut):
    """A host read of die 1 holds ready/busy low, and so does every FFh for RESET_HOLD cycles
    from the first one. Each FFh that times out must be followed by another FFh with the
    die-timeout event, no other command may reach the die before a reset has completed, and
    the read must return its data at the latest soon after the die is ready again."""
    stuck = StuckRead()
    env = await stuck.setup(dut, RESET_HOLD)
    unanswered = await stuck.wait_read(TIMEOUT_READ + RESET_HOLD + READ_AFTER_RELEASE + 20_000)

    # Watch the die until a timeout after the hold would have shown
    release = stuck.hold.release
    watched = 0 if release is None else release + TIMEOUT_RESET + TIMER_SLACK - env.cycle()
    await env.cycles(max(2000, watched))
    await stuck.collect()

    errors = []
    stuck.check_held(errors, EXPECTED_RESETS)
    read = stuck.read
    release = stuck.hold.release
    late_resets = [op for kind, op in stuck.after if kind == "reset"]
    if late_resets:
        errors.append(f"{len(late_resets)} FFh sent to die {stuck.die} after it was ready at cycle {release}, "
                      f"first at {late_resets[0].end}")
    if unanswered is not None:
        errors.append(f"read not answered: {unanswered}")
    elif read.status != OK:
        errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected OK")
    elif release is not None and read.response_cycle - release > READ_AFTER_RELEASE:
        errors.append(f"{read.name()} answered {read.response_cycle - release} cycles after the die was ready, "
                      f"bound {READ_AFTER_RELEASE}")
    report(env, errors)


# Read queued on a die whose reset never completes
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_reset_timeout_read_bounded(dut):
    """A host read of die 1 holds ready/busy low, and so does every FFh until the test ends the
    hold. The die is out of service after its first reset timeout, so the read must go through
    recovery without the die and return its data from the open stripe's accumulator within
    both timeouts and the ladder. The hold then ends, the next FFh completes, and a second read
    of the LPN returns from the die."""
    stuck = StuckRead()
    env = await stuck.setup(dut, LONG_HOLD)
    bound = TIMEOUT_READ + TIMEOUT_RESET + 2 * TIMER_SLACK + LADDER_ALLOWANCE
    dut._log.info("read must return within %d cycles of its 30h while die %d stays busy", bound, stuck.die)
    unanswered = await stuck.wait_read(bound + 2_000)

    # Let the resets go on for a while, then let one complete
    stuck_at = next(entry[4] for entry in env.flash.log if entry[0] == "stuck_read")
    deadline = stuck_at + TIMEOUT_READ + (LONG_HOLD_RESETS - 1) * TIMEOUT_RESET + LONG_HOLD_RESETS * TIMER_SLACK
    while env.cycle() < deadline:
        resets = [op for kind, number, _, op in stuck.recorder.ops
                  if kind == "reset" and number == stuck.die and op.start >= stuck_at]
        if len(resets) >= LONG_HOLD_RESETS:
            break
        await env.cycles(200)
    stuck.hold.end()
    await env.cycles(TIMEOUT_RESET + TIMER_SLACK + 2 * env.flash.timing.t_rst)
    await stuck.collect()
    ready = int(env.phys[env.geometry.die_channel(stuck.die)].handle.phy_rb_n.value) >> \
        (stuck.die // env.geometry.channels) & 1

    errors = []
    stuck.check_held(errors, LONG_HOLD_RESETS)
    read = stuck.read
    if unanswered is not None:
        errors.append(f"read not answered within {bound} cycles of its 30h while its die was out of service: "
                      f"{unanswered}")
    elif read.status != OK:
        errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected OK from the open "
                      f"stripe's rebuild")
    elif read.response_cycle - stuck.stuck_at > bound:
        errors.append(f"{read.name()} answered {read.response_cycle - stuck.stuck_at} cycles after its 30h, bound "
                      f"{bound}")
    else:
        dut._log.info("%s OK %d cycles after its 30h", read.name(), read.response_cycle - stuck.stuck_at)
    if not ready:
        errors.append(f"die {stuck.die} still busy {env.cycle() - stuck.hold.release} cycles after the hold ended")

    # Read the LPN again from the die back in service
    if not errors:
        again = await env.read(stuck.lpns[0])
        await wait_commands(env, [again], READ_AFTER_RELEASE)
        dut._log.info("%s %s after the die returned to service", again.name(), refmodel.STATUS_NAMES[again.status])
        if again.status != OK:
            errors.append(f"{again.name()} returned {refmodel.STATUS_NAMES[again.status]} after the die returned "
                          f"to service")
    report(env, errors)
