"""Row-hammer management seen at the DFI: activate limits per row and per bank group."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.env import Env
from mdc_tb.regs import RegisterMap

LINE = 64


def line_address(bank, row, col, bg=0, subch=0, rank=0):
    """Byte address of a line under the linear map with no fold."""
    index = subch | (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)
    return index * LINE


async def hammer_one_bank_group(dut, name, registers):
    """Three ports hammer a few rows of one bank group while a fourth port reads elsewhere."""
    env = Env(dut, name)
    await env.bring_up(registers=registers)
    rng = random.Random(161)
    until = env.now() + 6000
    progress = {"other": 0}

    async def hammer(port):
        local = random.Random(rng.random())
        while env.now() < until:
            address = line_address(bank=local.randrange(4), row=local.randrange(4), col=local.randrange(128))
            await env.read(port, address, LINE, arid=port)

    async def elsewhere():
        local = random.Random(rng.random())
        while env.now() < until:
            address = line_address(bank=local.randrange(4), row=local.randrange(1 << 10), col=local.randrange(128),
                                   bg=local.randrange(1, 8), subch=local.randrange(2))
            await env.read(3, address, LINE, arid=9)
            progress["other"] += 1

    await Combine(*[cocotb.start_soon(hammer(port)) for port in range(3)], cocotb.start_soon(elsewhere()))
    await env.drain()
    for sub in env.phy.dimm.subch:
        env.log.info(
            "sub-channel %s: %d RFMAB, %d RFMSB, at most %d activates to one row, at most %d per bank group window",
            sub.name, sub.stats["RFMAB"], sub.stats["RFMSB"], sub.max_row_activates, sub.max_bg_window,
        )
    env.log.info("the other bank groups served %d reads", progress["other"])
    if progress["other"] < 50:
        env.scoreboard.error(f"only {progress['other']} reads to other bank groups completed while one was hammered")
    env.finish()


@cocotb.test()
async def bank_group_limiter(dut):
    """The sliding-window limiter alone holds every bank group to its activate budget."""
    regmap = RegisterMap()
    await hammer_one_bank_group(dut, "limiter", {
        "HAMMER_WINDOW": regmap.pack("HAMMER_WINDOW", SUB_CYCLES=64),
        "HAMMER_LIMIT": regmap.pack("HAMMER_LIMIT", ACTS=24),
    })


@cocotb.test()
async def refresh_management_thresholds(dut):
    """Rolling activation counters request refresh management and block a bank at the second threshold."""
    regmap = RegisterMap()
    await hammer_one_bank_group(dut, "raa", {
        "RAA": regmap.pack("RAA", MANAGE=8, BLOCK=16),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=8),
    })
