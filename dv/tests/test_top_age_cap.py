"""Port lines at the admission age cap."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import line_address
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64
PLAIN_PORT = 0
URGENT_PORT = 1
READ_PORT = 2
# Longest wait between the two writes and the enable that the search tries
LONGEST_DELAY = 64


async def plain_admitted_first(env, rng, trial, age_cap, delay):
    """Send a plain and an urgent write to one line in the same cycle while scheduling is stopped,
    enable delay cycles later, and tell from the data kept whether the plain write went first."""
    regmap = env.regmap
    await env.stop_scheduling()
    await env.write_reg("SCHED", regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=age_cap))
    address = line_address(subch=0, rank=0, bg=trial % 8, bank=1, row=300 + trial, col=trial % 128)
    plain = random_bytes(rng, LINE)
    urgent = random_bytes(rng, LINE)

    # Resume on a cycle of one parity
    # Write admission opens every other cycle, so a fixed phase of the resume against it lets the
    # delay count the lines' age in whole cycles.
    if (env.now() + delay) % 2:
        await env.cycles(1)

    # Start both writes together and hold them for the delay
    tasks = [
        cocotb.start_soon(env.write(PLAIN_PORT, address, plain, awid=1)),
        cocotb.start_soon(env.write(URGENT_PORT, address, urgent, awid=1)),
    ]
    await env.cycles(delay)
    await env.resume_scheduling()
    await Combine(*tasks)
    await env.drain()

    # Read back the write admitted last
    data = bytes((await env.read(READ_PORT, address, LINE, arid=2)).data)
    if data not in (plain, urgent):
        env.scoreboard.error(f"trial {trial}: the line holds neither write")
    first = data == urgent
    env.log.info("trial %d: cap %d, delay %d, %s write admitted first", trial, age_cap, delay,
                 "plain" if first else "urgent")
    return first


@cocotb.test()
async def cap_counts_whole_cycles(dut):
    """Lowering AGE_CAP from 1 to 0 makes a waiting line first class exactly one cycle sooner.

    A plain and an urgent write to one line wait together. While neither is past the cap the urgent
    one goes first, and once both are, the equal ages go to the lower port, which is the plain one.
    A line is past the cap once it has waited more than AGE_CAP cycles, so with the cap at 1 the
    plain write first goes first at some enable delay D, and with the cap at 0 at D - 1.
    """
    env = Env(dut, "age_cap")
    await env.bring_up()
    dut.urgent.value = 1 << URGENT_PORT
    rng = random.Random(7301)
    trial = 0

    # Check the ends of the search
    if await plain_admitted_first(env, rng, trial, 1, 0):
        env.scoreboard.error("with no wait the plain write went ahead of the urgent one")
    trial += 1
    if not await plain_admitted_first(env, rng, trial, 1, LONGEST_DELAY):
        env.scoreboard.error(f"after {LONGEST_DELAY} cycles the plain write did not go first")
    trial += 1

    # Find the shortest delay at which the plain write goes first with the cap at 1
    low, high = 0, LONGEST_DELAY
    while high - low > 1:
        middle = (low + high) // 2
        if await plain_admitted_first(env, rng, trial, 1, middle):
            high = middle
        else:
            low = middle
        trial += 1
    env.log.info("with the cap at 1 the plain write goes first from a delay of %d cycles", high)
    if high < 2:
        env.scoreboard.error(f"the plain write went first with the cap at 1 after {high} cycles, too soon to test")

    # Check that the cap at 0 moves that delay one cycle earlier, and no further
    if not await plain_admitted_first(env, rng, trial, 0, high - 1):
        env.scoreboard.error(f"with the cap at 0 the plain write did not go first after {high - 1} cycles, "
                             f"one cycle before it did with the cap at 1")
    trial += 1
    if await plain_admitted_first(env, rng, trial, 0, high - 2):
        env.scoreboard.error(f"with the cap at 0 the plain write went first after {high - 2} cycles, "
                             f"two cycles before it did with the cap at 1")
    dut.urgent.value = 0
    await env.drain()
    env.finish()
