"""Refresh with one rank populated."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import CommandLog, cycle_of
from mdc_tb.env import Env
from mdc_tb.traffic import random_lines
from test_top_disable import check_self_refresh

T_REFI = 4000
TRAFFIC_CYCLES = 1500
RANK0_FIELDS = {0: "A_RANK0", 1: "B_RANK0"}


def check_rank_one_quiet(env, log):
    """Fail on any command to rank 1, which GEOMETRY leaves unpopulated."""
    stray = log.select(rank=1)
    for subch, t, command in stray[:4]:
        env.scoreboard.error(f"{command.kind.name} to rank 1 on sub-channel {'AB'[subch]} in cycle {cycle_of(t)}")
    env.log.info("%d commands to rank 1 in the whole run", len(stray))


async def run_traffic(env, rng, cycles):
    until = env.now() + cycles
    tasks = [cocotb.start_soon(random_lines(env, port, random.Random(rng.random()), until, env.model.capacity,
                                            outstanding=16))
             for port in range(4)]
    await Combine(*tasks)


@cocotb.test()
async def stop_and_resume_with_one_rank(dut):
    """Traffic, a long stop and a resume with one rank; rank 1 keeps no debt and gets no command."""
    env = Env(dut, "one_rank_refresh")
    regmap = env.regmap
    rng = random.Random(5105)
    await env.bring_up(registers={
        "GEOMETRY": regmap.pack("GEOMETRY", TWO_RANKS=0, ROW_BITS=16),
        "T_REFI": T_REFI,
    })
    log = CommandLog(env)

    # Run traffic over the whole capacity
    env.log.info("random lines over %d bytes for %d cycles", env.model.capacity, TRAFFIC_CYCLES)
    await run_traffic(env, rng, TRAFFIC_CYCLES)

    # Stop and stay stopped for well over ten intervals
    await env.stop_scheduling()
    env.log.info("stopped at cycle %d", env.now())
    await check_self_refresh(env, RANK0_FIELDS)
    parked_tck = 4 * env.now()
    stopped = rng.randrange(12000, 16001)
    env.log.info("staying stopped for %d cycles", stopped)
    await env.cycles(stopped)
    for subch, t, command in log.select(since=parked_tck)[:4]:
        env.scoreboard.error(f"{command.kind.name} rank {command.rank} on sub-channel {'AB'[subch]} "
                             f"in cycle {cycle_of(t)} while stopped")

    # Resume and serve traffic again
    await env.resume_scheduling()
    resume_tck = 4 * env.now()
    env.log.info("resumed at cycle %d", env.now())
    await run_traffic(env, rng, TRAFFIC_CYCLES)
    await env.drain()
    for subch in range(2):
        if not log.select(kinds=None, subch=subch, rank=0, since=resume_tck):
            env.scoreboard.error(f"no command to rank 0 of sub-channel {'AB'[subch]} after the resume")
    check_rank_one_quiet(env, log)
    env.finish()
