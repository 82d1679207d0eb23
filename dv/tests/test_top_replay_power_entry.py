"""Power-down entry bound with a replay freeze in its approach."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from mdc_tb.traffic import Outstanding
from test_top_replay import bring_up, settle, wait_for, wait_replays
from test_top_replay_power import check_resume

LINE = 64
LATENCY = 16
ENTRY_BOUND = 8
# Cycles that each power command or MRW to the other rank may add to the bound
OTHER_RANK_CYCLES = 10
POWER_KINDS = (Cmd.PDE, Cmd.PDX, Cmd.SRE, Cmd.SRX, Cmd.MRW)
# Bad commands placed this many cycles before the PDE is allowed, so that the freeze covers the approach
LEADS = (5, 7, 9, 11)
# A short refresh interval of 800 cycles, so that the rounds come quickly
T_REFI = 3200


def cdiv(value):
    return -(-value // PHASES)


def shown(rcd, kind, subch, rank, after):
    """Times in tCK at which the DFI showed a command of this kind and rank after the given time."""
    return sorted(t for t, where, command, _ in rcd.history
                  if where == subch and command.kind == kind and command.rank == rank and t > after)


@cocotb.test()
async def power_down_entry_bound_in_replay_freeze(dut):
    """After the REFAB that wakes a sleeping rank, its PDE keeps the 8-cycle bound outside a replay freeze."""
    env = Env(dut, "entry_in_freeze")
    rcd = fit(env, LATENCY)
    # Without pull-in the sleeping rank is woken for a refresh in every interval, while busy ranks postpone theirs
    registers = {"PD_IDLE": 16, "T_REFI": T_REFI, "REFRESH": env.regmap.pack("REFRESH", PULLIN_MAX=0)}
    await bring_up(env, rcd, latency=LATENCY, registers=registers)
    rfc = env.phy.dimm.timing.RFC
    rng = random.Random(2309)
    stop = {"now": False}

    # Keep the other ranks busy, so that rank 1 of sub-channel A sleeps and they have commands to corrupt
    async def reads(port, local, subch, ranks):
        window = Outstanding(4)
        while not stop["now"]:
            address = line_address(subch=subch, rank=local.choice(ranks), bg=local.randrange(8),
                                   bank=local.randrange(4), row=local.randrange(64), col=local.randrange(128))
            await window.admit()
            window.add(env.masters[port].init_read(address, LINE, arid=port))
        await window.finish()

    streams = ((0, (0,)), (0, (0,)), (1, (0, 1)), (1, (0, 1)))
    tasks = [cocotb.start_soon(reads(port, random.Random(rng.random()), subch, ranks))
             for port, (subch, ranks) in enumerate(streams)]
    covered = 0
    last_refresh = PHASES * env.now()
    for lead in LEADS:
        # Wait for the refresh that wakes rank 1, and find when its PDE is first allowed
        if not await wait_for(env, lambda: shown(rcd, Cmd.REFAB, 0, 1, last_refresh), 3000, "a REFAB of rank 1"):
            break
        refresh = shown(rcd, Cmd.REFAB, 0, 1, last_refresh)[0]
        last_refresh = refresh
        allowed = cdiv(refresh + rfc - 2)
        if env.now() >= allowed - lead - 1:
            env.log.info("REFAB at tCK %d seen too late for a lead of %d cycles", refresh, lead)
            continue

        # Corrupt the first command of another rank from the lead on
        before = len(rcd.events)
        rcd.add_fault(on_command(after=PHASES * (allowed - lead),
                                 match=lambda seen: (seen.subch, seen.command.rank) != (0, 1)))
        await wait_for(env, lambda: len(rcd.events) > before, 400, "the ALERT")
        await wait_replays(env, rcd)
        if not await wait_for(env, lambda: shown(rcd, Cmd.PDE, 0, 1, refresh), 600, "the PDE of rank 1"):
            break
        event = rcd.events[before]
        freeze = range(event.alert_cycle + 1, event.alert_cycle + 4 + event.cycle_shift)

        # Date a PDE shown in cycle A + 1 + S, which carries copies of commands issued unseen in cycle A + 1
        first = shown(rcd, Cmd.PDE, 0, 1, refresh)[0]
        entry = first // PHASES
        if entry == event.alert_cycle + 1 + event.cycle_shift:
            entry = event.alert_cycle + 1

        # Move the allowed cycle by the freeze that stops the tRFC count, and skip the freeze in the bound
        ready = allowed + event.cycle_shift if allowed > event.alert_cycle + 1 else allowed
        counted = [cycle for cycle in range(ready + 1, entry + 1) if cycle not in freeze]
        others = [t for t, where, command, _ in rcd.history if where == 0 and command.rank == 1
                  and refresh < t < PHASES * entry]
        ahead = [t for t, where, command, fate in rcd.history if where == 0 and command.rank == 0
                 and command.kind in POWER_KINDS and fate != "clear word" and PHASES * ready < t < PHASES * entry]
        bound = ENTRY_BOUND + OTHER_RANK_CYCLES * len(ahead)
        env.log.info("lead %d: REFAB at cycle %d, PDE allowed at %d (%d with the freeze), freeze %d to %d, "
                     "PDE at %d, %d counted cycles", lead, refresh // PHASES, allowed, ready, freeze.start,
                     freeze.stop - 1, entry, len(counted))
        if others:
            env.log.info("lead %d: another command of rank 1 at tCK %d, so the round is not judged", lead, others[0])
            continue
        if entry in freeze:
            env.scoreboard.error(f"lead {lead}: PDE issued in cycle {entry} and shown in cycle {first // PHASES}, "
                                 f"inside cycles A + 1 to A + 3 + S ({freeze.start} to {freeze.stop - 1})")
        if len(counted) > bound:
            env.scoreboard.error(f"lead {lead}: PDE in cycle {entry}, {len(counted)} cycles outside the freeze after "
                                 f"it was allowed in cycle {ready}, bound {bound}")
        if freeze.start <= entry and freeze.stop > allowed:
            covered += 1

    stop["now"] = True
    await Combine(*tasks)
    env.log.info("%d of %d rounds had the freeze between the allowed cycle and the PDE", covered, len(LEADS))
    if covered < 2:
        env.scoreboard.error(f"only {covered} rounds placed the freeze in the approach to the PDE")
    check_resume(env, rcd)
    await env.write_reg("PD_IDLE", 0)
    await env.cycles(100)
    await settle(env, rcd)
