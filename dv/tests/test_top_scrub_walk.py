"""Patrol scrub walk bound on a walk of two ranks."""

import cocotb

from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.scrub import REGMAP, walks

ROW_LINES = 4096
BUS_CYCLES = 2
BOUND_SLACK = 64
# Poll SCRUB_WALKS often only near the bound, because each read takes two cycles
FAR_POLL = 512
NEAR = 1024


@cocotb.test()
async def two_rank_walk_within_bound(dut):
    """A walk of every line of row 0 in both ranks at INTERVAL 1 is counted within n * 2 + 64 cycles."""
    env = Env(dut, "scrub_walk")
    registers = {
        "GEOMETRY": REGMAP.pack("GEOMETRY", TWO_RANKS=1, ROW_BITS=14),
        "REFRESH": REGMAP.pack("REFRESH", ENABLE=0),
        "SCRUB_ROWS": REGMAP.pack("SCRUB_ROWS", LAST=0),
    }
    await env.bring_up(registers=registers)
    lines = 2 * ROW_LINES
    bound = lines * BUS_CYCLES + BOUND_SLACK
    reads = [set(), set()]

    def on_command(subch, t, command):
        if command.kind == Cmd.RD:
            reads[subch].add((command.rank, command.bg, command.bank, command.col >> 4))

    env.phy.command_listeners.append(on_command)
    await env.write_reg("SCRUB_CTRL", REGMAP.pack("SCRUB_CTRL", INTERVAL=1, PROMOTE=0))
    start = env.now()
    env.log.info("walking %d lines per sub-channel from cycle %d, bound %d cycles", lines, start, bound)

    # Poll until both walks are counted
    done = [None, None]
    while None in done and env.now() - start <= bound + FAR_POLL:
        counted = await walks(env)
        for subch in (0, 1):
            if done[subch] is None and counted[subch]:
                done[subch] = env.now() - start
        await env.cycles(FAR_POLL if env.now() - start < bound - NEAR else 2)
        if env.now() % 4096 < FAR_POLL:
            env.log.info("cycle %d: %d and %d lines read", env.now() - start, len(reads[0]), len(reads[1]))
    await env.write_reg("SCRUB_CTRL", REGMAP.pack("SCRUB_CTRL", INTERVAL=0, PROMOTE=0))
    await env.cycles(200)
    env.phy.command_listeners.remove(on_command)
    env.log.info("walks counted %s cycles after INTERVAL was written, bound %d", done, bound)
    for subch in (0, 1):
        if done[subch] is None or done[subch] > bound + 2:
            env.scoreboard.error(f"sub-channel {'AB'[subch]}: walk of {lines} lines counted after {done[subch]} "
                                 f"cycles, bound {bound}")
        if len(reads[subch]) < lines:
            env.scoreboard.error(f"sub-channel {'AB'[subch]}: {len(reads[subch])} distinct lines read, "
                                 f"the walk has {lines}")
    await env.wait_idle()
    env.finish()
