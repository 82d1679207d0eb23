"""Admission order of lines past the age cap."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import line_address
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64
AGE_CAP = 16
SR_IDLE = 32
# Cycles between the writes of successive ports, each longer than the age cap
SPACING = 30
# Ports in the order their full-line writes are sent
PORTS = (3, 1, 0)


@cocotb.test()
async def first_class_admitted_oldest_first(dut):
    """Writes to one line past the age cap are admitted oldest first, so the last one sent is the one kept."""
    env = Env(dut, "oldest_first")
    regmap = env.regmap
    await env.bring_up(registers={
        "ADMIT": regmap.pack("ADMIT", OCC_CAP=1),
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=AGE_CAP),
        "SR_IDLE": SR_IDLE,
    })
    rng = random.Random(5501)
    rank = env.phy.dimm.subch[0].ranks[1]
    for _ in range(2000):
        if rank.power == "selfrefresh":
            break
        await env.cycles(1)
    else:
        env.scoreboard.error("rank 1 of sub-channel A did not enter self-refresh")

    # Hold the bank group's one entry with a read that waits out tXS, so the writes wait for admission
    address = line_address(subch=0, rank=1, bg=5, bank=2, row=100, col=7)
    first = cocotb.start_soon(env.read(2, address, LINE, arid=2))
    await env.cycles(SPACING)
    values = [random_bytes(rng, LINE) for _ in PORTS]
    tasks = []
    for port, value in zip(PORTS, values):
        env.log.info("port %d writes the line at cycle %d", port, env.now())
        tasks.append(cocotb.start_soon(env.write(port, address, value, awid=port)))
        await env.cycles(SPACING)
    await Combine(first, *tasks)
    await env.drain()

    # Read back the write admitted last
    data = bytes((await env.read(2, address, LINE, arid=2)).data)
    kept = [port for port, value in zip(PORTS, values) if value == data]
    env.log.info("the line holds the data of port %s, writes sent by ports %s", kept, list(PORTS))
    if kept != [PORTS[-1]]:
        env.scoreboard.error(f"the line holds the write of port {kept}, expected port {PORTS[-1]}, whose write was "
                             f"sent last and, with every write past the age cap, admitted last")
    await env.drain()
    env.finish()
