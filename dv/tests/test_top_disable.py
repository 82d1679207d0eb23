"""Clearing CTRL.ENABLE brings every rank into self-refresh, so a long disable loses no refresh."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import REFRESH_KINDS, STATUS_CODE, CommandLog, cycle_of, rank_traffic
from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env

RANK_FIELDS = {(0, 0): "A_RANK0", (0, 1): "A_RANK1", (1, 0): "B_RANK0", (1, 1): "B_RANK1"}
T_REFI = 3200
INTERVAL = T_REFI // 4
POSTPONE_MAX = 2
# Cycles from a forced refresh becoming due to its REFAB, through PREAB and the bank timing
FORCE_SLACK = 120


def longest_gap(log, subch, rank, start, end):
    """Longest stretch of cycles outside self-refresh without a refresh of the rank."""
    longest = 0
    outside = 0
    mark = start
    asleep = False
    for _, t, command in log.select(REFRESH_KINDS + (Cmd.SRE, Cmd.SRX), subch, rank):
        cycle = cycle_of(t)
        if command.kind == Cmd.SRE:
            outside += cycle - mark
            asleep = True
        elif command.kind == Cmd.SRX:
            mark = cycle
            asleep = False
        else:
            outside += cycle - mark
            longest = max(longest, outside)
            outside = 0
            mark = cycle
    if not asleep:
        outside += end - mark
    return max(longest, outside)


async def check_self_refresh(env, fields):
    """Fail each named POWER_STATUS field that does not show self-refresh."""
    value = await env.read_reg("POWER_STATUS")
    for name in fields.values():
        state = env.regmap.get_field("POWER_STATUS", name, value)
        if state != STATUS_CODE["selfrefresh"]:
            env.scoreboard.error(f"POWER_STATUS.{name} is {state} after the stop, expected self-refresh")


async def stop(env):
    """Clear ENABLE, check that static writes wait for the stop, and wait for it to finish."""
    regmap = env.regmap
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1, ENABLE=0))
    stop_cycle = env.now()
    env.log.info("ENABLE cleared at cycle %d", stop_cycle)
    status = await env.read_reg("STATUS")
    if not regmap.get_field("STATUS", "STOPPING", status):
        env.scoreboard.error(f"STATUS.STOPPING is 0 right after ENABLE was cleared (STATUS {status:#x})")
    else:
        await env.write_reg("T_REFI", T_REFI, expect_error=True)
    await env.poll_field("STATUS", "STOPPING", 0)
    env.log.info("STATUS.STOPPING fell at about cycle %d", env.now())

    # Every rank must now be in self-refresh, on the DFI and in POWER_STATUS
    await check_self_refresh(env, RANK_FIELDS)
    return stop_cycle


async def resume(env, log, parked_tck):
    """Set ENABLE again and check that nothing was issued while the block was stopped."""
    regmap = env.regmap
    quiet = log.select(since=parked_tck)
    if quiet:
        subch, t, command = quiet[0]
        env.scoreboard.error(f"{command.kind.name} on sub-channel {subch} at cycle {cycle_of(t)} while stopped")
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1, ENABLE=1))
    env.log.info("ENABLE set again at cycle %d", env.now())


def check_gaps(env, log, start, what):
    """No rank goes longer than the postponement limit allows without a refresh, outside self-refresh."""
    limit = (POSTPONE_MAX + 1) * INTERVAL + FORCE_SLACK
    for subch in range(2):
        for rank in range(2):
            gap = longest_gap(log, subch, rank, start, env.now())
            env.log.info("%s: sub-channel %d rank %d, longest gap outside self-refresh %d cycles (limit %d)",
                         what, subch, rank, gap, limit)
            if gap > limit:
                env.scoreboard.error(f"{what}: sub-channel {subch} rank {rank} went {gap} cycles outside "
                                     f"self-refresh without a refresh, limit {limit}")


def check_episode(env, log, stop_tck, resume_tck):
    """Each rank entered self-refresh after the disable and left it only after ENABLE was set."""
    for subch in range(2):
        for rank in range(2):
            entries = log.select((Cmd.SRE,), subch, rank, since=stop_tck, until=resume_tck)
            exits = log.select((Cmd.SRX,), subch, rank, since=stop_tck, until=resume_tck)
            if not entries or exits:
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: {len(entries)} SRE and {len(exits)} SRX "
                                     f"while disabled, expected one SRE and no SRX")
            if not log.select((Cmd.SRX,), subch, rank, since=resume_tck):
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: no SRX after ENABLE was set again")


@cocotb.test()
async def disable_under_load(dut):
    """Disable for eight intervals with requests queued and debt built up, then resume."""
    env = Env(dut, "disable_load")
    regmap = env.regmap
    await env.bring_up(registers={
        "T_REFI": T_REFI,
        "REFRESH": regmap.pack("REFRESH", POSTPONE_MAX=POSTPONE_MAX, PULLIN_MAX=0),
    })
    log = CommandLog(env)
    start = env.phy.dimm.enable_cycle
    rng = random.Random(501)

    # Load both ranks so that refreshes are postponed, and stop in the middle of it
    env.log.info("traffic to both ranks for two intervals")
    until = env.now() + 3 * INTERVAL
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
             for port in range(4)]
    await env.cycles(2 * INTERVAL + INTERVAL // 3)
    stop_cycle = await stop(env)
    parked_tck = 4 * env.now()

    # Change a static register while stopped, as a mode or timing change would
    await env.write_reg("T_REFI", T_REFI)
    env.log.info("disabled for eight intervals")
    await env.cycles(8 * INTERVAL)
    await resume(env, log, parked_tck)
    resume_tck = 4 * env.now()

    await Combine(*tasks)
    env.log.info("traffic after the resume for two intervals")
    until = env.now() + 2 * INTERVAL
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
             for port in range(4)]
    await Combine(*tasks)
    await env.drain()
    check_episode(env, log, 4 * stop_cycle, resume_tck)
    check_gaps(env, log, start, "disable under load")
    env.finish()


@cocotb.test()
async def disable_in_power_down_with_mode_switch(dut):
    """Ranks in power-down are stopped, switched from same-bank to all-bank refresh and resumed."""
    env = Env(dut, "disable_pd")
    regmap = env.regmap
    await env.bring_up(registers={
        "T_REFI": T_REFI,
        "PD_IDLE": 16,
        "REFRESH": regmap.pack("REFRESH", SAME_BANK=1, POSTPONE_MAX=POSTPONE_MAX, PULLIN_MAX=0),
    })
    log = CommandLog(env)
    start = env.phy.dimm.enable_cycle
    await env.cycles(INTERVAL + INTERVAL // 2)
    if not log.select((Cmd.PDE,)):
        env.scoreboard.error("no rank entered power-down before the disable")

    stop_cycle = await stop(env)
    parked_tck = 4 * env.now()
    if log.select((Cmd.PDX,), since=4 * stop_cycle) == []:
        env.scoreboard.error("no PDX between the disable and the self-refresh entries")
    await env.write_reg("REFRESH", regmap.pack("REFRESH", SAME_BANK=0, POSTPONE_MAX=POSTPONE_MAX, PULLIN_MAX=0))
    await env.cycles(6 * INTERVAL)
    await resume(env, log, parked_tck)
    resume_tck = 4 * env.now()

    # Serve some requests in all-bank mode, then let the ranks sleep again
    rng = random.Random(502)
    until = env.now() + INTERVAL
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
             for port in range(4)]
    await Combine(*tasks)
    await env.drain()
    await env.cycles(2 * INTERVAL)
    if not log.select((Cmd.REFAB,), since=resume_tck):
        env.scoreboard.error("no REFAB after the switch to all-bank refresh")
    check_episode(env, log, 4 * stop_cycle, resume_tck)
    check_gaps(env, log, start, "disable in power-down")
    env.finish()


@cocotb.test()
async def disable_while_a_bank_is_blocked(dut):
    """A stop in the middle of row hammering still reaches self-refresh on every rank."""
    env = Env(dut, "disable_blocked")
    regmap = env.regmap
    await env.bring_up(registers={
        "T_REFI": T_REFI,
        "REFRESH": regmap.pack("REFRESH", POSTPONE_MAX=POSTPONE_MAX, PULLIN_MAX=0),
        "RAA": regmap.pack("RAA", MANAGE=0, BLOCK=4),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=1),
    })
    log = CommandLog(env)
    start = env.phy.dimm.enable_cycle
    rng = random.Random(503)

    # Hammer bank 0 of rank 0 so that it keeps reaching the block threshold
    env.log.info("four ports read random rows of one bank")
    until = env.now() + INTERVAL
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0], subch=(0,),
                                            banks=range(1), rows=64))
             for port in range(4)]
    await env.cycles(INTERVAL // 2)
    stop_cycle = await stop(env)
    parked_tck = 4 * env.now()
    await env.cycles(2 * INTERVAL)
    await resume(env, log, parked_tck)
    resume_tck = 4 * env.now()
    await Combine(*tasks)
    await env.drain()
    env.log.info("%d RFMAB before the disable, %d between the disable and the stop",
                 len(log.select((Cmd.RFMAB,), until=4 * stop_cycle)),
                 len(log.select((Cmd.RFMAB,), since=4 * stop_cycle, until=parked_tck)))
    check_episode(env, log, 4 * stop_cycle, resume_tck)
    check_gaps(env, log, start, "disable while blocked")
    env.finish()
