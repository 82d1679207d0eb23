"""Power entry against pulled-in refresh in the row slot: an idle rank stops pulling in once it is taken."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import REFRESH_KINDS, ROW_KINDS, CommandLog, cycle_of, rank_traffic
from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env

PD_IDLE = 16
PULLIN_MAX = 4
# Cycles from the rank's last column command until its queue entry is freed and the idle count starts
FREE_SLACK = 80


def cdiv(value):
    return max(0, -(-value // 4))


@cocotb.test()
async def idle_rank_enters_before_pulling_in(dut):
    """With PULLIN_MAX 4, an idle rank takes at most one refresh before its PDE, which follows within tRFC."""
    env = Env(dut, "power_order")
    regmap = env.regmap
    await env.bring_up(registers={
        "PD_IDLE": PD_IDLE,
        "REFRESH": regmap.pack("REFRESH", POSTPONE_MAX=4, PULLIN_MAX=PULLIN_MAX),
    })
    log = CommandLog(env)
    rfc = cdiv(env.phy.dimm.timing.RFC)
    rng = random.Random(601)

    # Bursts of traffic to one rank at a time, each followed by an idle gap
    for burst in range(8):
        ranks = [burst % 2]
        busy = rng.randint(200, 500)
        env.log.info("burst %d: %d cycles of traffic to rank %d, then %d idle cycles", burst, busy, ranks[0],
                     3 * rfc)
        until = env.now() + busy
        tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, ranks))
                 for port in range(4)]
        await Combine(*tasks)
        await env.drain()
        await env.cycles(3 * rfc)

    # Check every power-down entry against the refreshes since the rank's last request
    entries = 0
    for subch in range(2):
        for rank in range(2):
            for _, t_entry, _ in log.select((Cmd.PDE,), subch, rank):
                last_use = log.last(ROW_KINDS, subch, rank, before=t_entry)
                last_wake = log.last((Cmd.PDX,), subch, rank, before=t_entry)
                since = max(-1 if last_use is None else last_use, -1 if last_wake is None else last_wake) + 1
                refreshes = log.select(REFRESH_KINDS, subch, rank, since=since, until=t_entry)
                entries += 1
                if len(refreshes) > 1:
                    env.scoreboard.error(
                        f"sub-channel {subch} rank {rank}: {len(refreshes)} refreshes between its last request "
                        f"and PDE at cycle {cycle_of(t_entry)}, the power entry should have taken the rank first"
                    )
                if last_use is not None:
                    ready = cycle_of(last_use) + FREE_SLACK + PD_IDLE
                    if refreshes:
                        ready = max(ready, cycle_of(refreshes[-1][1]) + rfc)
                    if cycle_of(t_entry) > ready + 8:
                        env.scoreboard.error(
                            f"sub-channel {subch} rank {rank}: PDE at cycle {cycle_of(t_entry)}, more than 8 "
                            f"cycles after it was allowed at about cycle {ready}"
                        )
    env.log.info("%d power-down entries checked against the refreshes before them", entries)
    if entries == 0:
        env.scoreboard.error("no power-down entry to check")
    env.finish()
