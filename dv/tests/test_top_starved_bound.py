"""Starved request bound under refresh management."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.activations import ActivationCounts
from mdc_tb.env import Env
from mdc_tb.starvation import OldestBound, starved_issue_bound
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
BEAT = 32
PAGE = 4096
LINES = 1 << 20
RAA_MANAGE = 2
RAA_BLOCK = 4
CYCLES_MAX = 512
AGE_CAP = 512
TRAFFIC_CYCLES = 2500
OUTSTANDING = 16


def registers(env):
    regmap = env.regmap
    return {
        "RAA": regmap.pack("RAA", MANAGE=RAA_MANAGE, BLOCK=RAA_BLOCK),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=1),
        "REFRESH": regmap.pack("REFRESH", ENABLE=1, SAME_BANK=0, POSTPONE_MAX=4, PULLIN_MAX=4),
    }


def short_burst(rng):
    """One or two 32-byte beats at a random beat of the capacity, inside one 4 KB page."""
    beats = rng.choice((1, 2))
    address = rng.randrange(LINES) * LINE + rng.choice((0, BEAT))
    if address % PAGE + beats * BEAT > PAGE:
        address -= BEAT
    return address, beats * BEAT


async def burst_traffic(env, port, rng, until, read_share=0.5, outstanding=OUTSTANDING):
    """Random one- and two-beat reads and writes on one port until a cycle number."""
    master = env.masters[port]
    window = Outstanding(outstanding)
    count = 0
    while env.now() < until:
        await window.admit()
        address, length = short_burst(rng)
        if rng.random() < read_share:
            window.add(master.init_read(address, length, arid=rng.randrange(4)))
        else:
            window.add(master.init_write(address, random_bytes(rng, length), awid=rng.randrange(4)))
        count += 1
    await window.finish()
    return count


async def finish(env, bound, counts):
    await env.drain()
    await env.wait_idle()
    bound.report(env.scoreboard)
    counts.report(env.scoreboard)
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def oldest_request_under_refresh_management(dut):
    """Four ports of short random bursts over 2^20 lines with all-bank refresh and refresh management."""
    env = Env(dut, "starved_bound")
    await env.bring_up(registers=registers(env))
    bound = starved_issue_bound(env.phy.dimm.timing, CYCLES_MAX, refresh=True)
    check = OldestBound(env, bound, AGE_CAP)
    counts = ActivationCounts(env, RAA_BLOCK, 1)
    env.log.info("W is %d cycles with the refresh term", bound)

    # Run the four ports together
    rng = random.Random(4101)
    until = env.now() + TRAFFIC_CYCLES
    tasks = [cocotb.start_soon(burst_traffic(env, port, random.Random(rng.random()), until)) for port in range(4)]
    await Combine(*tasks)
    env.log.info("%d bursts sent by cycle %d", sum(task.result() for task in tasks), env.now())
    await finish(env, check, counts)
