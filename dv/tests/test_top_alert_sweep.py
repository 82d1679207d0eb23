"""ALERT swept across cycle offsets."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import line_address, rank_traffic
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import ALERT_INPUT_CYCLES, fit
from mdc_tb.traffic import random_bytes
from test_top_replay import bring_up, check_registers, log_events, wait_all, wait_replays, window_of
from test_top_replay_power import RESUME_LIMIT, check_mode_writes, check_power_states, mode_write

LINE = 64
PAGE = 4096
LATENCY = 4
POWER_KINDS = (Cmd.PDE, Cmd.PDX, Cmd.SRE, Cmd.SRX, Cmd.MRW)
COLUMN = (Cmd.RD, Cmd.WR)

# Offsets of cycle A from the swept command: from the thaw after the freeze to a delivered command
HOLD_OFFSETS = range(-9, 4)
TURN_OFFSETS = range(-6, 6)

# Cycles from the start of a round
MRW_AT = 120
TRAFFIC_CYCLES = 320
WAKE_AT = 100
READ_AFTER = 140


def latencies(cwl):
    """L values in order of preference that leave K as it is at LATENCY.

    K decides when a write is freed, so only these keep the schedule before the parity error
    equal to that of the round without one.
    """
    def ack(latency):
        return max((latency + 3) // PHASES + 3, cwl // PHASES)

    same = [value for value in range(1, 65) if ack(value) == ack(LATENCY)]
    return sorted(same, key=lambda value: (abs(value - LATENCY), value))


def relative(rcd, base):
    """DFI history as (tCK from the round's start, subch, command, fate)."""
    start = PHASES * base
    return [(t - start, subch, command, fate) for t, subch, command, fate in rcd.history]


def placement(probe, target, choices):
    """A command of the probe and an ALERT latency that put cycle A in the target cycle."""
    for latency in choices:
        for t, subch, command, _ in probe:
            if (t + latency) // PHASES + ALERT_INPUT_CYCLES == target:
                return latency, t, subch, command
    return None


def at_time(t, subch):
    return lambda seen: seen.t == t and seen.subch == subch


def first_of(history, kind, subch, rank, since=0):
    """tCK of the first command of a kind and rank shown from since on, or None."""
    for t, where, command, _ in history:
        if t >= since and where == subch and command.kind == kind and command.rank == rank:
            return t
    return None


def first_turn(history, before, after, subch, since):
    """tCK of the first column command of kind after that follows one of kind before."""
    last = None
    for t, where, command, _ in history:
        if t < since or where != subch or command.kind not in COLUMN:
            continue
        if command.kind == after and last == before:
            return t
        last = command.kind
    return None


def diverged(probe, history, until):
    """First tCK before until at which the round's DFI differs from the probe's, or None."""
    ours = [entry[:3] for entry in history if entry[0] < until]
    theirs = [entry[:3] for entry in probe if entry[0] < until]
    for mine, other in zip(ours, theirs):
        if mine != other:
            return min(mine[0], other[0])
    if len(ours) != len(theirs):
        return (ours[len(theirs)] if len(ours) > len(theirs) else theirs[len(ours)])[0]
    return None


def delivered_power(history, start, end, subch=0, rank=1):
    """Kinds of the power commands that reached one rank from tCK start to tCK end."""
    return [command.kind for t, where, command, fate in history
            if start < t < end and where == subch and command.rank == rank and command.kind in POWER_KINDS
            and fate in ("passed", "copy")]


def check_power_hold(env, rcd, event, label):
    """No power command or run-time MRW shows in cycles A + 1 + S to A + 3 + S."""
    first = event.alert_cycle + 1 + event.cycle_shift
    last = event.alert_cycle + 3 + event.cycle_shift
    for t, subch, command, fate in rcd.history:
        if command.kind in POWER_KINDS and fate in ("passed", "copy") and first <= t // PHASES <= last:
            env.scoreboard.error(f"{label}: {command.kind.name} of {'AB'[subch]} rank {command.rank} {fate} in "
                                 f"cycle A + {t // PHASES - event.alert_cycle}, S {event.cycle_shift}; the power unit "
                                 f"issues nothing in cycles A + 1 to A + 3 + S")


def fates(rcd, event, kind, subch, rank, since):
    """Where each command of a kind and rank fell against cycle A, as text."""
    shown = []
    for t, where, command, fate in rcd.history:
        if t >= since and where == subch and command.kind == kind and command.rank == rank and fate != "clear word":
            shown.append(f"A{t // PHASES - event.alert_cycle:+d}.{t % PHASES} {fate}")
    return ", ".join(shown) or "none"


def trace_new(env, rcd, errors, count=2):
    """Log the DFI around the first new device timing errors of a round."""
    shown = 0
    for text in errors:
        if "violated" not in text or "tCK " not in text:
            continue
        t = int(text.split("tCK ")[1].split(":")[0])
        env.log.info("DFI around %s:\n%s", text, "\n".join(rcd.trace(t - 120, t + 40)))
        shown += 1
        if shown == count:
            return


class Sweep:
    """One stimulus run without a fault, then once per offset with cycle A placed from that run."""

    def __init__(self, env, rcd, name, stimulus, registers=None):
        self.env = env
        self.rcd = rcd
        self.name = name
        self.stimulus = stimulus

        # Pull in no refresh, because a REFAB of every idle rank at the start would hold the traffic for tRFC
        self.registers = {"REFRESH": env.regmap.pack("REFRESH", PULLIN_MAX=0)}
        self.registers.update(registers or {})
        self.probe = None
        self.results = []

    async def start(self, latency):
        await bring_up(self.env, self.rcd, latency=latency, registers=self.registers)
        return self.env.now()

    async def run_probe(self):
        env = self.env
        env.log.info("%s: round without a parity error", self.name)
        base = await self.start(LATENCY)
        await self.stimulus(base)
        await self.settle_round()
        self.probe = relative(self.rcd, base)
        self.choices = latencies(env.phy.dimm.timing.CWL)
        if self.rcd.epoch():
            env.scoreboard.error(f"{self.name}: ALERT in the round without a parity error")

    async def run(self, mark, offsets, judge):
        """Sweep cycle A across mark + offsets; judge(event, base, label) checks the swept command."""
        env = self.env
        rcd = self.rcd
        for offset in offsets:
            target = mark + offset
            found = placement(self.probe, target, self.choices)
            label = f"{self.name} A{offset:+d}"
            if found is None:
                env.scoreboard.error(f"{label}: no command of the round without a fault puts A in cycle {target}")
                continue
            latency, bad, subch, command = found
            errors = len(env.errors())
            base = await self.start(latency)
            env.log.info("%s: parity error on %s %s at tCK %d with L %d, A in cycle %d of the round",
                         label, "AB"[subch], command.kind.name, bad, latency, target)
            rcd.add_fault(at_time(PHASES * base + bad, subch))
            await self.stimulus(base)
            await self.settle_round()

            # Check the schedule up to the parity error and where A fell
            events = rcd.epoch()
            split = diverged(self.probe, relative(rcd, base), bad)
            if split is not None:
                env.scoreboard.error(f"{label}: DFI differs from the round without a fault at tCK {split}, before "
                                     f"the parity error at tCK {bad}")
            if len(events) != 1 or events[0].alert_cycle - base != target:
                env.scoreboard.error(f"{label}: ALERTs in cycles {[e.alert_cycle - base for e in events]} of the "
                                     f"round, expected one in cycle {target}")
                continue
            event = events[0]
            if event.resume_cycles is not None and event.resume_cycles > RESUME_LIMIT:
                env.scoreboard.error(f"{label}: first replayed command {event.resume_cycles} cycles after the ALERT, "
                                     f"limit {RESUME_LIMIT}")
            note = judge(event, base, label)
            added = env.errors()[errors:]
            trace_new(env, rcd, added)
            self.results.append((label, event.cycle_shift, note, len(added)))
            env.log.info("%s: S %d, %d commands discarded, %s, %d new errors", label, event.cycle_shift,
                         event.window, note, len(added))

    async def settle_round(self):
        """Drain, check the contents and the replay registers of one round."""
        env = self.env
        await wait_replays(env, self.rcd)
        await env.drain()
        await env.wait_idle()
        env.check_device_contents()
        self.rcd.check_done()
        log_events(env, self.rcd, self.rcd.epoch())
        await check_registers(env, self.rcd)

    def finish(self):
        env = self.env
        for label, shift, note, errors in self.results:
            env.log.info("%s: S %d, %s, %s", label, shift, note, f"{errors} errors" if errors else "clean")
        env.finish()


def traffic(env, seed, until, plan):
    """Random single lines until a cycle, one task per (port, subch, ranks) of the plan."""
    rng = random.Random(seed)
    return [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, ranks, subch=subch,
                                           outstanding=8))
            for port, subch, ranks in plan]


@cocotb.test()
async def alert_swept_across_run_time_mrw(dut):
    """ALERT in every cycle from the thaw after a frozen MRW to a delivered one, with traffic to both ranks."""
    env = Env(dut, "sweep_mrw")
    rcd = fit(env, LATENCY)
    value = env.regmap.pack("MRW_CMD", ADDR=0x2C, DATA=0xA5, RANKS=1, SUBCH=1)
    plan = [(port, (0, 1), [0, 1]) for port in range(4)]
    seen = {}

    async def stimulus(base):
        tasks = traffic(env, 5101, base + TRAFFIC_CYCLES, plan)
        await env.cycles(MRW_AT)
        seen["before"] = await mode_write(env, value)
        await wait_replays(env, rcd)

        # BUSY can clear while the MRW is still held in the freeze, so give it time to reach the device
        await env.cycles(40)
        check_mode_writes(env, value, seen["before"])
        await Combine(*tasks)

    sweep = Sweep(env, rcd, "MRW", stimulus)
    await sweep.run_probe()
    mrw = first_of(sweep.probe, Cmd.MRW, 0, 0)
    if mrw is None:
        env.scoreboard.error("the round without a fault issued no MRW")
        sweep.finish()
        return
    mark = mrw // PHASES
    env.log.info("MRW_CMD %#010x: MRW of A rank 0 in cycle %d phase %d of the round", value, mark, mrw % PHASES)

    def judge(event, base, label):
        check_power_hold(env, rcd, event, label)
        return f"MRW at {fates(rcd, event, Cmd.MRW, 0, 0, PHASES * base)}"

    await sweep.run(mark, HOLD_OFFSETS, judge)
    sweep.finish()


@cocotb.test()
async def alert_swept_across_power_down(dut):
    """ALERT in every cycle around the PDE of an idle rank and the PDX that a read causes, at PD_IDLE 16."""
    env = Env(dut, "sweep_pd")
    rcd = fit(env, LATENCY)
    rng = random.Random(5102)
    address = line_address(subch=0, rank=1, bg=3, bank=2, row=77, col=5)
    data = random_bytes(rng, LINE)

    # Keep rank 0 of A and both ranks of B busy, so that rank 1 of A sleeps beside commands to corrupt
    plan = [(0, (0,), [0]), (1, (0,), [0]), (2, (1,), [0, 1])]

    async def stimulus(base):
        tasks = traffic(env, 5102, base + TRAFFIC_CYCLES, plan)
        await env.cycles(WAKE_AT)
        await env.write(3, address, data, awid=3)
        await env.cycles(READ_AFTER)
        await env.read(3, address, LINE, arid=3)
        await Combine(*tasks)
        await check_power_states(env, rcd, "end of the round")

    sweep = Sweep(env, rcd, "PD", stimulus, registers={"PD_IDLE": 16})
    await sweep.run_probe()
    wake = first_of(sweep.probe, Cmd.WR, 0, 1)
    entry = None if wake is None else first_of(sweep.probe, Cmd.PDE, 0, 1, wake)
    leave = None if entry is None else first_of(sweep.probe, Cmd.PDX, 0, 1, entry)
    read = None if leave is None else first_of(sweep.probe, Cmd.RD, 0, 1, leave)
    if read is None or delivered_power(sweep.probe, wake, read) != [Cmd.PDE, Cmd.PDX]:
        env.scoreboard.error(f"the round without a fault showed WR {wake}, PDE {entry}, PDX {leave}, RD {read} of "
                             f"A rank 1, with other power commands between")
        sweep.finish()
        return

    for kind, shown in ((Cmd.PDE, entry), (Cmd.PDX, leave)):
        env.log.info("%s of A rank 1 in cycle %d phase %d of the round", kind.name, shown // PHASES, shown % PHASES)

        def judge(event, base, label, kind=kind):
            check_power_hold(env, rcd, event, label)
            history = relative(rcd, base)
            written = first_of(history, Cmd.WR, 0, 1)
            read = None if written is None else first_of(history, Cmd.RD, 0, 1, written)
            steps = [] if read is None else delivered_power(history, written, read)
            if steps != [Cmd.PDE, Cmd.PDX]:
                env.scoreboard.error(f"{label}: A rank 1 received {[step.name for step in steps]} between its WR and "
                                     f"its RD, expected one PDE and one PDX")
            return f"{kind.name} at {fates(rcd, event, kind, 0, 1, PHASES * base + written)}"

        sweep.name = f"PD {kind.name}"
        await sweep.run(shown // PHASES, HOLD_OFFSETS, judge)
    sweep.finish()


@cocotb.test()
async def alert_swept_across_read_write_turnaround(dut):
    """ALERT in every cycle around the first WR after a RD in a chained 4 KB read and write of one port and row."""
    env = Env(dut, "sweep_turn")
    rcd = fit(env, LATENCY)
    rng = random.Random(5103)
    reads = line_address(bank=1, row=300, col=0)
    writes = line_address(bank=1, row=300, col=4)
    old = random_bytes(rng, PAGE)
    new = random_bytes(rng, PAGE)
    marks = {}

    async def stimulus(base):
        await env.write(1, reads, old, awid=1)
        await env.drain()
        marks["start"] = env.now() - base
        first = env.masters[0].init_read(reads, PAGE, arid=0)
        second = env.masters[0].init_write(writes, new, awid=0)
        await wait_all([first, second])
        await env.read(2, writes, PAGE, arid=2)

    # Raise the write watermark so that the write batch waits for the reads to run out
    registers = {"BATCH": env.regmap.pack("BATCH", WR_HIGH=127)}
    sweep = Sweep(env, rcd, "turn", stimulus, registers=registers)
    await sweep.run_probe()
    turn = first_turn(sweep.probe, Cmd.RD, Cmd.WR, 0, PHASES * marks["start"])
    if turn is None:
        env.scoreboard.error("the round without a fault showed no WR after a RD on sub-channel A")
        sweep.finish()
        return
    env.log.info("first WR after a RD on A in cycle %d phase %d of the round", turn // PHASES, turn % PHASES)

    def judge(event, base, label):
        kinds = [command.kind.name for _, _, command in window_of(rcd, event) if command.kind in COLUMN]
        return f"columns discarded: {' '.join(kinds) or 'none'}"

    await sweep.run(turn // PHASES, TURN_OFFSETS, judge)
    sweep.finish()
