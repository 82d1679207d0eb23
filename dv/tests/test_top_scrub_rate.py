"""Patrol scrub at the shortest intervals and promoted beside aged port lines."""

import random

import cocotb

from mdc_tb.faults import LINE, line_at, start
from mdc_tb.refmodel import SOURCE_SCRUB
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.scrub import REGMAP, Walk, small_geometry, traffic, walks

BUS_CYCLES = 2
BOUND_SLACK = 64
RUN_CYCLES = 600
DRAIN_CYCLES = 200
PROMOTED_CYCLES = 1500
AGE_CAP = 8
ADMIT_LIMIT = AGE_CAP + 40


async def admitted_lines(env):
    """Lines of port 0 admitted as reads, from a fresh snapshot."""
    await env.write_reg("PERF_CTRL", env.regmap.pack("PERF_CTRL", SNAPSHOT=1))
    return await env.read_reg("PORT0_RD_LINES_LO")


async def scrub_ctrl(env, interval, promote=0):
    await env.write_reg("SCRUB_CTRL", env.regmap.pack("SCRUB_CTRL", INTERVAL=interval, PROMOTE=promote))
    return env.now()


@cocotb.test()
async def scrub_rate_at_interval_zero_to_two(dut):
    """INTERVAL 0 stops the scrubber, and 1 and 2 run it as fast as credits and the data bus allow."""
    registers = small_geometry(folds=False)
    registers["REFRESH"] = REGMAP.pack("REFRESH", ENABLE=0)
    bench = await start(dut, "scrub_rate", mark_count=0, registers=registers)
    env = bench.env
    walk = Walk(bench, random.Random(3801))
    await env.write_reg("SCRUB_ROWS", env.regmap.pack("SCRUB_ROWS", LAST=0))

    # Nothing is scrubbed at INTERVAL 0
    await scrub_ctrl(env, 0)
    await env.cycles(300)
    for subch in (0, 1):
        if walk.reads(subch):
            env.scoreboard.error(f"subch {subch}: scrub reads with INTERVAL 0")

    # Each interval runs alone for a fixed time, then stops and drains
    for interval in (2, 1):
        mark = 4 * env.now()
        start_cycle = await scrub_ctrl(env, interval)
        await env.cycles(RUN_CYCLES)
        await scrub_ctrl(env, 0)
        stopped = 4 * env.now()
        await env.cycles(DRAIN_CYCLES + 50)
        for subch in (0, 1):
            walk.check_rate(subch, start_cycle, interval, after=mark)
            issued = len(walk.reads(subch, mark))
            late = len(walk.reads(subch, stopped + 4 * DRAIN_CYCLES))
            floor = (RUN_CYCLES - BOUND_SLACK) // max(interval, BUS_CYCLES)
            env.log.info("subch %d: %d scrub lines in %d cycles at interval %d", subch, issued, RUN_CYCLES, interval)
            if issued < floor:
                env.scoreboard.error(f"subch {subch}: {issued} scrub lines in {RUN_CYCLES} idle cycles at interval "
                                     f"{interval}, the walk bound gives at least {floor}")
            if late:
                env.scoreboard.error(f"subch {subch}: {late} scrub reads more than {DRAIN_CYCLES} cycles after "
                                     "INTERVAL 0 cleared the credits")
            walk.check_prefix(subch)
    if await walks(env) != (0, 0):
        env.scoreboard.error("SCRUB_WALKS counted a walk before 4,096 lines were scrubbed")
    await bench.check_all(expect_overflow=None)
    env.finish()


@cocotb.test()
async def promoted_scrubber_beside_aged_port_lines(dut):
    """A scrubber promoted at INTERVAL 1 shares admission with port lines past the age cap."""
    registers = small_geometry(folds=False)
    bench = await start(dut, "scrub_aged", mark_count=0, registers=registers)
    env = bench.env
    regmap = env.regmap
    walk = Walk(bench, random.Random(3901))
    age_cap = 64
    await env.write_reg("SCHED", regmap.pack("SCHED", AGE_CAP=age_cap))

    # Saturate both sub-channels with port traffic, then promote the scrubber for good
    stop = []
    ports = [cocotb.start_soon(traffic(env, port, random.Random(3910 + port), stop, outstanding=24))
             for port in range(4)]
    await env.cycles(200)
    mark = 4 * env.now()
    start_cycle = await scrub_ctrl(env, 1, promote=2)
    latencies_before = len(env.scoreboard.read_latencies)
    await env.cycles(PROMOTED_CYCLES)
    await scrub_ctrl(env, 0)
    stop.append(True)
    for port in ports:
        await port
    await bench.settle()

    # Port reads keep completing, and the scrubber makes progress within its credits
    latencies = env.scoreboard.read_latencies[latencies_before:]
    worst = max(latencies, default=0)
    env.log.info("%d port read bursts started during promotion, longest wait for the first beat %d cycles",
                 len(latencies), worst)
    if worst > COMPLETION_LIMIT:
        env.scoreboard.error(f"a port read waited {worst} cycles for its first beat beside the promoted scrubber")
    if len(latencies) < 60:
        env.scoreboard.error(f"only {len(latencies)} port read bursts returned while the scrubber was promoted")
    for subch in (0, 1):
        walk.check_rate(subch, start_cycle, 1, after=mark)
        issued = len(walk.reads(subch, mark))
        env.log.info("subch %d: %d scrub reads in %d cycles", subch, issued, PROMOTED_CYCLES)
        if issued < 30:
            env.scoreboard.error(f"subch {subch}: only {issued} scrub reads in {PROMOTED_CYCLES} cycles while "
                                 "promoted")
        walk.check_prefix(subch)
    await bench.check_all(expect_overflow=None)
    env.finish()


@cocotb.test()
async def lone_port_read_beside_flooding_scrubber(dut):
    """A lone read past the age cap is admitted ahead of a promoted scrubber that keeps the queue full."""
    bench = await start(dut, "scrub_lone", mark_count=0, registers=small_geometry(folds=False))
    env = bench.env
    regmap = env.regmap
    bench.observer.default_source = SOURCE_SCRUB
    await env.write_reg("SCHED", regmap.pack("SCHED", AGE_CAP=AGE_CAP))

    # Let the scrubber fill both queues and pile up credits
    await scrub_ctrl(env, 1, promote=1)
    await env.cycles(200)

    # Read one line at a time from port 0 and find its admission through the port's line counter
    rng = random.Random(4001)
    admissions = []
    waits = []
    for index in range(8):
        line = line_at(env, subch=index % 2, rank=0, bg=rng.randrange(8), bank=rng.randrange(4),
                       row=2 + rng.randrange(100), col=rng.randrange(128))
        before = await admitted_lines(env)
        start_cycle = env.now()
        event = env.masters[0].init_read(line * LINE, LINE, arid=index % 2)
        while await admitted_lines(env) == before and env.now() - start_cycle < ADMIT_LIMIT * 4:
            pass
        admissions.append(env.now() - start_cycle)
        await event.wait()
        waits.append(env.now() - start_cycle)
    env.log.info("lone reads beside the flooding scrubber: admitted after %s cycles, returned after %s",
                 admissions, waits)
    if max(admissions) > ADMIT_LIMIT:
        env.scoreboard.error(f"a lone port read past the age cap took {max(admissions)} cycles to be admitted "
                             f"beside a promoted scrubber, expected at most {ADMIT_LIMIT}")
    reads = [sub.stats["RD"] for sub in env.phy.dimm.subch]
    env.log.info("RD commands per sub-channel: %s", reads)
    await scrub_ctrl(env, 0)
    await bench.check_all(expect_overflow=None)
    env.finish()
