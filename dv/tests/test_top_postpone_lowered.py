"""Forced refreshes after a stop that lowers POSTPONE_MAX."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import REFRESH_KINDS, CommandLog, cycle_of
from mdc_tb.ddr5 import NUM_BANK, Cmd
from mdc_tb.env import Env
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.starvation import LoweredLimit, OldestBound, starved_issue_bound
from mdc_tb.traffic import Outstanding, random_bytes

PAGE = 4096
LINE = 64
T_REFI = 2036
INTERVAL = T_REFI // 4
OLD_LIMIT = 15
NEW_LIMIT = 0
AGE_CAP = 512
CYCLES_MAX = 512
OUTSTANDING = 10
LOADED_CYCLES = 8653
RESUMED_CYCLES = 5000

# Least debt of every rank at the stop in each mode, so that the lower limit forces a long run
# In same-bank mode the rounds refresh idle bank indexes, so the debts stay lower.
LEAST_DEBT = {0: 14, 1: 4}


def within_page(address, length):
    """The address moved down so that length bytes from it stay inside its 4 KB page."""
    return address - max(address % PAGE + length - PAGE, 0)


class Bursts:
    """Random INCR bursts of 1 to 8 beats with each burst's latency.

    Reads take any size and alignment, and writes cover one to four whole lines.
    """

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.latencies = []
        self.until = None

    def pick(self, rng):
        size = rng.randrange(6)
        beat = 1 << size
        address = rng.randrange(self.env.model.capacity)
        length = rng.randint(1, 8) * beat - address % beat
        return within_page(address, length), length, size

    async def timed(self, event, issued):
        await event.wait()
        self.latencies.append((self.env.now() - issued, issued))

    async def port(self, port, rng):
        master = self.env.masters[port]
        window = Outstanding(OUTSTANDING)
        while self.until is None or self.env.now() < self.until:
            await window.admit()
            address, length, size = self.pick(rng)
            identifier = rng.randrange(4)
            if rng.random() < 0.5:
                event = master.init_read(address, length, arid=identifier, size=size)
            else:
                # Write whole lines, because a read-modify-write whose RD issued before the stop stays
                # the oldest entry through the forced refreshes, and the issue bound counts no wait behind it
                length = rng.randint(1, 4) * LINE
                address = within_page(address - address % LINE, length)
                event = master.init_write(address, random_bytes(rng, length), awid=identifier)
            window.add(event)
            cocotb.start_soon(self.timed(event, self.env.now()))
        await window.finish()

    async def run(self):
        """Run the four ports until a cycle that the test sets in until."""
        tasks = [cocotb.start_soon(self.port(port, random.Random(self.rng.random()))) for port in range(4)]
        await Combine(*tasks)

    def longest(self, since=0):
        later = [latency for latency in self.latencies if latency[1] >= since]
        return max(later) if later else (0, None)


def rank_debts(units):
    """Largest debt of each rank, read from the refresh unit of each sub-channel, or None where hidden."""
    if units is None:
        return None
    return {(subch, rank): max(unit.debt_q[rank][index].value.to_signed() for index in range(NUM_BANK))
            for subch, unit in enumerate(units) for rank in range(2)}


def report_refreshes(env, log, resumed):
    """Log the SRX and the refreshes of each rank after the resume, and fail a rank without a refresh."""
    for subch in range(2):
        for rank in range(2):
            exits = log.select((Cmd.SRX,), subch, rank, since=4 * resumed)
            refreshes = log.select(REFRESH_KINDS, subch, rank, since=4 * resumed)
            first = cycle_of(refreshes[0][1]) if refreshes else None
            env.log.info("sub-channel %s rank %d: SRX in cycle %s, %d refreshes after it, the first in cycle %s",
                         "AB"[subch], rank, cycle_of(exits[0][1]) if exits else None, len(refreshes), first)
            if not refreshes:
                env.scoreboard.error(f"sub-channel {'AB'[subch]} rank {rank}: no refresh after the resume")


async def lowered_after_load(dut, same_bank, seed):
    env = Env(dut, "postpone_lowered")
    regmap = env.regmap
    await env.bring_up(registers={
        "T_REFI": T_REFI,
        "REFRESH": regmap.pack("REFRESH", ENABLE=1, SAME_BANK=same_bank, POSTPONE_MAX=OLD_LIMIT, PULLIN_MAX=0),
    })

    # Leave the DDR5 refresh-age check off, because POSTPONE_MAX 15 is past the device's 9 intervals
    env.phy.dimm.refresh_clock = None
    log = CommandLog(env)
    marks = LoweredLimit(env)
    timing = env.phy.dimm.timing
    bound = starved_issue_bound(timing, CYCLES_MAX, refresh=True, same_bank=bool(same_bank))
    check = OldestBound(env, bound, AGE_CAP, excused=marks)
    bursts = Bursts(env, seed)
    mode = "same-bank" if same_bank else "all-bank"
    env.log.info("%s refresh, T_REFI %d tCK (%d cycles), W %d cycles", mode, T_REFI, INTERVAL, bound)

    # Postpone refreshes under load until every rank owes nearly the old limit
    env.log.info("random bursts on four ports, stop after %d cycles", LOADED_CYCLES)
    traffic = cocotb.start_soon(bursts.run())
    await env.cycles(LOADED_CYCLES)

    # Stop, lower the limit and resume, with the traffic going on throughout
    await env.stop_scheduling()
    debts = rank_debts(marks.units)
    if debts is None:
        env.log.info("stopped at cycle %d; the debts are not visible in this build and are not checked", env.now())
    else:
        env.log.info("stopped at cycle %d with largest debts %s", env.now(),
                     ", ".join(f"{'AB'[s]}{r}: {d}" for (s, r), d in sorted(debts.items())))
        shallow = [key for key, debt in debts.items() if debt < LEAST_DEBT[same_bank]]
        if shallow:
            env.scoreboard.error(f"ranks {shallow} carry less than {LEAST_DEBT[same_bank]} into the stop, so the "
                                 f"case shows little")
    await env.write_reg("REFRESH", regmap.pack("REFRESH", ENABLE=1, SAME_BANK=same_bank, POSTPONE_MAX=NEW_LIMIT,
                                               PULLIN_MAX=0))
    marks.lowered(env.now())
    await env.resume_scheduling()
    resumed = env.now()
    env.log.info("POSTPONE_MAX %d written and resumed at cycle %d", NEW_LIMIT, resumed)
    bursts.until = resumed + RESUMED_CYCLES
    await traffic
    await env.drain()

    # Check the new limit on the device model once the forced refreshes have caught up
    env.phy.dimm.postpone_max = NEW_LIMIT
    env.log.info("device model checks POSTPONE_MAX %d from cycle %d", NEW_LIMIT, env.now())
    await env.cycles(3 * INTERVAL)
    await env.wait_idle()

    # Judge completion and, in same-bank mode, W across the forced refreshes as well
    report_refreshes(env, log, resumed)
    marks.report()
    longest, issued = bursts.longest(resumed)
    env.log.info("%d bursts, longest %d cycles overall, longest issued after the resume %d cycles (at cycle %s)",
                 len(bursts.latencies), bursts.longest()[0], longest, issued)
    late = [latency for latency in bursts.latencies if latency[0] > COMPLETION_LIMIT]
    if late:
        env.scoreboard.error(f"{len(late)} bursts took more than {COMPLETION_LIMIT} cycles, the longest {max(late)}")
    check.report(env.scoreboard)
    if not marks.seen():
        env.scoreboard.error("no rank owed refreshes forced by the lowered limit")
    for subch, (waited, span) in enumerate(check.longest_excused):
        if same_bank and waited > bound:
            env.scoreboard.error(f"sub-channel {'AB'[subch]}: same-bank wait of {waited} counted cycles across the "
                                 f"forced refreshes (cycles {span[0]} to {span[1]}), W is {bound}")
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def all_bank_lowered_to_zero(dut):
    """POSTPONE_MAX 15 lowered to 0 at a debt of 14; the waits across the REFABs are not held to W."""
    await lowered_after_load(dut, same_bank=0, seed=1)


@cocotb.test()
async def same_bank_lowered_to_zero(dut):
    """The same in same-bank mode, where the waits across the REFSBs keep W."""
    await lowered_after_load(dut, same_bank=1, seed=2)
