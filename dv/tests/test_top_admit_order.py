"""Admission order of a plain and an urgent write offered together."""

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
CAPS = (1, 0)


async def align(env, parity):
    """Wait until the next cycle of the given parity."""
    if env.now() % 2 != parity:
        await env.cycles(1)


async def first_write(env, rng, trial, parity):
    """Write one line from each port in the same cycle and name the port whose write was admitted first."""
    address = line_address(subch=0, rank=0, bg=trial % 8, bank=3, row=900 + trial, col=trial % 128)
    plain = random_bytes(rng, LINE)
    urgent = random_bytes(rng, LINE)
    await env.cycles(32)
    await align(env, parity)
    await Combine(
        cocotb.start_soon(env.write(PLAIN_PORT, address, plain, awid=1)),
        cocotb.start_soon(env.write(URGENT_PORT, address, urgent, awid=1)),
    )
    await env.drain()

    # The write admitted last is the one kept
    data = bytes((await env.read(READ_PORT, address, LINE, arid=2)).data)
    if data == urgent:
        return "plain"
    if data == plain:
        return "urgent"
    env.scoreboard.error(f"trial {trial}: the line holds neither write")
    return None


async def set_cap(env, cap):
    regmap = env.regmap
    await env.stop_scheduling()
    await env.write_reg("SCHED", regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=cap))
    await env.resume_scheduling()


@cocotb.test()
async def closed_write_admission_with_cap_zero(dut):
    """A plain and an urgent write offered together in a cycle in which write admission is closed.

    Both writes wait one cycle for the next opening. With the cap at 1 neither is past it then, and
    the urgent write goes first at both parities of the start cycle. With the cap at 0 both are past
    it, so they enter the first class with equal ages, and the plain write of the lower port goes
    first at exactly one parity, the one whose first offer meets a closed cycle. Each parity is
    tried twice.
    """
    env = Env(dut, "closed_write")
    await env.bring_up()
    dut.urgent.value = 1 << URGENT_PORT
    await env.cycles(4)
    rng = random.Random(6113)
    trial = 0
    for cap in CAPS:
        await set_cap(env, cap)
        seen = {0: set(), 1: set()}
        for parity in (0, 1, 0, 1):
            first = await first_write(env, rng, trial, parity)
            env.log.info("cap %d, start parity %d: %s write admitted first", cap, parity, first)
            seen[parity].add(first)
            trial += 1

        # Check each parity gives one answer, and the answers against the cap
        if any(len(answers) != 1 for answers in seen.values()):
            env.scoreboard.error(f"cap {cap}: the order changed between trials of one parity ({seen})")
            continue
        answers = sorted(next(iter(answers)) for answers in seen.values())
        expected = ["urgent", "urgent"] if cap else ["plain", "urgent"]
        if answers != expected:
            env.scoreboard.error(f"cap {cap}: first writes {answers} at the two parities, expected {expected}")
    dut.urgent.value = 0
    env.finish()
