"""Refresh limits lowered while the block is stopped."""

import random

import cocotb

from mdc_tb.commands import REFRESH_KINDS, CommandLog, cycle_of
from mdc_tb.ddr5 import NUM_BANK, PHASES, REFRESH_SLACK_CYCLES, SELFREFRESH_SLACK_CYCLES
from mdc_tb.env import Env
from test_top_one_rank_refresh import run_traffic

T_REFI = 800
T_RFC = 160
T_RFCSB = 40
INTERVAL = T_REFI // PHASES

# Cycles from a forced refresh becoming due to its command, through PREAB or PRESB and the bank timing
FORCE_SLACK = 120


def cdiv(value):
    return -(-value // PHASES)


def rank_debts(env):
    """Debt of every populated rank and bank index at its SRE, for ranks in self-refresh."""
    dimm = env.phy.dimm
    debts = {}
    for subch, sub in enumerate(dimm.subch):
        for index, rank in sub.populated():
            if rank.power != "selfrefresh":
                continue
            running = rank.power_entry // PHASES - dimm.enable_cycle - rank.selfrefresh_tck // PHASES
            for bank in range(NUM_BANK):
                done = rank.refreshes + rank.bank_refreshes[bank]
                debts[(subch, index, bank)] = running // INTERVAL - done
    return debts


def timing_registers():
    return {"T_REFI": T_REFI, "T_RFC": T_RFC, "T_RFCSB": T_RFCSB}


def report_refreshes(env, log, resumed, required):
    """Report the refreshes that followed each SRX, and fail a rank without one where required."""
    for subch in range(2):
        for rank in range(2):
            refreshes = log.select(REFRESH_KINDS, subch, rank, since=4 * resumed)
            first = cycle_of(refreshes[0][1]) if refreshes else None
            env.log.info("sub-channel %s rank %d: %d refreshes after the resume, the first in cycle %s",
                         "AB"[subch], rank, len(refreshes), first)
            if required and not refreshes:
                env.scoreboard.error(f"sub-channel {'AB'[subch]} rank {rank}: no refresh after the resume")


async def lower_limits(env, refresh):
    """Stop, write REFRESH with lower limits and return the debts at SRE."""
    await env.stop_scheduling()
    debts = rank_debts(env)
    shown = ", ".join(f"{'AB'[s]}{r}/{b}: {d}" for (s, r, b), d in sorted(debts.items()))
    env.log.info("stopped at cycle %d with debts at SRE %s", env.now(), shown)
    if len(debts) != 4 * NUM_BANK:
        env.scoreboard.error(f"{len(debts) // NUM_BANK} of 4 ranks in self-refresh after the stop")
    await env.write_reg("REFRESH", refresh)
    env.log.info("REFRESH written with %s at cycle %d", env.regmap.unpack("REFRESH", refresh), env.now())
    return debts


async def postponed_above_new_limit(dut, same_bank, seed):
    env = Env(dut, "debt_postponed")
    regmap = env.regmap
    rng = random.Random(seed)
    await env.bring_up(registers={
        **timing_registers(),
        "REFRESH": regmap.pack("REFRESH", SAME_BANK=same_bank, POSTPONE_MAX=6, PULLIN_MAX=0),
    })
    log = CommandLog(env)

    # Postpone refreshes under traffic over the whole capacity
    env.log.info("random lines for 2500 cycles")
    await run_traffic(env, rng, 2500)
    new_limit = 1
    debts = await lower_limits(env, regmap.pack("REFRESH", SAME_BANK=same_bank, POSTPONE_MAX=new_limit,
                                                PULLIN_MAX=0))
    largest = max(debts.values())
    if largest < new_limit + 2:
        env.scoreboard.error(f"largest debt at SRE is {largest}, so POSTPONE_MAX {new_limit} makes no refresh "
                             f"forced and the case shows nothing")
    await env.cycles(500)

    # Resume; the model keeps the old limit until the forced refreshes have caught up
    await env.resume_scheduling()
    resumed = env.now()
    env.log.info("resumed at cycle %d", resumed)
    timing = env.phy.dimm.timing
    if same_bank:
        per_debt = NUM_BANK * (max(cdiv(timing.RFCSB), cdiv(timing.REFSBRD)) + FORCE_SLACK)
    else:
        per_debt = cdiv(timing.RFC) + FORCE_SLACK
    deadline = resumed + cdiv(timing.XS) + (largest - new_limit + 1) * per_debt
    traffic = cocotb.start_soon(run_traffic(env, rng, 1500))
    await env.cycles(max(deadline - env.now(), 0))
    env.phy.dimm.postpone_max = new_limit
    env.log.info("device model checks POSTPONE_MAX %d from cycle %d", new_limit, env.now())
    await traffic
    await env.drain()
    await env.cycles(3 * INTERVAL)

    report_refreshes(env, log, resumed, required=False)
    env.finish()


@cocotb.test()
async def postponed_debt_above_new_limit(dut):
    """POSTPONE_MAX lowered below the debt carried in self-refresh; forced REFABs follow the SRX."""
    await postponed_above_new_limit(dut, same_bank=0, seed=6301)


@cocotb.test()
async def postponed_debt_above_new_limit_same_bank(dut):
    """The same in same-bank mode, with forced REFSBs after the SRX."""
    await postponed_above_new_limit(dut, same_bank=1, seed=6302)


@cocotb.test()
async def pulled_in_debt_beyond_new_limit(dut):
    """PULLIN_MAX lowered below the refreshes pulled in before SRE; none is pulled in until the debt allows it."""
    env = Env(dut, "debt_pulled_in")
    regmap = env.regmap
    await env.bring_up(registers={
        **timing_registers(),
        "REFRESH": regmap.pack("REFRESH", POSTPONE_MAX=4, PULLIN_MAX=8),
    })
    dimm = env.phy.dimm
    log = CommandLog(env)

    # Idle ranks pull refreshes in up to the old limit
    env.log.info("idle for 1200 cycles")
    await env.cycles(1200)
    new_limit = 1
    debts = await lower_limits(env, regmap.pack("REFRESH", POSTPONE_MAX=4, PULLIN_MAX=new_limit))
    smallest = min(debts.values())
    if smallest > -(new_limit + 2):
        env.scoreboard.error(f"smallest debt at SRE is {smallest}, so PULLIN_MAX {new_limit} leaves nothing "
                             f"pulled in too far and the case shows nothing")
    await env.cycles(500)

    # Each refresh after the resume must leave the debt within the new limit
    def check_refresh(subch, t, command):
        if command.kind not in REFRESH_KINDS:
            return
        rank = dimm.subch[subch].ranks[command.rank]
        running = t // PHASES - dimm.enable_cycle - rank.selfrefresh_tck // PHASES
        slack = (rank.selfrefresh_entries + dimm.stops) * SELFREFRESH_SLACK_CYCLES
        ahead = (running + REFRESH_SLACK_CYCLES + slack) // INTERVAL + new_limit + 1
        banks = range(NUM_BANK) if command.kind.name == "REFAB" else (command.bank,)
        for bank in banks:
            done = rank.refreshes + rank.bank_refreshes[bank]
            if done > ahead:
                env.scoreboard.error(f"{command.kind.name} rank {command.rank} on sub-channel {'AB'[subch]} in "
                                     f"cycle {cycle_of(t)} brings bank index {bank} to {done} refreshes, more "
                                     f"than {ahead} with PULLIN_MAX {new_limit}")

    await env.resume_scheduling()
    resumed = env.now()
    env.log.info("resumed at cycle %d", resumed)
    dimm.delivered_listeners.append(check_refresh)

    # Once the intervals have caught up with the carried refreshes, the model checks the new limit
    await env.cycles((-smallest + 1) * INTERVAL + cdiv(dimm.timing.XS))
    dimm.pullin_max = new_limit
    env.log.info("device model checks PULLIN_MAX %d from cycle %d", new_limit, env.now())
    await env.cycles(3 * INTERVAL)
    report_refreshes(env, log, resumed, required=True)
    env.finish()
