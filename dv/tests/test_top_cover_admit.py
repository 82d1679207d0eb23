"""Port lines admitted by weight while the scrubber waits unpromoted."""

import random

import cocotb

from mdc_tb.faults import start
from mdc_tb.scrub import Walk, small_geometry, traffic

RUN_CYCLES = 1200
IDLE_CYCLES = 400
INTERVAL = 4


@cocotb.test()
async def ports_win_over_waiting_scrubber(dut):
    """With PROMOTE 0 the scrubber takes the slots that no port line wants, and its walk stays in order."""
    bench = await start(dut, "cover_admit", mark_count=0, registers=small_geometry(folds=False))
    env = bench.env
    regmap = env.regmap
    walk = Walk(bench, random.Random(4101))

    # Saturate both sub-channels from every port, then start an unpromoted scrubber
    stop = []
    ports = [cocotb.start_soon(traffic(env, port, random.Random(4110 + port), stop, outstanding=24))
             for port in range(4)]
    await env.cycles(200)
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=INTERVAL, PROMOTE=0))
    latencies_before = len(env.scoreboard.read_latencies)
    await env.cycles(RUN_CYCLES)
    busy = [len(walk.reads(subch)) for subch in (0, 1)]

    # Stop the ports and give the scrubber the idle slots
    stop.append(True)
    for port in ports:
        await port
    await env.drain()
    mark = 4 * env.now()
    await env.cycles(IDLE_CYCLES)
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=0, PROMOTE=0))
    await bench.settle()

    # Check port progress, the scrubber's idle slots and the order of the walk
    returned = len(env.scoreboard.read_latencies) - latencies_before
    env.log.info("%d port read bursts returned beside the scrubber", returned)
    if returned < 60:
        env.scoreboard.error(f"only {returned} port read bursts returned in {RUN_CYCLES} cycles")
    floor = IDLE_CYCLES // (2 * INTERVAL)
    for subch in (0, 1):
        idle = len(walk.reads(subch, mark))
        env.log.info("subch %d: %d scrub reads beside the ports, %d in %d idle cycles", subch, busy[subch], idle,
                     IDLE_CYCLES)
        if idle < floor:
            env.scoreboard.error(f"subch {subch}: {idle} scrub reads in {IDLE_CYCLES} idle cycles, expected at "
                                 f"least {floor}")
        walk.check_prefix(subch)
    await bench.check_all(expect_overflow=None)
    env.finish()
