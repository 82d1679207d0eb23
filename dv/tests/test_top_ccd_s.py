"""Column spacing across bank groups with a long tCCD_S."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import NUM_BG, Cmd
from mdc_tb.env import Env
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
LINES_PER_BG = 8
ROW = 0x155
PORTS = 4
# Two column commands in a row of one direction and rank that change bank group
INTERLEAVED_MINIMUM = 16


def lines_of_one_rank():
    """Eight lines in one open row of bank 0 in every bank group, rank 0 of sub-channel A."""
    return [line_address(subch=0, rank=0, bg=bg, bank=0, row=ROW, col=col)
            for col in range(LINES_PER_BG) for bg in range(NUM_BG)]


async def port_stream(env, port, addresses, rng, write):
    window = Outstanding(16)
    for address in addresses:
        await window.admit()
        if write:
            window.add(env.masters[port].init_write(address, random_bytes(rng, LINE), awid=port))
        else:
            window.add(env.masters[port].init_read(address, LINE, arid=port))
    await window.finish()


async def burst_over_ports(env, addresses, rng, write):
    """Queue every line at once, a quarter on each port, so that the scheduler can interleave bank groups."""
    tasks = [cocotb.start_soon(port_stream(env, port, addresses[port::PORTS], random.Random(rng.random()), write))
             for port in range(PORTS)]
    await Combine(*tasks)
    await env.drain()


def interleaved_pairs(log, kind, since):
    """Consecutive column commands of one kind and rank that change bank group, with their distances in tCK."""
    commands = [(t, command) for _, t, command in log.select((kind,), subch=0, rank=0, since=since)]
    return [(later[0] - earlier[0]) for earlier, later in zip(commands, commands[1:])
            if earlier[1].bg != later[1].bg]


def ccd_s_errors(env):
    return [text for text in env.phy.dimm.errors if "tCCD_S" in text]


@cocotb.test()
@cocotb.parametrize(ccd_s=list(range(9, 17)))
async def spread_over_bank_groups(dut, ccd_s):
    """Writes, then reads, of 64 lines over the eight bank groups of one rank with T_CCD_S above 8 tCK."""
    env = Env(dut, f"ccd_s_{ccd_s}")
    ccd_l = max(12, ccd_s)
    await env.bring_up(registers={"T_CCD_S": ccd_s, "T_CCD_L": ccd_l})
    env.log.info("T_CCD_S %d tCK and T_CCD_L %d tCK, %d lines over %d bank groups of rank 0", ccd_s, ccd_l,
                 LINES_PER_BG * NUM_BG, NUM_BG)
    log = CommandLog(env)
    rng = random.Random(3000 + ccd_s)
    addresses = lines_of_one_rank()

    # Write every line, then read every line back
    start = 4 * env.now()
    await burst_over_ports(env, addresses, rng, write=True)
    env.log.info("writes done at cycle %d", env.now())
    await burst_over_ports(env, addresses, rng, write=False)
    env.log.info("reads done at cycle %d", env.now())
    await env.wait_idle()
    env.check_device_contents()

    # Make sure the scheduler was free to change bank group between column commands
    for kind in (Cmd.WR, Cmd.RD):
        gaps = interleaved_pairs(log, kind, start)
        shortest = min(gaps) if gaps else None
        env.log.info("%s: %d consecutive pairs in other bank groups, the closest %s tCK apart", kind.name, len(gaps),
                     shortest)
        if len(gaps) < INTERLEAVED_MINIMUM:
            env.scoreboard.error(f"only {len(gaps)} consecutive {kind.name} pairs changed bank group, "
                                 f"the case needs {INTERLEAVED_MINIMUM}")
    env.log.info("device model: %d tCCD_S errors", len(ccd_s_errors(env)))
    env.finish()
