"""Age cap raised while a precharge for a starved miss is in flight."""

import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import NUM_BANK, NUM_BG, PHASES, Cmd
from mdc_tb.directed import HitStream
from mdc_tb.env import Env
from mdc_tb.starvation import RULE_DELAY, AgeCaps, OldestBound, StarvationCheck, starved_issue_bound
from test_top_age_cap_change import cycles_max, pool_traffic, set_cap

LINE = 64
LARGEST_CAP = 65535

# Bank B of sub-channel B holds the stream row Y, and each round's miss R2 asks for another row
BANK_B = {"subch": 1, "rank": 0, "bg": 2, "bank": 1}
BANK_KEY = (BANK_B["subch"], BANK_B["rank"], BANK_B["bg"], BANK_B["bank"])
STREAM_ROW = 40
STREAM_QUEUED = 12
MISS_ROWS = 8
MISS_PORT = 2
MISS_COLUMN = 100
HOLD_CYCLES = 60
LOWERED_CAP = 8
SETTLE_CYCLES = 40
OFFSETS = [int(text) for text in os.environ.get("MDC_OFFSETS", ",".join(map(str, range(41)))).split(",")]

# The first-class case stops admission with OCC_CAP 0 for longer than the lowered cap and opens it
# again just before the cap is lowered, so the stream's held lines are admitted past the cap
HOLD_OCC_CYCLES = 20

# Cycles from an AR handshake to the admission of its line when nothing holds it, as the bound
# checker's ages show in these runs
ADMIT_LATENCY = 4

# A row command that appears up to this many cycles after a raise took effect may have been picked
# before it
RACE_CYCLES = 4

# Random traffic with the cap moved between small values and the largest
SEEDS = tuple(int(text) for text in os.environ.get("MDC_SEEDS", "1,2,3,4,5,6").split(","))
RUN_CYCLES = int(os.environ.get("MDC_RUN_CYCLES", "2000"))
POOL_LINES = 2048
HOT_LINES = 12
SMALL_CAPS = (0, 16)
CHANGE_CYCLES = (20, 120)
OCC_CAP_SHARE = 0.25
URGENT_SHARE = 0.25


class PairStream(HitStream):
    """Read hits to one row, each line read by two ports one cycle apart.

    The first read of a pair is waited on by the second from the second's admission, so the
    row always holds a hit of a request that is starved whatever the age cap.
    """

    async def run(self, stop):
        first, second = self.ports[:2]
        while not stop["now"]:
            if self.sent - self.served < self.queued:
                address = line_address(row=self.row, col=(self.sent // 2) % 64, **self.where)
                self.events.append(self.env.masters[first].init_read(address, LINE, arid=0))
                await self.env.cycles(1)
                self.events.append(self.env.masters[second].init_read(address, LINE, arid=0))
                self.sent += 2
            await self.env.cycles(1)
        for event in self.events:
            await event.wait()


class Raises:
    """SCHED.AGE_CAP writes, with the cycles in which each raise may have taken effect."""

    def __init__(self, env, caps):
        self.env = env
        self.caps = caps
        self.writes = []

    async def set(self, value, precharge=1):
        """Write AGE_CAP and keep the effect window of a raise."""
        before = self.caps.values[-1][2]
        started = self.env.now()
        finished = await set_cap(self.env, self.caps, value, precharge)
        if value > before:
            self.writes.append((started + 2, finished + 2, before, value))
        return finished


def closed_rows(log):
    """Every PRE of the log as (cycle, bank, row it closed), the row None when the bank was closed."""
    rows = {}
    closes = []
    for subch, t, command in log.entries:
        if command.kind == Cmd.ACT:
            rows[(subch, command.rank, command.bg, command.bank)] = command.row
        elif command.kind == Cmd.PRE:
            key = (subch, command.rank, command.bg, command.bank)
            closes.append((t // PHASES, key, rows.pop(key, None)))
        elif command.kind == Cmd.PRESB:
            for bg in range(NUM_BG):
                rows.pop((subch, command.rank, bg, command.bank), None)
        elif command.kind == Cmd.PREAB:
            for bg in range(NUM_BG):
                for bank in range(NUM_BANK):
                    rows.pop((subch, command.rank, bg, bank), None)
        elif command.kind in (Cmd.RD, Cmd.WR) and command.ap:
            rows.pop((subch, command.rank, command.bg, command.bank), None)
    return closes


def race_pres(log, raises):
    """PREs of an open row within RACE_CYCLES after a raise surely took effect."""
    found = []
    for cycle, key, row in closed_rows(log):
        if row is not None and any(latest <= cycle <= latest + RACE_CYCLES for _, latest, _, _ in raises.writes):
            found.append((cycle, key, row))
    return found


def pending_at(entry, cycle):
    return entry.served is None or entry.served // PHASES > cycle


def waited_on_hits(entries, key, row, cycle):
    """Pending hits of a row that a younger request to their line waits on in a cycle, by ADMIT_LATENCY."""
    found = []
    for older in entries:
        if older.bank_key != key or older.row != row or not pending_at(older, cycle):
            continue
        for younger in entries:
            if (younger is not older and younger.address == older.address and younger.accepted >= older.accepted
                    and younger.accepted + ADMIT_LATENCY + RULE_DELAY <= cycle and pending_at(younger, cycle)):
                found.append(older)
                break
    return found


# Directed sweep
def miss_address(number):
    return line_address(row=STREAM_ROW + 1 + number % MISS_ROWS, col=MISS_COLUMN + number % 16, **BANK_B)


def find_entry(check, address, accepted_after):
    found = [e for e in check.entries if e.address == address and e.kind == Cmd.RD and e.accepted >= accepted_after]
    return found[0] if found else None


def first_row_commands(log, first, last):
    """The first PRE and the first ACT of bank B from cycle first to cycle last, as cycles or None."""
    found = {Cmd.PRE: None, Cmd.ACT: None}
    for subch, t, command in log.entries:
        cycle = t // PHASES
        if (command.kind in found and found[command.kind] is None and first <= cycle <= last
                and (subch, command.rank, command.bg, command.bank) == BANK_KEY):
            found[command.kind] = cycle
    return found[Cmd.PRE], found[Cmd.ACT]


def classify(cycle, raise_window):
    """Where a row command fell against the cycles in which the raise may have taken effect."""
    earliest, latest = raise_window
    if cycle is None:
        return "none"
    if cycle < earliest:
        return "before"
    if cycle < latest:
        return "unsure"
    if cycle <= latest + RACE_CYCLES:
        return "race"
    return "after"


async def round_trip(env, check, log, raises, variant, number, offset, occupancy):
    """One miss held by the stream, the cap lowered and raised offset cycles later; returns the round's record."""
    address = miss_address(number)
    sent = env.now()
    read = cocotb.start_soon(env.read(MISS_PORT, address, LINE, arid=number % 4))
    await env.cycles(HOLD_CYCLES)
    miss = find_entry(check, address, sent)
    if miss is None or miss.served is not None:
        env.scoreboard.error(f"round {number}: the miss {address:#x} was not held by the stream at AGE_CAP "
                             f"{LARGEST_CAP}")
        await read
        return None

    # Hold the stream's lines at their ports so that most pass the lowered cap there
    if variant == "first_class":
        await env.write_reg("ADMIT", env.regmap.pack("ADMIT", OCC_CAP=0))
        await env.cycles(HOLD_OCC_CYCLES)
        await env.write_reg("ADMIT", env.regmap.pack("ADMIT", OCC_CAP=occupancy))

    # Lower the cap, then raise it offset cycles later
    lowered = await raises.set(LOWERED_CAP)
    waited = env.now() - lowered
    if offset > waited:
        await env.cycles(offset - waited)
    await raises.set(LARGEST_CAP)
    raise_window = raises.writes[-1][:2]
    await env.cycles(SETTLE_CYCLES)

    # Release a miss that is still held by lowering the cap until it issues
    released = None
    if miss.served is None:
        released = await raises.set(LOWERED_CAP)
        while miss.served is None:
            await env.cycles(1)
        await raises.set(LARGEST_CAP)
    await read
    pre, act = first_row_commands(log, lowered, env.now() if released is None else released)
    record = {"pre": pre, "act": act, "raise": raise_window,
              "kinds": (classify(pre, raise_window), classify(act, raise_window))}
    release = "" if released is None else f" after the release at cycle {released}"
    env.log.info("round %d (%s, offset %d): miss to row %d accepted at cycle %d, AGE_CAP %d by cycle %d, %d from cycle "
                 "%d to %d, first PRE %s, first ACT %s, miss RD at cycle %d%s: %s", number, variant, offset, miss.row,
                 miss.accepted, LOWERED_CAP, lowered, LARGEST_CAP, *raise_window, pre, act, miss.served // PHASES,
                 release, "/".join(record["kinds"]))
    await env.cycles(SETTLE_CYCLES)
    return record


@cocotb.test()
@cocotb.parametrize(variant=["waited_on", "first_class"])
async def raise_swept_across_row_commands(dut, variant):
    """A miss starved by age alone stops being starved as its PRE or ACT is picked, beside starved hits of row Y.

    With waited_on, every line of row Y is read twice, so the first read is starved while the second
    waits on it. With first_class, OCC_CAP 0 holds the stream's lines at their ports until they are
    past the lowered cap, so they are admitted in the first class.
    """
    env = Env(dut, f"age_cap_raise_{variant}")
    regmap = env.regmap
    registers = {
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=LARGEST_CAP),
        # Refresh would close the stream row for its own reasons
        "REFRESH": regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4),
    }
    await env.bring_up(registers=registers)
    occupancy = regmap.get_field("ADMIT", "OCC_CAP", regmap["ADMIT"].reset)
    caps = AgeCaps(LARGEST_CAP)
    raises = Raises(env, caps)
    check = StarvationCheck(env, caps, oldest_rule=True)
    log = CommandLog(env)
    rng = random.Random(7301)
    stop = {"now": False}

    # Start the stream of row hits
    stream_class = PairStream if variant == "waited_on" else HitStream
    stream = stream_class(env, random.Random(rng.random()), BANK_B, STREAM_ROW, queued=STREAM_QUEUED)
    stream_task = cocotb.start_soon(stream.run(stop))
    await env.cycles(SETTLE_CYCLES * 2)

    # Sweep the raise across the row commands of the miss
    records = []
    for number, offset in enumerate(OFFSETS):
        record = await round_trip(env, check, log, raises, variant, number, offset, occupancy)
        if record is not None:
            records.append(record)

    stop["now"] = True
    await stream_task
    await env.drain()
    await env.wait_idle()

    # Count the row commands of bank B just after a raise took effect while row Y held pending hits
    reached = Counter()
    for record in records:
        for name, cycle, kind in zip(("PRE", "ACT"), (record["pre"], record["act"]), record["kinds"]):
            if kind != "race":
                continue
            hits = [e for e in check.entries if e.bank_key == BANK_KEY and e.row == STREAM_ROW
                    and e.accepted <= cycle and pending_at(e, cycle)]
            waited = waited_on_hits(check.entries, BANK_KEY, STREAM_ROW, cycle)
            env.log.info("%s at cycle %d, %d cycles after the raise surely took effect, %d pending hits of row %d, "
                         "%d of them waited on", name, cycle, cycle - record["raise"][1], len(hits), STREAM_ROW,
                         len(waited))
            if hits:
                reached[name] += 1
            if waited:
                reached[f"{name} waited on"] += 1
    for index, name in enumerate(("PRE", "ACT")):
        kinds = Counter(record["kinds"][index] for record in records)
        env.log.info("%s: first %s of bank B against the raise in %d rounds: %s", variant, name, len(records),
                     dict(kinds))
    env.log.info("%s: row commands just after a raise beside pending hits of row %d: %s", variant, STREAM_ROW,
                 dict(reached) or "none")
    check.report(env.scoreboard)
    env.finish()


# Random traffic
async def alternate_caps(env, rng, raises, until):
    """Move AGE_CAP between a small value and the largest, with occasional new OCC_CAP and urgent values."""
    regmap = env.regmap
    changes = 0
    small = True
    while True:
        await env.cycles(rng.randint(*CHANGE_CYCLES))
        if env.now() >= until:
            break
        cap = rng.randint(*SMALL_CAPS) if small else LARGEST_CAP
        precharge = rng.randrange(2)
        written = await raises.set(cap, precharge)
        small = not small
        if rng.random() < OCC_CAP_SHARE:
            occupancy = rng.randint(1, 64)
            await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=occupancy))
            env.log.info("cycle %d: OCC_CAP %d", env.now(), occupancy)
        if rng.random() < URGENT_SHARE:
            env.dut.urgent.value = rng.randrange(16)
        env.log.info("cycle %d: AGE_CAP %d, AUTO_PRECHARGE %d", written, cap, precharge)
        changes += 1
    env.dut.urgent.value = 0
    return changes


def line_waited_on(lines, location, cycle):
    """Whether two lines to a location are pending in a cycle, both admitted by ADMIT_LATENCY."""
    pending = [line for line in lines if line.location == location and (line.served is None or line.served > cycle)
               and line.accepted + ADMIT_LATENCY + RULE_DELAY <= cycle]
    return len(pending) >= 2


@cocotb.test()
@cocotb.parametrize(seed=list(SEEDS))
async def random_cap_raises(dut, seed):
    """Four ports of random bursts over hot lines while AGE_CAP moves between small values and 65,535."""
    env = Env(dut, f"age_cap_raise_random_{seed}")
    await env.bring_up()
    regmap = env.regmap
    rng = random.Random(seed)
    caps = AgeCaps(regmap.get_field("SCHED", "AGE_CAP", regmap["SCHED"].reset))
    raises = Raises(env, caps)
    bound = starved_issue_bound(env.phy.dimm.timing, cycles_max(env), refresh=True)
    check = OldestBound(env, bound, caps)
    log = CommandLog(env)
    env.log.info("seed %d: %d cycles of traffic, W is %d cycles with the refresh term", seed, RUN_CYCLES, bound)

    # Start the traffic and the cap changes
    hot = rng.sample(range(POOL_LINES), HOT_LINES)
    until = env.now() + RUN_CYCLES
    tasks = [cocotb.start_soon(pool_traffic(env, port, random.Random(rng.random()), hot, until))
             for port in range(4)]
    policy = cocotb.start_soon(alternate_caps(env, random.Random(rng.random()), raises, until))
    await Combine(*tasks, policy)
    env.log.info("seed %d: traffic done at cycle %d, %s bursts per port, %d cap changes", seed, env.now(),
                 [task.result() for task in tasks], policy.result())
    await env.drain()
    await env.wait_idle()

    # Count PREs just after a raise of a row with a pending hit that a younger line waits on
    races = race_pres(log, raises)
    waited = 0
    for cycle, key, row in races:
        hits = {line.location for line in check.lines
                if line.location[:4] == key and line.location[4] == row
                and line.accepted <= cycle and (line.served is None or line.served > cycle)}
        waited += any(line_waited_on(check.lines, location, cycle) for location in hits)
    env.log.info("seed %d: %d raises, %d PREs within %d cycles after one took effect, %d of them closing a row "
                 "with a hit waited on by a younger line", seed, len(raises.writes), len(races), RACE_CYCLES, waited)
    check.report(env.scoreboard)
    env.check_device_contents()
    env.finish()
