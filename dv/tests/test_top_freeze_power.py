"""Power exits and run-time MRWs held through an ALERT freeze."""

import random

import cocotb

from mdc_tb.commands import line_address, rank_traffic
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from mdc_tb.traffic import random_bytes
from test_top_replay import bring_up, wait_replays
from test_top_replay_power import check_mode_writes, mode_write, of_rank, wait_state, wake_and_settle

LINE = 64
LATENCY = 16
PD_IDLE = 16
SR_IDLE = 24
# Cycles from the read that wakes sub-channel B to the read for sub-channel A
DELAYS = range(0, 25)
RANKS = ((0, 0), (0, 1), (1, 0), (1, 1))
RESUME_SLACK = 6
# Cycles from the PREAB before a run-time MRW to the bad command, twice each
MRW_OFFSETS = [offset for offset in range(0, 10) for _ in range(2)]


def shown(rcd, kind, subch, rank, after):
    """Times in tCK of the commands of this kind and rank that reached the device after a time."""
    return [t for t, where, command, fate in rcd.history
            if where == subch and command.kind == kind and command.rank == rank and t > after
            and fate in ("passed", "copy")]


def settle_gap(env, kind):
    """Distance in tCK that the timing rules put between this command and any later one of its rank."""
    timing = env.phy.dimm.timing
    return {Cmd.PDX: timing.XP, Cmd.SRX: timing.XS, Cmd.MRW: max(timing.MRD, timing.MRW)}[kind]


def rank_errors(env, words):
    return [text for text in env.phy.dimm.errors if any(word in text for word in words)]


class Lines:
    """One written line per round and rank, so that every wake-up read checks real data."""

    def __init__(self, env, rng, rounds):
        self.env = env
        self.rng = rng
        self.addresses = {key: [line_address(subch=key[0], rank=key[1], bg=rng.randrange(8), bank=rng.randrange(4),
                                             row=rng.randrange(1, 256), col=rng.randrange(128))
                                for _ in range(rounds)] for key in RANKS}

    async def write_all(self):
        for number, key in enumerate(RANKS):
            for address in self.addresses[key]:
                await self.env.write(number, address, random_bytes(self.rng, LINE), awid=number)

    def take(self, key, number):
        return self.addresses[key][number]


def judge_round(env, rcd, kind, targets, start, before, label):
    """Log where each target's command fell against the freeze and how soon its rank took an ACT.

    Returns the number of targets whose command reached the device after the freeze began and at most
    RESUME_SLACK cycles after the schedulers resume, which is what the round is for. A copy of a
    command discarded by the ALERT does not count.
    """
    events = rcd.events[before:]
    if not events:
        env.scoreboard.error(f"{label}: no ALERT")
        return 0
    event = events[0]
    resume = event.alert_cycle + 4 + event.cycle_shift
    held = 0
    for subch, rank in targets:
        where = f"{'AB'[subch]} rank {rank}"
        times = [(t, fate) for t, place, command, fate in rcd.history
                 if place == subch and command.kind == kind and command.rank == rank and t > start
                 and fate in ("passed", "copy")]
        if not times:
            env.log.info("%s: ALERT in cycle A = %d, S %d, no %s of %s", label, event.alert_cycle,
                         event.cycle_shift, kind.name, where)
            continue
        issued, fate = times[0]
        cycle = issued // PHASES
        acts = [t for t in shown(rcd, Cmd.ACT, subch, rank, issued)]
        distance = acts[0] - issued if acts else None
        near = fate == "passed" and event.alert_cycle + 1 <= cycle <= resume + RESUME_SLACK
        held += near
        env.log.info("%s: ALERT in cycle A = %d, S %d, %s of %s in cycle A + %d (%s%s), first ACT %s tCK later, "
                     "rule %d tCK", label, event.alert_cycle, event.cycle_shift, kind.name, where,
                     cycle - event.alert_cycle, fate, ", beside the freeze" if near else "", distance,
                     settle_gap(env, kind))
    return held


async def sleep_all(env, state):
    for subch, rank in RANKS:
        await wait_state(env, subch, rank, state)


async def wake_rounds(env, rcd, lines, kind, state):
    """A read wakes a rank of sub-channel B with bad parity on its exit, and a read for sub-channel A follows."""
    held = 0
    for number, delay in enumerate(DELAYS):
        await sleep_all(env, state)
        await env.cycles(4)
        woken = (1, number % 2)
        target = (0, (number // 2) % 2)
        start = PHASES * env.now()
        before = len(rcd.events)
        rcd.add_fault(on_command(kind=kind, subch=1, after=start, match=of_rank(*woken)))
        first = env.masters[0].init_read(lines.take(woken, number), LINE, arid=0)
        await env.cycles(delay)
        second = env.masters[1].init_read(lines.take(target, number), LINE, arid=1)
        await first.wait()
        await second.wait()
        await wait_replays(env, rcd)
        label = f"read for sub-channel A {delay} cycles after the one for B"
        if len(rcd.events) == before:
            rcd.clear_faults()
        held += judge_round(env, rcd, kind, [target], start, before, label)
    return held


async def start_case(dut, name, seed):
    env = Env(dut, name)
    rcd = fit(env, LATENCY)
    await bring_up(env, rcd, latency=LATENCY)
    return env, rcd, random.Random(seed)


async def start_with_lines(dut, name, seed, rounds):
    env, rcd, rng = await start_case(dut, name, seed)
    lines = Lines(env, rng, rounds)
    await lines.write_all()
    await env.drain()
    return env, rcd, lines


async def start_with_sleep(dut, name, registers, state, seed):
    env, rcd, lines = await start_with_lines(dut, name, seed, len(DELAYS))
    for register, value in registers.items():
        await env.write_reg(register, value)
    env.log.info("every rank goes to %s", state)
    return env, rcd, lines


async def finish(env, rcd, held, what, rules):
    env.log.info("%d rounds held the %s through a freeze", held, what)
    if not held:
        env.scoreboard.error(f"no round held the {what} through a freeze, so the case was not reached")
    found = rank_errors(env, rules)
    env.log.info("device model: %d errors of %s", len(found), ", ".join(rules))
    await wake_and_settle(env, rcd)


@cocotb.test()
async def power_down_exit_in_freeze(dut):
    """A power-down exit of sub-channel A raised just before or in the freeze of a bad PDX on sub-channel B."""
    env, rcd, lines = await start_with_sleep(dut, "pdx_freeze", {"PD_IDLE": PD_IDLE}, "powerdown", 4101)
    held = await wake_rounds(env, rcd, lines, Cmd.PDX, "powerdown")
    await finish(env, rcd, held, "PDX", ("power exit time",))


@cocotb.test()
async def self_refresh_exit_in_freeze(dut):
    """A self-refresh exit of sub-channel A raised just before or in the freeze of a bad SRX on sub-channel B."""
    env, rcd, lines = await start_with_sleep(dut, "srx_freeze", {"SR_IDLE": SR_IDLE}, "selfrefresh", 4102)
    held = await wake_rounds(env, rcd, lines, Cmd.SRX, "selfrefresh")
    await finish(env, rcd, held, "SRX", ("power exit time",))


def after_close(rcd, target, start, offset):
    """The first command of the other sub-channel from offset cycles after the target rank's PREAB on."""

    def pick(seen):
        if seen.subch == target[0]:
            return False
        closes = [t for t, place, command, _ in rcd.history if place == target[0] and command.kind == Cmd.PREAB
                  and command.rank == target[1] and t > start]
        return bool(closes) and seen.t >= closes[0] + PHASES * offset

    return pick


@cocotb.test()
async def run_time_mrw_in_freeze(dut):
    """A run-time MRW to a rank with queued traffic, with bad parity on sub-channel B just after its PREAB."""
    env, rcd, rng = await start_case(dut, "mrw_freeze", 4103)
    target = (0, 0)
    stop = {"now": False}

    # Keep requests queued for the MRW's rank, and commands on sub-channel B to corrupt
    async def traffic(port, subch):
        local = random.Random(rng.random())
        while not stop["now"]:
            await rank_traffic(env, port, local, env.now() + 200, [0] if subch == 0 else [0, 1],
                               subch=(subch,), outstanding=8)

    tasks = [cocotb.start_soon(traffic(port, subch)) for port, subch in ((0, 0), (1, 0), (2, 1), (3, 1))]
    await env.cycles(200)
    held = 0
    for number, offset in enumerate(MRW_OFFSETS):
        value = env.regmap.pack("MRW_CMD", ADDR=0x20 + number % 8, DATA=rng.randrange(256), RANKS=1, SUBCH=1)
        start = PHASES * env.now()
        before = len(rcd.events)
        rcd.add_fault(after_close(rcd, target, start, offset))
        seen = await mode_write(env, value)
        await wait_replays(env, rcd)

        # BUSY can clear while the MRW is still held in the freeze, so give it time to reach the device
        await env.cycles(40)
        check_mode_writes(env, value, seen)
        label = f"MRW_CMD {value:#010x}, bad parity {offset} cycles after the PREAB"
        if len(rcd.events) == before:
            env.log.info("%s: no PREAB, so no ALERT", label)
            rcd.clear_faults()
            continue
        held += judge_round(env, rcd, Cmd.MRW, [target], start, before, label)
    stop["now"] = True
    for task in tasks:
        await task
    await env.drain()
    await finish(env, rcd, held, "MRW", ("tMRD", "tMRW"))


@cocotb.test()
async def self_refresh_exit_at_resume(dut):
    """Bad parity on the SRX of one rank as scheduling resumes, with reads queued for every rank."""
    env, rcd, lines = await start_with_lines(dut, "resume_freeze", 4104, len(RANKS))
    held = 0
    for number, bad in enumerate(RANKS):
        await env.stop_scheduling()
        for key in RANKS:
            await wait_state(env, key[0], key[1], "selfrefresh")
        env.log.info("stopped with every rank in self-refresh, reads queued for every rank")
        reads = [env.masters[port].init_read(lines.take(key, number), LINE, arid=port)
                 for port, key in enumerate(RANKS)]
        await env.cycles(20)
        start = PHASES * env.now()
        before = len(rcd.events)
        rcd.add_fault(on_command(kind=Cmd.SRX, subch=bad[0], after=start, match=of_rank(*bad)))
        await env.resume_scheduling()
        for read in reads:
            await read.wait()
        await wait_replays(env, rcd)
        others = [key for key in RANKS if key != bad]
        held += judge_round(env, rcd, Cmd.SRX, others, start, before,
                            f"bad SRX of {'AB'[bad[0]]} rank {bad[1]}")
    await finish(env, rcd, held, "SRX", ("power exit time",))
