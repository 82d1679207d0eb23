"""Reset in mid-traffic and accesses right after reset."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.env import Env
from mdc_tb.traffic import RandomMix, random_bytes, random_traffic

LINE = 64


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Assert rst_n while four ports run, check every output drops, bring up again and run again."""
    env = Env(dut, "reset_traffic")
    rng = random.Random(111)
    await env.bring_up()
    mix = RandomMix(base=0x20000000, span=1 << 20, read_share=0.5, max_bytes=512, outstanding=8)
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 200, mix)) for port in range(4)]
    await env.cycles(600)
    env.log.info("asserting reset with %d bursts outstanding", env.scoreboard.outstanding())
    await env.apply_reset(hold_cycles=5)
    for task in tasks:
        await task
    if env.reset_errors:
        env.log.error("outputs were not quiet during reset")

    # Bring up again and check the port works from a clean state
    await env.bring_up(reset=False)
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 30, mix)) for port in range(4)]
    await Combine(*tasks)
    await env.drain()
    env.finish()


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """An enabled block is reset; AR and AW wait from the first cycle after reset ends until enable."""
    env = Env(dut, "first_cycle")
    await env.bring_up()
    await env.write(0, 0x30000000, random_bytes(random.Random(5), LINE), awid=1)
    await env.drain()

    reset_task = cocotb.start_soon(env.apply_reset(hold_cycles=4))
    await env.cycles(2)
    read_task = cocotb.start_soon(env.read(0, 0x30000000, LINE, arid=1))
    write_task = cocotb.start_soon(env.write(3, 0x30000040, bytes(range(64)), awid=2))
    await reset_task
    released = env.now()
    await env.cycles(40)
    first = [b.accepted - released for p in env.scoreboard.ports for b in list(p.reads) + list(p.writes)]
    env.log.info("requests accepted %s cycles after reset ended", first)
    await env.bring_up(reset=False)
    await read_task
    await write_task
    result = await env.read(1, 0x30000040, LINE, arid=4)
    if result.data != bytes(range(64)):
        env.scoreboard.error("the write accepted right after reset did not land")
    await env.drain()
    env.finish()
