"""Starved bank across a replay freeze."""

import random

import cocotb
from cocotbext.axi.axi_channels import AxiARBus, AxiARMonitor, AxiAWBus, AxiAWMonitor, AxiBBus, AxiBMonitor

from mdc_tb.commands import line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import describe, fit, on_command
from mdc_tb.scoreboard import Tap
from mdc_tb.traffic import random_bytes
from test_top_replay import bring_up, check_registers, log_events, settle, tck, wait_for, wait_replays

LINE = 64
AGE_CAP = 512
LATENCY = 64
# A starved request keeps its rules from the fourth cycle after it became starved
GRACE = 4
SETTLE_CYCLES = 100

# Cycles from the AR of Y to the AR of X. With the ALERT on the ACT of Y, a lead of 19 puts the
# ACT of X in cycle A + 2, and the others move it from A to A + 4.
LEADS = (17, 18, 19, 20, 21)
E_AFTER_X = 2

BANK_B = {"subch": 0, "rank": 0, "bg": 2, "bank": 1}
BANK_Y = {"subch": 0, "rank": 0, "bg": 5, "bank": 3}
ROW_X, COL_X = 100, 5
ROW_E, COL_E = 200, 9
ROW_Y, COL_Y = 300, 2
PORT_X, PORT_E, PORT_W, PORT_Y = 0, 1, 2, 3


class Handshakes:
    """Cycles of the AR, AW and B handshakes of every port."""

    def __init__(self, env):
        self.env = env
        self.seen = []
        channels = ((AxiARMonitor, AxiARBus, "AR"), (AxiAWMonitor, AxiAWBus, "AW"), (AxiBMonitor, AxiBBus, "B"))
        for port in range(4):
            for monitor_class, bus_class, name in channels:
                monitor = monitor_class(bus_class.from_prefix(env.dut, f"s{port}_axi"), env.dut.clk, env.dut.rst_n,
                                        reset_active_level=False)
                monitor.queue = Tap(self.record(port, name))

    def record(self, port, name):
        def take(transfer):
            self.seen.append((port, name, self.env.now()))

        return take

    def first(self, port, name, since):
        cycles = [cycle for p, n, cycle in self.seen if p == port and n == name and cycle >= since]
        return cycles[0] if cycles else None


def bank_b_commands(rcd, kind, since, row=None, col=None):
    """Cycles and fates of the commands of one kind to bank B shown from tCK since on."""
    found = []
    for t, subch, command, fate in rcd.history:
        if t < since or subch != BANK_B["subch"] or command.kind != kind:
            continue
        if command.rank != BANK_B["rank"] or command.bg != BANK_B["bg"] or command.bank != BANK_B["bank"]:
            continue
        if (row is not None and command.row != row) or (col is not None and command.col != 16 * col):
            continue
        found.append((t // PHASES, fate))
    return found


def first_act(x_acts, alert, shift):
    """Where the first ACT of X fell against the freeze, as text."""
    if not x_acts:
        return "not shown"
    cycle, fate = x_acts[0]
    if fate == "discarded":
        return f"shown in cycle A + {cycle - alert} and discarded"
    if cycle == alert + 1 + shift:
        return "issued in cycle A + 1 and shown in cycle A + 1 + S"
    if cycle == alert + 2 + shift:
        return "held through the freeze and shown in cycle A + 2 + S"
    return f"picked after the freeze and shown in cycle A + {cycle - alert - shift} + S"


async def run_case(env, rcd, ports, rng, lead):
    """Hold an ACT of X through a freeze in which a write to the line of E makes E starved."""
    x_address = line_address(row=ROW_X, col=COL_X, **BANK_B)
    e_address = line_address(row=ROW_E, col=COL_E, **BANK_B)
    y_address = line_address(row=ROW_Y, col=COL_Y, **BANK_Y)
    await bring_up(env, rcd, latency=LATENCY, registers={
        "SCHED": env.regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=AGE_CAP),
        "REFRESH": env.regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4),
    })
    await env.cycles(SETTLE_CYCLES)

    # Read Y, whose ACT takes the parity error, then X and E in two rows of bank B
    start = env.now()
    env.log.info("lead %d: read Y (%#x) from cycle %d with a parity error on its ACT, X (%#x) %d cycles later "
                 "and E (%#x) %d cycles after X", lead, y_address, start, x_address, lead, e_address, E_AFTER_X)
    rcd.add_fault(on_command(kind=Cmd.ACT, subch=BANK_Y["subch"], after=tck(env),
                             match=lambda seen: (seen.command.bg, seen.command.row) == (BANK_Y["bg"], ROW_Y)))
    y_read = env.masters[PORT_Y].init_read(y_address, LINE, arid=1)
    await env.cycles(lead)
    x_read = env.masters[PORT_X].init_read(x_address, LINE, arid=1)
    await env.cycles(E_AFTER_X)
    e_read = env.masters[PORT_E].init_read(e_address, LINE, arid=1)

    # Write W to the line of E so that its AW handshake lands in cycle A + 2
    if not await wait_for(env, rcd.epoch, 200, f"lead {lead}: the ALERT on the ACT of Y"):
        return False
    event = rcd.epoch()[0]
    alert, shift = event.alert_cycle, event.cycle_shift
    while env.now() < alert:
        await env.cycles(1)
    new = random_bytes(rng, LINE)
    w_write = env.masters[PORT_W].init_write(e_address, new, awid=1)

    # Complete every request and check the replay
    for request in (y_read, x_read, e_read, w_write):
        await request.wait()
    await wait_replays(env, rcd)
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    log_events(env, rcd, rcd.epoch())
    await check_registers(env, rcd)

    # Collect the command in A + 2 + S and the handshakes
    held = alert + 2 + shift
    shown = [(subch, t, command) for t, subch, command, fate in rcd.history
             if t // PHASES == held and t % PHASES == 2 and fate == "passed"]
    x_acts = bank_b_commands(rcd, Cmd.ACT, PHASES * start, row=ROW_X)
    e_reads = bank_b_commands(rcd, Cmd.RD, PHASES * start, col=COL_E)
    x_ar = ports.first(PORT_X, "AR", start)
    e_ar = ports.first(PORT_E, "AR", start)
    w_aw = ports.first(PORT_W, "AW", start)
    w_b = ports.first(PORT_W, "B", start)
    env.log.info("lead %d: ALERT in cycle A = %d, S %d, frozen cycles %d to %d", lead, alert, shift, alert + 2,
                 alert + 1 + shift)
    env.log.info("lead %d: phase 2 of cycle A + 2 + S = %d shows %s", lead, held,
                 ", ".join(describe(*entry) for entry in shown) or "nothing")
    env.log.info("lead %d: first ACT of X %s, ACTs of X in cycles %s, RD of E in cycles %s", lead,
                 first_act(x_acts, alert, shift), [cycle for cycle, _ in x_acts], [cycle for cycle, _ in e_reads])
    env.log.info("lead %d: AR of X in cycle %s, AR of E in cycle %s, AW of W in cycle %s, B of W in cycle %s",
                 lead, x_ar, e_ar, w_aw, w_b)

    # Check that E was admitted ahead of W, because it misses the data of W
    if e_read.data.data == new:
        env.log.info("lead %d: E returned the data of W", lead)
        return False

    # Check that the held command is the first ACT of X. No new ACT can show before A + 5 + S.
    held_kinds = [(subch, command.kind, command.row) for subch, _, command in shown]
    if held_kinds != [(BANK_B["subch"], Cmd.ACT, ROW_X)] or x_acts[:1] != [(held, "passed")]:
        env.log.info("lead %d: the command held through the freeze is not the ACT of X", lead)
        return False

    # Bound the admission of W by its AW and its B, which a write gets only once its line is admitted.
    # The admission must lie in the frozen cycles and at least GRACE cycles before the held ACT shows,
    # so that the ACT keeps the rules only because the frozen cycles are not counted.
    earliest, latest = w_aw + 1, w_b
    inside = alert + 2 <= earliest and latest <= held - GRACE
    env.log.info("lead %d: W admitted between cycles %d and %d, which %s inside cycles %d to %d", lead, earliest,
                 latest, "lies" if inside else "does not lie", alert + 2, held - GRACE)
    if not inside:
        return False

    # Check that X and E are under the age cap and that E still waits at the held ACT
    young = held - x_ar <= AGE_CAP and held - e_ar <= AGE_CAP
    waiting = bool(e_reads) and e_reads[0][0] > held
    env.log.info("lead %d: X and E %s the age cap, E %s at the held ACT", lead,
                 "are under" if young else "are not under", "waits" if waiting else "does not wait")
    return young and waiting


@cocotb.test()
async def act_held_through_freeze_beside_starved_miss(dut):
    """An ACT of a plain request held through a freeze while a miss of the bank becomes starved inside it."""
    env = Env(dut, "starved_freeze_act")
    rcd = fit(env, LATENCY)
    ports = Handshakes(env)
    rng = random.Random(9301)

    # Make the port of X urgent, so that X takes bank B ahead of E
    dut.urgent.value = 1 << PORT_X

    # Step the ACT of X across cycle A + 2
    produced = []
    for lead in LEADS:
        if await run_case(env, rcd, ports, rng, lead):
            produced.append(lead)
        env.log.info("lead %d: %s", lead, "situation produced" if lead in produced else "situation not produced")
    env.log.info("the ACT of X was held through a freeze in which E became starved with leads %s", produced)
    if not produced:
        env.scoreboard.error(f"no lead of {LEADS} held the ACT of X through a freeze in which E became starved, "
                             "so the case was not produced")
    dut.urgent.value = 0
    await settle(env, rcd)
