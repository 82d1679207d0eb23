"""Power hold across a replay freeze."""

import cocotb

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from test_top_replay import bring_up, log_events, settle, wait_for, wait_replays

LINE = 64
LATENCY = 16
T_REFI = 2000
T_RFC = 160
PD_IDLE_VALUES = (17, 18, 19, 20)

# Bank group, bank, row and column of the read for each PD_IDLE value
READ_LINES = ((5, 2, 40, 35), (3, 3, 227, 87), (3, 2, 235, 121), (4, 0, 244, 21))

# The PD_IDLE write follows the enable by this many cycles, so that the pulled-in REFSBs of rank 0
# still run when the power unit takes it just before the freeze
WRITE_DELAY = 16
READ_DELAY = 25
TRACE_CYCLES = 120


def trace(log, subch, first, last):
    """Commands of one sub-channel from cycle first to cycle last, as text."""
    shown = []
    for _, t, command in log.select(subch=subch, since=PHASES * first, until=PHASES * (last + 1)):
        shown.append(f"{t // PHASES}.{t % PHASES}:{command.kind.name}/r{command.rank}")
    return " ".join(shown)


def check_held_command(env, rcd, event):
    """The command held through the freeze shows in A + 2 + S and nothing new follows in A + 3 + S."""
    held = event.alert_cycle + 2 + event.cycle_shift
    shown = [(t // PHASES, subch, command) for t, subch, command, fate in rcd.history
             if fate == "passed" and held <= t // PHASES <= held + 1]
    for cycle, subch, command in shown:
        env.log.info("cycle %d (A + %d): %s to rank %d of sub-channel %s", cycle, cycle - event.alert_cycle,
                     command.kind.name, command.rank, "AB"[subch])
        if cycle == held + 1:
            env.scoreboard.error(f"ALERT at cycle {event.alert_cycle}, S {event.cycle_shift}: new "
                                 f"{command.kind.name} in cycle A + 3 + S ({cycle})")


@cocotb.test()
async def refresh_held_through_freeze_at_power_take(dut):
    """A REFSB chosen just before the power unit takes rank 0 of sub-channel B is held through a replay freeze."""
    env = Env(dut, "hold_freeze")
    rcd = fit(env, LATENCY)
    for pd_idle, (bg, bank, row, col) in zip(PD_IDLE_VALUES, READ_LINES):
        # Start with every debt at 0, so idle ranks pull in REFSBs at once
        await bring_up(env, rcd, latency=LATENCY, registers={
            "T_REFI": T_REFI,
            "T_RFC": T_RFC,
            "REFRESH": env.regmap.pack("REFRESH", ENABLE=1, SAME_BANK=1),
        })
        log = CommandLog(env)
        await env.cycles(WRITE_DELAY)

        # Fault the first PDE of sub-channel B and turn power-down on
        rcd.add_fault(on_command(kind=Cmd.PDE, subch=1, after=PHASES * env.now()))
        await env.write_reg("PD_IDLE", pd_idle)
        written = env.now()
        env.log.info("PD_IDLE %d written at cycle %d", pd_idle, written)

        # Read rank 0 of sub-channel B while the pull-ins run
        await env.cycles(READ_DELAY)
        address = line_address(subch=1, rank=0, bg=bg, bank=bank, row=row, col=col)
        env.log.info("read of %#x for rank 0 of sub-channel B at cycle %d", address, env.now())
        await env.read(1, address, LINE, arid=1)

        # Wait for the replay and judge the cycles after it
        found = await wait_for(env, lambda: len(rcd.epoch()) > 0, 2000, "an ALERT on the first PDE of sub-channel B")
        await wait_replays(env, rcd)
        await env.cycles(TRACE_CYCLES)
        env.log.info("sub-channel B from cycle %d: %s", written, trace(log, 1, written, env.now()))
        log_events(env, rcd, rcd.epoch())
        if found:
            check_held_command(env, rcd, rcd.epoch()[0])

        # Wake every rank before the next reset
        await env.write_reg("PD_IDLE", 0)
        await env.cycles(100)
        await env.drain()
    await settle(env, rcd)
