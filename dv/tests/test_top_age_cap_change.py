"""Age cap changed while requests wait."""

import os
import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.directed import HitStream
from mdc_tb.env import Env
from mdc_tb.starvation import ADMIT_SLACK, RULE_DELAY, AgeCaps, OldestBound, StarvationCheck, starved_issue_bound
from mdc_tb.traffic import Outstanding, pause_pattern, random_bytes

LINE = 64
BEAT = 32
PAGE = 4096
LARGEST_CAP = 65535

# A miss to bank B of sub-channel B waits behind read hits of the stream row from ports 0 and 1
BANK_B = {"subch": 1, "rank": 0, "bg": 2, "bank": 1}
STREAM_ROW = 40
STREAM_QUEUED = 12
MISS_PORT = 2
MISS_COLUMN = 100
LOWERED_CAPS = (3, 0, 64)
HOLD_CYCLES = 1200
SETTLE_CYCLES = 100

# Give the read data of the miss the idle latency target beyond CL, which also covers the path
# from AR to the command, and one cycle for the second beat of the line
RETURN_CYCLES = 20 + 1

# Random traffic over a pool of lines with a few hot ones
SEEDS = tuple(int(text) for text in os.environ.get("MDC_SEEDS", "1,2,3,4,5").split(","))
RUN_CYCLES = int(os.environ.get("MDC_RUN_CYCLES", "5000"))
POOL_LINES = 2048
HOT_LINES = 12
HOT_SHARE = 0.4
MAX_BEATS = 12
READ_SHARE = 0.5
OUTSTANDING = 12
R_PAUSE_SHARE = 0.05
SCRUB_INTERVAL = 4
CAPS = (0, 1, 2, 3, 16, 64, 512, LARGEST_CAP)
CHANGE_CYCLES = (150, 400)


def cycles_max(env):
    limit = env.reg_values.get("BATCH_LIMIT", env.regmap["BATCH_LIMIT"].reset)
    return env.regmap.get_field("BATCH_LIMIT", "CYCLES_MAX", limit)


async def set_cap(env, caps, value, precharge=1):
    """Write SCHED and record the cycles in which the register can have taken it."""
    started = env.now()
    await env.write_reg("SCHED", env.regmap.pack("SCHED", AUTO_PRECHARGE=precharge, AGE_CAP=value))
    finished = env.now()
    caps.change(value, started, finished)
    return finished


async def timed_read(env, port, address, arid):
    result = await env.read(port, address, LINE, arid=arid)
    return result, env.now()


def find_entry(check, address, kind):
    found = [e for e in check.entries if e.address == address and e.kind == kind]
    return found[-1] if found else None


def bank_columns(log, key, first, last):
    """Column commands to one bank from cycle first up to, but not including, cycle last."""
    return [(t // PHASES, command) for subch, t, command in log.entries
            if (subch, command.rank, command.bg, command.bank) == key and command.kind in (Cmd.RD, Cmd.WR)
            and first <= t // PHASES < last]


def read_return_cycles(env):
    return -(-env.phy.dimm.timing.CL // PHASES) + RETURN_CYCLES


def judge_miss(env, log, check, miss, lowered, bound, returned):
    """Check the miss's RD and R against W from the lowered cap, and the bank against its oldest rule."""
    passed = lowered + 2
    served = miss.served // PHASES
    env.log.info("miss %#x: cap lowered by cycle %d, RD at cycle %d (%d cycles after passing the cap, W %d), "
                 "R done at cycle %d", miss.address, lowered, served, served - passed, bound, returned)
    if served > passed + bound:
        env.scoreboard.error(f"miss {miss.address:#x}: RD at cycle {served}, {served - passed} cycles after it "
                             f"passed the cap lowered by cycle {lowered}, W is {bound}")
    limit = passed + bound + read_return_cycles(env)
    if returned > limit:
        env.scoreboard.error(f"miss {miss.address:#x}: R done at cycle {returned}, bound {limit}")

    # Require stream RDs just before the change
    before = bank_columns(log, miss.bank_key, lowered - SETTLE_CYCLES, lowered)
    if not before:
        env.scoreboard.error(f"miss {miss.address:#x}: no stream RD in the {SETTLE_CYCLES} cycles before the cap "
                             "was lowered, so the oldest rule was not exercised")

    # Judge the bank from the fourth cycle after the miss became starved
    start = passed + RULE_DELAY
    after = bank_columns(log, miss.bank_key, start, served)
    env.log.info("miss %#x: %d stream RDs in the %d cycles before the change, %d from cycle %d to its RD",
                 miss.address, len(before), SETTLE_CYCLES, len(after), start)
    for cycle, command in after:
        env.scoreboard.error(f"cycle {cycle}: {command.kind.name} to column {command.col // 16} of bank "
                             f"{miss.bank_key} while the oldest starved request waits for row {miss.row}: "
                             f"{miss.describe()}")


def older_waiting(check, miss):
    """Entries of the miss's sub-channel that may be older than it and have not issued."""
    return [e for e in check.entries if e is not miss and e.subch == miss.subch and e.served is None
            and e.accepted <= miss.accepted + ADMIT_SLACK]


@cocotb.test()
async def lowered_cap_releases_waiting_miss(dut):
    """A read miss held at AGE_CAP 65,535 by row hits of its bank issues within W of a lowered cap."""
    env = Env(dut, "age_cap_lowered")
    regmap = env.regmap
    await env.bring_up(registers={
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=LARGEST_CAP),
        # Refresh would close the stream row for its own reasons and let the miss through
        "REFRESH": regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4),
    })
    caps = AgeCaps(LARGEST_CAP)
    check = StarvationCheck(env, caps, oldest_rule=True)
    log = CommandLog(env)
    bound = starved_issue_bound(env.phy.dimm.timing, cycles_max(env))
    env.log.info("W is %d cycles without the refresh term", bound)
    rng = random.Random(5501)
    stop = {"now": False}

    # Start the stream of row hits
    stream = HitStream(env, random.Random(rng.random()), BANK_B, STREAM_ROW, queued=STREAM_QUEUED)
    stream_task = cocotb.start_soon(stream.run(stop))
    await env.cycles(SETTLE_CYCLES * 2)

    for number, cap in enumerate(LOWERED_CAPS):
        if number:
            await set_cap(env, caps, LARGEST_CAP)
            await env.cycles(SETTLE_CYCLES)

        # Send a miss and hold it at the largest cap
        address = line_address(row=STREAM_ROW + 1 + number, col=MISS_COLUMN + number, **BANK_B)
        env.log.info("round %d: read miss %#x to row %d at cycle %d, AGE_CAP %d", number, address,
                     STREAM_ROW + 1 + number, env.now(), LARGEST_CAP)
        read = cocotb.start_soon(timed_read(env, MISS_PORT, address, number))
        await env.cycles(HOLD_CYCLES)
        miss = find_entry(check, address, Cmd.RD)
        if miss is None:
            env.scoreboard.error(f"round {number}: no AR seen for the miss {address:#x}")
            break
        if miss.served is not None:
            env.scoreboard.error(f"round {number}: the miss issued at cycle {miss.served // PHASES} with AGE_CAP "
                                 f"{LARGEST_CAP}, so the stream did not hold it")
            await read
            continue
        for entry in older_waiting(check, miss):
            env.scoreboard.error(f"round {number}: {entry.describe()} may be older than the miss and still waits")

        # Lower the cap and wait for the miss's RD
        lowered = await set_cap(env, caps, cap)
        env.log.info("round %d: AGE_CAP %d written by cycle %d, the miss has waited %d cycles", number, cap,
                     lowered, lowered - miss.accepted)
        deadline = lowered + 2 + bound + read_return_cycles(env)
        while not read.done() and env.now() <= deadline:
            await env.cycles(1)
        if not read.done():
            env.scoreboard.error(f"round {number}: miss {address:#x} not returned by cycle {deadline}, "
                                 f"{bound} cycles of W and the read latency after AGE_CAP {cap} was written "
                                 f"by cycle {lowered}; {miss.describe()}")
            break
        _, returned = read.result()
        judge_miss(env, log, check, miss, lowered, bound, returned)
        await env.cycles(SETTLE_CYCLES)

    # Let the stream and the miss finish
    stop["now"] = True
    await stream_task
    await read
    await env.drain()
    await env.wait_idle()
    check.report(env.scoreboard)
    env.finish()


def pool_burst(rng, hot):
    """An INCR burst of 1 to MAX_BEATS beats inside the pool and one 4 KB page."""
    if rng.random() < HOT_SHARE:
        address = rng.choice(hot) * LINE + rng.choice((0, BEAT))
    else:
        address = rng.randrange(POOL_LINES * LINE // BEAT) * BEAT
    room = min(PAGE - address % PAGE, POOL_LINES * LINE - address) // BEAT
    return address, min(rng.randint(1, MAX_BEATS), room) * BEAT


async def pool_traffic(env, port, rng, hot, until):
    """Random reads and writes over the pool with R backpressure until a cycle number."""
    master = env.masters[port]
    master.read_if.r_channel.set_pause_generator(pause_pattern(random.Random(rng.random()), R_PAUSE_SHARE))
    window = Outstanding(OUTSTANDING)
    count = 0
    while env.now() < until:
        await window.admit()
        address, length = pool_burst(rng, hot)
        if rng.random() < READ_SHARE:
            window.add(master.init_read(address, length, arid=rng.randrange(4)))
        else:
            window.add(master.init_write(address, random_bytes(rng, length), awid=rng.randrange(4)))
        count += 1
    await window.finish()
    master.read_if.r_channel.clear_pause_generator()
    return count


async def change_policy(env, rng, caps, until):
    """Write new SCHED, PORT_WEIGHT and ADMIT values and new urgent inputs at random times."""
    regmap = env.regmap
    changes = 0
    while True:
        await env.cycles(rng.randint(*CHANGE_CYCLES))
        if env.now() >= until:
            break
        cap = rng.choice(CAPS)
        precharge = rng.randrange(2)
        written = await set_cap(env, caps, cap, precharge)
        weights = [rng.randrange(256) for _ in range(4)]
        await env.write_reg("PORT_WEIGHT", regmap.pack("PORT_WEIGHT", **{f"W{port}": weights[port]
                                                                         for port in range(4)}))
        occupancy = rng.randint(1, 64)
        await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=occupancy))
        urgent = rng.randrange(16)
        env.dut.urgent.value = urgent
        env.log.info("cycle %d: AGE_CAP %d, AUTO_PRECHARGE %d, PORT_WEIGHT %s, OCC_CAP %d, urgent %#x", written,
                     cap, precharge, weights, occupancy, urgent)
        changes += 1
    env.dut.urgent.value = 0
    return changes


@cocotb.test()
@cocotb.parametrize(seed=list(SEEDS))
async def random_cap_changes(dut, seed):
    """Four ports of random bursts over hot lines while SCHED, weights, admission and urgency change."""
    env = Env(dut, f"age_cap_random_{seed}")
    await env.bring_up()
    regmap = env.regmap
    rng = random.Random(seed)
    sched = env.regmap["SCHED"].reset
    caps = AgeCaps(regmap.get_field("SCHED", "AGE_CAP", sched))
    bound = starved_issue_bound(env.phy.dimm.timing, cycles_max(env), refresh=True)
    check = OldestBound(env, bound, caps)
    env.log.info("seed %d: %d cycles of traffic, W is %d cycles with the refresh term", seed, RUN_CYCLES, bound)

    # Start the scrubber and the traffic
    promote = regmap.get_field("SCRUB_CTRL", "PROMOTE", regmap["SCRUB_CTRL"].reset)
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=SCRUB_INTERVAL, PROMOTE=promote))
    hot = rng.sample(range(POOL_LINES), HOT_LINES)
    until = env.now() + RUN_CYCLES
    tasks = [cocotb.start_soon(pool_traffic(env, port, random.Random(rng.random()), hot, until))
             for port in range(4)]
    policy = cocotb.start_soon(change_policy(env, random.Random(rng.random()), caps, until))
    await Combine(*tasks, policy)
    env.log.info("seed %d: traffic done at cycle %d, %s bursts per port, %d policy changes", seed, env.now(),
                 [task.result() for task in tasks], policy.result())

    # Drain, stop the scrubber and check the stored lines
    await env.drain()
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=0, PROMOTE=promote))
    await env.wait_idle()
    check.report(env.scoreboard)
    env.check_device_contents()
    env.finish()
