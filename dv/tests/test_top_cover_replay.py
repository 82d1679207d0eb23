"""ALERTs on the precharge, refresh and refresh-management kinds of both refresh modes."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from mdc_tb.traffic import random_bytes
from test_top_replay import LATENCY, bring_up, line_address, mixed_traffic, settle, tck, wait_for

LINE = 64
WAIT_LIMIT = 6000


async def alert_on_each_kind(dut, name, same_bank, kinds, seed):
    """Give one command of each kind bad parity under hammering and mixed traffic, one kind at a time."""
    env = Env(dut, name)
    rcd = fit(env, LATENCY)
    regmap = env.regmap
    registers = {
        "REFRESH": regmap.pack("REFRESH", SAME_BANK=int(same_bank)),
        "T_REFI": 1600,
        "RAA": regmap.pack("RAA", MANAGE=8, BLOCK=16),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=8),
    }
    await bring_up(env, rcd, registers=registers)
    rng = random.Random(seed)
    stop = {"now": False}

    # Hammer four rows of one bank, so that refresh management comes due
    async def hammer(port, local):
        while not stop["now"]:
            address = line_address(bg=0, bank=0, row=local.randrange(4), col=local.randrange(128))
            if local.random() < 0.3:
                await env.write(port, address, random_bytes(local, LINE), awid=port)
            else:
                await env.read(port, address, LINE, arid=port)

    hammers = [cocotb.start_soon(hammer(port, random.Random(rng.random()))) for port in range(2)]

    # Hit each kind once, with mixed traffic on the other ports
    for number, kind in enumerate(kinds):
        env.log.info("parity error on the next %s", kind.name)
        before = len(rcd.events)
        rcd.add_fault(on_command(kind=(kind,), after=tck(env)))
        tasks = mixed_traffic(env, rng, 12, base=0x20000000 + 0x1000000 * number, ports=(2, 3))
        await wait_for(env, lambda: len(rcd.events) > before, WAIT_LIMIT, f"an ALERT on {kind.name}")
        await Combine(*tasks)
        rcd.clear_faults()
    stop["now"] = True
    await Combine(*hammers)

    hit = [event.bad_kind for event in rcd.events]
    env.log.info("ALERTs on %s", hit)
    for kind in kinds:
        if kind.name not in hit:
            env.scoreboard.error(f"no ALERT on {kind.name}")
    await settle(env, rcd)


@cocotb.test()
async def alert_on_same_bank_kinds(dut):
    """PRESB, REFSB, RFMSB and PRE, each with bad parity in same-bank refresh mode."""
    await alert_on_each_kind(dut, "cover_replay_sb", True, (Cmd.PRESB, Cmd.REFSB, Cmd.RFMSB, Cmd.PRE), 2101)


@cocotb.test()
async def alert_on_all_bank_kinds(dut):
    """PREAB, REFAB and RFMAB, each with bad parity in all-bank refresh mode."""
    await alert_on_each_kind(dut, "cover_replay_ab", False, (Cmd.PREAB, Cmd.REFAB, Cmd.RFMAB), 2102)
