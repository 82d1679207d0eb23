"""Admission cap per rank and bank group."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import line_address
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64
HOLD_CYCLES = 2000
RESET_CAP = 16


def spread_lines(count, row):
    """Lines on both sub-channels and ranks and on every bank group."""
    return [line_address(subch=index % 2, rank=(index // 2) % 2, bg=(index // 4) % 8, bank=index % 4,
                         row=row, col=index % 128) for index in range(count)]


@cocotb.test()
async def cap_zero_admits_nothing_until_raised(dut):
    """With ADMIT.OCC_CAP at 0 no request completes; raising the cap lets every one complete."""
    env = Env(dut, "admit_cap_zero")
    await env.bring_up()
    regmap = env.regmap
    rng = random.Random(4411)

    # Close admission
    await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=0))
    lines = spread_lines(16, row=700)
    data = [random_bytes(rng, LINE) for _ in lines]
    env.log.info("sending %d writes with the cap at 0", len(lines))
    writes = [cocotb.start_soon(env.write(index % 4, address, payload, awid=index % 4))
              for index, (address, payload) in enumerate(zip(lines, data))]

    # Expect no B while the cap is 0
    await env.cycles(HOLD_CYCLES)
    done = sum(task.done() for task in writes)
    if done:
        env.scoreboard.error(f"{done} writes completed while ADMIT.OCC_CAP was 0")
    env.log.info("%d of %d writes completed after %d cycles with the cap at 0", done, len(writes), HOLD_CYCLES)

    # Reopen admission and read every line back
    await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=RESET_CAP))
    await Combine(*writes)
    for index, (address, payload) in enumerate(zip(lines, data)):
        seen = bytes((await env.read((index + 1) % 4, address, LINE, arid=5)).data)
        if seen != payload:
            env.scoreboard.error(f"line {index} at {address:#x} read back other data")
    env.log.info("every write completed and read back after the cap was raised")
    await env.drain()
    env.finish()


@cocotb.test()
async def cap_one_keeps_one_group_moving(dut):
    """With ADMIT.OCC_CAP at 1, a burst of traffic to one bank group beside traffic to others completes."""
    env = Env(dut, "admit_cap_one")
    await env.bring_up()
    regmap = env.regmap
    rng = random.Random(4412)
    await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=1))

    # Load one bank group from three ports and spread the fourth
    hot = [line_address(subch=0, rank=0, bg=3, bank=index % 4, row=800 + index // 4, col=index)
           for index in range(24)]
    cold = spread_lines(8, row=900)
    lines = hot + cold
    data = [random_bytes(rng, LINE) for _ in lines]
    env.log.info("sending %d writes to one bank group and %d elsewhere with the cap at 1", len(hot), len(cold))
    writes = [cocotb.start_soon(env.write(index % 3 if index < len(hot) else 3, address, payload, awid=index % 2))
              for index, (address, payload) in enumerate(zip(lines, data))]
    await Combine(*writes)

    # Read every line back
    for index, (address, payload) in enumerate(zip(lines, data)):
        seen = bytes((await env.read(index % 4, address, LINE, arid=6)).data)
        if seen != payload:
            env.scoreboard.error(f"line {index} at {address:#x} read back other data")
    env.log.info("every line read back with the cap at 1")
    await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=RESET_CAP))
    await env.drain()
    env.finish()
